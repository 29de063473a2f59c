-- SIZES
const
  NS: 3;                              -- sockets
  NA: 2;                              -- stop agents per socket
  EM: 4;                              -- epoch modulus
  CAP: 4;                             -- messages sent on one link before flow control stops
  CAPMAX: 6;                          -- messages on one link, control answers included
  HOLD: 4;                            -- messages waiting for a link to come up
  LBQ: 6;                             -- master loopback
  NL: 4;                              -- links, two per peer
  NG: 4;                              -- ghost generations of one end of a link

type
  sock_t: 0..NS-1;
  peer_t: 1..NS-1;
  epoch_t: 0..EM-1;
  link_t: 0..NL-1;
  gen_t: 0..NG-1;

  mtype_t: enum {LockReq, Deny, StopReq, StopAck, Grant, Unlock, Flush,
                 FlushAck, Abort, AbortAck, Resume, Init, InitAck};

  msg_t: record
    mt: mtype_t;
    epoch: epoch_t;                   -- every message but LockReq, Deny, Init, InitAck
    who: sock_t;                      -- requester of LockReq and Deny, holder of StopReq and Abort
    flag: boolean;                    -- committed of AbortAck and InitAck
    debt: boolean;                    -- debt of Unlock, AbortAck and InitAck
    g: gen_t;                         -- ghost: generation of the receiving end it was meant for
  end;

  -- The messenger delivers in order, exactly once, within one session of a
  -- link.  A loss shows only as a delay and a replay report.
  chan_t: record
    n: 0..CAPMAX;
    q: array [0..CAPMAX-1] of msg_t;
    replayed: array [0..CAPMAX-1] of boolean;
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
    late: boolean;                    -- the commit deadline of the operation passed
    icommit: boolean;                 -- committed after the master's Init
    odebt: boolean;                   -- the last operation took a completion with debt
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
    initflush: boolean;               -- the flush phase of the init phase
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
  downs: 0..4;
  initto: array [link_t] of gen_t;    -- ghost: generation of the end that took the last Init
  replays: 0..4;                      -- Init messages replayed after delivery

  -- Ghost generations.  gm and gp count the Init messages that the master and
  -- each peer sent on their link, km and kp the ones the far end took.
  gm: array [peer_t] of gen_t;
  gp: array [peer_t] of gen_t;
  km: array [peer_t] of gen_t;
  kp: array [peer_t] of gen_t;

  -- Ghost order debt: a completion passed posted writes that a flush at every
  -- socket has not yet pushed out.
  unflushed: boolean;
  flushedat: array [sock_t] of boolean;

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
function mk(t: mtype_t; e: epoch_t; w: sock_t; c: boolean; d: boolean): msg_t;
var m: msg_t;
begin
  undefine m;
  m.mt := t;
  if hasepoch(t) then m.epoch := e; end;
  if t = LockReq | t = Deny | t = StopReq | t = Abort then m.who := w; end;
  if t = AbortAck | t = InitAck then m.flag := c; end;
  if t = Unlock | t = AbortAck | t = InitAck then m.debt := d; end;
  return m;
end;

function gnext(x: gen_t): gen_t; begin return (x + 1) % NG; end;

-- SENDING
procedure cpush(l: link_t; m: msg_t);
begin
  assert chan[l].n < CAPMAX "link overflow";
  chan[l].q[chan[l].n] := m;
  chan[l].replayed[chan[l].n] := false;
  chan[l].n := chan[l].n + 1;
end;

procedure cpop(l: link_t);
begin
  for j: 0..CAPMAX-2 do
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
procedure send(sender: sock_t; target: sock_t; m0: msg_t);
var l: link_t;
    m: msg_t;
begin
  m := m0;
  if sender = target then
    assert sender = 0 "loopback on a non-master socket";
    assert loop.n < LBQ "loopback overflow";
    loop.q[loop.n] := m;
    loop.n := loop.n + 1;
  else
    if sender = 0 then m.g := kp[target]; else m.g := km[sender]; end;
    l := linkto(sender, target);
    if m.mt = InitAck then
      -- An end still waiting for its own InitAck answers and keeps waiting.
      if txmode[l] = TxBlocked then txmode[l] := TxUp; end;
      cpush(l, m);
    elsif txmode[l] = TxBlocked then
      error "message on a link waiting for InitAck";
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

