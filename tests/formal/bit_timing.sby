# One channel's bit-timing loop, usher_bit_nco, the gear of usher_timing_lock and the filter
# of usher_bit_sync (k-induction over the harness's invariants, from any state, restarts at
# any sample, the timing lock free), at the default PHASE_W = 24 and both ends of the legal
# range; and a cover task from the restart state that reaches a retarded mid, the suppressed
# second crossing of the half turn and the boundary after it (at 64 kbit/s the first mid
# comes about 40 samples after a restart).
[tasks]
pw20 prove
pw24 prove
pw28 prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 85

[engines]
smtbmc bitwuzla

[script]
pw20: read_slang -f rtl/usher_demod.f -G PHASE_W=20 formal_bit_timing.sv --top formal_bit_timing
pw24: read_slang -f rtl/usher_demod.f -G PHASE_W=24 formal_bit_timing.sv --top formal_bit_timing
pw28: read_slang -f rtl/usher_demod.f -G PHASE_W=28 formal_bit_timing.sv --top formal_bit_timing
cover: read_slang -D BIT_TIMING_COVER -f rtl/usher_demod.f formal_bit_timing.sv --top formal_bit_timing
prep -top formal_bit_timing

[files]
formal_bit_timing.sv
rtl ../../rtl
