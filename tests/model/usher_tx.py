# Transmitter and channel model: frame formatter, Fletcher-32, NRZ-L BPSK on a 1 MHz
# carrier at 5 MS/s, carrier offset and phase, bit-clock offset and drift, bits lost or
# repeated on the line, AWGN and 12-bit quantization. Produces one channel's ADC samples,
# the transmitted truth and where each frame's sync word (and a copy of it) lies on the line.
import numpy as np

SAMPLE_RATE = 5.0e6
CARRIER_HZ = 1.0e6
ADC_MIN = -2048
ADC_MAX = 2047
WORD_BITS = 16
SYNC_BITS = 32


def fletcher32(words):
    """Return (sum2, sum1), both mod 65535, summed from 0 over the 16-bit data words."""
    sum1 = 0
    sum2 = 0
    for word in words:
        sum1 = (sum1 + int(word)) % 65535
        sum2 = (sum2 + sum1) % 65535
    return sum2, sum1


def word_bits(words, width):
    """MSB-first bits of each word, concatenated."""
    words = np.asarray(words, dtype=np.uint64)
    shifts = np.arange(width - 1, -1, -1, dtype=np.uint64)
    return ((words[:, None] >> shifts[None, :]) & np.uint64(1)).astype(np.uint8).ravel()


def format_frame(sync_word, payload):
    """Line bits of one frame: sync word, data words, sum2 word, sum1 word."""
    sum2, sum1 = fletcher32(payload)
    words = list(payload) + [sum2, sum1]
    return np.concatenate([word_bits([sync_word], SYNC_BITS), word_bits(words, WORD_BITS)])


def bit_positions(n_samples, bit_rate, timing_phase, ppm, drift_ppm_per_s):
    """Transmitted bit position (in bits) at each sample: offset plus linear rate drift."""
    n = np.arange(n_samples, dtype=np.float64)
    bits_per_sample = bit_rate / SAMPLE_RATE
    drift_term = 1e-6 * drift_ppm_per_s * n * n / (2.0 * SAMPLE_RATE)
    return timing_phase + bits_per_sample * (n * (1.0 + 1e-6 * ppm) + drift_term)