-- ORDER DEBT
-- Which root port holds the writes that a completion passed is not modeled,
-- so every socket counts as holding them until it has flushed.
procedure debtnew();
begin
  unflushed := true;
  for s: sock_t do flushedat[s] := false; end;
end;

procedure debtflushed(s: sock_t);
begin
  flushedat[s] := true;
  if forall t: sock_t do flushedat[t] end then unflushed := false; end;
end;

-- A watchdog that gives up on a flush leaves the debt to the error log.
procedure debtexcused();
begin
  unflushed := false;
  for s: sock_t do flushedat[s] := true; end;
end;

function rpdebt(s: sock_t): boolean;
begin
  return unflushed & !flushedat[s];
end;

-- LOCAL STOP CONTROLLER
procedure release(s: sock_t);
begin
  ls[s].lst := LRun;
  undefine ls[s].lep;
  ls[s].acked := 0;
  if ls[s].ist = IHeld then
    assert !unflushed "result released before the flush of its debt";
    answer(s);
  end;
end;

-- Abort or master restart seen by the executor.  An access in flight
-- always completes, so the executor only changes what happens after it.
procedure execstop(s: sock_t);
begin
  if ls[s].xst = XRead then ls[s].xst := XAbortRead;
  elsif ls[s].xst = XWrite then ls[s].xst := XAbortWrite;
  end;
end;

-- The master's Init, or the drop of the link to the master, which the socket
-- takes as that Init.  Only a received Init is answered.
procedure takeinit(s: peer_t; owes: boolean);
begin
  alias L: ls[s] do
  execstop(s);
  if L.xst != XIdle then L.xorphan := true; end;
  if L.ist = IWait | L.ist = ISel then answer(s); end;
  if L.lst = LRun then L.acked := 0; end;
  L.lst := LReset;
  undefine L.lep;
  L.abortowed := false;
  undefine L.abep;
  L.flushowed := false;
  undefine L.flep;
  if owes then L.initackowed := true; end;

  -- The commit record belongs to an epoch of the master's earlier copy.
  -- KEEPCOMMIT keeps it, as the interface specification reads today.
  if !KEEPCOMMIT then
    L.cvalid := false;
    undefine L.cep;
  end;
  end;
end;

-- MASTER SEQUENCER
procedure mabort();
begin
  bcast(mk(Abort, ms.ep, ms.holder, false, false));
  ms.ph := MAbort;
  ms.aborted := true;
  for s: sock_t do ms.got[s] := false; end;
end;

procedure mresume();
begin
  bcast(mk(Resume, ms.ep, 0, false, false));
  ms.ph := MIdle;
  undefine ms.holder;
  for s: sock_t do ms.got[s] := false; end;
  ms.commit := false;
  ms.debt := false;
  ms.flushed := false;
  ms.aborted := false;
  ms.initflush := false;
end;

procedure mflush();
begin
  bcast(mk(Flush, ms.ep, 0, false, false));
  ms.ph := MFlush;
  ms.flushed := true;
  for s: sock_t do ms.got[s] := false; end;
end;

-- End of the abort: a commit that owed a flush still gets it.
procedure mabortdone();
begin
  if ms.debt & !ms.flushed then mflush(); else mresume(); end;
end;

procedure minitdone(timedout: boolean);
begin
  if ms.debt | timedout then
    mflush();
    ms.initflush := true;
  else
    mresume();
  end;
end;

function epochopen(): boolean;
begin
  return ms.ph = MStop | ms.ph = MHold | ms.ph = MFlush | ms.ph = MAbort;
end;

-- The flush after an abort and the flush of the init phase are never aborted.
function abortable(): boolean;
begin
  return ms.ph = MStop | ms.ph = MHold | (ms.ph = MFlush & !ms.aborted & !ms.initflush);
