# Bangweulu-BISR

Bangweulu-BISR is a memory self-test and self-repair controller for the 136
SRAM macros of one last-level-cache slice: 128 data macros of 1,024 x 144 bits
and 8 tag and state macros of 2,048 x 72, each with 4 spare rows and 4 spare
I/Os. A programmable March engine tests eight macros at a time at one
operation per cycle, eight collection units and eight line-based redundancy
analyzers allocate the spares, and the repair unit delivers the repairs to the
macros' repair registers and to a 4,096-bit fuse store. Software reaches the
block over APB and an interrupt, and the tester over an IEEE 1149.1 TAP.

The repository holds a second top for the same slice, the logic test
subsystem `bgw_lbist_top`. It runs an at-speed logic BIST over the slice's 256
scan chains from a 64-bit LFSR and a phase shifter into a 64-bit MISR, with an
on-chip clock controller, and serves the tester as a continuous-flow
decompressor and an X-masking compactor on eight channels each way, or as a
bypass that concatenates the chains.

## Block diagram

```
           APB ──► ┌──────────────┐      ┌───────────┐  test request (broadcast)
   TAP ─► bgw_tap ─► bgw_regs    ├─────►│ bgw_march ├──────────────┐
                   │  scheduler   │      └───────────┘              ▼
                   └──┬───────┬───┘                       136 x bgw_collar
                      │       │                           (beside the macros)
                      │       │   fail reports, one per slot      │
                      │       │  ┌───────────────────────────────┘
                      │       ▼  ▼
                      │   8 x bgw_collect ──► 8 x bgw_analyze
                      │          ▲                   │ results
                      ▼          │ free spares       ▼
                   ┌─────────────┴──────────────────────┐
                   │ bgw_repair: image RAM, 17 repair   ├──► repair chains
                   │ chains, fuse load and programming  ├──► fuse array
                   └────────────────────────────────────┘
```

## Features

- March engine with 16 elements of up to 8 operations, up and down, row-fast,
  column-fast and complement orders, solid, checkerboard, row-stripe and
  column-stripe backgrounds, one operation per cycle with no bubble at element,
  direction, background or back-to-back session boundaries. The registers
  reset to March C-.
- Collars at a slice-wide depth of 1 to 3 stages with read-latency padding, so
  every collar reports a fixed `L = 2*Depth + ReadLatMax + 3` cycles after the
  request, and a full-word compare reduced to a row, a failing-I/O count and
  the first four failing I/Os.
- Collection into double-buffered parent (8) and child (24) entries with
  must-repair commits, absorption, duplicate suppression and overflow
  detection, and free spares held per bank.
- Line-fail-count branch-and-bound analysis over eight fixed subtrees in four
  node units, exhaustive within a cap that the worst 251-node tree fits under.
- Repair image RAM, 17 repair chains with a checked return, fuse load that
  reads all 204 entries and skips empty and bad ones, and fuse programming
  with read-back, kind bits programmed last, and one retry.
- Scheduler with back-to-back sessions, soft repair with retest, abort, and a
  boot sequence started by `boot_en_i`.
- Abort at any point of a run, with the rules of the specification for
  sessions in flight, prepared sessions and owed retests.
- APB4 slave with one wait state, every APB output from a register, `PSLVERR`
  and an interrupt, and a TAP with IDCODE, BYPASS, a register-access
  instruction with a done bit and a status instruction.

The interface specification is `doc/interface.rst`, the microarchitecture is
`doc/design.rst` with one section per unit in `doc/design/`, and the review
findings with their covering tests are in `doc/design_review.rst`. Software
uses `sw/bgw_regs.h`.

## Logic test subsystem

```
            APB ──► ┌─────────────┐ start, abort ┌────────────┐  pulse  ┌────────────┐
 TAP ─► bgw_tap ───►│ bgw_lb_regs ├─────────────►│ bgw_lb_seq ├────────►│ bgw_lb_occ ├──► scan_clk_o
                    └──────┬──────┘              └─────┬──────┘ take    │ 2 gates,   │◄── test_clk_i
                           │ mode, mask, seed          │ scan_en_o,     │ clock mux  │◄── tester_se_i
                           │ configuration             │ LFSR and MISR  └────────────┘──► test_mode_o
                           ▼                           ▼ controls
 tester_si_i[7:0] ──►┌──────────────────────────┐ chain_si_o[255:0] ┌───────────────────┐
                     │ bgw_lb_decomp: LFSR,     ├──────────────────►│ slice scan chains │
                     │ injectors, phase shifter │                   │ (not in the block)│
                     └──────────────────────────┘                   └─────────┬─────────┘
 tester_so_o[7:0] ◄──┌──────────────────────────┐ chain_so_i[255:0]           │
                     │ bgw_lb_compact: mask,    │◄────────────────────────────┘
                     │ MISR, channel XOR        │
                     └──────────────────────────┘
```

