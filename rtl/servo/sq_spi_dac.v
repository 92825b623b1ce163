// SPI master for one 16-bit oscillator DAC. Each code goes out as a 24-bit
// frame (eight zero bits, then the code MSB first) with sclk at a quarter of
// clk and mosi changing one cycle after its falling edge, and a code that
// arrives during a frame is sent right after it. A domain reset drops the
// queued code but lets a frame in progress run to its end, because the DAC
// would take a cut frame as a code. Only por stops a frame at once.
module sq_spi_dac (
    input wire clk,
    input wire rst,
    input wire por,

    input wire        code_valid,
    input wire [15:0] code,

    output wire sclk,
    output wire mosi,
    output wire cs_n
);

  localparam integer FRAME_BITS = 24;
  localparam integer STEP_W = 7;
  localparam [STEP_W-1:0] LAST_CLOCK_STEP = 7'd96;
  localparam [STEP_W-1:0] CS_RISE_STEP = 7'd98;
  localparam [STEP_W-1:0] GAP_STEPS = 7'd2;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_FRAME = 2'd1;
  localparam [STATE_W-1:0] STATE_GAP = 2'd2;

  reg  [   STATE_W-1:0] state_reg;
  reg  [   STATE_W-1:0] state_next;
  reg  [    STEP_W-1:0] step_reg;
  reg  [    STEP_W-1:0] step_next;
  reg  [FRAME_BITS-1:0] shift_reg;
  reg  [FRAME_BITS-1:0] shift_next;
  reg                   queued_reg;
  reg                   queued_next;
  reg  [          15:0] queued_code_reg;
  reg  [          15:0] queued_code_next;
  reg                   sclk_reg;
  reg                   sclk_next;
  reg                   mosi_reg;
  reg                   mosi_next;
  reg                   cs_n_reg;
  reg                   cs_n_next;

  // step_reg is the step of the current cycle, so its low bits give the
  // phase within the bit of the next one
  wire [    STEP_W-1:0] step_inc = step_reg + 1'b1;

  always @* begin
    state_next       = state_reg;
    step_next        = step_reg;
    shift_next       = shift_reg;
    queued_next      = queued_reg;
    queued_code_next = queued_code_reg;
    sclk_next        = sclk_reg;
    mosi_next        = mosi_reg;
    cs_n_next        = cs_n_reg;

    if (code_valid) begin
      queued_next      = 1'b1;
      queued_code_next = code;
    end

    case (state_reg)
      STATE_IDLE: begin
        if (queued_reg && !rst) begin
          state_next  = STATE_FRAME;
          step_next   = {STEP_W{1'b0}};
          shift_next  = {8'h00, queued_code_reg};
          cs_n_next   = 1'b0;
          sclk_next   = 1'b0;
          mosi_next   = 1'b0;
          queued_next = code_valid;
        end
      end

      STATE_FRAME: begin
        step_next = step_inc;
        if (step_inc <= LAST_CLOCK_STEP) begin
          sclk_next = step_reg[1];
          if (step_reg[1:0] == 2'd1) begin
            mosi_next  = shift_reg[FRAME_BITS-1];
            shift_next = {shift_reg[FRAME_BITS-2:0], 1'b0};
          end
        end else begin
          sclk_next = 1'b0;
        end
        if (step_inc == CS_RISE_STEP) begin
          cs_n_next  = 1'b1;
          mosi_next  = 1'b0;
          step_next  = {STEP_W{1'b0}};
          state_next = STATE_GAP;
        end
      end

      STATE_GAP: begin
        step_next = step_inc;
        if (step_inc >= GAP_STEPS) begin
          state_next = STATE_IDLE;
        end
      end

      default: begin
        state_next = STATE_IDLE;
        cs_n_next  = 1'b1;
        sclk_next  = 1'b0;
      end
    endcase

    if (rst) begin
      queued_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (por) begin
      state_reg       <= STATE_IDLE;
      step_reg        <= {STEP_W{1'b0}};
      shift_reg       <= {FRAME_BITS{1'b0}};
      queued_reg      <= 1'b0;
      queued_code_reg <= 16'h0000;
      sclk_reg        <= 1'b0;
      mosi_reg        <= 1'b0;
      cs_n_reg        <= 1'b1;
    end else begin
      state_reg       <= state_next;
      step_reg        <= step_next;
      shift_reg       <= shift_next;
      queued_reg      <= queued_next;
      queued_code_reg <= queued_code_next;
      sclk_reg        <= sclk_next;
      mosi_reg        <= mosi_next;
      cs_n_reg        <= cs_n_next;
    end
  end

  assign sclk = sclk_reg;
  assign mosi = mosi_reg;
  assign cs_n = cs_n_reg;

endmodule
