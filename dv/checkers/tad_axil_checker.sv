// AXI4-Lite slave checks on s_axil, bound from outside the design
module tad_axil_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready
);

  // Rising edges since rst_n rose, saturating
  logic [1:0] since_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  // One access in flight per side
  logic aw_taken, w_taken, ar_taken;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken  <= 1'b0;
      ar_taken <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        aw_taken <= 1'b0;
        w_taken  <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) aw_taken <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) w_taken <= 1'b1;
      end
      if (s_axil_rvalid && s_axil_rready) ar_taken <= 1'b0;
      else if (s_axil_arvalid && s_axil_arready) ar_taken <= 1'b1;
    end
  end

  // Set by the first rising edge of a reset, cleared as rst_n rises
  logic in_reset;
  always @(posedge clk or posedge rst_n) begin
    if (rst_n) in_reset <= 1'b0;
    else in_reset <= 1'b1;
  end

  // Nothing accepted or answered while the synchronized reset is asserted.
  // The first edge of a reset is not checked: a flop whose reset net does not
  // toggle (a random start) is only cleared there in simulation.
  a_reset_quiet :
  assert property (@(posedge clk) in_reset || rst_n && since_reset < 2'd2 |->
                   !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid);

  // Responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
                   s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  // Every access answered OKAY, and only after its request
  a_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00);
  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00);
  a_b_after :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_taken && w_taken);
  a_r_after :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_taken);
  a_aw_single :
  assert property (@(posedge clk) disable iff (!rst_n) aw_taken && !(s_axil_bvalid && s_axil_bready) |->
                   !(s_axil_awvalid && s_axil_awready));
  a_ar_single :
  assert property (@(posedge clk) disable iff (!rst_n) ar_taken && !(s_axil_rvalid && s_axil_rready) |->
                   !(s_axil_arvalid && s_axil_arready));

endmodule
