Pereira-SLU port-level specification
====================================

Pereira-SLU is the global bus-lock and far-atomics unit of a four-socket server
fabric. Every socket carries one identical copy (``pls_top``). The copies talk to
each other only through lock messages on credited links, and one of them, chosen
by a strap, is the lock master. This document says what is seen at the ports of
one copy and of a system of copies, fully enough to write a reference model and
tests from it. The names of flits, fields and enumerations are those of the
package ``pls_pkg``.

System and clocking
-------------------

Each copy runs on one fabric clock (333 MHz) with one synchronous active-low
reset, ``rst_n``. APB runs on the same clock. A system has ``NUM_SOCKETS`` copies
(2 to 4). Each copy has two static straps: ``socket_id_i`` and
``master_socket_i``. Every copy of a system must see the same master.

Agents of one socket are numbered as follows. A *node* (``node_t``) is a socket
number and one of these agent numbers, and it names every source and destination
on the fabric.

========= ================================================
agent     meaning
========= ================================================
0 to 15   core clusters, one lock requester each
16 to 19  root ports
20 to 23  home slices
24        locked-operation executor (``pls_rmw``)
25 to 28  far-atomics engines at home slices 0 to 3
========= ================================================

A *requester* is ``{socket, cluster}`` (6 bits, 64 in a four-socket system).
A tenant is a 6-bit number carried in every locked request.

Parameters
----------

============== ======= ===========================================================
parameter      default meaning
============== ======= ===========================================================
NUM_SOCKETS    4       Sockets in the system, 2 to 4. Sizes the link ports.
FAR_ENABLE     1       Far-atomics engine present. With 0 every far atomic is
                       answered ``RspUnsupported`` and memory is not touched.
REG_ENABLE     1       Tenant regulator present. With 0 every tenant is always
                       eligible and no request is denied.
GROUP_ENABLE   0       Two-level lock master (see Eight sockets). With 0 the
                       group straps are ignored and the copy is the one-level
                       design.
============== ======= ===========================================================

Ports
-----

Every channel is a valid/ready pair with one flit. A transfer happens in a cycle
where both are high. A source must hold valid and keep the flit stable until the
transfer. A channel ``X`` has the ports ``X_valid``, ``X_ready`` and ``X``, and
each port name ends in ``_i`` for an input or ``_o`` for an output (for example
``cl_req_valid_i``, ``cl_req_ready_o`` and ``cl_req_i``). The rest of this
document names channel signals without that suffix. Replicated ports are packed
arrays indexed by cluster, root port, home slice or peer socket, with the number
of entries given in the count column.

.. list-table:: Ports of ``pls_top``
   :header-rows: 1
   :widths: 24 8 10 14 44

   * - port group
     - dir
     - count
     - flit
     - use
   * - ``clk``, ``rst_n``
     - in
     - 1
     - level
     - Fabric clock and its synchronous active-low reset.
   * - ``socket_id_i``, ``master_socket_i``
     - in
     - 1
     - ``socket_t``
     - Straps with the socket number of this copy and of the lock master.
   * - ``socket_group_i``, ``group_master_i``, ``link_peer_i``
     - in
     - 1
     - ``group_map_t``, ``group_masters_t``, ``link_peers_t``
     - Group straps (see Eight sockets), read only with ``GROUP_ENABLE``.
       ``link_peer_i`` is read only above four sockets.
   * - ``cl_req``
     - in
     - 16
     - ``fab_req_t``
     - New requests of each cluster, locked requests included.
   * - ``cl_wb``
     - in
     - 16
     - ``fab_req_t``
     - Writebacks (``OpWriteBack``) and clean evictions (``OpEvict``).
   * - ``cl_snprsp``
     - in
     - 16
     - ``fab_rsp_t``
     - Snoop responses without data.
   * - ``cl_dout``
     - in
     - 16
     - ``fab_data_t``
     - Snoop responses with a dirty line (kind ``DataSnoop``).
   * - ``cl_snp``
     - out
     - 16
     - ``fab_snp_t``
     - Snoops to the cluster.
   * - ``cl_rsp``
     - out
     - 16
     - ``fab_rsp_t``
     - Completions to the cluster, including locked-request responses.
   * - ``cl_din``
     - out
     - 16
     - ``fab_data_t``
     - Read data to the cluster.
   * - ``fc_*``
     - mirror
     - 16
     - as ``cl_*``
     - The fabric side of each cluster port. ``fc_req``, ``fc_wb``,
       ``fc_snprsp`` and ``fc_dout`` are outputs, and ``fc_snp``, ``fc_rsp``
       and ``fc_din`` are inputs.
   * - ``rp_in_p``, ``rp_in_np``, ``rp_in_cpl``
     - in
     - 4
     - ``pcie_tlp_t``
     - Inbound posted writes (DMA writes), non-posted requests (DMA reads) and
       completions (of MMIO reads) from each root port.
   * - ``rp_out_p``, ``rp_out_np``, ``rp_out_cpl``
     - out
     - 4
     - ``pcie_tlp_t``
     - Outbound MMIO writes, MMIO reads and DMA read completions.
   * - ``fr_req``
     - out
     - 4
     - ``fab_req_t``
     - DMA requests of each root port into the fabric.
   * - ``fr_rsp``, ``fr_din``
     - in
     - 4
     - ``fab_rsp_t``, ``fab_data_t``
     - Completions of those DMA requests.
   * - ``fr_tgt``
     - in
     - 4
     - ``fab_req_t``
     - MMIO requests from the fabric to each root port.
   * - ``fr_tgt_rsp``, ``fr_tgt_data``
     - out
     - 4
     - ``fab_rsp_t``, ``fab_data_t``
     - Completions of MMIO writes and reads.
   * - ``hs_far_req``, ``hs_far_rsp``
     - in, out
     - 4
     - ``fab_req_t``, ``fab_rsp_t``
     - Far atomics delivered by each home slice, and their results.
   * - ``hs_far_rd``, ``hs_far_rdata``
     - out, in
     - 4
     - ``far_rd_t``, ``far_rdata_t``
     - Line reads of the far-atomics engine and their data.
   * - ``hs_far_wb``
     - out
     - 4
     - ``far_wb_t``
     - Line write-backs of the far-atomics engine.
   * - ``hs_line_wanted``
     - in
     - 4
     - ``line_addr_t``
     - Valid only (``hs_line_wanted_valid_i`` and ``hs_line_wanted_i``, no
       ready). The home has another access waiting for a line that the engine
       holds.
   * - ``hs_stop_o``, ``hs_stop_ack_i``
     - out, in
     - 4
     - level
     - Stop handshake of each home slice.
   * - ``rmw_req``, ``rmw_rsp``, ``rmw_din``
     - out, in, in
     - 1
     - ``fab_req_t``, ``fab_rsp_t``, ``fab_data_t``
     - Fabric requester port of the locked-operation executor.
   * - ``link_tx``, ``link_rx``
     - out, in
     - ``NUM_SOCKETS``, 4 above four sockets
     - ``link_flit_t``
     - One link per peer socket, valid only (no ready), indexed by the peer's
       socket number. The ports are ``link_tx_valid_o``, ``link_tx_flit_o``,
       ``link_rx_valid_i`` and ``link_rx_flit_i``. The entry of the own socket
       is unused (``link_tx_valid`` and ``link_tx_flit`` low, ``link_rx``
       ignored).
   * - APB4
     - slave
     - 1
     - 32-bit
     - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i`` (12 bits),
       ``pwdata_i``, ``pstrb_i`` (4 bits), ``pprot_i`` (3 bits), ``prdata_o``,
       ``pready_o`` and ``pslverr_o``.
   * - ``irq_o``
     - out
     - 1
     - level
     - Interrupt.

Fabric channels
---------------

Addresses are 52-bit physical and lines are 64 bytes. A request names its source
node and a 6-bit tag, and every request ends with exactly one completion: a
``fab_rsp_t`` whose ``dst`` and ``tag`` match, or for a read one ``fab_data_t`` of
kind ``DataRead``. A completion carries in ``src`` the node that completed
the request. A requester never has two requests outstanding with one tag.
A cluster uses one tag space across its request and writeback channels.

A write carries its line in the request (``data`` and ``byte_en``), so there is
no separate write-data flit and a request that is held back never leaves stray
data in the fabric. A request with ``poison`` set writes a poisoned line.

================= ==== ======================================================================
opcode            code meaning
================= ==== ======================================================================
OpReadShared      0    Cacheable read of a whole line, shared copy.
OpReadUnique      1    Cacheable read of a whole line for ownership.
OpReadNoSnoop     2    Uncacheable or MMIO read of the enabled bytes. With no byte enabled
                       it is a zero-length read: it completes in order behind earlier
                       accesses to the device and has no effect on the target.
OpWriteNoSnoop    3    Uncacheable or MMIO write of the enabled bytes. An MMIO write is
                       posted and completes once the root port has sent it.
OpWriteUnique     4    Coherent write of the enabled bytes.
OpWriteBack       5    Dirty full-line eviction (writeback channel only).
OpEvict           6    Clean eviction (writeback channel only).
OpAtomic          7    Far atomic (``amo``, ``size``, ``operand``, ``compare``), executed
                       at the home slice and completed by a response with ``result``.
OpLocked          8    Locked read-modify-write. Diverted to the lock intake and
                       completed by one response with ``result``.
================= ==== ======================================================================

Snoops go from a home to a cluster on ``fc_snp``/``cl_snp`` and are answered by
exactly one flit: a ``fab_rsp_t`` on the snoop-response channel, or a
``fab_data_t`` of kind ``DataSnoop`` carrying the dirty line. A home never waits
for a cluster's writeback to answer a snoop. A cluster that has a writeback of the
snooped line waiting at its blocked port answers the snoop with that line's data
and gives up ownership, and the home discards a writeback from a node that no
longer owns the line. This keeps a locked operation from waiting on a writeback
that cannot move until ``Resume``, and keeps that writeback from overwriting the
lock's result after ``Resume``.

A home slice stops only traffic that it starts on its own (scrubs and similar).
Back-invalidations that an accepted request needs always proceed, so a home
slice completes every request that reaches it, stopped or not.

``hs_stop_o`` is a level, high through reset and from the stop until
``Resume``. A slice raises ``hs_stop_ack_i`` once its own traffic has stopped
and holds it until ``hs_stop_o`` falls. An acknowledgement counts from the
second cycle of stop, and the socket acknowledges when every agent's
acknowledgement is high in the same cycle.

Response status
---------------

