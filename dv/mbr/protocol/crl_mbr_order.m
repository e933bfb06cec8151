-- Bandwidth regulator: request order through the partition queues, one rule firing per clock cycle

const
  PARTS: 2;
  NID: 2;
  DEPTH: 2;
  NREQ: 3;
  NREAD: 3;
  NWRITE: 3;
  OUTQ: 2;
  WQ: 3;
  SLICE: 2;
  OUT_MAX: 2;
  BURST_BEATS: 2;
  CREDIT_MASTER: false;
  READ: 0;
  WRITE: 1;

  -- Ordering rules of the regulator (false removes the rule)
  RULE_LINKS: true;
  RULE_SLOT_WAITS: true;
  RULE_SLOT_BLOCKS: true;

type
  part_t: 0..PARTS-1;
  partn_t: 0..PARTS;
  id_t: 0..NID-1;
  idn_t: 0..NID;
  idx_t: 0..NREQ-1;
  reqn_t: 0..NREQ;
  slot_t: 0..DEPTH-1;
  depthn_t: 0..DEPTH;
  outq_t: 0..OUTQ-1;
  outqn_t: 0..OUTQ;
  wq_t: 0..WQ-1;
  wqn_t: 0..WQ;
  slice_t: 0..SLICE-1;
  slicen_t: 0..SLICE;
  pending_t: 0..OUT_MAX;
  beats_t: 0..BURST_BEATS;
  ctl_t: 0..NREQ-1;
  fifo_t: 0..PARTS*DEPTH-1;
  fifon_t: 0..PARTS*DEPTH;
  choice_t: 0..PARTS*NID*2;
  chan_t: 0..1;

  tag_rec: record
    id: id_t;
    idx: idx_t;
  end;

  entry_rec: record
    valid: boolean;
    tag: tag_rec;
    burst: boolean;
    link: boolean;
    link_idx: idx_t;
    beats: beats_t;
    has_data: boolean;
    data: tag_rec;
  end;

  queue_rec: record
    head: slot_t;
    count: depthn_t;
    e: array [slot_t] of entry_rec;
  end;

  skid_rec: record
    valid: boolean;
    part: part_t;
    tag: tag_rec;
    burst: boolean;
  end;

  errslot_rec: record
    valid: boolean;
    tag: tag_rec;
    sent: beats_t;
  end;

  ctl_rec: record
    tag: tag_rec;
    has_data: boolean;
  end;

  resp_rec: record
    tag: tag_rec;
    last: boolean;
    err: boolean;
  end;

  place_rec: record
    part: part_t;
    slot: slot_t;
  end;

  mw_rec: record
    tag: tag_rec;
    beats: beats_t;
  end;

  -- A beat taken ahead of its AW is given its tag at that AW's handshake.
  beat_rec: record
    ahead: boolean;
    tag: tag_rec;
  end;

  -- One-beat early register. A delayed beat already belongs to the entry
  -- at part and slot and is written there in the next cycle.
  early_rec: record
    valid: boolean;
    delayed: boolean;
    beat: beat_rec;
    part: part_t;
    slot: slot_t;
  end;

  -- one channel: partition queues, skid, error slot, output queue,
  -- controller, response slice and upstream master
  chan_rec: record
    q: array [part_t] of queue_rec;
    skid: skid_rec;
    ready: boolean;
    slot: errslot_rec;
    pending: array [id_t] of pending_t;
    oq: array [outq_t] of tag_rec;
    oq_count: outqn_t;
    ctl: array [ctl_t] of ctl_rec;
    ctl_count: reqn_t;
    sl: array [slice_t] of resp_rec;
    sl_count: slicen_t;
    take_ctl: boolean;
    take_err: boolean;
    sent: reqn_t;
    next_idx: array [id_t] of reqn_t;
    answered: array [id_t] of reqn_t;
    open: boolean;
    open_tag: tag_rec;
    credits: array [part_t] of depthn_t;
    pulse: array [part_t] of boolean;
  end;

  -- write channel only
  wside_rec: record
    fifo: array [fifo_t] of place_rec;
    fifo_count: fifon_t;
    wready: boolean;
    early: early_rec;
    ahead: boolean;
    mw: array [ctl_t] of mw_rec;
    mw_count: reqn_t;
    wq: array [wq_t] of tag_rec;
    wq_count: wqn_t;
  end;

