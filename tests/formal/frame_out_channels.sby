# usher_frame_out (k-induction over the harness's invariants) at several channels: two (at
# MAXLEN = 2, full power-of-two pages, and at 5), three (channel codes above the top
# channel) and the default eight, at MAXLEN = 5 (frames longer than the prefetch FIFO, so
# the gapless rule is proved at one word per clock in steady state, and pages with unused
# words). Any write-queue state, any sink.
[tasks]
ch2_len2
ch2_len5
ch3_len5
ch8_len5

[options]
mode prove
multiclock on
depth 6

[engines]
smtbmc yices

[script]
read_verilog -formal formal_clock_toggle.v
ch2_len2: read_slang -f rtl/usher_demod.f -G CHANNELS=2 -G MAXLEN=2 --empty-blackboxes formal_clock_toggle_port.sv formal_frame_out.sv --top formal_frame_out
ch2_len5: read_slang -f rtl/usher_demod.f -G CHANNELS=2 -G MAXLEN=5 --empty-blackboxes formal_clock_toggle_port.sv formal_frame_out.sv --top formal_frame_out
ch3_len5: read_slang -f rtl/usher_demod.f -G CHANNELS=3 -G MAXLEN=5 --empty-blackboxes formal_clock_toggle_port.sv formal_frame_out.sv --top formal_frame_out
ch8_len5: read_slang -f rtl/usher_demod.f -G CHANNELS=8 -G MAXLEN=5 --empty-blackboxes formal_clock_toggle_port.sv formal_frame_out.sv --top formal_frame_out
prep -top formal_frame_out
# Indexed selects map to x bits for indices out of range, which the design never holds:
# let those bits take any value
techmap t:$shiftx
setundef -anyseq

[files]
formal_clock_toggle.v
formal_clock_toggle_port.sv
formal_frame_out.sv
rtl ../../rtl
