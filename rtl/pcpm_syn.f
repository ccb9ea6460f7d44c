+incdir+rtl/include
rtl/pcpm_rst_sync.v
rtl/pcpm_ram_sp.v
rtl/pcpm_top.v
