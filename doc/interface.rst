Passau-LBIST interface specification
=====================================

Passau-LBIST tests one logic partition with scan. It loads 256 scan chains from a 64-bit
pseudo-random pattern generator, which a tester can top up through eight channels, applies one
at-speed launch and capture per pattern, and folds the unloaded responses into a 64-bit
signature per interval. Everything that decides a pulse runs on ``i_clk`` (320 MHz). The test data
register runs on ``i_tck`` (40 MHz).

This document gives everything that can be seen at the ports and registers. Where it states a
cycle, the design must meet that cycle exactly, and the reference model predicts it.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``HOLD_LATCH_EN``
     - 1
     - Enhanced-scan mode is available. At 0, hold update stays high and ES is refused.
   * - ``DECOMP_EN``
     - 1
     - Channels are used. At 0, channel inputs are ignored, channel outputs and strobes are 0,
       and top-up, channel scan-out and per-pattern masks are refused.
   * - ``MASK_EN``
     - 1
     - Chains can be masked. At 0, no chain is masked, the static mask reads 0 and per-pattern
       masks are refused.
   * - ``SE_PIPE_STAGES``
     - 2
     - Flops between ``o_scan_en`` and the cells (1 to 4).
   * - ``HU_PIPE_STAGES``
     - 2
     - Flops between ``o_hold_update`` and the cells (1 to 4).

Fixed sizes: 256 chains, up to 256 cells per chain, four clock domains, eight channels, sixteen
compactor outputs, a 64-bit generator and MISR, and a checkpoint table of 32 entries.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Functional and capture clock, 320 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Active-low reset of the ``i_clk`` side
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 byte strobes; every register is written whole, so strobes are ignored
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection; ignored
   * - ``o_pready``
     - out
     - 1
     - Low while the ``i_clk`` side is in reset, high otherwise (no wait states)
   * - ``o_prdata``
     - out
     - 32
     - Read data, valid in the access phase
   * - ``o_pslverr``
     - out
     - 1
     - Error response, valid in the access phase
   * - ``i_tck``, ``i_trst_n``
     - in
     - 1
     - TAP clock and its active-low reset
   * - ``i_tdr_select``, ``i_tdr_capture``, ``i_tdr_shift``, ``i_tdr_update``
     - in
     - 1
     - TAP instruction select and the Capture-DR, Shift-DR and Update-DR states
   * - ``i_tdi``, ``o_tdo``
     - in, out
     - 1
     - Serial data
   * - ``i_chan_in``
     - in
     - 8
     - Tester scan-in channels, taken into a register at the end of every cycle
   * - ``o_chan_in_strobe``
     - out
     - 1
     - ``i_chan_in`` is sampled at the end of this cycle
   * - ``o_chan_in_kind``
     - out
     - 2
     - Kind of the sampled beat: 0 data, 1 mask, 2 seed. It reads 3 while ``o_chan_in_strobe``
       is low, and 0 in reset or without ``DECOMP_EN``
   * - ``o_chan_out``
     - out
     - 8
     - Tester scan-out channels
   * - ``o_chan_out_valid``
     - out
     - 1
     - ``o_chan_out`` carries a beat in this cycle
   * - ``o_chain_si``
     - out
     - 256
     - Chain scan-ins
   * - ``i_chain_so``
     - in
     - 256
     - Chain scan-outs
   * - ``o_scan_en``
     - out
     - 4
     - Scan enable per domain, ``SE_PIPE_STAGES`` cycles ahead of the cells
   * - ``o_hold_update``
     - out
     - 4
     - Hold update per domain, ``HU_PIPE_STAGES`` cycles ahead of the cells
   * - ``o_clk_gate_en``
     - out
     - 4
     - Clock-gate enable per domain, straight from a flop
   * - ``o_done``, ``o_pass``, ``o_fail``
     - out
     - 1
     - Run finished, and its result
   * - ``o_irq``
     - out
     - 1
     - Interrupt, high while any enabled interrupt status bit is set
   * - ``o_sig_valid``
     - out
     - 1
     - One-cycle strobe of an interval signature
   * - ``o_sig_index``
     - out
     - 5
     - Interval index of the signature
   * - ``o_sig_value``
     - out
     - 64
     - Interval signature, valid only while ``o_sig_valid`` is high

``o_clk_gate_en``, ``o_scan_en``, ``o_hold_update``, ``o_chain_si``, ``o_chan_out``, ``o_pready``
and the status outputs are driven straight from flops. ``o_chan_in_strobe`` and ``o_chan_in_kind``
are decoded from flops.

Time base and cell-side signals
-------------------------------

Cycle *n* is the clock period that begins at rising edge *n* of ``i_clk``. A pulse of domain *d*
in cycle *n* means ``o_clk_gate_en[d]`` is high in cycle *n*. The latch-based clock gate at the
domain root turns it into one whole clock pulse, so the domain's flops take their inputs at edge
*n* + 1.

Scan enable and hold update reach the cells through the partition's distribution pipelines. The
value at the cells in cycle *n* is

* ``se_cell[d](n) = o_scan_en[d](n - SE_PIPE_STAGES)``
* ``hu_cell[d](n) = o_hold_update[d](n - HU_PIPE_STAGES)``

Both pipelines are reset with the block to the functional values. All rules below are stated at
the cells. A pulse in cycle *n* with ``se_cell = 1`` is a shift. A pulse with ``se_cell = 0`` is a
functional capture. The hold latch is transparent while ``hu_cell`` is high. After a pulse in the
last cycle before ``hu_cell`` falls, the latch contents are unspecified until the next update,
because the flop and the latch change at the same edge. No capture ever depends on them, since
every capture follows a hold-update rise.

