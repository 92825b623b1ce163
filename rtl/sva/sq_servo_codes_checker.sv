// Invariants of the DAC codes, the saturation runs and the frequency memory
module sq_servo_codes_checker #(
    parameter integer SAT_COUNT = 16
) (
    input wire        clk,
    input wire        rst,
    input wire        helper_send,
    input wire [15:0] helper_code,
    input wire        main_send,
    input wire [15:0] main_code,
    input wire [15:0] cfg_helper_dac_min,
    input wire [15:0] cfg_helper_dac_max,
    input wire [15:0] cfg_main_dac_min,
    input wire [15:0] cfg_main_dac_max,
    input wire        helper_rsp,
    input wire        main_engaged,
    input wire        holdover,
    input wire        main_rsp_used,
    input wire        rsp_clamped,
    input wire        holdover_entry,
    input wire        helper_sat,
    input wire        main_sat,
    input wire        evt_saturation,
    input wire [31:0] evt_saturation_data,
    input wire        freq_mem_valid
);

  localparam integer SAT_LIMIT = (SAT_COUNT < 1) ? 1 : SAT_COUNT;

  // every code sent lies in its range, when the range is sane
  helper_code_in_range :
  assert property (@(posedge clk) disable iff (rst)
      helper_send && cfg_helper_dac_min <= cfg_helper_dac_max |=>
      $past(
      cfg_helper_dac_min
  ) <= helper_code && helper_code <= $past(
      cfg_helper_dac_max
  ));
  main_code_in_range :
  assert property (@(posedge clk) disable iff (rst)
      main_send && cfg_main_dac_min <= cfg_main_dac_max |=>
      $past(
      cfg_main_dac_min
  ) <= main_code && main_code <= $past(
      cfg_main_dac_max
  ));

  // the main loop is quiet in holdover
  no_main_update_in_holdover :
  assert property (@(posedge clk) disable iff (rst) main_send && $past(
      holdover
  ) && $past(
      holdover, 2
  ) |-> !main_engaged);
  // clamped responses in a row, counted here on their own
  integer helper_run_count;
  integer main_run_count;
  always @(posedge clk) begin
    if (rst) begin
      helper_run_count <= 0;
      main_run_count   <= 0;
    end else begin
      if (helper_rsp) begin
        helper_run_count <= rsp_clamped ? helper_run_count + 1 : 0;
      end
      if (holdover_entry) begin
        main_run_count <= 0;
      end else if (main_rsp_used) begin
        main_run_count <= rsp_clamped ? main_run_count + 1 : 0;
      end
    end
  end

  // saturation is a run of SAT_COUNT clamped updates, and its start is logged once
  helper_sat_is_run :
  assert property (@(posedge clk) disable iff (rst) helper_sat == (helper_run_count >= SAT_LIMIT));
  main_sat_is_run :
  assert property (@(posedge clk) disable iff (rst) main_sat == (main_run_count >= SAT_LIMIT));
  saturation_data_one_loop :
  assert property (@(posedge clk) disable iff (rst)
      evt_saturation |-> evt_saturation_data == 32'd1 || evt_saturation_data == 32'd2);
  helper_sat_rise_logged :
  assert property (@(posedge clk) disable iff (rst) $rose(
      helper_sat
  ) |-> evt_saturation && evt_saturation_data == 32'd1);
  main_sat_rise_logged :
  assert property (@(posedge clk) disable iff (rst) $rose(
      main_sat
  ) |-> evt_saturation && evt_saturation_data == 32'd2);
  helper_event_only_on_rise :
  assert property (@(posedge clk) disable iff (rst)
      evt_saturation && evt_saturation_data[0] |-> $rose(
      helper_sat
  ));
  main_event_only_on_rise :
  assert property (@(posedge clk) disable iff (rst)
      evt_saturation && evt_saturation_data[1] |-> !$past(
      main_sat
  ));

  // the frequency memory stays valid once it has filled
  freq_mem_valid_sticky :
  assert property (@(posedge clk) disable iff (rst) $past(
      freq_mem_valid
  ) && !$past(
      rst
  ) |-> freq_mem_valid);

endmodule

bind sq_servo_codes sq_servo_codes_checker #(
    .SAT_COUNT(SAT_COUNT)
) sq_servo_codes_checker_inst (
    .clk                (clk),
    .rst                (rst),
    .helper_send        (helper_send_reg),
    .helper_code        (helper_code_reg),
    .main_send          (main_send_reg),
    .main_code          (main_code_reg),
    .cfg_helper_dac_min (cfg_helper_dac_min),
    .cfg_helper_dac_max (cfg_helper_dac_max),
    .cfg_main_dac_min   (cfg_main_dac_min),
    .cfg_main_dac_max   (cfg_main_dac_max),
    .helper_rsp         (helper_rsp),
    .main_engaged       (main_engaged),
    .holdover           (holdover),
    .main_rsp_used      (main_rsp_used),
    .rsp_clamped        (rsp_clamped),
    .holdover_entry     (holdover_entry),
    .helper_sat         (helper_sat),
    .main_sat           (main_sat),
    .evt_saturation     (evt_saturation),
    .evt_saturation_data(evt_saturation_data),
    .freq_mem_valid     (freq_mem_valid)
);
