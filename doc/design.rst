Pereira-SLU design notes
========================

These notes describe how each unit is built. What the block shows at its ports
is in the port-level specification, and these notes do not repeat it.

Every socket carries the same units. The arbiter and the sequencer are present
in every copy and work only when the socket strap equals the master strap. Units
talk through SystemVerilog interfaces (``pls_*_if``), and the top has flat ports
with packed arrays for the replicated agents.

Unit boundaries
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - interface
     - between
     - contents
   * - ``pls_chan_if``
     - every flit channel
     - valid, ready and one flit of the type given as parameter
   * - ``pls_stop_if``
     - local stop controller and each of the 24 agents
     - stop, ack, flush, flush_done, and debt (a root port passed a completion over held posted writes in this stop)
   * - ``pls_msg_rx_if``
     - messenger and every consumer of lock messages
     - one valid and message per source socket, no ready
   * - ``pls_grant_if``
     - arbiter and sequencer
     - the pick (requester, tenant, class), take, and drops of a socket
   * - ``pls_budget_if``
     - regulator, arbiter and sequencer
     - eligible and deny per tenant, grant and tenure charges
   * - ``pls_exec_if``
     - intake and executor
     - the granted operation and its outcome
   * - ``pls_intake_front_if``
     - intake front end and lock table
     - busy entries, accepted requests, the classify stage (cluster, payload,
       class, status) and the policy events
   * - ``pls_rmw_access_if``
     - executor sequencing and its access engine
     - the first read and later accesses by kind and line, the operation's
       lines, and completions, expiry, poison, debt and the old value
   * - ``pls_holder_if``
     - executor, local stop controller and recovery
     - executor idle, abort answer with committed, torn split write,
       watchdog release
   * - ``pls_linkstat_if``
     - messenger, sequencer, intake and recovery
     - replay reports and link state
   * - ``pls_watch_if``
     - sequencer and recovery
     - phase, epoch and holder, and the abort request
   * - ``pls_localwd_if``
     - local stop controller and recovery
     - agents stopped, their acknowledgements, the master's ``Init`` taken,
       and the watchdog release
   * - ``pls_far_if``
     - far tracker and far execute pipeline
     - payload store, the step of the atomic leaving the ALU, the line of the
       next chain head, and the hold of new arrivals

Lock messages have five producers in a socket (intake, arbiter, sequencer, local
stop controller and executor), each with its own ``msg_tx_t`` channel into the
messenger. Every consumer sees every delivered message and keeps the ones it
needs, so the messenger never routes by type.

Arrays over 4,096 bits go through ``pls_ram_1r1w``, a register-file wrapper with
one write port and a registered read port. Its behavioural body stands in for the
platform macro in simulation. There are no clock gates or synchronizers, because
the block has one clock. Any that are added go behind a wrapper of the same kind.

Cluster shim
------------

``pls_cshim`` passes snoops, snoop responses, snoop data, completions and read
data straight through. New requests are not staged. The cluster's flit is
offered to the fabric or the intake in the cycle it is presented, through a mux
and an AND gate, and a one-bit flag keeps an offer made before stop open until
it is taken. Two 64-bit vectors track forwarded requests and writebacks by tag.
The writeback channel closes once the settle timer has expired, no request is
outstanding and no request offer is held open, in the first cycle with no
writeback offer from an earlier cycle. The acknowledgement follows once the
forwarded writebacks have completed. Fabric completions and intake responses
are merged round robin.

Root-port shim
--------------

``pls_ioshim`` keeps its inbound traffic in stamp order with three queues, one
per class. Stamps are widened internally against the newest stamp taken, so a
posted write still in the fabric can lie far behind a completion that waits for
it. A completion or a non-posted request at the head of its queue is released
only when no older posted write is queued or outstanding in the fabric.

The 16-entry hold buffer is a ``pls_fifo``. During the drain, posted writes keep
flowing while a non-executor MMIO read that the shim passed is outstanding. After
the shim has acknowledged, a completion for an executor passes with debt, and a
completion for anyone else pushes the writes ahead of it, because another socket
may still be draining. ``pls_ioshim_tgt`` carries the outbound MMIO path and a
32-entry table of device-side read tags.

The tag table marks an executor read stale in every cycle in which stop is low,
and so does a count of the executor reads still waiting in the outbound queue.
Such a read has expired at its executor, since every executor access ends
before its epoch's ``Resume``. Its completion is dropped when it arrives, so it
can neither pass held writes nor leave a debt in a later stop that no ``Unlock``
reports. Stale completions from before a reset, which match no tag, are dropped
the same way.

The two-entry output queues of MMIO completions, DMA read completions and MMIO
write responses hold only the fields that vary. The source node, the data kind,
the zero stamp and address of a completion to the device and the zero result of
a write response are added at the queue outputs. By field count this saves 426
flops per shim, most of them the 128-bit result of the write responses.

Intake
------

``pls_intake`` takes one locked request per cycle from its 16 inputs by a
registered round robin, so each ``ready`` comes from a flop. One stage classifies
the request, checks it and looks up the policy, and the next writes the table.
The payload (378 bits per cluster) sits in a 16-entry ``pls_ram_1r1w``, while the
entry state, epoch, tenant, class, source and tag stay in flops so that a fault
needs no RAM read. Messages from the master are registered once before any entry
changes. ``LockReq`` leaves through a 16-place queue of cluster numbers in
acceptance order, and the 64 policy counters share one saturating incrementer a
stage after the classification.

The request pick, the classify stage, the policy lookup and the policy events
are in ``pls_intake_front``. ``pls_intake`` instantiates it and holds the entry
table, the payload RAM, the ``LockReq`` queue and sender, the decode of master
messages and the executor launch. The classify stage's registers stay in the
front end and reach the table through ``pls_intake_front_if``, so the split adds
no stage.

Entries move through Free, Classify, Send, Wait, Selected, Granted, Exec and
Respond. A granted entry is read from the RAM and offered to the executor from
the RAM's output register. An abort or a master restart that reaches a granted
entry before the offer is answered by the intake. Once offered, the executor
answers.

While the link to the master is down, the intake faults every entry in Wait,
Selected and Granted, and every entry in Send other than the one whose
``LockReq`` sits in the output register. That ``LockReq`` has been offered to the
messenger and cannot be withdrawn, so its entry moves on to Wait and is faulted
there. The queue of cluster numbers is emptied one place per cycle meanwhile,
because a faulted cluster may queue again, and a place whose entry is no longer
in Send is skipped whenever it reaches the head.

Executor and ALU
----------------

``pls_rmw`` is one state machine (Idle, Read, Alu, Issue, Write, Poison, Unlock,
Result). It holds the operation's registers, the ALU stage, the abort and
release handling, ``Unlock`` and the outcome. The fabric side is in
``pls_rmw_access``, behind ``pls_rmw_access_if``: one request register towards
the fabric, an 8-bit set of outstanding accesses, completion matching, the
stray reports and the MMIO access timer. The timer compares against the
smaller of ``access_timeout`` and ``AccessLimitMax`` (2,048 cycles, in
``pls_pkg``), so the register keeps any value written. The state machine hands
it the first read in the cycle the operation is accepted and each later access
by kind and line, and it reports completions per kind and line. A tag is a 3-bit
generation, one per operation, followed by the access kind and the line, so a
completion of an earlier operation is recognised and dropped.
``pls_rmw_lanes``, inside the access engine, places the operand's bytes across
the two lines for both the read and the write.

``pls_alu`` is combinational and takes one full stage with registers on both
sides in the executor. The add is one 128-bit ``+`` masked to the size after the
carry chain, minimum and maximum compare the masked values unsigned and correct
with the sign bits of the size, and compare-and-swap compares only the bytes of
the size. The far-atomics engine uses it as well.

An ``Abort`` that reaches an idle executor is remembered until the next
``Resume``, so a later start of that epoch is answered with an abort fault
without touching the fabric. A start offered after the master's ``Init`` is
refused the same way, because the ``Grant`` it came from was lost with the
master.

``access_idle``, on which the answer to the master's ``Init`` and the local
watchdog's release wait, is low while the executor has an access outstanding or
still to issue, and an operation past its MMIO commit point keeps it low in the
gaps between its accesses. The Unlock and Result states count as idle, because
a result held for ``Resume`` would otherwise wait for the ``InitAck`` that leads
to that ``Resume``.

Far-atomics engine
------------------

Each home slice has its own ``pls_far``. It is built from a tracker
(``pls_far_track``), an execute pipeline (``pls_far_exec``), a response merge
(``pls_far_rsp``) and four 2-entry ``pls_fifo`` queues: line reads, write-backs,
results and rejects. With ``FAR_ENABLE`` at 0 the slice gets ``pls_far_reject``
instead, and the read and write-back channels stay idle.

Tracker
~~~~~~~

An accepted atomic is registered in the arrival stage and checked there against
the specification's status table. A malformed or unsupported atomic goes to the
reject queue and takes no tracker entry. Every other atomic takes one of the 64
entries from a free list and keeps it until it leaves the ALU stage. Its payload
is written to the payload array at the entry's address, and its line is written
to the entry's tag.

A chain is a linked list of entries. The tail of a chain that later atomics may
still join is marked open, so at most one entry per line is open. In the arrival
cycle the line is compared with the tags of all 64 entries, and the hits are
masked with the open bits. On a hit the new entry is linked behind the tail and
becomes the open tail itself. Without a hit it opens a new chain and issues a
read whose ``id`` is the entry number. The compare, the link and the allocation
share the cycle, and the registered request is the only input, so the compare
runs on stable tags. Ready is computed from flops only, so an arrival needs room
in the read queue even when it turns out to join.

``hs_line_wanted`` is registered and compared with the open tails in the next
cycle by a second set of 64 comparators. A hit clears the open bit. An arrival to
the same line in that cycle still joins, and its own entry is left closed.

Execute pipeline
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - stage
     - work
   * - select
     - The atomic in the ALU stage steps. If its entry has a successor, or an
       arrival joins it in this cycle, the successor is selected and the
       chain stays open. Otherwise its chain closes here. A chain head with
       read data waiting takes every slot that no forward needs. The payload
       array is read for the selected entry.
   * - forwarding
     - The line is either the head's read data or the merge of the previous
       atomic's result. The old value is extracted at the offset and size.
   * - ALU
     - ``pls_alu`` on registered inputs. The result is queued and the entry
       returns to the free list. The new value is repeated across a 16-byte
       lane for the merge.
   * - merge
     - The new bytes are merged into the line. The merged line feeds the
       forwarding stage of the successor in the same cycle, or goes to the
       write-back queue if the chain closed.

