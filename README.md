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

A third top, the in-field error logger `bgw_errlog_top`, watches the slice's
ECC reports in functional use. It counts every report, logs distinct error
events in a log that survives a warm reset, tracks correctable errors per
cache line with leaky-bucket counts, and retires a line whose count reaches a
threshold, or that returns an uncorrectable error, through an eviction
request and a lookup port that gives the retired ways of a set.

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
  sessions in flight and prepared sessions. No retest is ever aborted, so
  every soft repair is retested before `BUSY` falls, and a further `ABORT`
  during an abort has no effect.
- A preparation whose chain update fails starts no session, and the run
  goes on with its other groups and ends with the error and `PASS` clear.
- A core reset that asserts and releases at edges of `clk_i`, so that no
  output of the block, the repair update strobe included, changes between
  two edges.
- APB4 slave with one wait state, every APB output from a register, `PSLVERR`
  and an interrupt, and a TAP with IDCODE, BYPASS, a register-access
  instruction with a done bit and a status instruction whose capture is one
  status word that the core held, crossed whole with a request and
  acknowledge.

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
  core reads it only through a synchronizer. The core reset asserts and
  releases at `clk_i` edges, so no strobe into the slice-side state, gate
  enable or multiplexer select changes between two edges of `clk_i`.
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

## In-field error logger

```
 data_err_i ──► ┌───────────────────┐ queue ┌──────────────────┐ candidate ┌───────────────────┐
                │ bgw_el_ingress    ├──────►│ bgw_el_track     ├──────────►│ bgw_el_retire     ├──► retire_req_o
 tag_err_i ───► │ x2: counters,     ├──────►│ 32 lines, leaky  │◄──────────┤ 64-line table,    │◄── retire_ack_i
                │ merge, 8-entry    │       │ buckets, parked  │  outcome  │ insert stage,     │◄── lookup_set_i
                │ queues            │       │ lines            │           │ request machine   ├──► lookup_mask_o
                └────────┬──────────┘       └────────┬─────────┘           └─────────┬─────────┘
                         │ input registers           │ events                        │ events
                         ▼                           ▼                               ▼
                ┌────────────────────────────────────────────────────────────────────────────┐
 APB ─────────► │ bgw_el_regs: configuration, counters, windows, interrupts, fatal_o        ├──► irq_o, fatal_o
                │ bgw_el_log: staging queue, 64 events in a 1R1W RAM, time base, first errors│
                └────────────────────────────────────────────────────────────────────────────┘
```

The third top, `bgw_errlog_top`, watches the slice's ECC reports while the
slice is in functional use. Its features are:

- Two report ports, data and tag, each taking one report a cycle with no
  ready, a 48-bit correctable and uncorrectable counter per port with a
  sticky saturated bit, and merged, processed and lost counters, so every
  report is counted once and is exactly one of merged, processed or lost,
  warm resets included.
- A merge of a repeated report into the newest queued entry, and an 8-entry
  queue per port in which an uncorrectable report displaces the newest
  correctable entry.
- First-uncorrectable and first-correctable registers and `fatal_o`, fed from
  the ports' input registers before any merge or loss.
- A 32-line tracker taking one report a cycle from both queues and an
  injection register, with leaky-bucket counts and a leak period from one
  cycle to 2^48 - 1, replacement of the lowest counting entry, parked lines
  and the untracked rule.
- A 64-line retired-line table with a way cap, written only through an insert
  stage of fixed latency that never waits for the slice, software insert and
  remove commands, and tagged eviction requests with a timeout, stale and
  wrong-tag acknowledges ignored and counted.
- A lookup port that gives the retired ways of a set two cycles after the set,
  one lookup a cycle, coherent with the eviction request.
- A 64-event log in a 1R1W RAM behind the RAM wrapper, with a 48-bit time
  base, pop and a lost-event count.
- Sticky state under the power-on reset, and a warm reset synchronized on
  both edges through three stages, whose entry strobe reads only settled
  stages, that keeps the log, counters, tracker, table and interrupt
  status.
- An APB4 slave with one wait state and registered outputs, an interrupt with
  eleven causes, and windows over the table and the tracker.

Its interface specification is `doc/errlog_interface.rst`, the
microarchitecture, test plan and cover points are `doc/errlog_design.rst` with
one section per unit in `doc/errlog/`, the review findings EL-1 to EL-5 are in
`doc/design_review.rst`, and software uses `sw/bgw_errlog_regs.h`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `bgw.f` (everything but the collars), `bgw_collar.f`, `bgw_lbist.f` (the logic test subsystem) and `bgw_errlog.f` (the error logger); `rtl/gen/` holds the generator of the phase-shifter table |
| `sw/` | `bgw_regs.h`, `bgw_lbist_regs.h` and `bgw_errlog_regs.h`, the register maps |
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
  (`bgw_lbist.f` included) and on collection and analysis at Rs = Cs = 2,
  `make lint-sync`, a Yosys check that the first stage of every
  synchronizer wrapper of each top feeds only its second stage, and `make
  lint-errlog` on `bgw_errlog.f`, also at a counter width of 8;
