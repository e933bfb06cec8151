-- Corrie-LLC slice: message-level protocol model
--
-- Two lines share one set of one way, so every miss evicts the other line.
-- Each tag pipeline decision is one atomic step. Every other unit reacts to
-- messages held in its own tables, and a message that finds the receiver in
-- a state that does not expect it is an error.

const
  NREQ: 4;
  NLINE: 2;
  NID: 2;
  NMSHR: 2;
  NWBB: 2;
  NSLOT: 1;
  QDEPTH: 2;
  TARGETS: 2;
  PF_CAP: 1;
  MAX_NOALLOC: 1;

  -- Fixes found by this model (false gives the rule as first planned)
  FIX_TAG_FIRST: true;
  FIX_SLOT_AT_BEAT: true;

type
  req_t: 1..NREQ;
  reqn_t: 0..NREQ;
  line_t: 0..NLINE-1;
  id_t: 0..NID-1;
  byte_t: 0..1;
  ver_t: 0..NREQ;
  data_t: array [byte_t] of ver_t;
  mask_t: array [byte_t] of boolean;
  mshr_t: 0..NMSHR-1;
  mshrn_t: 0..NMSHR;
  wbb_t: 0..NWBB-1;
  wbbn_t: 0..NWBB;
  slot_t: 0..NSLOT-1;
  slotn_t: 0..NSLOT;
  index_t: 0..1;
  qpos_t: 0..QDEPTH-1;
  qcount_t: 0..QDEPTH;
  target_count_t: 0..TARGETS;

  kind_t: enum {DEMAND, PREFETCH, FULLW, PARTW};
  req_state_t: enum {R_NONE, R_READY, R_WAIT, R_DONE};
  wait_t: enum {W_MSHR_ANY, W_MSHR_IDX, W_WBB_ANY, W_WBB_IDX,
                W_FILL_IDX, W_FILL_ANY, W_BANK};
  track_t: enum {T_PEND, T_HAVE, T_SENT};

  req_rec: record
    st: req_state_t;
    kind: kind_t;
    noalloc: boolean;
    line: line_t;
    id: id_t;
    byte: byte_t;
    wk: wait_t;
    wi: index_t;
    trk: track_t;
    prev: reqn_t;
    got: data_t;
    want: data_t;
  end;

  mshr_state_t: enum {M_FREE, M_MEM, M_FILLED};
  mshr_rec: record
    st: mshr_state_t;
    line: line_t;
    alloc: boolean;
    pf: boolean;
    count: target_count_t;
    reads: array [req_t] of boolean;
    buf: data_t;
    mask: mask_t;
    marked: boolean;
  end;

  slot_state_t: enum {S_FREE, S_RESV, S_FULL};
  slot_rec: record
    st: slot_state_t;
    owner: mshr_t;
    line: line_t;
    alloc: boolean;
    data: data_t;
    reads: array [req_t] of boolean;
    marked: boolean;
    written: boolean;
  end;

  wbb_state_t: enum {E_FREE, E_RESV, E_DATA, E_SENT};
  wbb_rec: record
    st: wbb_state_t;
    line: line_t;
    data: data_t;
    mask: mask_t;
  end;

  way_rec: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
  end;

  bank_rec: record
    vread: boolean;
    ventry: wbb_t;
    rd: reqn_t;
    wr: reqn_t;
    mark: boolean;
    mshr: mshr_t;
  end;

  ar_rec: record
    valid: boolean;
    line: line_t;
  end;

  aw_rec: record
    valid: boolean;
    line: line_t;
    data: data_t;
    mask: mask_t;
    done: boolean;
  end;

var
  req: array [req_t] of req_rec;
  accepted: reqn_t;
  ref: array [line_t] of data_t;

  way: way_rec;
  bank: data_t;
  bankq: array [qpos_t] of bank_rec;
  bank_count: qcount_t;

  mshr: array [mshr_t] of mshr_rec;
  slot: array [slot_t] of slot_rec;
  wbb: array [wbb_t] of wbb_rec;

  mem: array [line_t] of data_t;
  ar: array [mshr_t] of ar_rec;
  aw: array [wbb_t] of aw_rec;

