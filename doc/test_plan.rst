Test plan
=========

The block is verified at three levels. Unit testbenches cover the units whose
behaviour is hardest to reach from the ports (root-port shim, arbiter,
messenger) and the ALU. The system testbench builds two or four copies of
``pls_top`` with behavioural clusters, root ports and devices, home slices, a
fabric and links, and checks every transfer against a transaction-level
reference model written from the port-level specification. Bound checker
modules in ``dv/chk`` carry each unit's handshake, queue and invariant
assertions, and they are compiled into every simulation.

Every test runs on a fixed seed with random initial state and random
backpressure on the ready signals that the testbench drives, and has a cycle
watchdog. ``make test`` runs them all and prints the count.

Unit tests
----------

============== =================================================================
unit           tests
============== =================================================================
pls_alu        every operation at every size, directed corners and 20,000 random
               vectors against an integer model
pls_ioshim     order, drain_hold, drain_push, hold_debt, link_order, mmio,
               reset_settle, stamp_wrap
pls_arb        order, same_cycle, deny, eligible, drop_init, fairness,
               non_master, back_to_back
pls_arb at     saturate, stale_head, stale_both, mixed (unit ``arb_banks``,
8 sockets      built with ``+define+PLS_MAX_SOCKETS=8``)
pls_xmsg       deliver, loss, dup, replay, credits, broadcast, idle_ack,
               link_down, per_source, init_wait, both_restart, double_restart
pls_xmsg at    deliver, replay, loss, broadcast, credits, link_down,
8 sockets      unused_port, restart_links, hold_init_ack, double_restart (unit
               ``xmsg8``, built with ``+define+PLS_MAX_SOCKETS=8``)
pls_topology   masters, single, route, held (unit ``topology``, built with
               ``+define+PLS_MAX_SOCKETS=8``)
pls_reg        refill, debit, charge, eligibility, collide, reprogram, share,
               once on the behavioural array and once on the macro models
pls_far        ops, errors, random, backpressure, rate, chain, close,
               same_cycle, reset
pls_group      broadcast, grant, upward, collect, stale, room, ack_first,
               unlock_order, depth, member_init, replay, replay_answer,
               replay_burst, replay_round, master_init, upward_down,
               init_wait, member_down, inactive, random (unit
               ``group`` at 8 sockets, two groups of four, and ``group4`` in
               the four-socket build, two groups of two)
pls_far_reject reject and reset: requests at random rates against random
               response back-pressure, with resets, and every response compared
               with the request it answers
pls_csr_tally  200,000 random cycles of events and register reads on a 64-bit
               and a 32-bit tally against a model of the counts, with resets,
               once on the behavioural array and once on the macro models
pls_csr        replay_links: a different number of replay reports on the link
               to every socket, then ``REPLAY_COUNT`` and ``LINK_DOWN_COUNT``
               read over APB (unit ``csr``, and ``csr8`` built with
               ``+define+PLS_MAX_SOCKETS=8``, where the links to sockets 4 to 7
               have no counter)
============== =================================================================

The root-port shim testbench models the device, the fabric and the MMIO
requesters and checks every transfer against stamp order. Fabric read data is
poisoned at random, and the poison must reach the device. The hold_debt test
also lets an executor read outlive its epoch and complete after ``Resume``,
either while the port is open or in the next stop behind held writes. The shim
must drop that completion without debt, and the next executor completion of the
stop must still carry debt.

The stamp_wrap test resets the shim with nothing presented. While it is
stopped, stamp 65,535 is presented on one class and stamp 0 on the other in the
same cycle, followed by posted writes 1 to 7. It runs once with the DMA read
older and once with the posted write older. At ``Resume`` the older transfer
must enter the fabric first, and the rest follow the model's stamp order.

The eight-socket arbiter testbench keeps one queue per bank in arrival order,
with same-cycle arrivals ranked by the rotating socket priority, and counts the
takes each request has waited. Its reference pick is the oldest eligible request
of each bank, the one with the larger count winning (counts taken up to 255),
and a tie going to the bank that did not have the last grant. Every cycle the
pick must equal the reference pick of the inputs three cycles earlier, or be
absent in the two cycles after a take, a drop or an ``Init``. A request whose
tenant stayed eligible while it waited must be granted within 128 tenures of its
arrival. The tests are as follows.

* saturate: all 128 requesters keep a request outstanding with every tenant
  eligible, for 40,000 cycles. The run fails if no request waited at least 112
  tenures, since the queues would then never have filled.
* stale_head: one request of a throttled tenant waits in bank 0 until it has
  waited 275 tenures while the other requesters saturate. Its tenant then becomes
  eligible, with bank 1 holding only fresh heads, and it must be the next grant.
* stale_both: three throttled requests in each bank saturate together. Once
  eligible they must be the next six grants, alternating between the banks.
* mixed: random Deny, drops, ``Init``, eligibility changes and a reset in the
  middle of traffic, with every Deny checked for its requester, tenant and
  destination.

.. list-table:: Results of ``dv/unit/run_unit.sh arb_banks`` (seeds 1 and 2)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - seed 1
     - seed 2
   * - saturate
     - 5,447 grants, longest wait 128 tenures
     - 5,457 grants, longest wait 128 tenures
   * - stale_head
     - 799 grants, throttled request granted after 277 tenures
     - 797 grants, throttled request granted after 276 tenures
   * - stale_both
     - 812 grants, throttled requests granted after 275 tenures
     - 804 grants, throttled requests granted after 275 tenures
   * - mixed
     - 1,250 grants, 3,801 Denies
     - 1,264 grants, 2,875 Denies

Each test takes about a second of simulation, and the build about a minute.

The relay testbench (``dv/unit/group``) plays the messenger and the executor of
the relay's copy around ``pls_group``. Each seed draws the relay's group, its own
socket and a system master outside the group. The testbench drives ``msg_rx``
from the system master and from every member, the own socket through the
loopback, and takes ``msg_tx`` with random ready. Behind ``send_room`` it keeps a
send queue of four per socket, which fills with the relay's transfers and drains
at a random rate per link into a window of 8 messages. The window is
acknowledged in order, each message once a delay of 4 to 24 cycles drawn for it
has passed since it left (1 to 2 in the directed tests with tight bounds), and
``send_credits`` gives 8 less the queued and unacknowledged messages of each
link. Single links can be stalled, and their
acknowledgements withheld. It answers ``restart_links`` by taking the link down
and sending the member's ``InitAck`` later, and it reports a lost link as a
falling ``link_up`` followed by the far end's ``Init`` in the next cycle. It
also drives ``exec_idle`` and the replays as the messenger gives them: the
``replayed`` flag of a delivered message, the start of a replay round on
``round_valid``, ``round_type`` and ``round_epoch``, and for each of these the
queued report 2 to 8 cycles later (10 to 30 in replay_burst and 16 to 40 in
replay_round).

The reference model is written from the specification (section Eight sockets).
It keeps the messages due for each member in order, the ``LockReq`` messages due
upward in arrival order, and the other upward messages (``Unlock``, the answers
and ``Fault``) as a set. Every transfer on ``msg_tx`` is split by destination and
compared with what is due there. Forwarded messages are compared whole, answers
by type, epoch, ``src`` and, for ``AbortAck``, ``committed``, ``debt`` and the
stuck socket and agent, and ``Fault`` by its three fields. Every message due must
have left by the end of each test. The model also checks that:

* a ``LockReq`` leaves only with at least three free credits of the upward
  link, its offer begins only while the upward link is up, and it does not
  begin more than two cycles after the cause of an acknowledgement, ``Unlock``
  or ``Fault`` that is still due
* an answer does not leave before an ``Unlock`` that its member sent ahead of
  the acknowledgement the answer counts
* an answer does not leave before the ``Fault`` of a replayed acknowledgement
  that it counts, unless that ``Fault`` may have been refused
* a replay makes one ``Fault`` from its delivery or round start, and its queued
  report makes none
* nothing goes to a member that has not answered the relay's ``Init``, except
  the own socket's ``Init``
* ``msg_tx`` holds its message until it is taken, except that nothing is
  offered in the cycle in which the master's ``Init`` is on ``msg_rx``, and
  nothing is offered while ``active`` is low
* nothing queued or offered before the master's ``Init`` leaves after it
* ``restart_links`` names every member other than the own socket once per
  ``Init`` of the system master, and at no other time
* ``hold_init_ack`` is high while the model owes ``InitAck``, and low otherwise
* no ``Fault`` leaves while ``InitAck`` is owed, the cycle of the master's
  ``Init`` included (Decision 5)
* each event pulses at least once per cycle in which the specification gives it
  a cause, and no more often than its causes

Where the documents leave the cycle open, we check these bounds:

=================================== ==========================================
point                               bound
=================================== ==========================================
broadcast into empty member queues  one transfer to every member in the cycle
                                    after it is taken (broadcast test)
``restart_links``                   from the cycle in which the master's
                                    ``Init`` is on ``msg_rx`` (or the upward
                                    link drops) to three cycles after it is
                                    taken
``hold_init_ack`` rise              in the cycle in which the ``Init`` is on
                                    ``msg_rx``
``hold_init_ack`` fall on answers   within three cycles of the last answer
``hold_init_ack`` fall on the wait  high for exactly 6 x 2,048 +
                                    ``link_timeout`` cycles, counting the
                                    cycle of the ``Init``
own socket's answer                 the first cycle with ``exec_idle`` high
                                    from the third after its ``Init`` left,
                                    as the design notes give it
member's ``InitAck``                may open its queue in the cycle it is on
                                    ``msg_rx``
message due                         six cycles after the last transfer in
                                    broadcast, grant, upward, collect,
                                    stale, replay_answer, replay_round and
                                    the first part of replay_burst, otherwise
                                    800 cycles after its destination was last
                                    stalled or waiting
=================================== ==========================================

The model reads the specification as follows where it could be read two ways.

* ``Init`` and ``InitAck`` on member links belong to the messenger. The relay
  sends only the own socket's ``Init`` on ``msg_tx``, and any other ``Init`` or
  ``InitAck`` there fails.
* A member's queue is emptied when its ``link_up`` falls, not on its ``Init``
  alone, because the member's new copy still gets what the system master sent to
  the earlier one (Decision 3).
* ``FlushAck(E)`` is collected in the flush after ``Abort(E)``. Decision 1 drops
  ``StopAck(E)`` and ``FlushAck(E)`` outside their own collection only.
* When a member restarts after it answered an open stop or flush collection,
  the group's answer may or may not follow.
* ``stale_ack`` must count an acknowledgement of another epoch during an open
  collection. Other dropped acknowledgements may be counted.
* Decisions 8 to 11 are followed: the members' messages of a cycle are taken
  before the master's, a member's ``Init`` ends its wait for ``InitAck``, a
  ``LockReq`` waits while the upward link is down, and a replay ``Fault`` may be
  refused (and then logged) once seven or more upward messages are due, one
  below the relay's limit of 8 queued because one may sit on ``msg_tx``.

What members send in the cycle of the master's ``Init`` is dropped, but whether
that counts as a ``lockreq_drop`` is open, so no member sends in that cycle. The
tests are as follows.

============= ==================================================================
test          what it shows
============= ==================================================================
broadcast     ``StopReq``, ``Flush``, ``Abort`` and ``Resume`` of 10 epochs,
              spaced and back to back, each forwarded unchanged to every member
              in one transfer in the cycle after it is taken.
grant         ``Grant`` and ``Deny`` to requesters of every member, the own
              socket included, reach only the requester's socket.
upward        ``LockReq`` from every member in one cycle and in consecutive
              cycles, and ``Unlock``, leave unchanged and in arrival order.
collect       24 epochs through stop, flush and abort collections with answers
              in random order and cycles, and a last ``StopAck`` in the cycle of
              the ``Abort`` (Decision 8). One answer per collection and exactly
              48 in all, ``AbortAck`` with ORed ``committed`` and ``debt`` and
              the lowest stuck member.
stale         Acknowledgements of other epochs and other kinds during every
              collection, ``StopAck(E)`` before and after the ``AbortAck(E)``
              answer, late ones after ``Resume``, and the flush after the abort.
room          With acknowledgements withheld, six ``LockReq`` take the credits
              down to two and the rest wait. ``StopAck`` and ``Unlock`` take
              the two kept credits, a ``Fault`` takes the next credit that
              returns, two returned credits hold the ``LockReq`` messages back
              and a third lets exactly one leave.
ack_first     Eight ``LockReq`` per member queued against a slow upward link
              while answers, ``Unlock`` and ``Fault`` arrive, in 12 rounds.
unlock_order  A member's ``Unlock`` one and three cycles before its
              acknowledgement that completes a stop or abort, with the upward
              room closed and then freed one entry at a time.
depth         A stalled member gets 16 ``Deny`` and 12 broadcasts. Four go to
              its send queue, 24 wait in its relay queue, and all arrive in
              order once the link drains.
member_init   A member's ``Init`` answered with ``Fault(Init)``. During an abort
              its earlier ``AbortAck`` (with debt and a stuck agent) is cleared
              and ``Abort`` is sent to it again. Messages queued for it survive
              the restart.
replay        A replay round of every type toward every member, replayed
              deliveries of every upward type, and replays on the upward link,
              then replays while ``InitAck`` is owed (Decision 5), the cycle of
              the master's ``Init`` included.
replay_answer A member's replayed ``StopAck``, ``FlushAck`` and ``AbortAck``
              each complete the collection, in 8 epochs: behind other replayed
              answers, in the cycle of another member's answer or of a replay
              round, and with the upward link stalled. Each ``Fault`` must
              leave ahead of the answer.
replay_burst  Every other member's last ``StopAck`` replayed in one cycle with
              a round toward each member, then a replayed ``Unlock``, stale
              ``FlushAck`` and ``LockReq`` in one cycle. With the upward link
              stalled, two replays per member per cycle for 12 cycles fill the
              queue. At least 8 ``Fault`` messages leave and at least one
              replay is refused and logged, while the answer and an ``Unlock``
              still fit.
replay_round  Rounds of every type toward each member, with queued reports up
              to 40 cycles late, so each ``Fault`` must follow its round start.
              Then rounds toward every member in one cycle with a replayed
              ``Unlock``, and rounds while ``InitAck`` is owed.
master_init   The master's ``Init`` with ``LockReq`` and member messages queued,
              a member that answers late and the own socket's executor busy.
              Members' messages before their ``InitAck`` are dropped, and
              messages for them wait (Decision 6).
upward_down   As master_init, with the upward link going down first.
init_offer    A member's ``LockReq`` and a member's ``Fault(Init)``, each held on
              ``msg_tx`` by ready low when the master's ``Init`` arrives, in two
              rounds each. Neither is sent after the ``Init``.
init_wait     The init wait with no member answering, at two ``link_timeout``
              values and an ``init_timeout`` far above and below it. A
              ``StopReq`` after the expiry waits for each member's ``InitAck``.
member_down   A member's link goes down with messages queued for it, during a
              stop and during an abort. Only the resent ``Abort`` reaches it
              afterwards.
inactive      3,000 cycles of traffic, ``Init``, replays and link changes
              with ``active`` low and nothing sent, then the grant test after a
              reset with ``active`` high.
