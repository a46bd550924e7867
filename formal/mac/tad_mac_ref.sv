// Float steps of the reference, one function per register group of the stage
package tad_mac_fp_ref_pkg;

  `include "tad_defs.vh"

  // Window bit 0 weighs 2^(E-92) and the window is 97 bits wide. A term more
  // than 127 below E lies wholly below the window, so the distance saturates
  // there.
  localparam int WINDOW = 97;
  localparam int WINDOW_LOW = 92;
  localparam int REACH = 127;

  typedef enum logic [1:0] {
    KIND_ZERO,
    KIND_NORMAL,
    KIND_INF,
    KIND_NAN
  } kind_t;

  typedef struct packed {
    kind_t             kind;
    logic              sign;
    logic [10:0]       significand;
    logic signed [9:0] exponent;
  } element_t;

  // NaN (also for infinities of both signs) and infinity of each sign
  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
  } bypass_t;

  // Terms 0 to 3 are the products of slots 0 to 3 and term 4 the incoming value

  // Product exponents and operands (s2)
  typedef struct packed {
    bypass_t          bypass;
    logic [4:0]       live;
    logic [4:0]       negative;
    logic [4:0][9:0]  exponent;
    logic [3:0][10:0] sig_a;
    logic [3:0][10:0] sig_b;
    logic [22:0]      fraction;
  } fp_terms_t;

  // Products, largest exponent E, each term's own exponent and its distance
  // below E (s3)
  typedef struct packed {
    bypass_t          bypass;
    logic [4:0]       live;
    logic [4:0]       negative;
    logic [3:0][21:0] product;
    logic [22:0]      fraction;
    logic [9:0]       largest;
    logic [4:0][9:0]  exponent;
    logic [4:0][6:0]  distance;
  } fp_spread_t;

  // Terms aligned into the window with their signs, and which were cut
  typedef struct packed {
    bypass_t          bypass;
    logic [4:0]       live;
    logic [4:0]       negative;
    logic [4:0]       cut;
    logic [9:0]       largest;
    logic [4:0][96:0] term;
  } fp_aligned_t;

  // Signed window sum, or the isolated term at its own exponent (s5)
  typedef struct packed {
    bypass_t     bypass;
    logic        live;
    logic [9:0]  largest;
    logic [97:0] sum;
  } fp_window_t;

  // Window sum of every term, whether the isolated term rule applies, and
  // that term alone with its own exponent as E (s4)
  typedef struct packed {
    bypass_t     bypass;
    logic        live;
    logic [9:0]  largest;
    logic [97:0] sum;
    logic        isolated;
    logic [9:0]  alone_largest;
    logic [97:0] alone_sum;
  } fp_partial_t;

  // Sign and magnitude of the sum (s6)
  typedef struct packed {
    bypass_t     bypass;
    logic [9:0]  largest;
    logic        negative;
    logic [96:0] magnitude;
  } fp_magnitude_t;

  // 24-bit normalized value, guard and sticky bits, unbiased exponent (s7)
  typedef struct packed {
    bypass_t     bypass;
    logic        negative;
    logic        zero;
    logic [23:0] mantissa;
    logic        guard;
    logic        sticky;
    logic [10:0] exponent;
  } fp_normal_t;

  // Element decode
  function automatic int fraction_bits(logic [3:0] fmt);
    case (fmt)
      TAD_FMT_E4M3: return 3;
      TAD_FMT_E5M2: return 2;
      TAD_FMT_BF16: return 7;
      default: return 10;
    endcase
  endfunction

  function automatic int element_count(logic [3:0] fmt);
    return (fmt == TAD_FMT_BF16 || fmt == TAD_FMT_FP16) ? 2 : 4;
  endfunction

  function automatic element_t decode(logic [3:0] fmt, logic [15:0] code);
    element_t element;
    int exponent_bits;
    int bias;
    int width;
    int field;
    int top;
    logic [9:0] mantissa;

    case (fmt)
      TAD_FMT_E4M3: begin
        exponent_bits = 4;
        bias = 7;
        width = 8;
      end
      TAD_FMT_E5M2: begin
        exponent_bits = 5;
        bias = 15;
        width = 8;
      end
      TAD_FMT_BF16: begin
        exponent_bits = 8;
        bias = 127;
        width = 16;
      end
      default: begin
        exponent_bits = 5;
        bias = 15;
        width = 16;
      end
    endcase

    mantissa = 10'(code & ((16'd1 << fraction_bits(fmt)) - 16'd1));
    field = int'((code >> fraction_bits(fmt)) & ((16'd1 << exponent_bits) - 16'd1));
    top = (1 << exponent_bits) - 1;
    element.sign = code[width-1];
    element.significand = 11'(mantissa) | (11'd1 << fraction_bits(fmt));
    element.exponent = 10'(field - bias);

    if (field == 0) begin
      element.kind = KIND_ZERO;
      element.significand = '0;
    end else if (fmt == TAD_FMT_E4M3) begin
      element.kind = (field == top && mantissa == 10'd7) ? KIND_NAN : KIND_NORMAL;
    end else if (field == top) begin
      element.kind = (mantissa == 10'd0) ? KIND_INF : KIND_NAN;
    end else begin
      element.kind = KIND_NORMAL;
    end
    return element;
  endfunction

  function automatic element_t element_of(logic [3:0] fmt, logic [31:0] word, int slot);
    if (element_count(fmt) == 2) return decode(fmt, word[16*(slot%2)+:16]);
    return decode(fmt, {8'd0, word[8*slot+:8]});
  endfunction

  // Incoming FP32 value, zero exponent field flushed
  function automatic element_t incoming_of(logic [31:0] acc);
    element_t incoming;
    incoming.sign = acc[31];
    incoming.significand = '0;
    incoming.exponent = 10'(int'(acc[30:23]) - 127);
    if (acc[30:23] == 8'd0) incoming.kind = KIND_ZERO;
    else if (acc[30:23] != 8'hff) incoming.kind = KIND_NORMAL;
    else if (acc[22:0] == 23'd0) incoming.kind = KIND_INF;
    else incoming.kind = KIND_NAN;
    return incoming;
  endfunction

  // Product exponents and bypass classes of a row
  function automatic fp_terms_t fp_terms(logic [3:0] fmt, logic [31:0] a, logic [31:0] b,
                                         logic [31:0] acc);
    fp_terms_t terms;
    element_t x;
    element_t y;
    element_t incoming;
    logic nan;
    logic inf_pos;
    logic inf_neg;

    terms = '0;
    nan = 1'b0;
    inf_pos = 1'b0;
    inf_neg = 1'b0;

    for (int slot = 0; slot < 4; slot++) begin
      x = element_of(fmt, a, slot);
      y = element_of(fmt, b, slot);
      terms.sig_a[slot] = x.significand;
      terms.sig_b[slot] = y.significand;
      if (slot < element_count(fmt)) begin
        if (x.kind == KIND_NAN || y.kind == KIND_NAN) begin
          nan = 1'b1;
        end else if (x.kind == KIND_INF || y.kind == KIND_INF) begin
          if (x.kind == KIND_ZERO || y.kind == KIND_ZERO) nan = 1'b1;
          else if (x.sign ^ y.sign) inf_neg = 1'b1;
          else inf_pos = 1'b1;
        end else if (x.kind == KIND_NORMAL && y.kind == KIND_NORMAL) begin
          terms.live[slot] = 1'b1;
          terms.negative[slot] = x.sign ^ y.sign;
          terms.exponent[slot] = x.exponent + y.exponent;
        end
      end
    end

    incoming = incoming_of(acc);
    case (incoming.kind)
      KIND_NAN: nan = 1'b1;
      KIND_INF: begin
        if (incoming.sign) inf_neg = 1'b1;
        else inf_pos = 1'b1;
      end
      KIND_NORMAL: begin
        terms.live[4] = 1'b1;
        terms.negative[4] = incoming.sign;
        terms.exponent[4] = incoming.exponent;
        terms.fraction = acc[22:0];
      end
      default: ;
    endcase

    terms.bypass.nan = nan || (inf_pos && inf_neg);
    terms.bypass.pos_inf = inf_pos;
    terms.bypass.neg_inf = inf_neg;
    return terms;
  endfunction

  // Largest exponent E among the live terms, each term's own exponent and
  // its distance below E, saturated at 127 where the whole term is sticky
  function automatic fp_spread_t fp_spread(fp_terms_t terms, logic [3:0][21:0] product);
    fp_spread_t spread;
    logic found;
    logic signed [9:0] largest;
    int distance;

    spread = '0;
    spread.bypass = terms.bypass;
    spread.live = terms.live;
    spread.negative = terms.negative;
    spread.product = product;
    spread.fraction = terms.fraction;

    found = 1'b0;
    largest = '0;
    for (int term = 0; term < 5; term++) begin
      if (terms.live[term] && (!found || $signed(terms.exponent[term]) > largest)) begin
        largest = terms.exponent[term];
      end
      found |= terms.live[term];
    end
    spread.largest = largest;

    for (int term = 0; term < 5; term++) begin
      if (terms.live[term]) begin
        distance = int'(largest) - int'($signed(terms.exponent[term]));
        spread.exponent[term] = terms.exponent[term];
        spread.distance[term] = 7'((distance > REACH) ? REACH : distance);
      end
    end
    return spread;
  endfunction

  // Significand of a term and the window bit of its lowest bit. A product
  // carries 2F fraction bits and the incoming value 23.
  function automatic logic [23:0] term_bits(fp_spread_t spread, int term);
    if (!spread.live[term]) return '0;
    if (term == 4) return {1'b1, spread.fraction};
    return 24'(spread.product[term]);
  endfunction

  function automatic int term_place(logic [3:0] fmt, fp_spread_t spread, int term);
    int fraction;
    fraction = (term == 4) ? 23 : 2 * fraction_bits(fmt);
    return WINDOW_LOW - fraction - int'(spread.distance[term]);
  endfunction

  // Term with its lowest bit at window bit shift, bits shifted out ORed
  // into bit 0
  function automatic logic [127:0] align(logic [23:0] magnitude, int shift);
    logic [127:0] wide;
    logic [127:0] dropped;
    wide = 128'(magnitude);
    if (shift >= 0) return wide << shift;
    if (shift <= -128) return (wide != 0) ? 128'd1 : 128'd0;
    dropped = wide & ((128'd1 << (-shift)) - 128'd1);
    return (wide >> (-shift)) | 128'(dropped != 0);
  endfunction

  // A term is cut when a set bit falls below the window
  function automatic logic lost(logic [23:0] magnitude, int shift);
    if (shift >= 0) return 1'b0;
    if (shift <= -24) return magnitude != '0;
    return (magnitude & ((24'd1 << (-shift)) - 24'd1)) != '0;
  endfunction

  function automatic fp_aligned_t fp_align(logic [3:0] fmt, fp_spread_t spread);
    fp_aligned_t aligned;
    int shift;
    aligned = '0;
    aligned.bypass = spread.bypass;
    aligned.live = spread.live;
    aligned.negative = spread.negative;
    aligned.largest = spread.largest;
    for (int term = 0; term < 5; term++) begin
      shift = term_place(fmt, spread, term);
      aligned.term[term] = 97'(align(term_bits(spread, term), shift));
      aligned.cut[term] = lost(term_bits(spread, term), shift);
    end
    return aligned;
  endfunction

  // Signed sum of the terms that mask selects
  function automatic logic [97:0] signed_sum(fp_aligned_t aligned, logic [4:0] mask);
    logic [97:0] total;
    logic [97:0] size;
    total = '0;
    for (int term = 0; term < 5; term++) begin
      size = 98'(aligned.term[term]);
      if (mask[term]) total = aligned.negative[term] ? total - size : total + size;
    end
    return total;
  endfunction

  // Five terms below 2^94 stay inside 2^97, so 98 bits hold the signed sum
  function automatic fp_window_t fp_sum(fp_aligned_t aligned);
    fp_window_t window;
    window.bypass = aligned.bypass;
    window.live = |aligned.live;
    window.largest = aligned.largest;
    window.sum = signed_sum(aligned, 5'b11111);
    return window;
  endfunction

  // Isolated term rule: exactly one term cut and the others adding up to zero
  function automatic logic fp_isolated(fp_aligned_t aligned);
    return $countones(aligned.cut) == 1 && signed_sum(aligned, ~aligned.cut) == '0;
  endfunction

  // The row with only this term, which then sets E itself
  function automatic fp_spread_t fp_alone(fp_spread_t spread, int term);
    fp_spread_t alone;
    alone = spread;
    alone.live = 5'(1 << term);
    alone.largest = spread.exponent[term];
    alone.distance = '0;
    return alone;
  endfunction

  function automatic fp_partial_t fp_partial(logic [3:0] fmt, fp_spread_t spread);
    fp_partial_t partial;
    fp_aligned_t aligned;
    fp_window_t whole;
    fp_window_t alone;
    aligned = fp_align(fmt, spread);
    whole = fp_sum(aligned);
    partial = '0;
    partial.bypass = whole.bypass;
    partial.live = whole.live;
    partial.largest = whole.largest;
    partial.sum = whole.sum;
    partial.isolated = fp_isolated(aligned);
    for (int term = 0; term < 5; term++) begin
      if (partial.isolated && aligned.cut[term]) begin
        alone = fp_sum(fp_align(fmt, fp_alone(spread, term)));
        partial.alone_largest = alone.largest;
        partial.alone_sum = alone.sum;
      end
    end
    return partial;
  endfunction

  function automatic fp_window_t fp_choose(fp_partial_t partial);
    fp_window_t window;
    window.bypass = partial.bypass;
    window.live = partial.live;
    window.largest = partial.isolated ? partial.alone_largest : partial.largest;
    window.sum = partial.isolated ? partial.alone_sum : partial.sum;
    return window;
  endfunction

  function automatic fp_window_t fp_window(logic [3:0] fmt, fp_spread_t spread);
    return fp_choose(fp_partial(fmt, spread));
  endfunction

  function automatic fp_magnitude_t fp_magnitude(fp_window_t window);
    fp_magnitude_t value;
    value.bypass = window.bypass;
    value.largest = window.largest;
    value.negative = window.sum[97];
    value.magnitude = window.sum[97] ? 97'(-window.sum) : window.sum[96:0];
    return value;
  endfunction

  // Place of the leading one, 0 for a zero magnitude
  function automatic int leading_place(logic [96:0] magnitude);
    int place;
    place = 0;
    for (int index = 0; index < WINDOW; index++) if (magnitude[index]) place = index;
    return place;
  endfunction

  function automatic int leading_zeros(logic [96:0] magnitude);
    return (magnitude == '0) ? WINDOW : WINDOW - 1 - leading_place(magnitude);
  endfunction

  function automatic logic power_of_two(logic [96:0] magnitude);
    return magnitude != '0 && (magnitude & (magnitude - 97'd1)) == '0;
  endfunction

  // Leading one to the top of 24 bits, then the guard bit and the sticky OR
  function automatic fp_normal_t fp_normalize(fp_magnitude_t value);
    fp_normal_t normal;
    logic [96:0] size;
    int lead;

    size = value.magnitude;
    lead = leading_place(size);
    normal.bypass = value.bypass;
    normal.negative = value.negative;
    normal.zero = size == '0;
    if (lead <= 23) begin
      normal.mantissa = 24'(size << (23 - lead));
      normal.guard = 1'b0;
      normal.sticky = 1'b0;
    end else begin
      normal.mantissa = 24'(size >> (lead - 23));
      normal.guard = size[lead-24];
      normal.sticky = (size & ((97'd1 << (lead - 24)) - 97'd1)) != '0;
    end
    normal.exponent = 11'(int'($signed(value.largest)) - WINDOW_LOW + lead);
    return normal;
  endfunction

  // One rounding to nearest even, range checked after it
  function automatic logic [31:0] fp_round(fp_normal_t normal);
    logic [24:0] rounded;
    int exponent;

    if (normal.bypass.nan) return TAD_FP32_QNAN;
    if (normal.bypass.pos_inf) return {1'b0, 8'hff, 23'd0};
    if (normal.bypass.neg_inf) return {1'b1, 8'hff, 23'd0};
    if (normal.zero) return 32'd0;

    rounded = 25'(normal.mantissa) + 25'(normal.guard & (normal.sticky | normal.mantissa[0]));
    exponent = int'($signed(normal.exponent));
    if (rounded[24]) begin
      rounded = rounded >> 1;
      exponent = exponent + 1;
    end
    if (exponent < -126) return {normal.negative, 31'd0};
    if (exponent > 127) return {normal.negative, 8'hff, 23'd0};
    return {normal.negative, 8'(exponent + 127), rounded[22:0]};
  endfunction

  // Flags are the class of the output word
  function automatic logic [2:0] fp_flags(logic [31:0] word);
    logic [2:0] flags;
    flags = '0;
    flags[TAD_FLAG_ZERO] = word[30:23] == 8'd0;
    flags[TAD_FLAG_INF] = word[30:23] == 8'hff && word[22:0] == 23'd0;
    flags[TAD_FLAG_NAN] = word[30:23] == 8'hff && word[22:0] != 23'd0;
    return flags;
  endfunction

endpackage

// Combinational reference of one stage, written from the specification
module tad_mac_ref (
    input  logic [  3:0] tad_mac_ref_fmt,
    input  logic         tad_mac_ref_asigned,
    input  logic         tad_mac_ref_bsigned,
    input  logic [ 31:0] tad_mac_ref_a,
    input  logic [ 31:0] tad_mac_ref_b,
    input  logic [ 31:0] tad_mac_ref_acc,
    input  logic [159:0] tad_mac_ref_int_prod,
    input  logic [ 87:0] tad_mac_ref_fp_prod,
    output logic [ 79:0] tad_mac_ref_int_op_a,
    output logic [ 79:0] tad_mac_ref_int_op_b,
    output logic [ 43:0] tad_mac_ref_fp_op_a,
    output logic [ 43:0] tad_mac_ref_fp_op_b,
    output logic [  3:0] tad_mac_ref_fp_live,
    output logic         tad_mac_ref_special,
    output logic         tad_mac_ref_inf_nan,
    output logic         tad_mac_ref_tiny,
    output logic         tad_mac_ref_inf_zero,
    output logic [ 34:0] tad_mac_ref_int_wide,
    output logic [  4:0] tad_mac_ref_term_cut,
    output logic         tad_mac_ref_isolated,
    output logic [ 31:0] tad_mac_ref_sum,
    output logic [  2:0] tad_mac_ref_flags
);

  `include "tad_defs.vh"

  import tad_mac_fp_ref_pkg::*;

  // Integer path
  logic [ 4:0] int_op_a     [16];
  logic [ 4:0] int_op_b     [16];
  logic [34:0] int_wide;
  logic        int_all_zero;
  logic        int_any_zero;

  always_comb begin
    logic [ 7:0] a_byte;
    logic [ 7:0] b_byte;
    logic [34:0] products;
    logic [34:0] part     [4];
    logic        int4;
    int4 = tad_mac_ref_fmt == TAD_FMT_INT4;
    products = '0;
    int_all_zero = 1'b1;
    int_any_zero = 1'b0;

    for (int slot = 0; slot < 4; slot++) begin
      a_byte = tad_mac_ref_a[8*slot+:8];
      b_byte = tad_mac_ref_b[8*slot+:8];

      // Operand order: low x low, low x high, high x low, high x high
      int_op_a[4*slot+0] = {int4 & tad_mac_ref_asigned & a_byte[3], a_byte[3:0]};
      int_op_b[4*slot+0] = {int4 & tad_mac_ref_bsigned & b_byte[3], b_byte[3:0]};
      int_op_a[4*slot+1] = int_op_a[4*slot+0];
      int_op_b[4*slot+1] = {tad_mac_ref_bsigned & b_byte[7], b_byte[7:4]};
      int_op_a[4*slot+2] = {tad_mac_ref_asigned & a_byte[7], a_byte[7:4]};
      int_op_b[4*slot+2] = int_op_b[4*slot+0];
      int_op_a[4*slot+3] = int_op_a[4*slot+2];
      int_op_b[4*slot+3] = int_op_b[4*slot+1];

      for (int pair = 0; pair < 4; pair++) begin
        part[pair] = 35'(signed'(tad_mac_ref_int_prod[10*(4*slot+pair)+:10]));
      end

      if (int4) begin
        products = products + part[0] + part[3];
        int_all_zero &= (a_byte[3:0] == 4'd0 || b_byte[3:0] == 4'd0) &&
            (a_byte[7:4] == 4'd0 || b_byte[7:4] == 4'd0);
        int_any_zero |= a_byte[3:0] == 4'd0 || b_byte[3:0] == 4'd0 || a_byte[7:4] == 4'd0 ||
            b_byte[7:4] == 4'd0;
      end else begin
        products = products + (part[3] << 8) + ((part[1] + part[2]) << 4) + part[0];
        int_all_zero &= a_byte == 8'd0 || b_byte == 8'd0;
        int_any_zero |= a_byte == 8'd0 || b_byte == 8'd0;
      end
    end

    // Exact sum, which the output wraps to 32 bits
    int_wide = 35'(signed'(tad_mac_ref_acc)) + products;
  end

  // Float terms
  element_t         element_a [4];
  element_t         element_b [4];
  fp_terms_t        fp_row_terms;
  fp_spread_t       fp_row_spread;
  fp_aligned_t      fp_row_aligned;
  fp_normal_t       fp_row_normal;
  logic      [ 3:0] fp_live;
  logic      [31:0] fp_sum;
  logic             fp_any_special;
  logic             fp_any_inf_nan;
  logic             fp_tiny;
  logic             fp_inf_zero;
  logic      [ 4:0] fp_cut;
  logic             fp_isolated_row;

  always_comb begin
    logic [3:0][21:0] product;
    element_t incoming;

    // Classes of the row
    fp_any_special = 1'b0;
    fp_any_inf_nan = 1'b0;
    fp_inf_zero = 1'b0;
    for (int slot = 0; slot < 4; slot++) begin
      element_a[slot] = element_of(tad_mac_ref_fmt, tad_mac_ref_a, slot);
      element_b[slot] = element_of(tad_mac_ref_fmt, tad_mac_ref_b, slot);
      if (slot < element_count(tad_mac_ref_fmt)) begin
        fp_any_special |= element_a[slot].kind != KIND_NORMAL ||
            element_b[slot].kind != KIND_NORMAL;
        fp_any_inf_nan |= element_a[slot].kind inside {KIND_INF, KIND_NAN} ||
            element_b[slot].kind inside {KIND_INF, KIND_NAN};
        fp_inf_zero |= (element_a[slot].kind == KIND_INF && element_b[slot].kind == KIND_ZERO) ||
            (element_a[slot].kind == KIND_ZERO && element_b[slot].kind == KIND_INF);
      end
    end
    incoming = incoming_of(tad_mac_ref_acc);
    fp_any_special |= incoming.kind != KIND_NORMAL;
    fp_any_inf_nan |= incoming.kind inside {KIND_INF, KIND_NAN};

    // The steps of the stage
    for (int slot = 0; slot < 4; slot++) product[slot] = tad_mac_ref_fp_prod[22*slot+:22];
    fp_row_terms = fp_terms(tad_mac_ref_fmt, tad_mac_ref_a, tad_mac_ref_b, tad_mac_ref_acc);
    fp_row_spread = fp_spread(fp_row_terms, product);
    fp_row_aligned = fp_align(tad_mac_ref_fmt, fp_row_spread);
    fp_row_normal = fp_normalize(fp_magnitude(fp_window(tad_mac_ref_fmt, fp_row_spread)));
    fp_sum = fp_round(fp_row_normal);
    fp_live = fp_row_terms.live[3:0];
    fp_cut = fp_row_aligned.cut;
    fp_isolated_row = fp_isolated(fp_row_aligned);
    fp_tiny = !fp_row_normal.zero && $signed(fp_row_normal.exponent) < -126;
  end

  // Outputs
  logic int_row;
  assign int_row = tad_mac_ref_fmt == TAD_FMT_INT4 || tad_mac_ref_fmt == TAD_FMT_INT8;

  always_comb begin
    for (int index = 0; index < 16; index++) begin
      tad_mac_ref_int_op_a[5*index+:5] = int_op_a[index];
      tad_mac_ref_int_op_b[5*index+:5] = int_op_b[index];
    end
    for (int slot = 0; slot < 4; slot++) begin
      tad_mac_ref_fp_op_a[11*slot+:11] = element_a[slot].significand;
      tad_mac_ref_fp_op_b[11*slot+:11] = element_b[slot].significand;
    end
  end

  assign tad_mac_ref_fp_live = fp_live;
  assign tad_mac_ref_term_cut = int_row ? '0 : fp_cut;
  assign tad_mac_ref_isolated = !int_row && !fp_any_inf_nan && fp_isolated_row;
  assign tad_mac_ref_special = int_row ? int_any_zero : fp_any_special;
  assign tad_mac_ref_inf_nan = !int_row && fp_any_inf_nan;
  assign tad_mac_ref_tiny = !int_row && fp_tiny;
  assign tad_mac_ref_inf_zero = !int_row && fp_inf_zero;
  assign tad_mac_ref_int_wide = int_wide;
  assign tad_mac_ref_sum = int_row ? int_wide[31:0] : fp_sum;

  always_comb begin
    tad_mac_ref_flags = '0;
    if (int_row) begin
      tad_mac_ref_flags[TAD_FLAG_ZERO] = int_all_zero;
    end else begin
      tad_mac_ref_flags[TAD_FLAG_ZERO] = fp_sum[30:23] == 8'd0;
      tad_mac_ref_flags[TAD_FLAG_INF]  = fp_sum[30:23] == 8'hff && fp_sum[22:0] == 23'd0;
      tad_mac_ref_flags[TAD_FLAG_NAN]  = fp_sum[30:23] == 8'hff && fp_sum[22:0] != 23'd0;
    end
  end

endmodule
