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
release. The master's restart rules are in the RTL, and each is covered by a
test that fails on a copy without it, link resynchronization only in the
messenger's unit tests (`doc/design_review.rst`, Review of the restart rules). Release 1.0 waits for the layout of the root-port shim, which missed
after two attempts on a larger die (best figures after global routing: +122.20
ps setup, +3.30 ps hold, no overflow; the router passed 19 GB in detailed
routing). The far-atomics engine and the intake are laid out at reduced sizes
set by defines of the shipped RTL (`PLS_FAR_TRACKERS`, `PLS_CLUSTERS`).

The executor, the register file, the messenger, the stop controller and the
recovery unit are laid out on the present RTL, and they and the whole-block
timing take every input from a `BUFx2` driver and load every output with 4 fF
(`syn/constraint.sdc`). The other layout rows were taken with ideal input edges
and unloaded outputs, on logic that has not changed since.

Every feature below is in the RTL, wired into `pls_top` and tested at the top
level, and the whole block is synthesized and timed. Ten of its eleven units
are laid out alone with positive slack and no DRC violation, the far-atomics
engine at 16 of its 64 trackers and the intake at 4 of its 16 cluster ports. The measured
results name the make target that measured each figure. The eight-socket
feature is in the same RTL behind `GROUP_ENABLE`. Its state is given at the end
of `doc/known_issues.rst`.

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

- Locked read-modify-writes to uncacheable memory and to memory split across
  two lines or two pages: add, and, or, xor, signed and unsigned min and max,
  swap and compare-and-swap at 1 to 16 bytes. An MMIO lock commits when its
  read is issued, and every executor MMIO access has its own timeout, at most
  2,048 cycles so that the master's abort-ack and init floors always hold.
- Per-tenant lock policy per class (allow, count, trap), and two token buckets
  per tenant (locks and quiesced cycles) with throttle and deny modes.
- Age-ordered arbitration of 64 requesters (128 in two banks at eight sockets)
  with a rotating socket priority for ties, and at most one holder.
- Stop and drain of 16 clusters, 4 root ports and 4 home slices per socket,
  with PCIe producer-consumer order kept across the stop, and a flush phase
  when the lock's own MMIO completion passed held posted writes.
- Lock messages with per-link sequence numbers, an 8-entry replay window as
  credit, duplicate and gap drop, replay on timeout and link-down detection.
- Abort and recovery on stop, hold and flush timeouts, link loss and peer
  restart, with an error log, limits latched per epoch and a local watchdog.
- Far atomics at every home slice: 64 trackers, same-line chains with result
  forwarding, and the same operations at 1 to 8 bytes plus 16-byte
  compare-and-swap.
- APB4 registers, described in `doc/registers.toml`, from which
  `scripts/regmap.py` generates `include/pls_regs.h`, `doc/registers.rst` and
  the RTL and testbench register tables.

The specification is `doc/interface.rst`, and `doc/` also holds the design
notes, design review, test plan, proofs, protocol models and known issues.

## Building and testing

The test command is `make ci`, which CI runs through `.ci/run`. Testbench
builds on one machine share four build slots (`PLS_BUILD_SLOTS`), so parallel
runs queue instead of filling the memory.

