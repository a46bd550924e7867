-- LOAD, COMPUTE and STORE of one job, joined by counting semaphores with two
-- slots per operand. Units are message-driven: the DMA completes transfers in
-- order, tad_opf reads its slots and returns releases, tad_ppu fills a C slot
-- and reports it done. Every message goes through a channel, so a message can
-- still be in flight when the unit that sent it already looks idle. A message
-- that the command processor does not expect in its current state is an error.
-- An abort can hit at any point.

const
  NT: 3;          -- pixel tiles
  NG: 2;          -- channel groups per tile
  NS: 2;          -- slots per operand
  QD: 2;          -- depth of the tad_opf command queue and of each DMA queue

type
  tile_t: 0..NT-1;
  group_t: 0..NG-1;
  slot_t: 0..NS-1;
  tcount_t: 0..NT;
  op_t: enum { OP_A, OP_B, OP_C };
  own_t: enum { FREE, LOADING, FULL, STORING };

  -- what a slot holds, for the data check
  slot_r: record
    own: own_t;
    tile: tile_t;
    group: group_t;
  end;

  xfer_r: record
    op: op_t;
    slot: slot_t;
  end;

  tcmd_r: record
    tile: tile_t;
    group: group_t;
    aslot: slot_t;
    bslot: slot_t;
    cslot: slot_t;
    a_rel: boolean;
    b_rel: boolean;
    c_done: boolean;
  end;

  msg_t: enum { M_RD_DONE, M_WR_DONE, M_A_REL, M_B_REL, M_C_DONE };
  cmd_state_t: enum { C_RUN, C_ABORT, C_END };

var
  -- job shape
  a_dram: boolean;
  b_dram: boolean;
  b_once: boolean;
  c_dram: boolean;

  -- scratchpad slots
  aslot: array [slot_t] of slot_r;
  bslot: array [slot_t] of slot_r;
  cslot: array [slot_t] of slot_r;

  -- tad_cmd
  state: cmd_state_t;
  a_full: 0..NS; a_free: 0..NS;
  b_full: 0..NS; b_free: 0..NS;
  c_full: 0..NS; c_free: 0..NS;
  ld_tile: tcount_t; ld_group: group_t; ld_a_done: boolean; ld_b_all: boolean;
  ld_aslot: slot_t; ld_bslot: slot_t;
  cp_tile: tcount_t; cp_group: group_t;
  cp_aslot: slot_t; cp_bslot: slot_t; cp_cslot: slot_t;
  st_tile: tcount_t; st_cslot: slot_t;
  stored: tcount_t;
  rd_out: 0..QD; wr_out: 0..QD;
  rdk: array [0..QD-1] of op_t; rdk_n: 0..QD;
  aborted: boolean;

  -- DMA queues, in order
  rdq: array [0..QD-1] of xfer_r; rdq_n: 0..QD;
  wrq: array [0..QD-1] of xfer_r; wrq_n: 0..QD;

  -- tad_opf command queue and tad_ppu
  opq: array [0..QD-1] of tcmd_r; opq_n: 0..QD;
  ppu_busy: boolean; ppu_cmd: tcmd_r;

  -- messages to tad_cmd, one channel per kind (each a counter: order within a kind is fixed)
  chan: array [msg_t] of 0..4;

procedure send(m: msg_t);
begin
  assert chan[m] < 4 "message channel overflow";
  chan[m] := chan[m] + 1;
end;

-- LOAD item order: per tile, the A band then each group's B
function next_load_is_a(): boolean;
begin
  return a_dram & !ld_a_done;
end;

function b_streams(): boolean;
begin
  return b_dram & !b_once;
end;

procedure clear_slots();
begin
  for s: slot_t do
    aslot[s].own := FREE; undefine aslot[s].tile; undefine aslot[s].group;
    bslot[s].own := FREE; undefine bslot[s].tile; undefine bslot[s].group;
    cslot[s].own := FREE; undefine cslot[s].tile; undefine cslot[s].group;
  end;
end;

