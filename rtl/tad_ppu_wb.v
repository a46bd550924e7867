// Output buffer and write-back of the post-processor. The buffer is split
// into one bank per entry of an INT32 row, entry e in bank e mod banks, so
// a row of several entries is written in one cycle. Entries leave in order
// through a two-entry prefetch queue that keeps one write-back per cycle
// across the RAM read latency.
module tad_ppu_wb (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_ppu_wr_valid_s7,
    tad_ppu_wr_count_s7,
    tad_ppu_wr_data_s7,
    tad_ppu_wr_res_s7,
    tad_ppu_wr_mask_s7,
    tad_ppu_wr_addr_s7,
    tad_ppu_wr_cdone_s7,
    tad_ppu_wb_req,
    tad_ppu_wb_addr,
    tad_ppu_wb_data,
    tad_ppu_wb_res,
    tad_ppu_wb_mask,
    tad_spm_wb_gnt,
    tad_ppu_credit,
    tad_ppu_c_done,
    tad_ppu_wb_empty
);

  `include "tad_defs.vh"

  // The lockstep copy sets both widths to 1 and ties the fields to zero, so
  // its buffer holds only the control fields and fits in flops.
  parameter ROW_DATA_BITS = 256;
  parameter ROW_RES_BITS = 16;

  localparam BANKS = TAD_CHANNELS / 8;
  localparam BANK_BITS = $clog2(BANKS);
  localparam BANK_DEPTH = TAD_OBUF_DEPTH / BANKS;
  localparam BANK_AW = TAD_OBUF_AW - BANK_BITS;

  // entry fields
  localparam DATA_LSB = 0;
  localparam RES_LSB = DATA_LSB + ROW_DATA_BITS;
  localparam MASK_LSB = RES_LSB + ROW_RES_BITS;
  localparam ADDR_LSB = MASK_LSB + 4;
  localparam CDONE_LSB = ADDR_LSB + TAD_SPM_ROW_AW;
  localparam ENTRY_BITS = CDONE_LSB + 1;

  localparam QUEUE_DEPTH = 2;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire tad_ppu_wr_valid_s7;
  input wire [BANK_BITS:0] tad_ppu_wr_count_s7;
  input wire [BANKS*ROW_DATA_BITS-1:0] tad_ppu_wr_data_s7;
  input wire [BANKS*ROW_RES_BITS-1:0] tad_ppu_wr_res_s7;
  input wire [3:0] tad_ppu_wr_mask_s7;
  input wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wr_addr_s7;
  input wire tad_ppu_wr_cdone_s7;
  output wire tad_ppu_wb_req;
  output wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wb_addr;
  output wire [ROW_DATA_BITS-1:0] tad_ppu_wb_data;
  output wire [ROW_RES_BITS-1:0] tad_ppu_wb_res;
  output wire [3:0] tad_ppu_wb_mask;
  input wire tad_spm_wb_gnt;
  output wire tad_ppu_credit;
  output wire tad_ppu_c_done;
  output wire tad_ppu_wb_empty;

  // pointers and fill level
  reg [TAD_OBUF_AW-1:0] tad_ppu_wb_wr_ptr;
  reg [TAD_OBUF_AW-1:0] tad_ppu_wb_rd_ptr;
  reg [TAD_OBUF_AW:0] tad_ppu_wb_count;
  reg [1:0] tad_ppu_wb_queue_count;
  reg tad_ppu_wb_inflight;
  reg [BANK_BITS-1:0] tad_ppu_wb_rd_bank_q;
  wire tad_ppu_wb_pop;
  wire tad_ppu_wb_rd_en;
  wire [TAD_OBUF_AW:0] tad_ppu_wb_wr_add;

  assign tad_ppu_wb_pop = (tad_ppu_wb_queue_count != 2'd0) && tad_spm_wb_gnt;

  // Issue a read only when the queue will have room for it next cycle,
  // counting the read already in flight and the entry granted now.
  assign tad_ppu_wb_rd_en = (tad_ppu_wb_count != {(TAD_OBUF_AW + 1) {1'b0}})
      && (({1'b0, tad_ppu_wb_queue_count} + {2'b00, tad_ppu_wb_inflight})
          < (QUEUE_DEPTH + {2'b00, tad_ppu_wb_pop}));

  assign tad_ppu_wb_wr_add = tad_ppu_wr_valid_s7
      ? {{(TAD_OBUF_AW - BANK_BITS) {1'b0}}, tad_ppu_wr_count_s7} : {(TAD_OBUF_AW + 1) {1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_wb_wr_ptr <= {TAD_OBUF_AW{1'b0}};
      tad_ppu_wb_rd_ptr <= {TAD_OBUF_AW{1'b0}};
      tad_ppu_wb_count <= {(TAD_OBUF_AW + 1) {1'b0}};
      tad_ppu_wb_inflight <= 1'b0;
      tad_ppu_wb_rd_bank_q <= {BANK_BITS{1'b0}};
    end else if (tad_cmd_flush) begin
      tad_ppu_wb_wr_ptr <= {TAD_OBUF_AW{1'b0}};
      tad_ppu_wb_rd_ptr <= {TAD_OBUF_AW{1'b0}};
      tad_ppu_wb_count <= {(TAD_OBUF_AW + 1) {1'b0}};
      tad_ppu_wb_inflight <= 1'b0;
    end else begin
      tad_ppu_wb_wr_ptr <= tad_ppu_wb_wr_ptr + tad_ppu_wb_wr_add[TAD_OBUF_AW-1:0];
      tad_ppu_wb_count <= tad_ppu_wb_count + tad_ppu_wb_wr_add - {{TAD_OBUF_AW{1'b0}}, tad_ppu_wb_rd_en};
      tad_ppu_wb_inflight <= tad_ppu_wb_rd_en;
      if (tad_ppu_wb_rd_en) begin
        tad_ppu_wb_rd_ptr <= tad_ppu_wb_rd_ptr + {{(TAD_OBUF_AW - 1) {1'b0}}, 1'b1};
        tad_ppu_wb_rd_bank_q <= tad_ppu_wb_rd_ptr[BANK_BITS-1:0];
      end
    end
  end

  // banks
  wire [ENTRY_BITS-1:0] tad_ppu_wb_rd_entry[0:BANKS-1];

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_BITS-1:0] BANK = b;
      wire [BANK_BITS-1:0] tad_ppu_wb_slot;
      wire [BANK_AW-1:0] tad_ppu_wb_line;
      wire [BANK_BITS:0] tad_ppu_wb_wrap;
      wire [ENTRY_BITS-1:0] tad_ppu_wb_entry;
      wire tad_ppu_wb_bank_wr;

      // entry of the row that lands in this bank
      assign tad_ppu_wb_slot = BANK - tad_ppu_wb_wr_ptr[BANK_BITS-1:0];
      assign tad_ppu_wb_wrap = {1'b0, tad_ppu_wb_wr_ptr[BANK_BITS-1:0]} + {1'b0, tad_ppu_wb_slot};
      assign tad_ppu_wb_line = tad_ppu_wb_wr_ptr[TAD_OBUF_AW-1:BANK_BITS]
          + {{(BANK_AW - 1) {1'b0}}, tad_ppu_wb_wrap[BANK_BITS]};
      assign tad_ppu_wb_bank_wr = tad_ppu_wr_valid_s7 && ({1'b0, tad_ppu_wb_slot} < tad_ppu_wr_count_s7);
      assign tad_ppu_wb_entry = {
        tad_ppu_wr_cdone_s7 && ({1'b0, tad_ppu_wb_slot} == tad_ppu_wr_count_s7 - 1'b1),
        tad_ppu_wr_addr_s7 + {{(TAD_SPM_ROW_AW - BANK_BITS) {1'b0}}, tad_ppu_wb_slot},
        tad_ppu_wr_mask_s7,
        tad_ppu_wr_res_s7[tad_ppu_wb_slot*ROW_RES_BITS+:ROW_RES_BITS],
        tad_ppu_wr_data_s7[tad_ppu_wb_slot*ROW_DATA_BITS+:ROW_DATA_BITS]
      };

      tad_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(ENTRY_BITS)
      ) u_ram (
          .clk            (clk),
          .tad_ram_wr_en  (tad_ppu_wb_bank_wr),
          .tad_ram_wr_addr(tad_ppu_wb_line),
          .tad_ram_wr_data(tad_ppu_wb_entry),
          .tad_ram_rd_en  (tad_ppu_wb_rd_en && (tad_ppu_wb_rd_ptr[BANK_BITS-1:0] == BANK)),
          .tad_ram_rd_addr(tad_ppu_wb_rd_ptr[TAD_OBUF_AW-1:BANK_BITS]),
          .tad_ram_rd_data(tad_ppu_wb_rd_entry[b])
      );
    end
  endgenerate

  // prefetch queue, head first
  wire [ENTRY_BITS-1:0] tad_ppu_wb_arrive;
  reg  [ENTRY_BITS-1:0] tad_ppu_wb_head;
  reg  [ENTRY_BITS-1:0] tad_ppu_wb_next;

  assign tad_ppu_wb_arrive = tad_ppu_wb_rd_entry[tad_ppu_wb_rd_bank_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_wb_queue_count <= 2'd0;
    end else if (tad_cmd_flush) begin
      tad_ppu_wb_queue_count <= 2'd0;
    end else begin
      tad_ppu_wb_queue_count <= tad_ppu_wb_queue_count + {1'b0, tad_ppu_wb_inflight} - {1'b0, tad_ppu_wb_pop};
    end
  end

  always @(posedge clk) begin
    case ({
      tad_ppu_wb_inflight, tad_ppu_wb_pop
    })
      2'b01: begin
        tad_ppu_wb_head <= tad_ppu_wb_next;
      end
      2'b10: begin
        if (tad_ppu_wb_queue_count == 2'd0) begin
          tad_ppu_wb_head <= tad_ppu_wb_arrive;
        end else begin
          tad_ppu_wb_next <= tad_ppu_wb_arrive;
        end
      end
      2'b11: begin
        if (tad_ppu_wb_queue_count == 2'd1) begin
          tad_ppu_wb_head <= tad_ppu_wb_arrive;
        end else begin
          tad_ppu_wb_head <= tad_ppu_wb_next;
          tad_ppu_wb_next <= tad_ppu_wb_arrive;
        end
      end
      default: begin
      end
    endcase
  end

  assign tad_ppu_wb_req  = tad_ppu_wb_queue_count != 2'd0;
  assign tad_ppu_wb_data = tad_ppu_wb_head[DATA_LSB+:ROW_DATA_BITS];
  assign tad_ppu_wb_res  = tad_ppu_wb_head[RES_LSB+:ROW_RES_BITS];
  assign tad_ppu_wb_mask = tad_ppu_wb_head[MASK_LSB+:4];
  assign tad_ppu_wb_addr = tad_ppu_wb_head[ADDR_LSB+:TAD_SPM_ROW_AW];

  // A grant in the flush cycle returns no credit, because the issuer resets
  // its count on flush and a late credit would raise it past the depth.
  reg tad_ppu_wb_credit_q;
  reg tad_ppu_wb_c_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_wb_credit_q <= 1'b0;
      tad_ppu_wb_c_done_q <= 1'b0;
    end else begin
      tad_ppu_wb_credit_q <= tad_ppu_wb_pop && !tad_cmd_flush;
      tad_ppu_wb_c_done_q <= tad_ppu_wb_pop && !tad_cmd_flush && tad_ppu_wb_head[CDONE_LSB];
    end
  end

  assign tad_ppu_credit = tad_ppu_wb_credit_q;
  assign tad_ppu_c_done = tad_ppu_wb_c_done_q;
  assign tad_ppu_wb_empty = (tad_ppu_wb_count == {(TAD_OBUF_AW + 1) {1'b0}})
      && (tad_ppu_wb_queue_count == 2'd0) && !tad_ppu_wb_inflight;

endmodule
