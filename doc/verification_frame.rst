=============================================
usher-demod: frame units, unit test plan
=============================================

Unit tests of ``usher_frame_sync``, ``usher_fletcher``, ``usher_frame_buffer`` with
``usher_frame_out`` (also under the worst-case word pattern of the write queue),
``usher_fifo``, ``usher_status``, and the wrappers ``usher_ram_1p`` and
``usher_clock_gate``. They are written from the specification (sections 6, 7 and 10);
the RTL was read only for module names, parameters, ports, for the bound checkers the
names of internal signals, and for the probes of "Limits of these tests" the lines that
were changed in a copy. Expected values come from the receiver
model (``tests/model/usher_model.py``) or from an independent reference in the generator
or bench, never from the design.

All tests are registered in ``tests/unit/frame.mk`` and run by ``make test``. Verilator runs
use ``--assert``, random initial state (``+verilator+rand+reset+2`` with the
verilator-initial seed) and the bound checkers of the units they instantiate (frame
buffer, frame out, FIFO, status). Icarus runs
have no checkers: Icarus has no ``bind`` and no concurrent SVA. Seeds are fixed and named
by subject (frame-sync, frame-sync-variant, fletcher, frame-buffer, frame-buffer-small,
frame-queue, fifo, status, ram-1p, clock-gate, verilator-initial) in the frame seeds list under ``tests/cases/``;
generated vectors go to ``build/unit_frame/`` at test time.

.. contents::
   :local:

Tests
=====

==============================  =========  ====================================================
test                            simulator  what
==============================  =========  ====================================================
unit_frame_sync                 Verilator  default parameters (MAXLEN 256, SYNC_ERRS 2,
                                           MISS_LIMIT 3)
unit_frame_sync_p0              Verilator  MAXLEN 1, SYNC_ERRS 0, MISS_LIMIT 1
unit_frame_sync_p7              Verilator  MAXLEN 1024, SYNC_ERRS 7, MISS_LIMIT 15
unit_frame_sync_icarus          Icarus     default parameters
unit_frame_sync_p0_icarus       Icarus     MAXLEN 1, SYNC_ERRS 0, MISS_LIMIT 1
unit_fletcher                   Verilator  published values, edges, bit flips, complemented
                                           and random frames, each ended by a frame close
unit_fletcher_icarus            Icarus     the same vectors
unit_frame_out                  Verilator  frame buffer + frame out, CHANNELS 8, MAXLEN 256,
                                           checkers bound
unit_frame_out_small            Verilator  CHANNELS 3, MAXLEN 5 (channel count not a power of
                                           two, pages of 8 words), checkers bound
unit_frame_out_one              Verilator  CHANNELS 1, MAXLEN 1, checkers bound
unit_frame_out_queue_full       Verilator  CHANNELS 8, MAXLEN 256, no checkers bound, with
                                           the write-queue-full case
unit_frame_out_icarus           Icarus     CHANNELS 8, MAXLEN 256, with the
                                           write-queue-full case
unit_frame_out_small_icarus     Icarus     CHANNELS 3, MAXLEN 5, with the write-queue-full
                                           case
unit_frame_queue                Verilator  write queue and gapless output, worst-case word
                                           pattern, CHANNELS 16, MAXLEN 256, checkers bound;
                                           prints the FIGURE lines
unit_frame_queue_small          Verilator  the same bench at CHANNELS 3, MAXLEN 5
unit_frame_queue_small_icarus   Icarus     CHANNELS 3, MAXLEN 5, 3 random frames per channel
unit_fifo                       Verilator  nine FIFO shapes (DEPTH 1 .. 64), checker bound
unit_fifo_icarus                Icarus     the same
unit_status                     Verilator  status unit, checkers bound
unit_status_icarus              Icarus     the same
unit_ram_1p                     Verilator  4096 x 16 behavioural array
unit_ram_1p_odd                 Verilator  40 x 20
unit_ram_1p_icarus              Icarus     4096 x 16
unit_clock_gate                 Verilator  simulation model of the clock gate
unit_clock_gate_icarus          Icarus     the same
unit_frame_checkers             Verilator  deliberate test bugs (below); ``make frame-planted``
==============================  =========  ====================================================

