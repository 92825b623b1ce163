// Reset from X of the synthesized ordinary clock top, then a few register accesses
`timescale 1ns / 1ps

module sq_gate_reset_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer RELEASE_CYCLES = 4;
  localparam integer RUN_CYCLES = 256;

  reg clk_ref = 1'b0;
  reg clk_rx = 1'b0;
  reg clk_dmtd = 1'b0;
  reg rst_ref = 1'b1;
  reg rst_rx = 1'b1;
  reg rst_dmtd = 1'b1;
  reg rst_por = 1'b1;

  reg        apb_psel = 1'b0;
  reg        apb_penable = 1'b0;
  reg        apb_pwrite = 1'b0;
  reg [11:0] apb_paddr = 12'h000;
  reg [31:0] apb_pwdata = 32'h0000_0000;

  wire [19:0] serdes_tx_data;
  wire        serdes_rx_bitslip;
  wire        main_dac_sclk;
  wire        main_dac_mosi;
  wire        main_dac_cs_n;
  wire        helper_dac_sclk;
  wire        helper_dac_mosi;
  wire        helper_dac_cs_n;
  wire        pps_out;
  wire [31:0] s_apb_prdata;
  wire        s_apb_pready;
  wire        s_apb_pslverr;
  wire        irq;
  wire        s_axis_tready;
  wire [31:0] m_axis_tdata;
  wire [ 3:0] m_axis_tkeep;
  wire        m_axis_tlast;
  wire        m_axis_tdest;
  wire        m_axis_tvalid;

  // clocks
  // The rx clock starts a quarter cycle late and the helper runs 1 ps slow,
  // so no two domains share their edges.
  always #8 clk_ref = ~clk_ref;
  initial begin
    #4;
    forever #8 clk_rx = ~clk_rx;
  end
  always #8.0005 clk_dmtd = ~clk_dmtd;

  sq_ptp_top dut (
      .clk_ref          (clk_ref),
      .rst_ref          (rst_ref),
      .clk_rx           (clk_rx),
      .rst_rx           (rst_rx),
      .clk_dmtd         (clk_dmtd),
      .rst_dmtd         (rst_dmtd),
      .rst_por          (rst_por),
      .serdes_tx_data   (serdes_tx_data),
      .serdes_rx_data   (20'b01010101011010101010),
      .serdes_rx_bitslip(serdes_rx_bitslip),
      .main_dac_sclk    (main_dac_sclk),
      .main_dac_mosi    (main_dac_mosi),
      .main_dac_cs_n    (main_dac_cs_n),
      .helper_dac_sclk  (helper_dac_sclk),
      .helper_dac_mosi  (helper_dac_mosi),
      .helper_dac_cs_n  (helper_dac_cs_n),
      .pps_out          (pps_out),
      .ext_event_in     (1'b0),
      .s_apb_psel       (apb_psel),
      .s_apb_penable    (apb_penable),
      .s_apb_pwrite     (apb_pwrite),
      .s_apb_paddr      (apb_paddr),
      .s_apb_pwdata     (apb_pwdata),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .s_axis_tdata     (32'h0000_0000),
      .s_axis_tkeep     (4'h0),
      .s_axis_tlast     (1'b0),
      .s_axis_tdest     (1'b0),
      .s_axis_tvalid    (1'b0),
      .s_axis_tready    (s_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tdest     (m_axis_tdest),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (1'b1)
  );

  // Every output but the data of a handshake must be known. The read data of
  // APB and the RX stream only count while pready or tvalid is high.
  wire [34:0] control = {
    serdes_tx_data, serdes_rx_bitslip, main_dac_sclk, main_dac_mosi,
    main_dac_cs_n, helper_dac_sclk, helper_dac_mosi, helper_dac_cs_n, pps_out,
    s_apb_pready, s_apb_pslverr, irq, s_axis_tready, m_axis_tvalid
  };

  integer errors = 0;
  integer cycle;

  task check_outputs;
    input integer when;
    begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("cycle %0d: unknown control output %b", when, control);
        end
      end
      if (m_axis_tvalid === 1'b1 && ^{m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tdest} === 1'bx) begin
        errors = errors + 1;
        $display("cycle %0d: unknown RX stream word while tvalid is high", when);
      end
    end
  endtask

  // APB transfers, driven at the falling edge
  task apb_transfer;
    input write;
    input [11:0] address;
    input [31:0] wdata;
    output [31:0] rdata;
    output error;
    begin
      @(negedge clk_ref);
      apb_psel = 1'b1;
      apb_pwrite = write;
      apb_paddr = address;
      apb_pwdata = wdata;
      @(negedge clk_ref);
      apb_penable = 1'b1;
      @(posedge clk_ref);
      while (s_apb_pready !== 1'b1) @(posedge clk_ref);
      rdata = s_apb_prdata;
      error = s_apb_pslverr;
      @(negedge clk_ref);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
    end
  endtask

  task apb_expect;
    input [11:0] address;
    input [31:0] expected;
    reg [31:0] value;
    reg        error;
    begin
      apb_transfer(1'b0, address, 32'h0, value, error);
      if (value !== expected || error !== 1'b0) begin
        errors = errors + 1;
        $display("read 0x%03h: %h, expected %h, pslverr %b", address, value, expected, error);
      end
    end
  endtask

  reg [31:0] unused;
  reg        write_error;

  // All resets are held together for the specified minimum of 8 cycles of the
  // slowest clock. The power-on reset is released first, and the domain resets
  // 4 cycles later, each at a falling edge of its own clock.
  initial begin
    #1;
    if (^control !== 1'bx) begin
      errors = errors + 1;
      $display("control outputs known before any clock edge, so nothing starts from X");
    end
    repeat (RESET_CYCLES) @(posedge clk_dmtd);
    @(negedge clk_dmtd) rst_por = 1'b0;
    repeat (RELEASE_CYCLES) @(posedge clk_dmtd);
    @(negedge clk_dmtd) rst_dmtd = 1'b0;
    @(negedge clk_rx) rst_rx = 1'b0;
    @(negedge clk_ref);
    if (s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0 || s_apb_pready !== 1'b0) begin
      errors = errors + 1;
      $display("in reset: tready %b tvalid %b pready %b", s_axis_tready, m_axis_tvalid,
               s_apb_pready);
    end
    check_outputs(-1);
    rst_ref = 1'b0;

    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk_ref);
      check_outputs(cycle);
    end

    // ID, BUILD (one port, DDMTD divisor 2^14) and a read-back of TOD_SET_SEC_LO
    apb_expect(12'h000, 32'h5351_0100);
    apb_expect(12'h004, 32'h0000_0E01);
    apb_transfer(1'b1, 12'h054, 32'hA5C3_3C5A, unused, write_error);
    if (write_error !== 1'b0) begin
      errors = errors + 1;
      $display("write 0x054: pslverr %b", write_error);
    end
    apb_expect(12'h054, 32'hA5C3_3C5A);

    if (errors == 0) begin
      $display("PASS: control outputs known from the end of reset for %0d cycles, registers read back",
               RUN_CYCLES);
    end else begin
      $display("FAIL: %0d checks with unknown outputs", errors);
    end
    $finish;
  end

endmodule
