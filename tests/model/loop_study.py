# Loop settings study and model loop checks on NumPy BPSK links with the receiver model: the
# loop settings table (specification, Loop settings and stability) and the false-alignment rule
# of frame sync. MODE: study, acquisition_1k, acquisition (at --rate), agc_steps, ber, level_sweep,
# false_lock, copy_true_lock, lock_1k, lock_64k; --row and --set run an alternative table row or
# model constant, never the specification's figures. Prints FIGURE lines, then PASS or FAIL;
# exits non-zero on FAIL.
import argparse
import json
import math
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import usher_model as model  # noqa: E402
import usher_stim  # noqa: E402
import usher_tx  # noqa: E402

SAMPLE_RATE = 5.0e6
CARRIER_HZ = 1.0e6
PHASE_W = 24
SIGMA_LSB = 500.0
EBN0_DB = 12.0
OFFSETS_HZ = (-200.0, 200.0)
# Requirements: carrier, timing and AGC settle within 256 bit periods of enable.
ACQUISITION_BUDGET_BITS = 256
# Settled, as in the loop tests (doc/verification_loops.rst): each holds from the settle
# point to the end of the run, over a trailing window of WINDOW_BITS bit periods.
WINDOW_BITS = 16
FREQ_BAND_HZ = 50.0
PHASE_BAND_DEG = 30.0
TIMING_BAND_BITS = 0.125
AGC_SETTLED_STEPS = 2
POLARITY_WINDOW = 31          # bits in the majority vote that tracks the Costas polarity
AGC_STEPS_PER_KBIT = 1.0      # at most one gain step per 1,000 bits after the budget
BER_LIMIT_DB = 1.0            # requirement: within 1 dB of theory
BER_GOAL_DB = 0.5             # design goal of the implementation loss
LEVEL_AMPLITUDES = [640, 320, 160, 80, 40, 20, 10, 6.4]   # loop_level_sweep's carriers, LSB
LEVEL_TOLERANCE_BITS = 64     # loop_level_sweep: settle figures against the 80 LSB channel
CHUNK_SAMPLES = 1 << 20

# The specification's settings table: bit rate, Ns, (carrier_kp, carrier_ki, carrier_kf, bit_kp, bit_ki).
TABLE = [(1000, 5000, (3, 5, 3, 3, 13)), (2000, 2500, (3, 4, 2, 3, 13)), (8000, 625, (3, 4, 0, 3, 11)),
         (32000, 156, (4, 4, 0, 3, 9)), (64000, 78, (6, 6, 0, 4, 10))]
SHIFTS = {rate: shifts for rate, _, shifts in TABLE}
CONSTANTS = {}                # model constants replaced by --set (alternatives only)


def bit_rate_word(bit_rate):
    return int(round(bit_rate / SAMPLE_RATE * 2 ** PHASE_W))


def channel_settings(bit_rate, shifts, sync_word, frame_len):
    """cfg settings of one channel: the rate word and the five loop shifts of a table row
    (carrier_kp, carrier_ki, carrier_kf, bit_kp, bit_ki), sync word and frame length."""
    return dict(bit_rate=bit_rate_word(bit_rate), carrier_kp=shifts[0], carrier_ki=shifts[1],
                carrier_kf=shifts[2], bit_kp=shifts[3], bit_ki=shifts[4], sync_word=sync_word,
                frame_len=frame_len)


def theory_ber(ebn0_db):
    return 0.5 * math.erfc(math.sqrt(10.0 ** (ebn0_db / 10.0)))


def equivalent_ebn0_db(ber):
    """Eb/N0 at which the theoretical BPSK BER equals ber (bisection)."""
    low, high = -10.0, 30.0
    for _ in range(80):
        middle = (low + high) / 2.0
        if theory_ber(middle) > ber:
            low = middle
        else:
            high = middle
    return (low + high) / 2.0


class Link:
    """NRZ-L BPSK on 1 MHz at 5 MS/s with carrier offset, random carrier and timing phase,
    AWGN and 12-bit quantization, produced in chunks. Eb/N0 = A^2 Ns / (4 sigma^2)."""

    def __init__(self, bit_rate, offset_hz, n_bits, seed, ebn0_db=EBN0_DB, sigma=SIGMA_LSB, level_db=0.0):
        self.rng = np.random.default_rng(seed)
        self.samples_per_bit = SAMPLE_RATE / bit_rate
        self.timing_phase = self.rng.uniform(0.0, 1.0)
        self.carrier_phase = self.rng.uniform(0.0, 2 * math.pi)
        self.bits = self.rng.integers(0, 2, n_bits + 2).astype(np.int64)
        self.cycles_per_sample = (CARRIER_HZ + offset_hz) / SAMPLE_RATE
        scale = 10.0 ** (level_db / 20.0)
        self.sigma = sigma * scale
        self.amplitude = math.sqrt(4.0 * sigma * sigma * 10.0 ** (ebn0_db / 10.0) / self.samples_per_bit) * scale
        self.n_samples = int(n_bits * self.samples_per_bit)

    def position(self, sample_time):
        """Line bit position (in bits) at a sample time; bit k spans [k, k + 1)."""
        return self.timing_phase + np.asarray(sample_time, dtype=np.float64) / self.samples_per_bit

    def line_bit(self, index):
        """Line bit decided at a boundary sample: the receiver's bit ends between samples index
        and index + 1, so the bit position there, rounded, less one."""
        return int(np.rint(self.position(index + 0.5))) - 1

    def chunks(self, size=CHUNK_SAMPLES):
        for start in range(0, self.n_samples, size):
            n = np.arange(start, min(start + size, self.n_samples), dtype=np.float64)
            symbol = 2.0 * self.bits[np.floor(self.position(n)).astype(np.int64)] - 1.0
            cycles = np.mod(n * self.cycles_per_sample, 1.0)
            wave = self.amplitude * symbol * np.cos(2 * math.pi * cycles + self.carrier_phase)
            wave += self.rng.normal(0.0, self.sigma, len(n))
            yield start, np.clip(np.rint(wave), -2048, 2047).astype(np.int64)


def trailing(values, window):
    """Mean of the last 'window' values at each position (NaN before a full window)."""
    values = np.asarray(values, dtype=np.float64)
    out = np.full(len(values), np.nan)
    if len(values) >= window:
        total = np.cumsum(np.concatenate([[0.0], values]))
        out[window - 1:] = (total[window:] - total[:-window]) / window
    return out


def first_entry(good, at):
    """Bit periods from enable of the first point where 'good' holds (None: never)."""
    where = np.flatnonzero(good)
    return float(at[where[0]]) if len(where) else None


def settle(bad, at):
    """Bit periods from enable after which 'bad' never holds again (None: never)."""
    bad = np.asarray(bad, dtype=bool)
    if not len(bad) or bad[-1]:
        return None
    where = np.flatnonzero(bad)
    return float(at[where[-1] + 1]) if len(where) else float(at[0])


def apply_constants(constants):
    for name, value in constants.items():
        if not hasattr(model, name):
            raise SystemExit("usher_model has no constant " + name)
        setattr(model, name, value)


