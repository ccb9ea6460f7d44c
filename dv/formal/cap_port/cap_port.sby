# ============================================================================
# cap_port.sby : capture memory port collision proof
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . pcpm_cap.v pcpm_ram_sp.v cap_port_formal.sv --top pcpm_cap
prep -top pcpm_cap
async2sync
opt_clean

[files]
../../../rtl/include/pcpm_defs.vh
../../../rtl/include/pcpm_regs.vh
../../../rtl/pcpm_cap.v
../../../rtl/pcpm_ram_sp.v
cap_port_formal.sv
