# Vectors for tb_agc from the receiver model. Each vector drives all three parts of the
# unit (normalization, level update, initial code); directed groups aim at one part and
# fill the others with random legal values: saturation edges and dump extremes at every
# gain code, averages on both sides of both band edges in both gears at the code limits,
# every msb position of the rate word.
# Usage: gen_agc.py OUT [SMP_W=n] [PHASE_W=n]
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, parameters, write_vectors  # noqa: E402

RANDOM_VECTORS = 6000
LEVEL_RANDOM_VECTORS = 2000


def unclamped_norm(dump, code):
    """((dump * mant) <<< 1) >>> shift before the saturation, written from section 5.5."""
    shift = code >> model.AGC_MANT_W
    mant = model.AGC_MANT_TOP - (code & ((1 << model.AGC_MANT_W) - 1))
    return ((dump * mant) * 2) >> shift


def average_of(start, level, carrier_lock):
    """The averaged level before the band decision (section 5.5), for the goals only."""
    gear = model.AGC_AVG_SHIFT_TRACK if carrier_lock else model.AGC_AVG_SHIFT_ACQ
    return start + (((level << model.AGC_AVG_FRAC) - start) >> gear)


def main():
    params = parameters(SMP_W=12, PHASE_W=24)
    smp_w, phase_w = params["SMP_W"], params["PHASE_W"]
    acc_w = model.acc_w(smp_w)
    code_max = model.agc_code_max(smp_w)
    if code_max != 8 * (acc_w - 1) + 7:
        sys.exit("gen_agc: model AGC_CODE_MAX %d differs from 8 (ACC_W - 1) + 7" % code_max)
    rng = random.Random(load_seed("agc"))
    level_rng = random.Random(load_seed("agc-level"))
    acc_low, acc_high = -(1 << (acc_w - 1)), (1 << (acc_w - 1)) - 1
    norm_max = model.NORM_MAX
    frac = model.AGC_AVG_FRAC
    average_max = (2 * norm_max) << frac
    high, low = model.AGC_HIGH << frac, model.AGC_LOW << frac
    word_min, word_max = model.bit_rate_min(phase_w), model.bit_rate_max(phase_w)
    init_base = model.agc_init_base(smp_w, phase_w)
    lines = []
    goals = {}
    for code in range(code_max + 1):
        if unclamped_norm(acc_high, code) > norm_max:
            goals["saturate_high_%d" % code] = goals["edge_high_%d" % code] = False
        if unclamped_norm(acc_low, code) < -norm_max:
            goals["saturate_low_%d" % code] = goals["edge_low_%d" % code] = False
        goals["extremes_%d" % code] = False
    for msb in range(phase_w):
        goals["msb_%d" % msb] = False
    for gear in ("acq", "track"):
        for name in ("high_plus_step", "high_plus_at_max", "high_equal", "low_minus_step",
                     "low_minus_at_zero", "low_equal", "step_from_max_minus_one", "step_to_zero"):
            goals["%s_%s" % (name, gear)] = False
    goals.update(word_min=False, word_max=False, average_zero=False, average_max=False)
    # The initial code's clamps, where this SMP_W and PHASE_W can reach them.
    if 8 * init_base + model.AGC_INIT_OFFSET > code_max:
        goals["initial_at_max"] = False
    if 8 * (init_base - (phase_w - 1)) + model.AGC_INIT_OFFSET < 0:
        goals["initial_at_zero"] = False

    def random_fill():
        return dict(dump_i=rng.randint(acc_low, acc_high), dump_q=rng.randint(acc_low, acc_high),
                    agc_code=rng.randint(0, code_max), level_norm_i=rng.randint(-norm_max, norm_max),
                    level_norm_q=rng.randint(-norm_max, norm_max), level_agc_code=rng.randint(0, code_max),
                    agc_average=rng.randint(0, average_max), level_carrier_lock=rng.getrandbits(1),
                    bit_rate_word=rng.randint(word_min, word_max))

    def add(tag, **fields):
        vector = random_fill()
        vector.update(fields)
        norm_i, norm_q = model.agc_normalize(vector["dump_i"], vector["dump_q"], vector["agc_code"])
        code_next, average_next = model.agc_level(vector["level_norm_i"], vector["level_norm_q"],
                                                  vector["level_agc_code"], vector["agc_average"],
                                                  vector["level_carrier_lock"], smp_w)
        initial = model.agc_initial(vector["bit_rate_word"], smp_w, phase_w)
        if not 0 <= average_next <= average_max or not 0 <= code_next <= code_max:
            sys.exit("gen_agc: level result out of range for %r" % vector)
        if not 0 <= initial <= code_max:
            sys.exit("gen_agc: initial code out of range for %r" % vector)
        code = vector["agc_code"]
        if tag == "normalize":
            for dump in (vector["dump_i"], vector["dump_q"]):
                value, above = unclamped_norm(dump, code), unclamped_norm(dump + 1, code)
                below = unclamped_norm(dump - 1, code)
                hits = dict(saturate_high=value > norm_max, saturate_low=value < -norm_max,
                            edge_high=value <= norm_max < above, edge_low=value >= -norm_max > below)
                for name, hit in hits.items():
                    if hit and "%s_%d" % (name, code) in goals:
                        goals["%s_%d" % (name, code)] = True
            goals["extremes_%d" % code] |= {vector["dump_i"], vector["dump_q"]} == {acc_low, acc_high}
        level = abs(vector["level_norm_i"]) + abs(vector["level_norm_q"])
        start, level_code = vector["agc_average"], vector["level_agc_code"]
        gear = "track" if vector["level_carrier_lock"] else "acq"
        average = average_of(start, level, vector["level_carrier_lock"])
        goals["high_plus_step_%s" % gear] |= average == high + 1 and level_code < code_max
        goals["high_plus_at_max_%s" % gear] |= average == high + 1 and level_code == code_max
        goals["high_equal_%s" % gear] |= average == high and 0 < level_code < code_max
        goals["low_minus_step_%s" % gear] |= average == low - 1 and level_code > 0
        goals["low_minus_at_zero_%s" % gear] |= average == low - 1 and level_code == 0
        goals["low_equal_%s" % gear] |= average == low and 0 < level_code < code_max
        goals["step_from_max_minus_one_%s" % gear] |= average > high and level_code == code_max - 1
        goals["step_to_zero_%s" % gear] |= average < low and level_code == 1
        goals["average_zero"] |= start == 0 and level == 0
        goals["average_max"] |= start == average_max and level == 2 * norm_max
        word = vector["bit_rate_word"]
        if word > 0:
            goals["msb_%d" % (word.bit_length() - 1)] = True
        goals["word_min"] |= word == word_min
        goals["word_max"] |= word == word_max
        if "initial_at_max" in goals and initial == code_max and word > 0:
            goals["initial_at_max"] = True
        if "initial_at_zero" in goals and initial == 0:
            goals["initial_at_zero"] = True
        lines.append("%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d" % (
            tag, vector["dump_i"], vector["dump_q"], vector["agc_code"], vector["level_norm_i"],
            vector["level_norm_q"], vector["level_agc_code"], vector["agc_average"],
            vector["level_carrier_lock"], vector["bit_rate_word"], norm_i, norm_q, code_next,
            average_next, initial))

    # Normalization: every code 0 .. AGC_CODE_MAX; dumps around the positive and negative
    # saturation edges, small values of both signs (flooring shift), and the extremes.
    for code in range(code_max + 1):
        shift = code >> model.AGC_MANT_W
        mant = model.AGC_MANT_TOP - (code & ((1 << model.AGC_MANT_W) - 1))
        # The flooring shift puts the positive edge near 2048 and the negative one near -2047.
        pivots = (((norm_max + 1) << shift) // (2 * mant), (norm_max << shift) // (2 * mant))
        values = {acc_low, acc_low + 1, acc_high - 1, acc_high, -1, 0, 1}
        for offset in range(-2, 3):
            values.update((pivots[0] + offset, -pivots[1] + offset))
        for value in sorted(values):
            if acc_low <= value <= acc_high:
                mirror = -value if acc_low <= -value <= acc_high else acc_high
                add("normalize", dump_i=value, dump_q=mirror, agc_code=code)
        add("normalize", dump_i=acc_low, dump_q=acc_high, agc_code=code)
        add("normalize", dump_i=acc_high, dump_q=acc_low, agc_code=code)

    # Level: averages one below, on and one above each band edge, in both gears, from
    # random start values, at the code limits and inside.
    def split(level):
        magnitude_i = level_rng.randint(max(0, level - norm_max), min(level, norm_max))
        magnitude_q = level - magnitude_i
        return (magnitude_i if level_rng.random() < 0.5 else -magnitude_i,
                magnitude_q if level_rng.random() < 0.5 else -magnitude_q)

    def start_for(target, level, carrier_lock):
        """A start average that lands the averaged level on target, or None."""
        low_start, high_start = 0, average_max
        if not average_of(low_start, level, carrier_lock) <= target <= average_of(high_start, level,
                                                                                  carrier_lock):
            return None
        while low_start < high_start:
            middle = (low_start + high_start) // 2
            if average_of(middle, level, carrier_lock) < target:
                low_start = middle + 1
            else:
                high_start = middle
        return low_start if average_of(low_start, level, carrier_lock) == target else None

    codes = sorted({0, 1, 2, code_max // 2, code_max - 1, code_max})
    targets = [low - 1, low, low + 1, high - 1, high, high + 1]
    for carrier_lock in (0, 1):
        for code in codes:
            for target in targets:
                placed = 0
                for _ in range(200):
                    level = level_rng.randint(0, 2 * norm_max)
                    start = start_for(target, level, carrier_lock)
                    if start is None:
                        continue
                    norm_i, norm_q = split(level)
                    add("level", level_norm_i=norm_i, level_norm_q=norm_q, level_agc_code=code,
                        agc_average=start, level_carrier_lock=carrier_lock)
                    placed += 1
                    if placed == 4:
                        break
        for start, level in ((0, 0), (average_max, 2 * norm_max), (0, 2 * norm_max), (average_max, 0)):
            for code in codes:
                norm_i, norm_q = split(level)
                add("level", level_norm_i=norm_i, level_norm_q=norm_q, level_agc_code=code,
                    agc_average=start, level_carrier_lock=carrier_lock)
    for _ in range(LEVEL_RANDOM_VECTORS):
        norm_i, norm_q = split(level_rng.randint(0, 2 * norm_max))
        add("level", level_norm_i=norm_i, level_norm_q=norm_q, level_agc_code=level_rng.randint(0, code_max),
            agc_average=level_rng.randint(0, average_max), level_carrier_lock=level_rng.getrandbits(1))

    # Initial code: every msb position, both ends of each octave, and the accepted word range.
    for msb in range(phase_w):
        for word in sorted({1 << msb, (2 << msb) - 1, rng.randint(1 << msb, (2 << msb) - 1)}):
            add("initial", bit_rate_word=word)
    for word in (word_min - 1, word_min, word_min + 1, word_max - 1, word_max, word_max + 1):
        add("initial", bit_rate_word=word)

    for _ in range(RANDOM_VECTORS):
        add("random")

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
