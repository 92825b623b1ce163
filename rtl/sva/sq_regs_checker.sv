// APB rules of the register block
module sq_regs_checker (
    input wire clk,
    input wire rst,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pready,
    input wire s_apb_pslverr
);

  // every access completes in its access phase, and only that phase can fail
  access_without_wait :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable |-> s_apb_pready);
  error_only_in_access :
  assert property (@(posedge clk) disable iff (rst) s_apb_pslverr |-> s_apb_psel && s_apb_penable);

  // an access phase right after reset was set up in reset, so it is refused
  refused_after_reset :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable && $past(
      rst
  ) |-> s_apb_pslverr);

endmodule

bind sq_regs sq_regs_checker checker_inst (
    .clk          (clk),
    .rst          (rst),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr)
);
