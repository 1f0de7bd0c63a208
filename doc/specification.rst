=====================================
usher-demod: block specification
=====================================

Version 1.0.

usher-demod receives up to 16 BPSK telemetry links (NRZ-L on a 1 MHz carrier,
1 to 64 kbit/s, each link sampled at 5 MS/s by its own ADC, all ADC outputs
multiplexed into one sample stream) in one shared, time-multiplexed datapath on
one 80 MHz clock. Per channel it recovers the carrier (Costas loop), the bit
timing (early-late gate), the frame alignment (32-bit sync word) and checks each
frame's Fletcher-32, then sends frames out on a valid/ready bus. The design
follows the FPGA BPSK telemetry receiver of the reference paper (Proposed
Methodology: PSK Demodulator, Bit Synchronizer, Frame Synchronizer), mapped onto
one context-switched pipeline.

This document fixes every width, rounding, saturation and the order of updates
inside one sample. The receiver model (tests/model/) implements exactly this
text, in integers; the RTL (rtl/) implements it in hardware. Shared constants
are in ``rtl/usher_defs.vh``.

.. contents::
   :local:
   :depth: 2

1. Block diagram
================

::

              +-----------+  hold / apply / restart   +-------------------------+
   s_cfg ---->| cfg store |-------------------------->|                         |
              +-----------+  per-channel settings     |    context pipeline     |
                    ^                                 |  P1 .. P9, one sample   |
                    | in flight, before-count         |  per clock, in order    |
              +-----------+   one sample per clock    |                         |
   s_smp ---->|   issue   |-------------------------->|                         |
              | skid, drop|                           +-------------------------+
              | hazard    |                             |  ^   word writes, commits
              +-----------+                             v  |
                    context register files          +--------------+  descr.  +-----------+
                    (flops, per-entry clock gate)   | frame buffer |--------->| frame out |--> m_frm
                                                    | 2 pages/chan |<-- read--|  prefetch |
                                                    | write queue  |--- data->|   FIFO    |
                                                    | usher_ram_1p |<-- free--+-----------+
                                                    +--------------+
                    frame boundary records (P8) --> +--------------+
                                                    | status FIFO  |--> m_sts
                                                    +--------------+

   pipeline:  P1 NCOs | P2 sine table | P3 mixer | P4 integrate & dump | P5 AGC normalize
              | P6 phase and frequency detectors, timing error, AGC level, carrier and
              | timing lock
              | P7 loop filters, decision | P8 frame sync, Fletcher-32, status record
              | P9 frame buffer write queue, status FIFO

2. Parameters
=============

===============  ========  =========  =======================================================
parameter        default   legal      meaning
===============  ========  =========  =======================================================
CHANNELS         8         1 .. 16    number of channels with context
SMP_W            12        8 .. 16    ADC sample width, two's complement
PHASE_W          24        20 .. 28   carrier and bit-timing phase accumulator width
DCO_TABLE_W      10        6 .. 12    phase bits that address one full sine period; the
                                      quarter-wave table has 2^(DCO_TABLE_W-2) entries
MAXLEN           256       1 .. 1024  largest frame length N in 16-bit data words
SYNC_ERRS        2         0 .. 7     bit errors tolerated in a sync-word match
MISS_LIMIT       3         1 .. 15    consecutive missed sync words that end LOCK
CARRIER_INC      3355443   1 ..       nominal carrier phase step per sample,
                                      round(0.2 * 2^PHASE_W) for 1 MHz at 5 MS/s
===============  ========  =========  =======================================================

A parameter outside its legal range stops elaboration: the top level instantiates
a module that does not exist, named for the parameter (for example
``usher_illegal_CHANNELS``).

Derived values (computed in the modules from these formulas):

=====================  ===================================  ==============  ====================================
name                   formula                              default value   use
=====================  ===================================  ==============  ====================================
CH_W                   max(1, clog2(CHANNELS))              3               channel index inside the block
ACC_W                  SMP_W + 13                           25              integrator width
FREQ_W                 PHASE_W - 4                          20              carrier frequency integrator
FREQ_LIMIT             2^(PHASE_W - 6)                      262144          frequency clamp (= 1024 phase LSB per
                                                                            sample with FREQ_FRAC = 8, 305 Hz)
RATE_W                 PHASE_W - 5                          19              bit-rate integrator
RATE_LIMIT             2^(PHASE_W - 7)                      131072          bit-rate clamp (512 LSB per sample)
CARRIER_PD_SHIFT       PHASE_W - 20                         4               phase detector to phase scale
TED_SHIFT              PHASE_W - 12                         12              timing error to bit phase scale
AGC_SHIFT_MAX          ACC_W - 1                            24              largest AGC shift
AGC_CODE_MAX           8 * AGC_SHIFT_MAX + 7                199             largest AGC gain code (least gain)
AGC_INIT_BASE          SMP_W + PHASE_W - 10                 26              initial AGC shift base
BIT_RATE_MIN           floor((2^PHASE_W + 2500) / 5000)     3355            1 kbit/s word, lowest accepted
BIT_RATE_MAX           floor((2^PHASE_W * 8 + 312) / 625)   214748          64 kbit/s word, highest accepted
WORD_IDX_W             max(1, clog2(MAXLEN))                8               word index inside a page
PAGE_WORDS             2^WORD_IDX_W                         256             words per page
RAM_DEPTH              CHANNELS * 2 * PAGE_WORDS            4096            frame buffer words
WQ_DEPTH               max(2, CHANNELS)                     8               write queue entries
FRAME_CNT_W            clog2(16 * (MAXLEN + 4) + 1)         13              frame bit counter
=====================  ===================================  ==============  ====================================

Here clog2 is Verilog's ``$clog2`` and ``>>>`` is an arithmetic (flooring) shift
of a two's-complement value.

3. Interfaces
=============

All buses are valid/ready: a transfer happens in a cycle where valid and ready
are both high at the rising clock edge. A source holds valid and its payload
stable until the transfer. Every output of the block is a register output: no
combinational path runs from an input port to an output port.

=====================  ===  ===============  ===================================================
signal                 dir  width            meaning
=====================  ===  ===============  ===================================================
clk                    in   1                80 MHz clock
rst                    in   1                synchronous reset, active high
s_smp_valid            in   1                sample valid
s_smp_ready            out  1                sample ready (registered)
s_smp_channel          in   4                channel number; >= CHANNELS is dropped, flagged
s_smp_data             in   SMP_W            ADC sample, two's complement
s_cfg_valid            in   1                configuration write valid
s_cfg_ready            out  1                configuration ready (registered)
s_cfg_channel          in   4                channel number; >= CHANNELS is dropped, flagged
s_cfg_enable           in   1                1: enable (reset the channel to SCAN), 0: disable
s_cfg_bit_rate         in   PHASE_W          bit-rate NCO word, round(Rb / 5e6 * 2^PHASE_W)
s_cfg_carrier_kp       in   5                carrier loop proportional right shift
s_cfg_carrier_ki       in   5                carrier loop integral right shift
s_cfg_bit_kp           in   5                timing loop proportional right shift
s_cfg_bit_ki           in   5                timing loop integral right shift
s_cfg_carrier_kf       in   5                frequency-aid (FLL) gain right shift
s_cfg_sync_word        in   32               sync word, first transmitted bit in bit 31
s_cfg_frame_len        in   16               N, data words per frame, 1 .. MAXLEN
m_frm_valid            out  1                frame word valid
m_frm_ready            in   1                sink ready
m_frm_channel          out  4                channel of the frame
m_frm_data             out  16               data word (first transmitted bit in bit 15)
m_frm_first            out  1                first data word of a frame
m_frm_last             out  1                last data word of a frame
m_frm_sum_ok           out  1                on the last word: Fletcher-32 matched and the
                                             next sync word matched in the same polarity
                                             (section 6, frame close); 0 elsewhere
err_input              out  1                sticky: bad sample channel or rejected cfg write
err_overrun            out  1                sticky: a whole frame was dropped on overrun
err_clear              in   1                clears both sticky flags (a set in the same
                                             cycle wins)
lock                   out  CHANNELS         channel in LOCK
m_sts_valid            out  1                status record valid
m_sts_ready            in   1                status sink ready
m_sts_channel          out  4                channel of the record
m_sts_state            out  2                frame-sync state after the boundary (encoding
                                             of section 6: SCAN 0, CHECK 1, VERIFY 2, LOCK 3)
m_sts_sync_errs        out  6                sync-word bit errors at the boundary, counted
                                             against the polarity that matched (0 .. 32)
m_sts_polarity         out  1                data inversion after the boundary
m_sts_miss_count       out  4                consecutive misses after the boundary
m_sts_agc_gain         out  8                AGC gain code after the boundary sample (5.5)
m_sts_carrier_lock     out  1                carrier lock detector after that sample (5.7)
m_sts_dropped          out  8                records dropped (status FIFO full) since the
                                             previous record, saturating at 255
=====================  ===  ===============  ===================================================

The cycle latencies from a sample or cfg write to lock, err_input and err_overrun,
and from a frame's close to its first word on m_frm, are not specified; lock and each
flag follow an event of one kind by a fixed number of cycles.

Timing of a transfer on any of the three buses (s_smp shown; ``x`` marks the
cycles with a transfer)::

   clk          _/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_
   s_smp_valid  ___/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____
   s_smp_ready  ‾‾‾‾‾‾‾‾\_______/‾‾‾‾‾‾‾‾‾‾‾‾
   s_smp_data   ---< A  >< B         >< C >--
   transfer          x            x     x

A frame on m_frm (N = 3, sink stalls once)::

   m_frm_valid  ___/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____
   m_frm_ready  ‾‾‾‾‾‾‾‾‾‾\_____/‾‾‾‾‾‾‾‾‾‾
   m_frm_data   ---< w0 >< w1       >< w2>-
   m_frm_first  ___/‾‾‾‾\_______________
   m_frm_last   _________________/‾‾‾‾\_
   m_frm_sum_ok _________________/‾‾‾‾\_   (only when the frame closed good, section 6)

