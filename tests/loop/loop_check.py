# Analysis of the loop tests: compares the probe's per-strobe RTL trace with the receiver
# model's trace bit for bit, measures carrier, timing and AGC settling against the line's
# true phases and bits, and checks each test's figures. Prints FIGURE lines, then PASS or FAIL.
# Run: python3 tests/loop/loop_check.py TEST OUT_DIR   (TEST: acquisition, stability,
# inverted, fullscale, level_sweep, agc_steps; OUT_DIR holds the stimulus, trace.txt, tb.log)
import json
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
import usher_model as model  # noqa: E402
import usher_tx  # noqa: E402

PHASE_W = 24
ACC_W = model.acc_w(12)
SAMPLE_RATE = usher_tx.SAMPLE_RATE
CARRIER_INC = model.DEFAULTS["carrier_inc"]
TRACE_COLUMNS = ("cycle", "channel", "index", "mid", "restart", "carrier_freq", "carrier_phase", "carrier_step",
                 "agc_code", "agc_average", "bit_phase", "bit_rate_adjust", "phase_error", "timing_error",
                 "bit_decision", "norm_i", "norm_q", "fll_error", "lock_average", "carrier_lock",
                 "timing_average", "timing_lock")
DUMP_COLUMNS = ("cycle", "channel", "mid", "dump_i", "dump_q", "bit_sum", "peak_i", "peak_q")
COMPARED = ("index", "mid", "carrier_freq", "carrier_phase", "agc_code", "agc_average", "bit_phase",
            "bit_rate_adjust", "phase_error", "timing_error", "norm_i", "norm_q", "fll_error", "lock_average",
            "carrier_lock", "timing_average", "timing_lock")

# Settled (doc/verification_loops.rst): each condition holds from the settle point to the end.
WINDOW_BITS = 16             # trailing window of every settle measure, in bit periods
FREQ_BAND_HZ = 50.0          # window mean of the carrier frequency error (a quarter of 200 Hz)
PHASE_BAND_DEG = 30.0        # window RMS of the carrier phase error, modulo 180 degrees
TIMING_BAND_BITS = 0.125     # window mean of |receiver bit boundary - line boundary|
AGC_STEPS = 2                # AGC gain code within two fine steps (about 2 dB) of its final value
TED_MEAN_LIMIT = 0.05        # |mean timing error| / mean |norm_i| after the settle point
AGC_LOW, AGC_HIGH = model.AGC_LOW, model.AGC_HIGH
AGC_AVG_SCALE = float(1 << model.AGC_AVG_FRAC)   # agc_average carries AGC_AVG_FRAC fraction bits
AGC_STEPS_PER_KBIT = 1.0     # loop_agc_steps: at most one gain step per 1,000 bits after the budget
POLARITY_WINDOW = 31         # majority vote window of the Costas polarity (slip detector)
BURST_BITS, BURST_ERRORS = 32, 3


def trailing(values, window):
    """Mean of the last 'window' values at each position (NaN before a full window)."""
    values = np.asarray(values, dtype=np.float64)
    out = np.full(len(values), np.nan)
    if len(values) >= window:
        total = np.cumsum(np.concatenate([[0.0], values]))
        out[window - 1:] = (total[window:] - total[:-window]) / window
    return out


def first_entry(good, at):
    where = np.flatnonzero(good)
    return float(at[where[0]]) if len(where) else None


