--timescale 1ns/1ps
+incdir+rtl/include
rtl/pcpm_sync_ted.v
rtl/pcpm_sync_tloop.v
rtl/pcpm_sync_lock.v
rtl/pcpm_sync_freq.v
rtl/pcpm_sync_alias.v
rtl/pcpm_sync_amp.v
rtl/pcpm_sync_stat.v
rtl/pcpm_sync_ctrl.v
rtl/pcpm_sync.v
dv/checkers/pcpm_sync_chk.sv
dv/xcheck/tb_x_sync.sv
