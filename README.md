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

The four-socket block as built by default (`GROUP_ENABLE` at 0) is not yet a
release, because a master restart can still let messages of its old
incarnation into the new one and a lost `Init` defeats the init floor. Release
1.0 waits for these items:

- link resynchronization after a master restart, so that no message of the
  old incarnation is taken in the new one, at any point of the sequence wrap;
- the commit deadline, with `Grant` carrying the master's latched hold limit
  clamped to a hardware maximum;
- the init phase with committed and debt in `InitAck`, its flush, no release
  before its `Resume`, and the init floor from the hold maximum;
- the unreachable holder's `Resume` bound;
- `StopReq` carrying the master's latched link timeout;
- layouts of the root-port shim, the far-atomics engine and the intake, at
  reduced sizes where the full size does not fit the machine;
- a round of `make seeds` on the final RTL.

Every other feature below is in the RTL, wired into `pls_top` and tested at the
top level, and the whole block is synthesized and timed. Eight of its eleven
units are laid out alone with positive slack and no DRC violation. The measured
results name the make target that measured each figure. The eight-socket
feature is in the same RTL behind `GROUP_ENABLE`. Its state is given at the end
of the known issues.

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
  is issued, and every executor MMIO access has its own timeout, bounded by a
  hardware maximum of 2,048 cycles so that the master's abort-ack and init
  floors hold whatever any copy's registers say.
- Per-tenant lock policy per class (allow, count, trap).
- Age-ordered arbitration of 64 requesters with a rotating socket priority for
  ties, and at most one holder. Built alone with `PLS_MAX_SOCKETS=8`, the
  arbiter holds 128 requesters in two banks and grants the bank head that has
  waited more tenures (the first part of the eight-socket feature, which
  `pls_top` builds with `GROUP_ENABLE`).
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
| `make lint` | Verilator `-Wall` and slang on the default build and the builds with far atomics and regulator left out, a check that the files generated from the register description are up to date, and `verible-verilog-format --verify` with Verible's defaults on every SystemVerilog file in `rtl/`, `dv/`, `formal/` and `syn/`. Waivers are in `rtl/lint.vlt`, each with its reason. |
| `make elab` | Yosys reads each build with `read_slang` and fails on a latch, a combinational loop, a multiply driven net or an undriven net. |
| `make test` | Unit tests, and the system tests of `dv/tests/cases/system.list` on fixed seeds. Every rule runs at the socket count that needs it, mostly two; the four-socket lines cover latency, link and flush faults, resets, register access and the cases that need more than one peer. A build without far atomics and one without the regulator run their own lines at two sockets. Prints `N passed, N failed`. A test named in `dv/tests/cases/known_failures.txt` that fails is reported as a known failure and does not count as failed. In CI the two-socket testbench is built with RTL coverage. |
| `make coverage` | Merges the RTL coverage of the last test run and reports line and branch coverage against 90%, and sums the functional coverage bins that every system test prints (`FCOV` lines, `dv/tb/tb_fcov.svh`). It fails on a bin that no passing test hit, or on a log without its bin table other than that of a listed known failure that failed. |
| `make formal` | The SymbiYosys proofs of the arbiter's grant bound and single holder, with one bank and with the two banks of eight sockets, and of the sequencer's single holder and init phase. |
| `make mutants` | `scripts/mutant_switch.py` writes one copy of the RTL in which every row of the drawn mutant table (`dv/mutants/mutants.tsv`) and of the planted-fault table (`dv/mutants/planted.tsv`), both deliberate test bugs, sits behind its own plusarg (`+mutant=M14`) and keeps its old text without one. The copy is built once as the two-socket system testbench and once per unit testbench, and each build must pass its rows' tests with no plusarg before any row counts. A row whose line no longer matches fails as line gone. A mutant is killed only by a failing check or the cycle watchdog, never by a build error or a wall-clock time-out. Waived rows are listed and not run. |

Outside CI:

- `make long` runs `dv/tests/cases/long.list`: the use case 2 and 3 tests at
  four sockets (`fairness`, `weighted_share`, `isolation`, about 3 to 6 minutes
  of processor time each) and the four-socket twins of the rules that CI checks
  at two sockets.
- `make seeds` runs the fixed `dv/tests/cases/seeds.list` (earlier fresh seeds),
  then 20 fresh seeds each of the stop, contention, reset and link-fault tests at
  two and four sockets (`SEED_COUNT=0` runs the fixed list alone).
- `make model` runs the rumur models (Debian package `rumur`).
- `make equiv` proves with eqy (`scripts/equiv.sh`) that the messenger at two
  and four sockets, with the link straps and the relay's inputs at 0, is
  equivalent to its RTL of commit `3f10338`, and that the quiesce unit at two
  and four sockets, the recovery unit and the register file, with their group
  inputs free, are equivalent to their RTL of commit `962c391`. It reads the
  references from git, so it needs the repository's history and is not part
  of `make ci`.
- `make synth` synthesizes the default build of `pls_top` at four sockets in the
  OpenROAD flow's ASAP7 platform, and `make sta` times the netlist in OpenSTA
  with every data input launched from a flop (`syn/sta_ring.py`), because
  per-port input delays on the block's 77,848 input bits made the search run for
  hours. `make synth DESIGN=pls_far_syn PLS_FILES=$PWD/syn/pls_far_syn.f`
  (likewise the other `syn/pls_*_syn.f` shells, and `DESIGN=pls_ras` with no
  shell) synthesizes one unit alone.
