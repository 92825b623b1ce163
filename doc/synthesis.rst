Synthesis and timing
====================

The block is synthesized with the OpenROAD flow scripts for IHP SG13G2 and
timed at the slow corner (1.08 V, 125 °C). Every clock domain must meet
62.5 MHz there. A failing path is fixed in the RTL, never by relaxing a
clock, and every timing exception in the constraints carries its reason.

One configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve the whole top in either build and every unit
on its own. ``syn/synth.sh`` runs the stock flow up to synthesis and then
times the result in OpenROAD with ``syn/timing.tcl``. ``syn/pnr.sh`` runs the
same flow through routing and checks the routed layout. The block, at over
170,000 cells, is laid out unit by unit rather than in one run.

Running it
----------

The flow must be installed at ``$FLOW_HOME`` and the PDK at ``$PDK_ROOT``.
The make targets are:

.. list-table::
   :header-rows: 1

   * - target
     - runs
   * - ``make synth``
     - ``syn/synth.sh oc`` and ``syn/synth.sh bc``, both whole tops
   * - ``make synth-units``
     - ``syn/synth.sh`` for every unit
   * - ``make pnr``
     - ``syn/pnr.sh`` for the units in ``PNR_UNITS``, smallest first
   * - ``make gate``
     - the two gate-level checks, ``gate-sim`` and ``gate-reset``

One design at a time, from the repository root:

.. code-block:: sh

   syn/synth.sh oc          # whole block, ordinary clock
   syn/synth.sh delay       # one unit
   NUM_CORES=2 syn/pnr.sh dmtd
   syn/pnr.sh dmtd --check  # the sign-off checks again, on the layout in build/
   make pnr PNR_UNITS="dmtd pcs"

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
   * - ``oc_test``
     - ``sq_ptp_top``
     - from ``rtl/sq_ptp_test.f`` with ``NUM_PORTS`` 1, for the gate-level test only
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
   * - ``esmc``
     - ``sq_esmc``
     - defaults

Everything lands in ``build/syn_<design>/``. The flow keeps its own
``results``, ``logs`` and ``reports`` folders there, and the timing step
writes ``timing/``:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``summary.txt``
     - cell count, SRAM macros, area, the cells of each kept unit (tops
       only), and per clock the worst setup slack with its start, end and
       logic depth, over all paths and between registers only, and the worst
       crossing
   * - ``units.txt``
     - the cells of each kept unit
   * - ``timing_paths.txt``
     - the 10 worst setup paths of each clock, in full
   * - ``timing_ends.txt``
     - the same paths as one line per endpoint
   * - ``timing_domains.txt``
     - ports whose logic also reaches another clock domain
   * - ``timing_check.txt``
     - ``check_setup`` findings (unclocked registers, unconstrained
       endpoints, loops)

``synth.sh`` exits with 0 when every clock and every crossing meets setup,
with 2 when one fails, and with 1 when any step did not run or left a report
missing.

Synthesis settings
------------------

Synthesis uses the slang front end with ``SYNTH_ARGS = -noabc``, which keeps
the adders from being mapped as slow ripple chains. ABC maps to
the typical library against a 16 ns clock. The define ``SQ_SRAM_MACROS`` is
passed, so ``sq_ram_2p`` builds every array over 4,096 bits from
``RM_IHPSG13_2P_1024x32_c2_bm_bist`` macros, or from one
``RM_IHPSG13_2P_1024x16_c2_bm_bist`` when it is at most 1,024 words of at
most 16 bits. The LEF, GDS and Liberty files of both macros for all three
corners are added to the flow, and the flow's
``SYNTH_MEMORY_MAX_BITS`` limit of 4,096 bits catches any array that would
still end up in flops. The host FIFOs take one 1024 x 32 macro per port in
each direction, and in the BC top the transparent clock buffers take one
1024 x 16 macro per direction.

The two tops are synthesized hierarchically. Every unit instance is kept as
its own module (``SYNTH_KEEP_MODULES``), and everything inside a unit, as
well as the port wrapper and the top level, is flattened. The slang front end
names each module after its instance path, for example
``sq_mac$sq_ptp_top.g_port[0].u_port.u_mac``, so the statistics give the
cells of each unit directly. Logic is not optimized across a kept boundary.
The units on their own are synthesized flat.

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

The three kinds of domain are asynchronous to each other, and every crossing
goes through a wrapper in ``rtl/common`` (level synchronizer, held-word
handshake or Gray-coded FIFO). A crossing still needs some timing. The bits
of a Gray pointer must arrive within one destination cycle of each other, or
the reader can see two bits change at once, and the held word of a handshake
must have settled before the request toggle is seen. So instead of cutting
the domains apart, the SDC bounds every path from one clock to another with
``set_max_delay -ignore_clock_latency`` of 8 ns, half a destination cycle.
OpenSTA has no ``-datapath_only``, and ignoring the clock latency on both
ends gives the same check.

Two kinds of crossing carry a time measurement rather than a value, and get
bounds of their own that count the clock latencies. The MAC RX timestamp
samples the SFD toggle on both edges of ``clk_ref``, and the first sampling
edge it uses lies at least 4 ns after the recovered edge, so the toggle must
arrive well within those 4 ns. The DDMTD samplers take ``clk_ref`` and
``clk_rx[p]`` as data in the helper domain, and every leg, less the
``clk_dmtd`` latency at its flop, enters the measured phase. The SDC finds
these flops by name and stops with an error when a unit that holds them
(``sq_mac``, ``sq_dmtd`` or the top) does not show them. Because these two
bounds count latency, OpenSTA puts their paths in the group of the capture
clock, not in ``path delay``.

Note that a clock group or a false path between two clocks overrides a max
delay, so the SDC has neither for setup. Only hold is cut between domains,
since the edges of two asynchronous clocks have no fixed relation. The
crossing paths form their own path group (``path delay`` in OpenSTA), and
the timing summary reports its worst slack as ``crossing``.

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
   * - ``rst_rx``, ``por_rx``, ``serdes_rx_data``, ``serdes_rx_bitslip``,
       ``rx_dv``, ``rx_er``, ``rxd``, ``rx_bitslide``, ``rx_sync``
     - ``clk_rx<p>``, with ``p`` from the bit index (20 bits per port for
       the SerDes words)
   * - ``rst_dmtd``, ``dmtd_rst``, ``dmtd_por``
     - ``clk_dmtd``
   * - ``ext_event_in``, ``rst_por``
     - none, false path

Every timing exception is listed here with its reason:

