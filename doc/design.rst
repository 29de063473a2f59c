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
     - stop, ack, flush, flush_done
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
     - agents stopped, their acknowledgements, and the watchdog release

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
data straight through. New requests go through a one-entry stage, so a request
that is accepted just as stop rises is still forwarded in order and the drain
waits for it, without ever withdrawing a valid from the fabric. Locked requests
leave the same stage towards the intake. A 64-bit vector tracks forwarded
requests and writebacks by tag, and the acknowledgement waits for it to empty and
for the settle timer. Fabric completions and intake responses are merged round
robin.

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

Entries move through Free, Classify, Send, Wait, Selected, Granted, Exec and
Respond. A granted entry is read from the RAM and offered to the executor from
the RAM's output register. An abort or a master restart that reaches a granted
entry before the offer is answered by the intake. Once offered, the executor
answers.

Executor and ALU
----------------

``pls_rmw`` is one state machine (Idle, Read, Alu, Issue, Write, Poison, Unlock,
Result) with one request register towards the fabric and an 8-bit set of
outstanding accesses. Its tag is a 3-bit generation, one per operation, followed
by the access kind and the line, so a completion of an earlier operation is
recognised and dropped. ``pls_rmw_lanes`` places the operand's bytes across the
two lines for both the read and the write.

``pls_alu`` is combinational and takes one full stage with registers on both
sides in the executor. The add is one 128-bit ``+`` masked to the size after the
carry chain, minimum and maximum compare the masked values unsigned and correct
with the sign bits of the size, and compare-and-swap compares only the bytes of
the size. The far-atomics engine will reuse it.

An ``Abort`` that reaches an idle executor is remembered until the next
``Resume``, so a later start of that epoch is answered with an abort fault
without touching the fabric. A start offered after the master's ``Init`` is
refused the same way, because the ``Grant`` it came from was lost with the
master.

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
the messenger model. The answer to the master's ``Init`` waits until the
executor has no fabric access outstanding. In this design the 8 entries include
``Init`` and ``InitAck``, so the data window is 7 while an ``InitAck`` is
unacknowledged.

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

Sequencer and local stop controller
-----------------------------------

``pls_quiesce_seq`` turns incoming messages into flags and acknowledgement
masks. Each cycle one action reads them and puts one message into a 2-entry
``pls_fifo``, so a broadcast and the message after it leave back to back. It
keeps the epoch, the phase published to the recovery unit, the quiesced-cycle
count of each tenure, its own init timeout and counters of stale and unexpected
messages. ``pls_quiesce_local`` raises all 24 stops in one cycle and collects
the acknowledgements through a two-stage AND tree. An acknowledgement counts only
if stop was high in its cycle and the one before, so a stop that falls for one
cycle cannot read a stale one. StopAck also waits for an idle executor, and
AbortAck for the executor's answer to that ``Abort``.

Recovery
--------

``pls_ras`` times the sequencer's phases against the stop, hold, flush and
abort-ack limits and requests an abort combinationally in the cycle a limit is
passed, so the request always refers to the phase and epoch the sequencer shows
in that cycle. A replay report of the open epoch requests an abort with the
link-loss cause. The local watchdog releases the agents once the socket has been
stopped for the local limit and the executor has no access outstanding. The
error log keeps the first error in full and counts the rest. When several errors
arrive in one cycle the first is chosen in this order: abort, torn write, local
watchdog, replay, stuck agent.

Synthesis and timing
--------------------

We synthesize the default build of ``pls_top`` at four sockets with the stock
OpenROAD flow for ASAP7 (Yosys with the slang front end, no ABC in the coarse
steps) and time the netlist at the slow corner. ``make synth`` runs the flow in
``SYN_DIR``, outside the repository, and then ``make sta``, which prints the
cells, flops, area, macros, worst and total negative slack and the 20 worst
paths. A missing or unreadable report fails it. ``DESIGN`` and ``PLS_RTL`` on
the make command line synthesize one unit alone from the same config and
constraint file, behind a flat-port wrapper when the unit has interface ports.

The constraint file has one 3,000 ps clock on ``clk``. Every input and output
port carries a maximum delay of 20% and a minimum delay of 2% of the period.
There are no false paths or multicycle paths in it.

Before placement the reset net has no buffers, so ``make sta`` leaves out paths
from ``rst_n``. The reset is still timed in layout, because every flop must
leave reset in the same cycle.

With ``PLS_RAM_MACROS`` defined, as the config does, ``pls_ram_1r1w`` places an
array over 4,096 bits in ``fakeregfile`` macros: the smallest shape that holds
the depth (32x46, 64x64 or 128x64), tiled across the width and banked past 128
rows. The macros hold their read data while the read enable is low, which the
FIFO's read-ahead head relies on. Simulation models of the three shapes are in
``syn/models`` and behave as the wrapper's behavioural array does.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - figure
     - value
     - measured by
   * - cells, ``pls_top``
     - 326,845
     - ``make synth``
   * - flops, ``pls_top``
     - 52,109
     - ``make synth``
   * - cell area incl. macros, ``pls_top``
     - 48,842 um²
     - ``make synth``
   * - ``fakeregfile_32x46`` macros, ``pls_top``
     - 65
     - ``make synth``
   * - arrays over 4,096 bits left in flops
     - 0
     - ``make synth``
   * - worst slack, ``pls_arb`` alone
     - +1,738 ps
     - ``make synth DESIGN=pls_arb_syn``
   * - slack of the oldest-eligible pick
     - +1,978 ps
     - ``sta``, paths to the pick register

The slow-corner timing of the whole ``pls_top`` netlist has not yet completed,
so no top-level slack is given here, and the far ALU, far tag compare, intake
classification, messenger round robin and stop acknowledgement tree have not
been checked against the period.

The 65 macros are the four root-port hold buffers (16 x 629 bits, 14 macros
each) and the intake payload (16 x 378 bits, 9 macros). Most flops sit in the
root-port shims (about 6,100 each, mostly flit FIFOs) and the cluster shims
(about 1,050 each).

The arbiter is timed alone, behind a flat-port wrapper (``pls_arb_syn``) that
is kept with the build and not in the repository, because in the default build the regulator is left
out and every tenant is eligible, so the eligibility lookup folds away in
``pls_top``. Its two-cycle pick keeps more than half the period as slack, and
its worst paths run from the ``msg_rx`` input through the arrival decode into
the age matrix.
