-- SIZES
const
  NS: 3;                              -- sockets
  NA: 2;                              -- stop agents per socket
  EM: 4;                              -- epoch modulus
  CAP: 4;                             -- messages in flight on one link
  HOLD: 2;                            -- messages waiting for a link to come up
  LBQ: 6;                             -- master loopback
  NL: 4;                              -- links, two per peer

type
  sock_t: 0..NS-1;
  peer_t: 1..NS-1;
  epoch_t: 0..EM-1;
  link_t: 0..NL-1;

  mtype_t: enum {LockReq, Deny, StopReq, StopAck, Grant, Unlock, Flush,
                 FlushAck, Abort, AbortAck, Resume, Init, InitAck};

  msg_t: record
    mt: mtype_t;
    epoch: epoch_t;                   -- every message but LockReq, Deny, Init, InitAck
    who: sock_t;                      -- requester of LockReq and Deny, holder of StopReq and Abort
    flag: boolean;                    -- debt of Unlock, committed of AbortAck
  end;

  -- The messenger delivers in order, exactly once, within one session of a
  -- link.  A loss shows only as a delay and a replay report.
  chan_t: record
    n: 0..CAP;
    q: array [0..CAP-1] of msg_t;
    replayed: array [0..CAP-1] of boolean;
  end;

  hold_t: record
    n: 0..HOLD;
    q: array [0..HOLD-1] of msg_t;
  end;

  txmode_t: enum {TxUp, TxInit, TxBlocked};

  lst_t: enum {LRun, LStopping, LStopped, LReset};
  ist_t: enum {IIdle, IIssued, IWait, ISel, IGrant, IHeld};
  xst_t: enum {XIdle, XRead, XWrite, XAbortRead, XAbortWrite};

  local_t: record
    lst: lst_t;
    lep: epoch_t;                     -- epoch of the stop, none while running or since reset
    acked: 0..NA;                     -- agents that acknowledged the stop
    ist: ist_t;
    iep: epoch_t;                     -- epoch in which the entry was selected
    issued: 0..3;
    xst: xst_t;
    xep: epoch_t;
    xorphan: boolean;                 -- the master restarted under this operation
    cvalid: boolean;                  -- this socket committed a lock in cep
    cep: epoch_t;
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
    got: array [sock_t] of boolean;
    commit: boolean;
    debt: boolean;
    flushed: boolean;                 -- a flush already ran or timed out in this epoch
    aborted: boolean;                 -- the open epoch is being or was aborted
    inittimedout: boolean;
  end;

var
  chan: array [link_t] of chan_t;
  held: array [link_t] of hold_t;     -- queued behind an unanswered Init
  txmode: array [link_t] of txmode_t;
  rxup: array [link_t] of boolean;
  last: array [peer_t] of msg_t;      -- last message delivered from the master to a peer
  loop: record n: 0..LBQ; q: array [0..LBQ-1] of msg_t; end;
  ls: array [sock_t] of local_t;
  ms: master_t;
  reports: 0..8;
  denials: 0..8;
  expiries: 0..8;
  restarts: 0..8;
  answers: array [sock_t] of 0..3;    -- answers given to the requester on each socket

-- LINK NUMBERING
-- link 2(p-1) runs from the master to peer p, link 2(p-1)+1 back
function down(p: peer_t): link_t; begin return 2 * (p - 1); end;
function up(p: peer_t): link_t; begin return 2 * (p - 1) + 1; end;
function rev(l: link_t): link_t; begin if l % 2 = 0 then return l + 1; else return l - 1; end; end;
function lsrc(l: link_t): sock_t; begin if l % 2 = 0 then return 0; else return (l - 1) / 2 + 1; end; end;
function ldst(l: link_t): sock_t; begin if l % 2 = 0 then return l / 2 + 1; else return 0; end; end;

function linkto(sender: sock_t; target: sock_t): link_t;
begin
  if sender = 0 then return down(target); else return up(sender); end;
end;

function epnext(e: epoch_t): epoch_t; begin return (e + 1) % EM; end;