.. list-table::
   :header-rows: 1

   * - exception
     - paths
     - reason
   * - ``set_max_delay -ignore_clock_latency 8.0``
     - from each clock to each other clock, apart from the two bounds below
     - asynchronous domains, bounded so that multi-bit crossings stay
       within one destination cycle
   * - ``set_false_path -hold``
     - from each clock to each other clock
     - hold between unrelated edges has no meaning, and the synchronizer
       takes care of the sampling
   * - ``set_max_delay 2.5``
     - from the SFD toggle flop of each MAC (``rx.sfd_toggle``) to the two
       flops of its toggle sampler
     - clock latencies counted. The toggle, the setup time and the DDMTD
       phase error must stay below the 4 ns between the recovered edge and
       the first sampling edge, or every RX timestamp at that port phase is
       16 ns late
   * - ``set_max_delay 1.5``
     - from the ``clk_ref`` and ``clk_rx`` ports to the DDMTD sampler flops
     - clock latencies counted. Each leg less the ``clk_dmtd`` latency enters
       the phase, and sign-off also checks that the legs match
   * - ``set_false_path -from ext_event_in``
     - the external event input
     - asynchronous, only read through a two-flop synchronizer
   * - ``set_false_path -from rst_por``
     - the power-on reset input of the top
     - asynchronous, only read through the two-flop synchronizer of each
       domain. The synchronized copies (``por_ref``, ``por_rx`` and
       ``por_dmtd`` in the top) reach the units in their own clocks, which
       is why a unit's ``por_rx`` and ``dmtd_por`` ports are timed

A port put in the wrong domain would have its paths timed against the
crossing bound rather than a full cycle, which could hide it. The timing
step therefore lists every port whose logic reaches a register of another
clock in ``timing_domains.txt``. The list must hold only synchronizer
inputs. In the runs below it holds only the reset synchronizers inside the
common wrappers.

How the netlist is timed
------------------------

A unit is timed from its netlist. ``syn/timing.tcl`` reads the slow-corner
libraries of the cells and the macro, the synthesized netlist and
``syn/constraint.sdc``. The netlist is not placed, so wire load comes from
the library's default model (``1k``). We do not use the library's
area-selected models, because for any block above about 320,000 um2 they
give even a single-fanout net 44 fF, which would swamp every path. Yosys
leaves register outputs unbuffered whatever their fanout, and the flow only
buffers them after placement, so the step first runs ``repair_design
-pre_placement`` to build those buffer trees.

The tops are timed the same way. On a flat netlist of the OC top (301,429
cells) this ``repair_design`` had not finished after 27 minutes, while on a
hierarchical one (158,812 cells) it took about four minutes, so the tops are
synthesized hierarchically and need no placement to be timed.

Clocks are ideal. The figures are an estimate, good for
finding paths that are too deep for one cycle, and not a sign-off.

Results
-------

Units alone
~~~~~~~~~~~

Every figure below was measured with ``syn/synth.sh <design>`` and
``NUM_CORES=2`` on an RTL earlier than this release, with clock groups where
the constraints now have the crossing bound, so the rows give no crossing
slack. Slack is the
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
     - 38,805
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
     - 17,505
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
     - 20,630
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
   * - ``tc``
     - 22,184
     - 2
     - ``clk_ref``
     - 3.43
     - 3.45
     - ``tod_epoch[2]`` to ``count_reg[2][44]`` (38), a step into the
       drop counter of a timestamp drop

The ``tc`` row is the transparent-clock unit with both directions
(``syn/synth.sh tc``), whose RTL is unchanged from revision a6cb989 to
47ba21d. The two buffers are one 1024 x 16 macro each, and every frame's
metadata is stored in its buffer with the frame. The unit has 3,597 flops.
We keep the metadata in the buffer because descriptor queues of 98-bit
records for 32 frames per direction, in flops (each under the 4,096 bits
that go to a macro), cost 6,703 flops and 57,878 cells more. With such
queues the unit had 80,062 cells, about 40,000 of them buffers of Yosys's
fanout repair, and 10,300 flops (revision 82d7ecd, same script). The worst
path between registers runs from the buffer's read data into the reader's
next-frame pointer (3.45 ns of slack).

Port selection runs every dataset comparison of a decision on one
time-shared comparator instead of a tree of comparators. A decision then
takes several cycles (port and master selection, Comparison run), and the
saving is shown below, both rows from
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

Whole tops
~~~~~~~~~~

Both tops were synthesized and timed with ``make synth`` (``syn/synth.sh
oc`` and ``syn/synth.sh bc``) with the product parameters, on the RTL with
the ESMC (revision d334ea8). The RTL of the fault manager, port selection,
registers, time of day and top level has changed since, and the runs on
later revisions are given after the table. Cells are counted per kept unit, as listed in
``units.txt``. The port wrapper
``sq_ptp_port`` and the top level itself are flattened and hold only the few
cells outside any unit (the power-on reset synchronizers and the registers of
the forwarded extended QL TLV among them). The column of the units alone
repeats the table above, from an earlier RTL, and the UDP/IPv6 columns give
the tops before the ESMC (revision c6a3d1b).

.. list-table::
   :header-rows: 1

   * - unit
     - alone
     - OC, UDP/IPv6
     - OC, ESMC
     - BC, UDP/IPv6
     - BC, ESMC
   * - ``pcs``, per port
     - 5,065
     - 4,825
     - 4,856
     - 4,814 and 4,872
     - 4,930 and 4,859
   * - ``mac``, per port
     - 12,927
     - 13,181
     - 13,210
     - 13,060 and 13,121
     - 13,222 and 13,204
   * - ``ptp``, per port
     - 16,375
     - 23,507
     - 23,507
     - 23,559 and 23,273
     - 23,473 and 23,355
   * - ``esmc``, per port
     - not synthesized alone
     - none
     - 3,580
     - none
     - 3,580 and 3,665
   * - ``tod``
     - 9,950
     - 10,115
     - 9,546
     - 10,060
     - 10,265
   * - ``dmtd``
     - 4,573
     - 3,052
     - 3,052
     - 4,560
     - 4,452
   * - ``delay``
     - 38,805
     - 31,776
     - 32,726
     - 38,691
     - 38,480
   * - ``servo``
     - 15,464
     - 17,968
     - 17,580
     - 17,662
     - 17,662
   * - ``regs``
     - 17,505
     - 15,927
     - 16,448
     - 19,619
     - 20,993
   * - ``host_tx``
     - 6,801
     - 3,753
     - 4,032
     - 6,080
     - 6,176
   * - ``host_rx``
     - 8,562
     - 4,293
     - 4,299
     - 8,503
     - 8,554
   * - ``fault_mgr``
     - 20,630
     - 18,613
     - 19,192
     - 20,695
     - 28,458
   * - ``port_sel``
     - 31,483
     - 17,556
     - 16,903
     - 32,064
     - 32,194
   * - ``sq_xr_arbiter`` (top level)
     - not synthesized alone
     - 3,428
     - 3,428
     - 6,094
     - 6,094
   * - whole top
     - 188,140 (sum of the units alone)
     - 168,006 and 2 macros
     - 172,571 and 2 macros
     - 246,749 and 4 macros
     - 264,048 and 4 macros

