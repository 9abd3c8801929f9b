# Passau-LBIST and the Passau scan network

This repository holds two blocks, each usable alone. Passau-LBIST is described first. It is at
release 1.2, which repairs four faults of release 1.1 and lays the block out again: a TEST_MODE
clear that met a START's check could hang the block, a clear of IRQ_STATUS.INTERVAL in the first
cycle in which it reads 1 lost the event, a request assertion fired on legal traffic of the two
ports, and the SDC timed the clock-gate enables and the TDO paths with weaker budgets than it
stated. The Passau scan network, its first companion block, has its own section at the end, with
its own results and known issues.

Passau-LBIST is an at-speed logic BIST and scan-compression subsystem for one logic partition of a
GDDR7 memory controller. It loads 256 scan chains from a 64-bit ring generator through a phase
shifter, applies one launch and capture per pattern on the 320 MHz functional clock, and folds the
unloaded responses through an X-masked XOR compactor into a 64-bit MISR, with one signature per
interval. A tester can top up the generator through eight channels. Software reaches the block
through APB4 and through a test data register on the chip's TAP.

```
   APB4 ---------+                                   +------ TAP test data register (TCK)
                 v                                   v
          +-------------+  staged / active configuration, checkpoints, status
          |  registers  |<-------------------------------------------------+
          +-------------+                                                  |
              | start, abort, apply, test mode                             |
              v                                                            |
          +-------------+  commands, one of lookahead  +------------------+|
          |  sequencer  |----------------------------->| clock controller |+--> gate enables,
          +-------------+<-----------------------------+------------------+     scan enable,
              |                 strobes, capture start          |               hold update
              v                                                 v              (per domain)
 channels -> [ring generator + injectors] -> [phase shifter] -> 256 chain scan-ins
 256 chain scan-outs -> [input reg, mask] -> [XOR 256 to 16] -> MISR -> signatures, pass/fail
                                                            \-> channel scan-out
```

The enhanced-scan cells (mux-D scan flop with hold latch, register wrapper, distribution
pipelines) and the clock-gate wrapper ship with the block and are instantiated by the partition.
The documents under `doc/` are the Passau-LBIST interface specification (everything seen at the
ports and registers), the Passau-LBIST design note and the Passau-LBIST design review. Software
sees the block through the C register header under `sw/`.

## Features

* APB4 register file with staged and active configuration, START, ABORT and APPLY at the next
  pattern boundary, a configuration lock while a check runs or an APPLY is pending, error codes,
  interrupts, coherent 64-bit reads of the signature, live MISR and run cycle counter, a 32-entry
  checkpoint table and a capability register.
* Test data register on TCK (40 MHz) with a four-phase clock crossing, request tags, busy and
  no-op polling, sticky overrun and clock-side-reset flags, and its own holding registers.
* Launch-on-capture, launch-on-shift and enhanced-scan timelines on `i_clk` with divider 1 to 8,
  per-domain capture spacing 1 to 4, staggered capture slots that keep the edges of different
  domains at least the larger spacing apart, scan-enable and hold-update settle windows of 0 to 7,
  pipeline compensation for the distribution pipelines, the commit-point abort, and sequenced
  test-mode entry and exit.
* Ring generator of 64 flops with five short feedback connections, characteristic polynomial
  x^64 + x^58 + x^57 + x^56 + x^51 + x^50 + x^49 + x^43 + 1 (primitive), longest feedback span 7
  flops, eight channel injectors on flops without a feedback XOR, and a phase shifter of three taps
  per chain.
* Top-up through eight channels with a 64-bit channel seed per load, per-pattern masks loaded
  through the channels and double-buffered, static masks, and channel scan-out in two beats.
  The channel inputs are registered at the block edge, and every beat is used from there.
* Compactor of 256 chains into 16 outputs with distinct weight-3 columns, a 64-bit MISR, interval
  signatures (a short last interval is closed by the final unload), checkpoint compare with the
  first failing interval and a failure count.
* Build options `HOLD_LATCH_EN`, `DECOMP_EN` and `MASK_EN`, all on by default. A build without
  an option refuses the modes that need it with the option's own error code, and every mode and
  option is accepted in the full build.
* Enhanced-scan cells (mux-D scan flop with hold latch, scan register, distribution pipeline) and
  wrappers for the synchronizer, reset synchronizer, clock gate and RAM.

