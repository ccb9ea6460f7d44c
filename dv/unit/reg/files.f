+incdir+rtl/include
rtl/pcpm_reg_cfg.v
rtl/pcpm_reg_cnt.v
rtl/pcpm_reg_mon.v
rtl/pcpm_reg.v
dv/checkers/pcpm_reg_chk.sv
dv/unit/reg/tb_reg.sv
