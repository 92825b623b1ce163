// Port and master selection: the 1588 port state machines, one foreign-master
// table per port, and the state decision of IEEE 1588-2019, 9.3.3, on the
// results of a comparison run. The run holds the tables still and the
// decision is applied in its last cycle. Master loss (announce or sync
// receipt timeout, link down) and the other timed transitions act between
// runs. In transparent mode every port decides as a slave-only port and our
// own dataset never wins, so we follow the best master on the wire.
`include "sq_widths.vh"

module sq_port_sel #(
    parameter integer NUM_PORTS = 1,
    parameter [15:0] GM_FLAGS = 16'h000C
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire [              NUM_PORTS-1:0] cfg_port_enable,
    input  wire [              NUM_PORTS-1:0] cfg_slave_only,
    input  wire [              NUM_PORTS-1:0] cfg_master_only,
    input  wire                               cfg_transparent,
    input  wire [         `SQ_CLOCK_ID_W-1:0] cfg_clock_identity,
    input  wire [                        7:0] cfg_priority1,
    input  wire [                        7:0] cfg_priority2,
    input  wire [                        7:0] cfg_clock_class,
    input  wire [                        7:0] cfg_clock_accuracy,
    input  wire [                       15:0] cfg_variance,
    input  wire [                       15:0] cfg_utc_offset,
    input  wire [                        7:0] cfg_time_source,
    input  wire [                       31:0] cfg_announce_interval,
    input  wire [                        3:0] cfg_announce_timeout,
    input  wire [                       31:0] cfg_sync_interval,
    input  wire [              NUM_PORTS-1:0] link_up,
    input  wire [              NUM_PORTS-1:0] eligible,
    input  wire [              NUM_PORTS-1:0] ann_valid,
    input  wire [          NUM_PORTS*248-1:0] ann_record,
    input  wire [              NUM_PORTS-1:0] sync_seen_valid,
    input  wire [NUM_PORTS*`SQ_PORT_ID_W-1:0] sync_seen_src,
    input  wire [              NUM_PORTS-1:0] sync_pair_valid,
    input  wire [NUM_PORTS*`SQ_PORT_ID_W-1:0] sync_pair_src,
    input  wire                               locked,
    output wire [            NUM_PORTS*4-1:0] port_state,
    output wire [NUM_PORTS*`SQ_PORT_ID_W-1:0] parent_port_id,
    output wire                               recovery_valid,
    output wire                               recovery_port,
    output wire [                        7:0] ds_priority1,
    output wire [                        7:0] ds_clock_class,
    output wire [                        7:0] ds_clock_accuracy,
    output wire [                       15:0] ds_variance,
    output wire [                        7:0] ds_priority2,
    output wire [         `SQ_CLOCK_ID_W-1:0] ds_gm_identity,
    output wire [                       15:0] ds_steps_removed,
    output wire [                       15:0] ds_utc_offset,
    output wire [                        7:0] ds_time_source,
    output wire [                       15:0] ds_flags,
    output wire [              NUM_PORTS-1:0] clear_port,
    output wire [              NUM_PORTS-1:0] evt_master_loss,
    output wire [           NUM_PORTS*32-1:0] evt_master_loss_data,
    output wire [              NUM_PORTS-1:0] evt_master_change,
    output wire [           NUM_PORTS*32-1:0] evt_master_change_data,
    output wire                               evt_utc_offset_change,
    output wire [                       31:0] evt_utc_offset_change_data
);

  `include "sq_defs.vh"

  localparam integer ANN_W = SQ_ANN_W;
  localparam integer PRIORITY_LSB = 136;
  localparam integer STEPS_LSB = 120;
  localparam integer SENDER_LSB = 40;
  localparam integer UTC_LSB = 24;
  localparam integer SOURCE_LSB = 16;
  localparam [7:0] CLASS_MASTER_ONLY_MAX = 8'd127;

  localparam [31:0] LOSS_ANNOUNCE_TIMEOUT = 32'd1;
  localparam [31:0] LOSS_SYNC_TIMEOUT = 32'd2;
  localparam [31:0] LOSS_LINK_DOWN = 32'd3;
  localparam [31:0] LOSS_DISABLED = 32'd4;

  // default dataset
  wire [111:0] d0_live = {
    cfg_priority1,
    cfg_clock_class,
    cfg_clock_accuracy,
    cfg_variance,
    cfg_priority2,
    cfg_clock_identity
  };
  wire [7:0] d0_clock_class;
  wire transparent_run;
  wire d0_class_low = !transparent_run && (d0_clock_class <= CLASS_MASTER_ONLY_MAX);

  wire [NUM_PORTS-1:0] table_changed;
  wire [NUM_PORTS-1:0] state_changed;
  wire [NUM_PORTS-1:0] listen_expired_rise;
  reg [NUM_PORTS-1:0] eligible_last_reg;

  // per-port tables
  wire [NUM_PORTS*4-1:0] entry_valid;
  wire [NUM_PORTS*4-1:0] entry_usable;
  wire [NUM_PORTS-1:0] table_flush;
  wire [NUM_PORTS*4*ANN_W-1:0] entry_record;
  wire [NUM_PORTS*2-1:0] exclude_index;
  wire [NUM_PORTS-1:0] exclude_valid;
  wire busy;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_table
      sq_port_sel_table #(
          .ANN_W(ANN_W)
      ) u_table (
          .clk                  (clk),
          .rst                  (rst),
          .hold                 (busy),
          .flush                (table_flush[port]),
          .accept               (!table_flush[port]),
          .cfg_clock_identity   (cfg_clock_identity),
          .cfg_announce_interval(cfg_announce_interval),
          .cfg_announce_timeout (cfg_announce_timeout),
          .ann_valid            (ann_valid[port]),
          .ann_record           (ann_record[port*ANN_W+:ANN_W]),
          .sync_seen_valid      (sync_seen_valid[port]),
          .sync_seen_src        (sync_seen_src[port*SQ_PORT_ID_W+:SQ_PORT_ID_W]),
          .sync_pair_valid      (sync_pair_valid[port]),
          .sync_pair_src        (sync_pair_src[port*SQ_PORT_ID_W+:SQ_PORT_ID_W]),
          .exclude_valid        (exclude_valid[port]),
          .exclude_index        (exclude_index[port*2+:2]),
          .entry_valid          (entry_valid[port*4+:4]),
          .entry_usable         (entry_usable[port*4+:4]),
          .entry_record         (entry_record[port*4*ANN_W+:4*ANN_W]),
          .changed              (table_changed[port])
      );
    end
  endgenerate

  // comparison run
  wire apply;
  wire [NUM_PORTS*2-1:0] erbest_index;
  wire [NUM_PORTS-1:0] d0_wins_erbest;
  wire ebest_port;
  wire ebest_topology;
  wire run_change = (table_changed != 0) || (state_changed != 0) || (listen_expired_rise != 0) ||
      (eligible != eligible_last_reg);

  // A run never starts in the cycle a port changes state, because a table
  // flush follows that change by one cycle and would land inside the run.
  wire run_blocked = state_changed != 0;

  sq_port_sel_run #(
      .NUM_PORTS(NUM_PORTS),
      .ANN_W    (ANN_W)
  ) u_run (
      .clk                  (clk),
      .rst                  (rst),
      .d0_live              (d0_live),
      .transparent          (cfg_transparent),
      .cfg_announce_interval(cfg_announce_interval),
      .change               (run_change),
      .start_blocked        (run_blocked),
      .entry_usable         (entry_usable),
      .entry_record         (entry_record),
      .busy                 (busy),
      .apply                (apply),
      .d0_clock_class       (d0_clock_class),
      .transparent_run      (transparent_run),
      .erbest_index         (erbest_index),
      .d0_wins_erbest       (d0_wins_erbest),
      .ebest_port           (ebest_port),
      .ebest_topology       (ebest_topology)
  );

  // Erbest and Ebest records
  wire [NUM_PORTS*ANN_W-1:0] erbest_record;
  wire [          ANN_W-1:0] ebest_record;
  wire                       d0_wins_ebest;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_erbest
      wire [4*ANN_W-1:0] records = entry_record[port*4*ANN_W+:4*ANN_W];
      assign erbest_record[port*ANN_W+:ANN_W] = records[erbest_index[port*2+:2]*ANN_W+:ANN_W];
    end
  endgenerate

  // Eligibility is taken when a run starts, like the default dataset. Ebest
  // is the best Erbest of the eligible ports. Each port decides on the best
  // of the eligible ports and itself, so an ineligible port decides as if it
  // were eligible and takes PASSIVE where it would track.
  reg  [NUM_PORTS-1:0] eligible_run_reg;
  reg  [NUM_PORTS-1:0] link_held_reg;
  wire [NUM_PORTS-1:0] ebest_allowed;
  wire                 ebest_any;
  wire [NUM_PORTS-1:0] port_ebest;

  always @(posedge clk) begin
    if (rst) begin
      eligible_run_reg  <= {NUM_PORTS{1'b1}};
      eligible_last_reg <= {NUM_PORTS{1'b1}};
      link_held_reg     <= {NUM_PORTS{1'b0}};
    end else begin
      eligible_last_reg <= eligible;
      if (!busy) begin
        eligible_run_reg <= eligible;
        link_held_reg    <= link_up & cfg_port_enable;
      end else begin
        link_held_reg <= link_held_reg & link_up & cfg_port_enable;
      end
    end
  end

  // A port that loses its link or is disabled at any time in a run offers
  // no Ebest to that run, so the other port can take over in the same run
  // instead of one run later.
  assign ebest_allowed = eligible_run_reg & link_held_reg & link_up & cfg_port_enable;

  generate
    if (NUM_PORTS > 1) begin : g_ebest_two
      wire eligible_ebest_port = ebest_allowed[1] && (!ebest_allowed[0] || ebest_port);

      assign ebest_any = ebest_allowed != 2'b00;
      assign port_ebest[0] = ebest_allowed[1] && ebest_port;
      assign port_ebest[1] = !ebest_allowed[0] || ebest_port;
      assign ebest_record = eligible_ebest_port ? erbest_record[ANN_W+:ANN_W] : erbest_record[0+:ANN_W];
      assign d0_wins_ebest = eligible_ebest_port ? d0_wins_erbest[1] : d0_wins_erbest[0];
    end else begin : g_ebest_one
      assign ebest_any     = ebest_allowed;
      assign port_ebest    = ebest_port;
      assign ebest_record  = erbest_record;
      assign d0_wins_ebest = d0_wins_erbest;
    end
  endgenerate

  wire                              slave_decided = !d0_class_low && ebest_any && !d0_wins_ebest;
  wire [          SQ_PORT_ID_W-1:0] ebest_sender = ebest_record[SENDER_LSB+:SQ_PORT_ID_W];
  wire [                      15:0] ebest_steps = ebest_record[STEPS_LSB+:16];

  // per-port state machines
  wire [     NUM_PORTS*SQ_PS_W-1:0] state_flat;
  wire [NUM_PORTS*SQ_PORT_ID_W-1:0] parent_flat;
  wire [             NUM_PORTS-1:0] in_recovery;
  wire [             NUM_PORTS-1:0] slave_taken;
  reg  [             NUM_PORTS-1:0] link_up_last_reg;
  reg  [             NUM_PORTS-1:0] in_recovery_last_reg;
  reg  [NUM_PORTS*SQ_PORT_ID_W-1:0] parent_last_reg;
  reg  [                      15:0] steps_removed_reg;
  reg  [                      33:0] sync_limit_reg;

  always @(posedge clk) begin
    if (rst) begin
      sync_limit_reg <= 34'd0;
    end else begin
      sync_limit_reg <= {1'b0, cfg_sync_interval, 1'b0} + {2'b00, cfg_sync_interval[31:1]};
    end
  end

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      // state decision, 9.3.3
      localparam [NUM_PORTS-1:0] OWN_BIT = 1 << port;

      reg  decide_passive;
      reg  decide_slave;
      reg  decide_m3;
      wire own_ebest_port = port_ebest[port];
      wire d0_wins_own_ebest = d0_wins_erbest[own_ebest_port];

      always @(*) begin
        decide_passive = 1'b0;
        decide_slave   = 1'b0;
        decide_m3      = 1'b0;
        // In transparent mode D0 wins only where no master is heard, and a
        // port that hears one but not Ebest takes PASSIVE.
        if (transparent_run) begin
          if (!d0_wins_own_ebest && (own_ebest_port == port)) begin
            decide_slave = 1'b1;
          end else if (!d0_wins_erbest[port]) begin
            decide_passive = 1'b1;
          end
        end else if (cfg_master_only[port] ||
                     (d0_class_low ? d0_wins_erbest[port] : d0_wins_own_ebest)) begin
          // M1, M2 and master-only ports leave every flag low
          decide_m3 = 1'b0;
        end else if (d0_class_low) begin
          decide_passive = 1'b1;
        end else if (own_ebest_port == port) begin
          decide_slave = 1'b1;
        end else if (ebest_topology) begin
          decide_passive = 1'b1;
        end else begin
          decide_m3 = 1'b1;
        end
      end

      // state and timers
      reg [SQ_PS_W-1:0] state_reg;
      reg [SQ_PS_W-1:0] state_next;
      reg [SQ_PORT_ID_W-1:0] parent_reg;
      reg [SQ_PORT_ID_W-1:0] parent_next;
      reg [1:0] parent_index_reg;
      reg [1:0] parent_index_next;
      reg [16:0] qualify_reg;
      reg [16:0] qualify_next;
      reg [31:0] state_cycles_reg;
      reg [16:0] state_intervals_reg;
      reg [33:0] sync_cycles_reg;
      reg sync_expired_reg;
      reg await_unlock_reg;
      reg listen_expired_last_reg;
      reg ineligible_seen_reg;
      reg loss;
      reg [31:0] loss_cause;
      reg exclude;

      wire tracking = (state_reg == SQ_PS_UNCALIBRATED) || (state_reg == SQ_PS_SLAVE);
      wire eligible_now = eligible_run_reg[port] && eligible[port] && !ineligible_seen_reg;
      wire present = link_held_reg[port] && link_up[port] && cfg_port_enable[port];
      wire parent_gone = !entry_valid[port*4+parent_index_reg];
      wire listen_expired = state_intervals_reg >= {13'd0, cfg_announce_timeout};
      wire qualify_expired = state_intervals_reg >= qualify_reg;
      wire sync_from_parent = sync_seen_valid[port] &&
          (sync_seen_src[port*SQ_PORT_ID_W+:SQ_PORT_ID_W] == parent_reg);
      wire operational = (state_reg == SQ_PS_LISTENING) || (state_reg == SQ_PS_PRE_MASTER) ||
          (state_reg == SQ_PS_MASTER) || (state_reg == SQ_PS_PASSIVE) || tracking;

      always @(*) begin
        state_next        = state_reg;
        parent_next       = parent_reg;
        parent_index_next = parent_index_reg;
        qualify_next      = qualify_reg;
        loss              = 1'b0;
        loss_cause        = 32'd0;
        exclude           = 1'b0;

        if (apply) begin
          // A port that is disabled or without link in this cycle, or was at
          // any time in the run, takes no decision and keeps its state. It
          // leaves by the rules between runs in the next cycle, where a
          // tracking port reports its master loss. When another port takes
          // over in this run, a tracking port leaves at once instead,
          // because only one port may track.
          if (tracking && !present && ((slave_taken & ~OWN_BIT) != {NUM_PORTS{1'b0}})) begin
            state_next = cfg_port_enable[port] ? SQ_PS_FAULTY : SQ_PS_DISABLED;
            loss       = 1'b1;
            loss_cause = cfg_port_enable[port] ? LOSS_LINK_DOWN : LOSS_DISABLED;
          end else if (operational && present) begin
            if (decide_slave && eligible_now) begin
              if (!tracking || (parent_reg != ebest_sender)) begin
                state_next        = SQ_PS_UNCALIBRATED;
                parent_next       = ebest_sender;
                parent_index_next = erbest_index[port*2+:2];
              end
            end else if (decide_passive || decide_slave) begin
              state_next = SQ_PS_PASSIVE;
            end else if (cfg_slave_only[port] || transparent_run) begin
              state_next = SQ_PS_LISTENING;
            end else if ((state_reg != SQ_PS_MASTER) && (state_reg != SQ_PS_PRE_MASTER) &&
                         ((state_reg != SQ_PS_LISTENING) || listen_expired)) begin
              state_next   = SQ_PS_PRE_MASTER;
              qualify_next = decide_m3 ? {1'b0, steps_removed_reg} + 17'd1 : 17'd1;
            end
          end
        end else if (!busy) begin
          if (!cfg_port_enable[port]) begin
            state_next = SQ_PS_DISABLED;
            loss       = tracking;
            loss_cause = LOSS_DISABLED;
          end else if (!link_up[port]) begin
            state_next = SQ_PS_FAULTY;
            loss       = tracking;
            loss_cause = LOSS_LINK_DOWN;
          end else if ((state_reg == SQ_PS_DISABLED) || (state_reg == SQ_PS_FAULTY)) begin
            state_next = SQ_PS_INITIALIZING;
          end else if (state_reg == SQ_PS_INITIALIZING) begin
            state_next = SQ_PS_LISTENING;
          end else if (tracking && parent_gone) begin
            state_next = SQ_PS_LISTENING;
            loss       = 1'b1;
            loss_cause = LOSS_ANNOUNCE_TIMEOUT;
          end else if (tracking && sync_expired_reg) begin
            state_next = SQ_PS_LISTENING;
            loss       = 1'b1;
            loss_cause = LOSS_SYNC_TIMEOUT;
            exclude    = 1'b1;
          end else if (tracking && (!eligible[port] || ineligible_seen_reg)) begin
            state_next = SQ_PS_PASSIVE;
          end else if ((state_reg == SQ_PS_UNCALIBRATED) && locked && !await_unlock_reg) begin
            state_next = SQ_PS_SLAVE;
          end else if ((state_reg == SQ_PS_SLAVE) && !locked) begin
            state_next = SQ_PS_UNCALIBRATED;
          end else if ((state_reg == SQ_PS_PRE_MASTER) && qualify_expired && !cfg_transparent) begin
            state_next = SQ_PS_MASTER;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          state_reg               <= SQ_PS_INITIALIZING;
          parent_reg              <= {SQ_PORT_ID_W{1'b0}};
          parent_index_reg        <= 2'd0;
          qualify_reg             <= 17'd1;
          state_cycles_reg        <= 32'd0;
          state_intervals_reg     <= 17'd0;
          sync_cycles_reg         <= 34'd0;
          sync_expired_reg        <= 1'b0;
          await_unlock_reg        <= 1'b0;
          listen_expired_last_reg <= 1'b0;
          ineligible_seen_reg     <= 1'b0;
        end else begin
          state_reg        <= state_next;
          parent_reg       <= parent_next;
          parent_index_reg <= parent_index_next;
          qualify_reg      <= qualify_next;

          // time in state, in cycles and whole announce intervals
          if (state_next != state_reg) begin
            state_cycles_reg    <= 32'd0;
            state_intervals_reg <= 17'd0;
          end else if (state_cycles_reg + 32'd1 >= cfg_announce_interval) begin
            state_cycles_reg <= 32'd0;
            if (state_intervals_reg != 17'h1FFFF) begin
              state_intervals_reg <= state_intervals_reg + 17'd1;
            end
          end else begin
            state_cycles_reg <= state_cycles_reg + 32'd1;
          end
          listen_expired_last_reg <= (state_reg == SQ_PS_LISTENING) && listen_expired;

          // a loss of eligibility while tracking is kept until the port leaves
          ineligible_seen_reg <= tracking && ((state_next == SQ_PS_UNCALIBRATED) ||
              (state_next == SQ_PS_SLAVE)) && (ineligible_seen_reg || !eligible[port]);

          // sync receipt timer of the tracked master
          if (!tracking || (parent_next != parent_reg) || sync_from_parent) begin
            sync_cycles_reg  <= 34'd0;
            sync_expired_reg <= 1'b0;
          end else if (sync_cycles_reg >= sync_limit_reg) begin
            sync_expired_reg <= 1'b1;
          end else begin
            sync_cycles_reg <= sync_cycles_reg + 34'd1;
          end

          // a new master must see the sequencer unlock before SLAVE
          if (state_next == SQ_PS_UNCALIBRATED && (!tracking || parent_next != parent_reg)) begin
            await_unlock_reg <= 1'b1;
          end else if (!locked) begin
            await_unlock_reg <= 1'b0;
          end
        end
      end

      assign state_flat[port*SQ_PS_W+:SQ_PS_W] = state_reg;
      assign parent_flat[port*SQ_PORT_ID_W+:SQ_PORT_ID_W] =
          tracking ? parent_reg : {SQ_PORT_ID_W{1'b0}};
      assign in_recovery[port] = tracking;
      assign slave_taken[port] = apply && operational && present && decide_slave && eligible_now;
      assign state_changed[port] = (state_next != state_reg) && !apply;
      assign listen_expired_rise[port]         = (state_reg == SQ_PS_LISTENING) && listen_expired &&
          !listen_expired_last_reg;
      assign table_flush[port]                 = (state_reg == SQ_PS_INITIALIZING) ||
          (state_reg == SQ_PS_FAULTY) || (state_reg == SQ_PS_DISABLED) || cfg_master_only[port];
      assign exclude_valid[port] = exclude;
      assign exclude_index[port*2+:2] = parent_index_reg;

      // loss event, registered with its cause
      reg        loss_reg;
      reg [31:0] loss_cause_reg;
      always @(posedge clk) begin
        if (rst) begin
          loss_reg       <= 1'b0;
          loss_cause_reg <= 32'd0;
        end else begin
          loss_reg       <= loss;
          loss_cause_reg <= loss_cause;
        end
      end
      assign evt_master_loss[port]             = loss_reg;
      assign evt_master_loss_data[port*32+:32] = loss_cause_reg;
    end
  endgenerate

  // recovery port
  generate
    if (NUM_PORTS > 1) begin : g_recovery_two
      assign recovery_valid = in_recovery[0] || in_recovery[1];
      assign recovery_port  = !in_recovery[0] && in_recovery[1];
    end else begin : g_recovery_one
      assign recovery_valid = in_recovery[0];
      assign recovery_port  = 1'b0;
    end
  endgenerate

  // clock datasets
  reg [7:0] ds_priority1_reg;
  reg [7:0] ds_clock_class_reg;
  reg [7:0] ds_clock_accuracy_reg;
  reg [15:0] ds_variance_reg;
  reg [7:0] ds_priority2_reg;
  reg [SQ_CLOCK_ID_W-1:0] ds_gm_identity_reg;
  reg [15:0] ds_utc_offset_reg;
  reg [7:0] ds_time_source_reg;
  reg [15:0] ds_flags_reg;
  reg ds_default_reg;
  reg ds_set_reg;
  reg utc_tracked_reg;
  reg [15:0] utc_last_reg;
  reg utc_change_reg;
  reg [31:0] utc_change_data_reg;

  // While our own dataset is in force the outputs are taken straight from
  // the configuration, so a frame engine that snapshots the header and the
  // dataset in one cycle never gets a mix of an old and a new commit. The
  // registers hold only what a run took from Ebest.
  wire [15:0] ds_utc_offset_out = ds_default_reg ? cfg_utc_offset : ds_utc_offset_reg;
  wire utc_changed = utc_tracked_reg && (ds_utc_offset_out != utc_last_reg);

  always @(posedge clk) begin
    if (rst) begin
      ds_priority1_reg      <= 8'd0;
      ds_clock_class_reg    <= 8'd0;
      ds_clock_accuracy_reg <= 8'd0;
      ds_variance_reg       <= 16'd0;
      ds_priority2_reg      <= 8'd0;
      ds_gm_identity_reg    <= 64'd0;
      steps_removed_reg     <= 16'd0;
      ds_utc_offset_reg     <= 16'd0;
      ds_time_source_reg    <= 8'd0;
      ds_flags_reg          <= 16'd0;
      ds_default_reg        <= 1'b0;
      ds_set_reg            <= 1'b0;
    end else if (apply) begin
      ds_set_reg     <= 1'b1;
      ds_default_reg <= !slave_decided;
      if (slave_decided) begin
        {ds_priority1_reg, ds_clock_class_reg, ds_clock_accuracy_reg, ds_variance_reg,
         ds_priority2_reg, ds_gm_identity_reg} <= ebest_record[PRIORITY_LSB+:112];
        steps_removed_reg <= ebest_steps + 16'd1;
        ds_utc_offset_reg <= ebest_record[UTC_LSB+:16];
        ds_time_source_reg <= ebest_record[SOURCE_LSB+:8];
        ds_flags_reg <= ebest_record[15:0];
      end else begin
        steps_removed_reg <= 16'd0;
      end
    end
  end

  // UTC offset change, the first value after reset not reported
  always @(posedge clk) begin
    if (rst) begin
      utc_tracked_reg     <= 1'b0;
      utc_last_reg        <= 16'd0;
      utc_change_reg      <= 1'b0;
      utc_change_data_reg <= 32'd0;
    end else begin
      utc_tracked_reg <= ds_set_reg;
      utc_last_reg    <= ds_utc_offset_out;
      utc_change_reg  <= utc_changed;
      if (utc_changed) begin
        utc_change_data_reg <= {utc_last_reg, ds_utc_offset_out};
      end
    end
  end

  // link, master and recovery changes
  reg [NUM_PORTS-1:0] clear_reg;
  reg [NUM_PORTS-1:0] change_reg;
  reg [NUM_PORTS*32-1:0] change_data_reg;
  integer i;

  always @(posedge clk) begin
    if (rst) begin
      link_up_last_reg     <= {NUM_PORTS{1'b0}};
      in_recovery_last_reg <= {NUM_PORTS{1'b0}};
      parent_last_reg      <= {NUM_PORTS * SQ_PORT_ID_W{1'b0}};
      clear_reg            <= {NUM_PORTS{1'b0}};
      change_reg           <= {NUM_PORTS{1'b0}};
      change_data_reg      <= {NUM_PORTS * 32{1'b0}};
    end else begin
      link_up_last_reg     <= link_up;
      in_recovery_last_reg <= in_recovery;
      parent_last_reg      <= parent_flat;
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        clear_reg[i] <= (link_up[i] != link_up_last_reg[i]) ||
            (parent_flat[i*SQ_PORT_ID_W+:SQ_PORT_ID_W] !=
             parent_last_reg[i*SQ_PORT_ID_W+:SQ_PORT_ID_W]) ||
            (in_recovery[i] != in_recovery_last_reg[i]);
        change_reg[i] <= in_recovery[i] &&
            (parent_flat[i*SQ_PORT_ID_W+:SQ_PORT_ID_W] !=
             parent_last_reg[i*SQ_PORT_ID_W+:SQ_PORT_ID_W]);
        change_data_reg[i*32+:32] <= parent_flat[i*SQ_PORT_ID_W+16+:32];
      end
    end
  end

  assign port_state                 = state_flat;
  assign parent_port_id             = parent_flat;
  assign ds_priority1               = ds_default_reg ? cfg_priority1 : ds_priority1_reg;
  assign ds_clock_class             = ds_default_reg ? cfg_clock_class : ds_clock_class_reg;
  assign ds_clock_accuracy          = ds_default_reg ? cfg_clock_accuracy : ds_clock_accuracy_reg;
  assign ds_variance                = ds_default_reg ? cfg_variance : ds_variance_reg;
  assign ds_priority2               = ds_default_reg ? cfg_priority2 : ds_priority2_reg;
  assign ds_gm_identity             = ds_default_reg ? cfg_clock_identity : ds_gm_identity_reg;
  assign ds_steps_removed           = steps_removed_reg;
  assign ds_utc_offset              = ds_utc_offset_out;
  assign ds_time_source             = ds_default_reg ? cfg_time_source : ds_time_source_reg;
  assign ds_flags                   = ds_default_reg ? GM_FLAGS : ds_flags_reg;
  assign clear_port                 = clear_reg;
  assign evt_master_change          = change_reg;
  assign evt_master_change_data     = change_data_reg;
  assign evt_utc_offset_change      = utc_change_reg;
  assign evt_utc_offset_change_data = utc_change_data_reg;

endmodule
