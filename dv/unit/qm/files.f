+incdir+rtl/include
--timescale 1ns/1ps
rtl/pcpm_qm.v
rtl/pcpm_qm_ebn0.v
rtl/pcpm_qm_pn.v
dv/checkers/pcpm_qm_chk.sv
dv/unit/qm/tb_qm.sv
