// Median of the three to five samples held in a window.
// We compare the held samples pairwise, one pair a cycle through a single
// comparator, and give each comparison's rank point to the larger sample,
// ties going to the later position. The ranks then form a permutation, and
// a scan over the candidates picks the one holding the wanted rank, the
// lower median for an even count.
module sq_delay_median (
    input wire clk,
    input wire rst,

    input wire         start,
    input wire [319:0] samples,
    input wire [  2:0] count,

    output wire        done,
    output wire [63:0] median
);

  localparam [2:0] LAST = 3'd4;
  localparam [3:0] LAST_PAIR = 4'd9;

  reg     [ 3:0] pair_reg;
  reg            pairing_reg;
  reg     [ 2:0] candidate_reg;
  reg            running_reg;
  reg     [ 2:0] target_reg;
  reg     [ 2:0] count_reg;
  reg     [ 2:0] rank_reg        [0:4];
  reg     [63:0] median_reg;
  reg            done_reg;

  reg     [ 2:0] first;
  reg     [ 2:0] second;
  wire    [ 2:0] pick;
  wire    [63:0] first_sample;
  wire    [63:0] candidate;
  wire           both_held;
  wire           first_not_above;

  integer        j;

  // pairs (first, second) with first < second
  always @(*) begin
    case (pair_reg)
      4'd0: {first, second} = {3'd0, 3'd1};
      4'd1: {first, second} = {3'd0, 3'd2};
      4'd2: {first, second} = {3'd1, 3'd2};
      4'd3: {first, second} = {3'd0, 3'd3};
      4'd4: {first, second} = {3'd1, 3'd3};
      4'd5: {first, second} = {3'd2, 3'd3};
      4'd6: {first, second} = {3'd0, 3'd4};
      4'd7: {first, second} = {3'd1, 3'd4};
      4'd8: {first, second} = {3'd2, 3'd4};
      default: {first, second} = {3'd3, 3'd4};
    endcase
  end

  // the second operand doubles as the candidate of the scan
  assign pick = pairing_reg ? second : candidate_reg;
  assign first_sample = samples[first*64+:64];
  assign candidate = samples[pick*64+:64];
  assign both_held = (second < count_reg);
  assign first_not_above = $signed(first_sample) <= $signed(candidate);

  always @(posedge clk) begin
    if (rst) begin
      pair_reg      <= 4'd0;
      pairing_reg   <= 1'b0;
      candidate_reg <= 3'd0;
      running_reg   <= 1'b0;
      target_reg    <= 3'd0;
      count_reg     <= 3'd0;
      median_reg    <= 64'd0;
      done_reg      <= 1'b0;
      for (j = 0; j < 5; j = j + 1) begin
        rank_reg[j] <= 3'd0;
      end
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        pair_reg      <= 4'd0;
        pairing_reg   <= 1'b1;
        candidate_reg <= 3'd0;
        running_reg   <= 1'b0;
        count_reg     <= count;
        target_reg    <= (count - 3'd1) >> 1;
        for (j = 0; j < 5; j = j + 1) begin
          rank_reg[j] <= 3'd0;
        end
      end else if (pairing_reg) begin
        if (both_held) begin
          if (first_not_above) begin
            rank_reg[second] <= rank_reg[second] + 3'd1;
          end else begin
            rank_reg[first] <= rank_reg[first] + 3'd1;
          end
        end
        pair_reg <= pair_reg + 4'd1;
        if (pair_reg == LAST_PAIR) begin
          pairing_reg <= 1'b0;
          running_reg <= 1'b1;
        end
      end else if (running_reg) begin
        if ((candidate_reg < count_reg) && (rank_reg[candidate_reg] == target_reg)) begin
          median_reg <= candidate;
        end
        if (candidate_reg == LAST) begin
          running_reg <= 1'b0;
          done_reg    <= 1'b1;
        end else begin
          candidate_reg <= candidate_reg + 3'd1;
        end
      end
    end
  end

  assign done   = done_reg;
  assign median = median_reg;

endmodule
