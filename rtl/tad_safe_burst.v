// Burst tracker at m_axi. It counts accepted bursts, write beats and
// responses from the handshakes alone, independent of the DMA. In the fatal
// state it blocks new addresses, sends the missing write beats with zero
// strobes, accepts every read beat and write response, and then reports that
// nothing is left in flight, so the engine can be reset on its own.
module tad_safe_burst (
    clk,
    rst_n,
    tad_safe_fatal,
    tad_dma_axi_awvalid,
    tad_safe_axi_awready,
    tad_dma_axi_wdata,
    tad_dma_axi_wstrb,
    tad_dma_axi_wlast,
    tad_dma_axi_wvalid,
    tad_safe_axi_wready,
    tad_safe_w_own,
    tad_dma_axi_bready,
    tad_dma_axi_arvalid,
    tad_safe_axi_arready,
    tad_dma_axi_rready,
    m_axi_awlen,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    tad_dma_idle,
    tad_safe_dma_idle,
    tad_safe_burst_mismatch,
    tad_safe_drained
);

  `include "tad_defs.vh"

  localparam LEN_DEPTH = TAD_AXI_WR_OUTST;
  localparam LEN_COUNT_BITS = $clog2(LEN_DEPTH + 1);
  localparam WBEAT_BITS = 10;
  localparam B_BITS = 4;
  localparam R_BITS = 5;
  localparam [WBEAT_BITS-1:0] WBEAT_MAX = {WBEAT_BITS{1'b1}};
  localparam [B_BITS-1:0] B_MAX = {B_BITS{1'b1}};
  localparam [R_BITS-1:0] R_MAX = {R_BITS{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire tad_safe_fatal;
  // DMA side
  input wire tad_dma_axi_awvalid;
  output wire tad_safe_axi_awready;
  input wire [TAD_AXI_DW-1:0] tad_dma_axi_wdata;
  input wire [TAD_AXI_DW/8-1:0] tad_dma_axi_wstrb;
  input wire tad_dma_axi_wlast;
  input wire tad_dma_axi_wvalid;
  output wire tad_safe_axi_wready;
  output wire tad_safe_w_own;
  input wire tad_dma_axi_bready;
  input wire tad_dma_axi_arvalid;
  output wire tad_safe_axi_arready;
  input wire tad_dma_axi_rready;
  // port side
  input wire [7:0] m_axi_awlen;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [TAD_AXI_DW-1:0] m_axi_wdata;
  output wire [TAD_AXI_DW/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  // status
  input wire tad_dma_idle;
  output wire tad_safe_dma_idle;
  output wire tad_safe_burst_mismatch;
  output wire tad_safe_drained;

  reg tad_safe_burst_aw_wait;
  reg tad_safe_burst_ar_wait;
  reg [WBEAT_BITS-1:0] tad_safe_burst_wbeats;
  reg [B_BITS-1:0] tad_safe_burst_b_owed;
  reg [R_BITS-1:0] tad_safe_burst_r_owed;
  reg tad_safe_burst_lost;
  reg tad_safe_burst_drained_q;
  reg tad_safe_burst_mismatch_q;
  reg tad_safe_burst_w_held;

  wire tad_safe_burst_aw_allow;
  wire tad_safe_burst_ar_allow;
  wire tad_safe_burst_aw_fire;
  wire tad_safe_burst_w_fire;
  wire tad_safe_burst_b_fire;
  wire tad_safe_burst_ar_fire;
  wire tad_safe_burst_r_end;
  wire [7:0] tad_safe_burst_head_len;
  wire tad_safe_burst_len_full;
  wire tad_safe_burst_len_empty;
  wire [LEN_COUNT_BITS-1:0] tad_safe_burst_len_count_unused;
  wire [WBEAT_BITS-1:0] tad_safe_burst_head_beats;
  wire [WBEAT_BITS:0] tad_safe_burst_head_gap;
  wire tad_safe_burst_w_close;
  wire tad_safe_burst_idle;
  wire tad_safe_burst_last_due;
  wire tad_safe_burst_own_w;
  wire tad_safe_burst_w_room;

  // Address gates
  // Outside the fatal state the tracker only refuses an address it could not
  // count, which the DMA's own limits never reach. In the fatal state only an
  // address already on the bus goes on, so no valid is taken back.
  assign tad_safe_burst_aw_allow = tad_safe_fatal ? tad_safe_burst_aw_wait
                                 : (!tad_safe_burst_len_full && (tad_safe_burst_b_owed != B_MAX));
  assign tad_safe_burst_ar_allow = tad_safe_fatal ? tad_safe_burst_ar_wait
                                 : (tad_safe_burst_r_owed != R_MAX);

  assign m_axi_awvalid = tad_dma_axi_awvalid && tad_safe_burst_aw_allow;
  assign tad_safe_axi_awready = m_axi_awready && tad_safe_burst_aw_allow;
  assign m_axi_arvalid = tad_dma_axi_arvalid && tad_safe_burst_ar_allow;
  assign tad_safe_axi_arready = m_axi_arready && tad_safe_burst_ar_allow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_burst_aw_wait <= 1'b0;
      tad_safe_burst_ar_wait <= 1'b0;
    end else begin
      tad_safe_burst_aw_wait <= m_axi_awvalid && !m_axi_awready;
      tad_safe_burst_ar_wait <= m_axi_arvalid && !m_axi_arready;
    end
  end

  // Handshakes
  assign tad_safe_burst_aw_fire = m_axi_awvalid && m_axi_awready;
  assign tad_safe_burst_w_fire  = m_axi_wvalid && m_axi_wready;
  assign tad_safe_burst_b_fire  = m_axi_bvalid && m_axi_bready;
  assign tad_safe_burst_ar_fire = m_axi_arvalid && m_axi_arready;
  assign tad_safe_burst_r_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // Lengths of bursts whose write data is not complete
  tad_fifo #(
      .WIDTH(8),
      .DEPTH(LEN_DEPTH)
  ) u_len_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_safe_burst_aw_fire),
      .push_data(m_axi_awlen),
      .pop      (tad_safe_burst_w_close),
      .pop_data (tad_safe_burst_head_len),
      .full     (tad_safe_burst_len_full),
      .empty    (tad_safe_burst_len_empty),
      .count    (tad_safe_burst_len_count_unused)
  );

  // Write beats not yet matched to a burst. They can run ahead of the AW
  // handshake, so they are matched against burst lengths by count, and the
  // DMA's own wlast is never trusted. The port's wready only picks the result.
  assign tad_safe_burst_head_beats = {{(WBEAT_BITS - 8) {1'b0}}, tad_safe_burst_head_len} + 1'b1;
  assign tad_safe_burst_head_gap = {1'b0, tad_safe_burst_wbeats} - {{(WBEAT_BITS - 7) {1'b0}}, tad_safe_burst_head_len};
  assign tad_safe_burst_w_close = !tad_safe_burst_len_empty && (tad_safe_burst_w_fire ? (!tad_safe_burst_head_gap[WBEAT_BITS] && (tad_safe_burst_wbeats != WBEAT_MAX)) : (tad_safe_burst_wbeats >= tad_safe_burst_head_beats));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_burst_wbeats <= {WBEAT_BITS{1'b0}};
    end else if (tad_safe_burst_w_close) begin
      tad_safe_burst_wbeats <= tad_safe_burst_w_fire ? tad_safe_burst_head_gap[WBEAT_BITS-1:0] : tad_safe_burst_head_gap[WBEAT_BITS-1:0] - 1'b1;
    end else if (tad_safe_burst_w_fire) begin
      tad_safe_burst_wbeats <= tad_safe_burst_wbeats + 1'b1;
    end
  end

  // Responses owed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_burst_b_owed <= {B_BITS{1'b0}};
      tad_safe_burst_r_owed <= {R_BITS{1'b0}};
    end else begin
      tad_safe_burst_b_owed <= tad_safe_burst_b_owed + {{(B_BITS - 1) {1'b0}}, tad_safe_burst_aw_fire}
                             - {{(B_BITS - 1) {1'b0}}, tad_safe_burst_b_fire};
      tad_safe_burst_r_owed <= tad_safe_burst_r_owed + {{(R_BITS - 1) {1'b0}}, tad_safe_burst_ar_fire}
                             - {{(R_BITS - 1) {1'b0}}, tad_safe_burst_r_end};
    end
  end

  // A response with none owed or a runaway beat count means the counts no
  // longer describe the bus, and the tracker then never reports drained.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_burst_lost <= 1'b0;
    end else if ((tad_safe_burst_b_fire && (tad_safe_burst_b_owed == {B_BITS{1'b0}}) && !tad_safe_burst_aw_fire)
                 || (tad_safe_burst_r_end && (tad_safe_burst_r_owed == {R_BITS{1'b0}}) && !tad_safe_burst_ar_fire)
                 || (tad_safe_burst_w_fire && (tad_safe_burst_wbeats == WBEAT_MAX))) begin
      tad_safe_burst_lost <= 1'b1;
    end
  end

  // The DMA's wlast must fall on the last beat by our count. This catches a
  // slip of the write beat counter in the DMA data path, which the lockstep
  // of the DMA control does not see. Beats sent before their AW is accepted
  // cannot be checked.
  assign tad_safe_burst_last_due = (tad_safe_burst_wbeats + 1'b1 == tad_safe_burst_head_beats);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_burst_mismatch_q <= 1'b0;
    end else begin
      tad_safe_burst_mismatch_q <= tad_safe_burst_w_fire && !tad_safe_fatal && !tad_safe_burst_len_empty
                                 && (tad_dma_axi_wlast != tad_safe_burst_last_due);
    end
  end

  assign tad_safe_burst_mismatch = tad_safe_burst_mismatch_q;

  // A write beat goes out only into a burst whose address is accepted or on
  // the bus. This holds back the surplus beats of a DMA that lost count, so
  // they never wait at the port for an address that will not come.
  assign tad_safe_burst_w_room = !tad_safe_burst_len_empty
                               || (m_axi_awvalid && ({2'b00, m_axi_awlen} >= tad_safe_burst_wbeats));

  // Write channel, taken over in the fatal state. A DMA beat already on the
  // bus keeps the channel until it is taken, so no W beat changes before
  // its handshake. Once we own the channel the DMA drops any beat it still
  // holds, because that beat was never on the bus.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_burst_w_held <= 1'b0;
    end else if (!tad_safe_fatal) begin
      tad_safe_burst_w_held <= m_axi_wvalid && !m_axi_wready;
    end else if (m_axi_wready) begin
      tad_safe_burst_w_held <= 1'b0;
    end
  end

  assign tad_safe_burst_own_w = tad_safe_fatal && !tad_safe_burst_w_held;
  assign m_axi_wvalid = tad_safe_burst_own_w
      ? (!tad_safe_burst_len_empty && (tad_safe_burst_wbeats < tad_safe_burst_head_beats))
      : (tad_dma_axi_wvalid && tad_safe_burst_w_room);
  assign m_axi_wdata = tad_safe_burst_own_w ? {TAD_AXI_DW{1'b0}} : tad_dma_axi_wdata;
  assign m_axi_wstrb = tad_safe_burst_own_w ? {(TAD_AXI_DW / 8) {1'b0}} : tad_dma_axi_wstrb;
  assign m_axi_wlast = (tad_safe_burst_own_w || !tad_safe_burst_len_empty) ? tad_safe_burst_last_due
                                                                            : tad_dma_axi_wlast;
  assign tad_safe_axi_wready = m_axi_wready && !tad_safe_burst_own_w && tad_safe_burst_w_room;
  assign tad_safe_w_own = tad_safe_burst_own_w;

  // Responses
  assign m_axi_bready = tad_safe_fatal || tad_dma_axi_bready;
  assign m_axi_rready = tad_safe_fatal || tad_dma_axi_rready;

  // The DMA counts as idle only once the bus is quiet too, so an abort does
  // not end while write beats it sent wait for an address that never comes.
  assign tad_safe_dma_idle = tad_dma_idle && tad_safe_burst_idle;

  // Drained
  assign tad_safe_burst_idle = tad_safe_burst_len_empty && (tad_safe_burst_wbeats == {WBEAT_BITS{1'b0}})
                             && (tad_safe_burst_b_owed == {B_BITS{1'b0}}) && (tad_safe_burst_r_owed == {R_BITS{1'b0}})
                             && !tad_safe_burst_aw_wait && !tad_safe_burst_ar_wait && !tad_safe_burst_lost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_burst_drained_q <= 1'b0;
    end else begin
      tad_safe_burst_drained_q <= tad_safe_fatal && tad_safe_burst_idle;
    end
  end

  assign tad_safe_drained = tad_safe_burst_drained_q;

endmodule