-- lookups

function is_write(k: kind_t): boolean;
begin
  return k = FULLW | k = PARTW;
end;

function dependent(r: req_t): boolean;
begin
  return exists q: req_t do
    q < r & q <= accepted & req[q].st != R_DONE & req[q].line = req[r].line
  end;
end;

function slot_match(l: line_t): slotn_t;
var res: slotn_t;
begin
  res := NSLOT;
  for s: slot_t do
    if slot[s].st = S_FULL then
      if slot[s].line = l then res := s; endif;
    endif;
  end;
  return res;
end;

function mshr_match(l: line_t): mshrn_t;
var res: mshrn_t;
begin
  res := NMSHR;
  for m: mshr_t do
    if mshr[m].st != M_FREE then
      if mshr[m].line = l then res := m; endif;
    endif;
  end;
  return res;
end;

-- An entry that is not yet sent holds newer data than a sent one.
function wbb_match(l: line_t): wbbn_t;
var res: wbbn_t;
begin
  res := NWBB;
  for e: wbb_t do
    if wbb[e].st != E_FREE then
      if wbb[e].line = l then
        if res = NWBB then
          res := e;
        elsif wbb[e].st != E_SENT then
          res := e;
        endif;
      endif;
    endif;
  end;
  return res;
end;

function mshr_free(): mshrn_t;
var res: mshrn_t;
begin
  res := NMSHR;
  for m: mshr_t do
    if mshr[m].st = M_FREE then res := m; endif;
  end;
  return res;
end;

function wbb_free(): wbbn_t;
var res: wbbn_t;
begin
  res := NWBB;
  for e: wbb_t do
    if wbb[e].st = E_FREE then res := e; endif;
  end;
  return res;
end;

function prefetch_count(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].st != M_FREE & mshr[m].pf then n := n + 1; endif;
  end;
  return n;
end;

-- every candidate way (here the only way) holds a pending fill
function way_pending(): boolean;
begin
  return (exists m: mshr_t do mshr[m].st != M_FREE & mshr[m].alloc end)
       | (exists s: slot_t do slot[s].st = S_FULL & slot[s].alloc end);
end;

function full_mask(k: kind_t; b: byte_t; x: byte_t): boolean;
begin
  return k = FULLW | b = x;
end;

-- wake-ups

procedure ready(r: req_t);
begin
  req[r].st := R_READY;
  undefine req[r].wk;
  undefine req[r].wi;
end;

procedure wake_index(w: wait_t; i: index_t);
begin
  for r: req_t do
    if req[r].st = R_WAIT then
      if req[r].wk = w & req[r].wi = i then ready(r); endif;
    endif;
  end;
end;

procedure wake_class(w: wait_t);
begin
  for r: req_t do
    if req[r].st = R_WAIT then
      if req[r].wk = w then ready(r); endif;
    endif;
  end;
end;

procedure wake_oldest(w: wait_t);
var found: boolean;
begin
  found := false;
  for r: req_t do
    if !found & req[r].st = R_WAIT then
      if req[r].wk = w then
        ready(r);
        found := true;
      endif;
    endif;
  end;
end;

function has_waiter(w: wait_t): boolean;
begin
  return exists r: req_t do
    r <= accepted & req[r].st = R_WAIT & req[r].wk = w
  end;
end;

procedure replay(r: req_t; w: wait_t; i: index_t);
begin
  req[r].st := R_WAIT;
  req[r].wk := w;
  req[r].wi := i;
end;

procedure finish(r: req_t);
begin
  req[r].st := R_DONE;
end;

procedure prefetch_ack(r: req_t);
begin
  req[r].trk := T_HAVE;
  for b: byte_t do req[r].got[b] := 0; end;
  finish(r);
end;

-- unit frees

