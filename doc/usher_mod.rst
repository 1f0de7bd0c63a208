=========================================
usher_mod: frame formatter and modulator
=========================================

Version 1.0.

usher_mod is the trackside unit's transmitter of the usher-demod link: it builds
frames (32-bit sync word, N data words, Fletcher-32) from 16-bit words or from an
ITU-T O.150 test sequence and modulates them as NRZ-L BPSK on a carrier, one
signed sample per sample strobe, for a DAC. In the wayside concentrator it is
the loopback source of usher_demod's self-test. It is a block of its own: it
needs no usher_demod instance and shares only the DCO sine table
(``usher_dco``) and the wrappers ``usher_ram_1p`` and ``usher_clock_gate`` with
it, by file list (``rtl/usher_mod.f``).

The frame, the Fletcher-32 sums, the bit-rate word and the sine table are those of
the usher-demod block specification (sections 5.1, 5.3 and 6), so that an
usher_demod channel receives what usher_mod sends. This document fixes every
width, rounding and the order of updates, so that a bit-exact model can be
written from it.

.. contents::
   :local:
   :depth: 2

1. Block diagram
================

::

              +-----------+ settings, start / stop
   s_cfg ---->| cfg check |--------------------------+------------------+
              | + store   |                          |                  |
              +-----------+                          v                  v
                                              +-------------+    +-------------+
   s_dat ---->+--------------+  read data     |  formatter  |    |  strobe     |
              |  data buffer |--------------->|  sync, data,| <--|  divider    |
              |  MAXLEN words|<---------------|  sum2, sum1 |    |  CLK_DIV    |
              | usher_ram_1p |  read request  |  PRBS-15/23 |    |  pending    |
              +--------------+                +-------------+    +-------------+
                                                     | line bit         | step
                                                     v                  v
                                              +-------------------------------+
                                              | carrier NCO, bit NCO          |
                                              | cos table (usher_dco)         |--> m_smp
                                              | gain, sign, round, saturate   |
                                              +-------------------------------+

A *step* forms one sample: it takes the current carrier phase and line bit,
loads the sample into the m_smp register, and advances both NCOs; when the bit
NCO wraps, the formatter moves to the next bit of the frame.

2. Parameters
=============

===========  ========  =========  =======================================================
parameter    default   legal      meaning
===========  ========  =========  =======================================================
SMP_W        12        8 .. 16    DAC sample width, two's complement
PHASE_W      24        20 .. 28   carrier and bit NCO width
DCO_TABLE_W  10        6 .. 12    phase bits that address one full sine period; the
                                  quarter-wave table has 2^(DCO_TABLE_W-2) entries
MAXLEN       256       1 .. 1024  largest frame length N in 16-bit data words; also the
                                  depth of the data buffer
CLK_DIV      16        2 .. 64    clocks per sample strobe (80 MHz / 16 = 5 MS/s)
===========  ========  =========  =======================================================

A parameter outside its legal range stops elaboration: the top level instantiates
a module that does not exist, named for the parameter (for example
``usher_mod_illegal_CLK_DIV``).

Derived values (computed in the modules from these formulas):

=============  ===================================  =======  ==================================
name           formula                              default  use
=============  ===================================  =======  ==================================
WORD_IDX_W     max(1, clog2(MAXLEN))                8        data word index, buffer address
LEN_W          WORD_IDX_W + 1                       9        stored frame length, buffer level
BUF_DEPTH      2^WORD_IDX_W                         256      words of the buffer RAM
DIV_W          clog2(CLK_DIV)                       4        strobe divider
BIT_RATE_MIN   floor((2^PHASE_W + 2500) / 5000)     3355     1 kbit/s word, lowest accepted
BIT_RATE_MAX   floor((2^PHASE_W * 8 + 312) / 625)   214748   64 kbit/s word, highest accepted
=============  ===================================  =======  ==================================

BIT_RATE_MIN and BIT_RATE_MAX are usher_demod's (its section 2), so usher_mod
accepts exactly the rate words usher_demod accepts. The buffer RAM holds BUF_DEPTH
words but never more than MAXLEN are stored. Here clog2 is Verilog's ``$clog2`` and
``>>>`` is an arithmetic (flooring) shift of a two's-complement value.

Fixed constants:

