-- ============================================================================
-- cbuf_msg.m  Commit buffer message model
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  NID     : 2;   -- AXI IDs
  NDESC   : 3;   -- burst descriptors
  NRING   : 3;   -- beat ring places
  NCELL   : 2;   -- memory words that bursts and reads can cover
  MAXLEN  : 2;   -- beats per write burst
  NREAD   : 2;   -- outstanding reads (one merge window each)
  NVAL    : 2;   -- write data values (0 is the reset content)
                 -- A burst writes its length as data, so the two overlapping
                 -- shapes can be told apart without branching on data.
  MAXW    : 2;   -- outstanding core writes
  MAXSENT : 2;   -- released writes outstanding at the system
  NBQ     : 3;   -- B queue depth (MAXW plus the replay slot)

type
  id_t    : scalarset(NID);
  cell_t  : 0..NCELL-1;
  val_t   : 0..NVAL;
  len_t   : 1..MAXLEN;
  desc_t  : 0..NDESC-1;
  dcnt_t  : 0..NDESC;
  rcnt_t  : 0..NRING;
  rd_t    : scalarset(NREAD);
  rdcnt_t : 0..NREAD;

  -- FILL: beats arriving, HELD: complete in the open epoch, REL: released and
  -- waiting for the release engine, SENT: on the system port, ACKED: system B
  -- seen, waiting to be freed in order
  dstate_t : enum { D_FREE, D_FILL, D_HELD, D_REL, D_SENT, D_ACKED };

  desc_rec : record
    st      : dstate_t;
    id      : id_t;
    addr    : cell_t;
    len     : len_t;
    val     : val_t;
  end;

  -- B queue entry: a buffered burst or the non-idempotent write
  bq_rec : record
    id    : id_t;
    ni    : boolean;
    desc  : desc_t;
  end;

  rstate_t : enum { R_FREE, R_LIVE, R_DEAD };

  read_rec : record
    st      : rstate_t;
    id      : id_t;
    ni      : boolean;
    cell    : cell_t;
    expect  : val_t;
    sysdone : boolean;
    sysok   : boolean;   -- system data equals the expected value
    merged  : boolean;
    heldok  : boolean;   -- last merged burst equals the expected value
    pin     : array [desc_t] of boolean;
  end;

  -- Non-idempotent access held in the replay slot
  nistate_t : enum { NI_NONE, NI_COLLECT, NI_SENT, NI_DONE };

var
  -- Buffer
  desc   : array [desc_t] of desc_rec;
  dcount : dcnt_t;
  rcount : rcnt_t;
  sent   : 0..MAXSENT;

  bq     : array [0..NBQ-1] of bq_rec;
  bcount : 0..NBQ;

  rd     : array [rd_t] of read_rec;
  rq     : array [0..NREAD-1] of rd_t;
  rqcnt  : rdcnt_t;

  -- Replay slot
  ni_st     : nistate_t;
  ni_write  : boolean;
  ni_id     : id_t;
  ni_beats  : 0..MAXLEN;
  ni_rd     : rd_t;
  ni_sends  : 0..2;

  -- System memory
  mem       : array [cell_t] of val_t;

  -- Core and reference view
  core_rst   : boolean;
  ni_replay  : boolean;
  wout       : array [id_t] of array [0..MAXW-1] of bq_rec;
  woutn      : array [id_t] of 0..MAXW;
  rout       : array [id_t] of array [0..NREAD-1] of rd_t;
  routn      : array [id_t] of rdcnt_t;
  logical    : array [cell_t] of val_t;
  committed  : array [cell_t] of val_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
-- Descriptors are kept as a queue, oldest at 0. The ring places follow the
-- same order, so only their count is kept.
function age(d : desc_t) : desc_t;
begin
  return d;
end;

function covers(d : desc_t; c : cell_t) : boolean;
begin
  return c >= desc[d].addr & c < desc[d].addr + desc[d].len;
end;

function overlap(a : desc_t; b : desc_t) : boolean;
begin
  return desc[a].addr < desc[b].addr + desc[b].len
       & desc[b].addr < desc[a].addr + desc[a].len;
end;

function pinned(d : desc_t) : boolean;
begin
  for r : rd_t do
    if rd[r].st != R_FREE & rd[r].pin[d] then return true; endif;
  endfor;
  return false;
end;

