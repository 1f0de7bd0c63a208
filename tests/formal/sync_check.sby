# usher_cfg_store's sync-word check over every 32-bit word, at SYNC_ERRS = 0, 2 (default)
# and 7 (the top of the range). The property holds in each solver step from free register
# state, so one step is a complete proof: the base case of depth 1 already checks every
# state, and the induction step agrees. CHANNELS = 1: the check does not use the channel.
[tasks]
errs0
errs2
errs7

[options]
mode prove
multiclock on
depth 1

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal formal_clock_toggle.v
errs0: read_slang -f rtl/usher_demod.f -G SYNC_ERRS=0 --empty-blackboxes formal_clock_toggle_port.sv formal_sync_check.sv --top formal_sync_check
errs2: read_slang -f rtl/usher_demod.f -G SYNC_ERRS=2 --empty-blackboxes formal_clock_toggle_port.sv formal_sync_check.sv --top formal_sync_check
errs7: read_slang -f rtl/usher_demod.f -G SYNC_ERRS=7 --empty-blackboxes formal_clock_toggle_port.sv formal_sync_check.sv --top formal_sync_check
prep -top formal_sync_check

[files]
formal_clock_toggle.v
formal_clock_toggle_port.sv
formal_sync_check.sv
rtl ../../rtl