var
  ch: array [chan_t] of chan_rec;
  ws: wside_rec;
  parity: boolean;

-- queue helpers

function tail(q: queue_rec): slot_t;
begin
  return (q.head + q.count) % DEPTH;
end;

function head_of(q: queue_rec): entry_rec;
begin
  return q.e[q.head];
end;

-- eligibility from the registered state at the start of the cycle
function eligible(ck: chan_t; p: part_t): boolean;
var e: entry_rec;
begin
  if ch[ck].q[p].count = 0 then return false; endif;
  e := head_of(ch[ck].q[p]);
  if e.link then return false; endif;
  if ck = WRITE & (e.beats != 0 | !e.burst & !e.has_data) then return false; endif;
  if RULE_SLOT_BLOCKS & ch[ck].slot.valid & ch[ck].slot.tag.id = e.tag.id then return false; endif;
  if ch[ck].pending[e.tag.id] = OUT_MAX then return false; endif;
  if ch[ck].oq_count = OUTQ then return false; endif;
  if ck = WRITE & ws.wq_count = WQ then return false; endif;
  if e.burst & ch[ck].slot.valid then return false; endif;
  return true;
end;

-- Youngest held request with this ID in another partition, NREQ if none. The
-- caller has already removed the head granted this cycle.
function link_target(ck: chan_t; p: part_t; id: id_t): reqn_t;
var res: reqn_t;
begin
  res := NREQ;
  for o: part_t do
    if o != p then
      for s: slot_t do
        if ch[ck].q[o].e[s].valid then
          if ch[ck].q[o].e[s].tag.id = id then
            if res = NREQ | ch[ck].q[o].e[s].tag.idx > res then res := ch[ck].q[o].e[s].tag.idx; endif;
          endif;
        endif;
      end;
    endif;
  end;
  return res;
end;

-- oldest controller request of an ID, NREQ if none
function oldest_of_id(ck: chan_t; id: id_t): reqn_t;
var res: reqn_t;
begin
  res := NREQ;
  for n: ctl_t do
    if res = NREQ & n < ch[ck].ctl_count then
      if ch[ck].ctl[n].tag.id = id then res := n; endif;
    endif;
  end;
  return res;
end;

function empty_chan(ck: chan_t): boolean;
begin
  return !ch[ck].skid.valid & !ch[ck].slot.valid & ch[ck].oq_count = 0 & ch[ck].ctl_count = 0
    & ch[ck].sl_count = 0 & (forall p: part_t do ch[ck].q[p].count = 0 end);
end;

function quiescent(): boolean;
begin
  return ch[READ].sent = NREAD & ch[WRITE].sent = NWRITE & empty_chan(READ) & empty_chan(WRITE)
    & ws.fifo_count = 0 & ws.mw_count = 0 & ws.wq_count = 0 & !ws.early.valid & !ws.ahead;
end;

function held_downstream(ck: chan_t; i: id_t): 0..OUTQ+NREQ;
var n: 0..OUTQ+NREQ;
begin
  n := 0;
  for k: outq_t do
    if k < ch[ck].oq_count then
      if ch[ck].oq[k].id = i then n := n + 1; endif;
    endif;
  end;
  for k: ctl_t do
    if k < ch[ck].ctl_count then
      if ch[ck].ctl[k].tag.id = i then n := n + 1; endif;
    endif;
  end;
  return n;
end;