=============== ==== =====================================================================
status          code meaning
=============== ==== =====================================================================
RspOk           0    Done. ``result`` holds the old value of an atomic or locked
                     operation, right-aligned, with the bits above its size zero.
RspError        1    The request is not valid, or is a cacheable locked request inside
                     one line (not a bus lock), or an MMIO access of the locked
                     operation timed out, or the fabric answers an MMIO request that
                     a reset of its target copy dropped.
RspFaultTrap    2    The tenant's policy traps this class of locked request. Nothing
                     left the socket.
RspFaultAbort   3    The lock was aborted before its write. Memory is unchanged.
RspFaultPoison  4    The locked read returned poisoned data (nothing was written), or an
                     abort cut a split lock between its two writes (the cacheable lines
                     of the pair are poisoned).
RspFaultDeny    5    The tenant's budget is exhausted and the tenant is in deny mode.
RspUnsupported  6    Far atomic in a build without the far-atomics engine, or an
                     operation and size that the engine does not support.
=============== ==== =====================================================================

Cluster ports
-------------

Every cluster channel passes between ``cl_*`` and ``fc_*`` unchanged, except that
locked requests (``OpLocked``) are taken by the lock intake and never reach
``fc_req``, and the responses to them are merged into ``cl_rsp``. A merged
response is never dropped. Snoops, snoop responses, snoop data, completions and
read data always flow.

A cluster port stages no request. A request on ``cl_req`` is offered on
``fc_req``, or to the intake if it is locked, in the same cycle, and
``cl_req_ready`` follows the ready of the side it is offered to, so a request
moves on ``cl_req`` and on ``fc_req`` in the same cycle. Writebacks pass from
``cl_wb`` to ``fc_wb`` the same way. The cluster must hold valid and keep its
flit stable until the transfer, as on every channel.

The port is *open* in a cycle in which stop is low and the port has seen stop
low since its reset. It offers a request only in an open cycle, or when it
offered the same request in the cycle before and that offer was not taken. An
offer, once made, is therefore held until taken, even after stop rises.

Stop runs as follows at a cluster port. Stop rises in the cycle after the
socket's messenger delivers ``StopReq`` and falls in the cycle after it delivers
``Resume`` (see Lock protocol for the delivery cycle).

* From the first cycle in which the port sees stop, no new request is offered:
  ``fc_req_valid`` and ``cl_req_ready`` stay low except for an offer made in an
  earlier cycle. Locked requests are held too. A locked request already offered
  to the intake may be taken after the port has acknowledged, and nothing waits
  for it.
* The requests have drained in a cycle in which the settle time (below) has
  passed, every request that the port forwarded on ``fc_req`` has completed in
  an earlier cycle, and no offer on ``fc_req`` made in an earlier cycle is still
  open. Writebacks keep flowing until the writeback channel closes. It closes in
  the first cycle in which the port sees stop and saw it in the cycle before, the
  requests have drained, and no ``fc_wb`` offer made in an earlier cycle is still
  open. From that cycle until ``Resume``, ``fc_wb_valid`` and ``cl_wb_ready`` are
  low, and a writeback presented from that cycle on waits at the port. A cluster
  that offers a writeback in every cycle therefore cannot hold the channel open.
* The port acknowledges stop in the first cycle, from the close on, in which
  every writeback that it forwarded has also completed in an earlier cycle. Its
  socket's ``StopAck`` follows the acknowledgements of all its agents.
* At ``Resume`` both request channels open again.

A completion is the response or ``DataRead`` flit with the request's tag, as
described under fabric channels.

A copy leaves reset with both request channels of every cluster port closed, and
they open at the first ``Resume``. A port that leaves reset counts its requests
drained only after a settle time (``settle_time``, default 1,024 cycles) so that
completions of requests forwarded before the reset have arrived. Completions for
requests that the port did not forward since its reset are passed to the cluster
and otherwise ignored.

Root ports
----------

A root port presents three inbound classes, each independently. Every inbound
transfer carries a 16-bit ``stamp`` that the root port assigns in link order,
compared as a serial number. A stamp is consumed when the shim accepts its
transfer, and fewer than 32,768 stamps may be unconsumed at any time. The width
is chosen so that the window outlasts every watchdog. With 8 bits, non-posted
requests held at the root port during a stop can use up the window, and the
completion that the drain waits for then has no stamp to travel with.

The root port keeps ``rp_in_p`` valid in every cycle in which it holds a posted
write with a smaller stamp than a transfer it presents on another class. It sends
outbound transfers in the order the shim offers them, and the shim offers an MMIO
read only after every earlier MMIO write has been taken.

Inbound traffic is ordered by these rules:

* A posted write (DMA write) may pass non-posted requests and completions.
* A non-posted request (DMA read) or a completion (of an MMIO read) never passes a
  posted write with a smaller stamp. It is forwarded only after every such write
  has been forwarded and has completed in the fabric.
* Posted writes are forwarded in stamp order. Non-posted requests are forwarded in
  stamp order.

The reference model checks the producer-consumer rule that follows: once a core
has seen a completion, every posted write the device sent before it is visible.

A DMA write becomes ``OpWriteUnique`` to memory and a DMA read ``OpReadShared``,
with tags that the shim allocates. A root port keeps no copy of what it reads,
so the home records no sharer for a read from a root port. A DMA read's data returns on ``rp_out_cpl``
with the device's tag. An MMIO write from the fabric goes out on ``rp_out_p`` and
is completed to its requester with ``RspOk`` once sent. An MMIO read goes out on
``rp_out_np`` with a shim-allocated tag, and the device's completion returns to
the requester on ``fr_tgt_data``. Outbound traffic is never blocked by stop.

Further mappings at a root port:

* A device completion with ``error`` set is delivered with ``poison``.
* A DMA read answered by a response instead of data goes out on ``rp_out_cpl``
  with ``error`` set.
* An opcode on ``fr_tgt`` other than a read or a write is answered ``RspError``.
  ``OpWriteUnique`` and ``OpReadShared`` on ``fr_tgt`` (peer DMA) are handled as
  MMIO writes and reads.
* Outbound transfers carry ``stamp`` 0, ``rp_out_p`` carries ``tag`` 0 and
  ``rp_out_cpl`` carries ``addr`` 0.
* Each port has 32 tags for DMA writes, 32 for DMA reads and 32 for MMIO reads.
  After a reset no tag is handed out until the settle time has passed, so MMIO
  reads and the writes behind them wait up to ``settle_time``. Posted writes are
  taken into the hold buffer at once.

Stop at a root port runs as follows.

* Drain. Inbound posted writes and non-posted requests that have not been
  forwarded are held. While a non-posted request that the port passed outbound,
  other than one from an executor (agent 24), is still outstanding, posted writes
  keep being forwarded. A device may run out of posted credits otherwise, and the
  completion that the drain waits for would then be stuck behind its posted
  writes. This holds only until the port has drained. A read that reaches the
  port afterwards, from a socket that is still draining, no longer releases
  posted writes, and its completion pushes the older ones as described below,
  within the 16-entry hold buffer. A completion that is ordered behind a held posted write pushes that
  write into the fabric and is delivered after the write has completed. The port
  has drained when every inbound transaction it forwarded and every outbound
  non-posted request not from an executor have completed. An offer on
  ``fr_req`` that has not been taken counts as forwarded and not completed.
* Hold. A completion for an executor (agent 24 of any socket) passes held posted
  writes. It is delivered at once, with ``debt`` set in its ``fab_data_t`` if any
  posted write with a smaller stamp is held, and the port records an order debt.
  A completion for any other requester can still arrive after this port has
  drained, because other sockets may not have reached their stop yet. It is
  treated as during the drain: it pushes the older writes and is delivered once
  they have completed. The port keeps accepting posted writes into a 16-entry hold
  buffer while stopped. A completion that the root port presents while older
  posted writes still wait on ``rp_in_p`` passes them with debt as it passes
  held ones, and the flush forwards them. A root port that presents the
  completion only behind them can deliver it with at most 16 posted writes
  ahead, the confirming read included. Beyond that the completion cannot arrive
  before ``Resume``, so the access expires after ``access_timeout`` and the core
  gets ``RspError`` (see MMIO lines). The port
  does not release the device's writes into the fabric to make room, because no
  other agent's request may enter the fabric during the hold. This holds whether
  or not the hold watchdog fires first, because an issued MMIO read is past the
  commit point.
* Late executor completions. Every executor access has ended or expired before
  the ``Resume`` of its epoch. An executor read that the port holds or has
  outstanding at the device in a cycle in which the port's stop is low has
  therefore expired. The port drops its completion
  whenever it arrives, stopped or not. That completion passes no held write,
  sets no debt and is not counted as a stray completion. An executor completion
  that arrives after its access expired but before that ``Resume`` is handled as
  in the hold, and the executor drops it as a stray. No flush is owed for the
  debt it leaves at the port, because no core sees that completion. A flush still
  runs if an ``AbortAck`` of the epoch reports that debt.
* Flush. When the lock master runs a flush (see below), a port with debt forwards
  the held posted writes older than the last completion it delivered with debt, in
  stamp order, and reports done once they have completed. Later writes stay held
  until ``Resume``, so a device that keeps writing cannot stretch the flush.
* At ``Resume`` held traffic is released in order and debt clears.

Locked operations
-----------------

A cluster has at most one locked request outstanding. The intake classifies it by
its bytes (``addr`` to ``addr + 2**size - 1``):

============== ======================================================================
class          condition, checked in this order
============== ======================================================================
SplitPage      The bytes cross a 4 KB boundary. The bytes past the boundary are at
               the start of page ``page_hi``, whose attribute is ``attr_hi``.
SplitLine      The bytes cross a 64-byte boundary within one page.
Uncached       ``attr`` is ``AttrUncached`` or ``AttrMmio``.
(none)         Cacheable and inside one line: not a bus lock, answered ``RspError``.
============== ======================================================================

A request with an ``amo`` code above ``AmoCas``, a size above ``Size16``, or an
attribute encoding other than the three defined in ``attr`` or, for SplitPage,
in ``attr_hi`` is answered ``RspError``. A policy entry with the undefined
encoding traps. The tenant's policy for the class (``PolicyAllow``,
``PolicyCount``, ``PolicyTrap``) is applied next. Trap answers ``RspFaultTrap``
at once and nothing leaves the socket. Count increments the tenant's counter and
proceeds. The policies are set in the register file and are Allow after reset.

The operation runs while every agent of the system is stopped:

* Both lines are read at once. Cacheable lines use ``OpReadUnique``. Uncacheable
  and MMIO lines use ``OpReadNoSnoop`` with exactly the operation's bytes enabled.
