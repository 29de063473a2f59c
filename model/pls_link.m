-- SIZES
const
  SM: 8;                              -- sequence number modulus, twice the messages outstanding
  WIN: 2;                             -- replay buffer, Init and InitAck included
  TXQ: 4;                             -- replay buffer and waiting messages
  WCAP: 5;                            -- flits on one wire
  LDR: 2;                             -- replays without progress before the link is down

type
  end_t: 0..1;                        -- link l runs from end l to end 1-l
  seq_t: 0..SM-1;
  gen_t: 0..15;                        -- ghost session and message numbers

  mtype_t: enum {Data, Init, InitAck};

  msg_t: record
    mt: mtype_t;
    sess: gen_t;                      -- ghost: sending session
    gid: gen_t;                       -- ghost: order within the session
    answers: seq_t;                   -- InitAck: sequence number after the Init it answers
    dinc: gen_t;                      -- ghost: copy of the receiver it was meant for
    sinc: gen_t;                      -- ghost: copy of the sender
  end;

  fkind_t: enum {FMsg, FAck};

  flit_t: record
    kind: fkind_t;
    m: msg_t;
    seq: seq_t;
    replayed: boolean;
    ack: seq_t;
  end;

  wire_t: record
    n: 0..WCAP;
    f: array [0..WCAP-1] of flit_t;
  end;

  txmode_t: enum {TxUp, TxInit, TxBlocked};

  end_state_t: record
    inc: gen_t;                       -- ghost: copy number, one more per restart
    peerinc: gen_t;                   -- ghost: copy of the peer this end talks to
    -- sending half
    mode: txmode_t;
    n: 0..TXQ;
    nsent: 0..TXQ;
    base: seq_t;
    q: array [0..TXQ-1] of msg_t;
    sess: gen_t;                      -- ghost
    nextgid: gen_t;                   -- ghost
    produced: 0..7;
    -- receiving half
    up: boolean;
    expect: seq_t;
    ackowed: boolean;
    rsess: gen_t;                     -- ghost: session of the peer being received
    rgid: gen_t;                      -- ghost
    initackowed: boolean;
    initnext: seq_t;                  -- sequence number after the Init being answered
    restarted: 0..2;                  -- restarts of this end
    stalls: 0..LDR;                   -- replays without progress
  end;

var
  wire: array [end_t] of wire_t;      -- indexed by sending end
  e: array [end_t] of end_state_t;
  faults: 0..8;
  restarts: 0..8;
  sessions: gen_t;                    -- ghost: session numbers handed out

function seqadd(a: seq_t; b: 0..SM): seq_t; begin return (a + b) % SM; end;
function seqdist(a: seq_t; b: seq_t): seq_t; begin return (a + SM - b) % SM; end;

-- WIRE
procedure wpush(l: end_t; fl: flit_t);
begin
  assert wire[l].n < WCAP "wire overflow";
  wire[l].f[wire[l].n] := fl;
  wire[l].n := wire[l].n + 1;
end;

procedure wpop(l: end_t);
begin
  for j: 0..WCAP-2 do
    if j + 1 < wire[l].n then wire[l].f[j] := wire[l].f[j + 1]; end;
  end;
  wire[l].n := wire[l].n - 1;
  undefine wire[l].f[wire[l].n];
end;

-- SENDING HALF
-- Init and InitAck share the replay buffer with data but never hold it at the
-- same time. No data leaves while an InitAck is unacknowledged, because the
-- peer's acknowledgement is what shows that the copy which took the InitAck is
-- the one whose Init it answered.
function ackwait(x: end_t): boolean;
begin
  return exists i: 0..TXQ-1 do i < e[x].n & e[x].q[i].mt = InitAck end;
end;

-- Entries of the replay buffer: what was sent, and Init or InitAck not yet sent
function bufcount(x: end_t): 0..TXQ;
var k: 0..TXQ;
begin
  k := e[x].nsent;
  for i: 0..TXQ-1 do
    if i >= e[x].nsent & i < e[x].n & e[x].q[i].mt != Data then k := k + 1; end;
  end;
  return k;
end;

function cansend(x: end_t): boolean;
begin
  if e[x].nsent >= e[x].n | wire[x].n >= WCAP then return false; end;
  if e[x].q[e[x].nsent].mt != Data then return true; end;
  return e[x].mode = TxUp & e[x].nsent < WIN & !ackwait(x);
end;

