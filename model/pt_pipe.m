-- Slice pipeline, cycle level

const
  NUM_MSHR : 2;
  NUM_SLOTS : 2;
  HOME_WAYS : 2;
  MAX_VER : 2;
  WRITE_BUDGET : 2;
  MASK_WRITES : 1;
  REPLAY_DEPTH : 2;
  TARGETS : 2;
  SERIAL : true;

  -- Rules under test (each one set to false reproduces its counterexample)
  FIX_DR1_LINE : true;
  FIX_DR1_VICTIM : true;
  FIX_REJECT_INVALID : true;
  FIX_PROBE_HELD : true;
  FIX_REPLAY_CREDIT : true;

  -- A request that hits goes ahead of an older pass to its line, unless that pass replayed
  HIT_BYPASS : true;
  -- The bypass also taken past an older pass whose victim is the line (must fail)
  BYPASS_VICTIM : false;

type
  line_t : 0..1;
  ver_t : 0..MAX_VER;
  mshr_t : 0..NUM_MSHR-1;
  mshr_opt_t : 0..NUM_MSHR;
  slot_t : 0..NUM_SLOTS-1;
  slot_opt_t : 0..NUM_SLOTS;
  way_t : 0..HOME_WAYS-1;
  stage_t : 1..3;

  kind_t : enum { K_READ, K_WRITE };

  slot_state_t : enum { S_IDLE, S_PRESENT, S_PIPE, S_REPLAY, S_WAIT };

  slot_rec : record
    st : slot_state_t;
    kind : kind_t;
    line : line_t;
    acc : ver_t;
  end;

  mshr_state_t : enum { M_FREE, M_PROBING, M_WAIT_FILL, M_SELECT, M_INSTALL,
                        M_DISCARD };

  mshr_rec : record
    st : mshr_state_t;
    busy : boolean;
    line : line_t;
    targets : array [slot_t] of boolean;
    data : ver_t;
    have : boolean;
    dirty : boolean;
    rd_out : boolean;
    filled : boolean;
    fwd : boolean;
    way : way_t;
    victim_valid : boolean;
    victim : line_t;
  end;

  pass_kind_t : enum { P_REQ, P_SEL, P_INS, P_PRB, P_RSEL, P_RINS, P_DEV };

  pass_rec : record
    valid : boolean;
    kind : pass_kind_t;
    slot : slot_t;
    m : mshr_t;
    line : line_t;
    -- P1 results
    hit : boolean;
    way : way_t;
    cam_mshr : mshr_opt_t;
    cam_other : boolean;
    conflict : boolean;
    line_dep : boolean;
    older_replayed : boolean;
    old_valid : boolean;
    old_line : line_t;
    rejected : boolean;
    tv : array [way_t] of boolean;
    tl : array [way_t] of line_t;
    -- P2 results
    noway : boolean;
    victim_valid : boolean;
    victim : line_t;
  end;

  tag_rec : record
    valid : boolean;
    line : line_t;
  end;

  retq_state_t : enum { Q_FREE, Q_SELECT, Q_INSTALL };

  retq_rec : record
    st : retq_state_t;
    busy : boolean;
    line : line_t;
    dirty : boolean;
    data : ver_t;
    victim_held : boolean;
  end;

  wb_rec : record
    valid : boolean;
    line : line_t;
    data : ver_t;
  end;

var
  draining : boolean;
  mask_writes : 0..MASK_WRITES;
  dev_pending : boolean;
  slot : array [slot_t] of slot_rec;
  inq : slot_opt_t;
  replay : array [0..REPLAY_DEPTH-1] of slot_t;
  replay_busy : array [0..REPLAY_DEPTH-1] of boolean;
  replay_count : 0..REPLAY_DEPTH;
  mshr : array [mshr_t] of mshr_rec;
  pipe : array [stage_t] of pass_rec;
  tag_h : array [way_t] of tag_rec;
  data_h : array [way_t] of ver_t;
  dirty_h : array [way_t] of boolean;
  home_mask : array [way_t] of boolean;
  tag_d : tag_rec;
  data_d : ver_t;
  dirty_d : boolean;
  sct_valid : boolean;
  sct_count : 0..3;
  retq : retq_rec;
  wbb : wb_rec;
  wbb_resv : boolean;
  dram : array [line_t] of ver_t;
  cur : array [line_t] of ver_t;