* The new value is computed from the old value, ``operand`` and ``compare``
  (``AmoAdd`` wraps, signed minimum and maximum use the sign bit of the size,
  ``AmoSwap`` stores ``operand``, ``AmoCas`` stores ``operand`` only if the old
  value equals ``compare``). The core's result is the old value, right-aligned.
* The lines are written in address order, the lower line address first, the
  second only after the first has completed. Cacheable lines use
  ``OpWriteUnique`` and the others ``OpWriteNoSnoop``, with the operation's bytes
  enabled. A compare-and-swap whose compare fails writes nothing.
* An MMIO write is followed by a zero-length read to the same address, and the
  write counts as done when that read completes.
* Poisoned read data cancels the write and the core gets ``RspFaultPoison``.
* An access to the line of ``addr`` carries ``addr``, and an access to the other
  line carries that line's first byte. ``byte_en`` names the bytes.

No other agent's request enters the fabric between the last ``StopAck`` and
``Unlock``, so no write to either line can fall between the operation's read and
its write.

MMIO lines
~~~~~~~~~~

A device acts on a read when it executes it (a read-to-clear register or a FIFO
pop, for example), so issuing an MMIO read is the commit point of the operation.
The executor therefore orders the reads of a split lock with an MMIO line:

* The other line is read first, and the MMIO read is issued only after that read
  has returned without poison. If both lines are MMIO, the line of ``addr`` is
  read first. A poisoned first read ends the operation with ``RspFaultPoison``
  and no MMIO read is issued.
* Once an MMIO read has been issued, the operation runs to its end whatever
  arrives from the master. Both writes complete in address order, nothing is
  poisoned, ``Unlock`` is sent and the core gets its result. See Abort for what
  the master does meanwhile.

Every MMIO access of the executor (read, write and confirming read) has its own
limit, counted from the cycle in which the fabric takes the request. The limit
is the smaller of ``access_timeout`` and 2,048 cycles, the hardware maximum of
the access limit. ``TIMER_ACCESS`` keeps the value written to it, and a larger
value is used as 2,048. When the limit expires the access is abandoned and the
operation ends:

* No further access of the operation is issued. An expired read writes nothing,
  and after an expired write or confirming read the other line of a split lock
  is not written if it is still due.
* The core gets ``RspError`` with ``result`` 0, ``Unlock`` is sent as usual, and
  the error is logged with cause ``CauseAccessTimeout`` and the address that the
  access carried (see Errors).
* A completion that arrives after the expiry is a stray completion. The
  executor drops and counts it, unless the root port has seen its ``Resume``
  first and dropped it there (see Root ports).

Lock protocol
-------------

Lock messages (``lock_msg_t``) travel between the copies over the links. The
messages of the master's own socket take the same path through a loopback, so a
copy treats its own socket exactly as a peer.

============= ==== ===================== ===================== ===========================
message       code from                  to                    fields used
============= ==== ===================== ===================== ===========================
LockReq       0    requester's socket    master                requester, tenant, lclass
Deny          1    master                requester's socket    requester
StopReq       2    master                every socket          epoch, requester (holder),
                                                               tenant, local_limit,
                                                               link_limit
StopAck       3    every socket          master                epoch
Grant         4    master                holder's socket       epoch, requester,
                                                               local_limit (hold limit)
Unlock        5    holder's socket       master                epoch, requester, debt
Flush         6    master                every socket          epoch
FlushAck      7    every socket          master                epoch
Abort         8    master                every socket          epoch, cause, requester
AbortAck      9    every socket          master                epoch, committed, debt,
                                                               stuck_valid, stuck_agent
Resume        10   master                every socket, or the  epoch
                                         restarted sockets
Init          11   messenger after reset every peer            none
                   or link down
InitAck       12   messenger             the Init's sender     ack: the number after the
                                                               answered Init, committed,
                                                               debt
============= ==== ===================== ===================== ===========================

The code is that of ``mtype`` (``msg_type_e``, where each name carries the
prefix ``Msg``). Every message also carries the socket of its sender in
``src``. Code 13 (``MsgFault``) is sent only by the relay of the two-level
master (see Eight sockets).

A normal lock runs in this order.

1. The intake sends ``LockReq``.
2. The arbiter picks it. The sequencer opens a new epoch and sends
   ``StopReq(E, holder)``. The holder's intake marks its entry selected in E.
3. Each socket raises stop to its 24 agents in the cycle after the messenger
   delivers ``StopReq``, and sends ``StopAck(E)`` once every agent has drained
   and its executor is idle.
4. With every ``StopAck(E)`` in, the master sends ``Grant(E)`` to the holder's
   socket. This is the global stop point.
5. The holder's executor reads, computes and writes, then sends ``Unlock(E)``
   and returns the result to the core.
6. If ``Unlock`` carries debt, the master sends ``Flush(E)``, each socket flushes
   its root ports and answers ``FlushAck(E)``.
7. The master sends ``Resume(E)`` to every socket, and each releases its agents.
   The tenure ends here and the next ``StopReq`` may follow at once.

The messenger delivers a flit that is on ``link_rx`` in cycle t in cycle t + 1.
The agents of that socket, at the cluster ports, the root ports and on
``hs_stop_o``, therefore see stop from cycle t + 2 after a ``StopReq`` and see
it low from cycle t + 2 after a ``Resume``. The master's own socket gets its
messages through the loopback one cycle after its messenger takes them, which
is the cycle in which they leave on ``link_tx`` from a link with nothing queued
ahead of them, and its agents see stop from the cycle after that.

Epochs are 8 bits and advance by one per ``StopReq``. Every message after
``LockReq`` carries the epoch, and a message whose epoch is not the current one is
dropped and counted. A socket that is stopped since its reset, or since the
master's ``Init``, accepts ``StopReq`` and ``Resume`` of any epoch.

Arbitration
~~~~~~~~~~~

The arbiter on the master holds one slot per requester and orders the slots by
arrival. ``LockReq`` messages from different sockets that arrive in the same
cycle are ordered by a socket priority that rotates by one after each grant.
After reset socket 0 ranks first, then 1, 2 and 3, and after each grant the
first rank moves to the next socket number. A ``LockReq`` on ``link_rx`` in
cycle t arrives at the arbiter in its delivery cycle t + 1, and the master's own
ones one cycle after its messenger takes them. A grant is made two cycles
before its ``StopReq`` leaves on ``link_tx`` from a link with nothing queued
ahead of it. Arrivals in the cycle of a grant are ranked by the rotated
priority. A ``LockReq`` that arrives in the same cycle as
a drop of its socket is kept. The
next holder is the oldest slot whose tenant is eligible (a change of eligibility takes effect
within two cycles), and a grant is made only
while no lock is held, so there is at most one holder. With every tenant eligible
a request is granted within 64 tenures of its arrival. A tenant in deny mode with
an exhausted budget has its arriving ``LockReq`` answered with ``Deny``, which
the intake turns into ``RspFaultDeny``. In a build without the regulator every
tenant is eligible and none is denied.

With eight sockets the arbiter holds 128 slots in two banks. Bank 0 holds the
requesters of sockets 0 to 3 and bank 1 those of sockets 4 to 7. Slots are
ordered by arrival within each bank as above, and the socket priority rotates
over all eight sockets. Each slot also counts the tenures it has waited. The
count is set to 0 when the ``LockReq`` is queued and goes up by one at every
grant while the slot stays queued, saturating at 255. The next holder is chosen
as follows:

* each bank offers its head, the oldest slot of the bank whose tenant is
  eligible,
* the head with the larger count is granted, so a saturated head ranks older
  than any unsaturated head,
* heads with equal counts, two saturated heads included, go to the bank that did
  not have the last grant, and before the first grant after reset bank 0 wins a
  tie,
* a bank without an eligible slot leaves the grant to the other.

The choice uses the slots as they were two cycles before the grant, so a
``LockReq`` that arrives in the grant's cycle or in the two cycles before it is
not yet considered, and its count is still 0 at the grant. After a grant, a
drop or an ``Init`` no holder is picked for two cycles, and a change of
eligibility takes effect within three cycles. With every tenant eligible a
request is granted within 128 tenures of its arrival and its count stays below
128, so only a request held back by throttling saturates.

Flush
~~~~~

A completion must not overtake a posted write that its device sent earlier,
because a stopped core can read stale data from its own cache once it sees the
completion. During the drain a completion pushes the writes ahead of it. During
the hold the executor's own MMIO completion passes them instead and carries
``debt``. The executor reports the debt in ``Unlock`` and holds the core's result
until ``Resume``. The master then runs the flush before ``Resume``. An idle system
never pays for it.

Abort
~~~~~

The master sends ``Abort(E, cause)`` in place of ``Grant``, ``Unlock`` or
``FlushAck`` when a watchdog fires, when a message of the open epoch was lost and
replayed, or when a peer restarts. Each socket keeps its agents stopped and waits
until its executor has settled: it has no access outstanding, and an operation
past its commit point has ended. It then answers ``AbortAck(E)`` with:

* ``committed`` set if its executor sent ``Unlock(E)`` since the socket last
  took ``StopReq``, the master's ``Init`` or the drop of its link to the
  master,
* ``debt`` set if its executor took a completion with ``debt`` in the
  operation of E, or one of its root ports holds order debt,
* the lowest-numbered agent that never acknowledged the stop, if any. It is
  judged when the socket's executor has settled after the ``Abort``, before
  ``AbortAck`` leaves, so an agent that acknowledges after that can still be
  named. A socket that sent its ``StopAck`` before the ``Abort`` arrived names
  none.

After every ``AbortAck(E)`` the master sends ``Resume(E)``, unless a flush is
owed. A flush is owed when an ``AbortAck(E)`` carries ``debt``, or when an
``Unlock(E)`` with ``debt`` reached the master during the abort. The master then
runs the flush phase of E (``Flush(E)``, every ``FlushAck(E)``, under the flush
watchdog) and sends ``Resume(E)`` after it. A flush phase of E that the abort
interrupted counts as not run, whether the abort came from its watchdog or from
a lost message, because some of its writes may still be in flight. The master
therefore runs the flush phase of E again in full after the last
``AbortAck(E)``, and a socket answers the second ``Flush(E)`` once its flush is
done. The flush phase that follows an abort is never aborted. A lost message in
it is only replayed and logged, and a restarted peer gets the final ``Resume``.
It ends when every ``FlushAck(E)`` has arrived or when the flush watchdog
expires, and the master then sends ``Resume(E)``. After the abort-ack timeout
the master sends ``Resume(E)`` at once, without a flush. Every stop therefore
ends in ``Resume``.