function quota(s: sock_t): 0..3;
begin
  if s = 0 then return Q0; elsif s = 1 then return Q1; else return Q2; end;
end;

function hasepoch(t: mtype_t): boolean;
begin
  return t != LockReq & t != Deny & t != Init & t != InitAck;
end;

-- MESSAGE CONSTRUCTION
function mk(t: mtype_t; e: epoch_t; w: sock_t; f: boolean): msg_t;
var m: msg_t;
begin
  undefine m;
  m.mt := t;
  if hasepoch(t) then m.epoch := e; end;
  if t = LockReq | t = Deny | t = StopReq | t = Abort then m.who := w; end;
  if t = Unlock | t = AbortAck then m.flag := f; end;
  return m;
end;

-- SENDING
procedure cpush(l: link_t; m: msg_t);
begin
  assert chan[l].n < CAP "link overflow";
  chan[l].q[chan[l].n] := m;
  chan[l].replayed[chan[l].n] := false;
  chan[l].n := chan[l].n + 1;
end;

procedure cpop(l: link_t);
begin
  for j: 0..CAP-2 do
    if j + 1 < chan[l].n then
      chan[l].q[j] := chan[l].q[j + 1];
      chan[l].replayed[j] := chan[l].replayed[j + 1];
    end;
  end;
  chan[l].n := chan[l].n - 1;
  undefine chan[l].q[chan[l].n];
  undefine chan[l].replayed[chan[l].n];
end;

-- Messages to a peer that has not answered this end's Init wait until it
-- does.  Only the answer to a received Init may enter a blocked link.
procedure send(sender: sock_t; target: sock_t; m: msg_t);
var l: link_t;
begin
  if sender = target then
    assert sender = 0 "loopback on a non-master socket";
    assert loop.n < LBQ "loopback overflow";
    loop.q[loop.n] := m;
    loop.n := loop.n + 1;
  else
    l := linkto(sender, target);
    if txmode[l] = TxBlocked then
      assert m.mt = InitAck "message on a link waiting for InitAck";
      txmode[l] := TxUp;
      cpush(l, m);
    elsif txmode[l] = TxInit then
      assert held[l].n < HOLD "overflow behind Init";
      held[l].q[held[l].n] := m;
      held[l].n := held[l].n + 1;
    else
      cpush(l, m);
    end;
  end;
end;

function room(sender: sock_t; target: sock_t): boolean;
var l: link_t;
begin
  if sender = target then return loop.n < LBQ; end;
  l := linkto(sender, target);
  if txmode[l] = TxInit then return held[l].n < HOLD; end;
  return chan[l].n < CAP;
end;

function roomall(): boolean;
begin
  return forall s: sock_t do room(0, s) end;
end;

procedure bcast(m: msg_t);
begin
  for s: sock_t do send(0, s, m); end;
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
end;

-- Abort or master restart seen by the executor.  An access in flight
-- always completes, so the executor only changes what happens after it.
procedure execstop(s: sock_t);
begin
  if ls[s].xst = XRead then ls[s].xst := XAbortRead;
  elsif ls[s].xst = XWrite then ls[s].xst := XAbortWrite;
  end;
end;

-- MASTER SEQUENCER
procedure mabort();
begin
  bcast(mk(Abort, ms.ep, ms.holder, false));
  ms.ph := MAbort;
  ms.aborted := true;
  for s: sock_t do ms.got[s] := false; end;
end;

procedure mresume();
begin
  bcast(mk(Resume, ms.ep, 0, false));
  ms.ph := MIdle;
  undefine ms.holder;
  for s: sock_t do ms.got[s] := false; end;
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
  for s: sock_t do ms.got[s] := false; end;
end;

-- End of the abort: a commit that owed a flush still gets it.
procedure mabortdone();
begin
  if ms.commit & ms.debt & !ms.flushed then mflush(); else mresume(); end;
end;

function epochopen(): boolean;
begin
  return ms.ph = MStop | ms.ph = MHold | ms.ph = MFlush | ms.ph = MAbort;
end;