The merge and forwarding stages are one cycle, so a chain advances one atomic
every 2 cycles. Operand extraction and the merge stay out of the ALU stage, which
holds only the 128-bit add, the compares and the result select. An arrival that
joins the stepping atomic in the select cycle has its payload passed from the
arrival register, because its array write lands only at the end of that cycle.

The whole pipeline moves together and stops only while the result queue or the
write-back queue is full. A line in flight is therefore never parked, and there
is no parked-line array. A write-back in the merge stage is still queued while
the pipeline stands behind a full result queue, so a line that the home waits
for does not depend on the response channel. A forward always has the select slot, because its line
exists only in the merge stage of the next cycle. To keep two busy chains from
starving a waiting head, the tracker stops taking arrivals once a head has waited
8 cycles, until that head is selected.

Read data enters a 2-entry buffer and leaves it from the forwarding stage. Its
ready is low only while both entries are taken and none leaves. Poisoned read
data sets a poison bit that travels with the line. Every atomic that sees it is
answered ``RspFaultPoison`` with a zero result and writes nothing, and the
write-back carries poison.

Close and write-back
~~~~~~~~~~~~~~~~~~~~

The open bit of a tail is cleared in the select cycle in which its atomic steps
without a successor, so an arrival from the next cycle on starts a new chain and
reads the line again. The merged line enters the write-back queue in the cycle
after the close and is offered to the home one cycle later. After
``hs_line_wanted``, the
atomics that had joined run at one every 2 cycles, and the last of them is
written back 2 cycles after it left the ALU stage, well inside the
specification's 16 cycles while the home takes write-backs.

The engine holds ``hs_far_req`` ready low while the arrival stage is occupied and
cannot move on: no free entry, a full read or reject queue, or a head waiting as
above.

Response time
~~~~~~~~~~~~~

An atomic that takes a tracker entry is answered within 145 counted cycles of the
return of its chain's read data, or of its join if that data was already back.
We count only cycles in which the pipeline moves until the atomic leaves the ALU
stage, and after that only cycles in which ``hs_far_rsp`` is not held (valid with
ready low). A head waits behind at most one other head, each for 8 cycles before
arrivals are held and then for one forward per other entry in use, and an atomic
p places down its chain leaves 2p cycles after its head. With 64 entries this
gives 141 cycles to the ALU step, and rejects sharing the response register
add 4. A rejected atomic is answered within 6 cycles of its acceptance, counted
the same way. The pipeline never stands still for more than 2 cycles in which
neither ``hs_far_rsp`` nor ``hs_far_wb`` is held.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - array
     - size
     - ports per cycle
   * - payload (``pls_ram_1r1w``)
     - 64 x 282 bits
     - one write in the arrival stage, one read in the select stage
   * - tags
     - 64 x 46 flops
     - compared in parallel by arrivals and by ``hs_line_wanted``
   * - links and open bits
     - 64 x 8 flops
     - one link and up to two closes
   * - free list
     - 64 x 6 flops
     - one allocation and one release

The payload holds operation, size, offset, operand, compare, requester and tag.
At one atomic per cycle on distinct lines the array sees exactly one write and
one read per cycle, and on one line one write per cycle and one read every
2 cycles, so a second bank is not needed.

Line-wide registers are the two read-data entries, the ALU and merge stage
lines and the two write-back queue entries. An engine elaborated alone in Yosys
has 9,423 flops besides the payload array: 3,117 in registers and 6,306 in small
flop arrays (tags 2,944, write-back queue 1,118, read-data buffer 1,038, links
and free list 768, result, read and reject queues 438). Four engines come to
about 37,700.

Reset clears the open bits, the links, the free list, the pipeline valids and
the queues, so no chain is open after reset. Ready stays low on
``hs_far_req`` and ``hs_far_rdata`` throughout reset.

Messenger
---------

``pls_xmsg`` arbitrates the five producers round robin and takes one message
per cycle into every destination at once: the loopback, or a 4-deep transmit
queue per peer in front of that peer's window. A producer is accepted only when
every destination queue has room, so a link whose credits are exhausted delays
only its own copy. ``pls_xmsg_tx`` holds the 8-entry replay buffer in flops, with
a send time per entry for the link timeout, and builds acknowledgement-only
flits after the quiet interval or a duplicate. ``pls_xmsg_rx`` delivers in order
and drops duplicates and gaps. Both halves carry the resynchronisation rules of
the messenger model. The receive half counts its own ``Init`` as sent from the
cycle in which it is on the link, so an ``InitAck`` that arrives in that cycle
can bring the link up. The answer to the master's ``Init`` waits for the
executor's ``access_idle``. In this design the 8 entries include
``Init`` and ``InitAck``, so the data window is 7 while an ``InitAck`` is
unacknowledged.

With four sockets or fewer link port l is the link to socket l, and the port of
the copy's own number is left unused. Above four sockets the messenger has
``NUM_LINKS`` ports, and ``link_peers`` names the socket at the far end of each.
The mapping stays inside the messenger. Deliveries, replay reports, ``link_up``
and ``send_room`` are given per socket, and a message's ``dst`` bit for socket s
enters the port strapped to s. A port strapped to the copy's own number is held
in reset, so it sends nothing, runs no link timer, never goes down and delivers
nothing. A socket that no port names has no link and reads as not up, and the
bound checker fails a message that names it. Yosys proves the messenger at two
and four sockets, with the new inputs at 0, equivalent to its RTL before the
straps (``make equiv``).

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - parameter
     - default
     - use
   * - ``NUM_LINKS``
     - ``NUM_SOCKETS``, 4 above four sockets
     - link ports
   * - ``NUM_PRODUCERS``
     - 5
     - producer ports, one more in a build with the relay

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - input
     - type
     - meaning
   * - ``link_peers``
     - ``link_peers_t``
     - Far socket of each port as sampled in reset, read above four sockets
       only.
   * - ``restart_links``
     - ``socket_mask_t``
     - One-cycle pulse from the relay. Each named link starts over as after
       link down and sends ``Init``. The messenger delivers no restart of that
       peer, because the relay asked for it.
   * - ``hold_init_ack``
     - ``logic``
     - Holds the ``InitAck`` to the master while high, beside ``access_idle``.

Arbiter
-------

``pls_arb`` keeps valid, tenant and class per slot in flops and orders the slots
with the upper triangle of an age matrix (2,016 flops at 64 slots). Same-cycle
arrivals are ranked by the rotating socket priority as they are written. The
pick takes two cycles: the eligibility vector is registered, then the candidate
mask, the 64-way oldest reduction and the encode fill the pick register. After a
``take`` the pick is invalid for one cycle, and a pick whose slot is being
dropped is killed. Denied requests wait in a 64-bit vector indexed by requester,
because ``msg_rx`` has no ready and the message output can stall. The slot count
is a parameter, which the formal proofs use.

Two banks
~~~~~~~~~

A build for eight sockets is compiled with ``+define+PLS_MAX_SOCKETS=8``, which
widens the socket number to three bits and the requester to seven. With
``NUM_SOCKETS`` at 8 the arbiter holds 128 slots in two ``pls_arb_bank``
instances. Bank 0 holds the slots of sockets 0 to 3 and bank 1 those of sockets
4 to 7, so the slot index stays socket times 16 plus cluster and its top bit
names the bank. With four sockets or fewer the same logic is built with one
bank. Its head is not registered but feeds the pick register directly, so the
pick keeps the two cycles above. The wait counts and the bank choice then drive
nothing and are removed by synthesis. The package keeps four sockets when the
define is absent.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - parameter
     - default
     - use
   * - ``NUM_SOCKETS``
     - 4
     - two banks above 4, where only 8 is allowed
   * - ``SLOTS``
     - ``NUM_SOCKETS`` x 16
     - slots in all, split evenly between the banks
   * - ``WAIT_W``
     - 8
     - width of the wait count of each slot, two-bank build only

Each bank keeps its own age matrix (2,016 flops at 64 slots) and a wait count
per slot. The count is cleared when a request is written and goes up by one at
every ``take`` while the slot stays queued, up to 255. With every tenant
eligible a request waits for at most 63 older requests of its bank and 64 of
the other bank from the same or an earlier tenure, so it is granted within 128
tenures and its count never passes 127. Only a request held back by throttling
saturates. We compare wait counts rather than arrival stamps because a stamp of
limited range wraps while a throttled request waits, and the wrapped request
would then lose to every fresh head of the other bank.

The pick takes three cycles from the eligibility input:

* eligibility is registered once, as in the one-bank build,
* each bank reduces its candidates to the oldest eligible slot and registers it
  with its tenant, class and wait count as the bank's head,
* the head with the larger count is registered as the pick.

Inside a bank the oldest eligible slot also has the largest count, because a
younger slot starts at zero and counts the same takes, so the second stage
needs only the two heads. Equal counts go to the bank that did not have the
last ``take``, and bank 0 wins the first tie after reset. Two saturated heads
always tie, so they alternate. Same-cycle arrivals are ranked by the socket
priority, which rotates over all eight sockets after each grant. A ``take``, a
drop or an ``Init`` clears both stages, so the pick is invalid for the two
cycles after it. A head chosen before a slot left could otherwise be compared
against a bank whose head has already moved on. A change of eligibility reaches
the pick within three cycles. The Deny store and its scan cover all 128 slots.

Sequencer and local stop controller
-----------------------------------

``pls_quiesce_seq`` turns incoming messages into flags and acknowledgement
masks. Each cycle one action reads them and puts one message into a 2-entry
``pls_fifo``, so a broadcast and the message after it leave back to back. It
keeps the epoch, the phase published to the recovery unit, the quiesced-cycle
count of each tenure, the init phase's cycle count and counters of stale and
unexpected messages. The init timeout in use comes from the recovery unit.
``pls_quiesce_local`` raises all 24 stops in one cycle and collects the
acknowledgements through a two-stage AND tree. An acknowledgement counts only
if stop was high in its cycle and the one before, so a stop that falls for one
cycle cannot read a stale one. StopAck also waits for an idle executor, and
AbortAck for the executor's answer to that ``Abort``. The epoch of the last
``StopReq`` a socket took stays its own after a release, so a ``Flush``,
``Abort`` or ``Resume`` of that epoch that reaches a released socket counts as
unexpected, and one of another epoch as stale. A released socket still answers
an ``Abort`` with ``AbortAck`` and keeps running, because its local watchdog may
have released it after its link dropped and the ``StopReq`` of that epoch was
lost. Its ``AbortAck`` names no stuck agent.