-- Reads and writes against the committed history

procedure answer(s : slot_t; d : ver_t);
begin
  assert slot[s].st != S_IDLE & slot[s].kind = K_READ "read answered twice";
  assert d >= slot[s].acc & d <= cur[slot[s].line] "read returned stale data";
  undefine slot[s];
  slot[s].st := S_IDLE;
end;

function commit(s : slot_t) : ver_t;
var l : line_t;
begin
  assert slot[s].st != S_IDLE & slot[s].kind = K_WRITE "write committed twice";
  l := slot[s].line;
  assert cur[l] < MAX_VER "write budget";
  cur[l] := cur[l] + 1;
  undefine slot[s];
  slot[s].st := S_IDLE;
  return cur[l];
end;

function writes_used() : 0..2 * MAX_VER + NUM_SLOTS;
var n : 0..2 * MAX_VER + NUM_SLOTS;
begin
  n := 0;
  for l : line_t do n := n + cur[l]; end;
  for s : slot_t do
    if slot[s].st != S_IDLE & slot[s].kind = K_WRITE then n := n + 1; endif;
  end;
  return n;
end;

-- MSHR view (registered)

function mshr_in_cam(m : mshr_t) : boolean;
begin
  return mshr[m].st != M_FREE & mshr[m].st != M_DISCARD;
end;

function live_mshr(l : line_t) : mshr_opt_t;
begin
  for m : mshr_t do
    if mshr_in_cam(m) & mshr[m].line = l then return m; endif;
  end;
  return NUM_MSHR;
end;

function reserved_by_other(w : way_t; m : mshr_t) : boolean;
begin
  return exists o : mshr_t do o != m & mshr[o].st = M_INSTALL & mshr[o].way = w end;
end;

procedure free_entry(m : mshr_t);
begin
  undefine mshr[m];
  mshr[m].st := M_FREE;
  mshr[m].busy := false;
end;

-- Fill merged or line complete: answer every target and go on to allocation
procedure complete(m : mshr_t);
begin
  for s : slot_t do
    if mshr[m].targets[s] then
      answer(s, mshr[m].data);
      mshr[m].targets[s] := false;
    endif;
  end;
  mshr[m].st := M_SELECT;
end;

-- Hazard CAM, other than the MSHR lines

function cam_other(l : line_t) : boolean;
begin
  for m : mshr_t do
    if mshr[m].st = M_INSTALL & mshr[m].victim_valid & mshr[m].victim = l then
      return true;
    endif;
  end;
  if wbb.valid & wbb.line = l then return true; endif;
  if retq.st != Q_FREE & retq.line = l then return true; endif;
  if retq.st = Q_INSTALL & retq.victim_held & tag_d.valid & tag_d.line = l then
    return true;
  endif;
  return false;
end;

function replay_has_line(l : line_t) : boolean;
begin
  for i : 0..REPLAY_DEPTH-1 do
    if i < replay_count then
      if slot[replay[i]].line = l then return true; endif;
    endif;
  end;
  return false;
end;

-- Lines a pass in flight works on, for the comparison with younger passes
function pass_line(p : pass_rec; l : line_t) : boolean;
begin
  return FIX_DR1_LINE & p.valid & p.kind != P_DEV & p.line = l;
end;

-- Victims a pass in flight has chosen or displaces
function pass_victim(p : pass_rec; l : line_t) : boolean;
begin
  if !p.valid | !FIX_DR1_VICTIM then return false; endif;
  switch p.kind
  case P_SEL, P_RSEL:
    return p.victim_valid & p.victim = l;
  case P_INS, P_RINS, P_DEV:
    return p.old_valid & p.old_line = l;
  else
    return false;
  endswitch;
end;

