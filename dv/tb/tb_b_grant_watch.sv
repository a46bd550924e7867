// Count of B read requests left without a grant, kept in tb_top
`timescale 1ns / 1ps

// Bound to the ports of tad_spm in tb_binds.sv. The gate-level runs leave
// that file out, so there tb_top.b_grant_watched stays clear.
module tb_b_grant_watch (
    input logic clk,
    input logic rst_n,
    input logic tad_opf_spmb_req,
    input logic tad_spm_b_gnt
);

  initial tb_top.b_grant_watched = 1'b1;

  always @(posedge clk)
    if (rst_n === 1'b1 && tad_opf_spmb_req === 1'b1 && tad_spm_b_gnt !== 1'b1)
      tb_top.b_grant_lost++;

endmodule
