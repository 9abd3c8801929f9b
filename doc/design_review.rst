Passau-LBIST design review
==========================

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it and reported the faults below, each with a case that fails.
The plan was fixed as the table says. A second reading of the plan against the requirements gave
the cases S1 to S5. The last column names the test or run that covers each row and whether it
passes today. A row whose feature is not built yet says so, and the case is in the test plan.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The MISR was timed by the loads. The first load of a run folded the unknown power-up state
       into interval 0, the response of the last pattern of an interval landed in the next
       interval, and an APPLY that changed a mask acted on the previous pattern's response.
     - high
     - Every response-side control is timed by the unload stream. The first load is not
       compacted, an interval's signature is taken after the last unload slice of its last
       response, and masks act on the response captured under them.
     - ``top-rand_init`` (random power-up chain state), ``top-r1_interval`` (a wrong response planted in the last pattern of an interval is reported in that interval), ``top-r1_apply_x`` (APPLY changes the static mask and the domain set while an X source is live). Passing.
   * - R2
     - LOS with stagger on. All domains pulse on every strobe, so enabled domains shared the
       launch (the last shift), and equal spacings shared the capture.
     - high
     - Each enabled domain takes its last shift in its own launch slot while the scan-ins hold
       the last slice. Disabled domains shift in the first cycle of the window.
     - ``unit-clkctl`` and ``unit-seq`` (LOS with stagger at every divider against timeline predictors), ``top-rand_init`` and ``top-r9_los`` (LOS with stagger against the model). ``top-corner_los_d1`` (LOS at D = 1, stagger on and off, two to four domains, equal and unequal spacings). Passing.
   * - R3
     - LOS at P = 1 with SE_SETTLE = 1, or ES at P = 4 with HU_SETTLE = 7. The settle window falls
       on the capture, and no cycle can be added between launch and capture.
     - high
     - The configuration check refuses SE_SETTLE not below every enabled spacing in LOS, and
       HU_SETTLE likewise in ES.
     - ``unit-seq`` (for spacings 1 to 4, a settle window one below the spacing is accepted and one equal to it refused, in LOS and ES). ``top-corner_settle_bounds`` (the same boundaries at the top level in LOS and ES, with the refusal codes). Passing.
   * - R4
     - LOC at D = 1, spacings 3, 3, 3, 4, stagger on, SE_SETTLE = 1 needs 13 cycles of overhead,
       and the plan held 12 only with settle windows of zero.
     - high
     - The specification gives the overhead of each mode as a formula, and the check refuses any
       configuration above 12.
     - ``unit-seq`` (overhead 12 accepted, 13 and 14 refused, over every mode, divider, settle pair and domain set), ``unit-model`` (run cycle count of 400 configurations against the overhead formulas), every top-level test (CYCLES against the model). ``top-corner_overhead`` (an overhead of exactly 12 in each mode runs and is measured at the cells, 13 is refused). Passing.
   * - R5
     - Test mode cleared in the middle of a shift with two-stage distribution pipelines. The gate
       enables went high while scan enable still reached the cells high for two cycles.
     - high
     - The test-mode switch is an event of the clock controller. On exit scan enable falls and
       hold update rises first, and the gates stay low for the pipeline depth plus the larger
       settle window. The pipelines reset to functional values.
     - ``unit-clkctl`` (entry and exit timing at three settle values, a request that flips back, test mode cleared during a run). ``top-corner_tm_exit`` (test mode cleared in a shift burst, in a capture window and in the ES V1 update, with pipelines of 2 and settle 3, under the cell checkers). Passing.
   * - R6
     - Top-up with the generator state carried over from the previous load. The first slice of a
       load then depends on only eight fresh variables, and 10.5% of cubes with 600 care bits
       encoded.
     - high
     - Every top-up load starts with a 64-bit channel seed XORed into the generator, delivered in
       the previous load.
     - ``make encode`` (every one of 800 random cubes of 100 to 600 care bits encodes), ``unit-prpg`` (seeds and data beats against a model). ``top-chan_topup_cube`` (encoded stream files played on the channels, every care bit checked at the chain scan-ins), ``top-chan_topup``. Passing.
   * - R7
     - The shortest TAP path from Update-DR to Capture-DR is shorter than the clock-crossing round
       trip. A tester that repeated the word ran START twice, and a short ``i_clk`` reset was
       missed so that the held request ran again.
     - medium
     - No-op polls, an echoed tag, a sticky overrun flag for an Update-DR while pending, a sticky
       clock-side-reset flag, and an idle request line required after an ``i_clk`` reset.
     - ``unit-tdr`` (shortest TAP path reports busy and a no-op poll returns the answer, START through the TDR runs once, a two-cycle ``i_clk`` reset right after a request). ``top-tdr_r7`` (the same three cases at the top level through the TAP model, against the reference model), ``top-tdr_overrun`` (an Update-DR while a request is held in flight sets overrun and is dropped), ``unit-regs`` (APB and TDR accesses meeting on one register). Passing.
   * - R8
     - ABORT in the last LOS strobe at D = 1. The launch and the early scan-enable change had been
       issued, and the run went idle with a launch and no capture.
     - medium
     - Each capture event has a commit point. An abort at or after it finishes the capture event
       for every enabled domain.
     - ``unit-clkctl`` (an abort in every cycle of a two-pattern run in each mode), ``top-abort`` (an abort just before the commit point, at it, and between launch and capture). ``top-corner_abort_sweep`` (an abort in every cycle of a pattern in each mode at D = 1 and 2, pulse counts checked), ``top-corner_abort_window``. Passing.
   * - R9
     - The coverage target needs 16,384 patterns in each of ES and LOC, about 13 million RTL
       cycles, which does not fit the test target.
     - medium
     - Coverage is measured by kyupy on the reference model's stimulus streams. Short RTL runs
       against the same model show that the RTL produces those streams.
     - ``top-r9_loc``, ``top-r9_los`` and ``top-r9_es`` (ten patterns at L = 256 in each mode, every stimulus slice, pulse and signature against the model). ``make tfcov`` (kyupy on the demonstrator netlist with the generator's patterns, which it first checks bit for bit against the model's scan-in of ``top-r9_es`` and ``top-r9_loc``), and its sampled form in ``make test``. Passing.
   * - R10
     - A reset in test mode changes scan enable and hold update while the gate enables go high,
       so pulses can fall in the settle windows.
     - low
     - No change, because the gates must run in reset to keep the partition clocked and its state
       is void after an interrupted test. The specification states the exception.
     - ``top-reset_traffic`` (resets under APB traffic and in runs). ``top-corner_reset_capture`` (reset between a launch and its capture in each mode, functional values in the first reset cycle, no runt pulse). ``top-tdr_resets`` (each reset alone in mid-traffic on both ports and mid-run, a reset in a capture window, and an access on both ports in the first cycle after each reset ends). Passing.
   * - S1
     - Four domains of spacing 4 staggered into adjacent cycles. A path of 8 ns from domain 0 to
       domain 1 gets only one period between their launch edges, so a good die fails.
     - high
     - Edges of different domains are kept apart by at least the larger of their two spacings.
       Sets whose window breaks the overhead limit are refused and tested in separate runs.
     - ``unit-seq`` (placement of every domain set and spacing against a search written from the rule), every staggered top-level run (pulse cycles against the model). Passing.
   * - S2
     - Interval length 512 with 1,000 patterns. The last interval never ends, so its responses
       are never compared and a faulty part passes.
     - high
     - The final unload closes a short last interval, which is output, stored and compared before
       done. The checkpoint-depth check counts it.
     - ``unit-seq`` (short last interval closed and compared). ``top-corner_short_interval`` (N = 7 with IL = 3 and a wrong checkpoint for the short interval ends with FAIL naming it). Passing.
   * - S3
     - Staged registers written while an APPLY is pending. The boundary copy takes a half-written
       configuration, such as a cleared mask with the old domain set.
     - high
     - While an APPLY is pending or a check runs, staged writes from either port get PSLVERR and
       the error CFG_LOCKED. STATUS shows APPLY_PENDING.
     - ``unit-regs`` (staged writes refused with PSLVERR and CFG_LOCKED while checking or pending), ``top-busy_requests`` (a second APPLY while one is pending is refused). Passing.
   * - S4
     - Top-up switched by APPLY. Switching on loses the first seed, and switching off at D = 1
       loses half of the last scanned-out response.
     - high
     - Top-up and channel scan-out are run-level fields that change only at START.
     - The specification makes top-up and channel scan-out run-level fields. The configuration check and the model take them at START only, and ``top-chan_topup`` and ``top-chan_scanout`` run them against the model. Passing.
   * - S5
     - START with test mode off, or during the test-mode entry. Scan enable could rise on a live
       controller, or the run would wait for a shift burst forever.
     - high
     - START is refused with START_NO_TM unless STATUS.TM_READY is set.
     - ``top-errors`` (START with test mode off is refused with START_NO_TM), ``unit-seq`` (START during the entry sequence). Passing.

