Pereira-SLU registers
=====================

Every copy of ``pls_top`` has its own register file behind its APB4 slave port.
Software sees the timer limits, the lock policy of each tenant, the regulator's
buckets, the error log, the interrupt and the event counters. The lock policies
act on every copy. The regulator and the arbiter work only on the master copy,
so their settings take effect there, and the grant, quiesce and abort counts
only move there.

Access
------

The slave runs on the fabric clock with 32-bit data and a 12-bit byte address.
Every transfer takes exactly one wait state: ``pready`` is low in the first
cycle of the access phase and high in the second. ``pprot`` is ignored.

* A write changes the bytes whose ``pstrb`` bit is set. Bits outside a
  register's fields read as zero and ignore writes.
* An address that is not word aligned or names no register, and a write to a
  read-only register, complete with ``pslverr`` and change nothing. A read of
  such an address returns zero.
* A write-one-to-clear bit is cleared by a one in an enabled byte. An event in
  the same cycle as the clear sets it again.
* While the copy is in reset ``pready`` is low, so no transfer completes. A
  transfer may start in the first cycle after reset.

Tenant window
-------------

Per-tenant state that does not fit the map is reached through ``TENANT_INDEX``
and the window registers at 0x084 to 0x0B4, which show the selected tenant. A
write of ``TENANT_INDEX`` is seen by the next transfer. The lock policies have
one register per tenant.

``TENANT_QUIESCED_LO`` and ``TENANT_QUIESCED_HI`` form a 64-bit counter. A read
of the low half latches the high half of the same value, and a read of the high
half returns the last latched value.

Regulator
---------

Each tenant has a lock bucket and a quiesce bucket. A bucket has a rate, a
depth, a mode and a signed level in 1/64 of a token. A token is one lock or one
quiesced cycle.

* Every 64 cycles the level of each bucket grows by its rate, up to its depth
  times 64. So a rate of R gives R/4096 tokens per cycle, and a quiesce rate of
  41 is a share of about 1% of all cycles.
* The sweep reads a tenant's level and adds the refill two cycles later. The
  refill is the rate, or the room left below the depth at the read if that is
  smaller. A charge that lands in the cycle of the read or in the two cycles
  after it is taken from the refilled level before the result saturates, so
  the bucket behaves as if it were refilled in the cycle of the read, and a
  level never ends above the depth.
* A grant takes 64 from the tenant's lock level. When a tenure ends (at
  ``Resume``), the cycles from ``StopReq`` to ``Resume`` times 64 are taken from
  the holder's quiesce level, aborted tenures included. Levels can go negative,
  and they saturate at the 32-bit signed limits.
* A bucket in mode off (0 or 3) is never charged and never blocks. It still
  refills, so it is full when a mode is set. Out of reset every level is 0, so a
  bucket set to throttle or deny blocks until its first refill.
* A bucket that is not positive in throttle mode (1) makes its tenant
  ineligible for grants. In deny mode (2) the tenant's arriving lock requests
  are answered ``RspFaultDeny``, and requests already queued are still granted.
* A new rate or depth takes effect when the sweep next reaches the tenant, at
  most 64 cycles later. A new mode takes effect within two cycles after the
  cycle in which its write completes (``pready`` high). A depth below
  the level brings the level down to the depth at that sweep.

A tenant in throttle mode on its quiesce bucket gets R/4096 of all cycles as
quiesced cycles, where R is its quiesce rate, provided it always has a request
waiting. A tenant that runs out of waiting requests takes only what it asks for.
Because a tenure is charged when it ends, the level drops below zero by the
tenure's length and the tenant stays ineligible until the refills bring it back
above zero. The depth therefore need not hold a tenure's charge. It caps what a
tenant saves while it waits for a grant or asks for nothing, and a refill above
the depth is lost. For a weighted share the depth must hold what a tenant gains
while it waits to be granted (R/4096 per cycle of waiting). A depth of 128
covers a wait of 2,000 cycles at a rate of 262 (6.4% of the cycles).

