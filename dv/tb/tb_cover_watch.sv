// Counts of the cover checker's abort and contention samples, kept in tb_top
`timescale 1ns / 1ps

// Bound to tad_top in tb_binds.sv, which the gate-level runs leave out, so
// there the counts stay zero and tb_top.cover_watched stays clear.
module tb_cover_watch (
    input logic       clk,
    input logic       rst_n,
    input logic       tad_csr_abort,
    input logic [2:0] tad_cmd_job_state,
    input logic       tad_dma_spm_req,
    input logic       tad_spm_dma_gnt,
    input logic       tad_opf_spma_req,
    input logic       tad_spm_a_gnt,
    input logic       tad_opf_spmb_req,
    input logic       tad_spm_b_gnt,
    input logic       tad_ppu_wb_req,
    input logic       tad_spm_wb_gnt,
    input logic       tad_spm_cwb_room
);

  // Sampled as tad_cov_checker samples them
  wire all_request = tad_dma_spm_req && tad_opf_spma_req && tad_opf_spmb_req && tad_ppu_wb_req;
  wire [3:0] winner = {tad_spm_wb_gnt, tad_spm_b_gnt, tad_spm_a_gnt, tad_spm_dma_gnt};

  initial tb_top.cover_watched = 1'b1;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (!$isunknown(tad_cmd_job_state)) begin
        tb_top.cover_state_cycles[tad_cmd_job_state]++;
        if (tad_csr_abort === 1'b1) begin
          tb_top.cover_aborts[tad_cmd_job_state]++;
          $display("cover: CTRL.ABORT at cycle %0d in job state %0d", tb_top.cycle,
                   tad_cmd_job_state);
        end
      end
      if (tad_spm_cwb_room === 1'b0 && (tad_dma_spm_req || tad_opf_spma_req || tad_opf_spmb_req))
        tb_top.cover_held_any++;
      if (all_request === 1'b1 && !$isunknown(winner)) begin
        tb_top.cover_all_request++;
        tb_top.cover_grants[winner]++;
        if (tad_spm_cwb_room === 1'b0) tb_top.cover_held_all++;
      end
    end
  end

endmodule
