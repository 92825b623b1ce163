// Formal wrapper for sq_event_log
module sq_event_log_props #(
    parameter integer NUM_SRC = 3
) (
    input logic                  clk,
    input logic                  rst,
    input logic [   NUM_SRC-1:0] src_valid,
    input logic [NUM_SRC*32-1:0] src_data,
    input logic [         47:0] tod_sec,
    input logic [         29:0] tod_ns,
    input logic                  evt_pop,
    input logic                  cnt_clear
);

  localparam integer COUNT_W = 3;
  localparam [5:0] DEPTH = 6'd32;

  // every source logs its own code, one more than its index
  logic [NUM_SRC*8-1:0] src_code;
  logic [NUM_SRC*4-1:0] src_port;

  for (genvar i = 0; i < NUM_SRC; i++) begin : g_code
    assign src_code[i*8+:8] = 8'(i + 1);
    assign src_port[i*4+:4] = 4'(i);
  end

  logic [127:0] evt_head;
  logic [  5:0] evt_level;
  logic         evt_empty;
  logic         sts_overflow;
  logic [ 31:0] cnt_evt_coalesced;
  logic [ 31:0] cnt_evt_drop;
  logic         written;
  logic [  7:0] written_code;
  logic         dropped;

  sq_event_log #(
      .NUM_SRC(NUM_SRC)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .src_valid        (src_valid),
      .src_data         (src_data),
      .src_code         (src_code),
      .src_port         (src_port),
      .tod_sec          (tod_sec),
      .tod_ns           (tod_ns),
      .evt_pop          (evt_pop),
      .cnt_clear        (cnt_clear),
      .evt_head         (evt_head),
      .evt_level        (evt_level),
      .evt_empty        (evt_empty),
      .sts_overflow     (sts_overflow),
      .cnt_evt_coalesced(cnt_evt_coalesced),
      .cnt_evt_drop     (cnt_evt_drop),
      .written          (written),
      .written_code     (written_code),
      .dropped          (dropped)
  );

  // start in reset
  logic started = 1'b0;
  logic checking = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    checking <= started && !rst;
  end

  always @(*) begin
    if (!started) assume (rst);
  end

  // Events raised, and those still pending inside the log, which is the one
  // internal count we read.
  logic [COUNT_W-1:0] raised;
  logic [COUNT_W-1:0] pending;

  always @(*) begin
    raised  = '0;
    pending = '0;
    for (int i = 0; i < NUM_SRC; i++) begin
      raised  = raised + COUNT_W'(src_valid[i]);
      pending = pending + COUNT_W'(dut.pending_reg[i]);
    end
  end

  // last cycle
  logic [COUNT_W-1:0] raised_last;
  logic [COUNT_W-1:0] pending_last;
  logic [        3:0] coalesced_last;
  logic [        3:0] drop_last;
  logic               drop_full;
  logic               clear_last;
  logic [        5:0] level_last;
  logic               pop_last;
  logic               full_pop_last;

  always @(posedge clk) begin
    raised_last    <= raised;
    pending_last   <= pending;
    coalesced_last <= cnt_evt_coalesced[3:0];
    drop_last      <= cnt_evt_drop[3:0];
    drop_full      <= &cnt_evt_drop;
    clear_last     <= cnt_clear;
    level_last     <= evt_level;
    pop_last       <= evt_pop && !evt_empty;
    full_pop_last  <= evt_level == DEPTH && evt_pop && pending != '0;
  end

  // Each event raised last cycle is coalesced, still pending, written or
  // dropped, and exactly one of them. A counter moves by a few counts a
  // cycle, so its low bits are enough. A counter that is saturated now may
  // have been cut short in the last step, so the balance is not checked
  // while it shows all ones (an unbounded proof finds the step that
  // saturates it, which a bounded one never reaches).
  logic [3:0] coalesced_step;
  logic       counting;

  assign coalesced_step = cnt_evt_coalesced[3:0] - (clear_last ? 4'd0 : coalesced_last);
  assign counting = !(&cnt_evt_coalesced);

  // Cycles each source has been pending without a grant. The round robin
  // reaches every source within NUM_SRC cycles.
  logic [COUNT_W-1:0] age[NUM_SRC];

  always @(posedge clk) begin
    for (int i = 0; i < NUM_SRC; i++) begin
      if (rst || !dut.pending_reg[i] || dut.grant[i]) age[i] <= '0;
      else age[i] <= age[i] + 1'b1;
    end
  end

  // properties
  always @(posedge clk) begin
    if (checking && !rst) begin
      if (counting) begin
        assert (coalesced_step <= 4'(raised_last));
        assert (4'(pending_last) + 4'(raised_last) == 4'(pending) + coalesced_step
                + 4'(written) + 4'(dropped));
      end
      assert (!(written && dropped));
      assert (!dropped || sts_overflow);
      assert (!dropped || clear_last || drop_full || cnt_evt_drop[3:0] == drop_last + 4'd1);
      assert (!full_pop_last || (written && !dropped && evt_level == DEPTH));
      assert (evt_level <= DEPTH);
      assert (evt_level == level_last + 6'(written) - 6'(pop_last));
      assert (!dropped || level_last == DEPTH);
    end
  end

  for (genvar i = 0; i < NUM_SRC; i++) begin : g_age
    always @(posedge clk) begin
      if (checking && !rst) assert (age[i] < NUM_SRC);
    end
  end

  // reachability
  always @(posedge clk) begin
    if (checking && !rst) begin
      cover (full_pop_last && written);
      cover (dropped && coalesced_step != 0);
      cover (raised_last == 3'd3 && written);
    end
  end

endmodule
