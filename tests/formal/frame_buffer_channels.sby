# usher_frame_buffer (k-induction over the harness's invariants) at several channels: two
# (at MAXLEN = 2, full power-of-two pages, and at 5), three (a descriptor FIFO of 6 and
# channel codes above the top channel) and the default eight, at MAXLEN = 5 (a page with
# unused words). Words of all channels share the write queue and the descriptor FIFO.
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
smtbmc bitwuzla

[script]
read_verilog -formal formal_clock_toggle.v
ch2_len2: read_slang -f rtl/usher_demod.f -G CHANNELS=2 -G MAXLEN=2 --empty-blackboxes formal_clock_toggle_port.sv formal_frame_buffer.sv --top formal_frame_buffer
ch2_len5: read_slang -f rtl/usher_demod.f -G CHANNELS=2 -G MAXLEN=5 --empty-blackboxes formal_clock_toggle_port.sv formal_frame_buffer.sv --top formal_frame_buffer
ch3_len5: read_slang -f rtl/usher_demod.f -G CHANNELS=3 -G MAXLEN=5 --empty-blackboxes formal_clock_toggle_port.sv formal_frame_buffer.sv --top formal_frame_buffer
ch8_len5: read_slang -f rtl/usher_demod.f -G CHANNELS=8 -G MAXLEN=5 --empty-blackboxes formal_clock_toggle_port.sv formal_frame_buffer.sv --top formal_frame_buffer
prep -top formal_frame_buffer
# Indexed selects map to x bits for indices out of range, which the design never holds:
# let those bits take any value
techmap t:$shiftx
setundef -anyseq

[files]
formal_clock_toggle.v
formal_clock_toggle_port.sv
formal_frame_buffer.sv
rtl ../../rtl