The worst setup slack at the slow corner is 1.444 ns for the OC top and
1.139 ns for the BC top with the ESMC (1.25 ns and 1.42 ns before it). In
both tops the worst path is the synchronous reset ``rst_ref`` to the
falling-edge sampler of the MAC RX timestamp, which has half a cycle, and the
worst path between registers of ``clk_ref`` runs from the sequencer stage to
the time of day (3.278 ns OC, 3.063 ns BC).

``make synth`` on revision bf6aad8 gave 173,216 cells
and 2 macros for the OC top and 263,975 cells and 4 macros for the BC top,
with a worst setup slack of 1.529 ns and 1.386 ns on the same half-cycle
path. Between registers of ``clk_ref`` the worst OC path runs from the host
TX SRAM read data into the MAC FCS register (4.063 ns, 20 levels) and the
worst BC path from the sequencer stage to the PPS counter of the time of day
(3.177 ns, 62 levels). The ``clk_rx`` and ``clk_dmtd`` domains keep more
than 7.6 ns, and the worst crossing is the DDMTD reset synchronizer
(2.403 ns OC, 2.364 ns BC). Both tops took 51 minutes together on two cores
beside the layout runs.

``make synth`` on the RTL with the transparent clock (revision 82d7ecd; of
the later commits only one touches the RTL, and it removes a term of the
flush count that was always zero) gave 175,663 cells and 2 macros
for the OC top and 347,850 cells and 6 macros for the BC top, with a worst
setup slack of 1.258 ns and 1.285 ns, again on the half-cycle path of the
reset to the falling-edge sampler. Between registers of ``clk_ref`` the
worst OC path still runs from the host TX SRAM read data into the MAC FCS
register (3.851 ns, 17 levels) and the worst BC path from the sequencer
stage to the PPS counter of the time of day (2.753 ns, 62 levels). The
transparent clock adds 80,545 cells and its two 1024 x 16 macros to the BC
top. The OC top holds no forwarding logic, and its MAC, port selection,
registers and fault manager moved by a few hundred cells.

``make synth`` with the transparent clock's frame metadata in its buffers
and the forwarded egress time registered in MAC TX (revision 6fc1ecb) gave
175,692 cells and 2 macros for the OC top and 290,952 cells and 6 macros for
the BC top, with a worst setup slack of 1.313 ns and 1.482 ns on the
half-cycle path of the reset to the falling-edge sampler.

``make synth`` on revision 47ba21d, whose RTL later commits change only in
a bound checker, gave 182,853 cells and 2 macros for the OC top and 302,331
cells and 6 macros for the BC top. The worst setup slack is 0.950 ns in both,
on the new 1.5 ns bound from the ``clk_ref`` port to a DDMTD sampler flop,
which is timed here with ideal clocks. The half-cycle path of the reset to
the falling-edge sampler keeps 1.209 ns (OC) and 1.453 ns (BC). Between
registers of ``clk_ref`` the worst OC path runs from the host TX SRAM read
data into the MAC FCS register (3.723 ns, 19 levels) and the worst BC path
from the read data of a transparent clock buffer into the reader's
next-frame pointer (2.943 ns, 31 levels). The transparent clock is 21,942
cells of the BC top. The ``clk_rx`` domains keep more than 7.2 ns, and the
worst crossing is the DDMTD reset synchronizer (2.375 ns OC, 2.241 ns BC).
Both tops took 80 minutes together on two cores beside four layout runs.

``make synth`` on revision 616a03e, whose RTL differs from that of 47ba21d
only in the frame engine's slave side (per-source Sync records, the gap
check and the Delay_Resp wait across a change of parent) and whose later
commits change only bound files, tests and documents, gave 185,560 cells
and 2 macros for the OC top and 308,576 cells and 6 macros for the BC top.
Every slack and worst path named in the paragraph above is unchanged to the
picosecond, except the BC half-cycle path of the reset, 1.454 ns instead of
1.453 ns. The frame engine is 32,547 cells in the OC top and 32,336 and
32,527 cells in the two ports of the BC top, most of the growth in the four
records and their 32-bit windows. ``check_setup`` reports the three
synchronizer flops of ``rst_por`` in the OC top, and four in the BC top, as
unconstrained endpoints, which the SDC intends because it cuts that input
(Sign-off). The OC top took 7 minutes and the BC top 12, with the other
cores busy with one layout and simulations.

Each ESMC unit is about 3,600 cells, most of them the snapshot and word table
of the builder and the captured extended TLV of the parser. The fault
manager of the BC top grew by 7,763 cells with the ESMC, far more than in the
OC top (579 cells). Its event log takes three more sources per port, each
with a pending flag and a 32-bit data word, and the BC arbitration among the
58 sources instead of 52 is wider. How the growth splits between the source
table, the arbitration and the block QL was not traced. Some unit counts
moved by a few hundred cells without an RTL change in that unit (``tod``,
``host_tx``, ``delay`` in the OC top), which is the variation of the
hierarchical run between revisions.

The frame engine of the OC top grew from 16,238 cells in release 1.0 to
23,507 with UDP/IPv6. Counted from the RTL, the builder now holds about 300
more flops for the configuration fields of its snapshot, and the UDP checksum
adder tree, which sums 48 words of the snapshot in three stages, adds about
330 flops of stage registers and its adders.

The units alone are built with two ports and three DDMTD channels, so the
OC top, with one port and two channels, comes out smaller than their sum.
The per-port tables of port selection, the host queues, the registers, the
delay engine and the DDMTD all shrink. The column of the units alone is
older than UDP/IPv6, so the frame engine and the register file stand above
it in both tops. Of the other units, the servo is larger in both tops than
alone by 2,100 to 2,500 cells, because it gets product parameters there that
differ from its defaults (which of them costs the cells was not traced).

A flat synthesis of the OC top (``SYNTH_HIERARCHICAL=0``) on an earlier RTL
gave 301,121 cells, against 168,334 for the hierarchical run of the same
RTL. The difference is almost entirely buffers: the flat netlist holds
162,043 ``sg13g2_buf_1`` against 21,275, and all other cell types together
differ by less than 8,000. So the flat run is larger because of buffering,
not because of logic. Which pass of the flat run inserts them was not
traced. The hierarchical netlist is the one timed, simulated and reported
here.

Worst setup slack at the slow corner in ns for each clock, from ``make
synth`` on the UDP/IPv6 revision c6a3d1b, before the ESMC:

