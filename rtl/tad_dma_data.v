// DMA data path. R beats enter a FIFO with fresh transport residues and are
// written to the scratchpad. Write bursts are read from the scratchpad into
// the W FIFO, checked against the scratchpad's residues and sent on W. The
// two directions share the scratchpad DMA port and take turns on it.
module tad_dma_data (
    clk,
    rst_n,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    tad_dma_df_beat_valid,
    tad_dma_df_beat,
    tad_dma_df_beat_last,
    tad_dma_df_resp,
    tad_cmd_dma_abort,
    tad_safe_fatal,
    tad_safe_w_own,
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
    tad_dma_data_w_idle,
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
    tad_dma_st_w_all
);

  `include "tad_defs.vh"
  `include "tad_selftest.vh"

  localparam BEATS_BITS = 6;
  localparam R_DEPTH = 8;
  localparam W_DEPTH = 64;
  localparam W_COUNT_BITS = $clog2(W_DEPTH + 1);
  localparam WQ_DEPTH = TAD_AXI_WR_OUTST;
  localparam SEQ_DEPTH = 2;
  localparam R_ENTRY_BITS = 1 + TAD_SPM_BEAT_AW + 8 + TAD_AXI_DW;
  localparam W_ENTRY_BITS = 8 + TAD_AXI_DW;
  localparam SEQ_ENTRY_BITS = TAD_SPM_BEAT_AW + BEATS_BITS;
  localparam OWNER_R = 1'b0;
  localparam OWNER_W = 1'b1;
  localparam [19:0] ST_BEAT_ADDR = TAD_ST_C_BASE >> 4;
  localparam [TAD_SPM_BEAT_AW-1:0] ST_BEAT = ST_BEAT_ADDR[TAD_SPM_BEAT_AW-1:0];

  input wire clk;
  input wire rst_n;
  // AXI data channels
  output wire [TAD_AXI_DW-1:0] m_axi_wdata;
  output wire [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [TAD_AXI_IDW-1:0] m_axi_rid;
  input wire [TAD_AXI_DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  // Descriptor beats
  output wire tad_dma_df_beat_valid;
  output wire [TAD_AXI_DW-1:0] tad_dma_df_beat;
  output wire tad_dma_df_beat_last;
  output wire [1:0] tad_dma_df_resp;
  input wire tad_cmd_dma_abort;
  input wire tad_safe_fatal;
  input wire tad_safe_w_own;
  // From the control
  input wire tad_dma_ctrl_r_keep;
  input wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_r_spm;
  input wire tad_dma_ctrl_r_done;
  input wire tad_dma_ctrl_wseq_valid;
  input wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_wseq_spm;
  input wire [BEATS_BITS-1:0] tad_dma_ctrl_wseq_beats;
  input wire tad_dma_ctrl_wq_push;
  input wire [BEATS_BITS-1:0] tad_dma_ctrl_wq_beats;
  input wire tad_dma_ctrl_stop;
  // To the control
  output wire tad_dma_data_wseq_ready;
  output wire tad_dma_data_rd_done;
  output wire tad_dma_data_wr_granted;
  output wire tad_dma_data_r_empty;
  output wire tad_dma_data_w_idle;
  // Scratchpad port
  output wire tad_dma_spm_req;
  output wire tad_dma_spm_we;
  output wire [TAD_SPM_BEAT_AW-1:0] tad_dma_spm_addr;
  output wire [TAD_AXI_DW-1:0] tad_dma_spm_wdata;
  output wire [7:0] tad_dma_spm_wres;
  input wire tad_spm_dma_gnt;
  input wire tad_spm_dma_rvalid;
  input wire [TAD_AXI_DW-1:0] tad_spm_dma_rdata;
  input wire [7:0] tad_spm_dma_rres;
  input wire tad_spm_dma_rerr;
  // Events and alarm
  output wire tad_dma_ev_rd_beat;
  output wire tad_dma_ev_wr_beat;
  output wire tad_dma_alm_transport;
  // Self-test: one beat through each FIFO, with no AXI transfer
  input wire tad_res_st_dma_go;
  input wire tad_res_st_dma_step;
  output wire tad_dma_st_w_all;

  // R side
  wire tad_dma_data_r_beat;
  wire tad_dma_data_r_desc;
  wire tad_dma_data_r_push;
  wire [7:0] tad_dma_data_r_res;
  wire [R_ENTRY_BITS-1:0] tad_dma_data_r_head;
  wire tad_dma_data_r_full;
  wire tad_dma_data_r_pop;
  reg tad_dma_data_df_valid_s1;
  reg [TAD_AXI_DW-1:0] tad_dma_data_df_beat_s1;
  reg tad_dma_data_df_last_s1;
  reg [1:0] tad_dma_data_df_resp_s1;

  // Scratchpad reader for write bursts
  wire [SEQ_ENTRY_BITS-1:0] tad_dma_data_seq_head;
  wire tad_dma_data_seq_full;
  wire tad_dma_data_seq_empty;
  wire tad_dma_data_seq_pop;
  reg tad_dma_data_seq_active;
  reg [TAD_SPM_BEAT_AW-1:0] tad_dma_data_seq_spm;
  reg [BEATS_BITS-1:0] tad_dma_data_seq_left;
  reg [W_COUNT_BITS-1:0] tad_dma_data_w_inflight;
  wire tad_dma_data_seq_finish;
  wire tad_dma_data_w_space;
  wire tad_dma_data_w_req;
  wire tad_dma_data_w_gnt;

  // W side
  wire [W_ENTRY_BITS-1:0] tad_dma_data_w_head;
  wire tad_dma_data_w_empty;
  wire [W_COUNT_BITS-1:0] tad_dma_data_w_count;
  wire tad_dma_data_w_pop;
  wire tad_dma_data_w_send;
  wire tad_dma_data_w_flush;
  wire [BEATS_BITS-1:0] tad_dma_data_wq_head;
  wire tad_dma_data_wq_empty;
  wire tad_dma_data_wq_pop;
  reg [BEATS_BITS-1:0] tad_dma_data_w_beat;
  reg tad_dma_data_w_valid_s1;
  reg [TAD_AXI_DW-1:0] tad_dma_data_w_data_s1;
  reg tad_dma_data_w_last_s1;
  wire tad_dma_data_w_res_fail;
  reg tad_dma_data_alm_s1;
  reg tad_dma_data_ev_rd_s1;
  reg tad_dma_data_ev_wr_s1;

  // Port arbitration
  reg tad_dma_data_held;
  reg tad_dma_data_held_owner;
  reg tad_dma_data_turn;
  wire tad_dma_data_r_req;
  wire tad_dma_data_owner;

  // Queue outputs left open
  wire [3:0] tad_dma_data_r_fifo_count_unused;
  wire [1:0] tad_dma_data_seq_fifo_count_unused;
  wire tad_dma_data_wq_fifo_full_unused;
  wire [3:0] tad_dma_data_wq_fifo_count_unused;

  // A beat with rerr goes out unchanged because the scratchpad raises its own
  // alarm for it
  wire tad_dma_data_rerr_unused = tad_spm_dma_rerr;

  // Self-test beat
  // The zero beat enters the R FIFO in place of an R beat, through the same
  // residue generator, and is read back into the W FIFO by a request of its
  // own, which tad_dma_ctrl never sees granted.
  wire [TAD_AXI_DW-1:0] tad_dma_data_r_data;
  wire [R_ENTRY_BITS-1:0] tad_dma_data_r_entry;
  wire tad_dma_data_w_req_seq;
  wire tad_dma_data_w_req_st;
  wire tad_dma_data_st_gnt;
  wire tad_dma_data_st_drop;
  wire tad_dma_data_w_res_all;
  reg tad_dma_data_st_pending;
  reg tad_dma_data_st_w_all_s1;

  assign tad_dma_data_r_data = tad_res_st_dma_go ? {TAD_AXI_DW{1'b0}} : m_axi_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_data_st_pending <= 1'b0;
    end else if (tad_res_st_dma_go) begin
      tad_dma_data_st_pending <= 1'b1;
    end else if (tad_dma_data_st_gnt) begin
      tad_dma_data_st_pending <= 1'b0;
    end
  end

  // R acceptance, descriptor beats bypass the FIFO
  // No R beat is taken in the cycle the self-test beat enters the FIFO,
  // because the self-test entry takes the push in place of the beat.
  assign m_axi_rready = !tad_dma_data_r_full && !tad_res_st_dma_go;
  assign tad_dma_data_r_beat = m_axi_rvalid && m_axi_rready;
  assign tad_dma_data_r_desc = (m_axi_rid == TAD_ARID_DESC);
  assign tad_dma_data_r_push = (tad_dma_data_r_beat && !tad_dma_data_r_desc && tad_dma_ctrl_r_keep)
                             || tad_res_st_dma_go;

  assign tad_dma_data_r_entry = tad_res_st_dma_go
      ? {1'b0, ST_BEAT, tad_dma_data_r_res, tad_dma_data_r_data}
      : {tad_dma_ctrl_r_done, tad_dma_ctrl_r_spm, tad_dma_data_r_res, tad_dma_data_r_data};

  tad_dma_res_beat u_r_res (
      .tad_dma_res_beat_data(tad_dma_data_r_data),
      .tad_dma_res_beat_res (tad_dma_data_r_res)
  );

  tad_fifo #(
      .WIDTH(R_ENTRY_BITS),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_dma_data_r_push),
      .push_data(tad_dma_data_r_entry),
      .pop      (tad_dma_data_r_pop),
      .pop_data (tad_dma_data_r_head),
      .full     (tad_dma_data_r_full),
      .empty    (tad_dma_data_r_empty),
      .count    (tad_dma_data_r_fifo_count_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_data_df_valid_s1 <= 1'b0;
      tad_dma_data_df_last_s1  <= 1'b0;
      tad_dma_data_df_resp_s1  <= TAD_RESP_OKAY;
    end else begin
      tad_dma_data_df_valid_s1 <= tad_dma_data_r_beat && tad_dma_data_r_desc;
      if (tad_dma_data_r_beat && tad_dma_data_r_desc) begin
        tad_dma_data_df_last_s1 <= m_axi_rlast;
        tad_dma_data_df_resp_s1 <= m_axi_rresp;
      end
    end
  end

  always @(posedge clk) begin
    if (tad_dma_data_r_beat && tad_dma_data_r_desc) begin
      tad_dma_data_df_beat_s1 <= m_axi_rdata;
    end
  end

  assign tad_dma_df_beat_valid = tad_dma_data_df_valid_s1;
  assign tad_dma_df_beat = tad_dma_data_df_beat_s1;
  assign tad_dma_df_beat_last = tad_dma_data_df_last_s1;
  assign tad_dma_df_resp = tad_dma_data_df_resp_s1;

  // Write bursts waiting for the scratchpad reader
  tad_fifo #(
      .WIDTH(SEQ_ENTRY_BITS),
      .DEPTH(SEQ_DEPTH)
  ) u_seq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_dma_ctrl_wseq_valid),
      .push_data({tad_dma_ctrl_wseq_spm, tad_dma_ctrl_wseq_beats}),
      .pop      (tad_dma_data_seq_pop),
      .pop_data (tad_dma_data_seq_head),
      .full     (tad_dma_data_seq_full),
      .empty    (tad_dma_data_seq_empty),
      .count    (tad_dma_data_seq_fifo_count_unused)
  );

  assign tad_dma_data_wseq_ready = !tad_dma_data_seq_full;

  // A request once shown stays up until granted, even across a stop
  assign tad_dma_data_w_space = ({1'b0, tad_dma_data_w_count} + {1'b0, tad_dma_data_w_inflight}) < W_DEPTH;
  assign tad_dma_data_w_req_seq = tad_dma_data_seq_active
                                && ((tad_dma_data_held && (tad_dma_data_held_owner == OWNER_W))
                                    || (!tad_dma_ctrl_stop && tad_dma_data_w_space));
  assign tad_dma_data_w_req_st = tad_dma_data_st_pending && !tad_dma_data_seq_active;
  assign tad_dma_data_w_req = tad_dma_data_w_req_seq || tad_dma_data_w_req_st;
  assign tad_dma_data_seq_finish = tad_dma_data_w_gnt && (tad_dma_data_seq_left == 6'd1);
  assign tad_dma_data_seq_pop = !tad_dma_data_seq_empty
                              && (tad_cmd_dma_abort || !tad_dma_data_seq_active || tad_dma_data_seq_finish);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_data_seq_active <= 1'b0;
      tad_dma_data_seq_spm    <= {TAD_SPM_BEAT_AW{1'b0}};
      tad_dma_data_seq_left   <= {BEATS_BITS{1'b0}};
    end else if (tad_cmd_dma_abort && !tad_dma_data_w_req) begin
      tad_dma_data_seq_active <= 1'b0;
    end else if (tad_dma_data_seq_pop && !tad_cmd_dma_abort) begin
      tad_dma_data_seq_active <= 1'b1;
      tad_dma_data_seq_spm    <= tad_dma_data_seq_head[SEQ_ENTRY_BITS-1:BEATS_BITS];
      tad_dma_data_seq_left   <= tad_dma_data_seq_head[BEATS_BITS-1:0];
    end else if (tad_dma_data_seq_finish) begin
      tad_dma_data_seq_active <= 1'b0;
    end else if (tad_dma_data_w_gnt) begin
      tad_dma_data_seq_spm  <= tad_dma_data_seq_spm + 1'b1;
      tad_dma_data_seq_left <= tad_dma_data_seq_left - 6'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_data_w_inflight <= {W_COUNT_BITS{1'b0}};
    end else begin
      case ({
        tad_dma_data_w_gnt || tad_dma_data_st_gnt, tad_spm_dma_rvalid
      })
        2'b10:   tad_dma_data_w_inflight <= tad_dma_data_w_inflight + 1'b1;
        2'b01:   tad_dma_data_w_inflight <= tad_dma_data_w_inflight - 1'b1;
        default: tad_dma_data_w_inflight <= tad_dma_data_w_inflight;
      endcase
    end
  end

  assign tad_dma_data_wr_granted = tad_dma_data_w_gnt;

  // Scratchpad port, alternating when both sides ask
  assign tad_dma_data_r_req = !tad_dma_data_r_empty;
  assign tad_dma_data_owner = tad_dma_data_held ? tad_dma_data_held_owner
                            : (tad_dma_data_r_req && tad_dma_data_w_req) ? tad_dma_data_turn
                            : (tad_dma_data_w_req ? OWNER_W : OWNER_R);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_data_held       <= 1'b0;
      tad_dma_data_held_owner <= OWNER_R;
      tad_dma_data_turn       <= OWNER_R;
    end else begin
      tad_dma_data_held       <= tad_dma_spm_req && !tad_spm_dma_gnt;
      tad_dma_data_held_owner <= tad_dma_data_owner;
      if (tad_dma_spm_req && tad_spm_dma_gnt) begin
        tad_dma_data_turn <= !tad_dma_data_owner;
      end
    end
  end

  assign tad_dma_spm_req = (tad_dma_data_owner == OWNER_R) ? tad_dma_data_r_req : tad_dma_data_w_req;
  assign tad_dma_spm_we = (tad_dma_data_owner == OWNER_R);
  assign tad_dma_spm_addr = (tad_dma_data_owner == OWNER_R) ? tad_dma_data_r_head[R_ENTRY_BITS-2-:TAD_SPM_BEAT_AW]
                          : tad_dma_data_w_req_seq ? tad_dma_data_seq_spm : ST_BEAT;
  assign tad_dma_spm_wdata = tad_dma_data_r_head[TAD_AXI_DW-1:0];
  assign tad_dma_spm_wres = tad_dma_data_r_head[TAD_AXI_DW+:8];
  assign tad_dma_data_r_pop = tad_spm_dma_gnt && tad_dma_data_r_req && (tad_dma_data_owner == OWNER_R);
  assign tad_dma_data_w_gnt = tad_spm_dma_gnt && tad_dma_data_w_req_seq && (tad_dma_data_owner == OWNER_W);
  assign tad_dma_data_st_gnt = tad_spm_dma_gnt && !tad_dma_data_w_req_seq && tad_dma_data_w_req_st
                             && (tad_dma_data_owner == OWNER_W);
  assign tad_dma_data_rd_done = tad_dma_data_r_pop && tad_dma_data_r_head[R_ENTRY_BITS-1];

  // W FIFO
  tad_dma_wfifo #(
      .WIDTH(W_ENTRY_BITS),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_spm_dma_rvalid),
      .push_data({tad_spm_dma_rres, tad_spm_dma_rdata}),
      .pop      (tad_dma_data_w_pop),
      .pop_data (tad_dma_data_w_head),
      .empty    (tad_dma_data_w_empty),
      .count    (tad_dma_data_w_count)
  );

  // Beat counts of bursts whose AW is out
  tad_fifo #(
      .WIDTH(BEATS_BITS),
      .DEPTH(WQ_DEPTH)
  ) u_wq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_dma_ctrl_wq_push),
      .push_data(tad_dma_ctrl_wq_beats),
      .pop      (tad_dma_data_wq_pop),
      .pop_data (tad_dma_data_wq_head),
      .full     (tad_dma_data_wq_fifo_full_unused),
      .empty    (tad_dma_data_wq_empty),
      .count    (tad_dma_data_wq_fifo_count_unused)
  );

  // Beats left behind by an abort are dropped once no AW is left to serve.
  // In the fatal state the burst tracker owns W, so every queued beat and
  // burst length is dropped at once, except the self-test beat in its step,
  // and so is a beat in the output register that the tracker never let onto
  // the bus (tad_safe_w_own).
  assign tad_dma_data_w_send = !tad_safe_fatal && !tad_dma_data_wq_empty && !tad_dma_data_w_empty
                             && (!tad_dma_data_w_valid_s1 || m_axi_wready);
  assign tad_dma_data_w_flush = !tad_res_st_dma_step && !tad_dma_data_w_empty
                              && (tad_safe_fatal || (tad_cmd_dma_abort && tad_dma_data_wq_empty));
  assign tad_dma_data_st_drop = tad_res_st_dma_step && tad_dma_data_wq_empty && !tad_dma_data_w_empty;
  assign tad_dma_data_w_pop = tad_dma_data_w_send || tad_dma_data_w_flush || tad_dma_data_st_drop;
  assign tad_dma_data_wq_pop = (tad_dma_data_w_send && (tad_dma_data_w_beat + 6'd1 == tad_dma_data_wq_head))
                             || (tad_safe_fatal && !tad_dma_data_wq_empty);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_data_w_beat <= {BEATS_BITS{1'b0}};
    end else if (tad_safe_fatal) begin
      tad_dma_data_w_beat <= {BEATS_BITS{1'b0}};
    end else if (tad_dma_data_w_send) begin
      tad_dma_data_w_beat <= tad_dma_data_wq_pop ? {BEATS_BITS{1'b0}} : tad_dma_data_w_beat + 6'd1;
    end
  end

  tad_dma_res_chk u_w_res_chk (
      .tad_dma_res_chk_data(tad_dma_data_w_head[TAD_AXI_DW-1:0]),
      .tad_dma_res_chk_res (tad_dma_data_w_head[TAD_AXI_DW+:8]),
      .tad_res_st_invert   (tad_res_st_dma_step),
      .tad_dma_res_chk_fail(tad_dma_data_w_res_fail),
      .tad_dma_res_chk_all (tad_dma_data_w_res_all)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_data_w_valid_s1  <= 1'b0;
      tad_dma_data_w_last_s1   <= 1'b0;
      tad_dma_data_alm_s1      <= 1'b0;
      tad_dma_data_ev_rd_s1    <= 1'b0;
      tad_dma_data_ev_wr_s1    <= 1'b0;
      tad_dma_data_st_w_all_s1 <= 1'b0;
    end else begin
      if (tad_safe_w_own) begin
        tad_dma_data_w_valid_s1 <= 1'b0;
      end else if (tad_dma_data_w_send) begin
        tad_dma_data_w_valid_s1 <= 1'b1;
        tad_dma_data_w_last_s1  <= tad_dma_data_wq_pop;
      end else if (m_axi_wready) begin
        tad_dma_data_w_valid_s1 <= 1'b0;
      end
      tad_dma_data_alm_s1   <= (tad_dma_data_w_send || tad_dma_data_st_drop) && tad_dma_data_w_res_fail;
      tad_dma_data_st_w_all_s1 <= tad_dma_data_st_drop && tad_dma_data_w_res_all;
      tad_dma_data_ev_rd_s1 <= tad_dma_data_r_beat && !tad_dma_data_r_desc;
      tad_dma_data_ev_wr_s1 <= m_axi_wvalid && m_axi_wready;
    end
  end

  always @(posedge clk) begin
    if (tad_dma_data_w_send) begin
      tad_dma_data_w_data_s1 <= tad_dma_data_w_head[TAD_AXI_DW-1:0];
    end
  end

  assign m_axi_wdata = tad_dma_data_w_data_s1;
  assign m_axi_wstrb = 16'hffff;
  assign m_axi_wlast = tad_dma_data_w_last_s1;
  assign m_axi_wvalid = tad_dma_data_w_valid_s1;

  assign tad_dma_data_w_idle = (tad_dma_data_w_count == {W_COUNT_BITS{1'b0}}) && tad_dma_data_wq_empty && !tad_dma_data_w_valid_s1
                             && (tad_dma_data_w_inflight == {W_COUNT_BITS{1'b0}}) && !tad_dma_data_seq_active
                             && tad_dma_data_seq_empty && !tad_dma_data_st_pending;

  assign tad_dma_ev_rd_beat = tad_dma_data_ev_rd_s1;
  assign tad_dma_ev_wr_beat = tad_dma_data_ev_wr_s1;
  assign tad_dma_alm_transport = tad_dma_data_alm_s1;
  assign tad_dma_st_w_all = tad_dma_data_st_w_all_s1;

endmodule
