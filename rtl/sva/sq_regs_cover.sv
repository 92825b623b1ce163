// Cover points of the registers: commit and shadow writes that meet, and the TOD_NS snapshot
module sq_regs_cover (
    input wire        clk,
    input wire        rst,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire        pps_tick,
    input wire        cfg_commit
);

  localparam [11:0] ADDR_CTRL = 12'h008;
  localparam [11:0] ADDR_TOD_NS = 12'h040;

  // Addresses with shadowed fields, as given in the register tables. A port
  // register is checked by its offset in the port block.
  function automatic logic shadowed(input logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    if (word >= 12'h400)
      return word[7:0] <= 8'h24 || (word[7:0] >= 8'h2C && word[7:0] <= 8'h3C) || word[7:0] == 8'h64;
    case (word)
      12'h068, 12'h06C, 12'h070, 12'h300, 12'h304: return 1'b1;
      default: ;
    endcase
    if (word >= 12'h100 && word <= 12'h124) return 1'b1;
    if (word >= 12'h180 && word <= 12'h1A8) return 1'b1;
    if (word >= 12'h200 && word <= 12'h208) return 1'b1;
    if (word >= 12'h280 && word <= 12'h2AC) return 1'b1;
    return 1'b0;
  endfunction

  wire write_access = s_apb_psel && s_apb_penable && s_apb_pwrite;
  wire commit_write = write_access && {s_apb_paddr[11:2], 2'b00} == ADDR_CTRL && s_apb_pwdata[0];
  wire tod_read_setup = s_apb_psel && !s_apb_penable && !s_apb_pwrite &&
                        {s_apb_paddr[11:2], 2'b00} == ADDR_TOD_NS;

  // cfg_commit follows the copy by a cycle
  logic shadow_write_at_tick;

  always_ff @(posedge clk) begin
    shadow_write_at_tick <= !rst && write_access && shadowed(s_apb_paddr) && pps_tick;
  end

  covergroup cg_regs_collision @(posedge clk iff (!rst));
    shadow_write_in_copy: coverpoint cfg_commit && shadow_write_at_tick {bins met = {1'b1};}
    commit_at_tick: coverpoint commit_write && pps_tick {bins met = {1'b1};}
    tod_ns_read: coverpoint tod_read_setup {bins latched = {1'b1};}
  endgroup

  cg_regs_collision regs_collision = new();

endmodule

bind sq_regs sq_regs_cover cover_inst (
    .clk          (clk),
    .rst          (rst),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .pps_tick     (pps_tick),
    .cfg_commit   (cfg_commit)
);