The holder's socket owns the outcome and answers the core exactly once:

================================ ====================== =========== =================
when Abort(E) reaches the holder core's response        committed   memory
================================ ====================== =========== =================
selected, Grant not yet arrived  RspFaultAbort          no          unchanged
reads issued, no MMIO read       RspFaultAbort          no          unchanged
issued, no write issued
an MMIO read issued              RspOk after the        yes         written
                                 confirming read ends
                                 (``RspError`` on an
                                 access timeout)
single write issued              RspOk after it ends    yes         written
split lock without an MMIO line, RspFaultPoison         no          first line
first write issued or done,                                         written, then
second not issued                                                   cacheable lines
                                                                    of the pair
                                                                    poisoned
Unlock already sent              none (already sent)    yes         written
================================ ====================== =========== =================

In every committed case the executor sends ``Unlock(E)`` before its
``AbortAck(E)``, and with debt it keeps the core's result until ``Resume(E)``.
An ``Unlock(E)`` that reaches the master during the abort of E counts as the
commit of E, debt included. An ``Abort`` never touches an intake entry selected
or granted in another epoch.

Messenger
~~~~~~~~~

Each link is in order per direction and can, as a fault, drop or duplicate a
flit. A ``link_flit_t`` carries at most one message with an 8-bit sequence number
and, independently, a cumulative acknowledgement (``ack``: the next sequence
number the receiver expects from that peer). The sender keeps every
unacknowledged message in an 8-entry replay buffer, which is also the credit
window, so at most 8 messages per link are unacknowledged. A message is
acknowledged once the receiver has delivered it. The receiver sends the
acknowledgement in its next flit, or in a flit without a message after an
acknowledgement interval of quiet, and again after receiving a duplicate. A
message below the expected number is a duplicate and is dropped, and one above it
follows a loss and is dropped. When the oldest unacknowledged message has waited
longer than the link timeout, the sender replays every unacknowledged message in
order, with ``replayed`` set. After a programmed number of replays without
progress the link is down, which is treated like a restart of the peer.

A broadcast (``StopReq``, ``Flush``, ``Abort`` and ``Resume``, the last being
the broadcast that follows ``Unlock``) enters every destination link in the same
cycle. A link whose credits are exhausted delays only its own copy of the
message. Credits run out only while acknowledgements are lost or a peer is
slow to deliver.

A link resynchronises after a restart of either end, or after it went down, by
the five rules in the lock protocol model notes (section Messenger rules). In
short, ``Init`` is sequence number 0 after a reset and never 0 after a link went
down, every ``Init`` is accepted whatever its number and counts as a restart of
its sender, and ``InitAck`` names the ``Init`` it answers in its ``ack`` field.
A duplicated or replayed ``Init`` therefore reaches the peer as a second
restart. ``Init`` and ``InitAck`` take entries of the replay buffer, but never
together with lock messages: a link sends no lock message while its own
``InitAck`` is unacknowledged, so the data window is 8 whenever lock messages
flow. This wait also keeps a copy that restarts twice before its first ``Init``
is answered from receiving what was sent to its earlier copy. The answer to
the master's ``Init`` waits until the socket's executor has no access
outstanding and none left to issue.

A replay is reported to the recovery unit of the sending socket, and a replayed
message is reported by the receiving socket when delivered. Replays of ``Init``
and ``InitAck`` are not reported, because every ``Init`` already counts as a
restart of its sender. On the master, a
report of a message of the open epoch aborts that epoch with cause
``CauseLinkLoss``. A replayed ``LockReq``, ``Deny`` or ``Unlock``, or a message
of an epoch that has ended, is only logged. The master learns that an
``Unlock`` was lost only when the replay delivers it, and that delivery is the
commit of the epoch. Messages sent behind a lost one on its link are replayed
with it, so a lost ``LockReq`` still aborts an open epoch whose ``StopAck`` or
``FlushAck`` followed it.

Restart of one socket
~~~~~~~~~~~~~~~~~~~~~

A copy in reset accepts no transfer on any port. In the first cycle of reset
``link_tx`` and ``rmw_req`` may still carry the flit decided in the cycle
before, and a transfer then counts as made before the reset. Every other valid
output is low in reset. A copy leaves reset with every agent stopped and its
messenger sends ``Init`` to every peer.

* A non-master socket restarts. The master drops that socket's queued requests.
  If an epoch is open the master aborts it with ``CausePeerRestart``, and the
  abort's ``Resume`` releases the restarted socket too. If the master is
  already collecting ``AbortAck(E)``, it drops that socket's answer and sends
  it ``Abort(E)`` again. If no epoch is open the master sends it ``Resume`` at
  once, except during its own init phase, whose ``Resume`` releases the
  restarted socket with the others (see Restart of the master).
* The master restarts. Every other socket stops its executor as in an abort,
  answers with ``RspFaultAbort`` every locked request whose ``LockReq`` was sent
  before the master's ``Init`` arrived and that has not reached its executor,
  stops its agents and answers ``InitAck`` once its executor has finished (see
  Recovery and timers). An executor past its commit point finishes its
  operation first (see Restart of the master). A request whose ``LockReq`` leaves
  after that is queued at the restarted master. While the link to the master is
  down, every request that waits for a grant is answered the same way, whether
  its ``LockReq`` has left or not, and no ``LockReq`` is sent. The master sends ``Resume`` to every socket
  once each peer has answered, or after the init timeout.
* The holder restarts during its operation. The operation is lost with its core
  and the master logs a possibly torn split write.

A socket whose link to the master goes down takes the drop as the master's
``Init``, delivered in the next cycle, and stops its agents one cycle after
that. Its own ``Init`` leaves on the link in the cycle after the agents stop. A
locked request that a cluster port offered before the stop stays offered and is
taken by the intake, which answers it ``RspFaultAbort`` if the link is still
down. A request first offered in the cycle of the stop or later waits at its
port, as at any stopped port. The port opens at the master's ``Resume``, and the
request is then served as usual, with its ``LockReq`` sent on the restored link.

A socket that is still stopping in an epoch, or stopped since its own reset or
the master's ``Init``, accepts ``Flush`` of that epoch, or of any epoch when
stopped since a reset or ``Init``, and answers ``FlushAck`` once its root ports have
sent their held writes, because the flush after an abort reaches every socket.
The master accepts a second ``InitAck`` from a socket during its init phase, and
a running socket drops a ``Resume`` and counts it.

A request that the intake has already answered is never executed later. This
matters after the link to the master went down: a ``LockReq`` that the messenger
took in the cycle of the drop, or just after it, is sent once the link is back,
although the intake has already answered its request with ``RspFaultAbort``. The
master may then stop the system for it. The intake handles the messages that
name such a request as follows:

* A ``StopReq`` or ``Deny`` that finds no waiting entry of its requester is
  dropped and counted. A waiting entry of a later request of the same cluster
  takes the ``StopReq`` as its own.
* A ``Grant(E)`` that finds no entry of its requester selected in E is counted
  and answered at once with ``Unlock(E)`` with ``debt`` clear. Nothing is
  executed and no core gets a response, and the epoch ends in ``Resume`` as
  usual.
* An ``Abort(E)`` that finds no entry of its requester selected or granted in
  E, and none executing, is dropped and counted. A restarted copy receives
  such an ``Abort`` when the master aborts the epoch of a request that the copy
  lost in its reset.

A reset of a copy drops every transfer that the copy has accepted and not yet
passed on: posted writes in a hold buffer, and MMIO requests taken on
``fr_tgt`` whose completion has not left on ``fr_tgt_rsp`` or ``fr_tgt_data``,
reads already sent to the device included. The cores of a socket are reset with
its copy, so a locked request that the intake has taken is lost with its core
and gets no response. A request or writeback that a cluster port still offers
is withdrawn during the reset (``fc_req`` and ``fc_wb`` offers included) and
offered again once the port opens at the first ``Resume``.

The fabric, outside the block, completes every request that a cluster port
forwarded, as the home slice does for far atomics (see Reset under far
atomics). It answers each MMIO request that a reset copy dropped with
``RspError``, carrying the root port's node in ``src``, at most its completion
timeout of 8,192 cycles after the request entered the fabric. The settle time
does not cover that answer, and a port that leaves reset does not wait for it.
A cluster port counts that completion as drained like any other and never writes a request
off by itself. Until the answer comes, a stop that waits on the port ends in a
stop timeout whose ``AbortAck`` names it, and once the answer has come the next
stop can complete. The completion timeout is longer than the default stop
limit, so a stop that starts just after the reset ends this way. MMIO accesses
of the executor are not answered, because the executor gives each of them up
at ``access_timeout`` (see MMIO lines).

An access in the first cycle after reset is held at the port until the first
``Resume``, which is the only thing that opens the request channels.

Restart of the master
~~~~~~~~~~~~~~~~~~~~~

The master's epochs and sequence numbers start again at its reset, and a peer
can hear its ``Init`` late, or not at all while the link is down. Four rules
keep every message and commit of the old incarnation out of the new one.

Link resynchronization:

* After its reset a copy's receiver takes from each peer only that peer's
  ``Init`` or the ``InitAck`` that answers its own ``Init``. Every other flit
  from that peer is dropped and its acknowledgement ignored, whatever its
  sequence number, and the numbering of the link starts again at the
  ``InitAck``.
* A socket that takes the master's ``Init``, or whose link to the master goes
  down, drops every message that it had queued or in replay toward the master.
  From that cycle until its ``InitAck`` has left, its messenger also drops
  every message toward the master other than ``LockReq``. A ``StopAck``,
  ``FlushAck``, ``AbortAck`` or ``Unlock`` of the old incarnation therefore
  never reaches the new one, and a commit made in that time is reported in
  ``InitAck``.
* A ``LockReq`` produced in that time waits and leaves after the ``InitAck``.
  After its ``InitAck`` a socket sends no message of an epoch opened before
  the ``Init``.

Commit deadline:

* ``Grant(E)`` carries in ``local_limit`` the master's hold limit in use for
  E, latched at its ``StopReq``. The hold limit in use is the smaller of
  ``hold_timeout`` and 16,384 cycles, the hardware maximum of the hold limit.
* The holder's executor issues the access that is its commit point (the MMIO
  read of an operation with an MMIO line, the first write of any other) only
  in a cycle less than that many cycles after the cycle in which its
  messenger delivered the ``Grant``.