Not run in Icarus, for time: unit_frame_sync_p7 (426,000 steps), unit_frame_out_one and
the worst-case pattern at CHANNELS 16 and MAXLEN 256 (7.3 million cycles; Icarus runs
about 12,000 cycles a second, so it runs the bench at CHANNELS 3, MAXLEN 5 only).
The frame buffer has no bench of its own: it is tested together with frame out in
``tests/unit/frame_out/tb_frame_out.sv``, as stage P9 and the sink drive them.

usher_frame_sync
================

``gen_frame_sync.py`` builds receiver bit streams (sync word, data, Fletcher words, MSB
first; line inversion for the Costas ambiguity) and runs ``model.frame_sync`` over them
with the context fed back; the bench holds the context (``sync_seen`` and
``suspect_count`` included) and compares every output of each step with the model. The
word fields are compared only with ``word_valid`` (the model defines them only then).
Idle steps (``bit_valid`` low, random decision) are mixed in and must leave the context
unchanged. ``check_match`` is an input that the vectors give at every step: the model's
Fletcher-32 step run on the trace's word events (as the pipeline makes it), or a value
planted at each LOCK close (high only at a close on a transmitted sync word, or as the
scenario says) with a random value at every other step, which the unit must not read.
Each directed scenario is drawn until the model shows the event it is meant to cover at
the planted bit (for example "SCAN left exactly at the planted word"); one that cannot be
drawn stops the generator, so the test fails.

* Sync word with 0 .. SYNC_ERRS + 1 bit errors, plain and inverted, evaluated in SCAN,
  CHECK, VERIFY and LOCK (inverted in LOCK is a cycle slip: the line stays inverted).
* CHECK and VERIFY failures: too many errors and an inverted word (not accepted there).
* MISS_LIMIT - 1 and MISS_LIMIT consecutive misses (and one miss), flywheel frames
  delivered while LOCK holds.
* The sync word inside the payload during SCAN, plain and inverted, word-aligned and not:
  the false CHECK is rejected at its boundary, LOCK comes only on the true alignment, and
  every word event sits at the end of a transmitted word and carries it (no frame from
  the false alignment). The same word in the payload in LOCK is ignored.
* Frame lengths 1, 2, 3 and MAXLEN: LOCK and exactly (frames - 2) x (N + 2) words.
* Six random streams with random lengths, sync errors, inversions, junk and data bit
  errors; 3,000 single steps from random legal contexts near boundaries and word ends.
* False alignment (section 6): a copy of the sync word at a fixed payload offset of
  every frame (in the data words, so that the true alignment's checksum covers it; with
  MAXLEN 1 over the checksum words, with check_match planted), the true sync words of
  the first frames sent with 16 bit errors. For each scenario the generator derives
  from the stream's layout, not from the model, the bit where SCAN takes the copy of
  frame 0, the false LOCK two frames later, the suspect count after every LOCK close,
  the close where LOCK ends (SCAN, miss count 0, polarity kept), the CHECK on the next
  true sync word in the line's polarity and the LOCK on it two frames later, held to
  the end; every word event after that LOCK must be a transmitted word. Cases: the true
  word late (first LOCK slot sees it: exit at the 4th close, true LOCK within 7 frames
  of the first suspect slot, the Recovery bound), the true word already present while
  the candidate is in CHECK (within 9 frames of that word), two LOCK slots without the
  true word (not suspect: exit at the 6th close), an inverted copy, the count started
  over by a slot without the true word and by a slot planted with a good checksum (at
  the 2nd and the 4th close), the exit on an inverted copy (an inverted hit: no flip,
  sync_errors 0, not confirmed) for both copy polarities, and the exit on the
  MISS_LIMIT-th miss (copies missed with SYNC_ERRS + 1 errors; close max(4, MISS_LIMIT)).
* A true LOCK with FALSE_LOCK_FRAMES + 2 frames failing their checksum (one data bit
  inverted) and no off-boundary match, twice, and with a plain or inverted copy in
  every frame's data and good checksums: LOCK held, suspect count 0 throughout,
  sync_seen high from each copy's last bit to the close.
* A timing slip (one extra line bit in LOCK): miss j at close j + 1 with suspect count
  j - 1, so LOCK ends at miss min(MISS_LIMIT, 5), by MISS_LIMIT or, at MISS_LIMIT 15,
  by the false-alignment row; SCAN takes the late word at the next bit.