| target | in CI | what it does |
|---|---|---|
| `make lint` | yes | Verilator `-Wall` and slang on the default build and the builds without far atomics and without the regulator, a check that the files generated from the register description are up to date, and `verible-verilog-format --verify` on every SystemVerilog file. Waivers are in `rtl/lint.vlt`, each with its reason. |
| `make elab` | yes | Yosys reads each build with `read_slang` and fails on a latch, a combinational loop, or a multiply driven or undriven net. |
| `make test` | yes | Unit tests and the system tests of `dv/tests/cases/system.list` on fixed seeds, each at the socket count it needs (two or four). Prints `N passed, N failed`. A failing test named in `dv/tests/cases/known_failures.txt` counts as a known failure, not as failed. CI builds the two-socket testbench with RTL coverage. |
| `make coverage` | yes | Line and branch coverage of the last test run against 90%, and the functional coverage bins (`FCOV` lines, `dv/tb/tb_fcov.svh`). Fails on a bin that no passing test hit. |
| `make formal` | yes | SymbiYosys proofs of the arbiter's grant bound and single holder (one bank and two banks) and of the sequencer's single holder and init phase. |
| `make mutants` | yes | Builds one copy of the RTL with every row of `dv/mutants/mutants.tsv` and `dv/mutants/planted.tsv` behind its own plusarg (`+mutant=M14`) and runs each row's test. Each build must first pass with no plusarg. Only a failing check or the cycle watchdog kills a mutant. |
| `make long` | no | The use case 2 and 3 tests and the four-socket twins of the two-socket rules (`dv/tests/cases/long.list`), then `dv/tests/cases/group_long.list` at eight sockets. |
| `make seeds` | no | `dv/tests/cases/seeds.list`, then 20 fresh seeds each of the stop, contention, reset and link-fault tests at two and four sockets (`SEED_COUNT=0` runs the fixed list alone). |
| `make group` | no | `dv/tests/cases/group.list` at four sockets strapped as two groups of two. |
| `make model` | no | The rumur models of the lock protocol and the messenger. |
| `make equiv` | no | eqy proofs that the one-bank arbiter is the released one at two and four sockets. It reads its reference RTL from git history. |
| `make synth`, `make sta` | no | Synthesis of `pls_top` at four sockets in the OpenROAD flow's ASAP7 platform, and OpenSTA timing of the netlist. `DESIGN` and `PLS_FILES` select one unit and its shell in `syn/`. |
| `make pnr`, `make pnr_gate` | no | Layout of one unit alone (`DESIGN=pls_<unit>`, `PNR_CORES` threads, 4 by default), and a check that the routed netlist leaves reset with every control output known. |

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with `read_slang`,
SymbiYosys, rumur, the OpenROAD flow scripts, Icarus Verilog, Python 3
(standard library only), ccache from Debian, and Clang 14 from Debian for the
system testbench (`TB_CXX` names another compiler).

## Measured results