* An operation whose deadline passes before its commit point ends as when
  ``Abort(E)`` arrives in the same state: the core gets ``RspFaultAbort``,
  nothing is written, no ``Unlock`` is sent, and a later ``Abort(E)`` or
  ``Init`` is answered with ``committed`` clear. Reads already issued are
  completed and their data discarded. The master's hold watchdog then aborts
  E as usual.

Init phase:

* ``InitAck`` carries ``committed`` and ``debt`` as ``AbortAck`` does.
  ``committed`` is set when the socket's executor had passed its commit point
  in the operation that the ``Init`` found, and ``debt`` when that operation
  took a completion with ``debt`` or a root port of the socket holds order
  debt.
* An executor that finishes a committed operation after taking the master's
  ``Init`` keeps the core's result until the socket's next ``Resume``.
* The init phase waits for every peer's ``InitAck`` or for the init timeout in
  use. If an ``InitAck`` carried ``debt``, or the init timeout expired, the
  master then runs a flush phase at every socket before the init phase's
  ``Resume``. It carries the master's current epoch, runs under the flush
  watchdog and is never aborted. A lost message in it is only replayed and
  logged.
* The master releases no socket before the init phase's ``Resume``. A socket
  that restarts during the init phase is answered as a restart, is sent no
  ``Resume`` of its own, and is released by the init phase's ``Resume``. An
  ``InitAck`` that it sent before its restart still counts as its answer.
* The init timeout in use is the larger of ``init_timeout`` and the init
  floor, ``link_timeout`` + 16,384 + 6 x 2,048 + ``link_timeout`` (29,696
  cycles with the default ``link_timeout``): a peer may have taken a ``Grant``
  just before the master's reset and never hear the ``Init``, and it commits
  within the hold maximum and ends its tail within six access maxima.

Unreachable holder:

* When the master aborts an epoch E whose ``Grant`` it had sent and excuses
  the holder's socket from ``AbortAck(E)`` because that socket restarted or
  its link went down, it sends ``Resume(E)`` no earlier than the ``Grant``'s
  cycle plus ``link_timeout``, the hold limit, 6 x 2,048 and ``link_timeout``,
  all as latched for E. A holder that no message reaches any more still
  commits within its deadline, and its tail ends within that bound. A flush
  owed by E runs before that ``Resume`` as usual and does not shorten the
  wait.

Details of the restart rules:

* A committed ``AbortAck(E)`` counts as the commit of E, debt included, when
  no ``Unlock(E)`` arrived, because link resynchronization can drop the
  ``Unlock``.
* The master drops an ``InitAck`` that arrives outside its init phase. A
  second ``InitAck`` from one socket during the init phase adds its ``debt``,
  and an earlier ``InitAck`` still counts if that socket's link goes down
  during the init phase.
* A socket that owes ``InitAck`` and whose executor has finished sends it
  before it takes the next message from the master, so a ``FlushAck`` of the
  init phase's flush is never dropped behind a doubled ``Init``.
* A socket that restarts, or whose link goes down, during the init phase's
  flush or the flush after an abort is sent ``Flush`` again after its
  ``InitAck``, and the master waits for its ``FlushAck``. When the flush runs
  again after an abort, the first ``FlushAck(E)`` of each socket in that run
  counts.
* A result held for ``Resume`` when the master's ``Init`` arrives stays held
  until the next ``Resume``.
* A socket whose own end declared its link to the master down owes no
  ``InitAck``. Its messenger's drop of messages toward the master ends when
  the master's ``InitAck`` brings the link up.
* A running socket that receives ``Abort(E)`` answers ``AbortAck(E)`` and keeps
  running. This happens when its link went down, its local watchdog released
  it and ``StopReq(E)`` was lost with the link.
* The floors are chosen so that the init and abort-ack timeouts expire only
  after every ``Grant`` sent before them has arrived or can no longer be
  acted on.

Recovery and timers
-------------------

The master runs a stop watchdog (``StopReq`` to the last ``StopAck``), a hold
watchdog (``Grant`` to ``Unlock``), a flush watchdog (``Flush`` to the last
``FlushAck``) and an abort-ack timeout. Every socket runs a local watchdog that
releases its own agents if no ``Resume`` arrives, and logs it. The executor
bounds each MMIO access by its access limit (see MMIO lines).

Each watchdog counts in cycles at the ports as the table below gives. T is the
cycle in which the message that opens the phase (``StopReq``, ``Grant``,
``Flush`` or ``Abort``) leaves on ``link_tx`` from a link with nothing queued
ahead of it, S the first cycle of stop at the socket's ports, R the first cycle
after the master's reset and C the cycle in which the fabric takes the access
on ``rmw_req``, and limit is the watchdog's limit in use. An answer of the
master's own socket counts in the cycle of its loopback delivery, which is the
cycle in which it would leave on ``link_tx``.

============ ======================== ===================================================
watchdog     fires in cycle           the answer is in time if it is on ``link_rx`` by
============ ======================== ===================================================
stop         T + limit - 1            T + limit - 4 (the last ``StopAck``). Otherwise
                                      ``Abort`` leaves in T + limit + 2 in place of
                                      ``Grant``, or in T + limit + 3 when the last
                                      ``StopAck`` is on ``link_rx`` in T + limit - 2.
hold         T + limit - 1            T + limit - 2 (``Unlock``)
flush        T + limit - 1            T + limit - 2 (the last ``FlushAck``)
abort-ack    T + limit - 1            T + limit - 3 (the last ``AbortAck``). One a cycle
                                      later counts as expired, so ``Resume`` follows
                                      without the flush it owes.
init         R + limit                R + limit - 2 (the last ``InitAck``). A later
                                      ``InitAck`` does not count as an answer, so the
                                      init phase flushes.
local        S + limit, or later      S + limit - 2 (``Resume``)
             while the executor has
             an access outstanding
access       C + limit                C + limit, on ``rmw_rsp`` or ``rmw_din`` (the
                                      completion)
============ ======================== ===================================================

The master latches its stop, hold, flush, abort-ack and link limits in the
cycle in which it queues ``StopReq``, and uses the latched values until the
next ``StopReq``. The hold limit latched is the hold limit in use, at most
16,384 (see Restart of the master). A register write applies to every ``StopReq`` queued after the
cycle in which the write completes (``pready`` high), so an open epoch keeps
its limits.

The abort-ack limit in use is the larger of ``abort_ack_timeout`` and the tail
floor, six times the hardware maximum of the access limit plus
``link_timeout``, that is 6 x 2,048 + ``link_timeout`` (12,800 cycles with the
default ``link_timeout``). The init timeout in use is the larger of
``init_timeout`` and the init floor, 2 x ``link_timeout`` + 16,384 + 6 x 2,048
(see Restart of the master). Both take ``abort_ack_timeout``,
``init_timeout`` and ``link_timeout`` from the master's own registers. The floor
itself needs no register of any other copy, so it holds whatever the other
copies' ``TIMER_ACCESS`` say, and in the first cycle after the master's own
reset, when its registers hold their defaults.

``StopReq`` carries in ``local_limit`` the sum of the stop and hold limits,
``abort_ack_timeout``, twice the flush limit, six times 2,048 and four times
``link_timeout``, all as latched, saturated at 2\ :sup:`20` - 1. The flush limit
counts twice for a flush phase run again after an abort, and
``abort_ack_timeout`` plus six times 2,048 and one ``link_timeout`` cover the
abort-ack limit in use. Because ``link_timeout`` exceeds two link latencies,
this sum meets the rule for ``local_timeout`` below. Each socket arms its local
watchdog with the larger of the ``local_limit`` of the last ``StopReq`` it took
and its own ``local_timeout``. Until its first ``StopReq`` after a reset it uses
its own.

The master's init phase can run to the init timeout in use and then flush at
every socket under the flush watchdog, 29,696 + 4,096 = 33,792 cycles with the
defaults, which is more than the default ``local_timeout``. The local watchdog
therefore covers the init phase bound, the init timeout in use plus
``flush_timeout`` plus ``link_timeout``:

* The master, from its reset until its init phase's ``Resume``, arms its local
  watchdog with the larger of its limit and the init phase bound.
* A copy that takes the master's ``Init``, or takes the drop of its link to the
  master as that ``Init``, starts or restarts its local watchdog in that cycle
  and, until its next ``Resume``, arms it with the larger of its limit and the
  init phase bound. Only the first such ``Init`` or drop since its agents last
  ran restarts the count. A socket cut off from the master sees its link
  declared down again after every round of replays, and it must still be
  released.

Each copy computes the bound from its own registers, with its link timeout in
use and the init floor, so the bounds agree when every copy has the master's
``init_timeout``, ``flush_timeout`` and ``link_timeout``.

``StopReq`` also carries in ``link_limit`` the master's ``link_timeout`` as
latched. Each copy uses on all its links the smaller of its own
``link_timeout`` and the ``link_limit`` of the last ``StopReq`` it took, from
the cycle after it takes that ``StopReq``, and its own until its first
``StopReq`` after a reset. A replay is therefore reported before the master's
watchdog of the same epoch expires, whatever the peers' registers say.

================== ================== ========= =========================================================
timer              register           default   rule
================== ================== ========= =========================================================
ack_interval       TIMER_ACK_INTERVAL 32        Quiet cycles before a flit that carries only an
                                                acknowledgement.
link_timeout       TIMER_LINK         512       Above two link latencies plus ``ack_interval``.
                                                A copy uses at most the ``link_limit`` of the
                                                last ``StopReq`` it took.
stop_timeout       TIMER_STOP         4,096     Above ``link_timeout`` plus one link latency.
hold_timeout       TIMER_HOLD         4,096     As above. Used as at most 16,384, and carried
                                                in ``Grant`` as the commit deadline.
flush_timeout      TIMER_FLUSH        4,096     As above.
access_timeout     TIMER_ACCESS       1,024     Above the longest MMIO access, device included.
                                                Used as at most 2,048.
abort_ack_timeout  TIMER_ABORT_ACK    4,096     Above ``link_timeout`` plus one link latency. The
                                                master raises the limit in use to the tail floor,
                                                6 x 2,048 + ``link_timeout``.
local_timeout      TIMER_LOCAL        32,768    Above the sum of the stop and hold limits, twice the
                                                flush limit and the abort-ack limit in use, plus six
                                                link latencies. Raised to the init phase bound in
                                                the master's init phase.
init_timeout       TIMER_INIT         4,096     Master waits this long for ``InitAck`` after its reset.
                                                The master raises the wait in use to the init
                                                floor, 2 x ``link_timeout`` + 16,384 +
                                                6 x 2,048.