* One step at a LOCK boundary for every suspect count (0 .. 3), sync_seen,
  check_match, miss count (0 and MISS_LIMIT - 1) and boundary word (a hit and an
  inverted hit with SYNC_ERRS errors, a miss): the order of the rows. Six random streams
  with a copy at a fixed offset in most frames (plain or inverted, some with errors),
  random sync errors, junk, inversions and data bit errors, with check_match planted at
  random per LOCK close; the 3,000 random contexts have any legal sync_seen and suspect
  count in LOCK and a random check_match.
* Parameter variants: SYNC_ERRS 0 / MISS_LIMIT 1 / MAXLEN 1 and SYNC_ERRS 7 /
  MISS_LIMIT 15 / MAXLEN 1024.
* ``sync_seen_next`` and ``suspect_count_next`` at every step. The generator computes
  both again from section 6, False alignment, independently of the model, with every
  row of a LOCK boundary (the false-alignment row first), stops on a disagreement, and
  requires in the emitted vectors a suspect close kept in LOCK, the exit on a hit of the
  copy, on an inverted hit and on the MISS_LIMIT-th miss, and the count started over by
  a good checksum and by a slot without the word (also a suspect frame at the MISS_LIMIT
  exit when 1 < MISS_LIMIT <= 4). At the default parameters: 23 exits, 130 suspect
  closes kept in LOCK (``make test``, unit_frame_sync).
* ``frame_boundary`` at every step and ``sync_errors`` at every boundary. The generator
  computes both again from section 6 independently of the model (a boundary is a bit in
  CHECK, VERIFY or LOCK with bit_count + 1 = L; the count is 32 - errs for an inverted
  hit in LOCK, else errs) and stops on a disagreement, and it requires every kind of
  boundary in the emitted vectors: CHECK and VERIFY passed and failed (fall back to
  SCAN), LOCK hit, inverted hit (cycle slip), miss, and the miss that returns to SCAN
  (a plain miss does not exist with MISS_LIMIT 1).
* ``frame_close`` at every step and ``frame_confirmed`` at every close (it is meaningful
  only there). The generator computes both again from section 6, Frame close (a close is
  a frame boundary with fs_state = LOCK before the bit; it is confirmed when errs <=
  SYNC_ERRS, so an inverted hit and a miss, the one that returns to SCAN included, do not
  confirm), stops if a word event and a close fall on one bit, and requires closes of
  both kinds (879 closes at the default parameters, 516 confirmed; ``make test``,
  unit_frame_sync).

usher_fletcher
==============

``gen_fletcher.py`` computes the expected sums from closed forms (sum1 = sum of w_i,
sum2 = sum of (n - i) w_i, both mod 65535), a formulation independent of the running sums
of the model and the RTL; the model's ``fletcher`` is cross-checked against it in the
generator. The bench holds sum1, sum2 and check_match and compares the next values at
every step. Every frame ends with a frame close (section 6: ``word_valid`` low,
``frame_close`` high, ``frame_confirmed`` as the case says); ``sum_ok`` is compared at the
close only, where it must equal check_match and frame_confirmed (specification section 10:
it is meaningful with frame_close). Idle steps carry a random frame_confirmed and no close.

* Published check values, ``tests/fixtures/fletcher32_vectors.txt``, from the Wikipedia
  article "Fletcher's checksum", section "Test vectors": "abcde" 0xF04FC729, "abcdef"
  0x56502D2A, "abcdefgh" 0xEBE19591. That source packs the string into 16-bit words
  little-endian (first character in the low byte) and pads an odd length with a zero
  byte ("abcde" = 0x6261 0x6463 0x0065); the check value is sum2 << 16 | sum1. Each is sent
  as a frame with the received sum2 and sum1 words and a confirmed close, and must give
  sum_ok high.
* Modulo edges: data words 0x0000 and 0xFFFF, sums that wrap past 65535, sums of 0
  received as 0x0000 or 0xFFFF (both equal), 0xFFFF against a nonzero sum (not equal).
* A single flipped bit in every bit of every word (data and checksum) of frames of 1, 2,
  3 and 5 words, and 40 random flips in a 256-word frame: sum_ok low each time.
* Complemented frames (a cycle slip before the frame): 20 frames of 1 to 256 words with
  every word, checksum included, complemented, each closed once confirmed and once not.
  Fletcher-32 modulo 65535 matches them (check_match high, which the generator requires),
  so sum_ok equals frame_confirmed: only the next sync word marks them bad.
