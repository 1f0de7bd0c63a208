=========================================
usher-demod: use-case acceptance tests
=========================================

Four top-level tests check the use cases that need a long or specially shaped run:
BER near theory (use case 3), reconfiguration in operation (use case 5, twice: new
sync word and loop shifts, and another bit rate and frame length) and bad input
(use case 6). Each runs the top-level testbench ``tb_top`` (BFMs, scoreboard
against the receiver model and the transmitted truth, protocol monitor, bound
checkers) in Verilator with assertions on and random initial state, plus a use-case
monitor that logs lock, flag, cfg, frame and sink-stall events. In all four the status
sink is always ready, so tb_top also checks every m_sts record one for one against the
model, and m_frm for gaps inside frames (top-level test plan, sections 2 and 4). A
Python script then checks those events against the use case and prints ``PASS`` or
``FAIL``.

=====================  ==============================  =======================================
make test name         scenario (tests/cases/)         what it proves
=====================  ==============================  =======================================
ber_64k                usecase_ber_64k.json            payload BER within 1 dB of theory
usecase_reconfig       usecase_reconfig.json           a cfg write restarts only its channel
usecase_rate_change    usecase_rate_change.json        a channel relocks at another rate and N
usecase_bad_input      usecase_bad_input.json          bad samples, bad cfg, overrun handled
=====================  ==============================  =======================================

Files: ``tests/usecase/usecase.mk`` (build and registration),
``tests/usecase/usecase_run.py`` (stimulus, model, simulation, checks),
``tests/usecase/usecase_monitor.sv`` (the event monitor, a second top-level module
beside ``tb_top`` that observes it by hierarchical reference; ``tb_top`` is not
changed). Stimulus and expected frames are generated into ``build/usecase/`` at
test time by ``tests/model/usher_stim.py``. All seeds (transmitter and channel,
multiplexer, sink, random initial state) are named in the scenario files.

Why Verilator only: the BER points are 32.4 million cycles each, the rate change
31.5 million, the reconfiguration 5.3 million and the bad input 2.8 million; Icarus
simulates the same testbench far too slowly for the CI budget. The bound checkers need Verilator anyway.

Flow of one test
================

::

   scenario .json --usher_stim.py stim--> stim.bin / stim.txt, stim.npz, truth.txt, plusargs.txt
                  [bad input only: usecase_run.py edits stim.txt, see below]
   stim.npz ------usher_stim.py expect--> expected.txt (receiver model)
   Vtb_top + plusargs + random-init seed --> sim.log (scoreboard, monitor events)
   sim.log -------usecase_run.py checks--> CHECK lines, FIGURE lines, PASS / FAIL

Every check prints one ``CHECK ok`` or ``CHECK FAIL`` line. A missing log, a
missing figure, an unparsed record, a testbench failure, a time-out or a crash
fails the test.

ber_64k: BER near theory (use case 3)
=====================================

Eight channels at 64 kbit/s (Ns = 78.125 samples per bit), frames of 32 data
words, carrier offsets up to +-200 Hz, two channels inverted, timing offsets of
-30 to +40 ppm, random timing and carrier phase, noise of 500 LSB r.m.s. with the
carrier amplitude set from Eb/N0 = A^2 Ns / (4 sigma^2). Steady multiplexer (16
cycles per sample of each channel), sink with 10 % random stalls. 405 ms of line
signal per channel: 42 frames of 512 payload bits (21,504 bits) per channel from
LOCK on, when LOCK holds.

Points: 6, 7 and 8 dB. At 8 dB theory gives about 33 errors in the 172,000
payload bits, so even there the two-sigma spread of the implied Eb/N0 stays well
inside the 1 dB limit: 7.53 to 7.93 dB for the 51 errors counted at 8 dB
(``implied_2sigma_db``, make test, ber_64k). 4 dB was tried first and dropped as a point:
there the receiver model (and the design, which matches it) loses LOCK and
regains it several times per channel (32 lock entries for 8 channels in 420 ms),
about ten frames per channel are delivered misaligned by a bit slip, and the error
count no longer measures the demodulator alone. At 6 dB, as at 7 and 8 dB, every
channel locks once (one lock rise per channel) and counts 20,992 to 21,504 payload
bits, at least the 20,000 required (``make test``, ber_64k).

Each point is its own simulation (make runs them in parallel, one core each; 147 to
164 s of simulator CPU time each in ``make test``); the ``ber_64k`` check reads the
three logs.

=================================  =========================================================
check                              pass when
=================================  =========================================================
tb_top PASS                        every delivered frame equals the model's, in order; no
                                   frame with sum_ok high differs from every transmitted
                                   frame (truth check); lock events as the model's
