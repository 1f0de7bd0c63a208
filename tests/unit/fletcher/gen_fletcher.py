# Vectors for tb_fletcher: the published Fletcher-32 check values of the fixture file,
# modulo edges, single bit flips, complemented and random frames, each ended by a frame
# close. Expected sums come from closed-form sums in this file (independent of the
# receiver model, which is cross-checked here).
# Usage: gen_fletcher.py FIXTURE OUT
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))
from unit_vectors import load_seed, model  # noqa: E402

MOD = 65535


def prefix_sums(data):
    """sum1 and sum2 after each data word, from the closed forms
    sum1 = sum(w_i), sum2 = sum((n - i) w_i) over the first n words, both mod 65535."""
    sums = []
    for count in range(1, len(data) + 1):
        sum1 = sum(data[:count]) % MOD
        sum2 = sum((count - i) * word for i, word in enumerate(data[:count])) % MOD
        sums.append((sum1, sum2))
    return sums


def check_words(data):
    sum1, sum2 = prefix_sums(data)[-1]
    return sum2, sum1


def string_words(text):
    """Little-endian 16-bit words of an ASCII string, an odd length padded with a zero byte,
    as the test vectors' source forms them."""
    raw = text.encode("ascii")
    if len(raw) % 2:
        raw += b"\0"
    return [raw[i] | (raw[i + 1] << 8) for i in range(0, len(raw), 2)]


