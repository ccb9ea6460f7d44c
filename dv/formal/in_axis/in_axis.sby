# ============================================================================
# in_axis.sby : sample input handshake proof
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . pcpm_in.v pcpm_in_dc.v in_axis_formal.sv --top in_axis_formal
prep -top in_axis_formal
async2sync
opt_clean

[files]
../../../rtl/include/pcpm_defs.vh
../../../rtl/pcpm_in.v
../../../rtl/pcpm_in_dc.v
in_axis_formal.sv