procedure txpump(x: end_t);
var fl: flit_t;
begin
  for i: 0..TXQ-1 do
    if cansend(x) then
      undefine fl;
      fl.kind := FMsg;
      fl.m := e[x].q[e[x].nsent];
      fl.seq := seqadd(e[x].base, e[x].nsent);
      fl.replayed := false;
      wpush(x, fl);
      e[x].nsent := e[x].nsent + 1;
    end;
  end;
end;

procedure txpop(x: end_t);
begin
  for j: 0..TXQ-2 do
    if j + 1 < e[x].n then e[x].q[j] := e[x].q[j + 1]; end;
  end;
  e[x].n := e[x].n - 1;
  undefine e[x].q[e[x].n];
  e[x].base := seqadd(e[x].base, 1);
  e[x].nsent := e[x].nsent - 1;
end;

procedure enqueue(x: end_t; t: mtype_t);
var m: msg_t;
begin
  assert e[x].n < TXQ "transmit queue overflow";
  undefine m;
  m.mt := t;
  m.sess := e[x].sess;
  m.gid := e[x].nextgid;
  if t != Init then m.dinc := e[x].peerinc; end;
  if t = InitAck then m.answers := e[x].initnext; end;
  m.sinc := e[x].inc;
  e[x].nextgid := e[x].nextgid + 1;
  e[x].q[e[x].n] := m;
  e[x].n := e[x].n + 1;
  txpump(x);
end;

-- A new session for the messages this end sends
procedure newsession(x: end_t);
begin
  sessions := (sessions + 1) % 16;
  e[x].sess := sessions;
  e[x].nextgid := 0;
end;

-- RECEIVING HALF
-- The receiver acknowledges in the cycle it delivers or drops a message.
procedure ackback(x: end_t);
var fl: flit_t;
    b: end_t;
begin
  b := 1 - x;
  if wire[x].n > 0 & wire[x].f[wire[x].n - 1].kind = FAck then
    wire[x].f[wire[x].n - 1].ack := e[x].expect;
    e[x].ackowed := false;
  elsif wire[x].n < WCAP then
    undefine fl;
    fl.kind := FAck;
    fl.ack := e[x].expect;
    wpush(x, fl);
    e[x].ackowed := false;
  else
    e[x].ackowed := true;
  end;
end;

-- Delivery to the consumer, checked against the ghost numbering
procedure consume(x: end_t; m: msg_t);
begin
  assert m.dinc = e[x].inc "message for an earlier copy delivered to a new one";
  assert m.sess = e[x].rsess "message of an ended session delivered";
  assert m.gid = e[x].rgid "message lost, doubled or reordered within a session";
  e[x].rgid := e[x].rgid + 1;
end;

-- RESTART AND LINK DOWN
-- Both leave the link as a copy leaving reset does.  A copy that restarts
-- numbers from 0, a link that went down numbers on.
procedure linkinit(x: end_t);
begin
  e[x].mode := TxInit;
  e[x].nsent := 0;
  e[x].n := 0;
  undefine e[x].q;
  newsession(x);
  e[x].up := false;
  undefine e[x].expect;
  e[x].ackowed := false;
  undefine e[x].rsess;
  undefine e[x].rgid;
  e[x].initackowed := false;
  e[x].stalls := 0;
  enqueue(x, Init);
end;

procedure restart(x: end_t);
begin
  e[x].inc := e[x].inc + 1;
  undefine e[x].peerinc;
  e[x].base := 0;
  linkinit(x);
end;

-- The link timeout exceeds two link latencies plus the acknowledgement
-- interval, so it only expires once nothing that could acknowledge the
-- oldest message is left in flight.
function hasmsg(l: end_t): boolean;
begin
  return exists i: 0..WCAP-1 do i < wire[l].n & wire[l].f[i].kind = FMsg end;
end;

function hasack(l: end_t): boolean;
begin
  return exists i: 0..WCAP-1 do i < wire[l].n & wire[l].f[i].kind = FAck end;
end;

function initackpending(x: end_t): boolean;
begin
  return e[x].initackowed |
         (exists i: 0..WCAP-1 do
            i < wire[x].n & wire[x].f[i].kind = FMsg & wire[x].f[i].m.mt = InitAck end) |
         (exists i: 0..TXQ-1 do
            i >= e[x].nsent & i < e[x].n & e[x].q[i].mt = InitAck end);
end;

