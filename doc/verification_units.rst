=========================================
usher-demod: datapath unit test plan
=========================================

The ten combinational datapath units of section 10 of the specification each have
a unit test: a module-based testbench (``tests/unit/<unit>/tb_<unit>.sv``) that replays a
vector file, and a generator (``tests/unit/<unit>/gen_<unit>.py``) that writes that file
into ``build/unit_dp/`` at test time. Expected values come from the receiver model
(``tests/model/usher_model.py``); the DCO table entries also come from floating point in
the generator, independent of the model, and the generators of the bit NCO and the bit
synchronizer write out the equations of sections 5.3 and 5.8 (the second-half flag, the
phase clamp at mid) and stop where the model differs from them. The generator of the
timing lock detector and gear takes its expected values from the equations of section 5.9
alone, written out in the generator (no model function). The RTL is never asked for an
expected value.

.. contents::
   :local:

How the tests work
==================

* A generator writes the directed corner vectors first, then thousands of random ones,
  each line a group tag, the inputs and the model's outputs, and a final ``END <count>``
  line. Each generator also checks that its directed vectors reach the corners they aim
  at (for example a frequency sum exactly on the clamp limit and one beyond it) and
  stops with an error if one is missed, so a corner cannot silently drop out.
* The testbench applies one vector per clock cycle, compares every output of the unit
  (``!==``, so an X or Z is a mismatch), counts mismatches, prints the first 20 with the
  vector's inputs (``FAIL unit_<unit>: vector ...``), and ends through the shared report
  (``tests/unit/common/tb_report.svh``) with ``PASS unit_<unit> (<parameters>, <N>
  vectors)`` and ``$finish``, or ``FAIL unit_<unit> (<parameters>, <N> vectors): <M>
  errors`` and ``$fatal`` (``(<N> vectors)`` for a unit without parameters). A file
  without its ``END`` line, an unparsed field or a count that differs from the ``END``
  line ends the run at once with ``FAIL unit_<unit>: <reason>`` and ``$fatal``. A cycle
  watchdog (``tests/unit/common/tb_clock.sv``) ends a run that stops advancing through
  the file with ``FAIL tb_<unit>.u_clock: cycle watchdog after <N> cycles`` and
  ``$fatal``.
* Each unit runs in Verilator (``--assert``, random initial state with
  ``+verilator+rand+reset+2`` and the seed *verilator-initial*) and in Icarus
  (``unit_<unit>_icarus``, default parameters). Parameter variants run in Verilator.
* Seeds are named in ``tests/cases/dp_seeds.txt``; the generators look them up by name.

Run all of them with ``make unit_dp``; ``make test`` runs them with every other test.
A single test: ``make build/results/unit_mixer.status``. Each test runs in a few seconds.

Tests
=====

=============================  ========================================  =====================
test                           parameters                                simulator
=============================  ========================================  =====================
unit_dco                       defaults                                  Verilator
unit_dco_icarus                defaults                                  Icarus
unit_dco_tw8_pw20              DCO_TABLE_W=8, PHASE_W=20,                Verilator
                               CARRIER_INC=209715
unit_dco_tw12_pw28             DCO_TABLE_W=12, PHASE_W=28,               Verilator
                               CARRIER_INC=53687091
unit_mixer, unit_mixer_icarus  defaults                                  Verilator, Icarus
unit_mixer_smp16               SMP_W=16                                  Verilator
unit_mixer_smp8, \_smp11       SMP_W=8, SMP_W=11 (the limit of 5.2)      Verilator
unit_bit_nco, \_icarus         defaults                                  Verilator, Icarus
unit_bit_nco_pw20, \_pw28      PHASE_W=20, PHASE_W=28                    Verilator
unit_integrator, \_icarus      defaults                                  Verilator, Icarus
unit_integrator_smp16          SMP_W=16                                  Verilator
unit_agc, \_icarus             defaults                                  Verilator, Icarus
unit_agc_smp8_pw20             SMP_W=8, PHASE_W=20                       Verilator
unit_agc_smp16_pw28            SMP_W=16, PHASE_W=28                      Verilator
unit_fll, \_icarus             (no parameters)                           Verilator, Icarus
unit_carrier_lock, \_icarus    (no parameters)                           Verilator, Icarus
unit_costas_loop, \_icarus     defaults                                  Verilator, Icarus
unit_costas_loop_pw20, \_pw28  PHASE_W=20, PHASE_W=28                    Verilator
unit_bit_sync, \_icarus        defaults                                  Verilator, Icarus
unit_bit_sync_pw20_smp16       PHASE_W=20, SMP_W=16                      Verilator
unit_bit_sync_pw28             PHASE_W=28                                Verilator
unit_timing_lock, \_icarus     (no parameters)                           Verilator, Icarus
=============================  ========================================  =====================

