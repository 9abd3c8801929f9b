Passau scan network design note
===============================

The network is one ring of registered bus stages. Every node looks at the word on its input, and
writes the word, changed only in its own bits, into its output register, so a node adds exactly
one cycle and no node needs to stall. The host at the ring's head is the only part that decides
what enters the ring, and it knows the length of every frame it admits from the header alone, so
it can pace gaps, count words in flight and switch sources without looking at the next ``sof``.

Units and files
---------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Contents
   * - Package
     - ``psn_pkg``
     - Frame types, header fields, node and host register maps, error codes
   * - Node frame engine
     - ``psn_frame_engine``
     - Header decode and parity, frame length, truncation, ENUM, WRITE and READ, the node's
       address, and the bit position of every payload word within its packet
   * - Scan node
     - ``psn_scan_node`` and its parts
     - Slice extraction and insertion, shift pulses, capture procedures, compare and unload
   * - Repair node
     - ``psn_repair_node``
     - Repair chain shift, update and capture pulses, recirculation
   * - Bus stage, test clock cell
     - ``psn_bus_stage``, ``psn_test_clock_cell``
     - One bus register; a clock gate per clock and a glitch-free mux
   * - Host
     - ``psn_host_top`` and its parts, ``psn_fifo``
     - Admission, frame decode, gaps, flow control, route FIFO, flush, ENUM result, APB file
   * - Repair controller
     - ``psn_repair_ctrl`` and its parts, ``psn_repair_map_pkg``
     - Fuse reader, image checks, chain loads, readback, soft repair
   * - Reference ring
     - ``psn_ring``
     - Host, six nodes and their bus stages

The primitive wrappers of Passau-LBIST (``pl_lbist_sync2``, ``pl_lbist_rst_sync``,
``pl_lbist_clk_gate``, ``pl_lbist_ram``) are shared, so the scan network's file list names them.

Host and repair controller
--------------------------

The repair controller sits inside the host and talks to it through these signals (controller
side names). It takes the host's ``W`` and ``MAX_RING_LATENCY`` as parameters, the second for its
lost-return timer, and ``o_rb_count`` is 32 bits wide, as ``RB_COUNT`` is.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``o_ring_request``
     - out
     - The controller wants the ring; held until it is done
   * - ``i_ring_granted``
     - in
     - High in each cycle whose offered word is admitted in the next cycle: from the cycle in
       which the change takes effect, except while the host flushes or a gap runs
   * - ``o_word_vld``, ``o_word_sof``, ``o_word_data``
     - out
     - Offered word, admitted in the next cycle while granted
   * - ``i_ret_vld``, ``i_ret_sof``, ``i_ret_data``
     - in
     - A word returned to the controller, one cycle after it was on ``i_ring``
   * - ``i_cmd_fuse``, ``i_cmd_readback``, ``i_cmd_soft``
     - in
     - One-cycle command pulses from ``REPAIR_CMD``
   * - ``i_auto_start``
     - in
     - One-cycle pulse when the first flush after reset ends with ``i_repair_auto`` high
   * - ``i_fuse_timeout``
     - in
     - ``FUSE_TIMEOUT``
   * - ``o_fuse_req``, ``o_fuse_addr``, ``i_fuse_ack``, ``i_fuse_data``
     - 
     - The fuse port, passed straight to the host's ports
   * - ``i_buf_rd_en``, ``i_buf_rd_addr``, ``o_buf_rd_data``
     - 
     - APB read of the buffer window; data in the next cycle
   * - ``o_state``, ``o_error``, ``o_records``, ``o_rb_count``, ``o_rb_crc``
     - out
     - ``REPAIR_STATUS``, ``RB_COUNT`` and ``RB_CRC`` fields
   * - ``o_done_pulse``, ``o_error_pulse``
     - out
     - One-cycle pulses that raise ``REPAIR_DONE`` and ``REPAIR_ERR``
   * - ``o_repair_fail``
     - out
     - The block's ``o_repair_fail``
   * - ``o_refused``
     - out
     - ``REPAIR_STATUS`` bit 2, a command refused since the last run started

