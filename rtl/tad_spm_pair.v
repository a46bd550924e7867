// One bank pair: request select, RAM input registers and four 72-bit word
// RAMs. Each word of a line has its own RAM, so a write of one 64-bit word
// never needs a read-modify-write of its neighbour.
module tad_spm_pair (
    clk,
    rst_n,
    tad_spm_fill_active,
    tad_spm_fill_line,
    tad_spm_fill_code,
    tad_spm_arb_gnt,
    tad_spm_a_line,
    tad_spm_b_line,
    tad_spm_dma_line,
    tad_spm_wb_line,
    tad_spm_cwb_line,
    tad_spm_scrub_line,
    tad_spm_dma_we,
    tad_spm_dma_bank,
    tad_spm_wb_mask,
    tad_spm_cwb_we,
    tad_spm_scrub_we,
    tad_spm_dma_code,
    tad_spm_wb_code,
    tad_spm_cwb_code,
    tad_spm_scrub_code,
    tad_spm_pair_rdata,
    tad_spm_pair_we_s1,
    tad_spm_pair_line_s1,
    tad_spm_pair_we_s2,
    tad_spm_pair_line_s2
);

  `include "tad_defs.vh"

  localparam LINE_AW = $clog2(TAD_SPM_DEPTH);
  localparam LINE_WORDS = 4;
  localparam REQ_A = 0;
  localparam REQ_WB = 1;
  localparam REQ_B = 2;
  localparam REQ_DMA = 3;
  localparam REQ_CWB = 4;
  localparam REQ_SCRUB = 5;
  localparam REQ_NUM = 6;

  input wire clk;
  input wire rst_n;
  input wire tad_spm_fill_active;
  input wire [LINE_AW-1:0] tad_spm_fill_line;
  input wire [LINE_WORDS*TAD_SPM_CODE-1:0] tad_spm_fill_code;
  input wire [REQ_NUM-1:0] tad_spm_arb_gnt;
  input wire [LINE_AW-1:0] tad_spm_a_line;
  input wire [LINE_AW-1:0] tad_spm_b_line;
  input wire [LINE_AW-1:0] tad_spm_dma_line;
  input wire [LINE_AW-1:0] tad_spm_wb_line;
  input wire [LINE_AW-1:0] tad_spm_cwb_line;
  input wire [LINE_AW-1:0] tad_spm_scrub_line;
  input wire tad_spm_dma_we;
  input wire tad_spm_dma_bank;
  input wire [LINE_WORDS-1:0] tad_spm_wb_mask;
  input wire [LINE_WORDS-1:0] tad_spm_cwb_we;
  input wire [LINE_WORDS-1:0] tad_spm_scrub_we;
  input wire [2*TAD_SPM_CODE-1:0] tad_spm_dma_code;
  input wire [LINE_WORDS*TAD_SPM_CODE-1:0] tad_spm_wb_code;
  input wire [LINE_WORDS*TAD_SPM_CODE-1:0] tad_spm_cwb_code;
  input wire [LINE_WORDS*TAD_SPM_CODE-1:0] tad_spm_scrub_code;
  output wire [LINE_WORDS*TAD_SPM_CODE-1:0] tad_spm_pair_rdata;
  output reg [LINE_WORDS-1:0] tad_spm_pair_we_s1;
  output reg [LINE_AW-1:0] tad_spm_pair_line_s1;
  output reg [LINE_WORDS-1:0] tad_spm_pair_we_s2;
  output reg [LINE_AW-1:0] tad_spm_pair_line_s2;

  wire [LINE_WORDS-1:0] tad_spm_pair_dma_words;
  reg [LINE_WORDS-1:0] tad_spm_pair_ce;
  reg [LINE_WORDS-1:0] tad_spm_pair_we;
  reg [LINE_AW-1:0] tad_spm_pair_line;
  reg [LINE_WORDS*TAD_SPM_CODE-1:0] tad_spm_pair_wdata;
  reg [LINE_WORDS-1:0] tad_spm_pair_ce_s1;
  reg [LINE_WORDS*TAD_SPM_CODE-1:0] tad_spm_pair_wdata_s1;
  integer word;

  assign tad_spm_pair_dma_words = tad_spm_dma_bank ? 4'b1100 : 4'b0011;

  // Request select
  always @(*) begin
    tad_spm_pair_ce = {LINE_WORDS{1'b0}};
    tad_spm_pair_we = {LINE_WORDS{1'b0}};
    tad_spm_pair_line = tad_spm_cwb_line;
    tad_spm_pair_wdata = tad_spm_cwb_code;
    if (tad_spm_fill_active) begin
      tad_spm_pair_ce = {LINE_WORDS{1'b1}};
      tad_spm_pair_we = {LINE_WORDS{1'b1}};
      tad_spm_pair_line = tad_spm_fill_line;
      tad_spm_pair_wdata = tad_spm_fill_code;
    end else if (tad_spm_arb_gnt[REQ_A]) begin
      tad_spm_pair_ce   = {LINE_WORDS{1'b1}};
      tad_spm_pair_line = tad_spm_a_line;
    end else if (tad_spm_arb_gnt[REQ_B]) begin
      tad_spm_pair_ce   = {LINE_WORDS{1'b1}};
      tad_spm_pair_line = tad_spm_b_line;
    end else if (tad_spm_arb_gnt[REQ_DMA]) begin
      tad_spm_pair_ce = tad_spm_pair_dma_words;
      tad_spm_pair_we = tad_spm_dma_we ? tad_spm_pair_dma_words : {LINE_WORDS{1'b0}};
      tad_spm_pair_line = tad_spm_dma_line;
      tad_spm_pair_wdata = {2{tad_spm_dma_code}};
    end else if (tad_spm_arb_gnt[REQ_WB]) begin
      tad_spm_pair_ce = tad_spm_wb_mask;
      tad_spm_pair_we = tad_spm_wb_mask;
      tad_spm_pair_line = tad_spm_wb_line;
      tad_spm_pair_wdata = tad_spm_wb_code;
    end else if (tad_spm_arb_gnt[REQ_CWB]) begin
      tad_spm_pair_ce = tad_spm_cwb_we;
      tad_spm_pair_we = tad_spm_cwb_we;
    end else if (tad_spm_arb_gnt[REQ_SCRUB]) begin
      tad_spm_pair_ce = (|tad_spm_scrub_we) ? tad_spm_scrub_we : {LINE_WORDS{1'b1}};
      tad_spm_pair_we = tad_spm_scrub_we;
      tad_spm_pair_line = tad_spm_scrub_line;
      tad_spm_pair_wdata = tad_spm_scrub_code;
    end
  end

  // RAM input registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_pair_ce_s1 <= {LINE_WORDS{1'b0}};
      tad_spm_pair_we_s1 <= {LINE_WORDS{1'b0}};
      tad_spm_pair_we_s2 <= {LINE_WORDS{1'b0}};
    end else begin
      tad_spm_pair_ce_s1 <= tad_spm_pair_ce;
      tad_spm_pair_we_s1 <= tad_spm_pair_we;
      tad_spm_pair_we_s2 <= tad_spm_pair_we_s1;
    end
  end

  always @(posedge clk) begin
    if (|tad_spm_pair_ce) begin
      tad_spm_pair_line_s1 <= tad_spm_pair_line;
    end
    for (word = 0; word < LINE_WORDS; word = word + 1) begin
      if (tad_spm_pair_we[word]) begin
        tad_spm_pair_wdata_s1[word*TAD_SPM_CODE+:TAD_SPM_CODE] <=
            tad_spm_pair_wdata[word*TAD_SPM_CODE+:TAD_SPM_CODE];
      end
    end
    tad_spm_pair_line_s2 <= tad_spm_pair_line_s1;
  end

  // Word RAMs
  // Each RAM gets an address register of its own. The macro address pins of
  // one word load its net heavily, and the cancel and scrub compares that
  // read tad_spm_pair_line_s1 must not hang on that slow net.
  genvar ram;
  generate
    for (ram = 0; ram < LINE_WORDS; ram = ram + 1) begin : g_ram
      reg [LINE_AW-1:0] tad_spm_pair_addr_s1;

      always @(posedge clk) begin
        if (|tad_spm_pair_ce) begin
          tad_spm_pair_addr_s1 <= tad_spm_pair_line;
        end
      end

      tad_ram_sp #(
          .DEPTH(TAD_SPM_DEPTH),
          .WIDTH(TAD_SPM_CODE)
      ) u_ram (
          .clk          (clk),
          .tad_ram_ce   (tad_spm_pair_ce_s1[ram]),
          .tad_ram_we   (tad_spm_pair_we_s1[ram]),
          .tad_ram_addr (tad_spm_pair_addr_s1),
          .tad_ram_wdata(tad_spm_pair_wdata_s1[ram*TAD_SPM_CODE+:TAD_SPM_CODE]),
          .tad_ram_rdata(tad_spm_pair_rdata[ram*TAD_SPM_CODE+:TAD_SPM_CODE])
      );
    end
  endgenerate

endmodule
