// Unit checkers bound inside tad_top

bind tad_spm tad_spm_checker u_checker (
    .tad_cmd_flush(tad_top.tad_cmd_flush),
    .*
);

bind tad_dma tad_dma_checker #(
    .ADDR_BITS            (TAD_SPM_BEAT_AW)
) u_dma_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .m_axi_arid           (m_axi_arid),
    .m_axi_araddr         (m_axi_araddr),
    .m_axi_arlen          (m_axi_arlen),
    .m_axi_arsize         (m_axi_arsize),
    .m_axi_arburst        (m_axi_arburst),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_rid            (m_axi_rid),
    .m_axi_rresp          (m_axi_rresp),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready),
    .m_axi_rlast          (m_axi_rlast),
    .m_axi_awid           (m_axi_awid),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_awsize         (m_axi_awsize),
    .m_axi_awburst        (m_axi_awburst),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_bresp          (m_axi_bresp),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .tad_dma_spm_req      (tad_dma_spm_req),
    .tad_dma_spm_we       (tad_dma_spm_we),
    .tad_dma_spm_addr     (tad_dma_spm_addr),
    .tad_dma_spm_wdata    (tad_dma_spm_wdata),
    .tad_dma_spm_wres     (tad_dma_spm_wres),
    .tad_spm_dma_gnt      (tad_spm_dma_gnt),
    .tad_dma_rd_done      (tad_dma_rd_done),
    .tad_dma_rd_resp      (tad_dma_rd_resp),
    .tad_dma_wr_done      (tad_dma_wr_done),
    .tad_dma_wr_resp      (tad_dma_wr_resp),
    .tad_cmd_dma_abort    (tad_cmd_dma_abort),
    .tad_safe_fatal       (tad_safe_fatal),
    .tad_safe_w_own       (tad_safe_w_own),
    .tad_dma_ctrl_r_keep  (tad_dma_ctrl_r_keep),
    .tad_res_st_dma_go    (tad_res_st_dma_go),
    .tad_dma_data_r_empty (tad_dma_data_r_empty),
    .tad_dma_data_w_empty (u_data.tad_dma_data_w_empty),
    .tad_dma_data_wq_empty(u_data.tad_dma_data_wq_empty)
);

bind tad_dma_wfifo tad_fifo_checker u_wfifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (count >= DEPTH),
    .empty(empty)
);

bind tad_fifo tad_fifo_checker u_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty)
);

bind tad_res_selftest tad_res_selftest_checker u_selftest_checker (.*);

bind tad_safe tad_safe_checker u_safe_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tad_safe_fatal          (tad_safe_fatal),
    .tad_safe_burst_w_held   (u_burst.tad_safe_burst_w_held),
    .tad_safe_burst_len_empty(u_burst.tad_safe_burst_len_empty),
    .tad_safe_burst_wbeats   (u_burst.tad_safe_burst_wbeats),
    .tad_safe_burst_b_owed   (u_burst.tad_safe_burst_b_owed),
    .tad_safe_burst_r_owed   (u_burst.tad_safe_burst_r_owed),
    .m_axi_awvalid           (m_axi_awvalid),
    .m_axi_awready           (m_axi_awready),
    .m_axi_arvalid           (m_axi_arvalid),
    .m_axi_arready           (m_axi_arready),
    .m_axi_wvalid            (m_axi_wvalid),
    .m_axi_wready            (m_axi_wready),
    .m_axi_wlast             (m_axi_wlast),
    .m_axi_awlen             (m_axi_awlen),
    .m_axi_wstrb             (m_axi_wstrb),
    .m_axi_bvalid            (m_axi_bvalid),
    .m_axi_bready            (m_axi_bready),
    .m_axi_rvalid            (m_axi_rvalid),
    .m_axi_rready            (m_axi_rready),
    .m_axi_rlast             (m_axi_rlast),
    .tad_safe_drained        (tad_safe_drained),
    .tad_spm_scrub_ue        (tad_spm_scrub_ue),
    .tad_spm_ce              (tad_spm_ce),
    .tad_spm_ue              (tad_spm_ue),
    .tad_acc_ce              (tad_acc_ce),
    .tad_acc_ue              (tad_acc_ue),
    .tad_res_alm_residue     (tad_res_alm_residue),
    .tad_res_alm_transport   (tad_res_alm_transport),
    .tad_safe_lock_mismatch  ({
        tad_safe_lock_cmd_mismatch, tad_safe_lock_dma_mismatch, tad_safe_lock_agen_mismatch,
        tad_safe_lock_wb_mismatch, tad_safe_lock_issue_mismatch, tad_safe_lock_bload_mismatch,
        tad_safe_lock_pix_mismatch
    }),
    .tad_safe_burst_mismatch (tad_safe_burst_mismatch),
    .tad_cmd_flag_err        (tad_cmd_flag_err),
    .tad_cmd_hold_err        (tad_cmd_hold_err),
    .tad_safe_wdog_expire    (u_alarm.tad_safe_wdog_expire),
    .tad_safe_abort_req      (tad_safe_abort_req),
    .tad_safe_log_valid      (tad_safe_log_valid),
    .tad_safe_ev             ({
        tad_safe_ev_ecc_ce, tad_safe_ev_ecc_ue, tad_safe_ev_residue, tad_safe_ev_transport,
        tad_safe_ev_lockstep
    }),
    .tad_safe_alarm_scrub_ue (tad_safe_alarm[TAD_ALM_SCRUB_UE]),
    .alarm_ue                (alarm_ue)
);

