Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan later added the cases
marked R, and a review of the later units and of the rules changed after the
code review added DR12 to DR16. DR17 was found in testing the landed design, by
failing seeds of the reset tests. DR18 to DR20 were found outside the reviews.
DR18 was found by a failing random seed, and DR19 and DR20 by reading the
recovery rules against the code. Each row gives the failing case against the
plan, its severity, the fix now in the design, and the test or run that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - DR1
     - A far atomic forwarded just before a stop is refused by an engine that
       stops with its slice. The cluster never drains and the stop times out on
       ordinary traffic.
     - high
     - Home slices and far-atomics engines are targets and are never stopped. A
       slice stops only its own traffic.
     - ``far_quiesce``
   * - DR2
     - A chain capped at 16 atomics makes back-to-back adds to one line run at one
       every 3 to 4 cycles, and an add arriving as a chain closes can join a chain
       whose write-back has gone, losing its update.
     - high
     - No cap. A chain closes when nothing waits or the home wants the line, and
       its tag is closed in the cycle the close is decided.
     - ``far_close`` and ``far_chain``, the far unit tests ``close`` and
       ``chain``, and the engine's bound checker
   * - DR3
     - One request channel to the home cannot carry a line read and a write-back
       per cycle, so distinct-line atomics run at half rate.
     - high
     - Separate read and write-back channels, one of each per cycle.
     - ``far_rate``, ``far_close`` and the far unit tests ``rate`` and ``same_cycle``
   * - DR4
     - A completion passes a held posted write after the stop, and a core reads
       stale data from its own cache.
     - high
     - During the drain a completion pushes the write ahead of it. During the hold
       only the executor's MMIO completion passes, with debt, a flush before
       ``Resume`` and the core's result held until then.
     - ``posted_cpl_stop``, ``locked_mmio_flush``
   * - DR5
     - A read forwarded before the stop needs a victim writeback to take its
       fill, the writeback is blocked, and the stop times out.
     - high
     - Writebacks have their own channel and flow until the port has drained.
     - ``full_wb_stop``
   * - DR6
     - The hold watchdog fires as the holder commits. The abort faults the core's
       next locked request or sends a second response.
     - high
     - The holder answers once. Intake entries carry their epoch, ``AbortAck``
       says committed or not, and an ``Unlock`` during an abort is a commit.
     - ``abort_unlock``
   * - DR7
     - A lost ``LockReq`` aborts an unrelated holder and leaves its requester
       waiting. A lost ``Resume`` aborts the next epoch or leaves a socket
       stopped.
     - high
     - Links replay unacknowledged messages. A replay aborts only the epoch of the
       lost message, if still open.
     - ``link_fault`` (``LockReq``, ``StopReq``, ``StopAck``, ``Grant``,
       ``Unlock`` and ``Resume``), ``fault_flush_abort`` (``Flush``,
       ``FlushAck``, ``Abort`` and ``AbortAck``) and ``deny_fault``
       (``Deny``), each message dropped and duplicated, and
       ``link_loss_stale``
   * - DR8
     - A socket reset during another's hold leaves reset with its agents running
       and writes the locked line. Its shims' counters restart while old requests
       are in flight.
     - high
     - A copy leaves reset stopped and is released only by ``Resume`` or its local
       watchdog. The master aborts the open epoch. Shims track by tag and wait a
       settle time.
     - ``reset_master``, ``reset_holder``, ``reset_other``
   * - DR9
     - A posted write never completes in the flush, or a ``FlushAck`` is lost, and
       the master never sends ``Resume``.
     - high
     - Flush watchdog with its own abort cause, and a stated order of all timers.
     - ``fault_flush_abort`` (lost and duplicated ``FlushAck``), ``flush_stuck``,
       ``flush_abort +flush_timeout``
   * - DR10
     - With weighted budgets a tenant with many requesters and a small share waits
       far longer than 64 tenures, and a 5% relative tolerance is out of reach for
       shares under about 5%.
     - medium
     - Fairness and weighted shares are tested in separate runs, the weighted run
       with a few tenants of at least 5% share each.
     - ``contention`` and ``fairness`` (all tenants eligible), and
       ``weighted_share`` (every share within 2.83% of its programmed share),
       the last two in ``make long``
   * - DR11
     - The latency budget left out broadcast serialization and the split lock's
       second write.
     - low
     - Broadcasts enter every link in one cycle, acknowledgements are taken one
       per socket per cycle, and single-line and split-line locks are budgeted
       separately.
     - ``latency``
   * - R1
     - A device streams posted writes while a core's MMIO read to it is
       outstanding. The held writes exhaust its posted credits, the read's
       completion queues behind them, and the drain never ends.
     - high
     - A root port keeps forwarding posted writes while any non-executor read it
       passed is outstanding, and keeps accepting posted writes into a 16-entry
       hold buffer while stopped.
     - ``dma_fill_posted``, ioshim unit tests ``drain_hold`` and ``drain_push``
   * - R2
     - A cluster that has drained evicts a line covered by a split lock. The
       executor's read snoops it, and either waits for a writeback that cannot
       move, or the old writeback lands after ``Resume`` over the lock's result.
     - high
     - A snoop that hits a blocked writeback is answered with its data, and the
       home discards a writeback from a node that no longer owns the line.
     - ``snoop_blocked_wb``
   * - R3
     - The read that confirms an MMIO lock's write reads the written address and
       clears a read-to-clear register or pops a FIFO port.
     - high
     - The confirming access is a zero-length read with no byte enabled.
     - ``confirm_rc``
   * - R4
     - A stopped home slice cannot back-invalidate a directory victim that a
       forwarded read needs, so the read never completes.
     - high
     - A slice stops only spontaneous traffic. Back-invalidations that an
       accepted request needs always proceed.
     - ``dir_overflow_stop``
   * - R5
     - An aborted lock's single write is still in flight at ``AbortAck``. The next
       lock reads the line, the old write lands, and atomicity breaks silently.
     - high
     - ``AbortAck`` waits for every outstanding executor access, and an idle
       executor is part of each socket's ``StopAck`` condition.
     - ``abort_unlock``, and the executor's checker (abort answered only with nothing outstanding)
   * - R6
     - A slice's copy is reset during a far-atomic chain. The home keeps the line
       held for a write-back that never comes, or drops the hold and loses an
       answered update.
     - high
     - The home slice records each atomic's requester and tag. On the copy's
       reset it answers unfinished atomics with a poison fault, poisons the lines
       held for write-back and releases them.
     - ``far_reset``, far unit test ``reset``
   * - DR12
     - A cluster with nothing outstanding offers an uncacheable write in the
       cycle stop arrives while the fabric holds ready low. The port acknowledges
       with the offer open, and the write lands inside the lock.
     - high
     - An offer held open to the fabric counts as outstanding, and both the
       writeback close and the acknowledgement wait for it. An offer held open
       to the intake is not waited on.
     - ``stop_offer``, and ``evict_storm`` for the writeback close
   * - DR13
     - A locked read of a FIFO-pop register has executed at the device when
       ``Abort`` arrives. The popped entry is lost, or the core gets a second
       response, and a committed tail with a stuck device has no time bound.
     - high
     - Issuing the MMIO read is the commit point. The executor finishes the lock
       under an abort, each MMIO access has its own timeout with an error status
       and a log entry, and the master's abort-ack limit is at least six access
       limits plus the link timeout (DR20, H1).
     - ``mmio_commit``, ``mmio_dead``
   * - DR14
     - A committed MMIO lock whose completion passed a held posted write meets
       an abort. No ``Unlock`` carries the debt, ``Resume`` follows without a
       flush, and the core reads stale DMA data.
     - high
     - ``AbortAck`` reports order debt, the sequencer runs the flush before
       ``Resume``, and the executor keeps the result until ``Resume``.
     - ``mmio_debt_abort``, ``fault_flush_abort`` and ``flush_stuck`` at 4 sockets (``AbortAck`` carries the debt of the executor and of the root ports), ``flush_abort``
   * - DR15
     - A split lock of a cacheable line and an MMIO line is aborted after the
       cacheable line is written, and the split rule poisons a correctly written
       line of a lock that committed at the device.
     - high
     - The MMIO read is issued only after the other line's read returned clean.
       After it both writes complete in address order and nothing is poisoned.
     - ``split_mmio_abort``, ``split_mmio_poison``
   * - DR16
     - The master's hold limit is raised, then another copy is reset alone and
       its local watchdog returns to the default. A long hold outlasts it and a
       cluster of that socket writes the locked line.
     - high
     - The master latches its limits at ``StopReq``, which carries the derived
       local-watchdog limit, and each socket arms its watchdog with the larger of
       that and its own register.
     - ``hold_limit_reset``
   * - DR17
     - A cluster of socket 0 has an MMIO read outstanding at a root port of
       socket 1, and socket 1 resets. The root port's copy drops the read, no
       completion ever comes, socket 0's cluster port never drains, and every
       later stop ends in a stop timeout.
     - high
     - The fabric completes every forwarded request, with an error completion
       within its completion timeout when the target copy resets. A shim counts
       it as drained and writes off nothing by itself. The specification states
       it as the fabric's duty and the fabric model does it.
     - ``reset_mmio_target``, ``reset_mmio_master``, ``reset_mmio_in_stop``,
       and the seeds 104673 and 596242 of ``reset_other`` at 2 sockets (also
       with ``+owed_random``) and 464370 of ``reset_holder`` at 4 sockets
   * - DR18
     - A locked MMIO read expires at the executor while its completion is held
       behind posted writes. The completion returns in a later epoch, passes
       held writes with order debt that no ``Unlock`` reports, and that epoch
       resumes without a flush.
     - high
     - An executor read still held or outstanding at a root port in a cycle
       with stop low has expired. The port drops its completion without debt.
     - ``traffic_quiesce 4 41``, the root-port shim unit test ``hold_debt``
   * - DR19
     - An abort cuts a flush phase short while flushed writes are still in the
       fabric. The flush counted as done, so ``Resume`` and the core's result
       passed posted writes that were not yet visible.
     - high
     - A flush cut by an abort counts as not run. The master sends ``Flush``
       again after the last ``AbortAck``, and that flush is never aborted. It
       ends on every ``FlushAck`` or on the flush watchdog.
     - ``flush_abort``, ``flush_abort +flush_timeout``
   * - DR20
     - A split lock over two MMIO lines has six timed accesses after its commit
       point. The abort-ack limit at reset (4,096 cycles) is shorter than that
       tail (6,544 cycles), so the master resumes while the executor still
       accesses the device.
     - high
     - The master latches the larger of ``TIMER_ABORT_ACK`` and six access
       timeouts plus the link timeout, and the local limit carried in
       ``StopReq`` adds that floor. Since H1 the floor takes the access
       limit's hardware maximum of 2,048 cycles in place of the master's
       ``TIMER_ACCESS``.
     - ``abort_tail``