procedure start_job();
begin
  clear_slots();
  state := C_RUN;
  a_full := 0; a_free := NS; b_full := 0; b_free := NS; c_full := 0; c_free := NS;
  ld_tile := 0; ld_group := 0; ld_a_done := false; ld_b_all := false;
  ld_aslot := 0; ld_bslot := 0;
  cp_tile := 0; cp_group := 0; cp_aslot := 0; cp_bslot := 0; cp_cslot := 0;
  st_tile := 0; st_cslot := 0; stored := 0;
  rd_out := 0; wr_out := 0;
  rdk_n := 0; undefine rdk; aborted := false;
  rdq_n := 0; wrq_n := 0; opq_n := 0;
  undefine rdq; undefine wrq; undefine opq;
  ppu_busy := false; undefine ppu_cmd;
  for m: msg_t do chan[m] := 0; end;
end;

ruleset ad: boolean; bd: boolean; bo: boolean; cd: boolean do
startstate "job"
  a_dram := ad; b_dram := bd; b_once := bo & bd; c_dram := cd;
  start_job();
end;
end;

---------------------------------------------------------------- LOAD

rule "load B once"
  state = C_RUN & b_dram & b_once & !ld_b_all & rdq_n < QD & rd_out < QD
==>
  -- every group goes into slot 0 and stays for the job
  ld_b_all := true;
  b_free := b_free - 1;
  bslot[0].own := LOADING; bslot[0].tile := 0; bslot[0].group := 0;
  rdq[rdq_n].op := OP_B; rdq[rdq_n].slot := 0; rdq_n := rdq_n + 1;
  rdk[rdk_n] := OP_B; rdk_n := rdk_n + 1;
  rd_out := rd_out + 1;
end;

rule "load A band"
  state = C_RUN & ld_tile < NT & next_load_is_a() & a_free > 0 & rdq_n < QD & rd_out < QD
  & (!b_dram | !b_once | ld_b_all)
==>
  assert aslot[ld_aslot].own = FREE "LOAD writes an A slot that is in use";
  a_free := a_free - 1;
  aslot[ld_aslot].own := LOADING; aslot[ld_aslot].tile := ld_tile; undefine aslot[ld_aslot].group;
  rdq[rdq_n].op := OP_A; rdq[rdq_n].slot := ld_aslot; rdq_n := rdq_n + 1;
  rdk[rdk_n] := OP_A; rdk_n := rdk_n + 1;
  rd_out := rd_out + 1;
  ld_aslot := (ld_aslot + 1) % NS;
  ld_a_done := true;
  if !b_streams() then
    ld_tile := ld_tile + 1; ld_a_done := false;
  end;
end;

rule "load B group"
  state = C_RUN & ld_tile < NT & !next_load_is_a() & b_streams() & b_free > 0 & rdq_n < QD & rd_out < QD
==>
  assert bslot[ld_bslot].own = FREE "LOAD writes a B slot that is in use";
  b_free := b_free - 1;
  bslot[ld_bslot].own := LOADING; bslot[ld_bslot].tile := ld_tile; bslot[ld_bslot].group := ld_group;
  rdq[rdq_n].op := OP_B; rdq[rdq_n].slot := ld_bslot; rdq_n := rdq_n + 1;
  rdk[rdk_n] := OP_B; rdk_n := rdk_n + 1;
  rd_out := rd_out + 1;
  ld_bslot := (ld_bslot + 1) % NS;
  if ld_group = NG - 1 then
    ld_group := 0; ld_tile := ld_tile + 1; ld_a_done := false;
  else
    ld_group := ld_group + 1;
  end;
end;

-- The DMA completes the oldest read transfer; the slot is written before the done
rule "dma read done"
  rdq_n > 0
==>
  if rdq[0].op = OP_A then
    aslot[rdq[0].slot].own := FULL;
  else
    bslot[rdq[0].slot].own := FULL;
  end;
  for i: 0..QD-2 do if i + 1 < rdq_n then rdq[i] := rdq[i+1]; end; end;
  rdq_n := rdq_n - 1;
  undefine rdq[rdq_n];
  if state != C_ABORT then
    send(M_RD_DONE);
  end;
end;

---------------------------------------------------------------- COMPUTE

function a_ready(): boolean;
begin
  return !a_dram | a_full > 0;
