========================================================
usher-demod: sign-off checks (formal, coverage, mutants)
========================================================

Three make targets complete the CI checks of ``make lint test elab``: ``make formal``
proves the key control properties with SymbiYosys, ``make coverage`` measures Verilator
line and branch coverage of ``rtl/`` and the test plan's cover points, and ``make mutants``
runs the deliberate test bugs of ``tests/mutants/mutants.tsv`` against their tests. Each
prints one PASS or FAIL line per check and a closing line, and exits non-zero on any
failure; none of them adds to ``make test``'s list. They are independent of each other and
run in parallel (``make -j3 formal coverage mutants``). Every figure below names the make
target that measured it.

.. contents::
   :local:

1. make formal
==============

Each proof is a harness in ``tests/formal/`` that instantiates the unit (or, for the
control path, ``usher_cfg_store`` and ``usher_issue`` connected as ``usher_demod`` connects
them), drives every input freely after a reset, constrains only what the unit's neighbours
guarantee (stated in the harness as ``assume``), and states the properties against a
reference written from the specification. The proofs run in prove mode: ABC's PDR engine
(property-directed reachability, an inductive method that finds its own strengthening
invariant) for the clocked units, k-induction (``smtbmc``) for the frame synchronizer,
for the frame buffer and frame out at more than one channel (1.2), for the bit-timing
loop (1.4) and for the timing lock detector (1.5). The designs are proved
as they are, latch-based clock gates included: the ``multiclock`` mode
of SymbiYosys models the clock as a signal that toggles in every solver step
(``tests/formal/formal_clock_toggle.v``). A proof passes only on SymbiYosys' own ``DONE
(PASS)``; a failed property, an engine that ends undecided or with an error, and the
wall-clock limit (``FORMAL_TIMEOUT``, 900 s per proof) fail it.

Yosys reads the sources through ``read_slang``; its proofs take immediate assertions or a
clocked ``assert property`` of one expression, so every formal property is written that
way, and again as concurrent SVA in a bound checker (``tests/checkers/``) that runs in
Verilator in every test that binds it (the top-level tests bind all checkers); of the
bit-timing properties (1.4) those the twin column of 1.4 names have theirs in
usher_bit_timing_checker, the others none, and of the timing-lock properties (1.5) those
the twin column names have theirs in usher_timing_lock_checker, the others none.

Parameters. The properties below do not depend on the number of channels or the frame
length, so the proofs use small legal values: CHANNELS = 3 for the control path (two
channels besides the top one of the range, and twelve channel numbers at or above
CHANNELS), CHANNELS = 1 and MAXLEN = 2 for the frame buffer and frame out (PDR) and again
at CHANNELS = 2 (MAXLEN = 2 and 5), 3 and 8 (MAXLEN = 5) by k-induction (1.2), MAXLEN = 2
with the default SYNC_ERRS = 2 and MISS_LIMIT = 3 for the frame synchronizer, CHANNELS = 1
at SYNC_ERRS = 0, 2 and 7 for the sync-word check (1.3), and
DEPTH = 1, 2, 3 and 4 for the FIFO module (3 is not a power of two, so the pointer wrap
differs), and PHASE_W = 20, 24 and 28 for the bit-timing loop (1.4); the timing lock
detector has no parameter of its own and is proved at the widths of the defaults (1.5). From two channels
on, the frame-buffer and frame-out proofs cover the selection of a channel's page state by the word's channel number, the channel bits of the RAM
address, and the words and descriptors of several channels sharing the write queue and the
descriptor FIFO; the frame-buffer and pipeline checkers also check those in Verilator at
1, 8 and 16 channels. CHANNELS = 16, the top of the range, is not proved.

1.1 Properties
--------------

Result (``make formal`` in the ``.ci/run`` of this tree): PASS, 26 of 26 runs. The target has 26
runs, 23 proofs and 3 cover runs (frame sync, bit-timing loop, timing lock detector). In a
run of ``make formal JOBS=2`` on this RTL before that run, on the shared 8-core machine,
all 26 passed in 321 s: control path 128 s, frame-sync cover 140 s, frame out at 8
channels 119 s, frame buffer at 8 channels 67 s, bit-timing cover 13 s, bit-timing proofs
4, 4 and 6 s (PHASE_W = 20, 24 and 28), timing lock 1 s, timing-lock cover 3 s. The SVA twin
column names
the concurrent assertion of the bound checker that states the same property in Verilator
(checker file, assertion).

==================  ===================================  ===================================================  ====================================================
unit                formal property (harness)            what it states                                       SVA twin (tests/checkers/)
==================  ===================================  ===================================================  ====================================================
usher_issue         iss_hazard_window                    no sample enters P1 while its channel occupies       usher_issue_checker: a_hazard
                                                         P1 .. P6 (no two samples of a channel inside the
                                                         hazard window)
usher_issue         iss_order_and_content                every issued sample (channel, data, restart flag)    usher_issue_order_checker: a_iss_order_and_content
                                                         equals the in-order reference: order kept per
                                                         channel and across channels, no sample lost or
                                                         duplicated, disabled channels removed
usher_issue         iss_ready_as_specified,              s_smp_ready equals the reference (checked while      a_iss_ready_as_specified, a_iss_ready_low_only_full
                    iss_ready_low_only_full              rst is low: low in the first cycle after reset and
                                                         while the skid is full behind a waiting head,
                                                         nowhere else)
usher_issue         iss_skid_no_overflow                 no handshake while the skid is full                  a_iss_skid_no_overflow
usher_issue         iss_bad_channel_flag                 err_input cause exactly for a sample of a channel    a_iss_bad_channel_flag
                                                         at or above CHANNELS
usher_issue         iss_apply_allowed                    cfg apply allowed exactly when no skid entry was     a_iss_apply_allowed
                                                         accepted before the held write and its channel has
                                                         no sample in P1 .. P9
usher_issue         iss_scoreboard                       the exported stage valid bits and channels are the   usher_pipeline_checker: a_scoreboard_matches
                                                         P1 register's history
usher_cfg_store     cfg_apply_not_in_flight              a held write applies only while its channel has no   usher_cfg_store_checker: a_apply_only_when_empty
                                                         sample in P1 .. P9
usher_cfg_store     cfg_apply_only_allowed               apply only of a held write and only when allowed     usher_cfg_store_ref_checker: a_cfg_apply_only_held;
                                                                                                              usher_cfg_store_checker: a_hold_until_allowed
usher_cfg_store     cfg_ready_while_empty,               s_cfg_ready high exactly while the holding register  a_cfg_ready_while_empty, a_cfg_hold_as_specified
                    cfg_hold_as_specified                is empty (after the first cycle); the held write
                                                         is the last accepted one of a channel in range,
                                                         with its checked enable (the write's enable and
                                                         the check of frame length, bit-rate word and
                                                         sync word)
