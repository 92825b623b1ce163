// Cover points of the transparent clock: drops, flushes, corrections, buffer levels
module sq_tc_cover #(
    parameter integer FLUSH_W = 7
) (
    input wire               clk,
    input wire               rst,
    input wire [        1:0] inc_drop_space,
    input wire [        1:0] inc_drop_ts,
    input wire [        1:0] inc_drop_age,
    input wire [FLUSH_W-1:0] inc_drop_flush_0,
    input wire [FLUSH_W-1:0] inc_drop_flush_1,
    input wire [        1:0] flush,
    input wire               mode_off
);

  // A flush that is not a mode change comes from the egress link falling.
  wire [1:0] flushed = {inc_drop_flush_1 != '0, inc_drop_flush_0 != '0};
  wire [1:0] flush_link = flush & flushed & {2{!mode_off}};
  wire [1:0] flush_mode = flush & flushed & {2{mode_off}};

  covergroup cg_tc_drops @(posedge clk iff (!rst));
    space_0: coverpoint inc_drop_space[0] {bins hit = {1'b1};}
    space_1: coverpoint inc_drop_space[1] {bins hit = {1'b1};}
    ts_0: coverpoint inc_drop_ts[0] {bins hit = {1'b1};}
    ts_1: coverpoint inc_drop_ts[1] {bins hit = {1'b1};}
    age_0: coverpoint inc_drop_age[0] {bins hit = {1'b1};}
    age_1: coverpoint inc_drop_age[1] {bins hit = {1'b1};}
    flush_link_0: coverpoint flush_link[0] {bins hit = {1'b1};}
    flush_link_1: coverpoint flush_link[1] {bins hit = {1'b1};}
    flush_mode_0: coverpoint flush_mode[0] {bins hit = {1'b1};}
    flush_mode_1: coverpoint flush_mode[1] {bins hit = {1'b1};}
  endgroup

  cg_tc_drops tc_drops = new();

endmodule

// per direction, summed over both: corrections, buffer and slot levels
module sq_tc_path_cover #(
    parameter integer SLOTS_LOG2 = 5
) (
    input wire                clk,
    input wire                rst,
    input wire                inc_corrected,
    input wire                inc_drop_space,
    input wire                fwd_select,
    input wire [         1:0] transport,
    input wire                in_frame,
    input wire                storing,
    input wire                buffer_full,
    input wire                queue_full,
    input wire [SLOTS_LOG2:0] frame_count,
    input wire                reader_held,
    input wire                checksum_done,
    input wire                checksum_udp,
    input wire [        15:0] checksum_old,
    input wire [        15:0] checksum_updated,
    input wire                correction_done,
    input wire [        63:0] correction_old,
    input wire                correction_overflow
);

  // the burst of minimum frames that arrives behind one maximum-length frame
  localparam int BURST_FRAMES = 19;

  localparam logic [63:0] CORRECTION_MAX = 64'h7FFF_FFFF_FFFF_FFFF;

  // a frame in the middle of being written, and a correction that saturates
  wire writing = in_frame && storing;
  wire saturated = correction_old == CORRECTION_MAX || correction_overflow;

  wire [SLOTS_LOG2+1:0] held = {1'b0, frame_count} + {{(SLOTS_LOG2 + 1) {1'b0}}, reader_held};

  covergroup cg_tc_path @(posedge clk iff (!rst));
    corrected: coverpoint transport iff (inc_corrected) {
      bins layer2 = {2'd0}; bins ipv4 = {2'd1}; bins ipv6 = {2'd2};
    }
    checksum_zero_kept: coverpoint checksum_done && checksum_udp && checksum_old == 16'h0000 {
      bins hit = {1'b1};
    }
    checksum_zero_sent_ones: coverpoint checksum_done && checksum_udp
        && checksum_old != 16'h0000 && checksum_updated == 16'h0000 {
      bins hit = {1'b1};
    }
    saturated: coverpoint correction_done && saturated {bins hit = {1'b1};}
    select_while_writing: coverpoint fwd_select && writing {bins hit = {1'b1};}
    drop_buffer_full: coverpoint inc_drop_space && buffer_full {bins hit = {1'b1};}
    drop_queue_full: coverpoint inc_drop_space && !buffer_full && queue_full {bins hit = {1'b1};}
    burst_held: coverpoint held >= (SLOTS_LOG2 + 2)'(BURST_FRAMES) {bins hit = {1'b1};}
  endgroup

  cg_tc_path tc_path = new();

endmodule

bind sq_tc sq_tc_cover #(
    .FLUSH_W(FLUSH_W)
) cover_inst (
    .clk             (clk),
    .rst             (rst),
    .inc_drop_space  (inc_drop_space),
    .inc_drop_ts     (inc_drop_ts),
    .inc_drop_age    (inc_drop_age),
    .inc_drop_flush_0(inc_drop_flush[0]),
    .inc_drop_flush_1(inc_drop_flush[1]),
    .flush           (flush),
    .mode_off        (mode_off)
);

bind sq_tc_path sq_tc_path_cover #(
    .SLOTS_LOG2(SLOTS_LOG2)
) cover_inst (
    .clk(clk),
    .rst(rst),
    .inc_corrected(inc_corrected),
    .inc_drop_space(inc_drop_space),
    .fwd_select(fwd_select),
    .transport(egress.head_transport_reg),
    .in_frame(ingress.in_frame_reg),
    .storing(ingress.storing_reg),
    .buffer_full(ingress.full_reg),
    .queue_full(slots_full),
    .frame_count(frame_count),
    .reader_held(reader_held),
    .checksum_done(egress.correct.valid_reg[7]),
    .checksum_udp(egress.correct.udp_reg[8]),
    .checksum_old(egress.correct.old_checksum_reg[8]),
    .checksum_updated(egress.correct.updated),
    .correction_done(egress.correct.valid_reg[3]),
    .correction_old(egress.correct.old_value_reg[4]),
    .correction_overflow(egress.correct.overflow_up)
);
