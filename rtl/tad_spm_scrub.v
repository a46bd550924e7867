// Background scrub. It reads the rows in order on the lowest-priority slot of
// each pair, decodes the four words on its own return path and writes the
// corrected ones back through the same slot. Uncorrectable words are reported
// once and kept in a small table, and any word written after the scrub read it
// is left to the newer data.
module tad_spm_scrub #(
    parameter CWB_ENTRIES = 4
) (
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
    tad_spm_scrub_ue_addr,
    tad_spm_scrub_full
);

  `include "tad_defs.vh"

  localparam LINE_AW = $clog2(TAD_SPM_DEPTH);
  localparam PAIR_AW = $clog2(TAD_SPM_PAIRS);
  localparam LINE_WORDS = 4;
  localparam LINE_CODE = LINE_WORDS * TAD_SPM_CODE;
  localparam HASH_BITS = 12;
  localparam ENTRIES = TAD_SCRUB_UE_ENTRIES;
  localparam GAP_W = TAD_SCRUB_INTERVAL_BITS;
  localparam [GAP_W-1:0] GAP_MAX = {GAP_W{1'b1}};
  localparam [GAP_W-1:0] GAP_START = 2;
  localparam [TAD_SPM_ROW_AW-1:0] LAST_ROW = {TAD_SPM_ROW_AW{1'b1}};

  input wire clk;
  input wire rst_n;
  // control
  input wire tad_csr_scrub_en;
  input wire [GAP_W-1:0] tad_csr_scrub_interval;
  input wire tad_res_st_busy;
  input wire tad_spm_filled;
  // pairs
  input wire tad_spm_scrub_gnt;
  input wire [TAD_SPM_PAIRS*LINE_CODE-1:0] tad_spm_pair_rdata;
  input wire [TAD_SPM_PAIRS*LINE_WORDS-1:0] tad_spm_pair_we_s1;
  input wire [TAD_SPM_PAIRS*LINE_AW-1:0] tad_spm_pair_line_s1;
  // port accesses granted in the previous cycle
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
  // injection taken, and the corrected write-backs queued
  input wire tad_spm_inj_hit;
  input wire [TAD_SPM_WORD_AW-1:0] tad_spm_inj_word;
  input wire [CWB_ENTRIES*LINE_WORDS-1:0] tad_spm_cwb_held;
  input wire [CWB_ENTRIES*PAIR_AW-1:0] tad_spm_cwb_held_pair;
  input wire [CWB_ENTRIES*LINE_AW-1:0] tad_spm_cwb_held_line;
  // request of the scrub slot
  output wire tad_spm_scrub_req;
  output wire [PAIR_AW-1:0] tad_spm_scrub_pair;
  output wire [LINE_AW-1:0] tad_spm_scrub_line;
  output wire [LINE_WORDS-1:0] tad_spm_scrub_we;
  output wire [LINE_CODE-1:0] tad_spm_scrub_code;
  // status and events
  output reg [TAD_SPM_ROW_AW-1:0] tad_spm_scrub_row;
  output reg tad_spm_scrub_read;
  output reg tad_spm_scrub_sweep;
  output reg [2:0] tad_spm_scrub_ce_count;
  output reg [2:0] tad_spm_scrub_ue_count;
  output reg [TAD_SPM_WORD_AW-1:0] tad_spm_scrub_ue_addr;
  output reg tad_spm_scrub_full;

  // Pair of a row address
  function [PAIR_AW-1:0] tad_spm_hash;
    input [TAD_SPM_ROW_AW-1:0] row;
    integer bit_index;
    begin
      tad_spm_hash = {PAIR_AW{1'b0}};
      for (
          bit_index = 0;
          bit_index < HASH_BITS && bit_index < TAD_SPM_ROW_AW;
          bit_index = bit_index + 1
      ) begin
        tad_spm_hash[bit_index%PAIR_AW] = tad_spm_hash[bit_index%PAIR_AW] ^ row[bit_index];
      end
    end
  endfunction

  function [2:0] tad_spm_scrub_ones;
    input [LINE_WORDS-1:0] words;
    begin
      tad_spm_scrub_ones = {2'b00, words[0]} + {2'b00, words[1]}
                         + {2'b00, words[2]} + {2'b00, words[3]};
    end
  endfunction

  // Read spacing
  reg [GAP_W-1:0] tad_spm_scrub_gap;
  reg tad_spm_scrub_due;
  wire tad_spm_scrub_rd_gnt;
  wire tad_spm_scrub_wb_gnt;

  // The gap restarts at 2 rather than 1 because the due flag is registered,
  // so a read becomes due exactly max(INTERVAL, TAD_SCRUB_TURN) cycles after
  // the previous grant. An INTERVAL of 0 then acts as 1.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_scrub_row <= {TAD_SPM_ROW_AW{1'b0}};
      tad_spm_scrub_gap <= GAP_MAX;
      tad_spm_scrub_due <= 1'b0;
    end else begin
      if (tad_spm_scrub_rd_gnt) begin
        tad_spm_scrub_row <= tad_spm_scrub_row + 1'b1;
      end
      tad_spm_scrub_gap <= tad_spm_scrub_rd_gnt ? GAP_START
                         : tad_spm_scrub_gap + {{(GAP_W - 1) {1'b0}}, tad_spm_scrub_gap != GAP_MAX};
      tad_spm_scrub_due <= ~tad_spm_scrub_rd_gnt
                         & (tad_spm_scrub_gap >= tad_csr_scrub_interval)
                         & (tad_spm_scrub_gap >= TAD_SCRUB_TURN);
    end
  end

  // Read in flight
  reg tad_spm_scrub_rd_s1;
  reg tad_spm_scrub_rd_s2;
  reg tad_spm_scrub_rd_s3;
  reg [TAD_SPM_ROW_AW-1:0] tad_spm_scrub_rd_row;
  wire [PAIR_AW-1:0] tad_spm_scrub_rd_pair;
  wire [LINE_AW-1:0] tad_spm_scrub_rd_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_scrub_rd_s1 <= 1'b0;
      tad_spm_scrub_rd_s2 <= 1'b0;
      tad_spm_scrub_rd_s3 <= 1'b0;
    end else begin
      tad_spm_scrub_rd_s1 <= tad_spm_scrub_rd_gnt;
      tad_spm_scrub_rd_s2 <= tad_spm_scrub_rd_s1;
      tad_spm_scrub_rd_s3 <= tad_spm_scrub_rd_s2;
    end
  end

  always @(posedge clk) begin
    if (tad_spm_scrub_rd_gnt) begin
      tad_spm_scrub_rd_row <= tad_spm_scrub_row;
    end
  end

  assign tad_spm_scrub_rd_pair = tad_spm_hash(tad_spm_scrub_rd_row);
  assign tad_spm_scrub_rd_line = tad_spm_scrub_rd_row[TAD_SPM_ROW_AW-1:3];

  // Writes to the row since the read
  wire [LINE_WORDS-1:0] tad_spm_scrub_hit;
  reg  [LINE_WORDS-1:0] tad_spm_scrub_written;

  assign tad_spm_scrub_hit =
      tad_spm_pair_we_s1[tad_spm_scrub_rd_pair*LINE_WORDS+:LINE_WORDS]
    & {LINE_WORDS{tad_spm_pair_line_s1[tad_spm_scrub_rd_pair*LINE_AW+:LINE_AW]
                  == tad_spm_scrub_rd_line}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_scrub_written <= {LINE_WORDS{1'b0}};
    end else if (tad_spm_scrub_rd_gnt) begin
      tad_spm_scrub_written <= {LINE_WORDS{1'b0}};
    end else begin
      tad_spm_scrub_written <= tad_spm_scrub_written | tad_spm_scrub_hit;
    end
  end

  // RAM data register
  reg [LINE_CODE-1:0] tad_spm_scrub_code_s3;

  always @(posedge clk) begin
    if (tad_spm_scrub_rd_s2) begin
      tad_spm_scrub_code_s3 <= tad_spm_pair_rdata[tad_spm_scrub_rd_pair*LINE_CODE+:LINE_CODE];
    end
  end

  // Decode
  wire [LINE_WORDS-1:0] tad_spm_scrub_single;
  wire [LINE_WORDS-1:0] tad_spm_scrub_double;
  wire [LINE_CODE-1:0] tad_spm_scrub_fixed;
  wire [LINE_WORDS*64-1:0] tad_spm_scrub_data_unused;
  wire [LINE_WORDS*8-1:0] tad_spm_scrub_syn_unused;

  genvar word;
  generate
    for (word = 0; word < LINE_WORDS; word = word + 1) begin : g_dec
      tad_secded72_dec #(
          .ADDR_BITS(TAD_SPM_WORD_AW)
      ) u_dec (
          .tad_secded_code      (tad_spm_scrub_code_s3[word*TAD_SPM_CODE+:TAD_SPM_CODE]),
          .tad_secded_addr      ({tad_spm_scrub_rd_row, word[1:0]}),
          .tad_secded_dec_data  (tad_spm_scrub_data_unused[word*64+:64]),
          .tad_secded_dec_code  (tad_spm_scrub_fixed[word*TAD_SPM_CODE+:TAD_SPM_CODE]),
          .tad_secded_dec_syn   (tad_spm_scrub_syn_unused[word*8+:8]),
          .tad_secded_dec_single(tad_spm_scrub_single[word]),
          .tad_secded_dec_double(tad_spm_scrub_double[word])
      );
    end
  endgenerate

  // Words to leave alone
  reg tad_spm_scrub_inj_valid;
  reg [TAD_SPM_WORD_AW-1:0] tad_spm_scrub_inj_word;
  reg [LINE_WORDS-1:0] tad_spm_scrub_injected;
  reg [LINE_WORDS-1:0] tad_spm_scrub_queued;
  reg [LINE_WORDS-1:0] tad_spm_scrub_listed;
  reg [TAD_SPM_WORD_AW-1:0] tad_spm_scrub_entry_word[0:ENTRIES-1];
  reg [ENTRIES-1:0] tad_spm_scrub_entry_valid;
  integer entry;
  integer index;

  always @(*) begin
    for (index = 0; index < LINE_WORDS; index = index + 1) begin
      tad_spm_scrub_injected[index] = tad_spm_scrub_inj_valid
                                    & (tad_spm_scrub_inj_word == {tad_spm_scrub_rd_row, index[1:0]});
      tad_spm_scrub_queued[index] = 1'b0;
      for (entry = 0; entry < CWB_ENTRIES; entry = entry + 1) begin
        tad_spm_scrub_queued[index] = tad_spm_scrub_queued[index]
            | (tad_spm_cwb_held[entry*LINE_WORDS+index]
               & (tad_spm_cwb_held_pair[entry*PAIR_AW+:PAIR_AW] == tad_spm_scrub_rd_pair)
               & (tad_spm_cwb_held_line[entry*LINE_AW+:LINE_AW] == tad_spm_scrub_rd_line));
      end
      tad_spm_scrub_listed[index] = 1'b0;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        tad_spm_scrub_listed[index] = tad_spm_scrub_listed[index]
            | (tad_spm_scrub_entry_valid[entry]
               & (tad_spm_scrub_entry_word[entry] == {tad_spm_scrub_rd_row, index[1:0]}));
      end
    end
  end

  // Outcome of the decode
  wire [LINE_WORDS-1:0] tad_spm_scrub_kept_s3;
  wire [LINE_WORDS-1:0] tad_spm_scrub_fix_s3;
  wire [LINE_WORDS-1:0] tad_spm_scrub_bad_s3;
  wire [LINE_WORDS-1:0] tad_spm_scrub_found_s3;

  assign tad_spm_scrub_kept_s3 = {LINE_WORDS{tad_spm_scrub_rd_s3}} & ~tad_spm_scrub_injected;
  assign tad_spm_scrub_found_s3 = tad_spm_scrub_kept_s3 & tad_spm_scrub_single;
  assign tad_spm_scrub_fix_s3 = tad_spm_scrub_found_s3
                              & ~(tad_spm_scrub_written | tad_spm_scrub_hit);
  assign tad_spm_scrub_bad_s3 = tad_spm_scrub_kept_s3 & tad_spm_scrub_double
                              & ~(tad_spm_scrub_written | tad_spm_scrub_hit)
                              & ~tad_spm_scrub_queued & ~tad_spm_scrub_listed;

  // Write-back registers
  reg [LINE_WORDS-1:0] tad_spm_scrub_wb_mask;
  reg [LINE_AW-1:0] tad_spm_scrub_wb_line;
  reg [LINE_CODE-1:0] tad_spm_scrub_wb_code;
  reg [LINE_WORDS-1:0] tad_spm_scrub_wb_held;
  wire [LINE_WORDS-1:0] tad_spm_scrub_wb_live;
  wire tad_spm_scrub_wb_owed;

  // The held bits repeat the mask, and a word is written only with both set.
  // The code registers have no reset and keep old words, so one upset of the
  // mask must not be able to write a stale or power-up code word.
  assign tad_spm_scrub_wb_live = tad_spm_scrub_wb_mask & tad_spm_scrub_wb_held & ~tad_spm_scrub_hit;
  assign tad_spm_scrub_wb_owed = |tad_spm_scrub_wb_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_scrub_wb_mask <= {LINE_WORDS{1'b0}};
      tad_spm_scrub_wb_held <= {LINE_WORDS{1'b0}};
    end else begin
      tad_spm_scrub_wb_mask <= tad_spm_scrub_fix_s3
                             | (tad_spm_scrub_wb_live & ~{LINE_WORDS{tad_spm_scrub_wb_gnt}});
      tad_spm_scrub_wb_held <= tad_spm_scrub_fix_s3
                             | (tad_spm_scrub_wb_held & ~tad_spm_scrub_hit
                                & ~{LINE_WORDS{tad_spm_scrub_wb_gnt}});
    end
  end

  always @(posedge clk) begin
    if (tad_spm_scrub_rd_s3) begin
      tad_spm_scrub_wb_line <= tad_spm_scrub_rd_line;
    end
    for (index = 0; index < LINE_WORDS; index = index + 1) begin
      if (tad_spm_scrub_fix_s3[index]) begin
        tad_spm_scrub_wb_code[index*TAD_SPM_CODE+:TAD_SPM_CODE] <=
            tad_spm_scrub_fixed[index*TAD_SPM_CODE+:TAD_SPM_CODE];
      end
    end
  end

  // Scrub slot request
  wire tad_spm_scrub_rd_req;

  assign tad_spm_scrub_rd_req = tad_csr_scrub_en & tad_spm_filled & ~tad_res_st_busy
                              & tad_spm_scrub_due & ~tad_spm_scrub_rd_s1 & ~tad_spm_scrub_rd_s2
                              & ~tad_spm_scrub_rd_s3 & ~tad_spm_scrub_wb_owed;

  assign tad_spm_scrub_req = tad_spm_scrub_wb_owed ? (|tad_spm_scrub_wb_live) : tad_spm_scrub_rd_req;
  assign tad_spm_scrub_pair = tad_spm_scrub_wb_owed ? tad_spm_scrub_rd_pair : tad_spm_hash(
      tad_spm_scrub_row
  );
  assign tad_spm_scrub_line = tad_spm_scrub_wb_owed ? tad_spm_scrub_wb_line
                            : tad_spm_scrub_row[TAD_SPM_ROW_AW-1:3];
  assign tad_spm_scrub_we = tad_spm_scrub_wb_owed ? tad_spm_scrub_wb_live : {LINE_WORDS{1'b0}};
  assign tad_spm_scrub_code = tad_spm_scrub_wb_code;
  assign tad_spm_scrub_rd_gnt = tad_spm_scrub_gnt & ~tad_spm_scrub_wb_owed;
  assign tad_spm_scrub_wb_gnt = tad_spm_scrub_gnt & tad_spm_scrub_wb_owed;

  // Injected word
  reg  tad_spm_scrub_inj_taken_s1;
  wire tad_spm_scrub_inj_touch;

  assign tad_spm_scrub_inj_touch =
      (tad_spm_a_rd_s1 & (tad_spm_a_row_s1 == tad_spm_scrub_inj_word[TAD_SPM_WORD_AW-1:2]))
    | (tad_spm_b_rd_s1 & (tad_spm_b_row_s1 == tad_spm_scrub_inj_word[TAD_SPM_WORD_AW-1:2]))
    | ((tad_spm_dma_rd_s1 | tad_spm_dma_wr_s1)
       & (tad_spm_dma_beat_s1 == tad_spm_scrub_inj_word[TAD_SPM_WORD_AW-1:1]))
    | (tad_spm_wb_wr_s1 & (tad_spm_wb_row_s1 == tad_spm_scrub_inj_word[TAD_SPM_WORD_AW-1:2])
       & tad_spm_wb_mask_s1[tad_spm_scrub_inj_word[1:0]]);

  // The write that took the injection is itself in the s1 registers one
  // cycle later, so it must not clear the word it has just set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_scrub_inj_valid <= 1'b0;
      tad_spm_scrub_inj_taken_s1 <= 1'b0;
    end else begin
      tad_spm_scrub_inj_taken_s1 <= tad_spm_inj_hit;
      if (tad_spm_inj_hit) begin
        tad_spm_scrub_inj_valid <= 1'b1;
      end else if (tad_spm_scrub_inj_touch & ~tad_spm_scrub_inj_taken_s1) begin
        tad_spm_scrub_inj_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tad_spm_inj_hit) begin
      tad_spm_scrub_inj_word <= tad_spm_inj_word;
    end
  end

  // Report after the last cancel window
  reg [LINE_WORDS-1:0] tad_spm_scrub_bad_s4;
  wire [LINE_WORDS-1:0] tad_spm_scrub_report;
  reg [1:0] tad_spm_scrub_report_first;

  assign tad_spm_scrub_report = tad_spm_scrub_bad_s4 & ~tad_spm_scrub_hit;

  always @(*) begin
    tad_spm_scrub_report_first = 2'd0;
    for (index = LINE_WORDS - 1; index >= 0; index = index - 1) begin
      if (tad_spm_scrub_report[index]) begin
        tad_spm_scrub_report_first = index[1:0];
      end
    end
  end

  // Table insert a cycle after the report, so the write check of the report
  // cycle does not reach the table. A write granted in the report cycle shows
  // in the s1 registers now and keeps its word out, as the entry clear would.
  reg [LINE_WORDS-1:0] tad_spm_scrub_report_s5;
  reg [TAD_SPM_ROW_AW-1:0] tad_spm_scrub_report_row_s5;
  reg [LINE_WORDS-1:0] tad_spm_scrub_insert;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_scrub_report_s5 <= {LINE_WORDS{1'b0}};
    end else begin
      tad_spm_scrub_report_s5 <= tad_spm_scrub_report;
    end
  end

  // The next read can be granted in the report cycle, so the row is kept
  always @(posedge clk) begin
    tad_spm_scrub_report_row_s5 <= tad_spm_scrub_rd_row;
  end

  always @(*) begin
    for (index = 0; index < LINE_WORDS; index = index + 1) begin
      tad_spm_scrub_insert[index] = tad_spm_scrub_report_s5[index]
          & ~(tad_spm_dma_wr_s1
              & (tad_spm_dma_beat_s1 == {tad_spm_scrub_report_row_s5, index[1]}))
          & ~(tad_spm_wb_wr_s1 & (tad_spm_wb_row_s1 == tad_spm_scrub_report_row_s5)
              & tad_spm_wb_mask_s1[index]);
    end
  end

  // Free entries in order, from the registered valid bits alone
  reg [ENTRIES-1:0] tad_spm_scrub_free_rank[0:LINE_WORDS-1];
  reg [ENTRIES-1:0] tad_spm_scrub_free_left;
  reg [ENTRIES-1:0] tad_spm_scrub_take[0:LINE_WORDS-1];
  reg [ENTRIES-1:0] tad_spm_scrub_entry_set;
  reg [ENTRIES-1:0] tad_spm_scrub_entry_clear;
  reg [1:0] tad_spm_scrub_before;
  integer rank;

  always @(*) begin
    tad_spm_scrub_free_left = ~tad_spm_scrub_entry_valid;
    for (rank = 0; rank < LINE_WORDS; rank = rank + 1) begin
      tad_spm_scrub_free_rank[rank] = tad_spm_scrub_free_left & (~tad_spm_scrub_free_left + 1'b1);
      tad_spm_scrub_free_left = tad_spm_scrub_free_left & ~tad_spm_scrub_free_rank[rank];
    end
  end

  // Each inserted word takes the free entry of its rank among the inserted words
  always @(*) begin
    tad_spm_scrub_entry_set = {ENTRIES{1'b0}};
    tad_spm_scrub_before = 2'd0;
    for (index = 0; index < LINE_WORDS; index = index + 1) begin
      tad_spm_scrub_take[index] = tad_spm_scrub_free_rank[tad_spm_scrub_before]
                                & {ENTRIES{tad_spm_scrub_insert[index]}};
      tad_spm_scrub_entry_set = tad_spm_scrub_entry_set | tad_spm_scrub_take[index];
      tad_spm_scrub_before = tad_spm_scrub_before + {1'b0, tad_spm_scrub_insert[index]};
    end
  end

  // A port write removes its word from the table
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      tad_spm_scrub_entry_clear[entry] =
          (tad_spm_dma_wr_s1
           & (tad_spm_dma_beat_s1 == tad_spm_scrub_entry_word[entry][TAD_SPM_WORD_AW-1:1]))
        | (tad_spm_wb_wr_s1
           & (tad_spm_wb_row_s1 == tad_spm_scrub_entry_word[entry][TAD_SPM_WORD_AW-1:2])
           & tad_spm_wb_mask_s1[tad_spm_scrub_entry_word[entry][1:0]]);
    end
  end

  // Reported-word table
  wire [ENTRIES-1:0] tad_spm_scrub_entry_next;

  assign tad_spm_scrub_entry_next = (tad_spm_scrub_entry_valid & ~tad_spm_scrub_entry_clear)
                                  | tad_spm_scrub_entry_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_scrub_entry_valid <= {ENTRIES{1'b0}};
      tad_spm_scrub_full <= 1'b0;
    end else begin
      tad_spm_scrub_entry_valid <= tad_spm_scrub_entry_next;
      tad_spm_scrub_full <= &tad_spm_scrub_entry_next;
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      for (index = 0; index < LINE_WORDS; index = index + 1) begin
        if (tad_spm_scrub_take[index][entry]) begin
          tad_spm_scrub_entry_word[entry] <= {tad_spm_scrub_report_row_s5, index[1:0]};
        end
      end
    end
  end

  // Decode outcome, events and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_scrub_bad_s4 <= {LINE_WORDS{1'b0}};
      tad_spm_scrub_read <= 1'b0;
      tad_spm_scrub_sweep <= 1'b0;
      tad_spm_scrub_ce_count <= 3'd0;
      tad_spm_scrub_ue_count <= 3'd0;
      tad_spm_scrub_ue_addr <= {TAD_SPM_WORD_AW{1'b0}};
    end else begin
      tad_spm_scrub_bad_s4 <= tad_spm_scrub_bad_s3;
      tad_spm_scrub_read <= tad_spm_scrub_rd_gnt;
      tad_spm_scrub_sweep <= tad_spm_scrub_rd_gnt & (tad_spm_scrub_row == LAST_ROW);
      tad_spm_scrub_ce_count <= tad_spm_scrub_ones(tad_spm_scrub_found_s3);
      tad_spm_scrub_ue_count <= tad_spm_scrub_ones(tad_spm_scrub_report);
      if (|tad_spm_scrub_report) begin
        tad_spm_scrub_ue_addr <= {tad_spm_scrub_rd_row, tad_spm_scrub_report_first};
      end
    end
  end

endmodule
