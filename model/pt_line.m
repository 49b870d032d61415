-- Slice line protocol

const
  NUM_LINES : 2;
  NUM_MSHR : 2;
  NUM_SLOTS : 3;
  HOME_WAYS : 2;
  MAX_VER : 2;
  WRITE_BUDGET : 2;
  MASK_WRITES : 1;
  NA_WRITES : true;
  TARGETS : 2;
  REPLAY_DEPTH : 2;
  WT_DEPTH : 2;
  SERIAL : true;

  -- Rules under test (each one set to false reproduces its counterexample)
  FIX_DR2 : true;
  FIX_DR3 : true;
  FIX_DR5 : true;
  FIX_DR11 : true;
  FIX_REJECT_INVALID : true;
  FIX_PROBE_HELD : true;
  FIX_NA_PROBE : true;
  FIX_FILL_WAIT : true;

type
  line_t : 0..NUM_LINES-1;
  ver_t : 0..MAX_VER;
  chunk_t : 0..1;
  data_t : array [chunk_t] of ver_t;
  mask_t : array [chunk_t] of boolean;
  mshr_t : 0..NUM_MSHR-1;
  slot_t : 0..NUM_SLOTS-1;
  port_t : 0..1;
  way_t : 0..HOME_WAYS-1;
  rq_t : 0..REPLAY_DEPTH;
  wt_t : 0..WT_DEPTH;
  count_t : 0..3;

  kind_t : enum { K_READ, K_WRITE_LO, K_WRITE_FULL, K_WRITE_NA };

  slot_state_t : enum { S_IDLE, S_REPLAY, S_WAIT };

  slot_rec : record
    st : slot_state_t;
    kind : kind_t;
    line : line_t;
    acc : ver_t;
    age : 0..NUM_SLOTS;
  end;

  mshr_state_t : enum { M_FREE, M_PROBING, M_WAIT_FILL, M_SELECT, M_INSTALL,
                        M_DISCARD, M_TO_WBB };

  mshr_rec : record
    st : mshr_state_t;
    line : line_t;
    noalloc : boolean;
    targets : array [slot_t] of boolean;
    data : data_t;
    mask : mask_t;
    dirty : boolean;
    filled : boolean;
    fwd : boolean;
    way : way_t;
    victim_valid : boolean;
    victim : line_t;
  end;

  mrd_state_t : enum { R_NONE, R_HELD, R_ISSUED, R_RETURNED };

  mrd_rec : record
    st : mrd_state_t;
    data : data_t;
  end;

  way_rec : record
    valid : boolean;
    line : line_t;
    dirty : boolean;
    data : data_t;
  end;

  retq_state_t : enum { Q_FREE, Q_SELECT, Q_INSTALL };

  retq_rec : record
    st : retq_state_t;
    line : line_t;
    dirty : boolean;
    data : data_t;
    victim_held : boolean;
  end;

  wb_rec : record
    valid : boolean;
    line : line_t;
    mask : mask_t;
    data : data_t;
  end;

  wt_rec : record
    valid : boolean;
    issued : boolean;
    line : line_t;
    mask : mask_t;
    data : data_t;
  end;

var
  serial : boolean;
  draining : boolean;
  mask_writes : 0..MASK_WRITES;
  slot : array [slot_t] of slot_rec;
  replay : array [0..REPLAY_DEPTH-1] of slot_t;
  replay_count : rq_t;
  mshr : array [mshr_t] of mshr_rec;
  mrd : array [mshr_t] of mrd_rec;
  home : array [way_t] of way_rec;
  home_mask : array [way_t] of boolean;
  dest : way_rec;
  retq : retq_rec;
  sct_valid : boolean;
  sct_count : count_t;
  wbb : wb_rec;
  wt : array [0..WT_DEPTH-1] of wt_rec;
  dram : array [line_t] of data_t;
  cur : array [line_t] of ver_t;
  hist : array [line_t] of array [ver_t] of data_t;

-- Request slots and their ports

function port_of(s : slot_t) : port_t;
begin
  if s = NUM_SLOTS - 1 then return 1; else return 0; endif;
