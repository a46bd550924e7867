-- The accumulator pass pipeline, one rule firing per clock cycle. Rows of a
-- pass are issued in order; each row reads the accumulator at issue (or takes
-- the bias in the first pass), uses its B half while it is in the array,
-- writes the accumulator after the array (or, in the last pass, goes through
-- the post-processor into the output buffer). The only stalls are the ones the
-- architecture states: A row missing, B half not loaded, parameters not
-- loaded, pass spacing and output credits. Nothing inside the pipeline stalls.

const
  P: 3;           -- rows per pass
  K: 2;           -- passes per command
  NC: 3;          -- commands (channel groups); the third reuses the first's halves
  D: 3;           -- issue to array output
  S: 5;           -- pass spacing, issue to issue of one row; above the write at D + 1
  R: 2;           -- cycles to load a B half or a parameter half
  CR: 2;          -- output buffer entries (credits)
  G: 3;           -- longest wait for a write-back grant
  LAST_POS: D + 2;
  NI: NC * K;     -- pass items in issue order
  BOUND: 3 * (S + R + G + D);

type
  row_t: 0..P-1;
  cmd_t: 0..NC-1;
  item_t: 0..NI-1;
  pos_t: 0..LAST_POS;
  half_t: 0..1;

  slot_r: record
    valid: boolean;
    item: item_t;
    row: row_t;
  end;

  bhalf_r: record
    loaded: boolean;
    busy: 0..R;
    tag: item_t;
  end;

  phalf_r: record
    loaded: boolean;
    busy: 0..R;
    tag: cmd_t;
  end;

var
  pipe: array [pos_t] of slot_r;
  cur: 0..NI;                -- item being issued
  cur_row: row_t;
  age: array [row_t] of 0..S;    -- cycles since row q was last issued
  acc: array [row_t] of item_t;  -- item that last wrote the row
  acc_ok: array [row_t] of boolean;
  bh: array [half_t] of bhalf_r;
  ph: array [half_t] of phalf_r;
  next_b: 0..NI;
  next_p: 0..NC;
  credits: 0..CR;
  obuf: 0..CR;
  grant_wait: 0..G;
  idle: 0..BOUND;

function cmd_of(i: item_t): cmd_t;
begin
  return i / K;
end;

function pass_of(i: item_t): 0..K-1;
begin
  return i % K;
end;

function bhalf_of(i: item_t): half_t;
begin
  return i % 2;
end;

function phalf_of(c: cmd_t): half_t;
begin
  return c % 2;
end;

function uses_params(i: item_t): boolean;
begin
  return pass_of(i) = 0 | pass_of(i) = K - 1;
end;

-- a B half is in use while a row of an item on it is in the array
function b_users(h: half_t): boolean;
begin
  for p: pos_t do
    if p < D & pipe[p].valid then
      if bhalf_of(pipe[p].item) = h then return true; end;
    end;
  end;
  return false;
end;

-- a parameter half is in use until its rows have passed the post-processor
function p_users(h: half_t): boolean;
begin
  for p: pos_t do
    if pipe[p].valid then
      if phalf_of(cmd_of(pipe[p].item)) = h & uses_params(pipe[p].item) then return true; end;
    end;
  end;
  return false;
end;

procedure init();
begin
  for p: pos_t do pipe[p].valid := false; undefine pipe[p].item; undefine pipe[p].row; end;
  cur := 0; cur_row := 0;
  for q: row_t do age[q] := S; acc_ok[q] := false; undefine acc[q]; end;
  for h: half_t do
    bh[h].loaded := false; bh[h].busy := 0; undefine bh[h].tag;
    ph[h].loaded := false; ph[h].busy := 0; undefine ph[h].tag;
  end;
  next_b := 0; next_p := 0;
  credits := CR; obuf := 0; grant_wait := 0; idle := 0;
end;

startstate
  init();
end;

ruleset a_ready: boolean; grant: boolean do
rule "cycle"
  cur < NI | obuf > 0 | pipe[0].valid | pipe[1].valid | pipe[2].valid | pipe[3].valid | pipe[4].valid | pipe[5].valid
==>
var
  issue: boolean;
  it: item_t;
  c: cmd_t;
  h: half_t;