random        About 50,000 cycles. Members answer what reaches them and the
              master runs epochs from what reaches it, under random ready,
              stalls, ``exec_idle``, replays and member restarts, with
              six drawn events (a member's link loss, the master's ``Init`` or
              the upward link's loss) and one reset of the relay's copy.
============= ==================================================================

To show that the checks can fail, the plusarg ``+plant=NAME`` changes what the
testbench sees or drives. On seed 1 of ``group``, ``epoch`` (one answer's epoch
changed) failed collect and random, ``lose`` (one downward transfer hidden)
failed grant and random, ``hold`` (``hold_init_ack`` seen low for one cycle)
and ``restart`` (``restart_links`` hidden) failed master_init, ``event`` (every
event hidden) failed stale and random, and ``room`` (``send_credits`` to the
system master always 8) failed room, ack_first and random.

We ran both units on seeds 1 and 2 against the relay at commit 1fb979f, with the
relay's bound checker (``pls_group_chk``) bound in. ``group`` passed 30 of its 34
runs and ``group4`` 28 of 34. broadcast failed because each copy of a broadcast
went to one member per transfer, starting two cycles after the take, and
member_init (and random in ``group4``) because a member's restart during the
abort collection left the debt and stuck agent of its earlier ``AbortAck`` in
the group's answer. Both were fixed in the relay at commit 1263151.

At commits c9fcbe9 and ff46a67, ``group4`` passed all 34 runs and ``group`` 33 of
34. Seed 2 of random fails on the checker's assertion that no ``Fault`` leaves while
``InitAck`` is owed. A ``Fault`` that waited for upward room was loaded into
the relay's send stage in the cycle in which the master's ``Init`` arrived, was
held there by ``msg_tx`` ready, and left after the ``Init`` was taken. The
reference model allows this, because a message already offered cannot be
withdrawn, so the checker and Decision 5 disagree with the channel rule here.

The system line ``group_reset_master`` later showed that a ``LockReq`` held in
the same way reached the master's new copy, because the messenger empties its
send queue toward the master a cycle before it delivers the ``Init``. The send
stage now withdraws its offer in the cycle of the master's ``Init``. The model
and the checker were brought to that rule, and init_offer was added. Against the
relay before the change init_offer failed on both seeds, on the checker's
assertion that nothing is offered in the cycle of the ``Init``. After it,
``group`` and ``group4`` passed all 36 runs each.

With two jobs on the shared machine, a unit's build and its 34 runs took 40 to
45 s, most of it the build.

The eight-socket messenger testbench is the four-socket one built with
``+define+PLS_MAX_SOCKETS=8`` (unit ``xmsg8``). Each seed draws two groups of
four sockets with a group master in each, and one of the two is the system
master. Every copy has four link ports. A member's straps name its three group
peers and its own socket in a shuffled order, so it has one unused port, and a
group master's name its three members and the other group master. The
testbench wires the links from its own strap table and keeps its model per pair
of sockets, so a message that leaves on the wrong port reaches a socket that is
not its destination, and a delivery or replay report under the wrong socket
fails. Messages name only linked sockets and the own one. In every test a
socket without a port must never read as up or deliver, and an unused port
must never send. The tests are as follows.

* deliver, replay, loss, broadcast, credits and link_down: the four-socket
  tests of the same names over the strapped links. A broadcast goes to every
  linked socket and the loopback, and must enter all its links in one cycle.
* unused_port: random flits, 30% of them ``Init`` or ``InitAck``, arrive on
  every unused port while traffic with lost messages flows for 6,000 cycles.
  The run fails if no such flit arrived.
* restart_links: six times under traffic, one copy pulses ``restart_links`` for
  one or two of its linked sockets. Those links must read as down within two
  cycles. Each named socket must take exactly one ``Init`` from the copy, the
  other linked sockets none, and the copy no ``Init`` back. Once the links are
  up again, 16 messages each way must arrive once and in order.
* hold_init_ack: the system master is reset while the other group master holds
  ``hold_init_ack``. Every other linked socket must answer the master's
  ``Init``, and the held one must not, also while one of its members restarts
  and is answered by it. Once released it must answer within 116 cycles, and
  its link to the master must then carry 16 messages each way in order.

.. list-table:: Results of ``dv/unit/run_unit.sh xmsg8`` (seeds 1 and 2)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - seed 1
     - seed 2
   * - deliver
     - 26,765 messages, 51,683 deliveries
     - 29,529 messages, 56,833 deliveries
   * - replay
     - 20,418 deliveries, 179 replays
     - 21,445 deliveries, 178 replays
   * - loss
     - 33,129 deliveries, 764 replays, 4 repeated ``Init``
     - 33,584 deliveries, 729 replays, 1 repeated ``Init``
   * - broadcast
     - 14,291 deliveries
     - 19,702 deliveries
   * - credits
     - 7,833 deliveries
     - 8,703 deliveries
   * - link_down
     - 7,838 deliveries, 3 replays
     - 8,707 deliveries, 3 replays
   * - unused_port
     - 47,863 deliveries, 414 replays
     - 42,585 deliveries, 387 replays
   * - restart_links
     - 24,820 deliveries, 37 ``InitAck``
     - 32,740 deliveries, 39 ``InitAck``
   * - hold_init_ack
     - 14,310 deliveries, 36 ``InitAck``
     - 19,719 deliveries, 38 ``InitAck``
   * - double_restart
     - 19,137 deliveries, 36 ``InitAck``
     - 16,381 deliveries, 35 ``InitAck``

Each test takes under two seconds of simulation. Five faults put into a copy of
the RTL by hand were each caught by the test aimed at them: a restart request
ignored, a restart delivered as the peer's restart, ``hold_init_ack`` ignored,
unused ports left out of reset, and the straps read one port off. The bound
checker's assertion that no message names a socket without a port fired when
the testbench was changed to address every socket.

The double_restart test runs in both builds. A copy whose master is another
socket is reset with its links at 8 cycles each way. Once the answers to its
``Init`` are on the wire, it is reset again so that the ``Init`` of its next
copy is on every port in the cycle in which those answers arrive. Both ``Init``
messages are numbered 0, so the receiver takes the earlier copy's answers as
its own, and the bound checker must accept the link coming up on them. The run
fails if an answer misses that cycle. Each link of the copy must then come up
and carry 16 messages each way in order.

Every messenger test, at four and at eight sockets, also checks the outputs
that the delivery port and the link state give the relay and the register file.
The testbench derives each of them from its own model of the links.

* ``msg_rx.replayed`` must be high with a delivery exactly when the flit that
  brought it was a replay, for ``Init`` and ``InitAck`` as for lock messages,
  and never with a loopback delivery.
* ``link_down`` must pulse for one cycle, and only after ``link_down_replays``
  replay rounds without progress on that link. Progress is an acknowledgement
  that moves, or the far end's ``Init`` or ``InitAck``. Once a link has had its
  programmed rounds, the pulse must come within the link limit plus 64 cycles.
  ``restart_links`` and a peer's ``Init`` start the count over, so a pulse at
  either fails.
* ``send_credits`` must read 8 toward the own socket. Toward a linked socket it
  must read 8 less the messages queued for that link and those sent and not
  yet acknowledged, and 0 when they fill the window. The value may trail the
  model by three cycles. ``Init`` and ``InitAck`` count in the window, and a
  copy that waits for the answer to its own ``Init`` takes no acknowledgement
  but that answer's. After a restart at either end the model leaves the link
  unchecked until its window has emptied with the link up, because a restart
  can drop queued messages without a sign at the ports.

The credits test also expects 0 credits toward the slow link once its window is
full, and 8 once the last acknowledgement is back. The link_down and link_limit
tests expect exactly one pulse, in the cycle in which the link falls or the one
before. A replayed ``Init`` or ``InitAck`` delivered with a wrong flag fails
the test at its end, so that the other checks of the run still apply.

We ran both units on commit ``189d7c6``, with the messenger of ``d6915b5``. In
``xmsg`` 21 of the 32 runs pass, and in ``xmsg8`` 12 of the 20. Every other run
fails at its end on the same case and on no other check: a replayed ``Init``
is delivered with ``msg_rx.replayed`` low (39 deliveries in all). These are
loss, replay (seed 2), link_down, both_restart, init_fence and link_limit in
``xmsg``, and loss, link_down, unused_port and hold_init_ack in ``xmsg8``. The specification reports a replayed message at both ends
(Messenger) and has the replays of ``Init`` logged on an unjoined link and on a
member link (Eight sockets, Decision 21 and Fault), so we keep the check.

The group topology testbench drives ``pls_topology`` at eight sockets with
40 strap sets per seed and every socket number of each set, with a reset
before each. Its model says that two sockets are joined when they share a
group or both lead their groups, and derives every expected value from that
rule rather than from the unit's mask arithmetic. The tests are as follows.

* masters: two groups of random membership, each led by one of its members,
  and the system master one of the two leaders. The unit's master for the
  local units and for the messenger, ``relay_active``, ``children``,
  ``relays`` and the link peers must match the model. For 200 random sets of
  deliveries per copy, the units' copy of ``msg_rx`` must keep only the
  sockets that the copy is joined to, lose the system master's entry on an
  active relay's copy, and on the system master carry a relay's ``LockReq`` for
  another member of its group at the member's own index, unchanged.
* single: every socket in one group with a random system master. The copy
  must look like one without groups.
* route: 200 messages per copy with random destinations on random producer
  ports. Each destination without a link of its own must move to its group
  master, the message itself must pass unchanged, and valid and ready must
  pass through on every port.
* held: straps changed after reset must not move any derived value.

.. list-table:: Results of ``dv/unit/run_unit.sh topology`` (seeds 1 and 2)
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - seed 1
     - seed 2
   * - masters
     - 210,840 checks
     - 208,341 checks
   * - single
     - 322,364 checks
     - 322,212 checks
   * - route
     - 256,000 checks
     - 256,000 checks
   * - held
     - 960 checks
     - 960 checks

Three faults put into a copy of the RTL by hand were caught: a relayed
destination left in place (route), a system master taken as an active relay
(masters) and a relayed ``LockReq`` taken off the relay's index but not put at
the member's (masters, 857 and 843 failed checks). A fourth, a group master
that treats the other group master as not joined, routes every message the
same way and was not caught, as expected.

The regulator testbench keeps its own model of both buckets of every tenant: the
refill of one tenant per cycle by its rate up to 64 times its depth, the lock
taken at a grant, the quiesced cycles taken at the end of a tenure (going
negative and saturating), the modes, and new rates and depths loading at the
tenant's next sweep. The specification fixes the sweep period but not the order
of the tenants or the lag from an input to the level, so the testbench learns
them once through the view port after reset and holds the design to them from
then on, across a reset in mid-run. Each cycle it compares the level and the
settings of a random tenant in the view with the model, and every tenant's
eligibility and deny outputs, which may lead or lag the level by up to four
cycles. A second copy built without the regulator sees the same inputs and must
keep every tenant eligible and show zeros. Every test also writes and charges
during reset (ignored), writes a mode in the first cycle after reset, and resets
in mid-run. The collide test aims grants and tenure charges at the cycle in
which the sweep reaches their tenant. The reprogram test rewrites every setting
of one tenant under traffic while the others are checked against the model.

The share test drives the regulator the way use case 2 does. Four tenants have
quiesce rates of 262, 163, 131 and 98 (40, 25, 20 and 15% of a 16% budget) in
throttle mode with a depth of 128, and 64 requesters of fixed tenants ask again
20 to 60 cycles after their tenure. One lock is held at a time, granted to the
oldest waiting request whose tenant is eligible, and each tenure of 80 to 160
quiesced cycles is charged when it ends. Over 200,000 cycles each tenant's
share of the quiesced cycles must be within 5% of its programmed share, while
the levels are checked against the model as in the other tests. The plusargs
``+share_depth=N`` and ``+share_random_demand`` rerun it with another depth or
with a tenant drawn for every request.

The far-atomic responder of the build without far atomics (``pls_far_reject``)
gets requests in and out of reset under random back-pressure. Every response
must answer the oldest unanswered request with its ``dst`` and ``tag``, the
responder's node as ``src``, ``RspUnsupported`` and a zero ``result``. It must
hold while stalled and leave within four cycles while the response side is
ready, and no request may be taken in reset.

The far-atomics engine is checked against a transaction-level reference model
that applies each line's atomics in acceptance order to the line as the home
returned it. A write-back must carry the line after some prefix of the atomics
accepted since the previous write-back, because the engine chooses where a chain
closes, and the memory image is compared with the model at the end. The unit's
home-slice model holds every other access to a line from the engine's read to
its write-back, answers reads at random or fixed latency and out of order, takes
one read and one write-back per cycle, raises ``hs_line_wanted`` when another
access waits, and poisons or rewrites lines between chains.

============ ==================================================================
test         what it shows
============ ==================================================================
ops          Every operation at every size, each edge value in memory (zero,
             one, all ones, both sign boundaries, random) against each edge
             operand, with dirty bits above the size. Compare-and-swap hits
             and misses, 16 bytes included.
errors       Misaligned addresses, undefined operations and sizes, 16-byte
             operations other than compare-and-swap and other opcodes, alone
             and inside chains. No read is made for a refused atomic.
random       4,000 atomics on 20 lines with random latencies and back-pressure,
             ``hs_line_wanted`` pulses, poisoned lines and home rewrites.
backpressure Ready low on every output channel and gaps on every input.
rate         2,000 atomics on distinct lines at a fixed latency of 16 cycles
             must be accepted in 2,000 consecutive cycles.
chain        1,000 back-to-back adds to one line, one every 2 cycles once the
             trackers have filled.
close        An atomic arriving at offsets from -4 to +10 cycles around a
             close forced by ``hs_line_wanted``, and from 0 to 14 cycles after
             the read data when nothing waits (DR2). A stream of adds with
             repeated ``hs_line_wanted``, and the write-back bound of 16 cycles.
same_cycle   Reads and write-backs taken in one cycle, also for one line (DR3).
reset        Four resets in mid-traffic with an atomic waiting through the
             reset to a held line and to a fresh line. Held lines read as
             poisoned until the home rewrites them (R6).
============ ==================================================================

The write-back bound is counted from the later of the ``hs_line_wanted`` pulse
and the first cycle in which the response of the last atomic accepted before it
was presented. A response leaves after its atomic executes, so this check is never
stricter than the specification's. Each rate is printed on a line that starts
with ``RATE``.

The engine's bound checker (``pls_far_chk``) is bound into every unit and system
simulation. It asserts:

* the handshake rules of the response, read and write-back channels, and that
  nothing is taken or offered in reset
* one response per accepted atomic, with its ``dst``, ``tag``, status class and a
  result no wider than the size
* at most one open chain per line, no read of a line with an open chain, a closed
  chain before every write-back, and a tag that matches the atomic leaving the
  ALU stage
* no atomic leaving the ALU stage before its chain's read data returned
* the response bounds of the design notes: 145 counted cycles for an atomic with
  a tracker entry, 6 for a rejected one, and at most 2 stalled cycles with
  neither ``hs_far_rsp`` nor ``hs_far_wb`` held between two moves of the
  pipeline

In the far unit tests (``dv/unit/run_unit.sh far``, seeds 1 and 2, with a copy of
the checker that printed its largest counts) the largest count at a response was
128, in chain and ops, where an atomic joins behind 63 others, and 5 for a
reject, in errors. No test builds the worst case of two heads behind two long
chains with all 64 entries in use, so the bound above 128 rests on the
derivation. In a copy of the RTL that held one head back from selection, the
assertion stayed quiet in rate with a hold of 142 cycles (the test then failed
only its throughput check), and ``a_rsp_bound`` fired with a hold of 143 cycles.
Hiding one response for 150 cycles fired ``a_stand_bound`` in ops, rate and
errors (``a_reject_bound`` on one seed of errors), and ``a_rsp_bound`` once the
stall check was switched off.

The testbench itself is checked against a behavioural engine
(``dv/unit/far/behav``). Each planted fault below is switched on by a plusarg, and
the last column names the test meant to catch it. On seed 1, eleven of the twelve
pairs fail as meant. ``plant_join_closed`` is caught by random but passes close,
whose sweep never lands an atomic in the cycle after a natural close of this
engine.

======================== ====================================================== ======================
plusarg                  fault                                                  meant to be caught by
======================== ====================================================== ======================
``plant_carry``          8-byte add loses the carry into the upper word         ops
``plant_join_closed``    an atomic joins a chain in the cycle after its close   close, random
``plant_no_poison``      poisoned read data is used                             random
``plant_cas_write``      compare-and-swap writes on a miss                      ops
``plant_smin_unsigned``  signed minimum compares unsigned                       ops
``plant_bubble``         one stall per 100 atomics                              rate
``plant_slow_chain``     one add every 3 cycles                                 chain
``plant_ignore_wanted``  ``hs_line_wanted`` ignored                             close
``plant_error_reads``    refused atomics read the line                          errors
``plant_cas16``          16-byte compare of 64 bits                             ops
``plant_src``            response names the home                                ops
======================== ====================================================== ======================

System tests
------------

The list is ``dv/tests/cases/system.list``. Each line names the test, the socket
count, the seed and any options.

================== ==============================================================
test               what it shows
================== ==============================================================
smoke_lock         One uncacheable lock end to end, also with another master.
latency            Use case 1: uncacheable single-line and split-line locks from
                   a non-master socket against 720 cycles, and the remote-home
                   case reported.
traffic_quiesce    Use case 4: random traffic with snoops, writebacks and I/O
                   reads outstanding at ``StopReq``, all completing, checked by
                   the reference model.
contention         Use case 2: all requesters saturate the lock, each granted
                   within 64 tenures, grant order against the model's age order.
lock_mid_quiesce   A lock request arriving mid-quiesce from another socket.
split_cache_mmio   A split lock from cacheable memory into MMIO.
posted_behind_np   A posted write queued behind a non-posted write at stop.
posted_cpl_stop    A posted write then a completion across ``StopReq`` (DR4).
locked_mmio_flush  A locked MMIO read behind a held posted write, with the flush
                   (DR4).
full_wb_stop       A full writeback buffer at ``StopReq`` (DR5).
abort_unlock       ``Abort`` crossing ``Unlock`` with exactly one response (DR6).
link_fault         Drop and duplicate one ``LockReq``, ``StopReq``, ``StopAck``,
                   ``Grant``, ``Unlock`` or ``Resume`` (``fault_flush_abort`` and
                   ``deny_fault`` cover the other lock messages). A lost
                   ``StopReq``, ``StopAck`` or ``Grant`` aborts its epoch with
                   ``CauseLinkLoss``. A lost ``LockReq``, ``Unlock`` or ``Resume``
                   and every repeated message abort only an open epoch of which a
                   message was replayed behind the lost one. Every stop ends in
                   ``Resume``, and a lock after the fault succeeds (DR7, use case 6).
reset_master       Reset of the master alone in mid-traffic (DR8).
reset_holder       Reset of the holder alone in mid-traffic (DR8).
reset_other        Reset of a non-holder socket alone in mid-traffic (DR8).
confirm_rc         The confirming read of an MMIO lock leaves a read-to-clear
                   register alone (R3).
dma_fill_posted    A DMA stream fills the posted buffer while a core's MMIO read
                   is outstanding at ``StopReq`` (R1).
flush_restart      A holder commits with debt while another socket restarts. The
                   flush after the abort reaches the restarted socket (protocol
                   model counterexample 1).
fault_flush_abort  Drop and duplicate ``Flush``, ``FlushAck``, ``Abort`` and
                   ``AbortAck`` (DR7, DR9).
resume_credits     Acknowledgements from one socket are withheld until its
                   window fills. The other links' ``Resume`` leaves at once and
                   the starved copy arrives once acknowledgements flow.
replay_flush_ack   Four sockets with 6-cycle links. A locked MMIO add passes a
                   held DMA write, so the epoch flushes, and the ``FlushAck``
                   of the device's socket, the last of the flush, is lost and
                   replayed. ``Abort`` with ``CauseLinkLoss`` must reach every
                   peer, every peer answers ``AbortAck``, and the flush runs
                   again after the last of them with a ``FlushAck`` from every
                   peer before ``Resume``. ``ABORT_LINK_LOSS`` of the master
                   rises by one and every error log names link loss in the
                   epoch.
replay_stop_ack    The same links and an uncacheable lock. The ``StopAck`` of
                   two idle sockets is lost in the same cycle, and both replays
                   reach the master together, so the report of one waits
                   behind the other. ``Abort`` with ``CauseLinkLoss`` takes the
                   place of ``Grant``, and the core gets ``RspFaultAbort``.
init_idle_executor The master is reset after a peer's committed MMIO add took a
                   completion with debt, and the peer answers ``InitAck`` with
                   committed and debt set. After that init phase a lock of the
                   master's own cluster is granted and the master is reset 50
                   cycles later. The peer's executor is idle, so its second
                   ``InitAck`` carries neither. Both answers are checked at the
                   peer's link port against the model.
regs_reset_rw      Every register's reset value from the register table on every
                   copy, an access in the first cycle after reset, each writable
                   register written with random byte strobes and read back,
                   ``PSLVERR`` on every unmapped and unaligned address and on
                   writes to read-only registers with nothing changed, and a
                   reset of one copy in mid-traffic with a write started inside
                   the reset.
regs_refused       Counters, levels, the error log and the interrupt are moved
                   off zero first. Every read-only register is then written
                   with each of the 16 strobe patterns, 17 unmapped addresses
                   and three unaligned addresses of every writable register
                   likewise. Each write must take ``PSLVERR``, and every
                   register must read as before, on every copy.
policy             Allow, count and trap for each class and the undefined code:
                   the counted lock proceeds and its counter moves, the trapped
                   one gets ``RspFaultTrap`` with no ``LockReq`` and no tenure.
lock_bad_attr      At two sockets, locked requests of one non-master cluster
                   with the undefined attribute code (3) in ``attr`` inside one
                   line, on a split line and on a split page, and in
                   ``attr_hi`` on a split page. Each is sent for a tenant that
                   traps every class, one that counts every class and one that
                   allows, and must get ``RspError`` with no stop, no executor
                   request and no ``LockReq``. Locks with code 3 in
                   ``attr_hi`` inside one line and on a split line, where
                   ``attr_hi`` is not read, then run as usual, as does a page
                   split after them. The tenant counters must match the model,
                   which counts no malformed request.
deny               A tenant with two lock tokens and no refill in deny mode gets
                   two grants and then ``RspFaultDeny``, while another tenant
                   proceeds. The deny and grant counters match.
fairness           Use case 2: all 64 requesters ask again as soon as they are
                   answered, every tenant eligible. Every request is granted
                   within 64 tenures of its arrival. Prints the worst wait and
                   checks that on average at least 48 requests wait at a grant.
weighted_share     Use case 2 and DR10: four tenants hold 40, 25, 20 and 15% of
                   a quiesce budget (16% of all cycles in ``make long``) with a
                   depth of 128. Every requester asks again as soon as it is
                   answered, always for the same tenant, so each tenant has
                   requests waiting. Over 200,000 cycles each tenant's share
                   of the quiesced cycles, measured on the links, is within 5% of
                   its programmed share. Prints each share, and compares the
                   quiesce counters with the links.
isolation          Use case 3: a victim streams uncached reads and writes alone,
                   then beside an aggressor that issues split locks back to
                   back on a 1% quiesce budget (within 3% of alone), then
                   beside the same aggressor without a budget (must fall below
                   97%, so the test can fail), then with the split locks
                   trapped (no tenure). The victim's requests come from a
                   generator of the test's own, restarted with the same seed at
                   the start of every window, so every window offers the same
                   requests. Prints the ratios.
counters_irq       Two hold timeouts: the first error in the log, the later one
                   counted, the interrupt masked by its enable and cleared by
                   writing one, the abort counter by cause. Grant and quiesce
                   counters per tenant and replay counters per link against
                   the model, every tenant granted at least once, and far
                   atomics placed at the master's slices counted per slice
                   and as ``RspOk``.
counter_first_read A trapped request of a tenant with no count since reset,
                   then the ``TENANT_INDEX`` write that selects the tenant and,
                   with no idle cycle, a read of ``TENANT_TRAPPED`` whose setup
                   phase is 4 to 7 cycles after the request was taken. Each
                   read must return 1. The replaced index alternates between a
                   tenant never counted and one counted.
reg_off            The build without the regulator (list socket token
                   ``2:reg_off``): the regulator's registers read zero and
                   ignore writes, and tenants whose buckets would block are
                   all granted.
================== ==============================================================

The fabric model completes every request that a cluster forwarded, as the
specification requires of the fabric. When a copy is reset, each MMIO request
that its root ports had taken and not completed is answered ``RspError`` with
the root port's node in ``src``. By default the answer comes at the end of the
allowed window, the completion timeout after the request entered the fabric.
With ``+owed_random`` it comes at a cycle drawn from the seed between the
reset and that end, and a test can move it to any cycle of the window. The
cluster model then requires exactly that answer and no read data. MMIO
accesses of the executor are not answered, and the reference model lets them
expire at the access timeout. ``reset_other`` at 2 sockets runs seeds 104673
and 596242 with ``+owed_random``, and the first of them lands an answer
during a stop.

An MMIO write that the root port had already sent to the device before the
reset is answered ``RspError`` as well, although it took effect. The
specification answers every request that a reset dropped with ``RspError``
and makes no exception for such a write, so the model keeps that answer.

Recovery tests
--------------

These tests run use case 6 and the later review rows with one fault each, at two
and four sockets. A fault is placed on a socket other than the master, so that
its ``AbortAck`` is seen on a link. Each test ends with a lock that must succeed,
and the invariants below are checked throughout. Each test enables the error
interrupt, and a logged error is checked through the interrupt, the cause carried
by ``Abort`` and the first entry of the error log read over APB (cause, epoch and,
after a stop timeout, the stuck agent). A build without the register file answers
every APB access with ``PSLVERR``, and there only the interrupt is checked.

==================== ============================================================
test                 what it shows
==================== ============================================================
stop_stuck_cluster   Clusters 9 and 5 of one socket have reads that never
                     complete. The stop times out, ``AbortAck`` names agent 5,
                     every agent resumes and the next lock succeeds once the
                     reads complete.
stop_stuck_root_port Root ports 3 and 1 have DMA reads that never complete.
                     ``AbortAck`` names agent 17.
stop_stuck_home      Home slices 3 and 1 never acknowledge the stop.
                     ``AbortAck`` names agent 21.
hold_stuck_single    The executor's single write stays at the home past the
                     hold limit. The lock commits (``RspOk``, ``AbortAck``
                     committed) and the next lock succeeds.
hold_stuck_split     A cacheable split-line lock whose first write outlasts the
                     hold limit. The core gets ``RspFaultPoison``, exactly the
                     first line is written and both lines are poisoned.
flush_stuck          A posted write forwarded by the flush never completes. The
                     flush times out, the flush is run again after the abort and
                     times out too, ``Resume`` follows, the committed lock is
                     answered ``RspOk`` and the next lock succeeds (DR9).
flush_abort          Posted writes are held behind the lock's MMIO completion,
                     and one write forwarded by the flush stays at its home until
                     1,000 cycles after the abort. The flush is cut by a lost
                     ``Flush`` to the device's socket (link loss) or, with
                     ``+flush_timeout``, by its watchdog. No ``Resume`` of the
                     epoch leaves and the core gets no result before every older
                     posted write is visible, and the device's socket answers a
                     ``Flush`` before ``Resume``.
abort_tail           A split lock across two lines of one device, with
                     ``access_timeout`` raised to 2,000 on every copy, links of
                     200 cycles and the hold limit at 700. The hold timeout fires
                     after the first MMIO read, and both reads and both
                     confirming reads take 1,900 cycles, so the abort lasts
                     longer than the programmed abort-ack limit of 4,096. The
                     core gets ``RspOk`` before any ``Resume`` of the epoch
                     leaves, four reads and two writes reach the device, and
                     ``AbortAck`` says committed.
init_floor           A split lock from a cluster of a socket other than the
                     master across two lines of one device, with
                     ``access_timeout`` at 2,000 on that socket and 1,024 on
                     the master, and links of 200 cycles. The device takes
                     every read, write and confirming read 1,900 cycles. The master is reset as soon as the fabric takes
                     the first MMIO read, and one of its own clusters then
                     writes the second line, which waits at the closed port.
                     The master's ``Resume`` must follow the peer's
                     ``InitAck`` and the executor's last access, the core gets
                     ``RspOk`` once, four reads and three writes reach the
                     device, and the cluster's write lands after the lock's
                     writes and stays in the register.
init_timeout         The master and a peer are reset in the same cycle, and the
                     peer is held in reset for 40,000 cycles, so no ``InitAck``
                     can reach the master. The master's home slices must stay
                     stopped until the init timeout in use has passed since
                     its reset (29,696 cycles at the reset values, taken from
                     the reference model). The expired timeout starts a flush
                     phase that the peer cannot answer, so the slices are
                     released within 64 cycles of the earlier of the flush
                     limit's end and the master's own local watchdog. At the
                     reset values that is the local watchdog (32,768 cycles),
                     and the master's error log must then hold
                     ``CauseLocalWatchdog``. Both sockets lock once the peer is
                     back. Two sockets only.
stop_offer           A cluster with nothing outstanding offers an uncached write
                     to the locked line from 4 cycles before to 3 cycles after
                     the stop arrives, while the fabric holds ready low. The
                     write never lands inside the lock (DR12).
evict_storm          Six clusters evict in every cycle through three locks. No
                     stop times out and no writeback enters the fabric after
                     ``StopAck``.
mmio_commit          The master's hold limit is set to 700 cycles over APB and the
                     device answers the locked read of a read-to-clear register
                     after 900, inside the access timeout. The hold timeout fires
                     between the read and its completion. One read, one write and
                     one zero-length read reach the device, the core gets
                     ``RspOk`` and ``AbortAck`` says committed (DR13).
mmio_dead            The device never answers the locked read. The core gets
                     ``RspError``, nothing is written, the holder's interrupt
                     rises and the next lock succeeds (DR13).
mmio_debt_abort      Posted writes are held behind the lock's MMIO completion,
                     then the hold timeout (700 cycles, set over APB) fires during
                     a confirming read that takes 900.
                     Every socket flushes before ``Resume`` and the core's result
                     leaves only once those writes are visible (DR14).
split_mmio_abort     A page-split lock from a cacheable line into a device
                     register, whose first write outlasts the hold limit. Both
                     writes complete, nothing is poisoned, and the register is
                     read only after the cacheable read returned (DR15).
split_mmio_poison    The same lock with a poisoned cacheable line. The register
                     is never read and nothing is written (DR15).
hold_limit_reset     The master's hold limit is raised to 24,000 cycles over APB,
                     another copy is reset alone and its own local limit is then
                     lowered to 8,192, and a hold of about 12,000 cycles runs
                     with traffic on the reset copy. Its ports stay closed until
                     ``Resume``, so it used the limit carried by ``StopReq``
                     (DR16).
snoop_blocked_wb     A cluster evicts a dirty line after its port has drained.
                     The executor's snoop is answered from the blocked writeback
                     and the home discards the writeback after ``Resume`` (R2).
dir_overflow_stop    Home slices with a two-entry directory back-invalidate for
                     reads in flight while they are stopped, and no stop times
                     out (R4).
link_loss_stale      Both directions of one socket's link to the master are cut
                     until the link goes down, while eight clusters of that
                     socket issue locks back to back. Once the link is back, a
                     ``LockReq`` of an entry already answered is never executed,
                     its ``Grant`` ends in an ``Unlock`` and ``Resume``, and no
                     core gets a second response. The test prints how many such
                     ``LockReq`` messages reached the master, because the window
                     is a race.
reset_mmio_target    Cluster 2 has an MMIO read taken by root port 2 of another
                     copy, whose device answers after 300 cycles, and that copy
                     is reset before the answer. The first lock after the reset
                     times out in its stop, and the ``AbortAck`` and the
                     master's error log name agent 2. The fabric's
                     ``RspError`` reaches the cluster after that ``Resume`` and
                     within the completion timeout of the read, and the next
                     lock succeeds with no abort (DR17). At two sockets the
                     reader is on the master, so only the master's error log
                     names it.
reset_mmio_master    As ``reset_mmio_target``, with the read of cluster 2 of
                     socket 3 (socket 1 at two sockets) at a root port of the
                     master. The master is reset while its own cluster's lock
                     is stopping the system, and that lock is lost with it.
                     Every later epoch must still end in ``Resume`` (DR17).
reset_mmio_in_stop   As ``reset_mmio_target``, with the fabric's answer moved to
                     a cycle drawn from the seed inside the first stop after
                     the reset, at least 400 cycles before its stop limit and
                     within the completion timeout. The stop waits for the
                     answer and then completes, nothing is aborted, the lock
                     is answered ``RspOk`` after the reader's ``RspError``, and
                     the answer must hit ``corner.fabric_error_in_stop``
                     (DR17).
==================== ============================================================

After ``Resume`` every agent must open again within 2,000 cycles. A home slice
shows it by its stop falling. A cluster port shows it by ``cl_req_ready`` seen
high once, because the fabric model drops its ready at random, or by its
writeback ready when its last flit was a locked request, whose ready the intake
raises only for a request it has picked. The ``AbortAck`` checks run after the
epoch's ``Resume``, because the core's response and ``AbortAck`` are not
ordered.

The lines from ``stop_stuck_cluster`` to ``hold_limit_reset`` above, except
``stop_offer`` and ``evict_storm``, pass at two and four sockets on their listed
seeds. So do ``reset_mmio_target``, ``reset_mmio_master`` and
``reset_mmio_in_stop``.

``make seeds`` runs ``traffic_quiesce``, ``contention``, ``reset_other``,
``reset_holder``, ``link_fault`` and ``lock_mid_quiesce`` on 20 fresh seeds each
at two and four sockets. It is not part of CI. The seeds it drew are kept in its
list in the build folder, and a failing seed is copied into ``system.list``.

Restart tests
~~~~~~~~~~~~~

These tests cover the restart rules of the master (design review, Review of
the restart rules) with the invariant checkers on. Each was run once on a copy
of the RTL with its rule taken out (``dv/mutants/nofix.tsv``).

==================== ============================================================
test                 what it shows
==================== ============================================================
resync_old_unlock    A peer's ``Unlock`` is held on the wire across the
                     master's reset into a new epoch of the same number. It is
                     never delivered, and no ``Resume`` leaves early (C1).
resync_old_stopack   As above, with a ``StopAck`` (C1).
resync_lockreq       A peer offers a lock one cycle later in each of several
                     master resets, across the ``Init``'s arrival. Every
                     request gets one answer, and a ``LockReq`` that leaves
                     after the ``Init`` is served.
init_crossing        A peer's ``LockReq`` swept across every cycle around the
                     ``Init``, one handover in the ``Init``'s own cycle.
init_floor_lost_init The ``Init`` to a peer in its committed tail is dropped
                     once. No write reaches the lines between the lock's read
                     and write.
init_floor_link_down As above with the link held down until declared down, and
                     a holder cut off after its ``Grant`` whose write is slow
                     (C2).
commit_deadline      A lock whose commit point is delayed past its deadline,
                     with the master's direction of the link cut. The core
                     gets ``RspFaultAbort`` and nothing is written (C2).
commit_deadline_cut  A small hold limit, the holder's link cut after
                     ``Grant`` and its read slow (R3).
init_debt_flush      The master reset during a committed MMIO lock whose
                     completion passed held posted writes. The init phase
                     flushes before the core gets its result (R1).
init_third_restart   At four sockets, the master reset during a peer's
                     committed tail and a third copy reset during the init
                     phase. No socket is released before the init phase's
                     ``Resume`` (R2).
unreachable_holder   At four sockets, the holder's link cut after ``Grant``,
                     another copy reset, the holder's read slow. ``Resume``
                     waits for the unreachable-holder bound (R4).
link_limit_stopreq   At four sockets, a peer's ``TIMER_LINK`` above the
                     master's and a lost ``StopReq`` and ``StopAck``. The log
                     names link loss (H5).
restart_old_commit   A commit of the master's earlier copy is not reported in
                     the ``AbortAck`` of a new epoch of the same number
                     (counterexample 8 of the model).
init_timeout         The master reset with its peer held in reset. The init
                     phase ends on its timeout and the flush it owes, and the
                     master's local watchdog does not fire before.
status_running_abort A socket released by its local watchdog answers the
                     ``Abort`` of an epoch whose ``StopReq`` it lost.
==================== ============================================================

``resync_double_restart`` checks the messenger rather than a rule of the
master. It runs at four sockets with master 2 and every link at 8 cycles one
way. Socket 3 is reset, and reset again so that its second ``Init`` is on every
port in the cycle in which the ``InitAck`` messages to its first ``Init``
arrive. The test fails if it misses that cycle. Each peer must then answer the
second ``Init`` with the next sequence number, and the next lock of every socket
must be answered once with ``RspOk`` and no abort. At the end both directions
of every link of socket 3 must be in step in the reference model, with the
last acknowledgement at each end naming the next number the other end sends.

Status tests
~~~~~~~~~~~~

These tests drive one fault or event and then read the error log, the interrupt
registers and the event counters of every copy through the testbench's APB
master. Each runs at two and four sockets, except ``status_down_abort`` and
``status_stale_resume``, which run at two, and ``status_relay_replays``, which
runs at eight sockets as two groups in ``make long``.

The counters below are compared exactly on every copy. A counter that the
stimulus does not move must read zero, and each counter is read twice, so a read
that clears it is caught. The abort counts are taken from the ``Abort`` messages
on the links, the other counts from the stimulus. After the first check each
test writes zero and then one to ``ERR_STATUS`` and ``IRQ_STATUS``. The zero
must change nothing. The one must empty the log, so that every field and
``ERR_COUNT`` read zero, and must drop ``irq_o``, and the counters must read as
before.

* ``ABORT_STOP_TIMEOUT``, ``ABORT_HOLD_TIMEOUT``, ``ABORT_FLUSH_TIMEOUT``,
  ``ABORT_LINK_LOSS`` and ``ABORT_PEER_RESTART``
* ``LINK_DOWN_COUNT`` of every link
* ``STALE_INTAKE``, ``STALE_SEQ``, ``STALE_LOCAL``, ``UNEXPECTED_SEQ``,
  ``UNEXPECTED_LOCAL`` and ``STRAY_COMPLETIONS``
* ``FAR_SLICE_COUNT`` of every slice and ``FAR_STATUS_COUNT`` of every status
* ``REPLAY_COUNT`` of every link

Unless a test fixes them itself, ``REPLAY_COUNT``, ``STALE_INTAKE`` and the
master's ``STALE_SEQ`` are taken from the reference model at each check. The model
counts a replay round once at the sending copy (a replayed message that does
not follow the previous replayed message on its link in sequence starts a
round) and every replayed message that the receiving copy delivers in
sequence. ``Init`` and ``InitAck`` are left out of both. A stale sequencer
message is a ``StopAck``, ``Unlock``, ``FlushAck`` or ``AbortAck`` delivered to
the master while the links show no open epoch of that number.

===================== ===========================================================
test                  what it shows
===================== ===========================================================
status_stop_timeout   Two home slices of one socket never acknowledge the stop.
                      Every copy logs cause 1 with the epoch and the holder. The
                      master's entry names agent 21 of the stuck socket, the
                      others name no agent. ``ABORT_STOP_TIMEOUT`` is 1 on the
                      master.
status_late_stop_ack  As ``status_stop_timeout`` with one stuck home slice that
                      acknowledges 60 cycles before the stop limit, every link
                      at 100 cycles. The socket's ``StopAck`` leaves before the
                      ``Abort`` reaches it and reaches the master after the
                      ``Abort`` left, so the master's ``UNEXPECTED_SEQ`` equals
                      the number of such deliveries seen on the link (1).
status_flush_timeout  A posted write forwarded by the flush never completes.
                      Every copy logs cause 3 with the epoch and the holder, and
                      ``ABORT_FLUSH_TIMEOUT`` is 1 on the master.
status_access_timeout The device answers the locked MMIO read after 1,600
                      cycles. The core gets ``RspError`` with result 0, only the
                      holder's copy logs cause 7 with its own socket, the holder
                      and the line address. Its ``STRAY_COMPLETIONS`` is 1 if
                      the late completion reached the executor before
                      ``Resume`` and 0 if the root port dropped it after.
status_link_loss      One ``StopAck`` is dropped. Its replay aborts the epoch,
                      every copy logs cause 4 with the epoch, and
                      ``ABORT_LINK_LOSS`` is 1 on the master.
status_peer_restart   A copy other than the master is reset while the master's
                      own cluster holds the lock with its write issued. The lock
                      commits, the other copies log cause 5 with the epoch and
                      the holder, and ``ABORT_PEER_RESTART`` is 1.
status_link_down      Both directions of one socket's link to the master are cut
                      while its ``LockReq`` is unacknowledged, until that
                      socket's end sends ``Init``. Its ``LINK_DOWN_COUNT`` of the
                      master link is exactly 1, both interrupt sources are set,
                      its log holds cause 4, and the waiting lock is answered
                      ``RspFaultAbort``.
status_local_watchdog The master's link to one socket is cut after that socket's
                      ``StopAck`` has been acknowledged, so ``Resume`` is lost.
                      With its own limit lowered to 8,192, the socket is
                      released within 64 cycles after the 17,920 cycles carried
                      by ``StopReq`` and logs cause 6 with no agent.
status_late_resume    As ``status_local_watchdog``, with the master's link
                      timeout raised to 4,096 cycles and its replay count to 15,
                      so its end of the link stays up. The replayed ``Resume``
                      reaches the released socket once the cut ends, and that
                      socket's ``UNEXPECTED_LOCAL`` is 1, with no link down
                      anywhere.
status_stale          The link-loss stimulus of ``link_loss_stale``.
                      ``STALE_INTAKE`` equals the number of ``StopReq`` and
                      ``Grant`` messages that found no waiting entry, as the
                      reference model saw them.
status_stale_intake   One cluster's ``LockReq`` waits while its socket's link to
                      the master is cut both ways. The cadence of its replays
                      gives the cycle in which the socket's end goes down, and
                      the other 15 clusters ask one per cycle so that their
                      ``LockReq`` messages reach the messenger from 7 cycles
                      before that cycle to 7 after it, the odd ones with a
                      tenant in deny mode and an empty bucket. A ``LockReq``
                      taken in the cycle of the drop or just after leaves once
                      the link is back, although its request was answered.
                      ``STALE_INTAKE`` must equal the ``StopReq``, ``Grant``
                      and ``Deny`` messages that the model saw delivered for
                      them (at least one ``Grant`` or ``Deny``), and
                      ``LINK_DOWN_COUNT`` is 1. The socket stops its agents in
                      the cycle before its ``Init`` leaves, and its home-slice
                      stop must rise in that cycle. A request first offered at
                      its port before the stop and taken before any message of
                      the master reaches the socket again is answered
                      ``RspFaultAbort``, and one taken later is held to the
                      reference model's rule below. A request first offered in
                      the cycle of the stop or later must be taken only after a
                      ``Resume`` has reached the socket, and is answered
                      ``RspFaultDeny`` in the deny tenant and ``RspOk``
                      otherwise. It prints what ``STALE_INTAKE`` reads right
                      after each stale ``StopReq``.
status_stale_stop_ack As ``status_late_stop_ack``, but the stuck home slice
                      acknowledges 40 cycles after the socket's ``AbortAck``
                      has left. The ``StopAck`` follows the ``AbortAck`` and
                      reaches the master after the ``Resume``, so the master's
                      ``STALE_SEQ`` is the number of such deliveries (1) and
                      ``UNEXPECTED_SEQ`` is 0. A delivery within 16 cycles of
                      the ``Resume`` fails the test as undecided.
status_replay_stuck   At two sockets, one home slice of the peer never
                      acknowledges the stop, and the peer's acknowledgements to
                      the master are dropped until the master replays its
                      ``StopReq``. The replay aborts the epoch with cause 4, and
                      the peer's ``AbortAck`` names agent 21. The master's entry
                      is its replay report (cause 4, the epoch, the peer's
                      socket, no agent), because a stuck agent is filled only
                      into a logged ``Abort``. Its ``ERR_COUNT`` is one for the
                      ``Abort`` it took, one for the stuck agent, and one for
                      each further replay report the model counts. The peer logs
                      the ``Abort`` with the master's socket and no agent. After
                      the clear, a second epoch with the same stuck slice ends
                      in a stop timeout, and the master's logged ``Abort``
                      names agent 21 of the peer.
status_down_abort     As ``status_link_down``, after one completed lock of the
                      socket and with the master's link timeout at 4,096
                      cycles. Once the socket's end has gone down, a cluster
                      of the master asks, so the ``StopReq`` of that epoch is
                      lost in the cut. The master takes the socket's ``Init``
                      as a restart, aborts the epoch with
                      ``CausePeerRestart`` and logs it, and sends the socket
                      the ``Abort`` of an epoch that the socket never took.
                      The socket must answer it with ``AbortAck``, both locks
                      are answered ``RspFaultAbort``, and ``STALE_LOCAL``
                      must equal the count that the messages delivered to the
                      socket give under the reading below (0 here).
status_running_abort  As ``status_down_abort``, with the master's
                      ``TIMER_ABORT_ACK`` raised to 80,000 cycles after the
                      first lock, and the cut ends only after the socket's
                      local watchdog has released it. The
                      ``Abort`` of the epoch whose ``StopReq`` was lost then
                      reaches a running socket. The socket must answer it
                      with ``AbortAck`` and stay running until that epoch's
                      ``Resume``, which must leave before the abort-ack limit
                      in use. The error log and counters are not read.
status_stale_resume   As ``status_down_abort``, with the master's stop limit at
                      8,192 cycles and 15 replays before its end goes down. Once
                      the socket's end has gone down, its own link timeout is
                      raised to 8,192 cycles so that it goes down only once, and
                      the cut lasts until the socket's local watchdog has
                      released it, within 64 cycles after the 32,768 cycles of
                      its own limit. The master's lock in the cut is aborted
                      with ``CauseLinkLoss`` by the replay of its ``StopReq``
                      and ends in ``Resume`` at the abort-ack timeout. When the
                      cut ends, the master takes the socket's ``Init`` as a
                      restart with no epoch open and sends it ``Resume`` at
                      once. That ``Resume`` reaches a running socket whose epoch
                      is that of its first lock, so ``STALE_LOCAL`` must equal
                      the count under the reading below (1 here),
                      ``UNEXPECTED_LOCAL`` must read zero, and a count of zero
                      fails the test.
status_stale_flush    A lock of the master's own cluster commits with order
                      debt while another socket is reset, as in
                      ``flush_restart``. The master's link timeout is 4,096
                      cycles with 15 replays before its end goes down, and so
                      is the reset socket's from its reset on. Once the socket's
                      ``AbortAck`` has reached the master, its link to the
                      master is cut both ways, so the ``Flush`` after the abort
                      is lost and the epoch ends in ``Resume`` at the flush
                      watchdog. The socket's local watchdog releases it within
                      64 cycles after the 32,768 cycles of its own limit from
                      its reset. When the cut ends, the master's replays bring
                      that ``Flush`` and ``Resume`` to the running socket, which
                      has taken no ``StopReq`` since its reset. From the release
                      on, ``STALE_LOCAL`` must rise by the count under the
                      reading below (2 here) and ``UNEXPECTED_LOCAL`` must not
                      move, and the stop controller's checker must not fire
                      on the late delivery.
status_far            At every slice of every copy, adds that succeed, misaligned
                      atomics, an undefined operation and size, 16-byte adds and
                      atomics to a poisoned line, in numbers that differ per
                      slice and status. Each copy's slice and status counts
                      match, and the trap, abort and deny counts are zero.
status_relay_replays  At eight sockets as two groups of four, with links of 3
                      to 6 cycles, the relay's ``StopAck`` to the system
                      master is lost in two epochs, and each replay aborts its
                      epoch with cause 4. Only the master and the relay are
                      read, and only the four entries of ``LINK_DOWN_COUNT``
                      (0) and ``REPLAY_COUNT`` (model), with the ``LINK_DOWN``
                      interrupt clear. The master has no counter for its link
                      to the relay, so the replays on it show in no entry
                      there, while the relay counts them in its entry 0.
===================== ===========================================================

We read the specification as follows where it leaves a field open:

* Only the two errors that carry an address (a torn split write and an expired
  MMIO access) log one. Every other entry must read address zero.
* ``SOCKET`` is checked where it names the socket of a logged agent and, for an
  expired access, the holder's copy. Elsewhere it is printed only.
* A socket's current epoch is that of the last ``StopReq`` it took, and a
  local watchdog release does not end it. A ``Resume`` of that epoch reaching
  the released socket is therefore counted in ``UNEXPECTED_LOCAL`` (wrong
  phase), not in ``STALE_LOCAL``.
* ``STALE_INTAKE`` counts a ``StopReq`` or ``Deny`` that finds no waiting entry
  and a ``Grant`` that finds no selected one. The model counts those messages
  delivered to the socket for requests that were already answered. It also
  counts an ``Abort`` whose requester on that socket has no request taken since
  the copy's last reset that is selected in the ``Abort``'s epoch or still
  executing, as after a reset of the holder's copy.
* A request that waits while its socket's link to the master is down is
  answered ``RspFaultAbort`` and sends no ``LockReq``, including one that the
  intake takes after the drop. A request first offered once the socket has
  stopped its agents waits at its port and is served after the master's
  ``Resume``. The testbench compares the cycle in which each request was first
  offered with the stop cycle, which it takes from the socket's ``Init`` on the
  link. In ``status_stale_intake`` the requests of clusters 13 to 15 are the
  ones first offered from the stop on, at 2 and 4 sockets.
* A request offered before the stop that the intake takes once the link is
  back is served as usual. The reference model sees the drop in the socket's
  ``Init`` numbered other than 0, and the link's return in the master's
  ``InitAck`` of that ``Init`` reaching the socket. It requires
  ``RspFaultAbort`` for every request waiting at the drop or taken up to the
  cycle in which that ``InitAck`` is sampled, and the usual service for one
  taken later. A request whose ``Deny`` the master had sent before the drop
  may get that ``Deny`` or ``RspFaultAbort``. A request taken in the 4 cycles after that may get either
  answer, because the specification gives no delay from the link's return to
  the intake. A waiting request may be answered before its ``Init`` shows on
  the link, so the model waits 6 cycles for the drop before it fails such an
  answer.
* ``STALE_LOCAL`` counts an ``Abort``, ``Flush`` or ``Resume`` whose epoch is
  not that of the last ``StopReq`` the socket took. A socket stopped since the
  master's ``Init``, its own link drop included, takes ``StopReq`` and
  ``Resume`` of any epoch as the specification says, and also ``Abort``,
  because the master sends a restarted socket the ``Abort`` of the open epoch
  again after ``InitAck`` and waits for its answer (lock protocol model notes,
  Decisions). A local watchdog release ends this, because the socket is then
  running and no longer stopped since that ``Init``. A socket that has taken no
  ``StopReq`` since its reset has no epoch of its own, so once its local
  watchdog has released it, every ``Abort``, ``Flush`` or ``Resume`` that
  reaches it is stale.
* A copy reset during an epoch may take that epoch's ``Abort`` after its reset.
  How it counts that message is not fixed, so its stale and unexpected local
  counts are printed only. ``status_stale_flush`` checks only how much they
  rise after the copy's release.
* A stuck agent that is not filled into the first entry counts as a later
  error. The specification says that one filled into a logged ``Abort`` is not
  counted, but no test checks it. The master's ``ERR_COUNT`` is printed only
  where an agent is filled.

``status_far`` also runs on the build without far atomics (list socket token
``2:far_off``), where every atomic must count under ``RspUnsupported`` at its
slice.

Register coverage
~~~~~~~~~~~~~~~~~

Every register and field of the register specification is read over APB by at
least one top-level test. The table gives the test that reads it and what the
value is compared with. "Table" means the reset value and writable bits of the
generated register table, "model" the reference model, and "links" the lock
messages that the model sees on the links. The settings are also read back
after every write of ``regs_reset_rw``, with random strobes, for three tenants
of each window register.

======================= ========================================== ============================================ ================================================
register                fields                                     read by                                      compared with
======================= ========================================== ============================================ ================================================
timers, 0x000 to 0x028  ``CYCLES``, ``COUNT``                      ``regs_reset_rw``                            table, then the value written
``IRQ_STATUS``          ``ERROR``, ``LINK_DOWN``                   every status test, ``counters_irq``          the errors and link drops of the stimulus
``IRQ_ENABLE``          ``ERROR``, ``LINK_DOWN``                   ``regs_reset_rw``                            the value written
``IRQ_PENDING``         ``ERROR``, ``LINK_DOWN``                   every status test, ``counters_irq``          ``IRQ_STATUS`` and ``IRQ_ENABLE``, and ``irq_o``
``ERR_STATUS``          ``VALID``                                  every status test, ``counters_irq``          the errors of the stimulus, cleared by a one
``ERR_INFO``            ``CAUSE``, ``EPOCH``, ``REQUESTER``        every status test, ``counters_irq``          links (cause, epoch and holder)
``ERR_INFO``            ``AGENT``, ``AGENT_VALID``, ``SOCKET``     ``status_stop_timeout``,                     the stuck home slice, or no agent
                                                                   ``status_stale_stop_ack``,
                                                                   ``status_replay_stuck``, the other
                                                                   status tests
``ERR_ADDR_LO``         ``ADDR``                                   ``status_access_timeout``, every status test the expired line, else 0
``ERR_ADDR_HI``         ``ADDR``                                   ``status_access_timeout``, every status test the expired line (region and socket bits),
                                                                                                                else 0
``ERR_COUNT``           ``COUNT``                                  ``counters_irq``, every status test          1 after the second abort, 0 on copies with
                                                                                                                one error, the later errors of the stimulus
                                                                                                                in ``status_replay_stuck``
``TENANT_INDEX``        ``TENANT``                                 every window read                            the value written
bucket 0x084 to 0x094   ``RATE``, ``DEPTH``, ``LOCK``, ``QUIESCE`` ``regs_reset_rw``, ``reg_off``               the value written, 0 without the regulator
``LOCK_LEVEL``          ``LEVEL``                                  ``deny``, ``regs_refused``                   64 times the tokens the model leaves, or
                                                                                                                the depth
``QUIESCE_LEVEL``       ``LEVEL``                                  ``deny``, ``regs_refused``                   0 in mode off with no refill, or the depth
``TENANT_GRANTED``      ``COUNT``                                  ``counters_irq``, ``policy``, ``deny``       model, every tenant on every copy (0 off
                                                                                                                the master)
``TENANT_DENIED``       ``COUNT``                                  ``deny``, ``policy``, ``counters_irq``       model, every tenant on every copy
``TENANT_TRAPPED``      ``COUNT``                                  ``policy``, ``counter_first_read``,          model, every tenant on every copy
                                                                   ``regs_refused``
``TENANT_COUNTED``      ``COUNT``                                  ``policy``, ``regs_refused``                 model, every tenant on every copy
``TENANT_QUIESCED_LO``  ``CYCLES``                                 ``counters_irq``, ``weighted_share``,        links, within 8 cycles per tenure
                                                                   ``policy``, ``deny``
``TENANT_QUIESCED_HI``  ``CYCLES``                                 as ``TENANT_QUIESCED_LO``                    0 (see below)
``POLICY[n]``           ``UNCACHED``, ``SPLIT_LINE``,              ``regs_reset_rw``, ``policy``                the value written, and the answer of each
                        ``SPLIT_PAGE``                                                                          class
``ABORT_*``             ``COUNT``                                  every status test, ``counters_irq``          links (``Abort`` messages by cause)
``REPLAY_COUNT[n]``     ``COUNT``                                  every status test, ``counters_irq``          model (replay rounds and replayed
                                                                                                                deliveries)
``LINK_DOWN_COUNT[n]``  ``COUNT``                                  every status test                            1 in ``status_link_down``,
                                                                                                                ``status_down_abort``,
                                                                                                                ``status_stale_resume`` and
                                                                                                                ``status_stale_intake``, printed only in
                                                                                                                ``status_stale`` and
                                                                                                                ``status_local_watchdog``, else 0
``STALE_INTAKE``        ``COUNT``                                  ``status_stale_intake``, ``status_stale``,   model (``StopReq``, ``Grant`` and ``Deny``
                                                                   ``status_link_down``                         of answered requests)
``STALE_SEQ``           ``COUNT``                                  ``status_stale_stop_ack``, every status test model (sequencer messages after the close)
``STALE_LOCAL``         ``COUNT``                                  ``status_stale_resume``,                     links (``Abort``, ``Flush`` and ``Resume``
                                                                   ``status_stale_flush``,                      of another epoch), else 0
                                                                   ``status_down_abort``, every status test
``UNEXPECTED_SEQ``      ``COUNT``                                  ``status_late_stop_ack``, every status test  links (``StopAck`` between ``Abort`` and
                                                                                                                ``Resume``)
``UNEXPECTED_LOCAL``    ``COUNT``                                  ``status_late_resume``, every status test    1 for the replayed ``Resume``, else 0
``STRAY_COMPLETIONS``   ``COUNT``                                  ``status_access_timeout``, every status test model (completions of expired accesses)
``FAR_SLICE_COUNT[n]``  ``COUNT``                                  ``status_far``, ``counters_irq``             atomics placed at each slice
``FAR_STATUS_COUNT[n]`` ``COUNT``                                  ``status_far``, ``counters_irq``             the status each atomic must get
======================= ========================================== ============================================ ================================================

The read-only registers of every copy are written with all 16 strobe patterns
by ``regs_refused`` while they hold non-zero values where the stimulus can set
them (counters, levels, the log and ``IRQ_PENDING``). ``regs_reset_rw`` writes
every unmapped word address of the 4 KB space once with a random strobe.

Some rules cannot be reached in simulation, and we do not check them:

* A counter wraps after 2\ :sup:`32` events, and ``ERR_COUNT`` saturates
  there. No test gets near that count, so both rules are unchecked.
* The latch of ``TENANT_QUIESCED_HI`` by a read of ``TENANT_QUIESCED_LO`` is
  seen only with a high half of zero, because a tenant would need 2\ :sup:`32`
  quiesced cycles to move it.
* ``STALE_LOCAL`` is expected nonzero in ``status_stale_resume`` and
  ``status_stale_flush`` only. Each link delivers in order, so a message of an
  epoch reaches a socket after that epoch's ``StopReq`` unless a restart of the
  link dropped the ``StopReq``. After such a restart the socket takes
  ``StopReq``, ``Resume`` and the repeated ``Abort`` of any epoch while it
  stays stopped, and ``status_down_abort`` shows the ``Abort`` taken and
  answered. A local watchdog release during the drop leaves the socket running
  with its old epoch, and the ``Resume`` that the master sends on the restored
  link is then stale, which ``status_stale_resume`` drives. A ``Flush`` needs
  a granted epoch, whose ``StopReq`` every socket took before the ``Grant``, so
  only a socket reset since then can be sent the ``Flush`` of an epoch that is
  not its own. Stopped since its reset it takes that ``Flush``, and once its
  local watchdog has released it the ``Flush`` is stale, which
  ``status_stale_flush`` drives.
* The second ``Resume`` after a doubled ``Init`` also reaches a running socket,
  but the specification does not say whether the first ``Resume``, taken while
  the socket accepts any epoch, makes that epoch the socket's own. The second
  one may therefore count as stale or as unexpected, and no test checks how it
  is counted.

The register tests take expected values from the generated register table of
the register description, and the lock-path expectations from the reference
model, which mirrors the policies written to each copy and counts the quiesced
cycles of each tenure from ``StopReq`` to the last ``Resume`` on the links. With
budgets in force the model checks the age order only within one tenant and does
not apply the 64-tenure bound, because the two cannot hold together (DR10).

A bound checker on each copy's APB port holds the testbench to setup then access
with every request signal stable, and the slave to at most one wait state,
``PSLVERR`` only with ``PREADY`` and no completion while the copy is in reset.

The far-atomics system tests:

================== ==============================================================
test               stimulus and check
================== ==============================================================
far_rate           2,000 atomics on distinct lines at each of the four slices of
                   one socket at once, the home answering in 16 cycles. Each
                   slice must accept one per cycle and take a read and a
                   write-back in one cycle (DR3).
far_chain          1,000 back-to-back adds to one line at each slice, one every
                   2 cycles (DR2).
far_ops            Every operation at every size with edge operands, sent by
                   clusters of every socket.
far_random         Random atomics from clusters with random home latencies,
                   plain reads of the atomics' lines held behind chains,
                   ``hs_line_wanted``, poisoned lines and home rewrites.
far_quiesce        Far atomics from local and remote clusters in flight while
                   locks stop the system. No abort, every result equal to the
                   model's (DR1).
far_close          An atomic in the cycle its chain closes, the write-back bound
                   after ``hs_line_wanted``, and reads meeting write-backs in
                   one cycle (DR2, DR3).
far_reset          Reset of one copy during chains and cluster traffic. The home
                   answers the open atomics, poisons and releases the held
                   lines, an atomic offered across the reset is accepted in the
                   first cycle after it, the other sockets' engines are
                   untouched, and the line reads as poisoned until the home
                   rewrites it (R6).
far_off            The build with ``FAR_ENABLE`` at 0 answers every atomic
                   ``RspUnsupported`` and touches no memory.
================== ==============================================================

The system home model implements the home side of the engine's channels as the
unit's does, and keeps a far-atomics reference model per slice. A test that
places atomics at a home directly gives them root-port requester nodes, which
never issue atomics, and their results are checked at the engine's port only.
A socket field such as ``2:far_off`` in the list builds a variant of the
testbench with one parameter changed. While ``pls_far`` is missing from the RTL
file list every build expects ``FAR_ENABLE`` at 0, so the far tests other than
``far_off`` fail.

Invariants
----------

The system testbench checks at every cycle that at most one lock is held, that no
new request enters the fabric from a stopped agent, that no write reaches either
line of a locked operation between its read and its write, that every stop ends
in ``Resume``, and that every locked request is answered exactly once. The
write check covers writes at the homes and MMIO writes at the devices.

A root port must not reuse a fabric tag while a request with that tag is still
in the fabric. This includes a DMA read forwarded before its socket was reset.
Its data returns after the reset, is matched to the old read and must not reach
the device, and data that never returns fails the test.

Under an abort the reference model holds each outcome to the rules of the
specification's Abort section:

* ``RspFaultAbort`` only before any write and before the locked MMIO read.
* ``RspFaultPoison`` only after poisoned read data, or for a split lock without
  an MMIO line whose first write was issued and whose second was not. Poison is
  written only to the cacheable lines of such a lock.
* ``RspOk`` only for a complete operation, and with order debt only after
  ``Resume`` has reached the holder's socket.
* Every peer's ``AbortAck(E)`` says committed exactly when its executor passed
  its commit point, or ended an operation that had passed it, in epoch E since
  the socket last took ``StopReq``, the master's ``Init`` or the drop of its
  link to the master, or left reset. Every peer's ``InitAck`` follows the same
  rule for an operation of any epoch. The end of the operation stands for its
  ``Unlock``, which the messenger may drop. A commit or end within 16 cycles
  of that start is not judged either way, and the model counts such answers.
* Every peer's ``AbortAck`` carries debt when its executor took a completion
  with debt or one of its root ports delivered one.
* A replay report on the master of a message of the open epoch, other than
  ``LockReq``, ``Deny`` and ``Unlock``, is followed by ``Abort`` with
  ``CauseLinkLoss``. The master reports each replay round that it sends, with
  the epoch of the round's first message, and each replayed message that it
  delivers. After a delivered replay no ``Grant`` or ``Resume`` of the epoch
  may leave before that ``Abort``. After a round that the master sends, they
  may still leave within 8 cycles. In the grouped build the system master's
  own links are not held to this rule, and a relayed member's replays are
  judged by the relay's rules below.
* An epoch with order debt has a flush before its ``Resume``. Without an abort,
  every peer has answered ``FlushAck`` by then. After an abort in which every
  peer's ``AbortAck`` arrived, a ``Flush`` leaves after the last ``AbortAck``,
  also when a flush had begun before the abort, and ``Resume`` waits for a
  ``FlushAck`` from every peer or for the flush watchdog. An answer to the
  interrupted flush counts.
* At the first ``Resume`` of an epoch with order debt, every posted write that a
  root port took ahead of its last completion with debt has completed. This is
  not checked after the flush watchdog, after an abort with an ``AbortAck``
  missing, or for a socket restarted during the epoch.
* After an abort, ``Resume`` leaves before a peer's ``AbortAck`` only if that
  peer restarted during the abort, or if the abort-ack limit in use has passed
  and a cut of that peer's link to the master kept the answer back. The limit
  is the larger of ``abort_ack_timeout`` and the tail floor, 6 x 2,048 plus
  ``link_timeout`` of the master, which the model follows from the APB writes
  and takes as latched at ``StopReq``. It is counted from the first ``Abort``
  on a link, with 8 cycles of slack. A cut keeps the answer back if it began
  before the answer could have returned on a working link (two link latencies
  and 128 cycles after the ``Abort``) and either lasts until the ``Resume`` or
  ended less than both ends' link timeouts, two link latencies and 128 cycles
  before it. After a cut the master replays the ``Abort`` within its link
  timeout and the peer replays an ``AbortAck`` lost in the cut within its own,
  so an answer that has not come by then is lost. The 128 cycles assume that a
  peer's executor settles at once, as every model in this testbench does. Of
  the link-fault, link-down and reset lines, only ``status_stale_resume``
  reaches this excuse. On a copy of the testbench that ignores the cut, or that
  adds 100,000 cycles to the limit, that test fails on the matching rule.

The model also checks the master's init phase after its reset, and the local
limit of every ``StopReq``:

* A peer answers the master's ``Init`` only with its executor idle, that is
  with no access open and with an MMIO lock past its commit point ended. An
  access within 2 cycles of its limit counts as expired.
* The ``debt`` of a peer's ``InitAck`` is set while one of its root ports
  holds debt, from a completion with debt until the socket's next ``Resume``,
  or when the operation that the ``Init`` found took such a completion. Only
  ``init_idle_executor`` compares it with the model.
* The master's first ``Resume`` to a socket leaves before a peer's ``InitAck``
  has reached it only once the init timeout in use has run from the end of the
  reset, with 8 cycles of slack. That timeout is the larger of ``init_timeout``
  and the tail floor. A peer that restarted since the master's reset is left
  out.
* Every ``StopReq`` carries in ``local_limit`` the sum that the specification
  builds from the master's timers, and every copy of one ``StopReq`` carries
  the same value. A timer written within 10 cycles before the first copy may
  leave the value from before the write.

An MMIO access of the executor (read, write or confirming read) with no
completion within its socket's access limit, the smaller of ``access_timeout``
and 2,048 (1,024 cycles after reset), must end in
``RspError`` with result 0 and no further access, and its late completion is a
stray that owes no flush. The master's own ``AbortAck`` and ``Unlock``
stay in its loopback and are not checked. An epoch that is open when a peer restarts counts as aborted, because
with two sockets its ``Abort`` reaches no link in time.

Protocol model counterexamples
------------------------------

Each counterexample of the lock protocol model notes becomes a directed test.

=== ================================================== ==========================
#   counterexample                                     test
=== ================================================== ==========================
1   Flush after an abort reaches a restarted socket    flush_restart
2   Sequence numbers alias when control messages are   pls_xmsg dup and loss
    counted                                            (Init and InitAck faults)
3   A restarting end loses its own ``Init``            planned (pls_xmsg)
4   A stale ``Init`` brings up a restarted end         planned (pls_xmsg)
5   The replay buffer fills with ``InitAck`` messages  planned (pls_xmsg)
6   An ``InitAck`` answers the wrong ``Init``          planned (pls_xmsg)
8   A commit of the master's earlier copy reported in  restart_old_commit
    its new epoch of the same number
=== ================================================== ==========================

``restart_old_commit`` runs at two sockets. Socket 1 commits the first epoch
and its ``Unlock`` is held on the link while the master is reset. From socket
1's ``InitAck`` on, every message from the master to socket 1 is lost while the
acknowledgements still pass, so the init phase's ``Resume`` and the
``StopReq`` of the new epoch of the same number, held by a cluster of the
master, never arrive. The master aborts that epoch and declares its end of the
link down. Once messages pass again, socket 1 takes the master's ``Init`` and
then the ``Abort``. Its ``AbortAck`` must say committed clear, the master's
cluster gets ``RspFaultAbort`` with nothing written, ``Resume`` of the epoch
reaches socket 1 and every port opens, no later epoch opens until the next
request, and a lock from each socket then succeeds.

We ran the test on a copy of the RTL in which the executor keeps its record of
a sent ``Unlock`` across ``StopReq`` and ``Init``, as a deliberate test bug.
It failed on the reference model's check, because socket 1 answered
``AbortAck(1)`` with ``committed`` set. The checks at the ports passed on that
copy, since the master's cluster is answered ``RspFaultAbort`` before any
``Grant`` whatever the master makes of the commit, and no register shows it.

The two-level model's counterexamples G1 to G5 (lock protocol model notes,
section Two-level counterexamples) become system tests of the four-socket build
strapped as two groups of two. Sockets 0 and 1 form the system master's group
with socket 0 as system master, and sockets 2 and 3 form the relayed group with
socket 2 as its master. The tests are in ``dv/tb/tb_test_group_cex.svh`` and
their lines in ``dv/tests/cases/group.list``. Each test records every message
that leaves on a link and every release of a socket's home slices, and checks
its outcome against those records and the two-level reference model.

