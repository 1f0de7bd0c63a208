# Top-level stimulus writer: a scenario (tests/cases/top_*.json) becomes the record stream
# replayed by the testbench's BFMs (stim.bin, and stim.txt on request), the receiver model's
# input (stim.npz), the transmitted truth (and on request each frame's line position) and the
# testbench's plusargs. Also turns the model's result into expected.txt.
import json
import os
import sys

import numpy as np

import usher_model
import usher_tx

PHASE_W = 24
SLOTS = 16
HEX = np.frombuffer(b"0123456789ABCDEF", dtype=np.uint8)
DIGITS = np.frombuffer(b"0123456789", dtype=np.uint8)
# Columns of the model's cfg rows after "at", in the model's order.
CFG_FIELDS = usher_model.CFG_COLUMNS[1:]

# Shifts of the specification's settings table (Loop settings and stability), by Ns:
# carrier_kp, carrier_ki, carrier_kf, bit_kp, bit_ki.
LOOP_SETTINGS = {5000: (3, 5, 3, 3, 13), 2500: (3, 4, 2, 3, 13), 625: (3, 4, 0, 3, 11),
                 156: (4, 4, 0, 3, 9), 78: (6, 6, 0, 4, 10)}


def bit_rate_word(bit_rate_bps):
    return int(round(bit_rate_bps / usher_tx.SAMPLE_RATE * 2 ** PHASE_W))


def loop_settings(bit_rate_bps):
    """Row of the settings table with the nearest samples per bit on a log scale."""
    samples_per_bit = usher_tx.SAMPLE_RATE / bit_rate_bps
    nearest = min(LOOP_SETTINGS, key=lambda ns: abs(np.log(ns / samples_per_bit)))
    return LOOP_SETTINGS[nearest]


def channel_cfg(chan, enable=1):
    """cfg write of a channel: the settings table row of its bit rate, unless the scenario
    gives loop_shifts (carrier_kp, carrier_ki, bit_kp, bit_ki) or carrier_kf."""
    row = loop_settings(chan["bit_rate"])
    shifts = chan.get("loop_shifts") or (row[0], row[1], row[3], row[4])
    return {"enable": enable, "bit_rate": chan.get("bit_rate_word", bit_rate_word(chan["bit_rate"])),
            "carrier_kp": shifts[0], "carrier_ki": shifts[1], "carrier_kf": int(chan.get("carrier_kf", row[2])),
            "bit_kp": shifts[2], "bit_ki": shifts[3],
            "sync_word": int(chan["sync_word"]), "frame_len": chan.get("cfg_frame_len", chan["frame_words"])}


def cfg_line(channel, cfg, beside=False):
    return "%s %X %d %06X %d %d %d %d %d %08X %d\n" % (
        "O" if beside else "C", channel, cfg["enable"], cfg["bit_rate"], cfg["carrier_kp"], cfg["carrier_ki"],
        cfg["bit_kp"], cfg["bit_ki"], cfg["carrier_kf"], cfg["sync_word"], cfg["frame_len"])


# ---------------------------------------------------------------- record formatting
# stim.bin: big-endian 16-bit words. A header word holds the record kind in bits 15:12
# and a count in bits 11:0; a sample word holds the channel in bits 15:12 and the
# sample in bits 11:0. SAMPLES n: n sample words follow. IDLE n: n empty cycles. WAIT:
# two words follow (cycles, high half first). CFG: 12 words follow (channel, enable,
# bit_rate high and low, carrier_kp, carrier_ki, bit_kp, bit_ki, carrier_kf, sync_word high
# and low, frame_len); with count 1 the write goes beside the stream (the samples go on and
# the record stands one stream cycle before its place). RESET n and ERR_CLEAR n: the pin is
# held high n cycles; ERR_CLEAR_BESIDE n: err_clear high n cycles while the samples go on.
# END ends.
KIND_SAMPLES = 0
KIND_IDLE = 1
KIND_WAIT = 2
KIND_CFG = 3
KIND_RESET = 4
KIND_ERR_CLEAR = 5
KIND_ERR_CLEAR_BESIDE = 6
KIND_END = 15
COUNT_MAX = 4095


def header(kind, count=0):
    return (kind << 12) | count


def words_bytes(words):
    return np.asarray(words, dtype=np.int64).astype(">u2").tobytes()


def encode_samples_and_idles(channel, value):
    """Vectorized stim.bin words of S and I records: channel >= 0 is a sample, -1 idle."""
    count = len(channel)
    if count == 0:
        return b""
    index = np.arange(count)
    is_smp = channel >= 0
    prev_smp = np.concatenate([[False], is_smp[:-1]])
    next_smp = np.concatenate([is_smp[1:], [False]])
    run_start = is_smp & ~prev_smp
    run_end = is_smp & ~next_smp
    start_index = np.maximum.accumulate(np.where(run_start, index, 0))
    end_index = np.minimum.accumulate(np.where(run_end, index, count)[::-1])[::-1]
    position = index - start_index
    has_header = is_smp & (position % COUNT_MAX == 0)
    long_idle = ~is_smp & (value > COUNT_MAX)
    n_words = np.where(is_smp, 1 + has_header, 1 + 2 * long_idle)
    offset = np.cumsum(n_words) - n_words
    out = np.zeros(int(n_words.sum()), dtype=np.int64)
    smp_rows = np.flatnonzero(is_smp)
    out[offset[smp_rows] + has_header[smp_rows]] = (channel[smp_rows] << 12) | (value[smp_rows] & 0xFFF)
    hdr_rows = np.flatnonzero(has_header)
    out[offset[hdr_rows]] = header(KIND_SAMPLES) | np.minimum(COUNT_MAX, end_index[hdr_rows] - index[hdr_rows] + 1)
    short_rows = np.flatnonzero(~is_smp & ~long_idle)
    out[offset[short_rows]] = header(KIND_IDLE) | value[short_rows]
    long_rows = np.flatnonzero(long_idle)
    out[offset[long_rows]] = header(KIND_WAIT)
    out[offset[long_rows] + 1] = value[long_rows] >> 16
    out[offset[long_rows] + 2] = value[long_rows] & 0xFFFF
    return out.astype(">u2").tobytes()