class TracedChannel(model.ChannelModel):
    """The model's channel with the dumped sums of each strobe recorded as well."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.dumps = []

    def _strobe(self, sample, carrier_phase, carrier_adv, bit_adv, mid, index):
        ctx = self.context
        dco_sin, dco_cos = model.dco_lookup(model.table_address(carrier_phase))
        mix_i, mix_q = model.mixer(sample, dco_sin, dco_cos)
        sum_i = ctx["acc_i"] + mix_i
        self.dumps.append((index, mid, sum_i, ctx["acc_q"] + mix_q, ctx["first_half_i"] + sum_i))
        super()._strobe(sample, carrier_phase, carrier_adv, bit_adv, mid, index)


class Check:
    def __init__(self, name):
        self.name = name
        self.failures = []

    def fail(self, text):
        self.failures.append(text)
        print("ERROR loop_%s: %s" % (self.name, text))

    def figure(self, name, **values):
        print("FIGURE %s %s" % (name, " ".join("%s=%s" % (k, v) for k, v in values.items())))

    def finish(self):
        if self.failures:
            print("FAIL loop_%s: %d checks failed (first: %s)" % (self.name, len(self.failures), self.failures[0]))
            return 1
        print("PASS loop_%s" % self.name)
        return 0


def read_trace(path):
    trace, dumps = {}, {}
    with open(path) as handle:
        for line in handle:
            kind = line[:1]
            if kind == "T":
                values = [int(v) for v in line.split()[1:]]
                if len(values) != len(TRACE_COLUMNS):
                    raise ValueError("trace line with %d fields, %d expected: %s" % (len(values), len(TRACE_COLUMNS),
                                                                                    line.strip()))
                trace.setdefault(values[1], []).append(values)
            elif kind == "D":
                values = [int(v) for v in line.split()[1:]]
                dumps.setdefault(values[1], []).append(values)
            elif kind != "H":
                raise ValueError("unparsed trace line: " + line.strip())
    as_columns = lambda rows, names: {n: np.asarray([r[k] for r in rows], dtype=np.int64) for k, n in enumerate(names)}
    return ({ch: as_columns(rows, TRACE_COLUMNS) for ch, rows in trace.items()},
            {ch: as_columns(rows, DUMP_COLUMNS) for ch, rows in dumps.items()})


def tb_result(out_dir):
    """(passed, frames figure per channel) from the testbench log."""
    passed, frames = False, {}
    with open(os.path.join(out_dir, "tb.log")) as handle:
        for line in handle:
            if line.startswith("PASS tb_top"):
                passed = True
            if line.startswith("FIGURE frames "):
                fields = dict(item.split("=") for item in line.split()[2:])
                frames[int(fields["channel"])] = {k: int(v) for k, v in fields.items()}
    return passed, frames


class Channel:
    """One channel's line truth, model run and RTL trace, and its loop figures."""

    def __init__(self, number, chan, stim, rtl, rtl_dumps):
        self.number = number
        self.chan = chan
        rows = np.asarray(stim["cfg_%d" % number]).reshape(-1, len(model.CFG_COLUMNS))
        if len(rows) != 1 or rows[0][0] != 0 or rows[0][1] != 1:
            raise ValueError("channel %d: loop cases have one enabling cfg write at sample 0" % number)
        self.settings = dict(zip(model.CFG_COLUMNS, (int(v) for v in rows[0])))
        self.samples = np.asarray(stim["samples_%d" % number], dtype=np.int64)
        self.line_bits = np.asarray(stim["bits_%d" % number], dtype=np.int64)
        self.bit_rate = float(chan["bit_rate"])
        self.ns = SAMPLE_RATE / self.bit_rate
        self.offset_hz = float(chan.get("carrier_offset_hz", 0.0))
        self.inverted = bool(chan.get("inverted", False))
        self.model = TracedChannel(self.settings, number, trace=True)
        self.model.run(self.samples, 0)
        self.mtrace = self.model.trace_arrays()
        self.rtl = rtl
        self.rtl_dumps = rtl_dumps

    # ------------------------------------------------------------ RTL against the model
    def compare(self, check):
        """Bit-exact comparison of every strobe record, the decisions and the dumped sums."""
        rtl, ref = self.rtl, self.mtrace
        if rtl is None:
            check.fail("channel %d: no RTL trace records" % self.number)
            return False
        count = min(len(rtl["index"]), len(ref["index"]))
        ok = len(rtl["index"]) == len(ref["index"])
        if not ok:
            check.fail("channel %d: %d RTL strobe records, the model has %d" % (self.number, len(rtl["index"]),
                                                                                len(ref["index"])))
        first_bad = None
        for name in COMPARED:
            bad = np.flatnonzero(rtl[name][:count] != ref[name][:count])
            if len(bad) and (first_bad is None or bad[0] < first_bad[0]):
                first_bad = (bad[0], name)
        if first_bad is not None:
            k, name = first_bad
            check.fail("channel %d: RTL differs from the model at strobe %d (sample %d) in %s: RTL %d, model %d"
                       % (self.number, k, ref["index"][k], name, rtl[name][k], ref[name][k]))
            ok = False
        rtl_bits = rtl["bit_decision"][rtl["mid"] == 0]
        ref_bits = np.asarray([b[1] for b in self.model.bits], dtype=np.int64)
        n = min(len(rtl_bits), len(ref_bits))
        bad = np.flatnonzero(rtl_bits[:n] != ref_bits[:n])
        if len(bad) or len(rtl_bits) != len(ref_bits):
            check.fail("channel %d: bit decisions differ from the model (%d RTL, %d model, first difference at bit %s)"
                       % (self.number, len(rtl_bits), len(ref_bits), bad[0] if len(bad) else "-"))
            ok = False
        ref_dump = np.asarray(self.model.dumps, dtype=np.int64).reshape(-1, 5)
        dumps = self.rtl_dumps
        if dumps is None or len(dumps["dump_i"]) != len(ref_dump):
            check.fail("channel %d: dumped-sum records differ in number from the model" % self.number)
            ok = False
        else:
            for column, name in ((2, "dump_i"), (3, "dump_q"), (4, "bit_sum")):
                bad = np.flatnonzero(dumps[name] != ref_dump[:, column])
                if len(bad):
                    check.fail("channel %d: %s differs from the model's exact sum at strobe %d: RTL %d, model %d"
                               % (self.number, name, bad[0], dumps[name][bad[0]], ref_dump[bad[0], column]))
                    ok = False
        self.exact = ok
        return ok

    # ------------------------------------------------------------ figures against the line
    def analyse(self, budget_bits):
        tr = self.rtl if self.rtl is not None else self.mtrace
        index = tr["index"]
        mid = tr["mid"] == 1
        periods = (index + 1) / self.ns
        chan = self.chan
        # Carrier frequency and phase against the line carrier (the DCO phase is for sample index + 1).
        freq_hz = tr["carrier_freq"] / 2.0 ** (model.FREQ_FRAC + PHASE_W) * SAMPLE_RATE \
            + (CARRIER_INC - 0.2 * 2 ** PHASE_W) / 2 ** PHASE_W * SAMPLE_RATE
        self.freq_err = freq_hz - self.offset_hz
        n_next = (index + 1).astype(np.float64)
        line_cycles = np.mod(n_next * ((usher_tx.CARRIER_HZ + self.offset_hz) / SAMPLE_RATE), 1.0)
        line_angle = 2 * math.pi * line_cycles + math.radians(float(chan["carrier_phase_deg"]))
        address = tr["carrier_phase"] >> (PHASE_W - 10)
        dco_angle = 2 * math.pi * (address + 0.5) / 1024.0
        delta = np.angle(np.exp(1j * (line_angle - dco_angle)))
        self.phase_err_deg = np.degrees(np.angle(np.exp(2j * delta)) / 2.0)
        self.lock_point_pi = np.abs(delta) > math.pi / 2
        # Bit decisions and timing against the line bits.
        bnd = ~mid
        b_index = index[bnd]
        boundary = self._position(b_index + 0.5)
        line_bit = np.rint(boundary).astype(np.int64)
        timing_offset = boundary - line_bit
        keep = (line_bit >= 1) & (line_bit <= len(self.line_bits))
        b_periods = periods[bnd][keep]
        decision = tr["bit_decision"][bnd][keep] if self.rtl is not None else \
            np.asarray([b[1] for b in self.model.bits], dtype=np.int64)[keep]
        flip = decision ^ self.line_bits[line_bit[keep] - 1]
        self.b_periods, self.flip, self.timing_offset = b_periods, flip, timing_offset[keep]
        self.line_bit = line_bit[keep]
        self.polarity = int(flip[-1]) if len(flip) else 0
        votes = np.convolve(2 * flip - 1, np.ones(POLARITY_WINDOW, dtype=np.int64), mode="same")
        self.polarity = int(votes[-POLARITY_WINDOW] > 0) if len(votes) > POLARITY_WINDOW else self.polarity
        self.window_polarity = (votes > 0).astype(np.int64)

        def settle(bad, at):
            """Bit periods from enable after which 'bad' never holds again (None: never)."""
            bad = np.asarray(bad, dtype=bool)
            if not len(bad) or bad[-1]:
                return None
            where = np.flatnonzero(bad)
            return float(at[where[-1] + 1]) if len(where) else float(at[0])

        strobes = int(2 * WINDOW_BITS)
        freq_mean = trailing(self.freq_err, strobes)
        phase_rms = np.sqrt(trailing(self.phase_err_deg ** 2, strobes))
        timing_mean = trailing(np.abs(self.timing_offset), WINDOW_BITS)
        freq_bits = settle(~(np.abs(freq_mean) <= FREQ_BAND_HZ), periods)
        phase_bits = settle(~(phase_rms <= PHASE_BAND_DEG), periods)
        data_bits = settle(flip != self.polarity, b_periods)
        self.carrier_parts = (freq_bits, phase_bits, data_bits)
        self.carrier_bits = None if None in self.carrier_parts else max(self.carrier_parts)
        self.carrier_entry = first_entry(np.abs(freq_mean) <= FREQ_BAND_HZ, periods)
        self.timing_bits = settle(~(timing_mean <= TIMING_BAND_BITS), b_periods)
        self.timing_entry = first_entry(timing_mean <= TIMING_BAND_BITS, b_periods)
        final_code = tr["agc_code"][-1]
        average = tr["agc_average"].astype(np.float64) / AGC_AVG_SCALE
        avg_mean = trailing(average, strobes)
        self.agc_bits = settle((np.abs(tr["agc_code"] - final_code) > AGC_STEPS)
                               | ~((avg_mean >= AGC_LOW) & (avg_mean <= AGC_HIGH)), periods)
        self.agc_constant_bits = settle(tr["agc_code"] != final_code, periods)
        self.agc_steps_after = int(np.count_nonzero(np.diff(tr["agc_code"][periods > budget_bits])))
        self.agc_bits_after = float(periods[-1] - budget_bits) if len(periods) else 0.0
        self.agc_code = int(final_code)
        self.lock_first = first_entry(tr["carrier_lock"] == 1, periods)
        self.lock_drops_after = int(np.count_nonzero(np.diff(tr["carrier_lock"][periods > budget_bits]) < 0))
        late_f = periods > budget_bits
        self.freq_peak_after = float(np.nanmax(np.abs(freq_mean[late_f]))) if late_f.any() else float("nan")
        late_t = b_periods > budget_bits
        self.timing_peak_after = float(np.nanmax(timing_mean[late_t])) if late_t.any() else float("nan")
        parts = (self.carrier_bits, self.timing_bits, self.agc_bits)
        self.settle_bits = None if None in parts else max(parts)
        after = periods > budget_bits
        mids = after & mid
        arm = float(np.mean(np.abs(tr["norm_i"][mids]))) if mids.any() else 0.0
        self.arm = arm
        self.ted_mean = float(np.mean(tr["timing_error"][mids])) / arm if mids.any() and arm else float("nan")
        self.agc_avg_mean = float(np.mean(average[after])) if after.any() else float("nan")
        self.agc_in_band = float(np.mean((average[after] >= AGC_LOW) & (average[after] <= AGC_HIGH))) \
            if after.any() else 0.0
        self.freq_rms = float(np.std(self.freq_err[after])) if after.any() else float("nan")
        self.phase_rms = float(np.sqrt(np.mean(self.phase_err_deg[after] ** 2))) if after.any() else float("nan")
        self.timing_rms = float(np.std(self.timing_offset[b_periods > budget_bits])) if (b_periods > budget_bits).any() else float("nan")
        # Slips after the budget: polarity changes, error bursts, repeated or skipped bits.
        late = b_periods > budget_bits
        self.bits_after = int(late.sum())
        errors = (flip != self.polarity) & late
        self.errors_after = int(errors.sum())
        self.carrier_slips = int(np.count_nonzero(np.diff(self.window_polarity[late]))) if late.sum() > 1 else 0
        self.timing_slips = int(np.count_nonzero(np.diff(self.line_bit[late]) != 1)) if late.sum() > 1 else 0
        window = np.convolve(errors.astype(np.int64), np.ones(BURST_BITS, dtype=np.int64), mode="same")
        self.bursts = int(np.count_nonzero(np.diff((window >= BURST_ERRORS).astype(np.int64)) == 1))
        self.lock_point = int(np.round(np.mean(self.lock_point_pi[after]))) if after.any() else -1

    def _position(self, n):
        chan = self.chan
        n = np.asarray(n, dtype=np.float64)
        bits_per_sample = self.bit_rate / SAMPLE_RATE
        drift = 1e-6 * float(chan.get("timing_drift_ppm_per_s", 0.0)) * n * n / (2.0 * SAMPLE_RATE)
        return float(chan["timing_phase"]) + bits_per_sample * (n * (1.0 + 1e-6 * float(chan.get("timing_ppm", 0.0))) + drift)


