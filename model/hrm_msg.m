-- ============================================================================
-- hrm_msg.m : retry and NACK messages of one connection
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  TXNS      : 2;
  WIN       : 2;
  SEQ       : 8;
  HALF      : SEQ / 2;
  CHAN      : 2;
  KINDS     : 1 << TXNS;

  -- first numbers, close to wraparound
  RSN_INIT  : 6;
  DPSN_INIT : 7;
  RPSN_INIT : 6;
  TPSN_INIT : 7;

  -- rare events, at most RARE of them in one run
  RARE      : 1;
  DUPS      : 1;
  REFUSALS  : 1;
  HOSTERR_I : 1;
  HOSTERR_T : 1;
  TIMEOUTS  : 1;
  RXLOSS    : 1;
  RXLOSS_I  : 1;

  -- connections checked: 0 unordered, 1 ordered, from ORD_LO to ORD_HI
  ORD_LO    : 0;
  ORD_HI    : 1;

  -- next RSN of the target's own requests, of which it sends none here
  TRSN_INIT : 3;

  -- 0 leaves out the progress proof, for runs too large to prove it in time
  PROGRESS  : 1;

  -- protocol rules found by this model, lower to see their counterexamples
  QUIET     : 2;
  FILLSTEP  : 1;
  ACKORDER  : 1;
  PDRSN     : 1;

type
  seq_t    : 0..SEQ-1;
  dist_t   : 0..SEQ-1;
  txn_t    : 0..TXNS-1;
  count_t  : 0..TXNS;
  wpos_t   : 0..WIN-1;
  slot_t   : scalarset(CHAN);

  kind_t   : enum { K_PUSH, K_PULL };
  win_t    : enum { W_DATA, W_REQ };
  status_t : enum { S_OK, S_CIE, S_HOSTERR, S_RHOSTERR, S_TIMEOUT };
  code_t   : enum { C_OK, C_CIE, C_HOSTERR };
  pos_t    : enum { P_NONE, P_RX, P_CIE, P_ACK };
  rpos_t   : enum { R_NONE, R_RX, R_ACK };
  ulp_t    : enum { U_ACCEPT, U_RNR, U_CIE };

  -- RNR slot of one window: the kept packet, held until the window's base
  -- passes it, then passed until the refusal delay has ended
  rfst_t   : enum { RF_NONE, RF_HELD, RF_PASSED };
  rf_t : record
    st      : rfst_t;
    psn     : seq_t;
    refused : boolean;
  end;

  -- initiator to target
  itype_t : enum { I_PUSH, I_PULLREQ, I_FILL, I_FULLRS, I_ACK, I_RNR, I_UNSYNC };
  imsg_t : record
    mtype : itype_t;
    win   : win_t;
    psn   : seq_t;
    psn2  : seq_t;
    sel   : boolean;
    rsn   : seq_t;
    txn   : txn_t;
  end;

  -- target to initiator
  ttype_t : enum { T_ACK, T_RNR, T_RES, T_CIE, T_OOS, T_UNSYNC, T_PDATA,
                   T_PFILL, T_FULLRS };
  tmsg_t : record
    mtype : ttype_t;
    psn   : seq_t;
    psn2  : seq_t;
    sd    : boolean;
    sr    : boolean;
    rsn   : seq_t;
    txn   : txn_t;
    code  : code_t;
  end;

  -- both directions share the channel capacity
  dir_t : enum { D_NONE, D_TGT, D_INI };
  pkt_t : record
    dir : dir_t;
    i   : imsg_t;
    t   : tmsg_t;
  end;

  -- initiator descriptor
  desc_t : record
    kind   : kind_t;
    sent   : boolean;
    psn    : seq_t;
    onlist : boolean;
    acked  : boolean;
    fill   : boolean;
    done   : boolean;
  end;

  ini_t : record
    ordered : boolean;
    dnxt    : seq_t;
    duna    : seq_t;
    rnxt    : seq_t;
    runa    : seq_t;
    rf      : array [win_t] of rf_t;
    isync   : boolean;
    ibase   : seq_t;
    ipos1   : boolean;
    ack_due : boolean;
    rs_pend : boolean;
  end;

  -- target receive context and transaction layer
  rx_t : record
    sync      : boolean;
    dbase     : seq_t;
    dpos      : array [wpos_t] of pos_t;
    drsn      : array [wpos_t] of seq_t;
    rbase     : seq_t;
    rpos      : array [wpos_t] of rpos_t;
    rrsn      : array [wpos_t] of seq_t;
    exp       : seq_t;
    oos_armed : boolean;
    ack_due   : boolean;

    -- ordered: every RSN below ans_next answered other than RNR
    ans_v     : boolean;
    ans_next  : seq_t;

    -- ordered: fills fill_pred + 1 to fill_end - 1, stepped over when the
    -- request fill_pred is admitted or delivered again
    fill_v    : boolean;
    fill_pred : seq_t;
    fill_end  : seq_t;
  end;

  qstate_t : enum { Q_NONE, Q_QUEUED, Q_PARKED, Q_PARKREADY, Q_RESP };
  item_t : record
    st     : qstate_t;
    kind   : kind_t;
    rsn    : seq_t;
    psn    : seq_t;
    code   : code_t;
    tsent  : boolean;
    tpsn   : seq_t;
    tacked : boolean;
    tfill  : boolean;
    report : boolean;
  end;

  tx_t : record
    tnxt    : seq_t;
    tuna    : seq_t;
    rf      : rf_t;
    rs_pend : boolean;
    dq      : array [txn_t] of txn_t;
    dqlen   : count_t;
  end;

  ghost_t : record
    ok   : boolean;
    cie  : boolean;
    skip : boolean;
    ierr : boolean;
    terr : boolean;
    tmo  : boolean;
  end;