function stored(d : desc_t) : boolean;
begin
  return desc[d].st = D_HELD | desc[d].st = D_REL
       | desc[d].st = D_SENT | desc[d].st = D_ACKED;
end;

function core_quiet() : boolean;
begin
  for i : id_t do
    if woutn[i] != 0 | routn[i] != 0 then return false; endif;
  endfor;
  return true;
end;

function writes_out() : 0..MAXW * NID;
var n : 0..MAXW * NID;
begin
  n := 0;
  for i : id_t do n := n + woutn[i]; endfor;
  return n;
end;

function reads_used() : rdcnt_t;
var n : rdcnt_t;
begin
  n := 0;
  for r : rd_t do
    if rd[r].st != R_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function held_beats() : rcnt_t;
var n : 0..NDESC * MAXLEN;
begin
  n := 0;
  for d : desc_t do
    if desc[d].st != D_FREE then n := n + desc[d].len; endif;
  endfor;
  return n;
end;

procedure bq_push(i : id_t; ni : boolean; d : desc_t);
begin
  assert bcount < NBQ "B queue overflow";
  bq[bcount].id := i;
  bq[bcount].ni := ni;
  bq[bcount].desc := d;
  bcount := bcount + 1;
  assert woutn[i] < MAXW "core write count";
  wout[i][woutn[i]] := bq[bcount - 1];
  woutn[i] := woutn[i] + 1;
end;

procedure bq_pop();
begin
  for k : 0..NBQ-1 do
    if k + 1 < bcount then bq[k] := bq[k + 1]; else undefine bq[k]; endif;
  endfor;
  bcount := bcount - 1;
end;

procedure core_take_b(i : id_t; ni : boolean; d : desc_t);
begin
  assert woutn[i] > 0 "B without an outstanding write";
  assert wout[i][0].ni = ni "B out of per-ID order (kind)";
  if !ni then
    assert wout[i][0].desc = d "B out of per-ID order";
  endif;
  for k : 0..MAXW-1 do
    if k + 1 < woutn[i] then wout[i][k] := wout[i][k + 1]; else undefine wout[i][k]; endif;
  endfor;
  woutn[i] := woutn[i] - 1;
end;

procedure read_free(r : rd_t);
begin
  undefine rd[r];
  rd[r].st := R_FREE;
end;

procedure desc_free(d : desc_t);
begin
  assert desc[d].st != D_FREE "descriptor freed twice";
  assert rcount >= desc[d].len "ring places freed twice";
  rcount := rcount - desc[d].len;
  undefine desc[d];
  desc[d].st := D_FREE;
end;

procedure new_read(i : id_t; c : cell_t; ni : boolean);
begin
  assert reads_used() < NREAD "read taken without a window";
  -- The read credit guarantees a free window at the verdict.
  for r : rd_t do
    if rd[r].st = R_FREE then
      rd[r].st := R_LIVE;
      rd[r].id := i;
      rd[r].ni := ni;
      rd[r].sysdone := false;
      rd[r].merged := false;
      for d : desc_t do rd[r].pin[d] := false; endfor;
      if ni then
        undefine rd[r].cell;
        undefine rd[r].expect;
        ni_rd := r;
      else
        rd[r].cell := c;
        rd[r].expect := logical[c];
        -- Overlap check over every burst whose last beat is stored
        for d : desc_t do
          if stored(d) & covers(d, c) then rd[r].pin[d] := true; endif;
        endfor;
      endif;
      rq[rqcnt] := r;
      rqcnt := rqcnt + 1;
      rout[i][routn[i]] := r;
      routn[i] := routn[i] + 1;
      return;
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------
startstate
begin
  for d : desc_t do undefine desc[d]; desc[d].st := D_FREE; endfor;
  dcount := 0;
  rcount := 0;
  sent := 0;
  undefine bq;
  bcount := 0;
  for r : rd_t do undefine rd[r]; rd[r].st := R_FREE; endfor;
  undefine rq;
  rqcnt := 0;
  ni_st := NI_NONE;
  undefine ni_write;
  undefine ni_id;
  undefine ni_beats;
  undefine ni_rd;
  ni_sends := 0;
  for c : cell_t do mem[c] := 0; logical[c] := 0; committed[c] := 0; endfor;
  core_rst := false;
  ni_replay := false;
  undefine wout;
  undefine rout;
  for i : id_t do woutn[i] := 0; routn[i] := 0; endfor;
