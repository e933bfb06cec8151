-- Corrie-LLC slice: tag pipeline model, one rule firing per clock cycle
--
-- T0 to T3 and the T4 write register run over one set of one way that two
-- lines share. The units around the pipeline are reduced to their status
-- tables and the timing that the pipeline can observe. Every other choice
-- (issue, memory beats, B responses, bank turns) is free in each cycle.

const
  NREQ: 3;
  NLINE: 2;
  NID: 2;
  NMSHR: 2;
  NWBB: 2;
  NSLOT: 1;
  QDEPTH: 2;
  TARGETS: 2;
  PF_CAP: 1;
  MAX_NOALLOC: 1;

  -- Fixes found by the models (false gives the rule as first planned)
  FIX_TAG_FIRST: true;
  FIX_SLOT_AT_BEAT: true;
  FIX_FILL_ANY_WAKE: true;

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
  stage_t: 0..3;
  bank_op_t: 0..NSLOT+1;

  kind_t: enum {DEMAND, PREFETCH, FULLW, PARTW};
  req_state_t: enum {R_NONE, R_READY, R_PIPE, R_WAIT, R_DONE};
  wait_t: enum {W_NONE, W_MSHR_ANY, W_MSHR_IDX, W_WBB_ANY, W_WBB_IDX,
                W_FILL_IDX, W_FILL_ANY, W_BANK};
  track_t: enum {T_PEND, T_HAVE, T_SENT};
  word_t: enum {CLEAN, DIRTY, UNKNOWN};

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

  op_rec: record
    valid: boolean;
    r: req_t;
    stale: boolean;
    tvalid: boolean;
    tline: line_t;
    word: word_t;
    hit: boolean;
    mi: mshrn_t;
    si: slotn_t;
    ei: wbbn_t;
    pend: boolean;
  end;

  t4_rec: record
    tagw: boolean;
    tvalid: boolean;
    tline: line_t;
    statew: boolean;
    word: word_t;
  end;

  mshr_state_t: enum {M_FREE, M_MEM, M_BEAT1, M_BEAT2};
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
    merged: boolean;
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

  bank_rec: record
    vread: boolean;
    ventry: wbb_t;
    rd: reqn_t;
    wr: reqn_t;
    wmask: mask_t;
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
  end;

  beat_rec: record
    valid: boolean;
    mshr: mshr_t;
    data: data_t;
  end;

  wake_rec: record
    mshr_freed: array [mshr_t] of boolean;
    mshr_any: boolean;
    wbb_changed: array [wbb_t] of boolean;
    wbb_any: boolean;
    slot_freed: array [slot_t] of boolean;
    fill_any: boolean;
    bank: boolean;
  end;

var
  req: array [req_t] of req_rec;
  accepted: reqn_t;
  ref: array [line_t] of data_t;
  running: boolean;
  parity: boolean;
  fill_event_last: boolean;

  pipe: array [stage_t] of op_rec;
  t4: t4_rec;
  tag_valid: boolean;
  tag_line: line_t;
  state_word: word_t;

  bank: data_t;
  bankq: array [qpos_t] of bank_rec;
  bank_count: qcount_t;

  mshr: array [mshr_t] of mshr_rec;
  slot: array [slot_t] of slot_rec;
  wbb: array [wbb_t] of wbb_rec;
  beat: beat_rec;

  mem: array [line_t] of data_t;
  ar: array [mshr_t] of ar_rec;
  aw: array [wbb_t] of aw_rec;

-- lookups on the registered unit status

function is_write(k: kind_t): boolean;
begin
  return k = FULLW | k = PARTW;
end;

function full_mask(k: kind_t; b: byte_t; x: byte_t): boolean;
begin
  return k = FULLW | b = x;
end;

function dependent(r: req_t): boolean;
begin
  return exists q: req_t do
    q < r & req[q].st != R_DONE & req[q].line = req[r].line
  end;
