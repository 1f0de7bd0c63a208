# Vectors for tb_mod on usher_mod's gate-level netlist: a short run at the default parameters,
# a few frames of every kind (s_dat data, idle, PRBS) with sink stalls, a rejected write and a
# reset in operation, driven through the cycle model by tests/mod/gen_mod_top.py's driver.
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "mod"))
import gen_mod_top  # noqa: E402
import usher_mod_model as model  # noqa: E402

# One data word per frame: 80 line bits, about 100,000 cycles at 64 kbit/s and CLK_DIV 16.
FRAME_LEN = 1


def scenario(driver):
    rate_max = model.bit_rate_max(driver.params["phase_w"])

    # Power-up, preload of three words while disabled, then a clean s_dat start.
    driver.reset(3)
    driver.run(6)
    driver.dat_mode = "always"
    driver.feed(3)
    driver.run(12)
    driver.write(**driver.settings(bit_rate=rate_max, frame_len=FRAME_LEN, amp_shift=0,
                                   amp_mant=0, invert=0))
    # First data frame with an always-ready sink, the second with random stalls (err_late)
    # and clears, the third ready again; then the buffer is empty: an idle frame (underrun).
    driver.run_frames(1)
    driver.sink_mode = ("random", 0.4)
    driver.clear_rate = 0.01
    driver.run_frames(1)
    driver.clear_rate = 0.0
    driver.sink_mode = ("ready", 0)
    driver.run_frames(2)
    driver.clear_next = 1
    driver.run(10)

    # Reconfiguration while active: PRBS-23, inverted, at a clipping gain, for one frame.
    driver.write(**driver.settings(source=model.SRC_PRBS23, frame_len=FRAME_LEN, invert=1,
                                   amp_shift=0, amp_mant=7))
    driver.run_frames(1)

    # A rejected write stops the block (err_cfg set), then a PRBS-15 start, a reset in
    # operation mid-frame and a fresh PRBS-15 start that runs a few bits.
    driver.write(**driver.settings(frame_len=0))
    driver.run(20)
    driver.clear_next = 1
    driver.run(5)
    driver.write(**driver.settings(source=model.SRC_PRBS15, frame_len=FRAME_LEN))
    driver.run_bits(5)
    driver.reset(2)
    driver.run(5)
    driver.write(**driver.settings(source=model.SRC_PRBS15, frame_len=FRAME_LEN))
    driver.run_bits(5)
    driver.write(enable=0)
    driver.run(20)


def complete_frames(events):
    """Frames sent in full: the next frame start follows without a write or reset between.
    A frame start with a start event in its cycle opens a transmission (after a write or a
    reset), so the frame before it was cut."""
    count = 0
    for index, (cycle, text) in enumerate(events):
        if not text.startswith("frame"):
            continue
        rest = [event for event in events[index + 1:] if event != (cycle, "start")]
        if rest and rest[0][1].startswith("frame") and (rest[0][0], "start") not in rest[1:2]:
            count += 1
    return count


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: gen_gls_mod.py OUT SEED_NAME")
    params = dict(model.DEFAULTS)
    rng = random.Random(gen_mod_top.load_seed(sys.argv[2]))
    with open(sys.argv[1], "w") as out:
        out.write("# usher_mod gate-level vectors, written by gen_gls_mod.py from the usher_mod"
                  " model\n")
        driver = gen_mod_top.Driver(params, rng, out)
        scenario(driver)
        counts = driver.counts
        out.write("E %d %d %d\n" % (driver.cycle, counts["samples"], counts["cfg"]))
    events = [text for _, text in driver.model.events]
    summary = dict(counts)
    summary.update(cycles=driver.cycle, data_frames=events.count("frame data"),
                   idle_frames=events.count("frame idle"), prbs_frames=events.count("frame prbs"),
                   complete_frames=complete_frames(driver.model.events))
    for needed in ("data_frames", "idle_frames", "prbs_frames", "rejected", "resets", "samples",
                   "late_sets", "underrun_sets", "cfg_error_sets"):
        if summary[needed] == 0:
            sys.exit("gen_gls_mod: the run has no %s" % needed)
    print("FIGURE gen_gls_mod " + " ".join("%s=%d" % item for item in sorted(summary.items())))


if __name__ == "__main__":
    main()
