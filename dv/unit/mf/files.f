--timescale 1ns/1ps
+incdir+rtl/include
rtl/pcpm_mf_rom.v
rtl/pcpm_mf_cmul.v
rtl/pcpm_mf_el.v
rtl/pcpm_mf.v
dv/checkers/pcpm_mf_chk.sv
dv/unit/mf/tb_mf.sv