===================== ==== ================================ ==================================
test                  from stimulus                         expected outcome
===================== ==== ================================ ==================================
group_ack_after_abort G1   A cluster of socket 2 holds a    ``Abort(E)`` with
                           read past the stop limit, so the ``CauseStopTimeout``. If socket 2
                           stop of E times out. The read    sends ``StopAck(E)`` after its
                           completes after socket 2 has     ``AbortAck(E)``, the relay drops
                           answered ``AbortAck(E)``.        and counts it. One ``AbortAck(E)``
                                                            from the group, ``Resume(E)``, and
                                                            the next lock succeeds.
group_relay_unlock    G2   Socket 3 holds a locked MMIO     ``Abort(E)`` with
                           read behind a held posted write  ``CausePeerRestart``. Socket 3
                           and commits with debt. Socket    answers ``InitAck``, then
                           2's copy is reset while          ``AbortAck(E)`` committed with
                           ``Unlock(E)`` is on the link     debt. The system master runs the
                           from socket 3.                   flush, then ``Resume(E)``. The
                                                            core gets ``RspOk`` once, after
                                                            every older posted write is
                                                            visible.
group_member_stale    G3   Socket 3's request is selected.  The new copy drops and counts the
                           Its copy is reset after the      ``StopReq`` and answers the
                           system master sent StopReq(E)    ``Grant`` with an ``Unlock(E)``
                           (one seed) or Grant(E) (another  that touched nothing. ``Abort(E)``
                           seed), and before the            with ``CausePeerRestart``, every
                           ``Fault`` reaches it.            stop ends in ``Resume``, no
                                                            response reaches the reset core,
                                                            and the next lock succeeds.