An abort can cut a flush phase short while some of the flushed writes are still
in the fabric, so the sequencer does not count a flush as run until every
``FlushAck`` is in. After the last ``AbortAck`` it sends ``Flush`` again, and a
socket whose flush is still running answers it when that flush is done. The
repeated flush is marked by a flag (``flush_again``) that the recovery unit
sees. While it is set the sequencer takes no abort request, so an epoch never
cycles between aborts and flushes, and the flush watchdog's request ends the
phase with ``Resume``. The init phase's flush is marked the same way. A peer
that restarts or loses its link during either flush loses its acknowledgement
and is sent ``Flush`` again, which its messenger delivers after the link has
resynchronised.

A link-loss request from the recovery unit comes in the cycle that the lost
message is delivered, and that message would complete the stop or the flush
one cycle later. The request therefore sets a flag (``loss_owed_q``) that puts
``Abort`` ahead of ``Grant`` or ``Resume``. Any other abort owed when the stop
completes is carried into the hold, and one owed when the flush completes is
dropped, because the ``Resume`` ends the epoch anyway.

An ``AbortAck`` with ``committed`` set from the holder's socket counts as the
commit of the epoch when no ``Unlock`` came in, because link resynchronization
can drop the ``Unlock``. It ends the wait for a cut-off holder like an
``Unlock`` does.

With ``GROUP_ENABLE`` the sequencer of the system master waits for its
children only, and takes an ``Unlock`` of a relayed holder from the relay. A
relay's ``Fault`` for a member's restart is handled like a peer's restart,
except that the relay, not the sequencer, asks the member again during an
abort. A restart of a relay's copy drops its whole group. The sockets to drop
are collected in a mask and handed to the arbiter one per cycle, as before.
The stop controller of an active relay's copy takes the relay's ``Init`` on
the loopback as its master's restart, and with groups every ``AbortAck``
carries its sender in ``stuck_socket``.

The init phase ends on the last peer's ``InitAck`` or on ``init_limit``. If a
peer never answered, or any ``InitAck`` of the phase carried ``debt``, the
sequencer sends ``Flush`` of its current epoch instead of ``Resume`` and sets
``flush_again``, so this flush is never aborted and ends on the last
``FlushAck`` or the flush watchdog like the flush after an abort. No socket
gets a ``Resume`` of its own while the init phase or its flush runs. A peer
that restarts meanwhile has its requests dropped and is released by the
phase's broadcast ``Resume``, and an ``InitAck`` it sent earlier still counts.

When the holder's socket restarts or its link falls in an epoch whose
``Grant`` was queued, and no ``Unlock`` has come in, the ``Resume`` of that
epoch waits for ``holder_clear`` from the recovery unit. The gate holds back
only ``Resume``, so a flush owed after the abort still runs during the wait.
A restart seen in the cycle of a ``StopReq`` is counted against the new
holder, because its socket is not decoded in that cycle.

``StopReq`` carries ``link_limit`` and ``Grant`` carries the hold limit in
``local_limit``, both taken from the recovery unit. The local stop controller
keeps the ``link_limit`` of the last ``StopReq`` it took and drives the smaller
of it and its own ``link_timeout`` on ``pls_restart_if`` to the messenger. It
also passes the executor's ``init_committed`` and ``init_debt`` to the
messenger for ``InitAck``, with the root ports' order debt added to
``init_debt`` as for ``AbortAck``.

Recovery
--------

``pls_ras`` times the sequencer's phases against the stop, hold, flush and
abort-ack limits and requests an abort combinationally in the cycle a limit is
passed, so the request always refers to the phase and epoch the sequencer shows
in that cycle.

A message of the open epoch that the messenger delivers with its ``replayed``
flag requests an abort with the link-loss cause in the cycle of its delivery,
which is also the cycle in which the sequencer takes it. The replay report of
that message reaches the recovery unit two or more cycles later through the
messenger's report queues, by which time the message may have ended its phase,
so the report of a received message is only logged. The master's own replays
(``StopReq``, ``Grant``, ``Flush``, ``Abort`` and ``Resume``) are never
delivered on the master. Each link's transmit half therefore also gives the
recovery unit the type and epoch of the oldest message of a replay round in the
cycle the round starts (``round_valid`` in ``pls_linkstat_if``), ahead of the
report queue, and that is where they are judged. The answer to such a message
cannot reach the master before the replayed copy has crossed the link and back.
A replayed ``Unlock`` is the commit
itself, and aborting on it would make the outcome depend on whether the hold
ended in a flush, so it is only logged, like a replayed ``LockReq`` or ``Deny``.
A replay during the repeated flush after an abort is logged and requests
nothing. A link loss is requested for every lost message, even after an earlier
request in the same phase, because the sequencer gives only a link-loss request
precedence over the completion of the phase.

A split lock across two MMIO lines has six timed accesses
after its commit point, so the recovery unit builds a tail floor of six times
``AccessLimitMax`` plus ``link_timeout``. It uses no ``access_timeout``, so the
floor holds whatever the other copies have programmed. The floor is registered
from the timer registers, and the abort-ack limit latched for an epoch is the
larger of the register and the floor. The local limit carried by ``StopReq``
adds the floor to the programmed abort-ack limit rather than taking the larger
one, which keeps the six-operand sum in a single cycle, and it counts the flush
limit twice. The local watchdog
releases the agents once the socket has been stopped for the local limit and the
executor reports ``access_idle``. The
error log keeps the first error in full and counts the rest. When several errors
arrive in one cycle the first is chosen in this order: abort, torn write, local
watchdog, replay, expired MMIO access, stuck agent.
The recovery unit marks a report that is a received ``Abort``, and the register
file keeps that mark beside the logged entry, because cause and socket do not
tell an abort from a replay or a torn write of the same epoch. A stuck agent
fills in only a marked entry of its epoch that has no agent yet, and otherwise
counts as a later error.

With ``GROUP_ENABLE`` and sockets in both groups, the floor is six times
``AccessLimitMax`` plus three link timeouts, and the local limit counts nine
link timeouts instead of four. A relay's ``Fault`` that reports a lost message
is judged in the cycle of its delivery, like a replayed message, and is logged
with ``fault_socket`` as the socket in its own place in the log order, right
after the replay. The socket of a stuck agent in an ``AbortAck``
from a relay is taken from ``stuck_socket``.

The hold limit latched for an epoch is the smaller of ``hold_timeout`` and
``HoldLimitMax`` (16,384). The hold watchdog and the local limit use it, and
``Grant`` carries it as the holder's commit deadline. The link timeout is
latched with the other limits and carried by ``StopReq``.

The init timeout in use is the larger of ``init_timeout`` and the init floor,
two link timeouts plus ``HoldLimitMax`` plus the tail of six times
``AccessLimitMax``. With sockets in both groups the floor has two more link
timeouts. It is built in ``pls_ras`` and reaches the sequencer as
``init_limit`` on ``pls_watch_if``. It takes two register stages after a write
to the timers. Its reset value is the floor of the default registers (29,696
cycles, or 30,720 with groups), because the sequencer counts the init phase
from the first cycle after reset.

The master arms its local watchdog with the larger of its limit and the init
phase bound from its reset until its agents run again, and a copy from the
master's ``Init`` or the drop of its link to the master (``init_taken`` on
``pls_localwd_if``), which also restarts its count. The bound (the init timeout
in use plus ``flush_timeout`` plus the link timeout in use) is built over four
register stages from the timers and the last ``StopReq``, and resets to 34,304
cycles, or 35,328 with groups.

For a holder that no message reaches, ``pls_ras`` counts from the cycle its
``Grant`` leaves the sequencer (``grant_sent``) and raises ``holder_clear``
once two link timeouts, the hold limit and the tail have passed, all as
latched for the epoch. With groups it counts four link timeouts. The count and
the bound are 24 bits wide and the bound is not saturated, because four link
timeouts at the register maximum exceed the timer width. A ``StopReq``
clears the count, so a ``Grant`` still waiting in the queue never finds the
flag of the previous epoch.

Regulator
---------

``pls_reg`` keeps a lock bucket and a quiesce bucket per tenant. The modes are
flops, and the rates, depths and levels sit in ``pls_ram_1r1w``. A sweep visits
one tenant per cycle in three stages: it samples the tenant's levels and
settings, computes the refill as the smaller of the rate and the room below the
depth, and writes the sampled level plus the refill back. Each bucket kind has one adder for the sweep and one for
the charge (a grant for the lock bucket, the end of a tenure for the quiesce
bucket). The charges from the sequencer are registered before use.

A charge that lands in the cycle of the sample or in the two cycles after it
still lowers the stored level at once, and it is also collected for the
tenant in flight. The sweep's adder takes the sampled level, the refill and the
collected charges together and saturates once. Adding the refill to the stored
level instead would give a wrong result at the minimum, where part of the
charge has already been clipped away. A charge can only lower the level, so
the refill computed from the sample never lifts a level past its depth. When the
charge names the tenant whose refill lands in that cycle, it goes only to the
sweep's adder, so the two never write one level in the same cycle.

The levels carry six fraction bits, one 64th of a token, because the sweep comes
back to a tenant every 64 cycles. A rate is then added once per visit unscaled,
and a rate of R is R/4096 tokens per cycle. Levels are 32-bit signed and
saturate at both ends, which covers a full-depth quiesce bucket charged a
maximal tenure twice.

Eligibility and deny are registered from the modes and from a flag per level
that is set while the level is above zero. The flag is written in the same
cycle and from the same adder result as its level, so eligibility reads no
level table and compares no levels. The arbiter registers eligibility once
more, so a level change reaches the pick two cycles later, which the
arbitration rules allow. The modes stay in flops because eligibility reads
every tenant's modes in every cycle.

Rates and depths are read by the sweep at its pointer and by the register view
at the tenant index, and both reads are registered, as the wrapper's read port
is. Each of the four fields (lock rate and depth, quiesce rate and depth) has
two 64-entry RAMs, one per reader, and every write of the field goes to both.
We keep the fields apart because a field is written alone, and a shared row
would need a read-modify-write while both read ports are busy in every cycle.

