// Issue register, skew lines and the registered broadcast to the array. A
// word s leaves the issue register and reaches its stage TAD_SEED_LAT + s*L
// cycles after the issue cycle, with its valid and B half select beside it.
// A lane row moves down the same lines with its stage valids low, and the
// lanes take the whole row from the lines at TAD_SEED_LAT. A second copy of
// the select line goes to the B buffers, which check each stage's half by it.
module tad_opf_skew (
    clk,
    rst_n,
    tad_opf_issue_fire,
    tad_opf_issue_lane,
    tad_opf_issue_bsel,
    tad_opf_aret_head,
    tad_opf_aret_head_res,
    tad_opf_stage_valid,
    tad_opf_skew_bsel,
    tad_opf_skew_bsel_copy,
    tad_opf_a_word,
    tad_opf_a_res,
    tad_opf_skew_lane_row,
    tad_opf_skew_lane_res
);

  `include "tad_defs.vh"

  localparam WORD_BITS = TAD_WORD_BITS + TAD_RES_BITS;

  input wire clk;
  input wire rst_n;
  input wire tad_opf_issue_fire;
  input wire tad_opf_issue_lane;
  input wire tad_opf_issue_bsel;
  input wire [TAD_ROW_BITS-1:0] tad_opf_aret_head;
  input wire [15:0] tad_opf_aret_head_res;
  output wire [TAD_STAGES-1:0] tad_opf_stage_valid;
  output wire [TAD_STAGES-1:0] tad_opf_skew_bsel;
  output wire [TAD_STAGES-1:0] tad_opf_skew_bsel_copy;
  output wire [TAD_ROW_BITS-1:0] tad_opf_a_word;
  output wire [TAD_STAGES*2-1:0] tad_opf_a_res;
  output wire [TAD_ROW_BITS-1:0] tad_opf_skew_lane_row;
  output wire [15:0] tad_opf_skew_lane_res;

  // Issue register
  reg tad_opf_skew_valid_s0;
  reg tad_opf_skew_bsel_s0;
  reg [TAD_ROW_BITS-1:0] tad_opf_skew_word_s0;
  reg [15:0] tad_opf_skew_res_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_skew_valid_s0 <= 1'b0;
      tad_opf_skew_bsel_s0  <= 1'b0;
    end else begin
      tad_opf_skew_valid_s0 <= tad_opf_issue_fire && !tad_opf_issue_lane;
      if (tad_opf_issue_fire) tad_opf_skew_bsel_s0 <= tad_opf_issue_bsel;
    end
  end

  always @(posedge clk) begin
    if (tad_opf_issue_fire) begin
      tad_opf_skew_word_s0 <= tad_opf_aret_head;
      tad_opf_skew_res_s0  <= tad_opf_aret_head_res;
    end
  end

  // One delay line per word; its last two registers form the broadcast tree
  genvar s;
  generate
    for (s = 0; s < TAD_STAGES; s = s + 1) begin : g_word
      localparam DEPTH = TAD_SEED_LAT + s * TAD_L;

      reg [DEPTH-1:0] tad_opf_skew_valid_line;
      reg [DEPTH-1:0] tad_opf_skew_bsel_line;
      reg [DEPTH*WORD_BITS-1:0] tad_opf_skew_data_line;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tad_opf_skew_valid_line <= {DEPTH{1'b0}};
          tad_opf_skew_bsel_line  <= {DEPTH{1'b0}};
        end else begin
          tad_opf_skew_valid_line <= {tad_opf_skew_valid_line[DEPTH-2:0], tad_opf_skew_valid_s0};
          tad_opf_skew_bsel_line  <= {tad_opf_skew_bsel_line[DEPTH-2:0], tad_opf_skew_bsel_s0};
        end
      end

      always @(posedge clk) begin
        tad_opf_skew_data_line <= {
          tad_opf_skew_data_line[(DEPTH-1)*WORD_BITS-1:0],
          tad_opf_skew_res_s0[2*s+:2],
          tad_opf_skew_word_s0[32*s+:32]
        };
      end

      assign tad_opf_stage_valid[s] = tad_opf_skew_valid_line[DEPTH-1];
      assign tad_opf_skew_bsel[s] = tad_opf_skew_bsel_line[DEPTH-1];
      assign tad_opf_a_word[32*s+:32] = tad_opf_skew_data_line[DEPTH*WORD_BITS-1-TAD_RES_BITS-:32];
      assign tad_opf_a_res[2*s+:2] = tad_opf_skew_data_line[DEPTH*WORD_BITS-1-:2];

      // Lane tap
      assign tad_opf_skew_lane_row[32*s+:32] =
          tad_opf_skew_data_line[TAD_SEED_LAT*WORD_BITS-1-TAD_RES_BITS-:32];
      assign tad_opf_skew_lane_res[2*s+:2] = tad_opf_skew_data_line[TAD_SEED_LAT*WORD_BITS-1-:2];
    end
  endgenerate

  // Select copy
  tad_safe_skew u_copy (
      .clk               (clk),
      .rst_n             (rst_n),
      .tad_opf_issue_fire(tad_opf_issue_fire),
      .tad_opf_issue_bsel(tad_opf_issue_bsel),
      .tad_safe_skew_bsel(tad_opf_skew_bsel_copy)
  );

endmodule