function pass_touches(p : pass_rec; l : line_t) : boolean;
begin
  return pass_line(p, l) | pass_victim(p, l);
end;

-- Compares a pass with an older one; a request may go ahead of the older pass if it hits
procedure compare_older(var young : pass_rec; old : pass_rec);
var l : line_t;
begin
  l := young.line;
  if young.kind = P_REQ & HIT_BYPASS then
    if pass_line(old, l) | (BYPASS_VICTIM & pass_victim(old, l)) then young.line_dep := true; endif;
    if !BYPASS_VICTIM & pass_victim(old, l) then young.conflict := true; endif;
  elsif pass_touches(old, l) then
    young.conflict := true;
  endif;
end;

-- Requests that may still need a replay-queue entry
function replay_credits_used() : 0..REPLAY_DEPTH + 3;
var n : 0..REPLAY_DEPTH + 3;
begin
  n := replay_count;
  for st : stage_t do
    if pipe[st].valid & pipe[st].kind = P_REQ & slot[pipe[st].slot].st = S_PIPE then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- P1: tag read or write, CAM search, comparison with older passes in P2 and P3

procedure stage1();
var l : line_t; w : way_t;
begin
  if !pipe[1].valid then return; endif;
  l := pipe[1].line;
  compare_older(pipe[1], pipe[2]);
  compare_older(pipe[1], pipe[3]);
  switch pipe[1].kind
  case P_REQ:
    pipe[1].hit := false;
    for v : way_t do
      if tag_h[v].valid & tag_h[v].line = l then pipe[1].hit := true; pipe[1].way := v; endif;
    end;
    pipe[1].cam_mshr := live_mshr(l);
    pipe[1].cam_other := cam_other(l)
      | (slot[pipe[1].slot].st = S_PIPE & replay_has_line(l));
  case P_SEL:
    for v : way_t do
      pipe[1].tv[v] := tag_h[v].valid;
      if tag_h[v].valid then pipe[1].tl[v] := tag_h[v].line; endif;
    end;
  case P_INS:
    w := pipe[1].way;
    pipe[1].old_valid := tag_h[w].valid;
    if tag_h[w].valid then pipe[1].old_line := tag_h[w].line; endif;
    if !home_mask[w] then
      pipe[1].rejected := true;
      if FIX_REJECT_INVALID then
        undefine tag_h[w];
        tag_h[w].valid := false;
      endif;
    else
      pipe[1].rejected := false;
      tag_h[w].valid := true;
      tag_h[w].line := l;
    endif;
  case P_PRB:
    pipe[1].hit := tag_d.valid & tag_d.line = l;
  case P_RSEL:
    pipe[1].old_valid := tag_d.valid;
    if tag_d.valid then pipe[1].old_line := tag_d.line; endif;
  case P_RINS:
    pipe[1].old_valid := tag_d.valid;
    if tag_d.valid then pipe[1].old_line := tag_d.line; endif;
    tag_d.valid := true;
    tag_d.line := l;
  case P_DEV:
    pipe[1].old_valid := tag_d.valid;
    if tag_d.valid then pipe[1].old_line := tag_d.line; endif;
    undefine tag_d;
    tag_d.valid := false;
  endswitch;
end;

-- P2: victim selection, comparison with the older pass in P3