| figure | value | target | measured by | commit |
|---|---|---|---|---|
| use case 1, uncacheable lock, link 100 cycles, home 16 cycles | 686 cycles single-line, 710 cycles split-line | 720 cycles | `make test` (`latency`, 4 sockets) | not recorded |
| use case 2, worst wait with all 64 requesters saturating and all tenants eligible | 63 tenures (512 grants, 108,160 cycles, 58.1 requests waiting at a grant on average) | 64 tenures | `make long` (`fairness`, 4 sockets) | `501a51c` |
| use case 2, each tenant's share of quiesced cycles over 200,000 cycles, every requester asking for one fixed tenant | 39.94, 25.11, 20.39 and 14.56% against 40.06, 24.92, 20.03 and 14.98% programmed (worst error -2.83%), budgets summing to 16% of the cycles, 15.8% quiesced | within 5% of the programmed share | `make long` (`weighted_share`, 4 sockets) | `501a51c` |
| use case 2, the regulator alone with the same rates and tenure-shaped charges | worst error 0.85% (seed 1) and 2.13% (seed 2), the same at bucket depths 128 and 4,096 | within 5% | `bash dv/unit/run_unit.sh reg build/unit/reg share` | not recorded |
| use case 3, victim throughput beside back-to-back split locks on a 1% quiesce budget, the same victim requests in every window | 99.01% of its throughput alone (25.86% with no budget) | within 3% | `make long` (`isolation 4 65`) | `501a51c` |
| use case 3, the same split locks under trap policy | 101.22% of its throughput alone, no tenure | no quiesce | `make long` (`isolation 4 65`) | `501a51c` |
| use case 5, far atomics on distinct lines of one slice (home latency 16), and back-to-back same-line adds | 1.000 per cycle (2,000 in 2,000 cycles), and 2.000 cycles per add at the response, 1.992 at acceptance | 1 per cycle, 2 cycles | `make test` (far unit tests `rate` and `chain`) | not recorded |
| use case 5 at the top, distinct lines and same-line adds | 1.000 per cycle on each slice, 1.992 cycles per add | 1 per cycle, 2 cycles | `make test` (`far_rate`, `far_chain`, 2 sockets), `make long` (4 sockets) | not recorded |
| unit and system tests | 385 passed, 0 failed, no listed known failure: 138 system test lines (82 at two sockets, 53 at four, 3 in the builds without far atomics and without the regulator) and 247 unit tests (the relay's 84, the eight-socket messenger's 22, the register file's 4 at four and eight sockets, the topology's 8 and the two-bank arbiter's 8 among them, and the regulator's on both the behavioural array and the macro models) | all pass | `make test` | `fda13de` |
| master restart in a peer's committed tail across two MMIO lines, peer `TIMER_ACCESS` 2,000 above the master's 1,024 | `Resume` follows the executor's last confirming read, and no other write reaches the lines between the lock's read and write (`init_floor`). With no peer answering, the init timeout in use expires at the floor of 29,696 cycles, the flush it owes ends at the flush watchdog, and the master's agents are released 33,797 cycles after its reset (`init_timeout`) | no intervening write, init floor of 2 x link timeout + 16,384 + 6 x 2,048 | `make test` (2 sockets) | `055c2e9` |
| RTL line and branch coverage, two-socket build | 98.7% of lines (2,732 of 2,768) and 95.7% of branches (1,057 of 1,105). Files built only without far atomics, only at eight sockets or only with `GROUP_ENABLE`, and files of packages or wiring alone, have no coverage points | 90% | `make coverage` | `fda13de` |
| functional coverage | 106 of 106 bins hit over the 138 system test logs | every bin hit | `make coverage` | `fda13de` |
| mutants | 85 drawn rows (M00 to M92, 50 on control lines, M77 to M91 on the lines of the restart rules, M92 on the relay's replay Fault): 81 killed, M13 and M51 waived, M56 and M88 recorded as equivalent | every one killed or proved equivalent, at most two waived | `make mutants` | `fda13de` |
| planted faults (root-port shim order, messenger acknowledgement) | 4 of 4 killed (P01 to P03 by the root-port shim unit tests, P04 by the messenger unit test) | every one killed | `make mutants` | `fda13de` |
| whole CI run, all 8 cores | 17.2 minutes (1,033 s) and 5,634 s of processor time, 413 passed, 0 failed | 30 minutes | `.ci/run` | `347b7b1` |
| whole CI run pinned to 2 cores, from a clean clone with an empty HOME | missed: 60.3 minutes (3,618 s) and 7,232 s of processor time, 481 passed, 0 failed (best of two runs; the second, on `a1ccd85` with the same RTL and tests, took 64.4 minutes and 7,709 s) | 60 minutes and 6,000 s of processor time | `taskset -c 0,1 .ci/run` | `fda13de` |
| fresh seeds of the stop, contention, reset and link-fault tests | 261 passed, 0 failed (21 fixed lines and 240 fresh) on the RTL with the restart rules | no new failure | `make seeds` | `055c2e9` |
| arbiter grant bound and single holder, one bank and two banks, and the sequencer's single holder and init phase | 6 proofs: 5 unbounded (abc pdr) and a cover run at depth 20. The two-bank grant bound is proved with two requesters per bank, and the init phase with `init_limit` below 16 | proved | `make formal` | `fda13de` |
| one-bank arbiter at two and four sockets against its RTL of commit `a28f75b` | equivalent: 7,564 and 2,620 partitions, each closed by SAT induction, 14 min 22 s and 4 min 2 s. The messenger's pairs held before the restart rules and were taken out with them | equivalent | `make equiv` | `abe75a1` |
| flat lock model and messenger models, with the master's restart rules | 14 lock configurations (61,048 to 2,281,155 states, 2 to 117 s) and 6 link configurations (9,014 to 2,691,274 states, 0 to 58 s), two threads | pass, each under 5 minutes | `make model` | `58dc375` |
| two-level lock protocol model (eight sockets) | 25 configurations: 23 pass with 3 to 103 s each, `group_report_down` and `group_report_cut` fail (G6 and G7 of the model notes) | pass, each under 5 minutes | `make model` | `58dc375` |
| whole `pls_top` in ASAP7, 4 sockets, 3.0 ns, slow corner, every input driven by BUFx2 and every output loaded with 4 fF | 585,390 cells, 80,816 flops, 92,858 um2, 65 fakeregfile_32x46 and 50 fakeregfile_64x64 macros. +224 ps worst slack, TNS 0 (input to register +224 ps, input to output +242 ps, register to output +832 ps, register to register +712 ps) | positive slack | `make synth`, then `make sta` | `7e48b6d` |

The block is laid out unit by unit. The whole `pls_top` is synthesized and
timed but not laid out, because at 585,390 cells it is about ten times the
largest unit that fits the machine (60,000 cells take 18 GB of its 24 GB), and
on a chip its units sit beside the agents they serve. Each unit is laid out
alone at 3.0 ns (`make pnr DESIGN=pls_<unit>`). Setup is at the slow corner
and hold at the fast corner after routing, and power at the slow corner:

| unit | commit | setup WNS | setup TNS | hold WNS | core area (um2) | utilisation | cells | flops | macros | DRC | power |
|---|---|---|---|---|---|---|---|---|---|---|---|
| cluster shim (`pls_cshim`) | its RTL of `27ead8c`, unchanged since | +1,057 ps | 0 | +28 ps | 11,664 | 2.3% | 1,934 | 155 | 0 | 0 | 0.179 mW |
| stop controller (`pls_quiesce`) | `7e48b6d`, the RTL of main, with port drive and load | +1,122.9 ps | 0 | +45.1 ps | 947 | 44.6% | 3,238 | 436 | 0 | 0 | 0.309 mW |
| recovery (`pls_ras`) | `7e48b6d`, the RTL of main, with port drive and load | +942.6 ps | 0 | +48.4 ps | 1,751 | 43.8% | 5,640 | 700 | 0 | 0 | 0.657 mW |
| arbiter (`pls_arb`) | `ca5680e`, equivalent at four sockets to the present one | +1,209 ps | 0 | +30 ps | 7,465 | 41.0% | 22,304 | 2,762 | 0 | 0 | 2.020 mW |
| regulator (`pls_reg`) | `0443b19` | +871 ps | 0 | +13 ps | 15,426 | 42.3% | 15,670 | 1,352 | 20 | 0 | 40.1 mW |
| register file (`pls_csr`) | `42852ec`, the logic of main (the link-state interface has since gained fields it does not read), with port drive and load | +866.9 ps | 0 | +19.1 ps | 11,145 | 42.4% | 17,554 | 2,390 | 10 | 0 | 21.1 mW |
| messenger (`pls_xmsg`) | `4b1995e`, the RTL of main, with port drive and load | +54.7 ps | 0 | +49.1 ps | 11,374 | 41.5% | 35,186 | 4,790 | 0 | 0 | 10.3 mW |
| executor (`pls_rmw`) | `d6915b5`, the RTL of main, with port drive and load | +1,053.9 ps | 0 | +50.3 ps | 8,230 | 28.5% | 19,065 | 1,696 | 0 | 0 | 4.34 mW |
| far-atomics engine (`pls_far`) at 16 trackers, against 64 in its full-size synthesis (59,265 cells, +1,690 ps) | its RTL of `fa68c0b`, that of main but for the define, with the hold margin of `02d5af7` | +1,091.7 ps | 0 | +14.4 ps | 14,113 | 43.0% | 37,338 | 6,180 | 7 | 0 | 20.6 mW |
| intake (`pls_intake`) with 4 cluster ports, against 16 in its full-size synthesis (19,634 cells, +1,560 ps) | `e61a23f` | +962.1 ps | 0 | +39.1 ps | 29,860 | 8.6% | 17,394 | 3,053 | 0 | 0 | 4.23 mW |

Every routed netlist above passes `make pnr_gate`. The units synthesized alone,
the layout runs and the worst paths are in `doc/design.rst`.