-- Replay reports reach the recovery unit on the master.
procedure report(m: msg_t);
begin
  if hasepoch(m.mt) then
    if (ms.ph = MStop | ms.ph = MHold | ms.ph = MFlush) & m.epoch = ms.ep then
      if ms.ph = MFlush then ms.debt := false; end;
      ms.commit := ms.ph = MFlush;
      mabort();
    end;
  end;
end;

function allgot(): boolean;
begin
  return forall s: sock_t do ms.got[s] end;
end;

procedure master_rx(s: sock_t; m: msg_t);
begin
  switch m.mt
  case LockReq:
    assert m.who = s "LockReq for another socket";
    assert !ms.pend[s] "second LockReq from one requester";
    ms.pend[s] := true;

  case StopAck:
    if epochopen() & m.epoch = ms.ep then
      if ms.ph = MStop then
        assert !ms.got[s] "second StopAck";
        ms.got[s] := true;
        if allgot() then
          for t: sock_t do ms.got[t] := false; end;
          ms.ph := MHold;
          send(0, ms.holder, mk(Grant, ms.ep, 0, false));
        end;
      elsif ms.ph != MAbort then
        error "StopAck after the stop phase";
      end;
    end;

  case Unlock:
    if epochopen() & m.epoch = ms.ep then
      assert s = ms.holder "Unlock from a socket that is not the holder's";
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
        assert !ms.got[s] "second FlushAck";
        ms.got[s] := true;
        if allgot() then mresume(); end;
      elsif ms.ph != MAbort then
        error "FlushAck outside the flush";
      end;
    end;

  case AbortAck:
    if epochopen() & m.epoch = ms.ep then
      assert ms.ph = MAbort "AbortAck outside the abort";
      assert !ms.got[s] "second AbortAck";
      ms.got[s] := true;
      if m.flag then
        assert s = ms.holder "committed AbortAck from a socket that is not the holder's";
        assert ms.commit "committed AbortAck without Unlock";
      end;
      if allgot() then mabortdone(); end;
    end;

  case Init:
    -- A peer restarted.  Its queued request is gone, and so is its part of an open epoch.
    assert s != 0 "Init from the master's own socket";
    ms.pend[s] := false;
    send(0, s, mk(InitAck, 0, 0, false));
    if ms.ph = MIdle then
      send(0, s, mk(Resume, ms.ep, 0, false));
    elsif ms.ph = MStop | ms.ph = MHold | ms.ph = MFlush then
      if ms.ph = MFlush then ms.debt := false; end;
      ms.commit := ms.ph = MFlush;
      mabort();
    elsif ms.ph = MAbort then
      ms.got[s] := false;
      send(0, s, mk(Abort, ms.ep, ms.holder, false));
    end;

  case InitAck:
    assert s != 0 "InitAck from the master's own socket";
    if ms.ph = MInit then
      assert !ms.got[s] "second InitAck";
      ms.got[s] := true;
      if forall p: peer_t do ms.got[p] end then mresume(); end;
    else
      assert ms.inittimedout "InitAck outside the init phase";
    end;

  else
    error "message type the master never receives";
  end;
end;

-- LOCAL CONSUMER
procedure local_rx(s: sock_t; m: msg_t);
begin
  alias L: ls[s] do
  switch m.mt
  case Deny:
    assert m.who = s "Deny for another socket";
    assert L.ist = IWait "Deny without a waiting request";
    answer(s);

  case StopReq:
    assert L.lst = LRun | L.lst = LReset "StopReq while stopped";
    L.lst := LStopping;
    L.lep := m.epoch;
    if m.who = s then
      assert L.ist = IWait "StopReq names a request that is not waiting";
      L.ist := ISel;
      L.iep := m.epoch;
    end;

  case Grant:
    assert (L.lst = LStopped) & L.lep = m.epoch "Grant to a socket that is not stopped";
    assert L.ist = ISel & L.iep = m.epoch "Grant without a selected entry";
    assert L.xst = XIdle "Grant while the executor is busy";
    L.ist := IGrant;
    L.xst := XRead;
    L.xep := m.epoch;
    L.xorphan := false;

  case Flush:
    -- After an abort the flush also reaches sockets still stopping, or
    -- stopped since their own reset with nothing owed.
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
    -- The master restarted.  Its view of every epoch and request is gone.
    assert s != 0 "Init from the master on its own socket";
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
    L.initackowed := true;

  case InitAck:
    assert s != 0 "InitAck at the master's own socket";

  else
    error "message type a socket never receives";
  end;
  end;
