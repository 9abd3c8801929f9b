Passau-LBIST design
===================

This note explains how the block is built. What is seen at the ports and registers is in the
interface specification, and this note does not repeat its timeline rules. It describes who
produces each cycle of that timeline and how the units talk to each other.

Block diagram
-------------

::

             APB ----+                                        +---- TDR (TCK side)
                     v                                        v
              +-------------+  staged / active configuration, status, checkpoint table
              |  registers  |<-------------------------------------------------------+
              +-------------+                                                        |
                 |  start, abort, apply, test mode                                   |
                 v                                                                   |
              +-------------+   commands (one of lookahead)   +------------------+   |
              |  sequencer  |-------------------------------->| clock controller |---+-> gate enables,
              +-------------+<--------------------------------+------------------+     scan enable,
                 |  prologue controls      strobes, tags, capture start                 hold update
                 v                                 |
   channels -> [pattern source: ring generator, phase shifter] -> chain scan-ins
   chain scan-outs -> [compactor input] -> [mask unit] -> [XOR 256 to 16] -> MISR -> signatures
                                                                   \-> channel scan-out

The enhanced-scan cells (scan flop with hold latch, register wrapper and the distribution
pipelines) are shipped with the block but instantiated by the partition. In our testbench the
partition is the demonstrator.

Units
-----

Registers (``pl_lbist_regs``, ``pl_lbist_regs_arb``, ``pl_lbist_regs_ckpt``)
  The APB4 slave, the register file, the staged and active configuration, the checkpoint table
  behind the RAM wrapper, the coherent 64-bit reads and the interrupt. It turns CTRL writes into
  one-cycle request pulses for the sequencer and holds the TEST_MODE bit.

Test data register (``pl_lbist_tdr``)
  The TCK-side shift register and the four-phase handshake to the ``i_clk`` side. The register
  unit serves its requests as a second port of the register file, after APB, with its own holding
  registers for the 64-bit reads.

Sequencer (``pl_lbist_seq``, ``pl_lbist_cfg_check``)
  Owns the order of events in a run. It checks a configuration at START and APPLY, tells the
  registers when to copy it, runs the prologue, issues one command per event to the clock
  controller, keeps the pattern, interval and run cycle counters, compares interval signatures
  with the checkpoint table and reports done with pass or fail.

Clock controller (``pl_lbist_clkctl``)
  Owns every cycle inside an event. It produces the gate enables, the early scan enable and hold
  update, the data-path strobes and the test-mode entry and exit. It wires three parts. The gate
  engine (``pl_lbist_clkctl_gate``) takes the commands and makes the gate enables, the strobes and
  the commit point. The lead engine (``pl_lbist_clkctl_lead``) runs ahead of it by the pipeline
  depths and hands out scan enable and hold update. The control (``pl_lbist_clkctl_ctrl``) holds
  the test-mode sequence, the abort and drain, and the placing of the first pulse of a run.

Pattern source (``pl_lbist_prpg``)
  The 64-bit ring generator, the phase shifter to 256 chains with the registered chain scan-ins,
  the channel input register and the channel beat plan (data, mask and seed beats).

Mask unit (``pl_lbist_mask``)
  The per-pattern mask buffer and the mask in force, which is the static mask ORed with the
  per-pattern mask of the pattern whose response is being unloaded.

Compactor (``pl_lbist_compactor``)
  The chain scan-out register, the XOR network, the MISR, the interval signature output and the
  channel scan-out.

Enhanced-scan cells (``pl_lbist_scan_cell``, ``pl_lbist_scan_reg``, ``pl_lbist_dist_pipe``)
  A mux-D scan flop with an optional hold latch, a register of such cells chained by generate,
  and the distribution pipeline flop chain for scan enable and hold update.

Wrappers
  ``pl_lbist_sync2`` (two-flop synchronizer), ``pl_lbist_rst_sync`` (reset synchronizer,
  asynchronous assertion and synchronous release), ``pl_lbist_clk_gate`` (latch-based clock gate)
  and ``pl_lbist_ram`` (one write port and two registered read ports).

Unit interfaces
---------------

All unit signals are on ``i_clk`` and use the block reset after the reset synchronizer. A "pulse"
below is a signal that is high for exactly one cycle. Cycle numbers refer to the run timeline of
the interface specification.