def run_link(job):
    """One receiver run; returns settle figures (bit periods from enable), slips, AGC steps
    and decision errors after the budget."""
    bit_rate, shifts, offset_hz, seed, n_bits, level_db, ebn0_db, constants = job
    apply_constants(constants)
    link = Link(bit_rate, offset_hz, n_bits, seed, ebn0_db=ebn0_db, level_db=level_db)
    settings = channel_settings(bit_rate, shifts, 0, 1)
    channel = model.ChannelModel(settings, trace=True)
    for start, samples in link.chunks():
        channel.run(samples, start)
    trace = channel.trace_arrays()
    period = link.samples_per_bit
    periods = (trace["index"] + 1) / period
    strobes = 2 * WINDOW_BITS
    # Carrier frequency and phase against the line (the DCO phase is that of sample index + 1).
    freq_hz = trace["carrier_freq"] / 2.0 ** (model.FREQ_FRAC + PHASE_W) * SAMPLE_RATE \
        + (model.DEFAULTS["carrier_inc"] - 0.2 * 2 ** PHASE_W) / 2 ** PHASE_W * SAMPLE_RATE
    freq_err = freq_hz - offset_hz
    line_angle = 2 * math.pi * np.mod((trace["index"] + 1) * link.cycles_per_sample, 1.0) + link.carrier_phase
    dco_angle = 2 * math.pi * ((trace["carrier_phase"] >> (PHASE_W - 10)) + 0.5) / 1024.0
    delta = np.angle(np.exp(1j * (line_angle - dco_angle)))
    phase_err = np.degrees(np.angle(np.exp(2j * delta)) / 2.0)
    # Decisions and timing against the line bits; the receiver's bit ends between samples
    # index and index + 1.
    index = np.array([b[0] for b in channel.bits], dtype=np.int64)
    decision = np.array([b[1] for b in channel.bits], dtype=np.int64)
    boundary = link.position(index + 0.5)
    line_bit = np.rint(boundary).astype(np.int64)
    timing_offset = boundary - line_bit
    keep = line_bit >= 1
    index, decision, line_bit, timing_offset = index[keep], decision[keep], line_bit[keep], timing_offset[keep]
    flip = decision ^ link.bits[line_bit - 1]
    b_periods = (index + 1) / period
    votes = np.convolve(2 * flip - 1, np.ones(POLARITY_WINDOW, dtype=np.int64), mode="same")
    window_polarity = (votes > 0).astype(np.int64)
    polarity = int(votes[-POLARITY_WINDOW] > 0) if len(votes) > POLARITY_WINDOW else int(flip[-1])
    freq_window = np.abs(trailing(freq_err, strobes))
    freq_bits = settle(~(freq_window <= FREQ_BAND_HZ), periods)
    phase_bits = settle(~(np.sqrt(trailing(phase_err ** 2, strobes)) <= PHASE_BAND_DEG), periods)
    data_bits = settle(flip != polarity, b_periods)
    parts = (freq_bits, phase_bits, data_bits)
    carrier_bits = None if None in parts else max(parts)
    timing_window = trailing(np.abs(timing_offset), WINDOW_BITS)
    timing_bits = settle(~(timing_window <= TIMING_BAND_BITS), b_periods)
    code = trace["agc_code"]
    average = trailing(trace["agc_average"] / float(1 << model.AGC_AVG_FRAC), strobes)
    agc_bits = settle((np.abs(code - code[-1]) > AGC_SETTLED_STEPS)
                      | ~((average >= model.AGC_LOW) & (average <= model.AGC_HIGH)), periods)
    after = periods > ACQUISITION_BUDGET_BITS
    late = b_periods > ACQUISITION_BUDGET_BITS
    lock = trace["carrier_lock"]
    return dict(bit_rate=bit_rate, shifts=shifts, offset_hz=offset_hz, seed=seed, level_db=level_db,
                ebn0_db=ebn0_db, carrier_bits=carrier_bits, timing_bits=timing_bits, agc_bits=agc_bits,
                carrier_entry_bits=first_entry(freq_window <= FREQ_BAND_HZ, periods),
                timing_entry_bits=first_entry(timing_window <= TIMING_BAND_BITS, b_periods),
                phase_bits=phase_bits, data_bits=data_bits,
                lock_bits=float(periods[np.flatnonzero(lock)[0]]) if lock.any() else None,
                carrier_slips=int(np.count_nonzero(np.diff(window_polarity[late]))) if late.sum() > 1 else 0,
                timing_slips=int(np.count_nonzero(np.diff(line_bit[late]) != 1)) if late.sum() > 1 else 0,
                errors=int(np.count_nonzero(flip[late] != polarity)), bits_after=int(late.sum()),
                agc_steps=int(np.count_nonzero(np.diff(code[after]))),
                agc_bits_after=float(periods[-1] - ACQUISITION_BUDGET_BITS),
                lock_drops=int(np.count_nonzero(np.diff(lock[after]) < 0)),
                timing_lock_drops=int(np.count_nonzero(np.diff(trace["timing_lock"][after]) < 0)),
                freq_rms_hz=float(np.std(freq_err[after])) if after.any() else float("nan"),
                freq_peak_hz=float(np.nanmax(np.abs(trailing(freq_err, strobes)[after]))) if after.any()
                else float("nan"),
                phase_rms_deg=float(np.sqrt(np.mean(phase_err[after] ** 2))) if after.any() else float("nan"),
                timing_rms=float(np.std(timing_offset[late])) if late.any() else float("nan"),
                timing_mean=float(np.mean(timing_offset[late])) if late.any() else float("nan"),
                arm=float(np.mean(np.abs(trace["norm_i"][after & (trace["mid"] == 1)]))) if after.any() else 0.0,
                agc_code=int(code[-1]))


def linear_model(samples_per_bit, shifts, arm):
    """K1, K2, zeta, wn T of both loops and the FLL gain, from the specification's linear model."""
    half = samples_per_bit / 2.0
    carrier_k1 = 2 * math.pi * arm ** 2 * 2 ** model.carrier_pd_shift() / 2 ** (PHASE_W + shifts[0])
    carrier_k2 = 2 * math.pi * arm ** 2 * half / 2 ** (PHASE_W + model.FREQ_FRAC + shifts[1])
    timing_k1 = 0.5 * 4 * arm * 2 ** model.ted_shift() / 2 ** (PHASE_W + shifts[3])
    timing_k2 = 0.5 * 4 * arm * 2 ** model.ted_shift() * samples_per_bit / 2 ** (PHASE_W + model.RATE_FRAC + shifts[4])
    out = {}
    for name, k1, k2 in (("carrier", carrier_k1, carrier_k2), ("timing", timing_k1, timing_k2)):
        wn_t = math.sqrt(k2)
        # Jury: z^2 + (K1 + K2 - 2) z + (1 - K1) is stable for 0 < K1 < 2, K2 > 0, 2 K1 + K2 < 4.
        stable = 0 < k1 < 2 and k2 > 0 and 2 * k1 + k2 < 4
        out[name] = dict(k1=k1, k2=k2, zeta=k1 / (2 * wn_t), wn_t=wn_t, stable=stable)
    alpha = 2 * math.pi * arm ** 2 * half * 2 ** model.carrier_pd_shift() / 2 ** (
        PHASE_W + model.FREQ_FRAC + shifts[2] + model.CARRIER_KI_OFFSET)
    out["fll"] = dict(alpha=alpha, stable=0 < alpha < 2)
    return out


def fmt(value, digits=1):
    return "never" if value is None else ("%%.%df" % digits) % value


def worst(values):
    return None if any(v is None for v in values) else max(values)


def figure_line(name, **values):
    return "FIGURE %s %s" % (name, " ".join("%s=%s" % (k, v) for k, v in values.items()))


def figure(name, **values):
    line = figure_line(name, **values)
    print(line, flush=True)
    return line


class Report:
    def __init__(self, path):
        self.path = path
        self.lines = []
        self.failures = []

    def add(self, line):
        self.lines.append(line)

    def fail(self, text):
        self.failures.append(text)
        self.add("ERROR " + text)
        print("ERROR " + text, flush=True)

    def finish(self, name):
        result = ("FAIL %s: %d checks failed (first: %s)" % (name, len(self.failures), self.failures[0])
                  if self.failures else "PASS %s" % name)
        self.add(result)
        print(result, flush=True)
        if self.path:
            os.makedirs(os.path.dirname(os.path.abspath(self.path)), exist_ok=True)
            with open(self.path, "w") as handle:
                handle.write("\n".join(self.lines) + "\n")
        return 1 if self.failures else 0


def runs_for(pool, bit_rate, seeds, n_bits, level_db=0.0, ebn0_db=EBN0_DB, shifts=None, offsets=OFFSETS_HZ):
    shifts = shifts or SHIFTS[bit_rate]
    return pool.map(run_link, [(bit_rate, shifts, offset, seed, n_bits, level_db, ebn0_db, CONSTANTS)
                               for offset in offsets for seed in seeds])


# ---------------------------------------------------------------- modes
def mode_acquisition_1k(pool, args, report):
    """1 kbit/s at +-200 Hz, 12 dB, 20 noise seeds: carrier settled within the budget and no
    cycle slip after it (the frequency aid's target)."""
    acquisition(pool, args, report, 1000, "model_acquisition_1k")


def mode_acquisition(pool, args, report):
    """The same acquisition figures at the rate of --rate (a study, not a registered test)."""
    acquisition(pool, args, report, args.rate, "model_acquisition")


def acquisition(pool, args, report, bit_rate, name):
    seeds = range(5) if args.quick else range(20)
    runs = runs_for(pool, bit_rate, seeds, args.bits)
    for run in runs:
        report.add(figure(name + "_run", rate=bit_rate, offset_hz="%+.0f" % run["offset_hz"], seed=run["seed"],
                          carrier_bits=fmt(run["carrier_bits"]), timing_bits=fmt(run["timing_bits"]),
                          agc_bits=fmt(run["agc_bits"]), carrier_lock_bits=fmt(run["lock_bits"]),
                          carrier_slips=run["carrier_slips"], timing_slips=run["timing_slips"],
                          errors=run["errors"], bits=run["bits_after"]))
        if run["carrier_bits"] is None or run["carrier_bits"] > ACQUISITION_BUDGET_BITS:
            report.fail("%d bit/s %+.0f Hz seed %d: carrier settled after %s bit periods, above the %d budget"
                        % (bit_rate, run["offset_hz"], run["seed"], fmt(run["carrier_bits"]),
                           ACQUISITION_BUDGET_BITS))
        if run["carrier_slips"] or run["timing_slips"]:
            report.fail("%d bit/s %+.0f Hz seed %d: %d carrier and %d timing slips after the budget"
                        % (bit_rate, run["offset_hz"], run["seed"], run["carrier_slips"], run["timing_slips"]))
    carrier = [r["carrier_bits"] for r in runs]
    timing = [r["timing_bits"] for r in runs]
    report.add(figure(name, rate=bit_rate, runs=len(runs), carrier_bits_max=fmt(worst(carrier)),
                      carrier_bits_median=fmt(float(np.median([c if c is not None else 1e9 for c in carrier]))),
                      timing_bits_max=fmt(worst(timing)),
                      timing_over_budget=sum(t is None or t > ACQUISITION_BUDGET_BITS for t in timing),
                      slips=sum(r["carrier_slips"] + r["timing_slips"] for r in runs),
                      freq_rms_hz=fmt(float(np.mean([r["freq_rms_hz"] for r in runs])), 1),
                      freq_window_peak_hz=fmt(max(r["freq_peak_hz"] for r in runs), 1), limit=ACQUISITION_BUDGET_BITS))


