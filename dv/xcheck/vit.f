--timescale 1ns/1ps
+incdir+rtl/include
rtl/pcpm_ram_sp.v
rtl/sim/fakeram7_256x32.v
rtl/sim/fakeram7_2048x39.v
rtl/pcpm_vit_acs.v
rtl/pcpm_vit_res.v
rtl/pcpm_vit_tent.v
rtl/pcpm_vit_tb.v
rtl/pcpm_vit.v
dv/checkers/pcpm_vit_chk.sv
dv/xcheck/tb_x_vit.sv