end;

function is_write(k : kind_t) : boolean;
begin
  return k != K_READ;
end;

function outstanding(p : port_t) : 0..NUM_SLOTS;
var n : 0..NUM_SLOTS;
begin
  n := 0;
  for s : slot_t do
    if port_of(s) = p & slot[s].st != S_IDLE then n := n + 1; endif;
  end;
  return n;
end;

function pending_writes(l : line_t) : 0..NUM_SLOTS;
var n : 0..NUM_SLOTS;
begin
  n := 0;
  for s : slot_t do
    if slot[s].st = S_REPLAY & slot[s].line = l & is_write(slot[s].kind) then
      n := n + 1;
    endif;
  end;
  return n;
end;

function writes_used() : 0..NUM_LINES * MAX_VER + NUM_SLOTS;
var n : 0..NUM_LINES * MAX_VER + NUM_SLOTS;
begin
  n := 0;
  for l : line_t do n := n + cur[l] + pending_writes(l); end;
  return n;
end;

-- Check that no older write of the same port to the line is still pending
procedure check_order(s : slot_t);
begin
  for o : slot_t do
    if o != s & slot[o].st != S_IDLE & port_of(o) = port_of(s)
       & slot[o].line = slot[s].line & slot[o].age < slot[s].age
       & is_write(slot[o].kind) then
      error "same-port request performed ahead of an older write to its line";
    endif;
  end;
end;

procedure retire(s : slot_t);
var p : port_t;
begin
  p := port_of(s);
  for o : slot_t do
    if o != s & slot[o].st != S_IDLE & port_of(o) = p & slot[o].age > slot[s].age then
      slot[o].age := slot[o].age - 1;
    endif;
  end;
  undefine slot[s];
  slot[s].st := S_IDLE;
end;

-- Answer a read and check its data against every value the line held
-- between the read's acceptance and now
procedure answer(s : slot_t; d : data_t);
var ok : boolean;
begin
  assert slot[s].st != S_IDLE & slot[s].kind = K_READ "read answered twice";
  check_order(s);
  ok := false;
  for v : ver_t do
    if v >= slot[s].acc & v <= cur[slot[s].line] then
      if hist[slot[s].line][v][0] = d[0] & hist[slot[s].line][v][1] = d[1] then
        ok := true;
      endif;
    endif;
  end;
  assert ok "read returned data older than its acceptance";
  retire(s);
end;

-- Commit a write: a new version of the line, written into d under the mask
procedure commit(s : slot_t; var d : data_t; var m : mask_t);
var l : line_t; v : ver_t;
begin
  assert slot[s].st != S_IDLE & is_write(slot[s].kind) "write committed twice";
  check_order(s);
  l := slot[s].line;
  assert cur[l] < MAX_VER "write budget";
  v := cur[l] + 1;
  hist[l][v] := hist[l][cur[l]];
  hist[l][v][0] := v;
  d[0] := v;
  m[0] := true;
  if slot[s].kind = K_WRITE_FULL then
    hist[l][v][1] := v;
    d[1] := v;
    m[1] := true;
  endif;
  cur[l] := v;
  retire(s);
end;

function full_write(k : kind_t) : boolean;
begin
  return k = K_WRITE_FULL;
end;

-- Hazard CAM

function mshr_in_cam(m : mshr_t) : boolean;
begin
  switch mshr[m].st
  case M_FREE, M_DISCARD: return false;
  case M_PROBING: return FIX_DR2;
  else return true;
  endswitch;
end;

function cam_hit(l : line_t) : boolean;
begin
  for m : mshr_t do
    if mshr_in_cam(m) & mshr[m].line = l then return true; endif;
    if mshr[m].st = M_INSTALL & mshr[m].victim_valid & mshr[m].victim = l then
      return true;
    endif;
  end;
  if wbb.valid & wbb.line = l then return true; endif;
  if retq.st != Q_FREE & retq.line = l then return true; endif;
  if retq.st = Q_INSTALL & retq.victim_held & dest.line = l then return true; endif;
  return false;
end;

