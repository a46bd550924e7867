// Unit testbench of tad_opf

module tb_opf;

  `include "tad_defs.vh"

  localparam int MAX_CYCLES = 200000;
  localparam int PARAM_ROWS = TAD_CHANNELS / 4;

  typedef struct {
    int a_base;
    int ps;
    int ls;
    int band_row0;
    int in_h;
    int in_w;
    int in_c;
    int oh0;
    int rows;
    int out_w;
    int pixels;
    int kh;
    int kw;
    int sh;
    int sw;
    int dh;
    int dw;
    int pt;
    int pl;
    int chunks;
    int pass_count;
    int kr0;
    int kc0;
    int chunk0;
    int b_base;
    int b_ch_stride;
    int param_addr;
    bit load_params;
    bit first_run;
    bit last_run;
    int nvalid;
    int c_base;
    int c_ps;
    int c_ls;
    bit a_rel;
    bit b_rel;
    bit c_done;
    int lane_base;
  } cmd_t;

  typedef struct {
    logic [255:0] a;
    logic [15:0] ares;
    int pass_id;
    int cmd_id;
    int idx;
    bit first;
    bit last;
    bit row_end;
    bit lane;
    bit ew;
    int tap;
    bit psel;
  } row_t;

  typedef struct {
    int   due;
    row_t row;
  } stage_t;

  // DUT ports
  logic clk;
  logic rst_n;
  logic [3:0] tad_cmd_cfg_afmt;
  logic [7:0] tad_cmd_cfg_padv;
  logic tad_cmd_tile_valid;
  wire tad_opf_tile_ready;
  logic [19:0] tad_cmd_tile_a_base;
  logic [19:0] tad_cmd_tile_a_pix_stride;
  logic [19:0] tad_cmd_tile_a_line_stride;
  logic [15:0] tad_cmd_tile_band_row0;
  logic [15:0] tad_cmd_tile_in_h;
  logic [15:0] tad_cmd_tile_in_w;
  logic [15:0] tad_cmd_tile_in_c;
  logic [15:0] tad_cmd_tile_oh0;
  logic [8:0] tad_cmd_tile_rows;
  logic [8:0] tad_cmd_tile_out_w;
  logic [8:0] tad_cmd_tile_pixels;
  logic [3:0] tad_cmd_tile_kh;
  logic [3:0] tad_cmd_tile_kw;
  logic [3:0] tad_cmd_tile_sh;
  logic [3:0] tad_cmd_tile_sw;
  logic [3:0] tad_cmd_tile_dh;
  logic [3:0] tad_cmd_tile_dw;
  logic [3:0] tad_cmd_tile_pt;
  logic [3:0] tad_cmd_tile_pl;
  logic [11:0] tad_cmd_tile_chunks;
  logic [15:0] tad_cmd_tile_pass_count;
  logic [3:0] tad_cmd_tile_kr0;
  logic [3:0] tad_cmd_tile_kc0;
  logic [11:0] tad_cmd_tile_chunk0;
  logic [19:0] tad_cmd_tile_b_base;
  logic [19:0] tad_cmd_tile_b_ch_stride;
  logic [19:0] tad_cmd_tile_param_addr;
  logic tad_cmd_tile_load_params;
  logic tad_cmd_tile_first_run;
  logic tad_cmd_tile_last_run;
  logic [TAD_CH_BITS:0] tad_cmd_tile_nvalid;
  logic [19:0] tad_cmd_tile_c_base;
  logic [19:0] tad_cmd_tile_c_pix_stride;
  logic [19:0] tad_cmd_tile_c_line_stride;
  logic tad_cmd_tile_a_release;
  logic tad_cmd_tile_b_release;
  logic tad_cmd_tile_c_done;
  logic [1:0] tad_cmd_cfg_mode;
  logic [4:0] tad_cmd_tile_lane_base;
  wire tad_opf_row_lane;
  wire tad_opf_lane_valid;
  wire tad_opf_lane_first;
  wire tad_opf_lane_last;
  wire [TAD_ACC_AW-1:0] tad_opf_lane_idx;
  wire tad_opf_lane_psel;
  wire tad_opf_lane_end;
  wire tad_opf_lane_wsel;
  wire [4:0] tad_opf_lane_base;
  wire [TAD_ROW_BITS-1:0] tad_opf_lane_row;
  wire [15:0] tad_opf_lane_row_res;
  wire [1:0] tad_opf_lane_check;
  wire tad_opf_lane_w_valid;
  wire tad_opf_lane_w_half;
  wire [TAD_CH_BITS-1:0] tad_opf_lane_w_ch;
  wire [1:0] tad_opf_lane_w_byte;
  wire [31:0] tad_opf_lane_w_word;
  wire [1:0] tad_opf_lane_w_res;
  wire [1:0] tad_opf_lane_w_check;
  wire tad_opf_a_release;
  wire tad_opf_b_release;
  logic tad_cmd_flush;
  wire tad_opf_idle;
  wire tad_opf_spma_req;
  wire [TAD_SPM_ROW_AW-1:0] tad_opf_spma_addr;
  wire tad_spm_a_gnt;
  wire tad_spm_a_rvalid;
  wire [255:0] tad_spm_a_rdata;
  wire [15:0] tad_spm_a_rres;
  wire tad_spm_a_rerr;
  wire tad_opf_spmb_req;
  wire [TAD_SPM_ROW_AW-1:0] tad_opf_spmb_addr;
  wire tad_spm_b_gnt;
  wire tad_spm_b_rvalid;
  wire [255:0] tad_spm_b_rdata;
  wire [15:0] tad_spm_b_rres;
  wire tad_spm_b_rerr;
  wire [TAD_STAGES-1:0] tad_opf_stage_valid;
  wire [TAD_ROW_BITS-1:0] tad_opf_a_word;
  wire [TAD_STAGES*2-1:0] tad_opf_a_res;
  wire [TAD_CHANNELS*TAD_ROW_BITS-1:0] tad_opf_b_word;
  wire [TAD_CHANNELS*TAD_STAGES*2-1:0] tad_opf_b_res;
  wire tad_opf_row_valid;
  wire tad_opf_row_first;
  wire tad_opf_row_last;
  wire [TAD_ACC_AW-1:0] tad_opf_row_idx;
  wire tad_opf_row_psel;
  wire tad_opf_row_end;
  wire tad_opf_param_valid;
  wire tad_opf_param_half;
  wire [2:0] tad_opf_param_index;
  wire [255:0] tad_opf_param_data;
  wire [15:0] tad_opf_param_res;
  wire tad_opf_tinfo_valid;
  logic tad_ppu_tinfo_ready;
  wire [19:0] tad_opf_tinfo_c_base;
  wire [19:0] tad_opf_tinfo_c_pix_stride;
  wire [19:0] tad_opf_tinfo_c_line_stride;
  wire [8:0] tad_opf_tinfo_out_w;
  wire [8:0] tad_opf_tinfo_pixels;
  wire [TAD_CH_BITS:0] tad_opf_tinfo_nvalid;
  wire tad_opf_tinfo_c_done;
  logic tad_ppu_credit;
  logic [3:0] tad_cmd_cfg_ofmt;
  wire tad_opf_ev_issue;
  wire tad_opf_ev_active;
  wire tad_opf_ev_stall_a;
  wire tad_opf_ev_stall_b;
  wire tad_opf_ev_stall_param;
  wire tad_opf_ev_stall_spacing;
  wire tad_opf_ev_stall_credit;
  wire tad_opf_alm_transport;
  // A address generator outputs for its lockstep copy, left open here
  wire tad_opf_agen_cmd_avail;
  wire [19:0] tad_opf_agen_a_base;
  wire [19:0] tad_opf_agen_pix_stride;
  wire [19:0] tad_opf_agen_line_stride;
  wire [15:0] tad_opf_agen_band_row0;
  wire [15:0] tad_opf_agen_in_h;
  wire [15:0] tad_opf_agen_in_w;
  wire [15:0] tad_opf_agen_in_c;
  wire [15:0] tad_opf_agen_oh0;
  wire [8:0] tad_opf_agen_out_w;
  wire [8:0] tad_opf_agen_pixels;
  wire [3:0] tad_opf_agen_kw;
  wire [3:0] tad_opf_agen_sh;
  wire [3:0] tad_opf_agen_sw;
  wire [3:0] tad_opf_agen_dh;
  wire [3:0] tad_opf_agen_dw;
  wire [3:0] tad_opf_agen_pt;
  wire [3:0] tad_opf_agen_pl;
  wire [11:0] tad_opf_agen_chunks;
  wire [15:0] tad_opf_agen_pass_count;
  wire [3:0] tad_opf_agen_kc0;
  wire [3:0] tad_opf_agen_kr0;
  wire [11:0] tad_opf_agen_chunk0;
  wire tad_opf_agen_release;
  wire tad_opf_agen_cmd_done;
  wire tad_opf_agen_reserve;
  wire tad_opf_agen_alloc;
  wire tad_opf_agen_alloc_pad;
  wire [6:0] tad_opf_agen_alloc_nibbles;
  wire tad_opf_agen_alloc_release;
  wire tad_opf_agen_busy;
  wire tad_opf_aret_space;
  // Issue control and B loader signals for their lockstep copies, left open here
  wire tad_opf_issue_head_avail;
  wire [8:0] tad_opf_issue_pixels;
  wire [15:0] tad_opf_issue_pass_count;
  wire tad_opf_issue_first_run;
  wire tad_opf_issue_last_run;
  wire tad_opf_issue_head_psel;
  wire [19:0] tad_opf_issue_c_base;
  wire [19:0] tad_opf_issue_c_pix_stride;
  wire [19:0] tad_opf_issue_c_line_stride;
  wire [8:0] tad_opf_issue_out_w;
  wire [TAD_CH_BITS:0] tad_opf_issue_nvalid;
  wire tad_opf_issue_c_done;
  wire tad_opf_aret_ready;
  wire [1:0] tad_opf_bload_b_loaded;
  wire [1:0] tad_opf_bload_p_loaded;
  wire tad_opf_issue_fire;
  wire tad_opf_issue_lane;
  wire tad_opf_issue_bsel;
  wire tad_opf_issue_psel;
  wire tad_opf_issue_pass_end;
  wire tad_opf_issue_cmd_end;
  wire tad_opf_issue_busy;
  wire tad_opf_bload_cmd_avail;
  wire [19:0] tad_opf_bload_b_base;
  wire [19:0] tad_opf_bload_ch_stride;
  wire [19:0] tad_opf_bload_param_addr;
  wire tad_opf_bload_load_params;
  wire [15:0] tad_opf_bload_pass_count;
  wire [11:0] tad_opf_bload_chunks;
  wire [11:0] tad_opf_bload_chunk0;
  wire [15:0] tad_opf_bload_in_c;
  wire tad_opf_bload_release;
  wire tad_opf_bload_cmd_done;
  wire tad_opf_bload_psel_valid;
  wire tad_opf_bload_psel;
  wire tad_opf_bload_wr_valid;
  wire tad_opf_bload_wr_half;
  wire [TAD_CH_BITS-1:0] tad_opf_bload_wr_chan;
  wire tad_opf_bload_busy;

  tad_opf dut (.*);

  // Bookkeeping
  int cyc;
  int checks;
  int errors;
  int cmd_count;
  int pass_total;
  cmd_t cmds[int];
  row_t exp_rows[$];
  logic [255:0] exp_b[int];
  stage_t stage_q[TAD_STAGES][$];
  int cmd_psel[int];
  int last_loaded_half;
  int exp_param_cmd[$];
  int exp_tinfo_cmd[$];
  bit tinfo_sent[int];
  int a_rel_end[$];
  int b_rel_end[$];
  int a_reads_exp;
  int b_reads_exp;
  int a_returns;
  int b_returns;
  int a_grants;
  int b_grants;
  bit credit_d1;
  bit credit_d2;
  int issue_time[int];
  int min_gap;
  int gaps_measured;
  int outstanding;
  int max_outstanding;
  int credit_due[$];
  int credit_period;
  int credit_wait;
  int tinfo_block;
  int last_row_cycle;
  int gnt_pct;
  int corrupt_a_at;
  int corrupt_b_at;
  int alarms_exp;
  int alarms_seen;
  int stall_seen[5];
  bit flushing;
  int flush_cycle;
  bit stale_nan;

  // Lane rows and depthwise weights
  typedef struct {
    int pass_id;
    int chan;
    logic [31:0] word;
    int byte_index;
  } weight_t;
  weight_t exp_w[$];
  stage_t lane_q[$];
  logic [7:0] exp_tap[int];
  int w_half[int];
  int lane_wsel[int];
  int half_use[2];
  logic [7:0] wreg[2][TAD_CHANNELS];
  int last_w_pass;
  int last_w_half;
  int lane_rows_seen;
  int weights_seen;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_opf: cycle %0d: %s", cyc, what);
    end
  endtask

  // Scratchpad content encodes the row address. With stale_nan set every
  // byte reads 0x7F, the E4M3 NaN, so only masking can keep it out of a row.
  function automatic logic [255:0] spm_row(input int r);
    logic [255:0] d;
    logic [ 31:0] h;
    if (stale_nan) return {32{8'h7F}};
    for (int w = 0; w < 8; w++) begin
      h = (r * 8 + w) * 32'h9E3779B1;
      h = h ^ (h >> 15);
      d[32*w+:32] = h | 32'h11111111;
    end
    return d;
  endfunction

  function automatic logic [15:0] res16(input logic [255:0] d);
    logic [15:0] r;
    for (int w = 0; w < 8; w++) r[2*w+:2] = 2'(d[32*w+:32] % 3);
    return r;
  endfunction

  function automatic int elems_per_row(input logic [3:0] fmt);
    if (fmt == TAD_FMT_INT4) return 64;
    if (fmt == TAD_FMT_BF16 || fmt == TAD_FMT_FP16) return 16;
    return 32;
  endfunction

  function automatic logic [255:0] mask_row(input logic [255:0] d, input int chunk, input int in_c);
    int e = elems_per_row(tad_cmd_cfg_afmt);
    int bits = 256 / e;
    for (int b = 0; b < 256; b++) if (chunk * e + b / bits >= in_c) d[b] = 1'b0;
    return d;
  endfunction

  function automatic logic [255:0] pad_row();
    if (tad_cmd_cfg_afmt == TAD_FMT_INT4) return {64{tad_cmd_cfg_padv[3:0]}};
    if (tad_cmd_cfg_afmt == TAD_FMT_INT8) return {32{tad_cmd_cfg_padv}};
    return 256'd0;
  endfunction

  function automatic int credit_need();
    int bytes2;
    case (tad_cmd_cfg_ofmt)
      TAD_FMT_INT4: bytes2 = 1;
      TAD_FMT_BF16, TAD_FMT_FP16: bytes2 = 4;
      TAD_FMT_INT32, TAD_FMT_FP32: bytes2 = 8;
      default: bytes2 = 2;
    endcase
    return (TAD_CHANNELS * bytes2 / 2 + 31) / 32;
  endfunction

  // Reference: every (pass, pixel) of a command from the im2col formula
  task automatic expect_cmd(input cmd_t c, input int id);
    int kr = c.kr0;
    int kc = c.kc0;
    int chunk = c.chunk0;
    int reads = 0;
    bit lane = tad_cmd_cfg_mode != TAD_MODE_ARRAY;
    bit dw = tad_cmd_cfg_mode == TAD_MODE_DW;
    bit ew = tad_cmd_cfg_mode == TAD_MODE_EW;
    for (int p = 0; p < c.pass_count; p++) begin
      int pid = pass_total++;
      // Depthwise pass p takes byte p of each channel's own weight row
      if (dw) begin
        for (int n = 0; n < TAD_CHANNELS; n++) begin
          weight_t w;
          logic [255:0] row = spm_row((c.b_base + n * c.b_ch_stride) >> 5);
          w.pass_id = pid;
          w.chan = n;
          w.word = row[32*(p/4)+:32];
          w.byte_index = p % 4;
          exp_w.push_back(w);
          exp_tap[pid*TAD_CHANNELS+n] = row[8*p+:8];
        end
      end
      if (!lane)
        for (int n = 0; n < TAD_CHANNELS; n++)
      exp_b[pid*TAD_CHANNELS+n] =
          mask_row(spm_row((c.b_base + n * c.b_ch_stride + 32 * p) >> 5), chunk, c.in_c);
      for (int q = 0; q < c.pixels; q++) begin
        row_t r;
        int   oh = c.oh0 + q / c.out_w;
        int   ow = q % c.out_w;
        int   ih = oh * c.sh - c.pt + kr * c.dh;
        int   iw = ow * c.sw - c.pl + kc * c.dw;
        if (ih < 0 || ih >= c.in_h || iw < 0 || iw >= c.in_w) begin
          r.a = mask_row(pad_row(), chunk, c.in_c);
        end else begin
          int addr = c.a_base + (ih - c.band_row0) * c.ls + iw * c.ps + 32 * chunk;
          r.a = mask_row(spm_row(addr >> 5), chunk, c.in_c);
          reads++;
        end
        r.ares = res16(r.a);
        r.pass_id = pid;
        r.cmd_id = id;
        r.idx = q;
        r.first = c.first_run && p == 0;
        r.last = c.last_run && p == c.pass_count - 1;
        r.row_end = r.last && q == c.pixels - 1;
        r.lane = lane;
        r.ew = ew;
        r.tap = p;
        exp_rows.push_back(r);
      end
      chunk++;
      if (chunk == c.chunks) begin
        chunk = 0;
        kc++;
        if (kc == c.kw) begin
          kc = 0;
          kr++;
        end
      end
    end
    a_reads_exp += reads;
    if (!ew) b_reads_exp += c.pass_count * TAD_CHANNELS + (c.load_params ? PARAM_ROWS : 0);
    if (c.a_rel) a_rel_end.push_back(a_reads_exp);
    if (c.b_rel) b_rel_end.push_back(b_reads_exp);
    if (c.load_params && !ew) exp_param_cmd.push_back(id);
    if (c.last_run) exp_tinfo_cmd.push_back(id);
  endtask

  task automatic push_cmd(input cmd_t c);
    int id;
    @(negedge clk);
    id = cmd_count++;
    cmds[id] = c;
    expect_cmd(c, id);
    tad_cmd_tile_valid = 1'b1;
    tad_cmd_tile_a_base = 20'(c.a_base);
    tad_cmd_tile_a_pix_stride = 20'(c.ps);
    tad_cmd_tile_a_line_stride = 20'(c.ls);
    tad_cmd_tile_band_row0 = 16'(c.band_row0);
    tad_cmd_tile_in_h = 16'(c.in_h);
    tad_cmd_tile_in_w = 16'(c.in_w);
    tad_cmd_tile_in_c = 16'(c.in_c);
    tad_cmd_tile_oh0 = 16'(c.oh0);
    tad_cmd_tile_rows = 9'(c.rows);
    tad_cmd_tile_out_w = 9'(c.out_w);
    tad_cmd_tile_pixels = 9'(c.pixels);
    tad_cmd_tile_kh = 4'(c.kh);
    tad_cmd_tile_kw = 4'(c.kw);
    tad_cmd_tile_sh = 4'(c.sh);
    tad_cmd_tile_sw = 4'(c.sw);
    tad_cmd_tile_dh = 4'(c.dh);
    tad_cmd_tile_dw = 4'(c.dw);
    tad_cmd_tile_pt = 4'(c.pt);
    tad_cmd_tile_pl = 4'(c.pl);
    tad_cmd_tile_chunks = 12'(c.chunks);
    tad_cmd_tile_pass_count = 16'(c.pass_count);
    tad_cmd_tile_kr0 = 4'(c.kr0);
    tad_cmd_tile_kc0 = 4'(c.kc0);
    tad_cmd_tile_chunk0 = 12'(c.chunk0);
    tad_cmd_tile_b_base = 20'(c.b_base);
    tad_cmd_tile_b_ch_stride = 20'(c.b_ch_stride);
    tad_cmd_tile_param_addr = 20'(c.param_addr);
    tad_cmd_tile_load_params = c.load_params;
    tad_cmd_tile_first_run = c.first_run;
    tad_cmd_tile_last_run = c.last_run;
    tad_cmd_tile_nvalid = (TAD_CH_BITS + 1)'(c.nvalid);
    tad_cmd_tile_c_base = 20'(c.c_base);
    tad_cmd_tile_c_pix_stride = 20'(c.c_ps);
    tad_cmd_tile_c_line_stride = 20'(c.c_ls);
    tad_cmd_tile_a_release = c.a_rel;
    tad_cmd_tile_b_release = c.b_rel;
    tad_cmd_tile_c_done = c.c_done;
    tad_cmd_tile_lane_base = 5'(c.lane_base);
    // Ready is sampled mid-cycle, away from the clock edge
    while (!tad_opf_tile_ready) @(negedge clk);
    @(negedge clk);
    tad_cmd_tile_valid = 1'b0;
  endtask

  function automatic cmd_t gemm(input int m, input int in_c, input int a_base, input int b_base);
    cmd_t c;
    int e = elems_per_row(tad_cmd_cfg_afmt);
    c.a_base = a_base;
    c.chunks = (in_c + e - 1) / e;
    c.ls = 32 * c.chunks;
    c.ps = 32;
    c.band_row0 = 0;
    c.in_h = m;
    c.in_w = 1;
    c.in_c = in_c;
    c.oh0 = 0;
    c.rows = m;
    c.out_w = 1;
    c.pixels = m;
    c.kh = 1;
    c.kw = 1;
    c.sh = 1;
    c.sw = 1;
    c.dh = 1;
    c.dw = 1;
    c.pt = 0;
    c.pl = 0;
    c.pass_count = c.chunks;
    c.kr0 = 0;
    c.kc0 = 0;
    c.chunk0 = 0;
    c.b_base = b_base;
    c.b_ch_stride = 32 * c.chunks;
    c.param_addr = b_base + TAD_CHANNELS * c.b_ch_stride;
    c.load_params = 1;
    c.first_run = 1;
    c.last_run = 1;
    c.nvalid = TAD_CHANNELS;
    c.c_base = 20'h60000 + a_base;
    c.c_ps = 32;
    c.c_ls = 32;
    c.a_rel = 1;
    c.b_rel = 1;
    c.c_done = 1;
    return c;
  endfunction

  // Clock, watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > MAX_CYCLES) begin
      $error("tb_opf: watchdog at cycle %0d", cyc);
      $finish;
    end
  end

  // Scratchpad model, A and B ports
  logic a_gnt_en;
  logic b_gnt_en;
  logic [TAD_SPM_RD_LAT-1:0] a_pipe_v;
  logic [TAD_SPM_RD_LAT-1:0] b_pipe_v;
  logic [TAD_SPM_ROW_AW-1:0] a_pipe_addr[TAD_SPM_RD_LAT];
  logic [TAD_SPM_ROW_AW-1:0] b_pipe_addr[TAD_SPM_RD_LAT];
  logic [15:0] a_flip;
  logic [15:0] b_flip;
  logic [15:0] a_pipe_flip[TAD_SPM_RD_LAT];
  logic [15:0] b_pipe_flip[TAD_SPM_RD_LAT];

  assign tad_spm_a_gnt = tad_opf_spma_req && a_gnt_en;
  assign tad_spm_b_gnt = tad_opf_spmb_req && b_gnt_en;
  assign tad_spm_a_rvalid = a_pipe_v[TAD_SPM_RD_LAT-1];
  assign tad_spm_b_rvalid = b_pipe_v[TAD_SPM_RD_LAT-1];
  assign tad_spm_a_rdata = spm_row(int'(a_pipe_addr[TAD_SPM_RD_LAT-1]));
  assign tad_spm_b_rdata = spm_row(int'(b_pipe_addr[TAD_SPM_RD_LAT-1]));
  assign tad_spm_a_rres = res16(tad_spm_a_rdata) ^ a_pipe_flip[TAD_SPM_RD_LAT-1];
  assign tad_spm_b_rres = res16(tad_spm_b_rdata) ^ b_pipe_flip[TAD_SPM_RD_LAT-1];
  assign tad_spm_a_rerr = 1'b0;
  assign tad_spm_b_rerr = 1'b0;

  always @(posedge clk) begin
    a_gnt_en <= ($urandom % 100) < gnt_pct;
    b_gnt_en <= ($urandom % 100) < gnt_pct;
    a_pipe_v <= {a_pipe_v[TAD_SPM_RD_LAT-2:0], tad_spm_a_gnt};
    b_pipe_v <= {b_pipe_v[TAD_SPM_RD_LAT-2:0], tad_spm_b_gnt};
    for (int i = TAD_SPM_RD_LAT - 1; i > 0; i--) begin
      a_pipe_addr[i] <= a_pipe_addr[i-1];
      b_pipe_addr[i] <= b_pipe_addr[i-1];
      a_pipe_flip[i] <= a_pipe_flip[i-1];
      b_pipe_flip[i] <= b_pipe_flip[i-1];
    end
    a_pipe_addr[0] <= tad_opf_spma_addr;
    b_pipe_addr[0] <= tad_opf_spmb_addr;
    // A flipped residue bit on one chosen read of each port
    a_flip = 16'd0;
    b_flip = 16'd0;
    if (tad_spm_a_gnt) begin
      a_grants++;
      if (a_grants == corrupt_a_at) begin
        a_flip = 16'h0004;
        alarms_exp++;
      end
    end
    if (tad_spm_b_gnt) begin
      b_grants++;
      if (b_grants == corrupt_b_at) begin
        b_flip = 16'h0100;
        alarms_exp++;
      end
    end
    a_pipe_flip[0] <= a_flip;
    b_pipe_flip[0] <= b_flip;
    if (tad_spm_a_rvalid) a_returns++;
    if (tad_spm_b_rvalid) b_returns++;
  end

  // Output buffer credit model
  always @(posedge clk) begin
    tad_ppu_credit <= 1'b0;
    if (flushing) begin
      credit_due.delete();
    end else if (credit_due.size() > 0 && credit_due[0] <= cyc) begin
      if (credit_wait == 0) begin
        tad_ppu_credit <= 1'b1;
        void'(credit_due.pop_front());
        credit_wait = credit_period;
      end else begin
        credit_wait--;
      end
    end
    // The tile information queue is full now and then for a while
    if (tinfo_block > 0) begin
      tinfo_block--;
      tad_ppu_tinfo_ready <= 1'b0;
    end else begin
      tad_ppu_tinfo_ready <= 1'b1;
      if ($urandom % 16 == 0) tinfo_block = 20 + $urandom % 40;
    end
  end

  // Issue-cycle checks
  always @(posedge clk) begin
    if (rst_n) begin
      check(tad_opf_ev_issue == tad_opf_row_valid, "issue event differs from row valid");
      check(tad_opf_ev_active == |tad_opf_stage_valid, "active event differs from stage valids");
      check($countones(
            {tad_opf_ev_issue, tad_opf_ev_stall_a, tad_opf_ev_stall_b,
                        tad_opf_ev_stall_param, tad_opf_ev_stall_spacing,
                        tad_opf_ev_stall_credit}
            ) <= 1, "more than one issue or stall event");
      if (tad_opf_ev_stall_a) stall_seen[0]++;
      if (tad_opf_ev_stall_b) stall_seen[1]++;
      if (tad_opf_ev_stall_param) stall_seen[2]++;
      if (tad_opf_ev_stall_spacing) stall_seen[3]++;
      if (tad_opf_ev_stall_credit) stall_seen[4]++;
      if (tad_opf_alm_transport) alarms_seen++;
      if (tad_opf_row_valid) last_row_cycle = cyc;
      if (tad_opf_idle) begin
        check(cyc - last_row_cycle >= TAD_PPU_OUT,
              "idle before the last row left the post-processor");
        check(flushing || tad_cmd_tile_valid || exp_rows.size() == 0,
              "idle with rows still to issue");
      end
    end

    // A credit pulse reaches an issue decision two cycles later
    if (credit_d2) outstanding--;
    credit_d2 = credit_d1;
    credit_d1 = tad_ppu_credit && !flushing;

    if (rst_n && tad_opf_row_valid) begin
      if (flushing && cyc > flush_cycle) begin
        check(0, "row issued after flush");
      end else if (exp_rows.size() == 0) begin
        check(0, "row issued with none expected");
      end else begin
        automatic row_t r = exp_rows.pop_front();
        automatic cmd_t c = cmds[r.cmd_id];
        check(tad_opf_row_idx == TAD_ACC_AW'(r.idx), $sformatf(
              "row idx %0d, expected %0d", tad_opf_row_idx, r.idx));
        check(tad_opf_row_first == r.first, "row first flag");
        check(tad_opf_row_last == r.last, "row last flag");
        check(tad_opf_row_end == r.row_end, "row end flag");
        check(tad_opf_row_lane == r.lane, "row lane flag");
        r.psel = tad_opf_row_psel;
        if ((r.first || r.last) && !r.ew) begin
          automatic int k = r.cmd_id;
          while (k > 0 && !cmds[k].load_params) k--;
          check(cmd_psel.exists(k) && tad_opf_row_psel == cmd_psel[k][0], "row parameter half");
        end
        if (r.last) begin
          check(tinfo_sent.exists(r.cmd_id), "last-pass row before its tile information");
          outstanding += credit_need();
          check(outstanding <= TAD_OBUF_DEPTH, "more output buffer entries than credits");
          if (outstanding > max_outstanding) max_outstanding = outstanding;
          for (int i = 0; i < credit_need(); i++)
          credit_due.push_back(cyc + TAD_ARRAY_OUT + 2 + ($urandom % 8));
        end

        // Spacing against row q of the previous pass
        issue_time[r.pass_id*256+r.idx] = cyc;
        if (issue_time.exists((r.pass_id - 1) * 256 + r.idx)) begin
          automatic int gap = cyc - issue_time[(r.pass_id-1)*256+r.idx];
          check(gap >= TAD_PASS_SPACING, $sformatf(
                "pass spacing %0d for row %0d of pass %0d", gap, r.idx, r.pass_id));
          gaps_measured++;
          if (gap < min_gap) min_gap = gap;
        end

        if (r.lane) begin
          stage_t e;
          e.due = cyc + TAD_SEED_LAT;
          e.row = r;
          lane_q.push_back(e);
          if (!r.ew) begin
            // The weight half of a depthwise pass is loaded before its first row
            check(w_half.exists(r.pass_id), $sformatf(
                  "depthwise row %0d of pass %0d before its weights", r.idx, r.pass_id));
            if (w_half.exists(r.pass_id)) half_use[w_half[r.pass_id]] = cyc;
          end
        end else begin
          for (int s = 0; s < TAD_STAGES; s++) begin
            stage_t e;
            e.due = cyc + TAD_SEED_LAT + s * TAD_L;
            e.row = r;
            stage_q[s].push_back(e);
          end
        end
      end
    end
  end

  // Stage-input checks: word s and its B words exactly at t + SEED_LAT + s*L
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < TAD_STAGES; s++) begin
        if (stage_q[s].size() > 0 && stage_q[s][0].due == cyc) begin
          automatic stage_t e = stage_q[s].pop_front();
          automatic bit b_ok = 1'b1;
          check(tad_opf_stage_valid[s], $sformatf("stage %0d valid missing", s));
          check(tad_opf_a_word[32*s+:32] == e.row.a[32*s+:32], $sformatf(
                "stage %0d A word %h, expected %h (pass %0d row %0d)",
                s,
                tad_opf_a_word[32*s+:32],
                e.row.a[32*s+:32],
                e.row.pass_id,
                e.row.idx
                ));
          check(tad_opf_a_res[2*s+:2] == e.row.ares[2*s+:2], $sformatf("stage %0d A residue", s));
          for (int n = 0; n < TAD_CHANNELS; n++) begin
            automatic logic [255:0] b = exp_b[e.row.pass_id*TAD_CHANNELS+n];
            if (tad_opf_b_word[(8*n+s)*32+:32] != b[32*s+:32]) b_ok = 1'b0;
            if (tad_opf_b_res[(8*n+s)*2+:2] != 2'(b[32*s+:32] % 3)) b_ok = 1'b0;
          end
          check(b_ok, $sformatf("stage %0d B words of pass %0d row %0d", s, e.row.pass_id, e.row.idx
                ));
        end else begin
          check(!tad_opf_stage_valid[s], $sformatf("stage %0d valid with no row due", s));
        end
      end
    end
  end

  // Lane bus: the row and its sideband exactly at t + SEED_LAT
  always @(posedge clk) begin
    if (rst_n) begin
      if (lane_q.size() > 0 && lane_q[0].due == cyc) begin
        automatic stage_t e = lane_q.pop_front();
        automatic row_t r = e.row;
        automatic bit w_ok = 1'b1;
        lane_rows_seen++;
        check(tad_opf_lane_valid, $sformatf("lane valid missing (pass %0d row %0d)", r.pass_id,
                                            r.idx));
        check(tad_opf_lane_row == r.a, $sformatf(
              "lane row %h, expected %h (pass %0d row %0d)",
              tad_opf_lane_row,
              r.a,
              r.pass_id,
              r.idx
              ));
        check(tad_opf_lane_row_res == r.ares, "lane row residues");
        check(tad_opf_lane_first == r.first && tad_opf_lane_last == r.last
                && tad_opf_lane_end == r.row_end, "lane first, last and end flags");
        check(tad_opf_lane_idx == TAD_ACC_AW'(r.idx), $sformatf(
              "lane idx %0d, expected %0d", tad_opf_lane_idx, r.idx));
        check(tad_opf_lane_psel == r.psel, "lane parameter half differs from the issue cycle");
        check(tad_opf_lane_base == 5'(cmds[r.cmd_id].lane_base), "lane base of the command");
        if (lane_wsel.exists(r.pass_id)) begin
          check(tad_opf_lane_wsel == lane_wsel[r.pass_id][0], "weight half within a pass");
        end else begin
          lane_wsel[r.pass_id] = tad_opf_lane_wsel;
          if (lane_wsel.exists(r.pass_id - 1))
            check(tad_opf_lane_wsel != lane_wsel[r.pass_id-1][0], "weight halves alternate by pass");
        end
        if (!r.ew) begin
          check(w_half.exists(r.pass_id) && tad_opf_lane_wsel == w_half[r.pass_id][0],
                "lane weight half differs from the half its weights went to");
          for (int n = 0; n < TAD_CHANNELS; n++)
          if (wreg[tad_opf_lane_wsel][n] !== exp_tap[r.pass_id*TAD_CHANNELS+n]) w_ok = 1'b0;
          check(w_ok, $sformatf("tap weights of pass %0d row %0d", r.pass_id, r.idx));
        end
      end else begin
        check(!tad_opf_lane_valid, "lane valid with no row due");
      end
    end
  end

  // Depthwise weight words, in channel order for each pass
  always @(posedge clk) begin
    if (rst_n) begin
      check(!dut.u_bload.tad_opf_bload_wr_valid || tad_cmd_cfg_mode == TAD_MODE_ARRAY,
            "B buffer written in a lane job");
      if (tad_opf_lane_w_valid) begin
        weights_seen++;
        if (exp_w.size() == 0) begin
          check(0, "weight word with none expected");
        end else begin
          automatic weight_t w = exp_w.pop_front();
          check(tad_opf_lane_w_ch == TAD_CH_BITS'(w.chan), $sformatf(
                "weight channel %0d, expected %0d", tad_opf_lane_w_ch, w.chan));
          check(tad_opf_lane_w_word == w.word && tad_opf_lane_w_byte == 2'(w.byte_index),
                $sformatf("weight word %h byte %0d, expected %h byte %0d (pass %0d)",
                          tad_opf_lane_w_word, tad_opf_lane_w_byte, w.word, w.byte_index,
                          w.pass_id));
          check(tad_opf_lane_w_res == 2'(w.word % 3), "weight word residue");
          check(cyc - half_use[tad_opf_lane_w_half] > TAD_ARRAY_OUT, $sformatf(
                "weight half %0d reloaded %0d cycles after a row used it", tad_opf_lane_w_half,
                cyc - half_use[tad_opf_lane_w_half]));
          if (w.chan == 0) begin
            if (w.pass_id == last_w_pass + 1)
              check(tad_opf_lane_w_half != last_w_half[0], "weight halves alternate by pass");
            last_w_pass = w.pass_id;
            last_w_half = tad_opf_lane_w_half;
            w_half[w.pass_id] = tad_opf_lane_w_half;
          end else begin
            check(tad_opf_lane_w_half == last_w_half[0], "weight half within a pass");
          end
          wreg[tad_opf_lane_w_half][tad_opf_lane_w_ch] = tad_opf_lane_w_word[8*tad_opf_lane_w_byte+:8];
        end
      end
    end
  end

  // Parameter loads, tile information, releases
  always @(posedge clk) begin
    if (rst_n && tad_opf_param_valid) begin
      if (exp_param_cmd.size() == 0) begin
        check(0, "parameter row with none expected");
      end else begin
        automatic int id = exp_param_cmd[0];
        automatic int base = cmds[id].param_addr >> 5;
        check(tad_opf_param_data == spm_row(base + int'(tad_opf_param_index)),
              "parameter row data");
        check(tad_opf_param_res == res16(tad_opf_param_data), "parameter row residues");
        if (tad_opf_param_index == 3'd0) begin
          check(tad_opf_param_half != last_loaded_half[0], "parameter halves alternate");
          last_loaded_half = tad_opf_param_half;
        end
        check(tad_opf_param_half == last_loaded_half[0], "parameter half within a block");
        if (tad_opf_param_index == 3'(PARAM_ROWS - 1)) begin
          void'(exp_param_cmd.pop_front());
          cmd_psel[id] = tad_opf_param_half;
        end
      end
    end

    if (rst_n && tad_opf_tinfo_valid && tad_ppu_tinfo_ready) begin
      if (exp_tinfo_cmd.size() == 0) begin
        check(0, "tile information with none expected");
      end else begin
        automatic int   id = exp_tinfo_cmd.pop_front();
        automatic cmd_t c = cmds[id];
        check(
            tad_opf_tinfo_c_base == 20'(c.c_base) && tad_opf_tinfo_c_pix_stride == 20'(c.c_ps)
              && tad_opf_tinfo_c_line_stride == 20'(c.c_ls) && tad_opf_tinfo_out_w == 9'(c.out_w)
              && tad_opf_tinfo_pixels == 9'(c.pixels) && tad_opf_tinfo_nvalid == (TAD_CH_BITS + 1)'(c.nvalid)
              && tad_opf_tinfo_c_done == c.c_done,
            "tile information fields");
        tinfo_sent[id] = 1'b1;
      end
    end

    if (rst_n && tad_opf_a_release) begin
      if (a_rel_end.size() == 0) check(0, "A release with none expected");
      else begin
        automatic int last = a_rel_end.pop_front();
        check(a_returns >= last, $sformatf(
              "A release after %0d A reads, expected %0d", a_returns, last));
      end
    end
    if (rst_n && tad_opf_b_release) begin
      if (b_rel_end.size() == 0) check(0, "B release with none expected");
      else begin
        automatic int last = b_rel_end.pop_front();
        check(b_returns >= last, $sformatf(
              "B release after %0d B reads, expected %0d", b_returns, last));
      end
    end
  end

  task automatic wait_idle(input string phase);
    int t0 = cyc;
    while (exp_rows.size() > 0) @(posedge clk);
    repeat (TAD_PPU_OUT + 4) @(posedge clk);
    while (!tad_opf_idle && cyc - t0 < 50000) @(posedge clk);
    check(tad_opf_idle, {phase, ": idle"});
    while (credit_due.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    for (int s = 0; s < TAD_STAGES; s++)
      check(stage_q[s].size() == 0, {phase, ": rows left in the skew"});
    check(lane_q.size() == 0, {phase, ": lane rows missing"});
    check(exp_w.size() == 0, {phase, ": weight words missing"});
    check(a_rel_end.size() == 0 && b_rel_end.size() == 0, {phase, ": releases missing"});
    check(exp_param_cmd.size() == 0, {phase, ": parameter rows missing"});
    check(exp_tinfo_cmd.size() == 0, {phase, ": tile information missing"});
    check(a_returns == a_reads_exp, $sformatf(
          "%s: %0d A reads, expected %0d (padding rows read?)", phase, a_returns, a_reads_exp));
    check(b_returns == b_reads_exp, $sformatf(
          "%s: %0d B reads, expected %0d", phase, b_returns, b_reads_exp));
    $display("tb_opf: %s done at cycle %0d", phase, cyc);
  endtask

  // Stimulus
  initial begin
    cmd_t c;
    cmd_t conv;
    cyc = 0;
    checks = 0;
    errors = 0;
    min_gap = 1 << 30;
    last_loaded_half = 0;
    credit_period = 0;
    credit_wait = 0;
    tinfo_block = 0;
    last_row_cycle = -1000;
    gnt_pct = 75;
    corrupt_a_at = 7;
    corrupt_b_at = 40;
    flushing = 1'b0;
    flush_cycle = 0;
    stale_nan = 1'b0;
    tad_cmd_cfg_mode = TAD_MODE_ARRAY;
    tad_cmd_tile_lane_base = 5'd0;
    half_use[0] = -1000;
    half_use[1] = -1000;
    last_w_pass = -10;
    last_w_half = 0;
    lane_rows_seen = 0;
    weights_seen = 0;
    rst_n = 1'b0;
    tad_cmd_flush = 1'b0;
    tad_cmd_tile_valid = 1'b0;
    tad_cmd_cfg_afmt = TAD_FMT_INT8;
    tad_cmd_cfg_padv = 8'h5C;
    tad_cmd_cfg_ofmt = TAD_FMT_INT8;
    tad_ppu_credit = 1'b0;
    tad_ppu_tinfo_ready = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // GEMM, three chunks, the last one partly masked
    push_cmd(gemm(40, 80, 20'h01000, 20'h0C000));

    // 3x3, stride 2, dilation 2, padding on every side, as two K runs
    conv.a_base = 20'h04000;
    conv.ps = 64;
    conv.ls = 7 * 64;
    conv.band_row0 = 0;
    conv.in_h = 9;
    conv.in_w = 7;
    conv.in_c = 40;
    conv.oh0 = 0;
    conv.rows = 5;
    conv.out_w = 4;
    conv.pixels = 20;
    conv.kh = 3;
    conv.kw = 3;
    conv.sh = 2;
    conv.sw = 2;
    conv.dh = 2;
    conv.dw = 2;
    conv.pt = 2;
    conv.pl = 2;
    conv.chunks = 2;
    conv.pass_count = 10;
    conv.kr0 = 0;
    conv.kc0 = 0;
    conv.chunk0 = 0;
    conv.b_base = 20'h10000;
    conv.b_ch_stride = 18 * 32;
    conv.param_addr = 20'h0E000;
    conv.load_params = 1;
    conv.first_run = 1;
    conv.last_run = 0;
    conv.nvalid = TAD_CHANNELS - 3;
    conv.c_base = 20'h70000;
    conv.c_ps = 32;
    conv.c_ls = 4 * 32;
    conv.a_rel = 0;
    conv.b_rel = 0;
    conv.c_done = 0;
    push_cmd(conv);
    c = conv;
    c.kr0 = 1;
    c.kc0 = 2;
    c.chunk0 = 0;
    c.pass_count = 8;
    c.b_base = conv.b_base + 10 * 32;
    c.load_params = 0;
    c.first_run = 0;
    c.last_run = 1;
    c.a_rel = 1;
    c.b_rel = 1;
    c.c_done = 1;
    push_cmd(c);

    // Second tile of the same layer from a band starting at input row 1
    c = conv;
    c.oh0 = 2;
    c.rows = 3;
    c.pixels = 12;
    c.band_row0 = 1;
    c.a_base = conv.a_base + conv.ls;
    c.pass_count = 18;
    c.param_addr = 20'h0E400;
    c.last_run = 1;
    c.a_rel = 1;
    c.b_rel = 1;
    c.c_base = 20'h71000;
    push_cmd(c);

    // Chunk start inside a run: kc0 and chunk0 not zero
    c = conv;
    c.kr0 = 2;
    c.kc0 = 1;
    c.chunk0 = 1;
    c.pass_count = 4;
    c.b_base = conv.b_base + 15 * 32;
    c.load_params = 0;
    c.first_run = 1;
    c.last_run = 1;
    push_cmd(c);
    wait_idle("int8 gemm and convolution");
    check(alarms_seen == alarms_exp && alarms_exp == 2, $sformatf(
          "transport alarms %0d, expected %0d", alarms_seen, alarms_exp));
    check(gaps_measured > 0 && min_gap >= TAD_PASS_SPACING, "pass spacing measured");
    $display("tb_opf: short passes, %0d gaps measured, least %0d cycles", gaps_measured, min_gap);
    check(stall_seen[3] > 0, "no spacing stall seen with passes shorter than the spacing");

    // INT4, 3x3 stride 1 pad 1, 100 channels in two chunks
    tad_cmd_cfg_afmt = TAD_FMT_INT4;
    tad_cmd_cfg_padv = 8'hA7;
    c = conv;
    c.a_base = 20'h08000;
    c.in_h = 5;
    c.in_w = 6;
    c.in_c = 100;
    c.ps = 64;
    c.ls = 6 * 64;
    c.rows = 5;
    c.out_w = 6;
    c.pixels = 30;
    c.sh = 1;
    c.sw = 1;
    c.dh = 1;
    c.dw = 1;
    c.pt = 1;
    c.pl = 1;
    c.chunks = 2;
    c.pass_count = 18;
    c.b_base = 20'h15000;
    c.param_addr = 20'h0E800;
    c.load_params = 1;
    c.first_run = 1;
    c.last_run = 1;
    c.a_rel = 1;
    c.b_rel = 1;
    c.c_base = 20'h72000;
    push_cmd(c);
    wait_idle("int4 convolution");

    // E4M3 over stale NaN bytes: 40 channels leave 24 bytes of the second
    // chunk masked, and padding rows are +0 whatever the pad value
    tad_cmd_cfg_afmt = TAD_FMT_E4M3;
    tad_cmd_cfg_ofmt = TAD_FMT_E4M3;
    tad_cmd_cfg_padv = 8'h5C;
    stale_nan = 1'b1;
    c = conv;
    c.a_base = 20'h09000;
    c.param_addr = 20'h0EC00;
    c.last_run = 1;
    c.a_rel = 1;
    c.b_rel = 1;
    c.c_done = 1;
    c.pass_count = 18;
    push_cmd(c);
    push_cmd(gemm(30, 7, 20'h0A000, 20'h0C000));
    wait_idle("e4m3 masking over stale NaN bytes");
    stale_nan = 1'b0;

    // BF16: 16 elements a chunk, so 40 channels leave 8 of the third chunk
    // and 36 channels leave 4
    tad_cmd_cfg_afmt = TAD_FMT_BF16;
    tad_cmd_cfg_ofmt = TAD_FMT_BF16;
    tad_cmd_cfg_padv = 8'hA7;
    push_cmd(gemm(50, 40, 20'h0B000, 20'h0D000));
    c = conv;
    c.a_base = 20'h04000;
    c.in_c = 36;
    c.chunks = 3;
    c.ps = 96;
    c.ls = 7 * 96;
    c.pass_count = 27;
    c.b_ch_stride = 27 * 32;
    c.param_addr = 20'h0F000;
    c.last_run = 1;
    c.a_rel = 1;
    c.b_rel = 1;
    c.c_done = 1;
    push_cmd(c);
    wait_idle("bf16 masking and +0 padding");
    tad_cmd_cfg_afmt = TAD_FMT_INT8;
    tad_cmd_cfg_ofmt = TAD_FMT_INT8;
    tad_cmd_cfg_padv = 8'h5C;

    // Wide output with slow credit return: credits must run out
    tad_cmd_cfg_afmt = TAD_FMT_INT8;
    tad_cmd_cfg_ofmt = TAD_FMT_INT32;
    credit_period = 2;
    push_cmd(gemm(200, 32, 20'h1A000, 20'h0F000));
    push_cmd(gemm(120, 64, 20'h14000, 20'h0F800));
    wait_idle("int32 output credits");
    check(stall_seen[4] > 0, "no credit stall seen");
    $display("tb_opf: most output buffer entries outstanding %0d of %0d", max_outstanding,
             TAD_OBUF_DEPTH);
    credit_period = 0;
    tad_cmd_cfg_ofmt = TAD_FMT_INT8;

    // One-pass commands that each load parameters: every load waits for the
    // half used two commands earlier to leave the post-processor
    for (int i = 0; i < 4; i++) push_cmd(gemm(10 + 3 * i, 20, 20'h03000 + 20'h400 * i, 20'h0C000));

    // More tiles on the same parameters: only the tile information can hold them
    for (int i = 0; i < 6; i++) begin
      c = gemm(120, 20, 20'h05000 + 20'h400 * i, 20'h0C000);
      c.load_params = 0;
      push_cmd(c);
    end
    wait_idle("back-to-back parameter loads");

    // One-pixel passes: one chunk, four chunks with the last one masked, a
    // 3x3 kernel over two chunks, and a run that starts on a tap's last chunk
    push_cmd(gemm(1, 20, 20'h06000, 20'h0C000));
    push_cmd(gemm(1, 100, 20'h06400, 20'h0D000));
    c = conv;
    c.a_base = 20'h06800;
    c.in_h = 3;
    c.in_w = 3;
    c.ps = 64;
    c.ls = 3 * 64;
    c.rows = 1;
    c.out_w = 1;
    c.pixels = 1;
    c.sh = 1;
    c.sw = 1;
    c.dh = 1;
    c.dw = 1;
    c.pt = 0;
    c.pl = 0;
    c.pass_count = 18;
    c.b_base = 20'h12000;
    c.param_addr = 20'h0EC00;
    c.last_run = 1;
    c.a_rel = 0;
    c.b_rel = 1;
    c.c_base = 20'h73000;
    c.c_ls = 32;
    c.c_done = 1;
    push_cmd(c);
    c.chunk0 = 1;
    c.pass_count = 3;
    c.b_base = 20'h12000 + 32;
    c.load_params = 0;
    c.a_rel = 1;
    push_cmd(c);
    wait_idle("one-pixel passes");

    // Depthwise 3x3 over the second chunk of a 40-channel image, so only 8
    // bytes of each row are valid, then a 4x8 kernel whose 32 taps reach
    // every word of the weight rows
    tad_cmd_cfg_mode = TAD_MODE_DW;
    c = conv;
    c.a_base = 20'h04000 + 32;
    c.in_h = 6;
    c.in_w = 7;
    c.in_c = 8;
    c.ps = 64;
    c.ls = 7 * 64;
    c.band_row0 = 0;
    c.oh0 = 0;
    c.rows = 6;
    c.out_w = 7;
    c.pixels = 42;
    c.kh = 3;
    c.kw = 3;
    c.sh = 1;
    c.sw = 1;
    c.dh = 1;
    c.dw = 1;
    c.pt = 1;
    c.pl = 1;
    c.chunks = 1;
    c.pass_count = 9;
    c.kr0 = 0;
    c.kc0 = 0;
    c.chunk0 = 0;
    c.b_base = 20'h13000;
    c.b_ch_stride = 32;
    c.param_addr = 20'h13000 + 32 * TAD_CHANNELS;
    c.load_params = 1;
    c.first_run = 1;
    c.last_run = 1;
    c.nvalid = 8;
    c.c_base = 20'h74000;
    c.c_ps = 32;
    c.c_ls = 7 * 32;
    c.a_rel = 1;
    c.b_rel = 1;
    c.c_done = 1;
    c.lane_base = 5;
    push_cmd(c);
    c.a_base = 20'h07000;
    c.in_h = 4;
    c.in_w = 9;
    c.in_c = 32;
    c.ps = 32;
    c.ls = 9 * 32;
    c.rows = 1;
    c.out_w = 2;
    c.pixels = 2;
    c.kh = 4;
    c.kw = 8;
    c.pt = 0;
    c.pl = 0;
    c.pass_count = 32;
    c.b_base = 20'h16000;
    c.param_addr = 20'h16000 + 32 * TAD_CHANNELS;
    c.nvalid = TAD_CHANNELS;
    c.c_ls = 2 * 32;
    c.lane_base = 16;
    push_cmd(c);
    wait_idle("depthwise lanes");
    check(lane_rows_seen == 9 * 42 + 32 * 2, $sformatf("%0d depthwise lane rows", lane_rows_seen));
    check(weights_seen == (9 + 32) * TAD_CHANNELS, $sformatf(
          "%0d depthwise weight words", weights_seen));

    // Element-wise: for each of two groups an A command and a B command of
    // one pass each, with no B or parameter reads and the spacing kept from
    // each A row to the same pixel of B. The first command asks for
    // parameters, which an element-wise command must ignore.
    tad_cmd_cfg_mode = TAD_MODE_EW;
    tad_cmd_cfg_ofmt = TAD_FMT_INT32;
    begin
      automatic int b_before = b_grants;
      automatic int spacing_before = stall_seen[3];
      automatic int rows_before = lane_rows_seen;
      for (int g = 0; g < 2; g++) begin
        c = gemm(30, 24, 20'h03000 + 20'h20 * g, 20'h0C000);
        c.ps = 64;
        c.ls = 64;
        c.chunks = 1;
        c.pass_count = 1;
        c.load_params = (g == 0);
        c.last_run = 0;
        c.a_rel = 0;
        c.b_rel = 0;
        c.c_done = 0;
        c.lane_base = 3 + g;
        push_cmd(c);
        c.a_base = 20'h0B000 + 20'h20 * g;
        c.load_params = 0;
        c.first_run = 0;
        c.last_run = 1;
        c.a_rel = 1;
        c.c_done = (g == 1);
        push_cmd(c);
      end
      wait_idle("element-wise lanes");
      check(b_grants == b_before, $sformatf("%0d B reads in an element-wise job", b_grants - b_before));
      check(stall_seen[3] > spacing_before, "no spacing stall between the A and B commands");
      check(lane_rows_seen == rows_before + 4 * 30, "element-wise lane rows");
    end

    // A lone element-wise pass leaves the halves one step on, and the array
    // job after it must still find its B halves without a flush between
    c = gemm(12, 24, 20'h03400, 20'h0C000);
    c.chunks = 1;
    c.pass_count = 1;
    c.load_params = 0;
    c.b_rel = 0;
    push_cmd(c);
    wait_idle("lone element-wise pass");
    tad_cmd_cfg_mode = TAD_MODE_ARRAY;
    tad_cmd_cfg_ofmt = TAD_FMT_INT8;
    push_cmd(gemm(70, 64, 20'h04400, 20'h0D000));
    wait_idle("array job after the lanes");

    // Flush in the middle of a command with another queued
    push_cmd(gemm(200, 128, 20'h18000, 20'h0A000));
    push_cmd(gemm(100, 64, 20'h1C000, 20'h0B000));
    // Flush in a cycle where a row would otherwise issue
    repeat (300) @(negedge clk);
    while (!dut.u_issue.tad_opf_issue_fire) @(negedge clk);
    flushing = 1'b1;
    flush_cycle = cyc;
    tad_cmd_flush = 1'b1;
    repeat (3) @(negedge clk);
    tad_cmd_flush = 1'b0;
    exp_rows.delete();
    exp_param_cmd.delete();
    exp_tinfo_cmd.delete();
    a_rel_end.delete();
    b_rel_end.delete();
    outstanding = 0;
    credit_d1   = 1'b0;
    credit_d2   = 1'b0;
    begin
      automatic int t0 = cyc;
      while (!tad_opf_idle && cyc - t0 < 1000) @(posedge clk);
      check(tad_opf_idle, "idle after flush");
      check(cyc - flush_cycle <= TAD_PPU_OUT + 8, $sformatf(
            "idle %0d cycles after flush", cyc - flush_cycle));
    end
    repeat (4) @(posedge clk);
    check(dut.u_issue.tad_opf_issue_credits == TAD_OBUF_DEPTH, "credits full after flush");
    flushing = 1'b0;
    pass_total++;
    a_reads_exp = a_returns;
    b_reads_exp = b_returns;

    // The flush left no B or parameter half loaded, which an element-wise
    // pair must not wait for
    tad_cmd_cfg_mode = TAD_MODE_EW;
    c = gemm(20, 32, 20'h02000, 20'h0C000);
    c.chunks = 1;
    c.pass_count = 1;
    c.load_params = 0;
    c.last_run = 0;
    c.a_rel = 0;
    c.b_rel = 0;
    c.c_done = 0;
    push_cmd(c);
    c.a_base = 20'h02800;
    c.first_run = 0;
    c.last_run = 1;
    c.a_rel = 1;
    c.c_done = 1;
    push_cmd(c);
    wait_idle("element-wise pair after flush");
    tad_cmd_cfg_mode = TAD_MODE_ARRAY;

    push_cmd(gemm(20, 50, 20'h02000, 20'h0B800));
    wait_idle("after flush");

    $display("tb_opf: %0d checks, %0d errors", checks, errors);
    $finish;
  end

endmodule