Settle windows
  ``SE_SETTLE`` and ``HU_SETTLE`` are 0 to 7. If ``se_cell[d]`` changes in cycle *n*
  (``se_cell[d](n) != se_cell[d](n-1)``), domain *d* has no pulse in cycles *n* to
  *n* + ``SE_SETTLE`` - 1. The same holds for ``hu_cell[d]`` and ``HU_SETTLE``. With a window of
  0, a pulse may fall in the cycle of the change.

Functional values
  With test mode off and during reset: ``o_clk_gate_en`` high, ``se_cell`` low, ``hu_cell`` high.

Test-mode idle values
  With test mode on and no run in progress: ``o_clk_gate_en`` low, ``se_cell`` high,
  ``hu_cell`` high.

Spacing
  Each domain has a capture spacing *P_d* of 1 to 4 cycles. Launch and capture are counted edge to
  edge. A launch in cycle *l* takes effect at edge *l* + 1 and its capture pulse is in cycle
  *l* + *P_d*, so the capture edge is *P_d* periods after the launch edge.

Registers
---------

The APB slave has no wait states. A transfer whose access phase is in cycle *a* takes effect at the
end of cycle *a*. Reads return the value in cycle *a*. Every register is 32 bits, written whole.
Unlisted bits read 0 and ignore writes.

Access types: RW read and write, RO read only, W1P write one to pulse (reads 0), W1C write one to
clear. A write to an RO register or to an unmapped address, and a read of an unmapped address, gets
PSLVERR with no effect and read data 0. Addresses whose bits 1:0 are not zero are unmapped.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x504C4253
     - Block identifier
   * - 0x004
     - ``CAPABILITY``
     - RO
     - build
     - [0] ``HOLD_LATCH_EN``, [1] ``DECOMP_EN``, [2] ``MASK_EN``, [3] TDR present,
       [11:8] ``SE_PIPE_STAGES``, [15:12] ``HU_PIPE_STAGES``, [19:16] number of domains (4),
       [31:24] checkpoint depth (32)
   * - 0x008
     - ``CTRL``
     - W1P
     - 0
     - [0] START, [1] ABORT, [2] APPLY. If ABORT is set, the other bits are ignored. START and
       APPLY in one write are both requested, and each has its usual outcome.
   * - 0x00C
     - ``TEST_MODE``
     - RW
     - 0
     - [0] test mode request
   * - 0x010
     - ``STATUS``
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] PASS, [3] FAIL, [4] ABORTED, [5] TM_ACTIVE, [6] TM_READY,
       [7] APPLY_PENDING, [8] CHECKING
   * - 0x014
     - ``ERROR``
     - RO
     - 0
     - [7:0] code of the last refused request (see Errors), cleared when IRQ_STATUS.ERROR is
       cleared
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] DONE, [1] ERROR, [2] ABORTED, [3] INTERVAL
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x020
     - ``CFG_MODE``
     - RW staged
     - 0x00000010
     - [1:0] launch mode (0 LOC, 1 LOS, 2 ES, 3 reserved), [7:4] divider D, [8] stagger,
       [9] per-pattern masks, [12] top-up, [13] channel scan-out, [14] compare,
       [18:16] ``SE_SETTLE``, [22:20] ``HU_SETTLE``
   * - 0x024
     - ``CFG_DOMAIN``
     - RW staged
     - 0x0000000F
     - [3:0] domain enables, [9:8] *P_0* - 1, [11:10] *P_1* - 1, [13:12] *P_2* - 1,
       [15:14] *P_3* - 1
   * - 0x028
     - ``CFG_CHAIN``
     - RW staged
     - 0x00000100
     - [8:0] chain length *L* (shifts per load, 1 to 256)
   * - 0x02C
     - ``CFG_PATTERNS``
     - RW staged
     - 0x00000001
     - [23:0] pattern count *N* (at least 1)
   * - 0x030
     - ``CFG_INTERVAL``
     - RW staged
     - 0x00000200
     - [15:0] interval length *IL* in patterns (at least 1)
   * - 0x034, 0x038
     - ``CFG_SEED_LO``, ``CFG_SEED_HI``
     - RW staged
     - 0x00000001, 0
     - Generator seed, bits 31:0 and 63:32
   * - 0x040 to 0x05C
     - ``STATIC_MASK0`` to ``STATIC_MASK7``
     - RW staged
     - 0
     - Word *i* masks chains 32 *i* to 32 *i* + 31 (bit *b* is chain 32 *i* + *b*). Reads 0 and
       ignores writes without ``MASK_EN``.
   * - 0x060, 0x064
     - ``SIG_LO``, ``SIG_HI``
     - RO
     - 0
     - Signature of the last closed interval. Reading SIG_LO copies bits 63:32 into the port's
       holding register, which SIG_HI returns. START does not clear it.
   * - 0x068, 0x06C
     - ``MISR_LO``, ``MISR_HI``
     - RO
     - 0
     - Live MISR, read coherently in the same way. A read in cycle *a* includes every compacted
       strobe up to cycle *a* - 3 and none after it.
   * - 0x070, 0x074
     - ``CYCLES_LO``, ``CYCLES_HI``
     - RO
     - 0
     - Run cycle counter, read coherently in the same way
   * - 0x078
     - ``PATTERN``
     - RO
     - 0
     - [23:0] capture events finished in the current or last run (see Run timeline)
   * - 0x07C
     - ``RESULT``
     - RO
     - 0
     - [5:0] failing interval count (saturates at 63), [12:8] first failing interval (0 until a
       failure is recorded in the run),
       [15] first failing interval valid, [20:16] index of the last closed interval
   * - 0x100 to 0x1FC
     - ``CHECKPOINT``
     - RW
     - undefined
     - Expected signature of interval *k*: bits 31:0 at 0x100 + 8 *k*, bits 63:32 at
       0x104 + 8 *k*. A write while BUSY or CHECKING gets PSLVERR with no effect.

Each port (APB and TDR) has its own holding register for each of SIG, MISR and CYCLES. A read of
an ``_HI`` word returns the holding register, which is what the last read of the matching ``_LO``
word on that port copied. The holding registers reset to 0.