-- controller requests with data, counting free places as having it
function data_count(ck: chan_t): reqn_t;
var n: reqn_t;
begin
  n := 0;
  for k: ctl_t do
    if k >= ch[ck].ctl_count then
      n := n + 1;
    elsif ch[ck].ctl[k].has_data then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- queue write at acceptance, with the same-ID link
procedure enqueue(ck: chan_t; p: part_t; tag: tag_rec; burst: boolean);
var t: slot_t; target: reqn_t;
begin
  assert ch[ck].q[p].count < DEPTH "queue write into a full queue";
  t := tail(ch[ck].q[p]);
  assert !ch[ck].q[p].e[t].valid "queue write over a held entry";
  undefine ch[ck].q[p].e[t];
  ch[ck].q[p].e[t].valid := true;
  ch[ck].q[p].e[t].tag := tag;
  ch[ck].q[p].e[t].burst := burst;
  ch[ck].q[p].e[t].link := false;
  ch[ck].q[p].e[t].beats := 0;
  ch[ck].q[p].e[t].has_data := false;
  target := link_target(ck, p, tag.id);
  if RULE_LINKS & target != NREQ then
    ch[ck].q[p].e[t].link := true;
    ch[ck].q[p].e[t].link_idx := target;
  endif;
  if ck = WRITE then
    ch[ck].q[p].e[t].beats := burst ? BURST_BEATS : 1;
  endif;
  ch[ck].q[p].count := ch[ck].q[p].count + 1;
end;

-- upstream response check: per ID in request order, burst beats back to back
procedure upstream(ck: chan_t; x: resp_rec);
begin
  if ch[ck].open then
    assert x.tag.id = ch[ck].open_tag.id & x.tag.idx = ch[ck].open_tag.idx
      "another response between the beats of an error burst";
  endif;
  assert x.tag.idx < ch[ck].next_idx[x.tag.id] "response to a request never sent";
  assert x.tag.idx = ch[ck].answered[x.tag.id] "response out of order for its ID";
  if x.last then
    ch[ck].answered[x.tag.id] := ch[ck].answered[x.tag.id] + 1;
    ch[ck].open := false;
    undefine ch[ck].open_tag;
  else
    assert x.err "a controller response without RLAST";
    ch[ck].open := true;
    ch[ck].open_tag := x.tag;
  endif;
end;

procedure slice_push(ck: chan_t; tag: tag_rec; last: boolean; err: boolean);
begin
  assert ch[ck].sl_count < SLICE "response slice overflow";
  ch[ck].sl[ch[ck].sl_count].tag := tag;
  ch[ck].sl[ch[ck].sl_count].last := last;
  ch[ck].sl[ch[ck].sl_count].err := err;
  ch[ck].sl_count := ch[ck].sl_count + 1;
end;

-- W beat into an accepted write. With delay set, the beat waits a cycle in
-- the early register because the entry reuses the RAM slot read out this cycle.
procedure take_beat(p: part_t; s: slot_t; b: beat_rec; delay: boolean);
var e: entry_rec;
begin
  e := ch[WRITE].q[p].e[s];
  assert e.valid & !b.ahead & e.beats > 0 "W beat taken for another write";
  assert e.tag.id = b.tag.id & e.tag.idx = b.tag.idx "W beat taken for another write";
  ch[WRITE].q[p].e[s].beats := e.beats - 1;
  if delay then
    ws.early.valid := true;
    ws.early.delayed := true;
    ws.early.beat := b;
    ws.early.part := p;
    ws.early.slot := s;
  elsif !e.burst then
    ch[WRITE].q[p].e[s].has_data := true;
    ch[WRITE].q[p].e[s].data := b.tag;
  endif;
end;

