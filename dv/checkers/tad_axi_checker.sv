// AXI4 master protocol checks, bound from outside the design
module tad_axi_checker #(
    parameter int ID_BITS   = 4,
    parameter int ADDR_BITS = 40,
    parameter int DATA_BITS = 128,
    parameter int MAX_LEN   = 31,
    parameter int RD_OUTST  = 16,
    parameter int WR_OUTST  = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    ID_BITS-1:0] m_axi_awid,
    input logic [  ADDR_BITS-1:0] m_axi_awaddr,
    input logic [            7:0] m_axi_awlen,
    input logic [            2:0] m_axi_awsize,
    input logic [            1:0] m_axi_awburst,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [  DATA_BITS-1:0] m_axi_wdata,
    input logic [DATA_BITS/8-1:0] m_axi_wstrb,
    input logic                   m_axi_wlast,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic [    ID_BITS-1:0] m_axi_bid,
    input logic [            1:0] m_axi_bresp,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic [    ID_BITS-1:0] m_axi_arid,
    input logic [  ADDR_BITS-1:0] m_axi_araddr,
    input logic [            7:0] m_axi_arlen,
    input logic [            2:0] m_axi_arsize,
    input logic [            1:0] m_axi_arburst,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic [    ID_BITS-1:0] m_axi_rid,
    input logic [  DATA_BITS-1:0] m_axi_rdata,
    input logic [            1:0] m_axi_rresp,
    input logic                   m_axi_rlast,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready
);

  // Bytes from the start address to the end of the burst, for the page check
  logic [13:0] aw_end;
  logic [13:0] ar_end;
  assign aw_end = {2'b00, m_axi_awaddr[11:0]} + (14'(m_axi_awlen) + 14'd1 << m_axi_awsize);
  assign ar_end = {2'b00, m_axi_araddr[11:0]} + (14'(m_axi_arlen) + 14'd1 << m_axi_arsize);

  // W beats against AW lengths; W may run ahead of its AW
  int unsigned aw_lens[$];
  int unsigned w_early[$];
  int unsigned w_beat;
  logic wlast_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_early.delete();
      w_beat <= 0;
      wlast_bad <= 1'b0;
    end else begin
      logic bad;
      bad = 1'b0;
      if (m_axi_awvalid && m_axi_awready) begin
        if (w_early.size() > 0) begin
          bad = (w_early[0] != m_axi_awlen + 1);
          void'(w_early.pop_front());
        end else begin
          aw_lens.push_back(m_axi_awlen);
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_lens.size() > 0) begin
          if (m_axi_wlast != (w_beat == aw_lens[0])) bad = 1'b1;
          if (m_axi_wlast || w_beat == aw_lens[0]) begin
            void'(aw_lens.pop_front());
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end else if (m_axi_wlast) begin
          w_early.push_back(w_beat + 1);
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      wlast_bad <= bad;
    end
  end

  // Bursts outstanding, from address handshake to last read beat or response
  int unsigned rd_open;
  int unsigned wr_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open <= 0;
      wr_open <= 0;
    end else begin
      rd_open <= rd_open + int'(m_axi_arvalid && m_axi_arready)
          - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      wr_open <= wr_open + int'(m_axi_awvalid && m_axi_awready) - int'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_rd_outst :
  assert property (@(posedge clk) disable iff (!rst_n) rd_open <= RD_OUTST);
  a_wr_outst :
  assert property (@(posedge clk) disable iff (!rst_n) wr_open <= WR_OUTST);

  // Strobes are all set, or all clear in a burst finished after a fatal error
  a_wstrb_whole :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == '1 || m_axi_wstrb == '0);

  // Valid held until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid);
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid);
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid);
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid);
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid);

  // Payload stable while stalled
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=> $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=> $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // Burst shape
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen <= MAX_LEN);
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= MAX_LEN);
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && m_axi_awburst == 2'b01 |-> aw_end <= 14'h1000);
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && m_axi_arburst == 2'b01 |-> ar_end <= 14'h1000);
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_bad);

endmodule