In a build without the regulator (``REG_ENABLE`` 0) every tenant is eligible, no
request is denied, and the regulator's registers read zero and ignore writes.

Error log and interrupt
-----------------------

The error log keeps the first error reported by the recovery unit in full and
counts the later ones in ``ERR_COUNT``, which saturates. A stuck agent that
fills in a logged ``Abort`` on the master sets ``AGENT``, ``AGENT_VALID`` and
``SOCKET`` of the entry and is not counted (Pereira-SLU port-level
specification, Errors). Writing one to ``ERR_STATUS.VALID`` clears the entry and
the count. An error reported in the same cycle as that write becomes the new
first entry. The cause codes are those of ``abort_cause_e`` (Pereira-SLU
port-level specification, Flit layouts and codes) and the agent is a local agent
number of the socket in ``ERR_INFO.SOCKET``. That socket is the sender for a
received ``Abort`` or ``AbortAck``, the far end of the link for a replay, and
the logging copy for every other error. In a copy built with groups it is the
``stuck_socket`` of an ``AbortAck`` from a relay and the ``fault_socket`` of a
relay's ``Fault``. ``SOCKET`` and ``REQUESTER`` are sized for eight sockets,
and their top bits read as 0 in a build of four.

``IRQ_STATUS`` records each interrupt source: ``ERROR`` on every error reported
to the log, first, later or filled in, and ``LINK_DOWN`` when the messenger
declares a link that was up down after ``LINK_DOWN_REPLAYS`` replays without
progress. A link whose ``Init`` is still unanswered is declared down again
after every such round, and that counts neither in ``LINK_DOWN`` nor in
``LINK_DOWN_COUNT``. A peer's restart, and a relay that starts its member links
over, set neither.
``IRQ_PENDING`` is ``IRQ_STATUS`` and ``IRQ_ENABLE``, and ``irq_o`` is high while
any bit of it is set.

Event counters
--------------

Counters are 32-bit, count from zero after reset, wrap, and are read only. The
per-tenant counts of denied, trapped and counted requests are those of the
copy's own intake. A request that the intake traps or counts is included in
every read of ``TENANT_TRAPPED`` or ``TENANT_COUNTED`` whose setup phase is 4 or
more cycles after the cycle in which the request was taken on its cluster port.

Far-atomic responses are counted as they are taken on ``hs_far_rsp``, per slice
and per status code, in both builds. The status codes are those of the
port-level specification (Response status).

Register table
--------------

.. BEGIN GENERATED REGISTER TABLE

.. Generated by scripts/regmap.py from doc/registers.toml. Do not edit.