What each test covers
=====================

usher_dco (seed *dco-advance*)
   Every quarter-wave table entry against ``round(2047 sin((i + 0.5) pi / 2Q))``
   computed in floating point (the generator also stops if the model's table differs);
   sin and cos at every table phase against the rounded floating-point sine and cosine
   of ``2 pi (a + 0.5) / 2^DCO_TABLE_W``; after the sweep, the quadrant symmetries
   sin(x + pi) = -sin(x), cos(x) = sin(x + pi/2), sin(pi - x) = sin(x), cos(-x) = cos(x)
   at every phase. Phase advance: phases at and around the wrap for frequency words 0,
   +-1, +-255..257, +-FREQ_LIMIT and the extremes of FREQ_W, then 6,000 random.

usher_mixer (seeds *mixer*, *mixer-ties*)
   Every pair of extreme samples (both ends of SMP_W, -1, 0, 1) and DCO values
   (+-2047, +-2046, +-1024, +-1, 0); 2,000 exact rounding ties, where both products are
   odd multiples of 1024; 6,000 random; 200 vectors at the limit of 5.2 (x =
   -2^(SMP_W-1) and x + 1 against DCO values around +-2047, among them -2047, -2044 and
   +2047), each also checked against the formula in exact fractions. Below SMP_W = 12 the
   run fails unless the limit acts on both I and Q.

usher_bit_nco (seeds *bit-nco*, *bit-nco-crossing*)
   For BIT_RATE_MIN, BIT_RATE_MAX and words between, and rate adjustments 0, +-1,
   +-255..257, +-RATE_LIMIT and the extremes of RATE_W: phases landing one below, on and
   one past the half-bit crossing and the carry, and phases already past the half, each
   with bit_second_half 0 and 1. The second-half flag, for those five words with
   adjustments 0 and +-RATE_LIMIT: a mid sets it; with the flag set, a crossing
   of the half turn from below (the bit retarded at mid) is no mid and keeps the flag,
   landing one below, on and one past the half turn; the flag held at phases 0, one
   increment, a quarter turn and just before the crossing; the carry clears it. 2,000
   random phases within one step before a crossing; 5,000 random; the flag at random in
   both. The generator checks that no vector makes two strobes and that every flag case
   (set by mid, cleared by the boundary, crossing without mid, held on both sides of the
   half turn, 0 held in the first half) is met.

usher_integrator (seeds *integrator*, *integrator-chain*)
   Independent vectors: sample and sum extremes (sums chosen so that one more product
   cannot overflow, as the specification guarantees) with each strobe kind; 6,000
   random. Chained streams, where the testbench holds the context and loads it from the
   unit's next values: 5,000 products of +2047 then 5,000 more (mid then boundary strobe,
   bit sum 20,470,000), the same with -2048, and a random stream of 20,000 samples with
   random half-bit windows of 1 to 2,951 samples. The generator checks every value
   against its width, so an overflow in the model stops the test.

usher_agc (seeds *agc*, *agc-level*)
   Normalization at every gain code 0..AGC_CODE_MAX (every shift with every mantissa
   8..15): dumps on both sides of the positive saturation edge (near +2048 after the
   scaling) and of the negative one (near -2047, the flooring shift), -1, 0 and +1, and
   both dump extremes in both arms. Level update: start averages placed so that the
   averaged level lands one below, on and one above AGC_LOW << 6 and AGC_HIGH << 6, in
   both gears (carrier_lock 0: AGC_AVG_SHIFT_ACQ, 1: AGC_AVG_SHIFT_TRACK), at codes 0, 1,
   2, the middle, AGC_CODE_MAX - 1 and AGC_CODE_MAX, so each band edge is met with a
   step, without a step, and at both code limits where no step is allowed; the average
   restarts at AGC_AVG_INIT << 6 after each step; the average extremes 0 and 4094 << 6
   with levels 0 and 4094; 2,000 random levels. Initial code: words with their highest
   set bit at every position (both ends of each octave and one between), and
   BIT_RATE_MIN, BIT_RATE_MAX and their neighbours; the clamp at AGC_CODE_MAX is reached
   at the defaults and at SMP_W 16 / PHASE_W 28, the clamp at 0 at SMP_W 8 / PHASE_W 20,
   and the generator checks each reachable clamp is hit. 6,000 random vectors drive all
   three parts at once. The generator reads the band constants from the model, so a
   retuned band is tested at its new edges.

