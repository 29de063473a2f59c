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
| `make test` | Unit tests and the system tests at two and four sockets on fixed seeds, and a build without the far-atomics engine and one without the regulator, both at two sockets. Prints `N passed, N failed`. A test named in `dv/tests/cases/known_failures.txt` that fails is reported as a known failure and does not count as failed. In CI the plain two-socket testbench is built with RTL coverage. |
| `make coverage` | Merges the coverage of the last test run and reports RTL line and branch coverage against 90%. |
| `make formal` | The SymbiYosys proofs of the arbiter's grant bound and single holder. |
| `make mutants` | Applies each one-line RTL fault of the drawn mutant table (`dv/mutants/mutants.tsv`) and of the planted-fault table (`dv/mutants/planted.tsv`), both deliberate test bugs, to a copy of the RTL and runs its test. A mutant is killed only by a failing check or the cycle watchdog, never by a build error or a wall-clock time-out. Waived rows are listed and not run. |

Outside CI, `make long` runs the use case 2 and 3 tests at four sockets
(`fairness`, `weighted_share`, `isolation`, about 5 to 11 minutes of processor
time each), `make model` runs the rumur models (Debian package `rumur`),
`make seeds` runs the stop, reset and link-fault tests on 20 fresh seeds each at
two and four sockets, and `make synth` synthesizes the default build of
`pls_top` at four sockets in the OpenROAD flow's ASAP7 platform and prints the
slow-corner timing report (`scripts/syn_report.py`). `make sta` times
the synthesized netlist in OpenSTA with every data input launched from a flop
(`syn/sta_ring.py`), because per-port input delays on the block's 77,848 input
bits made the search run for hours. `make synth
DESIGN=pls_far_syn PLS_FILES=$PWD/syn/pls_far_syn.f` (likewise the other
`syn/pls_*_syn.f` shells, and `DESIGN=pls_ras` with no shell) synthesizes one
unit alone.

`make ci` runs lint, elaboration and the proofs beside the test stage's builds,
starts each build's tests as soon as that build is done (4-socket tests first),
and starts the mutants once the test builds are done. A system testbench that
runs at most four tests (the two variant builds and every system mutant) is
compiled at `-O1`, the others at `-Os`. A mutant takes its build slot before
its time limit starts and stops at its first failing test. Testbench builds on
one machine share four build slots (lock files in `$TMPDIR`,
`PLS_BUILD_SLOTS`), so parallel runs queue instead of filling the memory. The lock protocol model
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