def mode_agc_steps(pool, args, report):
    """AGC gain steps after the budget at 12 dB, 1, 8 and 64 kbit/s, per 1,000 bits."""
    seeds = range(2) if args.quick else range(6)
    n_bits = 1500 if args.quick else 4000
    for bit_rate in (1000, 8000, 64000):
        runs = runs_for(pool, bit_rate, seeds, n_bits)
        steps = sum(r["agc_steps"] for r in runs)
        bits = sum(r["agc_bits_after"] for r in runs)
        per_kbit = 1000.0 * steps / bits
        worst_run = max(1000.0 * r["agc_steps"] / r["agc_bits_after"] for r in runs)
        report.add(figure("model_agc_steps", rate=bit_rate, runs=len(runs), steps=steps, bits=fmt(bits, 0),
                          steps_per_1000_bits=fmt(per_kbit, 3), worst_run_per_1000_bits=fmt(worst_run, 3),
                          carrier_lock_drops=sum(r["lock_drops"] for r in runs), limit=fmt(AGC_STEPS_PER_KBIT, 1)))
        if not per_kbit <= AGC_STEPS_PER_KBIT:
            report.fail("%d bit/s: %.3f AGC steps per 1,000 bits after the budget, above %.1f"
                        % (bit_rate, per_kbit, AGC_STEPS_PER_KBIT))


def mode_ber(pool, args, report):
    """BER at 64 kbit/s, 6, 7 and 8 dB, 8 links of 20,000 bits (+-200 Hz), against theory; also
    how often the carrier and the timing lock detectors leave lock after the budget."""
    seeds = range(2) if args.quick else range(4)
    n_bits = 5000 if args.quick else 20000
    for ebn0_db in (6.0, 7.0, 8.0):
        runs = runs_for(pool, 64000, seeds, n_bits, ebn0_db=ebn0_db)
        errors = sum(r["errors"] for r in runs)
        bits = sum(r["bits_after"] for r in runs)
        ber = errors / bits
        loss = ebn0_db - equivalent_ebn0_db(ber) if errors else float("nan")
        report.add(figure("model_ber_64k", ebn0_db=fmt(ebn0_db, 0), bits=bits, errors=errors, ber="%.3g" % ber,
                          theory="%.3g" % theory_ber(ebn0_db), loss_db=fmt(loss, 2),
                          phase_rms_deg=fmt(float(np.mean([r["phase_rms_deg"] for r in runs])), 1),
                          timing_rms_bits=fmt(float(np.mean([r["timing_rms"] for r in runs])), 3),
                          carrier_lock_drops=sum(r["lock_drops"] for r in runs),
                          timing_lock_drops=sum(r["timing_lock_drops"] for r in runs), limit_db=fmt(BER_LIMIT_DB, 1),
                          goal_db=fmt(BER_GOAL_DB, 1)))
        if errors == 0 or not abs(loss) <= BER_LIMIT_DB:
            report.fail("%.0f dB: BER %.3g against %.3g in theory, %s dB from it, beyond %.1f dB"
                        % (ebn0_db, ber, theory_ber(ebn0_db), fmt(loss, 2), BER_LIMIT_DB))
        elif loss > BER_GOAL_DB:
            report.add("NOTE %.0f dB: implementation loss %.2f dB above the %.1f dB design goal"
                       % (ebn0_db, loss, BER_GOAL_DB))
            print(report.lines[-1], flush=True)


def mode_level_sweep(pool, args, report):
    """The level sweep of loop_level_sweep on model links: 64 kbit/s, amplitudes 640 down to
    6.4 LSB at 12 dB, offsets alternating +-200 Hz, a trial per seed set; counts the trials
    in which every settle figure lies within LEVEL_TOLERANCE_BITS of the 80 LSB channel."""
    trials = 4 if args.quick else 12
    amplitude_0db = math.sqrt(4.0 * SIGMA_LSB ** 2 * 10.0 ** (EBN0_DB / 10.0) / (SAMPLE_RATE / 64000))
    jobs = [(64000, SHIFTS[64000], OFFSETS_HZ[1 - k % 2], 1000 * trial + k, 960,
             20 * math.log10(amplitude / amplitude_0db), EBN0_DB, CONSTANTS)
            for trial in range(trials) for k, amplitude in enumerate(LEVEL_AMPLITUDES)]
    runs = pool.map(run_link, jobs)
    passed = 0
    for trial in range(trials):
        links = runs[len(LEVEL_AMPLITUDES) * trial:len(LEVEL_AMPLITUDES) * (trial + 1)]
        reference = links[LEVEL_AMPLITUDES.index(80)]
        worst_deviation = 0.0
        for link in links:
            for key in ("carrier_entry_bits", "phase_bits", "data_bits", "timing_entry_bits"):
                if link[key] is None or reference[key] is None:
                    worst_deviation = float("inf")
                else:
                    worst_deviation = max(worst_deviation, abs(link[key] - reference[key]))
        passed += worst_deviation <= LEVEL_TOLERANCE_BITS
        report.add(figure("model_level_sweep_trial", trial=trial, worst_deviation_bits=fmt(worst_deviation, 1),
                          limit=LEVEL_TOLERANCE_BITS))
    report.add(figure("model_level_sweep", trials=trials, within_tolerance=passed, limit=LEVEL_TOLERANCE_BITS))


def mode_study(pool, args, report):
    """The whole table: linear model, acquisition, long runs and a level sweep."""
    seeds = range(4) if args.quick else range(8)
    long_bits = {1000: 2000, 2000: 3000, 8000: 8000, 32000: 20000, 64000: 20000}
    for bit_rate, samples_per_bit, shifts in TABLE:
        for arm in (model.AGC_LOW, model.AGC_HIGH):
            loops = linear_model(SAMPLE_RATE / bit_rate, shifts, arm)
            report.add(figure("model_linear", rate=bit_rate, arm=arm, **{
                "%s_%s" % (name, key): ("%.4g" % value if isinstance(value, float) else value)
                for name, values in loops.items() for key, value in values.items()}))
            if not all(values["stable"] for values in loops.values()):
                report.fail("%d bit/s at M = %d: a loop outside its stable region" % (bit_rate, arm))
    cases = [("acquisition", 0.0, 600, seeds)] + [("long", 0.0, None, seeds[:2])] + \
        [("level%+.0f" % level, level, 600, seeds[:2]) for level in (-10.0, -20.0, -30.0, -40.0)]
    for label, level_db, n_bits, case_seeds in cases:
        for bit_rate, samples_per_bit, shifts in TABLE:
            runs = runs_for(pool, bit_rate, case_seeds, n_bits or long_bits[bit_rate], level_db=level_db)
            carrier = worst([r["carrier_bits"] for r in runs])
            timing = worst([r["timing_bits"] for r in runs])
            agc = worst([r["agc_bits"] for r in runs])
            slips = sum(r["carrier_slips"] + r["timing_slips"] for r in runs)
            report.add(figure("model_study", case=label, rate=bit_rate, shifts=",".join(map(str, shifts)),
                              runs=len(runs), carrier_bits_max=fmt(carrier), timing_bits_max=fmt(timing),
                              timing_over_budget=sum(r["timing_bits"] is None or r["timing_bits"] >
                                                     ACQUISITION_BUDGET_BITS for r in runs),
                              agc_bits_max=fmt(agc), slips=slips, errors=sum(r["errors"] for r in runs),
                              bits=sum(r["bits_after"] for r in runs),
                              agc_steps=sum(r["agc_steps"] for r in runs),
                              freq_rms_hz=fmt(max(r["freq_rms_hz"] for r in runs), 1),
                              freq_window_peak_hz=fmt(max(r["freq_peak_hz"] for r in runs), 1),
                              phase_rms_deg=fmt(max(r["phase_rms_deg"] for r in runs), 1),
                              timing_rms_bits=fmt(max(r["timing_rms"] for r in runs), 3),
                              arm=fmt(float(np.mean([r["arm"] for r in runs])), 0)))
            if slips:
                report.fail("%s %d bit/s: %d slips after the budget" % (label, bit_rate, slips))
            if carrier is None or carrier > ACQUISITION_BUDGET_BITS:
                report.fail("%s %d bit/s: carrier settled after %s bit periods" % (label, bit_rate, fmt(carrier)))


