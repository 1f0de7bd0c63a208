# Vectors for tb_timing_lock, from the equations of the specification's Timing lock
# detector and gear, written out in this file (no model function): every sign pair of the
# two half-bit gates, every average 0..TL_FULL with and without a split from both lock
# states, every bit_kp in both gears, random vectors, and chained sequences of bits with a
# set split probability whose lock flag must settle as that section says.
# Usage: gen_timing_lock.py OUT
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, write_vectors  # noqa: E402

# Widths and constants as the specification gives them (sections 5.9 and 10)
NORM_W = 12
LOOP_SHIFT_W = 5
TL_AVG_W = 10
TL_FULL = (1 << TL_AVG_W) - 1
TL_AVG_SHIFT = 5
TL_ON = 128
TL_OFF = 256
TL_INIT = 512
NORM_LOW = -(1 << (NORM_W - 1))
NORM_HIGH = (1 << (NORM_W - 1)) - 1
NORM_MAX = NORM_HIGH  # normalization saturates at +-2047; -2048 is outside what P5 gives
SHIFT_MAX = (1 << LOOP_SHIFT_W) - 1

RANDOM_VECTORS = 6000
NO_SETTLE = -1
# Chained sequences: (start average, start lock or None to go on from the previous phase,
# split probability, bits, expected settled timing_lock, bits at the end where it must hold)
SEQUENCES = (
    ("half_from_init", TL_INIT, 0, 0.5, 3000, 0, 1000),
    ("low_from_init", TL_INIT, 0, 0.045, 3000, 1, 1000),
    ("half_after_lock", None, None, 0.5, 2000, 0, 1000),
    ("low_after_unlock", None, None, 0.045, 2000, 1, 1000),
    ("none_from_full", TL_FULL, 0, 0.0, 400, 1, 100),
    ("all_from_zero", 0, 1, 1.0, 400, 0, 100),
)


def sign_bit(value):
    return 1 if value < 0 else 0


def detector(norm_i, prev_norm_i, timing_average, timing_lock):
    """The boundary update of section 5.9; Python's >> floors as >>> does."""
    split = sign_bit(norm_i) ^ sign_bit(prev_norm_i)
    split_level = TL_FULL if split else 0
    average_next = timing_average + ((split_level - timing_average) >> TL_AVG_SHIFT)
    lock_next = int(average_next < (TL_OFF if timing_lock else TL_ON))
    return average_next, lock_next


def gear(gear_bit_kp, gear_timing_lock):
    """bit_kp_gear of section 5.9."""
    return gear_bit_kp if gear_timing_lock else max(gear_bit_kp - 1, 0)


