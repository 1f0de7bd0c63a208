=======================================================
usher-demod implementation flow and gate-level checks
=======================================================

The blocks are implemented on IHP SG13G2 with the stock OpenROAD-flow-scripts (ORFS) flow.
None of this is part of CI. ``make synth`` stops after synthesis of usher_demod and times
the netlist at the slow corner; ``make pnr`` takes usher_demod and usher_mod to a routed,
extracted layout and checks it at both corners; the gate-level targets simulate the
netlists in Icarus and measure the power acceptance of use case 4 on the routed one.

.. contents::
   :local:

Files
=====

===============================  ==========================================================
file                             contents
===============================  ==========================================================
flow/config.mk                   ORFS settings of usher_demod (table below)
flow/constraint.sdc              clock and port constraints of usher_demod
flow/usher_mod/                  ORFS settings and constraints of usher_mod (doc/usher_mod.rst)
flow/pdn.tcl                     power grid: the platform grid plus Metal5 straps on the SRAM macro
flow/synth_report.tcl            slow-corner report on the synthesized netlist (OpenROAD Tcl)
flow/pnr_report.tcl              sign-off figures of a routed block at both corners
flow/check_pnr.py                judges the sign-off figures and the router's reports
flow/power.tcl                   OpenSTA power of the routed usher_demod from two VCD files
flow/flow.mk                     the ``synth`` and ``pnr`` targets
tests/gls/gls.mk                 the ``gls-synth``, ``gls-routed``, ``gls-xprop`` and ``power``
                                 targets
tests/gls/usher_demod_gls.sv     the RTL's parameters and ports around a netlist
tests/gls/gls_xcheck.sv          checks the control outputs for X after reset
tests/gls/tb_gls_xprop.sv        reset from an unknown state with unknown inputs
tests/gls/gls_power_window.sv    the VCD window of a power run
tests/gls/gls_mod.mk             the ``gls-mod`` targets of usher_mod
tests/gls/usher_mod_gls.sv       usher_mod's parameters and ports around its netlist
tests/gls/gls_mod_xcheck.sv      checks usher_mod's control outputs and samples for X
tests/gls/tb_gls_mod_xprop.sv    usher_mod reset from an unknown state, then a start
tests/gls/gen_gls_mod.py         usher_mod's gate-level vectors, from its cycle model
tests/cases/gls_*.json           the gate-level scenarios (smoke, power_eight, power_one)
===============================  ==========================================================

How to run
==========

::

   export FLOW_HOME=<OpenROAD-flow-scripts>/flow
   export PDK_ROOT=<folder that holds ihp-sg13g2>
   make synth                  # usher_demod: synthesis and its slow-corner report
   make pnr                    # both blocks: pnr-demod, then pnr-mod
   make gls-synth gls-routed gls-xprop power     # after make pnr
   make gls-mod                # usher_mod, after make pnr-mod

Everything the flow writes lands under ``$(BUILD)/flow`` (``build/flow`` unless ``BUILD``
is given), one results, reports and logs folder per block; the gate-level builds and
VCD files go to ``$(BUILD)/gls``, the run logs and verdicts to ``$(BUILD)/results``. The
flow runs with ``FLOW_CORES`` = 3 threads unless told otherwise, and Yosys with
``TMPDIR=/tmp``, because its ABC step can hang with a temporary folder elsewhere.

ORFS rebuilds on its own only when a file of VERILOG_FILES changes. A stamp per block
starts its flow from scratch when an RTL or include file, its file list, its config.mk,
its constraints or (for usher_demod) flow/pdn.tcl is newer than the last run.

``make pnr-check-demod`` and ``make pnr-check-mod`` repeat the checks on the reports of the
last flow run without running the flow.

make synth
==========

1. ``synth``: Yosys with the slang front end reads the files of ``rtl/usher_demod.f``
   with ``USHER_IMPL`` defined, maps to the SG13G2 cells and writes ``1_synth.odb``.
