# ============================================================================
# fs_fifo.sby : held byte, FIFO and output register proof
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . pcpm_fs_fifo.v pcpm_fs_out.v fs_fifo_formal.sv --top fs_fifo_formal
prep -top fs_fifo_formal
async2sync

[files]
../../../rtl/include/pcpm_defs.vh
../../../rtl/pcpm_fs_fifo.v
../../../rtl/pcpm_fs_out.v
fs_fifo_formal.sv