class Writer:
    def __init__(self):
        self.lines = []
        self.frames = 0
        self.words = 0
        self.sum_ok_checks = 0

    def step(self, valid, first, is_data, is_sum2, is_sum1, close, confirmed, data, exp_sum1, exp_sum2,
             exp_match, exp_ok):
        self.words += 1
        if exp_ok >= 0:
            self.sum_ok_checks += 1
        self.lines.append("W %d %d %d %d %d %d %d %04x %04x %04x %d %d" % (
            valid, first, is_data, is_sum2, is_sum1, close, confirmed, data, exp_sum1, exp_sum2, exp_match,
            exp_ok))

    def frame(self, tag, data, received_sum2, received_sum1, rng, idle_rate=0.1, confirmed=1):
        """Data words, then the received sum2 and sum1 words, with idle steps (word_valid low,
        random flags and data) between them, then the frame close (section 6: word_valid low,
        frame_close high, frame_confirmed as given). Returns the expected check_match of the
        checksum words; sum_ok at the close is check_match and frame_confirmed."""
        self.frames += 1
        self.lines.append("T %s" % tag)
        sums = prefix_sums(data)
        expected_sum1, expected_sum2 = sums[-1]
        reference = model.fletcher
        state = dict(sum1=rng.getrandbits(16), sum2=rng.getrandbits(16), check_match=rng.getrandbits(1))
        self.lines.append("L %04x %04x %d" % (state["sum1"], state["sum2"], state["check_match"]))
        match_sum2 = int(received_sum2 % MOD == expected_sum2)
        match_expected = int(match_sum2 and received_sum1 % MOD == expected_sum1)
        events = [(1, int(k == 0), 1, 0, 0, 0, word) for k, word in enumerate(data)]
        events += [(1, 0, 0, 1, 0, 0, received_sum2), (1, 0, 0, 0, 1, 0, received_sum1)]
        events += [(0, rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1), 1,
                    rng.getrandbits(16))]
        for index, (valid, first, is_data, is_sum2, is_sum1, close, word) in enumerate(events):
            while rng.random() < idle_rate:
                flags = [rng.getrandbits(1) for _ in range(4)]
                idle_word = rng.getrandbits(16)
                idle_confirmed = rng.getrandbits(1)
                self.step(0, *flags, 0, idle_confirmed, idle_word, state["sum1"], state["sum2"],
                          state["check_match"], -1)
                out = reference(0, *flags, idle_word, state["sum1"], state["sum2"], state["check_match"], 0,
                                idle_confirmed)
                if (out["sum1_next"], out["sum2_next"], out["check_match_next"]) != (
                        state["sum1"], state["sum2"], state["check_match"]) or out["sum_ok"]:
                    sys.exit("gen_fletcher: the receiver model changes its sums without a word")
            if valid and is_data:
                new_sum1, new_sum2 = sums[index]
                new_match = state["check_match"]
            else:
                new_sum1, new_sum2 = state["sum1"], state["sum2"]
                new_match = {(1, 0): match_sum2, (0, 1): match_expected}.get(
                    (is_sum2, is_sum1), state["check_match"]) if valid else state["check_match"]
            step_confirmed = confirmed if close else rng.getrandbits(1)
            exp_ok = int(bool(state["check_match"]) and bool(step_confirmed)) if close else -1
            out = reference(valid, first, is_data, is_sum2, is_sum1, word, state["sum1"], state["sum2"],
                            state["check_match"], close, step_confirmed)
            if (out["sum1_next"], out["sum2_next"], out["check_match_next"]) != (new_sum1, new_sum2, new_match) \
                    or (close and out["sum_ok"] != exp_ok):
                sys.exit("gen_fletcher: the receiver model differs from the closed-form sums (%s)" % tag)
            if close and state["check_match"] != match_expected:
                sys.exit("gen_fletcher: check_match at the close is not that of the checksum words (%s)" % tag)
            self.step(valid, first, is_data, is_sum2, is_sum1, close, step_confirmed, word, new_sum1, new_sum2,
                      new_match, exp_ok)
            state = dict(sum1=new_sum1, sum2=new_sum2, check_match=new_match)
        return match_expected


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: gen_fletcher.py FIXTURE OUT")
    rng = random.Random(load_seed("fletcher", "frame_seeds.txt"))
    writer = Writer()

    # Published check values
    published = 0
    with open(sys.argv[1]) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if len(fields) != 2:
                sys.exit("gen_fletcher: unparsed fixture line %r" % line)
            text, check = fields[0], int(fields[1], 16)
            data = string_words(text)
            sum2, sum1 = check_words(data)
            if (sum2 << 16 | sum1) != check:
                sys.exit("gen_fletcher: closed-form sums of %r give %08X, the source says %08X" % (
                    text, sum2 << 16 | sum1, check))
            if writer.frame("published_%s" % text, data, check >> 16, check & 0xFFFF, rng) != 1:
                sys.exit("gen_fletcher: published frame %r not good" % text)
            published += 1
    if published < 3:
        sys.exit("gen_fletcher: only %d published vectors" % published)

    # Modulo edges: a sum of 0 is received as 0x0000 or 0xFFFF; data words 0xFFFF count as 0;
    # sums that pass 65535 and wrap.
    edge_frames = [
        [0x0000], [0xFFFF], [0xFFFF, 0xFFFF], [0x0001, 0xFFFE], [0xFFFE, 0x0001], [0xFFFE, 0xFFFE],
        [0xFFFF] * 7, [0xFFFE] * 9, [0x8000, 0x8000, 0x7FFF], [0x0000] * 4,
    ]
    for index, data in enumerate(edge_frames):
        sum2, sum1 = check_words(data)
        for variant, (received_sum2, received_sum1) in enumerate(
                [(sum2, sum1), (sum2 or 0xFFFF, sum1 or 0xFFFF), (sum2, sum1 or 0xFFFF), (sum2 or 0xFFFF, sum1)]):
            if writer.frame("edge_%d_%d" % (index, variant), data, received_sum2, received_sum1, rng) != 1:
                sys.exit("gen_fletcher: edge frame %d variant %d not good" % (index, variant))
        # 0xFFFF where the sum is not 0, and 0x0000 where it is 65534 - never equal
        if sum1 != 0:
            if writer.frame("edge_%d_sum1_ffff" % index, data, sum2, 0xFFFF, rng) != 0:
                sys.exit("gen_fletcher: edge frame %d: 0xFFFF taken for a nonzero sum1" % index)
        if sum2 != 0:
            if writer.frame("edge_%d_sum2_ffff" % index, data, 0xFFFF, sum1, rng) != 0:
                sys.exit("gen_fletcher: edge frame %d: 0xFFFF taken for a nonzero sum2" % index)
    # Frames whose sums end at 0 through a wrap (not just from zero data)
    for index in range(6):
        data = [rng.getrandbits(16) for _ in range(rng.randint(1, 8))]
        total = sum(data) % MOD
        data.append((MOD - total) % MOD)
        sum2, sum1 = check_words(data)
        if sum1 != 0:
            sys.exit("gen_fletcher: wrap frame sum1 not zero")
        writer.frame("wrap_zero_%d" % index, data, sum2, 0xFFFF if index % 2 else 0, rng)

    # Single bit flips anywhere in data or checksum: every one gives sum_ok low
    flip_frames = [[rng.getrandbits(16) for _ in range(length)] for length in (1, 2, 3, 5)]
    flip_frames.append([0xFFFF, 0x0000, 0xFFFF])
    for index, data in enumerate(flip_frames):
        sum2, sum1 = check_words(data)
        sent = data + [sum2, sum1]
        for word_position in range(len(sent)):
            for bit in range(16):
                corrupt = list(sent)
                corrupt[word_position] ^= 1 << bit
                if writer.frame("flip_%d_w%d_b%d" % (index, word_position, bit), corrupt[:-2], corrupt[-2],
                                corrupt[-1], rng, idle_rate=0.0) != 0:
                    sys.exit("gen_fletcher: a single bit flip gave a good frame")
    long_data = [rng.getrandbits(16) for _ in range(256)]
    sum2, sum1 = check_words(long_data)
    long_sent = long_data + [sum2, sum1]
    for flip in range(40):
        word_position, bit = rng.randrange(len(long_sent)), rng.randrange(16)
        corrupt = list(long_sent)
        corrupt[word_position] ^= 1 << bit
        if writer.frame("flip_long_w%d_b%d" % (word_position, bit), corrupt[:-2], corrupt[-2], corrupt[-1],
                        rng, idle_rate=0.0) != 0:
            sys.exit("gen_fletcher: a single bit flip gave a good long frame")

    # Complemented frames (a cycle slip before the frame): Fletcher-32 modulo 65535 matches
    # them, so only an unconfirmed close marks them bad (section 6, frame close).
    for index in range(20):
        data = [rng.getrandbits(16) for _ in range(rng.choice([1, 2, 5, 64, 256]))]
        sum2, sum1 = check_words(data)
        inverted = [word ^ 0xFFFF for word in data]
        for confirmed in (0, 1):
            if writer.frame("inverted_%d_confirmed_%d" % (index, confirmed), inverted, sum2 ^ 0xFFFF, sum1 ^ 0xFFFF,
                            rng, confirmed=confirmed) != 1:
                sys.exit("gen_fletcher: a complemented frame did not match its complemented checksum")

    # Random frames, good and bad, lengths 1 .. 1024 (biased to short and to the default MAXLEN),
    # closes confirmed or not
    good = bad = 0
    for index in range(300):
        length = rng.choice([1, 2, 3, rng.randint(1, 16), rng.randint(1, 256), 256, 1024 if index % 50 == 0 else 7])
        data = [rng.choice([rng.getrandbits(16), 0xFFFF, 0x0000, 0xFFFE]) for _ in range(length)]
        sum2, sum1 = check_words(data)
        draw = rng.random()
        if draw < 0.5:
            received = (sum2, sum1)
        elif draw < 0.7:
            received = (rng.getrandbits(16), sum1)
        elif draw < 0.9:
            received = (sum2, rng.getrandbits(16))
        else:
            received = (rng.getrandbits(16), rng.getrandbits(16))
        confirmed = int(rng.random() < 0.8)
        if writer.frame("random_%d" % index, data, received[0], received[1], rng, confirmed=confirmed) and confirmed:
            good += 1
        else:
            bad += 1
    if good < 50 or bad < 50:
        sys.exit("gen_fletcher: random frames not mixed (%d good, %d bad)" % (good, bad))

    with open(sys.argv[2], "w") as handle:
        handle.write("\n".join(writer.lines) + "\nE\n")
    print("gen_fletcher: %d frames (%d published), %d words, %d sum_ok checks" % (
        writer.frames, published, writer.words, writer.sum_ok_checks))


if __name__ == "__main__":
    main()