The RTL is about 5,700 lines of SystemVerilog in 24 files under `rtl/`, of which the constant
table package (565 lines) is generated by `scripts/gen_tables.py` (file lists `rtl/pl_lbist.f` for
the block and `rtl/pl_lbist_cells.f` for the partition side). The clock controller is split into
its gate engine, lead engine and control, and the register unit into the register file, the TDR
arbitration and the checkpoint table. The testbench under `dv/` holds the transaction-level
reference model, a class-based constrained-random testbench with an IEEE 1149.1 TAP controller
model, the demonstrator partition (a GDDR7 bank-timer and command-arbiter slice of 4,000 scan
cells on 16 chains) with its kyupy oracle, unit tests, formal harnesses, the test-off equivalence
setup, the gate-level testbenches and the mutant table.

## How to run

The checks need Verilator 5.052, slang, Yosys with `read_slang`, Verible, ccache, z3 and Python 3
with `venv`. The scan network's targets are described in its own section. `make formal` and `make equiv` need SymbiYosys and eqy, and the layout and gate-level
targets need the OpenROAD flow (`FLOW_HOME`) and Icarus Verilog. `make venv` builds a
project-local Python environment with the pinned packages of `dv/requirements.txt` (galois and
kyupy among them).

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on all eight builds of the block, the two pipeline builds and the cells, and the Verible format check; a line per job in `build/results/lint.txt` |
| `make elab` | Yosys reads every build of the block, the two pipeline builds included, and fails on any latch, combinational loop, undriven or multiply driven net; the cells keep exactly their intended latches; a line per build in `build/results/elab.txt` |
| `make test` | unit tests, the encoding and transition-fault measurements, the whole top-level suite on the default build, whose testbench also collects coverage, and a selection on each other build (listed with its reasons in `dv/tests.mk`), ending with a pass and fail count; `FULL=1` runs the first seed of every test on every build |
| `make unit-NAME` | one unit test (`dv/unit/NAME`) |
| `make top-NAME.SEED` | one top-level test on the default build 111 |
| `make top-BUILD-NAME.SEED` | one top-level test on another build; BUILD is three digits, `HOLD_LATCH_EN` `DECOMP_EN` `MASK_EN` (for example `make top-010-chan_refused.1`), or `111_p14` and `111_p41` for the default build with `SE_PIPE_STAGES` and `HU_PIPE_STAGES` at 1 and 4 or 4 and 1 |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points, over the unit tests and 21 top-level tests of the default build (`COV_JOBS` jobs, a line per check and test in `build/results/coverage.txt`); a top-level run is taken from `make test` when it passed on the current testbench, and run again otherwise |
| `make formal` | the SymbiYosys proofs and bounded checks, `FORMAL_JOBS` at a time, a line per task in `build/results/formal.txt`; `make formal-planted` checks that each planted bug of `dv/formal/planted.txt` fails its task |
| `make mutants MUTANT_UNITS="..."` | the one-line RTL faults of the listed units, each applied to a copy; a line per row in `build/results/mutants.txt` (killed, proved equivalent by eqy with the row's setup in `dv/mutants/equiv/`, or survived with its waiver, passes; at most two rows may be waived) |
| `make ci` | every CI target of both blocks: formal and the scan network's formal beside the others, which run one after the other on `TEST_JOBS` cores, then `make ci-summary` |
| `make ci-summary` | the closing `N passed, N failed` over the results files of the CI targets; a missing results file counts as a failure |
| `make encode` | the top-up encoding measurement alone |
| `make tfcov` | transition-fault coverage of the demonstrator over the whole fault list, ES against LOC |
| `make equiv` | eqy proof that the wrapped demonstrator partition with test mode off is the functional design |
| `make synth` | synthesis and slow-corner timing with the OpenROAD flow on ASAP7, and the per-unit figures |
| `make pnr` | the whole block through the OpenROAD flow to a routed layout, then `make pnr-report` |
| `make pnr-report` | the sign-off checks of a finished layout: no router violation in the router's metrics, no open net in the extracted parasitics, no negative setup or hold slack at WC and BC, no constraint problem |
| `make gls-reset` | the synthesized netlist in Icarus from unknown state: every control output known after reset |
| `make gls-top` | one top-level test (`GLS_TEST`, default `loc_smoke.1`) on the synthesized netlist |

`syn/` holds the flow configuration, the SDC and `syn/signoff.tcl`, which both `make synth` and
`make pnr-report` run inside the flow's OpenROAD. It fails when a figure cannot be read.

The test command of the continuous integration (`.ci/run`, after it has installed the packages
and built the Python environment) is:

```
make ci TEST_JOBS=$(nproc) FORMAL_JOBS=4
```

It runs lint, elab, test, coverage and mutants of Passau-LBIST and then psn-lint, psn-elab,
psn-test and psn-mutants of the scan network one after the other on every core, with formal and
psn-formal beside them, and ends with one `N passed, N failed` line over all their results files
(`.ci/run` caps `FORMAL_JOBS` at the number of cores). The exit status is not zero if any check
failed that `dv/known_failures.txt` does not list. `make equiv`, `make synth`, `make pnr` and the
gate-level targets run outside CI, because each needs the OpenROAD flow or takes long.

## Measured results

Every figure names the make target that measured it and the tree it was measured on. The release
tree is the tree of this README, unless a row names an earlier commit or release. Release 1.2
changed the sequencer, the clock controller's test-mode control and the register unit. The
pattern source, the compactor, the cells and the demonstrator are those of release 1.0, so its
encoding, transition-fault and equivalence rows still describe them. The targets of the
requirements are given as written there.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| lint of the eight builds, the two pipeline builds and the cells | clean | 17 of 17 jobs clean, every waiver commented | `make lint` |
| latches, loops, undriven and multiply driven nets | none unintended | none, in all ten builds | `make elab` |
| unit and top-level tests | all pass | 180 passed, 0 failed: 11 unit tests, the encoding and transition-fault measurements, and 167 top-level tests (66 on the default build 111, 10 to 14 on each of the other seven builds, 9 on each pipeline build), in the CI run below | `make test` |
| mutants | every one killed, at most 2 waived | 28 of the 30 rows killed, and M014 and M028 proved equivalent by eqy within the same run; none waived | `make mutants` |
| top-up encoding, cubes of up to 600 care bits | at least 98% | 100% of 160 cubes (40 each at 100, 300, 450 and 600 care bits) | `make encode` |
| top-up encoding, larger sample, earlier release | at least 98% | 100% of 800 cubes (200 each at the same sizes) | `make encode ENCODE_ARGS="--cubes-per-size 200"` |
| transition-fault coverage, 16,384 ES patterns, earlier release | at least 80% | 81.95% of all 121,576 faults (85.56% without the 5,136 faults on tied lines) | `make tfcov` |
| transition-fault coverage, 16,384 LOC patterns, earlier release | at least 10 points below ES | 59.21% (61.82% without tied lines), 22.74 points below ES | `make tfcov` |
| transition-fault coverage, sample of 10,000 faults | as above | ES 82.04% +-0.75, LOC 59.20% +-0.96 (95% intervals), 22.84 points apart | `make test` |
| per-pattern overhead | at most 12 cycles | every configuration above 12 is refused; 12 runs and matches the model in each mode | `make top-corner_overhead.1` |
| line and branch coverage of `rtl/` | 90% | 255 of 255 line points (100%), 465 of 472 branch points (98.5%), 8 exclusions each with its reason | `make coverage` |
| cover points of the test plan | all hit | 59 of 59 | `make coverage` |
| test-off equivalence of the demonstrator partition, on commit 4b32548, whose cells and demonstrator are those of this release | proved | proved, 703 of 703 partitions, default build, in 107 minutes on two jobs on a shared machine | `make equiv` |
| compactor detection at 16 chains, hold-latch opacity | proved | proved by k-induction | `make formal` |
| pulse-count, spacing and settle rules, every accepted window, D = 1 to 8, L = 5 to 256, any pattern count | proved | proved by k-induction at depth 3 in LOC, LOS and ES, with about 45 invariants on the engines' state, each proved itself | `make formal` |
| pulse-count, spacing and settle rules, two patterns and the final unload, second check | | bounded, D = 1 and 2, L = 5, one preset window per mode, depth 72, 69 and 92 (LOC, LOS, ES) | `make formal` |
| formal tasks | all pass | 17 passed, 0 failed | `make formal` |
| worst setup slack at 320 MHz, ASAP7 slow corner, before placement | no negative slack | +1,191.8 ps (ideal clocks), 0 constraint problems | `make synth` |
| cells and area of the default build | | 36,336 cells and 5,027.9 um2 after synthesis | `make synth` |
| control outputs after reset, routed netlist from X | all known | 201 checks of 22 control outputs, all known, and no unknown data output bit, on the routed netlist of the layout below | `make gls-reset GLS_NETLIST=<layout>/6_final.v` |
| top-level tests on the routed netlist | pass | `loc_smoke.1` (18,747 checks), the ES test `r9_es.1` (183,910 checks), the test-mode case `tm_start_clear.1` (1,332 checks) and the interrupt case `irq_interval_clear.1` (12,833 checks) passed, 0 errors, on the routed netlist of the layout below | `make gls-top GLS_NETLIST=<layout>/6_final.v GLS_TEST=...` |
| routed layout of the release RTL and constraints | every net routed, 0 DRC, no negative slack at WC and BC, no unconstrained port | every net routed (0 open nets in the extracted parasitics), 0 router violations, no constraint problem; setup +840.6 ps at WC and +1,902.8 ps at BC; hold +59.6 ps at WC and +31.2 ps at BC; 4 hold buffers at the clock tree step and none at global route | `make pnr`, `make pnr-report` |
| layout size, same run | | 33,984 cells, 4,973.9 um2 in a 16,545.2 um2 core (30.1%) | `make pnr-report` |
| worst setup slack per unit in the routed layout, WC | | clock controller +840.6 ps, registers +1,183.3 ps, sequencer +1,861.1 ps, mask unit +1,928.1 ps, pattern source +1,939.2 ps, compactor +2,340.3 ps, output ports +1,456.5 ps | `make pnr-report` |
| CPU time of Passau-LBIST's part of the CI run, without formal, on the tree of release 1.1 (before the 18 top-level runs that release 1.2 adds) | at most 120 core-minutes | 104.8 core-minutes: lint 0.4, elab 0.4, test 86.8 (35.3 of it the ten testbench builds), coverage 0.1, mutants 17.1; each target alone on an empty build folder and an empty compiler cache, two jobs, on a shared 8-core machine; the mutant figure was taken before the two equivalence proofs joined the mutant run, which add about 4.5 core-minutes | `make lint`, `make elab`, `make test`, `make coverage`, `make mutants` |
| CI run of both blocks, on this tree's code (commit 6768dea, whose later changes touch this README only) | about 30 minutes | 34.7 minutes on 8 cores and 192.2 core-minutes (user and system time of the whole run, Python environment included), from a clean clone with an empty home folder, so with an empty compiler cache, with no other job on the machine; Passau-LBIST's targets ended after 4 s (lint), 8 s (elab), 18.9 min (test), 19.0 min (coverage) and 23.1 min (mutants), the scan network's after 23.2, 23.9, 29.6 and 34.4 min, formal and psn-formal beside them after 9.6 and 13.2 min; 696 passed, 0 failed; over the aim (see Known issues) | `.ci/run` |

The coverage figures come from the eleven unit tests and these top-level tests of the default
build: `tdr_resets.1`, `tdr_resets.2`, `chan_masks.1`, `chan_masks.2`, `tdr_coherent.1`,
`corner_reset_capture.1`, `corner_tm_exit.1`, `loc_random.3`, `busy_requests.1`, `chan_topup.2`,
`mask_none.1`, `r1_apply_x.1`, `reset_traffic.1`, `corner_overhead.1`, `corner_overhead.2`,
`errors.1`, `corner_abort_sweep.1`, `corner_abort_sweep.2`, `tdr_overrun.1`, `chan_topup_cube.1`
and `mode_random.1`. They were chosen from a coverage run of the whole default-build list, and
with the unit tests they reach every line and branch point that the whole list reaches.
Verilator counts one line point per statement block. The default build's testbench carries the
coverage instrumentation and the cover points, and `make coverage` takes its top-level runs from
`make test`. The instrumentation slows that build's simulation by about 2.4 times.

Per unit, from `make synth` of the release RTL at the slow corner before placement:

| unit | cells | area (um2) | worst setup slack (ps) |
| --- | --- | --- | --- |
| registers, TDR arbitration, checkpoint table and test data register | 21,834 | 2,997.1 | 1926.2 |
| clock controller (gate engine, lead engine, control) | 4,777 | 585.8 | 1191.8 |
| pattern source | 2,524 | 390.0 | 2453.1 |
| sequencer with the configuration check | 2,471 | 349.7 | 2053.8 |
| mask unit | 2,374 | 360.0 | 2602.7 |
| compactor | 2,207 | 330.6 | 2422.2 |
| reset synchronizer and top | 149 | 14.6 | 2995.8 |
| output ports | | | 1900.2 |

The layout was run from the release configuration and SDC on the release RTL. The SDC gives the
port delays of the neighbouring flops against the clock as it arrives at one leaf flop of the
block (`-reference_pin`), so the neighbours' insertion delay follows the corner being timed (about
250 ps at WC and 140 ps at BC, as the block's own tree). Two groups are timed differently. The
clock-gate enables go to the latch at each domain's root, which closes on the root edge, so they
are timed against the ideal clock. TDO changes on the falling TCK edge, so `o_tdo` and `i_tdi` are
timed against it as half-period paths. The clock tree step added four hold buffers and the global
route step none. Detailed routing started from 9,000 violations after its first pass and reached
0 after its seventh, in 65 minutes on six threads with a peak of 13.5 GB, and the whole flow took
101 minutes.

To show that the tests fail when the block is wrong, bugs were planted on purpose, each in its own
copy of the tree, and the named check was run on each copy. These are deliberate test bugs, never
part of the product.

| planted bug | check | what caught it |
| --- | --- | --- |
| MISR without its feedback taps (wrong signature) | `make top-loc_smoke.1` | scoreboard: both interval signatures, the pass and fail outputs, and SIG |
| capture pulse one cycle late (wrong pulse cycle) | `make top-loc_smoke.1` | the clock controller's own assertion, and with RTL assertions compiled out, the scoreboard (gate enables per cycle, chain scan-outs, signatures) and the cell checkers |
| run cycle counter starting one high (wrong run cycle count) | `make top-loc_smoke.1` | scoreboard: CYCLES in mid-run and at the end |
| a demonstrator gate changed on the gate side (`&&` to `\|\|`) | `make equiv` | 16 of 703 partitions fail with a counterexample |
| hold update or one gate enable tied to 0 in the equivalence wrapper | `make equiv` | the setup stops at its check that no latch or gated clock is left |
| reset never asserted in the gate-level testbench | `make gls-reset` | all 201 checks fail |
| always-open hold latch, wrong chain wiring, one-flop synchronizer, shift that takes D | `make unit-cells` | the assertion of each cell or wrapper |
| scan cell capturing the inverted D | `make unit-cells`, `make top-loc_smoke.1` | the testbench's capture check of every cell, bound into each scan register (`pl_tb_scan_capture`) |
| the pattern source's D = 2 bypass of the channel input register removed, or the seed taken from the wrong register | `make unit-prpg` | the unit test's stimulus checks against its independent generator model |
| compactor columns made equal, masking dropped, hold latch left open, capture one cycle late, a gate epoch that never toggles (seen only in a second pattern) | `make formal-planted` | each fails its proof or bounded check |
| one extracted net of a finished layout (the flow's example design) cut open in a copy of its parasitics | `make pnr-report` | the open-net count of the sign-off script |

## Known issues

Each line is a missed or unmeasured target, a failing test or a weakness, with its reason.

* The layout meets its targets on the release RTL, but its hold margin at BC is 31.2 ps. The
  neighbours' insertion delay is modelled as equal to the block's own at each corner (see the
  SDC), so a partition whose tree is much shorter or longer than the block's eats that margin.
* The demonstrator oracle of a top-level run answers its calls from one server process per test.
  If the server cannot start, each call falls back to its own Python process and says so in the
  run's log, which is correct but slower. Calls from outside the make rules (`make unit-demo`,
  the transition-fault script, `make gls-top`, a direct run of the testbench) start Python for
  every call.
* The CI run of both blocks took 34.7 minutes on 8 cores from an empty compiler cache, against an
  aim of half an hour. Passau-LBIST's targets end after 23.1 minutes, and the scan network's part
  (see its known issues) takes the rest.
* A run that uses the channels must be started through APB, because a START through the test data
  register is served in one of two cycles that the tester cannot see before the first seed beat.
  The block does not refuse such a START (interface specification, Channels).
* The pulse-count, spacing and settle rules of the clock controller are proved for pipelines of
  two stages with the hold latch built, a configuration constant for the run and one reset before
  it. Builds without the hold latch, the pipeline builds 111_p14 and 111_p41, an APPLY at a
  pattern boundary and a reset or test-mode exit during a run are checked in simulation only. The
  invariants name the engines' internal registers, so renaming or re-timing them breaks the proof
  even where the RTL stays correct.
* Seven branch points of the clock controller are missed in `make coverage`. Four are `if`
  branches that end in a `return`, which Verilator 5.052 does not count even when taken. The other
  three are a first pulse exactly LEAD + 4 cycles into the run, which no coverage run reaches. The
  pipeline builds at four stages may reach it, but they are not instrumented.
* Coverage is measured on the default build over the unit tests and 21 of its top-level tests.
  The cover points follow the configuration written over APB, so runs started through the TDR or
  changed by an APPLY add nothing to the configuration cover points. Five cover points are hit by
  one test each (`mode_random.1`, `corner_abort_sweep.1`, `mask_none.1`, `chan_topup_cube.1`,
  `tdr_coherent.1`), so a change of random stream in one test can lose them, as it lost the
  one-domain set 0010 once.
* The test-off equivalence (`make equiv`, outside CI because it takes one to two hours)
  is proved for the default build only. It assumes the clock-gate latches and the
  distribution pipelines hold their functional values, which they reach after reset. eqy's `sat`
  strategy reported a planted bug as proved, so the setup uses the `sby` strategy only.
* `pl_lbist_regs` still holds about 620 lines of logic after the checkpoint table access and the
  TDR arbitration moved out, a little above the house limit of about 600.
* Without the mask unit `corner_abort_sweep` leaves the demonstrator's responses unknown, so its
  signatures, the live MISR and SIG are not checked there. `r1_apply_x` runs only in the builds
  with the mask unit.
* The builds other than 111 run a selection of the top-level tests (listed with reasons in
  `dv/tests.mk`). The TDR tests, resets under traffic and the new channel abort tests run on the
  default build only. `make test FULL=1` runs the first seed of every test on every build.
* A check result and CFG_LOCKED meet in one cycle only when an APPLY refused by its check is
  followed three cycles later by a new APPLY and one cycle after that by a staged write. APB
  cannot place two transfers in consecutive cycles and `top-errors_meet` does not place one of
  them through the TDR, so that row of Requests that meet is checked only where the two are apart.
* Overrun at nominal clocks is reached in `top-tdr_short_scans` only by a scan of no bit straight
  after a one-bit write. Chained one-bit scans whose words come from the captured response become
  no-op words and are never dropped.
* `tdr_hold_reset` cannot tell a kept CYCLES_HI from a cleared one, because the run cycle counter
  never reaches 2^32 in a short run.
* An `i_clk` reset that overlaps `i_trst_n` may go unreported.
* A signature whose last strobe came before an abort can appear after ABORTED is set (interface
  specification, Commit point and abort).
* The unit-test predictors of the clock controller, the sequencer and the register unit were
  written by the designers of those units. The top-level tests and the reference model are
  independent of the RTL. `unit-regs` bounds the cycle of a TDR access to a window instead of
  predicting it, and `unit-tdr` checks the exact timing.
* The top-up stream files use L of 64 or less, so in `top-chan_topup_cube` every chain is masked
  and only the stimulus side (care bits, slices, beat kinds) is checked there. `top-chan_abort`
  also masks every chain and checks timing, beat kinds and slices only.
* The START check's hold of test mode is checked in simulation only. The clock controller's proofs
  keep test mode on for the whole run, so the new exit condition never acts in them.
* The test-mode tests place every TDR write in an exact cycle by an APB access that pins the serve
  cycle, so a TDR write served in the earlier of its two possible cycles is not covered there, and
  a TDR clear in run cycle 1 is not placed (APB covers it). Rapid toggles of the request within one
  switch sequence are not covered. `tm_clear_set` and `tm_run_end` run on the default build and the
  pipeline builds only.
* The test-mode, interrupt and two-port request tests mask every chain, or leave chains unmasked
  with unknown responses, so their signatures are not checked. A W1C cannot meet the CFG_LOCKED
  event, because a staged write and an IRQ_STATUS write are never served in one cycle. For
  START_BUSY and APPLY_PENDING the TDR clear in the event cycle cannot be pinned, so
  `irq_clear_meet` predicts both possible serve cycles and keeps the one that fits.
* The random phase of `unit-regs` keeps the TCK side in reset, so CTRL writes of the two ports in
  consecutive cycles are checked in its directed cases only, and the random runs of `unit-seq`
  never clear test mode during a START check.
* The demonstrator confines its X sources to chains 14 and 15 by design. This is shown in
  simulation, and `make tfcov` checks that no X source reaches an observed flop in one capture,
  but it is not proved.

## Passau scan network

The Passau scan network is the first companion block of Passau-LBIST and is usable alone. It
carries compressed scan patterns and memory repair data in packets over one narrow bus that runs
as a ring through the partitions of the memory controller, on one 400 MHz clock. A host at the
ring's head admits frames from tester pins, a stream port, an APB frame FIFO or its own repair
controller, and routes every returned word back to the source that sent it. Scan nodes shift,
capture and compare the scan chains of their cores, and repair nodes shift the repair chains of
the memories. It lives in `psn/` with its own file list (`psn/rtl/psn.f`), and shares only the
primitive wrappers of `rtl/wrap`.

```
  tester pins --+                                          +-- APB4
  stream -------+--> [ host: admission, gaps, credits ] <--+
                |      |  route FIFO, returns, ENUM      |   [ repair controller ] <-- fuses
                |      v                                  |
                |   o_ring --> [scan node] -> [stage] -> [scan node] -> ... -> [repair node] -+
                |                  |                          |                    |         |
                +---- i_ring <-----|--------------------------|--------------------|---------+
                                core chains,             core chains,         repair chain
                            test clock cell           test clock cell
```

The documents under `psn/doc/` are the Passau scan network interface specification (every cycle
seen at the ports and registers), the Passau scan network design note and the Passau scan network
design review. Three tops ship: `psn_host_top`, `psn_scan_node` and `psn_repair_node`, with the
bus stage `psn_bus_stage` and the test clock cell `psn_test_clock_cell`. The reference ring
`psn_ring` (the host, four scan nodes with `N_CH` of 8, 8, 1 and 16, two repair nodes and a bus
stage after each node) is the design under the ring tests and an integration example.

### Features

* Frames ENUM, WRITE, READ, LOAD, CAPTURE and RESET with an even-parity header, 64 bits for LOAD
  so that P travels with it; every frame's length follows from its header, and a LOAD of K
  packets of P bits takes exactly its header plus ceil(K·P/W) words.
* Bus of W = 16 or 32 data bits with `vld` and `sof`; each node or stage adds exactly one cycle,
  and a node changes only its slice, the ENUM count and the answer slot of a READ to it.
* Scan node (`N_CH` 1 to 16): one shift pulse per packet, scan enable with settle, capture by a
  single pulse or by request and acknowledge with the core's clock controller (timeout, quiet
  acknowledge wait, busy error), compare with care bits and a late compare, unload mode with its
  least P of 3W - 1, sticky fail, saturating fail count, first failing load and packet, and the
  node errors of the specification.