-- delayed beat into the entry it was taken for
procedure store_delayed();
var e: entry_rec; b: beat_rec;
begin
  b := ws.early.beat;
  e := ch[WRITE].q[ws.early.part].e[ws.early.slot];
  assert e.valid & e.tag.id = b.tag.id & e.tag.idx = b.tag.idx "W beat taken for another write";
  if !e.burst then
    ch[WRITE].q[ws.early.part].e[ws.early.slot].has_data := true;
    ch[WRITE].q[ws.early.part].e[ws.early.slot].data := b.tag;
  endif;
  undefine ws.early;
  ws.early.valid := false;
end;

-- One cycle of a channel. choice 0 sends nothing, otherwise it is
-- 1 + part * 2 * NID + id * 2 + burst. grant PARTS is no grant.
procedure cycle(ck: chan_t; choice: choice_t; wbeat: boolean; grant: partn_t;
                ctl_take: boolean; wtake: boolean; answer: idn_t; up_take: boolean);
var
  old: chan_rec;
  oldw: wside_rec;
  e: entry_rec;
  p: part_t;
  tag: tag_rec;
  burst: boolean;
  freed: partn_t;
  x: resp_rec;
  f: place_rec;
  room: boolean;
  found: boolean;
  write: boolean;
  at: reqn_t;
  entering: boolean;
  enter_part: part_t;
  enter_slot: slot_t;
  enter_full: boolean;
  early: early_rec;
  b: beat_rec;
  n: beats_t;
