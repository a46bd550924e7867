// Scratchpad port, arbitration and scrub properties, bound to tad_spm
module tad_spm_checker (
    clk,
    rst_n,
    tad_spm_filled,
    tad_spm_arb_gnt,
    tad_dma_spm_req,
    tad_dma_spm_we,
    tad_dma_spm_addr,
    tad_spm_dma_gnt,
    tad_spm_dma_rvalid,
    tad_opf_spma_req,
    tad_opf_spma_addr,
    tad_spm_a_gnt,
    tad_spm_a_rvalid,
    tad_opf_spmb_req,
    tad_opf_spmb_addr,
    tad_spm_b_gnt,
    tad_spm_b_rvalid,
    tad_ppu_wb_req,
    tad_ppu_wb_addr,
    tad_spm_wb_gnt,
    tad_csr_inj_arm,
    tad_spm_inj_done,
    tad_cmd_flush,
    tad_spm_cwb_req,
    tad_spm_cwb_pair,
    tad_spm_cwb_line,
    tad_spm_cwb_we,
    tad_spm_cwb_gnt,
    tad_ppu_wb_mask,
    tad_spm_evt_single,
    tad_spm_evt_addr,
    tad_spm_pair_rdata,
    tad_csr_scrub_en,
    tad_res_st_busy,
    tad_spm_scrub_req,
    tad_spm_scrub_pair,
    tad_spm_scrub_we,
    tad_spm_scrub_code,
    tad_spm_scrub_gnt,
    tad_spm_scrub_row,
    tad_spm_scrub_read,
    tad_spm_a_req,
    tad_spm_b_req,
    tad_spm_dma_req,
    tad_spm_cwb_room
);

  `include "tad_defs.vh"

  localparam REQ_A = 0;
  localparam REQ_WB = 1;
  localparam REQ_B = 2;
  localparam REQ_DMA = 3;
  localparam REQ_SCRUB = 5;
  localparam REQ_NUM = 6;
  localparam LINE_AW = $clog2(TAD_SPM_DEPTH);
  localparam PAIR_AW = $clog2(TAD_SPM_PAIRS);
  localparam LINE_WORDS = 4;
  localparam LINE_CODE = LINE_WORDS * TAD_SPM_CODE;
  localparam EVT_NUM = 10;
  localparam CWB_PORTS = 3;

  input logic clk;
  input logic rst_n;
  input logic tad_spm_filled;
  input logic tad_cmd_flush;
  input logic [TAD_SPM_PAIRS*REQ_NUM-1:0] tad_spm_arb_gnt;
  input logic tad_dma_spm_req;
  input logic tad_dma_spm_we;
  input logic [TAD_SPM_BEAT_AW-1:0] tad_dma_spm_addr;
  input logic tad_spm_dma_gnt;
  input logic tad_spm_dma_rvalid;
  input logic tad_opf_spma_req;
  input logic [TAD_SPM_ROW_AW-1:0] tad_opf_spma_addr;
  input logic tad_spm_a_gnt;
  input logic tad_spm_a_rvalid;
  input logic tad_opf_spmb_req;
  input logic [TAD_SPM_ROW_AW-1:0] tad_opf_spmb_addr;
  input logic tad_spm_b_gnt;
  input logic tad_spm_b_rvalid;
  input logic tad_ppu_wb_req;
  input logic [TAD_SPM_ROW_AW-1:0] tad_ppu_wb_addr;
  input logic tad_spm_wb_gnt;
  input logic tad_csr_inj_arm;
  input logic tad_spm_inj_done;
  input logic tad_spm_cwb_req;
  input logic [PAIR_AW-1:0] tad_spm_cwb_pair;
  input logic [LINE_AW-1:0] tad_spm_cwb_line;
  input logic [LINE_WORDS-1:0] tad_spm_cwb_we;
  input logic tad_spm_cwb_gnt;
  input logic [LINE_WORDS-1:0] tad_ppu_wb_mask;
  input logic [EVT_NUM-1:0] tad_spm_evt_single;
  input logic [EVT_NUM*TAD_SPM_WORD_AW-1:0] tad_spm_evt_addr;
  input logic [TAD_SPM_PAIRS*LINE_CODE-1:0] tad_spm_pair_rdata;
  input logic tad_csr_scrub_en;
  input logic tad_res_st_busy;
  input logic tad_spm_scrub_req;
  input logic [PAIR_AW-1:0] tad_spm_scrub_pair;
  input logic [LINE_WORDS-1:0] tad_spm_scrub_we;
  input logic [LINE_CODE-1:0] tad_spm_scrub_code;
  input logic tad_spm_scrub_gnt;
  input logic [TAD_SPM_ROW_AW-1:0] tad_spm_scrub_row;
  input logic tad_spm_scrub_read;
  input logic tad_spm_a_req;
  input logic tad_spm_b_req;
  input logic tad_spm_dma_req;
  input logic tad_spm_cwb_room;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic [PAIR_AW-1:0] pair_of(input logic [TAD_SPM_ROW_AW-1:0] row);
    logic [PAIR_AW-1:0] pair = '0;
    for (int bit_index = 0; bit_index < 12 && bit_index < TAD_SPM_ROW_AW; bit_index++) begin
      pair[bit_index%PAIR_AW] ^= row[bit_index];
    end
    return pair;
  endfunction

  // One grant per pair
  genvar pair;
  generate
    for (pair = 0; pair < TAD_SPM_PAIRS; pair++) begin : g_pair
      assert property ($onehot0(tad_spm_arb_gnt[pair*REQ_NUM+:REQ_NUM]))
      else $error("pair %0d granted more than one requester", pair);
    end
  endgenerate

  // Each port's grant is the one its pair arbiter gives
  logic [REQ_NUM-1:0] pair_gnt_any;

  always_comb begin
    pair_gnt_any = '0;
    for (int pair = 0; pair < TAD_SPM_PAIRS; pair++) begin
      pair_gnt_any = pair_gnt_any | tad_spm_arb_gnt[pair*REQ_NUM+:REQ_NUM];
    end
  end

  assert property (tad_spm_a_gnt == pair_gnt_any[REQ_A])
  else $error("A grant differs from the pair arbiters");
  assert property (tad_spm_wb_gnt == pair_gnt_any[REQ_WB])
  else $error("WB grant differs from the pair arbiters");
  assert property (tad_spm_b_gnt == pair_gnt_any[REQ_B])
  else $error("B grant differs from the pair arbiters");
  assert property (tad_spm_dma_gnt == pair_gnt_any[REQ_DMA])
  else $error("DMA grant differs from the pair arbiters");

  // Grant only with a request
  assert property (tad_spm_dma_gnt |-> tad_spm_dma_req)
  else $error("DMA grant without a presented request");
  assert property (tad_spm_a_gnt |-> tad_spm_a_req)
  else $error("A grant without a presented request");
  assert property (tad_spm_b_gnt |-> tad_spm_b_req)
  else $error("B grant without a presented request");
  assert property (tad_spm_wb_gnt |-> tad_ppu_wb_req)
  else $error("WB grant without request");

  // Requests held with their address until the grant
  assert property (tad_dma_spm_req && !tad_spm_dma_gnt |=> tad_dma_spm_req && $stable(
      tad_dma_spm_addr
  ) && $stable(
      tad_dma_spm_we
  ))
  else $error("DMA request dropped or changed before its grant");
  assert property (tad_opf_spma_req && !tad_spm_a_gnt |=> tad_opf_spma_req && $stable(
      tad_opf_spma_addr
  ))
  else $error("A request dropped or changed before its grant");
  assert property (tad_opf_spmb_req && !tad_spm_b_gnt |=> tad_opf_spmb_req && $stable(
      tad_opf_spmb_addr
  ))
  else $error("B request dropped or changed before its grant");
  // A flush discards the output buffer, and with it a write-back still waiting
  assert property (tad_ppu_wb_req && !tad_spm_wb_gnt && !tad_cmd_flush |=> tad_ppu_wb_req && $stable(
      tad_ppu_wb_addr
  ))
  else $error("WB request dropped or changed before its grant");

  // Read data exactly TAD_SPM_RD_LAT cycles after the grant
  assert property (tad_spm_a_gnt |-> ##TAD_SPM_RD_LAT tad_spm_a_rvalid)
  else $error("A read data late");
  assert property (tad_spm_a_rvalid |-> $past(tad_spm_a_gnt, TAD_SPM_RD_LAT))
  else $error("A read data without a grant");
  assert property (tad_spm_b_gnt |-> ##TAD_SPM_RD_LAT tad_spm_b_rvalid)
  else $error("B read data late");
  assert property (tad_spm_b_rvalid |-> $past(tad_spm_b_gnt, TAD_SPM_RD_LAT))
  else $error("B read data without a grant");
  assert property (tad_spm_dma_gnt && !tad_dma_spm_we |-> ##TAD_SPM_RD_LAT tad_spm_dma_rvalid)
  else $error("DMA read data late");
  assert property (tad_spm_dma_rvalid |-> $past(tad_spm_dma_gnt && !tad_dma_spm_we, TAD_SPM_RD_LAT))
  else $error("DMA read data without a read grant");

  // A corrected write-back request always writes a word
  assert property (tad_spm_cwb_req |-> tad_spm_cwb_we != '0)
  else $error("corrected write-back request with no word to write");

  // Corrected write-back queue. We count the entries it has promised
  // ourselves: its busy entries and the port reads granted in the last three
  // cycles, which push in the third.
  localparam CWB_ENTRIES = TAD_SPM_CWB_ENTRIES;
  localparam CWB_LIMIT = CWB_ENTRIES - CWB_PORTS;
  localparam CLAIM_W = $clog2(CWB_ENTRIES + 3 * CWB_PORTS + 1);
  localparam HOLD_LIMIT = CWB_ENTRIES * (TAD_SPM_AGE_LIMIT + 4) + 1;

  wire [CWB_PORTS-1:0] read_gnt = {tad_spm_b_gnt, tad_spm_a_gnt, tad_spm_dma_gnt && !tad_dma_spm_we};
  logic [CWB_PORTS-1:0] read_s1;
  logic [CWB_PORTS-1:0] read_s2;
  logic [CWB_PORTS-1:0] read_s3;
  logic [CLAIM_W-1:0] claimed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= '0;
      read_s2 <= '0;
      read_s3 <= '0;
    end else begin
      read_s1 <= read_gnt;
      read_s2 <= read_s1;
      read_s3 <= read_s2;
    end
  end

  always_comb begin
    claimed = CLAIM_W'($countones(read_s1)) + CLAIM_W'($countones(read_s2))
            + CLAIM_W'($countones(read_s3));
    for (int entry = 0; entry < CWB_ENTRIES; entry++) begin
      claimed += CLAIM_W'(|u_cwb.tad_spm_cwb_mask[entry]);
    end
  end

  assert property (claimed <= CWB_ENTRIES)
  else $error("corrected write-back queue promised %0d entries", $sampled(claimed));
  assert property (claimed == u_cwb.tad_spm_cwb_claimed)
  else $error("queue count %0d, busy entries and reads in flight %0d",
              $sampled(u_cwb.tad_spm_cwb_claimed), $sampled(claimed));
  assert property (read_gnt != '0 |-> tad_spm_cwb_room)
  else $error("port read granted while the queue has no room");
  assert property (claimed + CLAIM_W'($countones(read_gnt)) <= CWB_ENTRIES)
  else $error("port reads granted beyond the free entries of the queue");

  // Room: always with nothing claimed, kept up to the limit, and once lost
  // back only when nothing is claimed
  assert property (claimed == '0 |-> tad_spm_cwb_room)
  else $error("queue holds reads with nothing claimed");
  assert property (tad_spm_cwb_room |=> tad_spm_cwb_room == (claimed <= CWB_LIMIT))
  else $error("queue room does not follow its limit");
  assert property (!tad_spm_cwb_room |=> tad_spm_cwb_room == (claimed == '0))
  else $error("queue hold ended with entries claimed, or went on with none");
  assert property ($fell(tad_spm_cwb_room) |-> ##[1:HOLD_LIMIT] tad_spm_cwb_room)
  else $error("queue held reads more than %0d cycles", HOLD_LIMIT);

  // Every port with corrected words to push gets a free entry, which takes its words
  genvar cwb_port;
  genvar cwb_entry;
  generate
    for (cwb_port = 0; cwb_port < CWB_PORTS; cwb_port++) begin : g_cwb_push
      wire want = u_cwb.tad_spm_cwb_want[cwb_port];
      wire [CWB_ENTRIES-1:0] take = u_cwb.tad_spm_cwb_take[cwb_port];
      wire [LINE_WORDS-1:0] keep = u_cwb.tad_spm_cwb_keep[cwb_port];

      assert property (want |-> $onehot(take) && (take & u_cwb.tad_spm_cwb_busy) == '0)
      else $error("push of port %0d found no free entry", cwb_port);
      for (cwb_entry = 0; cwb_entry < CWB_ENTRIES; cwb_entry++) begin : g_entry
        wire [LINE_WORDS-1:0] mask = u_cwb.tad_spm_cwb_mask[cwb_entry];

        assert property (take[cwb_entry] |=> mask == $past(keep))
        else $error("entry %0d lost the push of port %0d", cwb_entry, cwb_port);
      end
    end
  endgenerate

  // Nothing granted during the zero-fill, which runs once
  assert property (!tad_spm_filled |-> !(|tad_spm_arb_gnt))
  else $error("grant before the zero-fill finished");
  assert property (tad_spm_filled |=> tad_spm_filled)
  else $error("filled dropped");

  // Injection done is a pulse answered to an armed request
  assert property (tad_spm_inj_done |-> !$past(tad_spm_inj_done))
  else $error("injection done longer than one cycle");
  assert property (tad_spm_inj_done |-> $past(tad_csr_inj_arm))
  else $error("injection done without arm");

  // Scrub grant only on a pair that no presented request asks for. A port
  // read held for the corrected write-back queue is not presented.
  logic [TAD_SPM_PAIRS-1:0] port_asks;

  always_comb begin
    for (int pair = 0; pair < TAD_SPM_PAIRS; pair++) begin
      port_asks[pair] = (tad_spm_dma_req && pair_of(tad_dma_spm_addr[TAD_SPM_BEAT_AW-1:1]) ==
                         pair) || (tad_spm_a_req && pair_of(tad_opf_spma_addr) == pair) ||
          (tad_spm_b_req && pair_of(tad_opf_spmb_addr) == pair) ||
          (tad_ppu_wb_req && pair_of(tad_ppu_wb_addr) == pair) ||
          (tad_spm_cwb_req && tad_spm_cwb_pair == pair);
    end
  end

  generate
    for (pair = 0; pair < TAD_SPM_PAIRS; pair++) begin : g_scrub_pair
      assert property (tad_spm_arb_gnt[pair*REQ_NUM+REQ_SCRUB] |->
                       tad_spm_scrub_req && tad_spm_scrub_pair == pair && !port_asks[pair])
      else $error("scrub granted pair %0d while another requester asks for it", pair);
    end
  endgenerate

  // Our own copy of the scrub read: row, RAM data and decode
  wire scrub_rd_gnt = tad_spm_scrub_gnt && tad_spm_scrub_we == '0;
  wire scrub_wr_gnt = tad_spm_scrub_gnt && tad_spm_scrub_we != '0;
  logic scrub_rd_s1;
  logic scrub_rd_s2;
  logic scrub_rd_s3;
  logic [TAD_SPM_ROW_AW-1:0] scrub_row;
  logic [LINE_CODE-1:0] scrub_code_s3;
  logic [LINE_WORDS-1:0] scrub_cancel;
  logic [LINE_WORDS-1:0] scrub_owed;
  logic [LINE_WORDS-1:0] scrub_double;
  logic [LINE_WORDS-1:0] scrub_hit;
  logic [LINE_WORDS-1:0] scrub_injected;
  logic [LINE_WORDS-1:0] dec_single;
  logic [LINE_WORDS-1:0] dec_double;
  logic [LINE_CODE-1:0] dec_fixed;
  logic [LINE_CODE-1:0] scrub_fixed;
  wire [PAIR_AW-1:0] scrub_pair = pair_of(scrub_row);
  wire [LINE_AW-1:0] scrub_line = scrub_row[TAD_SPM_ROW_AW-1:3];

  genvar word;
  generate
    for (word = 0; word < LINE_WORDS; word++) begin : g_scrub_dec
      wire [63:0] data_unused;
      wire [ 7:0] syn_unused;

      tad_secded72_dec #(
          .ADDR_BITS(TAD_SPM_WORD_AW)
      ) u_dec (
          .tad_secded_code      (scrub_code_s3[word*TAD_SPM_CODE+:TAD_SPM_CODE]),
          .tad_secded_addr      ({scrub_row, word[1:0]}),
          .tad_secded_dec_data  (data_unused),
          .tad_secded_dec_code  (dec_fixed[word*TAD_SPM_CODE+:TAD_SPM_CODE]),
          .tad_secded_dec_syn   (syn_unused),
          .tad_secded_dec_single(dec_single[word]),
          .tad_secded_dec_double(dec_double[word])
      );

      // Writes granted to the row this cycle, seen at the requests rather than in the pairs
      assign scrub_hit[word] =
          (tad_spm_dma_gnt && tad_dma_spm_we && tad_dma_spm_addr[TAD_SPM_BEAT_AW-1:1] == scrub_row
           && tad_dma_spm_addr[0] == word[1])
       || (tad_spm_wb_gnt && tad_ppu_wb_addr == scrub_row && tad_ppu_wb_mask[word])
       || (tad_spm_cwb_gnt && tad_spm_cwb_pair == scrub_pair && tad_spm_cwb_line == scrub_line
           && tad_spm_cwb_we[word]);
      // The scrub leaves the word of the last injection alone; we take its record of that word
      assign scrub_injected[word] = u_scrub.tad_spm_scrub_inj_valid
                                 && u_scrub.tad_spm_scrub_inj_word == {scrub_row, word[1:0]};
    end
  endgenerate

  // Words the scrub owes a write-back: corrected and not injected, unless written since the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_rd_s1  <= 1'b0;
      scrub_rd_s2  <= 1'b0;
      scrub_rd_s3  <= 1'b0;
      scrub_owed   <= '0;
      scrub_double <= '0;
    end else begin
      scrub_rd_s1 <= scrub_rd_gnt;
      scrub_rd_s2 <= scrub_rd_s1;
      scrub_rd_s3 <= scrub_rd_s2;
      if (scrub_rd_gnt) begin
        scrub_row <= tad_spm_scrub_row;
        scrub_cancel <= '0;
      end else begin
        scrub_cancel <= scrub_cancel | scrub_hit;
      end
      if (scrub_rd_s2) scrub_code_s3 <= tad_spm_pair_rdata[scrub_pair*LINE_CODE+:LINE_CODE];
      if (scrub_rd_s3) begin
        scrub_owed   <= dec_single & ~scrub_injected;
        scrub_double <= dec_double;
        scrub_fixed  <= dec_fixed;
      end else begin
        scrub_owed <= scrub_owed & ~(scrub_wr_gnt ? tad_spm_scrub_we : '0);
      end
    end
  end

  assert property (scrub_rd_gnt |-> tad_csr_scrub_en && !tad_res_st_busy && tad_spm_filled)
  else $error("scrub read while disabled or paused");
  assert property (scrub_rd_gnt |-> !scrub_rd_s1 && !scrub_rd_s2 && !scrub_rd_s3 && (scrub_owed & ~scrub_cancel) == '0)
  else $error("scrub read while the previous one or its write-back is still in flight");
  assert property (scrub_wr_gnt |-> (tad_spm_scrub_we & scrub_double) == '0)
  else $error("scrub wrote a word it found uncorrectable");
  assert property (scrub_wr_gnt |-> (tad_spm_scrub_we & ~(scrub_owed & ~scrub_cancel)) == '0)
  else $error("scrub wrote a word that was not corrected, or written since its read");
  assert property (scrub_wr_gnt |-> tad_spm_scrub_pair == scrub_pair)
  else $error("scrub write-back on another pair than its read");
  generate
    for (word = 0; word < LINE_WORDS; word++) begin : g_scrub_code
      assert property (scrub_wr_gnt && tad_spm_scrub_we[word] |->
                       tad_spm_scrub_code[word*TAD_SPM_CODE+:TAD_SPM_CODE]
                       == scrub_fixed[word*TAD_SPM_CODE+:TAD_SPM_CODE])
      else $error("scrub write-back of word %0d is not its corrected code word", word);
    end
  endgenerate
  assert property (tad_spm_scrub_read == $past(scrub_rd_gnt))
  else $error("scrub read pulse does not follow its grant");

  // A port correction pushed at the scrub decode comes from a read granted on
  // another pair, so it never names a word of the scrub's row
  generate
    for (genvar source = 0; source < EVT_NUM; source++) begin : g_push_row
      assert property (scrub_rd_s3 && tad_spm_evt_single[source] |->
                       tad_spm_evt_addr[source*TAD_SPM_WORD_AW+2+:TAD_SPM_ROW_AW] != scrub_row)
      else $error("corrected write-back pushed for the scrub's row at its decode");
    end
  endgenerate

  // Reported-word table entries are distinct
  logic table_clash;

  always_comb begin
    table_clash = 1'b0;
    for (int first = 0; first < TAD_SCRUB_UE_ENTRIES; first++) begin
      for (int second = first + 1; second < TAD_SCRUB_UE_ENTRIES; second++) begin
        table_clash |= u_scrub.tad_spm_scrub_entry_valid[first]
                    && u_scrub.tad_spm_scrub_entry_valid[second]
                    && u_scrub.tad_spm_scrub_entry_word[first] == u_scrub.tad_spm_scrub_entry_word[second];
      end
    end
  end

  assert property (!table_clash)
  else $error("scrub table holds one word twice");

endmodule