end;

procedure mabortopen();
begin
  -- A flush cut by the abort counts as not run.
  if ms.ph = MFlush then ms.flushed := false; end;
  ms.commit := ms.ph = MFlush;
  mabort();
end;

-- Replay reports reach the recovery unit on the master.
procedure report(m: msg_t);
begin
  if hasepoch(m.mt) then
    if abortable() & m.epoch = ms.ep then mabortopen(); end;
  end;
end;

function allgot(): boolean;
begin
  return forall s: sock_t do ms.got[s] end;
end;

-- A peer restarted or its link went down.
procedure mpeerlost(s: peer_t);
begin
  ms.pend[s] := false;
  if ms.ph = MIdle then
    send(0, s, mk(Resume, ms.ep, 0, false, false));
  elsif ms.ph = MInit then
    -- released with the others by the init phase's Resume
  elsif abortable() then
    mabortopen();
  elsif ms.ph = MFlush then
    ms.got[s] := false;
    send(0, s, mk(Flush, ms.ep, 0, false, false));
  elsif ms.ph = MAbort then
    ms.got[s] := false;
    send(0, s, mk(Abort, ms.ep, ms.holder, false, false));
  end;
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
          send(0, ms.holder, mk(Grant, ms.ep, 0, false, false));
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
        ms.debt := m.debt;
        if m.debt then mflush(); else mresume(); end;
      elsif ms.ph = MAbort then
        assert !ms.commit "second Unlock";
        ms.commit := true;
        ms.debt := ms.debt | m.debt;
      else
        error "Unlock outside the hold";
      end;
    end;

  case FlushAck:
    if epochopen() & m.epoch = ms.ep then
      if ms.ph = MFlush then
        -- A flush run again after an abort can meet the FlushAck of the run
        -- that the abort cut.  That socket has flushed, so the first counts.
        assert !ms.got[s] | ms.aborted "second FlushAck";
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
      -- A committed AbortAck is the commit when its Unlock was dropped with a link.
      if m.flag then
        assert s = ms.holder "committed AbortAck from a socket that is not the holder's";
        ms.commit := true;
      end;
      ms.debt := ms.debt | m.debt;
      if allgot() then mabortdone(); end;
    end;

  case Init:
    assert s != 0 "Init from the master's own socket";
    send(0, s, mk(InitAck, 0, 0, false, false));
    mpeerlost(s);

  case InitAck:
    assert s != 0 "InitAck from the master's own socket";
    if ms.ph = MInit then
      ms.got[s] := true;
      ms.debt := ms.debt | m.debt;
      if forall p: peer_t do ms.got[p] end then minitdone(false); end;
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
  -- A request answered at the master's Init can still reach the master on a
  -- link that stayed up, so its StopReq, Deny and Grant find no entry.
  case Deny:
    assert m.who = s "Deny for another socket";
    if L.ist = IWait then answer(s); end;

  case StopReq:
    assert L.lst = LRun | L.lst = LReset "StopReq while stopped";
    L.lst := LStopping;
    L.lep := m.epoch;
    L.cvalid := false;
    undefine L.cep;
    if m.who = s & L.ist = IWait then
      L.ist := ISel;
      L.iep := m.epoch;
    end;

  case Grant:
    assert (L.lst = LStopped) & L.lep = m.epoch "Grant to a socket that is not stopped";
    assert L.xst = XIdle "Grant while the executor is busy";
    if L.ist = ISel & L.iep = m.epoch then
      L.ist := IGrant;
      L.xst := XRead;
      L.xep := m.epoch;
      L.xorphan := false;
      L.late := false;
    else
      send(s, 0, mk(Unlock, m.epoch, 0, false, false));
    end;

  case Flush:
    -- After an abort the flush also reaches sockets still stopping, or
    -- stopped since their own reset with nothing owed.  A flush run again
    -- can end on an earlier FlushAck while its Flush is on the way, and a
    -- socket that its local watchdog released meanwhile drops it.
    if L.lst != LRun then
      assert L.lst = LReset | L.lep = m.epoch "Flush to a socket outside the epoch";
      L.flushowed := true;
      L.flep := m.epoch;
    end;

  case Abort:
    -- A socket stopped since reset accepts any epoch.  A running one was
    -- released by its local watchdog after its link to the master went down
    -- and never took this epoch's StopReq, so it answers and keeps running.
    if L.lst = LReset then
    elsif L.lst = LRun then
      assert LDOWN != 0 "Abort to a running socket";
    else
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
    assert s != 0 "Init from the master on its own socket";
    takeinit(s, true);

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

