Known issues
============

The release candidate is the four-socket default build of ``pls_top``
(``GROUP_ENABLE`` at 0). The eight-socket feature is built from the same RTL
behind ``GROUP_ENABLE`` and is not part of release 1.0. A measured figure
below names the make target that measured it, and its commit where that was
recorded.

Targets missed
--------------

* The whole CI run misses both of its limits pinned to 2 cores
  (``taskset -c 0,1 .ci/run``, a clean clone, an empty HOME). The better of
  two runs took 60.3 minutes (3,618 s) and 7,232 s of processor time on commit
  ``fda13de``, against 60 minutes and 6,000 s, and the second, on ``a1ccd85``
  with the same RTL and tests, took 64.4 minutes and 7,709 s. Both passed, 481
  checks and none failed. The stages that did not change since the last
  measurement (lint, elaboration and the proofs) took about 45% more
  processor time than there in the better run and 9% to 27% more in the
  second, so much of the rise is the machine's, but no
  stage was trimmed and the run was not measured on another machine. It also
  misses its 30-minute aim on 2 cores. The 8-core figure (17.2 minutes,
  commit ``347b7b1``) was not measured again. The stages of the better run
  took:

  .. list-table::
     :header-rows: 1
     :widths: 40 20 20

     * - stage
       - wall time
       - processor time
     * - lint
       - 136 s
       - 50 s
     * - elaboration
       - 170 s
       - 67 s
     * - proofs (beside the test stage)
       - 350 s
       - 132 s
     * - test, with coverage
       - 3,184 s
       - 4,724 s
     * - mutants
       - 1,830 s
       - 2,255 s

Layouts
-------

Ten of the eleven units are laid out alone (``make pnr``) with positive setup
and hold slack and no DRC violation: the cluster shim, the stop controller, the
recovery unit, the arbiter, the register file, the messenger, the executor,
the regulator, the far-atomics engine at 16 trackers and the intake at 4
cluster ports. The regulator needed a second attempt with its pins on every
second track. The root-port shim has no routed layout.

* Root-port shim (``make pnr DESIGN=pls_ioshim``). The first attempt, on commit
  ``0443b19``, stopped in clock tree synthesis. Its port delays were then taken
  from the ideal clock edge, and 5,656 endpoints, all reached from input ports,
  had hold violations (worst -288 ps at the write data of the hold buffer's
  ``fakeregfile_32x46`` macros). Hold repair reached the flow's buffer limit.
  The second attempt, on commit ``4896679`` with the port delays taken from the
  clock tree, passed clock tree synthesis with 345 hold buffers and stopped in
  global routing with 633 overflowing edges. The overflow lies along the die's
  edges, where its 7,388 port bits sit on every track of a 132.57 um die. Its
  best figures are those after clock tree synthesis: +139 ps setup and
  +0.03 ps hold slack.

  Two later attempts, on commit ``49f838b`` at full size with a pin on every
  second track, set a 204.12 um die for the 7,388 port bits (40,487 cells).
  Both passed global routing with no overflow, at +122.20 ps setup slack at the
  slow corner, +3.30 ps hold slack at the fast corner and TNS 0, and both were
  stopped in the first iteration of detailed routing to keep the machine
  alive. With 4 threads the router reached 23.4 GB after 14.5 minutes, with
  11,619 violations after its first pass. With 2 threads, continued from the
  same global route, it reached 19.1 GB after 10 minutes. The router's memory
  grows with the routed data, not with its threads. The shim has no routed
  layout. Its best figures are those after global routing given above. A
  shallower hold buffer (fewer ``fakeregfile_32x46`` macros) has not been
  tried.
* Far-atomics engine (``make pnr DESIGN=pls_far``, commit ``3f10338``). The
  first attempt, with 6 threads, was killed by the machine's memory in
  detailed routing, with the router at 20.9 GB of the 24 GB. The second
  continued from the same global route with 2 threads, which held the router
  near 19 GB. It was stopped after an hour in the first repair iteration of
  detailed routing (15,907 violations after the first pass), because it could
  not end within the session. Its best figures are those after global
  routing: 60,309 cells, +1,034 ps setup and +0.5 ps hold slack, no overflow.

  The engine was then laid out at 16 trackers (``make pnr DESIGN=pls_far
  PLS_DEFINES="-D PLS_FAR_TRACKERS=16"``, its RTL of commit ``fa68c0b``, which
  is that of main but for the define, 36,910 cells on a 123.12 um die with a
  pin on every second track). The first attempt routed with no DRC violation
  in 2 hours 4 minutes, with the router at 12.3 GB, and met setup with
  +1,097.9 ps at the slow corner, but missed hold at the fast corner by
  4.3 ps. Hold repair had left positive slack after global routing.
  The second attempt, with hold repaired to a 20 ps margin
  (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``, commit ``02d5af7``) and
  continued from the first attempt's placement, routed with no DRC violation
  at +1,091.7 ps setup and +14.4 ps hold and passes ``make pnr_gate``. The
  engine has its layout row at that size.
