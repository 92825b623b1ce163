// Two-port RAM, one write port and one registered read port.
// Simulation and small arrays use the behavioral array. With SQ_SRAM_MACROS
// defined, arrays over 4,096 bits are built from SG13G2 two-port macros, port
// A writing and port B reading. An array of up to 1024 words of up to 16 bits
// takes one 1024 x 16 macro, and every other one is tiled in depth and width
// from 1024 x 32 macros.
module sq_ram_2p #(
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 10
) (
    input  wire              wr_clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam integer DEPTH = 1 << ADDR_W;

`ifdef SQ_SRAM_MACROS
  localparam integer MAX_FLOP_BITS = 4096;
  localparam integer USE_MACROS = (WIDTH * DEPTH > MAX_FLOP_BITS) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS == 0) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge wr_clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      always @(posedge rd_clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      localparam integer MACRO_ADDR_W = 10;
      localparam integer MACRO_WIDTH = (WIDTH <= 16 && ADDR_W <= MACRO_ADDR_W) ? 16 : 32;
      localparam integer ROWS = (ADDR_W > MACRO_ADDR_W) ? (1 << (ADDR_W - MACRO_ADDR_W)) : 1;
      localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer PADDED_W = COLUMNS * MACRO_WIDTH;
      localparam integer ROW_W = (ADDR_W > MACRO_ADDR_W) ? (ADDR_W - MACRO_ADDR_W) : 1;

      wire [MACRO_ADDR_W-1:0] wr_macro_addr;
      wire [MACRO_ADDR_W-1:0] rd_macro_addr;
      wire [       ROW_W-1:0] wr_row;
      wire [       ROW_W-1:0] rd_row;
      wire [    PADDED_W-1:0] wr_data_padded;
      wire [    PADDED_W-1:0] row_data       [0:ROWS-1];
      reg  [       ROW_W-1:0] rd_row_reg;

      if (ADDR_W > MACRO_ADDR_W) begin : g_deep
        assign wr_macro_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_macro_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_row        = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_row        = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_shallow
        assign wr_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row        = 1'b0;
        assign rd_row        = 1'b0;
      end

      if (PADDED_W > WIDTH) begin : g_pad
        assign wr_data_padded = {{(PADDED_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_no_pad
        assign wr_data_padded = wr_data;
      end

      // row of the word on rd_data
      always @(posedge rd_clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          // port A only writes
          /* verilator lint_off UNUSEDSIGNAL */
          wire [MACRO_WIDTH-1:0] write_port_dout;
          /* verilator lint_on UNUSEDSIGNAL */

          if (MACRO_WIDTH == 16) begin : g_x16
            RM_IHPSG13_2P_1024x16_c2_bm_bist macro (
                .A_CLK      (wr_clk),
                .A_MEN      (wr_en && (wr_row == row)),
                .A_WEN      (wr_en && (wr_row == row)),
                .A_REN      (1'b0),
                .A_ADDR     (wr_macro_addr),
                .A_DIN      (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .A_DLY      (1'b1),
                .A_DOUT     (write_port_dout),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                .B_CLK      (rd_clk),
                .B_MEN      (rd_en && (rd_row == row)),
                .B_WEN      (1'b0),
                .B_REN      (rd_en && (rd_row == row)),
                .B_ADDR     (rd_macro_addr),
                .B_DIN      ({MACRO_WIDTH{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .B_BM       ({MACRO_WIDTH{1'b0}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end else begin : g_x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist macro (
                .A_CLK      (wr_clk),
                .A_MEN      (wr_en && (wr_row == row)),
                .A_WEN      (wr_en && (wr_row == row)),
                .A_REN      (1'b0),
                .A_ADDR     (wr_macro_addr),
                .A_DIN      (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .A_DLY      (1'b1),
                .A_DOUT     (write_port_dout),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                .B_CLK      (rd_clk),
                .B_MEN      (rd_en && (rd_row == row)),
                .B_WEN      (1'b0),
                .B_REN      (rd_en && (rd_row == row)),
                .B_ADDR     (rd_macro_addr),
                .B_DIN      ({MACRO_WIDTH{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .B_BM       ({MACRO_WIDTH{1'b0}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end
        end
      end

      // the pad bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PADDED_W-1:0] rd_data_padded = row_data[rd_row_reg];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rd_data = rd_data_padded[WIDTH-1:0];
    end
  endgenerate

endmodule
