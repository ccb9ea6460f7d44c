# ============================================================================
# fs_pack.sby : byte packer frame marks proof
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . pcpm_fs_pack.v fs_pack_formal.sv --top fs_pack_formal
prep -top fs_pack_formal
async2sync

[files]
../../../rtl/include/pcpm_defs.vh
../../../rtl/pcpm_fs_pack.v
fs_pack_formal.sv
