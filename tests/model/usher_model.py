# Receiver reference model of usher-demod, written from the block specification only.
# Integer and bit exact: one pure function per datapath step of the specification
# (sections 5 and 6), a per-channel sequential model (fast and per-sample paths) and a
# block model that applies configuration writes and resets (sections 4.3, 7 and 8).
import functools

import numpy as np

# ---------------------------------------------------------------- fixed constants
# Same names and values as rtl/usher_defs.vh (fixed by the specification).
CHANNEL_W = 4
WORD_W = 16
SYNC_W = 32
FRAME_LEN_W = 16
LOOP_SHIFT_W = 5
PIPE_STAGES = 9
HAZARD_STAGES = 6
DCO_W = 12
DCO_AMPLITUDE = 2047
MIX_SHIFT = 11
MIX_ROUND = 1024
ACC_GUARD_W = 13
NORM_W = 12
NORM_MAX = 2047
AGC_SHIFT_W = 5
AGC_MANT_W = 3
AGC_CODE_W = AGC_SHIFT_W + AGC_MANT_W
AGC_MANT_TOP = 15
AGC_LEVEL_W = 12
AGC_AVG_FRAC = 6
AGC_AVG_W = AGC_LEVEL_W + AGC_AVG_FRAC
AGC_AVG_SHIFT_ACQ = 3
AGC_AVG_SHIFT_TRACK = 6
AGC_LOW = 800
AGC_HIGH = 1100
AGC_AVG_INIT = 940
AGC_INIT_OFFSET = 7
CL_AVG_FRAC = 4
CL_AVG_W = NORM_W + CL_AVG_FRAC
CL_AVG_SHIFT = 4
CL_ON = 384
CL_OFF = 128
TL_AVG_W = 10
TL_FULL = (1 << TL_AVG_W) - 1
TL_AVG_SHIFT = 5
TL_ON = 128
TL_OFF = 256
TL_INIT = 512
FLL_W = 24
PD_W = 23
FREQ_FRAC = 8
CARRIER_KI_OFFSET = 4
TED_W = 13
ABS_W = 11
RATE_FRAC = 8
FS_SCAN = 0
FS_CHECK = 1
FS_VERIFY = 2
FS_LOCK = 3
MISS_W = 4
FALSE_LOCK_FRAMES = 4
SUSPECT_W = 2
FLETCHER_MOD = 0xFFFF

FS_NAMES = {FS_SCAN: "SCAN", FS_CHECK: "CHECK", FS_VERIFY: "VERIFY", FS_LOCK: "LOCK"}
WORD_MASK = (1 << WORD_W) - 1
SYNC_MASK = (1 << SYNC_W) - 1

# Parameter defaults (specification section 2).
DEFAULTS = dict(channels=8, smp_w=12, phase_w=24, dco_table_w=10, maxlen=256, sync_errs=2,
                miss_limit=3, carrier_inc=3355443)
SAMPLE_RATE_HZ = 5.0e6


# ---------------------------------------------------------------- derived values
def clog2(value):
    """Verilog $clog2: smallest n with 2^n >= value (0 for value <= 1)."""
    return max(0, (int(value) - 1).bit_length())


def ch_w(channels=8):
    return max(1, clog2(channels))


def acc_w(smp_w=12):
    return smp_w + ACC_GUARD_W


def freq_w(phase_w=24):
    return phase_w - 4


def freq_limit(phase_w=24):
    return 1 << (phase_w - 6)


def rate_w(phase_w=24):
    return phase_w - 5


def rate_limit(phase_w=24):
    return 1 << (phase_w - 7)


def carrier_pd_shift(phase_w=24):
    return phase_w - 20


def ted_shift(phase_w=24):
    return phase_w - 12


def agc_shift_max(smp_w=12):
    return acc_w(smp_w) - 1


def agc_code_max(smp_w=12):
    """Largest AGC gain code (least gain): 8 AGC_SHIFT_MAX + 7."""
    return (agc_shift_max(smp_w) << AGC_MANT_W) + (1 << AGC_MANT_W) - 1


def agc_init_base(smp_w=12, phase_w=24):
    return smp_w + phase_w - 10


def bit_rate_min(phase_w=24):
    return ((1 << phase_w) + 2500) // 5000


def bit_rate_max(phase_w=24):
    return ((1 << phase_w) * 8 + 312) // 625


def word_idx_w(maxlen=256):
    return max(1, clog2(maxlen))


def page_words(maxlen=256):
    return 1 << word_idx_w(maxlen)


def ram_depth(channels=8, maxlen=256):
    return channels * 2 * page_words(maxlen)


def frame_cnt_w(maxlen=256):
    return clog2(16 * (maxlen + 4) + 1)


def derived(channels=8, smp_w=12, phase_w=24, maxlen=256):
    """All derived values of specification section 2, by their specification names."""
    return dict(CH_W=ch_w(channels), ACC_W=acc_w(smp_w), FREQ_W=freq_w(phase_w),
                FREQ_LIMIT=freq_limit(phase_w), RATE_W=rate_w(phase_w), RATE_LIMIT=rate_limit(phase_w),
                CARRIER_PD_SHIFT=carrier_pd_shift(phase_w), TED_SHIFT=ted_shift(phase_w),
                AGC_SHIFT_MAX=agc_shift_max(smp_w), AGC_CODE_MAX=agc_code_max(smp_w),
                AGC_INIT_BASE=agc_init_base(smp_w, phase_w),
                BIT_RATE_MIN=bit_rate_min(phase_w), BIT_RATE_MAX=bit_rate_max(phase_w),
                WORD_IDX_W=word_idx_w(maxlen), PAGE_WORDS=page_words(maxlen),
                RAM_DEPTH=ram_depth(channels, maxlen), FRAME_CNT_W=frame_cnt_w(maxlen))


