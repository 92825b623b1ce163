// Testbench that makes its own clocks, with white phase noise on clk_rx
module sq_dmtd_noise_tb #(
    parameter integer DMTD_LOG2N = 14,
    parameter longint REF_START_FS = 100_000_001,
    parameter longint HELPER_START_FS = 100_012_346
) (
    input wire rst_ref,
    input wire por_ref,
    input wire rst_dmtd,
    input wire por_dmtd,

    input wire [15:0] cfg_deglitch_thr,

    input wire [63:0] seed0,
    input wire [63:0] seed1,
    input wire [31:0] sigma0_fs,
    input wire [31:0] sigma1_fs,
    input wire [31:0] delay0_fs,
    input wire [31:0] delay1_fs,
    input wire [ 1:0] rx_flip,

    output logic clk_ref,
    output logic clk_dmtd,
    output wire  clk_rx0,
    output wire  clk_rx1,
    output wire  any_event,

    output wire [             2:0] tag_valid,
    output wire [3*DMTD_LOG2N-1:0] tag,
    output wire [             2:0] glitch,
    output wire [             2:0] lost,
    output wire [             1:0] phase_valid,
    output wire [2*DMTD_LOG2N-1:0] phase,
    output wire [             1:0] phase_ok,
    output wire [             2:0] evt_glitch,
    output wire [             2:0] evt_channel_lost
);

  localparam longint CYCLE_FS = 16_000_000;
  localparam longint HALF_FS = CYCLE_FS / 2;
  localparam longint N = 1 << DMTD_LOG2N;
  localparam longint HELPER_NUM = CYCLE_FS * (N + 1);

  // Irwin-Hall sum of twelve 16-bit uniforms from xorshift64, so the Python
  // model can repeat every edge exactly with integer arithmetic.
  function automatic longint noise_fs(inout logic [63:0] state, input longint sigma);
    longint sum;
    sum = 0;
    for (int i = 0; i < 3; i++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      for (int j = 0; j < 4; j++) begin
        sum = sum + longint'(state[16*j+:16]);
      end
    end
    return ((sum - 393210) * sigma) >>> 16;
  endfunction

  task automatic wait_until(inout longint now, input longint t);
    #(real'(t - now) * 1.0e-6);
    now = t;
  endtask

  // reference clock on odd femtoseconds
  initial begin
    longint now;
    now = 0;
    clk_ref = 1'b0;
    wait_until(now, REF_START_FS);
    forever begin
      clk_ref = ~clk_ref;
      wait_until(now, now + HALF_FS);
    end
  end

  // Helper edges follow the exact fractional period, rounded down to even
  // femtoseconds, so they never meet an edge of the sampled clocks.
  initial begin
    longint now;
    longint k;
    now = 0;
    clk_dmtd = 1'b0;
    for (k = 0;; k++) begin
      wait_until(now, HELPER_START_FS + 2 * ((k * HELPER_NUM) / (4 * N)));
      clk_dmtd = ~clk_dmtd;
    end
  end

  // recovered clocks, inputs read once after cocotb has set them
  wire [1:0] generated_rx;

  for (genvar p = 0; p < 2; p++) begin : g_rx
    logic level;

    assign generated_rx[p] = level;

    initial begin
      longint now;
      longint rise;
      longint sigma;
      longint delay;
      logic [63:0] state;
      now   = 0;
      level = 1'b0;
      wait_until(now, REF_START_FS / 2);
      state = (p == 0) ? seed0 : seed1;
      sigma = (p == 0) ? longint'(sigma0_fs) : longint'(sigma1_fs);
      delay = (p == 0) ? longint'(delay0_fs) : longint'(delay1_fs);
      for (longint k = 0;; k++) begin
        rise = (REF_START_FS + delay + k * CYCLE_FS + noise_fs(state, sigma)) | 1;
        if (rise <= now) rise = now + 2;
        wait_until(now, rise);
        level = 1'b1;
        wait_until(now, rise + HALF_FS);
        level = 1'b0;
      end
    end
  end

  assign clk_rx0   = generated_rx[0] ^ rx_flip[0];
  assign clk_rx1   = generated_rx[1] ^ rx_flip[1];
  assign any_event = |{tag_valid, phase_valid, evt_glitch, evt_channel_lost};

  sq_dmtd_tb #(
      .DMTD_LOG2N(DMTD_LOG2N)
  ) bench (
      .clk_ref         (clk_ref),
      .rst_ref         (rst_ref),
      .por_ref         (por_ref),
      .clk_dmtd        (clk_dmtd),
      .rst_dmtd        (rst_dmtd),
      .por_dmtd        (por_dmtd),
      .clk_rx0         (clk_rx0),
      .clk_rx1         (clk_rx1),
      .cfg_deglitch_thr(cfg_deglitch_thr),
      .tag_valid       (tag_valid),
      .tag             (tag),
      .glitch          (glitch),
      .lost            (lost),
      .phase_valid     (phase_valid),
      .phase           (phase),
      .phase_ok        (phase_ok),
      .evt_glitch      (evt_glitch),
      .evt_channel_lost(evt_channel_lost)
  );

endmodule
