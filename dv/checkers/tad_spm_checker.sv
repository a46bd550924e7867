// Scratchpad port and arbitration properties, bound to tad_spm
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
    tad_cmd_flush
);

  `include "tad_defs.vh"

  localparam REQ_NUM = 6;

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

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One grant per pair
  genvar pair;
  generate
    for (pair = 0; pair < TAD_SPM_PAIRS; pair++) begin : g_pair
      assert property ($onehot0(tad_spm_arb_gnt[pair*REQ_NUM+:REQ_NUM]))
      else $error("pair %0d granted more than one requester", pair);
    end
  endgenerate

  // Grant only with a request
  assert property (tad_spm_dma_gnt |-> tad_dma_spm_req)
  else $error("DMA grant without request");
  assert property (tad_spm_a_gnt |-> tad_opf_spma_req)
  else $error("A grant without request");
  assert property (tad_spm_b_gnt |-> tad_opf_spmb_req)
  else $error("B grant without request");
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

endmodule
