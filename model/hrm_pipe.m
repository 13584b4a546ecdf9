-- ============================================================================
-- hrm_pipe.m : tx_ctx pipeline, lists and descriptor lifetime
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  POOL      : 4;
  NREQ      : 8;
  WIN       : 3;
  SEQ       : 8;
  DROPQ     : 2;
  FMTQ      : 5;

  -- largest send count, 1 for a flag
  SENDREF   : FMTQ;

  -- pipeline rules found by this model, 0 to see their counterexamples
  HOLDWRITE : 1;
  FWDWRITE  : 1;
  FMTCHECK  : 1;

type
  desc_t   : 0..POOL-1;
  ptr_t    : 0..POOL;
  seq_t    : 0..SEQ-1;
  age_t    : 0..3;
  ia_t     : 0..1;
  left_t   : 0..NREQ;
  dlen_t   : 0..DROPQ;
  flen_t   : 0..FMTQ;
  plen_t   : 0..POOL;
  sref_t   : 0..SENDREF;

  sched_t  : enum { S_IDLE, S_RING, S_BLOCKED };
  ref_t    : enum { R_LIST, R_TXN, R_SEND };
  loc_t    : enum { L_FREE, L_ALLOC, L_PEND, L_OUT, L_DONE };
  walk_t   : enum { K_RELEASE, K_GOBACK };
  client_t : enum { C_INTAKE, C_PICK, C_WALK };

  -- context entry of the connection
  ctx_t : record
    qh    : ptr_t;
    qt    : ptr_t;
    oh    : ptr_t;
    ot    : ptr_t;
    nxt   : seq_t;
    una   : seq_t;
    sched : sched_t;
  end;

  refs_t : record
    list : boolean;
    txn  : boolean;
    send : sref_t;
  end;

  drop_t : record
    d : desc_t;
    r : ref_t;
  end;

  cmd_t : record
    d     : desc_t;
    gen   : boolean;
    first : boolean;
  end;

  -- intake append, read-modify-write
  intake_t : record
    valid   : boolean;
    granted : boolean;
    age     : age_t;
    d       : desc_t;
    snap    : ctx_t;
    wr      : ctx_t;
  end;

  -- scheduler pick, read-modify-write
  pick_t : record
    valid   : boolean;
    granted : boolean;
    age     : age_t;
    snap    : ctx_t;
    d       : ptr_t;
    next    : ptr_t;
  end;

  -- acknowledgment processor walk, lock
  walker_t : record
    valid   : boolean;
    granted : boolean;
    started : boolean;
    kind    : walk_t;
    cum     : seq_t;
    snap    : ctx_t;
    cur     : ptr_t;
  end;

var
  ctx      : ctx_t;
  link     : array [desc_t] of ptr_t;
  psn      : array [desc_t] of seq_t;
  refs     : array [desc_t] of refs_t;
  free     : array [desc_t] of desc_t;
  nfree    : plen_t;
  drops    : array [0..DROPQ-1] of drop_t;
  ndrop    : dlen_t;
  fmt      : array [0..FMTQ-1] of cmd_t;
  nfmt     : flen_t;
  done     : array [desc_t] of desc_t;
  ndone    : plen_t;
  on_ring  : boolean;
  intake   : array [ia_t] of intake_t;
  pick     : pick_t;
  walker   : walker_t;
  left     : left_t;

  -- checking only
  loc      : array [desc_t] of loc_t;
  gen      : array [desc_t] of boolean;
  inflight : array [desc_t] of 0..FMTQ;
  txnext   : seq_t;
  acked    : seq_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function sdist(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ - b) % SEQ;
end;

-- open read-modify-write or lock of another client
function busy_other(self : client_t) : boolean;
begin
  if self != C_INTAKE then
    for i : ia_t do
      if intake[i].valid & intake[i].granted then
        return true;
      end;
    end;
  end;
  if self != C_PICK & pick.valid & pick.granted then
    return true;
  end;
  if self != C_WALK & walker.valid & walker.granted then
    return true;
  end;
  return false;
end;

-- no read-modify-write or lock open
function store_idle() : boolean;
begin
  return !busy_other(C_PICK) & !(pick.valid & pick.granted);
end;

procedure push_drop(d : desc_t; r : ref_t);
begin
  assert ndrop < DROPQ "drop queue overflow";
  drops[ndrop].d := d;
  drops[ndrop].r := r;
  ndrop := ndrop + 1;
end;

