=========================================
usher-demod: top-level test plan
=========================================

The top-level tests run the whole block, ``usher_demod`` with its default parameters
(CHANNELS = 8) and at CHANNELS = 16 and 1, in a module-based SystemVerilog testbench
(``tests/top/``): bus-functional models replay a stimulus made by the project's NumPy
transmitter and channel model, and a scoreboard compares every delivered frame with the
receiver model's frame, every frame marked good with the transmitted truth, and every
m_sts status record with the model's record. Expected values come from the receiver model
(``tests/model/usher_model.py``, written from the specification) and from the transmitter,
never from the design. Other top-level tests (loops, BER, reconfiguration, bad input) use
this testbench too; their plans are separate documents.

.. contents::
   :local:

1. Environment
==============

::

   tests/cases/top_<name>.json
        |
        |  usher_stim.py stim            (transmitter, channel, multiplexer order, events)
        v
   build/top/<name>/  stim.bin  stim.npz  truth.txt  plusargs.txt  init_seed.txt
        |                 |          |
        |                 |          +--> usher_stim.py expect (receiver model) --> expected.txt
        |                 |                                        (frames, LOCK events, status)
        v                 |
   +------------------------------------------------ tb_top -------------------------------+
   |  tb_smp_mux_bfm --s_smp--------------------> +-------------+ --m_frm--> tb_frm_sink    |
   |   | cfg request/done                         |             |            (random       |
   |   v                                          | usher_demod |             stalls)      |
   |  tb_cfg_bfm -----s_cfg--------------------> |             |                          |
   |   R/X records drive rst and err_clear -----> |  bound SVA  | --lock, err_input,       |
   |                                              |  checkers   |   err_overrun            |
   |                                              |             | --m_sts--> tb_sts_sink   |
   |                                              +-------------+            (ready, or   |
   |                                                                          stalls)     |
   |  tb_protocol_monitor  (all four buses, gaps, s_smp_ready, reset values, unknowns)    |
   |  tb_scoreboard        (expected.txt, truth.txt: frames, truth, lock time, BER,       |
   |                        status records)                                               |
   |  cycle watchdog, PASS / FAIL line                                                    |
   +---------------------------------------------------------------------------------------+

=========================  ===============================================================
file                       role
=========================  ===============================================================
tests/top/tb_top.sv        clock (80 MHz) and power-on reset, the DUT, the BFMs, monitor,
                           scoreboard, cycle watchdog (``+watchdog_cycles``), the end of run
                           checks and the final ``PASS`` or ``FAIL`` line
tests/top/                 ADC-multiplexer BFM: replays the record stream on s_smp; cfg
tb_smp_mux_bfm.sv          records go to the config BFM in stream order; reset and err_clear
                           records drive those pins
tests/top/tb_cfg_bfm.sv    config BFM: one s_cfg write per request, valid and payload held
                           until ready; counts its handshakes
tests/top/tb_frm_sink.sv   m_frm sink: ready low with probability ``stall_per_mille`` / 1000
                           per cycle from a fixed seed; optional long periodic stalls
tests/top/tb_sts_sink.sv   m_sts sink: always ready (default), or random and long periodic
                           stalls from a fixed seed
tests/top/                 protocol monitor (section 2)
tb_protocol_monitor.sv
tests/top/                 scoreboard (section 4)
tb_scoreboard.sv
tests/model/usher_stim.py  scenario to record stream, model input, truth and plusargs; model
                           result to expected.txt
tests/model/usher_tx.py    transmitter and channel: frame formatter, Fletcher-32, NRZ-L BPSK
                           on 1 MHz at 5 MS/s, carrier offset and phase, bit-clock offset and
                           drift, random timing phase, AWGN, 12-bit quantization, line
                           errors in chosen words after the formatter, sync-word errors,
                           180 degree carrier phase steps, a sync-word copy at a fixed bit
                           of every payload; the line position of every frame
tests/top/top.mk           builds and registers the tests
tests/checkers/\*.sv       SVA checkers and their bind files, written with the units; every
                           file there is compiled into the Verilator builds of tb_top
tests/checkers/            m_sts protocol checker bound into usher_demod: valid held and
usher_sts_protocol         record stable until ready, low after reset, record known, and
_checker.sv                the field ranges of a frame boundary (no state CHECK, at most
                           32 sync errors, misses below MISS_LIMIT and only in LOCK, AGC
                           code at most AGC_CODE_MAX, channel below CHANNELS)
tests/checkers/            bit-timing checker bound into usher_demod (by
usher_bit_timing           usher_bind_datapath.sv): at P1 a mid only with the channel's
_checker.sv                bit_second_half clear, at most one strobe, the flag's equation;
                           at P7 the phase written by the clamp at mid; per channel the
                           strobes alternate mid, boundary from the restart sample on
tests/checkers/            timing-lock checker bound into usher_demod (by
usher_timing_lock          usher_bind_datapath.sv): on the unit's ports the average step
_checker.sv                and its direction, both thresholds and the gear; per channel
                           from its restart sample on, partition C written exactly on a
                           strobe or restart sample, TL_INIT and unlocked at a restart,
                           both timing values held at a mid and updated by the detector
                           at a boundary, the unit reading the channel's values, and the
                           shift at the timing filter on a mid equal to the gear of the
                           channel's bit_kp and the lock it read; at start-up, partition
                           C's width against its table in the specification
=========================  ===============================================================

2. Bus-functional models and monitor
====================================

ADC-multiplexer BFM (``tb_smp_mux_bfm``)
   A clocked process that replays the records in file order. It starts at the first clock
   edge that sees rst low after rst high, so nothing is offered during the power-on reset.
   A sample record holds s_smp_valid and the payload until the edge that sees
   s_smp_ready high; an idle record leaves valid low for its cycles; a cfg record stops
   the samples, hands the write to the config BFM and resumes after its handshake, so the
   write sits exactly between the samples around it in the file; a reset record holds
   rst high for its cycles (one idle cycle follows); an err_clear record holds err_clear.
   Records marked beside the stream take no stream cycle: a cfg write so marked goes to
   the config BFM while the samples go on, and the BFM fails the run unless exactly one
   sample was taken between the record and the handshake (the stimulus writer puts the
   record one stream cycle before its place, since the config BFM takes the handshake two
   edges after the record is read); an err_clear so marked holds the pin while the
   samples go on. So a steady multiplexer keeps a sample in every cycle through them.
   The multiplexer order is made by the stimulus writer: ``steady`` (channel c in slot c
   of every 16-cycle frame, or of ``slots`` cycles, the other slots idle: the real
   multiplexer), ``rounds`` (every round of CHANNELS cycles carries one sample of each
   channel in a fresh random order: random interleaving at the multiplexer's rate, with
   back-to-back samples where a channel ends one round and starts the next), ``random``
   (a uniform interleaving of all channels' whole streams that keeps each channel's own
   order, no idle slots, long runs of one channel), ``bursts`` (random interleaving of
   runs of 1 to ``burst_max`` back-to-back samples of one channel), each with optional
   random idle gaps. The BFM can
   add more gaps of its own (``+gap_per_mille``, ``+gap_max``, ``+gap_seed``). A sample
   held off more than 200,000 cycles or a cfg write not taken in that time is an error.
Config BFM (``tb_cfg_bfm``)
   Drives s_cfg for each request, holds it until ready, toggles ``cfg_done`` in the cycle
   of the handshake. A handshake in a cycle with rst high is an error. ``+cfg_trace=1``
   prints every handshake (edge number and fields), for comparison with the stimulus.
Frame sink (``tb_frm_sink``)
   Random stalls from ``+sink_seed`` and ``+stall_per_mille``; ``+long_stall_every`` and
   ``+long_stall_cycles`` add periodic long stalls that hold frames past a frame time.
Status sink (``tb_sts_sink``)
   Always ready unless ``+sts_stall_per_mille`` (random stalls from ``+sts_sink_seed``) or
   ``+sts_long_stall_every`` and ``+sts_long_stall_cycles`` (periodic long stalls that fill
   the status FIFO) are given, up to cycle ``+sts_stall_until`` if given; it tells the
   scoreboard which mode it is in.
