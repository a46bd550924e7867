// Performance and safety counter bank with a registered read port
module tad_csr_cnt (
    clk,
    rst_n,
    tad_csr_cnt_event,
    tad_csr_cnt_clear,
    tad_csr_cnt_rd_en,
    tad_csr_cnt_rd_index,
    tad_csr_cnt_rd_lo,
    tad_csr_cnt_rd_hi
);

  `include "tad_defs.vh"
  `include "tad_csr.vh"

  localparam INDEX_BITS = $clog2(TAD_CNT_NUM);

  input wire clk;
  input wire rst_n;
  input wire [TAD_CNT_NUM-1:0] tad_csr_cnt_event;
  input wire tad_csr_cnt_clear;
  input wire tad_csr_cnt_rd_en;
  input wire [INDEX_BITS-1:0] tad_csr_cnt_rd_index;
  output wire [31:0] tad_csr_cnt_rd_lo;
  output wire [31:0] tad_csr_cnt_rd_hi;

  reg [TAD_CNT_NUM-1:0] tad_csr_cnt_event_s1;
  reg [63:0] tad_csr_cnt_value[0:TAD_CNT_NUM-1];
  reg [63:0] tad_csr_cnt_rd_s2;

  // Event inputs registered next to the bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_cnt_event_s1 <= {TAD_CNT_NUM{1'b0}};
    end else begin
      tad_csr_cnt_event_s1 <= tad_csr_cnt_event;
    end
  end

  // Counters, clear wins over an event
  genvar index;
  generate
    for (index = 0; index < TAD_CNT_NUM; index = index + 1) begin : g_counter
      localparam [63:0] STEP = (index == TAD_CNT_DMA_RD_BYTES || index == TAD_CNT_DMA_WR_BYTES) ?
          64'd16 : 64'd1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tad_csr_cnt_value[index] <= 64'd0;
        end else if (tad_csr_cnt_clear) begin
          tad_csr_cnt_value[index] <= 64'd0;
        end else if (tad_csr_cnt_event_s1[index]) begin
          tad_csr_cnt_value[index] <= tad_csr_cnt_value[index] + STEP;
        end
      end
    end
  endgenerate

  // Read port: both halves of one counter from the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_cnt_rd_s2 <= 64'd0;
    end else if (tad_csr_cnt_rd_en) begin
      tad_csr_cnt_rd_s2 <= tad_csr_cnt_value[tad_csr_cnt_rd_index];
    end
  end

  assign tad_csr_cnt_rd_lo = tad_csr_cnt_rd_s2[31:0];
  assign tad_csr_cnt_rd_hi = tad_csr_cnt_rd_s2[63:32];

endmodule