The words of one frame go out contiguously: after ``first``, no word of another
frame appears before ``last``.

4. Context pipeline
===================

4.1 Stages
----------

One sample enters per clock. Stages never stall: only the issue stage waits.
Every stage register bank loads only when the stage before it holds a valid
sample; banks that carry loop values load only for a strobe sample.

=====  ===============================================  ===========================  ==============================
stage  work                                             context read                 context written
=====  ===============================================  ===========================  ==============================
I      skid head: range, enable, cfg order, hazard      -                            -
P1     carrier phase advance, bit NCO, strobes          A (carrier, timing)          -
P2     quarter-wave table, fold sin and cos             -                            -
P3     mixer: two SMP_W x 12 multiplies, round          -                            -
P4     integrate and dump I and Q; bit sum; initial     B (integrators)              B (every sample)
       AGC code from the rate word
P5     AGC normalization of dumped sums                 C (AGC, gate, FLL, lock)     -
P6     Costas and FLL detectors, timing error, AGC      -                            -
       level, carrier and timing lock detectors
P7     carrier and timing PI filters, bit decision      -                            A (every sample),
                                                                                     C (strobe or restart)
P8     frame sync, word assembly, Fletcher-32, status   D (frame)                    D (bit or restart)
       record at a frame boundary
P9     frame buffer page control, write queue, status   -                            frame buffer control state,
       FIFO                                                                          status FIFO
=====  ===============================================  ===========================  ==============================

Partition A is read at P1 and written at P7, so a sample may enter P1 only when
no sample of its channel occupies P1 .. P6 (HAZARD_STAGES = 6). Two samples of
one channel are then at least seven cycles apart, and every read of every
partition sees the write of the channel's previous sample. The hazard window,
from a channel's first context read (P1) to its last context write (P8), is
8 cycles, inside the 12-cycle budget. A steady ADC multiplexer repeats a
channel every 16 cycles whatever CHANNELS is, so it never sees s_smp_ready low.

Settings are selected from the channel's store one stage before their use and
travel in that stage's bank, which keeps the settings multiplexers off the long
paths: the initial AGC code is computed at P4 (used at P5), the loop shifts are
selected at P6 (used by the P7 filters; the timing loop's proportional shift with its
gear, 5.9), the sync word and frame length at P7
(used at P8; P9 takes the frame length from P8 with the word event). A cfg write
applies only while its channel has no sample in P1 .. P9 (4.3), so the value is
the one the later stage would have selected.

There is no forwarding and the order across channels never changes. For every
channel, the outputs are identical to processing that channel's samples and cfg
writes one at a time in acceptance order (section 5 is that sequential
process); the interleaving and the stalls do not change any result.

4.2 Issue stage (usher_issue)
-----------------------------

A two-entry skid buffer takes s_smp; s_smp_ready is registered and high whenever
an entry is free after the clock edge, except after a clock edge with rst high
(Errors and reset). At the input, a sample with channel >=
CHANNELS is dropped and sets err_input, and a sample of a disabled channel is
dropped silently unless a cfg write is held or being taken in that cycle; a
dropped sample loads no skid entry. (This equals dropping them at the head: a cfg
accepted after a sample never applies before it.) Each cycle the oldest entry
(the head) is examined in this order:

1. a cfg write is held for this channel and the head was accepted in the same
   cycle as that cfg's handshake or later: wait, unless the write applies in this
   cycle (4.3). Then the head goes on to rule 2 as if the write had applied: with the
   written enable, and at rule 4 with the restart flag set. So a write never holds
   up the sample stream beyond the cycle in which it applies, and s_smp_ready
   drops only where a channel repeats within the pipeline depth, as the
   requirements allow.
2. channel disabled: removed silently; nothing else loads.
3. a sample of the channel occupies P1 .. P6: wait (hazard).
4. otherwise: enters P1 with the channel's restart flag, which is cleared (a
   head that enters P1 in the cycle its channel's write applies carries restart
   = 1; the flag that the apply sets is cleared one cycle later, when that sample
   sits in P1, as for any restart sample).

A sample accepted in the same cycle as a cfg handshake is ordered after that cfg.
The issue stage keeps the in-flight scoreboard (valid and channel of P1 .. P9)
and a before-count: the number of skid entries accepted before the held cfg.
These are the only reasons s_smp_ready drops: a full skid behind a waiting head.

4.3 Configuration (usher_cfg_store)
-----------------------------------

s_cfg enters a one-entry holding register; s_cfg_ready is registered and high
while the register is empty, except after a clock edge with rst high (Errors and
reset). At the handshake the write is checked:

===================================================  ======================================
write                                                result
===================================================  ======================================
channel >= CHANNELS                                  dropped, err_input set
enable = 0                                           held; applies as disable
enable = 1, 1 <= frame_len <= MAXLEN,                held; applies as enable with the new
BIT_RATE_MIN <= bit_rate <= BIT_RATE_MAX             settings
enable = 1, frame_len = 0 or > MAXLEN, or bit_rate   err_input set; held; applies as
outside [BIT_RATE_MIN, BIT_RATE_MAX], or a sync      disable (the channel is left disabled)
word that fails the sync-word check (below)
===================================================  ======================================

Sync-word check. For an offset k, let d_k = ``popcount(S[31-k:0] xor S[31:k])`` be
the number of the 32 - k overlapping bits in which the sync word S differs from itself
shifted by k bits (d_1 counts its transitions). A window k bits early or late holds
those 32 - k bits of S and k line bits, so it differs from S in d_k to d_k + k bits.
An enabling write is accepted only if, for every k = 1 .. SYNC_CHECK_OFFSETS (8)::

   SYNC_ERRS < d_k   and   d_k + k < 32 - SYNC_ERRS

Then no window 1 to 8 bits off can match S in either polarity, whatever the line bits
are. So a frame sync that slips by a bit of timing meets a miss at the next sync word
and the frame close (section 6) catches the frame, and SCAN cannot lock a few bits off
on the word's own pattern. This covers one timing slip per frame slot: a second slip that
undoes the first before the next sync word leaves the frame to Fletcher-32 alone. A word that fails would let a frame shifted by k bits, and
complemented after an inverted hit, close good, because Fletcher-32 still matches a
complemented frame and often a shifted one (a one-bit shift nearly doubles every word
modulo 65535); in the receiver model 0x33333333 (d_4 = 0) locked 4 bits off on a clean
line and delivered 250 of 1,267 frames marked good that were not the ones sent.
0x1ACFFC1D and 0xFE6B2840 pass at every SYNC_ERRS (smallest d_k for k <= 8: 11 and 9);
0x0000FFFF (d_1 = 1), 0x55555555 (d_1 + 1 = 32), 0x0F0F0F0F (d_8 = 0) and 0x33333333
fail at SYNC_ERRS >= 1 (the first only there; the others at every SYNC_ERRS); of random words, about 0.01 % fail at SYNC_ERRS = 2 and 16 % at 7. The check ends at 8
bits: timing slips are single bits (5.8), and a word whose pattern repeats only after 9
to 16 bits can lock that far off only if the k line bits before three sync words in a
row agree with it within SYNC_ERRS - d_k (about 2 % per frame for k = 12, d_k = 0); a
word should have low autocorrelation away from zero offset, as the standard ones do.

The held write applies in the first cycle in which its channel has no sample in
P1 .. P9 and the before-count is zero. Applying it, in one clock edge:

* writes the channel's settings (enable, bit_rate, five shifts, sync word,
  frame length) and sets its restart flag;
* releases the channel's frame-buffer page in FILL (a frame being filled, or one
  whose words are all in but whose slot has not closed: never committed) and
  clears its drop state;
* clears lock[c].

Committed frames of the channel still go out. Other channels are untouched.
Reset disables every channel and empties the holding register.

The restart flag is control state. It makes the channel's next sample use the
initial context of every partition (table in 4.4) instead of the stored one, and
is cleared in the cycle after that sample enters P1, while it sits in the P1 register
(4.2). Context itself is never reset.

4.4 Context partitions
----------------------

Each partition is a ``usher_ctx_rf`` instance: CHANNELS entries, one write port,
one combinational read port, a clock gate per entry; not reset.

=========  =====================  =============  ==============================  =====================
partition  field                  width          meaning                         initial value
=========  =====================  =============  ==============================  =====================
A          carrier_phase          PHASE_W        DCO phase for next sample       0
A          carrier_freq           FREQ_W signed  frequency integrator,           0
                                                 FREQ_FRAC = 8 fraction bits
A          bit_phase              PHASE_W        bit NCO phase                   0
A          bit_rate_adjust        RATE_W signed  rate integrator,                0
                                                 RATE_FRAC = 8 fraction bits
A          bit_second_half        1              the bit's mid strobe has        0
                                                 passed, its boundary not yet
                                                 (5.3)
B          acc_i, acc_q           ACC_W signed   current half-bit sums           0
B          first_half_i           ACC_W signed   first-half I sum of the         0
                                                 current bit
C          agc_code               8              AGC gain code                   see 5.5
                                                 {shift, mantissa step}
C          agc_average            18             averaged level, 6               AGC_AVG_INIT << 6
                                                 fraction bits
C          prev_abs_i             11             abs(norm_i) of the second       0
                                                 half of the previous bit
C          prev_norm_i,           12 signed      normalized sums of the          0
           prev_norm_q                           previous half-bit window
C          lock_average           16 signed      lock detector average,          0
                                                 4 fraction bits
C          carrier_lock           1              carrier lock detector           0
C          timing_average         TL_AVG_W = 10  timing lock detector average,   TL_INIT = 512
                                                 1023 = every bit split (5.9)
