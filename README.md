# Pereira-SLU

Pereira-SLU is the global bus-lock and far-atomics unit of a four-socket server
fabric. Every socket carries one copy of `pls_top`. A strap picks the lock
master, whose arbiter and sequencer serialise the system's locked operations:
every agent of every socket is stopped and drained, the holder's executor runs
the read-modify-write on one or two lines, and every agent is released. The
copies exchange lock messages over credited links with sequence numbers and
replay. The block runs on one 333 MHz fabric clock and is written in
SystemVerilog for the open ASAP7 flow.

```
             cluster ports (16)        root ports (4)        home slices (4)
                  |    |                  |    |                 |    |
            +-----v----+------+     +-----v----+-----+     +------v----+-------+
            | pls_cshim x16   |     | pls_ioshim x4  |     | far responder x4  |
            +--+--------+-----+     +-------+--------+     +-------------------+
    locked     |        ^ stop/ack          | stop/ack/flush
    requests   v        |                   |
          +----------+  |  +----------------v--+      +-----------+
          |pls_intake|  +--+ pls_quiesce       +------+  pls_ras  |
          +--+----^--+     | sequencer, local  |      | watchdogs |
     exec    |    |        +--+----------^-----+      | error log |
          +--v----+--+        | grant    | messages   +-----------+
          | pls_rmw  |     +--v-------+  |
          | pls_alu  |     | pls_arb  |  |
          +----+-----+     +----------+  |
               | fabric                  |
               v requester    +----------+---------+
                              |      pls_xmsg      |  links to peer sockets
                              +--------------------+  APB4 (register file later)
```

## Features

- Locked read-modify-writes to uncacheable memory and to memory split across two
  lines or two pages, with add, and, or, xor, signed and unsigned min and max,
  swap and compare-and-swap at 1 to 16 bytes.
- Per-tenant lock policy per class (allow, count, trap).
- Age-ordered arbitration of 64 requesters with a rotating socket priority for
  ties, and at most one holder.
- Stop and drain of 16 clusters, 4 root ports and 4 home slices per socket, with
  PCIe producer-consumer order kept across the stop and a flush phase when the
  lock's own MMIO completion passed held posted writes.
- Lock messages with per-link sequence numbers, an 8-entry replay window as
  credit, duplicate and gap drop, replay on timeout and link-down detection.
- Abort and recovery on stop, hold and flush timeouts, link loss and peer
  restart, with an error log.

The specification is `doc/interface.rst`. The design review and its covering
tests are in `doc/design_review.rst`, and the lock protocol's model checking in
`doc/model.rst`.

## Status

Not yet present: the far-atomics engine (`pls_far`), the tenant regulator
(`pls_reg`) and the register file (`pls_csr`). Until they land, the block behaves
as a build with `FAR_ENABLE` and `REG_ENABLE` at 0: every far atomic is answered
with an unsupported-operation error and every tenant is eligible. Every APB access
completes with `PSLVERR`, every lock policy is allow, the timers run at their
defaults, and the interrupt follows the first logged error until the copy is
reset.

## Building and testing

The test command is `make ci` (CI runs it through `.ci/run`). It runs:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the builds with far atomics and regulator left out. Waivers are in `rtl/lint.vlt`, each with its reason. |
| `make elab` | Yosys reads each build with `read_slang` and fails on a latch, a combinational loop, a multiply driven net or an undriven net. |
| `make test` | Unit tests and the system tests at two and four sockets on fixed seeds. Prints `N passed, N failed`. A test named in `dv/tests/cases/known_failures.txt` that fails is reported as a known failure and does not count as failed. |
| `make mutants` | Applies each one-line RTL fault of the mutant table (`dv/mutants/mutants.tsv`, deliberate test bugs) to a copy of the RTL and runs its test. Waived rows are listed and not run. |

Outside CI, `make model` runs the rumur models (Debian package `rumur`) and
`make formal` runs the SymbiYosys proofs. The lock protocol model covers three
sockets with two agents and one requester each, every lock message, epochs,
aborts, flushes, watchdog expiries, link losses as replays and one restart. The
messenger model covers one link with drops, duplicates, restarts and the
resynchronisation. They leave out the arbitration order, tenants and classes,
timing other than the order of the timers, two restarts on one link, and the
composition of the two models, which is argued rather than checked.
`make synth` runs synthesis in the OpenROAD flow and is not yet part of any
result here.