Protocol monitor (``tb_protocol_monitor``)
   On all four buses: valid held and payload stable until ready. On m_frm: a frame starts
   with first, ends with last, keeps one channel, is never interleaved with another, is at
   most MAXLEN words; sum_ok only on the last word; channel below CHANNELS; payload known
   while valid. After reset: every control output known. After every clock edge with rst
   high (specification, Errors and reset): s_smp_ready, s_cfg_ready, m_frm_valid,
   m_sts_valid, both error flags and lock are low (in the cycle in which rst rises they
   still show their earlier value). A frame still open at the end of the run is an error.

   Gapless output (specification, Frame output): inside a frame (after its first word was
   taken and before its last), a cycle with m_frm_valid low after a cycle with m_frm_ready
   high is a gap. Every run prints ``FIGURE frm_gaps gap_cycles= frames= target=0`` and
   fails on any gap. Every run prints ``FIGURE smp_ready ready_low_cycles=
   stalled_cycles=`` (cycles out of reset, the first cycle after reset excluded, with
   s_smp_ready low, and with s_smp_valid high as well).

   Hazard rule (``+hazard_check=1``): a reference of the issue stage (specification, Issue
   stage) runs beside the block: a two-entry skid in acceptance order, samples with a
   channel at or above CHANNELS dropped at the input, the head entering P1 only when the
   previous sample of its channel entered P1 at least seven edges before; s_smp_ready
   must equal "an entry free after the edge" in every cycle from the first accepted
   sample on. It leaves out a held cfg write (which also holds samples back), so it is
   used in scenarios whose cfg writes all precede the samples; a cfg handshake after the
   first sample ends the check with a NOTE line. The cycles checked and the mismatches
   are in ``FIGURE smp_ready``.

   Ready through cfg writes (``+ready_check_through_cfg=1``, with ``+hazard_check=1``):
   the same reference also holds cfg writes as the specification's Issue stage and
   Configuration sections do, and the check goes on through every write (5.2). It has a
   one-entry holding register loaded at each handshake of a channel below CHANNELS with
   the write's checked enable (its own check of frame length, bit-rate word and sync
   word, written from the specification); the held write applies in the first cycle in
   which its channel had no sample issued within the last nine edges (P1 .. P9) and no
   skid entry taken before the handshake is left (the before-count); a head of the held
   channel taken with or after the handshake waits, unless the write applies in that
   cycle, and then goes on with the written enable; a disabled channel's head leaves the
   skid without issuing, and a disabled channel's sample is not taken into the skid unless
   a write is held or being taken. So s_smp_ready low is accepted only where the hazard
   rule explains it (a sample of the head's channel in P1 .. P6, or the skid full behind
   such a head) or a head waits for its channel's held write. s_cfg_ready must equal
   "holding register empty after the edge" in every cycle checked. ``FIGURE
   ready_through_cfg cfg_writes_checked= head_in_apply_cycle= cfg_ready_mismatches=``;
   ``head_in_apply_cycle`` counts the heads that went on in the cycle their write applied
   (the reference's count, from the specification, not the design's), and
   ``+cfg_head_apply_min=n`` fails a run with fewer, so a scenario written to reach that
   case fails if it stops reaching it.
Cycle watchdog (``tb_top``)
   Fails the run when the cycle count reaches ``+watchdog_cycles`` (each scenario sets it,
   about twice its expected length).
End of run (``tb_top``)
   Fails unless every BFM, the monitor and the scoreboard report no error, at least one
   frame matched, and the number of s_cfg handshakes equals the number of cfg records in
   the stimulus.

3. Scenario and record formats
==============================

Scenario file (``tests/cases/top_<name>.json``). Keys are only added, never renamed.

