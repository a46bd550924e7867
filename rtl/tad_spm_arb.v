// One bank pair's grant: aged requesters first, then the A port, then the
// rest, and the scrub only when nothing else asks for the pair
module tad_spm_arb (
    tad_spm_arb_en,
    tad_spm_arb_req,
    tad_spm_arb_aged,
    tad_spm_arb_gnt
);

  // Requester bits, in fixed priority order after A
  localparam REQ_A = 0;
  localparam REQ_SCRUB = 5;
  localparam REQ_NUM = 6;
  localparam [REQ_NUM-1:0] ONE = 1;

  input wire tad_spm_arb_en;
  input wire [REQ_NUM-1:0] tad_spm_arb_req;
  input wire [REQ_NUM-1:0] tad_spm_arb_aged;
  output wire [REQ_NUM-1:0] tad_spm_arb_gnt;

  wire [REQ_NUM-1:0] tad_spm_arb_port;
  wire [REQ_NUM-1:0] tad_spm_arb_old;
  wire [REQ_NUM-1:0] tad_spm_arb_rest;
  wire [REQ_NUM-1:0] tad_spm_arb_old_first;
  wire [REQ_NUM-1:0] tad_spm_arb_rest_first;
  wire [REQ_NUM-1:0] tad_spm_arb_pick;
  wire tad_spm_arb_scrub;

  assign tad_spm_arb_port = tad_spm_arb_req & ~(ONE << REQ_SCRUB);
  assign tad_spm_arb_old = tad_spm_arb_port & tad_spm_arb_aged & ~(ONE << REQ_A);
  assign tad_spm_arb_rest = tad_spm_arb_port & ~(ONE << REQ_A);

  // Lowest set bit
  assign tad_spm_arb_old_first = tad_spm_arb_old & (~tad_spm_arb_old + ONE);
  assign tad_spm_arb_rest_first = tad_spm_arb_rest & (~tad_spm_arb_rest + ONE);

  assign tad_spm_arb_pick = (|tad_spm_arb_old) ? tad_spm_arb_old_first
                          : tad_spm_arb_port[REQ_A] ? (ONE << REQ_A)
                          : tad_spm_arb_rest_first;

  // The scrub has no age and never waits out another requester
  assign tad_spm_arb_scrub = tad_spm_arb_req[REQ_SCRUB] & ~(|tad_spm_arb_port);

  assign tad_spm_arb_gnt = tad_spm_arb_en ? (tad_spm_arb_pick | ({REQ_NUM{tad_spm_arb_scrub}} & (ONE << REQ_SCRUB)))
                         : {REQ_NUM{1'b0}};

endmodule
