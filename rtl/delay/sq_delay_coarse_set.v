// Coarse set of the time of day from a Sync that is out of range.
// The sub-second part of t1 + c_sync + delay - t2 is split into whole seconds
// and a remainder by the restoring divider, the seconds difference is added
// back, and the time of day of the output cycle plus two cycles completes the
// set value, rounded down to the 16 ns grid. The divider also serves the
// asymmetry factor, which the sequencer computes after each commit.
`include "sq_widths.vh"

module sq_delay_coarse_set (
    input wire clk,
    input wire rst,

    input wire [`SQ_DELAY_STATE_W-1:0] state,

    input wire [         65:0] acc,
    input wire [`SQ_SEC_W-1:0] diff_sec,
    input wire [ `SQ_TS_W-1:0] tod,
    input wire                 rec_current,

    // asymmetry factor
    input  wire        factor_start,
    input  wire [31:0] factor_numerator,
    input  wire [31:0] factor_divisor,
    output wire        div_done,
    output wire [31:0] div_quotient,

    output wire                 set_valid,
    output wire [`SQ_SEC_W-1:0] set_sec,
    output wire [ `SQ_NS_W-1:0] set_ns
);

  `include "sq_defs.vh"
  `include "sq_delay_states.vh"

  localparam integer ACC_W = 66;
  localparam integer LOW_W = SQ_NS_W + SQ_FRAC_W;
  localparam [46:0] ONE_SEC_LOW = 47'd65536000000000;
  localparam [LOW_W+1:0] ONE_SEC_LOW_48 = 48'd65536000000000;
  localparam [LOW_W+1:0] TWO_SEC_LOW_48 = 48'd131072000000000;
  localparam [LOW_W+1:0] SET_LEAD_LOW = 48'd2097152;
  localparam integer DIV_BITS = 32;
  localparam integer SET_QUOTIENT_BITS = 20;

  reg                 negative_reg;
  reg  [SQ_SEC_W-1:0] set_quotient_reg;
  reg  [   LOW_W-1:0] set_rem_reg;
  reg  [SQ_SEC_W-1:0] set_offset_sec_reg;
  reg                 set_valid_reg;
  reg  [SQ_SEC_W-1:0] set_sec_reg;
  reg  [ SQ_NS_W-1:0] set_ns_reg;

  reg                 div_start;
  reg  [        46:0] div_rem_init;
  reg  [        31:0] div_low_bits;
  reg  [         5:0] div_count;
  reg  [        46:0] div_divisor;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                div_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        46:0] div_remainder;

  wire [   LOW_W+1:0] set_low_keep;
  wire [   LOW_W+1:0] set_low_less_one;
  wire [   LOW_W+1:0] set_low_less_two;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   LOW_W-1:0] set_low;  // rounded down to 16 ns
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SQ_SEC_W-1:0] set_sec_next;

  // divider operands
  always @(*) begin
    div_start    = factor_start;
    div_rem_init = {15'd0, factor_numerator};
    div_low_bits = 32'd0;
    div_count    = DIV_BITS[5:0];
    div_divisor  = {15'd0, factor_divisor};
    if (state == ST_SET_DIV) begin
      div_start    = 1'b1;
      div_rem_init = {1'b0, acc[ACC_W-1:SET_QUOTIENT_BITS]};
      div_low_bits = {acc[SET_QUOTIENT_BITS-1:0], {(DIV_BITS - SET_QUOTIENT_BITS) {1'b0}}};
      div_count    = SET_QUOTIENT_BITS[5:0];
      div_divisor  = ONE_SEC_LOW;
    end
  end

  sq_delay_div div (
      .clk      (clk),
      .rst      (rst),
      .start    (div_start),
      .rem_init (div_rem_init),
      .low_bits (div_low_bits),
      .bit_count(div_count),
      .divisor  (div_divisor),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  // set value: the remainder plus the time of this cycle plus two cycles
  assign set_low_keep = {2'b00, set_rem_reg} + {2'b00, tod[LOW_W-1:0]} + SET_LEAD_LOW;
  assign set_low_less_one = set_low_keep - ONE_SEC_LOW_48;
  assign set_low_less_two = set_low_keep - TWO_SEC_LOW_48;
  assign set_low = !set_low_less_two[LOW_W+1] ? set_low_less_two[LOW_W-1:0] :
      !set_low_less_one[LOW_W+1] ? set_low_less_one[LOW_W-1:0] : set_low_keep[LOW_W-1:0];
  assign set_sec_next =
      !set_low_less_two[LOW_W+1] ? (set_offset_sec_reg + tod[SQ_TS_W-1:LOW_W] + 48'd2) :
      !set_low_less_one[LOW_W+1] ? (set_offset_sec_reg + tod[SQ_TS_W-1:LOW_W] + 48'd1) :
      (set_offset_sec_reg + tod[SQ_TS_W-1:LOW_W]);

  always @(posedge clk) begin
    if (rst) begin
      negative_reg       <= 1'b0;
      set_quotient_reg   <= 48'd0;
      set_rem_reg        <= {LOW_W{1'b0}};
      set_offset_sec_reg <= 48'd0;
      set_valid_reg      <= 1'b0;
      set_sec_reg        <= 48'd0;
      set_ns_reg         <= 30'd0;
    end else begin
      set_valid_reg <= 1'b0;

      case (state)
        ST_SET_ABS: begin
          negative_reg <= acc[ACC_W-1];
        end

        // floor of a negative value: one second less, remainder from the top
        ST_SET_FLOOR: begin
          if (div_done) begin
            if (!negative_reg) begin
              set_quotient_reg <= {28'd0, div_quotient[19:0]};
              set_rem_reg <= div_remainder[LOW_W-1:0];
            end else if (div_remainder == 47'd0) begin
              set_quotient_reg <= ~{28'd0, div_quotient[19:0]} + 48'd1;
              set_rem_reg <= {LOW_W{1'b0}};
            end else begin
              set_quotient_reg <= ~{28'd0, div_quotient[19:0]};
              set_rem_reg <= ONE_SEC_LOW[LOW_W-1:0] - div_remainder[LOW_W-1:0];
            end
          end
        end

        ST_SET_SEC: begin
          set_offset_sec_reg <= set_quotient_reg - diff_sec;
        end

        ST_SET_OUT: begin
          set_valid_reg <= rec_current;
          set_sec_reg   <= set_sec_next;
          set_ns_reg    <= {set_low[LOW_W-1:20], 4'd0};
        end

        default: begin
        end
      endcase
    end
  end

  assign set_valid = set_valid_reg;
  assign set_sec   = set_sec_reg;
  assign set_ns    = set_ns_reg;

endmodule
