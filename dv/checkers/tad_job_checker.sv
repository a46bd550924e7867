// Job end against the alarms the safety unit takes in, bound in tad_top
module tad_job_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       tad_spm_ue,
    input logic       tad_acc_ue,
    input logic       tad_res_alm_residue,
    input logic       tad_res_alm_transport,
    input logic       tad_safe_lock_cmd_mismatch,
    input logic       tad_safe_lock_dma_mismatch,
    input logic       tad_safe_lock_agen_mismatch,
    input logic       tad_safe_lock_wb_mismatch,
    input logic       tad_safe_lock_issue_mismatch,
    input logic       tad_safe_lock_bload_mismatch,
    input logic       tad_safe_lock_pix_mismatch,
    input logic       tad_safe_burst_mismatch,
    input logic       tad_cmd_hold_err,
    input logic       tad_res_st_lock_step,
    input logic [2:0] tad_cmd_job_state,
    input logic       tad_cmd_job_done,
    input logic       tad_cmd_job_error
);

  localparam logic [2:0] JOB_RUN = 3'd4;
  localparam logic [2:0] JOB_HOLD = 3'd5;

  bit alarm_in_job;

  // Alarms that abort a job
  wire alarm_in = tad_spm_ue || tad_acc_ue || tad_res_alm_residue || tad_res_alm_transport ||
      ((tad_safe_lock_cmd_mismatch || tad_safe_lock_dma_mismatch || tad_safe_lock_agen_mismatch ||
        tad_safe_lock_wb_mismatch || tad_safe_lock_issue_mismatch || tad_safe_lock_bload_mismatch ||
        tad_safe_lock_pix_mismatch || tad_safe_burst_mismatch || tad_cmd_hold_err) &&
       !tad_res_st_lock_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_in_job <= 1'b0;
    end else if (tad_cmd_job_done) begin
      alarm_in_job <= 1'b0;
    end else if (alarm_in && (tad_cmd_job_state == JOB_RUN || tad_cmd_job_state == JOB_HOLD)) begin
      alarm_in_job <= 1'b1;
    end
  end

  alarm_fails_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_job_done && alarm_in_job |-> tad_cmd_job_error);

endmodule
