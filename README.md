# Bangweulu-BISR

Bangweulu-BISR is a memory self-test and self-repair controller for the 136
SRAM macros of one last-level-cache slice: 128 data macros of 1,024 x 144 bits
and 8 tag and state macros of 2,048 x 72, each with 4 spare rows and 4 spare
I/Os. A programmable March engine tests eight macros at a time at one
operation per cycle, eight collection units and eight line-based redundancy
analyzers allocate the spares, and the repair unit delivers the repairs to the
macros' repair registers and to a 4,096-bit fuse store. Software reaches the
block over APB and an interrupt, and the tester over an IEEE 1149.1 TAP.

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
- APB4 slave with `PSLVERR` and an interrupt, and a TAP with IDCODE, BYPASS, a
  register-access instruction with a done bit and a status instruction.

The interface specification is `doc/interface.rst`, the microarchitecture is
`doc/design.rst` with one section per unit in `doc/design/`, and the review
findings with their covering tests are in `doc/design_review.rst`. Software
uses `sw/bgw_regs.h`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `bgw.f` (everything but the collars) and `bgw_collar.f` |
| `sw/` | `bgw_regs.h`, the register map |
| `doc/` | specification, microarchitecture, review findings |
| `dv/` | cocotb testbench, reference models (`dv/model/`), tests, test inputs (`dv/tests/cases/`), mutants (`dv/mutants/`) |
| `syn/` | timing constraints |
| `formal/` | formal proofs |
| `tools/` | everything specific to the synthesis tool, the router, the simulator and the equivalence checker, see `tools/README.rst` |

## Running

The test command, which `.ci/run` calls after installing the Python packages
of `dv/requirements.txt`, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on each shipped file list and
on collection and analysis at Rs = Cs = 2), `make test` (every cocotb suite
of `dv/suites.mk`, in parallel), `make elab` (the synthesis tool's check for
latches, loops and undriven or multiply driven nets) and `make mutants`.
`make synth` and `make formal` run outside CI.

## Measured results

Each figure below names the make target that measured it. All were measured
on the RTL of this revision.

The test suites give the figures below.

| Figure | Target | Result |
|---|---|---|
| Tests | `make test` | 167 passed, 1 failed (a listed known issue), 28 suites |
| March C- cycles, data group | `make test-slice_d1`, `test-slice_d3` | 10,247 at depth 1, 10,251 at depth 3 (10 x 1,024 + L) |
| March C- cycles, tag group | `make test-slice_d1`, `test-slice_d3` | 20,487 at depth 1, 20,491 at depth 3 (10 x 2,048 + L) |
| 14N and programmed algorithms | `make test-slice_d1`, `test-slice_d3` | CYCLES equal to ops + L on the data and the tag group |
| Normalized repair rate, 2,000 maps, seed 1 | `make test-analyze` | 100.000% (1277 of 1277) |
| Minimum spare count | `make test-analyze` | 100.00% of repaired maps |
| Unsound signatures | `make test-analyze` | 0 |
| Marker at collection to analysis result, worst of 2,000 maps | `make test-analyze` | 60 cycles |
| Last compare to repair applied, first DR-1 map | `make test-corner_d1`, `test-corner_d3` | 88 cycles at depths 1 and 3 (budget 160) |
| Both DR-1 maps | `make test-analyze` | optimal 8-spare repair, search finished |
| Mutants, 30 deliberate one-line test bugs in copies of the RTL | `make mutants` | 29 killed, 1 waived as equivalent (`dv/mutants/mutants.tsv`) |

Synthesis with the ASAP7 slow-corner RVT libraries at 600 MHz (1,667 ps) gives
the figures below. The slack is the synthesis tool's estimate with wires, clock
tree and port buffers. No layout was run.