Commands reach the controller in the cycle after the ``REPAIR_CMD`` access, as one-cycle pulses
next to the automatic start. In that cycle we take the automatic start first, then fuse,
readback and soft, and the first one starts its run if none is active. Every other pulse of the
cycle, and every pulse while a run is active, is refused: it sets ``o_refused`` and gives one
``o_error_pulse``. The refusal wins over the clear that a start does, so a write of 0x6 with no
run active starts a readback and still leaves bit 2 set. We refuse rather than queue because
software can always write the command again after the run, and a dropped bit would be invisible
to it.

A step that waits sees its awaited word on ``i_ret`` one cycle after it was on ``i_ring``, offers
the next word one cycle later, and the host admits it in the cycle after that, which gives the
three cycles of the specification.

The sequencer (``psn_repair_seq``) sends a run as a fixed list of steps: ENUM, the identity READ
of each mapped node, and then per chain the WRITE of ``CTRL`` = 3, in a readback the WRITE of
``RCMD``, the paced LOAD, a READ of the node's ``CTRL`` and the WRITE of ``CTRL`` = 0. It counts
the words in flight, and a step that waits ends with the return that brings the count to zero.
The last 32 bits of that return are the slot of the READ just sent, so the identity checks and the
``CTRL`` check look at the same place.

We read ``CTRL`` back after every LOAD because a node reset alone is otherwise invisible to the
controller. The node comes back with ``CTRL`` = 0 and no address, the rest of the LOAD and its
update pass it by, and yet every word returns. A slot other than 3 ends the run with code 14 in the
cycle in which the return is seen, so that READ is the run's last frame, nothing more goes out,
and the chains before it keep their update. A node reset long enough to drop a word gives code 13
instead, because the count in flight never reaches zero. The check makes each chain's step longer
by 64/``W`` + 2 + *L* cycles, where *L* is the ring latency (18 cycles at ``W`` = 16 on the
reference ring). In a readback the collector copies its records into the buffer only after the last
return of a run that passed, so a failed readback leaves the buffer, ``RB_COUNT`` and ``RB_CRC`` as
they were.

A reset of the controller ends a run in any phase. Every control register goes back to idle, and
the host drops the returns of the frames sent before the reset, so the next run starts from a
count of zero.

Node frame engine
-----------------

Every node contains one ``psn_frame_engine``. It follows each frame from its first word, so it
knows from the header alone where the frame ends, and it owns the bus output register. It decodes
the header while its last word is on the input and hands the fields to the node in that same
cycle, because the node's registered outputs must change from the next cycle. ENUM, WRITE and
READ are served here, together with the ``ID`` and ``ADDR`` registers, and the node only sees a
write strobe and a register index to read. The ENUM count sits in bits 5:0, so the engine takes
its address from the first bus word of the count word, also at ``W`` = 16.

For a LOAD, the engine registers the product *K* *P* at the end of the header and counts the
payload bits left, so the last word and its number of payload bits are known without a divider
and without a stall. It also keeps the packet index and the bit position within the packet of
bit 0 of the next two payload words. The node builds its per-word selects and masks from the
second of these one word ahead, so the path from ``i_bus_data`` to ``o_bus_data`` is only the
insertion mux. The positions assume *P* of at least ``W`` (one packet boundary per word at
most), which is the only case in which a scan node takes part in a LOAD.

As an example at ``W`` = 16 with *P* = 20, payload word 0 starts at packet 0, bit 0, word 1 at
packet 0, bit 16, and word 2 at packet 1, bit 12.

Parameters:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
   * - ``W``
     - Bus data width, 16 or 32
   * - ``NODE_TYPE``
     - Bits 7:0 of ``ID`` (``NODE_TYPE_SCAN`` or ``NODE_TYPE_REPAIR``)
   * - ``ID_CHANNELS``
     - Bits 15:8 of ``ID`` (``N_CH`` in a scan node, 0 in a repair node)

