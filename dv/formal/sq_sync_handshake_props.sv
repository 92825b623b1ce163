// Formal wrapper for sq_sync_handshake, both clocks free, resets in any
// order and overlap
module sq_sync_handshake_props #(
    parameter integer WIDTH   = 1,
    parameter integer HELPERS = 1,
    parameter integer STALL   = 1,
    parameter integer POWERUP = 0
) (
    input logic             src_clk,
    input logic             src_rst_in,
    input logic             src_valid,
    input logic [WIDTH-1:0] src_data,
    input logic             dst_clk,
    input logic             dst_rst_in,
    input logic             track_pick
);

  localparam integer COUNT_W = 3;

  logic       src_rst;
  logic       dst_rst;
  logic       src_por;
  logic       dst_por;
  logic       settled;
  logic [4:0] quiet_rounds;
  logic       src_stall;
  logic [3:0] src_stall_rounds;
  logic [2:0] por_round_count;
  logic       src_in_round;
  logic       dst_in_round;

  sq_formal_domains domains (
      .a_clk         (src_clk),
      .a_rst_in      (src_rst_in),
      .a_rst         (src_rst),
      .b_clk         (dst_clk),
      .b_rst_in      (dst_rst_in),
      .b_rst         (dst_rst),
      .a_por         (src_por),
      .b_por         (dst_por),
      .settled       (settled),
      .quiet_rounds  (quiet_rounds),
      .a_stall       (src_stall),
      .a_stall_rounds(src_stall_rounds),
      .a_rise        (),
      .b_rise        (),
      .a_mark        (1'b0),
      .b_edges_since_mark(),
      .b_edges_since_mark_now(),
      .por_round_count(por_round_count),
      .a_in_round(src_in_round),
      .b_in_round(dst_in_round)
  );

  logic             src_ready;
  logic             dst_valid;
  logic [WIDTH-1:0] dst_data;

  sq_sync_handshake #(
      .WIDTH(WIDTH)
  ) dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_por  (src_por),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_por  (dst_por),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // Words are numbered when taken. Each is settled, in order, either by its
  // delivery or by being written off as discarded.
  logic               take;
  logic [COUNT_W-1:0] taken = '0;
  logic [COUNT_W-1:0] settled_count = '0;
  logic [COUNT_W-1:0] outstanding;

  assign take        = src_valid && src_ready;
  assign outstanding = taken - settled_count;

  logic               took = 1'b0;

  always @(posedge src_clk) begin
    if (take) taken <= taken + 1'b1;
    if (take) took <= 1'b1;
  end

  // The destination's view of the source reset, through two flops.
  logic src_rst_meta = 1'b0;
  logic src_rst_seen = 1'b0;

  always @(posedge dst_clk) begin
    src_rst_meta <= src_rst;
    src_rst_seen <= src_rst_meta;
  end

  // Stage of the oldest outstanding word and of the one after it: taken (0),
  // request in the first and in the second synchronizer flop (1, 2), and
  // answered (3). From stage 2 a word is answered at the next destination
  // edge out of reset, where it is delivered, or at an edge in reset that
  // sees the source in reset too, where it is discarded. In a destination
  // reset alone it waits. An answered word settles at the next edge, where
  // dst_valid must show exactly the delivered ones.
  logic [1:0] stage_first = '0;
  logic [1:0] stage_second = '0;
  logic       discard_first = 1'b0;
  logic       discard_second = 1'b0;
  logic       answer;
  logic       settle;

  assign answer = !dst_rst || src_rst_seen;
  assign settle = outstanding != '0 && stage_first == 2'd3;

  function automatic logic [1:0] next_stage(input logic [1:0] stage, input logic go);
    next_stage = stage == 2'd2 ? (go ? 2'd3 : 2'd2) : stage + 2'd1;
  endfunction

  always @(posedge dst_clk) begin
    if (settle) begin
      settled_count  <= settled_count + 1'b1;
      stage_first    <= outstanding >= 2 ? next_stage(stage_second, answer) : 2'd0;
      discard_first  <= outstanding >= 2 && stage_second == 2'd2 && answer && dst_rst;
      stage_second   <= 2'd0;
      discard_second <= 1'b0;
    end else begin
      stage_first    <= outstanding != '0 ? next_stage(stage_first, answer) : 2'd0;
      discard_first  <= outstanding != '0 && (discard_first
          || (stage_first == 2'd2 && answer && dst_rst));
      stage_second   <= outstanding >= 2 ? next_stage(stage_second, answer) : 2'd0;
      discard_second <= outstanding >= 2 && (discard_second
          || (stage_second == 2'd2 && answer && dst_rst));
    end
  end

  // one tracked word, chosen by the solver, with its number and data
  logic               track_set = 1'b0;
  logic               track_done = 1'b0;
  logic               tracking;
  logic [COUNT_W-1:0] tracked_index;
  logic [  WIDTH-1:0] tracked_data;
  logic               tracked_settle;

  assign tracking = track_set != track_done;
  assign tracked_settle = tracking && settle && (settled_count == tracked_index);

  always @(posedge src_clk) begin
    if (!tracking && take && track_pick) begin
      track_set     <= !track_set;
      tracked_index <= taken;
      tracked_data  <= src_data;
    end
  end

  always @(posedge dst_clk) begin
    if (tracked_settle) track_done <= !track_done;
  end

  // The source waits for the destination's answer, which a destination reset
  // alone holds back.
  assign src_stall = !src_ready && !src_rst && !dst_rst;

  // properties
  always @(posedge src_clk) begin
    if (src_rst) assert (!src_ready);
  end

  always @(posedge dst_clk) begin
    if (settled) begin
      // no phantom, no second delivery, and the latency is exact
      assert (!dst_valid || (settle && !discard_first));
      // every word not discarded is delivered
      assert (!settle || dst_valid || discard_first);
      // the tracked word comes out with its own data
      assert (!(tracked_settle && dst_valid) || dst_data == tracked_data);
    end
  end

  always @(*) begin
    if (settled) begin
      assert (outstanding <= 2);
      if (STALL != 0) assert (src_stall_rounds <= 4'd6);
    end
  end

  // Helper invariants. They tie the toggle copies of the design to the
  // words outstanding and their ages, and make the properties above
  // inductive, so the proofs close by k-induction in seconds. They read the
  // design's registers and mean nothing beyond the properties. They hold in
  // every step from the all-zero start, and from random contents once the
  // power-on reset has cleared the toggles (POWERUP).
  generate
    if (HELPERS != 0) begin : g_helpers
      logic [3:0] dst_chain;
      logic [2:0] src_chain;
      logic [2:0] dst_step;
      logic [8:0] chain_bits;
      logic [6:0] count_bits;

      always @(*) begin
        dst_chain = {dut.request_reg, dut.request_sync_inst.meta_reg, dut.request_sync_inst.sync_reg,
                     dut.acknowledge_reg};
        src_chain = {dut.acknowledge_reg, dut.acknowledge_sync_inst.meta_reg,
                     dut.acknowledge_sync_inst.sync_reg};
        dst_step = dst_chain[3:1] ^ dst_chain[2:0];
        // words outstanding against the request copies
        chain_bits[0] = outstanding != '0 || dst_step == 3'b000;
        chain_bits[1] = outstanding != 3'd1 || dst_step == (stage_first == 2'd0 ? 3'b100 :
            stage_first == 2'd1 ? 3'b010 : stage_first == 2'd2 ? 3'b001 : 3'b000);
        chain_bits[2] = outstanding != 3'd2 || (stage_first == 2'd3 && stage_second == 2'd0
            && dst_step == 3'b100);
        // the acknowledge copies change only once the request copies agree
        chain_bits[3] = dst_step == 3'b000 || (src_chain == {3{dut.acknowledge_reg}});
        chain_bits[4] = (src_chain[2] == src_chain[1]) || (src_chain[1] == src_chain[0]);
        chain_bits[5] = dut.request_reg != src_chain[0] || outstanding == '0
            || (outstanding == 3'd1 && stage_first == 2'd3);
        chain_bits[6] = !dut.valid_reg || (outstanding != '0 && stage_first == 2'd3 && !discard_first);
        chain_bits[7] = !(outstanding != '0 && stage_first == 2'd3 && !discard_first) || dut.valid_reg;
        // the data of the tracked word while the design holds it
        chain_bits[8] = (!(tracking && tracked_index == taken - 1'b1) || dut.hold_reg == tracked_data)
            && (!(dut.valid_reg && tracking && settled_count == tracked_index)
                || dut.data_reg == tracked_data);
        // the bookkeeping alone
        count_bits[0] = outstanding <= 3'd2;
        count_bits[1] = !tracking || COUNT_W'(tracked_index - settled_count) < outstanding;
        count_bits[2] = (outstanding != '0 || (stage_first == 2'd0 && !discard_first))
            && (stage_first == 2'd3 || !discard_first);
        count_bits[3] = outstanding >= 3'd2 || (stage_second == 2'd0 && !discard_second);
        count_bits[4] = took || (taken == '0 && outstanding == '0 && !tracking);
        // the model's view of the source reset is the design's
        count_bits[5] = src_rst_meta == dut.src_rst_sync.meta_reg
            && src_rst_seen == dut.src_rst_sync.sync_reg;
        // from an all-zero start the power-on reset keeps every toggle copy low
        count_bits[6] = (!src_por && !dst_por)
            || (!took && dst_chain == 4'b0000 && src_chain == 3'b000);
      end

      // From random contents the helpers hold once the power-on reset has
      // cleared both toggles and each side has seen the other's cleared
      // toggle through both synchronizer flops. The three rounds of the
      // power-on reset give this, edge by edge as counted below.
      logic start_clean;

      if (POWERUP != 0) begin : g_start
        logic src_cleared = 1'b0;
        logic dst_cleared = 1'b0;
        logic request_meta_clean = 1'b0;
        logic request_sync_clean = 1'b0;
        logic acknowledge_meta_clean = 1'b0;
        logic acknowledge_sync_clean = 1'b0;
        logic [1:0] por_rounds;
        logic src_edge_in_round;
        logic dst_edge_in_round;

        always @(posedge src_clk) begin
          if (src_por) src_cleared <= 1'b1;
          if (dst_cleared) acknowledge_meta_clean <= 1'b1;
          if (acknowledge_meta_clean) acknowledge_sync_clean <= 1'b1;
        end

        always @(posedge dst_clk) begin
          if (dst_por) dst_cleared <= 1'b1;
          if (src_cleared) request_meta_clean <= 1'b1;
          if (request_meta_clean) request_sync_clean <= 1'b1;
        end

        assign start_clean = request_sync_clean && acknowledge_sync_clean;
        assign por_rounds = por_round_count >= 3'd3 ? 2'd3 : por_round_count[1:0];
        assign src_edge_in_round = src_in_round;
        assign dst_edge_in_round = dst_in_round;

        always @(*) begin
          // rounds of the power-on reset against the clears they give
          assert ((por_rounds == 2'd0 && !src_edge_in_round) || src_cleared);
          assert ((por_rounds == 2'd0 && !dst_edge_in_round) || dst_cleared);
          assert (por_rounds < 2'd2 && !(por_rounds == 2'd1 && dst_edge_in_round)
              || request_meta_clean);
          assert (por_rounds < 2'd2 && !(por_rounds == 2'd1 && src_edge_in_round)
              || acknowledge_meta_clean);
          assert (por_rounds < 2'd3 && !(por_rounds == 2'd2 && dst_edge_in_round)
              || request_sync_clean);
          assert (por_rounds < 2'd3 && !(por_rounds == 2'd2 && src_edge_in_round)
              || acknowledge_sync_clean);
          assert (src_cleared || !request_meta_clean);
          assert (request_meta_clean || !request_sync_clean);
          assert (dst_cleared || !request_meta_clean);
          assert (dst_cleared || !acknowledge_meta_clean);
          assert (acknowledge_meta_clean || !acknowledge_sync_clean);
          if (!start_clean) begin
            // still in the power-on reset, nothing taken, every cleared
            // flop low
            assert (src_por && dst_por);
            assert (!took && taken == '0 && settled_count == '0 && !tracking);
            assert (stage_first == 2'd0 && stage_second == 2'd0 && !discard_first
                && !discard_second);
            assert (!src_cleared || !dut.request_reg);
            assert (!dst_cleared || (!dut.acknowledge_reg && !dut.valid_reg));
            assert (!request_meta_clean || !dut.request_sync_inst.meta_reg);
            assert (!request_sync_clean || !dut.request_sync_inst.sync_reg);
            assert (!acknowledge_meta_clean || !dut.acknowledge_sync_inst.meta_reg);
            assert (!acknowledge_sync_clean || !dut.acknowledge_sync_inst.sync_reg);
            assert (!dst_cleared || src_rst_meta == dut.src_rst_sync.meta_reg);
            assert (!request_sync_clean || src_rst_seen == dut.src_rst_sync.sync_reg);
          end
        end
      end else begin : g_start
        assign start_clean = 1'b1;
      end

      always @(*) begin
        if (start_clean) assert (&chain_bits && &count_bits);
      end
    end
  endgenerate

  // reachability
  logic dst_reset_seen = 1'b0;
  logic src_reset_seen = 1'b0;

  always @(posedge dst_clk) begin
    if (settled && dst_rst) dst_reset_seen <= 1'b1;
  end

  always @(posedge src_clk) begin
    if (settled && src_rst) src_reset_seen <= 1'b1;
  end

  always @(posedge dst_clk) begin
    if (settled) begin
      cover (tracked_settle && dst_valid && tracked_index == 3'd2);
      cover (tracked_settle && dst_valid && src_rst && dst_reset_seen);
      cover (tracked_settle && !dst_valid && src_rst);
      cover (dst_valid && src_reset_seen && dst_reset_seen && src_rst && dst_rst);
    end
  end

endmodule