| Design | Target | Cells | Registers | Slack |
|---|---|---|---|---|
| `bgw_top` | `make synth-top` | 461,578 | 66,848 | +4 ps |
| `bgw_regs` | `make synth-units` | 3,677 | 822 | +5 ps |
| `bgw_march` | `make synth-units` | 749 | 109 | +11 ps |
| `bgw_collect`, one of eight | `make synth-units` | 14,868 | 1,920 | +2 ps |
| `bgw_analyze`, one of eight | `make synth-units` | 39,989 | 6,219 | +7 ps |
| `bgw_repair` with the image RAM macro | `make synth-units` | 4,454 | 926 | +2 ps |
| `bgw_tap` | `make synth-units` | 806 | 259 | +105 ps |
| `bgw_collar`, data, depth 3 | `make synth-collar` | 3,243 | 555 | +20 ps |
| `bgw_collar`, tag, depth 3 | `make synth-collar` | 1,998 | 499 | +4 ps |

The synthesis tool spends spare time on area, so a small positive slack means
the clock is met, not that the path is nearly too long. The worst paths of
`bgw_top` by the estimate are the table below.

| Slack | Path |
|---|---|
| +3.7 ps | collection lookup stage, bank select and compare to the I/O count tree (`u_collect.lookup_row_q` to `b_io_count_q`) |
| +8.3 ps | analyzer node unit to the shared best solution (`u_node.stage_q` to `best_q`) |
| +9.4 ps | collection decide stage to the child entries (`open_read_q` to `child_io_q`) |
| +10.4 ps | APB `penable_i` to `pslverr_o` |
| +29.9 ps | APB `paddr_i` to `prdata_o` |

The formal proofs give the results below (`make formal`, outside CI).

| Proof | Result |
|---|---|
| March order at 64 words: every element visits every address exactly once in the programmed order | proved, k-induction |
| Analyzer soundness at Rs = Cs = 2 | proved, k-induction |
| Collection and the whole slot at Rs = Cs = 2 | not decided, see the known issues |

## Known issues

Each open point is listed with its reason. Work on them is not yet done.

| Issue | Reason and state |
|---|---|
| `abort_before_last_op` fails (`make test-review_d3`) | A group prepared but not started when ABORT is taken issues two writes before its abort marker, where the specification allows one. The group's outcome is correctly ABORTED. The test stays in and is listed in `dv/known_failures.txt`. |
| Formal proof of collection and of the whole slot not decided | The collection proof needs an invariant that ties the forwarding registers to the bank contents; without it k-induction fails from unreachable states and the bounded run times out before one full analysis. `make formal` therefore fails. The March order and the analyzer's soundness are proved. |
| Thin timing margin, no layout | `bgw_top` meets 1,667 ps by the synthesis estimate with 4 ps to spare after two rounds of restructuring (it missed by 309 ps, then 68 ps). The same netlist timed with ideal clocks and fan-out wires before repair shows -404 ps in collection's decide stage, so the routed figure is not known. `make pnr`, equivalence checks and gate-level simulation are not built. |
| Simulation speed | The full slice simulates about 500 to 2,000 core cycles a second, so `make test` takes about 22 minutes on 8 cores, and `make ci` about half an hour, above the 10-minute aim. |
| Coverage not measured | The `coverage` target (line and branch coverage under Verilator) is not built. |
| Mutant waiver | M26 of `dv/mutants/mutants.tsv` is waived as equivalent by reasoning; it has not been proved with an equivalence tool. |
| Analyzer cap path never exercised | No map reaches the search cap, so a result with `finished = 0` has never been produced in simulation. An assertion checks that the cap is never hit. |
| Absorption seen only in the models | Freed child entries are not visible at the ports on any repairable map; the top-level test checks the outcome, spare count and coverage, and the unit smoke tests check the entries. |
| DR-6 order | A run takes groups in ascending order, so the back-to-back test runs data group 15 then the tag group; a tag-then-data pair cannot occur within one run. |
| SR-3 window | The reset-during-sampling window of the TAP crossing is shorter than a cycle and is not reached in zero-delay simulation; the fix is structural (no reset on the payload and result registers). |
| Abort during fuse commands | An ABORT during FUSE_LOAD or FUSE_PROGRAM takes effect when the command ends, because the repair unit has no abort input. The specification states this. |
| Harness fault table | A macro model holds 8 faults; tests with larger maps rewrite the table during the session at times the model checks. |
| No boundary scan | The TAP has no boundary-scan register; EXTEST and SAMPLE select BYPASS. |
| Collar functional port | The harness ties the functional port idle, so the hold window is checked only by the collar unit tests. |