function live_mshr(l : line_t) : 0..NUM_MSHR;
begin
  for m : mshr_t do
    if mshr_in_cam(m) & mshr[m].line = l then return m; endif;
  end;
  return NUM_MSHR;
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

function free_mshr() : 0..NUM_MSHR;
begin
  for m : mshr_t do
    if mshr[m].st = M_FREE then return m; endif;
  end;
  return NUM_MSHR;
end;

procedure free_entry(m : mshr_t);
begin
  undefine mshr[m];
  mshr[m].st := M_FREE;
end;

procedure issue_read(m : mshr_t);
begin
  assert mrd[m].st = R_NONE "memory read issued twice";
  mrd[m].st := R_HELD;
end;

-- Fill merged (or line complete): answer every target, then allocate or write back
procedure complete(m : mshr_t);
begin
  for s : slot_t do
    if mshr[m].targets[s] then
      answer(s, mshr[m].data);
      mshr[m].targets[s] := false;
    endif;
  end;
  if mshr[m].noalloc then
    if mshr[m].dirty then
      mshr[m].mask[0] := true;
      mshr[m].mask[1] := true;
      mshr[m].st := M_TO_WBB;
    else
      free_entry(m);
    endif;
  else
    mshr[m].st := M_SELECT;
  endif;
end;

function line_complete(m : mshr_t) : boolean;
begin
  return (mshr[m].mask[0] & mshr[m].mask[1]) | mshr[m].fwd;
end;

-- Merge forwarded or memory data under the bytes not yet written
procedure merge_under(m : mshr_t; d : data_t);
begin
  for c : chunk_t do
    if !mshr[m].mask[c] then mshr[m].data[c] := d[c]; endif;
  end;
end;

function target_count(m : mshr_t) : 0..NUM_SLOTS;
var n : 0..NUM_SLOTS;
begin
  n := 0;
  for s : slot_t do
    if mshr[m].targets[s] then n := n + 1; endif;
  end;
  return n;
end;

-- Request lookup in the home set; returns true when the request must replay
function lookup(s : slot_t) : boolean;
var l : line_t; k : kind_t; m : 0..NUM_MSHR; d : data_t; mk : mask_t;
begin
  l := slot[s].line;
  k := slot[s].kind;

  -- CAM
  if cam_hit(l) then
    m := live_mshr(l);
    if m = NUM_MSHR then return true; endif;
    if mshr[m].st != M_WAIT_FILL then return true; endif;
    if k = K_READ then
      if target_count(m) >= TARGETS then
        return true;
      endif;
      mshr[m].targets[s] := true;
      slot[s].st := S_WAIT;
      return false;
    endif;
    d := mshr[m].data;
    mk := mshr[m].mask;
    commit(s, d, mk);
    mshr[m].data := d;
    mshr[m].mask := mk;
    mshr[m].dirty := true;
    return false;
  endif;

  -- Home hit
  for w : way_t do
    if home[w].valid & home[w].line = l then
      if k = K_READ then
        answer(s, home[w].data);
      else
        d := home[w].data;
        mk[0] := false;
        mk[1] := false;
        commit(s, d, mk);
        home[w].data := d;
        home[w].dirty := true;
      endif;
      return false;
    endif;
  end;

  -- Home miss
  m := free_mshr();
  if m = NUM_MSHR then return true; endif;
  undefine mshr[m];
  mshr[m].line := l;
  mshr[m].noalloc := (k = K_WRITE_NA);
  for t : slot_t do mshr[m].targets[t] := false; end;
  mshr[m].data[0] := 0;
  mshr[m].data[1] := 0;
  mshr[m].mask[0] := false;
  mshr[m].mask[1] := false;
  mshr[m].dirty := false;
  mshr[m].filled := false;
  mshr[m].fwd := false;
  mshr[m].victim_valid := false;
  if k = K_READ then
    mshr[m].targets[s] := true;
    slot[s].st := S_WAIT;
  else
    d := mshr[m].data;
    mk := mshr[m].mask;
    commit(s, d, mk);
    mshr[m].data := d;
    mshr[m].mask := mk;
    mshr[m].dirty := true;
  endif;
  if sct_valid & (FIX_NA_PROBE | k != K_WRITE_NA) then
    mshr[m].st := M_PROBING;
    if !serial & !line_complete(m) & !mshr[m].noalloc then issue_read(m); endif;
  elsif mshr[m].noalloc then
    mshr[m].st := M_TO_WBB;
  elsif line_complete(m) then
    complete(m);
  else
    mshr[m].st := M_WAIT_FILL;
    issue_read(m);
  endif;
  return false;
