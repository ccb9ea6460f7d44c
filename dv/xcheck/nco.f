--timescale 1ns/1ps
+incdir+rtl/include
rtl/pcpm_nco_sincos.v
rtl/pcpm_nco.v
dv/checkers/pcpm_nco_chk.sv
dv/xcheck/tb_x_nco.sv
