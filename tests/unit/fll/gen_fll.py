# Vectors for tb_fll from the receiver model: the cross-product discriminator of two
# consecutive normalized windows, sign-corrected by their dot product. Every combination
# of the arm extremes, dot products of exactly 0 (no correction) and below 0 (negated),
# the largest errors of both signs, then random arms.
# Usage: gen_fll.py OUT
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, write_vectors  # noqa: E402

RANDOM_VECTORS = 6000
DOT_ZERO_VECTORS = 500


def main():
    rng = random.Random(load_seed("fll"))
    norm_max = model.NORM_MAX
    error_max = 2 * norm_max * norm_max
    lines = []
    goals = dict(dot_zero_cross_positive=False, dot_zero_cross_negative=False, dot_negative=False,
                 dot_positive=False, error_max=False, error_min=False, cross_zero=False,
                 dot_minus_one=False, dot_plus_one=False)

    def add(tag, norm_i, norm_q, prev_norm_i, prev_norm_q):
        fll_error = model.fll_detector(norm_i, norm_q, prev_norm_i, prev_norm_q)
        if not model.fits_signed(fll_error, model.FLL_W):
            sys.exit("gen_fll: error overflows FLL_W for %r" % ((norm_i, norm_q, prev_norm_i, prev_norm_q),))
        # Goals from section 5.6, computed here independently of the model
        cross = prev_norm_i * norm_q - norm_i * prev_norm_q
        dot = prev_norm_i * norm_i + prev_norm_q * norm_q
        goals["dot_zero_cross_positive"] |= dot == 0 and cross > 0
        goals["dot_zero_cross_negative"] |= dot == 0 and cross < 0
        goals["dot_negative"] |= dot < 0 and cross != 0
        goals["dot_positive"] |= dot > 0 and cross != 0
        goals["dot_minus_one"] |= dot == -1 and cross != 0
        goals["dot_plus_one"] |= dot == 1 and cross != 0
        goals["error_max"] |= fll_error == error_max
        goals["error_min"] |= fll_error == -error_max
        goals["cross_zero"] |= cross == 0 and dot != 0
        lines.append("%s %d %d %d %d %d" % (tag, norm_i, norm_q, prev_norm_i, prev_norm_q, fll_error))

    arms = [-norm_max, -norm_max + 1, -1, 0, 1, norm_max - 1, norm_max]
    for norm_i in arms:
        for norm_q in arms:
            for prev_norm_i in arms:
                for prev_norm_q in arms:
                    add("extremes", norm_i, norm_q, prev_norm_i, prev_norm_q)

    # Perpendicular windows: dot = 0, the cross product passes uncorrected.
    for _ in range(DOT_ZERO_VECTORS):
        prev_i, prev_q = rng.randint(-norm_max, norm_max), rng.randint(-norm_max, norm_max)
        scale_limit = max(1, norm_max // max(1, abs(prev_i), abs(prev_q)))
        scale = rng.choice([-1, 1]) * rng.randint(1, scale_limit)
        add("dot_zero", -prev_q * scale, prev_i * scale, prev_i, prev_q)
    # Dot products of -1 and +1: the smallest correction either side of zero.
    for dot in (-1, 1):
        for prev_i in range(1, 60):
            for norm_i in range(-40, 41):
                remainder = dot - prev_i * norm_i
                for prev_q in (1, -1, 2, -2, 3, -3):
                    if remainder % prev_q == 0 and abs(remainder // prev_q) <= norm_max:
                        add("dot_one", norm_i, remainder // prev_q, prev_i, prev_q)
                        break

    for _ in range(RANDOM_VECTORS):
        add("random", *(rng.randint(-norm_max, norm_max) for _ in range(4)))

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