group_master_grant    G4   Socket 2's request is granted,   Socket 2's executor finishes. No
                           and the system master's copy is  socket is released before it is
                           reset while ``Grant(E)`` is on   idle and the relay's ``InitAck``
                           the link to socket 2.            has arrived, and the
                                                            no-intervening-write checker
                                                            stays quiet.
group_master_own      G5   The system master's copy is      Socket 2 answers ``InitAck``
                           reset while socket 2's executor  before it takes any later message.
                           is in a two-line MMIO tail with  Its ``StopAck`` of the next epoch
                           the device at the access limit.  is counted, and that epoch ends
                                                            without a stop timeout.
===================== ==== ================================ ==================================

The relay's own socket reaches it through the loopback, so two outcomes of
the table cannot be seen at the ports. The relay has no counter for a dropped
answer, so ``group_ack_after_abort`` checks that no ``StopAck(E)`` leaves the
relay and that it sends one ``AbortAck(E)`` naming the stuck cluster. A second
line (``+stuck_member``) stalls a cluster of socket 3
instead, and there the test also requires that socket 3's ``StopAck(E)``
follows its ``AbortAck(E)`` on the link, so the case is seen to happen. In
``group_master_own`` the test checks that the relay answers the system
master's ``Init`` only after its socket's executor is idle or its init wait
has run, and that the relay answers ``StopAck`` of the next epoch, which
succeeds without an abort. ``group_master_grant`` also has a cluster of
socket 1 write the second device line once its port opens, and that write
must land after the lock's last write.

