// Dual-clock FIFO with Gray pointers and the first word falling through.
// A reset of either side starts a flush on a four-phase channel of its own.
// Each side clears its pointers only while it knows the other side is
// inactive, so no side ever samples a pointer jump, and becomes active again
// only after both clears are done. A request rises only once the acknowledge
// of the previous flush is low again, so a high acknowledge always answers the
// request in force, and a hold level tells the other side of a reset at once
// while the request waits. With this, a side is inactive from the third of its
// edges after the other side takes a reset until both sides are out of reset
// and flushed, for every order and overlap of the resets. The power-on reset
// of each side puts its half of the channel in the idle state, and the domain
// resets that follow it at power-up start the flush that clears the pointers.
module sq_async_fifo #(
    parameter integer WIDTH  = 8,
    parameter integer ADDR_W = 4
) (
    input  wire             wr_clk,
    input  wire             wr_rst,
    input  wire             wr_por,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_active,
    input  wire             rd_clk,
    input  wire             rd_rst,
    input  wire             rd_por,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data,
    output wire             rd_active
);

  localparam integer PTR_W = ADDR_W + 1;

  // flush handshake
  wire             wr_request;
  wire             wr_acknowledge;
  wire             wr_hold;
  wire             wr_clear;
  wire             rd_request;
  wire             rd_acknowledge;
  wire             rd_hold;
  wire             rd_clear;

  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] wr_gray_reg;
  wire [PTR_W-1:0] rd_gray_sync;
  wire [PTR_W-1:0] rd_ptr_seen;
  wire             full;
  wire             push;

  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [PTR_W-1:0] rd_pop_ptr_reg;
  reg  [PTR_W-1:0] rd_gray_reg;
  wire [PTR_W-1:0] wr_gray_sync;
  wire [PTR_W-1:0] wr_ptr_seen;
  reg              head_valid_reg;
  wire             fetch;
  wire             pop;

  // Gray code helpers
  function [PTR_W-1:0] to_gray;
    input [PTR_W-1:0] binary;
    begin
      to_gray = binary ^ (binary >> 1);
    end
  endfunction

  function [PTR_W-1:0] to_binary;
    input [PTR_W-1:0] gray;
    integer i;
    begin
      to_binary[PTR_W-1] = gray[PTR_W-1];
      for (i = PTR_W - 2; i >= 0; i = i - 1) begin
        to_binary[i] = to_binary[i+1] ^ gray[i];
      end
    end
  endfunction

  // flush handshake, one channel per side
  sq_async_fifo_flush wr_flush (
      .clk            (wr_clk),
      .rst            (wr_rst),
      .por            (wr_por),
      .request        (wr_request),
      .acknowledge    (wr_acknowledge),
      .hold           (wr_hold),
      .far_request    (rd_request),
      .far_acknowledge(rd_acknowledge),
      .far_hold       (rd_hold),
      .clear          (wr_clear),
      .active         (wr_active)
  );

  sq_async_fifo_flush rd_flush (
      .clk            (rd_clk),
      .rst            (rd_rst),
      .por            (rd_por),
      .request        (rd_request),
      .acknowledge    (rd_acknowledge),
      .hold           (rd_hold),
      .far_request    (wr_request),
      .far_acknowledge(wr_acknowledge),
      .far_hold       (wr_hold),
      .clear          (rd_clear),
      .active         (rd_active)
  );

  // write pointer
  // The pointers are cleared by the handshake, never by a reset, because the
  // other side may still be sampling them.
  sq_sync_level #(
      .WIDTH(PTR_W),
      .RESET_VALUE({PTR_W{1'b0}})
  ) rd_gray_sync_inst (
      .clk(wr_clk),
      .rst(!wr_active),
      .d  (rd_gray_reg),
      .q  (rd_gray_sync)
  );

  assign rd_ptr_seen = to_binary(rd_gray_sync);
  assign full = (wr_ptr_reg[PTR_W-1] != rd_ptr_seen[PTR_W-1])
      && (wr_ptr_reg[ADDR_W-1:0] == rd_ptr_seen[ADDR_W-1:0]);
  assign wr_ready = wr_active && !wr_rst && !full;
  assign push = wr_valid && wr_ready;

  always @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_ptr_reg  <= {PTR_W{1'b0}};
      wr_gray_reg <= {PTR_W{1'b0}};
    end else if (push) begin
      wr_ptr_reg  <= wr_ptr_reg + 1'b1;
      wr_gray_reg <= to_gray(wr_ptr_reg + 1'b1);
    end
  end

  // read pointer
  sq_sync_level #(
      .WIDTH(PTR_W),
      .RESET_VALUE({PTR_W{1'b0}})
  ) wr_gray_sync_inst (
      .clk(rd_clk),
      .rst(!rd_active),
      .d  (wr_gray_reg),
      .q  (wr_gray_sync)
  );

  assign wr_ptr_seen = to_binary(wr_gray_sync);
  assign fetch = rd_active && !rd_rst && (rd_ptr_reg != wr_ptr_seen)
      && (!head_valid_reg || rd_ready);

  // The write side sees the pop pointer, not the fetch pointer, so the head
  // word keeps its slot and the capacity is exactly 2**ADDR_W words.
  assign pop = rd_valid && rd_ready;

  always @(posedge rd_clk) begin
    if (rd_clear) begin
      rd_ptr_reg     <= {PTR_W{1'b0}};
      rd_pop_ptr_reg <= {PTR_W{1'b0}};
      rd_gray_reg    <= {PTR_W{1'b0}};
    end else begin
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_pop_ptr_reg <= rd_pop_ptr_reg + 1'b1;
        rd_gray_reg    <= to_gray(rd_pop_ptr_reg + 1'b1);
      end
    end
  end

  always @(posedge rd_clk) begin
    if (rd_rst || !rd_active) begin
      head_valid_reg <= 1'b0;
    end else if (fetch) begin
      head_valid_reg <= 1'b1;
    end else if (rd_ready) begin
      head_valid_reg <= 1'b0;
    end
  end

  sq_ram_2p #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) ram (
      .wr_clk (wr_clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg[ADDR_W-1:0]),
      .wr_data(wr_data),
      .rd_clk (rd_clk),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_reg[ADDR_W-1:0]),
      .rd_data(rd_data)
  );

  assign rd_valid = head_valid_reg && rd_active && !rd_rst;

endmodule