- `make pnr DESIGN=pls_<unit>` lays out one unit alone in the stock flow from
  `syn/config.mk` and `syn/constraint.sdc`, on a square die sized for its cells
  and its port bits (`syn/pnr_die.py`), and prints the unit's row
  (`scripts/pnr_report.py`). `make pnr_gate DESIGN=pls_<unit>` runs the routed
  netlist in Icarus from unknown state and checks that every control output is
  known after reset. An output left unknown there must be proved in Yosys and
  ABC to be the same from any initial state, in reset and for 8 cycles after
  it. The whole `pls_top` is synthesized and timed but not laid
  out: at 576,225 cells it is about ten times the largest unit that fits the
  machine (60,000 cells take 18 GB of its 24 GB), and on a chip its units sit
  beside the agents they serve. Pins go on every second M4 and M5 track, also
  where the ports set the die. The layouts before commit `40e2994` put them on
  every track where the ports set the die, among them the cluster shim and the
  messenger. Once the clock is propagated, the port
  delays of `syn/constraint.sdc` are taken from the clock's arrival at one of
  the unit's flops, because a port's far flop sits on the same clock tree. The
  layouts before commit `4896679` took them from the ideal clock edge.

`make ci` runs lint, elaboration and the proofs beside the test stage's builds,
starts each build's tests as soon as that build is done, and starts the mutants
once the test builds are done. A mutant stops at its first failing test.
Testbench builds on one machine share four build slots (lock files in `$TMPDIR`,
`PLS_BUILD_SLOTS`), so parallel runs queue instead of filling the memory. The lock protocol model
covers three sockets with two agents and one requester each, every lock message,
epochs, aborts, flushes, watchdog expiries, link losses as replays and one
restart. The messenger models cover one link with drops, duplicates, one and two
restarts and the resynchronisation. They leave out the arbitration order,
tenants and classes, timing other than the order of the timers, two restarts
combined with link faults, and the composition of the models, which is argued
rather than checked.

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with `read_slang`, SymbiYosys,
rumur, the OpenROAD flow scripts, Icarus Verilog, Python 3 (standard library
only), ccache from Debian to cache the testbench builds, and Clang 14 from
Debian, which compiles the system testbench (`TB_CXX` names another compiler).

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| use case 1, uncacheable single-line lock, link 100 cycles, home 16 cycles | 686 cycles | 720 cycles | `make test` (`latency` at 4 sockets) |
| use case 1, uncacheable split-line lock | 710 cycles | 720 cycles | `make test` (`latency` at 4 sockets) |
| use case 2, worst wait with all 64 requesters saturating and all tenants eligible | 63 tenures (512 grants, 108,160 cycles, 58.1 requests waiting at a grant on average), at 4 sockets on commit `501a51c` | 64 tenures | `make long` (`fairness`) |
| use case 2, each tenant's share of quiesced cycles over 200,000 cycles, every requester asking for one fixed tenant | 39.94, 25.11, 20.39 and 14.56% against 40.06, 24.92, 20.03 and 14.98% programmed (worst error -2.83%), budgets summing to 16% of the cycles, 15.8% quiesced, at 4 sockets on commit `501a51c` | within 5% of the programmed share | `make long` (`weighted_share`) |
| use case 2, the regulator alone with the same rates and tenure-shaped charges | worst error 0.85% (seed 1) and 2.13% (seed 2), the same at bucket depths 128 and 4,096 | within 5% | `bash dv/unit/run_unit.sh reg build/unit/reg share` |
| use case 3, victim throughput beside back-to-back split locks on a 1% quiesce budget, the same victim requests in every window | 99.01% of its throughput alone (25.86% with no budget), at 4 sockets on commit `501a51c` | within 3% | `make long` (`isolation 4 65`) |
| use case 3, the same split locks under trap policy | 101.22% of its throughput alone, no tenure, at 4 sockets on commit `501a51c` | no quiesce | as above |
| use case 5, far atomics on distinct lines, one slice, home latency 16 | 1.000 per cycle (2,000 in 2,000 cycles) | 1 per cycle | `make test` (far unit test `rate`) |
| use case 5, back-to-back same-line adds | 2.000 cycles each at the response, 1.992 at acceptance | 2 cycles | `make test` (far unit test `chain`) |
| use case 5 at the top, distinct lines and same-line adds | 1.000 per cycle on each slice, 1.992 cycles per add | 1 per cycle, 2 cycles | `make test` (`far_rate`, `far_chain` at 2 sockets); `make long` at 4 sockets |
| unit and system tests | 333 passed, 0 failed and no listed known failure in the final CI run on commit `347b7b1`: 116 system test lines (70 at two sockets, 43 at four, 3 in the builds without far atomics and without the regulator) and 217 unit tests, among them the relay's 72 (`group` at eight sockets and `group4` at four), the messenger's 20 at eight sockets, the group topology's 8, the two-bank arbiter's 8 at eight sockets and the regulator's run on both the behavioural array and the macro models. The group system lines of `make group` are outside CI (known issues) | all pass | `make test` |
| master restart in a peer's committed tail across two MMIO lines, peer `TIMER_ACCESS` 2,000 above the master's 1,024 | `Resume` follows the executor's last confirming read and no other write reaches the lines between the lock's read and write (`init_floor` at 2 sockets in CI, at 4 in `make long`). With no peer answering, the init phase ends 12,803 cycles after the master's reset against the floor of 12,800 (`init_timeout`) | no intervening write, floor of 6 x 2,048 + link timeout | `make test`, `make long` |
| RTL line and branch coverage | 98.7% of lines (2,518 of 2,552) and 96.0% of branches (967 of 1,007) of the two-socket build in the final CI run on commit `347b7b1`. `pls_far_reject` (used only without far atomics), `pls_arb_bank` (built only at eight sockets), the relay's and the topology's files (built only with `GROUP_ENABLE`) and the files that hold only packages or wiring (`pls_far`, `pls_quiesce`, four packages) have no coverage points | 90% | `make coverage` |
| functional coverage | 106 of 106 bins hit over the 116 system test logs of the final CI run (corner cases, traffic open at `StopReq`, class by policy, bucket modes, abort causes, stuck-agent kinds, lost and duplicated link messages, restarts, far operations by size, compare-and-swap hit and miss, poison and chain lengths) | every bin hit | `make coverage` |
| mutants | 68 drawn rows (M00 to M75, less six whose lines are gone, M44, whose line the tail-floor change rewrote, and M55, which did not build): 65 killed, M13 and M51 waived, and M56 recorded as equivalent. eqy proved M56 with the macros off. With them on, SymbiYosys proved the RAM wrapper's two bodies equal on every row written since reset, and that the tally reads no other row is argued from its code. The far, ALU, package, FIFO, far-responder, root-port shim, messenger, arbiter, relay, group topology and regulator rows are killed by unit tests, the RAM wrapper's row by the tally unit test on the macro models, and the others by short two-socket test lists. M67 and M68, on the tail floor's lines, and M69, drawn in place of M44, are killed. Fourteen rows (M11, M13, M19, M27, M38, M40, M43, M51, M58, M64, M65, M67, M68, M69) were moved with their lines when the group wiring shifted them, and M03 to M06, M35 and P04 with the messenger's link mapping. M70 to M75, drawn on the relay, the group topology, the strapped link ports and the two-bank arbiter, are killed by the unit tests `group`, `topology`, `xmsg8` and `arb_banks`. No row is drawn yet on the group lines of `pls_top`, the sequencer, the stop controller and the recovery unit. The whole table ran in the final CI run on commit `347b7b1` | every one killed or proved equivalent, at most two waived | `make mutants` |
| planted faults (root-port shim order, messenger acknowledgement) | 4 of 4 killed (P01 to P03 by the root-port shim unit tests, P04 by the messenger unit test) | every one killed | `make mutants` |
| whole CI run, all 8 cores | 17.2 minutes (1,033 s) and 5,634 s of processor time on commit `347b7b1` from a clean clone with an empty HOME, on a machine that also ran a 6-thread layout: lint 54 s (37 s of processor time), elaboration 67 s (52 s) and the proofs 131 s (94 s) beside the test stage, test 740 s (3,561 s), mutants 547 s (1,888 s). It printed 413 passed, 0 failed | 30 minutes | `.ci/run` |
| whole CI run pinned to 2 cores | 41.8 minutes (2,510 s) and 4,973 s of processor time on commit `a304bb3`, under `taskset -c 0,1`. Not measured again since. The relay's, the eight-socket messenger's and the topology's unit tests and the group lint and elaboration lines have since been added, and the run on 8 cores used 5,634 s on commit `347b7b1` | 60 minutes and 6,000 s of processor time | `taskset -c 0,1 .ci/run` |
| fresh seeds of the stop, contention, reset and link-fault tests | Three full rounds, each of the 16 lines of the fixed seed list and 240 fresh lines (20 seeds each of `traffic_quiesce`, `contention`, `reset_other`, `reset_holder`, `link_fault` and `lock_mid_quiesce` at 2 and 4 sockets), no fresh seed in two rounds. Round one on commit `ca5680e`: 255 passed, 1 failed (`traffic_quiesce 4 421630`), 2 hours and 12,381 s of processor time. Round two on commit `501a51c`: 252 passed, 4 failed (`traffic_quiesce 4` 209433 and 896084, `reset_other 4` 346091 and 682381), 2 hours and 11,574 s. The `traffic_quiesce` failures were the testbench's check of DMA writes after a `StopAck`: it missed the older writes that a waiting completion pushes into the fabric, which the interface specification allows. The `reset_other` failures were the model's check of a socket's ports at a `StopAck` that had waited past its `Resume` and left after the next `StopReq` reached the socket. Both checks were fixed in the testbench, no RTL changed for them, and the five seeds are in the fixed list and pass (`dv/run_tests.sh`). Round three on commit `9eaa3eb`, before the MMIO access limit's bound and the tail floor, with the 21 lines of the fixed list and 240 fresh lines: 261 passed, 0 failed, 2 hours 5 minutes and 12,001 s of processor time | no new failure | `make seeds` |
| arbiter grant bound and single holder, one bank and two banks, and the sequencer's single holder and init phase | 6 proofs: 5 unbounded (abc pdr) and a cover run at depth 20. The two-bank grant bound is proved with two requesters per bank, and the init phase with `init_limit` below 16 | proved | `make formal` |
| messenger at two and four sockets, link straps and relay inputs at 0, against its RTL of commit `3f10338` | equivalent: 4,884 and 2,689 partitions, each closed by SAT induction, 12 minutes 46 s for both on two jobs of a shared machine | equivalent | `make equiv` |
| flat lock model and messenger models | 4 lock configurations (64,422 to 2,490,424 states, 2 to 143 s) and 3 link configurations (9,014, 480,583 and 100,616 states, 0 to 8 s), on two threads of a shared machine | pass, each under 5 minutes | `make model` |
| two-level lock protocol model (eight sockets) | 25 configurations, each on one thread of a shared machine, three at a time. 23 pass with 72,756 to 1,538,024 states and 4 to 112 s each. `group_report_down` and `group_report_cut` fail with the open counterexamples G6 and G7 of the model notes, a member's link-down `Init` taken as its answer to the relay's `Init` and a commit from before the system master's restart. The runs found G1 to G5 before, whose fixes are in the specification's Eight sockets section | pass, each under 5 minutes | `make model` |
| whole `pls_top` synthesized in ASAP7, 4 sockets, commit `3f10338` | 576,225 cells, 79,711 flops, 91,668 um2, 65 fakeregfile_32x46 and 50 fakeregfile_64x64 macros from the RAM wrapper; 37 minutes of Yosys and OpenSTA | none | `make synth` |
| whole `pls_top` at 3.0 ns, slow corner, commit `3f10338` | +205 ps worst slack, TNS 0 (input to register +205 ps, input to output +275 ps, register to output +900 ps, register to register +774 ps). The worst paths run from a root port's non-posted input into its hold buffer's stored flags and read pointer, and from a completion input to its ready output | positive slack | `make synth`, then `make sta` |