end;

procedure deliver(sender: sock_t; target: sock_t; m: msg_t);
begin
  if target = 0 & (m.mt = LockReq | m.mt = StopAck | m.mt = Unlock | m.mt = FlushAck |
               m.mt = AbortAck | m.mt = Init | m.mt = InitAck) then
    master_rx(sender, m);
  else
    local_rx(target, m);
  end;
end;

-- RESTARTS
procedure linkreset(l: link_t);
begin
  -- The new copy drops whatever reaches it before the peer's InitAck, and
  -- its Init follows whatever the old copy had already put on the wire.
  txmode[l] := TxInit;
  held[l].n := 0;
  undefine held[l].q;
  cpush(l, mk(Init, 0, 0, false));
  rxup[rev(l)] := false;
end;

procedure localreset(s: sock_t);
var keep: boolean;
begin
  alias L: ls[s] do
  keep := L.lst != LRun;
  if L.ist != IIdle then
    -- the request is lost with the copy and never answered
    answers[s] := answers[s] + 1;
  end;
  L.ist := IIdle;
  undefine L.iep;
  L.xst := XIdle;
  undefine L.xep;
  L.xorphan := false;
  L.cvalid := false;
  undefine L.cep;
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
  return loop.n = 0 &
         forall l: link_t do chan[l].n = 0 & held[l].n = 0 & txmode[l] = TxUp & rxup[l] end;
end;

function alldone(): boolean;
begin
  return ms.ph = MIdle & linksidle() &
         forall s: sock_t do
           ls[s].lst = LRun & ls[s].ist = IIdle & ls[s].issued = quota(s) & ls[s].xst = XIdle &
           !ls[s].abortowed & !ls[s].flushowed & !ls[s].initackowed & !ms.pend[s]
         end;
end;

function anybusy(): boolean;
begin
  return exists s: sock_t do busy(s) end;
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
  end;
  undefine loop;
  loop.n := 0;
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
  for s: sock_t do ms.pend[s] := false; ms.got[s] := false; end;
  ms.commit := false;
  ms.debt := false;
  ms.flushed := false;
  ms.aborted := false;
  ms.inittimedout := false;
  reports := 0;
  denials := 0;
  expiries := 0;
  restarts := 0;
end;

-- REQUESTERS
ruleset s: sock_t do
  rule "core issues a locked request"
    ls[s].lst = LRun & ls[s].ist = IIdle & ls[s].issued < quota(s)
  ==>
  begin
    ls[s].ist := IIssued;
    ls[s].issued := ls[s].issued + 1;
  end;

  rule "intake sends LockReq"
    ls[s].ist = IIssued & room(s, 0) & (s = 0 | txmode[linkto(s, 0)] = TxUp)
  ==>
  begin
    send(s, 0, mk(LockReq, 0, s, false));
    ls[s].ist := IWait;
  end;
end;