procedure free_mshr(m: mshr_t);
begin
  undefine mshr[m];
  mshr[m].st := M_FREE;
  wake_index(W_MSHR_IDX, m);
  wake_oldest(W_MSHR_ANY);
  wake_class(W_FILL_ANY);
end;

procedure free_wbb(e: wbb_t);
begin
  undefine wbb[e];
  wbb[e].st := E_FREE;
  wake_index(W_WBB_IDX, e);
  wake_oldest(W_WBB_ANY);
end;

procedure free_slot(s: slot_t);
begin
  undefine slot[s];
  slot[s].st := S_FREE;
  wake_index(W_FILL_IDX, s);
  wake_class(W_FILL_ANY);
end;

procedure bank_push(vread: boolean; ventry: wbbn_t; rd: reqn_t; wr: reqn_t;
                    mark: boolean; m: mshrn_t);
begin
  assert bank_count < QDEPTH "bank queue overflow";
  undefine bankq[bank_count];
  bankq[bank_count].vread := vread;
  if vread then bankq[bank_count].ventry := ventry; endif;
  bankq[bank_count].rd := rd;
  bankq[bank_count].wr := wr;
  bankq[bank_count].mark := mark;
  if mark then bankq[bank_count].mshr := m; endif;
  bank_count := bank_count + 1;
end;

-- a dirty victim takes WBB entry e in RESERVED
procedure evict(e: wbbn_t; var victim: wbbn_t);
begin
  victim := NWBB;
  if way.valid & way.dirty then
    assert e != NWBB "dirty victim without WBB entry";
    wbb[e].st := E_RESV;
    wbb[e].line := way.line;
    undefine wbb[e].data;
    undefine wbb[e].mask;
    victim := e;
  endif;
end;

-- tag pipeline decision at T3

procedure decide(r: req_t);
var
  l: line_t;
  k: kind_t;
  s: slotn_t;
  m: mshrn_t;
  e: wbbn_t;
  fm: mshrn_t;
  fe: wbbn_t;
  victim: wbbn_t;
  needs_wbb: boolean;
  hit: boolean;
