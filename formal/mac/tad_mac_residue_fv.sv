// Formal harness: one fault-free INT8 stage never raises its residue alarm
module tad_mac_residue_fv (
    input logic clk,
    input logic rst_n,
    input logic asigned,
    input logic bsigned,
    input logic in_valid,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] acc
);

  // Bit j of a word weighs 2^j, which is 1 mod 3 for even j and 2 for odd j
  function automatic logic [1:0] residue(logic [31:0] word);
    logic [5:0] weight;
    weight = '0;
    for (int j = 0; j < 32; j++) weight += word[j] ? ((j % 2 == 0) ? 6'd1 : 6'd2) : 6'd0;
    return 2'(weight % 6'd3);
  endfunction

  logic out_valid;
  logic [31:0] sum;
  logic [1:0] sum_res;
  logic [2:0] flags;
  logic alm_residue;
  logic alm_transport;

  // Carried residues are right, so the stage is fault-free at its inputs
  tad_mac u_mac (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tad_cmd_cfg_afmt     (4'd1),
      .tad_cmd_cfg_asigned  (asigned),
      .tad_cmd_cfg_bsigned  (bsigned),
      .tad_mac_in_valid     (in_valid),
      .tad_mac_a            (a),
      .tad_mac_a_res        (residue(a)),
      .tad_mac_b            (b),
      .tad_mac_b_res        (residue(b)),
      .tad_mac_acc          (acc),
      .tad_mac_acc_res      (residue(acc)),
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

  // The incoming sum has a free low byte under the top patterns that wrap
  always @(*) begin
    assume (acc[31:8] == 24'h000000 || acc[31:8] == 24'hffffff || acc[31:8] == 24'h7fffff ||
            acc[31:8] == 24'h800000);
`ifdef FV_SLOT_A
    assume (a[31:8] == 24'h0 && b[31:8] == 24'h0 && corner(b[7:0]));
`elsif FV_SLOT_B
    assume (a[31:8] == 24'h0 && b[31:8] == 24'h0 && corner(a[7:0]));
`else
    assume (corners(a) && corners(b));
`endif
  end

  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  always @(posedge clk) begin
    if (started) begin
      assert (!alm_residue);
    end
  end

endmodule
