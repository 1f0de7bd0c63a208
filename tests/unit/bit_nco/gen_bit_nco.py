# Vectors for tb_bit_nco from the receiver model: phases on both sides of the mid and
# carry crossings at the rate-word and rate-adjust extremes, each with bit_second_half 0
# and 1, the directed cases of the second-half flag, then random inputs. The equations of
# section 5.3 are written out here as well (bit_nco), and the model must agree with them.
# Usage: gen_bit_nco.py OUT [PHASE_W=n]
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, parameters, write_vectors  # noqa: E402

RANDOM_VECTORS = 5000
CROSSING_VECTORS = 2000


def bit_nco(bit_phase, bit_rate_word, bit_rate_adjust, bit_second_half, phase_w):
    """Section 5.3: (bit_phase_advanced, bit_second_half_advanced, mid, boundary)."""
    bit_sum = bit_phase + bit_rate_word + (bit_rate_adjust >> model.RATE_FRAC)
    boundary = (bit_sum >> phase_w) & 1
    mid = int(not bit_second_half and not (bit_phase >> (phase_w - 1)) & 1 and (bit_sum >> (phase_w - 1)) & 1)
    second_half_advanced = 1 if mid else 0 if boundary else bit_second_half
    return bit_sum % (1 << phase_w), second_half_advanced, mid, boundary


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
                 adjust_min=False, adjust_max=False, word_min=False, word_max=False,
                 mid_sets_flag=False, boundary_clears_flag=False, crossing_with_flag=False,
                 crossing_with_flag_on_half=False, flag_held_below_half=False, flag_held_above_half=False,
                 clear_held_below_half=False)

    def add(tag, phase, word, adjust, second_half):
        advanced, mid, boundary, second_half_advanced = model.bit_nco(phase, word, adjust, phase_w, second_half)
        if (advanced, second_half_advanced, mid, boundary) != bit_nco(phase, word, adjust, second_half, phase_w):
            sys.exit("gen_bit_nco: the model differs from the equations of 5.3 at phase %d, word %d, adjust %d, "
                     "bit_second_half %d" % (phase, word, adjust, second_half))
        bit_sum = phase + word + (adjust >> model.RATE_FRAC)
        crossing = phase < half <= bit_sum < modulus
        goals["mid_on_half"] |= bool(mid and advanced == half)
        goals["below_half"] |= bool(not mid and phase < half and advanced == half - 1)
        goals["carry_to_zero"] |= bool(boundary and advanced == 0)
        goals["below_carry"] |= bool(not boundary and advanced == modulus - 1)
        goals["adjust_min"] |= adjust == adjust_min
        goals["adjust_max"] |= adjust == adjust_max
        goals["word_min"] |= word == word_min
        goals["word_max"] |= word == word_max
        # The flag: set by mid, cleared by the boundary, and a crossing of the half turn with
        # the flag set (a retarded bit) is no mid
        goals["mid_sets_flag"] |= bool(mid and not second_half and second_half_advanced)
        goals["boundary_clears_flag"] |= bool(boundary and second_half and not second_half_advanced)
        goals["crossing_with_flag"] |= bool(crossing and second_half and not mid and second_half_advanced)
        goals["crossing_with_flag_on_half"] |= bool(crossing and second_half and not mid and advanced == half)
        goals["flag_held_below_half"] |= bool(second_half and not crossing and not boundary and advanced < half)
        goals["flag_held_above_half"] |= bool(second_half and not boundary and phase >= half)
        goals["clear_held_below_half"] |= bool(not second_half and not crossing and not second_half_advanced
                                               and advanced < half)
        if mid and boundary:
            sys.exit("gen_bit_nco: two strobes in one sample")
        lines.append("%s %d %d %d %d %d %d %d %d" % (tag, phase, word, adjust, second_half, advanced,
                                                     second_half_advanced, mid, boundary))

    words = [word_min, word_min + 1, (word_min + word_max) // 2, word_max - 1, word_max]
    adjusts = [0, 1, -1, 255, 256, 257, -255, -256, -257, limit, limit - 1, -limit, -limit + 1,
               adjust_max, adjust_min]
    for word in words:
        for adjust in adjusts:
            step = word + (adjust >> model.RATE_FRAC)
            for phase in (0, 1, half - step - 1, half - step, half - step + 1, half - 1, half, half + 1,
                          modulus - step - 1, modulus - step, modulus - step + 1, modulus - 1):
                for second_half in (0, 1):
                    add("crossing", phase % modulus, word, adjust, second_half)

    # Second-half flag at the half-turn crossing with the rates of a retarded bit: the flag set
    # and the phase put back below the half turn by a step at mid, then advancing across it
    # (no mid), landing one below, on and one past the half turn; the boundary that follows
    # clears the flag, and a mid of the next bit sets it again.
    for word in words:
        for adjust in (0, -limit, limit):
            step = word + (adjust >> model.RATE_FRAC)
            for offset in (-1, 0, 1, step - 1):
                add("retarded", half - step + offset, word, adjust, 1)
                add("first_half", half - step + offset, word, adjust, 0)
            for phase in (0, step, half // 2, half - step - 1):
                add("retarded_hold", phase, word, adjust, 1)
            for offset in (0, 1, step - 1):
                add("boundary", modulus - step + offset, word, adjust, 1)

    # Random phases placed within one step before a crossing, with either flag.
    for _ in range(CROSSING_VECTORS):
        word = crossing_rng.randint(word_min, word_max)
        adjust = crossing_rng.randint(-limit, limit)
        step = word + (adjust >> model.RATE_FRAC)
        target = half if crossing_rng.random() < 0.5 else modulus
        phase = (target - crossing_rng.randint(0, step + 1)) % modulus
        add("near", phase, word, adjust, crossing_rng.randint(0, 1))

    for count in range(RANDOM_VECTORS):
        adjust = rng.randint(adjust_min, adjust_max) if count % 3 == 0 else rng.randint(-limit, limit)
        phase, word = rng.randrange(modulus), rng.randint(word_min, word_max)
        add("random", phase, word, adjust, rng.randint(0, 1))

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