procedure push_fmt(d : desc_t; first : boolean);
begin
  assert nfmt < FMTQ "formatter queue overflow";
  fmt[nfmt].d := d;
  fmt[nfmt].gen := gen[d];
  fmt[nfmt].first := first;
  nfmt := nfmt + 1;
  inflight[d] := inflight[d] + 1;

  -- a flag saturates at one
  if refs[d].send < SENDREF then
    refs[d].send := refs[d].send + 1;
  end;
end;

procedure ring_insert();
begin
  assert !on_ring "connection inserted twice on the ring";
  assert !pick.valid "connection on the ring while in a pick";
  on_ring := true;
end;

function new_sched(c : ctx_t) : sched_t;
begin
  if c.qh = POOL then
    return S_IDLE;
  end;
  if sdist(c.nxt, c.una) < WIN then
    return S_RING;
  end;
  return S_BLOCKED;
end;

-- ----------------------------------------------------------------------------
-- Checks
-- ----------------------------------------------------------------------------

function list_ok(h : ptr_t; t : ptr_t; l : loc_t) : boolean;
var p : ptr_t;
    n : 0..POOL+1;
    c : 0..POOL;
begin
  c := 0;
  for d : desc_t do
    if loc[d] = l then
      c := c + 1;
    end;
  end;
  if h = POOL then
    return t = POOL & c = 0;
  end;
  p := h;
  n := 0;
  while p != POOL & n <= POOL do
    if loc[p] != l then
      return false;
    end;
    n := n + 1;
    if p = t then
      return link[p] = POOL & n = c;
    end;
    p := link[p];
  end;
  return false;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  undefine link;
  undefine psn;
  undefine drops;
  undefine fmt;
  undefine done;
  undefine intake;
  undefine pick;
  undefine walker;

  ctx.qh := POOL;
  ctx.qt := POOL;
  ctx.oh := POOL;
  ctx.ot := POOL;
  ctx.nxt := 0;
  ctx.una := 0;
  ctx.sched := S_IDLE;

  for d : desc_t do
    free[d] := d;
    refs[d].list := false;
    refs[d].txn := false;
    refs[d].send := 0;
    loc[d] := L_FREE;
    gen[d] := false;
    inflight[d] := 0;
  end;
  nfree := POOL;
  ndrop := 0;
  nfmt := 0;
  ndone := 0;
  on_ring := false;
  for i : ia_t do
    intake[i].valid := false;
  end;
  pick.valid := false;
  walker.valid := false;
  left := NREQ;
  txnext := 0;
  acked := 0;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

-- Inputs: a ULP request, an ACK advancing by ack PSNs, a loss event that
-- starts a go-back walk, and the formatter finishing its head command.
ruleset ulp : boolean; ack : 0..WIN; loss : boolean; fdone : boolean do
rule "clock"
  true
==>
var ram       : ctx_t;
    lram      : array [desc_t] of ptr_t;
    granted   : boolean;
    d         : desc_t;
    c         : ctx_t;
    h         : drop_t;
    stop      : boolean;
    prev      : ptr_t;
    fwd       : ctx_t;
    hold      : array [client_t] of boolean;
    room      : dlen_t;
    nfree0    : plen_t;
