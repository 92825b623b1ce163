// Clock and oscillator plant for the top-level testbench
`timescale 1ns / 1fs

module sq_tb_plant #(
    parameter integer NUM_PORTS  = 1,
    parameter integer DMTD_LOG2N = 8
) (
    output logic                 clk_ref,
    output logic                 clk_dmtd,
    output logic [NUM_PORTS-1:0] clk_rx,
    output logic [         63:0] ref_time_fs,

    input logic main_dac_sclk,
    input logic main_dac_mosi,
    input logic main_dac_cs_n,
    input logic helper_dac_sclk,
    input logic helper_dac_mosi,
    input logic helper_dac_cs_n
);

  localparam real NOMINAL_HALF_FS = 8.0e6;
  localparam real PPM_PER_CODE = 20.0 / 65536.0;
  localparam longint CYCLE_FS = 64'd16000000;
  localparam logic [15:0] DAC_POWER_UP_CODE = 16'd32768;

  // knobs set from Python
  logic signed [63:0] main_offset_ppt  /* verilator public_flat_rw */;
  logic signed [63:0] helper_offset_ppt  /* verilator public_flat_rw */;
  logic signed [63:0] far_phase_fs  /* verilator public_flat_rw */;
  logic signed [63:0] rx_phase_fs[NUM_PORTS]  /* verilator public_flat_rw */;
  logic [NUM_PORTS-1:0] rx_locked  /* verilator public_flat_rw */;
  logic signed [63:0] rx_free_ppt  /* verilator public_flat_rw */;
  logic [63:0] noise_sigma_fs  /* verilator public_flat_rw */;
  logic [63:0] noise_seed  /* verilator public_flat_rw */;

  // observations read from Python
  logic [15:0] main_dac_code  /* verilator public_flat_rw */;
  logic [15:0] helper_dac_code  /* verilator public_flat_rw */;
  logic [31:0] main_dac_frames  /* verilator public_flat_rw */;
  logic [31:0] helper_dac_frames  /* verilator public_flat_rw */;
  logic [31:0] spi_violations  /* verilator public_flat_rw */;
  logic [31:0] main_dac_violations;
  logic [31:0] helper_dac_violations;
  logic [63:0] ref_cycles  /* verilator public_flat_rw */;
  logic signed [63:0] rx_last_noise_fs[NUM_PORTS]  /* verilator public_flat_rw */;

  initial begin
    main_offset_ppt = 0;
    helper_offset_ppt = 0;
    far_phase_fs = 0;
    rx_locked = '0;
    rx_free_ppt = 64'sd50000000;
    noise_sigma_fs = 0;
    noise_seed = 64'h9e3779b97f4a7c15;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_phase_fs[p] = 0;
      rx_last_noise_fs[p] = 0;
    end
    ref_cycles = 0;
  end

  // +sq_plant_start_fs=<n> moves every clk_ref and clk_dmtd edge n fs later,
  // to show that a test does not hang on the phase of the clock grid
  function automatic longint start_shift_fs();
    longint shift;
    if (!$value$plusargs("sq_plant_start_fs=%d", shift)) shift = 0;
    return shift;
  endfunction

  function automatic real code_ppm(input logic [15:0] code);
    return (real'(code) - 32768.0) * PPM_PER_CODE;
  endfunction

  // main VCXO
  // Each half period is accumulated in real femtoseconds and only the wait is
  // rounded, because rounding every half period to 1 fs would bias the
  // frequency by about 60 ppb. The first half period is taken at time zero,
  // which can come before the DAC model has loaded its power-up code, so that
  // one uses the power-up code itself.
  real ref_edge_fs;
  longint ref_now_fs;

  initial begin
    real scale;
    longint next_fs;
    logic [15:0] code;
    longint shift;
    shift = start_shift_fs();
    clk_ref = 1'b0;
    ref_edge_fs = 0.0;
    ref_now_fs = 0;
    code = DAC_POWER_UP_CODE;
    forever begin
      scale = 1.0 + real'(main_offset_ppt) * 1.0e-12 + code_ppm(code) * 1.0e-6;
      ref_edge_fs = ref_edge_fs + NOMINAL_HALF_FS / scale;
      next_fs = longint'(ref_edge_fs) + shift;
      #(real'(next_fs - ref_now_fs) * 1.0e-6);
      ref_now_fs = next_fs;
      clk_ref = ~clk_ref;
      code = main_dac_code;
    end
  end

  always @(posedge clk_ref) ref_cycles <= ref_cycles + 1;

  assign ref_time_fs = ref_now_fs;

  // helper oscillator
  real dmtd_edge_fs;
  longint dmtd_now_fs;

  initial begin
    real scale;
    longint next_fs;
    real nominal_half;
    logic [15:0] code;
    longint shift;
    shift = start_shift_fs();
    nominal_half = NOMINAL_HALF_FS * real'((1 << DMTD_LOG2N) + 1) / real'(1 << DMTD_LOG2N);
    clk_dmtd = 1'b0;
    dmtd_edge_fs = 0.0;
    dmtd_now_fs = 0;
    code = DAC_POWER_UP_CODE;
    forever begin
      scale = 1.0 + real'(helper_offset_ppt) * 1.0e-12 + code_ppm(code) * 1.0e-6;
      dmtd_edge_fs = dmtd_edge_fs + nominal_half / scale;
      next_fs = longint'(dmtd_edge_fs) + shift;
      #(real'(next_fs - dmtd_now_fs) * 1.0e-6);
      dmtd_now_fs = next_fs;
      clk_dmtd = ~clk_dmtd;
      code = helper_dac_code;
    end
  end

  // white phase noise, xorshift64* and Box-Muller
  logic [63:0] noise_state;
  logic noise_seeded = 1'b0;

  function automatic real uniform_open();
    logic [63:0] x;
    x = noise_state;
    x = x ^ (x >> 12);
    x = x ^ (x << 25);
    x = x ^ (x >> 27);
    noise_state = x;
    x = x * 64'h2545f4914f6cdd1d;
    return (real'(x >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic longint gaussian_fs();
    real u1, u2;
    if (!noise_seeded) begin
      noise_state  = (noise_seed == 0) ? 64'h1 : noise_seed;
      noise_seeded = 1'b1;
    end
    u1 = uniform_open();
    u2 = uniform_open();
    return longint'(real'(noise_sigma_fs) * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2));
  endfunction

  // recovered clocks
  // While locked, rising edges sit on the far-end grid shifted by the link
  // phase, one noise sample per edge. While unlocked the CDR free-runs at
  // rx_free_ppt off nominal. Relocking waits for the first grid slot at least
  // half a cycle after the last edge so no runt pulse is produced.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx
    longint now_fs;
    initial begin
      longint last_rise_fs;
      longint rise_fs;
      longint base_fs;
      longint slot;
      longint noise;
      clk_rx[p] = 1'b0;
      now_fs = 0;
      last_rise_fs = 0;
      forever begin
        if (rx_locked[p]) begin
          base_fs = far_phase_fs + rx_phase_fs[p];
          slot = (last_rise_fs + CYCLE_FS / 2 - base_fs) / CYCLE_FS;
          if (base_fs + slot * CYCLE_FS < last_rise_fs + CYCLE_FS / 2) slot = slot + 1;
          noise = (noise_sigma_fs == 0) ? 0 : gaussian_fs();
          if (noise > 4000000) noise = 4000000;
          if (noise < -4000000) noise = -4000000;
          rise_fs = base_fs + slot * CYCLE_FS + noise;
          rx_last_noise_fs[p] = noise;
        end else begin
          rise_fs = last_rise_fs + longint'(16.0e6 / (1.0 + real'(rx_free_ppt) * 1.0e-12));
          rx_last_noise_fs[p] = 0;
        end
        if (rise_fs <= now_fs) rise_fs = now_fs + 1;
        #(real'(rise_fs - now_fs) * 1.0e-6);
        now_fs = rise_fs;
        clk_rx[p] = 1'b1;
        last_rise_fs = rise_fs;
        #(8.0);
        now_fs = now_fs + CYCLE_FS / 2;
        clk_rx[p] = 1'b0;
      end
    end
  end

  // SPI DAC receivers
  sq_tb_spi_dac #(
      .POWER_UP_CODE(DAC_POWER_UP_CODE)
  ) u_main_dac (
      .sclk      (main_dac_sclk),
      .mosi      (main_dac_mosi),
      .cs_n      (main_dac_cs_n),
      .code      (main_dac_code),
      .frames    (main_dac_frames),
      .violations(main_dac_violations)
  );

  sq_tb_spi_dac #(
      .POWER_UP_CODE(DAC_POWER_UP_CODE)
  ) u_helper_dac (
      .sclk      (helper_dac_sclk),
      .mosi      (helper_dac_mosi),
      .cs_n      (helper_dac_cs_n),
      .code      (helper_dac_code),
      .frames    (helper_dac_frames),
      .violations(helper_dac_violations)
  );

  assign spi_violations = main_dac_violations + helper_dac_violations;

endmodule
