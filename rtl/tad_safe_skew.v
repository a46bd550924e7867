// Second copy of the B half select of the skew registers. It takes the
// issue's select into its own first register and one shared delay line, and
// taps the line where each stage's primary line ends, so both copies agree in
// every cycle. The B buffers use it to take the half tag off the residue of
// the word a stage reads.
module tad_safe_skew (
    clk,
    rst_n,
    tad_opf_issue_fire,
    tad_opf_issue_bsel,
    tad_safe_skew_bsel
);

  `include "tad_defs.vh"

  localparam DEPTH = TAD_SEED_LAT + (TAD_STAGES - 1) * TAD_L;

  input wire clk;
  input wire rst_n;
  input wire tad_opf_issue_fire;
  input wire tad_opf_issue_bsel;
  output wire [TAD_STAGES-1:0] tad_safe_skew_bsel;

  reg tad_safe_skew_bsel_s0;
  reg [DEPTH-1:0] tad_safe_skew_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_skew_bsel_s0 <= 1'b0;
      tad_safe_skew_line <= {DEPTH{1'b0}};
    end else begin
      if (tad_opf_issue_fire) tad_safe_skew_bsel_s0 <= tad_opf_issue_bsel;
      tad_safe_skew_line <= {tad_safe_skew_line[DEPTH-2:0], tad_safe_skew_bsel_s0};
    end
  end

  // Stage taps
  genvar s;
  generate
    for (s = 0; s < TAD_STAGES; s = s + 1) begin : g_tap
      assign tad_safe_skew_bsel[s] = tad_safe_skew_line[TAD_SEED_LAT+s*TAD_L-1];
    end
  endgenerate

endmodule