Review of the restart rules
---------------------------

Reading the known issues of the design then released showed two faults in the
master's restart (C1, C2). The fix was reviewed once by a reviewer who had only
the requirements and the plan. It found a fault in the first form of the fix
(R3) and four more (R1, R2, R4, R5). The rules of the specification's section
Restart of the master fix all seven in the four-socket build. Their form at
each level of the eight-socket hierarchy is not built yet (see the known
issues). Every covering test below was run once on a copy of the RTL with its
rule taken out. Those copies are deliberate test bugs, listed with their
results in ``dv/mutants/nofix.tsv`` and never applied to the product.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - C1
     - A peer's ``Unlock`` of epoch 1 is lost just before the master resets.
       The init timeout expires, the master opens its new epoch 1 with its
       holder on that peer, and the replayed old ``Unlock`` is taken as the
       new epoch's commit, so ``Resume`` releases every agent during the hold.
       A stale ``StopAck`` counts a running socket as stopped in the same way.
     - high
     - Link resynchronization. After its reset a receiver takes only the
       peer's ``Init`` or the ``InitAck`` of its own ``Init``, and numbering
       restarts there. A peer drops its queued and replayed messages toward
       the master at the master's ``Init`` and sends nothing of an epoch
       opened before it.
     - ``resync_old_unlock`` and ``resync_old_stopack`` at 2 sockets hold the
       old message across the restart into a new epoch of the same number.
       ``init_crossing`` and ``resync_lockreq`` move a ``LockReq`` across the
       ``Init``. These system tests do not show C1 without its fix. Without
       the peer's fence the messenger's checker stops both ``resync_old``
       tests, but their own checks pass (NF-C1-1 to NF-C1-3). With the fence
       and the receiver's rule both taken out and the messenger's checker
       removed, both still pass (NF-C1-5): the held message carries the
       peer's next sequence number, which the restarted receiver does not
       expect. The fault needs the peer's numbering to meet the receiver's,
       as at the wrap (R5). The messenger unit tests ``init_fence`` and
       ``wrap_restart`` fail on their own checks without the fence and
       without the receiver's rule (NF-C1-4, NF-R5-1).
   * - C2
     - The master's ``Init`` to a peer whose executor holds a ``Grant`` and
       has not committed is lost and replayed. The executor commits up to one
       link timeout later than the init floor covers, the floor expires in
       its tail, and another agent writes the line between its read and
       write. If the link goes down the ``Init`` never arrives.
     - high
     - Commit deadline from the hold limit carried in ``Grant``, clamped to
       16,384 cycles. The init floor is the link timeout, the hold maximum,
       six access maxima and the link timeout (29,696 cycles by default).
     - ``init_floor_link_down`` (the holder cut off after its ``Grant``,
       commits late, and its write is slow) fails without the raised floor
       with a master write inside the hold (NF-C2-2). ``commit_deadline``
       fails without the deadline: the core gets ``RspOk`` and the line is
       written (NF-C2-3). ``init_floor_lost_init`` passes without either
       fix, because the peer answers the replayed ``Init`` only after its
       tail (NF-C2-1, NF-C2-4), so it does not cover C2 alone.
   * - R1
     - A peer finishes a committed MMIO tail after the master's reset. Its
       completion passed posted writes held at another root port, ``InitAck``
       carries no debt and the init phase has no flush, so the core gets its
       result and reads stale DMA data.
     - high
     - ``InitAck`` carries ``committed`` and ``debt``. The executor keeps the
       result until ``Resume``, and the init phase flushes when an
       ``InitAck`` reports debt and at every socket when the init timeout
       expires.
     - ``init_debt_flush`` at 2 sockets (and at 4 in ``make long``) fails
       without the debt in ``InitAck`` and the init flush, and without the
       flush alone: the core gets its result with 4 older posted writes not
       yet visible (NF-R1-1, NF-R1-2).
   * - R2
     - During the master's init phase a third socket restarts. No epoch is
       open, so the master sends it ``Resume`` at once, and its agents write a
       register that a peer read in its committed tail.
     - high
     - The master releases no socket before the init phase's ``Resume``, a
       socket that restarts during the init phase included.
     - ``init_third_restart`` at 4 sockets, seeds 302 and 307, fails without
       the rule: a cluster of the third socket writes the second MMIO line
       before the lock's last write (NF-R2-1, NF-R2-2).
   * - R3
     - The first fix of C2 let the executor commit up to the hardware maximum
       of the hold limit after ``Grant``. With a programmed hold limit far
       below it, the local watchdogs release their sockets while a holder
       cut off from the master can still commit.
     - high
     - ``Grant`` carries the master's latched hold limit, and the executor's
       deadline is that limit. Only the init floor uses the hardware maximum.
     - ``commit_deadline_cut`` at 2 sockets (small hold limit, the holder's
       link cut after ``Grant``, its read slow) fails with the deadline at
       the maximum: the commit lands after the master's own write (NF-R3-1).
   * - R4
     - Another socket's restart aborts an epoch while the holder's link
       fails. The master declares that link down, excuses the holder and
       releases everyone else at the abort-ack limit, and the holder, which
       heard nothing, commits later and writes the line.
     - high
     - When the holder's socket is excused, ``Resume`` waits until its
       ``Grant`` plus the link timeout, its hold limit, six access maxima and
       the link timeout.
     - ``unreachable_holder`` at 4 sockets, seeds 303 and 308 (slow read),
       fails without the wait: ``Resume`` leaves 4,180 cycles before the
       bound, and with the slow read a cluster's write lands before the
       lock's (NF-R4-1).
   * - R5
     - The peer's sequence numbers have wrapped to 0 when the master resets.
       The restarted receiver, expecting 0, takes the old ``StopAck`` and
       ``Unlock`` and then drops the peer's new ``InitAck`` and ``LockReq``
       as duplicates. The request is never answered.
     - high (hang)
     - Link resynchronization, as C1.
     - The messenger model's ``link_wrap`` configurations start each stream at
       any sequence number (``make model``), and fail at 1,451 states with a
       receiver that expects 0 after its reset. The messenger unit test
       ``wrap_restart`` fails on its own check without the receiver's rule
       (NF-R5-1).

