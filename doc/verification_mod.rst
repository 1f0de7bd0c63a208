==============================================
usher_mod: test plan and loopback self-test
==============================================

Tests of the companion block ``usher_mod`` (frame formatter and BPSK modulator,
``doc/usher_mod.rst``) and the loopback self-test that drives ``usher_demod`` from it. The
reference model and the tests are written from the usher_mod specification; the RTL was
read only for module names, parameters and port names. Expected values come from the
model (``tests/mod/usher_mod_model.py``), never from the design.

All tests are registered in ``tests/mod/mod.mk`` and ``tests/loopback/loopback.mk`` and
run by ``make test``. Verilator runs use ``--assert`` and random initial state
(``+verilator+rand+reset+2`` with the verilator-initial seed); the top-level builds bind
the usher_mod checker (``tests/checkers/usher_mod_checker.sv``), the loopback build the
checkers of usher_demod (not the usher_mod checker: bound into eight instances it added a
third to the loopback's run time, and the mod_top tests run it). Icarus runs have no
checker: Icarus has no ``bind`` and no concurrent SVA. Seeds are fixed and named by subject
in the usher_mod seeds list under ``tests/cases/`` (mod-top, mod-top-small, mod-top-wide,
mod-top-one, mod-nco, mod-modulator, mod-prbs, mod-buffer, mod-formatter, loopback-clean,
loopback-noise, verilator-initial); vectors and set-ups are generated into ``build/mod/``
and ``build/loopback/`` at test time.

.. contents::
   :local:

1. Reference model
==================

``usher_mod_model.py`` implements the specification in integers:

* the combinational units as functions: ``nco`` (4.2), ``dco_cos`` (5.1, the quarter-wave
  table of the usher-demod specification 5.1, computed here in floating point with a
  check that no entry lies near a rounding tie), ``sample_value`` (5.2, 5.3),
  ``prbs_word`` (6.3), the Fletcher-32 update (6.1);
* cycle models of ``usher_mod_buffer`` (``Buffer``), ``usher_mod_formatter``
  (``Formatter``) and the whole block (``ModTop``: strobe divider, pending strobe, step,
  late, cfg check, start, stop, flush, flags with set-wins clear, reset);
* a frame-level transmitter (``transmission_frames``) for the loopback.

``mod_model`` runs the model's self-check: the first PRBS-15 and PRBS-23 words after a start
equal the specification's (0x0001 0xFFFB 0xFFE7 0xFFAF; 0x0000 0x01FF 0xFF83 0xFFE0), the
PRBS-15 period is 2^15 - 1 bits, the rate limits are 3355 and 214748, +200 Hz adds 671 to
the carrier word, the table builds for DCO_TABLE_W 6 to 12, unity gain is exact.

Reading of the specification where it leaves a choice (the model follows these, and the
tests check them):

* Every output is a register, so in the first cycle of a reset the outputs still show the
  state before it; ``s_cfg_ready`` and ``s_dat_ready`` are compared from the second reset
  cycle on (the specification, Errors and reset, has them low in every cycle that follows a
  clock edge with rst high). The sources of the benches drop valid while rst is high.
* ``read_request``, ``underrun`` and ``frame_start`` of the formatter are pulses in the cycle
  of the start or the bit step that makes them (the edge "at which" they are made);
  ``line_bit`` and ``running`` are registers.
* The buffer's level counts a word until the cycle after its read (the read is the cycle
  after the request, the read data valid from the cycle after the read).
* The read data after a read request that meets a reset is unknown until the next read (the
  read-data register is datapath and not reset; the read may or may not happen in the reset
  cycle). Nothing reads it before a new read.

2. Tests
========