The checkpoint table is not reset. Software writes it before a run that compares. A checkpoint
write whose access phase is in the cycle before a reset edge still lands. RESULT[20:16] and SIG
keep their values at START until the next interval signature. Without ``MASK_EN`` a
``STATIC_MASK`` write still gets the configuration lock (PSLVERR and ``CFG_LOCKED``).

Configuration
-------------

The ``CFG_*`` and ``STATIC_MASK*`` registers form the staged configuration. Software writes them in
any order. The block runs on an active copy, which resets to the staged reset values (so the settle
windows are 0 until the first START):

* START copies every staged field into the active copy.
* APPLY copies the pattern-level fields at the next pattern boundary, all in one cycle.

Run-level fields take effect only at START: chain length, pattern count, interval length, seed,
top-up, channel scan-out and compare. Pattern-level fields: launch mode, divider, domain enables,
spacings, settle windows, stagger, per-pattern masks and the static mask.

The launch mode is a pattern-level field that APPLY may not change. An APPLY whose staged launch
mode differs from the active one is refused with ``MODE_INVALID``, because a switch between ES
and the other modes would need a hold-update transition that no capture event leaves room for.

While a START check runs (STATUS.CHECKING) or an APPLY is pending (STATUS.APPLY_PENDING), a write
to any staged register gets PSLVERR, has no effect, and sets error ``CFG_LOCKED``. So a copy can
never take a half-written configuration.

START
  A START write in cycle *a* starts the check. Run cycle 0 is cycle *a* + 1. CHECKING is set in
  run cycles 0 to 2, and the result is known in run cycle 2. If START was refused, the run does not
  begin. Otherwise the active copy is loaded at the end of run cycle 2 and BUSY is set from run
  cycle 3. DONE, PASS, FAIL and ABORTED clear and ``o_done``, ``o_pass`` and ``o_fail`` fall in
  run cycle 3.

APPLY
  An APPLY write in cycle *a* while BUSY checks the staged pattern-level fields together with the
  active run-level fields. CHECKING is set in cycles *a* + 1 and *a* + 2, and the result is known
  in cycle *a* + 3. If refused, the run goes on with the old configuration. Otherwise
  APPLY_PENDING is set from cycle *a* + 3 until the copy. The copy is made at the end of the next
  pattern boundary *K* with *K* >= *a* + 3 (see the run timeline), and APPLY_PENDING clears in
  cycle *K* + 1. If the run ends first, APPLY_PENDING clears when BUSY clears and nothing is
  copied. An APPLY while not BUSY has no effect. Once an ABORT acts, no APPLY copy is made.

  A START refused with ``START_BUSY`` and an APPLY refused with ``APPLY_PENDING`` start no check
  and leave CHECKING as it is. An APPLY while BUSY and CHECKING (its own check of an earlier APPLY)
  is refused with ``APPLY_PENDING`` like one while APPLY_PENDING is set.

Errors
  A refused START or APPLY written in cycle *a* latches its error code in ERROR and sets
  IRQ_STATUS.ERROR at the end of cycle *a* + 4 for a configuration check result (``START_NO_TM``
  is one) and at the end of cycle *a* + 2 for ``START_BUSY`` and ``APPLY_PENDING``. Both read the
  new value from the cycle after. ``CFG_LOCKED`` is latched at the end of the refused access.

Checks
  The checks run in the order below and the first failing one gives the error code. At APPLY only
  the pattern-level checks run (marked P), against the active run-level fields.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Refused when
   * - 0x01
     - ``START_BUSY``
     - START while BUSY or CHECKING (the START is ignored; the run goes on)
   * - 0x02
     - ``START_NO_TM``
     - START with STATUS.TM_READY or the test mode request low in its access cycle
   * - 0x03
     - ``APPLY_PENDING``
     - APPLY while an APPLY is pending or being checked (the second APPLY is ignored)
   * - 0x04
     - ``CFG_LOCKED``
     - a staged register written while CHECKING or APPLY_PENDING (with PSLVERR)
   * - 0x10
     - ``MODE_INVALID`` (P)
     - launch mode 3, or at APPLY a launch mode other than the active one
   * - 0x11
     - ``NO_HOLD_LATCH`` (P)
     - ES without ``HOLD_LATCH_EN``
   * - 0x12
     - ``NO_DECOMP`` (P)
     - top-up, channel scan-out or per-pattern masks without ``DECOMP_EN``
   * - 0x13
     - ``NO_MASK`` (P)
     - per-pattern masks without ``MASK_EN``
   * - 0x20
     - ``DIVIDER`` (P)
     - D = 0 or D > 8
   * - 0x21
     - ``CHAN_DIVIDER`` (P)
     - D = 1 with top-up, channel scan-out or per-pattern masks
   * - 0x22
     - ``CHAIN_LEN``
     - L < 5 or L > 256 (the early scan enable of a load needs more shift cycles than the
       deepest distribution pipeline, which is 4)
   * - 0x23
     - ``LEN_CHANNEL`` (P)
     - L < 40 with per-pattern masks, or L < 8 with top-up
   * - 0x24
     - ``PATTERN_COUNT``
     - N = 0
   * - 0x25
     - ``INTERVAL_LEN``
     - IL = 0
   * - 0x26
     - ``INTERVAL_COUNT``
     - N > 32 IL (more intervals than checkpoint entries)
   * - 0x27
     - ``DOMAIN_EMPTY`` (P)
     - no domain enabled
   * - 0x28
     - ``SE_SETTLE`` (P)
     - LOS with ``SE_SETTLE`` >= *P_d* for an enabled domain
   * - 0x29
     - ``HU_SETTLE`` (P)
     - ES with ``HU_SETTLE`` >= *P_d* for an enabled domain
   * - 0x2A
     - ``OVERHEAD`` (P)
     - per-pattern overhead above 12 cycles (see Overhead)