def fmt(value, digits=1):
    if value is None:
        return "never"
    return ("%%.%df" % digits) % value


def load(out_dir):
    with open(os.path.join(out_dir, "scenario.json")) as handle:
        scenario = json.load(handle)
    stim = dict(np.load(os.path.join(out_dir, "stim.npz")))
    rtl, dumps = read_trace(os.path.join(out_dir, "trace.txt"))
    defaults = scenario.get("defaults", {})
    channels = []
    for entry in scenario["channels"]:
        chan = dict(defaults)
        chan.update(entry)
        number = int(chan["channel"])
        channels.append(Channel(number, chan, stim, rtl.get(number), dumps.get(number)))
    return scenario, channels


def common(check, scenario, channels, out_dir, budget):
    passed, frames = tb_result(out_dir)
    if not passed:
        check.fail("the top-level testbench did not pass (frames or lock events against the model, see its log)")
    exact = 0
    for channel in channels:
        exact += channel.compare(check)
        channel.analyse(budget)
    check.figure("loop_rtl_model", test=check.name, channels=len(channels), exact=exact,
                 strobes=sum(len(c.mtrace["index"]) for c in channels))
    return frames


def report_settle(check, channel, budget, figure="loop_settle", gate=True, **extra):
    values = dict(channel=channel.number)
    values.update(extra)
    values.update(rate=int(channel.bit_rate), offset_hz=fmt(channel.offset_hz, 0),
                  carrier_bits=fmt(channel.carrier_bits), timing_bits=fmt(channel.timing_bits),
                  agc_bits=fmt(channel.agc_bits), limit=budget)
    check.figure(figure, **values)
    freq_bits, phase_bits, data_bits = channel.carrier_parts
    check.figure(figure + "_detail", channel=channel.number, freq_bits=fmt(freq_bits), phase_bits=fmt(phase_bits),
                 data_bits=fmt(data_bits), carrier_entry_bits=fmt(channel.carrier_entry),
                 timing_entry_bits=fmt(channel.timing_entry), agc_constant_bits=fmt(channel.agc_constant_bits),
                 agc_steps_after_budget=channel.agc_steps_after, freq_peak_after_budget_hz=fmt(channel.freq_peak_after, 1),
                 timing_peak_after_budget_bits=fmt(channel.timing_peak_after, 3), agc_code=channel.agc_code,
                 agc_average=fmt(channel.agc_avg_mean, 0), carrier_lock_bits=fmt(channel.lock_first),
                 carrier_lock_drops_after_budget=channel.lock_drops_after,
                 agc_in_band=fmt(channel.agc_in_band, 3), ted_mean=fmt(channel.ted_mean, 3),
                 freq_rms_hz=fmt(channel.freq_rms, 2), phase_rms_deg=fmt(channel.phase_rms, 1),
                 timing_rms_bits=fmt(channel.timing_rms, 3), polarity=channel.polarity)
    for name, value in (("carrier", channel.carrier_bits), ("timing", channel.timing_bits), ("agc", channel.agc_bits)):
        if gate and (value is None or value > budget):
            check.fail("channel %d (%d bit/s, %+.0f Hz): %s loop settled after %s bit periods, above the %d budget"
                       % (channel.number, channel.bit_rate, channel.offset_hz, name, fmt(value), budget))
    if not math.isnan(channel.ted_mean) and abs(channel.ted_mean) > TED_MEAN_LIMIT:
        check.fail("channel %d: mean timing error %.3f of the arm amplitude after settling" % (channel.number,
                                                                                               channel.ted_mean))


