Synthesis and timing
====================

The block is synthesized with the OpenROAD flow scripts for IHP SG13G2 and
timed at the slow corner (1.08 V, 125 °C). Every clock domain must meet
62.5 MHz there. A failing path is fixed in the RTL, never by relaxing a
clock, and every timing exception in the constraints carries its reason.

One configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve the whole top in either build and every unit
on its own. ``syn/synth.sh`` runs the stock flow up to synthesis and then
times the netlist in OpenROAD with ``syn/timing.tcl``.

Running it
----------

The flow must be installed at ``$FLOW_HOME`` and the PDK at ``$PDK_ROOT``.
From the repository root:

.. code-block:: sh

   syn/synth.sh oc          # whole block, ordinary clock
   syn/synth.sh bc          # whole block, boundary clock
   syn/synth.sh delay       # one unit
   NUM_CORES=2 syn/synth.sh port_sel

The argument selects the design. The top-level builds read
``rtl/sq_ptp_oc.f`` or ``rtl/sq_ptp_bc.f`` with the product parameters. A unit
reads ``rtl/common/files.f`` and its own ``files.f``, and is built with two
ports where it has a port count, so that the per-port logic is timed in its
larger form.

.. list-table::
   :header-rows: 1

   * - design
     - top module
     - parameters
   * - ``oc``, ``bc``
     - ``sq_ptp_top``
     - from the file list (``NUM_PORTS`` 1 or 2)
   * - ``pcs``
     - ``sq_pcs``
     - defaults
   * - ``mac``
     - ``sq_mac``
     - defaults
   * - ``ptp``
     - ``sq_ptp_engine``
     - defaults
   * - ``tod``
     - ``sq_tod``
     - defaults
   * - ``dmtd``
     - ``sq_dmtd``
     - ``NUM_CH`` 3
   * - ``delay``
     - ``sq_delay_engine``
     - ``NUM_PORTS`` 2
   * - ``servo``
     - ``sq_servo``
     - ``NUM_PORTS`` 2
   * - ``regs``
     - ``sq_regs``
     - ``NUM_PORTS`` 2
   * - ``host_tx``, ``host_rx``
     - ``sq_host_tx``, ``sq_host_rx``
     - ``NUM_PORTS`` 2
   * - ``fault_mgr``
     - ``sq_fault_mgr``
     - ``NUM_PORTS`` 2
   * - ``port_sel``
     - ``sq_port_sel``
     - ``NUM_PORTS`` 2

Everything lands in ``build/syn_<design>/``. The flow keeps its own
``results``, ``logs`` and ``reports`` folders there, and the timing step
writes ``timing/``:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``summary.txt``
     - cell count, SRAM macros, area, and per clock the worst setup slack with
       its start, end and logic depth, over all paths and between registers
       only
   * - ``timing_paths.txt``
     - the 10 worst setup paths of each clock, in full
   * - ``timing_ends.txt``
     - the same paths as one line per endpoint
   * - ``timing_domains.txt``
     - ports whose logic also reaches another clock domain
   * - ``timing_check.txt``
     - ``check_setup`` findings (unclocked registers, unconstrained
       endpoints, loops)

The script exits with 0 when every clock meets setup, with 2 when a clock
fails, and with 1 when any step did not run or left a report missing.

Synthesis settings
------------------

Synthesis uses the slang front end with ``SYNTH_ARGS = -noabc``, which keeps
the adders from being mapped as slow ripple chains. ABC maps to
the typical library against a 16 ns clock. The define ``SQ_SRAM_MACROS`` is
passed, so ``sq_ram_2p`` builds every array over 4,096 bits from
``RM_IHPSG13_2P_1024x32_c2_bm_bist`` macros. The macro's LEF, GDS and
Liberty files for all three corners are added to the flow, and the flow's
``SYNTH_MEMORY_MAX_BITS`` limit of 4,096 bits catches any array that would
still end up in flops. The host FIFOs are the only macro users today, one
macro per port in each direction.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - clock
     - port
     - period
   * - ``clk_ref``
     - ``clk_ref`` (``clk`` or ``ref_clk`` in a unit)
     - 16 ns
   * - ``clk_rx<p>``
     - ``clk_rx[p]`` (``rx_clk[p]`` in the DDMTD)
     - 16 ns
   * - ``clk_dmtd``
     - ``clk_dmtd`` (``dmtd_clk`` in the DDMTD)
     - 16.001 ns

