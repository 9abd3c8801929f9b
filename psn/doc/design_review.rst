Passau scan network design review
=================================

The architecture was reviewed before any design work by a reviewer who had only the
requirements and the plan (findings N1 to N6). The interface specification, which fixes every
cycle, was then reviewed the same way (findings P1 to P22). Each finding was checked, and the
plan or the specification was fixed. The last column names the test or run that covers it.

Architecture
------------

.. list-table::
   :header-rows: 1

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - N1
     - high
     - Unload at W = 16, P = 16, K = 4: packet *k*'s response field passed the node in the cycle
       of the shift that makes its value, so the packets returned c0, c0, c1, c2.
     - Compare mode compares late, so any P of at least W works. Unload needs P of at least
       3 W - 1 (Scan node, Unload mode), and a smaller P is a configuration error.
     - ring test ``unload_min_p`` (least P and one below, W = 16 and 32), ring test ``load_unload``, ``psn-unit-scan_node``
   * - N2
     - high
     - Nodes on the 400 MHz network clock gated cores whose roots run at 320 MHz: the enable
       changed at random phase and the gate could pass runt pulses.
     - Test clock cell at each core root: glitch-free mux to ``i_clk`` in test mode, every shift
       and single-pulse capture a whole ``i_clk`` cycle, at-speed capture by request and
       acknowledge through two-flop synchronizers.
     - ``psn-unit-clock_cell`` (every pulse counted, no short phase, entry and exit), ring test ``test_mode``
   * - N3
     - high
     - Credit flow control from the latency measured at ENUM overflowed the RX FIFO before the
       first ENUM, miscounted after a host reset, deadlocked on long rings and never started a
       LOAD longer than the RX FIFO.
     - Exact count of words in flight per return, admission word by word, ``MAX_RING_LATENCY``
       with a deeper stream return buffer, and a flush after a host reset.
     - ring test ``apb_before_enum``, ring test ``apb_long_load``, ring test ``stream_rate``, ring test ``host_reset``, ring test ``ring_max_latency``, ``psn-formal`` (``host:credit_prove``)
   * - N4
     - high
     - Handshake capture with settle 4 and G = 40: a late acknowledge or a RESET raised scan
       enable while the core's controller could still pulse, and a stale acknowledge ended the
       next capture.
     - Timeout before the gap ends, request dropped, scan enable held until the acknowledge has
       been low for ``ACK_QUIET`` cycles, busy error meanwhile, RESET paced like CAPTURE.
     - ring test ``handshake_timeout``, ring test ``reset_capture``, ``psn-unit-scan_node``, ``psn-formal`` (``node:settle8_prove``)
   * - N5
     - high
     - A stream that ended on a LOAD and paused left the host, which did not know P, waiting for
       a ``sof`` or splicing an APB frame into the LOAD.
     - P travels in the 64-bit LOAD header, every frame's length follows from its header, and
       the source changes only at a frame end.
     - ring test ``source_switch``, ``psn-unit-host``
   * - N6
     - medium
     - ENUM over 63 nodes wrapped the count, an unpaced LOAD overran a repair node, a ring that
       did not match the repair map loaded nothing and reported success.
     - The count saturates at 63 and the host flags it, a repair node flags an overrun and gives
       no update, the controller reads each mapped node's identity first.
     - ring test ``ring_big``, repair test ``unpaced``, repair test ``node_missing``, repair test ``node_not_repair``, ``psn-formal`` (``node:bus8_prove``, ``node:bus16_prove``)

Interface specification
-----------------------