var
  ini       : ini_t;
  desc      : array [txn_t] of desc_t;
  rx        : rx_t;
  tx        : tx_t;
  item      : array [txn_t] of item_t;
  ch        : array [slot_t] of pkt_t;
  rare_left   : 0..RARE;
  lost      : boolean;
  lost_i    : boolean;
  ghost     : array [txn_t] of ghost_t;

-- ----------------------------------------------------------------------------
-- Sequence arithmetic
-- ----------------------------------------------------------------------------

function sadd(a : seq_t; k : dist_t) : seq_t;
begin
  return (a + k) % SEQ;
end;

function sdist(a : seq_t; b : seq_t) : dist_t;
begin
  return (a + SEQ - b) % SEQ;
end;

function sge(a : seq_t; b : seq_t) : boolean;
begin
  return sdist(a, b) < HALF;
end;

function smin(a : seq_t; b : seq_t) : seq_t;
begin
  if sge(a, b) then
    return b;
  end;
  return a;
end;

function rsn_of(t : txn_t) : seq_t;
begin
  return (RSN_INIT + t) % SEQ;
end;

function win_of(t : txn_t) : win_t;
begin
  if desc[t].kind = K_PUSH then
    return W_DATA;
  end;
  return W_REQ;
end;

function una_of(w : win_t) : seq_t;
begin
  if w = W_DATA then
    return ini.duna;
  end;
  return ini.runa;
end;

-- ----------------------------------------------------------------------------
-- Refusals, one RNR slot per window
-- ----------------------------------------------------------------------------

procedure rf_clear(var f : rf_t);
begin
  undefine f;
  f.st := RF_NONE;
  f.refused := false;
end;

-- The slot keeps the earliest outstanding packet named by a refusal, and
-- every refusal restarts the delay.
procedure rf_refuse(var f : rf_t; p : seq_t; una : seq_t);
begin
  if f.st != RF_HELD | sdist(p, una) < sdist(f.psn, una) then
    f.st := RF_HELD;
    f.psn := p;
  end;
  f.refused := true;
end;

-- From the kept packet on, loss detection leaves the window alone until the
-- delay has ended. Once the base has passed the kept packet, that is the
-- whole window.
function rf_exempt(f : rf_t; p : seq_t; una : seq_t) : boolean;
begin
  if !f.refused then
    return false;
  end;
  return f.st = RF_PASSED | (f.st = RF_HELD & sdist(p, una) >= sdist(f.psn, una));
end;

-- The base passed the kept packet while the window is refused.
procedure rf_advance(var f : rf_t; una : seq_t);
begin
  if f.refused & f.st = RF_HELD & sdist(f.psn, una) >= HALF then
    f.st := RF_PASSED;
    undefine f.psn;
  end;
end;

-- ----------------------------------------------------------------------------
-- Channels
-- ----------------------------------------------------------------------------

-- A packet that finds its channel full is lost.
procedure send_i(m : imsg_t);
var placed : boolean;
begin
  placed := false;
  for s : slot_t do
    if !placed & ch[s].dir = D_NONE then
      ch[s].dir := D_TGT;
      ch[s].i := m;
      placed := true;
    end;
  end;
end;

procedure send_t(m : tmsg_t);
var placed : boolean;
begin
  placed := false;
  for s : slot_t do
    if !placed & ch[s].dir = D_NONE then
      ch[s].dir := D_INI;
      ch[s].t := m;
      placed := true;
    end;
  end;
end;

function room() : boolean;
begin
  return exists s : slot_t do ch[s].dir = D_NONE end;
end;

procedure take(s : slot_t);
begin
  undefine ch[s];
  ch[s].dir := D_NONE;
end;

procedure nack(mt : ttype_t; t : txn_t; p : seq_t; r : seq_t);
var m : tmsg_t;
begin
  undefine m;
  m.mtype := mt;
  m.txn := t;
  m.psn := p;
  m.rsn := r;
  send_t(m);
end;

-- ----------------------------------------------------------------------------
-- Checks
-- ----------------------------------------------------------------------------

procedure complete(t : txn_t; s : status_t);
begin
  assert !desc[t].done "transaction completed twice";
  switch s
  case S_OK:
    assert ghost[t].ok "OK completion without ULP acceptance";
  case S_CIE:
    assert ghost[t].cie "CIE completion without ULP error";
  case S_HOSTERR:
    assert ghost[t].ierr "host error completion without read error";
  case S_RHOSTERR:
    assert ghost[t].terr "remote host error without read error";
  case S_TIMEOUT:
    assert ghost[t].tmo "timeout completion without timeout";
  end;
  desc[t].done := true;
end;

procedure consume(t : txn_t; ok : boolean);
begin
  if ghost[t].ok | ghost[t].cie then
    assert lost "request delivered twice to the target ULP";
  elsif ini.ordered then
    for u : txn_t do
      if u < t then
        assert ghost[u].ok | ghost[u].cie | ghost[u].skip
          "delivery to the target ULP out of RSN order";
      end;
    end;
  end;
  if ok then
    ghost[t].ok := true;
  else
    ghost[t].cie := true;
  end;
end;

-- ----------------------------------------------------------------------------
-- Initiator
-- ----------------------------------------------------------------------------

procedure ini_emit(t : txn_t);
var m : imsg_t;
begin
  undefine m;
  m.psn := desc[t].psn;
  m.rsn := rsn_of(t);
  m.txn := t;
  if desc[t].fill then
    m.mtype := I_FILL;
    m.win := win_of(t);
  elsif desc[t].kind = K_PUSH then
    m.mtype := I_PUSH;
  else
    m.mtype := I_PULLREQ;
  end;
  send_i(m);
end;

procedure to_fill(t : txn_t);
begin
  desc[t].fill := true;
  desc[t].acked := false;
end;

procedure set_acked(t : txn_t);
begin
  desc[t].acked := true;
  if desc[t].kind = K_PUSH & !desc[t].fill & !desc[t].done then
    complete(t, S_OK);
  end;
end;

