// Fault manager: the re-lock sequencer, the three lock detectors, the event
// log with its source table, and the interrupt status. Every unit's events
// enter here as pulses and leave as log records with the codes of
// sq_event_codes.vh.
`include "sq_widths.vh"

module sq_fault_mgr #(
    parameter integer NUM_PORTS = 1
) (
    input wire clk,
    input wire rst,
    input wire [31:0] cfg_helper_timeout,
    input wire [31:0] cfg_main_timeout,
    input wire [31:0] cfg_time_timeout,
    input wire [31:0] cfg_phase_jump_thr,
    input wire [31:0] cfg_helper_lock_thr,
    input wire [15:0] cfg_helper_lock_count,
    input wire [31:0] cfg_main_lock_thr,
    input wire [15:0] cfg_main_lock_count,
    input wire [31:0] cfg_time_lock_thr,
    input wire [15:0] cfg_time_lock_count,
    input wire [`SQ_IRQ_W-1:0] cfg_irq_mask,
    input wire [`SQ_QL_W-1:0] cfg_locked_ql,
    input wire [`SQ_QL_W-1:0] cfg_holdover_ql,
    input wire [`SQ_QL_W-1:0] cfg_free_run_ql,
    input wire recovery_valid,
    input wire recovery_port,
    input wire [NUM_PORTS-1:0] link_up,
    input wire [NUM_PORTS:0] dmtd_lost,
    input wire helper_err_valid,
    input wire [31:0] helper_err,
    input wire main_err_valid,
    input wire [31:0] main_err,
    input wire helper_sat,
    input wire main_sat,
    input wire freq_mem_valid,
    input wire slew_progress,
    input wire off_valid,
    input wire off_port,
    input wire [`SQ_TI_W-1:0] off_value,
    input wire off_outlier,
    input wire [NUM_PORTS*`SQ_QL_W-1:0] esmc_rx_ql,
    input wire [NUM_PORTS-1:0] esmc_rx_valid,
    input wire [NUM_PORTS-1:0] cfg_esmc_rx_enable,
    input wire [NUM_PORTS-1:0] cfg_esmc_qualify,
    input wire [NUM_PORTS-1:0] esmc_eligible,
    input wire [NUM_PORTS-1:0] esmc_ql_change,
    // the log keeps seconds and nanoseconds, not the fraction
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SQ_TS_W-1:0] tod,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire time_valid,
    input wire on_grid,
    input wire pps_tick,
    input wire [NUM_PORTS-1:0] evt_link_down,
    input wire [NUM_PORTS-1:0] evt_loss_of_sync,
    input wire [NUM_PORTS-1:0] evt_remote_fault,
    input wire [NUM_PORTS*32-1:0] evt_remote_fault_data,
    input wire [NUM_PORTS-1:0] evt_crc_error,
    input wire [NUM_PORTS-1:0] evt_ts_mismatch,
    input wire [NUM_PORTS-1:0] evt_followup_lost,
    input wire [NUM_PORTS*32-1:0] evt_followup_lost_data,
    input wire [NUM_PORTS-1:0] evt_seq_gap,
    input wire [NUM_PORTS*32-1:0] evt_seq_gap_data,
    input wire [NUM_PORTS-1:0] evt_dresp_queue_full,
    input wire [NUM_PORTS-1:0] evt_delay_resp_lost,
    input wire [NUM_PORTS-1:0] evt_esmc_timeout,
    input wire [NUM_PORTS-1:0] evt_esmc_ql_fall,
    input wire [NUM_PORTS-1:0] evt_esmc_ineligible,
    input wire [NUM_PORTS*32-1:0] evt_esmc_data,
    input wire [NUM_PORTS-1:0] evt_order_error,
    input wire [NUM_PORTS*32-1:0] evt_order_error_data,
    input wire [NUM_PORTS-1:0] evt_rt_outlier,
    input wire [NUM_PORTS*32-1:0] evt_rt_outlier_data,
    input wire [NUM_PORTS-1:0] evt_offset_outlier,
    input wire [NUM_PORTS*32-1:0] evt_offset_outlier_data,
    input wire [NUM_PORTS-1:0] evt_range_fault,
    input wire [NUM_PORTS*32-1:0] evt_range_fault_data,
    input wire [NUM_PORTS-1:0] evt_master_loss,
    input wire [NUM_PORTS*32-1:0] evt_master_loss_data,
    input wire [NUM_PORTS-1:0] evt_link_up,
    input wire [NUM_PORTS-1:0] evt_slide_change,
    input wire [NUM_PORTS*32-1:0] evt_slide_change_data,
    input wire [NUM_PORTS-1:0] evt_forward_set,
    input wire [NUM_PORTS*32-1:0] evt_forward_set_data,
    input wire [NUM_PORTS-1:0] evt_master_change,
    input wire [NUM_PORTS*32-1:0] evt_master_change_data,
    input wire [NUM_PORTS:0] evt_dmtd_glitch,
    input wire [NUM_PORTS:0] evt_dmtd_lost,
    input wire evt_step_refused,
    input wire evt_step_dropped,
    input wire evt_ext_overflow,
    input wire evt_saturation,
    input wire [31:0] evt_saturation_data,
    input wire evt_backward_slew,
    input wire evt_utc_offset_change,
    input wire [31:0] evt_utc_offset_change_data,
    input wire evt_ext_event,
    input wire evt_time_refused,
    input wire evt_tc_drop,
    input wire evt_pop,
    input wire cnt_clear,
    input wire [`SQ_IRQ_W-1:0] sts_w1c_value,
    input wire sts_w1c_strobe,
    output wire [`SQ_STAGE_W-1:0] stage,
    output wire helper_ref_rx,
    output wire ref_port,
    output wire helper_run,
    output wire main_run,
    output wire time_run,
    output wire main_engage,
    output wire time_engage,
    output wire holdover,
    output wire step_allow,
    output wire align_req,
    output wire locked,
    output wire [`SQ_QL_W-1:0] block_ql,
    output wire block_from_rx,
    output wire [`SQ_EVT_RECORD_W-1:0] evt_head,
    output wire [`SQ_EVT_LOG_ADDR_W:0] evt_level,
    output wire evt_empty,
    output wire sts_evt_overflow,
    output wire [31:0] cnt_evt_coalesced,
    output wire [31:0] cnt_evt_drop,
    output wire [`SQ_IRQ_W-1:0] sts_irq_status,
    output wire irq,
    output wire sts_helper_lock,
    output wire sts_main_lock,
    output wire sts_time_lock
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "sq_defs.vh"
  `include "sq_event_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PORT_SOURCES = 21;
  localparam integer GLOBAL_BASE = NUM_PORTS * PORT_SOURCES + 2 * (NUM_PORTS + 1);
  localparam integer NUM_SRC = GLOBAL_BASE + 10;

  localparam integer IRQ_EVENT = 0;
  localparam integer IRQ_FAULT = 1;
  localparam integer IRQ_LOG_OVERFLOW = 2;
  localparam integer IRQ_STAGE_CHANGE = 3;
  localparam integer IRQ_EXT_EVENT = 4;
  localparam integer IRQ_PPS = 5;
  localparam integer IRQ_TIME_REFUSED = 6;
  localparam integer IRQ_QL_CHANGE = 7;
  localparam integer IRQ_TC_DROP = 8;
  localparam integer IRQ_BITS = `SQ_IRQ_W;

  // lock detectors
  wire helper_restart;
  wire main_restart;
  wire time_restart;
  wire helper_locked;
  wire main_locked;
  wire time_locked;
  wire recovery_offset = off_valid && recovery_valid && (off_port == recovery_port) && !off_outlier;

  sq_lock_detect #(
      .ERR_W(32)
  ) u_helper_lock (
      .clk           (clk),
      .rst           (rst),
      .restart       (helper_restart),
      .err_valid     (helper_err_valid),
      .err           (helper_err),
      .cfg_lock_thr  (cfg_helper_lock_thr),
      .cfg_lock_count(cfg_helper_lock_count),
      .locked        (helper_locked)
  );

  sq_lock_detect #(
      .ERR_W(32)
  ) u_main_lock (
      .clk           (clk),
      .rst           (rst),
      .restart       (main_restart),
      .err_valid     (main_err_valid),
      .err           (main_err),
      .cfg_lock_thr  (cfg_main_lock_thr),
      .cfg_lock_count(cfg_main_lock_count),
      .locked        (main_locked)
  );

  sq_lock_detect #(
      .ERR_W(64)
  ) u_time_lock (
      .clk           (clk),
      .rst           (rst),
      .restart       (time_restart),
      .err_valid     (recovery_offset),
      .err           (off_value),
      .cfg_lock_thr  (cfg_time_lock_thr),
      .cfg_lock_count(cfg_time_lock_count),
      .locked        (time_locked)
  );

  // sequencer
  wire        seq_stage_timeout;
  wire [31:0] seq_stage_timeout_data;
  wire        seq_lock_lost;
  wire [31:0] seq_lock_lost_data;
  wire        seq_holdover_entry;
  wire [31:0] seq_holdover_entry_data;
  wire        seq_locked;
  wire [31:0] seq_locked_data;

  sq_sequencer #(
      .NUM_PORTS(NUM_PORTS)
  ) u_sequencer (
      .clk                    (clk),
      .rst                    (rst),
      .cfg_helper_timeout     (cfg_helper_timeout),
      .cfg_main_timeout       (cfg_main_timeout),
      .cfg_time_timeout       (cfg_time_timeout),
      .cfg_phase_jump_thr     (cfg_phase_jump_thr),
      .recovery_valid         (recovery_valid),
      .recovery_port          (recovery_port),
      .link_up                (link_up),
      .master_loss            (evt_master_loss),
      .master_change          (evt_master_change),
      .ineligible             (evt_esmc_ineligible),
      .dmtd_lost              (dmtd_lost),
      .helper_sat             (helper_sat),
      .main_sat               (main_sat),
      .main_err_valid         (main_err_valid),
      .main_err               (main_err),
      .freq_mem_valid         (freq_mem_valid),
      .slew_progress          (slew_progress),
      .helper_locked          (helper_locked),
      .main_locked            (main_locked),
      .time_locked            (time_locked),
      .on_grid                (on_grid),
      .time_valid             (time_valid),
      .stage                  (stage),
      .helper_ref_rx          (helper_ref_rx),
      .ref_port               (ref_port),
      .helper_run             (helper_run),
      .main_run               (main_run),
      .time_run               (time_run),
      .main_engage            (main_engage),
      .time_engage            (time_engage),
      .holdover               (holdover),
      .step_allow             (step_allow),
      .align_req              (align_req),
      .locked                 (locked),
      .helper_restart         (helper_restart),
      .main_restart           (main_restart),
      .time_restart           (time_restart),
      .evt_stage_timeout      (seq_stage_timeout),
      .evt_stage_timeout_data (seq_stage_timeout_data),
      .evt_lock_lost          (seq_lock_lost),
      .evt_lock_lost_data     (seq_lock_lost_data),
      .evt_holdover_entry     (seq_holdover_entry),
      .evt_holdover_entry_data(seq_holdover_entry_data),
      .evt_locked             (seq_locked),
      .evt_locked_data        (seq_locked_data)
  );

  // Every source is one record {valid, data, code, port} at its own index.
  // Sources without a data word log zero.
  localparam integer RECORD_W = 1 + 32 + 8 + 4;
  localparam [31:0] NO_DATA = 32'd0;
  localparam [3:0] NO_PORT = 4'd0;

  wire [NUM_SRC*RECORD_W-1:0] src_record;
  wire [         NUM_SRC-1:0] src_valid;
  wire [      NUM_SRC*32-1:0] src_data;
  wire [       NUM_SRC*8-1:0] src_code;
  wire [       NUM_SRC*4-1:0] src_port;

  // per-port sources
  genvar port;
  genvar source;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port_sources
      localparam integer BASE = port * PORT_SOURCES;
      localparam [3:0] PORT_FIELD = port;

      assign src_record[(BASE+0)*RECORD_W+:RECORD_W] = {
        evt_link_down[port], NO_DATA, SQ_EVT_LINK_DOWN, PORT_FIELD
      };
      assign src_record[(BASE+1)*RECORD_W+:RECORD_W] = {
        evt_loss_of_sync[port], NO_DATA, SQ_EVT_LOSS_OF_SYNC, PORT_FIELD
      };
      assign src_record[(BASE+2)*RECORD_W+:RECORD_W] = {
        evt_remote_fault[port], evt_remote_fault_data[port*32+:32], SQ_EVT_REMOTE_FAULT, PORT_FIELD
      };
      assign src_record[(BASE+3)*RECORD_W+:RECORD_W] = {
        evt_crc_error[port], NO_DATA, SQ_EVT_CRC_ERROR, PORT_FIELD
      };
      assign src_record[(BASE+4)*RECORD_W+:RECORD_W] = {
        evt_ts_mismatch[port], NO_DATA, SQ_EVT_TS_MISMATCH, PORT_FIELD
      };
      assign src_record[(BASE+5)*RECORD_W+:RECORD_W] = {
        evt_followup_lost[port],
        evt_followup_lost_data[port*32+:32],
        SQ_EVT_FOLLOWUP_LOST,
        PORT_FIELD
      };
      assign src_record[(BASE+6)*RECORD_W+:RECORD_W] = {
        evt_seq_gap[port], evt_seq_gap_data[port*32+:32], SQ_EVT_SEQ_GAP, PORT_FIELD
      };
      assign src_record[(BASE+7)*RECORD_W+:RECORD_W] = {
        evt_dresp_queue_full[port], NO_DATA, SQ_EVT_DRESP_QUEUE_FULL, PORT_FIELD
      };
      assign src_record[(BASE+8)*RECORD_W+:RECORD_W] = {
        evt_delay_resp_lost[port], NO_DATA, SQ_EVT_DELAY_RESP_LOST, PORT_FIELD
      };
      assign src_record[(BASE+9)*RECORD_W+:RECORD_W] = {
        evt_esmc_timeout[port], evt_esmc_data[port*32+:32], SQ_EVT_ESMC_TIMEOUT, PORT_FIELD
      };
      assign src_record[(BASE+10)*RECORD_W+:RECORD_W] = {
        evt_esmc_ql_fall[port], evt_esmc_data[port*32+:32], SQ_EVT_ESMC_QL_FALL, PORT_FIELD
      };
      assign src_record[(BASE+11)*RECORD_W+:RECORD_W] = {
        evt_esmc_ineligible[port], evt_esmc_data[port*32+:32], SQ_EVT_ESMC_INELIGIBLE, PORT_FIELD
      };
      assign src_record[(BASE+12)*RECORD_W+:RECORD_W] = {
        evt_order_error[port], evt_order_error_data[port*32+:32], SQ_EVT_ORDER_ERROR, PORT_FIELD
      };
      assign src_record[(BASE+13)*RECORD_W+:RECORD_W] = {
        evt_rt_outlier[port], evt_rt_outlier_data[port*32+:32], SQ_EVT_RT_OUTLIER, PORT_FIELD
      };
      assign src_record[(BASE+14)*RECORD_W+:RECORD_W] = {
        evt_offset_outlier[port],
        evt_offset_outlier_data[port*32+:32],
        SQ_EVT_OFFSET_OUTLIER,
        PORT_FIELD
      };
      assign src_record[(BASE+15)*RECORD_W+:RECORD_W] = {
        evt_range_fault[port], evt_range_fault_data[port*32+:32], SQ_EVT_RANGE_FAULT, PORT_FIELD
      };
      assign src_record[(BASE+16)*RECORD_W+:RECORD_W] = {
        evt_master_loss[port], evt_master_loss_data[port*32+:32], SQ_EVT_MASTER_LOSS, PORT_FIELD
      };
      assign src_record[(BASE+17)*RECORD_W+:RECORD_W] = {
        evt_link_up[port], NO_DATA, SQ_EVT_LINK_UP, PORT_FIELD
      };
      assign src_record[(BASE+18)*RECORD_W+:RECORD_W] = {
        evt_slide_change[port], evt_slide_change_data[port*32+:32], SQ_EVT_SLIDE_CHANGE, PORT_FIELD
      };
      assign src_record[(BASE+19)*RECORD_W+:RECORD_W] = {
        evt_forward_set[port], evt_forward_set_data[port*32+:32], SQ_EVT_FORWARD_SET, PORT_FIELD
      };
      assign src_record[(BASE+20)*RECORD_W+:RECORD_W] = {
        evt_master_change[port],
        evt_master_change_data[port*32+:32],
        SQ_EVT_MASTER_CHANGE,
        PORT_FIELD
      };
    end

    // DDMTD channels, the port field holds the channel
    for (port = 0; port <= NUM_PORTS; port = port + 1) begin : g_channel_sources
      localparam integer BASE = NUM_PORTS * PORT_SOURCES + port * 2;
      localparam [3:0] CHANNEL_FIELD = port;

      assign src_record[(BASE+0)*RECORD_W+:RECORD_W] = {
        evt_dmtd_glitch[port], NO_DATA, SQ_EVT_DMTD_GLITCH, CHANNEL_FIELD
      };
      assign src_record[(BASE+1)*RECORD_W+:RECORD_W] = {
        evt_dmtd_lost[port], NO_DATA, SQ_EVT_DMTD_LOST, CHANNEL_FIELD
      };
    end
  endgenerate

  // block-wide sources
  assign src_record[(GLOBAL_BASE+0)*RECORD_W+:RECORD_W] = {
    evt_step_refused, NO_DATA, SQ_EVT_STEP_REFUSED, NO_PORT
  };
  assign src_record[(GLOBAL_BASE+1)*RECORD_W+:RECORD_W] = {
    evt_step_dropped, NO_DATA, SQ_EVT_STEP_DROPPED, NO_PORT
  };
  assign src_record[(GLOBAL_BASE+2)*RECORD_W+:RECORD_W] = {
    evt_ext_overflow, NO_DATA, SQ_EVT_EXT_OVERFLOW, NO_PORT
  };
  assign src_record[(GLOBAL_BASE+3)*RECORD_W+:RECORD_W] = {
    evt_saturation, evt_saturation_data, SQ_EVT_SATURATION, NO_PORT
  };
  assign src_record[(GLOBAL_BASE+4)*RECORD_W+:RECORD_W] = {
    evt_backward_slew, NO_DATA, SQ_EVT_BACKWARD_SLEW, NO_PORT
  };
  assign src_record[(GLOBAL_BASE+5)*RECORD_W+:RECORD_W] = {
    evt_utc_offset_change, evt_utc_offset_change_data, SQ_EVT_UTC_OFFSET_CHANGE, NO_PORT
  };
  assign src_record[(GLOBAL_BASE+6)*RECORD_W+:RECORD_W] = {
    seq_stage_timeout, seq_stage_timeout_data, SQ_EVT_STAGE_TIMEOUT, NO_PORT
  };
  assign src_record[(GLOBAL_BASE+7)*RECORD_W+:RECORD_W] = {
    seq_lock_lost, seq_lock_lost_data, SQ_EVT_LOCK_LOST, NO_PORT
  };
  assign src_record[(GLOBAL_BASE+8)*RECORD_W+:RECORD_W] = {
    seq_holdover_entry, seq_holdover_entry_data, SQ_EVT_HOLDOVER_ENTRY, NO_PORT
  };
  assign src_record[(GLOBAL_BASE+9)*RECORD_W+:RECORD_W] = {
    seq_locked, seq_locked_data, SQ_EVT_LOCKED, NO_PORT
  };

  // records to the log's source buses
  generate
    for (source = 0; source < NUM_SRC; source = source + 1) begin : g_sources
      assign {
        src_valid[source], src_data[source*32+:32], src_code[source*8+:8], src_port[source*4+:4]
      } =
          src_record[source*RECORD_W+:RECORD_W];
    end
  endgenerate

  // event log
  wire       written;
  wire [7:0] written_code;
  wire       dropped;

  sq_event_log #(
      .NUM_SRC(NUM_SRC)
  ) u_event_log (
      .clk              (clk),
      .rst              (rst),
      .src_valid        (src_valid),
      .src_data         (src_data),
      .src_code         (src_code),
      .src_port         (src_port),
      .tod_sec          (tod[SQ_TS_SEC_LSB+:SQ_SEC_W]),
      .tod_ns           (tod[SQ_TS_NS_LSB+:SQ_NS_W]),
      .evt_pop          (evt_pop),
      .cnt_clear        (cnt_clear),
      .evt_head         (evt_head),
      .evt_level        (evt_level),
      .evt_empty        (evt_empty),
      .sts_overflow     (sts_evt_overflow),
      .cnt_evt_coalesced(cnt_evt_coalesced),
      .cnt_evt_drop     (cnt_evt_drop),
      .written          (written),
      .written_code     (written_code),
      .dropped          (dropped)
  );

  // block QL
  wire               acquiring = (stage == SQ_STAGE_HELPER_ACQUIRE) ||
      (stage == SQ_STAGE_MAIN_ACQUIRE) || (stage == SQ_STAGE_TIME_ACQUIRE);
  reg [NUM_PORTS*SQ_QL_W-1:0] rx_ql_reg;
  reg [NUM_PORTS-1:0] rx_valid_reg;
  reg [NUM_PORTS-1:0] rx_enable_reg;
  reg [NUM_PORTS-1:0] qualify_reg;
  wire [SQ_QL_W-1:0] ref_rx_ql;
  wire ref_rx_valid;
  wire ref_rx_enable;
  wire ref_qualify;
  wire ref_eligible;
  reg [SQ_QL_W-1:0] block_ql_reg;
  reg block_from_rx_reg;

  // Eligibility in sq_esmc follows its received QL one cycle later. Delay the
  // QL by the same cycle, so that a qualified port's QL that has just become
  // unacceptable never meets its eligibility still high. RX_ENABLE and
  // QUALIFY go through the same register, so the table sees all of one cycle.
  always @(posedge clk) begin
    if (rst) begin
      rx_ql_reg     <= {(NUM_PORTS * SQ_QL_W) {1'b0}};
      rx_valid_reg  <= {NUM_PORTS{1'b0}};
      rx_enable_reg <= {NUM_PORTS{1'b0}};
      qualify_reg   <= {NUM_PORTS{1'b0}};
    end else begin
      rx_ql_reg     <= esmc_rx_ql;
      rx_valid_reg  <= esmc_rx_valid;
      rx_enable_reg <= cfg_esmc_rx_enable;
      qualify_reg   <= cfg_esmc_qualify;
    end
  end

  generate
    if (NUM_PORTS > 1) begin : g_ref_ql_two
      assign ref_rx_ql     = ref_port ? rx_ql_reg[SQ_QL_W+:SQ_QL_W] : rx_ql_reg[0+:SQ_QL_W];
      assign ref_rx_valid  = ref_port ? rx_valid_reg[1] : rx_valid_reg[0];
      assign ref_rx_enable = ref_port ? rx_enable_reg[1] : rx_enable_reg[0];
      assign ref_eligible  = ref_port ? esmc_eligible[1] : esmc_eligible[0];
      assign ref_qualify   = ref_port ? qualify_reg[1] : qualify_reg[0];
    end else begin : g_ref_ql_one
      assign ref_rx_ql     = rx_ql_reg;
      assign ref_rx_valid  = rx_valid_reg;
      assign ref_rx_enable = rx_enable_reg;
      assign ref_eligible  = esmc_eligible;
      assign ref_qualify   = qualify_reg;
    end
  endgenerate

  // A locked port that receives ESMC but has no valid QL gives the holdover
  // QL, because we no longer know the quality of what we follow. The locked
  // QL is only for a port with RX_ENABLE and QUALIFY clear. A qualified port
  // is still eligible in the cycle the table sees its RX_ENABLE clear, as
  // sq_esmc drops the eligibility one cycle later, so it takes the holdover
  // QL there. LOCKED on a port that has lost eligibility falls back at the
  // next edge.
  wire locked_on_eligible = (stage == SQ_STAGE_LOCKED) && ref_eligible;
  wire from_rx = locked_on_eligible && ref_rx_valid;
  wire locked_without_esmc = locked_on_eligible && !ref_rx_enable && !ref_qualify;

  always @(posedge clk) begin
    if (rst) begin
      block_ql_reg      <= SQ_QL_SEC;
      block_from_rx_reg <= 1'b0;
    end else begin
      block_from_rx_reg <= from_rx;
      if (from_rx) begin
        block_ql_reg <= ref_rx_ql;
      end else if (locked_without_esmc) begin
        block_ql_reg <= cfg_locked_ql;
      end else if ((stage == SQ_STAGE_LOCKED) || (stage == SQ_STAGE_HOLDOVER) ||
                   (acquiring && freq_mem_valid)) begin
        block_ql_reg <= cfg_holdover_ql;
      end else begin
        block_ql_reg <= cfg_free_run_ql;
      end
    end
  end

  assign block_ql      = block_ql_reg;
  assign block_from_rx = block_from_rx_reg;

  // interrupt status, a set in the cycle of a clear wins
  reg  [SQ_STAGE_W-1:0] stage_last_reg;
  reg  [  IRQ_BITS-1:0] irq_status_reg;
  reg  [  IRQ_BITS-1:0] irq_set;
  wire [  IRQ_BITS-1:0] irq_clear = sts_w1c_strobe ? sts_w1c_value : {IRQ_BITS{1'b0}};

  always @(*) begin
    irq_set = {IRQ_BITS{1'b0}};
    irq_set[IRQ_EVENT] = written;
    irq_set[IRQ_FAULT] = written && (written_code < SQ_EVT_FAULT_LIMIT);
    irq_set[IRQ_LOG_OVERFLOW] = dropped;
    irq_set[IRQ_STAGE_CHANGE] = stage != stage_last_reg;
    irq_set[IRQ_EXT_EVENT] = evt_ext_event;
    irq_set[IRQ_PPS] = pps_tick;
    irq_set[IRQ_TIME_REFUSED] = evt_time_refused;
    irq_set[IRQ_QL_CHANGE]    = (esmc_ql_change | evt_esmc_timeout | evt_esmc_ql_fall |
                                 evt_esmc_ineligible) != {NUM_PORTS{1'b0}};
    irq_set[IRQ_TC_DROP] = evt_tc_drop;
  end

  always @(posedge clk) begin
    if (rst) begin
      stage_last_reg <= SQ_STAGE_FREE_RUN;
      irq_status_reg <= {IRQ_BITS{1'b0}};
    end else begin
      stage_last_reg <= stage;
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
    end
  end

  assign sts_irq_status  = irq_status_reg;
  assign irq             = (irq_status_reg & cfg_irq_mask) != {IRQ_BITS{1'b0}};
  assign sts_helper_lock = helper_locked;
  assign sts_main_lock   = main_locked;
  assign sts_time_lock   = time_locked;

endmodule