end;

-- ----------------------------------------------------------------------------
-- Core writes
-- ----------------------------------------------------------------------------
-- A write address is taken only with a descriptor and ring room for its beats,
-- which the high-water marks guarantee in the design.
ruleset i : id_t; a : cell_t; l : len_t do
  rule "core AW"
    !core_rst & !ni_replay & a + l = NCELL & writes_out() < MAXW
    & dcount < NDESC & rcount + l <= NRING & ni_st != NI_COLLECT
  ==>
  var d : desc_t;
  begin
    d := dcount;
    assert desc[d].st = D_FREE "descriptor taken twice";
    desc[d].st := D_FILL;
    desc[d].id := i;
    desc[d].addr := a;
    desc[d].len := l;
    desc[d].val := l;
    rcount := rcount + l;
    dcount := dcount + 1;
    bq_push(i, false, d);
  end;
endruleset;

-- W beats arrive in AW order, so only the oldest filling burst takes them.
-- The beats of one burst are stored in one step.
rule "core W beats"
  exists d : desc_t do desc[d].st = D_FILL endexists
==>
var best : desc_t; found : boolean;
begin
  found := false;
  for d : desc_t do
    if desc[d].st = D_FILL & (!found | age(d) < age(best)) then
      best := d;
      found := true;
    endif;
  endfor;
  desc[best].st := D_HELD;
  for c : cell_t do
    if covers(best, c) then logical[c] := desc[best].val; endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Core reads
-- ----------------------------------------------------------------------------
ruleset i : id_t; c : cell_t do
  -- Reads of the last word only: both write shapes cover it, one of them
  -- partly.
  rule "core AR"
    !core_rst & !ni_replay & c = NCELL - 1 & reads_used() < NREAD & routn[i] < NREAD
  ==>
  begin
    new_read(i, c, false);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Non-idempotent access
-- ----------------------------------------------------------------------------
-- Held at its address until the epoch has closed and every older write has
-- its system B, then runs as the first operation of the new epoch.
ruleset i : id_t; w : boolean do
  rule "core NI access"
    !core_rst & !ni_replay & core_quiet() & dcount = 0 & reads_used() = 0
  ==>
  begin
    committed := logical;
    ni_st := NI_COLLECT;
    ni_write := w;
    ni_id := i;
    ni_sends := 0;
    if w then
      ni_beats := 0;
      bq_push(i, true, 0);
    else
      undefine ni_beats;
      new_read(i, 0, true);
      ni_st := NI_SENT;
      ni_sends := 1;
    endif;
  end;
endruleset;

rule "NI write beat"
  ni_st = NI_COLLECT & ni_write & !core_rst
==>
begin
  ni_beats := ni_beats + 1;
  if ni_beats = MAXLEN then
    -- Whole burst compared clean: now it may leave.
    assert ni_sends = 0 "non-idempotent write sent twice";
    ni_st := NI_SENT;
    ni_sends := 1;
  endif;
end;

rule "device answers NI"
  ni_st = NI_SENT
==>
begin
  if ni_write then
    -- device takes the write
  elsif !isundefined(ni_rd) then
    rd[ni_rd].sysdone := true;
  endif;
  ni_st := NI_DONE;
end;

-- The restarted core repeats the access; the slot answers it.
rule "core repeats NI"
  ni_replay & !core_rst & ni_st = NI_DONE & core_quiet()
  & reads_used() = 0
==>
begin
  ni_replay := false;
  if ni_write then
    bq_push(ni_id, true, 0);
  else
    new_read(ni_id, 0, true);
    rd[ni_rd].sysdone := true;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Responses to the core
-- ----------------------------------------------------------------------------
-- B leaves in AW order: an early B waits behind an unbuffered write.
rule "B to core"
  bcount > 0 & !core_rst
  & (bq[0].ni -> ni_st = NI_DONE)
  & (!bq[0].ni -> desc[bq[0].desc].st != D_FILL)
==>
begin
  core_take_b(bq[0].id, bq[0].ni, bq[0].desc);
  bq_pop();
end;

-- R leaves in verdict order, once the system data and every merge are in.
rule "R to core"
  rqcnt > 0 & !core_rst & rd[rq[0]].sysdone
  & !exists d : desc_t do rd[rq[0]].pin[d] endexists
