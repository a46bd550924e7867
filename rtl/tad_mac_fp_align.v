// Alignment and sum of the float stage terms.
// In s4 we place each significand product and the incoming FP32 value in the
// 97-bit window below E+4, shift it right by its distance from E with the lost
// bits ORed into a sticky bottom bit, and compress the five signed terms to
// carry-save form with the carry terms of each 8-bit group. s5 adds the two
// words into the signed window sum, or takes the candidate term alone when it
// is the only cut term and the others add up to zero (the isolated term
// rule).
module tad_mac_fp_align (
    clk,
    tad_mac_valid_s3,
    tad_mac_valid_s4,
    tad_mac_fp_fmt_s3,
    tad_mac_fp_prod_s3,
    tad_mac_fp_prod_shift_s3,
    tad_mac_fp_prod_sign_s3,
    tad_mac_fp_prod_live_s3,
    tad_mac_fp_acc_frac_s3,
    tad_mac_fp_acc_shift_s3,
    tad_mac_fp_acc_sign_s3,
    tad_mac_fp_acc_live_s3,
    tad_mac_fp_max_s3,
    tad_mac_fp_cand_s3,
    tad_mac_fp_cand_exp_s3,
    tad_mac_fp_nan_s3,
    tad_mac_fp_pos_inf_s3,
    tad_mac_fp_neg_inf_s3,
    tad_mac_fp_s3,
    tad_mac_fp_sum_s5,
    tad_mac_fp_max_s5,
    tad_mac_fp_nan_s5,
    tad_mac_fp_pos_inf_s5,
    tad_mac_fp_neg_inf_s5,
    tad_mac_fp_s5
);

  `include "tad_defs.vh"

  localparam TAD_MAC_FP_SLOTS = 4;
  localparam TAD_MAC_FP_FMTS = 4;
  localparam TAD_MAC_FP_EXP_BITS = 10;
  localparam TAD_MAC_FP_PROD_BITS = 22;
  localparam TAD_MAC_FP_SHIFT_BITS = 7;
  localparam TAD_MAC_FP_ACC_SIG_BITS = 24;
  localparam TAD_MAC_FP_SUM_BITS = TAD_FP_WINDOW + 1;
  localparam TAD_MAC_FP_E4M3 = 0;
  localparam TAD_MAC_FP_E5M2 = 1;
  localparam TAD_MAC_FP_BF16 = 2;
  localparam TAD_MAC_FP_FP16 = 3;
  localparam TAD_MAC_FP_CAND = 3;
  localparam TAD_MAC_FP_CAND_ACC = 2;
  localparam TAD_MAC_FP_CAND_BITS = TAD_MAC_FP_ACC_SIG_BITS + 2;
  localparam TAD_MAC_FP_ZERO_GROUP = 8;
  localparam TAD_MAC_FP_ZERO_GROUPS =
      (TAD_MAC_FP_SUM_BITS + TAD_MAC_FP_ZERO_GROUP - 1) / TAD_MAC_FP_ZERO_GROUP;
  // The window adder's groups below the top one, whose carries are used
  localparam TAD_MAC_FP_ADD_GROUP = 8;
  localparam TAD_MAC_FP_ADD_GROUPS = (TAD_MAC_FP_SUM_BITS - 1) / TAD_MAC_FP_ADD_GROUP;

  // Bit 92 of the window is the position E, so a term whose leading bit has
  // the weight of E lands there. The product of two m-bit fractions has 2m
  // fraction bits and the FP32 significand has 23.
  localparam TAD_MAC_FP_LEAD = TAD_FP_WINDOW - 5;
  localparam TAD_MAC_FP_PLACE_E4M3 = TAD_MAC_FP_LEAD - 6;
  localparam TAD_MAC_FP_PLACE_E5M2 = TAD_MAC_FP_LEAD - 4;
  localparam TAD_MAC_FP_PLACE_BF16 = TAD_MAC_FP_LEAD - 14;
  localparam TAD_MAC_FP_PLACE_FP16 = TAD_MAC_FP_LEAD - 20;
  localparam TAD_MAC_FP_PLACE_ACC = TAD_MAC_FP_LEAD - 23;

  input wire clk;
  input wire tad_mac_valid_s3;
  input wire tad_mac_valid_s4;
  input wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_FMTS-1:0] tad_mac_fp_fmt_s3;
  input wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_PROD_BITS-1:0] tad_mac_fp_prod_s3;
  input wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_SHIFT_BITS-1:0] tad_mac_fp_prod_shift_s3;
  input wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_sign_s3;
  input wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_live_s3;
  input wire [TAD_MAC_FP_ACC_SIG_BITS-2:0] tad_mac_fp_acc_frac_s3;
  input wire [TAD_MAC_FP_SHIFT_BITS-1:0] tad_mac_fp_acc_shift_s3;
  input wire tad_mac_fp_acc_sign_s3;
  input wire tad_mac_fp_acc_live_s3;
  input wire [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s3;
  input wire [TAD_MAC_FP_CAND-1:0] tad_mac_fp_cand_s3;
  input wire [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_cand_exp_s3;
  input wire tad_mac_fp_nan_s3;
  input wire tad_mac_fp_pos_inf_s3;
  input wire tad_mac_fp_neg_inf_s3;
  input wire tad_mac_fp_s3;
  output wire [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_sum_s5;
  output wire [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s5;
  output wire tad_mac_fp_nan_s5;
  output wire tad_mac_fp_pos_inf_s5;
  output wire tad_mac_fp_neg_inf_s5;
  output wire tad_mac_fp_s5;

  integer i;

  // Placement
  // Each term is placed with its leading bit at window bit 92 or 93 for a
  // zero shift. The one-hot format bits select the place as an AND-OR.
  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_placed[0:TAD_MAC_FP_SLOTS-1];
  reg [TAD_MAC_FP_PROD_BITS-1:0] tad_mac_fp_slot_prod;
  reg [TAD_MAC_FP_FMTS-1:0] tad_mac_fp_slot_fmt;

  always @(*) begin
    for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
      tad_mac_fp_slot_prod = tad_mac_fp_prod_s3[TAD_MAC_FP_PROD_BITS*i+:TAD_MAC_FP_PROD_BITS] &
          {TAD_MAC_FP_PROD_BITS{tad_mac_fp_prod_live_s3[i]}};
      tad_mac_fp_slot_fmt = tad_mac_fp_fmt_s3[TAD_MAC_FP_FMTS*i+:TAD_MAC_FP_FMTS];
      tad_mac_fp_placed[i] = ({TAD_FP_WINDOW{tad_mac_fp_slot_fmt[TAD_MAC_FP_E4M3]}} & {
        {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_E4M3 - 8) {1'b0}},
        tad_mac_fp_slot_prod[7:0],
        {TAD_MAC_FP_PLACE_E4M3{1'b0}}
      }) | ({TAD_FP_WINDOW{tad_mac_fp_slot_fmt[TAD_MAC_FP_E5M2]}} & {
        {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_E5M2 - 6) {1'b0}},
        tad_mac_fp_slot_prod[5:0],
        {TAD_MAC_FP_PLACE_E5M2{1'b0}}
      }) | ({TAD_FP_WINDOW{tad_mac_fp_slot_fmt[TAD_MAC_FP_BF16]}} & {
        {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_BF16 - 16) {1'b0}},
        tad_mac_fp_slot_prod[15:0],
        {TAD_MAC_FP_PLACE_BF16{1'b0}}
      }) | ({TAD_FP_WINDOW{tad_mac_fp_slot_fmt[TAD_MAC_FP_FP16]}} & {
        {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_FP16 - TAD_MAC_FP_PROD_BITS) {1'b0}},
        tad_mac_fp_slot_prod,
        {TAD_MAC_FP_PLACE_FP16{1'b0}}
      });
    end
  end

  wire [TAD_FP_WINDOW-1:0] tad_mac_fp_acc_placed = {
    {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_ACC - TAD_MAC_FP_ACC_SIG_BITS) {1'b0}},
    tad_mac_fp_acc_live_s3,
    tad_mac_fp_acc_frac_s3 & {(TAD_MAC_FP_ACC_SIG_BITS - 1) {tad_mac_fp_acc_live_s3}},
    {TAD_MAC_FP_PLACE_ACC{1'b0}}
  };

  // Alignment with sticky
  // The top bit returned is set when the term is cut, that is when a bit of
  // it was shifted out below the window.
  function automatic [TAD_FP_WINDOW:0] tad_mac_fp_align;
    input [TAD_FP_WINDOW-1:0] placed;
    input [TAD_MAC_FP_SHIFT_BITS-1:0] shift;
    reg [TAD_FP_WINDOW-1:0] lost;
    begin
      lost = placed & ~({TAD_FP_WINDOW{1'b1}} << shift);
      tad_mac_fp_align = {|lost, (placed >> shift) | {{(TAD_FP_WINDOW - 1) {1'b0}}, |lost}};
    end
  endfunction

  // Signed terms in carry-save form
  // Each term enters as its one's complement when negative. The products go
  // first, with the count of negative products in the third layer, so that
  // layer 2 holds their sum P. The incoming value comes last, and the one its
  // negation lacks takes the free bottom bit of the last carry word.
  function automatic [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_compress;
    input [TAD_MAC_FP_SUM_BITS-1:0] x;
    input [TAD_MAC_FP_SUM_BITS-1:0] y;
    input [TAD_MAC_FP_SUM_BITS-1:0] z;
    reg [TAD_MAC_FP_SUM_BITS-2:0] majority;
    begin
      majority = (x[TAD_MAC_FP_SUM_BITS-2:0] & y[TAD_MAC_FP_SUM_BITS-2:0]) |
          (x[TAD_MAC_FP_SUM_BITS-2:0] & z[TAD_MAC_FP_SUM_BITS-2:0]) |
          (y[TAD_MAC_FP_SUM_BITS-2:0] & z[TAD_MAC_FP_SUM_BITS-2:0]);
      tad_mac_fp_compress = {x ^ y ^ z, majority, 1'b0};
    end
  endfunction

  // Generate and propagate of each bit from the bottom of its 8-bit group,
  // as a log-depth scan that stops at the group borders. Bits: generate
  // above, propagate below.
  function automatic [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_group_scan;
    input [TAD_MAC_FP_SUM_BITS-1:0] x;
    input [TAD_MAC_FP_SUM_BITS-1:0] y;
    reg [TAD_MAC_FP_SUM_BITS-1:0] generate_bits;
    reg [TAD_MAC_FP_SUM_BITS-1:0] propagate_bits;
    reg [TAD_MAC_FP_SUM_BITS-1:0] reach;
    integer step;
    integer bit_index;
    begin
      generate_bits = x & y;
      propagate_bits = x ^ y;
      for (step = 1; step < TAD_MAC_FP_ADD_GROUP; step = step * 2) begin
        for (bit_index = 0; bit_index < TAD_MAC_FP_SUM_BITS; bit_index = bit_index + 1) begin
          reach[bit_index] = (bit_index % TAD_MAC_FP_ADD_GROUP) >= step;
        end
        generate_bits = generate_bits | (propagate_bits & (generate_bits << step) & reach);
        propagate_bits = propagate_bits & ((propagate_bits << step) | ~reach);
      end
      tad_mac_fp_group_scan = {generate_bits, propagate_bits};
    end
  endfunction

  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_aligned[0:TAD_MAC_FP_SLOTS];
  reg [TAD_MAC_FP_SLOTS:0] tad_mac_fp_cut;
  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_addend[0:TAD_MAC_FP_SLOTS];
  reg [TAD_MAC_FP_SLOTS:0] tad_mac_fp_negative;
  reg [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_layer0;
  reg [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_layer1;
  reg [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_layer2;
  reg [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_layer3;
  reg [2:0] tad_mac_fp_negatives;

  always @(*) begin
    for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
      tad_mac_fp_negative[i] = tad_mac_fp_prod_sign_s3[i];
      {tad_mac_fp_cut[i], tad_mac_fp_aligned[i]} = tad_mac_fp_align(
        tad_mac_fp_placed[i],
        tad_mac_fp_prod_shift_s3[TAD_MAC_FP_SHIFT_BITS*i+:TAD_MAC_FP_SHIFT_BITS]
      );
      tad_mac_fp_addend[i] = {1'b0, tad_mac_fp_aligned[i]} ^
          {TAD_MAC_FP_SUM_BITS{tad_mac_fp_negative[i]}};
    end
    tad_mac_fp_negative[TAD_MAC_FP_SLOTS] = tad_mac_fp_acc_sign_s3;
    {tad_mac_fp_cut[TAD_MAC_FP_SLOTS], tad_mac_fp_aligned[TAD_MAC_FP_SLOTS]} =
        tad_mac_fp_align(tad_mac_fp_acc_placed, tad_mac_fp_acc_shift_s3);
    tad_mac_fp_addend[TAD_MAC_FP_SLOTS] = {1'b0, tad_mac_fp_aligned[TAD_MAC_FP_SLOTS]} ^
        {TAD_MAC_FP_SUM_BITS{tad_mac_fp_negative[TAD_MAC_FP_SLOTS]}};

    tad_mac_fp_negatives = 3'd0;
    for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
      tad_mac_fp_negatives = tad_mac_fp_negatives + {2'd0, tad_mac_fp_negative[i]};
    end

    tad_mac_fp_layer0 =
        tad_mac_fp_compress(tad_mac_fp_addend[0], tad_mac_fp_addend[1], tad_mac_fp_addend[2]);
    tad_mac_fp_layer1 = tad_mac_fp_compress(
      tad_mac_fp_layer0[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS],
      tad_mac_fp_layer0[TAD_MAC_FP_SUM_BITS-1:0],
      tad_mac_fp_addend[3]
    );
    tad_mac_fp_layer2 = tad_mac_fp_compress(
      tad_mac_fp_layer1[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS],
      tad_mac_fp_layer1[TAD_MAC_FP_SUM_BITS-1:0],
      {
        {(TAD_MAC_FP_SUM_BITS - 3) {1'b0}}, tad_mac_fp_negatives
      }
    );
    tad_mac_fp_layer3 = tad_mac_fp_compress(
      tad_mac_fp_layer2[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS],
      tad_mac_fp_layer2[TAD_MAC_FP_SUM_BITS-1:0],
      tad_mac_fp_addend[TAD_MAC_FP_SLOTS]
    ) | {{(2 * TAD_MAC_FP_SUM_BITS - 1) {1'b0}}, tad_mac_fp_negative[TAD_MAC_FP_SLOTS]};
  end

  // Product sum zero test
  // Two words add up to zero modulo 2^n exactly when each bit of their XOR
  // equals the carry into it, and that carry is then the OR of the bits below.
  // A set bit of prod_nonzero shows that P is not zero. It is ORed in groups
  // here and the groups in s5, beside the window adder.
  wire [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_prod_sum =
      tad_mac_fp_layer2[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS];
  wire [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_prod_carry = tad_mac_fp_layer2[TAD_MAC_FP_SUM_BITS-1:0];
  wire [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_prod_nonzero = tad_mac_fp_prod_sum ^
      tad_mac_fp_prod_carry ^ ((tad_mac_fp_prod_sum | tad_mac_fp_prod_carry) << 1);

  reg [TAD_MAC_FP_ZERO_GROUPS*TAD_MAC_FP_ZERO_GROUP-1:0] tad_mac_fp_prod_nonzero_wide;
  reg [TAD_MAC_FP_ZERO_GROUPS-1:0] tad_mac_fp_prod_nonzero_group;

  always @(*) begin
    tad_mac_fp_prod_nonzero_wide = {
      {(TAD_MAC_FP_ZERO_GROUPS * TAD_MAC_FP_ZERO_GROUP - TAD_MAC_FP_SUM_BITS) {1'b0}},
      tad_mac_fp_prod_nonzero
    };
    for (i = 0; i < TAD_MAC_FP_ZERO_GROUPS; i = i + 1) begin
      tad_mac_fp_prod_nonzero_group[i] =
          |tad_mac_fp_prod_nonzero_wide[TAD_MAC_FP_ZERO_GROUP*i+:TAD_MAC_FP_ZERO_GROUP];
    end
  end

  // Isolated term rule
  // When the candidate is c, the products must add up to zero, which s5
  // settles. When it is p0 or p1, which only a BF16 or FP16 row has, slots 2
  // and 3 are dead and c must cancel the other product, so their aligned
  // magnitudes are equal and their signs differ. No other term then needs a
  // test of its own for the cut: the term that sets E is never cut, a term
  // that cancels it lies within one place of E and has no bit below E-24, and
  // in an FP8 row a product can only be cut when c sets E.
  reg tad_mac_fp_acc_cancels_p0;
  reg tad_mac_fp_acc_cancels_p1;
  reg tad_mac_fp_lone_acc;
  reg tad_mac_fp_lone_prod;

  always @(*) begin
    tad_mac_fp_acc_cancels_p0 =
        (tad_mac_fp_aligned[TAD_MAC_FP_SLOTS] == tad_mac_fp_aligned[0]) &&
        (tad_mac_fp_negative[TAD_MAC_FP_SLOTS] != tad_mac_fp_negative[0]);
    tad_mac_fp_acc_cancels_p1 =
        (tad_mac_fp_aligned[TAD_MAC_FP_SLOTS] == tad_mac_fp_aligned[1]) &&
        (tad_mac_fp_negative[TAD_MAC_FP_SLOTS] != tad_mac_fp_negative[1]);
    tad_mac_fp_lone_acc = tad_mac_fp_cand_s3[TAD_MAC_FP_CAND_ACC] & tad_mac_fp_cut[TAD_MAC_FP_SLOTS];
    tad_mac_fp_lone_prod =
        (tad_mac_fp_cand_s3[0] & tad_mac_fp_cut[0] & tad_mac_fp_acc_cancels_p1) |
        (tad_mac_fp_cand_s3[1] & tad_mac_fp_cut[1] & tad_mac_fp_acc_cancels_p0);
  end

  // Candidate significand, signed, with its bottom bit on the place of the
  // bottom bit of c for a zero shift, so a product is shifted up to it. The
  // negation keeps every bit up to the lowest one and inverts the rest.
  reg [TAD_MAC_FP_CAND_BITS-1:0] tad_mac_fp_cand_mag;
  reg [TAD_MAC_FP_CAND_BITS-1:0] tad_mac_fp_cand_scan;
  reg [TAD_MAC_FP_CAND_BITS-1:0] tad_mac_fp_cand_sig;
  reg tad_mac_fp_cand_sign;
  reg [TAD_MAC_FP_PROD_BITS-1:0] tad_mac_fp_cand_prod;
  reg [TAD_MAC_FP_FMTS-1:0] tad_mac_fp_cand_fmt;
  integer k;

  always @(*) begin
    tad_mac_fp_cand_prod = ({TAD_MAC_FP_PROD_BITS{tad_mac_fp_cand_s3[0]}} &
                            tad_mac_fp_prod_s3[0+:TAD_MAC_FP_PROD_BITS]) |
        ({TAD_MAC_FP_PROD_BITS{tad_mac_fp_cand_s3[1]}} &
         tad_mac_fp_prod_s3[TAD_MAC_FP_PROD_BITS+:TAD_MAC_FP_PROD_BITS]);
    tad_mac_fp_cand_fmt = ({TAD_MAC_FP_FMTS{tad_mac_fp_cand_s3[0]}} &
                           tad_mac_fp_fmt_s3[0+:TAD_MAC_FP_FMTS]) |
        ({TAD_MAC_FP_FMTS{tad_mac_fp_cand_s3[1]}} & tad_mac_fp_fmt_s3[TAD_MAC_FP_FMTS+:TAD_MAC_FP_FMTS]);
    tad_mac_fp_cand_mag = ({TAD_MAC_FP_CAND_BITS{tad_mac_fp_cand_s3[TAD_MAC_FP_CAND_ACC]}} & {
      2'b00, tad_mac_fp_acc_live_s3, tad_mac_fp_acc_frac_s3
    }) | ({TAD_MAC_FP_CAND_BITS{tad_mac_fp_cand_fmt[TAD_MAC_FP_BF16]}} & {
      1'b0, tad_mac_fp_cand_prod[15:0], {(TAD_MAC_FP_PLACE_BF16 - TAD_MAC_FP_PLACE_ACC) {1'b0}}
    }) | ({TAD_MAC_FP_CAND_BITS{tad_mac_fp_cand_fmt[TAD_MAC_FP_FP16]}} & {
      1'b0, tad_mac_fp_cand_prod, {(TAD_MAC_FP_PLACE_FP16 - TAD_MAC_FP_PLACE_ACC) {1'b0}}
    });
    tad_mac_fp_cand_sign = (tad_mac_fp_cand_s3[0] & tad_mac_fp_negative[0]) |
        (tad_mac_fp_cand_s3[1] & tad_mac_fp_negative[1]) |
        (tad_mac_fp_cand_s3[TAD_MAC_FP_CAND_ACC] & tad_mac_fp_negative[TAD_MAC_FP_SLOTS]);

    tad_mac_fp_cand_scan = tad_mac_fp_cand_mag;
    for (k = 1; k < TAD_MAC_FP_CAND_BITS; k = k * 2) begin
      tad_mac_fp_cand_scan = tad_mac_fp_cand_scan | (tad_mac_fp_cand_scan << k);
    end
    tad_mac_fp_cand_sig = tad_mac_fp_cand_mag ^
        ({TAD_MAC_FP_CAND_BITS{tad_mac_fp_cand_sign}} & (tad_mac_fp_cand_scan << 1));
  end

  // Group terms of the window adder
  // Each 8-bit group of the layer 3 pair gets its generate and propagate
  // here, so s5 only carries across groups and then inside them. The s5 add
  // on its own, with its scans built as ripple chains, missed the cycle.
  reg [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_pair_scan;
  reg [TAD_MAC_FP_ADD_GROUPS-1:0] tad_mac_fp_pair_gen;
  reg [TAD_MAC_FP_ADD_GROUPS-1:0] tad_mac_fp_pair_prop;

  always @(*) begin
    tad_mac_fp_pair_scan = tad_mac_fp_group_scan(
      tad_mac_fp_layer3[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS],
      tad_mac_fp_layer3[TAD_MAC_FP_SUM_BITS-1:0]
    );
    for (i = 0; i < TAD_MAC_FP_ADD_GROUPS; i = i + 1) begin
      tad_mac_fp_pair_gen[i] =
          tad_mac_fp_pair_scan[TAD_MAC_FP_SUM_BITS+TAD_MAC_FP_ADD_GROUP*i+TAD_MAC_FP_ADD_GROUP-1];
      tad_mac_fp_pair_prop[i] = tad_mac_fp_pair_scan[TAD_MAC_FP_ADD_GROUP*i+TAD_MAC_FP_ADD_GROUP-1];
    end
  end

  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_part_sum_s4;
  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_part_carry_s4;
  reg [TAD_MAC_FP_ADD_GROUPS-1:0] tad_mac_fp_group_gen_s4;
  reg [TAD_MAC_FP_ADD_GROUPS-1:0] tad_mac_fp_group_prop_s4;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s4;
  reg [TAD_MAC_FP_ZERO_GROUPS-1:0] tad_mac_fp_prod_nonzero_s4;
  reg tad_mac_fp_lone_acc_s4;
  reg tad_mac_fp_lone_prod_s4;
  reg [TAD_MAC_FP_CAND_BITS-1:0] tad_mac_fp_cand_sig_s4;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_cand_exp_s4;
  reg tad_mac_fp_nan_s4;
  reg tad_mac_fp_pos_inf_s4;
  reg tad_mac_fp_neg_inf_s4;
  reg tad_mac_fp_s4;

  always @(posedge clk) begin
    if (tad_mac_valid_s3) begin
      tad_mac_fp_part_sum_s4 <= tad_mac_fp_layer3[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS];
      tad_mac_fp_part_carry_s4 <= tad_mac_fp_layer3[TAD_MAC_FP_SUM_BITS-1:0];
      tad_mac_fp_group_gen_s4 <= tad_mac_fp_pair_gen;
      tad_mac_fp_group_prop_s4 <= tad_mac_fp_pair_prop;
      tad_mac_fp_max_s4 <= tad_mac_fp_max_s3;
      tad_mac_fp_prod_nonzero_s4 <= tad_mac_fp_prod_nonzero_group;
      tad_mac_fp_lone_acc_s4 <= tad_mac_fp_lone_acc;
      tad_mac_fp_lone_prod_s4 <= tad_mac_fp_lone_prod;
      tad_mac_fp_cand_sig_s4 <= tad_mac_fp_cand_sig;
      tad_mac_fp_cand_exp_s4 <= tad_mac_fp_cand_exp_s3;
      tad_mac_fp_nan_s4 <= tad_mac_fp_nan_s3;
      tad_mac_fp_pos_inf_s4 <= tad_mac_fp_pos_inf_s3;
      tad_mac_fp_neg_inf_s4 <= tad_mac_fp_neg_inf_s3;
      tad_mac_fp_s4 <= tad_mac_fp_s3;
    end
  end

  // s5 signed sum
  // Five terms below 2^94 each cannot reach 2^97, so one sign bit above the
  // window is enough and the carry out of the top is dropped. The carry into
  // each group comes from a log-depth scan of the registered group terms,
  // and the carry into each bit from the group's own scan.
  reg [TAD_MAC_FP_ADD_GROUPS-1:0] tad_mac_fp_span_gen;
  reg [TAD_MAC_FP_ADD_GROUPS-1:0] tad_mac_fp_span_prop;
  reg [TAD_MAC_FP_ADD_GROUPS:0] tad_mac_fp_group_carry;
  reg [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_part_scan;
  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_local_gen;
  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_local_prop;
  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_carry_in;
  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_sum;

  always @(*) begin
    tad_mac_fp_span_gen  = tad_mac_fp_group_gen_s4;
    tad_mac_fp_span_prop = tad_mac_fp_group_prop_s4;
    for (k = 1; k < TAD_MAC_FP_ADD_GROUPS; k = k * 2) begin
      tad_mac_fp_span_gen = tad_mac_fp_span_gen |
          (tad_mac_fp_span_prop & (tad_mac_fp_span_gen << k));
      tad_mac_fp_span_prop = tad_mac_fp_span_prop &
          ((tad_mac_fp_span_prop << k) | ~({TAD_MAC_FP_ADD_GROUPS{1'b1}} << k));
    end
    tad_mac_fp_group_carry = {tad_mac_fp_span_gen, 1'b0};

    tad_mac_fp_part_scan = tad_mac_fp_group_scan(tad_mac_fp_part_sum_s4, tad_mac_fp_part_carry_s4);
    tad_mac_fp_local_gen = tad_mac_fp_part_scan[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS];
    tad_mac_fp_local_prop = tad_mac_fp_part_scan[TAD_MAC_FP_SUM_BITS-1:0];
    for (i = 0; i < TAD_MAC_FP_SUM_BITS; i = i + 1) begin
      if (i % TAD_MAC_FP_ADD_GROUP == 0) begin
        tad_mac_fp_carry_in[i] = tad_mac_fp_group_carry[i/TAD_MAC_FP_ADD_GROUP];
      end else begin
        tad_mac_fp_carry_in[i] = tad_mac_fp_local_gen[i-1] |
            (tad_mac_fp_local_prop[i-1] & tad_mac_fp_group_carry[i/TAD_MAC_FP_ADD_GROUP]);
      end
    end
    tad_mac_fp_sum = tad_mac_fp_part_sum_s4 ^ tad_mac_fp_part_carry_s4 ^ tad_mac_fp_carry_in;
  end

  // The candidate alone, in place of the window sum. Its exponent takes the
  // place of E, so its leading bit stands where a term of E stands.
  wire tad_mac_fp_isolated = tad_mac_fp_lone_prod_s4 |
      (tad_mac_fp_lone_acc_s4 & ~|tad_mac_fp_prod_nonzero_s4);
  wire [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_cand_window = {
    {(TAD_MAC_FP_SUM_BITS - TAD_MAC_FP_CAND_BITS - TAD_MAC_FP_PLACE_ACC) {
      tad_mac_fp_cand_sig_s4[TAD_MAC_FP_CAND_BITS-1]
    }},
    tad_mac_fp_cand_sig_s4,
    {TAD_MAC_FP_PLACE_ACC{1'b0}}
  };

  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_sum_q_s5;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_q_s5;
  reg tad_mac_fp_nan_q_s5;
  reg tad_mac_fp_pos_inf_q_s5;
  reg tad_mac_fp_neg_inf_q_s5;
  reg tad_mac_fp_q_s5;

  always @(posedge clk) begin
    if (tad_mac_valid_s4) begin
      tad_mac_fp_sum_q_s5 <= tad_mac_fp_isolated ? tad_mac_fp_cand_window : tad_mac_fp_sum;
      tad_mac_fp_max_q_s5 <= tad_mac_fp_isolated ? tad_mac_fp_cand_exp_s4 : tad_mac_fp_max_s4;
      tad_mac_fp_nan_q_s5 <= tad_mac_fp_nan_s4;
      tad_mac_fp_pos_inf_q_s5 <= tad_mac_fp_pos_inf_s4;
      tad_mac_fp_neg_inf_q_s5 <= tad_mac_fp_neg_inf_s4;
      tad_mac_fp_q_s5 <= tad_mac_fp_s4;
    end
  end

  assign tad_mac_fp_sum_s5 = tad_mac_fp_sum_q_s5;
  assign tad_mac_fp_max_s5 = tad_mac_fp_max_q_s5;
  assign tad_mac_fp_nan_s5 = tad_mac_fp_nan_q_s5;
  assign tad_mac_fp_pos_inf_s5 = tad_mac_fp_pos_inf_q_s5;
  assign tad_mac_fp_neg_inf_s5 = tad_mac_fp_neg_inf_q_s5;
  assign tad_mac_fp_s5 = tad_mac_fp_q_s5;

endmodule