=========================  ===============================================================
key                        meaning
=========================  ===============================================================
name, description          scenario name (printed as ``scenario=``) and what it is for
seed {name, value}         transmitter, channel and multiplexer randomness
init_seed {name, value}    Verilator random initial state (``+verilator+seed``)
duration_ms                line time per channel
defaults                   per-channel keys applied to every channel
channels[]                 ``channel``, ``bit_rate`` (bit/s), ``frame_words`` (N),
                           ``sync_word`` (hex), ``ebn0_db``, ``level`` {``mode``: noise
                           (``sigma_lsb``, carrier from Eb/N0), amplitude or square
                           (``amplitude_lsb``, optional ``sigma_lsb``), ``scale``},
                           ``carrier_offset_hz``, ``carrier_phase_deg`` (default random),
                           ``timing_phase`` (default random), ``timing_ppm``,
                           ``timing_drift_ppm_per_s``, ``lead_bits`` (default random),
                           ``inverted``, ``sync_in_payload_every`` (the sync word at a
                           random bit offset in the payload of every n-th frame),
                           ``sync_complement_in_payload`` (then the word in the first half
                           and its complement in the second half), ``corrupt_words``
                           ([frame index, word index, XOR mask] entries: line errors after
                           the formatter in word 0 .. N - 1 (data), N (sum2) or N + 1
                           (sum1) of that transmitted frame; the truth keeps the formatted
                           frame), ``corrupt_sync`` ([frame index, XOR mask] entries, the
                           mask 32 bits, hex string or integer, bit 31 the first on the
                           line: errors in that frame's sync word), ``phase_flips``
                           ([frame index, bit] entries, bit 0 the first bit of that frame's
                           sync word: the carrier turns by 180 degrees where that line bit
                           starts, so the bits from there on arrive complemented, as after a
                           Costas cycle slip; with ``bit_slips`` as well, it counts line bits
                           as if none were lost or repeated), ``bit_slips`` ([frame index,
                           bit, ``drop`` or ``repeat``] entries, the bit counted in the
                           formatted frame as for ``phase_flips``: the line loses that bit or
                           sends it twice, so every later bit arrives one bit period earlier
                           or later at the same symbol rate, as after a slip of the
                           transmitter's bit clock; the truth keeps the formatted frames),
                           ``payload_bits`` (data words drawn below 2^payload_bits, default
                           16), ``sync_copy_at`` (a fixed field of user data: every payload
                           carries the sync word at that bit, 0 the first payload bit, the
                           other payload bits random), ``sync_copy_inverted`` (the field is
                           the complement of the sync word), ``lead_frame`` (the lead bits
                           are the tail of a frame formatted like the others, as for a line
                           that sent frames before the enable, instead of random bits);
                           cfg overrides
                           ``loop_shifts`` (carrier_kp, carrier_ki, bit_kp, bit_ki),
                           ``carrier_kf``, ``bit_rate_word``, ``cfg_frame_len``,
                           ``configure`` (false: no cfg write), ``enable_at_ms``;
                           ``segments`` (below)
events[]                   ``type`` cfg (``channel``, ``enable``, ``settings``, ``slot``:
                           steady multiplexer only, the write is taken in the cycle of that
                           slot of the multiplexer frame, after the samples of the slots
                           before it), reset (``cycles``, ``reconfigure``: cfg writes of all
                           channels follow), err_clear (``cycles``), drain (``cycles``);
                           each at ``at_ms``
block                      block parameters of the build, ``CHANNELS`` (default 8); the
                           model runs with them
mux                        ``order`` steady, rounds, random or bursts; ``slots`` (steady),
                           ``burst_max`` (bursts), ``gap_per_mille``, ``gap_max``;
                           ``beside`` (cfg writes and err_clear pulses after the first
                           sample go beside the stream)
drain_cycles               idle cycles after the last sample, before the end
tb                         plusargs: ``sink_seed``, ``stall_per_mille``, ``long_stall_every``,
                           ``long_stall_cycles``, ``gap_seed``, ``gap_per_mille``,
                           ``gap_max``, ``lock_limit``, ``lock_events``, ``lock_tolerance``,
                           ``watchdog_cycles``, ``overrun_expected``,
                           ``input_error_expected``, ``cfg_trace``, ``sts_sink_seed``,
                           ``sts_stall_per_mille``, ``sts_long_stall_every``,
                           ``sts_long_stall_cycles``, ``sts_stall_until``,
                           ``sts_drops_exact``, ``sts_check_falls_min``,
                           ``bad_frames_max``, ``hazard_check``, ``lock_falls``,
                           ``relock_limit``, ``complemented_min``,
                           ``ready_check_through_cfg``, ``cfg_head_apply_min``,
                           ``lock_kept``, ``false_locks_expected``, ``cfg_input_errors``
                           (gives ``+cfg_expect=``), ``recovery_check`` (writes
                           ``recovery.txt`` and gives ``+recovery=``)
model_expect               checks of the receiver model's result, made by ``usher_stim.py
                           expect`` before any simulation, so that a stimulus that no
                           longer provokes the events it was written for fails: entries of
                           ``channel`` and ``records`` (a run of consecutive status records,
                           each given by some of ``state``, ``sync_errors``, ``miss_count``
                           and ``polarity_flip``, polarity different from the record before,
                           and ``close``, ``good`` or ``low``: the sum_ok of the frame that
                           closes at that boundary),
                           ``good_after`` (at least that many frames with sum_ok high after
                           the run), ``low_frames`` and ``complemented_low`` (exactly that
                           many frames of the channel with sum_ok low, and of those, frames
                           equal to the complement of a transmitted frame),
                           ``checksum_matched_low`` (exactly that many of those low frames
                           stand whole on the line, in either polarity, followed by their own
                           Fletcher-32 words: frames that only the next sync word marks
                           bad); with ``recovery_check``, ``false_locks`` (exactly that many
                           LOCK events of the model at the end of a sync-word copy) and
                           ``recovered`` (the model's first LOCK on the true boundary within
                           the recovery bound of section 4). A miss fails
                           the expected-frames step, so the test has no status and fails
=========================  ===============================================================

Loop shifts, carrier_kf included, default to the specification's settings table (Loop
settings and stability), the row with the nearest samples per bit. A cfg write at time t
applies before the channel's sample at t in both the stimulus and the model.

Line changes in operation (``segments`` of a channel): each entry gives new line keys
(``bit_rate``, ``frame_words``, ``sync_word``, ``carrier_offset_hz``, ...) and where the
change happens: ``delay_samples`` after the sample that completes the receiver model's
frame number ``after_frame`` (0 is the first) since the channel's previous cfg write. At
that sample the line switches to a fresh transmitter run with the new keys and a cfg
write of the new settings goes into the stimulus, so the block and the line change in
step. ``burst_before`` n moves the channel's last n samples before the write to the end,
back to back, so that the write is taken while they wait in the skid. ``slot`` (steady
multiplexer) takes the write in the cycle of that slot; it must not exceed the channel
number, so that the channel's sample at the line switch follows the write.

Record stream. ``stim.bin`` (default, ``+stim_bin=``) is a sequence of big-endian 16-bit
words: a header word has the record kind in bits 15:12 and a count in bits 11:0.

======================  ===============================================================
kind                    record
======================  ===============================================================
0 SAMPLES n             n sample words follow: channel in bits 15:12, sample in 11:0
1 IDLE n                n empty cycles (1 .. 4095)
2 WAIT                  two words follow: a 32-bit cycle count, high half first
3 CFG                   12 words follow: channel, enable, bit_rate high, bit_rate low,
                        carrier_kp, carrier_ki, bit_kp, bit_ki, carrier_kf, sync_word high,
                        sync_word low, frame_len; count 1: beside the stream
4 RESET n               rst high for n cycles
5 ERR_CLEAR n           err_clear high for n cycles
6 ERR_CLEAR_BESIDE n    err_clear high for n cycles beside the stream
15 END                  end of the stimulus
======================  ===============================================================

``usher_stim.py stim SCENARIO OUT --text`` writes the same records as text, ``stim.txt``
(``+stim=``), one per line: ``S ch data`` (hex), ``I n``, ``W n``,
``C ch enable bit_rate kp ki kp ki kf sync_word frame_len`` (hex, decimal; ``O`` with
the same fields beside the stream), ``R n``, ``X n``, ``Y n`` (beside the stream), ``E``. The text form exists for stimulus edits and reading; the binary form is
what the tests use: the BFM reads it in blocks of 8192 words with one ``$fread`` each,
where text costs a ``$fscanf`` call per record and field.

Other files: ``truth.txt`` (``T ch index N words...``: every transmitted frame, payload
and checksum words), ``cfg_expect.txt`` (``C ch error action``: the receiver model's
verdict on every cfg write in stimulus order, enable, disable, reject or drop, and 1
where err_input must rise; ``E`` ends), ``expected.txt`` (``F ch sum_ok N words...`` frames,
``L ch sample_index`` LOCK events and ``S ch state sync_errors polarity miss_count
agc_gain carrier_lock sample_index`` status records per channel in delivery order;
``R epoch`` starts the expectations after each reset; ``E`` ends), ``plusargs.txt``,
``init_seed.txt``, and with ``recovery_check`` ``recovery.txt`` (from the transmitter
alone: ``P ch mode clean_frame frame_bits lead_copy_end`` per channel, mode 0 for a line
whose every sync word is sent clean, 1 for one whose sync words carry errors up to frame
clean_frame - 1 and none after, and the channel sample where a copy that lies whole in
the lead ends, -1 without one; ``B ch index sync_end copy_end close`` per transmitted
frame, the channel samples where its sync word ends, where the sync-word copy in its
payload ends, -1 without one, and where it closes, the end of the next sync word;
``E`` ends). The model forms a status record at every frame boundary of the
specification's Frame synchronization section: the frame-sync fields after the boundary
bit, and agc_code and carrier_lock as the same sample wrote them.

4. Scoreboard rules
===================

* Frames against the model, per channel, in order: each delivered frame (length, words,
  sum_ok) must equal the channel's next expected frame. After err_overrun has risen,
  whole expected frames may be skipped (dropped on overrun) but none may differ. A frame
  where the model has none is an error; an expected frame not delivered by the end is an
  error unless err_overrun rose.
* Truth: a frame delivered with sum_ok high must equal one of the channel's transmitted
  frames (payload and both checksum words). This is the "no corrupted frame is marked
  good" check, independent of the model.
* Lock events: lock[c] must rise at the model's LOCK sample index of channel c, counted in
  samples accepted on s_smp, up to ``lock_tolerance`` samples later (default 2; 4 where
  the multiplexer sends a channel back to back: up to two samples wait in the skid and
  one in the pipeline behind the sample that enters LOCK). Every model LOCK must be seen.
* Lock time (``lock_limit=1``): from the cfg write that enables the channel to the rise of
  lock[c], in bit periods (channel samples times bit-rate word over 2^PHASE_W), against
  the requirement's budget of 256 bit periods plus three frames (16 (N + 4) bits each).
  A channel above the budget, still without LOCK at the end, or still without LOCK past
  the budget when a reset comes, fails. Printed per channel and epoch as
  ``FIGURE lock_time channel= rate= bit_periods= limit_bit_periods= ...``.
* Flags: err_overrun and err_input must stay low unless the scenario expects them.
* err_input against the model (``+cfg_expect=``, tb key ``cfg_input_errors``): each cfg
  handshake must be the next write of ``cfg_expect.txt`` (same channel), and the
  scoreboard's own check of the write (frame length, bit-rate word, sync word) must agree
  with the model's verdict. A write the model drops or rejects must raise err_input
  within 2 edges of its handshake, and err_input already high at such a write fails (its
  flag could not be seen: the scenario clears the flag first); every rise of err_input
  must follow such a write (so a scenario with this check has no bad sample channel).
  ``FIGURE cfg_input_errors writes= expected_writes= rejected_by_model= flagged=``.
* Lock kept (``+lock_kept=1``): a fall of lock[c] with no cfg write of channel c since
  its last rise fails; each delivered frame, aligned to its nearest transmitted frame,
  must be the transmitted frame after the channel's previous delivered one, except the
  first frame after a relock that follows a cfg write of the channel (the write may drop
  a frame in progress and the line may have moved on); a frame that aligns with no
  transmitted frame fails. ``FIGURE lock_kept channel= locks= frames_in_sequence=
  lock_at_end=``.
* Reset in operation starts a new epoch: frames expected before it and not yet delivered
  are counted as lost at reset (a reset empties the buffers) and the next epoch's
  expectations start.
* BER (figure only here): each delivered frame is aligned to the nearest transmitted
  frame; ``FIGURE ber`` per channel and in all.
* Status records, status sink always ready (the default): every m_sts record must be its
  channel's next expected record (state, sync_errors, polarity, miss_count, agc_gain,
  carrier_lock) and carry m_sts_dropped = 0; at the end no expected record may be left.
  A record for a channel at or above CHANNELS is an error.
* Status records with stalls: the records received for each channel must be an in-order
  subsequence of the model's records (each record is matched to the earliest equal record
  from the channel's head on; that choice leaves the fewest records skipped at every
  point, so it finds a subsequence whenever one exists). The drop accounting: every
  skipped record was dropped before a later record entered the status FIFO, so its count
  is in the m_sts_dropped of a record received since; at every received record, the
  records skipped in all channels so far may not exceed the sum of m_sts_dropped so far;
  at the end, that sum may not exceed the records skipped plus those still missing at the
  end (dropped after the last record that entered). A dropped field of 255 (saturated)
  ends the sum checks, with a FIGURE line saying so. With ``+sts_drops_exact=1`` (the
  scenario makes the sink ready for its last frame boundaries with ``+sts_stall_until``,
  so a record enters after every drop) the sum must equal the records missing. Per
  channel the pairing of dropped counts with its own gaps is not checked: the count is
  shared by all channels, and records carry no sequence number, so equal records (a
  channel in steady LOCK sends many) cannot be told apart; the earliest-match rule then
  places the gaps of a run of equal records at its end.
  ``FIGURE sts_drops ... received= dropped_sum= skipped= missing_at_end=`` per epoch,
  ``FIGURE sts channel= received= matched= missing= lost_at_reset= check_falls=`` per
  channel.
* Reset in operation: status records expected before it and not received count as lost
  at reset, as frames do.
* ``+sts_check_falls_min=n``: at least n received records show a fall back to SCAN from
  CHECK (a SCAN record whose channel's previous record, since its last enabling cfg write
  or reset, was neither VERIFY nor LOCK). ``+bad_frames_max=n``: at most n frames
  delivered with sum_ok low.