============== =================== ====== ========== =========================================================================================== =====================================================================================================================================================================================================================================================================
offset         register            access reset      fields                                                                                      description
============== =================== ====== ========== =========================================================================================== =====================================================================================================================================================================================================================================================================
0x000          TIMER_LINK          RW     0x00000200 CYCLES [19:0]                                                                               Link timeout: oldest unacknowledged message age that starts a replay. The copy uses at most the link limit of the last StopReq it received.
0x004          TIMER_ACK_INTERVAL  RW     0x00000020 CYCLES [19:0]                                                                               Quiet cycles before a flit that carries only an acknowledgement.
0x008          LINK_DOWN_REPLAYS   RW     0x00000008 COUNT [3:0]                                                                                 Replays without progress before a link is down.
0x00C          TIMER_STOP          RW     0x00001000 CYCLES [19:0]                                                                               Stop watchdog, StopReq to the last StopAck.
0x010          TIMER_HOLD          RW     0x00001000 CYCLES [19:0]                                                                               Hold watchdog, Grant to Unlock, and the holder's commit deadline carried in Grant. A value above 16,384 reads back as written and is used as 16,384.
0x014          TIMER_FLUSH         RW     0x00001000 CYCLES [19:0]                                                                               Flush watchdog, Flush to the last FlushAck.
0x018          TIMER_ABORT_ACK     RW     0x00001000 CYCLES [19:0]                                                                               Abort-ack timeout, Abort to Resume without every AbortAck. The master uses at least 6 x 2,048 + TIMER_LINK.
0x01C          TIMER_LOCAL         RW     0x00008000 CYCLES [19:0]                                                                               Local watchdog, stop to a release without Resume. The copy uses at least the local limit of the last StopReq it received.
0x020          TIMER_INIT          RW     0x00001000 CYCLES [19:0]                                                                               Time the master waits for InitAck after its reset. The master waits at least 2 x TIMER_LINK + 16,384 + 6 x 2,048.
0x024          TIMER_SETTLE        RW     0x00000400 CYCLES [19:0]                                                                               Settle time of the shims after reset.
0x028          TIMER_ACCESS        RW     0x00000400 CYCLES [19:0]                                                                               Time limit of each MMIO access of the executor. A value above 2,048 reads back as written and is used as 2,048.
0x040          IRQ_STATUS          W1C    0x00000000 ERROR [0], LINK_DOWN [1]                                                                    Interrupt sources seen since last cleared.
0x044          IRQ_ENABLE          RW     0x00000000 ERROR [0], LINK_DOWN [1]                                                                    Interrupt enables, one per source.
0x048          IRQ_PENDING         RO     0x00000000 ERROR [0], LINK_DOWN [1]                                                                    Status and enable. irq_o is high while any bit is set.
0x050          ERR_STATUS          W1C    0x00000000 VALID [0]                                                                                   The log holds an error. Writing one clears the entry and the count.
0x054          ERR_INFO            RO     0x00000000 CAUSE [2:0], SOCKET [6:4], REQUESTER [14:8], EPOCH [23:16], AGENT [28:24], AGENT_VALID [31] First error: cause, socket, requester, epoch and agent.
0x058          ERR_ADDR_LO         RO     0x00000000 ADDR [31:0]                                                                                 First error: address bits 31 to 0.
0x05C          ERR_ADDR_HI         RO     0x00000000 ADDR [19:0]                                                                                 First error: address bits 51 to 32.
0x060          ERR_COUNT           RO     0x00000000 COUNT [31:0]                                                                                Errors after the first, saturating at all ones.
0x080          TENANT_INDEX        RW     0x00000000 TENANT [5:0]                                                                                Tenant shown in the window registers 0x084 to 0x0B4.
0x084          LOCK_RATE           RW     0x00000000 RATE [15:0]                                                                                 Lock bucket refill in 1/64 lock per 64 cycles. Window. Zero without the regulator.
0x088          LOCK_DEPTH          RW     0x00000000 DEPTH [23:0]                                                                                Lock bucket depth in locks. Window. Zero without the regulator.
0x08C          QUIESCE_RATE        RW     0x00000000 RATE [15:0]                                                                                 Quiesce bucket refill in 1/64 cycle per 64 cycles. Window. Zero without the regulator.
0x090          QUIESCE_DEPTH       RW     0x00000000 DEPTH [23:0]                                                                                Quiesce bucket depth in quiesced cycles. Window. Zero without the regulator.
0x094          BUCKET_MODE         RW     0x00000000 LOCK [1:0], QUIESCE [9:8]                                                                   Bucket modes: 0 off, 1 throttle, 2 deny, 3 off. Window. Zero without the regulator.
0x098          LOCK_LEVEL          RO     0x00000000 LEVEL [31:0]                                                                                Lock bucket level, signed, in 1/64 lock. Window. Zero without the regulator.
0x09C          QUIESCE_LEVEL       RO     0x00000000 LEVEL [31:0]                                                                                Quiesce bucket level, signed, in 1/64 cycle. Window. Zero without the regulator.
0x0A0          TENANT_GRANTED      RO     0x00000000 COUNT [31:0]                                                                                Locks granted to the tenant (master copy). Window.
0x0A4          TENANT_DENIED       RO     0x00000000 COUNT [31:0]                                                                                Locked requests of this socket answered RspFaultDeny. Window.
0x0A8          TENANT_TRAPPED      RO     0x00000000 COUNT [31:0]                                                                                Locked requests of this socket trapped by the policy. Window.
0x0AC          TENANT_COUNTED      RO     0x00000000 COUNT [31:0]                                                                                Locked requests of this socket counted by the policy. Window.
0x0B0          TENANT_QUIESCED_LO  RO     0x00000000 CYCLES [31:0]                                                                               Quiesced cycles charged to the tenant, bits 31 to 0. A read latches bits 63 to 32. Window.
0x0B4          TENANT_QUIESCED_HI  RO     0x00000000 CYCLES [31:0]                                                                               Bits 63 to 32 latched by the last read of TENANT_QUIESCED_LO. Window.
0x100 to 0x1FC POLICY[n]           RW     0x00000000 UNCACHED [1:0], SPLIT_LINE [3:2], SPLIT_PAGE [5:4]                                          Lock policy of tenant n per class: 0 allow, 1 count, 2 trap, 3 trap.
0x200          ABORT_STOP_TIMEOUT  RO     0x00000000 COUNT [31:0]                                                                                Aborts sent with cause stop timeout (master copy).
0x204          ABORT_HOLD_TIMEOUT  RO     0x00000000 COUNT [31:0]                                                                                Aborts sent with cause hold timeout.
0x208          ABORT_FLUSH_TIMEOUT RO     0x00000000 COUNT [31:0]                                                                                Aborts sent with cause flush timeout.
0x20C          ABORT_LINK_LOSS     RO     0x00000000 COUNT [31:0]                                                                                Aborts sent with cause link loss.
0x210          ABORT_PEER_RESTART  RO     0x00000000 COUNT [31:0]                                                                                Aborts sent with cause peer restart.
0x220 to 0x22C REPLAY_COUNT[n]     RO     0x00000000 COUNT [31:0]                                                                                Replay reports of the link to socket n. With eight sockets entry n counts the link to socket n for n below 4, and links to sockets 4 to 7 have no counter.
0x230 to 0x23C LINK_DOWN_COUNT[n]  RO     0x00000000 COUNT [31:0]                                                                                Times the messenger declared the link to socket n down from up, after LINK_DOWN_REPLAYS replays without progress. A peer's restart does not count. With eight sockets entry n counts the link to socket n for n below 4, and links to sockets 4 to 7 have no counter.
0x240          STALE_INTAKE        RO     0x00000000 COUNT [31:0]                                                                                StopReq or Deny that found no waiting intake entry, Grant that found no selected one, or Abort that found none selected, granted or executing.
0x244          STALE_SEQ           RO     0x00000000 COUNT [31:0]                                                                                Messages to the sequencer of an epoch that is not open.
0x248          STALE_LOCAL         RO     0x00000000 COUNT [31:0]                                                                                Messages to the local stop controller of an epoch that is not open.
0x24C          UNEXPECTED_SEQ      RO     0x00000000 COUNT [31:0]                                                                                Messages to the sequencer of the open epoch in the wrong phase or from the wrong sender.
0x250          UNEXPECTED_LOCAL    RO     0x00000000 COUNT [31:0]                                                                                Messages to the local stop controller of the open epoch in the wrong phase.
0x254          STRAY_COMPLETIONS   RO     0x00000000 COUNT [31:0]                                                                                Executor responses and data flits that matched no access.
0x260 to 0x26C FAR_SLICE_COUNT[n]  RO     0x00000000 COUNT [31:0]                                                                                Far-atomic responses sent by home slice n.
0x270 to 0x288 FAR_STATUS_COUNT[n] RO     0x00000000 COUNT [31:0]                                                                                Far-atomic responses of all slices with status code n.
============== =================== ====== ========== =========================================================================================== =====================================================================================================================================================================================================================================================================

.. END GENERATED REGISTER TABLE
