# Vectors for tb_frame_sync: bit streams with planted sync words, errors, inversions and
# misses, each step's expected outputs from the receiver model (specification section 6),
# including the frame boundary flag, the matched-polarity sync error count and the frame close.
# Usage: gen_frame_sync.py OUT [MAXLEN=n] [SYNC_ERRS=n] [MISS_LIMIT=n] [SEED_NAME=name]
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model  # noqa: E402

SCAN, CHECK, VERIFY, LOCK = model.FS_SCAN, model.FS_CHECK, model.FS_VERIFY, model.FS_LOCK
STATE_NAMES = {SCAN: "SCAN", CHECK: "CHECK", VERIFY: "VERIFY", LOCK: "LOCK"}
MASK32 = 0xFFFFFFFF
RETRIES = 200


def word_bits(value, width):
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def fletcher_words(data):
    """Independent Fletcher-32 of the data words: (sum2, sum1)."""
    sum1 = sum(data) % 65535
    sum2 = sum((len(data) - i) * word for i, word in enumerate(data)) % 65535
    return sum2, sum1


class Stream:
    """A receiver bit stream with, for every bit, the line position it came from:
    (frame id, bit position in the frame) or None for junk bits."""

    def __init__(self):
        self.bits = []
        self.where = []
        self.frames = {}

    def junk(self, rng, count):
        for _ in range(count):
            self.bits.append(rng.getrandbits(1))
            self.where.append(None)

    def frame(self, rng, sync_word, frame_len, inversion, sync_error_mask=0, sync_inverted=False,
              data=None, planted=None):
        """One frame on the line. planted = (bit offset in the payload, 32-bit word): the word is
        written over the payload there (the sync word inside the payload)."""
        frame_id = len(self.frames)
        if data is None:
            data = [rng.getrandbits(16) for _ in range(frame_len)]
        sum2, sum1 = fletcher_words(data)
        payload = []
        for word in data + [sum2, sum1]:
            payload += word_bits(word, 16)
        if planted is not None:
            offset, value = planted
            payload[offset:offset + 32] = word_bits(value, 32)
        sync = (sync_word ^ sync_error_mask) & MASK32
        if sync_inverted:
            sync ^= MASK32
        line = word_bits(sync, 32) + payload
        words = []
        for k in range(frame_len + 2):
            value = 0
            for bit in line[32 + 16 * k:48 + 16 * k]:
                value = (value << 1) | bit
            words.append(value)
        self.frames[frame_id] = words
        for position, bit in enumerate(line):
            self.bits.append(bit ^ inversion)
            self.where.append((frame_id, position))
        return frame_id