# ---------------------------------------------------------------- the five tests
def test_acquisition(check, scenario, channels, out_dir, budget):
    common(check, scenario, channels, out_dir, budget)
    for channel in channels:
        report_settle(check, channel, budget)


def test_stability(check, scenario, channels, out_dir, budget):
    common(check, scenario, channels, out_dir, budget)
    for channel in channels:
        report_settle(check, channel, budget, figure="loop_stability_settle", gate=False, ns=int(round(channel.ns)))
        check.figure("loop_stability", channel=channel.number, ns=int(round(channel.ns)), rate=int(channel.bit_rate),
                     offset_hz=fmt(channel.offset_hz, 0), bits_after_settle_budget=channel.bits_after,
                     errors=channel.errors_after, carrier_slips=channel.carrier_slips,
                     timing_slips=channel.timing_slips, error_bursts=channel.bursts)
        if channel.carrier_slips or channel.timing_slips or channel.bursts:
            check.fail("channel %d (Ns %d): %d carrier slips, %d timing slips, %d error bursts after the budget"
                       % (channel.number, round(channel.ns), channel.carrier_slips, channel.timing_slips,
                          channel.bursts))


def test_inverted(check, scenario, channels, out_dir, budget):
    frames = common(check, scenario, channels, out_dir, budget)
    for channel in channels:
        report_settle(check, channel, budget, figure="loop_inverted_settle", gate=False)
        _, phase_bits, data_bits = channel.carrier_parts
        if phase_bits is None or phase_bits > budget or data_bits is None or data_bits > budget:
            check.fail("channel %d: carrier not phase locked with consistent decisions within the budget"
                       " (phase %s, decisions %s bit periods)" % (channel.number, fmt(phase_bits), fmt(data_bits)))
        expected = int(channel.inverted) ^ channel.lock_point
        fs_polarity = channel.model.bits[-1][2] if channel.model.bits else -1
        got = frames.get(channel.number, {})
        check.figure("loop_inverted", channel=channel.number, inverted=int(channel.inverted),
                     lock_point_deg=180 * channel.lock_point, bit_polarity=channel.polarity,
                     expected_polarity=expected, frame_sync_polarity=fs_polarity,
                     frames_matched=got.get("matched", 0), frames_good=got.get("good", 0))
        if channel.lock_point < 0 or channel.polarity != expected:
            check.fail("channel %d: decided bits have polarity %d, the carrier lock point predicts %d"
                       % (channel.number, channel.polarity, expected))
        if fs_polarity != channel.polarity:
            check.fail("channel %d: frame sync polarity %d does not resolve the bit polarity %d"
                       % (channel.number, fs_polarity, channel.polarity))
        if got.get("matched", 0) == 0 or got.get("good", 0) == 0:
            check.fail("channel %d: no good frame delivered and matched" % channel.number)


