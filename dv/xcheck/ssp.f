--timescale 1ns/1ps
+incdir+rtl/include
rtl/pcpm_ssp_rot.v
rtl/pcpm_ssp_dec.v
rtl/pcpm_ssp.v
dv/checkers/pcpm_ssp_chk.sv
dv/xcheck/tb_x_ssp.sv