procedure stage2();
var l : line_t; found : boolean; m : mshr_t;
begin
  if !pipe[2].valid then return; endif;
  l := pipe[2].line;
  compare_older(pipe[2], pipe[3]);
  switch pipe[2].kind
  case P_SEL:
    m := pipe[2].m;
    found := false;
    -- Invalid candidates first, lowest way first
    for w : way_t do
      if !found & home_mask[w] & !reserved_by_other(w, m) & !pipe[2].tv[w] then
        found := true;
        pipe[2].way := w;
      endif;
    end;
    for w : way_t do
      if !found & home_mask[w] & !reserved_by_other(w, m) then
        found := true;
        pipe[2].way := w;
      endif;
    end;
    pipe[2].noway := !found;
    pipe[2].victim_valid := false;
    if found then
      if pipe[2].tv[pipe[2].way] then
        pipe[2].victim_valid := true;
        pipe[2].victim := pipe[2].tl[pipe[2].way];
      endif;
      -- Victim compare with an older select or install in P3
      if FIX_DR1_VICTIM & pipe[3].valid & (pipe[3].kind = P_SEL | pipe[3].kind = P_INS)
         & !pipe[3].noway & pipe[3].way = pipe[2].way then
        pipe[2].conflict := true;
      endif;
      if pipe[2].victim_valid & pass_touches(pipe[3], pipe[2].victim) then
        pipe[2].conflict := true;
      endif;
    endif;
  case P_RSEL:
    pipe[2].victim_valid := pipe[2].old_valid;
    if pipe[2].old_valid then
      pipe[2].victim := pipe[2].old_line;
      if pass_touches(pipe[3], pipe[2].victim) then pipe[2].conflict := true; endif;
    endif;
  else
  endswitch;
end;

-- Evict a retained line read out of the destination: forward, write back or drop
procedure evict_retained(l : line_t; d : ver_t; dirty : boolean);
var m : mshr_opt_t;
begin
  m := live_mshr(l);
  if m != NUM_MSHR then
    if !(mshr[m].st = M_PROBING | mshr[m].st = M_WAIT_FILL) then
      error "forwarded victim that the MSHR does not expect";
    endif;
    if !mshr[m].have then mshr[m].data := d; endif;
    mshr[m].have := true;
    mshr[m].fwd := true;
    if dirty then mshr[m].dirty := true; endif;
  elsif dirty then
    assert !wbb.valid "write-back buffer overflow";
    wbb.valid := true;
    wbb.line := l;
    wbb.data := d;
  endif;
end;

procedure enqueue_replay(s : slot_t);
begin
  assert replay_count < REPLAY_DEPTH "replay queue overflow";
  replay[replay_count] := s;
  replay_busy[replay_count] := false;
  replay_count := replay_count + 1;
  slot[s].st := S_REPLAY;
end;

procedure dequeue_replay(s : slot_t);
var found : boolean;
begin
  found := false;
  for i : 0..REPLAY_DEPTH-1 do
    if i < replay_count & !found then
      if replay[i] = s then found := true; endif;
    endif;
    if found & i + 1 < replay_count then
      replay[i] := replay[i + 1];
      replay_busy[i] := replay_busy[i + 1];
    endif;
  end;
  if found then
    replay_count := replay_count - 1;
    undefine replay[replay_count];
    replay_busy[replay_count] := false;
  endif;
end;

function target_count(m : mshr_t) : 0..NUM_SLOTS;
var n : 0..NUM_SLOTS;
begin
  n := 0;
  for t : slot_t do
    if mshr[m].targets[t] then n := n + 1; endif;
  end;
  return n;
end;

-- Request pass at P3; returns true to replay
function decide_request(s : slot_t) : boolean;
var l : line_t; m : mshr_opt_t; w : way_t; k : kind_t; f : mshr_opt_t;
begin
  l := pipe[3].line;
  k := slot[s].kind;
  if pipe[3].conflict | pipe[3].cam_other then return true; endif;
  if pipe[3].line_dep & (!pipe[3].hit | pipe[3].older_replayed) then return true; endif;
  m := pipe[3].cam_mshr;
  if m != NUM_MSHR then
    -- A matched MSHR that was freed since P1 sends the request back to replay
    if !(mshr_in_cam(m) & mshr[m].line = l) then return true; endif;
    if mshr[m].st != M_WAIT_FILL then return true; endif;
    if k = K_READ then
      if target_count(m) >= TARGETS then return true; endif;
      mshr[m].targets[s] := true;
      slot[s].st := S_WAIT;
    else
      mshr[m].data := commit(s);
      mshr[m].have := true;
      mshr[m].dirty := true;
    endif;
    return false;
  endif;
  if pipe[3].hit then
    w := pipe[3].way;
    if k = K_READ then
      answer(s, data_h[w]);
    else
      data_h[w] := commit(s);
      dirty_h[w] := true;
    endif;
    return false;
  endif;

  -- Miss: allocate
  f := NUM_MSHR;
  for x : mshr_t do
    if f = NUM_MSHR & mshr[x].st = M_FREE then f := x; endif;
  end;
  if f = NUM_MSHR then return true; endif;
  undefine mshr[f];
  mshr[f].busy := false;
  mshr[f].line := l;
  for t : slot_t do mshr[f].targets[t] := false; end;
  mshr[f].have := false;
  mshr[f].dirty := false;
  mshr[f].rd_out := false;
  mshr[f].filled := false;
  mshr[f].fwd := false;
  mshr[f].victim_valid := false;
  if k = K_READ then
    mshr[f].targets[s] := true;
    slot[s].st := S_WAIT;
  else
    mshr[f].data := commit(s);
    mshr[f].have := true;
    mshr[f].dirty := true;
  endif;
  if sct_valid then
    mshr[f].st := M_PROBING;
    if !SERIAL & !mshr[f].have then mshr[f].rd_out := true; endif;
  elsif mshr[f].have then
    mshr[f].st := M_SELECT;
  else
    mshr[f].st := M_WAIT_FILL;
    mshr[f].rd_out := true;
  endif;
  return false;
