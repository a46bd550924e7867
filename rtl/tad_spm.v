// Scratchpad of eight 256-bit bank pairs with SECDED per 64-bit word. Each
// pair grants one requester per cycle and registers it into its word RAMs, and
// the reading port registers the RAM data, corrects it and returns it
// TAD_SPM_RD_LAT cycles after the grant. Every corrected word of a read goes
// back through a queue of rows that competes as a fifth requester and holds
// off port reads while it could overflow, and the background scrub takes a
// pair only when nothing else asks for it. After reset a zero-fill writes
// every line of all pairs in parallel.
module tad_spm (
    clk,
    rst_n,
    tad_dma_spm_req,
    tad_dma_spm_we,
    tad_dma_spm_addr,
    tad_dma_spm_wdata,
    tad_dma_spm_wres,
    tad_spm_dma_gnt,
    tad_spm_dma_rvalid,
    tad_spm_dma_rdata,
    tad_spm_dma_rres,
    tad_spm_dma_rerr,
    tad_opf_spma_req,
    tad_opf_spma_addr,
    tad_spm_a_gnt,
    tad_spm_a_rvalid,
    tad_spm_a_rdata,
    tad_spm_a_rres,
    tad_spm_a_rerr,
    tad_opf_spmb_req,
    tad_opf_spmb_addr,
    tad_spm_b_gnt,
    tad_spm_b_rvalid,
    tad_spm_b_rdata,
    tad_spm_b_rres,
    tad_spm_b_rerr,
    tad_ppu_wb_req,
    tad_ppu_wb_addr,
    tad_ppu_wb_data,
    tad_ppu_wb_res,
    tad_ppu_wb_mask,
    tad_spm_wb_gnt,
    tad_csr_inj_arm,
    tad_csr_inj_target,
    tad_csr_inj_double,
    tad_csr_inj_bit0,
    tad_csr_inj_bit1,
    tad_csr_inj_addr,
    tad_csr_inj_new,
    tad_spm_inj_done,
    tad_spm_ce,
    tad_spm_ue,
    tad_spm_err_addr,
    tad_spm_err_syn,
    tad_spm_alm_transport,
    tad_spm_filled,
    tad_res_st_dma_step,
    tad_spm_st_dma_all,
    tad_csr_scrub_en,
    tad_csr_scrub_interval,
    tad_res_st_busy,
    tad_spm_scrub_row,
    tad_spm_scrub_read,
    tad_spm_scrub_sweep,
    tad_spm_scrub_ce_count,
    tad_spm_scrub_ue_count,
    tad_spm_scrub_ue_addr,
    tad_spm_scrub_full
);

  `include "tad_defs.vh"

  input wire clk;
  input wire rst_n;
  // DMA port, one 16-byte beat
  input wire tad_dma_spm_req;
  input wire tad_dma_spm_we;
  input wire [TAD_SPM_BEAT_AW-1:0] tad_dma_spm_addr;
  input wire [127:0] tad_dma_spm_wdata;
  input wire [7:0] tad_dma_spm_wres;
  output wire tad_spm_dma_gnt;
  output wire tad_spm_dma_rvalid;
  output wire [127:0] tad_spm_dma_rdata;
  output wire [7:0] tad_spm_dma_rres;
  output wire tad_spm_dma_rerr;
  // A read port, one 32-byte row
  input wire tad_opf_spma_req;
  input wire [TAD_SPM_ROW_AW-1:0] tad_opf_spma_addr;
  output wire tad_spm_a_gnt;
  output wire tad_spm_a_rvalid;
  output wire [255:0] tad_spm_a_rdata;
  output wire [15:0] tad_spm_a_rres;
  output wire tad_spm_a_rerr;
  // B read port
  input wire tad_opf_spmb_req;
  input wire [TAD_SPM_ROW_AW-1:0] tad_opf_spmb_addr;
  output wire tad_spm_b_gnt;
  output wire tad_spm_b_rvalid;
  output wire [255:0] tad_spm_b_rdata;
  output wire [15:0] tad_spm_b_rres;
  output wire tad_spm_b_rerr;
  // write-back port, enable per 64-bit word
  input wire tad_ppu_wb_req;
  input wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wb_addr;
  input wire [255:0] tad_ppu_wb_data;
  input wire [15:0] tad_ppu_wb_res;
  input wire [3:0] tad_ppu_wb_mask;
  output wire tad_spm_wb_gnt;
  // ECC error injection
  input wire tad_csr_inj_arm;
  input wire tad_csr_inj_target;
  input wire tad_csr_inj_double;
  input wire [6:0] tad_csr_inj_bit0;
  input wire [6:0] tad_csr_inj_bit1;
  input wire [31:0] tad_csr_inj_addr;
  input wire tad_csr_inj_new;
  output wire tad_spm_inj_done;
  // ECC events and zero-fill
  output wire tad_spm_ce;
  output wire tad_spm_ue;
  output wire [TAD_SPM_WORD_AW-1:0] tad_spm_err_addr;
  output wire [7:0] tad_spm_err_syn;
  output wire tad_spm_alm_transport;
  output wire tad_spm_filled;
  // self-test of the DMA write port check
  input wire tad_res_st_dma_step;
  output wire tad_spm_st_dma_all;
  // background scrub
  input wire tad_csr_scrub_en;
  input wire [TAD_SCRUB_INTERVAL_BITS-1:0] tad_csr_scrub_interval;
  input wire tad_res_st_busy;
  output wire [TAD_SPM_ROW_AW-1:0] tad_spm_scrub_row;
  output wire tad_spm_scrub_read;
  output wire tad_spm_scrub_sweep;
  output wire [2:0] tad_spm_scrub_ce_count;
  output wire [2:0] tad_spm_scrub_ue_count;
  output wire [TAD_SPM_WORD_AW-1:0] tad_spm_scrub_ue_addr;
  output wire tad_spm_scrub_full;


  localparam LINE_AW = $clog2(TAD_SPM_DEPTH);
  localparam PAIR_AW = $clog2(TAD_SPM_PAIRS);
  localparam LINE_WORDS = 4;
  localparam LINE_CODE = LINE_WORDS * TAD_SPM_CODE;
  localparam HASH_BITS = 12;
  localparam AGE_W = $clog2(TAD_SPM_AGE_LIMIT + 1);
  localparam [AGE_W-1:0] AGE_LIMIT = TAD_SPM_AGE_LIMIT;
  localparam SYN_BITS = 8;
  localparam CWB_ENTRIES = TAD_SPM_CWB_ENTRIES;
  localparam CWB_PORTS = 3;
  localparam CWB_READS = 3 * CWB_PORTS;
  localparam [LINE_AW-1:0] LAST_LINE = {LINE_AW{1'b1}};

  // Requesters of a pair
  localparam REQ_A = 0;
  localparam REQ_WB = 1;
  localparam REQ_B = 2;
  localparam REQ_DMA = 3;
  localparam REQ_CWB = 4;
  localparam REQ_SCRUB = 5;
  localparam REQ_NUM = 6;

  // ECC event sources, lowest reported first
  localparam EVT_DMA = 0;
  localparam EVT_A = 2;
  localparam EVT_B = 6;
  localparam EVT_NUM = 10;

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

  // Port address decode
  wire [PAIR_AW-1:0] tad_spm_a_pair;
  wire [LINE_AW-1:0] tad_spm_a_line;
  wire [PAIR_AW-1:0] tad_spm_b_pair;
  wire [LINE_AW-1:0] tad_spm_b_line;
  wire [TAD_SPM_ROW_AW-1:0] tad_spm_dma_row;
  wire tad_spm_dma_bank;
  wire [PAIR_AW-1:0] tad_spm_dma_pair;
  wire [LINE_AW-1:0] tad_spm_dma_line;
  wire [PAIR_AW-1:0] tad_spm_wb_pair;
  wire [LINE_AW-1:0] tad_spm_wb_line;

  assign tad_spm_a_pair   = tad_spm_hash(tad_opf_spma_addr);
  assign tad_spm_a_line   = tad_opf_spma_addr[TAD_SPM_ROW_AW-1:3];
  assign tad_spm_b_pair   = tad_spm_hash(tad_opf_spmb_addr);
  assign tad_spm_b_line   = tad_opf_spmb_addr[TAD_SPM_ROW_AW-1:3];
  assign tad_spm_dma_row  = tad_dma_spm_addr[TAD_SPM_BEAT_AW-1:1];
  assign tad_spm_dma_bank = tad_dma_spm_addr[0];
  assign tad_spm_dma_pair = tad_spm_hash(tad_spm_dma_row);
  assign tad_spm_dma_line = tad_spm_dma_row[TAD_SPM_ROW_AW-1:3];
  assign tad_spm_wb_pair  = tad_spm_hash(tad_ppu_wb_addr);
  assign tad_spm_wb_line  = tad_ppu_wb_addr[TAD_SPM_ROW_AW-1:3];

  // Requests as the arbiters see them. Port reads wait while the corrected
  // write-back queue could not take the corrections of every read in flight.
  wire tad_spm_cwb_room;
  wire tad_spm_a_req;
  wire tad_spm_b_req;
  wire tad_spm_dma_req;

  assign tad_spm_a_req   = tad_opf_spma_req & tad_spm_cwb_room;
  assign tad_spm_b_req   = tad_opf_spmb_req & tad_spm_cwb_room;
  assign tad_spm_dma_req = tad_dma_spm_req & (tad_dma_spm_we | tad_spm_cwb_room);

  // Zero-fill
  reg [LINE_AW-1:0] tad_spm_fill_line;
  reg tad_spm_fill_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_fill_line <= {LINE_AW{1'b0}};
      tad_spm_fill_done <= 1'b0;
    end else if (!tad_spm_fill_done) begin
      tad_spm_fill_line <= tad_spm_fill_line + 1'b1;
      tad_spm_fill_done <= (tad_spm_fill_line == LAST_LINE);
    end
  end

  assign tad_spm_filled = tad_spm_fill_done;

  // Fill rows of the current line, one per pair
  wire [PAIR_AW-1:0] tad_spm_fill_hash;

  assign tad_spm_fill_hash = tad_spm_hash({tad_spm_fill_line, {PAIR_AW{1'b0}}});

  // Write encode and error injection
  wire [TAD_SPM_WORD_AW-1:0] tad_spm_inj_word;
  wire [TAD_SPM_CODE-1:0] tad_spm_inj_flip;
  wire tad_spm_inj_live;
  wire [1:0] tad_spm_dma_inj;
  wire [LINE_WORDS-1:0] tad_spm_wb_inj;
  wire [2*TAD_SPM_CODE-1:0] tad_spm_dma_enc;
  wire [2*TAD_SPM_CODE-1:0] tad_spm_dma_code;
  wire [LINE_CODE-1:0] tad_spm_wb_enc;
  wire [LINE_CODE-1:0] tad_spm_wb_code;
  wire tad_spm_inj_hit;
  reg tad_spm_inj_used;
  reg tad_spm_inj_done_s1;

  assign tad_spm_inj_word = tad_csr_inj_addr[TAD_SPM_BYTE_AW-1:3];
  assign tad_spm_inj_flip = ({{(TAD_SPM_CODE - 1) {1'b0}}, 1'b1} << tad_csr_inj_bit0)
                          ^ ({{(TAD_SPM_CODE - 1) {1'b0}}, tad_csr_inj_double} << tad_csr_inj_bit1);
  // A newly written INJ_CTRL arms a fresh injection even while the block of
  // the previous one, taken in the cycle of the write or the one before, is set
  assign tad_spm_inj_live = tad_csr_inj_arm & ~tad_csr_inj_target
                          & (~tad_spm_inj_used | tad_csr_inj_new);

  genvar word;
  generate
    for (word = 0; word < 2; word = word + 1) begin : g_dma_enc
      tad_secded72_enc #(
          .ADDR_BITS(TAD_SPM_WORD_AW)
      ) u_enc (
          .tad_secded_data    (tad_dma_spm_wdata[64*word+:64]),
          .tad_secded_addr    ({tad_dma_spm_addr, word[0]}),
          .tad_secded_enc_code(tad_spm_dma_enc[word*TAD_SPM_CODE+:TAD_SPM_CODE])
      );

      assign tad_spm_dma_inj[word] = tad_spm_inj_live & tad_dma_spm_we
                                   & ({tad_dma_spm_addr, word[0]} == tad_spm_inj_word);
      assign tad_spm_dma_code[word*TAD_SPM_CODE+:TAD_SPM_CODE] =
          tad_spm_dma_enc[word*TAD_SPM_CODE+:TAD_SPM_CODE]
        ^ (tad_spm_inj_flip & {TAD_SPM_CODE{tad_spm_dma_inj[word]}});
    end

    for (word = 0; word < LINE_WORDS; word = word + 1) begin : g_wb_enc
      tad_secded72_enc #(
          .ADDR_BITS(TAD_SPM_WORD_AW)
      ) u_enc (
          .tad_secded_data    (tad_ppu_wb_data[64*word+:64]),
          .tad_secded_addr    ({tad_ppu_wb_addr, word[1:0]}),
          .tad_secded_enc_code(tad_spm_wb_enc[word*TAD_SPM_CODE+:TAD_SPM_CODE])
      );

      assign tad_spm_wb_inj[word] = tad_spm_inj_live & tad_ppu_wb_mask[word]
                                  & ({tad_ppu_wb_addr, word[1:0]} == tad_spm_inj_word);
      assign tad_spm_wb_code[word*TAD_SPM_CODE+:TAD_SPM_CODE] =
          tad_spm_wb_enc[word*TAD_SPM_CODE+:TAD_SPM_CODE]
        ^ (tad_spm_inj_flip & {TAD_SPM_CODE{tad_spm_wb_inj[word]}});
    end
  endgenerate

  // Injection is used up by the granted write, so a write in the cycle
  // before the arm drops cannot take a second flip
  assign tad_spm_inj_hit = (tad_spm_dma_gnt & (|tad_spm_dma_inj))
                         | (tad_spm_wb_gnt & (|tad_spm_wb_inj));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_inj_used    <= 1'b0;
      tad_spm_inj_done_s1 <= 1'b0;
    end else begin
      tad_spm_inj_used    <= tad_csr_inj_arm
                           & ((tad_spm_inj_used & ~tad_csr_inj_new) | tad_spm_inj_hit);
      tad_spm_inj_done_s1 <= tad_spm_inj_hit;
    end
  end

  assign tad_spm_inj_done = tad_spm_inj_done_s1;

  // Transport residue check of write data
  wire tad_spm_dma_res_fail;
  wire tad_spm_dma_res_all;
  wire tad_spm_wb_res_fail;
  wire tad_spm_wb_res_all_unused;
  reg  tad_spm_alm_transport_s1;
  reg  tad_spm_st_dma_all_s1;

  tad_spm_res_chk #(
      .WORDS(4)
  ) u_dma_res_chk (
      .tad_spm_chk_data(tad_dma_spm_wdata),
      .tad_spm_chk_res(tad_dma_spm_wres),
      .tad_spm_chk_en({4{tad_dma_spm_we}}),
      .tad_res_st_invert(tad_res_st_dma_step),
      .tad_spm_chk_fail(tad_spm_dma_res_fail),
      .tad_spm_chk_all(tad_spm_dma_res_all)
  );

  tad_spm_res_chk #(
      .WORDS(8)
  ) u_wb_res_chk (
      .tad_spm_chk_data(tad_ppu_wb_data),
      .tad_spm_chk_res(tad_ppu_wb_res),
      .tad_spm_chk_en({
        {2{tad_ppu_wb_mask[3]}},
        {2{tad_ppu_wb_mask[2]}},
        {2{tad_ppu_wb_mask[1]}},
        {2{tad_ppu_wb_mask[0]}}
      }),
      .tad_res_st_invert(1'b0),
      .tad_spm_chk_fail(tad_spm_wb_res_fail),
      .tad_spm_chk_all(tad_spm_wb_res_all_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_alm_transport_s1 <= 1'b0;
      tad_spm_st_dma_all_s1 <= 1'b0;
    end else begin
      tad_spm_alm_transport_s1 <= (tad_spm_dma_gnt & tad_spm_dma_res_fail)
                                | (tad_spm_wb_gnt & tad_spm_wb_res_fail);
      tad_spm_st_dma_all_s1 <= tad_spm_dma_gnt & tad_spm_dma_res_all;
    end
  end

  assign tad_spm_alm_transport = tad_spm_alm_transport_s1;
  assign tad_spm_st_dma_all = tad_spm_st_dma_all_s1;

  // Request ages
  wire tad_spm_cwb_req;
  wire [PAIR_AW-1:0] tad_spm_cwb_pair;
  wire [LINE_AW-1:0] tad_spm_cwb_line;
  wire [LINE_WORDS-1:0] tad_spm_cwb_we;
  wire [LINE_CODE-1:0] tad_spm_cwb_code;
  wire tad_spm_cwb_gnt;
  reg [AGE_W-1:0] tad_spm_wb_age;
  reg [AGE_W-1:0] tad_spm_b_age;
  reg [AGE_W-1:0] tad_spm_dma_age;
  reg [AGE_W-1:0] tad_spm_cwb_age;
  wire [REQ_NUM-1:0] tad_spm_aged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_wb_age  <= {AGE_W{1'b0}};
      tad_spm_b_age   <= {AGE_W{1'b0}};
      tad_spm_dma_age <= {AGE_W{1'b0}};
      tad_spm_cwb_age <= {AGE_W{1'b0}};
    end else begin
      tad_spm_wb_age <= (tad_ppu_wb_req & ~tad_spm_wb_gnt & tad_spm_fill_done)
                      ? tad_spm_wb_age + (tad_spm_wb_age != AGE_LIMIT) : {AGE_W{1'b0}};
      // A read held for the queue keeps its age, so it neither gains on the
      // A port during the wait nor loses what it had
      tad_spm_b_age <= (tad_opf_spmb_req & ~tad_spm_b_gnt & tad_spm_fill_done)
                     ? tad_spm_b_age + (tad_spm_b_req && tad_spm_b_age != AGE_LIMIT)
                     : {AGE_W{1'b0}};
      tad_spm_dma_age <= (tad_dma_spm_req & ~tad_spm_dma_gnt & tad_spm_fill_done)
                       ? tad_spm_dma_age + (tad_spm_dma_req && tad_spm_dma_age != AGE_LIMIT)
                       : {AGE_W{1'b0}};
      tad_spm_cwb_age <= (tad_spm_cwb_req & ~tad_spm_cwb_gnt & tad_spm_fill_done)
                       ? tad_spm_cwb_age + (tad_spm_cwb_age != AGE_LIMIT) : {AGE_W{1'b0}};
    end
  end

  assign tad_spm_aged[REQ_A] = 1'b0;
  assign tad_spm_aged[REQ_WB] = (tad_spm_wb_age == AGE_LIMIT);
  assign tad_spm_aged[REQ_B] = (tad_spm_b_age == AGE_LIMIT);
  assign tad_spm_aged[REQ_DMA] = (tad_spm_dma_age == AGE_LIMIT);
  assign tad_spm_aged[REQ_CWB] = (tad_spm_cwb_age == AGE_LIMIT);
  assign tad_spm_aged[REQ_SCRUB] = 1'b0;

  // Pairs
  wire [TAD_SPM_PAIRS*REQ_NUM-1:0] tad_spm_arb_gnt;
  wire [TAD_SPM_PAIRS*LINE_CODE-1:0] tad_spm_pair_rdata;
  wire [TAD_SPM_PAIRS*LINE_WORDS-1:0] tad_spm_pair_we_s1;
  wire [TAD_SPM_PAIRS*LINE_AW-1:0] tad_spm_pair_line_s1;
  wire [TAD_SPM_PAIRS*LINE_WORDS-1:0] tad_spm_pair_we_s2;
  wire [TAD_SPM_PAIRS*LINE_AW-1:0] tad_spm_pair_line_s2;
  wire [TAD_SPM_PAIRS-1:0] tad_spm_cwb_gnt_pair;
  wire [TAD_SPM_PAIRS-1:0] tad_spm_scrub_gnt_pair;
  wire tad_spm_scrub_req;
  wire [PAIR_AW-1:0] tad_spm_scrub_pair;
  wire [LINE_AW-1:0] tad_spm_scrub_line;
  wire [LINE_WORDS-1:0] tad_spm_scrub_we;
  wire [LINE_CODE-1:0] tad_spm_scrub_code;
  wire tad_spm_scrub_gnt;

  genvar pair;
  generate
    for (pair = 0; pair < TAD_SPM_PAIRS; pair = pair + 1) begin : g_pair
      wire [REQ_NUM-1:0] tad_spm_pair_req;
      wire [TAD_SPM_ROW_AW-1:0] tad_spm_fill_row;
      wire [LINE_CODE-1:0] tad_spm_fill_code;

      // Zero data still needs the fold of its own address in the check bits
      assign tad_spm_fill_row = {tad_spm_fill_line, tad_spm_fill_hash ^ pair[PAIR_AW-1:0]};

      for (word = 0; word < LINE_WORDS; word = word + 1) begin : g_fill
        tad_secded72_enc #(
            .ADDR_BITS(TAD_SPM_WORD_AW)
        ) u_fill_enc (
            .tad_secded_data    (64'd0),
            .tad_secded_addr    ({tad_spm_fill_row, word[1:0]}),
            .tad_secded_enc_code(tad_spm_fill_code[word*TAD_SPM_CODE+:TAD_SPM_CODE])
        );
      end

      assign tad_spm_pair_req[REQ_A] = tad_spm_a_req & (tad_spm_a_pair == pair);
      assign tad_spm_pair_req[REQ_WB] = tad_ppu_wb_req & (tad_spm_wb_pair == pair);
      assign tad_spm_pair_req[REQ_B] = tad_spm_b_req & (tad_spm_b_pair == pair);
      assign tad_spm_pair_req[REQ_DMA] = tad_spm_dma_req & (tad_spm_dma_pair == pair);
      assign tad_spm_pair_req[REQ_CWB] = tad_spm_cwb_req & (tad_spm_cwb_pair == pair);
      assign tad_spm_pair_req[REQ_SCRUB] = tad_spm_scrub_req & (tad_spm_scrub_pair == pair);

      tad_spm_arb u_arb (
          .tad_spm_arb_en  (tad_spm_fill_done),
          .tad_spm_arb_req (tad_spm_pair_req),
          .tad_spm_arb_aged(tad_spm_aged),
          .tad_spm_arb_gnt (tad_spm_arb_gnt[pair*REQ_NUM+:REQ_NUM])
      );

      assign tad_spm_cwb_gnt_pair[pair] = tad_spm_arb_gnt[pair*REQ_NUM+REQ_CWB];
      assign tad_spm_scrub_gnt_pair[pair] = tad_spm_arb_gnt[pair*REQ_NUM+REQ_SCRUB];

      tad_spm_pair u_pair (
          .clk                 (clk),
          .rst_n               (rst_n),
          .tad_spm_fill_active (~tad_spm_fill_done),
          .tad_spm_fill_line   (tad_spm_fill_line),
          .tad_spm_fill_code   (tad_spm_fill_code),
          .tad_spm_arb_gnt     (tad_spm_arb_gnt[pair*REQ_NUM+:REQ_NUM]),
          .tad_spm_a_line      (tad_spm_a_line),
          .tad_spm_b_line      (tad_spm_b_line),
          .tad_spm_dma_line    (tad_spm_dma_line),
          .tad_spm_wb_line     (tad_spm_wb_line),
          .tad_spm_cwb_line    (tad_spm_cwb_line),
          .tad_spm_scrub_line  (tad_spm_scrub_line),
          .tad_spm_dma_we      (tad_dma_spm_we),
          .tad_spm_dma_bank    (tad_spm_dma_bank),
          .tad_spm_wb_mask     (tad_ppu_wb_mask),
          .tad_spm_cwb_we      (tad_spm_cwb_we),
          .tad_spm_scrub_we    (tad_spm_scrub_we),
          .tad_spm_dma_code    (tad_spm_dma_code),
          .tad_spm_wb_code     (tad_spm_wb_code),
          .tad_spm_cwb_code    (tad_spm_cwb_code),
          .tad_spm_scrub_code  (tad_spm_scrub_code),
          .tad_spm_pair_rdata  (tad_spm_pair_rdata[pair*LINE_CODE+:LINE_CODE]),
          .tad_spm_pair_we_s1  (tad_spm_pair_we_s1[pair*LINE_WORDS+:LINE_WORDS]),
          .tad_spm_pair_line_s1(tad_spm_pair_line_s1[pair*LINE_AW+:LINE_AW]),
          .tad_spm_pair_we_s2  (tad_spm_pair_we_s2[pair*LINE_WORDS+:LINE_WORDS]),
          .tad_spm_pair_line_s2(tad_spm_pair_line_s2[pair*LINE_AW+:LINE_AW])
      );
    end
  endgenerate

  assign tad_spm_cwb_gnt = |tad_spm_cwb_gnt_pair;
  assign tad_spm_scrub_gnt = |tad_spm_scrub_gnt_pair;

  // Port grants
  // Each port has its own copy of the pair arbiter, fed with the requests that
  // share the port's pair, so no pair decode or OR over the eight pairs lies
  // between an address input and a grant output. Two rows share a pair when
  // the hash of their XOR is zero. The pair arbiters give the same grants and
  // only steer the RAM inputs.
  localparam PORT_NUM = REQ_CWB;

  wire [PORT_NUM-1:0] tad_spm_port_req;
  wire [PORT_NUM*TAD_SPM_ROW_AW-1:0] tad_spm_port_row;
  wire [PORT_NUM-1:0] tad_spm_port_gnt;

  // In requester order
  assign tad_spm_port_req = {tad_spm_dma_req, tad_spm_b_req, tad_ppu_wb_req, tad_spm_a_req};
  assign tad_spm_port_row = {tad_spm_dma_row, tad_opf_spmb_addr, tad_ppu_wb_addr, tad_opf_spma_addr};

  genvar port;
  genvar peer;
  generate
    for (port = 0; port < PORT_NUM; port = port + 1) begin : g_port_gnt
      wire [TAD_SPM_ROW_AW-1:0] tad_spm_own_row;
      wire [REQ_NUM-1:0] tad_spm_peer_req;
      wire [REQ_NUM-1:0] tad_spm_peer_gnt;

      assign tad_spm_own_row = tad_spm_port_row[port*TAD_SPM_ROW_AW+:TAD_SPM_ROW_AW];

      for (peer = 0; peer < PORT_NUM; peer = peer + 1) begin : g_peer
        assign tad_spm_peer_req[peer] = tad_spm_port_req[peer] & ~(|tad_spm_hash(
            tad_spm_own_row ^ tad_spm_port_row[peer*TAD_SPM_ROW_AW+:TAD_SPM_ROW_AW]
        ));
      end

      assign tad_spm_peer_req[REQ_CWB] = tad_spm_cwb_req
                                       & (tad_spm_hash(tad_spm_own_row) == tad_spm_cwb_pair);
      // The scrub never takes a grant from a port
      assign tad_spm_peer_req[REQ_SCRUB] = 1'b0;

      tad_spm_arb u_arb (
          .tad_spm_arb_en  (tad_spm_fill_done),
          .tad_spm_arb_req (tad_spm_peer_req),
          .tad_spm_arb_aged(tad_spm_aged),
          .tad_spm_arb_gnt (tad_spm_peer_gnt)
      );

      assign tad_spm_port_gnt[port] = tad_spm_peer_gnt[port];
    end
  endgenerate

  assign tad_spm_a_gnt = tad_spm_port_gnt[REQ_A];
  assign tad_spm_b_gnt = tad_spm_port_gnt[REQ_B];
  assign tad_spm_dma_gnt = tad_spm_port_gnt[REQ_DMA];
  assign tad_spm_wb_gnt = tad_spm_port_gnt[REQ_WB];

  // Read tracking up to the RAM data
  reg tad_spm_a_valid_s1;
  reg tad_spm_a_valid_s2;
  reg tad_spm_a_valid_s3;
  reg [TAD_SPM_ROW_AW-1:0] tad_spm_a_row_s1;
  reg [TAD_SPM_ROW_AW-1:0] tad_spm_a_row_s2;
  reg [TAD_SPM_ROW_AW-1:0] tad_spm_a_row_s3;
  reg tad_spm_b_valid_s1;
  reg tad_spm_b_valid_s2;
  reg tad_spm_b_valid_s3;
  reg [TAD_SPM_ROW_AW-1:0] tad_spm_b_row_s1;
  reg [TAD_SPM_ROW_AW-1:0] tad_spm_b_row_s2;
  reg [TAD_SPM_ROW_AW-1:0] tad_spm_b_row_s3;
  reg tad_spm_dma_valid_s1;
  reg tad_spm_dma_valid_s2;
  reg tad_spm_dma_valid_s3;
  reg [TAD_SPM_BEAT_AW-1:0] tad_spm_dma_beat_s1;
  reg [TAD_SPM_BEAT_AW-1:0] tad_spm_dma_beat_s2;
  reg [TAD_SPM_BEAT_AW-1:0] tad_spm_dma_beat_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_a_valid_s1   <= 1'b0;
      tad_spm_a_valid_s2   <= 1'b0;
      tad_spm_a_valid_s3   <= 1'b0;
      tad_spm_b_valid_s1   <= 1'b0;
      tad_spm_b_valid_s2   <= 1'b0;
      tad_spm_b_valid_s3   <= 1'b0;
      tad_spm_dma_valid_s1 <= 1'b0;
      tad_spm_dma_valid_s2 <= 1'b0;
      tad_spm_dma_valid_s3 <= 1'b0;
    end else begin
      tad_spm_a_valid_s1   <= tad_spm_a_gnt;
      tad_spm_a_valid_s2   <= tad_spm_a_valid_s1;
      tad_spm_a_valid_s3   <= tad_spm_a_valid_s2;
      tad_spm_b_valid_s1   <= tad_spm_b_gnt;
      tad_spm_b_valid_s2   <= tad_spm_b_valid_s1;
      tad_spm_b_valid_s3   <= tad_spm_b_valid_s2;
      tad_spm_dma_valid_s1 <= tad_spm_dma_gnt & ~tad_dma_spm_we;
      tad_spm_dma_valid_s2 <= tad_spm_dma_valid_s1;
      tad_spm_dma_valid_s3 <= tad_spm_dma_valid_s2;
    end
  end

  // Port writes, for the scrub
  reg tad_spm_dma_wr_s1;
  reg tad_spm_wb_wr_s1;
  reg [TAD_SPM_ROW_AW-1:0] tad_spm_wb_row_s1;
  reg [LINE_WORDS-1:0] tad_spm_wb_mask_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_dma_wr_s1 <= 1'b0;
      tad_spm_wb_wr_s1  <= 1'b0;
    end else begin
      tad_spm_dma_wr_s1 <= tad_spm_dma_gnt & tad_dma_spm_we;
      tad_spm_wb_wr_s1  <= tad_spm_wb_gnt;
    end
  end

  always @(posedge clk) begin
    if (tad_spm_wb_gnt) begin
      tad_spm_wb_row_s1  <= tad_ppu_wb_addr;
      tad_spm_wb_mask_s1 <= tad_ppu_wb_mask;
    end
  end

  always @(posedge clk) begin
    if (tad_spm_a_gnt) begin
      tad_spm_a_row_s1 <= tad_opf_spma_addr;
    end
    if (tad_spm_b_gnt) begin
      tad_spm_b_row_s1 <= tad_opf_spmb_addr;
    end
    if (tad_spm_dma_gnt) begin
      tad_spm_dma_beat_s1 <= tad_dma_spm_addr;
    end
    tad_spm_a_row_s2    <= tad_spm_a_row_s1;
    tad_spm_a_row_s3    <= tad_spm_a_row_s2;
    tad_spm_b_row_s2    <= tad_spm_b_row_s1;
    tad_spm_b_row_s3    <= tad_spm_b_row_s2;
    tad_spm_dma_beat_s2 <= tad_spm_dma_beat_s1;
    tad_spm_dma_beat_s3 <= tad_spm_dma_beat_s2;
  end

  // RAM data select
  wire [PAIR_AW-1:0] tad_spm_a_pair_s2;
  wire [PAIR_AW-1:0] tad_spm_b_pair_s2;
  wire [PAIR_AW-1:0] tad_spm_dma_pair_s2;
  wire [LINE_CODE-1:0] tad_spm_a_code_s2;
  wire [LINE_CODE-1:0] tad_spm_b_code_s2;
  wire [LINE_CODE-1:0] tad_spm_dma_line_code_s2;
  wire [2*TAD_SPM_CODE-1:0] tad_spm_dma_code_s2;

  assign tad_spm_a_pair_s2 = tad_spm_hash(tad_spm_a_row_s2);
  assign tad_spm_b_pair_s2 = tad_spm_hash(tad_spm_b_row_s2);
  assign tad_spm_dma_pair_s2 = tad_spm_hash(tad_spm_dma_beat_s2[TAD_SPM_BEAT_AW-1:1]);
  assign tad_spm_a_code_s2 = tad_spm_pair_rdata[tad_spm_a_pair_s2*LINE_CODE+:LINE_CODE];
  assign tad_spm_b_code_s2 = tad_spm_pair_rdata[tad_spm_b_pair_s2*LINE_CODE+:LINE_CODE];
  assign tad_spm_dma_line_code_s2 = tad_spm_pair_rdata[tad_spm_dma_pair_s2*LINE_CODE+:LINE_CODE];
  assign tad_spm_dma_code_s2 = tad_spm_dma_beat_s2[0]
                             ? tad_spm_dma_line_code_s2[LINE_CODE-1:2*TAD_SPM_CODE]
                             : tad_spm_dma_line_code_s2[2*TAD_SPM_CODE-1:0];

  // Decode and return
  wire [EVT_NUM-1:0] tad_spm_evt_single;
  wire [EVT_NUM-1:0] tad_spm_evt_double;
  wire [EVT_NUM*SYN_BITS-1:0] tad_spm_evt_syn;
  wire [EVT_NUM*TAD_SPM_CODE-1:0] tad_spm_evt_code;

  tad_spm_rport #(
      .WORDS(2)
  ) u_dma_rport (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tad_spm_rd_valid_s2 (tad_spm_dma_valid_s2),
      .tad_spm_rd_code_s2  (tad_spm_dma_code_s2),
      .tad_spm_rd_base_s3  (tad_spm_dma_beat_s3),
      .tad_spm_rd_single_s3(tad_spm_evt_single[EVT_DMA+:2]),
      .tad_spm_rd_double_s3(tad_spm_evt_double[EVT_DMA+:2]),
      .tad_spm_rd_syn_s3   (tad_spm_evt_syn[EVT_DMA*SYN_BITS+:2*SYN_BITS]),
      .tad_spm_rd_fixed_s3 (tad_spm_evt_code[EVT_DMA*TAD_SPM_CODE+:2*TAD_SPM_CODE]),
      .tad_spm_rd_valid_s4 (tad_spm_dma_rvalid),
      .tad_spm_rd_data_s4  (tad_spm_dma_rdata),
      .tad_spm_rd_res_s4   (tad_spm_dma_rres),
      .tad_spm_rd_err_s4   (tad_spm_dma_rerr)
  );

  tad_spm_rport #(
      .WORDS(LINE_WORDS)
  ) u_a_rport (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tad_spm_rd_valid_s2 (tad_spm_a_valid_s2),
      .tad_spm_rd_code_s2  (tad_spm_a_code_s2),
      .tad_spm_rd_base_s3  (tad_spm_a_row_s3),
      .tad_spm_rd_single_s3(tad_spm_evt_single[EVT_A+:LINE_WORDS]),
      .tad_spm_rd_double_s3(tad_spm_evt_double[EVT_A+:LINE_WORDS]),
      .tad_spm_rd_syn_s3   (tad_spm_evt_syn[EVT_A*SYN_BITS+:LINE_WORDS*SYN_BITS]),
      .tad_spm_rd_fixed_s3 (tad_spm_evt_code[EVT_A*TAD_SPM_CODE+:LINE_CODE]),
      .tad_spm_rd_valid_s4 (tad_spm_a_rvalid),
      .tad_spm_rd_data_s4  (tad_spm_a_rdata),
      .tad_spm_rd_res_s4   (tad_spm_a_rres),
      .tad_spm_rd_err_s4   (tad_spm_a_rerr)
  );

  tad_spm_rport #(
      .WORDS(LINE_WORDS)
  ) u_b_rport (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tad_spm_rd_valid_s2 (tad_spm_b_valid_s2),
      .tad_spm_rd_code_s2  (tad_spm_b_code_s2),
      .tad_spm_rd_base_s3  (tad_spm_b_row_s3),
      .tad_spm_rd_single_s3(tad_spm_evt_single[EVT_B+:LINE_WORDS]),
      .tad_spm_rd_double_s3(tad_spm_evt_double[EVT_B+:LINE_WORDS]),
      .tad_spm_rd_syn_s3   (tad_spm_evt_syn[EVT_B*SYN_BITS+:LINE_WORDS*SYN_BITS]),
      .tad_spm_rd_fixed_s3 (tad_spm_evt_code[EVT_B*TAD_SPM_CODE+:LINE_CODE]),
      .tad_spm_rd_valid_s4 (tad_spm_b_rvalid),
      .tad_spm_rd_data_s4  (tad_spm_b_rdata),
      .tad_spm_rd_res_s4   (tad_spm_b_rres),
      .tad_spm_rd_err_s4   (tad_spm_b_rerr)
  );

  // Word address of every event source
  wire [EVT_NUM*TAD_SPM_WORD_AW-1:0] tad_spm_evt_addr;

  generate
    for (word = 0; word < 2; word = word + 1) begin : g_dma_evt
      assign tad_spm_evt_addr[(EVT_DMA+word)*TAD_SPM_WORD_AW+:TAD_SPM_WORD_AW] = {
        tad_spm_dma_beat_s3, word[0]
      };
    end
    for (word = 0; word < LINE_WORDS; word = word + 1) begin : g_row_evt
      assign tad_spm_evt_addr[(EVT_A+word)*TAD_SPM_WORD_AW+:TAD_SPM_WORD_AW] = {
        tad_spm_a_row_s3, word[1:0]
      };
      assign tad_spm_evt_addr[(EVT_B+word)*TAD_SPM_WORD_AW+:TAD_SPM_WORD_AW] = {
        tad_spm_b_row_s3, word[1:0]
      };
    end
  endgenerate

  // First uncorrectable and first correctable source
  reg [EVT_NUM-1:0] tad_spm_evt_ue_pick;
  reg [EVT_NUM-1:0] tad_spm_evt_ce_pick;
  reg [TAD_SPM_WORD_AW-1:0] tad_spm_ce_addr;
  reg [SYN_BITS-1:0] tad_spm_ce_syn;
  reg [TAD_SPM_WORD_AW-1:0] tad_spm_ue_addr;
  reg [SYN_BITS-1:0] tad_spm_ue_syn;
  integer source;

  always @(*) begin
    tad_spm_evt_ue_pick = tad_spm_evt_double & (~tad_spm_evt_double + 1'b1);
    tad_spm_evt_ce_pick = tad_spm_evt_single & (~tad_spm_evt_single + 1'b1);
    tad_spm_ce_addr = {TAD_SPM_WORD_AW{1'b0}};
    tad_spm_ce_syn = {SYN_BITS{1'b0}};
    tad_spm_ue_addr = {TAD_SPM_WORD_AW{1'b0}};
    tad_spm_ue_syn = {SYN_BITS{1'b0}};
    for (source = 0; source < EVT_NUM; source = source + 1) begin
      if (tad_spm_evt_ce_pick[source]) begin
        tad_spm_ce_addr = tad_spm_ce_addr
                        | tad_spm_evt_addr[source*TAD_SPM_WORD_AW+:TAD_SPM_WORD_AW];
        tad_spm_ce_syn = tad_spm_ce_syn | tad_spm_evt_syn[source*SYN_BITS+:SYN_BITS];
      end
      if (tad_spm_evt_ue_pick[source]) begin
        tad_spm_ue_addr = tad_spm_ue_addr
                        | tad_spm_evt_addr[source*TAD_SPM_WORD_AW+:TAD_SPM_WORD_AW];
        tad_spm_ue_syn = tad_spm_ue_syn | tad_spm_evt_syn[source*SYN_BITS+:SYN_BITS];
      end
    end
  end

  // Event report, an uncorrectable error taking the address over a corrected one
  reg tad_spm_ce_s4;
  reg tad_spm_ue_s4;
  reg [TAD_SPM_WORD_AW-1:0] tad_spm_err_addr_s4;
  reg [SYN_BITS-1:0] tad_spm_err_syn_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_ce_s4       <= 1'b0;
      tad_spm_ue_s4       <= 1'b0;
      tad_spm_err_addr_s4 <= {TAD_SPM_WORD_AW{1'b0}};
      tad_spm_err_syn_s4  <= {SYN_BITS{1'b0}};
    end else begin
      tad_spm_ce_s4 <= |tad_spm_evt_single;
      tad_spm_ue_s4 <= |tad_spm_evt_double;
      if (|tad_spm_evt_double) begin
        tad_spm_err_addr_s4 <= tad_spm_ue_addr;
        tad_spm_err_syn_s4  <= tad_spm_ue_syn;
      end else if (|tad_spm_evt_single) begin
        tad_spm_err_addr_s4 <= tad_spm_ce_addr;
        tad_spm_err_syn_s4  <= tad_spm_ce_syn;
      end
    end
  end

  assign tad_spm_ce = tad_spm_ce_s4;
  assign tad_spm_ue = tad_spm_ue_s4;
  assign tad_spm_err_addr = tad_spm_err_addr_s4;
  assign tad_spm_err_syn = tad_spm_err_syn_s4;

  // Corrected write-back, one row per reading port with every corrected word
  wire [CWB_PORTS*LINE_WORDS-1:0] tad_spm_cwb_push_mask;
  wire [CWB_PORTS*PAIR_AW-1:0] tad_spm_cwb_push_pair;
  wire [CWB_PORTS*LINE_AW-1:0] tad_spm_cwb_push_line;
  wire [CWB_PORTS*LINE_CODE-1:0] tad_spm_cwb_push_code;
  wire [TAD_SPM_ROW_AW-1:0] tad_spm_dma_row_s3;
  wire [CWB_ENTRIES*LINE_WORDS-1:0] tad_spm_cwb_held;
  wire [CWB_ENTRIES*PAIR_AW-1:0] tad_spm_cwb_held_pair;
  wire [CWB_ENTRIES*LINE_AW-1:0] tad_spm_cwb_held_line;

  assign tad_spm_dma_row_s3 = tad_spm_dma_beat_s3[TAD_SPM_BEAT_AW-1:1];

  assign tad_spm_cwb_push_mask = {
    tad_spm_evt_single[EVT_B+:LINE_WORDS],
    tad_spm_evt_single[EVT_A+:LINE_WORDS],
    tad_spm_dma_beat_s3[0] ? {tad_spm_evt_single[EVT_DMA+:2], 2'b00}
                           : {2'b00, tad_spm_evt_single[EVT_DMA+:2]}
  };
  assign tad_spm_cwb_push_pair = {
    tad_spm_hash(tad_spm_b_row_s3), tad_spm_hash(tad_spm_a_row_s3), tad_spm_hash(tad_spm_dma_row_s3)
  };
  assign tad_spm_cwb_push_line = {
    tad_spm_b_row_s3[TAD_SPM_ROW_AW-1:3],
    tad_spm_a_row_s3[TAD_SPM_ROW_AW-1:3],
    tad_spm_dma_row_s3[TAD_SPM_ROW_AW-1:3]
  };
  assign tad_spm_cwb_push_code = {
    tad_spm_evt_code[EVT_B*TAD_SPM_CODE+:LINE_CODE],
    tad_spm_evt_code[EVT_A*TAD_SPM_CODE+:LINE_CODE],
    {2{tad_spm_evt_code[EVT_DMA*TAD_SPM_CODE+:2*TAD_SPM_CODE]}}
  };

  tad_spm_cwb #(
      .ENTRIES(CWB_ENTRIES),
      .PORTS  (CWB_PORTS),
      .READS  (CWB_READS)
  ) u_cwb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tad_spm_cwb_push_mask(tad_spm_cwb_push_mask),
      .tad_spm_cwb_push_pair(tad_spm_cwb_push_pair),
      .tad_spm_cwb_push_line(tad_spm_cwb_push_line),
      .tad_spm_cwb_push_code(tad_spm_cwb_push_code),
      .tad_spm_pair_we_s1   (tad_spm_pair_we_s1),
      .tad_spm_pair_line_s1 (tad_spm_pair_line_s1),
      .tad_spm_pair_we_s2   (tad_spm_pair_we_s2),
      .tad_spm_pair_line_s2 (tad_spm_pair_line_s2),
      .tad_spm_cwb_reads    ({
        tad_spm_dma_valid_s3, tad_spm_dma_valid_s2, tad_spm_dma_valid_s1,
        tad_spm_b_valid_s3, tad_spm_b_valid_s2, tad_spm_b_valid_s1,
        tad_spm_a_valid_s3, tad_spm_a_valid_s2, tad_spm_a_valid_s1
      }),
      .tad_spm_cwb_room     (tad_spm_cwb_room),
      .tad_spm_cwb_gnt      (tad_spm_cwb_gnt),
      .tad_spm_cwb_req      (tad_spm_cwb_req),
      .tad_spm_cwb_pair     (tad_spm_cwb_pair),
      .tad_spm_cwb_line     (tad_spm_cwb_line),
      .tad_spm_cwb_we       (tad_spm_cwb_we),
      .tad_spm_cwb_code     (tad_spm_cwb_code),
      .tad_spm_cwb_held     (tad_spm_cwb_held),
      .tad_spm_cwb_held_pair(tad_spm_cwb_held_pair),
      .tad_spm_cwb_held_line(tad_spm_cwb_held_line)
  );

  // Background scrub
  tad_spm_scrub #(
      .CWB_ENTRIES(CWB_ENTRIES)
  ) u_scrub (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tad_csr_scrub_en      (tad_csr_scrub_en),
      .tad_csr_scrub_interval(tad_csr_scrub_interval),
      .tad_res_st_busy       (tad_res_st_busy),
      .tad_spm_filled        (tad_spm_fill_done),
      .tad_spm_scrub_gnt     (tad_spm_scrub_gnt),
      .tad_spm_pair_rdata    (tad_spm_pair_rdata),
      .tad_spm_pair_we_s1    (tad_spm_pair_we_s1),
      .tad_spm_pair_line_s1  (tad_spm_pair_line_s1),
      .tad_spm_a_rd_s1       (tad_spm_a_valid_s1),
      .tad_spm_a_row_s1      (tad_spm_a_row_s1),
      .tad_spm_b_rd_s1       (tad_spm_b_valid_s1),
      .tad_spm_b_row_s1      (tad_spm_b_row_s1),
      .tad_spm_dma_rd_s1     (tad_spm_dma_valid_s1),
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

endmodule