.. list-table::
   :header-rows: 1

   * - top
     - clock
     - slack, all
     - slack, internal
     - worst path (logic depth)
   * - OC
     - ``clk_ref``
     - 1.25
     - 4.27
     - ``rst_ref`` to the falling-edge flop of the MAC's SFD toggle sampler
       (9)
   * -
     - ``clk_rx0``
     - 7.46
     - 10.09
     - ``rst_rx`` to ``u_mac/rx.sfd_num_reg[0]`` (23)
   * -
     - ``clk_dmtd``
     - 8.66
     - 10.63
     - ``rst_dmtd`` to a deglitcher run counter (12)
   * -
     - crossing
     - 2.40
     -
     - ``rst_dmtd`` to the DDMTD reset synchronizer in ``clk_ref`` (4)
   * - BC
     - ``clk_ref``
     - 1.42
     - 4.01
     - ``rst_ref`` to the falling-edge sampler of the port 0 SFD toggle (8)
   * -
     - ``clk_rx0``
     - 7.92
     - 10.12
     - ``rst_rx[0]`` to the SFD event number of port 0 MAC RX (22)
   * -
     - ``clk_rx1``
     - 7.88
     - 10.52
     - ``rst_rx[1]`` to the frame information of port 1 MAC RX (20)
   * -
     - ``clk_dmtd``
     - 8.96
     - 10.81
     - ``rst_dmtd`` to a deglitcher run counter (11)
   * -
     - crossing
     - 2.24
     -
     - ``rst_dmtd`` to the DDMTD reset synchronizer in ``clk_ref`` (6)

Both tops meet 62.5 MHz in every domain with this estimate, in that run and
with the ESMC, and no path needed an RTL change. The tightest path in both is
the half-cycle path from ``rst_ref`` to the falling-edge sampler of the MAC,
as in the MAC alone. In that run the worst internal path of both tops runs
from the host TX SRAM read data into the MAC FCS register, and the internal
paths of the rx domains run from the PCS receive pipeline into the
auto-negotiation word. ``timing_domains.txt`` of both tops
lists only reset synchronizers, and ``check_setup`` finds nothing.

Layout
------

``syn/pnr.sh <unit>`` runs the stock flow through ``finish`` with the same
configuration and constraints, and ``make pnr PNR_UNITS="<units>"`` runs it
for a list of units in turn. We run it on a copy of the tree outside the
repository, so that a long run never blocks other work. The configuration
sets what a layout needs:

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - floorplan
     - ``CORE_UTILIZATION`` 35 % with ``CORE_MARGIN`` 20 um for the power
       ring, so even the smallest unit gets a core well over 100 um, and
       30 % for the large units (``ptp``, ``regs``, ``fault_mgr``,
       ``port_sel`` and ``delay``). The register file gets 22 %, because
       its 5,472 ports need a die perimeter of at least 5,253 um at two
       tracks per pin. The host units get a fixed die of 1,100 x 1,000 um
       instead, for their two 685 x 385 um macros
   * - placement density
     - ``PLACE_DENSITY`` 0.60, and for the large units 0.40 (0.30 for the
       register file)
   * - global routing
     - the platform's layer adjustment of 0.05 on every layer, and for the
       large units ``syn/fastroute.tcl`` with 0.50 on Metal2, 0.30 on
       Metal3 and 0.10 on Metal4 and Metal5 (see congestion below)
   * - routing tracks
     - ``syn/make_tracks.tcl`` through ``MAKE_TRACKS``, on the pitches of
       the tech LEF (see below)
   * - corners
     - ``CORNERS = slow fast``
   * - hold
     - ``HOLD_SLACK_MARGIN`` 0.2 ns, the target of the flow's hold repair
   * - output hold during the flow
     - 0.3 ns above the 0.5 ns of the SDC (``SQ_OUTPUT_HOLD_GUARD``, set by
       ``pnr.sh``, see hold after routing), except for ``esmc``. That unit
       drives about 300 output ports from 3,600 cells, and with the guard
       the hold repair at clock tree synthesis stopped at its cap of
       buffers, a fifth of the instances
   * - wire RC of the estimates
     - ``syn/layer_rc.tcl`` through ``LAYER_PARASITICS_FILE``, fitted to
       OpenRCX instead of the platform's values (see hold after routing)
   * - power grid
     - ``syn/pdn.tcl`` for the host units and the tops, otherwise the
       platform's grid
   * - synthesis
     - ``SYNTH_ARGS = -noabc`` and ``SYNTH_HDL_FRONTEND = slang``, as above

The SRAM macros have their own supply pins, ``VDD!``, ``VDDARRAY!`` and
``VSS!``, as vertical Metal4 bars. ``syn/pdn.tcl`` connects ``VDD!`` and
``VDDARRAY!`` to ``VDD`` and ``VSS!`` to ``VSS``, and adds a macro grid of
horizontal Metal5 straps (2.2 um wide, 15.12 um pitch) over each macro,
joined to the Metal4 bars below and to the TopMetal1 stripes of the core grid
above. The macros are placed by the flow's macro placer with its default
40 um halo.

After the flow, ``pnr.sh`` reads the flow's results and fails if any figure
is missing or does not parse. It then fails on any of the following:

* a net other than a supply net with two or more pins and no wire in
  ``6_final.odb`` (clock tree nets included),
* a nonzero final violation count of the detailed router in
  ``5_2_route.log``,
* a net with an antenna violation in ``6_final.odb``,
* negative setup or hold slack at the slow or the fast corner,
* a data port without a clocked minimum and maximum delay, an unclocked
  register, an unconstrained endpoint or a combinational loop,
* a clock period other than 16 ns (16.001 ns for ``clk_dmtd``),
* in ``mac`` and the tops, an SFD toggle path above 2.5 ns at either corner,
  counted as the launch clock latency plus the path less the capture clock
  latency,
* in ``dmtd`` and the tops, a DDMTD leg that differs from the ``clk_ref``
  leg by more than 0.4 ns, or a spread of more than 0.1 ns in the
  ``clk_dmtd`` latency of the sampler flops, at either corner.

The last two are worked out by ``signoff.tcl`` from the routed paths, not
taken from the slack of the SDC bounds, and a design that should have them
fails when any of their paths is missing. ``summary.txt`` lists them as
``toggle``, ``dmtd_leg`` and ``dmtd_skew`` in ns.

An endpoint that only ``ext_event_in`` or ``rst_por`` reach is expected to be
unconstrained, because the SDC cuts these inputs. ``unchecked.txt`` in the
sign-off folder lists every other port or endpoint that was not timed.

The slack comes from ``syn/signoff.tcl``, which reads ``6_final.odb``, the
parasitics that the flow extracted with OpenRCX (``6_final.spef``), the
Liberty files of both corners and the tree's ``syn/constraint.sdc``, with
propagated clocks. The minimum and maximum port delays of the SDC are part of
both checks. ``build/syn_<unit>/signoff/summary.txt`` holds the figures and
the clock periods, and ``setup_<corner>.txt`` and ``hold_<corner>.txt`` the
worst paths.

Routing tracks
~~~~~~~~~~~~~~

