-- Reservation and release messages

const
  NUM_INGRESS  : 2;
  NUM_PLANES   : 2;
  SEQ_MOD      : 8;
  SEQ_HALF     : 4;
  WINDOW       : 2;
  MAX_OUT      : 2;
  FLOOR_CELLS  : 2;
  SHARED_CELLS : 3;
  CAP_P        : 3;
  CAP_NP       : 1;
  CAP_CPL      : 1;
  OUTQ_CELLS   : 2;
  MAX_LIVE     : 5;
  MAX_MSG      : 4;

  -- Live TLPs allowed per ingress and class (the ingress credits)
  SLOTS_P0     : 2;
  SLOTS_NP0    : 3;
  SLOTS_CPL0   : 0;
  SLOTS_P1     : 2;
  SLOTS_NP1    : 0;
  SLOTS_CPL1   : 0;

  -- Attribute choices offered to new TLPs
  USE_RO       : true;
  USE_IDO      : true;
  MAX_CELLS    : 2;
  USE_DRAIN    : true;

  -- Egress barrier check: head latch only, or head latch and checkpoint
  CHECKPOINT   : true;

type
  Ing       : 0..NUM_INGRESS-1;
  Plane     : 0..NUM_PLANES-1;
  Cls       : enum { P, NP, CPL };
  Seq       : 0..SEQ_MOD-1;
  Cells     : 1..MAX_CELLS;
  Rid       : 0..1;
  Slot      : 0..MAX_LIVE-1;
  Count     : 0..MAX_LIVE;
  MsgIdx    : 0..MAX_MSG-1;
  MsgCount  : 0..MAX_MSG;
  OutCount  : 0..MAX_OUT;
  TlpState  : enum { QUEUED, REQUESTED, BINDING, ON_PLANE, ARRIVED, OUTQ };
  PlaneMode : enum { ACTIVE, DRAINING, DISABLED };
  HoldMode  : enum { FREE, HELD, FOREVER };

  Tlp : record
    st    : TlpState;
    cls   : Cls;
    ro    : boolean;
    ido   : boolean;
    rid   : Rid;
    cells : Cells;
    seq   : Seq;
    bar   : Seq;
    pool  : boolean;
    plane : Plane;
    pos   : Count;
    ptag  : 0..2 * MAX_LIVE;
  end;

  Msg : record
    cls      : Cls;
    seq      : Seq;
    cells    : Cells;
    retry    : boolean;
    answered : boolean;
    grant    : boolean;
    pool     : boolean;
  end;

var
  -- Ingress side: live TLPs in arrival order, messages in flight
  live       : array [Ing] of array [Slot] of Tlp;
  nlive      : array [Ing] of Count;
  ncls       : array [Ing] of array [Cls] of Count;
  outq_used  : array [Cls] of 0..OUTQ_CELLS;
  outq_n     : array [Cls] of Count;
  oq         : array [Ing] of array [MsgIdx] of Msg;
  noq        : array [Ing] of MsgCount;
  next_seq   : array [Ing] of array [Cls] of Seq;
  req_ptr    : array [Ing] of array [Cls] of Seq;
  met_ptr    : array [Ing] of array [Cls] of Seq;
  outstand   : array [Ing] of array [Cls] of OutCount;
  stale      : array [Ing] of array [Cls] of OutCount;
  retry_due  : array [Ing] of array [Cls] of boolean;
  granted_p  : array [Ing] of Seq;
  id_bar     : array [Ing] of array [Rid] of Seq;

  -- Egress side
  frontier   : array [Ing] of Seq;
  early      : array [Ing] of array [0..WINDOW-1] of boolean;
  next_rel   : array [Ing] of array [Cls] of Seq;
  next_grant : array [Ing] of array [Cls] of Seq;
  denied     : array [Ing] of array [Cls] of boolean;
  denied_seq : array [Ing] of array [Cls] of Seq;
  floor_used : array [Ing] of 0..FLOOR_CELLS;
  shared_used: array [Cls] of 0..SHARED_CELLS;
  claim      : array [Cls] of boolean;
  claim_src  : array [Cls] of Ing;
  claim_seq  : array [Cls] of Seq;
  claim_cells: array [Cls] of Cells;
  head_met   : array [Ing] of array [Cls] of boolean;
  cp_posted  : array [Ing] of Seq;
  cp_seq     : array [Ing] of array [Cls] of Seq;
  met_upto   : array [Ing] of array [Cls] of Seq;

  -- Environment
  plane_mode : array [Plane] of PlaneMode;
  hold       : array [Cls] of HoldMode;

