// Timestamp differences, interval conversion, round trip and delay.
// A difference is kept in split seconds, nanoseconds and fraction until its
// seconds are known to be in range, and only then converted to 2^-16 ns
// with the sequential multiplier. Everything else goes through one shared
// 66-bit adder, one add a step, and one split subtractor for the timestamp
// pairs, both steered by the sequencer state.
`include "sq_widths.vh"

module sq_delay_arith (
    input wire clk,
    input wire rst,

    input wire [`SQ_DELAY_STATE_W-1:0] state,

    // record in work
    input wire [`SQ_SEC_W-1:0] rec_master_sec,
    input wire [`SQ_NS_W-1:0] rec_master_ns,
    input wire [`SQ_SEC_W-1:0] rec_slave_sec,
    input wire [`SQ_NS_W-1:0] rec_slave_ns,
    input wire [15:0] rec_slave_frac,
    input wire [`SQ_TI_W-1:0] rec_correction,

    // its port
    input wire [`SQ_SEC_W-1:0] sync_t1_sec,
    input wire [ `SQ_NS_W-1:0] sync_t1_ns,
    input wire [`SQ_SEC_W-1:0] sync_t2_sec,
    input wire [ `SQ_NS_W-1:0] sync_t2_ns,
    input wire [         15:0] sync_t2_frac,
    input wire [ `SQ_TI_W-1:0] sync_correction,
    input wire [         63:0] sync_interval,
    input wire                 port_delay_valid,
    input wire [ `SQ_TI_W-1:0] port_delay,
    input wire [         31:0] port_factor,
    input wire [         31:0] tx_local,
    input wire [         31:0] rx_local,
    input wire [         31:0] tx_peer,
    input wire [         31:0] rx_peer,
    input wire [         31:0] cfg_rt_limit,

    output wire [`SQ_SEC_W-1:0] diff_sec,
    output wire [65:0] acc,
    output wire [63:0] sample,
    output wire [63:0] interval,
    output wire [`SQ_TI_W-1:0] delay_next,

    // checks
    output wire diff_in_range,
    output wire master_ordered,
    output wire slave_ordered,
    output wire within_one_ms,
    output wire rt_positive,
    output wire rt_limit_ok,
    output wire mul_done
);

  `include "sq_delay_states.vh"

  localparam integer ACC_W = 66;
  localparam signed [47:0] RANGE_SEC = 48'sd140000;
  localparam [31:0] NS_PER_SEC_32 = 32'd1000000000;
  localparam signed [ACC_W-1:0] ONE_MS_LOW = 66'sd65536000000;

  reg         [`SQ_SEC_W-1:0] diff_sec_reg;
  reg         [         31:0] diff_ns_reg;
  reg         [         16:0] diff_frac_reg;
  reg         [`SQ_SEC_W-1:0] prev_sec_reg;
  reg         [         31:0] prev_ns_reg;
  reg         [         16:0] prev_frac_reg;
  reg         [    ACC_W-1:0] acc_reg;
  reg         [         63:0] sample_reg;
  reg         [         33:0] fixed_reg;

  reg                         mul_start;
  reg         [         63:0] mul_a;
  reg         [         31:0] mul_b;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        mul_busy;
  wire        [         95:0] mul_product;
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [`SQ_SEC_W-1:0] split_sec_a;
  reg         [`SQ_SEC_W-1:0] split_sec_b;
  reg         [         31:0] split_ns_a;
  reg         [         31:0] split_ns_b;
  reg         [         16:0] split_frac_a;
  reg         [         16:0] split_frac_b;
  wire        [`SQ_SEC_W-1:0] split_sec;
  wire        [         31:0] split_ns;
  wire        [         16:0] split_frac;

  reg         [    ACC_W-1:0] add_a;
  reg         [    ACC_W-1:0] add_b;
  reg                         add_subtract;
  wire        [    ACC_W-1:0] add_sum;

  wire signed [`SQ_SEC_W-1:0] diff_sec_signed;
  wire signed [    ACC_W-1:0] acc_signed;
  wire signed [         63:0] sample_signed;
  wire        [    ACC_W-1:0] diff_ns_ext;
  wire        [    ACC_W-1:0] diff_frac_ext;
  wire        [    ACC_W-1:0] rec_correction_ext;
  wire        [    ACC_W-1:0] sync_correction_ext;
  wire        [    ACC_W-1:0] sync_interval_ext;
  wire        [    ACC_W-1:0] delay_ext;

  // operands
  assign diff_sec_signed = diff_sec_reg;
  assign acc_signed = acc_reg;
  assign sample_signed = sample_reg;
  assign diff_ns_ext = {{(ACC_W - 32) {diff_ns_reg[31]}}, diff_ns_reg};
  assign diff_frac_ext = {{(ACC_W - 17) {diff_frac_reg[16]}}, diff_frac_reg};
  assign rec_correction_ext = {{(ACC_W - 64) {rec_correction[63]}}, rec_correction};
  assign sync_correction_ext = {{(ACC_W - 64) {sync_correction[63]}}, sync_correction};
  assign sync_interval_ext = {{(ACC_W - 64) {sync_interval[63]}}, sync_interval};
  assign delay_ext = port_delay_valid ? {{(ACC_W - 64) {port_delay[63]}}, port_delay} :
      {ACC_W{1'b0}};

  // checks
  assign diff_in_range = (diff_sec_signed >= -RANGE_SEC) && (diff_sec_signed <= RANGE_SEC);
  assign master_ordered = {rec_master_sec, rec_master_ns} > {sync_t1_sec, sync_t1_ns};
  assign slave_ordered = {rec_slave_sec, rec_slave_ns, rec_slave_frac} >=
      {sync_t2_sec, sync_t2_ns, sync_t2_frac};
  assign within_one_ms = (acc_signed <= ONE_MS_LOW) && (acc_signed >= -ONE_MS_LOW);
  assign rt_positive = (sample_signed > 64'sd0);
  assign rt_limit_ok = sample_reg < {16'd0, cfg_rt_limit, 16'd0};

  // split difference a - b, shared by every timestamp pair
  always @(*) begin
    split_sec_a  = rec_slave_sec;
    split_sec_b  = rec_master_sec;
    split_ns_a   = {2'b00, rec_slave_ns};
    split_ns_b   = {2'b00, rec_master_ns};
    split_frac_a = {1'b0, rec_slave_frac};
    split_frac_b = 17'd0;
    case (state)
      ST_A_PREV: begin
        split_sec_a  = sync_t2_sec;
        split_sec_b  = sync_t1_sec;
        split_ns_a   = {2'b00, sync_t2_ns};
        split_ns_b   = {2'b00, sync_t1_ns};
        split_frac_a = {1'b0, sync_t2_frac};
      end
      ST_A_DIFF: begin
        split_sec_a  = prev_sec_reg;
        split_sec_b  = diff_sec_reg;
        split_ns_a   = prev_ns_reg;
        split_ns_b   = diff_ns_reg;
        split_frac_a = prev_frac_reg;
        split_frac_b = diff_frac_reg;
      end
      ST_D_DIFF: begin
        split_sec_a  = rec_master_sec;
        split_sec_b  = rec_slave_sec;
        split_ns_a   = {2'b00, rec_master_ns};
        split_ns_b   = {2'b00, rec_slave_ns};
        split_frac_a = 17'd0;
        split_frac_b = {1'b0, rec_slave_frac};
      end
      default: begin
      end
    endcase
  end

  assign split_sec  = split_sec_a - split_sec_b;
  assign split_ns   = split_ns_a - split_ns_b;
  assign split_frac = split_frac_a - split_frac_b;

  // One adder serves every step of a record. The set path relies on a
  // fraction below 2^16 in ST_SET_SPLIT, which ST_SET_DIFF guarantees.
  always @(*) begin
    add_a        = acc_reg;
    add_b        = {ACC_W{1'b0}};
    add_subtract = 1'b0;
    case (state)
      ST_S_MUL, ST_A_MUL, ST_D_MUL: begin
        add_a = mul_product[ACC_W-1:0];
        add_b = diff_ns_ext;
      end
      ST_S_INTERVAL, ST_A_INTERVAL, ST_D_INTERVAL: begin
        add_a = {acc_reg[ACC_W-17:0], 16'd0};
        add_b = diff_frac_ext;
      end
      ST_S_OFF_CORR, ST_D_RT_CDRESP: begin
        add_b        = rec_correction_ext;
        add_subtract = 1'b1;
      end
      ST_S_OFF_DELAY: begin
        add_b        = {2'b00, port_delay};
        add_subtract = 1'b1;
      end
      ST_SET_SPLIT: begin
        add_a        = rec_correction_ext;
        add_b        = {diff_ns_ext[ACC_W-17:0], diff_frac_reg[15:0]};
        add_subtract = 1'b1;
      end
      ST_SET_SUM: begin
        add_b = delay_ext;
      end
      ST_SET_ABS: begin
        add_a        = {ACC_W{1'b0}};
        add_b        = acc_reg;
        add_subtract = 1'b1;
      end
      ST_D_RT_SYNC: begin
        add_b = sync_interval_ext;
      end
      ST_D_RT_CSYNC: begin
        add_b        = sync_correction_ext;
        add_subtract = 1'b1;
      end
      ST_D_FIBER: begin
        add_a        = {{2{sample_reg[63]}}, sample_reg};
        add_b        = {32'd0, fixed_reg};
        add_subtract = 1'b1;
      end
      ST_D_DELAY_PEER: begin
        add_b = {34'd0, tx_peer};
      end
      ST_D_DELAY_LOCAL: begin
        add_b = {34'd0, rx_local};
      end
      default: begin
      end
    endcase
  end

  assign add_sum = add_a + (add_b ^ {ACC_W{add_subtract}}) + {{(ACC_W - 1) {1'b0}}, add_subtract};

  // seconds to nanoseconds, or the fiber split by the asymmetry factor
  always @(*) begin
    mul_start = 1'b0;
    mul_a = {{16{diff_sec_reg[47]}}, diff_sec_reg};
    mul_b = NS_PER_SEC_32;
    case (state)
      ST_S_RANGE, ST_A_RANGE, ST_D_RANGE: begin
        mul_start = diff_in_range;
      end
      ST_D_FMUL: begin
        mul_start = 1'b1;
        mul_a = acc_reg[63:0];
        mul_b = port_factor;
      end
      default: begin
      end
    endcase
  end

  sq_delay_mul mul (
      .clk    (clk),
      .rst    (rst),
      .start  (mul_start),
      .a      (mul_a),
      .b      (mul_b),
      .busy   (mul_busy),
      .done   (mul_done),
      .product(mul_product)
  );

  always @(posedge clk) begin
    if (rst) begin
      diff_sec_reg  <= 48'd0;
      diff_ns_reg   <= 32'd0;
      diff_frac_reg <= 17'd0;
      prev_sec_reg  <= 48'd0;
      prev_ns_reg   <= 32'd0;
      prev_frac_reg <= 17'd0;
      acc_reg       <= {ACC_W{1'b0}};
      sample_reg    <= 64'd0;
      fixed_reg     <= 34'd0;
    end else begin
      case (state)
        // t2 - t1, t4 - t3, and (t2p - t1p) - (t2 - t1)
        ST_S_DIFF, ST_SET_DIFF, ST_A_DIFF, ST_D_DIFF: begin
          diff_sec_reg  <= split_sec;
          diff_ns_reg   <= split_ns;
          diff_frac_reg <= split_frac;
        end

        ST_A_PREV: begin
          prev_sec_reg  <= split_sec;
          prev_ns_reg   <= split_ns;
          prev_frac_reg <= split_frac;
        end

        // interval conversion
        ST_S_MUL, ST_A_MUL, ST_D_MUL: begin
          if (mul_done) begin
            acc_reg <= add_sum;
          end
        end

        ST_S_INTERVAL, ST_A_INTERVAL, ST_D_INTERVAL: begin
          acc_reg <= add_sum;
        end

        // offset
        ST_S_OFF_CORR: begin
          acc_reg <= add_sum;
        end

        ST_S_OFF_DELAY: begin
          sample_reg <= add_sum[63:0];
        end

        // c_sync + delay - (t2 - t1), without the seconds
        ST_SET_SPLIT, ST_SET_SUM: begin
          acc_reg <= add_sum;
        end

        ST_SET_ABS: begin
          if (acc_reg[ACC_W-1]) begin
            acc_reg <= add_sum;
          end
        end

        // round trip
        ST_D_RT_SYNC, ST_D_RT_CSYNC: begin
          acc_reg <= add_sum;
        end

        ST_D_RT_CDRESP: begin
          sample_reg <= add_sum[63:0];
        end

        // delay
        ST_D_FIXED: begin
          fixed_reg <= {2'b00, tx_local} + {2'b00, rx_local} + {2'b00, tx_peer} + {2'b00, rx_peer};
        end

        ST_D_FIBER: begin
          acc_reg <= add_sum;
        end

        ST_D_FWAIT: begin
          if (mul_done) begin
            acc_reg <= {{2{mul_product[95]}}, mul_product[95:32]};
          end
        end

        ST_D_DELAY_PEER: begin
          acc_reg <= add_sum;
        end

        default: begin
        end
      endcase
    end
  end

  assign diff_sec = diff_sec_reg;
  assign acc = acc_reg;
  assign sample = sample_reg;
  assign interval = add_sum[63:0];
  assign delay_next = add_sum[63:0];

endmodule