-- RESTARTS AND LINK DOWN
-- Generation of the sending end of a link
function lgen(l: link_t): gen_t;
begin
  if l % 2 = 0 then return gm[ldst(l)]; else return gp[lsrc(l)]; end;
end;

function initqueued(l: link_t): boolean;
begin
  return exists i: 0..CAPMAX-1 do i < chan[l].n & chan[l].q[i].mt = Init end;
end;

procedure pushinit(l: link_t);
var m: msg_t;
begin
  m := mk(Init, 0, 0, false, false);
  m.g := lgen(l);
  cpush(l, m);
end;

-- An end that takes an Init drops every message it holds for the peer, sent
-- or not, and keeps only its own Init.  The model merges the wire with the
-- replay buffer, which loses nothing, because the peer's receiver is down.
procedure purge(l: link_t);
var k: 0..CAPMAX;
begin
  k := 0;
  for i: 0..CAPMAX-1 do
    if i < chan[l].n then
      if chan[l].q[i].mt = Init & txmode[l] = TxInit then
        chan[l].q[k] := chan[l].q[i];
        chan[l].replayed[k] := chan[l].replayed[i];
        k := k + 1;
      end;
    end;
  end;
  for i: 0..CAPMAX-1 do
    if i >= k then
      undefine chan[l].q[i];
      undefine chan[l].replayed[i];
    end;
  end;
  chan[l].n := k;
end;

procedure linkreset(l: link_t);
begin
  -- The new copy drops whatever reaches it before the peer's InitAck, and
  -- its Init follows whatever the old copy had already put on the wire.  On
  -- a full link the newest message counts as still queued, lost in the reset.
  if chan[l].n = CAPMAX then
    chan[l].n := CAPMAX - 1;
    undefine chan[l].q[CAPMAX - 1];
    undefine chan[l].replayed[CAPMAX - 1];
  end;
  txmode[l] := TxInit;
  held[l].n := 0;
  undefine held[l].q;
  pushinit(l);
  rxup[rev(l)] := false;
end;

-- A link that goes down loses what its end had not yet delivered.
procedure linkdown(l: link_t);
begin
  chan[l].n := 0;
  undefine chan[l].q;
  undefine chan[l].replayed;
  linkreset(l);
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
  L.late := false;
  L.icommit := false;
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
  -- the reset drops the writes its root ports held
  if unflushed then debtflushed(s); end;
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