================================  =========  ====================================================
test                              simulator  what
================================  =========  ====================================================
mod_model                         Python     model self-check (section 1)
unit_mod_nco                      Verilator  PHASE_W 24: 7,505 steps
unit_mod_nco_icarus               Icarus     the same vectors
unit_mod_nco_pw20, _pw28          Verilator  PHASE_W 20 and 28
unit_mod_modulator                Verilator  SMP_W 12, DCO_TABLE_W 10
unit_mod_modulator_icarus         Icarus     the same vectors
unit_mod_modulator_smp8           Verilator  SMP_W 8, DCO_TABLE_W 6
unit_mod_modulator_smp16          Verilator  SMP_W 16, DCO_TABLE_W 12
unit_mod_prbs                     Verilator  PRBS-15 and PRBS-23
unit_mod_prbs_icarus              Icarus     the same vectors
unit_mod_buffer                   Verilator  MAXLEN 256
unit_mod_buffer_icarus            Icarus     MAXLEN 256
unit_mod_buffer_small             Verilator  MAXLEN 5 (buffer of 8 words, level limit 5)
unit_mod_buffer_small_icarus      Icarus     MAXLEN 5
unit_mod_buffer_one               Verilator  MAXLEN 1
unit_mod_buffer_long              Verilator  MAXLEN 1024 (16,384-bit array)
unit_mod_formatter                Verilator  MAXLEN 256
unit_mod_formatter_icarus         Icarus     MAXLEN 256
unit_mod_formatter_small          Verilator  MAXLEN 5
unit_mod_formatter_small_icarus   Icarus     MAXLEN 5
unit_mod_formatter_one            Verilator  MAXLEN 1
mod_top                           Verilator  defaults (SMP_W 12, PHASE_W 24, DCO_TABLE_W 10,
                                             MAXLEN 256, CLK_DIV 16), checker bound
mod_top_small                     Verilator  SMP_W 8, PHASE_W 20, DCO_TABLE_W 6, MAXLEN 5,
                                             CLK_DIV 2, checker bound
mod_top_small_icarus              Icarus     the same vectors, no checker
mod_top_wide                      Verilator  SMP_W 16, PHASE_W 28, DCO_TABLE_W 12, MAXLEN 1024,
                                             CLK_DIV 7, checker bound
mod_top_one                       Verilator  MAXLEN 1, CLK_DIV 3, checker bound
loopback_clean                    Verilator  8 usher_mod into one usher_demod, no noise
loopback_noise                    Verilator  the same with noise at Eb/N0 = 12 dB
================================  =========  ====================================================