begin
  -- RAM contents seen by reads in this cycle
  ram := ctx;
  lram := link;

  -- youngest append whose write had not landed at the start of the cycle
  prev := POOL;
  for i : ia_t do
    if intake[i].valid & intake[i].granted then
      prev := intake[i].d;
    end;
  end;
  undefine fwd;

  -- a write lands at the end of its cycle, so the hold covers that cycle
  for k : client_t do
    hold[k] := busy_other(k);
  end;

  -- queues accept against their state at the start of the cycle
  room := DROPQ - ndrop;
  nfree0 := nfree;

  -- Reference drops, one a cycle, free on the last
  if ndrop > 0 then
    h := drops[0];
    for i : 0..DROPQ-1 do
      if i + 1 < ndrop then
        drops[i] := drops[i + 1];
      else
        undefine drops[i];
      end;
    end;
    ndrop := ndrop - 1;
    d := h.d;
    switch h.r
    case R_LIST:
      assert refs[d].list "list reference dropped twice";
      refs[d].list := false;
    case R_TXN:
      assert refs[d].txn "transaction reference dropped twice";
      refs[d].txn := false;
    case R_SEND:
      assert refs[d].send > 0 "send reference dropped twice";
      refs[d].send := refs[d].send - 1;
    end;
    if !refs[d].list & !refs[d].txn & refs[d].send = 0 then
      assert loc[d] = L_DONE "descriptor freed while on a list";
      assert inflight[d] = 0 "descriptor freed with a send in progress";
      loc[d] := L_FREE;
      gen[d] := !gen[d];
      undefine psn[d];
      undefine link[d];
      free[nfree] := d;
      nfree := nfree + 1;
    end;
  end;

  -- Intake accesses in flight
  for i : ia_t do
    if intake[i].valid & intake[i].granted then
      intake[i].age := intake[i].age + 1;
      if intake[i].age = 1 then
        c := intake[i].snap;
        c.qt := intake[i].d;
        if intake[i].snap.qt = POOL then
          c.qh := intake[i].d;
        end;
        if intake[i].snap.sched = S_IDLE then
          c.sched := S_RING;
        end;
        intake[i].wr := c;
      elsif intake[i].age = 3 then
        if FWDWRITE > 0 & intake[i].d = prev then
          fwd := intake[i].wr;
        end;
        ctx := intake[i].wr;
        if intake[i].snap.qt != POOL then
          link[intake[i].snap.qt] := intake[i].d;
        end;
        if intake[i].snap.sched = S_IDLE then
          ring_insert();
        end;
        loc[intake[i].d] := L_PEND;
        undefine intake[i];
        intake[i].valid := false;
      end;
    end;
  end;
  if !intake[0].valid & intake[1].valid then
    intake[0] := intake[1];
    undefine intake[1];
    intake[1].valid := false;
  end;
  for i : ia_t do
    if intake[i].valid & intake[i].granted & intake[i].d = prev then
      fwd := intake[i].wr;
    end;
  end;

  -- Pick in flight
  if pick.valid & pick.granted then
    pick.age := pick.age + 1;
    if pick.age = 1 then
      if pick.snap.qh != POOL & sdist(pick.snap.nxt, pick.snap.una) < WIN &
         (nfmt < FMTQ | FMTCHECK = 0) then
        pick.d := pick.snap.qh;
        pick.next := lram[pick.snap.qh];
      else
        pick.d := POOL;
      end;
    elsif pick.age = 3 then
      c := pick.snap;
      if pick.d != POOL then
        d := pick.d;
        assert loc[d] = L_PEND "pick of a descriptor not pending";
        if d = c.qt then
          c.qh := POOL;
          c.qt := POOL;
        else
          c.qh := pick.next;
        end;
        if c.ot = POOL then
          c.oh := d;
        else
          link[c.ot] := d;
        end;
        c.ot := d;
        link[d] := POOL;
        psn[d] := c.nxt;
        c.nxt := (c.nxt + 1) % SEQ;
        refs[d].list := true;
        loc[d] := L_OUT;
        push_fmt(d, true);
      end;
      c.sched := new_sched(c);
      ctx := c;
      if c.sched = S_RING then
        undefine pick;
        pick.valid := false;
        ring_insert();
      else
        undefine pick;
        pick.valid := false;
      end;
    end;
  end;

  -- Walker in flight, one descriptor a cycle
  if walker.valid & walker.granted then
    if !walker.started then
      walker.started := true;
      walker.cur := walker.snap.oh;
    end;
    stop := false;
    if walker.cur = POOL then
      stop := true;
    elsif walker.kind = K_RELEASE then
      if sdist(psn[walker.cur], walker.snap.una) < sdist(walker.cum, walker.snap.una) then
        if room > 0 then
          room := room - 1;
          d := walker.cur;
          assert loc[d] = L_OUT "release of a descriptor not outstanding";
          push_drop(d, R_LIST);
          loc[d] := L_DONE;
          done[ndone] := d;
          ndone := ndone + 1;
          walker.cur := lram[d];
        end;
      else
        stop := true;
      end;
    else
      d := walker.cur;
      assert loc[d] = L_OUT "go-back over a descriptor not outstanding";
      if nfmt < FMTQ then
        push_fmt(d, false);
        if d = walker.snap.ot then
          walker.cur := POOL;
        else
          walker.cur := lram[d];
        end;
      end;
    end;
    if stop then
      c := walker.snap;
      if walker.kind = K_RELEASE then
        c.oh := walker.cur;
        if walker.cur = POOL then
          c.ot := POOL;
        end;
        c.una := walker.cum;
        if c.sched = S_BLOCKED & sdist(c.nxt, c.una) < WIN then
          c.sched := S_RING;
          ring_insert();
        end;
      end;
      ctx := c;
      undefine walker;
      walker.valid := false;
    end;
  end;

  -- Store arbiter: one grant a cycle, held while another client's
  -- read-modify-write or lock is open
  if HOLDWRITE = 0 then
    for k : client_t do
      hold[k] := busy_other(k);
    end;
  end;
  granted := false;
  if walker.valid & !walker.granted & !hold[C_WALK] then
    walker.granted := true;
    walker.started := false;
    walker.snap := ram;
    granted := true;
  end;
  if !granted & pick.valid & !pick.granted & !hold[C_PICK] then
    pick.granted := true;
    pick.age := 0;
    pick.snap := ram;
    granted := true;
  end;
  -- intake is in order, entry 0 the older; its own write still in flight is
  -- forwarded to the next append
  for i : ia_t do
    if !granted & intake[i].valid & !intake[i].granted & !hold[C_INTAKE] then
      intake[i].granted := true;
      intake[i].age := 0;
      intake[i].snap := ram;
      if prev != POOL & !isundefined(fwd.sched) then
        intake[i].snap := fwd;
      end;
      granted := true;
    end;
  end;

  -- Formatter finishes its head command
  if fdone & nfmt > 0 & room > 0 then
    room := room - 1;
    d := fmt[0].d;
    assert loc[d] != L_FREE & fmt[0].gen = gen[d] "formatter reads a freed descriptor";
    if fmt[0].first then
      assert psn[d] = txnext "first sends out of PSN order";
      txnext := (txnext + 1) % SEQ;
    end;
    inflight[d] := inflight[d] - 1;
    for i : 0..FMTQ-1 do
      if i + 1 < nfmt then
        fmt[i] := fmt[i + 1];
      else
        undefine fmt[i];
      end;
    end;
    nfmt := nfmt - 1;
    push_drop(d, R_SEND);
  end;

  -- Initiator layer completes released transactions
  if ndone > 0 & room > 0 then
    room := room - 1;
    push_drop(done[0], R_TXN);
    for i : desc_t do
      if i + 1 < ndone then
        done[i] := done[i + 1];
      else
        undefine done[i];
      end;
    end;
    ndone := ndone - 1;
  end;

  -- New work
  if ulp & left > 0 & nfree0 > 0 & !intake[1].valid then
    d := free[0];
    for i : desc_t do
      if i + 1 < nfree then
        free[i] := free[i + 1];
      else
        undefine free[i];
      end;
    end;
    nfree := nfree - 1;
    assert loc[d] = L_FREE "allocated a descriptor in use";
    loc[d] := L_ALLOC;
    refs[d].txn := true;
    link[d] := POOL;
    left := left - 1;
    if intake[0].valid then
      intake[1].valid := true;
      intake[1].granted := false;
      intake[1].d := d;
    else
      intake[0].valid := true;
      intake[0].granted := false;
      intake[0].d := d;
    end;
  end;

  if on_ring & !pick.valid then
    on_ring := false;
    pick.valid := true;
    pick.granted := false;
  end;

  if !walker.valid then
    if ack > 0 & sdist(txnext, acked) >= ack then
      acked := (acked + ack) % SEQ;
      walker.valid := true;
      walker.granted := false;
      walker.kind := K_RELEASE;
      walker.cum := acked;
    elsif loss & ack = 0 & txnext != acked then
      walker.valid := true;
      walker.granted := false;
      walker.kind := K_GOBACK;
    end;
  end;
