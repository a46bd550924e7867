// Scratchpad port and outstanding limits of tad_dma
module tad_dma_checker #(
    parameter int ADDR_BITS = 15,
    parameter int RD_LIMIT  = 16,
    parameter int WR_LIMIT  = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          3:0] m_axi_arid,
    input logic [         39:0] m_axi_araddr,
    input logic [          7:0] m_axi_arlen,
    input logic [          2:0] m_axi_arsize,
    input logic [          1:0] m_axi_arburst,
    input logic                 m_axi_arvalid,
    input logic                 m_axi_arready,
    input logic [          3:0] m_axi_rid,
    input logic [          1:0] m_axi_rresp,
    input logic                 m_axi_rvalid,
    input logic                 m_axi_rready,
    input logic                 m_axi_rlast,
    input logic [          3:0] m_axi_awid,
    input logic [         39:0] m_axi_awaddr,
    input logic [          7:0] m_axi_awlen,
    input logic [          2:0] m_axi_awsize,
    input logic [          1:0] m_axi_awburst,
    input logic                 m_axi_awvalid,
    input logic                 m_axi_awready,
    input logic [        127:0] m_axi_wdata,
    input logic [         15:0] m_axi_wstrb,
    input logic                 m_axi_wlast,
    input logic                 m_axi_wvalid,
    input logic                 m_axi_wready,
    input logic [          1:0] m_axi_bresp,
    input logic                 m_axi_bvalid,
    input logic                 m_axi_bready,
    input logic                 tad_dma_spm_req,
    input logic                 tad_dma_spm_we,
    input logic [ADDR_BITS-1:0] tad_dma_spm_addr,
    input logic [        127:0] tad_dma_spm_wdata,
    input logic [          7:0] tad_dma_spm_wres,
    input logic                 tad_spm_dma_gnt,
    input logic                 tad_dma_rd_done,
    input logic [          1:0] tad_dma_rd_resp,
    input logic                 tad_dma_wr_done,
    input logic [          1:0] tad_dma_wr_resp,
    input logic                 tad_cmd_dma_abort,
    input logic                 tad_safe_fatal,
    input logic                 tad_safe_w_own,
    input logic                 tad_dma_ctrl_r_keep,
    input logic                 tad_res_st_dma_go,
    input logic                 tad_dma_data_r_empty,
    input logic                 tad_dma_data_w_empty,
    input logic                 tad_dma_data_wq_empty
);

  `include "tad_defs.vh"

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

  // AW, W and AR stay valid and unchanged until ready, also in the fatal
  // state, except a W beat that the burst tracker kept off the bus
  a_aw_kept :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_kept :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready && !tad_safe_w_own |=>
                   m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_kept :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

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

  // An error record starts only in the cycle after an error response taken
  // outside an abort, and it only rises from SLVERR to DECERR until it clears
  a_rd_record_start :
  assert property (@(posedge clk) disable iff (!rst_n) tad_dma_rd_resp[1] && !$past(tad_dma_rd_resp[1]) |->
                   $past(m_axi_rvalid && m_axi_rready && (m_axi_rid != TAD_ARID_DESC) && m_axi_rresp[1]
                   && !tad_cmd_dma_abort) && (tad_dma_rd_resp == $past(m_axi_rresp)));
  a_wr_record_start :
  assert property (@(posedge clk) disable iff (!rst_n) tad_dma_wr_resp[1] && !$past(tad_dma_wr_resp[1]) |->
                   $past(m_axi_bvalid && m_axi_bready && m_axi_bresp[1] && !tad_cmd_dma_abort)
                   && (tad_dma_wr_resp == $past(m_axi_bresp)));
  a_rd_record_rises :
  assert property (@(posedge clk) disable iff (!rst_n) tad_dma_rd_resp[1] && $past(tad_dma_rd_resp[1]) |->
                   tad_dma_rd_resp >= $past(tad_dma_rd_resp));
  a_wr_record_rises :
  assert property (@(posedge clk) disable iff (!rst_n) tad_dma_wr_resp[1] && $past(tad_dma_wr_resp[1]) |->
                   tad_dma_wr_resp >= $past(tad_dma_wr_resp));

  a_no_done_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_dma_abort |=> !(tad_dma_rd_done || tad_dma_wr_done));

  // The self-test beat enters data FIFOs that hold nothing else, and no R
  // beat is taken in its cycle
  a_st_r_alone :
  assert property (@(posedge clk) disable iff (!rst_n) tad_res_st_dma_go |-> !(m_axi_rvalid && m_axi_rready));
  a_st_fifos_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_res_st_dma_go |-> tad_dma_data_r_empty && tad_dma_data_w_empty && tad_dma_data_wq_empty);

  // In the fatal state no R beat is kept and no new W beat is offered
  a_fatal_r_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_fatal && m_axi_rvalid && m_axi_rready |-> !tad_dma_ctrl_r_keep);
  a_fatal_w_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_fatal && (!m_axi_wvalid || m_axi_wready) |=> !m_axi_wvalid);

  // A beat that the tracker kept off the bus is gone in the next cycle, so
  // the data path empties in the fatal state
  a_fatal_w_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) tad_safe_w_own |-> tad_safe_fatal ##1 !m_axi_wvalid);

endmodule