* Lock falls (``+lock_falls=1``, for scenarios without cfg writes or resets in operation):
  every fall of lock[c] pairs with the model's LOCK-to-SCAN status record of channel c and
  must come at its boundary sample, up to ``lock_tolerance`` samples later; a fall without
  such a record, or such a record without a fall, fails. ``FIGURE lock_falls channel=
  matched=``.
* Relock: a rise of lock[c] after a fall outside reset and cfg writes prints ``FIGURE
  relock_time channel= rate= bit_periods= limit_bit_periods=``, counted from the fall (the
  boundary that ends the last missed sync word); with ``+relock_limit=1`` it must be within
  256 bit periods plus three frames, and a channel whose lock fell and never rose fails.
* Complemented frames: a frame delivered with sum_ok low that equals the complement of one
  of the channel's transmitted frames (read with the polarity before a cycle slip) is
  counted, ``FIGURE complemented_low channel= frames=`` and in all; such a frame marked
  good fails the truth rule. ``+complemented_min=n``: at least n of them.
* Recovery from a false LOCK (``+recovery=``, tb key ``recovery_check``, for scenarios
  without cfg writes after the first sample or resets in operation, which fail), against the
  transmitter's line positions and the specification's bound (Frame synchronization,
  Recovery), independent of the model: a rise of lock[c] within half a bit period of the
  end of a transmitted sync word is a LOCK on the true boundary, within half a bit period
  of the end of a sync-word copy a false LOCK, and anywhere else an error. The first LOCK
  on the true boundary must come within the bound: on a clean line (mode 0) 256 bit
  periods plus 10 frames after the enable (the acquisition budget plus 7 frames); after
  sync-word errors (mode 1) 7 frames after the start of the slot in which the first clean
  sync word passes (the end of the copy before it) if lock[c] is high as it passes (a
  false LOCK), else 9 frames (a candidate in CHECK or VERIFY). On a clean line a false
  LOCK at the copy of frame k was taken in SCAN at the copy of frame k - 2 (or at a copy
  whole in the lead, before frame 0), and the true word of frame k - 1 passed in CHECK,
  so the LOCK on the true boundary must also come within 9 frames of the end of that copy
  (a false LOCK with no such copy fails). From that LOCK on, each
  delivered frame must be the next transmitted frame, marked good; lock[c] may not fall;
  a false LOCK after it fails; and every transmitted frame that closed on the line at
  least a bit period before the end must have been delivered. ``+false_locks_expected=n``:
  exactly n false LOCKs in all channels. ``FIGURE false_lock channel= false_locks=
  true_lock_frame= recovery_bit_periods= recovery_frames= bound_bit_periods=
  bound_frames= from= candidate_frames= good_frames= closed_last=`` per channel (recovery
  from the enable or from the slot start; from the candidate's slot, -1 without one),
  ``FIGURE false_lock all links= false_locks= recovered=`` and, at
  each fall of a false LOCK, ``FIGURE false_lock_held channel= frames=``.

5. Tests
========

All are registered in ``tests/top/top.mk`` and run by ``make test``. One Verilator binary
(``build/top/obj/Vtb_top``, with ``--assert``, random initial state and every bound
checker) serves the CHANNELS = 8 scenarios, ``build/top/obj_16`` and ``build/top/obj_1``
the others (the same sources with ``-GCHANNELS``); one Icarus build serves the Icarus run.
The status sink is always ready in every scenario except ``top_one_channel``, so every
other scenario checks the status records one for one. Each
scenario's stimulus and expected frames are generated into ``build/top/<name>/``.

=====================  ======================================================================
test                   scenario and checks
=====================  ======================================================================
top_smoke              ``top_smoke.json``: 8 channels at 64 kbit/s, high Eb/N0, carrier
                       offsets 0 and +-150 Hz, one inverted channel, one other sync word,
                       N = 2, 4 and 8, steady multiplexer, 10 % sink stalls, 16 ms. Every
                       frame matches the model, truth, lock events and lock time.
top_smoke_icarus       ``top_smoke_icarus.json`` in Icarus, the same testbench without bound
                       checkers, concurrent SVA or random initial state: 8 channels at
                       64 kbit/s, high Eb/N0, offsets up to +-200 Hz, one inverted, one
                       other sync word, N = 1 and 2, a steady multiplexer of 8 slots (no
                       idle slot and no hazard stall), 7 ms, about 0.3 million cycles.
                       Every channel locks and its frames match the model.
top_acceptance         ``top_acceptance.json``, use cases 1 and 2: 8 channels, three each at
                       1 and 8 kbit/s and two at 64 kbit/s, carrier offsets up to +-200 Hz,
                       random timing phase and carrier phase, timing offsets and drift,
                       Eb/N0 12 dB, random interleaving (``rounds``) with idle gaps, 30 %
                       sink stalls, 640 ms, about 40 million cycles. Every frame after LOCK matches the model and no frame marked
                       good differs from what was sent; each channel reaches LOCK within
                       256 bit periods plus three frames after its enable, printed as
                       ``FIGURE lock_time`` per channel and rate. N = 2 at 1 kbit/s
                       (budget 544 bit periods, 544 ms) keeps the run short; 8 and 64 kbit/s
                       use N = 8, 16, 32 and 64.
top_reset              ``top_reset.json``: 8 channels at 64 kbit/s lock and deliver, rst is
                       pulsed 5 cycles at 13.37 ms (mid-frame), every channel is configured
                       again and must lock within the budget and deliver frames that match
                       the model; err_clear pulsed later; bursts of back-to-back samples of
                       one channel and idle gaps.
top_sync_in_payload    ``top_sync_in_payload.json``, corner case "sync word inside the
                       payload during SCAN": 8 channels at 64 kbit/s, N = 8, every payload
                       carries the sync word (first half) and its complement (second half)
                       at random bit offsets; each line starts with a frame, so the first
                       sync word passes while the loops settle and SCAN meets the planted
                       words first. At least 4 status records must show a fall back to SCAN
                       from CHECK; every frame after LOCK matches the model and none has
                       sum_ok low (the channel locked on the true boundary); status records
                       one for one (sink always ready). 40 ms, 3.2 million cycles. Lock time
                       is printed, not checked: a false candidate holds CHECK for one frame,
                       outside the acquisition budget.
top_full_rate          ``top_full_rate.json``, CHANNELS = 16 build: 16 channels at 5 MS/s on
                       a steady multiplexer of 16 slots (one sample in every cycle), four
                       at 1 kbit/s (N = 1), six at 8 kbit/s (N = 4, 8), six at 64 kbit/s
                       (N = 8 to 32), +-200 Hz, Eb/N0 12 dB, 10 % sink stalls. s_smp_ready
                       checked against the hazard rule in every cycle (target: never low),
                       frames and status records against the model, LOCK within the budget,
                       no gap inside a frame. 540 ms, longer than the 1 kbit/s budget of
                       496 bit periods (N = 1), so that a 1 kbit/s channel is judged against
                       its whole budget; the lines start their first frame 180 bits after
                       the enable. 43.2 million cycles.
top_one_channel        ``top_one_channel.json``, CHANNELS = 1 build: channel 0 at 64 kbit/s
                       in bursts of 1 to 6 back-to-back samples with idle gaps, samples for
                       channels 1 and 3 (dropped, err_input); s_smp_ready checked against the
                       hazard rule in every cycle; frames against the model; the status sink
                       stalls (30 % and 540,000 of every 600,000 cycles) so that records are
                       dropped, then is ready from cycle 1,850,000 on, and the dropped counts
                       must add up to the missing records exactly. 40 ms, 2.9 million
                       cycles.
top_max_length         ``top_max_length.json``, frames of MAXLEN words: 8 channels with
                       N = 256, five at 64 kbit/s and three at 32 kbit/s, offsets up to
                       +-200 Hz, one inverted, one other sync word, Eb/N0 12 dB, steady
                       multiplexer of 8 slots. Channels 0, 3 and 7 (lead 800 bits) and 4, 5
                       and 6 (32 kbit/s, lead 400 bits) start at the same point of their
                       frame cycle, so their frames close within about a bit of each other;
                       the sink stalls 30 % of the cycles plus 450,000 of every 1,100,000
                       (shorter than a frame time, and not a divisor of the 2.6 million
                       cycle frame time at 64 kbit/s), so 256-word frames of several
                       channels wait in the frame buffer together; no err_overrun allowed.
                       One bit flipped on the line in a frame after LOCK on channels 3
                       (data word 128), 5 (data word 255) and 7 (sum1): those frames must
                       come out with sum_ok low as the model says, and no other
                       (``bad_frames_max`` 3). Frames, truth, status records one for one,
                       no gap inside a frame, LOCK within 256 bit periods plus three frames
                       (12,736 bit periods). 670 ms, so that each 32 kbit/s channel
                       delivers three frames after LOCK; 600,000 drain cycles outlast a
                       long stall; 27.4 million cycles.
top_slip_and_misses    ``top_slip_and_misses.json``: cycle slips, sync-word errors,
                       flywheel frames and MISS_LIMIT after LOCK (5.1). 8 channels at 64
                       and 32 kbit/s, N = 8 and 16, Eb/N0 12 to 14 dB, steady multiplexer,
                       10 % sink stalls, 66 ms, 5.3 million cycles. Frames, truth, status
                       records one for one, lock rises and falls, relock time, LOCK time.
top_bit_slips          ``top_bit_slips.json``: timing slips after LOCK, a line bit lost or
                       sent twice in data, sync and checksum words, a slip undone one frame
                       later and a two-bit slip (5.3). 8 channels at 64 and 32 kbit/s,
                       N = 8, 12 and 16, Eb/N0 12 to 14 dB, steady multiplexer, 10 % sink
                       stalls, 92 ms, 7.4 million cycles. Frames, truth, status records one
                       for one, lock rises and falls, relock time, LOCK time.
top_cfg_full_rate      ``top_cfg_full_rate.json``, CHANNELS = 16 build, cfg writes in
                       operation at full rate (5.2): 16 channels on a steady multiplexer of
                       16 slots with a sample in every cycle, also through the writes and
                       err_clear pulses (beside the stream), 8 at 64 and 8 at 32 kbit/s,
                       N = 8, Eb/N0 12 dB, 10 % sink stalls; after LOCK a rate and length
                       change, a rewrite, a disable and a re-enable, a rejected frame length
                       and a rejected sync word (each followed by err_clear), four of the
                       writes taken in the cycle of the written channel's own slot.
                       s_smp_ready and s_cfg_ready against the issue stage's rules through
                       every write (target: s_smp_ready never low), frames, truth and
                       status records against the model, lock kept and frames consecutive
                       on the channels not written, relock within the budget, err_input as
                       the model says. 65 ms, 5.2 million cycles.
top_false_lock         ``top_false_lock.json``: the sync word copied at a fixed bit of every
                       payload, after sync-word errors (5.4). 5 channels at 64 kbit/s, N = 3,
                       the copy at bits 4, 7, 10, 13 and 15 of the payload, the true sync
                       words of frames 0 to 5 with 3 errors, Eb/N0 16 dB, +-200 Hz, steady
                       multiplexer of 7 slots, 10 % sink stalls, 40 ms, 1.4 million cycles.
                       Every channel locks on the copy; the recovery check (section 4) holds
                       it to LOCK on the true boundary within 7 frames of the first LOCK slot
                       that saw a clean sync word, then good frames to the end; frames,
                       truth, status records one for one, lock rises and falls, relock time,
                       s_smp_ready against the hazard rule.
top_false_lock_clean   ``top_false_lock_clean.json``: the same payload rule on a clean line
                       (5.4). 7 channels at 64 kbit/s, N = 3, the copy at bits 4 to 15 (the
                       complement on channel 2), random lead bits from the tail of a frame,
                       Eb/N0 16 dB, +-200 Hz, steady multiplexer of 7 slots with every slot
                       taken, 10 % sink stalls, 40 ms, 1.4 million cycles. Three links lock
                       on the copy in the model and must too; every link must lock on the
                       true boundary within 256 bit periods plus 10 frames of its enable and
                       deliver good frames to the end; first LOCK within the budget; checks
                       as top_false_lock.
top_timing_pullin_1k   ``top_timing_pullin_1k.json``, use case 2 at 1 kbit/s where the timing
                       loop pulls in longest (5.5): 7 channels at 1 kbit/s, N = 1 and 2, the
                       line timing 0.504 to 0.599 bit from the bit edge, carrier offsets -191
                       to +192 Hz, Eb/N0 12 dB, no timing offset or drift, steady multiplexer
                       of 7 slots with every slot taken, 10 % sink stalls, 700 ms, 24.5
                       million cycles. LOCK within 256 bit periods plus three frames on every
                       channel (``lock_limit``), frames, truth, status records one for one,
                       lock events at the model's samples.
top_timing_pullin_64k  ``top_timing_pullin_64k.json``, use case 2 at 64 kbit/s from a line
                       timing near half a bit, where the narrow timing row holds the strobe
                       near the early-late detector's null (5.5): 8 channels at 64 kbit/s
                       (the settings table's row), N = 1 to 4, the line timing 0.462 to
                       0.544 bit from the bit edge, carrier offsets -137 to +157 Hz,
                       amplitudes 279 to 532 LSB, Eb/N0 12 dB, no timing offset or drift,
                       133 to 261 random lead bits, steady multiplexer of 8 slots with every
                       slot taken, 10 % sink stalls, 12 ms, 0.5 million cycles. LOCK within
                       256 bit periods plus three frames on every channel (``lock_limit``),
                       frames, truth, status records one for one, lock events at the
                       model's samples.
=====================  ======================================================================

Seeds are named in the scenario files: the transmitter and multiplexer seed (``seed``),
the sink seeds (``tb.sink_seed``, ``tb.sts_sink_seed``) and the random initial state
(``init_seed``).

Measured by ``make test`` on a fresh clone of this tree (the test named in each row;
Verilator 5.052, one core per test, three tests at a time on a shared 8-core machine;
times are the simulator's CPU time from the test's log):

=====================  ======================================================================
test                   figures
=====================  ======================================================================
top_smoke              38 frames and 54 status records matched; LOCK after 317.7 to 520.3 bit
                       periods (budgets 544 to 832); 0 gap cycles, s_smp_ready never low;
                       1,300,036 cycles in 6.5 s
top_smoke_icarus       16 frames and 32 status records matched; LOCK after 225.2 to 260.5 bit
                       periods (budgets 496 and 544); 0 gap cycles; 285,036 cycles in 114 s
                       of test time (Icarus prints no CPU time)
top_acceptance         all 172 frames after LOCK matched the model and were marked good,
                       none differs from what was sent, none complemented; 188 status
                       records matched; LOCK at 1 kbit/s 333.8 to 350.8 bit periods (budget
                       544), 8 kbit/s 468.8 to 853.8 (budgets 832 and 1,216), 64 kbit/s
                       1,480.0 and 2,862.3 (budgets 1,984 and 3,520); 0 gap cycles;
                       39,699,182 cycles in 227 s
top_reset              two epochs: LOCK after 297.6 to 738.8 bit periods before the reset and
                       230.0 to 651.1 after it (budgets 544 to 1,024); 64 frames and 96
                       status records matched (41 and 55 records in the two epochs); 0 gap
                       cycles; 6,055,896 cycles in 26.5 s
top_full_rate          s_smp_ready low in 0 of 43,240,060 cycles with one sample offered in
                       every cycle (target 0), 0 hazard-rule mismatches in 43,240,002
                       cycles checked; 842 frames matched, 874 status records matched, 0 gap
                       cycles inside frames (target 0); LOCK at 1 kbit/s 237.5 to 276.4 bit
                       periods (budget 496; each of the four delivered 3 frames after LOCK,
                       a frame at N = 1 lasting 80 ms), 8 kbit/s 294.8 to 535.4 (budgets 640
                       and 832), 64 kbit/s 529.9 to 1,712.9 (budgets 832 to 1,984); 259 s,
                       above the 3 to 4 minutes aimed at for one scenario (the 540 ms of
                       line time cover the 1 kbit/s budget)
top_one_channel        s_smp_ready low in 732,001 cycles, 653,068 of them with a sample
                       waiting, all where the hazard rule fills the skid (0 mismatches in
                       2,855,615 cycles checked); 29 frames matched; 22 status records
                       received, 9 dropped by the status FIFO, dropped counts 9 (exact);
                       0 gap cycles; 11.0 s
top_sync_in_payload    10 falls back to SCAN from CHECK on false candidates (channels 0, 2
                       and 4: 4, 3 and 3), all 75 frames after LOCK matched and marked good,
                       101 status records matched, 0 gap cycles; 16.8 s
top_max_length         48 frames of 256 words matched (8, 8, 7, 8 and 8 at 64 kbit/s, 3 on
                       each 32 kbit/s channel), the 3 frames with a line error delivered
                       with sum_ok low as the model says, 45 marked good and equal to the
                       transmitted frames; 64 status records matched; 0 gap cycles, no
                       err_overrun; LOCK at 64 kbit/s 8,667.1 to 12,354.6 bit periods, at
                       32 kbit/s 8,751.3 to 8,751.7 (budget 12,736); 27,400,036 cycles in
                       129 s
top_slip_and_misses    114 frames matched, 22 of them with sum_ok low as the model says, 5
                       of those complemented (target at least 5: channels 0, 1 (2), 3 and
                       6), none marked good differs from what was sent; 134 status records
                       matched; lock fell at the model's boundary on channels 5 and 7 and
                       relocked after 575.9 and 576.0 bit periods (budget 832); LOCK after
                       418.2 to 713.4 bit periods (budgets 832 and 1,216); 0 gap cycles;
                       23.9 s
top_bit_slips          148 frames matched, 26 of them with sum_ok low as the model says (3
                       on each channel, 5 on channel 7), 7 of those whole on the line with
                       matching checksum words, so that only the next sync word marks them
                       bad (model_expect: 2, 2, 2 and 1 on channels 0, 2, 4 and 5), none
                       marked good differs from what was sent; 180 status records matched;
                       lock fell at the model's boundary on all 8 channels and relocked
                       after 574.9 and 575.0 bit periods (drops, N = 8; budget 832), 574.0
                       (the two-bit drop), 385.0 (repeats, N = 8), 959.0 (drop, N = 16;
                       budget 1,216) and 513.0 (repeat, N = 12; budget 1,024); LOCK after
                       449.8 to 745.7 bit periods; 0 gap cycles; 34.8 s
top_cfg_full_rate      s_smp_ready low in 0 of 5,240,002 cycles checked (target 0); 0
                       mismatches of s_smp_ready and of s_cfg_ready against the reference
                       through the 7 cfg writes in operation, 4 heads on in their write's
                       apply cycle (4 required); 194 frames matched, 234 status records
                       matched, 0 gap cycles; err_input raised by the 2 writes the model
                       rejects and at no other time; lock never fell on the 11 channels
                       not written, each of their frames the transmitted frame after the one
                       before (18 frames on each 64 kbit/s channel, 7 on each 32 kbit/s
                       one); relock after the writes: channel 5 (32 kbit/s, N = 4) 347.4
                       bit periods (budget 640), channel 9 443.2, channel 2 539.6, channel 6
                       475.2 (budget 832); first LOCK 475.0 to 475.9 bit periods (budget
                       832); 31.3 s
top_false_lock         5 false LOCKs on the copy (target 5), each held 7.00 frames (4 of them
                       suspect) and left at the model's boundary; LOCK on the true boundary
                       (frame 12 on every channel) 737 to 748 bit periods, 6.58 to 6.68
                       frames, after the start of the first LOCK slot that saw a clean sync
                       word (bound 7 frames, 784 bit periods; channel 0, X = 4: 748, channel
                       4, X = 15: 737, 7 frames less X + 32 bits); relock after each fall 289
                       to 300 bit periods (budget 592); then 9 or 10 good frames per channel,
                       each the next transmitted frame, up to the last that closed on the
                       line; 82 frames and 102 status records matched; s_smp_ready low in
                       0 cycles, 0 hazard-rule mismatches in 1,420,002 cycles; 0 gap cycles;
                       6.2 s
top_false_lock_clean   3 false LOCKs on the copy (channels 0, 2 and 5; target 3), each held
                       4.00 frames; LOCK on the true boundary after the enable: 1,004.9,
                       1,017.3 and 1,017.6 bit periods (8.97 to 9.09 frames) on those,
                       271.0 to 305.7 (2.42 to 2.73 frames) on the other four (bound 1,376
                       bit periods, 12.29 frames), and 8.59 to 8.68 frames after the start
                       of the candidate's slot on the three (bound 9, 9 frames less
                       X + 32 bits); first LOCK 256.9 to 305.7 bit periods
                       (budget 592); relock 290 to 300 bit periods; 13 and 20 good frames
                       per channel to the end; 131 frames and 151 status records matched;
                       s_smp_ready low in 0 cycles with every slot of the 7-slot multiplexer
                       taken, 0 hazard-rule mismatches; 0 gap cycles; 7.3 s
top_timing_pullin_1k   LOCK after 259.4, 260.4 and 385.3 bit periods on channels 0, 3 and 5
                       (budgets 544, 496 and 544) and after 247.3 to 390.4 on the other four
                       (budgets 496 and 544); 28 frames and 42 status records matched, 0 gap
                       cycles, s_smp_ready never low; 24,540,033 cycles in 115 s
top_timing_pullin_64k  LOCK after 439.5, 481.5, 415.5 and 420.5 bit periods on channels 7, 0,
                       5 and 6 (budgets 496, 544, 592 and 640) and after 390.5 to 524.5 on
                       the other four (budgets 544 to 640); 20 frames and 36 status records
                       matched, 0 gap cycles, s_smp_ready never low; 500,036 cycles in
                       2.7 s
=====================  ======================================================================

5.1 Cycle slips, sync-word errors and MISS_LIMIT
------------------------------------------------

``top_slip_and_misses`` takes the specification's frame close (Frame synchronization: a
frame is marked good only if its Fletcher-32 matched and the next sync word matched in the
polarity it was read with) and the LOCK rules to the top level. Every event comes after
LOCK. A 180 degree carrier phase step at the start of a line bit (``phase_flips``) looks
to the receiver exactly like a Costas cycle slip: the loops see nothing and every bit from
there on arrives complemented, so a frame read with the old polarity is complemented whole,
checksums included, which Fletcher-32 modulo 65535 cannot see. Bits of a frame are counted
from 0, the first bit of its sync word.