bits per channel                   at least 20,000 payload bits counted, per channel
alignment                          every delivered frame aligns to a transmitted frame
BER against theory                 implied Eb/N0 (the Eb/N0 at which Q(sqrt(2 Eb/N0)),
                                   SciPy, equals the measured BER) within 1 dB of the set
                                   point, in both directions
=================================  =========================================================

The measured BER counts the payload words of every delivered frame (frames with a
bad checksum are delivered with sum_ok low and count too) against the transmitted
frame they align to (the scoreboard's BER count). Figure, one line per point::

   FIGURE ber ebn0_db=.. bits=.. errors=.. ber=.. theory=.. implied_ebn0_db=.. delta_db=..

Lock time is not checked here (the lock use case has its own test): the points are
below the Eb/N0 of that test.

usecase_reconfig: reconfiguration in operation (use case 5)
===========================================================

Eight channels at 64 kbit/s, frames of 2 to 16 words, Eb/N0 14 dB, random
interleaving with idle gaps, sink with 30 % random stalls, 52 ms.

=========  =========================================================================
time       event
=========  =========================================================================
0 ms       all eight channels enabled; all reach LOCK before 24 ms
24 ms      channel 3: cfg write with a new sync word 1ACEFC1D (one bit from the
           line's 1ACFFC1D, so the line still matches within SYNC_ERRS) and the
           loop shifts of the 32 kbit/s row (4, 4, 3, 6)
26 ms      channel 5: cfg write with enable = 0
30 ms      channel 5: cfg write with enable = 1, its original settings
=========  =========================================================================

=================================  =========================================================
check                              pass when
=================================  =========================================================
tb_top PASS                        all frames equal the model's, in order, none missing;
                                   every lock rise as the model's; lock times within
                                   256 bit periods plus three frames (also after the cfg)
other channels (0, 1, 2, 4, 6, 7)  in LOCK before 24 ms; exactly one lock edge in the run
                                   (lock never drops); no frame dropped; every frame
                                   transmitted wholly after LOCK was delivered (counted
                                   against the transmitted truth, not the model)
channel 3                          lock drops within 64 cycles of the cfg handshake; one
                                   new LOCK later; no frame between the cfg (plus 2,000
                                   cycles for frames already committed) and the new LOCK;
                                   frames after it
channel 5                          the same for the disable (lock drops) and the enable
                                   (new LOCK after the enable, frames after it)
frame length                       every delivered frame has its channel's N words
=================================  =========================================================

The scenario sets the scoreboard's lock tolerance to 3 samples (default 2): with
random interleaving up to three samples of a channel can be accepted on s_smp
between the boundary sample and the lock output, which is the pipeline latency,
not a timing difference.

Measured by ``make test`` (usecase_reconfig): first LOCK after 226.3 to 866.5 bit
periods (budgets 544 to 1,216), every channel in LOCK before the first write; channel 3's
lock fell 12 cycles after its write and rose again 362.2 bit periods after it (budget
640), with no frame between and 11 frames after; channel 5's lock fell 6 cycles after the
disable and rose 324.7 bit periods after the enable (budget 640), with 8 frames after;
channels 0, 1, 2, 4, 6 and 7 kept LOCK (one lock edge each) with 23, 14, 7, 14, 10 and 32
frames, none dropped, every frame sent wholly after LOCK delivered; 138 frames matched the
model in 5,330,550 cycles; 24.8 s of simulator CPU time.

A cfg write that changes the bit rate or the frame length of a running channel is
``usecase_rate_change`` (below). A complemented sync word was tried as the
new setting and dropped: the channel relocks with the opposite polarity and
delivers every frame inverted; Fletcher-32 modulo 65535 still matches a frame whose
every word, checksums included, is complemented, and every next sync word matches
the configured one in that polarity, so the frame close confirms them and those
frames carry sum_ok high. That is what the specification asks for (the line matches
the configured word inverted), so it is not a test of the use case; the property
itself is listed as a weakness below.

usecase_rate_change: another bit rate and frame length (use case 5)
====================================================================

Four channels on a steady multiplexer of seven slots (each channel every seven
cycles: no hazard stall from the multiplexer itself), Eb/N0 14 dB, sink with 20 %
random stalls, status sink always ready, 900 ms. Channels 1 to 3 run unchanged
(64 kbit/s N = 8, 8 kbit/s N = 4 inverted, 64 kbit/s N = 16). Channel 0 changes its
line and its settings twice; the transmitter switches the line at the sample of each
write (scenario key ``segments``, test plan section 3), and the write's place is
taken from the receiver model's frame timing:

=====  ==================================================  ================================
step   channel 0                                           where the cfg write lands
=====  ==================================================  ================================
0      8 kbit/s, N = 64, sync 1ACFFC1D, +150 Hz; the       (enable at 0)
       line's first frame starts 150 bits after enable
1      64 kbit/s, N = 32, -120 Hz                          2 samples after the model's first
                                                           frame in LOCK is complete: while
                                                           that frame is read out on m_frm
2      1 kbit/s, N = 1, sync FE6B2840, +100 Hz             40 samples after the second frame
                                                           at 64 kbit/s, behind a burst of
                                                           three back-to-back samples of
                                                           channel 0 (two wait in the skid)
=====  ==================================================  ================================

The lengths chosen keep the run at about 31.5 million cycles: N = 64 at 8 kbit/s is
1,088 bits a frame, and step 0 alone takes about 430 ms to lock and deliver a frame
(the first frame is placed 150 bits in so that the first sync word comes right after
the loops settle); 1 kbit/s uses N = 1, whose budget of 256 + 3 x 80 = 496 bit
periods fits the run, where N = 256 would need more than 12 s of line time (4,160
bits a frame).

=================================  =========================================================
check                              pass when
=================================  =========================================================
tb_top PASS                        every frame and status record equals the model's, in
                                   order, none missing; every lock rise as the model's;
                                   after each enabling write, LOCK within 256 bit periods
                                   plus three frames of that write's settings
write 1                            taken while a frame of channel 0 is being read out on
                                   m_frm (use-case monitor, ``readout=1``)
write 2                            taken while a later sample of channel 0 waits in the
                                   skid: at least two of its samples accepted in the seven
                                   cycles up to the handshake (``recent``), which the
                                   hazard rule cannot both have let into P1
channel 0 lock                     lock edges rise, fall, rise, fall, rise; each fall within
                                   64 cycles of its write; three lock times measured
channel 0 frames                   delivered frames of N = 64, then 32, then 1, in that
                                   order, each setting with frames
channels 1, 2, 3                   in LOCK before the first write, one lock edge in the
                                   run, no frame dropped, every frame transmitted wholly
                                   after LOCK delivered (counted against the truth)
=================================  =========================================================

Measured by ``make test`` (usecase_rate_change): write 1 taken with channel 0's 64-word
frame on m_frm (``readout=1``), write 2 with three of its samples accepted in the seven
cycles before it (``recent=3``); lock fell 4 and 22 cycles after the writes; LOCK after
2,357.1 bit periods at 8 kbit/s N = 64 (budget 3,520), 1,333.9 at 64 kbit/s N = 32
(budget 1,984) and 341.7 at 1 kbit/s N = 1 (budget 496); 531 frames matched the model in
31,540,051 cycles, channels 1 to 3 kept LOCK with 297, 53 and 177 frames and none lost;
161 s of simulator CPU time.

usecase_bad_input: bad input (use case 6)
=========================================

Channels 0 to 3, 6 and 7 at 64 kbit/s (N = 2 to 4), Eb/N0 14 dB, enabled at 2.5
ms. Steady multiplexer, so that 1 ms is 80,000 cycles. Channels 9, 12 and 15
carry samples in the stimulus; a stimulus edit (below) keeps them only from 7 to
8 ms. Every flag window ends with a one-cycle err_clear.

============  ===============================================================  ==========
time          event                                                            err_input
============  ===============================================================  ==========
0 .. 6 ms     sink stall (first period of the sink's periodic stall; nothing   -
              can be delivered yet)
1 ms          channel 4: enable = 1, frame_len = 0                             set
2 ms          err_clear                                                        cleared
3 ms          channel 5: enable = 1, frame_len = 257 (MAXLEN + 1)              set
4 ms          err_clear                                                        cleared
5 ms          cfg write for channel 12 (at or above CHANNELS)                  set
6 ms          err_clear                                                        cleared
7 .. 8 ms     samples of channels 9, 12, 15                                    set
9 ms          err_clear                                                        cleared
11 ms         channel 5: enable = 1, frame_len = 4, sync word 0000FFFF         set
              (fails the sync-word check)
12 ms         err_clear                                                        cleared
14 ms         channel 6 (locked): bit rate word 3354 (BIT_RATE_MIN - 1)        set
15 ms         err_clear                                                        cleared
16 ms         channel 7 (locked): bit rate word 214749 (BIT_RATE_MAX + 1)      set
17 ms         err_clear                                                        cleared
20 .. 26 ms   sink stall of 6 ms: frames of 1.5 to 2 ms, two pages per         -
              channel, so whole frames must be dropped (err_overrun)
27 ms         channel 4: enable = 1, frame_len = 65535                         set
30 ms         err_clear: clears err_input and err_overrun together             cleared
============  ===============================================================  ==========

=================================  =========================================================
check                              pass when
=================================  =========================================================
tb_top PASS                        all frames equal the model's; before the overrun none
                                   missing; after err_overrun whole frames may be missing,
                                   never changed; framing on m_frm (protocol monitor)
err_input                          exactly the 16 edges of the table, each rise at the
                                   event's channel-0 sample (up to 2 samples later), each
                                   fall at its err_clear
err_overrun                        set once, inside the 20 ms sink stall; cleared by the
                                   30 ms err_clear in the same cycle as err_input
drops                              at least one whole frame dropped (scoreboard count)
frames                             every delivered frame has its channel's N words (no
                                   truncated frame); no frame on a channel >= CHANNELS
channels 0 .. 3                    one lock edge (never dropped); every frame delivered
                                   equals the model's
channels 4, 5                      lock never rises, no frame (rejected cfg left them
                                   disabled)
channels 6, 7                      in LOCK before their rejected cfg; lock drops within
                                   64 cycles of it; no frame after it (plus 2,000 cycles
                                   for frames already committed); no new LOCK
=================================  =========================================================

Measured by ``make test`` (usecase_bad_input): err_input with its 16 edges, each at
its event's channel-0 sample or one sample later; err_overrun set once, inside the 20 ms
sink stall, and cleared with err_input by the 30 ms err_clear; 9 whole frames dropped on
overrun (2, 3, 2 and 2 on channels 0 to 3), every delivered frame complete; channels 0 to
3 in LOCK throughout (one lock edge each); channels 4 and 5 never locked and delivered no
frame; on channels 6 and 7 lock fell 2 cycles after the rejected write, with no frame and
no LOCK after it; no frame on channels 9, 12 and 15; LOCK after 220.7 to 369.1 bit
periods (budgets 544 to 640); 58 frames matched the model in 2,760,067 cycles; 14.0 s of
simulator CPU time.

Stimulus edit. ``usher_stim.py`` sends every channel's samples for the whole run.
The test writes the stimulus as text and replaces each sample of a channel at or
above CHANNELS outside the window by one idle cycle, so that every other record
keeps its cycle. The receiver model is not affected: no cfg applies to those
channels, so it ignores their samples in ``stim.npz`` whatever they are.

Known issues and weaknesses
===========================

* ``ber_64k`` (make test, ber_64k) with the specification's current settings
  table: the design matches the receiver model at every point and the implied
  Eb/N0 is within the requirement's 1 dB:

  ======  ========  ======  ==========  ==========  =======  ========
  Eb/N0   bits      errors  BER         theory      implied  delta
  ======  ========  ======  ==========  ==========  =======  ========
  6 dB    171,520   627     3.66e-3     2.39e-3     5.56 dB  -0.44 dB
  7 dB    172,032   237     1.38e-3     7.73e-4     6.51 dB  -0.49 dB
  8 dB    171,520   51      2.97e-4     1.91e-4     7.71 dB  -0.29 dB
  ======  ========  ======  ==========  ==========  =======  ========

  With the first settings table (AGC average over 4 updates, 64 kbit/s carrier
  shifts 4 and 3, timing integral two steps smaller) the same test measured -1.66,
  -1.27 and -1.11 dB, and at 6 dB three channels lost LOCK once. The noise scaling
  was checked by a one-off probe, not part of make test: an ideal coherent receiver
  (known carrier phase and bit timing) on the same transmitter's samples, 400,000
  bits per point, got 2.32e-3 at 6 dB (theory 2.39e-3) and 1.68e-4 at 8 dB (theory
  1.91e-4). The margin to the 1 dB limit is about 0.5 dB (0.51 dB at 7 dB).
* Fletcher-32 modulo 65535 does not detect a frame whose every word, checksums
  included, is complemented (a polarity error for the whole frame). The frame close
  (specification, section 6) makes up for it when a Costas cycle slip complements a
  frame: the sync word after that frame is inverted too, so the frame closes with
  sum_ok low and is never marked good. A complemented frame is still marked good
  when the configured sync word is the complement of the transmitted one (the frame
  sync locks with the opposite polarity and every sync word matches), and when two
  slips fall in one frame slot, one in the frame's sync word and one between the end
  of its sum1 word and the SYNC_ERRS-th bit of the next sync word (4 of 925 such pairs
  in the receiver model, specification section 6).
* A lock drop is seen by the use-case monitor (every edge of ``lock``); ``tb_top``
  itself counts only lock rises.