def cfg_words(channel, cfg, beside=False):
    return words_bytes([header(KIND_CFG, int(beside)), channel, cfg["enable"], cfg["bit_rate"] >> 16, cfg["bit_rate"] & 0xFFFF,
                        cfg["carrier_kp"], cfg["carrier_ki"], cfg["bit_kp"], cfg["bit_ki"], cfg["carrier_kf"],
                        cfg["sync_word"] >> 16, cfg["sync_word"] & 0xFFFF, cfg["frame_len"] & 0xFFFF])


def wait_words(cycles):
    return words_bytes([header(KIND_WAIT), cycles >> 16, cycles & 0xFFFF])


class StimulusWriter:
    """Writes every record to stim.bin and, when text is on, the same record to stim.txt."""

    def __init__(self, out_dir, text):
        self.binary = open(os.path.join(out_dir, "stim.bin"), "wb")
        self.text = open(os.path.join(out_dir, "stim.txt"), "wb") if text else None

    def samples(self, channel, value):
        self.binary.write(encode_samples_and_idles(channel, value))
        if self.text:
            self.text.write(format_samples_and_idles(channel, value))

    def cfg(self, channel, cfg, beside=False):
        self.binary.write(cfg_words(channel, cfg, beside))
        if self.text:
            self.text.write(cfg_line(channel, cfg, beside).encode())

    def pin(self, kind, letter, cycles):
        if not 1 <= cycles <= COUNT_MAX:
            raise ValueError("reset and err_clear pulses last 1 to %d cycles" % COUNT_MAX)
        self.binary.write(words_bytes([header(kind, cycles)]))
        if self.text:
            self.text.write(b"%s %d\n" % (letter, cycles))

    def wait(self, cycles):
        self.binary.write(wait_words(cycles))
        if self.text:
            self.text.write(b"W %d\n" % cycles)

    def end(self):
        self.binary.write(words_bytes([header(KIND_END)]))
        self.binary.close()
        if self.text:
            self.text.write(b"E\n")
            self.text.close()