-- Modular helpers

function dist(a : Seq; b : Seq) : Seq;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function inc(a : Seq) : Seq;
begin
  return (a + 1) % SEQ_MOD;
end;

function reached(count : Seq; bar : Seq) : boolean;
begin
  return dist(count, bar) < SEQ_HALF;
end;

function slots(i : Ing; c : Cls) : Count;
begin
  if i = 0 then
    switch c
      case P: return SLOTS_P0;
      case NP: return SLOTS_NP0;
      else return SLOTS_CPL0;
    end;
  else
    switch c
      case P: return SLOTS_P1;
      case NP: return SLOTS_NP1;
      else return SLOTS_CPL1;
    end;
  end;
end;

function cap(c : Cls) : 0..SHARED_CELLS;
begin
  switch c
    case P: return CAP_P;
    case NP: return CAP_NP;
    else return CAP_CPL;
  end;
end;

function count_cls(i : Ing; c : Cls) : Count;
begin
  return ncls[i][c];
end;

function shared_total() : 0..3 * SHARED_CELLS;
begin
  return shared_used[P] + shared_used[NP] + shared_used[CPL];
end;

-- Find a live TLP of a stream by sequence number, or MAX_LIVE
function find(i : Ing; c : Cls; s : Seq) : Count;
begin
  for k := 0 to MAX_LIVE-1 do
    if k < nlive[i] then
      if live[i][k].cls = c & live[i][k].st != OUTQ then
        if live[i][k].seq = s then return k; end;
      end;
    end;
  end;
  return MAX_LIVE;
end;

function outq_cells(c : Cls) : 0..OUTQ_CELLS;
begin
  return outq_used[c];
end;

function outq_count(c : Cls) : Count;
begin
  return outq_n[c];
end;

function exempt(c : Cls; ro : boolean) : boolean;
begin
  return c = CPL & ro;
end;

-- Release rules of the reorder buffer
function releasable(i : Ing; k : Slot) : boolean;
begin
  alias t : live[i][k] do
  if t.cls = P then
    if t.ro | t.seq = frontier[i] then return true; end;
    if t.ido then return reached(frontier[i], t.bar); end;
    return false;
  end;
  if t.seq != next_rel[i][t.cls] then return false; end;
  if exempt(t.cls, t.ro) | head_met[i][t.cls] then return true; end;
  if !CHECKPOINT then return false; end;
  return met_upto[i][t.cls] != next_rel[i][t.cls];
  end;
end;

-- Output queue head may leave on the link
function sendable(i : Ing; k : Slot) : boolean;
begin
  alias t : live[i][k] do
  if t.pos != 0 then return false; end;
  if t.cls = P then return true; end;
  if t.ptag != 0 then return false; end;
  return hold[t.cls] = FREE;
  end;
end;

-- Advance the ingress met pointers as far as barriers allow
procedure update_ingress(i : Ing);
var k : Count;
    done : boolean;
begin
  for c : Cls do
    if c != P then
      done := false;
      while !done do
        k := find(i, c, met_ptr[i][c]);
        if k = MAX_LIVE then
          done := true;
        elsif exempt(c, live[i][k].ro) then
          met_ptr[i][c] := inc(met_ptr[i][c]);
        elsif reached(granted_p[i], live[i][k].bar) then
          met_ptr[i][c] := inc(met_ptr[i][c]);
        else
          done := true;
        end;
      end;
    end;
  end;