bind tad_top tad_job_checker u_job_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .tad_spm_ue                  (tad_spm_ue),
    .tad_acc_ue                  (tad_acc_ue),
    .tad_res_alm_residue         (tad_res_alm_residue),
    .tad_res_alm_transport       (tad_res_alm_transport),
    .tad_safe_lock_cmd_mismatch  (tad_safe_lock_cmd_mismatch),
    .tad_safe_lock_dma_mismatch  (tad_safe_lock_dma_mismatch),
    .tad_safe_lock_agen_mismatch (tad_safe_lock_agen_mismatch),
    .tad_safe_lock_wb_mismatch   (tad_safe_lock_wb_mismatch),
    .tad_safe_lock_issue_mismatch(tad_safe_lock_issue_mismatch),
    .tad_safe_lock_bload_mismatch(tad_safe_lock_bload_mismatch),
    .tad_safe_lock_pix_mismatch  (tad_safe_lock_pix_mismatch),
    .tad_safe_burst_mismatch     (u_safe.tad_safe_burst_mismatch),
    .tad_cmd_hold_err            (tad_cmd_hold_err),
    .tad_res_st_lock_step        (tad_res_st_lock_step),
    .tad_cmd_job_state           (tad_cmd_job_state),
    .tad_cmd_job_done            (tad_cmd_job_done),
    .tad_cmd_job_error           (tad_cmd_job_error)
);

// Functional coverage. The descriptor and job start come from inside tad_cmd,
// the only place that holds the opcode of the running job.
bind tad_top tad_cov_checker u_cov_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .tad_cmd_job_start           (u_cmd.tad_cmd_job_start),
    .tad_cmd_desc_head           (u_cmd.tad_cmd_desc[127:0]),
    .tad_cmd_job_done            (tad_cmd_job_done),
    .tad_cmd_job_error           (tad_cmd_job_error),
    .tad_cmd_job_cause           (tad_cmd_job_cause),
    .tad_cmd_job_state           (tad_cmd_job_state),
    .tad_safe_log_valid          (tad_safe_log_valid),
    .tad_safe_log_cause          (tad_safe_log_cause),
    .tad_csr_abort               (tad_csr_abort),
    .tad_safe_abort_req          (tad_safe_abort_req),
    .tad_safe_alarm              (tad_safe_alarm),
    .tad_spm_ce                  (tad_spm_ce),
    .tad_spm_ue                  (tad_spm_ue),
    .tad_acc_ce                  (tad_acc_ce),
    .tad_acc_ue                  (tad_acc_ue),
    .tad_res_alm_residue         (tad_res_alm_residue),
    .tad_res_alm_transport       (tad_res_alm_transport),
    .tad_safe_lock_cmd_mismatch  (tad_safe_lock_cmd_mismatch),
    .tad_safe_lock_dma_mismatch  (tad_safe_lock_dma_mismatch),
    .tad_safe_lock_agen_mismatch (tad_safe_lock_agen_mismatch),
    .tad_safe_lock_wb_mismatch   (tad_safe_lock_wb_mismatch),
    .tad_safe_lock_issue_mismatch(tad_safe_lock_issue_mismatch),
    .tad_safe_lock_bload_mismatch(tad_safe_lock_bload_mismatch),
    .tad_safe_lock_pix_mismatch  (tad_safe_lock_pix_mismatch),
    .tad_safe_burst_mismatch     (u_safe.tad_safe_burst_mismatch),
    .tad_res_st_busy             (tad_res_st_busy),
    .tad_res_st_fail             (tad_res_st_fail),
    .tad_res_st_lock_step        (tad_res_st_lock_step),
    .tad_dma_spm_req             (tad_dma_spm_req),
    .tad_spm_dma_gnt             (tad_spm_dma_gnt),
    .tad_opf_spma_req            (tad_opf_spma_req),
    .tad_spm_a_gnt               (tad_spm_a_gnt),
    .tad_opf_spmb_req            (tad_opf_spmb_req),
    .tad_spm_b_gnt               (tad_spm_b_gnt),
    .tad_ppu_wb_req              (tad_ppu_wb_req),
    .tad_spm_wb_gnt              (tad_spm_wb_gnt),
    .m_axi_rid                   (m_axi_rid),
    .m_axi_rresp                 (m_axi_rresp),
    .m_axi_rvalid                (m_axi_rvalid),
    .m_axi_rready                (m_axi_rready),
    .m_axi_bresp                 (m_axi_bresp),
    .m_axi_bvalid                (m_axi_bvalid),
    .m_axi_bready                (m_axi_bready)
);