The whole-block netlist is of commit `3f10338`, which has the tail floor, the
executor's registered `access_idle` and the arbiter's two-bank path (not built
at four sockets). Main's default build differs from it by the group wiring of
`pls_top`, which is not built with `GROUP_ENABLE` at 0. eqy proves the
messenger, the quiesce unit, the recovery unit and the register file at their
defaults equivalent to their RTL before the groups (`make equiv`), and the
flattened default netlist has the same cells by type and count. The
regulator's charge read (+968 ps in the netlist of commit `4200e8c`) was not
timed apart in this one. Its paths run from register to register, whose worst
slack here is +774 ps.

Units laid out alone at 3.0 ns (`make pnr DESIGN=pls_<unit>`): setup at the
slow corner and hold at the fast corner after routing, power at the slow
corner. The commit column names the RTL each row was laid out from.

| unit | commit | setup WNS | setup TNS | hold WNS | core area (um2) | utilisation | cells | flops | macros | DRC | power |
|---|---|---|---|---|---|---|---|---|---|---|---|
| cluster shim (`pls_cshim`) | its RTL of `27ead8c`, unchanged since | +1,057 ps | 0 | +28 ps | 11,664 | 2.3% | 1,934 | 155 | 0 | 0 | 0.179 mW |
| stop controller (`pls_quiesce`) | `0443b19` | +1,281 ps | 0 | +29 ps | 773 | 45.2% | 2,640 | 371 | 0 | 0 | 0.259 mW |
| recovery (`pls_ras`) | `4200e8c` | +1,002 ps | 0 | +31 ps | 1,139 | 48.4% | 4,408 | 449 | 0 | 0 | 0.446 mW |
| arbiter (`pls_arb`) | `ca5680e`, equivalent at four sockets | +1,209 ps | 0 | +30 ps | 7,465 | 41.0% | 22,304 | 2,762 | 0 | 0 | 2.020 mW |
| regulator (`pls_reg`) | `0443b19` | +871 ps | 0 | +13 ps | 15,426 | 42.3% | 15,670 | 1,352 | 20 | 0 | 40.1 mW |
| register file (`pls_csr`) | `9eaa3eb` | +1,040 ps | 0 | +5 ps | 11,202 | 43.7% | 19,785 | 2,390 | 10 | 0 | 21.1 mW |
| messenger (`pls_xmsg`) | `60ad1d2`, whose messenger RTL is that of main | +426 ps | 0 | +44 ps | 8,981 | 42.6% | 28,408 | 3,927 | 0 | 0 | 9.23 mW |
| executor (`pls_rmw`) | `c83264d` | +1,384 ps | 0 | +31 ps | 5,513 | 44.1% | 20,619 | 1,647 | 0 | 0 | 4.62 mW |

