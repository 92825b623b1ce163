// Dataset comparison of IEEE 1588-2019, 9.3.4, in two register stages.
// Stage one makes the wide magnitude compares, stage two walks the decision
// of Figures 34 and 35. An invalid side always loses, and when both sides
// are valid an error result (equal identities) counts as a win for A.
`include "sq_widths.vh"

module sq_port_sel_compare (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     a_valid,
    input  wire [            111:0] a_priority,
    input  wire [             15:0] a_steps,
    input  wire [`SQ_PORT_ID_W-1:0] a_sender,
    input  wire [`SQ_PORT_ID_W-1:0] a_receiver,
    input  wire                     b_valid,
    input  wire [            111:0] b_priority,
    input  wire [             15:0] b_steps,
    input  wire [`SQ_PORT_ID_W-1:0] b_sender,
    input  wire [`SQ_PORT_ID_W-1:0] b_receiver,
    output wire [              2:0] result
);

  localparam [2:0] RESULT_A_BETTER = 3'd0;
  localparam [2:0] RESULT_A_TOPOLOGY = 3'd1;
  localparam [2:0] RESULT_B_BETTER = 3'd2;
  localparam [2:0] RESULT_B_TOPOLOGY = 3'd3;
  localparam [2:0] RESULT_ERROR1 = 3'd4;
  localparam [2:0] RESULT_ERROR2 = 3'd5;

  // stage one
  reg         a_valid_reg;
  reg         b_valid_reg;
  reg         attributes_less_reg;
  reg         attributes_equal_reg;
  reg         gm_less_reg;
  reg         gm_equal_reg;
  reg         a_far_behind_reg;
  reg         b_far_behind_reg;
  reg         a_more_steps_reg;
  reg         b_more_steps_reg;
  reg         a_receiver_less_reg;
  reg         a_receiver_equal_reg;
  reg         b_receiver_less_reg;
  reg         b_receiver_equal_reg;
  reg         sender_less_reg;
  reg         sender_equal_reg;
  reg         receiver_port_less_reg;
  reg         receiver_port_equal_reg;

  wire [16:0] a_steps_plus_one = {1'b0, a_steps} + 17'd1;
  wire [16:0] b_steps_plus_one = {1'b0, b_steps} + 17'd1;

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= a_valid;
      b_valid_reg <= b_valid;
    end
  end

  always @(posedge clk) begin
    attributes_less_reg     <= a_priority[111:64] < b_priority[111:64];
    attributes_equal_reg    <= a_priority[111:64] == b_priority[111:64];
    gm_less_reg             <= a_priority[63:0] < b_priority[63:0];
    gm_equal_reg            <= a_priority[63:0] == b_priority[63:0];
    a_far_behind_reg        <= {1'b0, a_steps} > b_steps_plus_one;
    b_far_behind_reg        <= {1'b0, b_steps} > a_steps_plus_one;
    a_more_steps_reg        <= a_steps > b_steps;
    b_more_steps_reg        <= b_steps > a_steps;
    a_receiver_less_reg     <= a_receiver < a_sender;
    a_receiver_equal_reg    <= a_receiver == a_sender;
    b_receiver_less_reg     <= b_receiver < b_sender;
    b_receiver_equal_reg    <= b_receiver == b_sender;
    sender_less_reg         <= a_sender < b_sender;
    sender_equal_reg        <= a_sender == b_sender;
    receiver_port_less_reg  <= a_receiver[15:0] < b_receiver[15:0];
    receiver_port_equal_reg <= a_receiver[15:0] == b_receiver[15:0];
  end

  // stage two
  reg [2:0] result_next;
  reg [2:0] result_reg;

  always @(*) begin
    if (!b_valid_reg) begin
      result_next = RESULT_A_BETTER;
    end else if (!a_valid_reg) begin
      result_next = RESULT_B_BETTER;
    end else if (!gm_equal_reg) begin
      // part one, lower attributes win with the grandmaster identity last
      if (attributes_less_reg || (attributes_equal_reg && gm_less_reg)) begin
        result_next = RESULT_A_BETTER;
      end else begin
        result_next = RESULT_B_BETTER;
      end
    end else if (a_far_behind_reg) begin
      result_next = RESULT_B_BETTER;
    end else if (b_far_behind_reg) begin
      result_next = RESULT_A_BETTER;
    end else if (a_more_steps_reg) begin
      if (a_receiver_equal_reg) begin
        result_next = RESULT_ERROR1;
      end else if (a_receiver_less_reg) begin
        result_next = RESULT_B_BETTER;
      end else begin
        result_next = RESULT_B_TOPOLOGY;
      end
    end else if (b_more_steps_reg) begin
      if (b_receiver_equal_reg) begin
        result_next = RESULT_ERROR1;
      end else if (b_receiver_less_reg) begin
        result_next = RESULT_A_BETTER;
      end else begin
        result_next = RESULT_A_TOPOLOGY;
      end
    end else if (!sender_equal_reg) begin
      result_next = sender_less_reg ? RESULT_A_TOPOLOGY : RESULT_B_TOPOLOGY;
    end else if (!receiver_port_equal_reg) begin
      result_next = receiver_port_less_reg ? RESULT_A_TOPOLOGY : RESULT_B_TOPOLOGY;
    end else begin
      result_next = RESULT_ERROR2;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      result_reg <= RESULT_A_BETTER;
    end else begin
      result_reg <= result_next;
    end
  end

  assign result = result_reg;

endmodule
