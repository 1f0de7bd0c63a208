# Vectors for tb_frame_sync: bit streams with planted sync words, errors, inversions, misses
# and payload copies of the sync word, with check_match planted per step, and each step's
# expected outputs from the receiver model (specification section 6), false-alignment fields
# included. Usage: gen_frame_sync.py OUT [MAXLEN=n] [SYNC_ERRS=n] [MISS_LIMIT=n] [SEED_NAME=name]
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model  # noqa: E402

SCAN, CHECK, VERIFY, LOCK = model.FS_SCAN, model.FS_CHECK, model.FS_VERIFY, model.FS_LOCK
STATE_NAMES = {SCAN: "SCAN", CHECK: "CHECK", VERIFY: "VERIFY", LOCK: "LOCK"}
MASK32 = 0xFFFFFFFF
RETRIES = 200
# False alignment (section 6): consecutive suspect frames that end a LOCK, and the width of
# their count
FALSE_LOCK_FRAMES = 4
SUSPECT_W = 2
# Bit errors of a true sync word sent so that it matches in neither polarity (SYNC_ERRS < 16)
CORRUPT_ERRORS = 16


def word_bits(value, width):
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def bits_value(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | bit
    return value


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
        self.starts = {}

    def junk(self, rng, count):
        for _ in range(count):
            self.bits.append(rng.getrandbits(1))
            self.where.append(None)

    def frame(self, rng, sync_word, frame_len, inversion, sync_error_mask=0, sync_inverted=False,
              data=None, planted=None, embed=None, data_flip=None):
        """One frame on the line. planted = (bit offset in the payload, 32-bit word): the word is
        written over the payload there (the sync word inside the payload). embed = (bit offset in
        the data words, 32-bit word): the same, but part of the data, so that the checksum words
        cover it. data_flip = a data bit inverted after the checksum (a line bit error)."""
        frame_id = len(self.frames)
        if data is None:
            data = [rng.getrandbits(16) for _ in range(frame_len)]
        if embed is not None:
            offset, value = embed
            data_bits = []
            for word in data:
                data_bits += word_bits(word, 16)
            data_bits[offset:offset + 32] = word_bits(value, 32)
            data = [bits_value(data_bits[16 * k:16 * k + 16]) for k in range(frame_len)]
        sum2, sum1 = fletcher_words(data)
        payload = []
        for word in data + [sum2, sum1]:
            payload += word_bits(word, 16)
        if planted is not None:
            offset, value = planted
            payload[offset:offset + 32] = word_bits(value, 32)
        if data_flip is not None:
            payload[data_flip] ^= 1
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
        self.starts[frame_id] = len(self.bits)
        for position, bit in enumerate(line):
            self.bits.append(bit ^ inversion)
            self.where.append((frame_id, position))
        return frame_id


class FletcherCheck:
    """check_match as the pipeline makes it: the receiver model's Fletcher-32 step run on the
    word events of the trace, from the context's initial value 0."""

    def __init__(self):
        self.sum1, self.sum2, self.check_match = 0, 0, 0

    def value(self, lock_boundary, bit_index, close_number):
        return self.check_match

    def after(self, out):
        result = model.fletcher(out["word_valid"], out["word_first"], out["word_is_data"], out["word_is_sum2"],
                                out["word_is_sum1"], out["word_data"], self.sum1, self.sum2, self.check_match)
        self.sum1, self.sum2 = result["sum1_next"], result["sum2_next"]
        self.check_match = result["check_match_next"]


class PlantedCheck:
    """check_match planted per LOCK close: plan(close number from 1, bit index) gives the value at
    each LOCK boundary; every other step gets a random value, which the unit must not read."""

    def __init__(self, plan, rng):
        self.plan, self.rng = plan, rng

    def value(self, lock_boundary, bit_index, close_number):
        if lock_boundary:
            return int(bool(self.plan(close_number, bit_index)))
        return self.rng.getrandbits(1)

    def after(self, out):
        pass


def true_boundary_plan(stream):
    """check_match 1 at a close on the last bit of a transmitted sync word (the slot was read at
    the true alignment), 0 at any other close: a Fletcher result planted by alignment."""
    def plan(close_number, bit_index):
        where = stream.where[bit_index]
        return where is not None and where[1] == 31
    return plan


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
        # LOCK boundaries of the false-alignment rule (section 6, False alignment): a suspect
        # frame that stays in LOCK, the exit and the exit together with a hit of the copy, an
        # inverted hit and the MISS_LIMIT-th miss, the count started over by a good checksum
        # and by a slot without the sync word, and a suspect frame at the MISS_LIMIT exit
        self.false_kinds = {name: 0 for name in (
            "suspect", "false_exit", "false_exit_hit", "false_exit_inverted", "false_exit_miss_limit",
            "reset_by_checksum", "reset_by_unseen", "suspect_at_miss_limit")}

    def step(self, ctx, valid, decision, check_match):
        out = model.frame_sync(valid, decision, ctx["sync_word"], ctx["frame_len"], ctx["fs_state"],
                               ctx["shift_reg"], ctx["polarity"], ctx["bit_count"], ctx["miss_count"],
                               maxlen=self.maxlen, sync_errs=self.sync_errs, miss_limit=self.miss_limit,
                               sync_seen=ctx["sync_seen"], suspect_count=ctx["suspect_count"],
                               check_match=check_match)
        out["boundary_kind"] = self.check_boundary(ctx, valid, decision, out)
        out["false_kinds"] = self.check_false_alignment(ctx, valid, decision, check_match, out)
        new = dict(ctx, fs_state=out["fs_state_next"], shift_reg=out["shift_reg_next"],
                   polarity=out["polarity_next"], bit_count=out["bit_count_next"],
                   miss_count=out["miss_count_next"], sync_seen=out["sync_seen_next"],
                   suspect_count=out["suspect_count_next"])
        return out, new

    def check_false_alignment(self, ctx, valid, decision, check_match, out):
        """sync_seen_next, suspect_count_next and every row of a LOCK boundary written again from
        section 6 (state table and False alignment), independently of the model: a disagreement
        stops the generator. Returns the false-alignment kinds of a LOCK boundary."""
        sync_errs, kinds = self.sync_errs, []
        state, seen, count = ctx["fs_state"], ctx["sync_seen"], ctx["suspect_count"]
        if not valid:
            # Every _next field equals its input without a bit
            want = dict(sync_seen_next=seen, suspect_count_next=count)
        else:
            shift_next = ((ctx["shift_reg"] << 1) | (decision ^ ctx["polarity"])) & MASK32
            errs = bin(shift_next ^ ctx["sync_word"]).count("1")
            match, inverted = errs <= sync_errs, errs >= 32 - sync_errs
            boundary = state != SCAN and ctx["bit_count"] + 1 == model.frame_bits(ctx["frame_len"])
            if state != LOCK:
                want = dict(sync_seen_next=0, suspect_count_next=0)
            elif not boundary:
                want = dict(sync_seen_next=int(bool(seen) or match or inverted), suspect_count_next=count)
            else:
                suspect = not check_match and seen
                polarity, misses = ctx["polarity"], ctx["miss_count"]
                if suspect and count + 1 == FALSE_LOCK_FRAMES:
                    # The false-alignment row comes before every other LOCK row
                    state_next, polarity_next, misses_next = SCAN, polarity, 0
                    kinds.append("false_exit")
                    if match:
                        kinds.append("false_exit_hit")
                    elif inverted:
                        kinds.append("false_exit_inverted")
                    elif misses + 1 == self.miss_limit:
                        kinds.append("false_exit_miss_limit")
                elif match:
                    state_next, polarity_next, misses_next = LOCK, polarity, 0
                elif inverted:
                    state_next, polarity_next, misses_next = LOCK, polarity ^ 1, 0
                elif misses + 1 < self.miss_limit:
                    state_next, polarity_next, misses_next = LOCK, polarity, misses + 1
                else:
                    state_next, polarity_next, misses_next = SCAN, polarity, 0
                    if suspect:
                        kinds.append("suspect_at_miss_limit")
                if suspect and state_next == LOCK:
                    kinds.append("suspect")
                if not suspect and count > 0:
                    kinds.append("reset_by_checksum" if check_match else "reset_by_unseen")
                count_next = count + 1 if suspect and state_next == LOCK else 0
                want = dict(sync_seen_next=0, suspect_count_next=count_next, fs_state_next=state_next,
                            polarity_next=polarity_next, miss_count_next=misses_next, bit_count_next=0)
        for name, value in want.items():
            if out[name] != value:
                sys.exit("gen_frame_sync: model %s %d, section 6 gives %d for check_match %d, bit %d, %r" % (
                    name, out[name], value, check_match, decision, ctx))
        return kinds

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

    def simulate(self, ctx, bits, idle_rate=0.0, rng=None, check=None):
        """Steps of (valid, decision); idle steps (bit_valid low) are inserted at random. check
        gives check_match at each step (the Fletcher result by default). A trace entry is
        (valid, decision, outputs, context after, check_match)."""
        if check is None:
            check = FletcherCheck()
        steps = []
        for bit in bits:
            while rng is not None and rng.random() < idle_rate:
                steps.append((0, rng.getrandbits(1), None))
            steps.append((1, bit, True))
        trace = []
        bit_index, close_number = 0, 0
        for valid, decision, is_bit in steps:
            lock_boundary = bool(valid) and ctx["fs_state"] == LOCK and \
                ctx["bit_count"] + 1 == model.frame_bits(ctx["frame_len"])
            close_number += int(lock_boundary)
            check_match = check.value(lock_boundary, bit_index if valid else None, close_number)
            out, ctx = self.step(ctx, valid, decision, check_match)
            check.after(out)
            trace.append((valid, decision, out, dict(ctx), check_match))
            bit_index += int(bool(valid))
        return trace, ctx

    def emit_load(self, ctx, tag):
        self.scenarios += 1
        self.lines.append("T %s" % tag)
        self.lines.append(self.load_text(ctx))

    @staticmethod
    def load_text(ctx):
        return "L %d %08x %d %d %d %08x %d %d %d" % (
            ctx["fs_state"], ctx["shift_reg"], ctx["polarity"], ctx["bit_count"], ctx["miss_count"],
            ctx["sync_word"], ctx["frame_len"], ctx["sync_seen"], ctx["suspect_count"])

    def emit_trace(self, trace):
        for valid, decision, out, _, check_match in trace:
            self.steps += 1
            if out["boundary_kind"] is not None:
                self.boundaries[out["boundary_kind"]] += 1
            if out["frame_close"]:
                self.closes["confirmed" if out["frame_confirmed"] else "unconfirmed"] += 1
            for kind in out["false_kinds"]:
                self.false_kinds[kind] += 1
            self.lines.append("B %d %d %d %d %08x %d %d %d %d %d %04x %d %d %d %d %d %d %d %d %d %d %d" % (
                valid, decision, check_match, out["fs_state_next"], out["shift_reg_next"],
                out["polarity_next"], out["bit_count_next"], out["miss_count_next"], out["word_valid"],
                out["word_index"], out["word_data"], out["word_first"], out["word_is_data"],
                out["word_is_sum2"], out["word_is_sum1"], out["lock_next"], out["frame_boundary"],
                out["sync_errors"], out["frame_close"], out["frame_confirmed"], out["sync_seen_next"],
                out["suspect_count_next"]))

    def fresh_context(self, sync_word, frame_len, polarity=None):
        return dict(fs_state=SCAN, shift_reg=self.rng.getrandbits(32),
                    polarity=self.rng.getrandbits(1) if polarity is None else polarity,
                    bit_count=0, miss_count=0, sync_word=sync_word, frame_len=frame_len,
                    sync_seen=0, suspect_count=0)

    def error_mask(self, errors):
        mask = 0
        for position in self.rng.sample(range(32), errors):
            mask |= 1 << position
        return mask

    def run(self, tag, build, check, idle_rate=0.05):
        """Draws a scenario with build() until check(trace, stream) holds in the model, then
        emits it. A scenario that cannot be drawn stops the generator (never a silent skip).
        marks may give "check" (the source of check_match; the Fletcher result otherwise) and
        "aligned_from" (the first bit from which word events must be aligned)."""
        for _ in range(RETRIES):
            ctx, stream, marks = build()
            local = random.Random(self.rng.getrandbits(32))
            trace, _ = self.simulate(ctx, stream.bits, idle_rate, local, marks.get("check"))
            bit_trace = [entry for entry in trace if entry[0]]
            problem = check(bit_trace, stream, marks)
            if problem is None and marks.get("aligned_words", True):
                problem = self.alignment_problem(bit_trace, stream, marks.get("data_exact", True),
                                                 marks.get("aligned_from", 0))
            if problem is None:
                self.emit_load(ctx, tag)
                self.emit_trace(trace)
                return
        sys.exit("gen_frame_sync: scenario %s: %s" % (tag, problem))

    def alignment_problem(self, bit_trace, stream, data_exact, start=0):
        """Every word event from bit `start` on must sit at the end of word k of a transmitted
        frame and, where the payload was sent without errors, carry that word: no word from a
        false alignment."""
        for index, (_, _, out, _, _) in enumerate(bit_trace):
            if index < start or not out["word_valid"]:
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

    # ------------------------------------------------------------------ false alignment
    def sync_word_draw(self):
        """A sync word that passes the cfg check of section 4.3: no window 1 to 8 bits off
        matches it in either polarity."""
        while True:
            word = self.rng.getrandbits(32)
            if model.sync_word_ok(word, self.sync_errs):
                return word

    def copy_length(self):
        """A frame length whose data words hold a 32-bit copy of the sync word where MAXLEN
        allows it (the true alignment's checksum then covers the copy)."""
        if self.maxlen < 2:
            return 1
        return self.rng.choice([2, 3, self.rng.randint(2, min(self.maxlen, 8)), min(self.maxlen, 24)])

    def copy_place(self, frame_len):
        """(embedded, offset): a copy in the data words at a bit offset, or, when they are too
        short, anywhere in the payload written over it after the checksum."""
        if 16 * frame_len >= 32:
            return True, self.rng.randint(0, 16 * frame_len - 32)
        return False, self.rng.randint(0, 16 * (frame_len + 2) - 32)

    @staticmethod
    def copy_frame(stream, rng, sync_word, frame_len, inversion, place, value, **options):
        embedded, offset = place
        if value is None:
            return stream.frame(rng, sync_word, frame_len, inversion, **options)
        if embedded:
            return stream.frame(rng, sync_word, frame_len, inversion, embed=(offset, value), **options)
        return stream.frame(rng, sync_word, frame_len, inversion, planted=(offset, value), **options)

    @staticmethod
    def lock_held(bit_trace, first, last):
        """None when every bit from first to last (inclusive) leaves the channel in LOCK."""
        for index in range(first, min(last, len(bit_trace) - 1) + 1):
            if bit_trace[index][3]["fs_state"] != LOCK:
                return "LOCK left at bit %d" % index
        if last >= len(bit_trace):
            return "the stream ends before bit %d" % last
        return None

    def scenario_false_lock(self, tag, corrupt, exit_close, copy_inverted=False, exit_word="hit",
                            good_closes=(), recovery=None):
        """A copy of the sync word at a fixed payload offset of every frame, with the true sync
        words of the frames in `corrupt` sent with CORRUPT_ERRORS errors. SCAN meets the copy of
        frame 0 first, so the channel locks on the copy (false alignment); LOCK close q (from 1)
        falls on the copy of frame q + 2 and its slot holds the true sync word of frame q + 2.
        Hand-derived from section 6: the slot is suspect when that word was sent clean and its
        checksum failed (the false slot's Fletcher result fails, a draw where it passed is drawn
        again; good_closes plant check_match high there), and
        the LOCK ends at the close `exit_close`, where FALSE_LOCK_FRAMES suspect closes have
        come in a row. exit_word is the copy at that close: "hit", "inverted" (an inverted hit
        at the exit) or "miss_limit" (the copies of the last MISS_LIMIT closes up to the exit
        are missed, so the exit falls on the MISS_LIMIT-th miss). SCAN then meets the true word
        of frame exit_close + 3 and locks on it two frames later. recovery = frames that the
        specification's Recovery paragraph allows from the first clean true word (9, the
        candidate still in CHECK or VERIFY) or from the start of the first suspect slot (7)."""
        sync_errs, miss_limit = self.sync_errs, self.miss_limit
        frames = exit_close + 8

        # The construction itself must give the exit it names (a generator fault otherwise)
        run, count_after = 0, {}
        for close in range(1, exit_close + 1):
            suspect = close + 2 not in corrupt and close not in good_closes
            run = run + 1 if suspect else 0
            count_after[close] = run
            if run == FALSE_LOCK_FRAMES and close != exit_close:
                sys.exit("gen_frame_sync: scenario %s: construction ends LOCK at close %d" % (tag, close))
        if run != FALSE_LOCK_FRAMES:
            sys.exit("gen_frame_sync: scenario %s: construction does not end LOCK at close %d" % (
                tag, exit_close))
        count_after[exit_close] = 0
        missed = set()
        if exit_word == "miss_limit":
            missed = set(range(exit_close - miss_limit + 1, exit_close + 1))
            if min(missed) < 1:
                sys.exit("gen_frame_sync: scenario %s: MISS_LIMIT %d misses do not fit" % (tag, miss_limit))

        def build():
            rng = self.rng
            sync_word = self.sync_word_draw()
            frame_len = self.copy_length()
            place = self.copy_place(frame_len)
            inversion = rng.getrandbits(1)
            copy = sync_word ^ (MASK32 if copy_inverted else 0)
            stream = Stream()
            ctx = self.fresh_context(sync_word, frame_len)
            stream.junk(rng, rng.randint(0, 40))
            for frame in range(frames):
                close = frame - 2
                value = copy
                if close == exit_close and exit_word == "inverted":
                    value = copy ^ MASK32
                if close in missed:
                    value = copy ^ self.error_mask(sync_errs + 1)
                mask = self.error_mask(CORRUPT_ERRORS) if frame in corrupt else 0
                self.copy_frame(stream, rng, sync_word, frame_len, inversion, place, value,
                                sync_error_mask=mask)
            frame_bits = model.frame_bits(frame_len)
            first_copy = stream.starts[0] + 32 + place[1] + 31
            relock_word = stream.starts[exit_close + 3] + 31
            marks = dict(frame_bits=frame_bits, first_copy=first_copy, inversion=inversion,
                         relock_word=relock_word, aligned_from=relock_word + 2 * frame_bits,
                         data_exact=True)
            if not place[0] or good_closes:
                marks["check"] = PlantedCheck(
                    lambda close, index: close in good_closes if close <= exit_close
                    else true_boundary_plan(stream)(close, index), random.Random(rng.getrandbits(32)))
            return ctx, stream, marks

        def check(bit_trace, stream, marks):
            frame_bits, first_copy = marks["frame_bits"], marks["first_copy"]
            copy_polarity = marks["inversion"] ^ int(copy_inverted)
            if self.first_leave_scan(bit_trace) != first_copy:
                return "SCAN not left at the copy of frame 0"
            if bit_trace[first_copy][3]["polarity"] != copy_polarity:
                return "polarity after the copy of frame 0"
            if bit_trace[first_copy + frame_bits][3]["fs_state"] != VERIFY:
                return "no VERIFY on the copy of frame 1"
            lock_bit = first_copy + 2 * frame_bits
            exit_bit = first_copy + (exit_close + 2) * frame_bits
            problem = self.lock_held(bit_trace, lock_bit, exit_bit - 1)
            if problem:
                return "false LOCK: " + problem
            for close in range(1, exit_close + 1):
                bit = first_copy + (close + 2) * frame_bits
                entry = bit_trace[bit]
                if not entry[2]["frame_close"]:
                    return "no frame close at the copy of frame %d" % (close + 2)
                if entry[4] != int(close in good_closes):
                    return "close %d: check_match %d (the false slot passed its checksum)" % (close, entry[4])
                if entry[3]["suspect_count"] != count_after[close]:
                    return "close %d: suspect count %d, section 6 gives %d" % (
                        close, entry[3]["suspect_count"], count_after[close])
                want_misses = close - min(missed) + 1 if close in missed else 0
                if close < exit_close and entry[3]["miss_count"] != want_misses:
                    return "close %d: miss count %d, want %d" % (close, entry[3]["miss_count"], want_misses)
            before, out, after = bit_trace[exit_bit - 1][3], bit_trace[exit_bit][2], bit_trace[exit_bit][3]
            if after["fs_state"] != SCAN or after["miss_count"] != 0 or after["suspect_count"] != 0 \
                    or after["sync_seen"] != 0:
                return "exit close: state %s, misses %d, suspect %d" % (
                    STATE_NAMES[after["fs_state"]], after["miss_count"], after["suspect_count"])
            if after["polarity"] != before["polarity"]:
                return "polarity changed at the exit"
            want_errors = {"hit": 0, "inverted": 0, "miss_limit": sync_errs + 1}[exit_word]
            if out["sync_errors"] != want_errors or out["frame_confirmed"] != int(exit_word == "hit"):
                return "exit close: sync_errors %d, confirmed %d" % (out["sync_errors"],
                                                                     out["frame_confirmed"])
            if exit_word == "miss_limit" and miss_limit > 1 and before["miss_count"] != miss_limit - 1:
                return "misses before the exit %d" % before["miss_count"]
            relock_word = marks["relock_word"]
            if any(entry[3]["fs_state"] != SCAN for entry in bit_trace[exit_bit:relock_word]):
                return "SCAN left before the true sync word"
            after_word = bit_trace[relock_word][3]
            if after_word["fs_state"] != CHECK or after_word["polarity"] != marks["inversion"]:
                return "no CHECK in the line polarity on the true sync word"
            relock = relock_word + 2 * frame_bits
            if bit_trace[relock - 1][3]["fs_state"] != VERIFY:
                return "no VERIFY on the true alignment"
            problem = self.lock_held(bit_trace, relock, len(bit_trace) - 1)
            if problem:
                return "true LOCK: " + problem
            if recovery is not None:
                limit_frames, reference = recovery
                if reference == "first_clean":
                    start = stream.starts[min(frame for frame in range(frames) if frame not in corrupt)]
                else:
                    start = first_copy + (exit_close - FALSE_LOCK_FRAMES + 2) * frame_bits + 1
                if relock - start >= limit_frames * frame_bits:
                    return "LOCK on the true alignment %d bits after the reference, over %d frames" % (
                        relock - start, limit_frames)
            return None

        self.run(tag, build, check)

    def scenario_lock_copy(self, tag, copy_inverted, check_fails, bad_frames):
        """A true LOCK (entered at the sync word of frame 2) whose frames 2 .. 2 + bad_frames - 1
        fail their checksum (a data bit sent inverted) or carry a copy of the sync word at a fixed
        data offset with a good checksum; frame m's payload lies in the slot of LOCK close m - 1.
        Section 6: neither alone makes a suspect frame, so LOCK holds to the end with a suspect
        count of 0, and a copy sets sync_seen at its last bit."""
        frames = 2 + bad_frames + 2

        def build():
            rng = self.rng
            sync_word = self.sync_word_draw()
            frame_len = self.copy_length() if not check_fails else self.short_length()
            place = self.copy_place(frame_len)
            inversion = rng.getrandbits(1)
            stream = Stream()
            ctx = self.fresh_context(sync_word, frame_len)
            stream.junk(rng, rng.randint(0, 40))
            copies = []
            for frame in range(frames):
                bad = 2 <= frame < 2 + bad_frames
                if check_fails:
                    flip = rng.randrange(16 * frame_len) if bad else None
                    stream.frame(rng, sync_word, frame_len, inversion, data_flip=flip)
                else:
                    value = sync_word ^ (MASK32 if copy_inverted else 0) if bad else None
                    self.copy_frame(stream, rng, sync_word, frame_len, inversion, place, value)
                    if bad:
                        copies.append(stream.starts[frame] + 32 + place[1] + 31)
            marks = dict(frame_bits=model.frame_bits(frame_len), lock_bit=stream.starts[2] + 31, copies=copies,
                         data_exact=True)
            if not check_fails and not place[0]:
                marks["check"] = PlantedCheck(true_boundary_plan(stream), random.Random(rng.getrandbits(32)))
            return ctx, stream, marks

        def check(bit_trace, stream, marks):
            frame_bits, lock_bit = marks["frame_bits"], marks["lock_bit"]
            if self.first_leave_scan(bit_trace) != lock_bit - 2 * frame_bits:
                return "SCAN not left at the sync word of frame 0"
            problem = self.lock_held(bit_trace, lock_bit, len(bit_trace) - 1)
            if problem:
                return problem
            for close in range(1, frames - 2):
                entry = bit_trace[lock_bit + close * frame_bits]
                bad = close <= bad_frames
                if not entry[2]["frame_close"]:
                    return "no close %d" % close
                if entry[4] != int(not (check_fails and bad)):
                    return "close %d: check_match %d" % (close, entry[4])
                seen_before = bit_trace[lock_bit + close * frame_bits - 1][3]["sync_seen"]
                if check_fails and seen_before:
                    return "close %d: the sync word seen off the boundary" % close
                if not check_fails and bad and not seen_before:
                    return "close %d: the copy was not seen" % close
            for copy_end in marks["copies"]:
                if bit_trace[copy_end][3]["sync_seen"] != 1:
                    return "sync_seen low after the copy at bit %d" % copy_end
            if any(entry[3]["suspect_count"] for entry in bit_trace):
                return "suspect count above 0"
            return None

        self.run(tag, build, check)

    def scenario_timing_slip(self):
        """A true LOCK, then one extra bit on the line before frame 4: every later sync word
        lies one bit after the flywheel boundary. Hand-derived from section 6: close 2 (frame 4)
        is the first miss, and its slot read frame 3 intact; from close 3 on each slot holds
        the late word and a shifted frame (checksum failed), a suspect frame. Miss j falls on
        close j + 1 with suspect count j - 1, so LOCK ends at miss min(MISS_LIMIT,
        FALSE_LOCK_FRAMES + 1), by MISS_LIMIT or by the false-alignment row."""
        exit_miss = min(self.miss_limit, FALSE_LOCK_FRAMES + 1)
        frames = 4 + exit_miss + 4

        def build():
            rng = self.rng
            sync_word = self.sync_word_draw()
            frame_len = self.rng.choice([2, 3, 5, 8]) if self.maxlen >= 8 else self.short_length()
            inversion = rng.getrandbits(1)
            stream = Stream()
            ctx = self.fresh_context(sync_word, frame_len)
            stream.junk(rng, rng.randint(0, 40))
            for frame in range(frames):
                if frame == 4:
                    stream.junk(rng, 1)
                stream.frame(rng, sync_word, frame_len, inversion)
            frame_bits = model.frame_bits(frame_len)
            lock_bit = stream.starts[2] + 31
            exit_bit = lock_bit + (1 + exit_miss) * frame_bits
            # SCAN meets the late word at the bit after the exit; LOCK comes two frames later
            marks = dict(frame_bits=frame_bits, lock_bit=lock_bit, exit_bit=exit_bit,
                         relock=stream.starts[exit_miss + 5] + 31,
                         aligned_from=stream.starts[exit_miss + 5] + 31, data_exact=True)
            return ctx, stream, marks

        def check(bit_trace, stream, marks):
            frame_bits, lock_bit, exit_bit = marks["frame_bits"], marks["lock_bit"], marks["exit_bit"]
            problem = self.lock_held(bit_trace, lock_bit, exit_bit - 1)
            if problem:
                return problem
            for miss in range(1, exit_miss + 1):
                bit = lock_bit + (1 + miss) * frame_bits
                entry = bit_trace[bit]
                want_check = int(miss == 1)
                if entry[4] != want_check:
                    return "miss %d: check_match %d" % (miss, entry[4])
                if miss < exit_miss and (entry[3]["miss_count"] != miss or
                                         entry[3]["suspect_count"] != max(miss - 1, 0)):
                    return "miss %d: misses %d, suspect %d" % (miss, entry[3]["miss_count"],
                                                              entry[3]["suspect_count"])
            out, after = bit_trace[exit_bit][2], bit_trace[exit_bit][3]
            if after["fs_state"] != SCAN or after["miss_count"] != 0:
                return "no SCAN at miss %d" % exit_miss
            # Both rows end the LOCK at that close when MISS_LIMIT = FALSE_LOCK_FRAMES + 1
            by_rule = "false_exit" in out["false_kinds"]
            by_miss_limit = self.miss_limit < FALSE_LOCK_FRAMES + 1
            if self.miss_limit != FALSE_LOCK_FRAMES + 1 and by_rule == by_miss_limit:
                return "exit by the wrong row"
            if bit_trace[exit_bit + 1][3]["fs_state"] != CHECK:
                return "SCAN did not meet the late sync word at the bit after the exit"
            relock = marks["relock"]
            if bit_trace[relock - 1][3]["fs_state"] != VERIFY:
                return "no VERIFY on the late alignment"
            return self.lock_held(bit_trace, relock, len(bit_trace) - 1)

        self.run("timing_slip", build, check)

    def scenario_random_false(self, index, total_bits):
        """Frames of random length carrying a sync-word copy at a fixed offset (plain or
        inverted, sometimes with errors), random sync errors, inversions, junk and data bit
        errors, with check_match planted at random at every LOCK close."""
        rng = self.rng
        sync_word = self.sync_word_draw()
        frame_len = rng.choice([length for length in self.lengths() if length <= 4] +
                               [rng.randint(1, min(self.maxlen, 12))])
        good_rate = rng.choice([0.1, 0.3, 0.6])
        tag = "random_false_%d_len_%d" % (index, frame_len)

        def build():
            stream = Stream()
            ctx = self.fresh_context(sync_word, frame_len)
            place = self.copy_place(frame_len)
            copy = sync_word ^ (MASK32 if rng.random() < 0.3 else 0)
            inversion = rng.getrandbits(1)
            while len(stream.bits) < total_bits:
                draw = rng.random()
                if draw < 0.05:
                    stream.junk(rng, rng.randint(1, 2 * 16 * (frame_len + 4)))
                    continue
                if draw < 0.08:
                    inversion ^= 1
                errors = rng.choice([0, 0, 1, self.sync_errs, self.sync_errs + 1, CORRUPT_ERRORS,
                                     CORRUPT_ERRORS])
                copy_draw = rng.random()
                value = None if copy_draw < 0.15 else copy
                if value is not None and copy_draw < 0.25:
                    value ^= self.error_mask(rng.choice([1, self.sync_errs, self.sync_errs + 1, 32]))
                self.copy_frame(stream, rng, sync_word, frame_len, inversion, place, value,
                                sync_error_mask=self.error_mask(errors))
            for _ in range(len(stream.bits) // 300):
                position = rng.randrange(len(stream.bits))
                stream.bits[position] ^= 1
            check_rng = random.Random(rng.getrandbits(32))
            marks = {"data_exact": False, "aligned_words": False,
                     "check": PlantedCheck(lambda close, bit_index: check_rng.random() < good_rate,
                                           random.Random(rng.getrandbits(32)))}
            return ctx, stream, marks

        def check(bit_trace, stream, marks):
            return None

        self.run(tag, build, check, idle_rate=0.1)

    def scenario_lock_boundaries(self):
        """Single steps at a LOCK boundary for every suspect count, sync_seen, check_match, miss
        count (0 and MISS_LIMIT - 1) and word at the boundary (a hit and an inverted hit with
        SYNC_ERRS errors, a miss with SYNC_ERRS + 1): the order of the rows of section 6."""
        rng, sync_errs = self.rng, self.sync_errs
        self.lines.append("T lock_boundaries")
        self.scenarios += 1
        for count in range(FALSE_LOCK_FRAMES):
            for seen in (0, 1):
                for check_match in (0, 1):
                    for misses in sorted({0, self.miss_limit - 1}):
                        for word in ("hit", "inverted", "miss"):
                            sync_word = self.sync_word_draw()
                            frame_len = rng.choice(self.lengths())
                            target = sync_word ^ self.error_mask(sync_errs + int(word == "miss"))
                            if word == "inverted":
                                target ^= MASK32
                            polarity = rng.getrandbits(1)
                            ctx = dict(fs_state=LOCK, shift_reg=(target >> 1) | (rng.getrandbits(1) << 31),
                                       polarity=polarity, bit_count=model.frame_bits(frame_len) - 1,
                                       miss_count=misses, sync_word=sync_word, frame_len=frame_len,
                                       sync_seen=seen, suspect_count=count)
                            self.lines.append(self.load_text(ctx))
                            decision = (target & 1) ^ polarity
                            out, _ = self.step(ctx, 1, decision, check_match)
                            self.emit_trace([(1, decision, out, None, check_match)])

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
            # False-alignment fields: any legal value in LOCK, 0 elsewhere (section 4.4)
            in_lock = state == LOCK
            ctx["sync_seen"] = rng.getrandbits(1) if in_lock else 0
            ctx["suspect_count"] = rng.choice([0, 1, 2, FALSE_LOCK_FRAMES - 1, FALSE_LOCK_FRAMES - 1]) \
                if in_lock else 0
            self.lines.append(self.load_text(ctx))
            valid = int(rng.random() < 0.85)
            decision = rng.getrandbits(1)
            check_match = rng.getrandbits(1)
            out, _ = self.step(ctx, valid, decision, check_match)
            self.emit_trace([(valid, decision, out, None, check_match)])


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

    # False alignment (section 6): LOCK on a payload copy of the sync word
    gen.scenario_false_lock("false_lock_true_word_late", corrupt={0, 1, 2}, exit_close=4, recovery=(7, "slot"))
    gen.scenario_false_lock("false_lock_candidate", corrupt={0}, exit_close=4, recovery=(9, "first_clean"))
    gen.scenario_false_lock("false_lock_unseen_slots", corrupt=set(range(5)), exit_close=6,
                            recovery=(7, "slot"))
    gen.scenario_false_lock("false_lock_inverted_copy", corrupt={0, 1, 2}, exit_close=4, copy_inverted=True,
                            recovery=(7, "slot"))
    gen.scenario_false_lock("false_lock_reset_unseen", corrupt={0, 1, 2, 5}, exit_close=7)
    gen.scenario_false_lock("false_lock_reset_good_4", corrupt={0, 1, 2}, exit_close=8, good_closes=(4,))
    gen.scenario_false_lock("false_lock_reset_good_2", corrupt={0, 1, 2}, exit_close=6, good_closes=(2,))
    gen.scenario_false_lock("false_exit_inverted_hit", corrupt={0, 1, 2}, exit_close=4, exit_word="inverted")
    gen.scenario_false_lock("false_exit_inverted_hit_inverted_copy", corrupt={0, 1, 2}, exit_close=4,
                            copy_inverted=True, exit_word="inverted")
    miss_exit = max(FALSE_LOCK_FRAMES, miss_limit)
    gen.scenario_false_lock("false_exit_miss_limit", corrupt=set(range(miss_exit - 1)), exit_close=miss_exit,
                            exit_word="miss_limit")
    for number in range(2):
        gen.scenario_lock_copy("lock_checksum_failures_%d" % number, False, True, FALSE_LOCK_FRAMES + 2)
    for copy_inverted in (False, True):
        gen.scenario_lock_copy("lock_copy_good_checksum_%s" % ("inverted" if copy_inverted else "plain"),
                               copy_inverted, False, FALSE_LOCK_FRAMES + 2)
    gen.scenario_timing_slip()
    gen.scenario_lock_boundaries()
    for index in range(6):
        gen.scenario_random_false(index, 5000)

    # With MISS_LIMIT 1 every miss in LOCK ends it, so there is no plain miss.
    wanted = [name for name in gen.boundaries if not (name == "lock_miss" and miss_limit == 1)]
    missed = [name for name in wanted if gen.boundaries[name] == 0]
    if missed:
        sys.exit("gen_frame_sync: no frame boundary of kind %s" % ", ".join(missed))
    if min(gen.closes.values()) == 0:
        sys.exit("gen_frame_sync: frame closes not of both kinds (%r)" % gen.closes)
    # A suspect frame at the MISS_LIMIT exit: the timing slip plants it when 1 < MISS_LIMIT <=
    # FALSE_LOCK_FRAMES; at other values it is counted, not required.
    optional = set() if 1 < miss_limit <= FALSE_LOCK_FRAMES else {"suspect_at_miss_limit"}
    missed = [name for name, count in gen.false_kinds.items() if count == 0 and name not in optional]
    if missed:
        sys.exit("gen_frame_sync: no false-alignment boundary of kind %s" % ", ".join(missed))
    with open(sys.argv[1], "w") as handle:
        handle.write("\n".join(gen.lines) + "\nE\n")
    print("gen_frame_sync: %d scenarios, %d steps, MAXLEN=%d SYNC_ERRS=%d MISS_LIMIT=%d, boundaries %s, "
          "closes %s, false alignment %s" % (
              gen.scenarios, gen.steps, maxlen, sync_errs, miss_limit,
              " ".join("%s=%d" % item for item in sorted(gen.boundaries.items())),
              " ".join("%s=%d" % item for item in sorted(gen.closes.items())),
              " ".join("%s=%d" % item for item in sorted(gen.false_kinds.items()))))


if __name__ == "__main__":
    main()
