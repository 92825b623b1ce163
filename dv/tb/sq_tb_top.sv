// Top-level testbench: the block on the plant and SerDes models of sq_tb_loop
`timescale 1ns / 1fs

module sq_tb_top #(
    parameter integer        NUM_PORTS                   = 1,
    parameter integer        DMTD_LOG2N                  = 8,
    parameter integer        PPS_PERIOD_NS               = 64000,
    parameter integer        SYNC_INTERVAL_RESET         = 4096,
    parameter integer        LOG_SYNC_INTERVAL_RESET     = -14,
    parameter integer        ANNOUNCE_INTERVAL_RESET     = 16384,
    parameter integer        LOG_ANNOUNCE_INTERVAL_RESET = -12,
    parameter integer        ANNOUNCE_TIMEOUT_RESET      = 3,
    parameter integer        LINK_TIMER_CYCLES           = 1024,
    parameter         [31:0] HELPER_KP_RESET             = 32'h0010_0000,
    parameter         [31:0] HELPER_KI_RESET             = 32'h0001_0625,
    parameter         [31:0] MAIN_KP_RESET               = 32'h0010_0000,
    parameter         [31:0] MAIN_KI_RESET               = 32'h0001_0625,
    parameter         [31:0] TIME_KP_RESET               = 32'h004C_CCCD,
    parameter         [31:0] TIME_KI_RESET               = 32'h0000_0000,
    parameter         [31:0] SLEW_LIMIT_RESET            = 32'd524287,
    parameter         [31:0] DEGLITCH_THR_RESET          = 32'd512,
    parameter integer        FREQ_MEM_LOG2               = 12
) (
    input logic                 rst_ref,
    input logic [NUM_PORTS-1:0] rst_rx,
    input logic                 rst_dmtd,
    input logic                 rst_por,

    input logic ext_event_in,

    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [11:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pready,
    output logic        s_apb_pslverr,
    output logic        irq,

    input  logic [31:0] s_axis_tdata,
    input  logic [ 3:0] s_axis_tkeep,
    input  logic        s_axis_tlast,
    input  logic        s_axis_tdest,
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,
    output logic [31:0] m_axis_tdata,
    output logic [ 3:0] m_axis_tkeep,
    output logic        m_axis_tlast,
    output logic        m_axis_tdest,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,

    output logic pps_out
);

  logic                    clk_ref;
  logic                    clk_dmtd;
  logic [   NUM_PORTS-1:0] clk_rx;
  logic [20*NUM_PORTS-1:0] serdes_tx_data;
  logic [20*NUM_PORTS-1:0] serdes_rx_data;
  logic [   NUM_PORTS-1:0] serdes_rx_bitslip;
  logic                    main_dac_sclk;
  logic                    main_dac_mosi;
  logic                    main_dac_cs_n;
  logic                    helper_dac_sclk;
  logic                    helper_dac_mosi;
  logic                    helper_dac_cs_n;

  // per-port clock, for resets from Python
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic clk;
    assign clk = clk_rx[p];
  end

  sq_tb_loop #(
      .NUM_PORTS (NUM_PORTS),
      .DMTD_LOG2N(DMTD_LOG2N)
  ) u_loop (
      .clk_ref          (clk_ref),
      .clk_dmtd         (clk_dmtd),
      .clk_rx           (clk_rx),
      .rst_rx           (rst_rx),
      .serdes_tx_data   (serdes_tx_data),
      .serdes_rx_data   (serdes_rx_data),
      .serdes_rx_bitslip(serdes_rx_bitslip),
      .main_dac_sclk    (main_dac_sclk),
      .main_dac_mosi    (main_dac_mosi),
      .main_dac_cs_n    (main_dac_cs_n),
      .helper_dac_sclk  (helper_dac_sclk),
      .helper_dac_mosi  (helper_dac_mosi),
      .helper_dac_cs_n  (helper_dac_cs_n)
  );

  sq_ptp_top #(
      .NUM_PORTS                  (NUM_PORTS),
      .DMTD_LOG2N                 (DMTD_LOG2N),
      .PPS_PERIOD_NS              (PPS_PERIOD_NS),
      .SYNC_INTERVAL_RESET        (SYNC_INTERVAL_RESET),
      .LOG_SYNC_INTERVAL_RESET    (LOG_SYNC_INTERVAL_RESET),
      .ANNOUNCE_INTERVAL_RESET    (ANNOUNCE_INTERVAL_RESET),
      .LOG_ANNOUNCE_INTERVAL_RESET(LOG_ANNOUNCE_INTERVAL_RESET),
      .ANNOUNCE_TIMEOUT_RESET     (ANNOUNCE_TIMEOUT_RESET),
      .LINK_TIMER_CYCLES          (LINK_TIMER_CYCLES),
      .HELPER_KP_RESET            (HELPER_KP_RESET),
      .HELPER_KI_RESET            (HELPER_KI_RESET),
      .MAIN_KP_RESET              (MAIN_KP_RESET),
      .MAIN_KI_RESET              (MAIN_KI_RESET),
      .TIME_KP_RESET              (TIME_KP_RESET),
      .TIME_KI_RESET              (TIME_KI_RESET),
      .SLEW_LIMIT_RESET           (SLEW_LIMIT_RESET),
      .DEGLITCH_THR_RESET         (DEGLITCH_THR_RESET),
      .FREQ_MEM_LOG2              (FREQ_MEM_LOG2)
  ) u_dut (
      .clk_ref          (clk_ref),
      .rst_ref          (rst_ref),
      .clk_rx           (clk_rx),
      .rst_rx           (rst_rx),
      .clk_dmtd         (clk_dmtd),
      .rst_dmtd         (rst_dmtd),
      .rst_por          (rst_por),
      .serdes_tx_data   (serdes_tx_data),
      .serdes_rx_data   (serdes_rx_data),
      .serdes_rx_bitslip(serdes_rx_bitslip),
      .main_dac_sclk    (main_dac_sclk),
      .main_dac_mosi    (main_dac_mosi),
      .main_dac_cs_n    (main_dac_cs_n),
      .helper_dac_sclk  (helper_dac_sclk),
      .helper_dac_mosi  (helper_dac_mosi),
      .helper_dac_cs_n  (helper_dac_cs_n),
      .pps_out          (pps_out),
      .ext_event_in     (ext_event_in),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tdest     (s_axis_tdest),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tdest     (m_axis_tdest),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready)
  );

endmodule
