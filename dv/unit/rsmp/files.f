+incdir+rtl/include
rtl/pcpm_rsmp_cic.v
rtl/pcpm_rsmp_hb.v
rtl/pcpm_rsmp_farrow.v
rtl/pcpm_rsmp.v
dv/checkers/pcpm_rsmp_chk.sv
dv/unit/rsmp/tb_rsmp.sv
