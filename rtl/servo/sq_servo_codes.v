// DAC codes of the helper and main loops and their SPI masters. Every PI
// response of a loop is clamped to the loop's DAC range and sent, and a run of
// SAT_COUNT clamped responses marks the loop as saturated. On entry to
// holdover the main DAC takes the code held in the frequency memory.
module sq_servo_codes #(
    parameter integer FREQ_MEM_LOG2 = 6,
    parameter integer SAT_COUNT     = 16
) (
    input wire clk,
    input wire rst,
    input wire por,

    input wire        helper_rsp,
    input wire        main_rsp,
    input wire [15:0] rsp_code,
    input wire        rsp_clamped,
    input wire        main_engaged,
    input wire        locked,
    input wire        holdover,

    input wire [15:0] cfg_helper_dac_min,
    input wire [15:0] cfg_helper_dac_max,
    input wire [15:0] cfg_main_dac_min,
    input wire [15:0] cfg_main_dac_max,

    output wire        helper_sat,
    output wire        main_sat,
    output wire        freq_mem_valid,
    output wire [15:0] helper_code,
    output wire [15:0] main_code,
    output wire [15:0] freq_mem_code,
    output wire        evt_saturation,
    output wire [31:0] evt_saturation_data,

    output wire main_dac_sclk,
    output wire main_dac_mosi,
    output wire main_dac_cs_n,
    output wire helper_dac_sclk,
    output wire helper_dac_mosi,
    output wire helper_dac_cs_n
);

  localparam [15:0] DAC_CENTRE = 16'h8000;
  localparam integer SAT_LIMIT = (SAT_COUNT < 1) ? 1 : SAT_COUNT;
  localparam integer SAT_W = $clog2(SAT_LIMIT + 1);
  localparam [SAT_W-1:0] SAT_FULL = SAT_LIMIT[SAT_W-1:0];
  localparam [31:0] SAT_DATA_HELPER = 32'd1;
  localparam [31:0] SAT_DATA_MAIN = 32'd2;

  function automatic [15:0] clamp_code;
    input [15:0] code;
    input [15:0] low;
    input [15:0] high;
    begin
      if (code < low) begin
        clamp_code = low;
      end else if (code > high) begin
        clamp_code = high;
      end else begin
        clamp_code = code;
      end
    end
  endfunction

  // clamped updates in a row, held at SAT_FULL
  function automatic [SAT_W-1:0] clamp_run;
    input [SAT_W-1:0] count;
    input clamped;
    begin
      if (!clamped) begin
        clamp_run = {SAT_W{1'b0}};
      end else if (count == SAT_FULL) begin
        clamp_run = SAT_FULL;
      end else begin
        clamp_run = count + 1'b1;
      end
    end
  endfunction

  reg              init_reg;
  reg              holdover_reg;
  reg              helper_send_reg;
  reg              main_send_reg;
  reg  [     15:0] helper_code_reg;
  reg  [     15:0] main_code_reg;
  reg  [SAT_W-1:0] helper_clamp_run_reg;
  reg  [SAT_W-1:0] main_clamp_run_reg;
  reg              evt_saturation_reg;
  reg  [     31:0] evt_saturation_data_reg;
  wire             freq_mem_valid_level;
  wire [     15:0] freq_mem_average;

  wire             main_rsp_used = main_rsp && main_engaged;
  wire             holdover_entry = holdover && !holdover_reg;
  wire [     15:0] main_rsp_code = clamp_code(rsp_code, cfg_main_dac_min, cfg_main_dac_max);

  // A single clamped update is normal during acquisition and under noise, so a
  // loop only counts as saturated after SAT_COUNT clamped updates in a row.
  wire [SAT_W-1:0] clamp_run_next_helper = clamp_run(helper_clamp_run_reg, rsp_clamped);
  wire [SAT_W-1:0] clamp_run_next_main = clamp_run(main_clamp_run_reg, rsp_clamped);
  wire             helper_sat_level = helper_clamp_run_reg == SAT_FULL;
  wire             main_sat_level = main_clamp_run_reg == SAT_FULL;

  always @(posedge clk) begin
    if (rst) begin
      init_reg                <= 1'b1;
      holdover_reg            <= 1'b0;
      helper_send_reg         <= 1'b0;
      main_send_reg           <= 1'b0;
      helper_code_reg         <= DAC_CENTRE;
      main_code_reg           <= DAC_CENTRE;
      helper_clamp_run_reg    <= {SAT_W{1'b0}};
      main_clamp_run_reg      <= {SAT_W{1'b0}};
      evt_saturation_reg      <= 1'b0;
      evt_saturation_data_reg <= 32'h0;
    end else begin
      init_reg           <= 1'b0;
      holdover_reg       <= holdover;
      helper_send_reg    <= 1'b0;
      main_send_reg      <= 1'b0;
      evt_saturation_reg <= 1'b0;

      if (init_reg) begin
        helper_send_reg <= 1'b1;
        helper_code_reg <= clamp_code(DAC_CENTRE, cfg_helper_dac_min, cfg_helper_dac_max);
        main_send_reg   <= 1'b1;
        main_code_reg   <= clamp_code(DAC_CENTRE, cfg_main_dac_min, cfg_main_dac_max);
      end

      if (helper_rsp) begin
        helper_send_reg      <= 1'b1;
        helper_code_reg      <= clamp_code(rsp_code, cfg_helper_dac_min, cfg_helper_dac_max);
        helper_clamp_run_reg <= clamp_run_next_helper;
        if (clamp_run_next_helper == SAT_FULL && !helper_sat_level) begin
          evt_saturation_reg      <= 1'b1;
          evt_saturation_data_reg <= SAT_DATA_HELPER;
        end
      end

      if (main_rsp_used) begin
        main_send_reg      <= 1'b1;
        main_code_reg      <= main_rsp_code;
        main_clamp_run_reg <= clamp_run_next_main;
        if (clamp_run_next_main == SAT_FULL && !main_sat_level) begin
          evt_saturation_reg      <= 1'b1;
          evt_saturation_data_reg <= SAT_DATA_MAIN;
        end
      end

      if (holdover_entry) begin
        main_clamp_run_reg <= {SAT_W{1'b0}};
        if (freq_mem_valid_level) begin
          main_send_reg <= 1'b1;
          main_code_reg <= clamp_code(freq_mem_average, cfg_main_dac_min, cfg_main_dac_max);
        end
      end
    end
  end

  sq_servo_freq_mem #(
      .FREQ_MEM_LOG2(FREQ_MEM_LOG2)
  ) freq_mem (
      .clk       (clk),
      .rst       (rst),
      .code_valid(main_rsp_used),
      .code      (main_rsp_code),
      .locked    (locked),
      .valid     (freq_mem_valid_level),
      .average   (freq_mem_average)
  );

  // SPI masters
  sq_spi_dac helper_dac (
      .clk       (clk),
      .rst       (rst),
      .por       (por),
      .code_valid(helper_send_reg),
      .code      (helper_code_reg),
      .sclk      (helper_dac_sclk),
      .mosi      (helper_dac_mosi),
      .cs_n      (helper_dac_cs_n)
  );

  sq_spi_dac main_dac (
      .clk       (clk),
      .rst       (rst),
      .por       (por),
      .code_valid(main_send_reg),
      .code      (main_code_reg),
      .sclk      (main_dac_sclk),
      .mosi      (main_dac_mosi),
      .cs_n      (main_dac_cs_n)
  );

  assign helper_sat          = helper_sat_level;
  assign main_sat            = main_sat_level;
  assign freq_mem_valid      = freq_mem_valid_level;
  assign helper_code         = helper_code_reg;
  assign main_code           = main_code_reg;
  assign freq_mem_code       = freq_mem_average;
  assign evt_saturation      = evt_saturation_reg;
  assign evt_saturation_data = evt_saturation_data_reg;

endmodule
