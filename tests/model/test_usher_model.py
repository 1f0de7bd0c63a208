# Self-checks of the receiver model against the block specification: unit functions,
# the fast window path against the per-sample path, acquisition on a clean signal and
# the block's cfg and reset semantics. Run: python3 tests/model/test_usher_model.py
import math
import os
import sys
import tempfile
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import usher_model as model  # noqa: E402

SYNC_WORD = 0x1ACFFC1D
RESULTS = []
# Loop shifts of the specification's settings table, by samples per bit:
# (carrier_kp, carrier_ki, carrier_kf, bit_kp, bit_ki).
TABLE_SHIFTS = {5000: (3, 5, 3, 3, 13), 2500: (3, 4, 2, 3, 13), 625: (3, 4, 0, 3, 11), 156: (4, 4, 0, 3, 9),
                78: (6, 6, 0, 4, 10)}


def check(name):
    def register(function):
        RESULTS.append((name, function))
        return function
    return register


def settings_for(samples_per_bit, frame_len=4, sync_word=SYNC_WORD, bit_rate=None):
    shifts = TABLE_SHIFTS[min(TABLE_SHIFTS, key=lambda ns: abs(math.log(ns / samples_per_bit)))]
    word = bit_rate if bit_rate is not None else int(round(2 ** 24 / samples_per_bit))
    return dict(bit_rate=word, carrier_kp=shifts[0], carrier_ki=shifts[1], carrier_kf=shifts[2],
                bit_kp=shifts[3], bit_ki=shifts[4], sync_word=sync_word, frame_len=frame_len)


def fletcher_reference(words):
    sum1 = sum2 = 0
    for word in words:
        sum1 = (sum1 + word) % 65535
        sum2 = (sum2 + sum1) % 65535
    return sum2, sum1


def frame_line_bits(payload, sync_word=SYNC_WORD, checksum=None):
    sum2, sum1 = checksum if checksum is not None else fletcher_reference(payload)
    bits = [(sync_word >> (31 - k)) & 1 for k in range(32)]
    for word in list(payload) + [sum2, sum1]:
        bits += [(word >> (15 - k)) & 1 for k in range(16)]
    return bits


def bpsk(line_bits, samples_per_bit, amplitude, offset_hz=0.0, phase=0.3, timing=0.4, sigma=0.0, seed=0):
    """Minimal transmitter for the self-check: NRZ-L BPSK on 1 MHz at 5 MS/s."""
    rng = np.random.default_rng(seed)
    count = int(len(line_bits) * samples_per_bit)
    n = np.arange(count)
    symbol = 2.0 * np.asarray(line_bits)[np.minimum((n / samples_per_bit + timing).astype(np.int64),
                                                    len(line_bits) - 1)] - 1.0
    wave = amplitude * symbol * np.cos(2 * np.pi * n * (1e6 + offset_hz) / 5e6 + phase)
    if sigma:
        wave = wave + rng.normal(0.0, sigma, count)
    return np.clip(np.rint(wave), -2048, 2047).astype(np.int64)


# ---------------------------------------------------------------- unit functions
@check("derived values equal the specification's defaults")
def _():
    expected = dict(CH_W=3, ACC_W=25, FREQ_W=20, FREQ_LIMIT=262144, RATE_W=19, RATE_LIMIT=131072,
                    CARRIER_PD_SHIFT=4, TED_SHIFT=12, AGC_SHIFT_MAX=24, AGC_CODE_MAX=199, AGC_INIT_BASE=26,
                    BIT_RATE_MIN=3355,
                    BIT_RATE_MAX=214748, WORD_IDX_W=8, PAGE_WORDS=256, RAM_DEPTH=4096, FRAME_CNT_W=13)
    got = model.derived()
    assert got == expected, got
    assert model.bit_rate_min() == round(1000 / 5e6 * 2 ** 24) and model.bit_rate_max() == round(64000 / 5e6 * 2 ** 24)


@check("sine table equals the floating-point formula for every legal DCO_TABLE_W")
def _():
    for table_w in range(6, 13):
        quarter = 1 << (table_w - 2)
        for index, entry in enumerate(model.dco_table(table_w)):
            value = 2047 * math.sin((index + 0.5) * math.pi / (2 * quarter))
            rounded = int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)
            assert entry == rounded, (table_w, index, entry, value)
            # A tie would make float and exact rounding disagree; none is near.
            assert abs(abs(value - math.floor(value)) - 0.5) > 1e-6, (table_w, index)
    assert len(model.dco_table(10)) == 256 and max(model.dco_table(10)) <= model.DCO_AMPLITUDE


@check("quadrant folding gives sin and cos of 2 pi (a + 0.5) / 2^DCO_TABLE_W")
def _():
    for table_w in (6, 10, 12):
        size = 1 << table_w
        for address in range(size):
            dco_sin, dco_cos = model.dco_lookup(address, table_w)
            angle = 2 * math.pi * (address + 0.5) / size
            assert abs(dco_sin - 2047 * math.sin(angle)) <= 0.5 + 1e-9, (table_w, address)
            assert abs(dco_cos - 2047 * math.cos(angle)) <= 0.5 + 1e-9, (table_w, address)


@check("carrier phase advance wraps modulo 2^PHASE_W and floors carrier_freq >>> 8")
def _():
    assert model.dco_advance(0, 0) == 3355443
    assert model.dco_advance((1 << 24) - 1, 0) == 3355442
    assert model.dco_advance(0, -1) == 3355443 - 1  # -1 >>> 8 = -1
    assert model.dco_advance(0, -256) == 3355442 and model.dco_advance(0, -257) == 3355441
    assert model.dco_advance(0, 255) == 3355443 and model.dco_advance(0, 256) == 3355444
    assert model.table_address(0xFFC000) == 0x3FF


@check("mixer rounds x*dco/2048 half up, negation before rounding, fits SMP_W")
def _():
    rng = np.random.default_rng(1)
    cases = [(1, 1024, 1024), (-1, 1024, 1024), (-2048, 2047, 2047), (2047, -2047, -2047), (-2048, -2047, 2047)]
    cases += [tuple(int(v) for v in row) for row in rng.integers([-2048, -2047, -2047], [2048, 2048, 2048], (2000, 3))]
    for sample, dco_sin, dco_cos in cases:
        mix_i, mix_q = model.mixer(sample, dco_sin, dco_cos)
        assert mix_i == math.floor(Fraction(sample * dco_cos, 2048) + Fraction(1, 2))
        assert mix_q == math.floor(Fraction(-sample * dco_sin, 2048) + Fraction(1, 2))
        assert model.fits_signed(mix_i, 12) and model.fits_signed(mix_q, 12)
    assert model.mixer(1, 1024, 1024) == (1, 0)  # +0.5 rounds up, -0.5 rounds up to 0


@check("bit NCO: mid on the half crossing, boundary on the carry, one strobe per sample at most")
def _():
    half, full = 1 << 23, 1 << 24
    # (bit_phase_advanced, mid, boundary, bit_second_half_advanced), flag clear before the mid
    assert model.bit_nco(half - 10, 10, 0) == (half, 1, 0, 1)
    assert model.bit_nco(half - 11, 10, 0) == (half - 1, 0, 0, 0)
    assert model.bit_nco(full - 10, 10, 0, bit_second_half=1) == (0, 0, 1, 0)
    assert model.bit_nco(full - 11, 10, 0, bit_second_half=1) == (full - 1, 0, 0, 1)
    assert model.bit_nco(half - 5, 10, -256 * 5) == (half, 1, 0, 1)   # adjust >>> 8 = -5
    assert model.bit_nco(half - 5, 10, -1) == (half + 4, 1, 0, 1)       # -1 >>> 8 = -1
    for word in (3355, 26844, 214748):
        phase, flag, mids, boundaries = 0, 0, 0, 0
        for _ in range(200000):
            phase, mid, boundary, flag = model.bit_nco(phase, word, 0, bit_second_half=flag)
            assert mid + boundary <= 1
            mids += mid
            boundaries += boundary
        assert boundaries == 200000 * word // full and abs(mids - boundaries) <= 1


@check("integrator dumps on strobes, keeps the first half, forms the bit sum")
def _():
    out = model.integrator(3, -4, 100, 200, 7, 0, 0)
    assert out == dict(acc_i_next=103, acc_q_next=196, first_half_i_next=7, dump_i=103, dump_q=196, bit_sum=110)
    out = model.integrator(3, -4, 100, 200, 7, 1, 0)
    assert out == dict(acc_i_next=0, acc_q_next=0, first_half_i_next=103, dump_i=103, dump_q=196, bit_sum=110)
    out = model.integrator(3, -4, 100, 200, -500, 0, 1)
    assert out == dict(acc_i_next=0, acc_q_next=0, first_half_i_next=-500, dump_i=103, dump_q=196, bit_sum=-397)