Test mode
---------

Test mode is requested by ``TEST_MODE[0]``. Writing the bit in cycle *a* changes the request from
cycle *a* + 1. The switch is carried out in sequence so that no pulse meets a pipeline or settle
window. *S* is the larger of the active ``SE_SETTLE`` and ``HU_SETTLE`` and *Q* the larger of the
two pipeline depths.

Entry (idle, request 0 to 1)
  ``o_clk_gate_en`` is low from cycle *a* + 2. ``o_scan_en`` rises in cycle *a* + 2, so
  ``se_cell`` rises in cycle *a* + 2 + ``SE_PIPE_STAGES``. TM_ACTIVE is set from cycle *a* + 2.
  TM_READY is set from cycle *a* + 2 + *Q* + *S*.

Exit (idle, request 1 to 0)
  TM_READY clears in cycle *a* + 2. ``o_scan_en`` falls in cycle *a* + 2 (hold update is already
  high). ``o_clk_gate_en`` stays low until cycle *a* + 1 + *Q* + *S* and is high from cycle
  *a* + 2 + *Q* + *S*, which is also when TM_ACTIVE clears.

Exit while BUSY
  Clearing the request while BUSY acts as an ABORT written in cycle *a*. When the run has ended
  (BUSY low in cycle *y*), the request of cycle *y* - 1 decides. If it is clear, the exit sequence
  follows as if it had been written in cycle *y* - 2. A later change of the request acts as in
  idle.

  For a START that passes the ``START_NO_TM`` check, a change of the request during the START
  check (run cycles 0 to 2) acts as if it had been written in run cycle 2, so the request of run
  cycle 3 decides. If that request is clear and the START is accepted, the run starts and is
  aborted as by an ABORT that acts from run cycle 4 (*x* = run cycle 4). If it is clear and the
  START is refused, the idle exit follows as if the clear had been written in run cycle 2.

Entry while an exit is in progress, or exit while an entry is in progress, waits for the current
sequence to finish and then starts the opposite one in the first cycle of the state reached, as
if the request had changed in that cycle. An exit followed at once by an entry therefore gives the
gate enables one high cycle, and an entry followed at once by an exit gives TM_READY one high
cycle. Note that TM_READY still reads 1 in the cycle after a clear is written. A START in that
cycle is refused with ``START_NO_TM`` because the request is already clear, and the clear gives
the idle exit of its own write.

Run timeline
------------

A run is a prologue, *N* patterns and a final unload. Run cycle 0 is the cycle after the START
access. *D* is the divider, *L* the chain length, *SE* and *HU* the settle windows and *P_d* the
spacings, all of the pattern being run.

Shift cycles
  A load of *L* shifts takes *L* shift cycles of *D* clocks each. Shift *k* (0 to *L* - 1) of a
  load that starts in cycle *s* has its pulse in cycle *s* + *k D*, the first clock of its shift
  cycle. Every shift pulses all four domains, enabled or not. The cycle after the pulse is the
  second clock of the shift cycle (it exists when *D* >= 2).

Prologue
  Run cycles 0 to 2 are the check. The generator is loaded with the seed at the end of run cycle 3.
  In top-up mode the first channel seed arrives in run cycles 4 to 11. The first shift pulse of the
  run is in run cycle *F*:

  * *F* = 8 in pure BIST and *F* = 16 in top-up mode
  * in ES mode, *F* is increased by *HU*, and ``hu_cell`` of every domain falls in cycle *F* - *HU*

Launch-on-capture (LOC)
  Load shifts at *s* + *k D* for *k* = 0 to *L* - 1. Let *t* be the last. ``se_cell`` of every
  enabled domain falls in cycle *t* + 1. The capture window starts at *B* = *t* + max(*D*, 1 + *SE*).
  Enabled domain *d* has its launch pulse in cycle *B* + *x_d* and its capture pulse in cycle
  *B* + *x_d* + *P_d* (*x_d* from the placement below). ``se_cell`` of the enabled domains rises
  in cycle *B* + *W*. The next load starts at *B* + *W* + *SE*. Hold update stays high.

Launch-on-shift (LOS)
  Normal shifts at *s* + *k D* for *k* = 0 to *L* - 2. The last shift of the load is the launch
  and belongs to the capture window, which starts at *B* = *s* + (*L* - 1) *D*. Disabled domains
  take their last shift in cycle *B*. Enabled domain *d* takes its last shift in cycle *B* + *x_d*
  with ``se_cell`` still high, ``se_cell[d]`` falls in cycle *B* + *x_d* + 1 and the capture pulse
  is in cycle *B* + *x_d* + *P_d*. ``se_cell`` of the enabled domains rises in cycle *B* + *W*.
  The next load starts at *B* + max(*D*, *W* + *SE*). Hold update stays high. The chain scan-ins
  hold the last slice through the window, and the data path takes the last unload slice in cycle
  *B*, before any domain shifts.

Enhanced scan (ES)
  The V1 load shifts at *s* + *k D*, the last in *t1*. ``hu_cell`` of every domain is high in
  cycle *t1* + 1 only (the V1 update). The V2 load starts at *v* = *t1* + max(*D*, 2 + *HU*) and its
  last shift is *t*. ``se_cell`` of the enabled domains falls in cycle *t* + 1. The capture window
  starts at *B* = *t* + max(*D*, 1 + *SE*). For enabled domain *d*, ``hu_cell[d]`` rises in cycle
  *B* + *x_d* + 1 (the launch, at edge *B* + *x_d* + 1) and the capture pulse is in cycle
  *B* + *x_d* + *P_d*. In cycle *B* + *W*, ``se_cell`` of the enabled domains rises and their
  ``hu_cell`` falls. The next V1 load starts at *B* + *W* + max(*SE*, *HU*). ``hu_cell`` is low in
  every shift cycle of the run. Disabled domains get the V1 update and never a launch or a capture
  pulse. The V2 load shifts V1 out, and that unload is not compacted.

