// Unit testbench of tad_spm with its own reference memory

bind tad_spm tad_spm_checker u_checker (
    .tad_cmd_flush(1'b0),
    .*
);

module tb_spm;

  `include "tad_defs.vh"

  localparam ROWS = TAD_SPM_ROWS;
  localparam WORDS = 1 << TAD_SPM_WORD_AW;
  localparam A_WAIT_LIMIT = 4;
  localparam WAIT_LIMIT = TAD_SPM_AGE_LIMIT + 4;
  // Port reads held for the corrected write-back queue: the room limit, the
  // longest hold, the fewest cycles with room between two holds, and the
  // longest waits with holds counted in
  localparam CWB_LIMIT = TAD_SPM_CWB_ENTRIES - 3;
  localparam HOLD_LIMIT = TAD_SPM_CWB_ENTRIES * (TAD_SPM_AGE_LIMIT + 4) + 1;
  localparam ROOM_RUN = 4;
  localparam A_TOTAL_LIMIT = HOLD_LIMIT + 3;
  localparam TOTAL_LIMIT = 4 * HOLD_LIMIT + WAIT_LIMIT;
  localparam WATCHDOG = 2000000;
  localparam RANDOM_CYCLES = 20000;
  localparam SATURATED_CYCLES = 20000;
  localparam SETTLE = 64;

  // Port ids, in the order ECC events are reported
  localparam P_DMA = 0;
  localparam P_A = 1;
  localparam P_B = 2;
  localparam P_WB = 3;
  localparam P_CWB = 4;
  localparam P_NUM = 5;

  // Driver modes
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
      .tad_csr_inj_new       (1'b0),
      .tad_spm_inj_done      (inj_done),
      .tad_spm_ce            (spm_ce),
      .tad_spm_ue            (spm_ue),
      .tad_spm_err_addr      (err_addr),
      .tad_spm_err_syn       (err_syn),
      .tad_spm_alm_transport (alm_transport),
      .tad_spm_filled        (filled),
      .tad_res_st_dma_step   (1'b0),
      .tad_spm_st_dma_all    (),
      .tad_csr_scrub_en      (1'b0),
      .tad_csr_scrub_interval('0),
      .tad_res_st_busy       (1'b0),
      .tad_spm_scrub_row     (),
      .tad_spm_scrub_read    (),
      .tad_spm_scrub_sweep   (),
      .tad_spm_scrub_ce_count(),
      .tad_spm_scrub_ue_count(),
      .tad_spm_scrub_ue_addr (),
      .tad_spm_scrub_full    ()
  );

  // Bookkeeping
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Reference model: memory, injected faults and the code's columns
  logic [63:0] ref_mem[WORDS];
  logic [71:0] fault[int];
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

    // Address fold: the first 16 bytes of weight 4 with bit 7 set, in order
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

  function automatic logic [71:0] pattern_of(input bit dbl, input int bit0, input int bit1);
    logic [71:0] p = '0;
    if (bit0 < 72) p[bit0] = ~p[bit0];
    if (dbl && bit1 < 72) p[bit1] = ~p[bit1];
    return p;
  endfunction

  function automatic int pair_of(input int row);
    return (row & 7) ^ ((row >> 3) & 7) ^ ((row >> 6) & 7) ^ ((row >> 9) & 7);
  endfunction

  function automatic logic [1:0] res3(input logic [31:0] value);
    return 2'(value % 3);
  endfunction

  // Read data as the model sees it, with the fault of each word applied
  function automatic logic [63:0] model_word(input int word, output bit ue);
    logic [63:0] value = ref_mem[word];
    ue = 1'b0;
    if (fault.exists(word) && $countones(fault[word]) > 1) begin
      value ^= fault[word][63:0];
      ue = 1'b1;
    end
    return value;
  endfunction

  // Expected reads per port
  typedef struct {
    longint due;
    logic [255:0] data;
    bit rerr;
  } read_t;
  read_t a_exp  [$];
  read_t b_exp  [$];
  read_t dma_exp[$];

  // ECC event log
  typedef struct {
    longint cycle;
    bit ce;
    bit ue;
    int addr;
    logic [7:0] syn;
  } event_t;
  event_t events[$];

  // Arbitration model state. A port read is presented to the arbiters only
  // while the queue has room, and its age counts only the cycles in which it
  // was presented.
  int wait_cycles[P_NUM];
  int age_cycles[P_NUM];
  int max_wait[P_NUM];
  int max_age[P_NUM];

  // Queue room model: the busy entries of the queue, and the port reads we saw
  // granted in the last three cycles, which push in the third
  int reads_s1 = 0;
  int reads_s2 = 0;
  int reads_s3 = 0;
  bit model_hold = 1'b0;
  int holds = 0;
  int hold_cycles = 0;
  int longest_hold = 0;
  int room_run = 0;
  int shortest_run = -1;
  bit held_once = 1'b0;
  longint last_write_cycle[int];
  int last_write_port[int];
  int raw_other_port = 0;
  bit model_inj_used = 1'b0;
  int inj_grants = 0;
  int inj_dones = 0;
  int bad_res_grants = 0;
  int alarms = 0;
  longint last_bad_res = -10;
  longint last_inj_grant = -10;
  bit arb_check = 1'b1;

  // Model grant of one pair: aged first in order WB, B, DMA, write-back, then A, then the rest
  function automatic int model_grant(input bit [P_NUM-1:0] req, input bit [P_NUM-1:0] aged);
    int order[4] = '{P_WB, P_B, P_DMA, P_CWB};
    foreach (order[i]) if (req[order[i]] && aged[order[i]]) return order[i];
    if (req[P_A]) return P_A;
    foreach (order[i]) if (req[order[i]]) return order[i];
    return -1;
  endfunction

  // Monitor: grants, model updates, read and event checks
  always @(posedge clk) begin
    if (rst_n) begin
      bit [P_NUM-1:0] req;
      bit [P_NUM-1:0] shown;
      bit [P_NUM-1:0] gnt;
      int pair[P_NUM];
      bit [P_NUM-1:0] aged;
      int claimed;
      bit room;
      bit ue;
      read_t r;

      cycle++;
      req = {dut.tad_spm_cwb_req, wb_req, b_req, a_req, dma_req};

      // Queue room and holds
      claimed = $countones(dut.u_cwb.tad_spm_cwb_busy) + reads_s1 + reads_s2 + reads_s3;
      room = claimed == 0 || (!model_hold && claimed <= CWB_LIMIT);
      model_hold = !room;
      check(claimed <= TAD_SPM_CWB_ENTRIES, $sformatf(
            "%0d queue entries claimed, more than the queue has", claimed));
      check(dut.tad_spm_cwb_room == room, $sformatf(
            "queue room %0b, the model has %0b with %0d entries claimed", dut.tad_spm_cwb_room,
            room, claimed));
      shown = req & {2'b11, room, room, room | dma_we};
      if (!room) begin
        if (hold_cycles == 0 && held_once) begin
          if (shortest_run < 0 || room_run < shortest_run) shortest_run = room_run;
          check(room_run >= ROOM_RUN, $sformatf(
                "port reads held again after %0d cycles with room", room_run));
        end
        hold_cycles++;
      end else begin
        if (hold_cycles > 0) begin
          holds++;
          if (hold_cycles > longest_hold) longest_hold = hold_cycles;
          check(hold_cycles <= HOLD_LIMIT, $sformatf("port reads held %0d cycles", hold_cycles));
          hold_cycles = 0;
          held_once = 1'b1;
          room_run = 0;
        end
        room_run++;
      end
      gnt = {dut.tad_spm_cwb_gnt, wb_gnt, b_gnt, a_gnt, dma_gnt};
      pair[P_DMA] = pair_of(int'(dma_addr >> 1));
      pair[P_A] = pair_of(int'(a_addr));
      pair[P_B] = pair_of(int'(b_addr));
      pair[P_WB] = pair_of(int'(wb_addr));
      pair[P_CWB] = int'(dut.tad_spm_cwb_pair);

      if (!filled) begin
        check(gnt == '0, "grant during zero-fill");
      end else begin
        // Arbitration order and wait bound
        for (int p = 0; p < P_NUM; p++) aged[p] = (p != P_A) && age_cycles[p] >= TAD_SPM_AGE_LIMIT;
        if (arb_check) begin
          for (int pr = 0; pr < TAD_SPM_PAIRS; pr++) begin
            bit [P_NUM-1:0] pair_req;
            int expect_port;
            for (int p = 0; p < P_NUM; p++) pair_req[p] = shown[p] && pair[p] == pr;
            expect_port = model_grant(pair_req, aged);
            for (int p = 0; p < P_NUM; p++)
            if (pair[p] == pr && req[p])
              check(
                  gnt[p] == (expect_port == p), $sformatf(
                  "pair %0d grant of port %0d: got %0b, model picks %0d", pr, p, gnt[p], expect_port
                  ));
          end
        end
        for (int p = 0; p < P_NUM; p++) begin
          if (req[p] && gnt[p]) begin
            if (wait_cycles[p] > max_wait[p]) max_wait[p] = wait_cycles[p];
            if (age_cycles[p] > max_age[p]) max_age[p] = age_cycles[p];
            check(age_cycles[p] <= ((p == P_A) ? A_WAIT_LIMIT : WAIT_LIMIT), $sformatf(
                  "port %0d waited %0d cycles presented", p, age_cycles[p]));
            check(wait_cycles[p] <= ((p == P_A) ? A_TOTAL_LIMIT : TOTAL_LIMIT), $sformatf(
                  "port %0d waited %0d cycles", p, wait_cycles[p]));
            wait_cycles[p] = 0;
            age_cycles[p]  = 0;
          end else if (req[p]) begin
            wait_cycles[p]++;
            if (shown[p]) age_cycles[p]++;
          end else begin
            wait_cycles[p] = 0;
            age_cycles[p]  = 0;
          end
        end
      end
      reads_s3 = reads_s2;
      reads_s2 = reads_s1;
      reads_s1 = a_gnt + b_gnt + (dma_gnt && !dma_we);

      // Reads take the model data in the grant cycle
      if (a_gnt) begin
        r.due  = cycle + TAD_SPM_RD_LAT;
        r.rerr = 1'b0;
        for (int w = 0; w < 4; w++) begin
          automatic int word = int'(a_addr) * 4 + w;
          r.data[64*w+:64] = model_word(word, ue);
          r.rerr |= ue;
          if (last_write_cycle.exists(
                  word
              ) && last_write_port[word] != P_A && cycle - last_write_cycle[word] <= TAD_SPM_RD_LAT)
            raw_other_port++;
        end
        a_exp.push_back(r);
      end
      if (b_gnt) begin
        r.due  = cycle + TAD_SPM_RD_LAT;
        r.rerr = 1'b0;
        for (int w = 0; w < 4; w++) begin
          automatic int word = int'(b_addr) * 4 + w;
          r.data[64*w+:64] = model_word(word, ue);
          r.rerr |= ue;
          if (last_write_cycle.exists(
                  word
              ) && last_write_port[word] != P_B && cycle - last_write_cycle[word] <= TAD_SPM_RD_LAT)
            raw_other_port++;
        end
        b_exp.push_back(r);
      end
      if (dma_gnt && !dma_we) begin
        r.due  = cycle + TAD_SPM_RD_LAT;
        r.rerr = 1'b0;
        r.data = '0;
        for (int w = 0; w < 2; w++) begin
          automatic int word = int'(dma_addr) * 2 + w;
          r.data[64*w+:64] = model_word(word, ue);
          r.rerr |= ue;
          if (last_write_cycle.exists(
                  word
              ) && last_write_port[word] != P_DMA &&
                  cycle - last_write_cycle[word] <= TAD_SPM_RD_LAT)
            raw_other_port++;
        end
        dma_exp.push_back(r);
      end

      // Writes, with the injection model
      if (!inj_arm) model_inj_used = 1'b0;
      if (dma_gnt && dma_we) begin
        automatic bit bad = 1'b0;
        for (int w = 0; w < 2; w++) write_word(int'(dma_addr) * 2 + w, dma_wdata[64*w+:64], P_DMA);
        for (int h = 0; h < 4; h++) bad |= dma_wres[2*h+:2] != res3(dma_wdata[32*h+:32]);
        if (bad) begin
          bad_res_grants++;
          last_bad_res = cycle;
        end
      end
      if (wb_gnt) begin
        automatic bit bad = 1'b0;
        for (int w = 0; w < 4; w++)
        if (wb_mask[w]) begin
          write_word(int'(wb_addr) * 4 + w, wb_data[64*w+:64], P_WB);
          for (int h = 2 * w; h < 2 * w + 2; h++) bad |= wb_res[2*h+:2] != res3(wb_data[32*h+:32]);
        end
        if (bad) begin
          bad_res_grants++;
          last_bad_res = cycle;
        end
      end

      // Read returns
      check_return(a_rvalid, a_rdata, a_rres, a_rerr, 4, a_exp, "A");
      check_return(b_rvalid, b_rdata, b_rres, b_rerr, 4, b_exp, "B");
      check_return(dma_rvalid, {128'd0, dma_rdata}, {8'd0, dma_rres}, dma_rerr, 2, dma_exp, "DMA");

      // Alarm and injection pulses within two cycles of their cause
      if (alm_transport) begin
        alarms++;
        check(cycle - last_bad_res <= 2, "transport alarm without a bad residue");
      end
      if (inj_done) begin
        inj_dones++;
        check(cycle - last_inj_grant <= 2, "inj_done without an injected write");
      end

      if (spm_ce || spm_ue) events.push_back('{cycle, spm_ce, spm_ue, int'(err_addr), err_syn});
    end
  end

  task automatic write_word(input int word, input logic [63:0] value, input int port);
    ref_mem[word] = value;
    fault.delete(word);
    if (inj_arm && !inj_target && !model_inj_used && word == int'(inj_addr[31:3]) % WORDS) begin
      fault[word] = pattern_of(inj_double, inj_bit0, inj_bit1);
      model_inj_used = 1'b1;
      inj_grants++;
      last_inj_grant = cycle;
    end
    last_write_cycle[word] = cycle;
    last_write_port[word]  = port;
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

  // Random stimulus settings
  int dma_mode = M_IDLE;
  int a_mode = M_IDLE;
  int b_mode = M_IDLE;
  int wb_mode = M_IDLE;
  int rate = 50;
  int a_rate = 50;
  int window_base = 0;
  int window_pct = 60;
  bit [7:0] pair_set = 8'hff;

  function automatic int random_row();
    int row;
    do begin
      if ($urandom_range(99) < window_pct) row = (window_base + $urandom_range(31)) % ROWS;
      else row = $urandom_range(ROWS - 1);
    end while (!pair_set[pair_of(
        row
    )]);
    return row;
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

  // Directed requests: each drives its port and returns after the grant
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

  task automatic dma_access(input bit we, input int beat, input logic [127:0] data,
                            input logic [7:0] res);
    dma_req   = 1'b1;
    dma_we    = we;
    dma_addr  = TAD_SPM_BEAT_AW'(beat);
    dma_wdata = data;
    dma_wres  = res;
    do @(negedge clk); while (!dma_gnt);
    idle(1);
    dma_req = 1'b0;
  endtask

  task automatic wb_write(input int row, input logic [255:0] data, input logic [3:0] mask,
                          input logic [15:0] res);
    wb_req  = 1'b1;
    wb_addr = TAD_SPM_ROW_AW'(row);
    wb_data = data;
    wb_mask = mask;
    wb_res  = res;
    do @(negedge clk); while (!wb_gnt);
    idle(1);
    wb_req = 1'b0;
  endtask

  // Random requesters, each active while its port is in random mode
  task automatic a_random();
    forever begin
      if (a_mode == M_RANDOM && $urandom_range(99) < a_rate) a_read(random_row());
      else idle(1);
    end
  endtask

  task automatic b_random();
    forever begin
      if (b_mode == M_RANDOM && $urandom_range(99) < rate) b_read(random_row());
      else idle(1);
    end
  endtask

  task automatic dma_random();
    logic [127:0] data;
    forever begin
      if (dma_mode == M_RANDOM && $urandom_range(99) < rate) begin
        data = {random64(), random64()};
        dma_access(1'($urandom_range(1)), random_row() * 2 + $urandom_range(1), data, beat_res(data
                   ));
      end else begin
        idle(1);
      end
    end
  endtask

  task automatic wb_random();
    logic [255:0] data;
    forever begin
      if (wb_mode == M_RANDOM && $urandom_range(99) < rate) begin
        data = {random64(), random64(), random64(), random64()};
        wb_write(random_row(), data, 4'($urandom_range(15, 1)), row_res(data));
      end else begin
        idle(1);
      end
    end
  endtask

  initial a_random();
  initial b_random();
  initial dma_random();
  initial wb_random();

  // Stimulus changes one time step after the clock edge; grants are sampled
  // in mid-cycle, where they decide the coming edge
  task automatic idle(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic all_modes(input int mode);
    a_mode   = mode;
    b_mode   = mode;
    dma_mode = mode;
    wb_mode  = mode;
  endtask

  // Wait until every port has let go and every read has returned
  task automatic drain();
    all_modes(M_IDLE);
    idle(1);
    while (a_req || b_req || dma_req || wb_req) idle(1);
    idle(SETTLE);
  endtask

  function automatic int row_in_pair(input int pair, input int skip);
    for (int row = 0; row < ROWS; row++)
    if (pair_of(row) == pair) begin
      if (skip == 0) return row;
      skip--;
    end
    return -1;
  endfunction

  // Arm injection for one 64-bit word
  task automatic arm(input int word, input bit dbl, input int bit0, input int bit1);
    inj_addr   = word << 3;
    inj_double = dbl;
    inj_bit0   = 7'(bit0);
    inj_bit1   = 7'(bit1);
    inj_target = 1'b0;
    inj_arm    = 1'b1;
    idle(1);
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

  // Write one word with an injected fault through the DMA port
  task automatic dma_write_fault(input int word, input logic [63:0] value, input bit dbl,
                                 input int bit0, input int bit1);
    logic [127:0] data;
    int beat = word >> 1;
    data = {ref_mem[beat*2+1], ref_mem[beat*2]};
    data[64*(word&1)+:64] = value;
    arm(word, dbl, bit0, bit1);
    dma_access(1'b1, beat, data, beat_res(data));
    disarm();
  endtask

  task automatic wb_write_fault(input int word, input logic [63:0] value, input bit dbl,
                                input int bit0, input int bit1);
    logic [255:0] data = {random64(), random64(), random64(), random64()};
    data[64*(word&3)+:64] = value;
    arm(word, dbl, bit0, bit1);
    wb_write(word >> 2, data, 4'b0001 << (word & 3), row_res(data));
    disarm();
  endtask

  function automatic bit event_is(input int index, input bit ce, input bit ue, input int addr,
                                  input logic [7:0] syn);
    return index < events.size() && events[index].ce == ce && events[index].ue == ue
        && events[index].addr == addr && events[index].syn == syn;
  endfunction

  // Directed ECC cases
  task automatic ecc_single_cases();
    int bits[6] = '{0, 5, 31, 63, 64, 71};
    foreach (bits[i]) begin
      int row = random_row();
      int word = row * 4 + (i % 4);
      logic [63:0] value = random64();
      events.delete();
      if (i % 2) wb_write_fault(word, value, 1'b0, bits[i], 0);
      else dma_write_fault(word, value, 1'b0, bits[i], 0);
      check(fault.exists(word), "model took the injection");

      // First read corrects and reports
      if (i % 3 == 0) a_read(row);
      else if (i % 3 == 1) b_read(row);
      else dma_access(1'b0, word >> 1, '0, '0);
      idle(SETTLE);
      check(events.size() == 1, $sformatf("one event for bit %0d, saw %0d", bits[i], events.size()
            ));
      check(event_is(0, 1'b1, 1'b0, word, h_col[bits[i]]), $sformatf(
            "ce event address and syndrome for bit %0d", bits[i]));

      // The write-back has fixed the RAM, so a second read is clean
      fault.delete(word);
      events.delete();
      a_read(row);
      idle(SETTLE);
      check(events.size() == 0, $sformatf("second read of bit %0d clean", bits[i]));
    end
  endtask

  task automatic ecc_double_cases();
    int pairs[4][2] = '{'{0, 1}, '{3, 70}, '{64, 71}, '{10, 50}};
    foreach (pairs[i]) begin
      int row = random_row();
      int word = row * 4 + (i % 4);
      logic [63:0] value = random64();
      logic [71:0] pattern = pattern_of(1'b1, pairs[i][0], pairs[i][1]);
      events.delete();
      dma_write_fault(word, value, 1'b1, pairs[i][0], pairs[i][1]);
      a_read(row);
      idle(SETTLE);
      check(events.size() == 1 && event_is(0, 1'b0, 1'b1, word, syndrome_of(pattern)), $sformatf(
            "ue event for bits %0d and %0d", pairs[i][0], pairs[i][1]));

      // No write-back for an uncorrectable word
      events.delete();
      b_read(row);
      idle(SETTLE);
      check(events.size() == 1 && events[0].ue, "uncorrectable word stays uncorrectable");
      value = random64();
      wb_write(row, {4{value}}, 4'b1111, row_res({4{value}}));
      idle(4);
    end
  endtask

  // Only the first of two writes to the armed word takes the flip
  task automatic ecc_inject_once_case();
    int row = random_row();
    int word = row * 4 + 3;
    logic [127:0] data = {random64(), random64()};
    events.delete();
    arm(word, 1'b0, 12, 0);
    dma_access(1'b1, word >> 1, data, beat_res(data));
    data = {random64(), random64()};
    dma_access(1'b1, word >> 1, data, beat_res(data));
    inj_arm = 1'b0;
    idle(4);
    check(!fault.exists(word), "second write cleared the model fault");
    a_read(row);
    idle(SETTLE);
    check(events.size() == 0, "second write to the armed word is clean");

    // Armed for the accumulator, the scratchpad leaves the write alone
    events.delete();
    inj_addr   = word << 3;
    inj_double = 1'b0;
    inj_bit0   = 7'd12;
    inj_target = 1'b1;
    inj_arm    = 1'b1;
    idle(1);
    dma_access(1'b1, word >> 1, data, beat_res(data));
    idle(4);
    inj_arm    = 1'b0;
    inj_target = 1'b0;
    a_read(row);
    idle(SETTLE);
    check(events.size() == 0, "accumulator injection ignored");
  endtask

  // Two errors read in one cycle: the lowest port is reported, an uncorrectable one first
  task automatic ecc_order_case();
    int row_a = row_in_pair(2, 5);
    int row_b = row_in_pair(5, 5);
    int beat = row_in_pair(6, 5) * 2;
    events.delete();
    dma_write_fault(row_a * 4 + 1, random64(), 1'b0, 9, 0);
    dma_write_fault(row_b * 4 + 2, random64(), 1'b0, 40, 0);
    dma_write_fault(beat * 2, random64(), 1'b0, 66, 0);
    fork
      a_read(row_a);
      b_read(row_b);
    join
    idle(SETTLE);
    check(events.size() == 1 && event_is(0, 1'b1, 1'b0, row_a * 4 + 1, h_col[9]),
          "A reported before B");
    events.delete();
    dma_write_fault(row_a * 4 + 1, random64(), 1'b0, 9, 0);
    fork
      a_read(row_a);
      dma_access(1'b0, beat, '0, '0);
    join
    idle(SETTLE);
    check(events.size() == 1 && event_is(0, 1'b1, 1'b0, beat * 2, h_col[66]),
          "DMA reported before A");
    events.delete();
    dma_write_fault(row_b * 4 + 2, random64(), 1'b1, 40, 41);
    dma_write_fault(row_a * 4 + 1, random64(), 1'b0, 9, 0);
    fork
      a_read(row_a);
      b_read(row_b);
    join
    idle(SETTLE);
    check(events.size() == 1 && event_is(
          0, 1'b1, 1'b1, row_b * 4 + 2, syndrome_of(pattern_of(1'b1, 40, 41))),
          "uncorrectable reported over correctable");
    wb_write(row_b, '0, 4'b1111, '0);
    fault.delete(row_a * 4 + 1);
    fault.delete(beat * 2);
    idle(4);
  endtask

  // A newer write granted before the corrected write-back must survive it
  task automatic ecc_race_cases();
    int pair = 3;
    int row = row_in_pair(pair, 7);
    int word = row * 4 + 2;
    logic [255:0] newer;
    int delays[5] = '{1, 2, 3, 4, 6};

    // Write-back starved by A traffic on the same pair, newer write from WB
    events.delete();
    dma_write_fault(word, random64(), 1'b0, 17, 0);
    newer = {random64(), random64(), random64(), random64()};
    fork
      begin
        a_read(row);
        for (int k = 0; k < 40; k++) a_read(row_in_pair(pair, 20 + k));
      end
      begin
        idle(2);
        wb_write(row, newer, 4'b0100, row_res(newer));
      end
    join
    idle(SETTLE);
    check(events.size() == 1, "one corrected read alarms_seen the newer write");
    events.delete();
    b_read(row);
    idle(SETTLE);
    check(events.size() == 0, "newer word read clean");

    // Newer write right behind the read, still in flight when the error is found
    foreach (delays[i]) begin
      events.delete();
      dma_write_fault(word, random64(), 1'b0, 30 + i, 0);
      newer = {random64(), random64(), random64(), random64()};
      fork
        b_read(row);
        begin
          idle(delays[i]);
          wb_write(row, newer, 4'b0100, row_res(newer));
        end
      join
      idle(SETTLE);
      events.delete();
      a_read(row);
      idle(SETTLE);
      check(events.size() == 0, $sformatf("newer write %0d cycles behind the read kept", delays[i]
            ));
    end
  endtask

  // Several corrected words in one read, and in reads of three ports in one
  // cycle. Each read reports one event, and every corrected word must be
  // written back, so the next read of it is clean.
  task automatic multi_fault(input int row, input logic [3:0] words, input int bit0);
    for (int w = 0; w < 4; w++)
      if (words[w]) wb_write_fault(row * 4 + w, random64(), 1'b0, bit0 + 9 * w, 0);
  endtask

  task automatic multi_clean(input int row, input logic [3:0] words, input string what);
    for (int w = 0; w < 4; w++) if (words[w]) fault.delete(row * 4 + w);
    events.delete();
    a_read(row);
    b_read(row);
    dma_access(1'b0, row * 2, '0, '0);
    dma_access(1'b0, row * 2 + 1, '0, '0);
    idle(SETTLE);
    check(events.size() == 0, $sformatf("%s: later reads corrected %0d times", what, events.size()));
  endtask

  task automatic ecc_multi_cases();
    int row_a = row_in_pair(1, 11);
    int row_b = row_in_pair(6, 11);
    int row_d = row_in_pair(3, 11);
    logic [255:0] newer;

    // Two words of an A row, then four of a B row
    events.delete();
    multi_fault(row_a, 4'b1010, 2);
    a_read(row_a);
    idle(SETTLE);
    check(events.size() == 1 && event_is(0, 1'b1, 1'b0, row_a * 4 + 1, h_col[11]),
          "two corrected words of an A row: one event at the lower word");
    multi_clean(row_a, 4'b1010, "two words of an A row");

    events.delete();
    multi_fault(row_b, 4'b1111, 5);
    b_read(row_b);
    idle(SETTLE);
    check(events.size() == 1 && event_is(0, 1'b1, 1'b0, row_b * 4, h_col[5]),
          "four corrected words of a B row: one event at word 0");
    multi_clean(row_b, 4'b1111, "four words of a B row");

    // Both words of a DMA read
    events.delete();
    multi_fault(row_d, 4'b1100, 20);
    dma_access(1'b0, row_d * 2 + 1, '0, '0);
    idle(SETTLE);
    check(events.size() == 1 && event_is(0, 1'b1, 1'b0, row_d * 4 + 2, h_col[38]),
          "two corrected words of a DMA read: one event at the lower word");
    multi_clean(row_d, 4'b1100, "two words of a DMA read");

    // DMA, A and B read corrected words in the same cycle
    events.delete();
    multi_fault(row_a, 4'b0110, 1);
    multi_fault(row_b, 4'b1000, 3);
    multi_fault(row_d, 4'b0011, 7);
    fork
      a_read(row_a);
      b_read(row_b);
      dma_access(1'b0, row_d * 2, '0, '0);
    join
    idle(SETTLE);
    check(events.size() == 1 && event_is(0, 1'b1, 1'b0, row_d * 4, h_col[7]),
          "three ports corrected in one cycle: one event at the DMA word");
    multi_clean(row_a, 4'b0110, "three ports in one cycle, A");
    multi_clean(row_b, 4'b1000, "three ports in one cycle, B");
    multi_clean(row_d, 4'b0011, "three ports in one cycle, DMA");

    // A newer write to one word of a queued row leaves the other corrections
    for (int delay = 1; delay <= 4; delay++) begin
      events.delete();
      multi_fault(row_a, 4'b0101, 30 + delay);
      newer = {random64(), random64(), random64(), random64()};
      fork
        a_read(row_a);
        begin
          idle(delay);
          wb_write(row_a, newer, 4'b0100, row_res(newer));
        end
      join
      idle(SETTLE);
      check(events.size() == 1, $sformatf("newer write %0d cycles behind: one corrected read", delay));
      multi_clean(row_a, 4'b0101, $sformatf("newer write %0d cycles behind", delay));
    end
  endtask

  // Errors found faster than the busy pair can take their write-backs
  task automatic ecc_queue_full_case();
    int pair = 4;
    int rows[6];
    foreach (rows[i]) begin
      rows[i] = row_in_pair(pair, 30 + i);
      dma_write_fault(rows[i] * 4, random64(), 1'b0, 3 + i, 0);
    end
    events.delete();
    foreach (rows[i]) a_read(rows[i]);
    for (int k = 0; k < 24; k++) a_read(row_in_pair(pair, 40 + k));
    idle(SETTLE);
    check(events.size() == 6, "six corrected reads");
    foreach (rows[i]) fault.delete(rows[i] * 4);
    events.delete();
    foreach (rows[i]) a_read(rows[i]);
    idle(SETTLE);
    check(events.size() == 0, $sformatf("%0d of six corrections dropped", events.size()));
  endtask

  // Hold and wait figures from here on
  task automatic clear_stats();
    for (int p = 0; p < P_NUM; p++) begin
      max_wait[p] = 0;
      max_age[p]  = 0;
    end
    holds = 0;
    longest_hold = 0;
    shortest_run = -1;
  endtask

  // Dense corrections. The three read ports read rows with corrected words at
  // full rate, while WB and DMA writes to other rows of the same pairs compete
  // with the write-backs, so the queue fills and holds the port reads. Every
  // correction must land, so a second round reads every row clean.
  task automatic ecc_dense_case(input string name, input int pairs[$], input int rows_per_port,
                                input bit dma_reads, input int dma_writes);
    int rows[3][$];
    int writes[$];
    int words[$];
    bit reading = 1'b1;
    int timeout = 0;

    // Rows of each read port and of the writers, spread over the pairs
    for (int port = 0; port < (dma_reads ? 3 : 2); port++)
      for (int k = 0; k < rows_per_port; k++)
        rows[port].push_back(row_in_pair(pairs[k%pairs.size()], 100 + port * 64 + k / pairs.size()));
    for (int k = 0; k < 16 * pairs.size(); k++)
      writes.push_back(row_in_pair(pairs[k%pairs.size()], 400 + k / pairs.size()));

    // One to four corrected words in every row read
    for (int port = 0; port < (dma_reads ? 3 : 2); port++)
      foreach (rows[port][k]) begin
        logic [3:0] mask = 4'(1 + (7 * k + 3 * port) % 15);
        for (int w = 0; w < 4; w++)
          if (mask[w]) begin
            words.push_back(rows[port][k] * 4 + w);
            wb_write_fault(rows[port][k] * 4 + w, random64(), 1'b0, (5 * k + 17 * w + port) % 72, 0);
          end
      end

    clear_stats();
    events.delete();
    fork
      begin
        fork
          foreach (rows[0][k]) a_read(rows[0][k]);
          foreach (rows[1][k]) b_read(rows[1][k]);
          foreach (rows[2][k]) begin
            dma_access(1'b0, rows[2][k] * 2, '0, '0);
            for (int n = 0; n < dma_writes; n++) begin
              logic [127:0] data = {random64(), random64()};
              dma_access(1'b1, writes[(k+n)%writes.size()] * 2 + n % 2, data, beat_res(data));
            end
            dma_access(1'b0, rows[2][k] * 2 + 1, '0, '0);
          end
        join
        reading = 1'b0;
      end
      // Without reads of its own the DMA writes as long as the others read
      for (int k = 0; !dma_reads && reading; k++) begin
        logic [127:0] data = {random64(), random64()};
        dma_access(1'b1, writes[k%writes.size()] * 2 + k % 2, data, beat_res(data));
      end
      for (int k = 0; reading; k++) begin
        logic [255:0] data = {random64(), random64(), random64(), random64()};
        wb_write(writes[k%writes.size()], data, 4'($urandom_range(15, 1)), row_res(data));
      end
    join
    while (dut.u_cwb.tad_spm_cwb_busy != '0 && timeout < HOLD_LIMIT) begin
      idle(1);
      timeout++;
    end
    idle(SETTLE);
    check(dut.u_cwb.tad_spm_cwb_busy == '0, $sformatf("%s: queue still busy", name));
    check(events.size() > 0, $sformatf("%s: corrected reads reported", name));
    check(holds > 0, $sformatf("%s: port reads held for the queue", name));
    $display("tb_spm: dense %s: %0d holds, longest %0d cycles, fewest %0d cycles with room between two",
             name, holds, longest_hold, shortest_run);
    $display("tb_spm: dense %s: longest waits DMA %0d A %0d B %0d WB %0d, presented DMA %0d A %0d B %0d WB %0d",
             name, max_wait[P_DMA], max_wait[P_A], max_wait[P_B], max_wait[P_WB], max_age[P_DMA],
             max_age[P_A], max_age[P_B], max_age[P_WB]);

    // Second round: every corrected word was written back
    foreach (words[i]) fault.delete(words[i]);
    events.delete();
    for (int port = 0; port < 3; port++) foreach (rows[port][k]) a_read(rows[port][k]);
    idle(SETTLE);
    check(events.size() == 0, $sformatf(
          "%s: %0d reads of the second round corrected again", name, events.size()));
  endtask

  // Address folding. A forced line register stands for a RAM decoder fault
  // and a forced read select for a bank-pair mux fault. The word of the other
  // address must decode as uncorrectable, with the fold difference as syndrome.
  int fold_line = 0;
  int fold_pair = 0;

  task automatic fold_read_case(input int row_read, input int row_got, input bit by_pair,
                                input string what);
    logic [255:0] near = {random64(), random64(), random64(), random64()};
    logic [255:0] far = {random64(), random64(), random64(), random64()};
    wb_write(row_read, near, 4'b1111, row_res(near));
    wb_write(row_got, far, 4'b1111, row_res(far));
    idle(4);
    for (int w = 0; w < 4; w++) begin
      check($countones(near[64*w+:64] ^ far[64*w+:64]) > 1, "fold case data differ");
      fault[row_read*4+w] = {8'd0, near[64*w+:64] ^ far[64*w+:64]};
    end
    events.delete();
    if (by_pair) begin
      // The other pair's RAM output still holds its last read, row_got
      a_read(row_got);
      idle(SETTLE);
      events.delete();
      fold_pair = pair_of(row_got);
      force dut.tad_spm_b_pair_s2 = 3'(fold_pair);
      b_read(row_read);
    end else begin
      fold_line = row_got >> 3;
      // every word RAM of the pair has its own address register
      force dut.g_pair[1].u_pair.g_ram[0].tad_spm_pair_addr_s1 = (TAD_SPM_ROW_AW - 3)'(fold_line);
      force dut.g_pair[1].u_pair.g_ram[1].tad_spm_pair_addr_s1 = (TAD_SPM_ROW_AW - 3)'(fold_line);
      force dut.g_pair[1].u_pair.g_ram[2].tad_spm_pair_addr_s1 = (TAD_SPM_ROW_AW - 3)'(fold_line);
      force dut.g_pair[1].u_pair.g_ram[3].tad_spm_pair_addr_s1 = (TAD_SPM_ROW_AW - 3)'(fold_line);
      a_read(row_read);
    end
    idle(SETTLE);
    release dut.tad_spm_b_pair_s2;
    release dut.g_pair[1].u_pair.g_ram[0].tad_spm_pair_addr_s1;
    release dut.g_pair[1].u_pair.g_ram[1].tad_spm_pair_addr_s1;
    release dut.g_pair[1].u_pair.g_ram[2].tad_spm_pair_addr_s1;
    release dut.g_pair[1].u_pair.g_ram[3].tad_spm_pair_addr_s1;
    check(events.size() == 1 && event_is(0, 1'b0, 1'b1, row_read * 4,
                                         fold_of(row_read * 4) ^ fold_of(row_got * 4)),
          $sformatf("%s: uncorrectable with the fold syndrome", what));
    for (int w = 0; w < 4; w++) fault.delete(row_read * 4 + w);
    events.delete();
  endtask

  task automatic fold_cases();
    int row_read = row_in_pair(1, 5);
    int line = row_read >> 3;
    for (int b = 0; b < TAD_SPM_ROW_AW - 3; b++) begin
      int row_got = -1;
      for (int r = 0; r < ROWS; r++) if (pair_of(r) == 1 && (r >> 3) == (line ^ (1 << b))) row_got = r;
      fold_read_case(row_read, row_got, 1'b0, $sformatf("line bit %0d", b));
    end
    for (int b = 0; b < 3; b++) begin
      int row_got = -1;
      for (int r = 0; r < ROWS; r++)
      if ((r >> 3) == line && pair_of(r) == (pair_of(row_read) ^ (1 << b))) row_got = r;
      fold_read_case(row_read, row_got, 1'b1, $sformatf("pair bit %0d", b));
    end
  endtask

  // Write mask per 64-bit word on the WB port
  task automatic wmask_cases();
    int row = random_row();
    for (int mask = 0; mask < 16; mask++) begin
      logic [255:0] data = {random64(), random64(), random64(), random64()};
      wb_write(row, data, 4'(mask), row_res(data));
      a_read(row);
    end
    idle(SETTLE);
  endtask

  // Transport residues on DMA and WB writes
  task automatic residue_cases();
    logic [127:0] data = {random64(), random64()};
    logic [255:0] row_data = {random64(), random64(), random64(), random64()};
    logic [7:0] res = beat_res(data);
    logic [15:0] rres = row_res(row_data);
    int alarms_seen = alarms;

    dma_access(1'b1, random_row() * 2, data, res);
    idle(4);
    check(alarms == alarms_seen, "good DMA residues raise nothing");
    for (int h = 0; h < 4; h++) begin
      logic [7:0] bad = res;
      bad[2*h+:2] = (h == 3) ? 2'd3 : 2'((res[2*h+:2] + 1) % 3);
      dma_access(1'b1, random_row() * 2, data, bad);
      idle(4);
      check(alarms == alarms_seen + 1, $sformatf("bad DMA residue on word %0d raises the alarm", h
            ));
      alarms_seen = alarms;
    end

    // A bad residue on a masked-off word is not checked
    rres[1:0] = rres[1:0] ^ 2'd1;
    wb_write(random_row(), row_data, 4'b1110, rres);
    idle(4);
    check(alarms == alarms_seen, "bad residue on a masked-off word ignored");
    wb_write(random_row(), row_data, 4'b0001, rres);
    idle(4);
    check(alarms == alarms_seen + 1, "bad WB residue raises the alarm");
    alarms_seen = alarms;

    // A DMA read leaves the alarm alone whatever its wres
    dma_access(1'b0, random_row() * 2, data, ~res);
    idle(4);
    check(alarms == alarms_seen, "reads are not residue checked");
  endtask

  // Main sequence
  initial begin
    int fill_cycles;
    fill_cycles = 0;
    build_columns();
    for (int w = 0; w < WORDS; w++) ref_mem[w] = '0;

    // Requests are already pending while the scratchpad fills
    a_mode   = M_RANDOM;
    dma_mode = M_RANDOM;
    idle(3);
    rst_n = 1'b1;
    while (!filled) begin
      idle(1);
      fill_cycles++;
    end
    check(fill_cycles == TAD_SPM_DEPTH, $sformatf("zero-fill took %0d cycles", fill_cycles));
    drain();
    check(alarms == 0, "no alarm during the fill");

    // Every row reads back zero
    fork
      begin
        for (int row = 0; row < ROWS; row += 2) a_read(row);
      end
      begin
        for (int row = 1; row < ROWS; row += 2) b_read(row);
      end
      begin
        for (int beat = 0; beat < 2 * ROWS; beat += 97) dma_access(1'b0, beat, '0, '0);
      end
    join
    idle(SETTLE);
    $display("tb_spm: zero-fill read back after %0d checks", checks);

    // Random traffic on all ports
    rate   = 50;
    a_rate = 50;
    all_modes(M_RANDOM);
    for (int k = 0; k < RANDOM_CYCLES; k += 1000) begin
      window_base = $urandom_range(ROWS - 1);
      idle(1000);
    end
    drain();
    check(holds == 0, $sformatf("%0d holds of port reads without corrections", holds));
    check(raw_other_port > 0, $sformatf("reads behind writes of another port: %0d", raw_other_port
          ));
    $display("tb_spm: random traffic done, %0d reads right behind another port's write",
             raw_other_port);

    // Saturated A traffic on two pairs, random other traffic on the same pairs
    pair_set = 8'b0000_0101;
    a_rate = 100;
    rate = 60;
    for (int p = 0; p < P_NUM; p++) max_wait[p] = 0;
    all_modes(M_RANDOM);
    idle(SATURATED_CYCLES);
    drain();
    $display("tb_spm: longest waits DMA %0d A %0d B %0d WB %0d", max_wait[P_DMA], max_wait[P_A],
             max_wait[P_B], max_wait[P_WB]);
    check(max_wait[P_A] <= A_WAIT_LIMIT, "A wait bound");
    for (int p = 0; p < P_CWB; p++)
    if (p != P_A)
      check(max_wait[p] >= TAD_SPM_AGE_LIMIT && max_wait[p] <= WAIT_LIMIT, $sformatf(
            "port %0d aged and stayed in bound, longest wait %0d", p, max_wait[p]));
    pair_set = 8'hff;
    a_rate = 50;
    rate = 50;

    check(events.size() == 0, "no ECC event without injection");
    check(alarms == 0, "no transport alarm with good residues");
    check(holds == 0, $sformatf("%0d holds of port reads without corrections", holds));

    // Directed cases
    wmask_cases();
    residue_cases();
    ecc_single_cases();
    ecc_double_cases();
    ecc_inject_once_case();
    ecc_order_case();
    ecc_race_cases();
    ecc_multi_cases();
    ecc_queue_full_case();
    ecc_dense_case("three pairs", '{1, 4, 6}, 48, 1'b1, 1);
    ecc_dense_case("one pair", '{5}, 24, 1'b1, 1);
    ecc_dense_case("one pair, DMA mostly writing", '{2}, 24, 1'b1, 6);
    ecc_dense_case("one pair, DMA writing only", '{3}, 32, 1'b0, 0);
    fold_cases();
    check(inj_grants == inj_dones, $sformatf(
          "%0d injections, %0d done pulses", inj_grants, inj_dones));

    // Random traffic again, with no ECC event left to report
    events.delete();
    all_modes(M_RANDOM);
    idle(2000);
    drain();
    check(events.size() == 0, "no ECC event after the directed cases");

    if (errors == 0) $display("tb_spm: %0d checks, 0 errors", checks);
    else $fatal(1, "tb_spm: %0d checks, %0d errors", checks, errors);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_spm: watchdog after %0d cycles", WATCHDOG);
  end

endmodule
