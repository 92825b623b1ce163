// The held Announce is taken before the next one arrives
module sq_port_sel_table_checker (
    input wire clk,
    input wire rst,
    input wire hold,
    input wire ann_valid,
    input wire ann_pending_reg
);

  held_announce_kept :
  assert property (@(posedge clk) disable iff (rst) !(ann_valid && ann_pending_reg && hold));

endmodule

bind sq_port_sel_table sq_port_sel_table_checker checker_inst (
    .clk            (clk),
    .rst            (rst),
    .hold           (hold),
    .ann_valid      (ann_valid),
    .ann_pending_reg(ann_pending_reg)
);