Review of the channel input register and the TDR request window
----------------------------------------------------------------

Two later changes went through the same review, with only the requirements and the changed
specification in hand: the channel input register, which moved the mask and seed beats into the
first clock of a shift cycle and the data beats into the second, and the exact cycle in which the
``i_clk`` side serves a TDR request. The rows below are what the review could show. Each was fixed
in the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - ABORT written in run cycle 3 of a top-up run acts from cycle 5, inside the prologue seed
       beats of cycles 4 to 11. The text still asked for seed strobes after BUSY had cleared.
     - low
     - The beats up to the abort cycle *x* are sampled and none after it.
     - ``top-chan_prologue_abort`` (top-up runs in each launch mode with ABORT acting in every
       run cycle from 3 to 12, strobes, beat kinds, pulses, outputs and STATUS in the last BUSY
       cycle or the one after it against the model), ``unit-model``. Passing.
   * - C2
     - START through the TDR is served in one of two cycles, and the tester drives the beats
       from run cycle 4 on, one per cycle. Nothing the tester sees tells it which cycle before
       the first seed beat, because strobe and kind come in the cycle of the sample.
     - medium
     - A run that uses the channels is started through APB. The block does not refuse a START
       through the TDR.
     - A rule for the tester, not checked by the block or a test. Listed as a known issue.
   * - T1
     - DR scans of at most one bit, back to back at 40 MHz TCK. A request may then wait for the
       previous acknowledge to fall, and an Update-DR can come while it waits or at the edge that
       takes an answer (a scan of no bit right after a one-bit write). It is dropped with
       overrun, against the old claim that overrun needs a stopped ``i_clk``.
     - medium
     - A waiting request is in flight, an Update-DR at the edge that takes an answer is dropped,
       and overrun at nominal clocks is stated for chained scans of at most one bit.
     - ``top-tdr_short_scans`` (a whole-word request, then chains of 0 to 10 one-bit scans, of
       zero- and one-bit scans mixed, and of two, three and 47-bit scans, every shifted-out bit
       predicted edge by edge from the specification, with each Update-DR word made of the
       captured response). Passing. A capture reports an answer that was not captured beside the
       next request, so chained one-bit scans turn into no-op words and are never dropped. A
       zero-bit scan straight after a one-bit write meets the answer edge of that write and is
       dropped with overrun, as predicted. Chains of two or more bits gave no overrun.
   * - T2
     - TDR read of MISR_LO, then an ``i_clk`` reset, then a TDR read of MISR_HI. The text said
       it returns the high word of the earlier read, while the holding register is reset.
     - low
     - The high word is that of the last ``_LO`` read since the last ``i_clk`` reset, else 0.
     - ``top-tdr_hold_reset`` (MISR_LO and SIG_LO read in a run through the TDR and MISR_LO
       through APB, TRST keeps the TDR's MISR_HI, SIG_HI and CYCLES_HI, then ``i_rst_n`` alone,
       after which MISR_HI reads 0 through both ports and SIG_HI and CYCLES_HI read 0 through
       the TDR). Passing.
   * - T3
     - APB writes a checkpoint entry in the cycle in which a TDR read of the same entry fetches
       it. The text gave the value of the serve cycle but named a fetch one cycle earlier.
     - low
     - The write is forwarded, so the read returns the word of the serve cycle.
     - ``unit-tdr`` forwards 120 writes each way. Passing.
   * - T4
     - APB reads an unmapped address in the cycle that would serve a TDR request. One rule
       deferred the TDR on any access phase, the table of requests that meet only on an access
       to the register file, one cycle apart.
     - low
     - Both say that any APB access phase defers the TDR request.
     - ``unit-tdr`` serves 1,140 requests behind APB access phases, but an unmapped address among
       them is not counted. Passing.

