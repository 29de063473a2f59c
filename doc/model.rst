Lock protocol models
====================

The lock handshake and the messenger's replay rules are checked with rumur
before their RTL is written. We use three Murphi models in ``model/``:

* ``pls_lock.m`` holds the lock protocol between three copies (socket 0 is the
  master) with two stop agents per socket and one requester per socket. Links
  deliver in order and exactly once within a link session. A lost message shows
  up only as a delay and a replay report, which is what the messenger
  guarantees.
* ``pls_link.m`` holds one link between two copies with sequence numbers,
  cumulative acknowledgements, the replay buffer, losses, duplicates, restarts
  and link down. It checks that the messenger gives the guarantee that the
  first model assumes.
* ``pls_group.m`` holds the two-level lock protocol of an eight-socket system at
  its smallest size, a system master alone in its group and a relayed group of
  two sockets. It is described under Two-level model below.

``make model`` runs ``model/run.sh``, which generates C with rumur, compiles it
with ``cc -O2 -mcx16`` and runs each configuration below. A configuration fails
on any error, on a cover that is never hit, or when it runs past 5 minutes.
rumur uses every hardware thread unless ``MODEL_THREADS`` names a count, and
``MODEL_TIME_LIMIT`` changes the limit in seconds.

Protocol model
--------------

Every message of the protocol is modeled with the fields that the protocol
reads: epoch, holder or requester, debt and committed. The master runs the
sequencer phases (idle, stop, hold, flush, abort, init) and every socket runs the
local stop controller, its intake entry and its executor. The master's own
socket uses a loopback that never loses.

================ ===== ====================================================
size             model hardware
================ ===== ====================================================
sockets          3     4
stop agents      2     24
requesters       3     64
epoch modulus    4     256
link capacity    4     replay window of 8
================ ===== ====================================================

Checked properties:

* at most one executor has an access outstanding;
* an executor has an access outstanding only while every agent of every socket
  has acknowledged the stop;
* no state is stuck, and from every reachable state a state can be reached in
  which every request has been answered and every socket released (rumur
  liveness), so every stop ends in ``Resume``;
* every locked request is answered at most once, and the liveness property
  makes it exactly once;
* a message that a state does not expect stops the run, except where the
  protocol drops it (stale epoch, ``Resume`` to a running socket, a
  ``StopReq``, ``Deny`` or ``Grant`` for a request the intake has already
  answered);
* while no socket restarts and no link goes down, no message in flight is more
  than one epoch older than the master's epoch;
* nothing that an end sent before its peer took an ``Init`` is delivered to
  that peer after it;
* a core gets a result that carried debt only after every socket has flushed
  since the debt arose, or after a watchdog gave up on the flush.

Nondeterministic events, each bounded per run: link losses (a message to a peer
lost and replayed, a message from a peer lost and replayed, an acknowledgement
lost so that a delivered message is replayed, the master's ``Init`` delivered
twice), watchdog expiries (stop, hold, flush, abort-ack, init, local), socket
restarts, a link to a peer down at either end or both, and regulator denials.
Agent acknowledgements, executor reads and writes, the commit deadline, debt
and the torn outcome of a split write are free choices.

Constants at the head of each run select its events: the budget of each
kind, which watchdog can expire (``WDOG``), which copies restart (``RMODE``),
at which end and when a link goes down (``LDOWN`` and ``LWHEN``), and whether
the commit deadline can pass (``DEADLINE``).

Restart of the master
~~~~~~~~~~~~~~~~~~~~~

The model follows the interface specification (section Restart of the master):

* ``InitAck`` carries ``committed`` and ``debt`` as ``AbortAck`` does. An
  executor that commits after the master's ``Init`` sends no ``Unlock`` and
  keeps the core's result until its socket's next ``Resume``.
* The init phase ends on every peer's ``InitAck`` or on the init timeout. If an
  ``InitAck`` carried debt or the timeout expired, a flush at every socket
  comes first. That flush carries the master's epoch and is never aborted.
* A peer that restarts during the init phase is answered with ``InitAck`` and
  gets no ``Resume`` of its own.
* The holder's commit deadline can pass at any point before its commit. The
  operation then ends as under ``Abort``, and the hold watchdog follows in
  every run, outside the budget of expiries.
* A link to a peer can go down at the master's end, at the peer's end or at
  both. The end that gives up loses what it had not delivered, sends ``Init``
  and takes the far end as restarted. A peer takes the drop as the master's
  ``Init`` but owes no ``InitAck``.

Ghost generations count the ``Init`` messages that each end of a link has
sent. Every message carries the generation of its receiving end as the sender
knew it, and the messenger stops the run when it delivers one that is older
than its receiver. A second ghost records order debt from the completion that
took it until every socket has flushed. A socket's reset counts as its flush,
because the reset drops the writes its root ports held. Which root port holds
the writes is not modeled, so every socket reports the debt in ``AbortAck`` and
``InitAck`` until it has flushed.

Timers are modeled only by the order of their expiries:

* The init timeout and the abort-ack timeout expire only while no executor has
  an access outstanding and no ``Grant`` is on its way. For a holder that no
  message reaches, the init floor and the unreachable-holder bound give this
  order, because both exceed the commit deadline plus the committed tail.
* A local watchdog expires only while the master is idle and its own executor
  has finished. During the master's init phase the init phase bound of the
  local watchdog gives this order (interface specification, section Recovery
  and timers).

Messenger model
---------------

