[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I include vit_tb_formal.sv pcpm_vit_tb.v pcpm_ram_sp.v fakeram7_256x32.v
prep -flatten -top vit_tb_formal

[files]
vit_tb_formal.sv
../../../rtl/pcpm_vit_tb.v
../../../rtl/pcpm_ram_sp.v
../../../rtl/sim/fakeram7_256x32.v
include/pcpm_defs.vh ../../../rtl/include/pcpm_defs.vh
include/pcpm_vit_defs.vh ../../../rtl/include/pcpm_vit_defs.vh
