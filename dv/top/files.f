-f rtl/pcpm.f
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/top
dv/tb/pcpm_axis_if.sv
dv/tb/pcpm_apb_if.sv
dv/tb/pcpm_tb_pkg.sv
dv/checkers/pcpm_axis_chk.sv
dv/checkers/pcpm_apb_chk.sv
dv/checkers/pcpm_top_chk.sv
dv/checkers/pcpm_in_chk.sv
dv/checkers/pcpm_rsmp_chk.sv
dv/checkers/pcpm_nco_chk.sv
dv/checkers/pcpm_mf_chk.sv
dv/checkers/pcpm_ssp_chk.sv
dv/checkers/pcpm_vit_chk.sv
dv/checkers/pcpm_sync_chk.sv
dv/checkers/pcpm_fs_chk.sv
dv/checkers/pcpm_reg_chk.sv
dv/checkers/pcpm_srch_chk.sv
dv/checkers/pcpm_qm_chk.sv
dv/checkers/pcpm_cap_chk.sv
dv/top/pcpm_tb_binds.sv
dv/top/pcpm_tb.sv
