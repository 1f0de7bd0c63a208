# Use-case tests at the top level: builds the stimulus and the model's expected frames for a
# scenario, runs the Verilator testbench and checks the log (scoreboard and use-case monitor)
# against the use case. Prints FIGURE lines and a final PASS or FAIL line.
import json
import math
import os
import re
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
STIM_TOOL = os.path.join(ROOT, "tests", "model", "usher_stim.py")
SAMPLE_RATE = 5.0e6
SAMPLES_PER_MS = 5000
CHANNELS = 8
MAXLEN = 256
SIM_TIMEOUT_S = 900
# A cfg write applies once its channel has no sample in the pipeline: a few tens of cycles.
APPLY_CYCLES = 64
FIELD = re.compile(r"(\w+)=(\S+)")


class Checks:
    """Collects named checks; every failure is printed and fails the test."""

    def __init__(self, name):
        self.name = name
        self.failures = []

    def expect(self, condition, text):
        print("CHECK %s %s" % ("ok  " if condition else "FAIL", text))
        if not condition:
            self.failures.append(text)
        return condition

    def finish(self):
        if self.failures:
            print("FAIL %s: %d checks failed, first: %s" % (self.name, len(self.failures), self.failures[0]))
            return 1
        print("PASS %s" % self.name)
        return 0


# ---------------------------------------------------------------- stimulus, model, simulation

def run_tool(args, log_path):
    with open(log_path, "a") as log:
        log.write("$ " + " ".join(args) + "\n")
        log.flush()
        return subprocess.run(args, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT).returncode


def generate(scenario, out_dir, edit=None):
    """Stimulus and expected frames for one scenario into out_dir; None on success. With an
    edit, the stimulus is written as text (stim.txt) and the edit applied to it."""
    os.makedirs(out_dir, exist_ok=True)
    log_path = os.path.join(out_dir, "generate.log")
    open(log_path, "w").close()
    scenario_path = os.path.join(out_dir, "scenario.json")
    with open(scenario_path, "w") as handle:
        json.dump(scenario, handle, indent=1)
    text = ["--text"] if edit is not None else []
    if run_tool([sys.executable, STIM_TOOL, "stim", scenario_path, out_dir] + text, log_path):
        return "stimulus generation failed (see %s)" % os.path.basename(log_path)
    if edit is not None:
        edit(out_dir)
    if run_tool([sys.executable, STIM_TOOL, "expect", out_dir], log_path):
        return "model expectation failed (see %s)" % os.path.basename(log_path)
    return None


def simulate(testbench, out_dir, extra_args=()):
    """Runs the testbench with the scenario's plusargs and its random-initial-state seed;
    returns its exit status (-1: time-out)."""
    with open(os.path.join(out_dir, "plusargs.txt")) as handle:
        args = handle.read().split()
    with open(os.path.join(out_dir, "init_seed.txt")) as handle:
        init_seed = int(handle.read().strip())
    args += list(extra_args) + ["+verilator+rand+reset+2", "+verilator+seed+%d" % init_seed]
    log_path = os.path.join(out_dir, "sim.log")
    with open(log_path, "w") as log:
        try:
            status = subprocess.run([testbench] + args, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT,
                                    timeout=SIM_TIMEOUT_S).returncode
        except subprocess.TimeoutExpired:
            log.write("usecase_run: simulation time-out after %d s\n" % SIM_TIMEOUT_S)
            status = -1
        except OSError as error:
            log.write("usecase_run: cannot start the testbench: %s\n" % error)
            status = -2
    with open(os.path.join(out_dir, "sim.rc"), "w") as handle:
        handle.write("%d\n" % status)
    return status