The cells of SG13G2 sit on a site of 0.48 x 3.78 um. The tech LEF gives the
vertical layers (Metal2, Metal4) a pitch of 0.48 um, the site width, and the
horizontal layers (Metal1, Metal3, Metal5) a pitch of 0.42 um, nine tracks to
a row. The track file of the flow's platform was written before the PDK
swapped the preferred directions of its metal layers, and it still lays
0.42 um vertical and 0.48 um horizontal tracks. On that grid a cell's pins
meet the tracks in one of seven phases along the row and one of eight from
row to row. The detailed router works out pin access once for every
combination of master, orientation and phase it finds, both in the global
routing step and again in detailed routing, and the router then starts from
many more violations.

``syn/make_tracks.tcl`` lays Metal1 to Metal5 on the LEF pitches from the
origin. The floorplan already snaps the core corner to the site grid, at
(20.16, 22.68) um, which lies on the new tracks as well, so all instances of
a master in one orientation see the same tracks. The top metals carry only
the power grid and keep the platform's tracks. The effect on the DDMTD, both
runs with ``NUM_CORES=2 syn/pnr.sh dmtd`` on the shared machine:

.. list-table::
   :header-rows: 1

   * -
     - platform tracks
     - LEF pitches
   * - unique instances for pin access
     - 1,302
     - 77
   * - pin access in global routing, elapsed (CPU)
     - 20 min (9.4 min)
     - 52 s (55 s)
   * - violations after the first detailed routing pass
     - 3,014
     - 1,655
   * - detailed routing passes
     - 8
     - 5
   * - detailed routing step, elapsed (CPU)
     - 63 min (44 min)
     - 11 min (12 min)
   * - whole run
     - 87 min
     - 14 min

The platform's own example shows the same. Its ``gcd`` design (279 cells,
``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=$FLOW_HOME/designs/ihp-sg13g2/gcd/config.mk route``) has 297
unique instances with the platform tracks and 41 with ours, and the run
through routing drops from 2 min 44 s to 1 min 27 s. The tracks of
``syn/make_tracks.tcl`` on Metal1 to Metal5 are also what later releases of
the flow use for this PDK.

Results per unit
~~~~~~~~~~~~~~~~

Every unit in the table below has a layout that passes every check of
``syn/pnr.sh``: every net routed, no router or antenna violation, no untimed
port or endpoint, and positive setup and hold slack at the slow and fast
corners. Each row but that of ``ptp`` comes from ``NUM_CORES=2 syn/pnr.sh <unit>``, which is what
``make pnr PNR_UNITS=<unit>`` runs, on the revision in the second column and
with the settings above. The runs went up to four at a time beside other
work, so the minutes vary with the load.

``ptp`` was laid out on revision 616a03e, the RTL that the frame engine's
per-source Sync records brought, with ``NUM_CORES=4`` beside
``make synth`` and simulations. Its constraints and scripts are those of
0cd3369. ``servo``, ``regs``, ``port_sel``, ``dmtd``, ``mac``, ``fault_mgr``
and ``pcs`` were laid out on revisions at which the RTL of the unit and the
shared files are those of revision 47ba21d, which later commits leave
unchanged. ``mac`` is laid out again because the constraints
and sign-off of revision 0cd3369 bound its SFD toggle path (2.5 ns), and its
RTL is unchanged. ``servo``, ``regs`` and ``port_sel`` ran with the
constraints and sign-off scripts from before 0cd3369, which add bounds for
paths that these units do not have and so change none of their constraints.
Their checks were run again on the finished layouts with ``syn/pnr.sh <unit>
--check`` and the scripts of 0cd3369, with the same figures. The ``dmtd``
row comes from a copy of the tree whose RTL, constraints and scripts are
those of its revision, and ``mac``, ``fault_mgr`` and ``pcs`` ran on
revision d9b839a with the scripts of the release.

``tc``, ``host_tx`` and ``host_rx`` were laid out on revisions at which
their RTL and the shared files are those of 47ba21d. For ``delay``, ``tod``
and ``esmc`` the RTL of the unit at bf6aad8 is that of 47ba21d, and only
shared files differ (``sq_defs.vh``, ``sq_widths.vh`` and ``sq_ram_2p.v``).
The include files gained the transparent clock's definitions, which these
units do not use, and the RAM wrapper gained a branch for the 1024 x 16
macro, which they do not take (their arrays are under 4,096 bits and stay
in flops). ``delay`` needed five rounds of antenna repair before its last
antenna violation was gone.

Cells are the instances of the netlist that the run synthesized, and slack
is in ns. The router column gives the violations after the first pass of
detailed routing, the final count and, in parentheses, the number of passes,
which include those that follow each antenna repair. The checks column gives
the nets with an antenna violation and the untimed ports or endpoints.

.. list-table::
   :header-rows: 1

   * - unit
     - revision
     - cells
     - die, um
     - routed nets
     - router violations
     - checks
     - setup slow / fast
     - hold slow / fast
     - minutes
   * - ``ptp``
     - 616a03e
     - 33,616
     - 1,400 x 1,400
     - 37,656
     - 6,841 / 0 (11)
     - 0 / 0
     - 3.860 / 8.301
     - 0.164 / 0.177
     - 24
   * - ``delay``
     - bf6aad8
     - 38,805
     - 1,461 x 1,461
     - 39,857
     - 8,748 / 0 (14)
     - 0 / 0
     - 3.181 / 5.399
     - 0.218 / 0.183
     - 170
   * - ``tod``
     - bf6aad8
     - 9,863
     - 676 x 676
     - 11,704
     - 4,051 / 0 (7)
     - 0 / 0
     - 1.537 / 5.375
     - 0.240 / 0.202
     - 68
   * - ``esmc``
     - bf6aad8
     - 3,516
     - 462 x 462
     - 5,780
     - 1,242 / 0 (5)
     - 0 / 0
     - 6.756 / 9.343
     - 0.230 / 0.169
     - 15
   * - ``dmtd``
     - 0cd3369
     - 4,688
     - 481 x 481
     - 5,488
     - 1,305 / 0 (5)
     - 0 / 0
     - 1.216 / 1.272
     - 0.277 / 0.189
     - 24
   * - ``pcs``
     - d9b839a
     - 5,078
     - 497 x 497
     - 6,391
     - 1,411 / 0 (7)
     - 0 / 0
     - 2.832 / 3.056
     - 0.302 / 0.193
     - 34
   * - ``servo``
     - 03b2cff
     - 17,601
     - 858 x 858
     - 20,224
     - 4,528 / 0 (14)
     - 0 / 0
     - 4.684 / 8.547
     - 0.195 / 0.190
     - 96
   * - ``regs``
     - 7232542
     - 23,651
     - 1,388 x 1,388
     - 41,446
     - 6,921 / 0 (15)
     - 0 / 0
     - 0.784 / 4.705
     - 0.227 / 0.185
     - 150
   * - ``fault_mgr``
     - d9b839a
     - 27,778
     - 1,385 x 1,385
     - 32,366
     - 2,985 / 0 (11)
     - 0 / 0
     - 1.409 / 4.733
     - 0.200 / 0.177
     - 76
   * - ``port_sel``
     - 8400d63
     - 32,092
     - 1,387 x 1,387
     - 34,456
     - 5,453 / 0 (9)
     - 0 / 0
     - 1.930 / 5.006
     - 0.168 / 0.193
     - 178
   * - ``mac``
     - d9b839a
     - 13,609
     - 890 x 890
     - 19,226
     - 3,322 / 0 (12)
     - 0 / 0
     - 1.763 / 2.106
     - 0.231 / 0.182
     - 66
   * - ``tc``
     - a6cb989
     - 22,184
     - 1,300 x 1,300
     - 27,306
     - 5,194 / 0 (7)
     - 0 / 0
     - 0.705 / 4.015
     - 0.196 / 0.168
     - 35
   * - ``host_tx``
     - 0d98e0e
     - 6,801
     - 1,100 x 1,000
     - 10,352
     - 2,990 / 0 (7)
     - 0 / 0
     - 1.198 / 5.581
     - 0.211 / 0.157
     - 20
   * - ``host_rx``
     - 0d98e0e
     - 8,562
     - 1,100 x 1,000
     - 12,303
     - 5,724 / 0 (7)
     - 0 / 0
     - 1.521 / 5.592
     - 0.139 / 0.170
     - 32

