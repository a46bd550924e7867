// Parity over the held results of the descriptor check.
// At the end of the check we store one parity bit per group of result
// fields, then recompute the parities in every cycle and compare them with
// the stored ones one cycle later while the job runs. A mismatch is reported
// once, and the next check rearms the compare.
module tad_safe_chk_hold (
    clk,
    rst_n,
    tad_cmd_chk_start,
    tad_cmd_chk_done,
    tad_cmd_job_run,
    tad_cmd_chk_held,
    tad_safe_hold_err
);

  localparam GROUPS = 8;
  localparam GROUP_BITS = 128;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_chk_start;
  input wire tad_cmd_chk_done;
  input wire tad_cmd_job_run;
  input wire [GROUPS*GROUP_BITS-1:0] tad_cmd_chk_held;
  output wire tad_safe_hold_err;

  reg [GROUPS-1:0] tad_safe_hold_parity;
  reg [GROUPS-1:0] tad_safe_hold_stored;
  reg [GROUPS-1:0] tad_safe_hold_parity_q;
  reg tad_safe_hold_armed;

  integer group;

  // Group parities
  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      tad_safe_hold_parity[group] = ^tad_cmd_chk_held[group*GROUP_BITS+:GROUP_BITS];
    end
  end

  // The recomputed parities take a register stage before the compare, to
  // keep the wide XOR trees and the compare in separate cycles
  assign tad_safe_hold_err = tad_safe_hold_armed && tad_cmd_job_run &&
      (tad_safe_hold_parity_q != tad_safe_hold_stored);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_hold_parity_q <= {GROUPS{1'b0}};
      tad_safe_hold_stored   <= {GROUPS{1'b0}};
      tad_safe_hold_armed    <= 1'b0;
    end else begin
      tad_safe_hold_parity_q <= tad_safe_hold_parity;
      if (tad_cmd_chk_done) begin
        tad_safe_hold_stored <= tad_safe_hold_parity;
      end
      if (tad_cmd_chk_start || tad_safe_hold_err) begin
        tad_safe_hold_armed <= 1'b0;
      end else if (tad_cmd_chk_done) begin
        tad_safe_hold_armed <= 1'b1;
      end
    end
  end

endmodule
