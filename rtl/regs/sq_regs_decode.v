// Address decode of the register block: shadowed slot, port and counter
`include "sq_widths.vh"

module sq_regs_decode #(
    parameter integer NUM_PORTS = 1,
    parameter integer PORT_COUNTERS = 30
) (
    input wire [11:0] addr,

    output wire                                                 in_port_block,
    output wire                                                 port_exists,
    output wire [((NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1)-1:0] port,
    output wire [                                          7:0] port_offset,
    output wire                                                 slot_hit,
    output wire [                           `SQ_REG_SLOT_W-1:0] slot,
    output wire                                                 counter_hit,
    output wire [                        `SQ_REG_COUNTER_W-1:0] counter_index
);

  `include "sq_regs_map.vh"

  // slot of a global address
  function integer global_slot;
    input [11:0] address;
    begin
      case (address)
        12'h068: global_slot = SLOT_TRIM;
        12'h06C: global_slot = SLOT_PPS_CTRL;
        12'h070: global_slot = SLOT_PPS_WIDTH;
        12'h100: global_slot = SLOT_HELPER_KP;
        12'h104: global_slot = SLOT_HELPER_KI;
        12'h108: global_slot = SLOT_MAIN_KP;
        12'h10C: global_slot = SLOT_MAIN_KI;
        12'h110: global_slot = SLOT_TIME_KP;
        12'h114: global_slot = SLOT_TIME_KI;
        12'h118: global_slot = SLOT_MAIN_DAC_RANGE;
        12'h11C: global_slot = SLOT_HELPER_DAC_RANGE;
        12'h120: global_slot = SLOT_STEP_THRESHOLD;
        12'h124: global_slot = SLOT_SLEW_LIMIT;
        12'h180: global_slot = SLOT_HELPER_TIMEOUT;
        12'h184: global_slot = SLOT_MAIN_TIMEOUT;
        12'h188: global_slot = SLOT_TIME_TIMEOUT;
        12'h18C: global_slot = SLOT_HELPER_LOCK_THR;
        12'h190: global_slot = SLOT_HELPER_LOCK_COUNT;
        12'h194: global_slot = SLOT_MAIN_LOCK_THR;
        12'h198: global_slot = SLOT_MAIN_LOCK_COUNT;
        12'h19C: global_slot = SLOT_TIME_LOCK_THR;
        12'h1A0: global_slot = SLOT_TIME_LOCK_COUNT;
        12'h1A4: global_slot = SLOT_PHASE_JUMP_THR;
        12'h1A8: global_slot = SLOT_DEGLITCH_THR;
        12'h200: global_slot = SLOT_RT_LIMIT;
        12'h204: global_slot = SLOT_RT_OUTLIER_THR;
        12'h208: global_slot = SLOT_OFF_OUTLIER_THR;
        12'h280: global_slot = SLOT_CLOCK_ID_LO;
        12'h284: global_slot = SLOT_CLOCK_ID_HI;
        12'h288: global_slot = SLOT_DS_PRIORITY;
        12'h28C: global_slot = SLOT_DS_VARIANCE;
        12'h290: global_slot = SLOT_TIME_PROPS;
        12'h294: global_slot = SLOT_SYNC_INTERVAL;
        12'h298: global_slot = SLOT_ANNOUNCE_INTERVAL;
        12'h29C: global_slot = SLOT_LOG_INTERVALS;
        12'h2A0: global_slot = SLOT_DELAY_REQ_DELAY;
        12'h2A4: global_slot = SLOT_MAX_FRAME_LEN;
        12'h2A8: global_slot = SLOT_ESMC_TIMERS;
        12'h2AC: global_slot = SLOT_ESMC_QL;
        12'h300: global_slot = SLOT_TC_CTRL;
        12'h304: global_slot = SLOT_TC_MAX_RESIDENCE;
        default: global_slot = NO_SLOT;
      endcase
    end
  endfunction

  // slot of a port address, counted within the port
  function integer port_slot;
    input [7:0] offset;
    begin
      case (offset)
        8'h00:   port_slot = PSLOT_PORT_CTRL;
        8'h04:   port_slot = PSLOT_AN_ABILITY;
        8'h08:   port_slot = PSLOT_MAC_LO;
        8'h0C:   port_slot = PSLOT_MAC_HI;
        8'h10:   port_slot = PSLOT_IP_ADDR;
        8'h14:   port_slot = PSLOT_TX_DELAY_LOCAL;
        8'h18:   port_slot = PSLOT_RX_DELAY_LOCAL;
        8'h1C:   port_slot = PSLOT_TX_DELAY_PEER;
        8'h20:   port_slot = PSLOT_RX_DELAY_PEER;
        8'h24:   port_slot = PSLOT_ASYMMETRY;
        8'h2C:   port_slot = PSLOT_IP6_ADDR_0;
        8'h30:   port_slot = PSLOT_IP6_ADDR_1;
        8'h34:   port_slot = PSLOT_IP6_ADDR_2;
        8'h38:   port_slot = PSLOT_IP6_ADDR_3;
        8'h3C:   port_slot = PSLOT_IP6_SCOPE;
        8'h64:   port_slot = PSLOT_ESMC_CTRL;
        default: port_slot = NO_SLOT;
      endcase
    end
  endfunction

  localparam [PORT_W-1:0] LAST_PORT = NUM_PORTS[PORT_W-1:0] - 1'b1;
  localparam [COUNTER_W-1:0] COUNTER_STRIDE = PORT_COUNTERS[COUNTER_W-1:0];

  wire [31:0] slot_in_port = port_slot(addr[7:0]);
  wire [31:0] slot_global = global_slot(addr);
  wire [PORT_W-1:0] port_index;
  wire [31:0] port_number = {{(32 - PORT_W) {1'b0}}, port_index};
  wire [31:0] slot_full;

  // ports
  assign in_port_block = addr >= PORT_BASE;
  assign port_index = addr[10:8] - PORT_BASE[10:8];
  assign port = port_index[((NUM_PORTS>1)?$clog2(NUM_PORTS) : 1)-1:0];
  assign port_offset = addr[7:0];
  assign port_exists = in_port_block && !addr[11] && (port_index <= LAST_PORT);

  // shadowed slots
  assign slot_full = !in_port_block ? slot_global :
      (port_exists && (slot_in_port != NO_SLOT)) ?
        GLOBAL_SLOTS + port_number * PORT_SLOTS + slot_in_port : NO_SLOT;
  assign slot_hit = slot_full != NO_SLOT;
  assign slot = slot_full[SLOT_W-1:0];

  // counters
  assign counter_hit = port_exists && (port_offset >= PADDR_COUNTERS) &&
      (port_offset < PADDR_COUNTERS_END);
  assign counter_index = port_index * COUNTER_STRIDE + {2'd0, port_offset[6:2]};

endmodule