=======  ==============================  =====================================================
channel  line event                      what the specification makes of it
=======  ==============================  =====================================================
0        slip at sync bit 12; later at   20 bit errors, a miss (miss_count 1): the frame
         sync bit 1                      before closes low; the flywheel frame comes out
                                         complemented and closes low at the next sync word,
                                         an inverted hit that flips the polarity. Bit 1: an
                                         inverted hit with 1 error, the intact frame before
                                         it closes low. Later frames good.
1        slips at sync bits 30 and 31    a hit with 2 (1) errors: the frame before is good,
                                         the frame after comes out complemented and closes
                                         low at the next, inverted, sync word
2        slip in data word 3; later in   that frame low (the next sync word is an inverted
         the sum1 word                   hit), the next one good
3        slip at sync bit 29; later at   3 errors, a miss with sync_errors 3; 30 errors, an
         bit 2 (the line is inverted)    inverted hit with sync_errors 2: both sides of
                                         SYNC_ERRS = 2, as channel 0
4        sync word with 2 errors; one    a hit (sync_errors 2, the frame before good); a miss
         with 3; then 4 and 3 in a row   (sync_errors 3, miss_count 1): the frame before
         (N = 16)                        closes low, the flywheel frame is delivered good;
                                         misses with miss_count 1 and 2, then a hit, the
                                         channel stays in LOCK