begin
  l := req[r].line;
  k := req[r].kind;
  s := slot_match(l);
  m := mshr_match(l);
  e := wbb_match(l);
  hit := way.valid & way.line = l;

  -- fill slot match
  if s != NSLOT then
    if k = PREFETCH then prefetch_ack(r); else replay(r, W_FILL_IDX, s); endif;
    return;
  endif;

  -- MSHR match
  if m != NMSHR then
    if k = PREFETCH then
      prefetch_ack(r);
    elsif mshr[m].st != M_MEM | mshr[m].count = TARGETS then
      replay(r, W_MSHR_IDX, m);
    elsif k = DEMAND then
      mshr[m].reads[r] := true;
      mshr[m].count := mshr[m].count + 1;
      mshr[m].pf := false;
      finish(r);
    elsif exists q: req_t do mshr[m].reads[q] end then
      replay(r, W_MSHR_IDX, m);
    else
      for b: byte_t do
        if full_mask(k, req[r].byte, b) then
          mshr[m].buf[b] := r;
          mshr[m].mask[b] := true;
        endif;
      end;
      mshr[m].count := mshr[m].count + 1;
      mshr[m].pf := false;
      way.dirty := true;
      finish(r);
    endif;
    return;
  endif;

  -- tag hit ahead of the WBB (fixed order)
  if FIX_TAG_FIRST & hit then
    if k = PREFETCH then
      prefetch_ack(r);
    elsif bank_count = QDEPTH then
      replay(r, W_BANK, 0);
    elsif k = DEMAND then
      bank_push(false, NWBB, r, 0, false, NMSHR);
      finish(r);
    else
      bank_push(false, NWBB, 0, r, false, NMSHR);
      way.dirty := true;
      finish(r);
    endif;
    return;
  endif;

  -- WBB match
  if e != NWBB then
    if k = PREFETCH then
      prefetch_ack(r);
      return;
    elsif wbb[e].st = E_RESV then
      replay(r, W_WBB_IDX, e);
      return;
    elsif k = DEMAND then
      if wbb[e].mask[0] & wbb[e].mask[1] then
        -- READ returns the entry's data as of this T3
        req[r].got := wbb[e].data;
        req[r].trk := T_HAVE;
        finish(r);
      else
        replay(r, W_WBB_IDX, e);
      endif;
      return;
    elsif k = PARTW then
      if wbb[e].st = E_DATA then
        wbb[e].data[req[r].byte] := r;
        wbb[e].mask[req[r].byte] := true;
        finish(r);
      else
        replay(r, W_WBB_IDX, e);
      endif;
      return;
    endif;
    -- a full-line write overtakes: falls through to allocation below
  endif;

  -- tag hit (planned order)
  if !FIX_TAG_FIRST & hit then
    if k = PREFETCH then
      prefetch_ack(r);
    elsif bank_count = QDEPTH then
      replay(r, W_BANK, 0);
    elsif k = DEMAND then
      bank_push(false, NWBB, r, 0, false, NMSHR);
      finish(r);
    else
      bank_push(false, NWBB, 0, r, false, NMSHR);
      way.dirty := true;
      finish(r);
    endif;
    return;
  endif;

  -- miss, or full-line overtake of a WBB entry
  fm := mshr_free();
  fe := wbb_free();
  needs_wbb := way.valid & way.dirty;

  -- no way may be allocated: reads fill the responses only, writes go to the WBB
  if req[r].noalloc then
    if k = DEMAND then
      if fm = NMSHR then
        replay(r, W_MSHR_ANY, 0);
        return;
      endif;
      undefine mshr[fm];
      mshr[fm].st := M_MEM;
      mshr[fm].line := l;
      mshr[fm].alloc := false;
      mshr[fm].pf := false;
      mshr[fm].marked := false;
      for q: req_t do mshr[fm].reads[q] := false; end;
      for b: byte_t do mshr[fm].mask[b] := false; end;
      mshr[fm].reads[r] := true;
      mshr[fm].count := 1;
      ar[fm].valid := true;
      ar[fm].line := l;
      finish(r);
    elsif fe = NWBB then
      replay(r, W_WBB_ANY, 0);
    else
      if k = FULLW & e != NWBB then
        if wbb[e].st = E_DATA then free_wbb(e); endif;
      endif;
      wbb[fe].st := E_DATA;
      wbb[fe].line := l;
      for b: byte_t do
        wbb[fe].mask[b] := full_mask(k, req[r].byte, b);
        if wbb[fe].mask[b] then wbb[fe].data[b] := r; else wbb[fe].data[b] := 0; endif;
      end;
      finish(r);
    endif;
    return;
  endif;

  if way_pending() then
    if k = PREFETCH then prefetch_ack(r); else replay(r, W_FILL_ANY, 0); endif;
    return;
  endif;

  if k = PREFETCH then
    if fm = NMSHR | prefetch_count() >= PF_CAP
       | (needs_wbb & fe = NWBB) | bank_count = QDEPTH then
      prefetch_ack(r);
      return;
    endif;
  elsif k != FULLW & fm = NMSHR then
    replay(r, W_MSHR_ANY, 0);
    return;
  elsif needs_wbb & fe = NWBB then
    replay(r, W_WBB_ANY, 0);
    return;
  elsif bank_count = QDEPTH then
    replay(r, W_BANK, 0);
    return;
  endif;

  -- allocate
  if k = FULLW & e != NWBB then
    if wbb[e].st = E_DATA then free_wbb(e); endif;
  endif;
  evict(fe, victim);
  way.valid := true;
  way.line := l;
  way.dirty := is_write(k);

  if k = FULLW then
    bank_push(victim != NWBB, victim, 0, r, false, NMSHR);
    finish(r);
    return;
  endif;

  undefine mshr[fm];
  mshr[fm].st := M_MEM;
  mshr[fm].line := l;
  mshr[fm].alloc := true;
  mshr[fm].pf := (k = PREFETCH);
  mshr[fm].marked := false;
  for q: req_t do mshr[fm].reads[q] := false; end;
  for b: byte_t do mshr[fm].mask[b] := false; end;
  mshr[fm].count := 0;
  if k = DEMAND then
    mshr[fm].reads[r] := true;
    mshr[fm].count := 1;
  elsif k = PARTW then
    mshr[fm].buf[req[r].byte] := r;
    mshr[fm].mask[req[r].byte] := true;
    mshr[fm].count := 1;
  endif;
  bank_push(victim != NWBB, victim, 0, 0, true, fm);
  ar[fm].valid := true;
  ar[fm].line := l;
  if k = PREFETCH then prefetch_ack(r); else finish(r); endif;