| figure | value | target | measured by |
|---|---|---|---|
| use case 1, uncacheable single-line lock, link 100 cycles, home 16 cycles | 686 cycles | 720 cycles | `make test` (`latency` at 4 sockets) |
| use case 1, uncacheable split-line lock | 710 cycles | 720 cycles | `make test` (`latency` at 4 sockets) |
| use case 2, worst wait with all 64 requesters saturating and all tenants eligible | 63 tenures (512 grants, 109,569 cycles) | 64 tenures | `make long` (`fairness`) |
| use case 2, each tenant's share of quiesced cycles over 200,000 cycles, every requester asking for one fixed tenant | 39.94, 25.11, 20.39 and 14.56% against 40.06, 24.92, 20.03 and 14.98% programmed (worst error -2.83%), budgets summing to 16% of the cycles, 15.8% quiesced | within 5% of the programmed share | `make long` (`weighted_share`) |
| use case 2, the regulator alone with the same rates and tenure-shaped charges | worst error 0.85% (seed 1) and 2.13% (seed 2), the same at bucket depths 128 and 4,096 | within 5% | `bash dv/unit/run_unit.sh reg build/unit/reg share` |
| use case 3, victim throughput beside back-to-back split locks on a 1% quiesce budget, the same victim requests in every window | 97.50% of its throughput alone (24.78% with no budget), at 2 sockets | within 3% | `dv/run_tests.sh` on the line `isolation 2 65 +time_limit=3600` |
| use case 3, the same split locks under trap policy | 101.83% of its throughput alone, no tenure, at 2 sockets | no quiesce | as above |
| use case 5, far atomics on distinct lines, one slice, home latency 16 | 1.000 per cycle (2,000 in 2,000 cycles) | 1 per cycle | `make test` (far unit test `rate`) |
| use case 5, back-to-back same-line adds | 2.000 cycles each at the response, 1.992 at acceptance | 2 cycles | `make test` (far unit test `chain`) |
| use case 5 at the top, distinct lines and same-line adds | 1.000 per cycle on each slice, 1.992 cycles per add (2 and 4 sockets) | 1 per cycle, 2 cycles | `make test` (`far_rate`, `far_chain`) |
| unit and system tests | 219 passed, 4 failed, 5 listed known failures in the run on the commit before the last test fixes: 143 system test lines at 2 and 4 sockets, with the builds without far atomics and without the regulator, and 85 unit tests. The 4 failures (`status_access_timeout` and `status_late_resume` at 2 and 4 sockets) were test expectations left behind by two rule changes of this release; with the tests fixed the 6 status lines pass (`dv/run_tests.sh` on those lines), and the rest of the stage was not rerun | all pass | `make test` |
| RTL line and branch coverage | 98.1% of lines (2,389 of 2,435) and 97.0% of branches (886 of 913) of the plain two-socket build. `pls_far_reject` (used only without far atomics) and the files that hold only packages or wiring (`pls_far`, `pls_quiesce`, three packages) have no coverage points | 90% | `make coverage` |
| mutants | 41 drawn rows (M00 to M44, less four whose lines are gone): 40 killed, M13 waived. In the CI run 38 were killed and M42 did not run because its line had moved; moved to its line, it was killed in a run of its own. M31 was killed by `counter_first_read` in a run of its own after the CI run. M13 is waived. Far, root-port shim, messenger, arbiter and regulator rows are killed by their unit tests, the others by short two-socket test lists | every one killed or proved equivalent, at most two waived | `make mutants` |
| planted faults (root-port shim order, messenger acknowledgement) | 4 of 4 killed (P01 to P03 by the root-port shim unit tests, P04 by the messenger unit test) | every one killed | `make mutants` |
| whole CI run on 8 cores | 51.3 minutes (3,079 s): lint 50 s, elaboration 91 s and the proofs 117 s beside the test stage, test 2,364 s (8,944 s of processor time), mutants 1,733 s (7,690 s of processor time) after the test builds. The 4-socket testbench build, at two compile jobs, is the longest path. A message trace and a second testbench build shared the machine for part of the run. The run printed 268 passed, 5 failed: the 4 test failures above and M42 | 30 minutes | `.ci/run` |
| whole CI run on 2 cores | not run. The 8-core run used about 16,800 s of processor time, which on 2 cores would take about 140 minutes; part of that figure is contention on the loaded machine | 120 minutes (the runner's limit) | the `time` lines of `.ci/run` |
| fresh seeds of the stop, reset and link-fault tests | 179 of the 240 lines run (all 120 at two sockets, 59 at four): 174 passed, 5 failed. The five are in the fixed list and listed as known failures | no new failure | `make seeds` (stopped after 179 lines) |
| arbiter grant bound and single holder | 3 proofs, unbounded (abc pdr) | proved | `make formal` |
| messenger models with the shared replay buffer and the InitAck wait | 3 configurations: 9,014, 480,583 and 100,616 states in 1, 29 and 5 s | pass, each under 5 minutes | `make model` |
| whole `pls_top` synthesized in ASAP7, 4 sockets | 727,401 cells, 100,842 flops, 104,349 um2, 65 fakeregfile_32x46 and 20 fakeregfile_64x64 macros from the RAM wrapper | none | `make synth` |
| whole `pls_top` at 3.0 ns, slow corner | +149 ps worst slack, TNS 0 (input to output +149 ps, input to register +381 ps, register to output +791 ps, register to register +949 ps). The worst paths run from a root port's completion input to its ready output | positive slack | `make synth`, then `make sta` |

Units synthesized alone at 3.0 ns, slow corner, each with no negative slack
(`make synth DESIGN=pls_<unit>_syn PLS_FILES=$PWD/syn/pls_<unit>_syn.f`, and
`make synth DESIGN=pls_ras`):

| unit | worst slack | register to register | cells | flops | area (um2) |
|---|---|---|---|---|---|
| root-port shim (`pls_ioshim`) | +567 ps | +1,176 ps | 39,019 | 6,167 | 6,447 with 14 macros |
| cluster shim (`pls_cshim`) | +1,438 ps | +2,330 ps | 5,650 | 155 | 480 |
| intake (`pls_intake`) | +1,426 ps | +1,966 ps | 19,680 | 3,206 | 3,494 with 9 macros |
| messenger (`pls_xmsg`) | +1,003 ps | +1,536 ps | 27,083 | 3,927 | 3,579 |
| arbiter (`pls_arb`) | +1,722 ps | +1,903 ps | 22,783 | 2,762 | 2,970 |
| stop controller (`pls_quiesce`) | +1,362 ps | +2,393 ps | 2,221 | 371 | 309 |
| recovery (`pls_ras`) | +929 ps | +2,092 ps | 3,847 | 408 | 503 |
| executor (`pls_rmw`) | +1,569 ps | +2,107 ps | 18,238 | 1,646 | 2,174 |
| regulator (`pls_reg`) | +1,663 ps | +1,663 ps | 91,972 | 10,130 | 11,166 |
| register file (`pls_csr`) | +1,229 ps | +2,040 ps | 106,720 | 15,027 | 13,572 |
| far-atomics engine (`pls_far`) | +1,690 ps | +1,984 ps | 59,265 | 9,146 | 9,328 with 5 macros |

The whole-block netlist is of the RTL before the trimmed root-port shim queues,
the regulator's combined charge and refill, the root-port debt in `AbortAck`
and this release's recovery changes. The unit figures for the root-port shim,
stop controller and recovery unit are of the present RTL before the checker-only
changes that followed; the others are of RTL unchanged since.

## Known issues

Targets missed or not yet measured:

- The whole-block timing figure is of a netlist from earlier RTL (see above). A
  new whole-block synthesis takes about 2 hours and was not rerun. Every unit
  alone meets 3,000 ps with at least +567 ps. Layout (`make pnr`) has not been
  run.
- CI took 51.3 minutes on 8 cores against its 30-minute aim, in a third
  attempt. The 4-socket testbench build runs at two compile jobs beside the
  other builds and is the longest path, and the 18 system mutants each rebuild
  the two-socket testbench. On 2 cores the processor time of the run (about
  16,800 s) would exceed the runner's 120-minute limit. Giving the 4-socket
  build more jobs once the other builds finish and building the lock-path
  mutants without far atomics are the next steps; neither is built.
- `isolation` with the same victim requests in every window has run only at 2
  sockets, where its 97.50% is close to the 97% limit. Windows with no tenures
  differ by up to 1.8%, so part of the spread comes from other random models.

Failing tests, listed in `dv/tests/cases/known_failures.txt`, which do not fail CI:

- `reset_other` at 2 sockets, seeds 104673 and 596242. A reset of one copy drops
  the MMIO requests its root port had taken, and their requesters never get a
  completion. A cluster port of another socket that had such a request
  outstanding then never drains, and every later stop ends in a stop timeout.
  The specification's restart rules need a way out here, for example that a
  cluster port writes off its requests to a socket whose restart it learns of.
  That rule is not written or built.
- `reset_holder` at 4 sockets, seed 464370. After the holder's copy is reset an
  epoch never ends in `Resume` and 11 locked requests are never answered. A
  message trace of the run shows the same signature as the two `reset_other`
  lines: after the master's copy is reset (cycle 1,250), every `AbortAck` of
  socket 3 names its cluster 2 as stuck and every later epoch ends in a stop
  timeout. That the lost request is the cause has not been shown.
- `reset_holder` at 2 sockets, seed 207149, and `reset_other` at 4 sockets, seed
  301320, are reference-model faults. The model expects a grant for a `LockReq`
  sent a cycle or two after the restarted master's `Init` reached the link,
  which the design answers `RspFaultAbort` as specified. It checks a late
  `StopAck`'s ports when the `StopAck` is delivered, not when it was sent.

Weaknesses found by probes and reasoning:

- A locked MMIO read to a device with strict posted ordering that has more than
  16 posted writes queued ahead of the completion expires with `RspError`,
  because the stopped root port takes no more posted writes. This is the
  specified behaviour, and `traffic_quiesce` at 4 sockets, seed 41, shows it.
- The init timeout has no floor. If the master restarts while a peer's executor
  is in the committed tail of a lock across two MMIO lines (up to six access
  timeouts), the master can send `Resume` after `init_timeout` (4,096 cycles)
  before that executor has finished. This is not tested.
- A flush run again after an abort whose flush watchdog expires ends in
  `Resume` with the stalled writes not yet visible, as after the abort-ack
  timeout (`flush_stuck`).
- `STALE_SEQ` and `STALE_LOCAL` are read only at zero. `STALE_INTAKE` is moved
  only by a race in `status_stale`. A `Resume` that reaches a socket after its
  local watchdog release counts in `UNEXPECTED_LOCAL`, a reading of the
  specification's current-epoch rule that was settled after a run showed it.
- Mutant M44 (the flush term of the local-limit sum) is caught only by the
  recovery checker's local-limit assertion; the tests bound the local release
  only from below otherwise.
- The mutant draws never covered `pls_far_reject`, `pls_alu`, `pls_fifo`,
  `pls_ram_1r1w`, `pls_top`, the packages and the interfaces, and RTL changed
  by the last merges of this release has no rows of its own.
- A chain head of the far-atomics engine that has waited 8 cycles behind other
  chains' forwards holds the slice's new arrivals until it is selected, so two
  busy lines can briefly stop a slice's intake.
- The far-atomics engine's checker does not check that every accepted atomic is
  eventually answered. The unit tests' final drain covers it.
- The messenger's planted fault P04 was run against the new acknowledgement
  check only, so that the old check would have missed it rests on reasoning.
- Two restarts of one copy combined with a duplicated `InitAck` are not
  model-checked.
- The mutant M13 stays waived. No reachable difference was found by reasoning,
  it was not proved, and eqy on `pls_quiesce_local` cannot prove it because its
  abort inputs are free there.
- The straps `socket_id_i` and `master_socket_i` are timed as data inputs.
- The root-port shim's count of stale queued executor reads takes its width
  and casts from a literal queue depth of two, not from the queue's parameter.