5        3 sync words in a row with 3,   miss_count 1, 2, then SCAN at MISS_LIMIT = 3: the
         8 and 16 errors                 three frames close low, lock falls, CHECK, VERIFY
                                         and LOCK follow on the next three sync words
6        32 kbit/s: slip at sync bit     as channels 0 and 2
         20; later in data word 4
7        32 kbit/s: 3 sync words in a    as channel 5; 29 and 28 errors are misses, not
         row with 29, 3 and 28 errors    inverted hits (those take 30 or more)
=======  ==============================  =====================================================

Six channels at 64 kbit/s and two at 32 kbit/s, N = 8 (16 on channel 4), Eb/N0 12 to
14 dB, +-200 Hz on channels 0, 1 and 6 and 120 and -90 Hz on 5 and 7, steady
multiplexer, 10 % sink stalls, status sink always ready, 66 ms of line time. Checks:

* ``model_expect``, on the receiver model before the simulation: each run of status
  records above (sync_errors, miss_count, state, polarity flips), the number of frames
  with sum_ok low per channel (22 in all) and how many are complemented (5), and good
  frames after each event.
* the testbench: every frame after LOCK and every status record equal the model's; no
  frame marked good differs from a transmitted frame; at least 5 frames come out
  complemented with sum_ok low; lock rises at the model's samples and falls at the
  model's LOCK-to-SCAN boundary (``+lock_falls=1``); each relock within 256 bit periods
  plus three frames of the fall (``+relock_limit=1``; the specification's rules give
  exactly three frames, 576 bit periods, for N = 8); the first LOCK within the budget.

Planted faults, each applied to a copy of the RTL and run against this scenario (these
are deliberate test bugs, not part of the product): a frame close that ignores the next
sync word (``frame_confirmed`` tied high) fails on 19 frames whose sum_ok differs from
the model's, 5 of them complemented frames marked good (truth rule), and on the
complemented count; an inverted hit in LOCK that does not flip the polarity fails on
status records and frames of every slip channel; a lock output that does not fall fails
the lock-fall check and the model's second LOCK event on channels 5 and 7; a MISS_LIMIT
compare one miss late stops on the frame-sync checker's assertion.

5.2 cfg writes at full rate
---------------------------