Each level is read by the sweep, by the view and by its bucket's charge. It is
written by the refill and by the charge, which can write two tenants of one
bucket in the same cycle. Every reader has two RAMs per bucket, one written by the refill and one by the
charge, which makes twelve. Two flags per level record whether it has been
written since reset and which writer was last. A reader registers the flags
with its RAM read and takes the RAM they name, or zero for a level not yet
written. The charge reader is addressed with the sequencer's tenant, a cycle
before the registered charge uses it, and a refill or charge that writes that
level in the same cycle is forwarded past the RAMs.

A RAM read of the entry written in the same cycle returns the old contents,
which is what a flop gives, so every reader sees the same value in the same
cycle as it would from a flop table. None of the RAMs is cleared at reset, and the
written flags (a 64-bit vector per setting field, and the level flags) make an
entry read zero until its first write after reset. All twenty RAMs set
``FORCE_MACRO``, and each becomes one ``fakeregfile_64x64`` although it holds
16 to 32 bits per entry.

With ``REG_ENABLE`` at 0 the module keeps no state: every tenant is eligible, none
is denied, and the view reads zero.

Register file
-------------

``pls_csr`` answers every APB transfer in exactly one wait state. The first
access cycle decodes the address and acts on a write, and a read's value is
registered for the second cycle, where ``pready`` is high. ``pready`` is gated
with ``rst_n``, so a transfer cannot complete in the first cycle of a reset. Offsets
and field positions come from the generated map package, while the decode and
the reset values are written by hand. Timers, lock policies, the interrupt, the
error log and the 30 global counters are flops.

A write to a regulator setting (a rate, a depth or the modes of the tenant
window) is registered once in ``pls_csr`` before it goes to ``pls_reg``, so no
path runs from the APB inputs through the decode into the regulator's tables.
The setting changes in the cycle after ``pready``, and a new mode reaches
eligibility and deny two cycles after ``pready``. The earliest next transfer
has its first access cycle one cycle after the change, and the view it reads
was registered from the changed setting, so it reads back the written value.

The per-tenant counters (granted, denied, trapped, counted and the 64-bit
quiesced cycles) sit in ``pls_ram_1r1w``. Each kind has its own pair of arrays,
because several kinds can count in one cycle. An event reads its count in the
cycle it arrives and writes the sum in the next. A second event of the same
tenant in that next cycle reads the old count, so the last sum is forwarded to
it. Register reads use the second array of the pair, written with the same sums
and read in the APB setup cycle at the index register, so a read never waits for
an event and no event is ever delayed. The arrays are not cleared at reset. A
64-bit vector per kind marks the tenants written since reset, and an unwritten
tenant reads as zero.

In synthesis all ten arrays are placed in ``fakeregfile_64x64`` macros, one per
array, although none is over the wrapper's threshold. In flops they made the
register file too large to lay out. The 32-bit kinds leave half of each macro's
width unused. The written-tenant vectors and the forwarded sums stay in flops.
The tally uses its read data only in the cycle after the read, so it does not
need the macro to hold its read data. The update copy's forward covers a read
of the row being written, whatever that read returns. The register copy needs
such a read to return the old contents, as the behavioural array and the macro
models do. A macro that returned the new contents would make a register read
show one more event.

.. list-table:: Port schedule of one per-tenant counter kind
   :header-rows: 1
   :widths: 20 40 40

   * - array
     - read port
     - write port
   * - update copy
     - the event's tenant, in the event's cycle
     - the sum, one cycle later
   * - register copy
     - ``TENANT_INDEX``, in the APB setup cycle
     - the same sum as the update copy

.. list-table:: Storage
   :header-rows: 1
   :widths: 30 20 50

   * - unit
     - flops
     - arrays
   * - ``pls_reg``
     - 1,972, of which 544 are the arrays' read registers
     - four of 64 x 16 bits, four of 64 x 24 bits and twelve of 64 x 32 bits
   * - ``pls_csr``
     - 2,776, of which 384 are the arrays' read registers
     - eight of 64 x 32 bits and two of 64 x 64 bits

The flop counts are the flop bits under each instance in the RTLIL that
``make elab`` writes for the default build.

Relay (eight sockets)
---------------------

``pls_group`` is the relay of the two-level lock master (interface
specification, section Eight sockets). It is built in every copy of a build
with groups and is active only on a group master that is not the system master.
A build without groups leaves it out. Its boundary:

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``socket_id``, ``system_master``
     - in
     - Straps as sampled in reset.
   * - ``members``
     - in
     - ``socket_mask_t`` of the sockets of this copy's group, its own included.
   * - ``active``
     - in
     - This copy is a group master other than the system master.
   * - ``timers``
     - in
     - ``link_timeout`` sets the init wait of 6 x 2,048 + ``link_timeout``.
   * - ``msg_rx``
     - ``pls_msg_rx_if.consumer``
     - Every delivered message, one per source socket per cycle, no ready, and
       its ``replayed`` flag. The relay takes the system master's messages and
       its members' ``LockReq``, ``Unlock``, ``StopAck``, ``FlushAck``,
       ``AbortAck``, ``Init`` and ``InitAck``, its own socket's through the
       loopback.
   * - ``linkstat``
     - ``pls_linkstat_if.mon``
     - The starts of replay rounds (``round_valid``, ``round_type``,
       ``round_epoch``), ``link_up`` per socket, ``send_room``, the free
       entries of the messenger's send queue toward each socket, and
       ``send_credits``, the free credits of each link. The relay reads both
       toward the system master to keep two of each for its answers.
   * - ``msg_tx``
     - ``pls_chan_if.tx`` of ``msg_tx_t``
     - One producer port of the messenger. Upward messages go to the system
       master alone. A downward message goes to one member, taken from that
       member's queue of ``GroupDownDepth`` (24) messages, or as a broadcast
       to every member at once when all their queues are empty.
   * - ``exec_idle``
     - in
     - The executor's ``access_idle`` of the relay's own copy. The relay counts
       its own socket's answer to its ``Init`` once the executor is idle, as the
       messenger does for a link.
   * - ``restart_links``
     - out
     - ``socket_mask_t`` pulse. The messenger starts the links to these members
       over as after link down, so each sends ``Init``. It delivers no ``Init``
       on ``msg_rx`` for a link restarted this way, because the relay would
       take it as the member's restart.
   * - ``hold_init_ack``
     - out
     - The messenger holds its ``InitAck`` to the system master while this is
       high, beside the executor's ``access_idle``. It is high from the cycle
       in which the master's ``Init`` is delivered on ``msg_rx``.
   * - ``events``
     - out
     - ``group_event_t`` pulses for the counters of the register file.

``Init`` and ``InitAck`` are the messenger's own messages on a link, and the
messenger delivers both on ``msg_rx``. The relay's own socket takes its ``Init``
as a ``MsgInit`` that the relay sends through the loopback, and the local stop
controller of an active relay's copy accepts it from its own socket.

While ``active`` is low the relay holds no state and sends nothing. The top
gives every other unit of an active relay's copy its own socket as master, and
keeps the system master's messages from them, so they see the relay's
forwarded copies only.

The relay is written for ``MaxGroupSockets`` (4) member slots. Slot k is the
k-th set bit of ``members`` in socket order, so the lowest slot is the lowest
socket. The map is registered from the straps and stays off the message paths.

.. list-table:: Units of the relay
   :header-rows: 1
   :widths: 25 75

   * - unit
     - content
   * - ``pls_group``
     - Input decode, the init wait, the member waits, the own socket's
       ``Init``, the send stage and the event pulses.
   * - ``pls_group_down``
     - One queue per member slot and a round-robin choice among their heads.
   * - ``pls_group_up``
     - The ``LockReq`` queue and the acknowledgement queue toward the system
       master.
   * - ``pls_group_collect``
     - The collection of one phase of one epoch and its answer.
   * - ``pls_group_queue``
     - A flop queue that takes several pushes per cycle in port order and can
       be cleared in the cycle of a push.

Message handling
~~~~~~~~~~~~~~~~

Every message on ``msg_rx`` is decoded in the cycle it arrives. A message of
the system master is written into the member queues at the end of that cycle,
and a member's message is queued, forwarded into the acknowledgement queue or
counted in the same cycle. The messages of one cycle are taken in a fixed order:
first every member's, then the system master's. A member's last answer in the
cycle of a new ``StopReq``, ``Flush``, ``Abort`` or ``Resume`` therefore still
completes the collection before it.

The loopback returns the relay's own downward copies on the own socket's
``msg_rx`` entry. From a member the relay takes only ``LockReq``, ``Unlock``,
``StopAck``, ``FlushAck``, ``AbortAck``, ``Init`` and ``InitAck``, so those
copies are ignored.

Downward queues
~~~~~~~~~~~~~~~

Each member slot has a queue of ``GroupDownDepth`` (24) messages in flops,
which the interface specification sizes for 16 ``Grant`` or ``Deny`` and 8
broadcasts. A queue takes two pushes per cycle, the resent ``Abort`` of a
restarted member ahead of the system master's message. A queue is cleared when
the master's ``Init`` is taken and in the cycle in which the member's
``link_up`` falls. It is not cleared while the link stays down, so the
``Abort`` resent behind the member's ``Init`` waits in the messenger for the
link to come back.

A head is open while its member has answered the relay's ``Init`` and the send
queue toward it has a free entry. Open heads are chosen round robin, and a
message from a queue goes to its member alone.

A ``StopReq``, ``Flush``, ``Abort`` or ``Resume`` skips the queues when every
member queue is empty, no member waits, every member link has a free entry
and the send stage is free for it. It is then loaded into the send stage in the
cycle it is delivered and offered to every member in one transfer in the next
cycle. Otherwise each member's copy is queued and leaves on its own.

Upward queues
~~~~~~~~~~~~~

.. list-table:: Upward queues
   :header-rows: 1
   :widths: 22 12 16 50

   * - queue
     - depth
     - pushes per cycle
     - content
   * - ``LockReq``
     - 64
     - 4
     - ``src``, ``requester``, ``tenant`` and ``lclass`` of each member's
       ``LockReq``, 18 bits at eight sockets. One entry per requester of a
       group of four.
   * - acknowledgement
     - 16
     - 13
     - In this order: each member's ``Unlock`` or the ``Fault`` of its
       ``Init``, the replay ``Fault`` messages (two per member slot, one for a
       delivered replay and one for a replay round), and the collection's
       answer.

