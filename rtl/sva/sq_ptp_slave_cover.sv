// Cover points of the slave side: other-source records, and the gap record and Delay_Resp wait across a parent change
`include "sq_widths.vh"

module sq_ptp_slave_cover #(
    parameter integer RECORDS = 4
) (
    input logic                             clk,
    input logic                             rst,
    input logic [             `SQ_PS_W-1:0] port_state,
    input logic [        `SQ_PORT_ID_W-1:0] parent_port_id,
    input logic                             msg_valid,
    input logic [                      3:0] msg_type,
    input logic [                     15:0] msg_seq,
    input logic [        `SQ_PORT_ID_W-1:0] msg_source,
    input logic [                     31:0] msg_ts_ns,
    input logic                             parent_stored_reg,
    input logic                             resp_wait_reg,
    input logic [        `SQ_PORT_ID_W-1:0] parent_source_reg,
    input logic [              RECORDS-1:0] other_active_reg,
    input logic [RECORDS*`SQ_PORT_ID_W-1:0] other_source_reg,
    input logic [           RECORDS*16-1:0] other_seq_reg
);

  `include "sq_defs.vh"

  wire is_sync = msg_valid && msg_type == SQ_MSG_SYNC;
  wire is_follow_up = msg_valid && msg_type == SQ_MSG_FOLLOW_UP;
  wire slave_mode = port_state == SQ_PS_UNCALIBRATED || port_state == SQ_PS_SLAVE;
  wire parent_sync = is_sync && slave_mode && msg_source == parent_port_id;

  logic [RECORDS-1:0] holds_source;
  logic [RECORDS-1:0] completes;

  always_comb begin
    for (int record = 0; record < RECORDS; record++) begin
      holds_source[record] = other_active_reg[record] &&
          other_source_reg[record*`SQ_PORT_ID_W+:`SQ_PORT_ID_W] == msg_source;
      completes[record] = is_follow_up && msg_ts_ns < 32'd1000000000 && holds_source[record] &&
          other_seq_reg[record*16+:16] == msg_seq;
    end
  end

  wire all_open = &other_active_reg;
  wire oldest_replaced = is_sync && !parent_sync && all_open && holds_source == '0;
  wire interleaved_pair = completes != '0 && (other_active_reg & ~completes) != '0;
  wire parent_dropped = slave_mode && parent_stored_reg && !parent_sync &&
      parent_port_id != parent_source_reg;
  wire wait_ended = slave_mode && resp_wait_reg && parent_port_id != parent_source_reg;
  wire sampled = all_open || oldest_replaced || interleaved_pair || parent_dropped || wait_ended;

  // sampled from an always block, as in the fault manager cover
  /* verilator lint_off VARHIDDEN */
  covergroup cg_ptp_slave_records with function sample (
      logic four_open, logic replaced, logic interleaved, logic dropped, logic ended
  );
    all_records_open: coverpoint four_open {bins hit = {1'b1};}
    oldest_record_replaced: coverpoint replaced {bins hit = {1'b1};}
    pair_with_other_open: coverpoint interleaved {bins hit = {1'b1};}
    parent_sync_dropped: coverpoint dropped {bins hit = {1'b1};}
    delay_resp_wait_ended: coverpoint ended {bins hit = {1'b1};}
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_ptp_slave_records records = new();

  always @(posedge clk) begin
    if (!rst && sampled) begin
      records.sample(all_open, oldest_replaced, interleaved_pair, parent_dropped, wait_ended);
    end
  end

endmodule

bind sq_ptp_slave sq_ptp_slave_cover cover_inst (
    .clk              (clk),
    .rst              (rst),
    .port_state       (port_state),
    .parent_port_id   (parent_port_id),
    .msg_valid        (msg_valid),
    .msg_type         (msg_type),
    .msg_seq          (msg_seq),
    .msg_source       (msg_source),
    .msg_ts_ns        (msg_ts_ns),
    .parent_stored_reg(parent_stored_reg),
    .resp_wait_reg    (resp_wait_reg),
    .parent_source_reg(parent_source_reg),
    .other_active_reg (other_active_reg),
    .other_source_reg (other_source_reg),
    .other_seq_reg    (other_seq_reg)
);
