===================================================
usher-demod: requirements traceability, release 1.0
===================================================

This document traces every binding item of the requirements (features, figures,
interfaces, parameters and ranges, use cases, acceptance tests, corner cases, house style
and sign-off rules) to the section of the specification that fixes it, the RTL that
builds it, the tests that check it at the top level and at unit level, and the make
target that measures its figure. It is the audit for the release 1.0 decision: which
items are met, which stand in the README's known issues, and which are missing.

.. contents::
   :local:

How to read the tables
======================

Sources. The specification is ``doc/specification.rst`` (section numbers below); the test
plans are ``doc/verification*.rst``; the implementation flow is
``doc/implementation_flow.rst``; figures and known issues are the README's "Measured
figures" and "Known issues" sections and ``tests/known_failures.txt``. Test names are the
names registered in ``tests/*/*.mk`` and ``tests/unit/*.mk`` (``make -n test`` lists
them).

What was read and run. No simulation, synthesis, proof or layout was run for this
document. Read: the specification, the README (its "Measured figures" and "Known
issues"), the test plans and the flow notes of this tree (``doc/implementation_flow.rst``
"Measured figures"); the RTL where a row names it; the registrations in the make fragments; the
scenario files ``tests/cases/top_max_length.json``, ``top_slip_and_misses.json``,
``top_cfg_full_rate.json`` and ``usecase_bad_input.json`` with the testbench code that
acts on their keys (``tests/top/tb_scoreboard.sv``, ``tb_protocol_monitor.sv``,
``tb_top.sv``, and ``model_expect`` in ``tests/model/usher_stim.py``); the formal
harnesses of the frame sync, the control path, the sync-word check and the timing lock
detector and the ``.sby`` files; ``tests/checkers/usher_timing_lock_checker.sv``, the
timing-lock cover points and ``tests/cases/top_timing_pullin_64k.json``;
``tests/gls/gls_mod.mk``. For the other tests named, the entries rest on
their test plans, their check scripts and the verdicts and ``FIGURE`` lines of their
logs; their testbenches were not read for this document.

Logs read. The audit was made on the log of one full ``.ci/run`` of release 1.0 on a clean
clone. Its test figures and verdicts have since been brought to one ``make test`` of this
tree on a fresh clone (148 tests, three at a time, 34 minutes on a shared 8-core machine),
whose log and the log and ``FIGURE`` lines of each of its tests and the reports of its
model loop checks were read: the "run read" below is that run, and the `Test run read`_
section gives its verdicts. The ``make lint``, ``elab``, ``coverage``, ``formal`` and
``mutants`` verdicts and figures are those of the ``.ci/run`` of this tree (PASS, log read).
This tree adds to release 1.0 the false-alignment rule of the frame synchronizer, the port
minimum delays, the timing step at mid that retards the bit NCO as well as advances it,
and the timing lock detector with its wide timing gear; for this update only the figures,
the verdicts and the test names were brought to the run read (the README entry names were
only searched for by name), and the statuses and Findings were not audited again, except
where a figure of the run read changes them (the LOCK margins), and for the rows that the
timing lock detector touches and the finding of its drawn links. No layout, gate-level or
Read for this tree's RTL, with the timing lock detector: the check output of one
``make pnr-demod`` run on a clone and the log of ``gls-synth``, ``gls-routed``,
``gls-xprop-synth``, ``gls-xprop-routed`` and ``power`` on its netlists.
Read as well, of an earlier run: the log of the gate-level and power targets
(``gls-synth``, ``gls-routed``, ``gls-xprop-synth``, ``gls-xprop-routed``, ``power``) on
the netlists of the sign-off layout of the RTL with the false-alignment rule, before the
timing step at mid could retard. No log of ``make pnr-demod``, ``pnr-mod`` or ``gls-mod``
was read: their figures are those that the README and ``doc/implementation_flow.rst``
record.

Status.

* **met**: built, and the named tests or targets check it and passed in the run read
  (the gate-level and power targets in the earlier run named above); a figure is that
  run's, with the make target that measured it.
* **recorded**: a make target outside ``make test`` whose passing run on this RTL the
  README or the flow notes record; no log of it was read here.
* **listed**: not met, or met with a weakness, and the README's known issues say so (the
  entry is named).
* **missing**: not built, not tested or not measured, and not in the known issues.
* **later**: a companion block that the requirements place after release 1.0.

Where a figure's target is not the requirements' own (a design target of the
specification), the entry says so.

Features and interfaces
=======================

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 22 14 14 10

   * - item
     - spec
     - built in
     - top-level test
     - unit test
     - figure (make target)
     - status
   * - Up to 16 BPSK channels in one shared datapath
     - 1, 2, 4
     - usher_demod
     - top_full_rate, top_cfg_full_rate (both CHANNELS 16)
     - unit_issue_ch16, unit_cfg_store_ch16, unit_issue_cfg_rate (CHANNELS 16)
     - -
     - met
   * - Costas-loop carrier recovery
     - 5.1 .. 5.7
     - usher_dco, usher_mixer, usher_integrator, usher_agc, usher_fll, usher_carrier_lock,
       usher_costas_loop
     - loop_acquisition (every strobe equals the model, settle against the line truth)
     - unit_dco, unit_mixer, unit_costas_loop, unit_fll, unit_carrier_lock
     - carrier settled in 44.6 to 112.3 bit periods, budget 256; 8 of 8 channels bit exact
       against the model (118,402 strobes) (make test, loop_acquisition)
     - met
   * - Early-late gate bit synchronization
     - 5.3, 5.8, 5.9
     - usher_bit_nco, usher_bit_sync, usher_timing_lock (timing lock detector and gear)
     - loop_acquisition, loop_stability, top_timing_pullin_1k (1 kbit/s, line timing 0.5 ..
       0.6 bit from the initial boundary), top_timing_pullin_64k (64 kbit/s, line timing
       0.46 .. 0.54 bit from it)
     - unit_bit_nco, unit_bit_sync, unit_timing_lock; make formal (bit_timing,
       timing_lock); model_loop_lock_1k, model_loop_lock_64k
     - timing settled in 15.8 to 49.5 bit periods, budget 256 (make test,
       loop_acquisition); top_timing_pullin_1k LOCK 247.3 to 390.4 bit periods (limits 496
       and 544); top_timing_pullin_64k LOCK 390.5 to 524.5 bit periods (limits 496 to 640);
       unit_timing_lock 21,928 vectors, 64 of 64 gear inputs (make test)
     - met; listed ("Timing loop: rare late timing settle figures"); see Findings (c)
   * - 32-bit sync-word frame synchronization
     - 6
     - usher_frame_sync
     - every top_* test (frames and LOCK events against the model); top_slip_and_misses
       (hits, inverted hits and misses in LOCK, MISS_LIMIT, relock)
     - unit_frame_sync, unit_frame_sync_p0, unit_frame_sync_p7; make formal (frame_sync)
     - -
     - met
   * - Fletcher-32 check
     - 6
     - usher_fletcher
     - top_max_length (one bit flipped in a data word, the last data word and the sum1
       word of three frames: each out with sum_ok low); ber_64k
     - unit_fletcher (published check values in tests/fixtures/, complemented frames)
     - -
     - met
   * - NRZ-L BPSK on a 1 MHz carrier, 1 to 64 kbit/s, 5 MS/s per channel
     - 2, 4.3, 5.10
     - usher_dco (CARRIER_INC), usher_cfg_store (rate-word range)
     - loop_stability (1, 2, 8, 32, 64 kbit/s); usecase_bad_input (words 3354 and 214749
       rejected)
     - unit_cfg_store (rate words at both limits and one beyond), unit_bit_nco
     - -
     - met
   * - s_smp: channel number and 12-bit signed sample, valid/ready
     - 3, 4.2
     - usher_issue
     - every top_* test (protocol monitor; usher_issue_checker bound in Verilator)
     - unit_issue and its variants, unit_issue_cfg_rate
     - -
     - met
   * - s_cfg: channel, enable, bit-rate word, carrier and bit loop shifts, sync word, frame
       length
     - 3, 4.3
     - usher_cfg_store
     - usecase_reconfig, usecase_rate_change, usecase_bad_input, top_cfg_full_rate
     - unit_cfg_store and its variants, unit_cfg_store_sync0, _sync7 (sync-word check at
       both ends of the SYNC_ERRS range)
     - -
     - met; the block adds s_cfg_carrier_kf (frequency
       aid, 5.6) and rejects sync words that fail the sync-word check (4.3), which the
       requirements do not ask for: see Findings (b)
   * - m_frm: channel, 16-bit word, first, last, sum_ok on the last word
     - 3, 6 (frame close), 7.3
     - usher_frame_out, usher_out_reg
     - every top_* test (protocol monitor: first opens, last closes, sum_ok only on the last
       word, no interleaving)
     - unit_frame_out, unit_frame_queue
     - no gap inside a frame: 1.0000 words per cycle (unit_frame_out), queue peak 14 of 16
       in the worst-case pattern (unit_frame_queue), 0 gap cycles in every top-level
       scenario of the run read (make test): a design target, not the requirements'
     - met; sum_ok now also needs the next sync word in the frame's polarity, so a
       frame leaves 32 bit periods after its sum1 word (6)
   * - Two sticky error pins
     - 3, 8
     - usher_demod (err_input, err_overrun, err_clear)
     - usecase_bad_input (err_input at its events and clears, err_overrun once, one
       err_clear clears both); top_cfg_full_rate (err_input exactly at the two writes the
       model rejects); usher_pipeline_checker in every Verilator top run
     - unit_ctrl_bind
     - -
     - met
   * - CHANNELS = 8, range 1 to 16
     - 2
     - usher_demod (illegal values stop elaboration)
     - top_one_channel (1), top_full_rate and top_cfg_full_rate (16), the others at 8
     - unit_issue_ch1, _ch16, unit_cfg_store_ch1, _ch16, unit_issue_cfg_rate (16),
       unit_issue_cfg_rate_ch8; make elab at 1, 8, 16 in both views and stop at 0 and 17,
       make lint at 1 and 16 (PASS in the ``.ci/run`` of this tree)
     - -
     - met
   * - SMP_W = 12
     - 2, 5.2
     - all datapath units
     - every top test at 12
     - unit_mixer_smp8, unit_mixer_smp11 (the mixer's one-LSB limit, which only widths
       below 12 reach), unit_mixer_smp16, unit_integrator_smp16, unit_agc_smp8_pw20,
       unit_agc_smp16_pw28, unit_bit_sync_pw20_smp16
     - -
     - met (other widths at unit level and in lint only)
   * - PHASE_W = 24
     - 2
     - usher_dco, usher_bit_nco, usher_costas_loop, usher_bit_sync
     - every top test at 24
     - unit_dco_tw8_pw20, unit_dco_tw12_pw28, unit_bit_nco_pw20, _pw28,
       unit_costas_loop_pw20, _pw28, unit_bit_sync_pw28
     - -
     - met (other widths at unit level and in lint only)
   * - Quarter-wave DCO sine table with 10-bit phase
     - 2, 5.1
     - usher_dco (table from a constant function)
     - loop tests (trace equals the model)
     - unit_dco (every entry against floating point), two width variants
     - -
     - met
   * - MAXLEN = 256 words
     - 2, 7
     - usher_frame_sync, usher_frame_buffer, usher_frame_out
     - top_max_length (eight channels with N = 256 at 32 and 64 kbit/s, frames of several
       channels waiting in the frame buffer under long sink stalls, no overrun allowed)
     - unit_frame_sync (N = MAXLEN), unit_frame_out, unit_frame_queue (MAXLEN 256)
     - 48 frames of 256 words matched, the 3 with a line error out with sum_ok low, 0 gap
       cycles, no err_overrun; LOCK 8,667.1 to 12,354.6 bit periods (budget 12,736) (make
       test, top_max_length)
     - met; see the LOCK row for its margin
   * - SYNC_ERRS = 2
     - 2, 6
     - usher_frame_sync, usher_cfg_store (sync-word check)
     - top_slip_and_misses (sync words with 2 errors: a hit; with 3: a miss; an inverted
       hit with 2 errors and a miss with 3 after slips); usecase_reconfig (one error at
       every boundary)
     - unit_frame_sync (0 .. SYNC_ERRS + 1 errors, both polarities, every state), _p0, _p7
     - -
     - met
   * - MISS_LIMIT = 3
     - 2, 6
     - usher_frame_sync
     - top_slip_and_misses (channels 5 and 7: three misses in a row, back to SCAN, lock
       falls at the model's boundary, relock within the budget; channel 4: one and two
       misses, flywheel frames, LOCK kept)
     - unit_frame_sync, _p0, _p7; make formal (frame_sync)
     - lock fell at the model's boundary on channels 5 and 7 and rose again after 575.9
       and 576.0 bit periods (budget 832); 22 frames out with sum_ok low as the model says,
       5 of them complemented (make test, top_slip_and_misses)
     - met
   * - IHP SG13G2, one 80 MHz clock
     - implementation.rst, implementation_flow.rst
     - flow/config.mk, flow/constraint.sdc, usher_ram_1p, usher_clock_gate
     - -
     - unit_ram_1p, unit_clock_gate (simulation views)
     - release 1.0: setup +0.736 / +6.164 ns, hold +0.163 / +0.085 ns (slow / fast), 0 DRC,
       0 unrouted, 35,727 cells, 97 clock gates; after it, with the false-alignment rule and
       the port minimum delays and the two-sided timing step at mid: setup +0.688 / +5.592
       ns, hold +0.169 / +0.066 ns, port hold in +0.554 / +0.168 ns, out +1.542 / +0.638
       ns, 0 DRC, 0 unrouted, 36,483 cells (make pnr, pnr-demod, check output read; README
       and implementation_flow.rst); this tree's RTL, with the timing lock detector:
       setup +0.537 / +5.498 ns, hold +0.132 / +0.065 ns (slow / fast), port hold inputs +0.916 / +0.309 ns and outputs +1.465 / +0.620 ns, 0 DRC errors, 0 unrouted nets, 1 antenna-violating net, 36,517 cells, 5,589 flops, 97 clock gates (make pnr, pnr-demod, check output read)
     - recorded
   * - One sample per clock: 16 channels at 5 MS/s fill it exactly
     - 4.1, 4.2
     - usher_issue
     - top_full_rate (hazard reference checked every cycle, one sample offered every
       cycle); top_cfg_full_rate (the same through seven cfg writes in operation)
     - unit_issue, _ch1, _ch16 (issue_mux_stalls); unit_issue_cfg_rate, _ch8 (cfg writes
       at all 16 offsets against a channel's slot)
     - s_smp_ready low in 0 of 43,240,002 cycles checked (top_full_rate) and 0 of 5,240,002
       through 7 cfg writes (top_cfg_full_rate); 0 stall cycles at CHANNELS 1, 8, 16
       (unit_issue*) (make test)
     - met

The two parts built first
=========================

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 22 14 14 10

   * - item
     - spec
     - built in
     - top-level test
     - unit test
     - figure (make target)
     - status
   * - Per-channel context: every sample reads, updates and writes back its channel's state
     - 4.1, 4.4
     - usher_demod, usher_ctx_rf (partitions A .. D)
     - every top test
     - unit_ctx_rf, unit_ctrl_bind
     - -
     - met
   * - Results equal strictly in-order processing
     - 4.1
     - usher_issue, usher_demod
     - scoreboard against the sequential model under ``rounds`` (top_acceptance),
       ``random`` (usecase_reconfig), ``bursts`` (top_reset, top_one_channel) and
       ``steady`` interleaving with cfg writes beside the stream (top_cfg_full_rate); loop
       tests bit exact per strobe
     - unit_issue, unit_issue_cfg_rate; make formal (ctrl: iss_order_and_content)
     - -
     - met
   * - s_smp_ready drops only when a channel repeats within the pipeline depth
     - 4.1, 4.2 (rule 1: a head behind its channel's write goes on in the apply cycle), 8
     - usher_issue, usher_cfg_store
     - top_one_channel, top_full_rate (hazard reference, every cycle); top_cfg_full_rate
       (the same reference through cfg writes, s_cfg_ready too, at least four heads on in
       their write's apply cycle)
     - unit_issue; unit_issue_cfg_rate, _ch8 (s_smp_ready high outside reset through
       writes at every offset); make formal (ctrl: iss_ready_low_only_full)
     - top_one_channel: 732,001 low cycles, all by the hazard rule, 0 mismatches in
       2,855,615 cycles; top_cfg_full_rate: 0 mismatches of either ready, 4 heads on in the
       apply cycle (4 required); unit_issue_cfg_rate: 0 low cycles over 128 writes (make
       test)
     - met; also low in the first cycle after reset (8): listed
       (unit_issue_reset_ready)
   * - Fixed-point Costas loop: quarter-wave DCO, I-times-Q detector, PI loop filter,
       shift-based AGC
     - 5.1, 5.5, 5.6
     - usher_dco, usher_costas_loop, usher_agc
     - loop_acquisition, loop_agc_steps, loop_level_sweep
     - unit_dco, unit_costas_loop, unit_agc and their variants
     - AGC steps after settling, at most 1 per 1,000 bits: 1 step in 82,944 bits on one
       64 kbit/s channel (0.01 per 1,000), none on the other six (make test,
       loop_agc_steps): a design target
     - met; loop_level_sweep fails its cross-level settle check: listed
       (tests/known_failures.txt)
   * - Loop stable from 78 to 5,000 samples per bit
     - 5.10
     - usher_costas_loop, usher_bit_sync, usher_timing_lock, usher_agc
     - loop_stability (78, 156, 625, 2,500, 5,000 samples per bit)
     - model_loop_acquisition_1k, model_loop_agc_steps (receiver model only)
     - no slip and no bit error after the budget, 25,344 and 25,345 bits at 78, 143 and
       144 at 5,000 (make test, loop_stability)
     - met
   * - Integrate-and-dump accumulators sized for 5,000 samples
     - 5.4
     - usher_integrator
     - loop_fullscale
     - unit_integrator (5,000 full-scale products of each sign, chained)
     - largest running sum 3,316,046 of 16,777,215 (make test, loop_fullscale)
     - met

Use cases and acceptance tests
==============================

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 22 14 14 10

   * - item
     - spec
     - built in
     - top-level test
     - unit test
     - figure (make target)
     - status
   * - Use case 1: a frame is the sync word, N data words, Fletcher-32 (sum2 high, sum1
       low, modulo 65535 over 16-bit words)
     - 6
     - usher_frame_sync, usher_fletcher
     - every top test (frames against the model and the transmitted truth)
     - unit_fletcher, unit_frame_sync
     - -
     - met
   * - Use case 1: a frame with a bad checksum goes out with sum_ok low and is never
       marked good
     - 6 (frame close), 7
     - usher_fletcher, usher_frame_sync (frame_close, frame_confirmed), usher_frame_buffer
     - top_slip_and_misses (Costas cycle slips at chosen line bits: every complemented or
       torn frame out with sum_ok low, none marked good differs from a transmitted frame);
       top_max_length (line errors in three frames); ber_64k
     - unit_fletcher (every single-bit flip; complemented frames closed confirmed and
       not); unit_frame_sync (closes of both kinds); make formal (frame_sync:
       fs_good_close_confirmed); model_selfcheck (a slip at any bit of three frames)
     - top_slip_and_misses: 114 frames matched, 22 with sum_ok low, 5 of them complemented,
       none marked good differs from a transmitted frame; top_max_length: the 3 corrupted
       frames low, 45 good; unit_fletcher: 821 frames, 180 closed good; top_bit_slips
       (line bits lost or repeated): 148 matched, 26 with sum_ok low, none marked good
       (make test)
     - met for one slip per frame slot, for line errors and for timing slips on the line;
       two slips
       in one frame slot still leave a complemented frame marked good (specification 6): see
       Findings (c)
   * - Use case 1 acceptance: 8 channels at 1, 8 and 64 kbit/s, +-200 Hz, random timing
       phase, 12 dB; every frame after LOCK matches the model, no corrupted frame marked
       good
     - verification.rst 5
     - usher_demod
     - top_acceptance (scenario read: 3 x 1, 3 x 8, 2 x 64 kbit/s, offsets up to
       +-200 Hz, random phases, 12 dB, random interleaving, 30 % sink stalls)
     - -
     - all 172 frames after LOCK matched, none marked good wrongly, none complemented
       (make test, top_acceptance)
     - met; no frame of this run was corrupted, so "never marked good" is exercised by
       top_slip_and_misses and top_max_length
   * - Use case 2: SCAN accepts the sync word in either polarity with at most SYNC_ERRS
       errors; an inverted match flips the data
     - 6
     - usher_frame_sync
     - loop_inverted (frame-sync polarity equals the Costas lock point; frames match the
       truth); top_acceptance channels 2 and 7, top_max_length channel 1 inverted;
       top_slip_and_misses (inverted hits in LOCK flip the polarity)
     - unit_frame_sync; make formal (frame_sync)
     - -
     - met
   * - Use case 2: CHECK and VERIFY need the word at the next two boundaries, then LOCK
     - 6
     - usher_frame_sync
     - every top test (lock must rise at the model's LOCK sample); top_sync_in_payload
       (falls from CHECK, at least 4 required); top_slip_and_misses (CHECK, VERIFY, LOCK
       again after MISS_LIMIT)
     - unit_frame_sync; make formal (frame_sync)
     - -
     - met
   * - Use case 2: MISS_LIMIT consecutive misses return the channel to SCAN (flywheel
       frames in between)
     - 6
     - usher_frame_sync
     - top_slip_and_misses (scenario and checks read: model_expect requires the runs of
       status records with miss_count 1, 2 and the SCAN record on channels 5 and 7 and
       the flywheel frame of channel 4; the scoreboard pairs each fall of lock with the
       model's LOCK-to-SCAN record and holds the relock to 256 bit periods plus three
       frames)
     - unit_frame_sync (MISS_LIMIT - 1 and MISS_LIMIT misses, flywheel frames); make
       formal (fs_lock_exit)
     - lock fell at the model's boundary on channels 5 and 7 and rose again after 575.9
       and 576.0 bit periods (budget 832); 22 frames out with sum_ok low as the model says,
       5 of them complemented (make test, top_slip_and_misses)
     - met
   * - Use case 1 and 2: a LOCK on a false alignment (the sync word copied at a fixed
       place in every payload) ends, and the channel locks on the true boundary
     - 6 (False alignment, Recovery)
     - usher_frame_sync (sync_seen, suspect_count in partition D)
     - top_false_lock (first six sync words corrupted), top_false_lock_clean (clean line,
       one inverted copy): recovery check against the transmitter's line positions and
       the specification's bound, every frame after it good to the end
     - unit_frame_sync (exit, count restart, priority over an inverted hit and MISS_LIMIT);
       make formal (frame_sync, frame_sync_cover); model_loop_false_lock
     - top_false_lock: 5 of 5 false LOCKs left, LOCK on the true boundary 737 to 748 bit
       periods after the first clean slot (bound 784); top_false_lock_clean: 3 false LOCKs,
       LOCK on the true boundary within 1,017.6 bit periods of the enable (bound 1,376);
       model_loop_false_lock: 22 of 48 links with a frame-tail lead and 48 of 48 with early
       sync-word errors locked on the copy, every one left and recovered within its bound
       (972.1 of 1,008 and 748.0 of 784 bit periods), none of 48 with a random lead (make
       test)
     - met (this row added after release 1.0, with the rule; not part of the audit read
       below)
   * - Use case 2 acceptance: LOCK within 256 bit periods plus three frames after enable,
       at each rate
     - verification.rst 4
     - usher_frame_sync
     - top_acceptance (lock_limit); also every top_* test with lock_limit, usecase_reconfig,
       usecase_rate_change, loopback_clean, loopback_noise; top_timing_pullin_1k (1 kbit/s,
       line timing 0.5 .. 0.6 bit from the initial boundary); top_timing_pullin_64k
       (64 kbit/s, line timing 0.46 .. 0.54 bit from it, eight channels, N 1 to 4)
     - model_loop_lock_1k (receiver model, 800 such links); model_loop_lock_64k (receiver
       model, 4,000 framed links at 64 kbit/s with the timing phase 0.45 .. 0.55 bit)
     - 1 kbit/s 333.8 to 350.8 (limit 544); 8 kbit/s 468.8 to 853.8 (832, 1,216); 64 kbit/s
       1,480.0 and 2,862.3 (1,984, 3,520) bit periods (make test, top_acceptance);
       top_timing_pullin_1k 247.3 to 390.4 (limits 496 and 544); top_timing_pullin_64k
       390.5 to 524.5 (limits 496 to 640); model_loop_lock_1k 0 of 800 after the budget,
       worst 487.5 of 496; model_loop_lock_64k 0 of 4,000 after the budget, worst 491.6 of
       496 (make test)
     - met; margins: top_max_length channel 2 at 12,354.6 of 12,736 (listed, "Tight
       LOCK margins"); top_full_rate's 1 kbit/s channels at 237.5 to 276.4 of 496;
       usecase_rate_change (2,357.1 of 3,520, 1,333.9 of 1,984, 341.7 of 496) and the
       loopback runs (the closest 1,658.3 of 1,984) within their limits. A
       false sync candidate in the lead bits can put LOCK after the budget (2 of 4,000
       drawn links in the receiver model): see Findings (c)
   * - Use case 3 acceptance: 8 channels x 20,000 bits at 64 kbit/s, three Eb/N0 points,
       BER within 1 dB of Q(sqrt(2 Eb/N0)) (SciPy)
     - verification_usecases.rst
     - usher_demod
     - ber_64k (at least 20,000 payload bits per channel checked; both directions)
     - model_loop_ber (receiver model)
     - 6 dB -0.44, 7 dB -0.49, 8 dB -0.29 dB from theory (implied Eb/N0 5.56, 6.51 and
       7.71 dB), 171,520 to 172,032 bits each (make test, ber_64k); receiver model loss
       0.44, 0.33 and 0.38 dB (make test, model_loop_ber)
     - met
   * - Use case 4: a disabled channel or an empty cycle writes no context; datapath
       registers hold through enables
     - 4.1, 9
     - usher_clock_gate, usher_ctx_rf, the stage banks of usher_demod
     - usher_pipeline_checker in every Verilator top run (no bank gate or partition write
       without a valid sample)
     - unit_ctx_rf, unit_clock_gate, unit_ctrl_bind
     - -
     - met (checked by assertion; the power effect is the next row)
   * - Use case 4 acceptance: report_power on the routed netlist with netlist activity;
       one of eight channels at most 40 % of all eight
     - implementation_flow.rst (Power acceptance)
     - flow/power.tcl, tests/gls/ (both runs make the same cfg writes and must report the
       same window load)
     - make power (two routed-netlist runs)
     - -
     - one of eight 3.852 mW, all eight 11.692 mW: ratio 0.329, limit 0.40 (make power);
       on the layout of the RTL with the port minimum delays and the two-sided timing step,
       before the timing lock detector: 4.054 mW vs 11.980 mW, ratio 0.338 (make power, log
       read); on this tree's RTL: 4.088 mW vs 11.970 mW, ratio 0.341 (make power, log read)
     - met
   * - Use case 5: a cfg write resets only its own channel to SCAN
     - 4.3
     - usher_cfg_store, usher_issue
     - usecase_reconfig, usecase_rate_change, top_cfg_full_rate
     - unit_cfg_store (other channels untouched); make formal (ctrl)
     - -
     - met
   * - Use case 5 acceptance: the other channels stay in LOCK and lose no frame
     - verification_usecases.rst, verification.rst 5.2
     - usher_demod
     - usecase_reconfig (six channels: one lock edge, none dropped, every frame sent wholly
       after LOCK delivered, against the truth); usecase_rate_change; top_cfg_full_rate
       (``lock_kept``: lock may fall only after a write of its own channel, and every
       frame of the other eleven channels is the transmitted frame after the one before)
     - -
     - usecase_reconfig: the six channels not written kept LOCK (one lock edge each), every
       frame matched; top_cfg_full_rate: lock never fell on the 11 channels not written,
       18 (64 kbit/s) or 7 (32 kbit/s) consecutive frames each; rewritten channels relocked
       after 347.4 to 539.6 bit periods (budgets 640, 832) (make test)
     - met; usecase_reconfig has no README row (top_cfg_full_rate's figure stands in the
       README's s_smp_ready row)
   * - Use case 6: a sample with a channel number at or above CHANNELS is dropped and
       flagged
     - 4.2, 8
     - usher_issue
     - usecase_bad_input (channels 9, 12, 15), top_one_channel (channels 1 and 3 at
       CHANNELS 1)
     - unit_issue; make formal (iss_bad_channel_flag)
     - -
     - met
   * - Use case 6: output overrun drops a whole frame and flags it; a truncated frame is
       never sent
     - 7.1, 7.2
     - usher_frame_buffer
     - usecase_bad_input (whole frames dropped, every delivered frame has its N words);
       protocol monitor in every top test; top_max_length (256-word frames under long
       stalls, no overrun)
     - unit_frame_out, unit_frame_out_queue_full; make formal (frame_buffer at CHANNELS 1,
       2, 3 and 8)
     - -
     - met (usecase_bad_input: 9 whole frames dropped, err_overrun once)
   * - Use case 6: frame length 0 or above MAXLEN rejected, flagged, channel stays disabled
     - 4.3
     - usher_cfg_store
     - usecase_bad_input (0, 257, 65535: no LOCK, no frame); top_cfg_full_rate (frame
       length 0 in operation: rejected, err_input, left disabled until a later write)
     - unit_cfg_store; make formal (cfg_rejected_left_disabled)
     - -
     - met

Corner cases
============

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 22 14 14 10

   * - item
     - spec
     - built in
     - top-level test
     - unit test
     - figure (make target)
     - status
   * - Sync word inside the payload during SCAN
     - 6
     - usher_frame_sync
     - top_sync_in_payload (the word and its complement at random offsets in every
       payload; every frame after LOCK matches, none with sum_ok low)
     - unit_frame_sync (plain and inverted, aligned and not)
     - LOCK 1,183.2 to 1,375.5 bit periods on the channels with false candidates against
       832 (printed, not checked); 10 falls from CHECK; 75 frames matched (make test,
       top_sync_in_payload)
     - met; listed ("Sync word inside the payload"); see Findings (c)
   * - Inverted carrier polarity
     - 6
     - usher_frame_sync
     - loop_inverted, top_acceptance, top_smoke, top_max_length, top_slip_and_misses
       (channel 3 inverted, with slips)
     - unit_frame_sync
     - -
     - met
   * - Back-to-back samples on one channel
     - 4.2
     - usher_issue
     - top_one_channel (bursts of 1 .. 6), top_reset (bursts of 1 .. 4), usecase_rate_change
       (cfg write behind a burst)
     - unit_issue
     - -
     - met
   * - Full-scale input at 1 kbit/s, accumulators at their extremes
     - 5.2, 5.4
     - usher_integrator, usher_mixer
     - loop_fullscale (full scale, clipped carrier, square waves)
     - unit_integrator; unit_mixer_smp8, _smp11 (the mixer limit at x = -2^(SMP_W-1))
     - largest running sum 3,316,046 of 16,777,215 (make test, loop_fullscale)
     - met

Verification environment
========================

.. list-table::
   :header-rows: 1
   :widths: 30 30 28 12

   * - item
     - where
     - checked by
     - status
   * - Module-based SystemVerilog testbench with tasks and bus-functional models, no classes
     - tests/top/, tests/unit/ (with tests/unit/common/)
     - top_smoke_icarus and every ``_icarus`` unit test (Icarus has no classes)
     - met
   * - ADC-multiplexer BFM replaying stimuli of a NumPy transmitter and channel model (frame
       formatter, Fletcher-32, carrier offset, timing drift, AWGN)
     - tests/top/tb_smp_mux_bfm.sv, tests/model/usher_tx.py, tests/model/usher_stim.py
       (now also line errors in chosen words, sync-word errors, 180 degree carrier steps,
       cfg writes beside the stream)
     - every top test; model_selfcheck (the transmitter's corrupt_sync and phase flips)
     - met
   * - Config BFM; sink with random stalls
     - tests/top/tb_cfg_bfm.sv, tests/top/tb_frm_sink.sv, tests/top/tb_sts_sink.sv
     - every top test (10 to 30 % stalls; long stalls in usecase_bad_input and
       top_max_length)
     - met
   * - Python receiver model from the specification produces the expected frames
     - tests/model/usher_model.py
     - model_selfcheck; every top and unit test compares against it
     - met (model_selfcheck: 58 of 58 checks); that it was written by someone other than the
       designer is stated in the plans and cannot be checked from the files
   * - Tests run in Verilator and Icarus
     - ``tests/*/*.mk``
     - every test in Verilator; unit tests and top_smoke_icarus in Icarus
     - met where run; what Icarus does not run is listed with its reason in
       verification.rst 6
   * - Yosys and OpenROAD-flow-scripts for implementation
     - flow/
     - make elab (PASS in the ``.ci/run`` of this tree), make synth, make pnr
     - met (make pnr-demod recorded)