* Test clock cell: each clock gated in its own domain, then a glitch-free mux with a four-phase
  hand-over, and an assertion that no phase of the core clock is short.
* Host: registered tester pins, stream in and stream return with `tready`, APB4 registers with TX
  and RX frame FIFOs, source changes at frame ends, gaps for CAPTURE and RESET, exact in-flight
  counts per return buffer, flush after a reset, ENUM result with node count and ring latency.
* Memory repair (build option `REPAIR_EN`): fuse reader with timeout, image checks (magic,
  count, CRC-32, order, duplicates, range), identity check of every mapped repair node, paced
  addressed loads with update and a read-back of each repair node's `CTRL` that catches a node
  reset during its chain's load, readback with recirculation into a 256-word buffer in the fuse
  format, soft repair from the buffer, refusal of every command that cannot run, error codes and
  interrupts. The repair map is a constant
  table generated by `psn/scripts/gen_repair_map.py` from `psn/maps/reference_ring.map`.

The RTL is about 6,800 lines of SystemVerilog in 21 files under `psn/rtl/`, of which the repair
map package (49 lines) is generated. The testbenches, the reference models, the proofs and the
mutant table are under `psn/dv/`, and the synthesis setup under `psn/syn/`.

### How to run

| command | what it does |
| --- | --- |
| `make psn-lint` | Verilator `-Wall` and slang on the reference ring in its four builds (W = 16 or 32, `REPAIR_EN` on or off), on each top alone (the scan node at `N_CH` 1, 8 and 16) and the Verible format check |
| `make psn-elab` | Yosys reads the reference ring in each build, and once with 57 extra nodes, and fails on any unintended latch, loop, undriven or multiply driven net |
| `make psn-test` | the unit tests (`psn/dv/unit`), the ring tests of `psn/dv/tb/tests.mk` and the repair tests of `psn/dv/rtb/tests.mk` on every build, with a closing count |
| `make psn-unit-NAME` | one unit test |
| `make psn-top-BUILD-NAME.SEED` | one ring test, BUILD being `w16r1`, `w16r0`, `w32r1` or `w32r0` |
| `make psn-rtop-BUILD-NAME.SEED` | one repair test |
| `make psn-formal` | the SymbiYosys tasks of `psn/dv/formal/tasks.list` |
| `make psn-mutants` | the 30 one-line faults of `psn/dv/mutants/mutants.tsv`, each on a copy, against its unit test |
| `make psn-synth` | flow synthesis and slow-corner timing of `psn_host_top` and `psn_scan_node` at 400 MHz |

