// Invariants of port selection
module sq_port_sel_checker #(
    parameter integer NUM_PORTS = 1
) (
    input wire                   clk,
    input wire                   rst,
    input wire [NUM_PORTS*4-1:0] port_state,
    input wire                   recovery_valid,
    input wire                   recovery_port,
    input wire [  NUM_PORTS-1:0] eligible,
    input wire [  NUM_PORTS-1:0] ann_valid,
    input wire [  NUM_PORTS-1:0] evt_master_loss
);

  localparam [3:0] INITIALIZING = 4'd1;
  localparam [3:0] SLAVE = 4'd9;
  localparam [3:0] UNCALIBRATED = 4'd8;
  localparam integer ANNOUNCE_SPACING = 16;
  // a run in progress, then the move to PASSIVE
  localparam integer INELIGIBLE_LIMIT = 15;

  function automatic integer tracking_ports(input [NUM_PORTS*4-1:0] states);
    integer p;
    begin
      tracking_ports = 0;
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (states[p*4+:4] == UNCALIBRATED || states[p*4+:4] == SLAVE) begin
          tracking_ports = tracking_ports + 1;
        end
      end
    end
  endfunction

  one_recovery_port :
  assert property (@(posedge clk) disable iff (rst) tracking_ports(port_state) <= 1);

  recovery_valid_matches :
  assert property (@(posedge clk) disable iff (rst) recovery_valid == (tracking_ports(
      port_state
  ) == 1));

  recovery_port_tracks :
  assert property (@(posedge clk) disable iff (rst)
      recovery_valid |-> port_state[recovery_port*4+:4] == UNCALIBRATED ||
      port_state[recovery_port*4+:4] == SLAVE);

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      reg [4:0] since_announce;

      always @(posedge clk) begin
        if (rst) begin
          since_announce <= 5'd31;
        end else if (ann_valid[port]) begin
          since_announce <= 5'd0;
        end else if (since_announce != 5'd31) begin
          since_announce <= since_announce + 5'd1;
        end
      end

      // the held Announce must be taken before the next one arrives
      announce_spacing :
      assert property (@(posedge clk) disable iff (rst)
          ann_valid[port] |-> since_announce >= ANNOUNCE_SPACING - 1);

      wire       tracking = port_state[port*4+:4] == UNCALIBRATED || port_state[port*4+:4] == SLAVE;
      reg        tracking_last;
      reg  [4:0] ineligible_cycles;

      always @(posedge clk) begin
        if (rst) begin
          tracking_last     <= 1'b0;
          ineligible_cycles <= 5'd0;
        end else begin
          tracking_last     <= tracking;
          ineligible_cycles <= (tracking && !eligible[port]) ? ineligible_cycles + 5'd1 : 5'd0;
        end
      end

      // a port starts to track only when eligible in the deciding cycle
      tracking_needs_eligible :
      assert property (@(posedge clk) disable iff (rst) tracking && !tracking_last |-> $past(
          eligible[port]
      ));

      ineligible_stops_tracking :
      assert property (@(posedge clk) disable iff (rst) ineligible_cycles <= INELIGIBLE_LIMIT);

      state_code_valid :
      assert property (@(posedge clk) disable iff (rst)
          port_state[port*4+:4] >= INITIALIZING && port_state[port*4+:4] <= SLAVE);

      loss_is_a_pulse :
      assert property (@(posedge clk) disable iff (rst) evt_master_loss[port] |=> !evt_master_loss[port]);
    end
  endgenerate

endmodule

bind sq_port_sel sq_port_sel_checker #(
    .NUM_PORTS(NUM_PORTS)
) checker_inst (
    .clk            (clk),
    .rst            (rst),
    .port_state     (port_state),
    .recovery_valid (recovery_valid),
    .recovery_port  (recovery_port),
    .eligible       (eligible),
    .ann_valid      (ann_valid),
    .evt_master_loss(evt_master_loss)
);
