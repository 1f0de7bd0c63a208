# Vectors for tb_costas_loop from the receiver model. Each vector drives the detector and
# the filter: detector product extremes, every proportional, integral and frequency-aid
# shift 0..31, the frequency-aid term on and off, the frequency clamp at +-FREQ_LIMIT with
# all three terms (and sums that only the third term brings back inside), the phase wrap,
# vectors without a strobe, random.
# Usage: gen_costas_loop.py OUT [PHASE_W=n]
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, parameters, write_vectors  # noqa: E402

RANDOM_VECTORS = 6000
NO_STROBE_VECTORS = 1000
FLL_VECTORS = 2000
SHIFT_MAX = (1 << model.LOOP_SHIFT_W) - 1


def main():
    params = parameters(PHASE_W=24)
    phase_w = params["PHASE_W"]
    rng = random.Random(load_seed("costas-loop"))
    clamp_rng = random.Random(load_seed("costas-clamp"))
    fll_rng = random.Random(load_seed("costas-fll"))
    modulus = 1 << phase_w
    limit = model.freq_limit(phase_w)
    norm_max = model.NORM_MAX
    error_max = norm_max * norm_max
    fll_max = 2 * norm_max * norm_max
    pd_shift = model.carrier_pd_shift(phase_w)
    offset = model.CARRIER_KI_OFFSET
    lines = []
    goals = dict(clamp_high=False, clamp_low=False, on_limit_high=False, on_limit_low=False,
                 wrap_up=False, wrap_down=False, no_strobe=False, no_strobe_fll=False, error_max=False,
                 error_min=False, fll_off=False, clamp3_high=False, clamp3_low=False, on_limit3_high=False,
                 on_limit3_low=False, inside3_high=False, inside3_low=False, rescued_high=False,
                 rescued_low=False, pushed_out_high=False, pushed_out_low=False, fll_max=False, fll_min=False)
    for shift in range(SHIFT_MAX + 1):
        goals["kp_%d" % shift] = goals["ki_%d" % shift] = goals["kf_%d" % shift] = False

    def random_fill():
        return dict(norm_i=rng.randint(-norm_max, norm_max), norm_q=rng.randint(-norm_max, norm_max),
                    filter_phase_error=rng.randint(-error_max, error_max),
                    filter_fll_error=rng.randint(-fll_max, fll_max), fll_enable=rng.getrandbits(1), strobe=1,
                    carrier_kp=rng.randint(0, SHIFT_MAX), carrier_ki=rng.randint(0, SHIFT_MAX),
                    carrier_kf=rng.randint(0, SHIFT_MAX), carrier_phase_advanced=rng.randrange(modulus),
                    carrier_freq=rng.randint(-limit, limit))

    def add(tag, **fields):
        vector = random_fill()
        vector.update(fields)
        phase_error = model.costas_detector(vector["norm_i"], vector["norm_q"])
        if not model.fits_signed(phase_error, model.PD_W):
            sys.exit("gen_costas_loop: phase error overflows PD_W for %r" % vector)
        phase_next, freq_next = model.costas_filter(
            vector["filter_phase_error"], vector["filter_fll_error"], vector["fll_enable"], vector["strobe"],
            vector["carrier_kp"], vector["carrier_ki"], vector["carrier_kf"], vector["carrier_phase_advanced"],
            vector["carrier_freq"], phase_w)
        # Goals from section 5.6, computed here for the coverage checks only
        if vector["strobe"]:
            scaled = vector["filter_phase_error"] << pd_shift
            freq_step = scaled >> (vector["carrier_ki"] + offset)
            fll_step = ((vector["filter_fll_error"] << pd_shift) >> (vector["carrier_kf"] + offset)
                        if vector["fll_enable"] else 0)
            two_terms = vector["carrier_freq"] + freq_step
            freq_sum = two_terms + fll_step
            phase_sum = vector["carrier_phase_advanced"] + (scaled >> vector["carrier_kp"])
            three = freq_step != 0 and fll_step != 0 and vector["carrier_freq"] != 0
            goals["clamp_high"] |= freq_sum > limit
            goals["clamp_low"] |= freq_sum < -limit
            goals["on_limit_high"] |= freq_sum == limit
            goals["on_limit_low"] |= freq_sum == -limit
            goals["clamp3_high"] |= three and freq_sum > limit
            goals["clamp3_low"] |= three and freq_sum < -limit
            goals["on_limit3_high"] |= three and freq_sum == limit
            goals["on_limit3_low"] |= three and freq_sum == -limit
            goals["inside3_high"] |= three and freq_sum == limit - 1
            goals["inside3_low"] |= three and freq_sum == -limit + 1
            goals["rescued_high"] |= two_terms > limit and -limit <= freq_sum <= limit
            goals["rescued_low"] |= two_terms < -limit and -limit <= freq_sum <= limit
            goals["pushed_out_high"] |= -limit <= two_terms <= limit and freq_sum > limit
            goals["pushed_out_low"] |= -limit <= two_terms <= limit and freq_sum < -limit
            goals["wrap_up"] |= phase_sum >= modulus
            goals["wrap_down"] |= phase_sum < 0
            goals["kp_%d" % vector["carrier_kp"]] = True
            goals["ki_%d" % vector["carrier_ki"]] = True
            if vector["fll_enable"] and vector["filter_fll_error"] != 0:
                goals["kf_%d" % vector["carrier_kf"]] = True
            goals["fll_off"] |= not vector["fll_enable"] and abs(vector["filter_fll_error"]) > (1 << 16)
            goals["fll_max"] |= vector["fll_enable"] and vector["filter_fll_error"] == fll_max
            goals["fll_min"] |= vector["fll_enable"] and vector["filter_fll_error"] == -fll_max
        else:
            goals["no_strobe"] = True
            goals["no_strobe_fll"] |= vector["fll_enable"] and vector["filter_fll_error"] != 0
        goals["error_max"] |= phase_error == error_max
        goals["error_min"] |= phase_error == -error_max
        lines.append("%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d" % (
            tag, vector["norm_i"], vector["norm_q"], vector["filter_phase_error"], vector["filter_fll_error"],
            vector["fll_enable"], vector["strobe"], vector["carrier_kp"], vector["carrier_ki"],
            vector["carrier_kf"], vector["carrier_phase_advanced"], vector["carrier_freq"], phase_error,
            phase_next, freq_next))

    arms = [-norm_max, -norm_max + 1, -1, 0, 1, norm_max - 1, norm_max]
    for norm_i in arms:
        for norm_q in arms:
            add("detector", norm_i=norm_i, norm_q=norm_q)

    # Every shift, alone: the other two frequency terms off (fll_enable 0 or a zero error).
    errors = [error_max, -error_max, 1, -1, 0, 12345, -12345]
    fll_errors = [fll_max, -fll_max, 1, -1, 0, 123456, -123456]
    for shift in range(SHIFT_MAX + 1):
        for error in errors:
            add("shift", filter_phase_error=error, carrier_kp=shift, fll_enable=0)
            add("shift", filter_phase_error=error, carrier_ki=shift, fll_enable=0)
        for error in fll_errors:
            add("shift_kf", filter_fll_error=error, carrier_kf=shift, fll_enable=1, filter_phase_error=0)
            add("fll_off", filter_fll_error=error, carrier_kf=shift, fll_enable=0)

    # Frequency clamp with the frequency aid off: on, inside and beyond each limit.
    for ki in range(SHIFT_MAX + 1):
        for error in (error_max, -error_max, 1 << 10, -(1 << 10), 1, -1):
            freq_step = (error << pd_shift) >> (ki + offset)
            for bound in (limit, -limit):
                for delta in (-1, 0, 1):
                    freq = bound - freq_step + delta
                    if -limit <= freq <= limit:
                        add("clamp", filter_phase_error=error, carrier_ki=ki, carrier_freq=freq, fll_enable=0)
            add("clamp", filter_phase_error=error, carrier_ki=ki, carrier_freq=limit if error > 0 else -limit,
                fll_enable=0)

    # Clamp with all three terms: the sum lands on, one inside and one beyond each limit;
    # and sums that the frequency aid brings back inside or pushes outside.
    for _ in range(FLL_VECTORS):
        ki, kf = fll_rng.randint(0, 16), fll_rng.randint(0, 16)
        error = fll_rng.choice([1, -1]) * fll_rng.randint(1, error_max)
        fll_error = fll_rng.choice([1, -1]) * fll_rng.randint(1, fll_max)
        freq_step = (error << pd_shift) >> (ki + offset)
        fll_step = (fll_error << pd_shift) >> (kf + offset)
        bound = fll_rng.choice([limit, -limit])
        freq = bound - freq_step - fll_step + fll_rng.choice([-1, 0, 0, 1])
        if not -limit <= freq <= limit or freq == 0:
            freq = fll_rng.randint(-limit, limit)
        add("clamp3", filter_phase_error=error, filter_fll_error=fll_error, fll_enable=1, carrier_ki=ki,
            carrier_kf=kf, carrier_freq=freq)

    # Phase wrap: steps that carry past 2^PHASE_W or borrow below 0.
    for _ in range(1000):
        kp = clamp_rng.randint(0, 12)
        error = clamp_rng.randint(-error_max, error_max)
        step = (error << pd_shift) >> kp
        near = clamp_rng.randint(0, abs(step) + 1)
        phase = (modulus - 1 - near) if step > 0 else near
        add("wrap", filter_phase_error=error, carrier_kp=kp, carrier_phase_advanced=phase % modulus)

    for index in range(NO_STROBE_VECTORS):
        fields = dict(strobe=0)
        if index < 8:
            fields.update(filter_phase_error=errors[index % 2], filter_fll_error=fll_errors[index % 2],
                          fll_enable=1, carrier_kp=0, carrier_ki=0, carrier_kf=0,
                          carrier_freq=(limit, -limit, limit - 1, -limit + 1)[index % 4],
                          carrier_phase_advanced=(0, modulus - 1)[index % 2])
        add("no_strobe", **fields)

    for _ in range(RANDOM_VECTORS):
        add("random")

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