The ring testbench is class-based SystemVerilog with a frame-level reference model that predicts
every returned word, every pulse and every scan-enable change to the cycle, core models with X
sources hidden by care bits, drivers for the pins, the stream and APB, and a pattern builder. The
repair testbench has memory models with repair latches, a fuse array model with random latency,
and its own model of the repair controller, which predicts every fuse request, every word the
controller sends and every status change of a run to the cycle, from the run's command or the
end of the first flush after reset. Both were written from the interface specification alone.

### Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| lint of the four ring builds and the tops alone | clean | 12 of 12 jobs clean | `make psn-lint` |
| latches, loops, undriven and multiply driven nets | none unintended | none in the four builds and the 63-node ring; the test clock cell keeps exactly its two gate latches | `make psn-elab` |
| formal tasks | all pass | 18 of 18, each at W = 16 and at W = 32: slice transparency, ENUM rule and one pulse per packet (at `N_CH` 8 and 16), the settle rule and the host's no-overflow rule (`MAX_RING_LATENCY` = 12) proved by k-induction, three reach tasks and two cover tasks | `make psn-formal` |
| worst setup slack of `psn_scan_node` (W = 16, `N_CH` 8) at 400 MHz, slow corner, before placement | no negative slack | +385.8 ps, 8,085 cells, 1,007.3 um2 | `make psn-synth-psn_scan_node` |
| worst setup slack of `psn_host_top` (W = 16, `REPAIR_EN` on) at 400 MHz, slow corner, before placement | no negative slack | +1,016.5 ps, 140,297 cells, 18,008.8 um2, of which the repair controller is 105,421 cells | `make psn-synth-psn_host_top` |
| mutants | every one killed, at most 2 waived | 23 of 30 killed, 6 proved equivalent by eqy within the same run (M002, M006, M007, M019, M028, M030), 1 waived as equivalent by reasoning (M003, see Known issues) | `make psn-mutants` |
| unit, ring and repair tests | all pass | 343 passed, 0 failed: 6 unit tests (the repair controller's at W = 16 and 32, the test clock cell's with the cell at a time unit of 1 ps and of 1 ns), 118 ring tests and 219 repair tests (three seeds each) over the four builds and the wide-map variant | `make psn-test` |
| power-on repair of the reference map | exactly the model's cycle count | every power-on, command, readback and soft repair run of the repair tests ends in the model's cycle, from its command or the end of the first flush; a corrupted image loads no chain | `make psn-test` |
| CPU time of the scan network's part of the CI run | at most 30 core-minutes | 63.6 core-minutes before the W = 32 proofs, the controller's W = 32 unit test and the new repair tests joined it: lint 0.2, elab 3.9, test 27.7, mutants 27.5, formal 4.3; each target alone on an empty build folder and an empty compiler cache, two jobs, on a shared 8-core machine; missed (see Known issues) | `make psn-lint`, `make psn-elab`, `make psn-test`, `make psn-mutants`, `make psn-formal` |