CI and sign-off rules
=====================

.. list-table::
   :header-rows: 1
   :widths: 30 14 34 22

   * - rule
     - make target
     - figure or evidence
     - status
   * - lint: Verilator -Wall and slang, every waiver with a reason (rtl/lint_waivers.vlt),
       Verible format check
     - make lint
     - PASS (make lint in the ``.ci/run`` of this tree): Verilator -Wall and slang
       at the defaults and at CHANNELS 1, 16, SMP_W 8, 16, MAXLEN 300, PHASE_W 20, 28,
       usher_mod at its settings, Verible check of 128 files; the waivers' reasons
       were not read here
     - met
   * - test: self-checking unit and top-level tests, directed and random on fixed seeds,
       bad input, reset in operation, random initial state, assertions on, measuring the
       targets
     - make test
     - run read: 148 tests registered, 145 passed, 0 failed, 3 known failures
       (tests/known_failures.txt); see `Test run read`_
     - met; listed (3 known failures)
   * - elab: no unintended latch, combinational loop, undriven or multiply driven net
     - make elab
     - PASS (make elab in the ``.ci/run`` of this tree): usher_demod at CHANNELS 1,
       8, 16 in both views (latches only in the clock-gate model), stops at 0 and 17;
       usher_mod at six settings in both views, its ten illegal settings stopped
     - met
   * - CI time: about ten minutes for lint, test, elab; about half an hour with the three
       later targets
     - (the CI command)
     - the ``.ci/run`` of this tree (lint, test, elab, coverage, formal, mutants) took
       1,284 s (21 minutes) of wall time on an 8-core machine with no other build running; its log gives
       no time per target. The run read (make test alone, three tests at a time) took 34
       minutes. The release 1.0 run took 31 min 56 s
     - met: 21 minutes against about half an hour (the ``.ci/run`` of this tree); the ten minutes of lint, test and elab not measured
       apart; no make target measures it
   * - coverage: 90 % of lines and branches, every exclusion with a reason, the plan's cover
       points
     - make coverage
     - ``.ci/run`` of this tree, 32 runs: 99.8 % of lines (563 of 564), 99.3 % of
       branches (279 of 281), 45 of 45 cover points hit (make coverage); cp_tl_lock_cleared
       and cp_tl_average_top are hit only on the timing-lock unit bench
       (verification_signoff.rst 2.2)
     - met
   * - formal: SymbiYosys proves the key control properties, each also as concurrent SVA in
       Verilator
     - make formal
     - verification_signoff.rst 1.1: 26 runs, 23 proofs (issue and cfg store, frame sync
       with the frame close and the false-alignment rule, frame buffer and frame out at
       CHANNELS 1 by PDR and at 2, 3 and 8 by k-induction, FIFO at depth 1 .. 4, the
       sync-word check over every 32-bit word at SYNC_ERRS 0, 2 and 7, 1.3, one
       channel's bit-timing loop through the timing gear at PHASE_W 20, 24 and 28, 1.4,
       and the timing lock detector and gear, 1.5) and three cover runs (frame sync,
       bit-timing loop, timing lock detector); SVA twins in 1.1, none for the harness
       invariants (1.2), none for the bit-timing loop's phase floor, rate integrator and
       window lengths and none for the timing lock average's split and band properties
       (1.1). The control-path proof takes the sync word from six fixed words only; the
       sync-check proof covers the rest. In the ``.ci/run`` of this tree: 26 of 26 runs
       passed, 23 proofs and 3 cover runs (make formal)
     - met; CHANNELS 16 not proved (the plan and the README's known issues say so); the
       bit-timing and timing-lock properties without an SVA twin are not in the README's
       known issues
   * - mutants: 30 one-line faults drawn with shuf, half in control logic, one table,
       copies only; a survivor gets a test or an equivalence proof; at most two waived
     - make mutants
     - ``.ci/run`` of this tree: 29 of 30 killed, 1 waived (c04, equivalent) (make mutants); the 30 rows were drawn from
       the released RTL, none from usher_timing_lock
     - met; listed (no eqy proof for c04)
   * - pnr: every block routed, no router DRC violation, no negative setup or hold slack at
       slow and fast, 80 MHz, delays on all ports
     - make pnr
     - usher_mod: setup +3.061 / +6.748 ns, hold +0.310 / +0.113 ns, 0 DRC, 0 unrouted
       (pnr-mod); usher_demod: setup +0.736 / +6.164 ns, hold +0.163 / +0.085 ns, 0 DRC,
       0 unrouted, 35,727 cells, 97 clock gates (pnr-demod); both from the README and
       implementation_flow.rst, logs not read. Those hold figures did not cover the
       ports (the 3.75 ns was also the minimum delay). After the release, with minimum
       delays of 0 ns in and -0.1 ns out: usher_mod setup +2.784 / +6.443 ns, hold +0.185
       / +0.044 ns (an input path); usher_demod (the RTL before the timing lock detector)
       setup +0.688 / +5.592 ns, hold +0.169 / +0.066 ns; 0 DRC, 0 unrouted for both
       (pnr-mod, pnr-demod, their check logs read); usher_demod of this tree's RTL:
       setup +0.537 / +5.498 ns, hold +0.132 / +0.065 ns (slow / fast), port hold inputs +0.916 / +0.309 ns and outputs +1.465 / +0.620 ns, 0 DRC errors, 0 unrouted nets, 1 antenna-violating net, 36,517 cells, 5,589 flops, 97 clock gates (make pnr, pnr-demod, check output read)
     - recorded
   * - The synthesized netlist passes one top-level test; from X in Icarus it leaves reset
       with every control output known
     - make gls-synth, gls-xprop; make gls-mod
     - usher_demod: gls-synth, gls-routed, gls-xprop-synth, gls-xprop-routed PASS on the
       netlists of the sign-off layout of the RTL with the false-alignment rule (log read for
       the verdicts; figures in implementation_flow.rst); on this tree's RTL: gls-synth
       and gls-routed PASS (gls_smoke LOCK after 249.4 bit periods, 1 frame matched),
       gls-xprop-synth and -routed PASS (control outputs known from reset edge 1 of 8),
       log read. usher_mod: gls-mod-synth, -routed, -xprop-synth,
       -xprop-routed PASS (implementation_flow.rst; log not read)
     - met for usher_demod; recorded for usher_mod
   * - Failing paths fixed in the RTL, not by relaxing the clock; every timing exception
       with a reason
     - make pnr
     - flow/constraint.sdc read: 12.5 ns, 3.75 ns maximum delay on every port (the 1.0
       audit read one value that SDC also took as the minimum; minimum delays of 0 ns on
       the inputs and -0.1 ns on the outputs were added after it), no exception;
       flow/config.mk adds cell padding, a 30 % global-routing reserve and a 0.1 ns hold
       repair margin (placement and routing settings, not timing exceptions)
     - met (constraints); the routed result meets them (pnr row, recorded)
   * - One known-issues list: failing tests, missed targets, features not built, a line and
       a reason each
     - -
     - README Known issues, tests/known_failures.txt
     - see Findings (b) for entries that no longer hold and entries it lacks
   * - A release has all its features and no known data corruption or hang; README and
       specification say version 1.0
     - -
     - the README and both specifications say version 1.0; every feature of the
       requirements is built and tested at the top level; the undetected error patterns
       of Findings (c) (two slips in one frame slot, a configured complement word,
       periodic sync words; a fixed-offset sync word in the payload until it was mended
       after the release) are listed in the
       README as line events or settings that the specified checksum and framing cannot
       tell from good data
     - met, with those items listed
   * - Targets never rewritten from results; documents say what was run
     - -
     - README figures and targets read against the requirements
     - see Findings (b)

House style and repository
==========================

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - rule
     - evidence
     - status
   * - Verilog-2005 RTL, hand-written and synthesizable, one module per file, synchronous
       reset, no reliance on initial values
     - rtl/ read by search: one module per file, no ``initial`` block, no asynchronous
       reset; the new include ``rtl/usher_popcount.vh`` holds one function, included
       inside the bodies of usher_frame_sync and usher_cfg_store; make lint and make elab
       (PASS in the ``.ci/run`` of this tree) cover the rest
     - met where searched
   * - ``s_`` and ``m_`` bus prefixes, ``_reg`` and ``_next`` registers, named constants
       and states, one port or statement per line, descriptive names, headers of one to
       five lines, comments that say why
     - ports read in specification 3 and 10; file headers of rtl/ searched (none above five
       comment lines); names and statements not audited line by line
     - not audited in full
   * - Control state reset, datapath not
     - specification 4.4, 8; usher_pipeline_checker and tests/gls/tb_gls_xprop.sv
     - met
   * - RAMs and synchronizers behind wrappers
     - usher_ram_1p, usher_clock_gate (doc/implementation.rst); one clock, so no
       synchronizer
     - met
   * - Assertions on handshakes and invariants in bound SystemVerilog checkers
     - tests/checkers/ (no assertion in rtl/)
     - met
   * - Test inputs the project writes in tests/cases/, figures from elsewhere in
       tests/fixtures/
     - tests/cases/ (scenarios, seeds); tests/fixtures/fletcher32_vectors.txt
     - met
   * - Repository: rtl/ with file lists, testbenches, constraints and flow settings, a short
       specification in doc/, Makefile, README; no labs or staged copies
     - repository listing
     - met
   * - No scripts that emit the design; scripts few and short
     - the DCO table is a constant function; tests/ scripts write vectors and stimuli only
     - met (length not judged)
   * - The project builds and tests alone and names no path of the build machine
     - files of the tree searched: no machine path
     - met
   * - Nothing out of scope committed (netlists, layouts, waveforms, logs, PDK files)
     - files of the tree listed: none of these
     - met
   * - NumPy and SciPy installed by the project's own files
     - .ci/run (README, Requirements)
     - met

Companion blocks
================

.. list-table::
   :header-rows: 1
   :widths: 30 30 26 14

   * - block
     - where
     - tests and figures
     - status
   * - Trackside frame formatter and BPSK modulator, usable for loopback self-test
     - usher_mod (doc/usher_mod.rst, rtl/usher_mod.f)
     - unit_mod_*, mod_top*, mod_smoke*, loopback_clean, loopback_noise; routed (make pnr,
       pnr-mod); gate level on both netlists (make gls-mod, tests/gls/gls_mod.mk)
     - built; gate level recorded (implementation_flow.rst)
   * - Per-channel link-quality monitor
     - not built; usher_demod exports m_sts for it (specification 7.4)
     - -
     - later
   * - Reed-Solomon decoder
     - not built
     - -
     - later
   * - PCM decommutator
     - not built
     - -
     - later
   * - Raised-cosine matched filter, roll-off 0.24
     - not built
     - -
     - later

Test run read
=============

The logs read are those of the ``make test`` run above: of its 148 registered tests, 145
passed, 0 failed and 3 failed as tests/known_failures.txt lists.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - tests
     - verdict
     - figures read from the logs
   * - every unit test (``unit_*``, Verilator and Icarus), the usher_mod tests
       (``unit_mod_*``, ``mod_*``), model_selfcheck, model_loop_acquisition_1k,
       model_loop_agc_steps, model_loop_ber, model_loop_false_lock,
       model_loop_copy_true_lock, model_loop_lock_1k, model_loop_lock_64k
     - PASS (the two below apart)
     - model_selfcheck 58 of 58 checks; unit_timing_lock and unit_timing_lock_icarus 21,928
       vectors (10,800 chained sequence bits, 4,200 settled-lock checks, 64 of 64 gear
       inputs); unit_frame_sync 879 closes; unit_fletcher 821
       frames, 180 closed good; unit_cfg_store sync-word check 163 writes, 75 rejected as
       the reference says (SYNC_ERRS 0: 43 of 167, 7: 95 of 143); unit_issue_cfg_rate 0
       s_smp_ready low cycles over 128 writes (CHANNELS 16) and 120 (CHANNELS 8);
       unit_mixer_smp8, _smp11 8,767 vectors each; model_loop_lock_1k 0 of 800 links
       after the budget (worst 487.5 of 496 bit periods, median 386.0); model_loop_lock_64k
       0 of 4,000 links after the budget (worst 491.6 of 496, median 397.5);
       model_loop_acquisition_1k 40 runs, carrier settled within 80.6 and timing within 94.5
       bit periods (budget 256), no slip; model_loop_agc_steps 0, 3 and 0 steps in 44,925
       bits at 1, 8 and 64 kbit/s (at most 0.267 per 1,000 bits in one run);
       model_loop_ber loss 0.44, 0.33 and 0.38 dB at 6, 7 and 8 dB, no timing lock drop;
       model_loop_false_lock and model_loop_copy_true_lock PASS
   * - unit_issue_reset_ready, unit_cfg_store_reset_ready, loop_level_sweep
     - FAIL (known failures)
     - ready low in the first cycle after reset (5 of 5 resets each), as
       tests/known_failures.txt says; loop_level_sweep: 2 cross-level settle checks failed
       (carrier frequency entry 31.7 against 126.1 bit periods at 640 LSB, carrier phase
       92.8 against 17.0 at 10 LSB; tolerance 64), every channel locked with matched frames
       (133 in all)
   * - top_smoke, top_smoke_icarus, top_acceptance, top_reset, top_sync_in_payload,
       top_full_rate, top_one_channel
     - PASS
     - frames matched: 38, 16, 172, 64, 75, 842, 29; top_full_rate 0 s_smp_ready low
       cycles in 43,240,002 checked, 540 ms; top_one_channel 732,001 low cycles, 0
       mismatches; top_reset two epochs
   * - top_max_length, top_slip_and_misses, top_bit_slips, top_cfg_full_rate,
       top_false_lock, top_false_lock_clean, top_timing_pullin_1k, top_timing_pullin_64k
     - PASS
     - as in the rows above: 48, 114, 148, 194, 82, 131, 28 and 20 frames matched, 0 gap
       cycles each; top_bit_slips relock 385.0 to 959.0 bit periods, each within its limit
   * - usecase_bad_input, usecase_reconfig
     - PASS
     - bad input: 16 err_input edges as expected, err_overrun once, 9 whole frames
       dropped, the rejected sync word (0x0000FFFF) left channel 5 disabled; reconfig: 138
       frames matched
   * - loop_acquisition, loop_stability, loop_inverted, loop_fullscale, loop_agc_steps,
       ber_64k, usecase_rate_change, loopback_clean, loopback_noise
     - PASS
     - as in the rows above; loop_inverted 139 frames matched; usecase_rate_change LOCK
       after 2,357.1 (limit 3,520), 1,333.9 (1,984), 341.7 (496) bit periods

No test of the run read hit its cycle watchdog or its time limit. ``make lint``,
``elab``, ``coverage``, ``formal`` and ``mutants`` are not part of it: their verdicts are
those of the ``.ci/run`` of this tree (all PASS, rows above).

Findings
========

(a) Requirement items without a top-level test
----------------------------------------------

Each of these now has a top-level test: MISS_LIMIT, flywheel frames and
SYNC_ERRS at both sides of the limit (top_slip_and_misses), frames of MAXLEN = 256 words
(top_max_length), cfg writes at one sample per clock (top_cfg_full_rate), Costas cycle
slips after LOCK (top_slip_and_misses) and timing slips on the line (top_bit_slips).
Without one:

* Use case 4 acceptance (power) is measured by make power on the routed netlist, not by a
  make test scenario: PASS, ratio 0.329 (limit 0.40).
* Timing slips are tested on the line: top_bit_slips loses or repeats line bits after
  LOCK, and every frame after such a slip closes with sum_ok low (7 of them with matching
  checksum words, marked bad by the next sync word only). The receiver's own strobe slip
  (a strobe skipped or repeated by the timing loop) is not driven; that it shifts the
  frame sync the same way is reasoned.
* A write-queue-full drop never arises at the top level (unit_frame_out_queue_full and
  make formal only; listed, "Write-queue bound").
* Two cfg writes back to back (s_cfg_ready holding the second off) and a write taken while
  samples wait in the skid behind a hazard are not under the full-rate ready check
  (verification.rst 5.2 says so).

(b) README figures and documents
--------------------------------

* Now in the README: each design target of the specification is marked "design" (no gap
  inside a frame, AGC steps per 1,000 bits, the 40 dB input level range, the 0.5 dB BER
  design goal, the settling of each loop within 256 bit periods and the model's 1 kbit/s
  check over 20 seeds); the cell and flop counts have target "none".
* The README's test figures are those of the run read and its coverage, formal and
  mutant figures those of the ``.ci/run`` of this tree (log read); the tests of the timing step at mid have rows (top_timing_pullin_1k with
  model_loop_lock_1k), as has model_loop_copy_true_lock.
* The README now has rows for top_max_length, top_slip_and_misses and top_bit_slips, and
  top_cfg_full_rate in its s_smp_ready row; usecase_reconfig (the use case 5 acceptance
  test) still has none, its reconfiguration row is from usecase_rate_change.
* README known issues that did not hold on the earlier tree, now corrected in the README
  (read again for this update): "Rate and length change at 1 kbit/s
  uses N = 1 ... No top-level test sends a 256-word frame" (top_max_length does now);
  "Fletcher-32 modulo 65535 does not detect a frame whose every word is complemented; this
  arises only when the configured sync word is the complement" (it says nothing of the frame
  close, which now catches complemented frames after a cycle slip, nor of the two-slip case
  of Findings (c) that the close leaves); "Formal proofs of the frame buffer and frame out
  run at CHANNELS = 1" (now also 2, 3 and 8); the formal row "8 of 8" (19 runs at the
  release, 26 in this tree's make formal) and the coverage row "28 of 28 cover points" (31
  at the release, 45 in this tree's plan). The README now says 256-word frames run in
  top_max_length, lists the complement word as a configuration error, the two-slip case
  and the frame close, and the proofs at 1, 2, 3 and 8 channels; its proof and cover
  counts are those of the ``.ci/run`` of this tree (26 runs: 23 proofs, 3 cover runs).
