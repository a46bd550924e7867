// Safety event aggregation. ECC, residue, transport and lockstep events set
// sticky alarm bits that software clears in ALARM, every uncorrectable event
// asks tad_cmd to abort the running job and leaves an entry for the error
// log, and an abort that stays pending for longer than the watchdog, or that
// sees a lockstep mismatch while it drains, makes the engine fatal until reset.
// A scrub report only raises its alarm, because the word it found may not
// belong to the running job.
module tad_safe_alarm (
    clk,
    rst_n,
    tad_spm_ce,
    tad_spm_ue,
    tad_spm_err_addr,
    tad_spm_err_syn,
    tad_acc_ce,
    tad_acc_ue,
    tad_acc_err_addr,
    tad_acc_err_syn,
    tad_spm_scrub_ue,
    tad_res_alm_residue,
    tad_res_alm_transport,
    tad_safe_lock_cmd_mismatch,
    tad_safe_lock_dma_mismatch,
    tad_safe_lock_agen_mismatch,
    tad_safe_lock_wb_mismatch,
    tad_safe_lock_issue_mismatch,
    tad_safe_lock_bload_mismatch,
    tad_safe_lock_pix_mismatch,
    tad_safe_burst_mismatch,
    tad_cmd_flag_err,
    tad_cmd_hold_err,
    tad_cmd_aborting,
    tad_cmd_abort_pending,
    tad_res_st_fail,
    tad_res_st_lock_step,
    alarm_ce,
    alarm_ue,
    tad_safe_alarm,
    tad_csr_alarm_clear,
    tad_safe_abort_req,
    tad_safe_abort_cause,
    tad_safe_fatal,
    tad_safe_log_valid,
    tad_safe_log_cause,
    tad_safe_log_addr,
    tad_safe_log_detail,
    tad_safe_ev_ecc_ce,
    tad_safe_ev_ecc_ue,
    tad_safe_ev_residue,
    tad_safe_ev_transport,
    tad_safe_ev_lockstep
);

  `include "tad_defs.vh"
  `include "tad_csr.vh"

  localparam WDOG_BITS = $clog2(TAD_ABORT_WATCHDOG + 1);
  localparam [WDOG_BITS-1:0] WDOG_LIMIT = TAD_ABORT_WATCHDOG;
  localparam LOCK_LAG = 3;

  input wire clk;
  input wire rst_n;
  input wire tad_spm_ce;
  input wire tad_spm_ue;
  input wire [TAD_SPM_WORD_AW-1:0] tad_spm_err_addr;
  input wire [7:0] tad_spm_err_syn;
  input wire tad_acc_ce;
  input wire tad_acc_ue;
  input wire [15:0] tad_acc_err_addr;
  input wire [6:0] tad_acc_err_syn;
  input wire tad_spm_scrub_ue;
  input wire tad_res_alm_residue;
  input wire tad_res_alm_transport;
  input wire tad_safe_lock_cmd_mismatch;
  input wire tad_safe_lock_dma_mismatch;
  input wire tad_safe_lock_agen_mismatch;
  input wire tad_safe_lock_wb_mismatch;
  input wire tad_safe_lock_issue_mismatch;
  input wire tad_safe_lock_bload_mismatch;
  input wire tad_safe_lock_pix_mismatch;
  input wire tad_safe_burst_mismatch;
  input wire tad_cmd_flag_err;
  input wire tad_cmd_hold_err;
  input wire tad_cmd_aborting;
  input wire tad_cmd_abort_pending;
  input wire tad_res_st_fail;
  input wire tad_res_st_lock_step;
  output wire alarm_ce;
  output wire alarm_ue;
  output wire [TAD_ALM_BITS-1:0] tad_safe_alarm;
  input wire [TAD_ALM_BITS-1:0] tad_csr_alarm_clear;
  output wire tad_safe_abort_req;
  output wire [4:0] tad_safe_abort_cause;
  output wire tad_safe_fatal;
  output wire tad_safe_log_valid;
  output wire [4:0] tad_safe_log_cause;
  output wire [39:0] tad_safe_log_addr;
  output wire [31:0] tad_safe_log_detail;
  output wire tad_safe_ev_ecc_ce;
  output wire tad_safe_ev_ecc_ue;
  output wire tad_safe_ev_residue;
  output wire tad_safe_ev_transport;
  output wire tad_safe_ev_lockstep;

  wire tad_safe_selftest_fail = tad_res_st_fail;

  reg [TAD_ALM_BITS-1:0] tad_safe_alarm_q;
  reg tad_safe_fatal_q;
  reg [LOCK_LAG-1:0] tad_safe_aborting_hist;
  reg [WDOG_BITS-1:0] tad_safe_wdog_count;
  reg tad_safe_abort_req_q;
  reg [4:0] tad_safe_abort_cause_q;
  reg tad_safe_log_valid_q;
  reg [4:0] tad_safe_log_cause_q;
  reg [39:0] tad_safe_log_addr_q;
  reg [31:0] tad_safe_log_detail_q;
  reg tad_safe_ev_ecc_ce_q;
  reg tad_safe_ev_ecc_ue_q;
  reg tad_safe_ev_residue_q;
  reg tad_safe_ev_transport_q;
  reg tad_safe_ev_lockstep_q;

  wire tad_safe_ce_event;
  wire tad_safe_ue_event;
  wire tad_safe_abort_event;
  wire tad_safe_wdog_expire;
  wire tad_safe_lockstep_mismatch;
  wire tad_safe_lockstep_fatal;
  wire tad_safe_lockstep_event;
  reg [TAD_ALM_BITS-1:0] tad_safe_alarm_set;
  reg [4:0] tad_safe_event_cause;
  reg [39:0] tad_safe_event_addr;
  reg [31:0] tad_safe_event_detail;

  // Event classes
  assign tad_safe_lockstep_mismatch = tad_safe_lock_cmd_mismatch | tad_safe_lock_dma_mismatch |
      tad_safe_lock_agen_mismatch | tad_safe_lock_wb_mismatch | tad_safe_lock_issue_mismatch |
      tad_safe_lock_bload_mismatch | tad_safe_lock_pix_mismatch | tad_safe_burst_mismatch;
  assign tad_safe_ce_event = tad_spm_ce | tad_acc_ce;
  assign tad_safe_ue_event = tad_spm_ue | tad_acc_ue;

  // The mismatches that the self-test provokes in its lockstep step are
  // dropped here, as its residue alarms are in tad_res_alarm. A job flag
  // that disagrees with its duplicate counts as a lockstep event, but never
  // as a fatal one, because tad_cmd has already acted on the right value.
  // A parity error of the held check results is a lockstep event as well,
  // because the lockstep copy reads the same values.
  assign tad_safe_lockstep_event = (tad_safe_lockstep_mismatch || tad_cmd_flag_err ||
      tad_cmd_hold_err) && !tad_res_st_lock_step;

  assign tad_safe_abort_event = tad_safe_ue_event | tad_res_alm_residue |
      tad_res_alm_transport | tad_safe_lockstep_event;

  // Abort watchdog, over the wait for a last descriptor beat as well as the drain
  assign tad_safe_wdog_expire = tad_cmd_abort_pending && !tad_safe_fatal_q &&
      (tad_safe_wdog_count == WDOG_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_wdog_count <= {WDOG_BITS{1'b0}};
    end else if (!tad_cmd_abort_pending) begin
      tad_safe_wdog_count <= {WDOG_BITS{1'b0}};
    end else if (tad_safe_wdog_count != WDOG_LIMIT) begin
      tad_safe_wdog_count <= tad_safe_wdog_count + 1'b1;
    end
  end

  // A controller that disagrees with its copy while it drains an abort
  // cannot be trusted to finish it, so we go fatal at once instead of
  // waiting for the watchdog. A comparator mismatch is seen three cycles
  // after the primary produced the outputs and a tracker mismatch one cycle
  // after the beat, so each is matched with ABORTING of that cycle, and a
  // divergence from before the abort that the abort clears does not count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_aborting_hist <= {LOCK_LAG{1'b0}};
    end else begin
      tad_safe_aborting_hist <= {tad_safe_aborting_hist[LOCK_LAG-2:0], tad_cmd_aborting};
    end
  end

  assign tad_safe_lockstep_fatal = ((tad_safe_lock_cmd_mismatch || tad_safe_lock_dma_mismatch
                                    || tad_safe_lock_agen_mismatch || tad_safe_lock_wb_mismatch
                                    || tad_safe_lock_issue_mismatch || tad_safe_lock_bload_mismatch
                                    || tad_safe_lock_pix_mismatch)
                                   && tad_safe_aborting_hist[LOCK_LAG-1])
                                || (tad_safe_burst_mismatch && tad_safe_aborting_hist[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_fatal_q <= 1'b0;
    end else if (tad_safe_wdog_expire || (tad_safe_lockstep_fatal && !tad_res_st_lock_step)) begin
      tad_safe_fatal_q <= 1'b1;
    end
  end

  // Alarm sources and summary bits
  always @(*) begin
    tad_safe_alarm_set = {TAD_ALM_BITS{1'b0}};
    tad_safe_alarm_set[TAD_ALM_ECC_CE] = tad_safe_ce_event;
    tad_safe_alarm_set[TAD_ALM_ECC_UE] = tad_safe_ue_event;
    tad_safe_alarm_set[TAD_ALM_RESIDUE] = tad_res_alm_residue;
    tad_safe_alarm_set[TAD_ALM_TRANSPORT] = tad_res_alm_transport;
    tad_safe_alarm_set[TAD_ALM_LOCKSTEP] = tad_safe_lockstep_event;
    tad_safe_alarm_set[TAD_ALM_SELFTEST] = tad_safe_selftest_fail;
    tad_safe_alarm_set[TAD_ALM_WATCHDOG] = tad_safe_wdog_expire;
    tad_safe_alarm_set[TAD_ALM_SCRUB_UE] = tad_spm_scrub_ue;
    tad_safe_alarm_set[TAD_ALM_CE] = tad_safe_ce_event;
    tad_safe_alarm_set[TAD_ALM_UE] = tad_safe_abort_event | tad_safe_selftest_fail |
        tad_safe_wdog_expire | tad_spm_scrub_ue;
  end

  // A set in the same cycle as a clear leaves the bit set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_alarm_q <= {TAD_ALM_BITS{1'b0}};
    end else begin
      tad_safe_alarm_q <= (tad_safe_alarm_q & ~tad_csr_alarm_clear) | tad_safe_alarm_set;
    end
  end

  // Cause, address and detail of the uncorrectable event of this cycle
  always @(*) begin
    tad_safe_event_cause  = TAD_ERR_WATCHDOG;
    tad_safe_event_addr   = 40'd0;
    tad_safe_event_detail = 32'd0;
    if (tad_spm_ue) begin
      tad_safe_event_cause  = TAD_ERR_ECC_UE;
      tad_safe_event_addr   = {{(37 - TAD_SPM_WORD_AW) {1'b0}}, tad_spm_err_addr, 3'b000};
      tad_safe_event_detail = {24'd0, tad_spm_err_syn};
    end else if (tad_acc_ue) begin
      tad_safe_event_cause  = TAD_ERR_ECC_UE;
      tad_safe_event_addr   = {24'd0, tad_acc_err_addr};
      tad_safe_event_detail = {25'd0, tad_acc_err_syn};
    end else if (tad_res_alm_residue) begin
      tad_safe_event_cause = TAD_ERR_RESIDUE;
    end else if (tad_res_alm_transport) begin
      tad_safe_event_cause = TAD_ERR_TRANSPORT;
    end else if (tad_safe_lockstep_event) begin
      tad_safe_event_cause = TAD_ERR_LOCKSTEP;
    end
  end

  // Abort request and log entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_abort_req_q   <= 1'b0;
      tad_safe_abort_cause_q <= TAD_ERR_NONE;
      tad_safe_log_valid_q   <= 1'b0;
      tad_safe_log_cause_q   <= TAD_ERR_NONE;
      tad_safe_log_addr_q    <= 40'd0;
      tad_safe_log_detail_q  <= 32'd0;
    end else begin
      tad_safe_abort_req_q <= tad_safe_abort_event;
      tad_safe_log_valid_q <= tad_safe_abort_event | tad_safe_wdog_expire;
      if (tad_safe_abort_event) begin
        tad_safe_abort_cause_q <= tad_safe_event_cause;
      end
      if (tad_safe_abort_event | tad_safe_wdog_expire) begin
        tad_safe_log_cause_q  <= tad_safe_event_cause;
        tad_safe_log_addr_q   <= tad_safe_event_addr;
        tad_safe_log_detail_q <= tad_safe_event_detail;
      end
    end
  end

  // Counter events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_ev_ecc_ce_q    <= 1'b0;
      tad_safe_ev_ecc_ue_q    <= 1'b0;
      tad_safe_ev_residue_q   <= 1'b0;
      tad_safe_ev_transport_q <= 1'b0;
      tad_safe_ev_lockstep_q  <= 1'b0;
    end else begin
      tad_safe_ev_ecc_ce_q    <= tad_safe_ce_event;
      tad_safe_ev_ecc_ue_q    <= tad_safe_ue_event;
      tad_safe_ev_residue_q   <= tad_res_alm_residue;
      tad_safe_ev_transport_q <= tad_res_alm_transport;
      tad_safe_ev_lockstep_q  <= tad_safe_lockstep_event;
    end
  end

  assign alarm_ce = tad_safe_alarm_q[TAD_ALM_CE];
  assign alarm_ue = tad_safe_alarm_q[TAD_ALM_UE];
  assign tad_safe_alarm = tad_safe_alarm_q;
  assign tad_safe_abort_req = tad_safe_abort_req_q;
  assign tad_safe_abort_cause = tad_safe_abort_cause_q;
  assign tad_safe_fatal = tad_safe_fatal_q;
  assign tad_safe_log_valid = tad_safe_log_valid_q;
  assign tad_safe_log_cause = tad_safe_log_cause_q;
  assign tad_safe_log_addr = tad_safe_log_addr_q;
  assign tad_safe_log_detail = tad_safe_log_detail_q;
  assign tad_safe_ev_ecc_ce = tad_safe_ev_ecc_ce_q;
  assign tad_safe_ev_ecc_ue = tad_safe_ev_ecc_ue_q;
  assign tad_safe_ev_residue = tad_safe_ev_residue_q;
  assign tad_safe_ev_transport = tad_safe_ev_transport_q;
  assign tad_safe_ev_lockstep = tad_safe_ev_lockstep_q;

endmodule