==>
var r : rd_t; ok : boolean; i : id_t;
begin
  r := rq[0];
  i := rd[r].id;
  assert routn[i] > 0 & rout[i][0] = r "R out of per-ID order";
  if !rd[r].ni then
    if rd[r].merged then ok := rd[r].heldok; else ok := rd[r].sysok; endif;
    assert ok "read returned stale data";
  endif;
  for k : 0..NREAD-1 do
    if k + 1 < routn[i] then rout[i][k] := rout[i][k + 1]; else undefine rout[i][k]; endif;
  endfor;
  routn[i] := routn[i] - 1;
  for k : 0..NREAD-1 do
    if k + 1 < rqcnt then rq[k] := rq[k + 1]; else undefine rq[k]; endif;
  endfor;
  rqcnt := rqcnt - 1;
  if rd[r].ni then undefine ni_rd; endif;
  read_free(r);
end;

-- ----------------------------------------------------------------------------
-- Merge engine
-- ----------------------------------------------------------------------------
-- Oldest pinned burst first, so the youngest held bytes win.
ruleset r : rd_t do
  rule "merge one burst"
    rd[r].st != R_FREE & exists d : desc_t do rd[r].pin[d] endexists
  ==>
  var best : desc_t; found : boolean;
  begin
    found := false;
    for d : desc_t do
      if rd[r].pin[d] & (!found | age(d) < age(best)) then
        best := d;
        found := true;
      endif;
    endfor;
    assert stored(best) "merge reads a burst that is not stored";
    rd[r].heldok := desc[best].val = rd[r].expect;
    rd[r].merged := true;
    rd[r].pin[best] := false;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- System read port
-- ----------------------------------------------------------------------------
ruleset r : rd_t do
  rule "system R"
    rd[r].st != R_FREE & !rd[r].ni & !rd[r].sysdone
  ==>
  begin
    rd[r].sysdone := true;
    rd[r].sysok := mem[rd[r].cell] = rd[r].expect;
    if rd[r].st = R_DEAD then
      -- Drained: the data is dropped.
      read_free(r);
    endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Epoch close and rollback
-- ----------------------------------------------------------------------------
rule "commit"
  !core_rst & !ni_replay & core_quiet()
  & !exists d : desc_t do desc[d].st = D_FILL endexists
  & ni_st != NI_COLLECT & ni_st != NI_SENT
==>
begin
  for d : desc_t do
    if desc[d].st = D_HELD then desc[d].st := D_REL; endif;
  endfor;
  committed := logical;
  ni_st := NI_NONE;
  undefine ni_write;
  undefine ni_id;
  undefine ni_beats;
  undefine ni_rd;
  ni_sends := 0;
end;

rule "mismatch and rollback"
  !core_rst
==>
var keep : dcnt_t;
begin
  -- Discard the open epoch; released bursts are the oldest, so the held and
  -- filling ones form the young end of the ring.
  keep := 0;
  for k : 0..NDESC-1 do
    if k < dcount then
      if desc[k].st = D_REL | desc[k].st = D_SENT | desc[k].st = D_ACKED then
        assert keep = k "released burst younger than a held one";
        keep := k + 1;
      endif;
    endif;
  endfor;
  for r : rd_t do
    if rd[r].st != R_FREE then
      for d : desc_t do rd[r].pin[d] := false; endfor;
    endif;
  endfor;
  for k : 0..NDESC-1 do
    if k >= keep & k < dcount then
      desc_free(k);
    endif;
  endfor;
  dcount := keep;

  -- Reads in flight are dropped when their data returns, except a
  -- non-idempotent read, whose answer stays in the slot.
  for r : rd_t do
    if rd[r].st = R_LIVE then
      if rd[r].ni then
        read_free(r);
        undefine ni_rd;
      elsif rd[r].sysdone then
        read_free(r);
      else
        rd[r].st := R_DEAD;
      endif;
    endif;
  endfor;
  undefine rq;
  rqcnt := 0;
  undefine bq;
  bcount := 0;

  if ni_st = NI_COLLECT then
    -- Partial non-idempotent write: nothing left the block.
    ni_st := NI_NONE;
    undefine ni_write;
    undefine ni_id;
    undefine ni_beats;
    undefine ni_rd;
    ni_sends := 0;
  endif;
  ni_replay := ni_st != NI_NONE;

  logical := committed;
  undefine wout;
  undefine rout;
  for i : id_t do woutn[i] := 0; routn[i] := 0; endfor;
  core_rst := true;
