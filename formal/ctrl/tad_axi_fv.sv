// AXI master of the DMA: stable requests and the outstanding limits
module tad_axi_fv (
    input logic clk,
    input logic rst_n
);

  `include "tad_defs.vh"

  localparam BEATS_BITS = 6;

  logic m_axi_awready;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic tad_cmd_rd_valid;
  logic [39:0] tad_cmd_rd_dram;
  logic [19:0] tad_cmd_rd_spm;
  logic [19:0] tad_cmd_rd_len;
  logic [15:0] tad_cmd_rd_lines;
  logic [15:0] tad_cmd_rd_planes;
  logic [31:0] tad_cmd_rd_dram_lstride;
  logic [31:0] tad_cmd_rd_dram_pstride;
  logic [19:0] tad_cmd_rd_spm_lstride;
  logic [19:0] tad_cmd_rd_spm_pstride;
  logic tad_cmd_wr_valid;
  logic [39:0] tad_cmd_wr_dram;
  logic [19:0] tad_cmd_wr_spm;
  logic [19:0] tad_cmd_wr_len;
  logic [15:0] tad_cmd_wr_lines;
  logic [15:0] tad_cmd_wr_planes;
  logic [31:0] tad_cmd_wr_dram_lstride;
  logic [31:0] tad_cmd_wr_dram_pstride;
  logic [19:0] tad_cmd_wr_spm_lstride;
  logic [19:0] tad_cmd_wr_spm_pstride;
  logic tad_cmd_df_valid;
  logic [39:0] tad_cmd_df_addr;
  logic tad_cmd_dma_abort;
  logic tad_safe_fatal;
  logic tad_safe_w_own;
  logic tad_spm_dma_gnt;
  logic tad_spm_dma_rvalid;
  logic [127:0] tad_spm_dma_rdata;
  logic [7:0] tad_spm_dma_rres;
  logic tad_spm_dma_rerr;
  logic tad_res_st_dma_go;
  logic tad_res_st_dma_step;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic tad_dma_rd_ready;
  logic tad_dma_rd_done;
  logic [1:0] tad_dma_rd_resp;
  logic [39:0] tad_dma_rd_err_addr;
  logic tad_dma_wr_ready;
  logic tad_dma_wr_done;
  logic [1:0] tad_dma_wr_resp;
  logic [39:0] tad_dma_wr_err_addr;
  logic tad_dma_df_ready;
  logic tad_dma_df_beat_valid;
  logic [127:0] tad_dma_df_beat;
  logic tad_dma_df_beat_last;
  logic [1:0] tad_dma_df_resp;
  logic tad_dma_idle;
  logic tad_dma_spm_req;
  logic tad_dma_spm_we;
  logic [TAD_SPM_BEAT_AW-1:0] tad_dma_spm_addr;
  logic [127:0] tad_dma_spm_wdata;
  logic [7:0] tad_dma_spm_wres;
  logic tad_dma_ev_rd_beat;
  logic tad_dma_ev_wr_beat;
  logic tad_dma_alm_transport;
  logic tad_dma_st_w_all;
  logic tad_dma_ctrl_r_keep;
  logic [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_r_spm;
  logic tad_dma_ctrl_r_done;
  logic tad_dma_ctrl_wseq_valid;
  logic [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_wseq_spm;
  logic [BEATS_BITS-1:0] tad_dma_ctrl_wseq_beats;
  logic tad_dma_ctrl_wq_push;
  logic [BEATS_BITS-1:0] tad_dma_ctrl_wq_beats;
  logic tad_dma_ctrl_stop;
  logic tad_dma_data_wseq_ready;
  logic tad_dma_data_rd_done;
  logic tad_dma_data_wr_granted;
  logic tad_dma_data_r_empty;
  logic tad_dma_data_w_idle;

  logic past_valid = 1'b0;
  logic [5:0] rd_data_owed;
  logic [5:0] rd_desc_owed;
  logic [4:0] wr_owed;
  logic aw_fire;
  logic b_fire;
  logic ar_fire;
  logic r_end;

  tad_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .tad_cmd_rd_valid(tad_cmd_rd_valid),
      .tad_dma_rd_ready(tad_dma_rd_ready),
      .tad_cmd_rd_dram(tad_cmd_rd_dram),
      .tad_cmd_rd_spm(tad_cmd_rd_spm),
      .tad_cmd_rd_len(tad_cmd_rd_len),
      .tad_cmd_rd_lines(tad_cmd_rd_lines),
      .tad_cmd_rd_planes(tad_cmd_rd_planes),
      .tad_cmd_rd_dram_lstride(tad_cmd_rd_dram_lstride),
      .tad_cmd_rd_dram_pstride(tad_cmd_rd_dram_pstride),
      .tad_cmd_rd_spm_lstride(tad_cmd_rd_spm_lstride),
      .tad_cmd_rd_spm_pstride(tad_cmd_rd_spm_pstride),
      .tad_dma_rd_done(tad_dma_rd_done),
      .tad_dma_rd_resp(tad_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_dma_rd_err_addr),
      .tad_cmd_wr_valid(tad_cmd_wr_valid),
      .tad_dma_wr_ready(tad_dma_wr_ready),
      .tad_cmd_wr_dram(tad_cmd_wr_dram),
      .tad_cmd_wr_spm(tad_cmd_wr_spm),
      .tad_cmd_wr_len(tad_cmd_wr_len),
      .tad_cmd_wr_lines(tad_cmd_wr_lines),
      .tad_cmd_wr_planes(tad_cmd_wr_planes),
      .tad_cmd_wr_dram_lstride(tad_cmd_wr_dram_lstride),
      .tad_cmd_wr_dram_pstride(tad_cmd_wr_dram_pstride),
      .tad_cmd_wr_spm_lstride(tad_cmd_wr_spm_lstride),
      .tad_cmd_wr_spm_pstride(tad_cmd_wr_spm_pstride),
      .tad_dma_wr_done(tad_dma_wr_done),
      .tad_dma_wr_resp(tad_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_dma_wr_err_addr),
      .tad_cmd_df_valid(tad_cmd_df_valid),
      .tad_dma_df_ready(tad_dma_df_ready),
      .tad_cmd_df_addr(tad_cmd_df_addr),
      .tad_dma_df_beat_valid(tad_dma_df_beat_valid),
      .tad_dma_df_beat(tad_dma_df_beat),
      .tad_dma_df_beat_last(tad_dma_df_beat_last),
      .tad_dma_df_resp(tad_dma_df_resp),
      .tad_cmd_dma_abort(tad_cmd_dma_abort),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_safe_w_own(tad_safe_w_own),
      .tad_dma_idle(tad_dma_idle),
      .tad_dma_spm_req(tad_dma_spm_req),
      .tad_dma_spm_we(tad_dma_spm_we),
      .tad_dma_spm_addr(tad_dma_spm_addr),
      .tad_dma_spm_wdata(tad_dma_spm_wdata),
      .tad_dma_spm_wres(tad_dma_spm_wres),
      .tad_spm_dma_gnt(tad_spm_dma_gnt),
      .tad_spm_dma_rvalid(tad_spm_dma_rvalid),
      .tad_spm_dma_rdata(tad_spm_dma_rdata),
      .tad_spm_dma_rres(tad_spm_dma_rres),
      .tad_spm_dma_rerr(tad_spm_dma_rerr),
      .tad_dma_ev_rd_beat(tad_dma_ev_rd_beat),
      .tad_dma_ev_wr_beat(tad_dma_ev_wr_beat),
      .tad_dma_alm_transport(tad_dma_alm_transport),
      .tad_res_st_dma_go(tad_res_st_dma_go),
      .tad_res_st_dma_step(tad_res_st_dma_step),
      .tad_dma_st_w_all(tad_dma_st_w_all),
      .tad_dma_ctrl_r_keep(tad_dma_ctrl_r_keep),
      .tad_dma_ctrl_r_spm(tad_dma_ctrl_r_spm),
      .tad_dma_ctrl_r_done(tad_dma_ctrl_r_done),
      .tad_dma_ctrl_wseq_valid(tad_dma_ctrl_wseq_valid),
      .tad_dma_ctrl_wseq_spm(tad_dma_ctrl_wseq_spm),
      .tad_dma_ctrl_wseq_beats(tad_dma_ctrl_wseq_beats),
      .tad_dma_ctrl_wq_push(tad_dma_ctrl_wq_push),
      .tad_dma_ctrl_wq_beats(tad_dma_ctrl_wq_beats),
      .tad_dma_ctrl_stop(tad_dma_ctrl_stop),
      .tad_dma_data_wseq_ready(tad_dma_data_wseq_ready),
      .tad_dma_data_rd_done(tad_dma_data_rd_done),
      .tad_dma_data_wr_granted(tad_dma_data_wr_granted),
      .tad_dma_data_r_empty(tad_dma_data_r_empty),
      .tad_dma_data_w_idle(tad_dma_data_w_idle)
  );

  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // Bursts owed a response, by our own count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_owed <= 6'd0;
      rd_desc_owed <= 6'd0;
      wr_owed <= 5'd0;
    end else begin
      rd_data_owed <= rd_data_owed + {5'd0, ar_fire && (m_axi_arid == TAD_ARID_DATA)}
          - {5'd0, r_end && (m_axi_rid == TAD_ARID_DATA)};
      rd_desc_owed <= rd_desc_owed + {5'd0, ar_fire && (m_axi_arid == TAD_ARID_DESC)}
          - {5'd0, r_end && (m_axi_rid == TAD_ARID_DESC)};
      wr_owed <= wr_owed + {4'd0, aw_fire} - {4'd0, b_fire};
    end
  end

  // Environment
  always @(*) begin
    // one reset in the first cycle
    assume (rst_n == past_valid);

    // the slave answers only bursts it accepted, on their own IDs
    if (m_axi_rvalid) begin
      assume (((m_axi_rid == TAD_ARID_DATA) && (rd_data_owed != 6'd0))
              || ((m_axi_rid == TAD_ARID_DESC) && (rd_desc_owed != 6'd0)));
    end
    if (m_axi_bvalid) begin
      assume ((wr_owed != 5'd0) && (m_axi_bid == 4'd0));
    end

    // the burst tracker takes over W only in the fatal state
    assume (!tad_safe_w_own || tad_safe_fatal);
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
`ifdef FV_STABLE
      // a request stays valid and unchanged until it is taken
      if ($past(rst_n && m_axi_awvalid && !m_axi_awready)) begin
        assert (m_axi_awvalid && (m_axi_awid == $past(m_axi_awid)) && (m_axi_awaddr == $past(m_axi_awaddr))
                && (m_axi_awlen == $past(m_axi_awlen)) && (m_axi_awsize == $past(m_axi_awsize))
                && (m_axi_awburst == $past(m_axi_awburst)));
      end
      // a W beat that the burst tracker keeps off the bus is dropped instead
      if ($past(rst_n && m_axi_wvalid && !m_axi_wready && !tad_safe_w_own)) begin
        assert (m_axi_wvalid && (m_axi_wdata == $past(m_axi_wdata)) && (m_axi_wstrb == $past(m_axi_wstrb))
                && (m_axi_wlast == $past(m_axi_wlast)));
      end
      if ($past(rst_n && tad_safe_w_own)) begin
        assert (!m_axi_wvalid);
      end
      if ($past(rst_n && m_axi_arvalid && !m_axi_arready)) begin
        assert (m_axi_arvalid && (m_axi_arid == $past(m_axi_arid)) && (m_axi_araddr == $past(m_axi_araddr))
                && (m_axi_arlen == $past(m_axi_arlen)) && (m_axi_arsize == $past(m_axi_arsize))
                && (m_axi_arburst == $past(m_axi_arburst)));
      end
`endif
`ifdef FV_OUTSTANDING
      // at most 16 reads and 8 writes in flight
      assert ((rd_data_owed + rd_desc_owed) <= TAD_AXI_RD_OUTST);
      assert (wr_owed <= TAD_AXI_WR_OUTST);

      // Strengthening for the induction: the DMA counts a burst from the
      // cycle its address is loaded onto the bus
      assert (u_dma.u_ctrl.tad_dma_ctrl_rd_outstanding
              == rd_data_owed + rd_desc_owed + {5'd0, m_axi_arvalid});
      assert (u_dma.u_ctrl.tad_dma_ctrl_wr_outstanding == wr_owed + {4'd0, m_axi_awvalid});
      assert (u_dma.u_ctrl.tad_dma_ctrl_rd_outstanding <= TAD_AXI_RD_OUTST);
      if (m_axi_arvalid) begin
        assert ((m_axi_arid == TAD_ARID_DATA) || (m_axi_arid == TAD_ARID_DESC));
      end
      assert (u_dma.u_ctrl.tad_dma_ctrl_wr_outstanding <= TAD_AXI_WR_OUTST);
`endif
    end
  end

endmodule