Review of the test-mode and interrupt repairs
---------------------------------------------

The faults M1 to M6 were found in release 1.1 after its layout, each with a case that fails. Their
repair changed the test-mode rules of the specification, so the change went through the same
review, with the requirements, the specification and the change in hand. It found the wording
fault M7 and no fault in the repaired RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - LOC, *D* = 2, settle windows 0, *L* = 8, one pattern, TEST_MODE cleared in run cycle 1 of
       an accepted START. The clock controller left test-mode idle for the exit before the run
       start reached it, and the sequencer set BUSY and sent the abort, which the controller only
       takes in a run. BUSY stayed set until reset.
     - high
     - The sequencer marks run cycles 0 to 2 of a START that test mode admitted, and the clock
       controller stays in test-mode idle while they last. A change of the request in the check
       acts as if it had been written in run cycle 2.
     - ``top-tm_start_clear`` (the case, every output in every cycle against the model),
       ``top-tm_clear_sweep`` (a clear in every cycle from two cycles before the START access to
       run cycle 3, on both ports), ``top-tm_clear_set`` (a clear and a new set within the
       check), ``unit-seq`` and ``unit-clkctl`` (a clear in each check cycle). Passing.
   * - M2
     - A TEST_MODE clear served on one port and a START on the other in the next cycle, in which
       TM_READY still reads 1. The START passed its check while the controller was already
       leaving test mode, and the block hung as in M1.
     - high
     - START is refused with START_NO_TM unless TM_READY and the request are both set in its
       access cycle.
     - ``top-tm_clear_meet`` (both port orders), ``unit-seq`` (START in the cycle after a clear).
       Passing.
   * - M3
     - A clear during the check of a START that the check refuses had no rule.
     - low
     - The specification states it. The idle exit follows as if the clear had been written in run
       cycle 2.
     - ``top-tm_clear_sweep`` (each cycle also with a START refused by its check),
       ``top-tm_clear_set``, ``unit-clkctl`` (a clear in the check with no run start). Passing.
   * - M4
     - W1C of IRQ_STATUS.INTERVAL in *t* + 4, the first cycle in which it reads 1. The bit
       cleared and ``o_irq`` fell, so software lost the close of that interval.
     - medium
     - INTERVAL counts from the cycle in which it first reads 1, as DONE and ABORTED do.
     - ``top-irq_interval_clear`` (the case, and the clear swept over *t* + 2 to *t* + 6 on both
       ports), ``top-irq_clear_meet`` (a clear of every IRQ_STATUS bit in the cycle before, of and
       after its event), ``unit-regs``. Passing.
   * - M5
     - CTRL writes of the two ports served in consecutive cycles during a run. An assertion that
       no request pulse follows another stopped the simulation, although the block behaved as
       specified.
     - low
     - The assertion checks that every request pulse follows a CTRL write served in the cycle
       before.
     - ``top-ctrl_two_ports`` (every pair of START, APPLY and ABORT on the two ports in both
       orders), ``unit-regs``. Passing.
   * - M6
     - The SDC timed every port against a leaf flop. ``o_clk_gate_en`` goes to the latch-based
       clock gate at the domain root, which closes about one insertion delay before that edge,
       and TDO changes on the falling TCK edge, so ``o_tdo`` and ``i_tdi`` are half-period paths.
       The budgets were weaker than the SDC stated.
     - medium
     - The enables are timed against the ideal clock at the root and the TDO paths against the
       falling edge, with the stated budgets.
     - ``make pnr`` and ``make pnr-report`` on the corrected SDC: every net routed, no router
       violation, no negative setup or hold slack at WC and BC. Passing.
   * - M7
     - The first wording of the M1 fix said that the run is aborted as by an ABORT written in run
       cycle 2, but an ABORT during the START check has no effect.
     - low
     - The specification names the cycle the abort acts from, run cycle 4.
     - The tests of M1 predict the abort from run cycle 4. Passing.

Claims that held
----------------

* Distinct weight-3 columns over 16 outputs catch one, two and any odd number of wrong chains in
  one shift. Each output XORs 48 chains, which fits one stage at 320 MHz.
* Swapping the mask buffers at the capture is early enough for the last unloaded slice when D is
  at least 2.
* The block holds about 4,500 flops and one 2,048-bit table, so it needs no memory macro.

The claim that stagger in descending spacing order never needs a window wider than 11 cycles no
longer holds, because S1 widened the separation between domains. Four domains of spacing 4 now
take the slots 0, 8, 16 and 24 with a window of 29, and the overhead check refuses such sets. For
the same reason ES at D = 1 with four staggered domains of spacing 1 has an overhead of 9, not
12.

Design work added one finding of the same kind. An APPLY that switched between ES and the other
modes had no defined hold-update transition, and its capture event left no room for one, so the
specification now refuses it with MODE_INVALID. ``unit-seq`` covers the refusal.