- LBIST run of up to 2^24 - 1 patterns: quiesce handshake with a timeout while
  the slice keeps its functional clock, seed load, first load, then settle,
  capture, settle and unload for each pattern, and the signature compare.
  A run takes exactly `4 + P(SD + 2G + K) + SD + 2` core cycles from the
  acknowledge at shift lengths `S` up to 1,024, dividers `D` of 1, 2, 4 and 8,
  1 to 4 capture pulses `K` on consecutive core cycles and 2 to 15 settle
  cycles `G`, with no cycle lost between steps, patterns or phases.
- Clock controller with a latch-based gate on the core clock and one on the
  tester clock, and a clock multiplexer whose select changes only while both
  gated clocks are low. The slice-side state is reset only by the slice's own
  reset, so a core reset never releases a slice that holds test data, and the
  core reads it only through a synchronizer.
- 64-bit internal-form LFSR (x^64 + x^61 + x^34 + x^9 + 1) with eight channel
  injectors, and a phase shifter that XORs five LFSR bits for each chain from
  a generated table in which no chain repeats another and none is the sum of
  two others within 1,024 shift cycles.
- 256-bit chain mask, four-to-one XOR into a 64-bit MISR (x^64 + x^4 + x^3 +
  x + 1), and 32-to-one XOR onto the eight scan-out channels.
- Tester compressed and bypass modes, selected only through the TAP, with
  capture bursts of `K` core-clock pulses started by the synchronized fall of
  the tester's scan enable.
- Boot run at reset release with every configuration register's reset value
  a parameter of the top, abort, and the errors of the specification with
  `PSLVERR`, error codes and an interrupt.
- APB4 slave and TAP register port in one module, `bgw_reg_port`, which the
  register files of both tops share.

Its interface specification is `doc/lbist_interface.rst`, the
microarchitecture and test plan are `doc/lbist_design.rst`, and software uses
`sw/bgw_lbist_regs.h`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `bgw.f` (everything but the collars), `bgw_collar.f` and `bgw_lbist.f` (the logic test subsystem); `rtl/gen/` holds the generator of the phase-shifter table |
| `sw/` | `bgw_regs.h` and `bgw_lbist_regs.h`, the register maps |
| `doc/` | specification, microarchitecture with the test plan, review findings |
| `dv/` | cocotb testbench, reference models (`dv/model/`), tests, test inputs (`dv/tests/cases/`), mutants (`dv/mutants/`), coverage (`dv/coverage/`) |
| `syn/` | synthesis constraints |
| `pnr/` | layout settings, constraints and result table of each unit |
| `formal/` | formal proofs |
| `tools/` | everything specific to the synthesis tool, the router, the simulator and the equivalence checker, see `tools/README.rst` |

## Running

The test command, which `.ci/run` calls after installing the Python packages
of `dv/requirements.txt`, is

```
make ci
```

It runs in two phases. Each phase is one make whose job count is the number
of cores that the process may use (`nproc`, which follows `taskset`; `JOBS`
overrides it), and the targets of a phase share those jobs: the suites, the
coverage models and their compiles, the proofs and the mutant rows are each
one job of that make, and every simulator run uses one thread. A phase that
runs past its limit is stopped and fails CI with a message that names it.
The limits are a fixed part and a CPU time shared by the cores
(`dv/ci_suites.mk`), so they follow the job count: 1,050 s for the checks
and 6,000 s for the simulations on 2 cores, 487 s and 1,950 s on 8.

The first phase runs the checks:

- `make lint`: Verilator `-Wall` and slang on each shipped file list
  (`bgw_lbist.f` included) and on collection and analysis at Rs = Cs = 2;
- `make elab`: the synthesis tool's check for latches, loops and undriven or
  multiply driven nets, with the clock-gate wrapper of `bgw_lbist_top` as a
  black box because its latch is the gating cell's own;
- the SymbiYosys proofs of `formal/` (`make formal` and `make formal-lbist`),
  each proof a job of its own;
- `make model-check`: the logic test reference model's self-checks, and a
  check that the committed phase-shifter table is its generator's output;
- `make encode-rate`: the compressed-mode encoding rate of random patterns.

The second phase runs the simulations:

- `make test`: every unit suite of both tops, and at each top one short test
  for every feature and every review finding (DR, SR and LR), run in CI
  suites of a few tests each on the slice and on the logic test harness. The
  table in `dv/ci_suites.mk` names the test of each item. Each suite starts
  from a random state drawn from its seed and is then reset;
