# usher_frame_sync: legal transitions, the miss limit and the false-lock exit (prove task,
# k-induction), and the false-lock exit reached from reset (cover task). MAXLEN = 2 keeps the
# frame counter short, the properties do not depend on it. The cover task narrows the
# inputs (FRAME_SYNC_COVER in the harness); the exit then comes 507 steps after the start,
# so the covers are looked for from step 500 on, the steps before it only unrolled.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 520
cover: skip 500

[engines]
smtbmc yices

[script]
prove: read_slang -f rtl/usher_demod.f formal_frame_sync.sv --top formal_frame_sync
cover: read_slang -D FRAME_SYNC_COVER -f rtl/usher_demod.f formal_frame_sync.sv --top formal_frame_sync
prep -top formal_frame_sync

[files]
formal_frame_sync.sv
rtl ../../rtl
