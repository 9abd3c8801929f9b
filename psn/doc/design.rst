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
     - One bus register; glitch-free clock mux and gate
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
side names):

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
     - The ring is the controller's, from the cycle after the change takes effect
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

A step that waits sees its awaited word on ``i_ret`` one cycle after it was on ``i_ring``, offers
the next word one cycle later, and the host admits it in the cycle after that, which gives the
three cycles of the specification.