C          timing_lock            1              timing lock detector            0
D          fs_state               2              SCAN/CHECK/VERIFY/LOCK          SCAN
D          shift_reg              32             last 32 bits, after flip        0
D          polarity               1              data inversion                  0
D          bit_count              FRAME_CNT_W    bits since sync word end        0
D          miss_count             4              consecutive misses              0
D          sum1, sum2             16 each        Fletcher sums                   0
D          check_match            1              received checksum words         0
                                                 matched so far (section 6)
D          sync_seen              1              sync word seen off the          0
                                                 boundary in this LOCK slot
                                                 (section 6, False alignment)
D          suspect_count          SUSPECT_W = 2  consecutive suspect frames      0
=========  =====================  =============  ==============================  =====================

For 8 channels the context is 8 x 340 = 2,720 bits of flops (A 88, B 75, C 89,
D 88 bits per channel).

5. Datapath arithmetic (per sample, in this order)
==================================================

Notation: x is the sample (SMP_W bits, signed). Values read from the context (or
the initial values on restart) are the "current" ones; ``_next`` values are
written back and used by the channel's next sample. W is the channel's
bit_rate setting. All products and sums are exact (wide enough); the only
wrap-around is the modulo 2^PHASE_W of the phase accumulators.

5.1 Carrier DCO (usher_dco)
---------------------------

The table holds a quarter sine wave with a half-entry offset, so folding is
exact for both sin and cos::

   Q = 2^(DCO_TABLE_W - 2)                            (256 entries)
   T[i] = round(2047 * sin((i + 0.5) * pi / (2 * Q)))   i = 0 .. Q-1, round half away from zero

The table is computed at elaboration by a constant function in integer
arithmetic (no generated file, no $readmem). The lookup address is
``a = carrier_phase[PHASE_W-1 : PHASE_W-DCO_TABLE_W]``, quadrant ``q = a[top 2
bits]``, index ``i = a[low DCO_TABLE_W-2 bits]``, ``j = Q - 1 - i``:

========  ===========  ===========
quadrant  dco_sin      dco_cos
========  ===========  ===========
0         +T[i]        +T[j]
1         +T[j]        -T[i]
2         -T[i]        -T[j]
3         -T[j]        +T[i]
========  ===========  ===========

The DCO thus represents sin and cos of ``2*pi*(a + 0.5)/2^DCO_TABLE_W``. Phase
advance, every sample::

   carrier_phase_advanced = (carrier_phase + CARRIER_INC + (carrier_freq >>> 8)) mod 2^PHASE_W

5.2 Mixer (usher_mixer)
-----------------------

::

   mix_i = min((x * dco_cos + 1024) >>> 11, 2^(SMP_W-1) - 1)
   mix_q = min((-(x * dco_sin) + 1024) >>> 11, 2^(SMP_W-1) - 1)

The products are exact (SMP_W + 12 bits); the negation is applied to the exact
product before rounding. Before the limit both results lie in [-2^(SMP_W-1),
2^(SMP_W-1)] (abs(dco) <= 2047 < 2^11). The one value outside SMP_W bits is
+2^(SMP_W-1): with x = -2^(SMP_W-1) the rounding offset lifts x * dco / 2^11 to it
when abs(dco) is close to 2047 and SMP_W < 12 (at SMP_W = 8 every abs(dco) >= 2040; at
SMP_W = 12 and above x * 2047 / 2^11 = 2^(SMP_W-1) - 2^(SMP_W-12) stays below it). It is limited to 2^(SMP_W-1) - 1, a one-LSB saturation that only widths
below the default can reach; the lower end needs none.

5.3 Bit NCO (usher_bit_nco)
---------------------------

::

   bit_sum   = bit_phase + W + (bit_rate_adjust >>> 8)        (PHASE_W + 1 bits, >= 0)
   boundary  = bit_sum[PHASE_W]                               (carry: end of a bit)
   mid       = !bit_second_half && !bit_phase[PHASE_W-1] && bit_sum[PHASE_W-1]
                                                              (crossing the half bit)
   bit_phase_advanced       = bit_sum mod 2^PHASE_W
   bit_second_half_advanced = mid ? 1 : boundary ? 0 : bit_second_half

The increment is below 2^(PHASE_W-1), so at most one strobe per sample. The
sample that makes the crossing is the last sample of its half-bit window. A
"strobe" is ``mid or boundary``. The first half of a bit is the window that ends
at ``mid``, the second half the one that ends at ``boundary``.

``bit_second_half`` is set by the mid strobe and cleared by the boundary. It lets
the timing loop retard the NCO at mid (5.8): a step may put the phase back below the
half turn, and the flag keeps that second crossing from being a second mid, so the
second half of the bit simply lasts longer. Both values are written with partition A
on every sample (``bit_second_half_next = bit_second_half_advanced``). With the flag
set and the phase below the half turn the bit has been retarded: its next strobe is
the boundary, which clears the flag.

5.4 Integrate and dump (usher_integrator)
-----------------------------------------

::

   sum_i = acc_i + mix_i ;  sum_q = acc_q + mix_q            (ACC_W bits)
   strobe:      dump_i = sum_i, dump_q = sum_q, acc_i_next = 0, acc_q_next = 0
   no strobe:   acc_i_next = sum_i, acc_q_next = sum_q
   mid:         first_half_i_next = sum_i         (else first_half_i unchanged)
   boundary:    bit_sum = first_half_i + sum_i    (ACC_W + 1 bits)

With the rate clamp a first half window is at most ceil(2^(PHASE_W-1) /
(BIT_RATE_MIN - 512 * 2^(PHASE_W-24))) = 2,951 samples and a second half window,
which a retarding step at mid can lengthen to a whole turn of the phase (5.8), at
most 5,902. ACC_W holds 8,191 full-scale products (2^(SMP_W-1) x 8191 <
2^(ACC_W-1)) and bit_sum 16,383, so the sums never overflow.

5.5 AGC (usher_agc)
-------------------

The gain is a code ``agc_code`` of AGC_CODE_W = 8 bits: ``shift = agc_code[7:3]``
(a barrel right shift) and ``mant = 15 - agc_code[2:0]`` (a mantissa of 8 .. 15,
applied by shift and add: ``8x + 4x·mant[2] + 2x·mant[1] + x·mant[0]``, no
multiplier). One code step lowers the gain by 15/14 .. 9/8, and from code 8s + 7
to 8s + 8 by 16/15: every step is 1.03 dB or less (9/8 is 1.023 dB). Code 8s + 7 is
the gain of the former shift-only AGC at shift s.

On a strobe, normalization with the current code::

   norm_i = sat(((dump_i * mant) <<< 1) >>> shift)     sat: clamp to [-2047, +2047]
   norm_q = sat(((dump_q * mant) <<< 1) >>> shift)

The scaled product is exact (ACC_W + 5 bits). Level and code update, for the
channel's next window; ``gear`` is AGC_AVG_SHIFT_TRACK (6) while the channel's
carrier_lock (the value read with partition C) is 1, else AGC_AVG_SHIFT_ACQ (3)::

   level   = |norm_i| + |norm_q|                                    (0 .. 4094)
   avg     = agc_average + (((level << 6) - agc_average) >>> gear)  (signed difference)
   avg > (AGC_HIGH << 6) and agc_code < AGC_CODE_MAX:  agc_code_next = agc_code + 1,
                                                       agc_average_next = AGC_AVG_INIT << 6
   avg < (AGC_LOW << 6) and agc_code > 0:              agc_code_next = agc_code - 1,
                                                       agc_average_next = AGC_AVG_INIT << 6
   otherwise:                                          agc_code_next = agc_code,
                                                       agc_average_next = avg

AGC_CODE_MAX = 8 AGC_SHIFT_MAX + 7. The average stays in [0, 4094 << 6]: it moves a
2^-gear part of the way towards a level in that range.

Band and hysteresis. AGC_LOW = 800 and AGC_HIGH = 1100 (2.77 dB apart) keep M^2,
and so the gain of the I-times-Q detector, within a factor of 1.9 in steady state;
the band is wider than two code steps (2.05 dB at most), so a step from just outside
one edge lands inside the band, 0.7 dB or more from the other edge. After every step
the average restarts from the band's centre AGC_AVG_INIT = 940, which is the hold-off:
the next step needs the average to travel from the centre to an edge again. In
acquisition (carrier not locked) the fast gear follows a level error within a few half
bits; once the carrier is locked the slow gear averages about 64 half bits, which cuts
the noise of the average at 12 dB Eb/N0 to about 0.2 dB, far inside the 1.3 to 1.4 dB
from the centre to an edge.

Measured (``make test``): after the 256-bit budget at 12 dB the RTL made no gain step
at 1 kbit/s (three channels, 1,044 bits each), none at 8 kbit/s (two channels, 10,144
bits each) and one in the two 64 kbit/s channels (82,944 bits each; 0.01 per 1,000
bits on the -200 Hz channel; loop_agc_steps, limit one per 1,000 bits); the model
(model_loop_agc_steps, 12 links of 4,000 bits per rate) made 0, 3 and 0 steps in
44,925 bits at 1, 8 and 64 kbit/s, 0, 0.07 and 0 per 1,000 bits. The
former shift-only AGC (factor-2 steps, band 512 to 1280) made 50 steps in the 25,344
bits after the budget of a 64 kbit/s, -200 Hz channel of loop_acquisition.

Initial code (restart), from the bit-rate word: with ``msb(W)`` the index of the
highest set bit of W::

   agc_code_initial = clamp(8 (AGC_INIT_BASE - msb(W)) + AGC_INIT_OFFSET, 0, AGC_CODE_MAX)

