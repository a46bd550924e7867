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
    output logic [  4:0] tad_mac_ref_term_live,
    output logic [  2:0] tad_mac_ref_term_top,
    output logic [ 11:0] tad_mac_ref_term_reach,
    output logic [ 31:0] tad_mac_ref_sum,
    output logic [  2:0] tad_mac_ref_flags
);

  `include "tad_defs.vh"

  localparam int WINDOW_LOW = 44;

  // Element decode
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

  function automatic int fraction_bits(logic [3:0] fmt);
    case (fmt)
      TAD_FMT_E4M3: return 3;
      TAD_FMT_E5M2: return 2;
      TAD_FMT_BF16: return 7;
      default: return 10;
    endcase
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

  // Term aligned to window bit 0 at 2^(E-44), bits below ORed into bit 0
  function automatic logic [63:0] align(logic [23:0] magnitude, int shift);
    logic [63:0] wide;
    logic [63:0] dropped;
    wide = 64'(magnitude);
    if (shift >= 0) return wide << shift;
    if (shift <= -64) return (wide != 0) ? 64'd1 : 64'd0;
    dropped = wide & ((64'd1 << (-shift)) - 64'd1);
    return (wide >> (-shift)) | 64'(dropped != 0);
  endfunction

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
  element_t        element_a      [4];
  element_t        element_b      [4];
  element_t        incoming;
  logic     [ 3:0] fp_live;
  logic     [31:0] fp_sum;
  logic            fp_any_special;
  logic            fp_any_inf_nan;
  logic            fp_tiny;
  logic            fp_inf_zero;
  logic     [ 4:0] term_live;
  logic     [ 2:0] term_top;
  logic     [11:0] term_reach;

  always_comb begin
    int count;
    int fraction;
    logic nan;
    logic inf_pos;
    logic inf_neg;
    logic finite_any;
    logic signed [11:0] exponent[5];
    logic [23:0] magnitude[5];
    logic negative[5];
    logic live[5];
    logic signed [11:0] largest;
    logic signed [63:0] total;
    logic [63:0] size;
    logic [63:0] kept;
    logic guard;
    logic sticky;
    int lead;
    int result_exponent;
    logic result_sign;
    logic [24:0] rounded;

    count = (tad_mac_ref_fmt == TAD_FMT_BF16 || tad_mac_ref_fmt == TAD_FMT_FP16) ? 2 : 4;
    fraction = fraction_bits(tad_mac_ref_fmt);
    nan = 1'b0;
    inf_pos = 1'b0;
    inf_neg = 1'b0;
    fp_any_special = 1'b0;
    fp_any_inf_nan = 1'b0;
    fp_inf_zero = 1'b0;
    fp_live = '0;

    for (int slot = 0; slot < 4; slot++) begin
      if (count == 2) begin
        element_a[slot] = decode(tad_mac_ref_fmt, tad_mac_ref_a[16*(slot%2)+:16]);
        element_b[slot] = decode(tad_mac_ref_fmt, tad_mac_ref_b[16*(slot%2)+:16]);
      end else begin
        element_a[slot] = decode(tad_mac_ref_fmt, {8'd0, tad_mac_ref_a[8*slot+:8]});
        element_b[slot] = decode(tad_mac_ref_fmt, {8'd0, tad_mac_ref_b[8*slot+:8]});
      end
    end

    // Incoming FP32 value, zero exponent field flushed
    incoming.sign = tad_mac_ref_acc[31];
    incoming.significand = '0;
    incoming.exponent = 10'(int'(tad_mac_ref_acc[30:23]) - 127);
    if (tad_mac_ref_acc[30:23] == 8'd0) incoming.kind = KIND_ZERO;
    else if (tad_mac_ref_acc[30:23] != 8'hff) incoming.kind = KIND_NORMAL;
    else if (tad_mac_ref_acc[22:0] == 23'd0) incoming.kind = KIND_INF;
    else incoming.kind = KIND_NAN;

    // Products of slots 0 to count-1, then the incoming value
    for (int term = 0; term < 5; term++) begin
      live[term] = 1'b0;
      negative[term] = 1'b0;
      magnitude[term] = '0;
      exponent[term] = '0;
    end

    for (int slot = 0; slot < 4; slot++) begin
      if (slot < count) begin
        element_t x;
        element_t y;
        logic sign;
        x = element_a[slot];
        y = element_b[slot];
        sign = x.sign ^ y.sign;
        fp_any_special |= x.kind != KIND_NORMAL || y.kind != KIND_NORMAL;
        fp_any_inf_nan |= x.kind == KIND_INF || x.kind == KIND_NAN || y.kind == KIND_INF ||
            y.kind == KIND_NAN;
        if (x.kind == KIND_NAN || y.kind == KIND_NAN) begin
          nan = 1'b1;
        end else if (x.kind == KIND_INF || y.kind == KIND_INF) begin
          if (x.kind == KIND_ZERO || y.kind == KIND_ZERO) begin
            nan = 1'b1;
            fp_inf_zero = 1'b1;
          end else if (sign) inf_neg = 1'b1;
          else inf_pos = 1'b1;
        end else if (x.kind == KIND_NORMAL && y.kind == KIND_NORMAL) begin
          live[slot] = 1'b1;
          fp_live[slot] = 1'b1;
          negative[slot] = sign;
          magnitude[slot] = 24'(tad_mac_ref_fp_prod[22*slot+:22]);
          exponent[slot] = 12'(x.exponent) + 12'(y.exponent);
        end
      end
    end

    fp_any_special |= incoming.kind != KIND_NORMAL;
    fp_any_inf_nan |= incoming.kind == KIND_INF || incoming.kind == KIND_NAN;
    case (incoming.kind)
      KIND_NAN: nan = 1'b1;
      KIND_INF: begin
        if (incoming.sign) inf_neg = 1'b1;
        else inf_pos = 1'b1;
      end
      KIND_NORMAL: begin
        live[4] = 1'b1;
        negative[4] = incoming.sign;
        magnitude[4] = {1'b1, tad_mac_ref_acc[22:0]};
        exponent[4] = 12'(incoming.exponent);
      end
      default:  ;
    endcase

    // Largest exponent among the live terms
    finite_any = 1'b0;
    largest = '0;
    for (int term = 0; term < 5; term++) begin
      if (live[term] && (!finite_any || exponent[term] > largest)) largest = exponent[term];
      finite_any |= live[term];
    end

    // Term of the largest exponent (the first on a tie) and the largest
    // distance of another live term below it
    term_top = '0;
    term_reach = '0;
    for (int term = 4; term >= 0; term--) begin
      if (live[term] && exponent[term] == largest) term_top = 3'(term);
    end
    for (int term = 0; term < 5; term++) begin
      term_live[term] = live[term];
      if (live[term] && 12'(largest - exponent[term]) > term_reach) begin
        term_reach = 12'(largest - exponent[term]);
      end
    end

    // Aligned sum; a product carries 2F fraction bits, the incoming value 23
    total = '0;
    for (int term = 0; term < 5; term++) begin
      if (live[term]) begin
        int shift;
        if (term == 4) shift = WINDOW_LOW - 23 - int'(largest - exponent[term]);
        else shift = WINDOW_LOW - 2 * fraction - int'(largest - exponent[term]);
        size  = align(magnitude[term], shift);
        total = negative[term] ? total - signed'(size) : total + signed'(size);
      end
    end

    // One rounding to nearest even, range checked after it
    result_sign = total < 0;
    size = result_sign ? 64'(-total) : 64'(total);
    lead = 0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (size[bit_index]) lead = bit_index;
    end

    if (lead <= 23) begin
      rounded = 25'(size << (23 - lead));
    end else begin
      kept = size >> (lead - 23);
      guard = size[lead-24];
      sticky = (size & ((64'd1 << (lead - 24)) - 64'd1)) != 0;
      rounded = 25'(kept) + 25'(guard & (sticky | kept[0]));
    end
    result_exponent = int'(largest) - WINDOW_LOW + lead;
    if (rounded[24]) begin
      rounded = rounded >> 1;
      result_exponent = result_exponent + 1;
    end

    fp_tiny = finite_any && total != 0 && int'(largest) - WINDOW_LOW + lead < -126;

    if (nan || (inf_pos && inf_neg)) fp_sum = TAD_FP32_QNAN;
    else if (inf_pos || inf_neg) fp_sum = {inf_neg, 8'hff, 23'd0};
    else if (!finite_any || total == 0) fp_sum = 32'd0;
    else if (result_exponent < -126) fp_sum = {result_sign, 31'd0};
    else if (result_exponent > 127) fp_sum = {result_sign, 8'hff, 23'd0};
    else fp_sum = {result_sign, 8'(result_exponent + 127), rounded[22:0]};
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
  assign tad_mac_ref_term_live = term_live;
  assign tad_mac_ref_term_top = term_top;
  assign tad_mac_ref_term_reach = term_reach;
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