The specification's Issue stage (rule 1) lets the head go on in the cycle its channel's
held write applies, with the written enable and the restart flag, so that a write never
holds up the sample stream beyond that cycle and s_smp_ready drops only where a channel
repeats within the pipeline depth. ``top_cfg_full_rate`` takes that to the top level. The
case needs the written channel's sample to reach the skid head in the apply cycle: the
write is taken in the cycle of the channel's own slot (its sample is taken with it and is
ordered after it), the channel's previous sample left P9 six slots before, and the sample
of the slot before has left the skid, so the write applies at once. A cfg record that
stops the stream for the handshake, as elsewhere, would move every later slot by about
three cycles and never reach this case, so the writes and the err_clear pulses go beside
the stream (section 2).

=======  =====  ===========================================  ================================
time     chan.  write                                        slot of the handshake
=======  =====  ===========================================  ================================
28.4 ms  5      64 to 32 kbit/s, N = 8 to 4 (the line        own: head in the apply cycle
                switches at the write, ``segments``)
31 ms    9      the same settings again (a restart)          own: head in the apply cycle
33 ms    2      disable                                      five slots after its own: the
                                                             write waits for the channel's
                                                             sample to leave P9
35 ms    2      enable                                       own: the disabled channel's
                                                             sample is taken because a write
                                                             is being taken, and goes on
                                                             enabled in the apply cycle
37 ms    6      frame length 0: rejected, err_input          own: the head is removed in the
                                                             apply cycle (applies as disable)
40 ms    14     sync word 0000FFFF (d_1 = 1): rejected,      two slots after its own: waits
                err_input, channel left disabled             for the sample in the pipeline
42 ms    6      enable with its settings                     three slots before its own
=======  =====  ===========================================  ================================

err_clear pulses at 38 and 41 ms. Checks: the monitor's ready check through cfg writes
(section 2; ``+cfg_head_apply_min=4`` for the four own-slot writes), the scoreboard's
frames, truth, status records, lock events, lock time after each accepted write
(``lock_limit``), ``lock_kept`` and the err_input check against the model's verdicts.

A planted fault, applied to a copy of the RTL (a deliberate test bug, not part of the
product): the head behind its write waits in the apply cycle as well (``head_waits_cfg``
without the apply term), the behaviour the rule replaced. The bound checker
``usher_issue_order_checker`` (``a_iss_ready_low_only_full``) stops the run at the first
own-slot write; with Verilator's error limit raised so that the run goes on, the monitor
finds s_smp_ready low for one cycle at each of the four own-slot writes (4 mismatches,
FAIL), and nothing else.

Not covered by this scenario: a write taken while samples wait in the skid behind a
hazard (a steady multiplexer of 16 slots never makes one; ``usecase_rate_change`` takes a
write with three samples of the channel back to back in the skid, without the ready check),
two writes back to back so that s_cfg_ready holds the second one off, and a cfg write to a
channel at or above CHANNELS. The err_input check needs a scenario without samples of bad
channels.

5.3 Timing slips
----------------

``top_bit_slips`` takes the sync-word check (specification, Configuration: no window 1 to
8 bits off matches an accepted word in either polarity) and the frame close to the top
level for slips of the bit timing. After LOCK the transmitter's ``bit_slips`` loses a line
bit or sends it twice; the symbol rate stays, so the loops see nothing, and every later
bit arrives one bit period early (drop) or late (repeat). The next sync word is then one
bit off, a miss, the flywheel frames are read one bit off, and at MISS_LIMIT the channel
returns to SCAN. After a drop the sync word of the fall has just passed, so LOCK comes
3 L - 1 bits after the fall (L = 16 (N + 4)); after a repeat that sync word ends one bit
after the fall and LOCK comes 2 L + 1 bits after it: both within 256 bit periods plus
three frames. Bits of a frame are counted from 0, the first bit of its sync word, in the
formatted frame.

=======  ==============================  =====================================================
channel  line event                      what the specification makes of it
=======  ==============================  =====================================================
0        drop in data word 3 (bit 87)    misses with 12 errors, miss_count 1 and 2, then
                                         SCAN: the frame of the slip and both flywheel
                                         frames close low; relock after 575 bit periods
1        repeat in data word 5 (bit      the same with 11 errors; relock after 385
         121)
2        N = 16: drop of sync bit 12     a window with 5 errors, a miss: the intact frame
                                         before closes low; then misses with 12 errors;
                                         relock after 959
3        N = 12, inverted line: repeat   the window is the whole sync word, a hit with 0
         of sync bit 31                  errors: the frame before stays good, the late frame
                                         is caught at its own close; relock after 513
4        drop in the sum2 word (bit      as channel 0: the data are intact, the sum2 word is
         165)                            read one bit off
5        32 kbit/s: repeat of the        the frame is read whole with matching checksum
         frame's last bit (sum1 bit 0)   words; only the next sync word, one bit late (11
                                         errors), marks it bad; relock after 385
6        32 kbit/s: drop of sync bit 30  a hit with 2 errors (SYNC_ERRS): the frame before
                                         stays good; then as channel 0
7        drop in data word 2 (bit 68),   the line is aligned again after one frame: one
         repeat in data word 6 of the    miss (miss_count 1), then a hit, the channel stays
         next frame (bit 131); later     in LOCK, both frames touched close low (the second
         two bits in a row dropped       by its Fletcher-32). The two-bit slip: misses with
         (bits 48 and 49)                14 errors, SCAN, relock after 3 L - 2 = 574
=======  ==============================  =====================================================

Six channels at 64 kbit/s and two at 32 kbit/s, N = 8 (16 on channel 2, 12 on channel 3),
Eb/N0 12 to 14 dB, +-200 Hz on channels 0, 1 and 6 and 120 and -90 Hz on 4 and 7, steady
multiplexer, 10 % sink stalls, status sink always ready, 92 ms of line time. Channels 0,
2, 4 and 7 carry 12-bit readings (``payload_bits``): with the top bit of every data word
0, a frame read one bit early has words 2 w plus the bit shifted in, and its checksum words
as read match whenever the top bits of both checksum words are 0 (the specification's
"often a shifted one"), so that the frame close, not Fletcher-32, must mark it bad.
Checks:

* ``model_expect``, on the receiver model before the simulation: each run of status
  records above with the sum_ok of the frame closing at each boundary, the frames with
  sum_ok low per channel (26 in all, none complemented), those of them that stand whole on
  the line with matching checksum words (7), and good frames after each relock.
* the testbench: every frame after LOCK and every status record equal the model's; no
  frame marked good differs from a transmitted frame; at most 26 frames with sum_ok low
  (``bad_frames_max``); lock falls at the model's LOCK-to-SCAN boundary
  (``+lock_falls=1``) and relocks within 256 bit periods plus three frames of the fall
  (``+relock_limit=1``) on every channel; the first LOCK within the budget.

A planted fault, applied to a copy of the RTL (a deliberate test bug, not part of the
product): a frame close that ignores the next sync word (``sum_ok = frame_close and
check_match``). The bound checker ``usher_frame_sync_checker``
(``a_fs_good_close_confirmed``) stops the run at the first such close; with Verilator's
error limit raised so that the run goes on, the scoreboard finds the 7 frames above marked
good against the model, 5 of them (read one bit early on channels 0, 2 and 4) differing
from every transmitted frame, and the run fails.

5.4 False alignment
-------------------

``top_false_lock`` and ``top_false_lock_clean`` take the specification's false-alignment
rule (Frame synchronization, False alignment and Recovery) to the top level: user data
that hold a 32-bit field equal to the sync word at the same bit of every frame
(``sync_copy_at``). N = 3 gives 48 payload bits, the copy in 32 of them and 16 random
bits around it, so that frames differ; at 64 kbit/s a frame is 112 bit periods. In LOCK
on the copy every frame fails Fletcher-32 and the true sync word passes off the boundary,
so the channel returns to SCAN after FALSE_LOCK_FRAMES = 4 suspect frames and takes the
true word next; CHECK and VERIFY follow, so LOCK on the true boundary comes 7 frames less
the copy's distance from the true boundary (X + 32 bits) after the start of the first
LOCK slot that saw the clean word.

=====================  =============================================  ======================
scenario               line                                           what must happen
=====================  =============================================  ======================
top_false_lock         the true sync words of frames 0 to 5 with 3    every channel locks on
                       errors (bits 21, 11 and 1 of the word, above   the copy (5 false
                       SYNC_ERRS = 2), clean from frame 6 on; a       LOCKs); each is in
                       random lead of random bits; channels 0 to 4    LOCK as the clean word
                       with the copy at X = 4, 7, 10, 13 and 15       of frame 6 passes, so
                                                                      the bound is 7 frames
                                                                      from the start of that
                                                                      slot
