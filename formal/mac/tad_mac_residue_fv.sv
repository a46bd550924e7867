// Formal harness: one fault-free INT8 or float stage never raises an alarm,
// and in INT8 a wrong incoming word under its right residue always raises the
// residue alarm
module tad_mac_residue_fv (
    input logic clk,
    input logic rst_n,
    input logic asigned,
    input logic bsigned,
    input logic in_valid,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] acc,
    input logic acc_flip,
    input logic [4:0] acc_flip_bit,
    input logic fmt_pick
);

  // Bit j of a word weighs 2^j, which is 1 mod 3 for even j and 2 for odd j
  function automatic logic [1:0] residue(logic [31:0] word);
    logic [5:0] weight;
    weight = '0;
    for (int j = 0; j < 32; j++) weight += word[j] ? ((j % 2 == 0) ? 6'd1 : 6'd2) : 6'd0;
    return 2'(weight % 6'd3);
  endfunction

  localparam int TAD_FV_LAT = 6;

  logic out_valid;
  logic [31:0] sum;
  logic [1:0] sum_res;
  logic [2:0] flags;
  logic alm_residue;
  logic alm_transport;

  // Column register and check, as the array builds them
  logic [31:0] col_a_s1;
  logic [1:0] col_a_res_s1;
  logic col_asigned_s1;
  logic col_a_bad_s1;
  logic [15:0] col_a_elem_res_s1;

  always @(posedge clk) begin
    if (in_valid) begin
      col_a_s1 <= a;
      col_a_res_s1 <= residue(a);
      col_asigned_s1 <= asigned;
    end
  end

  tad_res_chk u_col_chk (
      .tad_res_chk_word    (col_a_s1),
      .tad_res_chk_res     (col_a_res_s1),
      .tad_res_chk_int4    (1'b0),
      .tad_res_chk_signed  (col_asigned_s1),
      .tad_res_chk_mismatch(col_a_bad_s1),
      .tad_res_chk_elem_res(col_a_elem_res_s1)
  );

  // Carried residues are right. Only the acc_word task flips a bit of the
  // incoming word behind its residue.
  logic [31:0] acc_seen;
  logic flip_row;

  // Row format, free per row between the two formats of a float task
  logic [3:0] afmt;

`ifdef FV_FP8
  assign afmt = fmt_pick ? 4'd3 : 4'd2;
`elsif FV_FP16
  assign afmt = fmt_pick ? 4'd5 : 4'd4;
`else
  assign afmt = 4'd1;
`endif

`ifdef FV_ACC_WORD
  assign flip_row = in_valid & acc_flip;
  assign acc_seen = acc_flip ? acc ^ (32'd1 << acc_flip_bit) : acc;
`else
  assign flip_row = 1'b0;
  assign acc_seen = acc;
`endif

  tad_mac u_mac (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tad_cmd_cfg_afmt     (afmt),
      .tad_cmd_cfg_asigned  (asigned),
      .tad_cmd_cfg_bsigned  (bsigned),
      .tad_mac_in_valid     (in_valid),
      .tad_mac_a_s1         (col_a_s1),
      .tad_mac_a_elem_res_s1(col_a_elem_res_s1),
      .tad_mac_a_bad_s1     (col_a_bad_s1),
      .tad_mac_a_par_s1     (^col_a_s1),
      .tad_mac_b            (b),
      .tad_mac_b_res        (residue(b)),
      .tad_mac_acc          (acc_seen),
      .tad_mac_acc_res      (residue(acc)),
      .tad_res_st_invert    (1'b0),
      .tad_res_st_inv_fp    (1'b0),
      .tad_mac_out_valid    (out_valid),
      .tad_mac_sum          (sum),
      .tad_mac_sum_res      (sum_res),
      .tad_mac_flags        (flags),
      .tad_mac_alm_residue  (alm_residue),
      .tad_mac_alm_transport(alm_transport)
  );

  // Operand space of each task
  // The solvers cannot carry a mod-3 argument across a wide adder or a free
  // 8x8 multiply, so every task keeps the free bits few. The corners task
  // takes every element from 00, 01, 7F, 80 and FF. slot_a frees the A byte
  // of slot 0 against a corner B byte, and slot_b the other way round. The
  // testbench sweeps every byte pair in simulation.
  function automatic logic corner(logic [7:0] value);
    return value == 8'h00 || value == 8'h01 || value == 8'h7f || value == 8'h80 || value == 8'hff;
  endfunction

  function automatic logic corners(logic [31:0] word);
    return corner(word[7:0]) && corner(word[15:8]) && corner(word[23:16]) && corner(word[31:24]);
  endfunction

  // The incoming sum has a free low byte under the top patterns that wrap.
  // A float task leaves every operand and the incoming word free, except that
  // the 16-bit formats keep only the top three fraction bits of each element
  // free, for the same reason.
  always @(*) begin
`ifdef FV_FP8
`elsif FV_FP16
    if (fmt_pick) begin
      assume (a[6:0] == 7'd0 && a[22:16] == 7'd0 && b[6:0] == 7'd0 && b[22:16] == 7'd0);
    end else begin
      assume (a[3:0] == 4'd0 && a[19:16] == 4'd0 && b[3:0] == 4'd0 && b[19:16] == 4'd0);
    end
`else
    assume (acc[31:8] == 24'h000000 || acc[31:8] == 24'hffffff || acc[31:8] == 24'h7fffff ||
            acc[31:8] == 24'h800000);
`ifdef FV_SLOT_A
    assume (a[31:8] == 24'h0 && b[31:8] == 24'h0 && corner(b[7:0]));
`elsif FV_SLOT_B
    assume (a[31:8] == 24'h0 && b[31:8] == 24'h0 && corner(a[7:0]));
`else
    assume (corners(a) && corners(b));
`endif
`endif
  end

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Rows with a flipped incoming bit, aligned with the stage output
  logic [TAD_FV_LAT-1:0] flipped_rows;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flipped_rows <= '0;
    else flipped_rows <= {flipped_rows[TAD_FV_LAT-2:0], flip_row};
  end

  always @(posedge clk) begin
    if (started) begin
      assert (alm_residue == flipped_rows[TAD_FV_LAT-1]);
      assert (!alm_transport);
    end
  end

endmodule
