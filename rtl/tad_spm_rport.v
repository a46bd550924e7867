// Read return of one port: RAM data register, SECDED decode and correction
// against the address of the read, residue generation and the output register
module tad_spm_rport #(
    parameter WORDS = 4
) (
    clk,
    rst_n,
    tad_spm_rd_valid_s2,
    tad_spm_rd_code_s2,
    tad_spm_rd_base_s3,
    tad_spm_rd_single_s3,
    tad_spm_rd_double_s3,
    tad_spm_rd_syn_s3,
    tad_spm_rd_fixed_s3,
    tad_spm_rd_valid_s4,
    tad_spm_rd_data_s4,
    tad_spm_rd_res_s4,
    tad_spm_rd_err_s4
);

  `include "tad_defs.vh"

  localparam DATA_BITS = 64;
  localparam SYN_BITS = 8;
  localparam HALVES = 2 * WORDS;
  localparam WORD_BITS = $clog2(WORDS);

  input wire clk;
  input wire rst_n;
  input wire tad_spm_rd_valid_s2;
  input wire [WORDS*TAD_SPM_CODE-1:0] tad_spm_rd_code_s2;
  input wire [TAD_SPM_WORD_AW-WORD_BITS-1:0] tad_spm_rd_base_s3;
  output wire [WORDS-1:0] tad_spm_rd_single_s3;
  output wire [WORDS-1:0] tad_spm_rd_double_s3;
  output wire [WORDS*SYN_BITS-1:0] tad_spm_rd_syn_s3;
  output wire [WORDS*TAD_SPM_CODE-1:0] tad_spm_rd_fixed_s3;
  output reg tad_spm_rd_valid_s4;
  output reg [WORDS*DATA_BITS-1:0] tad_spm_rd_data_s4;
  output reg [HALVES*TAD_RES_BITS-1:0] tad_spm_rd_res_s4;
  output reg tad_spm_rd_err_s4;

  reg tad_spm_rd_valid_s3;
  reg [WORDS*TAD_SPM_CODE-1:0] tad_spm_rd_code_s3;
  wire [WORDS*DATA_BITS-1:0] tad_spm_rd_data_s3;
  wire [HALVES*TAD_RES_BITS-1:0] tad_spm_rd_res_s3;
  wire [WORDS-1:0] tad_spm_rd_single;
  wire [WORDS-1:0] tad_spm_rd_double;

  // RAM data register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_rd_valid_s3 <= 1'b0;
    end else begin
      tad_spm_rd_valid_s3 <= tad_spm_rd_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (tad_spm_rd_valid_s2) begin
      tad_spm_rd_code_s3 <= tad_spm_rd_code_s2;
    end
  end

  // Decode and residues
  genvar word;
  genvar half;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      tad_secded72_dec #(
          .ADDR_BITS(TAD_SPM_WORD_AW)
      ) u_dec (
          .tad_secded_code      (tad_spm_rd_code_s3[word*TAD_SPM_CODE+:TAD_SPM_CODE]),
          .tad_secded_addr      ({tad_spm_rd_base_s3, word[WORD_BITS-1:0]}),
          .tad_secded_dec_data  (tad_spm_rd_data_s3[word*DATA_BITS+:DATA_BITS]),
          .tad_secded_dec_code  (tad_spm_rd_fixed_s3[word*TAD_SPM_CODE+:TAD_SPM_CODE]),
          .tad_secded_dec_syn   (tad_spm_rd_syn_s3[word*SYN_BITS+:SYN_BITS]),
          .tad_secded_dec_single(tad_spm_rd_single[word]),
          .tad_secded_dec_double(tad_spm_rd_double[word])
      );
    end
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      tad_res_gen u_res_gen (
          .tad_res_word   (tad_spm_rd_data_s3[32*half+:32]),
          .tad_res_gen_res(tad_spm_rd_res_s3[TAD_RES_BITS*half+:TAD_RES_BITS])
      );
    end
  endgenerate

  assign tad_spm_rd_single_s3 = tad_spm_rd_valid_s3 ? tad_spm_rd_single : {WORDS{1'b0}};
  assign tad_spm_rd_double_s3 = tad_spm_rd_valid_s3 ? tad_spm_rd_double : {WORDS{1'b0}};

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_rd_valid_s4 <= 1'b0;
      tad_spm_rd_err_s4   <= 1'b0;
    end else begin
      tad_spm_rd_valid_s4 <= tad_spm_rd_valid_s3;
      tad_spm_rd_err_s4   <= |tad_spm_rd_double_s3;
    end
  end

  always @(posedge clk) begin
    if (tad_spm_rd_valid_s3) begin
      tad_spm_rd_data_s4 <= tad_spm_rd_data_s3;
      tad_spm_rd_res_s4  <= tad_spm_rd_res_s3;
    end
  end

endmodule
