// Invariants of the event log, the properties of its formal proof bound as
// concurrent assertions
module sq_event_log_checker #(
    parameter integer NUM_SRC = 8
) (
    input wire               clk,
    input wire               rst,
    input wire [        5:0] level_reg,
    input wire               push,
    input wire               pop,
    input wire               drop,
    input wire               full,
    input wire               any_pending,
    input wire               evt_empty,
    input wire [NUM_SRC-1:0] src_valid,
    input wire [NUM_SRC-1:0] pending_reg,
    input wire [NUM_SRC-1:0] grant,
    input wire [NUM_SRC-1:0] coalesce,
    input wire               cnt_clear,
    input wire [       31:0] cnt_evt_coalesced,
    input wire [       31:0] cnt_evt_drop,
    input wire               sts_overflow,
    input wire               written,
    input wire               dropped
);

  level_in_range :
  assert property (@(posedge clk) disable iff (rst) level_reg <= 6'd32);

  empty_matches_level :
  assert property (@(posedge clk) disable iff (rst) evt_empty == (level_reg == 6'd0));


  no_push_into_full :
  assert property (@(posedge clk) disable iff (rst) push |-> !full || pop);

  // a pending event is written or counted, never both and never neither
  pending_accounted :
  assert property (@(posedge clk) disable iff (rst) any_pending |-> push != drop);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (rst) pop |-> level_reg != 6'd0);

  // Record balance: records written since reset equal records popped plus
  // records held.
  logic [31:0] records_written;
  logic [31:0] records_popped;
  logic        checked;

  initial checked = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      records_written <= 32'd0;
      records_popped  <= 32'd0;
      checked         <= 1'b1;
    end else begin
      records_written <= records_written + 32'(push);
      records_popped  <= records_popped + 32'(pop);
    end
  end

  record_balance :
  assert property (@(posedge clk) disable iff (rst)
      checked |-> records_written == records_popped + 32'(level_reg));

  // Event balance over one cycle: the events pending before the edge plus
  // those raised equal those pending after it plus those coalesced, written
  // and dropped. A source raised while pending and not granted is coalesced.
  function automatic integer ones(input logic [NUM_SRC-1:0] v);
    integer n;
    n = 0;
    for (int i = 0; i < NUM_SRC; i++) n = n + int'(v[i]);
    return n;
  endfunction

  logic   [NUM_SRC-1:0] pending_next;
  integer               events_in;
  integer               events_out;

  assign pending_next = (pending_reg & ~grant) | src_valid;

  always @(*) begin
    events_in  = ones(pending_reg) + ones(src_valid);
    events_out = ones(pending_next) + ones(coalesce) + int'(push) + int'(drop);
  end

  event_balance :
  assert property (@(posedge clk) disable iff (rst) events_in == events_out);

  grant_only_pending :
  assert property (@(posedge clk) disable iff (rst) (grant & ~pending_reg) == '0);

  one_grant :
  assert property (@(posedge clk) disable iff (rst) ones(grant) == (any_pending ? 1 : 0));

  // the coalesced counter moves by the coalesced events, up to saturation
  logic [31:0] coalesced_last;
  logic [31:0] coalesce_count_last;
  logic        clear_last;
  logic        rst_last;

  initial rst_last = 1'b1;

  always @(posedge clk) begin
    coalesced_last      <= cnt_evt_coalesced;
    coalesce_count_last <= 32'(ones(coalesce));
    clear_last          <= cnt_clear;
    rst_last            <= rst;
  end

  // $past reaches the cycle before a reset, so the first cycle after one is
  // skipped
  level_follows_push_pop :
  assert property (@(posedge clk) disable iff (rst) !rst_last |-> level_reg == $past(
      level_reg
  ) + {5'd0, $past(
      push
  )} - {5'd0, $past(
      pop
  )});

  // (a counter showing all ones may have been cut short by saturation)
  coalesced_counted :
  assert property (@(posedge clk) disable iff (rst) !rst_last && cnt_evt_coalesced != '1
      |-> cnt_evt_coalesced == (clear_last ? 32'd0 : coalesced_last) + coalesce_count_last);

  // every drop is counted and sets the overflow flag, written and dropped
  // follow push and drop by one cycle
  drop_counted :
  assert property (@(posedge clk) disable iff (rst)
      drop && !cnt_clear && cnt_evt_drop != '1 |=> cnt_evt_drop == $past(
      cnt_evt_drop
  ) + 32'd1);

  drop_counted_with_clear :
  assert property (@(posedge clk) disable iff (rst) drop && cnt_clear |=> cnt_evt_drop == 32'd1);

  drop_sets_overflow :
  assert property (@(posedge clk) disable iff (rst) drop |=> sts_overflow);

  logic push_last;
  logic drop_last;

  always @(posedge clk) begin
    push_last <= push;
    drop_last <= drop;
  end

  written_follows_push :
  assert property (@(posedge clk) disable iff (rst) !rst_last |-> written == push_last);

  dropped_follows_drop :
  assert property (@(posedge clk) disable iff (rst) !rst_last |-> dropped == drop_last);

  // a push with a pop when full is kept, and the level stays full
  kept_on_pop_when_full :
  assert property (@(posedge clk) disable iff (rst) full && pop && any_pending |-> push && !drop);

  // Round robin: a pending source is granted within NUM_SRC cycles.
  logic [7:0] age[NUM_SRC];

  always @(posedge clk) begin
    for (int i = 0; i < NUM_SRC; i++) begin
      if (rst || !pending_reg[i] || grant[i]) age[i] <= 8'd0;
      else if (age[i] != 8'hFF) age[i] <= age[i] + 8'd1;
    end
  end

  for (genvar i = 0; i < NUM_SRC; i++) begin : g_age
    round_robin_bound :
    assert property (@(posedge clk) disable iff (rst) checked |-> 32'(age[i]) < NUM_SRC);
  end

endmodule

bind sq_event_log sq_event_log_checker #(
    .NUM_SRC(NUM_SRC)
) checker_inst (
    .clk              (clk),
    .rst              (rst),
    .level_reg        (level_reg),
    .push             (push),
    .pop              (pop),
    .drop             (drop),
    .full             (full),
    .any_pending      (any_pending),
    .evt_empty        (evt_empty),
    .src_valid        (src_valid),
    .pending_reg      (pending_reg),
    .grant            (grant),
    .coalesce         (coalesce),
    .cnt_clear        (cnt_clear),
    .cnt_evt_coalesced(cnt_evt_coalesced),
    .cnt_evt_drop     (cnt_evt_drop),
    .sts_overflow     (sts_overflow),
    .written          (written),
    .dropped          (dropped)
);