end;

startstate
begin
  serial := SERIAL;
  draining := false;
  mask_writes := 0;
  for s : slot_t do undefine slot[s]; slot[s].st := S_IDLE; end;
  undefine replay;
  replay_count := 0;
  for m : mshr_t do undefine mshr[m]; mshr[m].st := M_FREE; undefine mrd[m]; mrd[m].st := R_NONE; end;
  for w : way_t do undefine home[w]; home[w].valid := false; home_mask[w] := (w = 0); end;
  undefine dest;
  dest.valid := false;
  undefine retq;
  retq.st := Q_FREE;
  sct_valid := false;
  sct_count := 0;
  undefine wbb;
  wbb.valid := false;
  for i : 0..WT_DEPTH-1 do undefine wt[i]; wt[i].valid := false; end;
  for l : line_t do
    dram[l][0] := 0;
    dram[l][1] := 0;
    cur[l] := 0;
    undefine hist[l];
    hist[l][0][0] := 0;
    hist[l][0][1] := 0;
  end;
end;

-- New request accepted by the slice

ruleset s : slot_t; k : kind_t; l : line_t do
  rule "request"
    !draining & slot[s].st = S_IDLE & replay_count < REPLAY_DEPTH
    & (k = K_READ | writes_used() < WRITE_BUDGET)
    & (NA_WRITES | k != K_WRITE_NA)
    & (NUM_SLOTS != 3 | s != 1 | slot[0].st != S_IDLE)
  ==>
  var p : port_t;
  begin
    p := port_of(s);
    slot[s].kind := k;
    slot[s].line := l;
    slot[s].acc := cur[l];
    slot[s].age := outstanding(p);
    slot[s].st := S_REPLAY;
    if replay_has_line(l) | lookup(s) then
      replay[replay_count] := s;
      replay_count := replay_count + 1;
    endif;
  end;
end;

-- Replay queue, oldest first per line

ruleset i : 0..REPLAY_DEPTH-1 do
  rule "replay"
    i < replay_count
    & !exists j : 0..REPLAY_DEPTH-1 do j < i & slot[replay[j]].line = slot[replay[i]].line end
  ==>
  var s : slot_t;
  begin
    s := replay[i];
    if !lookup(s) then
      for j : 0..REPLAY_DEPTH-2 do
        if j >= i & j + 1 < replay_count then replay[j] := replay[j + 1]; endif;
      end;
      replay_count := replay_count - 1;
      undefine replay[replay_count];
    endif;
  end;
end;

-- Secondary probe of the destination set

ruleset m : mshr_t do
  rule "probe"
    mshr[m].st = M_PROBING
  ==>
  var hit : boolean;
  begin
    hit := sct_valid & dest.valid & dest.line = mshr[m].line;
    if FIX_PROBE_HELD & retq.st = Q_INSTALL & retq.victim_held then hit := false; endif;
    if hit then
      for s : slot_t do
        if mshr[m].targets[s] then answer(s, dest.data); endif;
      end;
      for c : chunk_t do
        if mshr[m].mask[c] then dest.data[c] := mshr[m].data[c]; dest.dirty := true; endif;
      end;
      if mrd[m].st != R_NONE then
        mshr[m].st := M_DISCARD;
      else
        free_entry(m);
      endif;
    elsif (line_complete(m) | mshr[m].filled)
          & (mrd[m].st = R_NONE | !FIX_FILL_WAIT) then
      complete(m);
    elsif mshr[m].noalloc then
      mshr[m].st := M_TO_WBB;
    else
      if serial & !line_complete(m) then issue_read(m); endif;
      mshr[m].st := M_WAIT_FILL;
    endif;
  end;