class Generator:
    def __init__(self, maxlen, sync_errs, miss_limit, rng):
        self.maxlen, self.sync_errs, self.miss_limit = maxlen, sync_errs, miss_limit
        self.rng = rng
        self.count_max = (1 << model.frame_cnt_w(maxlen)) - 1
        self.lines = []
        self.steps = 0
        self.scenarios = 0
        # Frame boundaries of every kind must appear (section 6, frame boundary)
        self.boundaries = {name: 0 for name in (
            "check_pass", "check_fail", "verify_pass", "verify_fail", "lock_hit", "lock_inverted_hit",
            "lock_miss", "lock_to_scan")}
        # Frame closes, confirmed and not (section 6, frame close)
        self.closes = {"confirmed": 0, "unconfirmed": 0}

    def step(self, ctx, valid, decision):
        out = model.frame_sync(valid, decision, ctx["sync_word"], ctx["frame_len"], ctx["fs_state"],
                               ctx["shift_reg"], ctx["polarity"], ctx["bit_count"], ctx["miss_count"],
                               maxlen=self.maxlen, sync_errs=self.sync_errs, miss_limit=self.miss_limit)
        out["boundary_kind"] = self.check_boundary(ctx, valid, decision, out)
        new = dict(ctx, fs_state=out["fs_state_next"], shift_reg=out["shift_reg_next"],
                   polarity=out["polarity_next"], bit_count=out["bit_count_next"],
                   miss_count=out["miss_count_next"])
        return out, new

    def check_boundary(self, ctx, valid, decision, out):
        """frame_boundary, sync_errors, frame_close and frame_confirmed written again here from
        section 6, independently of the model: a disagreement stops the generator. Returns the
        kind of boundary or None."""
        shift_next = ((ctx["shift_reg"] << 1) | (decision ^ ctx["polarity"])) & MASK32
        errs = bin(shift_next ^ ctx["sync_word"]).count("1")
        boundary = int(bool(valid) and ctx["fs_state"] != SCAN and
                       ctx["bit_count"] + 1 == model.frame_bits(ctx["frame_len"]))
        if out["frame_boundary"] != boundary:
            sys.exit("gen_frame_sync: model frame_boundary %d, section 6 gives %d for %r" % (
                out["frame_boundary"], boundary, ctx))
        close = int(boundary and ctx["fs_state"] == LOCK)
        if out["frame_close"] != close:
            sys.exit("gen_frame_sync: model frame_close %d, section 6 gives %d for %r" % (
                out["frame_close"], close, ctx))
        if out["frame_close"] and out["word_valid"]:
            sys.exit("gen_frame_sync: a word event and a frame close on one bit for %r" % ctx)
        if not boundary:
            return None
        if close and out["frame_confirmed"] != int(errs <= self.sync_errs):
            sys.exit("gen_frame_sync: model frame_confirmed %d with %d errors for %r" % (
                out["frame_confirmed"], errs, ctx))
        inverted_hit = ctx["fs_state"] == LOCK and errs >= 32 - self.sync_errs
        expected = 32 - errs if inverted_hit else errs
        if out["sync_errors"] != expected:
            sys.exit("gen_frame_sync: model sync_errors %d, section 6 gives %d for %r" % (
                out["sync_errors"], expected, ctx))
        match = errs <= self.sync_errs
        state, after = ctx["fs_state"], out["fs_state_next"]
        if state == CHECK:
            return "check_pass" if match else "check_fail"
        if state == VERIFY:
            return "verify_pass" if match else "verify_fail"
        if match:
            return "lock_hit"
        if inverted_hit:
            return "lock_inverted_hit"
        return "lock_to_scan" if after == SCAN else "lock_miss"

    def simulate(self, ctx, bits, idle_rate=0.0, rng=None):
        """Steps of (valid, decision); idle steps (bit_valid low) are inserted at random."""
        steps = []
        for bit in bits:
            while rng is not None and rng.random() < idle_rate:
                steps.append((0, rng.getrandbits(1), None))
            steps.append((1, bit, True))
        trace = []
        for valid, decision, is_bit in steps:
            out, ctx = self.step(ctx, valid, decision)
            trace.append((valid, decision, out, dict(ctx)))
        return trace, ctx

    def emit_load(self, ctx, tag):
        self.scenarios += 1
        self.lines.append("T %s" % tag)
        self.lines.append("L %d %08x %d %d %d %08x %d" % (
            ctx["fs_state"], ctx["shift_reg"], ctx["polarity"], ctx["bit_count"], ctx["miss_count"],
            ctx["sync_word"], ctx["frame_len"]))

    def emit_trace(self, trace):
        for valid, decision, out, _ in trace:
            self.steps += 1
            if out["boundary_kind"] is not None:
                self.boundaries[out["boundary_kind"]] += 1
            if out["frame_close"]:
                self.closes["confirmed" if out["frame_confirmed"] else "unconfirmed"] += 1
            self.lines.append("B %d %d %d %08x %d %d %d %d %d %04x %d %d %d %d %d %d %d %d %d" % (
                valid, decision, out["fs_state_next"], out["shift_reg_next"], out["polarity_next"],
                out["bit_count_next"], out["miss_count_next"], out["word_valid"], out["word_index"],
                out["word_data"], out["word_first"], out["word_is_data"], out["word_is_sum2"],
                out["word_is_sum1"], out["lock_next"], out["frame_boundary"], out["sync_errors"],
                out["frame_close"], out["frame_confirmed"]))

    def fresh_context(self, sync_word, frame_len, polarity=None):
        return dict(fs_state=SCAN, shift_reg=self.rng.getrandbits(32),
                    polarity=self.rng.getrandbits(1) if polarity is None else polarity,
                    bit_count=0, miss_count=0, sync_word=sync_word, frame_len=frame_len)

    def error_mask(self, errors):
        mask = 0
        for position in self.rng.sample(range(32), errors):
            mask |= 1 << position
        return mask

    def run(self, tag, build, check, idle_rate=0.05):
        """Draws a scenario with build() until check(trace, stream) holds in the model, then
        emits it. A scenario that cannot be drawn stops the generator (never a silent skip)."""
        for _ in range(RETRIES):
            ctx, stream, marks = build()
            local = random.Random(self.rng.getrandbits(32))
            trace, _ = self.simulate(ctx, stream.bits, idle_rate, local)
            bit_trace = [entry for entry in trace if entry[0]]
            problem = check(bit_trace, stream, marks)
            if problem is None and marks.get("aligned_words", True):
                problem = self.alignment_problem(bit_trace, stream, marks.get("data_exact", True))
            if problem is None:
                self.emit_load(ctx, tag)
                self.emit_trace(trace)
                return
        sys.exit("gen_frame_sync: scenario %s: %s" % (tag, problem))

    def alignment_problem(self, bit_trace, stream, data_exact):
        """Every word event must sit at the end of word k of a transmitted frame and, where the
        payload was sent without errors, carry that word: no word from a false alignment."""
        for index, (_, _, out, _) in enumerate(bit_trace):
            if not out["word_valid"]:
                continue
            where = stream.where[index]
            if where is None:
                return "word event on a junk bit %d" % index
            frame_id, position = where
            k = out["word_index"]
            if position != 32 + 16 * k + 15:
                return "word %d at line position %d of frame %d (false alignment)" % (k, position, frame_id)
            if data_exact and out["word_data"] != stream.frames[frame_id][k]:
                return "word %d of frame %d has data %04x, sent %04x" % (
                    k, frame_id, out["word_data"], stream.frames[frame_id][k])
        return None

    # ------------------------------------------------------------------ helpers on traces
    @staticmethod
    def state_after(bit_trace, bit_index):
        return bit_trace[bit_index][3]["fs_state"]

    @staticmethod
    def first_leave_scan(bit_trace):
        for index, entry in enumerate(bit_trace):
            if entry[3]["fs_state"] != SCAN:
                return index
        return None

    # ------------------------------------------------------------------ scenarios
    def lengths(self):
        return sorted({length for length in (1, 2, 3, self.maxlen) if 1 <= length <= self.maxlen})

    def short_length(self):
        return self.rng.choice([length for length in self.lengths() if length <= 4] or [1])

    def acquire(self, stream, sync_word, frame_len, inversion, frames):
        """Clean frames; returns the frame ids."""
        return [stream.frame(self.rng, sync_word, frame_len, inversion) for _ in range(frames)]

    def scenario_errors(self, target, inverted, errors):
        """The sync word with `errors` bit errors, plain or inverted, where state `target`
        evaluates it."""
        sync_errs = self.sync_errs
        sync_word = self.rng.getrandbits(32)
        frame_len = self.short_length()
        inversion = self.rng.getrandbits(1)
        accepted = errors <= sync_errs
        tag = "errors_%s_%s_%d" % (STATE_NAMES[target], "inverted" if inverted else "plain", errors)

        def build():
            stream = Stream()
            ctx = self.fresh_context(sync_word, frame_len)
            stream.junk(self.rng, self.rng.randint(0, 40))
            marks = {}
            mask = self.error_mask(errors)
            if target == SCAN:
                stream.frame(self.rng, sync_word, frame_len, inversion ^ int(inverted), sync_error_mask=mask)
                marks["test_bit"] = len(stream.bits) - 16 * (frame_len + 2) - 1
            else:
                stream.frame(self.rng, sync_word, frame_len, inversion)
                before = {CHECK: 0, VERIFY: 1, LOCK: 2}[target]
                self.acquire(stream, sync_word, frame_len, inversion, before)
                if target == LOCK:
                    # A cycle slip inverts the line from the sync word on.
                    slip = inversion ^ int(inverted)
                    stream.frame(self.rng, sync_word, frame_len, slip, sync_error_mask=mask)
                    self.acquire(stream, sync_word, frame_len, slip, 2)
                    marks["test_bit"] = len(stream.bits) - 3 * 16 * (frame_len + 4) + 31
                else:
                    stream.frame(self.rng, sync_word, frame_len, inversion, sync_error_mask=mask,
                                 sync_inverted=inverted)
                    marks["test_bit"] = len(stream.bits) - 16 * (frame_len + 2) - 1
                    self.acquire(stream, sync_word, frame_len, inversion, 2)
            # A missed slip leaves the payload read with the old polarity.
            marks["data_exact"] = not (target == LOCK and inverted and not accepted)
            return ctx, stream, marks

        def check(bit_trace, stream, marks):
            test_bit = marks["test_bit"]
            before = bit_trace[test_bit - 1][3] if test_bit > 0 else None
            after = bit_trace[test_bit][3]
            expected_before = {SCAN: SCAN, CHECK: CHECK, VERIFY: VERIFY, LOCK: LOCK}[target]
            if before is None or before["fs_state"] != expected_before:
                return "state before the test word is not %s" % STATE_NAMES[expected_before]
            if target == SCAN:
                first = self.first_leave_scan(bit_trace)
                if accepted and first != test_bit:
                    return "SCAN not left exactly at the planted word"
                if not accepted and first is not None and first <= test_bit:
                    return "SCAN left at or before the planted word"
                want = CHECK if accepted else SCAN
                if after["fs_state"] != want:
                    return "state after the word is %s" % STATE_NAMES[after["fs_state"]]
                if accepted and after["polarity"] != before["polarity"] ^ int(inverted):
                    return "polarity after an accepted word"
            elif target in (CHECK, VERIFY):
                want = {CHECK: VERIFY, VERIFY: LOCK}[target] if accepted and not inverted else SCAN
                if after["fs_state"] != want:
                    return "state after the word is %s" % STATE_NAMES[after["fs_state"]]
            else:
                hit = accepted
                if hit and after["fs_state"] != LOCK:
                    return "LOCK lost on a hit"
                if hit and after["miss_count"] != 0:
                    return "miss count after a hit"
                if hit and after["polarity"] != before["polarity"] ^ int(inverted):
                    return "polarity after a hit"
                if not hit and self.miss_limit > 1 and (after["fs_state"] != LOCK or after["miss_count"] != 1):
                    return "a miss did not count"
                if not hit and self.miss_limit == 1 and after["fs_state"] != SCAN:
                    return "a miss with MISS_LIMIT 1 did not end LOCK"
            return None

        self.run(tag, build, check)

    def scenario_misses(self, misses):
        sync_word = self.rng.getrandbits(32)
        frame_len = self.short_length()
        inversion = self.rng.getrandbits(1)
        tag = "misses_%d" % misses

        def build():
            stream = Stream()
            ctx = self.fresh_context(sync_word, frame_len)
            stream.junk(self.rng, self.rng.randint(0, 40))
            self.acquire(stream, sync_word, frame_len, inversion, 4)
            marks = {"boundaries": []}
            for _ in range(misses):
                stream.frame(self.rng, sync_word, frame_len, inversion,
                             sync_error_mask=self.error_mask(self.sync_errs + 1),
                             sync_inverted=self.rng.random() < 0.3)
                marks["boundaries"].append(len(stream.bits) - 16 * (frame_len + 2) - 1)
            stream.frame(self.rng, sync_word, frame_len, inversion)
            marks["last"] = len(stream.bits) - 16 * (frame_len + 2) - 1
            self.acquire(stream, sync_word, frame_len, inversion, 1)
            # Missed sync words were sent with errors, the payload without.
            marks["data_exact"] = True
            return ctx, stream, marks

        def check(bit_trace, stream, marks):
            for number, boundary in enumerate(marks["boundaries"], start=1):
                after = bit_trace[boundary][3]
                if number < self.miss_limit:
                    if after["fs_state"] != LOCK or after["miss_count"] != number:
                        return "miss %d: state %s, misses %d" % (number, STATE_NAMES[after["fs_state"]],
                                                                after["miss_count"])
                elif number == self.miss_limit and after["fs_state"] != SCAN:
                    return "miss %d did not end LOCK" % number
            last = bit_trace[marks["last"]][3]
            if misses < self.miss_limit and (last["fs_state"] != LOCK or last["miss_count"] != 0):
                return "a hit after %d misses did not clear the count" % misses
            if misses < self.miss_limit:
                # Flywheel: every frame slot that started in LOCK delivered all its words.
                words = sum(entry[2]["word_valid"] for entry in bit_trace)
                if words < (misses + 1) * (frame_len + 2):
                    return "flywheel frames not delivered"
            return None

        self.run(tag, build, check)

    def scenario_payload_sync(self, in_lock, inverted, aligned):
        """The sync word inside the payload: in SCAN it gives a false CHECK that must fail,
        never a LOCK nor a frame from it; in LOCK it is ignored."""
        sync_word = self.rng.getrandbits(32)
        frame_len = self.rng.choice([length for length in self.lengths() if length >= 2] or [1])
        inversion = self.rng.getrandbits(1)
        tag = "payload_sync_%s_%s_%s" % ("lock" if in_lock else "scan", "inverted" if inverted else "plain",
                                        "aligned" if aligned else "unaligned")
        payload_bits = 16 * (frame_len + 2)

        def build():
            stream = Stream()
            ctx = self.fresh_context(sync_word, frame_len)
            marks = {}
            if payload_bits < 32:
                sys.exit("gen_frame_sync: payload too short for %s" % tag)
            if aligned:
                offset = 16 * self.rng.randint(0, (payload_bits - 32) // 16)
            else:
                offset = self.rng.randint(0, payload_bits - 32)
                if offset % 16 == 0:
                    offset = offset + 1 if offset + 1 <= payload_bits - 32 else offset - 1
            planted = (offset, sync_word ^ (MASK32 if inverted else 0))
            if in_lock:
                stream.junk(self.rng, self.rng.randint(0, 40))
                self.acquire(stream, sync_word, frame_len, inversion, 4)
                stream.frame(self.rng, sync_word, frame_len, inversion, planted=planted)
                marks["planted_end"] = len(stream.bits) - payload_bits + offset + 31
                self.acquire(stream, sync_word, frame_len, inversion, 2)
            else:
                stream.frame(self.rng, sync_word, frame_len, inversion, planted=planted)
                # The channel starts listening inside this frame's payload, before the planted word.
                start = 32 + self.rng.randint(0, offset)
                stream.bits = stream.bits[start:]
                stream.where = stream.where[start:]
                marks["planted_end"] = offset + 31 + 32 - start
                self.acquire(stream, sync_word, frame_len, inversion, 6)
            marks["data_exact"] = True
            return ctx, stream, marks

        def check(bit_trace, stream, marks):
            planted_end = marks["planted_end"]
            if in_lock:
                if any(entry[3]["fs_state"] != LOCK for entry in bit_trace[planted_end - 40:]):
                    return "LOCK left around the payload sync word"
                return None
            if self.first_leave_scan(bit_trace) != planted_end:
                return "the planted word did not give the first CHECK"
            frame_bits = 16 * (frame_len + 4)
            false_boundary = planted_end + frame_bits
            if false_boundary >= len(bit_trace) or bit_trace[false_boundary][3]["fs_state"] != SCAN:
                return "the false alignment was not rejected at its CHECK boundary"
            if bit_trace[-1][3]["fs_state"] != LOCK:
                return "no LOCK on the true alignment"
            return None

        self.run(tag, build, check)

    def scenario_length(self, frame_len):
        sync_word = self.rng.getrandbits(32)
        inversion = self.rng.getrandbits(1)
        tag = "length_%d" % frame_len
        frames = 6

        def build():
            stream = Stream()
            ctx = self.fresh_context(sync_word, frame_len)
            stream.junk(self.rng, self.rng.randint(0, 40))
            self.acquire(stream, sync_word, frame_len, inversion, frames)
            return ctx, stream, {"data_exact": True}

        def check(bit_trace, stream, marks):
            if bit_trace[-1][3]["fs_state"] != LOCK:
                return "no LOCK"
            words = [entry[2] for entry in bit_trace if entry[2]["word_valid"]]
            # LOCK is entered at the sync word of the third frame; frames 2 .. 5 are delivered.
            if len(words) != (frames - 2) * (frame_len + 2):
                return "%d words delivered" % len(words)
            return None

        self.run(tag, build, check, idle_rate=0.02)

    def scenario_random_stream(self, index, total_bits):
        """Frames of random length with random sync errors, inversions (cycle slips), data bit
        errors and junk between them."""
        rng = self.rng
        sync_word = rng.getrandbits(32)
        frame_len = rng.choice(self.lengths() + [rng.randint(1, min(self.maxlen, 24))] * 2)
        tag = "random_%d_len_%d" % (index, frame_len)

        def build():
            stream = Stream()
            ctx = self.fresh_context(sync_word, frame_len)
            inversion = rng.getrandbits(1)
            while len(stream.bits) < total_bits:
                draw = rng.random()
                if draw < 0.08:
                    stream.junk(rng, rng.randint(1, 3 * 16 * (frame_len + 4)))
                    continue
                if draw < 0.12:
                    inversion ^= 1
                errors = rng.choice([0, 0, 0, 1, self.sync_errs, self.sync_errs + 1, rng.randint(0, 32)])
                stream.frame(rng, sync_word, frame_len, inversion,
                             sync_error_mask=self.error_mask(min(errors, 32)),
                             sync_inverted=rng.random() < 0.05)
            # Random data bit errors
            for _ in range(len(stream.bits) // 200):
                position = rng.randrange(len(stream.bits))
                stream.bits[position] ^= 1
            return ctx, stream, {"data_exact": False, "aligned_words": False}

        def check(bit_trace, stream, marks):
            return None

        self.run(tag, build, check, idle_rate=0.1)

    def scenario_random_contexts(self, count):
        """Single steps from random legal contexts: every state near a boundary and at word
        ends, both bit_valid values."""
        rng = self.rng
        self.lines.append("T random_contexts")
        self.scenarios += 1
        for _ in range(count):
            frame_len = rng.choice(self.lengths() + [rng.randint(1, self.maxlen)])
            frame_bits = model.frame_bits(frame_len)
            state = rng.choice([SCAN, CHECK, VERIFY, LOCK])
            sync_word = rng.getrandbits(32)
            if state == SCAN:
                bit_count = 0
            else:
                bit_count = rng.choice([frame_bits - 1, frame_bits - 2, 0, rng.randrange(frame_bits),
                                        16 * rng.randint(1, frame_len + 3) - 1,
                                        16 * (frame_len + 2) - 1, 16 * (frame_len + 3) - 1])
                bit_count = min(max(bit_count, 0), frame_bits - 1)
            miss_count = rng.randrange(self.miss_limit) if state == LOCK else 0
            # Shift registers one bit away from a (possibly inverted) match with some errors
            shift = rng.getrandbits(32)
            if rng.random() < 0.6:
                target = sync_word ^ self.error_mask(rng.randint(0, min(32, self.sync_errs + 2)))
                if rng.random() < 0.4:
                    target ^= MASK32
                shift = ((target >> 1) | (rng.getrandbits(1) << 31)) & MASK32
            ctx = dict(fs_state=state, shift_reg=shift, polarity=rng.getrandbits(1), bit_count=bit_count,
                       miss_count=miss_count, sync_word=sync_word, frame_len=frame_len)
            self.lines.append("L %d %08x %d %d %d %08x %d" % (
                state, shift, ctx["polarity"], bit_count, miss_count, sync_word, frame_len))
            valid = int(rng.random() < 0.85)
            decision = rng.getrandbits(1)
            out, _ = self.step(ctx, valid, decision)
            self.emit_trace([(valid, decision, out, None)])


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: gen_frame_sync.py OUT [MAXLEN=n] [SYNC_ERRS=n] [MISS_LIMIT=n] [SEED_NAME=name]")
    params = dict(MAXLEN="256", SYNC_ERRS="2", MISS_LIMIT="3", SEED_NAME="frame-sync")
    params.update(dict(arg.split("=", 1) for arg in sys.argv[2:]))
    maxlen, sync_errs, miss_limit = int(params["MAXLEN"]), int(params["SYNC_ERRS"]), int(params["MISS_LIMIT"])
    rng = random.Random(load_seed(params["SEED_NAME"], "frame_seeds.txt"))
    gen = Generator(maxlen, sync_errs, miss_limit, rng)

    for target in (SCAN, CHECK, VERIFY, LOCK):
        for inverted in (False, True):
            for errors in range(sync_errs + 2):
                gen.scenario_errors(target, inverted, errors)
    for misses in sorted({max(miss_limit - 1, 0), miss_limit}):
        gen.scenario_misses(misses)
    if miss_limit > 2:
        gen.scenario_misses(1)
    for in_lock in (False, True):
        for inverted in (False, True):
            for aligned in (False, True):
                gen.scenario_payload_sync(in_lock, inverted, aligned)
    for frame_len in gen.lengths():
        gen.scenario_length(frame_len)
    for index in range(6):
        gen.scenario_random_stream(index, 12000)
    gen.scenario_random_contexts(3000)

    # With MISS_LIMIT 1 every miss in LOCK ends it, so there is no plain miss.
    wanted = [name for name in gen.boundaries if not (name == "lock_miss" and miss_limit == 1)]
    missed = [name for name in wanted if gen.boundaries[name] == 0]
    if missed:
        sys.exit("gen_frame_sync: no frame boundary of kind %s" % ", ".join(missed))
    if min(gen.closes.values()) == 0:
        sys.exit("gen_frame_sync: frame closes not of both kinds (%r)" % gen.closes)
    with open(sys.argv[1], "w") as handle:
        handle.write("\n".join(gen.lines) + "\nE\n")
    print("gen_frame_sync: %d scenarios, %d steps, MAXLEN=%d SYNC_ERRS=%d MISS_LIMIT=%d, boundaries %s, "
          "closes %s" % (gen.scenarios, gen.steps, maxlen, sync_errs, miss_limit,
                         " ".join("%s=%d" % item for item in sorted(gen.boundaries.items())),
                         " ".join("%s=%d" % item for item in sorted(gen.closes.items()))))


if __name__ == "__main__":
    main()