usher_cfg_store     cfg_error_flag                       cfg_error exactly at a write of a bad channel or a   a_cfg_error_flag
                                                         rejected enable (frame length, bit-rate word, or a
                                                         sync word with d_k <= SYNC_ERRS or d_k + k >= 32 -
                                                         SYNC_ERRS at some k = 1 .. 8, d_k counted bit by
                                                         bit in the reference), for six fixed sync words
                                                         (1.3)
usher_cfg_store     cfg_enables,                         enables follow the applied writes; a rejected write  a_cfg_enables, a_cfg_rejected_left_disabled
                    cfg_rejected_left_disabled           leaves its channel disabled
usher_cfg_store     cfg_restart_flags                    restart flag set at the apply, cleared when the      a_cfg_restart_flags
                                                         channel's next sample enters P1
usher_cfg_store     sync_error_flag (formal_sync_check)  at a handshake of a write to a channel in range,     a_cfg_error_flag
                                                         with a legal frame length and bit-rate word,
                                                         cfg_error exactly for an enabling write whose
                                                         sync word fails the sync-word check, for every
                                                         32-bit word, at SYNC_ERRS = 0, 2 and 7 (1.3)
usher_frame_sync    fs_no_change_without_bit             the state changes only on a bit                      usher_frame_sync_checker: a_fs_no_change_without_bit
usher_frame_sync    fs_scan_exits_to_check,              legal transitions only (SCAN to CHECK, CHECK to      a_fs_legal_transition
                    fs_check_exits_to_verify_or_scan,    VERIFY or SCAN, VERIFY to LOCK or SCAN, LOCK to
                    fs_verify_exits_to_lock_or_scan,     SCAN)
                    fs_lock_exits_to_scan
usher_frame_sync    fs_check_on_scan_match               CHECK only on a match of either polarity in SCAN     a_fs_check_on_scan_match
usher_frame_sync    fs_verify_through_check,             VERIFY only from a CHECK boundary match, LOCK only   a_fs_verify_through_check, a_fs_lock_through_verify
                    fs_lock_through_verify               from a VERIFY boundary match
usher_frame_sync    fs_check_verify_fall_back            CHECK and VERIFY return to SCAN exactly at a missed  a_fs_check_verify_fall_back
                                                         frame boundary
usher_frame_sync    fs_lock_exit,                        LOCK returns to SCAN exactly at the MISS_LIMIT-th    a_fs_lock_exit,
                    fs_miss_count_consecutive,           consecutive miss or at the FALSE_LOCK_FRAMES-th      a_fs_miss_count_consecutive
                    fs_miss_count_below_limit            consecutive suspect frame; the miss count is the
                                                         number of consecutive misses (a reference counter)
usher_frame_sync    fs_false_lock_exit                   the false-lock exit comes before the other LOCK      a_fs_false_lock_exit
                                                         rows: SCAN, miss count 0, polarity kept (also on
                                                         an inverted word), the slot's frame not good
usher_frame_sync    fs_sync_seen_next,                   sync_seen and suspect_count follow the False         a_fs_sync_seen_next, a_fs_suspect_count_next,
                    fs_suspect_count_next,               alignment equations at every bit and hold without    a_fs_suspect_hold_without_bit (the reference
                    fs_suspect_hold_without_bit,         one; they equal a reference flag and a reference     counter: step by step, by a_fs_suspect_count_next)
                    fs_suspect_count_consecutive         counter of consecutive suspect frames