def parse_log(path):
    """Scoreboard and monitor records of a simulation log."""
    result = {"pass": None, "fail": None, "errors": [], "frames": {}, "ber": {}, "lock_time": [],
              "events": [], "lines": 0}
    if not os.path.exists(path):
        return result
    with open(path, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            result["lines"] += 1
            fields = {key: value for key, value in FIELD.findall(line)}
            if line.startswith("PASS tb_top"):
                result["pass"] = line
            elif line.startswith("FAIL tb_top"):
                result["fail"] = line
            elif line.startswith("ERROR") or "%Error" in line or "%Warning" in line or "Assertion failed" in line:
                result["errors"].append(line)
            elif line.startswith("FIGURE frames channel="):
                result["frames"][int(fields["channel"])] = {k: int(v) for k, v in fields.items()}
            elif line.startswith("FIGURE ber channel="):
                result["ber"][int(fields["channel"])] = {"bits": int(fields["bits"]), "errors": int(fields["errors"]),
                                                         "unaligned": int(fields["unaligned_frames"])}
            elif line.startswith("FIGURE lock_time"):
                result["lock_time"].append(line)
            elif line.startswith("USECASE "):
                event = {"kind": line.split()[1]}
                for key, value in fields.items():
                    event[key] = value if key in ("name", "sync_word") else int(value)
                result["events"].append(event)
    return result


def events_of(log, kind, **match):
    return [e for e in log["events"] if e["kind"] == kind and all(e.get(k) == v for k, v in match.items())]


def report_simulation(checks, log, status):
    for line in log["errors"][:20]:
        print("  " + line)
    if len(log["errors"]) > 20:
        print("  ... %d more error lines" % (len(log["errors"]) - 20))
    for line in log["lock_time"]:
        print(line)
    checks.expect(status == 0, "testbench exit status %d" % status)
    checks.expect(log["pass"] is not None and log["fail"] is None,
                  "tb_top passed: " + (log["pass"] or log["fail"] or "no PASS/FAIL line in the log"))


def print_frame_figures(log, scenario_name):
    for channel in sorted(log["frames"]):
        print("FIGURE frames scenario=%s " % scenario_name +
              " ".join("%s=%d" % (k, v) for k, v in log["frames"][channel].items()))


def channel_settings(scenario):
    defaults = scenario.get("defaults", {})
    chans = {}
    for entry in scenario["channels"]:
        chan = dict(defaults)
        chan.update(entry)
        chans[int(chan["channel"])] = chan
    return chans


# ---------------------------------------------------------------- BER (use case 3)

def point_scenario(scenario, point_db):
    points = [p for p in scenario["points"] if float(p["ebn0_db"]) == float(point_db)]
    if len(points) != 1:
        raise SystemExit("usecase_run: no single point %s dB in the scenario" % point_db)
    point = points[0]
    scenario = json.loads(json.dumps(scenario))
    scenario["name"] = "%s_%gdB" % (scenario["name"], float(point["ebn0_db"]))
    scenario["seed"] = point["seed"]
    scenario["init_seed"] = point["init_seed"]
    scenario["defaults"]["ebn0_db"] = float(point["ebn0_db"])
    del scenario["points"]
    return scenario, point


def ber_point(scenario_path, point_db, out_dir, testbench):
    with open(scenario_path) as handle:
        scenario, point = point_scenario(json.load(handle), point_db)
    problem = generate(scenario, out_dir)
    if problem:
        with open(os.path.join(out_dir, "sim.rc"), "w") as handle:
            handle.write("-3\n")
        print("usecase_run: ber point %s dB: %s" % (point_db, problem))
        return 0
    status = simulate(testbench, out_dir)
    print("usecase_run: ber point %s dB: testbench exit status %d" % (point_db, status))
    return 0


def ber_check(scenario_path, base_dir):
    from scipy.special import erfcinv
    from scipy.stats import norm

    with open(scenario_path) as handle:
        scenario = json.load(handle)
    limits = scenario["check"]
    checks = Checks("ber_64k")
    for point in scenario["points"]:
        ebn0_db = float(point["ebn0_db"])
        out_dir = os.path.join(base_dir, "ebn0_%g" % ebn0_db)
        print("NOTE point Eb/N0 %g dB, seed %s" % (ebn0_db, point["seed"]["name"]))
        status = -3
        if os.path.exists(os.path.join(out_dir, "sim.rc")):
            with open(os.path.join(out_dir, "sim.rc")) as handle:
                status = int(handle.read().strip())
        log = parse_log(os.path.join(out_dir, "sim.log"))
        report_simulation(checks, log, status)
        print_frame_figures(log, "%s_%gdB" % (scenario["name"], ebn0_db))
        channels = sorted(channel_settings(scenario))
        bits = errors = 0
        for channel in channels:
            figure = log["ber"].get(channel)
            if not checks.expect(figure is not None, "%g dB channel %d: BER figure in the log" % (ebn0_db, channel)):
                continue
            print("NOTE %g dB channel %d: %d payload bits, %d errors" % (ebn0_db, channel, figure["bits"],
                                                                       figure["errors"]))
            checks.expect(figure["bits"] >= limits["min_bits_per_channel"],
                          "%g dB channel %d: %d payload bits counted from LOCK on, at least %d" % (
                              ebn0_db, channel, figure["bits"], limits["min_bits_per_channel"]))
            checks.expect(figure["unaligned"] == 0, "%g dB channel %d: %d delivered frames not aligned to a "
                          "transmitted frame" % (ebn0_db, channel, figure["unaligned"]))
            bits += figure["bits"]
            errors += figure["errors"]
        ebn0 = 10.0 ** (ebn0_db / 10.0)
        theory = float(norm.sf(math.sqrt(2.0 * ebn0)))
        if not checks.expect(bits > 0 and errors > 0, "%g dB: %d errors in %d bits (a BER needs errors)" % (
                ebn0_db, errors, bits)):
            continue
        ber = errors / bits
        # Q(sqrt(2 x)) = erfc(sqrt(x)) / 2, so the Eb/N0 that theory needs for this BER is
        # erfcinv(2 BER)^2.
        implied_db = 10.0 * math.log10(float(erfcinv(2.0 * ber)) ** 2)
        delta_db = implied_db - ebn0_db
        # Poisson interval of the error count (two sigma), shown as the implied Eb/N0 range.
        spread = [10.0 * math.log10(float(erfcinv(2.0 * max(errors + k * 2.0 * math.sqrt(errors), 1.0) / bits)) ** 2)
                  for k in (1, -1)]
        print("FIGURE ber ebn0_db=%g bits=%d errors=%d ber=%.4e theory=%.4e implied_ebn0_db=%.2f delta_db=%+.2f "
              "implied_2sigma_db=%.2f..%.2f" % (ebn0_db, bits, errors, ber, theory, implied_db, delta_db,
                                               spread[0], spread[1]))
        checks.expect(abs(delta_db) <= limits["tolerance_db"],
                      "%g dB: implied Eb/N0 %.2f dB within %.1f dB of the set point (delta %+.2f dB)" % (
                          ebn0_db, implied_db, limits["tolerance_db"], delta_db))
    return checks.finish()


# ---------------------------------------------------------------- shared timeline checks

def lock_edges(log, channel):
    return [(e["value"], e["cycle"], e["samples"]) for e in events_of(log, "lock", channel=channel)]


def frames_between(log, channel, begin_cycle, end_cycle):
    return [e for e in events_of(log, "frame", channel=channel) if begin_cycle <= e["cycle"] < end_cycle]


def end_cycle(log):
    ends = events_of(log, "end")
    return ends[0]["cycle"] if ends else None


def check_stays_locked(checks, log, channel, before_cycle):
    edges = lock_edges(log, channel)
    checks.expect(len(edges) >= 1 and edges[0][0] == 1 and edges[0][1] < before_cycle,
                  "channel %d in LOCK before the first event (lock rose at cycle %s)" % (
                      channel, edges[0][1] if edges else "never"))
    checks.expect(len(edges) == 1, "channel %d: lock never dropped (%d lock edges)" % (channel, len(edges)))
    figure = log["frames"].get(channel, {})
    checks.expect(figure.get("locks") == 1 and figure.get("dropped") == 0 and
                  figure.get("delivered", -1) == figure.get("matched", -2) and figure.get("delivered", 0) > 0,
                  "channel %d: %s frames delivered, all matched the model, none dropped, one LOCK" % (
                      channel, figure.get("delivered")))


def check_frame_lengths(checks, log, chans):
    for channel, chan in sorted(chans.items()):
        lengths = sorted(set(e["words"] for e in events_of(log, "frame", channel=channel)))
        if lengths:
            checks.expect(lengths == [int(chan["frame_words"])],
                          "channel %d: every delivered frame has %d words (seen %s)" % (
                              channel, int(chan["frame_words"]), lengths))


def check_no_frame_lost(checks, log, out_dir, channel, chan):
    """Every transmitted frame that starts after lock and closes before the stimulus ends was
    delivered (truth, independent of the model). A frame closes at the end of the next sync
    word (specification, Frame close), 32 bits after its sum1 word."""
    stim = np.load(os.path.join(out_dir, "stim.npz"))
    starts = np.asarray(stim["frame_start_%d" % channel])
    total = len(stim["samples_%d" % channel])
    samples_per_bit = SAMPLE_RATE / float(chan["bit_rate"])
    edges = lock_edges(log, channel)
    if not edges:
        checks.expect(False, "channel %d: no lock, cannot count frames" % channel)
        return
    lock_sample = edges[0][2]
    frame_samples = 16 * (int(chan["frame_words"]) + 4) * samples_per_bit
    sent = int(np.sum((starts >= lock_sample + samples_per_bit) & (starts + frame_samples + 2 * samples_per_bit < total)))
    delivered = len(events_of(log, "frame", channel=channel))
    checks.expect(delivered >= sent, "channel %d: %d frames delivered, %d transmitted wholly after LOCK" % (
        channel, delivered, sent))


def check_restart(checks, log, channel, cfg_cycle, next_cfg_cycle, quiet_cycles, relock):
    """A cfg applied to a locked channel: lock drops at once, no frame until LOCK again."""
    edges = lock_edges(log, channel)
    falls = [e for e in edges if e[0] == 0 and e[1] >= cfg_cycle]
    fall_ok = bool(falls) and falls[0][1] - cfg_cycle <= APPLY_CYCLES
    checks.expect(fall_ok, "channel %d: lock dropped within %d cycles of the cfg write at cycle %d (%s)" % (
        channel, APPLY_CYCLES, cfg_cycle, "at %d" % falls[0][1] if falls else "no drop"))
    later = [e for e in edges if e[1] > cfg_cycle]
    rises = [e for e in later if e[0] == 1 and e[1] > next_cfg_cycle]
    stop = end_cycle(log) or 1 << 62
    if relock:
        checks.expect(len(rises) == 1 and len(later) == 2,
                      "channel %d: back in LOCK once after the cfg (%d later lock edges)" % (channel, len(later)))
        relock_cycle = rises[0][1] if rises else stop
        stray = frames_between(log, channel, cfg_cycle + quiet_cycles, relock_cycle)
        checks.expect(not stray, "channel %d: no frame delivered between the cfg and the new LOCK (%d)" % (
            channel, len(stray)))
        after = frames_between(log, channel, relock_cycle, stop + 1)
        checks.expect(len(after) > 0, "channel %d: %d frames delivered after the new LOCK" % (channel, len(after)))
    else:
        checks.expect(len(later) == 1, "channel %d: stays out of LOCK after the cfg (%d later lock edges)" % (
            channel, len(later)))
        stray = frames_between(log, channel, cfg_cycle + quiet_cycles, stop + 1)
        checks.expect(not stray, "channel %d: no frame delivered after the cfg (%d)" % (channel, len(stray)))


# ---------------------------------------------------------------- reconfiguration (use case 5)

def reconfig(scenario_path, out_dir, testbench):
    with open(scenario_path) as handle:
        scenario = json.load(handle)
    checks = Checks("usecase_reconfig")
    problem = generate(scenario, out_dir)
    if not checks.expect(problem is None, "stimulus and model expectation (%s)" % (problem or "ok")):
        return checks.finish()
    status = simulate(testbench, out_dir)
    log = parse_log(os.path.join(out_dir, "sim.log"))
    report_simulation(checks, log, status)
    print_frame_figures(log, scenario["name"])
    chans = channel_settings(scenario)
    check_frame_lengths(checks, log, chans)
    cfgs = events_of(log, "cfg")
    initial = {}
    for event in cfgs:
        initial.setdefault(event["channel"], event)
    later = [e for e in cfgs if initial[e["channel"]] is not e]
    if not checks.expect(len(later) == len(scenario["events"]), "%d cfg writes in operation seen (%d in the "
                         "scenario)" % (len(later), len(scenario["events"]))):
        return checks.finish()
    first_event = later[0]["cycle"]
    quiet = int(scenario["check"]["quiet_cycles"])
    touched = set(scenario["check"]["reconfigured"]) | set(scenario["check"]["toggled"])
    for channel in sorted(chans):
        if channel not in touched:
            check_stays_locked(checks, log, channel, first_event)
            check_no_frame_lost(checks, log, out_dir, channel, chans[channel])
    for channel in scenario["check"]["reconfigured"]:
        writes = [e for e in later if e["channel"] == channel]
        edges = lock_edges(log, channel)
        checks.expect(bool(edges) and edges[0][0] == 1 and edges[0][1] < writes[0]["cycle"],
                      "channel %d in LOCK before its cfg write" % channel)
        checks.expect(writes[0]["sync_word"].upper() != "%08X" % int(chans[channel]["sync_word"], 16),
                      "channel %d: the cfg write carries a new sync word (%s)" % (channel, writes[0]["sync_word"]))
        check_restart(checks, log, channel, writes[0]["cycle"], writes[0]["cycle"], quiet, relock=True)
    for channel in scenario["check"]["toggled"]:
        writes = [e for e in later if e["channel"] == channel]
        if not checks.expect(len(writes) == 2 and writes[0]["enable"] == 0 and writes[1]["enable"] == 1,
                             "channel %d: disabled, then enabled again" % channel):
            continue
        edges = lock_edges(log, channel)
        checks.expect(bool(edges) and edges[0][0] == 1 and edges[0][1] < writes[0]["cycle"],
                      "channel %d in LOCK before it is disabled" % channel)
        check_restart(checks, log, channel, writes[0]["cycle"], writes[1]["cycle"], quiet, relock=True)
    return checks.finish()


# ---------------------------------------------------------------- rate and frame length change

def rate_change(scenario_path, out_dir, testbench):
    """A channel rewritten in operation to another bit rate, frame length and sync word, with
    the line following each write: it leaves LOCK at each write and locks again under the
    new settings (the scoreboard checks each lock time against the budget of the new
    settings, and every frame and status record against the model); the other channels
    stay in LOCK and lose no frame."""
    with open(scenario_path) as handle:
        scenario = json.load(handle)
    checks = Checks("usecase_rate_change")
    problem = generate(scenario, out_dir)
    if not checks.expect(problem is None, "stimulus and model expectation (%s)" % (problem or "ok")):
        return checks.finish()
    status = simulate(testbench, out_dir)
    log = parse_log(os.path.join(out_dir, "sim.log"))
    report_simulation(checks, log, status)
    print_frame_figures(log, scenario["name"])
    chans = channel_settings(scenario)
    target = int(scenario["check"]["reconfigured"])
    segments = chans[target]["segments"]
    writes = [e for e in events_of(log, "cfg", channel=target)][1:]
    if not checks.expect(len(writes) == len(segments), "channel %d: %d cfg writes in operation seen (%d in the "
                         "scenario)" % (target, len(writes), len(segments))):
        return checks.finish()
    for number, (write, segment) in enumerate(zip(writes, segments), start=1):
        print("NOTE write %d: cycle %d, channel sample %d, readout=%d recent=%d" % (
            number, write["cycle"], write["samples"], write["readout"], write["recent"]))
        if segment.get("burst_before"):
            checks.expect(write["recent"] >= 2, "write %d taken while a later sample of channel %d waits in the "
                          "skid (%d of its samples accepted in the last 7 cycles)" % (number, target, write["recent"]))
        else:
            checks.expect(write["readout"] == 1, "write %d taken while a frame of channel %d is being read out on "
                          "m_frm" % (number, target))
    edges = lock_edges(log, target)
    checks.expect([e[0] for e in edges] == [1, 0] * len(writes) + [1],
                  "channel %d: in LOCK, then out of LOCK and back once per write (lock edges %s)" % (
                      target, [e[0] for e in edges]))
    for number, write in enumerate(writes, start=1):
        falls = [e for e in edges if e[0] == 0 and e[1] >= write["cycle"]]
        checks.expect(bool(falls) and falls[0][1] - write["cycle"] <= APPLY_CYCLES,
                      "channel %d: lock dropped within %d cycles of write %d (%s)" % (
                          target, APPLY_CYCLES, number, "at %d" % falls[0][1] if falls else "no drop"))
    locks = [line for line in log["lock_time"] if "channel=%d " % target in line]
    checks.expect(len(locks) == len(writes) + 1, "channel %d: %d lock times measured, one per enabling write "
                  "(%d)" % (target, len(locks), len(writes) + 1))
    # Frames of the channel: every frame of one setting, then of the next, each setting with
    # frames delivered (frames committed before a write still go out after it).
    lengths = [e["words"] for e in events_of(log, "frame", channel=target)]
    settings_n = [int(chans[target]["frame_words"])] + [int(seg.get("frame_words", 0)) for seg in segments]
    runs = []
    for words in lengths:
        if not runs or runs[-1][0] != words:
            runs.append([words, 0])
        runs[-1][1] += 1
    checks.expect([r[0] for r in runs] == settings_n, "channel %d: frames of N = %s in that order, each delivered "
                  "(seen runs %s)" % (target, settings_n, runs))
    first_write = writes[0]["cycle"]
    for channel in scenario["check"]["others"]:
        check_stays_locked(checks, log, channel, first_write)
        check_no_frame_lost(checks, log, out_dir, channel, chans[channel])
    return checks.finish()


# ---------------------------------------------------------------- bad input (use case 6)

def keep_bad_samples_in_windows(windows_ms):
    """Stimulus edit: samples of channels at or above CHANNELS stay only inside the windows
    (channel 0's sample index); elsewhere each becomes one idle cycle, so the multiplexer
    timing is unchanged. The model ignores such channels (no cfg applies to them), so its
    input in stim.npz needs no change."""
    windows = [(int(a * SAMPLES_PER_MS), int(b * SAMPLES_PER_MS)) for a, b in windows_ms]

    def edit(out_dir):
        path = os.path.join(out_dir, "stim.txt")
        kept = removed = 0
        reference = -1
        with open(path) as source, open(path + ".edit", "w") as target:
            for line in source:
                if line.startswith("S "):
                    channel = int(line.split()[1], 16)
                    if channel == 0:
                        reference += 1
                    elif channel >= CHANNELS:
                        if any(a <= reference < b for a, b in windows):
                            kept += 1
                        else:
                            removed += 1
                            line = "I 1\n"
                target.write(line)
        os.replace(path + ".edit", path)
        with open(os.path.join(out_dir, "edit.txt"), "w") as note:
            note.write("samples of channels >= %d: %d kept in %s, %d replaced by idle cycles\n" % (
                CHANNELS, kept, windows, removed))
    return edit


def check_flag_windows(checks, log, name, windows):
    """The flag rises at each window's start and falls at its end (channel 0 sample index)."""
    edges = [(e["value"], e["ref"], e["cycle"]) for e in events_of(log, "flag", name=name)]
    print("NOTE %s edges (value, channel-0 sample, cycle): %s" % (name, edges))
    expected = []
    for begin, end in windows:
        expected += [(1, begin), (0, end)]
    checks.expect(len(edges) == len(expected), "%s: %d edges, %d expected" % (name, len(edges), len(expected)))
    for (value, ref, cycle), (want_value, want_ref) in zip(edges, expected):
        checks.expect(value == want_value and want_ref <= ref <= want_ref + 2,
                      "%s %s at channel-0 sample %d (expected %d .. %d)" % (
                          name, "set" if want_value else "cleared", ref, want_ref, want_ref + 2))
    return edges


def bad_input(scenario_path, out_dir, testbench):
    with open(scenario_path) as handle:
        scenario = json.load(handle)
    limits = scenario["check"]
    checks = Checks("usecase_bad_input")
    problem = generate(scenario, out_dir, keep_bad_samples_in_windows(limits["bad_sample_windows_ms"]))
    if not checks.expect(problem is None, "stimulus and model expectation (%s)" % (problem or "ok")):
        return checks.finish()
    with open(os.path.join(out_dir, "edit.txt")) as note:
        print("NOTE stimulus edit: " + note.read().strip())
    status = simulate(testbench, out_dir)
    log = parse_log(os.path.join(out_dir, "sim.log"))
    report_simulation(checks, log, status)
    print_frame_figures(log, scenario["name"])
    chans = channel_settings(scenario)
    check_frame_lengths(checks, log, {c: v for c, v in chans.items() if c < CHANNELS})
    quiet = int(limits["quiet_cycles"])

    windows = [(int(a * SAMPLES_PER_MS), int(b * SAMPLES_PER_MS)) for a, b in limits["err_input_windows_ms"]]
    input_edges = check_flag_windows(checks, log, "err_input", windows)

    stalls = [e for e in events_of(log, "stall") if e["cycles"] >= 100000]
    overrun_edges = [(e["value"], e["ref"], e["cycle"]) for e in events_of(log, "flag", name="err_overrun")]
    print("NOTE long sink stalls (cycles, end cycle): %s" % [(e["cycles"], e["end_cycle"]) for e in stalls])
    print("NOTE err_overrun edges (value, channel-0 sample, cycle): %s" % overrun_edges)
    clear_ref = int(limits["err_overrun_clear_ms"] * SAMPLES_PER_MS)
    checks.expect(len(overrun_edges) == 2, "err_overrun: set once and cleared once (%d edges)" % len(overrun_edges))
    if len(overrun_edges) == 2 and stalls:
        in_stall = [s for s in stalls if s["end_cycle"] - s["cycles"] <= overrun_edges[0][2] <= s["end_cycle"]]
        checks.expect(overrun_edges[0][0] == 1 and bool(in_stall),
                      "err_overrun set during a long sink stall (cycle %d)" % overrun_edges[0][2])
        checks.expect(overrun_edges[1][0] == 0 and clear_ref <= overrun_edges[1][1] <= clear_ref + 2,
                      "err_overrun cleared by err_clear at channel-0 sample %d" % overrun_edges[1][1])
        both = [e for e in input_edges if e[0] == 0 and e[2] == overrun_edges[1][2]]
        checks.expect(bool(both), "one err_clear pulse cleared err_input and err_overrun together")
    dropped = sum(f.get("dropped", 0) for f in log["frames"].values())
    checks.expect(dropped > 0, "%d whole frames dropped on overrun" % dropped)
    for channel in limits["good"]:
        figure = log["frames"].get(channel, {})
        checks.expect(figure.get("delivered", 0) > 0 and figure.get("delivered") == figure.get("matched"),
                      "channel %d: %s frames delivered, every one complete and equal to the model's" % (
                          channel, figure.get("delivered")))
        edges = lock_edges(log, channel)
        checks.expect(len(edges) == 1 and edges[0][0] == 1, "channel %d: in LOCK and never dropped (%d lock edges)"
                      % (channel, len(edges)))
    for channel in limits["never_enabled"]:
        figure = log["frames"].get(channel, {})
        checks.expect(not lock_edges(log, channel) and figure.get("delivered", 0) == 0,
                      "channel %d: rejected cfg left it disabled: lock never rose, no frame" % channel)
    cfgs = events_of(log, "cfg")
    for channel, at_ms in sorted(limits["rejected_in_operation"].items()):
        channel = int(channel)
        writes = [e for e in cfgs if e["channel"] == channel and e["ref"] >= int(at_ms * SAMPLES_PER_MS)]
        if not checks.expect(len(writes) == 1, "channel %d: the rejected cfg write was seen" % channel):
            continue
        edges = lock_edges(log, channel)
        checks.expect(bool(edges) and edges[0][0] == 1 and edges[0][1] < writes[0]["cycle"],
                      "channel %d in LOCK before the rejected cfg write" % channel)
        check_restart(checks, log, channel, writes[0]["cycle"], writes[0]["cycle"], quiet, relock=False)
    high = sorted(set(e["channel"] for e in events_of(log, "frame") if e["channel"] >= CHANNELS))
    checks.expect(not high, "no frame delivered on a channel at or above CHANNELS (%s)" % high)
    return checks.finish()


def main(argv):
    if len(argv) == 6 and argv[1] == "ber-point":
        return ber_point(argv[2], argv[3], argv[4], argv[5])
    if len(argv) == 4 and argv[1] == "ber-check":
        return ber_check(argv[2], argv[3])
    if len(argv) == 5 and argv[1] == "reconfig":
        return reconfig(argv[2], argv[3], argv[4])
    if len(argv) == 5 and argv[1] == "bad-input":
        return bad_input(argv[2], argv[3], argv[4])
    if len(argv) == 5 and argv[1] == "rate-change":
        return rate_change(argv[2], argv[3], argv[4])
    print("FAIL usecase_run: usage: ber-point SCENARIO DB OUT TB | ber-check SCENARIO DIR | "
          "reconfig SCENARIO OUT TB | bad-input SCENARIO OUT TB | rate-change SCENARIO OUT TB")
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