end;

function eligible(r: req_t): boolean;
begin
  return req[r].st = R_READY & !dependent(r);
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

function way_pending(): boolean;
begin
  return (exists m: mshr_t do mshr[m].st != M_FREE & mshr[m].alloc end)
       | (exists s: slot_t do slot[s].st = S_FULL & slot[s].alloc end);
end;

function has_waiter(w: wait_t): boolean;
begin
  return exists r: req_t do req[r].st = R_WAIT & req[r].wk = w end;
end;

-- the T3 op may write a tag, so the next T0 slot stays empty
function grant(): boolean;
begin
  return !(pipe[3].valid & !pipe[3].hit);
end;

function quiescent(): boolean;
begin
  return running
    & (forall r: req_t do
         req[r].st = R_DONE & (is_write(req[r].kind) | req[r].trk = T_SENT)
       end)
    & (forall p: stage_t do !pipe[p].valid end)
    & !t4.tagw & !t4.statew & !fill_event_last
    & bank_count = 0
    & !beat.valid
    & (forall m: mshr_t do mshr[m].st = M_FREE end)
    & (forall s: slot_t do slot[s].st = S_FREE end)
    & (forall e: wbb_t do wbb[e].st = E_FREE end);
end;

-- ingress wake-ups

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

procedure bank_push(vread: boolean; ventry: wbbn_t; rd: reqn_t; wr: reqn_t;
                    wmask: mask_t; mark: boolean; m: mshrn_t);
begin
  assert bank_count < QDEPTH "bank queue overflow";
  undefine bankq[bank_count];
  bankq[bank_count].vread := vread;
  if vread then bankq[bank_count].ventry := ventry; endif;
  bankq[bank_count].rd := rd;
  bankq[bank_count].wr := wr;
  if wr != 0 then bankq[bank_count].wmask := wmask; endif;
  bankq[bank_count].mark := mark;
  if mark then bankq[bank_count].mshr := m; endif;
  bank_count := bank_count + 1;
end;

-- T3 decision. It reads the status registered at the start of the cycle and
-- applies its requests to the units; the caller applies the units' own
-- transitions afterwards from copies of that status.

procedure ack_prefetch(r: req_t);
begin
  req[r].trk := T_HAVE;
  req[r].got[0] := 0;
  req[r].got[1] := 0;
end;

procedure free_wbb_now(e: wbb_t; var wake: wake_rec);
begin
  undefine wbb[e];
  wbb[e].st := E_FREE;
  wake.wbb_changed[e] := true;
  wake.wbb_any := true;
end;

procedure hit_outcome(x: op_rec; var final: boolean; var wk: wait_t;
                      var t4n: t4_rec);
var r: req_t; k: kind_t; wmask: mask_t;
begin
  r := x.r;
  k := req[r].kind;
  assert x.word != UNKNOWN "T3 used a state word read during its write";
  if k = PREFETCH then
    ack_prefetch(r);
  elsif bank_count = QDEPTH then
    final := false;
    wk := W_BANK;
  elsif k = DEMAND then
    undefine wmask;
    bank_push(false, NWBB, r, 0, wmask, false, NMSHR);
    t4n.statew := true;
    t4n.word := x.word;
  else
    for y: byte_t do wmask[y] := full_mask(k, req[r].byte, y); end;
    bank_push(false, NWBB, 0, r, wmask, false, NMSHR);
    t4n.statew := true;
    t4n.word := DIRTY;
  endif;
end;

procedure t3_decide(x: op_rec; var final: boolean; var wk: wait_t;
                    var wi: index_t; var t3_mshr: mshrn_t; var t3_wbb: wbbn_t;
                    var t4n: t4_rec; var wake: wake_rec);
var
  r: req_t;
  k: kind_t;
  ln: line_t;
  fm: mshrn_t;
  fe: wbbn_t;
  e: wbbn_t;
  victim: wbbn_t;
  needs_wbb: boolean;
  pending: boolean;
  wmask: mask_t;