end;

-- Close a checkpoint once the frontier reaches it. Every NP or CPL TLP
-- granted before the checkpoint was taken has then met its barrier.
procedure close_checkpoint(i : Ing);
begin
  if reached(frontier[i], cp_posted[i]) then
    for c : Cls do
      if c != P then
        if dist(cp_seq[i][c], next_rel[i][c]) <= dist(next_grant[i][c], next_rel[i][c]) then
          met_upto[i][c] := cp_seq[i][c];
        else
          met_upto[i][c] := next_rel[i][c];
        end;
        cp_seq[i][c] := next_grant[i][c];
      end;
    end;
    cp_posted[i] := next_grant[i][P];
  end;
end;

-- Latch barriers at the egress stream heads
procedure update_egress(i : Ing);
var k : Count;
begin
  if CHECKPOINT then
    close_checkpoint(i);
    close_checkpoint(i);
  end;
  for c : Cls do
    if c != P & !head_met[i][c] then
      k := find(i, c, next_rel[i][c]);
      if k != MAX_LIVE then
        if live[i][k].st = ARRIVED & reached(frontier[i], live[i][k].bar) then
          head_met[i][c] := true;
        end;
      end;
    end;
  end;
end;

-- Step the frontier and shift the early-release window
procedure step_frontier(i : Ing);
begin
  frontier[i] := inc(frontier[i]);
  for w : 0..WINDOW-1 do
    if w + 1 < WINDOW then early[i][w] := early[i][w+1]; end;
  end;
  early[i][WINDOW-1] := false;
end;

procedure update_all();
begin
  for i : Ing do
    update_ingress(i);
    update_egress(i);
  end;
end;

-- Egress decision for one request
procedure decide(i : Ing; var m : Msg);
var c : Cls;
    fits : boolean;
    need : 0..2 * MAX_CELLS;
    nt : Seq;
begin
  c := m.cls;
  m.answered := true;
  undefine m.pool;

  -- Handle the deny state of the stream
  if denied[i][c] then
    if !m.retry then
      m.grant := false;
      return;
    end;
    if m.seq != denied_seq[i][c] then
      error "retry names another TLP";
    end;
    denied[i][c] := false;
    undefine denied_seq[i][c];
  elsif m.retry then
    error "retry without a deny";
  end;
  if m.seq != next_grant[i][c] then
    error "request out of sequence order";
  end;

  -- Deny outside the window
  if c = P then nt := frontier[i]; else nt := next_rel[i][c]; end;
  if dist(m.seq, nt) >= WINDOW then
    m.grant := false;
    denied[i][c] := true;
    denied_seq[i][c] := m.seq;
    return;
  end;

  -- Take the floor, else the shared pool
  if floor_used[i] + m.cells <= FLOOR_CELLS then
    floor_used[i] := floor_used[i] + m.cells;
    m.grant := true;
    m.pool := false;
  else
    need := m.cells;
    if claim[c] & !(claim_src[c] = i & claim_seq[c] = m.seq) then
      need := need + claim_cells[c];
    end;
    fits := shared_total() + need <= SHARED_CELLS & shared_used[c] + need <= cap(c);
    if fits then
      shared_used[c] := shared_used[c] + m.cells;
      m.grant := true;
      m.pool := true;
    else
      m.grant := false;
      if !claim[c] then
        claim[c] := true;
        claim_src[c] := i;
        claim_seq[c] := m.seq;
        claim_cells[c] := m.cells;
      end;
    end;
  end;

  if m.grant then
    next_grant[i][c] := inc(next_grant[i][c]);
    if claim[c] & claim_src[c] = i & claim_seq[c] = m.seq then
      claim[c] := false;
      undefine claim_src[c];
      undefine claim_seq[c];
      undefine claim_cells[c];
    end;
  else
    denied[i][c] := true;
    denied_seq[i][c] := m.seq;
  end;
end;