begin
  old := ch[ck];
  oldw := ws;
  write := ck = WRITE;
  if answer != NID then at := oldest_of_id(ck, answer); endif;
  freed := PARTS;

  -- credits returned by last cycle's pulses
  if CREDIT_MASTER then
    for o: part_t do
      if old.pulse[o] then ch[ck].credits[o] := ch[ck].credits[o] + 1; endif;
      ch[ck].pulse[o] := false;
    end;
  endif;

  -- controller takes the output queue head
  if ctl_take then
    ch[ck].ctl[ch[ck].ctl_count].tag := old.oq[0];
    ch[ck].ctl[ch[ck].ctl_count].has_data := !write;
    ch[ck].ctl_count := ch[ck].ctl_count + 1;
    for k: outq_t do
      if k < OUTQ - 1 then ch[ck].oq[k] := ch[ck].oq[k + 1]; endif;
    end;
    undefine ch[ck].oq[OUTQ - 1];
    ch[ck].oq_count := ch[ck].oq_count - 1;
  endif;

  -- controller takes the head of the W queue for its oldest AW without data
  if wtake then
    found := false;
    for k: ctl_t do
      if !found & k < old.ctl_count & !ch[ck].ctl[k].has_data then
        assert oldw.wq[0].id = ch[ck].ctl[k].tag.id & oldw.wq[0].idx = ch[ck].ctl[k].tag.idx
          "W beat sent for another write";
        ch[ck].ctl[k].has_data := true;
        found := true;
      endif;
    end;
    for k: wq_t do
      if k < WQ - 1 then ws.wq[k] := ws.wq[k + 1]; endif;
    end;
    undefine ws.wq[WQ - 1];
    ws.wq_count := ws.wq_count - 1;
  endif;

  -- grant: issue to the output queue, or a burst into the error slot
  if grant != PARTS then
    p := grant;
    e := head_of(old.q[p]);
    if e.burst then
      ch[ck].slot.valid := true;
      ch[ck].slot.tag := e.tag;
      ch[ck].slot.sent := 0;
    else
      ch[ck].oq[ch[ck].oq_count] := e.tag;
      ch[ck].oq_count := ch[ck].oq_count + 1;
      ch[ck].pending[e.tag.id] := ch[ck].pending[e.tag.id] + 1;
      if write then
        assert e.has_data "write issued without its beat";
        assert e.data.id = e.tag.id & e.data.idx = e.tag.idx "beat RAM holds another write's beat";
        ws.wq[ws.wq_count] := e.data;
        ws.wq_count := ws.wq_count + 1;
      endif;
    endif;
    undefine ch[ck].q[p].e[old.q[p].head];
    ch[ck].q[p].e[old.q[p].head].valid := false;
    ch[ck].q[p].head := (old.q[p].head + 1) % DEPTH;
    ch[ck].q[p].count := ch[ck].q[p].count - 1;
    if CREDIT_MASTER then ch[ck].pulse[p] := true; endif;
    freed := p;
    for o: part_t do
      for s: slot_t do
        if ch[ck].q[o].e[s].valid then
          if ch[ck].q[o].e[s].link & ch[ck].q[o].e[s].tag.id = e.tag.id & ch[ck].q[o].e[s].link_idx = e.tag.idx then
            ch[ck].q[o].e[s].link := false;
            undefine ch[ck].q[o].e[s].link_idx;
          endif;
        endif;
      end;
    end;
  endif;

  -- controller response, in order within each ID
  if answer != NID then
    tag := old.ctl[at].tag;
    slice_push(ck, tag, true, false);
    assert ch[ck].pending[tag.id] > 0 "response for a hash with nothing outstanding";
    ch[ck].pending[tag.id] := ch[ck].pending[tag.id] - 1;
    for k: ctl_t do
      if k >= at & k < NREQ - 1 then ch[ck].ctl[k] := ch[ck].ctl[k + 1]; endif;
    end;
    undefine ch[ck].ctl[NREQ - 1];
    ch[ck].ctl_count := ch[ck].ctl_count - 1;
  endif;

  -- error response from the slot
  if old.take_err then
    x.tag := old.slot.tag;
    x.err := true;
    x.last := !write -> old.slot.sent = BURST_BEATS - 1;
    slice_push(ck, x.tag, x.last, true);
    if x.last then
      undefine ch[ck].slot;
      ch[ck].slot.valid := false;
    else
      ch[ck].slot.sent := old.slot.sent + 1;
    endif;
  endif;

  -- upstream takes the slice head
  if up_take then
    upstream(ck, old.sl[0]);
    for k: slice_t do
      if k < SLICE - 1 then ch[ck].sl[k] := ch[ck].sl[k + 1]; endif;
    end;
    undefine ch[ck].sl[SLICE - 1];
    ch[ck].sl_count := ch[ck].sl_count - 1;
  endif;

  -- parked request moves in when its queue has room this cycle
  entering := false;
  if old.skid.valid then
    p := old.skid.part;
    if old.q[p].count < DEPTH | freed = p then
      entering := true;
      enter_part := p;
      enter_full := old.q[p].count = DEPTH;
      enter_slot := tail(ch[ck].q[p]);
      enqueue(ck, p, old.skid.tag, old.skid.burst);
      undefine ch[ck].skid;
      ch[ck].skid.valid := false;
    endif;
  endif;

  -- acceptance
  if choice != 0 then
    p := (choice - 1) / (2 * NID);
    tag.id := ((choice - 1) / 2) % NID;
    tag.idx := old.next_idx[tag.id];
    burst := (choice - 1) % 2 = 1;
    ch[ck].next_idx[tag.id] := ch[ck].next_idx[tag.id] + 1;
    ch[ck].sent := ch[ck].sent + 1;
    room := old.q[p].count < DEPTH | freed = p;
    if CREDIT_MASTER then
      assert room "a master holding a credit had its request parked";
      ch[ck].credits[p] := ch[ck].credits[p] - 1;
    endif;
    if room then
      assert !entering "two requests enter the queues in one cycle";
      entering := true;
      enter_part := p;
      enter_full := old.q[p].count = DEPTH;
      enter_slot := tail(ch[ck].q[p]);
      enqueue(ck, p, tag, burst);
    else
      ch[ck].skid.valid := true;
      ch[ck].skid.part := p;
      ch[ck].skid.tag := tag;
      ch[ck].skid.burst := burst;
    endif;

    -- beats the master still owes
    if write then
      n := burst ? BURST_BEATS : 1;
      if oldw.ahead then
        n := n - 1;
        ws.ahead := false;
        if ws.early.valid & ws.early.beat.ahead then
          ws.early.beat.ahead := false;
          ws.early.beat.tag := tag;
        endif;
      endif;
      if n > 0 then
        ws.mw[ws.mw_count].tag := tag;
        ws.mw[ws.mw_count].beats := n;
        ws.mw_count := ws.mw_count + 1;
      endif;
    endif;
  endif;

  if write then
    early := ws.early;

    -- master's W beat
    if wbeat then
      assert !(oldw.early.valid & oldw.fifo_count = 0)
        "W beat taken while the early register is full and no write waits";
      if ws.mw_count > 0 then
        b.ahead := false;
        b.tag := ws.mw[0].tag;
        ws.mw[0].beats := ws.mw[0].beats - 1;
        if ws.mw[0].beats = 0 then
          for k: ctl_t do
            if k < NREQ - 1 then ws.mw[k] := ws.mw[k + 1]; endif;
          end;
          undefine ws.mw[NREQ - 1];
          ws.mw_count := ws.mw_count - 1;
        endif;
      else
        undefine b;
        b.ahead := true;
        ws.ahead := true;
      endif;
    endif;

    -- last cycle's delayed beat
    if early.valid & early.delayed then
      store_delayed();
    endif;

    -- oldest waiting, entering or early
    if wbeat then
      if ws.fifo_count > 0 then
        f := oldw.fifo[0];
        take_beat(f.part, f.slot, b, false);
        if ch[ck].q[f.part].e[f.slot].beats = 0 then
          for k: fifo_t do
            if k < PARTS * DEPTH - 1 then ws.fifo[k] := ws.fifo[k + 1]; endif;
          end;
          undefine ws.fifo[PARTS * DEPTH - 1];
          ws.fifo_count := ws.fifo_count - 1;
        endif;
      elsif entering then
        take_beat(enter_part, enter_slot, b, enter_full);
      else
        ws.early.valid := true;
        ws.early.delayed := false;
        ws.early.beat := b;
      endif;
    endif;

    -- early beat to the entering write
    if early.valid & !early.delayed & entering then
      undefine ws.early;
      ws.early.valid := false;
      take_beat(enter_part, enter_slot, early.beat, enter_full);
    endif;

    if entering then
      if ch[ck].q[enter_part].e[enter_slot].beats > 0 then
        ws.fifo[ws.fifo_count].part := enter_part;
        ws.fifo[ws.fifo_count].slot := enter_slot;
        ws.fifo_count := ws.fifo_count + 1;
      endif;
    endif;
  endif;

  -- registered readies
  ch[ck].ready := !ch[ck].skid.valid;
  ws.wready := !ws.early.valid | ws.fifo_count > 0 & !ws.early.delayed;
  ch[ck].take_err := ch[ck].slot.valid & ch[ck].sl_count < SLICE
    & (!RULE_SLOT_WAITS | ch[ck].pending[ch[ck].slot.tag.id] = 0);
  ch[ck].take_ctl := ch[ck].sl_count < SLICE & !ch[ck].take_err;
