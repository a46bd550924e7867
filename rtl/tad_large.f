+incdir+rtl/include
+incdir+rtl/include/large
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeregfile_128x64.v
rtl/tad_acc.v
rtl/tad_array.v
rtl/tad_cmd.v
rtl/tad_cmd_check.v
rtl/tad_cmd_fetch.v
rtl/tad_cmd_load.v
rtl/tad_cmd_sem.v
rtl/tad_cmd_seq.v
rtl/tad_cmd_store.v
rtl/tad_cmd_walk.v
rtl/tad_csr.v
rtl/tad_csr_cnt.v
rtl/tad_dma.v
rtl/tad_dma_agen.v
rtl/tad_dma_ctrl.v
rtl/tad_dma_data.v
rtl/tad_dma_res_beat.v
rtl/tad_dma_res_chk.v
rtl/tad_dma_wfifo.v
rtl/tad_fifo.v
rtl/tad_mac.v
rtl/tad_mac_fp.v
rtl/tad_mac_fp_align.v
rtl/tad_mac_fp_mul.v
rtl/tad_mac_fp_round.v
rtl/tad_mac_fp_unpack.v
rtl/tad_mac_imul.v
rtl/tad_opf.v
rtl/tad_opf_agen.v
rtl/tad_opf_aret.v
rtl/tad_opf_bbuf.v
rtl/tad_opf_bload.v
rtl/tad_opf_issue.v
rtl/tad_opf_lane.v
rtl/tad_opf_nibbles.v
rtl/tad_opf_rowmask.v
rtl/tad_opf_skew.v
rtl/tad_ppu.v
rtl/tad_ppu_elem.v
rtl/tad_ppu_fp.v
rtl/tad_ppu_lane.v
rtl/tad_ppu_pix.v
rtl/tad_ppu_param.v
rtl/tad_ppu_wb.v
rtl/tad_ppu_weight.v
rtl/tad_ram_1r1w.v
rtl/tad_ram_sp.v
rtl/tad_res.v
rtl/tad_res_alarm.v
rtl/tad_res_bhalf.v
rtl/tad_res_chk.v
rtl/tad_res_elem.v
rtl/tad_res_elem_alarm.v
rtl/tad_res_elem_cfg.v
rtl/tad_res_fp.v
rtl/tad_res_gen.v
rtl/tad_res_param.v
rtl/tad_res_requant.v
rtl/tad_res_selftest.v
rtl/tad_res_stage.v
rtl/tad_res_weight.v
rtl/tad_safe.v
rtl/tad_safe_acc.v
rtl/tad_safe_alarm.v
rtl/tad_safe_array_valid.v
rtl/tad_safe_burst.v
rtl/tad_safe_cmdq.v
rtl/tad_safe_delay.v
rtl/tad_safe_fold.v
rtl/tad_safe_lane_chk.v
rtl/tad_safe_lane_gen.v
rtl/tad_safe_lock_agen.v
rtl/tad_safe_lock_wb.v
rtl/tad_safe_lock_cmd.v
rtl/tad_safe_cmd_flags.v
rtl/tad_safe_chk_hold.v
rtl/tad_safe_lock_dma.v
rtl/tad_safe_lock_issue.v
rtl/tad_safe_lock_pix.v
rtl/tad_safe_lock_bload.v
rtl/tad_safe_skew.v
rtl/tad_safe_row_parity.v
rtl/tad_secded39_dec.v
rtl/tad_secded39_enc.v
rtl/tad_secded72_dec.v
rtl/tad_secded72_enc.v
rtl/tad_spm.v
rtl/tad_spm_arb.v
rtl/tad_spm_cwb.v
rtl/tad_spm_pair.v
rtl/tad_spm_res_chk.v
rtl/tad_spm_rport.v
rtl/tad_spm_scrub.v
rtl/tad_sync_rst.v
rtl/tad_top.v