The helper clock runs at 62.5 MHz x 16,384/16,385, which is 16.001 ns to
the nearest picosecond. All clocks get 0.2 ns of setup uncertainty and a
0.2 ns ideal transition.

The three kinds of domain are asynchronous to each other and are declared
so with one ``set_clock_groups -asynchronous``. This is safe because every
crossing goes through a wrapper in ``rtl/common`` (level synchronizer,
handshake or Gray-coded FIFO), and it also covers the DDMTD samplers, which
take ``clk_ref`` and ``clk_rx[p]`` as data in the helper domain.

Every port other than a clock gets a maximum delay of 4.8 ns (30 % of the
cycle) and a minimum delay of 0.5 ns against its own clock. Outputs get
4.8 ns maximum and -0.5 ns minimum, so data must stay for 0.5 ns after the
edge, which is what a neighbouring unit's minimum input delay assumes.
Inputs are driven by ``sg13g2_buf_4`` and outputs carry 6 fF. A port
belongs to ``clk_ref`` unless its name says otherwise:

.. list-table::
   :header-rows: 1

   * - ports
     - clock
   * - ``rst_rx``, ``serdes_rx_data``, ``serdes_rx_bitslip``, ``rx_dv``,
       ``rx_er``, ``rxd``, ``rx_bitslide``, ``rx_sync``
     - ``clk_rx<p>``, with ``p`` from the bit index (20 bits per port for
       the SerDes words)
   * - ``rst_dmtd``, ``dmtd_rst``
     - ``clk_dmtd``
   * - ``ext_event_in``
     - none, false path

``ext_event_in`` is asynchronous and only enters through a two-flop
synchronizer, so its input delay is not timed. That is the only timing
exception.

A port put in the wrong domain would have its paths cut by the clock groups
without a word. The timing step therefore lifts the clock groups at the end
and lists every port whose logic reaches a register of another clock in
``timing_domains.txt``. The list must hold only synchronizer inputs. In the
runs below it holds only the reset synchronizers inside the common
wrappers.

How the netlist is timed
------------------------

``syn/timing.tcl`` reads the slow-corner libraries of the cells and the
macro, the synthesized netlist and ``syn/constraint.sdc``. The netlist is not
placed, so wire load comes from the library's default model (``1k``).
We do not use the library's area-selected models, because for any block
above about 320,000 um2 they give even a single-fanout net 44 fF, which would
swamp every path. Yosys leaves register outputs unbuffered whatever their
fanout, and the flow only buffers them after placement, so the step first
runs ``repair_design -pre_placement`` to build those buffer trees. Clocks are
ideal. The figures are therefore an estimate before placement, good for
finding paths that are too deep for one cycle, and not a sign-off.

Results
-------