The transparent clock unit passed on its first layout, with its two
1024 x 16 macros placed by the flow in a die of 1,300 x 1,300 um. Its worst
setup path at the slow corner (0.705 ns) runs from the ``tod_epoch`` input
through the step check of the selection cycle to the ``m_fwd_valid`` output,
a path from port to port with the SDC's input and output delays at its
ends. MAC TX registers the forwarded frame's egress time at selection,
because a combinational path from the ``tod`` input to the
``fwd_egress_ts`` output misses setup at the slow corner (by 0.127 ns in
the ``mac`` layout of revision 15e61e8).

The SFD toggle and DDMTD sampler figures are worked out by sign-off from
the routed paths of the layouts in the table above, for ``dmtd`` from
``syn/pnr.sh dmtd`` on revision 0cd3369 and for ``mac`` from ``syn/pnr.sh
mac`` on revision d9b839a. All figures are in ns.

.. list-table::
   :header-rows: 1

   * - unit
     - figure
     - slow
     - fast
     - limit
   * - ``dmtd``
     - ``dmtd_leg``
     - 0.206
     - 0.099
     - 0.4
   * - ``dmtd``
     - ``dmtd_skew``
     - 0.015
     - 0.010
     - 0.1
   * - ``mac``
     - ``toggle``
     - 0.294
     - 0.108
     - 2.5

Each of the three checks was seen to fail. On copies of the ``dmtd`` and
``mac`` layouts above we added delay to one routed net arc in the sign-off
timer (``set_assigned_delay -net`` appended to a copy of the SDC) and ran
``syn/pnr.sh <unit> --check`` again. Each figure moved by the added delay,
to within 2 ps, and the check failed and named the figure.

.. list-table::
   :header-rows: 1

   * - figure
     - arc slowed
     - added
     - figure, slow / fast
     - ``pnr.sh``
   * - ``dmtd_leg``
     - channel 1 sampler D input
     - 0.8
     - 0.597 / 0.702
     - fails at both corners
   * - ``dmtd_leg``
     - channel 0 sampler D input
     - 0.1
     - 0.305 / 0.199
     - passes
   * - ``dmtd_skew``
     - clock leaf to channel 0 sampler
     - 0.2
     - 0.214 / 0.209
     - fails at both corners
   * - ``dmtd_skew``
     - clock leaf to channel 0 sampler
     - 0.05
     - 0.064 / 0.059
     - passes
   * - ``toggle``
     - toggle to rising-edge sampler D input
     - 2.5
     - 2.794 / 2.607
     - fails at both corners, and on setup

The SDC bounds the toggle path at 2.5 ns too, and that bound also pays for
the clock uncertainty and the sampler's setup time, so setup slack goes
negative from a toggle figure of about 2.06 ns at the slow corner. The
toggle figure is therefore never the first check to fail. We keep it because
it is worked out from the routed path alone and does not rest on the options
of the SDC.

Congestion
~~~~~~~~~~

With the platform's layer adjustment of 0.05 the global router reported no
overflow on the large units, yet detailed routing of ``ptp``, ``regs``,
``fault_mgr``, ``port_sel`` and ``delay`` started its second pass with 5,000
to 10,000 violations, and none of those runs got through detailed routing in
the time it was given (``ptp`` was stopped after 1 hour 43 minutes in its
third pass with 5,872 violations, the others after up to 3 hours 9 minutes).
A uniform adjustment of 0.25 with a place density of 0.50 did not help:
``ptp`` still ended the first pass with 9,514 violations, three quarters of
them shorts and spacing on Metal2, and the global routes put 97 % of the wire
on Metal2 and Metal3.

``syn/fastroute.tcl`` now holds back half of Metal2 and 30 % of Metal3, and
placement spreads the cells at a density of 0.40 in a core of 30 %
utilization (0.30 and 22 % for the register file). The global router then
uses the layers as below (demand as a share of the derated resource, from
``5_1_grt.log``), still without overflow:

.. list-table::
   :header-rows: 1

   * - unit
     - Metal2
     - Metal3
     - Metal4
     - Metal5
     - violations after each pass of detailed routing, and after each pass
       of the routing that follows an antenna repair
   * - ``ptp``
     - 36.6 %
     - 25.1 %
     - 3.4 %
     - 0.2 %
     - 6,682, 1,349, 989, 27, 0, 156, 21, 21, 0
   * - ``regs``
     - 59.0 %
     - 51.9 %
     - 22.0 %
     - 4.1 %
     - 11,320, 3,027, 2,035, 20, 0, 952, 151, 109, 0, 57, 2, 1, 0
   * - ``fault_mgr``
     - 33.7 %
     - 23.5 %
     - 3.1 %
     - 0.4 %
     - 5,520, 973, 551, 2, 0, 41, 21, 7, 0
   * - ``port_sel``
     - 43.6 %
     - 32.5 %
     - 11.4 %
     - 3.2 %
     - 9,175, 2,676, 1,984, 17, 3, 3, 0, 134, 23, 9, 0, 127, 1, 0
   * - ``delay``
     - 36.6 %
     - 25.3 %
     - 6.4 %
     - 1.4 %
     - 8,748, 2,053, 1,488, 6, 0, 116, 5, 5, 0, 0, 0, 0, 5, 0

The first pass still leaves 5,500 to 11,300 violations, but the following
passes now clear them within four to seven, and the antenna repair adds a
few that the router clears again. In the
detailed routes of ``ptp`` after its first pass, 92 % of the wire is still
on Metal2 and Metal3 (601,842 and 666,567 um of 1,374,715 um), so the
settings spread the wiring over more tracks rather than lifting it to the
upper layers.