procedure remove_msg(i : Ing);
begin
  for q := 0 to MAX_MSG-2 do
    if q + 1 < noq[i] then oq[i][q] := oq[i][q+1]; end;
  end;
  noq[i] := noq[i] - 1;
  undefine oq[i][noq[i]];
end;

procedure remove_tlp(i : Ing; k : Slot);
begin
  for j := 0 to MAX_LIVE-2 do
    if j >= k & j + 1 < nlive[i] then live[i][j] := live[i][j+1]; end;
  end;
  nlive[i] := nlive[i] - 1;
  undefine live[i][nlive[i]];
end;

-- Check the switch ordering rules for a TLP leaving on the link
procedure check_order(i : Ing; k : Slot);
var b : Tlp;
begin
  b := live[i][k];
  for j := 0 to MAX_LIVE-1 do
    if j < k then
      if live[i][j].cls = P then
        if b.cls = P & !(b.ro | (b.ido & live[i][j].rid != b.rid)) then
          error "posted passed posted";
        end;
        if b.cls = NP then
          error "non-posted passed posted";
        end;
        if b.cls = CPL & !b.ro then
          error "completion passed posted";
        end;
      end;
      if live[i][j].cls = b.cls & b.cls != P then
        error "non-posted or completion passed its own class";
      end;
    end;
  end;
end;

-- Free reorder-buffer space of a released TLP
procedure give_back(i : Ing; t : Tlp);
begin
  if t.pool then
    shared_used[t.cls] := shared_used[t.cls] - t.cells;
  else
    floor_used[i] := floor_used[i] - t.cells;
  end;
end;

startstate
begin
  undefine live;
  undefine oq;
  undefine denied_seq;
  undefine claim_src;
  undefine claim_seq;
  undefine claim_cells;
  for i : Ing do
    nlive[i] := 0;
    noq[i] := 0;
    granted_p[i] := 0;
    frontier[i] := 0;
    floor_used[i] := 0;
    if CHECKPOINT then cp_posted[i] := 0; else undefine cp_posted[i]; end;
    for w := 0 to WINDOW-1 do early[i][w] := false; end;
    for r : Rid do id_bar[i][r] := 0; end;
    for c : Cls do
      ncls[i][c] := 0;
      next_seq[i][c] := 0;
      req_ptr[i][c] := 0;
      met_ptr[i][c] := 0;
      outstand[i][c] := 0;
      stale[i][c] := 0;
      retry_due[i][c] := false;
      next_rel[i][c] := 0;
      next_grant[i][c] := 0;
      denied[i][c] := false;
      head_met[i][c] := false;
      if CHECKPOINT then
        cp_seq[i][c] := 0;
        met_upto[i][c] := 0;
      else
        undefine cp_seq[i][c];
        undefine met_upto[i][c];
      end;
    end;
  end;
  for c : Cls do
    outq_used[c] := 0;
    outq_n[c] := 0;
    shared_used[c] := 0;
    claim[c] := false;
  end;
  for p : Plane do plane_mode[p] := ACTIVE; end;
  for c : Cls do hold[c] := FREE; end;
end;

-- New TLP enters an ingress
ruleset i : Ing; c : Cls; ro : boolean; ido : boolean; rid : Rid; cells : Cells do
  rule "enqueue"
    nlive[i] < MAX_LIVE & count_cls(i, c) < slots(i, c) &
    (USE_RO | !ro) & (USE_IDO | !ido) &
    !(c = NP & (ro | cells > 1)) &
    !(c != P & ido) &
    !(c != P & rid = 1)
  ==>
  var t : Tlp;
  begin
    t.st := QUEUED;
    t.cls := c;
    t.ro := ro;
    t.ido := ido;
    t.rid := rid;
    t.cells := cells;
    t.seq := next_seq[i][c];
    if c = P then
      if ido then t.bar := id_bar[i][rid]; else undefine t.bar; end;
      if USE_IDO then id_bar[i][rid] := inc(t.seq); end;
    elsif exempt(c, ro) then
      undefine t.bar;
    else
      t.bar := next_seq[i][P];
    end;
    undefine t.pool;
    undefine t.plane;
    undefine t.pos;
    undefine t.ptag;
    next_seq[i][c] := inc(next_seq[i][c]);
    live[i][nlive[i]] := t;
    nlive[i] := nlive[i] + 1;
    ncls[i][c] := ncls[i][c] + 1;
    update_all();
  end;