end;

-- Memory port: reads wait for written lines, writes for older writes of the line

ruleset m : mshr_t do
  -- Memory reads the line when the port issues the read
  rule "port issues read"
    mrd[m].st = R_HELD
    & !exists i : 0..WT_DEPTH-1 do wt[i].valid & wt[i].line = mshr[m].line end
  ==>
  begin
    mrd[m].data := dram[mshr[m].line];
    mrd[m].st := R_RETURNED;
  end;

  -- Fill arrives at the MSHR
  rule "fill"
    mrd[m].st = R_RETURNED
  ==>
  var d : data_t;
  begin
    d := mrd[m].data;
    undefine mrd[m];
    mrd[m].st := R_NONE;
    switch mshr[m].st
    case M_PROBING:
      assert !serial "fill while probing in serial mode";
      if !mshr[m].fwd then merge_under(m, d); endif;
      mshr[m].filled := true;
    case M_WAIT_FILL:
      if !mshr[m].fwd then merge_under(m, d); endif;
      complete(m);
    case M_DISCARD:
      free_entry(m);
    else
      error "fill that the MSHR does not expect";
    endswitch;
  end;
end;

ruleset i : 0..WT_DEPTH-1 do
  rule "port issues write"
    wt[i].valid & !wt[i].issued
    & (!FIX_DR5 | !exists j : 0..WT_DEPTH-1 do j < i & wt[j].valid & wt[j].line = wt[i].line end)
  ==>
  begin
    wt[i].issued := true;
  end;

  rule "memory performs write"
    wt[i].valid & wt[i].issued
  ==>
  begin
    for c : chunk_t do
      if wt[i].mask[c] then dram[wt[i].line][c] := wt[i].data[c]; endif;
    end;
    for j : 0..WT_DEPTH-2 do
      if j >= i then wt[j] := wt[j + 1]; endif;
    end;
    undefine wt[WT_DEPTH-1];
    wt[WT_DEPTH-1].valid := false;
  end;
end;

rule "wbb hands entry to port"
  wbb.valid & !wt[WT_DEPTH-1].valid
==>
var n : 0..WT_DEPTH;
begin
  n := 0;
  for i : 0..WT_DEPTH-1 do
    if wt[i].valid then n := n + 1; endif;
  end;
  wt[n].valid := true;
  wt[n].issued := false;
  wt[n].line := wbb.line;
  wt[n].mask := wbb.mask;
  wt[n].data := wbb.data;
  undefine wbb;
  wbb.valid := false;
end;

-- MSHR line to the WBB (no-allocate or no way)

ruleset m : mshr_t do
  rule "mshr to wbb"
    mshr[m].st = M_TO_WBB & !wbb.valid
  ==>
  begin
    wbb.valid := true;
    wbb.line := mshr[m].line;
    wbb.mask := mshr[m].mask;
    wbb.data := mshr[m].data;
    for c : chunk_t do
      if !wbb.mask[c] then wbb.data[c] := 0; endif;
    end;
    if mrd[m].st != R_NONE then
      mshr[m].st := M_DISCARD;
    else
      free_entry(m);
    endif;
  end;
end;

-- MSHR select pass in the home set

function reserved_by_other(w : way_t; m : mshr_t) : boolean;
begin
  return exists o : mshr_t do o != m & mshr[o].st = M_INSTALL & mshr[o].way = w end;
end;

function candidate(w : way_t; m : mshr_t) : boolean;
begin
  return home_mask[w] & !reserved_by_other(w, m);
end;