procedure release(t : txn_t);
begin
  if !desc[t].acked then
    set_acked(t);
  end;
  desc[t].onlist := false;
  desc[t].acked := false;
  desc[t].fill := false;
  undefine desc[t].psn;
end;

function find_psn(w : win_t; p : seq_t) : count_t;
begin
  for t : txn_t do
    if desc[t].onlist & win_of(t) = w & desc[t].psn = p then
      return t;
    end;
  end;
  return TXNS;
end;

procedure ini_ack_win(w : win_t; cum : seq_t; sel : boolean);
var una : seq_t;
    nxt : seq_t;
    d   : dist_t;
    t   : count_t;
begin
  if w = W_DATA then
    una := ini.duna;
    nxt := ini.dnxt;
  else
    una := ini.runa;
    nxt := ini.rnxt;
  end;
  d := sdist(cum, una);
  if d >= HALF then
    return;
  end;
  assert d <= sdist(nxt, una) "ACK beyond the next PSN";

  -- cumulative release
  for u : txn_t do
    if desc[u].onlist & win_of(u) = w then
      if sdist(desc[u].psn, una) < d then
        release(u);
      end;
    end;
  end;
  if w = W_DATA then
    ini.duna := cum;
  else
    ini.runa := cum;
  end;
  rf_advance(ini.rf[w], cum);

  -- selective bit for cum + 1
  if sel then
    assert sdist(sadd(cum, 1), cum) < sdist(nxt, cum) "selective ACK of an unsent PSN";
    t := find_psn(w, sadd(cum, 1));
    assert t < TXNS "selective ACK of a released PSN";
    if !desc[t].acked then
      set_acked(t);
    end;
  end;
end;

function nack_match(m : tmsg_t) : boolean;
begin
  return desc[m.txn].onlist & !desc[m.txn].acked & desc[m.txn].psn = m.psn;
end;

procedure ini_recv(m : tmsg_t; credit : boolean);
var t : txn_t;
    d : dist_t;
    r : imsg_t;
begin
  switch m.mtype
  case T_ACK:
    ini_ack_win(W_DATA, m.psn, m.sd);
    ini_ack_win(W_REQ, m.psn2, m.sr);

  case T_RNR, T_RES:
    t := m.txn;
    assert desc[t].sent & m.rsn = rsn_of(t) "NACK for an unsent transaction";
    if m.mtype = T_RNR then
      assert desc[t].kind = K_PUSH "RNR NACK for a pull request";
    else
      assert desc[t].kind = K_PULL "RESOURCE NACK for a push";
    end;
    if nack_match(m) then
      rf_refuse(ini.rf[win_of(t)], m.psn, una_of(win_of(t)));
    end;

  case T_CIE:
    t := m.txn;
    assert desc[t].sent & desc[t].kind = K_PUSH & m.rsn = rsn_of(t) "CIE NACK for no push";
    if nack_match(m) & !desc[t].fill then
      complete(t, S_CIE);
      to_fill(t);
    end;

  -- resending from the expected RSN is left to the timer
  case T_OOS:
    assert ini.ordered & sdist(m.rsn, RSN_INIT) <= TXNS "OOS NACK with no valid RSN";

  case T_UNSYNC:
    ini.rs_pend := true;

  case T_FULLRS:
    if !ini.isync then
      assert m.rsn = TRSN_INIT "full RESYNC names an RSN its sender never sends again";
      ini.isync := true;
      ini.ibase := m.psn;
      ini.ipos1 := false;
    end;

  case T_PDATA, T_PFILL:
    if !ini.isync then
      undefine r;
      r.mtype := I_UNSYNC;
      send_i(r);
      return;
    end;
    d := sdist(m.psn, ini.ibase);
    if d >= HALF | (d = 1 & ini.ipos1) then
      ini.ack_due := true;
      return;
    end;
    assert d < WIN "pull data beyond the receive window";
    if m.mtype = T_PFILL then
      assert lost_i "pull-data fill without a loss of the receive state";
    end;
    if !credit then
      rare_left := rare_left - 1;
      undefine r;
      r.mtype := I_RNR;
      r.txn := m.txn;
      r.psn := m.psn;
      send_i(r);
      return;
    end;
    if d = 0 then
      ini.ibase := sadd(ini.ibase, 1);
      if ini.ipos1 then
        ini.ibase := sadd(ini.ibase, 1);
      end;
      ini.ipos1 := false;
    else
      ini.ipos1 := true;
    end;
    ini.ack_due := true;
    if m.mtype = T_PFILL then
      return;
    end;

    -- acknowledged at admission, stale data then discarded
    t := m.txn;
    assert desc[t].kind = K_PULL "pull data for a push";
    if !desc[t].done then
      assert desc[t].sent "pull data for an unsent pull";
      switch m.code
      case C_OK:
        complete(t, S_OK);
      case C_CIE:
        complete(t, S_CIE);
      case C_HOSTERR:
        complete(t, S_RHOSTERR);
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Target
-- ----------------------------------------------------------------------------

procedure shift_data();
begin
  while rx.dpos[0] = P_ACK do
    for i : wpos_t do
      if i < WIN - 1 then
        rx.dpos[i] := rx.dpos[i + 1];
        if isundefined(rx.drsn[i + 1]) then
          undefine rx.drsn[i];
        else
          rx.drsn[i] := rx.drsn[i + 1];
        end;
      end;
    end;
    rx.dpos[WIN - 1] := P_NONE;
    undefine rx.drsn[WIN - 1];
    rx.dbase := sadd(rx.dbase, 1);
  end;
end;

procedure shift_req();
begin
  while rx.rpos[0] = R_ACK do
    for i : wpos_t do
      if i < WIN - 1 then
        rx.rpos[i] := rx.rpos[i + 1];
        if isundefined(rx.rrsn[i + 1]) then
          undefine rx.rrsn[i];
        else
          rx.rrsn[i] := rx.rrsn[i + 1];
        end;
      end;
    end;
    rx.rpos[WIN - 1] := R_NONE;
    undefine rx.rrsn[WIN - 1];
    rx.rbase := sadd(rx.rbase, 1);
  end;