usher_frame_sync    fs_suspect_zero_outside_lock,        both fields 0 outside LOCK, in the context (an       a_fs_suspect_zero_outside_lock (at a bit: the
                    fs_suspect_next_zero_outside_lock    invariant of the induction) and in every next        context at P8 is the channel's only then)
                                                         value
usher_frame_sync    fs_cover_false_lock_exit (cover      the false-lock exit is reached from reset at a       cover point cp_fs_lock_false_exit (make coverage)
                    task, run frame_sync_cover)          boundary that is not the MISS_LIMIT-th miss: a
                                                         witness trace in cover mode, under the cover
                                                         task's assumptions (below)
usher_frame_sync    fs_frame_boundary, fs_sync_errors    frame_boundary and its matched-polarity error count  a_fs_frame_boundary, a_fs_sync_errors
usher_frame_sync    fs_bit_count_in_frame,               the frame counter equals a reference counter and     a_fs_bit_count_in_frame
                    fs_position_inside_frame             stays inside the frame
usher_frame_sync    fs_lock_flag, fs_words_only_in_lock  lock follows LOCK; word events only in LOCK          a_fs_lock_flag, a_fs_words_only_in_lock
usher_frame_sync    fs_frame_close, fs_frame_confirmed,  a frame closes exactly at a LOCK boundary,           a_fs_frame_close, a_fs_close_confirmed,
                    fs_close_not_on_word,                confirmed only by a match in its polarity, never on  a_fs_close_not_on_word,
                    fs_good_close_confirmed              a word event; sum_ok only at a confirmed close with  a_fs_good_close_confirmed
                                                         matched checksum words
usher_frame_buffer  fb_page_states                       the page states equal the specification's page       usher_frame_buffer_checker: FBCHK page checks
                                                         table (reference)                                    (immediate assertions)
usher_frame_buffer  fb_word_never_for_full_page          no word is queued for a FULL page                    usher_frame_buffer_ref_checker:
                                                                                                              a_fb_word_never_for_full_page
usher_frame_buffer  fb_frame_dropped_whole,              a frame that finds no free page at its word 0 gets   a_fb_frame_dropped_whole;
                    fb_overrun_at_drop,                  no word and no descriptor, and sets overrun; every   usher_frame_buffer_checker: FBCHK_DROP_WHOLE
                    fb_words_of_taken_frames_only,       other data word is queued at the address {its
                    fb_commit_whole_frames               channel, its frame's page, its word index}, and
                                                         every frame not dropped or released is committed
usher_frame_buffer  fb_desc_fifo_no_overflow,            the descriptor FIFO is never pushed while full; it   usher_frame_buffer_checker: desc_no_overflow,
                    fb_desc_count_within_pages           never holds more descriptors than FULL pages         FBCHK_DESC_OVERFLOW (immediate)
usher_frame_out     fo_first_once, fo_frame_length       first exactly on word 0 and once per frame, last     usher_pipeline_checker: a_first_opens_frame,
                                                         exactly on word N - 1 of the frame's descriptor      a_word_inside_frame, a_frame_length
usher_frame_out     fo_frame_contiguous,                 a frame's words in order, of one page, with no word  usher_pipeline_checker: a_word_inside_frame
                    fo_frame_channel,                    of another frame between first and last; the
                    fo_word_of_a_page_out                channel is the page's
usher_frame_out     fo_no_gap_while_ready                inside a frame, m_frm_valid is high in every cycle   usher_frame_out_checker: frm_gapless
                                                         after a cycle with m_frm_ready high
usher_frame_out     fo_sum_ok_on_last_only               sum_ok only on the last word, as the descriptor      usher_pipeline_checker: a_sum_ok_only_on_last
                                                         says
usher_frame_out     fo_page_freed_after_last             the page is freed exactly when its last word is      (none: the frame-buffer checker's FBCHK_FULL_KEPT
                                                         taken                                                checks that only FULL pages are freed)
usher_fifo          fifo_level_counts                    level is pushes minus pops                           usher_fifo_checker: level scoreboard (immediate),
                                                                                                              level_in_range
usher_fifo          fifo_no_push_when_full,              never pushed while full nor popped while empty       no_push_when_full, no_pop_when_empty
                    fifo_no_pop_when_empty
usher_fifo          fifo_ready_not_full,                 s_ready is not full, m_valid is not empty            ready_is_not_full, valid_is_not_empty
                    fifo_valid_not_empty
usher_fifo          fifo_head_in_order                   the head is the oldest entry not yet popped          head_held; data-order scoreboard (immediate)
usher_bit_nco       bt_one_strobe (formal_bit_timing)    at most one strobe (mid or boundary) per sample,     usher_bit_timing_checker (in usher_demod):
                                                         from any state                                       a_bt_one_strobe
usher_bit_nco       bt_nco_sum_not_negative,             bit_sum >= 0; boundary, mid (flag clear, phase       usher_bit_timing_checker: a_bt_second_half_advanced,
                    bt_nco_boundary, bt_nco_mid,         below the half turn, sum at or above it), advanced   a_bt_mid_in_first_half (mid only with the flag
                    bt_nco_phase_advanced,               phase and advanced second-half flag as the Bit       clear); the other equations in unit_bit_nco
                    bt_nco_second_half                   NCO's equations
usher_bit_sync      bt_phase_at_mid,                     at mid bit_phase_next = clamp(advanced + step, 0,    usher_bit_timing_checker: a_bt_phase_next_at_mid,
                    bt_phase_without_mid                 2^PHASE_W - 1), the step from any timing error and   a_bt_phase_next_pass
                                                         the gear's shift of any bit_kp; without mid the
                                                         advanced phase
usher_timing_lock   bt_gear (formal_bit_timing)          the shift at the timing filter is the gear's:        usher_timing_lock_checker: a_tl_gear_at_mid (per
                                                         bit_kp with timing_lock set, max(bit_kp -            channel, with the lock its mid read)
                                                         TL_GEAR_SHIFT, 0) with it clear, timing_lock free
                                                         in every sample
usher_bit_sync      bt_phase_floor_in_channel            with a timing error the detector can give (-2047 or  (none)
                                                         more), the phase after a step at mid stays at or
                                                         above 2^(PHASE_W-12): in a channel only the upper
                                                         bound of the clamp acts
usher_bit_sync      bt_rate_at_mid,                      the rate integrator: clamp(adjust + rate step,       (none)
                    bt_rate_without_mid,                 -RATE_LIMIT, RATE_LIMIT) at mid, held elsewhere,
                    bt_rate_in_range                     always inside the clamp
bit-timing loop     bt_no_mid_after_mid                  no mid follows a mid without a boundary between,     usher_bit_timing_checker: a_bt_mid_after_boundary
                                                         from any state                                       (per channel, from its restart sample on)
bit-timing loop     bt_mid_when_expected,                after a restart the strobes strictly alternate mid,  usher_bit_timing_checker: a_bt_mid_after_boundary,
                    bt_boundary_when_expected            boundary, mid, ...; from any state, after the first  a_bt_boundary_after_mid (per channel, from its
                                                         strobe                                               restart sample on)
bit-timing loop     bt_first_half_window,                a first half window (ends at mid) lasts at most      (none)
                    bt_second_half_window                ceil(2^(PHASE_W-1) / (BIT_RATE_MIN - 512 *
                                                         2^(PHASE_W-24))) samples (2,951 at PHASE_W = 24), a
                                                         second half (ends at boundary) at most twice that
                                                         (5,902), counted from a restart or a strobe
bit-timing loop     bt_cover_retarded_mid,               reached from the restart state: a mid whose step     cover points cp_bit_retard_below_half,
                    bt_cover_suppressed_crossing,        puts the phase below the half turn, the second       cp_bit_second_half_below_half (make coverage)
                    bt_cover_boundary_after_suppressed   crossing of the half turn with the flag set and no
                    (cover task, run bit_timing_cover)   strobe, and the boundary that ends that bit
usher_timing_lock   tl_average_next,                     the boundary update of the average equals the        usher_timing_lock_checker: a_tl_average_step
                    tl_average_in_range                  specification's, computed without wrap, and stays
                                                         in 0 .. TL_FULL (harness formal_timing_lock)
usher_timing_lock   tl_step_floor, tl_towards_full,      the step is the distance to the split level over     a_tl_average_toward_level (the direction)
                    tl_towards_zero                      2^TL_AVG_SHIFT, rounded towards minus infinity;
                                                         never away from that level, never past it
usher_timing_lock   tl_split_raises,                     a split bit raises the average unless the step       (none)
                    tl_split_holds_at_top,               rounds to 0 at the top, where it holds; a bit
                    tl_unsplit_lowers,                   without a split lowers it unless it is 0, where it
                    tl_unsplit_holds_at_zero             stays
usher_timing_lock   tl_lock_on, tl_lock_off,             hysteresis: unlocked, the lock sets below TL_ON;     a_tl_lock_on, a_tl_lock_off
                    tl_lock_next                         locked, it holds below TL_OFF
usher_timing_lock   tl_gear_locked, tl_gear_unlocked     bit_kp_gear is bit_kp locked and max(bit_kp -        a_tl_gear
                                                         TL_GEAR_SHIFT, 0) unlocked, for every 5-bit bit_kp
usher_timing_lock   tl_lock_band                         after a restart the stored lock agrees with the      (none)
                                                         stored average: locked only below TL_OFF, unlocked
                                                         only at or above TL_ON
usher_timing_lock   tl_cover_lock,                       reached from the restart state: the boundary that    cover points cp_tl_lock_set, cp_tl_lock_cleared
                    tl_cover_unlock_after_lock (cover    locks the timing (step 42) and, after a lock, the    (make coverage)
                    task, run timing_lock_cover)         boundary that unlocks it (step 48)
==================  ===================================  ===================================================  ====================================================

Assumptions (environment of each harness):

* control path: the reset at the start, and s_cfg_sync_word one of six fixed words (1.3);
  s_smp and the other s_cfg fields are free in every cycle (sources that break the
  valid/ready rule included).
* sync-word check: none; any register state, every input free.
* frame synchronizer: the channel's sync word and frame length (1 .. MAXLEN) held. The
  cover task (``frame_sync_cover``) also assumes a bit in every cycle after reset, frame
  length 1 and the sync word 0x1ACFFC1D, so that the search reaches the false-lock exit
  (507 steps after reset) within the time limit; assumptions only narrow the inputs, so the
  trace it finds is one of the unit.
* frame buffer: word events per channel in the order of the specification: data words
  0 .. N - 1, one event without data (sum2 and sum1 change nothing in the frame buffer, so
  one stands for both), then the frame's end event (its close); at any timing, channel numbers in range, frame lengths held, no cfg release
  of a channel in the cycle of its own word (the apply waits for its samples); a reader
  that takes one descriptor at a time, reads at any time and frees that frame's page. The
  write queue may fill (words at any timing): the reference then drops the frame as the
  page table of the specification says.
* frame out: descriptors hold until taken, have a legal channel and length, and name a
  page that is not out (the frame buffer offers a page once per commit); any write-queue
  state; a RAM model whose words hold their own address, so that every word on m_frm
  names its channel, page and index; any sink.
* FIFO: none.
* bit-timing loop: the bit-rate word inside [BIT_RATE_MIN, BIT_RATE_MAX] in every sample
  and the first sample's rate integrator inside its clamp; restart, bit_kp, bit_ki,
  timing_lock and the timing error free in every sample; any state of bit_phase and bit_second_half. The cover
  task also assumes one restart, at the first sample, the 64 kbit/s word and a timing error
  inside the detector's range, -2047 .. 2047.
* timing lock detector: none; restart, boundary, both normalized sums and bit_kp free in
  every sample, the two context fields from any value. The cover task also assumes one
  restart, at the first sample.

What the unit proofs do not cover: the write of a queued word into the RAM can meet a
FULL page only if the write queue has not drained before the frame's close, which the
specification excludes by timing (a channel's words are at least 8,729 cycles apart); the
frame-buffer proof takes words at any timing, so it proves the queued-word form
(``fb_word_never_for_full_page``) and the RAM-write form stays a Verilator assertion
(``a_fb_no_write_to_full_page``). The write queue's bound rests on the same timing and is
checked in Verilator only (``write_queue_no_overflow`` in the frame-buffer checker). The
formal harnesses are checked against deliberate test bugs in copies of the RTL only by
hand, not by a make target: one fault each in the issue stage (hazard window one stage
short), the cfg store (apply without the allowed flag), the frame synchronizer (miss
limit, CHECK to LOCK; false-lock exit never taken, sync_seen not held over the slot,
suspect count kept at a frame that is not suspect), the FIFO (ready from the old level),
the frame buffer (page choice) and frame out (page free without the sink) made their
proofs fail; those of the multi-channel proofs are listed in 1.2. With the false-lock exit
never taken, the cover task fails too (it reaches the 900 s limit, the exit unreached).

1.2 Frame buffer and frame out at several channels
--------------------------------------------------

PDR closes the one-channel proofs by itself but not the larger ones: run again on this
RTL, the frame-buffer proof at CHANNELS = 2 ended at the 900 s limit, and the frame-out
proof took 132 s at 2 channels and 742 s at 3. The runs ``frame_buffer_<task>`` and
``frame_out_<task>`` of ``make formal`` (``frame_buffer_channels.sby`` and
``frame_out_channels.sby``, tasks ``ch2_len2``, ``ch2_len5``, ``ch3_len5``, ``ch8_len5``
for CHANNELS and MAXLEN) prove the same harnesses by k-induction (``smtbmc``, base case and
induction step of 6 solver steps, that is 3 clock cycles; bitwuzla for the frame buffer,
yices for frame out), which is a complete proof, not a bounded one. Invariants written in
the harnesses make the property set inductive. Each is asserted and proved with the
properties, never assumed, in every run of the unit, the one-channel PDR runs included.
They relate the design's registers to the harness's reference registers, which exist only
in the proof, so they have no SVA twin; their FIFO-state parts restate the level checks of
usher_fifo_checker.

==========================  ==============================================================
invariant (harness)         what it states
==========================  ==============================================================
fb_inv_desc_fifo_state,     pointers, level, registered ready and valid of the descriptor
fb_inv_write_queue_state    FIFO agree; level, ready and valid of the write queue agree
fb_inv_desc_entries         every descriptor in the FIFO names a channel in range and
                            that channel's frame length
fb_inv_page_holders         every FULL page is named exactly once, by a descriptor in the
                            FIFO or by the reader; no other page is named
fb_inv_channels             per channel: the word counter stays inside the frame; a page
                            is in FILL exactly while a frame that was not dropped is
                            written, at most one, and it is the reference's fill page;
                            the drop state equals the reference's
fo_inv_prefetch_fifo_state  pointers, level, ready and valid of the prefetch FIFO agree;
                            its level plus the read in flight is at most its depth
fo_inv_stream               the words read and not yet taken (output register, prefetch
                            entries, read in flight) belong to pages out, carry their
                            frame's flags and follow in frame order; a page whose last
                            word is among them appears nowhere after it; the read stage
                            continues their last frame or starts a new one at word 0;
                            every page out has a length of 1 .. MAXLEN
fo_inv_in_frame             inside a frame m_frm_valid is high, after a stall too
                            (stronger than fo_no_gap_while_ready), and the reference's
                            frame page and word count are those of the word on m_frm
fo_inv_prefetch_lead        while m_frm holds a word that is not its frame's last, the
                            next word is in the prefetch FIFO and the one after it in the
                            FIFO or in flight; while m_frm is empty, the FIFO holds at
                            most one word and the word after it is in flight
==========================  ==============================================================

Deliberate test bugs, applied by hand to copies of the RTL and run against these proofs
(not a make target): a page free that ignores the channel (another channel's free opens
this channel's FULL page) fails the frame-buffer proof at 2 channels, with a counterexample
at step 15, and passes the one-channel proof; RAM write addresses with another channel's
bits fail it at 2 channels. In frame out, a free always of channel 0 and read addresses
with wrong channel bits fail at 2 channels; reads held to two words in the prefetch FIFO
and every read of a frame waiting for an empty write queue fail fo_inv_prefetch_lead (with
the invariants removed, the first fails fo_no_gap_while_ready at step 15).

What these proofs do not cover: CHANNELS = 16 and channel counts other than 1, 2, 3 and 8;
MAXLEN other than 2 and 5 (the properties do not depend on the size; the default 256 has a
full power-of-two page, as 2 does); frame data through the write queue and the RAM (the
frame-buffer harness writes constant data and no property reads the RAM; frame out sees
words from a RAM model that holds each word's address); the two units connected (each
harness assumes what the other guarantees).

1.3 Sync-word check
-------------------

The check of an enabling cfg write's sync word (specification, Configuration, Sync-word
check) is eight popcount comparisons of a 32-bit input. With the sync word free in the
control-path harness, PDR proved them equal to the harness's bit-by-bit reference in every
step, and the control-path proof took 416 to 600 s in ``make formal`` on the loaded
machine. The two are now proved apart:

* Control path (``ctrl.sby``): ``s_cfg_sync_word`` is assumed to be one of six fixed words,
  and the reference function still decides cfg_error and the held enable for them:
  0x1ACFFC1D and 0xFE6B2840 (accepted), 0x0000FFFF (d_1 = 1 <= SYNC_ERRS), 0x55555555
  (d_1 + 1 = 32), 0x33333333 (d_4 = 0) and 0x0B0B0B3B, which fails only at k = 8 (d_1 ..
  d_8 = 15, 16, 14, 17, 13, 14, 13, 2; d_8 = SYNC_ERRS). The control properties (ordering,
  apply, ready, restart, error flag) are proved as before. The words cover both verdicts
  and each way of failing, not every boundary of the comparisons. The ``ctrl`` run of
  ``make formal``'s rule, started alone, took 107 s; in the whole target, 234 s (above).
* Sync-word check (``sync_check.sby``, harness ``formal_sync_check.sv``, runs
  ``sync_check_errs0``, ``_errs2`` and ``_errs7``): usher_cfg_store at CHANNELS = 1, every
  input free, any register state. At a handshake of a write to a channel in range with a
  legal frame length and bit-rate word, cfg_error equals the write's enable and not the
  reference's verdict, for every 32-bit word. The property is combinational at the
  handshake (cfg_error is a function of the inputs and s_cfg_ready), so one solver step
  from any state is complete for it. The run is in prove mode with depth 1 (smtbmc with
  bitwuzla: base case and induction step of one step each).

Engines tried by hand (sby on this harness, not a make target) at SYNC_ERRS = 2 with depth
2: smtbmc bitwuzla 16 s, smtbmc yices 19 s,
abc pdr 89 s; at SYNC_ERRS = 7, bitwuzla 82 s and yices 94 s at depth 2, and 51 s and 74 s
at depth 1 (load average 9 to 12). Bitwuzla at depth 1 is used.

Deliberate test bugs, applied by hand to copies of the RTL (not a make target): the lower
bound taken as SYNC_ERRS <= d_k, the check ended at k = 7, the upper limit one higher
(d_k + k < 33 - SYNC_ERRS), and a third-level popcount adder input that drops its top bit
each fail sync_error_flag at SYNC_ERRS = 0 and 2. The first two also fail the control-path
proof (PDR found the failed property in 6 s and 13 s; the run then ends in ``DONE (ERROR)``,
as SymbiYosys fails to write the counterexample, which ``make formal`` reports as FAIL); the
third passes it, as none of the six words sits at that boundary. A fault that drops the
top bit of a last-level adder input passes the sync-word check proof and is equivalent
there: the k top bits of the mismatch word are zero, so that half never counts 16.

1.4 Bit-timing loop
-------------------

The harness ``formal_bit_timing.sv`` (runs ``bit_timing_pw20``, ``_pw24``, ``_pw28`` and
``bit_timing_cover`` of ``bit_timing.sby``) composes usher_bit_nco, the gear of
usher_timing_lock and the filter of usher_bit_sync as one channel's timing loop: bit_phase, bit_second_half and
bit_rate_adjust are harness registers written back at every sample, as partition A is,
and one clock step is one sample of the channel. In every sample the inputs are free: a
restart (the sample uses the initial context, all zero, as after a cfg write), a bit-rate
word anywhere in [BIT_RATE_MIN, BIT_RATE_MAX] of the PHASE_W in use, bit_kp and bit_ki of
any 5-bit value, timing_lock (the gear's input) of either value, and a timing error of any TED_W value (wider than the detector's
-2047 .. 2047). Settings that change at every sample include settings held between cfg
writes. The registers start from any value, the rate integrator inside its clamp (assumed
in the first step only and proved to stay there), so one proof covers the restart state
and any state: properties stated after a restart hold from any state after the first
strobe. Observer registers in the harness count the samples of the current half-bit
window and record which strobe must come next and whether a mid is open.

The window bounds do not shrink with PHASE_W: BIT_RATE_MIN scales with 2^PHASE_W, so at
every legal width a first half window may last about 2,950 samples (2,946 at PHASE_W = 20,
2,951 at 24 and 28) and a second half twice that, far beyond what a proof can unroll.
Four invariants, asserted and proved with the properties, make the set inductive in one
step instead, at any width; the runs prove it at the default PHASE_W = 24 and at both ends
of the legal range, 20 and 28 (the formulas are the same in between). Each prove run is
k-induction (``smtbmc`` with bitwuzla, depth 2).

==================================  ========================================================
invariant (harness)                 what it states
==================================  ========================================================
bt_inv_flag_is_order                bit_second_half is set exactly while a boundary is the
                                    next strobe (after a restart or the first strobe)
bt_inv_open_mid_flag                the flag is set while a mid is open
bt_inv_first_half_below_half_turn   with the flag clear the phase is below the half turn
                                    (a boundary leaves it below one increment)
bt_inv_window_phase                 the phase is at least the samples of the current window
                                    times the smallest increment, BIT_RATE_MIN - 512 *
                                    2^(PHASE_W-24)
==================================  ========================================================

The cover run starts from the restart state and assumes one restart, the 64 kbit/s word
and timing errors the detector can give (the inputs only narrowed, so the traces are
traces of the loop in a channel); the first mid comes 40
samples after the restart, the retarded mid is reached in step 40, the suppressed crossing
in step 41 and the boundary after it in step 80 (depth 85).

Deliberate faults, applied by hand to copies of the RTL and run against the PHASE_W = 24
proof (not a make target): the floor of the mid clamp at the half turn fails
bt_phase_at_mid; mid without the flag term fails bt_nco_mid; a flag that the boundary
does not clear fails bt_nco_second_half. With the two NCO-equation properties removed from
a copy of the harness, a 6-step BMC from any state fails bt_mid_when_expected and
bt_no_mid_after_mid (second fault) and bt_inv_flag_is_order (third) at step 2.

The previous RTL (floor of the mid clamp at the half turn, no second-half flag), run by
hand on a copy of the harness that applies the flag equation of the Bit NCO to the unit's
strobes: from the restart state, a BMC of 90 samples (two bits at 64 kbit/s), continued
after each failure, fails only bt_phase_at_mid, at the first mid (sample 40: the reference
puts the retarded phase at 8,388,559, the floor held it at 2^23 = 8,388,608). Strict
alternation, no mid after a mid and the window bounds hold over those 90 samples, as the
floor keeps the phase at or above the half turn after a mid. From any state, bt_nco_mid
fails at once: that NCO has no flag, so a flag set in the harness over a phase below the
half turn still gave a mid, a state that design does not have.

What this proof does not cover: the detector and the decision of usher_bit_sync (the
timing error is free); the packing of partition A and its write-back through the pipeline
in usher_demod (the harness writes the three fields back itself); the integrator sums
over a window of these lengths (Integrate and dump gives the margin, not this proof);
PHASE_W = 21 .. 27, not run. In Verilator, ``usher_bit_timing_checker`` (bound into
usher_demod) states part of them again as concurrent SVA on the pipeline's P1 and P7
signals (the twin column above), in every top-level and loopback build; the mid and
boundary order it checks per channel from the channel's restart sample on, with the
channel's context written back by the pipeline, which this proof leaves out. The window
bounds, the rate integrator and the floor of the phase in a channel have no twin. The
gear's timing_lock is free here, so the proof holds in both gears; the detector that sets
it is proved in 1.5.

1.5 Timing lock detector
------------------------

The harness ``formal_timing_lock.sv`` (runs ``timing_lock`` and ``timing_lock_cover`` of
``timing_lock.sby``) holds usher_timing_lock with partition C's two timing fields in
harness registers, as usher_demod holds them: a restart gives TL_INIT and unlocked, a
boundary writes the detector's update back, any other sample keeps the values (a mid and
a sample without a strobe are the same to the detector, so the harness needs no other
strobe). In every sample restart, boundary, both normalized sums (any NORM_W value, -2048
included) and bit_kp are free, and the registers start from any value, so the prove run
(k-induction, ``smtbmc`` with bitwuzla, depth 2) covers the restart state and any state;
tl_lock_band holds from a restart on. The reference is written from the specification's
Timing lock detector and gear, in arithmetic wide enough for no wrap, and states the
gear as max(bit_kp - TL_GEAR_SHIFT, 0) with the difference taken signed. The cover run
starts from the restart state (one restart, at the first sample): 42 unsplit bits from
TL_INIT lock the timing (step 42), 6 split bits then unlock it (step 48; depth 60).

What this proof does not cover: usher_demod's write-back of the two fields through the
pipeline and the P6-to-P7 register that carries the gear's shift to the timing filter
(the harness writes the fields back itself and reads the gear at once);
``usher_timing_lock_checker`` checks both in Verilator, per channel from its restart
sample on (a_tl_ctx_write_enable, a_tl_ctx_restart_initial, a_tl_ctx_hold,
a_tl_ctx_boundary, a_tl_unit_reads_context, a_tl_unit_gear_reads_lock,
a_tl_gear_at_mid), in every top-level and loopback build. The split and band properties
without a twin (1.1) are not in the checker.

Deliberate test bugs, applied by hand to copies of the RTL (not a make target): a gear
one shift wide (max(bit_kp - 1, 0) while unlocked) fails tl_gear_unlocked and bt_gear
(PHASE_W = 24), and fires a_tl_gear in top_smoke. Five planted faults against the bound
checker, each in a copy, fired a named assertion of usher_timing_lock_checker in
top_smoke.

2. make coverage
================

The target rebuilds the runs of ``COVERAGE_TESTS`` (``tests/coverage/coverage.mk``) with
Verilator's ``--coverage-line`` and ``--coverage-user`` into its own build folder, through
the test rules of the other fragments, and runs each with a coverage file named for it
(``tests/coverage/run_covered.sh``; a run that leaves none fails). The runs are the
top-level tests top_smoke, top_reset, top_sync_in_payload and top_one_channel, and one run
of each unit bench at its default parameters, plus the CHANNELS = 1 builds of the issue
stage and the cfg store and the frame-sync bench at SYNC_ERRS 0, MISS_LIMIT 1, MAXLEN 1
(32 runs). Every run must pass. ``tests/coverage/coverage_report.py`` merges the points of
all runs per file of ``rtl/`` over all instances: a line counts once and is covered when a
point whose statement range spans it was reached in any run; a branch is an if or else
arm, a case arm or a ``?:`` arm. The target fails below 90 % of the lines or of the
branches of ``rtl/`` in total, and on a cover point of the plan that is missing or never
hit. The illegal-parameter stop modules and the implementation views of the RAM and
clock-gate wrappers are never elaborated in simulation, so they carry no point.

Exclusions: ``tests/coverage/exclusions.vlt`` (Verilator ``coverage_off`` lines, each with
its reason) holds none; every figure below counts every line and branch of the simulated
RTL.

2.1 Figures per file
--------------------

Result (``make coverage`` in the ``.ci/run`` of this tree on a clean clone): PASS, 32 runs
passed; lines 563 of 564 (99.8 %), branches 279 of 281 (99.3 %), 45 of 45 cover points
hit, the same per-file figures as the table below. The table below and the hit counts
of 2.2 are those of ``make coverage JOBS=2`` on this
RTL and test list before that run: 32 runs, all passed; lines 563 of 564 (99.8 %),
branches 279 of 281 (99.3 %), all 45 cover points of the plan hit. The two
branches of the mixer's limit are reached only below SMP_W = 12, by the mixer run at
SMP_W = 8; without it the branches were 253 of 257 (98.4 %).

====================  =================  ==============
file                  lines              branches
====================  =================  ==============
usher_agc.v           25/25 100.0 %      37/38 97.4 %
usher_bit_nco.v       1/1 100.0 %        4/4 100.0 %
usher_bit_sync.v      10/10 100.0 %      16/16 100.0 %
usher_carrier_lock.v  3/3 100.0 %        6/6 100.0 %
usher_cfg_store.v     33/33 100.0 %      10/10 100.0 %
usher_clock_gate.v    3/3 100.0 %        2/2 100.0 %
usher_costas_loop.v   6/6 100.0 %        10/10 100.0 %
usher_ctx_rf.v        2/2 100.0 %        (none)
usher_dco.v           28/28 100.0 %      10/10 100.0 %
usher_demod.v         129/129 100.0 %    29/29 100.0 %
usher_fifo.v          23/23 100.0 %      13/13 100.0 %
usher_fletcher.v      12/12 100.0 %      16/16 100.0 %
usher_fll.v           1/1 100.0 %        2/2 100.0 %
usher_frame_buffer.v  84/85 98.8 %       28/29 96.6 %
usher_frame_out.v     28/28 100.0 %      9/9 100.0 %
usher_frame_sync.v    69/69 100.0 %      29/29 100.0 %
usher_integrator.v    3/3 100.0 %        6/6 100.0 %
usher_issue.v         64/64 100.0 %      23/23 100.0 %
usher_mixer.v         2/2 100.0 %        4/4 100.0 %
usher_out_reg.v       15/15 100.0 %      8/8 100.0 %
usher_ram_1p.v        6/6 100.0 %        4/4 100.0 %
usher_status.v        11/11 100.0 %      5/5 100.0 %
usher_timing_lock.v   5/5 100.0 %        8/8 100.0 %
total                 563/564 99.8 %     279/281 99.3 %
====================  =================  ==============

Not reached, and not excluded, since a test could reach them:

* ``usher_frame_buffer.v``, the release of the FILL page when a data word finds the write
  queue full. The specification's bound keeps the queue from filling in operation and no
  test drives words faster than that bound; the frame-buffer proof of ``make formal``
  covers this path (its words come at any timing).
* ``usher_agc.v``, the clamp of a negative initial gain code to 0: no legal bit-rate word
  gives one (the cfg store rejects the others), and the AGC unit test drives legal words
  only.

The figures count statements and arms as Verilator instruments them, for the default
parameters and the parameter sets of the runs above; a line of a generate branch that no
run elaborates has no point.

2.2 Cover points
----------------

The cover properties are in ``tests/coverage/usher_cover_*.sv``, bound by
``tests/coverage/usher_bind_cover.sv`` into usher_demod, usher_issue, usher_cfg_store and
the frame-sync, bit-synchronizer and timing-lock unit benches (whose units are
combinational), and compiled only into the coverage builds.
``tests/coverage/cover_points.txt`` is the plan's list. Hit counts summed over the 32 runs
(``make coverage``, the run named in 2.1):

===============================  =========  ==========================================================
cover point                      hits       what it shows
===============================  =========  ==========================================================
cp_fs_scan_to_check              455        SCAN to CHECK on a match
cp_fs_scan_to_check_inverted     250        SCAN to CHECK on an inverted match (polarity flip)
cp_fs_check_to_verify            283        CHECK to VERIFY
cp_fs_check_to_scan              551        CHECK back to SCAN
cp_fs_verify_to_lock             189        VERIFY to LOCK
cp_fs_verify_to_scan             359        VERIFY back to SCAN
cp_fs_lock_hit                   803        LOCK, sync word at the boundary
cp_fs_lock_inverted_hit          94         LOCK, inverted sync word (polarity flip)
cp_fs_lock_miss                  233        LOCK, sync word missed, LOCK kept
cp_fs_lock_to_scan               327        LOCK back to SCAN after MISS_LIMIT misses (not at a false-lock exit)
cp_fs_lock_false_exit            35         LOCK back to SCAN at the FALSE_LOCK_FRAMES-th suspect frame
cp_fs_suspect_count_reset        170        LOCK kept at a frame that is not suspect, suspect count cleared
cp_fs_suspect_at_0               77         suspect frame in LOCK at suspect count 0
cp_fs_suspect_at_1               37         suspect frame in LOCK at suspect count 1
cp_fs_suspect_at_2               23         suspect frame in LOCK at suspect count 2
cp_agc_gain_down                 3          AGC code one step up (less gain)
cp_agc_gain_up                   403        AGC code one step down (more gain)
cp_fll_to_costas                 33         carrier lock asserts: frequency aid hands over to Costas
cp_err_sample_channel            400,748    sample of a channel at or above CHANNELS
cp_err_cfg_channel               812        cfg write of a channel at or above CHANNELS
cp_err_cfg_frame_len_zero        920        enabling cfg write with frame length 0
cp_err_cfg_frame_len_long        1,764      enabling cfg write with frame length above MAXLEN
cp_err_cfg_rate_low              1,164      enabling cfg write with a rate word below BIT_RATE_MIN
cp_err_cfg_rate_high             2,295      enabling cfg write with a rate word above BIT_RATE_MAX
cp_err_cfg_sync_same_limit       869        enabling cfg write, sync word of d_k <= SYNC_ERRS at a k
cp_err_cfg_sync_inverted_limit   648        enabling cfg write, sync word of d_k + k >= 32 - SYNC_ERRS
cp_err_cfg_sync_beyond_first     809        enabling cfg write, sync word passing k = 1, failing at a k >= 2
cp_cfg_disable_write             1,727      cfg write that disables a channel
cp_overrun_drop                  1          frame dropped whole for lack of a free page
cp_cfg_apply_deferred_in_flight  853        held cfg write waits for a sample of its channel in flight
cp_hazard_stall                  5,779,212  head sample waits on the hazard rule
cp_skid_full                     5,491,237  skid full, s_smp_ready low
cp_disabled_sample_dropped       552        sample of a disabled channel removed at the head
cp_status_record_dropped         5          status record with a nonzero dropped count
cp_back_to_back_frames           5          first word right after another frame's last word
cp_sink_stall_mid_frame          121        sink stall inside a frame
cp_bit_retard_below_half         5,399      timing step at mid retards the phase from the half turn to below it
cp_bit_phase_clamp_zero          251        timing step at mid clamped at the phase floor 0 (bit-synchronizer bench)
cp_bit_second_half_below_half    5,051      bit_second_half set, phase below the half turn (no mid at its crossing)
cp_tl_lock_set                   36         timing lock set at a boundary (narrow gear from next mid)
cp_tl_lock_cleared               2          timing lock cleared at a boundary (unit bench only)
cp_tl_mid_wide_gear              1,858      mid, timing unlocked, bit_kp >= TL_GEAR_SHIFT (wide gear)
cp_tl_mid_narrow_gear            44,815     mid, timing locked: the proportional shift is bit_kp
cp_tl_average_zero               43,549     timing lock average updated to 0 (bits without a split)
cp_tl_average_top                554        average at its top, TL_FULL - 31 .. TL_FULL (unit bench)
===============================  =========  ==========================================================

The five false-alignment points (``cp_fs_lock_false_exit``, ``cp_fs_suspect_count_reset``,
``cp_fs_suspect_at_0`` .. ``_2``) are hit only in unit_frame_sync and unit_frame_sync_p0
(22 and 13 false-lock exits); no top-level run of the list locks on a false alignment.
The three ``cp_err_cfg_sync_`` points (the sync-word check at k = 1 .. 8, Configuration)
are hit only in the cfg-store benches (unit_cfg_store, unit_cfg_store_accepted_bad and
unit_cfg_store_ch1).

The three ``cp_bit_`` points (the timing step at mid that retards as well as advances,
specification Bit NCO and Bit synchronizer): the retard below the half turn was hit 513,
1,836, 2,275 and 276 times in top_smoke, top_reset, top_sync_in_payload and
top_one_channel, 5 times in unit_ctrl_bind and 494 times in unit_bit_sync; the suppressed
crossing 538, 1,928, 2,302, 276 and 7 times in the same top-level runs and
unit_ctrl_bind. The floor of the phase clamp is out of a channel's reach (at mid the phase
is at least 2^(PHASE_W-1) and the largest retard leaves 2^(PHASE_W-12)), so its 251 hits
are all unit_bit_sync's, whose vectors drive phases below the half turn at mid;
``usher_cover_demod`` is bound into that bench for it, with its other inputs held
inactive.

