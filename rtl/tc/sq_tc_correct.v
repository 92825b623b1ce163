// Residence time, new correctionField and incremental UDP checksum of one
// event frame. The pipeline starts in the cycle after selection and has the
// new correctionField after five cycles and the checksum after nine. The
// seconds enter as their two low bits, and their difference modulo 4 adds
// whole seconds to the nanoseconds before the 64-bit sums. correctionField
// and checksum enter and leave as frame-bus words, word j holding
// correctionField bytes 2j and 2j+1 with the earlier byte low.
`include "sq_widths.vh"

module sq_tc_correct (
    input wire clk,
    input wire rst,

    input wire                  start,
    input wire                  udp,
    // only bits 1:0 of the seconds enter
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `SQ_TS_W-1:0] egress_ts,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           1:0] ingress_sec,
    input wire [  `SQ_NS_W-1:0] ingress_ns,
    input wire [`SQ_FRAC_W-1:0] ingress_frac,
    input wire [          31:0] tx_delay,
    input wire [          31:0] rx_delay,
    input wire [  `SQ_TI_W-1:0] old_correction,
    input wire [          15:0] old_checksum,

    output wire [`SQ_TI_W-1:0] new_correction,
    output wire [        15:0] new_checksum,
    output wire                residence_valid,
    output wire [`SQ_TI_W-1:0] residence
);

  `include "sq_defs.vh"

  localparam [SQ_TI_W-1:0] CORRECTION_MAX = {1'b0, {(SQ_TI_W - 1) {1'b1}}};
  localparam [SQ_TI_W-1:0] CORRECTION_MIN = {1'b1, {(SQ_TI_W - 1) {1'b0}}};
  localparam integer WORDS = SQ_TI_W / 16;
  localparam integer STAGES = 8;
  localparam integer SPAN_W = SQ_NS_W + 3;
  localparam [SPAN_W-1:0] ONE_SECOND = 33'd1000000000;
  localparam [SPAN_W-1:0] TWO_SECONDS = 33'd2000000000;
  localparam [SPAN_W-1:0] THREE_SECONDS = 33'd3000000000;

  integer                 word;

  wire    [          1:0] egress_sec;
  wire    [  SQ_NS_W-1:0] egress_ns;
  wire    [SQ_FRAC_W-1:0] egress_frac;
  reg     [  SQ_TI_W-1:0] old_value;
  reg     [         15:0] old_sum_terms      [0:WORDS];
  reg     [         18:0] old_sum;

  reg     [   STAGES-1:0] valid_reg;

  // stage 1: differences
  reg     [    SQ_NS_W:0] ns_diff_reg;
  reg     [  SQ_FRAC_W:0] frac_diff_reg;
  reg     [          1:0] sec_diff_reg;
  reg     [         32:0] delay_sum_reg;

  // stage 2: nanoseconds with the whole seconds
  reg     [   SPAN_W-1:0] ns_total_reg;
  reg     [   SPAN_W-1:0] seconds_ns;
  reg     [  SQ_FRAC_W:0] frac_total_reg;
  reg     [         32:0] delay_total_reg;

  // stage 3: time difference
  reg     [  SQ_TI_W-1:0] interval_reg;
  reg     [         32:0] delay_interval_reg;
  wire    [  SQ_TI_W-1:0] frac_extended;

  // stage 4: residence
  reg     [  SQ_TI_W-1:0] residence_reg;

  // stage 5: saturating sum
  wire    [  SQ_TI_W-1:0] sum;
  wire                    overflow_up;
  wire                    overflow_down;
  reg     [  SQ_TI_W-1:0] correction_reg;

  // stages 1 to 9: checksum
  reg     [  SQ_TI_W-1:0] old_value_reg      [    1:4];
  reg     [         15:0] old_checksum_reg   [    1:8];
  reg     [         18:0] old_sum_reg        [    1:6];
  reg     [         17:0] new_sum_reg;
  reg     [         19:0] total_reg;
  reg     [         16:0] fold_reg;
  reg     [         15:0] checksum_reg;
  reg                     udp_reg            [    1:8];
  wire    [         15:0] folded;
  wire    [         15:0] updated;

  assign egress_sec  = egress_ts[SQ_TS_SEC_LSB+:2];
  assign egress_ns   = egress_ts[SQ_TS_NS_LSB+:SQ_NS_W];
  assign egress_frac = egress_ts[SQ_FRAC_W-1:0];

  // big-endian value from frame words, and ~m + ~HC of the old words
  always @* begin
    for (word = 0; word < WORDS; word = word + 1) begin
      old_value[SQ_TI_W-1-16*word-:16] = {old_correction[16*word+:8], old_correction[16*word+8+:8]};
      old_sum_terms[word] = ~{old_correction[16*word+:8], old_correction[16*word+8+:8]};
    end
    old_sum_terms[WORDS] = ~{old_checksum[7:0], old_checksum[15:8]};
    old_sum = 19'd0;
    for (word = 0; word <= WORDS; word = word + 1) begin
      old_sum = old_sum + {3'd0, old_sum_terms[word]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], start};
    end
  end

  // whole seconds between the two times
  always @* begin
    case (sec_diff_reg)
      2'd1: seconds_ns = ONE_SECOND;
      2'd2: seconds_ns = TWO_SECONDS;
      2'd3: seconds_ns = THREE_SECONDS;
      default: seconds_ns = {SPAN_W{1'b0}};
    endcase
  end

  // residence
  assign frac_extended = {{(SQ_TI_W - SQ_FRAC_W - 1) {frac_total_reg[SQ_FRAC_W]}}, frac_total_reg};

  always @(posedge clk) begin
    if (start) begin
      ns_diff_reg   <= {1'b0, egress_ns} - {1'b0, ingress_ns};
      frac_diff_reg <= {1'b0, egress_frac} - {1'b0, ingress_frac};
      sec_diff_reg  <= egress_sec - ingress_sec;
      delay_sum_reg <= {1'b0, tx_delay} + {1'b0, rx_delay};
    end
    if (valid_reg[0]) begin
      ns_total_reg <= {{(SPAN_W - SQ_NS_W - 1) {ns_diff_reg[SQ_NS_W]}}, ns_diff_reg} + seconds_ns;
      frac_total_reg <= frac_diff_reg;
      delay_total_reg <= delay_sum_reg;
    end
    if (valid_reg[1]) begin
      interval_reg <= {{(SQ_TI_W - SPAN_W - 16) {ns_total_reg[SPAN_W-1]}}, ns_total_reg, 16'd0} +
          frac_extended;
      delay_interval_reg <= delay_total_reg;
    end
    if (valid_reg[2]) begin
      residence_reg <= interval_reg + {{(SQ_TI_W - 33) {1'b0}}, delay_interval_reg};
    end
    if (valid_reg[3]) begin
      if (old_value_reg[4] == CORRECTION_MAX || overflow_up) begin
        correction_reg <= CORRECTION_MAX;
      end else if (overflow_down) begin
        correction_reg <= CORRECTION_MIN;
      end else begin
        correction_reg <= sum;
      end
    end
  end

  // signed sum, saturated on overflow
  assign sum = old_value_reg[4] + residence_reg;
  assign overflow_up = !old_value_reg[4][SQ_TI_W-1] && !residence_reg[SQ_TI_W-1] && sum[SQ_TI_W-1];
  assign overflow_down = old_value_reg[4][SQ_TI_W-1] && residence_reg[SQ_TI_W-1] && !sum[SQ_TI_W-1];

  // checksum
  // RFC 1624 update HC' = ~(~HC + ~m + m') in ones' complement, with the
  // old terms summed at the start and the new ones once the sum is known.
  assign folded = fold_reg[15:0] + {15'd0, fold_reg[16]};
  assign updated = ~folded;

  always @(posedge clk) begin
    if (start) begin
      old_value_reg[1]    <= old_value;
      old_checksum_reg[1] <= {old_checksum[7:0], old_checksum[15:8]};
      old_sum_reg[1]      <= old_sum;
      udp_reg[1]          <= udp;
    end
    for (word = 2; word <= 8; word = word + 1) begin
      if (valid_reg[word-2]) begin
        old_checksum_reg[word] <= old_checksum_reg[word-1];
        udp_reg[word]          <= udp_reg[word-1];
      end
    end
    for (word = 2; word <= 4; word = word + 1) begin
      if (valid_reg[word-2]) begin
        old_value_reg[word] <= old_value_reg[word-1];
      end
    end
    for (word = 2; word <= 6; word = word + 1) begin
      if (valid_reg[word-2]) begin
        old_sum_reg[word] <= old_sum_reg[word-1];
      end
    end
    if (valid_reg[4]) begin
      new_sum_reg <= {2'd0, correction_reg[63:48]} + {2'd0, correction_reg[47:32]} +
          {2'd0, correction_reg[31:16]} + {2'd0, correction_reg[15:0]};
    end
    if (valid_reg[5]) begin
      total_reg <= {1'b0, old_sum_reg[6]} + {2'd0, new_sum_reg};
    end
    if (valid_reg[6]) begin
      fold_reg <= {1'b0, total_reg[15:0]} + {13'd0, total_reg[19:16]};
    end
    if (valid_reg[7]) begin
      if (!udp_reg[8] || old_checksum_reg[8] == 16'h0000) begin
        checksum_reg <= old_checksum_reg[8];
      end else if (updated == 16'h0000) begin
        checksum_reg <= 16'hFFFF;
      end else begin
        checksum_reg <= updated;
      end
    end
  end

  // frame words of the results
  genvar index;
  generate
    for (index = 0; index < WORDS; index = index + 1) begin : g_word
      assign new_correction[16*index+:16] = {
        correction_reg[SQ_TI_W-1-16*index-8-:8], correction_reg[SQ_TI_W-1-16*index-:8]
      };
    end
  endgenerate

  assign new_checksum    = {checksum_reg[7:0], checksum_reg[15:8]};
  assign residence_valid = valid_reg[4];
  assign residence       = residence_reg;

endmodule