end;

-- A request that replays holds back the younger requests of its line
procedure mark_replayed(l : line_t);
begin
  for st : 1..2 do
    if pipe[st].valid & pipe[st].kind = P_REQ & pipe[st].line = l then
      pipe[st].older_replayed := true;
    endif;
  end;
end;

-- P3: decision, state, data and SCT writes, MSHR commands

procedure stage3();
var l : line_t; m : mshr_t; w : way_t; s : slot_t; hit : boolean;
begin
  if !pipe[3].valid then return; endif;
  l := pipe[3].line;
  switch pipe[3].kind
  case P_REQ:
    s := pipe[3].slot;
    if slot[s].st = S_REPLAY then
      if decide_request(s) then
        mark_replayed(l);
        slot[s].st := S_REPLAY;
        for i : 0..REPLAY_DEPTH-1 do
          if i < replay_count then
            if replay[i] = s then replay_busy[i] := false; endif;
          endif;
        end;
      else
        dequeue_replay(s);
      endif;
    else
      if decide_request(s) then
        mark_replayed(l);
        enqueue_replay(s);
      endif;
    endif;

  case P_SEL:
    m := pipe[3].m;
    mshr[m].busy := false;
    if pipe[3].conflict then
      -- retry
    elsif pipe[3].noway then
      if mshr[m].dirty then
        if !wbb.valid & !wbb_resv then
          wbb.valid := true;
          wbb.line := mshr[m].line;
          wbb.data := mshr[m].data;
          free_entry(m);
        endif;
      else
        free_entry(m);
      endif;
    else
      w := pipe[3].way;
      if pipe[3].victim_valid & retq.st = Q_FREE then
        retq.st := Q_SELECT;
        retq.busy := false;
        retq.line := pipe[3].victim;
        retq.dirty := dirty_h[w];
        retq.data := data_h[w];
        retq.victim_held := false;
        if !sct_valid then sct_valid := true; sct_count := 0; endif;
        sct_count := sct_count + 1;
        mshr[m].way := w;
        mshr[m].victim_valid := true;
        mshr[m].victim := pipe[3].victim;
        mshr[m].st := M_INSTALL;
      elsif pipe[3].victim_valid & dirty_h[w] then
        if !wbb.valid & !wbb_resv then
          wbb.valid := true;
          wbb.line := pipe[3].victim;
          wbb.data := data_h[w];
          mshr[m].way := w;
          mshr[m].victim_valid := true;
          mshr[m].victim := pipe[3].victim;
          mshr[m].st := M_INSTALL;
        endif;
      else
        mshr[m].way := w;
        mshr[m].victim_valid := pipe[3].victim_valid;
        if pipe[3].victim_valid then mshr[m].victim := pipe[3].victim; endif;
        mshr[m].st := M_INSTALL;
      endif;
    endif;

  case P_INS:
    m := pipe[3].m;
    mshr[m].busy := false;
    w := pipe[3].way;
    if pipe[3].rejected then
      mshr[m].victim_valid := false;
      undefine mshr[m].victim;
      undefine mshr[m].way;
      mshr[m].st := M_SELECT;
    else
      data_h[w] := mshr[m].data;
      dirty_h[w] := mshr[m].dirty;
      assert !mshr[m].rd_out "install with its memory read outstanding";
      free_entry(m);
    endif;

  case P_PRB:
    m := pipe[3].m;
    mshr[m].busy := false;
    hit := pipe[3].hit & sct_valid;
    if FIX_PROBE_HELD & retq.st = Q_INSTALL & retq.victim_held then hit := false; endif;
    if hit then
      for t : slot_t do
        if mshr[m].targets[t] then answer(t, data_d); endif;
      end;
      if mshr[m].have & !mshr[m].fwd then
        data_d := mshr[m].data;
        dirty_d := true;
      endif;
      if mshr[m].rd_out then
        mshr[m].st := M_DISCARD;
      else
        free_entry(m);
      endif;
    elsif (mshr[m].have | mshr[m].filled) & !mshr[m].rd_out then
      complete(m);
    else
      if SERIAL & !mshr[m].have then mshr[m].rd_out := true; endif;
      mshr[m].st := M_WAIT_FILL;
    endif;

  case P_RSEL:
    retq.busy := false;
    if pipe[3].victim_valid then
      if pipe[3].conflict
         | (dirty_d & (wbb.valid | wbb_resv) & live_mshr(pipe[3].victim) = NUM_MSHR) then
        -- retry: no room for the dirty victim
      else
        evict_retained(pipe[3].victim, data_d, dirty_d);
        retq.victim_held := true;
        retq.st := Q_INSTALL;
      endif;
    else
      retq.victim_held := false;
      retq.st := Q_INSTALL;
    endif;

  case P_RINS:
    if pipe[3].old_valid then sct_count := sct_count - 1; endif;
    data_d := retq.data;
    dirty_d := retq.dirty;
    undefine retq;
    retq.st := Q_FREE;
    retq.busy := false;

  case P_DEV:
    if pipe[3].old_valid then
      evict_retained(pipe[3].old_line, data_d, dirty_d);
      sct_count := sct_count - 1;
      if sct_count = 0 then sct_valid := false; endif;
    endif;
    wbb_resv := false;
  endswitch;