Two ends exchange data messages and the link control messages ``Init`` and
``InitAck``. Every flit can be dropped or duplicated as it reaches the head of
the wire, within the fault budget. Acknowledgements travel as their own flits
and coalesce with one already queued at the tail. The link timeout expires only
once nothing that could acknowledge the oldest message is still in flight,
which is what the timer ordering in the specification guarantees. Ghost fields
number the copies, the link sessions and the messages of a session.

With ``SEQANY`` each end starts its stream at any sequence number, so that a
restart or a link down meets the far end at any point of its numbering, the
wrap included. The modulus of 8 stands for 256 here too. It exceeds twice the
messages that can be outstanding, as rule 2 asks, and a restarted receiver
takes no number until the ``InitAck`` that answers its own ``Init``, so where
the old stream stands matters only within the window. With the receiver of a
restarted end brought up expecting 0, ``link_restart`` and ``link_wrap`` both
fail at once (51 and 1,451 states) on a message for an earlier copy.

=========================== ===== ==========
size                        model hardware
=========================== ===== ==========
sequence number modulus     8     256
replay buffer, ``Init`` and 2     8
  ``InitAck`` included
replays before link down    2     8
=========================== ===== ==========

Checked properties:

* a message is never delivered to a later copy of its receiver than the one it
  was sent to;
* within a session, messages are delivered in order with none lost or doubled;
* from every reachable state, a state can be reached in which every message of
  the current sessions has been delivered and both ends are up;
* the replay buffer never holds more entries than it has, and never holds a
  data message together with ``Init`` or ``InitAck``.

Results
-------

Each configuration is a line of ``model/run.sh``. The requesters column names
the sockets with a requester, each with one locked request. A run with an
expiry budget lets any watchdog expire unless the column names one.

=================== ========== ======================================= ========= ======
configuration       requesters events per run                          states    time
=================== ========== ======================================= ========= ======
lock_base           0, 1, 2    1 denial                                62,884    3 s
lock_loss           0, 1, 2    1 link loss                             2,068,716 108 s
lock_timer          0, 1, 2    1 watchdog expiry                       1,846,696 117 s
lock_restart        0, 1, 2    1 restart of any copy                   2,281,155 113 s
lock_deadline       0, 1, 2    commit deadline                         61,048    2 s
lock_master         1, 2       1 restart of the master, 1 link loss    878,414   44 s
lock_init_loss      1          1 restart of the master, its ``Init``   217,390   9 s
                               delivered twice, 1 init timeout
lock_init_down      1          1 restart of the master, the link to a  168,524   7 s
                               peer down at the master's end in the
                               init phase, 1 init timeout
lock_init_down_peer 1          as ``lock_init_down``, down at the      399,763   19 s
                               peer's end
lock_cut            0, 1       commit deadline, the holder's link      571,410   29 s
                               down at both ends after its ``Grant``,
                               1 watchdog expiry
lock_cut_init       1          as ``lock_cut``, 1 restart of the       220,113   9 s
                               master
lock_cut_peer       1          commit deadline, the holder's link      129,390   6 s
                               down at both ends after its ``Grant``,
                               1 restart of a peer, 1 abort-ack expiry
lock_stale          1, 2       1 restart of the master, then the link  833,663   40 s
                               to a peer down at the master's end
lock_third          1, 2       1 restart of the master, then 1 restart 419,839   21 s
                               of a peer in the init phase
link_faults                    2 messages each way, 2 link faults      9,014     0 s
link_restart                   2 messages each way, 1 fault, 1 restart 480,583   8 s
link_restart2                  2 messages each way, one end restarts   100,616   2 s
                               twice, no fault
link_wrap                      as ``link_restart``, any start number   2,691,274 58 s
link_wrap_faults               as ``link_faults``, any start number    576,896   20 s
link_wrap2                     as ``link_restart2``, any start number  605,220   14 s
=================== ========== ======================================= ========= ======

The figures are from one ``make model`` with ``MODEL_THREADS=2``, on the shared
machine at a load average of about 13 on 8 cores. The time includes the
liveness check but not the compilation. Rule 6 and the shared replay buffer cut
``link_restart`` from 5,947,183 states. Without rule 6, ``link_restart2`` fails
within 400 states (counterexample 7).

Every lock run covers a grant, a flush, every requester outstanding at once
and the event it enables. The runs with a loss, a peer restart, a link down
outside the init phase or an expiry that aborts also cover an abort, a commit
seen during an abort, a write completing after an abort and a flush after an
abort. The runs that restart the master cover the init phase's flush, an
``InitAck`` that carries debt and a commit after the master's ``Init``.

The restart rules are checked by these runs:

* Messages of the master's earlier copy, queued, in replay or on the wire when
  it restarts (``lock_restart`` and ``lock_master``). In ``lock_master`` a
  message of the old epoch can also be in replay when the restart comes. The
  messenger model restarts an end at any point of the far end's numbering,
  the wrap included (``link_wrap``, ``link_wrap_faults`` and ``link_wrap2``).
* A lost ``Init`` that is replayed after the peer took it (``lock_init_loss``).
  A lost ``Init`` that is replayed before delivery is only a delay here.
* A link declared down during the init phase, at either end
  (``lock_init_down`` and ``lock_init_down_peer``).
* A holder cut off after its ``Grant``, alone, with a restart of the master
  and with a restart of another peer (``lock_cut``, ``lock_cut_init`` and
  ``lock_cut_peer``).
* A third copy restarting during the init phase or its flush (``lock_third``).
* A commit record of the master's earlier copy (``lock_stale``,
  counterexample 8).

