=====================================
usher-demod: loop verification plan
=====================================

The loop tests check the carrier (Costas), timing (early-late gate) and AGC loops of the
specification (Datapath arithmetic; Loop settings and stability) as acceptance tests,
through the whole block: the stimulus goes through the top-level testbench (tb_top and its
bus-functional models) into ``usher_demod``, and a probe bound into ``usher_demod`` traces
every strobe. The figures are measured by ``make test`` (tests ``loop_*``, registered in
``tests/loop/loop.mk``) and printed as ``FIGURE`` lines. Seven model loop checks
(``model_loop_*``, same file) run the receiver model alone on many noise seeds, for the
statistics that an RTL run cannot afford; two of them measure the false-alignment rule of
frame sync, one on the lines of two use-case scenarios and on payload copies, one on a
true LOCK whose payload carries the sync word; two measure the LOCK time of use case 2 on
framed links, at 1 kbit/s and at 64 kbit/s.

.. contents::
   :local:

1. What runs
============

=====================  =====================================================  ============================
file                   role                                                   written at test time
=====================  =====================================================  ============================
tests/cases/loop_*     the six cases: channels, rates, offsets, levels,       -
                       named seeds (stimulus and Verilator initial state)
tests/loop/            generates the case's stimulus with the project's       build/loop/<case>/stim.*,
loop_stim.py           transmitter and stimulus writer; draws the random      scenario.json (the true
                       carrier and timing phases from the case seed and       phases), expected.txt,
                       keeps them; round-robin multiplexer; expected frames   run_args.txt
                       from the receiver model
tests/loop/            bound into ``usher_demod`` (Verilator build of the     build/loop/<case>/trace.txt
usher_loop_probe.sv    loop tests only, with tb_top and every bound checker)
and its bind file
tests/loop/            compares the trace with the model, measures settling   figures, PASS or FAIL
loop_check.py          against the line truth, checks each test
tests/model/           model loop checks and the settings study: the          build/loop/model_loop_*.txt
loop_study.py          receiver model on a NumPy BPSK link (random carrier
                       and timing phase, AWGN, 12-bit ADC), many seeds
=====================  =====================================================  ============================

Probe trace, one line per strobe sample, sampled at the context write ports:

* ``T`` at P7 (partition A and C write ports): cycle, channel, channel-sample index, mid or
  boundary, restart, ``carrier_freq``, ``carrier_phase`` and the carrier proportional step
  (written phase minus the advanced phase), ``agc_code`` and ``agc_average`` (6 fraction
  bits), ``bit_phase``, ``bit_rate_adjust``, the phase error, the timing error (mid
  strobes), the bit decision (boundary strobes), the normalized sums of the sample (from
  P6), the frequency-aid error ``fll_error`` (P7 register), ``lock_average``,
  ``carrier_lock``, ``timing_average`` and ``timing_lock`` (partition C write port). The
  probe's bind allows no implicit net, so a probe port that names a signal ``usher_demod``
  no longer has stops the build.
* ``D`` at P4: the dumped sums ``dump_i``, ``dump_q``, the bit sum and the largest
  magnitude of the running I and Q sums in the window.

RTL against the model: for every channel the analysis runs the receiver model on the
channel's samples with its per-strobe trace and compares every field of every strobe
record, every bit decision, and the dumped sums with the model's exact (unbounded integer)
sums, bit for bit. Any difference fails the test and names the first strobe and field. The
testbench's own checks (frames and lock events against the model, good frames against the
transmitted truth, protocol monitor, bound checkers) must pass as well.

Why Verilator only: the runs are 2.4 to 45.5 million cycles; at the measured 50,000 to
150,000 cycles/s of the Verilator build (the lower figure under a full machine) this is
30 s to 15 minutes, and Icarus is far slower than the test time budget allows. Icarus also
has no ``bind``, which the probe needs.

2. Run lengths
==============

Eight channels back to back (round robin, a channel every 8 cycles, above the 7-cycle
hazard spacing, so no stall) cost 8 cycles per channel sample. Planned at about 150,000
cycles/s on one core:

