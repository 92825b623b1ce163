// Cover points of the 1588 port states of every port and their transitions
module sq_port_sel_cover #(
    parameter integer NUM_PORTS = 1
) (
    input wire                   clk,
    input wire                   rst,
    input wire [NUM_PORTS*4-1:0] port_state
);

  logic [NUM_PORTS*4-1:0] state_last;
  logic                   state_known;

  always_ff @(posedge clk) begin
    state_known <= !rst;
    state_last  <= port_state;
  end

  // lint reports the sample arguments as hiding themselves
  /* verilator lint_off VARHIDDEN */
  covergroup cg_port_state with function sample (logic [3:0] now, logic [3:0] last, logic changed);
    state: coverpoint now {
      bins initializing = {4'd1};
      bins faulty = {4'd2};
      bins disabled = {4'd3};
      bins listening = {4'd4};
      bins pre_master = {4'd5};
      bins master = {4'd6};
      bins passive = {4'd7};
      bins uncalibrated = {4'd8};
      bins slave = {4'd9};
    }
    state_change: coverpoint {
      last, now
    } iff (changed) {
      bins faulty_to_initializing = {{4'd2, 4'd1}};
      bins disabled_to_initializing = {{4'd3, 4'd1}};
      bins initializing_to_listening = {{4'd1, 4'd4}};
      bins listening_to_pre_master = {{4'd4, 4'd5}};
      bins listening_to_uncalibrated = {{4'd4, 4'd8}};
      bins listening_to_passive = {{4'd4, 4'd7}};
      bins pre_master_to_master = {{4'd5, 4'd6}};
      bins master_to_uncalibrated = {{4'd6, 4'd8}};
      bins master_to_passive = {{4'd6, 4'd7}};
      bins passive_to_uncalibrated = {{4'd7, 4'd8}};
      bins passive_to_pre_master = {{4'd7, 4'd5}};
      bins uncalibrated_to_slave = {{4'd8, 4'd9}};
      bins slave_to_uncalibrated = {{4'd9, 4'd8}};
      bins uncalibrated_to_listening = {{4'd8, 4'd4}};
      bins slave_to_listening = {{4'd9, 4'd4}};
      bins slave_to_pre_master = {{4'd9, 4'd5}};
      bins slave_to_passive = {{4'd9, 4'd7}};
      bins uncalibrated_to_passive = {{4'd8, 4'd7}};
    }
    // the formatter would join these two bins onto one line
    // verilog_format: off
    entered: coverpoint now iff (changed) {
      bins faulty = {4'd2};
      bins disabled = {4'd3};
    }
    // verilog_format: on
  endgroup
  /* verilator lint_on VARHIDDEN */

  cg_port_state port_state_cover = new();

  // one sample per port and cycle, into the same bins
  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_state_cover.sample(port_state[p*4+:4], state_last[p*4+:4],
                                state_known && port_state[p*4+:4] != state_last[p*4+:4]);
      end
    end
  end

endmodule

bind sq_port_sel sq_port_sel_cover #(
    .NUM_PORTS(NUM_PORTS)
) cover_inst (
    .clk       (clk),
    .rst       (rst),
    .port_state(port_state)
);