function grantinflight(): boolean;
begin
  return (exists l: link_t do exists i: 0..CAPMAX-1 do
            i < chan[l].n & chan[l].q[i].mt = Grant end end) |
         (exists i: 0..LBQ-1 do i < loop.n & loop.q[i].mt = Grant end);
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
    ls[s].late := false;
    ls[s].icommit := false;
    ls[s].cvalid := false;
    ls[s].abortowed := false;
    ls[s].flushowed := false;
    ls[s].initackowed := false;
    answers[s] := 0;
    flushedat[s] := true;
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
  ms.initflush := false;
  for p: peer_t do gm[p] := 0; gp[p] := 0; km[p] := 0; kp[p] := 0; end;
  for l: link_t do initto[l] := 0; end;
  unflushed := false;
  reports := 0;
  denials := 0;
  expiries := 0;
  restarts := 0;
  downs := 0;
  replays := 0;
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
    send(s, 0, mk(LockReq, 0, s, false, false));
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
    send(s, 0, mk(StopAck, ls[s].lep, 0, false, false));
    ls[s].lst := LStopped;
  end;

  rule "FlushAck"
    ls[s].flushowed & room(s, 0)
  ==>
  begin
    send(s, 0, mk(FlushAck, ls[s].flep, 0, false, false));
    ls[s].flushowed := false;
    undefine ls[s].flep;
    if unflushed then debtflushed(s); end;
  end;

  rule "AbortAck"
    ls[s].abortowed & ls[s].xst = XIdle & room(s, 0)
  ==>
  begin
    send(s, 0, mk(AbortAck, ls[s].abep, 0, ls[s].cvalid & ls[s].cep = ls[s].abep, rpdebt(s)));
    ls[s].abortowed := false;
    undefine ls[s].abep;
  end;

  rule "InitAck"
    ls[s].initackowed & ls[s].xst = XIdle & chan[linkto(s, 0)].n < CAP
  ==>
  begin
    send(s, 0, mk(InitAck, 0, 0, ls[s].icommit, rpdebt(s)));
    ls[s].initackowed := false;
    ls[s].icommit := false;
  end;

  -- Passing the commit point, the first write of the model's operation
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

  -- The deadline counts from the Grant's delivery, so it can pass at any
  -- point before the commit.  Reads already issued still complete.
  rule "commit deadline passes"
    DEADLINE & ls[s].xst = XRead
  ==>
  begin
    ls[s].late := true;
    ls[s].xst := XAbortRead;
  end;
end;

ruleset s: sock_t; debt: boolean do
  rule "executor write completes, Unlock"
    ls[s].xst = XWrite & room(s, 0)
  ==>
  begin
    if debt then debtnew(); end;
    send(s, 0, mk(Unlock, ls[s].xep, 0, false, debt));
    ls[s].cvalid := true;
    ls[s].cep := ls[s].xep;
    if debt then ls[s].ist := IHeld; else answer(s); end;
    ls[s].xst := XIdle;
    undefine ls[s].xep;
  end;
end;

-- A single-line write always commits, and so does the last write of a split
-- lock.  Its first write leaves the pair torn and poisoned.  A commit after
-- the master's Init sends no Unlock, goes into InitAck and keeps the result
-- until the next Resume.
ruleset s: sock_t; outcome: 0..2 do
  rule "executor write completes after abort"
    ls[s].xst = XAbortWrite & room(s, 0)
  ==>
  begin
    if outcome = 2 then debtnew(); end;
    if outcome > 0 & !ls[s].xorphan then
      send(s, 0, mk(Unlock, ls[s].xep, 0, false, outcome = 2));
      ls[s].cvalid := true;
      ls[s].cep := ls[s].xep;
    end;
    if outcome > 0 & ls[s].xorphan then ls[s].icommit := true; end;
    if (outcome = 2 & !ls[s].xorphan) | (outcome > 0 & ls[s].xorphan) then
      ls[s].ist := IHeld;
    else
      answer(s);
    end;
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
    bcast(mk(StopReq, ms.ep, r, false, false));
  end;

  rule "regulator denies"
    denials < MAXD & ms.pend[r] & room(0, r)
  ==>
  begin
    denials := denials + 1;
    send(0, r, mk(Deny, 0, r, false, false));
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
-- A peer that owes InitAck and whose executor has finished answers before it
-- takes the next message from the master, because taking the Init emptied its
-- replay buffer.
function answerfirst(l: link_t): boolean;
begin
  return l % 2 = 0 & chan[l].q[0].mt != Init &
         ls[ldst(l)].initackowed & ls[ldst(l)].xst = XIdle;
end;

