// Cover points of the ESMC unit: parser verdicts, received QL states, transmit side
module sq_esmc_rx_cover (
    input wire        clk,
    input wire        rst,
    input wire        cfg_rx_enable,
    input wire        s_rx_valid,
    input wire        s_rx_first,
    input wire        s_rx_last,
    input wire [15:0] s_rx_data,
    input wire [ 1:0] s_rx_keep,
    input wire [ 3:0] s_rx_status,
    input wire        rx_accept,
    input wire        format_error
);

  // verdict of a frame, the first rule it breaks in the order of the ESMC
  // description, or how an accepted PDU ends
  typedef enum logic [3:0] {
    OTHER_SLOW,
    BAD_STATUS,
    BAD_DESTINATION,
    NO_SSM_CODE,
    BAD_OUI,
    BAD_ITU_SUBTYPE,
    BAD_VERSION,
    BAD_QL_TLV,
    PDU_PLAIN,
    PDU_EXT,
    PDU_EXT_BAD_LENGTH,
    PDU_OTHER_TLV,
    NOT_SLOW
  } verdict_t;

  // bytes of the frame so far, enough for the extended TLV header
  localparam int BYTES_KEPT = 48;

  logic [7:0] bytes_seen[BYTES_KEPT];
  int frame_bytes;
  logic in_frame;
  logic frame_done;
  logic [3:0] frame_status;
  verdict_t verdict;

  always_ff @(posedge clk) begin
    frame_done <= 1'b0;
    if (rst) begin
      in_frame    <= 1'b0;
      frame_bytes <= 0;
    end else if (s_rx_valid && (s_rx_first || in_frame)) begin
      automatic int base = s_rx_first ? 0 : frame_bytes;
      if (base < BYTES_KEPT) bytes_seen[base] <= s_rx_data[7:0];
      if (base + 1 < BYTES_KEPT && s_rx_keep[1]) bytes_seen[base+1] <= s_rx_data[15:8];
      frame_bytes <= base + (s_rx_keep[1] ? 2 : 1);
      in_frame <= !s_rx_last;
      if (s_rx_last) begin
        frame_done   <= 1'b1;
        frame_status <= s_rx_status;
      end
    end
  end

  function automatic verdict_t judge();
    if (frame_bytes < 15 || bytes_seen[12] != 8'h88 || bytes_seen[13] != 8'h09) return NOT_SLOW;
    if (bytes_seen[14] != 8'h0A) return OTHER_SLOW;
    if (frame_status != 4'd0) return BAD_STATUS;
    if ({bytes_seen[0], bytes_seen[1], bytes_seen[2], bytes_seen[3], bytes_seen[4],
         bytes_seen[5]} != 48'h0180C2000002)
      return BAD_DESTINATION;
    if (frame_bytes < 28) return NO_SSM_CODE;
    if ({bytes_seen[15], bytes_seen[16], bytes_seen[17]} != 24'h0019A7) return BAD_OUI;
    if ({bytes_seen[18], bytes_seen[19]} != 16'h0001) return BAD_ITU_SUBTYPE;
    if (bytes_seen[20][7:4] != 4'd1) return BAD_VERSION;
    if ({bytes_seen[24], bytes_seen[25], bytes_seen[26]} != 24'h010004) return BAD_QL_TLV;
    if (frame_bytes < 48) return PDU_PLAIN;
    if (bytes_seen[28] == 8'h02 && {bytes_seen[29], bytes_seen[30]} == 16'h0014) return PDU_EXT;
    if (bytes_seen[28] == 8'h02) return PDU_EXT_BAD_LENGTH;
    if (bytes_seen[28] != 8'h00) return PDU_OTHER_TLV;
    return PDU_PLAIN;
  endfunction

  always_comb verdict = judge();

  // sampled in the cycle after the last word, with the enable in force then
  covergroup cg_esmc_parser @(posedge clk iff (!rst && frame_done && cfg_rx_enable));
    verdict: coverpoint verdict {
      bins other_slow = {OTHER_SLOW};
      bins bad_status = {BAD_STATUS};
      bins bad_destination = {BAD_DESTINATION};
      bins no_ssm_code = {NO_SSM_CODE};
      bins bad_oui = {BAD_OUI};
      bins bad_itu_subtype = {BAD_ITU_SUBTYPE};
      bins bad_version = {BAD_VERSION};
      bins bad_ql_tlv = {BAD_QL_TLV};
      bins pdu_plain = {PDU_PLAIN};
      bins pdu_ext = {PDU_EXT};
      bins pdu_ext_bad_length = {PDU_EXT_BAD_LENGTH};
      bins pdu_other_tlv = {PDU_OTHER_TLV};
      bins not_slow = {NOT_SLOW};
    }
  endgroup

  covergroup cg_esmc_rx_outcome @(posedge clk iff (!rst));
    accepted: coverpoint rx_accept {bins accepted = {1'b1};}
    format_error: coverpoint format_error {bins counted = {1'b1};}
  endgroup

  cg_esmc_parser     parser = new();
  cg_esmc_rx_outcome outcome = new();

endmodule

module sq_esmc_state_cover (
    input wire clk,
    input wire rst,
    input wire cfg_rx_enable,
    input wire link_up,
    input wire rx_sync,
    input wire rx_valid_reg,
    input wire timeout_cause_reg,
    input wire eligible_reg,
    input wire evt_timeout,
    input wire evt_ql_fall,
    input wire evt_ineligible,
    input wire ql_change
);

  typedef enum logic [2:0] {
    FAILED_RESET,
    FAILED_DISABLED,
    FAILED_LINK_DOWN,
    FAILED_OUT_OF_SYNC,
    FAILED_TIMEOUT,
    FAILED_AWAITING,
    VALID
  } rx_state_t;

  // whether the QL has been valid since reset, and whether a timeout failed it
  logic valid_seen;
  logic timed_out;
  rx_state_t rx_state;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_seen <= 1'b0;
      timed_out  <= 1'b0;
    end else begin
      if (rx_valid_reg) valid_seen <= 1'b1;
      if (timeout_cause_reg) timed_out <= 1'b1;
      else if (rx_valid_reg || !cfg_rx_enable || !link_up || !rx_sync) timed_out <= 1'b0;
    end
  end

  always_comb begin
    if (rx_valid_reg) rx_state = VALID;
    else if (!cfg_rx_enable) rx_state = FAILED_DISABLED;
    else if (!link_up) rx_state = FAILED_LINK_DOWN;
    else if (!rx_sync) rx_state = FAILED_OUT_OF_SYNC;
    else if (timed_out) rx_state = FAILED_TIMEOUT;
    else if (!valid_seen) rx_state = FAILED_RESET;
    else rx_state = FAILED_AWAITING;
  end

  // Sampled from an always block, because the state mixes the copies held
  // here with the unit's registers (see the fault manager cover).
  /* verilator lint_off VARHIDDEN */
  covergroup cg_esmc_rx_state with function sample (rx_state_t state_now, logic eligible_now);
    state: coverpoint state_now {
      bins failed_reset = {FAILED_RESET};
      bins failed_link_down = {FAILED_LINK_DOWN};
      bins failed_out_of_sync = {FAILED_OUT_OF_SYNC};
      bins failed_timeout = {FAILED_TIMEOUT};
      bins valid = {VALID};
    }
    eligible: coverpoint eligible_now {bins lost = {1'b0}; bins held = {1'b1};}
  endgroup
  /* verilator lint_on VARHIDDEN */

  covergroup cg_esmc_events @(posedge clk iff (!rst && ql_change));
    timeout: coverpoint evt_timeout {bins raised = {1'b1};}
    ql_fall: coverpoint evt_ql_fall {bins raised = {1'b1};}
    ineligible: coverpoint evt_ineligible {bins raised = {1'b1};}
    change_only: coverpoint evt_timeout || evt_ql_fall || evt_ineligible {bins no_fault = {1'b0};}
  endgroup

  cg_esmc_rx_state rx_state_cover = new();
  cg_esmc_events   events = new();

  always @(posedge clk) begin
    if (!rst) begin
      rx_state_cover.sample(rx_state, eligible_reg);
    end
  end

endmodule

module sq_esmc_tx_cover (
    input wire       clk,
    input wire       rst,
    input wire       is_recovery,
    input wire       taken,
    input wire       event_due,
    input wire       due,
    input wire       slot_open,
    input wire [3:0] rate_count_reg,
    input wire [3:0] tx_ql_reg
);

  localparam [3:0] RATE_OPEN = 4'd9;
  localparam [3:0] QL_DNU = 4'hF;

  // the transmit QL of a PDU comes from the recovery state of the cycle before
  logic recovery_last;

  always_ff @(posedge clk) begin
    recovery_last <= is_recovery;
  end

  // sampled from an always block, as the receive state above
  /* verilator lint_off VARHIDDEN */
  covergroup cg_esmc_tx with function sample (
      logic from_recovery, logic event_pdu, logic tenth_dnu
  );
    source: coverpoint from_recovery {bins dnu_as_recovery = {1'b1}; bins block_ql = {1'b0};}
    kind: coverpoint event_pdu {bins information_pdu = {1'b0}; bins event_pdu = {1'b1};}
    tenth_for_dnu: coverpoint tenth_dnu {bins used = {1'b1};}
  endgroup
  /* verilator lint_on VARHIDDEN */

  covergroup cg_esmc_rate @(posedge clk iff (!rst && due));
    held: coverpoint slot_open {bins held_back = {1'b0};}
    held_event: coverpoint !slot_open && event_due {bins event_held_back = {1'b1};}
  endgroup

  cg_esmc_tx   tx = new();
  cg_esmc_rate rate = new();

  always @(posedge clk) begin
    if (!rst && taken) begin
      tx.sample(recovery_last, event_due, rate_count_reg == RATE_OPEN && tx_ql_reg == QL_DNU);
    end
  end

endmodule

module sq_esmc_build_cover (
    input wire clk,
    input wire rst,
    input wire accept,
    input wire cfg_ext_enable,
    input wire forward,
    input wire req_valid,
    input wire busy_reg,
    input wire tick_hold
);

  covergroup cg_esmc_ext @(posedge clk iff (!rst && accept && cfg_ext_enable));
    tlv: coverpoint forward {bins originated = {1'b0}; bins forwarded = {1'b1};}
  endgroup

  // a request that only the cycles after a tick keep waiting
  covergroup cg_esmc_tick_hold @(posedge clk iff (!rst && req_valid && !busy_reg));
    hold: coverpoint tick_hold {bins held = {1'b1};}
  endgroup

  cg_esmc_ext       ext = new();
  cg_esmc_tick_hold tick_hold_cover = new();

endmodule

bind sq_esmc_rx sq_esmc_rx_cover cover_inst (
    .clk          (clk),
    .rst          (rst),
    .cfg_rx_enable(cfg_rx_enable),
    .s_rx_valid   (s_rx_valid),
    .s_rx_first   (s_rx_first),
    .s_rx_last    (s_rx_last),
    .s_rx_data    (s_rx_data),
    .s_rx_keep    (s_rx_keep),
    .s_rx_status  (s_rx_status),
    .rx_accept    (rx_accept),
    .format_error (format_error)
);

bind sq_esmc_state sq_esmc_state_cover cover_inst (
    .clk              (clk),
    .rst              (rst),
    .cfg_rx_enable    (cfg_rx_enable),
    .link_up          (link_up),
    .rx_sync          (rx_sync),
    .rx_valid_reg     (rx_valid_reg),
    .timeout_cause_reg(timeout_cause_reg),
    .eligible_reg     (eligible_reg),
    .evt_timeout      (evt_timeout),
    .evt_ql_fall      (evt_ql_fall),
    .evt_ineligible   (evt_ineligible),
    .ql_change        (ql_change)
);

bind sq_esmc_tx sq_esmc_tx_cover cover_inst (
    .clk           (clk),
    .rst           (rst),
    .is_recovery   (is_recovery),
    .taken         (taken),
    .event_due     (event_due),
    .due           (due),
    .slot_open     (slot_open),
    .rate_count_reg(rate_count_reg),
    .tx_ql_reg     (tx_ql_reg)
);

bind sq_esmc_build sq_esmc_build_cover cover_inst (
    .clk           (clk),
    .rst           (rst),
    .accept        (accept),
    .cfg_ext_enable(cfg_ext_enable),
    .forward       (forward),
    .req_valid     (req_valid),
    .busy_reg      (busy_reg),
    .tick_hold     (tick_hold)
);
