// MAC receive path on the recovered clock. We find the SFD on either lane,
// flip the SFD toggle in the edge that registers its word, pack the octets
// after it into 16-bit words and hold back two words, so that the FCS is
// dropped and the CRC and code status ride on the last data word into the
// RX CDC FIFO. Frames are written only while the FIFO is active.
`include "sq_widths.vh"

module sq_mac_rx (
    input wire clk,
    input wire rst,

    input wire [            1:0] rx_dv,
    input wire [            1:0] rx_er,
    input wire [           15:0] rxd,
    input wire [`SQ_SLIDE_W-1:0] rx_bitslide,
    input wire                   rx_sync,

    output wire        fifo_wr_valid,
    // The ref side reads every cycle, so the FIFO never fills. The bound
    // checker asserts it instead.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        fifo_wr_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [32:0] fifo_wr_data,
    input  wire        fifo_wr_active,

    output wire sfd_toggle
);

  `include "sq_defs.vh"

  // FIFO entry {first, last, status, keep, data, sfd_num, sfd_lane, slide}
  localparam integer INFO_W = SQ_SFD_NUM_W + 1 + SQ_SLIDE_W;
  localparam integer DATA_W = 16;
  localparam integer KEEP_W = 2;
  localparam integer ENTRY_DATA_LSB = INFO_W;
  localparam integer ENTRY_KEEP_LSB = ENTRY_DATA_LSB + DATA_W;
  localparam integer ENTRY_STATUS_LSB = ENTRY_KEEP_LSB + KEEP_W;
  localparam integer ENTRY_LAST = ENTRY_STATUS_LSB + SQ_RX_STATUS_W;
  localparam integer ENTRY_FIRST = ENTRY_LAST + 1;

  localparam [1:0] FRAME_IDLE = 2'd0;
  localparam [1:0] FRAME_PREAMBLE = 2'd1;
  localparam [1:0] FRAME_DATA = 2'd2;
  localparam [1:0] FRAME_DROP = 2'd3;

  localparam [7:0] OCTET_PREAMBLE = 8'h55;
  localparam [7:0] OCTET_SFD = 8'hD5;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [31:0] CRC_RESIDUE = 32'hDEBB20E3;

  // The FIFO's write side turns active a few cycles before its read side
  // after a ref reset. SFDs are ignored for this many cycles so that the ref
  // side is watching the toggle before it first flips.
  localparam [3:0] GUARD_CYCLES = 4'd8;

  wire                    flush;
  reg  [             3:0] guard_reg;
  wire                    accept;

  reg  [             1:0] frame_state_reg;
  wire [             1:0] state_mid;
  wire [             1:0] state_end;
  reg                     frame_err_reg;
  wire                    err_mid;
  wire                    err_end;
  wire                    end_before;
  wire                    end_here;
  wire                    sfd_lane0;
  wire                    sfd_lane1;
  wire                    data_lane0;
  wire                    data_lane1;
  wire                    sfd_accept;

  reg                     toggle_reg;
  reg  [SQ_SFD_NUM_W-1:0] sfd_num_reg;

  // stage A: delimited octets
  reg                     a_start_reg;
  reg  [      INFO_W-1:0] a_info_reg;
  reg  [             1:0] a_octet_en_reg;
  reg  [            15:0] a_data_reg;
  reg                     a_end_here_reg;
  reg                     a_end_before_reg;
  reg                     a_err_reg;

  // stage A2: one cycle later, so the end of the frame is known with its octets
  reg                     a2_start_reg;
  reg  [      INFO_W-1:0] a2_info_reg;
  reg  [             1:0] a2_octet_en_reg;
  reg  [            15:0] a2_data_reg;
  reg                     a2_end_here_reg;
  reg                     a2_err_reg;
  wire                    a2_last;

  // stage B: words
  reg                     hold_valid_reg;
  reg  [             7:0] hold_octet_reg;
  reg                     tail_pending_reg;
  reg                     tail_err_reg;
  reg                     start_pending_reg;
  reg  [      INFO_W-1:0] start_info_reg;
  reg                     b_valid_reg;
  reg  [            15:0] b_data_reg;
  reg                     b_two_reg;
  reg                     b_empty_reg;
  reg                     b_last_reg;
  reg                     b_start_reg;
  reg  [      INFO_W-1:0] b_info_reg;
  reg                     b_err_reg;

  reg                     hold_valid_next;
  reg  [             7:0] hold_octet_next;
  reg                     tail_pending_next;
  reg                     tail_err_next;
  reg                     start_pending_next;
  reg  [      INFO_W-1:0] start_info_next;
  reg                     b_valid_next;
  reg  [            15:0] b_data_next;
  reg                     b_two_next;
  reg                     b_empty_next;
  reg                     b_last_next;
  reg                     b_start_next;
  reg                     b_err_next;

  // stage C: FCS strip and CRC check
  reg  [             1:0] line_count_reg;
  reg  [            15:0] line_new_reg;
  reg  [            15:0] line_old_reg;
  reg                     first_pending_reg;
  reg  [      INFO_W-1:0] frame_info_reg;
  reg  [            31:0] crc_reg;
  wire [            31:0] crc_base;
  wire [            31:0] crc_result;
  wire [            31:0] crc_after;
  wire [             1:0] line_count_base;
  wire                    first_flag;
  wire [      INFO_W-1:0] info_now;

  reg                     wr_valid_reg;
  reg  [            32:0] wr_data_reg;

  assign flush = rst || !fifo_wr_active;

  // write guard
  always @(posedge clk) begin
    if (flush) begin
      guard_reg <= 4'd0;
    end else if (guard_reg != GUARD_CYCLES) begin
      guard_reg <= guard_reg + 1'b1;
    end
  end

  assign accept = !flush && (guard_reg == GUARD_CYCLES);

  // One octet through the delimiter, returned as {state, err, sfd, data,
  // end}. An error flag left over from a finished frame is dropped in IDLE.
  localparam integer STEP_W = 6;

  function [STEP_W-1:0] lane_step;
    input [1:0] state;
    input err;
    input dv;
    input er;
    input [7:0] octet;
    input sync;
    input allow_sfd;
    reg [1:0] state_next;
    reg err_next;
    reg sfd;
    reg data;
    begin
      state_next = state;
      err_next = (state == FRAME_IDLE) ? 1'b0 : err;
      sfd = 1'b0;
      data = 1'b0;
      if (!dv) begin
        state_next = FRAME_IDLE;
      end else begin
        err_next = err_next || er || !sync;
        case (state)
          FRAME_IDLE: begin
            state_next = (octet == OCTET_PREAMBLE) ? FRAME_PREAMBLE : FRAME_DROP;
          end
          FRAME_PREAMBLE: begin
            if (octet == OCTET_SFD) begin
              sfd = allow_sfd;
              state_next = allow_sfd ? FRAME_DATA : FRAME_DROP;
            end else if (octet != OCTET_PREAMBLE) begin
              state_next = FRAME_DROP;
            end
          end
          FRAME_DATA: begin
            data = 1'b1;
          end
          default: begin
            state_next = FRAME_DROP;
          end
        endcase
      end
      lane_step = {state_next, err_next, sfd, data, !dv && (state == FRAME_DATA)};
    end
  endfunction

  // frame delimiting, lane 0 then lane 1
  assign {state_mid, err_mid, sfd_lane0, data_lane0, end_before} = lane_step(
      frame_state_reg, frame_err_reg, rx_dv[0], rx_er[0], rxd[7:0], rx_sync, accept
  );
  assign {state_end, err_end, sfd_lane1, data_lane1, end_here} = lane_step(
      state_mid, err_mid, rx_dv[1], rx_er[1], rxd[15:8], rx_sync, accept
  );

  assign sfd_accept = sfd_lane0 || sfd_lane1;

  always @(posedge clk) begin
    if (rst) begin
      // wait for the line to go idle, so no SFD is found inside a frame
      frame_state_reg <= FRAME_DROP;
      frame_err_reg <= 1'b0;
      toggle_reg <= 1'b0;
      sfd_num_reg <= {SQ_SFD_NUM_W{1'b0}};
    end else if (flush) begin
      frame_state_reg <= (state_end == FRAME_DATA) ? FRAME_DROP : state_end;
      frame_err_reg <= 1'b0;
      toggle_reg <= 1'b0;
      sfd_num_reg <= {SQ_SFD_NUM_W{1'b0}};
    end else begin
      frame_state_reg <= state_end;
      frame_err_reg <= err_end;
      toggle_reg <= toggle_reg ^ sfd_accept;
      sfd_num_reg <= sfd_num_reg + {{(SQ_SFD_NUM_W - 1) {1'b0}}, sfd_accept};
    end
  end

  // stage A
  always @(posedge clk) begin
    if (flush) begin
      a_start_reg <= 1'b0;
      a_info_reg <= {INFO_W{1'b0}};
      a_octet_en_reg <= 2'b00;
      a_data_reg <= 16'h0000;
      a_end_here_reg <= 1'b0;
      a_end_before_reg <= 1'b0;
      a_err_reg <= 1'b0;
    end else begin
      a_start_reg <= sfd_accept;
      if (sfd_accept) begin
        a_info_reg <= {sfd_num_reg, sfd_lane1, rx_bitslide};
      end
      a_octet_en_reg <= {data_lane1, data_lane0};
      a_data_reg <= rxd;
      a_end_here_reg <= end_here;
      a_end_before_reg <= end_before;
      a_err_reg <= err_end;
    end
  end

  // stage A2
  always @(posedge clk) begin
    if (flush) begin
      a2_start_reg <= 1'b0;
      a2_info_reg <= {INFO_W{1'b0}};
      a2_octet_en_reg <= 2'b00;
      a2_data_reg <= 16'h0000;
      a2_end_here_reg <= 1'b0;
      a2_err_reg <= 1'b0;
    end else begin
      a2_start_reg <= a_start_reg;
      a2_info_reg <= a_info_reg;
      a2_octet_en_reg <= a_octet_en_reg;
      a2_data_reg <= a_data_reg;
      a2_end_here_reg <= a_end_here_reg;
      a2_err_reg <= a_err_reg;
    end
  end

  assign a2_last = a2_end_here_reg || a_end_before_reg;

  // stage B, octets to words
  always @* begin
    hold_valid_next = hold_valid_reg;
    hold_octet_next = hold_octet_reg;
    tail_pending_next = 1'b0;
    tail_err_next = tail_err_reg;
    start_pending_next = start_pending_reg;
    start_info_next = start_info_reg;
    b_valid_next = 1'b0;
    b_data_next = 16'h0000;
    b_two_next = 1'b1;
    b_empty_next = 1'b0;
    b_last_next = 1'b0;
    b_err_next = a2_err_reg;

    if (a2_start_reg) begin
      start_pending_next = 1'b1;
      start_info_next = a2_info_reg;
    end

    if (tail_pending_reg) begin
      // octet left over after a two-octet last cycle
      b_valid_next = 1'b1;
      b_data_next = {8'h00, hold_octet_reg};
      b_two_next = 1'b0;
      b_last_next = 1'b1;
      b_err_next = tail_err_reg;
      hold_valid_next = 1'b0;
    end else if (hold_valid_reg) begin
      case (a2_octet_en_reg)
        2'b11: begin
          b_valid_next = 1'b1;
          b_data_next = {a2_data_reg[7:0], hold_octet_reg};
          hold_octet_next = a2_data_reg[15:8];
          tail_pending_next = a2_last;
          tail_err_next = a2_err_reg;
        end
        2'b01, 2'b10: begin
          b_valid_next = 1'b1;
          b_data_next = {a2_octet_en_reg[0] ? a2_data_reg[7:0] : a2_data_reg[15:8], hold_octet_reg};
          b_last_next = a2_last;
          hold_valid_next = 1'b0;
        end
        default: begin
          if (a2_last) begin
            b_valid_next = 1'b1;
            b_data_next = {8'h00, hold_octet_reg};
            b_two_next = 1'b0;
            b_last_next = 1'b1;
            hold_valid_next = 1'b0;
          end
        end
      endcase
    end else begin
      case (a2_octet_en_reg)
        2'b11: begin
          b_valid_next = 1'b1;
          b_data_next  = a2_data_reg;
          b_last_next  = a2_last;
        end
        2'b01, 2'b10: begin
          if (a2_last) begin
            b_valid_next = 1'b1;
            b_data_next  = {8'h00, a2_octet_en_reg[0] ? a2_data_reg[7:0] : a2_data_reg[15:8]};
            b_two_next   = 1'b0;
            b_last_next  = 1'b1;
          end else begin
            hold_valid_next = 1'b1;
            hold_octet_next = a2_octet_en_reg[0] ? a2_data_reg[7:0] : a2_data_reg[15:8];
          end
        end
        default: begin
          if (a2_last && start_pending_next) begin
            // SFD with nothing after it
            b_valid_next = 1'b1;
            b_two_next   = 1'b0;
            b_empty_next = 1'b1;
            b_last_next  = 1'b1;
          end
        end
      endcase
    end

    b_start_next = b_valid_next && start_pending_next;
    if (b_valid_next) begin
      start_pending_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      hold_valid_reg <= 1'b0;
      hold_octet_reg <= 8'h00;
      tail_pending_reg <= 1'b0;
      tail_err_reg <= 1'b0;
      start_pending_reg <= 1'b0;
      start_info_reg <= {INFO_W{1'b0}};
      b_valid_reg <= 1'b0;
      b_data_reg <= 16'h0000;
      b_two_reg <= 1'b0;
      b_empty_reg <= 1'b0;
      b_last_reg <= 1'b0;
      b_start_reg <= 1'b0;
      b_info_reg <= {INFO_W{1'b0}};
      b_err_reg <= 1'b0;
    end else begin
      hold_valid_reg <= hold_valid_next;
      hold_octet_reg <= hold_octet_next;
      tail_pending_reg <= tail_pending_next;
      tail_err_reg <= tail_err_next;
      start_pending_reg <= start_pending_next;
      start_info_reg <= start_info_next;
      b_valid_reg <= b_valid_next;
      b_data_reg <= b_data_next;
      b_two_reg <= b_two_next;
      b_empty_reg <= b_empty_next;
      b_last_reg <= b_last_next;
      b_start_reg <= b_start_next;
      b_info_reg <= start_info_next;
      b_err_reg <= b_err_next;
    end
  end

  // stage C, FCS strip
  assign crc_base = b_start_reg ? CRC_INIT : crc_reg;
  assign crc_after = b_empty_reg ? crc_base : crc_result;
  assign line_count_base = b_start_reg ? 2'd0 : line_count_reg;
  assign first_flag = b_start_reg || first_pending_reg;
  assign info_now = b_start_reg ? b_info_reg : frame_info_reg;

  sq_mac_crc crc_inst (
      .crc_in    (crc_base),
      .data      (b_data_reg),
      .two_octets(b_two_reg),
      .crc_out   (crc_result)
  );

  always @(posedge clk) begin
    if (flush) begin
      line_count_reg <= 2'd0;
      line_new_reg <= 16'h0000;
      line_old_reg <= 16'h0000;
      first_pending_reg <= 1'b0;
      frame_info_reg <= {INFO_W{1'b0}};
      crc_reg <= CRC_INIT;
      wr_valid_reg <= 1'b0;
      wr_data_reg <= 33'd0;
    end else begin
      wr_valid_reg <= 1'b0;
      if (b_valid_reg) begin
        frame_info_reg <= info_now;
        if (!b_last_reg) begin
          crc_reg <= crc_after;
          line_new_reg <= b_data_reg;
          line_old_reg <= line_new_reg;
          if (line_count_base == 2'd2) begin
            wr_valid_reg <= 1'b1;
            wr_data_reg <= {
              first_flag, 1'b0, {SQ_RX_STATUS_W{1'b0}}, 2'b11, line_old_reg, info_now
            };
            first_pending_reg <= 1'b0;
          end else begin
            line_count_reg <= line_count_base + 1'b1;
            first_pending_reg <= first_flag;
          end
        end else begin
          // Frames without a data octet leave their oldest octet as a
          // one-octet frame, so the ref side still sees it (as a runt).
          wr_valid_reg <= 1'b1;
          wr_data_reg[ENTRY_FIRST] <= first_flag;
          wr_data_reg[ENTRY_LAST] <= 1'b1;
          wr_data_reg[ENTRY_STATUS_LSB+:SQ_RX_STATUS_W] <= {
            2'b00, b_err_reg, crc_after != CRC_RESIDUE
          };
          wr_data_reg[INFO_W-1:0] <= info_now;
          if (line_count_base == 2'd2 && !b_empty_reg) begin
            wr_data_reg[ENTRY_KEEP_LSB+:KEEP_W] <= {b_two_reg, 1'b1};
            wr_data_reg[ENTRY_DATA_LSB+:DATA_W] <=
                b_two_reg ? line_old_reg : {8'h00, line_old_reg[7:0]};
          end else begin
            wr_data_reg[ENTRY_KEEP_LSB+:KEEP_W] <= 2'b01;
            case (line_count_base)
              2'd2: wr_data_reg[ENTRY_DATA_LSB+:DATA_W] <= {8'h00, line_old_reg[7:0]};
              2'd1: wr_data_reg[ENTRY_DATA_LSB+:DATA_W] <= {8'h00, line_new_reg[7:0]};
              default:
              wr_data_reg[ENTRY_DATA_LSB+:DATA_W] <= {8'h00, b_empty_reg ? 8'h00 : b_data_reg[7:0]};
            endcase
          end
          line_count_reg <= 2'd0;
          first_pending_reg <= 1'b0;
          crc_reg <= CRC_INIT;
        end
      end
    end
  end

  assign fifo_wr_valid = wr_valid_reg;
  assign fifo_wr_data = wr_data_reg;
  assign sfd_toggle = toggle_reg;

endmodule
