+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/top
dv/tb/selftest/pcpm_top_stub.sv
dv/tb/pcpm_axis_if.sv
dv/tb/pcpm_apb_if.sv
dv/tb/pcpm_tb_pkg.sv
dv/checkers/pcpm_axis_chk.sv
dv/checkers/pcpm_apb_chk.sv
dv/checkers/pcpm_top_chk.sv
dv/top/pcpm_tb_binds.sv
dv/top/pcpm_tb.sv
dv/tb/selftest/pcpm_tx_selftest.sv
dv/tb/selftest/pcpm_chk_selftest.sv
