// Scratchpad port and outstanding limits of tad_dma
module tad_dma_checker #(
    parameter int ADDR_BITS = 15,
    parameter int RD_LIMIT  = 16,
    parameter int WR_LIMIT  = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 m_axi_arvalid,
    input logic                 m_axi_arready,
    input logic                 m_axi_rvalid,
    input logic                 m_axi_rready,
    input logic                 m_axi_rlast,
    input logic                 m_axi_awvalid,
    input logic                 m_axi_awready,
    input logic                 m_axi_bvalid,
    input logic                 m_axi_bready,
    input logic                 tad_dma_spm_req,
    input logic                 tad_dma_spm_we,
    input logic [ADDR_BITS-1:0] tad_dma_spm_addr,
    input logic [        127:0] tad_dma_spm_wdata,
    input logic [          7:0] tad_dma_spm_wres,
    input logic                 tad_spm_dma_gnt,
    input logic                 tad_dma_rd_done,
    input logic                 tad_dma_wr_done,
    input logic                 tad_cmd_dma_abort
);

  int rd_outstanding;
  int wr_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding <= 0;
      wr_outstanding <= 0;
    end else begin
      rd_outstanding <= rd_outstanding + int'(m_axi_arvalid && m_axi_arready)
                        - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      wr_outstanding <= wr_outstanding + int'(m_axi_awvalid && m_axi_awready)
                        - int'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_outstanding <= RD_LIMIT);
  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_outstanding <= WR_LIMIT);

  // A request stays with its address until the grant
  a_spm_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tad_dma_spm_req && !tad_spm_dma_gnt |=>
                   tad_dma_spm_req && $stable(
      {tad_dma_spm_we, tad_dma_spm_addr}
  ));
  a_spm_wdata :
  assert property (@(posedge clk) disable iff (!rst_n) tad_dma_spm_req && tad_dma_spm_we && !tad_spm_dma_gnt |=>
                   $stable(
      {tad_dma_spm_wdata, tad_dma_spm_wres}
  ));

  a_no_done_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_dma_abort |=> !(tad_dma_rd_done || tad_dma_wr_done));

endmodule
