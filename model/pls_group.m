-- SIZES
const
  NS: 3;                              -- sockets: 0 system master, 1 relay, 2 member
  EM: 4;                              -- epoch modulus
  CAP: 4;                             -- messages in flight on one link
  MQ: 6;                              -- member's downward queue and link
  HOLD: 4;                            -- messages waiting for a link to come up
  LBQ: 6;                             -- loopback of one group master
  NL: 4;                              -- links
  UQ: 2;                              -- relay's upward LockReq queue, one per requester of the group
  SPARE: 2;                           -- upward credits kept for acknowledgements, Unlock and Fault
  AQ: 4;                              -- relay's upward answers waiting behind a Fault

type
  sock_t: 0..NS-1;
  stuck_t: 0..NS;                     -- NS names no socket
  child_t: 0..1;                      -- children of the system master
  member_t: 1..2;                     -- members of the relayed group
  epoch_t: 0..EM-1;
  link_t: 0..NL-1;

  mtype_t: enum {LockReq, Deny, StopReq, StopAck, Grant, Unlock, Flush,
                 FlushAck, Abort, AbortAck, Resume, Init, InitAck, Fault};

  msg_t: record
    mt: mtype_t;
    epoch: epoch_t;                   -- the lost one's in Fault, the Init's number in Init and InitAck
    who: sock_t;                      -- requester, holder, or far socket of Fault
    flag: boolean;                    -- debt of Unlock, committed of AbortAck
    debt: boolean;                    -- AbortAck
    stuck: stuck_t;                   -- AbortAck
    lost: mtype_t;                    -- Fault
  end;

  chan_t: record
    n: 0..MQ;
    q: array [0..MQ-1] of msg_t;
    replayed: array [0..MQ-1] of boolean;
  end;

  hold_t: record
    n: 0..HOLD;
    q: array [0..HOLD-1] of msg_t;
  end;

  -- One queue per group master carries both directions, so each entry says
  -- whether it goes up to the master or down to the socket.
  loop_t: record
    n: 0..LBQ;
    q: array [0..LBQ-1] of msg_t;
    up: array [0..LBQ-1] of boolean;
  end;

  txmode_t: enum {TxUp, TxInit, TxBlocked};

  lst_t: enum {LRun, LStopping, LStopped, LReset};
  ist_t: enum {IIdle, IIssued, IWait, ISel, IGrant, IHeld};
  xst_t: enum {XIdle, XRead, XWrite, XAbortRead, XAbortWrite};

  local_t: record
    lst: lst_t;
    lep: epoch_t;
    acked: 0..NA;
    ist: ist_t;
    iep: epoch_t;
    issued: 0..3;
    xst: xst_t;
    xep: epoch_t;
    xorphan: boolean;                 -- the master restarted under this operation
    cvalid: boolean;                  -- this socket committed a lock in cep
    cep: epoch_t;
    cdebt: boolean;
    abortowed: boolean;
    abep: epoch_t;
    flushowed: boolean;
    flep: epoch_t;
    initackowed: boolean;
  end;

  mph_t: enum {MIdle, MStop, MHold, MFlush, MAbort, MInit};

  master_t: record
    ph: mph_t;
    ep: epoch_t;
    holder: sock_t;
    pend: array [sock_t] of boolean;
    got: array [child_t] of boolean;
    commit: boolean;
    debt: boolean;
    flushed: boolean;
    aborted: boolean;
    inittimedout: boolean;
    downinit: boolean;                -- own Init sent after the link to the relay went down
  end;

  -- RHold is any point of an open epoch where the relay collects nothing.
  rph_t: enum {RIdle, RStop, RHold, RFlush, RAbort};

  relay_t: record
    ph: rph_t;
    ep: epoch_t;
    holder: sock_t;
    got: array [member_t] of boolean;
    aborted: boolean;                 -- Abort of ep taken
    commit: boolean;
    debt: boolean;
    stuck: stuck_t;
    wait: array [member_t] of boolean;  -- member has not answered the relay's Init
    initout: array [member_t] of 0..2;  -- relay's Init messages to the member not yet answered
    owe: boolean;                     -- InitAck owed to the system master
    inittimedout: boolean;
    uq: record n: 0..UQ; q: array [0..UQ-1] of sock_t; end;
    aq: record n: 0..AQ; q: array [0..AQ-1] of msg_t; end;
    own: hold_t;                      -- waiting for the own socket's InitAck
  end;

var
  chan: array [link_t] of chan_t;
  held: array [link_t] of hold_t;
  txmode: array [link_t] of txmode_t;
  rxup: array [link_t] of boolean;
  initno: array [link_t] of epoch_t;  -- number of the last Init sent on a link
  ansno: array [link_t] of epoch_t;   -- number of the last Init taken from the far end
  last: array [member_t] of msg_t;    -- last message delivered from a socket's master
  loop: array [child_t] of loop_t;    -- loopback of the system master (0) and the relay (1)
  ls: array [sock_t] of local_t;
  ms: master_t;
  rs: relay_t;
  reports: 0..8;
  denials: 0..8;
  expiries: 0..8;
  restarts: 0..8;
  downs: 0..8;
  downat: array [1..4] of boolean;    -- the link went down at this end, numbered as LDOWN
  reqdropped: boolean;                -- the relay dropped a queued LockReq at its master's Init
  reportdropped: boolean;             -- the relay dropped a member's Init report at its master's Init
  unacked: 0..CAP;                    -- relay's messages delivered upward, credits not yet back
  answers: array [sock_t] of 0..3;

-- LINK NUMBERING
-- link 0 runs from the system master to the relay, 1 back, 2 from the relay
-- to the member, 3 back
function down(p: member_t): link_t; begin return 2 * (p - 1); end;
function up(p: member_t): link_t; begin return 2 * (p - 1) + 1; end;
function rev(l: link_t): link_t; begin if l % 2 = 0 then return l + 1; else return l - 1; end; end;

function child(s: sock_t): child_t;
begin
  if s = 0 then return 0; else return 1; end;
end;

function epnext(e: epoch_t): epoch_t; begin return (e + 1) % EM; end;

function quota(s: sock_t): 0..3;
begin
  if s = 0 then return Q0; elsif s = 1 then return Q1; else return Q2; end;
end;

function hasepoch(t: mtype_t): boolean;
begin
  return t != LockReq & t != Deny & t != Init & t != InitAck & t != Fault;
end;

-- MESSAGE CONSTRUCTION
function mk(t: mtype_t; e: epoch_t; w: sock_t; f: boolean): msg_t;
var m: msg_t;
begin
  undefine m;
  m.mt := t;
  if hasepoch(t) then m.epoch := e; end;
  if t = LockReq | t = Deny | t = StopReq | t = Abort | t = Grant then m.who := w; end;
  if t = Unlock then m.flag := f; end;
  return m;
