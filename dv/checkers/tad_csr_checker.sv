// AXI4-Lite slave protocol and register invariants of tad_csr
module tad_csr_checker #(
    parameter int WORD_AW = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        irq,
    input logic [ 6:0] irq_status,
    input logic [ 6:0] irq_enable,
    input logic        err_valid,
    input logic        err_overflow,
    input logic        wr_fire,
    input logic [11:0] wr_addr,
    input logic [31:0] wr_data,
    input logic [31:0] wr_merged,
    input logic [15:0] ring_size,
    input logic [15:0] ring_tail,
    input logic        doorbell,
    input logic        abort,
    input logic        resume,
    input logic        skip,
    input logic        selftest,
    input logic [15:0] alarm_clear,
    input logic        inj_arm,
    input logic        inj_new,
    input logic        spm_inj_done,
    input logic        acc_inj_done,
    input logic        scrub_en,
    input logic [15:0] scrub_interval,
    input logic        scrub_sweep,
    input logic [31:0] scrub_sweeps,
    input logic [ 2:0] scrub_ce_count,
    input logic [ 2:0] scrub_ue_count,
    input logic [WORD_AW-1:0] scrub_ue_addr,
    input logic        scrub_ue_valid,
    input logic [WORD_AW-1:0] scrub_ue_word,
    input logic        job_done,
    input logic        job_irq,
    input logic        job_error,
    input logic        safe_log_valid
);

  localparam logic [11:0] INJ_CTRL = 12'h050;
  localparam logic [11:0] SCRUB_CTRL = 12'h058;
  localparam logic [11:0] SCRUB_UE = 12'h064;
  localparam int IRQ_SCRUB_UE = 6;
  localparam int SCRUB_UE_VALID = 31;
  localparam int WRITE_LATENCY = 2;
  localparam int READ_LATENCY = 4;

  // Accesses in flight
  int aw_count;
  int w_count;
  int ar_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      ar_count <= 0;
    end else begin
      aw_count <= aw_count + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      w_count <= w_count + int'(s_axil_wvalid && s_axil_wready) -
          int'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("tad_csr: ready high during reset");

  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n && clocked |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("tad_csr: response valid during reset");

  // One access at a time on each side
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count <= 1 && w_count <= 1)
  else $error("tad_csr: more than one write accepted");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count <= 1)
  else $error("tad_csr: more than one read accepted");

  a_b_has_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_count == 1 && w_count == 1)
  else $error("tad_csr: write response without a write");

  a_r_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_count == 1)
  else $error("tad_csr: read data without a read");

  // Responses held until taken, OKAY and stable
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("tad_csr: BVALID dropped before BREADY");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata))
  else $error("tad_csr: RVALID dropped or RDATA changed before RREADY");

  a_bresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00)
  else $error("tad_csr: BRESP not OKAY");

  a_rresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00)
  else $error("tad_csr: RRESP not OKAY");

  // Bounded response latency
  a_b_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count == 1 && w_count == 1 && !s_axil_bvalid |-> ##[1:WRITE_LATENCY] s_axil_bvalid)
  else $error("tad_csr: write response late");

  a_r_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready |-> ##[1:READ_LATENCY] s_axil_rvalid)
  else $error("tad_csr: read data late");

  // Master side, so that a broken host shows up here too
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else $error("host: AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb))
  else $error("host: W changed before WREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else $error("host: AR changed before ARREADY");

  // Interrupt and log invariants
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("tad_csr: irq differs from status and enable");

  a_done_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done && job_irq && !job_error |=> irq_status[0])
  else $error("tad_csr: DONE not set by a job end");

  a_error_sets :
  assert property (@(posedge clk) disable iff (!rst_n) job_done && job_error |=> irq_status[1])
  else $error("tad_csr: ERROR not set by a failed job");

  a_log_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      safe_log_valid || (job_done && job_error) |=> err_valid)
  else $error("tad_csr: error not logged");

  a_overflow_valid :
  assert property (@(posedge clk) disable iff (!rst_n) err_overflow |-> err_valid)
  else $error("tad_csr: OVERFLOW without VALID");

  // Pulses and the doorbell
  a_doorbell_tail :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell |-> ring_tail < ring_size)
  else $error("tad_csr: doorbell with the tail not below the ring size");

  a_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      doorbell || abort || resume || skip || selftest || (|alarm_clear) |=>
      !doorbell && !abort && !resume && !skip && !selftest && !(|alarm_clear))
  else $error("tad_csr: pulse longer than a cycle");

  a_pulse_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      doorbell || abort || resume || skip || selftest || (|alarm_clear) |-> $past(wr_fire))
  else $error("tad_csr: pulse without a write");

  // Injection arm
  wire inj_write = wr_fire && wr_addr == INJ_CTRL;

  a_inj_disarm :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_arm && (spm_inj_done || acc_inj_done) && !inj_new && !inj_write |=> !inj_arm)
  else $error("tad_csr: ARM held after the injection was done");

  a_inj_written :
  assert property (@(posedge clk) disable iff (!rst_n) inj_write |=> inj_arm == $past(wr_merged[0]))
  else $error("tad_csr: ARM differs from the value written");

  // A done of the injection taken in the cycle of the write must not clear the new ARM
  a_inj_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) inj_new && inj_arm && !inj_write |=> inj_arm)
  else $error("tad_csr: a newly written ARM cleared in the cycle it shows");

  a_inj_new_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) inj_new == $past(inj_write))
  else $error("tad_csr: inj_new is not the cycle after an INJ_CTRL write");

  a_inj_new_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) inj_new |=> !inj_new)
  else $error("tad_csr: inj_new longer than a cycle");

  // Scrub control, sweeps and report log
  wire scrub_report = scrub_ue_count != 3'd0;
  wire scrub_ue_clear = wr_fire && wr_addr == SCRUB_UE && wr_data[SCRUB_UE_VALID];

  a_scrub_ctrl_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable({scrub_en, scrub_interval}) |-> $past(wr_fire && wr_addr == SCRUB_CTRL))
  else $error("tad_csr: SCRUB_CTRL changed without a write");

  a_scrub_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_ce_count <= 3'd4 && scrub_ue_count <= 3'd4)
  else $error("tad_spm: more than four scrub words in one cycle");

  a_scrub_sweep_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> scrub_sweeps == $past(scrub_sweeps) + 32'(int'($past(scrub_sweep))))
  else $error("tad_csr: SCRUB_SWEEPS differs from the sweeps counted");

  a_scrub_ue_logs :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_report && (!scrub_ue_valid || scrub_ue_clear) |=>
      scrub_ue_valid && scrub_ue_word == $past(scrub_ue_addr))
  else $error("tad_csr: scrub report not logged in SCRUB_UE");

  a_scrub_ue_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_ue_valid && !scrub_ue_clear |=> scrub_ue_valid && $stable(scrub_ue_word))
  else $error("tad_csr: SCRUB_UE.ADDR changed or VALID fell while VALID was set");

  a_scrub_ue_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_ue_clear && !scrub_report |=> !scrub_ue_valid && $stable(scrub_ue_word))
  else $error("tad_csr: SCRUB_UE.VALID not cleared, or ADDR changed by the clear");

  a_scrub_ue_source :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(scrub_ue_valid) |-> $past(scrub_report))
  else $error("tad_csr: SCRUB_UE.VALID set without a report");

  a_scrub_ue_irq :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_report |=> irq_status[IRQ_SCRUB_UE])
  else $error("tad_csr: IRQ_STATUS.SCRUB_UE not set by a scrub report");

  a_inj_arm_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(inj_arm) |-> $past(wr_fire && wr_addr == INJ_CTRL))
  else $error("tad_csr: ARM set without a write");