With both peers requesting and any watchdog, ``lock_init_loss``,
``lock_init_down_peer`` and ``lock_cut_init`` did not finish within 300 s on
one thread. ``lock_init_loss`` had then explored 3.9 million states and
``lock_init_down_peer`` 7.5 million, and ``lock_init_down`` passed with 2.99
million states in 238 s. With the init timeout as the only expiry and both
requesters, ``lock_init_loss`` and ``lock_init_down_peer`` took 1.76 and 2.76
million states and 200 and 264 s on one thread, too close to the limit. These
four runs now have the requester of socket 1 alone, so the lock is free or held
by socket 1 when the restart or the link down comes. ``lock_init_loss`` and the
two ``lock_init_down`` runs expire only the init timeout.

A restart of any copy paired with a cut-off holder and any watchdog passed 5.4
million states in 250 s on one thread and was stopped. A restart of a peer with
the requesters of sockets 0 and 1 passed 1.8 million states in 104 s. So
``lock_cut_peer`` restarts only a peer, has one requester and expires only the
abort-ack timeout, which can end the abort without the cut-off holder's
``AbortAck``.

Messenger rules
---------------

The architecture leaves open how a link resynchronises after a restart. The
messenger must follow these rules, which the messenger model checks.

1. A copy leaving reset puts ``Init`` as sequence number 0 at the head of its
   replay buffer for every peer and sends nothing else on that link until the
   link is up. Its receiver drops every flit from that peer, and ignores its
   acknowledgements, until the link is up.
2. ``Init`` and ``InitAck`` take entries of the 8-entry replay buffer, and an
   end answers an ``Init`` only when an entry is free. They never share the
   buffer with data, because an end in ``Init`` mode sends no data and an end
   sends no data while its own ``InitAck`` is unacknowledged (rule 6). The data
   window is therefore 8 whenever data flows. The sequence number modulus must
   exceed twice the number of messages that can be outstanding (8), which 256
   does.
3. An ``Init`` is accepted whatever its sequence number and whether replayed or
   not, and is reported to the local stop controller as a restart of the peer.
   The end drops every message it holds for that peer, sent or not, and numbers
   on from where it was. It sends nothing to that peer until the controller
   answers ``InitAck``. If its receiver is up it sets the expected number to the
   ``Init``'s plus one. An end that is itself waiting for ``InitAck`` keeps its
   own ``Init`` and what it has already sent, and its receiver stays down.
4. ``InitAck`` carries in its acknowledgement field the sequence number after the
   ``Init`` it answers. An end waiting for ``InitAck`` takes only one that is not
   marked replayed and that answers its own ``Init``, and none before its
   ``Init`` has been sent. It then sets the expected
   number to the ``InitAck``'s plus one, removes its ``Init`` from the replay
   buffer and the link is up. An end that is up takes a fresh ``InitAck`` the
   same way, and a replayed one only when it is next in sequence.
5. After the programmed number of replays without an acknowledgement that frees
   a message, the link is down. The end starts over as in rule 1, except that it
   numbers on, skipping 0, and reports the peer as restarted.
6. An end that has answered an ``Init`` sends no data until its ``InitAck`` is
   acknowledged. A copy that restarts twice before its first ``Init`` is
   answered can take the answer to its earlier copy's ``Init``, since both are
   numbered 0. Its acknowledgement of that answer reaches the other end after
   its own ``Init``, which dropped the answer there, so it frees nothing, and
   data leaves only once the answer to the later ``Init`` is acknowledged. That
   data follows the later answer on the wire.

A duplicated or replayed ``Init`` therefore reaches the peer as a second
restart. The master answers it as it answers a restart (drop the queued
requests of that socket, abort the open epoch or send ``Resume`` at once), so
the master must accept a second ``InitAck`` from a socket in the init phase and
a socket must accept a ``Resume`` while running.

Decisions
---------

These points are not fixed by the architecture. Each is modeled as written here.

* A socket answers the master's ``Init`` with ``InitAck`` only once its executor
  has no access outstanding, for the same reason as ``AbortAck``. The interface
  specification names the messenger as the sender of ``InitAck``. The local
  stop controller decides when, and the messenger sends it.
* ``Flush(E)`` is accepted by a socket that is still stopping in E or that is
  stopped since its own reset, because after an abort the flush reaches every
  socket. Such a socket answers ``FlushAck(E)`` once its root ports have sent
  their held writes.
* The abort-ack and init timeouts must each exceed the longest fabric access,
  MMIO included. Otherwise the master can send ``Resume`` while an aborted
  executor still has a write outstanding, and that write lands after other
  agents run again. The model lets these timeouts expire only while no executor
  has an access outstanding. The timer table should state this ordering.
* A socket's local watchdog releases its agents only while its own executor is
  idle. The model lets it expire only while the master is idle, which the timer
  ordering gives.
* A flush that times out is not run again. The abort that follows ends in
  ``Resume`` without a flush, and the debt is logged. An abort-ack timeout also
  skips a flush owed by a commit seen during the abort.
* When a peer restarts during an abort, the master clears that socket's
  ``AbortAck`` and sends it ``Abort`` again after ``InitAck``.
* ``Abort`` while a write is outstanding lets the write finish. A single-line
  write then commits and ``Unlock`` follows, a split lock cut after its first
  write is poisoned. Both match the abort table of the interface specification.
* A locked request is accepted from a cluster only while its socket is running,
  and the intake sends ``LockReq`` only once the link to the master is up.
* A request held by a copy that restarts is lost with the copy and is not
  answered.
* A ``Resume`` that reaches a running socket (after its local watchdog, or a
  second ``Resume`` after a doubled ``Init``) is dropped and counted.