end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "pending queue intact"
  !store_idle() | list_ok(ctx.qh, ctx.qt, L_PEND);

invariant "outstanding list intact"
  !store_idle() | list_ok(ctx.oh, ctx.ot, L_OUT);

invariant "free list holds exactly the free descriptors"
  forall d : desc_t do
    (loc[d] = L_FREE) = (exists i : desc_t do i < nfree & free[i] = d end)
  end;

liveness "every request sent, acknowledged and freed"
  left = 0 & nfree = POOL;

-- ----------------------------------------------------------------------------
-- Reached
-- ----------------------------------------------------------------------------

cover "back-to-back appends with forwarding"
  intake[0].valid & intake[0].granted & intake[1].valid & intake[1].granted;

cover "pick held behind an append"
  pick.valid & !pick.granted & intake[0].valid & intake[0].granted;

cover "window closed with work pending"
  ctx.sched = S_BLOCKED;

cover "release reopens a blocked connection"
  walker.valid & walker.granted & walker.kind = K_RELEASE & walker.snap.sched = S_BLOCKED;

cover "two sends of one descriptor in progress"
  exists d : desc_t do refs[d].send >= 2 end;

cover "descriptor reused"
  exists d : desc_t do gen[d] & loc[d] != L_FREE end;

cover "release walk over two descriptors"
  walker.valid & walker.granted & walker.kind = K_RELEASE &
  sdist(walker.cum, walker.snap.una) = 2;

cover "drop queue full"
  ndrop = DROPQ;