- `make elab`: the synthesis tool's check for latches, loops and undriven or
  multiply driven nets, with the clock-gate wrapper of `bgw_lbist_top` as a
  black box because its latch is the gating cell's own, and `make
  elab-errlog` on the error logger;
- the SymbiYosys proofs of `formal/` (`make formal`, `make formal-lbist` and
  `make formal-errlog`), each proof a job of its own;
- `make model-check`: the self-checks of the memory BISR run model and of
  the logic test and error logger reference models, and a check that the
  committed phase-shifter table is its generator's output;
- `make encode-rate`: the compressed-mode encoding rate of random patterns.

The second phase runs the simulations:

- `make test`: every unit suite of both tops, and at each top one short test
  for every feature and every review finding (DR, SR and LR), run in CI
  suites of a few tests each on the slice and on the logic test harness. The
  table in `dv/ci_suites.mk` names the test of each item. The two TAP
  status suites, which build each harness with a synchronizer model that
  resolves each changing bit one cycle late at random
  (`dv/tb/bgw_sync_metastable.sv`), run whole. Each suite starts from a
  random state drawn from its seed and is then reset;
- `make mutants`: the deliberate one-line test bugs of
  `dv/mutants/mutants.tsv` (memory BISR) and `dv/mutants/mutants_lbist.tsv`
  (logic test subsystem), 30 and 36 rows, every one applied to a copy of the
  RTL and run against the test of its row, the shortest test that kills it.
  The rows waived as equivalent name no test and run their whole suite. A
  row that runs past 900 s (`MUTANT_LIMIT`) fails the target;
- `make coverage` and `make coverage-lbist`: line and branch coverage under
  Verilator, with the cover points of the test plans (`doc/design.rst` and
  `doc/lbist_design.rst`, section 4);
- the error logger's share, `ERRLOG_CI_TARGETS` of `dv/errlog.mk`: `make
  test-errlog` (every suite of the logger but the long runs of
  `make test-errlog_long`), `make mutants-errlog` (30 rows of
  `dv/mutants/mutants_errlog.tsv`) and `make coverage-errlog` (line and
  branch coverage under Verilator with the cover points of
  `doc/errlog_design.rst`, section 4).

`make regress` runs every suite of every top (`dv/suites.mk`,
`dv/suites_lbist_*.mk` and the error logger's `ERRLOG_SUITES`) with the same
job count. It stays outside CI and is run in full before each release.

The CI runs below were measured from a clean clone with an empty HOME. The
first two ran before the error logger joined CI, the third with the logger's
share, and the last on this revision. Other runs shared the machine during
the first three, so their wall times are longer than on an idle machine, and
the CPU time is the figure that carries over.

| Cores | Command | Wall time | CPU time (user + sys) |
|---|---|---|---|
| 2 (cores 6 and 7) | `git clone REPO ci && cd ci && HOME=$(mktemp -d) CI=true /usr/bin/time -v taskset -c 6,7 bash .ci/run` | 56 min 57 s (checks 447 s, simulations 2,964 s) | 82 min 54 s (4,828 s user, 146 s sys) |
| 8 | `git clone REPO ci && cd ci && HOME=$(mktemp -d) CI=true /usr/bin/time -v bash .ci/run` | 21 min 29 s (checks 188 s, simulations 1,095 s) | 85 min 32 s (4,985 s user, 147 s sys) |
| 8, with the error logger | the same | 24 min 43 s (checks 338 s, simulations 1,138 s), with `make coverage-top` beside it for its first 16 minutes | 112 min 46 s (6,543 s user, 223 s sys) |
| 8, this revision | `git clone REPO ci && cd ci && env -i PATH=$PATH HOME=$(mktemp -d) CI=true /usr/bin/time -v bash .ci/run` | 13 min 12 s (checks 235 s, simulations 552 s), on an otherwise idle machine | 77 min 39 s (4,464 s user, 196 s sys) |

Outside CI run `make synth` (synthesis of the top, the units and the collars),
`make synth-lbist` and `make synth-errlog` (synthesis of the logic test
subsystem and of the error logger), `make pnr` (layout of each unit and of the
logic test subsystem, with each routed netlist proved equal to the RTL),
`make pnr-errlog` (layout of the error logger as one top, with its routed
netlist proved equal to the RTL), `make equiv` (equivalence of each
synthesized unit), `make gate`, `make gate-lbist` and `make gate-errlog`
(gate-level simulation of the synthesized netlists), `make coverage-top` (coverage with the slice suites, see the known
issues), `make prove-m26` and `make prove-lbist-mutants` (equivalence proofs
of surviving mutants) and `make prove-reg-port` (both register files before
and after they took the shared port, proved equal).

## State of this revision

The memory BISR block was released as 1.0 and has since gained a registered
spares handshake between collection and the repair unit, and its register file
takes its APB and TAP access through the port module it shares with the logic
test subsystem. The logic test subsystem and the error logger were released
as 1.0 in the revision before this one. This revision repairs the faults of
the review of the laid-out design (RR-1 to RR-7 in `doc/design_review.rst`)
in all three tops:

- the scheduler starts no session after a failed preparation, gives
  `CYCLES = L` for a session without operations, and never aborts a retest;
- the core reset of `bgw_top` asserts and releases at edges of `clk_i`;
- the TAP's status word crosses whole, in both tops that build the TAP;
- the error logger's warm-reset entry strobe reads only settled stages, so
  `W0` and `W1` are one edge later;
- every synthesis and layout constraint file carries clock uncertainties, port
  drive and output loads, and every top was synthesized, laid out, proved
  equal and run at gate level again on this RTL.

Every feature of the lists above is in the RTL and tested at its top level.
The measured results follow, each with the make target that measured it, and
the known issues close the page. No test shows a data corruption or a hang.
The checks that were not run, or ran only in part, are stated in the known
issues. One `make regress` of this revision ran every suite of the three
tops, 598 tests, with none failing.

The logic test subsystem's RTL differs from its release 1.0 only in the TAP's
status crossing. Its synthesis, layout, equivalence, gate-level reset and
LBIST runs were repeated on this revision. The other rows of its table of
results are from its release 1.0 and were not measured again, apart from the
suites of `make regress`. Its misses are described in the known issues
whose names begin with "Logic test", and are these:

- the tester clock, missed by 300 ps by the synthesis estimate on a path that
  the clock groups exclude and that the layout meets;
- four lines and two branches of `bgw_tap_core.sv` that this instance cannot
  reach;
- the clock controller's edge rules, checked on the RTL only, and five test
  modules, the long chains and the boot run, not run on a netlist;
- a TAP reset in the setup window of the hand-over edge, stated and not
  simulated, and the core's view of a take, argued and not asserted;
- the encoding rate, measured at shift lengths of 32 and 1,024 only;
- a tester pulse that can be cut when `test_clk_i` runs against the tester
  protocol in a core reset or as a tester mode is left.

Every figure of the error logger's table of results that depends on its RTL
was measured on the RTL of this revision, apart from the formal proofs'
solver times and the coverage figures, which are those of its release 1.0
and are checked again by every CI run. Its misses are described in the known
issues whose names begin with "Error logger", and are these:

- the routed netlist proved equal to the RTL only with the equivalence
  checker's control rule off, which leaves glitches on the reset clears
  unchecked (five variants tried);
- the formal proofs, run unit by unit at four entries, four sets and four
  ways, with the product sizes checked by the same properties in simulation
  only;
- on a netlist, only the reset check from X and the test modules
  `test_errlog_top`, `test_errlog_reset` and `test_errlog_review` (on the
  routed netlist the reset check and the latency test alone).

## Measured results

The test suites give the figures below, on the RTL of this revision.

| Figure | Target | Result |
|---|---|---|
| Tests of CI, memory BISR and logic test subsystem | `make test` (`dv/ci_suites.mk`) | 259 passed, 0 failed, 43 suites, in the CI run of this revision; the error logger's share of the same run, 89 passed, 0 failed, 13 suites |
| Tests of the memory BISR | `make regress` (suites of `dv/suites.mk`) | 307 passed, 0 failed, 40 suites, in one `make regress` of this revision (598 tests of the three tops, 102 suites and the long conservation run, in 33 min 40 s on 6 jobs, 171 CPU minutes) |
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
| Abort placements against the run model | `make test-abort_d1`, `test-abort_d3` | 26 at each depth, all pass, with every retest run whole |
| Failed preparation, marker-only sessions and ABORT against retests (RR-1 to RR-3) | `make test-sched_d1`, `test-sched_d3` | 20 of 20 at each depth; on the RTL before the repairs 13 of 14 tests of the first version of the suite failed at each depth (hangs caught by the cycle watchdog, `CYCLES` of 2,564 to 23,002 at `L` = 7, retests cut or dropped) |
| Core resets off the clock grid in update strobes, fuse programming and a functional hold, with the edge monitor (RR-5) | `make test-core_reset_d1`, `test-core_reset_d3` | 5 of 5 at each depth, no monitor error; on the RTL before the repair all 5 tests failed at depth 1 with outputs changing between edges |
| TAP status polled through every run end and `MODE` change, with the metastable synchronizer model (RR-6) | `make test-tap_status_tb`, `test-lbist_tap_status` | 1 of 1 in each suite (36 and 42 run ends, 42 `MODE` changes) on seeds 1 to 3; with the bit-by-bit synchronizer 5 and 6 bad captures at seed 1 (`DONE` without `PASS`, `MODE` 00 or 11) |
| Functional reads checked under traffic | `make test-func_d1`, `test-func_d3` and their `_repair` suites | 1.1 to 2.5 million a test, no mismatch, hold window exact on all 136 macros |
| Mutants (deliberate test bugs) of the memory BISR | `make mutants-bisr` | 29 killed, 1 waived as equivalent with its proof (`dv/mutants/mutants.tsv`), each row against the shortest test that kills it, in the CI run of this revision |
| CI run from a clean clone with an empty HOME | `.ci/run` | passed in 13 min 12 s on 8 cores on this revision, with every proof, coverage target and mutant row passing; 56 min 57 s held to 2 cores before the error logger joined CI (see Running and the known issues) |

Coverage of the unit suites under Verilator (`make coverage`) gives the
figures below, in the CI run of this revision. Simulation-only blocks, constant functions and the defaults of
state-register cases are excluded, each by a rule with its reason in
`dv/coverage/exclusions.txt`.

| Unit | Lines hit | Lines | % | Branches hit | Branches | % |
|---|---|---|---|---|---|---|
| `bgw_regs` with the scheduler and the shared port | 462 | 464 | 99.6 | 212 | 215 | 98.6 |
| `bgw_march` | 104 | 104 | 100.0 | 43 | 43 | 100.0 |
| `bgw_collar` | 94 | 94 | 100.0 | 29 | 29 | 100.0 |
| `bgw_collect` | 526 | 529 | 99.4 | 122 | 123 | 99.2 |
| `bgw_analyze` | 395 | 398 | 99.2 | 146 | 149 | 98.0 |
| `bgw_repair` with fuse load and programming | 742 | 746 | 99.5 | 225 | 236 | 95.3 |
| `bgw_tap_core` (`bgw_tap.sv` measured by `make coverage-lbist`) | 65 | 69 | 94.2 | 34 | 36 | 94.4 |
| wrappers and packages (`bgw_top.sv` not measured, `bgw_rst_sync.sv` and `bgw_rst_sync_edge.sv` measured by `make coverage-lbist`) | 23 | 23 | 100.0 | 10 | 10 | 100.0 |
| Total | 2,411 | 2,427 | 99.3 | 821 | 841 | 97.6 |

Every cover point of the test plan in the unit scope is hit, absorption
included. The 7 points bound into `bgw_tap` are measured in the logic test
scope (`make coverage-lbist`), where `bgw_lbist_top` builds the same TAP. The
8 points bound into `bgw_top` are built only in the slice and are not
measured in CI (see the known issues).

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
Every synthesis and layout constraint file sets a clock uncertainty of 50 ps
for setup and 20 ps for hold on the core clock and of 200 ps and 20 ps on
TCK, drives every input through the platform's `BUFx2` cell and loads every
output with the input pin of its receiver and 100 um of wire (17.9 fF to a
neighbour, 18.4 fF to the first repeater of a slice-wide wire), each value
with its reason in the SDC.

The router gives a virtual clock one latency over both corners, so the flow's
own report times a WC output check against the earliest register of the BC
clock tree. The layout's final hook therefore times each corner again with
the virtual clocks at that corner's own tree (`pnr/final.tcl`), and these
per-corner figures are the sign-off figures below. The flow's own worst WC
setup slack is given beside them, and it is negative on two units (see the
known issues). Every unit routed with no router DRC violation and no
unrouted net, met setup and hold at the WC and BC corners, and its routed
netlist was proved equal to its RTL. Slacks are in picoseconds.

| Unit | Cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | Flow's setup WC | Equal to RTL |
|---|---|---|---|---|---|---|---|---|
| `bgw_march` | 1,172 | 138.7 | 68.7 | 51.2 | 167.5 | 18.5 | 30.9 | yes |
| `bgw_tap` | 1,032 | 153.6 | 42.6 | 18.6 | 149.5 | 1.9 | 28.9 | yes |
| `bgw_regs` with the shared port | 4,647 | 681.6 | 40.5 | 54.0 | 149.0 | 14.2 | 5.7 | yes |
| `bgw_repair` with the image RAM macro | 6,210 | 2,246.8 | 40.4 | 47.0 | 150.9 | 10.9 | -13.8 | yes |
| `bgw_collar`, data, depth 3 | 3,863 | 505.8 | 65.7 | 44.8 | 164.3 | 9.3 | 28.5 | yes |
| `bgw_collar`, tag, depth 3 | 2,445 | 353.6 | 62.9 | 37.5 | 164.0 | 5.2 | 26.6 | yes |
| `bgw_collect`, one of eight | 18,204 | 2,392.1 | 45.5 | 59.0 | 167.9 | 17.1 | 16.8 | yes |
| `bgw_analyze`, one of eight | 48,490 | 6,348.1 | 47.8 | 46.0 | 162.4 | 10.4 | -20.7 | yes |

Every row is from a layout of the RTL of this revision (`make pnr-<unit>`).
Collection registers its bank offer and bank valid outputs, and analysis its
result valid, which took collection from -54.2 ps and analysis from -39.3 ps
(flow's figures) on the first layouts with these constraints.

Synthesis of the whole top with the ASAP7 slow-corner RVT libraries at 600 MHz
(`make synth-top`) gives 464,717 cells, 66,961 of them registers, and meets
1,667 ps with 2 ps to spare by the synthesis tool's estimate with wires,
clock tree, port buffers and the clock uncertainty. Its worst path runs in
collection (`lookup_row_q` to `b_io_count_q`). This run is of the RTL of this
revision.

The equivalence checker and the gate-level runs give the results below, on
the RTL of this revision.

| Check | Target | Result |
|---|---|---|
| Routed netlist of each unit equal to its RTL | `make pnr` | 8 of 8 proved |
| Synthesized netlist of each unit, and the top with collection and analysis as black boxes, equal to the RTL | `make equiv` | 9 of 9 proved |
| Synthesized top from X: every control output known in reset and in each of the 200 cycles after it | `make gate-top` | pass |
| Synthesized top on the slice, March C- on data group 5 with three faulty macros, soft repair and retest, against the reference model and the solver | `make gate-march` | pass |
| Synthesized data collar at depth 3 in its unit test | `make gate-collar` | 4 of 4 |

## Measured results of the logic test subsystem

All figures were measured on the RTL of this revision, with expected values
from the reference model `dv/model/lbist_model.py` and the GF(2) encoder
`dv/model/lbist_encoder.py`, both written from the specification.

| Figure | Target | Result |
|---|---|---|
| Tests of the subsystem | `make regress` (suites of `dv/suites_lbist_*.mk`) | 198 passed, 0 failed, 49 suites, in the same `make regress` of this revision |
| Cases the specification had left open (`START` in the slice-reset window, `ABORT` at the slice reset's first edge, the MISR after a slice reset, `CLOCKING` and a scan-enable fall in a burst, a mode change in a burst, an exit with the tester clock running, a TAP reset after an access's issuing TCK edge) | `make test-lbist_gaps` | 8 of 8 against the model and the specification's decisions; the `bgw_top` TAP reset case is `test_tap_reset_after_issue` of `make test-tap_reset_tb`, 1 of 1 when it was added |
| TAP reset at 13 placements against the TCK edges of a compressed mode write and of a TAP `START` | `make test-lbist_edges_tck_tap` | 2 of 2; in each test 7 placements fall before the first core edge after the issuing TCK edge and the access is withdrawn, and 6 fall after it and the access is performed at `w` |
| Run length against `4 + P(SD + 2G + K) + SD + 2`, quiesce latencies 3 and 200, dividers 1 and 4, two shift lengths | `make test-lbist_run_quiesce` | `CYCLES` exact in every case |
| Dividers 1, 2, 4 and 8, `K` of 1 to 4, `G` of 2 and 15 | `make test-lbist_run_good` | signature, `PASS`, `PATTERNS_DONE` and `CYCLES` equal to the model |
| Pulse and scan-enable schedule, edge by edge | `make test-lbist_run_edges` | equal to the specification's run sequence |
| Stuck-at and transition faults, LBIST | `make test-lbist_run_faults` | MISR equal to the model's faulty signature; transition faults pass at `K` of 1 and fail at 2 and 3 |
| Masked X chain under two X values, and under `x` | `make test-lbist_run_faults`, `test-lbist_tester_modes` | signature unchanged and equal to the model |
| Boot run three times with different X values on masked X chains | `make test-lbist_run_boot` | pass each time |
| Encoding rate at 80% of the injected variables, 256 chains of the pattern's length | `make encode-rate` | 499 of 500 (99.8%) at 32, 50 of 50 at 1,024 (target 99%) |
| Encoded patterns on the RTL, unload at `tester_so_o`, bypass with a broken chain | `make test-lbist_tester_modes`, `test-lbist_tester_faults` | chain contents equal to the care bits, channels equal to the model, break located |
| Clock monitor on `scan_clk_o` | every test of `tb_lbist` | no pulse or gap shorter than half a period of its source |
| Edge monitor of the clock controller | every test of `tb_lbist` | no change of a gate enable, the multiplexer select, the slice-side state or a strobe into it between two `clk_i` edges (a slice reset excepted), none of the tester gate's enable within 1 ns before a `test_clk_i` rise, and no `test_clk_i` rise while `rst_ni` is low in a tester mode |
| Core resets at random sub-cycle offsets in every phase of a run, a tester shift and a capture burst | `make test-lbist_core_reset_run`, `test-lbist_core_reset_tester` | 34 run cases, 10 shift cases and 12 burst cases pass at seed 1 with no monitor error; on the RTL before the edge-synchronized core reset the run cases give 13 edge-monitor errors (the core gate's enable and the slice-side strobes changing at the fall of `rst_ni`) |
| Tester mode entered one to four edges after an exit | `make test-lbist_mode_entry` | select and tester gate at the edges of section 6.5 for each gap; the clock controller before the hand-over change fails at a gap of one |
| Mutants (deliberate test bugs) | `make mutants-lbist`, `make prove-lbist-mutants` | 33 killed, 3 (M19, M22, M23) survived and proved equivalent, 36 rows, each killed row against the shortest test that kills it (and, in an earlier run on the same RTL, against its whole suite, with the same outcome) |
| Formal proofs, sequencer | `make formal-lbist` | 15 properties proved by k-induction (depth 4) at S up to 3, P up to 3, every D, K and G, Q up to 15 |
| Formal proofs, clock controller | `make formal-lbist` | 15 properties proved (abc pdr) |
| Line and branch coverage under Verilator | `make coverage-lbist` | 47 suites, 196 tests passed, with 105 of 105 cover points hit (the subsystem's 98 and the 7 TAP points of `bgw_cover_tap.sv`). Lines and branches are at 100% in each of the subsystem's own files, `bgw_reg_port.sv` (its later-read conditions excluded, constant in this instance), `bgw_sync.sv` (10 of 10, 2 of 2), `bgw_rst_sync.sv` (7 of 7, 2 of 2), `bgw_rst_sync_edge.sv` (3 of 3, no branch) and `bgw_tap.sv` (109 of 109, 101 of 101, in the CI run of this revision). `bgw_tap_core.sv` has 65 of 69 lines (94.2%) and 34 of 36 branches (94.4%). The four lines missed in `bgw_tap_core.sv` (117, 118, 125, 126) take a new request that rises while the core still performs one that a TAP reset withdrew. The register port answers a TAP access within two core cycles in this instance, and a TAP reset with a new scan takes dozens of TCK cycles, so they cannot be reached here. One full run of 689 s |
| Synthesis at 600 MHz, ASAP7 slow corner, ideal clocks, with the clock uncertainties and port loads of every SDC | `make synth-lbist` | 6,600 cells, 1,202 registers, 904.9 um2; worst slack +102.7 ps, on the core clock (sequencer cycle count) |
| Synthesized and routed netlists from X: the outputs of the slice and TAP resets known from the first edge, the core's outputs from edge `r` of the core reset, and every control output in the 200 cycles after the release | `make gate-lbist-reset` | pass, 1 of 1 on each netlist |
| LBIST tests on the synthesized and on the routed netlist, zero delay | `make gate-lbist-run`, and with `GATE_LBIST_MODULE` and `GATE_LBIST_TESTS` for the other test modules | 2 of 2 by default on each netlist. Run once each with `GATE_LBIST_MODULE` on the netlist of the revision before the TAP status crossing lost its two-sample stage, 74 of 74 tests of `tb_lbist`: `test_lbist_run` 15 (every test but the long chains and the boot run), `test_lbist_ctl` 23, `test_lbist_ctl_reset` 8, `test_lbist_tester` 10, `test_lbist_cov_resets` 6, `test_lbist_gaps` 8, `test_lbist_core_reset` 3 and `test_lbist_hunt` 1. The modules `test_lbist_edges`, `test_lbist_edges_tck`, `test_lbist_hunt2`, `test_lbist_mode_entry` and `test_lbist_tap_status`, the long chains and the boot run were not run on a netlist |
| Layout of the whole top at WC and BC, 1,667 ps core, 10 ns tester clock, 20 ns TCK, with the clock uncertainties, port drive and loads of `pnr/bgw_lbist.sdc` | `make pnr-lbist` | 7,764 cells, 1,097.4 um2, setup +407.9 ps and hold +35.4 ps at WC, setup +516.5 ps and hold +9.5 ps at BC, no router DRC violation, no unrouted net, routed netlist proved equal to the RTL |

## Measured results of the error logger

Expected values come from the reference model `dv/model/errlog_model.py`,
written from the specification, which every top-level test compares with each
output in every cycle, every lookup mask and every register read included.

| Figure | Target | Result |
|---|---|---|
| Tests of the logger | `make regress` (suites of `dv/suites_errlog_*.mk`) | 89 passed, 0 failed, 13 suites (9 at the top, 4 unit suites of the tracker and the retire unit), and the 4 tests of `make test-errlog_long`, in the same `make regress` of this revision |
| Report at a port to the tracker update | `make test-errlog_top` | 6 cycles (specification 6) |
| Report at a port to `retire_req_o`, threshold reached | `make test-errlog_top` | 11 cycles (specification 11) |
| Lookup set to mask | `make test-errlog_top` | 2 cycles, and the retired way masked from the cycle in which its request rises |
| Tracker rate, both ports streaming distinct lines | `make test-errlog_top` | 1.0000 reports a cycle, also with one hot line among distinct lines |
| Conservation at full rate on both ports, 100,224 cycles with 3 warm resets | `make test-errlog_long` (in `make regress`) | 4 of 4 tests on this revision; 100,215 reports counted at each port in the release 1.0 run, each exactly one of merged, processed or lost |
| Counter saturation at a counter width of 8 | `make test-errlog_sat` | saturated bits, interrupt and counts equal to the model |
| Review findings EL-1 to EL-5 | `make test-errlog_review` | 8 of 8 |
| Formal proofs at 4 entries, 4 sets and 4 ways | `make formal-errlog` | per-port conservation across warm resets (k-induction, depth 2, 112 s); no duplicate tracker line and no candidate lost (abc pdr, 170 s); no duplicate table line, way cap, lookup equal to the table at its latency, one request with stable payload (abc pdr, 77 s); all unbounded, 10 of 10 covers reached |
| Line and branch coverage under Verilator | `make coverage-errlog` | every file of the logger at 93.8% or more of lines and branches, no exclusion, 44 of 44 test-plan cover points and the 17 in the RTL hit |
| Mutants (deliberate test bugs) | `make mutants-errlog` | 30 killed, 0 waived (`dv/mutants/mutants_errlog.tsv`), each by a test against the model |
| Synthesis at 600 MHz, ASAP7 slow corner, with the clock uncertainty and port loads of `syn/bgw_errlog.sdc` | `make synth-errlog` | 32,210 cells, 5,771 registers, 4,833.1 um2, the log RAM on 2 register-file macros; met with 12 ps to spare by the synthesis estimate, and with 4 ps with its units kept apart |
| Layout of the whole top at WC and BC, 1,667 ps, with the clock uncertainty, port drive and loads of `pnr/bgw_errlog.sdc` | `make pnr-errlog` | 36,066 cells, 5,691.3 um2, setup +184.9 ps and hold +46.1 ps at WC, setup +540.7 ps and hold +10.5 ps at BC, no router DRC violation, no unrouted net, routed netlist proved equal to the RTL with the control rule off (see the known issues) |
| Synthesized and routed netlists from X: control outputs known through a power-on and a warm reset, ID read after each | `make gate-errlog` | pass on each netlist |
| Synthesized and routed netlists, latency test of `tb_errlog` | `make gate-errlog` | 1 of 1 on each (update 6, request 11, lookup 2 cycles); on the synthesized netlist also `test_errlog_top` 7 of 7, `test_errlog_reset` 4 of 4 and `test_errlog_review` 8 of 8 |

The synthesis, layout and gate-level rows were measured on the logger's RTL
of this revision.

## Known issues

Each open point is listed with its reason.

| Issue | Reason and state |
|---|---|
| Coverage of the slice | `make coverage-top` (the unit suites with the slice suites `tap_tb`, `tap_reset_tb`, `repair_err_tb` and `review_d1`, whose Verilator slice model places collars on groups 0 to 4 only) stays outside CI. It was run once on the RTL of this revision, in about 38 minutes with its model build at 3 jobs, and failed: lines and branches pass, 2,474 of 2,488 lines (99.4%) and 907 of 925 branches (98.1%), every file at 91.8% or more, `bgw_tap.sv` and `bgw_tap_core.sv` included, but two cover points of the TAP and the top, `c_tap_logic_reset_pending` and `c_tap_after_tap_reset`, were not hit, so the target fails. `bgw_top.sv` has no procedural code and no points. Verilator writes separate code for each of the 136 collars (about 730 MB of C++) and ran the whole slice at below 20 cycles a second, which is why the model holds five groups and why `make coverage-slice` (every suite, collars on every group) has not been run. This was the third attempt at the slice's coverage. |
| CI time | The aim of half an hour on 8 cores is met: `.ci/run` of this revision from a clean clone with an empty HOME passed in 13 min 12 s with 77.7 minutes of CPU time on an otherwise idle machine (see Running). The 2-core figure was last measured before the error logger joined CI, at 56 min 57 s with 83 CPU minutes. It was not measured again. Scaled by CPU time it should stay near that figure, inside the 90 minutes asked for and the 6,000 s limit of the simulations phase on 2 cores. |
| APB transfer across a core reset | A transfer that is open when a core reset ends is performed after the reset. The specification states this. |
| Random start state and X checks | The random start runs the design in two states, so an X inside it reads as 0 and the design's X assertions cannot fail in the RTL suites. Only the first test of a suite starts from the draw. The four-state start from X is checked on the netlist (`make gate-top`). |
| TAP domain in slice tests without TCK | A reset takes effect at a clock edge from the random start, and slice tests that keep TCK still leave the TAP domain unreset. The core side then answers a random pending request with an error and performs nothing. |
| Paths between units | The layout is unit by unit, so the paths between units are timed only by `make synth-top`, which meets 1,667 ps with 2 ps to spare by the synthesis estimate with the clock uncertainty counted. The same netlist timed with ideal clocks before repair shows -414.1 ps in collection (`b_same_io_q` to `child_io_q`), which the estimate's repair closes. The spares handshake is registered on both sides, and collection's bank offer and bank valid and analysis's result valid leave registers, so no link budget of the layout SDC crosses more than one unit. |
| Scheduler time base | The cycle-count subtraction of `bgw_sched_track` stays the tightest path of `bgw_regs`: its layout's synthesis estimate meets 1,667 ps with 2 ps to spare, and the unit routes with +40.5 ps at WC by the per-corner figure and +5.7 ps by the flow's own (`make pnr-regs`). |
| Layout figures per corner | The router gives each virtual clock of the port budgets one latency over both corners, so the flow's own report captures a WC output check at the earliest register of the BC clock tree (on `bgw_analyze` 119 ps against 210 to 244 ps at WC). For the memory BISR's units, `pnr/final.tcl` times each corner with the virtual clocks at that corner's own tree, and those are the sign-off figures. By the flow's own figures two units miss WC setup: `bgw_analyze` by 20.7 ps at `result_o`, which leaves registers, and `bgw_repair` by 13.8 ps at `spares_valid_o`, whose eight equal registers synthesis joins into one behind a buffer. A synthesis setting that keeps the copies apart was not tried. The logic test and error logger tops keep the flow's figures, which meet. |
| Constraint assumptions | The specification gives no wire lengths, so every output is loaded with its receiver's input pin and 100 um of wire (17.9 or 18.4 fF). The 50 ps setup uncertainty of the core clock is taken at both ends of every link between units, which costs each link 100 ps against a flat analysis. Hold margins at the BC corner after the 20 ps hold uncertainty are thin: +1.9 ps in `bgw_tap`, +5.2 ps in the tag collar, +9.5 ps in `bgw_lbist_top` and +10.5 ps in `bgw_errlog_top`. |
| Core reset needs the clock | The core reset of `bgw_top` passes both edges of `rst_ni` through two flops of `clk_i` (`bgw_rst_sync_edge`), so it takes effect only once `clk_i` has run two edges with `rst_ni` low, and every reset action comes at edge `r` (specification, section 3.2). Before that the core state is whatever it powered up in. The collars take their reset from a synchronizer of the slice, which must also assert at clock edges (section 1.2); `tb_slice` models it with two flops. The harness holds both resets in effect at power-on for three edges, and `make gate-top` starts the netlist from X. |
| Core reset at its edge | An output that edge `r` of the core reset sets itself (`rep_update_o`, `fuse_pg_req_o`, a collar's memory port) is cleared just after that edge, a pulse as long as the reset tree's delay. No edge samples it (specification, section 3.2), but a receiver that acts on the level would see it. The reset taking the third edge when the fall meets the first edge's setup time, and a collar reset one edge apart from the core's, are stated and not simulated. The fuse model is reset by the `rst_ni` pin, so a program request dropped before its acknowledge is not seen by a fuse array outside the reset. The edge monitor of `make test-core_reset_d1` and `test-core_reset_d3` accepts a change only in the time step of a clock edge, so it runs on the RTL and on zero-delay netlists only. |
| CHAIN error in a merge | A merge whose chain update fails leaves the group's new spares in the repair image but not in the macros, queues no retest and leaves the chain out of step (specification, sections 6.4 and 7.2). `STATUS.PASS` does not count this, so a run, and a boot, can end with `PASS` set and `ERROR.CODE = CHAIN` while the group's new repairs are not active. Found by reading. No test places a CHAIN error in a merge's own update. |
| Scheduler cases placed only in the unit suite | The abort marker of a session that waits in the engine behind a running retest, sent in the cycle after the retest's last operation (specification, section 6.6), is placed by `make test-regs_unit` (cover point `c_abort_behind_retest`, hit once) and by no slice test. Runs with repair over more than two groups are not placed against the run model, whose group order would be ambiguous there. |
| TAP status crossing | The status word crosses whole only if every bit of `status_i` leaves a register of `clk_i` whose reset is taken at an edge, as in both tops. No assertion or lint rule checks that. The status tests (`make test-tap_status_tb`, `test-lbist_tap_status`) check each capture against the set of words that the age bounds of section 8.4 allow, with TCK at 12 core cycles only, and did not fail on a variant whose word was two core cycles older, so an error of that size would not be seen. The end of a boot sequence is not polled. |
| TAP register access and slow TCK | The core side of the register-access handshake waits 64 core cycles before it arms for a new request, which holds for TCK down to a twentieth of the core clock (`doc/design/tap.rst`, section 2). A slower TCK is not supported. |
| Synchronizer structure check | `make lint-sync` checks that the first stage of every synchronizer wrapper feeds only its second stage. It finds the wrappers and stages by name (`bgw_*sync*`, `meta_q`, `sync_q`), so a synchronizer written outside a wrapper is not seen, and it reads the design with an option of the synthesis reader that Yosys marks experimental. |
| Formal size | The proofs run at Rs = Cs = 2 with collection's inputs cut to 4-bit rows and 3-bit I/Os. The analyzer's optimality, the alignment of reports to operations and a reset after the first cycle are left to simulation. |
| Gate level | The gate-level run covers one data group. The tag group, TAP access beyond the reset check, fuse programming, boot and abort were not run on the netlist. The long run is driven from a script, because the simulator with cocotb ran the netlist at about 1.4 cycles a second. The whole top netlist is not proved equal as one piece: each unit is, and the top with collection and analysis as black boxes. |
| Functional traffic | The traffic runs only in the `func` suites, because it made the other slice suites 40 to 70% slower. Macros with injected faults get no traffic. |
| Absorption not seen at the ports | Freed child entries are not visible at the ports on any repairable map. The collection proof and the cover point `c_collect_absorb` show it inside the unit. |
| DR-6 order | A run takes groups in ascending order, so the back-to-back test runs data group 15 then the tag group; a tag-then-data pair cannot occur within one run. |
| SR-3 window | The reset-during-sampling window of the TAP crossing is shorter than a cycle and is not reached in zero-delay simulation; the fix is structural (no reset on the payload and response registers of the crossing). |
| Abort during fuse commands | An ABORT during FUSE_LOAD or FUSE_PROGRAM takes effect when the command ends, because the repair unit has no abort input. The specification states this. |
| Mutant waiver | M26 survives and is waived as equivalent, proved with eqy (`make prove-m26`). |
| No boundary scan | The TAP has no boundary-scan register; EXTEST and SAMPLE select BYPASS. |
| Logic test: synthesis estimate of the tester clock | `make synth-lbist` reports the tester clock missed by 300 ps by its layout estimate, on the port-to-port path from `chain_so_i` to `tester_so_o`. The estimate keeps one start time for each input port, and `chain_so_i` carries input delays of both scan clocks, so it pairs a core scan clock launch with the tester clock's strobe, which the asynchronous clock groups of `syn/bgw_lbist.sdc` exclude. No true form of the constraints changed the figure (`tools/README.rst` lists the variants tried). On the revision before the TAP status change, with the same constraints, the synthesis timer gave +7,014.8 ps on the path and the layout +6,662.3 ps at WC (`make pnr-lbist`). The figure stays a miss of the estimate after the attempts that `tools/README.rst` lists. |
| Logic test: slice reset at the scan units | The scan units take their mode from a register of its own that carries the slice-reset mask (`doc/lbist_design.rst`, section 2.4). The mask needs the first stage of the clock controller's slice-reset synchronizer, which the register file copies, so a slice reset that falls inside the setup window of a core edge can reach the scan units one edge apart from the core side. |
| Logic test: clock gate in the equivalence proof | The routed netlist of `bgw_lbist_top` is proved equal to an RTL that reads the gating-cell binding in place of the clock-gate wrapper, because the checker found no partner for the wrapper's latch. The latch model is therefore not compared with the cell, and with three clocks the check leaves glitches and clock crossings unchecked. |
| Logic test: encoding bound | The 99% encoding figure holds for care bits placed at random over chains of the pattern's length from a length of 24 on (LR-6, LR-7). With unequal chain lengths or shorter patterns the tester's pattern generation must keep to the bound that the specification states, section 7. `make encode-rate` measures lengths of 32 and 1,024 only. |
| Logic test: tester clock in a core reset | The core reset turns the tester gate's enable off at an edge of `clk_i`, which is not synchronized to `test_clk_i`, so the tester protocol (specification, section 7) keeps `test_clk_i` without a rising edge while `rst_ni` is low in a tester mode, and `rst_ni` low for at least four `clk_i` edges. The edge monitor of `tb_lbist` checks the rule and the tester driver keeps it. A tester that raises `test_clk_i` in a core reset can cut a pulse. The other choice, an enable synchronized into the tester clock, would take tester clock edges before the first shift of every mode entry and hand-back. |
| Logic test: core reset needs the clock | The core reset of `bgw_lbist_top` passes both edges of `rst_ni` through two flops of `clk_i` (`bgw_rst_sync_edge`), so it takes effect only once `clk_i` has run two edges with `rst_ni` low, and every reset action comes two edges after the pin (specification, section 3.2). Before that the core state is whatever it powered up in; the slice reset alone keeps the slice on its functional clock. The harness `tb_lbist` therefore holds the core reset in effect at power-on for three edges. The synthesized netlist, which starts from X, shows unknown core outputs up to edge `r`, and `make gate-lbist-reset` checks them from there. |
| Logic test: gate level | The gate-level runs leave out the power-on hold of the core reset and the edge monitor of `tb_lbist`, because both reach signals inside the RTL hierarchy that the netlist does not keep. On the netlist only the clock monitor of `scan_clk_o` counts errors, so the edge rules of the clock controller are checked on the RTL alone. Five test modules, the long chains and the boot run were not run on a netlist, and the other modules were run on the netlist of the revision before the TAP status change (see the results table). |
| Logic test: TAP reset in the setup window | A TAP reset inside the setup window of the first core edge after an access's issuing TCK edge may withdraw the access or leave it to be performed (specification, section 6.6). Zero-delay simulation has no such window, and `lbist_edges_tck_tap` refuses a placement on that edge, so this case is stated and not simulated. |
| Logic test: elaboration warnings | The elaboration check warns (SV-258) that the registers that drive the clock-gate enables and the multiplexer select clock blocks that read registers of the same edge. The gate's latch holds its enable through the high phase, and the LBIST suites check the schedule edge by edge; the hold of these paths depends on the clock tree. |
| Logic test: the core's view of a take | The synchronizer that gives the core `test_mode_o` also delays its rise by two edges. No run can see it, because the earliest `START` after a take is taken at `e0+4` (an `ABORT` performed at `e0`), but this is argued and not asserted. |
| Logic test: tester mode left with the tester clock running | The specification (section 7) now states the outcome of leaving a tester mode, for instance by an APB write, while `test_clk_i` runs against the tester protocol: a tester pulse still high at edge `w+3` is cut there when the multiplexer moves to the core clock, and the cut pulse reaches only the held slice, the LFSR and the MISR (`make test-lbist_gaps`, test `apb_exit_with_tester_clock`, which turns the clock monitor off around each exit). A clean outcome needs the clock controller to wait for the tester gate's output to be low before it moves the multiplexer, which is a change of `bgw_lb_occ.sv` and was left to its owner. |
| Logic test: coverage runs | The coverage models start from zero, not from a random state. |
| Logic test: mutant draw | The first 30 rows, drawn with shuf, fell in the register file, sequencer and clock controller only. Six more rows (M31 to M36) were drawn three from each of `bgw_lb_decomp` and `bgw_lb_compact` (`python3 dv/mutants/mutants.py --table lbist draw --seed lbist-draw-2 --units lb_decomp lb_compact --per-unit 3`), one control line and five data lines, because the two units hold only two control lines. All six are killed, but M34 changes a line that feeds only an assertion of `bgw_lb_compact`, so its kill shows the assertion and not a data check. M10's line moved into `bgw_reg_port.sv` with the shared port and its row followed it. The rest of `bgw_reg_port.sv` is in no mutant unit. |
| Logic test: timing figures not specified | The specification gives no figure for the slice's wires or the tester's strobe. The SDCs assume 500 ps and 50 ps on the chain ports and a strobe 2 ns before the tester clock's rising edge. |
| Error logger: routed-netlist proof | `make pnr-errlog` proves the routed netlist equal to the RTL only with the checker's control rule off. With the rule on, the checker gives no answer, because it finds no partner of its own for the last register of the power-on reset synchronizer (`u_por_sync.sync_q`), which drives the clears. It stops there, so it is not known whether the warm reset's last stage would pass. Five variants were tried (`tools/README.rst`), and the target still runs the check with the rule on and prints its verdict. Glitches on the reset clears are therefore not checked. |
| Error logger: timing margins | The synthesis estimate meets 1,667 ps with 12 ps to spare, and with 4 ps with its units kept apart (`make synth-errlog`), on the ingress counters and the tracker, and the same run before repair with ideal clocks shows -149 ps on the retire unit's elapsed-time count. The layout meets setup with +184.9 ps, and hold at BC with +10.5 ps (`make pnr-errlog`), after the clock uncertainties. The specification gives no port budgets, so the SDCs assume 50 ps minimum on every port, 800 ps maximum on the report and lookup inputs, 500 ps on APB and the acknowledge and on every output. The router gives the virtual clock one latency over both corners, and this top keeps the flow's figures, so its port paths are timed somewhat pessimistically. |
| Error logger: formal sizes | The proofs (`make formal-errlog`) run unit by unit at four entries, four sets and four ways, with a counter width of 8 and the reports taken bounded below saturation. The contracts between the units are each proved by another proof. Nothing is proved at the product sizes, where the same properties run as concurrent assertions bound into every top-level suite (`dv/tb/bgw_el_props.sv`). The log and the register file are not proved, a power-on reset after the first cycle is not covered, and candidate order and the delay before a pending entry is offered are not proved. |
| Error logger: gate level | `make gate-errlog` runs the reset check from X and one top-level test (`latency_figures`) on the synthesized and on the routed netlist. The modules `test_errlog_top`, `test_errlog_reset` and `test_errlog_review` were also run once on the synthesized netlist (`GATE_ERRLOG_MODULE`). The other suites were not run on a netlist. The log's register-file macros run on a behavioural model of this project's (`dv/tb/fakeregfile_64x64.sv`). |
| Error logger: coverage models | The Verilator coverage models leave out the invariants of `dv/tb/bgw_el_props.sv`, because Verilator misreads the local variable of the lookup property and fails it in almost every cycle. The simulator runs of every suite check them. The cover points of a replaced parked entry and of an untracked report not logged again are reached only by the random walks, the second twice, and the `TIME_HI` test of `errlog_cov` writes the time base inside the design to reach the carry into bit 32. |
| Error logger: limits not reached | The 32-bit limits of `UNTRACKED`, `STALE_ACKS` and `LOST_EVENTS`, and leak periods that need `LEAK_PERIOD_HI`, are not reached in simulation. `UNTRACKED` saturation is tested in the tracker's unit suite by presetting its register. |
| Error logger: one reading of the specification | The reference model and most top-level tests were written by one verifier from one reading of the specification, so a pass shows that the design agrees with that reading. A second verifier's suite (`make test-errlog_hunt`) found two cases the specification had not decided, a candidate arriving at a busy insert stage and a command result inside a warm reset, which the specification now decides as the design does. The tests keep off a leak tick at the warm reset's first edge, resets driven away from the falling clock edge and an APB transfer in flight when `por_ni` falls. |
| Error logger: interrupt of an untracked report | `IRQ_STATUS.UNTRACKED` is set one edge after the untracked report's update, because the tracker registers its pulse with the event. The specification states this exception to the rule that a bit is set at the edge of its cause. |
| Error logger: candidate behind a software command | A candidate that waits behind a software command in the insert stage is offered only after that command's result edge, so a second candidate that becomes pending meanwhile is seen by the insert stage only then, and a command written in between is taken first. Found by reading; no test places it. |
