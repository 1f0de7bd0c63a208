# Vectors for tb_bit_sync. Each vector drives the detector, the filter and the decision:
# error signs and extremes, every shift 0..31, the bit phase clamp to [0, 2^PHASE_W - 1]
# (a retarding step at mid may put the phase back below the half turn), the rate clamp at
# +-RATE_LIMIT, the prev_abs_i update on boundary, no strobe, decisions around a bit sum
# of zero, random. Expected values from the receiver model; the bit phase at mid also from
# the clamp of section 5.8 in this file (phase_at_mid), and the two must agree.
# Usage: gen_bit_sync.py OUT [PHASE_W=n] [SMP_W=n]
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, parameters, write_vectors  # noqa: E402

RANDOM_VECTORS = 6000
SHIFT_MAX = (1 << model.LOOP_SHIFT_W) - 1
STROBES = ((0, 0), (1, 0), (0, 1))


def phase_at_mid(timing_error, bit_kp, bit_phase_advanced, phase_w):
    """Section 5.8 at mid: (bit_phase_advanced + bit_step) and its clamp to [0, 2^PHASE_W - 1]."""
    phase_sum = bit_phase_advanced + ((timing_error << model.ted_shift(phase_w)) >> bit_kp)
    return phase_sum, min(max(phase_sum, 0), (1 << phase_w) - 1)


