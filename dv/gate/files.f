+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/top
+define+PCPM_GATE
rtl/sim/fakeram7_256x32.v
rtl/sim/fakeram7_2048x39.v
dv/tb/pcpm_axis_if.sv
dv/tb/pcpm_apb_if.sv
dv/tb/pcpm_tb_pkg.sv
dv/checkers/pcpm_axis_chk.sv
dv/checkers/pcpm_apb_chk.sv
dv/checkers/pcpm_top_chk.sv
dv/gate/pcpm_gate_reset_chk.sv
dv/gate/pcpm_gate_binds.sv
dv/top/pcpm_tb.sv
