+incdir+rtl/include
rtl/pcpm_rst_sync.v
rtl/pcpm_ram_sp.v
rtl/sim/fakeram7_256x32.v
rtl/sim/fakeram7_2048x39.v
rtl/pcpm_top.v