end;

function sless(a : seq_t; b : seq_t) : boolean;
begin
  return a != b & sge(b, a);
end;

-- On an ordered connection a pull request is acknowledged only once every
-- earlier RSN is, so the sender never holds an acknowledged request above
-- an unacknowledged one in the other window.
procedure promote_req();
var limit : seq_t;
begin
  limit := rx.exp;
  for i : wpos_t do
    if rx.dpos[i] = P_RX | rx.dpos[i] = P_CIE then
      if sless(rx.drsn[i], limit) then
        limit := rx.drsn[i];
      end;
    end;
  end;
  for i : wpos_t do
    if rx.rpos[i] = R_RX then
      if sless(rx.rrsn[i], limit) then
        rx.rpos[i] := R_ACK;
        undefine rx.rrsn[i];
        rx.ack_due := true;
      end;
    end;
  end;
  shift_req();
end;

-- The expected RSN passes a request, and a recorded run of fills behind it
function step_of(e : seq_t) : seq_t;
begin
  if FILLSTEP > 0 & rx.fill_v & rx.fill_pred = e & ini.ordered then
    return rx.fill_end;
  end;
  return sadd(e, 1);
end;

procedure rx_step();
var e : seq_t;
begin
  e := step_of(rx.exp);
  if !rx.fill_v then
    undefine rx.fill_pred;
    undefine rx.fill_end;
  end;
  rx.exp := e;
end;

-- An answer other than RNR settles every RSN up to its own, and a
-- recorded run behind a settled request is no longer needed
procedure ans_update(r : seq_t);
begin
  if !rx.sync | !ini.ordered then
    return;
  end;
  if !rx.ans_v | sge(r, rx.ans_next) then
    rx.ans_v := true;
    rx.ans_next := sadd(r, 1);
  end;
  if rx.fill_v & sge(r, rx.fill_pred) then
    rx.fill_v := false;
    undefine rx.fill_pred;
    undefine rx.fill_end;
  end;
end;

-- A refusal that moves the expected RSN back shows that every RSN below it
-- was answered other than RNR
procedure rnr_rewind(r : seq_t);
begin
  if sless(r, rx.exp) then
    rx.exp := r;
    if FILLSTEP > 0 then
      rx.ans_v := true;
      rx.ans_next := r;
    end;
  end;
end;

procedure enqueue(t : txn_t; k : kind_t; r : seq_t; p : seq_t);
begin
  assert item[t].st = Q_NONE "second target record for one transaction";
  item[t].st := Q_QUEUED;
  item[t].kind := k;
  item[t].rsn := r;
  item[t].psn := p;
  item[t].report := k = K_PUSH | (ini.ordered & rx.fill_v);
  tx.dq[tx.dqlen] := t;
  tx.dqlen := tx.dqlen + 1;
end;

procedure tgt_request(m : imsg_t; credit : boolean);
var settled : boolean;
    w      : win_t;
    base   : seq_t;
    d      : dist_t;
    marked : boolean;
    m2     : tmsg_t;
begin
  if !rx.sync then
    undefine m2;
    m2.mtype := T_UNSYNC;
    send_t(m2);
    return;
  end;

  settled := false;

  -- window check
  if m.mtype = I_PUSH then
    w := W_DATA;
  elsif m.mtype = I_PULLREQ then
    w := W_REQ;
  else
    w := m.win;
  end;
  if w = W_DATA then
    base := rx.dbase;
  else
    base := rx.rbase;
  end;
  d := sdist(m.psn, base);
  if d >= HALF then
    rx.ack_due := true;
    return;
  end;
  assert d < WIN "packet beyond the receive window";

  -- duplicates
  if w = W_DATA then
    marked := rx.dpos[d] != P_NONE;
  else
    marked := rx.rpos[d] != R_NONE;
  end;
  if marked then
    if w = W_DATA & rx.dpos[d] = P_CIE then
      if m.mtype = I_PUSH then
        nack(T_CIE, m.txn, m.psn, m.rsn);
      elsif m.mtype = I_FILL then
        rx.dpos[d] := P_ACK;
        undefine rx.drsn[d];
        shift_data();
        rx.ack_due := true;
      end;
    else
      rx.ack_due := true;
    end;
    return;
  end;

  -- RSN order
  if ini.ordered & m.rsn != rx.exp then
    assert sge(m.rsn, rx.exp) "new PSN with an RSN already passed";
    if rx.oos_armed then
      undefine m2;
      m2.mtype := T_OOS;
      m2.rsn := rx.exp;
      send_t(m2);
      rx.oos_armed := false;
    end;
    return;
  end;

  -- A refusal of a request still with the ULP moves the expected RSN back
  -- below a fill that the sender has released. A fill that is not known to
  -- be safe is recorded so that the target steps over it again, and one
  -- that cannot be recorded waits.
  if FILLSTEP > 0 & ini.ordered & m.mtype = I_FILL then
    if rx.ans_v & rx.ans_next = rx.exp then
      rx.ans_next := step_of(rx.exp);
      settled := rx.fill_v & rx.fill_pred = rx.exp;
    elsif !rx.fill_v then
      rx.fill_v := true;
      rx.fill_pred := sdist(rx.exp, 1);
      rx.fill_end := sadd(rx.exp, 1);
    elsif rx.fill_pred = rx.exp then
      rx.fill_pred := sdist(rx.exp, 1);
    elsif rx.fill_end = rx.exp then
      rx.fill_end := sadd(rx.exp, 1);
    else
      return;
    end;
  end;

  -- admission
  switch m.mtype
  case I_PUSH:
    if !credit then
      rare_left := rare_left - 1;
      nack(T_RNR, m.txn, m.psn, m.rsn);
      return;
    end;
    rx.dpos[d] := P_RX;
    rx.drsn[d] := m.rsn;
    enqueue(m.txn, K_PUSH, m.rsn, m.psn);
  case I_PULLREQ:
    if !credit then
      rare_left := rare_left - 1;
      nack(T_RES, m.txn, m.psn, m.rsn);
      return;
    end;
    if ini.ordered & ACKORDER > 0 then
      rx.rpos[d] := R_RX;
      rx.rrsn[d] := m.rsn;
    else
      rx.rpos[d] := R_ACK;
      shift_req();
      rx.ack_due := true;
    end;
    enqueue(m.txn, K_PULL, m.rsn, m.psn);
  case I_FILL:
    if w = W_DATA then
      rx.dpos[d] := P_ACK;
      shift_data();
    else
      rx.rpos[d] := R_ACK;
      shift_req();
    end;
    rx.ack_due := true;
    if ini.ordered then
      ghost[m.txn].skip := true;
    end;
  end;
  if ini.ordered then
    rx_step();
  end;
  if settled then
    rx.fill_v := false;
    undefine rx.fill_pred;
    undefine rx.fill_end;
  end;
