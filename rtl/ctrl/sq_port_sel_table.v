// Foreign-master table of one port, four entries in flops.
// An Announce updates the entry of its sender or takes a free one, a second
// Announce within four intervals qualifies the entry, and an entry that hears
// nothing for the announce receipt timeout is removed. A master that missed
// its Syncs is excluded from the comparison until it delivers three
// consecutive Sync and Follow_Up pairs. While hold is high the table does not
// change, and Announces and pairs that arrive then wait in one-deep buffers.
`include "sq_widths.vh"

module sq_port_sel_table #(
    parameter integer ANN_W = 248
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      hold,
    input  wire                      flush,
    input  wire                      accept,
    input  wire [`SQ_CLOCK_ID_W-1:0] cfg_clock_identity,
    input  wire [              31:0] cfg_announce_interval,
    input  wire [               3:0] cfg_announce_timeout,
    input  wire                      ann_valid,
    input  wire [         ANN_W-1:0] ann_record,
    input  wire                      sync_seen_valid,
    input  wire [ `SQ_PORT_ID_W-1:0] sync_seen_src,
    input  wire                      sync_pair_valid,
    input  wire [ `SQ_PORT_ID_W-1:0] sync_pair_src,
    input  wire                      exclude_valid,
    input  wire [               1:0] exclude_index,
    output wire [               3:0] entry_valid,
    output wire [               3:0] entry_usable,
    output wire [       4*ANN_W-1:0] entry_record,
    output wire                      changed
);

  localparam integer ENTRIES = 4;
  localparam [3:0] WINDOW_INTERVALS = 4'd4;
  localparam [1:0] PAIRS_TO_READMIT = 2'd3;
  localparam integer SENDER_LSB = 40;
  localparam integer STEPS_LSB = 120;
  localparam [15:0] STEPS_LIMIT = 16'd255;

  // held inputs
  reg                     ann_pending_reg;
  reg [        ANN_W-1:0] ann_held_reg;
  reg                     seen_pending_reg;
  reg [`SQ_PORT_ID_W-1:0] seen_src_reg;
  reg                     pair_pending_reg;
  reg [`SQ_PORT_ID_W-1:0] pair_src_reg;

  always @(posedge clk) begin
    if (rst || (flush && !hold)) begin
      ann_pending_reg  <= 1'b0;
      seen_pending_reg <= 1'b0;
      pair_pending_reg <= 1'b0;
    end else begin
      if (ann_valid && accept) begin
        ann_pending_reg <= 1'b1;
      end else if (!hold) begin
        ann_pending_reg <= 1'b0;
      end
      if (sync_seen_valid) begin
        seen_pending_reg <= 1'b1;
      end else if (!hold) begin
        seen_pending_reg <= 1'b0;
      end
      if (sync_pair_valid) begin
        pair_pending_reg <= 1'b1;
      end else if (!hold) begin
        pair_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ann_valid) begin
      ann_held_reg <= ann_record;
    end
    if (sync_seen_valid) begin
      seen_src_reg <= sync_seen_src;
    end
    if (sync_pair_valid) begin
      pair_src_reg <= sync_pair_src;
    end
  end

  // Announce filter and lookup
  wire [`SQ_PORT_ID_W-1:0] ann_sender = ann_held_reg[SENDER_LSB+:`SQ_PORT_ID_W];
  wire [15:0] ann_steps = ann_held_reg[STEPS_LSB+:16];
  wire ann_own = ann_sender[79:16] == cfg_clock_identity;
  wire ann_take = ann_pending_reg && !hold && !ann_own && (ann_steps < STEPS_LIMIT);

  reg [3:0] valid_reg;
  reg [3:0] qualified_reg;
  reg [3:0] excluded_reg;
  reg [3:0] awaiting_pair_reg;
  reg [1:0] pair_count_reg[0:ENTRIES-1];
  reg [ANN_W-1:0] record_reg[0:ENTRIES-1];
  reg [31:0] age_cycles_reg[0:ENTRIES-1];
  reg [3:0] age_intervals_reg[0:ENTRIES-1];

  wire [3:0] ann_match;
  wire [3:0] seen_match;
  wire [3:0] pair_match;
  wire [3:0] expired;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_match
      wire [`SQ_PORT_ID_W-1:0] sender = record_reg[entry][SENDER_LSB+:`SQ_PORT_ID_W];
      assign ann_match[entry] = valid_reg[entry] && (sender == ann_sender);
      assign seen_match[entry] = valid_reg[entry] && (sender == seen_src_reg);
      assign pair_match[entry] = valid_reg[entry] && (sender == pair_src_reg);
      assign expired[entry] =
          valid_reg[entry] && (age_intervals_reg[entry] >= cfg_announce_timeout);
    end
  endgenerate

  // first free entry
  reg [3:0] allocate;
  always @(*) begin
    allocate = 4'b0000;
    if (!valid_reg[0]) begin
      allocate = 4'b0001;
    end else if (!valid_reg[1]) begin
      allocate = 4'b0010;
    end else if (!valid_reg[2]) begin
      allocate = 4'b0100;
    end else if (!valid_reg[3]) begin
      allocate = 4'b1000;
    end
  end

  wire [3:0] ann_write = ann_take ? ((ann_match != 4'b0000) ? ann_match : allocate) : 4'b0000;
  wire seen_take = seen_pending_reg && !hold;
  wire pair_take = pair_pending_reg && !hold;
  wire exclude_take = exclude_valid && !hold;

  // a Sync seen while the previous one still waits for its pair breaks the run
  wire [3:0] paired = pair_take ? pair_match : 4'b0000;
  wire [3:0] unpaired = seen_take ? (seen_match & awaiting_pair_reg) : 4'b0000;
  wire [1:0] pair_base[0:ENTRIES-1];

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_pair_base
      assign pair_base[entry] = unpaired[entry] ? 2'd0 : pair_count_reg[entry];
    end
  endgenerate

  // entries
  integer entry_index;
  reg     usable_change;
  always @(posedge clk) begin
    if (rst || (flush && !hold)) begin
      valid_reg         <= 4'b0000;
      qualified_reg     <= 4'b0000;
      excluded_reg      <= 4'b0000;
      awaiting_pair_reg <= 4'b0000;
      for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
        pair_count_reg[entry_index]    <= 2'd0;
        age_cycles_reg[entry_index]    <= 32'd0;
        age_intervals_reg[entry_index] <= 4'd0;
      end
    end else begin
      for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
        // age in whole intervals since the last Announce
        if (ann_write[entry_index]) begin
          age_cycles_reg[entry_index]    <= 32'd0;
          age_intervals_reg[entry_index] <= 4'd0;
        end else if (age_cycles_reg[entry_index] + 32'd1 >= cfg_announce_interval) begin
          age_cycles_reg[entry_index] <= 32'd0;
          if (age_intervals_reg[entry_index] != 4'hF) begin
            age_intervals_reg[entry_index] <= age_intervals_reg[entry_index] + 4'd1;
          end
        end else begin
          age_cycles_reg[entry_index] <= age_cycles_reg[entry_index] + 32'd1;
        end

        if (ann_write[entry_index]) begin
          valid_reg[entry_index] <= 1'b1;
          if (valid_reg[entry_index]) begin
            if (age_intervals_reg[entry_index] < WINDOW_INTERVALS) begin
              qualified_reg[entry_index] <= 1'b1;
            end
          end else begin
            qualified_reg[entry_index]     <= 1'b0;
            excluded_reg[entry_index]      <= 1'b0;
            awaiting_pair_reg[entry_index] <= 1'b0;
            pair_count_reg[entry_index]    <= 2'd0;
          end
        end else if (!hold && expired[entry_index]) begin
          valid_reg[entry_index]     <= 1'b0;
          qualified_reg[entry_index] <= 1'b0;
          excluded_reg[entry_index]  <= 1'b0;
        end

        // Sync pairs readmit an excluded master
        if (valid_reg[entry_index]) begin
          if (exclude_take && (exclude_index == entry_index[1:0])) begin
            excluded_reg[entry_index]   <= 1'b1;
            pair_count_reg[entry_index] <= 2'd0;
          end else if (paired[entry_index] && excluded_reg[entry_index]) begin
            if (pair_base[entry_index] == PAIRS_TO_READMIT - 2'd1) begin
              excluded_reg[entry_index]   <= 1'b0;
              pair_count_reg[entry_index] <= 2'd0;
            end else begin
              pair_count_reg[entry_index] <= pair_base[entry_index] + 2'd1;
            end
          end else if (unpaired[entry_index]) begin
            pair_count_reg[entry_index] <= 2'd0;
          end

          // a Sync and its pair can be taken together after a hold
          if (paired[entry_index]) begin
            awaiting_pair_reg[entry_index] <= 1'b0;
          end else if (seen_take && seen_match[entry_index]) begin
            awaiting_pair_reg[entry_index] <= 1'b1;
          end
        end
      end
    end
  end

  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (ann_write[slot]) begin
        record_reg[slot] <= ann_held_reg;
      end
    end
  end

  // any change the comparison can see
  wire [3:0] usable = valid_reg & qualified_reg & ~excluded_reg;
  reg  [3:0] usable_last_reg;
  reg        wrote_reg;

  always @(posedge clk) begin
    if (rst) begin
      usable_last_reg <= 4'b0000;
      wrote_reg       <= 1'b0;
    end else begin
      usable_last_reg <= usable;
      wrote_reg       <= (ann_write & usable) != 4'b0000;
    end
  end

  always @(*) begin
    usable_change = usable != usable_last_reg;
  end

  assign entry_valid  = valid_reg;
  assign entry_usable = usable;
  assign entry_record = {record_reg[3], record_reg[2], record_reg[1], record_reg[0]};
  assign changed      = usable_change || wrote_reg;

endmodule
