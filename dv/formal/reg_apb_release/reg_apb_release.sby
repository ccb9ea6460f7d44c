# ============================================================================
# reg_apb_release.sby : reset synchronizer and APB4 transfer across the release
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . pcpm_rst_sync.v pcpm_reg.v pcpm_reg_cfg.v pcpm_reg_cnt.v pcpm_reg_mon.v reg_apb_release_formal.sv --top pcpm_reg
prep -top pcpm_reg
flatten
# the reset pin is free, and the first synchronizer stage may resolve
# either way at the edge after a release (constrained in the harness)
cutpoint w:u_reg_apb_release_formal.f_pin w:u_reg_apb_release_formal.u_rst.sync_meta
async2sync
opt_clean

[files]
../../../rtl/include/pcpm_defs.vh
../../../rtl/include/pcpm_regs.vh
../../../rtl/pcpm_rst_sync.v
../../../rtl/pcpm_reg.v
../../../rtl/pcpm_reg_cfg.v
../../../rtl/pcpm_reg_cnt.v
../../../rtl/pcpm_reg_mon.v
reg_apb_release_formal.sv
