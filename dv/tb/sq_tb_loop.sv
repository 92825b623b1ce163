// Plant and SerDes models, the top of the model self-tests and the clock side of sq_tb_top
`timescale 1ns / 1fs

module sq_tb_loop #(
    parameter integer NUM_PORTS  = 1,
    parameter integer DMTD_LOG2N = 8
) (
    output logic                    clk_ref,
    output logic                    clk_dmtd,
    output logic [   NUM_PORTS-1:0] clk_rx,
    input  logic [   NUM_PORTS-1:0] rst_rx,
    input  logic [20*NUM_PORTS-1:0] serdes_tx_data,
    output logic [20*NUM_PORTS-1:0] serdes_rx_data,
    input  logic [   NUM_PORTS-1:0] serdes_rx_bitslip,
    input  logic                    main_dac_sclk,
    input  logic                    main_dac_mosi,
    input  logic                    main_dac_cs_n,
    input  logic                    helper_dac_sclk,
    input  logic                    helper_dac_mosi,
    input  logic                    helper_dac_cs_n
);

  logic [63:0] ref_time_fs;

  sq_tb_serdes #(
      .NUM_PORTS(NUM_PORTS)
  ) u_serdes (
      .clk_ref          (clk_ref),
      .clk_rx           (clk_rx),
      .rst_rx           (rst_rx),
      .ref_time_fs      (ref_time_fs),
      .serdes_tx_data   (serdes_tx_data),
      .serdes_rx_data   (serdes_rx_data),
      .serdes_rx_bitslip(serdes_rx_bitslip)
  );

  sq_tb_plant #(
      .NUM_PORTS (NUM_PORTS),
      .DMTD_LOG2N(DMTD_LOG2N)
  ) u_plant (
      .clk_ref        (clk_ref),
      .clk_dmtd       (clk_dmtd),
      .clk_rx         (clk_rx),
      .ref_time_fs    (ref_time_fs),
      .main_dac_sclk  (main_dac_sclk),
      .main_dac_mosi  (main_dac_mosi),
      .main_dac_cs_n  (main_dac_cs_n),
      .helper_dac_sclk(helper_dac_sclk),
      .helper_dac_mosi(helper_dac_mosi),
      .helper_dac_cs_n(helper_dac_cs_n)
  );

endmodule
