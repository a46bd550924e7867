// Unit testbench of the stage and the array
module tb_mac;

`include "tad_defs.vh"

  localparam int ClockHalf = 5;
  localparam int Watchdog = 500000;
  localparam int ArrayLat = TAD_STAGES * TAD_L;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int checks = 0;
  int errors = 0;

  always #ClockHalf clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // A longer vector set can raise the limit with +WATCHDOG=cycles
  initial begin
    int limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = Watchdog;
    repeat (limit) @(posedge clk);
    $fatal(1, "tb_mac: watchdog expired after %0d cycles", limit);
  end

  // Reference model
  function automatic longint element(logic [31:0] word, int index, int bits, bit is_signed);
    longint value;
    value = longint'((word >> (index * bits)) & ((32'd1 << bits) - 1));
    if (is_signed && value >= (longint'(1) << (bits - 1))) value -= longint'(1) << bits;
    return value;
  endfunction

  function automatic bit is_int(logic [3:0] fmt);
    return fmt == TAD_FMT_INT4 || fmt == TAD_FMT_INT8;
  endfunction

  // Dot product of one word pair, and whether every product is zero
  function automatic longint dot(logic [31:0] a, logic [31:0] b, logic [3:0] fmt, bit asigned,
                                 bit bsigned, output bit all_zero);
    int bits;
    longint total;
    longint product;
    bits = (fmt == TAD_FMT_INT4) ? 4 : 8;
    total = 0;
    all_zero = 1'b1;
    for (int i = 0; i < 32 / bits; i++) begin
      product = element(a, i, bits, asigned) * element(b, i, bits, bsigned);
      total += product;
      if (product != 0) all_zero = 1'b0;
    end
    return total;
  endfunction

  function automatic logic [1:0] residue(logic [31:0] word);
    return 2'(word % 3);
  endfunction

  function automatic int mod3(longint value);
    return int'(((value % 3) + 3) % 3);
  endfunction

  // Element residues as the column hands them to its stages: INT4 element j
  // in bits 2j+1:2j, INT8 element i in bits 4i+1:4i with the odd slots zero
  function automatic logic [15:0] elem_res(logic [31:0] word, logic [3:0] fmt, bit is_signed);
    logic [15:0] packed_res;
    packed_res = '0;
    if (fmt == TAD_FMT_INT4) begin
      for (int j = 0; j < 8; j++) packed_res[2*j+:2] = 2'(mod3(element(word, j, 4, is_signed)));
    end else begin
      for (int i = 0; i < 4; i++) packed_res[4*i+:2] = 2'(mod3(element(word, i, 8, is_signed)));
    end
    return packed_res;
  endfunction

  // Bypass flags of an FP32 word as a stage hands them on; a zero field
  // stands for zero, so a denormal seed is flushed
  function automatic logic [2:0] fp32_flags(logic [31:0] word);
    logic [2:0] flags;
    flags = '0;
    flags[TAD_FLAG_ZERO] = (word[30:23] == 8'h00);
    flags[TAD_FLAG_INF] = (word[30:23] == 8'hff) && (word[22:0] == 23'd0);
    flags[TAD_FLAG_NAN] = (word[30:23] == 8'hff) && (word[22:0] != 23'd0);
    return flags;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_mac: cycle %0d: %s", cycle, what);
    end
  endfunction

  // Stimulus helpers
  function automatic logic [31:0] random_word(logic [3:0] fmt);
    logic [31:0] word;
    int bits;
    int pick;
    pick = $urandom_range(99);
    if (pick < 4) return 32'h8080_8080;
    if (pick < 8) return 32'h7f7f_7f7f;
    if (pick < 12) return 32'hffff_ffff;
    if (pick < 15) return 32'h0;
    if (pick < 40) return $urandom;
    bits = (fmt == TAD_FMT_INT4) ? 4 : 8;
    word = '0;
    for (int i = 0; i < 32 / bits; i++) begin
      logic [7:0] value;
      case ($urandom_range(6))
        0: value = 8'h00;
        1: value = (bits == 4) ? 8'h7 : 8'h7f;
        2: value = (bits == 4) ? 8'h8 : 8'h80;
        3: value = 8'hff;
        4: value = 8'h01;
        default: value = 8'($urandom);
      endcase
      word |= 32'(value & 8'((16'd1 << bits) - 1)) << (i * bits);
    end
    return word;
  endfunction

  function automatic logic [31:0] random_acc();
    case ($urandom_range(9))
      0: return 32'h7fff_0000 | 32'($urandom_range(16'hffff));
      1: return 32'h8000_0000 | 32'($urandom_range(16'hffff));
      2: return 32'hffff_0000 | 32'($urandom_range(16'hffff));
      3: return 32'($urandom_range(16'hffff));
      4: begin
        case ($urandom_range(3))
          0: return 32'h7fff_ffff;
          1: return 32'h8000_0000;
          2: return 32'hffff_ffff;
          default: return 32'h0;
        endcase
      end
      default: return $urandom;
    endcase
  endfunction

  // Float vectors written by the Python model
  typedef struct {
    string name;
    logic [3:0] fmt;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] acc;
    logic [31:0] sum;
    logic [2:0] flags;
    logic [31:0] exact;
    int bound;
  } fp_vector_t;

  // Bound codes: none (not a normal result), within one ulp, equal
  localparam int BoundNone = 0;
  localparam int BoundUlp = 1;
  localparam int BoundExact = 2;

  fp_vector_t fp_none = '{name: "", fmt: '0, a: '0, b: '0, acc: '0, sum: '0, flags: '0, exact: '0,
                          bound: BoundNone};
  string vector_dir = ".";

  task automatic fp_read(string file_name, ref fp_vector_t list[$]);
    int fd;
    int fields;
    fp_vector_t vector;
    fd = $fopen({vector_dir, "/", file_name}, "r");
    if (fd == 0) $fatal(1, "tb_mac: cannot open %s/%s", vector_dir, file_name);
    while (!$feof(fd)) begin
      fields = $fscanf(fd, "%s %h %h %h %h %h %h %h %h\n", vector.name, vector.fmt, vector.a,
                       vector.b, vector.acc, vector.sum, vector.flags, vector.exact, vector.bound);
      if (fields == 9) list.push_back(vector);
      else if (fields > 0) begin
        $fatal(1, "tb_mac: unreadable line %0d of %s", list.size() + 1, file_name);
      end
    end
    $fclose(fd);
    if (list.size() == 0) $fatal(1, "tb_mac: no vectors in %s", file_name);
  endtask

  function automatic string fmt_name(logic [3:0] fmt);
    case (fmt)
      TAD_FMT_E4M3: return "E4M3";
      TAD_FMT_E5M2: return "E5M2";
      TAD_FMT_BF16: return "BF16";
      TAD_FMT_FP16: return "FP16";
      default: return $sformatf("format %0d", fmt);
    endcase
  endfunction

  // FP32 steps between two words that are not NaN; the two zeros count as one
  function automatic longint fp_steps(logic [31:0] first, logic [31:0] second);
    longint ordered_first;
    longint ordered_second;
    ordered_first = first[31] ? -longint'(first[30:0]) : longint'(first[30:0]);
    ordered_second = second[31] ? -longint'(second[30:0]) : longint'(second[30:0]);
    return (ordered_first > ordered_second) ? ordered_first - ordered_second :
        ordered_second - ordered_first;
  endfunction

  // Single stage
  logic [3:0] mac_fmt = TAD_FMT_INT8;
  logic mac_asigned = 1'b0;
  logic mac_bsigned = 1'b0;
  logic mac_in_valid = 1'b0;
  logic [31:0] mac_a = '0;
  logic [1:0] mac_a_res = '0;
  logic [31:0] mac_a_flip = '0;
  logic [31:0] mac_b = '0;
  logic [1:0] mac_b_res = '0;
  logic [31:0] mac_acc = '0;
  logic [1:0] mac_acc_res = '0;
  logic [2:0] mac_acc_flags = '0;
  wire mac_out_valid;
  wire [31:0] mac_sum;
  wire [1:0] mac_sum_res;
  wire [2:0] mac_flags;
  wire mac_alm_residue;
  wire mac_alm_transport;

  // Column of the single stage, built as the array builds it. The flip mask
  // stands for a fault on the stage's branch of the broadcast A word, behind
  // the column's register and its parity.
  logic [31:0] col_a_s1;
  logic col_a_par_s1;
  logic [1:0] col_a_res_s1;
  logic [31:0] col_flip_s1;
  logic [3:0] col_fmt_s1;
  logic col_asigned_s1;
  logic col_valid_s1 = 1'b0;
  wire col_a_bad_s1;
  wire [15:0] col_a_elem_res_s1;

  always @(posedge clk) begin
    col_valid_s1 <= mac_in_valid;
    if (mac_in_valid) begin
      col_a_s1 <= mac_a;
      col_a_par_s1 <= ^mac_a;
      col_a_res_s1 <= mac_a_res;
      col_flip_s1 <= mac_a_flip;
      col_fmt_s1 <= mac_fmt;
      col_asigned_s1 <= mac_asigned;
    end
  end

  tad_res_chk u_col_chk (
      .tad_res_chk_word    (col_a_s1),
      .tad_res_chk_res     (col_a_res_s1),
      .tad_res_chk_int4    (col_fmt_s1 == TAD_FMT_INT4),
      .tad_res_chk_signed  (col_asigned_s1),
      .tad_res_chk_mismatch(col_a_bad_s1),
      .tad_res_chk_elem_res(col_a_elem_res_s1)
  );

  tad_mac u_mac (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tad_cmd_cfg_afmt     (mac_fmt),
      .tad_cmd_cfg_asigned  (mac_asigned),
      .tad_cmd_cfg_bsigned  (mac_bsigned),
      .tad_mac_in_valid     (mac_in_valid),
      .tad_mac_a_s1         (col_a_s1 ^ col_flip_s1),
      .tad_mac_a_elem_res_s1(col_a_elem_res_s1),
      .tad_mac_a_bad_s1     (col_a_bad_s1),
      .tad_mac_a_par_s1     (col_a_par_s1),
      .tad_mac_b            (mac_b),
      .tad_mac_b_res        (mac_b_res),
      .tad_mac_acc          (mac_acc),
      .tad_mac_acc_res      (mac_acc_res),
      .tad_mac_acc_flags    (mac_acc_flags),
      .tad_res_st_invert    (1'b0),
      .tad_res_st_inv_fp    (1'b0),
      .tad_mac_out_valid    (mac_out_valid),
      .tad_mac_sum          (mac_sum),
      .tad_mac_sum_res      (mac_sum_res),
      .tad_mac_flags        (mac_flags),
      .tad_mac_alm_residue  (mac_alm_residue),
      .tad_mac_alm_transport(mac_alm_transport)
  );

  typedef struct {
    int cycle;
    logic [31:0] sum;
    logic [1:0] sum_res;
    logic [2:0] flags;
    bit check_sum;
    bit check_res;
    bit check_residue_alarm;
    bit transport;
    bit residue_alarm;
    string name;
    logic [3:0] fmt;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] acc;
    logic [31:0] exact;
    int bound;
  } mac_expect_t;

  mac_expect_t mac_queue[$];
  int mac_rows = 0;
  int mac_signed_wraps = 0;
  int mac_unsigned_wraps = 0;
  int mac_negative_sums = 0;
  int mac_transport_faults = 0;
  int mac_fault_kinds[6] = '{0, 0, 0, 0, 0, 0};
  int mac_residue_faults = 0;
  int mac_word_faults = 0;
  int mac_branch_faults = 0;
  int mac_branch_float = 0;
  int mac_branch_changed = 0;
  int mac_branch_residue = 0;
  int mac_branch_silent = 0;
  int mac_branch_even_silent = 0;
  int mac_elem_rows = 0;

  // Element residues of both operands against the model, one row in s1
  always @(posedge clk) begin
    #1;
    if (rst_n && col_valid_s1 && is_int(col_fmt_s1)) begin
      mac_elem_rows++;
      check(col_a_elem_res_s1 === elem_res(col_a_s1, col_fmt_s1, col_asigned_s1), $sformatf(
            "A element residues %h of %h, expected %h", col_a_elem_res_s1, col_a_s1,
            elem_res(col_a_s1, col_fmt_s1, col_asigned_s1)));
      check(u_mac.tad_mac_b_elem_res_s1 === elem_res(u_mac.tad_mac_b_s1, col_fmt_s1,
                                                     u_mac.tad_mac_bsigned_s1), $sformatf(
            "B element residues %h of %h", u_mac.tad_mac_b_elem_res_s1, u_mac.tad_mac_b_s1));
    end
  end

  // Float results against the model, and against the exact sum where the
  // requirement's bound applies
  int fp_rows = 0;
  int fp_bound_rows[3] = '{0, 0, 0};

  function automatic void fp_result(mac_expect_t row);
    string stimulus;
    longint steps;
    stimulus = $sformatf("float case %s: %s A %h B %h incoming %h", row.name, fmt_name(row.fmt),
                         row.a, row.b, row.acc);
    fp_rows++;
    fp_bound_rows[row.bound]++;
    check(mac_sum === row.sum && mac_flags === row.flags, $sformatf(
          "%s: expected %h flags %b, seen %h flags %b", stimulus, row.sum, row.flags, mac_sum,
          mac_flags));
    steps = $isunknown(mac_sum) ? 64'd2 : fp_steps(mac_sum, row.exact);
    if (row.bound == BoundExact) begin
      check(mac_sum === row.exact, $sformatf(
            "%s: result %h, exactly rounded sum %h with every term in the window", stimulus,
            mac_sum, row.exact));
    end
    if (row.bound == BoundUlp) begin
      check(steps <= 1, $sformatf("%s: result %h is %0d steps from the exactly rounded sum %h",
                                  stimulus, mac_sum, steps, row.exact));
    end
  endfunction

  // Rows for which the stage takes the isolated term alone, counted in s4
  int fp_isolated_rows = 0;

  always @(posedge clk) begin
    #1;
    if (rst_n && u_mac.tad_mac_valid_s4 && u_mac.u_fp.u_align.tad_mac_fp_s4 &&
        u_mac.u_fp.u_align.tad_mac_fp_isolated === 1'b1) begin
      fp_isolated_rows++;
    end
  end

  // Output monitor, one cycle at a time
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (mac_queue.size() > 0 && mac_queue[0].cycle + TAD_L == cycle) begin
        mac_expect_t expect_row;
        string label;
        expect_row = mac_queue.pop_front();
        label = is_int(expect_row.fmt) ? "" : $sformatf("float case %s: ", expect_row.name);
        check(mac_out_valid === 1'b1, {label, "stage output missing at TAD_L"});
        if (expect_row.check_sum && is_int(expect_row.fmt)) begin
          check(mac_sum === expect_row.sum, $sformatf(
                "stage sum %h, expected %h", mac_sum, expect_row.sum));
          check(mac_flags === expect_row.flags, $sformatf(
                "stage flags %b, expected %b", mac_flags, expect_row.flags));
        end
        if (expect_row.check_sum && !is_int(expect_row.fmt)) fp_result(expect_row);
        if (expect_row.check_res) begin
          check(mac_sum_res === expect_row.sum_res, $sformatf(
                "%sstage sum residue %0d, expected %0d", label, mac_sum_res, expect_row.sum_res));
        end
        check(mac_alm_transport === expect_row.transport, $sformatf(
              "%stransport alarm %b, expected %b", label, mac_alm_transport, expect_row.transport));
        if (expect_row.check_residue_alarm) begin
          check(mac_alm_residue === expect_row.residue_alarm, $sformatf(
                "%sresidue alarm %b, expected %b", label, mac_alm_residue,
                expect_row.residue_alarm));
        end
      end else begin
        check(mac_out_valid === 1'b0, "stage output without a row");
        check(mac_alm_residue === 1'b0 && mac_alm_transport === 1'b0, "stage alarm without a row");
      end
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // Drive one row in the current cycle. Faults: 1, 2 and 3 carry a wrong
  // residue of A, B or the incoming sum; 4 flips bits of the incoming sum
  // under its right residue; 5 flips bits of the stage's A branch behind the
  // column check.
  task automatic mac_drive(logic [3:0] fmt, bit asigned, bit bsigned, logic [31:0] a,
                           logic [31:0] b, logic [31:0] acc, int fault, logic [1:0] fault_res,
                           logic [31:0] fault_mask = '0, fp_vector_t vector = fp_none);
    mac_expect_t expect_row;
    longint product_sum;
    longint full_sum;
    longint true_sum;
    bit all_zero;
    bit true_zero;
    logic [1:0] acc_res;
    logic [31:0] acc_seen;
    logic [31:0] a_seen;

    mac_fmt = fmt;
    mac_asigned = asigned;
    mac_bsigned = bsigned;
    mac_in_valid = 1'b1;
    acc_seen = (fault == 4) ? acc ^ fault_mask : acc;
    a_seen = (fault == 5) ? a ^ fault_mask : a;
    mac_a = a;
    mac_a_flip = (fault == 5) ? fault_mask : '0;
    mac_b = b;
    mac_acc = acc_seen;
    mac_acc_flags = fp32_flags(acc);
    mac_a_res = (fault == 1) ? fault_res : residue(a);
    mac_b_res = (fault == 2) ? fault_res : residue(b);
    acc_res = residue(acc);
    mac_acc_res = (fault == 3) ? fault_res : acc_res;

    expect_row.cycle = cycle;
    expect_row.check_sum = 1'b1;
    expect_row.check_res = 1'b1;
    expect_row.check_residue_alarm = 1'b1;
    expect_row.transport = (fault == 1) || (fault == 2) || (fault == 3 && fault_res == 2'd3) ||
        (fault == 5 && ^fault_mask);
    if (fault == 5) mac_branch_faults++;
    expect_row.residue_alarm = 1'b0;
    expect_row.name = vector.name;
    expect_row.fmt = fmt;
    expect_row.a = a;
    expect_row.b = b;
    expect_row.acc = acc;
    expect_row.exact = vector.exact;
    expect_row.bound = vector.bound;
    if (is_int(fmt)) begin
      product_sum = dot(a_seen, b, fmt, asigned, bsigned, all_zero);
      full_sum = longint'($signed(acc_seen)) + product_sum;
      expect_row.sum = full_sum[31:0];
      expect_row.flags = {2'b00, all_zero};
      expect_row.sum_res = residue(expect_row.sum);
      if (full_sum > longint'(32'h7fff_ffff) || full_sum < -longint'(32'h8000_0000)) begin
        mac_signed_wraps++;
      end
      if (longint'(acc) + product_sum >= (longint'(1) << 32) || longint'(acc) + product_sum < 0) begin
        mac_unsigned_wraps++;
      end
      if (full_sum < 0) mac_negative_sums++;
      // A wrong carried residue of the incoming sum skews the prediction, so
      // the stage flags it and hands the skew on. Code 3 is a transport fault.
      // A wrong word under a right residue skews the datapath sum instead.
      if (fault == 4 && residue(acc_seen) != acc_res) begin
        expect_row.residue_alarm = 1'b1;
        expect_row.sum_res = 2'((expect_row.sum_res + acc_res + 3 - residue(acc_seen)) % 3);
      end
      // The prediction has the column's residues, so a branch fault shows in
      // the residue whenever it moves the sum by other than a multiple of 3.
      // The parity check adds every odd number of flipped bits.
      if (fault == 5) begin
        true_sum = longint'($signed(acc)) + dot(a, b, fmt, asigned, bsigned, true_zero);
        if (mod3(true_sum) != mod3(full_sum)) begin
          expect_row.residue_alarm = 1'b1;
          expect_row.sum_res = 2'(mod3(longint'(expect_row.sum_res) + true_sum - full_sum));
        end
        if ($countones(fault_mask) == 1 && true_sum != full_sum) begin
          mac_branch_changed++;
          if (mod3(true_sum) != mod3(full_sum)) mac_branch_residue++;
          if (!expect_row.residue_alarm && !expect_row.transport) mac_branch_silent++;
        end
        if (!(^fault_mask) && true_sum != full_sum && !expect_row.residue_alarm) begin
          mac_branch_even_silent++;
        end
      end
      if (fault == 3) begin
        if (fault_res == 2'd3) begin
          expect_row.check_res = 1'b0;
          expect_row.check_residue_alarm = 1'b0;
        end else begin
          expect_row.residue_alarm = 1'b1;
          expect_row.sum_res = 2'((expect_row.sum_res + fault_res + 3 - acc_res) % 3);
        end
      end
    end else begin
      // Float rows carry their residue from the output word, and the stage
      // checks the incoming word against its carried residue. A flipped
      // incoming word therefore raises the transport alarm, and its sum is
      // not the vector's.
      expect_row.sum = vector.sum;
      expect_row.flags = vector.flags;
      expect_row.sum_res = residue(vector.sum);
      if (fault == 3 || fault == 4) expect_row.transport = 1'b1;
      if (fault == 4 || fault == 5) begin
        expect_row.check_sum = 1'b0;
        expect_row.check_res = 1'b0;
      end
      // The product check reads the stage's own A word, so only the parity
      // is expected to see a branch fault
      if (fault == 5) begin
        expect_row.check_residue_alarm = 1'b0;
        mac_branch_float++;
      end
    end
    mac_queue.push_back(expect_row);
    mac_rows++;
  endtask

  task automatic mac_idle();
    mac_in_valid = 1'b0;
    mac_a = $urandom;
    mac_b = $urandom;
    mac_acc = $urandom;
    mac_acc_flags = 3'($urandom);
    mac_a_res = 2'($urandom);
    mac_a_flip = $urandom;
    mac_b_res = 2'($urandom);
    mac_acc_res = 2'($urandom);
  endtask

  task automatic mac_drain();
    mac_idle();
    repeat (TAD_L + 2) tick();
    check(mac_queue.size() == 0, "stage rows left after drain");
  endtask

  // Random rows of one configuration, in bursts and gaps
  task automatic mac_random(logic [3:0] fmt, bit asigned, bit bsigned, int rows, bit mixed,
                            int fault_percent);
    int sent;
    int burst;
    int fault;
    logic [1:0] fault_res;
    logic [1:0] good_res;
    logic [31:0] fault_mask;
    logic [3:0] row_fmt;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] acc;
    sent = 0;
    while (sent < rows) begin
      burst = $urandom_range(1, 24);
      for (int i = 0; i < burst && sent < rows; i++) begin
        row_fmt = fmt;
        if (mixed) begin
          asigned = $urandom_range(1);
          bsigned = $urandom_range(1);
          row_fmt = 4'($urandom_range(1));
        end
        a = random_word(row_fmt);
        b = random_word(row_fmt);
        acc = random_acc();
        fault = 0;
        fault_res = '0;
        fault_mask = '0;
        if ($urandom_range(99) < fault_percent) begin
          fault = $urandom_range(1, 5);
          good_res = residue(fault == 1 ? a : fault == 2 ? b : acc);
          fault_res = ($urandom_range(1) == 0) ? 2'd3 : 2'((good_res + $urandom_range(1, 2)) % 3);
          // Mostly one bit, sometimes a few
          fault_mask = 32'd1 << $urandom_range(31);
          if ($urandom_range(3) == 0) fault_mask |= $urandom & $urandom & $urandom;
          if (fault <= 3) mac_transport_faults++;
          mac_fault_kinds[fault]++;
          if (fault == 4 && is_int(row_fmt) && $countones(fault_mask) == 1) mac_word_faults++;
        end
        mac_drive(row_fmt, asigned, bsigned, a, b, acc, fault, fault_res, fault_mask);
        sent++;
        tick();
      end
      mac_idle();
      repeat ($urandom_range(0, 4)) tick();
    end
  endtask

  // Float vectors in bursts and gaps, with integer rows and transport faults
  // mixed in so that the format changes from row to row
  int fp_int_rows = 0;
  int fp_fault_kinds[6] = '{0, 0, 0, 0, 0, 0};

  task automatic mac_float(fp_vector_t list[$], int fault_percent);
    int next;
    int burst;
    int fault;
    logic [1:0] fault_res;
    logic [1:0] good_res;
    logic [3:0] int_fmt;
    fp_vector_t vector;
    next = 0;
    while (next < list.size()) begin
      burst = $urandom_range(1, 24);
      for (int i = 0; i < burst && next < list.size(); i++) begin
        if (fault_percent > 0 && $urandom_range(9) == 0) begin
          int_fmt = 4'($urandom_range(1));
          mac_drive(int_fmt, $urandom_range(1), $urandom_range(1), random_word(int_fmt),
                    random_word(int_fmt), random_acc(), 0, 2'd0);
          fp_int_rows++;
        end else begin
          vector = list[next];
          next++;
          fault = 0;
          fault_res = '0;
          if ($urandom_range(99) < fault_percent) begin
            fault = $urandom_range(1, 5);
            good_res = residue(fault == 1 ? vector.a : fault == 2 ? vector.b : vector.acc);
            fault_res = ($urandom_range(1) == 0) ? 2'd3 : 2'((good_res + $urandom_range(1, 2)) % 3);
            fp_fault_kinds[fault]++;
          end
          mac_drive(vector.fmt, 1'b0, 1'b0, vector.a, vector.b, vector.acc, fault, fault_res,
                    32'd1 << $urandom_range(31), vector);
        end
        tick();
      end
      mac_idle();
      repeat ($urandom_range(0, 4)) tick();
    end
    mac_drain();
  endtask

  // Cancellation beside a cut term, directed and random
  // The generator counts the rows under the isolated term rule from the exact
  // values, and the stage must take the term alone on exactly those.
  task automatic fp_cancel_test();
    fp_vector_t vectors[$];
    int rows_before;
    int isolated_before;
    int expected;
    int fd;
    fp_read("fp_cancel.txt", vectors);
    fd = $fopen({vector_dir, "/fp_cancel_isolated.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d", expected) != 1) begin
      $fatal(1, "tb_mac: no count in %s/fp_cancel_isolated.txt", vector_dir);
    end
    $fclose(fd);
    rows_before = fp_rows;
    isolated_before = fp_isolated_rows;
    mac_float(vectors, 0);
    check(fp_isolated_rows - isolated_before == expected, $sformatf(
          "the stage took the isolated term alone on %0d rows, the rule covers %0d",
          fp_isolated_rows - isolated_before, expected));
    check(expected > 0, "no cancellation row falls under the isolated term rule");
    $display("tb_mac: cancellation rows %0d, the isolated term taken alone on %0d",
             fp_rows - rows_before, fp_isolated_rows - isolated_before);
  endtask

  // Significand multiplier faults. A row whose elements are all normal goes
  // through the stage alone; in the cycle its multiplier output is on the
  // wire, one bit of the bus is forced (flipped, stuck at 0 or stuck at 1)
  // for that cycle. A bit forced to its own value must leave the row as it
  // was; any other must raise the residue alarm.
  localparam int SlotBits = 22;
  localparam int FaultFlip = 0;
  localparam int FaultStuck0 = 1;
  localparam int FaultStuck1 = 2;

  int mult_faults = 0;
  int mult_alarms = 0;
  int mult_masked = 0;
  logic [4*SlotBits-1:0] mult_forced;

  function automatic int man_bits(logic [3:0] fmt);
    case (fmt)
      TAD_FMT_E4M3: return 3;
      TAD_FMT_E5M2: return 2;
      TAD_FMT_BF16: return 7;
      default: return 10;
    endcase
  endfunction

  function automatic int exp_bits(logic [3:0] fmt);
    case (fmt)
      TAD_FMT_E4M3: return 4;
      TAD_FMT_E5M2: return 5;
      TAD_FMT_BF16: return 8;
      default: return 5;
    endcase
  endfunction

  // Significand with its hidden bit, or -1 when the element is not normal
  function automatic int significand(logic [3:0] fmt, logic [31:0] word, int index);
    int bits;
    int field;
    int mantissa;
    bits = (fmt == TAD_FMT_BF16 || fmt == TAD_FMT_FP16) ? 16 : 8;
    mantissa = int'((word >> (index * bits)) & ((32'd1 << man_bits(fmt)) - 1));
    field = int'((word >> (index * bits + man_bits(fmt))) & ((32'd1 << exp_bits(fmt)) - 1));
    if (field == 0 || (field == (1 << exp_bits(fmt)) - 1 && fmt != TAD_FMT_E4M3)) return -1;
    if (fmt == TAD_FMT_E4M3 && field == 15 && mantissa == 7) return -1;
    return mantissa | (1 << man_bits(fmt));
  endfunction

  function automatic bit all_normal(fp_vector_t vector);
    int slots;
    slots = (vector.fmt == TAD_FMT_BF16 || vector.fmt == TAD_FMT_FP16) ? 2 : 4;
    for (int i = 0; i < slots; i++) begin
      if (significand(vector.fmt, vector.a, i) < 0) return 1'b0;
      if (significand(vector.fmt, vector.b, i) < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The product port of one multiplier, forced for a cycle
  logic [SlotBits-1:0] mult_forced_port;

  task automatic mult_force(int slot, logic [SlotBits-1:0] value);
    mult_forced_port = value;
    case (slot)
      0: force u_mac.u_fp.g_mul[0].u_mul.tad_mac_fp_mul_p = mult_forced_port;
      1: force u_mac.u_fp.g_mul[1].u_mul.tad_mac_fp_mul_p = mult_forced_port;
      2: force u_mac.u_fp.g_mul[2].u_mul.tad_mac_fp_mul_p = mult_forced_port;
      default: force u_mac.u_fp.g_mul[3].u_mul.tad_mac_fp_mul_p = mult_forced_port;
    endcase
  endtask

  task automatic mult_release(int slot);
    case (slot)
      0: release u_mac.u_fp.g_mul[0].u_mul.tad_mac_fp_mul_p;
      1: release u_mac.u_fp.g_mul[1].u_mul.tad_mac_fp_mul_p;
      2: release u_mac.u_fp.g_mul[2].u_mul.tad_mac_fp_mul_p;
      default: release u_mac.u_fp.g_mul[3].u_mul.tad_mac_fp_mul_p;
    endcase
  endtask

  task automatic mac_mult_fault(fp_vector_t vector, int slot, int bit_index, int kind);
    logic [4*SlotBits-1:0] products;
    logic [4*SlotBits-1:0] mask;
    logic [SlotBits-1:0] expected;
    int waited;
    mac_drive(vector.fmt, 1'b0, 1'b0, vector.a, vector.b, vector.acc, 0, 2'd0, '0, vector);
    expected = SlotBits'(significand(vector.fmt, vector.a, slot) *
                         significand(vector.fmt, vector.b, slot));
    tick();
    mac_idle();

    // Find the cycle in which the row's products are on the bus
    waited = 0;
    while ((u_mac.tad_mac_valid_s2 !== 1'b1 ||
            u_mac.u_fp.tad_mac_fp_sig_prod[SlotBits*slot+:SlotBits] !== expected) &&
           waited < TAD_L - 2) begin
      tick();
      waited++;
    end
    products = u_mac.u_fp.tad_mac_fp_sig_prod;
    check(products[SlotBits*slot+:SlotBits] === expected, $sformatf(
          "float case %s: multiplier slot %0d never showed the significand product %h",
          vector.name, slot, expected));

    mask = '0;
    mask[SlotBits*slot+bit_index] = 1'b1;
    case (kind)
      FaultFlip: mult_forced = products ^ mask;
      FaultStuck0: mult_forced = products & ~mask;
      default: mult_forced = products | mask;
    endcase
    mult_force(slot, mult_forced[SlotBits*slot+:SlotBits]);
    mult_faults++;
    if ((kind == FaultStuck0 && !products[SlotBits*slot+bit_index]) ||
        (kind == FaultStuck1 && products[SlotBits*slot+bit_index])) begin
      mult_masked++;
    end else begin
      mult_alarms++;
      mac_queue[$].check_sum = 1'b0;
      mac_queue[$].check_res = 1'b0;
      mac_queue[$].residue_alarm = 1'b1;
    end
    tick();
    mult_release(slot);
    mac_drain();
  endtask

  // Every product bit of every slot of each format, three ways
  task automatic mac_mult_faults(fp_vector_t list[$]);
    logic [3:0] formats[4] = '{TAD_FMT_E4M3, TAD_FMT_E5M2, TAD_FMT_BF16, TAD_FMT_FP16};
    foreach (formats[f]) begin
      fp_vector_t pick[$];
      int slots;
      pick = list.find(v) with (v.fmt == formats[f] && all_normal(v));
      check(pick.size() > 0, $sformatf("no all-normal %s vector", fmt_name(formats[f])));
      if (pick.size() == 0) continue;
      slots = (formats[f] == TAD_FMT_BF16 || formats[f] == TAD_FMT_FP16) ? 2 : 4;
      for (int slot = 0; slot < slots; slot++) begin
        for (int bit_index = 0; bit_index < 2 * (man_bits(formats[f]) + 1); bit_index++) begin
          for (int kind = FaultFlip; kind <= FaultStuck1; kind++) begin
            mac_mult_fault(pick[$urandom_range(pick.size() - 1)], slot, bit_index, kind);
          end
        end
      end
    end
  endtask

  // Every bit of the stage's A input flipped once per format, behind the
  // column. Half the integer rows get B elements that are multiples of 3,
  // which the residue check alone cannot see through.
  task automatic mac_a_branch_sweep(fp_vector_t list[$]);
    logic [3:0] formats[6] = '{TAD_FMT_INT8, TAD_FMT_INT4, TAD_FMT_E4M3, TAD_FMT_E5M2,
                               TAD_FMT_BF16, TAD_FMT_FP16};
    logic [31:0] b;
    foreach (formats[f]) begin
      fp_vector_t pick[$];
      if (!is_int(formats[f])) pick = list.find(v) with (v.fmt == formats[f] && all_normal(v));
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (is_int(formats[f])) begin
          b = random_word(formats[f]);
          if ($urandom_range(1)) begin
            for (int i = 0; i < 8; i++) begin
              if (formats[f] == TAD_FMT_INT4) b[4*i+:4] = 4'(3 * $urandom_range(1, 2));
              else if (i < 4) b[8*i+:8] = 8'(3 * $urandom_range(1, 42));
            end
          end
          mac_drive(formats[f], $urandom_range(1), $urandom_range(1), random_word(formats[f]), b,
                    random_acc(), 5, 2'd0, 32'd1 << bit_index);
        end else if (pick.size() > 0) begin
          fp_vector_t vector;
          vector = pick[$urandom_range(pick.size() - 1)];
          mac_drive(vector.fmt, 1'b0, 1'b0, vector.a, vector.b, vector.acc, 5, 2'd0,
                    32'd1 << bit_index, vector);
        end
        tick();
      end
      mac_drain();
    end
  endtask

  // Flip one bit of an internal sum register under a row in flight and
  // expect the residue alarm with it
  task automatic mac_internal_fault(int stage, int bit_index);
    mac_expect_t expect_row;
    mac_drive(TAD_FMT_INT8, $urandom_range(1), $urandom_range(1), random_word(TAD_FMT_INT8),
              random_word(TAD_FMT_INT8), random_acc(), 0, 2'd0);
    expect_row = mac_queue.pop_back();
    expect_row.check_sum = 1'b0;
    expect_row.check_res = 1'b0;
    expect_row.residue_alarm = 1'b1;
    mac_queue.push_back(expect_row);
    tick();
    mac_idle();
    repeat (stage - 1) tick();
    if (stage == 3) u_mac.tad_mac_dot_sum_s3[bit_index] = ~u_mac.tad_mac_dot_sum_s3[bit_index];
    else u_mac.tad_mac_sum_s4[bit_index] = ~u_mac.tad_mac_sum_s4[bit_index];
    mac_residue_faults++;
    repeat (TAD_L) tick();
  endtask

  // Every INT8 byte pair under every signedness mix, in a random slot
  // beside random neighbours, and every INT4 nibble pair
  task automatic mac_sweep();
    logic [31:0] a;
    logic [31:0] b;
    int slot;
    for (int mix = 0; mix < 4; mix++) begin
      for (int i = 0; i < 256; i++) begin
        for (int j = 0; j < 256; j++) begin
          slot = $urandom_range(3);
          a = $urandom;
          b = $urandom;
          a[8*slot+:8] = 8'(i);
          b[8*slot+:8] = 8'(j);
          mac_drive(TAD_FMT_INT8, mix[0], mix[1], a, b, $urandom, 0, 2'd0);
          tick();
        end
      end
      for (int i = 0; i < 256; i++) begin
        slot = $urandom_range(7);
        a = $urandom;
        b = $urandom;
        a[4*slot+:4] = 4'(i);
        b[4*slot+:4] = 4'(i >> 4);
        mac_drive(TAD_FMT_INT4, mix[0], mix[1], a, b, $urandom, 0, 2'd0);
        tick();
      end
    end
    mac_drain();
  endtask

  task automatic mac_test();
    logic [31:0] corner[6] = '{32'h0, 32'h8080_8080, 32'h7f7f_7f7f, 32'hffff_ffff, 32'h0101_0101,
                               32'h8888_8888};
    // Directed corners of every signedness mix and both integer formats
    for (int cfg = 0; cfg < 8; cfg++) begin
      logic [3:0] fmt;
      fmt = cfg[2] ? TAD_FMT_INT4 : TAD_FMT_INT8;
      foreach (corner[i]) begin
        foreach (corner[j]) begin
          mac_drive(fmt, cfg[0], cfg[1], corner[i], corner[j], 32'h7fff_ff00, 0, 2'd0);
          tick();
          mac_drive(fmt, cfg[0], cfg[1], corner[i], corner[j], 32'h8000_0010, 0, 2'd0);
          tick();
        end
      end
      mac_drain();
    end

    mac_sweep();

    // Random rows per configuration
    for (int cfg = 0; cfg < 8; cfg++) begin
      mac_random(cfg[2] ? TAD_FMT_INT4 : TAD_FMT_INT8, cfg[0], cfg[1], 400, 1'b0, 0);
      mac_drain();
    end

    // Configuration changing row by row, residue faults mixed in
    mac_random(TAD_FMT_INT8, 1'b0, 1'b0, 3000, 1'b1, 8);
    mac_drain();

    // Float vectors, then the same vectors again under transport faults
    begin
      fp_vector_t vectors[$];
      fp_read("fp_vectors.txt", vectors);
      mac_float(vectors, 0);
      mac_float(vectors, 10);
      mac_mult_faults(vectors);
      mac_a_branch_sweep(vectors);
    end
    fp_cancel_test();

    // Datapath faults behind the input registers
    for (int i = 0; i < 20; i++) begin
      mac_internal_fault(3, $urandom_range(34));
      mac_internal_fault(4, $urandom_range(34));
    end
    mac_drain();

    check(mac_signed_wraps > 0, "no stage sum wrapped past 2^31");
    check(mac_unsigned_wraps > 0, "no stage sum wrapped past 2^32");
    check(mac_negative_sums > 0, "no negative stage sum");
    for (int kind = 1; kind < 6; kind++) begin
      check(mac_fault_kinds[kind] > 0, $sformatf("fault kind %0d was never injected", kind));
    end
    check(mac_word_faults > 0, "no one-bit fault of an incoming word");
    check(mac_branch_residue > 0, "no A branch fault was caught by the residue check");
    check(mac_branch_changed > mac_branch_residue,
          "no one-bit A branch fault escaped the residue check");
    $display("tb_mac: stage rows %0d, signed wraps %0d, unsigned wraps %0d, negative sums %0d",
             mac_rows, mac_signed_wraps, mac_unsigned_wraps, mac_negative_sums);
    $display("tb_mac: transport faults %0d, datapath faults %0d", mac_transport_faults,
             mac_residue_faults);
    $display("tb_mac: incoming word faults %0d, one-bit %0d", mac_fault_kinds[4], mac_word_faults);
    $display("tb_mac: A branch faults %0d (float %0d), one-bit integer faults changing the sum %0d",
             mac_branch_faults, mac_branch_float, mac_branch_changed);
    $display("tb_mac: of those the residue check alone missed %0d (%0d%%), and %0d raised no alarm",
             mac_branch_changed - mac_branch_residue,
             100 * (mac_branch_changed - mac_branch_residue) /
                 (mac_branch_changed ? mac_branch_changed : 1),
             mac_branch_silent);
    $display("tb_mac: multi-bit A branch faults of even weight that changed the sum unseen %0d",
             mac_branch_even_silent);
    $display("tb_mac: element residues checked on %0d rows", mac_elem_rows);
    $display("tb_mac: float rows %0d, exact %0d, within one ulp %0d, not bounded %0d",
             fp_rows, fp_bound_rows[BoundExact], fp_bound_rows[BoundUlp],
             fp_bound_rows[BoundNone]);
    $display("tb_mac: float faults by kind %0d/%0d/%0d/%0d/%0d, integer rows between %0d",
             fp_fault_kinds[1], fp_fault_kinds[2], fp_fault_kinds[3], fp_fault_kinds[4],
             fp_fault_kinds[5], fp_int_rows);
    for (int kind = 1; kind < 6; kind++) begin
      check(fp_fault_kinds[kind] > 0, $sformatf("float fault kind %0d was never injected", kind));
    end
    $display("tb_mac: multiplier bit faults %0d, alarm expected %0d, forced to their own value %0d",
             mult_faults, mult_alarms, mult_masked);
    check(u_mac.u_mac_checker.float_rows >= fp_rows,
          "the flag checker of the stage saw fewer float rows than the testbench");
    $display("tb_mac: float rows seen by the stage's flag checker %0d",
             u_mac.u_mac_checker.float_rows);
  endtask

  // Array
  logic [3:0] array_fmt = TAD_FMT_INT8;
  logic array_asigned = 1'b0;
  logic array_bsigned = 1'b0;
  logic [TAD_STAGES-1:0] array_stage_valid = '0;
  logic [TAD_ROW_BITS-1:0] array_a_word = '0;
  logic [TAD_STAGES*2-1:0] array_a_res = '0;
  logic [TAD_CHANNELS*TAD_ROW_BITS-1:0] array_b_word = '0;
  logic [TAD_CHANNELS*TAD_STAGES*2-1:0] array_b_res = '0;
  logic [TAD_CHANNELS*32-1:0] array_seed = '0;
  logic [TAD_CHANNELS*2-1:0] array_seed_res = '0;
  logic [TAD_STAGES-1:0] array_stage_due = '0;
  wire array_valid;
  wire [TAD_CHANNELS*32-1:0] array_sum;
  wire [TAD_CHANNELS*2-1:0] array_sum_res;
  logic [TAD_CHANNELS*3-1:0] array_flags;
  wire array_alm_residue;
  wire array_alm_transport;

  // The array only sees clock edges during its own test, which keeps the
  // long single-stage sweep fast in a cycle-based simulator
  logic array_clock_on = 1'b0;
  wire array_clk = clk & (array_clock_on | ~rst_n);

  tad_array u_array (
      .clk                    (array_clk),
      .rst_n                  (rst_n),
      .tad_cmd_cfg_afmt       (array_fmt),
      .tad_cmd_cfg_asigned    (array_asigned),
      .tad_cmd_cfg_bsigned    (array_bsigned),
      .tad_opf_stage_valid    (array_stage_valid),
      .tad_opf_a_word         (array_a_word),
      .tad_opf_a_res          (array_a_res),
      .tad_opf_b_word         (array_b_word),
      .tad_opf_b_res          (array_b_res),
      .tad_acc_seed           (array_seed),
      .tad_acc_seed_res       (array_seed_res),
      .tad_acc_stage_due      (array_stage_due),
      .tad_res_st_invert      (1'b0),
      .tad_res_st_inv_fp      (1'b0),
      .tad_array_valid        (array_valid),
      .tad_array_sum          (array_sum),
      .tad_array_sum_res      (array_sum_res),
      .tad_array_alm_residue  (array_alm_residue),
      .tad_array_alm_transport(array_alm_transport),
      .tad_array_st_column    ()
  );

  // The array hands on no flags, so the last stage of each channel is read
  always_comb begin
    for (int n = 0; n < TAD_CHANNELS; n++) begin
      array_flags[3*n+:3] = u_array.tad_mac_flags[3*(TAD_STAGES*n+TAD_STAGES-1)+:3];
    end
  end

  typedef struct {
    logic [31:0] a[TAD_STAGES];
    logic [31:0] b[TAD_CHANNELS][TAD_STAGES];
    logic [31:0] seed[TAD_CHANNELS];
    logic [31:0] seed_flip;
    logic [31:0] sum[TAD_CHANNELS];
    logic [1:0] sum_res[TAD_CHANNELS];
    logic [2:0] flags[TAD_CHANNELS];
    int fault;
    int bad_stage;
    int bad_channel;
  } array_row_t;

  // Rows keyed by the cycle their seed enters stage 0, and those cycles kept
  // until the row has left the array, for the valid check
  array_row_t array_rows[int];
  bit array_started[int];
  bit array_transport_due[int];
  bit array_residue_due[int];
  int array_row_count = 0;
  int array_fault_kinds[5] = '{0, 0, 0, 0, 0};

  // Present every stage's operands for the rows in flight this cycle
  task automatic array_present();
    array_stage_valid = '0;
    array_a_word = {TAD_STAGES{$urandom}};
    array_a_res = '0;
    for (int s = 0; s < TAD_STAGES; s++) begin
      array_stage_due[s] = array_started.exists(cycle - (s + 1) * TAD_L);
    end
    if (array_started.exists(cycle - ArrayLat - 1)) array_started.delete(cycle - ArrayLat - 1);
    for (int s = 0; s < TAD_STAGES; s++) begin
      if (array_rows.exists(cycle - s * TAD_L)) begin
        array_row_t row;
        row = array_rows[cycle - s * TAD_L];
        // Fault 4 drops the row's valid at one stage column, so that column
        // hands out no row and the valid check must see it
        array_stage_valid[s] = !(row.fault == 4 && row.bad_stage == s);
        if (row.fault == 4 && row.bad_stage == s) array_transport_due[cycle+TAD_L+2] = 1'b1;
        array_a_word[32*s+:32] = row.a[s];
        array_a_res[2*s+:2] = residue(row.a[s]);
        for (int n = 0; n < TAD_CHANNELS; n++) begin
          array_b_word[32*(TAD_STAGES*n+s)+:32] = row.b[n][s];
          array_b_res[2*(TAD_STAGES*n+s)+:2] = residue(row.b[n][s]);
        end
        // Fault 1 puts a wrong B residue on channel 0, fault 2 a wrong A
        // residue on the column
        if (row.fault == 1 && row.bad_stage == s) begin
          array_b_res[2*s+:2] = 2'((residue(row.b[0][s]) + 1) % 3);
          array_transport_due[cycle+TAD_L+1] = 1'b1;
        end
        if (row.fault == 2 && row.bad_stage == s) begin
          array_a_res[2*s+:2] = 2'((residue(row.a[s]) + 2) % 3);
          array_transport_due[cycle+TAD_L+1] = 1'b1;
        end
      end else begin
        for (int n = 0; n < TAD_CHANNELS; n++) begin
          array_b_word[32*(TAD_STAGES*n+s)+:32] = $urandom;
        end
      end
    end
    // Fault 3 flips seed bits under the right residue. Every stage of the
    // channel then sees a carried residue off by the same amount.
    if (array_rows.exists(cycle)) begin
      for (int n = 0; n < TAD_CHANNELS; n++) begin
        array_seed[32*n+:32] = array_rows[cycle].seed[n];
        array_seed_res[2*n+:2] = residue(array_rows[cycle].seed[n]);
        if (array_rows[cycle].fault == 3 && array_rows[cycle].bad_channel == n) begin
          array_seed[32*n+:32] ^= array_rows[cycle].seed_flip;
          if (is_int(array_fmt)) begin
            for (int s = 0; s < TAD_STAGES; s++) array_residue_due[cycle+(s+1)*TAD_L+1] = 1'b1;
          end
        end
      end
    end else begin
      array_seed = {TAD_CHANNELS{$urandom}};
    end
  endtask

  // Float rows of the array, chained through the eight stages by the model.
  // The file holds 32 channels and the small build takes the first 16.
  array_row_t array_fp_rows[$];

  task automatic array_fp_read(logic [3:0] fmt);
    int fd;
    logic [31:0] word;
    logic [3:0] row_fmt;
    array_row_t row;
    array_fp_rows.delete();
    fd = $fopen({vector_dir, "/fp_array.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_mac: cannot open %s/fp_array.txt", vector_dir);
    while ($fscanf(fd, "%h", row_fmt) == 1) begin
      row.fault = 0;
      for (int s = 0; s < TAD_STAGES; s++) void'($fscanf(fd, "%h", row.a[s]));
      for (int n = 0; n < 32; n++) begin
        void'($fscanf(fd, "%h", word));
        if (n < TAD_CHANNELS) row.seed[n] = word;
        for (int s = 0; s < TAD_STAGES; s++) begin
          void'($fscanf(fd, "%h", word));
          if (n < TAD_CHANNELS) row.b[n][s] = word;
        end
        void'($fscanf(fd, "%h", word));
        if (n < TAD_CHANNELS) row.sum[n] = word;
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "tb_mac: fp_array.txt ends inside a row");
        if (n < TAD_CHANNELS) begin
          row.flags[n] = word[2:0];
          row.sum_res[n] = residue(row.sum[n]);
        end
      end
      if (row_fmt == fmt) array_fp_rows.push_back(row);
    end
    $fclose(fd);
    if (array_fp_rows.size() == 0) $fatal(1, "tb_mac: no array rows of %s", fmt_name(fmt));
  endtask

  function automatic array_row_t array_new_row(int fault);
    array_row_t row;
    longint total;
    bit all_zero;
    logic [31:0] seed_seen;
    if (!is_int(array_fmt)) return array_fp_rows.pop_front();
    row.fault = fault;
    row.bad_stage = $urandom_range(TAD_STAGES - 1);
    row.bad_channel = $urandom_range(TAD_CHANNELS - 1);
    row.seed_flip = 32'd1 << $urandom_range(31);
    for (int s = 0; s < TAD_STAGES; s++) begin
      row.a[s] = random_word(array_fmt);
    end
    // Some rows end with an all-zero word to raise the zero flag
    if ($urandom_range(7) == 0) row.a[TAD_STAGES-1] = '0;
    for (int n = 0; n < TAD_CHANNELS; n++) begin
      row.seed[n] = random_acc();
      seed_seen = row.seed[n];
      if (fault == 3 && row.bad_channel == n) seed_seen ^= row.seed_flip;
      total = longint'($signed(seed_seen));
      for (int s = 0; s < TAD_STAGES; s++) begin
        row.b[n][s] = random_word(array_fmt);
        if (is_int(array_fmt)) begin
          total += dot(row.a[s], row.b[n][s], array_fmt, array_asigned, array_bsigned, all_zero);
        end else begin
          all_zero = 1'b0;
        end
      end
      row.sum[n] = is_int(array_fmt) ? total[31:0] : 32'h0;
      row.sum_res[n] = residue(row.sum[n]);
      if (is_int(array_fmt)) begin
        row.sum_res[n] = 2'((row.sum_res[n] + residue(row.seed[n]) + 3 - residue(seed_seen)) % 3);
      end
      row.flags[n] = {2'b00, all_zero};
    end
    return row;
  endfunction

  // Array result monitor
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (array_rows.exists(cycle - ArrayLat)) begin
        array_row_t row;
        row = array_rows[cycle - ArrayLat];
        // A row that lost a stage is wrong by design and only its alarm counts
        if (row.fault != 4 || row.bad_stage != TAD_STAGES - 1) begin
          check(array_valid === 1'b1, "array valid missing");
        end
        for (int n = 0; n < TAD_CHANNELS && row.fault != 4; n++) begin
          check(array_sum[32*n+:32] === row.sum[n], $sformatf(
                "array channel %0d sum %h, expected %h", n, array_sum[32*n+:32], row.sum[n]));
          check(array_sum_res[2*n+:2] === row.sum_res[n], $sformatf(
                "array channel %0d residue %0d, expected %0d", n, array_sum_res[2*n+:2],
                row.sum_res[n]));
          check(array_flags[3*n+:3] === row.flags[n], $sformatf(
                "array channel %0d flags %b, expected %b", n, array_flags[3*n+:3], row.flags[n]));
        end
        array_rows.delete(cycle - ArrayLat);
      end else begin
        check(array_valid === 1'b0, "array valid without a row");
      end
      if (array_residue_due.exists(cycle)) begin
        array_residue_due.delete(cycle);
        check(array_alm_residue === 1'b1, "array residue alarm missing");
      end else begin
        check(array_alm_residue === 1'b0, "array residue alarm without a fault");
      end
      if (array_transport_due.exists(cycle)) begin
        array_transport_due.delete(cycle);
        check(array_alm_transport === 1'b1, "array transport alarm missing");
      end else begin
        check(array_alm_transport === 1'b0, "array transport alarm without a fault");
      end
    end
  end

  // A row that lost a stage takes the stage's output of the row before, so
  // that row must not be the one with the flipped seed (fault 3)
  task automatic array_block(logic [3:0] fmt, bit asigned, bit bsigned, int rows, int fault_rows);
    int fault_order[4] = '{1, 2, 4, 3};
    int issued;
    array_fmt = fmt;
    array_asigned = asigned;
    array_bsigned = bsigned;
    issued = 0;
    while (issued < rows || array_rows.size() > 0) begin
      if (issued < rows && $urandom_range(3) != 0) begin
        array_rows[cycle] = array_new_row(issued < fault_rows ? fault_order[issued] : 0);
        array_started[cycle] = 1'b1;
        array_fault_kinds[array_rows[cycle].fault]++;
        issued++;
        array_row_count++;
      end
      array_present();
      tick();
    end
    array_present();
    tick();
  endtask

  task automatic array_test();
    logic [3:0] fp_formats[4] = '{TAD_FMT_E4M3, TAD_FMT_E5M2, TAD_FMT_BF16, TAD_FMT_FP16};
    @(negedge clk);
    array_clock_on = 1'b1;
    tick();
    for (int cfg = 0; cfg < 8; cfg++) begin
      array_block(cfg[2] ? TAD_FMT_INT4 : TAD_FMT_INT8, cfg[0], cfg[1], 40, cfg[1] ? 0 : 4);
    end
    foreach (fp_formats[i]) begin
      array_fp_read(fp_formats[i]);
      array_block(fp_formats[i], 1'b0, 1'b0, array_fp_rows.size(), 0);
    end
    check(array_transport_due.size() == 0, "array transport alarms outstanding");
    check(array_residue_due.size() == 0, "array residue alarms outstanding");
    for (int kind = 1; kind < 5; kind++) begin
      check(array_fault_kinds[kind] > 0, $sformatf("array fault kind %0d never injected", kind));
    end
    $display("tb_mac: array rows %0d on %0d channels", array_row_count, TAD_CHANNELS);
    check(u_array.g_channel[0].g_stage[TAD_STAGES-1].u_mac.u_mac_checker.float_rows > 0,
          "the flag checker of the last array stage saw no float row");
    $display("tb_mac: float rows seen by the flag checker of the last array stage %0d",
             u_array.g_channel[0].g_stage[TAD_STAGES-1].u_mac.u_mac_checker.float_rows);
  endtask

  initial begin
    string test_name;
    void'($value$plusargs("VECDIR=%s", vector_dir));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    mac_idle();
    repeat (3) tick();
    rst_n = 1'b1;
    tick();
    if (test_name == "fp_cancel") begin
      fp_cancel_test();
    end else if (test_name == "all") begin
      mac_test();
      array_test();
    end else begin
      $fatal(1, "tb_mac: no test %s", test_name);
    end
    $display("tb_mac: %0d cycles", cycle);
    $display("tb_mac: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $error("tb_mac: failed");
    $finish;
  end

endmodule