def test_fullscale(check, scenario, channels, out_dir, budget):
    frames = common(check, scenario, channels, out_dir, budget)
    acc_max = 2 ** (ACC_W - 1) - 1
    window_max = 2951 * 2048
    for channel in channels:
        report_settle(check, channel, budget, figure="loop_fullscale_settle", gate=False)
        dumps = channel.rtl_dumps
        if dumps is None:
            continue
        got = frames.get(channel.number, {})
        peak = int(max(dumps["peak_i"].max(), dumps["peak_q"].max()))
        check.figure("loop_fullscale", channel=channel.number, mode=channel.chan.get("level", {}).get("mode"),
                     max_dump_i=int(np.abs(dumps["dump_i"]).max()), max_dump_q=int(np.abs(dumps["dump_q"]).max()),
                     max_running_sum=peak, max_bit_sum=int(np.abs(dumps["bit_sum"][dumps["mid"] == 0]).max()),
                     acc_limit=acc_max, bit_sum_limit=2 ** ACC_W - 1, half_window_bound=window_max,
                     norm_saturated=int(np.count_nonzero(np.abs(channel.rtl["norm_i"]) == model.NORM_MAX)),
                     frames_matched=got.get("matched", 0))
        if peak > acc_max:
            check.fail("channel %d: running sum %d beyond the ACC_W range" % (channel.number, peak))
        if got.get("matched", 0) == 0:
            check.fail("channel %d: no frame delivered and matched against the model" % channel.number)