================  ===========  ========  ===============  =========================================
test              rates        duration  cycles           bits per channel
================  ===========  ========  ===============  =========================================
loop_acquisition  1, 8, 64 k   400 ms    16.0 M (~110 s)  400, 3,200, 25,600
loop_stability    1, 2, 8,     400 ms    16.0 M (~110 s)  400 (5000 samples per bit), 800 (2500),
                  32, 64 k                                3,200 (625), 12,800 (156), 25,600 (78)
loop_inverted     8, 64 k      100 ms    4.0 M (~30 s)    800, 6,400
loop_fullscale    1 k          400 ms    16.0 M (~110 s)  400
loop_level_sweep  64 k         60 ms     2.4 M (~20 s)    3,840
loop_agc_steps    1, 8, 64 k   1,300 ms  45.5 M (5 to     1,300, 10,400, 83,200 (seven channels, one
                                         15 minutes)      sample each every 7 cycles)
================  ===========  ========  ===============  =========================================

The stimulus and the model run (before the simulation) take 10 to 60 s per case. Under
parallel load the simulation rate drops to about half. loop_agc_steps has a time limit of
2,700 s instead of the default 900 s (``LOOP_TIMEOUT_agc_steps`` in ``tests/loop/loop.mk``):
at 1 kbit/s 1,000 bits after the budget cannot be had in less.

3. Settled: the definition
==========================

Time is counted in bit periods from enable (channel-sample index / samples per bit). Each
measure is a trailing window of 16 bit periods (32 strobes); the settle point of a loop is
the end of the first window after which the condition holds at every later strobe to the
end of the run, so a figure below about 16 is not possible (32 strobes; figures of 15.7
to 15.9 come where timing steps advanced the first strobes) and a single excursion late
in the run moves the figure to that point.

=========  ==================================================================================
loop       settled when, from then on
=========  ==================================================================================
carrier    (a) the window mean of the carrier frequency estimate (``carrier_freq`` in Hz)
           is within 50 Hz of the true offset, (b) the window RMS of the carrier phase
           error against the line carrier, modulo 180 degrees, is at most 30 degrees, and
           (c) every decided bit equals the transmitted bit under one polarity
timing     the window mean of the distance between the receiver's bit boundary and the
           line's bit boundary is at most 1/8 bit; also, after the budget, the mean timing
           error is within 5% of the mean arm amplitude
AGC        ``agc_code`` is within two code steps (2.05 dB at most) of its final value and
           the window mean of ``agc_average`` (its integer part) is inside the band
           AGC_LOW .. AGC_HIGH (800 .. 1100)
=========  ==================================================================================

The figures also report the strict variants: the first entry into the carrier frequency and
timing bands (``carrier_entry_bits``, ``timing_entry_bits``), the last change of the AGC
code (``agc_constant_bits``), the number of AGC steps after the budget, the first strobe
with ``carrier_lock`` set (``carrier_lock_bits``) and the lock detector's drops after the
budget.

With the fine-step AGC the AGC band is tighter than before: the former definition allowed
one shift step (6 dB) around the final value, the present one two code steps (about 2 dB).

A first version of these bands (frequency within 20 Hz, phase within 30 degrees and
boundary within 1/8 bit on every single strobe, AGC shift exactly constant) was run on
loop_acquisition; it turned isolated noise excursions late in long runs into settle
figures of the run length at every rate, so the windows were added and the frequency band
widened to a quarter of the offset. The budget itself (256 bit periods, from the
requirements) is unchanged.

4. The tests
============

loop_acquisition
   Eight channels: 1 kbit/s at +200 and -200 Hz (two each, timing offsets +20 and
   -30 ppm), 8 and 64 kbit/s at +200 and -200 Hz; random carrier and timing phase; Eb/N0
   12 dB with the noise at 500 LSB; loop settings from the specification's table. Prints
   ``FIGURE loop_settle channel= rate= offset_hz= carrier_bits= timing_bits= agc_bits=
   limit=256`` and fails if any figure is above 256 or never reached.

loop_stability
   78, 156, 625, 2500 and 5000 samples per bit (64, 32, 8, 2 and 1 kbit/s) with the settings
   table, +-200 Hz, Eb/N0 12 dB. After the 256-bit budget: no change of the Costas polarity
   (31-bit majority vote of decision against the transmitted bit), no repeated or skipped
   bit (the receiver's bit against the line bit), no error burst (3 or more errors within
   32 bits). Prints ``FIGURE loop_stability`` per channel. Settle figures are printed, not
   gated (loop_acquisition gates them).

