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
  reg              wr_pending_reg;
  reg              wr_request_reg;
  reg              wr_acknowledge_reg;
  reg              wr_hold_reg;
  reg              rd_pending_reg;
  reg              rd_request_reg;
  reg              rd_acknowledge_reg;
  reg              rd_hold_reg;
  wire             rd_request_sync;
  wire             rd_acknowledge_sync;
  wire             rd_hold_sync;
  wire             wr_request_sync;
  wire             wr_acknowledge_sync;
  wire             wr_hold_sync;
  wire             wr_want;
  wire             wr_raise;
  wire             wr_accept;
  wire             wr_pending_next;
  wire             wr_request_next;
  wire             rd_want;
  wire             rd_raise;
  wire             rd_accept;
  wire             rd_pending_next;
  wire             rd_request_next;

  reg              wr_active_reg;
  reg              rd_active_reg;
  wire             wr_clear;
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

  // handshake crossings
  // These synchronizers are never reset: a side must always see the true
  // state of the other side's channel, also during and right after its own
  // reset.
  sq_sync_level #(
      .WIDTH(3),
      .RESET_VALUE(3'b000)
  ) rd_handshake_sync (
      .clk(wr_clk),
      .rst(1'b0),
      .d  ({rd_request_reg, rd_acknowledge_reg, rd_hold_reg}),
      .q  ({rd_request_sync, rd_acknowledge_sync, rd_hold_sync})
  );

  sq_sync_level #(
      .WIDTH(3),
      .RESET_VALUE(3'b000)
  ) wr_handshake_sync (
      .clk(rd_clk),
      .rst(1'b0),
      .d  ({wr_request_reg, wr_acknowledge_reg, wr_hold_reg}),
      .q  ({wr_request_sync, wr_acknowledge_sync, wr_hold_sync})
  );

  // write side handshake
  // A reset is remembered as pending until the request can rise, which is
  // once the read side's acknowledge of the previous flush is low again.
  // The request falls, and the write pointers are cleared, at the first edge
  // out of reset that sees the acknowledge.
  assign wr_want         = wr_pending_reg || wr_rst;
  assign wr_raise        = wr_want && !wr_request_reg && !rd_acknowledge_sync;
  assign wr_accept       = wr_request_reg && rd_acknowledge_sync && !wr_rst;
  assign wr_request_next = wr_raise || (wr_request_reg && !wr_accept);
  assign wr_pending_next = wr_want && !wr_request_next;
  assign wr_clear        = wr_accept || wr_acknowledge_reg;

  always @(posedge wr_clk) begin
    if (wr_por) begin
      wr_pending_reg     <= 1'b0;
      wr_request_reg     <= 1'b0;
      wr_hold_reg        <= 1'b0;
      wr_acknowledge_reg <= 1'b0;
      wr_active_reg      <= 1'b0;
    end else begin
      wr_pending_reg     <= wr_pending_next;
      wr_request_reg     <= wr_request_next;
      wr_hold_reg        <= wr_pending_next || wr_request_next;
      wr_acknowledge_reg <= rd_request_sync;
      wr_active_reg      <= !wr_rst && !wr_want && !wr_request_reg && !wr_acknowledge_reg
          && !rd_request_sync && !rd_acknowledge_sync && !rd_hold_sync;
    end
  end

  // read side handshake
  assign rd_want         = rd_pending_reg || rd_rst;
  assign rd_raise        = rd_want && !rd_request_reg && !wr_acknowledge_sync;
  assign rd_accept       = rd_request_reg && wr_acknowledge_sync && !rd_rst;
  assign rd_request_next = rd_raise || (rd_request_reg && !rd_accept);
  assign rd_pending_next = rd_want && !rd_request_next;
  assign rd_clear        = rd_accept || rd_acknowledge_reg;

  always @(posedge rd_clk) begin
    if (rd_por) begin
      rd_pending_reg     <= 1'b0;
      rd_request_reg     <= 1'b0;
      rd_hold_reg        <= 1'b0;
      rd_acknowledge_reg <= 1'b0;
      rd_active_reg      <= 1'b0;
    end else begin
      rd_pending_reg     <= rd_pending_next;
      rd_request_reg     <= rd_request_next;
      rd_hold_reg        <= rd_pending_next || rd_request_next;
      rd_acknowledge_reg <= wr_request_sync;
      rd_active_reg      <= !rd_rst && !rd_want && !rd_request_reg && !rd_acknowledge_reg
          && !wr_request_sync && !wr_acknowledge_sync && !wr_hold_sync;
    end
  end

  // write pointer
  // The pointers are cleared by the handshake, never by a reset, because the
  // other side may still be sampling them.
  sq_sync_level #(
      .WIDTH(PTR_W),
      .RESET_VALUE({PTR_W{1'b0}})
  ) rd_gray_sync_inst (
      .clk(wr_clk),
      .rst(!wr_active_reg),
      .d  (rd_gray_reg),
      .q  (rd_gray_sync)
  );

  assign rd_ptr_seen = to_binary(rd_gray_sync);
  assign full = (wr_ptr_reg[PTR_W-1] != rd_ptr_seen[PTR_W-1])
      && (wr_ptr_reg[ADDR_W-1:0] == rd_ptr_seen[ADDR_W-1:0]);
  assign wr_ready = wr_active_reg && !wr_rst && !full;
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
      .rst(!rd_active_reg),
      .d  (wr_gray_reg),
      .q  (wr_gray_sync)
  );

  assign wr_ptr_seen = to_binary(wr_gray_sync);
  assign fetch = rd_active_reg && !rd_rst && (rd_ptr_reg != wr_ptr_seen)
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
    if (rd_rst || !rd_active_reg) begin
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

  assign rd_valid  = head_valid_reg && rd_active_reg && !rd_rst;
  assign wr_active = wr_active_reg;
  assign rd_active = rd_active_reg;

endmodule
