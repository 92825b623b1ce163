// Formal wrapper for sq_async_fifo, both clocks free, resets in any order
// and overlap
module sq_async_fifo_props #(
    parameter integer ADDR_W       = 2,
    parameter integer STRICT       = 1,
    parameter integer KNOWN_EDGES  = 3,
    parameter integer START_ROUNDS = 24,
    parameter integer HELPERS      = 1,
    parameter integer SAFETY       = 1,
    parameter integer LIVENESS     = 1,
    parameter integer POWERUP      = 0,
    parameter integer COVERS       = 3
) (
    input logic       wr_clk,
    input logic       wr_rst_in,
    input logic       wr_valid,
    input logic [1:0] wr_data,
    input logic       rd_clk,
    input logic       rd_rst_in,
    input logic       rd_ready
);

  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer COUNT_W = ADDR_W + 2;

  logic       wr_rst;
  logic       rd_rst;
  logic       wr_por;
  logic       rd_por;
  logic       settled;
  logic [4:0] quiet_rounds;
  logic [1:0] rd_edges_since_wr_active;
  logic [1:0] rd_edges_since_wr_active_now;
  logic       wr_ready;
  logic       wr_active;
  logic       rd_valid;
  logic [1:0] rd_data;
  logic       rd_active;

  sq_formal_domains domains (
      .a_clk         (wr_clk),
      .a_rst_in      (wr_rst_in),
      .a_rst         (wr_rst),
      .b_clk         (rd_clk),
      .b_rst_in      (rd_rst_in),
      .b_rst         (rd_rst),
      .a_por         (wr_por),
      .b_por         (rd_por),
      .settled       (settled),
      .quiet_rounds  (quiet_rounds),
      .a_stall       (1'b0),
      .a_stall_rounds(),
      .a_rise        (),
      .b_rise        (),
      .a_mark        (wr_active),
      .b_edges_since_mark(rd_edges_since_wr_active),
      .b_edges_since_mark_now(rd_edges_since_wr_active_now),
      .por_round_count(),
      .a_in_round(),
      .b_in_round()
  );

  sq_async_fifo #(
      .WIDTH (2),
      .ADDR_W(ADDR_W)
  ) dut (
      .wr_clk   (wr_clk),
      .wr_rst   (wr_rst),
      .wr_por   (wr_por),
      .wr_valid (wr_valid),
      .wr_ready (wr_ready),
      .wr_data  (wr_data),
      .wr_active(wr_active),
      .rd_clk   (rd_clk),
      .rd_rst   (rd_rst),
      .rd_por   (rd_por),
      .rd_valid (rd_valid),
      .rd_ready (rd_ready),
      .rd_data  (rd_data),
      .rd_active(rd_active)
  );

  logic push;
  logic pop;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // Words pushed and popped. The counts are brought level at a read edge
  // where both sides are inactive and at least two read edges have passed
  // since the write side was last active. From then on every word pushed
  // earlier is gone: the read side has had time to learn of a write reset
  // that made the write side inactive. Both inactive alone is not enough,
  // because a read side that is finishing an older flush may become active
  // and read a word before it can know of a write reset taken one edge
  // earlier.
  logic [COUNT_W-1:0] pushed = '0;
  logic [COUNT_W-1:0] popped = '0;
  logic [COUNT_W-1:0] stored;
  logic               both_inactive;
  logic               flush;

  assign stored        = pushed - popped;
  assign both_inactive = !wr_active && !rd_active;
  assign flush         = both_inactive && rd_edges_since_wr_active >= 2'd2;

  always @(posedge wr_clk) begin
    if (push) pushed <= pushed + 1'b1;
  end

  always @(posedge rd_clk) begin
    if (flush) popped <= pushed;
    else if (pop) popped <= popped + 1'b1;
  end

  // Bit 0 of the data marks one word, and the solver chooses which. Bit 1
  // is free. The marked word must come out at its own position with its own
  // data, and never after a flush.
  logic               marked_sent = 1'b0;
  logic               marked_live = 1'b0;
  logic               marked_done = 1'b0;
  logic               tracking;
  logic [COUNT_W-1:0] marked_index;
  logic               marked_payload;

  assign tracking = marked_live != marked_done;

  always @(*) begin
    assume (!(push && wr_data[0] && marked_sent));
  end

  always @(posedge wr_clk) begin
    if (push && wr_data[0]) begin
      marked_sent    <= 1'b1;
      marked_live    <= !marked_live;
      marked_index   <= pushed;
      marked_payload <= wr_data[1];
    end
  end

  always @(posedge rd_clk) begin
    if (tracking && (flush || (pop && rd_data[0]))) marked_done <= !marked_done;
  end

  // Each side records whether the other side has gone inactive since it
  // first saw the reset of the other side. A side must not become active
  // again before the other has been inactive.
  logic wr_rst_seen = 1'b0;
  logic rd_rst_seen = 1'b0;
  logic wr_active_last = 1'b0;
  logic rd_active_last = 1'b0;
  logic rd_dropped = 1'b0;
  logic wr_dropped = 1'b0;

  always @(posedge rd_clk) begin
    wr_rst_seen    <= wr_rst;
    rd_active_last <= rd_active;
    if (wr_rst && !wr_rst_seen) rd_dropped <= !rd_active;
    else if (!rd_active) rd_dropped <= 1'b1;
  end

  always @(posedge wr_clk) begin
    rd_rst_seen    <= rd_rst;
    wr_active_last <= wr_active;
    if (rd_rst && !rd_rst_seen) wr_dropped <= !wr_active;
    else if (!wr_active) wr_dropped <= 1'b1;
  end

  // A reset is taken by its own side at the first edge of its clock that
  // samples it. The other side learns of it through a two-flop synchronizer,
  // so from its third edge after that it can know of it. Each side counts its
  // edges since the other side took its reset.
  logic       wr_rst_taken = 1'b0;
  logic       rd_rst_taken = 1'b0;
  logic [2:0] rd_in_wr_reset = '0;
  logic [2:0] wr_in_rd_reset = '0;

  // A domain reset is not taken during the power-on reset, which holds the
  // channel idle.
  always @(posedge wr_clk) wr_rst_taken <= wr_rst && !wr_por;
  always @(posedge rd_clk) rd_rst_taken <= rd_rst && !rd_por;

  always @(posedge rd_clk) begin
    if (!wr_rst_taken) rd_in_wr_reset <= '0;
    else if (rd_in_wr_reset != 3'd7) rd_in_wr_reset <= rd_in_wr_reset + 3'd1;
  end

  always @(posedge wr_clk) begin
    if (!rd_rst_taken) wr_in_rd_reset <= '0;
    else if (wr_in_rd_reset != 3'd7) wr_in_rd_reset <= wr_in_rd_reset + 3'd1;
  end

  // Properties. Each side's properties are checked at the rising edges of
  // its clock, the others in every step. SAFETY and LIVENESS select them, so
  // that the liveness bound, which needs PDR, is proved in a task of its
  // own.
  logic wr_check;
  logic rd_check;
  logic step_check;
  logic live_check;

  always @(*) begin
    wr_check = (!wr_ready || (wr_active && !wr_rst))
        && (!push || stored < DEPTH)
        && (!wr_active || wr_active_last || wr_rst || rd_dropped || !rd_active);
    rd_check = (!rd_valid || (rd_active && !rd_rst))
        && (!pop || stored != '0)
        && (!pop || !rd_data[0] || (tracking && popped == marked_index))
        && (!(pop && tracking && popped == marked_index) || (rd_data == {marked_payload, 1'b1}))
        && (!rd_active || rd_active_last || rd_rst || wr_dropped || !wr_active);
    if (STRICT != 0) begin
      // inactive once the other side's reset can be known, and not active
      // again while that reset lasts
      wr_check = wr_check && (wr_in_rd_reset < KNOWN_EDGES || !wr_active)
          && !(wr_active && !wr_active_last && wr_in_rd_reset >= KNOWN_EDGES);
      rd_check = rd_check && (rd_in_wr_reset < KNOWN_EDGES || !rd_active)
          && !(rd_active && !rd_active_last && rd_in_wr_reset >= KNOWN_EDGES);
    end
    step_check = (stored <= DEPTH);
    live_check = quiet_rounds < START_ROUNDS || (wr_active && rd_active);
    if (SAFETY == 0) begin
      wr_check   = 1'b1;
      rd_check   = 1'b1;
      step_check = 1'b1;
    end
    if (LIVENESS == 0) live_check = 1'b1;
  end

  always @(posedge wr_clk) begin
    if (settled) assert (wr_check);
  end

  always @(posedge rd_clk) begin
    if (settled) assert (rd_check);
  end

  always @(*) begin
    if (settled) assert (step_check);
    if (settled) assert (live_check);
  end

  // Helper invariants. They describe the reachable states of the flush
  // handshake, the pointers and the stored words, reading the design's
  // registers. They are proved with the properties and make the whole set
  // inductive, so the proof closes quickly. None of them is needed for
  // what the properties above mean. HELPERS = 0 leaves them out, for runs
  // on other versions of the design.
  generate
    if (HELPERS != 0) begin : g_helpers
      localparam integer PTR_W = ADDR_W + 1;

      function automatic logic [PTR_W-1:0] gray2bin(input logic [PTR_W-1:0] gray);
        logic [PTR_W-1:0] b;
        b[PTR_W-1] = gray[PTR_W-1];
        for (int i = PTR_W - 2; i >= 0; i--) b[i] = b[i+1] ^ gray[i];
        return b;
      endfunction

      function automatic logic monotone(input logic [5:0] chain);
        // at most one place where neighbouring stages differ
        logic [4:0] change;
        change = chain[5:1] ^ chain[4:0];
        return (change & (change - 5'd1)) == '0;
      endfunction

      localparam integer HELPER_COUNT = 81;
      logic [HELPER_COUNT-1:0] helper_bits;
      logic             helper_check;
      logic [      5:0] w2r_chain;
      logic [      5:0] r2w_chain;
      logic [PTR_W-1:0] wb;
      logic [PTR_W-1:0] wm;
      logic [PTR_W-1:0] ws;
      logic [PTR_W-1:0] rp;
      logic [PTR_W-1:0] rpp;
      logic [PTR_W-1:0] rm;
      logic [PTR_W-1:0] rs;
      logic [PTR_W-1:0] marked_ptr;
      logic [PTR_W-1:0] ahead;
      logic [PTR_W-1:0] live;
      logic             wr_clean;
      logic             rd_clean;
      logic             rd_hold_m;
      logic             rd_hold_s;
      logic             wr_hold_m;
      logic             wr_hold_s;
      logic [DEPTH-1:0] slot_ok;
      logic             wr_fresh = POWERUP == 0;
      logic             rd_fresh = POWERUP == 0;
      logic             wr_cleared = POWERUP == 0;
      logic             rd_cleared = POWERUP == 0;
      logic             cleared;
      logic             wr_ack_last = 1'b0;
      logic             rd_ack_last = 1'b0;

      for (genvar k = 0; k < DEPTH; k++) begin : g_slot
        logic [ADDR_W-1:0] distance;
        logic              is_live;
        logic              is_marked;

        always @(*) begin
          distance  = ADDR_W'(k) - rpp[ADDR_W-1:0];
          is_live   = PTR_W'(distance) < live;
          is_marked = tracking && ADDR_W'(k) == marked_ptr[ADDR_W-1:0];
          slot_ok[k] = !is_live || (is_marked ? dut.ram.g_flops.mem_reg[k] == {marked_payload, 1'b1}
                                              : !dut.ram.g_flops.mem_reg[k][0]);
        end
      end

      // cleared since last active
      always @(posedge wr_clk) begin
        if (dut.wr_clear) wr_fresh <= 1'b1;
        else if (wr_active) wr_fresh <= 1'b0;
      end

      always @(posedge rd_clk) begin
        if (dut.rd_clear) rd_fresh <= 1'b1;
        else if (rd_active) rd_fresh <= 1'b0;
      end

      // From random contents the pointers mean nothing until their first
      // clear in or after the power-on reset.
      logic wr_por_edge = 1'b0;
      logic rd_por_edge = 1'b0;

      always @(posedge wr_clk) if (wr_por) wr_por_edge <= 1'b1;
      always @(posedge rd_clk) if (rd_por) rd_por_edge <= 1'b1;
      always @(posedge wr_clk) if (dut.wr_clear && wr_por_edge) wr_cleared <= 1'b1;
      always @(posedge rd_clk) if (dut.rd_clear && rd_por_edge) rd_cleared <= 1'b1;

      // a flush finished by this side since the power-on reset
      logic wr_accepted = POWERUP == 0;
      logic rd_accepted = POWERUP == 0;

      always @(posedge wr_clk) if (dut.wr_flush.accept && !wr_por) wr_accepted <= 1'b1;
      always @(posedge rd_clk) if (dut.rd_flush.accept && !rd_por) rd_accepted <= 1'b1;

      always @(posedge wr_clk) wr_ack_last <= dut.wr_flush.acknowledge_reg;
      always @(posedge rd_clk) rd_ack_last <= dut.rd_flush.acknowledge_reg;

      always @(*) begin
        // request, its two copies, acknowledge and its two copies, in order
        w2r_chain = {dut.wr_flush.request_reg, dut.rd_flush.far_sync.meta_reg[2],
                     dut.rd_flush.far_sync.sync_reg[2], dut.rd_flush.acknowledge_reg,
                     dut.wr_flush.far_sync.meta_reg[1], dut.wr_flush.far_sync.sync_reg[1]};
        r2w_chain = {dut.rd_flush.request_reg, dut.wr_flush.far_sync.meta_reg[2],
                     dut.wr_flush.far_sync.sync_reg[2], dut.wr_flush.acknowledge_reg,
                     dut.rd_flush.far_sync.meta_reg[1], dut.rd_flush.far_sync.sync_reg[1]};
        wb  = dut.wr_ptr_reg;
        wm  = gray2bin(dut.wr_gray_sync_inst.meta_reg);
        ws  = gray2bin(dut.wr_gray_sync_inst.sync_reg);
        rp  = dut.rd_ptr_reg;
        rpp = dut.rd_pop_ptr_reg;
        rm  = gray2bin(dut.rd_gray_sync_inst.meta_reg);
        rs  = gray2bin(dut.rd_gray_sync_inst.sync_reg);
        live = wb - rpp;
        wr_clean = wb == '0 && dut.wr_gray_reg == '0;
        rd_clean = rp == '0 && rpp == '0 && dut.rd_gray_reg == '0 && !dut.head_valid_reg;
        rd_hold_m = dut.wr_flush.far_sync.meta_reg[0];
        rd_hold_s = dut.wr_flush.far_sync.sync_reg[0];
        wr_hold_m = dut.rd_flush.far_sync.meta_reg[0];
        wr_hold_s = dut.rd_flush.far_sync.sync_reg[0];
        cleared = wr_cleared && rd_cleared;
        ahead = PTR_W'(marked_index - popped);
        marked_ptr = rpp + ahead;

        // handshake registers
        helper_bits[0] = dut.wr_flush.hold_reg == (dut.wr_flush.pending_reg || dut.wr_flush.request_reg);
        helper_bits[1] = dut.rd_flush.hold_reg == (dut.rd_flush.pending_reg || dut.rd_flush.request_reg);
        helper_bits[2] = !(dut.wr_flush.pending_reg && dut.wr_flush.request_reg);
        helper_bits[3] = !(dut.rd_flush.pending_reg && dut.rd_flush.request_reg);
        helper_bits[4] = monotone(w2r_chain) && monotone(r2w_chain);
        helper_bits[5] = !dut.rd_flush.far_sync.meta_reg[2] || dut.rd_flush.far_sync.meta_reg[0];
        helper_bits[6] = !dut.rd_flush.far_sync.sync_reg[2] || dut.rd_flush.far_sync.sync_reg[0];
        helper_bits[7] = !dut.wr_flush.far_sync.meta_reg[2] || dut.wr_flush.far_sync.meta_reg[0];
        helper_bits[8] = !dut.wr_flush.far_sync.sync_reg[2] || dut.wr_flush.far_sync.sync_reg[0];
        helper_bits[9] = !wr_active || (!dut.wr_flush.hold_reg && w2r_chain == '0);
        helper_bits[10] = !rd_active || (!dut.rd_flush.hold_reg && r2w_chain == '0);
        helper_bits[11] = !wr_active || !dut.wr_flush.acknowledge_reg;
        helper_bits[12] = !rd_active || !dut.rd_flush.acknowledge_reg;
        // the strict rule, stage by stage
        helper_bits[13] = !wr_rst_taken || dut.wr_flush.hold_reg;
        helper_bits[14] = !rd_rst_taken || dut.rd_flush.hold_reg;
        helper_bits[15] = rd_in_wr_reset == '0 || dut.rd_flush.far_sync.meta_reg[0];
        helper_bits[16] = rd_in_wr_reset < 2 || dut.rd_flush.far_sync.sync_reg[0];
        helper_bits[17] = wr_in_rd_reset == '0 || dut.wr_flush.far_sync.meta_reg[0];
        helper_bits[18] = wr_in_rd_reset < 2 || dut.wr_flush.far_sync.sync_reg[0];
        helper_bits[19] = (rd_in_wr_reset < 3 || !rd_active) && (wr_in_rd_reset < 3 || !wr_active);
        // clean pointers: a side that acknowledged at its last edge has cleared
        helper_bits[20] = !wr_ack_last || wr_clean;
        helper_bits[21] = !rd_ack_last || rd_clean;
        // a side cannot finish its flush while the other side is active
        helper_bits[22] = !wr_active || ((!rd_hold_s || rd_hold_m) && (!rd_hold_m || dut.rd_flush.hold_reg));
        helper_bits[23] = !rd_active || ((!wr_hold_s || wr_hold_m) && (!wr_hold_m || dut.wr_flush.hold_reg));
        // an inactive side with pointers not yet cleared is in a flush that
        // will clear them before it becomes active
        helper_bits[24] = !wr_cleared || wr_active || wr_fresh || dut.wr_flush.hold_reg || rd_hold_s;
        helper_bits[25] = !rd_cleared || rd_active || rd_fresh || dut.rd_flush.hold_reg || wr_hold_s;
        // a copy of a hold still high after the hold fell means the flush just
        // ended, so the other side still acknowledges
        helper_bits[26] = dut.rd_flush.hold_reg || !rd_hold_m || dut.wr_flush.acknowledge_reg;
        helper_bits[27] = dut.wr_flush.hold_reg || !wr_hold_m || dut.rd_flush.acknowledge_reg;
        helper_bits[28] = rd_hold_m || !rd_hold_s || dut.wr_flush.acknowledge_reg;
        helper_bits[29] = wr_hold_m || !wr_hold_s || dut.rd_flush.acknowledge_reg;
        // a side that became active at its last edge starts clean, and the
        // read side is still clean when the write side becomes active
        helper_bits[30] = !wr_active || wr_active_last || (wr_clean && rd_clean);
        helper_bits[31] = !rd_active || rd_active_last || rd_clean;
        // a side that has not dropped out since the other's reset keeps that
        // reset's flush from finishing
        helper_bits[32] = rd_dropped || wr_rst || dut.wr_flush.hold_reg || !rd_active;
        helper_bits[33] = wr_dropped || rd_rst || dut.rd_flush.hold_reg || !wr_active;
        // The two pointer sets are from the same flush, with the write pointer
        // at most a depth ahead of the pop pointer, except while a flush has
        // cleared one side and not yet the other: a side that acknowledges
        // clears at its next edge, and a requester once it sees the acknowledge.
        helper_bits[34] = !cleared || ((live <= DEPTH && PTR_W'(rp - rpp) <= live)
            || (wr_clean && (dut.rd_flush.acknowledge_reg || (dut.rd_flush.request_reg && dut.wr_flush.acknowledge_reg)))
            || (rd_clean && (dut.wr_flush.acknowledge_reg || (dut.wr_flush.request_reg && dut.rd_flush.acknowledge_reg))));
        // a side that dropped out at its last edge still shows why
        helper_bits[35] = !wr_active_last || wr_active || dut.wr_flush.hold_reg || rd_hold_s;
        helper_bits[36] = !rd_active_last || rd_active || dut.rd_flush.hold_reg || wr_hold_s;
        // a side active at its last edge had seen the other side's acknowledge
        // of its own flush back at zero
        helper_bits[37] = !wr_active_last || (dut.wr_flush.far_sync.meta_reg[1] == 1'b0
            && dut.wr_flush.far_sync.sync_reg[1] == 1'b0);
        // the return to zero of a flush follows the requester's clear
        helper_bits[38] = dut.wr_flush.request_reg || w2r_chain == '0 || wr_clean;
        helper_bits[39] = dut.rd_flush.request_reg || r2w_chain == '0 || rd_clean;
        // the stored words: only the marked one has bit 0 set, and the head
        // register holds the word at the pop pointer
        helper_bits[40] = !cleared || PTR_W'(stored) != live || &slot_ok;
        helper_bits[41] = !(rd_active && dut.head_valid_reg)
            || rd_data == dut.ram.g_flops.mem_reg[rpp[ADDR_W-1:0]];
        // a side that has cleared since it was last active is clean, and while
        // the write side waits like that the read side is clean or about to be
        helper_bits[42] = (!wr_fresh || wr_clean) && (!rd_fresh || rd_clean);
        helper_bits[43] = !rd_cleared || wr_active || !wr_fresh || rd_clean || rd_hold_s || dut.rd_flush.acknowledge_reg;
        helper_bits[44] = !tracking || marked_sent;
        // a copy of a hold that fell was taken while the request was up: a
        // pending flush cannot end before the other side has seen its request
        helper_bits[45] = dut.wr_flush.hold_reg || !wr_hold_m || dut.rd_flush.far_sync.meta_reg[2];
        helper_bits[46] = dut.rd_flush.hold_reg || !rd_hold_m || dut.wr_flush.far_sync.meta_reg[2];
        helper_bits[47] = wr_hold_m || !wr_hold_s || dut.rd_flush.far_sync.sync_reg[2];
        helper_bits[48] = rd_hold_m || !rd_hold_s || dut.wr_flush.far_sync.sync_reg[2];
        // the read side acknowledges, or sees the write side acknowledge, only
        // after two of its edges have seen the write side inactive
        helper_bits[49] = !dut.rd_flush.acknowledge_reg || rd_edges_since_wr_active_now >= 2'd2;
        helper_bits[50] = (!(dut.rd_flush.request_reg && dut.rd_flush.far_sync.sync_reg[1])
            || rd_edges_since_wr_active_now >= 2'd2)
            && (!(dut.rd_flush.request_reg && dut.rd_flush.far_sync.meta_reg[1])
            || rd_edges_since_wr_active_now >= 2'd1);
        helper_bits[51] = (!wr_hold_m || rd_edges_since_wr_active_now >= 2'd1)
            && (!wr_hold_s || rd_edges_since_wr_active_now >= 2'd2);
        // once the read side has seen the write side inactive with words left,
        // it has seen why: the write side's hold, or its own flush
        helper_bits[52] = !wr_cleared || wr_active || wr_fresh || dut.wr_flush.acknowledge_reg
            || rd_edges_since_wr_active_now == 2'd0 || wr_hold_m || dut.rd_flush.hold_reg || rd_hold_s;
        // the read side counted its flush at its accept, before the write
        // side's acknowledge returns to zero
        helper_bits[53] = !(dut.wr_flush.acknowledge_reg && !dut.rd_flush.request_reg) || stored == '0;
        helper_bits[54] = !wr_cleared || wr_active || wr_fresh || dut.wr_flush.acknowledge_reg
            || rd_edges_since_wr_active_now < 2'd2 || wr_hold_s || dut.rd_flush.hold_reg;
        helper_bits[55] = !tracking || COUNT_W'(marked_index - popped) < stored;
        helper_bits[56] = !rd_active_last || (dut.rd_flush.far_sync.meta_reg[1] == 1'b0
            && dut.rd_flush.far_sync.sync_reg[1] == 1'b0);
        // pointers
        helper_bits[57] = !wr_cleared || dut.wr_gray_reg == (wb ^ (wb >> 1));
        helper_bits[58] = !rd_cleared || dut.rd_gray_reg == (rpp ^ (rpp >> 1));
        // (a fetched head dropped by a reset leaves the fetch pointer one ahead
        // until the flush clears both)
        helper_bits[59] = !rd_cleared || PTR_W'(rp - rpp) == PTR_W'(dut.head_valid_reg)
            || (!rd_active && !dut.head_valid_reg && PTR_W'(rp - rpp) == PTR_W'(1));
        helper_bits[60] = rd_active_last || (!dut.head_valid_reg
            && dut.wr_gray_sync_inst.meta_reg == '0 && dut.wr_gray_sync_inst.sync_reg == '0);
        helper_bits[61] = wr_active_last
            || (dut.rd_gray_sync_inst.meta_reg == '0 && dut.rd_gray_sync_inst.sync_reg == '0);
        // the read side's view: pop pointer, fetch pointer, its two copies of
        // the write pointer and the write pointer, in order within one depth
        helper_bits[62] = !rd_active || (PTR_W'(rp - rpp) <= PTR_W'(ws - rpp)
            && PTR_W'(ws - rpp) <= PTR_W'(wm - rpp) && PTR_W'(wm - rpp) <= live && live <= DEPTH);
        // the write side's view: its two copies of the pop pointer, the pop
        // pointer and the write pointer, in order within one depth
        helper_bits[63] = !wr_active || (PTR_W'(rm - rs) <= PTR_W'(rpp - rs)
            && PTR_W'(rpp - rs) <= PTR_W'(wb - rs) && PTR_W'(wb - rs) <= DEPTH);
        // stored words: the count of the reference model matches the pointers,
        // except while a flush has cleared one side and not the other, or has
        // been counted (level) before the design cleared
        helper_bits[64] = stored <= DEPTH && (!cleared || PTR_W'(stored) == live || (!wr_active && !rd_active
            && ((wr_clean && (dut.rd_flush.acknowledge_reg || (dut.rd_flush.request_reg && dut.wr_flush.acknowledge_reg)))
                || (stored == '0 && rd_edges_since_wr_active_now >= 2'd2
                    && (dut.wr_flush.hold_reg || dut.rd_flush.hold_reg || dut.wr_flush.acknowledge_reg
                        || dut.rd_flush.acknowledge_reg)))));
        helper_bits[65] = !(tracking && PTR_W'(stored) == live) || ahead < live;
        // power-on reset: a side in it keeps its channel idle and has taken no
        // reset, and nothing is written before both sides have left it
        helper_bits[66] = !wr_por || (!dut.wr_flush.pending_reg
            && !dut.wr_flush.request_reg && !dut.wr_flush.hold_reg
            && !dut.wr_flush.acknowledge_reg && !wr_active && !wr_rst_taken
            && rd_in_wr_reset == '0 && (!wr_cleared || wr_clean) && pushed == '0 && popped == '0
            && !marked_sent);
        helper_bits[67] = !rd_por || (!dut.rd_flush.pending_reg
            && !dut.rd_flush.request_reg && !dut.rd_flush.hold_reg
            && !dut.rd_flush.acknowledge_reg && !rd_active && !rd_rst_taken
            && wr_in_rd_reset == '0 && (!rd_cleared || rd_clean) && pushed == '0 && popped == '0
            && !marked_sent);
        helper_bits[68] = !(wr_por && rd_por) || (w2r_chain == '0 && r2w_chain == '0
            && !rd_hold_m && !rd_hold_s && !wr_hold_m && !wr_hold_s && wm == '0 && ws == '0
            && rm == '0 && rs == '0);
        // from random contents: no side is active, and nothing is written,
        // before both sides have cleared, and a side that has not cleared
        // yet is in its power-on reset or its first flush
        helper_bits[69] = cleared || (!wr_active && !rd_active && pushed == popped && !marked_sent);
        helper_bits[70] = wr_cleared || wr_por || wr_rst || dut.wr_flush.hold_reg;
        helper_bits[71] = rd_cleared || rd_por || rd_rst || dut.rd_flush.hold_reg;
        helper_bits[72] = POWERUP != 0 || (cleared && wr_accepted && rd_accepted);
        // a side becomes active only after finishing its first flush, which
        // needs the other side's acknowledge, and that acknowledge clears the
        // other side
        helper_bits[73] = wr_cleared || dut.wr_flush.acknowledge_reg
            || (!dut.rd_flush.far_sync.meta_reg[1] && !dut.rd_flush.far_sync.sync_reg[1]);
        helper_bits[74] = rd_cleared || dut.rd_flush.acknowledge_reg
            || (!dut.wr_flush.far_sync.meta_reg[1] && !dut.wr_flush.far_sync.sync_reg[1]);
        helper_bits[75] = !rd_accepted || wr_cleared || dut.wr_flush.acknowledge_reg;
        helper_bits[76] = !wr_accepted || rd_cleared || dut.rd_flush.acknowledge_reg;
        helper_bits[77] = (!rd_active || rd_accepted) && (!wr_active || wr_accepted);
        helper_bits[78] = (!rd_accepted || rd_cleared) && (!wr_accepted || wr_cleared);
        helper_bits[79] = wr_accepted || wr_por || wr_rst || dut.wr_flush.pending_reg
            || dut.wr_flush.request_reg;
        helper_bits[80] = rd_accepted || rd_por || rd_rst || dut.rd_flush.pending_reg
            || dut.rd_flush.request_reg;
      end


      assign helper_check = &helper_bits;

      // From random contents, the power-on reset phase. Each side clears its
      // channel at its first edge in the power-on reset and its pointer
      // copies at its second, and sees the other side's cleared channel
      // through both synchronizer flops at its next two edges after that.
      // The power-on copies are held until all of this has happened, which
      // three rounds give, and the helpers above hold from then on.
      logic wr_por_edges = 1'b0;
      logic rd_por_edges = 1'b0;
      logic wr_far_meta = 1'b0;
      logic rd_far_meta = 1'b0;
      logic wr_far_sync = 1'b0;
      logic rd_far_sync = 1'b0;
      logic start_clean;

      always @(posedge wr_clk) begin
        if (wr_por && wr_por_edge) wr_por_edges <= 1'b1;
        if (rd_por && rd_por_edge) wr_far_meta <= 1'b1;
        if (wr_far_meta) wr_far_sync <= 1'b1;
      end

      always @(posedge rd_clk) begin
        if (rd_por && rd_por_edge) rd_por_edges <= 1'b1;
        if (wr_por && wr_por_edge) rd_far_meta <= 1'b1;
        if (rd_far_meta) rd_far_sync <= 1'b1;
      end

      assign start_clean = POWERUP == 0 || (wr_por_edges && rd_por_edges && wr_far_sync && rd_far_sync);

      if (POWERUP != 0) begin : g_start
        always @(*) begin
          if (!start_clean) assume (wr_por && rd_por);
          if (wr_por && wr_por_edge) begin
            assert (!dut.wr_flush.pending_reg && !dut.wr_flush.request_reg
                && !dut.wr_flush.hold_reg && !dut.wr_flush.acknowledge_reg && !wr_active);
          end
          if (rd_por && rd_por_edge) begin
            assert (!dut.rd_flush.pending_reg && !dut.rd_flush.request_reg
                && !dut.rd_flush.hold_reg && !dut.rd_flush.acknowledge_reg && !rd_active);
          end
          if (rd_por && rd_por_edges) begin
            assert (wm == '0 && ws == '0 && !dut.head_valid_reg);
          end
          if (wr_por && wr_por_edges) begin
            assert (rm == '0 && rs == '0);
          end
          if (rd_por && wr_far_meta) assert (dut.wr_flush.far_sync.meta_reg == '0);
          if (rd_por && wr_far_sync) assert (dut.wr_flush.far_sync.sync_reg == '0);
          if (wr_por && rd_far_meta) assert (dut.rd_flush.far_sync.meta_reg == '0);
          if (wr_por && rd_far_sync) assert (dut.rd_flush.far_sync.sync_reg == '0);
          assert (wr_por_edge || !wr_por_edges);
          assert (rd_por_edge || !rd_por_edges);
          assert (!wr_far_meta || rd_por_edge || !rd_por);
          assert (!rd_far_meta || wr_por_edge || !wr_por);
          assert (wr_far_meta || !wr_far_sync);
          assert (rd_far_meta || !rd_far_sync);
          if (!start_clean) begin
            assert (pushed == '0 && popped == '0 && !marked_sent && !tracking && !wr_accepted
                && !rd_accepted);
            assert (!wr_rst_taken && !rd_rst_taken && rd_in_wr_reset == '0 && wr_in_rd_reset == '0);
            assert ((!wr_cleared || wr_fresh) && (!rd_cleared || rd_fresh)
                && (!wr_fresh || wr_clean) && (!rd_fresh || rd_clean));
            assert ((wr_por_edge || !wr_cleared) && (rd_por_edge || !rd_cleared));
          end
        end
      end

      for (genvar h = 0; h < HELPER_COUNT; h++) begin : g_helper
        always @(*) begin
          if (start_clean) assert (helper_bits[h]);
        end
      end
    end
  endgenerate

  // reachability: a pop, then a flush, then a refill to full; the read
  // pointer wrapping; a reset of one side while the other finishes a flush,
  // and overlapping resets in both orders
  logic [1:0] story = '0;
  logic [2:0] pops_since_flush = '0;
  logic       rd_reset_in_flush = 1'b0;
  logic       wr_reset_in_flush = 1'b0;
  logic       wr_first_overlap = 1'b0;
  logic       rd_first_overlap = 1'b0;

  logic rd_rst_seen_rd = 1'b0;
  logic wr_rst_seen_wr = 1'b0;

  always @(posedge rd_clk) rd_rst_seen_rd <= rd_rst;
  always @(posedge wr_clk) wr_rst_seen_wr <= wr_rst;

  always @(posedge wr_clk) begin
    if (settled && wr_rst && !wr_rst_seen_wr && !wr_active && !rd_rst && !rd_active) begin
      wr_reset_in_flush <= 1'b1;
    end
  end


  always @(posedge rd_clk) begin
    if (settled) begin
      if (story == 2'd0 && pop) story <= 2'd1;
      if (story == 2'd1 && flush) story <= 2'd2;
      if (story == 2'd2 && stored == DEPTH) story <= 2'd3;
      if (flush) pops_since_flush <= '0;
      else if (pop && pops_since_flush != 3'd7) pops_since_flush <= pops_since_flush + 3'd1;
      if (rd_rst && !rd_rst_seen_rd && !rd_active && !wr_rst && !wr_active) rd_reset_in_flush <= 1'b1;
      if (rd_rst && wr_rst && wr_rst_seen && !rd_rst_seen_rd) wr_first_overlap <= 1'b1;
      if (rd_rst && wr_rst && !wr_rst_seen && rd_rst_seen_rd) rd_first_overlap <= 1'b1;
    end
  end

  // COVERS bit 0 selects the short covers, bit 1 the pop, flush and refill,
  // which needs about 65 steps and is searched in a task of its own
  always @(posedge rd_clk) begin
    if (settled && COVERS[0]) begin
      cover (pop && rd_data[0] && stored == DEPTH);
      cover (pop && pops_since_flush == DEPTH);
      cover (pop && rd_data[0] && rd_reset_in_flush);
      cover (pop && rd_data[0] && wr_reset_in_flush);
      cover (pop && rd_data[0] && wr_first_overlap);
      cover (pop && rd_data[0] && rd_first_overlap);
    end
    if (settled && COVERS[1]) begin
      cover (pop && rd_data[0] && story == 2'd3);
    end
  end

endmodule