loop_inverted
   Four of eight channels carry the inverted carrier (8 and 64 kbit/s). The analysis finds
   the Costas lock point (0 or 180 degrees) from the DCO phase against the line carrier;
   with the loops locked (phase settled and decisions consistent within the budget) the
   bits' polarity must equal ``inverted xor lock point``, the model's frame sync polarity
   must equal it (an inverted match), and the channel must deliver good frames that match
   the model and the transmitted truth.

loop_fullscale
   1 kbit/s: full-scale carriers (amplitude 2047 LSB; one clipped at 1.5 times full scale;
   one with 300 LSB noise) and square waves clipped to -2048 .. 2047, at 0 and +-200 Hz.
   Prints the largest dumped sums, running sums and bit sums against the ACC_W range
   (2^24 - 1; bit sum 2^25 - 1) and the specification's half-window bound of 2,951
   samples; no overflow means the RTL sums equal the model's exact integers; frames must
   match the model.

loop_level_sweep
   64 kbit/s, carrier amplitudes 640, 320, 160, 80, 40, 20, 10 and 6.4 LSB (40 dB) with
   the noise scaled to keep Eb/N0 at 12 dB. The top is 640 LSB because the noise sigma is
   1.11 times the amplitude at this rate: above it the 12-bit ADC clips more than about
   2% of the samples. The AGC average after the budget must be inside 800 .. 1100, every
   channel must lock and deliver matched frames, and the carrier frequency entry, carrier
   phase settle, decision settle and timing entry must be within 64 bit periods of the
   reference level (80 LSB). A level sweep at 1 kbit/s was not run through the RTL (run
   time); the model study runs one (below).

loop_agc_steps
   Seven channels: 1 kbit/s at +200 and -200 Hz (three, one at -30 ppm), 8 and 64 kbit/s
   at +200 and -200 Hz, Eb/N0 12 dB, 1,300 ms. Counts the changes of ``agc_code`` after the
   256-bit budget and prints ``FIGURE loop_agc_steps channel= rate= offset_hz=
   steps_after_budget= bits_after_budget= steps_per_1000_bits= limit=1.00``; fails if a
   channel makes more than one step per 1,000 bits, or has fewer than 1,000 bits after the
   budget (then the figure cannot be formed). The settle figures are printed, not gated.

Model loop checks (``model_loop_*``, receiver model only, ``tests/model/loop_study.py``;
settle, slip and error definitions as above, on the study's link with its own seeds):

model_loop_acquisition_1k
   1 kbit/s at +200 and -200 Hz, Eb/N0 12 dB, 20 seeds each, 600 bits: the carrier must
   settle within 256 bit periods and no carrier or timing slip may follow. Prints a
   ``FIGURE model_acquisition_1k_run`` per link and the summary ``FIGURE
   model_acquisition_1k`` (also the timing figures, not gated here).
model_loop_agc_steps
   1, 8 and 64 kbit/s, +-200 Hz, 12 dB, 6 seeds each, 4,000 bits: AGC steps per 1,000 bits
   after the budget, at most 1 (``FIGURE model_agc_steps``).
model_loop_ber
   64 kbit/s, +-200 Hz, 4 seeds each, 20,000 bits, at 6, 7 and 8 dB: BER after the budget
   against Q(sqrt(2 Eb/N0)); fails beyond 1 dB (the requirement), reports the
   implementation loss against the 0.5 dB design goal, and counts the carrier and timing
   lock detectors' drops after the budget (``carrier_lock_drops``, ``timing_lock_drops``;
   printed, not gated) (``FIGURE model_ber_64k``).