Tools: Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, rumur, and ccache from Debian to cache the testbench builds.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| use case 1, uncacheable single-line lock, link 100 cycles, home 16 cycles | 688 cycles | 720 cycles | `make test` (`latency` at 4 sockets) |
| use case 1, uncacheable split-line lock | 712 cycles | 720 cycles | `make test` (`latency` at 4 sockets) |
| single-line lock with the line homed on another socket (reported only) | 1,088 cycles | none | `make test` (`latency` at 4 sockets) |
| split-line lock with the lines homed on another socket (reported only) | 1,312 cycles | none | `make test` (`latency` at 4 sockets) |
| unit and system tests | 96 passed, 0 failed, 2 known failures | all pass | `make test` |
| mutants of the lock-path share (18 of the 30) | 14 killed, 4 waived | every one killed or proved equivalent, at most two waived | `make mutants` |
| whole CI run (`make ci`) on an 8-core machine | 19 minutes, 112 passed, 0 failed | 10 minutes | `.ci/run` |
| arbiter grant bound and single holder | 3 proofs, unbounded (abc pdr) | proved | `make formal` |
| lock protocol and messenger models | 6 configurations, no error, each under 5 minutes | pass | `make model` |

The model and formal figures come from runs outside CI. `doc/model.rst` and
`doc/formal.rst` give the sizes and what each leaves out.

## Known issues

Features not yet built:

- The far-atomics engine (`pls_far`), the tenant regulator (`pls_reg`) and the register file (`pls_csr`) are not built. Far atomics get `RspUnsupported`, every tenant is eligible, every lock policy is allow, every APB access ends in `PSLVERR`, and the timers run at their defaults. So use cases 2 (weighted shares), 3 and 5 and the design-review rows DR1, DR2, DR3, DR10 and R6 have no test yet.
- Coverage collection is not run, and `make formal` is not part of CI yet. Both join CI once every unit runs at the top level.
- `make synth` and `make pnr` have not been run, so there is no timing figure from the flow.

Failing tests, listed in `dv/tests/cases/known_failures.txt`, which do not fail CI:

- `traffic_quiesce` at 4 sockets, seed 41, with strict posted ordering and the master on socket 3: a lock's order debt is answered before `Resume` without a flush, and a later abort ends without the `AbortAck` of socket 1, so `Resume` follows the abort-ack timeout. The cause has not been found.
- `reset_other` at 4 sockets, seed 32: after socket 2 is reset in mid-traffic, three DMA requests of that socket enter the fabric after its `StopAck` and before `Resume`. They are not pushes. The cause has not been found.

Weaknesses found by probes and reasoning:

- A stopped cluster that keeps evicting (a cache-flush loop, for example) keeps its writeback channel open and can delay its acknowledgement past the stop timeout. Stop then ends in an abort.
- Each cluster port holds a full request (about 960 flops) in its one-entry stage, 16 times per socket. The executor's request register is the same size. Rebuilding requests from stored fields would save area.
- When the link to the master goes down (not a master restart), a `LockReq` can still reach the messenger a cycle or two after the drop. The intake faults that entry, but its `LockReq` is sent once the link is back, so the restarted master may grant a request that was already answered. No test covers it.
- An abort after the locked read and before the write loses the side effect of an MMIO read (a read-to-clear register or a FIFO pop), because the data never reaches the core.
- The messenger's 8-entry replay buffer counts `Init` and `InitAck`, so the data window is 7 while an `InitAck` is unacknowledged. The model assumed 8 plus one of each.
- The messenger model's fix for an `InitAck` that answers the wrong `Init` was checked only with one restart. Two restarts on one link ran past the 5-minute limit. A copy restarting twice before its first `Init` is answered is not solved.
- The root-port unit tests cannot tell "a completion pushes older writes" apart from "posted writes keep flowing while a core read is outstanding", and the messenger tests check "acknowledge only after delivery" weakly. A planted fault in each went unnoticed.
- The intake's stale-message and policy counters, the executor's stray-completion counter and the sequencer's counters have no reader until the register file lands.
- Four of the 18 mutants drawn so far are waived, two more than the limit of two. Two (M12, M15) change counters that reach no port until the register file lands, and the eqy runs meant to prove them equivalent did not finish (the whole top, and a flat-port wrapper of the executor split into 45,136 partitions). M06 needs a messenger test in which a link that went down is waiting for its own `InitAck` when the peer restarts, and M13 was argued harmless but not proved. The reasons are in the mutant table.
- CI takes about 19 minutes against its ten-minute aim, mostly in Verilator builds of the system testbench at two and four sockets and in the mutant runs.
