// Unit testbench of tad_spm with its background scrub

bind tad_spm tad_spm_checker u_checker (
    .tad_cmd_flush(1'b0),
    .*
);

module tb_scrub;

  `include "tad_defs.vh"

  localparam ROWS = TAD_SPM_ROWS;
  localparam WORDS = 1 << TAD_SPM_WORD_AW;
  localparam ENTRIES = TAD_SCRUB_UE_ENTRIES;
  localparam A_WAIT_LIMIT = 4;
  localparam WAIT_LIMIT = TAD_SPM_AGE_LIMIT + 4;
  // Port reads held for the corrected write-back queue: the longest hold, and
  // the longest waits with holds counted in
  localparam HOLD_LIMIT = TAD_SPM_CWB_ENTRIES * (TAD_SPM_AGE_LIMIT + 4) + 1;
  localparam A_TOTAL_LIMIT = HOLD_LIMIT + 3;
  localparam TOTAL_LIMIT = 4 * HOLD_LIMIT + WAIT_LIMIT;
  localparam SETTLE = 64;
  localparam WATCHDOG = 1000000;
  localparam CONTENTION_CYCLES = 6000;
  localparam TRAFFIC_CYCLES = 3000;
  localparam NEWER_GAP = 10;
  localparam NEWER_HOLD = NEWER_GAP + 24;

  // Scrub pipeline, counted from the read grant: the SCRUB_CE count and the
  // report come out at fixed lags, and a port write to an uncorrectable word
  // up to CANCEL_LAST cycles after the read cancels its report
  localparam CE_LAG = 4;
  localparam REPORT_LAG = 5;
  localparam CANCEL_LAST = 3;
  localparam SCRUB_DRAIN = 24;

  // Port ids
  localparam P_DMA = 0;
  localparam P_A = 1;
  localparam P_B = 2;
  localparam P_WB = 3;
  localparam P_NUM = 4;

  // Random driver modes
  localparam M_IDLE = 0;
  localparam M_RANDOM = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Stimulus
  logic dma_req = 1'b0;
  logic dma_we = 1'b0;
  logic [TAD_SPM_BEAT_AW-1:0] dma_addr = '0;
  logic [127:0] dma_wdata = '0;
  logic [7:0] dma_wres = '0;
  logic a_req = 1'b0;
  logic [TAD_SPM_ROW_AW-1:0] a_addr = '0;
  logic b_req = 1'b0;
  logic [TAD_SPM_ROW_AW-1:0] b_addr = '0;
  logic wb_req = 1'b0;
  logic [TAD_SPM_ROW_AW-1:0] wb_addr = '0;
  logic [255:0] wb_data = '0;
  logic [15:0] wb_res = '0;
  logic [3:0] wb_mask = '0;
  logic inj_arm = 1'b0;
  logic inj_target = 1'b0;
  logic inj_double = 1'b0;
  logic [6:0] inj_bit0 = '0;
  logic [6:0] inj_bit1 = '0;
  logic [31:0] inj_addr = '0;
  logic inj_new = 1'b0;
  logic scrub_en = 1'b0;
  logic [TAD_SCRUB_INTERVAL_BITS-1:0] scrub_interval = 1;
  logic st_busy = 1'b0;

  wire dma_gnt;
  wire dma_rvalid;
  wire [127:0] dma_rdata;
  wire [7:0] dma_rres;
  wire dma_rerr;
  wire a_gnt;
  wire a_rvalid;
  wire [255:0] a_rdata;
  wire [15:0] a_rres;
  wire a_rerr;
  wire b_gnt;
  wire b_rvalid;
  wire [255:0] b_rdata;
  wire [15:0] b_rres;
  wire b_rerr;
  wire wb_gnt;
  wire inj_done;
  wire spm_ce;
  wire spm_ue;
  wire [TAD_SPM_WORD_AW-1:0] err_addr;
  wire [7:0] err_syn;
  wire alm_transport;
  wire filled;
  wire [TAD_SPM_ROW_AW-1:0] scrub_row;
  wire scrub_read;
  wire scrub_sweep;
  wire [2:0] scrub_ce_count;
  wire [2:0] scrub_ue_count;
  wire [TAD_SPM_WORD_AW-1:0] scrub_ue_addr;
  wire scrub_full;

  tad_spm dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tad_dma_spm_req       (dma_req),
      .tad_dma_spm_we        (dma_we),
      .tad_dma_spm_addr      (dma_addr),
      .tad_dma_spm_wdata     (dma_wdata),
      .tad_dma_spm_wres      (dma_wres),
      .tad_spm_dma_gnt       (dma_gnt),
      .tad_spm_dma_rvalid    (dma_rvalid),
      .tad_spm_dma_rdata     (dma_rdata),
      .tad_spm_dma_rres      (dma_rres),
      .tad_spm_dma_rerr      (dma_rerr),
      .tad_opf_spma_req      (a_req),
      .tad_opf_spma_addr     (a_addr),
      .tad_spm_a_gnt         (a_gnt),
      .tad_spm_a_rvalid      (a_rvalid),
      .tad_spm_a_rdata       (a_rdata),
      .tad_spm_a_rres        (a_rres),
      .tad_spm_a_rerr        (a_rerr),
      .tad_opf_spmb_req      (b_req),
      .tad_opf_spmb_addr     (b_addr),
      .tad_spm_b_gnt         (b_gnt),
      .tad_spm_b_rvalid      (b_rvalid),
      .tad_spm_b_rdata       (b_rdata),
      .tad_spm_b_rres        (b_rres),
      .tad_spm_b_rerr        (b_rerr),
      .tad_ppu_wb_req        (wb_req),
      .tad_ppu_wb_addr       (wb_addr),
      .tad_ppu_wb_data       (wb_data),
      .tad_ppu_wb_res        (wb_res),
      .tad_ppu_wb_mask       (wb_mask),
      .tad_spm_wb_gnt        (wb_gnt),
      .tad_csr_inj_arm       (inj_arm),
      .tad_csr_inj_target    (inj_target),
      .tad_csr_inj_double    (inj_double),
      .tad_csr_inj_bit0      (inj_bit0),
      .tad_csr_inj_bit1      (inj_bit1),
      .tad_csr_inj_addr      (inj_addr),
      .tad_csr_inj_new       (inj_new),
      .tad_spm_inj_done      (inj_done),
      .tad_spm_ce            (spm_ce),
      .tad_spm_ue            (spm_ue),
      .tad_spm_err_addr      (err_addr),
      .tad_spm_err_syn       (err_syn),
      .tad_spm_alm_transport (alm_transport),
      .tad_spm_filled        (filled),
      .tad_res_st_dma_step   (1'b0),
      .tad_spm_st_dma_all    (),
      .tad_res_st_busy       (st_busy),
      .tad_csr_scrub_en      (scrub_en),
      .tad_csr_scrub_interval(scrub_interval),
      .tad_spm_scrub_row     (scrub_row),
      .tad_spm_scrub_read    (scrub_read),
      .tad_spm_scrub_sweep   (scrub_sweep),
      .tad_spm_scrub_ce_count(scrub_ce_count),
      .tad_spm_scrub_ue_count(scrub_ue_count),
      .tad_spm_scrub_ue_addr (scrub_ue_addr),
      .tad_spm_scrub_full    (scrub_full)
  );

  tb_spm_backdoor spm_backdoor ();

  // Bookkeeping
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_scrub: cycle %0d: %s", cycle, what);
    end
  endfunction

  // Code columns and address fold of the (72,64) code
  logic [7:0] h_col[72];
  logic [7:0] fold_col[16];

  function automatic void build_columns();
    int n = 0;
    for (int i = 0; i < 8; i++)
    for (int j = i + 1; j < 8; j++)
    for (int k = j + 1; k < 8; k++) begin
      h_col[n] = (8'd1 << i) | (8'd1 << j) | (8'd1 << k);
      n++;
    end
    for (int r = 0; r < 8; r++) begin
      h_col[n] = (8'h1f << r) | (8'h1f >> (8 - r));
      n++;
    end
    for (int c = 0; c < 8; c++) h_col[64+c] = 8'd1 << c;
    n = 0;
    for (int v = 128; v < 256 && n < 16; v++)
    if ($countones(v) == 4) begin
      fold_col[n] = 8'(v);
      n++;
    end
  endfunction

  function automatic logic [7:0] fold_of(input int word);
    logic [7:0] s = '0;
    for (int b = 0; b < TAD_SPM_WORD_AW; b++) if (word[b]) s ^= fold_col[b];
    return s;
  endfunction

  function automatic logic [7:0] syndrome_of(input logic [71:0] pattern);
    logic [7:0] s = '0;
    for (int b = 0; b < 72; b++) if (pattern[b]) s ^= h_col[b];
    return s;
  endfunction

  function automatic logic [71:0] encode(input int word, input logic [63:0] data);
    return {syndrome_of({8'd0, data}) ^ fold_of(word), data};
  endfunction

  function automatic logic [71:0] pattern_of(input bit dbl, input int bit0, input int bit1);
    logic [71:0] p = '0;
    if (bit0 < 72) p[bit0] = ~p[bit0];
    if (dbl && bit1 < 72) p[bit1] = ~p[bit1];
    return p;
  endfunction

  function automatic int pair_of(input int row);
    return (row & 7) ^ ((row >> 3) & 7) ^ ((row >> 6) & 7) ^ ((row >> 9) & 7);
  endfunction

  // Rows of each pair in row order
  int pair_rows[TAD_SPM_PAIRS][$];

  function automatic void build_pair_rows();
    for (int row = 0; row < ROWS; row++) pair_rows[pair_of(row)].push_back(row);
  endfunction

  function automatic int row_in_pair(input int pair, input int skip);
    return pair_rows[pair][skip];
  endfunction

  function automatic int period_of(input int interval);
    return (interval > TAD_SCRUB_TURN) ? interval : TAD_SCRUB_TURN;
  endfunction

  function automatic logic [1:0] res3(input logic [31:0] value);
    return 2'(value % 3);
  endfunction

  function automatic logic [7:0] beat_res(input logic [127:0] data);
    logic [7:0] res;
    for (int h = 0; h < 4; h++) res[2*h+:2] = res3(data[32*h+:32]);
    return res;
  endfunction

  function automatic logic [15:0] row_res(input logic [255:0] data);
    logic [15:0] res;
    for (int h = 0; h < 8; h++) res[2*h+:2] = res3(data[32*h+:32]);
    return res;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [255:0] random256();
    return {random64(), random64(), random64(), random64()};
  endfunction

  // Reference model of the memory. A fault is the pattern of flipped code
  // bits over the word that the model holds.
  logic [63:0] ref_mem[WORDS];
  logic [71:0] fault[int];
  bit port_fix[int];
  bit ue_table[int];
  bit mark_valid = 1'b0;
  int mark_word = 0;
  longint last_write[int];
  longint filled_at = 0;
  bit inj_used = 1'b0;
  int inj_taken = 0;
  int inj_dones = 0;
  longint last_inj_take = -10;
  int expected_row = 0;

  function automatic int faulty_bits(input int word);
    return fault.exists(word) ? $countones(fault[word]) : 0;
  endfunction

  function automatic logic [63:0] model_word(input int word, output bit ue);
    logic [63:0] value = ref_mem[word];
    ue = faulty_bits(word) > 1;
    if (ue) value ^= fault[word][63:0];
    return value;
  endfunction

  // Expected port read returns
  typedef struct {
    longint due;
    logic [255:0] data;
    bit rerr;
  } read_t;
  read_t a_exp  [$];
  read_t b_exp  [$];
  read_t dma_exp[$];

  // Port ECC events
  typedef struct {
    longint cycle;
    bit ce;
    bit ue;
    int addr;
    logic [7:0] syn;
  } event_t;
  event_t events[$];

  // Scrub reads, with what each must count and report
  typedef struct {
    longint cycle;
    int row;
    int ce;
    int ue_word[4];
    bit ue_live[4];
  } scrub_rec_t;
  typedef struct {
    longint cycle;
    int count;
    int addr;
  } report_t;
  typedef struct {
    longint cycle;
    int row;
  } read_log_t;
  scrub_rec_t pending[$];
  report_t ce_seen[$];
  report_t ue_seen[$];
  report_t ue_log[$];
  read_log_t read_log[$];
  longint sweep_log[$];
  int scrub_ce_total = 0;
  int scrub_ue_total = 0;

  // Port grants recorded for a comparison of two runs
  int trace_run = -1;
  longint trace_t0 = 0;
  longint grant_trace[2*P_NUM][$];
  event_t event_trace[2][$];

  // Arbitration model, used only where no corrected write-back can compete.
  // A port read held for the queue is not presented to the arbiters, and its
  // age counts only the cycles in which it was presented.
  bit arb_check = 1'b0;
  int wait_cycles[P_NUM];
  int age_cycles[P_NUM];
  int max_wait[P_NUM];
  int holds = 0;
  int hold_cycles = 0;
  int longest_hold = 0;
  // Pairs that a presented request or the corrected write-back asks for, by cycle
  bit [TAD_SPM_PAIRS-1:0] pair_asked[longint];

  function automatic int model_grant(input bit [P_NUM-1:0] req, input bit [P_NUM-1:0] aged);
    int order[3] = '{P_WB, P_B, P_DMA};
    foreach (order[i]) if (req[order[i]] && aged[order[i]]) return order[i];
    if (req[P_A]) return P_A;
    foreach (order[i]) if (req[order[i]]) return order[i];
    return -1;
  endfunction

  // Previous cycle, which the registered scrub outputs describe
  bit prev_filled = 1'b0;
  bit prev_en = 1'b0;
  bit prev_busy = 1'b0;
  int prev_row = 0;
  int prev_interval = 1;
  bit [P_NUM-1:0] prev_req = '0;
  int prev_pair[P_NUM];
  bit interval_changed = 1'b0;
  longint last_read = -1;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) monitor_cycle();
    else begin
      prev_filled = 1'b0;
      prev_en = 1'b0;
      prev_busy = 1'b0;
      prev_row = 0;
      prev_req = '0;
      last_read = -1;
      hold_cycles = 0;
    end
  end

  task automatic monitor_cycle();
    bit [P_NUM-1:0] req;
    bit [P_NUM-1:0] gnt;
    int pair[P_NUM];
    bit [P_NUM-1:0] aged;
    bit room;

    room = dut.tad_spm_cwb_room;
    req = {wb_req, b_req & room, a_req & room, dma_req & (dma_we | room)};
    if (!room) begin
      hold_cycles++;
    end else if (hold_cycles > 0) begin
      holds++;
      if (hold_cycles > longest_hold) longest_hold = hold_cycles;
      check(hold_cycles <= HOLD_LIMIT, $sformatf("port reads held %0d cycles", hold_cycles));
      hold_cycles = 0;
    end
    gnt = {wb_gnt, b_gnt, a_gnt, dma_gnt};
    pair[P_DMA] = pair_of(int'(dma_addr >> 1));
    pair[P_A] = pair_of(int'(a_addr));
    pair[P_B] = pair_of(int'(b_addr));
    pair[P_WB] = pair_of(int'(wb_addr));
    pair_asked[cycle] = '0;
    for (int p = 0; p < P_NUM; p++) if (req[p]) pair_asked[cycle][pair[p]] = 1'b1;
    if (dut.tad_spm_cwb_req) pair_asked[cycle][dut.tad_spm_cwb_pair] = 1'b1;
    if (inj_new) inj_used = 1'b0;

    // Port grants: order, ageing and wait bounds
    if (!filled) begin
      check(gnt == '0, "port grant during the zero-fill");
    end else begin
      for (int p = 0; p < P_NUM; p++) aged[p] = (p != P_A) && age_cycles[p] >= TAD_SPM_AGE_LIMIT;
      if (arb_check) begin
        for (int pr = 0; pr < TAD_SPM_PAIRS; pr++) begin
          bit [P_NUM-1:0] pair_req;
          int pick;
          for (int p = 0; p < P_NUM; p++) pair_req[p] = req[p] && pair[p] == pr;
          pick = model_grant(pair_req, aged);
          for (int p = 0; p < P_NUM; p++)
          if (pair_req[p])
            check(gnt[p] == (pick == p), $sformatf(
                  "pair %0d grant of port %0d is %0b, the port order picks %0d", pr, p, gnt[p], pick
                  ));
        end
      end
      for (int p = 0; p < P_NUM; p++) begin
        bit asks = (p == P_DMA) ? dma_req : (p == P_A) ? a_req : (p == P_B) ? b_req : wb_req;
        if (req[p] && gnt[p]) begin
          if (wait_cycles[p] > max_wait[p]) max_wait[p] = wait_cycles[p];
          check(age_cycles[p] <= ((p == P_A) ? A_WAIT_LIMIT : WAIT_LIMIT), $sformatf(
                "port %0d waited %0d cycles presented", p, age_cycles[p]));
          check(wait_cycles[p] <= ((p == P_A) ? A_TOTAL_LIMIT : TOTAL_LIMIT), $sformatf(
                "port %0d waited %0d cycles", p, wait_cycles[p]));
          wait_cycles[p] = 0;
          age_cycles[p]  = 0;
        end else if (asks) begin
          wait_cycles[p]++;
          if (req[p]) age_cycles[p]++;
        end else begin
          wait_cycles[p] = 0;
          age_cycles[p]  = 0;
        end
        if (req[p] && gnt[p] && trace_run >= 0)
          grant_trace[trace_run*P_NUM+p].push_back(cycle - trace_t0);
      end
    end

    // Scrub read granted in the previous cycle
    scrub_outputs();

    // Port accesses of this cycle
    if (a_gnt) row_read(int'(a_addr), a_exp);
    if (b_gnt) row_read(int'(b_addr), b_exp);
    if (dma_gnt && !dma_we) beat_read(int'(dma_addr));
    if (dma_gnt && dma_we)
      for (int w = 0; w < 2; w++) write_word(int'(dma_addr) * 2 + w, dma_wdata[64*w+:64]);
    if (wb_gnt)
      for (int w = 0; w < 4; w++)
        if (wb_mask[w]) write_word(int'(wb_addr) * 4 + w, wb_data[64*w+:64]);

    // Read returns
    check_return(a_rvalid, a_rdata, a_rres, a_rerr, 4, a_exp, "A");
    check_return(b_rvalid, b_rdata, b_rres, b_rerr, 4, b_exp, "B");
    check_return(dma_rvalid, {128'd0, dma_rdata}, {8'd0, dma_rres}, dma_rerr, 2, dma_exp, "DMA");

    // Scrub counts and reports
    check(scrub_ce_count <= 4 && scrub_ue_count <= 4, "scrub count above four words");
    if (scrub_ce_count != 0) ce_seen.push_back('{cycle, int'(scrub_ce_count), 0});
    if (scrub_ue_count != 0) begin
      ue_seen.push_back('{cycle, int'(scrub_ue_count), int'(scrub_ue_addr)});
      ue_log.push_back('{cycle, int'(scrub_ue_count), int'(scrub_ue_addr)});
    end
    while (pending.size() > 0 && pending[0].cycle + REPORT_LAG <= cycle)
      finish_read(pending.pop_front());
    while (ce_seen.size() > 0 && ce_seen[0].cycle + REPORT_LAG < cycle) begin
      check(1'b0, $sformatf(
            "SCRUB_CE count %0d in cycle %0d belongs to no scrub read",
            ce_seen[0].count,
            ce_seen[0].cycle
            ));
      void'(ce_seen.pop_front());
    end
    while (ue_seen.size() > 0 && ue_seen[0].cycle + REPORT_LAG < cycle) begin
      check(1'b0, $sformatf(
            "scrub report of word %0d in cycle %0d belongs to no scrub read",
            ue_seen[0].addr,
            ue_seen[0].cycle
            ));
      void'(ue_seen.pop_front());
    end

    // Pulses
    check(!alm_transport, "transport alarm with good residues");
    if (inj_done) begin
      inj_dones++;
      check(cycle - last_inj_take <= 2, "inj_done without an injected port write");
    end
    if (spm_ce || spm_ue) begin
      events.push_back('{cycle, spm_ce, spm_ue, int'(err_addr), err_syn});
      if (trace_run >= 0)
        event_trace[trace_run].push_back('{cycle - trace_t0, spm_ce, spm_ue, int'(err_addr), err_syn
                                         });
    end

    prev_filled = filled;
    prev_en = scrub_en;
    prev_busy = st_busy;
    prev_row = int'(scrub_row);
    if (int'(scrub_interval) != prev_interval) interval_changed = 1'b1;
    prev_interval = int'(scrub_interval);
    prev_req = req;
    prev_pair = pair;
  endtask

  // A scrub read granted in cycle g pulses tad_spm_scrub_read in cycle g + 1,
  // and NEXT in cycle g is the row it read
  task automatic scrub_outputs();
    if (scrub_read) begin
      int row = prev_row;
      longint grant = cycle - 1;
      check(prev_filled && prev_en && !prev_busy, $sformatf(
            "scrub read of row %0d granted with filled %0b, enable %0b, self-test busy %0b",
            row,
            prev_filled,
            prev_en,
            prev_busy
            ));
      check(row == expected_row, $sformatf(
            "scrub read row %0d, next in order is %0d", row, expected_row));
      for (int p = 0; p < P_NUM; p++)
      check(!(prev_req[p] && prev_pair[p] == pair_of(row)), $sformatf(
            "scrub read of row %0d granted on pair %0d while port %0d asks for it",
            row,
            pair_of(
                row
            ),
            p
            ));
      if (last_read >= 0) begin
        check(grant - last_read >= TAD_SCRUB_TURN, $sformatf(
              "scrub reads %0d cycles apart", grant - last_read));
        if (!interval_changed)
          check(grant - last_read >= period_of(prev_interval), $sformatf(
                "scrub reads %0d cycles apart at INTERVAL %0d", grant - last_read, prev_interval));
      end
      check(scrub_sweep == (row == ROWS - 1), $sformatf(
            "sweep pulse %0b with the read of row %0d", scrub_sweep, row));
      if (scrub_sweep) sweep_log.push_back(grant);
      read_log.push_back('{grant, row});
      last_read = grant;
      interval_changed = 1'b0;
      expected_row = (row + 1) % ROWS;
      scrub_read_model(row, grant);
    end else begin
      check(!scrub_sweep, "sweep pulse without a scrub read");
    end
    check(int'(scrub_row) == expected_row, $sformatf(
          "SCRUB_ROW.NEXT is %0d, the model has %0d", scrub_row, expected_row));
  endtask

  // Expected outcome of a scrub read, word by word
  task automatic scrub_read_model(input int row, input longint grant);
    scrub_rec_t rec;
    rec.cycle = grant;
    rec.row = row;
    rec.ce = 0;
    for (int w = 0; w < 4; w++) begin
      int word = row * 4 + w;
      int ones = faulty_bits(word);
      rec.ue_word[w] = word;
      rec.ue_live[w] = 1'b0;
      if (ones == 0 || (mark_valid && mark_word == word)) continue;
      if (ones == 1) begin
        check(!port_fix.exists(word), $sformatf(
              "stimulus: scrub read of word %0d while a port correction of it may be pending", word
              ));
        rec.ce++;
        fault.delete(word);
      end else if (!port_fix.exists(word) && !ue_table.exists(word)) begin
        rec.ue_live[w] = 1'b1;
        if (ue_table.num() < ENTRIES) ue_table[word] = 1'b1;
      end
    end
    pending.push_back(rec);
  endtask

  task automatic finish_read(input scrub_rec_t rec);
    int count = 0;
    int lowest = -1;
    for (int w = 0; w < 4; w++)
      if (rec.ue_live[w]) begin
        count++;
        if (lowest < 0) lowest = rec.ue_word[w];
      end
    if (rec.ce > 0) match_report(rec, ce_seen, CE_LAG, rec.ce, -1, "SCRUB_CE count");
    if (count > 0) match_report(rec, ue_seen, REPORT_LAG, count, lowest, "scrub report");
    scrub_ce_total += rec.ce;
    scrub_ue_total += count;
  endtask

  task automatic match_report(input scrub_rec_t rec, ref report_t seen[$], input int lag,
                              input int count, input int addr, input string what);
    if (seen.size() == 0 || seen[0].cycle != rec.cycle + lag) begin
      check(1'b0, $sformatf(
            "no %s %0d cycles after the scrub read of row %0d (expected %0d)",
            what,
            lag,
            rec.row,
            count
            ));
      return;
    end
    check(seen[0].count == count, $sformatf(
          "%s of row %0d is %0d, the model has %0d", what, rec.row, seen[0].count, count));
    if (addr >= 0)
      check(seen[0].addr == addr, $sformatf(
            "%s of row %0d names word %0d, the model has %0d", what, rec.row, seen[0].addr, addr));
    void'(seen.pop_front());
  endtask

  // Port reads clear the injection mark and start a port correction
  function automatic void word_read(input int word);
    if (mark_valid && mark_word == word) mark_valid = 1'b0;
    if (faulty_bits(word) == 1) port_fix[word] = 1'b1;
  endfunction

  task automatic row_read(input int row, ref read_t exp[$]);
    read_t r;
    bit ue;
    r.due  = cycle + TAD_SPM_RD_LAT;
    r.rerr = 1'b0;
    for (int w = 0; w < 4; w++) begin
      r.data[64*w+:64] = model_word(row * 4 + w, ue);
      r.rerr |= ue;
      word_read(row * 4 + w);
    end
    exp.push_back(r);
  endtask

  task automatic beat_read(input int beat);
    read_t r;
    bit ue;
    r.due  = cycle + TAD_SPM_RD_LAT;
    r.rerr = 1'b0;
    r.data = '0;
    for (int w = 0; w < 2; w++) begin
      r.data[64*w+:64] = model_word(beat * 2 + w, ue);
      r.rerr |= ue;
      word_read(beat * 2 + w);
    end
    dma_exp.push_back(r);
  endtask

  // A port write replaces the word, ends its corrections, its table entry and
  // its mark, and may take the armed injection
  task automatic write_word(input int word, input logic [63:0] value);
    ref_mem[word] = value;
    last_write[word] = cycle;
    fault.delete(word);
    port_fix.delete(word);
    ue_table.delete(word);
    if (mark_valid && mark_word == word) mark_valid = 1'b0;
    foreach (pending[i])
      for (int w = 0; w < 4; w++)
        if (pending[i].ue_word[w] == word && cycle - pending[i].cycle <= CANCEL_LAST)
          pending[i].ue_live[w] = 1'b0;
    if (inj_arm && !inj_target && !inj_used && word == int'(inj_addr[31:3]) % WORDS) begin
      fault[word] = pattern_of(inj_double, inj_bit0, inj_bit1);
      inj_used = 1'b1;
      mark_valid = 1'b1;
      mark_word = word;
      inj_taken++;
      last_inj_take = cycle;
    end
  endtask

  task automatic check_return(input bit valid, input logic [255:0] data, input logic [15:0] res,
                              input bit rerr, input int nwords, ref read_t exp[$],
                              input string name);
    read_t r;
    if (exp.size() > 0 && exp[0].due < cycle) begin
      check(1'b0, $sformatf("%s read data missing", name));
      void'(exp.pop_front());
    end
    if (!valid) return;
    if (exp.size() == 0) begin
      check(1'b0, $sformatf("%s read data without request", name));
      return;
    end
    r = exp.pop_front();
    check(r.due == cycle, $sformatf(
          "%s read data at latency %0d", name, TAD_SPM_RD_LAT + cycle - r.due));
    for (int w = 0; w < nwords; w++)
      check(data[64*w+:64] === r.data[64*w+:64], $sformatf(
            "%s read word %0d: got %h, model %h", name, w, data[64*w+:64], r.data[64*w+:64]));
    for (int h = 0; h < 2 * nwords; h++)
      check(res[2*h+:2] === res3(data[32*h+:32]), $sformatf("%s read residue %0d", name, h));
    check(rerr === r.rerr, $sformatf("%s rerr %0b, model %0b", name, rerr, r.rerr));
  endtask

  // Corrections that a port read queued have landed once the engine is quiet
  function automatic void settle_model();
    foreach (port_fix[word]) fault.delete(word);
    port_fix.delete();
  endfunction

  // Backdoor access. A port write reaches the RAM array some cycles after its
  // grant, so the backdoor waits that long after the last write to the word
  // to avoid being overwritten by it.
  task automatic backdoor_wait(input int word);
    while (last_write.exists(word) && cycle < last_write[word] + TAD_SPM_RD_LAT) idle(1);
    while (cycle < filled_at + TAD_SPM_RD_LAT) idle(1);
  endtask

  task automatic flip_bit(input int word, input int bit_index);
    backdoor_wait(word);
    spm_backdoor.flip(word, bit_index);
    if (!fault.exists(word)) fault[word] = '0;
    fault[word][bit_index] = ~fault[word][bit_index];
  endtask

  task automatic check_word(input int word, input string what);
    logic [71:0] code;
    logic [71:0] expected;
    backdoor_wait(word);
    spm_backdoor.peek(word, code);
    expected = encode(word, ref_mem[word]);
    if (fault.exists(word)) expected ^= fault[word];
    check(code === expected, $sformatf(
          "%s: word %0d holds %h, the model has %h", what, word, code, expected));
  endtask

  // Port requests, each held until its grant
  task automatic idle(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic a_read(input int row);
    a_req  = 1'b1;
    a_addr = TAD_SPM_ROW_AW'(row);
    do @(negedge clk); while (!a_gnt);
    idle(1);
    a_req = 1'b0;
  endtask

  task automatic b_read(input int row);
    b_req  = 1'b1;
    b_addr = TAD_SPM_ROW_AW'(row);
    do @(negedge clk); while (!b_gnt);
    idle(1);
    b_req = 1'b0;
  endtask

  task automatic dma_access(input bit we, input int beat, input logic [127:0] data);
    dma_req   = 1'b1;
    dma_we    = we;
    dma_addr  = TAD_SPM_BEAT_AW'(beat);
    dma_wdata = data;
    dma_wres  = beat_res(data);
    do @(negedge clk); while (!dma_gnt);
    idle(1);
    dma_req = 1'b0;
  endtask

  task automatic wb_write(input int row, input logic [255:0] data, input logic [3:0] mask);
    wb_req  = 1'b1;
    wb_addr = TAD_SPM_ROW_AW'(row);
    wb_data = data;
    wb_mask = mask;
    wb_res  = row_res(data);
    do @(negedge clk); while (!wb_gnt);
    idle(1);
    wb_req = 1'b0;
  endtask

  // Write one word alone through the WB port
  task automatic wb_word(input int word, input logic [63:0] value);
    logic [255:0] data = random256();
    data[64*(word%4)+:64] = value;
    wb_write(word / 4, data, 4'b0001 << (word % 4));
  endtask

  // Random requesters, active while their port is in random mode
  int dma_mode = M_IDLE;
  int a_mode = M_IDLE;
  int b_mode = M_IDLE;
  int wb_mode = M_IDLE;
  int rate = 50;
  int a_rate = 50;
  bit [7:0] pair_set = 8'hff;

  function automatic int random_row();
    int row;
    do row = $urandom_range(ROWS - 1); while (!pair_set[pair_of(row)]);
    return row;
  endfunction

  initial
    forever begin
      if (a_mode == M_RANDOM && $urandom_range(99) < a_rate) a_read(random_row());
      else idle(1);
    end

  initial
    forever begin
      if (b_mode == M_RANDOM && $urandom_range(99) < rate) b_read(random_row());
      else idle(1);
    end

  initial
    forever begin
      if (dma_mode == M_RANDOM && $urandom_range(99) < rate)
        dma_access(1'($urandom_range(1)), random_row() * 2 + $urandom_range(1), {
                   random64(), random64()});
      else idle(1);
    end

  initial
    forever begin
      if (wb_mode == M_RANDOM && $urandom_range(99) < rate)
        wb_write(random_row(), random256(), 4'($urandom_range(15, 1)));
      else idle(1);
    end

  task automatic all_modes(input int mode);
    a_mode   = mode;
    b_mode   = mode;
    dma_mode = mode;
    wb_mode  = mode;
  endtask

  task automatic drain();
    all_modes(M_IDLE);
    idle(1);
    while (a_req || b_req || dma_req || wb_req) idle(1);
    idle(SETTLE);
  endtask

  // Scripted requests: each port issues its operations in order, none before
  // its start cycle, counted from the script's first cycle
  typedef struct {
    int start;
    bit we;
    int addr;
    logic [255:0] data;
    logic [3:0] mask;
  } op_t;
  op_t script_a[$];
  op_t script_b[$];
  op_t script_dma[$];
  op_t script_wb[$];
  longint script_t0 = 0;
  bit script_exact = 1'b0;

  task automatic run_script(input int port, ref op_t ops[$]);
    foreach (ops[i]) begin
      while (cycle + 1 < script_t0 + ops[i].start) idle(1);
      case (port)
        P_A: a_read(ops[i].addr);
        P_B: b_read(ops[i].addr);
        P_DMA: dma_access(ops[i].we, ops[i].addr, ops[i].data[127:0]);
        default: wb_write(ops[i].addr, ops[i].data, ops[i].mask);
      endcase
      if (script_exact)
        check(cycle == script_t0 + ops[i].start, $sformatf(
              "port %0d request %0d granted in script cycle %0d, not %0d",
              port,
              i,
              cycle - script_t0,
              ops[i].start
              ));
    end
  endtask

  task automatic run_scripts(input bit exact);
    script_exact = exact;
    script_t0 = cycle + 1;
    fork
      run_script(P_A, script_a);
      run_script(P_B, script_b);
      run_script(P_DMA, script_dma);
      run_script(P_WB, script_wb);
    join
  endtask

  task automatic clear_scripts();
    script_a.delete();
    script_b.delete();
    script_dma.delete();
    script_wb.delete();
  endtask

  function automatic op_t read_op(input int start, input int addr);
    return '{start, 1'b0, addr, '0, 4'b0000};
  endfunction

  function automatic op_t write_op(input int start, input int addr, input logic [3:0] mask);
    return '{start, 1'b1, addr, random256(), mask};
  endfunction

  // Injection, armed as a CSR write would: inj_new in the first cycle
  task automatic arm(input int word, input bit dbl, input int bit0, input int bit1);
    inj_addr   = word << 3;
    inj_double = dbl;
    inj_bit0   = 7'(bit0);
    inj_bit1   = 7'(bit1);
    inj_target = 1'b0;
    inj_arm    = 1'b1;
    inj_new    = 1'b1;
    idle(1);
    inj_new = 1'b0;
  endtask

  task automatic disarm();
    int timeout = 0;
    while (!inj_done && timeout < 20) begin
      idle(1);
      timeout++;
    end
    check(inj_done, "inj_done after the injected write");
    inj_arm = 1'b0;
    idle(1);
  endtask

  // Scrub control
  task automatic scrub_stop();
    scrub_en = 1'b0;
    idle(SCRUB_DRAIN);
  endtask

  task automatic scrub_through(input int row);
    int limit = ((row - expected_row + ROWS) % ROWS + 2) * period_of(scrub_interval) + 200;
    int n = 0;
    scrub_en = 1'b1;
    do begin
      @(negedge clk);
      n++;
    end while (!(scrub_read && int'(scrub_row) == (row + 1) % ROWS) && n <= limit);
    check(n <= limit, $sformatf("scrub did not reach row %0d in %0d cycles", row, limit));
    scrub_en = 1'b0;
    idle(SCRUB_DRAIN);
  endtask

  task automatic wait_reads(input int count);
    int target = read_log.size() + count;
    int limit = (count + 2) * period_of(scrub_interval) + 200;
    for (int n = 0; read_log.size() < target; n++) begin
      if (n > limit) begin
        check(1'b0, $sformatf("%0d scrub reads did not come in %0d cycles", count, limit));
        return;
      end
      idle(1);
    end
  endtask

  function automatic longint first_free_cycle(input int pair, input longint from);
    longint at = from;
    while (pair_asked.exists(at) && pair_asked[at][pair]) at++;
    return pair_asked.exists(at) ? at : -1;
  endfunction

  function automatic longint read_cycle_of(input int row, input longint after);
    foreach (read_log[i])
    if (read_log[i].row == row && read_log[i].cycle > after) return read_log[i].cycle;
    return -1;
  endfunction

  task automatic check_full(input string what);
    check(scrub_full == (ue_table.num() == ENTRIES), $sformatf(
          "%s: FULL is %0b with %0d table entries in the model", what, scrub_full, ue_table.num()));
  endtask

  int fill_words[6] = '{0, 1, 5, 1234, WORDS / 2 + 77, WORDS - 1};

  // Reset and zero-fill, with the scrub enable held as given
  task automatic reset_dut(input bit enable, input int interval);
    int fill_cycles = 0;
    all_modes(M_IDLE);
    idle(2);
    dma_req = 1'b0;
    a_req = 1'b0;
    b_req = 1'b0;
    wb_req = 1'b0;
    inj_arm = 1'b0;
    st_busy = 1'b0;
    arb_check = 1'b0;
    rst_n = 1'b0;
    scrub_en = enable;
    scrub_interval = TAD_SCRUB_INTERVAL_BITS'(interval);
    prev_interval = interval;
    interval_changed = 1'b0;
    idle(3);
    for (int w = 0; w < WORDS; w++) ref_mem[w] = '0;
    fault.delete();
    port_fix.delete();
    ue_table.delete();
    last_write.delete();
    mark_valid = 1'b0;
    inj_used = 1'b0;
    expected_row = 0;
    pending.delete();
    ce_seen.delete();
    ue_seen.delete();
    ue_log.delete();
    read_log.delete();
    sweep_log.delete();
    pair_asked.delete();
    a_exp.delete();
    b_exp.delete();
    dma_exp.delete();
    events.delete();
    for (int p = 0; p < P_NUM; p++) begin
      wait_cycles[p] = 0;
      age_cycles[p] = 0;
      max_wait[p] = 0;
    end
    check(!scrub_full && scrub_row == '0, "FULL and NEXT clear in reset");
    rst_n = 1'b1;
    while (!filled) begin
      idle(1);
      fill_cycles++;
      check(fill_cycles <= TAD_SPM_DEPTH + 4, "zero-fill too long");
      if (fill_cycles > TAD_SPM_DEPTH + 4) break;
    end
    check(fill_cycles == TAD_SPM_DEPTH, $sformatf("zero-fill took %0d cycles", fill_cycles));
    filled_at = cycle;
    scrub_ce_total = 0;
    scrub_ue_total = 0;

    // The fill writes zero data with each word's own fold
    foreach (fill_words[i]) check_word(fill_words[i], "zero-fill");
  endtask

  task automatic end_test(input string name, input longint start);
    idle(SETTLE);
    check(pending.size() == 0 && ce_seen.size() == 0 && ue_seen.size() == 0, $sformatf(
          "%s: scrub reads or reports left unmatched", name));
    check(inj_taken == inj_dones, $sformatf(
          "%s: %0d injections taken, %0d done pulses", name, inj_taken, inj_dones));
    $display("tb_scrub: %s done in %0d cycles, %0d scrub reads", name, cycle - start,
             read_log.size());
    if (holds > 0) $display("tb_scrub: %s: %0d holds of port reads, longest %0d cycles", name, holds,
                            longest_hold);
    holds = 0;
    longest_hold = 0;
  endtask

  // Exact read rate of an idle scratchpad, and the length of a first sweep
  task automatic test_rate();
    int values[9] = '{0, 2, 3, 4, 5, 6, 9, 17, 100};
    int changes[5] = '{100, 5, 3, 65535, 1};
    longint start = cycle;
    longint first;
    int base;
    int row;
    reset_dut(1'b1, 1);
    arb_check = 1'b1;
    wait_reads(1);
    first = read_log[0].cycle;
    check(read_log[0].row == 0, "first read after reset is row 0");
    while (sweep_log.size() == 0 && cycle < first + longint'(ROWS) * TAD_SCRUB_TURN + 100) idle(1);
    check(sweep_log.size() == 1 && sweep_log[0] - first == longint'(ROWS - 1) * TAD_SCRUB_TURN,
          $sformatf(
          "first sweep at INTERVAL 1 took %0d cycles from its first read",
          sweep_log.size() ? sweep_log[0] - first : -1
          ));
    for (int i = 1; i < read_log.size(); i++)
      check(read_log[i].cycle - read_log[i-1].cycle == TAD_SCRUB_TURN, $sformatf(
            "reads %0d cycles apart at INTERVAL 1", read_log[i].cycle - read_log[i-1].cycle));
    foreach (values[v]) begin
      int count = (values[v] > 20) ? 3 : 8;
      scrub_interval = TAD_SCRUB_INTERVAL_BITS'(values[v]);
      wait_reads(2);
      base = read_log.size();
      wait_reads(count);
      for (int i = base; i < read_log.size(); i++)
      check(read_log[i].cycle - read_log[i-1].cycle == period_of(values[v]), $sformatf(
            "reads %0d cycles apart at INTERVAL %0d",
            read_log[i].cycle - read_log[i-1].cycle,
            values[v]
            ));
    end

    // A new INTERVAL applies to the read that waits
    scrub_interval = 1;
    wait_reads(2);
    foreach (changes[i]) begin
      longint last;
      @(negedge clk);
      while (!scrub_read) @(negedge clk);
      scrub_interval = TAD_SCRUB_INTERVAL_BITS'(changes[i]);
      idle(1);
      last = read_log[read_log.size()-1].cycle;
      wait_reads(1);
      check(read_log[read_log.size()-1].cycle - last == period_of(changes[i]), $sformatf(
            "read %0d cycles after the change to INTERVAL %0d",
            read_log[read_log.size()-1].cycle - last,
            changes[i]
            ));
    end

    // A row with a write-back holds the next read one cycle
    scrub_interval = 1;
    wait_reads(2);
    scrub_stop();
    row = expected_row;
    flip_bit(((row + 2) % ROWS) * 4 + 1, 30);
    base = read_log.size();
    scrub_en = 1'b1;
    wait_reads(5);
    for (int i = base + 1; i < read_log.size(); i++)
      check(
          read_log[i].cycle - read_log[i-1].cycle
            == TAD_SCRUB_TURN + (read_log[i-1].row == (row + 2) % ROWS),
          $sformatf(
          "read of row %0d %0d cycles after row %0d",
          read_log[i].row,
          read_log[i].cycle - read_log[i-1].cycle,
          read_log[i-1].row
          ));
    scrub_stop();
    end_test("rate", start);
  endtask

  // Pause in the zero-fill and the self-test, and a disable with a read in flight
  task automatic test_pause();
    longint start = cycle;
    longint last;
    longint resume;
    int row;
    reset_dut(1'b1, 1);
    wait_reads(1);
    check(read_log[0].row == 0, "scrub starts at row 0 after the zero-fill");
    $display("tb_scrub: first scrub read %0d cycles after the fill", read_log[0].cycle - filled_at);
    wait_reads(4);

    // Self-test busy from the cycle after a read
    @(negedge clk);
    while (!scrub_read) @(negedge clk);
    st_busy = 1'b1;
    idle(1);
    row  = expected_row;
    last = read_log[read_log.size()-1].cycle;
    idle(40);
    @(negedge clk);
    st_busy = 1'b0;
    check(read_log[read_log.size()-1].cycle <= last, "no scrub read while the self-test runs");
    check(expected_row == row, "NEXT held through the self-test");
    resume = cycle + 1;
    wait_reads(1);
    check(read_log[read_log.size()-1].row == row, "scrub resumes at NEXT after the self-test");
    check(read_log[read_log.size()-1].cycle - resume < TAD_SCRUB_TURN, $sformatf(
          "scrub resumed %0d cycles after the self-test", read_log[read_log.size()-1].cycle - resume
          ));

    // Self-test busy for the one cycle in which the next read is due
    wait_reads(1);
    last = read_log[read_log.size()-1].cycle;
    while (cycle + 1 < last + TAD_SCRUB_TURN) idle(1);
    st_busy = 1'b1;
    idle(1);
    st_busy = 1'b0;
    wait_reads(1);
    check(read_log[read_log.size()-1].cycle > last + TAD_SCRUB_TURN,
          "no scrub read in the busy cycle");

    // Disable in the cycle after a read of four correctable words
    scrub_stop();
    row = expected_row;
    for (int w = 0; w < 4; w++) flip_bit(row * 4 + w, 17 * w + 3);
    scrub_en = 1'b1;
    @(negedge clk);
    while (!scrub_read) @(negedge clk);
    scrub_en = 1'b0;
    idle(SETTLE);
    check(read_log[read_log.size()-1].row == row, "the read in flight is the row of four errors");
    check(expected_row == (row + 1) % ROWS, "NEXT stops after the read in flight");
    for (int w = 0; w < 4; w++) check_word(row * 4 + w, "write-back after disable");
    scrub_en = 1'b1;
    wait_reads(2);
    check(read_log[read_log.size()-2].row == (row + 1) % ROWS, "scrub resumes at NEXT");

    // A pause longer than the largest INTERVAL leaves the next read due
    scrub_stop();
    scrub_interval = '1;
    idle(1 << TAD_SCRUB_INTERVAL_BITS);
    last = cycle + 1;
    scrub_en = 1'b1;
    idle(TAD_SCRUB_TURN);
    check(read_log[read_log.size()-1].cycle >= last, $sformatf(
          "read within %0d cycles of the enable after a pause of %0d cycles",
          TAD_SCRUB_TURN,
          1 << TAD_SCRUB_INTERVAL_BITS
          ));
    scrub_stop();
    scrub_interval = 1;
    end_test("pause", start);
  endtask

  // Random port traffic: the scrub takes only pairs that no port asks for
  task automatic test_contention();
    longint start = cycle;
    int reads;
    reset_dut(1'b1, 1);
    arb_check = 1'b1;
    rate = 40;
    a_rate = 40;
    pair_set = 8'hff;
    all_modes(M_RANDOM);
    idle(CONTENTION_CYCLES / 2);
    drain();
    reads = read_log.size();

    // Saturated A traffic on two pairs
    pair_set = 8'b0010_0100;
    a_rate = 100;
    rate = 60;
    all_modes(M_RANDOM);
    idle(CONTENTION_CYCLES / 2);
    drain();
    pair_set = 8'hff;
    $display("tb_scrub: %0d scrub reads under random traffic, %0d under saturated traffic", reads,
             read_log.size() - reads);
    $display("tb_scrub: longest waits DMA %0d A %0d B %0d WB %0d", max_wait[P_DMA], max_wait[P_A],
             max_wait[P_B], max_wait[P_WB]);
    check(reads > 0, "the scrub made progress under random traffic");
    scrub_stop();
    end_test("contention", start);
  endtask

  // Port corrections and scrub corrections together. The same port traffic
  // runs with the scrub off and then on, and every port grant and ECC event
  // must come in the same cycle in both runs.
  int scrub_words[$];
  int port_words[$];
  int clean_rows[TAD_SPM_PAIRS][$];

  task automatic corrections_build();
    bit used[int];
    clear_scripts();
    for (int p = 0; p < TAD_SPM_PAIRS; p++) clean_rows[p].delete();
    scrub_words.delete();
    port_words.delete();
    for (int k = 0; k < 32; k++) begin
      int row = 16 + 3 * k;
      scrub_words.push_back(row * 4 + k % 4);
      used[row] = 1'b1;
    end
    for (int g = 0; g < 4; g++)
      for (int k = 0; k < 4; k++) begin
        int row = ROWS / 2 + 128 * g + 9 * k + g;
        port_words.push_back(row * 4 + (k + g) % 4);
        used[row] = 1'b1;
      end
    for (int row = 0; row < 128; row++)
      if (!used.exists(row)) clean_rows[pair_of(row)].push_back(row);
    for (int row = ROWS / 2; row < ROWS / 2 + 512; row++)
      if (!used.exists(row)) clean_rows[pair_of(row)].push_back(row);

    for (int t = 0; t < TRAFFIC_CYCLES; t++) begin
      int group = -1;
      for (int g = 0; g < 4; g++) if (t >= 300 + 700 * g && t < 340 + 700 * g) group = g;

      // Port reads of the faulty words come in groups of four
      if (group >= 0 && t < 304 + 700 * group) begin
        script_a.push_back(read_op(t, port_words[4*group+t-300-700*group] / 4));
      end else if ($urandom_range(99) < 35) begin
        script_a.push_back(read_op(t, pick_row(group)));
      end
      if ($urandom_range(99) < 35) script_b.push_back(read_op(t, pick_row(group)));
      if ($urandom_range(99) < 35) begin
        int row = ($urandom_range(9) == 0) ? scrub_words[$urandom_range(31)] / 4 : pick_row(group);
        if ($urandom_range(1))
          script_dma.push_back(write_op(t, row * 2 + $urandom_range(1), 4'b0000));
        else if (!used.exists(row)) script_dma.push_back(read_op(t, row * 2 + $urandom_range(1)));
      end
      if ($urandom_range(99) < 35) begin
        int row = ($urandom_range(9) == 0) ? scrub_words[$urandom_range(31)] / 4 : pick_row(group);
        script_wb.push_back(write_op(t, row, 4'($urandom_range(15, 1))));
      end
    end
  endtask

  // A traffic row, on the pairs of the faulty words while their group is read
  function automatic int pick_row(input int group);
    int pair = $urandom_range(7);
    if (group >= 0) pair = pair_of(port_words[4*group+$urandom_range(3)] / 4);
    return clean_rows[pair][$urandom_range(clean_rows[pair].size()-1)];
  endfunction

  task automatic corrections_run(input int run);
    int last_row = scrub_words[scrub_words.size()-1] / 4;
    reset_dut(run == 1, 1);
    foreach (scrub_words[i]) flip_bit(scrub_words[i], (7 * i + 1) % 72);
    foreach (port_words[i]) flip_bit(port_words[i], (11 * i + 3) % 72);
    grant_trace[run*P_NUM+P_DMA].delete();
    grant_trace[run*P_NUM+P_A].delete();
    grant_trace[run*P_NUM+P_B].delete();
    grant_trace[run*P_NUM+P_WB].delete();
    event_trace[run].delete();
    trace_t0  = cycle + 1;
    trace_run = run;
    run_scripts(1'b0);
    idle(SETTLE);
    trace_run = -1;
    if (run == 1) begin
      for (int n = 0; expected_row <= last_row && n < 20 * ROWS; n++) idle(1);
      check(expected_row > last_row, "scrub passed every row of its words");
    end
    scrub_stop();
    idle(SETTLE);
    settle_model();
    foreach (port_words[i]) check_word(port_words[i], $sformatf("port correction, run %0d", run));
    foreach (scrub_words[i]) check_word(scrub_words[i], $sformatf("scrub word, run %0d", run));
    if (run == 1) check(fault.num() == 0, $sformatf("%0d faulty words left", fault.num()));
  endtask

  task automatic test_corrections();
    longint start = cycle;
    int port_events = 0;
    corrections_build();
    corrections_run(0);
    corrections_run(1);
    for (int p = 0; p < P_NUM; p++) begin
      check(grant_trace[p].size() == grant_trace[P_NUM+p].size(), $sformatf(
            "port %0d has %0d grants without the scrub and %0d with it",
            p,
            grant_trace[p].size(),
            grant_trace[P_NUM+p].size()
            ));
      for (int i = 0; i < grant_trace[p].size() && i < grant_trace[P_NUM+p].size(); i++) begin
        if (grant_trace[p][i] != grant_trace[P_NUM+p][i]) begin
          check(1'b0, $sformatf(
                "port %0d grant %0d in cycle %0d without the scrub, %0d with it",
                p,
                i,
                grant_trace[p][i],
                grant_trace[P_NUM+p][i]
                ));
          break;
        end
      end
    end
    check(event_trace[0].size() == event_trace[1].size(), $sformatf(
          "%0d port ECC events without the scrub, %0d with it",
          event_trace[0].size(),
          event_trace[1].size()
          ));
    for (int i = 0; i < event_trace[0].size() && i < event_trace[1].size(); i++) begin
      check(
          event_trace[0][i].cycle == event_trace[1][i].cycle
            && event_trace[0][i].ce == event_trace[1][i].ce
            && event_trace[0][i].ue == event_trace[1][i].ue
            && event_trace[0][i].addr == event_trace[1][i].addr
            && event_trace[0][i].syn == event_trace[1][i].syn,
          $sformatf("port ECC event %0d differs with the scrub", i));
      if (event_trace[0][i].ce) port_events++;
    end
    check(port_events == port_words.size(), $sformatf(
          "%0d corrected port reads, %0d faulty words read", port_events, port_words.size()));
    $display("tb_scrub: corrections: %0d port corrections, %0d scrub corrections", port_events,
             scrub_ce_total);
    end_test("corrections", start);
  endtask

  // A second flip in a word whose port correction waits in the queue. With
  // pair set, the DMA read corrects both words of its beat, x and the word
  // below it, and both take a second flip while their entry waits.
  task automatic test_double_queued(input bit pair_words);
    longint start = cycle;
    int row;
    int x;
    int x0;
    int x2;
    int pair;
    int busy_pair;
    int y[3];
    longint t0;
    longint t_flip;
    longint t_read;
    reset_dut(1'b1, 1);
    wait_reads(8);
    scrub_stop();
    row = expected_row;
    pair = pair_of(row);
    busy_pair = (pair + 3) % 8;
    x = row * 4 + 1;
    x0 = row * 4;
    x2 = row * 4 + 3;
    for (int k = 0; k < 3; k++) begin
      y[k] = row_in_pair(busy_pair, 440 + 5 * k) * 4 + k;
      flip_bit(y[k], 5 + k);
    end
    flip_bit(x, 20);
    flip_bit(x2, 68);
    if (pair_words) flip_bit(x0, 33);
    events.delete();

    // A reads the three words on the busy pair first, so the correction of x
    // is fourth in the queue while A, B, DMA and WB keep that pair busy. DMA
    // reads x and holds the pair of x until cycle 8.
    clear_scripts();
    for (int t = 0; t < 3; t++) script_a.push_back(read_op(t, y[t] / 4));
    for (int t = 3; t < 80; t++) script_a.push_back(read_op(t, row_in_pair(busy_pair, 100 + t)));
    for (int t = 0; t < 80; t++) script_b.push_back(read_op(t, row_in_pair(busy_pair, 180 + t)));
    for (int t = 0; t < 80; t++)
      script_wb.push_back(write_op(t, row_in_pair(busy_pair, 260 + t), 4'b1111));
    for (int t = 0; t < 9; t++)
      script_dma.push_back(read_op(t, (t == 3) ? x / 2 : row_in_pair(pair, 300 + t) * 2));
    for (int t = 9; t < 80; t++)
      script_dma.push_back(read_op(t, row_in_pair(busy_pair, 340 + t) * 2));
    // The second flip comes in cycle 6, once the DMA read of x has its data.
    // The DMA holds the pair of x up to cycle 8 unless the queue holds its
    // reads, which frees the pair earlier.
    scrub_en = 1'b1;
    t0       = cycle + 1;
    t_flip   = t0 + 6;
    fork
      run_scripts(1'b0);
      begin
        while (cycle + 1 < t_flip) idle(1);
        flip_bit(x, 45);
        if (pair_words) flip_bit(x0, 50);
      end
    join
    idle(SETTLE);
    scrub_stop();
    settle_model();
    t_read = first_free_cycle(pair, t0);
    check(t_read > t_flip && t_read <= t0 + 9, $sformatf(
          "stimulus: pair of x free from cycle %0d of the script", t_read - t0));
    check(read_cycle_of(row, start) == t_read, $sformatf(
          "scrub read of row %0d in cycle %0d, its pair is free from cycle %0d",
          row,
          read_cycle_of(
              row, start
          ),
          t_read
          ));
    check(ue_log.size() == 0, $sformatf("%0d scrub reports, the good data was queued", ue_log.size()
          ));
    check(events.size() == 4, $sformatf("%0d port ECC events, four corrected reads", events.size()
          ));
    for (int k = 0; k < 4 && k < events.size(); k++) begin
      int word = (k < 3) ? y[k] : pair_words ? x0 : x;
      int bit_index = (k < 3) ? 5 + k : pair_words ? 33 : 20;
      check(
          events[k].ce && !events[k].ue && events[k].addr == word
            && events[k].syn == h_col[bit_index],
          $sformatf("port event %0d is the correction of word %0d", k, word));
    end
    check_word(x, "queued correction over a second flip");
    if (pair_words) check_word(x0, "queued correction of the lower word over a second flip");
    check_word(x2, "scrub correction beside it");
    for (int k = 0; k < 3; k++) check_word(y[k], "queued correction");
    end_test(pair_words ? "double_queued_pair" : "double_queued", start);
  endtask

  // A port write between a scrub read and its write-back. B holds the pair
  // every cycle but two: the scrub read takes the first gap and the port
  // write the second, so the scrub write-back can come only after the hold.
  // A second correctable word in the row keeps the write-back needed, unless
  // the case is alone. The scrub can also be disabled or paused in the cycle
  // after its read.
  localparam NEWER_BOTH = 0;
  localparam NEWER_ALONE = 1;
  localparam NEWER_STOP = 2;
  localparam NEWER_BUSY = 3;

  int newer_ports [10] = '{P_WB, P_DMA, P_WB, P_DMA, P_WB, P_DMA, P_WB, P_DMA, P_WB, P_WB};
  int newer_delays[10] = '{1, 1, 2, 3, 4, 5, 6, 8, 12, 14};

  function automatic longint read_after(input longint after);
    foreach (read_log[i]) if (read_log[i].cycle > after) return read_log[i].cycle;
    return -1;
  endfunction

  task automatic newer_case(input int port, input int delay, input bit uncorrectable,
                            input int mode);
    int row;
    int pair;
    int x;
    int x2;
    longint t0;
    longint gap;
    longint next;
    scrub_stop();
    row = expected_row;
    pair = pair_of(row);
    x = row * 4 + delay % 4;
    x2 = x ^ 2;
    if (uncorrectable) begin
      flip_bit(x, 3);
      flip_bit(x, 50);
    end else begin
      flip_bit(x, 17 + delay);
    end
    if (mode != NEWER_ALONE) flip_bit(x2, 66);
    clear_scripts();
    for (int t = 0; t < NEWER_HOLD; t++)
      if (t != NEWER_GAP && t != NEWER_GAP + delay)
        script_b.push_back(read_op(t, row_in_pair(pair, 100 + t % 16)));
    if (port == P_WB) script_wb.push_back(write_op(NEWER_GAP + delay, row, 4'b0001 << (x % 4)));
    else script_dma.push_back(write_op(NEWER_GAP + delay, x / 2, 4'b0000));
    scrub_en = 1'b1;
    t0 = cycle + 1;
    gap = t0 + NEWER_GAP;
    fork
      run_scripts(1'b1);
      if (mode == NEWER_STOP || mode == NEWER_BUSY) begin
        while (cycle + 1 < gap + 1) idle(1);
        if (mode == NEWER_STOP) scrub_en = 1'b0;
        else st_busy = 1'b1;
        while (cycle + 1 < t0 + NEWER_HOLD + 8) idle(1);
        st_busy = 1'b0;
      end
    join
    idle(SETTLE);
    scrub_stop();
    check(read_cycle_of(row, t0 - 1) == gap, $sformatf(
          "scrub read of row %0d in script cycle %0d, the gap is cycle %0d",
          row,
          read_cycle_of(
              row, t0 - 1
          ) - t0,
          NEWER_GAP
          ));

    // The next read waits for the write-back, which the hold delays
    next = read_after(gap);
    case (mode)
      NEWER_BOTH:
      check(next == t0 + NEWER_HOLD + 1, $sformatf(
            "next read in script cycle %0d, the write-back is free in cycle %0d",
            next - t0,
            NEWER_HOLD
            ));
      NEWER_ALONE:
      if (pair_of((row + 1) % ROWS) != pair) begin
        if (delay == 1)
          check(next == gap + TAD_SCRUB_TURN, $sformatf(
                "next read %0d cycles after a read left with nothing to write", next - gap));
        else
          check(next > gap + delay && next < t0 + NEWER_HOLD, $sformatf(
                "next read %0d cycles after a read whose write-back was cancelled in cycle %0d",
                next - gap,
                delay
                ));
      end
      NEWER_STOP: check(next < 0, "no read after the read in flight while disabled");
      default:
      check(next >= t0 + NEWER_HOLD + 8 && next < t0 + NEWER_HOLD + 8 + TAD_SCRUB_TURN, $sformatf(
            "next read in script cycle %0d, the self-test ends in cycle %0d",
            next - t0,
            NEWER_HOLD + 8
            ));
    endcase
    check_word(x, $sformatf("newer data, port %0d %0d cycles after the scrub read", port, delay));
    check_word(x ^ 1, "other word of the write");
    check_word(x2, "scrub correction beside the newer write");
  endtask

  task automatic test_newer_write();
    longint start = cycle;
    int ue_before;
    reset_dut(1'b1, 1);
    wait_reads(4);
    foreach (newer_delays[i]) newer_case(newer_ports[i], newer_delays[i], 1'b0, NEWER_BOTH);
    newer_case(P_WB, 1, 1'b0, NEWER_ALONE);
    newer_case(P_DMA, 6, 1'b0, NEWER_ALONE);
    newer_case(P_WB, 5, 1'b0, NEWER_STOP);
    newer_case(P_DMA, 3, 1'b0, NEWER_BUSY);

    // Uncorrectable words: a write up to the decode cancels the report, and a
    // later one removes the entry
    ue_before = ue_log.size();
    newer_case(P_WB, 1, 1'b1, NEWER_BOTH);
    newer_case(P_DMA, 2, 1'b1, NEWER_BOTH);
    newer_case(P_WB, CANCEL_LAST, 1'b1, NEWER_BOTH);
    check(ue_log.size() == ue_before, "writes up to the decode cancel the report");
    newer_case(P_DMA, CANCEL_LAST + 1, 1'b1, NEWER_BOTH);
    newer_case(P_WB, 14, 1'b1, NEWER_BOTH);
    check(ue_log.size() == ue_before + 2, "reports stand before later writes");
    check(ue_table.num() == 0, "the later writes removed their entries");
    check_full("after the newer writes");
    end_test("newer_write", start);
  endtask

  // The word of the last injection is left to the ports
  task automatic test_injected();
    longint start = cycle;
    int row;
    int word;
    int events_before;
    logic [127:0] beat;
    reset_dut(1'b1, 1);
    wait_reads(4);
    scrub_stop();

    // Marked word, with a DMA read of the other beat of its row
    row  = expected_row;
    word = row * 4 + 1;
    arm(word, 1'b0, 9, 0);
    dma_access(1'b1, word / 2, {random64(), random64()});
    disarm();
    dma_access(1'b0, word / 2 + 1, '0);
    idle(SETTLE);
    scrub_through(row);
    check_word(word, "injected word left alone");
    check(faulty_bits(word) == 1, "model keeps the injected flip");

    // Marked double flip: no report
    row  = expected_row;
    word = row * 4 + 2;
    arm(word, 1'b1, 3, 60);
    wb_word(word, random64());
    disarm();
    scrub_through(row);
    check(ue_log.size() == 0, "no scrub report of the injected word");
    check_word(word, "injected double flip left alone");

    // An A read ends the mark
    row  = expected_row;
    word = row * 4;
    arm(word, 1'b0, 40, 0);
    wb_word(word, random64());
    disarm();
    events_before = events.size();
    a_read(row);
    idle(SETTLE);
    settle_model();
    check(events.size() == events_before + 1 && events[events.size()-1].addr == word,
          "A read corrects the injected word");
    flip_bit(word, 33);
    scrub_through(row);
    check_word(word, "scrub corrects the word after an A read");

    // A B read ends the mark
    row  = expected_row;
    word = row * 4 + 1;
    arm(word, 1'b0, 22, 0);
    wb_word(word, random64());
    disarm();
    b_read(row);
    idle(SETTLE);
    settle_model();
    flip_bit(word, 23);
    scrub_through(row);
    check_word(word, "scrub corrects the word after a B read");

    // A WB write ends the mark
    row  = expected_row;
    word = row * 4 + 3;
    arm(word, 1'b0, 70, 0);
    dma_access(1'b1, word / 2, {random64(), random64()});
    disarm();
    wb_word(word, random64());
    flip_bit(word, 70);
    scrub_through(row);
    check_word(word, "scrub corrects the word after a WB write");

    // A DMA read ends the mark
    row  = expected_row;
    word = row * 4 + 1;
    arm(word, 1'b0, 64, 0);
    dma_access(1'b1, word / 2, {random64(), random64()});
    disarm();
    dma_access(1'b0, word / 2, '0);
    idle(SETTLE);
    settle_model();
    flip_bit(word, 12);
    scrub_through(row);
    check_word(word, "scrub corrects the word after a DMA read");

    // A scrub write-back never takes the armed injection
    row  = expected_row;
    word = row * 4 + 2;
    flip_bit(word, 11);
    arm(word, 1'b0, 2, 0);
    scrub_through(row);
    check(!inj_done && inj_taken == inj_dones, "scrub write-back takes no injection");
    check_word(word, "scrub correction under an armed injection");
    beat = {random64(), random64()};
    dma_access(1'b1, word / 2, beat);
    disarm();
    check_word(word, "the DMA write took the injection");
    end_test("injected", start);
  endtask

  // Reported-word table: once per word, FULL, entries freed by writes
  task automatic test_ue_table();
    longint start = cycle;
    int bad[10];
    int base = 24;
    int sweep_start;
    int reports;
    reset_dut(1'b0, 1);

    // Six words in rows of their own, then three in one row
    for (int k = 0; k < 6; k++) bad[k] = (base + 3 * k) * 4 + k % 4;
    bad[6] = (base + 20) * 4;
    bad[7] = (base + 20) * 4 + 1;
    bad[8] = (base + 20) * 4 + 3;
    bad[9] = (base + 40) * 4 + 2;
    for (int k = 0; k < 9; k++) begin
      flip_bit(bad[k], k);
      flip_bit(bad[k], 30 + k);
    end

    // First pass: six entries, then a row of three takes the last two
    scrub_through(bad[5] / 4);
    check(ue_log.size() == 6, $sformatf("%0d reports for six words", ue_log.size()));
    check_full("six entries");
    scrub_through(bad[8] / 4);
    check(ue_log.size() == 7 && ue_log[6].count == 3 && ue_log[6].addr == bad[6],
          "three words of one row reported at once, lowest first");
    check(scrub_full && ue_table.exists(bad[7]) && !ue_table.exists(bad[8]),
          "the first two take the last entries and FULL rises");

    // A write frees an entry, and that word goes bad again later
    wb_word(bad[3], random64());
    idle(8);
    check(!scrub_full, "FULL clears when a write frees an entry");
    flip_bit(bad[3], 1);
    flip_bit(bad[3], 2);
    flip_bit(bad[9], 4);
    flip_bit(bad[9], 44);
    scrub_through(bad[9] / 4);
    check(ue_log.size() == 8 && ue_log[7].addr == bad[9], "new word reported");
    check(scrub_full, "the new word fills the table again");

    // A port read of a reported word still reports ECC_UE
    events.delete();
    a_read(bad[4] / 4);
    idle(SETTLE);
    check(events.size() == 1 && events[0].ue && events[0].addr == bad[4],
          "port read of a reported word");

    // Second sweep, idle and with no correction, so of exact length
    reports = ue_log.size();
    scrub_en = 1'b1;
    sweep_start = sweep_log.size();
    while (sweep_log.size() < sweep_start + 2 && cycle < start + 4 * ROWS * TAD_SCRUB_TURN) idle(1);
    check(sweep_log.size() == sweep_start + 2, "two sweep pulses");
    if (sweep_log.size() == sweep_start + 2)
      check(sweep_log[sweep_start+1] - sweep_log[sweep_start] == longint'(ROWS) * TAD_SCRUB_TURN,
            $sformatf(
            "sweep of %0d rows took %0d cycles",
            ROWS,
            sweep_log[sweep_start+1] - sweep_log[sweep_start]
            ));
    scrub_stop();
    check(
        ue_log.size() == reports + 2 && ue_log[reports].addr == bad[3]
          && ue_log[reports+1].addr == bad[8] && ue_log[reports+1].count == 1,
        "second sweep reports only the two words left out of the full table");

    // Free an entry, and the next bad word in row order takes it
    wb_word(bad[0], random64());
    idle(8);
    check_full("entry freed after the second sweep");
    reports = ue_log.size();
    scrub_through(bad[8] / 4);
    check(ue_log.size() == reports + 2, "third sweep reports the two words again");
    check(ue_table.exists(bad[3]) && scrub_full, "the first of them takes the free entry");
    foreach (bad[k]) check_word(bad[k], "uncorrectable words never written by the scrub");
    $display("tb_scrub: ue_table: %0d scrub reports", ue_log.size());
    end_test("ue_table", start);

    // Reset empties the table
    reset_dut(1'b0, 1);
    check(!scrub_full, "reset empties the table");
  endtask

  // Main sequence
  initial begin
    string test_name;
    bit known;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    build_columns();
    build_pair_rows();
    for (int w = 0; w < WORDS; w++) ref_mem[w] = '0;
    known = 1'b0;
    if (test_name == "all" || test_name == "rate") begin
      test_rate();
      known = 1'b1;
    end
    if (test_name == "all" || test_name == "pause") begin
      test_pause();
      known = 1'b1;
    end
    if (test_name == "all" || test_name == "contention") begin
      test_contention();
      known = 1'b1;
    end
    if (test_name == "all" || test_name == "corrections") begin
      test_corrections();
      known = 1'b1;
    end
    if (test_name == "all" || test_name == "double_queued") begin
      test_double_queued(1'b0);
      known = 1'b1;
    end
    if (test_name == "all" || test_name == "double_queued_pair") begin
      test_double_queued(1'b1);
      known = 1'b1;
    end
    if (test_name == "all" || test_name == "newer_write") begin
      test_newer_write();
      known = 1'b1;
    end
    if (test_name == "all" || test_name == "injected") begin
      test_injected();
      known = 1'b1;
    end
    if (test_name == "all" || test_name == "ue_table") begin
      test_ue_table();
      known = 1'b1;
    end
    if (!known) $fatal(1, "tb_scrub: no test %s", test_name);
    if (errors == 0) $display("tb_scrub: %0d checks, 0 errors", checks);
    else $fatal(1, "tb_scrub: %0d checks, %0d errors", checks, errors);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_scrub: watchdog after %0d cycles", WATCHDOG);
  end

endmodule
