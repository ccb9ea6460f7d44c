[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -I include sync_tloop_formal.sv pcpm_sync_ted.v pcpm_sync_tloop.v
prep -flatten -top sync_tloop_formal

[files]
sync_tloop_formal.sv
../../../rtl/pcpm_sync_ted.v
../../../rtl/pcpm_sync_tloop.v
include/pcpm_defs.vh ../../../rtl/include/pcpm_defs.vh
