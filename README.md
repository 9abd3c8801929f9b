# Passau-LBIST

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
* Compactor of 256 chains into 16 outputs with distinct weight-3 columns, a 64-bit MISR, interval
  signatures (a short last interval is closed by the final unload), checkpoint compare with the
  first failing interval and a failure count.
* Build options `HOLD_LATCH_EN`, `DECOMP_EN` and `MASK_EN`; a missing feature is refused by the
  configuration check with its own error code.
* Enhanced-scan cells (mux-D scan flop with hold latch, scan register, distribution pipeline) and
  wrappers for the synchronizer, reset synchronizer, clock gate and RAM.

The RTL is about 5,100 lines of SystemVerilog under `rtl/` (file lists `rtl/pl_lbist.f` for the
block and `rtl/pl_lbist_cells.f` for the partition side). The testbench under `dv/` holds the
transaction-level reference model, a class-based constrained-random testbench, the demonstrator
partition (a GDDR7 bank-timer and command-arbiter slice of 4,000 scan cells on 16 chains) with its
kyupy oracle, unit tests, formal harnesses and the mutant table.

## How to run

The checks need Verilator 5.052, slang, Yosys with `read_slang`, Verible and Python 3 with `venv`.
`make venv` builds a project-local Python environment with the pinned packages of
`dv/requirements.txt` (galois and kyupy among them).

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on all eight builds of the block and on the cells, and the Verible format check |
| `make elab` | Yosys reads every build of the block and fails on any latch, combinational loop, undriven or multiply driven net; the cells keep exactly their intended latches |
| `make test` | unit tests, the top-up encoding measurement and the top-level tests, ending with a pass and fail count |
| `make unit-NAME` | one unit test (`dv/unit/NAME`) |
| `make top-NAME.SEED` | one top-level test |
| `make mutants MUTANT_UNITS="..."` | the one-line RTL faults of the listed units, each applied to a copy |
| `make encode` | the top-up encoding measurement alone |
| `make formal` | the SymbiYosys proofs (about 26 minutes, outside CI) |
| `make synth` | synthesis and slow-corner timing with the OpenROAD flow on ASAP7 (needs `FLOW_HOME`) |

The test command of the continuous integration (`.ci/run`, after it has installed the packages
and built the Python environment) is:

```
make lint elab test mutants
```

## Measured results

Every figure names the make target that measured it. The targets of the requirements are given
as written there.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| lint of the eight builds and the cells | clean | clean, every waiver commented | `make lint` |
| latches, loops, undriven and multiply driven nets | none unintended | none, in all eight builds | `make elab` |
| unit and top-level tests | all pass | 50 passed, 0 failed (11 unit tests, the encoding measurement, 38 top-level tests) | `make test` |
| mutants of the units in CI | every one killed, at most 2 waived | 18 of the 20 rows of the six units in CI killed, 2 waived as equivalent (M014, M028); the register unit's 10 rows are not in CI (see Known issues) | `make mutants` |
| top-up encoding, cubes of up to 600 care bits | at least 98% | 100% of 160 cubes (40 each at 100, 300, 450 and 600 care bits) | `make encode` |
| top-up encoding, larger sample | at least 98% | 100% of 800 cubes (200 each at the same sizes) | `make encode ENCODE_ARGS="--cubes-per-size 200"` |
| per-pattern overhead | at most 12 cycles | every configuration above 12 is refused; 12 runs and matches the model in each mode | `make top-corner_overhead.1` |
| worst setup slack at 320 MHz, ASAP7 slow corner | no negative slack | +1456 ps before placement, ideal clocks, 0 of 5,951 endpoints failing | `make synth` |
| cells and area of the default build | | 35,613 cells, 4,908 um2 (per unit below) | `make synth` |
| compactor detection at 16 chains, hold-latch opacity | proved | proved | `make formal` |
| pulse-count, spacing and settle rules | proved | bounded proof, depth 40, D = 1 and L = 5 | `make formal` |
| transition-fault coverage, 16,384 ES patterns | at least 80%, 10 points above LOC | not measured | none yet |
| CI run | about 10 minutes | 41 minutes on this 8-core machine, most of it Verilator builds (lint and elab 3 minutes, tests 16, mutants 22) | `.ci/run` |