function quiet(x: end_t): boolean;
begin
  if e[x].mode = TxInit then
    return !hasmsg(x) & !initackpending(1 - x);
  else
    return !hasmsg(x) & !hasack(1 - x) & !e[1 - x].ackowed;
  end;
end;

function settled(): boolean;
begin
  for x: end_t do
    if wire[x].n != 0 | e[x].n != 0 | e[x].mode != TxUp | !e[x].up | e[x].initackowed |
       e[x].produced != MAXMSG then
      return false;
    end;
  end;
  for x: end_t do
    if e[1 - x].rsess != e[x].sess | e[1 - x].rgid != e[x].nextgid then return false; end;
  end;
  return true;
end;

-- STARTSTATE
-- With SEQANY each end starts its stream at any sequence number, so a restart
-- or a link down can meet the far end at any point of its numbering, the wrap
-- included.
ruleset b0: seq_t; b1: seq_t do
startstate "link up"
begin
  undefine wire;
  undefine e;
  sessions := 0;
  for x: end_t do
    wire[x].n := 0;
    e[x].inc := 0;
    e[x].peerinc := 0;
    e[x].mode := TxUp;
    e[x].n := 0;
    e[x].nsent := 0;
    e[x].base := 0;
    newsession(x);
    e[x].produced := 0;
    e[x].up := true;
    e[x].ackowed := false;
    e[x].initackowed := false;
    e[x].restarted := 0;
    e[x].stalls := 0;
  end;
  if SEQANY then
    e[0].base := b0;
    e[1].base := b1;
  end;
  for x: end_t do
    e[x].expect := e[1 - x].base;
    e[x].rsess := e[1 - x].sess;
    e[x].rgid := 0;
  end;
  faults := 0;
  restarts := 0;
end;
end;

-- PRODUCERS AND CONSUMERS
ruleset x: end_t do
  rule "producer sends"
    e[x].mode = TxUp & e[x].n < TXQ & e[x].produced < MAXMSG
  ==>
  begin
    e[x].produced := e[x].produced + 1;
    enqueue(x, Data);
  end;

  -- The consumer answers an Init once its executor is idle.
  rule "consumer answers InitAck"
    e[x].initackowed & bufcount(x) < WIN
  ==>
  begin
    e[x].initackowed := false;
    if e[x].mode = TxBlocked then e[x].mode := TxUp; end;
    enqueue(x, InitAck);
    undefine e[x].initnext;
  end;
end;