- `make mutants`: the deliberate one-line test bugs of
  `dv/mutants/mutants.tsv` (memory BISR) and `dv/mutants/mutants_lbist.tsv`
  (logic test subsystem), 30 and 36 rows, every one applied to a copy of the
  RTL and run against the test of its row, the shortest test that kills it.
  The rows waived as equivalent name no test and run their whole suite. A
  row that runs past 900 s (`MUTANT_LIMIT`) fails the target;
- `make coverage` and `make coverage-lbist`: line and branch coverage under
  Verilator, with the cover points of the test plans (`doc/design.rst` and
  `doc/lbist_design.rst`, section 4);
- the error logger's CI targets, `ERRLOG_CI_TARGETS` of `dv/errlog.mk`, where
  that file exists.

`make regress` runs every suite of every top (`dv/suites.mk`,
`dv/suites_lbist_*.mk` and the error logger's `ERRLOG_SUITES`) with the same
job count. It stays outside CI and is run in full before each release.

The CI run of this revision was measured from a clean clone with an empty
HOME, as below. Other engineers' runs shared the machine throughout, so the
wall times are longer than on an idle machine, and the CPU time is the
figure that carries over.

| Cores | Command | Wall time | CPU time (user + sys) |
|---|---|---|---|
| 2 (cores 6 and 7) | `git clone REPO ci && cd ci && HOME=$(mktemp -d) CI=true /usr/bin/time -v taskset -c 6,7 bash .ci/run` | 56 min 57 s (checks 447 s, simulations 2,964 s) | 82 min 54 s (4,828 s user, 146 s sys) |
| 8 | `git clone REPO ci && cd ci && HOME=$(mktemp -d) CI=true /usr/bin/time -v bash .ci/run` | 21 min 29 s (checks 188 s, simulations 1,095 s) | 85 min 32 s (4,985 s user, 147 s sys) |

Outside CI run `make synth` (synthesis of the top, the units and the collars),
`make synth-lbist` (synthesis of the logic test subsystem), `make pnr` (layout
of each unit and of the logic test subsystem, with each routed netlist proved
equal to the RTL), `make equiv` (equivalence of each synthesized unit),
`make gate` and `make gate-lbist` (gate-level simulation of the synthesized
netlists), `make coverage-top` (coverage with the slice suites, see the known
issues), `make prove-m26` and `make prove-lbist-mutants` (equivalence proofs
of surviving mutants) and `make prove-reg-port` (both register files before
and after they took the shared port, proved equal).

## State of this revision

The memory BISR block was released as 1.0 and has since gained a registered
spares handshake between collection and the repair unit, and its register file
now takes its APB and TAP access through the port module it shares with the
logic test subsystem, proved equal to its earlier revision. The logic test
subsystem is new in this revision. Every feature of both lists above is in the
RTL and tested at its top level. The measured results follow, each with the
make target that measured it, and the known issues close the page. No test
shows a data corruption or a hang. One known issue found by reading, a core
reset next to a clock edge in the logic test clock controller, could cut a
clock pulse. The checks that were not run, or ran only in part, are stated in
the known issues.

## Measured results

The test suites give the figures below, on the RTL of this revision.

| Figure | Target | Result |
|---|---|---|
| Tests of CI, both tops | `make test` (`dv/ci_suites.mk`) | 223 passed, 0 failed, 35 suites: the 24 unit suites of both tops (194 tests) and 11 CI suites, 14 tests on the slice and 15 on the logic test harness |
| Tests of the memory BISR | `make regress` (suites of `dv/suites.mk`) | 238 passed, 0 failed, 36 suites, in one `make regress` of this revision (419 tests of both tops in 1 h 26 min 33 s on 4 cores shared with other runs, 173 CPU minutes) |
| March C- cycles, data group | `make test-slice_d1`, `test-slice_d3` | 10,247 at depth 1, 10,251 at depth 3 (10 x 1,024 + L) |
| March C- cycles, tag group | `make test-slice_d1`, `test-slice_d3` | 20,487 at depth 1, 20,491 at depth 3 (10 x 2,048 + L) |
| 14N and programmed algorithms | `make test-slice_d1`, `test-slice_d3` | CYCLES equal to ops + L on the data and the tag group |
| Normalized repair rate, 2,000 maps, seed 1 | `make test-analyze` | 100.000% (1277 of 1277) |
| Minimum spare count | `make test-analyze` | 100.00% of repaired maps |
| Unsound signatures | `make test-analyze` | 0 |
| Marker at collection to analysis result, worst of 2,000 maps | `make test-analyze` | 60 cycles |
| Last compare to repair applied, first DR-1 map | `make test-corner_d1`, `test-corner_d3` | 88 cycles at depths 1 and 3 (budget 160) |
| Both DR-1 maps | `make test-analyze` | optimal 8-spare repair, search finished |
| Search stopped at a cap of 12 cycles, 400 maps, seed 1 | `make test-analyze_cap` | 148 capped (17 with a repair, 131 irreparable), every repair sound by the exhaustive solver |
| Abort placements against the run model | `make test-abort_d1`, `test-abort_d3` | 26 at each depth, all pass |
| Functional reads checked under traffic | `make test-func_d1`, `test-func_d3` and their `_repair` suites | 1.1 to 2.5 million a test, no mismatch, hold window exact on all 136 macros |
| Mutants (deliberate test bugs) of the memory BISR | `make mutants-bisr` | 29 killed, 1 waived as equivalent with its proof (`dv/mutants/mutants.tsv`), each row against the shortest test that kills it, in the CI run of this revision |
| CI run from a clean clone with an empty HOME | `.ci/run` | passed in 3,452 s (57 min 32 s) on this 8-core machine, with layout and mutant runs outside CI sharing it for part of the time (aim 30 min, see the known issues) |

Coverage of the unit suites under Verilator (`make coverage`) gives the
figures below. Simulation-only blocks, constant functions and the defaults of
state-register cases are excluded, each by a rule with its reason in
`dv/coverage/exclusions.txt`.

| Unit | Lines hit | Lines | % | Branches hit | Branches | % |
|---|---|---|---|---|---|---|
| `bgw_regs` with the scheduler and the shared port | 429 | 433 | 99.1 | 201 | 205 | 98.0 |
| `bgw_march` | 104 | 104 | 100.0 | 43 | 43 | 100.0 |
| `bgw_collar` | 94 | 94 | 100.0 | 29 | 29 | 100.0 |
| `bgw_collect` | 520 | 523 | 99.4 | 122 | 123 | 99.2 |
| `bgw_analyze` | 393 | 396 | 99.2 | 146 | 149 | 98.0 |
| `bgw_repair` with fuse load and programming | 742 | 746 | 99.5 | 225 | 236 | 95.3 |
| `bgw_tap_core` (`bgw_tap.sv` not measured) | 65 | 69 | 94.2 | 34 | 36 | 94.4 |
| wrappers and packages (`bgw_top.sv`, `bgw_rst_sync.sv` not measured) | 23 | 23 | 100.0 | 10 | 10 | 100.0 |
| Total | 2,370 | 2,388 | 99.2 | 810 | 831 | 97.5 |

Every cover point of the test plan in the unit scope is hit, absorption
included. The 15 points bound into `bgw_tap` and `bgw_top` are built only in
the slice and are not measured (see the known issues).

The formal proofs (`make formal`) give the results below, at Rs = Cs = 2 with
16 rows. Every proof is unbounded. `formal/README.rst` states what each
leaves out.

| Proof | Method | Result | Solver time |
|---|---|---|---|
| March order: every element visits every address exactly once in the programmed order | k-induction 4 | proved | 13 s |
| Collection: every reported fault is held or on a committed line or the bank overflowed, no duplicate, absorption, banks never mix sessions, spares of their own session | k-induction 2 | proved | 96 s |
| Analysis: a repaired result covers every stored fault within `ar` and `ac`, early irreparable only on overflow or must lines beyond the spares, one result per bank | k-induction 2 | proved | 55 s |
| Whole slot, collection and analysis assumed by their proofs: signature soundness, one result per closed session within 160 cycles | k-induction 2 | proved | 60 s |

Each unit was laid out alone with the stock OpenROAD flow on the ASAP7
platform at 1,667 ps for the core clock and 20,000 ps for TCK (`make pnr`).
The block is about 460,000 cells, so the layout is unit by unit from one
config and one SDC (`pnr/`). Port delays come from budgets on each link
between units, which leaves the paths between units to `make synth-top`.
Every unit routed with no router DRC violation and no unrouted net, met setup
and hold at the WC and BC corners, and its routed netlist was proved equal to
its RTL. Slacks are in picoseconds.

| Unit | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | Equal to RTL |
|---|---|---|---|---|---|---|---|
| `bgw_march` | 1,152 | 136.6 | 79.2 | 17.0 | 216.8 | 33.2 | yes |
| `bgw_tap` | 993 | 147.4 | 90.7 | 22.8 | 203.0 | 19.5 | yes |
| `bgw_regs` | 4,490 | 645.9 | 53.5 | 24.9 | 200.2 | 32.7 | yes |
| `bgw_repair` with the image RAM macro | 5,978 | 2,222.9 | 57.0 | 24.4 | 212.6 | 19.8 | yes |
| `bgw_collar`, data, depth 3 | 3,817 | 501.8 | 84.4 | 31.0 | 215.6 | 26.4 | yes |
| `bgw_collar`, tag, depth 3 | 2,437 | 354.5 | 96.2 | 42.6 | 224.3 | 26.7 | yes |
| `bgw_collect`, one of eight | 18,367 | 2,409.3 | 20.3 | 57.0 | 199.9 | 36.3 | yes |
| `bgw_analyze`, one of eight | 46,960 | 6,237.3 | 31.7 | 48.4 | 204.9 | 29.0 | yes |

The rows of `bgw_regs`, `bgw_repair` and `bgw_collect` were laid out again
after the spares handshake between collection and the repair unit became
registered, and the others are from the release's run. The register file was
laid out before it took the shared port module `bgw_reg_port`. `make
prove-reg-port` proves the register file with the port equal to that revision
at every output from reset, and it was not laid out again.

Synthesis of the whole top with the ASAP7 slow-corner RVT libraries at 600 MHz
(`make synth-top`) gives 466,710 cells, 66,919 of them registers, and meets
1,667 ps with 11 ps to spare by the synthesis tool's estimate with wires,
clock tree and port buffers. Its worst path runs in collection (`lookup_row_q`
to `b_row_count_q`). This run, like the layouts, predates the shared register
port.

The equivalence checker and the gate-level runs give the results below. They
were run on release 1.0's RTL and not again after the spares handshake
changed, except the routed-netlist proofs of `bgw_collect`, `bgw_repair` and
`bgw_regs`, which their new layouts repeated.

| Check | Target | Result |
|---|---|---|
| Routed netlist of each unit equal to its RTL | `make pnr` | 8 of 8 proved |
| Synthesized netlist of each unit, and the top with collection and analysis as black boxes, equal to the RTL | `make equiv` | 9 of 9 proved |
| Synthesized top from X: every control output known in reset and in each of the 200 cycles after it | `make gate-top` | pass |
| Synthesized top on the slice, March C- on data group 5 with three faulty macros, soft repair and retest, against the reference model and the solver | `make gate-march` | pass, 45,942 cycles |
| Synthesized data collar at depth 3 in its unit test | `make gate-collar` | 4 of 4, on the collar RTL of this revision |

## Measured results of the logic test subsystem

All figures were measured on the RTL of this revision, with expected values
from the reference model `dv/model/lbist_model.py` and the GF(2) encoder
`dv/model/lbist_encoder.py`, both written from the specification.

| Figure | Target | Result |
|---|---|---|
| Tests of the subsystem | `make regress` (suites of `dv/suites_lbist_*.mk`) | 181 passed, 0 failed, 43 suites, in the same `make regress` |
| Run length against `4 + P(SD + 2G + K) + SD + 2`, quiesce latencies 3 and 200, dividers 1 and 4, two shift lengths | `make test-lbist_run_quiesce` | `CYCLES` exact in every case |
| Dividers 1, 2, 4 and 8, `K` of 1 to 4, `G` of 2 and 15 | `make test-lbist_run_good` | signature, `PASS`, `PATTERNS_DONE` and `CYCLES` equal to the model |
| Pulse and scan-enable schedule, edge by edge | `make test-lbist_run_edges` | equal to the specification's run sequence |
| Stuck-at and transition faults, LBIST | `make test-lbist_run_faults` | MISR equal to the model's faulty signature; transition faults pass at `K` of 1 and fail at 2 and 3 |
| Masked X chain under two X values, and under `x` | `make test-lbist_run_faults`, `test-lbist_tester_modes` | signature unchanged and equal to the model |
| Boot run three times with different X values on masked X chains | `make test-lbist_run_boot` | pass each time |
| Encoding rate at 80% of the injected variables, 256 chains of the pattern's length | `make encode-rate` | 499 of 500 (99.8%) at 32, 50 of 50 at 1,024 (target 99%) |
| Encoded patterns on the RTL, unload at `tester_so_o`, bypass with a broken chain | `make test-lbist_tester_modes`, `test-lbist_tester_faults` | chain contents equal to the care bits, channels equal to the model, break located |
| Clock monitor on `scan_clk_o` | every test of `tb_lbist` | no pulse or gap shorter than half a period of its source |
| Mutants (deliberate test bugs) | `make mutants-lbist` | 33 killed, 3 proved equivalent with eqy (`make prove-lbist-mutants`), 0 waived, 36 rows, each killed row against the shortest test that kills it |
| Formal proofs, sequencer | `make formal-lbist` | 15 properties proved by k-induction (depth 4) at S up to 3, P up to 3, every D, K and G, Q up to 15 |
| Formal proofs, clock controller | `make formal-lbist` | 15 properties proved (abc pdr) |
| Line and branch coverage under Verilator | `make coverage-lbist` | 100% of lines and branches in every file of the subsystem that has any, `bgw_reg_port.sv` included with its later-read conditions excluded because they are constant in this instance, 98 of 98 cover points |
| Synthesis at 600 MHz, ASAP7 slow corner, ideal clocks | `make synth-lbist` | 7,835 cells, 1,190 registers, 1,049.7 um2; slack +69.7 ps on the core clock, +425.6 ps on the scan clock in LBIST mode (mode register to the LFSR), +7,226 ps on the tester clock, +1,310 ps on the tester scan clock, +3,904 ps on TCK |
| Synthesized netlist from X, every control output known in reset and in the 200 cycles after it | `make gate-lbist-reset` | pass |
| LBIST tests on the synthesized netlist, zero delay | `make gate-lbist-run`, and with `GATE_LBIST_MODULE` and `GATE_LBIST_TESTS` for the other test modules | 2 of 2 by default; 62 of 62 tests of `tb_lbist` when run once each, from the run, register, reset, tester, bug-hunt and coverage modules; the boot test (other parameters) and the modules `test_lbist_edges`, `test_lbist_edges_tck` and `test_lbist_hunt2` were not run on the netlist |
| Layout of the whole top at WC and BC, 1,667 ps core, 10 ns tester clock, 20 ns TCK | `make pnr-lbist` | 9,146 cells, 1,291.8 um2, setup +418.9 ps and hold +67.2 ps at WC, setup +541.3 ps and hold +20.1 ps at BC, no router DRC violation, no unrouted net, routed netlist proved equal to the RTL |

## Known issues

Each open point is listed with its reason.

| Issue | Reason and state |
|---|---|
| Coverage of the slice | The top scope of the coverage run (`make coverage-top`) is not met and stays outside CI, where `make coverage` measures the unit scope. The Verilator slice model of `make coverage-top` places collars on groups 0 to 4 only, because Verilator writes separate code for each of the 136 collars (about 730 MB of C++) and the whole slice ran at below 20 cycles a second. Its suites (`tap_tb`, `tap_reset_tb`, `repair_err_tb`, `review_d1`) test groups 0 to 4 only. With -O1 the model took 1,205 s to build on a loaded machine and ran at about 150 to 200 cycles a second, and `cov-tap_reset_tb` alone took 1,831 s. `make coverage-top` at `COV_JOBS=3` took 41 min 49 s with the model already built, far above the 10 minutes that the CI time allows it. Over that run and `cov-repair_err_tb`, `bgw_tap.sv` and `bgw_rst_sync.sv` reached 100% of lines and branches, but `c_tap_logic_reset_pending`, `c_tap_after_tap_reset` and `c_tap_reset_core_access` were not hit, and `bgw_pkg.sv` stayed under both targets because Verilator counted no arm of `bg_bit`, whose arms returned from inside the case. The function now assigns in its arms and returns once, and `make coverage` measures `bgw_pkg.sv` at 100%, but `make coverage-top` was not run again. `make coverage-top` therefore failed when it was last run. `make coverage-slice` (every suite of the memory BISR, collars on every group) has not been run. This was the second attempt at the slice's coverage. |
| CI time | Both aims are met. `.ci/run` from a clean clone with an empty HOME passed in 21 min 29 s on 8 cores and in 56 min 57 s held to 2 cores, with 83 to 86 minutes of CPU time (see Running), within 30 and 90 minutes. The 2-core run was the second at that figure with the present CI. The first, 35 min 7 s and 66 CPU minutes, failed on mutant M01, whose row named a test that had failed only after earlier tests of its suite, and ran no unit coverage, because that target named the shared Verilator runtime before the include that defines it. Both were fixed, and `make coverage` with the M01 row alone then passed in 799 s on 2 cores. Other engineers' simulations shared the machine during every run, so the wall times are longer than on an idle machine. On 8 cores the analysis suite under coverage, about 8 minutes after its model's build, ends the run. Before this revision CI took 38 min 25 s and 284 CPU minutes on 8 cores. The error logger is not in CI yet. Its targets join the simulations phase through `ERRLOG_CI_TARGETS`, and this row and the table of Running are updated when they land. |
| Soft repair without retest after an abort | A retest already prepared or running when the first ABORT is taken is aborted, so its soft repair is not retested. Retests owed but not prepared still run before BUSY falls. The macros show `ABORTED`. A second ABORT drops the retests still owed, except one that a merge still pending at that moment queues afterwards, which then runs. The specification states both. |
| APB transfer across a core reset | A transfer that is open when a core reset ends is performed after the reset. The specification states this. |
| Random start state and X checks | The random start runs the design in two states, so an X inside it reads as 0 and the design's X assertions cannot fail in the RTL suites. Only the first test of a suite starts from the draw. The four-state start from X is checked on the netlist (`make gate-top`). |
| TAP domain in slice tests without TCK | A reset takes effect at a clock edge from the random start, and slice tests that keep TCK still leave the TAP domain unreset. The core side then answers a random pending request with an error and performs nothing. |
| Paths between units | The layout is unit by unit, so the paths between units are timed only by `make synth-top` (+11 ps by the synthesis estimate). The same netlist timed with ideal clocks before repair shows -494 ps in the analyzer's search node (release 1.0's netlist showed -404 ps); the change was not looked into. The spares handshake is registered on both sides, so no link budget of the layout SDC crosses more than one unit, and collection's worst layout path is now its bank state to `idle_free_o` (+20.3 ps at WC). |
| Scheduler time base | `bgw_regs` alone meets 1,667 ps by the synthesis estimate with 2 to 20 ps to spare, and misses by 26 to 117 ps with ideal clocks before repair, on the cycle-count subtraction of `bgw_sched_track`. It routes with +50 ps. |
| Formal size | The proofs run at Rs = Cs = 2 with collection's inputs cut to 4-bit rows and 3-bit I/Os. The analyzer's optimality, the alignment of reports to operations and a reset after the first cycle are left to simulation. |
| Gate level | The gate-level run covers one data group. The tag group, TAP access beyond the reset check, fuse programming, boot and abort were not run on the netlist. The long run is driven from a script, because the simulator with cocotb ran the netlist at about 1.4 cycles a second. The whole top netlist is not proved equal as one piece: each unit is, and the top with collection and analysis as black boxes. |
| Functional traffic | The traffic runs only in the `func` suites, because it made the other slice suites 40 to 70% slower. Macros with injected faults get no traffic. |
| Absorption not seen at the ports | Freed child entries are not visible at the ports on any repairable map. The collection proof and the cover point `c_collect_absorb` show it inside the unit. |
| DR-6 order | A run takes groups in ascending order, so the back-to-back test runs data group 15 then the tag group; a tag-then-data pair cannot occur within one run. |
| SR-3 window | The reset-during-sampling window of the TAP crossing is shorter than a cycle and is not reached in zero-delay simulation; the fix is structural (no reset on the payload and response registers of the crossing). |
| Abort during fuse commands | An ABORT during FUSE_LOAD or FUSE_PROGRAM takes effect when the command ends, because the repair unit has no abort input. The specification states this. |
| Mutant waiver | M26 survives and is waived as equivalent, proved with eqy (`make prove-m26`). |
| No boundary scan | The TAP has no boundary-scan register; EXTEST and SAMPLE select BYPASS. |
| Logic test: synthesis estimate of the tester clock | `make synth-lbist` reports the tester clock missed by 304 ps by its layout estimate, on the port-to-port path from `chain_so_i` to `tester_so_o`. The estimate keeps one start time for each input port, and `chain_so_i` carries input delays of both scan clocks, so it pairs a core scan clock launch with the tester clock's strobe, which the asynchronous clock groups of `syn/bgw_lbist.sdc` exclude. No true form of the constraints changed the figure (`tools/README.rst` lists the variants tried). The synthesis timer gives +7,226 ps on the path and the layout +6,887.4 ps (`make pnr-lbist`). |
| Logic test: area of the slice-reset mode mask | Showing a tester mode as functional to the scan units from the edge at which the core sees a slice reset added 1,356 synthesized cells (+154 um2, `make synth-lbist`) and 1,564 routed cells (`make pnr-lbist`), about 21%, and the mode register to the LFSR became the worst scan-clock path (+425.6 ps). A trial that masked only the register read came back to 6,464 cells, with the scan units then seeing the tester mode one edge longer while the slice is held in reset. The mask was kept because the specification's window of a slice reset is stated for the mode as a whole. |
| Logic test: clock gate in the equivalence proof | The routed netlist of `bgw_lbist_top` is proved equal to an RTL that reads the gating-cell binding in place of the clock-gate wrapper, because the checker found no partner for the wrapper's latch. The latch model is therefore not compared with the cell, and with three clocks the check leaves glitches and clock crossings unchecked. |
| Logic test: encoding bound | The 99% encoding figure holds for care bits placed at random over chains of the pattern's length from a length of 24 on (LR-6, LR-7). With unequal chain lengths or shorter patterns the tester's pattern generation must keep to the bound that the specification states, section 7. `make encode-rate` measures lengths of 32 and 1,024 only. |
| Logic test: core reset next to a clock edge | The strobes into the clock controller's slice-side registers (the take, the tester-mode entry, the select strobes, the burst start) and the core gate's enables (the sequencer's pulse, the burst pulse) come from registers that the core reset clears asynchronously, and they are used in the same cycle. A `rst_ni` fall inside the setup window of a `clk_i` edge can therefore leave the functional owner, `test_mode_o`, the multiplexer select or a gate latch metastable, so that the owner or select is wrong until `slice_rst_ni` or the scan clock gets a runt pulse. The tester gate's enable has the same hazard against `test_clk_i` if the tester keeps that clock running through a core reset. A register on these strobes inside the clock controller would move every edge of the specification's run and hand-over sequences by one cycle, and a core reset asserted synchronously for them would change the reset rules of the specification, section 3.2, so neither was done. Found by reading; zero-delay simulation cannot reach it (`make test-lbist_edges_core` places the reset 1 ps from an edge and sees a clean outcome). The other crossing found by reading, `test_mode_o` into the sequencer's start decision, now passes a two-flop synchronizer. |
| Logic test: elaboration warnings | The elaboration check warns (SV-258) that the registers that drive the clock-gate enables and the multiplexer select clock blocks that read registers of the same edge. The gate's latch holds its enable through the high phase, and the LBIST suites check the schedule edge by edge; the hold of these paths depends on the clock tree. |
| Logic test: tester mode entered one edge after an exit | An APB exit from a tester mode followed at the next edge by a TAP write of compressed mode moves the multiplexer to the tester clock and opens the tester gate one edge later than the specification, section 6.5, gives. It was seen by probing inside the clock controller on a copy; with `test_clk_i` low, as the tester protocol requires around a mode change, no pin shows it, and no test covers it. |
| Logic test: the core's view of a take | The synchronizer that gives the core `test_mode_o` also delays its rise by two edges. No run can see it, because the earliest `START` after a take is taken at `e0+4` (an `ABORT` performed at `e0`), but this is argued and not asserted. |
| Logic test: specification gaps | A reading of the specification found cases that it does not decide: the edge at which `DONE` is set for a `START` taken while the slice is in reset, the outcome of an `ABORT` whose `DONE` edge meets the slice reset's first edge, edges for the tester rules on `CLOCKING` and on a scan-enable fall during a burst, a change between the two tester modes during a capture burst, a TAP reset during a tester mode write, an APB exit while the tester clock runs, and the MISR after a run that a slice reset ends. A TAP reset that falls after the TCK edge that issues an access and before the core performs it, four core edges later, drops the access or lets it be performed depending on its timing, and Capture-DR afterwards shows done with no error either way (`make test-lbist_edges_tck_tap`, which accepts both); neither this specification nor that of `bgw_top` says when an issued access counts as handed to the core. Section 8's table also lacks rows for a `START` in the slice-reset window, the TAP error status after a core reset, the `PSLVERR` cases of section 6.3 and a scan-enable fall during a burst. |
| Logic test: coverage runs | The coverage models start from zero, not from a random state. |
| Logic test: mutant draw | The first 30 rows, drawn with shuf, fell in the register file, sequencer and clock controller only. Six more rows (M31 to M36) were drawn three from each of `bgw_lb_decomp` and `bgw_lb_compact` (`python3 dv/mutants/mutants.py --table lbist draw --seed lbist-draw-2 --units lb_decomp lb_compact --per-unit 3`), one control line and five data lines, because the two units hold only two control lines. All six are killed, but M34 changes a line that feeds only an assertion of `bgw_lb_compact`, so its kill shows the assertion and not a data check. M10's line moved into `bgw_reg_port.sv` with the shared port and its row followed it. The rest of `bgw_reg_port.sv` is in no mutant unit. |
| Logic test: timing figures not specified | The specification gives no figure for the slice's wires or the tester's strobe. The SDCs assume 500 ps and 50 ps on the chain ports and a strobe 2 ns before the tester clock's rising edge. |
| Reference netlist of the routed-netlist proofs | The routed-netlist equivalence step reuses a reference netlist that an earlier run left in its build folder without checking which revision wrote it, so a build folder reused across revisions can prove a layout against old RTL. The figures above were measured in a fresh folder for each revision. |
