// AXI4 memory model behind m_axi
`timescale 1ns / 1ps

module tad_axi_mem #(
    parameter logic [39:0] BASE       = 40'h40_0000_0000,
    parameter int          DEPTH_LOG2 = 18,
    parameter int          QUEUE      = 64,
    parameter int          RANGES     = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] m_axi_awid,
    input  logic [ 39:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic [  2:0] m_axi_awsize,
    input  logic [  1:0] m_axi_awburst,
    input  logic         m_axi_awlock,
    input  logic [  3:0] m_axi_awcache,
    input  logic [  2:0] m_axi_awprot,
    input  logic [  3:0] m_axi_awqos,
    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    input  logic [127:0] m_axi_wdata,
    input  logic [ 15:0] m_axi_wstrb,
    input  logic         m_axi_wlast,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    output logic [  3:0] m_axi_bid,
    output logic [  1:0] m_axi_bresp,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    input  logic [  3:0] m_axi_arid,
    input  logic [ 39:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    input  logic [  2:0] m_axi_arsize,
    input  logic [  1:0] m_axi_arburst,
    input  logic         m_axi_arlock,
    input  logic [  3:0] m_axi_arcache,
    input  logic [  2:0] m_axi_arprot,
    input  logic [  3:0] m_axi_arqos,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    output logic [  3:0] m_axi_rid,
    output logic [127:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic         m_axi_rlast,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready
);

  localparam int WORDS = 1 << DEPTH_LOG2;
  localparam logic [39:0] LIMIT = BASE + (40'd16 << DEPTH_LOG2);

  logic [127:0] mem[WORDS];

  // Settings, written by the testbench
  int unsigned latency = 150;
  int unsigned bp_aw = 0;
  int unsigned bp_w = 0;
  int unsigned bp_b = 0;
  int unsigned bp_ar = 0;
  int unsigned bp_r = 0;
  // Take W beats ahead of their AW, as AXI allows a subordinate to
  bit w_early = 0;
  logic [63:0] lfsr = 64'h1;
  bit range_valid[RANGES];
  bit range_write[RANGES];
  // A beat range fails only the read beats inside it, not the whole burst
  bit range_beat[RANGES];
  logic [1:0] range_resp[RANGES];
  logic [39:0] range_lo[RANGES];
  logic [39:0] range_hi[RANGES];
  // Held channels: R beats of the IDs in the mask, W and B. An armed hold
  // starts after the next error response on its channel.
  logic [15:0] hold_r_ids = '0;
  bit hold_w = 0;
  bit hold_b = 0;
  bit hold_r_on_error = 0;
  bit hold_b_on_error = 0;
  // Read windows: once one is set, a read burst that leaves every window is
  // an error and answers DECERR
  bit window_valid[RANGES];
  logic [39:0] window_lo[RANGES];
  logic [39:0] window_hi[RANGES];

  // Records
  int unsigned rd_hist[256];
  int unsigned wr_hist[256];
  int unsigned rd_outst = 0;
  int unsigned wr_outst = 0;
  int unsigned rd_outst_max = 0;
  int unsigned wr_outst_max = 0;
  int unsigned ar_accepts[16];
  int unsigned ar_outst[16];
  int unsigned aw_accepts = 0;
  int unsigned w_accepts = 0;
  int unsigned errors = 0;
  bit zero_strobes_ok = 0;
  int unsigned zero_strobe_beats = 0;
  bit rd_err_seen = 0;
  bit wr_err_seen = 0;
  logic [39:0] rd_err_addr = '0;
  logic [39:0] wr_err_addr = '0;
  longint unsigned cycle = 0;

  // Read queue
  logic [39:0] rq_addr[QUEUE];
  logic [7:0] rq_len[QUEUE];
  logic [3:0] rq_id[QUEUE];
  logic [1:0] rq_resp[QUEUE];
  longint unsigned rq_time[QUEUE];
  int unsigned rq_head, rq_tail, rq_count, r_beat;

  // Write address queue, data pointer and response queue
  logic [39:0] wq_addr[QUEUE];
  logic [ 7:0] wq_len [QUEUE];
  logic [ 3:0] wq_id  [QUEUE];
  logic [ 1:0] wq_resp[QUEUE];
  int unsigned wq_head, wq_tail, wq_count, w_beat;
  logic [3:0] bq_id[QUEUE];
  logic [1:0] bq_resp[QUEUE];
  logic [39:0] bq_addr[QUEUE];
  longint unsigned bq_time[QUEUE];
  int unsigned bq_head, bq_tail, bq_count;

  // W beats taken before their AW, applied when it arrives
  localparam int EARLY = 64;
  logic [127:0] early_data[EARLY];
  logic [15:0] early_strb[EARLY];
  logic early_last[EARLY];
  int unsigned early_head, early_tail, early_count;
  int unsigned early_beats = 0;

  int unsigned reset_edges = 0;
  logic [39:0] beat_addr;

  task automatic clear_memory();
    for (int i = 0; i < WORDS; i++) mem[i] = '0;
  endtask

  task automatic load(input string path);
    $readmemh(path, mem);
  endtask

  task automatic clear_ranges();
    for (int i = 0; i < RANGES; i++) begin
      range_valid[i] = 0;
      range_beat[i]  = 0;
    end
  endtask

  task automatic clear_windows();
    for (int i = 0; i < RANGES; i++) window_valid[i] = 0;
  endtask

  task automatic clear_records();
    for (int i = 0; i < 256; i++) begin
      rd_hist[i] = 0;
      wr_hist[i] = 0;
    end
    for (int i = 0; i < 16; i++) ar_accepts[i] = 0;
    aw_accepts = 0;
    w_accepts = 0;
    rd_outst_max = 0;
    wr_outst_max = 0;
  endtask

  function automatic bit stall(input int unsigned percent256, input int lane);
    return lfsr[8*lane+:8] < percent256;
  endfunction

  function automatic logic [1:0] burst_resp(input logic [39:0] addr, input logic [7:0] len,
                                            input bit is_write);
    logic [39:0] last = addr + {28'd0, len, 4'd0} + 40'd15;
    if (addr < BASE || last >= LIMIT) return 2'b11;
    for (int i = 0; i < RANGES; i++) begin
      if (range_valid[i] && range_write[i] == is_write && !(range_beat[i] && !is_write) &&
          addr < range_hi[i] && range_lo[i] <= last)
        return range_resp[i];
    end
    return 2'b00;
  endfunction

  function automatic logic [1:0] beat_resp(input logic [39:0] addr);
    for (int i = 0; i < RANGES; i++) begin
      if (range_valid[i] && !range_write[i] && range_beat[i] && addr < range_hi[i] &&
          range_lo[i] <= addr + 40'd15)
        return range_resp[i];
    end
    return 2'b00;
  endfunction

  function automatic bit inside_windows(input logic [39:0] addr, input logic [7:0] len);
    logic [39:0] last = addr + {28'd0, len, 4'd0} + 40'd15;
    bit any = 0;
    for (int i = 0; i < RANGES; i++) begin
      if (!window_valid[i]) continue;
      any = 1;
      if (window_lo[i] <= addr && last < window_hi[i]) return 1;
    end
    return !any;
  endfunction

  function automatic int unsigned word_index(input logic [39:0] addr);
    logic [39:0] offset = addr - BASE;
    return int'(offset[DEPTH_LOG2+3:4]);
  endfunction

  task automatic check_request(input string channel, input logic [3:0] id, input logic [39:0] addr,
                               input logic [7:0] len, input logic [2:0] size,
                               input logic [1:0] burst, input logic lock, input logic [3:0] cache,
                               input logic [2:0] prot, input logic [3:0] qos, input bit is_write);
    logic [39:0] last = addr + {28'd0, len, 4'd0} + 40'd15;
    if (burst != 2'b01 || size != 3'd4 || len > 8'd31 || addr[3:0] != 4'd0 ||
        addr[39:12] != last[39:12] || cache != 4'b0011 || prot != 3'b000 || lock || qos != 0 ||
        (is_write && id != 4'd0) || (!is_write && id > 4'd1)) begin
      $display(
          "ERROR: %s burst %h id %0d len %0d size %0d burst %0d cache %b prot %b lock %b qos %0d breaks the master rules",
          channel, addr, id, len, size, burst, cache, prot, lock, qos);
      errors++;
    end
    if (addr < BASE || last >= LIMIT) begin
      $display("ERROR: %s burst %h lies outside the memory", channel, addr);
      errors++;
    end
  endtask

  task automatic take_w(input logic [127:0] data, input logic [15:0] strb, input logic last);
    beat_addr = wq_addr[wq_head] + 40'(w_beat * 16);
    // A burst drained after a fatal error may end in beats with no strobes
    if (strb == 16'h0000 && zero_strobes_ok) begin
      zero_strobe_beats++;
    end else if (strb != 16'hffff) begin
      $display("ERROR: W beat %h: strobes %h", beat_addr, strb);
      errors++;
    end
    if (last != (w_beat == wq_len[wq_head])) begin
      $display("ERROR: W beat %h: wlast %b on beat %0d of %0d", beat_addr, last, w_beat,
               wq_len[wq_head] + 1);
      errors++;
    end
    if (wq_resp[wq_head] == 2'b00) begin
      for (int b = 0; b < 16; b++)
      if (strb[b]) mem[word_index(beat_addr)][8*b+:8] = data[8*b+:8];
    end
    if (w_beat == wq_len[wq_head]) begin
      bq_id[bq_tail] = wq_id[wq_head];
      bq_resp[bq_tail] = wq_resp[wq_head];
      bq_addr[bq_tail] = wq_addr[wq_head];
      bq_time[bq_tail] = cycle;
      bq_tail = (bq_tail + 1) % QUEUE;
      bq_count++;
      wq_head = (wq_head + 1) % QUEUE;
      wq_count--;
      w_beat = 0;
    end else begin
      w_beat++;
    end
  endtask

  // Valids of the master stay low while its synchronized reset is asserted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_edges <= 0;
    else if (reset_edges < 3) reset_edges <= reset_edges + 1;
  end

  // The first edge of a reset is not checked: a flop whose reset net does not
  // toggle (a random start) is only cleared there in simulation.
  logic in_reset = 1'b0;
  always @(posedge clk or posedge rst_n) begin
    if (rst_n) in_reset <= 1'b0;
    else in_reset <= 1'b1;
  end

  always @(posedge clk) begin
    if ((in_reset || rst_n && reset_edges < 2) && (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid)) begin
      $display(
          "ERROR: m_axi valid during reset (aw %b w %b ar %b, rst_n %b, %0d edges after release) at cycle %0d",
          m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, rst_n, reset_edges, cycle);
      errors++;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bid     <= '0;
      m_axi_bresp   <= '0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rid     <= '0;
      m_axi_rdata   <= '0;
      m_axi_rresp   <= '0;
      m_axi_rlast   <= 1'b0;
      rq_head  = 0;
      rq_tail  = 0;
      rq_count = 0;
      r_beat   = 0;
      wq_head  = 0;
      wq_tail  = 0;
      wq_count = 0;
      w_beat   = 0;
      early_head  = 0;
      early_tail  = 0;
      early_count = 0;
      bq_head  = 0;
      bq_tail  = 0;
      bq_count = 0;
      rd_outst = 0;
      wr_outst = 0;
      for (int i = 0; i < 16; i++) ar_outst[i] = 0;
    end else begin
      cycle++;
      lfsr = {lfsr[62:0], lfsr[63] ^ lfsr[62] ^ lfsr[60] ^ lfsr[59]};
      lfsr = lfsr ^ (lfsr << 13);
      lfsr = lfsr ^ (lfsr >> 7);
      lfsr = lfsr ^ (lfsr << 17);

      // read address
      if (m_axi_arvalid && m_axi_arready) begin
        check_request("AR", m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
                      m_axi_arlock, m_axi_arcache, m_axi_arprot, m_axi_arqos, 0);
        rq_addr[rq_tail] = m_axi_araddr;
        rq_len[rq_tail] = m_axi_arlen;
        rq_id[rq_tail] = m_axi_arid;
        rq_resp[rq_tail] = burst_resp(m_axi_araddr, m_axi_arlen, 0);
        if (!inside_windows(m_axi_araddr, m_axi_arlen)) begin
          $display("ERROR: AR burst %h of %0d beats reads outside every read window at cycle %0d",
                   m_axi_araddr, m_axi_arlen + 1, cycle);
          errors++;
          rq_resp[rq_tail] = 2'b11;
        end
        rq_time[rq_tail] = cycle;
        rq_tail = (rq_tail + 1) % QUEUE;
        rq_count++;
        rd_hist[m_axi_arlen]++;
        ar_accepts[m_axi_arid]++;
        ar_outst[m_axi_arid]++;
        rd_outst++;
        if (rd_outst > rd_outst_max) rd_outst_max = rd_outst;
      end

      // read data
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rresp != 2'b00 && !rd_err_seen) begin
          rd_err_seen = 1;
          rd_err_addr = rq_addr[rq_head];
        end
        if (m_axi_rresp != 2'b00 && hold_r_on_error) begin
          hold_r_ids = '1;
          hold_r_on_error = 0;
        end
        if (m_axi_rlast) begin
          ar_outst[rq_id[rq_head]]--;
          rd_outst--;
          rq_head = (rq_head + 1) % QUEUE;
          rq_count--;
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        if (rq_count > 0 && cycle >= rq_time[rq_head] + latency && !stall(bp_r, 4) &&
            !hold_r_ids[rq_id[rq_head]]) begin
          logic [1:0] resp;
          beat_addr = rq_addr[rq_head] + 40'(r_beat * 16);
          resp = rq_resp[rq_head] != 2'b00 ? rq_resp[rq_head] : beat_resp(beat_addr);
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= rq_id[rq_head];
          m_axi_rresp  <= resp;
          m_axi_rlast  <= r_beat == rq_len[rq_head];
          // A failed beat of a beat range still carries the memory's data, which
          // the engine must not use
          m_axi_rdata  <= rq_resp[rq_head] == 2'b00 ? mem[word_index(beat_addr)] : '0;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
      m_axi_arready <= rq_count < QUEUE - 1 && !stall(bp_ar, 3);

      // write address
      if (m_axi_awvalid && m_axi_awready) begin
        check_request("AW", m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                      m_axi_awlock, m_axi_awcache, m_axi_awprot, m_axi_awqos, 1);
        wq_addr[wq_tail] = m_axi_awaddr;
        wq_len[wq_tail] = m_axi_awlen;
        wq_id[wq_tail] = m_axi_awid;
        wq_resp[wq_tail] = burst_resp(m_axi_awaddr, m_axi_awlen, 1);
        wq_tail = (wq_tail + 1) % QUEUE;
        wq_count++;
        wr_hist[m_axi_awlen]++;
        aw_accepts++;
        wr_outst++;
        if (wr_outst > wr_outst_max) wr_outst_max = wr_outst;
        while (early_count > 0 && wq_count > 0) begin
          take_w(early_data[early_head], early_strb[early_head], early_last[early_head]);
          early_head = (early_head + 1) % EARLY;
          early_count--;
        end
      end

      // write data, in the order of the write addresses
      if (m_axi_wvalid && m_axi_wready) begin
        w_accepts++;
        if (wq_count > 0 && early_count == 0) begin
          take_w(m_axi_wdata, m_axi_wstrb, m_axi_wlast);
        end else begin
          early_data[early_tail] = m_axi_wdata;
          early_strb[early_tail] = m_axi_wstrb;
          early_last[early_tail] = m_axi_wlast;
          early_tail = (early_tail + 1) % EARLY;
          early_count++;
          early_beats++;
        end
      end

      // write response
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != 2'b00 && !wr_err_seen) begin
          wr_err_seen = 1;
          wr_err_addr = bq_addr[bq_head];
        end
        if (m_axi_bresp != 2'b00 && hold_b_on_error) begin
          hold_b = 1;
          hold_b_on_error = 0;
        end
        bq_head = (bq_head + 1) % QUEUE;
        bq_count--;
        wr_outst--;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        if (bq_count > 0 && cycle >= bq_time[bq_head] + latency && !stall(bp_b, 2) && !hold_b) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= bq_id[bq_head];
          m_axi_bresp  <= bq_resp[bq_head];
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
      m_axi_awready <= wq_count + bq_count < QUEUE - 2 && !stall(bp_aw, 0);
      m_axi_wready  <= (wq_count > 0 || w_early && early_count < EARLY - 1) && !stall(bp_w, 1) &&
                       !hold_w;
    end
  end

  // Valid and payload hold until the handshake
  logic aw_wait, w_wait, ar_wait;
  logic [63:0] aw_held, ar_held;
  logic [127:0] w_held;
  always @(posedge clk) begin
    if (rst_n && aw_wait && (!m_axi_awvalid || {m_axi_awid, m_axi_awaddr, m_axi_awlen} != aw_held[51:0])) begin
      $display("ERROR: AW changed before its handshake");
      errors++;
    end
    if (rst_n && ar_wait && (!m_axi_arvalid || {m_axi_arid, m_axi_araddr, m_axi_arlen} != ar_held[51:0])) begin
      $display("ERROR: AR changed before its handshake");
      errors++;
    end
    if (rst_n && w_wait && (!m_axi_wvalid || m_axi_wdata != w_held)) begin
      $display("ERROR: W changed before its handshake");
      errors++;
    end
    aw_wait <= rst_n && m_axi_awvalid && !m_axi_awready;
    ar_wait <= rst_n && m_axi_arvalid && !m_axi_arready;
    w_wait  <= rst_n && m_axi_wvalid && !m_axi_wready;
    aw_held <= {12'd0, m_axi_awid, m_axi_awaddr, m_axi_awlen};
    ar_held <= {12'd0, m_axi_arid, m_axi_araddr, m_axi_arlen};
    w_held  <= m_axi_wdata;
  end

endmodule