* The README does not tell the integrator what changed at the ports: m_frm_sum_ok now needs
  the next sync word in the frame's polarity, a frame leaves 32 bit periods after its sum1
  word, a frame whose slot has not closed when a cfg write of its channel applies is not
  delivered, and an enabling cfg write whose sync word fails the sync-word check (for
  example 0x0000FFFF or 0x55555555) is rejected with err_input. The last is a rule of the
  specification (4.3) that the requirements do not state; the requirements allow any 32-bit
  sync word. It is a reasonable choice for the user (such words would let a slipped frame
  close good). The README's known issues now give the frame close's costs and the
  rejected sync words ("Frame close costs", "The cfg check rejects some sync words"). ``make gls-mod`` is not in the README's "How to
  run".
* top_max_length's channel 2 locked after 12,354.6 of its 12,736 bit periods (97 % of the
  budget); it is listed ("Tight LOCK margins"). top_full_rate's 1 kbit/s channel 2, listed
  there at release 1.0 (477.5 of 496), locked after 237.5 in the run read.
* "usher_demod layout up to global routing" names ``make pnr``, but flow/check_pnr.py
  reads only the finished layout's reports; those figures came from the logs of an
  unfinished run of an earlier RTL. Now the README and implementation_flow.rst both give
  the finished make pnr-demod run of the release 1.0 RTL (this tree's RTL: setup
  +0.537 / +5.498 ns, hold +0.132 / +0.065 ns, 0 DRC, 0 unrouted, 1 antenna-violating
  net; check output read): setup +0.736 / +6.164 ns, hold +0.163 /
  +0.085 ns, 0 DRC, 0 unrouted, 35,727 cells (34,301 after synthesis), 5,441 flops, 97
  clock gates (recorded, log not read); gls-synth, gls-routed, gls-xprop-synth,
  gls-xprop-routed and make power PASS (log read: 3.852 mW vs 11.692 mW, ratio 0.329,
  limit 0.40); pnr-mod and gls-mod PASS (recorded).