endruleset;

-- Ingress sends the next request of a stream
ruleset i : Ing; c : Cls do
  rule "request"
    find(i, c, req_ptr[i][c]) != MAX_LIVE &
    outstand[i][c] < MAX_OUT & noq[i] < MAX_MSG &
    (c = P | req_ptr[i][c] != met_ptr[i][c])
  ==>
  var k : Count;
      m : Msg;
  begin
    k := find(i, c, req_ptr[i][c]);
    assert live[i][k].st = QUEUED "request for a TLP not queued";
    live[i][k].st := REQUESTED;

    -- Restamp the barrier with the granted posted count
    if c != P & !exempt(c, live[i][k].ro) then
      live[i][k].bar := granted_p[i];
    end;

    m.cls := c;
    m.seq := req_ptr[i][c];
    m.cells := live[i][k].cells;
    m.retry := retry_due[i][c];
    retry_due[i][c] := false;
    m.answered := false;
    undefine m.grant;
    undefine m.pool;
    oq[i][noq[i]] := m;
    noq[i] := noq[i] + 1;
    outstand[i][c] := outstand[i][c] + 1;
    req_ptr[i][c] := inc(req_ptr[i][c]);
    update_all();
  end;
endruleset;

-- Egress answers the oldest request of an ingress
ruleset i : Ing do
  rule "answer"
    exists q : MsgIdx do q < noq[i] & !oq[i][q].answered end
  ==>
  var q : MsgCount;
  begin
    q := 0;
    while oq[i][q].answered do q := q + 1; end;
    decide(i, oq[i][q]);
    update_all();
  end;
endruleset;

-- Ingress takes the oldest answer and binds a granted TLP to a plane
ruleset i : Ing; p : Plane do
  rule "take answer"
    noq[i] > 0 & oq[i][0].answered &
    (!oq[i][0].grant | plane_mode[p] = ACTIVE)
  ==>
  var m : Msg;
      k : Count;
      n : Count;
  begin
    m := oq[i][0];
    remove_msg(i);
    outstand[i][m.cls] := outstand[i][m.cls] - 1;

    if stale[i][m.cls] > 0 then
      -- Answers to requests dropped at a go-back must be denies
      if m.grant then error "grant after a deny"; end;
      stale[i][m.cls] := stale[i][m.cls] - 1;
    else
      k := find(i, m.cls, m.seq);
      if k = MAX_LIVE then error "answer for no TLP"; end;
      if live[i][k].st != REQUESTED then error "answer for a TLP not requested"; end;

      if m.grant then
        n := 0;
        for j := 0 to MAX_LIVE-1 do
          if j < nlive[i] then
            if live[i][j].st = BINDING then n := n + 1; end;
          end;
        end;
        live[i][k].st := BINDING;
        live[i][k].pool := m.pool;
        live[i][k].plane := p;
        live[i][k].pos := n;
        if m.cls = P then granted_p[i] := inc(granted_p[i]); end;
      else
        -- Go back to the denied TLP and drop the later requests
        stale[i][m.cls] := outstand[i][m.cls];
        retry_due[i][m.cls] := true;
        req_ptr[i][m.cls] := m.seq;
        for j := 0 to MAX_LIVE-1 do
          if j < nlive[i] then
            if live[i][j].cls = m.cls & live[i][j].st = REQUESTED then
              live[i][j].st := QUEUED;
            end;
          end;
        end;
      end;
    end;
    update_all();
  end;
endruleset;