end;

procedure tgt_recv(m : imsg_t; credit : boolean);
var d : dist_t;
    t : txn_t;
begin
  switch m.mtype
  case I_ACK:
    d := sdist(m.psn, tx.tuna);
    if d >= HALF then
      return;
    end;
    assert d <= sdist(tx.tnxt, tx.tuna) "pull data ACK beyond the next PSN";
    for u : txn_t do
      if item[u].st = Q_RESP & item[u].tsent then
        if sdist(item[u].tpsn, tx.tuna) < d then
          undefine item[u];
          item[u].st := Q_NONE;
        end;
      end;
    end;
    tx.tuna := m.psn;
    rf_advance(tx.rf, tx.tuna);

    -- selective bit for tuna + 1
    if m.sel then
      assert sdist(sadd(m.psn, 1), m.psn) < sdist(tx.tnxt, m.psn) "selective ACK of unsent pull data";
      for u : txn_t do
        if item[u].st = Q_RESP & item[u].tsent then
          if item[u].tpsn = sadd(m.psn, 1) then
            item[u].tacked := true;
            undefine item[u].code;
          end;
        end;
      end;
    end;

  case I_RNR:
    t := m.txn;
    if item[t].st = Q_RESP & item[t].tsent & item[t].tpsn = m.psn & !item[t].tacked then
      rf_refuse(tx.rf, m.psn, tx.tuna);
    end;

  case I_UNSYNC:
    tx.rs_pend := true;

  case I_FULLRS:
    if !rx.sync then
      rx.sync := true;
      rx.dbase := m.psn;
      rx.rbase := m.psn2;
      for i : wpos_t do
        rx.dpos[i] := P_NONE;
        rx.rpos[i] := R_NONE;
      end;
      if ini.ordered then
        rx.exp := m.rsn;
        rx.oos_armed := true;
      end;
      rx.ans_v := false;
      rx.fill_v := false;
      undefine rx.ans_next;
      undefine rx.fill_pred;
      undefine rx.fill_end;
    end;

  else
    tgt_request(m, credit);
  end;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

ruleset ordv : ORD_LO..ORD_HI; mix : 0..KINDS-1 do
startstate "open"
var bits : 0..KINDS-1;
    ord  : boolean;
begin
  ord := ordv = 1;
  undefine ini;
  undefine desc;
  undefine rx;
  undefine tx;
  undefine item;
  undefine ch;
  undefine ghost;

  ini.ordered := ord;
  ini.dnxt := DPSN_INIT;
  ini.duna := DPSN_INIT;
  ini.rnxt := RPSN_INIT;
  ini.runa := RPSN_INIT;
  for w : win_t do
    rf_clear(ini.rf[w]);
  end;
  ini.isync := true;
  ini.ibase := TPSN_INIT;
  ini.ipos1 := false;
  ini.ack_due := false;
  ini.rs_pend := false;

  for t : txn_t do
    desc[t].sent := false;
    desc[t].onlist := false;
    desc[t].acked := false;
    desc[t].fill := false;
    desc[t].done := false;
    item[t].st := Q_NONE;
    ghost[t].ok := false;
    ghost[t].cie := false;
    ghost[t].skip := false;
    ghost[t].ierr := false;
    ghost[t].terr := false;
    ghost[t].tmo := false;
  end;
  bits := mix;
  for t : txn_t do
    if bits % 2 = 0 then
      desc[t].kind := K_PUSH;
    else
      desc[t].kind := K_PULL;
    end;
    bits := bits / 2;
  end;

  rx.sync := true;
  rx.dbase := DPSN_INIT;
  rx.rbase := RPSN_INIT;
  for i : wpos_t do
    rx.dpos[i] := P_NONE;
    rx.rpos[i] := R_NONE;
  end;
  rx.ans_v := false;
  if ord then
    rx.exp := RSN_INIT;
    rx.oos_armed := true;
    rx.ans_v := true;
    rx.ans_next := RSN_INIT;
  end;
  rx.ack_due := false;
  rx.fill_v := false;

  tx.tnxt := TPSN_INIT;
  tx.tuna := TPSN_INIT;
  rf_clear(tx.rf);
  tx.rs_pend := false;
  tx.dqlen := 0;

  for s : slot_t do
    ch[s].dir := D_NONE;
  end;

  rare_left := RARE;
  lost := false;
  lost_i := false;
end;
end;

-- ----------------------------------------------------------------------------
-- Initiator rules
-- ----------------------------------------------------------------------------

function first_ready(t : txn_t) : boolean;
begin
  for u : txn_t do
    if u < t & !desc[u].sent then
      if ini.ordered | desc[u].kind = desc[t].kind then
        return false;
      end;
    end;
  end;
  if desc[t].kind = K_PUSH then
    return sdist(ini.dnxt, ini.duna) < WIN;
  end;
  return sdist(ini.rnxt, ini.runa) < WIN;