2. ``run RUN_SCRIPT=flow/synth_report.tcl``: OpenROAD reads the slow-corner Liberty files
   (standard cells and SRAM macro, 1.08 V, 125 C), the netlist and the SDC, and writes
   ``usher_synth_report.txt`` in the block's reports folder.

The target fails if synthesis fails, if a Liberty file, the netlist or the SDC is missing,
if ``check_setup`` finds an unconstrained port, endpoint, clock or a combinational loop,
if the netlist has no SRAM macro, or if a report section comes out empty. It ends with::

   FIGURE synth_cells count=<instances in the netlist>
   FIGURE synth_srams count=<SRAM macros>
   FIGURE synth_setup_slack_ns corner=slow wns=<worst setup slack> tns=<total negative slack>

Reset paths are left out of the slack figure by this report alone: before placement the
``rst`` net has no buffer tree. The script prints the worst ``rst`` slack on its own line.
``make pnr`` times ``rst`` like every other input.

make pnr
========

For each block, ``pnr-demod`` and ``pnr-mod`` run the ORFS ``finish`` target (synthesis,
floorplan with the SRAM macro and its power straps, placement, clock tree, global and
detailed routing with the flow's timing repair, fill, parasitic extraction with the
platform's OpenRCX rules), then two checks:

1. ``flow/pnr_report.tcl`` (OpenROAD, through the ORFS ``run`` target) reads the routed
   database ``6_final.odb``, ``6_final.sdc`` and the extracted ``6_final.spef``, defines
   the slow corner (1.08 V, 125 C) and the fast corner (1.32 V, -40 C for the standard
   cells, -55 C for the SRAM macro, the nearest the PDK has), propagates the clock through
   the routed clock tree and gates, and writes ``usher_pnr_report.txt``: ``check_setup``,
   a timed path from every input and to every output, worst setup and hold slack and the
   count of failing endpoints per corner with the worst path's ends, the worst hold slack
   of the paths from the inputs and of those to the outputs per corner with their ends, slew and capacitance
   violations, signal nets without wires, cell, flop, clock-gate and macro counts and
   areas. ``usher_pnr_paths.txt`` beside it holds the worst setup and hold path of each
   corner in full. A missing input stops the script and leaves no report.
2. ``flow/check_pnr.py`` reads that report, the router's ``5_route_drc.rpt`` and its
   metrics (``5_2_route.json``), and fails on a missing file, a missing or unread line,
   a ``check_setup`` issue, a port without a timed path, an unrouted net, a slew or
   capacitance violation, a router DRC violation, or negative setup or hold slack (or a
   failing endpoint) at either corner, the port paths' hold included. It prints::

      FIGURE pnr_setup_slack_ns design=<block> corner=<slow|fast> ws=<ns> failing=<count>
      FIGURE pnr_hold_slack_ns design=<block> corner=<slow|fast> ws=<ns> failing=<count>
      FIGURE pnr_port_hold_slack_ns design=<block> ports=<input|output> corner=<slow|fast> ws=<ns>
      FIGURE pnr_cells design=<block> cells=... flops=... clock_gates=... srams=...
             cell_area_um2=... sram_area_um2=... die_area_um2=...
      FIGURE pnr_route design=<block> drc_errors=... unrouted_nets=...
             antenna_violating_nets=...

``make pnr`` runs both blocks with ``make -k`` and fails if either fails. Cells are logic
instances (fill and decap cells left out); an output tied to a constant cell (the top
channel-number bit at CHANNELS = 8) has no timed path and is listed as constant, not as
unconstrained.

Not part of the check: antenna violations after routing are printed (the flow repairs
them with diodes) but do not fail it; KLayout DRC and LVS (the ORFS ``drc`` and ``lvs``
targets) are not run; both corners use the one extraction corner the platform has; the
typical corner is not timed.

Settings
--------

flow/config.mk, at the default parameters (CHANNELS = 8):

======================  ==================================================================
setting                 value
======================  ==================================================================
PLATFORM                ihp-sg13g2
DESIGN_NAME             usher_demod
VERILOG_FILES           the files of rtl/usher_demod.f; include folder rtl
VERILOG_DEFINES         ``-DUSHER_IMPL``: usher_ram_1p instantiates
                        RM_IHPSG13_1P_4096x16_c3_bm_bist, usher_clock_gate instantiates
                        sg13g2_lgcp_1
SYNTH_HDL_FRONTEND      slang
SYNTH_ARGS              ``-noabc``: gates are mapped only by the flow's timing-driven
                        ABC step (period target, Kogge-Stone carry map)
CORNERS                 slow fast
ADDITIONAL_LEFS, _GDS   the SRAM macro's LEF and GDS from the PDK
ADDITIONAL_*_LIBS       macro Liberty: slow 1.08 V 125 C, typical 1.20 V 25 C (Yosys maps
                        with the typical libraries), fast 1.32 V -55 C
DIE_AREA, CORE_AREA     1500 x 1500 um, core 20 um inside (the power ring needs it): about
                        1.05 mm2 of cells, macro and macro halo stay under half the core,
                        below the platform's placement density of 65 %
PDN_TCL                 flow/pdn.tcl
======================  ==================================================================

flow/constraint.sdc:

* ``clk``: 12.5 ns (80 MHz), ideal before the clock tree, propagated after it.
* Maximum input and output delays of 3.75 ns (30 % of the period) on every port but
  ``clk``: the budget of the logic outside. Every output comes straight from a register and
  every input reaches a register through a few gates, so the block needs far less than the
  70 % it keeps. Inputs are driven by ``sg13g2_buf_4``, outputs load 10 fF.
* Minimum delays for hold at the ports: 0 ns on the inputs (the earliest an input can
  change is a flop beside the port on a short wire, right after the clock edge) and
  -0.1 ns on the outputs (the flop that captures an output outside may need up to 0.1 ns
  of hold). Without ``-min`` SDC takes the 3.75 ns as the minimum too, and hold at the
  ports would pass whatever the clock tree. Integration rule: an input must not change
  earlier than 0 ns after the clock edge at the block's ``clk`` pin, and a capturing flop
  outside must need no more than 0.1 ns of hold, both measured against the same clock
  edge at the block's ``clk`` pin.
* No timing exception. ``rst`` is synchronous and timed like any input.

Gate-level simulation
=====================

The netlists are ``1_2_yosys.v`` (synthesized) and ``6_final.v`` (routed, without fill
and decap cells) of the usher_demod flow folder. Icarus (``iverilog -g2012``) compiles
them with the library's cell models (``libs.ref/sg13g2_stdcell/verilog``) and the SRAM
macro's model (``libs.ref/sg13g2_sram/verilog``, its ``FUNCTIONAL`` body), with
``-gno-specify``: cells have zero delay and no timing check runs, so these runs check
function and reset, not timing (that is ``make pnr``'s).

The netlist's top module is renamed ``usher_demod_netlist`` in the build folder, and
``tests/gls/usher_demod_gls.sv`` wraps it under the RTL's name, parameters and ports, so
that the RTL testbench ``tests/top/tb_top.sv`` runs on it unchanged; a parameter other than
the default stops elaboration. ``gls_xcheck`` runs beside the testbench as a second top
level and stops the run if any control output (s_smp_ready, s_cfg_ready, m_frm_valid,
m_frm_first, m_frm_last, m_frm_sum_ok, err_input, err_overrun, lock, m_sts_valid) is X
at a rising edge with ``rst`` low after the first reset.

================  ===============================================================================
target            run
================  ===============================================================================
gls-synth         tb_top with ``tests/cases/gls_smoke.json`` on the synthesized netlist: one
                  channel at 64 kbit/s in slot 0 of an 8-slot multiplexer, until it locks and
                  a frame matches the model (about 210,000 cycles); the scoreboard,
                  protocol monitor and X check as in the RTL runs
gls-routed        the same on the routed netlist
gls-xprop         ``tb_gls_xprop`` on both netlists: every register and the SRAM start at X,
                  every input but clk and rst is X through 8 reset cycles and idle after
                  them; the X check runs for 260 cycles, the bench itself checks that the
                  outputs are known from the first edge after reset, and both ready outputs
                  must be high 4 cycles after reset
================  ===============================================================================

Each run's log and verdict go to ``$(BUILD)/results/gls_<name>.log`` and ``.status`` (the
verdict rules of ``make test``: exit status 0, a PASS line and no FAIL line), and the
target fails unless the verdict is PASS.

Icarus simulates this netlist slowly. On the shared 8-core machine of the measurements
below, gls_smoke (one sample every 8 cycles) ran at 230 to 930 cycles a second, by load, and
the eight-channel power run on the synthesized netlist (one sample every 2 cycles, VCD open
for half of it) at about 100: 7 minutes for its 40,000 cycles, under a minute for the
one-channel run. That is why the gate-level smoke scenario has one channel and no other
top-level scenario runs at gate level; the run limit is ``GLS_TIMEOUT`` = 3 hours.
The checkers bound into the RTL (tests/checkers/) do not run: they name RTL registers and
Icarus has no ``bind``.

usher_mod
---------

``make gls-mod`` runs the four targets below with ``make -k`` and fails if any fails. The
netlists are ``1_2_yosys.v`` and ``6_final.v`` of the usher_mod flow folder, as ``make
pnr-mod`` leaves them (a missing one is a FAIL that names it), compiled as above with the
model of its SRAM macro, RM_IHPSG13_1P_256x16_c2_bm_bist. ``tests/gls/usher_mod_gls.sv``
wraps the renamed netlist (``usher_mod_netlist``) under the RTL's name, parameters and
ports, so that the block's top-level bench ``tests/mod/tb_mod.sv`` runs on it unchanged.
``gls_mod_xcheck`` runs beside each bench and stops the run if a control output (every
valid and ready output, ``active`` and the three sticky flags: s_cfg_ready, s_dat_ready,
m_smp_valid, active, err_cfg, err_underrun, err_late) is X at a rising edge with ``rst``
low after the first reset, or ``m_smp_data`` is X while ``m_smp_valid`` is high.

=====================  ==========================================================================
target                 run
=====================  ==========================================================================
gls-mod-synth          tb_mod on the synthesized netlist with the vectors of
                       ``tests/gls/gen_gls_mod.py`` (seed ``gls-mod``): the inputs and the
                       cycle model's outputs of 520,992 cycles at the default parameters, every
                       output the model defines compared in every cycle. 64 kbit/s, one data
                       word per frame; five frames sent in full (three of s_dat words, the
                       second with sink stalls and err_late, one idle frame with err_underrun,
                       one PRBS-23 frame, inverted, at a clipping gain), then a rejected write
                       (err_cfg), two PRBS-15 starts and a reset in operation between them
gls-mod-routed         the same on the routed netlist
gls-mod-xprop-synth    ``tb_gls_mod_xprop`` on the synthesized netlist: every register and the
                       SRAM start at X, every input but clk and rst is X through 8 reset
                       cycles and idle after them; the bench checks that the control outputs
                       are known from the last reset edge on and at their reset values, that
                       both ready outputs are high 4 cycles after reset, and that a PRBS-15
                       start then gives 320 known samples with ``active`` high and no flag set
gls-mod-xprop-routed   the same on the routed netlist
=====================  ==========================================================================

The logs and verdicts are ``$(BUILD)/results/gls_mod_synth``, ``gls_mod_routed``,
``gls_mod_xprop_synth`` and ``gls_mod_xprop_routed``; the builds go to ``$(BUILD)/gls_mod``.
The usher_mod netlist is small: on the loaded machine Icarus ran the vectors in 43 to 110 s
on the synthesized netlist and 53 s on the routed one (about 5,000 to 12,000 cycles a
second); the run limit ``GLS_MOD_TIMEOUT`` is 2 hours. The bound usher_mod checker does not
run, for the reasons above.

Power acceptance (make power)
=============================

Use case 4: with one of eight channels enabled, the routed netlist's power is at most
40 % of the all-enabled figure.

1. Two runs of tb_top on the routed netlist with the same stimulus: eight links at
   64 kbit/s on the steady 16-slot multiplexer of the use case (each channel every 16
   cycles, 5 MS/s), ``tests/cases/gls_power_eight.json`` with all eight channels enabled
   and ``gls_power_one.json`` with channels 1 to 7 written with enable 0, so that their
   samples still arrive and are dropped as a disabled channel's. Both runs make the same
   eight cfg writes before the first sample, so every sample takes the same cycle in both.
2. ``gls_power_window`` dumps the netlist's activity (VCD, every net and cell pin) from
   cycle 20,000 to cycle 40,000 of each run, then ends the run, and reports the samples
   taken in the window and the sum of their (cycle, channel) slots. ``make power`` fails
   unless both runs report the same figures: same length, same multiplexer load, same
   cycles.
3. ``flow/power.tcl`` (OpenROAD's OpenSTA, through the ORFS ``run`` target) reads the
   typical-corner Liberty files (1.2 V, 25 C), ``6_final.odb``, ``6_final.sdc`` and
   ``6_final.spef``, and for each VCD runs ``read_vcd`` and the design power of
   ``report_power``. ``usher_power_report.txt`` lists per run the groups of
   ``report_power`` (sequential, combinational, clock, macro; internal, switching,
   leakage), the power by cell kind (clock-tree buffers, clock gates, flops, SRAM, other
   logic) and by unit (instance name up to its first ``.``, or the pipeline stage of a
   ``p<n>_`` bank), the 15 largest instances, ``report_power``'s own table and the
   annotation counts. It prints ``FIGURE power_mw`` for each run and ``FIGURE
   power_ratio``, and fails on a missing input, a VCD that annotates no pin, two runs that
   annotate different pin counts, an unread report line, a pin left without VCD activity
   (it would take a default activity instead), or a ratio above 0.40. The one pin kind
   allowed without VCD activity, counted in the report, is the input of a router antenna
   diode: the database has the diodes, ``6_final.v`` leaves them out as physical-only
   cells, and the input takes the activity of its net's driver.

The window lies in the acquisition of the loops, not in LOCK: a gate-level run to LOCK
takes about 390,000 cycles at this multiplexer rate, too long for Icarus. The work per
sample (NCOs, sine table, mixer, integrators, context reads and writes, loop strobes) is
the same in SCAN as in LOCK; the frame buffer writes and the frame readout of locked
channels are missing from both runs. They add about eight times as much power to the
eight-channel run as to the one-channel run, so the measured ratio is above the ratio in
LOCK: the acceptance errs on the safe side.

Measured figures
================

usher_demod at the default parameters, this tree's RTL (with the false-alignment rule,
the timing step at mid that retards as well as advances, and the timing lock detector
with its wide timing gear) and constraints (with the port minimum delays): one ``make
pnr-demod`` run on a clone of the tree (its check printed these figures), then ``make
gls-synth gls-routed gls-xprop power`` on the netlists of that run:

==========================================  ==================================================
figure                                      value
==========================================  ==================================================
setup slack, slow / fast corner             +0.537 ns / +5.498 ns, no failing endpoint (both:
                                            s_cfg_sync_word -> the cfg store's held enable,
                                            the sync-word check after the 3.75 ns input
                                            delay)
hold slack, slow / fast corner              +0.132 ns / +0.065 ns, no failing endpoint
                                            (a write-queue entry of the frame buffer to the
                                            SRAM macro's data input)
hold slack at the ports, slow / fast        inputs +0.916 / +0.309 ns (s_cfg_valid to the
                                            issue stage's before-count), outputs +1.465 /
                                            +0.620 ns (the status output register to
                                            m_sts_agc_gain and m_sts_dropped)
router DRC errors, unrouted nets            0, 0; one antenna-violating net after the flow's
                                            antenna repair (p8_shift_reg_next[11],
                                            cumulative metal area ratio 215.75 against 200;
                                            README, known issues); the detailed router
                                            reached 0 violations after its 7th pass (18,486
                                            after the first)
cells, flops, clock gates, SRAM macros      36,517 (34,420 after synthesis), 5,589, 97, 1
                                            (RM_IHPSG13_1P_4096x16_c3_bm_bist); clock-tree
                                            synthesis placed 579 hold buffers
standard-cell area, SRAM area, die          646,948 um2, 257,609 um2, 2,250,000 um2
``gls-synth``, ``gls-routed``               PASS each: 1 frame matched the model, LOCK after
                                            249.4 bit periods (limit 496), 211,015 cycles,
                                            211,008 checked for X; 130 s and 120 s
``gls-xprop-synth``, ``-routed``            PASS each: every control output known from reset
                                            edge 1 of 8 on, 260 edges checked
``power`` (typical corner, routed           eight channels 11.970 mW (clock 4.453, sequential
parasitics, VCD of both runs)               3.868, combinational 3.621, SRAM 0.028, leakage
                                            0.078); one of eight 4.088 mW (clock 2.647,
                                            sequential 1.193, combinational 0.220); ratio
                                            0.341, limit 0.40: PASS; 112,089 pins annotated
                                            from each VCD, 23 antenna-diode pins from their
                                            nets (release 1.0: 0.329); gls runs 248 s and
                                            29 s
==========================================  ==================================================

The release 1.0 layout (old RTL, port delays of 3.75 ns as both maximum and minimum) had
setup +0.736 / +6.164 ns, hold +0.163 / +0.085 ns and 35,727 cells; its hold figures did
not cover the port paths.

In the one-channel run the clock tree and the flops outside the clock gates (the control
state of the issue stage, cfg store, frame buffer and frame out) carry most of the 4.09
mW; the datapath banks and context entries of the seven idle channels take no clock.

usher_mod at the default parameters, with the port minimum delays: one ``make pnr-mod``
run (its check printed these figures) and ``make gls-mod`` on the netlists of that run.
The run was made on a tree before the last comment edits of ``rtl/usher_mod.v`` and
``rtl/usher_mod_buffer.v`` and before the later constants of ``rtl/usher_defs.vh`` (used
by usher_demod only, the timing lock detector's among them); the flow's synthesis
(``1_2_yosys.v``) of that tree and of the tree before the timing lock detector are
byte-identical, and so are those of the tree before the timing lock detector and of
this tree; the constraints are the same, so the layout is that of the present RTL:

==========================================  ==================================================
figure                                      value
==========================================  ==================================================
setup slack, slow / fast corner             +2.784 ns / +6.443 ns, no failing endpoint
hold slack, slow / fast corner              +0.185 ns / +0.044 ns, no failing endpoint
hold slack at the ports, slow / fast        inputs +0.185 / +0.044 ns (the block's worst
                                            hold paths), outputs +1.102 / +0.426 ns
router DRC errors, unrouted nets            0, 0 (antenna-violating nets 0)
cells, flops, clock gates, SRAM macros      5,355, 319, 10, 1 (RM_IHPSG13_1P_256x16_c2_bm_bist);
                                            5,100 cells before the port minimum delays
standard-cell area, SRAM area, die          68,171 um2, 28,127 um2, 313,600 um2
``gls-mod-synth``, ``gls-mod-routed``       PASS each: 520,992 cycles, 32,506 samples and 6
                                            cfg writes as the model, 0 mismatches; 5 frames
                                            in full; 520,986 edges checked for X; 99 s, 161 s
``gls-mod-xprop-synth``, ``-routed``        PASS each: control outputs known from reset edge
                                            0 of 8 on, both ready outputs high 4 cycles after
                                            reset, 320 known samples after the start
==========================================  ==================================================

The layout settings (cell padding, the global router's capacity reserve, the hold
margin) are in flow/config.mk with their reasons; with the platform's settings the
detailed router of an earlier run was still far from clean after two passes.