The cluster shim's die is set by its 8,134 port bits, not by its cells, and its
detailed routing took 67 minutes and 9.4 GB. The arbiter (commit `ca5680e`,
whose arbiter is equivalent to main's at four sockets) took 2 hours 59 minutes and 20,093 s
of processor time on a machine shared with the seed rounds, with a peak of
12.0 GB, of which 2 hours 7 minutes were detailed routing (10,953 violations
after the first pass, none after the last). The reset check of the routed
netlist (`make pnr_gate`) passed on the cluster shim, the stop controller and
the arbiter, and passes on the recovery unit, the executor and the stop
controller laid out again. On the messenger it passes with three outputs
proved after simulation left them unknown.

The messenger took 46 minutes with 4 threads (`PNR_CORES=4`), 30 of them in
detailed routing, with a peak of 9.5 GB, and had every pin on every track. The
recovery unit, laid out again after the tail floor changed it, took 15 minutes
with 6 threads, 7 of them in detailed routing, with a peak of 3.2 GB and its
pins on every second track. The executor took 39 minutes with 4 threads, 25 of
them in detailed routing, with a peak of 7.2 GB and its pins on every second
track. The stop controller, laid out again on commit `0443b19` because its RTL
had changed since its first layout, took 4 minutes with 4 threads. The
machine was shared with testbench builds and CI runs.

The regulator's first attempt (commit `9eaa3eb`, with every pin on every
track) took 2 hours 11 minutes with 8 threads (`PNR_CORES=8`), of which 1 hour
49 minutes were detailed routing, and ended with one metal-spacing violation on
M5 between the `clk` pin and the `write_data[0]` pin on the next track of the
top edge (+1,069 ps setup, +12 ps hold). Its second attempt (commit `0443b19`,
the same regulator RTL, pins on every second track) took 21 minutes with 6
threads, 13 of them in detailed routing, with a peak of 8.5 GB. Its violations
fell from 4,259 after the first pass to none by the 7th iteration. Of its
40.1 mW, 38.5 mW are the 20 macros, whose figures come from the platform's
placeholder register-file models. The reset check of its routed netlist
(`make pnr_gate`) passed after both attempts. The register file
(the same commit) took 57 minutes and 11,707 s of processor time with 8 threads,
with a peak of 8.8 GB, of which 39 minutes were detailed routing (4,650
violations after the first pass, none by the 7th iteration). Its 10 macros take
19.2 mW of its 21.1 mW, and its reset check passed.