end;

procedure host_error(t : txn_t);
begin
  rare_left := rare_left - 1;
  ghost[t].ierr := true;
  complete(t, S_HOSTERR);
  to_fill(t);
end;

ruleset t : txn_t; err : boolean do

  rule "initiator sends a request"
    !desc[t].sent & first_ready(t) &
    (!err | (HOSTERR_I > 0 & rare_left > 0 & desc[t].kind = K_PUSH))
  ==>
  begin
    desc[t].sent := true;
    desc[t].onlist := true;
    if desc[t].kind = K_PUSH then
      desc[t].psn := ini.dnxt;
      ini.dnxt := sadd(ini.dnxt, 1);
    else
      desc[t].psn := ini.rnxt;
      ini.rnxt := sadd(ini.rnxt, 1);
    end;
    if err then
      host_error(t);
    else
      ini_emit(t);
    end;
  end;

  -- Any loss detection (RACK, TLP, RTO, NACK, bitmap) may pick the packet,
  -- except in a refused window from its kept packet on.
  rule "initiator retransmits"
    desc[t].onlist & !desc[t].acked &
    !rf_exempt(ini.rf[win_of(t)], desc[t].psn, una_of(win_of(t))) &
    (!err | (HOSTERR_I > 0 & rare_left > 0 & desc[t].kind = K_PUSH & !desc[t].fill))
  ==>
  begin
    if err then
      host_error(t);
    else
      ini_emit(t);
    end;
  end;

end;

ruleset w : win_t do

  -- Only the kept packet is sent again when the delay ends.
  rule "initiator refusal delay ends"
    ini.rf[w].refused
  ==>
  var k : count_t;
  begin
    if ini.rf[w].st = RF_HELD then
      k := find_psn(w, ini.rf[w].psn);
      assert k < TXNS "kept packet no longer on its window";
      if !desc[k].acked then
        ini_emit(k);
      end;
    end;
    rf_clear(ini.rf[w]);
  end;

end;

ruleset t : txn_t do
  rule "initiator pull times out"
    TIMEOUTS > 0 & rare_left > 0 & desc[t].kind = K_PULL & desc[t].sent & !desc[t].done
  ==>
  begin
    rare_left := rare_left - 1;
    ghost[t].tmo := true;
    complete(t, S_TIMEOUT);
    if desc[t].onlist & !desc[t].acked then
      to_fill(t);
    end;
  end;

end;

rule "initiator sends a full RESYNC"
  ini.rs_pend
==>
var m : imsg_t;
    r : count_t;
begin
  r := TXNS;
  for t : txn_t do
    if r = TXNS & ((desc[t].onlist & !desc[t].acked) | !desc[t].sent) then
      r := t;
    end;
  end;
  undefine m;
  m.mtype := I_FULLRS;
  m.psn := ini.duna;
  m.psn2 := ini.runa;
  m.rsn := (RSN_INIT + r) % SEQ;
  send_i(m);
  ini.rs_pend := false;

  -- fill what was acknowledged above the values sent, resend the rest
  for t : txn_t do
    if desc[t].onlist & desc[t].acked then
      to_fill(t);
    end;
  end;
end;

-- ACKs leave in the step that makes them due; coalescing is covered by loss.
procedure ini_flush_ack();
var m : imsg_t;
begin
  if ini.ack_due then
    undefine m;
    m.mtype := I_ACK;
    m.psn := ini.ibase;
    m.sel := ini.ipos1;
    send_i(m);
    ini.ack_due := false;
  end;
end;

-- The initiator's receive side, which holds the pull-data window here, is
-- lost only after a packet lifetime in which the initiator sent nothing.
function quiet_i() : boolean;
begin
  for s : slot_t do
    if ch[s].dir = D_TGT then
      return false;
    end;
    if ch[s].dir = D_INI & ch[s].t.mtype = T_FULLRS then
      return false;
    end;
  end;
  return true;
end;

rule "initiator loses its receive state"
  RXLOSS_I > 0 & rare_left > 0 & ini.isync & quiet_i()
==>
begin
  rare_left := rare_left - 1;
  lost_i := true;
  ini.isync := false;
  undefine ini.ibase;
  undefine ini.ipos1;
  ini.ack_due := false;
end;

ruleset s : slot_t; credit : boolean do
  rule "initiator receives"
    ch[s].dir = D_INI & (credit | (REFUSALS > 0 & rare_left > 0 & ch[s].t.mtype = T_PDATA))
  ==>
  var m : tmsg_t;
  begin
    m := ch[s].t;
    take(s);
    ini_recv(m, credit);
    ini_flush_ack();
  end;
end;

-- ----------------------------------------------------------------------------
-- Target rules
-- ----------------------------------------------------------------------------

procedure tgt_flush_ack();
var m : tmsg_t;
begin
  if rx.sync & ini.ordered then
    promote_req();
  end;
  if !rx.ack_due then
    return;
  end;
  undefine m;
  m.mtype := T_ACK;
  m.psn := rx.dbase;
  m.psn2 := rx.rbase;
  m.sd := rx.dpos[1] = P_ACK;
  m.sr := rx.rpos[1] = R_ACK;
  send_t(m);
  rx.ack_due := false;
end;

rule "target OOS interval ends"
  ini.ordered & rx.sync & !rx.oos_armed
==>
begin
  rx.oos_armed := true;
end;

-- The receiver stays silent for a packet lifetime before it is set up again,
-- so nothing it sent earlier and no full RESYNC is still on the way.
function quiet() : boolean;
begin
  if QUIET = 0 then
    return true;
  end;
  for s : slot_t do
    if ch[s].dir = D_INI then
      return false;
    end;
    if ch[s].dir = D_TGT & QUIET > 1 then
      if ch[s].i.mtype = I_FULLRS then
        return false;
      end;
    end;
  end;
  return true;
end;