settle_time        TIMER_SETTLE       1,024     Above the longest completion latency in the fabric
                                                other than the answer to an MMIO request that a
                                                reset dropped.
link_down_replays  LINK_DOWN_REPLAYS  8         Replays without progress before a link is down.
================== ================== ========= =========================================================

The defaults assume a link latency of at most 200 cycles one way. The abort-ack
limit must cover the committed tail of an MMIO lock. ``Abort`` can reach the
holder just after its first MMIO read was issued, and every timed access that
follows may take up to the access limit before ``AbortAck`` travels back. A
single MMIO line has three (the read, the write and the confirming read), and a
split lock across two MMIO lines has six (two reads, then a write and its
confirming read per line). With the hardware maximum the tail is 6 x 2,048 + 2
x 200 = 12,688 cycles, less than the floor of 12,800.

The init floor adds the hold maximum and a second link timeout to the tail.
When the master restarts, a peer's executor may be in such a tail, and it
answers ``InitAck`` only once its executor has finished (see Restart of one
socket). A peer that hears no ``Init`` still commits within its deadline and
finishes within the tail. A ``Resume``
sent to the others before then would let another agent write a locked line
between the executor's read and its write. The master's own access limit plays
no part in either floor, so a peer may have a larger ``access_timeout`` than the
master.

The executor counts as finished once it has no further access of its operation
to issue, so a result held for ``Resume`` does not hold back ``InitAck``. While
a peer holds its answer, the master replays its ``Init`` every
``link_timeout``, and after ``link_down_replays`` replays the link goes down
and the master sends ``Init`` again. The peer answers the latest ``Init`` once
its executor has finished. A link that goes down during the master's init
phase does not count as an answer, so the phase still ends on the peer's
``InitAck`` or on the init timeout in use.

The abort-ack and init timeouts must also exceed the longest fabric access
other than MMIO, because only MMIO accesses have their own limit, so that
``Resume`` never leaves while an executor still has a write outstanding. The
local watchdog releases a socket's agents only while its own executor has
finished in the same sense, so a held result does not delay the release.

Errors
~~~~~~

Every error is detected by the recovery unit of one socket and reported to that
copy's register file, which keeps the first error in full (cause, epoch, socket,
agent, requester, address) and a count of later ones, and raises the interrupt
as the register specification says (Pereira-SLU registers, Error log and interrupt).

===================== ======================== ====================================
error                 cause                    detected by
===================== ======================== ====================================
``Abort`` received    its cause                every socket
split write torn by   cause of the ``Abort``   holder's socket, with the
an abort                                       operation's ``addr``
local watchdog        ``CauseLocalWatchdog``   the released socket, with its
release                                        lowest unacknowledged agent
replay                ``CauseLinkLoss``        sending and receiving socket
MMIO access expired   ``CauseAccessTimeout``   holder's socket, with the address
                                               that the access carried
``AbortAck`` naming a none, with the agent     master
stuck agent
===================== ======================== ====================================

ERR_ADDR holds the address that the expired access carried (see Locked
operations), and for a torn split write the operation's ``addr``.

Several errors detected in one cycle are reported as the first of them in the
order of the table and a count of the others. A stuck agent that is reported
together with another error is therefore only counted.

A stuck agent that is the first error of its cycle fills in the first entry if
that entry is an ``Abort`` received in the same epoch and names no agent yet.
The fill sets the agent and puts the sender of the ``AbortAck`` in the entry's
socket, and it is not counted. Otherwise the report is handled like any other
error. It becomes the first entry of an empty log (cause ``CauseNone``) and is
counted in every other case, also when the first entry is a replay or a torn
write of the same epoch.

Far atomics
-----------

Far atomics (``OpAtomic``) reach a home slice, which delivers them on
``hs_far_req`` to the far-atomics engine of that slice (agent 25 + slice). The
engine is a target. It is never stopped, and every atomic it accepts is answered
exactly once on ``hs_far_rsp``, whether or not its socket is stopped.

Operations
~~~~~~~~~~

The operations are ``AmoAdd``, ``AmoAnd``, ``AmoOr``, ``AmoXor``, ``AmoSmin``,
``AmoSmax``, ``AmoUmin``, ``AmoUmax``, ``AmoSwap`` and ``AmoCas`` at 1, 2, 4 and
8 bytes, and ``AmoCas`` at 16 bytes. The operand bytes are ``addr`` to
``addr + 2**size - 1`` of the line, little-endian. ``operand`` and ``compare``
are right-aligned and only their low ``2**size`` bytes are used.

* ``AmoAdd`` wraps at the size. Signed minimum and maximum use the sign bit of
  the size.
* ``AmoSwap`` stores ``operand``. ``AmoCas`` stores ``operand`` only if the old
  value equals ``compare``, and otherwise writes nothing.
* The response carries ``RspOk`` and the old value in ``result``, right-aligned,
  with the bits above the size zero.

=========================================================== ==================
request, first match                                        response status
=========================================================== ==================
any request in a build with ``FAR_ENABLE`` at 0             ``RspUnsupported``
``op`` other than ``OpAtomic``, ``amo`` above ``AmoCas``,    ``RspError``
``size`` above ``Size16``, or ``addr`` not a multiple of
``2**size``
16-byte operation other than ``AmoCas``                     ``RspUnsupported``
line read returned with ``poison``                          ``RspFaultPoison``
=========================================================== ==================

An atomic answered ``RspError`` or ``RspUnsupported`` touches no memory, has
``result`` 0, and takes no place in the order of its line. A response carries
``dst`` and ``tag`` of the request and ``src`` the engine's node.

Order
~~~~~

Atomics to one line take effect in the order in which the engine accepted them
on ``hs_far_req``. Each one sees the line as left by the one accepted before it.
Atomics to different lines are unordered, and their responses may leave in any
order. The final content of a line is that of applying its atomics in acceptance
order to the line as the home returned it.

Home-slice channels
~~~~~~~~~~~~~~~~~~~

=================== ==== =============== ==================================================
channel             dir  flit            use
=================== ==== =============== ==================================================
``hs_far_req``      in   ``fab_req_t``   Atomics. The engine takes at most one per cycle and
                                         holds ``ready`` low only while it has no free
                                         tracker entry or its pipeline is full.
``hs_far_rsp``      out  ``fab_rsp_t``   Results, one per accepted atomic.
``hs_far_rd``       out  ``far_rd_t``    Read of a whole line, with an engine-chosen ``id``.
                                         From this read until the write-back of the line the
                                         home holds every other access to it.
``hs_far_rdata``    in   ``far_rdata_t`` The line for a read, with its ``id``. Returns may
                                         come in any order across reads, at most one per
                                         cycle.
``hs_far_wb``       out  ``far_wb_t``    The whole line written back, with ``poison``. It
                                         ends the hold of the line.
``hs_line_wanted``  in   ``line_addr_t`` Valid only. Another access waits at the home for a
                                         line that the engine holds.
=================== ==== =============== ==================================================

The home accepts one read and one write-back per cycle. Between its read and
its write-back a line belongs to one chain in the engine. An atomic that
arrives for a line with an open chain joins it and causes no read. The engine
closes a chain when no accepted atomic to the line is waiting, or after
``hs_line_wanted`` names the line, and then writes the line back exactly once.
An atomic accepted after the close starts a new chain, whose read may leave
before the write-back of the old chain. The home serves such a read after that
write-back, as it would any other waiting access. After ``hs_line_wanted`` the
engine sends the write-back of the line within 16 cycles of executing the last
atomic that had joined the chain by then, so a waiting access is never starved
by a stream of atomics.

A read that returns ``poison`` fails every atomic of its chain with
``RspFaultPoison`` and ``result`` 0, and the line is written back unchanged with
``poison`` set.

Throughput
~~~~~~~~~~

With the home answering reads in fixed latency and taking one read and one
write-back per cycle, each engine accepts one atomic per cycle on distinct lines,
and a stream of back-to-back ``AmoAdd`` to one line one every 2 cycles.

While ``hs_far_rsp`` is ready whenever it is valid, the home takes every
write-back at once and no rejected atomic is in flight, every atomic is answered
at most 145 cycles after the read data of its chain returns, or after it joins a
chain whose read data has already returned.

Reset
~~~~~

A reset of a copy clears its engines' chains. The home slice records the
requester and tag of every atomic it delivers, and when the copy is reset it
answers each atomic that has no result yet with ``RspFaultPoison``, writes poison
to every line it holds for an engine write-back, and releases those lines. An
atomic that was answered before the reset and whose line was not yet written back
is lost with the line's poison, so a later read of the line sees poison rather
than stale data. The engine accepts no atomic while its copy is in reset. The
fabric has the same duty for the MMIO requests that a reset copy had taken at
its root ports (see Restart of one socket).

The home's answers to a reset carry the home slice's node in ``src``. A line read
that the home has not yet served is dropped with the reset, and its line was
never held, so it is not poisoned. Read data on ``hs_far_rdata`` that was not
taken before the reset is dropped as well. An atomic that the home offers on
``hs_far_req`` and that the engine has not taken is not yet delivered. It stays
offered through the reset, is accepted from the first cycle after it, and takes
its place in the order of its line after the atomics answered by the reset.

Where requests meet
-------------------

================================================ ==========================================
case                                             outcome
================================================ ==========================================
Two locked requests of different sockets arrive  Same-cycle arrivals are ordered by the
at the master in one cycle                       rotating socket priority, later ones by
                                                 arrival.
A locked request arrives mid-quiesce from        It is queued and granted in a later
another socket                                   tenure. Its cluster is stopped from the
                                                 cycle after stop, so a request not yet
                                                 accepted waits at the port.
A second locked request from one cluster         Not allowed. The cluster waits for the
                                                 response of the first.
Locked operation and any other access to one     The other access is either complete
of its lines                                     before the global stop point or enters
                                                 after ``Resume``.
Snoop to a line whose writeback waits at a       The snoop is answered with the data and
stopped port                                     the later writeback is discarded by the
                                                 home.
``Abort(E)`` crosses ``Unlock(E)`` on the link   ``Unlock`` counts as commit. The core
                                                 gets exactly one response.
Completion behind a held posted write, drain     The write is pushed first, the completion
                                                 follows its completion.
Executor's MMIO completion behind a held posted  The completion passes with debt, a flush
write, hold                                      runs before ``Resume``.
Far atomics to one line                          Arrival order at the slice.
Far atomics to different lines                   Order is free.
Responses to different clusters                  Order is free.
Lock messages on one link                        In order, never lost or duplicated at
                                                 delivery, only delayed.
