// AXI4-Lite host model
`timescale 1ns / 1ps

module tad_axil_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  int unsigned timeout_cycles = 10000;
  int unsigned errors = 0;
  longint unsigned write_done_cycle;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    awaddr  = '0;
    awprot  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arprot  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  // Reset drops every request, as the host is reset with the engine
  always @(negedge rst_n) begin
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
  end

  // Outputs change just after a rising edge; inputs are sampled at the
  // falling edge, so a handshake seen there completes at the next rising edge.
  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hf);
    int unsigned waited = 0;
    bit aw_hit;
    bit w_hit;
    @(posedge clk);
    #0.1;
    awaddr  = addr;
    awprot  = 3'b000;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = strb;
    wvalid  = 1'b1;
    bready  = 1'b1;
    while (awvalid || wvalid) begin
      @(negedge clk);
      aw_hit = awvalid && awready;
      w_hit  = wvalid && wready;
      @(posedge clk);
      if (aw_hit && w_hit || aw_hit && !wvalid || w_hit && !awvalid) write_done_cycle = cycle;
      #0.1;
      if (aw_hit) awvalid = 1'b0;
      if (w_hit) wvalid = 1'b0;
      if (++waited > timeout_cycles) begin
        $display("ERROR: axil write %03h: no handshake", addr);
        errors++;
        awvalid = 1'b0;
        wvalid  = 1'b0;
        bready  = 1'b0;
        return;
      end
    end
    waited = 0;
    forever begin
      @(negedge clk);
      if (bvalid) break;
      if (++waited > timeout_cycles) begin
        $display("ERROR: axil write %03h: no response", addr);
        errors++;
        bready = 1'b0;
        return;
      end
    end
    if (bresp != 2'b00) begin
      $display("ERROR: axil write %03h: response %0d", addr, bresp);
      errors++;
    end
    @(posedge clk);
    #0.1;
    bready = 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    int unsigned edges;
    @(posedge clk);
    #0.1;
    read_now(addr, data, edges);
  endtask

  // Presents the read at once; edges counts the rising edges up to the
  // address handshake.
  task automatic read_now(input logic [11:0] addr, output logic [31:0] data,
                          output int unsigned edges);
    bit hit;
    int unsigned waited = 0;
    araddr  = addr;
    arprot  = 3'b000;
    arvalid = 1'b1;
    rready  = 1'b1;
    edges   = 0;
    data    = '0;
    do begin
      @(negedge clk);
      hit = arready;
      @(posedge clk);
      edges++;
      if (edges > timeout_cycles) begin
        $display("ERROR: axil read %03h: no handshake", addr);
        errors++;
        #0.1;
        arvalid = 1'b0;
        rready  = 1'b0;
        return;
      end
    end while (!hit);
    #0.1;
    arvalid = 1'b0;
    forever begin
      @(negedge clk);
      if (rvalid) break;
      if (++waited > timeout_cycles) begin
        $display("ERROR: axil read %03h: no data", addr);
        errors++;
        rready = 1'b0;
        return;
      end
    end
    data = rdata;
    if (rresp != 2'b00) begin
      $display("ERROR: axil read %03h: response %0d", addr, rresp);
      errors++;
    end
    @(posedge clk);
    #0.1;
    rready = 1'b0;
  endtask

endmodule