model_loop_false_lock
   The false-alignment rule (specification, Frame synchronization: False alignment and
   Recovery). The check derives every LOCK boundary's next state and suspect count again
   from the state table and fails on a difference from the model; it places every boundary
   against the line truth: the true boundary, the payload copy or another bit.

   * True alignments: the lines of use case 1 (``top_acceptance``, seed
     acceptance-mixed-12dB) and of the BER use case (``usecase_ber_64k``, seeds ber-64k-6dB,
     ber-64k-7dB and ber-64k-8dB), each channel's samples made as the stimulus writer makes
     them, so the figures belong to the runs of top_acceptance and ber_64k. It counts LOCK
     exits by the false-alignment row apart from MISS_LIMIT exits, suspect frames, the
     longest run of suspect frames and the closest off-boundary window in LOCK (fewest bit
     errors against the sync word in either polarity); it fails on an exit by the rule on a
     true boundary (``FIGURE model_false_lock_true``, and ``model_false_lock_true_channel``
     per channel). The study link of model_loop_ber carries no frames, so it has nothing to
     measure here.
   * Payload copy: 64 kbit/s, N = 3, sync word 1ACFFC1D copied at payload bit X = 4 .. 15
     (X cycles over the links), the other payload bits random, 16 dB with the noise at
     400 LSB, +-200 Hz alternating, random carrier and timing phase, 48 links of 3,000 bits
     per variant from seed false-lock-copy-64k. Variants: ``random_lead`` (random lead bits,
     as the transmitter draws them), ``frame_tail`` (the lead bits are the tail of a frame,
     as if the line ran before the enable) and ``early_errors`` (random lead bits; the true
     sync words of the first six frames carry bit errors at bits 1, 11 and 21, bit 31 first
     on the line, so SCAN cannot take them). For a link that locks on the copy, the
     recovery runs from the start of the false candidate's first slot that saw the true
     sync word with at most SYNC_ERRS errors to the LOCK on the true boundary, against 7
     frames (784 bit periods) from a LOCK slot and 9 frames (1,008) from a CHECK or VERIFY
     slot. On the clean variants, the LOCK on the true boundary must come within 256 bit
     periods + 3 frames + 7 frames (1,376) of enable; early_errors holds the true word back
     for six frames, so there the figure is printed, not checked. It fails on a recovery
     over its bound or not measured, a link that never reaches LOCK on the true boundary, an
     early_errors link whose first LOCK is not on the copy, an exit by the rule on the true
     boundary (the copy passes in every true slot, whose checksum holds) and a frame marked
     good on the copy (``FIGURE model_false_lock_copy`` per variant,
     ``model_false_lock_copy_link`` per link).
model_loop_copy_true_lock
   A true LOCK on a payload that carries the sync word at a fixed place (specification,
   Frame synchronization: False alignment and Recovery): 64 kbit/s, N = 32, sync word
   1ACFFC1D copied at payload bit 4 of every frame, random lead bits, random carrier and
   timing phase, noise at 500 LSB, +-200 Hz alternating; 4 runs of 100 counted frames per
   point at 6, 7, 8 and 12 dB from seed copy-true-lock-64k, each line once with the copy
   and once with those 32 bits left random (same noise). Per point it counts exits by the
   rule from a true boundary, the counted frames not delivered on the true boundary (those
   of the acquisition and those that went out on another alignment with sum_ok low
   included), good frames, and the frame slots from each such exit to the next LOCK on
   the true boundary. Checks, after each such exit whose true sync words up to that LOCK
   all arrive with at most SYNC_ERRS errors (Recovery's premise; an exit outside it is
   counted, not checked): SCAN takes its first candidate within one frame, and the LOCK on
   the true boundary follows within 9 frames (5,184 bit periods) of a false candidate,
   which is still in CHECK when the true word passes, or within 2 frames of the true word
   itself. It also fails on an exit by the rule from a true boundary with the random
   payload (four suspect frames in a row on a true alignment do not occur there), on no
   exit measured with the copy, and on a LOCK boundary that differs from the state table
   (``FIGURE model_copy_true_lock`` per payload and point, ``model_copy_true_lock_run``
   per run).
model_loop_lock_1k
   LOCK within 256 bit periods plus three frames of enable (requirements, use case 2, under
   the use case 1 conditions) at 1 kbit/s where the timing loop pulls in longest: 800
   links from seed lock-1k-timing-pullin, the settings table's 1 kbit/s row, sync word
   1ACFFC1D, N uniform in 1 .. 4, 0 .. 300 random lead bits, then frames of random data
   (the transmitter's formatter), NRZ-L BPSK with no timing offset or drift, timing phase
   uniform in 0.5 .. 0.6 bit (the line's bit edge half a bit or more from the receiver's
   initial boundary), carrier offset uniform in +-200 Hz, random carrier phase, carrier
   amplitude uniform in 20 .. 68 LSB with the noise set for Eb/N0 12 dB (sigma = A
   sqrt(5000 / (4 Eb/N0)), 178 to 604 LSB, so the ADC clips beyond 3.3 sigma only). A link
   runs until the model's first LOCK event, or for twice its budget; the LOCK time is (its
   sample index + 1) / 5000 bit periods. It fails on every link whose LOCK comes after its
   budget (496 bit periods at N = 1 to 640 at N = 4) or not within the run. Prints ``FIGURE
   model_lock_1k`` (links, misses, the worst LOCK time with its budget and their ratio, the
   median LOCK time and ratio) and a ``FIGURE model_lock_1k_link`` line for each miss; the
   report file holds that line for every link.