.. list-table::
   :header-rows: 1

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - P1
     - high
     - Handshake with S = 4 and G = 40: an acknowledge just before the timeout ended the
       procedure after h + G, so the next LOAD met a running capture; at the least G every
       handshake timed out.
     - Timeout at h + G - S - ``MUX_SETTLE`` - 7, which leaves room for the acknowledge to
       fall, and a least handshake length of 2 S + 2 ``MUX_SETTLE`` + 9.
     - ``psn-unit-scan_node`` (at and one below the least length, acknowledge one cycle either
       side of the timeout), ring test ``handshake_timeout``
   * - P2
     - high
     - Unload at W = 16, P = 48 with two idle cycles between a packet's scan-in and response
       words returned the next packet's value.
     - A response bit carries ``i_so`` of the cycle before its word, or of *t_k* + 1 if that is
       earlier, so the value is held across idle cycles.
     - ``psn-unit-scan_node`` (idle cycles between the two words), ring test ``load_unload``
   * - P3
     - high
     - ``o_clk_en``, timed by ``i_clk``, gated the mux output while it carried the running
       functional clock, at test-mode exit and in a handshake.
     - Each clock is gated in its own domain before the glitch-free mux, and the core's
       controller gates its own clock; ``o_clk_en`` stays 0 in a handshake.
     - ``psn-unit-clock_cell``
   * - P4
     - high
     - A node reset during a repair run lost the ENUM's count word, and the controller waited
       for it forever.
     - A waiting step fails with code 13 after 2 ``MAX_RING_LATENCY`` cycles, and the host
       flushes.
     - repair test ``reset_load``, ``psn-unit-repair_ctrl``
   * - P5
     - medium
     - A node reset alone during its chain's LOAD: the chain was not loaded, yet the run
       reported success.
     - After each chain's LOAD the controller reads the node's ``CTRL`` and waits for the slot. A
       node reset clears ``CTRL``, so a slot other than 3 fails the run with code 14, and the
       READ is the run's last frame (interface specification, Loading the chains).
     - ``psn-unit-repair_ctrl`` at W = 16 and 32 (node of chain 0 reset in its load, node of the
       last chain reset, node of chain 1 reset in a readback, CTRL READ return lost, and a
       controller reset in each phase of a run), repair test ``node_reset_load``
   * - P6
     - medium
     - A four-cycle mux settle was shorter than the clock cell's switch for slow functional
       clocks, so the first shift after a handshake could be lost.
     - ``MUX_SETTLE`` is a node parameter, default 12, at least 4 + 2 ceil(*T_func* / *T_clk*).
     - ``psn-unit-clock_cell`` (least ``MUX_SETTLE`` for each random period),
       ``psn-unit-scan_node`` (``MUX_SETTLE`` of 7 and 12)
   * - P7
     - medium
     - A stream word taken in the cycle of the ``CTRL.FLUSH`` access was both admitted and not
       admitted, by two rules.
     - Nothing is taken from *a* + 1, flushing starts at *a* + 2, and the word taken in *a* is
       admitted and its return discarded.
     - ``psn-unit-host``
   * - P8
     - medium
     - A stream that paused for good in mid-frame, with a repair command waiting, left no way
       out.
     - A flush closes the open frame and ends any gap, and is accepted while the controller
       only waits for the ring.
     - ``psn-unit-host``
   * - P9
     - medium
     - ``REPAIR_DONE`` could rise before the last chain's update pulse.
     - The run ends when the last word of its last frame has come back.
     - repair test ``poweron`` (done cycle predicted exactly)
   * - P10
     - medium
     - The repair ENUM's admission cycle contradicted a running gap.
     - The ENUM goes in the first cycle after the change in which no gap runs.
     - Specification only; no test places a gap right before a repair run
   * - P11
     - medium
     - At W = 32 a failing last packet was recorded under the next LOAD's index.
     - ``FIRST_FAIL`` takes the index of the load that carried the packet.
     - ``psn-unit-scan_node`` (back-to-back loads at W = 32)
   * - P12
     - medium
     - Clearing ``TEST_MODE`` or ``ENABLE`` during a handshake had no stated outcome.
     - It ends the capture as a RESET would, then the exit sequence runs if test mode was
       cleared.
     - ``psn-unit-scan_node``
   * - P13
     - medium
     - A fuse acknowledge that never fell hung the controller.
     - The fall is timed out as well (code 7).
     - ``psn-unit-repair_ctrl`` (stuck acknowledge)
   * - P14
     - medium
     - The stream return and RX FIFO counting instants were not given, so ``o_st_tready``
       could not be predicted.
     - A returned word counts from *d* + 1 and a popped word stops counting from *c* + 1.
     - ``psn-unit-host`` (``o_st_tready`` checked every cycle), ring test ``stream_rate``
   * - P15
     - low
     - A ``FAIL`` clear, a ``FAIL_COUNT`` write or a ``SLICE`` write meeting a late compare had no
       stated winner.
     - ``FIRST_FAIL`` is written when ``FAIL`` is clear or being cleared, a ``FAIL_COUNT`` write
       wins, a load uses the configuration at its header.
     - ``psn-unit-scan_node``
   * - P16
     - low
     - A ``CTRL.SRC`` write and a pin word one cycle later had two readings, and a change to the
       pins could land in a running gap.
     - A change is pending from the cycle after the access, and a change to the pins waits for
       the gap.
     - ``psn-unit-host``
   * - P17
     - low
     - A command during a run had no stated effect on that run.
     - It is refused, the run goes on, and ``REPAIR_STATUS`` bit 2 shows it.
     - ``psn-unit-repair_ctrl`` (refused command)
   * - P18
     - low
     - A readback LOAD with ``UPDATE``, and a cut recirculating load, had no stated outcome.
     - Readback sends no ``UPDATE``, and a cut recirculating load stops from the cycle after the
       ``sof``.
     - ``psn-unit-repair_node`` (cuts at the first, last and a random shift)
   * - P19
     - low
     - The buffer window and a soft repair read memory that nobody had written after reset.
     - Every word not written since reset reads 0, in the window and for a soft repair, so a
       soft repair without an image fails as on a wrong magic; write-only registers read 0.
       A failed fuse run used to leave the words after its last one unknown; the controller
       now counts the written words, which always form one prefix.
     - repair test ``soft``, repair test ``readback``, repair test ``fuse_fail_buffer``,
       ``psn-unit-host``
   * - P20
     - low
     - A ring of 63 nodes with a stage after each node exceeded the stream return buffer's
       reach.
     - ``MAX_RING_LATENCY`` is 12 to 125, and the extra nodes have no stages.
     - ring test ``ring_big``, ring test ``ring_max_latency``, ring test ``ring_over_latency``
   * - P21
     - low
     - An ENUM cut inside its count word left a node's address undefined.
     - The node takes its address with the first word of the count word.
     - ``psn-unit-scan_node``, ``psn-formal`` (``a_enum_address``)
   * - P22
     - low
     - The house prefix is ``pl_``, and the scan network's files use ``psn_``.
     - None. The scan network is its own block beside Passau-LBIST, and its architecture names
       its prefix ``psn_``; it shares only the ``pl_lbist_`` wrappers.
     - none
   * - P23
     - medium
     - Of two repair commands in one cycle (two bits of one write, or a command and the automatic
       start) the losing one was dropped without a trace.
     - The losing command is refused like a command during a run, with ``REPAIR_STATUS`` bit 2
       and ``REPAIR_ERR``.
     - repair tests ``auto_command``, ``command_bits`` and ``auto_refused``,
       ``psn-unit-repair_ctrl`` (commands given together)