With AGC_INIT_OFFSET = 7 this is the former initial shift; it puts a half-scale
input within one octave of the band at every rate, and the fast gear closes the rest
(within 46 bit periods at 12 dB; 40 dB below that level the carrier still settles
within 97 to 238 bit periods at the five table rates in the model study,
``loop_study.py study``, and the timing within 108 to 126 bit periods).

5.6 Costas loop and frequency aid (usher_costas_loop, usher_fll)
-----------------------------------------------------------------

On a strobe (both mid and boundary), with ``prev_norm_i``, ``prev_norm_q`` the
normalized sums of the channel's previous window (partition C)::

   phase_error = norm_i * norm_q                                             (PD_W = 23 bits)
   cross       = prev_norm_i * norm_q - norm_i * prev_norm_q                 (FLL_W = 24 bits)
   dot         = prev_norm_i * norm_i + prev_norm_q * norm_q
   fll_error   = (dot >= 0) ? cross : -cross                                 (FLL_W bits)
   prev_norm_i_next = norm_i ;  prev_norm_q_next = norm_q

   carrier_step      = (phase_error <<< CARRIER_PD_SHIFT) >>> carrier_kp
   carrier_freq_step = (phase_error <<< CARRIER_PD_SHIFT) >>> (carrier_ki + 4)
   fll_step          = carrier_lock ? 0 : (fll_error <<< CARRIER_PD_SHIFT) >>> (carrier_kf + 4)
   carrier_phase_next = (carrier_phase_advanced + carrier_step) mod 2^PHASE_W
   carrier_freq_next  = clamp(carrier_freq + carrier_freq_step + fll_step,
                              -FREQ_LIMIT, +FREQ_LIMIT)