end;

-- P0: arbitration, highest priority first

procedure stage0(var p : pass_rec);
var done : boolean; s : slot_t;
begin
  undefine p;
  p.valid := false;
  p.hit := false;
  p.cam_mshr := NUM_MSHR;
  p.cam_other := false;
  p.conflict := false;
  p.line_dep := false;
  p.older_replayed := false;
  p.old_valid := false;
  p.rejected := false;
  p.noway := false;
  p.victim_valid := false;
  done := false;

  -- MSHR passes
  for m : mshr_t do
    if !done & !mshr[m].busy & (mshr[m].st = M_SELECT | mshr[m].st = M_INSTALL) then
      done := true;
      mshr[m].busy := true;
      p.valid := true;
      p.m := m;
      p.line := mshr[m].line;
      if mshr[m].st = M_SELECT then
        p.kind := P_SEL;
      else
        p.kind := P_INS;
        p.way := mshr[m].way;
      endif;
    endif;
  end;
  if done then return; endif;

  -- Retention inserts
  if !retq.busy & retq.st != Q_FREE then
    retq.busy := true;
    p.valid := true;
    p.line := retq.line;
    if retq.st = Q_SELECT then p.kind := P_RSEL; else p.kind := P_RINS; endif;
    return;
  endif;

  -- Probes
  for m : mshr_t do
    if !done & !mshr[m].busy & mshr[m].st = M_PROBING then
      done := true;
      mshr[m].busy := true;
      p.valid := true;
      p.kind := P_PRB;
      p.m := m;
      p.line := mshr[m].line;
    endif;
  end;
  if done then return; endif;

  -- Destination's own eviction, holding the WBB entry it may need
  if dev_pending & !wbb.valid & !wbb_resv & !(retq.st = Q_INSTALL) then
    dev_pending := false;
    wbb_resv := true;
    p.valid := true;
    p.kind := P_DEV;
    p.line := 0;
    return;
  endif;

  -- Replay queue, oldest first per line
  for i : 0..REPLAY_DEPTH-1 do
    if !done & i < replay_count then
      if !replay_busy[i]
         & !exists j : 0..REPLAY_DEPTH-1 do j < i & slot[replay[j]].line = slot[replay[i]].line end then
        done := true;
        replay_busy[i] := true;
        p.valid := true;
        p.kind := P_REQ;
        p.slot := replay[i];
        p.line := slot[replay[i]].line;
      endif;
    endif;
  end;
  if done then return; endif;

  -- New request
  if inq != NUM_SLOTS then
    if (FIX_REPLAY_CREDIT & replay_credits_used() < REPLAY_DEPTH)
       | (!FIX_REPLAY_CREDIT & replay_count < REPLAY_DEPTH) then
      s := inq;
      inq := NUM_SLOTS;
      slot[s].st := S_PIPE;
      p.valid := true;
      p.kind := P_REQ;
      p.slot := s;
      p.line := slot[s].line;
    endif;
  endif;
