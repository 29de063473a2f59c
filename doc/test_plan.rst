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
pls_far     ops, errors, random, backpressure, rate, chain, close,
            same_cycle, reset
=========== ===================================================================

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
far_reset          Reset of one copy during chains. The home answers the open
                   atomics, poisons and releases the held lines, the other
                   sockets' engines are untouched, and the line reads as
                   poisoned until the home rewrites it (R6).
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

* Weighted tenant shares and the register file, because those units are not yet
  built.
* Coverage collection and the formal run are not yet part of ``make test``.