Registers and sequencer
  * ``o_start_req``, ``o_abort_req``, ``o_apply_req`` are one-cycle pulses in cycle *a* + 1 for a
    CTRL write with its access phase in cycle *a*. ABORT masks the other two bits.
  * ``o_test_mode`` is the TEST_MODE bit, changing in cycle *a* + 1.
  * ``o_staged_run`` and ``o_staged_pat`` are the decoded staged registers. The static mask is
    zero without ``MASK_EN``.
  * ``i_copy_run`` loads every active field, and the schedule, from the staged copy at the end of
    the cycle. ``i_copy_pat`` loads the pattern-level fields and the schedule only.
  * The registers refuse staged writes while ``i_checking`` or ``i_apply_pending`` is high, and
    checkpoint writes while ``i_busy`` or ``i_checking`` is high.
  * ``i_err_valid`` with ``i_err_code`` latches ERROR and sets IRQ_STATUS.ERROR at the end of the
    cycle. A CFG_LOCKED refusal in the same cycle loses.
  * ``i_sig_valid`` latches the signature snapshot and the last interval index. IRQ_STATUS.INTERVAL
    reads 1 from the next cycle, together with the new SIG. ``i_done`` rising sets
    IRQ_STATUS.DONE, ``i_aborted`` rising sets IRQ_STATUS.ABORTED, each read 1 in that cycle. A
    W1C in the cycle in which a bit first reads 1 leaves it set.
  * The checkpoint table is two 32-bit ``pl_lbist_ram`` instances, one for the low and one for
    the high words, so each word is written on its own. APB reads of the table use read port B
    from the setup phase. A TDR checkpoint read uses port B in a cycle without an APB setup read
    and completes in the next cycle without an APB access phase, and a write by the other port to
    the same word in that cycle is forwarded.
  * The active copy resets to the staged reset values, with the schedule 0.
  * The checkpoint table read port for the sequencer: ``i_ckpt_rd_en`` and ``i_ckpt_rd_addr`` in
    cycle *n* give ``o_ckpt_rd_data`` in cycle *n* + 1. APB reads use the other read port, started
    in the setup phase so that the data is there in the access phase.

Configuration check (inside the sequencer)
  The check has two pipeline stages. A request in cycle *c* gives its result in cycle *c* + 2.
  The schedule of the staged pattern fields (``o_staged_sched``: launch offsets and window) is
  computed by the same pipeline continuously, so it is valid whenever the staged registers have
  been stable for two cycles, which the lock guarantees from the request on.