ruleset l: link_t do
  rule "messenger delivers"
    chan[l].n > 0 & !answerfirst(l)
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
      -- An end still waiting for its own InitAck answers, keeps its Init and
      -- keeps its receiver down.  Its Init is replayed if an earlier copy of
      -- the peer took it.
      if d = 0 then kp[s] := m.g; else km[d] := m.g; end;
      initto[l] := lgen(rev(l));
      purge(rev(l));
      held[rev(l)].n := 0;
      undefine held[rev(l)].q;
      if txmode[rev(l)] = TxInit then
        if !initqueued(rev(l)) & initto[rev(l)] != m.g then pushinit(rev(l)); end;
      else
        rxup[l] := true;
        txmode[rev(l)] := TxBlocked;
      end;
      deliver(s, d, m);
    elsif m.mt = InitAck then
      -- An InitAck that answers an Init of an earlier copy is dropped, as the
      -- messenger model shows.
      if m.g = lgen(rev(l)) then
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
      end;
    elsif !rxup[l] then
      -- restarted end, nothing counts before the peer answers its Init
    else
      assert m.g = lgen(rev(l)) "message sent before its receiver's Init delivered after it";
      if d != 0 then last[d] := m; end;
      if rep & d = 0 then report(m); end;
      deliver(s, d, m);
    end;
  end;
end;

-- LINK LOSSES
-- A lost message or acknowledgement is replayed after the link timeout.  The
-- master reports the replays it sends, and the replayed messages it receives.
-- Messages still ahead of the master's Init belong to its earlier copy, which
-- took its replay buffer with it.
ruleset p: peer_t do
  rule "message to a peer lost and replayed"
    reports < MAXF & chan[down(p)].n > 0 & !initqueued(down(p))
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

  -- The peer took the Init and its acknowledgement was lost.
  rule "Init to a peer replayed after delivery"
    replays < MAXI & txmode[down(p)] = TxInit & !initqueued(down(p)) & chan[down(p)].n < CAP
  ==>
  begin
    replays := replays + 1;
    pushinit(down(p));
  end;
end;

-- WATCHDOGS
-- WDOG 0 lets any watchdog expire, 1 only the stop, hold and flush watchdogs,
-- 2 the local watchdog, 3 the init timeout and 4 the abort-ack timeout.
function wdog(kind: 1..4): boolean; begin return WDOG = 0 | WDOG = kind; end;

rule "stop watchdog"
  expiries < MAXW & wdog(1) & ms.ph = MStop & roomall()
==>
begin
  expiries := expiries + 1;
  ms.commit := false;
  mabort();
end;

-- A holder whose deadline passed never sends Unlock, so the hold watchdog
-- follows it in every run.
rule "hold watchdog"
  ms.ph = MHold & roomall() & ((expiries < MAXW & wdog(1)) | ls[ms.holder].late)
==>
begin
  if !ls[ms.holder].late then expiries := expiries + 1; end;
  mabort();
end;

rule "flush watchdog"
  expiries < MAXW & wdog(1) & ms.ph = MFlush & roomall()
==>
begin
  expiries := expiries + 1;
  debtexcused();
  if ms.aborted | ms.initflush then
    mresume();
  else
    ms.debt := false;
    mabort();
  end;
end;

-- The abort-ack and init timeouts exceed the longest fabric access and a
-- link latency, so they never expire while an executor still has an access
-- outstanding or a Grant is still on its way.  The init floor and the
-- unreachable-holder bound also cover a holder that no message reaches,
-- which commits before its deadline or not at all.
rule "abort-ack timeout"
  expiries < MAXW & wdog(4) & ms.ph = MAbort & roomall() & !anybusy() & !grantinflight()
==>
begin
  expiries := expiries + 1;
  debtexcused();
  mresume();
end;

rule "init timeout"
  expiries < MAXW & wdog(3) & ms.ph = MInit & roomall() & !anybusy() & !grantinflight()
==>
begin
  expiries := expiries + 1;
  ms.inittimedout := true;
  minitdone(true);
end;

ruleset s: sock_t do
  rule "local watchdog"
    expiries < MAXW & wdog(2) & ls[s].lst != LRun & ms.ph = MIdle & ls[s].xst = XIdle
  ==>
  begin
    expiries := expiries + 1;
    debtexcused();
    release(s);
    ls[s].flushowed := false;
    undefine ls[s].flep;
  end;
end;

