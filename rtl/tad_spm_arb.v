// One bank pair's grant: aged requesters first, then the A port, then the rest
module tad_spm_arb (
    tad_spm_arb_en,
    tad_spm_arb_req,
    tad_spm_arb_aged,
    tad_spm_arb_gnt
);

  // Requester bits, in fixed priority order after A
  localparam REQ_A = 0;
  localparam REQ_NUM = 5;

  input wire tad_spm_arb_en;
  input wire [REQ_NUM-1:0] tad_spm_arb_req;
  input wire [REQ_NUM-1:0] tad_spm_arb_aged;
  output wire [REQ_NUM-1:0] tad_spm_arb_gnt;

  wire [REQ_NUM-1:0] tad_spm_arb_old;
  wire [REQ_NUM-1:0] tad_spm_arb_rest;
  wire [REQ_NUM-1:0] tad_spm_arb_old_first;
  wire [REQ_NUM-1:0] tad_spm_arb_rest_first;
  wire [REQ_NUM-1:0] tad_spm_arb_pick;

  assign tad_spm_arb_old = tad_spm_arb_req & tad_spm_arb_aged & ~(5'd1 << REQ_A);
  assign tad_spm_arb_rest = tad_spm_arb_req & ~(5'd1 << REQ_A);

  // Lowest set bit
  assign tad_spm_arb_old_first = tad_spm_arb_old & (~tad_spm_arb_old + 5'd1);
  assign tad_spm_arb_rest_first = tad_spm_arb_rest & (~tad_spm_arb_rest + 5'd1);

  assign tad_spm_arb_pick = (|tad_spm_arb_old) ? tad_spm_arb_old_first
                          : tad_spm_arb_req[REQ_A] ? (5'd1 << REQ_A)
                          : tad_spm_arb_rest_first;

  assign tad_spm_arb_gnt = tad_spm_arb_en ? tad_spm_arb_pick : {REQ_NUM{1'b0}};

endmodule
