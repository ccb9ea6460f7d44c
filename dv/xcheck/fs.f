--timescale 1ns/1ps
+incdir+rtl/include
rtl/pcpm_fs.v
rtl/pcpm_fs_sync.v
rtl/pcpm_fs_pack.v
rtl/pcpm_fs_fifo.v
rtl/pcpm_fs_out.v
dv/checkers/pcpm_fs_chk.sv
dv/xcheck/tb_x_fs.sv
