// Top-level testbench: runs the model's actions against tad_top
`timescale 1ns / 1ps

module tb_top;

  localparam int MAX_ACTIONS = 16384;
  localparam int MAX_EXPECT = 131072;
  localparam logic [39:0] DRAM_BASE = 40'h40_0000_0000;

  // Action codes, as the model writes them
  localparam int A_END = 0, A_WR = 1, A_RD = 2, A_POLL = 3, A_WAIT = 4, A_WAITIRQ = 5;
  localparam int A_IRQPIN = 6, A_ALARMS = 7, A_MEMCFG = 8, A_ERRRANGE = 9, A_ERRCLR = 10;
  localparam int A_DOORBELL = 11, A_RESET = 12, A_CHKERRADDR = 13, A_WAITARID = 14;
  localparam int A_RACE = 15, A_MEMCHK = 16, A_CNT = 17, A_MEASURE = 18, A_RDNZ = 19;
  localparam int A_DESCOUT = 20, A_NOTE = 21, A_MEMBUSY = 22, A_HOLDCOV = 23;
  localparam int A_WRBURSTS = 24, A_FAULT = 25, A_FAULTOFF = 26, A_WAITEV = 27, A_RDSET = 28;
  localparam int A_STWAIT = 29, A_MEMIDLE = 30, A_ZEROSTRB = 31, A_RATE = 32;
  localparam int A_SKIPIF = 40, A_WRAT = 41, A_WEARLY = 42, A_CNTKEEP = 43, A_CNTREL = 44;
  localparam int A_EVCLR = 45, A_EVCHK = 46, A_COVER = 47, A_BLOST = 48;
  localparam int A_MARK = 49, A_RDAT = 50, A_SPMFLIP = 51, A_SPMPEEK = 52;
  localparam int A_MEMHOLD = 53, A_AXICNT = 54, A_DRAMWR = 55, A_RDWIN = 56;
  localparam int A_STAMPCLR = 57, A_GAP = 58, A_ATSTAMP = 59;

  // Port events stamped for A_GAP and A_ATSTAMP
  localparam int STAMP_IRQ = 0, STAMP_UE = 1, STAMP_RESP = 2, STAMP_ERR = 3, STAMP_CSR_B = 4;
  localparam int STAMPS = 5;
  localparam string STAMP_NAMES[STAMPS] = '{
      "irq rise", "alarm_ue rise", "last m_axi response", "first error response",
      "s_axil BVALID rise"
  };

  // Handshake counts of A_AXICNT: AR of IDs 0 to 15, then AW and W
  localparam int AXICNT_AW = 16, AXICNT_W = 17;

  // Checks of A_RDAT
  localparam int RDAT_EXACT = 0, RDAT_RANGE = 1, RDAT_RISE = 2, RDAT_KEEP = 3;

  // Events that A_WAITEV waits for
  localparam int EV_WBEAT = 1, EV_BRESP = 2, EV_DESC = 3, EV_COUNTER = 4;
  localparam int EV_RERR = 5, EV_BERR = 6;

  localparam logic [11:0] CSR_IRQ_STATUS = 12'h024;
  localparam logic [11:0] CSR_RING_TAIL = 12'h020;
  localparam logic [11:0] CSR_ERR_ADDR_LO = 12'h034;
  localparam logic [11:0] CSR_ERR_ADDR_HI = 12'h038;
  localparam logic [11:0] CSR_CNT_BASE = 12'h100;
  localparam logic [11:0] CSR_STATUS = 12'h00C;
  localparam int CNT_ROWS = 1;
  localparam int CNT_NUM = 19;
  localparam string COUNTER_NAMES[CNT_NUM] = '{
      "BUSY",
      "ROWS",
      "MAC_ACTIVE",
      "STALL_A",
      "STALL_B",
      "STALL_PARAM",
      "STALL_SPACING",
      "STALL_CREDIT",
      "DMA_RD_BYTES",
      "DMA_WR_BYTES",
      "JOBS",
      "ECC_CE",
      "ECC_UE",
      "RESIDUE",
      "TRANSPORT",
      "LOCKSTEP",
      "SCRUB_READS",
      "SCRUB_CE",
      "SCRUB_UE"
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Engine ports
  logic [11:0] s_axil_awaddr;
  logic [ 2:0] s_axil_awprot;
  logic s_axil_awvalid, s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic s_axil_wvalid, s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid, s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [ 2:0] s_axil_arprot;
  logic s_axil_arvalid, s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic s_axil_rvalid, s_axil_rready;

  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid, m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic m_axi_wlast, m_axi_wvalid, m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid, m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid, m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic m_axi_rlast, m_axi_rvalid, m_axi_rready;
  logic irq, alarm_ce, alarm_ue;

  tad_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq),
      .alarm_ce      (alarm_ce),
      .alarm_ue      (alarm_ue)
  );

  tad_axil_master host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  tad_axi_mem #(
      .BASE(DRAM_BASE)
  ) mem (
      .clk          (clk),
      .rst_n        (mem_rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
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
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  tb_faults faults (.clk(clk));

  tb_spm_backdoor spm_backdoor ();

  // Register upsets of the upset campaign, set up by NOTE actions
  tb_upsets upsets (.clk(clk));

  // Counts of tb_cover_watch
  bit cover_watched = 0;
  longint unsigned cover_aborts[8] = '{default: 0};
  longint unsigned cover_state_cycles[8] = '{default: 0};
  longint unsigned cover_grants[16] = '{default: 0};
  longint unsigned cover_all_request = 0;
  longint unsigned cover_held_all = 0;
  longint unsigned cover_held_any = 0;

  // Count of tb_b_grant_watch
  bit b_grant_watched = 0;
  longint unsigned b_grant_lost = 0;

  task automatic cover_report();
    string line = "";
    if (!cover_watched) begin
      $display("cover: no watch bound, nothing counted");
      return;
    end
    for (int i = 0; i < 8; i++) line = {line, $sformatf(" %0d:%0d", i, cover_aborts[i])};
    $display("cover: CTRL.ABORT by job state%s", line);
    line = "";
    for (int i = 0; i < 8; i++) line = {line, $sformatf(" %0d:%0d", i, cover_state_cycles[i])};
    $display("cover: cycles by job state%s", line);
    line = "";
    for (int i = 0; i < 16; i++)
      if (cover_grants[i] != 0) line = {line, $sformatf(" %04b:%0d", 4'(i), cover_grants[i])};
    $display("cover: %0d cycles with all four scratchpad ports requesting, grants (wb b a dma)%s",
             cover_all_request, line);
    $display("cover: %0d of them with the reads held for the corrected write-back queue",
             cover_held_all);
    $display("cover: %0d cycles with a read request held for the corrected write-back queue",
             cover_held_any);
  endtask

  // Test state
  string test_name;
  string case_dir;
  logic [159:0] actions[MAX_ACTIONS];
  logic [175:0] expected[MAX_EXPECT];
  int unsigned checks = 0;
  int unsigned mismatches = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 1_000_000;
  longint unsigned doorbell_cycle = 0;
  longint unsigned irq_cycle = 0;
  bit race_active = 0;
  bit race_seen = 0;
  longint unsigned race_irq_cycle = 0;
  longint unsigned reset_release_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (race_active && irq && !race_seen) begin
      race_seen <= 1'b1;
      race_irq_cycle <= cycle;
    end
    if (cycle == max_cycles) begin
      $display("ERROR: watchdog: %0d cycles", cycle);
      $error("FAIL %s: watchdog after %0d cycles, %0d checks, %0d mismatches", test_name, cycle,
             checks, mismatches);
      $finish;
    end
  end

  // Uncorrectable alarms timed against the last write response
  localparam int HOLD_CYCLES = 16;
  int unsigned writes_open = 0;
  longint unsigned last_b_cycle = 0;
  logic alarm_ue_q = 1'b0;
  int unsigned ue_in_hold = 0;
  bit ue_pending = 0;
  longint unsigned ue_rise_cycle = 0;
  longint unsigned ue_lead_min = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 0;
      alarm_ue_q  <= 1'b0;
      ue_pending  <= 0;
    end else begin
      bit aw, b;
      aw = m_axi_awvalid && m_axi_awready;
      b  = m_axi_bvalid && m_axi_bready;
      writes_open <= writes_open + int'(aw) - int'(b);
      if (b) last_b_cycle <= cycle;
      alarm_ue_q <= alarm_ue;
      if (alarm_ue && !alarm_ue_q) begin
        if (writes_open == 0 && last_b_cycle != 0 && cycle - last_b_cycle <= HOLD_CYCLES)
          ue_in_hold <= ue_in_hold + 1;
        else if (writes_open != 0) begin
          ue_pending <= 1;
          ue_rise_cycle <= cycle;
        end
      end else if (ue_pending && b && !aw && writes_open == 1) begin
        ue_pending <= 0;
        if (ue_lead_min == 0 || cycle - ue_rise_cycle < ue_lead_min)
          ue_lead_min <= cycle - ue_rise_cycle;
      end
    end
  end

  // Master valids stay low through an engine reset and two edges after it,
  // also when the memory model is not reset with the engine
  int unsigned engine_reset_edges = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) engine_reset_edges <= 0;
    else if (engine_reset_edges < 3) engine_reset_edges <= engine_reset_edges + 1;
  end

  always @(posedge clk) begin
    if (mem_rst_n && (!rst_n && cycle > 12 || rst_n && engine_reset_edges < 2)
        && (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid))
      check(0, $sformatf("m_axi valid in or just after an engine reset at cycle %0d", cycle));
  end

  // Handshake counts for A_WAITEV, with the beat index of the burst in W
  longint unsigned b_total = 0;
  longint unsigned desc_total = 0;
  longint unsigned r_err_total = 0;
  longint unsigned b_err_total = 0;
  int unsigned w_index = 0;
  int unsigned w_lens[$];
  int unsigned wbeat_match_beat = 0;
  int unsigned wbeat_match_len = 0;
  longint unsigned wbeat_matches = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_index = 0;
      w_lens.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) w_lens.push_back(m_axi_awlen + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_lens.size() > 0 && w_lens[0] == wbeat_match_len && w_index == wbeat_match_beat)
          wbeat_matches++;
        if (m_axi_wlast) begin
          w_index = 0;
          if (w_lens.size() > 0) void'(w_lens.pop_front());
        end else begin
          w_index++;
        end
      end
      if (m_axi_bvalid && m_axi_bready) b_total++;
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00) b_err_total++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00) r_err_total++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 4'd1) desc_total++;
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      mismatches++;
      $display("ERROR: %s", what);
    end
  endtask

  task automatic csr_read(input logic [11:0] addr, output logic [31:0] data);
    host.read(addr, data);
  endtask

  task automatic counter_read(input int index, output logic [63:0] value);
    logic [31:0] low, high;
    host.read(CSR_CNT_BASE + 12'(8 * index), low);
    host.read(CSR_CNT_BASE + 12'(8 * index + 4), high);
    value = {high, low};
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // A reset of the engine alone keeps the memory model and its queues, so any
  // burst left open by the engine shows as a protocol error there.
  task automatic global_reset(input int unsigned cycles, input logic [11:0] addr,
                              input logic [31:0] expect_value, input bit engine_only);
    logic [31:0] data;
    int unsigned edges;
    // Assert between edges: the reset is asynchronous
    @(posedge clk);
    #0.7;
    rst_n = 1'b0;
    if (!engine_only) mem_rst_n = 1'b0;
    wait_cycles(cycles);
    #0.1;
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
    reset_release_cycle = cycle;
    host.read_now(addr, data, edges);
    check(edges == 3, $sformatf("first CSR read after reset took %0d edges, expected 3", edges));
    check(data == expect_value, $sformatf(
          "first CSR read after reset: %03h = %08h, expected %08h", addr, data, expect_value));
  endtask

  task automatic check_memory();
    int unsigned bad = 0;
    int unsigned beats = 0;
    int unsigned bad_bytes = 0;
    int unsigned bad_zero_bytes = 0;
    for (int i = 0; i < MAX_EXPECT; i++) begin
      logic [31:0] index = expected[i][175:144];
      logic [15:0] mask = expected[i][143:128];
      logic [127:0] want = expected[i][127:0];
      logic [127:0] seen;
      bit ok = 1;
      if (index == 32'hffff_ffff) break;
      seen = mem.mem[index];
      for (int b = 0; b < 16; b++)
      if (mask[b] && seen[8*b+:8] !== want[8*b+:8]) begin
        ok = 0;
        bad_bytes++;
        if (want[8*b+:8] == 8'd0) bad_zero_bytes++;
      end
      beats++;
      checks++;
      if (!ok) begin
        bad++;
        mismatches++;
        if (bad <= 10)
          $display(
              "ERROR: memory %h: seen %h, expected %h (byte mask %h)",
              DRAM_BASE + {index, 4'd0},
              seen,
              want,
              mask
          );
      end
    end
    $display("memory check: %0d beats, %0d wrong (%0d bytes, %0d of them expected zero)", beats,
             bad, bad_bytes, bad_zero_bytes);
  endtask

  task automatic race_clear(input logic [31:0] bits, input int unsigned offset,
                            input int unsigned limit);
    logic [31:0] status;
    longint unsigned start;
    longint unsigned last_clear = 0;
    wait_cycles(offset);
    race_seen   = 0;
    race_active = 1;
    start       = cycle;
    // Clear back to back until the set has been seen, then once more
    while (!race_seen && cycle - start < limit) begin
      host.write(CSR_IRQ_STATUS, bits);
      if (!race_seen) last_clear = host.write_done_cycle;
    end
    host.write(CSR_IRQ_STATUS, bits);
    race_active = 0;
    $display("race %0h: last clear before the set was accepted %0d cycles before irq rose", bits,
             race_irq_cycle - last_clear);
    host.read(CSR_IRQ_STATUS, status);
    check(race_seen || (status & bits) != 0, $sformatf(
          "IRQ_STATUS %08h lost to a clear in the cycle of its set", bits));
    if (status & bits) host.write(CSR_IRQ_STATUS, status & bits);
  endtask

  task automatic print_records();
    string line;
    $display("memory: read bursts by length (beats:count)");
    line = "";
    for (int i = 0; i < 256; i++)
      if (mem.rd_hist[i] != 0) line = {line, $sformatf(" %0d:%0d", i + 1, mem.rd_hist[i])};
    $display(" %s", line);
    $display("memory: write bursts by length (beats:count)");
    line = "";
    for (int i = 0; i < 256; i++)
      if (mem.wr_hist[i] != 0) line = {line, $sformatf(" %0d:%0d", i + 1, mem.wr_hist[i])};
    $display(" %s", line);
    $display("memory: at most %0d reads and %0d writes outstanding", mem.rd_outst_max,
             mem.wr_outst_max);
  endtask

  longint unsigned irq_rise_cycle = 0;
  logic irq_q = 1'b0;
  always @(posedge clk) begin
    irq_q <= irq;
    if (irq && !irq_q) irq_rise_cycle <= cycle;
  end

  // Cycles of the port events since the last A_STAMPCLR, zero while unseen.
  // The error response keeps its first cycle, the others their latest.
  longint unsigned stamp[STAMPS] = '{default: 0};
  logic stamp_ue_q = 1'b0;
  logic stamp_csr_b_q = 1'b0;
  always @(posedge clk) begin
    stamp_ue_q <= alarm_ue;
    stamp_csr_b_q <= s_axil_bvalid;
    if (irq && !irq_q) stamp[STAMP_IRQ] = cycle;
    if (alarm_ue && !stamp_ue_q) stamp[STAMP_UE] = cycle;
    if (m_axi_rvalid && m_axi_rready || m_axi_bvalid && m_axi_bready) stamp[STAMP_RESP] = cycle;
    if ((m_axi_rvalid && m_axi_rready && m_axi_rresp[1] ||
         m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) && stamp[STAMP_ERR] == 0)
      stamp[STAMP_ERR] = cycle;
    if (s_axil_bvalid && !stamp_csr_b_q) stamp[STAMP_CSR_B] = cycle;
  end

  task automatic stamps_clear();
    @(negedge clk);
    stamp = '{default: 0};
    $display("stamps cleared at cycle %0d", cycle);
  endtask

  // Cycles from one stamped event to another, within low to high
  task automatic gap(input int action, input int unsigned from, input int unsigned to,
                     input int unsigned low, input int unsigned high);
    longint cycles = longint'(stamp[to]) - longint'(stamp[from]);
    if (stamp[from] == 0 || stamp[to] == 0) begin
      check(0, $sformatf("action %0d: %s or %s not seen since the stamps were cleared", action,
                         STAMP_NAMES[from], STAMP_NAMES[to]));
    end else begin
      $display("MEASURED %s: %0d cycles from the %s to the %s", test_name, cycles,
               STAMP_NAMES[from], STAMP_NAMES[to]);
      check(cycles >= longint'(low) && cycles <= longint'(high), $sformatf(
            "action %0d: %0d cycles from the %s to the %s, expected %0d to %0d", action, cycles,
            STAMP_NAMES[from], STAMP_NAMES[to], low, high));
    end
  endtask

  // Waits for the negative edge in the cycle offset cycles after a stamped
  // event, so that the next actions act in that cycle
  task automatic at_stamp(input int action, input int unsigned which, input int unsigned offset,
                          input int unsigned limit);
    longint unsigned start = cycle;
    @(negedge clk);
    while (stamp[which] == 0 && cycle - start < limit) @(negedge clk);
    if (stamp[which] == 0) begin
      check(0, $sformatf("action %0d: no %s within %0d cycles", action, STAMP_NAMES[which],
                         limit));
    end else if (cycle > stamp[which] + offset) begin
      check(0, $sformatf("action %0d: already %0d cycles after the %s, %0d wanted", action,
                         cycle - stamp[which], STAMP_NAMES[which], offset));
    end else begin
      while (cycle < stamp[which] + offset) @(negedge clk);
      $display("action %0d: cycle %0d, %0d after the %s", action, cycle, offset,
               STAMP_NAMES[which]);
    end
  endtask

  task automatic wait_event(input int action, input int unsigned kind, input int unsigned count,
                            input int unsigned detail, input int unsigned limit);
    longint unsigned start = cycle;
    longint unsigned base;
    logic [63:0] value;
    bit seen = 0;
    case (kind)
      EV_WBEAT: begin
        wbeat_match_beat = count;
        wbeat_match_len = detail;
        base = wbeat_matches;
        while (!seen && cycle - start < limit) begin
          @(posedge clk);
          #0.1;
          seen = wbeat_matches != base;
        end
      end
      EV_BRESP: begin
        base = b_total;
        while (!seen && cycle - start < limit) begin
          @(posedge clk);
          #0.1;
          seen = b_total >= base + count;
        end
      end
      EV_DESC: begin
        base = desc_total;
        while (!seen && cycle - start < limit) begin
          @(posedge clk);
          #0.1;
          seen = desc_total >= base + count;
        end
      end
      EV_RERR, EV_BERR: begin
        base = kind == EV_RERR ? r_err_total : b_err_total;
        while (!seen && cycle - start < limit) begin
          @(posedge clk);
          #0.1;
          seen = (kind == EV_RERR ? r_err_total : b_err_total) >= base + count;
        end
      end
      EV_COUNTER: begin
        while (!seen && cycle - start < limit) begin
          counter_read(detail, value);
          seen = value >= 64'(count);
        end
        @(posedge clk);
        #0.1;
      end
      default: ;
    endcase
    check(seen, $sformatf(
          "action %0d: event %0d (%0d, %0d) not seen within %0d cycles",
          action,
          kind,
          count,
          detail,
          limit
          ));
    if (seen) $display("event %0d (%0d, %0d) at cycle %0d", kind, count, detail, cycle);
  endtask

  // counter values kept for a later comparison
  logic [63:0] kept_counts[32];
  int unsigned kept_axi[18];

  function automatic int unsigned axi_count(input int which);
    if (which == AXICNT_AW) return mem.aw_accepts;
    if (which == AXICNT_W) return mem.w_accepts;
    return mem.ar_accepts[which[3:0]];
  endfunction

  // Exact-time CSR reads: the cycle of every AR handshake, counted as the
  // value of cycle just after the edge that takes it
  longint unsigned mark_cycle = 0;
  longint unsigned ar_taken_cycle = 0;
  logic [31:0] kept_csr[8];

  always @(posedge clk) if (s_axil_arvalid && s_axil_arready) ar_taken_cycle <= cycle + 1;

  task automatic mark();
    @(negedge clk);
    mark_cycle = cycle;
    $display("mark at cycle %0d", mark_cycle);
  endtask

  // A read whose AR is taken in the edge that brings cycle to mark + offset.
  // The request is presented just after the edge before, so ARREADY must be
  // high then: a read still in flight makes the handshake late and fails.
  task automatic timed_read(input int action, input logic [31:0] a, input logic [31:0] b,
                            input logic [31:0] c, input logic [31:0] d);
    logic [11:0] addr = a[11:0];
    int slot = int'(a[14:12]);
    int mode = int'(a[17:16]);
    int unsigned modulus_bits = a[22:18] == 0 ? 32 : int'(a[22:18]);
    logic [31:0] modulus_mask = modulus_bits == 32 ? 32'hffff_ffff : (32'd1 << modulus_bits) - 1;
    longint unsigned target = mark_cycle + d;
    logic [31:0] data;
    logic [31:0] rise;
    logic [31:0] low;
    logic [31:0] high;
    int unsigned edges;
    string when;

    if (a[23]) begin
      csr_read(addr, data);
      when = "now";
    end else begin
      @(negedge clk);
      if (cycle + 2 > target)
        check(0, $sformatf(
              "action %0d: read of %03h at mark + %0d is already %0d cycles late", action, addr, d,
              cycle + 2 - target));
      while (cycle + 2 < target) @(negedge clk);
      @(posedge clk);
      #0.1;
      host.read_now(addr, data, edges);
      when = $sformatf("at mark + %0d", d);
      check(edges == 1 && ar_taken_cycle == target, $sformatf(
            "action %0d: read of %03h taken at mark + %0d, wanted mark + %0d", action, addr,
            ar_taken_cycle - mark_cycle, d));
    end

    rise = (data - kept_csr[slot]) & modulus_mask;
    // bit 28 takes the bounds of a rise as offsets from the value kept in slot a[27:25]
    low  = a[28] ? b + kept_csr[a[27:25]] : b;
    high = a[28] ? c + kept_csr[a[27:25]] : c;
    case (mode)
      RDAT_EXACT:
      check((data & c) == (b & c), $sformatf(
            "action %0d: CSR %03h %s = %08h, expected %08h (mask %08h)", action, addr, when, data,
            b, c));
      RDAT_RANGE:
      check(data >= b && data <= c, $sformatf(
            "action %0d: CSR %03h %s = %0d, expected %0d to %0d", action, addr, when, data, b, c));
      RDAT_RISE: begin
        $display("action %0d: CSR %03h %s = %0d, %0d over slot %0d", action, addr, when, data, rise,
                 slot);
        // a value counted modulo 2^n is also below 2^n
        check(rise >= low && rise <= high && (data & ~modulus_mask) == 0, $sformatf(
              "action %0d: CSR %03h %s = %0d, %0d over slot %0d (%0d), expected %0d to %0d below 2^%0d",
              action, addr, when, data, rise, slot, kept_csr[slot], low, high, modulus_bits));
      end
      default: $display("action %0d: CSR %03h %s = %0d, kept", action, addr, when, data);
    endcase
    if (a[15]) kept_csr[slot] = a[24] ? rise : data;
  endtask

  // Code bits of the scratchpad, flipped and read in the RAM model between jobs
  task automatic spm_flip(input logic [31:0] a, input logic [31:0] b, input logic [31:0] c);
    spm_backdoor.flip(a >> 3, b);
    if (c[31]) spm_backdoor.flip(a >> 3, c[30:0]);
    $display("scratchpad word %05h: code bit %0d%s flipped at cycle %0d", a, b,
             c[31] ? $sformatf(" and %0d", c[30:0]) : "", cycle);
  endtask

  task automatic spm_peek(input int action, input logic [31:0] a, input logic [31:0] b,
                          input logic [31:0] c, input logic [31:0] d);
    logic [71:0] code;
    spm_backdoor.peek(a >> 3, code);
    check(code[63:0] === {c, b}, $sformatf(
          "action %0d: scratchpad word %05h holds data %016h, expected %016h", action, a,
          code[63:0], {c, b}));
    if (d[8])
      check(code[71:64] === d[7:0], $sformatf(
            "action %0d: scratchpad word %05h holds check bits %02h, expected %02h", action, a,
            code[71:64], d[7:0]));
  endtask

  task automatic run_actions();
    for (int i = 0; i < MAX_ACTIONS; i++) begin
      int unsigned op = actions[i][159:128];
      logic [31:0] a = actions[i][127:96];
      logic [31:0] b = actions[i][95:64];
      logic [31:0] c = actions[i][63:32];
      logic [31:0] d = actions[i][31:0];
      logic [31:0] data;
      logic [63:0] value;
      case (op)
        A_END: return;
        A_WR: host.write(a[11:0], b);
        A_RD: begin
          csr_read(a[11:0], data);
          check((data & c) == (b & c), $sformatf(
                "action %0d: CSR %03h = %08h, expected %08h (mask %08h)", i, a[11:0], data, b, c));
        end
        A_RDNZ: begin
          csr_read(a[11:0], data);
          check((data & b) != 0, $sformatf(
                "action %0d: CSR %03h = %08h, expected nonzero under %08h", i, a[11:0], data, b));
        end
        A_POLL: begin
          longint unsigned start = cycle;
          do begin
            csr_read(a[11:0], data);
          end while ((data & b) != c && cycle - start < d);
          check((data & b) == c, $sformatf(
                "action %0d: CSR %03h = %08h never matched %08h under %08h", i, a[11:0], data, c, b
                ));
        end
        A_WAIT: wait_cycles(a);
        A_WAITIRQ: begin
          longint unsigned start = cycle;
          while (!irq && cycle - start < a) @(posedge clk);
          irq_cycle = cycle;
          check(irq, $sformatf("action %0d: no interrupt within %0d cycles", i, a));
        end
        A_IRQPIN: check(irq == a[0], $sformatf("action %0d: irq %b, expected %b", i, irq, a[0]));
        A_ALARMS:
        check(
            alarm_ce == a[0] && alarm_ue == b[0], $sformatf(
            "action %0d: alarm_ce %b alarm_ue %b, expected %b %b", i, alarm_ce, alarm_ue, a[0], b[0]
            ));
        A_MEMCFG: begin
          mem.latency = a;
          mem.bp_aw = b[7:0];
          // bits 9 to 12 of c hold AR, W, B and R until the next MEMCFG
          mem.bp_w = c[10] ? 256 : b[15:8];
          mem.bp_b = c[11] ? 256 : b[23:16];
          mem.bp_ar = c[9] ? 256 : b[31:24];
          mem.bp_r = c[12] ? 256 : c[7:0];
          mem.w_early = c[8];
          mem.lfsr = {32'h9e37_79b9, d} | 64'h1;
        end
        A_ERRRANGE: begin
          mem.range_valid[a] = 1;
          mem.range_write[a] = b[0];
          mem.range_beat[a] = b[1];
          mem.range_resp[a] = b[5:4];
          mem.range_lo[a] = {b[15:8], c};
          mem.range_hi[a] = {b[15:8], c} + 40'(d);
        end
        A_ERRCLR: mem.clear_ranges();
        A_MEMHOLD: begin
          mem.hold_r_ids = a[15:0];
          mem.hold_w = a[16];
          mem.hold_b = a[17];
          mem.hold_r_on_error = b[0];
          mem.hold_b_on_error = b[1];
          $display("memory: hold R ids %04h W %b B %b, on error R %b B %b at cycle %0d", a[15:0],
                   a[16], a[17], b[0], b[1], cycle);
        end
        A_DRAMWR: begin
          // a 64-bit word written by the host while the test runs
          mem.mem[mem.word_index(DRAM_BASE + 40'(a))][64*a[3]+:64] = {c, b};
        end
        A_AXICNT: begin
          int unsigned rise = axi_count(a[4:0]) - kept_axi[a[4:0]];
          if (a[8]) begin
            kept_axi[a[4:0]] = axi_count(a[4:0]);
          end else begin
            $display("action %0d: %0d handshakes of count %0d since it was kept", i, rise, a[4:0]);
            check(rise >= b && rise <= c, $sformatf(
                  "action %0d: %0d handshakes of count %0d since it was kept, expected %0d to %0d",
                  i, rise, a[4:0], b, c));
          end
        end
        A_RDWIN: begin
          mem.window_valid[a] = d != 0;
          mem.window_lo[a] = {b[7:0], c};
          mem.window_hi[a] = {b[7:0], c} + 40'(d);
        end
        A_DOORBELL: begin
          host.write(CSR_RING_TAIL, a);
          doorbell_cycle = host.write_done_cycle;
        end
        A_RESET: global_reset(a, b[11:0], c, b[16]);
        A_CHKERRADDR: begin
          logic [31:0] low, high;
          logic [39:0] want = a[0] ? mem.wr_err_addr : mem.rd_err_addr;
          bit seen = a[0] ? mem.wr_err_seen : mem.rd_err_seen;
          csr_read(CSR_ERR_ADDR_LO, low);
          csr_read(CSR_ERR_ADDR_HI, high);
          check(seen && {high[7:0], low} == want, $sformatf(
                "action %0d: ERR_ADDR %h, first failing burst %h (seen %b)",
                i,
                {
                  high[7:0], low
                },
                want,
                seen
                ));
          mem.rd_err_seen = 0;
          mem.wr_err_seen = 0;
        end
        A_WAITARID: begin
          longint unsigned start = cycle;
          while (mem.ar_outst[a[3:0]] == 0 && cycle - start < b) @(posedge clk);
          check(mem.ar_outst[a[3:0]] != 0, $sformatf("action %0d: no read with ID %0d", i, a));
        end
        A_DESCOUT:
        check(mem.ar_outst[1] != 0, $sformatf(
              "action %0d: descriptor fetch no longer outstanding", i));
        A_MEMBUSY:
        check((a[0] && mem.rd_outst != 0) || (a[1] && mem.wr_outst != 0), $sformatf(
              "action %0d: no burst outstanding (%0d reads, %0d writes)",
              i,
              mem.rd_outst,
              mem.wr_outst
              ));
        A_RACE: race_clear(a, b, c);
        A_MEMCHK: check_memory();
        A_CNT: begin
          counter_read(a, value);
          $display("counter %0d = %0d", a, value);
          check(value >= 64'(b) && (c == 32'hffff_ffff || value <= 64'(c)), $sformatf(
                "action %0d: counter %0d = %0d, expected %0d to %0d", i, a, value, b, c));
        end
        A_MEASURE: begin
          longint unsigned cycles = irq_cycle - doorbell_cycle;
          real percent;
          string label = c[31] ? $sformatf(" case %0d", c[30:0]) : "";
          string target = b != 0 ? $sformatf(", target %0d%%", b) : "";
          counter_read(CNT_ROWS, value);
          percent = cycles == 0 ? 0.0 : 100.0 * real'(value) / real'(cycles);
          $display(
              "MEASURED %s%s: utilization %0.1f%% (rows %0d, cycles %0d from doorbell to interrupt%s)",
              test_name, label, percent, value, cycles, target);
          if (a != 0) check(value == 64'(a), $sformatf("ROWS %0d, expected %0d", value, a));
          if (b != 0) check(percent >= real'(b), $sformatf(
                "utilization %0.1f%% is below the target of %0d%%", percent, b));
        end
        A_WRBURSTS: begin
          int unsigned total = 0;
          int unsigned hits = a >= 1 && a <= 256 ? mem.wr_hist[a-1] : 0;
          for (int n = 0; n < 256; n++) total += mem.wr_hist[n];
          check(total != 0 && 100 * hits >= b * total, $sformatf(
                "action %0d: %0d of %0d write bursts are %0d beats long, expected at least %0d%%",
                i,
                hits,
                total,
                a,
                b
                ));
        end
        A_NOTE: $display("note %0d at cycle %0d", a, cycle);
        A_HOLDCOV:
        $display(
            "MEASURED %s: %0d uncorrectable alarms inside the %0d-cycle hold after the last write response, the closest other one %0d cycles before that response",
            test_name,
            ue_in_hold,
            HOLD_CYCLES,
            ue_lead_min
        );
        A_FAULT: faults.apply(a[7:0], a[15:8], b, c, cycle);
        A_FAULTOFF: faults.release_site(a[7:0]);
        A_WAITEV: wait_event(i, a, b, c, d);
        A_EVCLR: faults.events_clear(a[4:0]);
        A_EVCHK: faults.events_check(i, a, b);
        A_RDSET: begin
          logic [31:0] field;
          csr_read(a[11:0], data);
          field = data & c;
          for (int shift = 0; shift < 32 && c != 0 && !c[shift]; shift++) field = field >> 1;
          check(field < 32 && b[field[4:0]], $sformatf(
                "action %0d: CSR %03h = %08h, field %0d not among %08h", i, a[11:0], data, field, b
                ));
        end
        A_STWAIT: begin
          longint unsigned start = a[0] ? host.write_done_cycle : reset_release_cycle;
          if (a[1]) begin
            while (!irq && cycle - start < d) @(posedge clk);
            csr_read(CSR_STATUS, data);
          end else begin
            do begin
              csr_read(CSR_STATUS, data);
            end while ((data & b) != c && cycle - start < d);
          end
          check((data & b) == c && (!a[1] || irq), $sformatf(
                "action %0d: STATUS %08h never matched %08h under %08h (irq %b)", i, data, c, b, irq
                ));
          if ((data & b) == c && (!a[1] || irq)) begin
            longint unsigned elapsed = a[1] ? irq_rise_cycle - start : cycle - start;
            $display(
                "MEASURED selftest_cycles %s: %0d (%s)",
                a[0] ? "from CTRL.SELFTEST" : "from reset release",
                elapsed,
                a[1] ? "to the rise of irq" : "STATUS polled, so up to one CSR read late"
            );
            // bits 31:16 give the least number of cycles, and then the limit is a bound too
            if (a[31:16] != 0) check(elapsed >= a[31:16] && elapsed <= d, $sformatf(
                  "action %0d: self-test ended after %0d cycles, expected %0d to %0d",
                  i, elapsed, a[31:16], d));
          end
        end
        A_RATE: begin
          // a counter (or, with bit 31, a fixed count of output rows) over a counter
          logic [63:0] over;
          real rate;
          string name = a[31] ? "output rows" : COUNTER_NAMES[a[4:0]];
          if (a[31]) value = 64'(a[30:0]);
          else counter_read(a, value);
          counter_read(b, over);
          rate = over == 0 ? 0.0 : real'(value) / real'(over);
          $display("MEASURED %s: %s per %s cycle %0.3f (%0d over %0d)%s", test_name, name,
                   COUNTER_NAMES[b[4:0]], rate, value, over,
                   c != 0 ? $sformatf(", least %0.3f", real'(c) / 1000.0) : "");
          check(over != 0 && real'(value) * 1000.0 >= real'(c) * real'(over), $sformatf(
                "action %0d: %s per %s cycle is %0.3f, below %0.3f",
                i,
                name,
                COUNTER_NAMES[b[4:0]],
                rate,
                real'(c) / 1000.0
                ));
        end
        A_CNTKEEP: begin
          counter_read(a, value);
          kept_counts[a[4:0]] = value;
          $display("counter %0d = %0d, kept", a, value);
        end
        A_CNTREL: begin
          // bit 0 of d raises the upper bound by the B grants lost since the last BLOST clear
          longint rise;
          longint high = longint'(signed'(c)) + (d[0] ? longint'(b_grant_lost) : 0);
          counter_read(a, value);
          rise = longint'(value) - longint'(kept_counts[a[4:0]]);
          $display("counter %0d = %0d, %0d over the kept value", a, value, rise);
          check(rise >= longint'(signed'(b)) && (c == 32'hffff_ffff || rise <= high), $sformatf(
                "action %0d: counter %0d is %0d over the kept value, expected %0d to %0d",
                i, a, rise, signed'(b), high));
        end
        A_BLOST: begin
          if (!a[0]) begin
            b_grant_lost = 0;
          end else begin
            $display("action %0d: %0d B read requests without a grant in their cycle", i,
                     b_grant_lost);
            check(b_grant_watched && b_grant_lost >= b &&
                      (c == 32'hffff_ffff || b_grant_lost <= c), $sformatf(
                  "action %0d: %0d B grants lost, expected %0d to %0d (watch bound %b)",
                  i, b_grant_lost, b, c, b_grant_watched));
          end
        end
        A_WEARLY: begin
          $display("memory: %0d write beats taken before their address", mem.early_beats);
          check(mem.early_beats >= a && mem.early_count == 0, $sformatf(
                "action %0d: %0d write beats taken before their address (least %0d), %0d not yet placed",
                i, mem.early_beats, a, mem.early_count));
        end
        A_COVER: begin
          // a selects the count: 0 aborts by job state, 1 grant patterns, 2 held reads
          // while all four ports request, 3 held reads in any cycle
          longint unsigned seen = a == 0 ? cover_aborts[b[2:0]]
                                : a == 1 ? cover_grants[b[3:0]]
                                : a == 2 ? cover_held_all : cover_held_any;
          string what = a == 0 ? "CTRL.ABORT in job state"
                      : a == 1 ? "grant pattern"
                      : a == 2 ? "all-request cycle with held reads, kind"
                      : "cycle with a held read request, kind";
          $display("action %0d: %0s %0d sampled %0d times", i, what, b, seen);
          check(cover_watched && seen >= c, $sformatf(
                "action %0d: %0s %0d sampled %0d times, expected at least %0d (watch bound %b)",
                i, what, b, seen, c, cover_watched));
        end
        A_MEMIDLE:
        check(
            mem.rd_outst == 0 && mem.wr_outst == 0, $sformatf(
            "action %0d: %0d reads and %0d writes still outstanding", i, mem.rd_outst, mem.wr_outst
            ));
        A_ZEROSTRB: begin
          if (!a[0])
            check(mem.zero_strobe_beats >= b && mem.zero_strobe_beats <= c, $sformatf(
                  "action %0d: %0d beats with zero strobes, expected %0d to %0d",
                  i,
                  mem.zero_strobe_beats,
                  b,
                  c
                  ));
          $display("zero-strobe beats %0d", mem.zero_strobe_beats);
          mem.zero_strobes_ok   = a[0];
          mem.zero_strobe_beats = 0;
        end
        A_WRAT: begin
          // A CSR write whose AW and W are taken exactly a cycles (signed)
          // after the last beat of the next descriptor. The write is placed
          // from the first beat, so the eight beats must come back to back,
          // and the offset seen is checked.
          longint unsigned start = cycle;
          longint first_beat = -1, last_beat = -1, aw_at = -1, w_at = -1;
          longint target;
          while (first_beat < 0 && cycle - start < 100000) begin
            @(negedge clk);
            if (m_axi_rvalid && m_axi_rready && m_axi_rid == 4'd1) begin
              first_beat = longint'(cycle);
              if (m_axi_rlast) last_beat = first_beat;
            end
          end
          target = first_beat + 7 + longint'(signed'(a));
          if (first_beat < 0 || target - 1 < first_beat) begin
            check(0, $sformatf(
                  "action %0d: no descriptor beat, or offset %0d is too early", i, signed'(a)));
          end else begin
            fork
              begin
                while ((last_beat < 0 || aw_at < 0 || w_at < 0) && cycle - start < 200000) begin
                  @(negedge clk);
                  if (last_beat < 0 && m_axi_rvalid && m_axi_rready && m_axi_rid == 4'd1 &&
                      m_axi_rlast)
                    last_beat = longint'(cycle);
                  if (aw_at < 0 && s_axil_awvalid && s_axil_awready) aw_at = longint'(cycle);
                  if (w_at < 0 && s_axil_wvalid && s_axil_wready) w_at = longint'(cycle);
                end
              end
              begin
                while (longint'(cycle) < target - 1) @(negedge clk);
                host.write(b[11:0], c);
              end
            join
            $display("action %0d: CSR %03h written %0d cycles after the last descriptor beat", i,
                     b[11:0], (aw_at > w_at ? aw_at : w_at) - last_beat);
            check(last_beat >= 0 && aw_at == w_at && aw_at - last_beat == longint'(signed'(a)),
                  $sformatf(
                  "action %0d: write taken at %0d and %0d, last beat at %0d, offset %0d wanted",
                  i,
                  aw_at,
                  w_at,
                  last_beat,
                  signed'(a)
                  ));
          end
        end
        A_MARK: mark();
        A_STAMPCLR: stamps_clear();
        A_GAP: gap(i, a, b, c, d);
        A_ATSTAMP: at_stamp(i, a, b, c);
        A_RDAT: timed_read(i, a, b, c, d);
        A_SPMFLIP: spm_flip(a, b, c);
        A_SPMPEEK: spm_peek(i, a, b, c, d);
        A_SKIPIF: begin
          // the branch of a test that accepts more than one outcome
          csr_read(a[11:0], data);
          $display("action %0d: CSR %03h = %08h, %0s the next %0d actions", i, a[11:0], data,
                   (data & b) == c ? "skips" : "runs", d);
          if ((data & b) == c) i += int'(d);
        end
        default: begin
          $display("ERROR: action %0d: unknown code %0d", i, op);
          mismatches++;
          return;
        end
      endcase
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("CASEDIR=%s", case_dir)) case_dir = ".";
    void'($value$plusargs("MAXCYCLES=%d", max_cycles));
    for (int i = 0; i < MAX_ACTIONS; i++) actions[i] = '0;
    for (int i = 0; i < MAX_EXPECT; i++) expected[i] = '1;
    mem.clear_memory();
    mem.clear_ranges();
    mem.clear_windows();
    mem.clear_records();
    mem.load({case_dir, "/dram.hex"});
    $readmemh({case_dir, "/actions.hex"}, actions);
    $readmemh({case_dir, "/expect.hex"}, expected);

    // Power-on reset: rst_n rises and falls before the first clock edge, so
    // that both edges reach the random start state of the design
    #0.2;
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    wait_cycles(10);
    #0.1;
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
    reset_release_cycle = cycle;
    run_actions();

    check(mem.rd_outst == 0 && mem.wr_outst == 0, $sformatf(
          "%0d reads and %0d writes still outstanding at the end", mem.rd_outst, mem.wr_outst));
    print_records();
    cover_report();
    mismatches += host.errors + mem.errors + faults.errors + upsets.errors;
    if (mismatches == 0) begin
      $display("PASS %s: %0d checks", test_name, checks);
    end else begin
      $error("FAIL %s: %0d of %0d checks failed (%0d BFM errors)", test_name, mismatches, checks,
             host.errors + mem.errors);
      $display("FAIL %s: %0d checks, %0d mismatches", test_name, checks, mismatches);
    end
    $finish;
  end

endmodule

bind tad_top tad_axi_checker u_axi_checker (.*);
bind tad_top tad_axil_checker u_axil_checker (.*);
