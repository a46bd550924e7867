// DMA wrapper: control and data path
module tad_dma (
    clk,
    rst_n,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    tad_cmd_rd_valid,
    tad_dma_rd_ready,
    tad_cmd_rd_dram,
    tad_cmd_rd_spm,
    tad_cmd_rd_len,
    tad_cmd_rd_lines,
    tad_cmd_rd_planes,
    tad_cmd_rd_dram_lstride,
    tad_cmd_rd_dram_pstride,
    tad_cmd_rd_spm_lstride,
    tad_cmd_rd_spm_pstride,
    tad_dma_rd_done,
    tad_dma_rd_resp,
    tad_dma_rd_err_addr,
    tad_cmd_wr_valid,
    tad_dma_wr_ready,
    tad_cmd_wr_dram,
    tad_cmd_wr_spm,
    tad_cmd_wr_len,
    tad_cmd_wr_lines,
    tad_cmd_wr_planes,
    tad_cmd_wr_dram_lstride,
    tad_cmd_wr_dram_pstride,
    tad_cmd_wr_spm_lstride,
    tad_cmd_wr_spm_pstride,
    tad_dma_wr_done,
    tad_dma_wr_resp,
    tad_dma_wr_err_addr,
    tad_cmd_df_valid,
    tad_dma_df_ready,
    tad_cmd_df_addr,
    tad_dma_df_beat_valid,
    tad_dma_df_beat,
    tad_dma_df_beat_last,
    tad_dma_df_resp,
    tad_cmd_dma_abort,
    tad_safe_fatal,
    tad_safe_w_own,
    tad_dma_idle,
    tad_dma_spm_req,
    tad_dma_spm_we,
    tad_dma_spm_addr,
    tad_dma_spm_wdata,
    tad_dma_spm_wres,
    tad_spm_dma_gnt,
    tad_spm_dma_rvalid,
    tad_spm_dma_rdata,
    tad_spm_dma_rres,
    tad_spm_dma_rerr,
    tad_dma_ev_rd_beat,
    tad_dma_ev_wr_beat,
    tad_dma_alm_transport,
    tad_res_st_dma_go,
    tad_res_st_dma_step,
    tad_dma_st_w_all,
    tad_dma_ctrl_r_keep,
    tad_dma_ctrl_r_spm,
    tad_dma_ctrl_r_done,
    tad_dma_ctrl_wseq_valid,
    tad_dma_ctrl_wseq_spm,
    tad_dma_ctrl_wseq_beats,
    tad_dma_ctrl_wq_push,
    tad_dma_ctrl_wq_beats,
    tad_dma_ctrl_stop,
    tad_dma_data_wseq_ready,
    tad_dma_data_rd_done,
    tad_dma_data_wr_granted,
    tad_dma_data_r_empty,
    tad_dma_data_w_idle
);

  `include "tad_defs.vh"

  localparam BEATS_BITS = 6;

  input wire clk;
  input wire rst_n;
  // AXI4 master
  output wire [3:0] m_axi_awid;
  output wire [39:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [127:0] m_axi_wdata;
  output wire [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [3:0] m_axi_arid;
  output wire [39:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [3:0] m_axi_rid;
  input wire [127:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  // read transfers, DRAM to scratchpad
  input wire tad_cmd_rd_valid;
  output wire tad_dma_rd_ready;
  input wire [39:0] tad_cmd_rd_dram;
  input wire [19:0] tad_cmd_rd_spm;
  input wire [19:0] tad_cmd_rd_len;
  input wire [15:0] tad_cmd_rd_lines;
  input wire [15:0] tad_cmd_rd_planes;
  input wire [31:0] tad_cmd_rd_dram_lstride;
  input wire [31:0] tad_cmd_rd_dram_pstride;
  input wire [19:0] tad_cmd_rd_spm_lstride;
  input wire [19:0] tad_cmd_rd_spm_pstride;
  output wire tad_dma_rd_done;
  output wire [1:0] tad_dma_rd_resp;
  output wire [39:0] tad_dma_rd_err_addr;
  // write transfers, scratchpad to DRAM
  input wire tad_cmd_wr_valid;
  output wire tad_dma_wr_ready;
  input wire [39:0] tad_cmd_wr_dram;
  input wire [19:0] tad_cmd_wr_spm;
  input wire [19:0] tad_cmd_wr_len;
  input wire [15:0] tad_cmd_wr_lines;
  input wire [15:0] tad_cmd_wr_planes;
  input wire [31:0] tad_cmd_wr_dram_lstride;
  input wire [31:0] tad_cmd_wr_dram_pstride;
  input wire [19:0] tad_cmd_wr_spm_lstride;
  input wire [19:0] tad_cmd_wr_spm_pstride;
  output wire tad_dma_wr_done;
  output wire [1:0] tad_dma_wr_resp;
  output wire [39:0] tad_dma_wr_err_addr;
  // descriptor fetch, 128 bytes on its own ARID
  input wire tad_cmd_df_valid;
  output wire tad_dma_df_ready;
  input wire [39:0] tad_cmd_df_addr;
  output wire tad_dma_df_beat_valid;
  output wire [127:0] tad_dma_df_beat;
  output wire tad_dma_df_beat_last;
  output wire [1:0] tad_dma_df_resp;
  // abort and drain
  input wire tad_cmd_dma_abort;
  input wire tad_safe_fatal;
  input wire tad_safe_w_own;
  output wire tad_dma_idle;
  // scratchpad port
  output wire tad_dma_spm_req;
  output wire tad_dma_spm_we;
  output wire [TAD_SPM_BEAT_AW-1:0] tad_dma_spm_addr;
  output wire [127:0] tad_dma_spm_wdata;
  output wire [7:0] tad_dma_spm_wres;
  input wire tad_spm_dma_gnt;
  input wire tad_spm_dma_rvalid;
  input wire [127:0] tad_spm_dma_rdata;
  input wire [7:0] tad_spm_dma_rres;
  input wire tad_spm_dma_rerr;
  // events and alarms
  output wire tad_dma_ev_rd_beat;
  output wire tad_dma_ev_wr_beat;
  output wire tad_dma_alm_transport;
  // self-test
  input wire tad_res_st_dma_go;
  input wire tad_res_st_dma_step;
  output wire tad_dma_st_w_all;

  // control and data path, for the lockstep copy of the control
  output wire tad_dma_ctrl_r_keep;
  output wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_r_spm;
  output wire tad_dma_ctrl_r_done;
  output wire tad_dma_ctrl_wseq_valid;
  output wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_wseq_spm;
  output wire [BEATS_BITS-1:0] tad_dma_ctrl_wseq_beats;
  output wire tad_dma_ctrl_wq_push;
  output wire [BEATS_BITS-1:0] tad_dma_ctrl_wq_beats;
  output wire tad_dma_ctrl_stop;
  output wire tad_dma_data_wseq_ready;
  output wire tad_dma_data_rd_done;
  output wire tad_dma_data_wr_granted;
  output wire tad_dma_data_r_empty;
  output wire tad_dma_data_w_idle;

  // The abort is held through the fatal state, so that the DMA flushes what
  // the aborted job left and never takes a beat of the drain. The burst
  // tracker in tad_safe completes the bursts on m_axi by itself.
  wire tad_dma_abort;

  assign tad_dma_abort = tad_cmd_dma_abort || tad_safe_fatal;

  tad_dma_ctrl u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .tad_cmd_rd_valid       (tad_cmd_rd_valid),
      .tad_dma_rd_ready       (tad_dma_rd_ready),
      .tad_cmd_rd_dram        (tad_cmd_rd_dram),
      .tad_cmd_rd_spm         (tad_cmd_rd_spm),
      .tad_cmd_rd_len         (tad_cmd_rd_len),
      .tad_cmd_rd_lines       (tad_cmd_rd_lines),
      .tad_cmd_rd_planes      (tad_cmd_rd_planes),
      .tad_cmd_rd_dram_lstride(tad_cmd_rd_dram_lstride),
      .tad_cmd_rd_dram_pstride(tad_cmd_rd_dram_pstride),
      .tad_cmd_rd_spm_lstride (tad_cmd_rd_spm_lstride),
      .tad_cmd_rd_spm_pstride (tad_cmd_rd_spm_pstride),
      .tad_dma_rd_done        (tad_dma_rd_done),
      .tad_dma_rd_resp        (tad_dma_rd_resp),
      .tad_dma_rd_err_addr    (tad_dma_rd_err_addr),
      .tad_cmd_wr_valid       (tad_cmd_wr_valid),
      .tad_dma_wr_ready       (tad_dma_wr_ready),
      .tad_cmd_wr_dram        (tad_cmd_wr_dram),
      .tad_cmd_wr_spm         (tad_cmd_wr_spm),
      .tad_cmd_wr_len         (tad_cmd_wr_len),
      .tad_cmd_wr_lines       (tad_cmd_wr_lines),
      .tad_cmd_wr_planes      (tad_cmd_wr_planes),
      .tad_cmd_wr_dram_lstride(tad_cmd_wr_dram_lstride),
      .tad_cmd_wr_dram_pstride(tad_cmd_wr_dram_pstride),
      .tad_cmd_wr_spm_lstride (tad_cmd_wr_spm_lstride),
      .tad_cmd_wr_spm_pstride (tad_cmd_wr_spm_pstride),
      .tad_dma_wr_done        (tad_dma_wr_done),
      .tad_dma_wr_resp        (tad_dma_wr_resp),
      .tad_dma_wr_err_addr    (tad_dma_wr_err_addr),
      .tad_cmd_df_valid       (tad_cmd_df_valid),
      .tad_dma_df_ready       (tad_dma_df_ready),
      .tad_cmd_df_addr        (tad_cmd_df_addr),
      .tad_cmd_dma_abort      (tad_dma_abort),
      .tad_dma_idle           (tad_dma_idle),
      .tad_dma_ctrl_r_keep    (tad_dma_ctrl_r_keep),
      .tad_dma_ctrl_r_spm     (tad_dma_ctrl_r_spm),
      .tad_dma_ctrl_r_done    (tad_dma_ctrl_r_done),
      .tad_dma_ctrl_wseq_valid(tad_dma_ctrl_wseq_valid),
      .tad_dma_ctrl_wseq_spm  (tad_dma_ctrl_wseq_spm),
      .tad_dma_ctrl_wseq_beats(tad_dma_ctrl_wseq_beats),
      .tad_dma_ctrl_wq_push   (tad_dma_ctrl_wq_push),
      .tad_dma_ctrl_wq_beats  (tad_dma_ctrl_wq_beats),
      .tad_dma_ctrl_stop      (tad_dma_ctrl_stop),
      .tad_dma_data_wseq_ready(tad_dma_data_wseq_ready),
      .tad_dma_data_rd_done   (tad_dma_data_rd_done),
      .tad_dma_data_wr_granted(tad_dma_data_wr_granted),
      .tad_dma_data_r_empty   (tad_dma_data_r_empty),
      .tad_dma_data_w_idle    (tad_dma_data_w_idle)
  );

  tad_dma_data u_data (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .tad_dma_df_beat_valid  (tad_dma_df_beat_valid),
      .tad_dma_df_beat        (tad_dma_df_beat),
      .tad_dma_df_beat_last   (tad_dma_df_beat_last),
      .tad_dma_df_resp        (tad_dma_df_resp),
      .tad_cmd_dma_abort      (tad_dma_abort),
      .tad_safe_fatal         (tad_safe_fatal),
      .tad_safe_w_own         (tad_safe_w_own),
      .tad_dma_ctrl_r_keep    (tad_dma_ctrl_r_keep),
      .tad_dma_ctrl_r_spm     (tad_dma_ctrl_r_spm),
      .tad_dma_ctrl_r_done    (tad_dma_ctrl_r_done),
      .tad_dma_ctrl_wseq_valid(tad_dma_ctrl_wseq_valid),
      .tad_dma_ctrl_wseq_spm  (tad_dma_ctrl_wseq_spm),
      .tad_dma_ctrl_wseq_beats(tad_dma_ctrl_wseq_beats),
      .tad_dma_ctrl_wq_push   (tad_dma_ctrl_wq_push),
      .tad_dma_ctrl_wq_beats  (tad_dma_ctrl_wq_beats),
      .tad_dma_ctrl_stop      (tad_dma_ctrl_stop),
      .tad_dma_data_wseq_ready(tad_dma_data_wseq_ready),
      .tad_dma_data_rd_done   (tad_dma_data_rd_done),
      .tad_dma_data_wr_granted(tad_dma_data_wr_granted),
      .tad_dma_data_r_empty   (tad_dma_data_r_empty),
      .tad_dma_data_w_idle    (tad_dma_data_w_idle),
      .tad_dma_spm_req        (tad_dma_spm_req),
      .tad_dma_spm_we         (tad_dma_spm_we),
      .tad_dma_spm_addr       (tad_dma_spm_addr),
      .tad_dma_spm_wdata      (tad_dma_spm_wdata),
      .tad_dma_spm_wres       (tad_dma_spm_wres),
      .tad_spm_dma_gnt        (tad_spm_dma_gnt),
      .tad_spm_dma_rvalid     (tad_spm_dma_rvalid),
      .tad_spm_dma_rdata      (tad_spm_dma_rdata),
      .tad_spm_dma_rres       (tad_spm_dma_rres),
      .tad_spm_dma_rerr       (tad_spm_dma_rerr),
      .tad_dma_ev_rd_beat     (tad_dma_ev_rd_beat),
      .tad_dma_ev_wr_beat     (tad_dma_ev_wr_beat),
      .tad_dma_alm_transport  (tad_dma_alm_transport),
      .tad_res_st_dma_go      (tad_res_st_dma_go),
      .tad_res_st_dma_step    (tad_res_st_dma_step),
      .tad_dma_st_w_all       (tad_dma_st_w_all)
  );

endmodule
