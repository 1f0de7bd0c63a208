# Vectors for tb_bit_nco from the receiver model: phases on both sides of the mid and
# carry crossings at the rate-word and rate-adjust extremes, then random inputs.
# Usage: gen_bit_nco.py OUT [PHASE_W=n]
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, parameters, write_vectors  # noqa: E402

RANDOM_VECTORS = 5000
CROSSING_VECTORS = 2000


def main():
    params = parameters(PHASE_W=24)
    phase_w = params["PHASE_W"]
    rng = random.Random(load_seed("bit-nco"))
    crossing_rng = random.Random(load_seed("bit-nco-crossing"))
    modulus, half = 1 << phase_w, 1 << (phase_w - 1)
    word_min, word_max = model.bit_rate_min(phase_w), model.bit_rate_max(phase_w)
    limit = model.rate_limit(phase_w)
    adjust_min, adjust_max = -(1 << (model.rate_w(phase_w) - 1)), (1 << (model.rate_w(phase_w) - 1)) - 1
    lines = []
    goals = dict(mid_on_half=False, below_half=False, carry_to_zero=False, below_carry=False,
                 adjust_min=False, adjust_max=False, word_min=False, word_max=False)

    def add(tag, phase, word, adjust):
        advanced, mid, boundary = model.bit_nco(phase, word, adjust, phase_w)
        goals["mid_on_half"] |= bool(mid and advanced == half)
        goals["below_half"] |= bool(not mid and phase < half and advanced == half - 1)
        goals["carry_to_zero"] |= bool(boundary and advanced == 0)
        goals["below_carry"] |= bool(not boundary and advanced == modulus - 1)
        goals["adjust_min"] |= adjust == adjust_min
        goals["adjust_max"] |= adjust == adjust_max
        goals["word_min"] |= word == word_min
        goals["word_max"] |= word == word_max
        if mid and boundary:
            sys.exit("gen_bit_nco: two strobes in one sample")
        lines.append("%s %d %d %d %d %d %d" % (tag, phase, word, adjust, advanced, mid, boundary))

    words = [word_min, word_min + 1, (word_min + word_max) // 2, word_max - 1, word_max]
    adjusts = [0, 1, -1, 255, 256, 257, -255, -256, -257, limit, limit - 1, -limit, -limit + 1,
               adjust_max, adjust_min]
    for word in words:
        for adjust in adjusts:
            step = word + (adjust >> model.RATE_FRAC)
            for phase in (0, 1, half - step - 1, half - step, half - step + 1, half - 1, half, half + 1,
                          modulus - step - 1, modulus - step, modulus - step + 1, modulus - 1):
                add("crossing", phase % modulus, word, adjust)

    # Random phases placed within one step before a crossing.
    for _ in range(CROSSING_VECTORS):
        word = crossing_rng.randint(word_min, word_max)
        adjust = crossing_rng.randint(-limit, limit)
        step = word + (adjust >> model.RATE_FRAC)
        target = half if crossing_rng.random() < 0.5 else modulus
        add("near", (target - crossing_rng.randint(0, step + 1)) % modulus, word, adjust)

    for count in range(RANDOM_VECTORS):
        adjust = rng.randint(adjust_min, adjust_max) if count % 3 == 0 else rng.randint(-limit, limit)
        add("random", rng.randrange(modulus), rng.randint(word_min, word_max), adjust)

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
