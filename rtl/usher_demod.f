// usher-demod RTL file list, paths from the repository root.
+incdir+rtl
rtl/usher_demod.v
rtl/usher_issue.v
rtl/usher_cfg_store.v
rtl/usher_ctx_rf.v
rtl/usher_dco.v
rtl/usher_mixer.v
rtl/usher_bit_nco.v
rtl/usher_integrator.v
rtl/usher_agc.v
rtl/usher_fll.v
rtl/usher_carrier_lock.v
rtl/usher_timing_lock.v
rtl/usher_costas_loop.v
rtl/usher_bit_sync.v
rtl/usher_frame_sync.v
rtl/usher_fletcher.v
rtl/usher_frame_buffer.v
rtl/usher_frame_out.v
rtl/usher_status.v
rtl/usher_out_reg.v
rtl/usher_fifo.v
rtl/usher_ram_1p.v
rtl/usher_clock_gate.v