def fits_signed(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def clamp(value, low, high):
    return low if value < low else high if value > high else value


# ---------------------------------------------------------------- 5.1 carrier DCO
_FIXED_BITS = 120  # fixed-point fraction for the exact table; far beyond any rounding tie


def _arctan_inverse_fixed(n, one):
    """arctan(1/n) * one by its alternating series, in integers."""
    total, term, k, sign = 0, one // n, 1, 1
    while term:
        total += sign * (term // k)
        term //= n * n
        k += 2
        sign = -sign
    return total


def _sin_fixed(angle, one):
    """sin(angle / one) * one by its Taylor series, in integers (0 <= angle <= pi/2)."""
    total, term, k, sign = 0, angle, 1, 1
    while term:
        total += sign * term
        term = term * angle * angle // (one * one * (k + 1) * (k + 2))
        k += 2
        sign = -sign
    return total


@functools.lru_cache(maxsize=None)
def dco_table(dco_table_w=10):
    """Quarter-wave table T[i] = round(2047 sin((i + 0.5) pi / (2 Q))), half away from zero.

    Computed in exact integer arithmetic (Machin's formula for pi, Taylor series for sin),
    so it does not depend on the host's floating point; the self-check compares it with
    the floating-point formula."""
    one = 1 << _FIXED_BITS
    pi_fixed = 16 * _arctan_inverse_fixed(5, one) - 4 * _arctan_inverse_fixed(239, one)
    quarter = 1 << (dco_table_w - 2)
    table = []
    for index in range(quarter):
        angle = (2 * index + 1) * pi_fixed // (4 * quarter)
        scaled = DCO_AMPLITUDE * _sin_fixed(angle, one)
        # All entries are positive, so half away from zero is floor(v + 1/2).
        table.append((scaled + one // 2) >> _FIXED_BITS)
    return tuple(table)


def dco_lookup(table_phase, dco_table_w=10):
    """Quadrant folding of the quarter-wave table: (dco_sin, dco_cos) for a DCO_TABLE_W address."""
    table = dco_table(dco_table_w)
    quarter = 1 << (dco_table_w - 2)
    quadrant = (table_phase >> (dco_table_w - 2)) & 3
    index = table_phase & (quarter - 1)
    mirror = quarter - 1 - index
    if quadrant == 0:
        return table[index], table[mirror]
    if quadrant == 1:
        return table[mirror], -table[index]
    if quadrant == 2:
        return -table[index], -table[mirror]
    return -table[mirror], table[index]


def table_address(carrier_phase, phase_w=24, dco_table_w=10):
    """Top DCO_TABLE_W bits of the carrier phase address the table."""
    return carrier_phase >> (phase_w - dco_table_w)


def dco_advance(carrier_phase, carrier_freq, phase_w=24, carrier_inc=3355443):
    return (carrier_phase + carrier_inc + (carrier_freq >> FREQ_FRAC)) % (1 << phase_w)


# ---------------------------------------------------------------- 5.2 mixer
def mixer(sample, dco_sin, dco_cos, smp_w=12):
    """(mix_i, mix_q) = x cos and -x sin, rounded; the negation precedes the rounding. Each
    is limited to 2^(SMP_W-1) - 1: below SMP_W = 12, x = -2^(SMP_W-1) with |dco| near 2047
    rounds to +2^(SMP_W-1); the lower end needs no limit."""
    mix_max = (1 << (smp_w - 1)) - 1
    mix_i = min((sample * dco_cos + MIX_ROUND) >> MIX_SHIFT, mix_max)
    mix_q = min((-(sample * dco_sin) + MIX_ROUND) >> MIX_SHIFT, mix_max)
    return mix_i, mix_q


# ---------------------------------------------------------------- 5.3 bit NCO
def bit_nco(bit_phase, bit_rate_word, bit_rate_adjust, phase_w=24, bit_second_half=0):
    """(bit_phase_advanced, mid_strobe, boundary_strobe, bit_second_half_advanced); at most
    one strobe per sample.

    mid is the crossing of the half turn while bit_second_half is 0; bit_second_half is set
    by mid and cleared by the boundary (the carry). A timing step at mid may put the phase
    back below the half turn; with the flag set that second crossing is no mid, so the
    bit's next strobe is its boundary and strobes alternate mid, boundary, mid, ..."""
    phase_sum = bit_phase + bit_rate_word + (bit_rate_adjust >> RATE_FRAC)
    boundary = (phase_sum >> phase_w) & 1
    mid = int(not bit_second_half and ((bit_phase >> (phase_w - 1)) & 1) == 0
              and ((phase_sum >> (phase_w - 1)) & 1) == 1)
    second_half_advanced = 1 if mid else 0 if boundary else int(bool(bit_second_half))
    return phase_sum % (1 << phase_w), mid, boundary, second_half_advanced


# ---------------------------------------------------------------- 5.4 integrate and dump
def integrator(mix_i, mix_q, acc_i, acc_q, first_half_i, mid_strobe, boundary_strobe):
    """Half-bit integrate and dump; dump and bit_sum are formed whatever the strobes."""
    sum_i = acc_i + mix_i
    sum_q = acc_q + mix_q
    strobe = mid_strobe or boundary_strobe
    return dict(acc_i_next=0 if strobe else sum_i,
                acc_q_next=0 if strobe else sum_q,
                first_half_i_next=sum_i if mid_strobe else first_half_i,
                dump_i=sum_i, dump_q=sum_q,
                bit_sum=first_half_i + sum_i)


# ---------------------------------------------------------------- 5.5 AGC
def agc_gain(agc_code):
    """(shift, mant) of a gain code: shift = code[7:3], mant = 15 - code[2:0] (8 .. 15)."""
    return agc_code >> AGC_MANT_W, AGC_MANT_TOP - (agc_code & ((1 << AGC_MANT_W) - 1))


def agc_normalize(dump_i, dump_q, agc_code):
    """norm = sat(((dump * mant) <<< 1) >>> shift) to +-NORM_MAX."""
    shift, mant = agc_gain(agc_code)
    norm_i = clamp(((dump_i * mant) << 1) >> shift, -NORM_MAX, NORM_MAX)
    norm_q = clamp(((dump_q * mant) << 1) >> shift, -NORM_MAX, NORM_MAX)
    return norm_i, norm_q


def agc_level(norm_i, norm_q, agc_code, agc_average, carrier_lock, smp_w=12):
    """(agc_code_next, agc_average_next): two-gear average of |I| + |Q| (AGC_AVG_FRAC
    fraction bits), band AGC_LOW .. AGC_HIGH, one code step, restart from the centre."""
    level = abs(norm_i) + abs(norm_q)
    gear = AGC_AVG_SHIFT_TRACK if carrier_lock else AGC_AVG_SHIFT_ACQ
    average = agc_average + (((level << AGC_AVG_FRAC) - agc_average) >> gear)
    if average > (AGC_HIGH << AGC_AVG_FRAC) and agc_code < agc_code_max(smp_w):
        return agc_code + 1, AGC_AVG_INIT << AGC_AVG_FRAC
    if average < (AGC_LOW << AGC_AVG_FRAC) and agc_code > 0:
        return agc_code - 1, AGC_AVG_INIT << AGC_AVG_FRAC
    return agc_code, average


def agc_initial(bit_rate_word, smp_w=12, phase_w=24):
    """clamp(8 (AGC_INIT_BASE - msb(W)) + AGC_INIT_OFFSET, 0, AGC_CODE_MAX).

    msb(0) is taken as 0: the specification defines msb only for a set bit, and a word of 0
    is rejected by the configuration check anyway."""
    msb = max(0, int(bit_rate_word).bit_length() - 1)
    code = ((agc_init_base(smp_w, phase_w) - msb) << AGC_MANT_W) + AGC_INIT_OFFSET
    return clamp(code, 0, agc_code_max(smp_w))


# ---------------------------------------------------------------- 5.6 Costas loop and frequency aid
def costas_detector(norm_i, norm_q):
    return norm_i * norm_q


def fll_detector(norm_i, norm_q, prev_norm_i, prev_norm_q):
    """Cross-product discriminator of two consecutive windows, sign-corrected by their dot
    product so that a data transition between them does not flip the error."""
    cross = prev_norm_i * norm_q - norm_i * prev_norm_q
    dot = prev_norm_i * norm_i + prev_norm_q * norm_q
    return cross if dot >= 0 else -cross


def costas_filter(phase_error, fll_error, fll_enable, strobe, carrier_kp, carrier_ki, carrier_kf,
                  carrier_phase_advanced, carrier_freq, phase_w=24):
    """PI filter plus the frequency aid (while fll_enable): proportional phase step, clamped
    frequency integrator; pass-through without strobe."""
    if not strobe:
        return carrier_phase_advanced, carrier_freq
    pd_shift = carrier_pd_shift(phase_w)
    scaled = phase_error << pd_shift
    carrier_step = scaled >> carrier_kp
    carrier_freq_step = scaled >> (carrier_ki + CARRIER_KI_OFFSET)
    fll_step = (fll_error << pd_shift) >> (carrier_kf + CARRIER_KI_OFFSET) if fll_enable else 0
    limit = freq_limit(phase_w)
    return ((carrier_phase_advanced + carrier_step) % (1 << phase_w),
            clamp(carrier_freq + carrier_freq_step + fll_step, -limit, limit))


# ---------------------------------------------------------------- 5.7 carrier lock detector
def carrier_lock_detector(norm_i, norm_q, lock_average, carrier_lock):
    """(lock_average_next, carrier_lock_next): average of |I| - |Q| (CL_AVG_FRAC fraction
    bits) against CL_ON (to lock) and CL_OFF (to stay locked)."""
    metric = abs(norm_i) - abs(norm_q)
    average = lock_average + (((metric << CL_AVG_FRAC) - lock_average) >> CL_AVG_SHIFT)
    threshold = CL_OFF if carrier_lock else CL_ON
    return average, int(average >= (threshold << CL_AVG_FRAC))


# ---------------------------------------------------------------- 5.8 bit synchronizer
def bit_sync_detector(norm_i, prev_abs_i):
    """(abs_i, timing_error): early-late gate, half after minus half before the boundary."""
    abs_i = abs(norm_i)
    return abs_i, abs_i - prev_abs_i


def bit_sync_filter(timing_error, abs_i, prev_abs_i, mid_strobe, boundary_strobe, bit_kp, bit_ki,
                    bit_phase_advanced, bit_rate_adjust, phase_w=24):
    """(bit_phase_next, bit_rate_adjust_next, prev_abs_i_next).

    At mid the proportional step advances or retards the NCO by up to half a bit: an
    advance shortens the second half of the bit, a retard may put the phase back below the
    half turn and lengthens it (bit_second_half keeps that crossing from being a mid). The
    phase is clamped to the register's range, 0 .. 2^PHASE_W - 1."""
    if mid_strobe:
        scaled = timing_error << ted_shift(phase_w)
        bit_step = scaled >> bit_kp
        bit_rate_step = scaled >> bit_ki
        # The clamp to the register's range keeps this bit's boundary after the mid and
        # before the next bit's mid: a step never repeats or skips a strobe.
        phase_next = clamp(bit_phase_advanced + bit_step, 0, (1 << phase_w) - 1)
        limit = rate_limit(phase_w)
        return phase_next, clamp(bit_rate_adjust + bit_rate_step, -limit, limit), prev_abs_i
    if boundary_strobe:
        return bit_phase_advanced, bit_rate_adjust, abs_i
    return bit_phase_advanced, bit_rate_adjust, prev_abs_i


def bit_decision(bit_sum):
    return 1 if bit_sum >= 0 else 0


# ---------------------------------------------------------------- 5.9 timing lock detector and gear
def timing_lock_detector(norm_i, prev_norm_i, timing_average, timing_lock):
    """(timing_average_next, timing_lock_next) on a boundary: average of the bits whose two
    half-bit gates differ in sign (split, from the sign bits of norm_i and prev_norm_i, the
    first half of the bit), TL_FULL for a split bit and 0 otherwise, against TL_ON (to lock)
    and TL_OFF (to stay locked). The flooring step keeps the average in 0 .. TL_FULL."""
    split = (norm_i < 0) != (prev_norm_i < 0)
    split_level = TL_FULL if split else 0
    average = timing_average + ((split_level - timing_average) >> TL_AVG_SHIFT)
    threshold = TL_OFF if timing_lock else TL_ON
    return average, int(average < threshold)


def bit_kp_gear(bit_kp, timing_lock):
    """Proportional shift of the timing loop at mid: bit_kp while the timing is locked, one
    less (twice the step, never below 0) while it is unlocked."""
    return bit_kp if timing_lock else max(bit_kp - 1, 0)


# ---------------------------------------------------------------- 6 frame synchronization
def frame_bits(frame_len):
    """L = 16 (N + 4) line bits per frame."""
    return WORD_W * (frame_len + 4)


def frame_sync(bit_valid, bit_decision, sync_word, frame_len, fs_state, shift_reg, polarity, bit_count,
               miss_count, maxlen=256, sync_errs=2, miss_limit=3, sync_seen=0, suspect_count=0, check_match=0):
    """One step of the frame synchronizer (specification section 6).

    sync_seen, suspect_count and check_match are the context before the bit (partition D);
    check_match is only read, for the false-alignment rule (a LOCK boundary is suspect when
    check_match is low and sync_seen is high; FALSE_LOCK_FRAMES consecutive suspect
    boundaries return the channel to SCAN before every other LOCK row). A caller that does
    not carry sync_seen_next and suspect_count_next from bit to bit runs without that rule.

    Returns the _next context fields (sync_seen_next and suspect_count_next among them), the
    word event, lock_next, frame_boundary (a bit in CHECK, VERIFY or LOCK with bit_count + 1
    = L), sync_errors (the matched-polarity error count at that boundary), frame_close (a
    frame boundary with fs_state = LOCK: the slot's frame closes), frame_confirmed (errs <=
    E: the next sync word matched in the polarity the frame was read with), suspect (a LOCK
    boundary whose frame is suspect) and false_lock (the suspect boundary that ends the
    LOCK). word_index, word_data and the word kind flags are meaningful only with
    word_valid, sync_errors only with frame_boundary, frame_confirmed and suspect only with
    frame_close; they are 0 otherwise."""
    out = dict(fs_state_next=fs_state, shift_reg_next=shift_reg, polarity_next=polarity,
               bit_count_next=bit_count, miss_count_next=miss_count, sync_seen_next=sync_seen,
               suspect_count_next=suspect_count, word_valid=0, word_index=0,
               word_data=0, word_first=0, word_is_data=0, word_is_sum2=0, word_is_sum1=0,
               frame_boundary=0, sync_errors=0, frame_close=0, frame_confirmed=0, suspect=0, false_lock=0)
    if bit_valid:
        line_bit = bit_decision ^ polarity
        shift_next = ((shift_reg << 1) | line_bit) & SYNC_MASK
        errs = bin(shift_next ^ sync_word).count("1")
        match = errs <= sync_errs
        inverted = errs >= SYNC_W - sync_errs
        out["shift_reg_next"] = shift_next
        # Both false-alignment fields are 0 outside LOCK and after every boundary; the LOCK
        # rows below set them where they differ.
        out["sync_seen_next"] = 0
        out["suspect_count_next"] = 0
        count = bit_count + 1
        if fs_state == FS_SCAN:
            out["bit_count_next"] = 0
            if match:
                out["fs_state_next"] = FS_CHECK
            elif inverted:
                out["fs_state_next"] = FS_CHECK
                out["polarity_next"] = polarity ^ 1
        elif count == frame_bits(frame_len):
            out["bit_count_next"] = 0
            out["frame_boundary"] = 1
            # An inverted hit in LOCK counts its errors against the inverted word.
            out["sync_errors"] = SYNC_W - errs if fs_state == FS_LOCK and not match and inverted else errs
            if fs_state == FS_LOCK:
                # Frame close: an inverted hit (a cycle slip) or a miss does not confirm the frame.
                out["frame_close"] = 1
                out["frame_confirmed"] = int(match)
                out["suspect"] = int(not check_match and bool(sync_seen))
            if fs_state == FS_CHECK:
                out["fs_state_next"] = FS_VERIFY if match else FS_SCAN
            elif fs_state == FS_VERIFY:
                if match:
                    out["fs_state_next"] = FS_LOCK
                    out["miss_count_next"] = 0
                else:
                    out["fs_state_next"] = FS_SCAN
            elif not check_match and sync_seen and suspect_count + 1 == FALSE_LOCK_FRAMES:
                # False alignment: the sync word also passed off the boundary and the checksum
                # failed in FALSE_LOCK_FRAMES slots in a row; this row precedes the sync-word rows.
                out["suspect"] = 1
                out["false_lock"] = 1
                out["fs_state_next"] = FS_SCAN
                out["miss_count_next"] = 0
            elif match or inverted:
                out["miss_count_next"] = 0
                if inverted:
                    out["polarity_next"] = polarity ^ 1
            elif miss_count + 1 < miss_limit:
                out["miss_count_next"] = miss_count + 1
            else:
                out["fs_state_next"] = FS_SCAN
                out["miss_count_next"] = 0
            if out["fs_state_next"] == FS_LOCK and out["suspect"]:
                out["suspect_count_next"] = suspect_count + 1
        else:
            out["bit_count_next"] = count
            if fs_state == FS_LOCK:
                out["sync_seen_next"] = int(bool(sync_seen) or match or inverted)
                out["suspect_count_next"] = suspect_count
            if fs_state == FS_LOCK and count % WORD_W == 0 and count <= WORD_W * (frame_len + 2):
                word_index = count // WORD_W - 1
                out.update(word_valid=1, word_index=word_index, word_data=shift_next & WORD_MASK,
                           word_first=int(word_index == 0), word_is_data=int(word_index < frame_len),
                           word_is_sum2=int(word_index == frame_len),
                           word_is_sum1=int(word_index == frame_len + 1))
    out["lock_next"] = int(out["fs_state_next"] == FS_LOCK)
    return out


def fletcher_mod(value):
    """m(v) = v mod 65535, as one conditional subtraction on a 17-bit sum."""
    return value - FLETCHER_MOD if value >= FLETCHER_MOD else value


def fletcher(word_valid, word_first, word_is_data, word_is_sum2, word_is_sum1, word_data, sum1, sum2,
             check_match, frame_close=0, frame_confirmed=0):
    """Fletcher-32 step: the running sums over the data words, check_match over the received
    sum2 and sum1 words, and sum_ok = frame_close and frame_confirmed and check_match (the
    frame close of section 6, meaningful with frame_close)."""
    sum1_next, sum2_next, check_match_next = sum1, sum2, check_match
    word = fletcher_mod(word_data)
    if word_valid and word_first:
        sum1_next = word
        sum2_next = sum1_next
    elif word_valid and word_is_data:
        sum1_next = fletcher_mod(sum1 + word_data)
        sum2_next = fletcher_mod(sum2 + sum1_next)
    elif word_valid and word_is_sum2:
        check_match_next = int(word == sum2)
    elif word_valid and word_is_sum1:
        check_match_next = int(bool(check_match) and word == sum1)
    sum_ok = int(bool(frame_close) and bool(frame_confirmed) and bool(check_match))
    return dict(sum1_next=sum1_next, sum2_next=sum2_next, check_match_next=check_match_next, sum_ok=sum_ok)


# ---------------------------------------------------------------- 4.3 configuration check
SYNC_CHECK_OFFSETS = 8


def sync_distance(sync_word, offset):
    """d_k = popcount(S[31-k:0] xor S[31:k]): the bits of the 32 - k overlap in which the
    sync word S differs from itself shifted by k bits (4.3, sync-word check; d_1 counts the
    transitions)."""
    word = int(sync_word) & SYNC_MASK
    return bin((word ^ (word >> offset)) & ((1 << (SYNC_W - offset)) - 1)).count("1")


def sync_transitions(sync_word):
    """Transitions of a sync word: d_1."""
    return sync_distance(sync_word, 1)


def sync_word_ok(sync_word, sync_errs=2):
    """The sync-word check (4.3): for every k = 1 .. SYNC_CHECK_OFFSETS, SYNC_ERRS < d_k and
    d_k + k < 32 - SYNC_ERRS, so that no window 1 to 8 bits off matches in either polarity."""
    for offset in range(1, SYNC_CHECK_OFFSETS + 1):
        distance = sync_distance(sync_word, offset)
        if not (sync_errs < distance and distance + offset < SYNC_W - sync_errs):
            return False
    return True


def cfg_check(channel, enable, bit_rate, frame_len, sync_word, channels=8, phase_w=24, maxlen=256, sync_errs=2):
    """'drop' (channel >= CHANNELS), 'disable' (enable = 0), 'enable', or 'reject'
    (enable = 1 with bad settings: a frame length outside 1 .. MAXLEN, a bit-rate word
    outside [BIT_RATE_MIN, BIT_RATE_MAX] or a sync word that fails the sync-word check;
    err_input set, applies as a disable). A disable write is not checked."""
    if channel >= channels:
        return "drop"
    if not enable:
        return "disable"
    if (1 <= frame_len <= maxlen and bit_rate_min(phase_w) <= bit_rate <= bit_rate_max(phase_w)
            and sync_word_ok(sync_word, sync_errs)):
        return "enable"
    return "reject"


# ---------------------------------------------------------------- 4.4 context, sections 5 and 6 per channel
SETTING_FIELDS = ("bit_rate", "carrier_kp", "carrier_ki", "carrier_kf", "bit_kp", "bit_ki", "sync_word",
                  "frame_len")
TRACE_FIELDS = ("index", "mid", "carrier_freq", "carrier_phase", "agc_code", "agc_average", "bit_phase",
                "bit_rate_adjust", "phase_error", "timing_error", "norm_i", "norm_q", "fll_error",
                "lock_average", "carrier_lock", "timing_average", "timing_lock")


def initial_context(bit_rate_word, smp_w=12, phase_w=24):
    """Initial value of every context partition (specification 4.4), used on restart."""
    return dict(carrier_phase=0, carrier_freq=0, bit_phase=0, bit_rate_adjust=0, bit_second_half=0,
                acc_i=0, acc_q=0, first_half_i=0,
                agc_code=agc_initial(bit_rate_word, smp_w, phase_w), agc_average=AGC_AVG_INIT << AGC_AVG_FRAC,
                prev_abs_i=0, prev_norm_i=0, prev_norm_q=0, lock_average=0, carrier_lock=0,
                timing_average=TL_INIT, timing_lock=0,
                fs_state=FS_SCAN, shift_reg=0, polarity=0, bit_count=0, miss_count=0,
                sum1=0, sum2=0, check_match=0, sync_seen=0, suspect_count=0)


@functools.lru_cache(maxsize=None)
def _full_tables(dco_table_w):
    """sin and cos for every table address, as arrays for the vectorized window."""
    pairs = [dco_lookup(address, dco_table_w) for address in range(1 << dco_table_w)]
    return (np.array([p[0] for p in pairs], dtype=np.int64), np.array([p[1] for p in pairs], dtype=np.int64))


class ChannelModel:
    """One channel from its restart on, under one set of cfg settings.

    Outputs, in order: bits (sample index, bit_decision, polarity used), lock_events
    (sample index, 1 entering / 0 leaving LOCK), frames (dicts: channel, words, sum_ok,
    index of the sample of the frame close, the boundary 32 bits after the sum1 word) and,
    with trace=True, one trace record per strobe (TRACE_FIELDS, values after the update).
    A frame enters frames only at its close: one whose slot has not closed when the channel
    stops (cfg write, reset, end of the samples) is never delivered."""

    def __init__(self, settings, channel=0, trace=False, **params):
        self.params = dict(DEFAULTS)
        self.params.update(params)
        self.settings = {name: int(settings[name]) for name in SETTING_FIELDS}
        self.channel = channel
        self.context = initial_context(self.settings["bit_rate"], self.params["smp_w"], self.params["phase_w"])
        self.bits = []
        self.lock_events = []
        self.frames = []
        self.status = []
        self.words_in_frame = None
        self.trace = {name: [] for name in TRACE_FIELDS} if trace else None

    @property
    def locked(self):
        return self.context["fs_state"] == FS_LOCK

    def leave_lock(self, index):
        """A cfg write or reset at this sample index clears lock (the channel stops here)."""
        if self.locked:
            self.lock_events.append((index, 0))
            self.context.update(fs_state=FS_SCAN, sync_seen=0, suspect_count=0)

    def trace_arrays(self):
        return {name: np.asarray(values, dtype=np.int64) for name, values in self.trace.items()}

    # ------------------------------------------------------------ shared by both paths
    def _bit_and_frame(self, decision, index):
        """Frame sync and Fletcher-32 on a boundary sample (section 6), and the status record
        of a frame boundary (section 7.4): the frame-sync fields after the boundary, agc_code
        and carrier_lock as this sample wrote them to partition C (the loops ran first)."""
        ctx, prm, cfg = self.context, self.params, self.settings
        self.bits.append((index, decision, ctx["polarity"]))
        sync = frame_sync(1, decision, cfg["sync_word"], cfg["frame_len"], ctx["fs_state"], ctx["shift_reg"],
                          ctx["polarity"], ctx["bit_count"], ctx["miss_count"], prm["maxlen"],
                          prm["sync_errs"], prm["miss_limit"], sync_seen=ctx["sync_seen"],
                          suspect_count=ctx["suspect_count"], check_match=ctx["check_match"])
        check = fletcher(sync["word_valid"], sync["word_first"], sync["word_is_data"], sync["word_is_sum2"],
                         sync["word_is_sum1"], sync["word_data"], ctx["sum1"], ctx["sum2"], ctx["check_match"],
                         sync["frame_close"], sync["frame_confirmed"])
        if sync["lock_next"] != int(ctx["fs_state"] == FS_LOCK):
            self.lock_events.append((index, sync["lock_next"]))
        if sync["frame_boundary"]:
            self.status.append(dict(channel=self.channel, state=sync["fs_state_next"],
                                    sync_errors=sync["sync_errors"], polarity=sync["polarity_next"],
                                    miss_count=sync["miss_count_next"], agc_gain=ctx["agc_code"],
                                    carrier_lock=ctx["carrier_lock"], index=index))
        if sync["word_valid"]:
            if sync["word_first"]:
                self.words_in_frame = []
            if sync["word_is_data"] and self.words_in_frame is not None:
                self.words_in_frame.append(sync["word_data"])
        if sync["frame_close"]:
            # Every slot that ends in LOCK started in LOCK, so all its words were assembled.
            words = self.words_in_frame
            if words is None or len(words) != cfg["frame_len"]:
                raise AssertionError("frame close at sample %d without a whole frame" % index)
            self.frames.append(dict(channel=self.channel, words=words, sum_ok=check["sum_ok"], index=index))
            self.words_in_frame = None
        ctx.update(fs_state=sync["fs_state_next"], shift_reg=sync["shift_reg_next"],
                   polarity=sync["polarity_next"], bit_count=sync["bit_count_next"],
                   miss_count=sync["miss_count_next"], sum1=check["sum1_next"], sum2=check["sum2_next"],
                   check_match=check["check_match_next"], sync_seen=sync["sync_seen_next"],
                   suspect_count=sync["suspect_count_next"])

    def _record(self, index, mid, phase_error, timing_error, norm_i, norm_q, fll_error):
        if self.trace is not None:
            ctx = self.context
            for name, value in zip(TRACE_FIELDS, (index, mid, ctx["carrier_freq"], ctx["carrier_phase"],
                                                  ctx["agc_code"], ctx["agc_average"], ctx["bit_phase"],
                                                  ctx["bit_rate_adjust"], phase_error,
                                                  timing_error if mid else 0, norm_i, norm_q, fll_error,
                                                  ctx["lock_average"], ctx["carrier_lock"],
                                                  ctx["timing_average"], ctx["timing_lock"])):
                self.trace[name].append(value)

    def _loops(self, dump, mid, boundary, carrier_adv, bit_adv, second_half_adv, index):
        """P5 .. P7 of one sample, in the specification's order: normalize with the current
        code; detectors on the normalized sums; AGC level, lock detectors and the previous
        window (partition C, strobe only; the timing lock detector on a boundary only, with
        the previous window before this sample's); loop filters, whose frequency aid is gated
        by the carrier_lock and whose timing gear (bit_kp_gear) by the timing_lock read with
        partition C, not by this sample's update. bit_second_half is written with partition A
        on every sample (bit_second_half_advanced)."""
        ctx, prm, cfg = self.context, self.params, self.settings
        strobe = mid or boundary
        norm_i, norm_q = agc_normalize(dump["dump_i"], dump["dump_q"], ctx["agc_code"])
        phase_error = costas_detector(norm_i, norm_q)
        fll_error = fll_detector(norm_i, norm_q, ctx["prev_norm_i"], ctx["prev_norm_q"])
        abs_i, timing_error = bit_sync_detector(norm_i, ctx["prev_abs_i"])
        carrier_lock = ctx["carrier_lock"]
        carrier_phase, carrier_freq = costas_filter(phase_error, fll_error, 1 - carrier_lock, strobe,
                                                    cfg["carrier_kp"], cfg["carrier_ki"], cfg["carrier_kf"],
                                                    carrier_adv, ctx["carrier_freq"], prm["phase_w"])
        bit_phase, bit_rate_adjust, prev_abs_i = bit_sync_filter(
            timing_error, abs_i, ctx["prev_abs_i"], mid, boundary, bit_kp_gear(cfg["bit_kp"], ctx["timing_lock"]),
            cfg["bit_ki"], bit_adv, ctx["bit_rate_adjust"], prm["phase_w"])
        ctx.update(carrier_phase=carrier_phase, carrier_freq=carrier_freq, bit_phase=bit_phase,
                   bit_rate_adjust=bit_rate_adjust, bit_second_half=second_half_adv, acc_i=dump["acc_i_next"],
                   acc_q=dump["acc_q_next"], first_half_i=dump["first_half_i_next"])
        if strobe:
            agc_code, agc_average = agc_level(norm_i, norm_q, ctx["agc_code"], ctx["agc_average"],
                                              carrier_lock, prm["smp_w"])
            lock_average, carrier_lock_next = carrier_lock_detector(norm_i, norm_q, ctx["lock_average"],
                                                                    carrier_lock)
            timing_average, timing_lock_next = (timing_lock_detector(norm_i, ctx["prev_norm_i"],
                                                                     ctx["timing_average"], ctx["timing_lock"])
                                                if boundary else (ctx["timing_average"], ctx["timing_lock"]))
            ctx.update(agc_code=agc_code, agc_average=agc_average, prev_abs_i=prev_abs_i, prev_norm_i=norm_i,
                       prev_norm_q=norm_q, lock_average=lock_average, carrier_lock=carrier_lock_next,
                       timing_average=timing_average, timing_lock=timing_lock_next)
            self._record(index, mid, phase_error, timing_error, norm_i, norm_q, fll_error)
        if boundary:
            self._bit_and_frame(bit_decision(dump["bit_sum"]), index)

    # ------------------------------------------------------------ per-sample path (section 5 as written)
    def step(self, sample, index):
        ctx, prm, cfg = self.context, self.params, self.settings
        phase_w, table_w = prm["phase_w"], prm["dco_table_w"]
        carrier_adv = dco_advance(ctx["carrier_phase"], ctx["carrier_freq"], phase_w, prm["carrier_inc"])
        bit_adv, mid, boundary, second_half_adv = bit_nco(ctx["bit_phase"], cfg["bit_rate"],
                                                          ctx["bit_rate_adjust"], phase_w, ctx["bit_second_half"])
        dco_sin, dco_cos = dco_lookup(table_address(ctx["carrier_phase"], phase_w, table_w), table_w)
        mix_i, mix_q = mixer(sample, dco_sin, dco_cos, prm["smp_w"])
        dump = integrator(mix_i, mix_q, ctx["acc_i"], ctx["acc_q"], ctx["first_half_i"], mid, boundary)
        self._loops(dump, mid, boundary, carrier_adv, bit_adv, second_half_adv, index)

    # ------------------------------------------------------------ fast path: one half-bit window at a time
    def _strobe(self, sample, carrier_phase, carrier_adv, bit_adv, mid, index):
        """The strobe sample of a window: the same unit functions as step(), after the
        window's earlier samples were summed into acc_i and acc_q. A mid sets
        bit_second_half, a boundary clears it."""
        ctx, prm = self.context, self.params
        phase_w, table_w = prm["phase_w"], prm["dco_table_w"]
        boundary = 1 - mid
        dco_sin, dco_cos = dco_lookup(table_address(carrier_phase, phase_w, table_w), table_w)
        mix_i, mix_q = mixer(sample, dco_sin, dco_cos, prm["smp_w"])
        dump = integrator(mix_i, mix_q, ctx["acc_i"], ctx["acc_q"], ctx["first_half_i"], mid, boundary)
        self._loops(dump, mid, boundary, carrier_adv, bit_adv, mid, index)

    def run(self, samples, first_index=0, fast=True):
        """Process consecutive samples of this channel; first_index is the channel-sample
        index of samples[0] (used to time-stamp the outputs)."""
        samples = np.asarray(samples, dtype=np.int64)
        if not fast:
            for offset, sample in enumerate(samples.tolist()):
                self.step(sample, first_index + offset)
            return
        ctx, prm, cfg = self.context, self.params, self.settings
        phase_w = prm["phase_w"]
        phase_mask = (1 << phase_w) - 1
        half_turn = 1 << (phase_w - 1)
        address_shift = phase_w - prm["dco_table_w"]
        sin_full, cos_full = _full_tables(prm["dco_table_w"])
        position, total = 0, len(samples)
        while position < total:
            # The loop terms change only at strobes, so both steps are constant in a window,
            # including the floors of bit_rate_adjust >>> 8 and carrier_freq >>> 8, and so is
            # bit_second_half (written back unchanged between strobes).
            bit_step = cfg["bit_rate"] + (ctx["bit_rate_adjust"] >> RATE_FRAC)
            carrier_step = prm["carrier_inc"] + (ctx["carrier_freq"] >> FREQ_FRAC)
            bit_phase = ctx["bit_phase"]
            # The next strobe is a mid only before the bit's mid (flag clear) below the half
            # turn; after a mid it is the boundary, also when a retarding step put the phase
            # back below the half turn.
            next_is_mid = not ctx["bit_second_half"] and bit_phase < half_turn
            target = half_turn if next_is_mid else 2 * half_turn
            # Offset of the first sample whose advanced bit phase reaches the target.
            strobe_offset = (target - bit_phase - 1) // bit_step
            has_strobe = position + strobe_offset < total
            count = strobe_offset + 1 if has_strobe else total - position
            summed = count - 1 if has_strobe else count
            carrier_phase = ctx["carrier_phase"]
            if summed:
                phases = (carrier_phase + carrier_step * np.arange(summed, dtype=np.int64)) & phase_mask
                address = phases >> address_shift
                window = samples[position:position + summed]
                mix_max = (1 << (prm["smp_w"] - 1)) - 1
                mix_i = np.minimum((window * cos_full[address] + MIX_ROUND) >> MIX_SHIFT, mix_max)
                mix_q = np.minimum((-(window * sin_full[address]) + MIX_ROUND) >> MIX_SHIFT, mix_max)
                ctx["acc_i"] += int(mix_i.sum())
                ctx["acc_q"] += int(mix_q.sum())
            if not has_strobe:
                ctx["carrier_phase"] = (carrier_phase + carrier_step * count) & phase_mask
                ctx["bit_phase"] = bit_phase + bit_step * count
                break
            last_phase = (carrier_phase + carrier_step * summed) & phase_mask
            self._strobe(int(samples[position + summed]), last_phase, (last_phase + carrier_step) & phase_mask,
                         (bit_phase + bit_step * count) & phase_mask, int(next_is_mid),
                         first_index + position + summed)
            position += count


def run_channel(samples, settings, fast=True, trace=False, first_index=0, **params):
    """Convenience: a fresh channel (restart) under settings, run over samples."""
    model = ChannelModel(settings, trace=trace, **params)
    model.run(samples, first_index, fast)
    return model


# ---------------------------------------------------------------- block: cfg, reset, frame delivery
CFG_COLUMNS = ("at", "enable") + SETTING_FIELDS


def run_block(stim, fast=True, **params):
    """Expected frames and lock events of the block for one stimulus.

    stim (the arrays of stim.npz, as written by the stimulus writer):
      channels        channel numbers that carry samples
      samples_<ch>    that channel's samples in its own order
      cfg_<ch>        rows in CFG_COLUMNS order (at, enable, then SETTING_FIELDS): the write
                      applies before sample index at
      reset           channel-sample indices before which rst is pulsed (all channels);
                      cfg rows at the same index as a reset apply after it
    params: block parameters (DEFAULTS), e.g. channels=16.

    Returns {channel: {"epochs": [{"frames": [(words, sum_ok)], "locks": [index],
    "lock_events": [(index, entering)], "frame_index": [index], "status": [STATUS_FIELDS
    tuples]}]}}, one epoch per stretch between resets. Frames and status records are in the
    channel's delivery order. The model has no sink timing: it predicts no overrun drop and
    no status record dropped by a full status FIFO, and frames or records formed just before
    a reset may be lost in the block; the scoreboard accounts for these."""
    prm = dict(DEFAULTS)
    prm.update(params)
    resets = sorted(int(r) for r in np.asarray(stim.get("reset", []), dtype=np.int64).ravel())
    result = {}
    for channel in [int(c) for c in np.asarray(stim["channels"]).ravel()]:
        samples = np.asarray(stim["samples_%d" % channel], dtype=np.int64)
        rows = np.asarray(stim.get("cfg_%d" % channel, np.zeros((0, len(CFG_COLUMNS)))), dtype=np.int64)
        events = [(at, 0, order, None) for order, at in enumerate(resets)]
        events += [(int(row[0]), 1, order, row) for order, row in enumerate(rows.reshape(-1, len(CFG_COLUMNS)))]
        epochs = [_new_epoch()]
        model, position = None, 0

        def retire(index):
            if model is not None:
                model.leave_lock(index)
                _harvest(model, epochs[-1])

        for at, kind, _, row in sorted(events, key=lambda e: (e[0], e[1], e[2])):
            at = min(at, len(samples))
            if model is not None:
                model.run(samples[position:at], position, fast)
            position = at
            if kind == 0:
                retire(at)
                model = None
                epochs.append(_new_epoch())
                continue
            cfg = dict(zip(CFG_COLUMNS, (int(v) for v in row)))
            action = cfg_check(channel, cfg["enable"], cfg["bit_rate"], cfg["frame_len"], cfg["sync_word"],
                               prm["channels"], prm["phase_w"], prm["maxlen"], prm["sync_errs"])
            if action == "drop":
                continue
            retire(at)
            model = ChannelModel(cfg, channel, **_model_params(prm)) if action == "enable" else None
        if model is not None:
            model.run(samples[position:], position, fast)
            retire(len(samples))
        result[channel] = {"epochs": epochs}
    return result


# The stimulus writer calls the block model by this name.
run_stimulus = run_block


def _model_params(prm):
    return {name: prm[name] for name in DEFAULTS if name != "channels"}


STATUS_FIELDS = ("state", "sync_errors", "polarity", "miss_count", "agc_gain", "carrier_lock", "index")


def _new_epoch():
    return {"frames": [], "locks": [], "lock_events": [], "frame_index": [], "status": []}


def _harvest(model, epoch):
    for index, entering in model.lock_events:
        epoch["lock_events"].append((index, entering))
        if entering:
            epoch["locks"].append(index)
    for frame in model.frames:
        epoch["frames"].append((list(frame["words"]), frame["sum_ok"]))
        epoch["frame_index"].append(frame["index"])
    for record in model.status:
        epoch["status"].append(tuple(record[name] for name in STATUS_FIELDS))


def expected_lines(result):
    """expected.txt: per epoch (an R line starts every epoch after the first), per channel its
    L lines (sample index of entering LOCK), F lines (sum_ok, N, data words in hex) and S lines
    (status records in order: state, sync_errors, polarity, miss_count, agc_gain, carrier_lock,
    sample index of the boundary); E ends."""
    lines = []
    n_epochs = max((len(r["epochs"]) for r in result.values()), default=1)
    for epoch in range(n_epochs):
        if epoch:
            lines.append("R %d" % epoch)
        for channel in sorted(result):
            epochs = result[channel]["epochs"]
            if epoch >= len(epochs):
                continue
            lines += ["L %X %d" % (channel, index) for index in epochs[epoch]["locks"]]
            lines += ["F %X %d %d %s" % (channel, int(bool(ok)), len(words), " ".join("%04X" % w for w in words))
                      for words, ok in epochs[epoch]["frames"]]
            lines += ["S %X %s" % (channel, " ".join("%d" % value for value in record))
                      for record in epochs[epoch].get("status", [])]
    lines.append("E")
    return lines


def write_expected(path, result):
    with open(path, "w") as handle:
        handle.write("\n".join(expected_lines(result)) + "\n")