=============  ==========  =====================================================
name           value       meaning
=============  ==========  =====================================================
IDLE_WORD      16'hAAAA    fill word of an idle frame (line bits 1, 0, 1, 0, ...)
PRBS15_SEED    15'h7FFF    PRBS-15 register after a start (all stages one)
PRBS23_SEED    23'h7FFFFF  PRBS-23 register after a start (all stages one)
SRC_DAT        2'd0        source: words from s_dat
SRC_PRBS15     2'd1        source: PRBS-15
SRC_PRBS23     2'd2        source: PRBS-23
(2'd3)                     reserved; a write with it is rejected
=============  ==========  =====================================================

3. Interfaces
=============

All buses are valid/ready: a transfer happens in a cycle where valid and ready
are both high at the rising clock edge. A source holds valid and its payload
stable until the transfer. Every output of the block is a register output.

=====================  ===  ========  ==========================================================
signal                 dir  width     meaning
=====================  ===  ========  ==========================================================
clk                    in   1         80 MHz clock
rst                    in   1         synchronous reset, active high
s_cfg_valid            in   1         configuration write valid
s_cfg_ready            out  1         configuration ready (registered)
s_cfg_enable           in   1         1: start a new transmission with these settings; 0: stop
s_cfg_bit_rate         in   PHASE_W   bit NCO word W, round(Rb / 5e6 * 2^PHASE_W),
                                      BIT_RATE_MIN .. BIT_RATE_MAX
s_cfg_carrier_inc      in   PHASE_W   carrier NCO word, round(fc / 5e6 * 2^PHASE_W); 1 MHz is
                                      3355443 at PHASE_W = 24, +200 Hz adds 671; any value
s_cfg_sync_word        in   32        sync word, first transmitted bit in bit 31
s_cfg_frame_len        in   16        N, data words per frame, 1 .. MAXLEN
s_cfg_amp_shift        in   4         amplitude: right shift, 0 .. 15 (section 5.3)
s_cfg_amp_mant         in   3         amplitude: mantissa step, gain (8 + mant) / 8
s_cfg_invert           in   1         1: send every line bit inverted (bit 1 as negative)
s_cfg_source           in   2         payload source: SRC_DAT, SRC_PRBS15, SRC_PRBS23
s_dat_valid            in   1         data word valid
s_dat_ready            out  1         data word ready (registered): the buffer has room
s_dat_data             in   16        data word, first transmitted bit in bit 15
m_smp_valid            out  1         sample valid
m_smp_ready            in   1         sample taken (the DAC)
m_smp_data             out  SMP_W     sample, two's complement
active                 out  1         a transmission is running (enabled)
err_cfg                out  1         sticky: a configuration write was rejected
err_underrun           out  1         sticky: an idle frame was sent for lack of data words
err_late               out  1         sticky: a sample strobe found the m_smp register full
err_clear              in   1         clears the three sticky flags (a set in the same cycle
                                      wins)
=====================  ===  ========  ==========================================================

The rate words are defined at 5 MS/s. With another CLK_DIV the sample rate is
80 MHz / CLK_DIV and every rate scales with it; the accepted range stays the same
words.

Timing of samples at CLK_DIV = 4, cycle by cycle: the sink takes the first sample
at once, then stalls from cycle 5 to 7 and takes the second sample in the cycle of
the next strobe, which therefore steps at once (no err_late)::

   cycle          0    1    2    3    4    5    6    7    8    9    10
   strobe         s                   s                   s
   step           x                   x                   x
   m_smp_valid    0    1    0    0    0    1    1    1    1    1    0
   m_smp_data          n0                  n1   n1   n1   n1   n2
   m_smp_ready    1    1    1    1    1    0    0    0    1    1    1
   transfer            x                                  x    x

4. Sample timing
================

4.1 Strobe divider and steps
----------------------------

While ``active`` is high, a divider counts ``div_count`` = 0, 1, ..., CLK_DIV-1, 0,
... one per clock; a *strobe* is a cycle with ``div_count = 0``. A start (section
6) sets ``div_count`` to 0, so the first strobe is the cycle after the
configuration write, and the next ones follow every CLK_DIV clocks.

In each cycle, with ``free = !m_smp_valid || m_smp_ready`` (the register is empty
or its sample is taken in this cycle) and ``cfg`` the s_cfg transfer::

   demand   = strobe || pending
   step     = active && !cfg && demand && free
   late     = active && !cfg && strobe && (pending || !free)
   pending' = active && !cfg && ((strobe && pending) || (demand && !step))

A strobe that cannot step at once stays *pending* and the step is taken in the
first cycle the register frees, so no sample, and no bit, is ever skipped: the
sample sequence (section 5) does not depend on the sink's timing. A strobe that
finds the register full, or an earlier strobe still pending, sets ``err_late``;
the pending flag holds one strobe, so a sink that stalls longer lets the stream
fall behind the strobe grid (flagged) but never changes a sample. ``m_smp_valid``
is set by a step and cleared by a transfer without a step; ``m_smp_data`` loads
only on a step.

4.2 Order inside a step
-----------------------

At the clock edge of a step, in this order of meaning (all from the values before
the edge):

1. ``m_smp_data`` = sample(carrier_phase, line bit, settings) (section 5.3).
2. ``carrier_phase' = (carrier_phase + carrier_inc) mod 2^PHASE_W``.
3. ``bit_sum = bit_phase + W`` (PHASE_W + 1 bits); ``bit_end = bit_sum[PHASE_W]``;
   ``bit_phase' = bit_sum mod 2^PHASE_W``.
4. If ``bit_end``: the formatter moves to the next line bit (section 6.2). The sample
   just formed is the last sample of its bit, as in usher_demod's bit NCO.

A start sets carrier_phase and bit_phase to 0. So, counting the samples of a
transmission from n = 0::

   carrier phase of sample n  = n * carrier_inc mod 2^PHASE_W
   line bit of sample n       = bit number floor(n * W / 2^PHASE_W) of the transmission

5. Modulator
============

5.1 Carrier and cosine
----------------------

The cosine is usher_dco's table (usher-demod specification, section 5.1: a
quarter-wave table ``T[i] = round(2047 sin((i + 0.5) pi / (2Q)))`` with quadrant
folding), addressed by ``a = carrier_phase[PHASE_W-1 : PHASE_W-DCO_TABLE_W]``::

   c = dco_cos(a)            12 bits signed, |c| <= 2047