begin
  r := x.r;
  k := req[r].kind;
  ln := req[r].line;
  e := x.ei;
  final := true;
  wk := W_NONE;
  wi := 0;

  if x.stale then
    final := false;
    return;
  endif;

  -- fill slot match
  if x.si != NSLOT then
    if slot[x.si].st != S_FULL then
      final := false;
    elsif k = PREFETCH then
      ack_prefetch(r);
    else
      final := false; wk := W_FILL_IDX; wi := x.si;
    endif;
    return;
  endif;

  -- MSHR match
  if x.mi != NMSHR then
    if mshr[x.mi].st = M_FREE then
      final := false;
    elsif k = PREFETCH then
      ack_prefetch(r);
    elsif mshr[x.mi].st != M_MEM | mshr[x.mi].count = TARGETS then
      final := false; wk := W_MSHR_IDX; wi := x.mi;
    elsif k = DEMAND then
      t3_mshr := x.mi;
      mshr[x.mi].reads[r] := true;
      mshr[x.mi].count := mshr[x.mi].count + 1;
      mshr[x.mi].pf := false;
    elsif exists q: req_t do mshr[x.mi].reads[q] end then
      final := false; wk := W_MSHR_IDX; wi := x.mi;
    else
      assert x.word != UNKNOWN "T3 used a state word read during its write";
      t3_mshr := x.mi;
      for y: byte_t do
        if full_mask(k, req[r].byte, y) then
          mshr[x.mi].buf[y] := r;
          mshr[x.mi].mask[y] := true;
        endif;
      end;
      mshr[x.mi].count := mshr[x.mi].count + 1;
      mshr[x.mi].pf := false;
      t4n.statew := true;
      t4n.word := DIRTY;
    endif;
    return;
  endif;

  -- tag hit ahead of the WBB (fixed order)
  if FIX_TAG_FIRST & x.hit then
    hit_outcome(x, final, wk, t4n);
    return;
  endif;

  -- WBB match
  if e != NWBB then
    if wbb[e].st = E_FREE then
      final := false;
      return;
    elsif k = PREFETCH then
      ack_prefetch(r);
      return;
    elsif wbb[e].st = E_RESV then
      final := false; wk := W_WBB_IDX; wi := e;
      return;
    elsif k = DEMAND then
      if wbb[e].mask[0] & wbb[e].mask[1] then
        t3_wbb := e;
        req[r].got := wbb[e].data;
        req[r].trk := T_HAVE;
      else
        final := false; wk := W_WBB_IDX; wi := e;
      endif;
      return;
    elsif k = PARTW then
      if wbb[e].st = E_DATA then
        t3_wbb := e;
        wbb[e].data[req[r].byte] := r;
        wbb[e].mask[req[r].byte] := true;
      else
        final := false; wk := W_WBB_IDX; wi := e;
      endif;
      return;
    endif;
  endif;

  -- tag hit (planned order)
  if !FIX_TAG_FIRST & x.hit then
    hit_outcome(x, final, wk, t4n);
    return;
  endif;

  -- miss, or full-line overtake of a WBB entry
  fm := mshr_free();
  fe := wbb_free();
  pending := x.pend;

  if req[r].noalloc then
    if k = DEMAND then
      if fm = NMSHR then
        final := false; wk := W_MSHR_ANY;
        return;
      endif;
      undefine mshr[fm];
      mshr[fm].st := M_MEM;
      mshr[fm].line := ln;
      mshr[fm].alloc := false;
      mshr[fm].pf := false;
      mshr[fm].marked := false;
      mshr[fm].merged := false;
      for q: req_t do mshr[fm].reads[q] := false; end;
      for y: byte_t do mshr[fm].mask[y] := false; end;
      mshr[fm].reads[r] := true;
      mshr[fm].count := 1;
      ar[fm].valid := true;
      ar[fm].line := ln;
      t3_mshr := fm;
    elsif fe = NWBB then
      final := false; wk := W_WBB_ANY;
    else
      if k = FULLW & e != NWBB then
        if wbb[e].st = E_DATA then
          free_wbb_now(e, wake);
          t3_wbb := e;
        endif;
      endif;
      wbb[fe].st := E_DATA;
      wbb[fe].line := ln;
      for y: byte_t do
        wbb[fe].mask[y] := full_mask(k, req[r].byte, y);
        if wbb[fe].mask[y] then wbb[fe].data[y] := r; else wbb[fe].data[y] := 0; endif;
      end;
    endif;
    return;
  endif;

  assert x.word != UNKNOWN "T3 used a state word read during its write";
  needs_wbb := x.tvalid & x.word = DIRTY;

  if pending then
    if k = PREFETCH then ack_prefetch(r); else final := false; wk := W_FILL_ANY; endif;
    return;
  endif;

  if k = PREFETCH then
    if fm = NMSHR | prefetch_count() >= PF_CAP
       | (needs_wbb & fe = NWBB) | bank_count = QDEPTH then
      ack_prefetch(r);
      return;
    endif;
  elsif k != FULLW & fm = NMSHR then
    final := false; wk := W_MSHR_ANY;
    return;
  elsif needs_wbb & fe = NWBB then
    final := false; wk := W_WBB_ANY;
    return;
  elsif bank_count = QDEPTH then
    final := false; wk := W_BANK;
    return;
  endif;

  -- allocate the way
  if k = FULLW & e != NWBB then
    if wbb[e].st = E_DATA then
      free_wbb_now(e, wake);
      t3_wbb := e;
    endif;
  endif;
  victim := NWBB;
  if needs_wbb then
    victim := fe;
    wbb[fe].st := E_RESV;
    wbb[fe].line := x.tline;
    undefine wbb[fe].data;
    undefine wbb[fe].mask;
  endif;
  t4n.tagw := true;
  t4n.tvalid := true;
  t4n.tline := ln;
  t4n.statew := true;
  if is_write(k) then t4n.word := DIRTY; else t4n.word := CLEAN; endif;

  if k = FULLW then
    for y: byte_t do wmask[y] := true; end;
    bank_push(victim != NWBB, victim, 0, r, wmask, false, NMSHR);
    return;
  endif;

  undefine mshr[fm];
  mshr[fm].st := M_MEM;
  mshr[fm].line := ln;
  mshr[fm].alloc := true;
  mshr[fm].pf := (k = PREFETCH);
  mshr[fm].marked := false;
  mshr[fm].merged := false;
  for q: req_t do mshr[fm].reads[q] := false; end;
  for y: byte_t do mshr[fm].mask[y] := false; end;
  mshr[fm].count := 0;
  if k = DEMAND then
    mshr[fm].reads[r] := true;
    mshr[fm].count := 1;
  elsif k = PARTW then
    mshr[fm].buf[req[r].byte] := r;
    mshr[fm].mask[req[r].byte] := true;
    mshr[fm].count := 1;
  endif;
  t3_mshr := fm;
  undefine wmask;
  bank_push(victim != NWBB, victim, 0, 0, wmask, true, fm);
  ar[fm].valid := true;
  ar[fm].line := ln;
  if k = PREFETCH then ack_prefetch(r); endif;