Hold after routing
~~~~~~~~~~~~~~~~~~

The flow repairs hold twice, after clock tree synthesis and after global
routing. This version of the flow has no repair after detailed routing, only
a hook for a user script there. Both repairs time the design on estimated
parasitics. After clock tree synthesis the estimate comes from Steiner trees
of the placement with one resistance and capacitance per um for clock nets
and one for signal nets (``set_wire_rc``). After global routing it comes from
the global routes with a resistance and capacitance per um for each layer and
a resistance per via (``set_layer_rc``). The sign-off times the routed design
on what OpenRCX extracts. Where launch and capture clocks take different
routes, the hold slack that the repair leaves only survives routing if the
estimate and the extraction agree on the clock.

With the platform's values (its ``setRC.tcl``) they did not. ``syn/rc_fit.py``
reads a routed layout and its SPEF, measures every net's wire length on each
layer and its via cuts, and finds by least squares the resistance per um and
per cut that give each net's total extracted resistance, and the capacitance
per um that gives its total capacitance. Over the 5,153 routed nets of
``dmtd`` it gives:

.. list-table::
   :header-rows: 1

   * - layer
     - routed length, um
     - resistance, platform
     - resistance, OpenRCX
     - capacitance, platform
     - capacitance, OpenRCX
   * - Metal2
     - 63,209
     - 2.54 ohm/um
     - 0.44 ohm/um
     - 0.169 fF/um
     - 0.137 fF/um
   * - Metal3
     - 63,389
     - 1.54 ohm/um
     - 0.44 ohm/um
     - 0.183 fF/um
     - 0.158 fF/um
   * - Metal4
     - 4,318
     - 0.63 ohm/um
     - 0.44 ohm/um
     - 0.166 fF/um
     - 0.113 fF/um
   * - Metal5
     - 449
     - 0.68 ohm/um
     - 0.44 ohm/um
     - 0.086 fF/um
     - 0.108 fF/um
   * - Via1 to Via4
     - 30,428 cuts
     - 2 ohm
     - 20 ohm
     -
     -

The resistance of 99 % of the nets is within 1.4 % of these figures,
because OpenRCX takes one resistance per um for each layer and the cut
resistance of the tech LEF. The platform has the wires 1.4 to 5.8 times too
resistive and the vias 10 times too little. A short net with many vias comes
out about right in total, but a long clock net is mostly wire and comes out
far too slow. The capacitance scatters more from net to net (a median error
of 7 % on the 91 nets longer than 200 um) and depends on the wiring density.
The same fit over the 12,303 nets of ``host_rx`` gives 0.136, 0.192, 0.159
and 0.168 fF/um for Metal2 to Metal5, and the same resistances.

``syn/layer_rc.tcl`` holds the fitted values of ``dmtd``, and
``syn/config.mk`` hands it to the flow through ``LAYER_PARASITICS_FILE``.
Metal1 and the top metals carry no signal routes and keep the platform's
values. The placement estimate has no vias and measures Steiner trees, which
are shorter than the routes, so it gets 0.75 ohm/um instead of the wire's
0.44. At that value the estimated clock latency over the clock pins is on
average 1 ps (``dmtd``) and 21 ps (``host_rx``) later than the extracted
one, where 0.44 ohm/um puts it 10 and 35 ps early and 1.0 ohm/um 11 and
66 ps late. Its capacitance is the extracted average per um
of ``dmtd``, 0.13 fF/um on clock and 0.15 fF/um on signal nets.

The table compares the clock arrival at the 2,209 clock pins of registers
and macros in ``host_rx`` as laid out with the fitted values. The same
database is timed with each set of parasitics, the placement estimate on the
database after clock tree synthesis, and the error is the estimate minus the
extraction, in ns.

.. list-table::
   :header-rows: 1

   * - parasitics
     - mean latency, slow
     - error mean / max, slow
     - mean latency, fast
     - error mean / max, fast
   * - OpenRCX, as in the sign-off
     - 0.823
     -
     - 0.422
     -
   * - placement, platform values
     - 1.185
     - 0.362 / 0.424
     - 0.741
     - 0.320 / 0.377
   * - placement, fitted values
     - 0.843
     - 0.021 / 0.036
     - 0.443
     - 0.021 / 0.037
   * - global routes, platform values
     - 1.174
     - 0.351 / 0.412
     - 0.714
     - 0.292 / 0.348
   * - global routes, fitted values
     - 0.843
     - 0.020 / 0.033
     - 0.430
     - 0.009 / 0.021

At the slow corner the platform's global-route estimate also had the clock
late in ``servo`` (865 um die), by 226 ps on average and 260 ps at most, and
in ``dmtd`` (468 um die) by 85 ps and 106 ps. With the fitted values the
errors are 30 ps and 48 ps in ``servo`` and 10 ps and 18 ps in ``dmtd``.

The failing ``host_rx`` layout of release 1.0 shows what the error did. Clock tree synthesis
gives the clock pins of the SRAM macros their own branch of delay buffers,
balanced against the register tree on the estimate. The macro needs its
``A_DIN`` inputs held for about 0.96 ns after the clock at the slow corner.
With the platform's values the estimate had the register tree 0.36 ns later
than the macro branch, and the hold repair counted on that skew. After
routing both arrive at 0.93 ns, and the path from
``g_port[1].queue.low_reg[8]`` to ``A_DIN[8]`` of the port 1 macro ended at
-0.260 ns (slow) and -0.035 ns (fast). With the fitted values the repair sees
the real skew. It inserted 688 hold buffers after clock tree synthesis (347
before) and 11 after global routing, and the sign-off finds 0.139 ns (slow)
and 0.170 ns (fast) of hold slack. The rest of the difference from the
0.2 ns target is in the data paths. Because the capacitance of ``dmtd`` is
lower than that of ``host_rx``, the global-route estimate has the data at
the SRAM inputs 80 ps early on average at the slow corner, and the worst
hold slack there is 0.189 ns in the estimate and 0.139 ns after routing.

