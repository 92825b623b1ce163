// Event log. Each source has a sticky pending flag with its latched data
// word, and a round-robin arbiter turns one pending source a cycle into a
// 128-bit record in a 32-entry FIFO. A source that fires while pending is
// counted as coalesced, and a record that finds the FIFO full is counted as
// dropped. A pop in the same cycle frees the slot, so that record is kept.
`include "sq_widths.vh"

module sq_event_log #(
    parameter integer NUM_SRC = 8
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire [         NUM_SRC-1:0] src_valid,
    input  wire [      NUM_SRC*32-1:0] src_data,
    input  wire [       NUM_SRC*8-1:0] src_code,
    input  wire [       NUM_SRC*4-1:0] src_port,
    input  wire [       `SQ_SEC_W-1:0] tod_sec,
    input  wire [        `SQ_NS_W-1:0] tod_ns,
    input  wire                        evt_pop,
    input  wire                        cnt_clear,
    output wire [`SQ_EVT_RECORD_W-1:0] evt_head,
    output wire [`SQ_EVT_LOG_ADDR_W:0] evt_level,
    output wire                        evt_empty,
    output wire                        sts_overflow,
    output wire [                31:0] cnt_evt_coalesced,
    output wire [                31:0] cnt_evt_drop,
    output wire                        written,
    output wire [  `SQ_EVT_CODE_W-1:0] written_code,
    output wire                        dropped
);

  localparam integer ADDR_W = `SQ_EVT_LOG_ADDR_W;
  localparam [ADDR_W:0] DEPTH = 6'd32;
  localparam integer INDEX_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam integer LAST_SRC_VALUE = NUM_SRC - 1;
  localparam [INDEX_W-1:0] LAST_SRC = LAST_SRC_VALUE[INDEX_W-1:0];

  // pending flags
  reg     [   NUM_SRC-1:0] pending_reg;
  reg     [NUM_SRC*32-1:0] data_reg;
  reg     [   NUM_SRC-1:0] grant;
  reg     [   INDEX_W-1:0] grant_index;
  reg     [   INDEX_W-1:0] pointer_reg;
  wire                     any_pending = pending_reg != {NUM_SRC{1'b0}};
  wire    [   NUM_SRC-1:0] coalesce = src_valid & pending_reg & ~grant;

  // round robin, starting after the last grant
  wire    [   NUM_SRC-1:0] above = {NUM_SRC{1'b1}} << ({1'b0, pointer_reg} + 1'b1);
  wire    [   NUM_SRC-1:0] masked = pending_reg & above;
  wire    [   NUM_SRC-1:0] candidates = (masked != {NUM_SRC{1'b0}}) ? masked : pending_reg;

  integer                  source;
  always @(*) begin
    grant       = candidates & (~candidates + 1'b1);
    grant_index = {INDEX_W{1'b0}};
    for (source = 0; source < NUM_SRC; source = source + 1) begin
      if (grant[source]) begin
        grant_index = grant_index | source[INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {NUM_SRC{1'b0}};
      pointer_reg <= LAST_SRC;
    end else begin
      pending_reg <= (pending_reg & ~grant) | src_valid;
      if (any_pending) begin
        pointer_reg <= grant_index;
      end
    end
  end

  // the first data word of a pending event is kept
  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < NUM_SRC; slot = slot + 1) begin
      if (src_valid[slot] && (!pending_reg[slot] || grant[slot])) begin
        data_reg[slot*32+:32] <= src_data[slot*32+:32];
      end
    end
  end

  // record of the granted source
  wire [      31:0] record_data = data_reg[grant_index*32+:32];
  wire [       7:0] record_code = src_code[grant_index*8+:8];
  wire [       3:0] record_port = src_port[grant_index*4+:4];
  wire [     127:0] record = {record_code, record_port, 4'd0, tod_sec, tod_ns, 2'd0, record_data};

  // FIFO
  reg  [ADDR_W-1:0] write_pointer_reg;
  reg  [ADDR_W-1:0] read_pointer_reg;
  reg  [  ADDR_W:0] level_reg;
  reg               bypass_valid_reg;
  reg  [     127:0] bypass_data_reg;
  wire [     127:0] ram_data;

  wire              pop = evt_pop && (level_reg != 0);
  wire              full = level_reg == DEPTH;
  wire              push = any_pending && (!full || pop);
  wire              drop = any_pending && full && !pop;
  wire [ADDR_W-1:0] read_pointer_next = read_pointer_reg + {{(ADDR_W - 1) {1'b0}}, pop};

  sq_ram_2p #(
      .WIDTH (`SQ_EVT_RECORD_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .wr_clk (clk),
      .wr_en  (push),
      .wr_addr(write_pointer_reg),
      .wr_data(record),
      .rd_clk (clk),
      .rd_en  (1'b1),
      .rd_addr(read_pointer_next),
      .rd_data(ram_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      write_pointer_reg <= {ADDR_W{1'b0}};
      read_pointer_reg  <= {ADDR_W{1'b0}};
      level_reg         <= {(ADDR_W + 1) {1'b0}};
      bypass_valid_reg  <= 1'b0;
    end else begin
      if (push) begin
        write_pointer_reg <= write_pointer_reg + 1'b1;
      end
      read_pointer_reg <= read_pointer_next;
      level_reg        <= level_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
      // the RAM returns old data when the head is written in the cycle it is read
      bypass_valid_reg <= push && (write_pointer_reg == read_pointer_next);
    end
  end

  always @(posedge clk) begin
    if (push) begin
      bypass_data_reg <= record;
    end
  end

  // counters
  reg     [31:0] coalesced_reg;
  reg     [31:0] drop_reg;
  reg            overflow_reg;
  reg     [ 7:0] coalesce_count;
  integer        position;

  always @(*) begin
    coalesce_count = 8'd0;
    for (position = 0; position < NUM_SRC; position = position + 1) begin
      coalesce_count = coalesce_count + {7'd0, coalesce[position]};
    end
  end

  wire [32:0] coalesced_sum = {1'b0, cnt_clear ? 32'd0 : coalesced_reg} + {25'd0, coalesce_count};

  always @(posedge clk) begin
    if (rst) begin
      coalesced_reg <= 32'd0;
      drop_reg      <= 32'd0;
      overflow_reg  <= 1'b0;
    end else begin
      coalesced_reg <= coalesced_sum[32] ? 32'hFFFF_FFFF : coalesced_sum[31:0];
      if (cnt_clear) begin
        drop_reg <= {31'd0, drop};
      end else if (drop && (drop_reg != 32'hFFFF_FFFF)) begin
        drop_reg <= drop_reg + 32'd1;
      end
      overflow_reg <= drop || (overflow_reg && !cnt_clear);
    end
  end

  // record written, for the interrupt status
  reg       written_reg;
  reg [7:0] written_code_reg;
  reg       dropped_reg;

  always @(posedge clk) begin
    if (rst) begin
      written_reg      <= 1'b0;
      written_code_reg <= 8'd0;
      dropped_reg      <= 1'b0;
    end else begin
      written_reg      <= push;
      written_code_reg <= record_code;
      dropped_reg      <= drop;
    end
  end

  assign evt_head          = bypass_valid_reg ? bypass_data_reg : ram_data;
  assign evt_level         = level_reg;
  assign evt_empty         = level_reg == 0;
  assign sts_overflow      = overflow_reg;
  assign cnt_evt_coalesced = coalesced_reg;
  assign cnt_evt_drop      = drop_reg;
  assign written           = written_reg;
  assign written_code      = written_code_reg;
  assign dropped           = dropped_reg;

endmodule