Not run in Icarus, for run time: mod_top (2.7 million cycles), mod_top_wide, mod_top_one,
the parameter variants of the units, and the loopback (tens of millions of cycles of
usher_demod). Not run at all: CLK_DIV = 64 at the top level (the run would take four times
the default's; CLK_DIV 2, 3, 7 and 16 are run), planted faults against the usher_mod
checker, coverage.

3. Unit tests
=============

The combinational benches (``tb_mod_nco``, ``tb_mod_modulator``, ``tb_mod_prbs``) apply
each vector of ``gen_mod_units.py`` and compare every output; the clocked benches
(``tb_mod_buffer``, ``tb_mod_formatter``) replay ``gen_mod_clocked.py``'s cycle vectors: the
inputs of every cycle, made by driving the model in a closed loop, and the model's outputs,
compared in every cycle where the model knows them. A vector file ends with its line or
cycle count, and a bench that reads fewer fails.

* **NCO** (4.2): random phases and words (legal rate words and any 24-bit word), bit phase
  one below, at and one above the wrap (bit_end 0, 1, 1), the carrier phase wrapping by
  zero, one and the largest step, all-zero and all-one corners.
* **Modulator** (5.1 to 5.3): the cosine of every table phase; the sample of all 16 x 8
  amplitude codes, both line bits and both inversions for 40 cosines (0, +-1, +-2,
  +-1023, +-1024, +-2046, +-2047, +-63, -64, 64, table values and random values); the
  vectors must reach the symmetric clamp. At SMP_W 8, 12 and 16.
* **PRBS** (6.3): the PRBS-15 chain from its seed over a whole period (2,064 words, and the
  generator checks that the state after 2,048 words is the state after 32,768 mod 32,767
  bits), the PRBS-23 chain from its seed (20,000 words), 3,000 random states including
  all zeros and all ones.
* **Buffer** (6.3, 10): phases that fill to MAXLEN, drain to empty and hover at both,
  s_dat valid held until taken, read requests wherever the interface allows them (level
  above 0, no read in that cycle), flushes, also with a word taken in the same cycle, and
  resets (about 1 in 2,000 cycles), also just after a read request. Checks s_dat_ready
  (registered, low in a read cycle and when full), the level and the held read data.
* **Formatter** (6.2, 6.3, 10): 40 starts with random sync words, frame lengths 1, MAXLEN
  and random, sources s_dat, PRBS-15 and PRBS-23, bit steps every cycle or at random gaps, a
  buffer stand-in that answers each read request (read the next cycle, data the cycle after)
  and is fed at random rates so that some frames underrun; restarts that see a flushed
  buffer (level 0), stops, resets in operation, junk settings while stopped. Checks the line
  bit, running, and the read-request, underrun and frame-start pulses in every cycle. The
  generator requires frames, underruns, stops and frames of length MAXLEN.

4. Top-level test
=================

``gen_mod_top.py`` drives the cycle model of the whole block with a cfg source (valid and
payload held until ready, junk payload while valid is low), an s_dat feeder, a sink and the
rst and err_clear pins, and writes each cycle's inputs and the model's outputs;
``tb_mod.sv`` replays the inputs and compares s_cfg_ready, s_dat_ready, m_smp_valid,
m_smp_data (while valid), active and the three flags in every cycle, and the number of
sample and cfg transfers at the end. The run, with random settings from the seed (rate in
the upper 15 % of the range unless named, carrier 1 MHz +- 2 kHz, amplitude code, sync word):

1. reset; ready low in the first cycle after it;
2. s_dat words preloaded while disabled, then a start at BIT_RATE_MAX: data frames;
3. sink stalls (40 % and bursts of up to three strobe periods): err_late, pending strobes,
   no sample skipped; err_clear pulses in 5 % of the cycles, so that each cycle in which a
   flag is set shows (a late strobe behind a pending one, for example, is otherwise hidden
   by the flag set one strobe before); an err_clear;
4. underrun: the feeder stops, idle frames and err_underrun; words come back mid-frame and
   are used from the next frame start;
5. reconfiguration while active: PRBS-15 inverted, then PRBS-23 with one word per frame at
   the clipping gain (shift 0, mantissa 7); an s_dat restart whose flushed buffer makes the
   first frame idle;
6. eight rejected writes (frame length 0, MAXLEN + 1, 0xFFFF; rate word BIT_RATE_MIN - 1,
   BIT_RATE_MAX + 1, 0, all ones; source 3), each while active with the sink ready or
   stalled, some again while disabled, each followed by an err_clear;
7. the largest legal frame length (MAXLEN, where MAXLEN is at most 5) and BIT_RATE_MIN;
8. a stop while the sink holds a sample (it stays valid until taken), a disable while
   disabled, s_dat words taken while disabled up to MAXLEN;
9. resets in operation mid-frame with the feeder and the sink busy, then fresh starts.

The generator requires data, idle and PRBS frames, rejected writes, resets, and sets of
err_late, err_underrun and err_cfg; a run without one of them fails.

5. Loopback self-test
=====================

::

   tests/cases/loopback_<name>.json --gen_loopback.py--> build/loopback/<name>/config.txt
                                       (usher_mod model)   (settings, start cycles, s_dat
                                                             words, payload streams sent)
   +------------------------------------ tb_loopback ---------------------------------+
   |  tb_lb_channel x 8: usher_mod --m_smp--> noise stage --+                          |
   |     cfg write, s_dat feeder      (Gaussian, sigma per  |  round-robin ADC mux     |
   |                                   channel; 12 bit)     +--s_smp--> usher_demod    |
   |  demod cfg writer (kp, ki, kf, bit_kp, bit_ki of the      --s_cfg-->   |  |       |
   |  settings table, usher_stim.loop_settings)                 m_frm <-----+  |       |
   |  scoreboard: frames against the sent payload streams,     m_sts <--------+       |
   |  LOCK time, LOCK held, flags; cycle watchdog; PASS / FAIL                          |
   +------------------------------------------------------------------------------------+

Eight channels, CHANNELS = 8, every usher_mod at CLK_DIV 16 (5 MS/s each):

=======  ==========  ====  =======  =======  ======  ====================
channel  rate        N     source   offset   invert  amplitude (shift, mant)
=======  ==========  ====  =======  =======  ======  ====================
0        1 kbit/s    2     s_dat    +200 Hz  0       64 (5, 0)
1        1 kbit/s    1     PRBS-15  -200 Hz  1       48 (6, 4)
2        1 kbit/s    2     PRBS-23  +200 Hz  0       56 (6, 6), other sync word
3        8 kbit/s    8     s_dat    -200 Hz  1       160 (4, 2)
4        8 kbit/s    4     PRBS-23  +200 Hz  0       128 (4, 0)
5        8 kbit/s    8     PRBS-15  -200 Hz  0       192 (4, 4)
6        64 kbit/s   32    s_dat    +200 Hz  1       512 (2, 0)
7        64 kbit/s   16    PRBS-23  -200 Hz  0       480 (3, 7)
=======  ==========  ====  =======  =======  ======  ====================

Each modulator starts shortly after reset with its s_dat buffer preloaded (the feeder keeps
it full, so no frame underruns); its usher_demod channel is enabled a random time later,
anywhere in the line's frame cycle, which gives a random frame and timing phase. With
noise, the noise stage adds sigma = sqrt(A^2 Ns / (4 Eb/N0)) per sample for the
modulator's peak A (usher_mod 5.3), rounds and clamps to 12 bits (sigma 400 to 600 LSB).

Checks, each a failure when unmet:

* every frame delivered after LOCK has length N, sum_ok high, and equals a frame the
  modulator sent (the first one is looked up in the sent stream, which the generator makes
  free of repeats); every later frame of the channel is the next one sent, so no frame is
  lost (the sink is always ready);
* LOCK within 256 bit periods plus three frames of the enable, counted in the channel's
  samples since the cfg handshake; LOCK never drops afterwards;
* no usher_mod flag (err_cfg, err_underrun, err_late) and no usher_demod flag (err_input,
  err_overrun); no status record dropped (the status sink is always ready);
* the run ends when every channel has at least two frames matched after LOCK; a channel
  that does not get there before the cycle watchdog (the LOCK budget of the slowest
  channel plus four frames) fails the test.

Figures (``FIGURE loopback_lock``, ``loopback_channel`` lines): LOCK time per channel,
frames matched, largest sync-word error count seen in LOCK status records. Measured by
``make test`` (loopback_clean, loopback_noise), LOCK time in bit periods against the
requirement's 256 bit periods plus three frames:

=======  ==========  ======  =======  =======  ==============================
channel  rate        limit   clean    12 dB    frames matched (clean, 12 dB)
=======  ==========  ======  =======  =======  ==============================
0        1 kbit/s    544     339.4    296.3    2, 2
1        1 kbit/s    496     285.8    223.8    3, 3
2        1 kbit/s    544     301.8    298.4    2, 2
3        8 kbit/s    832     524.8    609.7    22, 17
4        8 kbit/s    640     393.4    315.3    34, 28
5        8 kbit/s    832     582.7    568.4    22, 18
6        64 kbit/s   1,984   1,658.3  1,616.6  64, 53
7        64 kbit/s   1,216   932.0    824.4    118, 99
=======  ==========  ======  =======  =======  ==============================

Every delivered frame matched, none was lost, no flag was set and no status record in
LOCK showed a sync-word bit error. The closest to its limit is channel 6 on the clean
line (1,658.3 of 1,984 bit periods, 84 %).

Run time: a scenario runs until the 1 kbit/s channels have two frames after LOCK, 48.6
million cycles (clean) and 41.0 million cycles (12 dB). In ``make test`` (three tests at a
time on a shared 8-core machine) they took 462 s and 378 s, all of it simulator CPU
time. Both have a limit of 2,400 s of their own (``LOOPBACK_TIMEOUT`` in
``tests/loopback/loopback.mk``), above the default 900 s per-test limit
(``TEST_TIMEOUT``), so that a loaded machine does not fail them on time alone; reaching
it fails the test.