end;

startstate
begin
  draining := false;
  mask_writes := 0;
  dev_pending := false;
  for s : slot_t do undefine slot[s]; slot[s].st := S_IDLE; end;
  inq := NUM_SLOTS;
  undefine replay;
  for i : 0..REPLAY_DEPTH-1 do replay_busy[i] := false; end;
  replay_count := 0;
  for m : mshr_t do undefine mshr[m]; mshr[m].st := M_FREE; mshr[m].busy := false; end;
  for st : stage_t do undefine pipe[st]; pipe[st].valid := false; end;
  for w : way_t do
    undefine tag_h[w];
    tag_h[w].valid := false;
    data_h[w] := 0;
    dirty_h[w] := false;
    home_mask[w] := (w = 0);
  end;
  undefine tag_d;
  tag_d.valid := false;
  data_d := 0;
  dirty_d := false;
  sct_valid := false;
  sct_count := 0;
  undefine retq;
  retq.st := Q_FREE;
  retq.busy := false;
  undefine wbb;
  wbb.valid := false;
  wbb_resv := false;
  for l : line_t do dram[l] := 0; cur[l] := 0; end;
end;

-- One clock cycle

rule "cycle"
  true
==>
var p : pass_rec;
begin
  stage0(p);
  stage1();
  stage2();
  stage3();
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];
  pipe[1] := p;
end;

-- Environment between cycles

ruleset s : slot_t; k : kind_t; l : line_t do
  rule "present request"
    !draining & slot[s].st = S_IDLE & inq = NUM_SLOTS
    & (k = K_READ | writes_used() < WRITE_BUDGET)
  ==>
  begin
    slot[s].st := S_PRESENT;
    slot[s].kind := k;
    slot[s].line := l;
    slot[s].acc := cur[l];
    inq := s;
  end;
end;

ruleset m : mshr_t do
  rule "fill"
    mshr[m].st != M_FREE & mshr[m].rd_out & !(wbb.valid & wbb.line = mshr[m].line)
  ==>
  begin
    mshr[m].rd_out := false;
    switch mshr[m].st
    case M_PROBING:
      assert !SERIAL "fill while probing in serial mode";
      if !mshr[m].have then mshr[m].data := dram[mshr[m].line]; endif;
      mshr[m].filled := true;
    case M_WAIT_FILL:
      if !mshr[m].have then mshr[m].data := dram[mshr[m].line]; endif;
      mshr[m].have := true;
      complete(m);
    case M_DISCARD:
      free_entry(m);
    else
      error "fill that the MSHR does not expect";
    endswitch;
  end;
end;

rule "memory takes write-back"
  wbb.valid
==>
begin
  dram[wbb.line] := wbb.data;
  undefine wbb;
  wbb.valid := false;