endmodule

bind tad_csr tad_csr_checker #(
    .WORD_AW(TAD_SPM_WORD_AW)
) u_tad_csr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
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
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .irq           (irq),
    .irq_status    (tad_csr_irq_status),
    .irq_enable    (tad_csr_irq_enable),
    .err_valid     (tad_csr_err_valid),
    .err_overflow  (tad_csr_err_overflow),
    .wr_fire       (tad_csr_wr_fire),
    .wr_addr       (tad_csr_aw_addr),
    .wr_data       (tad_csr_w_data),
    .wr_merged     (tad_csr_wr_merged),
    .ring_size     (tad_csr_ring_size),
    .ring_tail     (tad_csr_ring_tail),
    .doorbell      (tad_csr_doorbell),
    .abort         (tad_csr_abort),
    .resume        (tad_csr_resume),
    .skip          (tad_csr_skip),
    .selftest      (tad_csr_selftest),
    .alarm_clear   (tad_csr_alarm_clear),
    .inj_arm       (tad_csr_inj_arm),
    .inj_new       (tad_csr_inj_new),
    .spm_inj_done  (tad_spm_inj_done),
    .acc_inj_done  (tad_acc_inj_done),
    .scrub_en      (tad_csr_scrub_en),
    .scrub_interval(tad_csr_scrub_interval),
    .scrub_sweep   (tad_spm_scrub_sweep),
    .scrub_sweeps  (tad_csr_scrub_sweeps),
    .scrub_ce_count(tad_spm_scrub_ce_count),
    .scrub_ue_count(tad_spm_scrub_ue_count),
    .scrub_ue_addr (tad_spm_scrub_ue_addr),
    .scrub_ue_valid(tad_csr_scrub_ue_valid),
    .scrub_ue_word (tad_csr_scrub_ue_word),
    .job_done      (tad_cmd_job_done),
    .job_irq       (tad_cmd_job_irq),
    .job_error     (tad_cmd_job_error),
    .safe_log_valid(tad_safe_log_valid)
);