Lock messages from different sockets             Order is free, one per source socket per
                                                 cycle at each consumer.
================================================ ==========================================

Invariants
----------

The testbench checks these at all times:

* At most one holder in the system.
* No new request enters the fabric from a stopped cluster or root port (only
  writebacks until the port has drained, and the pushes and flushes above).
* No write to either line of a locked operation between its read and its write.
* Every stop ends in ``Resume``, or in a local-watchdog release that is logged.
* Every locked request is answered exactly once.

Latency
-------

On an idle four-socket system with the link at 100 cycles one way and the home
answering in 16 cycles, a locked operation from a cluster on a socket other than
the master, to a line homed on its own socket and uncached elsewhere, completes
within 6 link latencies plus 120 cycles (720 cycles), measured from the intake
accepting the request to the last agent released. This holds for uncacheable
single-line and split-line locks.

Flit layouts and codes
----------------------

Every flit is a packed structure of ``pls_pkg``. The fields below are listed
from the most significant end, with their widths in bits. A node (``node_t``)
is a socket number (2 bits) above an agent number (5 bits).

=============== ==== ==========================================================================
flit            bits fields
=============== ==== ==========================================================================
``fab_req_t``   959  ``op`` (4), ``attr`` (2), ``attr_hi`` (2), ``addr`` (52), ``src`` (7),
                     ``tag`` (6), ``byte_en`` (64), ``data`` (512), ``poison`` (1), ``amo`` (4),
                     ``size`` (3), ``operand`` (128), ``compare`` (128), ``tenant`` (6),
                     ``page_hi`` (40)
``fab_rsp_t``   151  ``dst`` (7), ``src`` (7), ``tag`` (6), ``status`` (3), ``result`` (128)
``fab_data_t``  599  ``kind`` (1), ``dst`` (7), ``src`` (7), ``tag`` (6), ``data`` (512),
                     ``byte_en`` (64), ``poison`` (1), ``debt`` (1)
``fab_snp_t``   61   ``op`` (2), ``line`` (46), ``src`` (7), ``tag`` (6)
``pcie_tlp_t``  652  ``stamp`` (16), ``addr`` (52), ``tag`` (6), ``byte_en`` (64), ``data`` (512),
                     ``poison`` (1), ``error`` (1)
``far_rd_t``    52   ``line`` (46), ``id`` (6)
``far_rdata_t`` 519  ``id`` (6), ``data`` (512), ``poison`` (1)
``far_wb_t``    559  ``line`` (46), ``data`` (512), ``poison`` (1)
``lock_msg_t``  79   ``mtype`` (4), ``src`` (2), ``epoch`` (8), ``requester`` (6), ``tenant`` (6),
                     ``lclass`` (2), ``cause`` (3), ``committed`` (1), ``debt`` (1),
                     ``stuck_valid`` (1), ``stuck_agent`` (5), ``local_limit`` (20),
                     ``link_limit`` (20)
``link_flit_t`` 98   ``msg_valid`` (1), ``replayed`` (1), ``seq`` (8), ``msg`` (79),
                     ``ack_valid`` (1), ``ack`` (8)
=============== ==== ==========================================================================

With eight sockets ``lock_msg_t`` is 81 bits and ``link_flit_t`` 100. ``src``
is 3 bits and ``requester`` 7, ``stuck_socket`` (``AbortAck``) and
``fault_socket`` (``Fault``) ride in the socket bits of ``requester``, and
``lost_type`` (``Fault``) in the low four bits of ``tenant``.

The opcodes, response status codes and message types are given in their own
tables above. The other encodings are these.

===================== ================= ===========================================================
field                 type              codes
===================== ================= ===========================================================
``attr``, ``attr_hi`` ``mem_attr_e``    0 ``AttrWriteBack``, 1 ``AttrUncached``, 2 ``AttrMmio``,
                                        3 undefined
``amo``               ``amo_op_e``      0 ``AmoAdd``, 1 ``AmoAnd``, 2 ``AmoOr``, 3 ``AmoXor``,
                                        4 ``AmoSmin``, 5 ``AmoSmax``, 6 ``AmoUmin``, 7 ``AmoUmax``,
                                        8 ``AmoSwap``, 9 ``AmoCas``
``size``              ``amo_size_e``    0 ``Size1``, 1 ``Size2``, 2 ``Size4``, 3 ``Size8``,
                                        4 ``Size16``
``kind``              ``data_kind_e``   0 ``DataRead``, 1 ``DataSnoop``
``op`` of a snoop     ``snp_op_e``      0 ``SnpInvalidate``, 1 ``SnpShared``
``lclass``            ``lock_class_e``  0 ``ClassUncached``, 1 ``ClassSplitLine``,
                                        2 ``ClassSplitPage``
``cause``             ``abort_cause_e`` 0 ``CauseNone``, 1 ``CauseStopTimeout``,
                                        2 ``CauseHoldTimeout``, 3 ``CauseFlushTimeout``,
                                        4 ``CauseLinkLoss``, 5 ``CausePeerRestart``,
                                        6 ``CauseLocalWatchdog``, 7 ``CauseAccessTimeout``
===================== ================= ===========================================================

Eight sockets
-------------

A copy built with ``GROUP_ENABLE`` at 1 carries the relay and the rules of
this section. With the default of 0 the group straps are ignored and nothing
below applies. An eight-socket build also needs ``+define+PLS_MAX_SOCKETS=8``,
which widens the socket number and gives the arbiter its second bank. Above
four sockets the link ports follow ``link_peer_i``, and up to four they stay
indexed by socket.

A system of more than four sockets is built from groups of at most four. The
copies of one group are joined one link per pair, as in a four-socket system.
Each group has a group master, and one group master is the system master. The
system master runs the arbiter, the global sequencer and the regulator as the
master of a single group does. Every other group master runs the relay
(``pls_group``), which is the master of its group toward the members and one
child toward the system master. A member of a relayed group cannot tell its
relay from a master, so everything said above for a socket holds for it
unchanged. The relay's own socket is a member of its group and reaches the
relay through the loopback.

Eight sockets are two groups of four. A four-socket build strapped as two groups
of two will run the relay without an eight-socket build.

Topology and straps
~~~~~~~~~~~~~~~~~~~

The straps are sampled in reset only, and every copy of a system must see the
same values.

=================== ============== ============================================
strap               width at eight meaning
                    sockets
=================== ============== ============================================
``socket_id_i``     3              This copy's socket number.
``master_socket_i`` 3              The system master.
``socket_group_i``  8 x 1          The group of each socket.
``group_master_i``  2 x 3          The group master of each group.
``link_peer_i``     4 x 3          The socket at the far end of each link port.
=================== ============== ============================================

A copy has one link port to every other member of its group, and a group
master has one more to each other group's master, so a copy has at most four
link ports. No link joins members of two groups unless both are group masters.
A port whose ``link_peer_i`` names the copy's own socket is unused. It sends
nothing, ignores what arrives on it and never goes down. A copy has no link to
a socket that none of its ports names, sends it nothing and reports its link as
not up.
A socket's master is its group master, and the system master's children are
the members of its own group and the other group masters. The system master
counts acknowledgements per child.

With eight sockets there are 128 requesters, and these fields widen:

================= ======== ===========================================
field             bits     note
================= ======== ===========================================
socket of a node  3        ``node_t`` is 8 bits
``src``           3
``requester``     7        socket times 16 plus cluster
``stuck_socket``  3        new, ``AbortAck`` only
``lost_type``     4        new, ``Fault`` only
``fault_socket``  3        new, ``Fault`` only
================= ======== ===========================================

Relay
~~~~~

=================== ============= =============================================
message             taken from    relay's action
=================== ============= =============================================
StopReq, Flush,     system master Forwarded unchanged to every member in the
Abort, Resume                     cycle after it is taken, and opens the
                                  collection of its epoch.
Grant, Deny         system master Forwarded to the socket of ``requester``.
Init                system master Starts every member over (see below).
LockReq             member        Queued for the system master.
Unlock              member        Forwarded to the system master unchanged.
StopAck, FlushAck,  member        Collected. One answer leaves for the group.
AbortAck
Init                member        Answered, reported as ``Fault``.
=================== ============= =============================================

The relay takes every message from the system master in the cycle it arrives,
whatever the credits of its member links. The copies for each member wait in
that member's own queue of 24 messages, which holds a ``Grant`` or ``Deny`` for
each of the member's 16 requesters and 8 broadcasts. A member's queue is
emptied when its link goes down, and a bound checker asserts that it never
overflows.

Upward, the relay keeps one queue of ``LockReq`` messages with one entry per
requester of its group. A ``LockReq`` leaves only while at least two credits of
the upward link stay free afterwards. The relay's acknowledgements, ``Unlock``,
``Fault`` and ``InitAck`` take any free credit and never wait behind a queued
``LockReq``. A member's ``Unlock`` is forwarded before any acknowledgement that
counts a later message of that member. The relay acknowledges a member's
message on its link as soon as it has taken it.

A ``StopReq(E)`` opens the collection of ``StopAck(E)``, a ``Flush(E)`` that of
``FlushAck(E)`` and an ``Abort(E)`` that of ``AbortAck(E)``. Each ends the
collection before it. When every member has answered, the relay sends one
answer of epoch E to the system master. Its ``AbortAck(E)`` carries:

* ``committed``, the OR of the members' ``committed``,
* ``debt``, the OR of the members' ``debt``,
* ``stuck_socket`` and ``stuck_agent``, taken from the lowest-numbered member
  whose ``AbortAck(E)`` named a stuck agent, with ``stuck_valid`` set if any did.

A socket that answers ``AbortAck`` for itself puts its own number in
``stuck_socket``. The error log of the system master takes the
socket of a stuck agent from ``stuck_socket``, not from ``src``.

The relay holds no request queue for arbitration and no watchdog of its own. It
never releases its group. Only a ``Resume`` from the system master, or each
socket's local watchdog, releases agents.

Fault
~~~~~

``Fault`` (``mtype`` 13) travels from a relay to the system master only.

================ ==========================================================
field            content
================ ==========================================================
``lost_type``    Type of the message that was replayed, or ``Init`` for a
                 restart of the member.
``epoch``        Epoch of the replayed message itself, 0 for ``Init``.
``fault_socket`` The member at the far end of the link.
================ ==========================================================

