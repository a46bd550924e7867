// Duplicate flops of the job open and fetch owed flags of tad_cmd_fetch.
// Each duplicate loads the same next value as its flag, so the two differ
// only in the cycle after one of them was upset. The job state then gives
// the right value, because one upset cannot hit a flag pair and the state,
// and the controller acts on that vote in the same cycle.
module tad_safe_cmd_flags (
    clk,
    rst_n,
    tad_cmd_job_open_q,
    tad_cmd_fetch_owed_q,
    tad_cmd_job_open_next,
    tad_cmd_fetch_owed_next,
    tad_cmd_state_open,
    tad_cmd_state_fetch,
    tad_safe_job_open,
    tad_safe_fetch_owed,
    tad_safe_flag_err
);

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_job_open_q;
  input wire tad_cmd_fetch_owed_q;
  input wire tad_cmd_job_open_next;
  input wire tad_cmd_fetch_owed_next;
  input wire tad_cmd_state_open;
  input wire tad_cmd_state_fetch;
  output wire tad_safe_job_open;
  output wire tad_safe_fetch_owed;
  output wire tad_safe_flag_err;

  reg  tad_safe_job_open_dup;
  reg  tad_safe_fetch_owed_dup;

  wire tad_safe_open_differs = tad_cmd_job_open_q ^ tad_safe_job_open_dup;
  wire tad_safe_owed_differs = tad_cmd_fetch_owed_q ^ tad_safe_fetch_owed_dup;

  // Vote with the job state
  assign tad_safe_job_open   = tad_safe_open_differs ? tad_cmd_state_open : tad_cmd_job_open_q;
  assign tad_safe_fetch_owed = tad_safe_owed_differs ? tad_cmd_state_fetch : tad_cmd_fetch_owed_q;
  assign tad_safe_flag_err   = tad_safe_open_differs | tad_safe_owed_differs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_job_open_dup   <= 1'b0;
      tad_safe_fetch_owed_dup <= 1'b0;
    end else begin
      tad_safe_job_open_dup   <= tad_cmd_job_open_next;
      tad_safe_fetch_owed_dup <= tad_cmd_fetch_owed_next;
    end
  end

endmodule