Output ports are checked against the ideal clock at the port, so only the
launch clock has latency there, and the same error showed as thin
fast-corner hold at the ports of every unit (``servo`` ended 14 ps short
with the platform's values). ``pnr.sh`` still runs the flow with
``SQ_OUTPUT_HOLD_GUARD=0.3``, so that ``syn/constraint.sdc`` asks for 0.8 ns
of hold at every output port during the flow instead of 0.5 ns. The sign-off
runs without the variable and checks the 0.5 ns of the requirement.

Gate-level checks
-----------------

``make gate`` runs two checks on synthesized netlists, with the files in
``dv/gate/``.

``make gate-reset`` (``dv/gate/run_gate_reset.sh``) takes the netlist of the
OC top with the product parameters, as ``make synth`` leaves it, and runs it
in Icarus Verilog with ``-gno-specify``, the PDK's cell models and the SRAM
macro's functional model. Every flop starts at X. The testbench
``sq_gate_reset_tb.v`` runs the three clocks (``clk_ref`` and ``clk_rx`` at
16 ns, a quarter cycle apart, and ``clk_dmtd`` at 16.001 ns) and follows
the power-up rule at its minimum: ``rst_por`` and every domain reset are
held together for 8 ``clk_dmtd`` cycles, ``rst_por`` is released, and the
domain resets follow 4 cycles later. It checks that:

* the control outputs are unknown before the first clock edge, so the test
  really starts from X,
* in the last reset cycle ``s_axis_tready``, ``m_axis_tvalid`` and
  ``s_apb_pready`` are low and every control output is known,
* for 256 ``clk_ref`` cycles after reset every control output stays known,
  and the RX stream word is known whenever ``m_axis_tvalid`` is high,
* ``ID`` reads 0x53510100, ``BUILD`` reads 0x00000E01 (one port, DDMTD divisor
  2^14), and a word written to ``TOD_SET_SEC_LO`` reads back.

The control outputs are ``serdes_tx_data``, ``serdes_rx_bitslip``, the six
DAC lines, ``pps_out``, ``s_apb_pready``, ``s_apb_pslverr``, ``irq``,
``s_axis_tready`` and ``m_axis_tvalid``. The APB read data and the RX stream
word count only while ``s_apb_pready`` or ``m_axis_tvalid`` is high.

.. list-table::
   :header-rows: 1

   * - check
     - netlist
     - result
   * - ``make gate-reset``
     - OC, product parameters
     - passes, 24 s on the netlist of ``make synth``
   * - ``make gate-sim``
     - OC, test parameters
     - both tests pass, 20 minutes with synthesis and two build jobs

Both rows come from revision 616a03e, whose RTL later commits change only
in bound files, run beside one unit layout and ``make synth``. The testbench
takes PSLVERR with the read data at the edge that completes the transfer,
as APB samples it, for the reads and for the write. At the falling edge
after that edge the register block already answers with PSLVERR, because an
access phase without a setup phase of its own is refused.

Gate-level test
~~~~~~~~~~~~~~~

``make gate-sim`` (``dv/gate/gate_sim.py``) runs two top-level tests of the
ordinary clock on a netlist in Verilator. They run in the top-level
testbench ``sq_tb_top`` with the cocotb code and seed of ``make test``:

* ``test_oc_slave_lock`` locks the block to the model master from a cold
  start and checks the PPS error over 64 Sync intervals, the measured delay,
  the Delay_Req stream and the event log,
* ``test_oc_master_l2`` runs the block as master over Ethernet and checks
  every Sync, Follow_Up, Delay_Resp and Announce against the model and with
  tshark.

The tests need the parameters of the test build (Sync every 4,096 cycles,
DDMTD divisor 2^8), so the netlist comes from a third design, ``oc_test``.
It is the OC top synthesized from ``rtl/sq_ptp_test.f`` with ``NUM_PORTS`` 1
by the stock flow, hierarchically like the other tops, and the script runs
that synthesis first when the netlist is out of date. Verilator takes no
UDPs, so the cells come from their Liberty functions, written out by Yosys
(``read_liberty`` and ``write_verilog``). The SRAM macros use the PDK's
functional model. The testbench passes its parameters to the netlist, which
has none, so that warning is switched off. The bound checkers and the
coverage of ``make test`` attach to RTL modules and are left out. The checks
of the tests themselves are the same.

cocotb's Verilator runner adds ``--public-flat-rw``, which keeps every net
of the netlist as a VPI variable. With it Verilator wrote 1,181 C++ files,
and the build had not finished after 40 minutes with two compile jobs. The
script therefore passes ``--no-public-flat-rw`` after it, and
``dv/gate/sq_gate_public.vlt`` makes only the signals of ``sq_tb_top``
public. The plant, SerDes and DAC models below it mark the signals the tests
use in their own source. Verilator can then optimize the netlist like any
other design and writes about a hundred files (110 in the run below), which
are compiled with four jobs unless ``SQ_GATE_JOBS`` says otherwise.

The script fails if the netlist is missing, on any synthesis or build
error, on a failed or skipped test, and when the build and the tests take
longer than an hour (``SQ_GATE_TIME_LIMIT``, in seconds). It writes its
times to ``build/gate_oc_test/gate_figures.json``.

One run of ``make gate-sim`` on the OC test build, from revision 616a03e,
with two build jobs (``SQ_GATE_JOBS=2``) on a machine of eight cores at a
load of about 7, beside ``make synth`` and one layout run. Its slave test holds
the seconds rollover (at 4.0 ms) and the master's sequenceId wrap (at 4.3 ms):

.. list-table::
   :header-rows: 1

   * - step
     - result
   * - synthesis of ``oc_test``
     - 5.2 minutes
   * - Verilator, netlist to C++
     - 5.2 minutes, 111 files
   * - C++ compile, two jobs
     - 7.3 minutes
   * - ``test_oc_master_l2``
     - passes, 98,925 cycles in 38 s (2,624 cycles/s), 20 packets, worst
       t4 error 29 ps
   * - ``test_oc_slave_lock``
     - passes, LOCKED at cycle 86,483, PPS error 12.2 ps mean and
       31.3 ps RMS over 65 edges, 348,838 cycles in 118 s (2,952 cycles/s)
   * - whole target
     - 20 minutes

The same two tests on the RTL, in the ``top_oc_slave`` and
``top_oc_master`` groups of ``make test``, give the same
lock cycle, PPS mean and RMS, edge count and worst t4 error, to the last
digit written. Both runs use the cocotb seed 20261 and the tests' own seeds, the
same testbench and parameters, and the plant's first half period from the
DAC's power-up code, so they are expected to agree. The netlist simulates
about eight times slower than the RTL.

What was not run
----------------

Layout was run unit by unit, and neither whole top was laid out. Every
unit whose RTL, constraints or sign-off changed was laid out again and
passes, ``ptp`` on the RTL of revision 616a03e and the others on that of
47ba21d, and the other units keep their earlier layouts. ``make pnr`` itself, one pass over the whole list, was not run.

The fitted wire RC was measured on ``dmtd`` and checked on ``host_rx`` and
``servo`` only. The sign-off has no LVS and no KLayout DRC, and its antenna
check is the router's own (``check_antennas``).

Only two top-level tests run on a netlist, and only on the OC test build.
The netlist is simulated without delays and in two states, with every flop
starting at zero, so ``make gate-sim`` says nothing about timing or about
reset from X, which ``make gate-reset`` checks.

The whole tops are timed from their netlist only, with wire-load estimates
and ideal clocks, and only for setup at the slow corner. Hold and the fast
corner are checked only in the unit layouts. The layout checks are those of
``pnr.sh``. The flow's IR drop analysis was skipped (no supply voltages are
set).