A ``LockReq`` is loaded into the send stage only while the upward link is up
and at least three of its credits (``send_credits``) and three entries of its
send queue (``send_room``) are free, both counted net of a message to the
master in the send stage. The ``LockReq`` takes one of each and two stay free.
The credits are what the specification limits. The queue entries are kept so
that an answer is taken by the messenger at once while ``LockReq`` messages
wait in its queue for credits. The acknowledgement queue needs one free queue
entry, whatever the credits, and always goes ahead of the ``LockReq`` queue.

The messenger's own ``Init`` and ``InitAck`` toward the system master take
credits without passing the relay. An ``InitAck`` built in the cycle in which
a ``LockReq`` is handed over leaves the ``LockReq`` with one credit behind it in
the count. On the link this does no harm, because no lock message leaves while
that ``InitAck`` is unacknowledged.

An ``Unlock`` and the answer that counts a later message of the same member
pass through the one acknowledgement queue in arrival order. The answer is
pushed in the cycle of the last member's answer, after the member messages and
the replay ``Fault`` messages of that cycle. Every ``Unlock`` that arrived
before it therefore leaves before it, and so does the ``Fault`` of a replayed
answer that completes the collection.

A replay ``Fault`` is pushed only while fewer than 8 entries are in use,
counting the replay ``Fault`` messages pushed ahead of it in the same cycle.
Replay ``Fault`` messages therefore never hold more than 8 entries, although up
to 8 can arrive in one cycle. The other pushes of one cycle are at most 5, and
``Unlock``, answers and restart ``Fault`` messages are bounded by the epochs in
flight, so the remaining 8 entries leave them room while the upward link is
slow. A refused replay is counted as logged (interface specification, section
Eight sockets, Decisions). Both queues are cleared when the master's ``Init`` is
taken, together with whatever arrives in that cycle.

Collection
~~~~~~~~~~

``pls_group_collect`` keeps one phase (idle, stop, hold, flush, abort), its
epoch, and per member slot a bit and the slot's ``committed``, ``debt``,
``stuck_valid``, ``stuck_socket`` and ``stuck_agent``. The answer ORs
``committed`` and ``debt`` over the slots that answered and takes the stuck
agent of the lowest such slot that named one. ``StopReq``, ``Flush`` and ``Abort`` open
the phase of their epoch and clear the rest. ``Resume`` and ``Init`` return it
to idle. When every used slot has answered, the answer is pushed with the
relay's socket in ``src`` and the phase moves to hold.

A member's answer counts only if its type matches the phase, its epoch matches
and its slot has not answered yet. Every other ``StopAck``, ``FlushAck`` or
``AbortAck`` is dropped and counted (``stale_ack``). Because ``Abort(E)``
leaves the stop and flush phases, ``StopAck(E)`` and ``FlushAck(E)`` are
dropped from then on, and after the ``AbortAck(E)`` answer as well. A member's
``Init`` during the abort clears its bit, so its earlier answer no longer
counts in the OR, and the stored ``Abort`` is pushed into its queue again,
unless the master's ``Init`` arrives in the same cycle.

Init and restarts
~~~~~~~~~~~~~~~~~

.. list-table:: Init state
   :header-rows: 1
   :widths: 25 75

   * - register
     - meaning
   * - ``wait_q``
     - One bit per slot. The member has not answered the relay's ``Init``.
       Its ``LockReq``, ``Unlock`` and answers are dropped and counted
       (``member_drop``), and its queue does not move.
   * - ``owe_q``
     - ``InitAck`` is owed to the system master. It drives
       ``hold_init_ack`` and stops every ``Fault``.
   * - ``init_left_q``
     - The init wait, 21 bits, counting down while ``owe_q`` is set.
   * - ``own_init_q``, ``own_armed_q``
     - The own socket's ``Init`` is due, or has been handed over and its
       answer waits for the executor.

After the relay's own reset every other member waits, since the messenger
sends ``Init`` on every link. When the master's ``Init`` is taken, the relay
clears both upward queues, every member queue and the collection, sets every
slot waiting, pulses ``restart_links`` for the other members and loads the init
wait. A member's ``InitAck`` or ``Init`` ends its wait. The own socket's
``Init`` leaves through the send stage ahead of everything else, to the
loopback. From the third cycle after it was handed over, the own slot's wait
ends in the first cycle in which ``exec_idle`` is high, because the loopback
delivers the ``Init`` two cycles after the hand-over.

``hold_init_ack`` is high in the cycle in which the master's ``Init`` is
delivered and stays high until every member has answered, or for exactly
6 x 2,048 + ``link_timeout`` cycles in all, counting the cycle of the ``Init``.
An expiry with a member still waiting is counted (``init_expired``). A member
that answers later ends its wait as usual.

A member's ``Init`` is reported as ``Fault`` with ``lost_type`` ``Init``. A
replay on a member link of a message that carries an epoch becomes a ``Fault``
of that type and epoch, with the member as ``fault_socket``. A replay from the
member is taken in the cycle in which the replayed message is delivered with
``msg_rx.replayed`` set, and a replay toward the member in the cycle in which
its round starts (``linkstat.round_valid``), with the type and epoch of the
oldest message of the round. The messenger's queued report of the same replay
arrives later and is not read, so no replay is reported twice. Both kinds of
``Fault`` are counted as logged instead while ``InitAck`` is owed, the cycle of
the master's ``Init`` included, and a replay of ``LockReq``, ``Deny``, ``Init``
or ``InitAck`` is always only counted. Each replay is counted once, in the
cycle of its delivery or round start, whether it is suppressed, refused or of a
type without an epoch. The send stage loads nothing in the cycle of the
master's ``Init`` and withdraws what it offers then (see Send stage), so a
``Fault`` of a member's ``Init`` that has not left by then is dropped with the
queues.

Send stage
~~~~~~~~~~

``msg_tx`` is driven from a register, so its flit comes from flops and stays
still until the messenger takes it. The stage loads when it is empty or
its message is taken, in this order of priority: the own socket's ``Init``, the
head of the acknowledgement queue, a broadcast straight from ``msg_rx``, the
chosen member head, the ``LockReq`` head. Room and credits are counted net of
the message in the stage, whether it is taken in this cycle or waits, because
the messenger counts it only from the cycle after it takes it. A broadcast that skips the queues is on
``msg_tx`` in the cycle after it is delivered, and a queued message two cycles
after it is delivered at the earliest.

The one exception to the held offer is the cycle in which the master's ``Init``
is on ``msg_rx``. The messenger empties its send queue toward a peer in the
cycle before it delivers that peer's ``Init``, so a message handed over in the
``Init``'s cycle or later would wait in that queue and reach the master's new
copy after the ``InitAck``. The stage therefore drops its message in that cycle,
with its valid gated by the ``Init`` decode, and a ``LockReq`` dropped there is
counted as ``lockreq_drop``. A stale ``LockReq`` that got through this way left
the system master holding two requests for one requester.

In the copy
~~~~~~~~~~~

``pls_top`` builds ``pls_topology`` when ``GROUP_ENABLE`` is 1 and plain
wiring in its place otherwise. ``pls_topology`` holds the relay, the group
straps and the routing stage below. The straps are registered in every cycle
of reset and read live during reset, so the reset values that depend on them
see the straps of that reset. From them it derives these values:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - value
     - content
   * - this copy's master
     - The group master of its own group, which on a relay's copy is the copy
       itself. The intake, the stop controller and the executor follow it.
   * - system master
     - ``master_socket_i``. The arbiter, the sequencer, the regulator and the
       watchdogs of the recovery unit follow it.
   * - messenger's master
     - The system master on a group master, the group master elsewhere. The
       messenger answers this master's ``Init`` only once the executor is
       idle.
   * - ``relay_active``
     - This copy is a group master other than the system master.
   * - ``children``
     - The members of the system master's group and every group master.
   * - ``relays``
     - Every group master other than the system master, with sockets of both
       groups strapped.

The relay is the messenger's sixth producer port (``NUM_PRODUCERS`` is
``NumMsgProducers`` plus one) and sees every delivered message. The other units
share a copy of ``msg_rx`` from which an active relay's copy removes the
system master's entry, so they see only the relay's copies on the loopback. The
relay drives ``restart_links`` and ``hold_init_ack`` of the messenger and
reads the executor's ``access_idle``.

The units' message ports reach the messenger through a routing stage. A
destination bit of a socket that has no link of its own to this copy is moved
to that socket's group master, so the sequencer and the arbiter address a
relayed member as before and its message goes to the relay. The stage is plain
wiring with ``GROUP_ENABLE`` at 0. The relay's own port bypasses it.
Straps that put every socket in one group give the values of a copy without
groups, and the relay then stays idle.

The relay's event pulses have no counters in the register file yet.

Engineering notes
~~~~~~~~~~~~~~~~~

* The member queues are 5,856 flops at eight sockets. We kept them in flops
  because each is 1,464 bits, below the 4,096 bits at which ``pls_ram_1r1w``
  turns to macros, and a queue must be cleared in one cycle.
* ``pls_fifo`` takes one push per cycle and has no clear. The relay needs up to
  13 pushes per cycle into its acknowledgement queue and a clear on the
  master's ``Init``, so ``pls_group_queue`` is its own unit.
* The ``LockReq`` queue keeps 18 of the message's 61 bits, which saves 2,752
  flops at 64 entries.
* A queued broadcast is not merged with the same message at the heads of the
  other queues. The heads differ after a restart or a link that went down, and
  comparing them would put a 61-bit compare per slot on the send path. Only the
  broadcast that finds every queue empty goes out in one transfer.

Synthesis
~~~~~~~~~

``make synth DESIGN=pls_group`` synthesizes the relay alone at eight sockets
through ``pls_group_syn``, which flattens ``msg_tx``, with
``+define+PLS_MAX_SOCKETS=8`` passed to the flow. The figures below are of
commit ``b3d6b26``, with the port drive and load of the constraint file. The
run took 5 min 36 s of wall time and 334 s of processor time for synthesis on
the shared machine.

ABC in the flow's Yosys build aborted on an internal assertion
(``Aig_ManDupDfs`` in its choice computation) with two earlier netlists of
the relay, once with the speed script and once with the area script. Each of
those netlists mapped with the other script, and the current one maps with the
speed script as every other unit does. A change of the relay's logic can
bring the abort back, and the area script (``ABC_AREA=1``) is then the first
thing to try.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - cells, flops, area
     - 94,046, 10,653, 11,424 um²
   * - worst slack at 3,000 ps, slow corner
     - +802 ps, TNS 0
   * - worst slack by class
     - input to output +802 ps, input to register +907 ps, register to
       register +1,444 ps, register to output +2,132 ps

