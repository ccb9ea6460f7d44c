--timescale 1ns/1ps
+incdir+rtl/include
rtl/pcpm_rsmp_cic.v
rtl/pcpm_rsmp_hb.v
rtl/pcpm_rsmp_farrow.v
rtl/pcpm_rsmp.v
dv/checkers/pcpm_rsmp_chk.sv
dv/xcheck/tb_x_rsmp.sv