def test_level_sweep(check, scenario, channels, out_dir, budget):
    frames = common(check, scenario, channels, out_dir, budget)
    tolerance = int(scenario["loop"]["settle_tolerance_bits"])
    reference = int(scenario["loop"]["reference_channel"])
    ref = [c for c in channels if c.number == reference][0]
    amplitudes = [float(c.chan["level"]["amplitude_lsb"]) for c in channels]
    check.figure("loop_level_range", db=fmt(20 * math.log10(max(amplitudes) / min(amplitudes)), 1),
                 max_lsb=fmt(max(amplitudes), 1), min_lsb=fmt(min(amplitudes), 1))
    for channel in channels:
        amplitude = float(channel.chan["level"]["amplitude_lsb"])
        report_settle(check, channel, budget, figure="loop_level_settle", gate=False, amplitude_lsb=fmt(amplitude, 1))
        got = frames.get(channel.number, {})
        check.figure("loop_level", channel=channel.number, amplitude_lsb=fmt(amplitude, 1),
                     agc_code=channel.agc_code, agc_average=fmt(channel.agc_avg_mean, 0),
                     agc_in_band=fmt(channel.agc_in_band, 3), arm=fmt(channel.arm, 0),
                     frames_matched=got.get("matched", 0), locks=got.get("locks", 0))
        if not (AGC_LOW <= channel.agc_avg_mean <= AGC_HIGH):
            check.fail("channel %d: AGC average %.0f outside %d..%d" % (channel.number, channel.agc_avg_mean,
                                                                         AGC_LOW, AGC_HIGH))
        if got.get("locks", 0) == 0 or got.get("matched", 0) == 0:
            check.fail("channel %d (amplitude %.1f): no LOCK or no matched frame" % (channel.number, amplitude))
        for name, value, ref_value in (("carrier frequency entry", channel.carrier_entry, ref.carrier_entry),
                                       ("carrier phase", channel.carrier_parts[1], ref.carrier_parts[1]),
                                       ("decision", channel.carrier_parts[2], ref.carrier_parts[2]),
                                       ("timing entry", channel.timing_entry, ref.timing_entry)):
            if value is None or ref_value is None or abs(value - ref_value) > tolerance:
                check.fail("channel %d (amplitude %.1f): %s settle %s bit periods against %s at the reference level,"
                           " beyond the %d tolerance" % (channel.number, amplitude, name, fmt(value), fmt(ref_value),
                                                        tolerance))