The relay sends ``Fault`` for every replay report on a member link, sent or
received, of a message that carries an epoch. The ``Fault`` of a replayed
member message is sent ahead of any answer that the message completes. A
replay of ``LockReq`` or ``Deny`` on a member link is logged by the relay and
not forwarded, and one of ``Init`` or ``InitAck`` is not reported (see
Messenger). The system master treats a ``Fault`` as a replay report of
``lost_type`` in ``epoch``, so it aborts that epoch with ``CauseLinkLoss`` if it
is still open, and otherwise only logs it. A replayed ``Fault`` is logged and
acted on once.

A member's ``Init``, whether from its restart or after its link to the relay
went down, is answered at once by the relay with ``InitAck`` and reported as
``Fault`` with ``lost_type`` ``Init``. The system master handles it as the
restart of ``fault_socket``. It drops that socket's queued requests, aborts an
open stop, hold or flush with ``CausePeerRestart``, and sends ``Resume`` to the
relay if no epoch is open. If the relay is collecting ``AbortAck(E)``, it clears
that member's answer and sends it ``Abort(E)`` again behind the ``InitAck``.

Restarts and link loss in the hierarchy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The system master restarts, or the link between a relay and the system
  master goes down. The relay takes the ``Init`` as its master's restart. It
  ends the collection it had open and forgets its epoch, drops every queued
  ``LockReq``, and sends ``Init`` to every member. Each member link starts over
  as after link down, and the relay's own socket gets ``Init`` through the
  loopback. Until a member answers ``InitAck`` the relay drops every message
  from it. The relay answers ``InitAck`` to the system master once every member
  has answered, or when its init wait expires. The ``Resume`` that follows is
  forwarded as any other.
* The relay's copy restarts, or the system master sees the link to a relay go
  down. The system master drops the queued requests of every socket of that
  group and aborts the open epoch with ``CausePeerRestart``. If it was already
  aborting, it sends ``Abort`` of that epoch to the relay again after
  ``InitAck``, and if no epoch was open it sends ``Resume``. The relay's new copy
  sends ``Init`` to every member, and every message for a member waits in that
  member's queue until the member has answered. ``Resume`` therefore reaches
  each member only after its ``InitAck``.
* A member restarts. See Fault above.

Every path from a relayed member to the system master crosses two links. With
more than one group the timers follow these rules in place of those of
Recovery and timers:

====================== ==================================================
timer                  rule with more than one group
====================== ==================================================
stop, hold and flush   Above ``link_timeout`` plus two link latencies.
relay's init wait      Exactly 6 x 2,048 + ``link_timeout``, whatever the
                       relay's ``init_timeout`` says.
system master's        Floor of 6 x 2,048 + 3 x ``link_timeout``, which
abort-ack limit and    exceeds the relay's init wait by a link timeout
init timeout           plus one link latency.
``local_limit``        The sum given in Recovery and timers with nine
                       times ``link_timeout`` in place of four.
``local_timeout``      Above the same sum plus twelve link latencies.
====================== ==================================================

Decisions
~~~~~~~~~

The architecture leaves the following points open. Each rule is modeled in the
two-level protocol model (lock protocol model notes, section Two-level model),
and rules 1, 2, 3 and 6 were found by its runs.

1. The relay drops and counts a member's ``StopAck``, ``FlushAck`` or
   ``AbortAck`` whose epoch is not the one it collects. Once it has taken
   ``Abort(E)`` it also drops ``StopAck(E)`` and ``FlushAck(E)``, including
   after it has answered ``AbortAck(E)``, because a socket can send its
   ``StopAck`` after its ``AbortAck``.
2. The system master takes a committed ``AbortAck(E)`` as the commit of E,
   with its ``debt``, whether or not ``Unlock(E)`` has arrived. An ``Unlock`` on
   its way to a relay is lost when the relay's copy restarts.
3. After a member restarts it can still receive ``StopReq``, ``Grant`` and
   ``Deny`` that the system master sent to its earlier copy before it took the
   ``Fault``. The intake rules of Restart of one socket apply. A ``StopReq`` or
   ``Deny`` without a waiting entry is dropped and counted, and a ``Grant(E)``
   without an entry selected in E is answered with ``Unlock(E)`` with ``debt``
   clear, whatever the stop state of the socket.
4. The relay forwards every ``Resume`` to all members, also one that the system
   master addressed to a restarted socket of the group. A running socket drops
   it as usual.
5. While the relay owes its master ``InitAck`` it sends no ``Fault``, because
   the system master has no epoch open and its ``Resume`` reaches every member.
   The replay is logged by the relay.
6. After the relay has sent ``Init`` to its members, every message for a member
   that has not yet answered waits in that member's queue, the relay's own
   socket included. Otherwise a ``StopReq`` that follows an expired init wait
   reaches the relay's own socket before its ``InitAck``, and its ``StopAck``
   is dropped as sent before the ``InitAck``.
7. The relay's init wait starts when it takes its master's ``Init``, and the
   system master's init wait and abort-ack limit start when it sends ``Init``
   or ``Abort``. The floors in the timer table above keep every wait longer
   than the way of its message down, the longest committed tail below it and
   the answer's way back.

The following rules were settled when the relay was built. They are not part
of the two-level protocol model.

8. The relay takes the messages of one cycle in a fixed order, every member's
   before the system master's. A member's last answer in the cycle of the
   master's next ``StopReq``, ``Flush``, ``Abort`` or ``Resume`` still completes
   the collection, and what members send in the cycle of the master's ``Init``
   is dropped with the relay's queues.
9. A member's ``Init`` ends its wait for ``InitAck`` as its ``InitAck`` does,
   because the member's new copy takes the relay's messages from then on.
10. A ``LockReq`` leaves the relay only while the link to the system master is
    up.
11. A replay report that finds 8 or more messages waiting in the relay's
    upward acknowledgement queue is logged and not sent as ``Fault``. The
    upward link is then slow, and the system master learns of the loss from
    the ``Fault`` messages ahead of it or from its own watchdogs.

The following rules were settled when the relay was joined to the other units
of a copy.

12. The system master counts every answer (``StopAck``, ``FlushAck``,
    ``AbortAck`` and ``InitAck``) per child. A relay answers for its whole
    group, and a socket that is neither a child nor the master itself is never
    waited for.
13. A copy sends a message for a socket that has no link of its own to that
    socket's group master. The system master's ``Grant`` and ``Deny`` for a
    relayed member, and ``Resume`` or ``Abort`` sent to restarted sockets,
    therefore go to the relay, which passes them on. A broadcast reaches the
    children only.
14. The system master takes a relay's ``Unlock`` as the holder's when the
    holder's socket is in the relay's group.
15. A ``Fault`` with ``lost_type`` ``Init`` is handled by the sequencer alone.
    It drops the queued requests of ``fault_socket``, aborts an open stop, hold
    or first flush with ``CausePeerRestart`` and sends ``Resume`` to the relay
    when no epoch is open. During an abort or the flush after it the system
    master does nothing more, because the relay asks the member again itself.
    During its own init phase it only drops the requests, since the
    ``Resume`` that ends the phase reaches the member through the relay.
    Such a ``Fault`` is not written to the error log, as a peer's ``Init`` is
    not either.
16. Every other ``Fault`` is handled by the recovery unit as a replay report of
    ``lost_type`` in ``epoch``. It is logged with cause ``CauseLinkLoss`` and
    ``fault_socket`` as the socket. A replay of the ``Fault`` message itself on
    the link from the relay is logged and never aborts, because its content is
    acted on when it is delivered.
17. A restart of a relay's copy, by its ``Init`` or by its link going down,
    drops the queued requests of every socket of its group. The sockets are
    collected in a mask and reach the arbiter one per cycle, lowest first.
18. With ``GROUP_ENABLE`` every copy puts its own number in ``stuck_socket``
    of its ``AbortAck``. The system master takes the socket of a stuck agent
    from ``stuck_socket`` only for an ``AbortAck`` that arrives from a relay.
19. The timer rules of Restarts and link loss in the hierarchy apply to a copy
    whose straps name sockets of both groups. The floor of the abort-ack limit
    and the init timeout is then 6 x 2,048 + 3 x ``link_timeout`` (13,824
    cycles with the default ``link_timeout``), also as their reset value, and
    ``local_limit`` counts nine link timeouts.
20. The group straps are sampled in every cycle of reset. Reset values that
    depend on them, such as the sequencer's init phase and the floors above,
    take the straps directly during reset.
21. A four-socket build with groups keeps one link port per socket, and every
    pair of copies must be joined as in a four-socket system, because each
    messenger starts every link after reset. A link between two sockets that
    are not neighbours in the groups carries only ``Init``, ``InitAck`` and
    acknowledgements. Such a link left unjoined replays its ``Init`` and goes
    down over and over, and each replay is logged.
22. A copy built with groups whose straps put every socket in one group runs
    as a copy without groups. It takes ``master_socket_i`` as its master,
    whatever ``group_master_i`` says, and its relay stays idle.
23. The units of a copy take messages only from the sockets that the copy
    reaches over links of their own. A link between two sockets that are not
    neighbours (rule 21) delivers ``Init`` and ``InitAck`` to the messenger
    alone, so its going down drops no queued request. A relayed member's restart
    reaches the system master as its relay's ``Fault``.
24. The system master takes a ``LockReq`` that a relay forwards for another
    member of its group as if it had arrived in that cycle on a link from the
    member's own socket. No link of that socket delivers lock messages to the
    system master, so the arbiter keeps one slot per requester, ranks the
    request among the arrivals of its cycle by the member's socket, and drops
    it with the member's socket. The ``Grant`` or ``Deny`` for it reaches the
    member through the relay by rule 13, and its ``Unlock`` is taken by rule 14.
    A relay never forwards a ``LockReq`` of a socket outside its group.
25. A member's ``Init`` report (``Fault`` with ``lost_type`` ``Init``) that the
    relay has not yet sent when it takes its master's ``Init`` is dropped with
    its queues. The relay then sends ``Init`` to every member itself and
    answers ``InitAck`` for the whole group, and by Decision 5 it sends no
    ``Fault`` while that ``InitAck`` is owed.
26. The relay's own socket takes the system master's messages from its member
    queue through the loopback, as a member takes them over its link. They
    reach its units after the relay's queue and the messenger's choice among
    its producers, with no fixed delay from their arrival at the copy. A
    request that the socket's ports take before its ``StopReq(E)`` has reached
    its units belongs to the traffic ahead of the stop, as at a member whose
    ``StopReq`` is still on its link. The socket's ports are closed before the
    relay's ``StopAck(E)`` leaves for the system master, because that answer
    waits for the socket's own ``StopAck(E)``.