Units synthesized alone at 3.0 ns, slow corner, each with no negative slack
(`make synth DESIGN=pls_<unit>_syn PLS_FILES=$PWD/syn/pls_<unit>_syn.f`, and
`make synth DESIGN=pls_ras`):

| unit | worst slack | register to register | cells | flops | area (um2) |
|---|---|---|---|---|---|
| root-port shim (`pls_ioshim`) | +546 ps | +1,061 ps | 40,487 | 6,169 | 6,566 with 14 macros |
| cluster shim (`pls_cshim`) | +1,438 ps | +2,330 ps | 5,650 | 155 | 480 |
| intake (`pls_intake`) | +1,560 ps | +2,051 ps | 19,634 | 3,206 | 3,502 with 9 macros |
| messenger (`pls_xmsg`) | +1,003 ps | +1,536 ps | 27,083 | 3,927 | 3,579 |
| arbiter (`pls_arb`) | +1,722 ps | +1,903 ps | 22,783 | 2,762 | 2,970 |
| stop controller (`pls_quiesce`) | +1,354 ps | +2,387 ps | 2,198 | 371 | 304 |
| recovery (`pls_ras`) | +949 ps | +2,124 ps | 3,838 | 409 | 501 |
| executor (`pls_rmw`) | +1,536 ps | +2,078 ps | 18,618 | 1,646 | 2,219 |
| regulator (`pls_reg`) | +1,488 ps | +1,488 ps | 12,638 | 1,352 | 6,148 with 20 macros |
| register file (`pls_csr`) | +1,479 ps | +1,802 ps | 15,793 | 2,390 | 4,462 with 10 macros |
| far-atomics engine (`pls_far`) | +1,690 ps | +1,984 ps | 59,265 | 9,146 | 9,328 with 5 macros |
| relay (`pls_group`, eight sockets) | +1,156 ps | +1,677 ps | 69,982 | 8,373 | 8,674 |
| arbiter (`pls_arb`, eight sockets) | +1,699 ps | +1,753 ps | 51,028 | 6,498 | 6,700 |
| messenger (`pls_xmsg`, eight sockets) | +675 ps | +1,255 ps | 36,879 | 5,384 | 4,923 |

The root-port shim, intake, stop controller, recovery, executor and register
file rows are of commit `4dc0e46` and the regulator's of commit `ca5680e`. The
cluster shim, messenger, arbiter and far-atomics rows are of earlier commits
and were not taken again in this release. The relay's row is of commit
`8eb30b9`, from `make synth DESIGN=pls_group`.

The eight-socket rows of the arbiter and the messenger are of commit
`21c5286`, from `make synth DESIGN=pls_arb8` and `make synth DESIGN=pls_xmsg8`
(shells `pls_arb8_syn` and `pls_xmsg8_syn`, built with `PLS_MAX_SOCKETS=8`).
The messenger is built with its four strapped link ports and six producers,
the relay being the sixth as in `pls_top` with groups. Its link-port straps,
`restart_links` and `hold_init_ack` are ports of the shell and carry the port
budget. The worst paths are these:

| unit | worst path | register to register |
|---|---|---|
| arbiter, eight sockets | tenant of a `LockReq` from socket 7 (`msg_rx.msg`) through the deny lookup into the age pairs (`older_q`) of bank 1 | `deny_next_q` through the Deny scan and the tenant mux over 128 slots into the Deny flit |
| messenger, eight sockets | `socket_id` into the send queue of link port 3 | `queue_count` of link port 1 into the send queue of link port 3 |

## Known issues

Targets missed or not yet measured:

- The 30-minute aim of the whole CI run holds on 8 cores (17.2 minutes on
  commit `347b7b1`), not on 2 cores (41.8 minutes pinned with `taskset` on
  commit `a304bb3`, not measured since). The run on 8 cores used 5,634 s of
  processor time of the 6,000 s limit, so little room is left for new lines.
- Layout (`make pnr`) has run on eight of the eleven units. The cluster shim,
  the stop controller, the recovery unit, the arbiter, the register file, the
  messenger, the executor and the regulator have positive setup and hold
  slack and no DRC violation. The regulator needed a second attempt, with its
  pins on every second track.
