// Systolic array of TAD_CHANNELS chains of eight stages.
// Stage s of every channel takes A word s and its own B word, and adds its
// products to the output of stage s-1 (the seed for stage 0). The operand
// skew is applied upstream, so each stage column registers its A word
// straight from the bus, checks it once and broadcasts it with its element
// residues and its parity to the stages of every channel. The result of every
// channel is the output of its stage 7. The zero, infinity and NaN flags of
// each stage travel with its sum to the next, and stage 0 takes the flags of
// its seed, decoded here once. The output valid of every stage is checked
// against the row sideband of tad_acc (tad_safe_array_valid).
module tad_array (
    clk,
    rst_n,
    tad_cmd_cfg_afmt,
    tad_cmd_cfg_asigned,
    tad_cmd_cfg_bsigned,
    tad_opf_stage_valid,
    tad_opf_a_word,
    tad_opf_a_res,
    tad_opf_b_word,
    tad_opf_b_res,
    tad_acc_seed,
    tad_acc_seed_res,
    tad_acc_stage_due,
    tad_res_st_invert,
    tad_res_st_inv_fp,
    tad_array_valid,
    tad_array_sum,
    tad_array_sum_res,
    tad_array_alm_residue,
    tad_array_alm_transport,
    tad_array_st_column
);

  `include "tad_defs.vh"

  localparam TAD_ARRAY_MACS = TAD_CHANNELS * TAD_STAGES;

  input wire clk;
  input wire rst_n;
  input wire [3:0] tad_cmd_cfg_afmt;
  input wire tad_cmd_cfg_asigned;
  input wire tad_cmd_cfg_bsigned;
  input wire [TAD_STAGES-1:0] tad_opf_stage_valid;
  input wire [TAD_ROW_BITS-1:0] tad_opf_a_word;
  input wire [TAD_STAGES*2-1:0] tad_opf_a_res;
  input wire [TAD_CHANNELS*TAD_ROW_BITS-1:0] tad_opf_b_word;
  input wire [TAD_CHANNELS*TAD_STAGES*2-1:0] tad_opf_b_res;
  input wire [TAD_CHANNELS*32-1:0] tad_acc_seed;
  input wire [TAD_CHANNELS*2-1:0] tad_acc_seed_res;
  input wire [TAD_STAGES-1:0] tad_acc_stage_due;
  input wire tad_res_st_invert;
  input wire tad_res_st_inv_fp;
  output wire tad_array_valid;
  output wire [TAD_CHANNELS*32-1:0] tad_array_sum;
  output wire [TAD_CHANNELS*2-1:0] tad_array_sum_res;
  output wire tad_array_alm_residue;
  output wire tad_array_alm_transport;
  output wire tad_array_st_column;

  // Stage outputs, index 8n+s
  // The flags of the last stages have no reader behind the array, so this
  // bus is partly unloaded.
  wire [TAD_ARRAY_MACS-1:0] tad_mac_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAD_ARRAY_MACS*3-1:0] tad_mac_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAD_ARRAY_MACS*32-1:0] tad_mac_sum;
  wire [TAD_ARRAY_MACS*2-1:0] tad_mac_sum_res;
  wire [TAD_ARRAY_MACS-1:0] tad_mac_alm_residue;
  wire [TAD_ARRAY_MACS-1:0] tad_mac_alm_transport;

  // Column A registers and checks
  wire [TAD_ROW_BITS-1:0] tad_array_a_s1;
  wire [TAD_STAGES*16-1:0] tad_array_a_elem_res_s1;
  wire [TAD_STAGES-1:0] tad_array_a_bad_s1;
  wire [TAD_STAGES-1:0] tad_array_a_par_s1;

  genvar n;
  genvar s;
  generate
    for (s = 0; s < TAD_STAGES; s = s + 1) begin : g_column
      reg [31:0] tad_array_a_word_s1;
      reg [ 1:0] tad_array_a_res_s1;
      reg        tad_array_a_parity_s1;
      reg        tad_array_int4_s1;
      reg        tad_array_asigned_s1;

      always @(posedge clk) begin
        if (tad_opf_stage_valid[s]) begin
          tad_array_a_word_s1  <= tad_opf_a_word[32*s+:32];
          tad_array_a_res_s1   <= tad_opf_a_res[2*s+:2];
          tad_array_a_parity_s1 <= ^tad_opf_a_word[32*s+:32];
          tad_array_int4_s1    <= (tad_cmd_cfg_afmt == TAD_FMT_INT4);
          tad_array_asigned_s1 <= tad_cmd_cfg_asigned;
        end
      end

      tad_res_chk u_chk_a (
          .tad_res_chk_word    (tad_array_a_word_s1),
          .tad_res_chk_res     (tad_array_a_res_s1),
          .tad_res_chk_int4    (tad_array_int4_s1),
          .tad_res_chk_signed  (tad_array_asigned_s1),
          .tad_res_chk_mismatch(tad_array_a_bad_s1[s]),
          .tad_res_chk_elem_res(tad_array_a_elem_res_s1[16*s+:16])
      );

      assign tad_array_a_s1[32*s+:32] = tad_array_a_word_s1;
      assign tad_array_a_par_s1[s] = tad_array_a_parity_s1;
    end

    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_channel
      for (s = 0; s < TAD_STAGES; s = s + 1) begin : g_stage
        wire [31:0] tad_array_acc_in;
        wire [ 1:0] tad_array_acc_res_in;
        wire [ 2:0] tad_array_acc_flags_in;

        if (s == 0) begin : g_seed
          wire [7:0] tad_array_seed_field = tad_acc_seed[32*n+23+:8];
          wire tad_array_seed_frac_zero = (tad_acc_seed[32*n+:23] == 23'd0);

          assign tad_array_acc_in = tad_acc_seed[32*n+:32];
          assign tad_array_acc_res_in = tad_acc_seed_res[2*n+:2];
          assign tad_array_acc_flags_in[TAD_FLAG_ZERO] = (tad_array_seed_field == 8'h00);
          assign tad_array_acc_flags_in[TAD_FLAG_INF] =
              (tad_array_seed_field == 8'hFF) & tad_array_seed_frac_zero;
          assign tad_array_acc_flags_in[TAD_FLAG_NAN] =
              (tad_array_seed_field == 8'hFF) & ~tad_array_seed_frac_zero;
        end else begin : g_chain
          assign tad_array_acc_in       = tad_mac_sum[32*(TAD_STAGES*n+s-1)+:32];
          assign tad_array_acc_res_in   = tad_mac_sum_res[2*(TAD_STAGES*n+s-1)+:2];
          assign tad_array_acc_flags_in = tad_mac_flags[3*(TAD_STAGES*n+s-1)+:3];
        end

        tad_mac u_mac (
            .clk                  (clk),
            .rst_n                (rst_n),
            .tad_cmd_cfg_afmt     (tad_cmd_cfg_afmt),
            .tad_cmd_cfg_asigned  (tad_cmd_cfg_asigned),
            .tad_cmd_cfg_bsigned  (tad_cmd_cfg_bsigned),
            .tad_mac_in_valid     (tad_opf_stage_valid[s]),
            .tad_mac_a_s1         (tad_array_a_s1[32*s+:32]),
            .tad_mac_a_elem_res_s1(tad_array_a_elem_res_s1[16*s+:16]),
            .tad_mac_a_bad_s1     (tad_array_a_bad_s1[s]),
            .tad_mac_a_par_s1     (tad_array_a_par_s1[s]),
            .tad_mac_b            (tad_opf_b_word[32*(TAD_STAGES*n+s)+:32]),
            .tad_mac_b_res        (tad_opf_b_res[2*(TAD_STAGES*n+s)+:2]),
            .tad_mac_acc          (tad_array_acc_in),
            .tad_mac_acc_res      (tad_array_acc_res_in),
            .tad_mac_acc_flags    (tad_array_acc_flags_in),
            .tad_res_st_invert    (tad_res_st_invert),
            .tad_res_st_inv_fp    (tad_res_st_inv_fp),
            .tad_mac_out_valid    (tad_mac_out_valid[TAD_STAGES*n+s]),
            .tad_mac_sum          (tad_mac_sum[32*(TAD_STAGES*n+s)+:32]),
            .tad_mac_sum_res      (tad_mac_sum_res[2*(TAD_STAGES*n+s)+:2]),
            .tad_mac_flags        (tad_mac_flags[3*(TAD_STAGES*n+s)+:3]),
            .tad_mac_alm_residue  (tad_mac_alm_residue[TAD_STAGES*n+s]),
            .tad_mac_alm_transport(tad_mac_alm_transport[TAD_STAGES*n+s])
        );
      end

      assign tad_array_sum[32*n+:32]   = tad_mac_sum[32*(TAD_STAGES*n+TAD_STAGES-1)+:32];
      assign tad_array_sum_res[2*n+:2] = tad_mac_sum_res[2*(TAD_STAGES*n+TAD_STAGES-1)+:2];
    end
  endgenerate

  // Every channel's last stage shares the same valid timing, so channel 0 speaks for all
  assign tad_array_valid = tad_mac_out_valid[TAD_STAGES-1];

  // Row valid check
  wire tad_array_valid_alarm;

  tad_safe_array_valid u_valid (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tad_mac_out_valid         (tad_mac_out_valid),
      .tad_acc_stage_due         (tad_acc_stage_due),
      .tad_safe_array_valid_alarm(tad_array_valid_alarm)
  );

  // Alarm collection
  reg tad_array_alm_residue_q;
  reg tad_array_alm_transport_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_array_alm_residue_q   <= 1'b0;
      tad_array_alm_transport_q <= 1'b0;
    end else begin
      tad_array_alm_residue_q   <= |tad_mac_alm_residue;
      tad_array_alm_transport_q <= (|tad_mac_alm_transport) | tad_array_valid_alarm;
    end
  end

  assign tad_array_alm_residue   = tad_array_alm_residue_q;
  assign tad_array_alm_transport = tad_array_alm_transport_q;

  // Self-test: every channel of one stage column fired in the same cycle
  wire [TAD_STAGES-1:0] tad_array_st_column_all;
  reg tad_array_st_column_q;

  generate
    for (s = 0; s < TAD_STAGES; s = s + 1) begin : g_st_column
      wire [TAD_CHANNELS-1:0] tad_array_st_column_alm;
      for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_channel
        assign tad_array_st_column_alm[n] = tad_mac_alm_residue[TAD_STAGES*n+s];
      end
      assign tad_array_st_column_all[s] = &tad_array_st_column_alm;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_array_st_column_q <= 1'b0;
    end else begin
      tad_array_st_column_q <= |tad_array_st_column_all;
    end
  end

  assign tad_array_st_column = tad_array_st_column_q;

endmodule
