[options]
mode bmc
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -I include vit_acs_lost_formal.sv pcpm_vit_acs.v
prep -flatten -top vit_acs_lost_formal

[files]
vit_acs_lost_formal.sv
../../../rtl/pcpm_vit_acs.v
include/pcpm_defs.vh ../../../rtl/include/pcpm_defs.vh
include/pcpm_vit_defs.vh ../../../rtl/include/pcpm_vit_defs.vh