end;

function mkabortack(e: epoch_t; committed: boolean; debt: boolean; stuck: stuck_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.mt := AbortAck;
  m.epoch := e;
  m.flag := committed;
  m.debt := debt;
  m.stuck := stuck;
  return m;
end;

-- A restart of a member is a Fault that names Init and no epoch.
function mkfault(lostmsg: msg_t; far: sock_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.mt := Fault;
  m.lost := lostmsg.mt;
  if hasepoch(lostmsg.mt) then m.epoch := lostmsg.epoch; end;
  m.who := far;
  return m;
end;

-- LINKS AND LOOPBACKS
function capof(l: link_t): 0..MQ;
begin
  if l = down(2) then return MQ; else return CAP; end;
end;

procedure cpush(l: link_t; m: msg_t);
begin
  assert chan[l].n < capof(l) "link overflow";
  chan[l].q[chan[l].n] := m;
  chan[l].replayed[chan[l].n] := false;
  chan[l].n := chan[l].n + 1;
end;

procedure cpop(l: link_t);
begin
  for j: 0..MQ-2 do
    if j + 1 < chan[l].n then
      chan[l].q[j] := chan[l].q[j + 1];
      chan[l].replayed[j] := chan[l].replayed[j + 1];
    end;
  end;
  chan[l].n := chan[l].n - 1;
  undefine chan[l].q[chan[l].n];
  undefine chan[l].replayed[chan[l].n];
end;

-- Everything in flight on a link that went down is lost.
procedure chanclear(l: link_t);
begin
  chan[l].n := 0;
  undefine chan[l].q;
  undefine chan[l].replayed;
end;

-- An end that owes InitAck holds everything else until it has sent it.
procedure linksend(l: link_t; m: msg_t);
var a: msg_t;
begin
  a := m;
  if a.mt = InitAck then a.epoch := ansno[l]; end;
  if txmode[l] = TxBlocked & a.mt = InitAck then
    txmode[l] := TxUp;
    cpush(l, a);
    for i: 0..HOLD-1 do
      if i < held[l].n then cpush(l, held[l].q[i]); end;
    end;
    held[l].n := 0;
    undefine held[l].q;
  elsif txmode[l] != TxUp then
    assert held[l].n < HOLD "overflow behind Init";
    held[l].q[held[l].n] := a;
    held[l].n := held[l].n + 1;
  else
    cpush(l, a);
  end;
end;

-- The sending end drops whatever reaches it before the peer's InitAck, and
-- its Init follows whatever was already on the wire.
procedure linkreset(l: link_t);
var m: msg_t;
begin
  if l = up(1) then unacked := 0; end;
  txmode[l] := TxInit;
  held[l].n := 0;
  undefine held[l].q;
  initno[l] := epnext(initno[l]);
  m := mk(Init, 0, 0, false);
  m.epoch := initno[l];
  cpush(l, m);
  rxup[rev(l)] := false;
end;

function linkroom(l: link_t): boolean;
begin
  if txmode[l] = TxInit then return held[l].n < HOLD; end;
  if txmode[l] = TxBlocked then return held[l].n < HOLD & chan[l].n + held[l].n < capof(l); end;
  return chan[l].n < capof(l);
end;

procedure lpush(g: child_t; m: msg_t; isup: boolean);
begin
  assert loop[g].n < LBQ "loopback overflow";
  loop[g].q[loop[g].n] := m;
  loop[g].up[loop[g].n] := isup;
  loop[g].n := loop[g].n + 1;
end;

procedure lclear(g: child_t);
begin
  undefine loop[g];
  loop[g].n := 0;
end;

-- A socket sends to its own master.
procedure sendup(s: sock_t; m: msg_t);
begin
  if s = 2 then linksend(up(2), m); else lpush(s, m, true); end;
end;

function roomup(s: sock_t): boolean;
begin
  if s = 2 then return linkroom(up(2)); else return loop[s].n < LBQ; end;
end;

-- The system master sends to one child.
procedure msend(c: child_t; m: msg_t);
begin
  if c = 0 then lpush(0, m, false); else linksend(down(1), m); end;
end;

function roomall(): boolean;
begin
  return loop[0].n < LBQ & linkroom(down(1));
end;

procedure bcast(m: msg_t);
begin
  msend(0, m);
  msend(1, m);
end;

-- The relay takes every message from the system master at once, whatever
-- the member link's credits.  The link below stands for the member's own
-- queue, so an overflow there is an overflow of that queue.
procedure rsend(t: member_t; m: msg_t);
begin
  if t = 2 then
    linksend(down(2), m);
  elsif rs.wait[1] & m.mt != Init then
    assert rs.own.n < HOLD "overflow behind the own socket's Init";
    rs.own.q[rs.own.n] := m;
    rs.own.n := rs.own.n + 1;
  else
    lpush(1, m, false);
  end;
end;

procedure rownclear();
begin
  rs.own.n := 0;
  undefine rs.own.q;
end;

procedure rbcast(m: msg_t);
begin
  rsend(1, m);
  rsend(2, m);
end;

-- A Fault waits in the relay's answer queue for a free credit, and every
-- answer after it waits behind it.
procedure aqpush(m: msg_t);
begin
  assert rs.aq.n < AQ "relay answer queue overflow";
  rs.aq.q[rs.aq.n] := m;
  rs.aq.n := rs.aq.n + 1;
end;

procedure aqclear();
begin
  rs.aq.n := 0;
  undefine rs.aq.q;
end;

procedure rup(m: msg_t);
begin
  if rs.aq.n > 0 then aqpush(m); else linksend(up(1), m); end;
end;

-- LockReqs leave as soon as SPARE credits stay free, so an acknowledgement
-- never waits behind them.  With SLOWACK a delivered message keeps its credit
-- until the acknowledgement returns, which is what lets LockReqs queue here.
-- A queued answer goes first, because it waits only for a credit.
procedure rdrain();
begin
  while rs.uq.n > 0 & rs.aq.n = 0 & txmode[up(1)] = TxUp & chan[up(1)].n + unacked + SPARE < CAP do
    cpush(up(1), mk(LockReq, 0, rs.uq.q[0], false));
    for j: 0..UQ-2 do
      if j + 1 < rs.uq.n then rs.uq.q[j] := rs.uq.q[j + 1]; end;
    end;
    rs.uq.n := rs.uq.n - 1;
    undefine rs.uq.q[rs.uq.n];
  end;
end;

-- ANSWERS TO THE CORE
procedure answer(s: sock_t);
begin
  assert ls[s].ist != IIdle "answer without an outstanding request";
  answers[s] := answers[s] + 1;
  assert answers[s] <= ls[s].issued "second answer to one request";
  ls[s].ist := IIdle;
  undefine ls[s].iep;
end;

-- LOCAL STOP CONTROLLER
procedure release(s: sock_t);
begin
  ls[s].lst := LRun;
  undefine ls[s].lep;
  ls[s].acked := 0;
  if ls[s].ist = IHeld then answer(s); end;
  ls[s].cvalid := false;
  undefine ls[s].cep;
  undefine ls[s].cdebt;
end;

procedure execstop(s: sock_t);
begin
  if ls[s].xst = XRead then ls[s].xst := XAbortRead;
  elsif ls[s].xst = XWrite then ls[s].xst := XAbortWrite;
  end;
end;

-- SYSTEM MASTER SEQUENCER
procedure mabort();
begin
  bcast(mk(Abort, ms.ep, ms.holder, false));
  ms.ph := MAbort;
  ms.aborted := true;
  for c: child_t do ms.got[c] := false; end;
end;

procedure mresume();
begin
  bcast(mk(Resume, ms.ep, 0, false));
  ms.ph := MIdle;
  undefine ms.holder;
  for c: child_t do ms.got[c] := false; end;
  ms.commit := false;
  ms.debt := false;
  ms.flushed := false;
  ms.aborted := false;
end;

procedure mflush();
begin
  bcast(mk(Flush, ms.ep, 0, false));
  ms.ph := MFlush;
  ms.flushed := true;
  for c: child_t do ms.got[c] := false; end;
end;

procedure mabortdone();
begin
  if ms.commit & ms.debt & !ms.flushed then mflush(); else mresume(); end;
end;

function epochopen(): boolean;
begin
  return ms.ph = MStop | ms.ph = MHold | ms.ph = MFlush | ms.ph = MAbort;
end;

-- A replay of a message of the open epoch, seen here or reported in Fault.
procedure lossof(t: mtype_t; e: epoch_t);
begin
  if hasepoch(t) then
    if (ms.ph = MStop | ms.ph = MHold | ms.ph = MFlush) & e = ms.ep then
      if ms.ph = MFlush then ms.debt := false; end;
      ms.commit := ms.ph = MFlush;
      mabort();
    end;
  end;
end;

procedure report(m: msg_t);
begin
  if m.mt != Fault then lossof(m.mt, m.epoch); end;
end;

-- A socket of the relayed group restarted, its own copy or the relay's.
procedure mrestart(c: child_t);
begin
  if ms.ph = MIdle then
    msend(c, mk(Resume, ms.ep, 0, false));
  elsif ms.ph = MStop | ms.ph = MHold | ms.ph = MFlush then
    if ms.ph = MFlush then ms.debt := false; end;
    ms.commit := ms.ph = MFlush;
    mabort();
  end;
end;

function allgot(): boolean;
begin
  return forall c: child_t do ms.got[c] end;
end;

procedure master_rx(c: child_t; m: msg_t);
begin
  switch m.mt
  case LockReq:
    assert child(m.who) = c "LockReq from another child";
    assert !ms.pend[m.who] "second LockReq from one requester";
    ms.pend[m.who] := true;

  case StopAck:
    if epochopen() & m.epoch = ms.ep then
      if ms.ph = MStop then
        assert !ms.got[c] "second StopAck";
        ms.got[c] := true;
        if allgot() then
          for d: child_t do ms.got[d] := false; end;
          ms.ph := MHold;
          msend(child(ms.holder), mk(Grant, ms.ep, ms.holder, false));
        end;
      elsif ms.ph != MAbort then
        error "StopAck after the stop phase";
      end;
    end;

  case Unlock:
    if epochopen() & m.epoch = ms.ep then
      assert c = child(ms.holder) "Unlock from a child that is not the holder's";
      if ms.ph = MHold then
        ms.commit := true;
        ms.debt := m.flag;
        if m.flag then mflush(); else mresume(); end;
      elsif ms.ph = MAbort then
        assert !ms.commit "second Unlock";
        ms.commit := true;
        ms.debt := m.flag;
      else
        error "Unlock outside the hold";
      end;
    end;

  case FlushAck:
    if epochopen() & m.epoch = ms.ep then
      if ms.ph = MFlush then
        assert !ms.got[c] "second FlushAck";
        ms.got[c] := true;
        if allgot() then mresume(); end;
      elsif ms.ph != MAbort then
        error "FlushAck outside the flush";
      end;
    end;

  case AbortAck:
    if epochopen() & m.epoch = ms.ep then
      assert ms.ph = MAbort "AbortAck outside the abort";
      assert !ms.got[c] "second AbortAck";
      ms.got[c] := true;
      -- An Unlock can be lost with the relay's copy, so the AbortAck alone
      -- carries the commit and its debt.
      if m.flag then
        assert c = child(ms.holder) "committed AbortAck from a child that is not the holder's";
        ms.commit := true;
      end;
      if m.debt then
        assert m.flag "AbortAck with debt and not committed";
        ms.debt := true;
      end;
      assert m.stuck = NS | child(m.stuck) = c "AbortAck names a socket of another child";
      if allgot() then mabortdone(); end;
    end;

  case Init:
    -- The relay's copy restarted.  Every request of its group is gone.
    assert c = 1 "Init from the system master's own socket";
    ms.pend[1] := false;
    ms.pend[2] := false;
    msend(1, mk(InitAck, 0, 0, false));
    if ms.ph = MAbort then
      ms.got[1] := false;
      msend(1, mk(Abort, ms.ep, ms.holder, false));
    else
      mrestart(1);
    end;

  case InitAck:
    assert c = 1 "InitAck from the system master's own socket";
    if ms.ph = MInit then
      assert !ms.got[1] "second InitAck";
      ms.got[1] := true;
      ms.downinit := false;
      mresume();
    elsif ms.downinit then
      -- the relay's answer to the Init sent after the link went down
      ms.downinit := false;
    else
      assert ms.inittimedout "InitAck outside the init phase";
    end;

  case Fault:
    assert c = 1 "Fault from the system master's own socket";
    if m.lost = Init then
      -- The relay itself sends that member Abort again if the group is aborting.
      ms.pend[m.who] := false;
      mrestart(1);
    else
      lossof(m.lost, m.epoch);
    end;

  else
    error "message type the system master never receives";
  end;
end;

-- RELAY
procedure ranswered();
begin
  rs.ph := RHold;
  for t: member_t do rs.got[t] := false; end;
  rs.commit := false;
  rs.debt := false;
  rs.stuck := NS;
end;

procedure rcollect(p: rph_t; e: epoch_t);
begin
  rs.ph := p;
  rs.ep := e;
  for t: member_t do rs.got[t] := false; end;
  rs.commit := false;
  rs.debt := false;
  rs.stuck := NS;
end;

procedure ridle();
begin
  rs.ph := RIdle;
  undefine rs.ep;
  undefine rs.holder;
  rs.aborted := false;
  for t: member_t do rs.got[t] := false; end;
  rs.commit := false;
  rs.debt := false;
  rs.stuck := NS;
end;

function rallgot(): boolean;
begin
  return forall t: member_t do rs.got[t] end;
end;

procedure rcheckinit();
begin
  if rs.owe & forall t: member_t do !rs.wait[t] end then
    rup(mk(InitAck, 0, 0, false));
    rs.owe := false;
  end;
end;

procedure rfault(m: msg_t; far: sock_t);
begin
  if !rs.owe & (m.mt = Init | hasepoch(m.mt)) then
    aqpush(mkfault(m, far));
  end;
end;

-- A link to the system master that went down at the relay's end is taken as
-- the master's Init, but no Init arrived, so no InitAck is owed.
procedure relay_init(owe: boolean);
begin
  rs.owe := owe;
  rs.inittimedout := false;
  ridle();
  if rs.uq.n > 0 & MAXL > 0 then reqdropped := true; end;
  rs.uq.n := 0;
  undefine rs.uq.q;
  -- A member's Init report still queued goes too, because the member now
  -- gets the relay's own Init and the relay answers for the whole group.
  for i: 0..AQ-1 do
    if i < rs.aq.n then
      if rs.aq.q[i].mt = Fault & rs.aq.q[i].lost = Init then reportdropped := true; end;
    end;
  end;
  aqclear();
  rownclear();
  rs.wait[1] := true;
  -- The loopback does not number Init, so an earlier one can still be owed.
  if rs.initout[1] < 2 then rs.initout[1] := rs.initout[1] + 1; end;
  lpush(1, mk(Init, 0, 0, false), false);
  -- The member's link starts over as after link down, so the member takes
  -- the relay's Init as its master's restart.
  rs.wait[2] := true;
  rs.initout[2] := 1;
  linkreset(down(2));
end;

-- from the system master
procedure relay_down(m: msg_t);
begin
  switch m.mt
  case StopReq:
    rbcast(m);
    rcollect(RStop, m.epoch);
    rs.holder := m.who;
    rs.aborted := false;

  case Grant, Deny:
    assert child(m.who) = 1 "Grant or Deny for another group";
    rsend(m.who, m);

  case Flush:
    rbcast(m);
    rcollect(RFlush, m.epoch);

  case Abort:
    rbcast(m);
    rcollect(RAbort, m.epoch);
    rs.holder := m.who;
    rs.aborted := true;

  case Resume:
    rbcast(m);
    ridle();

  case Init:
    relay_init(true);

  case InitAck:
    -- the system master answered the Init of the relay's new copy

  else
    error "message type the relay never takes from its master";
  end;
end;

-- from a member, the relay's own socket included
procedure relay_up(t: member_t; m: msg_t);
begin
  if rs.wait[t] & m.mt != Init & m.mt != InitAck then
    -- sent before the member answered the relay's Init
    return;
  end;

  switch m.mt
  case LockReq:
    assert m.who = t "LockReq for another socket";
    assert rs.uq.n < UQ "relay upward queue overflow";
    rs.uq.q[rs.uq.n] := t;
    rs.uq.n := rs.uq.n + 1;
    rdrain();

  case StopAck:
    if rs.ph != RIdle & m.epoch = rs.ep then
      if rs.ph = RStop then
        assert !rs.got[t] "second StopAck at the relay";
        rs.got[t] := true;
        if rallgot() then
          rup(mk(StopAck, rs.ep, 0, false));
          ranswered();
        end;
      elsif !rs.aborted then
        error "StopAck after the stop phase at the relay";
      end;
    end;

  case Unlock:
    rup(m);

  case FlushAck:
    if rs.ph != RIdle & m.epoch = rs.ep then
      if rs.ph = RFlush then
        assert !rs.got[t] "second FlushAck at the relay";
        rs.got[t] := true;
        if rallgot() then
          rup(mk(FlushAck, rs.ep, 0, false));
          ranswered();
        end;
      elsif !rs.aborted then
        error "FlushAck outside the flush at the relay";
      end;
    end;

  case AbortAck:
    if rs.ph != RIdle & m.epoch = rs.ep then
      assert rs.ph = RAbort "AbortAck outside the abort at the relay";
      assert !rs.got[t] "second AbortAck at the relay";
      rs.got[t] := true;
      rs.commit := rs.commit | m.flag;
      rs.debt := rs.debt | m.debt;
      if m.stuck < rs.stuck then rs.stuck := m.stuck; end;
      if rallgot() then
        rup(mkabortack(rs.ep, rs.commit, rs.debt, rs.stuck));
        ranswered();
      end;
    end;

  case Init:
    -- The member's copy restarted.
    assert t = 2 "Init from the relay's own socket";
    rs.wait[2] := false;
    rsend(2, mk(InitAck, 0, 0, false));
    rfault(m, 2);
    if rs.ph = RAbort then
      rs.got[2] := false;
      rsend(2, mk(Abort, rs.ep, rs.holder, false));
    end;
    rcheckinit();

  case InitAck:
    assert rs.wait[t] | rs.initout[t] > 0 | rs.inittimedout "InitAck the relay did not ask for";
    rs.wait[t] := false;
    if rs.initout[t] > 0 then rs.initout[t] := rs.initout[t] - 1; end;
    if t = 1 then
      for i: 0..HOLD-1 do
        if i < rs.own.n then lpush(1, rs.own.q[i], false); end;
      end;
      rownclear();
    end;
    rcheckinit();

  else
    error "message type the relay never takes from a member";
  end;
end;

-- LOCAL CONSUMER
-- The master's Init, or the link to the master going down.
procedure localinit(s: sock_t);
begin
  alias L: ls[s] do
  execstop(s);
  if L.xst != XIdle then L.xorphan := true; end;
  if L.ist = IWait | L.ist = ISel then answer(s); end;
  if L.ist = IHeld then answer(s); end;
  if L.lst = LRun then L.acked := 0; end;
  L.lst := LReset;
  undefine L.lep;
  L.abortowed := false;
  undefine L.abep;
  L.flushowed := false;
  undefine L.flep;
  end;
end;

-- A member's new copy, or a member whose link went down, can take messages
-- that the system master sent before it learned of the restart or the drop.
function restarted(s: sock_t): boolean;
begin
  return (restarts > 0 & RSOCK = s) | (downs > 0 & s != 0);
end;

procedure local_rx(s: sock_t; m: msg_t);
begin
  alias L: ls[s] do
  switch m.mt
  case Deny:
    assert m.who = s "Deny for another socket";
    if L.ist = IWait then
      answer(s);
    else
      assert restarted(s) "Deny without a waiting request";
    end;

  case StopReq:
    assert L.lst = LRun | L.lst = LReset "StopReq while stopped";
    L.lst := LStopping;
    L.lep := m.epoch;
    if m.who = s & L.ist = IWait then
      L.ist := ISel;
      L.iep := m.epoch;
    elsif m.who = s then
      assert restarted(s) "StopReq names a request that is not waiting";
    end;

  case Grant:
    assert m.who = s "Grant for another socket";
    if L.ist = ISel & L.iep = m.epoch then
      assert (L.lst = LStopped) & L.lep = m.epoch "Grant to a socket that is not stopped";
      assert L.xst = XIdle "Grant while the executor is busy";
      L.ist := IGrant;
      L.xst := XRead;
      L.xep := m.epoch;
      L.xorphan := false;
    else
      -- the request went with the socket's earlier copy
      assert restarted(s) "Grant without a selected entry";
      sendup(s, mk(Unlock, m.epoch, 0, false));
    end;

  case Flush:
    assert L.lst = LReset | ((L.lst = LStopping | L.lst = LStopped) & L.lep = m.epoch)
           "Flush to a socket outside the epoch";
    L.flushowed := true;
    L.flep := m.epoch;

  case Abort:
    if L.lst = LReset then
      -- stopped since reset, any epoch is accepted
    else
      assert L.lst != LRun "Abort to a running socket";
      assert L.lep = m.epoch "Abort of another epoch";
    end;
    if L.ist = ISel & L.iep = m.epoch then answer(s); end;
    if L.ist = IGrant & L.iep = m.epoch then execstop(s); end;
    L.abortowed := true;
    L.abep := m.epoch;

  case Resume:
    if L.lst = LReset | ((L.lst = LStopping | L.lst = LStopped) & L.lep = m.epoch) then
      release(s);
      L.flushowed := false;
      undefine L.flep;
    elsif L.lst = LRun then
      -- already released by the local watchdog or by an earlier Resume
    else
      error "Resume of another epoch";
    end;

  case Init:
    assert s != 0 "Init on the system master's own socket";
    localinit(s);
    L.initackowed := true;

  case InitAck:
    assert s = 2 "InitAck on a group master's own socket";

  else
    error "message type a socket never receives";
  end;
  end;
end;

-- RESTARTS
procedure localreset(s: sock_t);
var keep: boolean;
begin
  alias L: ls[s] do
  keep := L.lst != LRun;
  if L.ist != IIdle then
    answers[s] := answers[s] + 1;
  end;
  L.ist := IIdle;
  undefine L.iep;
  L.xst := XIdle;
  undefine L.xep;
  L.xorphan := false;
  L.cvalid := false;
  undefine L.cep;
  undefine L.cdebt;
  L.lst := LReset;
  undefine L.lep;
  if !keep then L.acked := 0; end;
  L.abortowed := false;
  undefine L.abep;
  L.flushowed := false;
  undefine L.flep;
  L.initackowed := false;
  end;
end;

-- PROPERTIES
function busy(s: sock_t): boolean;
begin
  return ls[s].xst != XIdle;
end;

function quiesced(s: sock_t): boolean;
begin
  return ls[s].lst != LRun & ls[s].acked = NA;
end;

function linksidle(): boolean;
begin
  return (forall c: child_t do loop[c].n = 0 end) &
         forall l: link_t do chan[l].n = 0 & held[l].n = 0 & txmode[l] = TxUp & rxup[l] end;
end;

function relayidle(): boolean;
begin
  return rs.ph = RIdle & !rs.owe & rs.uq.n = 0 & rs.aq.n = 0 & rs.own.n = 0 &
         forall t: member_t do !rs.wait[t] end;
end;

function alldone(): boolean;
begin
  return ms.ph = MIdle & linksidle() & relayidle() &
         forall s: sock_t do
           ls[s].lst = LRun & ls[s].ist = IIdle & ls[s].issued = quota(s) & ls[s].xst = XIdle &
           !ls[s].abortowed & !ls[s].flushowed & !ls[s].initackowed & !ms.pend[s]
         end;
end;

function anybusy(): boolean;
begin
  return exists s: sock_t do busy(s) end;
end;

function groupbusy(): boolean;
begin
  return busy(1) | busy(2);
end;

function epochdist(e: epoch_t): epoch_t;
begin
  return (ms.ep + EM - e) % EM;
end;

-- STARTSTATE
startstate "all copies out of reset and released"
begin
  undefine chan;
  undefine held;
  undefine last;
  for l: link_t do
    chan[l].n := 0;
    held[l].n := 0;
    txmode[l] := TxUp;
    rxup[l] := true;
    initno[l] := 0;
    ansno[l] := 0;
  end;
  undefine loop;
  for c: child_t do loop[c].n := 0; end;
  undefine ls;
  for s: sock_t do
    ls[s].lst := LRun;
    ls[s].acked := 0;
    ls[s].ist := IIdle;
    ls[s].issued := 0;
    ls[s].xst := XIdle;
    ls[s].xorphan := false;
    ls[s].cvalid := false;
    ls[s].abortowed := false;
    ls[s].flushowed := false;
    ls[s].initackowed := false;
    answers[s] := 0;
  end;
  undefine ms;
  ms.ph := MIdle;
  ms.ep := 0;
  for s: sock_t do ms.pend[s] := false; end;
  for c: child_t do ms.got[c] := false; end;
  ms.commit := false;
  ms.debt := false;
  ms.flushed := false;
  ms.aborted := false;
  ms.inittimedout := false;
  ms.downinit := false;
  undefine rs;
  ridle();
  for t: member_t do rs.wait[t] := false; rs.initout[t] := 0; end;
  rs.owe := false;
  rs.inittimedout := false;
  rs.uq.n := 0;
  rs.aq.n := 0;
  rs.own.n := 0;
  reports := 0;
  denials := 0;
  expiries := 0;
  restarts := 0;
  downs := 0;
  for x: 1..4 do downat[x] := false; end;
  reqdropped := false;
  reportdropped := false;
  unacked := 0;
end;

-- REQUESTERS
-- The relay's own socket waits for its InitAck as a member waits for its link.
function intakeup(s: sock_t): boolean;
begin
  if s = 2 then return txmode[up(2)] = TxUp;
  elsif s = 1 then return !ls[1].initackowed;
  else return true;
  end;
end;

ruleset s: sock_t do
  rule "core issues a locked request"
    ls[s].lst = LRun & ls[s].ist = IIdle & ls[s].issued < quota(s)
  ==>
  begin
    ls[s].ist := IIssued;
    ls[s].issued := ls[s].issued + 1;
  end;

  rule "intake sends LockReq"
    ls[s].ist = IIssued & roomup(s) & intakeup(s)
  ==>
  begin
    sendup(s, mk(LockReq, 0, s, false));
    ls[s].ist := IWait;
  end;
end;

-- LOCAL STOP CONTROLLER AND EXECUTOR
ruleset s: sock_t do
  rule "agent acknowledges stop"
    ls[s].lst != LRun & ls[s].acked < NA
  ==>
  begin
    ls[s].acked := ls[s].acked + 1;
  end;
end;

ruleset s: sock_t do
  rule "StopAck"
    ls[s].lst = LStopping & ls[s].acked = NA & ls[s].xst = XIdle & roomup(s)
  ==>
  begin
    sendup(s, mk(StopAck, ls[s].lep, 0, false));
    ls[s].lst := LStopped;
  end;

  rule "FlushAck"
    ls[s].flushowed & roomup(s)
  ==>
  begin
    sendup(s, mk(FlushAck, ls[s].flep, 0, false));
    ls[s].flushowed := false;
    undefine ls[s].flep;
  end;

  rule "AbortAck"
    ls[s].abortowed & ls[s].xst = XIdle & roomup(s)
  ==>
  var committed: boolean;
      stuck: stuck_t;
  begin
    committed := ls[s].cvalid & ls[s].cep = ls[s].abep;
    if ls[s].acked < NA then stuck := s; else stuck := NS; end;
    sendup(s, mkabortack(ls[s].abep, committed, committed & ls[s].cdebt, stuck));
    ls[s].abortowed := false;
    undefine ls[s].abep;
  end;

  rule "InitAck"
    ls[s].initackowed & ls[s].xst = XIdle & roomup(s)
  ==>
  begin
    sendup(s, mk(InitAck, 0, 0, false));
    ls[s].initackowed := false;
  end;

  rule "executor read completes"
    ls[s].xst = XRead
  ==>
  begin
    ls[s].xst := XWrite;
  end;

  rule "executor read completes after abort"
    ls[s].xst = XAbortRead
  ==>
  begin
    answer(s);
    ls[s].xst := XIdle;
    undefine ls[s].xep;
    ls[s].xorphan := false;
  end;
end;

ruleset s: sock_t; debt: boolean do
  rule "executor write completes, Unlock"
    ls[s].xst = XWrite & roomup(s)
  ==>
  begin
    sendup(s, mk(Unlock, ls[s].xep, 0, debt));
    ls[s].cvalid := true;
    ls[s].cep := ls[s].xep;
    ls[s].cdebt := debt;
    if debt then ls[s].ist := IHeld; else answer(s); end;
    ls[s].xst := XIdle;
    undefine ls[s].xep;
  end;
end;

ruleset s: sock_t; outcome: 0..2 do
  rule "executor write completes after abort"
    ls[s].xst = XAbortWrite & roomup(s)
  ==>
  begin
    if outcome > 0 & !ls[s].xorphan then
      sendup(s, mk(Unlock, ls[s].xep, 0, outcome = 2));
      ls[s].cvalid := true;
      ls[s].cep := ls[s].xep;
      ls[s].cdebt := outcome = 2;
    end;
    if outcome = 2 & !ls[s].xorphan then ls[s].ist := IHeld; else answer(s); end;
    ls[s].xst := XIdle;
    undefine ls[s].xep;
    ls[s].xorphan := false;
  end;
end;

-- SYSTEM MASTER SEQUENCER
ruleset r: sock_t do
  rule "arbiter picks, StopReq"
    ms.ph = MIdle & ms.pend[r] & roomall()
  ==>
  begin
    ms.ep := epnext(ms.ep);
    ms.holder := r;
    ms.pend[r] := false;
    ms.ph := MStop;
    for c: child_t do ms.got[c] := false; end;
    ms.commit := false;
    ms.debt := false;
    ms.flushed := false;
    ms.aborted := false;
    bcast(mk(StopReq, ms.ep, r, false));
  end;

  rule "regulator denies"
    denials < MAXD & ms.pend[r] & (child(r) = 0 -> loop[0].n < LBQ) & (child(r) = 1 -> linkroom(down(1)))
  ==>
  begin
    denials := denials + 1;
    msend(child(r), mk(Deny, 0, r, false));
    ms.pend[r] := false;
  end;
end;

-- LOOPBACKS
ruleset g: child_t do
  rule "loopback delivers"
    loop[g].n > 0
  ==>
  var m: msg_t;
      isup: boolean;
  begin
    m := loop[g].q[0];
    isup := loop[g].up[0];
    for j: 0..LBQ-2 do
      if j + 1 < loop[g].n then
        loop[g].q[j] := loop[g].q[j + 1];
        loop[g].up[j] := loop[g].up[j + 1];
      end;
    end;
    loop[g].n := loop[g].n - 1;
    undefine loop[g].q[loop[g].n];
    undefine loop[g].up[loop[g].n];
    if !isup then
      local_rx(g, m);
    elsif g = 0 then
      master_rx(0, m);
    else
      relay_up(1, m);
    end;
  end;
end;

-- MESSENGER
procedure deliver(l: link_t; m: msg_t);
begin
  if l = down(1) then relay_down(m);
  elsif l = up(1) then master_rx(1, m);
  elsif l = down(2) then local_rx(2, m);
  else relay_up(2, m);
  end;
end;

ruleset l: link_t do
  rule "messenger delivers"
    chan[l].n > 0
  ==>
  var m: msg_t;
      rep: boolean;
  begin
    m := chan[l].q[0];
    rep := chan[l].replayed[0];
    cpop(l);
    if SLOWACK & l = up(1) & unacked < CAP then unacked := unacked + 1; end;
    if m.mt = Init then
      -- the receiving end drops what it holds for the peer
      if l = down(1) then unacked := 0; end;
      ansno[rev(l)] := m.epoch;
      rxup[l] := true;
      if txmode[rev(l)] != TxUp then
        held[rev(l)].n := 0;
        undefine held[rev(l)].q;
      end;
      txmode[rev(l)] := TxBlocked;
      deliver(l, m);
    elsif m.mt = InitAck & m.epoch != initno[rev(l)] then
      -- answers an Init that a later one replaced
    elsif m.mt = InitAck then
      rxup[l] := true;
      if txmode[rev(l)] = TxInit then
        txmode[rev(l)] := TxUp;
        for i: 0..HOLD-1 do
          if i < held[rev(l)].n then cpush(rev(l), held[rev(l)].q[i]); end;
        end;
        held[rev(l)].n := 0;
        undefine held[rev(l)].q;
      end;
      deliver(l, m);
    elsif !rxup[l] then
      -- restarted end, nothing counts before the peer answers its Init
    else
      if l = down(1) & MAXF > 0 & LOSSLINK = 1 then last[1] := m; end;
      if l = down(2) & MAXF > 0 & LOSSLINK = 2 then last[2] := m; end;
      if rep & l = up(1) then report(m); end;
      if rep & l = up(2) then rfault(m, 2); end;
      deliver(l, m);
    end;
    rdrain();
  end;
end;

rule "relay sends a queued answer"
  rs.aq.n > 0 & txmode[up(1)] != TxBlocked & linkroom(up(1))
==>
begin
  linksend(up(1), rs.aq.q[0]);
  for j: 0..AQ-2 do
    if j + 1 < rs.aq.n then rs.aq.q[j] := rs.aq.q[j + 1]; end;
  end;
  rs.aq.n := rs.aq.n - 1;
  undefine rs.aq.q[rs.aq.n];
  rdrain();
end;

rule "acknowledgement returns to the relay"
  unacked > 0
==>
begin
  unacked := 0;
  rdrain();
end;

-- LINK LOSSES
-- The system master reports losses on its own link.  The relay reports those
-- on the member's link in Fault.  Only losses that can still abort an epoch
-- are made, because any other loss is only a delay and a log entry.
function opennow(m: msg_t): boolean;
begin
  return hasepoch(m.mt) & m.epoch = ms.ep & (ms.ph = MStop | ms.ph = MHold | ms.ph = MFlush);
end;

function openlater(m: msg_t): boolean;
begin
  return hasepoch(m.mt) & m.epoch = ms.ep & ms.ph != MIdle & ms.ph != MInit;
end;

rule "message to the relay lost and replayed"
  reports < MAXF & LOSSLINK = 1 & chan[down(1)].n > 0 & opennow(chan[down(1)].q[0]) & roomall()
==>
begin
  reports := reports + 1;
  report(chan[down(1)].q[0]);
end;

rule "acknowledgement from the relay lost, message replayed"
  reports < MAXF & LOSSLINK = 1 & !isundefined(last[1].mt) & opennow(last[1]) & roomall()
==>
begin
  reports := reports + 1;
  report(last[1]);
end;

rule "message from the relay lost and replayed"
  reports < MAXF & LOSSLINK = 1 & chan[up(1)].n > 0 & !chan[up(1)].replayed[0] &
  openlater(chan[up(1)].q[0])
==>
begin
  reports := reports + 1;
  chan[up(1)].replayed[0] := true;
end;

rule "message to the member lost and replayed"
  reports < MAXF & LOSSLINK = 2 & chan[down(2)].n > 0 & openlater(chan[down(2)].q[0]) &
  rs.aq.n < AQ
==>
begin
  reports := reports + 1;
  rfault(chan[down(2)].q[0], 2);
end;

rule "acknowledgement from the member lost, message replayed"
  reports < MAXF & LOSSLINK = 2 & !isundefined(last[2].mt) & openlater(last[2]) & rs.aq.n < AQ
==>
begin
  reports := reports + 1;
  rfault(last[2], 2);
end;

rule "message from the member lost and replayed"
  reports < MAXF & LOSSLINK = 2 & chan[up(2)].n > 0 & !chan[up(2)].replayed[0] &
  openlater(chan[up(2)].q[0])
==>
begin
  reports := reports + 1;
  chan[up(2)].replayed[0] := true;
end;

-- WATCHDOGS
rule "stop watchdog"
  expiries < MAXW & WDOG = 1 & ms.ph = MStop & roomall()
==>
begin
  expiries := expiries + 1;
  ms.commit := false;
  mabort();
end;

rule "hold watchdog"
  expiries < MAXW & WDOG = 1 & ms.ph = MHold & roomall()
==>
begin
  expiries := expiries + 1;
  mabort();
end;

rule "flush watchdog"
  expiries < MAXW & WDOG = 1 & ms.ph = MFlush & roomall()
==>
begin
  expiries := expiries + 1;
  ms.debt := false;
  mabort();
end;

-- An init wait outlasts the Init's way down and the longest committed tail
-- below it.  So the relay's expires only once its members hold its Init and
-- are idle, and the system master's, which also covers the relay's, only once
-- the relay's InitAck is on its way.
function initdown(): boolean;
begin
  return (forall i: 0..MQ-1 do i < chan[down(2)].n -> chan[down(2)].q[i].mt != Init end) &
         forall i: 0..LBQ-1 do (i < loop[1].n & !loop[1].up[i]) -> loop[1].q[i].mt != Init end;
end;

-- The abort-ack limit outlasts the Abort's way to every socket as well.
function abortdown(): boolean;
begin
  return (forall l: link_t do
            (forall i: 0..MQ-1 do i < chan[l].n -> chan[l].q[i].mt != Abort end) &
            forall i: 0..HOLD-1 do i < held[l].n -> held[l].q[i].mt != Abort end
          end) &
         (forall c: child_t do forall i: 0..LBQ-1 do
            i < loop[c].n -> loop[c].q[i].mt != Abort
          end end) &
         forall i: 0..HOLD-1 do i < rs.own.n -> rs.own.q[i].mt != Abort end;
end;

function initackup(): boolean;
begin
  return exists i: 0..CAP-1 do i < chan[up(1)].n & chan[up(1)].q[i].mt = InitAck end;
end;

rule "abort-ack timeout"
  expiries < MAXW & WDOG = 4 & ms.ph = MAbort & roomall() & !anybusy() & abortdown()
==>
begin
  expiries := expiries + 1;
  mresume();
end;

rule "init timeout"
  expiries < MAXW & WDOG = 3 & ms.ph = MInit & roomall() & !anybusy() & initackup()
==>
begin
  expiries := expiries + 1;
  ms.inittimedout := true;
  mresume();
end;

rule "relay init timeout"
  expiries < MAXW & WDOG = 3 & rs.owe & initdown() & !groupbusy()
==>
begin
  expiries := expiries + 1;
  rs.inittimedout := true;
  rup(mk(InitAck, 0, 0, false));
  rs.owe := false;
end;

ruleset s: sock_t do
  rule "local watchdog"
    expiries < MAXW & WDOG = 2 & ls[s].lst != LRun & ms.ph = MIdle & ls[s].xst = XIdle
  ==>
  begin
    expiries := expiries + 1;
    release(s);
    ls[s].flushowed := false;
    undefine ls[s].flep;
  end;
end;

-- RESTARTS
rule "system master copy restarts"
  restarts < MAXR & RSOCK = 0
==>
begin
  restarts := restarts + 1;
  undefine ms;
  ms.ph := MInit;
  ms.ep := 0;
  for s: sock_t do ms.pend[s] := false; end;
  for c: child_t do ms.got[c] := false; end;
  ms.commit := false;
  ms.debt := false;
  ms.flushed := false;
  ms.aborted := false;
  ms.inittimedout := false;
  ms.downinit := false;
  localreset(0);
  lclear(0);
  linkreset(down(1));
  undefine last[1];
end;

rule "relay copy restarts"
  restarts < MAXR & RSOCK = 1
==>
begin
  restarts := restarts + 1;
  undefine rs;
  ridle();
  rs.wait[1] := false;
  rs.wait[2] := true;
  rs.initout[1] := 0;
  rs.initout[2] := 1;
  rs.owe := false;
  rs.inittimedout := false;
  rs.uq.n := 0;
  rs.aq.n := 0;
  rs.own.n := 0;
  localreset(1);
  lclear(1);
  linkreset(up(1));
  linkreset(down(2));
  undefine last;
end;

rule "member copy restarts"
  restarts < MAXR & RSOCK = 2
==>
begin
  restarts := restarts + 1;
  localreset(2);
  linkreset(up(2));
  undefine last[2];
end;

-- LINK DOWN
-- The end that gives up after its replays starts the link over and takes the
-- far end as restarted.  The far end learns of it from the Init.  What that
-- end had on the wire is lost, or was delivered before the drop, except on
-- the relay's end of a member link, whose queue is emptied.  LDOWN names the
-- end: 1 the system master's and 2 the relay's on the link between the
-- groups, 3 the relay's and 4 the member's on the member link, and 5 and 6
-- either end of the member link or of the link between the groups.
function downend(e: 1..4): boolean;
begin
  return downs < MAXL & !downat[e] &
         (LDOWN = e | (LDOWN = 5 & e >= 3) | (LDOWN = 6 & e <= 2));
end;

ruleset cut: boolean do
  rule "link to the relay goes down at the system master"
    downend(1) & (cut | chan[down(1)].n < CAP)
  ==>
  begin
    downs := downs + 1;
    downat[1] := true;
    if cut then chanclear(down(1)); end;
    linkreset(down(1));
    undefine last[1];
    ms.downinit := true;
    ms.pend[1] := false;
    ms.pend[2] := false;
    if ms.ph = MAbort then
      ms.got[1] := false;
      msend(1, mk(Abort, ms.ep, ms.holder, false));
    else
      mrestart(1);
    end;
  end;

  rule "link to the system master goes down at the relay"
    downend(2) & (cut | chan[up(1)].n < CAP) & chan[down(2)].n < MQ
  ==>
  begin
    downs := downs + 1;
    downat[2] := true;
    if cut then chanclear(up(1)); end;
    linkreset(up(1));
    undefine last[1];
    relay_init(false);
  end;

  rule "link to the relay goes down at the member"
    downend(4) & (cut | chan[up(2)].n < CAP)
  ==>
  begin
    downs := downs + 1;
    downat[4] := true;
    if cut then chanclear(up(2)); end;
    linkreset(up(2));
    undefine last[2];
    -- taken as the master's Init, but no Init arrived to be answered
    localinit(2);
    ls[2].initackowed := false;
  end;
end;

rule "link to the member goes down at the relay"
  downend(3) & rs.aq.n < AQ
==>
begin
  downs := downs + 1;
  downat[3] := true;
  chanclear(down(2));
  linkreset(down(2));
  undefine last[2];
  rs.wait[2] := true;
  rs.initout[2] := 1;
  rfault(mk(Init, 0, 0, false), 2);
  if rs.ph = RAbort then
    rs.got[2] := false;
    rsend(2, mk(Abort, rs.ep, rs.holder, false));
  end;
end;

rule "finished"
  alldone()
==>
begin
end;

-- PROPERTIES
invariant "at most one holder"
  forall s: sock_t do forall t: sock_t do (busy(s) & busy(t)) -> s = t end end;

invariant "executor runs only while every agent is stopped"
  forall s: sock_t do busy(s) -> forall t: sock_t do quiesced(t) end end;

invariant "no message more than one epoch old"
  restarts > 0 |
  forall l: link_t do forall i: 0..MQ-1 do
    (i < chan[l].n & hasepoch(chan[l].q[i].mt)) -> epochdist(chan[l].q[i].epoch) <= 1
  end end;

invariant "no Fault queued while the relay owes InitAck"
  rs.owe -> forall i: 0..AQ-1 do i < rs.aq.n -> rs.aq.q[i].mt != Fault end;

liveness "every request answered and every socket released"
  alldone();

-- COVERAGE
-- A cover whose events are switched off in a run counts as hit.  A restart
-- of the system master alone aborts nothing, and neither does a local
-- watchdog, an abort-ack timeout or an init timeout.
function aborts(): boolean;
begin
  return MAXF > 0 | (MAXW > 0 & WDOG = 1) | (MAXR > 0 & RSOCK != 0) | MAXL > 0;
end;

cover "member granted" Q2 = 0 | ls[2].xst = XWrite;
cover "relay's socket granted" Q1 = 0 | ls[1].xst = XWrite;
cover "flush phase" ms.ph = MFlush;
cover "every requester outstanding" forall s: sock_t do quota(s) = 0 | ls[s].ist != IIdle end;
cover "request denied" MAXD = 0 | denials > 0;
cover "abort" !aborts() | ms.ph = MAbort;
cover "relay collecting AbortAck" !aborts() | rs.ph = RAbort;
cover "commit seen during an abort" !aborts() | (ms.ph = MAbort & ms.commit);
cover "flush after an abort" !aborts() | (ms.ph = MFlush & ms.aborted);
cover "Fault on the upward link"
  ((MAXF = 0 | LOSSLINK = 1) & (MAXR = 0 | RSOCK != 2) & (MAXL = 0 | LDOWN = 1 | LDOWN = 2 | LDOWN = 6)) |
  exists i: 0..CAP-1 do i < chan[up(1)].n & chan[up(1)].q[i].mt = Fault end;
cover "relay owes InitAck"
  ((MAXR = 0 | RSOCK != 0) & (MAXL = 0 | (LDOWN != 1 & LDOWN != 6))) | rs.owe;
cover "member waits behind the relay's Init"
  ((MAXR = 0 | RSOCK = 2) & (MAXL = 0 | LDOWN = 4)) | txmode[down(2)] = TxInit;
cover "link down" MAXL = 0 | downs > 0;
cover "LockReq waits in the relay's queue" !SLOWACK | rs.uq.n > 0;
cover "queued LockReq dropped after the link went down"
  !SLOWACK | MAXL = 0 | (LDOWN != 1 & LDOWN != 2 & LDOWN != 6) | reqdropped;
cover "link down at both ends" MAXL < 2 | downs = 2;
cover "member's Init report dropped at the master's Init"
  !(MAXL > 0 & MAXR > 0 & (((LDOWN = 3 | LDOWN = 4) & RSOCK = 0) | ((LDOWN = 1 | LDOWN = 2) & RSOCK = 2))) |
  reportdropped;
cover "relay's InitAck on its way after the link went down"
  MAXL = 0 | (LDOWN != 1 & LDOWN != 6) | (ms.downinit & initackup());
cover "local watchdog release" MAXW = 0 | WDOG != 2 | expiries > 0;
cover "abort-ack timeout" MAXW = 0 | WDOG != 4 | expiries > 0;
cover "init timeout" MAXW = 0 | WDOG != 3 | ms.inittimedout;
cover "relay init timeout" MAXW = 0 | WDOG != 3 | rs.inittimedout;
