+incdir+rtl
+incdir+rtl/gen
rtl/hhb_fifo.v
rtl/hhb_ram_1p.v
rtl/hhb_ram_2p.v
rtl/hhb_ram_dp.v
rtl/hhb_sram_1p.v
rtl/hhb_sram_2p.v
rtl/hhb_acq.v
rtl/hhb_acq_cordic.v
rtl/hhb_acq_corr.v
rtl/hhb_acq_corr_taps.v
rtl/hhb_acq_div.v
rtl/hhb_acq_est.v
rtl/hhb_acq_mag.v
rtl/hhb_acq_peak.v
rtl/hhb_acq_sym_fifo.v
rtl/hhb_ctl.v
rtl/hhb_ctl_gain.v
rtl/hhb_ctl_gain_agc.v
rtl/hhb_ctl_gain_pi.v
rtl/hhb_ctl_issue.v
rtl/hhb_ctl_muldiv.v
rtl/hhb_ctl_queue.v
rtl/hhb_ctl_regs.v
rtl/hhb_dil.v
rtl/hhb_dil_addr.v
rtl/hhb_dil_buf.v
rtl/hhb_dil_drain.v
rtl/hhb_ldpc.v
rtl/hhb_ldpc_cnu.v
rtl/hhb_ldpc_core.v
rtl/hhb_ldpc_group.v
rtl/hhb_ldpc_jobq.v
rtl/hhb_ldpc_rom.v
rtl/hhb_ldpc_rot.v
rtl/hhb_ldpc_seq.v
rtl/hhb_ldpc_win.v
rtl/hhb_out.v
rtl/hhb_out_pack_hub.v
rtl/hhb_out_pack_soft.v
rtl/hhb_rst_port.v
rtl/hhb_rsmp.v
rtl/hhb_rsmp_cic.v
rtl/hhb_rsmp_booth.v
rtl/hhb_rsmp_fir.v
rtl/hhb_rsmp_hb.v
rtl/hhb_rsmp_post.v
rtl/hhb_rsmp_queue.v
rtl/hhb_rsmp_sat.v
rtl/hhb_tim.v
rtl/hhb_tim_agc.v
rtl/hhb_tim_buf.v
rtl/hhb_tim_farrow.v
rtl/hhb_tim_filter.v
rtl/hhb_tim_mf.v
rtl/hhb_tim_seq.v
rtl/hhb_tim_ted.v
rtl/hhb_trk.v
rtl/hhb_trk_ctrl.v
rtl/hhb_trk_demap.v
rtl/hhb_trk_front.v
rtl/hhb_trk_pll.v
rtl/hhb_trk_setup.v
rtl/hhb_top.v
