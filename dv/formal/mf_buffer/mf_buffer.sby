[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include mf_buffer_formal.sv pcpm_mf.v pcpm_mf_el.v pcpm_mf_cmul.v pcpm_mf_rom.v
prep -flatten -top mf_buffer_formal

[files]
mf_buffer_formal.sv
../../../rtl/pcpm_mf.v
../../../rtl/pcpm_mf_el.v
../../../rtl/pcpm_mf_cmul.v
../../../rtl/pcpm_mf_rom.v
include/pcpm_defs.vh ../../../rtl/include/pcpm_defs.vh
