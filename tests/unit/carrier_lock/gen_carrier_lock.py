# Vectors for tb_carrier_lock from the receiver model: the average of |norm_i| - |norm_q|
# and its two-threshold decision. Averages one below, on and one above CL_ON (unlocked)
# and CL_OFF (locked), the hysteresis band between them from both states, the average and
# metric extremes, then random arms and averages.
# Usage: gen_carrier_lock.py OUT
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, write_vectors  # noqa: E402

RANDOM_VECTORS = 6000
PLACED_PER_TARGET = 6


def average_of(start, metric):
    """lock_average_next of section 5.7, for the goals and the placement only."""
    return start + (((metric << model.CL_AVG_FRAC) - start) >> model.CL_AVG_SHIFT)


def main():
    rng = random.Random(load_seed("carrier-lock"))
    norm_max = model.NORM_MAX
    frac = model.CL_AVG_FRAC
    average_limit = norm_max << frac
    on, off = model.CL_ON << frac, model.CL_OFF << frac
    lines = []
    goals = {}
    for state in (0, 1):
        for name in ("below", "equal", "above"):
            goals["%s_%s" % (name, state)] = False
        goals["hysteresis_%d" % state] = False
    goals.update(average_low=False, average_high=False, metric_low=False, metric_high=False,
                 lock_rises=False, lock_falls=False)

    def arms_for(metric):
        """Random arms with |norm_i| - |norm_q| = metric."""
        magnitude_q = rng.randint(max(0, -metric), min(norm_max, norm_max - metric))
        magnitude_i = magnitude_q + metric
        return (magnitude_i * rng.choice([-1, 1]), magnitude_q * rng.choice([-1, 1]))

    def add(tag, norm_i, norm_q, lock_average, carrier_lock):
        average_next, lock_next = model.carrier_lock_detector(norm_i, norm_q, lock_average, carrier_lock)
        if not -average_limit <= average_next <= average_limit:
            sys.exit("gen_carrier_lock: average out of range for %r" % ((norm_i, norm_q, lock_average),))
        metric = abs(norm_i) - abs(norm_q)
        average = average_of(lock_average, metric)
        threshold = off if carrier_lock else on
        goals["below_%d" % carrier_lock] |= average == threshold - 1
        goals["equal_%d" % carrier_lock] |= average == threshold
        goals["above_%d" % carrier_lock] |= average == threshold + 1
        goals["hysteresis_%d" % carrier_lock] |= off <= average < on
        goals["average_low"] |= lock_average == -average_limit
        goals["average_high"] |= lock_average == average_limit
        goals["metric_low"] |= metric == -norm_max
        goals["metric_high"] |= metric == norm_max
        goals["lock_rises"] |= not carrier_lock and average >= on
        goals["lock_falls"] |= carrier_lock and average < off
        lines.append("%s %d %d %d %d %d %d" % (tag, norm_i, norm_q, lock_average, carrier_lock, average_next,
                                               lock_next))

    def start_for(target, metric):
        low, high = -average_limit, average_limit
        if not average_of(low, metric) <= target <= average_of(high, metric):
            return None
        while low < high:
            middle = (low + high) // 2
            if average_of(middle, metric) < target:
                low = middle + 1
            else:
                high = middle
        return low if average_of(low, metric) == target else None

    # Both thresholds, from both states, one below, on and one above; and inside the band.
    targets = [on - 1, on, on + 1, off - 1, off, off + 1, (on + off) // 2, off + 1, on - 2]
    for carrier_lock in (0, 1):
        for target in targets:
            placed = 0
            for _ in range(400):
                metric = rng.randint(-norm_max, norm_max)
                start = start_for(target, metric)
                if start is None:
                    continue
                add("threshold", *arms_for(metric), start, carrier_lock)
                placed += 1
                if placed == PLACED_PER_TARGET:
                    break
    # Extremes of the average and of the metric, in both states.
    for carrier_lock in (0, 1):
        for start in (-average_limit, -average_limit + 1, -1, 0, 1, average_limit - 1, average_limit):
            for metric in (-norm_max, -1, 0, 1, norm_max):
                add("extremes", *arms_for(metric), start, carrier_lock)
        for norm_i in (-norm_max, 0, norm_max):
            for norm_q in (-norm_max, 0, norm_max):
                add("extremes", norm_i, norm_q, rng.randint(-average_limit, average_limit), carrier_lock)

    for _ in range(RANDOM_VECTORS):
        add("random", rng.randint(-norm_max, norm_max), rng.randint(-norm_max, norm_max),
            rng.randint(-average_limit, average_limit), rng.getrandbits(1))

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
