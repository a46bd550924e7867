// A read return and prefetch FIFO. Reads and padding entries enter a delay
// line as they leave the request slot, so both reach the FIFO in the order
// they were generated. Transport residues are checked before masking and
// regenerated after it.
module tad_opf_aret (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_cmd_cfg_afmt,
    tad_cmd_cfg_padv,
    tad_opf_agen_reserve,
    tad_opf_aret_space,
    tad_opf_agen_alloc,
    tad_opf_agen_alloc_pad,
    tad_opf_agen_alloc_nibbles,
    tad_opf_agen_alloc_release,
    tad_spm_a_rvalid,
    tad_spm_a_rdata,
    tad_spm_a_rres,
    tad_opf_aret_pop,
    tad_opf_aret_ready,
    tad_opf_aret_head,
    tad_opf_aret_head_res,
    tad_opf_aret_release,
    tad_opf_aret_alarm,
    tad_opf_aret_busy
);

  `include "tad_defs.vh"

  localparam DEPTH = 16;
  localparam PTR_BITS = 4;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire [3:0] tad_cmd_cfg_afmt;
  input wire [7:0] tad_cmd_cfg_padv;
  input wire tad_opf_agen_reserve;
  output wire tad_opf_aret_space;
  input wire tad_opf_agen_alloc;
  input wire tad_opf_agen_alloc_pad;
  input wire [6:0] tad_opf_agen_alloc_nibbles;
  input wire tad_opf_agen_alloc_release;
  input wire tad_spm_a_rvalid;
  input wire [255:0] tad_spm_a_rdata;
  input wire [15:0] tad_spm_a_rres;
  input wire tad_opf_aret_pop;
  output reg tad_opf_aret_ready;
  output wire [TAD_ROW_BITS-1:0] tad_opf_aret_head;
  output wire [15:0] tad_opf_aret_head_res;
  output reg tad_opf_aret_release;
  output reg tad_opf_aret_alarm;
  output wire tad_opf_aret_busy;

  // Delay line matching the read latency
  reg [TAD_SPM_RD_LAT-1:0] tad_opf_aret_tag_valid;
  reg [TAD_SPM_RD_LAT-1:0] tad_opf_aret_tag_pad;
  reg [TAD_SPM_RD_LAT-1:0] tad_opf_aret_tag_release;
  reg [7*TAD_SPM_RD_LAT-1:0] tad_opf_aret_tag_nibbles;

  // Return register
  reg tad_opf_aret_valid_s1;
  reg tad_opf_aret_unexpected;
  reg tad_opf_aret_check_s1;
  reg tad_opf_aret_release_s1;
  reg [6:0] tad_opf_aret_nibbles_s1;
  reg [255:0] tad_opf_aret_data_s1;
  reg [15:0] tad_opf_aret_res_s1;

  // FIFO
  reg [TAD_ROW_BITS-1:0] tad_opf_aret_mem[0:DEPTH-1];
  reg [15:0] tad_opf_aret_mem_res[0:DEPTH-1];
  reg [PTR_BITS-1:0] tad_opf_aret_wptr;
  reg [PTR_BITS-1:0] tad_opf_aret_rptr;
  reg [PTR_BITS:0] tad_opf_aret_count;
  reg [PTR_BITS:0] tad_opf_aret_reserved;

  wire [255:0] tad_opf_aret_pattern;
  wire [255:0] tad_opf_aret_mask;
  wire [255:0] tad_opf_aret_masked;
  wire [15:0] tad_opf_aret_raw_res;
  wire [15:0] tad_opf_aret_masked_res;
  wire [PTR_BITS:0] tad_opf_aret_count_next;
  wire tad_opf_aret_mismatch;

  // Padding pattern. Float jobs pad with +0 and ignore the pad value.
  assign tad_opf_aret_pattern = (tad_cmd_cfg_afmt == TAD_FMT_INT4) ? {64{tad_cmd_cfg_padv[3:0]}}
      : (tad_cmd_cfg_afmt == TAD_FMT_INT8) ? {32{tad_cmd_cfg_padv}} : 256'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_aret_tag_valid <= {TAD_SPM_RD_LAT{1'b0}};
      tad_opf_aret_valid_s1 <= 1'b0;
      tad_opf_aret_unexpected <= 1'b0;
      tad_opf_aret_release <= 1'b0;
      tad_opf_aret_alarm <= 1'b0;
    end else begin
      if (tad_cmd_flush) tad_opf_aret_tag_valid <= {TAD_SPM_RD_LAT{1'b0}};
      else
        tad_opf_aret_tag_valid <= {tad_opf_aret_tag_valid[TAD_SPM_RD_LAT-2:0], tad_opf_agen_alloc};
      tad_opf_aret_valid_s1 <= tad_opf_aret_tag_valid[TAD_SPM_RD_LAT-1] && !tad_cmd_flush;
      // Read data must return exactly where the delay line expects it
      tad_opf_aret_unexpected <= tad_opf_aret_tag_valid[TAD_SPM_RD_LAT-1]
          && (tad_spm_a_rvalid == tad_opf_aret_tag_pad[TAD_SPM_RD_LAT-1]);
      tad_opf_aret_release <= tad_opf_aret_valid_s1 && tad_opf_aret_release_s1 && !tad_cmd_flush;
      tad_opf_aret_alarm <= (tad_opf_aret_valid_s1 && tad_opf_aret_check_s1 && tad_opf_aret_mismatch)
          || tad_opf_aret_unexpected;
    end
  end

  always @(posedge clk) begin
    tad_opf_aret_tag_pad <= {tad_opf_aret_tag_pad[TAD_SPM_RD_LAT-2:0], tad_opf_agen_alloc_pad};
    tad_opf_aret_tag_release <= {
      tad_opf_aret_tag_release[TAD_SPM_RD_LAT-2:0], tad_opf_agen_alloc_release
    };
    tad_opf_aret_tag_nibbles <= {
      tad_opf_aret_tag_nibbles[7*TAD_SPM_RD_LAT-8:0], tad_opf_agen_alloc_nibbles
    };
    tad_opf_aret_check_s1 <= !tad_opf_aret_tag_pad[TAD_SPM_RD_LAT-1];
    tad_opf_aret_release_s1 <= tad_opf_aret_tag_release[TAD_SPM_RD_LAT-1];
    tad_opf_aret_nibbles_s1 <= tad_opf_aret_tag_nibbles[7*TAD_SPM_RD_LAT-1-:7];
    tad_opf_aret_data_s1 <= tad_opf_aret_tag_pad[TAD_SPM_RD_LAT-1] ? tad_opf_aret_pattern
        : tad_spm_a_rdata;
    tad_opf_aret_res_s1 <= tad_spm_a_rres;
  end

  // Check, mask, regenerate
  tad_opf_rowmask u_mask (
      .tad_opf_rowmask_nibbles(tad_opf_aret_nibbles_s1),
      .tad_opf_rowmask_bits   (tad_opf_aret_mask)
  );

  assign tad_opf_aret_masked = tad_opf_aret_data_s1 & tad_opf_aret_mask;

  genvar w;
  generate
    for (w = 0; w < TAD_ROW_WORDS; w = w + 1) begin : g_word
      tad_res_gen u_raw (
          .tad_res_word   (tad_opf_aret_data_s1[32*w+:32]),
          .tad_res_gen_res(tad_opf_aret_raw_res[2*w+:2])
      );
      tad_res_gen u_masked (
          .tad_res_word   (tad_opf_aret_masked[32*w+:32]),
          .tad_res_gen_res(tad_opf_aret_masked_res[2*w+:2])
      );
    end
  endgenerate

  assign tad_opf_aret_mismatch = (tad_opf_aret_raw_res != tad_opf_aret_res_s1);

  // Space counts every entry from the slot load to the pop
  assign tad_opf_aret_space = (tad_opf_aret_reserved < DEPTH);
  assign tad_opf_aret_count_next = tad_opf_aret_count + {{PTR_BITS{1'b0}}, tad_opf_aret_valid_s1}
      - {{PTR_BITS{1'b0}}, tad_opf_aret_pop};
  assign tad_opf_aret_head = tad_opf_aret_mem[tad_opf_aret_rptr];
  assign tad_opf_aret_head_res = tad_opf_aret_mem_res[tad_opf_aret_rptr];
  assign tad_opf_aret_busy = (|tad_opf_aret_tag_valid) || tad_opf_aret_valid_s1
      || (tad_opf_aret_count != {(PTR_BITS + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_aret_wptr <= {PTR_BITS{1'b0}};
      tad_opf_aret_rptr <= {PTR_BITS{1'b0}};
      tad_opf_aret_count <= {(PTR_BITS + 1) {1'b0}};
      tad_opf_aret_reserved <= {(PTR_BITS + 1) {1'b0}};
      tad_opf_aret_ready <= 1'b0;
    end else if (tad_cmd_flush) begin
      tad_opf_aret_wptr <= {PTR_BITS{1'b0}};
      tad_opf_aret_rptr <= {PTR_BITS{1'b0}};
      tad_opf_aret_count <= {(PTR_BITS + 1) {1'b0}};
      tad_opf_aret_reserved <= {(PTR_BITS + 1) {1'b0}};
      tad_opf_aret_ready <= 1'b0;
    end else begin
      if (tad_opf_aret_valid_s1) tad_opf_aret_wptr <= tad_opf_aret_wptr + 1'b1;
      if (tad_opf_aret_pop) tad_opf_aret_rptr <= tad_opf_aret_rptr + 1'b1;
      tad_opf_aret_count <= tad_opf_aret_count_next;
      tad_opf_aret_ready <= (tad_opf_aret_count_next != {(PTR_BITS + 1) {1'b0}});
      tad_opf_aret_reserved <= tad_opf_aret_reserved
          + {{PTR_BITS{1'b0}}, tad_opf_agen_reserve} - {{PTR_BITS{1'b0}}, tad_opf_aret_pop};
    end
  end

  always @(posedge clk) begin
    if (tad_opf_aret_valid_s1) begin
      tad_opf_aret_mem[tad_opf_aret_wptr] <= tad_opf_aret_masked;
      tad_opf_aret_mem_res[tad_opf_aret_wptr] <= tad_opf_aret_masked_res;
    end
  end

endmodule