The ten worst setup paths all start at the sequencer's abort flag and end in the clock
controller (gate enables and strobe outputs), 32 cells deep with 1456 to 1470 ps of slack. Per
unit, from `make synth`:

| unit | cells | area (um2) | worst setup slack (ps) |
| --- | --- | --- | --- |
| registers and test data register (with the checkpoint table) | 21,715 | 2,956.3 | 1926.2 |
| clock controller | 4,348 | 524.9 | 1456.3 |
| pattern source | 2,490 | 382.7 | 2105.5 |
| sequencer | 2,466 | 351.7 | 2067.0 |
| mask unit | 2,374 | 360.0 | 2724.6 |
| compactor | 2,214 | 331.5 | 2422.2 |
| reset synchronizer and top | 6 | 1.1 | 2995.8 |

To show that the top-level test fails when the block is wrong, three bugs were planted on purpose,
each in its own copy of the tree, and `make top-loc_smoke.1` was run on each copy. These are
deliberate test bugs, never part of the product.

| planted bug | what caught it |
| --- | --- |
| MISR without its feedback taps (wrong signature) | scoreboard: both interval signatures, the pass and fail outputs, and SIG |
| capture pulse one cycle late (wrong pulse cycle) | the clock controller's own assertion, and with RTL assertions compiled out, the scoreboard (gate enables per cycle, chain scan-outs, signatures) and the cell checkers |
| run cycle counter starting one high (wrong run cycle count) | scoreboard: CYCLES in mid-run and at the end |

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness, with its reason.

* The `NOT_BUILT` refusal (error 0x14 and the `*_BUILT` parameters of the sequencer, all 1 by
  default) is still in the RTL, the register header and the specification, although every
  feature is now built and no default build refuses anything with it. It is to be removed
  together with the testbench's `+NOT_BUILT` option.
* The register unit's mutants are left out of CI. Two of them (M021 and M024) survive
  `unit-regs`, because they change the checkpoint-read path of the test data register, which
  that test holds in reset. `unit-regs` must drive the TDR port, or the rows must be run against
  a test that does, before the unit joins.
* `pl_lbist_sync2`, `pl_lbist_scan_cell` and `pl_lbist_scan_reg` carry no assertions of their
  own. The hold latch is covered by the formal proof and the cells' unit test instead.
* Transition-fault coverage (16,384 enhanced-scan patterns at 80% or more, 10 points above
  launch-on-capture) is not measured yet. There is no make target for it.
* The top-level tests of `make test` run the default build (all options on, pipelines 2 and 2)
  only. The other seven builds pass `make lint` and `make elab`, and the unit tests of the
  register unit, mask unit, pattern source and compactor cover the build options, but no
  top-level test runs them in CI.
* Line and branch coverage (target 90%) is not measured, and `make formal` (about 26 minutes) is
  not part of CI. The clock-controller proof is bounded at depth 40 for D = 1 and L = 5 with one
  pattern.
* The test-off equivalence proof with eqy, `make pnr` and the gate-level simulation from X are
  not built.
* The CI run takes longer than the 10 minutes aimed at (see Measured results), mostly Verilator
  builds of the unit tests and of the mutants.
* The synthesis figures are before placement with ideal clocks, and only the default build was
  synthesized. The data bus of the test data register's clock crossing has no maximum-delay
  constraint yet.
* The last seed beat of a load reaches the generator straight from `i_chan_in`, without the
  channel input register that the architecture shows. It meets timing in synthesis.
* A signature whose last strobe came before an abort can appear after ABORTED is set (specified
  in the interface specification, Commit point and abort).
* The unit-test predictors of the clock controller, the sequencer and the register unit were
  written by the designers of those units. The top-level tests and the reference model are
  independent of the RTL.
* The reference model does not predict register values in the middle of a run (PATTERN, live
  MISR) nor the order of two errors in one cycle.
* On a legal TAP path at 40 MHz the TDR overrun cannot occur; the test reaches it only by stopping
  `i_clk`. An `i_clk` reset that overlaps `i_trst_n` may go unreported.
* The top-up stream files use L of 64 or less, so in `top-chan_topup_cube` every chain is masked
  and only the stimulus side (care bits, slices, beat kinds) is checked there.
* The demonstrator confines its X sources to chains 14 and 15 by design, shown in simulation, not
  proved.