The relayed forms of the eight-socket review's rows H1 to H3 (design review,
section Review of the eight-socket plan) run on the same build.

===================== ==== ================================ ==================================
test                  from stimulus                         expected outcome
===================== ==== ================================ ==================================
group_init_floor      H1   Socket 3's ``TIMER_ACCESS`` is   ``Resume`` reaches socket 3 only
                           above the system master's and    after its last confirming read.
                           its lock runs a two-line MMIO    No socket leaves the stop before
                           tail with every access at 1,900  that, and the write lands after
                           cycles. The system master is     the lock's last write.
                           reset after the first MMIO read,
                           and a cluster of socket 0 writes
                           the second line.
group_deny_burst      H2   Every cluster of socket 3 asks   All 16 requests get
                           for the lock with a tenant in    ``RspFaultDeny`` and the lock of
                           deny mode and no tokens. The     socket 1 gets ``RspOk``. No
                           first ``Deny`` to socket 3 is    replay and no ``Init`` between
                           lost, and a lock of socket 1     the group masters, no ``Fault``,
                           brings ``StopReq`` while that    no abort and nothing in the
                           link waits for its replay.       system master's error log.
group_lockreq_burst   H3   Every requester of the relayed   Every requester is served once
                           group asks for the lock with the its faulted request is issued
                           link between the group masters   again, every tenure after the
                           at 200 cycles. The system master reset serves one of them, and no
                           is reset once 8 of socket 3's    epoch after the reset aborts.
                           ``LockReq`` messages wait in the
                           relay.
===================== ==== ================================ ==================================

We ran the ten lines on the merge of the relay's RTL at commit 0f4a4c8 with
``dv/run_tests.sh`` and the build of ``make group``. Eight pass. Both lines of
``group_member_stale`` fail on one check: ``STALE_INTAKE`` of the new copy of
socket 3 reads 2 where 1 is expected, because it also counts the ``Abort(E)``
that names the reset requester. The register description and Decision 3 count
only ``StopReq``, ``Grant`` and ``Deny``. The other checks of both lines pass.
No line is listed as a known failure, since ``make group`` is not part of CI.

Group tests
-----------

The system testbench builds a grouped system from the straps of the Eight
sockets section of the port-level specification. A build variant ``groups``
(``4:groups`` in a list) compiles ``pls_top`` with ``GROUP_ENABLE`` at 1 and
straps the four-socket build as two groups of two: sockets 0 and 1 with socket 0
as system master, and sockets 2 and 3 with socket 2 as the relay. ``8:groups``
adds ``+define+PLS_MAX_SOCKETS=8`` and straps two groups of four, with sockets 0
and 4 as group masters. Lock messages pass only between the members of a group
and between the two group masters. At eight sockets link models join only those
pairs, and the ports of a copy are named by its ``link_peer_i`` straps: first
the other members of its group in socket order, then the other group's master.
Unused ports name the copy's own socket, and a copy that sends on one fails the
test. A four-socket copy starts a link on every port after reset, so there the
testbench joins every pair, and a link between sockets that are not neighbours
in the groups fails the test if it carries a message other than ``Init`` and
``InitAck``. The default build is unchanged.

The reference model follows the two-level rules. A socket's stop state is taken
from the messages of its own master, which for a relayed member is the relay,
and the system master's checks (every ``StopAck`` before ``Grant``, every
``AbortAck`` or the abort-ack limit before ``Resume``, the flush after an abort,
the init timeout after a restart) run over its children: the members of its
own group and the relay. A restart of a relayed member counts against the
relay. With two groups the model takes the tail floor of the abort-ack limit
and the init timeout as 6 x 2,048 plus three link timeouts, and the local limit
with nine link timeouts. The relay is checked against these rules:

* The relay takes the messages of one cycle with every member's before the
  system master's, so a member's answer in the cycle of the master's next
  message still completes its collection.
* Every message it sends to a member is the next one that the system master
  sent it for that member, with the fields of its type unchanged (``StopReq``,
  ``Flush``, ``Abort`` and ``Resume`` to every member, ``Grant`` and ``Deny`` to
  the requester's socket). The only exceptions are ``Init``, ``InitAck`` and the
  ``Abort`` sent again to a member that restarted during the collection of
  ``AbortAck``. Nothing is sent to a member between the relay's ``Init`` and the
  member's ``InitAck``.
* Every ``LockReq`` and ``Unlock`` that it sends up was taken from a member, or
  comes from its own socket. ``Unlock`` keeps its debt.
* A ``LockReq`` that leaves on the upward link finds at most six messages
  sent on that link and not yet acknowledged, itself included, so two of the
  eight credits stay free. A message counts as acknowledged once an
  acknowledgement that covers it has reached the relay's port, and ``Init``
  and ``InitAck`` start the count over.
* A ``StopAck``, ``FlushAck`` or ``AbortAck`` leaves only for the collection
  that is open and only after every member has answered it. No ``StopAck(E)``
  leaves after the relay took ``Abort(E)``, and no ``FlushAck(E)`` unless a
  ``Flush(E)`` followed that ``Abort``. Decision 1 of the specification can be
  read as dropping the answer to the flush after an abort as well, but then
  that flush could only end at its watchdog, so the model takes the narrower
  reading.
* Its ``AbortAck`` is committed exactly when the holder is in its group and sent
  ``Unlock`` of the epoch, carries debt when a socket of the group owes it, and
  names the stuck agent of the lowest-numbered member that named one, with that
  member in ``stuck_socket``. Every other socket's ``AbortAck`` carries its own
  number in ``stuck_socket``.
* Every ``Fault`` matches a replay of that type and epoch on the named member's
  link, or a member's ``Init``, and every member's ``Init`` is answered with
  ``InitAck`` within 64 cycles and reported once. No ``Fault`` leaves while the
  relay owes the system master ``InitAck``. A member's ``Init`` that is not yet
  reported when the relay takes the system master's ``Init`` is never reported
  (Decision 25). A report that reaches the upward port within 4 cycles of that
  ``Init`` is taken as sent before it.
* A member's ``StopAck`` or ``FlushAck`` that the relay delivers as a replay,
  while it collects that answer for an epoch that the system master has open
  and is not aborting, ends the epoch in ``Abort`` with ``CauseLinkLoss``. The
  relay's answer may reach the system master ahead of its ``Fault``, so a
  ``Resume`` of the epoch without an ``Abort`` fails at once, and a ``Grant``
  fails only from 8 cycles after the ``Fault`` arrived. An ``Abort`` with
  another cause may leave until the longest link latency to the relay plus
  40 cycles after the replay. We do not check a report that finds eight
  messages unacknowledged on the upward link, because the relay may then log
  it without a ``Fault`` (Decision 11).
* Every other ``Fault`` that the system master takes, other than one of
  ``Init``, ``LockReq``, ``Deny`` or ``Unlock``, is a replay report of its
  epoch. If that epoch is open and not aborting, no ``Grant`` or ``Resume`` of
  it may leave more than 8 cycles after the ``Fault`` arrived, and its
  ``Abort`` carries ``CauseLinkLoss``.
* After the system master's ``Init`` the relay answers only once every member
  has answered or its init wait (6 x 2,048 plus its link timeout) has run, and
  no later than 256 cycles after that wait. A member's own ``Init`` counts as
  its answer.
* Every ``StopReq`` sent on to a member is followed by a ``Resume``.

The relay's own socket reaches it through the loopback, so its answers are not
seen. It takes the system master's messages from its member queue with no fixed
delay (specification, Eight sockets, Decision 26). A ``StopReq`` that finds the
socket running therefore gives its stop no start until the relay's
``StopAck(E)`` leaves for the system master, and a request that the socket takes
before that edge belongs to the traffic ahead of the stop. One first offered
after that edge and taken fails the test, as does an open cluster port or a
running home slice when the relay's ``StopAck(E)`` leaves. After the system
master's ``Init`` the relay's ``InitAck`` bounds the stop in the same way if it
leaves before the relay's init wait has run, because the relay then has its own
socket's answer. A ``StopReq`` or ``Init`` that finds the socket still stopped
since its reset or an earlier stop keeps that stop's start.

The socket's drain and flush windows open and close with the relay's messages to
and from the system master, which reach the own socket later than the relay, so
these checks are looser there than at a member. An answer of the fabric that
reaches the socket during a stop is not counted in the bin
``corner.fabric_error_in_stop``, since the socket's stop has no known start
before its drain ends. The socket's ports are not checked in an epoch aborted
before the relay's ``StopAck``, nor after an ``Init`` that the relay answers at
the end of its init wait. Its stuck agent is accepted as it comes, and its
``InitAck`` to a relay's ``Init`` is not checked against its executor.

The specification does not say which socket a forwarded message names in
``src``, so the model accepts the relay or the original sender. It also does
not rank same-cycle arrivals of ``LockReq`` from two groups, so that check is
left out of grouped builds. At eight sockets the arbiter ranks the heads of its
two banks by their wait, so the age order is not checked there and a request
may wait 128 tenures.

The lines below are in ``dv/tests/cases/group.list`` and run with ``make
group``, which is not part of CI, on a build of ``pls_top`` with
``GROUP_ENABLE`` and the straps of two groups of two. The invariant checks of the Invariants section stay on in every line.
Each line first sets ``TIMER_LOCAL`` of every copy to the local limit plus
twelve of the longest link latency and one cycle, as the timer rules with more
than one group require.

========================= ====================================================
test                      what it shows
========================= ====================================================
group_lock                A lock from the relayed member, from socket 1, from
                          the relay's own socket and from the system master, each
                          ``RspOk`` without an abort.
group_contention          Locks of every cluster of both groups contend. Both
                          groups are granted.
group_stuck               Two home slices of socket 3 never acknowledge the stop.
                          The stop times out, the relay's ``AbortAck`` names agent
                          21 of socket 3, the system master logs socket 3 and that
                          agent, and the next lock succeeds.
group_loss_member         One ``StopReq`` lost from the relay to socket 3 (seed
                          204), or one ``StopAck`` lost from socket 3 to the relay
                          (205). The relay sends ``Fault``, the epoch aborts with
                          ``CauseLinkLoss`` and the next lock succeeds.
group_loss_masters        The same on the link between the group masters (206 and
                          207).
group_reset_member        Socket 3 is reset while a lock is held. The relay
                          reports its ``Init`` as ``Fault``.
group_reset_relay         The relay's copy is reset while a lock is held.
group_reset_master        The system master's copy is reset while a lock is held.
group_credits             Acknowledgements from the relay are lost until the
                          system master's window toward it holds back the
                          ``Resume`` after an ``Unlock``. The ``Resume`` to socket
                          1 leaves within 64 cycles of the ``Unlock``, and the one
                          to the relay reaches socket 3 once acknowledgements flow.
group_link_timeout        The relay's ``TIMER_LINK`` is twice the stop timeout and
                          its first ``StopReq`` to socket 3 is lost. The relay
                          must replay it within the system master's link timeout
                          plus 64 cycles and send ``Fault``, and the epoch must
                          abort with ``CauseLinkLoss`` (fault H5 of the design
                          review).
group_power_up            No fault, each link 2 to 3 cycles inside a group and
                          13 to 17 cycles across. The relay brings its member
                          link up, then takes the system master's ``Init`` and
                          starts that link over. After 300 cycles
                          ``IRQ_STATUS`` and every ``LINK_DOWN_COUNT`` read 0 on
                          every copy.
group_lockreq_window      Every link 2 to 3 cycles and the default
                          ``TIMER_ACK_INTERVAL``. The 32 requesters of the
                          relayed group (seed 242), or all 64 (seed 243), offer
                          one lock each in one cycle, and every lock gets
                          ``RspOk``. The relay's upward window is checked at
                          every ``LockReq``.
group_replay_answer       Every link 6 cycles, the home at 150 cycles and the
                          system master's ``TIMER_STOP``, ``TIMER_HOLD`` and
                          ``TIMER_FLUSH`` at 1,500. Cluster 12 of socket 1
                          takes a lock, and the first answer of one type from
                          socket 3 is lost on its link to the relay, so its
                          replay is the last answer that the relay collects.
                          With ``+lost_type=3`` (seed 247) the lock is
                          uncacheable and the ``StopAck`` is lost. With 7
                          (seed 248) the lock is an MMIO add to root port 0 of
                          socket 3, which takes four posted writes after the
                          stop, so ``Unlock`` carries debt, and the
                          ``FlushAck`` is lost. With 9 (seed 249) the same lock
                          is aborted by the loss of the relay's ``Flush`` to
                          socket 3, and socket 3's ``AbortAck`` is lost. Every
                          socket must get ``Abort`` with ``CauseLinkLoss`` and
                          answer ``AbortAck``. An epoch with debt must run its
                          flush again in full after the last ``AbortAck``, and
                          one without debt has no ``Flush``. ``Resume`` follows
                          the last answer, ``ABORT_LINK_LOSS`` of the system
                          master reads one more than before the lock, and its
                          error log names socket 3.
========================= ====================================================

The eight-socket lines are in ``dv/tests/cases/group_long.list`` and run with
``make long``. The list also holds ``status_relay_replays``, which is described
with the status tests.

========================= ====================================================
test                      what it shows
========================= ====================================================
group8_latency            Use case 1 from socket 5, a member of the relayed
                          group, with every link at 100 cycles and the home at
                          16. A single-line and a split-line lock each end
                          within 12 link latencies plus 200 cycles (1,400).
group8_saturate           Use case 2 with four locks per cluster outstanding on
                          all 128 requesters and every tenant eligible. Every
                          request is granted within 128 tenures, and at least
                          96 requests wait at a grant on average.
group8_share              The four-socket ``weighted_share`` test on all 128
                          requesters. Each tenant's share of quiesced cycles
                          over 200,000 cycles is within 5% of its programmed
                          share.
group8_isolation          Use case 3 with the aggressor on socket 5 and the
                          victim on socket 1. On a 1% budget the victim keeps
                          97% of its throughput alone, and trapped split locks
                          run no tenure.
group_stuck               Use case 6 at eight sockets: two home slices of socket
                          5 never acknowledge the stop.
group_loss_member         A ``StopReq`` lost from the relay to socket 5.
group_loss_masters        A ``StopAck`` lost from the relay to the system master.
group_reset_member        Socket 5 is reset while a lock is held.
group_power_up            As at four sockets, with the relay starting its three
                          member links over.
group_lockreq_window      The 64 requesters of sockets 4 to 7 (seed 245), or
                          all 128 (seed 246).
group_replay_answer       The ``FlushAck`` line at eight sockets (seed 250).
                          Requester 28 (cluster 12 of socket 1) locks a
                          register of root port 0 of socket 5, and socket 5's
                          ``FlushAck`` is lost.
========================= ====================================================

Status
~~~~~~

We ran ``make group`` on commit ``d413b5e``, which carries the relay of commit
``0f4a4c8``. Eleven lines passed and ``group_link_timeout`` failed, because
H5's fix was not built then. With the link limit carried in ``StopReq``
(commit ``a127528``) all 22 lines of ``group.list`` pass, and the relay
replays the lost ``StopReq`` 514 cycles after the loss.

We ran the eight lines of ``group_long.list`` once on commit ``fcaa0e1`` (the
eight-socket part of ``make long``, ``SOCKETS=8 bash dv/run_tests.sh
dv/tests/cases/group_long.list``). All eight passed, in 27 minutes and
3,092 s of processor time, the build included. The figures against their targets are:

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - figure
     - measured
     - target
   * - use case 1, single-line lock from socket 5, every link at 100 cycles
     - 1,315 cycles
     - 1,400 cycles
   * - use case 1, split-line lock, as above
     - 1,339 cycles
     - 1,400 cycles
   * - use case 2, worst wait with all 128 requesters saturating
     - 127 tenures (512 grants, 110.0 requests waiting at a grant on average)
     - 128 tenures
   * - use case 2, weighted shares over 200,000 cycles
     - worst error -2.63% (40.07, 25.21, 19.50 and 15.22% against 40.06, 24.92, 20.03 and 14.98% programmed)
     - within 5%
   * - use case 3, victim beside split locks on a 1% budget
     - 97.92% of its throughput alone (26.65% with no budget)
     - within 3% of alone
   * - use case 3, the same split locks under trap policy
     - 98.20% of alone, no tenure
     - no quiesce
   * - use case 6, stuck agent on socket 5
     - ``CauseStopTimeout``, socket 5 and agent 21 logged, next lock ``RspOk``
     - as specified
   * - use case 6, ``StopReq`` lost on the member link
     - ``CauseLinkLoss`` on the relay's ``Fault``, next lock ``RspOk``
     - as specified
   * - use case 6, ``StopAck`` lost between the group masters
     - ``CauseLinkLoss``, next lock ``RspOk``
     - as specified
   * - use case 6, restart of socket 5
     - one abort, the relay's ``Fault`` of its ``Init``, every stop ended in ``Resume``, 193 locks ``RspOk``
     - as specified

Four earlier failures were resolved on the way:

* The relay forwarded a member's ``LockReq`` that it had taken two cycles before
  its master's ``Init``. The system master then held two requests for one
  requester and the arbiter's checker failed (``group_reset_master``, seed
  210). The relay now withdraws its offer in the cycle of the master's
  ``Init`` (commit ``615d79a``).
