rtl/dj_pkg.sv
rtl/dj_rst_sync.sv
rtl/dj_clkgate.sv
rtl/dj_ram_1r1w.sv
rtl/dj_ram_1rw.sv
rtl/dj_fifo.sv
rtl/dj_shift.sv
rtl/dj_regs.sv
rtl/dj_jobq.sv
rtl/dj_codetab.sv
rtl/dj_codetab_ram.sv
rtl/dj_stats.sv
rtl/dj_llrin.sv
rtl/dj_sched.sv
rtl/dj_agen.sv
rtl/dj_vnu.sv
rtl/dj_cnu.sv
rtl/dj_part.sv
rtl/dj_synd.sv
rtl/dj_beat_pack.sv
rtl/dj_out.sv
rtl/dj_mexch.sv
rtl/dj_enc_pkg.sv
rtl/dj_enc_in.sv
rtl/dj_enc_core.sv
rtl/dj_enc_out.sv
rtl/dj_enc.sv
rtl/dj_ldpc.sv