def test_agc_steps(check, scenario, channels, out_dir, budget):
    common(check, scenario, channels, out_dir, budget)
    for channel in channels:
        report_settle(check, channel, budget, figure="loop_agc_steps_settle", gate=False)
        bits = channel.agc_bits_after
        per_kbit = 1000.0 * channel.agc_steps_after / bits if bits > 0 else float("nan")
        check.figure("loop_agc_steps", channel=channel.number, rate=int(channel.bit_rate),
                     offset_hz=fmt(channel.offset_hz, 0), steps_after_budget=channel.agc_steps_after,
                     bits_after_budget=fmt(bits, 0), steps_per_1000_bits=fmt(per_kbit, 2),
                     limit=fmt(AGC_STEPS_PER_KBIT, 2), agc_code=channel.agc_code,
                     carrier_lock_drops_after_budget=channel.lock_drops_after)
        if bits < 1000.0:
            check.fail("channel %d: only %.0f bits after the budget, fewer than the 1,000 the figure needs"
                       % (channel.number, bits))
        elif not per_kbit <= AGC_STEPS_PER_KBIT:
            check.fail("channel %d (%d bit/s, %+.0f Hz): %d AGC steps in %.0f bits after the budget, %.2f per 1,000"
                       " bits, above %.0f" % (channel.number, channel.bit_rate, channel.offset_hz,
                                               channel.agc_steps_after, bits, per_kbit, AGC_STEPS_PER_KBIT))


TESTS = {"acquisition": test_acquisition, "stability": test_stability, "inverted": test_inverted,
         "fullscale": test_fullscale, "level_sweep": test_level_sweep, "agc_steps": test_agc_steps}


def main(argv):
    if len(argv) != 3 or argv[1] not in TESTS:
        raise SystemExit("loop_check.py {%s} OUT_DIR" % ",".join(TESTS))
    check = Check(argv[1])
    try:
        scenario, channels = load(argv[2])
        budget = int(scenario["loop"]["budget_bits"])
        TESTS[argv[1]](check, scenario, channels, argv[2], budget)
    except (OSError, ValueError, KeyError, IndexError) as error:
        check.fail("analysis could not run: %s" % error)
    return check.finish()


if __name__ == "__main__":
    sys.exit(main(sys.argv))
