// Assertions for the transparent clock writer
module sq_tc_ingress_checker #(
    parameter integer ADDR_W = 10
) (
    input wire              clk,
    input wire              rst,
    input wire              end_reg,
    input wire              slots_full,
    input wire              push_valid,
    input wire              drop_space,
    input wire              drop_flush,
    input wire [  ADDR_W:0] release_ptr,
    input wire [  ADDR_W:0] commit_ptr,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr
);

  localparam integer PTR_W = ADDR_W + 1;
  localparam [PTR_W-1:0] BUFFER_WORDS = {1'b1, {ADDR_W{1'b0}}};

  wire [ PTR_W-1:0] held = commit_ptr - release_ptr;
  wire [ADDR_W-1:0] write_offset = wr_addr - release_ptr[ADDR_W-1:0];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // One outcome per frame. A space drop comes in the cycle after the last
  // word, a push two cycles later with the second header write, and a flush
  // drop in either or in a header cycle.
  a_one_outcome :
  assert property ($onehot0({push_valid, drop_space, drop_flush}));
  a_space_after_last :
  assert property (drop_space |-> end_reg);
  a_push_after_header :
  assert property (push_valid |-> $past(end_reg, 2) && wr_en);
  a_flush_drop_in_time :
  assert property (drop_flush |-> end_reg || $past(end_reg) || $past(end_reg, 2));

  // a push always finds a free slot
  a_push_not_full :
  assert property (push_valid |-> !slots_full);

  // commit_ptr moves only past a pushed frame
  a_commit_on_push :
  assert property (!$past(rst) && commit_ptr != $past(commit_ptr) |-> $past(push_valid));

  // The committed words never outgrow the buffer, and no write lands on one.
  a_held_fits :
  assert property (held <= BUFFER_WORDS);
  a_write_free_word :
  assert property (wr_en |-> {1'b0, write_offset} >= held);

endmodule

bind sq_tc_ingress sq_tc_ingress_checker #(
    .ADDR_W(ADDR_W)
) checker_inst (
    .clk        (clk),
    .rst        (rst),
    .end_reg    (end_reg),
    .slots_full (slots_full),
    .push_valid (push_valid),
    .drop_space (drop_space),
    .drop_flush (drop_flush),
    .release_ptr(release_ptr),
    .commit_ptr (commit_ptr),
    .wr_en      (wr_en),
    .wr_addr    (wr_addr)
);