``carrier_lock`` is the value read with partition C (before this sample's update).
Without a strobe: ``carrier_phase_next = carrier_phase_advanced``,
``carrier_freq_next = carrier_freq`` and partition C is not written. The sum of the
three frequency terms is exact (FREQ_W + 8 bits) before the clamp.

The I-times-Q detector on half-bit sums is data independent (both arms carry the
same data sign) and equals M^2/2 sin(2 phi) for arm amplitude M and phase error phi
(positive when the input leads the DCO), so positive errors advance the DCO. The
proportional path is a phase step, the integral path a frequency; FREQ_LIMIT
(305 Hz) covers the +-200 Hz offset with margin and stays clear of the false-lock
offsets at +-Rb/2 (500 Hz at 1 kbit/s).

The frequency aid is a cross-product discriminator: for two windows whose centres
are Nh samples apart, ``cross = M^2 d1 d2 sin(dphi)`` and ``dot = M^2 d1 d2
cos(dphi)``, where dphi is the phase the input turned against the DCO between them
and d1, d2 the data signs; the sign of dot cancels d1 d2, so a data transition does
not flip the error. It is unambiguous for ``|dphi| < 90`` degrees, which holds at 1 kbit/s
and 200 Hz (36 degrees per half bit). It drives the frequency integrator while the
carrier is not locked (an FLL-assisted PLL); once the lock detector asserts, only the
Costas PI loop acts, and the FLL's noise leaves the tracking loop.

5.7 Carrier lock detector (usher_carrier_lock)
----------------------------------------------

On a strobe::

   metric              = |norm_i| - |norm_q|                                (13 bits signed)
   lock_average_next   = lock_average + (((metric <<< 4) - lock_average) >>> CL_AVG_SHIFT)
   carrier_lock_next   = carrier_lock ? (lock_average_next >= (CL_OFF << 4))
                                      : (lock_average_next >= (CL_ON << 4))

CL_AVG_SHIFT = 4 (about 16 half bits), CL_ON = 384, CL_OFF = 128. Locked, the
I arm carries most of the normalized level (about 940) and Q only noise, so the
average sits far above CL_ON at 12 dB (about 700); a rotating phase spreads the level
evenly between the arms and the average goes to zero. The two thresholds are the
hysteresis. At 6 dB the locked average falls to about 0.6 M (about 400) with a noise
of about 70, which is why CL_OFF sits well below CL_ON: with CL_OFF = 192 the
detector dropped 417 times in 158,000 bits at 64 kbit/s and 6 dB, each drop putting
the frequency aid and the fast AGC gear back into the loop (BER loss 0.52 dB), with
128 it drops 27 times (0.44 dB; model_loop_ber, ``loop_study.py ber --set
CL_OFF=192``); at 12 dB it did not drop after the budget in any model or RTL run. A
32-half-bit average (CL_AVG_SHIFT = 5) removed the last drops at 6 dB at about the
same BER (0.44, 0.31 and 0.38 dB at 6, 7 and 8 dB, against 0.44, 0.33 and 0.38;
``loop_study.py ber --set CL_AVG_SHIFT=5``), but the detector set 13 bit periods
later at 1 kbit/s (mean 68 against 55 of 40 links, ``loop_study.py acquisition_1k
--set CL_AVG_SHIFT=5``), so the average stays at 16 half bits. The detector steers
the frequency aid (5.6) and the AGC gear (5.5), and is exported in the status records.

5.8 Bit synchronizer (usher_bit_sync)
-------------------------------------

Early-late gate on the two half-bit gates either side of the estimated bit
boundary. On ``mid``::

   abs_i            = |norm_i|                                    (ABS_W = 11 bits)
   timing_error     = abs_i - prev_abs_i                          (TED_W = 13 bits signed)
   bit_step         = (timing_error <<< TED_SHIFT) >>> bit_kp_gear   (5.9)
   bit_rate_step    = (timing_error <<< TED_SHIFT) >>> bit_ki
   bit_phase_next   = clamp(bit_phase_advanced + bit_step, 0, 2^PHASE_W - 1)
   bit_rate_adjust_next = clamp(bit_rate_adjust + bit_rate_step, -RATE_LIMIT, +RATE_LIMIT)

The error is abs(half after the estimated boundary) minus abs(half before it): when
the estimate is late, the half before it spills into the next bit and loses
magnitude on a transition, so the error is positive and the NCO is advanced; when
it is early the error is negative and the NCO is retarded. At mid the phase has
just crossed the half turn, so the step moves the coming boundary by up to half a
bit either way: an advance shortens the second half of the bit, a retard puts the
phase back below the half turn and lengthens it (``bit_second_half``, 5.3, keeps
the second crossing from being a mid). The clamp to the phase register's range
keeps the boundary of this bit after the mid and before the next bit's mid, so a
step never repeats or skips a strobe. In a channel only its upper bound acts: at mid
bit_phase_advanced is at least 2^(PHASE_W-1) and a step retards by at most
2047 x 2^TED_SHIFT (bit_kp_gear = 0) = 2^(PHASE_W-1) - 2^(PHASE_W-12), so the phase stays at or above
2^(PHASE_W-12); the lower bound keeps the unit's result defined for any input. On
``boundary``::

   prev_abs_i_next = |norm_i|
   bit_decision    = (bit_sum >= 0)            (1 for a bit sum of zero or more)
   bit_phase_next  = bit_phase_advanced ;  bit_rate_adjust_next = bit_rate_adjust

Without a strobe the timing values pass unchanged (bit_phase_next =
bit_phase_advanced). The decision uses the raw sums, not the normalized ones.

5.9 Timing lock detector and gear (usher_timing_lock)
-----------------------------------------------------

The early-late error of 5.8 is zero on average not only at the bit edge but also half
a bit away from it, where the estimated boundary sits in the middle of a line bit and
both gates lie inside one bit. That null is unstable, but near it the loop moves away
only as fast as its proportional gain and the noise push it: with the narrow 64 kbit/s
row (K1 = 0.024, 5.10) a link that starts there can stay for hundreds of bit periods.
The timing lock detector tells the two points apart, and while it reports the timing
unlocked the proportional step is four times as large (TL_GEAR_SHIFT = 2 shifts less):
the wide gear pulls in, the narrow row tracks and sets the BER.

On ``boundary``::

   split                = norm_i[NORM_W-1] xor prev_norm_i[NORM_W-1]
   split_level          = split ? TL_FULL : 0                          (TL_FULL = 2^TL_AVG_W - 1)
   timing_average_next  = timing_average + ((split_level - timing_average) >>> TL_AVG_SHIFT)
   timing_lock_next     = timing_lock ? (timing_average_next < TL_OFF)
                                      : (timing_average_next < TL_ON)

On ``mid`` and without a strobe both values pass unchanged. At mid::

   bit_kp_gear          = timing_lock ? bit_kp : max(bit_kp - TL_GEAR_SHIFT, 0)

with timing_lock as read with partition C (the update of a boundary acts from the next
mid on). TL_AVG_W = 10, TL_AVG_SHIFT = 5 (about 32 bits), TL_ON = 128 (1/8), TL_OFF
= 256 (1/4), TL_INIT = 512 (1/2), TL_GEAR_SHIFT = 2; the average stays in 0 .. 1023 (a step of at most
1/32 of the distance to 0 or TL_FULL, rounded towards minus infinity, ends at 0 after
a run of unsplit bits).

At a boundary ``prev_norm_i`` holds the first half of the bit, because the strobes
alternate mid, boundary (5.3), so ``split`` says that the bit's two half-bit gates
have opposite signs. With the estimated boundary within a quarter bit of the bit edge
each gate lies mostly in one line bit and the two agree but for noise: a half-bit gate
has the sign error probability of BPSK at Eb/N0 - 3 dB, so the split fraction is
about 2 x 2.3 % at 6 dB and 0.007 % at 12 dB. More than a quarter bit off, one gate
lies mostly in the next line bit, so every transition splits the bit: the fraction
is the transition density, about 1/2. The average estimates that fraction; TL_INIT =
1/2 makes a restarted channel start unlocked, in the wide gear. The thresholds are
the hysteresis: a tracking loop that meets a burst of noise does not leave the narrow
gear unless the average passes 1/4, and leaving it only widens the proportional step,
so a false unlock adds timing jitter for a few tens of bits.

The integral shift keeps bit_ki in both gears, so the rate estimate carries over the
gear change without a step; bit_kp = 0 has no wider gear and bit_kp = 1 one shift
wider. The wide gear multiplies K1 by four (5.10); every row stays inside the stable
region with it (the largest is K1 = 0.20 to 0.27 over the AGC band at bit_kp = 1, the
wide gear of the rows with bit_kp = 3, against the bound 2 - K2/2).

Measured in the model. model_loop_lock_64k runs 4,000 framed links at 64 kbit/s with
the timing phase between 0.45 and 0.55 bit (amplitude 150 to 600 LSB, +-200 Hz,
12 dB, N = 1 to 4, 0 to 300 random lead bits): every link reaches LOCK within 256 bit
periods plus three frames of the enable (median 0.69 of its budget; worst 491.6 of
496 bit periods, 0.99, on a link with N = 1 and 300 lead bits, whose first sync word
ends at bit 332, so that LOCK two frames later is the earliest the frame synchronizer
allows). A gear of one shift leaves one link after its budget (551.4 of 544 bit
periods; ``loop_study.py lock_64k --set TL_GEAR_SHIFT=1``): its strobe stays near the
null in the wide gear past its first sync word. The wide
gear at the first mid only leaves 18 (worst 728.5 of 640; ``--set TL_INIT=0 --set
TL_OFF=2048``). In model_loop_ber the detector does not leave lock after the budget at
6, 7 or 8 dB, so the narrow row alone sets the BER.

5.10 Loop settings and stability
--------------------------------

Linear model, per update (one update per half bit for the carrier, one per bit
for the timing loop), with the arm amplitude M inside the AGC band, Nh = 2^(PHASE_W-1)/W samples per
half bit and Ns = 2 Nh per bit::

   carrier:  K1 = 2 pi M^2 2^CARRIER_PD_SHIFT / 2^(PHASE_W + kp)
             K2 = 2 pi M^2 Nh / 2^(PHASE_W + FREQ_FRAC + ki)
   timing:   K1 = D 4 M 2^TED_SHIFT / 2^(PHASE_W + kp)       (D = transition density, 1/2)
             K2 = D 4 M 2^TED_SHIFT Ns / 2^(PHASE_W + RATE_FRAC + ki)

   phase error recursion: e[n+1] = e[n] - K1 e[n] - K2 sum(e[0..n]) + offset per update
   second order: K1 = 2 zeta wn T,  K2 = (wn T)^2

The loop is stable for 0 < K2 < K1 < 2 - K2/2 (Jury criterion of the second
order recursion). The AGC keeps M^2 within a factor 1.9 (band 800 to 1100), so
the loop gains vary by less than that and the settings sit in the middle of the
stable region. The frequency aid, while the carrier is unlocked, is a first-order
frequency loop with gain per update::

   FLL:      alpha = 2 pi M^2 Nh 2^CARRIER_PD_SHIFT / 2^(PHASE_W + FREQ_FRAC + kf + 4)

stable for 0 < alpha < 2; the settings put alpha at 0.3 to 0.55 over the AGC band
where the half-bit rotation of a 200 Hz offset is large (1 to 8 kbit/s). At 32 and
64 kbit/s kf = 0, the largest gain the shift allows, still gives only alpha = 0.07 to
0.14 and 0.04 to 0.07: there the Costas loop pulls in alone (200 Hz is 2.3 and 1.2
degrees per update) and the aid only helps a little. The frequency offset per
update grows with the half-bit length (200 Hz is 0.1 cycle per half bit at
1 kbit/s, 0.0016 at 64 kbit/s), which is why the low rates need the wider
carrier loop.

Settings (cfg shifts) used by the tests:

=============  ========  ==========  ==========  ==========  ======  ======
bit rate       Ns        carrier_kp  carrier_ki  carrier_kf  bit_kp  bit_ki
=============  ========  ==========  ==========  ==========  ======  ======
1 kbit/s       5000      3           5           3           3       13
2 kbit/s       2500      3           4           2           3       13
8 kbit/s       625       3           4           0           3       11
32 kbit/s      156       4           4           0           3       9
64 kbit/s      78        6           6           0           4       10
=============  ========  ==========  ==========  ==========  ======  ======

From 2 to 32 kbit/s the timing rows keep log2(Ns) - bit_ki constant, so K2 of the
timing loop is the same at every rate: with M about 800, K1 = 0.049 and K2 =
0.00047 per bit, zeta = K1 / (2 sqrt(K2)) = 1.1. These integral shifts are one step
larger than the first table's (K2 0.00093, zeta 0.8); the acquisition runs do not tell
the two rows apart: at 8 kbit/s no link of 40 settles its timing after the budget at 12 dB with
either row (worst 129.7 and 132.7 bit periods; ``loop_study.py acquisition --rate
8000``, with ``--row 8000:3,4,0,3,10`` for the former row), and at 2 kbit/s none either
(worst 77.1 and 87.5; ``--rate 2000``, with ``--row 2000:3,4,2,3,12``). At 1 kbit/s
bit_ki = 13 (zeta 0.8): in model_loop_acquisition_1k (40 links at +-200 Hz, 12 dB)
the carrier settles within 80.6 bit periods (median 48.5) with no slip, and the
timing of every link settles within the budget (worst 94.5 bit periods); with
bit_ki = 12 2 links settle after it (worst 512.2), and with 14 none (worst 93.5,
carrier worst 72.1; ``--row 1000:3,5,3,3,12``, ``--row 1000:3,5,3,3,14``), so on
these runs 14 settles the timing as well as 13; both meet every figure of this section,
and the row keeps 13.

LOCK from any timing phase. A timing phase near half a bit puts the estimated
boundary near the unstable null of the early-late detector, where the loop moves away
only slowly and the rate integrator winds up on the way; the wide gear (5.9) shortens
that pull-in, and the retarding half of the step (5.8) brings the strobe back once it
passes the bit edge. model_loop_lock_1k runs 800 framed links at 1 kbit/s with the
timing phase between 0.5 and 0.6 bit (amplitude 20 to 68 LSB, +-200 Hz, 12 dB, N = 1 to
4, 0 to 300 random lead bits): every link reaches LOCK within 256 bit periods plus three
frames of the enable (median 0.67 of its budget; worst 487.5 bit periods of 496, on a
link with 296 lead bits and N = 1, whose first sync word ends at bit 328, so that LOCK
two frames later is the earliest the frame synchronizer allows). model_loop_lock_64k
does the same at 64 kbit/s, the row with the narrowest timing loop, from within 0.05 bit
of half a bit (5.9). top_timing_pullin_1k and top_timing_pullin_64k run seven and eight
such channels through the RTL.

Timing loop under noise. A step at mid moves the coming boundary by up to half a bit
either way (5.8), so noise steps of both signs act in full and the rate integrator does
not have to balance cut steps: the timing wanders only by the noise of a symmetric
second-order loop. In the study at 12 dB (``loop_study.py study``, 16 links of 600 bits
per rate) the timing RMS after the budget is at most 0.044, 0.056, 0.037, 0.043 and
0.037 bit at 1, 2, 8, 32 and 64 kbit/s, and in its long runs (4 links each of 2,000,
3,000, 8,000, 20,000 and 20,000 bits) 0.037, 0.031, 0.033, 0.034 and 0.023 bit. No
link slipped a bit, the 1 kbit/s long runs included (their timing settles within
90.4 bit periods), and after the budget the 16-bit timing window of these runs stayed
inside the 1/8-bit band on every link but one: a 32 kbit/s 20,000-bit link whose
window left the band once late in the run (timing settle figure 16,674 bit periods),
without a slip or a bit error.

At 64 kbit/s a 200 Hz offset is only 0.56 degree per update, so the carrier loop is
two proportional steps narrower than at 32 kbit/s (kp = 6, ki = 6: K1 = 0.06, K2 =
0.00057, zeta 1.25 with M about 800). The first table's kp = 4, ki = 3 let the
frequency estimate wander 25 Hz RMS (BER about 0.75 dB from theory at 6 to 8 dB, make
test, ber_64k); kp = 6, ki = 5 with the fine-step AGC still 17.0 Hz RMS, and in 6,000-bit model runs
its 16-bit window mean peaked at 56.5 Hz, beyond the 50 Hz settle band, so that 10
links of 40 counted as settled only after the budget, the worst after 5,110.9 bit periods;
ki = 6 halves the RMS (8.5 Hz, peak 29.2 Hz) and settles within 181.4 bit periods
(median 106.9; ``loop_study.py acquisition --rate 64000 --bits 6000``, with ``--row
64000:6,5,0,4,10`` for ki = 5).
The timing row at 64 kbit/s is one proportional and two integral steps narrower than
the rule above (K1 = 0.024, K2 = 0.00012, zeta 1.1): its timing jitter dominated the
implementation loss. In the model at 6, 7 and 8 dB (model_loop_ber, 8 links of 20,000
bits) the loss is 0.44, 0.33 and 0.38 dB, timing RMS 0.042 to 0.034 bit (through the
RTL 0.44, 0.49 and 0.29 dB, make test, ber_64k); with the first
table's bit_kp = 3, bit_ki = 7 it is 0.82, 0.67 and 0.77 dB (``loop_study.py ber --row
64000:6,5,0,3,7``), and bit_kp = 3 with bit_ki = 10 gives 0.62, 0.55 and 0.51 dB,
above the 0.5 dB goal (``--row 64000:6,6,0,3,10``), which is why the row keeps the
narrow step and the wide gear (5.9) does the pull-in. bit_kp = 5 and
bit_ki = 10 give 0.38, 0.28 and 0.28 dB (``--row 64000:6,6,0,5,10``) and settle within
the budget (worst timing 119.4 bit periods in 600-bit runs, 131.4 in 6,000-bit runs),
but their wide gear of shift 3 leaves one link of model_loop_lock_64k after its budget
(551.4 of 544; ``loop_study.py lock_64k --row 64000:6,6,0,5,10``), as the one-shift
gear does for bit_kp = 4. The row above leaves none after the budget in the
acquisition runs (worst timing 79.4 bit periods; none of 40 in 6,000-bit runs either,
worst 107.4).

