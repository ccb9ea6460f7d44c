+incdir+rtl/include
--timescale 1ns/1ps
rtl/pcpm_cap.v
rtl/pcpm_ram_sp.v
rtl/sim/fakeram7_2048x39.v
dv/checkers/pcpm_cap_chk.sv
dv/unit/cap/tb_cap.sv