top_false_lock_clean   no line error; the lead is the tail of a       a link locks on the
                       frame (``lead_frame``) of random length, so    copy where its lead
                       where it holds the copy and the loops settle   holds the copy (3 of 7
                       in time, SCAN meets the copy first; X = 4, 6,  with the scenario's
                       8, 10, 12, 14 and 15, the complement on        seed), the others on
                       channel 2 (an inverted match, polarity         the true boundary; the
                       flipped in the false LOCK)                     bound is 256 bit
                                                                      periods plus 10 frames
                                                                      from the enable, and
                                                                      after a false LOCK 9
                                                                      frames from the
                                                                      candidate's slot (the
                                                                      true word passes in
                                                                      CHECK)
=====================  =============================================  ======================

Checks: ``model_expect`` on the receiver model (false LOCKs per channel, recovery within
the bound), and in the testbench the recovery check of section 4 with
``false_locks_expected`` (5 and 3), frames and status records against the model one for
one, frames marked good against the truth, lock rises and falls at the model's samples
(``+lock_falls=1``), relock within 256 bit periods plus three frames of each fall
(``+relock_limit=1``), the first LOCK within the budget on the clean line
(``lock_limit``), and s_smp_ready against the hazard rule (``+hazard_check=1``: a
channel's samples one every 7 clocks, the least spacing that needs no stall). With a
random lead of random bits, as the other scenarios have, no link of eight seeds of the
clean-line scenario (56 links) locked on the copy in the model: the loops settle before
the first true sync word, which then comes first. With the tail of a frame as the lead,
17 of the 56 locked on it (none to three a seed), every one of the 112 links on the true
boundary within its bound (those that locked on the copy 8.9 to 9.3 frames after the
enable, bound 12.3), and the scenario's seed is one of those with three.

A one-off run, not part of ``make test``, against the RTL of release 1.0, which holds a
false LOCK for good (with the stimulus, testbench and scenario files of this tree and
the receiver model of release 1.0, which keeps the false LOCK too): both scenarios fail
on the recovery check alone. Every frame and status record matched that model (97 and
140 frames), and each channel that locked on the copy "never locked on the true
boundary" (5 of 5 and 3 of 7 channels, FAIL). With this tree's model the
expected-frames step already fails on ``recovered``.

5.5 Timing pull-in at 1 and 64 kbit/s
-------------------------------------

``top_timing_pullin_1k`` and ``top_timing_pullin_64k`` take the LOCK budget of use case 2
to the top level at the timing phase where the timing loop pulls in longest, at 1 kbit/s
(specification, Bit synchronizer: the step at mid retards as well as advances the bit
NCO) and at 64 kbit/s, where the narrowest proportional timing gain holds the strobe
near the detector's null (specification, Timing lock detector and gear). At 1 kbit/s a
line whose bit edge lies 0.5 to 0.6 bit from the receiver's initial boundary (``timing_phase``) starts
the early-late gate near the unstable zero of its error curve, and the loop has to move
the boundary by about half a bit. The model loop check ``model_loop_lock_1k`` (doc/verification_loops.rst) measures
the same budget on 800 such links in the receiver model; this scenario runs seven of them
through the RTL.

=======  ==  ============  ===========  =====  =======================================
channel  N   timing phase  offset (Hz)  lead   drawn as
                           bits
=======  ==  ============  ===========  =====  =======================================
0        2   0.510         +144         36     late with a one-sided step (below)
1        1   0.504         +183         154    a drawn link of the region
2        1   0.599         -191         56     a drawn link of the region
3        1   0.541         +174         69     as channel 0
4        2   0.507         +192         66     a drawn link of the region
5        2   0.555         -24          162    as channel 0
6        1   0.596         -186         199    a drawn link of the region
=======  ==  ============  ===========  =====  =======================================

The channels were chosen with the receiver model from 1,750 links drawn with the
scenario's seed (N 1 or 2, timing phase 0.5 .. 0.6 bit, +-200 Hz, 0 .. 300 lead bits).
Channels 0, 3 and 5 are links that lock after the budget (by 99 to 165 bit periods) when
the step at mid cannot retard the NCO (a phase clamp at the half turn), so the scenario
catches a timing loop that pulls in from this region only through its rate integrator;
the other four lock in time either way. The 700 ms of line cover such a late LOCK, so
that it is measured and flagged rather than missing, and leave frames to deliver after
every LOCK in time. Checks: the scoreboard's lock time against 256 bit periods plus three frames of the
enable (``lock_limit``), lock events, frames and status records against the model, frames
marked good against the truth.

At 64 kbit/s the row's bit_kp = 4 gives the timing loop K1 = 0.024, half that of the
other rows, and a line whose bit edge lies about half a bit from the receiver's initial
boundary starts the strobe at the detector's null, where only noise and the small gain
there move it away. Every channel starts with the timing unlocked, in the wide gear
(bit_kp - TL_GEAR_SHIFT), and the timing lock detector narrows the gear to bit_kp once
the bits stop splitting, with the strobe near the bit edge. The model loop check ``model_loop_lock_64k`` (doc/verification_loops.rst) measures
the budget on 4,000 framed links with the timing phase 0.45 to 0.55 bit; this scenario
runs eight of them through the RTL.

=======  ==  ============  ===========  =====  =========  ==================================
channel  N   timing phase  offset (Hz)  lead   amplitude  drawn as
                                        bits   (LSB)
=======  ==  ============  ===========  =====  =========  ==================================
0        2   0.520         -62          258    418        late without the wide gear (below)
1        2   0.462         -99          192    283        the first drawn link of its slot
2        3   0.541         -78          135    310        the first drawn link of its slot
3        2   0.473         -79          261    279        the first drawn link of its slot
4        4   0.519         -13          237    467        the first drawn link of its slot
5        3   0.521         +157         160    279        as channel 0
6        4   0.544         -137         133    532        as channel 0
7        1   0.505         -103         248    398        as channel 0
=======  ==  ============  ===========  =====  =========  ==================================

The links were drawn with the scenario's seed (N 1 to 4, timing phase 0.45 .. 0.55 bit,
+-200 Hz, 150 to 600 LSB, 0 .. 300 lead bits), each as the channel of its slot. Channels
7, 0, 5 and 6 (N = 1 to 4) are four of 16 links among 4,000 drawn whose strobe stays near
the null so long that LOCK comes after the budget when the proportional step keeps the
row's bit_kp throughout: their strobe comes within 1/8 bit of the bit edge only after 351
to 464 bit periods. The 12 ms of line (768 bit periods, the largest budget plus one frame
at N = 4) cover such a late LOCK, so that it is measured and flagged rather than missing.
A one-off run, not part of ``make test``, of this scenario against the RTL without the
timing lock detector (the proportional shift bit_kp at every mid) fails, with LOCK after
519.6, 577.4, 639.5 and 676.5 bit periods on channels 7, 0, 5 and 6 (budgets 496, 544,
592 and 640). Checks as ``top_timing_pullin_1k``.

A weakness of the frame synchronizer shows in the drawn links, not in the scenario: a
false sync candidate in the random lead bits costs a frame in CHECK and can put LOCK
after the budget with the loops settled. In the receiver model 2 of the 4,000 drawn links
locked so (648.5 of 592 and 696.5 of 640 bit periods), both with one lead pattern: the
last 25 lead bits match the first 25 of the sync word with one error and run into the
true word. Its rate on random leads is estimated, not measured: about 1e-4 for any false
candidate in a 300-bit lead.

6. Simulators
=============

Verilator runs every top-level test with ``--assert``, ``--x-initial unique
--x-assign unique`` and ``+verilator+rand+reset+2`` with the scenario's named seed, and
with every file of ``tests/checkers/`` compiled in (bound SVA checkers of the units). A
checker that does not compile breaks the build and so fails every top-level test; none is
left out.

Icarus runs ``top_smoke_icarus`` only, and without:

* the bound checkers and concurrent SVA: Icarus has no ``bind`` and no concurrent
  assertions. The testbench's own checks (monitor, scoreboard, watchdog) all run.
* random initial state: Icarus starts every variable at x; the monitor's "no unknown
  control output after reset" check covers the reset instead.
* the smoke, acceptance, reset, sync-in-payload, full-rate, one-channel, max-length,
  slip-and-misses, bit-slips, cfg-full-rate, both false-lock and both timing pull-in
  scenarios: Icarus simulates this design far more slowly than Verilator, and those runs
  are 1.3, 40, 6, 3.2, 43.2, 2.9, 27.4, 5.3, 7.4, 5.2, 1.4, 1.4, 24.5 and 0.5 million
  cycles; its own smoke scenario is about 0.3 million.

7. Not covered here
===================

* Full-scale input at 1 kbit/s is not in these scenarios (the loop tests have it).
* Reconfiguration in operation, bad input, overrun and BER figures are other top-level
  tests (their own plan); the scoreboard rules above serve them.
