// Burst tracker in the fatal state
module tad_burst_fv (
    input logic clk,
    input logic rst_n
);

  `include "tad_defs.vh"

  // free inputs
  logic tad_safe_fatal;
  logic tad_dma_axi_awvalid;
  logic [TAD_AXI_DW-1:0] tad_dma_axi_wdata;
  logic [TAD_AXI_DW/8-1:0] tad_dma_axi_wstrb;
  logic tad_dma_axi_wlast;
  logic tad_dma_axi_wvalid;
  logic tad_dma_axi_bready;
  logic tad_dma_axi_arvalid;
  logic tad_dma_axi_rready;
  logic [7:0] m_axi_awlen;
  logic m_axi_awready;
  logic m_axi_wready;
  logic m_axi_bvalid;
  logic m_axi_arready;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic tad_dma_idle;

  // outputs
  logic tad_safe_axi_awready;
  logic tad_safe_axi_wready;
  logic tad_safe_w_own;
  logic tad_safe_axi_arready;
  logic m_axi_awvalid;
  logic [TAD_AXI_DW-1:0] m_axi_wdata;
  logic [TAD_AXI_DW/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic tad_safe_dma_idle;
  logic tad_safe_burst_mismatch;
  logic tad_safe_drained;

  logic started;
  logic past_valid = 1'b0;
  logic signed [11:0] w_owed;
  logic [4:0] b_owed;
  logic [5:0] r_owed;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_end;
  logic [11:0] fifo_beats;

  tad_safe_burst u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_dma_axi_awvalid(tad_dma_axi_awvalid),
      .tad_safe_axi_awready(tad_safe_axi_awready),
      .tad_dma_axi_wdata(tad_dma_axi_wdata),
      .tad_dma_axi_wstrb(tad_dma_axi_wstrb),
      .tad_dma_axi_wlast(tad_dma_axi_wlast),
      .tad_dma_axi_wvalid(tad_dma_axi_wvalid),
      .tad_safe_axi_wready(tad_safe_axi_wready),
      .tad_safe_w_own(tad_safe_w_own),
      .tad_dma_axi_bready(tad_dma_axi_bready),
      .tad_dma_axi_arvalid(tad_dma_axi_arvalid),
      .tad_safe_axi_arready(tad_safe_axi_arready),
      .tad_dma_axi_rready(tad_dma_axi_rready),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .tad_dma_idle(tad_dma_idle),
      .tad_safe_dma_idle(tad_safe_dma_idle),
      .tad_safe_burst_mismatch(tad_safe_burst_mismatch),
      .tad_safe_drained(tad_safe_drained)
  );

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  // Beats of the bursts in the tracker's length FIFO
  always @(*) begin
    fifo_beats = 12'd0;
    for (int entry = 0; entry < TAD_AXI_WR_OUTST; entry++) begin
      if (entry < u_burst.u_len_fifo.tad_fifo_count) begin
        fifo_beats = fifo_beats + {4'd0, u_burst.u_len_fifo.tad_fifo_mem[(u_burst.u_len_fifo.tad_fifo_rd_ptr + entry) % TAD_AXI_WR_OUTST]} + 12'd1;
      end
    end
  end

  // Bus count of our own
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      w_owed <= 12'sd0;
      b_owed <= 5'd0;
      r_owed <= 6'd0;
    end else begin
      started <= 1'b1;
      w_owed <= w_owed + (aw_fire ? $signed({4'd0, m_axi_awlen}) + 12'sd1 : 12'sd0) - (w_fire ? 12'sd1 : 12'sd0);
      b_owed <= b_owed + {4'd0, aw_fire} - {4'd0, b_fire};
      r_owed <= r_owed + {5'd0, ar_fire} - {5'd0, r_end};
    end
  end

  // Environment
  // One reset in the first cycle. A later reset clears the tracker and our count alike.
  always @(*) begin
    assume (rst_n == past_valid);
  end

  always @(posedge clk) begin
    // The engine stays fatal until reset
    if (started && $past(tad_safe_fatal)) begin
      assume (tad_safe_fatal);
    end

    // DMA bursts are 32 beats at most and keep their valids until taken
    assume (m_axi_awlen < 8'd32);
    if (started && $past(tad_dma_axi_awvalid && !tad_safe_axi_awready)) begin
      assume (tad_dma_axi_awvalid && (m_axi_awlen == $past(m_axi_awlen)));
    end
    if (started && $past(tad_dma_axi_arvalid && !tad_safe_axi_arready)) begin
      assume (tad_dma_axi_arvalid);
    end
    if (started && $past(tad_dma_axi_wvalid && !tad_safe_axi_wready && !tad_safe_w_own)) begin
      assume (tad_dma_axi_wvalid);
    end

    // A DMA write beat belongs to a burst whose address is accepted or presented
    if (tad_dma_axi_wvalid && (w_owed <= 12'sd0)) begin
      assume (tad_dma_axi_awvalid && (-w_owed <= $signed({4'd0, m_axi_awlen})));
    end

    // The DMA keeps within the outstanding limits of the specification
    assume (!(tad_dma_axi_awvalid && (b_owed >= TAD_AXI_WR_OUTST)));
    assume (!(tad_dma_axi_arvalid && (r_owed >= TAD_AXI_RD_OUTST)));

    // The slave answers only bursts that were accepted
    assume (!(m_axi_bvalid && (b_owed == 5'd0)));
    assume (!(m_axi_rvalid && (r_owed == 6'd0)));
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && started) begin
      // every read beat and write response is taken
      if (tad_safe_fatal) begin
        assert (m_axi_bready && m_axi_rready);
      end

      // no new address, and one already on the bus stays until taken
      if (tad_safe_fatal && m_axi_awvalid) begin
        assert ($past(m_axi_awvalid && !m_axi_awready));
      end
      if (tad_safe_fatal && m_axi_arvalid) begin
        assert ($past(m_axi_arvalid && !m_axi_arready));
      end
      if ($past(tad_safe_fatal && m_axi_awvalid && !m_axi_awready)) begin
        assert (m_axi_awvalid);
      end
      if ($past(tad_safe_fatal && m_axi_arvalid && !m_axi_arready)) begin
        assert (m_axi_arvalid);
      end

      // the missing beats of accepted bursts are offered, with no strobe once the tracker sends them
      if (tad_safe_fatal && (w_owed > 12'sd0)) begin
        assert (m_axi_wvalid);
      end
      if (tad_safe_fatal && m_axi_wvalid) begin
        assert ((w_owed > 12'sd0) || $past(m_axi_wvalid && !m_axi_wready));
      end
      if (tad_safe_fatal && m_axi_wvalid && !$past(m_axi_wvalid && !m_axi_wready)) begin
        assert (m_axi_wstrb == '0);
      end

      // the DMA may drop its beat only while we own W, which never happens
      // to a beat that the port shows and has not taken
      if (tad_safe_w_own) begin
        assert (tad_safe_fatal);
      end
      if ($past(tad_dma_axi_wvalid && m_axi_wvalid && !m_axi_wready && !tad_safe_w_own)) begin
        assert (!tad_safe_w_own);
      end

      // Strengthening for the induction: the tracker's counts agree with ours
      assert (u_burst.tad_safe_burst_b_owed == b_owed[3:0]);
      assert (b_owed <= TAD_AXI_WR_OUTST);
      assert (u_burst.tad_safe_burst_r_owed == r_owed[4:0]);
      assert (r_owed <= TAD_AXI_RD_OUTST);
      assert (!u_burst.tad_safe_burst_lost);
      assert (u_burst.u_len_fifo.tad_fifo_count <= TAD_AXI_WR_OUTST);
      assert (u_burst.u_len_fifo.tad_fifo_wr_ptr
              == 3'((u_burst.u_len_fifo.tad_fifo_rd_ptr + u_burst.u_len_fifo.tad_fifo_count) % TAD_AXI_WR_OUTST));
      for (int entry = 0; entry < TAD_AXI_WR_OUTST; entry++) begin
        if (entry < u_burst.u_len_fifo.tad_fifo_count) begin
          assert (u_burst.u_len_fifo.tad_fifo_mem[(u_burst.u_len_fifo.tad_fifo_rd_ptr + entry) % TAD_AXI_WR_OUTST] < 8'd32);
        end
      end
      assert (w_owed == $signed(fifo_beats) - $signed({2'd0, u_burst.tad_safe_burst_wbeats}));
      if (u_burst.u_len_fifo.tad_fifo_count > 1) begin
        assert (u_burst.tad_safe_burst_wbeats < u_burst.tad_safe_burst_head_beats);
      end
      if (u_burst.u_len_fifo.tad_fifo_count == 1) begin
        assert (u_burst.tad_safe_burst_wbeats <= u_burst.tad_safe_burst_head_beats);
      end
      if ((u_burst.u_len_fifo.tad_fifo_count == 0) && (u_burst.tad_safe_burst_wbeats != 10'd0)) begin
        assert (u_burst.tad_safe_burst_aw_wait && ({2'd0, m_axi_awlen} + 10'd1 >= u_burst.tad_safe_burst_wbeats));
      end
      if (u_burst.tad_safe_burst_aw_wait) begin
        assert (tad_dma_axi_awvalid && (u_burst.u_len_fifo.tad_fifo_count < TAD_AXI_WR_OUTST) && (b_owed < TAD_AXI_WR_OUTST));
      end
      if (u_burst.tad_safe_burst_ar_wait) begin
        assert (tad_dma_axi_arvalid);
      end
      if (u_burst.tad_safe_burst_w_held) begin
        assert (tad_dma_axi_wvalid && m_axi_wvalid);
      end

      // drained exactly when nothing is in flight
      if (tad_safe_drained) begin
        assert ((w_owed == 12'sd0) && (b_owed == 5'd0) && (r_owed == 6'd0) && !m_axi_awvalid && !m_axi_arvalid);
      end
      if ($past(tad_safe_fatal) && $past(w_owed == 12'sd0) && $past(b_owed == 5'd0) && $past(r_owed == 6'd0)
          && $past(!m_axi_awvalid && !m_axi_arvalid)
          && !$past(m_axi_awvalid && !m_axi_awready, 2) && !$past(m_axi_arvalid && !m_axi_arready, 2)) begin
        assert (tad_safe_drained);
      end
    end
  end

endmodule
