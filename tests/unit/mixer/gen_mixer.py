# Vectors for tb_mixer from the receiver model: sample and DCO extremes, the corner of the
# one-LSB limit (x = -2^(SMP_W-1) with |dco| near 2047), exact rounding ties of both
# products, then uniform random inputs. Every vector is also checked against the
# specification's formula (Mixer) in exact rational arithmetic.
# Usage: gen_mixer.py OUT [SMP_W=n]
import math
import os
import random
import sys
from fractions import Fraction

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, parameters, write_vectors  # noqa: E402

RANDOM_VECTORS = 6000
TIE_VECTORS = 2000
# DCO values at the limit corner: x * dco / 2^11 rounds to +2^(SMP_W-1) from |dco| >= 2040
# at SMP_W = 8 and only at 2047 at SMP_W = 11, so both sides of that edge are here
CORNER_DCOS = (-2047, -2046, -2044, -2040, -2039, 2039, 2040, 2044, 2046, 2047)


def spec_mix(product, smp_w):
    """Section 5.2 as written: min(floor(product / 2^11 + 1/2), 2^(SMP_W-1) - 1)."""
    return min(math.floor(Fraction(product, 1 << 11) + Fraction(1, 2)), (1 << (smp_w - 1)) - 1)


def main():
    params = parameters(SMP_W=12)
    smp_w = params["SMP_W"]
    rng = random.Random(load_seed("mixer"))
    tie_rng = random.Random(load_seed("mixer-ties"))
    low, high = -(1 << (smp_w - 1)), (1 << (smp_w - 1)) - 1
    dco_max = model.DCO_AMPLITUDE
    lines = []
    goals = dict(tie=False, extreme_product=False, corner=False)
    if smp_w < 12:
        # Below the default width the limit must act on both arms (Mixer)
        goals.update(limit_i=False, limit_q=False)

    def add(tag, sample, dco_sin, dco_cos):
        mix_i, mix_q = model.mixer(sample, dco_sin, dco_cos, smp_w)
        if (mix_i, mix_q) != (spec_mix(sample * dco_cos, smp_w), spec_mix(-(sample * dco_sin), smp_w)):
            sys.exit("gen_mixer: model differs from the specification at %d %d %d" % (sample, dco_sin, dco_cos))
        if not (model.fits_signed(mix_i, smp_w) and model.fits_signed(mix_q, smp_w)):
            sys.exit("gen_mixer: model result outside SMP_W for %d %d %d" % (sample, dco_sin, dco_cos))
        goals["tie"] |= tag == "tie"
        goals["corner"] |= tag == "corner"
        goals["extreme_product"] |= sample == low and dco_cos == -dco_max
        unlimited_i = (sample * dco_cos + model.MIX_ROUND) >> model.MIX_SHIFT
        unlimited_q = (-(sample * dco_sin) + model.MIX_ROUND) >> model.MIX_SHIFT
        if "limit_i" in goals:
            goals["limit_i"] |= unlimited_i > high
            goals["limit_q"] |= unlimited_q > high
        lines.append("%s %d %d %d %d %d" % (tag, sample, dco_sin, dco_cos, mix_i, mix_q))

    # Extremes: every pair of extreme sample and extreme DCO values.
    samples = [low, low + 1, -1, 0, 1, high - 1, high]
    dcos = [-dco_max, -dco_max + 1, -1024, -1, 0, 1, 1024, dco_max - 1, dco_max]
    for sample in samples:
        for dco_sin in dcos:
            for dco_cos in dcos:
                add("extreme", sample, dco_sin, dco_cos)

    # Limit corner: every pair of corner DCO values at the two lowest samples
    for sample in (low, low + 1):
        for dco_sin in CORNER_DCOS:
            for dco_cos in CORNER_DCOS:
                add("corner", sample, dco_sin, dco_cos)

    # Rounding ties: products that are an odd multiple of 1024, for both arms at once.
    lowest_k = max(0, model.MIX_SHIFT - 1 - (smp_w - 2))
    for _ in range(TIE_VECTORS):
        k = tie_rng.randint(lowest_k, model.MIX_SHIFT - 1)
        dco_odd_max = dco_max >> k
        sample_odd_max = high >> (model.MIX_SHIFT - 1 - k)

        def odd(limit):
            value = 2 * tie_rng.randint(0, (limit - 1) // 2) + 1
            return value if tie_rng.random() < 0.5 else -value
        sample = odd(sample_odd_max) << (model.MIX_SHIFT - 1 - k)
        dco_sin = odd(dco_odd_max) << k
        dco_cos = odd(dco_odd_max) << k
        for product in (sample * dco_sin, sample * dco_cos):
            if product % (1 << model.MIX_SHIFT) != model.MIX_ROUND:
                sys.exit("gen_mixer: tie construction failed")
        add("tie", sample, dco_sin, dco_cos)

    for _ in range(RANDOM_VECTORS):
        add("random", rng.randint(low, high), rng.randint(-dco_max, dco_max), rng.randint(-dco_max, dco_max))

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