Checking the restart rules in the flat lock model found one more case
(counterexample 8 of the model notes). A socket commits epoch 1 and its
``Unlock`` is lost in the master's restart. The restarted master opens a new
epoch 1, loses that epoch's ``StopReq`` to the socket in a link drop and aborts
it, and the socket's ``AbortAck(1)`` reports the old commit, which the master
takes as the commit of the new epoch. The executor now forgets a sent
``Unlock`` when it takes ``StopReq`` or the master's ``Init``. The test
``restart_old_commit`` at 2 sockets fails without that change, on the
reference model's check of ``committed`` (NF-CE8-1). No port of the block shows
the wrong commit in that test, because the master's own cluster is answered
before its ``Grant`` either way.

Review of the eight-socket plan
-------------------------------

The plan for eight sockets under a two-level lock master, and for the floor of
the init timeout, was reviewed by one reviewer who had only the requirements
and the plan. It recomputed the eight-socket latency target (12 x 100 + 6 x 8 +
120 = 1,368 of 1,400 cycles) and the 128-tenure bound and found both sound. It
found five faults. H1 applies to the four-socket build and is fixed in it. H4
concerns the two-bank arbiter, which is built and tested at eight sockets. H2,
H3 and H5 concern the relay. The relay is built and passes its unit tests. On
the two-groups-of-two build, ``group_init_floor`` covers the relayed form of
H1, ``group_deny_burst`` covers H2 and ``group_lockreq_burst`` covers H3, and
all three pass on the relay's RTL as merged at commit 0f4a4c8. H5's fix is
built in both builds, and its covering lines pass.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - H1
     - A copy's ``TIMER_ACCESS`` is programmed to four times its reset value.
       It commits a locked MMIO read, and the master resets and comes back at
       its reset values. Its init floor, taken from its own register, expires
       during the peer's committed tail. Its ``Resume`` releases another
       cluster, which writes the register before the locked write. The same
       happens without a restart when the master's own access timeout is the
       smaller one, and after a relay's reset.
     - high
     - The executor uses at most 2,048 cycles as its access limit, and the
       master takes the abort-ack and init floors from that maximum, 6 x 2,048
       plus its ``link_timeout``. The floors then hold whatever the registers
       of any copy say, and in the first cycle after a reset.
     - ``init_floor`` at 2 sockets (and at 4 in ``make long``), with a peer
       ``TIMER_ACCESS`` above the master's, and ``init_timeout``, whose init
       phase ends on the floor. ``init_floor`` failed on a copy of the RTL
       without the floor. Testing it also showed that a peer answered ``Init``
       between two accesses of its committed tail, so the executor now counts
       as busy from its commit point to its last access. The relayed member's
       case is ``group_init_floor`` on the two-groups-of-two build, with the
       lock on socket 3 and its ``TIMER_ACCESS`` above the system master's,
       which passes.
   * - H2
     - A member link of the relayed group is out of credits after a dropped
       message while 16 ``Deny`` messages queue for it. The relay cannot take
       the system master's next ``StopReq``, the link between the group masters
       is not acknowledged, and the system master replays it and aborts an
       epoch for a loss that did not happen, or declares that link down.
     - medium
     - The relay takes every message from the system master in its cycle.
       Downward copies wait in one queue per member, sized for its
       requesters' ``Grant`` and ``Deny`` messages plus the broadcasts that
       arrive while its link is being declared down, with an overflow
       assertion, and the queue is emptied when the link goes down.
     - Relay unit tests ``depth`` (a stalled member gets 16 ``Deny`` and 12
       broadcasts, all delivered in order) and ``member_down``, which pass at
       four and eight sockets. On the two-groups-of-two build,
       ``group_deny_burst`` loses the first of 16 ``Deny`` messages to socket
       3 and brings a ``StopReq`` while that link waits for its replay. It
       passes, with no replay or ``Init`` between the group masters, no
       ``Fault`` and no abort. The system line ``group_loss_member`` (seeds
       204 and 205) passes on the same merge.
   * - H3
     - About 64 ``LockReq`` messages wait in the relay's upward queue when the
       system master resets. The members fault those requests on the relay's
       ``Init`` and issue them again, so two ``LockReq`` messages per
       requester arrive, the queue overflows its bound, acknowledgements wait
       behind stale requests, and each stale one costs a full tenure.
     - medium
     - The relay drops every queued ``LockReq`` on its master's ``Init`` or
       when its upward link goes down, drops a member's ``LockReq`` messages
       sent before that member's ``InitAck``, and keeps two upward credits for
       acknowledgements, ``Unlock`` and ``Fault``.
     - Relay unit tests ``master_init``, ``upward_down``, ``init_offer`` and
       ``room``, which pass at four and eight sockets. The system line
       ``group_reset_master`` showed a ``LockReq`` held on the relay's
       ``msg_tx`` at the master's ``Init`` reaching the new copy, which the
       relay's send stage now drops. With the reference model brought to
       Decision 25 it passes (seed 210). On the two-groups-of-two build,
       ``group_lockreq_burst`` has all 32 requesters of the relayed group ask
       for the lock and resets the system master while 8 of socket 3's
       ``LockReq`` messages wait in the relay. It passes, with every faulted
       request served once issued again and every tenure after the reset
       serving one of them.
   * - H4
     - A throttled tenant's request in bank 0 waits past the range of the
       arrival stamp. When the tenant becomes eligible, the modular compare
       reads it as newer than every fresh head of bank 1, and bank 1 wins
       every pick while 63 eligible requesters of bank 0 wait.
     - medium
     - Each slot counts the tenures its request has waited, saturating. A
       saturated head is older than any unsaturated one, and two saturated
       heads rotate.
     - Unit tests ``stale_head`` and ``stale_both`` of ``arb_banks``, and the
       proofs ``arb_banks_order`` and ``arb_banks_cover`` at a 2-bit count.
   * - H5
     - A relay's link timeout is set above the system master's. A ``StopReq``
       lost on a member link is replayed late, and the system master's stop
       watchdog fires first, so the error log names a stop timeout, not link
       loss. The same holds for a lost ``Grant`` or ``Flush``, and for a
       member's link in a single group.
     - low
     - ``StopReq`` carries the master's latched link timeout, and every copy
       uses the smaller of that and its own register on its links.
     - ``group_link_timeout`` on the two-groups-of-two build (``make
       group``): the relay's ``TIMER_LINK`` is twice the stop timeout and its
       first ``StopReq`` to socket 3 is lost. Before the fix the relay
       replayed 8,194 cycles after the loss and the epoch aborted with
       ``CauseStopTimeout``. It passes with the fix. ``link_limit_stopreq`` at
       4 sockets (seeds 304 and 305) gives a peer a ``TIMER_LINK`` above the
       master's and loses a ``StopReq`` and a ``StopAck``, and the log must
       name link loss. Without the carried limit the lost ``StopAck`` is
       replayed 8,194 cycles late and the epoch aborts with
       ``CauseStopTimeout`` (NF-H5-1).