Final unload
  After the last pattern, one more load of *L* shifts at *s* + *k D*, the last in *t_f*. It
  unloads the last response. In ES mode ``hu_cell`` of every domain rises in cycle *t_f* + 1.
  The last interval signature is given in cycle *t_f* + 3. DONE, PASS or FAIL, ``o_done`` and
  ``o_pass`` or ``o_fail`` are set, BUSY clears and IRQ_STATUS.DONE is set in run cycle
  *t_f* + 6.

Pattern boundary
  The first cycle of a capture event, *K* = *t* + *D* where *t* is the last shift pulse before it
  (in LOS, *K* = *B*), is the boundary between the pattern that owns the event and the next one.
  A pending APPLY is copied at the end of *K*. The capture event in progress, with its settle
  windows and the gap after it, belongs to the old pattern, and the next pattern's load runs on
  the new fields. The unload of the old pattern's response is masked by the old pattern's masks.
  A copy at the boundary of the last pattern applies to the final unload, which is still masked by
  the old pattern's masks.

Run cycle counter
  CYCLES reads the current run cycle while BUSY. It reads 3 in run cycle 3, counts every cycle and
  stops in the cycle in which BUSY clears, holding that cycle's run cycle number. A refused START
  leaves it unchanged. During the START check (run cycles 0 to 2) CYCLES and RESULT keep their
  values. An accepted START clears RESULT[15:0] at the end of run cycle 2.

Pattern counter
  PATTERN counts a capture event at the end of the last cycle of its window, *B* + *W* - 1, and
  reads the new count from cycle *B* + *W*. A capture event that an abort cuts off before its
  window (*x* < *C*) is not counted. An accepted START clears PATTERN at the end of run cycle 2,
  so it reads 0 from run cycle 3, and a refused START leaves it unchanged.

Domains are placed in the capture window as follows. With stagger off, *x_d* = 0 for every
enabled domain. With stagger on, the enabled domains are placed one by one in order of descending
spacing, ties to the lower domain index. Each takes the smallest *x* >= 0 for which both of its
edges (*x* and *x* + *P_d*) are at least max(*P_d*, *P_e*) cycles away from both edges of every
domain *e* already placed. The window length is *W* = max over enabled *d* of (*x_d* + *P_d*) + 1.

Stagger keeps the edges of different domains apart by at least the longer of their two spacings,
so a path between two domains always gets the time its functional constraint gives it. As an
example, spacings 2, 1, 1, 1 on all four domains give *x* = 0, 4, 6, 8 and *W* = 10. Domain sets
whose window does not fit the overhead limit are refused and must be tested in separate runs.
With stagger off, all enabled domains launch together, so domains with unequal spacings must not
share a path that is timed with more than the shorter spacing.

Overhead
  The overhead of a pattern is its length (first shift pulse of one load to the first shift pulse
  of the next) minus its shift cycles (*L D*, or 2 *L D* in ES):

  * LOC: max(0, 1 + *SE* - *D*) + *W* + *SE*
  * LOS: max(0, *W* + *SE* - *D*)
  * ES: max(0, 2 + *HU* - *D*) + max(0, 1 + *SE* - *D*) + *W* + max(*SE*, *HU*)

  A configuration with an overhead above 12 is refused. For example, LOC at *D* = 1 with four
  domains of spacing 1 and stagger on has *W* = 8. With *SE* = 2 its overhead is 2 + 8 + 2 = 12,
  which is accepted. With *SE* = 3 it is 3 + 8 + 3 = 14, which is refused.

Commit point and abort
  An ABORT written in cycle *a* acts from cycle *x* = *a* + 2. The commit cycle *C* of a capture
  event is the cycle in which its first launch-side change is issued: *B* - 1 in LOC and LOS (the
  first launch pulse or last shift is in *B*), and *B* + 1 - ``HU_PIPE_STAGES`` in ES (the first
  hold-update rise reaches the cells in *B* + 1).

  * If *x* < *C* of the pattern in progress, or no capture event is ahead, there is no pulse of
    any domain from cycle *x* + 1 on. ``o_scan_en`` and ``o_hold_update`` of every domain are
    high from cycle *x* + 1. BUSY clears in cycle *y* = *x* + 1 + *Q* + *S*.
  * If *x* >= *C*, the capture window finishes for every enabled domain and no pulse follows
    it. ``o_scan_en`` of every domain is high from cycle max(*x* + 1, *B* + *W* -
    ``SE_PIPE_STAGES``) and ``o_hold_update`` from max(*x* + 1, *B* + *W* - ``HU_PIPE_STAGES``),
    so at the cells both are high from max(*B* + *W*, *x* + 1 + ``SE_PIPE_STAGES``) and
    max(*B* + *W*, *x* + 1 + ``HU_PIPE_STAGES``), and keep the values of the run before that.
    BUSY clears in cycle *y* = max(*B* + *W*, *x* + 1 + *Q*) + *S*. For *x* <= *B* + *W* - 1 - *Q*
    this means both are high in cycle *B* + *W* and *y* = *B* + *W* + *S*. *S* is taken from the
    active configuration in cycle *x*. Disabled domains get the hold-update rise at *B* + *W* too.

  In both cases ABORTED and IRQ_STATUS.ABORTED are set in cycle *y*, DONE, PASS and FAIL stay low,
  and PATTERN counts the finished windows. No interval closes after cycle *x*, except the LOS
  close in cycle *B* of a window that finishes. A close whose last strobe is in cycle *x* or
  earlier still gives its signature at *t* + 3 and sets IRQ_STATUS.INTERVAL in *t* + 4, even after
  *y*. It is compared only if BUSY is still set in *t* + 3. An ABORT while not BUSY
  has no effect, including during the START check. An ABORT that acts in the final unload or in
  the cycles after it aborts the run, unless it acts in or after the cycle in which BUSY clears.