end;

-- choices of one cycle that are possible from the registered state
function allowed(ck: chan_t; budget: reqn_t; choice: choice_t; wbeat: boolean; grant: partn_t;
                 ctl_take: boolean; wtake: boolean; answer: idn_t; up_take: boolean): boolean;
var p: part_t; n: reqn_t;
begin
  if choice != 0 then
    if !ch[ck].ready | ch[ck].sent = budget then return false; endif;
    p := (choice - 1) / (2 * NID);
    if CREDIT_MASTER & ch[ck].credits[p] = 0 then return false; endif;
  endif;
  if wbeat then
    if ck != WRITE | !ws.wready then return false; endif;
    if ws.mw_count = 0 then
      if choice = 0 then
        if ws.ahead | ch[ck].sent = budget then return false; endif;
      elsif ws.ahead & (choice - 1) % 2 = 0 then
        return false;
      endif;
    endif;
  endif;
  if ctl_take & ch[ck].oq_count = 0 then return false; endif;
  if wtake then
    if ck != WRITE | ws.wq_count = 0 then return false; endif;
    if !exists k: ctl_t do k < ch[ck].ctl_count & !ch[ck].ctl[k].has_data end then return false; endif;
  endif;
  if answer != NID then
    if !ch[ck].take_ctl then return false; endif;
    n := oldest_of_id(ck, answer);
    if n = NREQ then return false; endif;
    if !ch[ck].ctl[n].has_data then return false; endif;
  endif;
  if up_take & ch[ck].sl_count = 0 then return false; endif;
  if grant != PARTS then
    if !eligible(ck, grant) then return false; endif;
  endif;
  return true;
