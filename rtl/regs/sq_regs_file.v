// Shadowed configuration: every slot has a shadow copy that APB writes and
// reads, and an active copy that drives the block. The whole shadow set is
// copied into the active set at the first PPS tick after a commit request,
// so a change spread over several registers takes effect in one cycle.
`include "sq_widths.vh"

module sq_regs_file #(
    parameter integer NUM_PORTS = 1,
    parameter integer NUM_SLOTS = 73,
    parameter integer PPS_PERIOD_NS = 1000000000,
    parameter integer SYNC_INTERVAL_RESET = 62500000,
    parameter integer LOG_SYNC_INTERVAL_RESET = 0,
    parameter integer ANNOUNCE_INTERVAL_RESET = 125000000,
    parameter integer LOG_ANNOUNCE_INTERVAL_RESET = 1,
    parameter integer ANNOUNCE_TIMEOUT_RESET = 3,
    parameter [31:0] HELPER_KP_RESET = 32'd0,
    parameter [31:0] HELPER_KI_RESET = 32'd0,
    parameter [31:0] MAIN_KP_RESET = 32'd0,
    parameter [31:0] MAIN_KI_RESET = 32'd0,
    parameter [31:0] TIME_KP_RESET = 32'd0,
    parameter [31:0] TIME_KI_RESET = 32'd0,
    parameter [31:0] SLEW_LIMIT_RESET = 32'd0,
    parameter [31:0] DEGLITCH_THR_RESET = 32'd0,
    parameter [31:0] HELPER_TIMEOUT_RESET = 32'd0,
    parameter [31:0] MAIN_TIMEOUT_RESET = 32'd0,
    parameter [31:0] TIME_TIMEOUT_RESET = 32'd0
) (
    input wire clk,
    input wire rst,

    input  wire                      write,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the bits that can name a slot are decoded
    input  wire [`SQ_REG_SLOT_W-1:0] write_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              31:0] write_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the bits that can name a slot are decoded
    input  wire [`SQ_REG_SLOT_W-1:0] read_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              31:0] read_data,

    input  wire commit_request,
    input  wire pps_tick,
    output wire commit_pending,
    output wire commit,

    output wire [NUM_SLOTS*32-1:0] active
);

  `include "sq_regs_map.vh"

  // writable bits of a slot
  function [31:0] slot_mask;
    input integer slot;
    begin
      if (slot >= GLOBAL_SLOTS) begin
        case ((slot - GLOBAL_SLOTS) % PORT_SLOTS)
          PSLOT_PORT_CTRL: slot_mask = 32'h0000_007D;
          PSLOT_AN_ABILITY: slot_mask = 32'h0000_FFFF;
          PSLOT_MAC_HI: slot_mask = 32'h0000_FFFF;
          PSLOT_IP6_SCOPE: slot_mask = 32'h0000_000F;
          PSLOT_ESMC_CTRL: slot_mask = 32'h0000_000F;
          default: slot_mask = 32'hFFFF_FFFF;
        endcase
      end else begin
        case (slot)
          SLOT_PPS_CTRL: slot_mask = 32'h0000_0001;
          SLOT_HELPER_LOCK_COUNT: slot_mask = 32'h0000_FFFF;
          SLOT_MAIN_LOCK_COUNT: slot_mask = 32'h0000_FFFF;
          SLOT_TIME_LOCK_COUNT: slot_mask = 32'h0000_FFFF;
          SLOT_DEGLITCH_THR: slot_mask = 32'h0000_FFFF;
          SLOT_DS_VARIANCE: slot_mask = 32'h00FF_FFFF;
          SLOT_TIME_PROPS: slot_mask = 32'h00FF_FFFF;
          SLOT_LOG_INTERVALS: slot_mask = 32'h000F_FFFF;
          SLOT_MAX_FRAME_LEN: slot_mask = 32'h0000_FFFF;
          SLOT_ESMC_QL: slot_mask = 32'h0000_FFFF;
          // Transparent mode exists only between two ports, so the one-port
          // build keeps no flop for it and the field reads 0.
          SLOT_TC_CTRL: slot_mask = (NUM_PORTS == 2) ? 32'h0000_0001 : 32'd0;
          SLOT_TC_MAX_RESIDENCE: slot_mask = 32'h3FFF_FFFF;
          default: slot_mask = 32'hFFFF_FFFF;
        endcase
      end
    end
  endfunction

  // reset value of a slot
  function [31:0] slot_reset;
    input integer slot;
    begin
      if (slot >= GLOBAL_SLOTS) begin
        case ((slot - GLOBAL_SLOTS) % PORT_SLOTS)
          PSLOT_PORT_CTRL: slot_reset = 32'h0000_0011;
          PSLOT_AN_ABILITY: slot_reset = 32'h0000_0020;
          PSLOT_MAC_LO: slot_reset = 32'h0000_0001 + (slot - GLOBAL_SLOTS) / PORT_SLOTS;
          PSLOT_MAC_HI: slot_reset = 32'h0000_0200;
          PSLOT_IP_ADDR: slot_reset = 32'hC0A8_0001 + (slot - GLOBAL_SLOTS) / PORT_SLOTS;
          PSLOT_IP6_ADDR_0: slot_reset = 32'hFE80_0000;
          PSLOT_IP6_ADDR_3: slot_reset = 32'h0000_0001 + (slot - GLOBAL_SLOTS) / PORT_SLOTS;
          PSLOT_IP6_SCOPE: slot_reset = 32'h0000_000E;
          default: slot_reset = 32'd0;
        endcase
      end else begin
        case (slot)
          SLOT_PPS_CTRL: slot_reset = 32'd1;
          SLOT_PPS_WIDTH: slot_reset = PPS_PERIOD_NS / 32;
          SLOT_HELPER_KP: slot_reset = HELPER_KP_RESET;
          SLOT_HELPER_KI: slot_reset = HELPER_KI_RESET;
          SLOT_MAIN_KP: slot_reset = MAIN_KP_RESET;
          SLOT_MAIN_KI: slot_reset = MAIN_KI_RESET;
          SLOT_TIME_KP: slot_reset = TIME_KP_RESET;
          SLOT_TIME_KI: slot_reset = TIME_KI_RESET;
          SLOT_MAIN_DAC_RANGE: slot_reset = 32'hFFFF_0000;
          SLOT_HELPER_DAC_RANGE: slot_reset = 32'hFFFF_0000;
          SLOT_STEP_THRESHOLD: slot_reset = 32'd64;
          SLOT_SLEW_LIMIT: slot_reset = SLEW_LIMIT_RESET;
          SLOT_HELPER_TIMEOUT: slot_reset = HELPER_TIMEOUT_RESET;
          SLOT_MAIN_TIMEOUT: slot_reset = MAIN_TIMEOUT_RESET;
          SLOT_TIME_TIMEOUT: slot_reset = TIME_TIMEOUT_RESET;
          SLOT_HELPER_LOCK_THR: slot_reset = 32'h0004_0000;
          SLOT_HELPER_LOCK_COUNT: slot_reset = 32'd16;
          SLOT_MAIN_LOCK_THR: slot_reset = 32'h0000_4000;
          SLOT_MAIN_LOCK_COUNT: slot_reset = 32'd16;
          SLOT_TIME_LOCK_THR: slot_reset = 32'h0001_0000;
          SLOT_TIME_LOCK_COUNT: slot_reset = 32'd4;
          SLOT_PHASE_JUMP_THR: slot_reset = 32'h0004_0000;
          SLOT_DEGLITCH_THR: slot_reset = DEGLITCH_THR_RESET;
          SLOT_RT_LIMIT: slot_reset = 32'd1000000;
          SLOT_RT_OUTLIER_THR: slot_reset = 32'h0064_0000;
          SLOT_OFF_OUTLIER_THR: slot_reset = 32'h0064_0000;
          SLOT_CLOCK_ID_LO: slot_reset = 32'hFE00_0001;
          SLOT_CLOCK_ID_HI: slot_reset = 32'h0200_00FF;
          SLOT_DS_PRIORITY: slot_reset = 32'hFEF8_8080;
          SLOT_DS_VARIANCE: slot_reset = 32'h0000_FFFF;
          SLOT_TIME_PROPS: slot_reset = 32'h00A0_0025;
          SLOT_SYNC_INTERVAL: slot_reset = SYNC_INTERVAL_RESET;
          SLOT_ANNOUNCE_INTERVAL: slot_reset = ANNOUNCE_INTERVAL_RESET;
          SLOT_LOG_INTERVALS:
          slot_reset = {
            12'd0,
            ANNOUNCE_TIMEOUT_RESET[3:0],
            LOG_ANNOUNCE_INTERVAL_RESET[7:0],
            LOG_SYNC_INTERVAL_RESET[7:0]
          };
          SLOT_DELAY_REQ_DELAY: slot_reset = 32'd1024;
          SLOT_MAX_FRAME_LEN: slot_reset = 32'd1522;
          SLOT_ESMC_TIMERS: slot_reset = 32'h0000_0501;
          SLOT_ESMC_QL: slot_reset = 32'h0000_BBBB;
          SLOT_TC_MAX_RESIDENCE: slot_reset = 32'd1000000;
          default: slot_reset = 32'd0;
        endcase
      end
    end
  endfunction

  localparam integer INDEX_W = $clog2(NUM_SLOTS);

  reg         commit_pending_reg;
  reg         commit_reg;
  reg  [31:0] shadow_reg         [0:NUM_SLOTS-1];
  reg  [31:0] active_reg         [0:NUM_SLOTS-1];

  // per-slot constants
  wire [31:0] mask_table         [0:NUM_SLOTS-1];
  wire [31:0] reset_table        [0:NUM_SLOTS-1];
  wire [31:0] shadow_table       [0:NUM_SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
      assign mask_table[slot] = slot_mask(slot);
      assign reset_table[slot] = slot_reset(slot);

      // Bits outside the mask are cut off here, so their flops drive nothing
      // and synthesis drops them.
      assign shadow_table[slot] = shadow_reg[slot] & mask_table[slot];
      assign active[slot*32+:32] = active_reg[slot] & mask_table[slot];
    end
  endgenerate

  // shadow writes and the commit copy
  integer index;

  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < NUM_SLOTS; index = index + 1) begin
        shadow_reg[index] <= reset_table[index];
        active_reg[index] <= reset_table[index];
      end
    end else begin
      if (write) begin
        shadow_reg[write_slot[INDEX_W-1:0]] <= write_data;
      end

      // the copy takes the shadow values from before this cycle's write
      if (commit_pending_reg && pps_tick) begin
        for (index = 0; index < NUM_SLOTS; index = index + 1) begin
          active_reg[index] <= shadow_reg[index];
        end
      end
    end
  end

  // commit
  always @(posedge clk) begin
    if (rst) begin
      commit_pending_reg <= 1'b0;
      commit_reg <= 1'b0;
    end else begin
      commit_reg <= 1'b0;
      // a commit written in the tick cycle waits for the next tick
      if (commit_pending_reg && pps_tick) begin
        commit_pending_reg <= commit_request;
        commit_reg <= 1'b1;
      end else if (commit_request) begin
        commit_pending_reg <= 1'b1;
      end
    end
  end

  // the read slot is only used when it names a slot
  assign read_data = shadow_table[read_slot[INDEX_W-1:0]];
  assign commit_pending = commit_pending_reg;
  assign commit = commit_reg;

endmodule