end;

ruleset a : boolean; b : boolean do
  rule "mask write"
    !draining & (a | b) & (home_mask[0] != a | home_mask[1] != b) & mask_writes < MASK_WRITES
  ==>
  begin
    mask_writes := mask_writes + 1;
    home_mask[0] := a;
    home_mask[1] := b;
  end;
end;

rule "destination traffic"
  !draining & !dev_pending & tag_d.valid
==>
begin
  dev_pending := true;
end;

-- Invariants

function in_flight(l : line_t) : boolean;
begin
  return exists st : stage_t do
    pipe[st].valid & ((pipe[st].kind != P_DEV & pipe[st].line = l)
      | (pipe[st].old_valid & pipe[st].old_line = l)
      | (pipe[st].kind = P_SEL & pipe[st].victim_valid & pipe[st].victim = l))
  end;
end;

function held(l : line_t) : 0..1;
begin
  if exists m : mshr_t do mshr[m].st = M_INSTALL & mshr[m].victim_valid & mshr[m].victim = l end then
    return 1;
  endif;
  if retq.st = Q_INSTALL & retq.victim_held & tag_d.valid & tag_d.line = l then return 1; endif;
  return 0;
end;

function copies(l : line_t) : 0..4;
var n : 0..4;
begin
  n := 0;
  for w : way_t do
    if tag_h[w].valid & tag_h[w].line = l then n := n + 1; endif;
  end;
  if tag_d.valid & tag_d.line = l then n := n + 1; endif;
  -- The insert writes the tag at P1 and frees the queue entry at P3
  if retq.st != Q_FREE & retq.line = l
     & !exists st : stage_t do pipe[st].valid & pipe[st].kind = P_RINS end then
    n := n + 1;
  endif;
  return n;
end;

invariant "one valid copy per slice"
  forall l : line_t do copies(l) <= 1 + held(l) end;

invariant "one live MSHR per line"
  forall m : mshr_t do forall o : mshr_t do
    (m != o & mshr_in_cam(m) & mshr_in_cam(o)) -> mshr[m].line != mshr[o].line
  end end;

-- A settled copy holds the latest data, unless a probing MSHR holds a newer write
invariant "cached copy holds the latest data"
  (forall w : way_t do
    (tag_h[w].valid & held(tag_h[w].line) = 0 & !in_flight(tag_h[w].line)
     & live_mshr(tag_h[w].line) = NUM_MSHR)
    -> data_h[w] = cur[tag_h[w].line]
  end)
  & ((tag_d.valid & held(tag_d.line) = 0 & !in_flight(tag_d.line)
      & live_mshr(tag_d.line) = NUM_MSHR)
     -> data_d = cur[tag_d.line]);

invariant "SCT count matches retained lines"
  (exists st : stage_t do pipe[st].valid & (pipe[st].kind = P_RINS | pipe[st].kind = P_DEV) end)
  | (sct_count = (tag_d.valid ? 1 : 0) + (retq.st != Q_FREE ? 1 : 0)
     & (tag_d.valid -> sct_valid) & (sct_valid -> sct_count > 0));

invariant "memory holds the latest data of an uncached line"
  forall l : line_t do
    (copies(l) = 0 & !in_flight(l) & live_mshr(l) = NUM_MSHR
     & !exists m : mshr_t do mshr[m].st != M_FREE & mshr[m].line = l end
     & !(wbb.valid & wbb.line = l))
    -> dram[l] = cur[l]
  end;

function quiescent() : boolean;
begin
  return (forall s : slot_t do slot[s].st = S_IDLE end)
    & (forall m : mshr_t do mshr[m].st = M_FREE end)
    & !wbb.valid & retq.st = Q_FREE & !dev_pending
    & (forall st : stage_t do !pipe[st].valid end);
end;

-- Progress: once requests stop, everything drains (a state that can only
-- repeat itself is reported as a deadlock)

rule "stop requests"
  !draining
==>
begin
  draining := true;
end;

rule "resume requests"
  draining & quiescent()
==>
begin
  draining := false;
end;