* The README known issue "make pnr of usher_demod not finished" is gone; "Layout margins"
  now gives the routed margins of this tree's RTL and its one antenna-violating net, and
  says that KLayout DRC and LVS decks were not run.
* Test plans: searched again for this update, ``doc/verification.rst`` no longer gives
  the 420 ms, 33.6 million-cycle top_full_rate run, ``doc/verification_usecases.rst`` no
  longer the -0.67 dB BER figure, and ``doc/verification_ctrl.rst`` has rows for
  unit_issue_cfg_rate and no longer says unit_cfg_store_accepted_bad fails (it passed in
  the run read). Whether verification_usecases.rst lists the sync-word write of
  usecase_bad_input and how it words complemented frames was not re-read.

(c) Known issues and data corruption or a hang
----------------------------------------------

* **Closed: one Costas cycle slip no longer gives a corrupted frame marked good.** On an
  earlier tree a probe of the receiver model showed that a slip from the 4th bit of a
  sync word to the first data bit delivered the frame complemented with sum_ok high. The
  specification's frame close (6) now marks a frame good only if its checksum words matched
  and the next sync word matched in the frame's polarity; the RTL (usher_frame_sync
  ``frame_close``, ``frame_confirmed``; usher_fletcher ``sum_ok``) builds it. Checked by
  model_selfcheck (a slip at every bit of three frames never delivers a corrupted frame
  marked good), unit_fletcher and unit_frame_sync, the formal frame-sync proof
  (``fs_good_close_confirmed``; the frame-sync proof passed in the ``.ci/run`` of this tree)
  and top_slip_and_misses (PASS in the run read: 22 frames with sum_ok low as the model
  says, 5 of them complemented, none marked good differs from what was sent). No probe was
  run for this document.
