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

=========== ===================================================================
unit        tests
=========== ===================================================================
pls_alu     every operation at every size, directed corners and 20,000 random
            vectors against an integer model
pls_ioshim  order, drain_hold, drain_push, hold_debt, link_order, mmio,
            reset_settle
pls_arb     order, same_cycle, deny, eligible, drop_init, fairness,
            non_master, back_to_back
pls_xmsg    deliver, loss, dup, replay, credits, broadcast, idle_ack,
            link_down, per_source, init_wait
=========== ===================================================================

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
link_fault         Drop and duplicate one message of each type, abort only for an
                   open epoch, every stop ending in ``Resume`` (DR7).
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
================== ==============================================================

Invariants
----------

The system testbench checks at every cycle that at most one lock is held, that no
new request enters the fabric from a stopped agent, that no write reaches either
line of a locked operation between its read and its write, that every stop ends
in ``Resume``, and that every locked request is answered exactly once.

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
=== ================================================== ==========================

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs: one-line
faults drawn with ``shuf`` from the units' RTL by ``scripts/mutant_draw.py``,
which picks each fault from a fixed list of operators, half of them on control
lines. A unit's share of the 30 follows its lines of logic, with 12 kept for the
far-atomics engine, the regulator and the register file, which are not yet
built. ``make mutants`` applies each row to a copy of the RTL and runs the test
named in the row. A build error or a wall-clock time-out is not a kill.

Not yet covered
---------------

* Far atomics beyond the unsupported-operation answer, weighted tenant shares and
  the register file, because those units are not yet built.
* Coverage collection and the formal run are not yet part of ``make test``.
