// Cover points of the fault manager and of the event log on its own
`include "sq_widths.vh"

module sq_fault_mgr_cover (
    input wire                 clk,
    input wire                 rst,
    input wire [          2:0] stage,
    input wire                 written,
    input wire [          7:0] written_code,
    input wire                 dropped,
    input wire                 evt_ext_event,
    input wire                 pps_tick,
    input wire                 ql_change,
    input wire                 evt_tc_drop,
    input wire                 ref_eligible,
    input wire                 ref_rx_valid,
    input wire                 ref_rx_enable,
    input wire                 ref_qualify,
    input wire [`SQ_IRQ_W-1:0] sts_w1c_value,
    input wire                 sts_w1c_strobe
);

  logic [2:0] stage_last;
  logic       stage_known;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_known <= 1'b0;
    end else begin
      stage_known <= 1'b1;
    end
    stage_last <= stage;
  end

  covergroup cg_event_code @(posedge clk iff (!rst && written));
    code: coverpoint written_code {
      bins link_down = {8'h01};
      bins loss_of_sync = {8'h02};
      bins remote_fault = {8'h03};
      bins crc_error = {8'h10};
      bins ts_mismatch = {8'h11};
      bins followup_lost = {8'h20};
      bins seq_gap = {8'h21};
      bins dresp_queue_full = {8'h22};
      bins delay_resp_lost = {8'h23};
      bins esmc_timeout = {8'h24};
      bins esmc_ql_fall = {8'h25};
      bins esmc_ineligible = {8'h26};
      bins order_error = {8'h30};
      bins rt_outlier = {8'h31};
      bins offset_outlier = {8'h32};
      bins range_fault = {8'h33};
      bins step_refused = {8'h40};
      bins step_dropped = {8'h41};
      bins ext_overflow = {8'h42};
      bins dmtd_glitch = {8'h50};
      bins dmtd_lost = {8'h51};
      bins saturation = {8'h60};
      bins master_loss = {8'h70};
      bins stage_timeout = {8'h78};
      bins lock_lost = {8'h79};
      bins link_up = {8'h80};
      bins slide_change = {8'h81};
      bins forward_set = {8'h90};
      bins backward_slew = {8'hA0};
      bins master_change = {8'hB0};
      bins utc_offset_change = {8'hB1};
      bins holdover_entry = {8'hC0};
      bins locked = {8'hC1};
    }
  endgroup

  // The covergroups that compare a copy held here with the unit's own
  // registers are sampled from an always block. Verilator may sample a
  // clocked covergroup after this module's registers have moved but before
  // the unit's have, and a transition then never shows.
  /* verilator lint_off VARHIDDEN */
  covergroup cg_sequencer with function sample (logic [2:0] now, logic [2:0] last, logic changed);
    stage: coverpoint now {
      bins free_run = {3'd0};
      bins helper_acquire = {3'd1};
      bins main_acquire = {3'd2};
      bins time_acquire = {3'd3};
      bins locked = {3'd4};
      bins holdover = {3'd5};
    }
    stage_change: coverpoint {
      last, now
    } iff (changed) {
      bins free_run_to_helper_acquire = {{3'd0, 3'd1}};
      bins holdover_to_helper_acquire = {{3'd5, 3'd1}};
      bins helper_acquire_to_main_acquire = {{3'd1, 3'd2}};
      bins main_acquire_to_time_acquire = {{3'd2, 3'd3}};
      bins time_acquire_to_locked = {{3'd3, 3'd4}};
      bins helper_acquire_to_free_run = {{3'd1, 3'd0}};
      bins main_acquire_to_free_run = {{3'd2, 3'd0}};
      bins time_acquire_to_free_run = {{3'd3, 3'd0}};
      bins locked_to_free_run = {{3'd4, 3'd0}};
      bins helper_acquire_to_holdover = {{3'd1, 3'd5}};
      bins main_acquire_to_holdover = {{3'd2, 3'd5}};
      bins time_acquire_to_holdover = {{3'd3, 3'd5}};
      bins locked_to_holdover = {{3'd4, 3'd5}};
    }
  endgroup

  // W1C clear of an IRQ_STATUS bit in the cycle its condition sets it again
  logic [8:0] irq_condition;
  logic [8:0] irq_collision;

  always_comb begin
    irq_condition = {
      evt_tc_drop,
      ql_change,
      1'b0,
      pps_tick,
      evt_ext_event,
      stage_known && stage != stage_last,
      dropped,
      written && written_code < 8'h80,
      written
    };
    irq_collision = sts_w1c_strobe ? (sts_w1c_value & irq_condition) : 9'd0;
  end

  covergroup cg_irq_collision with function sample (logic [8:0] collision);
    event_bit: coverpoint collision[0] {bins w1c_with_set = {1'b1};}
    fault_bit: coverpoint collision[1] {bins w1c_with_set = {1'b1};}
    overflow_bit: coverpoint collision[2] {bins w1c_with_set = {1'b1};}
    stage_bit: coverpoint collision[3] {bins w1c_with_set = {1'b1};}
    ext_event_bit: coverpoint collision[4] {bins w1c_with_set = {1'b1};}
    pps_bit: coverpoint collision[5] {bins w1c_with_set = {1'b1};}
    ql_change_bit: coverpoint collision[7] {bins w1c_with_set = {1'b1};}
    tc_drop_bit: coverpoint collision[8] {bins w1c_with_set = {1'b1};}
  endgroup
  /* verilator lint_on VARHIDDEN */

  // LOCKED on a port that has lost eligibility, the cycle before the fall back,
  // the three sources of the block QL on an eligible locked port, and QUALIFY
  // choosing between the locked and the holdover QL once RX_ENABLE is clear
  covergroup cg_block_ql @(posedge clk iff (!rst && stage == 3'd4));
    // the formatter would join the bins of each coverpoint onto one line
    // verilog_format: off
    locked_port: coverpoint ref_eligible {
      bins eligible = {1'b1};
      bins ineligible = {1'b0};
    }
    eligible_source: coverpoint {ref_rx_enable, ref_rx_valid} iff (ref_eligible) {
      bins received = {2'b11};
      bins locked_ql = {2'b00};
      bins failed_holdover = {2'b10};
    }
    rx_disabled: coverpoint ref_qualify iff (ref_eligible && !ref_rx_enable) {
      bins qualify_set = {1'b1};
      bins qualify_clear = {1'b0};
    }
    // verilog_format: on
  endgroup

  cg_event_code    event_code = new();
  cg_sequencer     sequencer = new();
  cg_irq_collision irq_collision_cover = new();
  cg_block_ql      block_ql_cover = new();

  always @(posedge clk) begin
    if (!rst) begin
      sequencer.sample(stage, stage_last, stage_known && stage != stage_last);
      if (irq_collision != 9'd0) begin
        irq_collision_cover.sample(irq_collision);
      end
    end
  end

endmodule

module sq_event_log_cover (
    input wire        clk,
    input wire        rst,
    input wire        evt_pop,
    input wire [ 5:0] evt_level,
    input wire        cnt_clear,
    input wire [31:0] cnt_evt_coalesced,
    input wire [31:0] cnt_evt_drop,
    input wire        written
);

  // The log reports a write one cycle after it, so the pop and the clear are
  // held for a cycle and matched with what followed.
  logic pop_full_last;
  logic clear_last;

  always_ff @(posedge clk) begin
    pop_full_last <= !rst && evt_pop && evt_level == 6'd32;
    clear_last    <= !rst && cnt_clear;
  end

  // sampled from an always block, as in the fault manager cover
  /* verilator lint_off VARHIDDEN */
  covergroup cg_log_collision with function sample (logic pop_on_full, logic clear_with_count);
    pop_on_full_write: coverpoint pop_on_full {bins kept = {1'b1};}
    clear_with_increment: coverpoint clear_with_count {bins counted = {1'b1};}
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_log_collision log_collision = new();

  always @(posedge clk) begin
    if (!rst) begin
      log_collision.sample(pop_full_last && written,
                           clear_last && (cnt_evt_coalesced != 32'd0 || cnt_evt_drop != 32'd0));
    end
  end

endmodule

bind sq_fault_mgr sq_fault_mgr_cover cover_inst (
    .clk(clk),
    .rst(rst),
    .stage(stage),
    .written(u_event_log.written),
    .written_code(u_event_log.written_code),
    .dropped(u_event_log.dropped),
    .evt_ext_event(evt_ext_event),
    .pps_tick(pps_tick),
    .ql_change((esmc_ql_change | evt_esmc_timeout | evt_esmc_ql_fall | evt_esmc_ineligible) != 0),
    .evt_tc_drop(evt_tc_drop),
    .ref_eligible(ref_eligible),
    .ref_rx_valid(ref_rx_valid),
    .ref_rx_enable(ref_rx_enable),
    .ref_qualify(ref_qualify),
    .sts_w1c_value(sts_w1c_value),
    .sts_w1c_strobe(sts_w1c_strobe)
);

bind sq_event_log sq_event_log_cover cover_inst (
    .clk              (clk),
    .rst              (rst),
    .evt_pop          (evt_pop),
    .evt_level        (evt_level),
    .cnt_clear        (cnt_clear),
    .cnt_evt_coalesced(cnt_evt_coalesced),
    .cnt_evt_drop     (cnt_evt_drop),
    .written          (written)
);