ruleset m : mshr_t; w : way_t do
  rule "select"
    mshr[m].st = M_SELECT
    & ((forall v : way_t do !candidate(v, m) end & w = 0)
       | (candidate(w, m)
          & (!home[w].valid | forall v : way_t do !(candidate(v, m) & !home[v].valid) end)
          & !(home[w].valid & retq.st != Q_FREE & home[w].dirty & wbb.valid)))
  ==>
  begin
    if forall v : way_t do !candidate(v, m) end then
      -- No way: drop a clean line, write back a merged one
      if mshr[m].dirty then
        mshr[m].mask[0] := true;
        mshr[m].mask[1] := true;
        mshr[m].st := M_TO_WBB;
      else
        free_entry(m);
      endif;
    elsif home[w].valid & retq.st = Q_FREE then
      -- Retain the victim whenever the queue has room
      retq.st := Q_SELECT;
      retq.line := home[w].line;
      retq.dirty := home[w].dirty;
      retq.data := home[w].data;
      retq.victim_held := false;
      if !sct_valid then sct_valid := true; sct_count := 0; endif;
      sct_count := sct_count + 1;
      mshr[m].way := w;
      mshr[m].victim_valid := true;
      mshr[m].victim := home[w].line;
      mshr[m].st := M_INSTALL;
    elsif home[w].valid & home[w].dirty then
      -- Dirty victim to the WBB, or retry
      if !wbb.valid then
        wbb.valid := true;
        wbb.line := home[w].line;
        wbb.mask[0] := true;
        wbb.mask[1] := true;
        wbb.data := home[w].data;
        mshr[m].way := w;
        mshr[m].victim_valid := true;
        mshr[m].victim := home[w].line;
        mshr[m].st := M_INSTALL;
      endif;
    else
      mshr[m].way := w;
      mshr[m].victim_valid := home[w].valid;
      if home[w].valid then mshr[m].victim := home[w].line; endif;
      mshr[m].st := M_INSTALL;
    endif;
  end;
end;

-- MSHR install pass, with the re-check of the reserved way

ruleset m : mshr_t do
  rule "install"
    mshr[m].st = M_INSTALL
  ==>
  begin
    if !home_mask[mshr[m].way] then
      if FIX_REJECT_INVALID then
        undefine home[mshr[m].way];
        home[mshr[m].way].valid := false;
      endif;
      mshr[m].victim_valid := false;
      undefine mshr[m].victim;
      undefine mshr[m].way;
      mshr[m].st := M_SELECT;
    else
      home[mshr[m].way].valid := true;
      home[mshr[m].way].line := mshr[m].line;
      home[mshr[m].way].dirty := mshr[m].dirty;
      home[mshr[m].way].data := mshr[m].data;
      if mrd[m].st != R_NONE then
        error "install with its memory read outstanding";
      endif;
      free_entry(m);
    endif;
  end;
end;

-- Partition mask writes (never empty)

ruleset w : way_t; all : boolean do
  rule "mask write"
    mask_writes < MASK_WRITES & !draining
    & exists v : way_t do home_mask[v] != (all | v = w) end
  ==>
  begin
    mask_writes := mask_writes + 1;
    for v : way_t do home_mask[v] := (all | v = w); end;
  end;
end;

-- Evict a displaced retained line: forward to a live MSHR, write back or drop.
-- Returns false when it needs a WBB entry that is busy.
function evict_retained() : boolean;
var m : 0..NUM_MSHR;
begin
  m := live_mshr(dest.line);
  if FIX_DR3 & m != NUM_MSHR then
    if !(mshr[m].st = M_PROBING | mshr[m].st = M_WAIT_FILL) then
      error "forwarded victim that the MSHR does not expect";
    endif;
    merge_under(m, dest.data);
    mshr[m].fwd := true;
    if dest.dirty then mshr[m].dirty := true; endif;
    return true;
  endif;
  if dest.dirty then
    if wbb.valid then return false; endif;
    wbb.valid := true;
    wbb.line := dest.line;
    wbb.mask[0] := true;
    wbb.mask[1] := true;
    wbb.data := dest.data;
  endif;
  return true;
end;

-- Retention insert: select pass on the destination, then install pass

rule "retention select"
  retq.st = Q_SELECT
==>
begin
  if dest.valid then
    if evict_retained() then
      retq.victim_held := true;
      retq.st := Q_INSTALL;
    endif;
  else
    retq.victim_held := false;
    retq.st := Q_INSTALL;
  endif;
end;