rule "target loses its receive state"
  RXLOSS > 0 & rare_left > 0 & tx.dqlen = 0 &
  (forall u : txn_t do item[u].st = Q_NONE end) & quiet()
==>
begin
  rare_left := rare_left - 1;
  lost := true;
  undefine rx;
  rx.sync := false;
  rx.ack_due := false;
end;

ruleset s : slot_t; credit : boolean do
  rule "target receives"
    ch[s].dir = D_TGT &
    (credit | (REFUSALS > 0 & rare_left > 0 & (ch[s].i.mtype = I_PUSH | ch[s].i.mtype = I_PULLREQ)))
  ==>
  var m : imsg_t;
  begin
    m := ch[s].i;
    take(s);
    tgt_recv(m, credit);
    tgt_flush_ack();
  end;
end;

-- A request admitted before an earlier refusal must be refused too.
function head_stale() : boolean;
begin
  return ini.ordered & sge(item[tx.dq[0]].rsn, rx.exp);
end;

ruleset o : ulp_t do
  rule "target ULP takes the head request"
    tx.dqlen > 0 & (o = U_RNR | !head_stale())
  ==>
  var t      : txn_t;
      d      : dist_t;
  begin
    t := tx.dq[0];
    for i : txn_t do
      if i + 1 < tx.dqlen then
        tx.dq[i] := tx.dq[i + 1];
      else
        undefine tx.dq[i];
      end;
    end;
    tx.dqlen := tx.dqlen - 1;

    if item[t].kind = K_PUSH then
      d := sdist(item[t].psn, rx.dbase);
      assert d < WIN & rx.dpos[d] = P_RX "queued push not held in the window";
      switch o
      case U_ACCEPT:
        consume(t, true);
        ans_update(item[t].rsn);
        rx.dpos[d] := P_ACK;
        undefine rx.drsn[d];
        shift_data();
        rx.ack_due := true;
      case U_CIE:
        consume(t, false);
        ans_update(item[t].rsn);
        rx.dpos[d] := P_CIE;
        nack(T_CIE, t, item[t].psn, item[t].rsn);
      case U_RNR:
        rx.dpos[d] := P_NONE;
        undefine rx.drsn[d];
        nack(T_RNR, t, item[t].psn, item[t].rsn);
        if ini.ordered then
          rnr_rewind(item[t].rsn);
        end;
      end;
      undefine item[t];
      item[t].st := Q_NONE;
    else
      switch o
      case U_ACCEPT:
        consume(t, true);
        if item[t].report then
          ans_update(item[t].rsn);
        end;
        item[t].st := Q_RESP;
        item[t].code := C_OK;
        item[t].tsent := false;
        undefine item[t].psn;
        undefine item[t].report;
      case U_CIE:
        consume(t, false);
        if item[t].report then
          ans_update(item[t].rsn);
        end;
        item[t].st := Q_RESP;
        item[t].code := C_CIE;
        item[t].tsent := false;
        undefine item[t].psn;
        undefine item[t].report;
      case U_RNR:
        item[t].st := Q_PARKED;
        if ini.ordered then
          rnr_rewind(item[t].rsn);
        end;
      end;
    end;
    tgt_flush_ack();
  end;
end;

ruleset t : txn_t do

  rule "target pull retry delay ends"
    item[t].st = Q_PARKED
  ==>
  begin
    if ini.ordered then
      item[t].st := Q_PARKREADY;
    else
      item[t].st := Q_NONE;
      enqueue(t, K_PULL, item[t].rsn, item[t].psn);
    end;
  end;

  rule "target re-delivers a parked pull"
    item[t].st = Q_PARKREADY & rx.sync & item[t].rsn = rx.exp
  ==>
  var r : seq_t;
      p : seq_t;
  begin
    r := item[t].rsn;
    p := item[t].psn;
    item[t].st := Q_NONE;
    enqueue(t, K_PULL, r, p);
    item[t].report := true;
    rx_step();
    tgt_flush_ack();
  end;

end;

procedure tgt_emit(t : txn_t);
var m : tmsg_t;
begin
  undefine m;
  if item[t].tfill then
    m.mtype := T_PFILL;
  else
    m.mtype := T_PDATA;
    m.code := item[t].code;
  end;
  m.psn := item[t].tpsn;
  m.rsn := item[t].rsn;
  m.txn := t;
  send_t(m);
end;

function find_tpsn(p : seq_t) : count_t;
begin
  for u : txn_t do
    if item[u].st = Q_RESP & item[u].tsent then
      if item[u].tpsn = p then
        return u;
      end;
    end;
  end;
  return TXNS;
end;

rule "target pull-data refusal delay ends"
  tx.rf.refused
==>
var k : count_t;
begin
  if tx.rf.st = RF_HELD then
    k := find_tpsn(tx.rf.psn);
    assert k < TXNS "kept pull data no longer outstanding";
    if !item[k].tacked then
      tgt_emit(k);
    end;
  end;
  rf_clear(tx.rf);
end;

-- Pull data and their fills never supply the RSN of a full RESYNC. The
-- target has no requests of its own here, so the RSN is its next one.
rule "target sends a full RESYNC"
  tx.rs_pend
==>
var m : tmsg_t;
    r : seq_t;
    best : dist_t;
begin
  r := TRSN_INIT;
  if PDRSN = 0 then
    best := WIN;
    for u : txn_t do
      if item[u].st = Q_RESP & item[u].tsent & (item[u].tacked | item[u].tfill) then
        if sdist(item[u].tpsn, tx.tuna) < best then
          best := sdist(item[u].tpsn, tx.tuna);
          r := item[u].rsn;
        end;
      end;
    end;
  end;
  undefine m;
  m.mtype := T_FULLRS;
  m.psn := tx.tuna;
  m.rsn := r;
  send_t(m);
  tx.rs_pend := false;

  -- fill what was acknowledged above the base sent, resend the rest
  for u : txn_t do
    if item[u].st = Q_RESP & item[u].tsent & item[u].tacked then
      item[u].tacked := false;
      item[u].tfill := true;
      undefine item[u].code;
    end;
  end;
