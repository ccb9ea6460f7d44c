+incdir+rtl/include
rtl/pcpm_rst_sync.v
rtl/pcpm_ram_sp.v
rtl/pcpm_cap.v
rtl/pcpm_fs.v
rtl/pcpm_fs_fifo.v
rtl/pcpm_fs_out.v
rtl/pcpm_fs_pack.v
rtl/pcpm_fs_sync.v
rtl/pcpm_in.v
rtl/pcpm_in_dc.v
rtl/pcpm_mf.v
rtl/pcpm_mf_cmul.v
rtl/pcpm_mf_el.v
rtl/pcpm_mf_rom.v
rtl/pcpm_nco.v
rtl/pcpm_nco_sincos.v
rtl/pcpm_qm.v
rtl/pcpm_qm_ebn0.v
rtl/pcpm_qm_pn.v
rtl/pcpm_reg.v
rtl/pcpm_reg_cfg.v
rtl/pcpm_reg_cnt.v
rtl/pcpm_reg_mon.v
rtl/pcpm_rsmp.v
rtl/pcpm_rsmp_cic.v
rtl/pcpm_rsmp_farrow.v
rtl/pcpm_rsmp_hb.v
rtl/pcpm_srch_acs.v
rtl/pcpm_srch.v
rtl/pcpm_ssp.v
rtl/pcpm_ssp_dec.v
rtl/pcpm_ssp_rot.v
rtl/pcpm_sync.v
rtl/pcpm_sync_freq.v
rtl/pcpm_sync_alias.v
rtl/pcpm_sync_amp.v
rtl/pcpm_sync_stat.v
rtl/pcpm_sync_ctrl.v
rtl/pcpm_sync_lock.v
rtl/pcpm_sync_ted.v
rtl/pcpm_sync_tloop.v
rtl/pcpm_vit.v
rtl/pcpm_vit_acs.v
rtl/pcpm_vit_res.v
rtl/pcpm_vit_tb.v
rtl/pcpm_vit_tent.v
rtl/sim/fakeram7_256x32.v
rtl/sim/fakeram7_2048x39.v
rtl/pcpm_top.v
