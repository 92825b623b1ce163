// Host TX stream. AXI4-Stream frames from the host are sorted by tdest into
// one store-and-forward queue per port, and a queue hands a frame to MAC TX
// only once it is stored whole. Frames for a missing port, of zero or
// excessive length, or that cannot fit are dropped and counted. A port whose
// queue stays full for STALL_LIMIT cycles counts as blocked and drops what does
// not fit until its MAC finishes a frame, so one stuck port cannot hold up the
// other.
module sq_host_tx #(
    parameter integer NUM_PORTS   = 1,
    parameter integer STALL_LIMIT = 1024
) (
    input  wire                    clk,
    input  wire                    rst,
    // host stream
    input  wire                    s_axis_tvalid,
    output wire                    s_axis_tready,
    input  wire [            31:0] s_axis_tdata,
    input  wire [             3:0] s_axis_tkeep,
    input  wire                    s_axis_tlast,
    input  wire                    s_axis_tdest,
    // frame buses towards MAC TX
    output wire [   NUM_PORTS-1:0] m_tx_valid,
    input  wire [   NUM_PORTS-1:0] m_tx_ready,
    output wire [NUM_PORTS*16-1:0] m_tx_data,
    output wire [   NUM_PORTS-1:0] m_tx_first,
    output wire [   NUM_PORTS-1:0] m_tx_last,
    output wire [ NUM_PORTS*2-1:0] m_tx_keep,
    // configuration and counters
    input  wire [            15:0] cfg_max_frame_len,
    input  wire                    cnt_clear,
    output wire [NUM_PORTS*32-1:0] cnt_tx_frames,
    output wire [NUM_PORTS*32-1:0] cnt_tx_drop_len,
    output wire [NUM_PORTS*32-1:0] cnt_tx_drop_full,
    output wire [            31:0] cnt_tx_drop_port
);

  localparam integer ADDR_W = 10;
  localparam integer DESC_ADDR_W = 5;
  localparam integer LEN_W = 13;
  localparam integer COUNT_W = 17;
  localparam integer STALL_W = 16;
  localparam integer BEAT_W = 32 + 4 + 1 + 1;
  localparam [COUNT_W-1:0] FCS_BYTES = 4;

  // input buffer
  // Beats pass a small FIFO so that s_axis_tready comes from a register.
  wire              beat_valid;
  wire              beat_take;
  wire [BEAT_W-1:0] beat;
  wire [      31:0] beat_data;
  wire [       3:0] beat_keep;
  wire              beat_last;
  wire              beat_dest;

  /* verilator lint_off PINCONNECTEMPTY */
  sq_sync_fifo #(
      .WIDTH (BEAT_W),
      .ADDR_W(2)
  ) input_buffer (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(s_axis_tvalid),
      .wr_ready(s_axis_tready),
      .wr_data ({s_axis_tdest, s_axis_tlast, s_axis_tkeep, s_axis_tdata}),
      .rd_valid(beat_valid),
      .rd_ready(beat_take),
      .rd_data (beat),
      .level   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {beat_dest, beat_last, beat_keep, beat_data} = beat;

  // frame state
  reg                  in_frame_reg;
  reg                  dropping_reg;
  reg                  port_reg;
  reg  [  COUNT_W-1:0] count_reg;
  reg  [  STALL_W-1:0] stall_reg;
  reg  [NUM_PORTS-1:0] blocked_reg;
  reg  [  COUNT_W-1:0] limit_reg;

  wire                 port;
  wire                 port_ok;
  wire [  COUNT_W-1:0] beat_bytes;
  wire [  COUNT_W-1:0] count_next;
  wire                 too_long;
  wire                 empty;
  wire                 stall_timeout;

  wire [NUM_PORTS-1:0] word_room;
  wire [NUM_PORTS-1:0] commit_room;
  wire [NUM_PORTS-1:0] frame_fills_ram;
  wire [NUM_PORTS-1:0] frame_sent;
  wire [NUM_PORTS-1:0] select;
  wire                 room;
  wire                 never_fits;
  wire                 blocked;
  wire                 drop_len;
  wire                 drop_full;
  wire                 discard;
  wire                 store;
  wire                 new_drop;

  assign port = in_frame_reg ? port_reg : beat_dest;
  assign port_ok = ({31'd0, port} < NUM_PORTS);

  assign beat_bytes = !beat_last ? 17'd4 : beat_keep[3] ? 17'd4 : beat_keep[2] ? 17'd3 :
      beat_keep[1] ? 17'd2 : beat_keep[0] ? 17'd1 : 17'd0;
  assign count_next = (in_frame_reg ? count_reg : {COUNT_W{1'b0}}) + beat_bytes;
  assign too_long = count_next > limit_reg;
  assign empty = beat_last && (count_next == {COUNT_W{1'b0}});

  assign room = |(select & word_room & (commit_room |{NUM_PORTS{!beat_last}}));
  assign never_fits = |(select & frame_fills_ram);
  assign blocked = |(select & blocked_reg);
  assign stall_timeout = stall_reg == STALL_LIMIT[STALL_W-1:0];

  // drop reasons, in order of precedence
  assign drop_len = too_long || empty;
  assign drop_full = never_fits || (!room && (stall_timeout || blocked));
  assign discard = dropping_reg || !port_ok || drop_len || drop_full;
  assign beat_take = beat_valid && (discard || room);
  assign store = beat_take && !discard;
  assign new_drop = beat_take && discard && !dropping_reg;

  always @(posedge clk) begin
    if (rst) begin
      limit_reg <= {COUNT_W{1'b0}};
    end else if (cfg_max_frame_len > 16'd4) begin
      limit_reg <= {1'b0, cfg_max_frame_len} - FCS_BYTES;
    end else begin
      limit_reg <= {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
      dropping_reg <= 1'b0;
      port_reg     <= 1'b0;
      count_reg    <= {COUNT_W{1'b0}};
    end else if (beat_take) begin
      in_frame_reg <= !beat_last;
      port_reg     <= port;
      count_reg    <= count_next;
      dropping_reg <= discard && !beat_last;
    end
  end

  // stall timer and blocked ports
  always @(posedge clk) begin
    if (rst) begin
      stall_reg <= {STALL_W{1'b0}};
    end else if (!beat_valid || beat_take) begin
      stall_reg <= {STALL_W{1'b0}};
    end else if (!stall_timeout) begin
      stall_reg <= stall_reg + 1'b1;
    end
  end

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      assign select[p] = port_ok && (port == p);

      always @(posedge clk) begin
        if (rst || frame_sent[p]) begin
          blocked_reg[p] <= 1'b0;
        end else if (new_drop && select[p] && stall_timeout) begin
          blocked_reg[p] <= 1'b1;
        end
      end

      sq_host_tx_queue #(
          .ADDR_W     (ADDR_W),
          .DESC_ADDR_W(DESC_ADDR_W),
          .LEN_W      (LEN_W)
      ) queue (
          .clk            (clk),
          .rst            (rst),
          .push           (store && select[p]),
          .push_data      (beat_data),
          .commit         (store && select[p] && beat_last),
          .commit_length  (count_next[LEN_W-1:0]),
          .rewind         (new_drop && select[p]),
          .word_room      (word_room[p]),
          .commit_room    (commit_room[p]),
          .frame_fills_ram(frame_fills_ram[p]),
          .m_valid        (m_tx_valid[p]),
          .m_ready        (m_tx_ready[p]),
          .m_data         (m_tx_data[p*16+:16]),
          .m_first        (m_tx_first[p]),
          .m_last         (m_tx_last[p]),
          .m_keep         (m_tx_keep[p*2+:2]),
          .frame_sent     (frame_sent[p])
      );

      sq_counter frames_counter (
          .clk      (clk),
          .rst      (rst),
          .clear    (cnt_clear),
          .increment(store && select[p] && beat_last),
          .count    (cnt_tx_frames[p*32+:32])
      );

      sq_counter drop_len_counter (
          .clk      (clk),
          .rst      (rst),
          .clear    (cnt_clear),
          .increment(new_drop && select[p] && drop_len),
          .count    (cnt_tx_drop_len[p*32+:32])
      );

      sq_counter drop_full_counter (
          .clk      (clk),
          .rst      (rst),
          .clear    (cnt_clear),
          .increment(new_drop && select[p] && !drop_len && drop_full),
          .count    (cnt_tx_drop_full[p*32+:32])
      );
    end
  endgenerate

  sq_counter drop_port_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(new_drop && !port_ok),
      .count    (cnt_tx_drop_port)
  );

endmodule