* No message in flight is ever more than one epoch older than the master's
  epoch, because each link is in order and every socket answers each epoch
  before the next opens, or the watchdogs end it. With an epoch modulus of 4 in
  the model and 256 in hardware, a stale message cannot alias the open epoch.
  A master restart resets the epoch, and the link rules drop every message of
  the old session.

The rules of the master's restart left the following open. Each is modeled
as written here and should go into the interface specification.

* A socket clears its record of a commit when it takes ``StopReq``, when it
  takes the master's ``Init`` and when its link to the master goes down, so
  ``AbortAck(E)`` sets ``committed`` only for a commit in the open epoch E
  (counterexample 8).
* A committed ``AbortAck(E)`` counts as the commit of E when no ``Unlock(E)``
  arrived, because the link rules can drop the ``Unlock``.
* The master drops an ``InitAck`` outside its init phase. After a link down it
  aborts the open epoch, so the ``AbortAck`` that follows the ``InitAck``
  reports the commit and the debt.
* A second ``InitAck`` from one socket during the init phase adds its debt.
  A link that goes down during the init phase leaves an earlier ``InitAck``
  of that socket counted. Its executor has finished, and the master's new
  ``Init`` is answered as well.
* A socket that owes ``InitAck`` and whose executor has finished sends it
  before it takes the next message from the master. Taking the ``Init``
  emptied its replay buffer, so the ``InitAck`` never waits for an entry.
  Otherwise a ``FlushAck`` of the init phase's flush, produced before the
  ``InitAck`` of a replayed ``Init`` had left, is dropped by the messenger.
* When a socket restarts, or its link goes down, during the init phase's flush
  or the flush after an abort, the master sends it ``Flush`` again after its
  ``InitAck`` and waits for its ``FlushAck``, as it does with ``Abort``.
* A flush run again after an abort takes the first ``FlushAck(E)`` of each
  socket and drops a second. The ``FlushAck`` of the run that the abort cut
  can arrive during the second run, and that socket has flushed.
* A result that waits for ``Resume`` when the master's ``Init`` arrives stays
  held until the socket's next ``Resume``, like the result of a commit made
  after the ``Init``.
* A socket whose link to the master goes down owes no ``InitAck``. Its
  messenger drops what it held for the master and sends nothing else until
  the master's ``InitAck`` brings the link up. A commit after the drop is
  reported through the ``AbortAck`` of the epoch that the master aborts, with
  ``committed`` clear and the debt of its root ports. The specification's
  window "until its ``InitAck`` has left" has no end in this case.
* A running socket that receives ``Abort(E)`` answers ``AbortAck(E)`` and
  keeps running. This happens when its link to the master went down, its
  local watchdog released it, and the master's ``StopReq(E)`` was dropped with
  the link.
* The init and abort-ack timeouts expire only after every ``Grant`` sent
  before them has arrived, as in the two-level model (counterexample G4).

Counterexamples
---------------

Each of these was found by a run, and the protocol above contains its fix. Each
should become a directed top-level test.

1. Flush after an abort reaches a restarted socket (protocol model).

   * The holder on socket 0 commits with debt, and ``Unlock`` is still in the
     loopback.
   * Socket 1 restarts. Its ``Init`` makes the master abort the epoch.
   * The master sees ``Unlock`` during the abort, so a flush is owed.
   * After every ``AbortAck`` the master sends ``Flush(E)``. Socket 1 is stopped
     since reset and has no epoch, and rejects it.

   Fix: a socket stopped since reset, or still stopping in E, accepts
   ``Flush(E)`` and answers ``FlushAck(E)``.

2. Sequence numbers alias when control messages are counted (messenger model).

   * End A sends two messages to end B, and B restarts with a doubled ``Init``.
   * A answers each ``Init`` with an ``InitAck``, so four messages are
     outstanding with a modulus of 4.
   * B's acknowledgement wraps to the oldest number and A ignores it, then
     replays. B delivers a message meant for its earlier copy.

   Fix: ``Init`` and ``InitAck`` are counted in the outstanding messages, and the
   modulus exceeds twice that count.

3. A restarting end loses its own ``Init`` (messenger model).

   * Both ends restart. End A's wire is full, so its ``Init`` is still queued.
   * A receives B's ``Init`` and drops everything it holds, its own ``Init``
     included, then answers ``InitAck``.
   * B comes up on that ``InitAck``, but A waits for an ``InitAck`` that B never
     sends, and replays forever.

   Fix: an end waiting for ``InitAck`` keeps its own ``Init``.

4. A stale ``Init`` brings up a restarted end (messenger model).

   * End A restarts and its ``Init`` is doubled. B answers the first, and A comes
     up and sends data to B.
   * B restarts. The doubled ``Init`` from A reaches B's new copy, which took it
     as the peer's restart and brought its receiver up.
   * A's data, sent to B's old copy, is delivered to the new one.

   Fix: an end waiting for its own ``InitAck`` takes a peer's ``Init`` as a
   restart of the peer but keeps its receiver down.

5. The replay buffer fills with ``InitAck`` messages (messenger model).

   * End B restarts. A's ``InitAck`` is lost, B replays ``Init``, and A answers
     again. That answer is lost too.
   * A's buffer now holds its earlier messages and two ``InitAck`` messages that
     B, still waiting, ignores because they come back marked replayed.
   * A has no room to answer B's next ``Init``, and the link stays stuck.

   Fix: an ``Init`` drops every message held for that peer, sent or not, and a
   link that makes no progress goes down and starts over.