-- RESTARTS
-- RMODE 0 lets any copy restart, 1 only the master, 2 the master and then a
-- peer during the master's init phase, 3 only a peer.
rule "master copy restarts"
  restarts < MAXR & (RMODE = 0 | RMODE = 1 | (RMODE = 2 & restarts = 0))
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
  ms.initflush := false;
  localreset(0);
  undefine loop;
  loop.n := 0;
  for p: peer_t do
    gm[p] := gnext(gm[p]);
    linkreset(down(p));
  end;
  undefine last;
end;

ruleset p: peer_t do
  rule "peer copy restarts"
    restarts < MAXR & RMODE != 1 &
    (RMODE != 2 | (restarts = 1 & (ms.ph = MInit | ms.initflush)))
  ==>
  begin
    restarts := restarts + 1;
    localreset(p);
    gp[p] := gnext(gp[p]);
    linkreset(up(p));
    undefine last[p];
  end;
end;

-- LDOWN 1 takes a link down at the master's end, 2 at the peer's end and 3 at
-- both.  LWHEN 0 allows it at any time, 1 only while the peer holds a Grant,
-- 2 only during the master's init phase and 3 only after a restart.
ruleset p: peer_t do
  rule "link to a peer goes down"
    downs < MAXL &
    (LWHEN = 0 | (LWHEN = 1 & ls[p].ist = IGrant) | (LWHEN = 2 & ms.ph = MInit) |
     (LWHEN = 3 & restarts > 0))
  ==>
  begin
    downs := downs + 1;
    undefine last[p];
    if LDOWN = 1 | LDOWN = 3 then
      gm[p] := gnext(gm[p]);
      linkdown(down(p));
      mpeerlost(p);
    end;
    if LDOWN = 2 | LDOWN = 3 then
      gp[p] := gnext(gp[p]);
      linkdown(up(p));
      takeinit(p, false);
    end;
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
  restarts > 0 | downs > 0 |
  forall l: link_t do forall i: 0..CAPMAX-1 do
    (i < chan[l].n & hasepoch(chan[l].q[i].mt)) -> epochdist(chan[l].q[i].epoch) <= 1
  end end;

liveness "every request answered and every socket released"
  alldone();

-- COVERAGE
-- A cover whose events are switched off in a run counts as hit.  The abort
-- covers count only in runs with a loss, an expiry that aborts, a restart of
-- any copy, or a link down outside the init phase.
function noabort(): boolean;
begin
  return MAXF = 0 & (MAXW = 0 | WDOG = 3) & (MAXR = 0 | RMODE = 1 | RMODE = 2) &
         (MAXL = 0 | LWHEN = 2);
end;

function nomaster(): boolean;
begin
  return MAXR = 0 | RMODE = 3;
end;

function debtinitack(): boolean;
begin
  return exists l: link_t do exists i: 0..CAPMAX-1 do
           i < chan[l].n & chan[l].q[i].mt = InitAck & chan[l].q[i].debt end end;
end;

cover "lock granted" exists s: sock_t do ls[s].xst = XWrite end;
cover "flush phase" ms.ph = MFlush;
cover "every request outstanding" forall s: sock_t do ls[s].ist != IIdle | quota(s) = 0 end;
cover "request denied" MAXD = 0 | denials > 0;
cover "abort" noabort() | ms.ph = MAbort;
cover "commit seen during an abort" noabort() | (ms.ph = MAbort & ms.commit);
cover "write completing after an abort" noabort() |
  exists s: sock_t do ls[s].xst = XAbortWrite end;
cover "flush after an abort" noabort() | (ms.ph = MFlush & ms.aborted);
cover "master restarted" nomaster() | (ms.ph = MInit & restarts > 0);
cover "init phase flush" nomaster() | ms.initflush;
cover "InitAck carrying debt" nomaster() | debtinitack();
cover "commit after the master's Init" nomaster() |
  exists s: sock_t do ls[s].icommit end;
cover "peer restarted in the init phase" RMODE != 2 | restarts = 2;
cover "commit deadline passed" !DEADLINE | exists s: sock_t do ls[s].late end;
cover "link down" MAXL = 0 | downs > 0;
cover "Init replayed after delivery" MAXI = 0 | replays > 0;