The worst paths start at the ``system_master`` strap, which selects the
master's entry of ``msg_rx``. They end at ``msg_tx.valid``, which the master's
``Init`` withdraws, and at the entries of the acknowledgement queue, whose 13
pushes are placed in one cycle.

Bound checker
~~~~~~~~~~~~~

``pls_group_chk`` is bound to ``pls_group`` and asserts:

* the send stage keeps valid and its flit until the messenger takes it, names
  one destination unless it sends a broadcast to members, and sends nothing
  while ``active`` is low;
* no member queue, the ``LockReq`` queue or the acknowledgement queue
  overflows;
* a ``LockReq`` is handed over only while ``send_credits`` and ``send_room``
  toward the system master are each at least 3, and no ``Fault`` first offered
  after the master's ``Init`` leaves while ``hold_init_ack`` is high;
* an answer leaves only as often as the checker's own count of the members'
  answers completed a collection of its type, and with the epoch the master
  opened last for that type;
* an answer leaves only after every ``Unlock`` that arrived before its
  collection completed;
* the answer that a member's replayed acknowledgement completes leaves only
  after the ``Fault`` of that replay, unless ``InitAck`` is owed or the replays
  of that cycle could reach the limit of 8.

Each assertion was made to fail once on a copy of the RTL with one line
broken, with a directed scenario outside the repository: the send stage loading
regardless of ready, ``active`` ignored, the own ``Init`` sent to every socket,
the member, ``LockReq`` and acknowledgement queues made 4 deep, the ``LockReq``
room lowered to 2, the ``Fault`` of a member's ``Init`` sent while owing
``InitAck``, a collection completed by one answer, the answer's epoch off by
one, and the member's ``Unlock`` not forwarded. The same scenarios pass on the
unbroken RTL. The credit assertion fails in the unit tests room, ack_first and
random on a copy that leaves the message in the send stage out of the credits.
The assertion on the ``Fault`` of a replayed acknowledgement fails in
replay_answer and replay_burst on a relay that builds the ``Fault`` from the
messenger's queued report.

Synthesis and timing
--------------------

We synthesize the default build of ``pls_top`` at four sockets with the stock
OpenROAD flow for ASAP7 (Yosys with the slang front end, no ABC in the coarse
steps) and time the netlist at the slow corner. ``make synth`` runs the flow in
``SYN_DIR``, outside the repository, and then ``make sta``, which prints the
cells, flops, area, macros, worst and total negative slack, the worst slack
from registers and inputs to registers and outputs, and the 20 worst paths. A missing or unreadable report fails it. ``DESIGN`` and ``PLS_FILES`` on
the make command line synthesize one unit alone from the same config and
constraint file. Interface ports without a type parameter stay ports of the
unit. The shells in ``syn/`` flatten only the valid/ready channels, whose flit
type is a parameter.

The constraint file has one 3,000 ps clock on ``clk``. Every input and output
port carries a maximum delay of 20% and a minimum delay of 2% of the period.
Every input is driven by ``BUFx2_ASAP7_75t_R``, the weakest buffer of the
library (it has no x1), and every output drives 4 fF. There are no false paths
or multicycle paths in it.

``make sta`` runs OpenSTA on the Yosys netlist with the slow-corner libraries
instead of going through the flow's loader. OpenSTA keeps a separate search
tag for every port with an input delay, and its run time grows faster than the
square of the number of such ports. A netlist of buffers took 7 s with 5,000
inputs, 55 s with 10,000 and 283 s with 20,000. ``pls_top`` has 77,848 input
bits, and the flow's timing step had not reported after 105 minutes. The
timing script therefore wraps the netlist (``syn/sta_ring.py``) so that every
data input is driven by a flop on a second clock, which rises 60 ps before the
20% budget, through the same ``BUFx2_ASAP7_75t_R`` that the constraint file
names as the driving cell. The launch flop's output switches at about 605 ps
and the buffer's at about 640 ps, so the reported input paths start slightly
later than the 600 ps budget. Outputs keep their 600 ps output delay and carry
the 4 fF load. The whole block (commit ``7e48b6d``) was timed in about one
minute after its ring was written.

Before placement the reset net has no buffers, so ``rst_n`` gets no launch
flop and ``make sta`` does not time its paths. The reset is still timed in
layout, because every flop must leave reset in the same cycle.

With ``PLS_RAM_MACROS`` defined, as the config does, ``pls_ram_1r1w`` places an
array over 4,096 bits in ``fakeregfile`` macros: the smallest shape that holds
the depth (32x46, 64x64 or 128x64), tiled across the width and banked past 128
rows. An instance with ``FORCE_MACRO`` set goes to the macros at any size, which
the register file's tallies use. The macros hold their read data while the read
enable is low, which the FIFO's read-ahead head relies on. Simulation models of
the three shapes are in ``syn/models``. They share one parameterised body
(``pls_regfile_model``) and behave as the wrapper's behavioural array does.

Results
~~~~~~~

The ``pls_top`` netlist is of commit ``7e48b6d``, whose RTL is that of main,
with the port drive and load of the constraint file. Synthesis and timing of
the whole block took 22 minutes.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - value
     - measured by
   * - ``pls_top``: cells, flops, area incl. macros
     - 585,390, 80,816, 92,858 um²
     - ``make synth``
   * - ``pls_top``: macros
     - 65 ``fakeregfile_32x46``, 50 ``fakeregfile_64x64``
     - ``make synth``
   * - ``pls_top``: worst and total negative slack
     - +224 ps, 0 ps
     - ``make sta``

The worst paths start at the root ports' input flits. The worst runs from a
non-posted flit (``rp_in_np_i``) into the root-port shim's stamp mark
(``mark_q``), then from a completion flit (``rp_in_cpl_i``) to its ready
(``rp_in_cpl_ready_o``). The shim extends the completion's stamp
against ``mark_q`` and compares it with the held and in-flight posted writes
before it raises ready, so that path spends both port budgets in one cycle.
The worst slack of each class of path, as ``make sta`` prints it:

