# usher-demod

Release 1.0 of usher_demod, with four changes made after it (a frame synchronizer that
leaves a LOCK on a false alignment, constraints that time hold at the ports, a bit
synchronizer whose timing step at mid retards as well as advances, and a timing lock
detector with a wide timing gear that pulls the bit timing in from the early-late
detector's null), and its first companion block usher_mod.

usher-demod is a Verilog-2005 IP block that receives up to 16 BPSK telemetry links in
one shared, time-multiplexed datapath on one 80 MHz clock. Each link carries NRZ-L data
at 1 to 64 kbit/s on a 1 MHz carrier and is sampled at 5 MS/s by its own ADC; the ADC
outputs arrive multiplexed on one sample stream, one sample per clock. Per channel the
block recovers the carrier (Costas loop with a quarter-wave DCO, I-times-Q phase
detector, PI loop filter, a fine-step shift-and-add AGC, a cross-product frequency aid
for pull-in and a carrier lock detector that hands over from the aid to the Costas
loop), the bit timing (early-late gate, with a timing lock detector that makes the
proportional timing step four times as large while the timing is unlocked) and the frame
alignment (32-bit sync word, either polarity), checks each frame's Fletcher-32 and sends
the frames out on a valid/ready bus with the channel number and a checksum flag; a frame
is marked good only when its Fletcher-32 matches and the next sync word confirms its
alignment and polarity. A LOCK on a false alignment (a payload field equal to the sync
word at the same place in every frame) ends after four frames in a row that fail
Fletcher-32 while the sync word also passes off the boundary, and the channel then locks
on the true sync word. A second valid/ready bus, m_sts, carries one status record per
frame boundary (frame-sync state, sync-word errors, polarity, misses, AGC gain, carrier
lock, dropped-record count) for a link-quality monitor.

All per-channel state lives in context register files that each sample reads, updates
and writes back; the pipeline is specified so that the results equal strictly in-order
processing of every channel and the sample input stalls only when a channel repeats
within the pipeline depth. The context entries, the stage register banks and the FIFO
entries sit behind clock gates, so that idle channels and empty cycles write no context.
Frames are stored and forwarded through one single-port SRAM; pipeline words wait in a
small write queue while a frame is read out, so frames leave without gaps while the sink
is ready. The block targets IHP SG13G2.

The specification in `doc/specification.rst` fixes every width, rounding and update
order; `doc/implementation.rst` describes how the RAM and clock-gate wrappers map onto
the library, `doc/implementation_flow.rst` the synthesis, layout, gate-level and power
flow, and the `doc/verification*.rst` files the test plans.

The project also holds the first companion block, **usher_mod** (below).

## Layout

| path | contents |
| --- | --- |
| `rtl/` | the RTL, one module per file; `usher_demod.f` and `usher_mod.f` are the file lists, `usher_defs.vh` the shared constants, `lint_waivers.vlt` the lint waivers with their reasons |
| `doc/` | specifications, implementation notes and test plans (reStructuredText) |
| `tests/model/` | the Python receiver model (bit exact, from the specification), transmitter and stimulus builder |
| `tests/unit/`, `tests/top/`, `tests/checkers/`, `tests/loop/`, `tests/usecase/` | testbenches, bound SVA checkers and their make fragments (`*.mk`) |
| `tests/mod/`, `tests/loopback/` | usher_mod's model and tests; the loopback self-test of usher_mod into usher_demod |
| `tests/formal/`, `tests/coverage/`, `tests/mutants/` | the formal, coverage and mutant targets |
| `tests/gls/` | gate-level simulation and the power runs (after `make pnr`) |
| `tests/cases/`, `tests/fixtures/` | test inputs and seeds written for this project; figures taken from elsewhere (Fletcher-32 check values) |
| `tests/known_failures.txt` | tests that fail today and do not fail `make test`, each with its reason |
| `flow/` | elaboration checks (`elab.tcl`), constraints, OpenROAD-flow-scripts settings of both blocks, the layout report check and the power script |
| `.ci/run` | the CI entry point |

## How to run

    make lint test elab coverage formal mutants

This is the CI command. `make lint` runs Verilator `-Wall` and slang on usher_demod at
the default parameters and at CHANNELS = 1 and 16, SMP_W = 8 and 16, MAXLEN = 300,
PHASE_W = 20 and 28, on usher_mod at its defaults and both ends of every parameter
range, and Verible's format check; `make format` rewrites the sources in that format.
`make test` runs every registered test in parallel and prints one line per test and the
counts; `make test TESTS="name ..."` runs only the named ones. Logs, status files and
`figures.txt` (every `FIGURE` line of every test) go to `build/results/`. `make elab`
elaborates both blocks in Yosys in the simulation and the implementation view (usher_demod
at CHANNELS = 8, 1 and 16, usher_mod at six parameter settings), checks for unintended
latches, logic loops, undriven and multiply driven nets, and checks that every illegal
parameter value stops elaboration. `make coverage` rebuilds a set of tests with
Verilator's line and branch coverage and checks the per-file figures and the test plan's
cover points; `make formal` runs the SymbiYosys proofs; `make mutants` runs the table of
deliberate test bugs (`doc/verification_signoff.rst`). On this 8-core machine `.ci/run`
on a clean clone of this tree took 21 minutes (22 minutes for release 1.0 on an
otherwise idle machine).

`make synth` runs the synthesis step of OpenROAD-flow-scripts (it needs `FLOW_HOME` and
`PDK_ROOT`) and a slow-corner timing report. `make pnr` (or `pnr-demod`, `pnr-mod`) takes
each block through placement, clock tree, routing and extraction, and `flow/check_pnr.py`
fails it on any unrouted net, router DRC violation, negative setup or hold slack at the
slow or fast corner, or a missing report; after it, `make gls-synth gls-routed gls-xprop`
and `make gls-mod` simulate the netlists of both blocks in Icarus and `make power`
measures the power acceptance. None of
these is part of CI. `make frame-planted` and `make ctrl-planted` run the bound checkers
against deliberate test bugs planted in copies of the RTL; they are not part of CI
either. `make clean` removes `build/`.

## Requirements

- GNU make, bash, coreutils
- Verilator 5, Icarus Verilog 13, slang, Verible (`verible-verilog-format`), Yosys with
  its built-in `read_slang` front end, SymbiYosys (`sby`) with its solvers
- Python 3 with NumPy and SciPy; `.ci/run` installs both with pip
- for `make synth`, `make pnr`, the gate-level runs and `make power`:
  OpenROAD-flow-scripts (with OpenSTA) and the IHP SG13G2 PDK

Verilator runs every test with assertions on, the bound checkers and random initial
state. Icarus runs the unit tests and short top-level scenarios; it has no `bind` and no
concurrent SVA, so it runs no checker, and the acceptance, reset, loop, BER, use-case
and loopback scenarios (2 to 80 million cycles) are Verilator only for run time.

## usher_mod: frame formatter and BPSK modulator (companion block)

The trackside transmitter of the link, and the loopback source for usher_demod's
self-test. Frames of a sync word, N data words (from s_dat, or PRBS-15/PRBS-23 of
ITU-T O.150) and Fletcher-32 go out back to back as NRZ-L BPSK, one signed sample per
CLK_DIV clocks (5 MS/s at 80 MHz), on a valid/ready bus. A missing payload makes an
idle frame (0xAAAA words, valid checksum) and sets err_underrun; a stalled sample bus
sets err_late and never skips a bit. Specification: `doc/usher_mod.rst`. RTL:
`rtl/usher_mod.f` (it shares usher_dco's table, the clock-gate and RAM wrappers and the
shared constants; it needs no usher_demod). Parameters: SMP_W, PHASE_W, DCO_TABLE_W,
MAXLEN, CLK_DIV. Checker: `tests/checkers/usher_mod_checker.sv`. Flow settings:
`flow/usher_mod/`. Tests: `tests/mod/` and `tests/loopback/` (in `make test`), plan in
`doc/verification_mod.rst`.

## Measured figures

Each figure names the make target that measured it. A target is the figure the
requirements set, or, where the row says "design", the architecture's or the
specification's own figure; none was rewritten from a result. This tree adds to release
1.0 the false-alignment rule of the frame synchronizer, minimum port delays in the
constraints of both blocks, a timing step at mid that retards the bit NCO as well as
advances it (specification, Bit synchronizer), and a timing lock detector with its wide
timing gear that pulls the bit timing in from the early-late detector's null
(specification, Timing lock detector and gear). Every `make test` figure below is from
one `make test` run of this tree's RTL, model and tests on a clone: 148 tests, 145
passed, 0 failed, 3 known failures (listed in `tests/known_failures.txt`). The
`make coverage`, `make formal` and `make mutants` figures are from one `.ci/run` of this
tree on a clean clone, which passed. The layout, gate-level and power figures of
usher_demod are from one `make pnr-demod` run of this tree's RTL and constraints and the
gate-level and power targets on its netlists; those of usher_mod are
from `make pnr-mod` and `make gls-mod` on its RTL, which this tree did not change
(doc/implementation_flow.rst says which tree each was run on).

| figure | target | measured | by |
| --- | --- | --- | --- |
| s_smp_ready low, steady 16-slot multiplexer | 0 | 0 stall cycles at CHANNELS 1, 8 and 16 (unit); 0 of 43.2 M cycles with 16 channels at one sample per clock; 0 of 5.24 M cycles at one sample per clock through seven cfg writes in operation, four of them in the written channel's own slot | `make test` (unit_issue*, unit_issue_cfg_rate*, top_full_rate, top_cfg_full_rate) |
| s_smp_ready low, one channel with back-to-back bursts | only by the hazard rule | 732,001 low cycles, all explained by the hazard rule (0 mismatches in 2.86 M cycles) | `make test` (top_one_channel) |
| frame output, sink always ready | design: one word per clock, no gap inside a frame | 1.0000 words per cycle; 0 gap cycles inside frames in every top-level scenario and in the worst-case write pattern (16 channels, MAXLEN 256, write queue peak 14 of 16) | `make test` (unit_frame_out, unit_frame_queue, top_*) |
| LOCK after enable, use case 1 acceptance (8 channels, 1/8/64 kbit/s, +-200 Hz, 12 dB) | 256 bit periods + 3 frames | 1 kbit/s: 334, 338, 351 (limit 544); 8 kbit/s: 469, 581 (limit 832), 854 (limit 1,216); 64 kbit/s: 1,480 (limit 1,984), 2,862 (limit 3,520) bit periods | `make test` (top_acceptance) |
| frames after LOCK matching the model; corrupted frames marked good | all; none | all 172 matched; none | `make test` (top_acceptance) |
| LOCK after enable at 1 kbit/s, line timing 0.5 to 0.6 bit from the receiver's initial bit boundary (where the timing loop pulls in longest), +-200 Hz, 12 dB | 256 bit periods + 3 frames | RTL, 7 channels: 247.3 to 390.4 bit periods (limits 496 and 544), 28 frames matched; receiver model, 800 links: 0 after the budget, worst 487.5 of 496 bit periods (0.983 of the budget), median 386.0 bit periods (0.670 of the budget) | `make test` (top_timing_pullin_1k, model_loop_lock_1k) |
| LOCK after enable at 64 kbit/s (the narrowest timing row), line timing within 0.05 bit of half a bit from the receiver's initial bit boundary (the early-late detector's null), +-200 Hz, 12 dB | 256 bit periods + 3 frames | RTL, 8 channels (N 1 to 4, timing phase 0.462 to 0.544 bit): 390.5 to 524.5 bit periods (limits 496 to 640; closest 484.5 of 544), 20 frames matched; receiver model, 4,000 links (timing phase 0.45 to 0.55 bit): 0 after the budget, worst 491.6 of 496 bit periods (0.991 of the budget), median 397.5 bit periods (0.692 of the budget) | `make test` (top_timing_pullin_64k, model_loop_lock_64k) |
| frames of MAXLEN = 256 words, 32 and 64 kbit/s, sink stalls | every frame matches, LOCK within budget | 48 of 48 matched, the 3 with a line error with sum_ok low; LOCK 8,667 to 12,355 bit periods (limit 12,736) | `make test` (top_max_length) |
| Costas cycle slips (180-degree steps) and sync-word misses after LOCK | no corrupted frame marked good | 114 frames matched, 22 with sum_ok low, 5 of them complemented, none marked good; lock fell where the model says and relocked in 575.9 and 576.0 bit periods (limit 832) | `make test` (top_slip_and_misses) |
| timing slips: line bits lost or repeated after LOCK | no corrupted frame marked good, relock within budget | 148 frames matched, 26 with sum_ok low (7 of them with a matching Fletcher-32, rejected by the next sync word), none marked good; relock 385.0 to 959.0 bit periods, each within its limit | `make test` (top_bit_slips) |
| sync word copied at a fixed payload offset, first six true sync words with 3 bit errors, 64 kbit/s, N = 3, 16 dB | LOCK on the true boundary within 7 frames of the first LOCK slot that saw a clean true word (specification, Recovery); then every frame good | 5 of 5 channels locked on the copy, each left it after 4 suspect frames; LOCK on the true boundary 737 to 748 bit periods (6.58 to 6.68 frames) after that slot (limit 784); 9 to 10 good frames per channel to the end, all equal to the sent frames | `make test` (top_false_lock) |
| the same on a clean line, line running before enable, 7 channels (one copy inverted) | LOCK within 256 bit periods + 3 frames, or + 7 more frames after a false LOCK | 3 of 7 channels locked on the copy (one inverted); LOCK on the true boundary 1,004.9 to 1,017.6 bit periods after enable (limit 1,376), the other channels 271.0 to 305.6 (limit 592); good frames to the end | `make test` (top_false_lock_clean) |
| false-alignment rule in the receiver model | no exit on a true alignment with a random payload; recovery within the specification's bound | use case 1 (172 frames in LOCK) and BER 6, 7, 8 dB (335, 336, 335 frames, 290, 164, 51 failed checksums): 0 suspect frames, 0 exits; payload copies, 48 links each: 22 of 48 (line running before enable) recovered in 960.9 to 972.1 bit periods (limit 1,008), 48 of 48 (first six sync words corrupted) in 737.0 to 748.0 (limit 784), 0 of 48 with random lead bits locked on the copy | `make test` (model_loop_false_lock) |
| true LOCK on a payload with the sync word at a fixed place (copy at payload bit 4), 64 kbit/s, N = 32, receiver model, 400 frames per point | design: after an exit by the false-alignment rule, LOCK on the true boundary within 9 frames of a false candidate (specification, Recovery); no exit with a random payload | 6, 7, 8, 12 dB: 27, 14, 0, 0 true LOCKs ended by the rule, each back on the true boundary 9 frame slots after the exit, at most 5,148 bit periods after the first candidate (bound 5,184); good frames 19, 133, 333, 392 (random payload: 60, 199, 329, 392, no exit) | `make test` (model_loop_copy_true_lock) |
| carrier, timing and AGC settling from +-200 Hz, 12 dB | design: 256 bit periods | carrier 44.6 to 112.3, timing 15.8 to 49.5, AGC 16.3 to 43.7 bit periods on all eight channels (1, 8, 64 kbit/s) | `make test` (loop_acquisition) |
| 1 kbit/s at +-200 Hz, 12 dB, receiver model | design: carrier within 256 bit periods, no slip, 20 seeds | 40 links: carrier at most 80.6 (median 48.5) bit periods, 0 slips; timing at most 94.5 bit periods (printed, not gated) | `make test` (model_loop_acquisition_1k) |
| AGC gain steps after settling, 12 dB | design: at most 1 per 1,000 bits at 1, 8 and 64 kbit/s | RTL: 0, 0, 0 (1 kbit/s, 1,044 bits each), 0 and 0 (8 kbit/s, 10,144 bits), 0 and 1 (64 kbit/s, 82,944 bits; 0.01 per 1,000 bits); model: 0, 0.067, 0 per 1,000 bits | `make test` (loop_agc_steps, model_loop_agc_steps) |
| cycle slips after the budget, 78 to 5,000 samples per bit, 12 dB | design: none | none (25,345 bits at 78, 144 at 5,000) | `make test` (loop_stability) |
| BER, 8 channels x 20,000 bits at 64 kbit/s | within 1 dB of Q(sqrt(2 Eb/N0)); design goal 0.5 dB | 6 dB: -0.44 dB, 7 dB: -0.49 dB, 8 dB: -0.29 dB (model: 0.44, 0.33, 0.38 dB loss) | `make test` (ber_64k, model_loop_ber) |
| input level range with AGC in band and lock | design: 40 dB | 40 dB (640 to 6.4 LSB); its cross-level settle check fails (known issues) | `make test` (loop_level_sweep) |
| accumulators at full scale, 1 kbit/s | no overflow | largest running sum 3,316,046 of 16,777,215; largest bit sum 6,630,046 of 33,554,431 | `make test` (loop_fullscale) |
| reconfiguration to another rate and length | LOCK within budget after each write; other channels keep LOCK, lose no frame | 2,357 (limit 3,520), 1,334 (limit 1,984), 342 (limit 496) bit periods; no frame lost on the other channels | `make test` (usecase_rate_change) |
| loopback: 8 usher_mod into usher_demod, clean and 12 dB | every frame equals what was sent, none lost, LOCK within budget | all frames matched, none lost; LOCK 223.8 to 1,658.3 bit periods, every one within its limit | `make test` (loopback_clean, loopback_noise) |
| line and branch coverage of rtl/ | 90 % each | 99.8 % of lines (563 of 564), 99.3 % of branches (279 of 281); 45 of 45 cover points hit | `make coverage` |
| formal proofs of the key control properties | all proved | 26 of 26 runs passed: 23 proofs (issue and cfg store, the sync-word check over every word, frame sync with the frame close and the false-alignment rule, frame buffer and frame out at 1, 2, 3 and 8 channels, FIFO at depth 1 to 4, one channel's bit-timing loop of usher_bit_nco, the timing gear and the bit synchronizer's filter at PHASE_W 20, 24 and 28, the timing lock detector and gear) and three cover runs, one that reaches the false-alignment exit from reset, one that reaches a mid whose step puts the bit phase back below the half turn, the second crossing without a strobe and the boundary after it, and one that reaches a timing lock from the restart value and its unlock | `make formal` |
| mutants | every one killed, at most 2 waived | 29 of 30 killed, 1 waived as equivalent | `make mutants` |
| usher_demod routed at 80 MHz, with delays on all ports (maximum 3.75 ns; minimum 0 ns in, -0.1 ns out) | no negative setup or hold slack at slow and fast, every net routed, no router DRC violation | setup +0.537 ns (slow), +5.498 ns (fast); hold +0.132 ns (slow), +0.065 ns (fast); hold at the ports: inputs +0.916 / +0.309 ns, outputs +1.465 / +0.620 ns; 0 failing endpoints; 0 DRC errors, 0 unrouted nets; 1 net over the antenna rule (known issues) | `make pnr` (pnr-demod) |
| usher_demod area and cells | none | 36,517 cells (34,420 after synthesis; 579 hold buffers), 5,589 flops, 97 clock gates, one 4096 x 16 SRAM; 646,948 um2 of cells and 257,609 um2 of SRAM on a 1,500 x 1,500 um die | `make pnr` (pnr-demod) |
| usher_mod routed | as usher_demod | setup +2.784 ns (slow), +6.443 ns (fast); hold +0.185 ns (slow), +0.044 ns (fast), the worst hold paths being those from the inputs (outputs +1.102 / +0.426 ns); 0 DRC errors, 0 unrouted nets; 5,355 cells, 319 flops, 10 clock gates, 68,171 um2 of cells and one 256 x 16 SRAM (28,127 um2) on a 560 x 560 um die | `make pnr` (pnr-mod) |
| gate-level: one top-level scenario on the synthesized and the routed netlist | passes | usher_demod: gls_smoke (one channel, 64 kbit/s) on both netlists, 1 frame matched the model, LOCK after 249.4 bit periods (limit 496), 211,015 cycles with no X on a control output; usher_mod: 520,992 cycles, 32,506 samples and 6 cfg writes as its cycle model, 0 mismatches, on both netlists | `make gls-synth gls-routed`, `make gls-mod` |
| gate-level: reset from X, control outputs known after reset | every one known | usher_demod: every control output (s_smp_ready, s_cfg_ready, m_frm_valid, first, last, sum_ok, err_input, err_overrun, lock, m_sts_valid) known from reset edge 1 of 8, synthesized and routed; usher_mod: known from reset edge 0 of 8, both netlists | `make gls-xprop`, `make gls-mod` |
| power, one of eight channels enabled vs all eight, routed netlist, same multiplexer load | <= 40 % | one of eight 4.088 mW, all eight 11.970 mW: 34.1 % (typical corner, routed parasitics, VCD of two 20,000-cycle windows of equal load; 32.9 % on the release 1.0 layout) | `make power` |

