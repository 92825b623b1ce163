// MAC transmit path. We pick one frame at a time, PTP before ESMC before
// forwarded frames before host, send preamble and SFD, pad to 60 octets and
// append the FCS, then hold six idle cycles. The time of day in the cycle
// that drives the SFD word, moved to the SerDes port, is returned with the
// frame's tag once the frame has been sent whole. With the link down, or
// when a source runs dry inside a frame, the frame is cut or discarded and
// its tag comes back aborted.
`include "sq_widths.vh"

module sq_mac_tx (
    input wire clk,
    input wire rst,

    input  wire                 s_ptp_valid,
    output wire                 s_ptp_ready,
    input  wire [         15:0] s_ptp_data,
    // Frames are delimited by last alone, and a word always carries its
    // low octet, so first and keep[0] are not looked at.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                 s_ptp_first,
    input  wire                 s_ptp_last,
    input  wire [          1:0] s_ptp_keep,
    input  wire                 s_ptp_tag_valid,
    input  wire [`SQ_TAG_W-1:0] s_ptp_tag,

    input  wire        s_esmc_valid,
    output wire        s_esmc_ready,
    input  wire [15:0] s_esmc_data,
    input  wire        s_esmc_first,
    input  wire        s_esmc_last,
    input  wire [ 1:0] s_esmc_keep,

    input  wire        s_fwd_valid,
    output wire        s_fwd_ready,
    input  wire [15:0] s_fwd_data,
    input  wire        s_fwd_first,
    input  wire        s_fwd_last,
    input  wire [ 1:0] s_fwd_keep,

    input  wire        s_host_valid,
    output wire        s_host_ready,
    input  wire [15:0] s_host_data,
    input  wire        s_host_first,
    input  wire        s_host_last,
    input  wire [ 1:0] s_host_keep,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                   link_up,
    input wire [   `SQ_TS_W-1:0] tod,
    input wire [`SQ_EPOCH_W-1:0] tod_epoch,

    output wire [ 1:0] tx_en,
    output wire [ 1:0] tx_er,
    output wire [15:0] txd,

    output wire                   tx_cpl_valid,
    output wire [  `SQ_TAG_W-1:0] tx_cpl_tag,
    output wire                   tx_cpl_abort,
    output wire [   `SQ_TS_W-1:0] tx_cpl_ts,
    output wire [`SQ_EPOCH_W-1:0] tx_cpl_epoch,

    output wire                fwd_select,
    output wire [`SQ_TS_W-1:0] fwd_egress_ts,

    input  wire        cnt_clear,
    output wire [31:0] cnt_tx_frames,
    output wire [31:0] cnt_tx_host_drop_link
);

  `include "sq_defs.vh"

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_PREAMBLE = 3'd1;
  localparam [2:0] STATE_DATA = 3'd2;
  localparam [2:0] STATE_PAD = 3'd3;
  localparam [2:0] STATE_FCS = 3'd4;
  localparam [2:0] STATE_GAP = 3'd5;
  localparam [2:0] STATE_DISCARD = 3'd6;

  localparam [15:0] WORD_PREAMBLE = 16'h5555;
  localparam [15:0] WORD_SFD = 16'hD555;
  localparam [2:0] PREAMBLE_LAST_STEP = 3'd3;
  localparam [2:0] GAP_LAST_STEP = 3'd5;
  localparam [5:0] MIN_DATA_OCTETS = 6'd60;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;

  localparam [1:0] SOURCE_PTP = 2'd0;
  localparam [1:0] SOURCE_ESMC = 2'd1;
  localparam [1:0] SOURCE_HOST = 2'd2;
  localparam [1:0] SOURCE_FWD = 2'd3;

  // SFD on lane 1, SQ_PCS_TX_LATENCY cycles to the SerDes port
  localparam integer TS_OFFSET_NS = SQ_PCS_TX_LATENCY * 16 + 8;

  // selection to SFD word on txd, three preamble words first
  localparam integer SFD_DISTANCE = 4;
  localparam integer FWD_TS_OFFSET_NS = SFD_DISTANCE * 16 + TS_OFFSET_NS;

  reg  [           2:0] state_reg;
  reg  [           2:0] state_next;
  reg  [           2:0] step_reg;
  reg  [           2:0] step_next;
  reg  [           1:0] source_reg;
  reg  [           1:0] source_next;
  reg                   tag_pending_reg;
  reg                   tag_pending_next;
  reg  [           2:0] tag_reg;
  reg  [           2:0] tag_next;
  reg                   link_drop_reg;
  reg                   link_drop_next;
  reg  [           5:0] octet_count_reg;
  reg  [           5:0] octet_count_next;
  reg  [          31:0] crc_reg;
  reg  [          31:0] crc_next;
  reg  [          31:0] fcs_reg;
  reg  [          31:0] fcs_next;
  reg                   fcs_odd_reg;
  reg                   fcs_odd_next;

  reg  [           1:0] tx_en_reg;
  reg  [           1:0] tx_en_next;
  reg  [           1:0] tx_er_reg;
  reg  [           1:0] tx_er_next;
  reg  [          15:0] txd_reg;
  reg  [          15:0] txd_next;
  reg                   sfd_out_reg;
  reg                   sfd_out_next;

  reg                   done;
  reg                   done_abort;
  reg                   crc_update;
  reg  [          15:0] crc_data;
  reg                   crc_two_octets;
  wire [          31:0] crc_result;

  wire                  in_valid;
  wire [          15:0] in_data;
  wire                  in_last;
  wire                  in_two_octets;
  wire                  in_ready;
  wire [           6:0] octets_after_word;

  reg  [   SQ_TS_W-1:0] sfd_tod_reg;
  reg  [SQ_EPOCH_W-1:0] sfd_epoch_reg;
  reg  [   SQ_TS_W-1:0] ts_reg;
  reg  [SQ_EPOCH_W-1:0] ts_epoch_reg;
  wire [     SQ_NS_W:0] ts_ns_sum;
  wire [     SQ_NS_W:0] ts_ns_wrapped;
  wire [   SQ_NS_W-1:0] fwd_ns_sum;
  wire [     SQ_NS_W:0] fwd_ns_wrapped;
  wire [  SQ_SEC_W-1:0] fwd_sec_next;
  reg  [   SQ_TS_W-1:0] fwd_egress_ts_reg;

  reg                   cpl_valid_reg;
  reg  [           2:0] cpl_tag_reg;
  reg                   cpl_abort_reg;
  reg  [   SQ_TS_W-1:0] cpl_ts_reg;
  reg  [SQ_EPOCH_W-1:0] cpl_epoch_reg;

  // selected source
  assign in_valid = (source_reg == SOURCE_HOST) ? s_host_valid :
      (source_reg == SOURCE_FWD) ? s_fwd_valid :
      (source_reg == SOURCE_ESMC) ? s_esmc_valid : s_ptp_valid;
  assign in_data = (source_reg == SOURCE_HOST) ? s_host_data :
      (source_reg == SOURCE_FWD) ? s_fwd_data :
      (source_reg == SOURCE_ESMC) ? s_esmc_data : s_ptp_data;
  assign in_last = (source_reg == SOURCE_HOST) ? s_host_last :
      (source_reg == SOURCE_FWD) ? s_fwd_last :
      (source_reg == SOURCE_ESMC) ? s_esmc_last : s_ptp_last;
  assign in_two_octets = (source_reg == SOURCE_HOST) ? s_host_keep[1] :
      (source_reg == SOURCE_FWD) ? s_fwd_keep[1] :
      (source_reg == SOURCE_ESMC) ? s_esmc_keep[1] : s_ptp_keep[1];
  assign in_ready = !rst && (state_reg == STATE_DATA || state_reg == STATE_DISCARD);

  assign s_ptp_ready = in_ready && (source_reg == SOURCE_PTP);
  assign s_esmc_ready = in_ready && (source_reg == SOURCE_ESMC);
  assign s_fwd_ready = in_ready && (source_reg == SOURCE_FWD);
  assign s_host_ready = in_ready && (source_reg == SOURCE_HOST);

  assign octets_after_word = {1'b0, octet_count_reg} + (in_two_octets ? 7'd2 : 7'd1);

  sq_mac_crc crc_inst (
      .crc_in    (crc_reg),
      .data      (crc_data),
      .two_octets(crc_two_octets),
      .crc_out   (crc_result)
  );

  // frame sequencer
  always @* begin
    state_next = state_reg;
    step_next = step_reg;
    source_next = source_reg;
    tag_pending_next = tag_pending_reg;
    tag_next = tag_reg;
    link_drop_next = link_drop_reg;
    octet_count_next = octet_count_reg;
    crc_next = crc_reg;
    fcs_next = fcs_reg;
    fcs_odd_next = fcs_odd_reg;
    tx_en_next = 2'b00;
    tx_er_next = 2'b00;
    txd_next = 16'h0000;
    sfd_out_next = 1'b0;
    done = 1'b0;
    done_abort = 1'b0;
    crc_update = 1'b0;
    crc_data = in_data;
    crc_two_octets = 1'b1;

    case (state_reg)
      STATE_IDLE: begin
        if (s_ptp_valid || s_esmc_valid || s_fwd_valid || s_host_valid) begin
          source_next = s_ptp_valid ? SOURCE_PTP : s_esmc_valid ? SOURCE_ESMC :
              s_fwd_valid ? SOURCE_FWD : SOURCE_HOST;
          tag_pending_next = s_ptp_valid && s_ptp_tag_valid;
          tag_next = s_ptp_tag;
          octet_count_next = 6'd0;
          crc_next = CRC_INIT;
          if (link_up) begin
            state_next = STATE_PREAMBLE;
            step_next = 3'd1;
            link_drop_next = 1'b0;
            tx_en_next = 2'b11;
            txd_next = WORD_PREAMBLE;
          end else begin
            state_next = STATE_DISCARD;
            link_drop_next = 1'b1;
          end
        end
      end

      STATE_PREAMBLE: begin
        tx_en_next = 2'b11;
        if (!link_up) begin
          tx_er_next = 2'b11;
          state_next = STATE_DISCARD;
          link_drop_next = 1'b1;
        end else begin
          step_next = step_reg + 1'b1;
          if (step_reg == PREAMBLE_LAST_STEP) begin
            txd_next = WORD_SFD;
            sfd_out_next = 1'b1;
            state_next = STATE_DATA;
          end else begin
            txd_next = WORD_PREAMBLE;
          end
        end
      end

      STATE_DATA: begin
        tx_en_next = 2'b11;
        if (!link_up || !in_valid) begin
          // Cut the frame with an error word; the rest of it is drained.
          tx_er_next = 2'b11;
          link_drop_next = !link_up;
          if (in_valid && in_last) begin
            state_next = STATE_GAP;
            step_next = 3'd0;
            done = 1'b1;
            done_abort = 1'b1;
          end else begin
            state_next = STATE_DISCARD;
          end
        end else begin
          crc_update = 1'b1;
          txd_next = in_data;
          octet_count_next = (octets_after_word >= {1'b0, MIN_DATA_OCTETS}) ?
              MIN_DATA_OCTETS : octets_after_word[5:0];
          if (in_last) begin
            if (octets_after_word < {1'b0, MIN_DATA_OCTETS}) begin
              // pad the odd octet, then whole pad words
              crc_data = {in_two_octets ? in_data[15:8] : 8'h00, in_data[7:0]};
              txd_next = crc_data;
              octet_count_next = octets_after_word[5:0] + {5'd0, !in_two_octets};
              if (octet_count_next >= MIN_DATA_OCTETS) begin
                state_next = STATE_FCS;
                step_next = 3'd0;
                fcs_next = ~crc_result;
                fcs_odd_next = 1'b0;
              end else begin
                state_next = STATE_PAD;
              end
            end else begin
              crc_two_octets = in_two_octets;
              state_next = STATE_FCS;
              step_next = 3'd0;
              if (in_two_octets) begin
                fcs_next = ~crc_result;
                fcs_odd_next = 1'b0;
              end else begin
                // first FCS octet shares this word
                txd_next = {~crc_result[7:0], in_data[7:0]};
                fcs_next = {8'h00, ~crc_result[31:8]};
                fcs_odd_next = 1'b1;
              end
            end
          end
        end
      end

      STATE_PAD: begin
        tx_en_next = 2'b11;
        if (!link_up) begin
          tx_er_next = 2'b11;
          link_drop_next = 1'b1;
          state_next = STATE_GAP;
          step_next = 3'd0;
          done = 1'b1;
          done_abort = 1'b1;
        end else begin
          crc_update = 1'b1;
          crc_data = 16'h0000;
          octet_count_next = octet_count_reg + 6'd2;
          if (octet_count_next >= MIN_DATA_OCTETS) begin
            state_next = STATE_FCS;
            step_next = 3'd0;
            fcs_next = ~crc_result;
            fcs_odd_next = 1'b0;
          end
        end
      end

      STATE_FCS: begin
        tx_en_next = 2'b11;
        txd_next   = fcs_reg[15:0];
        fcs_next   = {16'h0000, fcs_reg[31:16]};
        step_next  = step_reg + 1'b1;
        if (!link_up) begin
          tx_er_next = 2'b11;
          link_drop_next = 1'b1;
          state_next = STATE_GAP;
          step_next = 3'd0;
          done = 1'b1;
          done_abort = 1'b1;
        end else if (step_reg != 3'd0) begin
          tx_en_next = {!fcs_odd_reg, 1'b1};
          txd_next = {fcs_odd_reg ? 8'h00 : fcs_reg[15:8], fcs_reg[7:0]};
          state_next = STATE_GAP;
          step_next = 3'd0;
          done = 1'b1;
        end
      end

      STATE_GAP: begin
        step_next = step_reg + 1'b1;
        if (step_reg == GAP_LAST_STEP) begin
          state_next = STATE_IDLE;
        end
      end

      STATE_DISCARD: begin
        if (in_valid && in_last) begin
          state_next = STATE_GAP;
          step_next = 3'd0;
          done = 1'b1;
          done_abort = 1'b1;
        end
      end

      default: begin
        state_next = STATE_IDLE;
      end
    endcase

    if (crc_update) begin
      crc_next = crc_result;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
      step_reg <= 3'd0;
      source_reg <= SOURCE_PTP;
      tag_pending_reg <= 1'b0;
      tag_reg <= 3'd0;
      link_drop_reg <= 1'b0;
      octet_count_reg <= 6'd0;
      crc_reg <= CRC_INIT;
      fcs_reg <= 32'd0;
      fcs_odd_reg <= 1'b0;
      tx_en_reg <= 2'b00;
      tx_er_reg <= 2'b00;
      txd_reg <= 16'h0000;
      sfd_out_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      step_reg <= step_next;
      source_reg <= source_next;
      tag_pending_reg <= tag_pending_next;
      tag_reg <= tag_next;
      link_drop_reg <= link_drop_next;
      octet_count_reg <= octet_count_next;
      crc_reg <= crc_next;
      fcs_reg <= fcs_next;
      fcs_odd_reg <= fcs_odd_next;
      tx_en_reg <= tx_en_next;
      tx_er_reg <= tx_er_next;
      txd_reg <= txd_next;
      sfd_out_reg <= sfd_out_next;
    end
  end

  // SFD timestamp
  // The time of day is taken while the SFD word sits on txd, then moved to
  // the SerDes port in the next cycle. A whole frame follows, so the result
  // is ready long before the completion.
  assign ts_ns_sum = {1'b0, sfd_tod_reg[SQ_TS_NS_LSB+:SQ_NS_W]} + TS_OFFSET_NS[SQ_NS_W:0];
  assign ts_ns_wrapped = ts_ns_sum - {1'b0, SQ_NS_PER_SEC};

  always @(posedge clk) begin
    if (rst) begin
      sfd_tod_reg <= {SQ_TS_W{1'b0}};
      sfd_epoch_reg <= 4'd0;
      ts_reg <= {SQ_TS_W{1'b0}};
      ts_epoch_reg <= 4'd0;
    end else begin
      if (sfd_out_reg) begin
        sfd_tod_reg   <= tod;
        sfd_epoch_reg <= tod_epoch;
      end
      if (ts_ns_wrapped[SQ_NS_W]) begin
        ts_reg <= {
          sfd_tod_reg[SQ_TS_SEC_LSB+:SQ_SEC_W], ts_ns_sum[SQ_NS_W-1:0], sfd_tod_reg[SQ_FRAC_W-1:0]
        };
      end else begin
        ts_reg <= {
          sfd_tod_reg[SQ_TS_SEC_LSB+:SQ_SEC_W] + 1'b1,
          ts_ns_wrapped[SQ_NS_W-1:0],
          sfd_tod_reg[SQ_FRAC_W-1:0]
        };
      end
      ts_epoch_reg <= sfd_epoch_reg;
    end
  end

  // forwarded frame egress time
  // The SFD time is known at selection, because the preamble always takes
  // the same four cycles. It is registered in the selection cycle and read
  // by the forwarding path in the cycle after.
  assign fwd_select = !rst && state_reg == STATE_IDLE && s_fwd_valid && !s_ptp_valid
      && !s_esmc_valid;

  assign fwd_ns_sum = tod[SQ_TS_NS_LSB+:SQ_NS_W] + FWD_TS_OFFSET_NS[SQ_NS_W-1:0];
  assign fwd_ns_wrapped = {1'b0, tod[SQ_TS_NS_LSB+:SQ_NS_W]}
      + (FWD_TS_OFFSET_NS[SQ_NS_W:0] - {1'b0, SQ_NS_PER_SEC});
  assign fwd_sec_next = tod[SQ_TS_SEC_LSB+:SQ_SEC_W] + 1'b1;

  always @(posedge clk) begin
    if (fwd_select) begin
      fwd_egress_ts_reg <= fwd_ns_wrapped[SQ_NS_W] ?
          {tod[SQ_TS_SEC_LSB+:SQ_SEC_W], fwd_ns_sum, tod[SQ_FRAC_W-1:0]} :
          {fwd_sec_next, fwd_ns_wrapped[SQ_NS_W-1:0], tod[SQ_FRAC_W-1:0]};
    end
  end

  assign fwd_egress_ts = fwd_egress_ts_reg;

  // completion
  always @(posedge clk) begin
    if (rst) begin
      cpl_valid_reg <= 1'b0;
      cpl_tag_reg <= 3'd0;
      cpl_abort_reg <= 1'b0;
      cpl_ts_reg <= {SQ_TS_W{1'b0}};
      cpl_epoch_reg <= 4'd0;
    end else begin
      cpl_valid_reg <= done && tag_pending_reg;
      if (done) begin
        cpl_tag_reg <= tag_reg;
        cpl_abort_reg <= done_abort;
        cpl_ts_reg <= done_abort ? {SQ_TS_W{1'b0}} : ts_reg;
        cpl_epoch_reg <= done_abort ? 4'd0 : ts_epoch_reg;
      end
    end
  end

  // statistics
  sq_counter frames_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(done && !done_abort),
      .count    (cnt_tx_frames)
  );

  sq_counter host_drop_counter (
      .clk      (clk),
      .rst      (rst),
      .clear    (cnt_clear),
      .increment(done && done_abort && (source_reg == SOURCE_HOST) && link_drop_next),
      .count    (cnt_tx_host_drop_link)
  );

  assign tx_en = tx_en_reg;
  assign tx_er = tx_er_reg;
  assign txd = txd_reg;
  assign tx_cpl_valid = cpl_valid_reg && !rst;
  assign tx_cpl_tag = cpl_tag_reg;
  assign tx_cpl_abort = cpl_abort_reg;
  assign tx_cpl_ts = cpl_ts_reg;
  assign tx_cpl_epoch = cpl_epoch_reg;

endmodule