6. An ``InitAck`` answers the wrong ``Init`` (messenger model).

   * End B's link goes down and B sends an ``Init`` whose number wrapped to 0.
   * A answers it, and before that ``InitAck`` arrives B's copy restarts and
     sends its own ``Init``, also numbered 0.
   * B's new copy takes the old ``InitAck``, comes up, and receives data that A
     sent to its old copy.

   Fix: ``InitAck`` names the ``Init`` it answers, and a link-down ``Init`` never
   uses sequence number 0.

7. A copy that restarted twice receives data meant for its earlier copy
   (messenger model, ``link_restart2`` without rule 6).

   * End B restarts and sends ``Init``, then restarts again before the answer
     arrives. Its second ``Init`` is numbered 0 too.
   * End A answers the first ``Init`` and sends data to B's earlier copy.
   * B's later copy takes that ``InitAck``, which names the right number, comes
     up and delivers the data.

   Fix: rule 6. The same run found that the model, unlike the messenger, let an
   end take an ``InitAck`` before its own ``Init`` had left, and rule 4 now says
   so.

8. A commit of the master's earlier copy reported in its new epoch (protocol
   model, ``lock_stale`` with ``KEEPCOMMIT`` set).

   * Socket 1 holds epoch 1, commits and sends ``Unlock(1)``.
   * The master restarts before the ``Unlock`` arrives, and its epochs start
     again. Both peers answer its ``Init``, and the init phase ends in
     ``Resume``.
   * Socket 2's request opens the new epoch 1. Before the init phase's
     ``Resume`` and ``StopReq(1)`` reach socket 1, the master's end of that
     link goes down and drops both. The master sends ``Init`` and aborts
     epoch 1.
   * Socket 1 takes the ``Init`` and then ``Abort(1)``, and answers
     ``AbortAck(1)`` with ``committed`` set by its record of the old epoch 1.
     The master stops the run on a commit from a socket that does not hold
     the lock. Had socket 1 held the new epoch, the old commit would have
     counted as its commit.

   Fix: a socket clears its record of a commit when it takes ``StopReq`` and
   when it takes the master's ``Init`` or its link to the master goes down.
   With the record kept at the ``Init``, as the interface specification
   allows today (``KEEPCOMMIT=true`` on the line of ``lock_stale`` in
   ``model/run.sh``), ``lock_stale`` fails after 605,608 states with a trace
   of 40 rules.

What the models leave out
-------------------------

* Arbitration order. The master picks any waiting request, so the grant bound
  of 64 tenures is left to the formal proof of the arbiter. The liveness
  property shows that no request can be trapped, not that it is granted in
  order.
* Timing. Only the order of the timers is modeled, through the guards named
  above.
* Tenants, lock classes, the stuck agent reported in ``AbortAck`` and the error
  log contents.
* The protocol model doubles only the master's ``Init``, not a peer's, and
  takes at most one link down per run. It relies on the messenger model for the
  numbering of ``Init`` and ``InitAck``, and takes an ``InitAck`` only when
  it answers the latest ``Init`` of its receiver.
* The protocol model merges each link's wire with its replay buffer. An end
  that takes an ``Init`` also drops what is still on the wire toward the
  peer. That loses nothing while the peer's receiver is down, but after a
  doubled ``Init`` a ``LockReq`` already on the wire is dropped with the rest
  instead of reaching the master.
* The commit point is the first write. The MMIO read that is the commit point
  of an MMIO lock, and the six accesses of its tail, are not told apart from
  other accesses, and the commit deadline applies to the first write.
* Pairs of the new events beyond those in the results table. A peer restarts
  after the master only during the master's init phase (``lock_third``), a
  link goes down during the init phase only without a loss, and the holder's
  link is cut only after its ``Grant``. From ``lock_master`` on, the runs
  leave out the master's requester, except ``lock_cut``, which leaves out the
  requester of socket 2. The runs with one requester leave out a second
  request that waits through the restart or the link down. These cuts keep
  each run within the time limit.
* Two restarts of one copy are checked only without link faults and with the
  other end running (``link_restart2``). With a duplicated ``InitAck`` the later
  copy could still take a duplicate of the answer that its earlier copy had
  acknowledged, if it restarted between the original and the duplicate.
* One restart of each end of a link in one run, and two faults together with a
  restart, exceed the 5-minute limit and are not part of ``make model``.

Two-level model
---------------

``pls_group.m`` models the lock protocol of the architecture's eight-socket
system (section Eight sockets) at its smallest colliding size. Socket 0 is the
system master and is alone in its group. Socket 1 is the group master of the
second group and runs the relay, and socket 2 is its member. Every socket has
one requester with one locked request, except in the runs named under What the
two-level model leaves out. Messages, epochs, phases, watchdogs and
restarts follow ``pls_lock.m``, so a socket of the relayed group runs the same
local stop controller, intake and executor as a peer there. The relay is
modeled as the interface specification gives it (section Eight sockets):

* it forwards ``StopReq``, ``Flush``, ``Abort`` and ``Resume`` to both members,
  its own socket through its loopback, ``Grant`` and ``Deny`` to the requester's
  socket, and ``Unlock`` up unchanged;
* it collects ``StopAck``, ``FlushAck`` and ``AbortAck`` per epoch and answers
  once, with ``committed`` and ``debt`` ORed and the lowest stuck socket;
* it queues ``LockReq`` upward and lets one leave only while two credits stay
  free and no answer is waiting, so acknowledgements, ``Unlock`` and ``Fault``
  never wait behind it;
* it queues each ``Fault`` until a credit is free, and the answers that follow
  wait behind it;
* on its master's ``Init``, or when its own end of the link to the system
  master goes down, it drops the queued ``LockReq`` and ``Fault`` messages,
  ends its collection, sends ``Init`` to both members and drops what a member
  sends until that member's ``InitAck``;