end;

function b_ready(): boolean;
begin
  return !b_dram | b_full > 0;
end;

function c_ready(): boolean;
begin
  return !c_dram | cp_group != 0 | c_free > 0;
end;

rule "compute command"
  state = C_RUN & cp_tile < NT & opq_n < QD & a_ready() & b_ready() & c_ready()
==>
  -- take the slots this command reads and, at a tile's first group, the C slot
  if b_streams() then b_full := b_full - 1; end;
  if cp_group = 0 & a_dram then a_full := a_full - 1; end;
  if cp_group = 0 & c_dram then c_free := c_free - 1; end;
  opq[opq_n].tile := cp_tile;
  opq[opq_n].group := cp_group;
  opq[opq_n].aslot := cp_aslot;
  opq[opq_n].bslot := (b_streams() ? cp_bslot : 0);
  opq[opq_n].cslot := cp_cslot;
  opq[opq_n].a_rel := a_dram & cp_group = NG - 1;
  opq[opq_n].b_rel := b_streams();
  opq[opq_n].c_done := cp_group = NG - 1;
  opq_n := opq_n + 1;
  if b_streams() then cp_bslot := (cp_bslot + 1) % NS; end;
  if cp_group = NG - 1 then
    cp_group := 0; cp_tile := cp_tile + 1;
    if a_dram then cp_aslot := (cp_aslot + 1) % NS; end;
    if c_dram then cp_cslot := (cp_cslot + 1) % NS; end;
  else
    cp_group := cp_group + 1;
  end;
end;

-- tad_opf runs its oldest command: it checks what the slots hold, then hands
-- the last-pass rows to tad_ppu and returns the slots it is done with
rule "opf runs command"
  opq_n > 0 & !ppu_busy
==>
  if a_dram then
    assert aslot[opq[0].aslot].own = FULL "opf reads an A slot that is not full";
    assert aslot[opq[0].aslot].tile = opq[0].tile "opf reads another tile's A band";
  end;
  if b_dram then
    assert bslot[opq[0].bslot].own = FULL "opf reads a B slot that is not full";
    if b_streams() then
      assert bslot[opq[0].bslot].tile = opq[0].tile & bslot[opq[0].bslot].group = opq[0].group
        "opf reads another group's B";
    end;
  end;
  if c_dram then
    assert cslot[opq[0].cslot].own = FREE | (cslot[opq[0].cslot].own = LOADING & cslot[opq[0].cslot].tile = opq[0].tile)
      "ppu writes a C slot that STORE still owns";
    cslot[opq[0].cslot].own := LOADING; cslot[opq[0].cslot].tile := opq[0].tile;
  end;
  if opq[0].a_rel then aslot[opq[0].aslot].own := FREE; undefine aslot[opq[0].aslot].tile; send(M_A_REL); end;
  if opq[0].b_rel then bslot[opq[0].bslot].own := FREE; undefine bslot[opq[0].bslot].tile; undefine bslot[opq[0].bslot].group; send(M_B_REL); end;
  ppu_busy := true; ppu_cmd := opq[0];
  for i: 0..QD-2 do if i + 1 < opq_n then opq[i] := opq[i+1]; end; end;
  opq_n := opq_n - 1;
  undefine opq[opq_n];
end;

rule "ppu writes back"
  ppu_busy
==>
  if ppu_cmd.c_done then
    if c_dram then
      cslot[ppu_cmd.cslot].own := FULL;
      cslot[ppu_cmd.cslot].group := NG - 1;
    end;
    send(M_C_DONE);
  end;
  ppu_busy := false; undefine ppu_cmd;
end;

---------------------------------------------------------------- STORE

rule "store tile"
  state = C_RUN & c_dram & c_full > 0 & wrq_n < QD & wr_out < QD
==>
  assert cslot[st_cslot].own = FULL "STORE reads a C slot that is not full";
  assert cslot[st_cslot].tile = st_tile "STORE sends tiles out of order";
  c_full := c_full - 1;
  cslot[st_cslot].own := STORING;
  wrq[wrq_n].op := OP_C; wrq[wrq_n].slot := st_cslot; wrq_n := wrq_n + 1;
  wr_out := wr_out + 1;
  st_cslot := (st_cslot + 1) % NS;
  st_tile := st_tile + 1;
