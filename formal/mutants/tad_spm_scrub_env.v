// Background scrub with its report address taken only under a report, as
// tad_csr takes it: the SCRUB_UE log loads the address only in a cycle in
// which the word count is nonzero. Every other input is left free.
module tad_spm_scrub_env (
    clk,
    rst_n,
    tad_csr_scrub_en,
    tad_csr_scrub_interval,
    tad_res_st_busy,
    tad_spm_filled,
    tad_spm_scrub_gnt,
    tad_spm_pair_rdata,
    tad_spm_pair_we_s1,
    tad_spm_pair_line_s1,
    tad_spm_a_rd_s1,
    tad_spm_a_row_s1,
    tad_spm_b_rd_s1,
    tad_spm_b_row_s1,
    tad_spm_dma_rd_s1,
    tad_spm_dma_wr_s1,
    tad_spm_dma_beat_s1,
    tad_spm_wb_wr_s1,
    tad_spm_wb_row_s1,
    tad_spm_wb_mask_s1,
    tad_spm_inj_hit,
    tad_spm_inj_word,
    tad_spm_cwb_held,
    tad_spm_cwb_held_pair,
    tad_spm_cwb_held_line,
    tad_spm_scrub_req,
    tad_spm_scrub_pair,
    tad_spm_scrub_line,
    tad_spm_scrub_we,
    tad_spm_scrub_code,
    tad_spm_scrub_row,
    tad_spm_scrub_read,
    tad_spm_scrub_sweep,
    tad_spm_scrub_ce_count,
    tad_spm_scrub_ue_count,
    tad_spm_scrub_ue_logged,
    tad_spm_scrub_full
);

  `include "tad_defs.vh"

  localparam LINE_AW = $clog2(TAD_SPM_DEPTH);
  localparam PAIR_AW = $clog2(TAD_SPM_PAIRS);
  localparam LINE_WORDS = 4;
  localparam LINE_CODE = LINE_WORDS * TAD_SPM_CODE;
  localparam CWB_ENTRIES = TAD_SPM_CWB_ENTRIES;
  localparam GAP_W = TAD_SCRUB_INTERVAL_BITS;

  input wire clk;
  input wire rst_n;
  input wire tad_csr_scrub_en;
  input wire [GAP_W-1:0] tad_csr_scrub_interval;
  input wire tad_res_st_busy;
  input wire tad_spm_filled;
  input wire tad_spm_scrub_gnt;
  input wire [TAD_SPM_PAIRS*LINE_CODE-1:0] tad_spm_pair_rdata;
  input wire [TAD_SPM_PAIRS*LINE_WORDS-1:0] tad_spm_pair_we_s1;
  input wire [TAD_SPM_PAIRS*LINE_AW-1:0] tad_spm_pair_line_s1;
  input wire tad_spm_a_rd_s1;
  input wire [TAD_SPM_ROW_AW-1:0] tad_spm_a_row_s1;
  input wire tad_spm_b_rd_s1;
  input wire [TAD_SPM_ROW_AW-1:0] tad_spm_b_row_s1;
  input wire tad_spm_dma_rd_s1;
  input wire tad_spm_dma_wr_s1;
  input wire [TAD_SPM_BEAT_AW-1:0] tad_spm_dma_beat_s1;
  input wire tad_spm_wb_wr_s1;
  input wire [TAD_SPM_ROW_AW-1:0] tad_spm_wb_row_s1;
  input wire [LINE_WORDS-1:0] tad_spm_wb_mask_s1;
  input wire tad_spm_inj_hit;
  input wire [TAD_SPM_WORD_AW-1:0] tad_spm_inj_word;
  input wire [CWB_ENTRIES*LINE_WORDS-1:0] tad_spm_cwb_held;
  input wire [CWB_ENTRIES*PAIR_AW-1:0] tad_spm_cwb_held_pair;
  input wire [CWB_ENTRIES*LINE_AW-1:0] tad_spm_cwb_held_line;
  output wire tad_spm_scrub_req;
  output wire [PAIR_AW-1:0] tad_spm_scrub_pair;
  output wire [LINE_AW-1:0] tad_spm_scrub_line;
  output wire [LINE_WORDS-1:0] tad_spm_scrub_we;
  output wire [LINE_CODE-1:0] tad_spm_scrub_code;
  output wire [TAD_SPM_ROW_AW-1:0] tad_spm_scrub_row;
  output wire tad_spm_scrub_read;
  output wire tad_spm_scrub_sweep;
  output wire [2:0] tad_spm_scrub_ce_count;
  output wire [2:0] tad_spm_scrub_ue_count;
  output wire [TAD_SPM_WORD_AW-1:0] tad_spm_scrub_ue_logged;
  output wire tad_spm_scrub_full;

  wire [TAD_SPM_WORD_AW-1:0] tad_spm_scrub_ue_addr;

  assign tad_spm_scrub_ue_logged = (tad_spm_scrub_ue_count != 3'd0) ? tad_spm_scrub_ue_addr
                                 : {TAD_SPM_WORD_AW{1'b0}};

  tad_spm_scrub #(
      .CWB_ENTRIES(CWB_ENTRIES)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .tad_csr_scrub_en(tad_csr_scrub_en),
      .tad_csr_scrub_interval(tad_csr_scrub_interval),
      .tad_res_st_busy(tad_res_st_busy),
      .tad_spm_filled(tad_spm_filled),
      .tad_spm_scrub_gnt(tad_spm_scrub_gnt),
      .tad_spm_pair_rdata(tad_spm_pair_rdata),
      .tad_spm_pair_we_s1(tad_spm_pair_we_s1),
      .tad_spm_pair_line_s1(tad_spm_pair_line_s1),
      .tad_spm_a_rd_s1(tad_spm_a_rd_s1),
      .tad_spm_a_row_s1(tad_spm_a_row_s1),
      .tad_spm_b_rd_s1(tad_spm_b_rd_s1),
      .tad_spm_b_row_s1(tad_spm_b_row_s1),
      .tad_spm_dma_rd_s1(tad_spm_dma_rd_s1),
      .tad_spm_dma_wr_s1(tad_spm_dma_wr_s1),
      .tad_spm_dma_beat_s1(tad_spm_dma_beat_s1),
      .tad_spm_wb_wr_s1(tad_spm_wb_wr_s1),
      .tad_spm_wb_row_s1(tad_spm_wb_row_s1),
      .tad_spm_wb_mask_s1(tad_spm_wb_mask_s1),
      .tad_spm_inj_hit(tad_spm_inj_hit),
      .tad_spm_inj_word(tad_spm_inj_word),
      .tad_spm_cwb_held(tad_spm_cwb_held),
      .tad_spm_cwb_held_pair(tad_spm_cwb_held_pair),
      .tad_spm_cwb_held_line(tad_spm_cwb_held_line),
      .tad_spm_scrub_req(tad_spm_scrub_req),
      .tad_spm_scrub_pair(tad_spm_scrub_pair),
      .tad_spm_scrub_line(tad_spm_scrub_line),
      .tad_spm_scrub_we(tad_spm_scrub_we),
      .tad_spm_scrub_code(tad_spm_scrub_code),
      .tad_spm_scrub_row(tad_spm_scrub_row),
      .tad_spm_scrub_read(tad_spm_scrub_read),
      .tad_spm_scrub_sweep(tad_spm_scrub_sweep),
      .tad_spm_scrub_ce_count(tad_spm_scrub_ce_count),
      .tad_spm_scrub_ue_count(tad_spm_scrub_ue_count),
      .tad_spm_scrub_ue_addr(tad_spm_scrub_ue_addr),
      .tad_spm_scrub_full(tad_spm_scrub_full)
  );

endmodule