end;

-- the cycle

ruleset kk: kind_t; n: boolean; l: line_t; i: id_t; b: byte_t do
  rule "accept"
    !running & accepted < NREQ
    & (accepted > 0 | l = 0)
    & (is_write(kk) -> i = 0)
    & (kk != PARTW -> b = 0)
    & (i = 1 -> exists q: req_t do q <= accepted & !is_write(req[q].kind) end)
    & (b = 1 -> exists q: req_t do q <= accepted & req[q].kind = PARTW end)
    & (n -> (kk != PREFETCH & MAX_NOALLOC > 0
             & !exists q: req_t do q <= accepted & req[q].noalloc end))
  ==>
  var r: req_t;
  begin
    r := accepted + 1;
    accepted := r;
    undefine req[r];
    req[r].st := R_READY;
    req[r].kind := kk;
    req[r].noalloc := n;
    req[r].line := l;
    req[r].byte := b;
    req[r].id := i;
    if is_write(kk) then
      for y: byte_t do
        if full_mask(kk, b, y) then ref[l][y] := r; endif;
      end;
    else
      req[r].trk := T_PEND;
      req[r].prev := 0;
      for q: req_t do
        if q < r then
          if !is_write(req[q].kind) & req[q].id = i then req[r].prev := q; endif;
        endif;
      end;
      if kk = DEMAND then req[r].want := ref[l]; endif;
    endif;
    if r = NREQ then running := true; endif;
  end;
