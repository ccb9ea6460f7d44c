--timescale 1ns/1ps
+incdir+rtl/include
rtl/pcpm_srch_acs.v
rtl/pcpm_srch.v
dv/checkers/pcpm_srch_chk.sv
dv/unit/srch/tb_srch.sv