rule "retention install"
  retq.st = Q_INSTALL
==>
begin
  if retq.victim_held & FIX_DR11 then
    sct_count := sct_count - 1;
  endif;
  dest.valid := true;
  dest.line := retq.line;
  dest.dirty := retq.dirty;
  dest.data := retq.data;
  undefine retq;
  retq.st := Q_FREE;
end;

-- The destination's own traffic evicts its retained line

rule "destination eviction"
  dest.valid & retq.st != Q_INSTALL
==>
begin
  if evict_retained() then
    undefine dest;
    dest.valid := false;
    sct_count := sct_count - 1;
    if sct_count = 0 then sct_valid := false; endif;
  endif;
end;

-- Invariants

function copies(l : line_t) : 0..HOME_WAYS + 2;
var n : 0..HOME_WAYS + 2;
begin
  n := 0;
  for w : way_t do
    if home[w].valid & home[w].line = l then n := n + 1; endif;
  end;
  if dest.valid & dest.line = l then n := n + 1; endif;
  if retq.st != Q_FREE & retq.line = l then n := n + 1; endif;
  return n;
end;

function held(l : line_t) : 0..1;
begin
  if exists m : mshr_t do mshr[m].st = M_INSTALL & mshr[m].victim_valid & mshr[m].victim = l end then
    return 1;
  endif;
  if retq.st = Q_INSTALL & retq.victim_held & dest.line = l then return 1; endif;
  return 0;
end;

invariant "one valid copy per slice"
  forall l : line_t do copies(l) <= 1 + held(l) end;

invariant "one live MSHR per line"
  forall m : mshr_t do forall o : mshr_t do
    (m != o & mshr[m].st != M_FREE & mshr[o].st != M_FREE
     & mshr[m].st != M_DISCARD & mshr[o].st != M_DISCARD)
    -> mshr[m].line != mshr[o].line
  end end;

invariant "no MSHR while the line is cached"
  forall m : mshr_t do
    (mshr[m].st = M_PROBING | mshr[m].st = M_WAIT_FILL | mshr[m].st = M_SELECT)
    -> forall w : way_t do !(home[w].valid & home[w].line = mshr[m].line) end
  end;

-- A copy is current, with the bytes a probing MSHR holds for it merged in
function current(l : line_t; d : data_t) : boolean;
var m : 0..NUM_MSHR; v : data_t;
begin
  v := d;
  m := live_mshr(l);
  if m != NUM_MSHR then
    if mshr[m].st != M_PROBING then return false; endif;
    for c : chunk_t do
      if mshr[m].mask[c] then v[c] := mshr[m].data[c]; endif;
    end;
  endif;
  return v[0] = hist[l][cur[l]][0] & v[1] = hist[l][cur[l]][1];
end;

invariant "cached copy holds the latest data"
  forall w : way_t do
    (home[w].valid & held(home[w].line) = 0) -> current(home[w].line, home[w].data)
  end
  & ((dest.valid & held(dest.line) = 0) -> current(dest.line, dest.data));

invariant "SCT count matches retained lines"
  sct_count = (dest.valid ? 1 : 0) + (retq.st != Q_FREE ? 1 : 0)
  & (dest.valid -> sct_valid)
  & (sct_valid -> sct_count > 0);

function line_idle(l : line_t) : boolean;
begin
  return !exists m : mshr_t do mshr[m].st != M_FREE & mshr[m].line = l end
    & !(wbb.valid & wbb.line = l)
    & !exists i : 0..WT_DEPTH-1 do wt[i].valid & wt[i].line = l end
    & copies(l) = 0;
end;

invariant "memory holds the latest data of an uncached line"
  forall l : line_t do
    line_idle(l) -> (dram[l][0] = hist[l][cur[l]][0] & dram[l][1] = hist[l][cur[l]][1])
  end;

function quiescent() : boolean;
begin
  return (forall s : slot_t do slot[s].st = S_IDLE end)
    & (forall m : mshr_t do mshr[m].st = M_FREE end)
    & !wbb.valid & !wt[0].valid & retq.st = Q_FREE;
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