The six ``cp_tl_`` points (specification, Timing lock detector and gear): the lock is set
33 times in the four top-level runs and 3 times on the unit bench's chained sequences;
the mids in either gear and the average at 0 come from the top-level runs (the wide gear
also 81 times in unit_ctrl_bind), the average at 0 also from the unit bench.
``cp_tl_lock_cleared`` and ``cp_tl_average_top`` are hit only on the unit bench's
chained sequences and vectors (``usher_cover_timing_lock`` is bound into tb_timing_lock
for them): no channel run of the list clears a timing lock, as none has a line poor
enough, and none has the long run of split bits that takes a channel's average into the
top band (992 .. 1023; from TL_INIT such a run stops at 992).

Most counts come from the unit benches, which drive these cases on purpose; the overrun
drop is hit once, in unit_ctrl_bind, so the plan's point is met with no margin: no other
run of the list drives a channel's sink slow enough to drop a frame.

3. make mutants
===============

``tests/mutants/mutants.tsv`` holds 30 deliberate test bugs, one-line faults of the
released RTL, and says so in its header. The lines were drawn once with ``shuf`` (fixed
random source, the command is in the table's header) from the statements of the units of
``rtl/usher_demod.f``, 15 from the control logic and 15 from the datapath; the RAM and
clock-gate wrappers are not drawn from, as their implementation views are library cells.
For each row, ``tests/mutants/run_mutant.sh`` copies the sources into the build folder,
applies the fault to the copy (the old text must occur exactly once on the named line),
and runs the row's test there with ``make test``. A fault is killed when that test fails
by its own checks (a mismatch against the reference, a bound assertion, the testbench's
cycle watchdog); a build error, a wall-clock time-out (``MUTANTS_TIMEOUT``, 600 s), a
crash or a row that does not apply is not a kill. Rows not killed fail the target unless
waived in the table with their reason, at most two.

Result (``make mutants`` in the ``.ci/run`` of this tree): PASS, 29 of 30 killed, 1 waived
(c04, equivalent), 0 not killed. The rows were
drawn from the released RTL; ``tests/mutants/mutants.tsv`` names each faulted statement at
its line in this tree, which the line column below gives (c11, the lock hold of
usher_demod, is at line 1215, after the timing lock detector's lines). No row was added
for usher_timing_lock:

===  ==================  ====  ========  =================  =============================================
id   unit                line  kind      test               result
===  ==================  ====  ========  =================  =============================================
c01  usher_frame_sync    132   control   unit_frame_sync    killed (bit count against the model)
c02  usher_issue         175   control   unit_issue         killed (issue against the reference)
c03  usher_cfg_store     163   control   unit_cfg_store     killed (bound checker a_not_ready_while_held)
c04  usher_frame_buffer  247   control   unit_frame_out     survived; waived as equivalent (below)
c05  usher_frame_sync    117   control   unit_frame_sync    killed (shift register against the model)
c06  usher_frame_sync    172   control   unit_frame_sync    killed (polarity against the model)
c07  usher_frame_sync    128   control   unit_frame_sync    killed (inverted match at the error limit)
c08  usher_status        96    control   unit_status        killed (bound checker, drop count)
c09  usher_issue         221   control   unit_issue         killed (issue against the reference)
c10  usher_frame_sync    218   control   unit_frame_sync    killed (miss count after an inverted hit)
c11  usher_demod         1215  control   top_smoke          killed (lock against the model's events)
c12  usher_issue         255   control   unit_issue         killed (s_smp_ready against the reference)
c13  usher_frame_buffer  182   control   unit_frame_out     killed (bound frame-buffer checker)
c14  usher_frame_sync    217   control   unit_frame_sync    killed (polarity after an inverted hit)
c15  usher_frame_sync    192   control   unit_frame_sync    killed (state after a missed CHECK word)
d01  usher_carrier_lock  49    datapath  unit_carrier_lock  killed (model vectors)
d02  usher_carrier_lock  48    datapath  unit_carrier_lock  killed (model vectors)
d03  usher_fll           31    datapath  unit_fll           killed (model vectors)
d04  usher_fll           29    datapath  unit_fll           killed (model vectors)
d05  usher_carrier_lock  52    datapath  unit_carrier_lock  killed (model vectors)
d06  usher_integrator    60    datapath  unit_integrator    killed (model vectors)
d07  usher_dco           45    datapath  unit_dco           killed (phase advance)
d08  usher_fll           38    datapath  unit_fll           killed (model vectors)
d09  usher_dco           40    datapath  unit_dco           killed (phase advance)
d10  usher_carrier_lock  57    datapath  unit_carrier_lock  killed (model vectors)
d11  usher_fll           47    datapath  unit_fll           killed (model vectors)
d12  usher_dco           112   datapath  unit_dco           killed (sine sign)
d13  usher_costas_loop   90    datapath  unit_costas_loop   killed (model vectors)
d14  usher_costas_loop   83    datapath  unit_costas_loop   killed (model vectors)
d15  usher_dco           75    datapath  unit_dco           killed (sine table)
===  ==================  ====  ========  =================  =============================================

29 of 30 killed, one waived (c04), none left. c04 leaves the frame buffer's drop state
clear where a frame is dropped. It is equivalent: the drop state is set only when its
channel has no page in FILL (a data word 0 without an open page, or with the write queue
full, takes none and releases a FILL page; a word lost to a full write queue releases its
page), and both of its uses, queueing a data word and committing at the frame close, also
require a page in FILL. The frame-buffer proof of ``make formal`` passes on the mutated
copy and fails a control fault that sets the drop state at a taken word 0. An eqy run with
the drop register unmatched passed that control fault as well, so eqy gave no evidence and
no eqy or mcy proof is claimed. The drop state is therefore redundant in the RTL as it
stands; it is kept as written (a design change is not this table's business).

4. What was run
===============

Run for these figures, on this tree's RTL, on this 8-core machine while other jobs shared
it: ``make formal``, ``make coverage`` and ``make mutants`` of the ``.ci/run``
(PASS each; the whole ``.ci/run`` took 1,284 s and its log gives no time per target); before it, ``make formal JOBS=2`` (26 runs passed,
321 s; 1.1) and ``make coverage JOBS=2`` (32 runs passed; 2.1 and 2.2). Separately, by
hand: the deliberate faults of section 1 against the formal harnesses (those of 1.5
included), the frame-buffer proof on the c04 copy and on its control fault, and the four
top-level tests of the coverage list with the twin checkers bound (they passed).
Not run here: the three targets together under ``make -j3`` on an idle machine (the CI
figure), the loop, loopback, BER and use-case scenarios with the new twin checkers bound
(those scenarios bind every checker of ``tests/checkers/`` and are run by ``make test``),
and coverage of the Icarus runs (Icarus has no coverage of this kind) and of the use-case,
BER and loop scenarios (their Python drivers start the simulations themselves, so the
coverage runner cannot name their coverage files; they are also the longest runs).