usher_fll (seed *fll*)
   Every combination of the four arms from -2047, -2046, -1, 0, 1, 2046, 2047 (2,401
   vectors, errors up to +-2 x 2047^2); 500 pairs of perpendicular windows (dot product
   exactly 0: the cross product passes uncorrected, both signs); pairs with a dot product
   of -1 (negated) and +1 (not); 6,000 random. The generator checks that every goal
   (dot 0, dot < 0, dot > 0, dot +-1, cross 0, both error extremes) is hit, with the
   dot and cross products computed from section 5.6 independently of the model.

usher_carrier_lock (seed *carrier-lock*)
   Start averages placed so that the new average lands one below, on and one above
   CL_ON << 4 (unlocked) and CL_OFF << 4 (locked), and inside the hysteresis band from
   both states (the state holds); the lock rising and falling; the average extremes
   +-2047 << 4 (and +-1, 0) with metrics -2047, -1, 0, 1, 2047; arm extremes; 6,000
   random.

usher_costas_loop (seeds *costas-loop*, *costas-clamp*, *costas-fll*)
   Detector: every pair of arm values +-2047, +-2046, +-1, 0 (products up to +-2047^2).
   Filter: every proportional and every integral shift 0..31 with errors +-2047^2, +-1,
   0 and +-12,345 and the frequency aid off; every frequency-aid shift 0..31 with
   frequency-aid errors +-2 x 2047^2, +-1, 0, +-123,456, with the aid on and the same
   with the aid off (the term must vanish); the frequency sum on, one inside and one
   beyond +-FREQ_LIMIT for every integral shift; 2,000 vectors with all three frequency
   terms non-zero placed on, inside and beyond each limit, including sums that only the
   frequency-aid term brings back inside the clamp or pushes outside it (one clamp on
   the exact three-term sum); 1,000 phase steps that wrap past 2^PHASE_W or below 0;
   1,000 vectors without a strobe (phase and frequency pass through, aid on or off);
   6,000 random.

usher_bit_sync (seeds *bit-sync*, *bit-sync-clamp*)
   Detector: arms of both signs and magnitudes 0, 1, 2046, 2047 against previous
   magnitudes 0, 1, 2046, 2047 (errors of both signs). Filter on a mid strobe: every
   proportional and every integral shift 0..31; for errors +-2047, +-7 and +-1 at every
   proportional shift, the bit phase sum on, inside and beyond both ends of the clamp, 0
   and 2^PHASE_W - 1, and one below, on and one above the half turn (a retard that puts
   the phase back below it is not clamped), and steps from phases 0, the half turn, the
   half turn plus the largest increment less one and 2^PHASE_W - 1; among them the
   largest advance (error 2047, shift 0) clamped at 2^PHASE_W - 1 and the largest retard
   (error -2047, shift 0) from the half turn, which leaves 2^(PHASE_W-12); 500 random
   phases near the half turn and near 2^PHASE_W - 1; 500 random retarding steps from the
   phases a mid leaves (the half turn plus less than one increment) and 200 from phases
   below 2^(PHASE_W-4), where the floor acts; the rate sum on, inside and beyond
   +-RATE_LIMIT with 500 random vectors near it. On a boundary strobe prev_abs_i takes
   the new magnitude while phase and rate pass; without a strobe everything passes.
   Decision at bit sums 0, -1, +-1, +-2 and both ends of ACC_W + 1 bits. 6,000 random.
   The generator checks that each of these clamp and half-turn cases is met. The timing
   gear of 5.9 is not this unit's: usher_bit_sync takes the proportional shift as an
   input, which these vectors already sweep over 0..31, and the gear that chooses it is
   usher_timing_lock's (below), so the bit synchronizer needs no case of its own for it.