# ---------------------------------------------------------------- false alignment
# Specification, Frame synchronization: False alignment and Recovery. The receiver model runs
# the rule; the analysis below derives every LOCK boundary's outcome again from the state table
# and classifies each boundary against the line truth (true boundary, the payload copy, other).
FALSE_LOCK_FRAMES = 4                 # consecutive suspect frames that end a LOCK
RECOVERY_FRAMES = 7                   # from the start of the first LOCK slot that saw the true word
RECOVERY_FRAMES_CANDIDATE = 9         # from a false candidate still in CHECK or VERIFY then
ACQUISITION_FRAMES = 3                # requirements, use case 2: 256 bit periods plus three frames
CASES_DIR = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "cases")
ACCEPTANCE_CASE = "top_acceptance.json"     # use case 1 acceptance scenario
BER_CASE = "usecase_ber_64k.json"           # BER use case scenario, one seed per Eb/N0 point
COPY_SEED = ("false-lock-copy-64k", 641600)
COPY_RATE = 64000
COPY_WORDS = 3
COPY_SYNC = 0x1ACFFC1D
COPY_EBN0_DB = 16.0
COPY_SIGMA_LSB = 400.0                # carrier 571 LSB at 16 dB: the ADC clips beyond 3.7 sigma only
COPY_OFFSETS = tuple(range(4, 16))    # copy starts X bits after the first payload bit
COPY_LINKS = 48
COPY_BITS = 3000
EARLY_ERROR_FRAMES = 6                # variant: the first six true sync words carry 3 errors
EARLY_ERROR_MASK = (1 << 1) | (1 << 11) | (1 << 21)   # bits 1, 11, 21 (bit 31 first on the line)
COPY_VARIANTS = ("random_lead", "frame_tail", "early_errors")


class FrameSyncRecorder(model.ChannelModel):
    """The receiver model with the frame-sync context of every bit before it, and its state,
    shift register and suspect count after it."""

    def __init__(self, settings, **params):
        super().__init__(settings, **params)
        self.bit_log = []

    def _bit_and_frame(self, decision, index):
        ctx = self.context
        before = (ctx["fs_state"], ctx["bit_count"], ctx["miss_count"], ctx["sync_seen"], ctx["suspect_count"],
                  ctx["check_match"])
        super()._bit_and_frame(decision, index)
        self.bit_log.append((index,) + before + (ctx["fs_state"], ctx["shift_reg"], ctx["suspect_count"]))


def sync_errors(shift_reg, sync_word):
    return bin((shift_reg ^ sync_word) & model.SYNC_MASK).count("1")


def frame_sync_analysis(log, sync_word, frame_len, line_bit, true_end, copy_end=None):
    """LOCK episodes and boundary counts of one channel. line_bit(sample index) is the line bit
    index decided at a boundary sample; true_end (copy_end) the line index of the last bit of
    one true sync word (of one payload copy). Each LOCK boundary's next state is derived again
    from the specification's state table; a difference is returned in 'mismatches'."""
    length = model.frame_bits(frame_len)
    errs_limit = model.DEFAULTS["sync_errs"]
    miss_limit = model.DEFAULTS["miss_limit"]

    def alignment(index):
        bit = int(line_bit(index))
        if (bit - true_end) % length == 0:
            return "true"
        if copy_end is not None and (bit - copy_end) % length == 0:
            return "copy"
        return "other"

    episodes, mismatches = [], []
    candidate, episode, run, closest = None, None, 0, model.SYNC_W
    for position, entry in enumerate(log):
        index, state, count, misses, seen, suspects, check_match, state_next, shift, suspects_next = entry
        if state == model.FS_SCAN and state_next == model.FS_CHECK:
            candidate = position
        if state == model.FS_LOCK and count + 1 != length:
            errs = sync_errors(shift, sync_word)
            closest = min(closest, errs, model.SYNC_W - errs)
        if state == model.FS_SCAN or count + 1 != length:
            continue
        if state == model.FS_VERIFY and state_next == model.FS_LOCK:
            episode = dict(candidate=candidate, enter=position, alignment=alignment(index), boundaries=[],
                           exit=None, cause=None)
            episodes.append(episode)
            run = 0
        if state != model.FS_LOCK:
            continue
        errs = sync_errors(shift, sync_word)
        suspect = int(not check_match and bool(seen))
        run = run + 1 if suspect else 0
        if suspect and suspects + 1 == FALSE_LOCK_FRAMES:
            expected, cause = model.FS_SCAN, "false_lock"
        elif errs <= errs_limit or errs >= model.SYNC_W - errs_limit or misses + 1 < miss_limit:
            expected, cause = model.FS_LOCK, None
        else:
            expected, cause = model.FS_SCAN, "miss_limit"
        expected_count = run if expected == model.FS_LOCK else 0
        if state_next != expected or suspects_next != expected_count or (suspect and suspects + 1 != run):
            mismatches.append("sample %d: LOCK boundary to %s with suspect count %d, the state table gives %s "
                              "and %d" % (index, model.FS_NAMES[state_next], suspects_next,
                                          model.FS_NAMES[expected], expected_count))
        episode["boundaries"].append(dict(index=index, alignment=alignment(index), check_fail=int(not check_match),
                                          seen=int(bool(seen)), suspect=suspect, run=run,
                                          good=int(bool(check_match) and errs <= errs_limit)))
        if state_next == model.FS_SCAN:
            episode.update(exit=position, cause=cause, exit_alignment=alignment(index))
            episode = None
    return dict(episodes=episodes, mismatches=mismatches, closest=closest)


def lock_summary(analysis):
    """Counts over every LOCK boundary (by its alignment) and every exit (by cause and alignment)."""
    out = dict(lock_entries=0, true_entries=0, frames=0, true_frames=0, checksum_failures=0, off_boundary=0,
               suspect_frames=0, longest_suspect_run=0, false_lock_exits=0, true_false_lock_exits=0,
               miss_limit_exits=0, true_miss_limit_exits=0, other_frames=0, true_suspect_frames=0,
               true_longest_suspect_run=0, closest_off_boundary_errs=analysis["closest"])
    for episode in analysis["episodes"]:
        out["lock_entries"] += 1
        out["true_entries"] += episode["alignment"] == "true"
        for boundary in episode["boundaries"]:
            out["frames"] += 1
            out["true_frames"] += boundary["alignment"] == "true"
            out["other_frames"] += boundary["alignment"] != "true"
            out["checksum_failures"] += boundary["check_fail"]
            out["off_boundary"] += boundary["seen"]
            out["suspect_frames"] += boundary["suspect"]
            out["longest_suspect_run"] = max(out["longest_suspect_run"], boundary["run"])
            if boundary["alignment"] == "true":
                out["true_suspect_frames"] += boundary["suspect"]
                out["true_longest_suspect_run"] = max(out["true_longest_suspect_run"], boundary["run"])
        if episode["cause"]:
            on_true = episode["exit_alignment"] == "true"
            out[episode["cause"] + "_exits"] += 1
            out["true_" + episode["cause"] + "_exits"] += on_true
    return out


def case_scenario(name, ebn0_db=None):
    """A scenario of tests/cases as its stimulus writer sees it; for the BER case the point's
    seed and Eb/N0."""
    with open(os.path.join(CASES_DIR, name)) as handle:
        scenario = json.load(handle)
    if ebn0_db is not None:
        point = [p for p in scenario["points"] if float(p["ebn0_db"]) == ebn0_db][0]
        scenario["seed"] = point["seed"]
        scenario["defaults"]["ebn0_db"] = ebn0_db
    return scenario


def tx_line_bit(chan, frames):
    """Line bit decided at a boundary sample of an usher_tx line: the bit position at the
    boundary (between samples i and i + 1, rounded) less one. The random timing phase is
    recovered from the first frame's first data sample, to 1/Ns of a bit."""
    bits_per_sample = float(chan["bit_rate"]) / usher_tx.SAMPLE_RATE
    ppm = float(chan.get("timing_ppm", 0.0))
    drift = float(chan.get("timing_drift_ppm_per_s", 0.0))

    def advance(n):
        n = np.asarray(n, dtype=np.float64)
        return bits_per_sample * (n * (1.0 + 1e-6 * ppm) + 1e-6 * drift * n * n / (2.0 * usher_tx.SAMPLE_RATE))

    first = frames[0]
    start = first["first_data_sample"]
    timing_phase = first["first_bit"] - (advance(start) + advance(start - 1)) / 2.0
    if not -0.01 <= timing_phase <= 1.01:
        raise SystemExit("timing phase %.3f recovered from the line truth is outside 0 .. 1" % timing_phase)
    return lambda index: int(np.rint(timing_phase + advance(index + 0.5))) - 1


