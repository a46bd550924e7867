// Performance and safety counter bank with a registered read port
module tad_csr_cnt (
    clk,
    rst_n,
    tad_csr_cnt_event,
    tad_csr_cnt_scrub_ce_count,
    tad_csr_cnt_scrub_ue_count,
    tad_csr_cnt_clear,
    tad_csr_cnt_rd_en,
    tad_csr_cnt_rd_index,
    tad_csr_cnt_rd_lo,
    tad_csr_cnt_rd_hi
);

  `include "tad_defs.vh"
  `include "tad_csr.vh"

  localparam INDEX_BITS = $clog2(TAD_CNT_NUM);
  localparam AMOUNT_BITS = 3;

  input wire clk;
  input wire rst_n;
  input wire [TAD_CNT_NUM-1:0] tad_csr_cnt_event;
  input wire [AMOUNT_BITS-1:0] tad_csr_cnt_scrub_ce_count;
  input wire [AMOUNT_BITS-1:0] tad_csr_cnt_scrub_ue_count;
  input wire tad_csr_cnt_clear;
  input wire tad_csr_cnt_rd_en;
  input wire [INDEX_BITS-1:0] tad_csr_cnt_rd_index;
  output wire [31:0] tad_csr_cnt_rd_lo;
  output wire [31:0] tad_csr_cnt_rd_hi;

  reg [TAD_CNT_NUM-1:0] tad_csr_cnt_event_s1;
  reg [AMOUNT_BITS-1:0] tad_csr_cnt_scrub_ce_s1;
  reg [AMOUNT_BITS-1:0] tad_csr_cnt_scrub_ue_s1;
  wire [63:0] tad_csr_cnt_value[0:(1<<INDEX_BITS)-1];
  reg [63:0] tad_csr_cnt_rd_s2;

  // Event inputs registered next to the bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_cnt_event_s1 <= {TAD_CNT_NUM{1'b0}};
      tad_csr_cnt_scrub_ce_s1 <= {AMOUNT_BITS{1'b0}};
      tad_csr_cnt_scrub_ue_s1 <= {AMOUNT_BITS{1'b0}};
    end else begin
      tad_csr_cnt_event_s1 <= tad_csr_cnt_event;
      tad_csr_cnt_scrub_ce_s1 <= tad_csr_cnt_scrub_ce_count;
      tad_csr_cnt_scrub_ue_s1 <= tad_csr_cnt_scrub_ue_count;
    end
  end

  // Counters, clear wins over an event
  // Each counter is kept as two 32-bit halves so that no carry runs through
  // all 64 bits in one cycle. A flag registered with the low half says that
  // the next step wraps it, and the high half steps in that same cycle, so
  // both halves always read as one value.
  genvar index;
  generate
    for (index = 0; index < TAD_CNT_NUM; index = index + 1) begin : g_counter
      if (index == TAD_CNT_SCRUB_CE || index == TAD_CNT_SCRUB_UE) begin : g_amount
        // These add the number of words of one scrub read, 0 to 4. The flag
        // says that the low half is within 4 of wrapping, and then the two
        // low bits plus the amount tell whether this step wraps it.
        wire [AMOUNT_BITS-1:0] tad_csr_cnt_amount;
        wire tad_csr_cnt_low_carry;
        reg [31:0] tad_csr_cnt_low;
        reg [31:0] tad_csr_cnt_high;
        reg tad_csr_cnt_low_top;

        assign tad_csr_cnt_amount = (index == TAD_CNT_SCRUB_CE) ? tad_csr_cnt_scrub_ce_s1 :
            tad_csr_cnt_scrub_ue_s1;
        assign tad_csr_cnt_low_carry = ({1'b0, tad_csr_cnt_low[1:0]} + tad_csr_cnt_amount) > 3'd3;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tad_csr_cnt_low <= 32'd0;
            tad_csr_cnt_high <= 32'd0;
            tad_csr_cnt_low_top <= 1'b0;
          end else if (tad_csr_cnt_clear) begin
            tad_csr_cnt_low <= 32'd0;
            tad_csr_cnt_high <= 32'd0;
            tad_csr_cnt_low_top <= 1'b0;
          end else if (tad_csr_cnt_event_s1[index]) begin
            tad_csr_cnt_low <= tad_csr_cnt_low + {{(32 - AMOUNT_BITS) {1'b0}}, tad_csr_cnt_amount};
            tad_csr_cnt_low_top <= tad_csr_cnt_low_carry ?
                (&tad_csr_cnt_low[31:3] && !tad_csr_cnt_low[2]) : (&tad_csr_cnt_low[31:2]);
            if (tad_csr_cnt_low_top && tad_csr_cnt_low_carry) begin
              tad_csr_cnt_high <= tad_csr_cnt_high + 32'd1;
            end
          end
        end

        assign tad_csr_cnt_value[index] = {tad_csr_cnt_high, tad_csr_cnt_low};
      end else begin : g_step
        localparam [31:0] STEP = (index == TAD_CNT_DMA_RD_BYTES || index == TAD_CNT_DMA_WR_BYTES) ?
          32'd16 : 32'd1;
        localparam [31:0] LOW_LAST = 32'd0 - STEP;

        reg [31:0] tad_csr_cnt_low;
        reg [31:0] tad_csr_cnt_high;
        reg tad_csr_cnt_low_last;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tad_csr_cnt_low <= 32'd0;
            tad_csr_cnt_high <= 32'd0;
            tad_csr_cnt_low_last <= 1'b0;
          end else if (tad_csr_cnt_clear) begin
            tad_csr_cnt_low <= 32'd0;
            tad_csr_cnt_high <= 32'd0;
            tad_csr_cnt_low_last <= 1'b0;
          end else if (tad_csr_cnt_event_s1[index]) begin
            tad_csr_cnt_low <= tad_csr_cnt_low + STEP;
            tad_csr_cnt_low_last <= (tad_csr_cnt_low == LOW_LAST - STEP);
            if (tad_csr_cnt_low_last) begin
              tad_csr_cnt_high <= tad_csr_cnt_high + 32'd1;
            end
          end
        end

        assign tad_csr_cnt_value[index] = {tad_csr_cnt_high, tad_csr_cnt_low};
      end
    end

    // Indices past the last counter read zero
    for (index = TAD_CNT_NUM; index < (1 << INDEX_BITS); index = index + 1) begin : g_spare
      assign tad_csr_cnt_value[index] = 64'd0;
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