usher_timing_lock (seeds *timing-lock*, *timing-lock-sequence*)
   Expected values from the equations of 5.9, written out in the generator (no model
   function). Detector: every pair of gate values -2048, -2047, -1000, -1, 0, 1, 1000,
   2047 (every sign combination, zero as non-negative) at averages 0, 1, TL_ON, TL_OFF,
   TL_INIT, TL_FULL - 1 and TL_FULL from both lock states; every average 0..TL_FULL with
   and without a split from both lock states, so that the new average lands one below, on
   and one above TL_ON (unlocked) and TL_OFF (locked), each threshold is also met from the
   other state, and inside the band the state holds from both states; the restart value
   TL_INIT, unlocked, split and not. Gear: every bit_kp 0..31 with timing_lock 0 and 1
   (bit_kp 0, 1 and 2 give 0 in the wide gear, TL_GEAR_SHIFT = 2). 6,000 random vectors
   over every port's full width. Chained sequences, where the testbench carries the
   average and the flag from bit to bit and feeds the current flag to the gear: 3,000 bits
   at split probability 1/2 from TL_INIT (stays unlocked); 3,000 at 0.045 from TL_INIT
   (locks), then 2,000 at 1/2 (unlocks) and 2,000 at 0.045 (locks again); 400 unsplit
   bits from TL_FULL (the average ends at 0) and 400 split bits from 0 (it stops at 992,
   unlocked). The flag must hold its settled value over the last 1,000 (100) bits of each
   run. The generator checks that each of these goals is met. A run replays 21,928
   vectors, 10,800 of them chained sequence bits, with 4,200 settled-lock checks and all
   64 gear inputs (the PASS line of unit_timing_lock and unit_timing_lock_icarus,
   ``make test``). Eight one-line faults, applied by hand to copies of the RTL (deliberate
   test bugs, not a make target), each fail it: ``<=`` for ``<`` at a threshold, the
   thresholds swapped, TL_AVG_SHIFT 4 for 5, ``>>`` for ``>>>``, the gear's lock inverted,
   a split level of TL_FULL - 1, the wrong sign bit, and zero counted as negative.

Not covered, and why
====================

* Inputs that the datapath cannot produce are not driven: both strobes in one sample
  (section 5.3: at most one strobe per sample); a DCO value of -2048 (the table's
  amplitude is 2047); normalized arms of -2048 (normalization saturates at +-2047;
  the timing lock detector is the exception, below), so
  the frequency-aid and lock-detector inputs stay in +-2047 too; AGC gain codes above
  AGC_CODE_MAX (shifts 25..31 at the defaults); an AGC average above 4094 << 6 or a lock
  average outside +-2047 << 4 (each average moves towards a value inside that range); a
  carrier frequency or a rate adjustment outside its clamp range; a bit-rate word of 0
  (section 5.5 defines msb only for a set bit, and the configuration check rejects the
  word).
* One input outside what the pipeline gives is driven on purpose: the bit synchronizer's
  filter sees phases below the half turn on a mid strobe. At mid the pipeline's phase is
  at least 2^(PHASE_W-1) and the largest retard is 2047 x 2^(PHASE_W-12), so the phase
  stays at 2^(PHASE_W-12) or more and the floor 0 of the clamp is reached only from those
  phases; the unit test checks the clamp of 5.8 over the whole phase range.
* With the default widths, normalization cannot saturate at the largest codes: there
  the dump extremes are the corner (the generator requires the edges only where the
  dump range reaches them). The lower clamp of the initial code (0) is reached only with
  SMP_W = 8, so only unit_agc_smp8_pw20 checks it; the upper clamp is not reached there.
* A second input outside what the pipeline gives is driven on purpose: gates of -2048 at
  the timing lock detector, which normalization cannot give, so that the split is checked
  over the port's width. That usher_demod keeps the timing lock values on mid strobes and
  on samples without a strobe is not checked by unit_timing_lock; the bound
  ``usher_timing_lock_checker`` checks it in usher_demod (below).
* Parameter variants run in Verilator only; Icarus runs the default parameters.
* No bound SystemVerilog checker is attached to these units; ``--assert`` is on but
  checks no unit property here. In usher_demod, ``usher_bit_timing_checker`` (bound by
  ``tests/checkers/usher_bind_datapath.sv``, Verilator top-level and loopback builds)
  checks the bit NCO and the timing filter in the pipeline: at P1 no mid with
  bit_second_half set, at most one strobe, bit_second_half_advanced by its equation, the
  phase below the half turn while the flag is 0, phase and flag 0 on a restart sample;
  at P7 the phase written is known, at mid the clamp of 5.8 of the advanced phase plus
  the step and otherwise the advanced phase; per channel, from its restart sample on and
  in the checker's own state, strobes alternating mid, boundary, mid, the phase each
  sample reads at P1 equal to the one its channel's previous sample wrote at P7, and the
  flag it reads equal to the one the channel's strobes give. ``usher_timing_lock_checker``
  (bound by the same file) checks usher_timing_lock on its ports in the pipeline (the
  average step and its direction, both thresholds, the gear) and, per channel from its
  restart sample on, the timing lock values of partition C: written on a strobe or
  restart sample only, TL_INIT and 0 on a restart, held on a mid, the detector's update on
  a boundary, read back by the unit, and the proportional shift at the timing filter on a
  mid equal to the gear of the channel's bit_kp and the lock it read.
