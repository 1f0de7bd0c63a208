# Vectors for tb_integrator from the receiver model: independent vectors (extremes, then
# random sums and strobes) and chained streams, where the testbench feeds the unit's
# next values back as its context: 5000 full-scale products of each sign per half bit,
# then a random stream with random half-bit windows.
# Usage: gen_integrator.py OUT [SMP_W=n]
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, parameters, write_vectors  # noqa: E402

RANDOM_VECTORS = 6000
FULL_SCALE_SAMPLES = 5000
RANDOM_CHAIN_SAMPLES = 20000
LONGEST_WINDOW = 2951
OUTPUTS = ("acc_i_next", "acc_q_next", "first_half_i_next", "dump_i", "dump_q", "bit_sum")


def main():
    params = parameters(SMP_W=12)
    smp_w = params["SMP_W"]
    acc_w = model.acc_w(smp_w)
    rng = random.Random(load_seed("integrator"))
    chain_rng = random.Random(load_seed("integrator-chain"))
    low, high = -(1 << (smp_w - 1)), (1 << (smp_w - 1)) - 1
    # Context sums that cannot overflow when one more product is added.
    acc_low, acc_high = -(1 << (acc_w - 1)) - low, (1 << (acc_w - 1)) - 1 - high
    lines = []
    goals = dict(full_scale_positive=False, full_scale_negative=False)

    def step(mix_i, mix_q, acc_i, acc_q, first_half_i, mid, boundary):
        result = model.integrator(mix_i, mix_q, acc_i, acc_q, first_half_i, mid, boundary)
        for name in OUTPUTS:
            width = acc_w + 1 if name == "bit_sum" else acc_w
            if not model.fits_signed(result[name], width):
                sys.exit("gen_integrator: %s = %d overflows %d bits" % (name, result[name], width))
        goals["full_scale_positive"] |= result["bit_sum"] == 2 * FULL_SCALE_SAMPLES * high
        goals["full_scale_negative"] |= result["bit_sum"] == 2 * FULL_SCALE_SAMPLES * low
        return result

    def add(tag, mix_i, mix_q, acc_i, acc_q, first_half_i, mid, boundary):
        result = step(mix_i, mix_q, acc_i, acc_q, first_half_i, mid, boundary)
        lines.append("%s %d %d %d %d %d %d %d %s" % (tag, mix_i, mix_q, acc_i, acc_q, first_half_i, mid, boundary,
                                                    " ".join(str(result[name]) for name in OUTPUTS)))

    strobes = ((0, 0), (1, 0), (0, 1))
    for mix in (low, low + 1, -1, 0, 1, high):
        for acc in (acc_low, acc_low + 1, -1, 0, 1, acc_high - 1, acc_high):
            for first_half in (acc_low, -1, 0, acc_high):
                for mid, boundary in strobes:
                    add("extreme", mix, -mix if mix != low else high, acc, -acc, first_half, mid, boundary)

    for _ in range(RANDOM_VECTORS):
        mid, boundary = strobes[rng.randrange(3)]
        add("random", rng.randint(low, high), rng.randint(low, high), rng.randint(acc_low, acc_high),
            rng.randint(acc_low, acc_high), rng.randint(acc_low, acc_high), mid, boundary)

    def chain(samples):
        """samples: (mix_i, mix_q, mid, boundary); the state starts from the initial context."""
        state = dict(acc_i=0, acc_q=0, first_half_i=0)
        lines.append("R 0 0 0")
        for mix_i, mix_q, mid, boundary in samples:
            result = step(mix_i, mix_q, state["acc_i"], state["acc_q"], state["first_half_i"], mid, boundary)
            lines.append("C %d %d %d %d %s" % (mix_i, mix_q, mid, boundary,
                                               " ".join(str(result[name]) for name in OUTPUTS)))
            state = dict(acc_i=result["acc_i_next"], acc_q=result["acc_q_next"],
                         first_half_i=result["first_half_i_next"])

    def full_scale(mix_i, mix_q):
        stream = []
        for strobe in ("mid", "boundary"):
            stream += [(mix_i, mix_q, 0, 0)] * (FULL_SCALE_SAMPLES - 1)
            stream.append((mix_i, mix_q, int(strobe == "mid"), int(strobe == "boundary")))
        return stream

    chain(full_scale(high, low))
    chain(full_scale(low, high))

    stream, next_strobe = [], "mid"
    while len(stream) < RANDOM_CHAIN_SAMPLES:
        window = chain_rng.randint(1, LONGEST_WINDOW)
        for index in range(window):
            last = index == window - 1
            stream.append((chain_rng.randint(low, high), chain_rng.randint(low, high),
                           int(last and next_strobe == "mid"), int(last and next_strobe == "boundary")))
        next_strobe = "boundary" if next_strobe == "mid" else "mid"
    chain(stream)

    write_vectors(lines, goals)


if __name__ == "__main__":
    main()