def main():
    params = parameters(PHASE_W=24, SMP_W=12)
    phase_w, smp_w = params["PHASE_W"], params["SMP_W"]
    acc_w = model.acc_w(smp_w)
    rng = random.Random(load_seed("bit-sync"))
    clamp_rng = random.Random(load_seed("bit-sync-clamp"))
    modulus, half = 1 << phase_w, 1 << (phase_w - 1)
    limit = model.rate_limit(phase_w)
    ted_shift = model.ted_shift(phase_w)
    norm_max = model.NORM_MAX
    sum_low, sum_high = -(1 << acc_w), (1 << acc_w) - 1
    # Largest bit NCO increment: the phase at mid is at most half + increment - 1 (5.3)
    increment_max = model.bit_rate_max(phase_w) + (limit >> model.RATE_FRAC)
    lines = []
    goals = dict(phase_clamp_low=False, phase_clamp_high=False, phase_on_low=False, phase_on_high=False,
                 phase_below_half=False, phase_on_half=False, phase_above_half=False,
                 retard_below_half=False, largest_advance_clamped=False, largest_retard=False,
                 rate_clamp_high=False, rate_clamp_low=False, rate_on_high=False, rate_on_low=False,
                 boundary_update=False, no_strobe=False, decision_zero=False, decision_minus_one=False,
                 error_positive=False, error_negative=False)
    for shift in range(SHIFT_MAX + 1):
        goals["kp_%d" % shift] = goals["ki_%d" % shift] = False

    def random_fill():
        mid, boundary = STROBES[rng.randrange(3)]
        filter_abs_i = rng.randint(0, norm_max)
        filter_prev_abs_i = rng.randint(0, norm_max)
        return dict(norm_i=rng.randint(-norm_max, norm_max), prev_abs_i=rng.randint(0, norm_max),
                    filter_timing_error=filter_abs_i - filter_prev_abs_i, filter_abs_i=filter_abs_i,
                    filter_prev_abs_i=filter_prev_abs_i, mid_strobe=mid, boundary_strobe=boundary,
                    bit_kp=rng.randint(0, SHIFT_MAX), bit_ki=rng.randint(0, SHIFT_MAX),
                    bit_phase_advanced=rng.randrange(half, modulus) if mid else rng.randrange(modulus),
                    bit_rate_adjust=rng.randint(-limit, limit), bit_sum=rng.randint(sum_low, sum_high))

    def add(tag, **fields):
        vector = random_fill()
        vector.update(fields)
        abs_i, timing_error = model.bit_sync_detector(vector["norm_i"], vector["prev_abs_i"])
        phase_next, rate_next, prev_next = model.bit_sync_filter(
            vector["filter_timing_error"], vector["filter_abs_i"], vector["filter_prev_abs_i"], vector["mid_strobe"],
            vector["boundary_strobe"], vector["bit_kp"], vector["bit_ki"], vector["bit_phase_advanced"],
            vector["bit_rate_adjust"], phase_w)
        decision = model.bit_decision(vector["bit_sum"])
        if vector["mid_strobe"]:
            error, advanced = vector["filter_timing_error"], vector["bit_phase_advanced"]
            scaled = error << ted_shift
            phase_sum, phase_clamped = phase_at_mid(error, vector["bit_kp"], advanced, phase_w)
            if phase_clamped != phase_next:
                sys.exit("gen_bit_sync: the model's bit phase at mid %d differs from the clamp of 5.8, %d "
                         "(timing error %d, bit_kp %d, bit_phase_advanced %d)"
                         % (phase_next, phase_clamped, error, vector["bit_kp"], advanced))
            rate_sum = vector["bit_rate_adjust"] + (scaled >> vector["bit_ki"])
            goals["phase_clamp_low"] |= phase_sum < 0
            goals["phase_clamp_high"] |= phase_sum > modulus - 1
            goals["phase_on_low"] |= phase_sum == 0
            goals["phase_on_high"] |= phase_sum == modulus - 1
            goals["phase_below_half"] |= advanced >= half and phase_sum == half - 1
            goals["phase_on_half"] |= advanced >= half and phase_sum == half
            goals["phase_above_half"] |= advanced >= half and phase_sum == half + 1
            goals["retard_below_half"] |= half <= advanced < half + increment_max and 0 <= phase_sum < half
            goals["largest_advance_clamped"] |= (error == norm_max and vector["bit_kp"] == 0
                                                 and phase_sum > modulus - 1)
            goals["largest_retard"] |= (error == -norm_max and vector["bit_kp"] == 0 and advanced == half
                                        and phase_sum == (1 << ted_shift))
            goals["rate_clamp_high"] |= rate_sum > limit
            goals["rate_clamp_low"] |= rate_sum < -limit
            goals["rate_on_high"] |= rate_sum == limit
            goals["rate_on_low"] |= rate_sum == -limit
            goals["kp_%d" % vector["bit_kp"]] = True
            goals["ki_%d" % vector["bit_ki"]] = True
        elif vector["boundary_strobe"]:
            goals["boundary_update"] |= vector["filter_abs_i"] != vector["filter_prev_abs_i"]
        else:
            goals["no_strobe"] = True
        goals["decision_zero"] |= vector["bit_sum"] == 0
        goals["decision_minus_one"] |= vector["bit_sum"] == -1
        goals["error_positive"] |= timing_error > 0
        goals["error_negative"] |= timing_error < 0
        lines.append("%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d" % (
            tag, vector["norm_i"], vector["prev_abs_i"], vector["filter_timing_error"], vector["filter_abs_i"],
            vector["filter_prev_abs_i"], vector["mid_strobe"], vector["boundary_strobe"], vector["bit_kp"],
            vector["bit_ki"], vector["bit_phase_advanced"], vector["bit_rate_adjust"], vector["bit_sum"],
            abs_i, timing_error, phase_next, rate_next, prev_next, decision))

    magnitudes = [0, 1, norm_max - 1, norm_max]
    for norm_i in (-norm_max, -norm_max + 1, -1, 0, 1, norm_max - 1, norm_max):
        for prev_abs_i in magnitudes:
            add("detector", norm_i=norm_i, prev_abs_i=prev_abs_i)

    errors = [norm_max, -norm_max, 1, -1, 0, 100, -100]
    for shift in range(SHIFT_MAX + 1):
        for error in errors:
            for name in ("bit_kp", "bit_ki"):
                add("shift", filter_timing_error=error, mid_strobe=1, boundary_strobe=0, **{name: shift})

    # Bit phase clamp: the step lands on, just inside and just beyond each end of the phase
    # register's range, and one below, on and one above the half turn. At mid the pipeline's
    # phase is at least the half turn, where no step reaches 0 (the largest retard leaves
    # 2^(PHASE_W-12)); the floor is reached from phases below it, which the unit's equation
    # covers as well.
    for kp in range(SHIFT_MAX + 1):
        for error in (norm_max, -norm_max, 1, -1, 7, -7):
            step = (error << ted_shift) >> kp
            for bound in (0, half, modulus - 1):
                for offset in (-1, 0, 1):
                    phase = bound - step + offset
                    if 0 <= phase < modulus:
                        add("phase_clamp", filter_timing_error=error, bit_kp=kp, bit_phase_advanced=phase,
                            mid_strobe=1, boundary_strobe=0)
            for phase in (0, half, half + increment_max - 1, modulus - 1):
                add("phase_clamp", filter_timing_error=error, bit_kp=kp, mid_strobe=1, boundary_strobe=0,
                    bit_phase_advanced=phase)
    for _ in range(500):
        add("phase_clamp", filter_timing_error=clamp_rng.randint(-norm_max, norm_max), bit_kp=clamp_rng.randint(0, 14),
            bit_phase_advanced=clamp_rng.choice((half + clamp_rng.randint(0, 1 << 16),
                                                  modulus - 1 - clamp_rng.randint(0, 1 << 16))),
            mid_strobe=1, boundary_strobe=0)
    # Retarding steps at mid from the phases a mid leaves (the half turn plus less than one
    # increment), most of them put back below the half turn; and phases below the half turn
    # near 0, where the floor acts.
    for _ in range(500):
        add("retard", filter_timing_error=-clamp_rng.randint(1, norm_max), bit_kp=clamp_rng.randint(0, 14),
            bit_phase_advanced=half + clamp_rng.randrange(increment_max), mid_strobe=1, boundary_strobe=0)
    for _ in range(200):
        add("retard", filter_timing_error=-clamp_rng.randint(1, norm_max), bit_kp=clamp_rng.randint(0, 14),
            bit_phase_advanced=clamp_rng.randrange(1 << (phase_w - 4)), mid_strobe=1, boundary_strobe=0)

    # Rate clamp at +-RATE_LIMIT.
    for ki in range(SHIFT_MAX + 1):
        for error in (norm_max, -norm_max, 1, -1):
            rate_step = (error << ted_shift) >> ki
            for bound in (limit, -limit):
                for offset in (-1, 0, 1):
                    rate = bound - rate_step + offset
                    if -limit <= rate <= limit:
                        add("rate_clamp", filter_timing_error=error, bit_ki=ki, bit_rate_adjust=rate,
                            mid_strobe=1, boundary_strobe=0)
            add("rate_clamp", filter_timing_error=error, bit_ki=ki, mid_strobe=1, boundary_strobe=0,
                bit_rate_adjust=limit if error > 0 else -limit)
    for _ in range(500):
        add("rate_clamp", filter_timing_error=clamp_rng.randint(-norm_max, norm_max), bit_ki=clamp_rng.randint(0, 14),
            bit_rate_adjust=clamp_rng.choice((limit - clamp_rng.randint(0, 1 << 14),
                                               -limit + clamp_rng.randint(0, 1 << 14))),
            mid_strobe=1, boundary_strobe=0)

    # Boundary: prev_abs_i takes filter_abs_i, phase and rate pass; no strobe: everything passes.
    for mid, boundary in ((0, 1), (0, 0)):
        for magnitude in magnitudes:
            for phase in (0, half - 1, half, modulus - 1):
                add("boundary" if boundary else "no_strobe", mid_strobe=mid, boundary_strobe=boundary,
                    filter_abs_i=magnitude, filter_prev_abs_i=norm_max - magnitude, bit_phase_advanced=phase,
                    bit_rate_adjust=(limit, -limit, 0, 1)[magnitude % 4])
        for _ in range(300):
            add("boundary" if boundary else "no_strobe", mid_strobe=mid, boundary_strobe=boundary)

    for bit_sum in (0, -1, 1, -2, 2, sum_low, sum_low + 1, sum_high - 1, sum_high):
        add("decision", bit_sum=bit_sum)

    for _ in range(RANDOM_VECTORS):
        add("random")

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
