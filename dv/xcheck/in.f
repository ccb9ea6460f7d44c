--timescale 1ns/1ps
+incdir+rtl/include
rtl/pcpm_in.v
rtl/pcpm_in_dc.v
dv/checkers/pcpm_in_chk.sv
dv/xcheck/tb_x_in.sv
