// Assertions on tad_opf, bound from outside the RTL
module tad_opf_checker (
    input logic clk,
    input logic rst_n,
    input logic tad_cmd_flush,
    input logic [3:0] tad_cmd_cfg_afmt,
    input logic [3:0] tad_cmd_cfg_ofmt,
    input logic tad_opf_spma_req,
    input logic [31:0] tad_opf_spma_addr,
    input logic tad_spm_a_gnt,
    input logic tad_opf_spmb_req,
    input logic [31:0] tad_opf_spmb_addr,
    input logic tad_spm_b_gnt,
    input logic tad_opf_row_valid,
    input logic tad_opf_row_lane,
    input logic [7:0] tad_opf_row_idx,
    input logic tad_opf_row_psel,
    input logic tad_opf_row_last,
    input logic tad_opf_row_end,
    input logic tad_ppu_credit,
    input logic tad_opf_param_valid,
    input logic tad_opf_param_half,
    input logic tad_opf_tinfo_valid,
    input logic tad_ppu_tinfo_ready,
    input logic [19:0] tad_opf_tinfo_c_base,
    input logic [7:0] tad_opf_stage_valid,
    input logic [15:0] tad_opf_a_res,
    input logic tad_opf_lane_valid,
    input logic [15:0] tad_opf_lane_row_res,
    input logic tad_opf_lane_w_valid,
    input logic tad_opf_lane_w_half,
    input logic [5:0] tad_opf_aret_count,
    input logic [5:0] tad_opf_aret_reserved,
    input logic [8:0] tad_opf_issue_credits,
    input logic tad_opf_issue_fire,
    input logic tad_opf_issue_bsel,
    input logic tad_opf_bload_wr_valid,
    input logic tad_opf_bload_wr_half,
    input logic tad_opf_bload_idle,
    input logic [15:0] tad_opf_bload_pass_count,
    input logic [11:0] tad_opf_bload_chunks,
    input logic [15:0] tad_opf_bload_in_c
);

  `include "tad_defs.vh"

  localparam int FIFO_DEPTH = 16;

  int cycle;
  int b_use[2];
  int p_use[2];
  int row_time[256];
  int row_pass[256];
  int pass_number;
  int outstanding;
  bit spacing_bad;
  int need;

  always_comb begin
    case (tad_cmd_cfg_ofmt)
      TAD_FMT_INT4: need = (TAD_CHANNELS / 2 + 31) / 32;
      TAD_FMT_BF16, TAD_FMT_FP16: need = (2 * TAD_CHANNELS + 31) / 32;
      TAD_FMT_INT32, TAD_FMT_FP32: need = (4 * TAD_CHANNELS + 31) / 32;
      default: need = (TAD_CHANNELS + 31) / 32;
    endcase
  end

  // Row timeline bookkeeping
  always_comb begin
    int pass_now;
    pass_now = (tad_opf_row_idx == 8'd0) ? pass_number + 1 : pass_number;
    spacing_bad = tad_opf_row_valid && (row_pass[tad_opf_row_idx] >= 0)
        && (row_pass[tad_opf_row_idx] < pass_now)
        && (cycle - row_time[tad_opf_row_idx] < TAD_PASS_SPACING);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      b_use[0] <= -1000;
      b_use[1] <= -1000;
      p_use[0] <= -1000;
      p_use[1] <= -1000;
      pass_number <= 0;
      outstanding <= 0;
      for (int q = 0; q < 256; q++) row_pass[q] <= -10;
    end else begin
      cycle <= cycle + 1;
      if (tad_opf_issue_fire) b_use[tad_opf_issue_bsel] <= cycle;
      if (tad_opf_row_valid) p_use[tad_opf_row_psel] <= cycle;
      if (tad_cmd_flush) begin
        pass_number <= pass_number + 2;
        outstanding <= 0;
      end else begin
        if (tad_opf_row_valid) begin
          if (tad_opf_row_idx == 8'd0) pass_number <= pass_number + 1;
          row_time[tad_opf_row_idx] <= cycle;
          row_pass[tad_opf_row_idx] <= (tad_opf_row_idx == 8'd0) ? pass_number + 1 : pass_number;
        end
        outstanding <= outstanding + ((tad_opf_row_valid && tad_opf_row_last) ? need : 0)
            - (tad_ppu_credit ? 1 : 0);
      end
    end
  end

  // Scratchpad requests are held with their address until the grant
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_opf_spma_req && !tad_spm_a_gnt |=> tad_opf_spma_req && $stable(
      tad_opf_spma_addr
  ));
  b_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_opf_spmb_req && !tad_spm_b_gnt |=> tad_opf_spmb_req && $stable(
      tad_opf_spmb_addr
  ));

  // Prefetch FIFO
  fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_opf_aret_count <= FIFO_DEPTH && tad_opf_aret_reserved <= FIFO_DEPTH);
  fifo_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) tad_opf_aret_count <= tad_opf_aret_reserved);

  // Credits
  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tad_opf_issue_credits <= TAD_OBUF_DEPTH);
  credits_cover_rows :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= TAD_OBUF_DEPTH);

  // Halves stay unchanged until their last row has passed the array or the post-processor
  b_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_opf_bload_wr_valid |-> cycle - b_use[tad_opf_bload_wr_half] > TAD_ARRAY_OUT);
  weight_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_opf_lane_w_valid |-> cycle - b_use[tad_opf_lane_w_half] > TAD_ARRAY_OUT);
  param_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_opf_param_valid |-> cycle - p_use[tad_opf_param_half] >= TAD_PPU_OUT);

  // The loader forms its end-of-pass values from the command it holds
  bload_command_held :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_flush)
      !tad_opf_bload_idle |-> $stable(
      {tad_opf_bload_pass_count, tad_opf_bload_chunks, tad_opf_bload_in_c, tad_cmd_cfg_afmt}
  ));

  // Pass spacing between row q of a pass and of every earlier pass, of any
  // command
  spacing_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !spacing_bad);

  // Row sideband and skew
  row_end_is_last :
  assert property (@(posedge clk) disable iff (!rst_n) tad_opf_row_end |-> tad_opf_row_last);
  tinfo_held :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_flush)
      tad_opf_tinfo_valid && !tad_ppu_tinfo_ready
      |=> tad_opf_tinfo_valid && $stable(
      tad_opf_tinfo_c_base
  ));

  genvar s;
  generate
    for (s = 0; s < TAD_STAGES; s = s + 1) begin : g_stage
      // The history starts at reset
      stage_timing :
      assert property (@(posedge clk) disable iff (!rst_n || cycle < 64)
          tad_opf_stage_valid[s] == $past(
          tad_opf_row_valid && !tad_opf_row_lane, TAD_SEED_LAT + s * TAD_L
      ));
      residue_code :
      assert property (@(posedge clk) disable iff (!rst_n)
          tad_opf_stage_valid[s] |-> tad_opf_a_res[2*s+:2] != 2'd3);
    end
  endgenerate

  // Lane rows reach the lanes at the seed cycle and never the array
  lane_timing :
  assert property (@(posedge clk) disable iff (!rst_n || cycle < 64)
      tad_opf_lane_valid == $past(
      tad_opf_row_valid && tad_opf_row_lane, TAD_SEED_LAT
  ));
  lane_flag_with_row :
  assert property (@(posedge clk) disable iff (!rst_n) tad_opf_row_lane |-> tad_opf_row_valid);

  genvar w;
  generate
    for (w = 0; w < TAD_ROW_WORDS; w = w + 1) begin : g_lane_word
      lane_residue_code :
      assert property (@(posedge clk) disable iff (!rst_n)
          tad_opf_lane_valid |-> tad_opf_lane_row_res[2*w+:2] != 2'd3);
    end
  endgenerate

endmodule

bind tad_opf tad_opf_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .tad_cmd_flush         (tad_cmd_flush),
    .tad_cmd_cfg_afmt      (tad_cmd_cfg_afmt),
    .tad_cmd_cfg_ofmt      (tad_cmd_cfg_ofmt),
    .tad_opf_spma_req      (tad_opf_spma_req),
    .tad_opf_spma_addr     (32'(tad_opf_spma_addr)),
    .tad_spm_a_gnt         (tad_spm_a_gnt),
    .tad_opf_spmb_req      (tad_opf_spmb_req),
    .tad_opf_spmb_addr     (32'(tad_opf_spmb_addr)),
    .tad_spm_b_gnt         (tad_spm_b_gnt),
    .tad_opf_row_valid     (tad_opf_row_valid),
    .tad_opf_row_lane      (tad_opf_row_lane),
    .tad_opf_row_idx       (tad_opf_row_idx),
    .tad_opf_row_psel      (tad_opf_row_psel),
    .tad_opf_row_last      (tad_opf_row_last),
    .tad_opf_row_end       (tad_opf_row_end),
    .tad_ppu_credit        (tad_ppu_credit),
    .tad_opf_param_valid   (tad_opf_param_valid),
    .tad_opf_param_half    (tad_opf_param_half),
    .tad_opf_tinfo_valid   (tad_opf_tinfo_valid),
    .tad_ppu_tinfo_ready   (tad_ppu_tinfo_ready),
    .tad_opf_tinfo_c_base  (tad_opf_tinfo_c_base),
    // The skew's line registers rather than its output, so that a fault a
    // test puts on the stage valids between the units leaves this checker
    // to the valid check of the array
    .tad_opf_stage_valid   ({
      u_skew.g_word[7].tad_opf_skew_valid_line[TAD_SEED_LAT+7*TAD_L-1],
      u_skew.g_word[6].tad_opf_skew_valid_line[TAD_SEED_LAT+6*TAD_L-1],
      u_skew.g_word[5].tad_opf_skew_valid_line[TAD_SEED_LAT+5*TAD_L-1],
      u_skew.g_word[4].tad_opf_skew_valid_line[TAD_SEED_LAT+4*TAD_L-1],
      u_skew.g_word[3].tad_opf_skew_valid_line[TAD_SEED_LAT+3*TAD_L-1],
      u_skew.g_word[2].tad_opf_skew_valid_line[TAD_SEED_LAT+2*TAD_L-1],
      u_skew.g_word[1].tad_opf_skew_valid_line[TAD_SEED_LAT+TAD_L-1],
      u_skew.g_word[0].tad_opf_skew_valid_line[TAD_SEED_LAT-1]
    }),
    .tad_opf_a_res         (tad_opf_a_res),
    .tad_opf_lane_valid    (tad_opf_lane_valid),
    .tad_opf_lane_row_res  (tad_opf_lane_row_res),
    .tad_opf_lane_w_valid  (tad_opf_lane_w_valid),
    .tad_opf_lane_w_half   (tad_opf_lane_w_half),
    .tad_opf_aret_count    (6'(u_aret.tad_opf_aret_count)),
    .tad_opf_aret_reserved (6'(u_aret.tad_opf_aret_reserved)),
    .tad_opf_issue_credits (9'(u_issue.tad_opf_issue_credits)),
    .tad_opf_issue_fire    (u_issue.tad_opf_issue_fire),
    .tad_opf_issue_bsel    (u_issue.tad_opf_issue_bsel),
    .tad_opf_bload_wr_valid(u_bload.tad_opf_bload_wr_valid),
    .tad_opf_bload_wr_half (u_bload.tad_opf_bload_wr_half),
    .tad_opf_bload_idle    (u_bload.tad_opf_bload_state == 3'd0),
    .tad_opf_bload_pass_count(u_bload.tad_opf_bload_pass_count),
    .tad_opf_bload_chunks  (u_bload.tad_opf_bload_chunks),
    .tad_opf_bload_in_c    (u_bload.tad_opf_bload_in_c)
);