-- LOCAL STOP CONTROLLER AND EXECUTOR
-- The two agents of a socket are interchangeable, so only their count is kept.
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
    ls[s].lst = LStopping & ls[s].acked = NA & ls[s].xst = XIdle & room(s, 0)
  ==>
  begin
    send(s, 0, mk(StopAck, ls[s].lep, 0, false));
    ls[s].lst := LStopped;
  end;

  rule "FlushAck"
    ls[s].flushowed & room(s, 0)
  ==>
  begin
    send(s, 0, mk(FlushAck, ls[s].flep, 0, false));
    ls[s].flushowed := false;
    undefine ls[s].flep;
  end;

  rule "AbortAck"
    ls[s].abortowed & ls[s].xst = XIdle & room(s, 0)
  ==>
  begin
    send(s, 0, mk(AbortAck, ls[s].abep, 0, ls[s].cvalid & ls[s].cep = ls[s].abep));
    ls[s].abortowed := false;
    undefine ls[s].abep;
  end;

  rule "InitAck"
    ls[s].initackowed & ls[s].xst = XIdle
  ==>
  begin
    send(s, 0, mk(InitAck, 0, 0, false));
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
    ls[s].xst = XWrite & room(s, 0)
  ==>
  begin
    send(s, 0, mk(Unlock, ls[s].xep, 0, debt));
    ls[s].cvalid := true;
    ls[s].cep := ls[s].xep;
    if debt then ls[s].ist := IHeld; else answer(s); end;
    ls[s].xst := XIdle;
    undefine ls[s].xep;
  end;
end;

-- A single-line write always commits, and so does the last write of a split
-- lock.  Its first write leaves the pair torn and poisoned.
ruleset s: sock_t; outcome: 0..2 do
  rule "executor write completes after abort"
    ls[s].xst = XAbortWrite & room(s, 0)
  ==>
  begin
    if outcome > 0 & !ls[s].xorphan then
      send(s, 0, mk(Unlock, ls[s].xep, 0, outcome = 2));
      ls[s].cvalid := true;
      ls[s].cep := ls[s].xep;
    end;
    if outcome = 2 & !ls[s].xorphan then ls[s].ist := IHeld; else answer(s); end;
    ls[s].xst := XIdle;
    undefine ls[s].xep;
    ls[s].xorphan := false;
  end;
end;

-- MASTER SEQUENCER
ruleset r: sock_t do
  rule "arbiter picks, StopReq"
    ms.ph = MIdle & ms.pend[r] & roomall()
  ==>
  begin
    ms.ep := epnext(ms.ep);
    ms.holder := r;
    ms.pend[r] := false;
    ms.ph := MStop;
    for t: sock_t do ms.got[t] := false; end;
    ms.commit := false;
    ms.debt := false;
    ms.flushed := false;
    ms.aborted := false;
    bcast(mk(StopReq, ms.ep, r, false));
  end;

  rule "regulator denies"
    denials < MAXD & ms.pend[r] & room(0, r)
  ==>
  begin
    denials := denials + 1;
    send(0, r, mk(Deny, 0, r, false));
    ms.pend[r] := false;
  end;
end;

-- LOOPBACK
rule "loopback delivers"
  loop.n > 0
==>
var m: msg_t;
begin
  m := loop.q[0];
  for j: 0..LBQ-2 do
    if j + 1 < loop.n then loop.q[j] := loop.q[j + 1]; end;
  end;
  loop.n := loop.n - 1;
  undefine loop.q[loop.n];
  deliver(0, 0, m);
end;

-- MESSENGER
ruleset l: link_t do
  rule "messenger delivers"
    chan[l].n > 0
  ==>
  var m: msg_t;
      rep: boolean;
      s: sock_t;
      d: sock_t;
  begin
    m := chan[l].q[0];
    rep := chan[l].replayed[0];
    cpop(l);
    s := lsrc(l);
    d := ldst(l);
    if m.mt = Init then
      rxup[l] := true;
      -- messages still waiting for credit belonged to the old session
      if txmode[rev(l)] = TxInit then
        held[rev(l)].n := 0;
        undefine held[rev(l)].q;
      end;
      txmode[rev(l)] := TxBlocked;
      deliver(s, d, m);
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
      deliver(s, d, m);
    elsif !rxup[l] then
      -- restarted end, nothing counts before the peer answers its Init
    else
      if d != 0 then last[d] := m; end;
      if rep & d = 0 then report(m); end;
      deliver(s, d, m);
    end;
  end;
end;