5.2 Line bit
------------

``d`` is the formatter's current line bit (section 6); ``level = d xor invert``.
``level = 1`` sends the carrier as it is (+), ``level = 0`` negated (-).

5.3 Gain, rounding and saturation
---------------------------------

::

   p = c * (8 + amp_mant)                    shift and add: (c <<< 3) + mant[2] (c <<< 2)
                                             + mant[1] (c <<< 1) + mant[0] c; 16 bits signed
   w = p <<< (SMP_W - 8)                     SMP_W + 8 bits signed, exact
   r = (w + 2^(amp_shift + 6)) >>> (amp_shift + 7)      round half up
   a = clamp(r, -(2^(SMP_W-1) - 1), 2^(SMP_W-1) - 1)
   sample = level ? a : -a

The gain is ``(8 + amp_mant) / 8 * 2^-amp_shift`` of full scale: at amp_shift = 0
and amp_mant = 0 the peak is ``2047 * 2^(SMP_W-12)`` (2047 at SMP_W = 12, every
value exact), amp_mant steps of 1.02 dB or less up to 15/8, and each shift step
halves it. Gains above 1 (amp_shift = 0, amp_mant > 0) clip the carrier at the
symmetric limits, the overdriven full-scale input of usher_demod's corner case.
The clamp is symmetric, so a 0 bit is always the exact negative of a 1 bit.