def format_samples_and_idles(channel, value):
    """Vectorized text of S and I records: channel >= 0 is an S record, -1 an I record."""
    count = len(channel)
    width = 14
    text = np.full((count, width), ord(" "), dtype=np.uint8)
    length = np.empty(count, dtype=np.int64)
    is_smp = channel >= 0
    text[is_smp, 0] = ord("S")
    text[is_smp, 2] = HEX[channel[is_smp]]
    data = value[is_smp] & 0xFFF
    for digit in range(3):
        text[is_smp, 4 + digit] = HEX[(data >> (4 * (2 - digit))) & 0xF]
    text[is_smp, 7] = ord("\n")
    length[is_smp] = 8
    idle = ~is_smp
    if idle.any():
        counts = value[idle]
        n_digits = np.floor(np.log10(np.maximum(counts, 1))).astype(np.int64) + 1
        rows = np.flatnonzero(idle)
        text[rows, 0] = ord("I")
        for place in range(10):
            # Left-aligned decimal: column 2 + place holds digit 'place' from the left.
            has = n_digits > place
            power = 10 ** np.maximum(n_digits - 1 - place, 0)
            text[rows[has], 2 + place] = DIGITS[(counts[has] // power[has]) % 10]
        text[rows, 2 + n_digits] = ord("\n")
        length[idle] = 3 + n_digits
    keep = np.arange(width)[None, :] < length[:, None]
    return text[keep].tobytes()


def stream_cycles(channel, value):
    return int(np.where(channel >= 0, 1, value).sum())


def split_cycles(channel, value, position):
    """A record stream split into its first position cycles and the rest; an idle run that
    spans the cut is cut in two."""
    ends = np.cumsum(np.where(channel >= 0, 1, value))
    if not 0 <= position <= (int(ends[-1]) if len(ends) else 0):
        raise ValueError("split at cycle %d of a stream of %d cycles" % (position, stream_cycles(channel, value)))
    rows = int(np.searchsorted(ends, position, side="right"))
    head = (channel[:rows], value[:rows])
    tail = (channel[rows:], value[rows:].copy())
    start = int(ends[rows - 1]) if rows else 0
    if start < position:
        head = (np.append(head[0], -1), np.append(head[1], position - start))
        tail[1][0] -= position - start
    return head, tail


def merge_idles(channel, value):
    """Collapse runs of single idle cycles (channel -1, value 1) into one I record each."""
    idle = channel < 0
    if not idle.any():
        return channel, value
    run_start = idle & np.concatenate([[True], ~idle[:-1]])
    run_id = np.cumsum(run_start) - 1
    idle_total = np.bincount(run_id[idle], weights=value[idle]).astype(np.int64)
    keep = ~idle | run_start
    value = value.copy()
    value[run_start] = idle_total
    return channel[keep], value[keep]


# ---------------------------------------------------------------- multiplexer orders

def mux_segment(channels, samples, begin, end, mux, rng):
    """Channel and value sequence for channel-sample indices [begin, end)."""
    length = end - begin
    if length <= 0:
        return np.empty(0, np.int64), np.empty(0, np.int64)
    order = mux.get("order", "steady")
    if order == "steady":
        # Slot c of every multiplexer frame (16 cycles, or "slots") carries channel c;
        # other slots idle.
        slots = int(mux.get("slots", SLOTS))
        if max(channels) >= slots:
            raise ValueError("steady multiplexer: a channel number is not below slots")
        slot_channel = np.full((length, slots), -1, dtype=np.int64)
        slot_value = np.ones((length, slots), dtype=np.int64)
        for ch in channels:
            slot_channel[:, ch] = ch
            slot_value[:, ch] = samples[ch][begin:end]
        channel, value = slot_channel.ravel(), slot_value.ravel()
        # Trailing idle slots of the last frame are kept: they time the next event.
    elif order == "rounds":
        # Every round carries one sample of each channel, in a fresh random order: random
        # interleaving at the real multiplexer's rate, with no idle slot. A channel last in
        # one round and first in the next gives back-to-back samples.
        order_keys = rng.random((length, len(channels)))
        perm = np.argsort(order_keys, axis=1)
        stacked = np.stack([samples[ch][begin:end] for ch in channels], axis=1).astype(np.int64)
        channel = np.asarray(channels, dtype=np.int64)[perm].ravel()
        value = np.take_along_axis(stacked, perm, axis=1).ravel()
    else:
        if order == "random":
            chunk = np.ones(len(channels) * length, dtype=np.int64)
            owner = np.repeat(np.asarray(channels), length)
        elif order == "bursts":
            owner, chunk = burst_chunks(channels, length, int(mux.get("burst_max", 8)), rng)
        else:
            raise ValueError("unknown multiplexer order " + order)
        # A random shuffle of chunk owners is a uniform interleaving that keeps each
        # channel's own order.
        perm = rng.permutation(len(owner))
        owner, chunk = owner[perm], chunk[perm]
        channel = np.repeat(owner, chunk)
        value = np.empty(len(channel), dtype=np.int64)
        for ch in channels:
            where = channel == ch
            value[where] = samples[ch][begin:end]
    gap_per_mille = int(mux.get("gap_per_mille", 0))
    if gap_per_mille:
        channel, value = insert_gaps(channel, value, gap_per_mille, int(mux.get("gap_max", 16)), rng)
    return merge_idles(channel, value)


def burst_chunks(channels, length, burst_max, rng):
    owners, chunks = [], []
    for ch in channels:
        sizes = rng.integers(1, burst_max + 1, length // 1 + 1)
        sizes = sizes[:np.searchsorted(np.cumsum(sizes), length) + 1]
        sizes[-1] -= sizes.sum() - length
        owners.append(np.full(len(sizes), ch, dtype=np.int64))
        chunks.append(sizes.astype(np.int64))
    return np.concatenate(owners), np.concatenate(chunks)


def insert_gaps(channel, value, gap_per_mille, gap_max, rng):
    """Random idle gaps before samples, as I records of 1..gap_max cycles."""
    gap_before = rng.random(len(channel)) < gap_per_mille / 1000.0
    gap_len = rng.integers(1, gap_max + 1, len(channel))
    total = len(channel) + int(gap_before.sum())
    out_channel = np.empty(total, dtype=np.int64)
    out_value = np.empty(total, dtype=np.int64)
    position = np.arange(len(channel)) + np.cumsum(gap_before)
    out_channel[position] = channel
    out_value[position] = value
    gap_pos = position[gap_before] - 1
    out_channel[gap_pos] = -1
    out_value[gap_pos] = gap_len[gap_before]
    return out_channel, out_value


# ---------------------------------------------------------------- scenario

def build(scenario, out_dir, text=False):
    os.makedirs(out_dir, exist_ok=True)
    seed = int(scenario["seed"]["value"])
    n_samples = int(round(scenario["duration_ms"] * 1e-3 * usher_tx.SAMPLE_RATE))
    defaults = scenario.get("defaults", {})
    chans = {}
    for entry in scenario["channels"]:
        chan = dict(defaults)
        chan.update(entry)
        if isinstance(chan["sync_word"], str):
            chan["sync_word"] = int(chan["sync_word"], 16)
        chans[int(chan["channel"])] = chan
    channels = sorted(chans)

    block = block_params(scenario)
    samples, tx_result = {}, {}
    segment_events = []
    for ch in channels:
        rng = np.random.default_rng(np.random.SeedSequence(seed, spawn_key=(ch,)))
        tx_result[ch] = usher_tx.transmit(chans[ch], n_samples, rng)
        if chans[ch].get("segments"):
            segment_events += line_segments(chans[ch], tx_result[ch], n_samples, seed, block)
        samples[ch] = tx_result[ch]["samples"]

    events = timeline(scenario, chans, n_samples, segment_events)
    mux = scenario.get("mux", {})
    # "beside": cfg writes and err_clear pulses after the first sample go beside the stream,
    # so that the multiplexer's slots keep their cycles through them.
    beside = bool(mux.get("beside", False))
    mux_rng = np.random.default_rng(np.random.SeedSequence(seed, spawn_key=(1000,)))
    cfg_events = {ch: [] for ch in channels}
    cfg_actions = []
    check_params = {key: block[key] for key in ("channels", "phase_w", "maxlen", "sync_errs") if key in block}
    reset_points = []
    stim = StimulusWriter(out_dir, text)
    empty = (np.empty(0, np.int64), np.empty(0, np.int64))
    begin = 0
    for at, kind, payload in events + [(n_samples, "end", None)]:
        # A cfg write with a slot is taken in the cycle of that slot of multiplexer frame at
        # (steady order): the samples of the slots before it precede the write.
        slot = payload[3] if kind == "cfg" and len(payload) > 3 else None
        stop = at if slot is None else at + 1
        if slot is not None and (mux.get("order", "steady") != "steady" or begin > at or stop > n_samples or
                                 (len(payload) > 2 and payload[2])):
            raise ValueError("a cfg write in slot %d at sample %d needs a steady multiplexer, a frame of its "
                             "own and no burst" % (slot, at))
        last = empty
        while begin < stop:
            end = min(stop, begin + 200000)
            channel, value = mux_segment(channels, samples, begin, end, mux, mux_rng)
            if end == at and kind == "cfg" and len(payload) > 2 and payload[2]:
                channel, value = burst_at_end(channel, value, payload[0], payload[2])
            if end < stop:
                stim.samples(channel, value)
            else:
                last = (channel, value)
            begin = end
        after = empty
        if slot is not None:
            last, after = split_cycles(*last, stream_cycles(*last) - int(mux.get("slots", SLOTS)) + slot)
        streamed = begin > 0
        cfg_beside = beside and kind == "cfg" and streamed
        if cfg_beside:
            # The record goes one stream cycle before its place, and that cycle is a sample.
            if stream_cycles(*last) < 1:
                raise ValueError("a cfg write beside the stream at sample %d follows no stream cycle of its "
                                 "own (another event at that sample)" % at)
            last, moved = split_cycles(*last, stream_cycles(*last) - 1)
            if moved[0][0] < 0:
                raise ValueError("a cfg write beside the stream at sample %d follows an idle cycle" % at)
            after = (np.concatenate([moved[0], after[0]]), np.concatenate([moved[1], after[1]]))
        if len(last[0]):
            stim.samples(*last)
        if kind == "cfg":
            ch, cfg = payload[:2]
            stim.cfg(ch, cfg, cfg_beside)
            if ch in cfg_events:
                cfg_events[ch].append([at + int(slot is not None and ch < slot)] + [cfg[f] for f in CFG_FIELDS])
            cfg_actions.append((ch, usher_model.cfg_check(ch, cfg["enable"], cfg["bit_rate"], cfg["frame_len"],
                                                          cfg["sync_word"], **check_params)))
        elif kind == "reset":
            stim.pin(KIND_RESET, b"R", payload)
            reset_points.append(at)
        elif kind == "err_clear":
            if beside and streamed:
                stim.pin(KIND_ERR_CLEAR_BESIDE, b"Y", payload)
            else:
                stim.pin(KIND_ERR_CLEAR, b"X", payload)
        elif kind == "drain":
            stim.wait(payload)
        if len(after[0]):
            stim.samples(*after)
    stim.wait(int(scenario.get("drain_cycles", 20000)))
    stim.end()

    arrays = {"channels": np.asarray(channels, dtype=np.int64), "reset": np.asarray(reset_points, dtype=np.int64),
              "block_channels": np.asarray(block["channels"], dtype=np.int64)}
    for ch in channels:
        arrays["samples_%d" % ch] = samples[ch]
        arrays["cfg_%d" % ch] = np.asarray(cfg_events[ch], dtype=np.int64).reshape(-1, 1 + len(CFG_FIELDS))
        arrays["bits_%d" % ch] = tx_result[ch]["bits"]
        arrays["frame_start_%d" % ch] = np.asarray([f["first_data_sample"] for f in tx_result[ch]["frames"]], dtype=np.int64)
    np.savez(os.path.join(out_dir, "stim.npz"), **arrays)

    # The receiver model's verdict on every cfg write, in stimulus order: err_input is set by a
    # write it drops (channel >= CHANNELS) or rejects.
    with open(os.path.join(out_dir, "cfg_expect.txt"), "w") as handle:
        for ch, action in cfg_actions:
            handle.write("C %X %d %s\n" % (ch, int(action in ("drop", "reject")), action))
        handle.write("E\n")

    with open(os.path.join(out_dir, "truth.txt"), "w") as truth:
        for ch in channels:
            for frame in tx_result[ch]["frames"]:
                words = frame["payload"] + [frame["sum2"], frame["sum1"]]
                truth.write("T %X %d %d %s\n" % (ch, frame["index"], len(frame["payload"]),
                                                 " ".join("%04X" % w for w in words)))
    recovery_path = os.path.join(out_dir, "recovery.txt")
    if scenario.get("tb", {}).get("recovery_check"):
        write_recovery(recovery_path, chans, tx_result)
    elif os.path.exists(recovery_path):
        os.remove(recovery_path)
    write_plusargs(scenario, out_dir, text)
    expect_path = os.path.join(out_dir, "model_expect.json")
    if "model_expect" in scenario:
        with open(expect_path, "w") as handle:
            json.dump(scenario["model_expect"], handle)
    elif os.path.exists(expect_path):
        os.remove(expect_path)
    init_seed = scenario.get("init_seed", {"value": 1})
    with open(os.path.join(out_dir, "init_seed.txt"), "w") as handle:
        handle.write("%d\n" % int(init_seed["value"]))
    with open(os.path.join(out_dir, "levels.txt"), "w") as levels:
        for ch in channels:
            levels.write("channel %d: amplitude %.1f LSB, sigma %.1f LSB, %d frames\n" % (
                ch, tx_result[ch]["amplitude"], tx_result[ch]["sigma"], len(tx_result[ch]["frames"])))


def write_recovery(path, chans, tx_result):
    """recovery.txt, the line positions of the false-alignment recovery check (from the
    transmitter only): per channel "P ch mode clean_frame frame_bits lead_copy_end", mode 0
    for a line whose every sync word is sent clean (the bound counts from the enable, and
    after a false LOCK also from the candidate's slot), mode 1 for a line whose sync words
    carry errors up to frame clean_frame - 1 and none after (the bound counts from the slot
    in which the first clean one passes), lead_copy_end the end of a copy in the lead (-1:
    none); then "B ch index sync_end copy_end close" per transmitted frame
    (first_data_sample, copy_end_sample, close_sample of usher_tx); E ends."""
    with open(path, "w") as handle:
        for ch in sorted(chans):
            chan, frames = chans[ch], tx_result[ch]["frames"]
            if chan.get("bit_slips") or chan.get("phase_flips") or chan.get("segments"):
                raise ValueError("channel %d: the recovery check takes no bit slips, phase flips or segments" % ch)
            corrupted = [f["index"] for f in frames if f["sync_errors"]]
            clean_frame = max(corrupted) + 1 if corrupted else 0
            if corrupted and (clean_frame >= len(frames) or frames[clean_frame - 1]["copy_end_sample"] < 0):
                raise ValueError("channel %d: the recovery check needs a clean frame after the corrupted ones and "
                                 "a sync-word copy before it" % ch)
            bits = usher_tx.SYNC_BITS + usher_tx.WORD_BITS * (int(chan["frame_words"]) + 2)
            handle.write("P %X %d %d %d %d\n" % (ch, int(bool(corrupted)), clean_frame, bits,
                                                 tx_result[ch]["lead_copy_end_sample"]))
            for frame in frames:
                handle.write("B %X %d %d %d %d\n" % (ch, frame["index"], frame["first_data_sample"],
                                                      frame["copy_end_sample"], frame["close_sample"]))
        handle.write("E\n")


def read_recovery(path):
    """recovery.txt as {channel: {"mode", "clean_frame", "frame_bits", "lead_copy_end", "frames":
    {index: (sync_end, copy_end, close)}}}."""
    line_info = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "P":
                line_info[int(fields[1], 16)] = {"mode": int(fields[2]), "clean_frame": int(fields[3]),
                                                 "frame_bits": int(fields[4]), "lead_copy_end": int(fields[5]),
                                                 "frames": {}}
            elif fields[0] == "B":
                line_info[int(fields[1], 16)]["frames"][int(fields[2])] = tuple(int(v) for v in fields[3:6])
    return line_info


# Recovery bound of a false LOCK (specification, Frame synchronization, Recovery): LOCK on the
# true boundary at most RECOVERY_LOCK_FRAMES frames after the start of the first LOCK slot that
# saw a clean true sync word, RECOVERY_CHECK_FRAMES from a candidate still in CHECK or VERIFY
# when it first passed; on a clean line at most RECOVERY_LOCK_FRAMES beyond the acquisition
# budget of ACQUIRE_BITS bit periods and ACQUIRE_FRAMES frames after the enable. On a clean
# line a false LOCK at the copy of frame k was taken in SCAN at the copy two frames before
# (frame k - 2, or the lead's), and the true word of frame k - 1 passed in CHECK: the candidate
# bound counts RECOVERY_CHECK_FRAMES from the end of that copy.
RECOVERY_LOCK_FRAMES = 7
RECOVERY_CHECK_FRAMES = 9
ACQUIRE_BITS = 256
ACQUIRE_FRAMES = 3


def recovery_figures(info, lock_events, enable_at, rate_word):
    """The receiver model's LOCK events of one channel against the line (recovery.txt): the
    events at a sync-word copy (false LOCKs), the first at the end of a true sync word, and
    that one against the bound. Samples within half a bit of a position count as at it."""
    samples_per_bit = 2.0 ** PHASE_W / rate_word
    tolerance = samples_per_bit / 2
    frames = info["frames"]
    entering = [index for index, on in lock_events if on]
    false_locks = [i for i in entering if any(c >= 0 and abs(i - c) <= tolerance for _, c, _ in frames.values())]
    true_locks = [(i, k) for i in entering for k, (s, _, _) in frames.items() if abs(i - s) <= tolerance]
    frame_samples = info["frame_bits"] * samples_per_bit
    if info["mode"] == 0:
        start = enable_at
        bound = (ACQUIRE_BITS + (ACQUIRE_FRAMES + RECOVERY_LOCK_FRAMES) * info["frame_bits"]) * samples_per_bit
    else:
        clean_end = frames[info["clean_frame"]][0]
        start = frames[info["clean_frame"] - 1][1]
        state = [on for index, on in lock_events if index <= clean_end]
        in_lock = bool(state) and bool(state[-1])
        bound = (RECOVERY_LOCK_FRAMES if in_lock else RECOVERY_CHECK_FRAMES) * frame_samples
    first_true = true_locks[0] if true_locks else None
    recovered = first_true is not None and first_true[0] <= start + bound
    candidate_frames = None
    if info["mode"] == 0 and false_locks:
        copy_frame = min(k for k, (_, c, _) in frames.items() if c >= 0 and abs(false_locks[0] - c) <= tolerance)
        candidate = frames[copy_frame - 2][1] if copy_frame >= 2 else (
            info["lead_copy_end"] if copy_frame == 1 else -1)
        if candidate < 0 or first_true is None:
            recovered = False
        else:
            candidate_frames = (first_true[0] - candidate) / frame_samples
            recovered = recovered and candidate_frames <= RECOVERY_CHECK_FRAMES
    return {"false_locks": len(false_locks), "other_locks": len(entering) - len(false_locks) - len(true_locks),
            "true_lock": first_true, "start": start, "bound_samples": bound, "recovered": recovered,
            "candidate_frames": candidate_frames,
            "recovery_frames": None if first_true is None else (first_true[0] - start) / frame_samples,
            "bound_frames": bound / frame_samples}


def block_params(scenario):
    """Block parameters of the build the scenario runs on (the model needs CHANNELS)."""
    params = dict(channels=8)
    params.update({key.lower(): int(value) for key, value in scenario.get("block", {}).items()})
    return params


def burst_at_end(channel, value, ch, count):
    """Moves channel ch's last count samples to the end of the segment, back to back, so that
    the cfg write that follows finds them in the skid."""
    rows = np.flatnonzero(channel == ch)[-count:]
    keep = np.ones(len(channel), dtype=bool)
    keep[rows] = False
    return (np.concatenate([channel[keep], channel[rows]]), np.concatenate([value[keep], value[rows]]))


def model_frame_end(chan, samples, cfg_rows, after, block):
    """Sample index that completes the channel's frame number after (0 = first) delivered
    since its last cfg write, from the receiver model; None if it has none."""
    ch = int(chan["channel"])
    stim = {"channels": np.asarray([ch]), "samples_%d" % ch: samples,
            "cfg_%d" % ch: np.asarray(cfg_rows, dtype=np.int64).reshape(-1, 1 + len(CFG_FIELDS))}
    result = usher_model.run_block(stim, **block)
    last_at = cfg_rows[-1][0]
    ends = [index for index in result[ch]["epochs"][0]["frame_index"] if index >= last_at]
    return ends[after] if after < len(ends) else None


def line_segments(chan, tx_result, n_samples, seed, block):
    """A channel whose line settings change in operation ("segments"): each segment starts
    with a cfg write of the new settings, placed delay_samples after the sample that
    completes the model's frame number after_frame since the previous write, and the line
    switches to the new settings at that sample. Splices the samples and the truth in
    tx_result and returns the cfg events."""
    ch = int(chan["channel"])
    start = int(round(chan.get("enable_at_ms", 0.0) * 1e-3 * usher_tx.SAMPLE_RATE))
    cfg = channel_cfg(chan)
    rows = [[start] + [cfg[f] for f in CFG_FIELDS]]
    line = dict(chan)
    events = []
    for number, segment in enumerate(chan["segments"], start=1):
        found = model_frame_end(line, tx_result["samples"], rows, int(segment.get("after_frame", 0)), block)
        if found is None:
            raise ValueError("channel %d segment %d: the model delivers no frame to place it after" % (ch, number))
        at = found + 1 + int(segment.get("delay_samples", 0))
        line = dict(line)
        line.update({key: value for key, value in segment.items()
                     if key not in ("after_frame", "delay_samples", "burst_before", "slot")})
        if isinstance(line["sync_word"], str):
            line["sync_word"] = int(line["sync_word"], 16)
        line.setdefault("lead_bits", "random")
        rng = np.random.default_rng(np.random.SeedSequence(seed, spawn_key=(ch, 3000 + number)))
        part = usher_tx.transmit(line, n_samples - at, rng)
        kept = [f for f in tx_result["frames"] if f["first_data_sample"] < at]
        next_index = (kept[-1]["index"] + 1) if kept else 0
        for frame in part["frames"]:
            frame["index"] += next_index
            frame["first_data_sample"] += at
            for key in ("copy_end_sample", "close_sample"):
                if frame[key] >= 0:
                    frame[key] += at
        tx_result["frames"] = kept + part["frames"]
        tx_result["samples"] = np.concatenate([tx_result["samples"][:at], part["samples"]])
        cfg = channel_cfg(line)
        rows.append([at] + [cfg[f] for f in CFG_FIELDS])
        slot = segment.get("slot")
        if slot is not None and int(slot) > ch:
            raise ValueError("channel %d segment %d: a write in slot %d would follow the channel's sample "
                             "at the line switch" % (ch, number, int(slot)))
        events.append((at, "cfg", (ch, cfg, int(segment.get("burst_before", 0)),
                                   None if slot is None else int(slot))))
    return events


def timeline(scenario, chans, n_samples, segment_events=()):
    """(channel-sample index, kind, payload) in stimulus order; cfg writes start the run."""
    def at_index(event):
        return min(n_samples, int(round(event.get("at_ms", 0.0) * 1e-3 * usher_tx.SAMPLE_RATE)))

    events = []
    for ch in sorted(chans):
        if chans[ch].get("configure", True):
            events.append((at_index({"at_ms": chans[ch].get("enable_at_ms", 0.0)}), "cfg",
                           (ch, channel_cfg(chans[ch]))))
    for event in scenario.get("events", []):
        at = at_index(event)
        if event["type"] == "cfg":
            ch = int(event["channel"])
            chan = dict(chans[ch])
            chan.update(event.get("settings", {}))
            if isinstance(chan["sync_word"], str):
                chan["sync_word"] = int(chan["sync_word"], 16)
            slot = event.get("slot")
            events.append((at, "cfg", (ch, channel_cfg(chan, int(event.get("enable", 1))), 0,
                                       None if slot is None else int(slot))))
        elif event["type"] == "reset":
            events.append((at, "reset", int(event.get("cycles", 4))))
            if event.get("reconfigure", True):
                for ch in sorted(chans):
                    if chans[ch].get("configure", True):
                        events.append((at, "cfg", (ch, channel_cfg(chans[ch]))))
        elif event["type"] in ("err_clear", "drain"):
            events.append((at, event["type"], int(event.get("cycles", 1))))
        else:
            raise ValueError("unknown event " + event["type"])
    events += list(segment_events)
    # A reset comes first among the events at its index, so the cfg writes there follow it;
    # otherwise the sort is stable and keeps the written order.
    return sorted(events, key=lambda e: (e[0], e[1] != "reset"))


def write_plusargs(scenario, out_dir, text=False):
    tb = scenario.get("tb", {})
    stim_arg = "+stim=%s" % os.path.join(out_dir, "stim.txt") if text else \
        "+stim_bin=%s" % os.path.join(out_dir, "stim.bin")
    args = [stim_arg,
            "+expected=%s" % os.path.join(out_dir, "expected.txt"),
            "+truth=%s" % os.path.join(out_dir, "truth.txt"),
            "+scenario=%s" % scenario["name"]]
    for key in ("sink_seed", "stall_per_mille", "long_stall_every", "long_stall_cycles",
                "gap_seed", "gap_per_mille", "gap_max", "lock_limit", "watchdog_cycles",
                "overrun_expected", "lock_tolerance", "lock_events", "input_error_expected",
                "cfg_trace", "sts_sink_seed", "sts_stall_per_mille", "sts_long_stall_every",
                "sts_long_stall_cycles", "sts_stall_until", "sts_drops_exact", "sts_check_falls_min",
                "hazard_check", "bad_frames_max", "lock_falls", "relock_limit", "complemented_min",
                "ready_check_through_cfg", "cfg_head_apply_min", "lock_kept", "false_locks_expected"):
        if key in tb:
            args.append("+%s=%d" % (key, int(tb[key])))
    if tb.get("cfg_input_errors"):
        args.append("+cfg_expect=%s" % os.path.join(out_dir, "cfg_expect.txt"))
    if tb.get("recovery_check"):
        args.append("+recovery=%s" % os.path.join(out_dir, "recovery.txt"))
    with open(os.path.join(out_dir, "plusargs.txt"), "w") as handle:
        handle.write(" ".join(args) + "\n")


# ---------------------------------------------------------------- expected frames

def write_expected(path, result):
    """expected.txt from the block model's result (format: usher_model.expected_lines)."""
    usher_model.write_expected(path, result)


def expected_from_truth(out_dir):
    """Plumbing check only: every transmitted frame as if delivered good, no lock events."""
    result = {}
    with open(os.path.join(out_dir, "truth.txt")) as truth:
        for line in truth:
            fields = line.split()
            ch, n_words = int(fields[1], 16), int(fields[3])
            words = [int(w, 16) for w in fields[4:4 + n_words]]
            result.setdefault(ch, {"epochs": [{"frames": [], "locks": []}]})
            result[ch]["epochs"][0]["frames"].append((words, True))
    write_expected(os.path.join(out_dir, "expected.txt"), result)


def expected_from_model(out_dir):
    stim = dict(np.load(os.path.join(out_dir, "stim.npz")))
    channels = int(stim.get("block_channels", 8))
    result = usher_model.run_stimulus(stim, channels=channels)
    write_expected(os.path.join(out_dir, "expected.txt"), result)
    report_model_recovery(out_dir, stim, result)
    check_model_expect(out_dir, result)


def model_recovery(out_dir, stim, result):
    """recovery_figures of every channel of recovery.txt on the model's first epoch, or {}."""
    path = os.path.join(out_dir, "recovery.txt")
    if not os.path.exists(path):
        return {}
    figures = {}
    for ch, info in read_recovery(path).items():
        first_cfg = dict(zip(usher_model.CFG_COLUMNS, stim["cfg_%d" % ch][0]))
        figures[ch] = recovery_figures(info, result[ch]["epochs"][0]["lock_events"], int(first_cfg["at"]),
                                       int(first_cfg["bit_rate"]))
    return figures


def report_model_recovery(out_dir, stim, result):
    figures = model_recovery(out_dir, stim, result)
    for ch, fig in sorted(figures.items()):
        print("model recovery channel %d: %d false LOCK(s) on the sync-word copy, %d elsewhere; LOCK on the true "
              "boundary %s; bound %.2f frames from sample %d: %s" % (
                  ch, fig["false_locks"], fig["other_locks"],
                  "never" if fig["true_lock"] is None else "at sample %d (frame %d), %.2f frames" % (
                      fig["true_lock"][0], fig["true_lock"][1], fig["recovery_frames"]),
                  fig["bound_frames"], fig["start"], "within" if fig["recovered"] else "NOT within")
              + ("" if fig["candidate_frames"] is None else "; %.2f frames from the candidate's slot (bound %d)" % (
                  fig["candidate_frames"], RECOVERY_CHECK_FRAMES)))
    if figures:
        print("model recovery: %d of %d links lock on the sync-word copy" % (
            sum(1 for fig in figures.values() if fig["false_locks"]), len(figures)))


def check_model_expect(out_dir, result):
    """The scenario's model_expect entries, checked on the receiver model's result before any
    simulation, so that a stimulus that no longer provokes the events it was written for
    fails instead of passing unexercised. Each entry names a channel and optionally: records,
    a run of consecutive status records (keys state, sync_errors, miss_count and
    polarity_flip: the polarity differs from the record before); good_after, at least that
    many frames with sum_ok high closing after the run's last record; low_frames, exactly
    that many frames of the channel delivered with sum_ok low; complemented_low, exactly that
    many of them whose words are the complement of a transmitted frame's; checksum_matched_low,
    exactly that many of them that stand whole on the line (either polarity) with their
    Fletcher-32 in the 32 line bits after them, so that only the next sync word marks them
    bad. A record of the run may also give close: "good" or "low", the sum_ok of the frame
    that closes at its boundary. With recovery.txt (tb key recovery_check): false_locks,
    exactly that many LOCK events of the channel at the end of a sync-word copy, and
    recovered, true if the model's first LOCK on the true boundary comes within the recovery
    bound (recovery_figures)."""
    path = os.path.join(out_dir, "model_expect.json")
    if not os.path.exists(path):
        return
    with open(path) as handle:
        expectations = json.load(handle)
    sent = {}
    with open(os.path.join(out_dir, "truth.txt")) as truth:
        for line in truth:
            fields = line.split()
            sent.setdefault(int(fields[1], 16), []).append([int(w, 16) for w in fields[4:4 + int(fields[3])]])
    failures = []
    recovery = model_recovery(out_dir, dict(np.load(os.path.join(out_dir, "stim.npz"))), result)
    for entry in expectations:
        ch = int(entry["channel"])
        epoch = result[ch]["epochs"][int(entry.get("epoch", 0))]
        records = [dict(zip(usher_model.STATUS_FIELDS, record)) for record in epoch["status"]]
        closes = list(zip(epoch["frames"], epoch["frame_index"]))
        note = "model_expect channel %d:" % ch
        pattern = entry.get("records", [])
        if pattern:
            start = find_records(records, pattern)
            if start is None:
                failures.append("channel %d: no run of status records %s" % (ch, pattern))
                continue
            last_index = records[start + len(pattern) - 1]["index"]
            closing = {index: ok for (_, ok), index in closes}
            for record, want in zip(records[start:start + len(pattern)], pattern):
                if "close" in want and closing.get(record["index"]) != (want["close"] == "good"):
                    failures.append("channel %d: the frame closing at boundary sample %d is %s, %s expected" % (
                        ch, record["index"], {None: "missing", True: "good", False: "low"}[
                            closing.get(record["index"])], want["close"]))
            note += " records at boundary samples %s" % [r["index"] for r in records[start:start + len(pattern)]]
            if "good_after" in entry:
                good = sum(1 for (_, ok), index in closes if ok and index > last_index)
                note += ", %d good frames after" % good
                if good < int(entry["good_after"]):
                    failures.append("channel %d: %d good frames after the records, %d expected" % (
                        ch, good, int(entry["good_after"])))
        if "low_frames" in entry:
            count = sum(1 for (_, ok), _ in closes if not ok)
            note += ", %d frames with sum_ok low" % count
            if count != int(entry["low_frames"]):
                failures.append("channel %d: %d frames with sum_ok low, %d expected" % (
                    ch, count, int(entry["low_frames"])))
        if "complemented_low" in entry:
            inverted = [[w ^ 0xFFFF for w in words] for words in sent.get(ch, [])]
            count = sum(1 for (words, ok), _ in closes if not ok and list(words) in inverted)
            note += ", %d complemented frames with sum_ok low" % count
            if count != int(entry["complemented_low"]):
                failures.append("channel %d: %d complemented frames with sum_ok low, %d expected" % (
                    ch, count, int(entry["complemented_low"])))
        if "checksum_matched_low" in entry:
            line = "".join("01"[int(b)] for b in np.load(os.path.join(out_dir, "stim.npz"))["bits_%d" % ch])
            count = sum(1 for (words, ok), _ in closes if not ok and checksum_on_line(words, line))
            note += ", %d frames with sum_ok low and their checksum on the line" % count
            if count != int(entry["checksum_matched_low"]):
                failures.append("channel %d: %d frames with sum_ok low and their checksum on the line, %d expected" % (
                    ch, count, int(entry["checksum_matched_low"])))
        for key in ("false_locks", "recovered"):
            if key in entry and ch not in recovery:
                failures.append("channel %d: %s needs the recovery check (tb key recovery_check)" % (ch, key))
            elif key in entry:
                value = recovery[ch][key]
                note += ", %s %s" % (key.replace("_", " "), value)
                if value != entry[key]:
                    failures.append("channel %d: %s is %s, %s expected" % (ch, key, value, entry[key]))
        print(note)
    if failures:
        raise SystemExit("FAIL model_expect: " + "; ".join(failures))


def checksum_on_line(words, line):
    """True if the data words stand on the line (a string of '0' and '1', either polarity)
    and the next 32 line bits, as sum2 and sum1 words, match their Fletcher-32 modulo 65535."""
    sum2, sum1 = usher_tx.fletcher32(words)
    data = "".join("{:016b}".format(w) for w in words)
    for text in (line, line.translate(str.maketrans("01", "10"))):
        at = text.find(data)
        while at >= 0:
            sums = text[at + len(data):at + len(data) + 32]
            if len(sums) == 32 and (int(sums[:16], 2) % 65535, int(sums[16:], 2) % 65535) == (sum2, sum1):
                return True
            at = text.find(data, at + 1)
    return False


def find_records(records, pattern):
    """Index of the first run of consecutive records that matches pattern, or None."""
    for start in range(1, len(records) - len(pattern) + 1):
        if all(record_matches(records[start + k], records[start + k - 1], want) for k, want in enumerate(pattern)):
            return start
    return None


def record_matches(record, previous, want):
    for key, value in want.items():
        if key == "close":
            continue
        if key == "polarity_flip":
            if (record["polarity"] != previous["polarity"]) != bool(value):
                return False
        elif record[key] != value:
            return False
    return True


def main(argv):
    command = argv[1]
    if command == "stim":
        with open(argv[2]) as handle:
            build(json.load(handle), argv[3], text="--text" in argv[4:])
    elif command == "expect":
        expected_from_model(argv[2])
    elif command == "plumbing":
        expected_from_truth(argv[2])
    else:
        raise SystemExit("usher_stim.py stim SCENARIO OUT_DIR [--text] | expect OUT_DIR | plumbing OUT_DIR")


if __name__ == "__main__":
    main(sys.argv)
