// Unit testbench of tad_csr and tad_safe
module tb_csr;

  `include "tad_defs.vh"
  `include "tad_csr.vh"

  localparam int WATCHDOG_CYCLES = 200000;
  localparam logic [31:0] BUILD_EXPECT = (32'(TAD_L) << 24) |
      (32'(TAD_SPM_BYTES / 1024) << 8) | 32'(TAD_CHANNELS);

  logic clk = 1'b0;
  logic rst_in_n = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Host side
  logic [11:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [11:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
  logic irq;

  // tad_cmd side, driven by the testbench
  logic [15:0] cmd_ring_head = '0;
  logic [15:0] cmd_cur_index = '0;
  logic cmd_busy = 1'b0;
  logic cmd_idle = 1'b1;
  logic cmd_halted = 1'b0;
  logic cmd_aborting = 1'b0;
  logic cmd_job_done = 1'b0;
  logic cmd_job_irq = 1'b0;
  logic cmd_job_error = 1'b0;
  logic [4:0] cmd_job_cause = '0;
  logic [15:0] cmd_job_index = '0;
  logic [15:0] cmd_job_tag = '0;
  logic [39:0] cmd_job_addr = '0;
  logic [31:0] cmd_job_detail = '0;
  logic spm_filled = 1'b0;
  logic spm_inj_done = 1'b0;
  logic acc_inj_done = 1'b0;
  logic [15:0] events = '0;

  // Safety sources
  logic spm_ce = 1'b0;
  logic spm_ue = 1'b0;
  logic [TAD_SPM_WORD_AW-1:0] spm_err_addr = '0;
  logic [7:0] spm_err_syn = '0;
  logic acc_ce = 1'b0;
  logic acc_ue = 1'b0;
  logic [15:0] acc_err_addr = '0;
  logic [6:0] acc_err_syn = '0;
  logic [8:0] unit_alarm = '0;

  // Between the units
  logic csr_enable;
  logic [39:0] csr_ring_base;
  logic [15:0] csr_ring_size;
  logic [15:0] csr_ring_tail;
  logic csr_doorbell;
  logic csr_abort;
  logic csr_resume;
  logic csr_skip;
  logic csr_selftest;
  logic csr_inj_arm;
  logic csr_inj_target;
  logic csr_inj_double;
  logic [6:0] csr_inj_bit0;
  logic [6:0] csr_inj_bit1;
  logic [31:0] csr_inj_addr;
  logic [TAD_ALM_BITS-1:0] safe_alarm;
  logic safe_fatal;
  logic [TAD_ALM_BITS-1:0] csr_alarm_clear;
  logic safe_log_valid;
  logic [4:0] safe_log_cause;
  logic [39:0] safe_log_addr;
  logic [31:0] safe_log_detail;
  logic safe_ev_ecc_ce;
  logic safe_ev_ecc_ue;
  logic safe_ev_residue;
  logic safe_ev_transport;
  logic safe_ev_lockstep;
  logic res_residue;
  logic res_transport;
  logic alarm_ce;
  logic alarm_ue;
  logic safe_abort_req;
  logic [4:0] safe_abort_cause;

  tad_sync_rst u_sync_rst (
      .clk               (clk),
      .tad_sync_rst_in_n (rst_in_n),
      .tad_sync_rst_out_n(rst_n)
  );

  tad_csr dut_csr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axil_awaddr           (awaddr),
      .s_axil_awprot           (3'b000),
      .s_axil_awvalid          (awvalid),
      .s_axil_awready          (awready),
      .s_axil_wdata            (wdata),
      .s_axil_wstrb            (wstrb),
      .s_axil_wvalid           (wvalid),
      .s_axil_wready           (wready),
      .s_axil_bresp            (bresp),
      .s_axil_bvalid           (bvalid),
      .s_axil_bready           (bready),
      .s_axil_araddr           (araddr),
      .s_axil_arprot           (3'b000),
      .s_axil_arvalid          (arvalid),
      .s_axil_arready          (arready),
      .s_axil_rdata            (rdata),
      .s_axil_rresp            (rresp),
      .s_axil_rvalid           (rvalid),
      .s_axil_rready           (rready),
      .irq                     (irq),
      .tad_csr_enable          (csr_enable),
      .tad_csr_ring_base       (csr_ring_base),
      .tad_csr_ring_size       (csr_ring_size),
      .tad_csr_ring_tail       (csr_ring_tail),
      .tad_csr_doorbell        (csr_doorbell),
      .tad_csr_abort           (csr_abort),
      .tad_csr_resume          (csr_resume),
      .tad_csr_skip            (csr_skip),
      .tad_csr_selftest        (csr_selftest),
      .tad_cmd_ring_head       (cmd_ring_head),
      .tad_cmd_cur_index       (cmd_cur_index),
      .tad_cmd_busy            (cmd_busy),
      .tad_cmd_idle            (cmd_idle),
      .tad_cmd_halted          (cmd_halted),
      .tad_cmd_aborting        (cmd_aborting),
      .tad_cmd_job_done        (cmd_job_done),
      .tad_cmd_job_irq         (cmd_job_irq),
      .tad_cmd_job_error       (cmd_job_error),
      .tad_cmd_job_cause       (cmd_job_cause),
      .tad_cmd_job_index       (cmd_job_index),
      .tad_cmd_job_tag         (cmd_job_tag),
      .tad_cmd_job_addr        (cmd_job_addr),
      .tad_cmd_job_detail      (cmd_job_detail),
      .tad_spm_filled          (spm_filled),
      .tad_csr_inj_arm         (csr_inj_arm),
      .tad_csr_inj_target      (csr_inj_target),
      .tad_csr_inj_double      (csr_inj_double),
      .tad_csr_inj_bit0        (csr_inj_bit0),
      .tad_csr_inj_bit1        (csr_inj_bit1),
      .tad_csr_inj_addr        (csr_inj_addr),
      .tad_spm_inj_done        (spm_inj_done),
      .tad_acc_inj_done        (acc_inj_done),
      .tad_safe_alarm          (safe_alarm),
      .tad_safe_fatal          (safe_fatal),
      .tad_csr_alarm_clear     (csr_alarm_clear),
      .tad_safe_log_valid      (safe_log_valid),
      .tad_safe_log_cause      (safe_log_cause),
      .tad_safe_log_addr       (safe_log_addr),
      .tad_safe_log_detail     (safe_log_detail),
      .tad_cmd_ev_busy         (events[TAD_CNT_BUSY]),
      .tad_opf_ev_issue        (events[TAD_CNT_ROWS]),
      .tad_opf_ev_active       (events[TAD_CNT_MAC_ACTIVE]),
      .tad_opf_ev_stall_a      (events[TAD_CNT_STALL_A]),
      .tad_opf_ev_stall_b      (events[TAD_CNT_STALL_B]),
      .tad_opf_ev_stall_param  (events[TAD_CNT_STALL_PARAM]),
      .tad_opf_ev_stall_spacing(events[TAD_CNT_STALL_SPACING]),
      .tad_opf_ev_stall_credit (events[TAD_CNT_STALL_CREDIT]),
      .tad_dma_ev_rd_beat      (events[TAD_CNT_DMA_RD_BYTES]),
      .tad_dma_ev_wr_beat      (events[TAD_CNT_DMA_WR_BYTES]),
      .tad_safe_ev_ecc_ce      (safe_ev_ecc_ce),
      .tad_safe_ev_ecc_ue      (safe_ev_ecc_ue),
      .tad_safe_ev_residue     (safe_ev_residue),
      .tad_safe_ev_transport   (safe_ev_transport),
      .tad_safe_ev_lockstep    (safe_ev_lockstep)
  );

  tad_res_alarm dut_res (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tad_spm_alm_transport  (unit_alarm[0]),
      .tad_dma_alm_transport  (unit_alarm[1]),
      .tad_opf_alm_transport  (unit_alarm[2]),
      .tad_array_alm_residue  (unit_alarm[3]),
      .tad_array_alm_transport(unit_alarm[4]),
      .tad_acc_alm_residue    (unit_alarm[5]),
      .tad_acc_alm_transport  (unit_alarm[6]),
      .tad_ppu_alm_residue    (unit_alarm[7]),
      .tad_ppu_alm_transport  (unit_alarm[8]),
      .tad_res_alm_residue    (res_residue),
      .tad_res_alm_transport  (res_transport)
  );

  tad_safe dut_safe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tad_spm_ce           (spm_ce),
      .tad_spm_ue           (spm_ue),
      .tad_spm_err_addr     (spm_err_addr),
      .tad_spm_err_syn      (spm_err_syn),
      .tad_acc_ce           (acc_ce),
      .tad_acc_ue           (acc_ue),
      .tad_acc_err_addr     (acc_err_addr),
      .tad_acc_err_syn      (acc_err_syn),
      .tad_res_alm_residue  (res_residue),
      .tad_res_alm_transport(res_transport),
      .tad_cmd_busy         (cmd_busy),
      .tad_cmd_aborting     (cmd_aborting),
      .alarm_ce             (alarm_ce),
      .alarm_ue             (alarm_ue),
      .tad_safe_alarm       (safe_alarm),
      .tad_csr_alarm_clear  (csr_alarm_clear),
      .tad_safe_abort_req   (safe_abort_req),
      .tad_safe_abort_cause (safe_abort_cause),
      .tad_safe_fatal       (safe_fatal),
      .tad_safe_log_valid   (safe_log_valid),
      .tad_safe_log_cause   (safe_log_cause),
      .tad_safe_log_addr    (safe_log_addr),
      .tad_safe_log_detail  (safe_log_detail),
      .tad_safe_ev_ecc_ce   (safe_ev_ecc_ce),
      .tad_safe_ev_ecc_ue   (safe_ev_ecc_ue),
      .tad_safe_ev_residue  (safe_ev_residue),
      .tad_safe_ev_transport(safe_ev_transport),
      .tad_safe_ev_lockstep (safe_ev_lockstep)
  );

  // Checks
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_csr: %s", what);
    end
  endtask

  task automatic check_eq(input logic [63:0] seen, input logic [63:0] expected, input string what);
    check(seen === expected, $sformatf("%s: seen %h, expected %h", what, seen, expected));
  endtask

  // Pulse monitors
  int doorbells = 0;
  int aborts = 0;
  int resumes = 0;
  int skips = 0;
  int selftests = 0;
  int resume_with_skip = 0;
  int abort_reqs = 0;
  logic [4:0] last_abort_cause = '0;
  int log_entries = 0;
  logic [4:0] last_log_cause = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      doorbells <= doorbells + int'(csr_doorbell);
      aborts <= aborts + int'(csr_abort);
      resumes <= resumes + int'(csr_resume);
      skips <= skips + int'(csr_skip);
      selftests <= selftests + int'(csr_selftest);
      resume_with_skip <= resume_with_skip + int'(csr_resume && csr_skip);
      if (safe_abort_req) begin
        abort_reqs <= abort_reqs + 1;
        last_abort_cause <= safe_abort_cause;
      end
      if (safe_log_valid) begin
        log_entries <= log_entries + 1;
        last_log_cause <= safe_log_cause;
      end
    end
  end

  // Host tasks with random order of AW and W and random response stalls
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    int aw_delay = $urandom_range(0, 2);
    int w_delay = $urandom_range(0, 2);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        @(negedge clk);
        awaddr  = addr;
        awvalid = 1'b1;
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        repeat (w_delay) @(negedge clk);
        @(negedge clk);
        wdata  = data;
        wstrb  = strb;
        wvalid = 1'b1;
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid = 1'b0;
      end
    join
    bready = ($urandom_range(0, 3) != 0);
    while (1) begin
      @(posedge clk);
      if (bvalid && bready) break;
      @(negedge clk);
      bready = ($urandom_range(0, 3) != 0);
    end
    check_eq(bresp, 2'b00, "BRESP");
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = ($urandom_range(0, 3) != 0);
    while (1) begin
      @(posedge clk);
      if (rvalid && rready) break;
      @(negedge clk);
      rready = ($urandom_range(0, 3) != 0);
    end
    data = rdata;
    check_eq(rresp, 2'b00, "RRESP");
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] data;
    axil_read(addr, data);
    check_eq(data, expected, $sformatf("read %03h %s", addr, what));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One-cycle input pulses, driven between edges
  task automatic job_end(input bit error, input bit want_irq, input logic [4:0] cause,
                         input logic [15:0] index, input logic [15:0] tag, input logic [39:0] addr,
                         input logic [31:0] detail);
    cmd_job_done = 1'b1;
    cmd_job_error = error;
    cmd_job_irq = want_irq;
    cmd_job_cause = cause;
    cmd_job_index = index;
    cmd_job_tag = tag;
    cmd_job_addr = addr;
    cmd_job_detail = detail;
    @(negedge clk);
    cmd_job_done  = 1'b0;
    cmd_job_error = 1'b0;
    cmd_job_irq   = 1'b0;
  endtask

  // Start a write and return at the negedge before the cycle that performs it
  task automatic start_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
  endtask

  task automatic finish_write();
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_in_n = 1'b0;
    idle(3);
    rst_in_n = 1'b1;
    idle(3);
  endtask

  // Watchdog on the whole run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("tb_csr: cycle watchdog expired");
    $finish;
  end

  // Tests
  logic [11:0] unmapped[8] = '{
      12'h048,
      12'h04C,
      12'h058,
      12'h05C,
      12'h0FC,
      12'h180,
      12'h800,
      12'hFFC
  };

  logic [31:0] data;
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] value;
  int edges;

  // A read presented during reset waits with its valid high and is taken
  // in the first cycle after the synchronized release
  task automatic release_with_read(input logic [11:0] addr, input logic [31:0] expected,
                                   input string what);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    idle(4);
    check(!arready && !awready && !wready, {"readies low in reset, ", what});
    check(!bvalid && !rvalid, {"responses low in reset, ", what});
    rst_in_n = 1'b1;
    edges = 0;
    while (1) begin
      @(posedge clk);
      edges++;
      if (arvalid && arready) break;
      if (edges > 10) break;
    end
    check_eq(edges, 3, {"rising edges from reset release to the first transfer, ", what});
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    check_eq(rdata, expected, {"first read after reset, ", what});
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic test_reset_release();
    release_with_read(TAD_CSR_ID, TAD_ID_VALUE, "power-on");
  endtask

  // Reset after a write was accepted and before its response: no response
  // comes out of reset, and the host, reset with the engine, goes on
  task automatic test_reset_mid_write();
    start_write(TAD_CSR_IRQ_ENABLE, 32'h3F);
    rst_in_n = 1'b0;
    @(negedge clk);
    check(!bvalid, "no write response once reset");
    release_with_read(TAD_CSR_IRQ_ENABLE, 0, "mid-write");
    idle(2);
    check(!bvalid, "no stale write response after reset");
    axil_write(TAD_CSR_IRQ_ENABLE, 32'h3F);
    expect_reg(TAD_CSR_IRQ_ENABLE, 32'h3F, "write after reset");
    axil_write(TAD_CSR_IRQ_ENABLE, 0);
  endtask

  task automatic test_reset_values();
    logic [11:0] addr;
    expect_reg(TAD_CSR_ID, TAD_ID_VALUE, "ID");
    expect_reg(TAD_CSR_BUILD, BUILD_EXPECT, "BUILD");
    expect_reg(TAD_CSR_CTRL, 0, "CTRL");
    expect_reg(TAD_CSR_STATUS, 32'h01, "STATUS before zero-fill");
    spm_filled = 1'b1;
    expect_reg(TAD_CSR_STATUS, 32'h11, "STATUS after zero-fill");
    expect_reg(TAD_CSR_RING_BASE_LO, 0, "RING_BASE_LO");
    expect_reg(TAD_CSR_RING_BASE_HI, 0, "RING_BASE_HI");
    expect_reg(TAD_CSR_RING_SIZE, 0, "RING_SIZE");
    expect_reg(TAD_CSR_RING_HEAD, 0, "RING_HEAD");
    expect_reg(TAD_CSR_RING_TAIL, 0, "RING_TAIL");
    expect_reg(TAD_CSR_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(TAD_CSR_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_reg(TAD_CSR_LAST_JOB, 0, "LAST_JOB");
    expect_reg(TAD_CSR_ERR_INFO, 0, "ERR_INFO");
    expect_reg(TAD_CSR_ERR_ADDR_LO, 0, "ERR_ADDR_LO");
    expect_reg(TAD_CSR_ERR_ADDR_HI, 0, "ERR_ADDR_HI");
    expect_reg(TAD_CSR_ERR_DETAIL, 0, "ERR_DETAIL");
    expect_reg(TAD_CSR_ALARM, 0, "ALARM");
    expect_reg(TAD_CSR_LAST_CAUSE, 0, "LAST_CAUSE");
    expect_reg(TAD_CSR_INJ_CTRL, 0, "INJ_CTRL");
    expect_reg(TAD_CSR_INJ_ADDR, 0, "INJ_ADDR");
    for (int index = 0; index < 2 * TAD_CNT_NUM; index++) begin
      expect_reg(TAD_CSR_CNT_BASE + 12'(4 * index), 0, "counter word");
    end
    foreach (unmapped[index]) expect_reg(unmapped[index], 0, "unmapped");
    check(!irq && !alarm_ce && !alarm_ue && !safe_fatal, "outputs low after reset");
    check(
        !csr_enable && csr_ring_base == 0 && csr_ring_size == 0 && csr_ring_tail == 0 &&
          !csr_inj_arm,
        "control outputs after reset");
  endtask

  task automatic test_access_types();
    int prior;

    // RW registers keep only their fields
    axil_write(TAD_CSR_RING_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(TAD_CSR_RING_BASE_LO, 32'hFFFF_FF80, "RING_BASE_LO mask");
    axil_write(TAD_CSR_RING_BASE_HI, 32'hFFFF_FFFF);
    expect_reg(TAD_CSR_RING_BASE_HI, 32'h0000_00FF, "RING_BASE_HI mask");
    check_eq(csr_ring_base, 40'hFF_FFFF_FF80, "ring base output");
    axil_write(TAD_CSR_RING_BASE_LO, 32'h1234_5680);
    axil_write(TAD_CSR_RING_BASE_HI, 32'h0000_0042);
    check_eq(csr_ring_base, 40'h42_1234_5680, "ring base output");
    axil_write(TAD_CSR_RING_SIZE, 32'hFFFF_FFFF);
    expect_reg(TAD_CSR_RING_SIZE, 32'h0000_FFFF, "RING_SIZE mask");
    axil_write(TAD_CSR_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(TAD_CSR_IRQ_ENABLE, 32'h0000_003F, "IRQ_ENABLE mask");
    axil_write(TAD_CSR_IRQ_ENABLE, 0);
    axil_write(TAD_CSR_INJ_ADDR, 32'hFFFF_FFFF);
    expect_reg(TAD_CSR_INJ_ADDR, 32'hFFFF_FFFF, "INJ_ADDR");

    // Byte strobes on RW fields
    axil_write(TAD_CSR_INJ_ADDR, 32'h1234_5678, 4'b0101);
    expect_reg(TAD_CSR_INJ_ADDR, 32'hFF34_FF78, "INJ_ADDR strobes");
    axil_write(TAD_CSR_RING_SIZE, 32'h0000_0000, 4'b0010);
    expect_reg(TAD_CSR_RING_SIZE, 32'h0000_00FF, "RING_SIZE strobes");
    axil_write(TAD_CSR_INJ_ADDR, 32'h0000_0000, 4'b0000);
    expect_reg(TAD_CSR_INJ_ADDR, 32'hFF34_FF78, "INJ_ADDR no strobes");

    // CTRL: ENABLE is RW, the rest pulse and read as zero
    prior = aborts;
    axil_write(TAD_CSR_CTRL, 32'h0000_0001);
    check(csr_enable, "ENABLE output");
    expect_reg(TAD_CSR_CTRL, 32'h1, "CTRL with ENABLE");
    axil_write(TAD_CSR_CTRL, 32'h0000_0000, 4'b0000);
    check(csr_enable, "ENABLE kept with no strobe");
    axil_write(TAD_CSR_CTRL, 32'hFFFF_FFFE);
    check(!csr_enable, "ENABLE cleared");
    expect_reg(TAD_CSR_CTRL, 32'h0, "CTRL pulses read as zero");
    check_eq(aborts, prior + 1, "ABORT pulse");

    // RO registers ignore writes
    axil_write(TAD_CSR_ID, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_BUILD, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_STATUS, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_RING_HEAD, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_LAST_JOB, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_ERR_ADDR_LO, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_ERR_ADDR_HI, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_ERR_DETAIL, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_LAST_CAUSE, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_CNT_BASE, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_CNT_BASE + 12'd4, 32'hFFFF_FFFF);
    axil_write(12'h048, 32'hFFFF_FFFF);
    expect_reg(TAD_CSR_ID, TAD_ID_VALUE, "ID after write");
    expect_reg(TAD_CSR_BUILD, BUILD_EXPECT, "BUILD after write");
    expect_reg(TAD_CSR_STATUS, 32'h11, "STATUS after write");
    expect_reg(TAD_CSR_RING_HEAD, 0, "RING_HEAD after write");
    expect_reg(TAD_CSR_LAST_JOB, 0, "LAST_JOB after write");
    expect_reg(TAD_CSR_ERR_ADDR_LO, 0, "ERR_ADDR_LO after write");
    expect_reg(TAD_CSR_ERR_ADDR_HI, 0, "ERR_ADDR_HI after write");
    expect_reg(TAD_CSR_ERR_DETAIL, 0, "ERR_DETAIL after write");
    expect_reg(TAD_CSR_LAST_CAUSE, 0, "LAST_CAUSE after write");
    expect_reg(TAD_CSR_CNT_BASE, 0, "counter after write");
    expect_reg(12'h048, 0, "unmapped after write");

    // STATUS and RING_HEAD follow their sources
    cmd_idle = 1'b0;
    cmd_busy = 1'b1;
    cmd_halted = 1'b1;
    cmd_aborting = 1'b1;
    cmd_ring_head = 16'h1234;
    expect_reg(TAD_CSR_STATUS, 32'h96, "STATUS busy, halted, aborting");
    expect_reg(TAD_CSR_RING_HEAD, 32'h1234, "RING_HEAD");
    cmd_idle = 1'b1;
    cmd_busy = 1'b0;
    cmd_halted = 1'b0;
    cmd_aborting = 1'b0;
    cmd_ring_head = 16'h0;
  endtask

  task automatic test_ring_and_pulses();
    int prior;
    axil_write(TAD_CSR_RING_SIZE, 8);
    prior = doorbells;
    axil_write(TAD_CSR_RING_TAIL, 5);
    check_eq(doorbells, prior + 1, "doorbell on an accepted tail");
    check_eq(csr_ring_tail, 5, "tail output");
    axil_write(TAD_CSR_RING_TAIL, 8);
    check_eq(doorbells, prior + 1, "no doorbell on a tail equal to the size");
    expect_reg(TAD_CSR_RING_TAIL, 5, "tail kept");
    axil_write(TAD_CSR_RING_TAIL, 32'h0001_0002);
    expect_reg(TAD_CSR_RING_TAIL, 2, "tail uses bits 15:0");
    check_eq(doorbells, prior + 2, "doorbell on a tail with upper bits");
    axil_write(TAD_CSR_RING_TAIL, 2);
    check_eq(doorbells, prior + 3, "doorbell on the same tail again");
    axil_write(TAD_CSR_RING_SIZE, 0);
    axil_write(TAD_CSR_RING_TAIL, 0);
    check_eq(doorbells, prior + 3, "no doorbell with a zero ring size");

    // RESUME and SKIP in one write pulse together, SELFTEST does nothing else
    prior = resume_with_skip;
    axil_write(TAD_CSR_CTRL, (1 << TAD_CTRL_RESUME) | (1 << TAD_CTRL_SKIP));
    check_eq(resume_with_skip, prior + 1, "RESUME and SKIP in one cycle");
    prior = selftests;
    axil_write(TAD_CSR_CTRL, 1 << TAD_CTRL_SELFTEST);
    check_eq(selftests, prior + 1, "SELFTEST pulse");
    idle(4);
    expect_reg(TAD_CSR_STATUS, 32'h11, "STATUS after self-test request");
    expect_reg(TAD_CSR_IRQ_STATUS, 0, "no STDONE");
  endtask

  task automatic test_irq_and_last_job();
    axil_write(TAD_CSR_IRQ_ENABLE, 1 << TAD_IRQ_DONE);
    @(negedge clk);
    job_end(0, 0, 0, 16'd3, 16'hBEEF, 0, 0);
    idle(1);
    check(!irq, "no DONE without the descriptor's interrupt bit");
    expect_reg(TAD_CSR_IRQ_STATUS, 0, "IRQ_STATUS, job without interrupt");
    expect_reg(TAD_CSR_LAST_JOB, 32'hBEEF_0003, "LAST_JOB");
    expect_reg(TAD_CSR_LAST_CAUSE, 0, "LAST_CAUSE success");
    @(negedge clk);
    job_end(0, 1, 0, 16'd4, 16'hCAFE, 0, 0);
    idle(1);
    check(irq, "irq on DONE");
    expect_reg(TAD_CSR_IRQ_STATUS, 1 << TAD_IRQ_DONE, "DONE");
    axil_write(TAD_CSR_IRQ_STATUS, 1 << TAD_IRQ_DONE);
    expect_reg(TAD_CSR_IRQ_STATUS, 0, "DONE cleared");
    check(!irq, "irq low after clear");

    // A failed job with the interrupt bit sets ERROR only
    @(negedge clk);
    job_end(1, 1, TAD_ERR_RD_SLVERR, 16'd5, 16'h0102, 40'h12_3456_7890, 32'h2);
    idle(1);
    check(!irq, "ERROR not enabled");
    expect_reg(TAD_CSR_IRQ_STATUS, 1 << TAD_IRQ_ERROR, "ERROR");
    expect_reg(TAD_CSR_LAST_JOB, 32'h0102_0005, "LAST_JOB after a failed job");
    expect_reg(TAD_CSR_LAST_CAUSE, TAD_ERR_RD_SLVERR, "LAST_CAUSE");
    axil_write(TAD_CSR_IRQ_ENABLE, 1 << TAD_IRQ_ERROR);
    check(irq, "irq on enabling a pending cause");
    axil_write(TAD_CSR_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_reg(TAD_CSR_IRQ_STATUS, 0, "all cleared");

    // A clear and a hardware set of DONE in one cycle leave DONE set
    start_write(TAD_CSR_IRQ_STATUS, 1 << TAD_IRQ_DONE);
    while (!dut_csr.tad_csr_wr_fire) @(negedge clk);
    job_end(0, 1, 0, 16'd6, 16'h0, 0, 0);
    finish_write();
    expect_reg(TAD_CSR_IRQ_STATUS, 1 << TAD_IRQ_DONE, "DONE kept when set and cleared at once");
    axil_write(TAD_CSR_IRQ_STATUS, 1 << TAD_IRQ_DONE);
    expect_reg(TAD_CSR_IRQ_STATUS, 0, "DONE cleared");
    axil_write(TAD_CSR_IRQ_ENABLE, 0);
  endtask

  task automatic test_error_log();
    // First error, then a later one only sets OVERFLOW
    axil_write(TAD_CSR_ERR_INFO, 1 << TAD_ERRI_VALID);
    @(negedge clk);
    job_end(1, 0, TAD_ERR_WR_DECERR, 16'h0021, 16'h0, 40'hAB_CDEF_0120, 32'h3);
    expect_reg(TAD_CSR_ERR_INFO, 32'h0021_0100 | TAD_ERR_WR_DECERR, "first error");
    expect_reg(TAD_CSR_ERR_ADDR_LO, 32'hCDEF_0120, "ERR_ADDR_LO");
    expect_reg(TAD_CSR_ERR_ADDR_HI, 32'h0000_00AB, "ERR_ADDR_HI");
    expect_reg(TAD_CSR_ERR_DETAIL, 32'h3, "ERR_DETAIL");
    @(negedge clk);
    job_end(1, 0, TAD_ERR_SHAPE, 16'h0022, 16'h0, 40'h0, 32'h0);
    expect_reg(TAD_CSR_ERR_INFO, 32'h0021_0300 | TAD_ERR_WR_DECERR, "later error sets OVERFLOW");
    expect_reg(TAD_CSR_ERR_ADDR_LO, 32'hCDEF_0120, "ERR_ADDR_LO kept");
    axil_write(TAD_CSR_ERR_INFO, 1 << TAD_ERRI_OVERFLOW);
    expect_reg(TAD_CSR_ERR_INFO, 32'h0021_0300 | TAD_ERR_WR_DECERR, "OVERFLOW alone is not W1C");
    axil_write(TAD_CSR_ERR_INFO, 1 << TAD_ERRI_VALID);
    expect_reg(TAD_CSR_ERR_INFO, 32'h0021_0000 | TAD_ERR_WR_DECERR, "VALID clears both");

    // A safety event and a job error in one cycle: the safety event is
    // logged and the job error, of the same cause, counts as a later error
    cmd_cur_index = 16'h0033;
    @(negedge clk);
    spm_err_addr = TAD_SPM_WORD_AW'(12'h5A5);
    spm_err_syn = 8'hC3;
    spm_ue = 1'b1;
    @(negedge clk);
    spm_ue = 1'b0;
    check(safe_log_valid, "log entry one cycle after the event");
    job_end(1, 0, TAD_ERR_ECC_UE, 16'h0033, 16'h0, 40'h0, 32'h0);
    expect_reg(TAD_CSR_ERR_INFO, 32'h0033_0300 | TAD_ERR_ECC_UE,
               "safety first, job error overflows");
    expect_reg(TAD_CSR_ERR_ADDR_LO, 32'h5A5 << 3, "scratchpad byte address");
    expect_reg(TAD_CSR_ERR_ADDR_HI, 0, "scratchpad address high");
    expect_reg(TAD_CSR_ERR_DETAIL, 32'hC3, "syndrome");
    check_eq(last_abort_cause, TAD_ERR_ECC_UE, "abort cause ECC_UE");

    // The same job error a cycle later still overflows
    axil_write(TAD_CSR_ERR_INFO, 1 << TAD_ERRI_VALID);
    axil_write(TAD_CSR_ALARM, 32'hFFFF_FFFF);
    @(negedge clk);
    acc_err_addr = 16'h1F07;
    acc_err_syn = 7'h55;
    acc_ue = 1'b1;
    @(negedge clk);
    acc_ue = 1'b0;
    @(negedge clk);
    job_end(1, 0, TAD_ERR_ECC_UE, 16'h0033, 16'h0, 40'h0, 32'h0);
    expect_reg(TAD_CSR_ERR_INFO, 32'h0033_0300 | TAD_ERR_ECC_UE,
               "job error after the safety entry");
    expect_reg(TAD_CSR_ERR_ADDR_LO, 32'h1F07, "accumulator channel and row");
    expect_reg(TAD_CSR_ERR_DETAIL, 32'h55, "accumulator syndrome");

    // Clear and new error in one cycle: the new error is the first one
    start_write(TAD_CSR_ERR_INFO, 1 << TAD_ERRI_VALID);
    while (!dut_csr.tad_csr_wr_fire) @(negedge clk);
    job_end(1, 0, TAD_ERR_ABORT, 16'h0044, 16'h0, 40'h0, 32'h0);
    finish_write();
    expect_reg(TAD_CSR_ERR_INFO, 32'h0044_0100 | TAD_ERR_ABORT, "error logged over a clear");
    axil_write(TAD_CSR_ERR_INFO, 1 << TAD_ERRI_VALID);
    axil_write(TAD_CSR_ALARM, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic test_alarms();
    int before_reqs;
    int before_logs;
    logic [31:0] info;

    // Corrected error: alarm_ce held, counted, never logged
    axil_write(TAD_CSR_IRQ_ENABLE, (1 << TAD_IRQ_ALARM_CE) | (1 << TAD_IRQ_ALARM_UE));
    before_reqs = abort_reqs;
    before_logs = log_entries;
    axil_read(TAD_CSR_ERR_INFO, info);
    @(negedge clk);
    spm_ce = 1'b1;
    @(negedge clk);
    spm_ce = 1'b0;
    idle(20);
    check(alarm_ce && !alarm_ue, "alarm_ce held");
    check(irq, "ALARM_CE interrupt");
    check_eq(abort_reqs, before_reqs, "no abort on a corrected error");
    check_eq(log_entries, before_logs, "corrected error not logged");
    expect_reg(TAD_CSR_ERR_INFO, info, "ERR_INFO unchanged by a corrected error");
    expect_reg(TAD_CSR_ALARM, (1 << TAD_ALM_CE) | (1 << TAD_ALM_ECC_CE), "ALARM after CE");
    expect_reg(TAD_CSR_IRQ_STATUS, 1 << TAD_IRQ_ALARM_CE, "IRQ ALARM_CE");
    axil_write(TAD_CSR_ALARM, 1 << TAD_ALM_ECC_CE);
    expect_reg(TAD_CSR_ALARM, 1 << TAD_ALM_CE, "source cleared, summary held");
    check(alarm_ce, "alarm_ce held until its own clear");
    axil_write(TAD_CSR_ALARM, 1 << TAD_ALM_CE);
    check(!alarm_ce, "alarm_ce cleared");
    expect_reg(TAD_CSR_ALARM, 0, "ALARM clear");

    // Clear and set of the same alarm in one cycle
    @(negedge clk);
    acc_ce = 1'b1;
    @(negedge clk);
    acc_ce = 1'b0;
    start_write(TAD_CSR_ALARM, (1 << TAD_ALM_CE) | (1 << TAD_ALM_ECC_CE));
    while (csr_alarm_clear == 0) @(negedge clk);
    acc_ce = 1'b1;
    @(negedge clk);
    acc_ce = 1'b0;
    finish_write();
    expect_reg(TAD_CSR_ALARM, (1 << TAD_ALM_CE) | (1 << TAD_ALM_ECC_CE),
               "alarm kept when set and cleared at once");
    axil_write(TAD_CSR_ALARM, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_IRQ_STATUS, 32'hFFFF_FFFF);

    // Residue and transport from any unit abort with their cause
    for (int unit = 0; unit < 9; unit++) begin
      bit residue = (unit == 3 || unit == 5 || unit == 7);
      before_reqs = abort_reqs;
      axil_write(TAD_CSR_IRQ_STATUS, 32'hFFFF_FFFF);
      @(negedge clk);
      unit_alarm[unit] = 1'b1;
      @(negedge clk);
      unit_alarm[unit] = 1'b0;
      idle(3);
      check_eq(abort_reqs, before_reqs + 1, $sformatf("abort request from unit %0d", unit));
      check_eq(last_abort_cause, residue ? TAD_ERR_RESIDUE : TAD_ERR_TRANSPORT, $sformatf(
               "abort cause of unit %0d", unit));
      check(alarm_ue && !alarm_ce, "alarm_ue");
      check(irq, "ALARM_UE interrupt");
      expect_reg(TAD_CSR_ALARM,
                 (1 << TAD_ALM_UE) | (residue ? (1 << TAD_ALM_RESIDUE) : (1 << TAD_ALM_TRANSPORT)),
                 $sformatf("ALARM from unit %0d", unit));
      axil_write(TAD_CSR_ALARM, 32'hFFFF_FFFF);
      check(!alarm_ue, "alarm_ue cleared");
    end

    // Simultaneous events: one request, the cause in the order ECC, residue, transport
    before_reqs = abort_reqs;
    @(negedge clk);
    spm_ue = 1'b1;
    acc_ue = 1'b1;
    spm_ce = 1'b1;
    @(negedge clk);
    spm_ue = 1'b0;
    acc_ue = 1'b0;
    spm_ce = 1'b0;
    idle(2);
    check_eq(abort_reqs, before_reqs + 1, "one request per cycle");
    check_eq(last_abort_cause, TAD_ERR_ECC_UE, "ECC first");
    expect_reg(
        TAD_CSR_ALARM,
        (1 << TAD_ALM_CE) | (1 << TAD_ALM_UE) | (1 << TAD_ALM_ECC_CE) | (1 << TAD_ALM_ECC_UE),
        "CE and UE together");
    axil_write(TAD_CSR_ALARM, 32'hFFFF_FFFF);
    @(negedge clk);
    unit_alarm[3] = 1'b1;
    unit_alarm[0] = 1'b1;
    @(negedge clk);
    unit_alarm[3] = 1'b0;
    unit_alarm[0] = 1'b0;
    idle(3);
    check_eq(last_abort_cause, TAD_ERR_RESIDUE, "residue ahead of transport");
    axil_write(TAD_CSR_ALARM, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_ERR_INFO, 1 << TAD_ERRI_VALID);
    axil_write(TAD_CSR_IRQ_STATUS, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_IRQ_ENABLE, 0);
  endtask

  task automatic read_counter(input int index, output logic [63:0] result);
    logic [31:0] lo;
    logic [31:0] hi;
    axil_read(TAD_CSR_CNT_BASE + 12'(8 * index), lo);
    axil_read(TAD_CSR_CNT_BASE + 12'(8 * index + 4), hi);
    result = {hi, lo};
  endtask

  task automatic test_counters();
    logic [63:0] expected[TAD_CNT_NUM];
    int count;

    axil_write(TAD_CSR_CTRL, 1 << TAD_CTRL_CNTCLR);
    foreach (expected[index]) expected[index] = 0;

    // Every event input a different number of times
    for (int index = 0; index < TAD_CNT_NUM; index++) begin
      if (index == TAD_CNT_JOBS || index >= TAD_CNT_ECC_CE) continue;
      count = 3 + index;
      for (int pulse = 0; pulse < count; pulse++) begin
        events[index] = 1'b1;
        @(negedge clk);
        events[index] = 1'b0;
        if (pulse % 2 == 1) @(negedge clk);
      end
      expected[index] = (index == TAD_CNT_DMA_RD_BYTES || index == TAD_CNT_DMA_WR_BYTES) ?
          64'(16 * count) : 64'(count);
    end
    for (int pulse = 0; pulse < 5; pulse++) begin
      job_end(0, 0, 0, 0, 0, 0, 0);
    end
    expected[TAD_CNT_JOBS] = 5;

    // Safety event cycles: one per cycle and type, whatever the source count
    for (int pulse = 0; pulse < 4; pulse++) begin
      spm_ce = 1'b1;
      acc_ce = (pulse < 2);
      @(negedge clk);
    end
    spm_ce = 1'b0;
    acc_ce = 1'b0;
    expected[TAD_CNT_ECC_CE] = 4;
    spm_ue = 1'b1;
    acc_ue = 1'b1;
    @(negedge clk);
    spm_ue = 1'b0;
    acc_ue = 1'b0;
    expected[TAD_CNT_ECC_UE] = 1;
    unit_alarm[3] = 1'b1;
    unit_alarm[5] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    unit_alarm[3] = 1'b0;
    unit_alarm[5] = 1'b0;
    expected[TAD_CNT_RESIDUE] = 2;
    unit_alarm[1] = 1'b1;
    @(negedge clk);
    unit_alarm[1] = 1'b0;
    @(negedge clk);
    unit_alarm[8] = 1'b1;
    @(negedge clk);
    unit_alarm[8] = 1'b0;
    expected[TAD_CNT_TRANSPORT] = 2;
    idle(5);

    for (int index = 0; index < TAD_CNT_NUM; index++) begin
      read_counter(index, value);
      check_eq(value, expected[index], $sformatf("counter %0d", index));
    end

    // CNTCLR clears every counter
    axil_write(TAD_CSR_CTRL, 1 << TAD_CTRL_CNTCLR);
    for (int index = 0; index < TAD_CNT_NUM; index++) begin
      read_counter(index, value);
      check_eq(value, 0, $sformatf("counter %0d after CNTCLR", index));
    end
    axil_write(TAD_CSR_ALARM, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_ERR_INFO, 1 << TAD_ERRI_VALID);
    axil_write(TAD_CSR_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // Busy cycles counted by the testbench while the counter runs
  longint busy_model = 0;
  always @(posedge clk) if (events[TAD_CNT_BUSY]) busy_model <= busy_model + 1;

  task automatic test_snapshot();
    longint start;
    longint prior;
    longint later;
    int wraps = 0;

    // BUSY counts every cycle while the low word is about to wrap. The low
    // and high words of one read must belong to one count.
    for (int offset = 2; offset < 24; offset++) begin
      @(negedge clk);
      events[TAD_CNT_BUSY] = 1'b0;
      idle(3);
      start = 64'h0000_0001_FFFF_FFFF - offset;
      dut_csr.u_cnt.tad_csr_cnt_value[TAD_CNT_BUSY] = start;
      busy_model = 0;
      events[TAD_CNT_BUSY] = 1'b1;
      prior = start + busy_model;
      axil_read(TAD_CSR_CNT_BASE + 8 * TAD_CNT_BUSY, low);
      later = start + busy_model;
      axil_read(TAD_CSR_CNT_BASE + 8 * TAD_CNT_BUSY + 4, high);
      value = {high, low};
      check(value + 1 >= prior && value <= later, $sformatf(
            "snapshot %h outside %h..%h", value, prior, later));
      if (high == 1 && (start + busy_model) >> 32 == 2) wraps++;
    end
    events[TAD_CNT_BUSY] = 1'b0;
    check(wraps > 0, "some snapshot taken across a wrap of the low word");
  endtask

  task automatic test_injection();
    axil_write(TAD_CSR_INJ_ADDR, 32'h0001_2348);
    axil_write(TAD_CSR_INJ_CTRL, 32'h0023_1107);
    check(csr_inj_arm && csr_inj_target && csr_inj_double, "INJ_CTRL outputs");
    check_eq(csr_inj_bit0, 7'h11, "BIT0");
    check_eq(csr_inj_bit1, 7'h23, "BIT1");
    check_eq(csr_inj_addr, 32'h0001_2348, "INJ_ADDR output");
    expect_reg(TAD_CSR_INJ_CTRL, 32'h0023_1107, "INJ_CTRL read");
    axil_write(TAD_CSR_INJ_CTRL, 32'hFFFF_FFFF);
    expect_reg(TAD_CSR_INJ_CTRL, 32'h007F_7F07, "INJ_CTRL mask");
    axil_write(TAD_CSR_INJ_CTRL, 32'h0023_1107);
    idle(5);
    check(csr_inj_arm, "ARM held until done");
    @(negedge clk);
    acc_inj_done = 1'b1;
    @(negedge clk);
    acc_inj_done = 1'b0;
    check(!csr_inj_arm, "ARM cleared by the accumulator");
    expect_reg(TAD_CSR_INJ_CTRL, 32'h0023_1106, "fields kept after done");
    axil_write(TAD_CSR_INJ_CTRL, 32'h0005_0201);
    check(csr_inj_arm && !csr_inj_target && !csr_inj_double, "armed for the scratchpad");
    @(negedge clk);
    spm_inj_done = 1'b1;
    @(negedge clk);
    spm_inj_done = 1'b0;
    check(!csr_inj_arm, "ARM cleared by the scratchpad");
    expect_reg(TAD_CSR_INJ_CTRL, 32'h0005_0200, "INJ_CTRL after done");
  endtask

  task automatic test_watchdog();
    int cycles;

    // An abort drain of exactly the limit is not fatal
    axil_write(TAD_CSR_IRQ_ENABLE, 1 << TAD_IRQ_FATAL);
    @(negedge clk);
    cmd_aborting = 1'b1;
    repeat (TAD_ABORT_WATCHDOG) @(negedge clk);
    cmd_aborting = 1'b0;
    idle(3);
    check(!safe_fatal && !alarm_ue, "drain of the limit is not fatal");

    // One cycle more is
    cmd_cur_index = 16'h0055;
    @(negedge clk);
    cmd_aborting = 1'b1;
    cycles = 0;
    while (!safe_fatal && cycles < TAD_ABORT_WATCHDOG + 10) begin
      @(negedge clk);
      cycles++;
    end
    check_eq(cycles, TAD_ABORT_WATCHDOG + 1, "aborting cycles until fatal");
    @(negedge clk);
    check(alarm_ue && irq, "alarm_ue and FATAL interrupt");
    check_eq(last_log_cause, TAD_ERR_WATCHDOG, "log cause WATCHDOG");
    expect_reg(TAD_CSR_STATUS,
               (1 << TAD_STAT_FATAL) | (1 << TAD_STAT_FILLED) |
               (1 << TAD_STAT_ABORTING) | (1 << TAD_STAT_IDLE),
               "STATUS fatal");
    expect_reg(TAD_CSR_IRQ_STATUS, (1 << TAD_IRQ_FATAL) | (1 << TAD_IRQ_ALARM_UE),
               "IRQ FATAL and ALARM_UE");
    expect_reg(TAD_CSR_ALARM, (1 << TAD_ALM_UE) | (1 << TAD_ALM_WATCHDOG), "ALARM watchdog");
    expect_reg(TAD_CSR_ERR_INFO, 32'h0055_0100 | TAD_ERR_WATCHDOG, "ERR_INFO watchdog");
    cmd_aborting = 1'b0;
    axil_write(TAD_CSR_ALARM, 32'hFFFF_FFFF);
    axil_write(TAD_CSR_IRQ_STATUS, 32'hFFFF_FFFF);
    idle(10);
    check(safe_fatal && !alarm_ue && !irq, "fatal sticky after the alarm is cleared");
    expect_reg(TAD_CSR_STATUS, (1 << TAD_STAT_FATAL) | (1 << TAD_STAT_FILLED) | 1,
               "STATUS still fatal");
    expect_reg(TAD_CSR_IRQ_STATUS, 0, "FATAL is set once, on the rise");

    // Only reset leaves it, and reset clears the alarms, log and injection
    axil_write(TAD_CSR_INJ_CTRL, 32'h1);
    @(negedge clk);
    spm_ce = 1'b1;
    @(negedge clk);
    spm_ce = 1'b0;
    idle(3);
    apply_reset();
    check(!safe_fatal && !alarm_ce && !alarm_ue && !csr_inj_arm, "reset clears fatal and alarms");
    expect_reg(TAD_CSR_STATUS, 32'h11, "STATUS after reset");
    expect_reg(TAD_CSR_ALARM, 0, "ALARM after reset");
    expect_reg(TAD_CSR_ERR_INFO, 0, "ERR_INFO after reset");
    expect_reg(TAD_CSR_INJ_CTRL, 0, "INJ_CTRL after reset");
    expect_reg(TAD_CSR_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    test_reset_release();
    test_reset_values();
    test_access_types();
    test_ring_and_pulses();
    test_reset_mid_write();
    test_irq_and_last_job();
    test_error_log();
    test_alarms();
    test_counters();
    test_snapshot();
    test_injection();
    test_watchdog();

    idle(5);
    $display("tb_csr: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $error("tb_csr: FAIL");
    $finish;
  end

endmodule
