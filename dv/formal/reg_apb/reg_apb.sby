# ============================================================================
# reg_apb.sby : APB4 response and W1C race proof
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . pcpm_reg.v pcpm_reg_cfg.v pcpm_reg_cnt.v pcpm_reg_mon.v reg_apb_formal.sv --top pcpm_reg
prep -top pcpm_reg
async2sync
opt_clean

[files]
../../../rtl/include/pcpm_defs.vh
../../../rtl/include/pcpm_regs.vh
../../../rtl/pcpm_reg.v
../../../rtl/pcpm_reg_cfg.v
../../../rtl/pcpm_reg_cnt.v
../../../rtl/pcpm_reg_mon.v
reg_apb_formal.sv