.. list-table::
   :header-rows: 1
   :widths: 70 20

   * - paths
     - worst slack
   * - input port to register (``rp_in_np_i`` to the root-port shim's
       ``mark_q``)
     - +224 ps
   * - input port to output port (``rp_in_cpl_i`` to ``rp_in_cpl_ready_o``)
     - +242 ps
   * - register to output port (the root-port shim's ``posted_order_q`` to
       ``rp_in_cpl_ready_o``)
     - +832 ps
   * - register to register (the quiesced-cycle tally's ``update_tenant_q`` in
       the register file to the regulator's ``forward_level_q``)
     - +712 ps

The regulator's charge read addresses its level and flag tables straight from
the sequencer's tenure tenant flops. We timed its paths in the netlist of
commit ``4200e8c``
with OpenSTA (the ring of ``make sta``, with ``report_checks -to`` and
``-from`` the regulator's 1,352 flops and 20 macros). The worst path into a
regulator flop runs from ``tenure_tenant_q`` to ``level_positive_q`` with
+968 ps, the worst into a regulator macro from ``tenure_tenant_q`` to a level
macro's write data with +1,045 ps, and the worst out of a regulator macro ends
at ``level_positive_q`` with +1,160 ps, so the path needs no register of its
own.

Units synthesized alone, each behind its shell and with the same port
budgets:

.. list-table::
   :header-rows: 1
   :widths: 26 14 10 16 16 18

   * - unit (shell)
     - cells
     - flops
     - area incl. macros
     - worst slack
     - register to register
   * - ``pls_ioshim`` (``pls_ioshim_syn``)
     - 40,487
     - 6,169
     - 6,566 um², of which 1,154 in 14 macros
     - +546 ps
     - +1,061 ps
   * - ``pls_cshim`` (``pls_cshim_syn``)
     - 5,650
     - 155
     - 480 um²
     - +1,438 ps
     - +2,330 ps
   * - ``pls_intake`` (``pls_intake_syn``)
     - 19,634
     - 3,206
     - 3,502 um², of which 742 in 9 macros
     - +1,560 ps
     - +2,051 ps
   * - ``pls_xmsg`` (``pls_xmsg_syn``)
     - 35,469
     - 4,790
     - 4,544 um²
     - +744 ps
     - +1,290 ps
   * - ``pls_arb`` (``pls_arb_syn``)
     - 22,783
     - 2,762
     - 2,970 um²
     - +1,722 ps
     - +1,903 ps
   * - ``pls_quiesce`` (``pls_quiesce_syn``)
     - 2,766
     - 436
     - 376 um²
     - +1,261 ps
     - +2,335 ps
   * - ``pls_ras`` (none)
     - 5,049
     - 700
     - 700 um²
     - +1,113 ps
     - +2,200 ps
   * - ``pls_rmw`` (``pls_rmw_syn``)
     - 18,894
     - 1,696
     - 2,244 um²
     - +1,357 ps
     - +2,098 ps
   * - ``pls_reg`` (``pls_reg_syn``)
     - 12,638
     - 1,352
     - 6,148 um², of which 4,586 in 20 macros
     - +1,488 ps
     - +1,488 ps
   * - ``pls_csr`` (``pls_csr_syn``)
     - 15,807
     - 2,390
     - 4,458 um², of which 2,293 in 10 macros
     - +1,466 ps
     - +1,932 ps
   * - ``pls_far`` (``pls_far_syn``)
     - 59,265
     - 9,146
     - 9,328 um²
     - +1,690 ps
     - +1,984 ps
   * - ``pls_arb`` at eight sockets (``pls_arb8_syn``)
     - 50,303
     - 6,498
     - 6,664 um²
     - +1,688 ps
     - +1,688 ps
   * - ``pls_xmsg`` at eight sockets, four links (``pls_xmsg8_syn``)
     - 36,879
     - 5,384
     - 4,923 um²
     - +675 ps
     - +1,255 ps

Each unit was synthesized with ``make synth DESIGN=<shell> PLS_FILES=$PWD/syn/<shell>.f``
(``make synth DESIGN=pls_ras`` for the recovery unit, which needs no shell),
which also prints the register-to-register figure. The eight-socket shells are
built with ``make synth DESIGN=pls_arb8`` and ``DESIGN=pls_xmsg8``, which add
``PLS_MAX_SOCKETS=8``. The eight-socket messenger is built with its four
strapped link ports and six producers, the relay being the sixth as in
``pls_top`` with groups. Its link-port straps, ``restart_links`` and
``hold_init_ack`` are ports of the shell and carry the port budget. The
eight-socket arbiter's worst path is register to register, from
``deny_next_q`` through the ``Deny`` scan and the tenant mux over 128 slots
into the ``Deny`` flit. Its worst input path (+1,723 ps) runs from the tenant
of a ``LockReq`` from socket 7 (``msg_rx.msg``) through the deny lookup into
the age pairs (``older_q``) of bank 1. The eight-socket messenger's worst path
runs from ``socket_id`` into the send queue of link port 3, and its worst
register-to-register path from ``queue_count`` of link port 1 into the same
queue. Trimming the root-port shim's queues removed no
synthesized flop (6,135 before and after), because Yosys had already removed
the flops of the constant fields. The worst port paths of the intake and the
messenger start at the straps. The stop controller's runs from the
``master_socket`` strap to the arbiter's ``take``. The register file's
worst path runs from a far-atomics response status (``far_rsp_status``) through
the status decode to its 32-bit event counter, and its worst
register-to-register path from the denied tally's update stage through the
forward compare and the 32-bit sum to the forwarded sum (``last_sum_q``). It
has no path from an input port to an output port. Its figures are of the RTL
with the tallies in ten ``fakeregfile_64x64`` macros. A unit
alone can map faster than inside the whole block. The executor's ALU path
(``operand_q`` to ``new_q``) keeps +1,147 ps in ``pls_top`` and +2,078 ps
alone, where it is the unit's worst register-to-register path. The recovery
unit's worst path runs from the sequencer's phase (``watch.phase``) through the
phase limit select and the elapsed-time compare to ``watch.abort_cause``, so it
spends both port budgets in one cycle. The root-port shim's worst path runs
from a posted flit input (``rp_in_p_flit``) to the entry count of the hold
buffer.

The root-port shim, stop controller, recovery, intake, executor and register
file rows were taken again on the RTL of commit ``4dc0e46``, after the changes
to the root-port target's count widths, the stop controller's local half, the
recovery unit and the event interface it shares with the register file, the
register file's error log, the intake front and the executor split. The
regulator's row is of commit ``ca5680e`` and the eight-socket rows of commit
``21c5286``. The stop controller and recovery rows were taken once more on
the RTL of commit ``a127528``, which has the restart rules of the master,
and the recovery row again on commit ``fed8799``, with the local watchdog's
init phase bound. The messenger, executor, register file, stop controller and
recovery rows are of the synthesis step of their layouts (commits ``4b1995e``,
``d6915b5``, ``42852ec`` and ``7e48b6d``), timed by ``make sta`` with ``SYN_DIR`` set to the layout's
folder, and are the only rows taken with the port drive and load of the
constraint file. The cluster shim, arbiter and far-atomics rows are of earlier
RTL, and the intake's of the RTL before the restart rules.

The far-atomics engine alone keeps more than half the period as slack on its
internal paths, so the engine has no extra pipeline stage:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - path
     - slack
   * - arrival register to ``hs_far_req`` ready (600 ps output delay)
     - +1,690 ps
   * - arrival line through the step tag compare and the forward select to the payload read enable
     - +1,984 ps
   * - ALU stage register through ``pls_alu`` to the merge stage
     - +2,010 ps
   * - ``hs_far_rsp`` ready to the response register
     - +2,010 ps

The 65 ``fakeregfile_32x46`` macros are the four root-port hold buffers
(16 x 629 bits, 14 macros each) and the intake payload (16 x 378 bits, 9
macros). Most flops sit in the root-port shims (about 6,100 each, mostly flit
FIFOs) and the cluster shims (about 150 each).

Layout
~~~~~~

``make pnr DESIGN=pls_<unit>`` lays out one unit with the stock flow for ASAP7,
driven by ``syn/config.mk`` and the same constraint file as synthesis. It uses
the unit's shell in ``syn/`` where there is one and runs in ``PNR_DIR``
(``../pnr_runs`` by default), outside the repository, on 4 cores. The flow runs
through floorplan, placement, clock tree, routing and the final report, and
``make pnr_report`` then summarises the routed unit (``scripts/pnr_report.py``).

The shells flatten the channels, so a unit can have thousands of port bits.
After synthesis ``syn/pnr_die.py`` reads
the port bits and the cell area from the synthesis statistics and picks a
square die whose side is the larger of:

- the side that holds the cells at 40% utilisation, plus a core margin of
  2.16 um (eight rows) on each edge,
- the side whose perimeter holds every port bit at one pin on every second M4
  or M5 track (0.048 um pitch), with 15% spare for the corners.

Every pin has a free track beside it, also where the pins set the die, so the
router can jog beside each pin. Pins on every track left the router no room at
the regulator's ``clk`` pin, and overflowed the die's edges of the root-port
shim in global routing and of the intake in global placement. The layouts
before commit ``40e2994`` put the pins on every track where the ports set the
die, among them the cluster shim and the messenger. The port bits of the
shells, counted by Yosys after elaboration (``stat``), are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20

   * - unit
     - port bits
   * - ``pls_intake``
     - 19,672
   * - ``pls_cshim``
     - 8,134
   * - ``pls_ioshim``
     - 7,388
   * - ``pls_rmw``
     - 3,332
   * - ``pls_far``
     - 2,306
   * - ``pls_xmsg``
     - 1,427
   * - ``pls_csr``
     - 1,056
   * - ``pls_quiesce``
     - 871
   * - ``pls_ras``
     - 781
   * - ``pls_arb``
     - 458
   * - ``pls_reg``
     - 356

The cluster shim has 8,134 port bits and 480 um² of cells, so its die, with a
pin on every track, is 112.32 um square at about 4% utilisation.

The constraint file is the one described above: one 3,000 ps clock, and on
every input and output a maximum delay of 20% and a minimum delay of 2% of the
period. In layout the clock is propagated after clock tree synthesis and the
reset is timed as a data input. The flow's final report gives the worst slack
over both corners, so ``make pnr_report`` times the routed design again with
its extracted parasitics (``syn/pnr_corners.tcl``) and reports setup at the
slow corner (WC) and hold at the fast corner (BC). A missing report or section
fails the summary.

Detailed routing stops after 16 of its 64 iterations. The cluster shim was
routed with the full 64: its last two violations stayed from the 4th to the
18th iteration and were cleared in the 19th, and each group of five of those
iterations took about 4 minutes on the shared machine. Violations left by the
limit are in the summary's DRC column.

``make pnr_gate`` (``scripts/pnr_gate_x.py``) simulates the routed netlist in
Icarus with the ASAP7 cell models. Every flop starts unknown. Reset is held for
5 cycles and released for 4, and every one-bit output and every output whose
name contains valid, ready, ack, stop, flush, grant, eligible, deny, irq, done,
busy or error must be known in reset and after it. A wide output that a
one-bit output qualifies, named after it with ``_valid`` (``exec.done`` and
``exec.done_valid``) or after its stem (``events.error_entry`` and
``events.error_valid``), is a payload and is not checked, and the check lists
every output it leaves out this way. The qualifying bit is checked. The check runs once with
every input at 0 and once at 1, because inputs at 0 can mask an unknown flop
behind an AND gate. It also counts the checked outputs that are unknown before
the first clock edge with reset not yet asserted, which shows that the check
can see an unknown state.

An output that the simulation leaves unknown in or after reset is then proved
independent of the initial state, because the cell models give X in places
where the cell function does not (see the messenger below). The proof runs in
Yosys and ABC on the cell functions read from the ASAP7 liberty files. Two
copies of the routed netlist start from independent, arbitrary values on every
flop and are driven by the same free inputs (any value in every cycle, not
only 0 and 1). Reset is held for the same 5 cycles as in the simulation, and
the output must be equal in both copies in the cycle the simulation samples in
reset and in each of the 8 cycles after it. Reset is free in the sampled cycle,
so the proof covers both the reset sample and the release. We prove it in two
steps:

- The 5 reset cycles of one copy are unrolled and swept with SAT, which finds
  every flop that holds the same constant for every initial state and every
  input.
- The two copies then start from that reset state, with those flops at their
  constants and every other flop free in each copy, and a bounded model check
  compares the output over 9 cycles. The reset state contains every state that
  reset can reach, so a pass holds from power-up.

A difference found from the reset state is checked again from power-up,
through the 5 reset cycles, and the check then prints the differing initial
flop values of the counterexample. The bound of 8 cycles is twice the
simulation's window after reset. The messenger's proofs take up to 3 minutes
per output at 8 cycles and grow steeply beyond it. The register-file macros
are modelled by ``syn/models`` with every entry and the read register free in
each copy. Every output ends in one of these states:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - outcome
     - meaning
   * - known in simulation
     - known in reset and after it with inputs at 0 and at 1, and no proof runs
   * - known after reset by proof
     - unknown in simulation, and equal in both copies for the 8 cycles
   * - failed
     - a difference, a proof that did not finish within an hour, a missing
       tool or a crash

The check passes only when no output failed. ``--prove-all`` proves every
checked output, including those known in simulation.

The messenger (``pls_xmsg``) fails the simulation although all of its
control state is reset. Its 4 checked outputs are all unknown before reset,
and the ones below stay unknown in reset and after it (``link_tx_valid`` is
known). The synthesized netlist (``1_2_yosys.v``) fails in the same way as the routed one.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - output
     - inputs at 0
     - inputs at 1
     - traced to
   * - ``msg_tx_ready``
     - unknown
     - unknown
     - ``rr_q[1]``
   * - ``msg_rx.valid``
     - known
     - unknown
     - ``rr_q[1]`` through ``loop_valid_q``
   * - ``linkstat.replay_valid``
     - unknown
     - unknown
     - ``report_rr_q[1]`` through ``replay_valid_q``

``rr_q`` is the producer arbiter's round-robin pointer and ``report_rr_q`` the
replay report arbiter's. Synthesis merges the synchronous reset of bit 1 of
each into the pointer's next-state logic, ahead of a gate that combines the bit
with its own complement. In the report arbiter an OA21x2 gets
``report_rr_q[1]`` on A1, 0 on A2 and the complement of that bit (ORed with a
term that reset clears) on B. Its output is 0 for either value of the bit, but
the cell model gives X when the bit is X. The flop's input therefore stays
unknown while reset is asserted, and the X holds itself. In the producer
arbiter an AND2x2 takes two terms of ``rr_q[1]``, one of them 1 only when the
bit is 0 and the other 1 only when it is 1. A real flop holds 0 or 1 and takes
0 at the first reset edge.

We confirmed this on both netlists of the run:

- With ``rr_q[1]`` and ``report_rr_q[1]`` forced to 0 across one reset edge and
  nothing else changed, the testbench written by ``make pnr_gate`` finds every
  checked output known in and after reset, with inputs at 0 and at 1.
- A bounded proof in Yosys (``sat -seq 11``) on a miter of the netlist with a
  copy of itself, each copy starting from its own free state and both driven by
  the same free inputs, finds no difference on the checked outputs or on
  ``linkstat.link_up``. Reset is asserted in the first 5 cycles, free in the
  6th and released in the last 5, and the outputs are compared from the 6th
  cycle on. With ``linkstat.replay_type``, which is not reset, added to the
  miter the proof fails, so it can see a missing reset.

The unknown outputs are therefore X pessimism of the cell models and not a
missing reset. The RTL is unchanged. We did not add a waiver by flop name,
because it would also hide a real missing reset on the same flops. The check
now settles such outputs with the proof described above, and the messenger's
three outputs are known after reset by proof.

Layout results
~~~~~~~~~~~~~~

Setup is at the slow corner and hold at the fast corner, after routing, with
parasitics extracted from the routed design. Power is the slow-corner total at
the tool's default switching activity. Cells exclude tap and filler cells.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 10 12 8 8 8 8 6 10

   * - unit
     - setup WNS
     - setup TNS
     - hold WNS
     - core area
     - util.
     - cells
     - flops
     - macros
     - DRC
     - power
   * - ``pls_cshim``
     - +1,057 ps
     - 0 ps
     - +28 ps
     - 11,664 um²
     - 2.3%
     - 1,934
     - 155
     - 0
     - 0
     - 0.179 mW
   * - ``pls_quiesce``
     - +1,122.9 ps
     - 0 ps
     - +45.1 ps
     - 947 um²
     - 44.6%
     - 3,238
     - 436
     - 0
     - 0
     - 0.309 mW
   * - ``pls_ras``
     - +942.6 ps
     - 0 ps
     - +48.4 ps
     - 1,751 um²
     - 43.8%
     - 5,640
     - 700
     - 0
     - 0
     - 0.657 mW
   * - ``pls_rmw``
     - +1,053.9 ps
     - 0 ps
     - +50.3 ps
     - 8,230 um²
     - 28.5%
     - 19,065
     - 1,696
     - 0
     - 0
     - 4.34 mW
   * - ``pls_xmsg``
     - +54.7 ps
     - 0 ps
     - +49.1 ps
     - 11,374 um²
     - 41.5%
     - 35,186
     - 4,790
     - 0
     - 0
     - 10.3 mW
   * - ``pls_arb``
     - +1,209 ps
     - 0 ps
     - +30 ps
     - 7,465 um²
     - 41.0%
     - 22,304
     - 2,762
     - 0
     - 0
     - 2.020 mW
   * - ``pls_reg``
     - +871 ps
     - 0 ps
     - +13 ps
     - 15,426 um²
     - 42.3%
     - 15,670
     - 1,352
     - 20
     - 0
     - 40.1 mW
   * - ``pls_csr``
     - +866.9 ps
     - 0 ps
     - +19.1 ps
     - 11,145 um²
     - 42.4%
     - 17,554
     - 2,390
     - 10
     - 0
     - 21.1 mW

Each row was measured with ``make pnr DESIGN=pls_<unit>``, which ends in
``make pnr_report``. The cluster shim took 87 minutes, 67 of them in detailed
routing, because its 8,134 pins spread its wires over the die (201 mm of wire
for 1,934 cells). Its peak was 9.4 GB. Synthesis counts 5,650 cells because
4,378 of them are buffers between ports, which the floorplan step removes. Its
worst hold slack over both corners is +19 ps, at the slow corner. The stop
controller took 20 minutes on a 32.13 um die and was routed without violations
by the 3rd iteration. Its worst hold slack over both corners is +9 ps, also at
the slow corner. The arbiter took 2 hours 59 minutes and 20,093 s of processor
time on a machine shared with other runs, with a peak of 12.0 GB. Detailed
routing took 2 hours 7 minutes of it and went from 10,953 violations after its
first pass to none. The regulator took 2 hours 11 minutes with 8 threads, 1
hour 49 minutes of them in detailed routing. Its violations fell from 4,322
after the first pass to one by the 6th iteration, a metal spacing on M5 between
the ``clk`` pin and the ``write_data[0]`` pin on the next track, which stayed
to the 16th (+1,069 ps setup and +12 ps hold slack). Pins on every track leave
the router no room to jog beside a pin. The second attempt (commit ``0443b19``,
the same regulator RTL) put the pins on every second track, which leaves a free
track beside each, and took 21 minutes with 6 threads, 13 of them in detailed
routing, with a peak of 8.5 GB. Its violations fell from 4,259 after the first
pass to none by the 7th iteration, and the table gives its row. Its worst setup
slack over both corners is at the slow corner and its worst hold slack, +12 ps,
at the fast one. The 20 macros take 38.5 mW of its 40.0 mW in the platform's
placeholder register-file models, so that figure says little about a real
array. Its reset check passed after both attempts.

The executor (commit ``d6915b5``), the register file (``42852ec``), the
messenger (``4b1995e``), the stop controller and the recovery unit (both
``7e48b6d``) were laid out again on the RTL with the restart rules, the
link-loss decision at delivery and the link-state changes, and with the port
drive and load of the constraint file, each with 4 threads and its pins on
every second track. The stop controller took 4 minutes and the recovery unit
7, each with a peak under 4 GB. The executor took 32 minutes, 23 of them in detailed
routing, with a peak of 7.8 GB. The register file took 24 minutes, 16 of them
in detailed routing, with a peak of 7.5 GB, and its 10 macros take most of its
21.1 mW. The messenger took 43 minutes, 26 of them in detailed routing, with a
peak of 11.6 GB. Its worst setup path, +54.7 ps at the slow corner, starts at
the ``socket_id`` strap, which is timed as a data input with its 600 ps of
external delay and the ``BUFx2`` drive, and ends in a replay-buffer entry of a
link's ``pls_xmsg_tx``. All five routed without violations and pass
``make pnr_gate``. The recovery unit was laid out again on commit ``4200e8c``, after the
tail floor changed it, in 15 minutes with 6 threads, 7 of them in detailed
routing, with a peak of 3.2 GB and with the pins on every second track. Its
worst hold slack over both corners is +9 ps, at the slow corner. The earlier
recovery row (+745 ps setup, 4,802 cells) was of an older RTL. The stop
controller was laid out again on commit ``0443b19``, because its RTL had
changed since its first layout (+1,263 ps setup, 2,652 cells), in 4 minutes
with 4 threads.

The root-port shim was attempted twice and has no layout. The first attempt
(commit ``0443b19``, 6 threads, a 132.57 um die set by its 7,388 port bits
with pins on every track) stopped in clock tree synthesis. Hold repair found
5,656 endpoints with hold violations, the worst -288 ps at ``wdata_in`` of the
hold buffer's ``fakeregfile_32x46`` macros, and stopped at the flow's buffer
limit after inserting 9,136 buffers. Every one of those endpoints was reached
from an input port. The port delays were then taken from the ideal clock edge,
while the macros' clock arrived 224 to 386 ps later through the tree, so an
input written straight into a macro needed the whole tree latency as hold
delay. The far flop of a port sits on the same tree, so ``constraint.sdc`` now
takes the port delays from the clock's arrival at one of the unit's flops once
the clock is propagated. On the first attempt's placement that left 234 hold
endpoints, the worst at -15 ps, and +143 ps of setup slack.

The second attempt (commit ``4896679``, the same RTL, 6 threads, 26 minutes)
passed clock tree synthesis with 345 hold buffers (+139 ps setup and +0.03 ps
hold slack after it) and stopped in global routing with 633 overflowing edges (379 on M6, 172 on M4, 65 on M2). The
overflow lies along the die's edges, a few microns inside the pins, among the
port nets. Pins on every track of a die that the ports set leave too few
tracks for the port nets to turn inward. A larger die with pins on every
second track was not tried.

The far-atomics engine (commit ``3f10338``, 2,306 port bits, a 157.14 um die
with pins on every second track) placed, passed clock tree synthesis with
1,353 hold buffers and routed globally without overflow, with +1,034 ps setup
and +0.5 ps hold slack and 60,309 cells after global routing. Its detailed
routing did not end. With 6 threads the router reached 20.9 GB in its first
repair iteration and was killed by the machine's memory. Continued from the
global route with 2 threads, it held near 19 GB, took 32 minutes for the first
pass (15,907 violations) and was stopped in the first repair iteration.

The stop controller's worst hold slack over both corners is +8 ps, at the
slow corner, and its reset check passes with 62 checked outputs (41 unknown
before reset).

The reset check (``make pnr_gate``) finds every checked output known in and
after reset, with inputs at 0 and at 1: 19 outputs of the cluster shim (1 and
7 of them unknown before reset), 64 of the stop controller (42 unknown
before reset), 5 of the arbiter (all 5 unknown before reset), 2 of the
regulator and 4 of the register file (all unknown before reset).

On the messenger three outputs stay unknown in simulation, the X pessimism
described above, and the proof finds each of them independent of the initial
state for 8 cycles after reset, so the check passes. It passes on the recovery unit (6 checked outputs, 4 and 5 of
them unknown before reset with inputs at 0 and 1) and the executor (13 checked
outputs, 11 unknown before reset). Before the payload rule both failed, on the
error log's payload ``events.error_entry`` and on the executor's result
``exec.done``, each written only with its valid bit and not reset.

The regulator and the register file were too large to lay out with their
per-tenant tables in flops (91,972 and 106,720 cells). The regulator now keeps
its rates, depths and levels in 20 ``fakeregfile_64x64`` macros, as described
under Regulator, and the register file places its tally copies in
``fakeregfile_64x64`` macros through the wrapper's ``FORCE_MACRO`` parameter
(its ``written_q`` flags and the forward of the last sum stay in flops). Alone
they synthesize to 12,638 and 15,793 cells (the unit table above), so both fit
the machine.

The whole ``pls_top`` is synthesized and timed but not laid out. At 585,390
cells it is about ten times the largest unit that fits the machine, and its
77,848 input ports kept the flow's timing step running for hours.
