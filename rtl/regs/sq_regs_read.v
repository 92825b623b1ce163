// Read path of the register block. The address is decoded in the setup phase
// and the data registered, so every read completes without wait states. A
// read of TOD_NS also latches the rest of the time of day into the snapshot.
`include "sq_widths.vh"

module sq_regs_read #(
    parameter integer NUM_PORTS = 1,
    parameter integer DMTD_LOG2N = 14,
    parameter integer PORT_COUNTERS = 30
) (
    input wire clk,
    input wire rst,

    // access in its setup phase, and its decode
    input wire                                                 setup_phase,
    input wire                                                 read,
    input wire [                                         11:0] addr,
    input wire                                                 in_port_block,
    input wire                                                 port_exists,
    input wire [((NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1)-1:0] port,
    input wire [                                          7:0] port_offset,
    input wire                                                 slot_hit,
    input wire [                                         31:0] slot_data,
    input wire                                                 counter_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the bits that can name a counter are decoded
    input wire [                        `SQ_REG_COUNTER_W-1:0] counter_index,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire [31:0] prdata,
    output wire        pslverr,

    // registers of the block
    input wire                 commit_pending,
    input wire [`SQ_IRQ_W-1:0] irq_mask,
    input wire [ `SQ_NS_W-1:0] set_ns,
    input wire [`SQ_SEC_W-1:0] set_sec,
    input wire [         63:0] step_ns,

    // global status
    input wire                        sts_time_valid,
    input wire [     `SQ_STAGE_W-1:0] sts_stage,
    input wire                        sts_helper_lock,
    input wire                        sts_main_lock,
    input wire                        sts_time_lock,
    input wire                        sts_freq_mem_valid,
    input wire                        sts_recovery_valid,
    input wire                        sts_recovery_port,
    input wire                        sts_on_grid,
    input wire                        sts_main_engaged,
    input wire [       `SQ_IRQ_W-1:0] sts_irq_status,
    input wire [        `SQ_TS_W-1:0] tod,
    input wire [     `SQ_EPOCH_W-1:0] tod_epoch,
    input wire                        ext_valid,
    input wire                        ext_overflow,
    input wire [        `SQ_TS_W-1:0] ext_ts,
    input wire [`SQ_EVT_LOG_ADDR_W:0] evt_level,
    input wire                        evt_empty,
    input wire                        evt_overflow,
    /* verilator lint_off UNUSEDSIGNAL */
    // reserved record bits
    input wire [`SQ_EVT_RECORD_W-1:0] evt_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                31:0] cnt_evt_coalesced,
    input wire [                31:0] cnt_evt_drop,
    input wire [                31:0] cnt_host_tx_drop_port,
    input wire [                31:0] cnt_epoch_discard,
    input wire [                31:0] cnt_outlier,
    input wire [                31:0] cnt_order_error,
    input wire [                31:0] cnt_delay_queue_drop,
    input wire [                15:0] sts_main_dac,
    input wire [                15:0] sts_helper_dac,
    input wire [                31:0] sts_setpoint,
    input wire [                15:0] sts_freq_mem,
    input wire [                31:0] sts_main_err,
    input wire [                31:0] sts_helper_err,
    input wire [        `SQ_QL_W-1:0] sts_block_ql,

    // port status and counters
    input wire [               NUM_PORTS*4-1:0] sts_port_state,
    input wire [                 NUM_PORTS-1:0] sts_link_up,
    input wire [                 NUM_PORTS-1:0] sts_sync,
    input wire [                 NUM_PORTS-1:0] sts_an_complete,
    input wire [                 NUM_PORTS-1:0] sts_delay_valid,
    input wire [               NUM_PORTS*5-1:0] sts_bitslide,
    input wire [              NUM_PORTS*16-1:0] sts_an_partner,
    input wire [   NUM_PORTS*`SQ_PORT_ID_W-1:0] sts_parent_port_id,
    input wire [        NUM_PORTS*`SQ_TI_W-1:0] sts_offset,
    input wire [        NUM_PORTS*`SQ_TI_W-1:0] sts_delay,
    input wire [        NUM_PORTS*`SQ_QL_W-1:0] sts_esmc_rx_ql,
    input wire [                 NUM_PORTS-1:0] sts_esmc_rx_valid,
    input wire [                 NUM_PORTS-1:0] sts_esmc_eligible,
    input wire [                 NUM_PORTS-1:0] sts_esmc_rx_ext_valid,
    input wire [        NUM_PORTS*`SQ_QL_W-1:0] sts_esmc_tx_ql,
    input wire [      NUM_PORTS*`SQ_ESSM_W-1:0] sts_esmc_rx_essm,
    input wire [               NUM_PORTS*8-1:0] sts_esmc_rx_flags,
    input wire [               NUM_PORTS*8-1:0] sts_esmc_rx_eeec,
    input wire [               NUM_PORTS*8-1:0] sts_esmc_rx_eec,
    input wire [  NUM_PORTS*`SQ_CLOCK_ID_W-1:0] sts_esmc_rx_identity,
    input wire [NUM_PORTS*PORT_COUNTERS*32-1:0] cnt_port,

    // transparent clock, unused in the one-port build
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2*6*32-1:0] tc_counters,
    input wire [  2*64-1:0] tc_residence
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "sq_regs_map.vh"

  localparam integer NUM_COUNTERS = NUM_PORTS * PORT_COUNTERS;

  // counters of every port, in the order of the port register table
  localparam integer COUNTER_INDEX_W = $clog2(NUM_COUNTERS);

  wire [31:0] counter_table[0:NUM_COUNTERS-1];

  genvar counter;
  generate
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin : g_counter
      assign counter_table[counter] = cnt_port[counter*32+:32];
    end
  endgenerate

  // the index is only used when it names a counter
  wire [31:0] counter_data = counter_table[counter_index[COUNTER_INDEX_W-1:0]];

  // port registers other than counters
  reg  [31:0] port_data;
  reg         port_error;

  always @(*) begin
    port_data  = 32'd0;
    port_error = 1'b0;
    case (port_offset)
      PADDR_AN_CMD: port_data = 32'd0;
      PADDR_PORT_STATUS: begin
        port_data[3:0]  = sts_port_state[port*4+:4];
        port_data[4]    = sts_link_up[port];
        port_data[5]    = sts_sync[port];
        port_data[6]    = sts_an_complete[port];
        port_data[7]    = sts_delay_valid[port];
        port_data[12:8] = sts_bitslide[port*5+:5];
      end
      PADDR_AN_PARTNER: port_data[15:0] = sts_an_partner[port*16+:16];
      PADDR_PARENT_ID_LO: port_data = sts_parent_port_id[port*80+16+:32];
      PADDR_PARENT_ID_HI: port_data = sts_parent_port_id[port*80+48+:32];
      PADDR_PARENT_PORT: port_data[15:0] = sts_parent_port_id[port*80+:16];
      PADDR_OFFSET_LO: port_data = sts_offset[port*64+:32];
      PADDR_OFFSET_HI: port_data = sts_offset[port*64+32+:32];
      PADDR_DELAY_LO: port_data = sts_delay[port*64+:32];
      PADDR_DELAY_HI: port_data = sts_delay[port*64+32+:32];
      PADDR_ESMC_STATUS: begin
        port_data[ESMC_STATUS_RX_QL+:`SQ_QL_W] = sts_esmc_rx_ql[port*`SQ_QL_W+:`SQ_QL_W];
        port_data[ESMC_STATUS_RX_VALID] = sts_esmc_rx_valid[port];
        port_data[ESMC_STATUS_ELIGIBLE] = sts_esmc_eligible[port];
        port_data[ESMC_STATUS_RX_EXT_VALID] = sts_esmc_rx_ext_valid[port];
        port_data[ESMC_STATUS_TX_QL+:`SQ_QL_W] = sts_esmc_tx_ql[port*`SQ_QL_W+:`SQ_QL_W];
      end
      PADDR_ESMC_RX_EXT:
      port_data = {
        sts_esmc_rx_eec[port*8+:8],
        sts_esmc_rx_eeec[port*8+:8],
        sts_esmc_rx_flags[port*8+:8],
        sts_esmc_rx_essm[port*`SQ_ESSM_W+:`SQ_ESSM_W]
      };
      PADDR_ESMC_RX_ID_LO: port_data = sts_esmc_rx_identity[port*`SQ_CLOCK_ID_W+:32];
      PADDR_ESMC_RX_ID_HI: port_data = sts_esmc_rx_identity[port*`SQ_CLOCK_ID_W+32+:32];
      default: port_error = 1'b1;
    endcase
  end

  // transparent clock words, eight per direction
  wire [31:0] tc_table[0:15];

  genvar direction;
  genvar word;
  generate
    for (direction = 0; direction < 2; direction = direction + 1) begin : g_tc_direction
      for (word = 0; word < 8; word = word + 1) begin : g_tc_word
        if (NUM_PORTS != 2) begin : g_none
          assign tc_table[direction*8+word] = 32'd0;
        end else if (word < TC_COUNTERS) begin : g_counter
          assign tc_table[direction*8+word] = tc_counters[(direction*TC_COUNTERS+word)*32+:32];
        end else begin : g_residence
          assign tc_table[direction*8+word] =
              tc_residence[direction*64+(word-TC_WORD_RESIDENCE_LO)*32+:32];
        end
      end
    end
  endgenerate

  wire                        tc_hit = (addr >= ADDR_TC_FIRST) && (addr < ADDR_TC_END);
  wire [                 3:0] tc_word = addr[5:2] - ADDR_TC_FIRST[5:2];
  wire [                31:0] tc_data = tc_table[tc_word];

  // The event log and the stamp FIFO sit in RAM without reset, so their
  // heads read as zero while they hold nothing.
  wire [        `SQ_TS_W-1:0] ext_shown = ext_valid ? ext_ts : {`SQ_TS_W{1'b0}};
  /* verilator lint_off UNUSEDSIGNAL */
  // reserved record bits
  wire [`SQ_EVT_RECORD_W-1:0] evt_shown = evt_empty ? {`SQ_EVT_RECORD_W{1'b0}} : evt_head;
  /* verilator lint_on UNUSEDSIGNAL */

  // global registers other than slots
  reg  [       `SQ_SEC_W-1:0] snapshot_sec_reg;
  reg  [                15:0] snapshot_frac_reg;
  reg  [     `SQ_EPOCH_W-1:0] snapshot_epoch_reg;
  reg  [                31:0] global_data;
  reg                         global_error;

  always @(*) begin
    global_data  = 32'd0;
    global_error = 1'b0;
    case (addr)
      ADDR_ID: global_data = BLOCK_ID;
      ADDR_BUILD: begin
        global_data[3:0]  = NUM_PORTS[3:0];
        global_data[11:8] = DMTD_LOG2N[3:0];
      end
      ADDR_CTRL: global_data = 32'd0;
      ADDR_STATUS: begin
        global_data[0]   = sts_time_valid;
        global_data[3:1] = sts_stage;
        global_data[4]   = sts_helper_lock;
        global_data[5]   = sts_main_lock;
        global_data[6]   = sts_time_lock;
        global_data[7]   = sts_freq_mem_valid;
        global_data[8]   = sts_recovery_valid;
        global_data[9]   = sts_recovery_port;
        global_data[10]  = sts_on_grid;
        global_data[11]  = commit_pending;
        global_data[12]  = sts_main_engaged;
      end
      ADDR_IRQ_STATUS: global_data[IRQ_BITS-1:0] = sts_irq_status;
      ADDR_IRQ_MASK: global_data[IRQ_BITS-1:0] = irq_mask;
      ADDR_TOD_NS: global_data[29:0] = tod[45:16];
      ADDR_TOD_SEC_LO: global_data = snapshot_sec_reg[31:0];
      ADDR_TOD_SEC_HI: global_data = {12'd0, snapshot_epoch_reg, snapshot_sec_reg[47:32]};
      ADDR_TOD_FRAC: global_data[15:0] = snapshot_frac_reg;
      ADDR_TOD_SET_NS: global_data[29:0] = set_ns;
      ADDR_TOD_SET_SEC_LO: global_data = set_sec[31:0];
      ADDR_TOD_SET_SEC_HI: global_data[15:0] = set_sec[47:32];
      ADDR_TOD_STEP_LO: global_data = step_ns[31:0];
      ADDR_TOD_STEP_HI: global_data = step_ns[63:32];
      ADDR_TOD_CMD: global_data = 32'd0;
      ADDR_EXT_STATUS: global_data[1:0] = {ext_overflow, ext_valid};
      ADDR_EXT_TS_NS: global_data[29:0] = ext_shown[45:16];
      ADDR_EXT_TS_SEC_LO: global_data = ext_shown[77:46];
      ADDR_EXT_TS_SEC_HI: global_data[15:0] = ext_shown[93:78];
      ADDR_EXT_TS_FRAC: global_data[15:0] = ext_shown[15:0];
      ADDR_EVT_STATUS: begin
        global_data[5:0] = evt_level;
        global_data[8]   = evt_empty;
        global_data[9]   = evt_overflow;
      end
      ADDR_EVT_DATA: global_data = evt_shown[31:0];
      ADDR_EVT_NS: global_data = evt_shown[63:32];
      ADDR_EVT_SEC_LO: global_data = evt_shown[95:64];
      ADDR_EVT_CODE:
      global_data = {evt_shown[127:120], evt_shown[119:116], 4'd0, evt_shown[111:96]};
      ADDR_CNT_EVT_COALESCED: global_data = cnt_evt_coalesced;
      ADDR_CNT_EVT_DROP: global_data = cnt_evt_drop;
      ADDR_CNT_HOST_TX_DROP_PORT: global_data = cnt_host_tx_drop_port;
      ADDR_ESMC_STATUS: global_data[`SQ_QL_W-1:0] = sts_block_ql;
      ADDR_CNT_EPOCH_DISCARD: global_data = cnt_epoch_discard;
      ADDR_CNT_OUTLIER: global_data = cnt_outlier;
      ADDR_CNT_ORDER_ERR: global_data = cnt_order_error;
      ADDR_CNT_DELAY_QUEUE_DROP: global_data = cnt_delay_queue_drop;
      ADDR_SERVO_DAC: global_data = {sts_helper_dac, sts_main_dac};
      ADDR_SETPOINT: global_data = sts_setpoint;
      ADDR_FREQ_MEM: global_data[15:0] = sts_freq_mem;
      ADDR_MAIN_ERR: global_data = sts_main_err;
      ADDR_HELPER_ERR: global_data = sts_helper_err;
      default: global_error = 1'b1;
    endcase
  end

  // source of the access
  reg [31:0] read_data;
  reg        read_error;

  always @(*) begin
    read_data  = 32'd0;
    read_error = 1'b0;
    if (slot_hit) begin
      read_data = slot_data;
    end else if (counter_hit) begin
      read_data = counter_data;
    end else if (in_port_block) begin
      read_data  = port_exists ? port_data : 32'd0;
      read_error = !port_exists || port_error;
    end else if (tc_hit) begin
      read_data = tc_data;
    end else begin
      read_data  = global_data;
      read_error = global_error;
    end
  end

  // registered in the setup phase
  reg [31:0] prdata_reg;
  reg        pslverr_reg;

  always @(posedge clk) begin
    if (rst) begin
      prdata_reg         <= 32'd0;
      pslverr_reg        <= 1'b0;
      snapshot_sec_reg   <= 48'd0;
      snapshot_frac_reg  <= 16'd0;
      snapshot_epoch_reg <= 4'd0;
    end else if (setup_phase) begin
      prdata_reg  <= read ? read_data : 32'd0;
      pslverr_reg <= read_error;
      if (read && !in_port_block && (addr == ADDR_TOD_NS)) begin
        snapshot_sec_reg   <= tod[93:46];
        snapshot_frac_reg  <= tod[15:0];
        snapshot_epoch_reg <= tod_epoch;
      end
    end
  end

  assign prdata  = prdata_reg;
  assign pslverr = pslverr_reg;

endmodule
