// Corrected write-back queue. An entry holds one row with a mask of the words
// that a port read corrected and their corrected code words, so each reading
// port (DMA, A, B) can push one entry per cycle, the DMA first. The oldest
// entry requests its pair at the lowest priority and writes all of its
// words at once. A word leaves its entry at any write to it granted after
// the read that found the error, so it never puts stale data over newer data.
// A write granted one or two cycles after that read is still in the pair
// registers when the entry is pushed and is checked there. Port reads are
// granted only while the free entries cover every read in flight, so every
// correction finds an entry.
module tad_spm_cwb #(
    parameter ENTRIES = 12,
    parameter PORTS = 3,
    parameter READS = 9
) (
    clk,
    rst_n,
    tad_spm_cwb_push_mask,
    tad_spm_cwb_push_pair,
    tad_spm_cwb_push_line,
    tad_spm_cwb_push_code,
    tad_spm_pair_we_s1,
    tad_spm_pair_line_s1,
    tad_spm_pair_we_s2,
    tad_spm_pair_line_s2,
    tad_spm_cwb_reads,
    tad_spm_cwb_room,
    tad_spm_cwb_gnt,
    tad_spm_cwb_req,
    tad_spm_cwb_pair,
    tad_spm_cwb_line,
    tad_spm_cwb_we,
    tad_spm_cwb_code,
    tad_spm_cwb_held,
    tad_spm_cwb_held_pair,
    tad_spm_cwb_held_line
);

  `include "tad_defs.vh"

  localparam LINE_AW = $clog2(TAD_SPM_DEPTH);
  localparam PAIR_AW = $clog2(TAD_SPM_PAIRS);
  localparam LINE_WORDS = 4;
  localparam LINE_CODE = LINE_WORDS * TAD_SPM_CODE;

  input wire clk;
  input wire rst_n;
  // one row per reading port, in push order
  input wire [PORTS*LINE_WORDS-1:0] tad_spm_cwb_push_mask;
  input wire [PORTS*PAIR_AW-1:0] tad_spm_cwb_push_pair;
  input wire [PORTS*LINE_AW-1:0] tad_spm_cwb_push_line;
  input wire [PORTS*LINE_CODE-1:0] tad_spm_cwb_push_code;
  input wire [TAD_SPM_PAIRS*LINE_WORDS-1:0] tad_spm_pair_we_s1;
  input wire [TAD_SPM_PAIRS*LINE_AW-1:0] tad_spm_pair_line_s1;
  input wire [TAD_SPM_PAIRS*LINE_WORDS-1:0] tad_spm_pair_we_s2;
  input wire [TAD_SPM_PAIRS*LINE_AW-1:0] tad_spm_pair_line_s2;
  // granted port reads that have not pushed yet
  input wire [READS-1:0] tad_spm_cwb_reads;
  output reg tad_spm_cwb_room;
  input wire tad_spm_cwb_gnt;
  output reg tad_spm_cwb_req;
  output reg [PAIR_AW-1:0] tad_spm_cwb_pair;
  output reg [LINE_AW-1:0] tad_spm_cwb_line;
  output reg [LINE_WORDS-1:0] tad_spm_cwb_we;
  output reg [LINE_CODE-1:0] tad_spm_cwb_code;
  // live words of every entry, for the scrub
  output reg [ENTRIES*LINE_WORDS-1:0] tad_spm_cwb_held;
  output reg [ENTRIES*PAIR_AW-1:0] tad_spm_cwb_held_pair;
  output reg [ENTRIES*LINE_AW-1:0] tad_spm_cwb_held_line;

  // The code registers have no reset and keep old rows, so every mask is kept
  // twice and a word is written only where both copies are set. An upset of
  // one copy then writes nothing rather than a stale code word.
  reg [LINE_WORDS-1:0] tad_spm_cwb_mask[0:ENTRIES-1];
  reg [LINE_WORDS-1:0] tad_spm_cwb_mask_copy[0:ENTRIES-1];
  reg [PAIR_AW-1:0] tad_spm_cwb_entry_pair[0:ENTRIES-1];
  reg [LINE_AW-1:0] tad_spm_cwb_entry_line[0:ENTRIES-1];
  reg [LINE_CODE-1:0] tad_spm_cwb_entry_code[0:ENTRIES-1];
  // older[i][j] is set when entry i was pushed before entry j
  reg [ENTRIES-1:0] tad_spm_cwb_older[0:ENTRIES-1];

  reg [LINE_WORDS-1:0] tad_spm_cwb_hit[0:ENTRIES-1];
  reg [LINE_WORDS-1:0] tad_spm_cwb_words[0:ENTRIES-1];
  reg [ENTRIES-1:0] tad_spm_cwb_live;
  reg [ENTRIES-1:0] tad_spm_cwb_queued;
  reg [ENTRIES-1:0] tad_spm_cwb_pick;
  reg [ENTRIES-1:0] tad_spm_cwb_busy;
  integer entry;
  integer other;
  integer port;
  integer rank;
  integer read;

  // Cancel by the write granted in the previous cycle, now in the pair registers
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      tad_spm_cwb_hit[entry] =
          tad_spm_pair_we_s1[tad_spm_cwb_entry_pair[entry]*LINE_WORDS+:LINE_WORDS]
        & {LINE_WORDS{tad_spm_pair_line_s1[tad_spm_cwb_entry_pair[entry]*LINE_AW+:LINE_AW]
                      == tad_spm_cwb_entry_line[entry]}};
      tad_spm_cwb_words[entry] = tad_spm_cwb_mask[entry] & tad_spm_cwb_mask_copy[entry]
                               & ~tad_spm_cwb_hit[entry];
      tad_spm_cwb_live[entry] = |tad_spm_cwb_words[entry];
      tad_spm_cwb_queued[entry] = |(tad_spm_cwb_mask[entry] & tad_spm_cwb_mask_copy[entry]);
      tad_spm_cwb_busy[entry] = |tad_spm_cwb_mask[entry];
    end
  end

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      tad_spm_cwb_held[entry*LINE_WORDS+:LINE_WORDS] = tad_spm_cwb_words[entry];
      tad_spm_cwb_held_pair[entry*PAIR_AW+:PAIR_AW] = tad_spm_cwb_entry_pair[entry];
      tad_spm_cwb_held_line[entry*LINE_AW+:LINE_AW] = tad_spm_cwb_entry_line[entry];
    end
  end

  // Room for every read in flight and one more of each port. Once the count
  // runs out, reads stay held until the queue is empty and no read is in
  // flight, so a released port gets at least three cycles of grants before
  // the next hold and no read waits more than one hold behind another port.
  // The count takes registers only, so the grants see it through one gate.
  localparam COUNT_W = $clog2(ENTRIES + READS + 1);
  localparam [COUNT_W-1:0] ROOM_LIMIT = ENTRIES - PORTS;

  reg [COUNT_W-1:0] tad_spm_cwb_claimed;
  reg tad_spm_cwb_hold;

  always @(*) begin
    tad_spm_cwb_claimed = {COUNT_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      tad_spm_cwb_claimed = tad_spm_cwb_claimed + tad_spm_cwb_busy[entry];
    end
    for (read = 0; read < READS; read = read + 1) begin
      tad_spm_cwb_claimed = tad_spm_cwb_claimed + tad_spm_cwb_reads[read];
    end
    tad_spm_cwb_room = (tad_spm_cwb_claimed == {COUNT_W{1'b0}})
                     | (~tad_spm_cwb_hold & (tad_spm_cwb_claimed <= ROOM_LIMIT));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_cwb_hold <= 1'b0;
    end else begin
      tad_spm_cwb_hold <= ~tad_spm_cwb_room;
    end
  end

  // Oldest queued entry, picked from the registered masks alone so that the
  // write cancel of this cycle stays off the pick. An entry whose last words
  // are cancelled asks for nothing and leaves the queue in the next cycle.
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      tad_spm_cwb_pick[entry] = tad_spm_cwb_queued[entry];
      for (other = 0; other < ENTRIES; other = other + 1) begin
        if (other != entry && tad_spm_cwb_queued[other] && !tad_spm_cwb_older[entry][other]) begin
          tad_spm_cwb_pick[entry] = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    tad_spm_cwb_req  = |(tad_spm_cwb_pick & tad_spm_cwb_live);
    tad_spm_cwb_pair = {PAIR_AW{1'b0}};
    tad_spm_cwb_line = {LINE_AW{1'b0}};
    tad_spm_cwb_we   = {LINE_WORDS{1'b0}};
    tad_spm_cwb_code = {LINE_CODE{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (tad_spm_cwb_pick[entry]) begin
        tad_spm_cwb_pair = tad_spm_cwb_pair | tad_spm_cwb_entry_pair[entry];
        tad_spm_cwb_line = tad_spm_cwb_line | tad_spm_cwb_entry_line[entry];
        tad_spm_cwb_we   = tad_spm_cwb_we | tad_spm_cwb_words[entry];
        tad_spm_cwb_code = tad_spm_cwb_code | tad_spm_cwb_entry_code[entry];
      end
    end
  end

  // Push checks: writes granted since the read, and words already queued
  reg [LINE_WORDS-1:0] tad_spm_cwb_keep[0:PORTS-1];
  reg [PORTS-1:0] tad_spm_cwb_want;
  reg [PAIR_AW-1:0] tad_spm_cwb_port_pair;
  reg [LINE_AW-1:0] tad_spm_cwb_port_line;
  reg [LINE_WORDS-1:0] tad_spm_cwb_port_drop;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      tad_spm_cwb_port_pair = tad_spm_cwb_push_pair[port*PAIR_AW+:PAIR_AW];
      tad_spm_cwb_port_line = tad_spm_cwb_push_line[port*LINE_AW+:LINE_AW];
      tad_spm_cwb_port_drop =
          (tad_spm_pair_we_s1[tad_spm_cwb_port_pair*LINE_WORDS+:LINE_WORDS]
           & {LINE_WORDS{tad_spm_pair_line_s1[tad_spm_cwb_port_pair*LINE_AW+:LINE_AW]
                         == tad_spm_cwb_port_line}})
        | (tad_spm_pair_we_s2[tad_spm_cwb_port_pair*LINE_WORDS+:LINE_WORDS]
           & {LINE_WORDS{tad_spm_pair_line_s2[tad_spm_cwb_port_pair*LINE_AW+:LINE_AW]
                         == tad_spm_cwb_port_line}});
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        tad_spm_cwb_port_drop = tad_spm_cwb_port_drop
            | (tad_spm_cwb_words[entry]
               & {LINE_WORDS{(tad_spm_cwb_entry_pair[entry] == tad_spm_cwb_port_pair)
                             & (tad_spm_cwb_entry_line[entry] == tad_spm_cwb_port_line)}});
      end
      tad_spm_cwb_keep[port] = tad_spm_cwb_push_mask[port*LINE_WORDS+:LINE_WORDS]
                             & ~tad_spm_cwb_port_drop;
      tad_spm_cwb_want[port] = |tad_spm_cwb_keep[port];
    end
  end

  // Free entries in order, from the registered masks alone
  reg [ENTRIES-1:0] tad_spm_cwb_free_rank[0:PORTS-1];
  reg [ENTRIES-1:0] tad_spm_cwb_free_left;

  always @(*) begin
    tad_spm_cwb_free_left = ~tad_spm_cwb_busy;
    for (rank = 0; rank < PORTS; rank = rank + 1) begin
      tad_spm_cwb_free_rank[rank] = tad_spm_cwb_free_left & (~tad_spm_cwb_free_left + 1'b1);
      tad_spm_cwb_free_left = tad_spm_cwb_free_left & ~tad_spm_cwb_free_rank[rank];
    end
  end

  // Each pushing port takes the free entry of its rank among the pushing ports
  reg [ENTRIES-1:0] tad_spm_cwb_take[0:PORTS-1];
  reg [ENTRIES-1:0] tad_spm_cwb_later[0:PORTS-1];
  reg [ENTRIES-1:0] tad_spm_cwb_slot;
  reg [1:0] tad_spm_cwb_before;

  always @(*) begin
    tad_spm_cwb_slot   = {ENTRIES{1'b0}};
    tad_spm_cwb_before = 2'd0;
    for (port = 0; port < PORTS; port = port + 1) begin
      tad_spm_cwb_take[port] = tad_spm_cwb_free_rank[tad_spm_cwb_before]
                             & {ENTRIES{tad_spm_cwb_want[port]}};
      tad_spm_cwb_slot = tad_spm_cwb_slot | tad_spm_cwb_take[port];
      tad_spm_cwb_before = tad_spm_cwb_before + {1'b0, tad_spm_cwb_want[port]};
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      tad_spm_cwb_later[port] = {ENTRIES{1'b0}};
      for (other = port + 1; other < PORTS; other = other + 1) begin
        tad_spm_cwb_later[port] = tad_spm_cwb_later[port] | tad_spm_cwb_take[other];
      end
    end
  end

  // Entry state
  wire [ENTRIES-1:0] tad_spm_cwb_done;

  assign tad_spm_cwb_done = tad_spm_cwb_pick & {ENTRIES{tad_spm_cwb_gnt}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        tad_spm_cwb_mask[entry] <= {LINE_WORDS{1'b0}};
        tad_spm_cwb_mask_copy[entry] <= {LINE_WORDS{1'b0}};
        tad_spm_cwb_older[entry] <= {ENTRIES{1'b0}};
      end
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        tad_spm_cwb_mask[entry] <= tad_spm_cwb_words[entry]
                                 & ~{LINE_WORDS{tad_spm_cwb_done[entry]}};
        tad_spm_cwb_mask_copy[entry] <= tad_spm_cwb_mask_copy[entry] & ~tad_spm_cwb_hit[entry]
                                      & ~{LINE_WORDS{tad_spm_cwb_done[entry]}};
        tad_spm_cwb_older[entry] <= tad_spm_cwb_older[entry] | tad_spm_cwb_slot;
        for (port = 0; port < PORTS; port = port + 1) begin
          if (tad_spm_cwb_take[port][entry]) begin
            tad_spm_cwb_mask[entry] <= tad_spm_cwb_keep[port];
            tad_spm_cwb_mask_copy[entry] <= tad_spm_cwb_keep[port];
            tad_spm_cwb_older[entry] <= tad_spm_cwb_later[port];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (tad_spm_cwb_take[port][entry]) begin
          tad_spm_cwb_entry_pair[entry] <= tad_spm_cwb_push_pair[port*PAIR_AW+:PAIR_AW];
          tad_spm_cwb_entry_line[entry] <= tad_spm_cwb_push_line[port*LINE_AW+:LINE_AW];
          tad_spm_cwb_entry_code[entry] <= tad_spm_cwb_push_code[port*LINE_CODE+:LINE_CODE];
        end
      end
    end
  end

endmodule
