+incdir+rtl/include
rtl/pcpm_in.v
rtl/pcpm_in_dc.v
dv/checkers/pcpm_in_chk.sv
dv/unit/in/tb_in.sv