end;

-- rules

startstate
begin
  undefine req;
  for r: req_t do req[r].st := R_NONE; end;
  accepted := 0;
  for l: line_t do
    for b: byte_t do
      ref[l][b] := 0;
      mem[l][b] := 0;
    end;
  end;
  way.valid := false;
  undefine way.line;
  way.dirty := false;
  for b: byte_t do bank[b] := 0; end;
  undefine bankq;
  bank_count := 0;
  undefine mshr;
  for m: mshr_t do mshr[m].st := M_FREE; end;
  undefine slot;
  for s: slot_t do slot[s].st := S_FREE; end;
  undefine wbb;
  for e: wbb_t do wbb[e].st := E_FREE; end;
  undefine ar;
  for m: mshr_t do ar[m].valid := false; end;
  undefine aw;
  for e: wbb_t do aw[e].valid := false; end;
end;

-- ingress acceptance, in order
ruleset k: kind_t; n: boolean; l: line_t; i: id_t; b: byte_t do
  rule "accept"
    accepted < NREQ
    & (accepted > 0 | l = 0)
    & (is_write(k) -> i = 0)
    & (k != PARTW -> b = 0)
    & (i = 1 -> exists q: req_t do q <= accepted & !is_write(req[q].kind) end)
    & (b = 1 -> exists q: req_t do q <= accepted & req[q].kind = PARTW end)
    & (n -> (k != PREFETCH
             & (MAX_NOALLOC > 0)
             & !exists q: req_t do q <= accepted & req[q].noalloc end))
  ==>
  var r: req_t;
  begin
    r := accepted + 1;
    accepted := r;
    undefine req[r];
    req[r].st := R_READY;
    req[r].kind := k;
    req[r].noalloc := n;
    req[r].line := l;
    req[r].byte := b;
    req[r].id := i;
    if is_write(k) then
      for x: byte_t do
        if full_mask(k, b, x) then ref[l][x] := r; endif;
      end;
    else
      req[r].trk := T_PEND;
      req[r].prev := 0;
      for q: req_t do
        if q < r then
          if !is_write(req[q].kind) then
            if req[q].id = i & req[q].trk != T_SENT then req[r].prev := q; endif;
          endif;
        endif;
      end;
      if k = DEMAND then req[r].want := ref[l]; endif;
    endif;
  end;
end;

ruleset r: req_t do
  rule "issue to T3"
    r <= accepted & req[r].st = R_READY & !dependent(r)
  ==>
  begin
    decide(r);
  end;
end;

-- capacity wake that was not used is given again
rule "MSHR capacity wake"
  mshr_free() != NMSHR & has_waiter(W_MSHR_ANY)
==>
begin
  wake_oldest(W_MSHR_ANY);
end;

rule "WBB capacity wake"
  wbb_free() != NWBB & has_waiter(W_WBB_ANY)
==>
begin
  wake_oldest(W_WBB_ANY);
end;

-- bank executes its oldest request: victim read, data read, data write, marker
rule "bank request"
  bank_count > 0
==>
var
  h: bank_rec;
  done: boolean;
