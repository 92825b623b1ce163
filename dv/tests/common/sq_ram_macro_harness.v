// Testbench harness for sq_ram_2p built from SRAM macros
module sq_ram_macro_harness #(
    parameter integer SINGLE_WIDTH = 32
) (
    input  wire                    clk_a,
    input  wire                    clk_b,
    // one macro, 1024 x 32, or 1024 x 16 with SINGLE_WIDTH = 16
    input  wire                    single_wr_en,
    input  wire [             9:0] single_wr_addr,
    input  wire [SINGLE_WIDTH-1:0] single_wr_data,
    input  wire                    single_rd_en,
    input  wire [             9:0] single_rd_addr,
    output wire [SINGLE_WIDTH-1:0] single_rd_data,
    // two by two macros, 2048 x 40
    input  wire                    tiled_wr_en,
    input  wire [            10:0] tiled_wr_addr,
    input  wire [            39:0] tiled_wr_data,
    input  wire                    tiled_rd_en,
    input  wire [            10:0] tiled_rd_addr,
    output wire [            39:0] tiled_rd_data
);

  sq_ram_2p #(
      .WIDTH (SINGLE_WIDTH),
      .ADDR_W(10)
  ) single_inst (
      .wr_clk (clk_a),
      .wr_en  (single_wr_en),
      .wr_addr(single_wr_addr),
      .wr_data(single_wr_data),
      .rd_clk (clk_b),
      .rd_en  (single_rd_en),
      .rd_addr(single_rd_addr),
      .rd_data(single_rd_data)
  );

  sq_ram_2p #(
      .WIDTH (40),
      .ADDR_W(11)
  ) tiled_inst (
      .wr_clk (clk_a),
      .wr_en  (tiled_wr_en),
      .wr_addr(tiled_wr_addr),
      .wr_data(tiled_wr_data),
      .rd_clk (clk_b),
      .rd_en  (tiled_rd_en),
      .rd_addr(tiled_rd_addr),
      .rd_data(tiled_rd_data)
  );

endmodule
