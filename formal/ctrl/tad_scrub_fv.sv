// Scrub grants of the scratchpad arbiters, with the scrub's own request logic
module tad_scrub_fv (
    input logic clk,
    input logic rst_n
);

  `include "tad_defs.vh"

  localparam LINE_AW = $clog2(TAD_SPM_DEPTH);
  localparam PAIR_AW = $clog2(TAD_SPM_PAIRS);
  localparam LINE_WORDS = 4;
  localparam LINE_CODE = LINE_WORDS * TAD_SPM_CODE;
  localparam CWB_ENTRIES = TAD_SPM_CWB_ENTRIES;
  localparam REQ_A = 0;
  localparam REQ_WB = 1;
  localparam REQ_B = 2;
  localparam REQ_DMA = 3;
  localparam REQ_CWB = 4;
  localparam REQ_SCRUB = 5;
  localparam REQ_NUM = 6;

  // free inputs: the scrub's environment and the other requesters
  logic tad_csr_scrub_en;
  logic [TAD_SCRUB_INTERVAL_BITS-1:0] tad_csr_scrub_interval;
  logic tad_res_st_busy;
  logic tad_spm_filled;
  logic [TAD_SPM_PAIRS*LINE_CODE-1:0] tad_spm_pair_rdata;
  logic [TAD_SPM_PAIRS*LINE_WORDS-1:0] tad_spm_pair_we_s1;
  logic [TAD_SPM_PAIRS*LINE_AW-1:0] tad_spm_pair_line_s1;
  logic tad_spm_a_rd_s1;
  logic [TAD_SPM_ROW_AW-1:0] tad_spm_a_row_s1;
  logic tad_spm_b_rd_s1;
  logic [TAD_SPM_ROW_AW-1:0] tad_spm_b_row_s1;
  logic tad_spm_dma_rd_s1;
  logic tad_spm_dma_wr_s1;
  logic [TAD_SPM_BEAT_AW-1:0] tad_spm_dma_beat_s1;
  logic tad_spm_wb_wr_s1;
  logic [TAD_SPM_ROW_AW-1:0] tad_spm_wb_row_s1;
  logic [LINE_WORDS-1:0] tad_spm_wb_mask_s1;
  logic tad_spm_inj_hit;
  logic [TAD_SPM_WORD_AW-1:0] tad_spm_inj_word;
  logic [CWB_ENTRIES*LINE_WORDS-1:0] tad_spm_cwb_held;
  logic [CWB_ENTRIES*PAIR_AW-1:0] tad_spm_cwb_held_pair;
  logic [CWB_ENTRIES*LINE_AW-1:0] tad_spm_cwb_held_line;
  logic [REQ_CWB:0] port_req;
  logic [PAIR_AW-1:0] port_pair[0:REQ_CWB];
  logic [REQ_NUM-1:0] tad_spm_aged;

  // outputs
  logic tad_spm_scrub_req;
  logic [PAIR_AW-1:0] tad_spm_scrub_pair;
  logic [LINE_AW-1:0] tad_spm_scrub_line;
  logic [LINE_WORDS-1:0] tad_spm_scrub_we;
  logic [LINE_CODE-1:0] tad_spm_scrub_code;
  logic [TAD_SPM_ROW_AW-1:0] tad_spm_scrub_row;
  logic tad_spm_scrub_read;
  logic tad_spm_scrub_sweep;
  logic [2:0] tad_spm_scrub_ce_count;
  logic [2:0] tad_spm_scrub_ue_count;
  logic [TAD_SPM_WORD_AW-1:0] tad_spm_scrub_ue_addr;
  logic tad_spm_scrub_full;
  logic [TAD_SPM_PAIRS*REQ_NUM-1:0] tad_spm_arb_gnt;
  logic [TAD_SPM_PAIRS-1:0] scrub_gnt_pair;
  logic [TAD_SPM_PAIRS-1:0] other_asks;

  logic past_valid = 1'b0;

  tad_spm_scrub #(
      .CWB_ENTRIES(CWB_ENTRIES)
  ) u_scrub (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tad_csr_scrub_en      (tad_csr_scrub_en),
      .tad_csr_scrub_interval(tad_csr_scrub_interval),
      .tad_res_st_busy       (tad_res_st_busy),
      .tad_spm_filled        (tad_spm_filled),
      .tad_spm_scrub_gnt     (|scrub_gnt_pair),
      .tad_spm_pair_rdata    (tad_spm_pair_rdata),
      .tad_spm_pair_we_s1    (tad_spm_pair_we_s1),
      .tad_spm_pair_line_s1  (tad_spm_pair_line_s1),
      .tad_spm_a_rd_s1       (tad_spm_a_rd_s1),
      .tad_spm_a_row_s1      (tad_spm_a_row_s1),
      .tad_spm_b_rd_s1       (tad_spm_b_rd_s1),
      .tad_spm_b_row_s1      (tad_spm_b_row_s1),
      .tad_spm_dma_rd_s1     (tad_spm_dma_rd_s1),
      .tad_spm_dma_wr_s1     (tad_spm_dma_wr_s1),
      .tad_spm_dma_beat_s1   (tad_spm_dma_beat_s1),
      .tad_spm_wb_wr_s1      (tad_spm_wb_wr_s1),
      .tad_spm_wb_row_s1     (tad_spm_wb_row_s1),
      .tad_spm_wb_mask_s1    (tad_spm_wb_mask_s1),
      .tad_spm_inj_hit       (tad_spm_inj_hit),
      .tad_spm_inj_word      (tad_spm_inj_word),
      .tad_spm_cwb_held      (tad_spm_cwb_held),
      .tad_spm_cwb_held_pair (tad_spm_cwb_held_pair),
      .tad_spm_cwb_held_line (tad_spm_cwb_held_line),
      .tad_spm_scrub_req     (tad_spm_scrub_req),
      .tad_spm_scrub_pair    (tad_spm_scrub_pair),
      .tad_spm_scrub_line    (tad_spm_scrub_line),
      .tad_spm_scrub_we      (tad_spm_scrub_we),
      .tad_spm_scrub_code    (tad_spm_scrub_code),
      .tad_spm_scrub_row     (tad_spm_scrub_row),
      .tad_spm_scrub_read    (tad_spm_scrub_read),
      .tad_spm_scrub_sweep   (tad_spm_scrub_sweep),
      .tad_spm_scrub_ce_count(tad_spm_scrub_ce_count),
      .tad_spm_scrub_ue_count(tad_spm_scrub_ue_count),
      .tad_spm_scrub_ue_addr (tad_spm_scrub_ue_addr),
      .tad_spm_scrub_full    (tad_spm_scrub_full)
  );

  // Pair requests as tad_spm builds them, from each requester's pair
  genvar pair;
  generate
    for (pair = 0; pair < TAD_SPM_PAIRS; pair = pair + 1) begin : g_pair
      logic [REQ_NUM-1:0] pair_req;

      for (genvar source = 0; source <= REQ_CWB; source = source + 1) begin : g_source
        assign pair_req[source] = port_req[source] && port_pair[source] == pair;
      end
      assign pair_req[REQ_SCRUB] = tad_spm_scrub_req && tad_spm_scrub_pair == pair;
      assign other_asks[pair] = |pair_req[REQ_CWB:0];

      tad_spm_arb u_arb (
          .tad_spm_arb_en  (tad_spm_filled),
          .tad_spm_arb_req (pair_req),
          .tad_spm_arb_aged(tad_spm_aged),
          .tad_spm_arb_gnt (tad_spm_arb_gnt[pair*REQ_NUM+:REQ_NUM])
      );

      assign scrub_gnt_pair[pair] = tad_spm_arb_gnt[pair*REQ_NUM+REQ_SCRUB];
    end
  endgenerate

  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  // Environment
  // One reset in the first cycle. The ages, like every request, are left free.
  always @(*) begin
    assume (rst_n == past_valid);
  end

  // Property: the scrub is granted a pair only in a cycle in which no other requester asks for it
  always @(*) begin
    if (rst_n) begin
      for (int index = 0; index < TAD_SPM_PAIRS; index++) begin
        if (scrub_gnt_pair[index]) begin
          assert (!other_asks[index] && tad_spm_scrub_req && tad_spm_scrub_pair == index);
        end
      end
    end
  end

endmodule