begin
  h := bankq[0];
  if h.vread then
    assert wbb[h.ventry].st = E_RESV "victim data for an entry not reserved";
    wbb[h.ventry].data := bank;
    for b: byte_t do wbb[h.ventry].mask[b] := true; end;
    wbb[h.ventry].st := E_DATA;
    wake_index(W_WBB_IDX, h.ventry);
  endif;
  if h.rd != 0 then
    assert req[h.rd].trk = T_PEND "bank read data for a tracker not waiting";
    req[h.rd].got := bank;
    req[h.rd].trk := T_HAVE;
  endif;
  if h.wr != 0 then
    for b: byte_t do
      if full_mask(req[h.wr].kind, req[h.wr].byte, b) then bank[b] := h.wr; endif;
    end;
  endif;
  if h.mark then
    -- a marker completes the older of the fill slot or the MSHR from h.mshr
    done := false;
    for s: slot_t do
      if !done & slot[s].st = S_FULL then
        if slot[s].owner = h.mshr & slot[s].alloc & !slot[s].marked then
          slot[s].marked := true;
          done := true;
        endif;
      endif;
    end;
    if !done then
      assert mshr[h.mshr].st != M_FREE "marker for a free MSHR";
      assert !mshr[h.mshr].marked "second marker for an MSHR";
      mshr[h.mshr].marked := true;
    endif;
  endif;
  for p: qpos_t do
    if p < QDEPTH - 1 then bankq[p] := bankq[p + 1]; endif;
  end;
  undefine bankq[QDEPTH - 1];
  bank_count := bank_count - 1;
  wake_class(W_BANK);
end;

-- memory read data: the beat is taken only if a fill slot is free
ruleset m: mshr_t do
  rule "memory R beat"
    ar[m].valid & exists s: slot_t do slot[s].st = S_FREE end
  ==>
  var l: line_t; placed: boolean;
  begin
    l := ar[m].line;
    assert mshr[m].st = M_MEM & mshr[m].line = l "R beat for an MSHR not waiting";
    assert !exists e: wbb_t do aw[e].valid & aw[e].line = l end
      "memory read of a line with a write in flight";
    for b: byte_t do
      if !mshr[m].mask[b] then mshr[m].buf[b] := mem[l][b]; endif;
    end;
    mshr[m].st := M_FILLED;
    if FIX_SLOT_AT_BEAT then
      placed := false;
      for s: slot_t do
        if !placed & slot[s].st = S_FREE then
          slot[s].st := S_RESV;
          slot[s].owner := m;
          placed := true;
        endif;
      end;
    endif;
    undefine ar[m];
    ar[m].valid := false;
  end;
end;

-- two cycles after the beat the line moves to a fill slot and the MSHR frees
ruleset m: mshr_t do
  rule "MSHR hand-over"
    mshr[m].st = M_FILLED
  ==>
  var target: slotn_t;
  begin
    target := NSLOT;
    for s: slot_t do
      if FIX_SLOT_AT_BEAT then
        if slot[s].st = S_RESV then
          if slot[s].owner = m then target := s; endif;
        endif;
      elsif slot[s].st = S_FREE then
        target := s;
      endif;
    end;
    assert target != NSLOT "hand-over found no free fill slot";
    slot[target].st := S_FULL;
    slot[target].owner := m;
    slot[target].line := mshr[m].line;
    slot[target].alloc := mshr[m].alloc;
    slot[target].data := mshr[m].buf;
    slot[target].reads := mshr[m].reads;
    slot[target].marked := mshr[m].marked;
    slot[target].written := false;
    free_mshr(m);
  end;
end;

ruleset s: slot_t do
  rule "fill slot bank write"
    slot[s].st = S_FULL & slot[s].alloc & slot[s].marked & !slot[s].written
  ==>
  begin
    assert way.valid & way.line = slot[s].line "fill into a way holding another line";
    bank := slot[s].data;
    slot[s].written := true;
  end;
end;

ruleset s: slot_t; r: req_t do
  rule "fill slot read target"
    slot[s].st = S_FULL & slot[s].reads[r]
  ==>
  begin
    assert req[r].trk = T_PEND "fill data for a tracker not waiting";
    req[r].got := slot[s].data;
    req[r].trk := T_HAVE;
    slot[s].reads[r] := false;
  end;