end;

ruleset choice: choice_t; grant: partn_t; ctl_take: boolean; answer: idn_t;
        up_take: boolean do
  rule "read cycle"
    allowed(READ, NREAD, choice, false, grant, ctl_take, false, answer, up_take)
    & !quiescent()
  ==>
  begin
    cycle(READ, choice, false, grant, ctl_take, false, answer, up_take);
  end;
end;

ruleset choice: choice_t; wbeat: boolean; grant: partn_t; ctl_take: boolean;
        wtake: boolean; answer: idn_t; up_take: boolean do
  rule "write cycle"
    allowed(WRITE, NWRITE, choice, wbeat, grant, ctl_take, wtake, answer, up_take)
    & !quiescent()
  ==>
  begin
    cycle(WRITE, choice, wbeat, grant, ctl_take, wtake, answer, up_take);
  end;
end;

-- keeps a finished run from counting as a deadlock
rule "idle at quiescence"
  quiescent()
==>
begin
  parity := !parity;
end;

procedure reset_chan(ck: chan_t);
begin
  undefine ch[ck];
  for p: part_t do
    ch[ck].q[p].head := 0;
    ch[ck].q[p].count := 0;
    for s: slot_t do ch[ck].q[p].e[s].valid := false; end;
    if CREDIT_MASTER then
      ch[ck].credits[p] := DEPTH;
      ch[ck].pulse[p] := false;
    endif;
  end;
  ch[ck].skid.valid := false;
  ch[ck].ready := true;
  ch[ck].slot.valid := false;
  for i: id_t do
    ch[ck].pending[i] := 0;
    ch[ck].next_idx[i] := 0;
    ch[ck].answered[i] := 0;
  end;
  ch[ck].oq_count := 0;
  ch[ck].ctl_count := 0;
  ch[ck].sl_count := 0;
  ch[ck].take_ctl := true;
  ch[ck].take_err := false;
  ch[ck].sent := 0;
  ch[ck].open := false;
end;

startstate
begin
  reset_chan(READ);
  reset_chan(WRITE);
  undefine ws;
  ws.fifo_count := 0;
  ws.wready := true;
  ws.early.valid := false;
  ws.ahead := false;
  ws.mw_count := 0;
  ws.wq_count := 0;
  parity := false;
end;

-- checks

invariant "every accepted request is answered once the regulator is empty"
  forall i: id_t do
    (empty_chan(READ) -> ch[READ].answered[i] = ch[READ].next_idx[i])
    & (empty_chan(WRITE) & ws.fifo_count = 0 & ws.wq_count = 0
       -> ch[WRITE].answered[i] = ch[WRITE].next_idx[i])
  end;

invariant "outstanding counts match the requests between issue and response"
  forall i: id_t do
    forall ck: chan_t do ch[ck].pending[i] = held_downstream(ck, i) end
  end;

invariant "W output queue holds one beat for every issued write without data"
  ws.wq_count = ch[WRITE].oq_count + (NREQ - data_count(WRITE));
