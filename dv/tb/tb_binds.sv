// Unit checkers bound inside tad_top

bind tad_spm tad_spm_checker u_checker (.*);

bind tad_dma tad_dma_checker #(
    .ADDR_BITS(TAD_SPM_BEAT_AW)
) u_dma_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .tad_dma_spm_req  (tad_dma_spm_req),
    .tad_dma_spm_we   (tad_dma_spm_we),
    .tad_dma_spm_addr (tad_dma_spm_addr),
    .tad_dma_spm_wdata(tad_dma_spm_wdata),
    .tad_dma_spm_wres (tad_dma_spm_wres),
    .tad_spm_dma_gnt  (tad_spm_dma_gnt),
    .tad_dma_rd_done  (tad_dma_rd_done),
    .tad_dma_wr_done  (tad_dma_wr_done),
    .tad_cmd_dma_abort(tad_cmd_dma_abort)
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