model_loop_lock_64k
   The same check at 64 kbit/s, the row with the narrowest timing loop, from the early-late
   detector's null (specification, Timing lock detector and gear): 4,000 links from seed
   lock-64k-timing-null, the settings table's 64 kbit/s row, timing phase uniform in
   0.45 .. 0.55 bit (the line's bit edge about half a bit from the receiver's initial
   boundary), carrier amplitude uniform in 150 .. 600 LSB with the noise set for Eb/N0
   12 dB (sigma 167 to 666 LSB, so the ADC clips beyond 2.2 sigma only), the rest as
   model_loop_lock_1k; the LOCK time is (its sample index + 1) / 78.125 bit periods. It
   fails on every link whose LOCK comes after its budget or not within the run. Prints
   ``FIGURE model_lock_64k`` and a ``FIGURE model_lock_64k_link`` line for each miss; the
   report file holds that line for every link.

``python3 tests/model/loop_study.py study`` (not in ``make test``) runs the whole table:
the linear model at both band edges, acquisition, long runs and a level sweep down to
-40 dB; ``--row`` and ``--set`` run an alternative row or model constant, as the
specification's tuning notes cite them.

5. Results and known issues
===========================

Measured by ``make test`` (tests ``loop_*`` and ``model_loop_*``) in one run of this
tree's RTL, model and tests (148 tests, ``JOBS=3``), with the specification's present
settings table (fine-step AGC, frequency aid, carrier lock detector; 64 kbit/s row 6, 6,
0, 4, 10), the timing step at mid that retards as well as advances the bit NCO, and the
timing lock detector with its two-shift wide gear. In every RTL run the trace, the timing
lock detector's fields included, equals the model's bit for bit (``FIGURE loop_rtl_model
... exact=8``, ``exact=7`` for the seven channels of loop_agc_steps), so a missed figure
below is a property of the design and its settings, not an RTL fault.

================  ======  ==========================================================================
test              result  figures (bit periods from enable; limit 256)
================  ======  ==========================================================================
loop_acquisition  PASS    1 kbit/s: carrier 44.6 .. 52.3, timing 32.1 .. 49.5, AGC 36.8 .. 43.7;
                          8 kbit/s: carrier 72.6 and 58.3, timing 39.6 and 15.9, AGC 26.8 and
                          32.0; 64 kbit/s: carrier 64.7 and 112.3, timing 33.7 and 15.8, AGC 16.9
                          and 16.3. After the budget: at most one AGC step per channel, carrier
                          frequency window peak 2.7 .. 25.0 Hz (band 50), boundary peak 0.023 ..
                          0.105 bit (band 0.125), mean timing error at most 0.022 of the arm
                          (limit 0.05); carrier lock detector set after 26.4 .. 61.1 bit periods
loop_stability    PASS    no carrier slip, timing slip, error burst or bit error after the
                          budget at 78 (25,345 and 25,344 bits), 156 (12,544), 625 (2,944), 2500
                          (544 each) and 5000 (144 and 143) samples per bit; settle figures
                          (printed): carrier 38.1 .. 137.7, timing 16.0 .. 84.6, AGC 16.0 .. 45.5
loop_inverted     PASS    inverted channels decide inverted bits against the carrier lock point;
                          frame sync takes the same polarity; every channel delivers matched
                          frames (30 on each 64 kbit/s channel, 4 or 5 on the 8 kbit/s
                          channels); timing settle 16.0 .. 52.3
loop_fullscale    PASS    largest running sum 3,316,046 (square wave), bit sum 6,630,046, against
                          16,777,215 and 33,554,431 (ACC_W); RTL sums equal the model's