* 300 random frames of 1 .. 1024 words, about half with a matching checksum, with bad
  sum2, sum1 or both, closed confirmed in 80 % of the frames (180 of 821 closes good; ``make test``,
  unit_fletcher).

Receiver model. ``tests/model/test_usher_model.py`` (model_selfcheck) checks the frame
close of the model's channel path (frame sync, Fletcher-32 and frame delivery, fed with
decided bits) on a line of ten frames of N = 3: a good frame closes good at the end of
the next sync word and the last frame of a line is not delivered; the next sync word
with 1 or 2 bit errors confirms, with 3 or 16 it does not; a slip inside a frame's sync
word (a miss) gives the flywheel frame complemented with sum_ok low and costs the frame
before it its mark; a slip in the last two sync bits (a hit) gives a complemented frame,
low; a slip during the next sync word at each of its 32 bits (inverted hit before bit 3,
miss, hit from bit 30); a slip at every bit of three frames never delivers a corrupted
frame marked good; the miss at MISS_LIMIT closes its frame low; and, on a BPSK line
through the block model, a cfg write or reset that applies before a frame's close (after
its sum1 word) drops that frame, one after the close keeps it.

usher_frame_buffer with usher_frame_out
========================================

The bench drives the word and release ports in P9's order (data words k = 0 .. N - 1,
the sum2 word with neither kind flag, then the end event with ``word_is_end``, which P9
sends at the frame close, 32 bits after the sum1 word, and the bench in the sum1 word's
slot: the buffer takes the events at any spacing; no frame start of a channel in the
cycle frame out frees one of its pages). Its reference, written from the
table of section 7, keeps the page states, takes the lowest FREE page,
drops whole frames without one, releases the FILL page on cfg apply, and predicts the
descriptor sequence (channel, page, length, sum_ok), every m_frm word (channel, data,
first, last, sum_ok), every overrun pulse (within two cycles of the word that drops the
frame) and every page free (within two cycles of the last word's acceptance; never
before). Reads from a page that is not FULL are errors. It also keeps the write queue
level of sections 7.2 and 7.5 (a kept data word enters unless WQ_DEPTH words wait; the
head leaves in every cycle without a read of frame out) and checks ``write_queue_empty``
against it at every clock.