def run_case_channel(job):
    """One channel of a tests/cases scenario, with the samples its stimulus writer makes."""
    _, case, ebn0_db, channel = job
    scenario = case_scenario(case, ebn0_db)
    chan = dict(scenario.get("defaults", {}))
    chan.update([entry for entry in scenario["channels"] if int(entry["channel"]) == channel][0])
    if isinstance(chan["sync_word"], str):
        chan["sync_word"] = int(chan["sync_word"], 16)
    for key in ("segments", "bit_slips", "phase_flips", "enable_at_ms"):
        if chan.get(key):
            raise SystemExit("channel %d of %s has %s, which this analysis does not map" % (channel, case, key))
    n_samples = int(round(scenario["duration_ms"] * 1e-3 * usher_tx.SAMPLE_RATE))
    rng = np.random.default_rng(np.random.SeedSequence(int(scenario["seed"]["value"]), spawn_key=(channel,)))
    line = usher_tx.transmit(chan, n_samples, rng)
    settings = usher_stim.channel_cfg(chan)
    receiver = FrameSyncRecorder(settings, channel=channel)
    receiver.run(line["samples"])
    frame_len = int(settings["frame_len"])
    analysis = frame_sync_analysis(receiver.bit_log, int(settings["sync_word"]), frame_len,
                                   tx_line_bit(chan, line["frames"]), line["frames"][0]["first_bit"] - 1)
    out = lock_summary(analysis)
    out.update(case=case, seed=scenario["seed"]["name"], ebn0_db=float(chan["ebn0_db"]), channel=channel,
               rate=int(chan["bit_rate"]), frame_words=frame_len, mismatches=analysis["mismatches"],
               bits=len(receiver.bit_log))
    return out


def copy_frame(rng, offset, words=COPY_WORDS, copy=True):
    """Line bits of one frame of 'words' random words with COPY_SYNC at payload bit offset (with
    copy=False the same random payload, left as drawn)."""
    payload = rng.integers(0, 2, usher_tx.WORD_BITS * words).astype(np.uint8)
    if copy:
        payload[offset:offset + usher_tx.SYNC_BITS] = usher_tx.word_bits([COPY_SYNC], usher_tx.SYNC_BITS)
    weights = 1 << np.arange(usher_tx.WORD_BITS - 1, -1, -1)
    return usher_tx.format_frame(COPY_SYNC, [int(w) for w in payload.reshape(-1, usher_tx.WORD_BITS).astype(np.int64)
                                             @ weights])


def copy_line(link_number, variant, n_bits):
    """Line bits of a copy link: a random number of lead bits, then frames whose payload carries
    COPY_SYNC at bit X. The lead bits are random ('random_lead', 'early_errors') or the tail of
    such a frame ('frame_tail': the line ran before the receiver was enabled); in 'early_errors'
    the first EARLY_ERROR_FRAMES true sync words carry three bit errors. Returns the bits, X
    and the number of lead bits."""
    rng = np.random.default_rng(np.random.SeedSequence(COPY_SEED[1], spawn_key=(link_number, 1)))
    offset = COPY_OFFSETS[link_number % len(COPY_OFFSETS)]
    length = model.frame_bits(COPY_WORDS)
    lead = int(rng.integers(0, length))
    pieces = [rng.integers(0, 2, lead).astype(np.int64)]
    if variant == "frame_tail":
        pieces = [copy_frame(rng, offset)[length - lead:].astype(np.int64)]
    frame = 0
    while lead + frame * length < n_bits + 2:
        bits = copy_frame(rng, offset)
        if variant == "early_errors":
            bits = usher_tx.corrupt_sync(bits, [(f, EARLY_ERROR_MASK) for f in range(EARLY_ERROR_FRAMES)], frame)
        pieces.append(bits.astype(np.int64))
        frame += 1
    return np.concatenate(pieces), offset, lead


def run_copy_link(job):
    """One 64 kbit/s link whose payload carries the sync word at a fixed offset."""
    _, link_number, variant, n_bits = job
    offset_hz = OFFSETS_HZ[link_number % 2]
    link = Link(COPY_RATE, offset_hz, n_bits, np.random.SeedSequence(COPY_SEED[1], spawn_key=(link_number,)),
                ebn0_db=COPY_EBN0_DB, sigma=COPY_SIGMA_LSB)
    link.bits, offset, lead = copy_line(link_number, variant, n_bits)
    settings = channel_settings(COPY_RATE, SHIFTS[COPY_RATE], COPY_SYNC, COPY_WORDS)
    receiver = FrameSyncRecorder(settings)
    for start, samples in link.chunks():
        receiver.run(samples, start)
    length = model.frame_bits(COPY_WORDS)
    true_end = lead + usher_tx.SYNC_BITS - 1
    copy_end = lead + usher_tx.SYNC_BITS + offset + usher_tx.SYNC_BITS - 1

    line_bit = link.line_bit

    log = receiver.bit_log
    analysis = frame_sync_analysis(log, COPY_SYNC, COPY_WORDS, line_bit, true_end, copy_end)
    period = link.samples_per_bit
    episodes = analysis["episodes"]
    out = lock_summary(analysis)
    out.update(link=link_number, variant=variant, offset_bits=offset, offset_hz=offset_hz, lead_bits=lead,
               mismatches=analysis["mismatches"], first_lock=episodes[0]["alignment"] if episodes else "none",
               copy_locks=sum(e["alignment"] == "copy" for e in episodes), recovery_bits=None, bound_bits=None,
               from_state=None, copy_exit=None, copy_good_frames=0, true_lock_bits=None)
    true_entries = [e for e in episodes if e["alignment"] == "true"]
    if true_entries:
        out["true_lock_bits"] = (log[true_entries[0]["enter"]][0] + 1) / period
    copies = [e for e in episodes if e["alignment"] == "copy"]
    out["copy_good_frames"] = sum(b["good"] for e in copies for b in e["boundaries"])
    if copies:
        first = copies[0]
        out["copy_exit"] = first["cause"] or "held"
        stop = first["exit"] if first["exit"] is not None else len(log) - 1
        slot_start = first["candidate"]
        for position in range(first["candidate"] + 1, stop + 1):
            index, state, count = log[position][:3]
            if (line_bit(index) - true_end) % length == 0 and line_bit(index) >= true_end:
                errs = sync_errors(log[position][8], COPY_SYNC)
                if errs <= model.DEFAULTS["sync_errs"] or errs >= model.SYNC_W - model.DEFAULTS["sync_errs"]:
                    slot_state = log[slot_start][7]
                    later = [e for e in true_entries if e["enter"] > position]
                    out["from_state"] = model.FS_NAMES[slot_state]
                    frames = RECOVERY_FRAMES if slot_state == model.FS_LOCK else RECOVERY_FRAMES_CANDIDATE
                    out["bound_bits"] = frames * length
                    if later:
                        out["recovery_bits"] = (log[later[0]["enter"]][0] - log[slot_start][0]) / period
                    break
            if state != model.FS_SCAN and count + 1 == length:
                slot_start = position
    return out


def run_false_lock_job(job):
    return run_case_channel(job) if job[0] == "case" else run_copy_link(job)