* **Open: two slips in one frame slot leave a complemented frame marked good.** The
  specification says so itself (6, frame close): a slip in a frame's sync word and another
  between the end of its sum1 word and the E-th bit of the next sync word leave a
  complemented frame confirmed (4 of 925 such pairs in the receiver model). That is a known
  path to a corrupted frame marked good, against use case 1 ("no corrupted frame is marked
  good") and the release rule (no known data corruption). Cycle slips are rare at 12 dB
  (none in loop_stability of the run read), so two within one frame slot are rarer still,
  but nothing bounds them at low Eb/N0. The README's known issues now list it ("Two cycle
  slips in one frame slot can leave a complemented frame marked good"). Whether release
  1.0 accepts it as a listed limit is a release decision, still open.
* Configured sync word the complement of the transmitted one (README known issue): SCAN
  locks with polarity 1 and every frame comes out complemented with sum_ok high, since the
  complemented next sync word confirms it. This is the 180 degree ambiguity resolved by
  the word the user configured, not a fault of the block; the README entry now describes
  it so ("A sync word configured as the complement of the line's": a configuration error,
  not a line event).
* Timing loop (listed, "Timing loop: rare late timing settle figures"; at release 1.0 a
  phase clamp at mid that let the step advance but hardly retard, gone since): a repeated
  or skipped bit misaligns the frames until MISS_LIMIT misses return to SCAN; with the
  sync-word check and the frame close those frames go out with sum_ok low, so this is
  frame loss, not silent corruption. Tested on the line (top_bit_slips); the receiver's
  own strobe slip is not driven, see (a).
* **Open: a false sync candidate in the lead bits can put LOCK after the budget.** Found
  while drawing the links of top_timing_pullin_64k (verification.rst 5.5): a false sync
  candidate in the random lead bits costs a frame in CHECK and can put LOCK after the
  use case 2 budget with the loops settled. In the receiver model 2 of the 4,000 drawn
  64 kbit/s links locked so (648.5 of 592 and 696.5 of 640 bit periods), both with one
  lead pattern: the last 25 lead bits match the first 25 of the sync word with one error
  and run into the true word. The rate on random leads is estimated, not measured (about
  1e-4 for any false candidate in a 300-bit lead). It costs LOCK time only, not data; no
  scenario is written to drive such a lead.
* Sync word inside the payload (listed): it costs LOCK time only, with random offsets.
  At release 1.0, reasoned, not tested: a payload that carries the sync word at the same
  offset in every frame passes CHECK and VERIFY at the false boundary, and the channel
  held LOCK there with every frame sum_ok low until a cfg write. Mended after the release:
  four suspect frames in a row (checksum failed, sync word seen off the boundary) return
  the channel to SCAN (specification 6, False alignment), tested by top_false_lock and
  top_false_lock_clean.
* A sync word whose pattern repeats only after 9 to 16 bits passes the sync-word check
  and can lock that far off (specification 4.3 estimates about 2 % per frame for k = 12,
  d_k = 0); frames read there fail their checksums but by chance (frame loss). Now listed
  in the README ("Sync words whose pattern repeats after 9 to 16 bits"; it says such a
  frame may close good, and names the standard words as free of such a pattern).
* Write-queue bound (listed): a word that finds the queue full drops its frame whole with
  err_overrun. This is neither corruption nor a hang.
* The other known issues (reset-ready tests, status sequence numbers, the waived mutant,
  coverage gaps, lock-time tolerance, repeated code, usher_mod's CLK_DIV 64, the layout
  margins, the level-sweep check) concern test reach or sign-off, not corruption or a
  hang. No test of the run read hit its cycle watchdog.

(d) Not built
-------------

* The four later companion blocks (link-quality monitor, Reed-Solomon decoder, PCM
  decommutator, raised-cosine filter): later by the requirements, not 1.0 items.
* Everything else the requirements name is built. usher_mod's gate-level run is built
  (make gls-mod). The power acceptance and the usher_demod layout and gate-level runs are
  built and passed (make power, pnr-demod, gls-synth, gls-routed, gls-xprop).