-- MESSENGER
ruleset x: end_t do
  rule "messenger sends"
    cansend(x)
  ==>
  begin
    txpump(x);
  end;

  rule "link down"
    e[x].nsent > 0 & quiet(x) & e[x].stalls = LDR
  ==>
  begin
    -- Sequence number 0 is kept for the first Init after reset, so an
    -- InitAck can always tell which of the two it answers.
    e[x].base := seqadd(e[x].base, e[x].nsent);
    if e[x].base = 0 then e[x].base := 1; end;
    linkinit(x);
  end;

  rule "link timeout, replay"
    e[x].nsent > 0 & quiet(x) & e[x].stalls < LDR & wire[x].n + e[x].nsent <= WCAP
  ==>
  var fl: flit_t;
  begin
    e[x].stalls := e[x].stalls + 1;
    for i: 0..TXQ-1 do
      if i < e[x].nsent then
        undefine fl;
        fl.kind := FMsg;
        fl.m := e[x].q[i];
        fl.seq := seqadd(e[x].base, i);
        fl.replayed := true;
        wpush(x, fl);
      end;
    end;
  end;

  rule "messenger acknowledges later"
    e[x].ackowed & e[x].up & (wire[x].n < WCAP | wire[x].f[WCAP-1].kind = FAck)
  ==>
  begin
    ackback(x);
  end;

  -- Flits on wire[x] travel from end x to end d.
  rule "messenger receives"
    wire[x].n > 0
  ==>
  var fl: flit_t;
      k: seq_t;
      d: end_t;
      keep: 0..TXQ;
  begin
    fl := wire[x].f[0];
    wpop(x);
    d := 1 - x;
    if fl.kind = FAck then
      if e[d].up then
        k := seqdist(fl.ack, e[d].base);
        if k >= 1 & k <= e[d].nsent then
          for i: 1..TXQ do
            if i <= k then txpop(d); end;
          end;
          e[d].stalls := 0;
          txpump(d);
        end;
      end;

    elsif fl.m.mt = Init then
      -- The peer restarted or lost the link.  Every message this end still
      -- holds was meant for the peer's old state and is dropped, sent or not.
      -- Sequence numbers go on.  An end waiting for its own InitAck keeps its
      -- Init and what it already sent, and still ignores the peer until then.
      e[d].peerinc := fl.m.sinc;
      if e[d].up then
        e[d].expect := seqadd(fl.seq, 1);
        e[d].rsess := fl.m.sess;
        e[d].rgid := 1;
        ackback(d);
      end;
      if e[d].mode = TxInit then
        if e[d].nsent = 0 then keep := 1; else keep := e[d].nsent; end;
      else
        keep := 0;
        e[d].base := seqadd(e[d].base, e[d].nsent);
        e[d].nsent := 0;
        e[d].mode := TxBlocked;
      end;
      for i: 0..TXQ-1 do
        if i >= keep & i < e[d].n then undefine e[d].q[i]; end;
      end;
      e[d].n := keep;
      e[d].stalls := 0;
      newsession(d);
      e[d].initackowed := true;
      e[d].initnext := seqadd(fl.seq, 1);

    elsif fl.m.mt = InitAck & !fl.replayed &
          (e[d].mode != TxInit | (e[d].nsent > 0 & fl.m.answers = seqadd(e[d].base, 1))) then
      -- A fresh InitAck is taken at any sequence number and restarts the
      -- receiving half.  A replayed one only counts in sequence.  An end that
      -- has not yet sent its Init takes none, because the answer can only be
      -- to an Init of an earlier copy.
      e[d].up := true;
      e[d].expect := seqadd(fl.seq, 1);
      e[d].rsess := fl.m.sess;
      e[d].rgid := 1;
      e[d].peerinc := fl.m.sinc;
      ackback(d);
      if e[d].mode = TxInit then
        assert e[d].nsent > 0 & e[d].q[0].mt = Init "InitAck without an Init";
        txpop(d);
        e[d].stalls := 0;
        if e[d].initackowed then e[d].mode := TxBlocked; else e[d].mode := TxUp; end;
        txpump(d);
      end;

    elsif !e[d].up then
      -- restarted end, nothing counts before a fresh InitAck

    elsif fl.seq = e[d].expect then
      e[d].expect := seqadd(e[d].expect, 1);
      ackback(d);
      assert fl.m.mt != Init "Init in sequence";
      if fl.m.mt = Data then
        consume(d, fl.m);
      else
        -- a replayed InitAck that is next in sequence opens the session too
        e[d].rsess := fl.m.sess;
        e[d].rgid := 1;
        e[d].peerinc := fl.m.sinc;
      end;

    else
      -- duplicate or gap, dropped and acknowledged again
      ackback(d);
    end;
  end;
end;

-- FAULTS
-- Timing is free, so a flit lost or doubled anywhere on the wire behaves
-- like one lost or doubled as it reaches the head.
ruleset x: end_t do
  rule "link drops a flit"
    faults < MAXF & wire[x].n > 0
  ==>
  begin
    faults := faults + 1;
    wpop(x);
  end;

  rule "link duplicates a flit"
    faults < MAXF & wire[x].n > 0 & wire[x].n < WCAP
  ==>
  begin
    faults := faults + 1;
    for j: 1..WCAP-1 do
      if WCAP - j <= wire[x].n then
        wire[x].f[WCAP - j] := wire[x].f[WCAP - j - 1];
      end;
    end;
    wire[x].n := wire[x].n + 1;
  end;

  rule "copy restarts"
    restarts < MAXR & e[x].restarted < MAXRE & x < RESTARTERS
  ==>
  begin
    restarts := restarts + 1;
    e[x].restarted := e[x].restarted + 1;
    restart(x);
  end;
end;

rule "finished"
  settled()
==>
begin
end;

-- The hardware buffer has WIN entries for data, Init and InitAck together.
invariant "replay buffer within its entries"
  forall x: end_t do bufcount(x) <= WIN end;

invariant "data never shares the replay buffer with Init or InitAck"
  forall x: end_t do
    !((exists i: 0..TXQ-1 do i < e[x].nsent & e[x].q[i].mt = Data end) &
      (exists i: 0..TXQ-1 do i < e[x].n & e[x].q[i].mt != Data end))
  end;

liveness "every message of the current sessions delivered"
  settled();