def main():
    rng = random.Random(load_seed("timing-lock"))
    sequence_rng = random.Random(load_seed("timing-lock-sequence"))
    lines = []
    goals = {}
    sign_classes = ("negative", "zero", "positive")
    for class_i in sign_classes:
        for class_prev in sign_classes:
            goals["signs_%s_%s" % (class_i, class_prev)] = False
    for lock in (0, 1):
        for name in ("on", "off"):
            for offset in ("below", "equal", "above"):
                goals["%s_%s_%d" % (offset, name, lock)] = False
        goals["hysteresis_%d" % lock] = False
    for level in ("zero", "full"):
        for split in (0, 1):
            goals["average_%s_split_%d" % (level, split)] = False
    for split in (0, 1):
        goals["init_split_%d" % split] = False
    for bit_kp in (0, 1, SHIFT_MAX):
        for lock in (0, 1):
            goals["gear_kp_%d_lock_%d" % (bit_kp, lock)] = False
    goals.update(lock_rises=False, lock_falls=False, norm_i_low=False, norm_i_high=False,
                 prev_norm_i_low=False, prev_norm_i_high=False, average_reaches_zero=False)
    for sequence in SEQUENCES:
        goals["settles_%s" % sequence[0]] = False

    def sign_class(value):
        return sign_classes[0] if value < 0 else sign_classes[1] if value == 0 else sign_classes[2]

    def add(tag, chain, norm_i, prev_norm_i, timing_average, timing_lock, gear_bit_kp, gear_timing_lock,
            settle=NO_SETTLE):
        average_next, lock_next = detector(norm_i, prev_norm_i, timing_average, timing_lock)
        if not 0 <= average_next <= TL_FULL:
            sys.exit("gen_timing_lock: average %d out of 0 .. TL_FULL for %r"
                     % (average_next, (norm_i, prev_norm_i, timing_average)))
        kp_gear = gear(gear_bit_kp, gear_timing_lock)
        split = sign_bit(norm_i) ^ sign_bit(prev_norm_i)
        threshold = {0: TL_ON, 1: TL_OFF}[timing_lock]
        name = "on" if timing_lock == 0 else "off"
        goals["signs_%s_%s" % (sign_class(norm_i), sign_class(prev_norm_i))] = True
        goals["below_%s_%d" % (name, timing_lock)] |= average_next == threshold - 1
        goals["equal_%s_%d" % (name, timing_lock)] |= average_next == threshold
        goals["above_%s_%d" % (name, timing_lock)] |= average_next == threshold + 1
        # the other threshold seen from this state: inside the band the state holds
        other = TL_OFF if timing_lock == 0 else TL_ON
        other_name = "off" if timing_lock == 0 else "on"
        goals["below_%s_%d" % (other_name, timing_lock)] |= average_next == other - 1
        goals["equal_%s_%d" % (other_name, timing_lock)] |= average_next == other
        goals["above_%s_%d" % (other_name, timing_lock)] |= average_next == other + 1
        goals["hysteresis_%d" % timing_lock] |= TL_ON <= average_next < TL_OFF
        goals["lock_rises"] |= timing_lock == 0 and lock_next == 1
        goals["lock_falls"] |= timing_lock == 1 and lock_next == 0
        if timing_average in (0, TL_FULL):
            goals["average_%s_split_%d" % ("zero" if timing_average == 0 else "full", split)] = True
        if timing_average == TL_INIT and timing_lock == 0:
            goals["init_split_%d" % split] = True
        if gear_bit_kp in (0, 1, SHIFT_MAX):
            goals["gear_kp_%d_lock_%d" % (gear_bit_kp, gear_timing_lock)] = True
        goals["norm_i_low"] |= norm_i == NORM_LOW
        goals["norm_i_high"] |= norm_i == NORM_HIGH
        goals["prev_norm_i_low"] |= prev_norm_i == NORM_LOW
        goals["prev_norm_i_high"] |= prev_norm_i == NORM_HIGH
        lines.append("%s %d %d %d %d %d %d %d %d %d %d %d" % (
            tag, chain, norm_i, prev_norm_i, timing_average, timing_lock, gear_bit_kp, gear_timing_lock, settle,
            average_next, lock_next, kp_gear))
        return average_next, lock_next

    def pair_for(split, source=rng, low=NORM_LOW, high=NORM_HIGH):
        """Random gates whose sign bits differ exactly when split is 1 (zero is non-negative)."""
        prev_norm_i = source.randint(low, high)
        if (prev_norm_i < 0) != bool(split):
            norm_i = source.randint(low, -1)
        else:
            norm_i = source.randint(0, high)
        if sign_bit(norm_i) ^ sign_bit(prev_norm_i) != split:
            sys.exit("gen_timing_lock: gates %d, %d do not give split %d" % (norm_i, prev_norm_i, split))
        return norm_i, prev_norm_i

    # Every sign pair (negative, zero, positive and both ends of the port width, -2048 being
    # outside what the AGC gives) at the average's ends, thresholds and initial value.
    gate_values = (NORM_LOW, -NORM_MAX, -1000, -1, 0, 1, 1000, NORM_HIGH)
    for norm_i in gate_values:
        for prev_norm_i in gate_values:
            for timing_average in (0, 1, TL_ON, TL_OFF, TL_INIT, TL_FULL - 1, TL_FULL):
                for timing_lock in (0, 1):
                    add("signs", 0, norm_i, prev_norm_i, timing_average, timing_lock, rng.randint(0, SHIFT_MAX),
                        rng.getrandbits(1))
    # Every average with and without a split from both lock states: each threshold is met
    # one below, on and one above where a start average leads there, and the band between
    # them from both states; the gear inputs walk through every bit_kp in both gears.
    index = 0
    for timing_average in range(TL_FULL + 1):
        for split in (0, 1):
            for timing_lock in (0, 1):
                add("sweep", 0, *pair_for(split), timing_average, timing_lock, index % (SHIFT_MAX + 1),
                    (index // (SHIFT_MAX + 1)) % 2)
                index += 1
    # The restart value, unlocked
    for split in (0, 1):
        for _ in range(4):
            add("init", 0, *pair_for(split), TL_INIT, 0, rng.randint(0, SHIFT_MAX), 0)
    # The gear alone: every bit_kp with timing_lock 0 and 1, at the detector's extremes
    for gear_timing_lock in (0, 1):
        for gear_bit_kp in range(SHIFT_MAX + 1):
            for timing_average, norm_i, prev_norm_i in ((0, NORM_LOW, NORM_HIGH), (TL_FULL, NORM_HIGH, NORM_HIGH)):
                add("gear", 0, norm_i, prev_norm_i, timing_average, gear_timing_lock, gear_bit_kp,
                    gear_timing_lock)
    # Random over the whole width of every port
    for _ in range(RANDOM_VECTORS):
        add("random", 0, rng.randint(NORM_LOW, NORM_HIGH), rng.randint(NORM_LOW, NORM_HIGH),
            rng.randint(0, TL_FULL), rng.getrandbits(1), rng.randint(0, SHIFT_MAX), rng.getrandbits(1))

    # Chained sequences: the testbench carries timing_average and timing_lock from one bit to
    # the next, as the context does, and feeds the current timing_lock to the gear.
    average, lock = TL_INIT, 0
    for name, start_average, start_lock, probability, bits, settled, window in SEQUENCES:
        if start_average is not None:
            average, lock = start_average, start_lock
        held = True
        for bit in range(bits):
            split = int(sequence_rng.random() < probability)
            norm_i, prev_norm_i = pair_for(split, sequence_rng, -NORM_MAX, NORM_MAX)
            in_window = bit >= bits - window
            chain = 0 if bit == 0 and start_average is not None else 1
            average, lock_next = add("sequence", chain, norm_i, prev_norm_i, average, lock,
                                     sequence_rng.randint(0, SHIFT_MAX), lock, settled if in_window else NO_SETTLE)
            lock = lock_next
            if in_window:
                held &= lock == settled
        goals["settles_%s" % name] = held
        if name == "none_from_full":
            goals["average_reaches_zero"] = average == 0

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