Data path
---------

Generator
  The generator is a ring generator with a 64-bit state *G*. The flops form a ring in which flop
  *i* takes flop *i* - 1 (flop 0 takes flop 63), and five short feedback connections each add one
  flop to the input of another. One step without injection is

  ``R(G)[i] = G[(i-1) mod 64] xor FB(G)[i]``

  where ``FB(G)[RING_FB_DST[k]] = G[RING_FB_SRC[k]]`` for the five connections *k* and
  ``FB(G)[i]`` = 0 for every other flop.

  .. list-table::
     :header-rows: 1

     * - Connection *k*
       - 0
       - 1
       - 2
       - 3
       - 4
     * - Source flop
       - 13
       - 22
       - 38
       - 48
       - 55
     * - Destination flop
       - 7
       - 15
       - 33
       - 41
       - 48

  The characteristic polynomial of the ring is x^64 + x^58 + x^57 + x^56 + x^51 + x^50 + x^49 +
  x^43 + 1, which is primitive, so the ring runs through every nonzero state. No flop has more
  than one feedback XOR, and no connection spans more than seven flops along the ring. The eight
  channel injectors sit on flops 4, 12, 20, 28, 36, 44, 52 and 60 (``INJECT_POS[i]`` = 8 *i* + 4),
  which have no feedback XOR. The package ``pl_lbist_tables_pkg`` holds these tables together
  with ``PS_TAPS`` and ``COMPACT_COLS`` (see Stimulus and Compactor). The table script generates
  it and refuses to write it unless the polynomial is primitive.

Strobes
  Strobe *j* = 0, 1, 2, ... counts the data-path steps of the run: one for every shift of every
  load, including the final unload. In LOS the last shift of a load is one strobe, in cycle *B*,
  whatever the domains do.

Stimulus
  Let *G_0* be the seed, xored with the prologue channel seed *CS_0* in top-up mode. For every
  strobe *j*:

  * *G'_j* = *G_j* xor *CS_p* if top-up is on and strobe *j* is the first shift of load
    *p* >= 1, else *G'_j* = *G_j*
  * slice *j* for chain *c* is ``G'_j[a_c] xor G'_j[b_c] xor G'_j[c_c]`` with the three taps of
    chain *c* in ``PS_TAPS``
  * *G_{j+1}* = R(*G'_j*) xor INJ(*c_{j-2}*), where *c_m* is the data beat of strobe *m* (0 for
    *m* < 0 and in pure BIST) and INJ puts channel bit *i* on generator bit ``INJECT_POS[i]``

  ``o_chain_si`` shows slice *j* in the cycle of strobe *j*. In LOS it holds the last slice of
  a load from the strobe in cycle *B* through the end of the capture window (*B* + *W* - 1), so
  that every domain takes the same last slice in its own launch slot. In other cycles its value
  is not specified.
  The load numbering *p* counts every load of the run, V1 and V2 loads separately and the final
  unload last.

Chains
  Cell 0 of a chain is at its scan-in. After a load of *L* shifts, cell *i* holds the slice of
  shift *L* - 1 - *i*. Chains can be shorter than *L*.

Unload and masks
  ``i_chain_so`` is sampled in the cycle of every strobe. The unload of load *p* carries the
  response captured before it. It is compacted for every load except the first load of the run
  and the V2 loads of ES. A chain is masked in an unload if it is set in the mask in force at the
  capture of that response: the active static mask in the first cycle (*K*) of that response's
  capture event, ORed with the per-pattern mask loaded with that pattern. A masked chain contributes 0.

Compactor
  Output *o* (0 to 15) of strobe *j* is the XOR of the unmasked scan-outs of the chains whose
  ``COMPACT_COLS`` column has bit *o* set. Every column has weight 3 and all 256 are distinct, so
  one, two or any odd number of wrong unmasked chains in one strobe change at least one output.

MISR
  The MISR is 64 bits. It reads 0 from run cycle 4 and after each interval signature. For every
  compacted strobe, *M* becomes ``R_M(M) xor spread(y)``. ``R_M`` is an internal-XOR shift with
  ``R_M(M)[0] = M[63]`` and ``R_M(M)[i] = M[i-1] xor (MISR_POLY[i] and M[63])`` for *i* = 1 to 63,
  where ``MISR_POLY`` = x^64 + x^63 + x^61 + x^60 + 1 (bit *i* is the coefficient of x^i).
  ``spread(y)`` puts compactor output *o* on
  bit 4 *o*.

Intervals
  Interval *k* holds the responses of patterns *k IL* to *k IL* + *IL* - 1. Its signature is the
  MISR after the last compacted strobe of the load that unloads its last response. If the last
  interval is short (*N* is not a multiple of *IL*), it is closed by the final unload. For a close
  whose last strobe is in cycle *t*, ``o_sig_valid`` is high in cycle *t* + 3 with
  ``o_sig_index`` = *k* and ``o_sig_value`` = the signature, SIG reads it from cycle *t* + 4, and
  the MISR restarts from 0 for the next compacted strobe. IRQ_STATUS.INTERVAL reads 1 from cycle
  *t* + 4, so a clearing write in *t* + 4 meets the event.

Compare
  With compare on, each interval signature is compared with checkpoint entry *k*. A mismatch
  increments the failing interval count and, on the first one, records *k* as the first failing
  interval. RESULT shows the compare of interval *k* from cycle *t* + 6 at the latest. At the end
  of the run PASS is set if the count is 0, else FAIL. With compare off the run ends with PASS.

Channels
--------

The channels are used only with ``DECOMP_EN``. Every beat that the block samples is marked by
``o_chan_in_strobe`` and ``o_chan_in_kind`` in the cycle of the sample. The block takes
``i_chan_in`` into its channel input register at the end of every cycle and uses a beat only from
that register, from the cycle after the sample on.

