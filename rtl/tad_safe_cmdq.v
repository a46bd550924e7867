// Parity of the tad_opf command queue. Each entry keeps one parity bit for
// the fields of each of its three readers (the A address generator, the B
// loader and the issue control), written at the push, and every reader's
// fields are checked for as long as its pointer holds the entry. The
// parameter half select, which the B loader writes later, keeps a copy.
module tad_safe_cmdq (
    clk,
    rst_n,
    tad_opf_cmdq_push,
    tad_opf_cmdq_wr_idx,
    tad_opf_cmdq_wr_a,
    tad_opf_cmdq_wr_b,
    tad_opf_cmdq_wr_head,
    tad_opf_agen_cmd_avail,
    tad_opf_cmdq_a_idx,
    tad_opf_cmdq_rd_a,
    tad_opf_bload_cmd_avail,
    tad_opf_cmdq_b_idx,
    tad_opf_cmdq_rd_b,
    tad_opf_issue_head_avail,
    tad_opf_cmdq_head_idx,
    tad_opf_cmdq_rd_head,
    tad_opf_bload_psel_valid,
    tad_opf_bload_psel,
    tad_opf_issue_head_psel,
    tad_opf_cmdq_alarm
);

  parameter QUEUE_DEPTH = 2;
  parameter QUEUE_BITS = 1;
  parameter A_BITS = 1;
  parameter B_BITS = 1;
  parameter HEAD_BITS = 1;

  input wire clk;
  input wire rst_n;
  // push
  input wire tad_opf_cmdq_push;
  input wire [QUEUE_BITS-1:0] tad_opf_cmdq_wr_idx;
  input wire [A_BITS-1:0] tad_opf_cmdq_wr_a;
  input wire [B_BITS-1:0] tad_opf_cmdq_wr_b;
  input wire [HEAD_BITS-1:0] tad_opf_cmdq_wr_head;
  // the three read pointers and what they read
  input wire tad_opf_agen_cmd_avail;
  input wire [QUEUE_BITS-1:0] tad_opf_cmdq_a_idx;
  input wire [A_BITS-1:0] tad_opf_cmdq_rd_a;
  input wire tad_opf_bload_cmd_avail;
  input wire [QUEUE_BITS-1:0] tad_opf_cmdq_b_idx;
  input wire [B_BITS-1:0] tad_opf_cmdq_rd_b;
  input wire tad_opf_issue_head_avail;
  input wire [QUEUE_BITS-1:0] tad_opf_cmdq_head_idx;
  input wire [HEAD_BITS-1:0] tad_opf_cmdq_rd_head;
  // parameter half select, written at the B pointer and read at the head
  input wire tad_opf_bload_psel_valid;
  input wire tad_opf_bload_psel;
  input wire tad_opf_issue_head_psel;
  output wire tad_opf_cmdq_alarm;

  // parity storage
  reg [QUEUE_DEPTH-1:0] tad_safe_cmdq_par_a;
  reg [QUEUE_DEPTH-1:0] tad_safe_cmdq_par_b;
  reg [QUEUE_DEPTH-1:0] tad_safe_cmdq_par_head;
  reg [QUEUE_DEPTH-1:0] tad_safe_cmdq_psel;

  always @(posedge clk) begin
    if (tad_opf_cmdq_push) begin
      tad_safe_cmdq_par_a[tad_opf_cmdq_wr_idx] <= ^tad_opf_cmdq_wr_a;
      tad_safe_cmdq_par_b[tad_opf_cmdq_wr_idx] <= ^tad_opf_cmdq_wr_b;
      tad_safe_cmdq_par_head[tad_opf_cmdq_wr_idx] <= ^tad_opf_cmdq_wr_head;
    end
  end

  // The queue's own select bits are reset, so the copy is too
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tad_safe_cmdq_psel <= {QUEUE_DEPTH{1'b0}};
    else if (tad_opf_bload_psel_valid) tad_safe_cmdq_psel[tad_opf_cmdq_b_idx] <= tad_opf_bload_psel;
  end

  // checks at the read pointers
  wire tad_safe_cmdq_a_bad;
  wire tad_safe_cmdq_b_bad;
  wire tad_safe_cmdq_head_bad;

  assign tad_safe_cmdq_a_bad = tad_opf_agen_cmd_avail
      && ((^tad_opf_cmdq_rd_a) != tad_safe_cmdq_par_a[tad_opf_cmdq_a_idx]);
  assign tad_safe_cmdq_b_bad = tad_opf_bload_cmd_avail
      && ((^tad_opf_cmdq_rd_b) != tad_safe_cmdq_par_b[tad_opf_cmdq_b_idx]);
  assign tad_safe_cmdq_head_bad = tad_opf_issue_head_avail
      && (((^tad_opf_cmdq_rd_head) != tad_safe_cmdq_par_head[tad_opf_cmdq_head_idx])
      || (tad_opf_issue_head_psel != tad_safe_cmdq_psel[tad_opf_cmdq_head_idx]));

  reg tad_safe_cmdq_alarm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tad_safe_cmdq_alarm_q <= 1'b0;
    else
      tad_safe_cmdq_alarm_q <= tad_safe_cmdq_a_bad || tad_safe_cmdq_b_bad || tad_safe_cmdq_head_bad;
  end

  assign tad_opf_cmdq_alarm = tad_safe_cmdq_alarm_q;

endmodule