loop_level_sweep  FAIL    640 .. 6.4 LSB (40 dB): every channel's AGC average inside 800 .. 1100
                          (868 .. 920), every channel locks (448.8 .. 606.1 bit periods, limit
                          832) and delivers 16 or 17 matched frames; 2 checks fail on 2 of the
                          other 7 levels: carrier frequency entry 31.7 (640 LSB) against the
                          80 LSB channel's 126.1, carrier phase settle 92.8 (10 LSB) against
                          17.0; the reference's timing entry is 60.6 (see below)
loop_agc_steps    PASS    steps after the budget: 1 kbit/s 0, 0, 0 in 1,044 bits each; 8 kbit/s
                          0 and 0 in 10,144 bits; 64 kbit/s 0 and 1 in 82,944 bits (0.01 per
                          1,000 bits on the -200 Hz channel); limit 1 per 1,000 bits; no carrier
                          lock drop after the budget; timing settle (printed) 15.9 .. 48.7
================  ======  ==========================================================================

Model loop checks (receiver model, study link; 12 dB unless stated):

==========================  ======  ===================================================================
test                        result  figures
==========================  ======  ===================================================================
model_loop_acquisition_1k   PASS    40 links (20 seeds, +-200 Hz): carrier settled within 80.6 bit
                                    periods (median 48.5), no slip; timing settled within the
                                    budget on every link (worst 94.5), not gated here
model_loop_agc_steps        PASS    0, 3 and 0 steps in 44,925 bits after the budget at 1, 8 and
                                    64 kbit/s (0, 0.067 and 0 per 1,000 bits; worst link 0.27)
model_loop_ber              PASS    64 kbit/s, 157,952 bits per point: 6 dB BER 3.65e-3 (theory
                                    2.39e-3), 7 dB 1.15e-3 (7.73e-4), 8 dB 3.36e-4 (1.91e-4):
                                    implementation loss 0.44, 0.33 and 0.38 dB (limit 1 dB, design
                                    goal 0.5 dB); timing RMS 0.042, 0.038 and 0.034 bit; carrier
                                    lock drops 27, 0 and 0; timing lock drops 0, 0 and 0
model_loop_false_lock       PASS    true alignments: use case 1, 8 channels, 172 frames in LOCK; BER
                                    use case at 6, 7 and 8 dB, 335, 336 and 335 frames, of which
                                    290, 164 and 51 failed Fletcher-32. No off-boundary match, so no
                                    suspect frame (longest run 0 of 4) and no exit by the rule
                                    (limit 0); no MISS_LIMIT exit either; closest off-boundary
                                    window 3 errors at 6 dB, 4 at 7 dB, 8 dB and in use case 1
                                    (SYNC_ERRS 2). Payload copy, 48 links per variant:
                                    random_lead: no LOCK on the copy, LOCK on the true boundary
                                    within 371.5 bit periods; frame_tail: 22 LOCKs on the copy, each
                                    caught in CHECK and ended by the rule, recovery 960.9 .. 972.1
                                    (bound 1,008), true LOCK within 1,035.5 (limit 1,376);
                                    early_errors: 48 of 48 on the copy first, recovery from a LOCK
                                    slot 737.0 .. 748.0 (bound 784), true LOCK 1,375.7 .. 1,483.7
                                    (not checked). No exit from a true boundary, no frame marked
                                    good on a copy
model_loop_copy_true_lock   PASS    copy at payload bit 4, 6, 7, 8 and 12 dB: 27, 14, 0 and 0 true
                                    LOCKs ended by the rule, all 41 within Recovery's premise; at
                                    each the LOCK on the true boundary came 9 frame slots after the
                                    exit and at most 5,148 bit periods after the first candidate
                                    (bound 5,184); no MISS_LIMIT exit. Random payload: no exit by
                                    the rule (limit 0). 114 s with ``--jobs 2``
model_loop_lock_1k          PASS    800 links at 1 kbit/s, timing phase 0.5 .. 0.6 bit: 0 LOCKs
                                    after the budget (limit 0); worst LOCK 487.5 bit periods
                                    against its 496 (0.983 of the budget, N = 1), median 386.0
                                    (0.670 of the budget). 115 s with ``--jobs 2``