* The model started the stop of the relay's own socket when ``StopReq``
  reached the relay's port, as for a socket whose link brings it. That socket
  accepted a request in the two cycles that the relay and the loopback add
  (``group_reset_member`` at four sockets, seed 208, and ``group_loss_member``
  at eight, seed 226). By Decision 26 the model now takes the relay's
  ``StopAck`` to the system master as the latest start of that socket's stop.
* The model expected a member's ``Init`` taken just before the system master's
  ``Init`` to be reported, which Decision 25 drops (``group_lock`` 201 and
  ``group_contention`` 202).
* ``group_reset_member`` at eight sockets (seed 228) waited 100,000 cycles for
  its random locks, as at four. Eight sockets bring twice the locks, and all
  193 had ended when the test stopped at cycle 122,642 with no stall between
  tenures, so the loss and restart tests now scale their waits with the
  socket count.

On commit ``133f8c4`` we ran all 22 lines of ``group.list`` with ``make group``.
Twenty-one passed and ``group_link_timeout`` failed, as it did until the fix
of H5 was built. The eight lines of ``group_long.list`` were not run again after
the model's change for Decision 26.

We ran the three new lines of each list with ``dv/run_tests.sh`` on the RTL of
``d6915b5``.

* ``group_power_up`` passes at four and at eight sockets.
* ``group_lockreq_window`` fails on all four lines, on the upward window check
  alone. Every lock gets ``RspOk``, and the burst is offered in one cycle. The
  relay sends ``LockReq`` messages with 7 and then 8 messages unacknowledged on
  the upward link, which leaves one credit and then none. The first is
  sequence 10 with the last acknowledgement at 4 at four sockets (seed 242),
  and sequence 11 with 5 at eight sockets (seed 245). The lines end within
  5,400 to 16,200 cycles.

The other lines of both lists were not run with the window check. A line whose
relayed group sends a burst of ``LockReq`` messages, such as
``group_contention`` or ``group_lockreq_burst``, can fail on it until the relay
keeps its two credits.

We ran the 28 lines of ``group.list`` (``make group``) on commit ``4797b41``,
which builds the relay's replay ``Fault`` from the delivery and the round
start, and the use case 6, power-up, ``LockReq`` window, ``group_replay_answer``
and ``status_relay_replays`` lines of ``group_long.list`` at eight sockets. The
four lines of use cases 1 to 3 at eight sockets (seeds 221 to 224) were not
run on that commit.

* 27 of the 28 lines of ``group.list`` pass, ``group_replay_answer`` with
  ``+lost_type`` 3, 7 and 9 (seeds 247 to 249) among them. On the relay before
  that change the ``FlushAck`` line (seed 248) failed: the system master sent
  ``Resume`` 16 cycles after the replayed ``FlushAck`` reached the relay, with
  no ``Abort``, and ``ABORT_LINK_LOSS`` stayed at 0. The ``StopAck`` line
  (seed 247) passed there too, because the relay's ``Fault`` reached the
  system master in the hold after ``Grant``.
* ``group_relay_unlock`` (seed 232) fails on the ``committed`` field: socket 3
  and the relay answer ``AbortAck(E)`` with ``committed`` clear and ``debt``
  set, where the test expects both set (see known issues, Eight sockets).
* All nine eight-socket lines pass. ``group_replay_answer`` (seed 250) failed
  in the same way as seed 248 on the relay before the change, and
  ``status_relay_replays`` (seed 260) failed on the register file's checker
  before it modelled only the four ``REPLAY_COUNT`` entries.

Functional coverage
-------------------

Line and branch coverage shows which RTL ran, not which cases of the
specification were reached, so the system testbench also counts functional bins
(``dv/tb/tb_fcov.svh``). They are sampled from what the testbench sees: the top
ports, the lock messages on the links, and the state of the agent models and
the reference model. Every test prints its table at the end, one line per bin
(``FCOV <bin> <hits>``) after a line that gives the number of bins, so the
2-socket, 4-socket and variant builds all contribute. The bins are counters
rather than covergroups because Verilator 5.052 returns zero from
``get_coverage()`` and ignores ``binsof``.

``make coverage`` sums the bins over the logs of every line of ``system.list``
in the last test run, lists each bin with its hits and the tests that hit it,
and fails on a bin that no passing test hit. Hits in a failing test are shown
but not counted. A log that is missing or unreadable, or that holds no table or
a table that differs from the others, also fails. The one exception is a line
listed in ``dv/tests/cases/known_failures.txt`` whose result is a failure and
whose log has no table, because a checker stopped it first. It is reported as
such and adds no hits. A bin that only ``make long``
can reach is to be named in ``dv/tests/cases/fcov_long.txt`` with its reason and
is then reported from the logs of ``make long``, marked as such, and listed as
not measured when those logs are absent. No bin needs this at present.

The bins are sampled as follows where the name does not say it all:

==================================== ============================================================
bin                                  counted when
==================================== ============================================================
corner.lock_mid_quiesce              A ``LockReq`` is delivered at the master (not a duplicate)
                                     while the epoch of a holder on another socket is open.
corner.split_cache_mmio              A page-split lock from a cacheable page into an MMIO page
                                     is answered ``RspOk``.
corner.posted_behind_np_at_stop      A socket's stop rises while one of its devices has a posted
                                     write not yet completed behind a DMA read whose completion
                                     has not been delivered.
corner.credits_out_at_resume         The ``Unlock`` of an epoch that was not aborted has reached
                                     the master and its flush, if any, is acknowledged, and a peer
                                     link whose ``Resume`` has not left has 8 messages
                                     unacknowledged (sequence numbers sent against the
                                     acknowledgements that came back).
corner.hold_timeout_split_written    An ``Abort`` with cause hold timeout leaves while the holder
                                     has two lines and has issued its first write.
corner.fabric_error_in_stop          The fabric's ``RspError`` for a request dropped by a reset
                                     reaches its cluster port while that socket is stopping in
                                     an open epoch that is not aborted, before the stop limit.
corner.offer_served_after_link_down  A locked request first offered before its socket's
                                     link-down stop and taken once the link was back is
                                     answered ``RspOk``.
lock.poisoned_read                   A lock is answered ``RspFaultPoison`` after the reference
                                     model saw poisoned read data.
stop.*                               At the first ``StopReq`` of an epoch, over all sockets: a
                                     snoop sent by a home and not answered, a writeback waiting at
                                     or forwarded by a cluster port and not completed, a DMA read
                                     or an MMIO read at a root port not completed. ``only`` means
                                     that neither other kind is open.
policy.<class>.<policy>              A lock of that class and tenant policy on the requester's
                                     copy (from the APB writes) is answered as the policy
                                     requires: ``RspFaultTrap`` for trap, neither
                                     ``RspFaultTrap`` nor ``RspError`` otherwise.
bucket.throttle                      A waiting request of a tenant with a bucket in throttle mode
                                     on the master is passed over by a grant to a younger request
                                     of another tenant, or waits 128 cycles with no lock held.
bucket.deny                          A locked request is answered ``RspFaultDeny``.
bucket.off                           A tenant with both buckets off is granted while another
                                     tenant has a bucket in throttle or deny mode.
abort.<cause>                        The first ``Abort`` of an epoch leaves with that cause.
stuck.<kind>                         A peer's ``AbortAck`` names a stuck agent of that kind.
link.lost.*, link.duplicated.*       The single-message fault of ``link_fault``,
                                     ``fault_flush_abort`` or ``deny_fault`` hit that message
                                     type. Cut links and dropped acknowledgements are not counted.
restart.master, restart.non_master   A copy is reset alone after the start.
restart.faulted_without_lockreq      A locked request is answered ``RspFaultAbort`` after the
                                     master's ``Init`` reached its socket while no ``LockReq`` of
                                     it had left on the link.
far.<op>.<bytes>                     An engine answers a far atomic ``RspOk``.
far.cas8.*, far.cas16.*              A compare-and-swap answered ``RspOk`` whose old value equals
                                     (hit) or differs from (miss) the compare value.
far.poisoned_read                    An engine answers ``RspFaultPoison``.
far.chain.*                          At a write-back without poison, the shortest run of the
                                     line's atomics since the previous write-back whose result
                                     equals the written line.
==================================== ============================================================

A chain length can be counted short but never long, because atomics at the end
of a chain that leave the line unchanged do not show in its write-back.
``Init`` and ``InitAck`` faults have no system bin. The messenger unit tests
drop and repeat them.

These directed tests were added for bins that no other test reached:

================ =================================================================
test             what it shows
================ =================================================================
throttle         A tenant's quiesce bucket (throttle, rate 1,024, depth 4) is
                 driven below zero by one tenure. Its next request waits while a
                 younger request of a tenant with no budget is granted, and is
                 granted once the bucket refills.
deny_fault       A tenant in deny mode with an empty lock bucket and no refill
                 is denied three times while the first ``Deny`` to the
                 requester's socket is lost (``+fault_dup``: repeated). Every
                 request gets ``RspFaultDeny``, nothing aborts, and a lock of
                 another tenant then succeeds.
stop_snoop       A peer cluster owns a dirty line homed on the master's socket
                 and a master cluster reads it. Once the snoop has left, another
                 master cluster asks for a lock, so ``StopReq`` leaves with the
                 snoop alone in flight. At least one of three rounds must reach
                 that, and the lock and the read must complete.
restart_unsent   The master's acknowledgements to one socket are dropped while 14
                 of its clusters ask for locks of a tenant that the master
                 throttles with an empty bucket and no refill. The socket's window
                 fills with 8 ``LockReq`` messages and the next ones wait in its
                 messenger's transmit queue, and then the master is reset. Its
                 ``Init`` empties that queue, so at least one request must be
                 answered ``RspFaultAbort`` with no ``LockReq`` of its own on the
                 link, and the reference model holds every request to the
                 specification's answer.
offer_link_back  The link from a non-master socket to the master is cut in that
                 direction only while one cluster's ``LockReq`` waits, until the
                 socket's end goes down. The cadence of the replays gives the
                 stop cycle, and the other 15 clusters present a locked request
                 in the cycle before it. With a link of one cycle each way the
                 master's ``InitAck`` comes back while the intake is still taking
                 the offers one per cycle. The reference model holds each answer
                 to the rule above, the test prints each offer and take against
                 the stop and the link's return, and it fails unless at least one
                 offer made before the stop is served
                 (``corner.offer_served_after_link_down``).
================ =================================================================

Every bin was hit in the run below, and ``make coverage`` printed this table
(``--rst``). The bins ``corner.fabric_error_in_stop`` and
``corner.offer_served_after_link_down`` came later and are not in it.
``reset_mmio_in_stop`` and ``offer_link_back`` hit them, and ``make coverage``
was not run again. The 4-socket lines ran through ``dv/run_tests.sh``. The
2-socket lines ran on the coverage build of that run, started one by one with the
command line of ``dv/run_tests.sh``. ``far_off`` was not run, and the two
``reset_other`` known failures at 2 sockets (seeds 104673 and 596242) had not
finished, so ``make coverage`` failed on those three logs. ``far_ops`` at 4 sockets
failed in this run on a padded bin name, which has since been fixed, and its
hits are not counted. The compare-and-swap hits come from ``far_ops`` at 2
sockets. Hits are summed over seeds and socket counts, and at most six tests
are named per bin. The bin ``restart.faulted_without_lockreq`` and the test
``restart_unsent`` were added after this run, so the table leaves them out.
``restart_unsent`` hits the bin 4 times at two and at four sockets. None of
the link-fault, link-down and reset lines of the three lists hits it, the
master restarts of ``reset_master``, ``reset_holder`` and
``reset_mmio_master`` included.

================================= ======== ============================================================
bin                                   hits tests
================================= ======== ============================================================
corner.lock_mid_quiesce               1071 contention.s2, contention.s4, counters_irq.s4,
                                           dir_overflow_stop.s2, dir_overflow_stop.s4, far_quiesce.s2
                                           and 12 more
corner.split_cache_mmio                 78 far_quiesce.s2, far_quiesce.s4, full_wb_stop.s4,
                                           link_fault.s2, link_fault.s4, reset_holder.s4 and 7 more
corner.posted_behind_np_at_stop        271 reset_holder.s4, reset_master.s4, reset_other.s2,
                                           reset_other.s4, traffic_quiesce.s2, traffic_quiesce.s4
corner.credits_out_at_resume             2 resume_credits.s2, resume_credits.s4
corner.hold_timeout_split_written        4 hold_stuck_split.s2, hold_stuck_split.s4,
                                           split_mmio_abort.s2, split_mmio_abort.s4
lock.poisoned_read                       2 split_mmio_poison.s2, split_mmio_poison.s4
stop.snoop_only                          3 stop_snoop.s2
stop.writeback_only                   1349 dir_overflow_stop.s2, dir_overflow_stop.s4, evict_storm.s2,
                                           evict_storm.s4, far_quiesce.s2, far_quiesce.s4 and 10 more
stop.io_read_only                       17 dma_fill_posted.s4, far_quiesce.s2, link_fault.s2,
                                           link_fault.s4, lock_mid_quiesce.s4, posted_behind_np.s4 and
                                           7 more
stop.all_three                          69 far_quiesce.s2, far_quiesce.s4, full_wb_stop.s4,
                                           hold_limit_reset.s4, link_fault.s4, reset_holder.s4 and 6
                                           more
policy.uncached.allow                 1678 abort_tail.s2, abort_tail.s4, abort_unlock.s4,
                                           confirm_rc.s4, contention.s2, contention.s4 and 85 more
policy.uncached.count                    1 policy.s4
policy.uncached.trap                     6 counter_first_read.s2, policy.s4
policy.split_line.allow                447 abort_tail.s2, abort_tail.s4, contention.s2, contention.s4,
                                           counters_irq.s4, deny.s4 and 20 more
policy.split_line.count                  1 policy.s4
policy.split_line.trap                   2 policy.s4
policy.split_page.allow                361 contention.s2, contention.s4, counters_irq.s4,
                                           dir_overflow_stop.s2, dir_overflow_stop.s4, far_quiesce.s2
                                           and 17 more
policy.split_page.count                  1 policy.s4
policy.split_page.trap                   2 policy.s4
bucket.off                               8 deny.s4, deny_fault.s2, throttle.s2
bucket.throttle                          1 throttle.s2
bucket.deny                              9 deny.s4, deny_fault.s2
abort.stop_timeout                      10 status_late_stop_ack.s2, status_late_stop_ack.s4,
                                           status_stop_timeout.s2, status_stop_timeout.s4,
                                           stop_stuck_cluster.s2, stop_stuck_cluster.s4 and 4 more
abort.hold_timeout                      27 abort_tail.s2, abort_tail.s4, abort_unlock.s4,
                                           counters_irq.s4, fault_flush_abort.s4, hold_stuck_single.s2
                                           and 9 more
abort.flush_timeout                      6 flush_abort.s2, flush_abort.s4, flush_stuck.s2,
                                           flush_stuck.s4, status_flush_timeout.s2,
                                           status_flush_timeout.s4
abort.link_loss                         11 fault_flush_abort.s4, flush_abort.s2, flush_abort.s4,
                                           link_fault.s2, link_fault.s4, status_link_loss.s2 and 1 more
abort.peer_restart                       9 flush_restart.s2, flush_restart.s4, reset_other.s2,
                                           reset_other.s4, status_peer_restart.s2,
                                           status_peer_restart.s4
stuck.cluster                           15 flush_restart.s2, flush_restart.s4, link_fault.s2,
                                           link_fault.s4, reset_other.s2, reset_other.s4 and 4 more
stuck.root_port                          2 stop_stuck_root_port.s2, stop_stuck_root_port.s4
stuck.home_slice                         4 status_stop_timeout.s2, status_stop_timeout.s4,
                                           stop_stuck_home.s2, stop_stuck_home.s4