* it answers a member's ``Init`` and reports it in ``Fault``, and it reports a
  replay on the member's link in ``Fault`` with the lost message's type and
  epoch;
* when its own end of the member's link goes down, it empties that member's
  queue, sends ``Init`` to the member and reports it in ``Fault`` as a restart
  of the member.

A member's report that is still queued when the relay takes its master's
``Init`` is dropped with the queues (rule 25 of the interface specification's
Eight sockets decisions). While the relay owes its master ``InitAck`` it
queues no ``Fault`` (rule 5).

A link goes down at one end, or at both ends of one cut. The end that gives up
sends ``Init`` and takes the far end as restarted, as the messenger does after
its last replay. What it had on the wire is lost or was delivered ahead of its
``Init``, except on the relay's end of the member's link, where the member's
queue is emptied. A member whose link goes down takes the drop as its
master's ``Init`` but owes no ``InitAck``, because no ``Init`` arrived, and so
does the relay when its end of the link to the system master goes down. The
system master takes the drop of its link to the relay as a restart of the
relay's copy, and takes the relay's ``InitAck`` that follows as the answer to
its own ``Init``, outside its init phase. As in the messenger, ``Init`` is
numbered, an ``InitAck`` that answers a replaced ``Init`` is never taken, and an
end that owes ``InitAck`` holds every other message until it has sent it.

========================================= ===== ========
size                                      model hardware
========================================= ===== ========
sockets                                   3     8
groups                                    2     2
sockets in the relayed group              2     4
stop agents per socket                    2     24
requesters                                3     128
epoch modulus                             4     256
link capacity                             4     replay window of 8
member's downward queue and link          6     24
relay's upward ``LockReq`` queue          2     64
relay's upward answer queue               4     not given
upward credits kept for acknowledgements  2     2
========================================= ===== ========

The member's downward queue is the member link itself, so its bound of 6 also
holds what is on the wire.

Checked properties:

* at most one executor has an access outstanding, and only while every agent
  of all three sockets has acknowledged the stop;
* no state is stuck, and from every reachable state a state can be reached in
  which every request has been answered, every socket released, the relay has
  no collection open and owes no ``InitAck``, and every link and queue is empty,
  so every stop ends in ``Resume``;
* every locked request is answered at most once, and by the liveness property
  exactly once;
* the relay stops the run on a member's second acknowledgement of one
  collection, on ``StopAck`` or ``FlushAck`` of the open epoch outside its
  phase unless the epoch was aborted, on ``AbortAck`` of the open epoch outside
  the abort, on an ``InitAck`` it did not ask for and on any message type it
  never takes;
* the system master stops the run on a committed ``AbortAck`` from a child that
  does not hold the lock, and on an ``AbortAck`` naming a stuck socket of
  another child;
* the relay's two upward queues, its hold for its own socket, every link and
  every loopback never overflow;
* the relay queues no ``Fault`` while it owes its master ``InitAck``;
* while no copy restarts, no message in flight is more than one epoch older
  than the system master's epoch.

Nondeterministic events, each bounded per run: one link loss on the link
between the groups or on the member's link (a message lost, a message from the
far end lost, an acknowledgement lost), one watchdog expiry (the system
master's stop, hold or flush limit, a local watchdog, the two init waits after
a restart of the system master, or the abort-ack limit after a restart of the
relay), one restart of the relay's, the member's or the system master's copy,
one link down (at one end of the link between the groups or of the member's
link, or at both ends of one of them) and one regulator denial. A run enables
one kind, a restart and the wait that follows it, or one of the pairs named in
the results. Agent acknowledgements, executor reads and writes, debt, the
outcome of a write after an abort and every delivery order allowed by the links
are free choices. In ``group_down_master`` a message that the relay sent up
keeps its credit after delivery until a free choice returns it, so that
``LockReq`` messages queue at the relay.

The timer order of the two-level rule is modeled by guards. The system
master's abort-ack and init waits expire only once their ``Abort`` or ``Init``
has reached every socket and no executor has an access outstanding, and its
init wait only once the relay's ``InitAck`` is on its way, because the relay's
wait is shorter. The relay's init wait expires only once both members hold its
``Init`` and neither has an access outstanding. A local watchdog expires only
while the system master is idle.

Two-level results
~~~~~~~~~~~~~~~~~

Each configuration is a line of ``model/run.sh`` and runs under ``make model``.
Every run has two stop agents per socket. The requesters column names the
sockets with a requester. The figures are from ``MODEL_THREADS=1 bash
model/run.sh`` with the configuration's name, the script that ``make model``
runs, three runs at a time on the shared machine (load average about 10 on 8
cores). The time includes the liveness check but not the compilation.

======================== ========== ================================= ========= ======
configuration            requesters events per run                    states    time
======================== ========== ================================= ========= ======
group_base               0, 1, 2    1 denial                          80,963    4 s
group_loss               1, 2       1 loss between the groups         381,623   27 s
group_loss_cross         0, 2       1 loss between the groups         355,122   25 s
group_loss_member        1, 2       1 loss on the member's link       408,267   30 s
group_loss_member_cross  0, 2       1 loss on the member's link       378,399   27 s
group_timer              1, 2       1 stop, hold or flush expiry      381,543   28 s
group_timer_cross        0, 2       1 stop, hold or flush expiry      355,024   29 s
group_local              0, 1, 2    1 local watchdog expiry           72,756    5 s
group_restart            0, 1, 2    1 restart of the relay's copy     1,538,024 108 s
group_member             1, 2       1 restart of the member's copy    570,760   33 s
group_member_cross       0, 2       1 restart of the member's copy    517,402   32 s
group_master             0, 1, 2    1 restart of the system master    282,109   17 s
group_init               0, 1, 2    1 restart of the system master,   769,360   49 s
                                    1 init wait expiry