model_loop_lock_64k         PASS    4,000 links at 64 kbit/s, timing phase 0.45 .. 0.55 bit: 0
                                    LOCKs after the budget (limit 0); worst LOCK 491.6 bit periods
                                    against its 496 (0.991 of the budget, N = 1, 300 lead bits),
                                    median 397.5 (0.692 of the budget). 89 s with ``--jobs 2``
==========================  ======  ===================================================================

The BER of the RTL at 6, 7 and 8 dB is measured by ber_64k (doc/verification_usecases.rst):
with these settings 0.44, 0.49 and 0.29 dB from theory (8 channels, 171,520 to 172,032
bits per point).

Known issues and weaknesses found by these tests:

* loop_level_sweep fails its cross-level check (listed in ``tests/known_failures.txt``):
  the check compares channels that differ in noise, carrier offset sign and phases as well
  as in level, and with the present carrier path the spread of the entry and settle
  figures between noise seeds at 64 kbit/s exceeds its 64 bit periods. The model's version
  of the check (``python3 tests/model/loop_study.py level_sweep``, 12 seed sets) is met in
  0 of 12 with the present row and with the former row (6, 5, 0, 3, 7), and in 3 of 12
  with the frequency aid off (kf = 12) and bit shifts 3 and 9 (which costs 0.64, 0.55 and
  0.58 dB of BER, ``loop_study.py ber --row 64000:6,5,12,3,9``). Lock, frames and the AGC
  band, the use of the test, pass at every level. Not resolved: the check needs either the
  same noise and phases on every level (the stimulus writer draws them per channel) or a
  tolerance derived from the seed spread, which is a change of the test and not made here.
* Timing loop under noise (specification, Loop settings and stability): the step at mid
  advances and retards the NCO (bit_second_half), so the timing wanders only by the noise
  of a symmetric loop. In the study's runs (``loop_study.py study``) no link slipped a bit,
  and in its acquisition and level runs the timing settled within 125.5 bit periods at
  every rate down to 40 dB below the nominal level; one late settle figure remains: a
  32 kbit/s 20,000-bit link whose 16-bit timing window left the 1/8-bit band once late in
  the run (without a slip or a bit error). The carrier's margin there is thin: at
  64 kbit/s, 30 and 40 dB below the nominal level, it settled after 245.5 and 238.0 of
  the 256 bit periods (4 links per level). Slipped bits on the line are driven by
  top_bit_slips.
* No loop test clears a timing lock: in the probe traces of these runs every channel
  sets ``timing_lock`` once and keeps it to the end (read from the traces, not checked
  by the tests), and model_loop_ber counts no timing lock drop after the budget at 6 to
  8 dB. A line poor enough to clear it (about 2 to 3 dB Eb/N0, reasoned from the split
  fraction of the specification, not run) or one that turns to noise after LOCK is not
  run through the RTL; the unit bench's chained sequences clear the lock
  (doc/verification_units.rst), and the model's self-check runs one link that unlocks in
  a noise gap and locks again.
* A false sync candidate in the random lead bits costs a frame in CHECK and can put LOCK
  after the budget with the loops settled. No link of model_loop_lock_64k missed its
  budget, for this or any reason; among the 4,000 links drawn in the receiver model with
  top_timing_pullin_64k's seed two did, both with one lead pattern (doc/verification.rst).
  The rate on random leads is estimated, not measured.
* The settle bands (50 Hz, 30 degrees, 1/8 bit, 16-bit window) were chosen after the
  first runs had been seen; the 256-bit limit is the requirement's.

* model_loop_false_lock, random_lead: with random lead bits the first true sync word
  precedes every copy on the line, and at 16 dB the decisions are right within the first
  few tens of bits, so SCAN meets the true word first on every link; a LOCK on the copy
  needs the line to run before the enable (frame_tail) or the first true words to be
  missed (early_errors). The 6 dB frames on true alignments show no off-boundary match in
  335 frames (the specification estimates 1.4e-4 per 32-word slot), so the margin of the
  rule there is shown by the closest window (3 errors, one above SYNC_ERRS) and not by a
  count.

Not run: a 1 kbit/s level sweep through the RTL (run time), any loop test in Icarus (no
``bind``, run time), loop figures at other Eb/N0 than 12 dB through the RTL other than
the BER use case.