link.lost.LockReq                        2 link_fault.s2, link_fault.s4
link.duplicated.LockReq                  1 link_fault.s4
link.lost.Deny                           1 deny_fault.s2
link.duplicated.Deny                     1 deny_fault.s2
link.lost.StopReq                        2 link_fault.s2, link_fault.s4
link.duplicated.StopReq                  1 link_fault.s4
link.lost.StopAck                        3 link_fault.s4, status_link_loss.s2, status_link_loss.s4
link.duplicated.StopAck                  1 link_fault.s4
link.lost.Grant                          1 link_fault.s4
link.duplicated.Grant                    1 link_fault.s4
link.lost.Unlock                         4 link_fault.s2, link_fault.s4
link.duplicated.Unlock                   1 link_fault.s4
link.lost.Flush                          1 fault_flush_abort.s4
link.duplicated.Flush                    1 fault_flush_abort.s4
link.lost.FlushAck                       1 fault_flush_abort.s4
link.duplicated.FlushAck                 1 fault_flush_abort.s4
link.lost.Abort                          1 fault_flush_abort.s4
link.duplicated.Abort                    1 fault_flush_abort.s4
link.lost.AbortAck                       1 fault_flush_abort.s4
link.duplicated.AbortAck                 1 fault_flush_abort.s4
link.lost.Resume                         1 link_fault.s4
link.duplicated.Resume                   2 link_fault.s2, link_fault.s4
restart.master                           2 reset_holder.s4, reset_master.s4
restart.non_master                      14 far_reset.s2, far_reset.s4, flush_restart.s2,
                                           flush_restart.s4, hold_limit_reset.s2, hold_limit_reset.s4
                                           and 5 more
far.add.1                              851 dir_overflow_stop.s4, far_close.s2, far_close.s4,
                                           far_ops.s2, far_quiesce.s2, far_quiesce.s4 and 18 more
far.add.2                             1635 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 16 more
far.add.4                              890 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 16 more
far.add.8                             9048 counters_irq.s4, dir_overflow_stop.s2, dir_overflow_stop.s4,
                                           far_chain.s2, far_chain.s4, far_close.s2 and 22 more
far.and.1                              879 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.and.2                              809 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 16 more
far.and.4                              871 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.and.8                              824 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 14 more
far.or.1                               815 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.or.2                               752 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 17 more
far.or.4                               855 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.or.8                               836 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 17 more
far.xor.1                              860 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 19 more
far.xor.2                              815 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 17 more
far.xor.4                              846 dir_overflow_stop.s4, far_close.s2, far_close.s4,
                                           far_ops.s2, far_quiesce.s2, far_quiesce.s4 and 18 more
far.xor.8                              833 dir_overflow_stop.s4, far_close.s2, far_close.s4,
                                           far_ops.s2, far_quiesce.s2, far_quiesce.s4 and 16 more
far.smin.1                             822 dir_overflow_stop.s4, far_close.s2, far_close.s4,
                                           far_ops.s2, far_quiesce.s2, far_quiesce.s4 and 16 more
far.smin.2                             860 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 19 more
far.smin.4                             811 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 19 more
far.smin.8                             754 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 16 more
far.smax.1                             840 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.smax.2                             835 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.smax.4                             864 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 17 more
far.smax.8                             825 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 19 more
far.umin.1                             837 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 19 more
far.umin.2                             865 dir_overflow_stop.s4, far_close.s2, far_close.s4,
                                           far_ops.s2, far_quiesce.s2, far_quiesce.s4 and 17 more
far.umin.4                             821 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 19 more
far.umin.8                             840 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.umax.1                             820 dir_overflow_stop.s4, far_close.s2, far_close.s4,
                                           far_ops.s2, far_quiesce.s2, far_quiesce.s4 and 18 more
far.umax.2                             814 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 17 more
far.umax.4                             874 dir_overflow_stop.s4, far_close.s2, far_close.s4,
                                           far_ops.s2, far_quiesce.s2, far_quiesce.s4 and 15 more
far.umax.8                             832 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 14 more
far.swap.1                            1138 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.swap.2                            1169 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 17 more
far.swap.4                            1201 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.swap.8                            1199 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 15 more
far.cas.1                              866 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 16 more
far.cas.2                              924 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 15 more
far.cas.4                              836 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.cas.8                              878 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.cas.16                            8161 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 20 more
far.cas8.hit                            36 far_ops.s2
far.cas8.miss                          842 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 18 more
far.cas16.hit                            2 far_ops.s2
far.cas16.miss                        8159 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 20 more
far.poisoned_read                     8869 far_random.s2, far_random.s4, far_reset.s2, far_reset.s4,
                                           reset_holder.s4, status_far.s2 and 1 more
far.chain.1                          26693 counters_irq.s4, dir_overflow_stop.s2, dir_overflow_stop.s4,
                                           far_close.s2, far_close.s4, far_ops.s2 and 22 more
far.chain.2_7                         4299 dir_overflow_stop.s2, dir_overflow_stop.s4, far_close.s2,
                                           far_close.s4, far_ops.s2, far_quiesce.s2 and 19 more
far.chain.8_plus                       237 far_chain.s2, far_chain.s4, far_close.s2, far_close.s4,
                                           far_ops.s2, far_random.s2 and 4 more
================================= ======== ============================================================

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs: one-line
faults drawn with ``shuf`` from the units' RTL by ``scripts/mutant_draw.py``,
which picks each fault from a fixed list of operators, half of them on control
lines. The first draw put 30 rows on the 2,012 candidate lines of the files
below. ``make mutants`` puts every row behind its own plusarg in one copy of the
RTL, builds that copy once per testbench, and runs each row's test with its
plusarg. A build error or a wall-clock time-out is not a kill.

========== ================================================ ==========
unit       files drawn                                      first draw
========== ================================================ ==========
ioshim     ``pls_ioshim``, ``pls_ioshim_tgt``               bf99fbd
xmsg       ``pls_xmsg``, ``pls_xmsg_tx``, ``pls_xmsg_rx``   bf99fbd
arb        ``pls_arb``                                      bf99fbd
cshim      ``pls_cshim``                                    8cabeb4
intake     ``pls_intake``                                   8cabeb4
quiesce    ``pls_quiesce``, ``pls_quiesce_seq``,            8cabeb4
           ``pls_quiesce_local``
rmw        ``pls_rmw``, ``pls_rmw_lanes``                   8cabeb4
ras        ``pls_ras``                                      8cabeb4
far        ``pls_far_track``, ``pls_far_exec``,             7d553b2
           ``pls_far_rsp``
reg        ``pls_reg``                                      6d46424
csr        ``pls_csr``, ``pls_csr_tally``                   6d46424
alu        ``pls_alu``                                      e161129
fifo       ``pls_fifo``                                     e161129
ram        ``pls_ram_1r1w``                                 e161129
far_reject ``pls_far_reject``                               e161129
top        ``pls_top``                                      e161129
pkg        every package and interface                      e161129
group      ``pls_group``, ``pls_group_collect``,            3b2b111
           ``pls_group_down``, ``pls_group_queue``,
           ``pls_group_up``
topology   ``pls_topology``                                 3b2b111
arb        ``pls_arb_bank``                                 3b2b111
========== ================================================ ==========

Lines added or changed after a draw get rows at the same density of 30 per
2,012 candidate lines, and at least one for every unit with such lines. They are
drawn with ``--changed-since``, which keeps only the lines that ``git diff``
shows since the given commit. When each unit draws a single row, the units
whose changed lines hold the largest share of control candidates draw the
control rows, so that half the rows of the draw stay on control lines. The
commit that adds the rows gives the draw commands, and a draw only adds rows.
A row whose line moved keeps its text and takes the new line number. A row
whose line is gone, or whose mutant does not build, is dropped with its id, and
its unit draws a replacement.

The rows drawn on changed lines, with the test that killed each on a 2-socket
build:

=== ======= ============================================================ ==========================
id  unit    fault                                                        caught by
=== ======= ============================================================ ==========================
M34 ioshim  a DMA read completion loses the poison of its fabric data    ioshim order
M35 xmsg    lock messages leave while the link's ``InitAck`` is open     xmsg deliver
M36 cshim   the offer flag is set by a held lock request alone           smoke_lock (cshim checker)
M37 intake  an entry leaves ``EntSend`` without its ``LockReq``          contention
M38 quiesce the sequencer never reports an unexpected message            status_late_stop_ack
M39 rmw     the MMIO access timer never runs                             mmio_dead
M40 ras     the error log entry is loaded outside the report cycle       counters_irq
M41 reg     the refill is subtracted from the level                      reg unit, every case
M42 ioshim  stale executor reads are never marked                        ioshim hold_debt
M43 quiesce the first flush takes the watchdog expiry as a repeated one  flush_stuck
M44 ras     the local limit carried by ``StopReq`` is one cycle long     flush_stuck (ras checker)
=== ======= ============================================================ ==========================

The draw after the executor and intake splits took the lines changed since
``964f0b0`` with ``--seed pls-closure``: three rows from ``pls_rmw`` and
``pls_rmw_access`` (``system:mutant.list``), three from ``pls_intake``,
``pls_intake_front`` and ``pls_intake_pkg`` (``system:mutant.list``), one from
``pls_csr`` (``system:regs.list``) and one from ``pls_ioshim_tgt``
(``unit:ioshim``). The package lines changed by the format pass are enumeration
values, whose mutants do not build, so ``pls_pkg`` got no row.

=== ======= ============================================================ ==========================
id  unit    fault                                                        caught by
=== ======= ============================================================ ==========================
M45 rmw     order debt is recorded only when no debt is reported         mutant.list
M46 rmw     a later access's request loads when none is asked            mutant.list
M47 rmw     a taken request stays valid                                  mutant.list
M48 intake  split-line and uncached single-line locks swap classes       regs.list
M49 intake  the picked cluster's index is built from the unset bits      mutant.list
M50 intake  a counted policy never reports its count event               regs.list
M51 csr     the regulator write registers load in every cycle but the    waived
            write's last one
M52 ioshim  queued executor reads are marked stale only while stopped    ioshim unit
=== ======= ============================================================ ==========================

M48 and M50 survived the short lock list they were drawn with, which uses
allow policies only, and run the register tests instead, whose ``policy`` test
sets a different policy per class and reads the count events. M51 is waived:
APB holds the address, data and strobes from the setup phase to the end of the
access, so the values the mutant loads in the cycle before the write are those
of the write. It was not proved equivalent.

M38 runs the late ``StopAck`` status test alone, the only test that expects a
nonzero ``UNEXPECTED_SEQ``. M44 is caught only by the recovery unit's checker,
which compares the ``local_limit`` of every ``StopReq`` with the sum of the
latched timers. Without that check it survived all four tests of its list,
because the local release is otherwise bounded only from below.