The narrower 64 kbit/s loops widen the spread of the acquisition figures between noise
seeds: loop_level_sweep's check that every level settles within 64 bit periods of the
80 LSB channel fails (every level locks and keeps its AGC band), and the model meets it
in none of 12 seed sets (``loop_study.py level_sweep``), nor with the first table's row
(``--row 64000:6,5,0,3,7``); only the wide row 6, 5, 12, 3, 9 (frequency aid off) met it
in 3 of 12, at 0.64, 0.55 and 0.58 dB of BER loss (``--row 64000:6,5,12,3,9``, with
``loop_study.py ber`` for the loss). The requirements' figures (acquisition, BER)
decided the row.

For another rate, use the row with the nearest Ns on a log scale. The stability
sweep and the acquisition figures of these settings are measured by ``make
test`` (loop tests and model loop checks, doc/verification_loops.rst) and reported in
the README with that target named.

6. Frame synchronization (usher_frame_sync, usher_fletcher)
===========================================================

A frame on the line is the sync word, N data words, then the Fletcher-32 words
sum2 and sum1: L = 16 (N + 4) bits, most significant bit of each field first.
On each bit_decision (a boundary sample)::

   d = bit_decision xor polarity
   shift_reg_next = {shift_reg[30:0], d}
   errs = popcount(shift_reg_next xor sync_word)

=========  ============================================  ===============================================
state      event                                         next
=========  ============================================  ===============================================
SCAN       every bit: errs <= SYNC_ERRS                  CHECK; bit_count = 0
SCAN       every bit: errs >= 32 - SYNC_ERRS             CHECK; polarity flips; bit_count = 0
CHECK      boundary (bit_count + 1 = L): errs <= E       VERIFY
CHECK      boundary: otherwise                           SCAN
VERIFY     boundary: errs <= E                           LOCK; miss_count = 0
VERIFY     boundary: otherwise                           SCAN
LOCK       boundary: suspect, suspect_count + 1 =        SCAN; miss_count = 0 (false alignment, below;
           FALSE_LOCK_FRAMES                             before every other LOCK row)
LOCK       boundary: errs <= E                           LOCK; miss_count = 0
LOCK       boundary: errs >= 32 - E                      LOCK; polarity flips; miss_count = 0 (a hit)
LOCK       boundary: miss, miss_count + 1 < MISS_LIMIT   LOCK; miss_count + 1
LOCK       boundary: miss, miss_count + 1 = MISS_LIMIT   SCAN; miss_count = 0
=========  ============================================  ===============================================

(E = SYNC_ERRS; FALSE_LOCK_FRAMES = 4, a constant of ``rtl/usher_defs.vh``.) A *frame boundary* is a bit with fs_state (before the bit) in
CHECK, VERIFY or LOCK and ``bit_count + 1 = L``; it also marks every fall back to
SCAN from those states. At a frame boundary the matched-polarity error count is
``sync_errors = 32 - errs`` when fs_state = LOCK and errs >= 32 - E (an inverted
hit), else ``errs`` (0 .. 32, SYNC_ERR_W = 6 bits).

In CHECK, VERIFY and LOCK the bit counter counts every bit:
``bit_count_next = bit_count + 1``, and at the boundary (``bit_count + 1 = L``)
it returns to 0. In SCAN it stays 0. An inverted match in SCAN resolves the
180 degree ambiguity of the Costas loop; in LOCK it follows a cycle slip.

False alignment. A payload is user data, and a 32-bit field of it may equal the sync
word (a constant field, an identifier, a counter that stops) at the same place in
every frame. SCAN can meet such a copy before the true word, and CHECK and VERIFY
find it again one frame later each, so the channel locks on a false boundary. There
the sync word keeps matching, so MISS_LIMIT never ends the LOCK, while every frame
fails Fletcher-32 and the true sync word passes once per slot at another bit. Two
context fields track this (both 0 outside LOCK)::

   seen_here     = (errs <= E) or (errs >= 32 - E)     the sync word, either polarity,
                                                        at this bit
   sync_seen     LOCK, not a boundary:  sync_seen_next = sync_seen or seen_here
                 a boundary, and SCAN, CHECK, VERIFY:   sync_seen_next = 0
   suspect       = not check_match and sync_seen       at a LOCK boundary, from the
                                                        context before the bit
   suspect_count LOCK boundary, suspect:                suspect_count + 1
                 LOCK boundary, not suspect:            0
                 LOCK, not a boundary:                  unchanged
                 every other case (SCAN, CHECK, VERIFY,
                 and the two rows that leave LOCK):     0

A frame is *suspect* when its checksum failed and the sync word also appeared,
with at most E errors in either polarity, at some bit of its slot other than the
boundary. FALSE_LOCK_FRAMES = 4 consecutive suspect frames end the LOCK: the
channel returns to SCAN at that boundary, with miss_count = 0, before the rows that
judge the sync word there; the frame of that slot closes with sum_ok low (its
checksum failed). SCAN resumes with the next bit, and from a false
boundary the next match on the line is the true sync word.

The rule needs both signs because each alone also marks a true alignment. A
checksum failure alone is noise: at 6 dB Eb/N0 about 87 % of 32-word frames fail
(receiver model, ``model_loop_false_lock``),
and at 256 words nearly all do, so a count of failed frames alone would drop a true
LOCK at the BER points, and frames that a later decoder can still correct (the
requirements' Reed-Solomon companion) would be lost. An off-boundary match alone
is a copy in the payload of a true alignment, which passes its checksum on a good
line. On a random payload an off-boundary match has a probability of about 2.5e-7 per bit
(529 of 2^32 words in each polarity), 1.4e-4 for a 32-word slot: four suspect frames in
a row on a true alignment do not occur. (The figure is that of random data; the windows
9 to 31 bits after a boundary hold part of the word just judged, those 9 to 31 bits
before the next boundary part of the next word, and the
sync-word check at cfg covers its self-matches at 1 to 8 bits only, so a word that
matches itself further off is seen there more often. The standard words 0x1ACFFC1D
and 0xFE6B2840 match themselves within E = 2 only where ten or fewer bits overlap, so
such windows are mostly new data.) The margin belongs to small SYNC_ERRS: at
SYNC_ERRS = 7 a random window matches with about 2.1e-3 per bit, so about 70 % of the
failed 32-word frames are suspect, and four failed checksums in a row, which only a
poor line gives, end a true LOCK there too. A true alignment whose payload carries the
sync word at a fixed place has every failed frame suspect, at any SYNC_ERRS: on a poor
line four failed frames in a row end that LOCK, and SCAN, resuming after its boundary,
meets the copy first, so about nine frame slots pass without a good frame before the
LOCK on the true boundary returns. The count starts over at every frame
that is not suspect, so one good frame ends the case. After a timing slip the word
lies one bit off the boundary, a miss and a suspect frame at once; MISS_LIMIT = 3
(the default) then ends the LOCK first, MISS_LIMIT = 4 at the same boundary, and a
larger MISS_LIMIT after the fourth such frame.

At an exit whose boundary word matched inverted, sync_errors is still counted
against the inverted word (32 - errs, the inverted-hit formula above), while the
polarity stays as it was: the status record then shows the low count of the word
that was seen beside the unflipped polarity and state SCAN.

Recovery. Once the true sync word arrives with at most E errors in every frame, a
false LOCK ends at the close of the fourth LOCK slot that saw it; SCAN then meets
the true word within one frame (L bits) and CHECK and VERIFY take one frame each,
so the channel is in LOCK on the true boundary at most 7 frames (7 L bit periods)
after the start of the first such slot. A false candidate still in CHECK or VERIFY
when the true word first passes goes on to LOCK first (the copy matches): at most
9 frames from there. On a clean line a false LOCK therefore costs at most 7 frames
beyond the acquisition budget of use case 2 (256 bit periods and 3 frames). The
same holds for a copy of the inverted word, which SCAN takes as an inverted match.

Word events (only in LOCK, between boundaries): when ``c = bit_count + 1`` is a
multiple of 16 and ``c <= 16 (N + 2)``, word ``k = c/16 - 1`` is complete and
equals ``shift_reg_next[15:0]``. Word k < N is data word k; k = N is the
received sum2, k = N + 1 the received sum1 (the end of the frame). Nothing is
delivered in SCAN, CHECK or VERIFY; every frame slot that starts in LOCK is
delivered, including slots whose sync word was missed while the channel stayed
in LOCK (flywheel). ``lock[c]`` is high exactly while fs_state = LOCK.

Fletcher-32 over the data words (sums from 0 at k = 0)::

   m(v)       = v mod 65535     (65535 -> 0)
   k = 0:     sum1 = m(w),            sum2 = sum1
   0 < k < N: sum1 = m(sum1 + w),     sum2 = m(sum2 + sum1)      (sum1 is the new sum1)
   k = N:     check_match = (m(w) == sum2)
   k = N + 1: check_match = check_match and (m(w) == sum1)

The 16-bit additions are done in 17 bits and reduced by one conditional
subtraction of 65535.

Frame close. A frame is not closed at its sum1 word but at the frame boundary that
ends its slot, 32 bits later, when the next sync word has been judged. At a frame
boundary with fs_state = LOCK (before the bit) the frame of the slot closes with::

   sum_ok = check_match and (errs <= E)

so a frame is marked good only if its checksum words matched *and* the next sync
word matched in the polarity the frame was read with. An inverted hit (a cycle slip)
and a miss close the frame with sum_ok low, and so does the miss that returns the
channel to SCAN at MISS_LIMIT. The reason is the 180 degree ambiguity: Fletcher-32
modulo 65535 cannot see a frame whose every word is complemented (m(65535 - w) =
65535 - m(w), so both sums and both received checksum words are complemented
together). A Costas cycle slip during a frame's own sync word (a miss, and the
flywheel slot that follows is read with the old polarity) or during its last E
bits (still a hit) inverts the whole frame, checksum included; the sync word after
the frame is then inverted too, so the close marks the frame bad. A slip during the
data inverts the tail of the frame and the next sync word alike. A slip during the
next sync word leaves the frame intact: in its first E bits it makes an inverted
hit, and in the middle a miss, both of which cost the intact frame its good mark;
in its last E bits it is a hit, the frame keeps its mark, and the frame after it,
now complemented, is caught at its own close. The rule covers one slip per frame
slot: two slips, one in a frame's sync word and one between the end of its sum1
word and the E-th bit of the next sync word, leave a complemented frame confirmed (4 of 925 such pairs in the receiver
model). The price: every frame goes out 32 bit periods
later than its sum1 word, and a good frame whose next sync word has more than E bit
errors goes out with sum_ok low (at 6 dB Eb/N0, a bit error rate of 2.4e-3, about
7e-5 of the frames).