group_abort_ack          1, 2       1 restart of the relay's copy,    804,419   62 s
                                    1 abort-ack expiry
group_down_master        1, 2       link between the groups down at   565,218   51 s
                                    the system master, slow
                                    acknowledgements
group_down_relay         1, 2       link between the groups down at   738,523   61 s
                                    the relay
group_down_member        1, 2       member's link down at the relay   1,045,129 95 s
group_down_member_end    1, 2       member's link down at the member  825,270   75 s
group_down_both          2          link between the groups down at   1,462,754 112 s
                                    both ends
group_down_member_both   2          member's link down at both ends   1,104,193 103 s
group_member_loss        2          1 restart of the member's copy,   317,683   22 s
                                    1 loss between the groups
group_report             2          1 restart of the member's copy,   553,583   40 s
                                    link between the groups down at
                                    the system master
group_report_relay       2          1 restart of the system master,   273,771   14 s
                                    member's link down at the relay
group_report_down        2          1 restart of the system master,   fails, G6
                                    member's link down at the member
group_report_cut         0, 2       1 restart of the system master,   fails, G7
                                    member's link down at the relay
======================== ========== ================================= ========= ======

``group_down_relay`` was run alone. ``group_report_down`` stops after 140,000
states in 4 s with a trace of 33 rules, and ``group_report_cut`` after 2.78
million states in 82 s with a trace of 59 rules. The lock protocol and
messenger configurations of that time were run in the same way and passed. The
``make model`` run of the Results table ran all 45 configurations of ``model/run.sh``. The 23 two-level ones
above that pass did so with the same states in 3 to 103 s. The runs of
``group_report_down`` and ``group_report_cut`` failed with the same
counterexamples, after 209,797 and 1,435,349 states with traces of 33 and 59
rules, so ``make model`` failed.

Every run covers a grant to the member and, where it has a requester, to the
relay's socket, a flush, every requester outstanding at once, and the event it
enables. The runs with an abort also cover the relay collecting
``AbortAck``, a commit seen during an abort and a flush after an abort. The
runs with a loss on the member's link, a restart of the member or the member's
link down cover a ``Fault`` on the upward link, the runs with a restart of the
system master or with the link between the groups down at the system master
cover the relay owing ``InitAck``, and those with a restart of the system
master or the relay, or a link down at the relay's end or between the groups,
cover the member waiting behind the relay's ``Init``. ``group_down_master``
covers a ``LockReq`` waiting in the relay's queue and dropped there, and the
relay's ``InitAck`` on its way to the system master after the drop. The runs
that pair a member's ``Init`` with its master's ``Init`` cover a member's
report dropped at the master's ``Init``, and the runs with both ends down
cover the second end going down.

Two-level counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~

Each was found by a run before the rule that fixes it was written. The fixes
are rules of the interface specification (section Eight sockets, Decisions),
and each is planned as a system test of the two-groups-of-two build.

G1, a ``StopAck`` after the ``AbortAck`` (``group_loss`` and ``group_timer``)
   The stop of epoch E is aborted while the relay's own socket is still
   stopping. That socket answers ``AbortAck(E)`` and then ``StopAck(E)``, and
   the ``StopAck`` reaches the relay after it has answered ``AbortAck(E)`` for
   the group, so the relay took it as a second stop. Fix: rule 1, the relay drops
   ``StopAck(E)`` and ``FlushAck(E)`` once it has taken ``Abort(E)``.

G2, an ``Unlock`` lost with the relay's copy (``group_restart``)
   The member holds the lock, commits and sends ``Unlock(E)``, and the relay's
   copy restarts while the ``Unlock`` is on the member's link. The system master
   aborts E, and the member answers ``AbortAck(E)`` committed, but no ``Unlock``
   ever arrives. Fix: rule 2, a committed ``AbortAck`` is the commit, debt
   included.

G3, a restarted member gets the old epoch's messages (``group_member``)
   The member's request is selected and the member's copy restarts. The relay
   answers its ``Init`` at once, and then forwards the ``StopReq`` and ``Grant``
   that the system master sent before it took the ``Fault``, so the new copy
   gets a ``StopReq`` naming a request it never made and a ``Grant`` while it
   is stopped since reset. Fix: rule 3, the intake rules for an answered
   request apply.

G4, an init wait that ends before its ``Init`` has arrived (``group_init``)
   This one is a fault of the model. The system master restarts while a ``Grant`` to the
   relay's socket is still on its way, and its init wait expired at once. Its
   ``Resume`` released socket 0 before the ``Grant`` started the executor on
   socket 1. The hardware cannot do this, because the init wait outlasts the
   way down and the longest tail (rule 7 and the timer table). Fix: the model's
   init and abort-ack waits expire only once their ``Init`` or ``Abort`` has
   reached every socket and, for the system master, the relay's answer is on
   its way.

G5, the relay's own socket stopped before its ``InitAck`` (``group_init``)
   After the system master's restart the member answers the relay's ``Init``,
   and the relay's init wait expires before its own socket answers. The
   ``Resume`` and the next ``StopReq`` reach that socket through the loopback
   at once. Its ``StopAck`` leaves before its ``InitAck`` and the relay drops it,
   so the stop never completes. Fix: rule 6, messages for a member that has not
   answered the relay's ``Init`` wait in its queue, the own socket included.