Word spacing. In operation one channel's word events are at least 8,729 cycles apart
(section 7.2). A unit bench of the frame side needs less, and the bench spaces each
channel's words (and a word after a release) at least WORD_GAP = MAXLEN + CHANNELS + 4
cycles apart (at least the hazard rule's 7), and a release at least 7 cycles after the
channel's last word. It is legal because the frame side relies on the 8,729-cycle
spacing only through its consequence in 7.2, that the write queue never holds two words
of one channel: a spacing that keeps this gives the frame side the word sequences that
P9 can give it, only closer in time. It is sufficient by the reasoning of 7.2: a word waits
behind at most one word of each other channel and behind the reads of at most one frame,
since frame out starts a readout only while the queue is empty, so no second readout
starts while the word waits; with the queue's register and port latency the word is
written before its channel's next word arrives. The queue therefore never holds two words
of one channel, and WQ_DEPTH = max(2, CHANNELS) entries suffice. The reference fails the
test if its queue level ever finds the queue full at this spacing; the summary line
prints the highest level it reached (3 of 8 at CHANNELS 8, MAXLEN 256). Cycle limits of
every phase scale with the spacing (twice the time of the slowest channel), the
watchdog with 60 frames of MAXLEN words at WORD_GAP. Phases:

* Frame lengths 1, 2 and MAXLEN on the first and the last channel, sink always ready.
* Random sink stalls (bursts up to 12 cycles) with equal frame lengths per segment (1,
  2, 7, MAXLEN) and one channel's words at least max(24, WORD_GAP) cycles apart: no
  frame may be dropped.
* A long stall: every channel sends short frames while the sink holds; whole frames are
  dropped, each with an overrun pulse; then the backlog drains and is checked.
* Refill: both pages of every channel FULL with the sink stalled; a third frame on every
  channel is dropped and released by a cfg write in its middle, then one channel is
  released while idle; the first frame of each channel is delivered; each channel refills
  page 0 with the sink stalled; then page 1 is freed while page 0 is FULL, on every
  channel (counted; at least CHANNELS such frees, or the test fails). The planted bug
  fb_free_wrong_page needs this case.
* Releases on cfg apply, mostly mid-frame (page in FILL, never committed), with stalls;
  the release rate per cycle is that of the hazard spacing scaled down by WORD_GAP / 7.
* Throughput: both pages of every channel filled with frames of MAXLEN words, then of 1
  word, sink stalled; then the sink always ready and no writes. Prints
  ``FIGURE frame_out_throughput words_per_cycle=...`` and
  ``FIGURE frame_out_throughput_short ...``; the check is one word per clock from the
  first word to the last (specification section 7), measured by ``make test``
  (unit_frame_out).
* Reset in operation (three times: random point, a frame in flight on m_frm, frames
  queued), then new traffic; the first edge after reset must show every control output
  idle.
* Write queue full (``+queue_full``; unit_frame_out_queue_full and both Icarus runs): words
  of one channel closer than 7.2 allows. Channel 0 sends a MAXLEN frame one word per cycle
  while nothing is read (the queue drains as fast as it fills); from the first read of its
  readout the last channel sends a frame of WQ_DEPTH + 1 words and then a MAXLEN frame,
  one word per cycle, so that the queue fills during the readout. The reference predicts
  each word that finds the queue full: its frame is dropped whole (a FILL page becomes
  FREE, overrun pulse), and so is a frame whose data word 0 finds it full. No word of a
  dropped frame may appear on m_frm, channel 0's frame and the frames sent afterwards at
  the legal spacing must arrive whole, and a drop at a later data word must occur (and at
  data word 0 where MAXLEN >= WQ_DEPTH + 4; at CHANNELS 3, MAXLEN 5 the readout ends
  before that word, which the log says). Channel 1 sends short frames at the legal
  spacing throughout. The bound checker asserts the bound this case breaks
  (FBCHK_WQ_OVERFLOW), so the case runs only in builds without bound checkers: the
  Verilator build of unit_frame_out_queue_full (CHANNELS 8, MAXLEN 256) and Icarus. It is
  not run at CHANNELS 1, MAXLEN 1: one word enters per cycle and the queue grows only in
  read cycles, so a readout of one word cannot fill two entries (the bench fails if
  asked to). A probe copy of the frame buffer that queued no word and dropped no frame on
  a full queue (the word silently lost) failed this case with 21 errors (words on m_frm
  with no frame committed, a page freed early).

Write queue and gapless output (usher_frame_buffer with usher_frame_out)
========================================================================

``tests/unit/frame_queue/tb_frame_queue.sv`` drives the word port as P9 does with word
events at the densest spacing the specification allows (one channel's words 8,729 cycles
apart, section 7.2), at most one word per cycle, and a reference of the page rules of
7.1 (lowest FREE page, whole-frame drop with an overrun pulse, page free after the last
word) that predicts every m_frm word (channel, data, first, last, sum_ok). Phases:

* Staggered worst case: frames of MAXLEN on all CHANNELS, channel c one word event
  behind channel c - 1 in its frame and MAXLEN / CHANNELS cycles later inside each
  8,729-cycle period, so at each frame end the other channels' data words fall into that
  frame's readout (14 queued words at CHANNELS 16). Sink always ready.
* Readouts in a row: two groups of channels half a frame apart; each group's frames end
  together and leave one after the other while the other group's data words fall into
  the first readout. Sink always ready.
* Random: frame lengths 1 .. 32, random phases, spacing 8,729 .. 12,728 cycles, sink
  ready 80 % with stall bursts up to 40 cycles, 12 frames per channel (3 in Icarus).

Checks: every word against the reference; the valid/ready protocol on m_frm; gap cycles
(a cycle inside a frame, after a non-last word was taken, with m_frm_valid low although
m_frm_ready was high in the cycle before, the rule of 7.3), which must be 0; with the sink
always ready this is also one word per clock from a frame's first word to its last. The
write queue is internal, so the bench bounds its occupancy from the ports: the number of
queued data words since ``write_queue_empty`` was last high. A bound above WQ_DEPTH
fails the test (the bench could not show that the queue never overflowed); in Verilator
the bound FIFO checker also fails on a push into a full queue. ``make test``
(unit_frame_queue) prints ``FIGURE frame_queue_staggered``, ``frame_queue_in_a_row``,
``frame_queue_random`` and ``frame_queue_gap_cycles`` with gap_cycles (target 0) and
queue_bound_max against wq_depth.

usher_fifo
==========

``tests/unit/fifo/tb_fifo.sv`` runs nine lanes (``tb_fifo_lane.sv``), WIDTH x DEPTH
16 x 1, 37 x 1, 16 x 2, 37 x 4, 16 x 5, 37 x 5, 16 x 32, 37 x 32 and 1 x 64, each with
its own queue model and seed. After every clock edge the bench checks level (the
registered count), s_ready = not full, m_valid = not empty and m_data = the oldest
entry. The source holds valid and data until the transfer. Directed: fill with the sink
stalled and three more pushes offered while full (not taken); drain and three pops asked
while empty (nothing taken); a push and a pop asked in the same cycle, twice, at every
level 0 .. DEPTH (both are taken at levels 1 .. DEPTH - 1, checked); reset when full,
when half full with a push and a pop in the reset cycle. Random: 4,000 cycles in
segments that run mostly full, mostly empty, balanced, and in bursts of a stalled sink
and an idle source, with a reset at a random point in four segments.

usher_status
============

``tests/unit/status/tb_status.sv`` keeps every record that arrives since the last reset.
Each record on m_sts must be the record that arrived after the previous one plus
m_sts_dropped records; with a saturated count (255) the bench finds it at 255 or more
records on. Each record so skipped must have arrived while at least STS_DEPTH records
waited (the FIFO was full), else the test fails. Phases: a record every cycle with the
sink always ready for 2,000 cycles (no record may be dropped, section 7.4); drop runs of
STS_DEPTH + 1, + 2, + 253 .. + 258 and 700 records against a stalled sink, then a
drain and a marker record that carries the count of the run (drop counts 1, 254, exactly
255 and saturated must all be seen); 24,000 cycles of random records and stalls at four
rate mixes and in bursts; reset three times in operation (with a backlog and a running
drop count, with a record on m_sts, with records arriving in the reset cycles): m_sts_valid
low after it and the count restarted from zero. m_sts valid and payload must hold until
ready.

Bound checkers
==============

``tests/checkers/usher_bind_frame.sv`` binds ``usher_frame_buffer_checker`` into every
``usher_frame_buffer`` and ``usher_frame_out_checker`` into every ``usher_frame_out``, so
they also run inside ``usher_demod`` in the Verilator top-level builds. Verilator only.

=========================  ==================================================================
tag                        property
=========================  ==================================================================
FBCHK_PAGE_STATE           every page state is FREE, FILL or FULL; at most one FILL per channel
FBCHK_DESC_OVERFLOW        descriptor count at most 2 x CHANNELS and at most the FULL pages
FBCHK_RD_COLLISION         no read granted in a RAM write cycle
FBCHK_FILL_TAKEN           no frame started over a page in FILL; no write into a FULL page
FBCHK_FULL_KEPT            a FULL page leaves FULL only by a free of that page; a free hits
                           a FULL page
FBCHK_DESC_HELD            descriptor valid and payload held until taken
FOCHK_VALID_HELD           m_frm_valid held until m_frm_ready
FOCHK_PAYLOAD_STABLE       m_frm payload stable until m_frm_ready
FOCHK_CONTIGUOUS           first .. last contiguous, one channel, no first inside a frame
FOCHK_SUM_OK_LAST          sum_ok only on the last word
FOCHK_AFTER_DESC           a frame, its reads and its page free only after its descriptor,
                           length as the descriptor says, free only after the last word
=========================  ==================================================================

Deliberate test bugs
--------------------

These are deliberate test bugs, not design faults: ``gen_planted.py`` applies each one to
a copy of the RTL file in ``build/unit_frame/planted/`` (never to the product), the copy
is built into tb_frame_out with the checkers, and the named checker must fire.
``make frame-planted`` runs all thirteen (unit_frame_checkers); it is not part of ``make
test`` because it takes thirteen Verilator builds. A copy that fails to build counts as
not caught.

======================  ===================  ==========================================  ======================
bug                     file                 change                                      checker that fires
======================  ===================  ==========================================  ======================
fb_read_grant           usher_frame_buffer   read ready also in write cycles             FBCHK_RD_COLLISION
fb_page_state           usher_frame_buffer   FULL encoded as the unused state 3          FBCHK_PAGE_STATE
fb_desc_count           usher_frame_buffer   descriptor count never decremented          FBCHK_DESC_OVERFLOW
fb_take_full            usher_frame_buffer   page 0 taken even when FULL                 FBCHK_FILL_TAKEN or
                                                                                         FBCHK_FULL_KEPT
fb_release_lost         usher_frame_buffer   release on cfg apply ignored                FBCHK_FILL_TAKEN
fb_desc_unstable        usher_frame_buffer   descriptor sum_ok toggles with word_valid   FBCHK_DESC_HELD
fb_free_wrong_page      usher_frame_buffer   a free of page 1 also frees a FULL page 0   FBCHK_FULL_KEPT
fo_valid_drop           usher_out_reg        m_frm_valid cleared without ready           FOCHK_VALID_HELD
fo_payload_unstable     usher_out_reg        output data bank loaded every cycle         FOCHK_PAYLOAD_STABLE
fo_sum_ok_every_word    usher_frame_out      sum_ok set on every word                    FOCHK_SUM_OK_LAST
fo_first_every_word     usher_frame_out      first set on every word                     FOCHK_CONTIGUOUS
fo_free_early           usher_frame_out      page freed without the last word accepted   FOCHK_AFTER_DESC
fo_read_no_desc         usher_frame_out      reads issued without a descriptor           FOCHK_AFTER_DESC
======================  ===================  ==========================================  ======================

Limits of these tests
=====================

* The write-queue and gapless bench does not drive page releases or resets in operation
  (tb_frame_out does); its random phase keeps word events at the specification's spacing,
  so it reaches a queue bound of only 2, and the worst-case phases reach 14 (staggered)
  and 8 (in a row) of WQ_DEPTH 16: a channel whose frame ends does not also write a data
  word, so 15 queued words cannot occur with one readout.
* Probes on copies of the RTL (not committed; run by hand once): a frame out that issues
  reads only while the write queue is empty gave gap_cycles 113 in unit_frame_queue; a
  FIFO whose m_valid ignores the next level, and one that loses an entry on a push and
  pop in one cycle, each failed unit_fifo; a status drop counter without saturation and
  one that counts by 2 each failed unit_status; a frame sync whose sync_errors ignores the
  inverted hit, and one whose frame_boundary ignores bit_valid, each failed
  unit_frame_sync. For the frame close: a Fletcher unit whose sum_ok ignores
  frame_confirmed, and one whose sum1 compare drops the sum2 result, each failed
  unit_fletcher; a frame sync that confirms an inverted hit, and one that also closes at
  CHECK and VERIFY boundaries, each failed unit_frame_sync; the formal frame-sync proof
  did not pass on copies whose sum_ok ignores frame_confirmed, whose frame_confirmed
  accepts an inverted hit, or that also close on word events.
* Probes of the frame-sync generator (not committed; run by hand once): with its
  per-step false-alignment check switched off, a model wrapped to leave LOCK one suspect
  frame early, to keep the count over a frame that is not suspect, to set sync_seen at a
  boundary, to flip the polarity at an exit on an inverted hit, or to have no
  false-alignment row, each stopped the generator on a scenario fact. A copy of the
  default vectors with one expected sync_seen_next and one suspect_count_next changed
  failed tb_frame_sync at those steps. No RTL copy was probed for the false-alignment
  rule.

* The "frame started over a page in FILL" case cannot happen in operation and the bench
  never drives it; only the checker covers it (proved alive by fb_release_lost).
* The overrun pulse and the page free are accepted within two cycles; the specification
  fixes neither latency.
* Words of one channel closer than WORD_GAP are driven only in the write-queue-full
  case, and only there without the bound checkers; the other phases keep WORD_GAP, well
  below the 8,729 cycles of operation, so they do not show the frame side at the
  pipeline's real word rate (tb_frame_queue does).
* The bench never starts a channel's frame in the cycle in which frame out frees one of
  that channel's pages, so the same-cycle free and take of section 7.1 is not driven here.
* A probe that let a take reuse only a FREE page 0 (not a page 0 in FILL) passed the
  bench: the two behave the same in operation, because a frame never starts over a page
  in FILL.
* Throughput is measured with no pipeline writes in the burst; with writes, reads take
  only the other cycles and the bench checks data, not rate.
* ``usher_ram_1p`` and ``usher_clock_gate`` are simulated as behavioural models only; the
  implementation builds (SRAM macros, library clock gate) are not simulated here.