end;

ruleset s: slot_t do
  rule "fill slot free"
    slot[s].st = S_FULL & (slot[s].written | !slot[s].alloc)
    & !exists r: req_t do slot[s].reads[r] end
  ==>
  begin
    free_slot(s);
  end;
end;

-- WBB drain: a line never has two writes in flight
ruleset e: wbb_t do
  rule "WBB AW and W"
    wbb[e].st = E_DATA
    & !exists f: wbb_t do wbb[f].st = E_SENT & wbb[f].line = wbb[e].line end
  ==>
  begin
    assert !aw[e].valid "AW for an entry already in flight";
    wbb[e].st := E_SENT;
    aw[e].valid := true;
    aw[e].line := wbb[e].line;
    aw[e].data := wbb[e].data;
    aw[e].mask := wbb[e].mask;
    aw[e].done := false;
    wake_index(W_WBB_IDX, e);
  end;
end;

ruleset e: wbb_t do
  rule "memory write"
    aw[e].valid & !aw[e].done
  ==>
  begin
    for b: byte_t do
      if aw[e].mask[b] then mem[aw[e].line][b] := aw[e].data[b]; endif;
    end;
    aw[e].done := true;
  end;
end;

ruleset e: wbb_t do
  rule "memory B"
    aw[e].valid & aw[e].done
  ==>
  begin
    assert wbb[e].st = E_SENT "B for an entry not sent";
    undefine aw[e];
    aw[e].valid := false;
    free_wbb(e);
  end;
end;

-- R channel: an entry sends once it has data and heads its ID chain
ruleset r: req_t do
  rule "upstream R"
    r <= accepted & !is_write(req[r].kind) & req[r].trk = T_HAVE
    & (req[r].prev = 0 | req[req[r].prev].trk = T_SENT)
  ==>
  begin
    assert forall q: req_t do
      (q < r & !is_write(req[q].kind) & req[q].id = req[r].id) -> req[q].trk = T_SENT
    end "R out of order within an ID";
    if req[r].kind = DEMAND then
      assert req[r].got = req[r].want "read data is not the latest write";
    endif;
    req[r].trk := T_SENT;
    undefine req[r].got;
    undefine req[r].want;
    undefine req[r].prev;
  end;
end;

-- checks

function quiescent(): boolean;
begin
  return accepted = NREQ
    & (forall r: req_t do
         req[r].st = R_DONE & (is_write(req[r].kind) | req[r].trk = T_SENT)
       end)
    & bank_count = 0
    & (forall m: mshr_t do mshr[m].st = M_FREE end)
    & (forall s: slot_t do slot[s].st = S_FREE end)
    & (forall e: wbb_t do wbb[e].st = E_FREE end);
end;

invariant "cache and memory images equal the sequential reference"
  quiescent() ->
    forall l: line_t do
      (way.valid & way.line = l)
        ? (bank = ref[l] & (way.dirty | mem[l] = ref[l]))
        : mem[l] = ref[l]
    end;

invariant "at most one unsent and one sent WBB entry per line"
  forall e: wbb_t do forall f: wbb_t do
    (e != f & wbb[e].st != E_FREE & wbb[f].st != E_FREE) ->
      (wbb[e].line != wbb[f].line
       | (wbb[e].st = E_SENT) != (wbb[f].st = E_SENT))
  end end;

invariant "one MSHR per line"
  forall m: mshr_t do forall n: mshr_t do
    (m != n & mshr[m].st != M_FREE & mshr[n].st != M_FREE) -> mshr[m].line != mshr[n].line
  end end;

invariant "a write never merges behind a read target"
  forall m: mshr_t do forall q: req_t do forall b: byte_t do
    (mshr[m].st != M_FREE & mshr[m].reads[q] & mshr[m].mask[b]) -> mshr[m].buf[b] < q
  end end end;

liveness "every accepted request completes" quiescent();

rule "idle at quiescence"
  quiescent()
==>
begin
end;
