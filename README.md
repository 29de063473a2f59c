# Pereira-SLU

Pereira-SLU is the global bus-lock and far-atomics unit of a four-socket server
fabric. Every socket carries one copy of `pls_top`. A strap picks the lock
master, whose arbiter and sequencer serialise the system's locked operations:
every agent of every socket is stopped and drained, the holder's executor runs
the read-modify-write on one or two lines, and every agent is released. The
copies exchange lock messages over credited links with sequence numbers and
replay. Each home slice has a far-atomics engine that executes atomics at the
memory without stopping anything, and the master's regulator budgets each
tenant's locks and quiesced cycles. The block runs on one 333 MHz fabric clock
and is written in SystemVerilog for the open ASAP7 flow.

```
             cluster ports (16)        root ports (4)        home slices (4)
                  |    |                  |    |                 |    |
            +-----v----+------+     +-----v----+-----+     +------v----+-------+
            | pls_cshim x16   |     | pls_ioshim x4  |     | pls_far x4        |
            +--+--------+-----+     +-------+--------+     | chains, pls_alu   |
    locked     |        ^ stop/ack          | stop/ack/flush +-------------------+
    requests   v        |                   |
          +----------+  |  +----------------v--+      +-----------+
          |pls_intake|  +--+ pls_quiesce       +------+  pls_ras  |
          +--+----^--+     | sequencer, local  |      | watchdogs |
     exec    |    |        +--+----------^-----+      +-----+-----+
          +--v----+--+        | grant    | messages         | errors, events
          | pls_rmw  |     +--v-------+  |            +-----v-----+  APB4
          | pls_alu  |     | pls_arb  |  |            |  pls_csr  +----- irq
          +----+-----+     +----+-----+  |            +-----+-----+
               | fabric         | budget |                  | settings
               v requester +----+-----+  |            +-----v-----+
                           | pls_reg  +--+------------+ (pls_reg) |
                           +----------+  |            +-----------+
                              +----------+---------+
                              |      pls_xmsg      |  links to peer sockets
                              +--------------------+
```

## Features

- Locked read-modify-writes to uncacheable memory and to memory split across two
  lines or two pages, with add, and, or, xor, signed and unsigned min and max,
  swap and compare-and-swap at 1 to 16 bytes. An MMIO lock commits when its read
  is issued, and every executor MMIO access has its own timeout.
- Per-tenant lock policy per class (allow, count, trap).
- Age-ordered arbitration of 64 requesters with a rotating socket priority for
  ties, and at most one holder.
- Two token buckets per tenant (locks and quiesced cycles) with throttle and deny
  modes, refilled by a sweep of one tenant per cycle.
- Stop and drain of 16 clusters, 4 root ports and 4 home slices per socket, with
  no request staging in the cluster ports, PCIe producer-consumer order kept
  across the stop, and a flush phase when the lock's own MMIO completion passed
  held posted writes.
- Lock messages with per-link sequence numbers, an 8-entry replay window as
  credit, duplicate and gap drop, replay on timeout and link-down detection.
- Abort and recovery on stop, hold and flush timeouts, link loss and peer
  restart, with an error log, limits latched per epoch and a local watchdog.
- Far atomics at every home slice: 64 trackers with parallel line-tag compare,
  same-line chains with result forwarding, separate line read and write-back
  channels, and the same operations at 1 to 8 bytes plus 16-byte
  compare-and-swap.
- APB4 registers: timers, policies, regulator settings and levels, the error
  log, the interrupt and the event counters. The register description
  `doc/registers.toml` generates the C header `include/pls_regs.h`, the
  register table of `doc/registers.rst`, the RTL offset table and the
  testbench's register table (`scripts/regmap.py`).

The specification is `doc/interface.rst`, with the registers in
`doc/registers.rst`. The design notes are `doc/design.rst`, the design review and
its covering tests `doc/design_review.rst`, the test plan `doc/test_plan.rst`,
and the lock protocol's model checking `doc/model.rst`.

## Building and testing

The test command is `make ci` (CI runs it through `.ci/run`). It runs:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the builds with far atomics and regulator left out, and a check that the files generated from the register description are up to date. Waivers are in `rtl/lint.vlt`, each with its reason. |
| `make elab` | Yosys reads each build with `read_slang` and fails on a latch, a combinational loop, a multiply driven net or an undriven net. |
| `make test` | Unit tests and the system tests at two and four sockets on fixed seeds, a build without the far-atomics engine at two sockets and one without the regulator at four. Prints `N passed, N failed`. A test named in `dv/tests/cases/known_failures.txt` that fails is reported as a known failure and does not count as failed. In CI the plain two-socket testbench is built with RTL coverage. |
| `make coverage` | Merges the coverage of the last test run and reports RTL line and branch coverage against 90%. |
| `make formal` | The SymbiYosys proofs of the arbiter's grant bound and single holder. |
| `make mutants` | Applies each one-line RTL fault of the mutant table (`dv/mutants/mutants.tsv`, deliberate test bugs) to a copy of the RTL and runs its test. Waived rows are listed and not run. |

Outside CI, `make model` runs the rumur models (Debian package `rumur`),
`make seeds` runs the stop, reset and link-fault tests on 20 fresh seeds each at
two and four sockets, and `make synth` synthesizes the default build of
`pls_top` at four sockets in the OpenROAD flow's ASAP7 platform and prints the
slow-corner timing report (`scripts/syn_report.py`). The lock protocol model
covers three sockets with two agents and one requester each, every lock message,
epochs, aborts, flushes, watchdog expiries, link losses as replays and one
restart. The messenger models cover one link with drops, duplicates, one and two
restarts and the resynchronisation. They leave out the arbitration order,
tenants and classes, timing other than the order of the timers, two restarts
combined with link faults, and the composition of the models, which is argued
rather than checked.

Tools: Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, rumur,
the OpenROAD flow scripts, Python 3 (standard library only), and ccache from
Debian to cache the testbench builds.

## Measured results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
