// Testbench harness for the common library, one instance of each wrapper
module sq_common_harness (
    input  wire        clk_a,
    input  wire        clk_b,
    input  wire        clk_c,
    // power-on reset of the crossings, synchronized into clk_a and clk_b
    input  wire        rst_por,
    // sq_sync_level, clk_b
    input  wire        level_rst,
    input  wire [ 3:0] level_d,
    output wire [ 3:0] level_q,
    // sq_sync_pulse, clk_a to clk_b
    input  wire        pulse_src_rst,
    input  wire        pulse_src,
    input  wire        pulse_dst_rst,
    output wire        pulse_dst,
    // sq_sync_handshake, clk_a to clk_b
    input  wire        hs_src_rst,
    input  wire        hs_src_valid,
    output wire        hs_src_ready,
    input  wire [15:0] hs_src_data,
    input  wire        hs_dst_rst,
    output wire        hs_dst_valid,
    output wire [15:0] hs_dst_data,
    // sq_async_fifo, clk_a to clk_b
    input  wire        af_wr_rst,
    input  wire        af_wr_valid,
    output wire        af_wr_ready,
    input  wire [15:0] af_wr_data,
    output wire        af_wr_active,
    input  wire        af_rd_rst,
    output wire        af_rd_valid,
    input  wire        af_rd_ready,
    output wire [15:0] af_rd_data,
    output wire        af_rd_active,
    // sq_sync_fifo, clk_a
    input  wire        sf_rst,
    input  wire        sf_wr_valid,
    output wire        sf_wr_ready,
    input  wire [15:0] sf_wr_data,
    output wire        sf_rd_valid,
    input  wire        sf_rd_ready,
    output wire [15:0] sf_rd_data,
    output wire [ 3:0] sf_level,
    // sq_ram_2p, write clk_a, read clk_b
    input  wire        ram_wr_en,
    input  wire [ 5:0] ram_wr_addr,
    input  wire [15:0] ram_wr_data,
    input  wire        ram_rd_en,
    input  wire [ 5:0] ram_rd_addr,
    output wire [15:0] ram_rd_data,
    // sq_dual_edge_sampler, clk_a
    input  wire        des_rst,
    input  wire        des_d,
    output wire        des_q_rise,
    output wire        des_q_fall,
    // sq_clk_sampler, clk_c sampled on clk_a
    input  wire        cs_rst,
    output wire        cs_q
);

  wire por_a;
  wire por_b;

  sq_sync_level #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) por_a_sync (
      .clk(clk_a),
      .rst(1'b0),
      .d  (rst_por),
      .q  (por_a)
  );

  sq_sync_level #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) por_b_sync (
      .clk(clk_b),
      .rst(1'b0),
      .d  (rst_por),
      .q  (por_b)
  );

  sq_sync_level #(
      .WIDTH(4),
      .RESET_VALUE(4'b1010)
  ) level_inst (
      .clk(clk_b),
      .rst(level_rst),
      .d  (level_d),
      .q  (level_q)
  );

  sq_sync_pulse pulse_inst (
      .src_clk  (clk_a),
      .src_rst  (pulse_src_rst),
      .src_por  (por_a),
      .src_pulse(pulse_src),
      .dst_clk  (clk_b),
      .dst_rst  (pulse_dst_rst),
      .dst_por  (por_b),
      .dst_pulse(pulse_dst)
  );

  sq_sync_handshake #(
      .WIDTH(16)
  ) handshake_inst (
      .src_clk  (clk_a),
      .src_rst  (hs_src_rst),
      .src_por  (por_a),
      .src_valid(hs_src_valid),
      .src_ready(hs_src_ready),
      .src_data (hs_src_data),
      .dst_clk  (clk_b),
      .dst_rst  (hs_dst_rst),
      .dst_por  (por_b),
      .dst_valid(hs_dst_valid),
      .dst_data (hs_dst_data)
  );

  sq_async_fifo #(
      .WIDTH (16),
      .ADDR_W(4)
  ) async_fifo_inst (
      .wr_clk   (clk_a),
      .wr_rst   (af_wr_rst),
      .wr_por   (por_a),
      .wr_valid (af_wr_valid),
      .wr_ready (af_wr_ready),
      .wr_data  (af_wr_data),
      .wr_active(af_wr_active),
      .rd_clk   (clk_b),
      .rd_rst   (af_rd_rst),
      .rd_por   (por_b),
      .rd_valid (af_rd_valid),
      .rd_ready (af_rd_ready),
      .rd_data  (af_rd_data),
      .rd_active(af_rd_active)
  );

  sq_sync_fifo #(
      .WIDTH (16),
      .ADDR_W(3)
  ) sync_fifo_inst (
      .clk     (clk_a),
      .rst     (sf_rst),
      .wr_valid(sf_wr_valid),
      .wr_ready(sf_wr_ready),
      .wr_data (sf_wr_data),
      .rd_valid(sf_rd_valid),
      .rd_ready(sf_rd_ready),
      .rd_data (sf_rd_data),
      .level   (sf_level)
  );

  sq_ram_2p #(
      .WIDTH (16),
      .ADDR_W(6)
  ) ram_inst (
      .wr_clk (clk_a),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_clk (clk_b),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  sq_dual_edge_sampler dual_edge_inst (
      .clk   (clk_a),
      .rst   (des_rst),
      .d     (des_d),
      .q_rise(des_q_rise),
      .q_fall(des_q_fall)
  );

  sq_clk_sampler clk_sampler_inst (
      .clk   (clk_a),
      .rst   (cs_rst),
      .clk_in(clk_c),
      .q     (cs_q)
  );

endmodule
