// Post-processor with its element lanes: lane rows from the bus to the
// accumulator write port, and last passes through the requantizer to write-back
module tb_elem_ppu (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   checks,
    output int   errors
);

  `include "tad_defs.vh"
  `include "tad_selftest.vh"

  localparam int Pixels = 24;
  localparam int Jobs = 12;
  localparam int FaultLane = 3;
  localparam int SeedUpsetJob = 7;
  localparam int AlarmWait = 12;
  localparam int Entries32 = TAD_CHANNELS / 8;

  logic rst_n = 1'b0;
  logic [3:0] tad_cmd_cfg_ofmt;
  logic tad_cmd_cfg_osigned;
  logic [1:0] tad_cmd_cfg_act;
  logic [7:0] tad_cmd_cfg_ozp;
  logic [7:0] tad_cmd_cfg_cmin;
  logic [7:0] tad_cmd_cfg_cmax;
  logic tad_cmd_cfg_fsat;
  logic [1:0] tad_cmd_cfg_mode;
  logic [2:0] tad_cmd_cfg_ew_op;
  logic [15:0] tad_cmd_cfg_ew_sa;
  logic [15:0] tad_cmd_cfg_ew_sb;
  logic [7:0] tad_cmd_cfg_ew_za;
  logic [7:0] tad_cmd_cfg_ew_zb;
  logic [5:0] tad_cmd_cfg_ew_shift;
  logic tad_cmd_cfg_asigned;
  logic tad_cmd_cfg_bsigned;
  logic tad_opf_param_valid;
  logic tad_opf_param_half;
  logic [2:0] tad_opf_param_index;
  logic [255:0] tad_opf_param_data;
  logic [15:0] tad_opf_param_res;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_bias0;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_bias0_res;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_bias1;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_bias1_res;
  logic tad_opf_tinfo_valid;
  wire tad_ppu_tinfo_ready;
  logic [19:0] tad_opf_tinfo_c_base;
  logic [19:0] tad_opf_tinfo_c_pix_stride;
  logic [19:0] tad_opf_tinfo_c_line_stride;
  logic [8:0] tad_opf_tinfo_out_w;
  logic [8:0] tad_opf_tinfo_pixels;
  logic [TAD_CH_BITS:0] tad_opf_tinfo_nvalid;
  logic tad_opf_tinfo_c_done;
  logic tad_acc_ppu_valid;
  logic [TAD_CHANNELS*32-1:0] tad_acc_ppu_data;
  logic [TAD_CHANNELS*2-1:0] tad_acc_ppu_res;
  logic tad_acc_ppu_psel;
  logic tad_acc_ppu_end;
  logic tad_opf_lane_valid;
  logic tad_opf_lane_first;
  logic tad_opf_lane_last;
  logic [7:0] tad_opf_lane_idx;
  logic tad_opf_lane_psel;
  logic tad_opf_lane_end;
  logic tad_opf_lane_wsel;
  logic [4:0] tad_opf_lane_base;
  logic [255:0] tad_opf_lane_row;
  logic [15:0] tad_opf_lane_row_res;
  logic [1:0] tad_opf_lane_check;
  logic tad_opf_lane_w_valid;
  logic tad_opf_lane_w_half;
  logic [TAD_CH_BITS-1:0] tad_opf_lane_w_ch;
  logic [1:0] tad_opf_lane_w_byte;
  logic [31:0] tad_opf_lane_w_word;
  logic [1:0] tad_opf_lane_w_res;
  logic [1:0] tad_opf_lane_w_check;
  logic [TAD_CHANNELS*32-1:0] tad_acc_seed;
  logic [TAD_CHANNELS*2-1:0] tad_acc_seed_res;
  logic [TAD_CHANNELS-1:0] tad_acc_seed_ue = '0;
  wire tad_ppu_credit;
  wire tad_ppu_wb_req;
  wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wb_addr;
  wire [255:0] tad_ppu_wb_data;
  wire [15:0] tad_ppu_wb_res;
  wire [3:0] tad_ppu_wb_mask;
  wire tad_spm_wb_gnt;
  wire tad_ppu_c_done;
  wire tad_ppu_wr_valid_s7;
  wire [TAD_CH_BITS-3:0] tad_ppu_wr_count_s7;
  wire [3:0] tad_ppu_wr_mask_s7;
  wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wr_addr_s7;
  wire tad_ppu_wr_cdone_s7;
  wire tad_ppu_wb_empty;
  logic tad_cmd_flush;
  wire tad_ppu_idle;
  wire tad_ppu_lane_wr_valid;
  wire [7:0] tad_ppu_lane_wr_idx;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_lane_wr_data;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_lane_wr_res;
  wire tad_ppu_alm_residue;
  wire tad_ppu_alm_transport;
  wire tad_ppu_alm_lane_transport;
  logic tad_res_st_invert;
  wire tad_ppu_st_all;
  wire [TAD_ST_ELEM_CHECKS-1:0] tad_ppu_st_elem;
  wire tad_ppu_row_take;
  wire tad_ppu_in_end;
  wire [19:0] tad_ppu_cur_pix;
  wire tad_ppu_head_c_done;
  wire [TAD_CH_BITS:0] tad_ppu_head_nvalid;
  wire tad_ppu_fill;
  wire tad_ppu_tinfo_empty;

  tad_ppu u_dut (.*);

  assign tad_spm_wb_gnt = tad_ppu_wb_req;

  function automatic logic [1:0] residue(longint value);
    longint r;
    r = value % 3;
    return 2'(r < 0 ? r + 3 : r);
  endfunction

  function automatic longint int8(logic [7:0] value, bit is_signed);
    return is_signed ? longint'($signed(value)) : longint'(value);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_elem_ppu: %s", what);
    end
  endfunction

  // job state of the reference
  logic [7:0] weight[2][TAD_CHANNELS];
  logic [15:0] scale[2][TAD_CHANNELS];
  logic [5:0] shift[2][TAD_CHANNELS];
  logic [31:0] acc[Pixels][TAD_CHANNELS];
  logic [31:0] lane_expect[$];
  logic [7:0] lane_expect_idx[$];
  logic [255:0] wb_expect[$];
  logic [3:0] wb_expect_mask[$];
  bit wb_expect_upset[$];
  int lane_expect_cycle[$];
  bit seed_upset = 1'b0;
  bit flush_test = 1'b0;
  int flush_cycle = 0;
  int writes_after_flush = 0;
  int cycle = 0;
  int alarm_residue = 0;
  int alarm_transport = 0;
  int alarm_lane = 0;
  logic [TAD_ST_ELEM_CHECKS-1:0] st_seen = '0;

  // Check bits of the lane bus and the weight bus, as tad_opf forms them,
  // with a flip of the parity on one row of job 4 and on the first weight word
  bit side_flip = 1'b0;
  bit w_side_flip = 1'b0;
  int side_fault_row = -1;

  always_comb begin
    tad_opf_lane_check = {
      tad_opf_lane_valid,
      side_flip ^ (^{tad_opf_lane_first, tad_opf_lane_last, tad_opf_lane_idx, tad_opf_lane_psel,
                     tad_opf_lane_end, tad_opf_lane_wsel, tad_opf_lane_base})
    };
    tad_opf_lane_w_check = {
      tad_opf_lane_w_valid,
      w_side_flip ^ (^{tad_opf_lane_w_half, tad_opf_lane_w_ch, tad_opf_lane_w_byte})
    };
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tad_ppu_alm_residue) alarm_residue++;
    if (rst_n && tad_ppu_alm_transport) alarm_transport++;
    if (rst_n && tad_ppu_alm_lane_transport) alarm_lane++;
    if (rst_n) st_seen |= tad_ppu_st_elem;
  end

  // Accumulator writes and write-back entries in the order they come out
  always @(negedge clk) begin
    if (rst_n && tad_ppu_lane_wr_valid && flush_test && cycle > flush_cycle) begin
      check(tad_ppu_lane_wr_idx === 8'(writes_after_flush + 1), $sformatf(
            "row %0d written after the flush out of order", tad_ppu_lane_wr_idx));
      check(cycle == flush_cycle + writes_after_flush + 1, $sformatf(
            "row %0d written after the flush off the timeline", tad_ppu_lane_wr_idx));
      writes_after_flush++;
    end
    if (rst_n && tad_ppu_lane_wr_valid && !flush_test) begin
      logic [31:0] want;
      check(lane_expect_idx.size() > 0, "accumulator write with none expected");
      if (lane_expect_idx.size() > 0) begin
        check(tad_ppu_lane_wr_idx === lane_expect_idx.pop_front(), "accumulator write row");
        check(cycle == lane_expect_cycle.pop_front() + TAD_ELEM_LAT, $sformatf(
              "accumulator write of row %0d off the timeline", tad_ppu_lane_wr_idx));
        for (int n = 0; n < TAD_CHANNELS; n++) begin
          want = lane_expect.pop_front();
          check(tad_ppu_lane_wr_data[32*n+:32] === want, $sformatf(
                "row %0d channel %0d: lane wrote %08x, expected %08x",
                tad_ppu_lane_wr_idx,
                n,
                tad_ppu_lane_wr_data[32*n+:32],
                want
                ));
          check(tad_ppu_lane_wr_res[2*n+:2] === residue(longint'(want)), "lane write residue");
        end
      end
    end
    if (rst_n && tad_ppu_wb_req && tad_spm_wb_gnt) begin
      logic [255:0] data;
      logic [  3:0] mask;
      check(wb_expect.size() > 0, "write-back with none expected");
      if (wb_expect.size() > 0) begin
        data = wb_expect.pop_front();
        mask = wb_expect_mask.pop_front();
        if (wb_expect_upset.pop_front()) mask = 4'h0;
        check(mask == 4'h0 || tad_ppu_wb_mask === mask, $sformatf(
              "write-back mask %x, expected %x", tad_ppu_wb_mask, mask));
        for (int w = 0; w < 4; w++) begin
          if (mask[w]) begin
            check(tad_ppu_wb_data[64*w+:64] === data[64*w+:64], $sformatf(
                  "write-back word %0d: %016x, expected %016x",
                  w,
                  tad_ppu_wb_data[64*w+:64],
                  data[64*w+:64]
                  ));
          end
        end
      end
    end
  end

  // Lane result from the formulas of the job types
  function automatic logic [31:0] lane_result(bit ew, logic [2:0] op, bit first, bit asigned,
                                              bit bsigned, logic [7:0] w, logic [7:0] x,
                                              logic [31:0] seed);
    longint m;
    longint s;
    s = longint'($signed(seed));
    if (!ew) return 32'(longint'(seed) + int8(w, bsigned) * int8(x, asigned));
    if (first)
      return 32'(longint'(tad_cmd_cfg_ew_sa) * (int8(
          x, asigned
      ) - int8(
          tad_cmd_cfg_ew_za, asigned
      )));
    m = longint'(tad_cmd_cfg_ew_sb) * (int8(x, bsigned) - int8(tad_cmd_cfg_ew_zb, bsigned));
    case (op)
      TAD_EW_ADD: return 32'(s + m);
      TAD_EW_SUB: return 32'(s - m);
      TAD_EW_MUL: return 32'(s * m);
      TAD_EW_MAX: return 32'((s > m) ? s : m);
      default: return 32'((s < m) ? s : m);
    endcase
  endfunction

  // Requantization to INT8
  function automatic logic [7:0] requant8(logic [31:0] r, longint scale, int shift, bit osigned,
                                          logic [7:0] zp);
    longint v;
    int h;
    h = shift > 47 ? 47 : shift;
    v = longint'($signed(r)) * scale;
    if (h > 0) v = (v + (longint'(1) << (h - 1))) >>> h;
    v += int8(zp, osigned);
    if (osigned) v = v > 127 ? 127 : v < -128 ? -128 : v;
    else v = v > 255 ? 255 : v < 0 ? 0 : v;
    return 8'(v);
  endfunction

  task automatic idle_inputs();
    tad_opf_lane_valid   = 1'b0;
    tad_opf_lane_w_valid = 1'b0;
    tad_opf_tinfo_valid  = 1'b0;
  endtask

  task automatic load_weights();
    for (int h = 0; h < 2; h++) begin
      for (int n = 0; n < TAD_CHANNELS; n++) begin
        @(negedge clk);
        tad_opf_lane_w_valid = 1'b1;
        w_side_flip = h == 0 && n == 0;
        tad_opf_lane_w_half = h[0];
        tad_opf_lane_w_ch = n[TAD_CH_BITS-1:0];
        tad_opf_lane_w_byte = 2'($urandom);
        tad_opf_lane_w_word = $urandom;
        tad_opf_lane_w_res = residue(longint'(tad_opf_lane_w_word));
        weight[h][n] = tad_opf_lane_w_word[8*tad_opf_lane_w_byte+:8];
      end
    end
    @(negedge clk);
    tad_opf_lane_w_valid = 1'b0;
    w_side_flip = 1'b0;
  endtask

  // One pass over every pixel. A last pass leaves gaps so that the output
  // buffer drains as fast as rows enter it.
  task automatic run_pass(bit ew, bit first, bit last, bit wsel, bit psel, int nvalid, bit wide,
                          int fault_row);
    logic [4:0] base;
    base = 5'($urandom);
    for (int q = 0; q < Pixels; q++) begin
      logic [255:0] entry;
      @(negedge clk);
      tad_opf_lane_valid = 1'b1;
      side_flip = last && q == side_fault_row;
      tad_opf_lane_first = first;
      tad_opf_lane_last  = last;
      tad_opf_lane_idx   = 8'(q);
      tad_opf_lane_psel  = psel;
      tad_opf_lane_end   = last && q == Pixels - 1;
      tad_opf_lane_wsel  = wsel;
      tad_opf_lane_base  = base;
      for (int w = 0; w < 8; w++) begin
        tad_opf_lane_row[32*w+:32]   = $urandom;
        tad_opf_lane_row_res[2*w+:2] = residue(longint'(tad_opf_lane_row[32*w+:32]));
      end
      for (int n = 0; n < TAD_CHANNELS; n++) begin
        logic [31:0] seed;
        logic [ 7:0] x;
        seed = first ? $urandom : acc[q][n];
        tad_acc_seed[32*n+:32] = seed;
        tad_acc_seed_res[2*n+:2] = residue(longint'(seed));
        x = tad_opf_lane_row[8*((int'(base)+n)%32)+:8];
        acc[q][n] = lane_result(
            ew,
            tad_cmd_cfg_ew_op,
            first,
            tad_cmd_cfg_asigned,
            tad_cmd_cfg_bsigned,
            weight[wsel][n],
            x,
            seed
        );
        if (!last) begin
          lane_expect.push_back(acc[q][n]);
        end
      end
      if (!last) begin
        lane_expect_idx.push_back(8'(q));
        lane_expect_cycle.push_back(cycle);
      end

      // expected write-back of a last pass, channels from nvalid on as zero
      if (last && wide) begin
        for (int e = 0; e < Entries32; e++) begin
          for (int c = 0; c < 8; c++) begin
            entry[32*c+:32] = (8 * e + c < nvalid) ? acc[q][8*e+c] : 32'd0;
          end
          wb_expect.push_back(entry);
          wb_expect_mask.push_back(4'hf);
          wb_expect_upset.push_back(q == fault_row);
        end
      end else if (last) begin
        entry = '0;
        for (int n = 0; n < TAD_CHANNELS; n++) begin
          if (n >= nvalid) entry[8*n+:8] = 8'd0;
          else if (ew) begin
            entry[8*n+:8] = requant8(acc[q][n], 1, int'(tad_cmd_cfg_ew_shift), tad_cmd_cfg_osigned,
                                     tad_cmd_cfg_ozp);
          end else begin
            entry[8*n+:8] = requant8(
                acc[q][n],
                longint'(scale[psel][n]),
                int'(shift[psel][n]),
                tad_cmd_cfg_osigned,
                tad_cmd_cfg_ozp
            );
          end
        end
        wb_expect.push_back(entry);
        wb_expect_mask.push_back(4'hf);
        wb_expect_upset.push_back(q == fault_row);
      end

      if (q == fault_row) begin
        fork
          begin
            repeat (4) @(posedge clk);
            #1;
            if (seed_upset) begin
              u_dut.g_elem[FaultLane].u_elem.tad_ppu_elem_seed_s4[0] =
                  ~u_dut.g_elem[FaultLane].u_elem.tad_ppu_elem_seed_s4[0];
            end else begin
              u_dut.g_elem[FaultLane].u_elem.tad_ppu_elem_prod_s4[0] =
                  ~u_dut.g_elem[FaultLane].u_elem.tad_ppu_elem_prod_s4[0];
            end
          end
        join_none
      end
      if (last && wide) begin
        repeat (Entries32 - 1) begin
          @(negedge clk);
          tad_opf_lane_valid = 1'b0;
        end
      end
    end
    @(negedge clk);
    tad_opf_lane_valid = 1'b0;
  endtask

  // Parameter table, both halves. Only the scale and shift matter here,
  // because the testbench drives the seeds itself.
  task automatic load_params();
    for (int h = 0; h < 2; h++) begin
      for (int index = 0; index < TAD_CHANNELS / 4; index++) begin
        @(negedge clk);
        tad_opf_param_valid = 1'b1;
        tad_opf_param_half  = h[0];
        tad_opf_param_index = 3'(index);
        for (int slot = 0; slot < 4; slot++) begin
          int n;
          n = 4 * index + slot;
          scale[h][n] = 16'($urandom);
          shift[h][n] = 6'($urandom_range(0, 47));
          tad_opf_param_data[64*slot+:64] = {10'd0, shift[h][n], scale[h][n], 32'($urandom)};
        end
        for (int w = 0; w < 8; w++) begin
          tad_opf_param_res[2*w+:2] = residue(longint'(tad_opf_param_data[32*w+:32]));
        end
      end
    end
    @(negedge clk);
    tad_opf_param_valid = 1'b0;
  endtask

  task automatic run_job(int job);
    bit ew;
    bit wide;
    bit psel;
    int nvalid;
    int passes;
    int fault_row;
    int residue_before;
    int transport_before;
    int lane_before;
    ew = job % 2 == 1;
    wide = !ew && job % 4 != 2;
    psel = job / 4 % 2 == 1;
    nvalid = TAD_CHANNELS - (job % 4);
    passes = ew ? 2 : 1 + job % 4;
    fault_row = (job == 3 || job == 4 || job == SeedUpsetJob) ? Pixels / 2 : -1;
    side_fault_row = (job == 4) ? Pixels / 2 + 1 : -1;
    seed_upset = job == SeedUpsetJob;

    @(negedge clk);
    tad_cmd_cfg_mode = ew ? TAD_MODE_EW : TAD_MODE_DW;
    tad_cmd_cfg_ofmt = wide ? TAD_FMT_INT32 : TAD_FMT_INT8;
    tad_cmd_cfg_osigned = $urandom_range(0, 1);
    tad_cmd_cfg_ozp = 8'($urandom);
    tad_cmd_cfg_ew_op = 3'(job / 2 % 5);
    tad_cmd_cfg_ew_sa = 16'($urandom);
    tad_cmd_cfg_ew_sb = 16'($urandom);
    tad_cmd_cfg_ew_za = 8'($urandom);
    tad_cmd_cfg_ew_zb = 8'($urandom);
    tad_cmd_cfg_ew_shift = 6'($urandom_range(0, 63));
    tad_cmd_cfg_asigned = $urandom_range(0, 1);
    tad_cmd_cfg_bsigned = $urandom_range(0, 1);
    tad_res_st_invert = job == Jobs - 1;
    repeat (2) @(negedge clk);

    tad_opf_tinfo_valid = 1'b1;
    tad_opf_tinfo_c_base = 20'd0;
    tad_opf_tinfo_c_pix_stride = wide ? 20'(4 * TAD_CHANNELS) : 20'd32;
    tad_opf_tinfo_c_line_stride = tad_opf_tinfo_c_pix_stride * Pixels;
    tad_opf_tinfo_out_w = 9'(Pixels);
    tad_opf_tinfo_pixels = 9'(Pixels);
    tad_opf_tinfo_nvalid = (TAD_CH_BITS + 1)'(nvalid);
    tad_opf_tinfo_c_done = 1'b1;
    @(negedge clk);
    tad_opf_tinfo_valid = 1'b0;

    residue_before = alarm_residue;
    transport_before = alarm_transport;
    lane_before = alarm_lane;
    for (int p = 0; p < passes; p++) begin
      run_pass(ew, p == 0, p == passes - 1, p[0], psel, nvalid, wide,
               (p == passes - 1) ? fault_row : -1);
    end
    repeat (Pixels * Entries32 + 40) @(negedge clk);
    check(lane_expect_idx.size() == 0, $sformatf(
          "job %0d: %0d accumulator writes missing", job, lane_expect_idx.size()));
    check(wb_expect.size() == 0, $sformatf(
          "job %0d: %0d write-back entries missing", job, wb_expect.size()));
    lane_expect.delete();
    lane_expect_idx.delete();
    lane_expect_cycle.delete();
    wb_expect.delete();
    wb_expect_mask.delete();
    wb_expect_upset.delete();

    // The upset row also reaches the requantizer with the residue the lane
    // predicted, so its input check sees the wrong word as a transport fault.
    // Jobs 3 and 4 subtract and add. After a multiply the wrong word keeps its
    // residue whenever the seed is a multiple of 3, and only the product check
    // sees it.
    if (seed_upset) begin
      check(alarm_lane > lane_before, $sformatf(
            "job %0d: seed upset in lane %0d raised no transport alarm", job, FaultLane));
    end else if (fault_row >= 0) begin
      check(alarm_residue > residue_before, $sformatf(
            "job %0d: product upset in lane %0d raised no residue alarm", job, FaultLane));
      check(alarm_transport > transport_before, $sformatf(
            "job %0d: upset result passed the requantizer input check", job));
    end else if (tad_res_st_invert) begin
      check(alarm_residue > residue_before, "inverted lane predictions raised no residue alarm");
      check(st_seen[TAD_ST_ELEM_PROD] && st_seen[TAD_ST_ELEM_SUM] && st_seen[TAD_ST_ELEM_WORD]
            && st_seen[TAD_ST_ELEM_BYTE], $sformatf(
            "self-test pulses %b miss a lane check", st_seen));
      check(alarm_lane > lane_before, "inverted lane transport checks raised no alarm");
      tad_res_st_invert = 1'b0;
      @(negedge clk);
      @(negedge clk);
      check(tad_ppu_st_elem === '0, "self-test pulse after the self-test");
    end else begin
      check(alarm_residue == residue_before, $sformatf("job %0d: residue alarm on a clean job", job
            ));
      check(st_seen === '0, $sformatf("self-test pulses %b outside the self-test", st_seen));
      check(alarm_lane == lane_before, $sformatf("job %0d: lane transport alarm", job));
    end
    if (fault_row < 0) begin
      check(alarm_transport == transport_before, $sformatf("job %0d: transport alarm", job));
    end
    if (side_fault_row >= 0) begin
      check(alarm_lane > lane_before, $sformatf(
            "job %0d: lane bus parity flip raised no lane transport alarm", job));
    end
    check(tad_ppu_idle === 1'b1, $sformatf("job %0d: post-processor not idle", job));
  endtask

  // Middle-pass rows in the lanes when the flush rises still write the
  // accumulator on the timeline, as array rows do. The flush stops issue, so
  // no row follows it.
  task automatic run_flush();
    @(negedge clk);
    tad_cmd_cfg_mode = TAD_MODE_DW;
    flush_test = 1'b1;
    for (int q = 0; q <= TAD_ELEM_LAT; q++) begin
      if (q == TAD_ELEM_LAT) begin
        tad_cmd_flush = 1'b1;
        flush_cycle   = cycle;
      end
      tad_opf_lane_valid = q < TAD_ELEM_LAT;
      tad_opf_lane_first = 1'b1;
      tad_opf_lane_last  = 1'b0;
      tad_opf_lane_idx   = 8'(q);
      tad_opf_lane_end   = 1'b0;
      @(negedge clk);
      tad_cmd_flush = 1'b0;
    end
    tad_opf_lane_valid = 1'b0;
    repeat (TAD_PASS_SPACING + 4) @(negedge clk);
    check(
        writes_after_flush == TAD_ELEM_LAT - 1, $sformatf(
        "%0d accumulator writes after the flush, expected %0d", writes_after_flush, TAD_ELEM_LAT - 1
        ));
    check(tad_ppu_idle === 1'b1, "post-processor not idle after the flush");
    flush_test = 1'b0;
  endtask

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    tad_cmd_cfg_act = TAD_ACT_NONE;
    tad_cmd_cfg_cmin = 8'd0;
    tad_cmd_cfg_cmax = 8'd0;
    tad_cmd_cfg_fsat = 1'b0;
    tad_cmd_cfg_mode = TAD_MODE_ARRAY;
    tad_cmd_cfg_ofmt = TAD_FMT_INT32;
    tad_opf_param_valid = 1'b0;
    tad_opf_param_half = 1'b0;
    tad_opf_param_index = 3'd0;
    tad_opf_param_data = '0;
    tad_opf_param_res = '0;
    tad_acc_ppu_valid = 1'b0;
    tad_acc_ppu_data = '0;
    tad_acc_ppu_res = '0;
    tad_acc_ppu_psel = 1'b0;
    tad_acc_ppu_end = 1'b0;
    tad_cmd_flush = 1'b0;
    tad_res_st_invert = 1'b0;
    idle_inputs();
    wait (start);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    load_weights();
    repeat (4) @(negedge clk);
    check(alarm_lane == 1, $sformatf(
          "weight bus parity flip on one word raised %0d lane alarm cycles, expected 1", alarm_lane));
    load_params();
    for (int job = 0; job < Jobs; job++) run_job(job);
    run_flush();
    done = 1'b1;
  end

endmodule