Within a shift cycle the mask or seed beat is sampled in the first clock, the cycle of the strobe,
and the data beat in the second clock. The seed beats sit in the first clock so that the last seed
beat of a load is in the register when the generator takes the next load's seed, which can be the
cycle right after the last strobe. The data beat follows in the second clock, because the block
knows a strobe only in its own cycle. The stimulus rules count beats by strobe and load, so they
do not depend on these cycles.

The strobe and kind confirm a beat only in the cycle of its sample, which is too late for a tester
to react to. The tester therefore drives every beat for a cycle that it counts from the access
phase of START. A run that uses the channels must be started through APB, because a START through
the test data register is served in one of two cycles (Test data register, Request timing) and
nothing shows which before the first seed beat. The block does not refuse such a START.

Data beats
  In top-up mode, ``i_chan_in`` is sampled in the cycle after every strobe as the data beat of
  that strobe. This includes the strobes of the final unload and the last strobe before an abort.
  In LOS the data beat of the last strobe of a load (in cycle *B*) is sampled in cycle *B* + 1.

Mask beats
  With per-pattern masks, the pattern's load (in ES the V2 load) carries 32 mask beats in the
  first clock of shift cycles 0 to 31. Beat *b* gives mask bits 8 *b* to 8 *b* + 7 (bit *i* of
  the beat is chain 8 *b* + *i*).

Seed beats
  In top-up mode, every load except the final unload carries the channel seed of the next load in
  the first clock of shift cycles *K0* to *K0* + 7, where *K0* = 32 with per-pattern masks and 0
  without, in every load including the V1 loads of ES. *K0* follows the per-pattern-mask field
  of the pattern whose load carries the beats. Seed beat *b* gives bits 8 *b* to
  8 *b* + 7 of *CS*. The seed of the first load arrives in run cycles 4 to 11 in the same order.
  An abort that acts from a cycle *x* within them ends these beats: the beats up to cycle *x* are
  sampled and none after it.
  The final unload carries neither mask beats nor seed beats. In LOS the first clock of the last
  shift cycle (*L* - 1) is the strobe in cycle *B*, whatever the launch slots.

  In a shift cycle that carries both, the mask or seed beat therefore comes before the data beat.
  For example, a top-up load at *D* = 2 without per-pattern masks whose first strobe is in cycle
  *s* samples seed beat 0 in *s*, data beat 0 in *s* + 1, seed beat 1 in *s* + 2, data beat 1 in
  *s* + 3, and so on.

Scan-out
  With channel scan-out on, every compacted strobe in cycle *t* sends compactor outputs 0 to 7 in
  cycle *t* + 3 and outputs 8 to 15 in cycle *t* + 4, with ``o_chan_out_valid`` high in both.
  In every other cycle ``o_chan_out`` is 0 and the valid is low.

Interrupts
----------

IRQ_STATUS bits are set by the events named above and cleared by writing 1. If an event and a
clearing write meet in one cycle, the bit stays set. ``o_irq`` is high when a bit is set in both
IRQ_STATUS and IRQ_ENABLE. It comes from a flop, one cycle after the status changes.
IRQ_STATUS.DONE and IRQ_STATUS.ABORTED read 1 from the cycle in which STATUS.DONE or
STATUS.ABORTED is set.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - START while BUSY or CHECKING
     - ignored, error ``START_BUSY``
   * - ABORT and START or APPLY in one write
     - ABORT is taken, the others are ignored
   * - ABORT while idle or CHECKING
     - no effect
   * - APPLY while pending, or while its check of an earlier APPLY runs
     - ignored, error ``APPLY_PENDING``
   * - staged write while CHECKING or APPLY_PENDING
     - PSLVERR, no effect, error ``CFG_LOCKED``
   * - checkpoint write while BUSY or CHECKING
     - PSLVERR, no effect
   * - test mode cleared while BUSY
     - abort, then the exit sequence
   * - interrupt event and W1C in one cycle
     - the bit stays set
   * - two errors in one cycle
     - a configuration check result (``START_NO_TM`` included) is kept before ``START_BUSY``,
       ``START_BUSY`` before ``APPLY_PENDING``, and every one of them before ``CFG_LOCKED``
   * - APB and TDR access in one cycle
     - APB first, the TDR access in the next cycle without an APB access phase, whatever its
       address; two writes to one register land in that order
   * - SIG_LO read and interval close in one cycle
     - the read returns the old signature and copies the old high word

Resets
------

``i_rst_n``
  A low ``i_rst_n`` sampled at edge *e* puts every output to its reset value from edge *e* on:
  functional values on the per-domain outputs, ``o_pready`` low, everything else 0. A run in
  progress ends with no status. The distribution pipelines in the partition reset with it. If the
  first edge at which ``i_rst_n`` is sampled high is *e*, ``o_pready`` is high from edge *e* + 2,
  and the first access can have its access phase in that cycle.

  A reset in test mode changes ``se_cell`` and ``hu_cell`` to functional values in the same cycle
  in which the gate enables go high, so pulses can fall into settle windows right after it. This
  exception is deliberate. The gate enables must be high in reset to keep the functional partition
  clocked, and the partition state is void after an interrupted test. No pulse is ever cut short.

``i_trst_n``
  Must be asserted once after power-on before the TCK side is used. It is sampled at the rising
  edges of ``i_tck``, so TCK must run while it is low, and it must be low over at least one rising
  edge. Resets the TCK side only: the shift register, the pending request and the sticky flags. A
  request that the ``i_clk`` side has already started finishes there, and its answer is dropped.

Test data register
------------------

The test data register gives the TAP access to the same register file as APB. It is selected by
``i_tdr_select`` and shifts LSB first between ``i_tdi`` and ``o_tdo``. The word is 47 bits.

Request word, shifted in:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - op: 0 no-op, 1 read, 2 write, 3 no-op
   * - 2
     - tag
   * - 14:3
     - byte address
   * - 46:15
     - write data