// Counts of the samples above, for the tests aimed at single bins
bind tad_top tb_cover_watch u_cover_watch (
    .clk              (clk),
    .rst_n            (rst_n),
    .tad_csr_abort    (tad_csr_abort),
    .tad_cmd_job_state(tad_cmd_job_state),
    .tad_dma_spm_req  (tad_dma_spm_req),
    .tad_spm_dma_gnt  (tad_spm_dma_gnt),
    .tad_opf_spma_req (tad_opf_spma_req),
    .tad_spm_a_gnt    (tad_spm_a_gnt),
    .tad_opf_spmb_req (tad_opf_spmb_req),
    .tad_spm_b_gnt    (tad_spm_b_gnt),
    .tad_ppu_wb_req   (tad_ppu_wb_req),
    .tad_spm_wb_gnt   (tad_spm_wb_gnt),
    .tad_spm_cwb_room (u_spm.tad_spm_cwb_room)
);

// B read requests without a grant in their cycle
bind tad_spm tb_b_grant_watch u_b_grant_watch (
    .clk             (clk),
    .rst_n           (rst_n),
    .tad_opf_spmb_req(tad_opf_spmb_req),
    .tad_spm_b_gnt   (tad_spm_b_gnt)
);

bind tad_mac tad_mac_checker u_mac_checker (.*);

// Multiplier facts that the stage proofs take of their free stand-ins
bind tad_mac tad_mac_mul_checker u_mul_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .tad_mac_valid_s1   (tad_mac_valid_s1),
    .tad_mac_int_s1     (tad_mac_int_s1),
    .tad_mac_fp_valid_s2(tad_mac_valid_s2),
    .tad_mac_fp_s2      (u_fp.tad_mac_fp_s2),
    .tad_mac_imul_a     ({
        tad_mac_a_hi[3], tad_mac_a_hi[3], tad_mac_a_lo[3], tad_mac_a_lo[3],
        tad_mac_a_hi[2], tad_mac_a_hi[2], tad_mac_a_lo[2], tad_mac_a_lo[2],
        tad_mac_a_hi[1], tad_mac_a_hi[1], tad_mac_a_lo[1], tad_mac_a_lo[1],
        tad_mac_a_hi[0], tad_mac_a_hi[0], tad_mac_a_lo[0], tad_mac_a_lo[0]
    }),
    .tad_mac_imul_b     ({
        tad_mac_b_hi[3], tad_mac_b_lo[3], tad_mac_b_hi[3], tad_mac_b_lo[3],
        tad_mac_b_hi[2], tad_mac_b_lo[2], tad_mac_b_hi[2], tad_mac_b_lo[2],
        tad_mac_b_hi[1], tad_mac_b_lo[1], tad_mac_b_hi[1], tad_mac_b_lo[1],
        tad_mac_b_hi[0], tad_mac_b_lo[0], tad_mac_b_hi[0], tad_mac_b_lo[0]
    }),
    .tad_mac_imul_p     ({
        tad_mac_hh[3], tad_mac_hl[3], tad_mac_lh[3], tad_mac_ll[3], tad_mac_hh[2],
        tad_mac_hl[2], tad_mac_lh[2], tad_mac_ll[2], tad_mac_hh[1], tad_mac_hl[1],
        tad_mac_lh[1], tad_mac_ll[1], tad_mac_hh[0], tad_mac_hl[0], tad_mac_lh[0],
        tad_mac_ll[0]
    }),
    .tad_mac_fp_mul_a   ({
        u_fp.tad_mac_fp_a_sig_s2[3], u_fp.tad_mac_fp_a_sig_s2[2],
        u_fp.tad_mac_fp_a_sig_s2[1], u_fp.tad_mac_fp_a_sig_s2[0]
    }),
    .tad_mac_fp_mul_b   ({
        u_fp.tad_mac_fp_b_sig_s2[3], u_fp.tad_mac_fp_b_sig_s2[2],
        u_fp.tad_mac_fp_b_sig_s2[1], u_fp.tad_mac_fp_b_sig_s2[0]
    }),
    .tad_mac_fp_mul_p   (u_fp.tad_mac_fp_sig_prod)
);