begin
  -- checks on every row in flight: its B half and parameters are still its own
  for p: pos_t do
    if pipe[p].valid then
      it := pipe[p].item;
      if p < D then
        assert bh[bhalf_of(it)].loaded & bh[bhalf_of(it)].tag = it "B half overwritten under a row";
      end;
      if uses_params(it) & (pass_of(it) = 0 & p = 0 | pass_of(it) = K - 1 & p >= D + 1) then
        assert ph[phalf_of(cmd_of(it))].loaded & ph[phalf_of(cmd_of(it))].tag = cmd_of(it)
          "parameters overwritten under a row";
      end;
    end;
  end;

  -- accumulator write of a middle or first pass, one cycle after the array
  if pipe[D].valid then
    if pass_of(pipe[D].item) != K - 1 then
      acc[pipe[D].row] := pipe[D].item;
      acc_ok[pipe[D].row] := true;
    end;
  end;

  -- post-processor into the output buffer
  if pipe[LAST_POS].valid then
    if pass_of(pipe[LAST_POS].item) = K - 1 then
      assert obuf < CR "output buffer overflow";
      obuf := obuf + 1;
    end;
  end;

  -- write-back drains one entry; the grant comes within G cycles
  if obuf > 0 & (grant | grant_wait = G) then
    obuf := obuf - 1;
    credits := credits + 1;
    grant_wait := 0;
  elsif obuf > 0 then
    grant_wait := grant_wait + 1;
  else
    grant_wait := 0;
  end;

  -- issue
  issue := false;
  if cur < NI & a_ready then
    it := cur;
    c := cmd_of(it);
    issue := bh[bhalf_of(it)].loaded & bh[bhalf_of(it)].tag = it
      & (!uses_params(it) | ph[phalf_of(c)].loaded & ph[phalf_of(c)].tag = c)
      & age[cur_row] >= S
      & (pass_of(it) != K - 1 | credits > 0);
  end;

  -- the pipeline moves on
  for p: pos_t do
    if p < LAST_POS then
      pipe[LAST_POS - p] := pipe[LAST_POS - p - 1];
    end;
  end;
  for q: row_t do
    if age[q] < S then age[q] := age[q] + 1; end;
  end;

  if issue then
    if pass_of(cur) != 0 then
      assert acc_ok[cur_row] & acc[cur_row] = cur - 1 "accumulator read before the previous pass wrote it";
    end;
    if pass_of(cur) = K - 1 then
      credits := credits - 1;
    end;
    pipe[0].valid := true; pipe[0].item := cur; pipe[0].row := cur_row;
    age[cur_row] := 0;
    idle := 0;
    if cur_row = P - 1 then
      cur_row := 0;
      cur := cur + 1;
    else
      cur_row := cur_row + 1;
    end;
  else
    pipe[0].valid := false; undefine pipe[0].item; undefine pipe[0].row;
    if cur < NI & a_ready then
      assert idle < BOUND "issue stalled without bound";
      idle := idle + 1;
    end;
  end;

  -- B loader: the next item's half, once no row of the item before it in that
  -- half is still in the array and that item has been issued whole
  for hh: half_t do
    if bh[hh].busy > 0 then
      bh[hh].busy := bh[hh].busy - 1;
      if bh[hh].busy = 0 then bh[hh].loaded := true; end;
    end;
    if ph[hh].busy > 0 then
      ph[hh].busy := ph[hh].busy - 1;
      if ph[hh].busy = 0 then ph[hh].loaded := true; end;
    end;
  end;
  if next_b < NI then
    h := bhalf_of(next_b);
    if bh[h].busy = 0 & next_b <= cur + 1 & !b_users(h) then
      bh[h].loaded := false; bh[h].busy := R; bh[h].tag := next_b;
      next_b := next_b + 1;
    end;
  end;
  if next_p < NC then
    h := phalf_of(next_p);
    if ph[h].busy = 0 & next_p <= cmd_of(cur < NI ? cur : NI - 1) + 1 & !p_users(h) then
      ph[h].loaded := false; ph[h].busy := R; ph[h].tag := next_p;
      next_p := next_p + 1;
    end;
  end;
end;
end;

rule "finished"
  cur = NI & obuf = 0 & !pipe[0].valid & !pipe[1].valid & !pipe[2].valid & !pipe[3].valid & !pipe[4].valid & !pipe[5].valid
==>
  -- the next tile starts from an empty pipeline
  init();
end;

invariant "credits and buffer agree"
  credits + obuf <= CR;
