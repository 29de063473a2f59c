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
completes with `PSLVERR`, every lock policy is allow, and the timers run at their
defaults.

## Building and testing

The test command is `make ci` (CI runs it through `.ci/run`). It runs:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the builds with far atomics and regulator left out. Waivers are in `rtl/lint.vlt`, each with its reason. |
| `make elab` | Yosys reads each build with `read_slang` and fails on a latch, a combinational loop, a multiply driven net or an undriven net. |
| `make test` | Unit tests and the system tests at two and four sockets on fixed seeds. Prints `N passed, N failed`. |
| `make mutants` | Applies each one-line RTL fault of the mutant table to a copy of the RTL and runs its test. |

`make model` runs the rumur model of the lock protocol outside CI. It needs the
Debian package `rumur`.

Tools: Verilator 5.052, slang, Yosys 0.69 with `read_slang`, rumur.

## Measured results

No figure has been measured yet.

## Known issues

None recorded yet.
