// Accumulator buffer with one (39,32) SECDED word per channel and row. A
// middle-pass row is read at issue and decoded into the stage-0 seed, and a
// first-pass row takes the bias of its parameter half instead. The array
// result comes back on a delay line of the row sideband and is encoded and
// written, or sent to tad_ppu on the last pass. A lane row is read and seeded
// the same way, but its result comes from the element lanes of tad_ppu and
// shares the write port. Every word carries its row and the generation of
// the pass that wrote it in its check bits, so a read of a word that missed
// its last write is uncorrectable. The sideband delay line also names the
// rows due out of each stage for the array's valid check, and tad_safe_acc
// builds a copy of the capture and write enables from it and checks its
// control bits with a parity of their own.
module tad_acc (
    clk,
    rst_n,
    tad_opf_row_valid,
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_psel,
    tad_opf_row_end,
    tad_opf_row_lane,
    tad_opf_issue_pass_end,
    tad_ppu_lane_wr_valid,
    tad_ppu_lane_wr_idx,
    tad_ppu_lane_wr_data,
    tad_ppu_lane_wr_res,
    tad_ppu_bias0,
    tad_ppu_bias0_res,
    tad_ppu_bias1,
    tad_ppu_bias1_res,
    tad_acc_seed,
    tad_acc_seed_res,
    tad_acc_seed_ue,
    tad_acc_stage_due,
    tad_array_valid,
    tad_array_sum,
    tad_array_sum_res,
    tad_acc_ppu_valid,
    tad_acc_ppu_data,
    tad_acc_ppu_res,
    tad_acc_ppu_psel,
    tad_acc_ppu_end,
    tad_csr_inj_arm,
    tad_csr_inj_target,
    tad_csr_inj_double,
    tad_csr_inj_bit0,
    tad_csr_inj_bit1,
    tad_csr_inj_addr,
    tad_csr_inj_new,
    tad_acc_inj_done,
    tad_acc_ce,
    tad_acc_ue,
    tad_acc_err_addr,
    tad_acc_err_syn,
    tad_acc_alm_residue,
    tad_acc_alm_transport,
    tad_res_st_invert,
    tad_acc_st_all
);

  `include "tad_defs.vh"

  input wire clk;
  input wire rst_n;
  // row sideband at the issue cycle t
  input wire tad_opf_row_valid;
  input wire tad_opf_row_first;
  input wire tad_opf_row_last;
  input wire [TAD_ACC_AW-1:0] tad_opf_row_idx;
  input wire tad_opf_row_psel;
  input wire tad_opf_row_end;
  input wire tad_opf_row_lane;
  // last row of a pass, a cycle before t
  input wire tad_opf_issue_pass_end;
  input wire tad_ppu_lane_wr_valid;
  input wire [7:0] tad_ppu_lane_wr_idx;
  input wire [TAD_CHANNELS*32-1:0] tad_ppu_lane_wr_data;
  input wire [TAD_CHANNELS*2-1:0] tad_ppu_lane_wr_res;
  // bias of both parameter halves
  input wire [TAD_CHANNELS*32-1:0] tad_ppu_bias0;
  input wire [TAD_CHANNELS*2-1:0] tad_ppu_bias0_res;
  input wire [TAD_CHANNELS*32-1:0] tad_ppu_bias1;
  input wire [TAD_CHANNELS*2-1:0] tad_ppu_bias1_res;
  // stage 0 seed at t + TAD_SEED_LAT
  output wire [TAD_CHANNELS*32-1:0] tad_acc_seed;
  output wire [TAD_CHANNELS*2-1:0] tad_acc_seed_res;
  output wire [TAD_CHANNELS-1:0] tad_acc_seed_ue;
  // an array row leaves stage s at t + TAD_SEED_LAT + (s + 1) x L
  output wire [TAD_STAGES-1:0] tad_acc_stage_due;
  // array result at t + TAD_ARRAY_OUT
  input wire tad_array_valid;
  input wire [TAD_CHANNELS*32-1:0] tad_array_sum;
  input wire [TAD_CHANNELS*2-1:0] tad_array_sum_res;
  // last-pass rows to tad_ppu at t + TAD_ARRAY_OUT + 1
  output wire tad_acc_ppu_valid;
  output wire [TAD_CHANNELS*32-1:0] tad_acc_ppu_data;
  output wire [TAD_CHANNELS*2-1:0] tad_acc_ppu_res;
  output wire tad_acc_ppu_psel;
  output wire tad_acc_ppu_end;
  // ECC error injection
  input wire tad_csr_inj_arm;
  input wire tad_csr_inj_target;
  input wire tad_csr_inj_double;
  input wire [6:0] tad_csr_inj_bit0;
  input wire [6:0] tad_csr_inj_bit1;
  input wire [31:0] tad_csr_inj_addr;
  input wire tad_csr_inj_new;
  output wire tad_acc_inj_done;
  // ECC events and alarms
  output wire tad_acc_ce;
  output wire tad_acc_ue;
  output wire [15:0] tad_acc_err_addr;
  output wire [6:0] tad_acc_err_syn;
  output wire tad_acc_alm_residue;
  output wire tad_acc_alm_transport;
  // self-test
  input wire tad_res_st_invert;
  output wire tad_acc_st_all;

  localparam TAD_ACC_WIDTH = TAD_CHANNELS * TAD_ACC_CODE;
  localparam TAD_ACC_SYN_BITS = 7;

  // sideband fields
  localparam TAD_ACC_SIDE_VALID = 0;
  localparam TAD_ACC_SIDE_FIRST = 1;
  localparam TAD_ACC_SIDE_LAST = 2;
  localparam TAD_ACC_SIDE_PSEL = 3;
  localparam TAD_ACC_SIDE_END = 4;
  localparam TAD_ACC_SIDE_LANE = 5;
  localparam TAD_ACC_SIDE_GENERATION = 6;
  localparam TAD_ACC_SIDE_PARITY = 7;
  localparam TAD_ACC_SIDE_IDX = 8;
  localparam TAD_ACC_SIDE_BITS = TAD_ACC_SIDE_IDX + TAD_ACC_AW;

  // Pass generation. It flips after the last row of every pass that writes
  // the buffer, array or lane, in any command. A reading pass always follows
  // the pass that wrote its rows, so it expects the other generation than
  // its own, and a word that missed that write still holds the generation
  // of the write before. We do not use the B half here because a last pass
  // writes nothing, so the first pass of the next tile would write the same
  // half as the word it replaces.
  reg tad_acc_pass_end;
  reg tad_acc_generation;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_acc_pass_end   <= 1'b0;
      tad_acc_generation <= 1'b0;
    end else begin
      tad_acc_pass_end <= tad_opf_issue_pass_end;
      if (tad_opf_row_valid && tad_acc_pass_end && !tad_opf_row_last) begin
        tad_acc_generation <= !tad_acc_generation;
      end
    end
  end

  // sideband delay line, entry k is the row issued k cycles ago
  wire [TAD_ACC_SIDE_BITS-1:0] tad_acc_side_in;
  reg  [TAD_ACC_SIDE_BITS-1:0] tad_acc_side_pipe[1:TAD_ARRAY_OUT];

  assign tad_acc_side_in = {
    tad_opf_row_idx,
    ^tad_opf_row_idx,
    tad_acc_generation,
    tad_opf_row_lane,
    tad_opf_row_end,
    tad_opf_row_psel,
    tad_opf_row_last,
    tad_opf_row_first,
    tad_opf_row_valid
  };

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 1; k <= TAD_ARRAY_OUT; k = k + 1) begin
        tad_acc_side_pipe[k] <= {TAD_ACC_SIDE_BITS{1'b0}};
      end
    end else begin
      tad_acc_side_pipe[1] <= tad_acc_side_in;
      for (k = 2; k <= TAD_ARRAY_OUT; k = k + 1) begin
        tad_acc_side_pipe[k] <= tad_acc_side_pipe[k-1];
      end
    end
  end

  wire [TAD_ACC_SIDE_BITS-1:0] tad_acc_side_s2;
  wire [TAD_ACC_SIDE_BITS-1:0] tad_acc_side_out;
  wire tad_acc_read_s2;

  assign tad_acc_side_s2 = tad_acc_side_pipe[2];
  assign tad_acc_side_out = tad_acc_side_pipe[TAD_ARRAY_OUT];
  assign tad_acc_read_s2 = tad_acc_side_s2[TAD_ACC_SIDE_VALID] && !tad_acc_side_s2[TAD_ACC_SIDE_FIRST];

  genvar s;
  generate
    for (s = 0; s < TAD_STAGES; s = s + 1) begin : g_due
      wire [TAD_ACC_SIDE_BITS-1:0] tad_acc_side_due = tad_acc_side_pipe[TAD_SEED_LAT+(s+1)*TAD_L];
      assign tad_acc_stage_due[s] = tad_acc_side_due[TAD_ACC_SIDE_VALID]
          && !tad_acc_side_due[TAD_ACC_SIDE_LANE];
    end
  endgenerate

  // accumulator array
  wire tad_acc_rd_en;
  wire [TAD_ACC_WIDTH-1:0] tad_acc_rd_code;
  reg tad_acc_wr_en_s69;
  reg [TAD_ACC_AW-1:0] tad_acc_wr_idx_s69;
  reg [TAD_ACC_WIDTH-1:0] tad_acc_wr_code_s69;

  assign tad_acc_rd_en = tad_opf_row_valid && !tad_opf_row_first;

  tad_ram_1r1w #(
      .DEPTH(TAD_ACC_ROWS),
      .WIDTH(TAD_ACC_WIDTH)
  ) u_ram (
      .clk            (clk),
      .tad_ram_wr_en  (tad_acc_wr_en_s69),
      .tad_ram_wr_addr(tad_acc_wr_idx_s69),
      .tad_ram_wr_data(tad_acc_wr_code_s69),
      .tad_ram_rd_en  (tad_acc_rd_en),
      .tad_ram_rd_addr(tad_opf_row_idx),
      .tad_ram_rd_data(tad_acc_rd_code)
  );

  // Register the macro output before the decoder, because the macro's clock
  // to output leaves too little of the cycle for decode and residue.
  reg [TAD_ACC_WIDTH-1:0] tad_acc_rd_code_s2;

  always @(posedge clk) begin
    tad_acc_rd_code_s2 <= tad_acc_rd_code;
  end

  // decode, bias select and seed residue
  wire [TAD_CHANNELS*32-1:0] tad_acc_rd_data;
  wire [TAD_CHANNELS*TAD_ACC_SYN_BITS-1:0] tad_acc_rd_syn;
  wire [TAD_CHANNELS-1:0] tad_acc_rd_ce;
  wire [TAD_CHANNELS-1:0] tad_acc_rd_ue;
  wire [TAD_CHANNELS*32-1:0] tad_acc_bias;
  wire [TAD_CHANNELS*2-1:0] tad_acc_bias_res;
  wire [TAD_CHANNELS*32-1:0] tad_acc_seed_next;
  wire [TAD_CHANNELS*2-1:0] tad_acc_seed_gen;

  assign tad_acc_bias = tad_acc_side_s2[TAD_ACC_SIDE_PSEL] ? tad_ppu_bias1 : tad_ppu_bias0;
  assign tad_acc_bias_res = tad_acc_side_s2[TAD_ACC_SIDE_PSEL] ? tad_ppu_bias1_res : tad_ppu_bias0_res;
  assign tad_acc_seed_next = tad_acc_side_s2[TAD_ACC_SIDE_FIRST] ? tad_acc_bias : tad_acc_rd_data;

  genvar n;
  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_rd
      tad_secded39_dec #(
          .ADDR_BITS(TAD_ACC_AW)
      ) u_dec (
          .tad_secded39_dec_code(tad_acc_rd_code_s2[n*TAD_ACC_CODE+:TAD_ACC_CODE]),
          .tad_secded39_dec_addr(tad_acc_side_s2[TAD_ACC_SIDE_IDX+:TAD_ACC_AW]),
          .tad_secded39_dec_generation(!tad_acc_side_s2[TAD_ACC_SIDE_GENERATION]),
          .tad_secded39_dec_data(tad_acc_rd_data[n*32+:32]),
          .tad_secded39_dec_syn(tad_acc_rd_syn[n*TAD_ACC_SYN_BITS+:TAD_ACC_SYN_BITS]),
          .tad_secded39_dec_ce(tad_acc_rd_ce[n]),
          .tad_secded39_dec_ue(tad_acc_rd_ue[n])
      );

      tad_res_gen u_seed_res (
          .tad_res_word   (tad_acc_seed_next[n*32+:32]),
          .tad_res_gen_res(tad_acc_seed_gen[n*2+:2])
      );
    end
  endgenerate

  // Seed stage. The generated residue is kept one more cycle so the bias
  // transport check is compared after the register, off the seed path.
  // Lane rows skip that check. An element-wise first pass ignores its seed
  // and loads no parameters, so its bias half may never have been written.
  // A depthwise lane checks the bias itself, where the seed enters its sum.
  reg [TAD_CHANNELS*32-1:0] tad_acc_seed_s3;
  reg [TAD_CHANNELS*2-1:0] tad_acc_seed_res_s3;
  reg [TAD_CHANNELS*TAD_ACC_SYN_BITS-1:0] tad_acc_syn_s3;
  reg [TAD_CHANNELS-1:0] tad_acc_ce_s3;
  reg [TAD_CHANNELS-1:0] tad_acc_ue_s3;
  reg [TAD_CHANNELS*2-1:0] tad_acc_seed_gen_s3;
  reg tad_acc_bias_check_s3;
  reg [TAD_ACC_AW-1:0] tad_acc_idx_s3;

  always @(posedge clk) begin
    tad_acc_seed_s3 <= tad_acc_seed_next;
    tad_acc_seed_res_s3 <= tad_acc_side_s2[TAD_ACC_SIDE_FIRST] ? tad_acc_bias_res : tad_acc_seed_gen;
    tad_acc_seed_gen_s3 <= tad_acc_seed_gen;
    tad_acc_syn_s3 <= tad_acc_rd_syn;
    tad_acc_idx_s3 <= tad_acc_side_s2[TAD_ACC_SIDE_IDX+:TAD_ACC_AW];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_acc_ce_s3 <= {TAD_CHANNELS{1'b0}};
      tad_acc_ue_s3 <= {TAD_CHANNELS{1'b0}};
      tad_acc_bias_check_s3 <= 1'b0;
    end else begin
      tad_acc_ce_s3 <= tad_acc_rd_ce & {TAD_CHANNELS{tad_acc_read_s2}};
      tad_acc_ue_s3 <= tad_acc_rd_ue & {TAD_CHANNELS{tad_acc_read_s2}};
      tad_acc_bias_check_s3 <= tad_acc_side_s2[TAD_ACC_SIDE_VALID] && tad_acc_side_s2[TAD_ACC_SIDE_FIRST]
          && !tad_acc_side_s2[TAD_ACC_SIDE_LANE];
    end
  end

  assign tad_acc_seed = tad_acc_seed_s3;
  assign tad_acc_seed_res = tad_acc_seed_res_s3;
  assign tad_acc_seed_ue = tad_acc_ue_s3;

  // ECC event of the lowest failing channel, an uncorrectable one first
  reg [TAD_CH_BITS-1:0] tad_acc_err_ch;
  reg tad_acc_err_found;
  integer c;

  always @(*) begin
    tad_acc_err_ch = {TAD_CH_BITS{1'b0}};
    tad_acc_err_found = 1'b0;
    for (c = 0; c < TAD_CHANNELS; c = c + 1) begin
      if (tad_acc_ue_s3[c] && !tad_acc_err_found) begin
        tad_acc_err_ch = c[TAD_CH_BITS-1:0];
        tad_acc_err_found = 1'b1;
      end
    end
    for (c = 0; c < TAD_CHANNELS; c = c + 1) begin
      if (tad_acc_ce_s3[c] && !tad_acc_err_found) begin
        tad_acc_err_ch = c[TAD_CH_BITS-1:0];
        tad_acc_err_found = 1'b1;
      end
    end
  end

  reg tad_acc_ce_s4;
  reg tad_acc_ue_s4;
  reg [15:0] tad_acc_err_addr_s4;
  reg [TAD_ACC_SYN_BITS-1:0] tad_acc_err_syn_s4;
  reg tad_acc_alm_transport_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_acc_ce_s4 <= 1'b0;
      tad_acc_ue_s4 <= 1'b0;
      tad_acc_err_addr_s4 <= 16'd0;
      tad_acc_err_syn_s4 <= {TAD_ACC_SYN_BITS{1'b0}};
      tad_acc_alm_transport_s4 <= 1'b0;
    end else begin
      tad_acc_ce_s4 <= |tad_acc_ce_s3;
      tad_acc_ue_s4 <= |tad_acc_ue_s3;
      tad_acc_alm_transport_s4 <= tad_acc_bias_check_s3 && (tad_acc_seed_gen_s3 != tad_acc_seed_res_s3);
      if (tad_acc_err_found) begin
        tad_acc_err_addr_s4 <= {{(8 - TAD_CH_BITS) {1'b0}}, tad_acc_err_ch, tad_acc_idx_s3};
        tad_acc_err_syn_s4  <= tad_acc_syn_s3[tad_acc_err_ch*TAD_ACC_SYN_BITS+:TAD_ACC_SYN_BITS];
      end
    end
  end

  assign tad_acc_ce = tad_acc_ce_s4;
  assign tad_acc_ue = tad_acc_ue_s4;
  assign tad_acc_err_addr = tad_acc_err_addr_s4;
  assign tad_acc_err_syn = tad_acc_err_syn_s4;

  // array result capture
  reg tad_acc_cap_valid_s68;
  reg tad_acc_cap_last_s68;
  reg tad_acc_cap_psel_s68;
  reg tad_acc_cap_end_s68;
  reg tad_acc_cap_generation_s68;
  reg tad_acc_cap_parity_s68;
  reg [TAD_ACC_AW-1:0] tad_acc_cap_idx_s68;
  reg [TAD_CHANNELS*32-1:0] tad_acc_cap_sum_s68;
  reg [TAD_CHANNELS*2-1:0] tad_acc_cap_res_s68;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_acc_cap_valid_s68 <= 1'b0;
      tad_acc_cap_last_s68 <= 1'b0;
      tad_acc_cap_psel_s68 <= 1'b0;
      tad_acc_cap_end_s68 <= 1'b0;
      tad_acc_cap_generation_s68 <= 1'b0;
      tad_acc_cap_parity_s68 <= 1'b0;
      tad_acc_cap_idx_s68 <= {TAD_ACC_AW{1'b0}};
    end else begin
      tad_acc_cap_valid_s68 <= tad_acc_side_out[TAD_ACC_SIDE_VALID]
          && !tad_acc_side_out[TAD_ACC_SIDE_LANE] && tad_array_valid;
      tad_acc_cap_last_s68 <= tad_acc_side_out[TAD_ACC_SIDE_LAST];
      tad_acc_cap_psel_s68 <= tad_acc_side_out[TAD_ACC_SIDE_PSEL];
      tad_acc_cap_end_s68 <= tad_acc_side_out[TAD_ACC_SIDE_END];
      tad_acc_cap_generation_s68 <= tad_acc_side_out[TAD_ACC_SIDE_GENERATION];
      tad_acc_cap_parity_s68 <= tad_acc_side_out[TAD_ACC_SIDE_PARITY];
      tad_acc_cap_idx_s68 <= tad_acc_side_out[TAD_ACC_SIDE_IDX+:TAD_ACC_AW];
    end
  end

  always @(posedge clk) begin
    tad_acc_cap_sum_s68 <= tad_array_sum;
    tad_acc_cap_res_s68 <= tad_array_sum_res;
  end

  assign tad_acc_ppu_valid = tad_acc_cap_valid_s68 && tad_acc_cap_last_s68;
  assign tad_acc_ppu_data  = tad_acc_cap_sum_s68;
  assign tad_acc_ppu_res   = tad_acc_cap_res_s68;
  assign tad_acc_ppu_psel  = tad_acc_cap_psel_s68;
  assign tad_acc_ppu_end   = tad_acc_cap_end_s68;

  // read-modify-write residue check and write encode
  // A lane result arrives long before any array result of the same job, and
  // jobs never overlap, so the two never meet at the write port.
  wire tad_acc_wr_next;
  wire [TAD_ACC_AW-1:0] tad_acc_wr_idx;
  wire tad_acc_wr_generation;
  wire tad_acc_wr_parity;
  wire [TAD_CHANNELS*32-1:0] tad_acc_wr_data;
  wire tad_acc_inj_hit;
  wire [TAD_CHANNELS*2-1:0] tad_acc_cap_gen;
  wire [TAD_CHANNELS-1:0] tad_acc_cap_bad;
  wire [TAD_CHANNELS-1:0] tad_acc_lane_bad;
  wire [TAD_ACC_WIDTH-1:0] tad_acc_wr_code;
  wire [TAD_ACC_CODE-1:0] tad_acc_inj_flip;
  reg tad_acc_inj_done_s69;
  reg tad_acc_alm_residue_s69;
  reg tad_acc_alm_lane_s69;
  reg tad_acc_st_all_s69;
  wire tad_acc_array_check;

  // Start-up fill. After reset every row is written once with zero data,
  // its own row fold and generation 1, the opposite of the first writing
  // pass, so a row that is read before any pass wrote it, or read in place
  // of another row, decodes as uncorrectable rather than as stale or unknown
  // bits. The 256 cycles end well inside the scratchpad's zero-fill, before
  // which no row is issued.
  reg tad_acc_fill;
  reg [TAD_ACC_AW-1:0] tad_acc_fill_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_acc_fill <= 1'b1;
      tad_acc_fill_row <= {TAD_ACC_AW{1'b0}};
    end else if (tad_acc_fill) begin
      tad_acc_fill_row <= tad_acc_fill_row + 1'b1;
      if (&tad_acc_fill_row) tad_acc_fill <= 1'b0;
    end
  end

  wire [TAD_CHANNELS*32-1:0] tad_acc_wr_result;
  wire tad_acc_fill_parity;

  assign tad_acc_wr_next = tad_acc_fill || tad_ppu_lane_wr_valid
      || (tad_acc_cap_valid_s68 && !tad_acc_cap_last_s68);
  assign tad_acc_wr_idx = tad_acc_fill ? tad_acc_fill_row
                        : tad_ppu_lane_wr_valid ? tad_ppu_lane_wr_idx : tad_acc_cap_idx_s68;
  assign tad_acc_wr_result = tad_ppu_lane_wr_valid ? tad_ppu_lane_wr_data : tad_acc_cap_sum_s68;
  assign tad_acc_wr_data = tad_acc_wr_result & {(TAD_CHANNELS * 32) {!tad_acc_fill}};

  // A lane write lands TAD_ELEM_WR_LAT cycles after its issue, well inside
  // the delay line, so its generation and row parity are taken from there.
  wire [TAD_ACC_SIDE_BITS-1:0] tad_acc_side_lane;

  assign tad_acc_side_lane = tad_acc_side_pipe[TAD_ELEM_WR_LAT];
  assign tad_acc_wr_generation = tad_acc_fill || (tad_ppu_lane_wr_valid
      ? tad_acc_side_lane[TAD_ACC_SIDE_GENERATION] : tad_acc_cap_generation_s68);
  assign tad_acc_wr_parity = tad_acc_fill ? tad_acc_fill_parity
                           : tad_ppu_lane_wr_valid ? tad_acc_side_lane[TAD_ACC_SIDE_PARITY]
                           : tad_acc_cap_parity_s68;

  assign tad_acc_array_check = tad_acc_cap_valid_s68 && !tad_ppu_lane_wr_valid;

  // The self-test advances the carried residue by one before the compare
  wire [TAD_CHANNELS*2-1:0] tad_acc_cap_expect;

  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_expect
      wire [1:0] tad_acc_cap_res;
      assign tad_acc_cap_res = tad_acc_cap_res_s68[n*2+:2];
      assign tad_acc_cap_expect[n*2+:2] = !tad_res_st_invert ? tad_acc_cap_res
                                        : (tad_acc_cap_res == 2'd2) ? 2'd0
                                        : (tad_acc_cap_res == 2'd3) ? 2'd1
                                        : tad_acc_cap_res + 2'd1;
    end
  endgenerate

  // flip bits past the code word select nothing
  assign tad_acc_inj_flip = ({{(TAD_ACC_CODE - 1) {1'b0}}, 1'b1} << tad_csr_inj_bit0)
                          | ({{(TAD_ACC_CODE - 1) {1'b0}}, tad_csr_inj_double} << tad_csr_inj_bit1);

  // The done blocks a second take until ARM falls, except in the cycle a new
  // INJ_CTRL value shows, because that value arms a new injection.
  assign tad_acc_inj_hit = tad_csr_inj_arm && tad_csr_inj_target
                         && (!tad_acc_inj_done_s69 || tad_csr_inj_new)
                         && !tad_acc_fill && tad_acc_wr_next
                         && (tad_csr_inj_addr[7:0] == tad_acc_wr_idx);

  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_wr
      wire [TAD_ACC_CODE-1:0] tad_acc_enc_code;
      wire tad_acc_inj_here;

      tad_res_gen u_cap_res (
          .tad_res_word   (tad_acc_wr_data[n*32+:32]),
          .tad_res_gen_res(tad_acc_cap_gen[n*2+:2])
      );

      assign tad_acc_cap_bad[n]  = tad_acc_cap_gen[n*2+:2] != tad_acc_cap_expect[n*2+:2];
      assign tad_acc_lane_bad[n] = tad_acc_cap_gen[n*2+:2] != tad_ppu_lane_wr_res[n*2+:2];

      tad_secded39_enc #(
          .ADDR_BITS(TAD_ACC_AW)
      ) u_enc (
          .tad_secded39_enc_data(tad_acc_wr_data[n*32+:32]),
          .tad_secded39_enc_addr(tad_acc_wr_idx),
          .tad_secded39_enc_generation(tad_acc_wr_generation),
          .tad_secded39_enc_code(tad_acc_enc_code)
      );

      assign tad_acc_inj_here = tad_acc_inj_hit && (tad_csr_inj_addr[15:8] == n);
      assign tad_acc_wr_code[n*TAD_ACC_CODE+:TAD_ACC_CODE] =
          tad_acc_enc_code ^ (tad_acc_inj_flip & {TAD_ACC_CODE{tad_acc_inj_here}});
    end
  endgenerate

  // Row parity at the write port. The parity taken at issue travels beside
  // the row and is compared with the RAM write address, so an odd number of
  // wrong row bits is flagged as the word is written. An even number is left
  // to the generation fold.
  reg tad_acc_wr_parity_s69;
  reg tad_acc_alm_row_s70;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_acc_wr_parity_s69 <= 1'b0;
      tad_acc_alm_row_s70   <= 1'b0;
    end else begin
      tad_acc_wr_parity_s69 <= tad_acc_wr_parity;
      tad_acc_alm_row_s70 <= tad_acc_wr_en_s69 && ((^tad_acc_wr_idx_s69) != tad_acc_wr_parity_s69);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_acc_wr_en_s69 <= 1'b0;
      tad_acc_wr_idx_s69 <= {TAD_ACC_AW{1'b0}};
      tad_acc_inj_done_s69 <= 1'b0;
      tad_acc_alm_residue_s69 <= 1'b0;
      tad_acc_alm_lane_s69 <= 1'b0;
      tad_acc_st_all_s69 <= 1'b0;
    end else begin
      tad_acc_wr_en_s69 <= tad_acc_wr_next;
      tad_acc_wr_idx_s69 <= tad_acc_wr_idx;
      tad_acc_inj_done_s69 <= tad_acc_inj_hit;
      tad_acc_alm_residue_s69 <= tad_acc_array_check && (|tad_acc_cap_bad);
      tad_acc_alm_lane_s69 <= tad_ppu_lane_wr_valid && (|tad_acc_lane_bad);
      tad_acc_st_all_s69 <= tad_acc_array_check && (&tad_acc_cap_bad);
    end
  end

  always @(posedge clk) begin
    tad_acc_wr_code_s69 <= tad_acc_wr_code;
  end

  assign tad_acc_inj_done = tad_acc_inj_done_s69;
  assign tad_acc_alm_residue = tad_acc_alm_residue_s69;
  assign tad_acc_st_all = tad_acc_st_all_s69;

  // Enable copy and control parity
  wire tad_acc_alm_enable;

  tad_safe_acc u_enable (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tad_acc_in_control      ({
        tad_acc_generation, tad_opf_row_end, tad_opf_row_psel, tad_opf_row_last, tad_opf_row_first
      }),
      .tad_acc_s2_valid        (tad_acc_side_s2[TAD_ACC_SIDE_VALID]),
      .tad_acc_s2_control      ({
        tad_acc_side_s2[TAD_ACC_SIDE_GENERATION],
        tad_acc_side_s2[TAD_ACC_SIDE_END],
        tad_acc_side_s2[TAD_ACC_SIDE_PSEL],
        tad_acc_side_s2[TAD_ACC_SIDE_LAST],
        tad_acc_side_s2[TAD_ACC_SIDE_FIRST]
      }),
      .tad_acc_out_control     ({
        tad_acc_side_out[TAD_ACC_SIDE_GENERATION],
        tad_acc_side_out[TAD_ACC_SIDE_END],
        tad_acc_side_out[TAD_ACC_SIDE_PSEL],
        tad_acc_side_out[TAD_ACC_SIDE_LAST],
        tad_acc_side_out[TAD_ACC_SIDE_FIRST]
      }),
      .tad_acc_cap_control_s68 ({
        tad_acc_cap_generation_s68, tad_acc_cap_end_s68, tad_acc_cap_psel_s68, tad_acc_cap_last_s68
      }),
      .tad_acc_out_valid       (tad_acc_side_out[TAD_ACC_SIDE_VALID]),
      .tad_acc_out_lane        (tad_acc_side_out[TAD_ACC_SIDE_LANE]),
      .tad_acc_out_last        (tad_acc_side_out[TAD_ACC_SIDE_LAST]),
      .tad_acc_lane_valid      (tad_acc_side_lane[TAD_ACC_SIDE_VALID]),
      .tad_acc_lane_lane       (tad_acc_side_lane[TAD_ACC_SIDE_LANE]),
      .tad_acc_lane_last       (tad_acc_side_lane[TAD_ACC_SIDE_LAST]),
      .tad_acc_cap_valid_s68   (tad_acc_cap_valid_s68),
      .tad_acc_wr_en_s69       (tad_acc_wr_en_s69),
      .tad_safe_acc_fill_parity(tad_acc_fill_parity),
      .tad_safe_acc_alarm      (tad_acc_alm_enable)
  );

  // a lane word is checked against its carried residue as it is written
  assign tad_acc_alm_transport = tad_acc_alm_transport_s4 || tad_acc_alm_lane_s69
      || tad_acc_alm_row_s70 || tad_acc_alm_enable;

endmodule