end;

-- The drain waits for every system read, and for a non-idempotent answer.
rule "restart cores"
  core_rst & !exists r : rd_t do rd[r].st = R_DEAD endexists
  & ni_st != NI_SENT
==>
begin
  core_rst := false;
end;

-- ----------------------------------------------------------------------------
-- Release engine and system write port
-- ----------------------------------------------------------------------------
function next_release() : desc_t;
var best : desc_t; found : boolean;
begin
  found := false;
  for d : desc_t do
    if desc[d].st = D_REL & (!found | age(d) < age(best)) then
      best := d;
      found := true;
    endif;
  endfor;
  return best;
end;

function release_blocked(b : desc_t) : boolean;
begin
  for d : desc_t do
    if desc[d].st = D_SENT & desc[d].id != desc[b].id & overlap(d, b) then
      return true;
    endif;
  endfor;
  return false;
end;

-- In arrival order, at most MAXSENT outstanding.
rule "release next"
  sent < MAXSENT
  & exists d : desc_t do desc[d].st = D_REL endexists
  & !release_blocked(next_release())
==>
var best : desc_t;
begin
  best := next_release();
  desc[best].st := D_SENT;
  sent := sent + 1;
end;

-- The interconnect may finish IDs in any order, one ID in order.
ruleset d : desc_t do
  -- The write lands in memory with its B. A read served in between gets
  -- the same bytes from the merge, because the burst is still unacknowledged.
  rule "system B"
    desc[d].st = D_SENT
    & !exists e : desc_t do
        desc[e].st = D_SENT & desc[e].id = desc[d].id & age(e) < age(d)
      endexists
  ==>
  begin
    for c : cell_t do
      if covers(d, c) then mem[c] := desc[d].val; endif;
    endfor;
    desc[d].st := D_ACKED;
    sent := sent - 1;
  end;
endruleset;

-- Free in order, never while a read still has to copy the beats.
rule "free oldest"
  dcount > 0 & desc[0].st = D_ACKED & !pinned(0)
==>
begin
  desc_free(0);
  for k : 0..NDESC-1 do
    if k + 1 < dcount then desc[k] := desc[k + 1]; else undefine desc[k]; desc[k].st := D_FREE; endif;
  endfor;
  for r : rd_t do
    if rd[r].st != R_FREE then
      for k : 0..NDESC-1 do
        if k + 1 < NDESC then rd[r].pin[k] := rd[r].pin[k + 1]; else rd[r].pin[k] := false; endif;
      endfor;
    endif;
  endfor;
  -- Entries still waiting for their B never reach the head.
  for k : 0..NBQ-1 do
    if k < bcount & !bq[k].ni then
      assert bq[k].desc != 0 "B pending for a freed burst";
      bq[k].desc := bq[k].desc - 1;
    endif;
  endfor;
  for i : id_t do
    for k : 0..MAXW-1 do
      if k < woutn[i] then
        if !wout[i][k].ni then
          wout[i][k].desc := wout[i][k].desc - 1;
        endif;
      endif;
    endfor;
  endfor;
  dcount := dcount - 1;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "no release before commit"
  forall d : desc_t do
    (desc[d].st = D_SENT | desc[d].st = D_ACKED) ->
      forall e : desc_t do
        (age(e) < age(d) & e != d & age(e) < dcount) ->
          (desc[e].st = D_SENT | desc[e].st = D_ACKED)
      endforall
  endforall;

invariant "ring places match descriptors"
  rcount = held_beats() & rcount <= NRING
  & forall d : desc_t do (d < dcount) = (desc[d].st != D_FREE) endforall;

invariant "non-idempotent access sent at most once per epoch"
  ni_sends <= 1;

invariant "drained memory equals the committed image"
  (dcount = 0 & !exists r : rd_t do rd[r].st != R_FREE endexists)
  -> forall c : cell_t do mem[c] = committed[c] endforall;

-- From every state the buffer can drain completely: every B and R reaches
-- the core, every released burst is acknowledged and the cores run.
liveness "everything drains"
  bcount = 0 & reads_used() = 0 & dcount = 0 & !core_rst;