def mode_false_lock(pool, args, report):
    """The false-alignment rule on the requirements' scenarios: no false-lock exit on a true
    alignment in use case 1 and the BER use case, and recovery from a LOCK on a payload copy of
    the sync word within the specification's bound."""
    ber_points = (6.0,) if args.quick else (6.0, 7.0, 8.0)
    links = 12 if args.quick else COPY_LINKS
    case_jobs = [("case", BER_CASE, point, channel) for point in ber_points for channel in range(8)]
    case_jobs += [("case", ACCEPTANCE_CASE, None, channel) for channel in range(8)]
    copy_jobs = [("copy", link, variant, COPY_BITS) for variant in COPY_VARIANTS for link in range(links)]
    results = pool.map(run_false_lock_job, case_jobs + copy_jobs, chunksize=1)
    for result in results:
        for text in result["mismatches"]:
            report.fail("model against the state table: " + text)
    case_results = results[:len(case_jobs)]
    copy_results = results[len(case_jobs):]
    groups = [(ACCEPTANCE_CASE, None)] + [(BER_CASE, point) for point in ber_points]
    keys = ("lock_entries", "true_entries", "frames", "true_frames", "other_frames", "checksum_failures",
            "off_boundary", "suspect_frames", "true_suspect_frames", "false_lock_exits", "true_false_lock_exits", "miss_limit_exits",
            "true_miss_limit_exits")
    for case, point in groups:
        members = [r for r in case_results if r["case"] == case and (point is None or r["ebn0_db"] == point)]
        label = "use_case_1" if case == ACCEPTANCE_CASE else "ber_64k"
        for r in members:
            report.add(figure("model_false_lock_true_channel", case=label, seed=r["seed"], ebn0_db=fmt(r["ebn0_db"], 0),
                              channel=r["channel"], rate=r["rate"], frame_words=r["frame_words"], bits=r["bits"],
                              **{key: r[key] for key in keys + ("longest_suspect_run", "true_longest_suspect_run",
                                                                "closest_off_boundary_errs")}))
            if not r["true_entries"]:
                report.fail("%s %s dB channel %d: no LOCK on the true boundary, nothing measured"
                            % (label, fmt(r["ebn0_db"], 0), r["channel"]))
        totals = {key: sum(r[key] for r in members) for key in keys}
        report.add(figure("model_false_lock_true", case=label, seed=members[0]["seed"],
                          ebn0_db=fmt(members[0]["ebn0_db"], 0), channels=len(members),
                          longest_suspect_run=max(r["longest_suspect_run"] for r in members),
                          true_longest_suspect_run=max(r["true_longest_suspect_run"] for r in members),
                          closest_off_boundary_errs=min(r["closest_off_boundary_errs"] for r in members),
                          sync_errs=model.DEFAULTS["sync_errs"], false_lock_frames=FALSE_LOCK_FRAMES, limit=0, **totals))
        if totals["true_false_lock_exits"]:
            report.fail("%s %s dB: %d false-lock exits on a true alignment, limit 0"
                        % (label, fmt(members[0]["ebn0_db"], 0), totals["true_false_lock_exits"]))
    length = model.frame_bits(COPY_WORDS)
    total_limit = ACQUISITION_BUDGET_BITS + (ACQUISITION_FRAMES + RECOVERY_FRAMES) * length
    acquisition_limit = ACQUISITION_BUDGET_BITS + ACQUISITION_FRAMES * length
    for variant in COPY_VARIANTS:
        clean = variant != "early_errors"
        members = [r for r in copy_results if r["variant"] == variant]
        for r in members:
            report.add(figure("model_false_lock_copy_link", variant=variant, link=r["link"], offset_bits=r["offset_bits"],
                              offset_hz="%+.0f" % r["offset_hz"], lead_bits=r["lead_bits"], first_lock=r["first_lock"],
                              copy_locks=r["copy_locks"], copy_exit=r["copy_exit"] or "-",
                              from_state=r["from_state"] or "-", recovery_bits=fmt(r["recovery_bits"]),
                              bound_bits=r["bound_bits"] or "-", true_lock_bits=fmt(r["true_lock_bits"]),
                              total_limit=total_limit if clean else "-",
                              true_false_lock_exits=r["true_false_lock_exits"],
                              true_miss_limit_exits=r["true_miss_limit_exits"], copy_good_frames=r["copy_good_frames"]))
            name = "%s link %d (X = %d, %+.0f Hz)" % (variant, r["link"], r["offset_bits"], r["offset_hz"])
            if r["true_lock_bits"] is None:
                report.fail("%s: never reaches LOCK on the true boundary in %d bits" % (name, COPY_BITS))
            if r["copy_locks"] and (r["recovery_bits"] is None or r["recovery_bits"] > r["bound_bits"]):
                report.fail("%s: recovery %s bit periods from the first %s slot that saw the true sync word, "
                            "bound %s" % (name, fmt(r["recovery_bits"]), r["from_state"] or "?", r["bound_bits"]))
            if clean and r["true_lock_bits"] is not None and r["true_lock_bits"] > total_limit:
                report.fail("%s: LOCK on the true boundary after %.1f bit periods, limit %d"
                            % (name, r["true_lock_bits"], total_limit))
            if variant == "early_errors" and r["first_lock"] != "copy":
                report.fail("%s: first LOCK on the %s boundary, not on the copy" % (name, r["first_lock"]))
            if r["true_false_lock_exits"]:
                report.fail("%s: %d false-lock exits on the true alignment" % (name, r["true_false_lock_exits"]))
            if r["copy_good_frames"]:
                report.fail("%s: %d frames marked good on the copy alignment" % (name, r["copy_good_frames"]))
        copied = [r for r in members if r["copy_locks"]]
        straight = [r for r in members if not r["copy_locks"]]
        recovery = [r["recovery_bits"] for r in copied]
        from_lock = [r["recovery_bits"] for r in copied if r["from_state"] == "LOCK"]
        from_candidate = [r["recovery_bits"] for r in copied if r["from_state"] in ("CHECK", "VERIFY")]
        report.add(figure("model_false_lock_copy", variant=variant, seed=COPY_SEED[0], links=len(members),
                          copy_locks=len(copied), copy_exits_false_lock=sum(r["copy_exit"] == "false_lock" for r in copied),
                          recovery_from_lock_max=fmt(worst(from_lock) if from_lock else None),
                          recovery_from_lock_n=len(from_lock), bound_lock=RECOVERY_FRAMES * length,
                          recovery_from_candidate_max=fmt(worst(from_candidate) if from_candidate else None),
                          recovery_from_candidate_n=len(from_candidate), bound_candidate=RECOVERY_FRAMES_CANDIDATE * length,
                          recovery_unmeasured=sum(v is None for v in recovery),
                          true_lock_bits_max=fmt(worst([r["true_lock_bits"] for r in members])),
                          true_lock_bits_max_copy=fmt(worst([r["true_lock_bits"] for r in copied]) if copied else None),
                          true_lock_bits_max_direct=fmt(worst([r["true_lock_bits"] for r in straight]) if straight
                                                        else None),
                          total_limit=total_limit if clean else "-",
                          acquisition_limit=acquisition_limit,
                          true_false_lock_exits=sum(r["true_false_lock_exits"] for r in members),
                          true_miss_limit_exits=sum(r["true_miss_limit_exits"] for r in members),
                          true_suspect_frames=sum(r["true_suspect_frames"] for r in members),
                          true_longest_suspect_run=max(r["true_longest_suspect_run"] for r in members),
                          copy_good_frames=sum(r["copy_good_frames"] for r in members)))


# ---------------------------------------------------------------- a copy on a true alignment
# Specification, Frame synchronization: False alignment and Recovery. A payload that carries
# the sync word at a fixed place has every failed frame of a true LOCK suspect, so on a poor
# line four failed frames in a row end that LOCK, and SCAN meets the copy first. The same
# lines with the copy left out (a random payload) give the figures without the case.
COPY_TRUE_SEED = ("copy-true-lock-64k", 643204)
COPY_TRUE_WORDS = 32
COPY_TRUE_OFFSET = 4                  # the copy starts at payload bit 4 of every frame
COPY_TRUE_FRAMES = 100                # line frames counted per run
COPY_TRUE_TAIL_FRAMES = RECOVERY_FRAMES_CANDIDATE + 1   # run on, so a late exit's recovery is seen
COPY_TRUE_RUNS = 4
COPY_TRUE_POINTS_DB = (6.0, 7.0, 8.0, 12.0)
COPY_TRUE_PAYLOADS = ("copy", "random")


def copy_true_line(run, payload):
    """Line bits of one run: random lead bits (less than a frame), then COPY_TRUE_FRAMES +
    COPY_TRUE_TAIL_FRAMES + 1 frames of COPY_TRUE_WORDS words; with payload 'copy' each carries
    COPY_SYNC at payload bit COPY_TRUE_OFFSET, with 'random' the same frames without it.
    Returns the bits and the number of lead bits."""
    rng = np.random.default_rng(np.random.SeedSequence(COPY_TRUE_SEED[1], spawn_key=(0, run)))
    lead = int(rng.integers(0, model.frame_bits(COPY_TRUE_WORDS)))
    pieces = [rng.integers(0, 2, lead).astype(np.int64)]
    for _ in range(COPY_TRUE_FRAMES + COPY_TRUE_TAIL_FRAMES + 1):
        pieces.append(copy_frame(rng, COPY_TRUE_OFFSET, COPY_TRUE_WORDS, copy=payload == "copy").astype(np.int64))
    return np.concatenate(pieces), lead