def transmit(chan, n_samples, rng):
    """One channel's line signal.

    chan: dict with bit_rate, frame_words, sync_word and optional channel settings
    (see the verification section of the specification). rng: numpy Generator.
    Returns dict: samples (int16), bits (uint8, one per transmitted bit), frames
    (list of dicts: index, payload, sum2, sum1, first_data_sample, sync_errors, copy_end_sample,
    close_sample), lead_copy_end_sample, amplitude, sigma. first_data_sample is the first sample of the frame's
    first data bit, so the sample where its sync word ends; copy_end_sample the same for
    the sync-word copy of sync_copy_at (-1 without one); close_sample the first sample after
    the next frame's sync word, where the frame closes (-1 if the run ends before);
    lead_copy_end_sample the end of a sync-word copy that lies whole in a lead_frame lead (-1
    without one).
    """
    bit_rate = float(chan["bit_rate"])
    n_words = int(chan["frame_words"])
    sync_word = int(chan["sync_word"])
    samples_per_bit = SAMPLE_RATE / bit_rate
    frame_bits = SYNC_BITS + WORD_BITS * (n_words + 2)

    timing_phase = chan.get("timing_phase", "random")
    if timing_phase == "random":
        timing_phase = rng.uniform(0.0, 1.0)
    carrier_phase = chan.get("carrier_phase_deg", "random")
    carrier_phase = rng.uniform(0.0, 2 * np.pi) if carrier_phase == "random" else np.deg2rad(carrier_phase)
    # The receiver is enabled at an arbitrary point of the line's frame cycle.
    lead_bits = chan.get("lead_bits", "random")
    if lead_bits == "random":
        lead_bits = int(rng.integers(0, frame_bits))

    position = bit_positions(n_samples, bit_rate, timing_phase,
                             chan.get("timing_ppm", 0.0), chan.get("timing_drift_ppm_per_s", 0.0))
    n_bits = int(np.floor(position[-1])) + 1
    slips = chan.get("bit_slips", ())
    # Each dropped bit takes one more formatted bit onto the line before the run ends.
    n_dropped = sum(1 for slip in slips if slip[2] == "drop")
    n_frames = max(0, (n_bits + n_dropped - lead_bits + frame_bits - 1) // frame_bits)

    sync_every = int(chan.get("sync_in_payload_every", 0))
    copy_at = chan.get("sync_copy_at")
    if copy_at is not None and not 0 <= int(copy_at) <= WORD_BITS * n_words - SYNC_BITS:
        raise ValueError("sync_copy_at %r: 0 .. %d for N = %d" % (copy_at, WORD_BITS * n_words - SYNC_BITS, n_words))
    copy_word = sync_word ^ 0xFFFFFFFF if chan.get("sync_copy_inverted", False) else sync_word

    def frame_payload(index):
        # payload_bits below 16 keeps the top bits of every data word 0, as for narrow readings.
        payload = [int(w) for w in rng.integers(0, 1 << int(chan.get("payload_bits", WORD_BITS)), n_words)]
        if sync_every and index % sync_every == 0:
            if chan.get("sync_complement_in_payload", False):
                # The word in the first half of the payload, its complement in the second.
                half = n_words // 2
                payload = (plant_sync_word(payload[:half], sync_word, rng) +
                           plant_sync_word(payload[half:], sync_word ^ 0xFFFFFFFF, rng))
            else:
                payload = plant_sync_word(payload, sync_word, rng)
        if copy_at is not None:
            # A fixed field of user data equal to the sync word (or its complement).
            payload = place_bits(payload, copy_word, SYNC_BITS, int(copy_at))
        return payload

    if chan.get("lead_frame", False):
        # The line sent frames before the enable: the lead is the tail of a frame formatted
        # like the others (not in the truth), so a sync-word copy may lie in it.
        pieces = [format_frame(sync_word, frame_payload(-1))[frame_bits - lead_bits:]]
    else:
        pieces = [rng.integers(0, 2, lead_bits, dtype=np.uint8)]
    frames = []
    for index in range(n_frames):
        payload = frame_payload(index)
        sum2, sum1 = fletcher32(payload)
        first_bit = lead_bits + index * frame_bits + SYNC_BITS
        frames.append({"index": index, "payload": payload, "sum2": sum2, "sum1": sum1,
                       "first_bit": first_bit, "sync_errors": sync_errors(chan.get("corrupt_sync", ()), index)})
        line_bits = format_frame(sync_word, payload)
        line_bits = corrupt_sync(line_bits, chan.get("corrupt_sync", ()), index)
        pieces.append(corrupt_words(line_bits, chan.get("corrupt_words", ()), index))
    bits = np.concatenate(pieces)
    if slips:
        bits = slip_bits(bits, slips, lead_bits, frame_bits)
    bits = bits[:n_bits]

    symbols = 2.0 * bits[np.floor(position).astype(np.int64)] - 1.0
    if chan.get("inverted", False):
        symbols = -symbols
    if chan.get("phase_flips"):
        symbols = symbols * phase_flip_signs(position, chan["phase_flips"], lead_bits, frame_bits)
    cycles = np.mod(np.arange(n_samples) * ((CARRIER_HZ + chan.get("carrier_offset_hz", 0.0)) / SAMPLE_RATE), 1.0)
    carrier = np.cos(2 * np.pi * cycles + carrier_phase)

    amplitude, sigma = signal_level(chan.get("level", {}), chan.get("ebn0_db"), samples_per_bit)
    if chan.get("level", {}).get("mode") == "square":
        wave = amplitude * np.sign(symbols * carrier)
    else:
        wave = amplitude * symbols * carrier
    if sigma > 0:
        wave = wave + rng.normal(0.0, sigma, n_samples)
    scale = float(chan.get("level", {}).get("scale", 1.0))
    samples = np.clip(np.rint(wave * scale), ADC_MIN, ADC_MAX).astype(np.int16)

    # Keep frames whose whole line span was sent; note the sample where each data part starts.
    frame_start = np.searchsorted(position, [f["first_bit"] for f in frames], side="left")
    complete = []
    if slips:
        for frame in frames:
            frame["first_bit"] += line_shift(frame["first_bit"], slips, lead_bits, frame_bits)
        frame_start = np.searchsorted(position, [f["first_bit"] for f in frames], side="left")
    for frame, start in zip(frames, frame_start):
        if frame["first_bit"] - SYNC_BITS + frame_bits <= n_bits:
            frame["first_data_sample"] = int(start)
            frame["copy_end_sample"] = -1 if copy_at is None else line_sample(
                position, frame["first_bit"] + int(copy_at) + SYNC_BITS)
            frame["close_sample"] = line_sample(position, frame["first_bit"] + frame_bits)
            complete.append(frame)
    # A copy that lies whole in a lead_frame lead: the bit after it, counted back from frame 0.
    lead_copy_end = lead_bits - frame_bits + SYNC_BITS + int(copy_at or 0) + SYNC_BITS
    lead_copy_end_sample = line_sample(position, lead_copy_end) if (
        chan.get("lead_frame", False) and copy_at is not None and lead_copy_end >= SYNC_BITS) else -1
    return {"samples": samples, "bits": bits, "frames": complete, "lead_copy_end_sample": lead_copy_end_sample,
            "amplitude": amplitude * scale, "sigma": sigma * scale}


def line_sample(position, bit):
    """First sample of transmitted bit number bit (in line bits), -1 if the run ends before."""
    sample = int(np.searchsorted(position, bit, side="left"))
    return sample if sample < len(position) else -1


def sync_errors(corruptions, index):
    """Bit errors that corrupt_sync puts into frame index's sync word."""
    mask = 0
    for frame_index, entry in corruptions:
        if frame_index == index:
            mask ^= int(entry, 16) if isinstance(entry, str) else int(entry)
    return bin(mask & 0xFFFFFFFF).count("1")


def corrupt_words(frame_bits, corruptions, index):
    """Line errors after the formatter: each [frame index, word index, XOR mask] entry flips
    bits of that word of that frame on the line (word 0 .. N - 1 data, N sum2, N + 1 sum1).
    The checksums and the truth stay those of the formatted frame."""
    for frame_index, word_index, mask in corruptions:
        if frame_index == index:
            start = SYNC_BITS + WORD_BITS * int(word_index)
            frame_bits[start:start + WORD_BITS] ^= word_bits([int(mask)], WORD_BITS)
    return frame_bits


def corrupt_sync(frame_bits, corruptions, index):
    """Sync-word errors on the line: each [frame index, XOR mask] entry flips the bits of that
    frame's sync word where the 32-bit mask (an integer or a hex string, bit 31 the first bit
    on the line) has ones."""
    for frame_index, mask in corruptions:
        if frame_index == index:
            mask = int(mask, 16) if isinstance(mask, str) else int(mask)
            frame_bits[:SYNC_BITS] ^= word_bits([mask], SYNC_BITS)
    return frame_bits


def slip_positions(slips, lead_bits, frame_bits):
    """Formatted-stream index and kind of each [frame index, bit, "drop" | "repeat"] entry."""
    positions = []
    for frame_index, bit, kind in slips:
        if kind not in ("drop", "repeat") or not 0 <= int(bit) < frame_bits:
            raise ValueError("bit_slips entry %r: bit 0 .. %d, drop or repeat" % (
                [frame_index, bit, kind], frame_bits - 1))
        positions.append((lead_bits + int(frame_index) * frame_bits + int(bit), kind))
    if len(set(index for index, _ in positions)) != len(positions):
        raise ValueError("bit_slips: two entries on one bit")
    return sorted(positions)


def slip_bits(bits, slips, lead_bits, frame_bits):
    """Timing slips on the line: each [frame index, bit, "drop" | "repeat"] entry (bit 0 the
    first bit of that frame's sync word, counted in the formatted frame) loses that bit or sends
    it twice, so every later bit reaches the line one bit period earlier or later; the symbol
    rate does not change. The truth stays the formatted frames."""
    for index, kind in reversed(slip_positions(slips, lead_bits, frame_bits)):
        bits = np.delete(bits, index) if kind == "drop" else np.insert(bits, index, bits[index])
    return bits


def line_shift(index, slips, lead_bits, frame_bits):
    """Line bits gained (repeats) less line bits lost (drops) before formatted bit index."""
    return sum(1 if kind == "repeat" else -1
               for position, kind in slip_positions(slips, lead_bits, frame_bits) if position < index)


def phase_flip_signs(position, flips, lead_bits, frame_bits):
    """Carrier phase steps of 180 degrees: each [frame index, bit] entry (bit 0 is the first
    bit of that frame's sync word) turns the carrier by half a cycle where that line bit
    starts, so the line bits from there on reach the receiver complemented, as after a Costas
    cycle slip. Returns the +-1 factor of every sample."""
    starts = np.sort([lead_bits + int(frame) * frame_bits + int(bit) for frame, bit in flips])
    steps = np.searchsorted(starts, np.floor(position), side="right")
    return np.where(steps % 2 == 1, -1.0, 1.0)


def signal_level(level, ebn0_db, samples_per_bit):
    """Carrier amplitude A and noise sigma (LSB) from Eb/N0 = A^2 Ns / (4 sigma^2)."""
    mode = level.get("mode", "noise")
    ebn0 = None if ebn0_db is None else 10.0 ** (ebn0_db / 10.0)
    if mode == "noise":
        # Noise fills the ADC well; the carrier is derived, far below the noise at 1 kbps.
        sigma = float(level.get("sigma_lsb", 500.0))
        return np.sqrt(4.0 * sigma * sigma * ebn0 / samples_per_bit), sigma
    if mode in ("amplitude", "square"):
        amplitude = float(level.get("amplitude_lsb", ADC_MAX))
        if "sigma_lsb" in level:
            return amplitude, float(level["sigma_lsb"])
        if ebn0 is None:
            return amplitude, 0.0
        return amplitude, np.sqrt(amplitude * amplitude * samples_per_bit / (4.0 * ebn0))
    raise ValueError("unknown level mode " + mode)


def place_bits(payload, value, width, offset):
    """The payload with its bits offset .. offset + width - 1 (bit 0 the first payload bit on
    the line) replaced by value, most significant bit first: a fixed field of user data."""
    bits = word_bits(payload, WORD_BITS)
    bits[offset:offset + width] = word_bits([value], width)
    weights = 1 << np.arange(WORD_BITS - 1, -1, -1)
    return [int(w) for w in bits.reshape(-1, WORD_BITS).astype(np.int64) @ weights]


def plant_sync_word(payload, sync_word, rng):
    """Put the sync word into the payload at a random bit offset (a false sync for SCAN)."""
    bits = word_bits(payload, WORD_BITS)
    if len(bits) < SYNC_BITS:
        return payload
    offset = int(rng.integers(0, len(bits) - SYNC_BITS + 1))
    bits[offset:offset + SYNC_BITS] = word_bits([sync_word], SYNC_BITS)
    weights = 1 << np.arange(WORD_BITS - 1, -1, -1)
    return [int(w) for w in bits.reshape(-1, WORD_BITS).astype(np.int64) @ weights]
