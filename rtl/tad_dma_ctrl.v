// DMA control: command queues, address generation, AR and AW issue and
// response tracking. Data reads and descriptor fetches share the AR channel
// and the read outstanding limit. A write burst's AW waits until the
// scratchpad has granted every beat of it. The first SLVERR or DECERR stops
// new data bursts and is held as the side's error record for tad_cmd, which
// aborts the job. Everything queued behind it waits for that abort.
module tad_dma_ctrl (
    clk,
    rst_n,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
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
    tad_cmd_dma_abort,
    tad_dma_idle,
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
  localparam CMD_BITS = TAD_AXI_AW + 4 * TAD_SADDR_BITS + 32 + 64;
  localparam RD_INFO_BITS = TAD_AXI_AW + TAD_SPM_BEAT_AW + 1;
  localparam WR_PEND_BITS = TAD_AXI_AW + BEATS_BITS + 1;
  localparam WR_INFO_BITS = TAD_AXI_AW + 1;
  localparam WR_PEND_DEPTH = 8;
  localparam CMD_DEPTH = 2;

  input wire clk;
  input wire rst_n;
  // AXI address and response channels
  output wire [TAD_AXI_IDW-1:0] m_axi_awid;
  output wire [TAD_AXI_AW-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  input wire [TAD_AXI_IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [TAD_AXI_IDW-1:0] m_axi_arid;
  output wire [TAD_AXI_AW-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [TAD_AXI_IDW-1:0] m_axi_rid;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  input wire m_axi_rready;
  // Read transfers
  input wire tad_cmd_rd_valid;
  output wire tad_dma_rd_ready;
  input wire [TAD_AXI_AW-1:0] tad_cmd_rd_dram;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_rd_spm;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_rd_len;
  input wire [15:0] tad_cmd_rd_lines;
  input wire [15:0] tad_cmd_rd_planes;
  input wire [31:0] tad_cmd_rd_dram_lstride;
  input wire [31:0] tad_cmd_rd_dram_pstride;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_rd_spm_lstride;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_rd_spm_pstride;
  output wire tad_dma_rd_done;
  output wire [1:0] tad_dma_rd_resp;
  output wire [TAD_AXI_AW-1:0] tad_dma_rd_err_addr;
  // Write transfers
  input wire tad_cmd_wr_valid;
  output wire tad_dma_wr_ready;
  input wire [TAD_AXI_AW-1:0] tad_cmd_wr_dram;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_wr_spm;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_wr_len;
  input wire [15:0] tad_cmd_wr_lines;
  input wire [15:0] tad_cmd_wr_planes;
  input wire [31:0] tad_cmd_wr_dram_lstride;
  input wire [31:0] tad_cmd_wr_dram_pstride;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_wr_spm_lstride;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_wr_spm_pstride;
  output wire tad_dma_wr_done;
  output wire [1:0] tad_dma_wr_resp;
  output wire [TAD_AXI_AW-1:0] tad_dma_wr_err_addr;
  // Descriptor fetch
  input wire tad_cmd_df_valid;
  output wire tad_dma_df_ready;
  input wire [TAD_AXI_AW-1:0] tad_cmd_df_addr;
  // Abort
  input wire tad_cmd_dma_abort;
  output wire tad_dma_idle;
  // To the data path
  output wire tad_dma_ctrl_r_keep;
  output wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_r_spm;
  output wire tad_dma_ctrl_r_done;
  output wire tad_dma_ctrl_wseq_valid;
  output wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_wseq_spm;
  output wire [BEATS_BITS-1:0] tad_dma_ctrl_wseq_beats;
  output wire tad_dma_ctrl_wq_push;
  output wire [BEATS_BITS-1:0] tad_dma_ctrl_wq_beats;
  output wire tad_dma_ctrl_stop;
  // From the data path
  input wire tad_dma_data_wseq_ready;
  input wire tad_dma_data_rd_done;
  input wire tad_dma_data_wr_granted;
  input wire tad_dma_data_r_empty;
  input wire tad_dma_data_w_idle;

  // Command queues
  wire [CMD_BITS-1:0] tad_dma_ctrl_rd_cmd_in;
  wire [CMD_BITS-1:0] tad_dma_ctrl_rd_cmd;
  wire tad_dma_ctrl_rd_cmd_full;
  wire tad_dma_ctrl_rd_cmd_empty;
  wire tad_dma_ctrl_rd_cmd_pop;
  wire [CMD_BITS-1:0] tad_dma_ctrl_wr_cmd_in;
  wire [CMD_BITS-1:0] tad_dma_ctrl_wr_cmd;
  wire tad_dma_ctrl_wr_cmd_full;
  wire tad_dma_ctrl_wr_cmd_empty;
  wire tad_dma_ctrl_wr_cmd_pop;

  wire tad_dma_ctrl_rd_gen_cmd_ready;
  wire tad_dma_ctrl_rd_gen_valid;
  wire [TAD_AXI_AW-1:0] tad_dma_ctrl_rd_gen_addr;
  wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_rd_gen_spm;
  wire [BEATS_BITS-1:0] tad_dma_ctrl_rd_gen_beats;
  wire tad_dma_ctrl_rd_gen_last;
  wire tad_dma_ctrl_rd_gen_busy;
  wire tad_dma_ctrl_wr_gen_cmd_ready;
  wire tad_dma_ctrl_wr_gen_valid;
  wire [TAD_AXI_AW-1:0] tad_dma_ctrl_wr_gen_addr;
  wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_wr_gen_spm;
  wire [BEATS_BITS-1:0] tad_dma_ctrl_wr_gen_beats;
  wire tad_dma_ctrl_wr_gen_last;
  wire tad_dma_ctrl_wr_gen_busy;

  // Error state
  reg tad_dma_ctrl_rd_failed;
  reg tad_dma_ctrl_rd_fail_open;
  reg [1:0] tad_dma_ctrl_rd_fail_resp;
  reg [TAD_AXI_AW-1:0] tad_dma_ctrl_rd_fail_addr;
  reg tad_dma_ctrl_wr_failed;
  reg tad_dma_ctrl_wr_fail_open;
  reg [1:0] tad_dma_ctrl_wr_fail_resp;
  reg [TAD_AXI_AW-1:0] tad_dma_ctrl_wr_fail_addr;
  wire tad_dma_ctrl_rd_fail_held;
  wire tad_dma_ctrl_wr_fail_held;
  wire tad_dma_ctrl_abort;
  wire tad_dma_ctrl_halt;

  // Read issue
  reg tad_dma_ctrl_ar_valid;
  reg [TAD_AXI_IDW-1:0] tad_dma_ctrl_ar_id;
  reg [TAD_AXI_AW-1:0] tad_dma_ctrl_ar_addr;
  reg [7:0] tad_dma_ctrl_ar_len;
  reg [4:0] tad_dma_ctrl_rd_outstanding;
  reg [4:0] tad_dma_ctrl_r_beat;
  wire tad_dma_ctrl_ar_free;
  wire tad_dma_ctrl_rd_slot;
  wire tad_dma_ctrl_df_load;
  wire tad_dma_ctrl_rd_load;
  wire tad_dma_ctrl_ar_load;
  wire [RD_INFO_BITS-1:0] tad_dma_ctrl_rd_info;
  wire [TAD_AXI_AW-1:0] tad_dma_ctrl_rd_info_addr;
  wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_rd_info_spm;
  wire tad_dma_ctrl_rd_info_last;
  wire tad_dma_ctrl_r_any;
  wire tad_dma_ctrl_r_data;
  wire tad_dma_ctrl_r_err;
  wire tad_dma_ctrl_r_xfer_end;

  // Write issue
  reg tad_dma_ctrl_aw_valid;
  reg [TAD_AXI_AW-1:0] tad_dma_ctrl_aw_addr;
  reg [7:0] tad_dma_ctrl_aw_len;
  reg [3:0] tad_dma_ctrl_wr_outstanding;
  reg [6:0] tad_dma_ctrl_wr_beats_ready;
  reg tad_dma_ctrl_wr_granted_q;
  wire tad_dma_ctrl_wr_take;
  wire [WR_PEND_BITS-1:0] tad_dma_ctrl_wr_pend;
  wire tad_dma_ctrl_wr_pend_full;
  wire tad_dma_ctrl_wr_pend_empty;
  wire [TAD_AXI_AW-1:0] tad_dma_ctrl_wr_pend_addr;
  wire [BEATS_BITS-1:0] tad_dma_ctrl_wr_pend_beats;
  wire tad_dma_ctrl_wr_pend_last;
  wire tad_dma_ctrl_wr_pend_pop;
  wire tad_dma_ctrl_aw_load;
  wire [WR_INFO_BITS-1:0] tad_dma_ctrl_wr_info;
  wire [TAD_AXI_AW-1:0] tad_dma_ctrl_wr_info_addr;
  wire tad_dma_ctrl_wr_info_last;
  wire tad_dma_ctrl_b_any;
  wire tad_dma_ctrl_b_err;

  // Completion
  reg tad_dma_ctrl_rd_done_q;
  reg tad_dma_ctrl_wr_done_q;
  wire tad_dma_ctrl_wr_ok_done;

  // Queue outputs left open
  wire [1:0] tad_dma_ctrl_rd_cmd_fifo_count_unused;
  wire tad_dma_ctrl_rd_info_fifo_full_unused;
  wire tad_dma_ctrl_rd_info_fifo_empty_unused;
  wire [4:0] tad_dma_ctrl_rd_info_fifo_count_unused;
  wire [1:0] tad_dma_ctrl_wr_cmd_fifo_count_unused;
  wire [3:0] tad_dma_ctrl_wr_pend_fifo_count_unused;
  wire tad_dma_ctrl_wr_info_fifo_full_unused;
  wire tad_dma_ctrl_wr_info_fifo_empty_unused;
  wire [3:0] tad_dma_ctrl_wr_info_fifo_count_unused;

  // Only one AWID is used, so bid is not looked at
  wire [TAD_AXI_IDW-1:0] tad_dma_ctrl_bid_unused = m_axi_bid;

  assign tad_dma_ctrl_abort = tad_cmd_dma_abort;
  assign tad_dma_ctrl_halt = tad_dma_ctrl_abort || tad_dma_ctrl_rd_failed || tad_dma_ctrl_wr_failed;

  // Read command queue
  assign tad_dma_ctrl_rd_cmd_in = {
    tad_cmd_rd_dram,
    tad_cmd_rd_spm,
    tad_cmd_rd_len,
    tad_cmd_rd_lines,
    tad_cmd_rd_planes,
    tad_cmd_rd_dram_lstride,
    tad_cmd_rd_dram_pstride,
    tad_cmd_rd_spm_lstride,
    tad_cmd_rd_spm_pstride
  };
  assign tad_dma_rd_ready = !tad_dma_ctrl_rd_cmd_full && !tad_dma_ctrl_abort;
  assign tad_dma_ctrl_rd_cmd_pop = !tad_dma_ctrl_rd_cmd_empty && (tad_dma_ctrl_rd_gen_cmd_ready || tad_dma_ctrl_abort);

  tad_fifo #(
      .WIDTH(CMD_BITS),
      .DEPTH(CMD_DEPTH)
  ) u_rd_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_cmd_rd_valid && tad_dma_rd_ready),
      .push_data(tad_dma_ctrl_rd_cmd_in),
      .pop      (tad_dma_ctrl_rd_cmd_pop),
      .pop_data (tad_dma_ctrl_rd_cmd),
      .full     (tad_dma_ctrl_rd_cmd_full),
      .empty    (tad_dma_ctrl_rd_cmd_empty),
      .count    (tad_dma_ctrl_rd_cmd_fifo_count_unused)
  );

  tad_dma_agen u_rd_agen (
      .clk(clk),
      .rst_n(rst_n),
      .flush(tad_dma_ctrl_abort),
      .cmd_valid(!tad_dma_ctrl_rd_cmd_empty),
      .cmd_ready(tad_dma_ctrl_rd_gen_cmd_ready),
      .cmd_dram(tad_dma_ctrl_rd_cmd[CMD_BITS-1-:TAD_AXI_AW]),
      .cmd_spm(tad_dma_ctrl_rd_cmd[CMD_BITS-TAD_AXI_AW-1-:TAD_SADDR_BITS]),
      .cmd_len(tad_dma_ctrl_rd_cmd[CMD_BITS-TAD_AXI_AW-TAD_SADDR_BITS-1-:TAD_SADDR_BITS]),
      .cmd_lines(tad_dma_ctrl_rd_cmd[2*TAD_SADDR_BITS+95-:16]),
      .cmd_planes(tad_dma_ctrl_rd_cmd[2*TAD_SADDR_BITS+79-:16]),
      .cmd_dram_lstride(tad_dma_ctrl_rd_cmd[2*TAD_SADDR_BITS+63-:32]),
      .cmd_dram_pstride(tad_dma_ctrl_rd_cmd[2*TAD_SADDR_BITS+31-:32]),
      .cmd_spm_lstride(tad_dma_ctrl_rd_cmd[2*TAD_SADDR_BITS-1-:TAD_SADDR_BITS]),
      .cmd_spm_pstride(tad_dma_ctrl_rd_cmd[TAD_SADDR_BITS-1:0]),
      .burst_valid(tad_dma_ctrl_rd_gen_valid),
      .burst_ready(tad_dma_ctrl_rd_load),
      .burst_addr(tad_dma_ctrl_rd_gen_addr),
      .burst_spm(tad_dma_ctrl_rd_gen_spm),
      .burst_beats(tad_dma_ctrl_rd_gen_beats),
      .burst_last(tad_dma_ctrl_rd_gen_last),
      .busy(tad_dma_ctrl_rd_gen_busy)
  );

  // AR slot, descriptor fetches first
  assign tad_dma_ctrl_ar_free = !tad_dma_ctrl_ar_valid || m_axi_arready;
  assign tad_dma_ctrl_rd_slot = tad_dma_ctrl_ar_free && (tad_dma_ctrl_rd_outstanding < TAD_AXI_RD_OUTST);
  assign tad_dma_df_ready = tad_dma_ctrl_rd_slot && !tad_dma_ctrl_abort;
  assign tad_dma_ctrl_df_load = tad_cmd_df_valid && tad_dma_df_ready;
  assign tad_dma_ctrl_rd_load = tad_dma_ctrl_rd_gen_valid && tad_dma_ctrl_rd_slot && !tad_cmd_df_valid && !tad_dma_ctrl_halt;
  assign tad_dma_ctrl_ar_load = tad_dma_ctrl_df_load || tad_dma_ctrl_rd_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_ctrl_ar_valid <= 1'b0;
      tad_dma_ctrl_ar_id    <= TAD_ARID_DATA;
      tad_dma_ctrl_ar_addr  <= {TAD_AXI_AW{1'b0}};
      tad_dma_ctrl_ar_len   <= 8'd0;
    end else if (tad_dma_ctrl_ar_load) begin
      tad_dma_ctrl_ar_valid <= 1'b1;
      if (tad_dma_ctrl_df_load) begin
        tad_dma_ctrl_ar_id   <= TAD_ARID_DESC;
        tad_dma_ctrl_ar_addr <= tad_cmd_df_addr;
        tad_dma_ctrl_ar_len  <= 8'd7;
      end else begin
        tad_dma_ctrl_ar_id   <= TAD_ARID_DATA;
        tad_dma_ctrl_ar_addr <= tad_dma_ctrl_rd_gen_addr;
        tad_dma_ctrl_ar_len  <= {2'b00, tad_dma_ctrl_rd_gen_beats} - 8'd1;
      end
    end else if (m_axi_arready) begin
      tad_dma_ctrl_ar_valid <= 1'b0;
    end
  end

  assign m_axi_arid = tad_dma_ctrl_ar_id;
  assign m_axi_araddr = tad_dma_ctrl_ar_addr;
  assign m_axi_arlen = tad_dma_ctrl_ar_len;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arvalid = tad_dma_ctrl_ar_valid;

  // Read bursts in flight, data reads in order
  tad_fifo #(
      .WIDTH(RD_INFO_BITS),
      .DEPTH(TAD_AXI_RD_OUTST)
  ) u_rd_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_dma_ctrl_rd_load),
      .push_data({tad_dma_ctrl_rd_gen_addr, tad_dma_ctrl_rd_gen_spm, tad_dma_ctrl_rd_gen_last}),
      .pop      (tad_dma_ctrl_r_data && m_axi_rlast),
      .pop_data (tad_dma_ctrl_rd_info),
      .full     (tad_dma_ctrl_rd_info_fifo_full_unused),
      .empty    (tad_dma_ctrl_rd_info_fifo_empty_unused),
      .count    (tad_dma_ctrl_rd_info_fifo_count_unused)
  );

  assign tad_dma_ctrl_rd_info_addr = tad_dma_ctrl_rd_info[RD_INFO_BITS-1-:TAD_AXI_AW];
  assign tad_dma_ctrl_rd_info_spm = tad_dma_ctrl_rd_info[TAD_SPM_BEAT_AW:1];
  assign tad_dma_ctrl_rd_info_last = tad_dma_ctrl_rd_info[0];

  assign tad_dma_ctrl_r_any = m_axi_rvalid && m_axi_rready;
  assign tad_dma_ctrl_r_data = tad_dma_ctrl_r_any && (m_axi_rid != TAD_ARID_DESC);
  assign tad_dma_ctrl_r_err = m_axi_rresp[1];
  assign tad_dma_ctrl_r_xfer_end = m_axi_rlast && tad_dma_ctrl_rd_info_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_ctrl_rd_outstanding <= 5'd0;
      tad_dma_ctrl_r_beat <= 5'd0;
    end else begin
      case ({
        tad_dma_ctrl_ar_load, tad_dma_ctrl_r_any && m_axi_rlast
      })
        2'b10:   tad_dma_ctrl_rd_outstanding <= tad_dma_ctrl_rd_outstanding + 5'd1;
        2'b01:   tad_dma_ctrl_rd_outstanding <= tad_dma_ctrl_rd_outstanding - 5'd1;
        default: tad_dma_ctrl_rd_outstanding <= tad_dma_ctrl_rd_outstanding;
      endcase
      if (tad_dma_ctrl_r_data) begin
        tad_dma_ctrl_r_beat <= m_axi_rlast ? 5'd0 : tad_dma_ctrl_r_beat + 5'd1;
      end
    end
  end

  // Beats after the first error of the read side are dropped
  assign tad_dma_ctrl_r_keep = !tad_dma_ctrl_rd_failed && !tad_dma_ctrl_r_err && !tad_dma_ctrl_abort;
  assign tad_dma_ctrl_r_spm = tad_dma_ctrl_rd_info_spm + {{(TAD_SPM_BEAT_AW - 5) {1'b0}}, tad_dma_ctrl_r_beat};
  assign tad_dma_ctrl_r_done = tad_dma_ctrl_r_xfer_end;

  // Read error record, shown to tad_cmd from the cycle after the first error
  // response. The abort clears the halt at once, but a later DECERR of the
  // failing transfer still raises the record during the drain, so the record
  // is kept until that transfer has nothing more to return.
  assign tad_dma_ctrl_rd_fail_held = tad_dma_ctrl_rd_fail_resp[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_ctrl_rd_failed    <= 1'b0;
      tad_dma_ctrl_rd_fail_open <= 1'b0;
      tad_dma_ctrl_rd_fail_resp <= TAD_RESP_OKAY;
      tad_dma_ctrl_rd_fail_addr <= {TAD_AXI_AW{1'b0}};
    end else begin
      if (tad_dma_ctrl_abort) begin
        tad_dma_ctrl_rd_failed <= 1'b0;
      end
      if (tad_dma_ctrl_r_data && tad_dma_ctrl_r_err && !tad_dma_ctrl_rd_failed
          && !tad_dma_ctrl_abort) begin
        tad_dma_ctrl_rd_failed    <= 1'b1;
        tad_dma_ctrl_rd_fail_open <= !tad_dma_ctrl_r_xfer_end;
        tad_dma_ctrl_rd_fail_resp <= m_axi_rresp;
        tad_dma_ctrl_rd_fail_addr <= tad_dma_ctrl_rd_info_addr;
      end else if (tad_dma_ctrl_r_data && tad_dma_ctrl_rd_fail_open) begin
        if (m_axi_rresp > tad_dma_ctrl_rd_fail_resp) begin
          tad_dma_ctrl_rd_fail_resp <= m_axi_rresp;
        end
        if (tad_dma_ctrl_r_xfer_end) begin
          tad_dma_ctrl_rd_fail_open <= 1'b0;
        end
      end else if (tad_dma_ctrl_rd_fail_held
                   && (!tad_dma_ctrl_rd_fail_open || (tad_dma_ctrl_rd_outstanding == 5'd0))) begin
        tad_dma_ctrl_rd_fail_open <= 1'b0;
        tad_dma_ctrl_rd_fail_resp <= TAD_RESP_OKAY;
      end
    end
  end

  // Write command queue
  assign tad_dma_ctrl_wr_cmd_in = {
    tad_cmd_wr_dram,
    tad_cmd_wr_spm,
    tad_cmd_wr_len,
    tad_cmd_wr_lines,
    tad_cmd_wr_planes,
    tad_cmd_wr_dram_lstride,
    tad_cmd_wr_dram_pstride,
    tad_cmd_wr_spm_lstride,
    tad_cmd_wr_spm_pstride
  };
  assign tad_dma_wr_ready = !tad_dma_ctrl_wr_cmd_full && !tad_dma_ctrl_abort;
  assign tad_dma_ctrl_wr_cmd_pop = !tad_dma_ctrl_wr_cmd_empty && (tad_dma_ctrl_wr_gen_cmd_ready || tad_dma_ctrl_abort);

  tad_fifo #(
      .WIDTH(CMD_BITS),
      .DEPTH(CMD_DEPTH)
  ) u_wr_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_cmd_wr_valid && tad_dma_wr_ready),
      .push_data(tad_dma_ctrl_wr_cmd_in),
      .pop      (tad_dma_ctrl_wr_cmd_pop),
      .pop_data (tad_dma_ctrl_wr_cmd),
      .full     (tad_dma_ctrl_wr_cmd_full),
      .empty    (tad_dma_ctrl_wr_cmd_empty),
      .count    (tad_dma_ctrl_wr_cmd_fifo_count_unused)
  );

  tad_dma_agen u_wr_agen (
      .clk(clk),
      .rst_n(rst_n),
      .flush(tad_dma_ctrl_abort),
      .cmd_valid(!tad_dma_ctrl_wr_cmd_empty),
      .cmd_ready(tad_dma_ctrl_wr_gen_cmd_ready),
      .cmd_dram(tad_dma_ctrl_wr_cmd[CMD_BITS-1-:TAD_AXI_AW]),
      .cmd_spm(tad_dma_ctrl_wr_cmd[CMD_BITS-TAD_AXI_AW-1-:TAD_SADDR_BITS]),
      .cmd_len(tad_dma_ctrl_wr_cmd[CMD_BITS-TAD_AXI_AW-TAD_SADDR_BITS-1-:TAD_SADDR_BITS]),
      .cmd_lines(tad_dma_ctrl_wr_cmd[2*TAD_SADDR_BITS+95-:16]),
      .cmd_planes(tad_dma_ctrl_wr_cmd[2*TAD_SADDR_BITS+79-:16]),
      .cmd_dram_lstride(tad_dma_ctrl_wr_cmd[2*TAD_SADDR_BITS+63-:32]),
      .cmd_dram_pstride(tad_dma_ctrl_wr_cmd[2*TAD_SADDR_BITS+31-:32]),
      .cmd_spm_lstride(tad_dma_ctrl_wr_cmd[2*TAD_SADDR_BITS-1-:TAD_SADDR_BITS]),
      .cmd_spm_pstride(tad_dma_ctrl_wr_cmd[TAD_SADDR_BITS-1:0]),
      .burst_valid(tad_dma_ctrl_wr_gen_valid),
      .burst_ready(tad_dma_ctrl_wr_take),
      .burst_addr(tad_dma_ctrl_wr_gen_addr),
      .burst_spm(tad_dma_ctrl_wr_gen_spm),
      .burst_beats(tad_dma_ctrl_wr_gen_beats),
      .burst_last(tad_dma_ctrl_wr_gen_last),
      .busy(tad_dma_ctrl_wr_gen_busy)
  );

  // A write burst goes to the scratchpad reader and waits for its AW
  assign tad_dma_ctrl_wr_take = tad_dma_ctrl_wr_gen_valid && tad_dma_data_wseq_ready && !tad_dma_ctrl_wr_pend_full
                              && !tad_dma_ctrl_halt;
  assign tad_dma_ctrl_wseq_valid = tad_dma_ctrl_wr_take;
  assign tad_dma_ctrl_wseq_spm = tad_dma_ctrl_wr_gen_spm;
  assign tad_dma_ctrl_wseq_beats = tad_dma_ctrl_wr_gen_beats;

  tad_fifo #(
      .WIDTH(WR_PEND_BITS),
      .DEPTH(WR_PEND_DEPTH)
  ) u_wr_pend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_dma_ctrl_wr_take),
      .push_data({tad_dma_ctrl_wr_gen_addr, tad_dma_ctrl_wr_gen_beats, tad_dma_ctrl_wr_gen_last}),
      .pop      (tad_dma_ctrl_wr_pend_pop),
      .pop_data (tad_dma_ctrl_wr_pend),
      .full     (tad_dma_ctrl_wr_pend_full),
      .empty    (tad_dma_ctrl_wr_pend_empty),
      .count    (tad_dma_ctrl_wr_pend_fifo_count_unused)
  );

  assign tad_dma_ctrl_wr_pend_addr = tad_dma_ctrl_wr_pend[WR_PEND_BITS-1-:TAD_AXI_AW];
  assign tad_dma_ctrl_wr_pend_beats = tad_dma_ctrl_wr_pend[BEATS_BITS:1];
  assign tad_dma_ctrl_wr_pend_last = tad_dma_ctrl_wr_pend[0];

  // AW once every beat of the burst has been granted by the scratchpad
  assign tad_dma_ctrl_aw_load = !tad_dma_ctrl_wr_pend_empty && !tad_dma_ctrl_halt
                              && (tad_dma_ctrl_wr_beats_ready >= {1'b0, tad_dma_ctrl_wr_pend_beats})
                              && (tad_dma_ctrl_wr_outstanding < TAD_AXI_WR_OUTST)
                              && (!tad_dma_ctrl_aw_valid || m_axi_awready);
  assign tad_dma_ctrl_wr_pend_pop = tad_dma_ctrl_aw_load || (tad_dma_ctrl_abort && !tad_dma_ctrl_wr_pend_empty);
  assign tad_dma_ctrl_wq_push = tad_dma_ctrl_aw_load;
  assign tad_dma_ctrl_wq_beats = tad_dma_ctrl_wr_pend_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_ctrl_aw_valid <= 1'b0;
      tad_dma_ctrl_aw_addr  <= {TAD_AXI_AW{1'b0}};
      tad_dma_ctrl_aw_len   <= 8'd0;
    end else if (tad_dma_ctrl_aw_load) begin
      tad_dma_ctrl_aw_valid <= 1'b1;
      tad_dma_ctrl_aw_addr  <= tad_dma_ctrl_wr_pend_addr;
      tad_dma_ctrl_aw_len   <= {2'b00, tad_dma_ctrl_wr_pend_beats} - 8'd1;
    end else if (m_axi_awready) begin
      tad_dma_ctrl_aw_valid <= 1'b0;
    end
  end

  assign m_axi_awid = TAD_AWID_DATA;
  assign m_axi_awaddr = tad_dma_ctrl_aw_addr;
  assign m_axi_awlen = tad_dma_ctrl_aw_len;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awvalid = tad_dma_ctrl_aw_valid;

  // Granted beats not yet claimed by an AW, all dropped by an abort
  // The grant comes late from the scratchpad arbiter, so it is counted a
  // cycle after it is given. An AW then leaves a cycle later, never earlier.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_ctrl_wr_granted_q   <= 1'b0;
      tad_dma_ctrl_wr_beats_ready <= 7'd0;
    end else if (tad_dma_ctrl_abort) begin
      tad_dma_ctrl_wr_granted_q   <= 1'b0;
      tad_dma_ctrl_wr_beats_ready <= 7'd0;
    end else begin
      tad_dma_ctrl_wr_granted_q <= tad_dma_data_wr_granted;
      tad_dma_ctrl_wr_beats_ready <= tad_dma_ctrl_wr_beats_ready + {6'd0, tad_dma_ctrl_wr_granted_q}
                                   - (tad_dma_ctrl_aw_load ? {1'b0, tad_dma_ctrl_wr_pend_beats} : 7'd0);
    end
  end

  // Write bursts in flight
  tad_fifo #(
      .WIDTH(WR_INFO_BITS),
      .DEPTH(TAD_AXI_WR_OUTST)
  ) u_wr_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_dma_ctrl_aw_load),
      .push_data({tad_dma_ctrl_wr_pend_addr, tad_dma_ctrl_wr_pend_last}),
      .pop      (tad_dma_ctrl_b_any),
      .pop_data (tad_dma_ctrl_wr_info),
      .full     (tad_dma_ctrl_wr_info_fifo_full_unused),
      .empty    (tad_dma_ctrl_wr_info_fifo_empty_unused),
      .count    (tad_dma_ctrl_wr_info_fifo_count_unused)
  );

  assign tad_dma_ctrl_wr_info_addr = tad_dma_ctrl_wr_info[WR_INFO_BITS-1:1];
  assign tad_dma_ctrl_wr_info_last = tad_dma_ctrl_wr_info[0];

  assign m_axi_bready = 1'b1;
  assign tad_dma_ctrl_b_any = m_axi_bvalid;
  assign tad_dma_ctrl_b_err = m_axi_bresp[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_ctrl_wr_outstanding <= 4'd0;
    end else begin
      case ({
        tad_dma_ctrl_aw_load, tad_dma_ctrl_b_any
      })
        2'b10:   tad_dma_ctrl_wr_outstanding <= tad_dma_ctrl_wr_outstanding + 4'd1;
        2'b01:   tad_dma_ctrl_wr_outstanding <= tad_dma_ctrl_wr_outstanding - 4'd1;
        default: tad_dma_ctrl_wr_outstanding <= tad_dma_ctrl_wr_outstanding;
      endcase
    end
  end

  // Write error record, kept like the read one
  assign tad_dma_ctrl_wr_fail_held = tad_dma_ctrl_wr_fail_resp[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_ctrl_wr_failed    <= 1'b0;
      tad_dma_ctrl_wr_fail_open <= 1'b0;
      tad_dma_ctrl_wr_fail_resp <= TAD_RESP_OKAY;
      tad_dma_ctrl_wr_fail_addr <= {TAD_AXI_AW{1'b0}};
    end else begin
      if (tad_dma_ctrl_abort) begin
        tad_dma_ctrl_wr_failed <= 1'b0;
      end
      if (tad_dma_ctrl_b_any && tad_dma_ctrl_b_err && !tad_dma_ctrl_wr_failed
          && !tad_dma_ctrl_abort) begin
        tad_dma_ctrl_wr_failed    <= 1'b1;
        tad_dma_ctrl_wr_fail_open <= !tad_dma_ctrl_wr_info_last;
        tad_dma_ctrl_wr_fail_resp <= m_axi_bresp;
        tad_dma_ctrl_wr_fail_addr <= tad_dma_ctrl_wr_info_addr;
      end else if (tad_dma_ctrl_b_any && tad_dma_ctrl_wr_fail_open) begin
        if (m_axi_bresp > tad_dma_ctrl_wr_fail_resp) begin
          tad_dma_ctrl_wr_fail_resp <= m_axi_bresp;
        end
        if (tad_dma_ctrl_wr_info_last) begin
          tad_dma_ctrl_wr_fail_open <= 1'b0;
        end
      end else if (tad_dma_ctrl_wr_fail_held
                   && (!tad_dma_ctrl_wr_fail_open || (tad_dma_ctrl_wr_outstanding == 4'd0))) begin
        tad_dma_ctrl_wr_fail_open <= 1'b0;
        tad_dma_ctrl_wr_fail_resp <= TAD_RESP_OKAY;
      end
    end
  end

  assign tad_dma_ctrl_wr_ok_done = tad_dma_ctrl_b_any && tad_dma_ctrl_wr_info_last && !tad_dma_ctrl_b_err
                                 && !tad_dma_ctrl_wr_failed;

  // Completion pulses of good transfers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_ctrl_rd_done_q <= 1'b0;
      tad_dma_ctrl_wr_done_q <= 1'b0;
    end else begin
      tad_dma_ctrl_rd_done_q <= !tad_dma_ctrl_abort && tad_dma_data_rd_done;
      tad_dma_ctrl_wr_done_q <= !tad_dma_ctrl_abort && tad_dma_ctrl_wr_ok_done;
    end
  end

  assign tad_dma_rd_done = tad_dma_ctrl_rd_done_q;
  assign tad_dma_rd_resp = tad_dma_ctrl_rd_fail_resp;
  assign tad_dma_rd_err_addr = tad_dma_ctrl_rd_fail_addr;
  assign tad_dma_wr_done = tad_dma_ctrl_wr_done_q;
  assign tad_dma_wr_resp = tad_dma_ctrl_wr_fail_resp;
  assign tad_dma_wr_err_addr = tad_dma_ctrl_wr_fail_addr;

  assign tad_dma_ctrl_stop = tad_dma_ctrl_halt;

  assign tad_dma_idle = tad_dma_ctrl_rd_cmd_empty && tad_dma_ctrl_wr_cmd_empty && !tad_dma_ctrl_rd_gen_busy
                      && !tad_dma_ctrl_wr_gen_busy && tad_dma_ctrl_wr_pend_empty && !tad_dma_ctrl_ar_valid
                      && !tad_dma_ctrl_aw_valid && (tad_dma_ctrl_rd_outstanding == 5'd0)
                      && (tad_dma_ctrl_wr_outstanding == 4'd0) && tad_dma_data_r_empty && tad_dma_data_w_idle
                      && !tad_dma_ctrl_rd_fail_held && !tad_dma_ctrl_wr_fail_held;

endmodule