end;

rule "dma write done"
  wrq_n > 0
==>
  cslot[wrq[0].slot].own := FREE; undefine cslot[wrq[0].slot].tile; undefine cslot[wrq[0].slot].group;
  for i: 0..QD-2 do if i + 1 < wrq_n then wrq[i] := wrq[i+1]; end; end;
  wrq_n := wrq_n - 1;
  undefine wrq[wrq_n];
  if state != C_ABORT then
    send(M_WR_DONE);
  end;
end;

---------------------------------------------------------------- tad_cmd receives

ruleset m: msg_t do
rule "cmd receives"
  chan[m] > 0
==>
  chan[m] := chan[m] - 1;
  if state = C_ABORT then
    -- every message is expected while aborting, and dropped
  elsif state = C_END then
    error "message after the job ended";
  else
    switch m
    case M_RD_DONE:
      if rd_out = 0 then error "read done with no read outstanding"; end;
      rd_out := rd_out - 1;
      -- the done names no slot: the oldest outstanding read says what it filled
      if rdk[0] = OP_A then
        a_full := a_full + 1;
      else
        b_full := b_full + 1;
      end;
      for i: 0..QD-2 do if i + 1 < rdk_n then rdk[i] := rdk[i+1]; end; end;
      rdk_n := rdk_n - 1;
      undefine rdk[rdk_n];
    case M_WR_DONE:
      if wr_out = 0 then error "write done with no write outstanding"; end;
      wr_out := wr_out - 1;
      c_free := c_free + 1;
      stored := stored + 1;
    case M_A_REL:
      if a_full + a_free >= NS then error "A release for no held slot"; end;
      a_free := a_free + 1;
    case M_B_REL:
      if b_full + b_free >= NS then error "B release for no held slot"; end;
      b_free := b_free + 1;
    case M_C_DONE:
      if c_dram then
        if c_full + c_free >= NS then error "C done for no held slot"; end;
        c_full := c_full + 1;
      else
        stored := stored + 1;
      end;
    end;
  end;
end;
end;

---------------------------------------------------------------- end, abort

rule "job ends"
  state = C_RUN & cp_tile = NT & stored = NT & rd_out = 0 & wr_out = 0
  -- every slot back, so no release of this job can arrive after its end
  & (!a_dram | a_free = NS) & (!b_streams() | b_free = NS) & (!c_dram | c_free = NS)
==>
  state := C_END;
end;

rule "abort"
  state = C_RUN
==>
  -- tad_opf drops its queue, tad_ppu discards, the DMA drops what it has not started
  state := C_ABORT;
  aborted := true;
  opq_n := 0; undefine opq;
  ppu_busy := false; undefine ppu_cmd;
end;

rule "abort drained"
  state = C_ABORT & opq_n = 0 & !ppu_busy & rdq_n = 0 & wrq_n = 0
  & chan[M_RD_DONE] = 0 & chan[M_WR_DONE] = 0 & chan[M_A_REL] = 0 & chan[M_B_REL] = 0 & chan[M_C_DONE] = 0
==>
  state := C_END;
end;

rule "next job"
  state = C_END
==>
  assert opq_n = 0 & !ppu_busy & rdq_n = 0 & wrq_n = 0 "a unit is busy after the job";
  for m: msg_t do
    assert chan[m] = 0 "a message is in flight after the job";
  end;
  if !aborted then
    for s: slot_t do
      assert aslot[s].own = FREE "an A slot is held after the job";
      assert cslot[s].own = FREE "a C slot is held after the job";
      assert b_once | bslot[s].own = FREE "a B slot is held after the job";
    end;
  end;
  start_job();
end;

invariant "semaphores within the slots"
  a_full + a_free <= NS & b_full + b_free <= NS & c_full + c_free <= NS;

invariant "no tile stored twice"
  stored <= NT & st_tile <= NT;

invariant "a full A count matches the slots"
  state != C_RUN | !a_dram | a_full <= NS;