## Known issues

- **loop_level_sweep fails its cross-level settle check** (listed in
  `tests/known_failures.txt`; it passed with the former AGC): every channel from 640 to
  6.4 LSB locks, delivers matched frames and holds its AGC average in band, but the check
  that each settle figure lies within 64 bit periods of the 80 LSB reference channel
  fails 2 checks on 2 of the other 7 levels: the carrier frequency entry at 640 LSB
  (31.7 bit periods against the reference's 126.1) and the carrier phase settle at 10 LSB
  (92.8 against 17.0; `make test`). The channels differ in noise, offset sign and phases
  as well as in level, and with the new carrier path that seed-to-seed spread exceeds
  64 bit periods at 64 kbit/s. Two settings rows were tried (specification, Loop settings
  and stability); a wider row met the check in 3 of 12 seed sets in the model at a BER
  loss of 0.55 to 0.64 dB, so the row that the acquisition and BER figures favour stays.
  Re-drawing the same noise and phases at every level would isolate the level, but that
  changes the test and is not done.
- **Timing loop: rare late timing settle figures**. The timing step at mid retards as
  well as advances (specification, Bit synchronizer), and the wide timing gear pulls the
  timing in while the timing lock detector reports it unlocked (specification, Timing
  lock detector and gear). In the receiver model at 12 dB the timing of every link
  settles within the 256-bit budget in model_loop_acquisition_1k (40 links, worst 94.5
  bit periods, `make test`) and in `loop_study.py acquisition` at 2, 8 and 64 kbit/s
  (40 links each, worst 77.1, 129.7 and 79.4). In `loop_study.py study` no link slipped
  a bit, and in its acquisition and level runs the timing settled within 125.5 bit
  periods at every rate and at every level down to 40 dB below the nominal one; but in
  its long runs one 32 kbit/s 20,000-bit link's 16-bit timing window left the 1/8-bit
  band once late in the run (settle figure 16,674 bit periods; no slip, no bit error).
  The carrier's margin in that study is thin: at 64 kbit/s, 30 and 40 dB below the
  nominal level, it settled after 245.5 and 238.0 of the 256 bit periods, 10.5 and 18.0
  bit periods inside the budget, on 4 links per level. A slipped bit, should one occur,
  puts the next sync word one bit off, which the sync-word check at cfg makes a miss, so
  the frame closes with sum_ok low and the channel falls back to SCAN after MISS_LIMIT
  misses: frames are lost, none is marked good (top_bit_slips drives such slips on the
  line). Through
  the RTL every timing settle figure of the loop tests lies within the budget (at most
  87.3 bit periods, loop_level_sweep at 6.4 LSB); at 8 kbit/s loop_stability settled at
  17.1 and loop_agc_steps at 16.0 and 30.8 bit periods (`make test`).
- **A false sync candidate in the random lead bits can put LOCK after the use case 2
  budget** with the loops settled: the candidate costs a frame in CHECK. Of the 4,000
  64 kbit/s links drawn in the receiver model for top_timing_pullin_64k, 2 locked after
  their budget so, both with one lead pattern: the last 25 lead bits match the sync
  word's first 25 with one error and run into the true word (doc/verification.rst). Its
  rate on random leads is estimated, not measured. None of the 4,000 links of
  model_loop_lock_64k locked after its budget (`make test`). top_sync_in_payload shows
  the same cost for a copy in the payload (below).
- **No channel-level test clears a timing lock**: the cover point of a timing lock
  cleared (cp_tl_lock_cleared) is hit only on the unit bench's chained sequences
  (unit_timing_lock). In the loop tests' probe traces every channel sets its timing lock
  once and keeps it to the end (read from the traces of the `make test` run, not checked
  by a test), and model_loop_ber counts no timing lock drop after the budget at 6, 7 and
  8 dB. A line poor enough to clear it (about 2 to 3 dB Eb/N0, reasoned from the split
  fraction of the specification, not run) or one that turns to noise after LOCK is not in
  the suite; only the receiver model's self-check (model_selfcheck) runs a link that
  unlocks in a noise gap and locks again. Through the RTL the return to the wide gear is
  checked on the unit's ports only, not on a channel.
- **Two cycle slips in one frame slot can leave a complemented frame marked good**: the
  frame close catches a single Costas cycle slip anywhere in a frame (its sync word, its
  data, the next sync word). With one slip in a frame's sync word and a second between
  its sum1 word and the SYNC_ERRS-th bit of the next sync word, the frame is complemented
  whole and the next sync word matches in the old polarity: 4 of 925 such slip pairs in
  the receiver model. No slip was seen after the loop budgets in any loop test at 12 dB.
  This and the next three items are line events or settings that the specified
  Fletcher-32 and framing cannot tell from good data; the block marks good only what
  passes both the checksum and the next sync word.
- **A sync word configured as the complement of the line's** locks with the opposite
  polarity and delivers every frame complemented with sum_ok high: Fletcher-32 modulo
  65535 cannot see a complement, and the block cannot tell the transmitter's word. A
  configuration error, not a line event.
- **Sync words whose pattern repeats after 9 to 16 bits** pass the check at cfg (it
  covers offsets 1 to 8) and can lock that far off if the line bits before three sync
  words in a row agree with the word's pattern (about 2 % per frame for a 12-bit period);
  such a frame may close good. The standard words (0x1ACFFC1D, 0xFE6B2840) have no such
  pattern. Reasoned from the specification's formulas, not tested.
- **False-alignment rule, limits**: the rule needs a frame that fails Fletcher-32 *and*
  an off-boundary sync-word match (specification, Frame synchronization, False
  alignment). At SYNC_ERRS = 7 a random payload window matches with about 2.1e-3 per
  bit, so on a poor line four failed 32-word frames in a row also end a true LOCK
  (reasoned from the specification's figures, not tested); at the default SYNC_ERRS = 2
  the receiver model saw no suspect frame on a true alignment in the use case 1 and BER
  runs, whose payloads are random (`model_loop_false_lock`). A payload that carries the
  sync word at a fixed place makes every failed frame of a true LOCK suspect, at any
  SYNC_ERRS: on a poor line four failed frames in a row end the true LOCK, SCAN takes the
  copy first, and the LOCK on the true boundary returns 9 frame slots after the exit (at
  each of the 41 exits below); 105 and 56 frames at 6 and 7 dB went out on the copy's
  alignment with sum_ok low (counted below among the frames not delivered on the true
  boundary). Receiver model,
  64 kbit/s, 32-word frames, the copy at payload bit 4, 400 frames per point (`make test`,
  model_loop_copy_true_lock): true LOCKs ended by the rule, frames not delivered on the
  true boundary, good frames (with a random payload in brackets): 6 dB 27, 244, 19 (60);
  7 dB 14, 132, 133 (199); 8 dB 0, 8, 333 (329); 12 dB 0, 8, 392 (392). 8 of the frames not
  delivered at each point are those of the acquisition, as with the random payload. The
  rule stays: without it a LOCK on the copy would never end. A false LOCK whose true
  sync word never passes within SYNC_ERRS (the transmitter's word differs from the
  configured one by more) is not left. With random lead bits no link of the model or of
  the top-level scenarios locked on the copy first (the loops settle before the first
  true sync word), so the clean-line scenario starts the line mid-frame (`lead_frame`);
  the 9-frame recovery bound from a candidate in CHECK or VERIFY is reached at the top
  level only on that clean line, the 7-frame bound from a LOCK slot after sync-word
  errors. At an exit on an inverted word the status record shows that word's low error
  count beside the unflipped polarity.
- **Frame close costs**: every frame goes out 32 bit periods after its sum1 word; a good
  frame whose next sync word has more than SYNC_ERRS bit errors goes out with sum_ok low
  (about 7e-5 of the frames at 6 dB Eb/N0); a frame whose slot has not closed when a cfg
  write to its channel applies is not delivered (specification, Frame close).
- **unit_issue_reset_ready, unit_cfg_store_reset_ready fail** (listed): both ready
  outputs are low in every cycle that follows a clock edge with `rst` high, and so
  also in the first cycle after reset; a ready high in that cycle would need a
  combinational path from `rst` to an output. The specification (Errors and reset)
  says so; the tests expect ready high in that cycle. In the cycle in which `rst`
  rises the readies still show their earlier value, and a transfer taken there is
  lost with the reset.
- **Rate and length change at 1 kbit/s uses N = 1, not 256 words**: usecase_rate_change
  goes 8 kbit/s with 64 words, 64 kbit/s with 32 words, then 1 kbit/s with a new sync
  word and N = 1, because a 256-word frame at 1 kbit/s lasts 4.16 s of line time and LOCK
  needs three of them. 256-word frames at the top level run at 32 and 64 kbit/s only
  (top_max_length).
- **Status records carry no sequence number**: with a stalling status sink the
  scoreboard matches each record to the earliest equal record of its channel and checks
  that the dropped counts account for every missing record; which channel a dropped
  count belongs to is not checked, and gaps among identical records (steady LOCK) cannot
  be located.
- **Cycle slips at the top level are phase steps on bit boundaries**: top_slip_and_misses
  turns the carrier by 180 degrees between two bits, which the receiver cannot tell from
  a slip; a real slip has a few bad bits while the loop swings through 90 degrees, and a
  step in mid-bit is not tested. The relock budget after MISS_LIMIT misses is met by
  construction (three frames), so it is not stressed.
- **Sync word inside the payload**: top_sync_in_payload produces false candidates on 3 of
  8 channels only (10 candidates in all, each falling back from CHECK); the three
  64 kbit/s channels with false candidates locked after 1,183 to 1,376 bit periods (the
  budget is 832): each false candidate costs a frame in CHECK. The scenario checks the
  lock on the true boundary and the frames, not the budget.
- **Write-queue bound**: the specification's bound (a channel's words at least 8,729
  cycles apart) does not count timing-loop phase steps, which can shorten a bit; the
  margin is large (the queue drains in more than 7,700 of those cycles). A word that
  still finds the queue full drops its frame whole with err_overrun; that case is driven
  by unit_frame_out_queue_full and proved formally, but never arises in the top-level
  scenarios. The same-cycle page free and frame start is in the RTL and a cover point,
  but no test is shown to reach it.
- **Formal proofs** (`make formal`): the frame buffer and frame out are proved at
  CHANNELS 1 (PDR) and 2, 3 and 8 (k-induction with invariants in the harness), at MAXLEN
  2 and 5, not at 16 channels; frame data through the write queue and the RAM, and the two
  units connected, are not proved (bound checkers and unit tests cover them). The
  control-path proof confines the sync word to a set of fixed words; the check itself is
  proved over every word in a proof of its own.
- **One mutant waived as equivalent** (c04, the frame buffer's drop state left clear:
  the register is only set when the channel has no page in FILL, and both readers also
  require a FILL page); no eqy proof is claimed (doc/verification_signoff.rst).
- **Coverage**: the branches not reached by the coverage runs are listed by
  `make coverage` (among them the write-queue-full page release, covered by a formal proof
  and by unit_frame_out_queue_full, which is not a coverage run, and the initial AGC
  code's clamp at zero, which no legal bit-rate word reaches). The loop, BER, use-case and loopback scenarios, the
  top-level scenarios of this release and the Icarus runs are not coverage runs.
- **Top-level lock-time tolerance**: the scoreboard accepts a lock up to 4 samples
  after the model's, reasoned from the skid and the hazard rule, not derived from the
  RTL.
- **Repeated code** (the `duplicates` listing): the unit testbenches share their replay,
  reporting and clock code (157 pairs in tests/unit before, 87 after), but their port
  lists remain; the reference function of the cfg sync-word check (`sync_word_accepted`)
  is written six times, identical, in tb_protocol_monitor, tb_scoreboard,
  usher_cfg_store_ref_checker, tb_issue_cfg_rate, formal_ctrl and formal_sync_check (one
  include under tests/checkers/ could serve all six; it needs an include path in the
  Verilator, Icarus and sby builds), and the wiring of the issue stage and cfg store
  four times (a testbench-only wrapper could serve); usher_demod has 17 copies of the clock-gate-plus-bank pattern;
  usher_mod's formatter has its own modulo-65535 add beside usher_fletcher; the
  false-alignment rule is written out four times beside the RTL and the model, as
  independent references (the frame-sync checker, the formal harness, the unit test's
  generator and model_loop_false_lock), and the frame sync's port hook-up twice (tb_frame_sync,
  formal_frame_sync).
- **usher_mod**: CLK_DIV = 64 is not run at block level (run time); the loopback runs
  without the usher_mod checker (the block tests bind it); usher_mod accepts any sync
  word, so a loopback with a word that usher_demod rejects never locks.
- **Tight LOCK margins**: in top_max_length channel 2 (64 kbit/s, 256-word frames, a lead
  of almost a whole frame) locked after 12,354.6 of 12,736 bit periods; it passes. In the
  receiver model the worst of model_loop_lock_1k's 800 links locked after 487.5 of its
  496 (N = 1 and 296 lead bits: its first sync word ends at bit 328, and LOCK two frames
  later is the earliest the frame synchronizer allows; specification, Loop settings and
  stability); the worst of model_loop_lock_64k's 4,000 links locked after 491.6 of its
  496 (N = 1 and 300 lead bits, first sync word ending at bit 332). top_full_rate's
  1 kbit/s channel 2, which locked after 477.5 of 496 on the
  RTL before the timing step at mid could retard, locked after 237.5 in this tree's run
  (the four 1 kbit/s channels 237.5 to 276.4, each with frames delivered).
- **Timing slips at the top level are bits lost or repeated on the line**
  (top_bit_slips): the receiver's own slip, a strobe skipped or repeated by the timing
  loop, shifts the frame sync the same way but is not driven. A slip undone by a second
  one in the same frame slot leaves the frame to Fletcher-32 alone (specification,
  Sync-word check); the one such case in top_bit_slips was caught by the checksum.
- **The cfg check rejects some sync words** that the requirements do not exclude
  (specification, Sync-word check): words that match themselves 1 to 8 bits off, about
  0.01 % of random words at SYNC_ERRS = 2 and 16 % at 7; such a write sets err_input and
  leaves the channel disabled. The standard words pass at every SYNC_ERRS.
- **CARRIER_INC is set by the integrator with PHASE_W** (round(0.2 x 2^PHASE_W) for 1 MHz
  at 5 MS/s); elaboration checks only CARRIER_INC >= 1, so the default at another PHASE_W
  gives another carrier frequency.
- **Layout margins**: the routed usher_demod meets setup by 0.537 ns at the slow corner
  (s_cfg_sync_word through the cfg store's sync-word check, after the 3.75 ns input
  delay) and hold by 0.065 ns at the fast corner (a write-queue entry into the SRAM's
  data input); usher_mod holds by 0.044 ns at the fast corner on an input path. The port minimum delays are an integration rule: an input must
  not change earlier than 0 ns after the clock edge at the block's clk pin, and a flop
  that captures an output outside may need at most 0.1 ns of hold
  (doc/implementation_flow.rst); KLayout DRC and LVS sign-off decks were not run (the figures are the
  router's DRC and the flow's checks, `make pnr`).
- **One antenna-rule violation in the usher_demod layout** (`make pnr`, pnr-demod): after
  the flow's antenna repair one net, p8_shift_reg_next[11] (the frame synchronizer's
  shift register input), stays over the antenna rule (cumulative metal area ratio 215.75
  against 200, the router's antenna report). `make pnr`'s criteria (every net routed, no
  router DRC violation, no negative slack) are met and its check passes; the flow
  settings did not change in this tree, and no diode was placed by hand. A sign-off run
  would need that net repaired (a diode on its gate or a layer change).