@check("AGC gain code: shift and mantissa, every code step 1.03 dB or less, code 8s + 7 = shift s")
def _():
    assert model.agc_gain(0) == (0, 15) and model.agc_gain(39) == (4, 8) and model.agc_gain(199) == (24, 8)
    assert model.agc_code_max() == 199 and model.agc_code_max(16) == 231 and model.agc_code_max(8) == 167
    gains = [Fraction(2 * (15 - (code % 8)), 2 ** (code // 8)) for code in range(model.agc_code_max() + 1)]
    steps = [20 * math.log10(gains[code] / gains[code + 1]) for code in range(len(gains) - 1)]
    assert 0 < min(steps) and max(steps) < 1.03, (min(steps), max(steps))
    assert all(gains[8 * shift + 7] == Fraction(16, 2 ** shift) for shift in range(25))


@check("AGC normalization: mantissa times dump, doubled, flooring shift, saturation")
def _():
    assert model.agc_normalize(1000, -1000, 39) == (1000, -1000)      # shift 4, mant 8: x16 >> 4
    assert model.agc_normalize(1000, -1000, 32) == (1875, -1875)      # mant 15: 30000 >> 4
    assert model.agc_normalize(1000, -1001, 38) == (1125, -1127)      # mant 9: 18000, -18018 >> 4
    assert model.agc_normalize(-1, 1, 87) == (-1, 0)                  # flooring shift
    assert model.agc_normalize(1 << 20, -(1 << 20), 39) == (2047, -2047)
    assert model.agc_normalize(136, -137, 32) == (255, -257)          # 4080 >> 4, -4110 >> 4


@check("AGC level: two-gear average, band with hysteresis, one step, restart from the centre")
def _():
    centre = 940 << 6
    assert model.agc_level(0, 0, 47, centre, 0) == (47, centre - (centre >> 3))     # 52640 > 800 << 6
    assert model.agc_level(0, 0, 47, centre, 1) == (47, centre - (centre >> 6))     # slow gear
    assert model.agc_level(2047, -2047, 47, centre, 0) == (48, centre)            # 85392 > 1100 << 6
    assert model.agc_level(2047, -2047, 47, centre, 1) == (47, centre + 201856 // 64)
    assert model.agc_level(2047, 2047, 199, 4094 << 6, 0) == (199, 4094 << 6)     # no code above the max
    assert model.agc_level(0, 0, 40, 51300, 0) == (39, centre)                     # 51300 - 6413 < 51200
    assert model.agc_level(0, 0, 0, 51300, 0) == (0, 44887)                        # no code below 0
    assert model.agc_level(0, 0, 3, 1, 1) == (2, centre)                           # 1 + (-1 >> 6) = 0
    assert model.agc_level(550, 550, 9, 1100 << 6, 0) == (9, 1100 << 6)           # at the edge: no step
    assert model.agc_level(551, 550, 9, 1100 << 6, 0) == (10, centre)             # + 64 >> 3 = 8
    assert model.agc_level(551, 550, 9, (1100 << 6) - 64, 0) == (9, (1100 << 6) - 48)
    assert model.agc_level(400, 399, 9, 800 << 6, 0) == (8, centre)               # -64 >> 3 = -8
    assert (4094 << 6) < (1 << model.AGC_AVG_W)


@check("AGC initial code from the bit-rate word: 8 (26 - msb(W)) + 7, clamped")
def _():
    assert model.agc_initial(3355) == 127 and model.agc_initial(26844) == 103 and model.agc_initial(214748) == 79
    assert model.agc_initial(1) == 199 and model.agc_initial((1 << 24) - 1) == 31
    assert model.agc_initial(4096) == 119 and model.agc_initial(4095) == 127


@check("frequency aid: cross product, sign-corrected by the dot product, fits FLL_W")
def _():
    assert model.fll_detector(1000, 0, 1000, 0) == 0
    assert model.fll_detector(0, 1000, 1000, 0) == 1000000        # +90 degrees, dot 0 counts as >= 0
    assert model.fll_detector(707, 707, 1000, 0) == 707000        # +45 degrees
    assert model.fll_detector(-707, -707, 1000, 0) == 707000      # +45 degrees and a data transition
    assert model.fll_detector(707, -707, 1000, 0) == -707000      # -45 degrees
    assert model.fll_detector(-707, 707, 1000, 0) == -707000      # -45 degrees and a transition
    assert model.fll_detector(-2047, 2047, 2047, 2047) == 2 * 2047 * 2047
    assert model.fll_detector(2047, -2047, 2047, 2047) == -2 * 2047 * 2047
    assert model.fits_signed(2 * 2047 * 2047, model.FLL_W) and model.fits_signed(-2 * 2047 * 2047, model.FLL_W)


@check("carrier lock detector: average of |I| - |Q|, CL_ON to lock, CL_OFF to stay locked")
def _():
    assert model.carrier_lock_detector(940, 0, 0, 0) == (940, 0)          # 15040 >> 4
    assert model.carrier_lock_detector(-940, 3, 6000, 0) == (6562, 1)     # 6000 + (15040 - 48 - 6000) // 16
    assert model.carrier_lock_detector(0, 500, 3100, 1) == (2406, 1)      # -11100 >> 4 = -694; 2406 >= 128 << 4
    assert model.carrier_lock_detector(0, 500, 2700, 1) == (2031, 0)      # -10700 >> 4 = -669
    assert model.carrier_lock_detector(300, -100, 5000, 1) == (4887, 1)   # 4887 >= 192 << 4
    assert model.carrier_lock_detector(300, -100, 5000, 0) == (4887, 0)   # 4887 < 384 << 4
    assert model.carrier_lock_detector(100, 100, 6144, 0) == (5760, 0)
    assert model.carrier_lock_detector(400, 16, 6144, 0) == (6144, 1)     # at CL_ON: locks
    assert model.carrier_lock_detector(130, 2, 2048, 1) == (2048, 1)      # at CL_OFF: stays
    assert model.carrier_lock_detector(129, 2, 2048, 1) == (2047, 0)      # -16 >> 4 = -1: below CL_OFF
    assert model.fits_signed(2047 << 4, model.CL_AVG_W) and model.fits_signed(-2047 << 4, model.CL_AVG_W)


@check("Costas detector and PI filter with the frequency aid: sign, shifts, gate, clamp, pass-through")
def _():
    assert model.costas_detector(-3, 5) == -15
    assert model.costas_filter(100, 0, 0, 1, 3, 5, 3, 1000, 0) == (1000 + (1600 >> 3), 1600 >> 9)
    assert model.costas_filter(100, 1000, 1, 1, 3, 5, 3, 1000, 0) == (1200, 3 + (16000 >> 7))
    assert model.costas_filter(100, 1000, 0, 1, 3, 5, 3, 1000, 0) == (1200, 3)     # aid off once locked
    assert model.costas_filter(-100, 0, 1, 1, 3, 5, 3, 10, 0) == ((10 - 200) % (1 << 24), -1600 >> 9)
    assert model.costas_filter(0, -1, 1, 1, 0, 0, 0, 0, 0) == (0, -1)             # -16 >>> 4 = -1
    assert model.costas_filter(0, -1, 1, 1, 0, 0, 1, 0, 5) == (0, 4)              # -16 >>> 5 = -1
    assert model.costas_filter(2047 * 2047, 0, 0, 1, 0, 0, 0, 0, 262100) == ((2047 * 2047 * 16) % (1 << 24), 262144)
    assert model.costas_filter(-2047 * 2047, 0, 0, 1, 0, 0, 0, 0, -262100) == (
        (-2047 * 2047 * 16) % (1 << 24), -262144)
    assert model.costas_filter(0, 2 * 2047 * 2047, 1, 1, 0, 0, 0, 0, 0) == (0, 262144)
    assert model.costas_filter(0, -2 * 2047 * 2047, 1, 1, 0, 0, 0, 0, 0) == (0, -262144)
    # Two opposite terms that cancel before the clamp: the sum is taken exactly, then clamped.
    assert model.costas_filter(-2047 * 2047, 2 * 2047 * 2047, 1, 1, 0, 0, 0, 0, 262144)[1] == 262144
    assert model.costas_filter(12345, 999, 1, 0, 3, 5, 3, 77, -9) == (77, -9)
    assert model.fits_signed(2047 * 2047, model.PD_W) and model.fits_signed(-2047 * 2047, model.PD_W)


@check("early-late gate: error sign, phase clamp to the register's range, rate clamp, boundary update")
def _():
    half, full = 1 << 23, 1 << 24
    assert model.bit_sync_detector(-300, 200) == (300, 100)
    assert model.bit_sync_filter(100, 300, 200, 1, 0, 3, 11, half + 5, 0) == (
        half + 5 + (100 * 4096 >> 3), 100 * 4096 >> 11, 200)
    # A retard at mid may put the phase back below the half turn (the floor is 0, 5.8).
    assert model.bit_sync_filter(-2047, 0, 2047, 1, 0, 0, 0, half + 5, 0) == (
        half + 5 - 2047 * 4096, -131072, 2047)
    assert model.bit_sync_filter(-2047, 0, 2047, 1, 0, 0, 0, 8384511, 0) == (0, -131072, 2047)
    assert model.bit_sync_filter(-2047, 0, 2047, 1, 0, 0, 0, 8384512, 0) == (0, -131072, 2047)
    assert model.bit_sync_filter(-2047, 0, 2047, 1, 0, 0, 0, 8384513, 0) == (1, -131072, 2047)
    assert model.bit_sync_filter(2047, 2047, 0, 1, 0, 0, 0, full - 3, 131000) == (full - 1, 131072, 0)
    assert model.bit_sync_filter(-1, 0, 1, 1, 0, 3, 11, half + 600, 0) == (half + 600 - 512, -2, 1)
    assert model.bit_sync_filter(-1, 0, 1, 1, 0, 3, 11, half + 5, 0) == (half + 5 - 512, -2, 1)
    assert model.bit_sync_filter(55, 400, 345, 0, 1, 3, 11, 1234, -7) == (1234, -7, 400)
    assert model.bit_sync_filter(55, 400, 345, 0, 0, 3, 11, 1234, -7) == (1234, -7, 345)
    assert model.bit_decision(0) == 1 and model.bit_decision(-1) == 0
    assert model.fits_signed(2047 - 0, model.TED_W) and model.fits_signed(0 - 2047, model.TED_W)


@check("timing lock detector (5.9): constants, initial values, split on the sign bits of norm_i and prev_norm_i")
def _():
    assert (model.TL_AVG_W, model.TL_FULL, model.TL_AVG_SHIFT) == (10, 1023, 5)
    assert (model.TL_ON, model.TL_OFF, model.TL_INIT) == (128, 256, 512)
    for word in (3355, 26844, 214748):
        context = model.initial_context(word)
        assert (context["timing_average"], context["timing_lock"]) == (512, 0)
    # From TL_INIT: a split bit adds (1023 - 512) >>> 5 = 15, an unsplit one (0 - 512) >>> 5 = -16.
    # A zero sum has sign bit 0, as a positive one.
    for norm_i, prev_norm_i, split in ((5, -3, 1), (-5, 3, 1), (-5, -3, 0), (5, 3, 0), (0, -1, 1), (-1, 0, 1),
                                       (0, 1, 0), (0, 0, 0), (-2047, -1, 0), (2047, -2047, 1), (1, 2047, 0)):
        expected = (527, 0) if split else (496, 0)
        assert model.timing_lock_detector(norm_i, prev_norm_i, 512, 0) == expected, (norm_i, prev_norm_i)
        assert model.timing_lock_detector(norm_i, prev_norm_i, 512, 1) == expected, (norm_i, prev_norm_i)


@check("timing lock detector (5.9): the step rounds towards minus infinity, the average reaches 0, never exceeds TL_FULL")
def _():
    assert model.timing_lock_detector(7, 7, 1, 1) == (0, 1)          # 1 + (-1 >>> 5) = 1 - 1
    assert model.timing_lock_detector(7, 7, 0, 1) == (0, 1)          # stays at 0
    assert model.timing_lock_detector(7, 7, 33, 0) == (31, 1)        # -33 >>> 5 = -2
    assert model.timing_lock_detector(7, 7, 1023, 1) == (991, 0)     # -1023 >>> 5 = -32
    assert model.timing_lock_detector(7, -7, 1023, 0) == (1023, 0)   # 0 >>> 5 = 0: stays at TL_FULL
    assert model.timing_lock_detector(7, -7, 991, 0) == (992, 0)     # 32 >>> 5 = 1
    assert model.timing_lock_detector(7, -7, 992, 0) == (992, 0)     # 31 >>> 5 = 0: split bits end at 992
    for average in range(1 << model.TL_AVG_W):
        unsplit = model.timing_lock_detector(3, 3, average, 0)[0]
        split = model.timing_lock_detector(3, -3, average, 0)[0]
        # The step of an unsplit bit is floor(-a / 32) = -ceil(a / 32), of a split one floor((1023 - a) / 32).
        assert unsplit == average - (average + 31) // 32 and split == average + (1023 - average) // 32, average
        assert 0 <= unsplit <= average and average <= split <= 1023, average
        assert unsplit < average or average == 0, average
    # A run of unsplit bits from TL_INIT (a - ceil(a / 32) per bit): below TL_ON, so locked,
    # at the 42nd bit (bits 39 to 42: 138, 133, 128 = TL_ON, 124), at 0 from the 107th on.
    average, lock, runs = 512, 0, []
    for bit in range(1, 200):
        average, lock = model.timing_lock_detector(100, 100, average, lock)
        runs.append((bit, average, lock))
    assert [record[1:] for record in runs[38:42]] == [(138, 0), (133, 0), (128, 0), (124, 1)], runs[38:42]
    assert [bit for bit, _, lock in runs if lock][0] == 42 and all(lock for _, _, lock in runs[41:])
    assert [bit for bit, value, _ in runs if value == 0][0] == 107 and all(v == 0 for _, v, _ in runs[106:])


@check("timing lock detector (5.9): TL_ON to lock, TL_OFF to stay locked, unchanged between them")
def _():
    # Unsplit from 132 and 133: 127 and 128 (-132 >>> 5 = -133 >>> 5 = -5).
    assert model.timing_lock_detector(7, 7, 132, 0) == (127, 1)      # below TL_ON: locks
    assert model.timing_lock_detector(7, 7, 133, 0) == (128, 0)      # at TL_ON: stays unlocked
    assert model.timing_lock_detector(7, 7, 133, 1) == (128, 1)      # between: stays locked
    # Split from 231 and 232: 255 and 256 (792 >>> 5 = 791 >>> 5 = 24).
    assert model.timing_lock_detector(7, -7, 231, 1) == (255, 1)     # below TL_OFF: stays locked
    assert model.timing_lock_detector(7, -7, 232, 1) == (256, 0)     # at TL_OFF: unlocks
    assert model.timing_lock_detector(7, -7, 231, 0) == (255, 0)     # between: stays unlocked
    assert model.timing_lock_detector(7, 7, 300, 1) == (290, 0)      # above TL_OFF, falling: unlocked
    assert model.timing_lock_detector(7, -7, 100, 0) == (128, 0)     # 923 >>> 5 = 28: rising to TL_ON, unlocked
    assert model.timing_lock_detector(7, -7, 100, 1) == (128, 1)


@check("timing gear (5.9): bit_kp while locked, bit_kp - 1 while unlocked, bit_kp = 0 has no wider gear")
def _():
    assert [model.bit_kp_gear(kp, 1) for kp in (0, 1, 3, 4, 31)] == [0, 1, 3, 4, 31]
    assert [model.bit_kp_gear(kp, 0) for kp in (0, 1, 3, 4, 31)] == [0, 0, 2, 3, 30]


def fletcher_words(words, length, state):
    """The model's Fletcher step over one frame's data and checksum words; returns the state."""
    for index, word in enumerate(words):
        out = model.fletcher(1, int(index == 0), int(index < length), int(index == length),
                             int(index == length + 1), word, state["sum1"], state["sum2"], state["check_match"])
        # sum_ok is formed only at a frame close, never at a word
        assert out["sum_ok"] == 0
        state = dict(sum1=out["sum1_next"], sum2=out["sum2_next"], check_match=out["check_match_next"])
    return state


@check("Fletcher-32 equals the mod-65535 definition, including 0xFFFF words; sum_ok at the close")
def _():
    rng = np.random.default_rng(3)
    for trial in range(300):
        length = int(rng.integers(1, 12))
        payload = [int(w) for w in rng.choice([0, 1, 0xFFFE, 0xFFFF, int(rng.integers(0, 65536))], length)]
        sum2, sum1 = fletcher_reference(payload)
        received = [sum2 if trial % 3 else (sum2 + 1) % 65536, sum1 if trial % 5 else (sum1 + 7) % 65536]
        state = fletcher_words(payload + received, length, dict(sum1=12345, sum2=54321, check_match=trial % 2))
        good = received[0] % 65535 == sum2 and received[1] % 65535 == sum1
        assert state["check_match"] == int(good), (payload, received)
        for close, confirmed in ((1, 1), (1, 0), (0, 1), (0, 0)):
            out = model.fletcher(0, 0, 0, 0, 0, 0, state["sum1"], state["sum2"], state["check_match"], close, confirmed)
            assert out["sum_ok"] == int(good and close and confirmed), (close, confirmed)
            assert (out["sum1_next"], out["sum2_next"], out["check_match_next"]) == (
                state["sum1"], state["sum2"], state["check_match"])
    # 0xFFFF and 0 are the same value modulo 65535
    out = model.fletcher(1, 0, 0, 1, 0, 0xFFFF, 7, 0, 0)
    assert out["check_match_next"] == 1
    assert model.fletcher(1, 0, 0, 0, 1, 0xFFFF, 0, 9, 1)["check_match_next"] == 1
    assert model.fletcher(1, 0, 0, 0, 1, 0x0001, 0, 9, 1)["check_match_next"] == 0
    assert model.fletcher(1, 0, 0, 0, 1, 0x0000, 0, 9, 0)["check_match_next"] == 0
    assert model.fletcher(0, 1, 1, 0, 0, 5, 7, 8, 1)["sum1_next"] == 7


@check("Fletcher-32 mod 65535 passes a frame whose every word is complemented (why frames close later)")
def _():
    rng = np.random.default_rng(31)
    for _ in range(200):
        length = int(rng.integers(1, 40))
        payload = [int(w) for w in rng.integers(0, 65536, length)]
        sent = payload + list(fletcher_reference(payload))
        inverted = [w ^ 0xFFFF for w in sent]
        state = fletcher_words(inverted, length, dict(sum1=0, sum2=0, check_match=0))
        assert state["check_match"] == 1, payload


FRAME_FIELDS = ("fs_state", "shift_reg", "polarity", "bit_count", "miss_count", "sync_seen", "suspect_count")
SUM_FIELDS = ("sum1", "sum2", "check_match")


def frame_side_step(context, bit, frame_len, sync_errs, miss_limit):
    """One decided bit through frame sync and Fletcher-32; the whole partition D in context is
    carried to its next values. Returns both steps' outputs."""
    out = model.frame_sync(1, bit, SYNC_WORD, frame_len, context["fs_state"], context["shift_reg"],
                           context["polarity"], context["bit_count"], context["miss_count"],
                           sync_errs=sync_errs, miss_limit=miss_limit, sync_seen=context["sync_seen"],
                           suspect_count=context["suspect_count"], check_match=context["check_match"])
    check = model.fletcher(out["word_valid"], out["word_first"], out["word_is_data"], out["word_is_sum2"],
                           out["word_is_sum1"], out["word_data"], context["sum1"], context["sum2"],
                           context["check_match"], out["frame_close"], out["frame_confirmed"])
    context.update({name: out[name + "_next"] for name in FRAME_FIELDS})
    context.update({name: check[name + "_next"] for name in SUM_FIELDS})
    return out, check


def run_frame_sync(bits, frame_len, sync_errs=2, miss_limit=3):
    """Frame sync and Fletcher-32 on decided bits, the whole partition D carried from bit to bit."""
    context = dict(fs_state=model.FS_SCAN, shift_reg=0, polarity=0, bit_count=0, miss_count=0, sync_seen=0,
                   suspect_count=0, sum1=0, sum2=0, check_match=0)
    states, words = [], []
    for bit in bits:
        out, _ = frame_side_step(context, bit, frame_len, sync_errs, miss_limit)
        if out["word_valid"]:
            words.append((out["word_index"], out["word_data"], out["word_first"], out["word_is_data"],
                          out["word_is_sum2"], out["word_is_sum1"]))
        assert out["lock_next"] == int(context["fs_state"] == model.FS_LOCK)
        states.append(context["fs_state"])
    return states, words, {name: context[name] for name in FRAME_FIELDS}


@check("frame sync: SCAN, CHECK, VERIFY, LOCK, words only in LOCK, flywheel, misses")
def _():
    frame_len = 3
    frames = [[0x1111 * (k + 1), 0xA5A5, 0xFFFF] for k in range(8)]
    bits = [1, 0, 1] + sum((frame_line_bits(f) for f in frames), [])
    # Frame 4's sync word gets 3 errors (a miss); frames 5, 6 and 7 lose theirs entirely.
    start = 3 + 4 * 112
    for k in (0, 5, 9):
        bits[start + k] ^= 1
    for f in (5, 6, 7):
        for k in range(32):
            bits[3 + f * 112 + k] ^= (k % 3 == 0)
    states, words, _ = run_frame_sync(bits, frame_len)
    first_sync_end = 3 + 31
    assert states[first_sync_end] == model.FS_CHECK and states[first_sync_end - 1] == model.FS_SCAN
    assert states[first_sync_end + 112] == model.FS_VERIFY
    assert states[first_sync_end + 224] == model.FS_LOCK and states[first_sync_end + 223] == model.FS_VERIFY
    # Slots 2..5 start in LOCK (4 and 5 after missed sync words); the third miss ends LOCK.
    assert states[first_sync_end + 6 * 112 - 1] == model.FS_LOCK
    assert states[first_sync_end + 6 * 112] == model.FS_SCAN
    delivered = [w for w in words if w[3]]
    assert [w[1] for w in delivered] == sum((frames[k] for k in (2, 3, 4, 5)), [])
    assert [w[0] for w in words[:5]] == [0, 1, 2, 3, 4]
    assert words[0][2] == 1 and words[3][4] == 1 and words[4][5] == 1


@check("frame sync: inverted sync word in SCAN and a cycle slip in LOCK flip the polarity")
def _():
    frames = [[0x0123, 0x4567] for _ in range(7)]
    bits = sum((frame_line_bits(f) for f in frames), [])
    # The line is inverted up to a slip in frame 3's sum1 word, upright after it.
    slip = 4 * 96 - 5
    line = [1 - b for b in bits[:slip]] + bits[slip:]
    states, words, state = run_frame_sync(line, 2)
    assert states[31] == model.FS_CHECK and states[31 + 2 * 96] == model.FS_LOCK
    data = [w[1] for w in words if w[3]]
    assert data == [0x0123, 0x4567] * 5, [hex(w) for w in data]
    sum1_words = [w[1] for w in words if w[5]]
    assert sum1_words[1] != fletcher_reference([0x0123, 0x4567])[1] and len(set(sum1_words[2:])) == 1
    assert state["fs_state"] == model.FS_LOCK


@check("frame sync: sync errors up to SYNC_ERRS accepted, one more rejected")
def _():
    for sync_errs in (0, 2, 7):
        for errors, accept in ((sync_errs, True), (sync_errs + 1, False)):
            bits = [(SYNC_WORD >> (31 - k)) & 1 for k in range(32)]
            for k in range(errors):
                bits[k * 4] ^= 1
            states, _, _ = run_frame_sync(bits, 1, sync_errs=sync_errs)
            assert (states[-1] == model.FS_CHECK) == accept, (sync_errs, errors)


# ---------------------------------------------------------------- frame close (section 6)
CLOSE_LEN = 3
CLOSE_BITS = 16 * (CLOSE_LEN + 4)
CLOSE_LEAD = 3


def close_payloads(count):
    return [[(0x1357 * (k + 1) + 0x0F0F * j + 0x0101) & 0xFFFF for j in range(CLOSE_LEN)] for k in range(count)]


def close_line(payloads, sync_masks=None):
    """Decided bits of a line: a short lead, then the frames; sync_masks[k] flips bits of
    frame k's sync word (bit errors)."""
    bits = [1, 0, 1]
    for k, payload in enumerate(payloads):
        mask = (sync_masks or {}).get(k, 0)
        bits += frame_line_bits(payload, sync_word=SYNC_WORD ^ mask)
    return bits


def sync_start(frame):
    """Bit position of the first bit of frame's sync word."""
    return CLOSE_LEAD + frame * CLOSE_BITS


def close_index(frame):
    """Bit position of frame's close: the last bit of the next frame's sync word."""
    return sync_start(frame + 1) + 31


def slipped(bits, position):
    """A Costas cycle slip before bit position: every decision from there on is complemented."""
    return bits[:position] + [1 - b for b in bits[position:]]


def frame_side(decisions, frame_len=CLOSE_LEN):
    """The channel model's frame side (frame sync, Fletcher-32, frame delivery) fed with
    decided bits directly, one bit per sample index; the loops are not run."""
    channel = model.ChannelModel(settings_for(78.125, frame_len=frame_len))
    for index, bit in enumerate(decisions):
        channel._bit_and_frame(int(bit), index)
    return channel


def delivered(channel, payloads):
    """Delivered frames as (frame number, 'sent' / 'inverted' / 'other', sum_ok, close index);
    a frame marked good that differs from what was sent fails here."""
    out = []
    for frame in channel.frames:
        number = [k for k in range(len(payloads)) if close_index(k) == frame["index"]]
        assert len(number) == 1, "a frame closed at bit %d, not at a frame boundary" % frame["index"]
        sent = payloads[number[0]]
        kind = ("sent" if frame["words"] == sent else
                "inverted" if frame["words"] == [w ^ 0xFFFF for w in sent] else "other")
        assert kind == "sent" or not frame["sum_ok"], "corrupted frame %d marked good" % number[0]
        out.append((number[0], kind, frame["sum_ok"], frame["index"]))
    return out


def outcome(channel, payloads):
    return [(number, kind, ok) for number, kind, ok, _ in delivered(channel, payloads)]


GOOD = "sent"


@check("frame close: a good frame closes good at the boundary after its sum1 word, the last one not at all")
def _():
    payloads = close_payloads(10)
    bits = close_line(payloads)
    channel = frame_side(bits)
    # LOCK at frame 2's sync word; frames 2 .. 8 close at the next sync word, frame 9 has none.
    assert outcome(channel, payloads) == [(k, GOOD, 1) for k in range(2, 9)]
    closes = [record["index"] for record in channel.status if record["state"] == model.FS_LOCK]
    assert [f["index"] for f in channel.frames] == [close_index(k) for k in range(2, 9)]
    assert set(close_index(k) for k in range(2, 9)) <= set(closes)
    # The line ends right after frame 8's sum1 word, then one bit before its close: no frame 8.
    sum1_end = close_index(8) - 32
    for end in (sum1_end + 1, close_index(8)):
        assert outcome(frame_side(bits[:end]), payloads) == [(k, GOOD, 1) for k in range(2, 8)]
    assert outcome(frame_side(bits[:close_index(8) + 1]), payloads)[-1] == (8, GOOD, 1)


@check("frame close: the next sync word with SYNC_ERRS errors confirms, with one more it does not")
def _():
    payloads = close_payloads(10)
    for errors, confirmed in ((1, 1), (2, 1), (3, 0), (16, 0)):
        mask = sum(1 << (31 - 2 * k) for k in range(errors))
        channel = frame_side(close_line(payloads, {5: mask}))
        expected = [(k, GOOD, 1) for k in range(2, 9)]
        expected[4 - 2] = (4, GOOD, confirmed)
        assert outcome(channel, payloads) == expected, (errors, outcome(channel, payloads))


@check("frame close: a slip inside a frame's sync word gives a complemented flywheel frame with sum_ok low")
def _():
    payloads = close_payloads(10)
    bits = close_line(payloads)
    # A slip before bit 3 of the word leaves at least 30 of its 32 bits inverted: an inverted
    # hit (below); from bit 3 to bit 29 it is a miss.
    for offset in range(3, 30):
        channel = frame_side(slipped(bits, sync_start(5) + offset))
        # The slipped sync word is a miss: frame 4 (intact) loses its good mark, frame 5 is
        # read with the old polarity (complemented, checksum included) and caught at its
        # close by the inverted sync word 6, which flips the polarity back for frame 6.
        expected = [(2, GOOD, 1), (3, GOOD, 1), (4, GOOD, 0), (5, "inverted", 0), (6, GOOD, 1), (7, GOOD, 1),
                    (8, GOOD, 1)]
        assert outcome(channel, payloads) == expected, (offset, outcome(channel, payloads))
        assert channel.context["polarity"] == 1


@check("frame close: a slip in the last two bits of a frame's sync word (a hit) gives a complemented frame, low")
def _():
    payloads = close_payloads(10)
    bits = close_line(payloads)
    for offset in (30, 31):
        channel = frame_side(slipped(bits, sync_start(5) + offset))
        # Still a hit: frame 4 is confirmed; frame 5 is complemented and its close finds the
        # inverted sync word 6.
        expected = [(2, GOOD, 1), (3, GOOD, 1), (4, GOOD, 1), (5, "inverted", 0), (6, GOOD, 1), (7, GOOD, 1),
                    (8, GOOD, 1)]
        assert outcome(channel, payloads) == expected, (offset, outcome(channel, payloads))


@check("frame close: a slip during the next sync word costs the frame its mark; the frame after is low if complemented")
def _():
    payloads = close_payloads(10)
    bits = close_line(payloads)
    for offset in range(32):
        channel = frame_side(slipped(bits, sync_start(5) + offset))
        result = outcome(channel, payloads)
        # Frame 4 is intact whatever the offset; the sync word after it decides its mark:
        # 0 .. 2 an inverted hit, 3 .. 29 a miss, 30, 31 a hit (SYNC_ERRS 2).
        assert result[2] == (4, GOOD, int(offset >= 30)), (offset, result)
        # Frame 5 is read correctly after an inverted hit, complemented otherwise.
        assert result[3] == ((5, GOOD, 1) if offset < 3 else (5, "inverted", 0)), (offset, result)
        assert result[:2] + result[4:] == [(2, GOOD, 1), (3, GOOD, 1)] + [(k, GOOD, 1) for k in (6, 7, 8)]


@check("frame close: a slip at any bit of three frames never delivers a corrupted frame marked good")
def _():
    payloads = close_payloads(10)
    bits = close_line(payloads)
    kinds = set()
    for position in range(sync_start(4), sync_start(7)):
        result = delivered(frame_side(slipped(bits, position)), payloads)
        # One slip never ends LOCK (MISS_LIMIT 3): every slot closes; at most two frames low.
        assert [number for number, _, _, _ in result] == list(range(2, 9)), position
        assert sum(1 for _, _, ok, _ in result if not ok) <= 2, (position, result)
        kinds.update(kind for _, kind, _, _ in result)
    assert kinds == {"sent", "inverted", "other"}, kinds


@check("frame close: the miss that returns to SCAN at MISS_LIMIT closes its frame low")
def _():
    payloads = close_payloads(15)
    destroyed = sum(1 << k for k in range(32) if k % 3 == 0)
    channel = frame_side(close_line(payloads, {5: destroyed, 6: destroyed, 7: destroyed}))
    # Frames 4, 5 (flywheel) and 6 close at missed sync words 5, 6 and 7, the third of which
    # ends LOCK; sync words 8, 9, 10 lock again and frames 10 .. 13 close good.
    expected = [(2, GOOD, 1), (3, GOOD, 1), (4, GOOD, 0), (5, GOOD, 0), (6, GOOD, 0)] + [
        (k, GOOD, 1) for k in range(10, 14)]
    assert outcome(channel, payloads) == expected, outcome(channel, payloads)
    fall_back = [r for r in channel.status if r["index"] == close_index(6)]
    assert len(fall_back) == 1 and fall_back[0]["state"] == model.FS_SCAN
    assert channel.frames[4]["index"] == close_index(6)


# ---------------------------------------------------------------- false alignment (section 6)
# Frames of FA_LEN data words, L = FA_BITS bits, after a FA_LEAD-bit lead. Data words 1 and 2
# carry a copy of the sync word (or of its complement), so the copy ends at bit 79 of every
# frame and the true sync word at bit 31. Every expected bit index below follows from the
# specification's state table with these two positions.
FA_LEN = 4
FA_BITS = 16 * (FA_LEN + 4)
FA_LEAD = 3
FA_SETTINGS = (2, 3), (0, 1), (7, 15), (7, 3), (2, 1), (0, 5)  # (SYNC_ERRS, MISS_LIMIT)


def true_end(frame):
    """Bit position of the last bit of frame's true sync word."""
    return FA_LEAD + FA_BITS * frame + 31


def copy_end(frame):
    """Bit position of the last bit of the copy in frame's payload."""
    return FA_LEAD + FA_BITS * frame + 79


def fa_payloads(count, copy_word=SYNC_WORD, copy_masks=None, seed=0):
    """Payloads [w0, copy high, copy low, w3], w0 and w3 drawn from seed; copy_masks[k] flips
    bits of frame k's copy."""
    free = np.random.default_rng(seed).integers(0, 65535, (count, 2))
    payloads = []
    for k in range(count):
        copy = copy_word ^ (copy_masks or {}).get(k, 0)
        payloads.append([int(free[k, 0]), copy >> 16, copy & 0xFFFF, int(free[k, 1])])
    return payloads


def fa_stimulus(make, designed, sync_errs):
    """The line of the first seed whose sync word (either polarity, at most sync_errs errors)
    appears only at the designed positions: at SYNC_ERRS = 7 about one random window in 480
    matches, so the free words are drawn until none does. make(seed) -> (payloads, bits)."""
    for seed in range(1000):
        payloads, bits = make(seed)
        if sync_windows(bits, sync_errs) == sorted(designed):
            return payloads, bits
    raise AssertionError("no line without stray sync words at SYNC_ERRS %d" % sync_errs)


def fa_line(payloads, sync_masks=None):
    """Decided bits: the lead, then the frames; sync_masks[k] flips bits of frame k's true sync word."""
    bits = [1, 0, 1]
    for k, payload in enumerate(payloads):
        bits += frame_line_bits(payload, sync_word=SYNC_WORD ^ (sync_masks or {}).get(k, 0))
    return bits


def error_mask(errors):
    """errors bit errors spread over a sync word."""
    return sum(1 << (31 - (3 * k) % 32) for k in range(errors))


def sync_windows(bits, sync_errs):
    """Independent of the model: every bit position whose 32-bit window (zeros before the
    line, the initial shift_reg) holds the sync word with at most sync_errs errors in either
    polarity."""
    found, window = [], 0
    for position, bit in enumerate(bits):
        window = ((window << 1) | bit) & 0xFFFFFFFF
        errs = bin(window ^ SYNC_WORD).count("1")
        if errs <= sync_errs or errs >= 32 - sync_errs:
            found.append(position)
    return found


def slot_checksum_ok(bits, boundary, inverted=False):
    """Independent of the model: whether the frame read in the slot that ends at boundary
    (its N data words, then the received sum2 and sum1 words) passes Fletcher-32."""
    start = boundary - FA_BITS + 1
    words = []
    for k in range(FA_LEN + 2):
        word = int("".join(str(b) for b in bits[start + 16 * k:start + 16 * (k + 1)]), 2)
        words.append(word ^ 0xFFFF if inverted else word)
    return fletcher_reference(words[:FA_LEN]) == (words[FA_LEN] % 65535, words[FA_LEN + 1] % 65535)


def fa_run(bits, sync_errs, miss_limit):
    """Frame sync and Fletcher-32 with the whole partition D carried from bit to bit, and the
    channel model's frame side on the same bits, which must agree. Returns one record per
    bit (the frame-sync outputs, the context after the bit, sum_ok) and the channel model."""
    context = dict(model.initial_context(settings_for(78.125)["bit_rate"]))
    records = []
    for bit in bits:
        out, check = frame_side_step(context, bit, FA_LEN, sync_errs, miss_limit)
        records.append(dict(out, sum_ok=check["sum_ok"], after=dict(context)))
    channel = model.ChannelModel(settings_for(78.125, frame_len=FA_LEN), sync_errs=sync_errs, miss_limit=miss_limit)
    for index, bit in enumerate(bits):
        channel._bit_and_frame(int(bit), index)
    closes = [(k, r["sum_ok"]) for k, r in enumerate(records) if r["frame_close"]]
    assert [(f["index"], f["sum_ok"]) for f in channel.frames] == closes
    changes = [(k, r["lock_next"]) for k, r in enumerate(records)
               if r["lock_next"] != (records[k - 1]["lock_next"] if k else 0)]
    assert channel.lock_events == changes
    assert channel.context["sync_seen"] == context["sync_seen"]
    assert channel.context["suspect_count"] == context["suspect_count"]
    check_outside_lock(records)
    return records, channel


def check_outside_lock(records):
    """sync_seen and suspect_count are 0 in every next value outside LOCK, and sync_seen after
    every frame boundary."""
    for position, record in enumerate(records):
        if record["fs_state_next"] != model.FS_LOCK:
            assert record["sync_seen_next"] == 0 and record["suspect_count_next"] == 0, position
        if record["frame_boundary"]:
            assert record["sync_seen_next"] == 0, position


def state_changes(records):
    """(bit position, state after) for every bit that changes fs_state, starting from SCAN."""
    changes, state = [], model.FS_SCAN
    for position, record in enumerate(records):
        if record["fs_state_next"] != state:
            state = record["fs_state_next"]
            changes.append((position, state))
    return changes


def polarity_changes(records):
    changes, polarity = [], 0
    for position, record in enumerate(records):
        if record["polarity_next"] != polarity:
            polarity = record["polarity_next"]
            changes.append((position, polarity))
    return changes


SCAN, CHECK, VERIFY, LOCK = model.FS_SCAN, model.FS_CHECK, model.FS_VERIFY, model.FS_LOCK


def acquisition(first):
    """The three boundaries of an acquisition: SCAN meets the word at position first, then
    one frame each for CHECK and VERIFY."""
    return [(first, CHECK), (first + FA_BITS, VERIFY), (first + 2 * FA_BITS, LOCK)]


def after_boundaries(records, positions):
    """suspect_count after each of the given LOCK boundaries."""
    return [records[p]["suspect_count_next"] for p in positions]


@check("false alignment: a LOCK on a payload copy ends at the close of the 4th suspect slot, then the true word locks")
def _():
    for sync_errs, miss_limit in FA_SETTINGS:
        # The true sync words of frames 0 .. 3 have SYNC_ERRS + 1 errors, so SCAN meets the copy
        # of frame 0 first; CHECK and VERIFY find it again at the copies of frames 1 and 2.
        bad = error_mask(sync_errs + 1)

        def make(seed):
            payloads = fa_payloads(13, seed=seed)
            return payloads, fa_line(payloads, {k: bad for k in range(4)})
        payloads, bits = fa_stimulus(make, [copy_end(k) for k in range(13)] + [true_end(k) for k in range(4, 13)],
                                     sync_errs)
        # Every frame read on the false boundary fails its checksum.
        assert not any(slot_checksum_ok(bits, copy_end(k)) for k in range(1, 13))
        records, _ = fa_run(bits, sync_errs, miss_limit)
        # LOCK slots end at the copies of frames 3 .. 7; the slot ending at copy_end(3) holds the
        # damaged true word of frame 3 (not suspect), the next four hold clean ones (suspect).
        # The fourth suspect boundary, copy_end(7), returns to SCAN; SCAN meets the true word of
        # frame 8 and locks two boundaries later.
        expected = acquisition(copy_end(0)) + [(copy_end(7), SCAN)] + acquisition(true_end(8))
        assert expected == [(82, CHECK), (210, VERIFY), (338, LOCK), (978, SCAN), (1058, CHECK), (1186, VERIFY),
                            (1314, LOCK)]
        assert state_changes(records) == expected, (sync_errs, miss_limit, state_changes(records))
        assert after_boundaries(records, [copy_end(k) for k in range(3, 8)]) == [0, 1, 2, 3, 0]
        assert [records[copy_end(k)]["suspect"] for k in range(3, 8)] == [0, 1, 1, 1, 1]
        exit_record = records[copy_end(7)]
        assert exit_record["false_lock"] == 1 and exit_record["miss_count_next"] == 0
        assert exit_record["frame_close"] == 1 and exit_record["sum_ok"] == 0
        # No frame closed in the false LOCK is marked good; the true LOCK delivers frames 10, 11.
        closes = [(p, r["sum_ok"]) for p, r in enumerate(records) if r["frame_close"]]
        assert closes == [(copy_end(k), 0) for k in range(3, 8)] + [(true_end(11), 1), (true_end(12), 1)]
        # sync_seen: set by the true word inside a suspect slot, held to the boundary, then 0.
        for k in range(4, 8):
            assert records[true_end(k) - 1]["sync_seen_next"] == 0
            assert all(records[p]["sync_seen_next"] == 1 for p in range(true_end(k), copy_end(k)))
        assert all(r["sync_seen_next"] == 0 for r in records[copy_end(2):true_end(4)])
        # Recovery within 7 frames of the start of the first slot that saw the true word.
        assert expected[-1][0] - (copy_end(3) + 1) < 7 * FA_BITS
        assert polarity_changes(records) == []


def good_false_frame(payloads, frame):
    """Make the frame read on the false boundary across frames frame and frame + 1 pass
    Fletcher-32: that frame is [w3, s2, s1, copy-free sync high] of frame, then the sync low
    word and w0 of frame + 1 as received sum2 and sum1. With the sums of frame written out,
    its sum2 is 9 w3 + 14 w0 + 12 S_hi + 8 S_lo (mod 65535), so w0 of frame is solved for
    sum2 = S_lo, and w0 of frame + 1 is set to its sum1."""
    sync_hi, sync_lo = SYNC_WORD >> 16, SYNC_WORD & 0xFFFF
    w3 = payloads[frame][3]
    inverse_14 = pow(14, -1, 65535)
    payloads[frame][0] = ((-12 * sync_hi - 7 * sync_lo - 9 * w3) * inverse_14) % 65535
    sum2, sum1 = fletcher_reference(payloads[frame])
    payloads[frame + 1][0] = (w3 + sum2 + sum1 + sync_hi) % 65535
    assert fletcher_reference([w3, sum2, sum1, sync_hi]) == (sync_lo, payloads[frame + 1][0])


@check("false alignment: a frame that is not suspect starts the count over; four suspects apart do not end LOCK")
def _():
    for sync_errs, miss_limit in FA_SETTINGS:
        for variant in ("good checksum", "true word damaged"):
            bad = error_mask(sync_errs + 1)
            # The slot ending at copy_end(6) reads frame 5's tail and frame 6's head: its checksum
            # is made good, or frame 6's true sync word is damaged (no sync word off the boundary).
            masks = {0: bad} if variant == "good checksum" else {0: bad, 6: bad}

            def make(seed):
                payloads = fa_payloads(15, seed=seed)
                if variant == "good checksum":
                    good_false_frame(payloads, 5)
                return payloads, fa_line(payloads, masks)
            payloads, bits = fa_stimulus(make, [copy_end(k) for k in range(15)] +
                                         [true_end(k) for k in range(1, 15) if k not in masks], sync_errs)
            assert [slot_checksum_ok(bits, copy_end(k)) for k in range(1, 15)] == [
                variant == "good checksum" and k == 6 for k in range(1, 15)]
            records, _ = fa_run(bits, sync_errs, miss_limit)
            # Suspect at copy_end(3), (4), (5): counts 1, 2, 3; not suspect at copy_end(6): 0;
            # suspect at (7), (8), (9): 1, 2, 3 (the fourth suspect overall is at (7), no exit);
            # the fourth consecutive one at copy_end(10) returns to SCAN.
            expected = acquisition(copy_end(0)) + [(copy_end(10), SCAN)] + acquisition(true_end(11))
            assert state_changes(records) == expected, (variant, sync_errs, miss_limit, state_changes(records))
            assert after_boundaries(records, [copy_end(k) for k in range(3, 11)]) == [1, 2, 3, 0, 1, 2, 3, 0]
            closes = [(p, r["sum_ok"]) for p, r in enumerate(records) if r["frame_close"]]
            # A false frame that passes its checksum and whose next "sync word" (the copy)
            # matches closes good: the rule of the frame close.
            good_6 = int(variant == "good checksum")
            assert closes == [(copy_end(k), good_6 if k == 6 else 0) for k in range(3, 11)] + [
                (true_end(14), 1)], closes


@check("false alignment: checksum failures without an off-boundary match never leave LOCK")
def _():
    for sync_errs, miss_limit in FA_SETTINGS:
        payloads = [[(0x1111 * (k + 1) + 0x0F0F * j) & 0xFFFF for j in range(FA_LEN)] for k in range(14)]
        bits = fa_line(payloads)
        # A data bit error in every frame from frame 2 on: every LOCK frame fails its checksum.
        for k in range(2, 14):
            bits[FA_LEAD + FA_BITS * k + 40 + k] ^= 1
        assert sync_windows(bits, sync_errs) == [true_end(k) for k in range(14)], sync_errs
        records, _ = fa_run(bits, sync_errs, miss_limit)
        assert state_changes(records) == acquisition(true_end(0)), state_changes(records)
        assert all(r["suspect_count_next"] == 0 and r["sync_seen_next"] == 0 for r in records)
        closes = [(p, r["sum_ok"]) for p, r in enumerate(records) if r["frame_close"]]
        assert closes == [(true_end(k), 0) for k in range(3, 14)], closes


@check("false alignment: off-boundary sync words in frames with good checksums never leave LOCK")
def _():
    for sync_errs, miss_limit in FA_SETTINGS:
        for copy_word in (SYNC_WORD, SYNC_WORD ^ 0xFFFFFFFF):
            def make(seed):
                payloads = fa_payloads(14, copy_word, seed=seed)
                return payloads, fa_line(payloads)
            payloads, bits = fa_stimulus(make, [copy_end(k) for k in range(14)] + [true_end(k) for k in range(14)],
                                         sync_errs)
            records, _ = fa_run(bits, sync_errs, miss_limit)
            # SCAN meets the true word of frame 0 before the copy; LOCK from true_end(2) on.
            assert state_changes(records) == acquisition(true_end(0)), state_changes(records)
            assert polarity_changes(records) == []
            assert all(r["suspect_count_next"] == 0 for r in records)
            for k in range(3, 14):
                assert records[copy_end(k - 1) - 1]["sync_seen_next"] == 0
                assert all(records[p]["sync_seen_next"] == 1 for p in range(copy_end(k - 1), true_end(k)))
                assert records[true_end(k)]["suspect"] == 0
            closes = [(p, r["sum_ok"]) for p, r in enumerate(records) if r["frame_close"]]
            assert closes == [(true_end(k), 1) for k in range(3, 14)], closes


@check("false alignment: the exit has priority over an inverted hit and over the miss at MISS_LIMIT")
def _():
    for sync_errs, miss_limit in FA_SETTINGS:
        bad = error_mask(sync_errs + 1)
        # The copy that ends the fourth suspect slot (frame 7's) is complemented: an inverted
        # hit there would flip the polarity; the exit goes to SCAN with polarity unchanged.
        def make_inverted(seed):
            payloads = fa_payloads(13, copy_masks={7: 0xFFFFFFFF}, seed=seed)
            return payloads, fa_line(payloads, {k: bad for k in range(4)})
        payloads, bits = fa_stimulus(make_inverted, [copy_end(k) for k in range(13)] +
                                     [true_end(k) for k in range(4, 13)], sync_errs)
        records, _ = fa_run(bits, sync_errs, miss_limit)
        expected = acquisition(copy_end(0)) + [(copy_end(7), SCAN)] + acquisition(true_end(8))
        assert state_changes(records) == expected, (sync_errs, miss_limit, state_changes(records))
        exit_record = records[copy_end(7)]
        assert exit_record["polarity_next"] == 0 and exit_record["miss_count_next"] == 0
        assert exit_record["sync_errors"] == 0 and exit_record["sum_ok"] == 0
        assert polarity_changes(records) == []
        # The copies of frames 3 .. 7 are damaged: the LOCK boundaries copy_end(3) .. (7) are
        # misses. With MISS_LIMIT <= 5 the miss at MISS_LIMIT falls on copy_end(2 + MISS_LIMIT):
        # for MISS_LIMIT 5 that is copy_end(7), the fourth suspect boundary, and both rows give
        # SCAN with miss_count 0. Below 5 the misses end LOCK first; above, the suspect count does.
        def make_missed(seed):
            payloads = fa_payloads(14, copy_masks={k: bad for k in range(3, 8)}, seed=seed)
            return payloads, fa_line(payloads, {k: bad for k in range(4)})
        payloads, bits = fa_stimulus(make_missed, [copy_end(k) for k in range(14) if not 3 <= k <= 7] +
                                     [true_end(k) for k in range(4, 14)], sync_errs)
        records, _ = fa_run(bits, sync_errs, miss_limit)
        exit_at = copy_end(min(2 + miss_limit, 7))
        # SCAN resumes after exit_at and meets the next true word, one frame after exit_at's frame.
        next_true = true_end((exit_at - FA_LEAD) // FA_BITS + 1)
        expected = acquisition(copy_end(0)) + [(exit_at, SCAN)] + acquisition(next_true)
        assert state_changes(records) == expected, (sync_errs, miss_limit, state_changes(records))
        exit_record = records[exit_at]
        assert exit_record["miss_count_next"] == 0 and exit_record["suspect_count_next"] == 0
        assert exit_record["false_lock"] == int(miss_limit >= 5)
        misses = [records[copy_end(k)]["miss_count_next"] for k in range(3, (exit_at - FA_LEAD) // FA_BITS)]
        assert misses == list(range(1, len(misses) + 1)), misses
        assert polarity_changes(records) == []


@check("false alignment: a copy of the inverted sync word locks inverted, ends the same way, and relocks upright")
def _():
    for sync_errs, miss_limit in FA_SETTINGS:
        def make(seed):
            payloads = fa_payloads(13, SYNC_WORD ^ 0xFFFFFFFF, seed=seed)
            return payloads, fa_line(payloads, {k: error_mask(sync_errs + 1) for k in range(4)})
        payloads, bits = fa_stimulus(make, [copy_end(k) for k in range(13)] + [true_end(k) for k in range(4, 13)],
                                     sync_errs)
        assert not any(slot_checksum_ok(bits, copy_end(k), inverted=True) for k in range(1, 13))
        records, _ = fa_run(bits, sync_errs, miss_limit)
        # SCAN takes the inverted copy (polarity 1); in LOCK the true word is seen inverted,
        # which marks the slot all the same. The exit keeps polarity 1; SCAN then takes the
        # true word as an inverted match and flips back.
        expected = acquisition(copy_end(0)) + [(copy_end(7), SCAN)] + acquisition(true_end(8))
        assert state_changes(records) == expected, (sync_errs, miss_limit, state_changes(records))
        assert polarity_changes(records) == [(copy_end(0), 1), (true_end(8), 0)], polarity_changes(records)
        assert after_boundaries(records, [copy_end(k) for k in range(3, 8)]) == [0, 1, 2, 3, 0]
        closes = [(p, r["sum_ok"]) for p, r in enumerate(records) if r["frame_close"]]
        assert closes == [(copy_end(k), 0) for k in range(3, 8)] + [(true_end(11), 1), (true_end(12), 1)]


@check("false alignment: sync_seen and suspect_count are 0 outside LOCK, after a boundary and after a restart")
def _():
    # Every next value of the frame-sync step against the specification's equations, over
    # random contexts of every state (each bit a random line bit).
    rng = np.random.default_rng(41)
    for sync_errs, miss_limit in FA_SETTINGS:
        for _ in range(3000):
            state = int(rng.integers(0, 4))
            length = FA_BITS
            bit_count = int(rng.choice([length - 1, int(rng.integers(0, length - 1))])) if state else 0
            near = SYNC_WORD ^ error_mask(int(rng.integers(0, 33)))
            shift_reg = int(rng.choice([near >> 1 | (near & 1) << 31, int(rng.integers(0, 1 << 32))]))
            sync_seen, suspect_count = int(rng.integers(0, 2)), int(rng.integers(0, 4))
            check_match, polarity, decision = (int(v) for v in rng.integers(0, 2, 3))
            miss_count = int(rng.integers(0, miss_limit))
            out = model.frame_sync(1, decision, SYNC_WORD, FA_LEN, state, shift_reg, polarity, bit_count,
                                   miss_count, sync_errs=sync_errs, miss_limit=miss_limit, sync_seen=sync_seen,
                                   suspect_count=suspect_count, check_match=check_match)
            errs = bin((((shift_reg << 1) | (decision ^ polarity)) & 0xFFFFFFFF) ^ SYNC_WORD).count("1")
            seen_here = errs <= sync_errs or errs >= 32 - sync_errs
            boundary = state != SCAN and bit_count + 1 == length
            suspect = state == LOCK and boundary and not check_match and sync_seen
            if state == LOCK and not boundary:
                assert out["sync_seen_next"] == int(sync_seen or seen_here)
                assert out["suspect_count_next"] == suspect_count
                assert out["fs_state_next"] == LOCK
            elif state == LOCK and suspect and suspect_count + 1 == 4:
                assert (out["fs_state_next"], out["miss_count_next"], out["polarity_next"]) == (SCAN, 0, polarity)
                assert out["sync_seen_next"] == 0 and out["suspect_count_next"] == 0
            else:
                assert out["sync_seen_next"] == 0
                stays = out["fs_state_next"] == LOCK and state == LOCK
                assert out["suspect_count_next"] == (suspect_count + 1 if stays and suspect else 0)
                if state == LOCK:
                    # The other LOCK rows decide as before: SCAN only at MISS_LIMIT.
                    miss = errs > sync_errs and errs < 32 - sync_errs
                    assert (out["fs_state_next"] == SCAN) == (miss and miss_count + 1 == miss_limit)
            # No bit: nothing changes.
            idle = model.frame_sync(0, decision, SYNC_WORD, FA_LEN, state, shift_reg, polarity, bit_count,
                                    miss_count, sync_errs=sync_errs, miss_limit=miss_limit, sync_seen=sync_seen,
                                    suspect_count=suspect_count, check_match=check_match)
            assert (idle["sync_seen_next"], idle["suspect_count_next"]) == (sync_seen, suspect_count)
    assert model.FALSE_LOCK_FRAMES == 4 and model.SUSPECT_W == 2
    # Restart: the initial context, a fresh channel, and a channel stopped inside a false LOCK
    # with a count running (leave_lock, as at a cfg write or reset).
    initial = model.initial_context(settings_for(78.125)["bit_rate"])
    assert initial["sync_seen"] == 0 and initial["suspect_count"] == 0
    def make(seed):
        payloads = fa_payloads(13, seed=seed)
        return payloads, fa_line(payloads, {k: error_mask(3) for k in range(4)})
    payloads, bits = fa_stimulus(make, [copy_end(k) for k in range(13)] + [true_end(k) for k in range(4, 13)], 2)
    channel = model.ChannelModel(settings_for(78.125, frame_len=FA_LEN))
    assert channel.context == initial
    for index, bit in enumerate(bits[:copy_end(5) + 100]):
        channel._bit_and_frame(int(bit), index)
    assert channel.locked and channel.context["suspect_count"] == 2 and channel.context["sync_seen"] == 1
    channel.leave_lock(copy_end(5) + 100)
    assert channel.context["sync_seen"] == 0 and channel.context["suspect_count"] == 0


@check("false alignment: the channel model on a BPSK line leaves the false LOCK and delivers the true frames")
def _():
    def make(seed):
        payloads = fa_payloads(16, seed=seed)
        return payloads, fa_line(payloads, {k: error_mask(3) for k in range(4)})
    payloads, line = fa_stimulus(make, [copy_end(k) for k in range(16)] + [true_end(k) for k in range(4, 16)], 2)
    bits = [0, 1] * 7 + line
    samples = bpsk(bits, 78.125, 700, offset_hz=-150.0)
    settings = settings_for(78.125, frame_len=FA_LEN)
    fast = compare_paths(samples, settings, [3000, 40001])
    entering = [entering for _, entering in fast.lock_events]
    assert entering == [1, 0, 1], fast.lock_events
    leave_at = fast.lock_events[1][0]
    before = [f for f in fast.frames if f["index"] <= leave_at]
    after = [f for f in fast.frames if f["index"] > leave_at]
    assert before and not any(f["sum_ok"] for f in before)
    assert after and all(f["sum_ok"] for f in after)
    assert [f["words"] for f in after] == payloads[16 - 1 - len(after):16 - 1]
    # The block model keeps the new context across its runs as the channel model does.
    result = model.run_block(block_stim({0: samples}, {0: [cfg_row(0, settings)]}))
    assert result[0]["epochs"][0]["frames"] == [(f["words"], f["sum_ok"]) for f in fast.frames]
    # The block also stops the channel at the end of its samples.
    assert result[0]["epochs"][0]["lock_events"] == fast.lock_events + [(len(samples), 0)]


@check("cfg check: drop, disable, enable, reject by frame length and bit-rate word")
def _():
    sync = SYNC_WORD
    assert model.cfg_check(8, 1, 3355, 4, sync) == "drop" and model.cfg_check(15, 0, 0, 0, 0, channels=16) == "disable"
    assert model.cfg_check(0, 0, 0, 0, 0) == "disable"
    assert model.cfg_check(0, 1, 3355, 1, sync) == "enable" and model.cfg_check(7, 1, 214748, 256, sync) == "enable"
    assert model.cfg_check(0, 1, 3355, 0, sync) == "reject" and model.cfg_check(0, 1, 3355, 257, sync) == "reject"
    assert model.cfg_check(0, 1, 3354, 4, sync) == "reject" and model.cfg_check(0, 1, 214749, 4, sync) == "reject"


@check("cfg check: a sync word is accepted only if SYNC_ERRS < d_k and d_k + k < 32 - SYNC_ERRS for k = 1 .. 8")
def _():
    # d_k counted bit by bit from the specification's definition (S[i] != S[i+k], i = 0 .. 31 - k)
    def distance(word, offset):
        return sum(((word >> i) & 1) != ((word >> (i + offset)) & 1) for i in range(32 - offset))

    def accepted(distances, sync_errs):
        return all(sync_errs < d and d + k < 32 - sync_errs for k, d in zip(range(1, 9), distances))

    # Typed-in d_1 .. d_8 and the verdict at SYNC_ERRS = 2 (4.3): words rejected at k = 1 only,
    # at k = 1 and beyond, and words that pass k = 1 and fail at one k of 2 .. 8 only, at the
    # same-polarity limit (d_k = SYNC_ERRS) or the inverted one (d_k + k = 32 - SYNC_ERRS), and
    # the accepted words one step inside each limit.
    named = {
        0x00000000: ((0, 0, 0, 0, 0, 0, 0, 0), False), 0xFFFFFFFF: ((0, 0, 0, 0, 0, 0, 0, 0), False),
        0x0000FFFF: ((1, 2, 3, 4, 5, 6, 7, 8), False), 0x00FFFF00: ((2, 4, 6, 8, 10, 12, 14, 16), False),
        0x00FF00FF: ((3, 6, 9, 12, 15, 18, 21, 24), False), 0x0F0F0F0F: ((7, 14, 21, 28, 21, 14, 7, 0), False),
        0x33333333: ((15, 30, 15, 0, 13, 26, 13, 0), False), 0x55555555: ((31, 0, 29, 0, 27, 0, 25, 0), False),
        0xAAAAAAAA: ((31, 0, 29, 0, 27, 0, 25, 0), False), 0x5555AAAA: ((30, 2, 26, 4, 22, 6, 18, 8), False),
        0x5555555E: ((28, 2, 27, 3, 24, 3, 22, 3), False), 0x5555555F: ((27, 1, 26, 2, 25, 2, 23, 2), False),
        0xD6B5AD6D: ((24, 13, 10, 22, 2, 18, 12, 8), False), 0xE2E2E2CA: ((17, 15, 20, 15, 19, 11, 13, 2), False),
        0x99364D83: ((16, 23, 9, 12, 25, 13, 5, 17), False), 0xB2CD32C5: ((20, 20, 12, 15, 17, 7, 9, 22), False),
        0x171717DF: ((13, 12, 17, 13, 18, 11, 13, 3), True), 0x11FE01BF: ((7, 10, 11, 11, 14, 17, 19, 21), True),
        0x1ACFFC1D: ((11, 13, 14, 14, 14, 14, 15, 13), True), 0xFE6B2840: ((13, 12, 11, 12, 9, 10, 14, 10), True),
    }
    for word, (distances, want) in named.items():
        for k in range(1, 9):
            assert model.sync_distance(word, k) == distance(word, k) == distances[k - 1], (hex(word), k)
        assert model.sync_transitions(word) == distances[0], hex(word)
        assert (model.cfg_check(0, 1, 3355, 4, word) == "enable") == want, hex(word)
    for sync_errs in range(8):
        assert model.cfg_check(0, 1, 3355, 4, 0x1ACFFC1D, sync_errs=sync_errs) == "enable"
        assert model.cfg_check(0, 1, 3355, 4, 0xFE6B2840, sync_errs=sync_errs) == "enable"

    # Words near a limit at one offset k: periodic (d_k = flips) or anti-periodic
    # (d_k = 32 - k - flips) with period k, flips at distinct bits among the k lowest and k
    # highest, each of which changes d_k by exactly one.
    rng = np.random.default_rng(4301)
    near = []
    for k in range(1, 9):
        for inverted in (0, 1):
            for flips in range(min(2 * k, 9) + 1):
                for _ in range(6):
                    bits = [int(b) for b in rng.integers(0, 2, k)]
                    for i in range(k, 32):
                        bits.append(bits[i - k] ^ inverted)
                    edge = list(range(k)) + list(range(32 - k, 32))
                    for position in rng.choice(edge, flips, replace=False):
                        bits[position] ^= 1
                    word = sum(b << i for i, b in enumerate(bits))
                    assert distance(word, k) == (32 - k - flips if inverted else flips), (hex(word), k)
                    near.append(word)
    words = [int(w) for w in rng.integers(0, 1 << 32, 2000, dtype=np.uint64)]
    words += [(1 << (31 - k)) - 1 for k in range(32)] + [0xFFFFFFFF ^ ((1 << k) - 1) for k in range(32)]
    table = {word: tuple(distance(word, k) for k in range(1, 9)) for word in list(named) + words + near}
    for word, distances in table.items():
        assert tuple(model.sync_distance(word, k) for k in range(1, 9)) == distances, hex(word)
    for sync_errs in range(8):
        reached = set()
        for word, distances in table.items():
            want = "enable" if accepted(distances, sync_errs) else "reject"
            assert model.cfg_check(0, 1, 3355, 4, word, sync_errs=sync_errs) == want, (hex(word), sync_errs)
            assert model.cfg_check(0, 0, 3355, 4, word, sync_errs=sync_errs) == "disable"
            assert model.cfg_check(8, 1, 3355, 4, word, sync_errs=sync_errs) == "drop"
            first_ok = sync_errs < distances[0] and distances[0] + 1 < 32 - sync_errs
            for k, d in zip(range(1, 9), distances):
                if d == sync_errs:
                    reached.add(("same at the limit", k > 1 and first_ok))
                if d + k == 32 - sync_errs:
                    reached.add(("inverted at the limit", k > 1 and first_ok))
        # Each limit is met exactly, also by words that pass k = 1
        assert len(reached) == 4, (sync_errs, reached)
    # Of random words, about 0.01 % fail at SYNC_ERRS = 2 and 16 % at 7 (4.3)
    rejected_7 = sum(not accepted(table[word], 7) for word in words[:2000])
    assert 260 <= rejected_7 <= 380, rejected_7
    assert sum(not accepted(table[word], 2) for word in words[:2000]) <= 2


# ---------------------------------------------------------------- channel model
def compare_paths(samples, settings, chunks, **fields):
    """Both paths over the same chunks; with fields, both start from that directed context."""
    fast = model.ChannelModel(settings, trace=True)
    slow = model.ChannelModel(settings, trace=True)
    fast.context.update(fields)
    slow.context.update(fields)
    start = 0
    for end in chunks + [len(samples)]:
        fast.run(samples[start:end], start, fast=True)
        slow.run(samples[start:end], start, fast=False)
        start = end
    assert fast.context == slow.context
    assert fast.bits == slow.bits and fast.lock_events == slow.lock_events
    assert fast.frames == slow.frames
    assert fast.trace == slow.trace
    return fast


@check("fast window path equals the per-sample path on random inputs and settings")
def _():
    rng = np.random.default_rng(11)
    for trial in range(12):
        word = int(rng.integers(model.bit_rate_min(), model.bit_rate_max() + 1))
        settings = dict(bit_rate=word, carrier_kp=int(rng.integers(0, 8)), carrier_ki=int(rng.integers(0, 10)),
                        carrier_kf=int(rng.integers(0, 8)), bit_kp=int(rng.integers(0, 6)), bit_ki=int(rng.integers(2, 14)), sync_word=SYNC_WORD,
                        frame_len=int(rng.integers(1, 5)))
        scale = int(rng.choice([2048, 300, 20]))
        samples = rng.integers(-scale, scale, int(rng.integers(3000, 15000)))
        chunks = sorted(int(c) for c in rng.integers(0, len(samples), 3))
        compare_paths(samples, settings, chunks)


@check("fast window path equals the per-sample path on a noisy locked BPSK signal")
def _():
    payload = [0x1234, 0xBEEF, 0x0000, 0xFFFF]
    bits = [0, 1] * 7 + sum((frame_line_bits(payload) for _ in range(6)), [])
    samples = bpsk(bits, 78.125, 600, offset_hz=150.0, sigma=200.0, seed=2)
    fast = compare_paths(samples, settings_for(78.125, frame_len=4), [1000, 1001, 25000])
    assert fast.frames and all(f["words"] == payload and f["sum_ok"] for f in fast.frames)


# ---------------------------------------------------------------- timing step at mid (5.3, 5.4, 5.8)
HALF_TURN = 1 << 23
FULL_TURN = 1 << 24


def gated_carrier(n_bits, samples_per_bit, amplitude, seed, gate="second"):
    """A 1 MHz carrier with random data signs that is on only in the second half of each
    nominal bit (gate "second") or only in the first (gate "first"). From a restart the
    receiver's first half windows see little and its second halves much, so the early-late
    gate gives large negative errors: retarding steps at mid."""
    rng = np.random.default_rng(seed)
    n = np.arange(int(n_bits * samples_per_bit))
    signs = 2 * rng.integers(0, 2, n_bits + 1) - 1
    position = n / samples_per_bit
    on = (position % 1.0) >= 0.5 if gate == "second" else (position % 1.0) < 0.5
    wave = amplitude * signs[position.astype(np.int64)] * on * np.cos(2 * np.pi * 0.2 * n)
    return np.clip(np.rint(wave), -2048, 2047).astype(np.int64)


def mid_records(channel):
    """(index, bit_phase after the update) of every mid strobe of a traced channel."""
    trace = channel.trace
    return [(index, phase) for index, mid, phase in zip(trace["index"], trace["mid"], trace["bit_phase"]) if mid]


def retarded_mids(channel):
    """Mid strobes whose timing step put the phase back below the half turn."""
    return [(index, phase) for index, phase in mid_records(channel) if phase < HALF_TURN]


def retard_chunks(channel, samples_per_bit, limit=3):
    """Chunk ends inside lengthened second halves: right after a retarded mid, one sample
    later and half a bit later, so that run() restarts with the flag set below the half turn."""
    chunks = set()
    for index, _ in retarded_mids(channel)[:limit]:
        chunks.update((index + 1, index + 2, index + 1 + int(samples_per_bit / 2)))
    return sorted(chunks)


def directed_context(channel, **fields):
    channel.context.update(fields)
    return channel


def deepest_retard_case(bit_rate, bit_kp=0, bit_ki=13, tail=7000, tail_input="aligned"):
    """The deepest retard a channel can make, from a directed context: the mid sample gives
    bit_phase_advanced = 2^(PHASE_W-1) exactly, the first half summed to 0 (abs_i = 0)
    against prev_abs_i = 2047, so timing_error = -2047, bit_kp = 0 and the rate adjust at
    -RATE_LIMIT. The phase after the step is 2^(PHASE_W-1) - 2047 * 2^TED_SHIFT = 4096, the
    nearest to the clamp at 0 any channel can come. After the mid each sample is full scale
    with the sign of the DCO cosine it meets (tail_input "aligned"), so the lengthened second
    half sums the largest products it can; "zero" feeds zeros. Returns (samples, settings,
    context fields)."""
    settings = dict(settings_for(5000, frame_len=2), bit_rate=bit_rate, bit_kp=bit_kp, bit_ki=bit_ki)
    limit = model.rate_limit()
    step = bit_rate + (-limit >> model.RATE_FRAC)
    fields = dict(bit_phase=HALF_TURN - step, bit_rate_adjust=-limit, prev_abs_i=2047, bit_second_half=0)
    # The DCO's own phases after the mid (no strobe changes the carrier until the boundary).
    probe = directed_context(model.ChannelModel(settings), **fields)
    samples = [0]
    probe.step(0, 0)
    for index in range(1, tail + 1):
        dco_sin, dco_cos = model.dco_lookup(model.table_address(probe.context["carrier_phase"]))
        sample = (2047 if dco_cos >= 0 else -2048) if tail_input == "aligned" else 0
        samples.append(sample)
        probe.step(sample, index)
    return np.asarray(samples, dtype=np.int64), settings, fields


@check("timing step at mid: fast and per-sample paths agree on links with retarding steps below the half turn")
def _():
    total_retards = 0
    # Gated carriers from a restart: large negative timing errors at 8 and 64 kbit/s,
    # proportional shifts 0 to 2 in the wide gear of the unlocked timing (bit_kp 0, 1, 0, 3);
    # chunks cut inside the lengthened second halves.
    for samples_per_bit, bit_kp, seed in ((78.125, 0, 1), (78.125, 1, 2), (625, 0, 3), (156.25, 3, 4)):
        samples = gated_carrier(120, samples_per_bit, 1500, seed)
        settings = dict(settings_for(samples_per_bit, frame_len=2), bit_kp=bit_kp)
        slow = model.run_channel(samples, settings, fast=False, trace=True)
        retards = retarded_mids(slow)
        assert len(retards) >= 10, (samples_per_bit, bit_kp, len(retards))
        total_retards += len(retards)
        compare_paths(samples, settings, retard_chunks(slow, samples_per_bit))
    # The issue's case: 1 kbit/s, timing phase 0.55 bit, +200 Hz, 12 dB, the table row.
    line = [int(b) for b in np.random.default_rng(25).integers(0, 2, 45)]
    amplitude = math.sqrt(4 * 500.0 ** 2 * 10 ** 1.2 / 5000)
    samples = bpsk(line, 5000, amplitude, offset_hz=200.0, phase=2.0, timing=0.55, sigma=500.0, seed=25)
    settings = settings_for(5000, frame_len=2)
    slow = model.run_channel(samples, settings, fast=False, trace=True)
    assert len(retarded_mids(slow)) >= 10, len(retarded_mids(slow))
    total_retards += len(retarded_mids(slow))
    compare_paths(samples, settings, retard_chunks(slow, 5000))
    # The deepest retard (phase 4096 after the step) at the slowest legal rate, with chunks
    # at the mid, inside the 5,900-sample second half and at its boundary.
    samples, settings, fields = deepest_retard_case(model.bit_rate_min())
    fast = compare_paths(samples, settings, [1, 2, 3000, 5900, 5901], **fields)
    assert mid_records(fast)[0] == (0, 4096)
    # A step that saturates at the top of the range: a first half summed far above the AGC
    # band (norm_i at 2047) against prev_abs_i = 0 at 64 kbit/s; the next sample is the boundary.
    settings = dict(settings_for(78.125, frame_len=2), bit_kp=0)
    fields = dict(bit_phase=HALF_TURN - settings["bit_rate"] + 100000, acc_i=1 << 20, prev_abs_i=0,
                  bit_second_half=0)
    fast = compare_paths(gated_carrier(40, 78.125, 1500, 9), settings, [1, 2], **fields)
    assert mid_records(fast)[0] == (0, FULL_TURN - 1)
    assert fast.trace["mid"][1] == 0 and fast.trace["index"][1] == 1
    assert total_retards >= 50, total_retards


@check("timing step at mid: strobes strictly alternate mid, boundary, mid, ... from a restart")
def _():
    links = []
    for samples_per_bit, bit_kp, seed, gate in ((78.125, 0, 5, "second"), (78.125, 0, 6, "first"),
                                                (625, 1, 7, "second"), (5000, 0, 8, "second")):
        settings = dict(settings_for(samples_per_bit, frame_len=2), bit_kp=bit_kp)
        n_bits = 60 if samples_per_bit > 1000 else 200
        links.append((gated_carrier(n_bits, samples_per_bit, 1500, seed, gate), settings))
    rng = np.random.default_rng(12)
    for _ in range(6):
        word = int(rng.integers(model.bit_rate_min(), model.bit_rate_max() + 1))
        settings = dict(settings_for(2 ** 24 / word, frame_len=2), bit_rate=word, bit_kp=int(rng.integers(0, 3)))
        links.append((rng.integers(-2048, 2048, 40000), settings))
    retards = 0
    for samples, settings in links:
        channel = model.run_channel(samples, settings, trace=True)
        mids = list(channel.trace["mid"])
        assert len(mids) >= 20
        assert mids == [1 - k % 2 for k in range(len(mids))], settings
        boundaries = [index for index, mid in zip(channel.trace["index"], mids) if not mid]
        assert [index for index, _, _ in channel.bits] == boundaries
        retards += len(retarded_mids(channel))
        # bit_second_half after the last sample: set exactly when the last strobe was a mid
        assert channel.context["bit_second_half"] == mids[-1]
    assert retards >= 50, retards
    # Per sample: the flag is set by mid, cleared by the boundary and held in between; with
    # the flag set and the phase below the half turn (a retarded bit) no sample strobes, also
    # the one that crosses the half turn again.
    samples, settings = links[0]
    channel = model.ChannelModel(settings, trace=True)
    flag, held_below, recrossed = 0, 0, 0
    for index, sample in enumerate(samples[:8000].tolist()):
        phase_before, flag_before = channel.context["bit_phase"], channel.context["bit_second_half"]
        strobes = len(channel.trace["index"])
        channel.step(sample, index)
        if len(channel.trace["index"]) > strobes:
            mid = channel.trace["mid"][-1]
            assert mid == (1 - flag_before), index
            flag = mid
        if flag_before and phase_before < HALF_TURN:
            held_below += 1
            recrossed += channel.context["bit_phase"] >= HALF_TURN
            assert len(channel.trace["index"]) == strobes, index
        assert channel.context["bit_second_half"] == flag, index
    assert held_below > 50 and recrossed >= 3, (held_below, recrossed)


@check("bit NCO flag equations (5.3): mid needs the flag clear, mid sets it, the boundary clears it, else held")
def _():
    half, full, word = HALF_TURN, FULL_TURN, 1000
    cases = [  # (bit_phase, bit_second_half) -> (advanced, mid, boundary, bit_second_half_advanced)
        ((half - 1000, 0), (half, 1, 0, 1)),            # crossing with the flag clear: mid, sets it
        ((half - 1001, 0), (half - 1, 0, 0, 0)),        # no crossing: held clear
        ((half - 1000, 1), (half, 0, 0, 1)),            # a retarded bit crosses again: no mid, held
        ((half - 1001, 1), (half - 1, 0, 0, 1)),        # retarded, below the half turn: held set
        ((4096, 1), (5096, 0, 0, 1)),                   # the deepest retard: held set
        ((half + 5, 1), (half + 1005, 0, 0, 1)),        # second half: held set
        ((full - 1000, 1), (0, 0, 1, 0)),               # carry: boundary, clears it
        ((full - 1, 1), (999, 0, 1, 0)),                # after a step clamped at the top
        ((full - 1001, 1), (full - 1, 0, 0, 1)),        # just before the carry: held
        ((full - 1000, 0), (0, 0, 1, 0)),               # carry with the flag clear: boundary, stays clear
        ((half, 0), (half + 1000, 0, 0, 0)),            # at or above the half turn, flag clear: no mid
        ((0, 0), (1000, 0, 0, 0)),                      # restart: phase 0, flag 0
    ]
    for (phase, flag), expected in cases:
        assert model.bit_nco(phase, word, 0, bit_second_half=flag) == expected, (phase, flag)
    # The same equations against comparisons, for every PHASE_W the block takes
    rng = np.random.default_rng(53)
    for phase_w in (20, 24, 28):
        modulus, mid_turn = 1 << phase_w, 1 << (phase_w - 1)
        limit = model.rate_limit(phase_w)
        for _ in range(4000):
            word = int(rng.integers(model.bit_rate_min(phase_w), model.bit_rate_max(phase_w) + 1))
            adjust = int(rng.integers(-limit, limit + 1))
            step = word + (adjust >> model.RATE_FRAC)
            phase = int(rng.choice([rng.integers(0, modulus), (mid_turn - rng.integers(0, step + 1)) % modulus,
                                    (modulus - rng.integers(0, step + 1)) % modulus]))
            flag = int(rng.integers(0, 2))
            total = phase + step
            mid = int(flag == 0 and phase < mid_turn <= total)
            boundary = int(total >= modulus)
            flag_next = 1 if mid else (0 if boundary else flag)
            assert model.bit_nco(phase, word, adjust, phase_w, flag) == (total % modulus, mid, boundary, flag_next)
    # The clamp at 0 of 5.8 cannot act in a channel: at mid bit_phase_advanced >= 2^(PHASE_W-1)
    # and the largest retard is 2047 * 2^TED_SHIFT, so the phase stays >= 2^(PHASE_W-12) > 0.
    for phase_w in range(20, 29):
        deepest = (1 << (phase_w - 1)) - (model.NORM_MAX << model.ted_shift(phase_w))
        assert deepest == 1 << (phase_w - 12) > 0, phase_w
        assert model.bit_sync_filter(-2047, 0, 2047, 1, 0, 0, 0, 1 << (phase_w - 1), 0, phase_w)[0] == deepest
        assert model.bit_sync_filter(-2047, 0, 2047, 1, 0, 0, 0, deepest - 1, 0, phase_w)[0] == 0
    # In a channel: a retard below the half turn sets the flag, the phase crosses the half
    # turn again without a strobe, and the next strobe is the boundary.
    samples, settings, fields = deepest_retard_case(26844, tail=2000, tail_input="zero")
    channel = directed_context(model.ChannelModel(settings, trace=True), **fields)
    channel.step(int(samples[0]), 0)
    assert channel.trace["mid"] == [1] and channel.context["bit_phase"] == 4096
    assert channel.context["bit_second_half"] == 1
    step = settings["bit_rate"] - 512
    crossing = -(-(HALF_TURN - 4096) // step)
    for index in range(1, crossing + 1):
        channel.step(0, index)
    assert channel.context["bit_phase"] >= HALF_TURN and len(channel.trace["mid"]) == 1
    assert channel.context["bit_second_half"] == 1
    boundary = -(-(FULL_TURN - 4096) // step)
    for index in range(crossing + 1, boundary + 2):
        channel.step(0, index)
    assert channel.trace["mid"] == [1, 0] and channel.trace["index"] == [0, boundary]
    assert channel.context["bit_second_half"] == 0 and len(channel.bits) == 1


@check("timing step at mid: the longest second half window at the slowest bit_rate is within 5,902 samples")
def _():
    rate_min = model.bit_rate_min()
    slowest = rate_min - (model.rate_limit() >> model.RATE_FRAC)
    # The specification's bound: a whole turn of the phase at the slowest increment (5.4)
    bound = -(-FULL_TURN // slowest)
    assert (rate_min, slowest, bound) == (3355, 2843, 5902)
    assert -(-HALF_TURN // slowest) == 2951
    # The longest a channel can reach: from the deepest retard (phase 4096) to the carry
    longest = -(-(FULL_TURN - 4096) // slowest)
    assert longest == 5900 <= bound
    samples, settings, fields = deepest_retard_case(rate_min)
    for fast in (True, False):
        channel = directed_context(model.ChannelModel(settings, trace=True), **fields)
        acc_w = model.acc_w()
        if fast:
            channel.run(samples, 0, fast=True)
        else:
            for index, sample in enumerate(samples.tolist()):
                channel.step(sample, index)
                assert model.fits_signed(channel.context["acc_i"], acc_w)
                assert model.fits_signed(channel.context["acc_q"], acc_w)
        trace = channel.trace
        assert trace["mid"][:2] == [1, 0] and trace["index"][0] == 0
        window = trace["index"][1] - trace["index"][0]
        assert window == longest, window
    # The window summed the largest products the input can make at the DCO's phases (about
    # 2047 * 2 / pi a sample): the sums stay inside ACC_W and bit_sum inside ACC_W + 1, which
    # hold 8,191 and 16,383 full-scale products (5.4)
    probe = directed_context(model.ChannelModel(settings), **fields)
    dumps = []
    plain = model.integrator

    def recording(*args):
        out = plain(*args)
        if args[-1]:
            dumps.append(out)
        return out

    model.integrator = recording
    try:
        for index, sample in enumerate(samples[:longest + 1].tolist()):
            probe.step(sample, index)
    finally:
        model.integrator = plain
    assert len(dumps) == 1 and abs(dumps[0]["dump_i"]) > 1250 * longest, dumps
    assert model.fits_signed(dumps[0]["dump_i"], model.acc_w())
    assert model.fits_signed(dumps[0]["bit_sum"], model.acc_w() + 1)
    assert (2 ** 11) * 8191 < 2 ** 24 and (2 ** 11) * 16383 < 2 ** 25
    # Over the other phase widths the deepest retard's window also stays within a whole turn
    for phase_w in range(20, 29):
        slowest = model.bit_rate_min(phase_w) - (model.rate_limit(phase_w) >> model.RATE_FRAC)
        reach = -(-((1 << phase_w) - (1 << (phase_w - 12))) // slowest)
        assert reach <= -(-(1 << phase_w) // slowest) <= 8191, phase_w


# ---------------------------------------------------------------- timing lock detector and gear in a channel (5.9)
GEAR_WORD = 214748          # 64 kbit/s
GEAR_MID_PHASE = 40 * GEAR_WORD   # bit_phase_advanced of the mid 40 samples after a boundary at phase 0


def gear_case(bit_kp, first="boundary", samples=60, **fields):
    """A directed 64 kbit/s channel on zero samples (every mix product rounds to 0), AGC code
    39 (shift 4, mantissa 8: norm = dump) and acc_i = 100, so the first strobe's norm_i is
    100. first "boundary": sample 0 is a boundary (bit_phase 2^24 - W, flag set) and the mid
    40 samples later sees norm_i = 0 against prev_abs_i = 100, a timing error of -100;
    "mid": sample 0 is a mid (bit_phase 2^23 - W, flag clear) with a timing error of +100
    against prev_abs_i = 0. Both paths run; returns the fast one."""
    settings = dict(settings_for(78.125, frame_len=2), bit_kp=bit_kp)
    assert settings["bit_rate"] == GEAR_WORD
    phase = FULL_TURN - GEAR_WORD if first == "boundary" else HALF_TURN - GEAR_WORD
    context = dict(bit_phase=phase, bit_second_half=int(first == "boundary"), bit_rate_adjust=0, acc_i=100, acc_q=0,
                   agc_code=39, agc_average=940 << 6, prev_abs_i=0, prev_norm_i=5, prev_norm_q=0)
    context.update(fields)
    return compare_paths(np.zeros(samples, dtype=np.int64), settings, [1, 2, 40, 41], **context)


def gear_records(channel):
    trace = channel.trace
    return [(trace["index"][k], trace["mid"][k], trace["bit_phase"][k], trace["timing_average"][k],
             trace["timing_lock"][k]) for k in range(len(trace["index"]))]


@check("timing gear in a channel: the boundary that changes timing_lock sets the gear of the next mid, both ways")
def _():
    # Timing error -100 at the mid: (-100 <<< 12) >>> 4 = -25600 (bit_kp 4), >>> 3 = -51200
    # (the wide gear), >>> 1 = -204800, >>> 0 = -409600.
    cases = [  # (bit_kp, timing_average, timing_lock, prev_norm_i) -> boundary's detector values, mid phase step
        ((4, 132, 0, 5), (127, 1, -25600)),      # unsplit, below TL_ON: locks, the next mid is narrow
        ((4, 133, 0, 5), (128, 0, -51200)),      # at TL_ON: stays unlocked, wide
        ((4, 232, 1, -5), (256, 0, -51200)),     # split, at TL_OFF: unlocks, the next mid is wide
        ((4, 231, 1, -5), (255, 1, -25600)),     # below TL_OFF: stays locked, narrow
        ((1, 132, 0, 5), (127, 1, -204800)),     # bit_kp 1 locked; the mid retards below the half turn
        ((1, 133, 0, 5), (128, 0, -409600)),     # bit_kp 1 unlocked: gear 0
        ((0, 133, 0, 5), (128, 0, -409600)),     # bit_kp 0 has no wider gear
        ((0, 132, 0, 5), (127, 1, -409600)),
    ]
    for (bit_kp, average, lock, prev_norm_i), (average_next, lock_next, step) in cases:
        channel = gear_case(bit_kp, timing_average=average, timing_lock=lock, prev_norm_i=prev_norm_i)
        assert gear_records(channel) == [(0, 0, 0, average_next, lock_next),
                                         (40, 1, GEAR_MID_PHASE + step, average_next, lock_next)], (
            bit_kp, average, lock, gear_records(channel))


@check("timing gear in a channel: a mid uses the timing_lock read with partition C and leaves the detector unchanged")
def _():
    # Timing error +100 at a mid with bit_phase_advanced = 2^23: +51200 in the wide gear,
    # +25600 in the narrow one, whatever the average (updated only on a boundary).
    for average, lock, step in ((0, 0, 51200), (1023, 0, 51200), (1023, 1, 25600), (0, 1, 25600), (512, 0, 51200)):
        channel = gear_case(4, first="mid", samples=3, timing_average=average, timing_lock=lock)
        assert gear_records(channel) == [(0, 1, HALF_TURN + step, average, lock)], (average, lock)
    # From a restart (TL_INIT, unlocked): the first mid, sample 39, takes the wide gear.
    channel = compare_paths(np.zeros(60, dtype=np.int64), settings_for(78.125, frame_len=2), [39, 40],
                            acc_i=100, agc_code=39)
    assert gear_records(channel) == [(39, 1, GEAR_MID_PHASE + 51200, 512, 0)], gear_records(channel)


@check("timing lock detector on a link: locks after pull-in from half a bit, unlocks on noise, relocks; paths agree")
def _():
    rng = np.random.default_rng(41)
    line = [int(b) for b in rng.integers(0, 2, 700)]
    signal = bpsk(line, 78.125, 600, offset_hz=-150.0, phase=0.7, timing=0.5, sigma=200.0, seed=42)
    noise = bpsk(line, 78.125, 0, sigma=200.0, seed=43)
    gap = (np.arange(len(signal)) >= 300 * 78.125) & (np.arange(len(signal)) < 420 * 78.125)
    samples = np.where(gap, noise, signal)
    channel = compare_paths(samples, settings_for(78.125), [5000, 23437, 23438, 33000])
    trace = channel.trace
    mids, norm_i = trace["mid"], trace["norm_i"]
    average, lock = trace["timing_average"], trace["timing_lock"]
    # Values after the update: a mid passes both on; a boundary's split compares its norm_i
    # with the mid's before it (the bit's first half).
    for k in range(1, len(mids)):
        if mids[k]:
            assert (average[k], lock[k]) == (average[k - 1], lock[k - 1]), k
        else:
            assert mids[k - 1] == 1
            level = 1023 if (norm_i[k] < 0) != (norm_i[k - 1] < 0) else 0
            assert average[k] == average[k - 1] + (level - average[k - 1]) // 32, k
            assert lock[k] == int(average[k] < (256 if lock[k - 1] else 128)), k
        assert 0 <= average[k] <= 1023
    changes = [(trace["index"][k], lock[k]) for k in range(1, len(lock)) if lock[k] != lock[k - 1]]
    assert [value for _, value in changes] == [1, 0, 1], changes
    assert changes[0][0] < 300 * 78.125 < changes[1][0] < 420 * 78.125 < changes[2][0], changes


@check("acquisition on clean BPSK at 1, 8 and 64 kbit/s with +-200 Hz, both polarities")
def _():
    payload = [0xCAFE, 0x0001, 0x8000]
    for samples_per_bit, offset in ((5000, 200.0), (625, -200.0), (78.125, 200.0)):
        for inverted in (0, 1):
            bits = [int(b) for b in np.random.default_rng(4).integers(0, 2, 50)]
            bits += sum((frame_line_bits(payload) for _ in range(8)), [])
            line = [b ^ inverted for b in bits]
            samples = bpsk(line, samples_per_bit, 700, offset_hz=offset, phase=1.0 + inverted, timing=0.7)
            channel = model.run_channel(samples, settings_for(samples_per_bit, frame_len=3))
            assert channel.frames, (samples_per_bit, inverted)
            assert all(f["words"] == payload and f["sum_ok"] for f in channel.frames), (samples_per_bit, inverted)
            assert channel.lock_events and channel.lock_events[0][1] == 1


@check("full-scale input at 1 kbit/s stays inside every width of the specification")
def _():
    settings = settings_for(5000, frame_len=2)
    samples = np.where((np.arange(5000 * 12) // 2500) % 2 == 0, 2047, -2048)
    channel = model.ChannelModel(settings, trace=True)
    acc_limit = model.acc_w()
    for index, sample in enumerate(samples.tolist()):
        channel.step(sample, index)
        ctx = channel.context
        assert model.fits_signed(ctx["acc_i"], acc_limit) and model.fits_signed(ctx["acc_q"], acc_limit)
        assert model.fits_signed(ctx["first_half_i"], acc_limit)
        assert model.fits_signed(ctx["carrier_freq"], model.freq_w()) and model.fits_signed(ctx["bit_rate_adjust"], model.rate_w())
        assert 0 <= ctx["agc_code"] <= model.agc_code_max() and 0 <= ctx["agc_average"] <= 4094 << 6
        assert model.fits_signed(ctx["lock_average"], model.CL_AVG_W) and ctx["carrier_lock"] in (0, 1)
        assert abs(ctx["prev_norm_i"]) <= model.NORM_MAX and abs(ctx["prev_norm_q"]) <= model.NORM_MAX
        assert 0 <= ctx["prev_abs_i"] < 1 << model.ABS_W
    trace = channel.trace_arrays()
    assert np.all(np.abs(trace["norm_i"]) <= model.NORM_MAX) and np.all(np.abs(trace["phase_error"]) < 1 << 22)
    assert np.all(np.abs(trace["fll_error"]) < 1 << (model.FLL_W - 1))
    # The longest half window the rate clamp allows, from the specification's integrator text.
    longest = -(-(1 << 23) // (model.bit_rate_min() - 512))
    assert longest == 2951 and (2 ** 11) * 5000 < 2 ** 24
    assert model.fits_signed(2 * 2048 * longest, acc_limit + 1)


# ---------------------------------------------------------------- block model
def block_stim(samples, cfg_rows, resets=()):
    stim = {"channels": np.asarray(sorted(samples), dtype=np.int64), "reset": np.asarray(resets, dtype=np.int64)}
    for channel, values in samples.items():
        stim["samples_%d" % channel] = np.asarray(values, dtype=np.int16)
        rows = cfg_rows.get(channel, [])
        stim["cfg_%d" % channel] = np.asarray(rows, dtype=np.int64).reshape(-1, len(model.CFG_COLUMNS))
    return stim


def cfg_row(at, settings, enable=1, **changes):
    values = dict(settings)
    values.update(changes)
    return [at, enable] + [values[name] for name in model.SETTING_FIELDS]


@check("block model: enable, restart by cfg, disable, reject, bad channel, reset epochs")
def _():
    payload = [0x5555, 0x0F0F]
    bits = sum((frame_line_bits(payload) for _ in range(12)), [])
    samples = bpsk(bits, 78.125, 700, offset_hz=100.0)
    settings = settings_for(78.125, frame_len=2)
    alone = model.run_channel(samples, settings)
    frames_alone = [(f["words"], f["sum_ok"]) for f in alone.frames]
    restart_at = alone.frames[2]["index"] - 500      # before frame 3 closes: its page is released
    cfg = {0: [cfg_row(0, settings)],
           1: [cfg_row(0, settings), cfg_row(restart_at, settings)],
           2: [cfg_row(0, settings), cfg_row(restart_at, settings, enable=0)],
           3: [cfg_row(0, settings, frame_len=0)],
           4: [cfg_row(0, settings, frame_len=257)],
           5: [cfg_row(0, settings, bit_rate=214749)],
           9: [cfg_row(0, settings)]}
    stim = block_stim({c: samples for c in cfg}, cfg)
    result = model.run_block(stim)
    frames = {c: [f for e in result[c]["epochs"] for f in e["frames"]] for c in result}
    assert frames[0] == frames_alone and len(frames_alone) >= 8
    restarted = model.run_channel(samples[restart_at:], settings, first_index=restart_at)
    assert frames[1] == frames_alone[:2] + [(f["words"], f["sum_ok"]) for f in restarted.frames]
    assert frames[2] == frames_alone[:2]
    assert frames[3] == frames[4] == frames[5] == frames[9] == []
    assert result[0]["epochs"][0]["locks"] == [i for i, e in alone.lock_events if e]
    assert result[2]["epochs"][0]["lock_events"][-1] == (restart_at, 0)
    # A reset mid-run ends epoch 0; without a new cfg the channel stays disabled.
    reset_at = alone.frames[4]["index"] + 10
    stim = block_stim({0: samples, 1: samples}, {0: [cfg_row(0, settings), cfg_row(reset_at, settings)],
                                                 1: [cfg_row(0, settings)]}, resets=[reset_at])
    result = model.run_block(stim)
    assert result[0]["epochs"][0]["frames"] == frames_alone[:5] == result[1]["epochs"][0]["frames"]
    again = model.run_channel(samples[reset_at:], settings, first_index=reset_at)
    assert result[0]["epochs"][1]["frames"] == [(f["words"], f["sum_ok"]) for f in again.frames]
    assert result[1]["epochs"][1]["frames"] == []
    lines = model.expected_lines(result)
    assert lines[-1] == "E" and "R 1" in lines and lines[0].startswith("L 0 ")
    assert "F 0 1 2 5555 0F0F" in lines


@check("block model: a sync word that fails the sync-word check is rejected and applies as a disable")
def _():
    payload = [0x5555, 0x0F0F]
    settings = settings_for(78.125, frame_len=2)
    # Rejected at k = 1 (0x0000FFFF, 0x55555557), only at k = 8 (0xE2E2E2CA: d_8 = 2;
    # 0x00FF00FF: d_8 + 8 = 32), at k = 2 and 4 (0x33333333); accepted one step inside
    # the limits at k = 8 (0x171717DF: d_8 = 3; 0x11FE01BF: d_8 + 8 = 29)
    for word, accepted in ((0x0000FFFF, False), (0x55555557, False), (0xE2E2E2CA, False), (0x00FF00FF, False),
                           (0x33333333, False), (0x171717DF, True), (0x11FE01BF, True)):
        bits = sum((frame_line_bits(payload, sync_word=word) for _ in range(12)), [])
        samples = bpsk(bits, 78.125, 700, offset_hz=100.0)
        alone = model.run_channel(samples, dict(settings, sync_word=word))
        assert len(alone.frames) >= 5, hex(word)
        result = model.run_block(block_stim({0: samples}, {0: [cfg_row(0, settings, sync_word=word)]}))
        frames = result[0]["epochs"][0]["frames"]
        assert frames == ([(f["words"], f["sum_ok"]) for f in alone.frames] if accepted else []), hex(word)
    # In operation: the rejected write disables the channel as a disable write would
    bits = sum((frame_line_bits(payload) for _ in range(12)), [])
    samples = bpsk(bits, 78.125, 700, offset_hz=100.0)
    alone = model.run_channel(samples, settings)
    restart_at = alone.frames[2]["index"] - 500
    rows = {0: [cfg_row(0, settings), cfg_row(restart_at, settings, sync_word=0xFFFFFFFF)],
            1: [cfg_row(0, settings), cfg_row(restart_at, settings, enable=0)]}
    result = model.run_block(block_stim({0: samples, 1: samples}, rows))
    assert result[0]["epochs"] == result[1]["epochs"]
    assert result[0]["epochs"][0]["frames"] == [(f["words"], f["sum_ok"]) for f in alone.frames[:2]]
    assert result[0]["epochs"][0]["lock_events"][-1] == (restart_at, 0)


@check("block model: a cfg write that applies before a frame's close drops that frame, one after keeps it")
def _():
    payload = [0x3C3C, 0xA001]
    bits = sum((frame_line_bits(payload) for _ in range(9)), [])
    samples = bpsk(bits, 78.125, 700, offset_hz=-120.0)
    settings = settings_for(78.125, frame_len=2)
    alone = model.run_channel(samples, settings)
    assert len(alone.frames) >= 5 and all(f["sum_ok"] and f["words"] == payload for f in alone.frames)
    bit_samples = [index for index, _, _ in alone.bits]
    target = alone.frames[3]
    close_at = target["index"]
    # The sum1 word of that frame ends 32 bits before its close.
    sum1_at = bit_samples[bit_samples.index(close_at) - 32]
    kept = [(f["words"], f["sum_ok"]) for f in alone.frames[:3]]
    for at, expect in ((sum1_at + 1, kept), (close_at, kept), (close_at + 1, kept + [(payload, 1)])):
        rows = {0: [cfg_row(0, settings), cfg_row(at, settings)]}
        result = model.run_block(block_stim({0: samples}, rows))
        frames = result[0]["epochs"][0]["frames"]
        restarted = model.run_channel(samples[at:], settings, first_index=at)
        assert frames == expect + [(f["words"], f["sum_ok"]) for f in restarted.frames], (at, len(frames))
        assert result[0]["epochs"][0]["frame_index"][:len(expect)] == [f["index"] for f in alone.frames[:len(expect)]]
    # The same at a reset and at the end of the samples.
    result = model.run_block(block_stim({0: samples}, {0: [cfg_row(0, settings)]}, resets=[close_at]))
    assert result[0]["epochs"][0]["frames"] == kept
    assert [(f["words"], f["sum_ok"]) for f in model.run_channel(samples[:close_at], settings).frames] == kept


@check("expected.txt format equals the stimulus writer's, when it is present")
def _():
    try:
        import usher_stim
    except ImportError:
        print("  note: usher_stim not importable; format compared with the documented layout only")
        return
    result = {0: {"epochs": [{"frames": [([1, 0xABCD], 1)], "locks": [5]}, {"frames": [([2], 0)], "locks": []}]},
              3: {"epochs": [{"frames": [], "locks": [7]}]}}
    with tempfile.TemporaryDirectory() as path:
        usher_stim.write_expected(os.path.join(path, "format_stim.txt"), result)
        model.write_expected(os.path.join(path, "format_model.txt"), result)
        with open(os.path.join(path, "format_stim.txt")) as a, open(os.path.join(path, "format_model.txt")) as b:
            assert a.read() == b.read()


@check("transmitter: corrupt_sync flips only the masked sync-word bits of its frame; a phase flip negates the line from its bit on")
def _():
    import usher_tx
    chan = {"bit_rate": 64000, "frame_words": 2, "sync_word": SYNC_WORD, "lead_bits": 5, "timing_phase": 0.25,
            "carrier_phase_deg": 30.0, "level": {"mode": "amplitude", "amplitude_lsb": 1000}}
    n_samples = 20000
    base = usher_tx.transmit(chan, n_samples, np.random.default_rng(3))
    errors = usher_tx.transmit(dict(chan, corrupt_sync=[[1, "80000001"]]), n_samples, np.random.default_rng(3))
    flipped = usher_tx.transmit(dict(chan, phase_flips=[[1, 3]]), n_samples, np.random.default_rng(3))
    frame_bits = 16 * (2 + 4)
    sync_start = 5 + frame_bits
    assert list(np.flatnonzero(base["bits"] != errors["bits"])) == [sync_start, sync_start + 31]
    assert [f["payload"] for f in errors["frames"]] == [f["payload"] for f in base["frames"]]
    assert np.array_equal(flipped["bits"], base["bits"])
    position = usher_tx.bit_positions(n_samples, 64000.0, 0.25, 0.0, 0.0)
    after = np.floor(position) >= sync_start + 3
    assert after.any() and (~after).any()
    assert np.array_equal(flipped["samples"][~after], base["samples"][~after])
    assert np.array_equal(flipped["samples"][after], -base["samples"][after])


@check("mixer limit (5.2): x = -2^(SMP_W-1) with dco -2047 gives 2^(SMP_W-1) - 1 at SMP_W 8 and 11; window and per-sample paths agree")
def _():
    for smp_w in (8, 11):
        low, high = -(1 << (smp_w - 1)), (1 << (smp_w - 1)) - 1
        # Without the limit the rounding lifts x * 2047 / 2^11 to +2^(SMP_W-1), one above the range.
        assert (low * -2047 + 1024) >> 11 == high + 1
        assert model.mixer(low, 2047, -2047, smp_w) == (high, high)
        # The lower end needs no limit: the same product of the other sign stays in range.
        bottom = math.floor(Fraction(low * 2047, 2048) + Fraction(1, 2))
        assert bottom >= low and model.mixer(low, -2047, 2047, smp_w) == (bottom, bottom)
        samples = np.full(6000, low, dtype=np.int64)
        settings = settings_for(78.125, frame_len=2)
        fast = model.ChannelModel(settings, trace=True, smp_w=smp_w)
        slow = model.ChannelModel(settings, trace=True, smp_w=smp_w)
        limited = []
        plain_mixer = model.mixer

        def counting_mixer(sample, dco_sin, dco_cos, width=12):
            raw = ((sample * dco_cos + 1024) >> 11, (-(sample * dco_sin) + 1024) >> 11)
            limited.append(max(raw) > (1 << (width - 1)) - 1)
            return plain_mixer(sample, dco_sin, dco_cos, width)

        for start, end in ((0, 777), (777, 4000), (4000, len(samples))):
            fast.run(samples[start:end], start, fast=True)
            model.mixer = counting_mixer
            try:
                slow.run(samples[start:end], start, fast=False)
            finally:
                model.mixer = plain_mixer
        assert sum(limited) > 0, smp_w
        assert fast.context == slow.context and fast.trace == slow.trace, smp_w


def main():
    failures = 0
    for name, function in RESULTS:
        try:
            function()
            print("PASS %s" % name)
        except Exception as error:  # report every check, then fail the run
            failures += 1
            print("FAIL %s: %s: %s" % (name, type(error).__name__, error))
    print("%d of %d checks passed" % (len(RESULTS) - failures, len(RESULTS)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