Every figure below was measured with ``syn/synth.sh <design>`` on the RTL
of the repository at the time of the run, with ``NUM_CORES=2``. Slack is the
worst setup slack at the slow corner in ns. The first figure of each clock
covers all paths including the ports, the second only paths between
registers. Cells are counted after synthesis, before the buffers of the
timing step.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - macros
     - clock
     - slack, all
     - slack, internal
     - worst path (logic depth)
   * - ``pcs``
     - 5,065
     - 0
     - ``clk_ref``
     - 6.27
     - 10.37
     - ``cnt_clear`` to ``cnt_disp_err[29]`` (22)
   * -
     -
     -
     - ``clk_rx0``
     - 8.70
     - 10.14
     - ``rst_rx`` to ``rx.fsm0.state[0]`` (13)
   * - ``mac``
     - 12,927
     - 0
     - ``clk_ref``
     - 1.65
     - 7.13
     - ``rst_ref`` to ``rx_ts.toggle_sampler.fall_sync_reg`` (6), a
       half-cycle path to the falling-edge sampler
   * -
     -
     -
     - ``clk_rx0``
     - 7.81
     - 11.32
     - ``rst_rx`` to ``rx.sfd_num_reg[0]`` (16)
   * - ``ptp``
     - 16,375
     - 0
     - ``clk_ref``
     - 6.76
     - 10.93
     - ``cfg_sync_interval[1]`` to ``master.sync_timer_reg[31]`` (20)
   * - ``tod``
     - 9,950
     - 0
     - ``clk_ref``
     - 2.98
     - 7.52
     - ``cfg_trim[28]`` to ``sec_reg[27]`` (40)
   * - ``dmtd``
     - 4,573
     - 0
     - ``clk_ref``
     - 9.12
     - 11.64
     - ``ref_rst`` to ``thr_crossing.hold_reg[10]`` (11)
   * -
     -
     -
     - ``clk_dmtd``
     - 8.85
     - 10.58
     - ``dmtd_rst`` to ``g_dmtd_channel[2].deglitcher.run_reg[14]`` (12)
   * - ``delay``
     - 38,805 (46,749 before the shared adder, pairwise median and 16 x 8
       multiplier)
     - 0
     - ``clk_ref``
     - 3.12
     - 7.48
     - ``tod[26]`` to ``coarse_set.set_sec[44]`` (43)
   * - ``servo``
     - 15,464
     - 0
     - ``clk_ref``
     - 4.88
     - 7.48
     - ``holdover`` to ``helper_req_error_reg[18]`` (35)
   * - ``regs``
     - 17,505 (18,216 before the split and the masked storage)
     - 0
     - ``clk_ref``
     - 4.59
     - 13.41
     - ``s_apb_paddr[10]`` to ``irq_w1c_strobe`` (8)
   * - ``host_tx``
     - 6,801
     - 2
     - ``clk_ref``
     - 3.35
     - 10.02
     - SRAM read data to ``m_tx_data[0]`` (0)
   * - ``host_rx``
     - 8,562
     - 2
     - ``clk_ref``
     - 3.35
     - 11.04
     - SRAM read data to ``m_axis_tdata[0]`` (0)
   * - ``fault_mgr``
     - 20,630 (20,695 before the single-compare lock detectors)
     - 0
     - ``clk_ref``
     - 3.36
     - 4.97
     - ``evt_loss_of_sync[0]`` to ``u_event_log.cnt_evt_coalesced[24]`` (36)
   * - ``port_sel``
     - 31,483
     - 0
     - ``clk_ref``
     - 5.04
     - 9.00
     - ``cfg_announce_interval[0]`` to
       ``g_table[1].u_table.age_cycles_reg[2][29]`` (32)

Port selection shrank when its tree of comparators gave way to one
time-shared comparator. Both rows below come from
``NUM_CORES=2 syn/synth.sh port_sel``.

.. list-table::
   :header-rows: 1

   * - ``port_sel``
     - cells
     - area, um2
     - slack, all
     - slack, internal
   * - comparator tree
     - 75,994
     - 889,680
     - 5.55
     - 8.29
   * - one time-shared comparator
     - 31,483
     - 529,619
     - 5.04
     - 9.00

The DDMTD's ``clk_rx0`` and ``clk_rx1`` only drive samplers, so they have no
path of their own. Every unit meets setup at the slow corner with this
estimate. The tightest are the delay engine, whose coarse set adds the time
of day to the stored set time and carries into the 48-bit seconds in the same
cycle, and the MAC, whose reset reaches the falling-edge flop of the SFD
toggle sampler in half a cycle.

The ordinary clock top (``syn/synth.sh oc``) synthesizes to 301,429 cells
with two SRAM macros, in about 16 minutes of yosys time. Its timing step was
stopped after 27 minutes in ``repair_design``, so no slack is given for the
top yet. The boundary clock top was not synthesized.

What was not run
----------------

Only synthesis and the timing estimate of the units above were run.
Placement, clock tree synthesis, routing and parasitic extraction were not,
so nothing here is timed with real wires or real clock skew. Hold was not
checked at either corner, and the fast corner was not timed at all. The
synthesized netlist was not simulated. Layout (``make pnr``) and its sign-off
at both corners remain to be done.