A frame with a bad checksum, or not confirmed by its next sync word, is delivered
with sum_ok low and is never marked good. A frame whose slot has not closed when a
cfg write to its channel applies is never delivered (4.3); a frame slot that ends in
SCAN, CHECK or VERIFY has no frame (nothing was delivered in it).

7. Frame buffer, output and status (usher_frame_buffer, usher_frame_out, usher_status)
======================================================================================

Store and forward: a frame goes out only after it has closed (section 6, at the
boundary after its sum1 word), so a truncated frame is never sent. Each channel owns two pages of PAGE_WORDS words
in one ``usher_ram_1p`` of RAM_DEPTH x 16 (4096 x 16 for the defaults, one
IHP SG13G2 single-port macro), addressed ``{channel, page, word index}``.

7.1 Pages
---------

Page states per channel and page: FREE, FILL, FULL.

=======================  ===============================================================
event (at P9)            action
=======================  ===============================================================
data word k = 0          take the lowest FREE page: FILL, queue the word. No FREE page
                         or a full write queue (7.2): the whole frame is dropped (drop
                         state set, err_overrun set); frame sync keeps tracking. A page
                         still in FILL is released first (cannot happen in operation; an
                         assertion checks it).
data word 0 < k < N      not dropped: queue the word for the FILL page. Write queue full
                         (7.2): the FILL page becomes FREE and the whole frame is dropped
                         (drop state set, err_overrun set)
frame close (section 6)  drop state cleared, dropped or not; not dropped: page
                         becomes FULL; push descriptor {channel, page, N, sum_ok}
cfg applied              the FILL page (if any) becomes FREE; drop state cleared
last word accepted       frame out frees the page (FULL -> FREE)
=======================  ===============================================================

The events of one cycle act in this order: the free of frame out, then the
word, then a cfg release. So a page that frame out frees in the cycle of a
frame's data word 0 is FREE for that word: it goes FULL -> FREE -> FILL at one
clock edge, and the frame is not dropped.

The descriptor FIFO has 2 x CHANNELS entries, one per page, so it cannot
overflow.

7.2 Write queue and the SRAM port
---------------------------------

Data words do not take the SRAM port at once: each enters a write queue of
WQ_DEPTH = max(2, CHANNELS) entries ``{address, data}``. Each cycle the port serves,
in this order: a read of frame out; else the head of the write queue. Frame out
starts reading a frame (its first read after popping the descriptor) only while the
write queue is empty, and then reads one word per cycle while its prefetch FIFO has
room; so a frame's reads are never interrupted by a write, and the queue drains in
every cycle without a read (between frames, and while the sink stalls).

Bound. A channel's samples are at least 7 cycles apart (hazard rule) and a word
takes 16 bits of at least 2^PHASE_W / (BIT_RATE_MAX + 512 · 2^(PHASE_W-24)) = 77.9
samples each, so a channel's word events are at least 7 x 1,247 = 8,729 cycles
apart (a frame close, at the boundary, is 32 bits after the sum1 word and 16 bits
before the next frame's word 0). While any entry waits, frame out reads words of one frame only (at most
MAXLEN <= 1,024 reads), so in any 8,729 cycles the queue drains in more than 7,700
cycles and takes at most 2 x CHANNELS words: it empties long before a channel's next
word. It therefore never holds two words of one channel, and WQ_DEPTH entries
never overflow (an assertion checks it). Should a word still find the queue
full (outside this bound, which the pipeline cannot produce), it is not queued
and its frame is dropped whole as in 7.1, with err_overrun: a truncated or
corrupted frame is never committed. The queue preserves the write order; a descriptor is popped only after its frame's words were queued, and its
reads start only once the queue is empty, so frame out never reads a word that is
still queued. Words of a page released by a cfg write may still be written after
the release; they land in a FREE page that the next frame of the channel
overwrites from word 0 before it is committed.

7.3 Frame output
----------------

The read data of the SRAM is registered (one cycle). Frame out pops descriptors
in completion order, reads the words of a frame into a prefetch FIFO and drives the
m_frm registers at one word per clock while m_frm_ready is high. From a frame's
first word to its last, m_frm_valid stays high in every cycle in which the previous
cycle's m_frm_ready was high (no gap while the sink is ready), for every pattern of
pipeline writes allowed above. Frames are sent whole and contiguous: no word of
another frame appears between first and last. Between frames m_frm_valid may be
low while the queue drains. With two pages, a frame is dropped only if the sink
holds a channel's earlier frame for a whole frame time.

7.4 Link status bus
-------------------

At every frame boundary (section 6) P8 forms a status record: channel, fs_state
after the boundary, sync_errors, polarity and miss_count after the boundary, and
the channel's agc_code and carrier_lock as written to partition C by the same
(boundary) sample. The record enters the status FIFO (STS_DEPTH = 4 entries) at
P9. When the FIFO is full the record is dropped and a saturating drop counter
(STS_DROP_W = 8 bits) counts it; the next record that enters carries the count in
``m_sts_dropped`` and clears it. An output register behind the FIFO drives the
m_sts port, so every m_sts output is a register. Status never stalls the pipeline
and never costs a frame: a full FIFO only drops records.

Records arrive at most one per cycle (one sample per cycle reaches P8), so a sink
that is always ready loses none.

7.5 FIFO module (usher_fifo)
----------------------------

The descriptor FIFO, the prefetch FIFO, the write queue and the status FIFO are
instances of one module ``usher_fifo #(WIDTH, DEPTH)``: DEPTH entries of WIDTH
bits, each entry clocked through its own ``usher_clock_gate`` enabled by its write,
not reset; read and write pointers and the count are reset control state; s_ready
(not full) and m_valid (not empty) are registers; m_data is the head entry. A push
when full or a pop when empty cannot happen (the handshake forbids it; assertions
check it). ``level`` is the registered count.

8. Errors and reset
===================

=================  ============================================  ==========================
flag               set by                                        cleared by
=================  ============================================  ==========================
err_input          sample with channel >= CHANNELS;              rst, err_clear
                   cfg write with channel >= CHANNELS or
                   rejected settings
err_overrun        a frame dropped for lack of a free page       rst, err_clear
                   (or of write-queue room, 7.2)
=================  ============================================  ==========================

A sample of a disabled channel is dropped silently. rst (synchronous) resets
all control state: skid and holding register empty, pipeline valid bits
clear, all channels disabled, restart flags clear, page states FREE, descriptor,
prefetch and status FIFOs and the write queue empty, status drop counter zero,
m_frm_valid and m_sts_valid low, flags and lock low.

s_smp_ready and s_cfg_ready are low in every cycle that follows a clock edge with
rst high, and so also in the first cycle after rst falls. In the cycle in which rst
rises they still show their earlier value, and a transfer taken there is lost with
the reset. The ready registers load 1 at the first clock edge without rst; a ready
high in the first cycle after rst falls would need a combinational path from rst to
an output.

Datapath and context registers are not reset, and nothing relies on an initial
value: a context entry is read only after its channel's restart sample has
replaced it.

9. Clocking and power
=====================

One clock, no clock-domain crossing. Clock gating only through
``usher_clock_gate`` (latch-based ICG model in simulation, the library's
integrated clock gate sg13g2_lgcp_1 in implementation).

* Each pipeline bank P2 .. P9 is clocked through a gate enabled by the valid bit
  of the stage before it; the banks of loop values (dumped sums, normalized
  values, phase and timing errors, loop shifts) are enabled by valid and strobe,
  the bit-sum banks P5 .. P7 and the P8 bit bank by valid and bit boundary.
* Each context entry is gated by its write enable; partition C is written only
  on a strobe or restart sample, D only on a bit or restart sample.
* FIFO entries are gated by their writes; the status record bank loads only at a
  frame boundary.
* A disabled channel's sample or an empty cycle loads no register beyond the
  valid flags and writes no context. The frame buffer SRAM is enabled only on an
  access.

10. Unit interfaces
===================

Datapath units are combinational; the stage registers, context register files
and settings multiplexers are in ``usher_demod``. Widths as in section 2. All
arithmetic ports are ``signed`` where the table says so.

usher_dco #(PHASE_W, DCO_TABLE_W, CARRIER_INC)
   in ``carrier_phase[PHASE_W]``, ``carrier_freq[FREQ_W] signed`` ->
   out ``carrier_phase_advanced[PHASE_W]``;
   in ``table_phase[DCO_TABLE_W]`` -> out ``dco_sin[12] signed``,
   ``dco_cos[12] signed`` (two independent functions, used in P1 and P2).