G6 and G7 are open. The specification does not settle them yet, so their runs
fail under ``make model`` and stay in ``model/run.sh`` as they are.

G6, a link-down ``Init`` taken as the member's answer (``group_report_down``)
   The member holds the lock and its executor has a read outstanding when the
   system master restarts. The relay sends ``Init`` to both members, and its
   own socket answers. Before the relay's ``Init`` reaches the member, the
   member's end of its link goes down. The member stops its executor as in an
   abort, which leaves the read outstanding, and sends ``Init``. The relay
   takes that ``Init`` as the member's answer (rule 9), sends no ``Fault``
   (rule 5) and answers ``InitAck`` for the group. The system master ends its
   init phase, and its ``Resume`` releases socket 0 while the member's read is
   still outstanding, which breaks the check that an executor runs only while
   every agent is stopped. Rule 9 is safe for a member's new copy, whose
   executor is idle, but not for a copy whose link went down. An ``Init`` after
   link down is never numbered 0, so the relay could tell the two apart and
   wait for the ``InitAck`` of a copy whose link went down.

G7, a commit from before the system master's restart (``group_report_cut``)
   The member commits epoch 1, and the system master restarts before the
   ``Unlock`` arrives, so its epochs start again. The ``Resume`` that ends its
   init phase and the ``StopReq`` of its new epoch 1, held by socket 0, are
   still in the member's queue when the relay's end of the member's link goes
   down and empties it. The relay reports the member as restarted and the
   system master aborts the new epoch 1. The member, stopped since the relay's
   ``Init``, takes ``Abort(1)`` and answers ``AbortAck(1)`` with ``committed``
   set by its own epoch 1. The relay passes it on, and the system master stops
   the run on a committed ``AbortAck`` from a child that does not hold the lock.
   The member cannot tell this ``Init`` from that of a relay restart, after
   which rule 2 needs its record. One way out is that a socket sets
   ``committed`` only when ``Abort(E)`` names it as the holder.

The same runs found four faults of the model, each fixed in ``pls_group.m``:

* A ``LockReq`` that the member sent once its link was back overtook the
  queued ``Fault`` of its ``Init``. The system master dropped it as a request
  of a restarted socket, and it was never answered. The credit rule of the
  Relay section forbids this, because the ``Fault`` waits only for a credit and
  the ``LockReq`` needs three, so a ``LockReq`` now leaves only when no answer
  waits. That order rests on the credit rule alone and deserves a system test.
* A member that owed ``InitAck`` sent ``StopAck`` first. The messenger holds
  every other message until its ``InitAck`` has left (messenger rule 3).
* The member's ``InitAck`` to the relay's earlier ``Init`` answered the one sent
  after the relay's end of the member's link went down. ``InitAck`` now names
  the ``Init`` it answers (messenger rule 4).
* When both ends of the link between the groups went down, the relay's own
  socket answered the first of two ``Init`` messages in the loopback and its
  second answer was unexpected. The relay now counts the ``Init`` messages it
  sends through the loopback.

What the two-level model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Losses that cannot abort anything. A loss is made only while the lost
  message's epoch is still the system master's epoch and not yet ended,
  because any other loss is only a delay and a log entry.
* Most pairs of events. A loss, an expiry, a restart and a link down are each
  checked alone, and only the pairs in the results table together. A link
  down is not paired with a watchdog expiry, a restart of the relay's copy or
  a loss, and no copy restarts twice.
* The replays that come before a link goes down. The model takes the link
  down at once, without the replay reports of the messages that were not
  acknowledged, because the drop itself aborts an open epoch.
* Whether a write after a link down is reported as committed. A member whose
  link goes down handles its executor as on the master's ``Init``. A write that
  then completes sends no ``Unlock``, and the member's ``AbortAck`` does not
  set ``committed``, so its debt is not flushed, although the system master did
  not restart. The specification does not say which the member must do, and
  no property of the model depends on it.
* The size of the member's queue. The model merges it with the member's link,
  so its bound of 24 is not checked. The relay's upward queue has one
  ``LockReq`` per requester, as in hardware.
* The flush run again after an abort cut it (interface specification, section
  Abort). As in the protocol model, a flush that an abort cut is not run again,
  so a second ``Flush(E)`` never reaches the relay.
* The stuck agent's number. ``AbortAck`` names a socket with a stuck agent, and
  the relay's choice of the lowest such socket is checked only to stay inside
  the group.
* Timing, arbitration order, tenants, classes and the error log, as in the
  protocol model.
* Three requesters together in the runs with a loss, a stop, hold or flush
  expiry, a member restart or the abort-ack wait. Each of these runs without
  the system master's requester, so the two requests of the relayed group meet
  in the relay's upward queue. All but the abort-ack run also run a second time
  (``_cross``) without the requester of the relay's socket, so a request of
  each group competes. On an earlier version of the model with all three
  requesters, ``group_loss``, ``group_loss_member`` and ``group_timer`` took
  about 3.9 million states and 260 to 280 s on one thread, ``group_member``
  took 297 s, and ``group_abort_ack`` had passed 7.5 million states after
  192 s. The shared machine then ran them at about half speed, past the limit.
  The link-down runs have the two requesters of the relayed group, and the
  runs with both ends of a link down or with two events one or two
  requesters. On earlier versions of this model with three requesters, a
  link down at either end of the link between the groups reached 9.9 million
  states and did not finish its liveness check in 300 s on two threads, and
  one at either end of the member's link passed 14.5 million states in 300 s.
  With the two requesters of the relayed group, both ends of the link between
  the groups and of the member's link passed 2.2 and 3.5 million states in
  100 and 150 s on one thread and were stopped.