def run_copy_true_link(job):
    """One 64 kbit/s run of 32-word frames at one Eb/N0: frame accounting over the counted
    frames, and for each exit by the false-alignment rule from a true boundary the way back
    to a LOCK on the true boundary."""
    payload, ebn0_db, run = job
    length = model.frame_bits(COPY_TRUE_WORDS)
    errs_limit = model.DEFAULTS["sync_errs"]
    bits, lead = copy_true_line(run, payload)
    n_bits = lead + (COPY_TRUE_FRAMES + COPY_TRUE_TAIL_FRAMES) * length + usher_tx.SYNC_BITS + 8
    offset_hz = OFFSETS_HZ[run % 2]
    link = Link(COPY_RATE, offset_hz, n_bits,
                np.random.SeedSequence(COPY_TRUE_SEED[1], spawn_key=(int(round(10 * ebn0_db)), run)),
                ebn0_db=ebn0_db)
    link.bits = bits
    settings = channel_settings(COPY_RATE, SHIFTS[COPY_RATE], COPY_SYNC, COPY_TRUE_WORDS)
    receiver = FrameSyncRecorder(settings)
    for start, samples in link.chunks():
        receiver.run(samples, start)
    log = receiver.bit_log
    true_end = lead + usher_tx.SYNC_BITS - 1
    copy_end = true_end + COPY_TRUE_OFFSET + usher_tx.SYNC_BITS

    line_bit = link.line_bit

    analysis = frame_sync_analysis(log, COPY_SYNC, COPY_TRUE_WORDS, line_bit, true_end, copy_end)
    episodes = analysis["episodes"]
    # Line frame k (0 .. COPY_TRUE_FRAMES - 1) closes at the boundary of true sync word k + 1.
    last_close = true_end + COPY_TRUE_FRAMES * length
    delivered, good, misaligned, failed, suspect = set(), 0, 0, 0, 0
    for episode in episodes:
        for boundary in episode["boundaries"]:
            bit = line_bit(boundary["index"])
            if not true_end < bit <= last_close:
                continue
            if boundary["alignment"] == "true":
                delivered.add((bit - true_end) // length - 1)
                good += boundary["good"]
                failed += boundary["check_fail"]
                suspect += boundary["suspect"]
            else:
                misaligned += 1
    true_entries = [e for e in episodes if e["alignment"] == "true"]
    first_slot = ((line_bit(log[true_entries[0]["enter"]][0]) - true_end) // length if true_entries
                  else COPY_TRUE_FRAMES)
    out = dict(payload=payload, ebn0_db=ebn0_db, run=run, offset_hz=offset_hz, lead_bits=lead,
               mismatches=analysis["mismatches"], frames=COPY_TRUE_FRAMES,
               not_delivered=COPY_TRUE_FRAMES - len(delivered),
               lost_in_lock=sum(k not in delivered for k in range(first_slot, COPY_TRUE_FRAMES)),
               misaligned_frames=misaligned, good_frames=good, checksum_failures=failed, suspect_frames=suspect,
               first_lock_slot=first_slot, copy_locks=0, rule_exits=0, miss_limit_exits=0, exits=[])
    for episode in episodes:
        out["copy_locks"] += episode["alignment"] == "copy"
        if episode["cause"] is None or episode["exit_alignment"] != "true":
            continue
        exit_position = episode["exit"]
        exit_bit = line_bit(log[exit_position][0])
        if exit_bit > last_close:
            continue
        if episode["cause"] == "miss_limit":
            out["miss_limit_exits"] += 1
            continue
        out["rule_exits"] += 1
        later = [e for e in true_entries if e["enter"] > exit_position]
        stop = later[0]["enter"] if later else len(log) - 1
        record = dict(exit_bit=exit_bit, entry_bit=None, candidate_bit=None, candidate="none", premise=True)
        for position in range(exit_position + 1, stop + 1):
            index, state = log[position][:2]
            bit = line_bit(index)
            if record["candidate_bit"] is None and state == model.FS_SCAN and log[position][7] == model.FS_CHECK:
                record["candidate_bit"] = bit
                record["candidate"] = ("true" if (bit - true_end) % length == 0 else
                                       "copy" if (bit - copy_end) % length == 0 else "other")
            if bit > exit_bit and (bit - true_end) % length == 0:
                errs = sync_errors(log[position][8], COPY_SYNC)
                # Recovery's premise: every true sync word arrives with at most E errors.
                if model.SYNC_W - errs_limit > errs > errs_limit:
                    record["premise"] = False
        if later:
            record["entry_bit"] = line_bit(log[later[0]["enter"]][0])
        out["exits"].append(record)
    return out


def mode_copy_true_lock(pool, args, report):
    """A true LOCK on a payload that carries the sync word at a fixed place (specification,
    Frame synchronization: False alignment and Recovery). 64 kbit/s, 32-word frames, sync word
    1ACFFC1D, +-200 Hz alternating, random carrier and timing phase, random lead bits, noise
    at 500 LSB; runs of 100 counted frames at 6, 7, 8 and 12 dB from seed copy-true-lock-64k,
    each line once with the sync word copied at payload bit 4 of every frame and once with
    that payload left random. Figures per point: exits by the rule from a true boundary,
    frames not delivered on the true boundary, frames delivered on another alignment, good
    frames, and the frame slots from each such exit to the next LOCK on the true boundary.
    Checks: after each such exit whose true sync words up to that LOCK all arrive with at most
    SYNC_ERRS errors in either polarity (Recovery's premise), SCAN takes its first candidate
    within one frame, and the LOCK on the true boundary follows within 9 frames of that
    candidate (a false candidate in CHECK when the true word passes) or 2 frames (the true
    word itself: CHECK and VERIFY); no exit by the rule from a true boundary with the random
    payload (False alignment: four suspect frames in a row on a true alignment do not
    occur); at least one exit measured with the copy; the state table derived again at every
    LOCK boundary. An exit outside the premise is counted, not checked."""
    runs = 2 if args.quick else COPY_TRUE_RUNS
    points = (6.0, 8.0) if args.quick else COPY_TRUE_POINTS_DB
    jobs = [(payload, point, run) for point in points for payload in COPY_TRUE_PAYLOADS for run in range(runs)]
    results = pool.map(run_copy_true_link, jobs, chunksize=1)
    length = model.frame_bits(COPY_TRUE_WORDS)
    candidate_bound = RECOVERY_FRAMES_CANDIDATE * length
    true_bound = 2 * length
    measured = 0
    for result in results:
        for text in result["mismatches"]:
            report.fail("model against the state table: " + text)
    for point in points:
        for payload in COPY_TRUE_PAYLOADS:
            members = [r for r in results if r["ebn0_db"] == point and r["payload"] == payload]
            slots, recoveries, unchecked = [], [], 0
            for r in members:
                name = "%s payload %.0f dB run %d (%+.0f Hz)" % (payload, point, r["run"], r["offset_hz"])
                for record in r["exits"]:
                    if record["entry_bit"] is not None:
                        slots.append((record["entry_bit"] - record["exit_bit"]) / length)
                    if not record["premise"]:
                        unchecked += 1
                        continue
                    measured += 1
                    if record["entry_bit"] is None:
                        report.fail("%s: no LOCK on the true boundary after the exit at line bit %d"
                                    % (name, record["exit_bit"]))
                        continue
                    bound = true_bound if record["candidate"] == "true" else candidate_bound
                    recovery = record["entry_bit"] - record["candidate_bit"]
                    recoveries.append(recovery)
                    if record["candidate_bit"] - record["exit_bit"] > length:
                        report.fail("%s: first candidate %d bits after the exit at line bit %d, limit %d"
                                    % (name, record["candidate_bit"] - record["exit_bit"], record["exit_bit"],
                                       length))
                    if recovery > bound:
                        report.fail("%s: LOCK on the true boundary %d bits after the %s candidate, bound %d"
                                    % (name, recovery, record["candidate"], bound))
                report.add(figure("model_copy_true_lock_run", payload=payload, ebn0_db=fmt(point, 0), run=r["run"],
                                  offset_hz="%+.0f" % r["offset_hz"], lead_bits=r["lead_bits"],
                                  first_lock_slot=r["first_lock_slot"], frames=r["frames"],
                                  rule_exits=r["rule_exits"], miss_limit_exits=r["miss_limit_exits"],
                                  not_delivered=r["not_delivered"], lost_in_lock=r["lost_in_lock"],
                                  misaligned_frames=r["misaligned_frames"], good_frames=r["good_frames"],
                                  checksum_failures=r["checksum_failures"], suspect_frames=r["suspect_frames"],
                                  copy_locks=r["copy_locks"],
                                  exit_slots=",".join("%.2f" % ((e["entry_bit"] - e["exit_bit"]) / length)
                                                      if e["entry_bit"] is not None else "never"
                                                      for e in r["exits"]) or "-"))
                if payload == "random" and r["rule_exits"]:
                    report.fail("%s: %d exits by the false-alignment rule from a true boundary, limit 0"
                                % (name, r["rule_exits"]))
            total = {key: sum(r[key] for r in members) for key in
                     ("frames", "rule_exits", "miss_limit_exits", "not_delivered", "lost_in_lock",
                      "misaligned_frames", "good_frames", "checksum_failures", "suspect_frames", "copy_locks")}
            report.add(figure("model_copy_true_lock", payload=payload, ebn0_db=fmt(point, 0), seed=COPY_TRUE_SEED[0],
                              runs=len(members), frame_words=COPY_TRUE_WORDS, copy_offset_bits=COPY_TRUE_OFFSET,
                              sync_errs=model.DEFAULTS["sync_errs"], **total,
                              exit_slots_mean=fmt(float(np.mean(slots)), 2) if slots else "-",
                              exit_slots_max=fmt(max(slots), 2) if slots else "-",
                              recovery_bits_max=max(recoveries) if recoveries else "-",
                              bound_bits=candidate_bound, exits_checked=len(recoveries),
                              exits_outside_premise=unchecked))
    if not measured:
        report.fail("no exit by the false-alignment rule from a true boundary with the copy: nothing checked")


# ---------------------------------------------------------------- LOCK time from a slow timing pull-in
# Requirements, use case 2: LOCK within 256 bit periods plus three frames of enable, under the
# use case 1 conditions. Framed links whose timing starts where the timing loop's pull-in
# takes longest (specification, Bit synchronizer; Timing lock detector and gear): 1 kbit/s
# with the timing phase 0.5 to 0.6 bit from the bit edge, and 64 kbit/s, whose narrow timing
# row pulls in slowest, within 0.05 bit of half a bit, where the strobe starts at the
# early-late detector's null. Each check has its own seed; N, lead bits, offset, amplitude
# and timing phase are drawn per link, then the frames' payloads.
LOCK_CHECKS = {
    "lock_1k": dict(seed=("lock-1k-timing-pullin", 251000), rate=1000, links=800, quick_links=40,
                    timing_phase=(0.5, 0.6),
                    # A 68 LSB gives sigma 604 LSB at 12 dB, so the ADC clips beyond 3.3 sigma only.
                    amplitude_lsb=(20.0, 68.0)),
    "lock_64k": dict(seed=("lock-64k-timing-null", 264000), rate=64000, links=4000, quick_links=200,
                     timing_phase=(0.45, 0.55),
                     # A 600 LSB gives sigma 666 LSB at 12 dB: the ADC clips beyond 2.2 sigma.
                     amplitude_lsb=(150.0, 600.0)),
}
LOCK_SYNC = 0x1ACFFC1D
LOCK_WORDS = (1, 4)                   # N uniform in 1 .. 4
LOCK_LEAD_BITS = 300                  # random lead bits, uniform in 0 .. 300
LOCK_RUN_BUDGETS = 2.0                # a link runs until its LOCK or for twice its budget
LOCK_CHUNK_BITS = 16                  # samples made and run per step, so that a link stops at LOCK


def lock_link(check, link_number):
    """One framed link of a LOCK check: (Link, frame words, lead bits, offset, budget). The
    carrier amplitude is uniform in the check's range and the noise follows from 12 dB."""
    spec = LOCK_CHECKS[check]
    rng = np.random.default_rng(np.random.SeedSequence(spec["seed"][1], spawn_key=(link_number,)))
    n_words = int(rng.integers(LOCK_WORDS[0], LOCK_WORDS[1] + 1))
    lead = int(rng.integers(0, LOCK_LEAD_BITS + 1))
    offset_hz = float(rng.uniform(*OFFSETS_HZ))
    amplitude = float(rng.uniform(*spec["amplitude_lsb"]))
    timing_phase = float(rng.uniform(*spec["timing_phase"]))
    samples_per_bit = SAMPLE_RATE / spec["rate"]
    # Eb/N0 = A^2 Ns / (4 sigma^2)
    sigma = amplitude * math.sqrt(samples_per_bit / (4.0 * 10.0 ** (EBN0_DB / 10.0)))
    budget = ACQUISITION_BUDGET_BITS + ACQUISITION_FRAMES * model.frame_bits(n_words)
    run_bits = int(math.ceil(LOCK_RUN_BUDGETS * budget))
    link = Link(spec["rate"], offset_hz, run_bits,
                np.random.SeedSequence(spec["seed"][1], spawn_key=(link_number, 1)), sigma=sigma)
    link.timing_phase = timing_phase
    pieces = [rng.integers(0, 2, lead).astype(np.int64)]
    total = lead
    while total < run_bits + 2:
        frame = usher_tx.format_frame(LOCK_SYNC, [int(w) for w in rng.integers(0, 1 << 16, n_words)])
        pieces.append(frame.astype(np.int64))
        total += len(frame)
    link.bits = np.concatenate(pieces)
    return link, n_words, lead, offset_hz, budget


def run_lock_link(job):
    """LOCK time of one link (bit periods from enable; None: not within its run)."""
    check, link_number, constants = job
    apply_constants(constants)
    link, n_words, lead, offset_hz, budget = lock_link(check, link_number)
    rate = LOCK_CHECKS[check]["rate"]
    settings = channel_settings(rate, SHIFTS[rate], LOCK_SYNC, n_words)
    channel = model.ChannelModel(settings)
    lock_bits = None
    for start, samples in link.chunks(int(LOCK_CHUNK_BITS * link.samples_per_bit)):
        channel.run(samples, start)
        entries = [index for index, entering in channel.lock_events if entering]
        if entries:
            lock_bits = (entries[0] + 1) / link.samples_per_bit
            break
    return dict(link=link_number, frame_words=n_words, lead_bits=lead, offset_hz=offset_hz,
                amplitude=link.amplitude, sigma=link.sigma,
                timing_phase=link.timing_phase, lock_bits=lock_bits, budget=budget,
                run_bits=link.n_samples / link.samples_per_bit)


def lock_check(pool, args, report, check):
    """LOCK within 256 bit periods plus three frames of enable on the check's framed links,
    +-200 Hz, 12 dB: every link, none missing."""
    spec = LOCK_CHECKS[check]
    name = "model_" + check
    links = spec["quick_links"] if args.quick else spec["links"]
    results = pool.map(run_lock_link, [(check, number, CONSTANTS) for number in range(links)], chunksize=4)
    misses = []
    for r in results:
        # One line per link in the report file; only the misses are printed.
        line = figure_line(name + "_link", link=r["link"], frame_words=r["frame_words"],
                           lead_bits=r["lead_bits"], offset_hz="%+.1f" % r["offset_hz"],
                           amplitude_lsb=fmt(r["amplitude"]), sigma_lsb=fmt(r["sigma"]),
                           timing_phase="%.3f" % r["timing_phase"], lock_bits=fmt(r["lock_bits"]),
                           budget=r["budget"])
        report.add(line)
        if r["lock_bits"] is None or r["lock_bits"] > r["budget"]:
            misses.append(r)
            print(line, flush=True)
            report.fail("link %d (N = %d, %d lead bits, %+.1f Hz, timing phase %.3f bit): LOCK after %s bit "
                        "periods, budget %d%s" % (r["link"], r["frame_words"], r["lead_bits"], r["offset_hz"],
                                                  r["timing_phase"], fmt(r["lock_bits"]), r["budget"],
                                                  "" if r["lock_bits"] is not None else
                                                  " (run of %.0f)" % r["run_bits"]))
    ratios = [(r["lock_bits"] / r["budget"] if r["lock_bits"] is not None else float("inf"), r) for r in results]
    worst_ratio, worst_link = max(ratios, key=lambda item: item[0])
    locked = [r["lock_bits"] for r in results if r["lock_bits"] is not None]
    report.add(figure(name, seed=spec["seed"][0], rate=spec["rate"], links=len(results), misses=len(misses),
                      limit=0, worst_lock_bits=fmt(worst_link["lock_bits"]), worst_budget=worst_link["budget"],
                      worst_ratio="%.3f" % worst_ratio if worst_link["lock_bits"] is not None else "never",
                      worst_link=worst_link["link"],
                      median_lock_bits=fmt(float(np.median(locked)) if locked else None),
                      median_ratio="%.3f" % float(np.median([ratio for ratio, _ in ratios]))))


def mode_lock_1k(pool, args, report):
    """1 kbit/s, 800 links with the timing phase in 0.5 .. 0.6 bit, amplitude 20 .. 68 LSB."""
    lock_check(pool, args, report, "lock_1k")


def mode_lock_64k(pool, args, report):
    """64 kbit/s, 4,000 links with the timing phase in 0.45 .. 0.55 bit (the early-late
    detector's null), amplitude 150 .. 600 LSB."""
    lock_check(pool, args, report, "lock_64k")


MODES = {"study": mode_study, "acquisition_1k": mode_acquisition_1k, "acquisition": mode_acquisition,
         "agc_steps": mode_agc_steps, "ber": mode_ber, "level_sweep": mode_level_sweep,
         "false_lock": mode_false_lock, "copy_true_lock": mode_copy_true_lock, "lock_1k": mode_lock_1k,
         "lock_64k": mode_lock_64k}


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=sorted(MODES))
    parser.add_argument("--quick", action="store_true", help="fewer seeds and shorter runs")
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    parser.add_argument("--rate", type=int, default=1000, choices=sorted(SHIFTS), help="bit rate of 'acquisition'")
    parser.add_argument("--bits", type=int, default=600, help="bits per link of 'acquisition' (and _1k)")
    parser.add_argument("--report", help="also write the FIGURE lines and the result to this file")
    parser.add_argument("--row", action="append", default=[], help="RATE:kp,ki,kf,bit_kp,bit_ki instead of the table")
    parser.add_argument("--set", action="append", default=[], help="NAME=VALUE: another model constant")
    args = parser.parse_args(argv)
    report = Report(args.report)
    for item in args.row:
        rate, values = item.split(":")
        SHIFTS[int(rate)] = tuple(int(v) for v in values.split(","))
        for position, (table_rate, ns, _) in enumerate(TABLE):
            if table_rate == int(rate):
                TABLE[position] = (table_rate, ns, SHIFTS[int(rate)])
    for item in args.set:
        name, value = item.split("=")
        CONSTANTS[name] = int(value)
    if args.row or args.set:
        report.add(figure("model_alternative", rows=" ".join(args.row) or "-", constants=" ".join(args.set) or "-"))
    with multiprocessing.Pool(args.jobs) as pool:
        MODES[args.mode](pool, args, report)
    return report.finish("model_loop_" + args.mode)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