end;

ruleset pick: reqn_t; rbeat: mshrn_t; bresp: wbbn_t; bankop: bank_op_t;
        rescue: boolean do
  rule "cycle"
    running & !quiescent()
    & (pick = 0 | (grant() & eligible(pick)))
    & (rbeat = NMSHR | (ar[rbeat].valid & !beat.valid))
    & (bresp = NWBB | aw[bresp].valid)
    & (bankop = 0
       | (bankop = 1 & bank_count > 0)
       | (bankop >= 2 & slot[bankop - 2].st = S_FULL & slot[bankop - 2].alloc
          & slot[bankop - 2].marked & !slot[bankop - 2].written))
    & (rescue -> ((mshr_free() != NMSHR & has_waiter(W_MSHR_ANY))
                  | (wbb_free() != NWBB & has_waiter(W_WBB_ANY))))
  ==>
  var
    old_mshr: array [mshr_t] of mshr_rec;
    old_wbb: array [wbb_t] of wbb_rec;
    old_slot: array [slot_t] of slot_rec;
    old_beat: beat_rec;
    old_mshr_free: boolean;
    old_wbb_free: boolean;
    head: bank_rec;
    wake: wake_rec;
    t4n: t4_rec;
    r: req_t;
    ln: line_t;
    final: boolean;
    wk: wait_t;
    wi: index_t;
    t3_mshr: mshrn_t;
    t3_wbb: wbbn_t;
    done: boolean;
    target: slotn_t;
    launched: boolean;
    slot_taken: array [slot_t] of boolean;
    mshr_frees: 0..NMSHR;
    wbb_frees: 0..NWBB+1;
    sent: boolean;
  begin
    old_mshr := mshr;
    old_wbb := wbb;
    old_slot := slot;
    old_beat := beat;
    old_mshr_free := mshr_free() != NMSHR;
    old_wbb_free := wbb_free() != NWBB;
    for m: mshr_t do wake.mshr_freed[m] := false; end;
    wake.mshr_any := false;
    for e: wbb_t do wake.wbb_changed[e] := false; end;
    wake.wbb_any := false;
    for s: slot_t do wake.slot_freed[s] := false; end;
    wake.fill_any := false;
    wake.bank := false;
    t4n.tagw := false;
    t4n.statew := false;
    undefine t4n.tvalid;
    undefine t4n.tline;
    undefine t4n.word;
    t3_mshr := NMSHR;
    t3_wbb := NWBB;
    mshr_frees := 0;
    wbb_frees := 0;

    -- T0: tag and state RAM reads
    if pipe[0].valid then
      assert !t4.tagw "tag RAM read in the cycle of a tag write";
      pipe[0].tvalid := tag_valid;
      if tag_valid then pipe[0].tline := tag_line; endif;
      if t4.statew then
        pipe[0].word := UNKNOWN;
      else
        pipe[0].word := state_word;
      endif;
    endif;

    -- T2: tag compare and unit compares against this cycle's status
    if pipe[2].valid then
      ln := req[pipe[2].r].line;
      pipe[2].hit := pipe[2].tvalid & pipe[2].tline = ln;
      pipe[2].mi := mshr_match(ln);
      pipe[2].si := slot_match(ln);
      pipe[2].ei := wbb_match(ln);
      pipe[2].pend := way_pending();
    endif;

    -- stale marks and state forwarding from the T4 register
    for p: stage_t do
      if pipe[p].valid then
        if t4.tagw then pipe[p].stale := true; endif;
        if t4.statew then pipe[p].word := t4.word; endif;
      endif;
    end;

    -- T3
    if pipe[3].valid then
      r := pipe[3].r;
      t3_decide(pipe[3], final, wk, wi, t3_mshr, t3_wbb, t4n, wake);
      if final then
        req[r].st := R_DONE;
      elsif wk = W_NONE then
        req[r].st := R_READY;
      else
        req[r].st := R_WAIT;
        req[r].wk := wk;
        req[r].wi := wi;
      endif;
    endif;
    for m: mshr_t do
      if mshr[m].st != M_FREE then mshr[m].merged := (m = t3_mshr & old_mshr[m].st != M_FREE); endif;
    end;

    -- bank turn: the oldest queued request, or one fill write
    if bankop = 1 then
      head := bankq[0];
      if head.vread then
        assert old_wbb[head.ventry].st = E_RESV "victim data for an entry not reserved";
        wbb[head.ventry].data := bank;
        for y: byte_t do wbb[head.ventry].mask[y] := true; end;
        wbb[head.ventry].st := E_DATA;
        wake.wbb_changed[head.ventry] := true;
      endif;
      if head.rd != 0 then
        assert req[head.rd].trk = T_PEND "bank read data for a tracker not waiting";
        req[head.rd].got := bank;
        req[head.rd].trk := T_HAVE;
      endif;
      if head.wr != 0 then
        for y: byte_t do
          if head.wmask[y] then bank[y] := head.wr; endif;
        end;
      endif;
      if head.mark then
        done := false;
        for s: slot_t do
          if !done & old_slot[s].st = S_FULL then
            if old_slot[s].owner = head.mshr & old_slot[s].alloc & !old_slot[s].marked then
              slot[s].marked := true;
              done := true;
            endif;
          endif;
        end;
        if !done then
          assert old_mshr[head.mshr].st != M_FREE "marker for a free MSHR";
          assert !old_mshr[head.mshr].marked "second marker for an MSHR";
          mshr[head.mshr].marked := true;
        endif;
      endif;
      for p: qpos_t do
        if p < QDEPTH - 1 then bankq[p] := bankq[p + 1]; endif;
      end;
      undefine bankq[QDEPTH - 1];
      bank_count := bank_count - 1;
      wake.bank := true;
    elsif bankop >= 2 then
      assert tag_valid & tag_line = slot[bankop - 2].line "fill into a way holding another line";
      bank := slot[bankop - 2].data;
      slot[bankop - 2].written := true;
    endif;

    -- fill beat: taken when no merge into its MSHR this cycle or the last
    for s: slot_t do slot_taken[s] := false; end;
    if old_beat.valid then
      if old_beat.mshr != t3_mshr & !old_mshr[old_beat.mshr].merged
         & exists s: slot_t do old_slot[s].st = S_FREE end then
        assert old_mshr[old_beat.mshr].st = M_MEM "R beat for an MSHR not waiting";
        for y: byte_t do
          if !mshr[old_beat.mshr].mask[y] then mshr[old_beat.mshr].buf[y] := old_beat.data[y]; endif;
        end;
        mshr[old_beat.mshr].st := M_BEAT1;
        if FIX_SLOT_AT_BEAT then
          done := false;
          for s: slot_t do
            if !done & old_slot[s].st = S_FREE then
              slot[s].st := S_RESV;
              slot[s].owner := old_beat.mshr;
              slot_taken[s] := true;
              done := true;
            endif;
          end;
        endif;
        undefine beat;
        beat.valid := false;
      endif;
    endif;
    if rbeat != NMSHR then
      ln := ar[rbeat].line;
      assert !exists e: wbb_t do aw[e].valid & aw[e].line = ln end
        "memory read of a line with a write in flight";
      beat.valid := true;
      beat.mshr := rbeat;
      beat.data := mem[ln];
      undefine ar[rbeat];
      ar[rbeat].valid := false;
    endif;

    -- MSHR hand-over two cycles after the beat
    for m: mshr_t do
      if old_mshr[m].st = M_BEAT1 then
        mshr[m].st := M_BEAT2;
      elsif old_mshr[m].st = M_BEAT2 then
        target := NSLOT;
        for s: slot_t do
          if target = NSLOT then
            if FIX_SLOT_AT_BEAT then
              if old_slot[s].st = S_RESV then
                if old_slot[s].owner = m then target := s; endif;
              endif;
            elsif old_slot[s].st = S_FREE & !slot_taken[s] then
              target := s;
            endif;
          endif;
        end;
        assert target != NSLOT "hand-over found no free fill slot";
        slot_taken[target] := true;
        slot[target].st := S_FULL;
        slot[target].owner := m;
        slot[target].line := mshr[m].line;
        slot[target].alloc := mshr[m].alloc;
        slot[target].data := mshr[m].buf;
        slot[target].reads := mshr[m].reads;
        slot[target].marked := mshr[m].marked;
        slot[target].written := false;
        undefine mshr[m];
        mshr[m].st := M_FREE;
        wake.mshr_freed[m] := true;
        wake.fill_any := true;
        mshr_frees := mshr_frees + 1;
      endif;
    end;

    -- fill slots: one read target per cycle, free when all is done
    for s: slot_t do
      if old_slot[s].st = S_FULL then
        done := false;
        for q: req_t do
          if !done & slot[s].reads[q] then
            assert req[q].trk = T_PEND "fill data for a tracker not waiting";
            req[q].got := slot[s].data;
            req[q].trk := T_HAVE;
            slot[s].reads[q] := false;
            done := true;
          endif;
        end;
        if (slot[s].written | !slot[s].alloc)
           & !exists q: req_t do slot[s].reads[q] end then
          undefine slot[s];
          slot[s].st := S_FREE;
          wake.slot_freed[s] := true;
          wake.fill_any := true;
        endif;
      endif;
    end;

    -- WBB drain, never for an entry that T3 acted on this cycle
    launched := false;
    for e: wbb_t do
      if !launched & e != t3_wbb & old_wbb[e].st = E_DATA then
        sent := false;
        for f: wbb_t do
          if old_wbb[f].st = E_SENT then
            if old_wbb[f].line = old_wbb[e].line then sent := true; endif;
          endif;
        end;
        if !sent then
          assert !aw[e].valid "AW for an entry already in flight";
          wbb[e].st := E_SENT;
          aw[e].valid := true;
          aw[e].line := wbb[e].line;
          aw[e].data := wbb[e].data;
          aw[e].mask := wbb[e].mask;
          wake.wbb_changed[e] := true;
          launched := true;
        endif;
      endif;
    end;

    -- memory write and B
    if bresp != NWBB & bresp != t3_wbb then
      assert old_wbb[bresp].st = E_SENT "B for an entry not sent";
      for y: byte_t do
        if aw[bresp].mask[y] then mem[aw[bresp].line][y] := aw[bresp].data[y]; endif;
      end;
      undefine aw[bresp];
      aw[bresp].valid := false;
      undefine wbb[bresp];
      wbb[bresp].st := E_FREE;
      wake.wbb_changed[bresp] := true;
      wake.wbb_any := true;
      wbb_frees := wbb_frees + 1;
    endif;

    -- wake-ups of this cycle, including the replay T3 reported in it
    for m: mshr_t do
      if wake.mshr_freed[m] then
        wake_index(W_MSHR_IDX, m);
        wake_oldest(W_MSHR_ANY);
      endif;
    end;
    for e: wbb_t do
      if wake.wbb_changed[e] then wake_index(W_WBB_IDX, e); endif;
    end;
    if wake.wbb_any then wake_oldest(W_WBB_ANY); endif;
    for s: slot_t do
      if wake.slot_freed[s] then wake_index(W_FILL_IDX, s); endif;
    end;
    -- the candidate mask is from T2, so a free in the T2 cycle wakes too
    if wake.fill_any | (FIX_FILL_ANY_WAKE & fill_event_last) then wake_class(W_FILL_ANY); endif;
    fill_event_last := wake.fill_any;
    if wake.bank then wake_class(W_BANK); endif;
    if rescue then
      if old_mshr_free & mshr_frees = 0 then wake_oldest(W_MSHR_ANY); endif;
      if old_wbb_free & !wake.wbb_any then wake_oldest(W_WBB_ANY); endif;
    endif;

    -- T4 writes the RAMs, then the pipeline advances
    if t4.tagw then
      tag_valid := t4.tvalid;
      tag_line := t4.tline;
    endif;
    if t4.statew then state_word := t4.word; endif;
    t4 := t4n;
    pipe[3] := pipe[2];
    pipe[2] := pipe[1];
    pipe[1] := pipe[0];
    undefine pipe[0];
    pipe[0].valid := false;
    if pick != 0 then
      pipe[0].valid := true;
      pipe[0].r := pick;
      pipe[0].stale := false;
      req[pick].st := R_PIPE;
    endif;

    -- upstream R, in order within each ID
    for pass: req_t do
      for q: req_t do
        if !is_write(req[q].kind) & req[q].trk = T_HAVE then
          if req[q].prev = 0 | req[req[q].prev].trk = T_SENT then
            if req[q].kind = DEMAND then
              assert req[q].got = req[q].want "read data is not the latest write";
            endif;
            req[q].trk := T_SENT;
            undefine req[q].got;
            undefine req[q].want;
          endif;
        endif;
      end;
    end;
  end;