Sequencer and clock controller
  * ``o_start_checking`` is high in run cycles 0 to 2 of a START that test mode admitted
    (TM_READY and the request both set in its access cycle). The clock controller does not leave
    test-mode idle for an exit while it is high, so a clear during the check is still in test-mode
    idle when ``o_run_start`` comes and turns into the run's abort.
  * ``o_run_start`` is a pulse in run cycle 3. The clock controller leaves test-mode idle and
    places the first shift pulse in run cycle *F* (8, or 16 with ``i_active_run.topup_en``, plus
    the first command's hold-update settle in ES). In ES it lowers hold update so that ``hu_cell``
    falls in cycle *F* - *HU*.
  * Commands use a valid and ready handshake. The controller holds one command in execution and
    one in its lookahead slot. ``o_cmd_ready`` is high when the slot is empty and also in the
    cycle in which the slot moves into execution, because a SHIFT can be one cycle long (L = 1 at
    D = 1) and the ES UPDATE event can be empty (D >= 2 + HU). The sequencer offers the first
    command from run cycle 4 and holds it valid, with a stable payload, until it is taken. Every
    parameter of an event travels in the command (``clk_cmd_t``), so the controller never reads
    the active configuration during a run, and it can issue the early scan-enable and
    hold-update changes of a capture event from the lookahead slot.
  * The first command of pattern *n* >= 1, and the final SHIFT, are offered from the cycle of
    ``i_cap_start`` (*K*) of the previous capture event, built from the configuration as copied
    at the end of *K* (the sequencer selects the staged pattern fields in that one cycle when an
    APPLY copy is made). A capture event can be two cycles long, so the controller takes the
    command in *K* and starts it right after the capture event ends.
  * ``o_run_abort`` is never high together with ``o_cmd_valid``. A command offered but not taken
    is withdrawn in the abort cycle, which is the only case in which valid falls without a
    transfer.
  * Strobe counts: ``SHIFT`` carries *L*, the LOS pattern ``SHIFT`` *L* - 1, the LOS ``CAPTURE``
    1 (its strobe in *B*, with ``o_strobe_last``), every other command 0. ``CAPTURE`` carries the
    tag of the pattern's last load and ``UPDATE`` the V1 tag.
  * The commands of a pattern are: LOC ``SHIFT(L)``, ``CAPTURE``. LOS ``SHIFT(L-1)``,
    ``CAPTURE`` (the capture event makes the last strobe). ES ``SHIFT(L)`` (V1), ``UPDATE``,
    ``SHIFT(L)`` (V2), ``CAPTURE``. The run ends with ``SHIFT(L)`` tagged final.
  * A ``SHIFT`` of *n* strobes at divider *D* occupies exactly *n D* cycles. The gap before a
    capture window and the gap after it belong to the ``CAPTURE`` event, the V1 update gap to the
    ``UPDATE`` event, so the events tile the timeline without holes.
  * The first command of pattern *n* is built from the active configuration after the boundary
    copy of pattern *n* - 1's capture event. The sequencer sees the boundary as ``i_cap_start``.
  * ``o_run_abort`` is a pulse in cycle *a* + 2 for an ABORT written in cycle *a* (or the test mode
    bit cleared in cycle *a*). The controller applies the commit-point rule, empties its slot, and
    gives ``o_abort_done`` as a pulse in cycle *y* - 1. The sequencer stops offering commands
    when it sends the abort, clears BUSY and sets ABORTED in cycle *y*.
  * ``o_tm_active`` and ``o_tm_ready`` are the STATUS bits of the same names.

Strobes (clock controller to sequencer and data path)
  * ``o_strobe`` is high in the cycle of every data-path step, which is the cycle of the shift
    pulse, except the LOS last shift, whose strobe is in cycle *B*.
  * ``o_strobe_index`` is the shift index *k* in its load, ``o_strobe_last`` marks the last
    strobe of a load (in LOS the one in cycle *B*), and ``o_strobe_tag`` is the load tag of the
    command that made the strobe.
  * ``o_cap_start`` is a pulse in the first cycle of every capture event (the pattern boundary
    *K*). ``o_window_last`` is a pulse in the last cycle of every capture window (*B* + *W* - 1).

Load tags (``load_tag_t``)
  ``kind`` (pattern load, V1, V2 or final), ``compact`` (this load's unload goes to the MISR),
  ``close`` (its last compacted strobe closes interval ``interval``), ``mask_beats`` (the load
  carries the 32 mask beats), ``seed_beats`` (it carries the seed beats of the next load) and
  ``seed_late`` (the seed beats sit in shift cycles 32 to 39 instead of 0 to 7).

Sequencer and pattern source
  ``o_seed_load`` is a pulse in run cycle 3 (the generator takes the seed). In top-up mode
  ``o_prologue_beat`` is high in run cycles 4 to 11, one seed beat each. ``o_gen_fill`` is a pulse
  in run cycle 4, or 12 in top-up mode: the chain scan-ins take slice 0 and the generator steps.

Pattern source data path
  A strobe inside a load loads the next slice into the chain scan-in register and steps the
  generator, so the generator always runs one step ahead of the scan-in register, which is what
  lets a new slice appear every cycle at *D* = 1. After the last strobe of a load the step waits
  for ``i_window_last`` when a capture event follows (pattern and V2 loads), or comes one cycle
  later after a V1 load. That step XORs in the next load's channel seed.

Channel input register
  ``i_chan_in`` goes straight into the channel input register (``chan_in_r``), which takes the
  pins in every cycle, resets to 0 and is tied to 0 without ``DECOMP_EN``. Nothing else in the
  block reads the pins, so a tester pin only ever drives one flop. Every beat is used from the
  register in the cycle after its sample, which fixes the beat plan:

  * Seed beats are sampled with their strobe. The last seed beat of a load can come with the
    last strobe, and the step right after it needs the whole seed, so the seed beat is taken
    from the register in that cycle instead of from the seed buffer. The prologue seed works
    the same way, with beat 7 sampled in run cycle 11 and used by the fill in run cycle 12.
  * Mask beats are sampled with their strobe and reach the mask unit two cycles later.
  * Data beats are sampled in the cycle after their strobe, because they share the shift cycle
    with the mask and seed beats. The clock controller settles a strobe in the cycle before
    it, from the abort and the command handshake, so marking a data beat one cycle before its
    strobe would put that logic on a port. The beat of strobe *j* is injected at the step of
    strobe *j* + 1, which at *D* = 2 is the cycle in which the beat reaches the register, so
    that step takes it from the register directly. At the last strobe of a load the beat of
    the previous strobe is held for the step after the load.

  The generator thus takes every beat at the step that the stimulus rules of the interface
  specification give, and the register costs no cycle of the run. The marker on
  ``o_chan_in_strobe`` is a flop for data beats, the sequencer's ``o_prologue_beat`` for the
  prologue, and a decode of the strobe, its index and its tag for mask and seed beats.

Mask unit
  On ``i_cap_start`` the mask in force takes the active static mask, ORed with the per-pattern
  buffer if that pattern uses one. The APPLY copy at the end of that cycle comes later, and the
  compactor masks as it samples, so the LOS last slice sampled in *K* still sees the old mask.

Compactor
  The scan-out register samples on every strobe and clears masked chains on the way in. One cycle
  later the masked XOR network fills the
  16-bit output register, and one cycle after that the MISR takes it if the load is compacted.
  Tags travel down the same pipeline. The interval signature is the MISR register in the cycle
  after its last update, given with ``o_sig_valid``, and the MISR clears at the end of that cycle.
  Channel scan-out takes the two halves of the output register in the two cycles after it is
  loaded.

Partition side
--------------

The partition instantiates, per domain, a clock gate on ``o_clk_gate_en[d]`` and two distribution
pipelines of ``pl_lbist_dist_pipe`` (``SE_PIPE_STAGES`` flops resetting to 0 for scan enable,
``HU_PIPE_STAGES`` flops resetting to 1 for hold update). The pipelines take the block's reset.
Every scan cell of domain *d* uses the gated clock of domain *d* and the pipeline outputs of
domain *d*. A chain is a string of ``pl_lbist_scan_reg`` segments from one domain, scan-in at
cell 0.
