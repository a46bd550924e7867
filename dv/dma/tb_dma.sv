// Unit testbench of tad_dma
module tb_dma;

  `include "tad_defs.vh"

  localparam int SPM_BEATS = 1 << TAD_SPM_BEAT_AW;
  localparam int WATCHDOG = 4_000_000;
  localparam logic [39:0] RD_BASE = 40'h01_0000_0000;
  localparam logic [39:0] WR_BASE = 40'h02_0000_0000;

  typedef struct packed {
    logic [39:0] dram;
    logic [19:0] spm;
    logic [19:0] len;
    logic [15:0] lines;
    logic [15:0] planes;
    logic [31:0] dram_lstride;
    logic [31:0] dram_pstride;
    logic [19:0] spm_lstride;
    logic [19:0] spm_pstride;
  } xfer_t;

  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
  } burst_t;

  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
    logic [63:0] due;
  } rd_burst_t;

  typedef struct packed {
    logic [1:0]  resp;
    logic [39:0] err_addr;
    logic        done;
  } expect_t;

  typedef struct packed {
    logic [127:0] data;
    logic [1:0]   resp;
    logic         last;
  } df_beat_t;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Design ports
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [3:0] m_axi_rid = '0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;
  logic tad_cmd_rd_valid = 1'b0;
  logic tad_dma_rd_ready;
  xfer_t rd_cmd = '0;
  logic tad_dma_rd_done;
  logic [1:0] tad_dma_rd_resp;
  logic [39:0] tad_dma_rd_err_addr;
  logic tad_cmd_wr_valid = 1'b0;
  logic tad_dma_wr_ready;
  xfer_t wr_cmd = '0;
  logic tad_dma_wr_done;
  logic [1:0] tad_dma_wr_resp;
  logic [39:0] tad_dma_wr_err_addr;
  logic tad_cmd_df_valid = 1'b0;
  logic tad_dma_df_ready;
  logic [39:0] tad_cmd_df_addr = '0;
  logic tad_dma_df_beat_valid;
  logic [127:0] tad_dma_df_beat;
  logic tad_dma_df_beat_last;
  logic [1:0] tad_dma_df_resp;
  logic tad_cmd_dma_abort = 1'b0;
  logic tad_dma_idle;
  logic tad_dma_spm_req;
  logic tad_dma_spm_we;
  logic [TAD_SPM_BEAT_AW-1:0] tad_dma_spm_addr;
  logic [127:0] tad_dma_spm_wdata;
  logic [7:0] tad_dma_spm_wres;
  logic tad_spm_dma_gnt;
  logic tad_spm_dma_rvalid = 1'b0;
  logic [127:0] tad_spm_dma_rdata = '0;
  logic [7:0] tad_spm_dma_rres = '0;
  logic tad_spm_dma_rerr = 1'b0;
  logic tad_dma_ev_rd_beat;
  logic tad_dma_ev_wr_beat;
  logic tad_dma_alm_transport;

  tad_dma u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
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
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .tad_cmd_rd_valid       (tad_cmd_rd_valid),
      .tad_dma_rd_ready       (tad_dma_rd_ready),
      .tad_cmd_rd_dram        (rd_cmd.dram),
      .tad_cmd_rd_spm         (rd_cmd.spm),
      .tad_cmd_rd_len         (rd_cmd.len),
      .tad_cmd_rd_lines       (rd_cmd.lines),
      .tad_cmd_rd_planes      (rd_cmd.planes),
      .tad_cmd_rd_dram_lstride(rd_cmd.dram_lstride),
      .tad_cmd_rd_dram_pstride(rd_cmd.dram_pstride),
      .tad_cmd_rd_spm_lstride (rd_cmd.spm_lstride),
      .tad_cmd_rd_spm_pstride (rd_cmd.spm_pstride),
      .tad_dma_rd_done        (tad_dma_rd_done),
      .tad_dma_rd_resp        (tad_dma_rd_resp),
      .tad_dma_rd_err_addr    (tad_dma_rd_err_addr),
      .tad_cmd_wr_valid       (tad_cmd_wr_valid),
      .tad_dma_wr_ready       (tad_dma_wr_ready),
      .tad_cmd_wr_dram        (wr_cmd.dram),
      .tad_cmd_wr_spm         (wr_cmd.spm),
      .tad_cmd_wr_len         (wr_cmd.len),
      .tad_cmd_wr_lines       (wr_cmd.lines),
      .tad_cmd_wr_planes      (wr_cmd.planes),
      .tad_cmd_wr_dram_lstride(wr_cmd.dram_lstride),
      .tad_cmd_wr_dram_pstride(wr_cmd.dram_pstride),
      .tad_cmd_wr_spm_lstride (wr_cmd.spm_lstride),
      .tad_cmd_wr_spm_pstride (wr_cmd.spm_pstride),
      .tad_dma_wr_done        (tad_dma_wr_done),
      .tad_dma_wr_resp        (tad_dma_wr_resp),
      .tad_dma_wr_err_addr    (tad_dma_wr_err_addr),
      .tad_cmd_df_valid       (tad_cmd_df_valid),
      .tad_dma_df_ready       (tad_dma_df_ready),
      .tad_cmd_df_addr        (tad_cmd_df_addr),
      .tad_dma_df_beat_valid  (tad_dma_df_beat_valid),
      .tad_dma_df_beat        (tad_dma_df_beat),
      .tad_dma_df_beat_last   (tad_dma_df_beat_last),
      .tad_dma_df_resp        (tad_dma_df_resp),
      .tad_cmd_dma_abort      (tad_cmd_dma_abort),
      .tad_safe_fatal         (1'b0),
      .tad_safe_w_own         (1'b0),
      .tad_dma_idle           (tad_dma_idle),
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
      .tad_res_st_dma_go      (1'b0),
      .tad_res_st_dma_step    (1'b0),
      .tad_dma_st_w_all       ()
  );

  // Scoreboard
  int checks = 0;
  int errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_dma: %s", what);
    end
  endfunction

  // Mod-3 residue of a beat, one 2-bit code per 32-bit word
  function automatic logic [7:0] residues(input logic [127:0] data);
    logic [7:0] res;
    for (int i = 0; i < 4; i++) res[2*i+:2] = 2'(data[32*i+:32] % 32'd3);
    return res;
  endfunction

  // Knobs
  int latency = 20;
  int stall_pct = 0;
  int gnt_hold_pct = 0;
  bit interleave = 1'b0;
  int inject_rres = 0;
  int wready_stall_pct = -1;

  // Error ranges of the memory, byte addresses [lo, hi)
  longint err_lo[4];
  longint err_hi[4];
  logic [1:0] err_resp[4];
  bit err_write[4];
  bit err_on[4];

  function automatic logic [1:0] resp_at(input longint addr, input bit write);
    for (int i = 0; i < 4; i++) begin
      if (err_on[i] && err_write[i] == write && addr >= err_lo[i] && addr < err_hi[i])
        return err_resp[i];
    end
    return TAD_RESP_OKAY;
  endfunction

  function automatic void clear_errors();
    for (int i = 0; i < 4; i++) err_on[i] = 1'b0;
  endfunction

  // Memory contents, keyed by beat address, with a fill pattern where unwritten
  logic [127:0] mem[longint];
  logic [127:0] ref_mem[longint];

  function automatic logic [127:0] fill_beat(input longint beat);
    logic [63:0] h;
    h = 64'(beat) * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    h = h ^ (h >> 31);
    return {h * 64'd3 + 64'd7, h};
  endfunction

  function automatic logic [127:0] mem_read(input longint beat);
    return mem.exists(beat) ? mem[beat] : fill_beat(beat);
  endfunction

  function automatic logic [127:0] ref_mem_read(input longint beat);
    return ref_mem.exists(beat) ? ref_mem[beat] : fill_beat(beat);
  endfunction

  // Scratchpad contents
  logic [127:0] spm[SPM_BEATS];
  logic [127:0] ref_spm[SPM_BEATS];

  // Bus records
  int rd_outstanding = 0;
  int wr_outstanding = 0;
  int rd_outstanding_max = 0;
  int wr_outstanding_max = 0;
  int burst_hist[33];
  longint err_cycle = -1;
  int late_bursts = 0;
  longint r_first = -1;
  longint r_last = -1;
  longint r_count = 0;
  longint w_first = -1;
  longint w_last = -1;
  longint w_count = 0;
  int alarms = 0;
  longint r_total = 0;
  longint w_total = 0;
  longint ev_rd_total = 0;
  longint ev_wr_total = 0;
  int alarms_expected = 0;

  burst_t exp_ar[$];
  burst_t exp_aw[$];
  bit check_bursts = 1'b1;

  // AXI read side
  rd_burst_t rq_data[$];
  rd_burst_t rq_desc[$];
  int r_beat_data = 0;
  int r_beat_desc = 0;
  bit ar_seen_valid = 1'b0;
  bit aw_seen_valid = 1'b0;

  function automatic void note_burst(input logic [39:0] addr, input logic [7:0] len,
                                     input logic [2:0] size, input logic [1:0] burst,
                                     input string chan);
    check(len <= 8'd31, $sformatf("%s burst of %0d beats", chan, len + 1));
    check(size == 3'd4 && burst == 2'b01, $sformatf("%s size %0d burst %0d", chan, size, burst));
    check((addr[11:0] + (int'(len) + 1) * 16) <= 4096, $sformatf(
          "%s burst at %h crosses 4 KiB", chan, addr));
    check(addr[3:0] == 4'd0, $sformatf("%s address %h not beat aligned", chan, addr));
    if (len <= 8'd31) burst_hist[len+1]++;
  endfunction

  // An AW may only go out once the scratchpad has granted every beat of it
  longint aw_beats_total = 0;
  longint spm_read_grants = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid && !aw_seen_valid) begin
        aw_beats_total += longint'(m_axi_awlen) + 1;
        check(aw_beats_total <= spm_read_grants, $sformatf(
              "AW at %h before its data was granted (%0d beats announced, %0d granted)",
              m_axi_awaddr,
              aw_beats_total,
              spm_read_grants
              ));
      end
      if (tad_spm_dma_gnt && !tad_dma_spm_we) spm_read_grants++;
      // New AR or AW presented after an error is a late burst
      if (m_axi_arvalid && !ar_seen_valid && m_axi_arid == TAD_ARID_DATA && err_cycle >= 0 && cycle > err_cycle + 1
          && !tad_cmd_dma_abort) begin
        late_bursts++;
      end
      if (m_axi_awvalid && !aw_seen_valid && err_cycle >= 0 && cycle > err_cycle + 1 && !tad_cmd_dma_abort) begin
        late_bursts++;
      end
      ar_seen_valid <= m_axi_arvalid && !m_axi_arready;
      aw_seen_valid <= m_axi_awvalid && !m_axi_awready;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
    end else begin
      // AR
      if (m_axi_arvalid && m_axi_arready) begin
        rd_burst_t b;
        note_burst(m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, "AR");
        b.addr = m_axi_araddr;
        b.len  = m_axi_arlen;
        b.due  = 64'(cycle + latency);
        if (m_axi_arid == TAD_ARID_DESC) begin
          check(m_axi_arlen == 8'd7, "descriptor fetch is not 8 beats");
          rq_desc.push_back(b);
        end else begin
          check(m_axi_arid == TAD_ARID_DATA, $sformatf("unexpected ARID %0d", m_axi_arid));
          rq_data.push_back(b);
          if (check_bursts) begin
            if (exp_ar.size() == 0) begin
              check(1'b0, $sformatf("AR at %h with no burst expected", m_axi_araddr));
            end else begin
              check(exp_ar[0].addr == m_axi_araddr && exp_ar[0].len == m_axi_arlen, $sformatf(
                    "AR %h len %0d, expected %h len %0d",
                    m_axi_araddr,
                    m_axi_arlen,
                    exp_ar[0].addr,
                    exp_ar[0].len
                    ));
              void'(exp_ar.pop_front());
            end
          end
        end
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
        check(rd_outstanding <= TAD_AXI_RD_OUTST, $sformatf("%0d reads outstanding", rd_outstanding
              ));
      end
      m_axi_arready <= ($urandom_range(99) >= stall_pct);

      // R
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rid == TAD_ARID_DESC) begin
          if (m_axi_rlast) begin
            void'(rq_desc.pop_front());
            r_beat_desc = 0;
          end else begin
            r_beat_desc++;
          end
        end else begin
          if (m_axi_rresp != TAD_RESP_OKAY && err_cycle < 0) err_cycle = cycle;
          if (r_first < 0) r_first = cycle;
          r_last = cycle;
          r_count++;
          r_total++;
          if (m_axi_rlast) begin
            void'(rq_data.pop_front());
            r_beat_data = 0;
          end else begin
            r_beat_data++;
          end
        end
        if (m_axi_rlast) rd_outstanding--;
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        bit data_ok;
        bit desc_ok;
        bit pick_desc;
        rd_burst_t b;
        int beat;
        data_ok = rq_data.size() > 0 && rq_data[0].due <= 64'(cycle);
        desc_ok = rq_desc.size() > 0 && rq_desc[0].due <= 64'(cycle);
        if ((data_ok || desc_ok) && ($urandom_range(99) >= stall_pct)) begin
          // Without interleaving a burst runs to its end before the other ID
          if (data_ok && desc_ok) begin
            if (interleave) pick_desc = 1'($urandom_range(1));
            else pick_desc = (r_beat_desc != 0) || (r_beat_data == 0);
          end else begin
            pick_desc = desc_ok;
          end
          b = pick_desc ? rq_desc[0] : rq_data[0];
          beat = pick_desc ? r_beat_desc : r_beat_data;
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= pick_desc ? TAD_ARID_DESC : TAD_ARID_DATA;
          m_axi_rdata  <= mem_read(longint'(b.addr >> 4) + beat);
          m_axi_rresp  <= resp_at(longint'(b.addr) + 16 * beat, 1'b0);
          m_axi_rlast  <= (beat == int'(b.len));
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // AXI write side; W may arrive ahead of its AW
  burst_t awq[$];
  logic [128:0] wq[$];
  int w_index = 0;
  logic [1:0] w_worst = TAD_RESP_OKAY;
  logic [65:0] bq[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t b;
        note_burst(m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, "AW");
        check(m_axi_awid == TAD_AWID_DATA, "unexpected AWID");
        b.addr = m_axi_awaddr;
        b.len  = m_axi_awlen;
        awq.push_back(b);
        if (check_bursts) begin
          if (exp_aw.size() == 0) begin
            check(1'b0, $sformatf("AW at %h with no burst expected", m_axi_awaddr));
          end else begin
            check(exp_aw[0] == b, $sformatf(
                  "AW %h len %0d, expected %h len %0d",
                  m_axi_awaddr,
                  m_axi_awlen,
                  exp_aw[0].addr,
                  exp_aw[0].len
                  ));
            void'(exp_aw.pop_front());
          end
        end
        wr_outstanding++;
        if (wr_outstanding > wr_outstanding_max) wr_outstanding_max = wr_outstanding;
        check(wr_outstanding <= TAD_AXI_WR_OUTST, $sformatf("%0d writes outstanding", wr_outstanding
              ));
      end
      if (m_axi_wvalid && m_axi_wready) begin
        check(m_axi_wstrb == 16'hffff, "partial write strobe");
        wq.push_back({m_axi_wlast, m_axi_wdata});
        if (w_first < 0) w_first = cycle;
        w_last = cycle;
        w_count++;
        w_total++;
      end
      while (awq.size() > 0 && wq.size() > 0) begin
        logic [128:0] beat;
        longint addr;
        logic [1:0] resp;
        beat = wq.pop_front();
        addr = longint'(awq[0].addr) + 16 * w_index;
        resp = resp_at(addr, 1'b1);
        check(beat[128] == (w_index == int'(awq[0].len)), $sformatf(
              "WLAST wrong on beat %0d of AW %h", w_index, awq[0].addr));
        if (resp == TAD_RESP_OKAY) mem[addr>>4] = beat[127:0];
        if (resp > w_worst) w_worst = resp;
        if (w_index == int'(awq[0].len)) begin
          bq.push_back({64'(cycle + latency), w_worst});
          void'(awq.pop_front());
          w_index = 0;
          w_worst = TAD_RESP_OKAY;
        end else begin
          w_index++;
        end
      end
      m_axi_awready <= ($urandom_range(99) >= stall_pct);
      m_axi_wready <= ($urandom_range(99) >= (wready_stall_pct < 0 ? stall_pct : wready_stall_pct));

      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != TAD_RESP_OKAY && err_cycle < 0) err_cycle = cycle;
        wr_outstanding--;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        if (bq.size() > 0 && bq[0][65:2] <= 64'(cycle) && ($urandom_range(99) >= stall_pct)) begin
          logic [65:0] b;
          b = bq.pop_front();
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= b[1:0];
          m_axi_bid    <= TAD_AWID_DATA;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

  // Scratchpad port: grant may be withheld, reads return 4 cycles after the grant
  logic gnt_enable = 1'b1;
  logic [3:0] spm_rd_valid = '0;
  logic [127:0] spm_rd_data[4];
  logic held_req = 1'b0;
  logic held_we;
  logic [TAD_SPM_BEAT_AW-1:0] held_addr;

  assign tad_spm_dma_gnt = tad_dma_spm_req && gnt_enable;

  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_enable <= 1'b1;
      spm_rd_valid <= '0;
      tad_spm_dma_rvalid <= 1'b0;
      held_req <= 1'b0;
    end else begin
      if (held_req) begin
        check(tad_dma_spm_req && tad_dma_spm_we == held_we && tad_dma_spm_addr == held_addr,
              "scratchpad request changed before its grant");
      end
      held_req  <= tad_dma_spm_req && !tad_spm_dma_gnt;
      held_we   <= tad_dma_spm_we;
      held_addr <= tad_dma_spm_addr;
      if (tad_spm_dma_gnt && tad_dma_spm_we) begin
        check(tad_dma_spm_wres == residues(tad_dma_spm_wdata), $sformatf(
              "write residue %h for data %h", tad_dma_spm_wres, tad_dma_spm_wdata));
        spm[tad_dma_spm_addr] = tad_dma_spm_wdata;
      end
      spm_rd_valid[0] <= tad_spm_dma_gnt && !tad_dma_spm_we;
      spm_rd_data[0]  <= spm[tad_dma_spm_addr];
      for (int i = 1; i < 4; i++) begin
        spm_rd_valid[i] <= spm_rd_valid[i-1];
        spm_rd_data[i]  <= spm_rd_data[i-1];
      end
      tad_spm_dma_rvalid <= spm_rd_valid[2];
      tad_spm_dma_rdata  <= spm_rd_data[2];
      if (spm_rd_valid[2] && inject_rres > 0) begin
        tad_spm_dma_rres <= residues(spm_rd_data[2]) ^ 8'h04;
        inject_rres--;
      end else begin
        tad_spm_dma_rres <= residues(spm_rd_data[2]);
      end
      gnt_enable <= ($urandom_range(99) >= gnt_hold_pct);
      if (tad_dma_alm_transport) alarms++;
      if (tad_dma_ev_rd_beat) ev_rd_total++;
      if (tad_dma_ev_wr_beat) ev_wr_total++;
    end
  end

  // Reference burst split
  function automatic void expect_bursts(input xfer_t x, input bit write);
    longint len_beats;
    longint run;
    int lines;
    bit merged;
    len_beats = longint'(x.len) / 16;
    merged = (x.dram_lstride == 32'(x.len)) && (x.spm_lstride == x.len);
    run = merged ? len_beats * x.lines : len_beats;
    lines = merged ? 1 : int'(x.lines);
    for (int p = 0; p < int'(x.planes); p++) begin
      for (int l = 0; l < lines; l++) begin
        longint addr;
        longint left;
        addr = longint'(x.dram) + longint'(p) * x.dram_pstride + longint'(l) * x.dram_lstride;
        left = run;
        while (left > 0) begin
          longint n;
          burst_t b;
          n = 32;
          if (left < n) n = left;
          if ((4096 - addr % 4096) / 16 < n) n = (4096 - addr % 4096) / 16;
          b.addr = addr[39:0];
          b.len  = 8'(n - 1);
          if (write) exp_aw.push_back(b);
          else exp_ar.push_back(b);
          addr += n * 16;
          left -= n;
        end
      end
    end
  endfunction

  // First burst of the transfer that meets an error range
  function automatic longint first_error_burst(input xfer_t x, input bit write);
    burst_t list  [$];
    longint found;
    found = -1;
    if (write) begin
      list = exp_aw;
      exp_aw.delete();
    end else begin
      list = exp_ar;
      exp_ar.delete();
    end
    expect_bursts(x, write);
    if (write) begin
      foreach (exp_aw[i]) begin
        for (int k = 0; k <= int'(exp_aw[i].len) && found < 0; k++) begin
          if (resp_at(longint'(exp_aw[i].addr) + 16 * k, 1'b1) != TAD_RESP_OKAY)
            found = exp_aw[i].addr;
        end
      end
      exp_aw = list;
    end else begin
      foreach (exp_ar[i]) begin
        for (int k = 0; k <= int'(exp_ar[i].len) && found < 0; k++) begin
          if (resp_at(longint'(exp_ar[i].addr) + 16 * k, 1'b0) != TAD_RESP_OKAY)
            found = exp_ar[i].addr;
        end
      end
      exp_ar = list;
    end
    return found;
  endfunction

  // Reference model of a transfer
  function automatic longint spm_beat(input xfer_t x, input int p, input int l, input int b);
    return (longint'(x.spm >> 4) + longint'(p) * (x.spm_pstride >> 4) + longint'(l) * (x.spm_lstride >> 4) + b)
           % SPM_BEATS;
  endfunction

  function automatic longint dram_beat(input xfer_t x, input int p, input int l, input int b);
    return (longint'(x.dram) + longint'(p) * x.dram_pstride + longint'(l) * x.dram_lstride) / 16 + b;
  endfunction

  function automatic void model_read(input xfer_t x);
    for (int p = 0; p < int'(x.planes); p++)
    for (int l = 0; l < int'(x.lines); l++)
    for (int b = 0; b < int'(x.len >> 4); b++)
    ref_spm[spm_beat(x, p, l, b)] = ref_mem_read(dram_beat(x, p, l, b));
  endfunction

  function automatic void model_write(input xfer_t x);
    for (int p = 0; p < int'(x.planes); p++)
    for (int l = 0; l < int'(x.lines); l++)
    for (int b = 0; b < int'(x.len >> 4); b++)
    ref_mem[dram_beat(x, p, l, b)] = ref_spm[spm_beat(x, p, l, b)];
  endfunction

  // Command queues and expected completions
  xfer_t rd_queue[$];
  xfer_t wr_queue[$];
  expect_t rd_expect_queue[$];
  expect_t wr_expect_queue[$];
  expect_t rd_expect[$];
  expect_t wr_expect[$];
  logic [39:0] df_queue[$];
  df_beat_t df_expect[$];
  int rd_dones = 0;
  int wr_dones = 0;

  task automatic push_read(input xfer_t x, input expect_t e);
    rd_queue.push_back(x);
    rd_expect_queue.push_back(e);
  endtask

  task automatic push_write(input xfer_t x, input expect_t e);
    wr_queue.push_back(x);
    wr_expect_queue.push_back(e);
  endtask

  function automatic expect_t ok();
    expect_t e;
    e.resp = TAD_RESP_OKAY;
    e.err_addr = '0;
    e.done = 1'b1;
    return e;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tad_cmd_rd_valid <= 1'b0;
      tad_cmd_wr_valid <= 1'b0;
      tad_cmd_df_valid <= 1'b0;
    end else begin
      // Accepted commands enter the reference model
      if (tad_cmd_rd_valid && tad_dma_rd_ready) begin
        xfer_t x;
        x = rd_queue.pop_front();
        rd_expect.push_back(rd_expect_queue.pop_front());
        expect_bursts(x, 1'b0);
        model_read(x);
      end
      if (tad_cmd_wr_valid && tad_dma_wr_ready) begin
        xfer_t x;
        x = wr_queue.pop_front();
        wr_expect.push_back(wr_expect_queue.pop_front());
        expect_bursts(x, 1'b1);
        model_write(x);
      end
      if (tad_cmd_df_valid && tad_dma_df_ready) begin
        logic [39:0] a;
        a = df_queue.pop_front();
        for (int i = 0; i < 8; i++) begin
          df_beat_t d;
          d.data = ref_mem_read(longint'(a >> 4) + i);
          d.resp = resp_at(longint'(a) + 16 * i, 1'b0);
          d.last = (i == 7);
          df_expect.push_back(d);
        end
      end
      tad_cmd_rd_valid <= rd_queue.size() > 0 && !tad_cmd_dma_abort;
      if (rd_queue.size() > 0) rd_cmd <= rd_queue[0];
      tad_cmd_wr_valid <= wr_queue.size() > 0 && !tad_cmd_dma_abort;
      if (wr_queue.size() > 0) wr_cmd <= wr_queue[0];
      tad_cmd_df_valid <= df_queue.size() > 0 && !tad_cmd_dma_abort;
      if (df_queue.size() > 0) tad_cmd_df_addr <= df_queue[0];

      // Completions
      if (tad_dma_rd_done) begin
        rd_dones++;
        if (rd_expect.size() == 0 || !rd_expect[0].done) begin
          check(1'b0, "read done with none expected");
        end else begin
          expect_t e;
          e = rd_expect.pop_front();
          check(e.resp == TAD_RESP_OKAY, "read done for a transfer that failed");
        end
      end
      if (tad_dma_wr_done) begin
        wr_dones++;
        if (wr_expect.size() == 0 || !wr_expect[0].done) begin
          check(1'b0, "write done with none expected");
        end else begin
          expect_t e;
          e = wr_expect.pop_front();
          check(e.resp == TAD_RESP_OKAY, "write done for a transfer that failed");
        end
      end
      if (tad_dma_df_beat_valid) begin
        if (df_expect.size() == 0) begin
          check(1'b0, "descriptor beat with none expected");
        end else begin
          df_beat_t d;
          d = df_expect.pop_front();
          check(
              tad_dma_df_beat == d.data && tad_dma_df_beat_last == d.last && tad_dma_df_resp == d.resp,
              $sformatf(
              "descriptor beat %h last %b resp %0d, expected %h %b %0d",
              tad_dma_df_beat,
              tad_dma_df_beat_last,
              tad_dma_df_resp,
              d.data,
              d.last,
              d.resp
              ));
        end
      end
    end
  end

  // Error records, 0 for the read side and 1 for the write side
  logic [1:0] rec_prev[2] = '{TAD_RESP_OKAY, TAD_RESP_OKAY};
  longint rec_cycle[2] = '{-1, -1};
  logic [1:0] rec_resp[2] = '{TAD_RESP_OKAY, TAD_RESP_OKAY};
  logic [1:0] rec_first[2] = '{TAD_RESP_OKAY, TAD_RESP_OKAY};
  logic [39:0] rec_addr[2] = '{40'd0, 40'd0};
  int rec_seen[2] = '{0, 0};
  int rec_raised[2] = '{0, 0};

  always @(posedge clk) begin
    logic [1:0] resp[2];
    logic [39:0] addr[2];
    resp[0] = tad_dma_rd_resp;
    resp[1] = tad_dma_wr_resp;
    addr[0] = tad_dma_rd_err_addr;
    addr[1] = tad_dma_wr_err_addr;
    if (rst_n) begin
      for (int i = 0; i < 2; i++) begin
        if (resp[i][1] && !rec_prev[i][1]) begin
          rec_seen[i]++;
          rec_cycle[i] = cycle;
          rec_first[i] = resp[i];
          rec_resp[i] = resp[i];
          rec_addr[i] = addr[i];
        end else if (resp[i][1]) begin
          if (resp[i] != rec_prev[i]) begin
            check(rec_prev[i] == TAD_RESP_SLVERR && resp[i] == TAD_RESP_DECERR, $sformatf(
                  "%s error record changed from %0d to %0d", i ? "write" : "read", rec_prev[i], resp[i]));
            rec_raised[i]++;
            rec_resp[i] = resp[i];
          end
          check(addr[i] == rec_addr[i], $sformatf(
                "%s error record address changed from %h to %h", i ? "write" : "read", rec_addr[i], addr[i]));
        end
        rec_prev[i] = resp[i];
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("tb_dma: watchdog at cycle %0d", cycle);
      $display("tb_dma: %0d checks, %0d errors", checks, errors + 1);
      $finish;
    end
  end

  // Helpers for the tests
  function automatic xfer_t make(input logic [39:0] dram, input int spm, input int len,
                                 input int lines, input int planes, input longint dram_lstride,
                                 input longint dram_pstride, input int spm_lstride,
                                 input int spm_pstride);
    xfer_t x;
    x.dram = dram;
    x.spm = 20'(spm);
    x.len = 20'(len);
    x.lines = 16'(lines);
    x.planes = 16'(planes);
    x.dram_lstride = 32'(dram_lstride);
    x.dram_pstride = 32'(dram_pstride);
    x.spm_lstride = 20'(spm_lstride);
    x.spm_pstride = 20'(spm_pstride);
    return x;
  endfunction

  task automatic wait_quiet(input string what, input int limit = 400000);
    int n;
    n = 0;
    while ((rd_queue.size() > 0 || wr_queue.size() > 0 || df_queue.size() > 0 || rd_expect.size() > 0 ||
            wr_expect.size() > 0 || df_expect.size() > 0 || !tad_dma_idle) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (4) @(posedge clk);
    check(n < limit, $sformatf("%s did not finish", what));
    $display("tb_dma: %s finished at cycle %0d", what, cycle);
  endtask

  task automatic compare_all(input string what);
    int bad;
    bad = 0;
    for (int i = 0; i < SPM_BEATS; i++) begin
      for (int k = 0; k < 16; k++) begin
        if (spm[i][8*k+:8] !== ref_spm[i][8*k+:8]) begin
          if (bad < 8)
            $error(
                "tb_dma: %s scratchpad byte %h is %h, expected %h",
                what,
                i * 16 + k,
                spm[i][8*k+:8],
                ref_spm[i][8*k+:8]
            );
          bad++;
        end
      end
    end
    foreach (ref_mem[a]) begin
      for (int k = 0; k < 16; k++) begin
        if (mem_read(a) [8*k+:8] !== ref_mem[a][8*k+:8]) begin
          if (bad < 8)
            $error(
                "tb_dma: %s memory byte %h is %h, expected %h",
                what,
                a * 16 + k,
                mem_read(
                    a
                ) [8*k+:8],
                ref_mem[a][8*k+:8]
            );
          bad++;
        end
      end
    end
    foreach (mem[a]) begin
      if (!ref_mem.exists(a)) begin
        if (bad < 8)
          $error("tb_dma: %s memory beat %h written outside every transfer", what, a * 16);
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d bytes differ", what, bad));
  endtask

  task automatic check_drained(input string what);
    check(rq_data.size() == 0 && rq_desc.size() == 0, $sformatf(
          "%s: read bursts left in memory", what));
    check(awq.size() == 0 && wq.size() == 0 && bq.size() == 0, $sformatf(
          "%s: write bursts left in memory", what));
    check(rd_outstanding == 0 && wr_outstanding == 0, $sformatf(
          "%s: %0d reads %0d writes outstanding", what, rd_outstanding, wr_outstanding));
  endtask

  task automatic abort_dma(input string what);
    int n;
    tad_cmd_dma_abort <= 1'b1;
    @(posedge clk);
    rd_queue.delete();
    wr_queue.delete();
    rd_expect_queue.delete();
    wr_expect_queue.delete();
    n = 0;
    while (!tad_dma_idle && n < 20000) begin
      @(posedge clk);
      n++;
    end
    check(tad_dma_idle, $sformatf("%s: not idle after abort", what));
    repeat (3) @(posedge clk);
    aw_beats_total  = 0;
    spm_read_grants = 0;
    tad_cmd_dma_abort <= 1'b0;
    @(posedge clk);
    exp_ar.delete();
    exp_aw.delete();
    rd_expect.delete();
    wr_expect.delete();
    err_cycle = -1;
    repeat (4) @(posedge clk);
  endtask

  // Take over the design's state where an error left it undefined
  task automatic resync();
    for (int i = 0; i < SPM_BEATS; i++) ref_spm[i] = spm[i];
    ref_mem.delete();
    foreach (mem[a]) ref_mem[a] = mem[a];
  endtask

  function automatic int rand_beats(input int lo, input int hi);
    return $urandom_range(hi, lo) * 16;
  endfunction

  // Random transfer inside a scratchpad window and a memory window
  function automatic xfer_t random_xfer(input int spm_lo, input int spm_size,
                                        input logic [39:0] dram_lo);
    xfer_t x;
    int len;
    int lines;
    int planes;
    int sl;
    int sp;
    int span;
    longint dl;
    longint dp;
    len = rand_beats(1, 70);
    lines = $urandom_range(4, 1);
    planes = $urandom_range(3, 1);
    if ($urandom_range(3) == 0) begin
      sl = len;
      dl = len;
    end else begin
      sl = len + rand_beats(0, 6);
      dl = len + rand_beats(0, 300);
    end
    sp   = sl * lines + rand_beats(0, 8);
    dp   = dl * lines + rand_beats(0, 600);
    span = sp * (planes - 1) + sl * (lines - 1) + len;
    if (span > spm_size) begin
      planes = 1;
      lines  = 1;
      span   = len;
    end
    x = make(
        dram_lo + 40'(rand_beats(
            0, 65536
        )),
        spm_lo + rand_beats(
            0, (spm_size - span) / 16
        ),
        len,
        lines,
        planes,
        dl,
        dp,
        sl,
        sp
    );
    return x;
  endfunction

  // Tests
  initial begin
    xfer_t x;
    xfer_t y;
    expect_t e;
    longint fail;
    real rate;
    int dones_before;
    int seen_before;
    int raised_before;
    longint err_line;
    int n;
    int mid;

    clear_errors();
    for (int i = 0; i < SPM_BEATS; i++) begin
      spm[i] = {$urandom, $urandom, $urandom, $urandom};
      ref_spm[i] = spm[i];
    end
    for (int i = 0; i < 33; i++) burst_hist[i] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    check(tad_dma_idle, "not idle after reset");

    // One-dimensional, both directions, with backpressure
    latency = 20;
    stall_pct = 20;
    gnt_hold_pct = 25;
    interleave = 1'b1;
    push_read(make(RD_BASE + 40'h40, 0, 'h1230, 1, 1, 0, 0, 0, 0), ok());
    wait_quiet("1-D read");
    compare_all("1-D read");
    push_write(make(WR_BASE + 40'hff0, 0, 'h2000, 1, 1, 0, 0, 0, 0), ok());
    wait_quiet("1-D write");
    compare_all("1-D write");

    // Two and three dimensions, with and without merged lines, one merged
    // run over more than 256 lines
    push_read(make(RD_BASE + 40'h1_0000, 'h4000, 'h150, 7, 1, 'h1030, 0, 'h200, 0), ok());
    push_read(make(RD_BASE + 40'h2_0f80, 'h6000, 'h80, 40, 1, 'h80, 0, 'h80, 0), ok());
    push_read(make(RD_BASE + 40'h3_0010, 'h8000, 'h60, 5, 4, 'h400, 'h3010, 'h70, 'h400), ok());
    push_read(make(RD_BASE + 40'h4_0000, 'h9000, 'h10, 9, 3, 'h10, 'h2000, 'h10, 'h100), ok());
    push_read(make(RD_BASE + 40'h5_0000, 'hA000, 'h10, 300, 1, 'h10, 0, 'h10, 0), ok());
    wait_quiet("2-D and 3-D reads");
    compare_all("2-D and 3-D reads");
    push_write(make(WR_BASE + 40'h1_0020, 'h4000, 'h150, 7, 1, 'h1000, 0, 'h200, 0), ok());
    push_write(make(WR_BASE + 40'h2_0f80, 'h6000, 'h80, 40, 1, 'h80, 0, 'h80, 0), ok());
    push_write(make(WR_BASE + 40'h3_0ff0, 'h8000, 'h60, 5, 4, 'h400, 'h3010, 'h70, 'h400), ok());
    push_write(make(WR_BASE + 40'h4_0000, 'h9000, 'h10, 9, 3, 'h10, 'h2000, 'h10, 'h100), ok());
    push_write(make(WR_BASE + 40'h5_0000, 'hA000, 'h10, 300, 1, 'h10, 0, 'h10, 0), ok());
    wait_quiet("2-D and 3-D writes");
    compare_all("2-D and 3-D writes");

    // Random transfers in both directions at once
    for (int round = 0; round < 3; round++) begin
      latency = $urandom_range(200, 5);
      stall_pct = $urandom_range(40);
      gnt_hold_pct = $urandom_range(50);
      for (int i = 0; i < 10; i++) begin
        push_read(random_xfer(0, SPM_BEATS * 8, RD_BASE + 40'h10_0000), ok());
        push_write(random_xfer(SPM_BEATS * 8, SPM_BEATS * 8, WR_BASE + 40'h10_0000), ok());
      end
      wait_quiet($sformatf("random round %0d", round), 1000000);
      compare_all($sformatf("random round %0d", round));
    end

    // Descriptor fetches between data reads
    latency = 150;
    stall_pct = 10;
    gnt_hold_pct = 10;
    push_read(make(RD_BASE + 40'h20_0000, 0, 'h8000, 1, 1, 0, 0, 0, 0), ok());
    repeat (100) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      df_queue.push_back(RD_BASE + 40'h30_0000 + 40'(i * 'h80));
      repeat ($urandom_range(300, 20)) @(posedge clk);
    end
    wait_quiet("descriptor fetch");
    compare_all("descriptor fetch");

    // Full rate at 150 cycles of latency
    latency = 150;
    stall_pct = 0;
    gnt_hold_pct = 0;
    interleave = 1'b0;
    rd_outstanding_max = 0;
    r_first = -1;
    r_count = 0;
    push_read(make(RD_BASE + 40'h40_0000, 0, 'h10000, 1, 1, 0, 0, 0, 0), ok());
    wait_quiet("read throughput");
    rate = real'(r_count) / real'(r_last - r_first + 1);
    $display(
        "tb_dma: read %0d beats in %0d cycles, %.3f beats per cycle, %0d reads outstanding at most",
        r_count, r_last - r_first + 1, rate, rd_outstanding_max);
    check(rate > 0.9, $sformatf("read rate %.3f", rate));
    check(rd_outstanding_max == TAD_AXI_RD_OUTST, $sformatf(
          "read outstanding reached %0d", rd_outstanding_max));
    compare_all("read throughput");
    wr_outstanding_max = 0;
    w_first = -1;
    w_count = 0;
    push_write(make(WR_BASE + 40'h40_0000, 0, 'h10000, 1, 1, 0, 0, 0, 0), ok());
    wait_quiet("write throughput");
    rate = real'(w_count) / real'(w_last - w_first + 1);
    $display(
        "tb_dma: wrote %0d beats in %0d cycles, %.3f beats per cycle, %0d writes outstanding at most",
        w_count, w_last - w_first + 1, rate, wr_outstanding_max);
    check(rate > 0.9, $sformatf("write rate %.3f", rate));
    compare_all("write throughput");

    // Long write responses fill every write slot
    latency = 600;
    wr_outstanding_max = 0;
    push_write(make(WR_BASE + 40'h44_0000, 0, 'h8000, 1, 1, 0, 0, 0, 0), ok());
    wait_quiet("write outstanding");
    check(wr_outstanding_max == TAD_AXI_WR_OUTST, $sformatf(
          "write outstanding reached %0d", wr_outstanding_max));
    compare_all("write outstanding");
    latency = 150;

    // Both directions share the scratchpad port, and neither may starve
    push_read(make(RD_BASE + 40'h48_0000, 0, 'h10000, 1, 1, 0, 0, 0, 0), ok());
    push_write(make(WR_BASE + 40'h48_0000, SPM_BEATS * 8, 'h10000, 1, 1, 0, 0, 0, 0), ok());
    r_first = -1;
    w_first = -1;
    while (r_first < 0 || w_first < 0) @(posedge clk);
    r_count = 0;
    w_count = 0;
    repeat (2000) @(posedge clk);
    $display("tb_dma: shared port, %0d R and %0d W beats in 2000 cycles", r_count, w_count);
    check(r_count >= 700 && w_count >= 700 && r_count + w_count >= 1800, $sformatf(
          "shared port gave %0d R and %0d W beats in 2000 cycles", r_count, w_count));
    wait_quiet("shared port");
    compare_all("shared port");

    // W held off long enough to fill the W FIFO
    latency = 20;
    wready_stall_pct = 95;
    push_write(make(WR_BASE + 40'h4c_0000, 'h1000, 'h4000, 1, 1, 0, 0, 0, 0), ok());
    wait_quiet("W backpressure");
    compare_all("W backpressure");
    wready_stall_pct = -1;

    // Errors in the middle of transfers with bursts outstanding
    for (int kind = 0; kind < 4; kind++) begin
      bit write;
      string name;
      write = kind >= 2;
      name =
          $sformatf("%s %s", write ? "write" : "read", kind % 2 ? "SLVERR and DECERR" : "SLVERR");
      latency = 150;
      stall_pct = 10;
      gnt_hold_pct = 10;
      interleave = 1'b1;
      late_bursts = 0;
      err_on[0] = 1'b1;
      err_write[0] = write;
      err_resp[0] = kind % 2 ? TAD_RESP_DECERR : TAD_RESP_SLVERR;
      x = make((write ? WR_BASE : RD_BASE) + 40'h50_0000, 0, 'h400, 40, 1, 'h1000, 0, 'h400, 0);
      // The SLVERR cases fail in the last line, after every burst has been issued
      err_line = kind % 2 ? 'h9000 : 'h27000;
      err_lo[0] = longint'(x.dram) + err_line + 'h120;
      err_hi[0] = err_lo[0] + 'h20;
      fail = first_error_burst(x, write);
      e.resp = err_resp[0];
      // The DECERR case fails with SLVERR first, so resp must be the worst of both
      if (kind % 2) begin
        err_resp[0] = TAD_RESP_SLVERR;
        err_on[1] = 1'b1;
        err_write[1] = write;
        err_resp[1] = TAD_RESP_DECERR;
        err_lo[1] = longint'(x.dram) + err_line + 'h240;
        err_hi[1] = err_lo[1] + 'h10;
      end
      e.err_addr = fail[39:0];
      e.done = 1'b0;
      dones_before = write ? wr_dones : rd_dones;
      seen_before = rec_seen[write];
      raised_before = rec_raised[write];
      y = make((write ? WR_BASE : RD_BASE) + 40'h60_0000, 'h10000, 'h100, 2, 1, 'h1000, 0, 'h100,
               0);
      if (write) begin
        push_write(x, e);
        push_write(y, '0);
      end else begin
        push_read(x, e);
        push_read(y, '0);
      end
      // The record follows the first error response by one cycle, a later
      // DECERR of the same transfer raises it, and it clears by itself once
      // the transfer has nothing more to return
      n = 0;
      while (rec_seen[write] == seen_before && n < 200000) begin
        @(posedge clk);
        n++;
      end
      check(n < 200000, $sformatf("%s: no error record", name));
      check(err_cycle >= 0 && rec_cycle[write] == err_cycle + 1, $sformatf(
            "%s: error record in cycle %0d, error response in cycle %0d", name, rec_cycle[write], err_cycle));
      check(rec_first[write] == TAD_RESP_SLVERR && rec_addr[write] == e.err_addr, $sformatf(
            "%s: error record resp %0d address %h, expected %0d and %h", name, rec_first[write],
            rec_addr[write], TAD_RESP_SLVERR, e.err_addr));
      repeat (2000) @(posedge clk);
      check(rec_resp[write] == e.resp && rec_raised[write] - raised_before == (kind % 2), $sformatf(
            "%s: error record ended at resp %0d after %0d raises, expected %0d", name, rec_resp[write],
            rec_raised[write] - raised_before, e.resp));
      check((write ? tad_dma_wr_resp : tad_dma_rd_resp) == TAD_RESP_OKAY, $sformatf(
            "%s: error record still held after the drain", name));
      check((write ? wr_dones : rd_dones) == dones_before, $sformatf("%s: done of a failed transfer", name));
      check((write ? wr_expect.size() : rd_expect.size()) == 2, $sformatf(
            "%s: %0d transfers still expected", name, write ? wr_expect.size() : rd_expect.size()
            ));
      check(late_bursts == 0, $sformatf("%s: %0d bursts started after the error", name, late_bursts
            ));
      check(rd_queue.size() + wr_queue.size() == 0, $sformatf(
            "%s: queued transfer not accepted", name));
      abort_dma(name);
      check_drained(name);
      clear_errors();
      resync();
      interleave = 1'b0;
      if (write)
        push_write(make(WR_BASE + 40'h70_0000, 'h12000, 'h1000, 3, 1, 'h2000, 0, 'h1000, 0), ok());
      else
        push_read(make(RD_BASE + 40'h70_0000, 'h12000, 'h1000, 3, 1, 'h2000, 0, 'h1000, 0), ok());
      wait_quiet({name, " recovery"});
      compare_all({name, " recovery"});
    end

    // Abort without an error drops queued transfers
    latency   = 100;
    stall_pct = 10;
    push_read(make(RD_BASE + 40'h80_0000, 0, 'h8000, 1, 1, 0, 0, 0, 0), ok());
    push_write(make(WR_BASE + 40'h80_0000, 'h10000, 'h8000, 1, 1, 0, 0, 0, 0), ok());
    push_read(make(RD_BASE + 40'h90_0000, 'h8000, 'h8000, 1, 1, 0, 0, 0, 0), ok());
    repeat (400) @(posedge clk);
    abort_dma("abort");
    check_drained("abort");
    resync();
    push_write(make(WR_BASE + 40'h90_0000, 'h10000, 'h8000, 1, 1, 0, 0, 0, 0), ok());
    repeat (500) @(posedge clk);
    abort_dma("write abort");
    check_drained("write abort");
    resync();
    push_read(make(RD_BASE + 40'ha0_0000, 0, 'h800, 1, 1, 0, 0, 0, 0), ok());
    push_write(make(WR_BASE + 40'ha0_0000, 'h10000, 'h800, 1, 1, 0, 0, 0, 0), ok());
    wait_quiet("after abort");
    compare_all("after abort");

    // Descriptor fetch with error beats
    err_on[1] = 1'b1;
    err_write[1] = 1'b0;
    err_resp[1] = TAD_RESP_DECERR;
    err_lo[1] = RD_BASE + 40'hb0_0020;
    err_hi[1] = err_lo[1] + 'h20;
    df_queue.push_back(RD_BASE + 40'hb0_0000);
    wait_quiet("descriptor error");
    clear_errors();

    // Transport residue fault on the scratchpad read data
    check(alarms == alarms_expected, $sformatf("%0d transport alarms before injection", alarms));
    inject_rres = 1;
    alarms_expected = 1;
    push_write(make(WR_BASE + 40'hc0_0000, 'h400, 'h800, 1, 1, 0, 0, 0, 0), ok());
    wait_quiet("residue fault");
    compare_all("residue fault");
    check(alarms == alarms_expected, $sformatf(
          "%0d transport alarms, expected %0d", alarms, alarms_expected));

    check(
        ev_rd_total == r_total && ev_wr_total == w_total, $sformatf(
        "beat events %0d R %0d W, bus beats %0d R %0d W", ev_rd_total, ev_wr_total, r_total, w_total
        ));
    mid = 0;
    for (int i = 2; i < 32; i++) mid += burst_hist[i];
    $display("tb_dma: bursts of 1 beat %0d, 2 to 31 beats %0d, 32 beats %0d", burst_hist[1], mid,
             burst_hist[32]);
    $display("tb_dma: %0d checks, %0d errors", checks, errors);
    $finish;
  end

  // Assertion checkers, bound from outside the design
  bind tad_dma tad_axi_checker u_axi_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  bind tad_dma tad_dma_checker #(
      .ADDR_BITS(TAD_SPM_BEAT_AW)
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

endmodule