- The root-port shim missed its layout in both attempts, so it has no row. The
  first (commit `0443b19`) stopped in clock tree synthesis: 5,656 endpoints,
  all reached from input ports, had hold violations (worst -288 ps at the write
  data of its hold buffer's `fakeregfile_32x46` macros) while the port delays
  were taken from the ideal clock edge, and hold repair reached the flow's
  buffer limit. The second (commit `4896679`, port delays from the clock tree)
  passed clock tree synthesis with 345 hold buffers and stopped in global
  routing with 633 overflowing edges along the die's edges, where its 7,388
  port bits sit on every track of a 132.57 um die. Its best figures are those
  after clock tree synthesis: +139 ps setup and +0.03 ps hold slack. A larger
  die with pins on every second track was not tried.
- The far-atomics engine has no layout. Its first attempt (commit `3f10338`,
  6 threads) was killed by the machine's memory in detailed routing, with the
  router at 20.9 GB of the 24 GB. The second continued from the same global
  route with 2 threads, which held the router near 19 GB, and was stopped after
  an hour, in the first repair iteration of detailed routing (15,907
  violations after the first pass), because it could not end within the
  session. Its best figures are those after global routing: 60,309 cells,
  +1,034 ps setup and +0.5 ps hold slack, no overflow.
- The intake missed its layout in both attempts, so it has no row. Its 19,684
  port bits set the die, and its cells fill about 1% of the core. The first
  attempt (commit `3f10338`, every pin on every track, a 271.89 um die, 6
  threads) stopped in global placement after 35 minutes. Routability-driven
  placement inflated the cells by 129% against the congestion of the pin nets
  at the die's edges, the overflow stayed near 0.13 for about 4,000
  iterations, and the placer ended with "RePlAce diverged". The second
  (commit `40e2994`, a pin on every second track, a 543.51 um die) stalled
  the same way at an overflow of 0.17 and was stopped after 55 minutes. It
  was started again on commit `932a92b` with routability-driven placement
  off. It placed in 26 minutes and passed clock tree synthesis about 2 hours
  in, with 5,184 hold buffers on 506 endpoints, and was in the flow's
  stage reports before global routing when the release was stated. The flow's
  reports take 20 to 40 minutes a stage on its ports. It has no routed figure.
  Its best figures are those after clock tree synthesis, the worst over both
  corners: +230 ps setup slack, TNS 0, and +0.01 ps hold slack.
- `make seeds` has not run on the release RTL. Its last round (commit
  `9eaa3eb`, 261 passed, 0 failed) predates the MMIO access limit's bound,
  the tail floor and the group wiring.
- The layouts before commit `4896679` took their port delays from the ideal
  clock edge, which credits each input path with the clock tree's latency for
  setup and charges it to hold. Their rows were not taken again with the
  present constraint.
- The reset check's proof is bounded. On the messenger, whose `msg_tx_ready`,
  `msg_rx.valid` and `linkstat.replay_valid` stay unknown in the cell models'
  simulation (X pessimism on bit 1 of its two round-robin pointers), it shows
  them independent of the initial state for 8 cycles after reset, not for
  ever. A bound of 16 did not finish in 10 minutes, because the unreset queue
  and replay storage must be shown not to reach the outputs.
- The regulator's 20 macros hold 16 to 32 bits of their 64 per entry, and the
  register file's eight macros of 32-bit tallies use half of theirs, so at
  least 40% of the 30 macros' bits are unused. The platform's other shapes
  are 32 x 46 and 128 x 64, and pairs of 32 x 46 macros were not tried.
- `make pnr` stops detailed routing after 16 iterations, and a unit whose last
  violations take longer ends with them in its DRC column.

Failing tests: `dv/tests/cases/known_failures.txt` is empty, and no test of
`make test` is listed as a known failure.

Weaknesses found by probes and reasoning:

- A locked MMIO read to a device with strict posted ordering that has more than
  16 posted writes queued ahead of the completion expires with `RspError`,
  because the stopped root port takes no more posted writes. This is the
  specified behaviour, and `traffic_quiesce` at 4 sockets, seed 41, shows it.
- A peer holds its `InitAck` to the restarted master until its executor has
  no further access to issue, which can take up to six access limits (12,288
  cycles). Meanwhile the master replays its `Init` every link timeout, and
  after `LINK_DOWN_REPLAYS` replays (about 4,100 cycles with the defaults) it
  takes the link down and sends `Init` again. `init_floor` shows this and
  passes, because a link going down during the init phase is no answer. The
  link-down counts and replay reports that this adds are not checked by any
  test. A design in which the peer answers at once and the master always waits
  for the floor was tried on a branch and not landed: it delays every
  power-on by 12,800 cycles and two reset tests failed on it in the time
  available.
- An `Unlock` of an epoch granted before the master's restart, sent by a peer
  whose executor finishes its committed tail, reaches the restarted master,
  whose epochs start again. In `init_floor` it is dropped because it arrives
  in the init phase or is cleared by a replayed `Init`. By reasoning, if link
  loss delays it until the restarted master holds an epoch of the same number
  with its holder on that socket, the master would take it as that epoch's
  commit. No test reaches this.
- The init floor assumes that the master's `Init` reaches each peer without
  loss. A lost and replayed `Init` lets a peer's executor commit up to one link
  timeout later, which the floor does not cover.
- `init_floor` was run once on a copy of the RTL whose init limit was
  `TIMER_INIT` alone (no floor), with the stop controller checker's floor
  assertion taken out. It failed: a cluster of the master's socket wrote the
  second MMIO line between the lock's read and its write at cycle 7,798.
- The low-severity fault H5 of the design review holds in the four-socket
  build too: a peer whose `TIMER_LINK` is above the master's reports a lost
  `StopReq`, `Grant` or `Flush` after the master's watchdog has fired, so the
  log names a timeout, not link loss. Its fix (`StopReq` carrying the master's
  link timeout) is part of the eight-socket work and is not built.
- A flush run again after an abort whose flush watchdog expires ends in
  `Resume` with the stalled writes not yet visible, as after the abort-ack
  timeout (`flush_stuck`).
- The testbench's fabric answers an MMIO request dropped by a reset of its
  target copy at the latest allowed time (8,192 cycles) unless `+owed_random`
  draws the cycle from the seed or a test moves it. `reset_mmio_in_stop` lands
  the answer inside the next stop, before the stop limit, and the stop then
  completes without an abort. Two `reset_other` lines at 2 sockets run with
  `+owed_random`. An MMIO write that had reached the device before the reset
  is still answered `RspError`, although it took effect, because the
  specification makes no exception for it.
- `offer_link_back` covers a locked request offered at a cluster port before a
  link-down stop and taken by the intake once the link is back, which is
  served. It reaches that by 15 offers in one cycle that the intake takes one
  per cycle, with a link of one cycle each way, not by a cluster entry still
  busy with an earlier request. The reference model accepts either answer for
  a request taken in the 4 cycles after the master's `InitAck` is sampled,
  because the specification gives no delay from the link's return to the
  intake.
- `STALE_LOCAL` is moved by two tests. In `status_stale_resume` a `Resume` of
  another epoch reaches a socket that its local watchdog released during a link
  drop. In `status_stale_flush` a `Flush` and a `Resume` reach a socket that
  was reset during the epoch and released by its local watchdog before its cut
  link came back. The second `Resume` after a doubled `Init` is not tested,
  because the specification does not say whether the first of those `Resume`s
  makes its epoch the socket's own. A `Resume` of the socket's own epoch that
  reaches it after its local watchdog release counts in `UNEXPECTED_LOCAL`.
- The reference model excuses a missing `AbortAck` only from a peer restarted
  during the abort, or from a peer whose link to the master a test cut. The
  second excuse holds only once the abort-ack limit in use has passed, and
  only while the cut lasts or for less than both link timeouts, two link
  latencies and 128 cycles after it ends. The 128 cycles assume that a peer's
  executor settles at once after the `Abort`, which holds for every model in
  the testbench. Of the link-fault, link-down and reset lines of the three
  lists, only `status_stale_resume` reaches that excuse.
- The 32-bit counter wrap, the saturation of `ERR_COUNT` and the
  `TENANT_QUIESCED_HI` latch with a non-zero high half are not checked, because
  no simulation reaches 2^32 events. `TENANT_QUIESCED` is compared within 8
  cycles per tenure, not exactly.
- The reference model does not check a peer's ports at a `StopAck` that leaves
  after its `Resume` reached the socket, also when the next `StopReq` has
  reached the socket since. Such `StopAck`s are counted and printed.
- `posted_behind_np 4 10` does not reach its own corner, because the posted
  writes have completed when the stop reaches the device's socket. The
  functional coverage bin of that corner is hit by `traffic_quiesce` and the
  reset tests. `Init` and `InitAck` faults have no system coverage bin; the
  messenger unit tests cover them.
- M67 (the master's init counter standing still) is killed only by
  `init_timeout`, through the stop controller checker's `a_init_bounded`. M68
  (the tail floor read as its maximum) is killed only by
  `status_stale_resume`, through the recovery checker. `abort_tail` passes
  with M68.
- The mutants M13 and M51 are waived, each with its reason in the table. Neither
  was proved equivalent. Only 2 of the 6 rows of the regulator's draw are on
  control lines, because only the regulator's changed lines had control
  candidates.
- M56 only clears one tally copy's `FORCE_MACRO`. eqy proved it equivalent with
  the macros off but cannot with them on, because it pairs nets by name and the
  mutant's array names its rows unlike the macro model. A SymbiYosys proof of
  the whole tally did not finish in 45 minutes. What is proved with the macros
  on is that the RAM wrapper returns the same data on the macro model as on its
  array for every row written since reset. That the tally reads no other row is
  argued from its code.
- `pls_top` has two rows for 115 candidate lines, most of them port wiring, and
  the interfaces and two packages hold no candidate line. Package enumeration
  values are not candidates, because their mutants do not build. With every
  cluster port's fabric read data blocked (M64), 15 of the 18 short two-socket
  tests of the mutant and register lists still pass, because only tests with
  cluster read traffic check that data.
- A chain head of the far-atomics engine that has waited 8 cycles behind other
  chains' forwards holds the slice's new arrivals until it is selected, so two
  busy lines can briefly stop a slice's intake.
- The far-atomics engine's checker asserts that every accepted atomic is
  answered within the response bound of the design notes, but no test reaches
  the worst case of that bound (the largest count seen in the unit tests is
  128 of 145), and an atomic's wait in the arrival stage before it takes a
  tracker entry is not bounded.
- The messenger's planted fault P04 was run against the new acknowledgement
  check only, so that the old check would have missed it rests on reasoning.
- Two restarts of one copy combined with a duplicated `InitAck` are not
  model-checked.
- The regulator's charge read addresses its level and flag tables straight
  from the grant and tenure tenants of the sequencer, without a register of its
  own. In the whole-block netlist of commit `4200e8c` its worst path kept +968 ps (design notes,
  Synthesis).
- A socket released by a `Resume` taken while it accepts any epoch (after a
  reset or the master's `Init`) keeps the epoch of its last `StopReq`, so a
  later message of the releasing epoch counts as stale, not unexpected. The
  specification leaves this open, and no test aims at it.
- The straps `socket_id_i` and `master_socket_i` are timed as data inputs, and
  they are among the worst paths of the whole-block timing.
- The flat lock model (`pls_lock.m`) never fires the init timeout after a
  restart, and never fires the abort-ack timeout, because each run allows one
  watchdog expiry and the abort uses it up. Its init-timeout guard can expire
  before the `Init` has arrived. It also does not run a cut flush again, which
  the interface specification's Abort section requires.

Eight sockets, on main and not part of release 1.0:

- `pls_top` with `GROUP_ENABLE` at 1 carries the group straps, the relay
  (`pls_topology`, `pls_group`), the messenger's strapped link ports above
  four sockets, the two-level sequencer rules with the system master's
  handling of `Fault`, and the two-level timer floors. It passes lint and
  Yosys elaboration in CI at four sockets and with `PLS_MAX_SOCKETS=8` at
  eight. The default test list also passes on a build with `GROUP_ENABLE` at
  1 and the straps naming one group, which runs the one-level rules.
- `make group` runs 22 lines on the four-socket build strapped as two groups
  of two, with a two-level reference model written from the specification and
  the invariant checkers on: a lock from each group, contention, a stuck
  agent in the relayed group, lost messages on a member link and between the
  group masters, restarts of a member, of the relay's copy and of the system
  master, exhausted credits, the relay's link timeout, and the system tests of
  the two-level model's counterexamples G1 to G5 and of the design review's
  H1 to H3. On commit `133f8c4` 21 passed and `group_link_timeout` failed (below),
  in 9 minutes and 1,079 s of processor time with the build.
- The group lines are not in CI. CI's four-socket testbench is built with
  `GROUP_ENABLE` at 0, the release's build, so the group straps cannot be set
  on it, and a grouped build of its own with these lines would add
  about 1,079 s of processor time (`make group`) to a run that used 5,634 s of
  its 6,000 s.
- `group_link_timeout` fails, as it must until the fix of the design review's
  H5 is built. A relay whose `TIMER_LINK` is above the system master's
  replays a lost `StopReq` after its own link timeout (8,194 cycles after the
  loss), sends no `Fault`, and the epoch aborts with `CauseStopTimeout`. The
  fix (`StopReq` carrying the master's link timeout) changes the four-socket
  build too, so it waits for the release to be stated.
- `make long` runs eight lines at eight sockets strapped as two groups of
  four. All eight passed once on commit `fcaa0e1` (27 minutes, 3,092 s of
  processor time), each figure from one seed. The reference model's window for
  the relay's own socket (Decision 26) changed after that run, and the eight
  lines were not run again:

  | figure | value | target |
  |---|---|---|
  | use case 1 from socket 5, a relayed member, every link at 100 cycles | 1,315 cycles single-line, 1,339 split-line | 1,400 cycles (12 link latencies plus 200) |
  | use case 2, worst wait with all 128 requesters saturating | 127 tenures (512 grants, 110.0 requests waiting at a grant on average) | 128 tenures |
  | use case 2, weighted shares over 200,000 cycles | worst error -2.63% | within 5% |
  | use case 3, victim beside split locks on a 1% budget | 97.92% of its throughput alone (26.65% with no budget) | within 3% |
  | use case 3, the same locks under trap policy | 98.20% of alone, no tenure | no quiesce |
  | use case 6, stuck agent, lost `StopReq` on a member link, lost `StopAck` between the group masters | `CauseStopTimeout` naming socket 5 and agent 21, `CauseLinkLoss` on the relay's `Fault`, `CauseLinkLoss`, each followed by a lock answered `RspOk` | as specified |
  | use case 6, restart of socket 5 | one abort, the relay's `Fault` of its `Init`, every stop ended in `Resume`, 193 locks `RspOk` | as specified |

- Mutant rows M70 to M75 are drawn on the relay, the group topology, the
  messenger's strapped ports and the two-bank arbiter, and each is killed by
  its unit testbench. The group lines of `pls_top`, the sequencer, the stop
  controller and the recovery unit have no row yet, because their rows need
  a grouped system build, which CI does not have.
- The flat-port wrappers of the equivalence proofs (`dv/mutants/eqy/`) repeat
  the port flattening of the synthesis shells in `syn/` for the register file,
  the quiesce unit and the messenger (`duplicates` lists them), and the
  topology unit testbench connects `pls_topology` with the same port list as
  `pls_top` does. The eight-socket arbiter's synthesis shell repeats the
  four-socket one but for its socket count and a check of the define, and the
  eight-socket messenger's repeats the four-socket one's producer flattening.
  They were left as they are.
- The relay alone synthesizes to 69,982 cells at eight sockets, more than the
  far-atomics engine, because its 4 member queues of 24, its 64-entry
  `LockReq` queue and its 16-entry answer queue are flops. RAM macros for the
  member queues were not tried.
- The topology register is not built. A new register would answer at an
  address that the default build refuses with `PSLVERR`, so the default
  build would change.
- The relay's event pulses have no counters in the register file.
- `pls_top` itself was not proved equivalent to its earlier RTL. Its units
  were (`make equiv`), and the default build's flattened netlist has the same
  cells, by type and count, as that of commit `962c391`.
- The two-level model checks link down at either end of each link and at both
  ends of one, and five more pairs of events. Two of those pairs fail (G6 and
  G7 of the model notes), and `make model` fails with them until the
  specification settles them. Other pairs of events, the replays before a link goes down,
  the member queue's size and the stuck agent's number are left out, and its
  runs with an abort have fewer than three requesters. Its timer figures for
  two levels are derived, not checked.
- The two-bank arbiter's grant bound is proved with two requesters per bank.
  With four per bank abc pdr had not finished after 400 s. At 128 slots the
  bound rests on the order proof and the unit test (longest wait 128 tenures
  with all 128 requesters saturating). Its Deny scan and tenant mux over 128
  slots were synthesized and timed only in the arbiter alone, where the scan
  is the worst register-to-register path at +1,753 ps. They have not been laid
  out, nor timed inside an eight-socket `pls_top`. Its two-bank branch repeats
  the one-bank branch's deny and arrival logic, which stays as it is until the
  release is stated. The interface specification's Arbitration section still
  gives the four-socket rules only.