### Known issues

* The scan network's part of the CI run takes 63.6 core-minutes against the 30 planned, measured
  before this tree added the W = 32 formal tasks (about 4 core-minutes), the repair controller's
  unit test at W = 32 (about 7) and the new repair tests. Most of it is C++ compilation: four ring
  and five repair testbench builds, and the repair controller's unit test, whose functions with
  4,096-bit arguments Verilator inlines into one 59,000-line block (216 s of one 438 s build).
  Each mutant rebuilds its unit test, and a mutation changes the precompiled header that every
  file includes, so the compiler cache saves little. Passing those vectors by reference and one
  combined testbench per build are the next savings.
* Mutant M003 (a FIFO bypass flag's reset value) is waived as equivalent by reasoning: a clear
  leaves the route FIFO empty and the next push selects the bypass anyway. Its eqy proof at the
  host's ports did not finish within minutes on the route memory's partition. Six other rows are
  proved equivalent by eqy within the mutant run, each at one parameter set (W = 16).
* The scan network has not been laid out. `make psn-synth` on this tree shows positive setup
  slack before placement for both tops.
* The repair controller synthesizes to about 105,400 cells, mostly its 256-word buffer and the
  126-entry readback staging store in flops, which the flow accepts only with
  `SYNTH_MEMORY_MAX_BITS` raised. A RAM macro with a simulation model would shrink it.
* The node's `MUX_SETTLE` must cover the test clock cell's switch for the slowest functional clock
  of its core. The default of 12 cycles covers 100 MHz. The cell's unit test shows the switch time
  in RTL simulation only.
* The host's proofs build without the repair controller, so the ring is not proved while the
  controller owns it. The host proof runs at `MAX_RING_LATENCY` = 12, because at 96 its induction
  step did not finish in ten minutes (the reasons it carries over are in
  `psn/dv/formal/README.rst`). The settle rule is proved at `N_CH` 8 only, and the window between
  a node or stage reset that loses words and the flush that follows is not proved.
* A reset of the host alone, with the nodes running, is tested in the host's unit test, not in the
  ring, whose host and nodes share `i_rst_n`.
* The ring tests do not exercise the repair controller, and the repair tests tie the scan nodes'
  cores off. The host's unit test with the repair controller covers only a lost ENUM.
* The repair tests use maps of two chains (and one wide map for the node checks and the buffer
  overflow), so maps of more chains are not simulated. The ENUM of a readback or fuse run while a
  pin frame is open or a gap runs is checked within the specification's rule but not to a fixed
  cycle, and the interrupt of code 11 (repair controller not built) within 8 cycles.
* The node reset tests either lose whole frames or nothing; a frame cut in the middle by a node
  reset is not tested, and the specification does not state what the controller makes of it.
* Proved mutants are not also run against their unit test, and the proofs use one parameter set
  each.
* The test clock cell's unit test passes on seed 1, which `make psn-test` runs, but fails on most
  other seeds (2, 3, 5, 6 and 10 among them) with start-up edges that its predictor does not
  expect, capture pulse counts that differ from the controller's, or too few settled edges. The
  cell's phase check itself passes at both time units.
