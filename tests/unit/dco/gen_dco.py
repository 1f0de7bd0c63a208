# Vectors for tb_dco: the quarter-wave table and every table phase from floating point,
# phase advances (directed and random) from the receiver model.
# Usage: gen_dco.py OUT [DCO_TABLE_W=n] [PHASE_W=n] [CARRIER_INC=n]
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model, parameters, write_vectors  # noqa: E402


def round_away(value):
    """Round half away from zero; refuses values too close to a tie for floating point."""
    if abs(abs(value) % 1.0 - 0.5) < 1e-6:
        sys.exit("gen_dco: %r is too close to a rounding tie for floating point" % value)
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


def main():
    params = parameters(DCO_TABLE_W=10, PHASE_W=24, CARRIER_INC=3355443)
    table_w, phase_w, carrier_inc = params["DCO_TABLE_W"], params["PHASE_W"], params["CARRIER_INC"]
    rng = random.Random(load_seed("dco-advance"))
    quarter, full = 1 << (table_w - 2), 1 << table_w
    lines = []

    # Table entries, from the specification's formula in floating point (independent of the model).
    table = [round_away(2047 * math.sin((i + 0.5) * math.pi / (2 * quarter))) for i in range(quarter)]
    if list(model.dco_table(table_w)) != table:
        sys.exit("gen_dco: the receiver model's table differs from the floating-point table")
    lines += ["E %d %d" % (index, value) for index, value in enumerate(table)]

    # Every table phase: sin and cos of 2 pi (a + 0.5) / 2^DCO_TABLE_W, rounded.
    for address in range(full):
        angle = 2 * math.pi * (address + 0.5) / full
        lines.append("T %d %d %d" % (address, round_away(2047 * math.sin(angle)),
                                     round_away(2047 * math.cos(angle))))

    # Phase advance: wrap points and the frequency clamp limits, then random.
    modulus, limit = 1 << phase_w, model.freq_limit(phase_w)
    freq_min, freq_max = -(1 << (model.freq_w(phase_w) - 1)), (1 << (model.freq_w(phase_w) - 1)) - 1
    freqs = [0, 1, -1, 255, 256, 257, -255, -256, -257, limit, limit - 1, -limit, -limit + 1,
             freq_max, freq_min]
    for freq in freqs:
        step = carrier_inc + (freq >> model.FREQ_FRAC)
        for phase in (0, 1, modulus - 1, modulus - step, modulus - step - 1, modulus - step + 1,
                      (modulus >> 1) - step, rng.randrange(modulus)):
            phase %= modulus
            lines.append("A %d %d %d" % (phase, freq, model.dco_advance(phase, freq, phase_w, carrier_inc)))
    for count in range(6000):
        phase = rng.randrange(modulus)
        freq = rng.randint(-limit, limit) if count % 3 else rng.randint(freq_min, freq_max)
        lines.append("A %d %d %d" % (phase, freq, model.dco_advance(phase, freq, phase_w, carrier_inc)))

    write_vectors(lines)


if __name__ == "__main__":
    main()