end;

-- keeps a finished run from counting as a deadlock
rule "idle at quiescence"
  quiescent()
==>
begin
  parity := !parity;
end;

startstate
begin
  undefine req;
  for r: req_t do req[r].st := R_NONE; end;
  accepted := 0;
  running := false;
  parity := false;
  fill_event_last := false;
  for l: line_t do
    for y: byte_t do
      ref[l][y] := 0;
      mem[l][y] := 0;
    end;
  end;
  undefine pipe;
  for p: stage_t do pipe[p].valid := false; end;
  undefine t4;
  t4.tagw := false;
  t4.statew := false;
  tag_valid := false;
  undefine tag_line;
  state_word := CLEAN;
  for y: byte_t do bank[y] := 0; end;
  undefine bankq;
  bank_count := 0;
  undefine mshr;
  for m: mshr_t do mshr[m].st := M_FREE; end;
  undefine slot;
  for s: slot_t do slot[s].st := S_FREE; end;
  undefine wbb;
  for e: wbb_t do wbb[e].st := E_FREE; end;
  undefine beat;
  beat.valid := false;
  undefine ar;
  for m: mshr_t do ar[m].valid := false; end;
  undefine aw;
  for e: wbb_t do aw[e].valid := false; end;
end;

-- checks

invariant "cache and memory images equal the sequential reference"
  quiescent() ->
    forall l: line_t do
      (tag_valid & tag_line = l)
        ? (bank = ref[l] & (state_word = DIRTY | mem[l] = ref[l]))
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

invariant "the state RAM never holds an unknown word"
  state_word != UNKNOWN;

liveness "every accepted request completes" quiescent();
