// Job end and abort drain of the command processor with the safety unit
module tad_job_fv (
    input logic clk,
    input logic rst_n
);

  `include "tad_defs.vh"
  `include "tad_desc.vh"
  `include "tad_csr.vh"

  localparam [2:0] JOB_IDLE = 3'd0;
  localparam [2:0] JOB_FETCH_REQ = 3'd1;
  localparam [2:0] JOB_FETCH_DATA = 3'd2;
  localparam [2:0] JOB_RUN = 3'd4;
  localparam [2:0] JOB_HOLD = 3'd5;
  localparam [2:0] JOB_ABORT = 3'd6;
  localparam [2:0] JOB_END = 3'd7;
  localparam ABORT_AGE_BITS = $clog2(TAD_ABORT_WATCHDOG + 16);

  // command processor
  logic tad_csr_enable;
  logic [39:0] tad_csr_ring_base;
  logic [15:0] tad_csr_ring_size;
  logic [15:0] tad_csr_ring_tail;
  logic tad_csr_abort;
  logic tad_csr_resume;
  logic tad_csr_skip;
  logic tad_spm_filled;
  logic tad_safe_abort_req;
  logic [4:0] tad_safe_abort_cause;
  logic tad_safe_fatal;
  logic tad_dma_df_ready;
  logic tad_dma_df_beat_valid;
  logic [127:0] tad_dma_df_beat;
  logic tad_dma_df_beat_last;
  logic [1:0] tad_dma_df_resp;
  logic [1:0] tad_dma_rd_resp;
  logic [39:0] tad_dma_rd_err_addr;
  logic [1:0] tad_dma_wr_resp;
  logic [39:0] tad_dma_wr_err_addr;
  logic tad_opf_idle;
  logic tad_ppu_idle;
  logic tad_dma_idle;
  logic tad_cmd_chk_done;
  logic [4:0] tad_cmd_chk_cause;
  logic tad_cmd_work_done;
  logic tad_cmd_df_valid;
  logic [39:0] tad_cmd_df_addr;
  logic [TAD_DESC_BITS-1:0] tad_cmd_desc;
  logic tad_cmd_chk_start;
  logic tad_cmd_job_start;
  logic tad_cmd_job_run;
  logic [15:0] tad_cmd_ring_head;
  logic [15:0] tad_cmd_cur_index;
  logic tad_cmd_busy;
  logic tad_cmd_idle;
  logic tad_cmd_halted;
  logic tad_cmd_aborting;
  logic tad_cmd_fetch_owed;
  logic tad_cmd_abort_pending;
  logic tad_cmd_flag_err;
  logic tad_cmd_job_done;
  logic tad_cmd_job_irq;
  logic tad_cmd_job_error;
  logic [4:0] tad_cmd_job_cause;
  logic [15:0] tad_cmd_job_index;
  logic [15:0] tad_cmd_job_tag;
  logic [39:0] tad_cmd_job_addr;
  logic [31:0] tad_cmd_job_detail;
  logic [2:0] tad_cmd_job_state;

  // safety unit
  logic tad_spm_ce;
  logic tad_spm_ue;
  logic [TAD_SPM_WORD_AW-1:0] tad_spm_err_addr;
  logic [7:0] tad_spm_err_syn;
  logic tad_acc_ce;
  logic tad_acc_ue;
  logic [15:0] tad_acc_err_addr;
  logic [6:0] tad_acc_err_syn;
  logic tad_spm_scrub_ue;
  logic tad_res_alm_residue;
  logic tad_res_alm_transport;
  logic tad_safe_lock_cmd_mismatch;
  logic tad_cmd_hold_err;
  logic tad_safe_lock_dma_mismatch;
  logic tad_safe_lock_agen_mismatch;
  logic tad_safe_lock_wb_mismatch;
  logic tad_safe_lock_issue_mismatch;
  logic tad_safe_lock_bload_mismatch;
  logic tad_safe_lock_pix_mismatch;
  logic tad_safe_burst_mismatch;
  logic tad_res_st_fail;
  logic tad_res_st_lock_step;
  logic [TAD_ALM_BITS-1:0] tad_csr_alarm_clear;
  logic alarm_ce;
  logic alarm_ue;
  logic [TAD_ALM_BITS-1:0] tad_safe_alarm;
  logic tad_safe_log_valid;
  logic [4:0] tad_safe_log_cause;
  logic [39:0] tad_safe_log_addr;
  logic [31:0] tad_safe_log_detail;
  logic tad_safe_ev_ecc_ce;
  logic tad_safe_ev_ecc_ue;
  logic tad_safe_ev_residue;
  logic tad_safe_ev_transport;
  logic tad_safe_ev_lockstep;

  logic past_valid = 1'b0;
  logic [ABORT_AGE_BITS-1:0] abort_age;
  logic [ABORT_AGE_BITS-1:0] pending_age;
  logic alarm_in;
  logic alarm_in_hold;

  tad_cmd_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .tad_csr_enable(tad_csr_enable),
      .tad_csr_ring_base(tad_csr_ring_base),
      .tad_csr_ring_size(tad_csr_ring_size),
      .tad_csr_ring_tail(tad_csr_ring_tail),
      .tad_csr_abort(tad_csr_abort),
      .tad_csr_resume(tad_csr_resume),
      .tad_csr_skip(tad_csr_skip),
      .tad_spm_filled(tad_spm_filled),
      .tad_safe_abort_req(tad_safe_abort_req),
      .tad_safe_abort_cause(tad_safe_abort_cause),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_cmd_df_valid(tad_cmd_df_valid),
      .tad_dma_df_ready(tad_dma_df_ready),
      .tad_cmd_df_addr(tad_cmd_df_addr),
      .tad_dma_df_beat_valid(tad_dma_df_beat_valid),
      .tad_dma_df_beat(tad_dma_df_beat),
      .tad_dma_df_beat_last(tad_dma_df_beat_last),
      .tad_dma_df_resp(tad_dma_df_resp),
      .tad_dma_rd_resp(tad_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_dma_rd_err_addr),
      .tad_dma_wr_resp(tad_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_dma_wr_err_addr),
      .tad_opf_idle(tad_opf_idle),
      .tad_ppu_idle(tad_ppu_idle),
      .tad_dma_idle(tad_dma_idle),
      .tad_cmd_chk_done(tad_cmd_chk_done),
      .tad_cmd_chk_cause(tad_cmd_chk_cause),
      .tad_cmd_work_done(tad_cmd_work_done),
      .tad_cmd_desc(tad_cmd_desc),
      .tad_cmd_chk_start(tad_cmd_chk_start),
      .tad_cmd_job_start(tad_cmd_job_start),
      .tad_cmd_job_run(tad_cmd_job_run),
      .tad_cmd_ring_head(tad_cmd_ring_head),
      .tad_cmd_cur_index(tad_cmd_cur_index),
      .tad_cmd_busy(tad_cmd_busy),
      .tad_cmd_fetch_owed(tad_cmd_fetch_owed),
      .tad_cmd_abort_pending(tad_cmd_abort_pending),
      .tad_cmd_flag_err(tad_cmd_flag_err),
      .tad_cmd_idle(tad_cmd_idle),
      .tad_cmd_halted(tad_cmd_halted),
      .tad_cmd_aborting(tad_cmd_aborting),
      .tad_cmd_job_done(tad_cmd_job_done),
      .tad_cmd_job_irq(tad_cmd_job_irq),
      .tad_cmd_job_error(tad_cmd_job_error),
      .tad_cmd_job_cause(tad_cmd_job_cause),
      .tad_cmd_job_index(tad_cmd_job_index),
      .tad_cmd_job_tag(tad_cmd_job_tag),
      .tad_cmd_job_addr(tad_cmd_job_addr),
      .tad_cmd_job_detail(tad_cmd_job_detail),
      .tad_cmd_job_state(tad_cmd_job_state)
  );

  tad_safe_alarm u_alarm (
      .clk(clk),
      .rst_n(rst_n),
      .tad_spm_ce(tad_spm_ce),
      .tad_spm_ue(tad_spm_ue),
      .tad_spm_err_addr(tad_spm_err_addr),
      .tad_spm_err_syn(tad_spm_err_syn),
      .tad_acc_ce(tad_acc_ce),
      .tad_acc_ue(tad_acc_ue),
      .tad_acc_err_addr(tad_acc_err_addr),
      .tad_acc_err_syn(tad_acc_err_syn),
      .tad_spm_scrub_ue(tad_spm_scrub_ue),
      .tad_res_alm_residue(tad_res_alm_residue),
      .tad_res_alm_transport(tad_res_alm_transport),
      .tad_safe_lock_cmd_mismatch(tad_safe_lock_cmd_mismatch),
      .tad_safe_lock_dma_mismatch(tad_safe_lock_dma_mismatch),
      .tad_safe_lock_agen_mismatch(tad_safe_lock_agen_mismatch),
      .tad_safe_lock_wb_mismatch(tad_safe_lock_wb_mismatch),
      .tad_safe_lock_issue_mismatch(tad_safe_lock_issue_mismatch),
      .tad_safe_lock_bload_mismatch(tad_safe_lock_bload_mismatch),
      .tad_safe_lock_pix_mismatch(tad_safe_lock_pix_mismatch),
      .tad_safe_burst_mismatch(tad_safe_burst_mismatch),
      .tad_cmd_flag_err(tad_cmd_flag_err),
      .tad_cmd_hold_err(tad_cmd_hold_err),
      .tad_cmd_aborting(tad_cmd_aborting),
      .tad_cmd_abort_pending(tad_cmd_abort_pending),
      .tad_res_st_fail(tad_res_st_fail),
      .tad_res_st_lock_step(tad_res_st_lock_step),
      .alarm_ce(alarm_ce),
      .alarm_ue(alarm_ue),
      .tad_safe_alarm(tad_safe_alarm),
      .tad_csr_alarm_clear(tad_csr_alarm_clear),
      .tad_safe_abort_req(tad_safe_abort_req),
      .tad_safe_abort_cause(tad_safe_abort_cause),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_safe_log_valid(tad_safe_log_valid),
      .tad_safe_log_cause(tad_safe_log_cause),
      .tad_safe_log_addr(tad_safe_log_addr),
      .tad_safe_log_detail(tad_safe_log_detail),
      .tad_safe_ev_ecc_ce(tad_safe_ev_ecc_ce),
      .tad_safe_ev_ecc_ue(tad_safe_ev_ecc_ue),
      .tad_safe_ev_residue(tad_safe_ev_residue),
      .tad_safe_ev_transport(tad_safe_ev_transport),
      .tad_safe_ev_lockstep(tad_safe_ev_lockstep)
  );

  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  // Environment
  // One reset in the first cycle
  always @(*) begin
    assume (rst_n == past_valid);
  end

  // An alarm that aborts a job, as the safety unit takes it in
  assign alarm_in = tad_spm_ue || tad_acc_ue || tad_res_alm_residue || tad_res_alm_transport
      || ((tad_safe_lock_cmd_mismatch || tad_safe_lock_dma_mismatch || tad_safe_lock_agen_mismatch
           || tad_safe_lock_wb_mismatch || tad_safe_lock_issue_mismatch || tad_safe_lock_bload_mismatch
           || tad_safe_lock_pix_mismatch || tad_safe_burst_mismatch || tad_cmd_hold_err)
          && !tad_res_st_lock_step);

  // Cycles spent in the abort drain and with an abort pending, and alarms
  // seen while the job ran or held its end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_age <= '0;
      pending_age <= '0;
      alarm_in_hold <= 1'b0;
    end else begin
      if (tad_cmd_job_state != JOB_ABORT) begin
        abort_age <= '0;
      end else if (abort_age != '1) begin
        abort_age <= abort_age + 1'b1;
      end
      if (!tad_cmd_abort_pending) begin
        pending_age <= '0;
      end else if (pending_age != '1) begin
        pending_age <= pending_age + 1'b1;
      end
      if (tad_cmd_job_done) begin
        alarm_in_hold <= 1'b0;
      end else if (alarm_in && ((tad_cmd_job_state == JOB_RUN) || (tad_cmd_job_state == JOB_HOLD))) begin
        alarm_in_hold <= 1'b1;
      end
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
`ifdef FV_ABORT
      // the drain ends within the watchdog, fatal or not, and so does every
      // pending abort, the wait for a last descriptor beat included
      assert (abort_age <= TAD_ABORT_WATCHDOG + 2);
      assert (!tad_cmd_abort_pending || (pending_age <= TAD_ABORT_WATCHDOG + 6));

      // Strengthening for the induction. Each flag agrees with its
      // duplicate and the state, the drain state always has its cause and
      // owes no descriptor beat outside the fatal state, and the watchdog
      // and drain counts follow our own counts.
      assert (!u_fetch.tad_cmd_df_valid || (tad_cmd_job_state == JOB_FETCH_REQ));
      assert (u_fetch.job_open == u_fetch.u_flags.tad_safe_job_open_dup);
      assert (u_fetch.fetch_owed == u_fetch.u_flags.tad_safe_fetch_owed_dup);
      assert (!u_fetch.fetch_owed || (tad_cmd_job_state == JOB_FETCH_DATA) ||
              (tad_safe_fatal && ((tad_cmd_job_state == JOB_ABORT) || (tad_cmd_job_state == JOB_END))));
      assert (u_fetch.job_open == (tad_cmd_job_state != JOB_IDLE));
      assert (u_fetch.end_ready == (tad_cmd_job_state == JOB_END));
      if (tad_cmd_job_state == JOB_ABORT) begin
        assert (u_fetch.err_valid && u_fetch.job_open);
        assert (u_fetch.drain_count == ((abort_age > 3) ? 2'd3 : abort_age[1:0]));
        assert (pending_age >= abort_age);
        assert (pending_age <= TAD_ABORT_WATCHDOG + 2 + ((abort_age > 3) ? 3 : abort_age));
      end
      if (tad_cmd_abort_pending) begin
        assert ((tad_cmd_job_state == JOB_FETCH_REQ) || (tad_cmd_job_state == JOB_FETCH_DATA) ||
                (tad_cmd_job_state == JOB_ABORT) || (tad_cmd_job_state == JOB_END));
      end
      if ((tad_cmd_job_state == JOB_FETCH_REQ) || (tad_cmd_job_state == JOB_FETCH_DATA)) begin
        assert (pending_age <= TAD_ABORT_WATCHDOG + 1);
      end
      assert (u_alarm.tad_safe_wdog_count == ((pending_age > TAD_ABORT_WATCHDOG) ? TAD_ABORT_WATCHDOG : pending_age));
      if (pending_age > TAD_ABORT_WATCHDOG) begin
        assert (tad_safe_fatal);
      end
`endif
`ifdef FV_HOLD
      // an alarm during the run or the end hold fails the job
      if (tad_cmd_job_done) begin
        assert (tad_cmd_job_error || !alarm_in_hold);
      end
`endif
    end
  end

endmodule
