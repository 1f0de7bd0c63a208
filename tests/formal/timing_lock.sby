# usher_timing_lock with partition C's timing fields in harness registers: the detector's
# update, its range and direction, the hysteresis and the gear (prove task, k-induction from
# any state, restarts and boundaries at any sample), and from the restart state the boundary
# that locks the timing and the one that unlocks it again (cover task: 42 unsplit bits from
# TL_INIT lock it, 6 split bits then unlock it).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 60

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -f rtl/usher_demod.f formal_timing_lock.sv --top formal_timing_lock
cover: read_slang -D TIMING_LOCK_COVER -f rtl/usher_demod.f formal_timing_lock.sv --top formal_timing_lock
prep -top formal_timing_lock

[files]
formal_timing_lock.sv
rtl ../../rtl