end;

ruleset t : txn_t; err : boolean do

  -- First send, or loss detection outside a refused window's kept packet on.
  rule "target sends pull data"
    item[t].st = Q_RESP &
    ((!item[t].tsent & sdist(tx.tnxt, tx.tuna) < WIN) |
     (item[t].tsent & !item[t].tacked & !rf_exempt(tx.rf, item[t].tpsn, tx.tuna))) &
    (!err | (HOSTERR_T > 0 & rare_left > 0 & (!item[t].tsent | !item[t].tfill) & item[t].code = C_OK))
  ==>
  begin
    if !item[t].tsent then
      item[t].tsent := true;
      item[t].tpsn := tx.tnxt;
      item[t].tacked := false;
      item[t].tfill := false;
      tx.tnxt := sadd(tx.tnxt, 1);
    end;
    if err then
      rare_left := rare_left - 1;
      ghost[t].terr := true;
      item[t].code := C_HOSTERR;
    else
      tgt_emit(t);
    end;
  end;

end;

-- ----------------------------------------------------------------------------
-- Channel faults
-- ----------------------------------------------------------------------------

ruleset s : slot_t do
  rule "lose a packet"
    ch[s].dir != D_NONE
  ==>
  begin
    take(s);
  end;

  rule "duplicate a packet"
    ch[s].dir != D_NONE & room() & DUPS > 0 & rare_left > 0
  ==>
  var p      : pkt_t;
      placed : boolean;
  begin
    rare_left := rare_left - 1;
    p := ch[s];
    placed := false;
    for u : slot_t do
      if !placed & ch[u].dir = D_NONE then
        ch[u] := p;
        placed := true;
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

-- Marks the finished state as a legal end for the stuck-state check.
rule "all transactions finished"
  forall t : txn_t do desc[t].done & !desc[t].onlist end
==>
begin
end;

invariant "data window"
  sdist(ini.dnxt, ini.duna) <= WIN;

invariant "request window"
  sdist(ini.rnxt, ini.runa) <= WIN;

invariant "pull data window"
  sdist(tx.tnxt, tx.tuna) <= WIN;

-- Once nothing is left at the target, an ordered receiver expects the next
-- new RSN
invariant "expected RSN caught up"
  !(ini.ordered & rx.sync &
    forall t : txn_t do
      desc[t].done & !desc[t].onlist &
      (item[t].st = Q_NONE | item[t].st = Q_RESP)
    end) |
  rx.exp = (RSN_INIT + TXNS) % SEQ;

liveness "every transaction completes and is released"
  PROGRESS = 0 | forall t : txn_t do desc[t].done & !desc[t].onlist end;

-- ----------------------------------------------------------------------------
-- Reached
-- ----------------------------------------------------------------------------

function in_flight_t(mt : ttype_t) : boolean;
begin
  return exists s : slot_t do ch[s].dir = D_INI & ch[s].t.mtype = mt end;
end;

function in_flight_i(mt : itype_t) : boolean;
begin
  return exists s : slot_t do ch[s].dir = D_TGT & ch[s].i.mtype = mt end;
end;

-- the covers of RSN order need an ordered connection in the run
cover "OOS NACK in flight"
  ORD_HI = 0 | in_flight_t(T_OOS);

cover "RESOURCE NACK in flight"
  in_flight_t(T_RES);

cover "UNSYNC NACK in flight"
  in_flight_t(T_UNSYNC);

cover "error pull data in flight"
  exists s : slot_t do
    ch[s].dir = D_INI & ch[s].t.mtype = T_PDATA & ch[s].t.code != C_OK
  end;

-- needs two packets in flight
cover "RNR NACK in flight after the push was admitted again"
  CHAN = 1 |
  exists s : slot_t do
    ch[s].dir = D_INI & ch[s].t.mtype = T_RNR & item[ch[s].t.txn].st = Q_QUEUED
  end;

cover "CIE record held for a push"
  rx.sync & exists i : wpos_t do rx.dpos[i] = P_CIE end;

cover "pull request acknowledgment held for an earlier RSN"
  ACKORDER = 0 | ORD_HI = 0 | (rx.sync & exists i : wpos_t do rx.rpos[i] = R_RX end);

cover "parked pull waits for the expected RSN"
  ORD_HI = 0 | exists t : txn_t do item[t].st = Q_PARKREADY end;

cover "expected RSN back at the request a recorded fill run follows"
  FILLSTEP = 0 | ORD_HI = 0 | (ini.ordered & rx.sync & rx.fill_v & rx.exp = rx.fill_pred);

cover "host-read error fill outstanding"
  exists t : txn_t do ghost[t].ierr & desc[t].fill & desc[t].onlist end;

cover "acknowledged push turned into a fill by a full RESYNC"
  exists t : txn_t do ghost[t].ok & desc[t].fill end;

cover "receiver synchronized again"
  lost & rx.sync;

cover "late pull data after a timeout"
  exists t : txn_t do ghost[t].tmo & item[t].st = Q_RESP end;

cover "full RESYNC in flight"
  in_flight_i(I_FULLRS);

cover "push-data and request windows refused at once"
  ini.rf[W_DATA].refused & ini.rf[W_REQ].refused;

cover "pull-data window refused"
  tx.rf.refused;

-- needs a copy in flight when the refusal arrives
cover "kept packet acknowledged before its delay ended"
  CHAN = 1 |
  ini.rf[W_DATA].st = RF_PASSED | ini.rf[W_REQ].st = RF_PASSED | tx.rf.st = RF_PASSED;

cover "pull-data fill outstanding"
  exists t : txn_t do item[t].st = Q_RESP & item[t].tsent & item[t].tfill end;

cover "initiator receive side synchronized again"
  lost_i & ini.isync;