Response word, captured:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - done
   * - 1
     - error (the access got PSLVERR)
   * - 2
     - busy
   * - 3
     - overrun (sticky)
   * - 4
     - clock side was reset (sticky)
   * - 5
     - tag of the answered request
   * - 14:6
     - 0
   * - 46:15
     - read data

Update-DR hands a read or write to the ``i_clk`` side through a four-phase handshake: a request
level beside a held data bus, answered by an acknowledge level beside a held answer bus, each level
crossing through two-flop synchronizers. The request is taken at the rising TCK edge that leaves
Update-DR. Capture-DR loads the response. Done is set if a request has been answered since the
last capture, and error, tag and read data then belong to the latest answered request. Busy is set
if a request is in flight. Both are set when an answer was not captured before the next request
was taken, and the tag tells which request the answer belongs to. An Update-DR that is dropped is
no request and leaves both as they are. Error, tag and read data read 0 unless done is set, and
the read data of a write is 0. No-op words (op 0 and 3) never start an access or set
overrun.

An Update-DR while a request is in flight is dropped and sets the sticky overrun flag. A request
is in flight from the Update-DR that takes it to the edge that takes its answer, including the
time it waits to raise its level (see Back-to-back requests), and an Update-DR at the very edge
that takes the answer is dropped too. At 40 MHz TCK and 320 MHz ``i_clk`` the answer is back
before the next Update-DR of any scan that shifts at least two bits, so overrun is seen only when
``i_clk`` is stopped or much slower, or after scans of at most one bit. For example, a scan that
shifts no bit right after a one-bit scan whose word was a write has its Update-DR at the edge
that takes that write's answer, and it is dropped with overrun. The
clock side is down from an ``i_clk`` reset until it has seen, after the reset, the TCK side
acknowledge the reset with the request line idle, so a held request is never run twice. The TCK
side sees the clock side come back up at most eight TCK periods after ``i_rst_n`` rises (at 40 MHz
TCK and 320 MHz ``i_clk``). The clock-side-reset flag is set while the TCK side sees the clock
side down. A capture in that time reports the flag and leaves it set, and the first capture after
it reports the flag and clears it, as any capture clears overrun. So a short ``i_clk`` reset may
be reported by more than one capture. The first capture after power-on reports it if ``i_trst_n``
has risen before ``i_rst_n``. An ``i_clk`` reset may go unreported if ``i_trst_n`` is low at a
rising TCK edge after ``i_rst_n`` rises and before the TCK side sees the clock side up. ``i_trst_n``
alone clears the flag. An Update-DR while the TCK side sees the clock side down is dropped without
overrun. An access that finished just before an ``i_clk`` reset may still be reported done, and that
capture or a later one also reports the reset.

Request timing
  Let *u* be the rising TCK edge at which the request level rises, and *r* the first rising
  ``i_clk`` edge after *u* (so cycle *r* follows the ``i_clk`` cycle in which *u* falls). Edge *u*
  is the edge that leaves Update-DR, except for the back-to-back case below. The synchronizer
  shows the level to the ``i_clk`` side from cycle *r* + 1, or from cycle *r* + 2 if it resolves
  one edge late, and that is the only uncertainty. The access is served (the register is read or
  written) in the next cycle, *r* + 2 or *r* + 3. A CHECKPOINT read is served one cycle later,
  in *r* + 3 or *r* + 4, because the word is fetched from the table first. If APB has an access
  phase in the cycle that would serve the request, the request is served in the cycle after it,
  which never has one. Every request is therefore served in one of cycles *r* + 2 to *r* + 5.

  A request served in cycle *s* acts exactly as an APB transfer whose access phase is cycle *s*.
  A write takes effect at the end of cycle *s*, and a read returns the value in cycle *s*. So a
  read of MISR_LO includes every compacted strobe up to cycle *s* - 3 and none after it, a read
  of CYCLES_LO returns the run cycle counter of cycle *s*, and a read of STATUS returns its bits
  in cycle *s*. MISR_HI, CYCLES_HI and SIG_HI return the high word of cycle *s'*, where *s'* is
  the serve cycle of the last TDR read of the matching ``_LO`` word since the last ``i_clk``
  reset, and 0 if there was none. ``i_trst_n`` leaves these words as they are. A CHECKPOINT read
  fetches its word in cycle *s* - 1, and an APB write to the same entry in that cycle is
  forwarded, so the read still returns the word of cycle *s*.

Answer timing
  The acknowledge rises at the end of cycle *s* and crosses two TCK flops. At 40 MHz TCK and
  320 MHz ``i_clk`` it is always up before edge *u* + 1, so the answer is taken at edge *u* + 3.
  A Capture-DR that leaves at edge *u* + 3 or later reports done, which needs at least one TCK
  cycle in Run-Test/Idle after Update-DR. On the shortest path (Update-DR, Select-DR-Scan,
  Capture-DR) the capture leaves at edge *u* + 2 and reports busy, and the tester polls with
  no-op words, which return the answer once it is there.

Back-to-back requests
  The request level does not rise while the TCK side still sees the acknowledge of the previous
  request. If the previous answer was taken at edge *A*, the level rises at the later of the edge
  that leaves Update-DR and edge *A* + 3 (at 40 MHz TCK and 320 MHz ``i_clk``). This delays a
  request only when its Update-DR leaves at most five TCK edges after the previous request's
  edge *u*, with at most one bit shifted, so a request whose word was shifted in whole is never
  delayed.

``o_tdo`` is bit 0 of the shift register and changes after the rising TCK edge. The TAP retimes
it on the falling edge, as IEEE 1149.1 requires.

Note that a TAP reset by five TMS ones from Shift-DR or Pause-DR passes Update-DR, so the partly
shifted word is taken as a request. Testers should leave a DR scan through Update-DR with a whole
word, or shift a no-op word first.