The draw after the regulator's rates, depths and levels moved into RAMs took
the lines changed since ``4e96452`` with ``--seed pls-release``. The changed
candidate lines (reg 70, csr 6, intake 2, ras 5) give one row to each unit. The
other changed files (``pls_event_if``, ``pls_ram_1r1w``, ``pls_csr_map_pkg``)
hold only declarations and parameters, which are not candidates. The move also
took the lines of M28 and M30, so the regulator drew two more rows in their
place, one on a control line and one on a data line. Only the regulator's
changed lines hold control candidates, so two of the six rows are on control
lines. M55 (``view_mode_q[b] <= '0``) did not build, because ``'0`` does not
convert to the mode enumeration, and M59 was drawn in its place with a second
seed. The draw commands were::

   python3 scripts/mutant_draw.py --changed-since 4e96452 --seed pls-release --control 2 reg 3 unit:reg rtl/pls_reg.sv
   python3 scripts/mutant_draw.py --changed-since 4e96452 --seed pls-release --control 0 csr 1 system:regs.list rtl/pls_csr.sv rtl/pls_csr_tally.sv
   python3 scripts/mutant_draw.py --changed-since 4e96452 --seed pls-release --control 0 intake 1 system:mutant_attr.list rtl/pls_intake.sv rtl/pls_intake_front.sv rtl/pls_intake_pkg.sv
   python3 scripts/mutant_draw.py --changed-since 4e96452 --seed pls-release --control 0 ras 1 system:mutant_fill.list rtl/pls_ras.sv
   python3 scripts/mutant_draw.py --changed-since 4e96452 --seed pls-release-2 --control 0 reg 1 unit:reg rtl/pls_reg.sv

=== ======= ============================================================ ==========================
id  unit    fault                                                        caught by
=== ======= ============================================================ ==========================
M53 reg     a bucket's mode applies while its level is positive          reg refill (reg checker)
M54 reg     a level written in the cycle before a charge is never        reg debit (reg checker)
            forwarded to it
M56 csr     the tally's view copy is not forced into the macros          equivalent
M57 intake  ``attr_hi`` is checked inside one page, and every page split  lock_bad_attr
            is malformed
M58 ras     no logged entry is marked as an ``Abort`` received, so no    status_stop_timeout
            stuck agent is filled
M59 reg     the window view reads every level as zero                    reg refill (reg checker)
=== ======= ============================================================ ==========================

M56 only moves the view copy of a tally out of the register-file macros. It is
recorded as equivalent. Without ``PLS_RAM_MACROS`` both values elaborate the
same array, and eqy on ``pls_csr_tally`` proved it there. With the define, the
case rests on a proof of the RAM wrapper, described below. No row of this draw
mutates the error-log fill rule in ``pls_csr`` itself. M58 covers the mark that
the rule reads. M57 runs ``lock_bad_attr`` alone, in which locks with an
undefined ``attr_hi`` inside one page and a page split after them must run as
usual. M58 runs ``status_stop_timeout`` alone, in which the master fills the
stuck agent into its logged ``Abort``. All five rows that ran were killed on a
2-socket build.

With ``PLS_RAM_MACROS``, eqy on ``pls_csr_tally`` with the behavioural macro
models (``MACROS=1 scripts/mutant_eqy.sh M56 pls_csr_tally``) does not prove
M56: 100 of its 767 partitions fail. eqy pairs the nets of the two netlists by
name, and the mutant's view copy is an array whose rows and read register are
named unlike the macro model's. The failing partitions, which hold the sum that
both copies write and the rows of the copies, came out of the partitioning
without their logic and fail in the base case. Black boxes cannot stand in for
the macros, because the mutant's view copy has no macro to pair with the
original's. A SymbiYosys proof of the whole tally with both versions side by
side (abc pdr) had not finished after 45 minutes and was stopped, which is no
proof.

The proof that was made is of the RAM wrapper alone. The harness in
``dv/mutants/equiv`` feeds one set of inputs, resets included, to the wrapper on
the macro model and to the wrapper on its array, at the tally's depth of 64 and
at both tally widths (32 and 64), and asserts equal read data for every read of
a row written since the last reset. Power-up contents are left free and
differ between the two bodies. abc pdr proves both widths, in about 1 and
2 minutes on a loaded machine::

   cd dv/mutants/equiv && sby -f --prefix ../../../build/equiv/ram_macro ram_macro.sby

The harness fails, as it should, when the written-row condition is dropped or
when a copy of the array body returns a wrong bit for one address. The tally
needs nothing more: it returns zero for a tenant not written since reset and
otherwise the view copy's read data, so M56 cannot change what it returns. That
last step is read from the tally's code and was not proved.

The files that no earlier draw had reached were drawn on their whole text with
``--seed pls-reach``: ``pls_alu``, ``pls_fifo``, ``pls_ram_1r1w``,
``pls_far_reject``, ``pls_top``, and the packages and interfaces as one unit.
Their candidate lines (alu 24, fifo 26, ram 23, far_reject 11, top 115,
packages 15) would give three rows at the table's density, so every unit draws
one row and ``pls_top`` draws two. The interfaces, ``pls_csr_map_pkg`` and
``pls_reg_pkg`` hold only declarations, parameters and enumeration values,
which are not candidates. Four of the seven rows are on control lines: one of
the top-level rows and the rows of the three units whose lines hold the largest
shares of control candidates (far_reject, fifo, ram). The ALU has no control
candidate. Every row built. The draw commands were::

   python3 scripts/mutant_draw.py --seed pls-reach --control 0 alu 1 unit:far rtl/pls_alu.sv
   python3 scripts/mutant_draw.py --seed pls-reach fifo 1 unit:ioshim rtl/pls_fifo.sv
   python3 scripts/mutant_draw.py --seed pls-reach ram 1 tally:macro rtl/pls_ram_1r1w.sv
   python3 scripts/mutant_draw.py --seed pls-reach far_reject 1 unit:far_reject rtl/pls_far_reject.sv
   python3 scripts/mutant_draw.py --seed pls-reach --control 1 top 1 system:mutant_din.list rtl/pls_top.sv
   python3 scripts/mutant_draw.py --seed pls-reach --control 0 top 1 system:mutant_dma.list rtl/pls_top.sv
   python3 scripts/mutant_draw.py --seed pls-reach --control 0 pkg 1 unit:far rtl/*_pkg.sv rtl/*_if.sv

The two top-level commands draw the same rows as one command for two rows, and
give each row its own test.

=== ========== ========================================================= ========================
id  unit       fault                                                     caught by
=== ========== ========================================================= ========================
M60 alu        the sign of a 2-byte operand is read as zero              far ops
M61 fifo       a flop FIFO's read pointer moves in the cycles without a  ioshim order (ioshim
               pop and holds in those with one                           checker)
M62 ram        32-row macro tiles take the 128-row macro and 64-row      tally on the macro models
               tiles the 32-row macro
M63 far_reject the response register loads in the cycles in which no     far_reject reject
               request is taken
M64 top        no cluster port takes read data from the fabric           hold_limit_reset
M65 top        root ports 1 to 3 carry the node numbers of clusters 15   traffic_quiesce
               to 13
M66 pkg        the far-atomics engine reads every old value as zero      far ops
=== ========== ========================================================= ========================

Every row was killed on a 2-socket build, each by the first test it ran. M60
runs the far unit tests rather than the ALU testbench, because the far
testbench's switched build is made for the other far rows anyway and its ops
test fails within its first vectors. M63 runs the unit testbench of
``pls_far_reject``. The system tests of the build without far atomics would
need a build of that system testbench in every mutant run. M62 sits on a
generate condition, which no plusarg can switch, so the row is applied to a
copy and only the tally's macro body is built and run (``tally:macro``). The
array body never elaborates the line. M65 sits on a port connection, which
``scripts/mutant_switch.py`` switches like a continuous assignment.

Of the 18 two-socket tests in the mutant lists and ``regs.list``, only three
with cluster read traffic caught M64 (``hold_limit_reset`` in 2 s, the shortest)
and only ``traffic_quiesce`` caught M65. Its testbench checks the source node of
every DMA request. The seven rows add about 70 s of processor time to ``make
mutants``: 25 s for the build and plain run of the ``pls_far_reject`` testbench,
21 s for M62's build and run, 21 s for M65's test, 2 s for M64's, and under a
second for the rest. The plain runs of both system tests are already in the run
for other rows.

The draw after the access limit's maximum and the tail floor took the lines
changed since ``44046ec~1`` with ``--seed pls-floor``. Only ``pls_ras`` (10
candidate lines, one on a control line) and ``pls_quiesce_seq`` (2, one on a
control line) hold candidates. The clamp in ``pls_rmw_access``, the new package
constants and the ``init_limit`` signal of ``pls_watch_if`` give none, so rmw
and pkg drew no row. Each of the two units draws one row, and the sequencer,
whose changed lines hold the larger share of control candidates, draws the
control row. At the table's density the 12 lines would give less than one row,
so the draw has the one row per unit that the rule asks for. Both rows built
and were switched. The draw commands were::

   python3 scripts/mutant_draw.py --changed-since 44046ec~1 --seed pls-floor --control 1 quiesce 1 system:mutant_floor.list rtl/pls_quiesce.sv rtl/pls_quiesce_seq.sv rtl/pls_quiesce_local.sv
   python3 scripts/mutant_draw.py --changed-since 44046ec~1 --seed pls-floor --control 0 ras 1 system:mutant_floor.list rtl/pls_ras.sv

=== ======= ============================================================ ==========================
id  unit    fault                                                        caught by
=== ======= ============================================================ ==========================
M67 quiesce the master's init counter stands still in the init phase     init_timeout (quiesce
            and runs outside it                                          checker)
M68 ras     the tail floor reads as 2\ :sup:`20` - 1 whenever the sum    status_stale_resume (ras
            fits, so the abort-ack and init limits in use reach it       checker)
=== ======= ============================================================ ==========================

``mutant_floor.list`` holds ``abort_tail``, ``status_stale_resume``,
``status_local_watchdog``, ``status_late_resume`` and ``init_timeout``. The
``init_floor`` test was meant for it but is a known failure, and a failing
plain run would keep both rows from counting. The rows were run with the
script of ``make mutants`` on a copy of the table that holds only M67 and M68::

   MUTANT_TABLE=build/mutfloor/floor.tsv MUTANT_JOBS=2 bash scripts/mutants.sh build/mutfloor/run2

M67 survived the first four tests of the list. Each of them ends the master's
init phase on ``InitAck``, so a counter that never runs changes nothing, and
the sequencer's formal proof misses it as well (see the formal notes). The
``init_timeout`` test was added for it from the specification, and the
sequencer's checker fires (``a_init_bounded``) once the master has stayed in
the init phase past the limit. M68 only raises limits, and ``abort_tail``
passes with it because its ``AbortAck`` comes before the floor. It fails in
``status_stale_resume``, whose epoch ends at the abort-ack timeout, on the
recovery checker's ``a_timeout_not_late``. That run took 8 minutes 40 seconds
of wall time, the build of the switched system testbench included.

The same change moved the lines of M19, M39, M40 and M58. They take their new
line numbers, and a run of those four rows in the same way killed each again
with the test named above. It also rewrote the line of M44 (the flush term of
the local-limit sum), which now fails as line gone. M44 was neither dropped nor
replaced.

The draw on the eight-socket logic was made on commit ``b63e295`` with
``--seed pls-group``. The relay, ``pls_topology`` and ``pls_arb_bank`` are new
files and were drawn on their whole text. The two-bank branch of ``pls_arb``
(``g_two_banks``, lines 294 to 500 at the draw) was added whole by the two-bank
change, and ``git diff`` also shows the one-bank branch as changed because it
moved into a generate branch, so the branch was drawn by its line range
(``rtl/pls_arb.sv:294-500``, a form ``scripts/mutant_draw.py`` takes for any
file). The messenger was drawn on the lines changed since ``55ec954~1``, the
commit before its send room, strapped link ports, relay producer port, link
restart and ``InitAck`` hold.

=========== ========== ========= =====
unit        candidates control   rows
=========== ========== ========= =====
group       202        64        3
topology    41         9         1
xmsg        26         6         1
arb         91         20        1
=========== ========== ========= =====

At the table's density the relay gets three rows and each other unit one. The
relay draws two control rows and one data row. Of the three single-row units,
the messenger's changed lines hold the largest share of control candidates
(23%, against 22% for the arbiter and the topology), so it draws the control
row, and three of the six rows are on control lines. Each row names the unit
testbench that runs its unit at eight sockets. No row needs a grouped system
build. Every row was switched. The draw commands were::

   python3 scripts/mutant_draw.py --seed pls-group group 3 unit:group rtl/pls_group.sv rtl/pls_group_collect.sv rtl/pls_group_down.sv rtl/pls_group_queue.sv rtl/pls_group_up.sv
   python3 scripts/mutant_draw.py --seed pls-group --control 0 topology 1 unit:topology rtl/pls_topology.sv
   python3 scripts/mutant_draw.py --seed pls-group --changed-since 55ec954~1 --control 1 xmsg 1 unit:xmsg8 rtl/pls_xmsg.sv rtl/pls_xmsg_tx.sv rtl/pls_xmsg_rx.sv
   python3 scripts/mutant_draw.py --seed pls-group --control 0 arb 1 unit:arb_banks rtl/pls_arb_bank.sv rtl/pls_arb.sv:294-500

=== ======== =========================================================== ===========================
id  unit     fault                                                       caught by
=== ======== =========================================================== ===========================
M70 group    the send stage carries another message's body in the cycle  group broadcast
             it takes the upward answer head, and that head in the
             cycles it takes another message
M71 group    a counted answer keeps the slot's earlier fields, and the   group collect
             fields are overwritten in the cycles without one
M72 group    no member's ``LockReq`` enters the upward queue             group upward
M73 topology every routed message keeps its destinations and loses its   topology route
             body
M74 xmsg     a receiver clears its link-up flag in every cycle without   xmsg8 deliver (messenger
             a start-over                                                checker)
M75 arb      the two-bank arbiter keeps no ``Deny`` pending, so none is   arb_banks mixed
             sent
=== ======== =========================================================== ===========================

The rows were run with the script of ``make mutants`` on a copy of the table
that holds only M70 to M75, last on commit ``4d18a3d``, which has the relay's
withdrawn offer at the master's ``Init``::

   MUTANT_TABLE=build/mutgroup/group.tsv MUTANT_JOBS=3 bash scripts/mutants.sh build/mutgroup/run

Every switched build passed its unit tests with no plusarg first (``group`` 36,
``topology`` 8, ``xmsg8`` 20 and ``arb_banks`` 8 runs), and all six rows were
killed. M71 passed broadcast, grant and upward before collect, where the
merged ``AbortAck`` lost a member's debt. M73 passed masters and single, which
route no message. M75 is caught only by ``mixed``, the one two-bank test
that denies tenants. The run took 4 minutes 22 seconds of wall time and about
6 minutes of processor time on a loaded machine, the four switched unit builds
included. A copy of the relay's three rows naming ``unit:group4`` was run the
same way, and the four-socket build killed each of them in the same test.

Building the one-bank arbiter from ``pls_arb_bank`` moved M07 into that file
and M75 to a new line of ``pls_arb``, whose deny logic now serves both sizes.
Both rows take their new lines. The change also rewrote most lines of
``pls_arb``, and its 76 candidate lines since ``a28f75b`` draw one row (M76)::

   python3 scripts/mutant_draw.py --seed pls-arb --changed-since a28f75b arb 1 unit:arb rtl/pls_arb.sv rtl/pls_arb_bank.sv

The three rows were each applied to a copy of the RTL with
``scripts/mutant_apply.sh`` and run on the unit testbench of their row
(``PLS_RTL=<copy>/rtl bash dv/unit/run_unit.sh arb``, and ``arb_banks`` for
M75), and all three were killed.

=== ==== ========================================================= =====================
id  unit fault                                                     caught by
=== ==== ========================================================= =====================
M07 arb  slots that do not arrive fall back to slot-number order,  14 of 16 ``arb`` runs
         and a higher slot that arrives keeps its stale age
M75 arb  no ``Deny`` is kept pending                               arb_banks mixed
M76 arb  the ``Deny`` scan names the lowest slot without a         arb order, arb deny
         pending ``Deny``
=== ==== ========================================================= =====================

Neither ``pls_group_down`` nor ``pls_group_queue`` drew a row, and the group
lines of ``pls_top``, the sequencer, the stop controller and the recovery unit
are not drawn yet.

The draw after the restart rules took the lines changed since ``a28f75b`` with
``--seed pls-restart``. At the table's density the 196 changed candidate lines
would give three rows. We drew 12 because these lines hold the restart rules,
and gave each unit a share by its candidate lines, with at least one row. Six
rows are on control lines: one in each unit and a second in the executor,
whose changed lines hold the most control candidates. The rows of this draw and
the later ones below were numbered one higher once the arbiter's draw had taken
M76.

=========== ========== ========= =====
unit        candidates control   rows
=========== ========== ========= =====
xmsg        47         9         3
intake      6          3         1
rmw         62         22        4
quiesce     42         14        2
ras         39         7         2
=========== ========== ========= =====

The changed lines of ``pls_top`` connect the restart interface, and those of
``pls_pkg``, ``pls_rmw_access_if`` and ``pls_watch_if`` are declarations and
parameters. None of them is a candidate, so top and pkg drew no row. Every row
was switched. The draw commands were::

   python3 scripts/mutant_draw.py --changed-since a28f75b --seed pls-restart --control 1 xmsg 3 unit:xmsg rtl/pls_xmsg.sv rtl/pls_xmsg_tx.sv rtl/pls_xmsg_rx.sv
   python3 scripts/mutant_draw.py --changed-since a28f75b --seed pls-restart --control 1 intake 1 system:mutants_restart.list rtl/pls_intake.sv
   python3 scripts/mutant_draw.py --changed-since a28f75b --seed pls-restart --control 2 rmw 4 system:mutants_restart.list rtl/pls_rmw.sv rtl/pls_rmw_access.sv
   python3 scripts/mutant_draw.py --changed-since a28f75b --seed pls-restart --control 1 quiesce 2 system:mutants_restart.list rtl/pls_quiesce.sv rtl/pls_quiesce_seq.sv rtl/pls_quiesce_local.sv
   python3 scripts/mutant_draw.py --changed-since a28f75b --seed pls-restart --control 1 ras 2 system:mutants_restart.list rtl/pls_ras.sv

The executor's later change, which clears its record of a sent ``Unlock`` when
it takes ``StopReq`` or the master's ``Init``, added four candidate lines to
``pls_rmw``. They drew one more control row, M89, which runs ``mutant.list``,
because its ``abort_unlock`` test lets the hold watchdog's ``Abort`` cross the
holder's ``Unlock``::

   python3 scripts/mutant_draw.py --changed-since 4463a82~1 --seed pls-restart --control 1 rmw 1 system:mutant.list rtl/pls_rmw.sv rtl/pls_rmw_access.sv

The local watchdog's init phase bound then changed ``pls_ras`` (29 candidate
lines, 8 on control lines) and ``pls_quiesce_local`` (one data line). Each unit
drew one row with ``--changed-since 2341790``, the recovery unit on a control
line::

   python3 scripts/mutant_draw.py --changed-since 2341790 --seed pls-restart --control 1 ras 1 system:mutant_access_log.list rtl/pls_ras.sv
   python3 scripts/mutant_draw.py --changed-since 2341790 --seed pls-restart --control 0 quiesce 1 system:mutants_restart.list rtl/pls_quiesce.sv rtl/pls_quiesce_seq.sv rtl/pls_quiesce_local.sv

M90 sits on a line that only changed its alignment. ``mutant_access_log.list``
holds ``status_access_timeout``, which reads the epoch logged with an MMIO
access timeout. M91 survived the first seven tests of ``mutants_restart.list``
and nine more two-socket stop, restart and link-loss tests, as well as
``status_stale_resume``. A copy that takes the master's ``Init`` or its link
drop while stopped must restart its local watchdog and raise it to the init
phase bound, and none of those tests keeps a copy stopped past its own local
limit after such an event. The recovery checker cannot see the fault, because
it takes ``init_taken`` from the design. ``init_local_restart`` was written
for it.

``init_local_restart`` runs at two sockets. A home slice of the master never
acknowledges the stop of a lock by the master's own cluster, so socket 1 stays
stopped from its ``StopReq``. Before that lock the master's ``TIMER_STOP`` is
set to 11,000, its ``TIMER_HOLD``, ``TIMER_ABORT_ACK`` and ``TIMER_FLUSH`` to
1,024, and ``TIMER_LINK`` of both copies to 2,560, so the ``StopReq`` carries a
local limit of 37,624. Socket 1 also gets ``LINK_DOWN_REPLAYS`` of 15, so its
end of the link stays up through the loss below. The master is reset 10,000
cycles after the ``StopReq`` reached socket 1. Every message from socket 1 to
the master is then lost, while acknowledgements still pass, until the init
timeout in use (29,696) has run. The master's link sends nothing but ``Init``
until an ``InitAck`` arrives, so the init phase's ``Resume`` reaches socket 1
only after it has answered a later ``Init``. The test checks that:

* socket 1's home slices stay stopped until the master has sent it the init
  phase's ``Resume``,
* its error log, read and cleared every 128 cycles, never holds
  ``CauseLocalWatchdog``,
* no ``InitAck`` of socket 1 reaches the master before the init timeout in use
  has run,
* the release comes after the ``StopReq``'s local limit has run from the
  ``StopReq``, so that a watchdog counting from there would have released the
  socket first,
* a lock from each socket then succeeds.

The test does not lose a ``FlushAck`` of socket 1, so the flush watchdog does
not end the init phase here.

The cycles below are from seed 309 on the product and with M91. They were
measured with the runners of ``make test`` and ``make mutants``, the latter on a
table that holds only the M91 row. With M91 socket 1 counts from the
``StopReq`` and is released by its local watchdog, so both the release check
and the error log check fail.

=============================== =========== ===========
event                           product     M91
=============================== =========== ===========
``StopReq`` at socket 1         1,282       1,282
master out of reset             11,293      11,293
``InitAck`` at the master       41,172      none
``Resume`` sent to socket 1     41,234      none
socket 1 released               41,273      38,908
=============================== =========== ===========

The system rows run ``mutants_restart.list``, which holds the eight
two-socket restart tests in this order: ``resync_old_unlock``,
``resync_old_stopack``, ``commit_deadline``, ``init_debt_flush``,
``commit_deadline_cut``, ``init_floor_lost_init``, ``init_floor_link_down`` and
``init_local_restart``.

=== ======= ============================================================ ============================
id  unit    fault                                                        caught by
=== ======= ============================================================ ============================
M77 xmsg    queued data leaves while the link's data window is closed,   xmsg deliver (messenger
            and waits while it is open                                   checker)
M78 xmsg    the producer arbiter never drops a message for a fenced      xmsg deliver (messenger
            master link                                                  checker)
M79 xmsg    every copy holds its answer to the master's ``Init`` for     xmsg credits
            good
M80 intake  the intake's message register empties while the messenger    resync_old_unlock (intake
            holds it off, and stays full once taken                      checker)
M81 rmw     the read state ends in ``RspFaultAbort`` once its accesses   resync_old_unlock
            are quiet, unless halted, and a halted operation goes on
            to the ALU
M82 rmw     ``Unlock`` is offered in every state until the master's      resync_old_unlock (rmw
            ``Init`` is seen                                             checker)
M83 rmw     the commit deadline counts up, so the commit stays open for  commit_deadline_cut (rmw
            about 32,000 cycles                                          checker)
M84 rmw     every operation halts before its commit, and a committed     resync_old_unlock
            one halts at its deadline
M85 quiesce the init phase records a debt in every cycle without a debt  resync_old_unlock (quiesce
            report, so it always flushes                                 checker)
M86 quiesce Resume after a flush or an abort is held back unless a       commit_deadline
            cut-off holder is being waited for
M87 ras     the holder's elapsed count restarts in every cycle without   commit_deadline_cut (ras
            ``StopReq`` or ``Grant``, so a cut-off holder is never       checker)
            cleared
M88 ras     the abort-ack copy resets to zero                            equivalent
M89 rmw     the executor never records a sent ``Unlock``, so an          abort_unlock
            ``AbortAck`` after it is not marked committed
M90 ras     the local watchdog and access timeout entries log epoch 0    status_access_timeout
M91 quiesce a copy's local watchdog never sees the master's ``Init`` or   init_local_restart
            its link drop
=== ======= ============================================================ ============================

M83 passes ``commit_deadline``. In that test the master's hold timeout aborts
the epoch, and the ``Abort`` reaches the holder before its slow read returns,
so the operation stops without the executor's own deadline. Only
``commit_deadline_cut``, which cuts the holder's link after ``Grant``, needs
the deadline, and the executor checker's ``a_commit_deadline`` fires there.
M79 passes the first four messenger tests and fails ``credits``, where a
copy reports a link down.

M88 is recorded as equivalent. The register is read only when ``StopReq``
latches the epoch's abort-ack limit as the larger of it and the tail floor
copy. Its reset value is seen for one cycle after reset, in which the floor
copy holds its own reset value (12,800 cycles, or 13,824 with groups), above
both 4,096 and zero. The argument is read from the RTL and was not proved. An
eqy run on ``pls_ras`` was stopped after 660 of its 8,668 partitions.

The rows were run with the script of ``make mutants`` on a copy of the table
that holds the new rows and the rows moved by the restart rules::

   MUTANT_TABLE=build/mutrestart/rows.tsv MUTANT_JOBS=3 bash scripts/mutants.sh build/mutrestart/run

The switched builds passed ``mutants_restart.list`` and the messenger tests with
no plusarg, and every row of the first draw but M88 was killed. The new rows add
about 150 s of processor time to ``make mutants``: 25 s for the plain runs of
``mutants_restart.list``, 69 s for M80 to M87, 20 s for M89, 4 s for M79, 3 s
for M90 and its list, and 23 s for M91, which runs the whole restart list. M77
and M78 fail in their first test.

The restart rules moved the lines of 24 rows (M03 to M06, M10, M11, M13, M14,
M16, M18, M19, M27, M35, M37, M38, M40, M43, M45, M58, M64, M65 and M67 to M69).
They take their new line numbers. The text of M14, M16 and M27 is found on more
than one line of its file, and each takes the line that ``git diff`` pairs with
its old one. No row's line was rewritten, so none fails as line gone. In the
same run every moved row was killed again by its test, except M13, which is
waived, and M67 and M68, whose list holds ``init_timeout``. That test failed
with no plusarg at the time, which kept both rows from counting. Once it passed,
a run of the two rows killed M67 in ``init_timeout`` on ``a_init_bounded`` and
M68 in ``status_stale_resume`` on ``a_timeout_not_late``.

The executor's change moved M14, M16, M45, M81, M82 and M84 again, and M81 was
placed by ``git diff`` in the same way. Those six rows and M89 were run again
after the change, and each was killed by its test.

The local watchdog's init phase bound moved M11, M13, M27, M40, M58 and M69,
and M27 was placed by ``git diff``. The five rows that run (M13 is waived) and
M90 and M91 were run again after that change, and every row but M91 was killed
by its test.

The later changes to the messenger, the intake, the sequencer and the local
stop controller moved M03, M06, M10, M11, M13, M18, M27, M37, M38, M43, M67,
M78, M80, M85, M86 and M91, and M27 was placed by ``git diff``. Those rows but
M13 and M67, with M77, were run again on that RTL, and every row but M91 was
killed by its test.

M91 was then run alone, with ``init_local_restart`` in its list, and the
switched build passed the whole list with no plusarg. It was killed in
``init_local_restart``, the last test of the list.

M92 was placed by hand on the relay's line that turns a member's delivered
replay into a ``Fault``. It inverts the owed ``InitAck`` condition, so a
delivered replay makes a ``Fault`` only while ``InitAck`` is owed. Applied to a
copy of the RTL and run on ``group``, it was killed in replay_answer on both
seeds by the bound checker's assertion that an answer leaves after the ``Fault``
of the replayed acknowledgement it counts.

``dv/mutants/planted.tsv`` has the same format and holds faults placed by hand to
show that a named unit test catches them. It is run with ``MUTANT_TABLE`` set to
that file. Every row was killed by its unit test.

=== ========== ============================================================ ===========
id  unit       fault                                                        caught by
=== ========== ============================================================ ===========
P01 pls_ioshim an open device read still releases posted writes after ack   drain_push
P02 pls_ioshim posted writes never flow behind an open device read          drain_push
P03 pls_ioshim a draining completion never pushes the writes ahead of it    every test
P04 pls_xmsg   the acknowledgement leaves in the cycle of the delivery      every test
=== ========== ============================================================ ===========

The messenger testbench checks every acknowledgement on every link, including
the first one after a reset, against the deliveries of earlier cycles, so P04 is
caught although it covers each message only one cycle early. It also fails a
lock message that a link sends before the peer's acknowledgement covers that
link's own ``InitAck``.

Not yet covered
---------------

* ``STALE_LOCAL`` is expected nonzero only in ``status_stale_resume``. A stale
  ``Flush`` and a second ``Resume`` after a doubled ``Init`` are not aimed at
  (see Register coverage). The ``STALE_INTAKE`` count of ``status_stale`` depends on
  a race and can be zero on a given seed, and ``status_stale_intake`` moves it
  on purpose. The address logged for a torn split write is not read, because the
  holder's ``Abort`` entry comes first. The register file's bound checker
  compares every read of the stale, stray, abort, replay and far slice counters
  with its own count of the events.
* The use case 2 and 3 tests run at four sockets outside CI (``make long``),
  with a time limit of an hour each. Each prints its figures on lines that
  begin with ``FIGURE``.
* A charge that meets the sweep on a bucket at its cap. The specification
  takes such a charge from the refilled level, and the model follows it, but no
  test aims at the cap. The unit test ``charge`` covers the same rule at the
  32-bit minimum.