Amplitude and noise for a test: peak ``A`` as above, Ns = 2^PHASE_W / W samples
per bit, Eb/N0 = A^2 Ns / (4 sigma^2) for per-sample noise variance sigma^2
(usher-demod's convention).

6. Frame formatter
==================

6.1 Frame on the line
---------------------

Frames follow each other with no gap. A frame of L = 16 (N + 4) line bits, most
significant bit of each field first, NRZ-L:

=========  ============  ======================================================
slot       bits          content
=========  ============  ======================================================
SYNC_HI    16            sync_word[31:16]
SYNC_LO    16            sync_word[15:0]
DATA k     16 each       data word k, k = 0 .. N-1 (section 6.3)
SUM2       16            Fletcher sum2 over the N data words
SUM1       16            Fletcher sum1 over the N data words
=========  ============  ======================================================

Fletcher-32 exactly as usher-demod's section 6, over the words the frame sends
(sums from 0 at each frame start)::

   m(v) = v mod 65535          (65535 -> 0; 17-bit sum, one conditional subtraction)
   word k:  sum1 = m(sum1 + w_k),  sum2 = m(sum2 + sum1)     (sum1 is the new sum1)

The SUM2 and SUM1 slots send the sums after word N-1 (values 0 .. 65534).

6.2 Sequencer
-------------

Formatter state: ``fmt_state`` (OFF, SYNC_HI, SYNC_LO, DATA, SUM2, SUM1),
``word_index`` k (LEN_W bits), ``bit_index`` (0 .. 15, bit of the slot),
``tx_word`` (16 bits, the current slot's word shifted so that the line bit is
``tx_word[15]``), ``sum1``, ``sum2``, ``frame_from_buffer`` (section 6.3) and the
PRBS register (23 bits).

On a step with ``bit_end``: if ``bit_index < 15``, ``bit_index + 1`` and
``tx_word`` shifts left by one. At ``bit_index = 15`` the slot ends,
``bit_index = 0``, and the next slot is loaded:

=========================  =============  ===========================================
slot ending                next slot      tx_word loaded, other updates
=========================  =============  ===========================================
SYNC_HI                    SYNC_LO        sync_word[15:0]; read request (6.3)
SYNC_LO                    DATA, k = 0    word 0; sums updated
DATA k, k + 1 < N          DATA, k + 1    word k + 1; sums updated
DATA k, k + 1 = N          SUM2           sum2
SUM2                       SUM1           sum1
SUM1                       SYNC_HI        sync_word[31:16]; frame start (6.3)
=========================  =============  ===========================================

The read requests are made in data frames only (``frame_from_buffer = 1``): at the
edge that loads SYNC_LO, for word 0, and at the edge that loads DATA k with
k + 1 < N, for word k + 1. The transitions are the only ones: a started frame is never cut and never
lengthened; only a configuration write (a new start or a stop) ends it early.

Start (an accepted enable write, section 7): fmt_state = SYNC_HI, bit_index = 0,
tx_word = sync_word[31:16] of the new settings, sums 0, the PRBS register seeded,
and a frame start. Stop (a disable or rejected write) and reset: fmt_state = OFF;
no line bit is defined while OFF (no step happens).

6.3 Data words, buffer and underrun
-----------------------------------

**Frame start.** At each frame start (the start edge, and the step that ends a
SUM1 slot) the formatter decides where the frame's words come from, with
``level`` the number of words in the buffer in that cycle (words taken on s_dat in
earlier cycles, less words read; 0 if the buffer is flushed in that cycle):

=============================  ==========================================================
source, level                  frame
=============================  ==========================================================
SRC_DAT, level >= N            data frame: ``frame_from_buffer = 1``; the next N buffer
                               words, in s_dat order
SRC_DAT, level < N             idle frame: every data word IDLE_WORD; ``err_underrun``
                               set; no buffer word is used
SRC_PRBS15, SRC_PRBS23         PRBS frame: data words from the PRBS register
=============================  ==========================================================

The sums of an idle frame are computed over its IDLE_WORDs, so it is a valid frame
(sum_ok high at the receiver). The decision holds for the whole frame: words that
arrive later wait for the next frame start.

**Buffer reads.** A data frame reads word k from the buffer during the slot before
DATA k: the read request is made at the edge that loads SYNC_LO (for k = 0) or
DATA k-1, the buffer reads the RAM in the next cycle, and its registered read data
holds until the next read, which is the value loaded at the edge that enters DATA
k. The N reads of a frame are done before its SUM2 slot, so at the next frame start
``level`` counts only words for later frames.

**PRBS.** The ITU-T O.150 sequences (Recommendation O.150, sections 5.3 and 5.6):
a shift register of n stages Q1 .. Qn, ``Q1' = Qk xor Qn``, ``Q(i+1)' = Qi``, the
output is the inverted last stage; n = 15, k = 14 (x^15 + x^14 + 1) and n = 23,
k = 18 (x^23 + x^18 + 1). The register is ``prbs[n-1:0]`` with Qi = ``prbs[i-1]``;
for one bit::

   out   = !prbs[n-1]
   prbs' = {prbs[n-2:0], prbs[k-1] xor prbs[n-1]}         (bits n .. 22 stay 0)

A data word is the next 16 output bits, the first in bit 15. The register advances
16 bits for each payload word only (never for sync or checksum bits), continues
across frames, and is seeded all ones at a start (PRBS15_SEED or PRBS23_SEED, bits
above n zero), so a transmission's payload begins with n zeros. First words after
a start: PRBS-15 0x0001, 0xFFFB, 0xFFE7, 0xFFAF; PRBS-23 0x0000, 0x01FF, 0xFF83,
0xFFE0.

**Buffer.** MAXLEN words through ``usher_ram_1p`` (BUF_DEPTH x 16; with the
wrapper's rule, arrays of up to 512 bits are flops and larger ones an SRAM
macro; at the default 256 x 16 = 4,096 bits, one 256 x 16 macro). Write and read pointers
wrap at BUF_DEPTH; the level is at most MAXLEN. s_dat_ready is registered:

::

   s_dat_ready' = !rst && level' < MAXLEN && !read'

where ``read'`` is a read in the next cycle: the single RAM port is never asked for
a write and a read in one cycle, and a read is at most one in 16 line bits (at
least 16 * 78 * CLK_DIV clocks apart). s_dat is taken whenever there is room,
whatever the source and also while the block is disabled, so words can be loaded
before a start (the preload in section 7). In PRBS mode the buffer is not read.

7. Configuration
================

s_cfg_ready is registered and high except after a clock edge with rst high (Errors
and reset). A write applies at its handshake edge; there is no holding register.

===================================================  ====================================
write                                                result
===================================================  ====================================
enable = 0                                           stop; buffer flushed
enable = 1, 1 <= frame_len <= MAXLEN,                settings stored; start; the buffer is
BIT_RATE_MIN <= bit_rate <= BIT_RATE_MAX,            kept if the block was disabled,
source != 3                                          flushed if it was active
enable = 1 and frame_len = 0 or > MAXLEN, or         ``err_cfg`` set; stop; buffer flushed;
bit_rate outside [BIT_RATE_MIN, BIT_RATE_MAX], or    settings not stored (the block stays
source = 3                                           disabled)
===================================================  ====================================

* **Stop** clears ``active`` and ``pending`` and sets the formatter OFF at once: no
  further step. A sample already in the m_smp register stays valid until it is taken
  (valid never drops without a transfer).
* **Start** (a fresh transmission) sets ``active``, ``div_count = 0``, both NCO
  phases 0, the formatter to a frame start (6.2, 6.3) and seeds the PRBS; pending is
  cleared. In the write's cycle no step is taken; the first strobe is the next cycle.
  A sample of the previous transmission still in the m_smp register is sent first.
* **Flush** empties the buffer (level 0, pointers 0); a word taken on s_dat in the same
  cycle is dropped with it.

The start uses the settings of the write itself (in its cycle they are on the s_cfg
inputs and enter the settings registers at the same edge). A clean start of s_dat
payloads is: a disable write, N or more words on s_dat, an enable write; a
reconfiguration while active flushes the buffer, so its first frame is an idle frame
unless the source is a PRBS.

8. Errors and reset
===================

=================  ======================================================  ==================
flag               set by                                                  cleared by
=================  ======================================================  ==================
err_cfg            a rejected configuration write (section 7)              rst, err_clear
err_underrun       an idle frame's start (source SRC_DAT, level < N)       rst, err_clear
err_late           ``late`` (section 4.1)                                  rst, err_clear
=================  ======================================================  ==================

rst (synchronous) resets all control state: disabled (``active`` low), formatter
OFF, pending clear, buffer empty, m_smp_valid low, flags low. s_cfg_ready and
s_dat_ready are low in every cycle that follows a clock edge with rst high, and so
also in the first cycle after rst falls. In the cycle in which rst rises they still
show their earlier value, and a transfer taken there is lost with the reset.
Datapath registers (settings, NCO phases, sample, tx_word, sums, PRBS register,
buffer RAM) are not reset and nothing relies on an initial value: each is loaded by
a start or a step before it is read.

9. Clocking and power
=====================

One clock. Clock gating only through ``usher_clock_gate``:

==========================================  ===========================================
bank                                        gate enable
==========================================  ===========================================
settings                                    accepted enable write
NCO phases, cosine, m_smp_data              step or start
formatter state and tx_word                 start, stop, reset, or step with bit_end
Fletcher sums, PRBS register                start, or the end of a slot
strobe divider, pending                     active, or a cfg transfer, or reset
buffer RAM (its clock)                      a RAM access
buffer pointers, level, s_dat_ready         s_dat transfer, read request, read, flush,
                                            reset, or a change of s_dat_ready
==========================================  ===========================================

Disabled, only the few control flops of the top (s_cfg_ready, active, m_smp_valid
and the three flags) stay on the free clock; the RAM clock runs only on an access. Enabled, the NCO and sample banks load once per sample and
the formatter once per bit.

10. Unit interfaces
===================

Widths as in section 2. ``usher_mod`` is the top; the combinational units hold no
state. Unit tests drive each unit alone; the formulas are sections 4 to 6.

usher_mod_nco #(PHASE_W) (combinational)
   in ``carrier_phase[PHASE_W]``, ``carrier_inc[PHASE_W]``, ``bit_phase[PHASE_W]``,
   ``bit_rate[PHASE_W]`` -> out ``carrier_phase_advanced[PHASE_W]``,
   ``bit_phase_advanced[PHASE_W]``, ``bit_end`` (section 4.2, steps 2 and 3).

usher_mod_modulator #(SMP_W, DCO_TABLE_W) (combinational, two independent functions)
   cosine: in ``table_phase[DCO_TABLE_W]`` -> out ``carrier_cos[12] signed``
   (section 5.1, an ``usher_dco`` inside);
   sample: in ``sample_cos[12] signed``, ``line_bit``, ``invert``, ``amp_shift[4]``,
   ``amp_mant[3]`` -> out ``sample[SMP_W] signed`` (sections 5.2, 5.3).

usher_mod_prbs (combinational)
   in ``prbs_state[23]``, ``prbs_long`` (0: PRBS-15, 1: PRBS-23) -> out
   ``prbs_word[16]``, ``prbs_state_next[23]`` (16 bits of section 6.3).

usher_mod_buffer #(MAXLEN) (clocked)
   ``clk``, ``rst``; s_dat port (``s_dat_valid``, ``s_dat_ready``, ``s_dat_data``);
   in ``flush``, ``read_request`` (the RAM read is in the next cycle) -> out
   ``read_data[16]`` (from the cycle after the read, held until the next read),
   ``level[LEN_W]``. A read request with level 0, or in a cycle with a read, cannot
   happen (an assertion checks it).

usher_mod_formatter #(MAXLEN) (clocked)
   ``clk``, ``rst``; in ``start``, ``stop``, ``bit_step`` (a step with bit_end),
   ``sync_word[32]``, ``frame_len[LEN_W]``, ``source[2]`` (valid in the start cycle
   and while running), ``buffer_level[LEN_W]`` (0 in a flushed cycle),
   ``buffer_data[16]`` (taken into a holding register in the second cycle after a
   ``read_request``, the first with the buffer's new read data; the Fletcher sums and
   tx_word load the held word at the next slot end) -> out ``line_bit`` (tx_word[15]),
   ``read_request``, ``underrun`` (pulse at an idle frame's start), ``running``
   (fmt_state != OFF), ``frame_start`` (pulse at every frame start). start, stop and
   bit_step never meet in one cycle.

usher_mod (top)
   the ports of section 3; strobe divider, pending, step, settings, NCO and sample
   registers, flags; instances of the units above.

11. Verification plan (outline)
===============================

The model and the tests are written from this document by someone other than the
designer (test plan in doc/verification_mod.rst, which completes this outline).

* Unit tests against a bit-exact model: NCO (wrap and bit_end over random words),
  modulator (every table phase, every amplitude code, both levels and inversions,
  at SMP_W 8, 12, 16), PRBS (both polynomials, period and the first words above),
  buffer (fill to MAXLEN, ready timing, flush, read latency), formatter (frame
  order, N = 1 and MAXLEN, Fletcher sums, idle frames, PRBS continuity).
* Top level: sample stream of a transmission against the model (s_dat and PRBS
  payloads, random sink stalls with err_late, underrun, reconfiguration, bad
  configuration writes, reset in operation, random initial state).
* Loopback: usher_mod instances at 1, 8 and 64 kbit/s, +-200 Hz and inverted
  polarity, multiplexed into usher_demod: every frame delivered after LOCK equals
  the frame sent.
* Bound checkers (tests/checkers/usher_mod_checker.sv): valid held and payload
  stable on s_cfg, s_dat and m_smp; legal formatter state order; exactly N data
  words between the sync word and the sums; no frame cut except by a configuration
  write; sticky flags; no buffer overflow or read of an empty buffer.