-- Bound TLP moves from the lookup pipeline into its plane ready FIFO
ruleset i : Ing; k : Slot do
  rule "push"
    k < nlive[i] & live[i][k].st = BINDING & live[i][k].pos = 0
  ==>
  var n : Count;
      p : Plane;
  begin
    p := live[i][k].plane;
    if plane_mode[p] = DISABLED then error "bind into a disabled plane"; end;
    n := 0;
    for j := 0 to MAX_LIVE-1 do
      if j < nlive[i] then
        if live[i][j].st = BINDING & j != k then
          live[i][j].pos := live[i][j].pos - 1;
        elsif live[i][j].st = ON_PLANE & live[i][j].plane = p then
          n := n + 1;
        end;
      end;
    end;
    live[i][k].st := ON_PLANE;
    live[i][k].pos := n;
    update_all();
  end;
endruleset;

-- Oldest TLP of an ingress on a plane completes at the egress
ruleset i : Ing; k : Slot do
  rule "arrive"
    k < nlive[i] & live[i][k].st = ON_PLANE & live[i][k].pos = 0
  ==>
  var p : Plane;
  begin
    p := live[i][k].plane;
    for j := 0 to MAX_LIVE-1 do
      if j < nlive[i] then
        if live[i][j].st = ON_PLANE & live[i][j].plane = p & j != k then
          live[i][j].pos := live[i][j].pos - 1;
        end;
      end;
    end;
    live[i][k].st := ARRIVED;
    undefine live[i][k].pos;
    undefine live[i][k].plane;
    update_all();
  end;
endruleset;

-- Release from the reorder buffer into an output class queue
ruleset i : Ing; k : Slot do
  rule "release"
    k < nlive[i] & live[i][k].st = ARRIVED &
    outq_cells(live[i][k].cls) + live[i][k].cells <= OUTQ_CELLS &
    hold[live[i][k].cls] = FREE & releasable(i, k)
  ==>
  var t : Tlp;
      off : Seq;
  begin
    t := live[i][k];
    give_back(i, t);
    live[i][k].st := OUTQ;
    undefine live[i][k].seq;
    undefine live[i][k].bar;
    live[i][k].pos := outq_count(t.cls);
    outq_used[t.cls] := outq_used[t.cls] + t.cells;
    outq_n[t.cls] := outq_n[t.cls] + 1;
    undefine live[i][k].pool;
    if t.cls != P then live[i][k].ptag := outq_count(P); end;

    if t.cls = P then
      off := dist(t.seq, frontier[i]);
      if off >= WINDOW then error "posted release outside the window"; end;
      if off = 0 then
        step_frontier(i);
        while early[i][0] do step_frontier(i); end;
      else
        early[i][off] := true;
      end;
    else
      if CHECKPOINT then
        if met_upto[i][t.cls] = next_rel[i][t.cls] then
          met_upto[i][t.cls] := inc(met_upto[i][t.cls]);
        end;
      end;
      next_rel[i][t.cls] := inc(next_rel[i][t.cls]);
      head_met[i][t.cls] := false;
    end;
    update_all();
  end;
endruleset;

-- Head of an output class queue leaves on the link
ruleset i : Ing; k : Slot do
  rule "deliver"
    k < nlive[i] & live[i][k].st = OUTQ & sendable(i, k)
  ==>
  var c : Cls;
  begin
    c := live[i][k].cls;
    check_order(i, k);
    outq_used[c] := outq_used[c] - live[i][k].cells;
    outq_n[c] := outq_n[c] - 1;
    ncls[i][c] := ncls[i][c] - 1;
    remove_tlp(i, k);
    for a : Ing do
      for j := 0 to MAX_LIVE-1 do
        if j < nlive[a] then
          if live[a][j].st = OUTQ then
            if live[a][j].cls = c then live[a][j].pos := live[a][j].pos - 1; end;
            if c = P & live[a][j].cls != P & live[a][j].ptag > 0 then
              live[a][j].ptag := live[a][j].ptag - 1;
            end;
          end;
        end;
      end;
    end;
    update_all();
  end;
endruleset;