* Intake (``make pnr DESIGN=pls_intake``). Its 19,684 port bits set the die,
  and its cells fill about 1% of the core.

  - The first attempt (commit ``3f10338``, every pin on every track, a
    271.89 um die, 6 threads) stopped in global placement after 35 minutes.
    Routability-driven placement inflated the cells by 129% against the
    congestion of the pin nets at the die's edges. The overflow stayed near
    0.13 for about 4,000 iterations, and the placer ended with "RePlAce
    diverged".
  - The second (commit ``40e2994``, a pin on every second track, a 543.51 um
    die) stalled the same way at an overflow of 0.17 and was stopped after 55
    minutes.
  - The third (commit ``932a92b``, routability-driven placement off) placed in
    26 minutes and passed clock tree synthesis about 2 hours in, with 5,184
    hold buffers on 506 endpoints. It was in the flow's stage reports before
    global routing when the release was stated. The flow's reports take 20 to
    40 minutes a stage on these ports. Its best figures are those after clock
    tree synthesis, the worst over both corners: +230 ps setup slack, TNS 0,
    and +0.01 ps hold slack.
  - At 4 cluster ports (``make pnr DESIGN=pls_intake PLS_DEFINES="-D
    PLS_CLUSTERS=4"``, commit ``e61a23f``, 6,416 port bits on a 177.12 um die)
    the whole flow took 34 minutes. It routed with no DRC violation, at +962.1 ps setup
    and +39.1 ps hold, and passes ``make pnr_gate``. The router peaked at
    16.1 GB with 4 threads. The size drops the per-cluster entries and ports
    only, and the cluster number keeps its 4 bits, so Verilator warns of the
    index truncation at that size. The default build lints clean, and the
    reduced size is not linted in CI.

* The layouts before commit ``4896679`` took their port delays from the ideal
  clock edge. That credits each input path with the clock tree's latency for
  setup and charges it to hold. Their rows were not taken again with the
  present constraint. The layouts before commit ``40e2994`` put the pins on
  every track where the ports set the die, among them the cluster shim and
  the messenger.
* Only the rows of the executor, the register file, the messenger, the stop
  controller and the recovery unit were taken with the port drive and load of
  ``syn/constraint.sdc`` (``BUFx2`` on every input, 4 fF on every output). The
  cluster shim, the arbiter, the regulator, the far-atomics engine and the
  intake were laid out with ideal input edges and unloaded outputs, and their
  port paths may have less slack than their rows give. Their logic is unchanged
  since, although the message and link-state interfaces gained fields that
  they do not read.
* The messenger meets setup by only +54.7 ps at the slow corner (``make pnr
  DESIGN=pls_xmsg``, commit ``4b1995e``). The worst path starts at the
  ``socket_id`` strap, which is timed as a data input, although it is sampled
  in reset only.
* ``make pnr`` stops detailed routing after 16 iterations. A unit whose last
  violations take longer ends with them in its DRC column.
* The reset check's proof (``make pnr_gate``) is bounded. The messenger's
  ``msg_tx_ready`` and ``msg_rx.valid`` stay unknown in the cell models'
  simulation of its layout of commit ``4b1995e`` (X pessimism in its
  round-robin pointers). The proof shows them independent of the initial state for 8 cycles
  after reset, not for ever. A bound of 16 did not finish in 10 minutes,
  because the unreset queue and replay storage must be shown not to reach the
  outputs.
* The regulator's 20 macros hold 16 to 32 bits of their 64 per entry, and the
  register file's eight macros of 32-bit tallies use half of theirs, so at
  least 40% of the 30 macros' bits are unused. The platform's other shapes are
  32 x 46 and 128 x 64. Pairs of 32 x 46 macros were not tried.

Whole-block synthesis
---------------------

* The whole-block netlist (``make synth`` and ``make sta``) is of commit
  ``7e48b6d``, whose RTL is that of main, timed with the port drive and load.
  It is not laid out (see the README).
* The regulator's charge read addresses its level and flag tables straight
  from the grant and tenure tenants of the sequencer, without a register of
  its own. In the whole-block netlist of commit ``4200e8c`` its worst path kept
  +968 ps (design notes, section Synthesis and timing). It was not timed apart
  in the netlist of commit ``7e48b6d``, whose worst register-to-register path,
  +712 ps, runs from the register file's quiesced-cycle tally
  (``update_tenant_q``) into the regulator's ``forward_level_q``.
* The straps ``socket_id_i`` and ``master_socket_i`` are timed as data inputs,
  and they are among the worst paths of the whole-block timing.

Tests not run or not yet passing
--------------------------------

* ``dv/tests/cases/known_failures.txt`` lists ``group_relay_unlock`` (see
  Eight sockets).
* ``make seeds`` ran its fourth round on commit ``055c2e9``, whose RTL is
  that of the restart rules as landed. Each round ran the fixed list and 240
  fresh lines (20 seeds
  each of ``traffic_quiesce``, ``contention``, ``reset_other``,
  ``reset_holder``, ``link_fault`` and ``lock_mid_quiesce`` at 2 and 4
  sockets), and no fresh seed ran in two rounds.

  .. list-table::
     :header-rows: 1
     :widths: 10 14 14 10 10 18 18

     * - round
       - commit
       - fixed lines
       - passed
       - failed
       - wall time
       - processor time
     * - 1
       - ``ca5680e``
       - 16
       - 255
       - 1
       - 2 hours
       - 12,381 s
     * - 2
       - ``501a51c``
       - 16
       - 252
       - 4
       - 2 hours
       - 11,574 s
     * - 3
       - ``9eaa3eb``
       - 21
       - 261
       - 0
       - 2 hours 5 minutes
       - 12,001 s
     * - 4
       - ``055c2e9``
       - 21
       - 261
       - 0
       - 26 minutes
       - 3,208 s in the tests, builds not counted

* The five seeds that failed in rounds 1 and 2 failed on testbench checks,
  which were fixed with no RTL change. They are in the fixed list and pass.
  ``traffic_quiesce 4`` failed with seed 421630 in round 1 and seeds 209433 and
  896084 in round 2, because its check of DMA writes after a ``StopAck``
  missed the older writes that a waiting completion pushes into the fabric,
  which the interface specification allows. ``reset_other 4`` failed with
  seeds 346091 and 682381 in round 2, because the model checked a socket's
  ports at a ``StopAck`` that had waited past its ``Resume`` and left after
  the next ``StopReq`` reached the socket.
* The group lines and the eight-socket lines of ``make long`` are not in CI
  (see Eight sockets).
* ``make equiv`` no longer proves the messenger at two and four sockets
  (``xmsg_s2`` and ``xmsg_s4``) equivalent to its RTL of commit ``3f10338``.
  The restart rules of the interface specification changed the messenger in
  four ways, and we keep both proofs failing rather than narrow them:

  - ``lock_msg_t`` gained the ``link_limit`` field, so the link and producer
    flits of the two designs differ in width. eqy cannot pair those ports and
    stops in its combine step.
  - From the master's ``Init``, or the drop of the link to the master, until
    the socket's ``InitAck`` has left, every lock message toward the master
    other than ``LockReq`` is dropped, and ``LockReq`` waits behind the
    ``InitAck``.
  - The ``InitAck`` to the master carries ``committed`` and ``debt``.
  - The link timeout in use is the smaller of ``TIMER_LINK`` and the
    ``link_limit`` of the last ``StopReq``, and it comes from the stop
    controller.

  The wrapper ``pls_xmsg_eqy`` now ties the restart port to ``TIMER_LINK``
  and clear ``InitAck`` fields, and the design side builds again. By
  reasoning, the second change alone would also fail the proof with equal flit
  widths. That the link straps and the relay's controls leave the default
  build's messenger unchanged is therefore proved only up to the restart
  changes. No commit has the restart rules without the straps, and a new
  reference commit cannot restore the proof.

Weaknesses found by probes and reasoning
----------------------------------------

Master restart and the init phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A peer holds its ``InitAck`` to the restarted master until its executor has
  no further access to issue, which can take up to six access limits (12,288
  cycles). Meanwhile the master replays its ``Init`` every link timeout. After
  ``LINK_DOWN_REPLAYS`` replays (about 4,100 cycles with the defaults) it takes
  the link down and sends ``Init`` again. ``init_floor`` shows this and passes,
  because a link going down during the init phase is no answer. No test checks
  the link-down counts and replay reports that this adds. A design in which the
  peer answers at once and the master always waits for the floor was tried on
  a branch and not landed. It delays every power-on by 12,800 cycles, and two
  reset tests failed on it in the time available.
* ``init_floor`` was run once on a copy of the RTL whose init limit was
  ``TIMER_INIT`` alone (no floor), with the floor assertion of the stop
  controller's checker taken out. It failed: a cluster of the master's socket
  wrote the second MMIO line between the lock's read and its write at cycle
  7,798.
* The design review's H5 is fixed in the four-socket build. ``StopReq``
  carries the master's link timeout, and every copy uses the smaller of that
  and its own. ``link_limit_stopreq`` (4 sockets) gives a peer a
  ``TIMER_LINK`` of 8,192 against the master's 512. With a lost ``StopAck``
  (seed 305) the peer replays it 514 cycles after the loss and the master logs
  ``CauseLinkLoss``. A lost ``StopReq`` (seed 304) is replayed by the master
  on its own link timeout and cannot show the fault, so that line loses the
  peer's ``StopAck`` in the next epoch as well. Both lines fail on a copy of
  the RTL whose copies ignore the carried limit.
* A socket released by a ``Resume`` taken while it accepts any epoch (after a
  reset or the master's ``Init``) keeps the epoch of its last ``StopReq``. A
  later message of the releasing epoch then counts as stale, not unexpected.
  The specification leaves this open, and no test aims at it.
* A variant of ``init_floor_link_down`` whose cut lasted 18,000 cycles from
  the master's reset (seed 183, tried once and not in the test list) failed on
  the reference model with "socket 0 accepted a new request while stopped".
  Both ends had taken the link down. The peer's ``InitAck`` reached the master
  near cycle 35,920, the master's own cluster port took a write in cycle
  35,927, and the init phase's ``Resume`` left for the peer in cycle 35,956. The
  specification does not say whether the master may open its own ports before
  that ``Resume`` has left on a link that has just come back. The committed
  test cuts the link for 14,500 cycles, which the holder's commit needs, and
  does not reach this.
* The system tests of C1 do not fail on a copy of the RTL without link
  resynchronization. With the master fence and the restarted receiver's rule
  both taken out and the messenger's checker removed, ``resync_old_unlock``
  and ``resync_old_stopack`` still pass, because the held message carries a
  sequence number that the restarted receiver does not expect. A system test
  that brings the peer's numbering to the receiver's, as at the wrap, is not
  written. The messenger unit tests ``wrap_restart`` and ``init_fence`` fail
  without either rule.
* With the messenger's master fence removed (``fence_start`` held at 0), the
  two-socket tests ``resync_old_unlock``, ``resync_old_stopack`` and
  ``resync_lockreq`` still pass their own checks. Only the messenger's bound
  checker and its ``init_fence`` unit test fail. The old message that the
  system tests hold back on the wire is dropped by sequence number, because
  a peer numbers on across the master's ``Init``. The executor sends no
  ``Unlock`` after the ``Init``, and the intake keeps a ``LockReq`` of the
  ``Init`` cycle waiting.

* ``init_floor_lost_init`` passes on copies of the RTL without the raised
  init floor and without the commit deadline, because the peer answers the
  replayed ``Init`` only after its tail and the master waits for that
  ``InitAck``. C2 is covered by ``init_floor_link_down`` and
  ``commit_deadline``, which fail on those copies.
* ``restart_old_commit`` fails without the executor's cleared ``Unlock``
  record only on the reference model's check of ``committed`` in
  ``AbortAck``. The master's own cluster is answered ``RspFaultAbort`` before
  its ``Grant`` in either case, so no port of the block shows the wrong
  commit in that test.
* A socket that passes its commit point after its own end dropped the link to
  the master sends no ``Unlock`` and reports that commit in no ``AbortAck``,
  because the drop is taken as the master's ``Init``. Its ``InitAck`` carries
  it when the link comes back. No test aims at it.
* A socket sends its ``InitAck`` before it takes the next message from the
  master only because the ``InitAck`` is queued one cycle after the ``Init``
  and a ``FlushAck`` reaches the messenger's drop at least four cycles after
  its ``Flush``. No gate enforces the order. A shorter ``FlushAck`` path or an
  ``InitAck`` held back (``hold_init_ack`` on an active relay's copy) would
  drop a ``FlushAck`` of the init phase's flush.
* The commit deadline is checked when the executor offers its commit access
  to the fabric, not when the fabric accepts it. A fabric that holds its ready
  low stretches the tail, and the floors then rest on the specification's
  bound on fabric access time.
* If a ``StopReq`` is taken in the cycle in which the local watchdog releases
  its socket, the watchdog's fired flag stays set while the socket stops
  again, so the watchdog cannot fire again in that epoch. Found by reading
  the recovery unit and not fixed.
* A socket released by its local watchdog drops the ``Flush`` that follows
  the ``Abort`` it answers while running, so a flush owed by that epoch ends
  only at the flush watchdog. This is safe and costs time.
* The restart rules are built at the system master and in every flat copy.
  The relay does not yet apply them at its own level (its init wait leaves
  out the hold maximum, and it does not fence or resynchronize its links as
  the master's copies do). The grouped init floor in the RTL and the
  checkers, 16,384 + 6 x 2,048 + 4 x ``link_timeout``, differs from the
  eight-socket timer table of the interface specification, which still gives
  6 x 2,048 + 3 x ``link_timeout``.

Recovery and flush
~~~~~~~~~~~~~~~~~~

* A locked MMIO read to a device with strict posted ordering that has more than
  16 posted writes queued ahead of the completion expires with ``RspError``,
  because the stopped root port takes no more posted writes. This is the
  specified behaviour, and ``traffic_quiesce`` at 4 sockets, seed 41, shows it
  (``make test``).
* A flush run again after an abort whose flush watchdog expires ends in
  ``Resume`` with the stalled writes not yet visible, as after the abort-ack
  timeout (``flush_stuck``).
* An MMIO write that had reached the device before a reset of its target copy
  is still answered ``RspError``, although it took effect, because the
  specification makes no exception for it.
* The master judges a replay of its own ``StopReq``, ``Grant``, ``Flush``,
  ``Abort`` or ``Resume`` in the cycle its replay round starts on the link.
  No test has a queued replay report that would have trailed the answer to
  such a message, so no test fails without this path. The ``link_fault``
  lines, which lose each of these messages, pass with it.

Testbench and reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The testbench's fabric answers an MMIO request dropped by a reset of its
  target copy at the latest allowed time (8,192 cycles), unless
  ``+owed_random`` draws the cycle from the seed or a test moves it.
  ``reset_mmio_in_stop`` lands the answer inside the next stop, before the stop
  limit, and the stop then completes without an abort. Two ``reset_other``
  lines at 2 sockets run with ``+owed_random``.
* ``offer_link_back`` covers a locked request offered at a cluster port before
  a link-down stop and taken by the intake once the link is back, which is
  served. It reaches that by 15 offers in one cycle that the intake takes one
  per cycle, with a link of one cycle each way, not by a cluster entry still
  busy with an earlier request. The reference model accepts either answer for
  a request taken in the 4 cycles after the master's ``InitAck`` is sampled,
  because the specification gives no delay from the link's return to the
  intake.
* ``STALE_LOCAL`` is moved by two tests. In ``status_stale_resume`` a
  ``Resume`` of another epoch reaches a socket that its local watchdog released
  during a link drop. In ``status_stale_flush`` a ``Flush`` and a ``Resume``
  reach a socket that was reset during the epoch and released by its local
  watchdog before its cut link came back. The second ``Resume`` after a
  doubled ``Init`` is not tested, because the specification does not say
  whether the first of those ``Resume`` messages makes its epoch the socket's
  own. A ``Resume`` of the socket's own epoch that reaches it after its local
  watchdog release counts in ``UNEXPECTED_LOCAL``.
* The reference model excuses a missing ``AbortAck`` only from a peer
  restarted during the abort, or from a peer whose link to the master a test
  cut. The second excuse holds only once the abort-ack limit in use has
  passed, and only while the cut lasts or for less than both link timeouts,
  two link latencies and 128 cycles after it ends. The 128 cycles assume that a
  peer's executor settles at once after the ``Abort``, which holds for every
  model in the testbench. Of the link-fault, link-down and reset lines of the
  three lists, only ``status_stale_resume`` reaches that excuse.
* The reference model does not check a peer's ports at a ``StopAck`` that
  leaves after its ``Resume`` reached the socket, also when the next
  ``StopReq`` has reached the socket since. Such ``StopAck`` messages are
  counted and printed.
* The messenger checker cannot tell an ``InitAck`` that answers a restarted
  copy's ``Init`` from one that answers its earlier copy's, because every copy
  numbers its ``Init`` 0 on a link. It accepts either, as the specification
  does, from the cycle in which the ``Init`` is on the port.
* The status tests that read every counter (``check_counters`` in the status
  tests and ``counters_irq``) name ``REPLAY_COUNT`` and ``LINK_DOWN_COUNT``
  entries up to the socket count, so they cannot run at eight sockets.
  ``status_relay_replays`` reads the four entries of each with its own list.
* The 32-bit counter wrap, the saturation of ``ERR_COUNT`` and the
  ``TENANT_QUIESCED_HI`` latch with a non-zero high half are not checked,
  because no simulation reaches 2^32 events. ``TENANT_QUIESCED`` is compared
  within 8 cycles per tenure, not exactly.
* ``posted_behind_np 4 10`` (``make test``) does not reach its own corner,
  because the posted writes have completed when the stop reaches the device's
  socket. The functional coverage bin of that corner is hit by
  ``traffic_quiesce`` and the reset tests. ``Init`` and ``InitAck`` faults have
  no system coverage bin. The messenger unit tests cover them.

Mutants
~~~~~~~

* M67 (the master's init counter standing still) is killed only by
  ``init_timeout``, through ``a_init_bounded`` of the stop controller's
  checker. M68 (the tail floor read as its maximum) is killed only by
  ``status_stale_resume``, through the recovery checker. ``abort_tail`` passes
  with M68.
* M91 (``init_taken`` of the local stop controller stuck at zero) is killed
  only by ``init_local_restart``. The recovery checker takes ``init_taken``
  from the design, so it follows the fault. The test covers the restart at the
  master's ``Init``, not at a link drop.
* The mutants M13 and M51 are waived, each with its reason in the table.
  Neither was proved equivalent. Only 2 of the 6 rows of the regulator's draw
  are on control lines, because only the regulator's changed lines had control
  candidates.
* M56 only clears one tally copy's ``FORCE_MACRO``. eqy proved it equivalent
  with the macros off but cannot with them on, because it pairs nets by name
  and the mutant's array names its rows unlike the macro model. A SymbiYosys
  proof of the whole tally did not finish in 45 minutes. With the macros on we
  proved that the RAM wrapper returns the same data on the macro model as on
  its array for every row written since reset. That the tally reads no other
  row is argued from its code.
* ``pls_top`` has two rows for 115 candidate lines, most of them port wiring,
  and the interfaces and two packages hold no candidate line. Package
  enumeration values are not candidates, because their mutants do not build.
  With every cluster port's fabric read data blocked (M64), 15 of the 18 short
  two-socket tests of the mutant and register lists still pass, because only
  tests with cluster read traffic check that data.
* The messenger's planted fault P04 was run against the new acknowledgement
  check only, so that the old check would have missed it rests on reasoning.

Far atomics
~~~~~~~~~~~

* A chain head of the far-atomics engine that has waited 8 cycles behind other
  chains' forwards holds the slice's new arrivals until it is selected, so two
  busy lines can briefly stop a slice's intake.
* The engine's checker asserts that every accepted atomic is answered within
  the response bound of the design notes, but no test reaches the worst case
  of that bound (the largest count seen in the unit tests is 128 of 145). An
  atomic's wait in the arrival stage before it takes a tracker entry is not
  bounded.

Models
~~~~~~

* Two restarts of one copy combined with a duplicated ``InitAck`` are not
  model-checked.
* The flat lock model (``pls_lock.m``) never fires the init timeout after a
  restart, and never fires the abort-ack timeout, because each run allows one
  watchdog expiry and the abort uses it up. Its init-timeout guard can expire
  before the ``Init`` has arrived. It also does not run a cut flush again,
  which the interface specification's Abort section requires.
* The models leave out the arbitration order, tenants and classes, timing other
  than the order of the timers, two restarts combined with link faults, and the
  composition of the models, which is argued rather than checked (lock
  protocol models, section What the models leave out).

Eight sockets
-------------

The eight-socket feature is on main and is not part of release 1.0.
``pls_top`` with ``GROUP_ENABLE`` at 1 carries the group straps, the relay
(``pls_topology``, ``pls_group``), the messenger's strapped link ports above
four sockets, the two-level sequencer rules with the system master's handling
of ``Fault``, and the two-level timer floors. It passes lint and Yosys
elaboration in CI at four sockets and with ``PLS_MAX_SOCKETS=8`` at eight. The
default test list also passes on a build with ``GROUP_ENABLE`` at 1 and the
straps naming one group, which runs the one-level rules.

* ``make group`` runs 28 lines on the four-socket build strapped as two groups
  of two, with a two-level reference model written from the specification and
  the invariant checkers on. The lines cover a lock from each group,
  contention, a stuck agent in the relayed group, lost messages on a member
  link and between the group masters, a member's last answer to the relay
  lost and replayed, restarts of a member, of the relay's copy and of the
  system master, exhausted credits, the relay's link timeout, and the system
  tests of the two-level model's counterexamples G1 to G5 and of the design
  review's H1 to H3. On commit ``a127528`` all 22 passed, in 13
  minutes and 1,026 s of processor time with the build, on a shared machine.
* ``group_link_timeout`` passes since ``StopReq`` carries the master's link
  timeout. The relay forwards the message whole, so its members and its own
  copy cap their link timeout as the other copies do.
* By reasoning, the relay's init wait (6 x 2,048 + ``link_timeout``) leaves
  out the hold maximum. A relayed member that took a ``Grant`` just before the
  system master's reset and never hears the relay's ``Init`` may commit up to
  16,384 cycles later, after the relay has answered ``InitAck`` and the system
  master has sent the init phase's ``Resume``. No test reaches this.
* With two groups the system master's init floor in the RTL and in the stop
  controller's checker is 16,384 + 6 x 2,048 + 4 x ``link_timeout``. The
  table of the eight-socket timers in the port-level specification still
  gives 6 x 2,048 + 3 x ``link_timeout``, the floor from before the hold
  maximum was added.
* The group lines are not in CI. CI's four-socket testbench is built with
  ``GROUP_ENABLE`` at 0, the release's build, so the group straps cannot be set
  on it. A grouped build of its own with these lines would add about 1,079 s of
  processor time to a run that used 5,634 s of its 6,000 s.
* ``make long`` runs eight lines at eight sockets strapped as two groups of
  four. All eight passed once on commit ``fcaa0e1`` (27 minutes, 3,092 s of
  processor time), each figure from one seed. The reference model's window for
  the relay's own socket (Decision 26) changed after that run, and the eight
  lines were not run again.

  .. list-table::
     :header-rows: 1
     :widths: 40 40 20

     * - figure
       - value
       - target
     * - use case 1 from socket 5, a relayed member, every link at 100 cycles
       - 1,315 cycles single-line, 1,339 split-line
       - 1,400 cycles (12 link latencies plus 200)
     * - use case 2, worst wait with all 128 requesters saturating
       - 127 tenures (512 grants, 110.0 requests waiting at a grant on average)
       - 128 tenures
     * - use case 2, weighted shares over 200,000 cycles
       - worst error -2.63%
       - within 5%
     * - use case 3, victim beside split locks on a 1% budget
       - 97.92% of its throughput alone (26.65% with no budget)
       - within 3%
     * - use case 3, the same locks under trap policy
       - 98.20% of alone, no tenure
       - no quiesce
     * - use case 6, stuck agent, lost ``StopReq`` on a member link, lost
         ``StopAck`` between the group masters
       - ``CauseStopTimeout`` naming socket 5 and agent 21, ``CauseLinkLoss``
         on the relay's ``Fault``, ``CauseLinkLoss``, each followed by a lock
         answered ``RspOk``
       - as specified
     * - use case 6, restart of socket 5
       - one abort, the relay's ``Fault`` of its ``Init``, every stop ended in
         ``Resume``, 193 locks ``RspOk``
       - as specified

* The two-level model fails two configurations of ``make model``:
  ``group_report_down`` and ``group_report_cut`` end in the open
  counterexamples G6 and G7 of the model notes. G6 is a member's link-down
  ``Init`` taken as its answer to the relay's ``Init``, and G7 a commit from
  before the system master's restart. ``make model`` fails with them until the
  specification settles them. The earlier runs found G1 to G5, whose fixes are
  in the specification's Eight sockets section.
* The two-level model checks link down at either end of each link and at both
  ends of one, and five more pairs of events, two of which are G6 and G7. It
  leaves out other pairs of events, the replays before a link goes down, the
  member queue's size and the stuck agent's number, and its runs with an
  abort have fewer than three requesters. Its timer figures for two levels are
  derived, not checked.
* Mutant rows M70 to M75 and M92 are drawn on the relay, the group topology,
  the messenger's strapped ports and the two-bank arbiter, and each is killed
  by its unit testbench (``group``, ``topology``, ``xmsg8`` and
  ``arb_banks``). No
  row is drawn yet on the group lines of ``pls_top``, the sequencer, the stop
  controller and the recovery unit, because their rows need a grouped system
  build, which CI does not have.
* The flat-port wrappers of the equivalence proofs (``dv/mutants/eqy/``)
  repeat the port flattening of the synthesis shells in ``syn/`` for the
  register file, the quiesce unit and the messenger (``duplicates`` lists
  them), and the topology unit testbench connects ``pls_topology`` with the
  same port list as ``pls_top`` does. The eight-socket arbiter's synthesis
  shell repeats the four-socket one but for its socket count and a check of
  the define, and the eight-socket messenger's repeats the four-socket one's
  producer flattening. They were left as they are.
* The relay alone synthesizes to 94,046 cells at eight sockets (commit
  ``b3d6b26``, ``make synth DESIGN=pls_group``), more than the far-atomics
  engine, because its 4 member queues of 24, its 64-entry ``LockReq`` queue
  and its 16-entry answer queue are flops. RAM macros for the member queues
  were not tried.
* The topology register is not built. A new register would answer at an
  address that the default build refuses with ``PSLVERR``, so the default
  build would change.
* The relay's event pulses have no counters in the register file.
* ``pls_top`` itself was not proved equivalent to its earlier RTL. Its units
  were (``make equiv``), and the default build's flattened netlist has the same
  cells, by type and count, as that of commit ``962c391``.
* The two-bank arbiter's grant bound is proved with two requesters per bank.
  With four per bank abc pdr had not finished after 400 s. At 128 slots the
  bound rests on the order proof and the unit test (longest wait 128 tenures
  with all 128 requesters saturating). Its ``Deny`` scan and tenant mux over
  128 slots were synthesized and timed only in the arbiter alone (commit
  ``abe75a1``, ``make synth DESIGN=pls_arb8``), where the scan is the worst
  path at +1,688 ps. They have not been laid out, nor timed inside an
  eight-socket ``pls_top``.
* The relay's ``replay_logged`` event is one pulse a cycle, so several replays
  logged in one cycle count once. No counter reads it.
* A member that has not yet answered the relay's ``Init`` still has its
  replayed message reported in a ``Fault``, although the relay drops the
  message itself.
* The relay's unit bench allows a replay ``Fault`` to be refused from 7
  entries in use, so it does not check that the refusal starts at exactly 8.
* In a grouped build the reference model holds to the replay rule only the
  replays on member links. Replays on the system master's own links,
  the link to the relay included, are not checked against an abort. It does
  not check that every replay on a member link yields a ``Fault``, only that
  each ``Fault`` matches a replay, and it waives the rule whenever the relay's
  upward window is full, which is coarser than the relay's refusal rule.
* ``group_relay_unlock`` (seed 232, ``make group``) fails. The relay's copy
  restarts while socket 3's ``Unlock(E)`` is on the link, and socket 3 and the
  relay then answer ``AbortAck(E)`` with ``debt`` set and ``committed`` clear.
  Decision 2 of the Eight sockets section needs ``committed`` set, because the
  system master takes that ``AbortAck`` as the commit in place of the lost
  ``Unlock``. Socket 3 takes the relay's ``Init`` as its master's ``Init``, and
  the Abort rule for ``committed`` (a restart rule of the four-socket build)
  forgets a sent ``Unlock`` at the master's ``Init``. The line passes on the
  parent of commit ``4463a82``, which brought that rule, and fails from it on.
  The specification does not say which rule holds for a member whose relay
  restarted, and neither was changed. The core still gets ``RspOk`` once,
  after every older posted write is visible.
