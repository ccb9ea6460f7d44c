[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I include nco_freq_formal.sv pcpm_nco.v pcpm_nco_sincos.v
prep -flatten -top nco_freq_formal

[files]
nco_freq_formal.sv
../../../rtl/pcpm_nco.v
../../../rtl/pcpm_nco_sincos.v
include/pcpm_defs.vh ../../../rtl/include/pcpm_defs.vh