-- Environment: planes and link credits
ruleset p : Plane do
  rule "disable plane"
    USE_DRAIN & plane_mode[p] = ACTIVE & exists q : Plane do q != p & plane_mode[q] = ACTIVE end
  ==>
  begin
    plane_mode[p] := DRAINING;
  end;

  rule "plane drained"
    plane_mode[p] = DRAINING &
    forall i : Ing do forall k : Slot do
      !(k < nlive[i] & (live[i][k].st = BINDING | live[i][k].st = ON_PLANE) & live[i][k].plane = p)
    end end
  ==>
  begin
    plane_mode[p] := DISABLED;
  end;

  rule "enable plane"
    plane_mode[p] != ACTIVE
  ==>
  begin
    plane_mode[p] := ACTIVE;
  end;
endruleset;

-- Link credits of a class held at zero for a while, or for ever
ruleset c : Cls do
  rule "hold credits"
    c != P & hold[c] = FREE & (slots(0, c) + slots(1, c) > 0)
  ==>
  begin
    hold[c] := HELD;
  end;

  rule "return credits"
    hold[c] = HELD
  ==>
  begin
    hold[c] := FREE;
  end;

  rule "hold credits for ever"
    c != P & hold[c] != FOREVER & (slots(0, c) + slots(1, c) > 0)
  ==>
  begin
    hold[c] := FOREVER;
  end;
endruleset;

-- Space is owned by exactly the granted and unreleased TLPs
function holds(t : Tlp) : boolean;
begin
  return t.st = BINDING | t.st = ON_PLANE | t.st = ARRIVED;
end;

function floor_owned(i : Ing) : 0..2 * MAX_LIVE * MAX_CELLS;
var n : 0..2 * MAX_LIVE * MAX_CELLS;
begin
  n := 0;
  for k := 0 to MAX_LIVE-1 do
    if k < nlive[i] then
      if holds(live[i][k]) then
        if !live[i][k].pool then n := n + live[i][k].cells; end;
      end;
    end;
  end;
  for q := 0 to MAX_MSG-1 do
    if q < noq[i] then
      if oq[i][q].answered then
        if oq[i][q].grant then
          if !oq[i][q].pool then n := n + oq[i][q].cells; end;
        end;
      end;
    end;
  end;
  return n;
end;

function shared_owned(c : Cls) : 0..4 * MAX_LIVE * MAX_CELLS;
var n : 0..4 * MAX_LIVE * MAX_CELLS;
begin
  n := 0;
  for i : Ing do
    for k := 0 to MAX_LIVE-1 do
      if k < nlive[i] then
        if holds(live[i][k]) & live[i][k].cls = c then
          if live[i][k].pool then n := n + live[i][k].cells; end;
        end;
      end;
    end;
    for q := 0 to MAX_MSG-1 do
      if q < noq[i] then
        if oq[i][q].answered & oq[i][q].cls = c then
          if oq[i][q].grant then
            if oq[i][q].pool then n := n + oq[i][q].cells; end;
          end;
        end;
      end;
    end;
  end;
  return n;
end;

invariant "floor accounting"
  forall i : Ing do floor_used[i] = floor_owned(i) end;

invariant "shared accounting"
  forall c : Cls do shared_used[c] = shared_owned(c) end;

invariant "shared pool bound"
  shared_total() <= SHARED_CELLS;

-- A stream head whose posted TLPs have all been released is seen as met
function posted_pending(i : Ing) : boolean;
begin
  for k := 0 to MAX_LIVE-1 do
    if k < nlive[i] then
      if live[i][k].cls = P & live[i][k].st != OUTQ then return true; end;
    end;
  end;
  return false;
end;

invariant "barrier seen at the head"
  forall i : Ing do forall k : Slot do
    (k < nlive[i] & !posted_pending(i)) ->
    (live[i][k].cls = P | live[i][k].st != ARRIVED | live[i][k].seq != next_rel[i][live[i][k].cls] |
     releasable(i, k))
  end end;