usher_mixer #(SMP_W)
   in ``sample[SMP_W] signed``, ``dco_sin``, ``dco_cos`` -> out
   ``mix_i[SMP_W] signed``, ``mix_q[SMP_W] signed``.

usher_bit_nco #(PHASE_W)
   in ``bit_phase[PHASE_W]``, ``bit_rate_word[PHASE_W]``,
   ``bit_rate_adjust[RATE_W] signed``, ``bit_second_half`` -> out
   ``bit_phase_advanced[PHASE_W]``, ``bit_second_half_advanced``, ``mid_strobe``,
   ``boundary_strobe``.

usher_integrator #(SMP_W)
   in ``mix_i``, ``mix_q``, ``acc_i``, ``acc_q``, ``first_half_i`` (ACC_W
   signed), ``mid_strobe``, ``boundary_strobe`` -> out ``acc_i_next``,
   ``acc_q_next``, ``first_half_i_next``, ``dump_i``, ``dump_q`` (ACC_W signed;
   dump = acc + mix whatever the strobes), ``bit_sum[ACC_W+1] signed``
   (first_half_i + dump_i).

usher_agc #(SMP_W, PHASE_W)
   normalize (P5): in ``dump_i``, ``dump_q``, ``agc_code[8]`` -> out ``norm_i[12]
   signed``, ``norm_q[12] signed``;
   level (P6): in ``level_norm_i``, ``level_norm_q``, ``level_agc_code[8]``,
   ``agc_average[AGC_AVG_W]``, ``level_carrier_lock`` (selects the gear) -> out
   ``agc_code_next``, ``agc_average_next``;
   initial (P4, into a P5 register): in ``bit_rate_word[PHASE_W]`` -> out
   ``agc_code_initial[8]``.

usher_fll
   detector (P6): in ``norm_i``, ``norm_q``, ``prev_norm_i``, ``prev_norm_q``
   (12 signed) -> out ``fll_error[FLL_W] signed``.

usher_carrier_lock
   (P6): in ``norm_i``, ``norm_q``, ``lock_average[CL_AVG_W] signed``,
   ``carrier_lock`` -> out ``lock_average_next``, ``carrier_lock_next``.

usher_costas_loop #(PHASE_W)
   detector (P6): in ``norm_i``, ``norm_q`` -> out ``phase_error[PD_W] signed``;
   filter (P7): in ``filter_phase_error``, ``filter_fll_error[FLL_W] signed``,
   ``fll_enable`` (= not carrier_lock), ``strobe``, ``carrier_kp[5]``,
   ``carrier_ki[5]``, ``carrier_kf[5]``, ``carrier_phase_advanced``,
   ``carrier_freq`` -> out ``carrier_phase_next``, ``carrier_freq_next``.

usher_timing_lock
   detector (P6): in ``norm_i``, ``prev_norm_i`` (12 signed),
   ``timing_average[TL_AVG_W]``, ``timing_lock`` -> out ``timing_average_next``,
   ``timing_lock_next`` (the boundary update; usher_demod keeps the context values on
   other strobes);
   gear (P6, into the P7 register): in ``gear_bit_kp[5]``, ``gear_timing_lock`` -> out
   ``bit_kp_gear[5]``.

usher_bit_sync #(PHASE_W, SMP_W)
   detector: in ``norm_i``, ``prev_abs_i[11]`` -> out ``abs_i[11]``,
   ``timing_error[TED_W] signed``;
   filter (P7): in ``filter_timing_error``, ``filter_abs_i``,
   ``filter_prev_abs_i``, ``mid_strobe``,
   ``boundary_strobe``, ``bit_kp[5]`` (bit_kp_gear), ``bit_ki[5]``, ``bit_phase_advanced``,
   ``bit_rate_adjust`` -> out ``bit_phase_next``, ``bit_rate_adjust_next``,
   ``prev_abs_i_next``;
   decision: in ``bit_sum`` -> out ``bit_decision``.

usher_frame_sync #(MAXLEN, SYNC_ERRS, MISS_LIMIT)
   in ``bit_valid`` (boundary), ``bit_decision``, ``sync_word[32]``,
   ``frame_len[WORD_IDX_W+1]`` (N), ``fs_state``, ``shift_reg``, ``polarity``,
   ``bit_count``, ``miss_count``, ``sync_seen``, ``suspect_count[SUSPECT_W]``,
   ``check_match`` (the context's, before the bit) -> out the same fields but
   check_match ``_next`` (unchanged when bit_valid is low), ``word_valid``,
   ``word_index[WORD_IDX_W+1]`` (k),
   ``word_data[16]``, ``word_first`` (k = 0), ``word_is_data`` (k < N),
   ``word_is_sum2`` (k = N), ``word_is_sum1`` (k = N + 1), ``lock_next``,
   ``frame_boundary`` (a frame boundary of section 6, with bit_valid),
   ``sync_errors[SYNC_ERR_W]`` (meaningful with frame_boundary), ``frame_close``
   (a frame boundary with fs_state = LOCK: the slot's frame closes),
   ``frame_confirmed`` (errs <= E, the next sync word matched in the same
   polarity; meaningful with frame_close). A word event and a frame close never
   fall on the same bit.

usher_fletcher
   in ``word_valid``, ``word_first``, ``word_is_data``, ``word_is_sum2``,
   ``word_is_sum1``, ``word_data``, ``sum1``, ``sum2``, ``check_match``,
   ``frame_close``, ``frame_confirmed`` -> out ``sum1_next``, ``sum2_next``,
   ``check_match_next`` (unchanged unless a word of that kind), ``sum_ok``
   (``frame_close and frame_confirmed and check_match``; meaningful with
   frame_close).

usher_fifo #(WIDTH, DEPTH) (clocked; DEPTH 1 .. 64)
   ``clk``, ``rst``; ``s_valid``, ``s_ready``, ``s_data[WIDTH]``; ``m_valid``,
   ``m_ready``, ``m_data[WIDTH]``; ``level[clog2(DEPTH+1)]``.

usher_out_reg #(WIDTH, RESET_W) (clocked; the m_frm and m_sts output registers)
   ``clk``, ``rst``; ``s_valid``, ``s_ready`` (= not valid or m_ready),
   ``s_data[WIDTH]``; ``m_valid``, ``m_ready``, ``m_data[WIDTH]``, all registers:
   the low RESET_W bits reset with m_valid, the others a gated data bank.

usher_frame_buffer #(CHANNELS, MAXLEN) (clocked)
   in ``word_valid``, ``word_channel[4]``, ``word_index``, ``word_data``,
   ``word_is_data``, ``word_is_end`` (frame close, a word event without data),
   ``word_sum_ok``,
   ``frame_len``; ``release_valid``, ``release_channel[4]`` (cfg applied);
   out ``overrun`` (one-cycle pulse);
   descriptor source ``m_desc_valid``, ``m_desc_ready``, ``m_desc_channel[4]``,
   ``m_desc_page``, ``m_desc_length[WORD_IDX_W+1]``, ``m_desc_sum_ok``;
   read port ``s_rd_valid``, ``s_rd_address`` (a read always takes the SRAM port);
   ``rd_data[16]`` (cycle after the read); ``write_queue_empty``;
   page release ``free_valid``, ``free_channel[4]``, ``free_page``.

usher_frame_out #(CHANNELS, MAXLEN) (clocked)
   ``s_desc_*``, ``m_rd_valid``, ``m_rd_address``, ``rd_data``,
   ``write_queue_empty``, ``free_*`` as above; the m_frm port.

usher_status (clocked)
   in ``record_valid``, ``record_channel[4]``, ``record_state[2]``,
   ``record_sync_errs[6]``, ``record_polarity``, ``record_miss_count[4]``,
   ``record_agc_gain[8]``, ``record_carrier_lock``; out the m_sts port (valid,
   ready in, the seven fields and ``m_sts_dropped[8]``).

usher_issue #(CHANNELS, SMP_W) (clocked)
   s_smp port; ``channel_enable[CHANNELS]``, ``restart_flags[CHANNELS]``;
   ``cfg_hold``, ``cfg_hold_channel[4]``, ``cfg_hold_enable`` (the enable the
   held write applies with, after its check), ``cfg_accepted`` (the s_cfg
   handshake, this cycle); out ``cfg_apply_allowed`` (the held write applies in
   this cycle when cfg_hold is also high); out ``issue_valid``,
   ``issue_channel[4]``, ``issue_data``, ``issue_restart`` (the P1 register,
   registered), ``bad_channel`` (pulse); out ``stage_valid[PIPE_STAGES]`` and
   ``stage_channel[PIPE_STAGES*4]``: the scoreboard, stage s at bit s-1, the one
   copy of every stage's valid bit and channel number that the pipeline uses.

usher_cfg_store #(CHANNELS, PHASE_W, MAXLEN, SYNC_ERRS) (clocked)
   s_cfg port; in ``cfg_apply_allowed``, ``issue_valid``, ``issue_channel``
   (clears the restart flag); out ``cfg_hold``, ``cfg_hold_channel``,
   ``cfg_hold_enable``, ``cfg_accepted``, ``apply_valid``, ``apply_channel``, ``channel_enable``,
   ``restart_flags``, ``cfg_error`` (pulse), and the settings of all channels as
   packed vectors (``bit_rate_all``, ``carrier_kp_all``, ``carrier_ki_all``,
   ``carrier_kf_all``, ``bit_kp_all``, ``bit_ki_all``, ``sync_word_all``,
   ``frame_len_all``).

usher_ctx_rf #(ENTRIES, WIDTH) (clocked)
   ``clk``, ``write_enable``, ``write_address``, ``write_data``,
   ``read_address``, ``read_data`` (combinational).

usher_ram_1p #(DEPTH, WIDTH), usher_clock_gate
   see doc/implementation.rst.