Ports. Cycle *h* is the cycle in which a header's last word is on ``i_bus_*``, and a payload
word's cycle is the cycle in which that word is on ``i_bus_*``. Outputs marked "comb." are
combinational from the bus input in that cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
     - Valid
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Clock and the node's synchronized reset
     - 
   * - ``i_bus_vld``, ``i_bus_sof``, ``i_bus_data``
     - in
     - 1, 1, ``W``
     - Bus from the previous part
     - 
   * - ``o_bus_vld``, ``o_bus_sof``, ``o_bus_data``
     - out
     - 1, 1, ``W``
     - Bus output register, idle in reset
     - Every cycle
   * - ``o_sof``
     - out
     - 1
     - A word with ``sof`` is on the input (comb.)
     - That cycle
   * - ``o_trunc``
     - out
     - 1
     - That ``sof`` cut an open frame, header or payload (comb.)
     - That cycle
   * - ``o_hdr_vld``
     - out
     - 1
     - The last word of a good header is on the input (comb.)
     - *h*
   * - ``o_hdr_err``
     - out
     - 1
     - The last word of a bad header is on the input (comb.)
     - *h*
   * - ``o_hdr_type``
     - out
     - ``frame_type_e``
     - ``TYPE`` (comb.)
     - *h*
   * - ``o_hdr_mine``
     - out
     - 1
     - ``ADDR`` is broadcast or the node's own valid address (comb.)
     - *h*
   * - ``o_hdr_bcast``
     - out
     - 1
     - ``ADDR`` is broadcast (comb.)
     - *h*
   * - ``o_hdr_gap``
     - out
     - 16
     - ``GAP`` (comb.)
     - *h*
   * - ``o_hdr_first``, ``o_hdr_last``, ``o_hdr_update``, ``o_hdr_recirc``
     - out
     - 1
     - LOAD flags (comb.)
     - *h*
   * - ``o_hdr_k``, ``o_hdr_p``
     - out
     - 16, 12
     - ``K`` and ``P`` (comb.)
     - *h*
   * - ``o_pay_vld``
     - out
     - 1
     - A LOAD payload word is on the input (comb.), for every LOAD with a good header
     - Payload word
   * - ``o_pay_first``, ``o_pay_last``
     - out
     - 1
     - It is the first or the last payload word
     - Payload word
   * - ``o_pay_bits``
     - out
     - clog2(``W`` + 1)
     - Payload bits in the word, ``W`` except in the last word
     - Payload word
   * - ``o_pay_pkt``, ``o_pay_pos``
     - out
     - 16, 12
     - Packet index and bit position within the packet of the word's bit 0, for *P* >= ``W``
     - Payload word
   * - ``o_ahead_vld``
     - out
     - 1
     - ``o_ahead_pkt`` and ``o_ahead_pos`` hold the position of the next payload word (comb.)
     - *h* of a LOAD, payload word
   * - ``o_ahead_pkt``, ``o_ahead_pos``
     - out
     - 16, 12
     - Packet index and bit position of the next payload word's bit 0 (0 and 0 in *h*)
     - With ``o_ahead_vld``
   * - ``i_ins_mask``, ``i_ins_data``
     - in
     - ``W``
     - Bits of the payload word that the node replaces, and their values. The mask must be 0
       outside ``o_pay_vld``.
     - Payload word
   * - ``o_wr_en``
     - out
     - 1
     - A WRITE to this node, or broadcast, has its last data word on the input (comb.). The
       register takes ``o_wr_data`` at the end of this cycle.
     - Last data word
   * - ``o_wr_idx``, ``o_wr_data``
     - out
     - 8, 32
     - ``REG`` and the data word
     - With ``o_wr_en``
   * - ``o_rd_idx``
     - out
     - 8
     - ``REG`` of the current frame
     - From *h* + 1 to the frame's end
   * - ``i_rd_data``
     - in
     - 32
     - Value of the node's register ``o_rd_idx``, 0 for ``ID``, ``ADDR`` and unknown indices. It
       is taken in the cycle of the first slot word.
     - First slot word
   * - ``o_addr``, ``o_addr_vld``
     - out
     - 6, 1
     - The node's address and whether it holds one
     - From the cycle after the first bus word of an ENUM count word

The engine's assertions check that only the node's inserted bits, the ENUM count bits and the READ
slot differ between input and output, that ``vld`` and ``sof`` pass unchanged, and that the node
inserts nothing outside a LOAD payload word.