-- LINK LOSSES
-- A lost message or acknowledgement is replayed after the link timeout.  The
-- master reports the replays it sends, and the replayed messages it receives.
ruleset p: peer_t do
  rule "message to a peer lost and replayed"
    reports < MAXF & chan[down(p)].n > 0
  ==>
  begin
    reports := reports + 1;
    report(chan[down(p)].q[0]);
  end;

  rule "acknowledgement from a peer lost, message replayed"
    reports < MAXF & !isundefined(last[p].mt)
  ==>
  begin
    reports := reports + 1;
    report(last[p]);
  end;

  rule "message from a peer lost and replayed"
    reports < MAXF & chan[up(p)].n > 0 & !chan[up(p)].replayed[0]
  ==>
  begin
    reports := reports + 1;
    chan[up(p)].replayed[0] := true;
  end;
end;

-- WATCHDOGS
rule "stop watchdog"
  expiries < MAXW & ms.ph = MStop & roomall()
==>
begin
  expiries := expiries + 1;
  ms.commit := false;
  mabort();
end;

rule "hold watchdog"
  expiries < MAXW & ms.ph = MHold & roomall()
==>
begin
  expiries := expiries + 1;
  mabort();
end;

rule "flush watchdog"
  expiries < MAXW & ms.ph = MFlush & roomall()
==>
begin
  expiries := expiries + 1;
  ms.debt := false;
  mabort();
end;

-- The abort-ack and init timeouts exceed the longest fabric access, so they
-- never expire while an executor still has an access outstanding.
rule "abort-ack timeout"
  expiries < MAXW & ms.ph = MAbort & roomall() & !anybusy()
==>
begin
  expiries := expiries + 1;
  mresume();
end;

rule "init timeout"
  expiries < MAXW & ms.ph = MInit & roomall() & !anybusy()
==>
begin
  expiries := expiries + 1;
  ms.inittimedout := true;
  mresume();
end;

ruleset s: sock_t do
  rule "local watchdog"
    expiries < MAXW & ls[s].lst != LRun & ms.ph = MIdle & ls[s].xst = XIdle
  ==>
  begin
    expiries := expiries + 1;
    release(s);
    ls[s].flushowed := false;
    undefine ls[s].flep;
  end;
end;

-- RESTARTS
rule "master copy restarts"
  restarts < MAXR
==>
begin
  restarts := restarts + 1;
  undefine ms;
  ms.ph := MInit;
  ms.ep := 0;
  for s: sock_t do ms.pend[s] := false; ms.got[s] := false; end;
  ms.commit := false;
  ms.debt := false;
  ms.flushed := false;
  ms.aborted := false;
  ms.inittimedout := false;
  localreset(0);
  undefine loop;
  loop.n := 0;
  for p: peer_t do linkreset(down(p)); end;
  undefine last;
end;

ruleset p: peer_t do
  rule "peer copy restarts"
    restarts < MAXR
  ==>
  begin
    restarts := restarts + 1;
    localreset(p);
    linkreset(up(p));
    undefine last[p];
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
  forall l: link_t do forall i: 0..CAP-1 do
    (i < chan[l].n & hasepoch(chan[l].q[i].mt)) -> epochdist(chan[l].q[i].epoch) <= 1
  end end;

liveness "every request answered and every socket released"
  alldone();

-- COVERAGE
-- A cover whose events are switched off in a run counts as hit.
cover "lock granted" exists s: sock_t do ls[s].xst = XWrite end;
cover "flush phase" ms.ph = MFlush;
cover "three requests outstanding" forall s: sock_t do ls[s].ist != IIdle end;
cover "request denied" MAXD = 0 | denials > 0;
cover "abort" MAXF + MAXW + MAXR = 0 | ms.ph = MAbort;
cover "commit seen during an abort" MAXF + MAXW + MAXR = 0 | (ms.ph = MAbort & ms.commit);
cover "write completing after an abort" MAXF + MAXW + MAXR = 0 |
  exists s: sock_t do ls[s].xst = XAbortWrite end;
cover "flush after an abort" MAXF + MAXW + MAXR = 0 | (ms.ph = MFlush & ms.aborted);
cover "master restarted" MAXR = 0 | (ms.ph = MInit & restarts > 0);
