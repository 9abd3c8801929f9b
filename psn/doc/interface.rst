Passau scan network interface specification
============================================

The Passau scan network carries compressed scan patterns and memory repair data in packets over
one narrow bus that runs as a ring through the partitions of a memory controller. A host at the
ring's head admits frames from tester pins, a stream port, an APB frame FIFO or its own repair
controller, and routes every returned word back to the source that sent it. Scan nodes shift,
capture and compare the scan chains of their cores, and repair nodes shift the repair chains of
the memories. Every part runs on one clock, ``i_clk`` (400 MHz).

This document gives everything that can be seen at the ports and registers of the three tops
(``psn_host_top``, ``psn_scan_node``, ``psn_repair_node``), the bus stage, the test clock cell and
the reference ring ``psn_ring``. Where it states a cycle, the design must meet that cycle exactly,
and the reference model predicts it.

Conventions
-----------

A cycle is one period of ``i_clk``. A signal "in cycle *n*" is its value during that period, and
a registered output that is set "from cycle *n*" was written at the edge that starts cycle *n*.
Every reset is synchronous and active low. Each top has its own reset synchronizer
(``pl_lbist_rst_sync``): the top is in reset from the cycle in which ``i_rst_n`` is low, and
leaves it in the second cycle after ``i_rst_n`` is first seen high, so a reset that ends with
``i_rst_n`` high in cycle *r* leaves the logic running from cycle *r* + 2.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Where
     - Meaning
   * - ``W``
     - 16
     - every part
     - Bus data width, 16 or 32
   * - ``N_CH``
     - 8
     - scan node
     - Scan-in and scan-out channels, 1 to 16
   * - ``REPAIR_EN``
     - 1
     - host
     - The repair controller is built
   * - ``MUX_SETTLE``
     - 12
     - scan node
     - Cycles the node keeps the clock select stable after changing it, at least
       4 + 2 ceil(*T_func* / *T_clk*) for the slowest functional clock of its core (the default
       covers 100 MHz)
   * - ``MAX_RING_LATENCY``
     - 96
     - host
     - Longest ring the host supports, in cycles, 12 to 125
   * - ``EXTRA_NODES``, ``EXTRA_STAGES``
     - 0
     - ring
     - Shape of the reference ring (see Reference ring)

Fixed sizes: TX and RX FIFOs of 32 words each, a stream return buffer of 128 words, a fuse and
readback buffer of 256 words of 32 bits, up to 16 repair chains of up to 64 memories each, and
repair registers of 4 to 32 bits.

The bus
-------

The bus is ``W`` data bits and two sidebands, ``vld`` and ``sof``. Every part that carries it has
the input ports ``i_bus_vld``, ``i_bus_sof``, ``i_bus_data`` and the output ports ``o_bus_vld``,
``o_bus_sof``, ``o_bus_data``. The outputs are registers: a word on the input in cycle *n* is on
the output in cycle *n* + 1. There is no back pressure, and idle cycles (``vld`` low) may come
anywhere. ``sof`` and ``data`` are only meaningful with ``vld`` high, and every part drives them
to 0 when ``vld`` is low. In reset, every bus output is idle, so words that pass a part in reset
are lost (see Resets).

A node changes only the bits of its own slice of a LOAD payload, the count bits of an ENUM count
word and the slot of a READ addressed to it. Every other bit, ``vld`` and ``sof`` pass unchanged.
A bus stage changes nothing.

Frames
------

A frame starts with a word whose ``sof`` is high and consists of a header and a payload. Header
and payload bits are numbered from 0 and sent least significant bit first: bit *b* is in word
*b* / ``W`` of its part, bit position *b* mod ``W``. The header is 32 bits for every type but
LOAD, whose header is 64 bits. Only the first word of a frame has ``sof`` high.

Header fields:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``TYPE``
     - 1 ENUM, 2 WRITE, 3 READ, 4 LOAD, 5 CAPTURE, 6 RESET; every other value is unknown
   * - 9:4
     - ``ADDR``
     - Node address, 63 is broadcast. ENUM, CAPTURE and RESET ignore it.
   * - 17:10
     - ``REG``
     - WRITE and READ: register index
   * - 25:10
     - ``GAP``
     - CAPTURE and RESET: the gap *G* in cycles
   * - 10
     - ``FIRST``
     - LOAD: first load of a test
   * - 11
     - ``LAST``
     - LOAD: last load of a test
   * - 12
     - ``UPDATE``
     - LOAD: update pulse after the load (repair nodes)
   * - 13
     - ``RECIRC``
     - LOAD: recirculating readback (repair nodes)
   * - 29:14
     - ``K``
     - LOAD: packet count, 1 to 65,535
   * - 43:32
     - ``P``
     - LOAD: packet length in bits, 1 to 4,095
   * - 31 (63 for LOAD)
     - ``PARITY``
     - The XOR of every header bit, this one included, is 0

Bits not named for a type are reserved; they are sent as 0 and ignored. A header is bad when its
parity is wrong, its type is unknown, or it is a LOAD with ``K`` or ``P`` of 0.

Frame length, in words, follows from the header alone:

.. list-table::
   :header-rows: 1

   * - Type
     - Payload
     - Words at W = 16
     - Words at W = 32
   * - ENUM
     - one 32-bit count word
     - 4
     - 2
   * - WRITE
     - one 32-bit data word
     - 4
     - 2
   * - READ
     - one 32-bit slot
     - 4
     - 2
   * - LOAD
     - *K* packets of *P* bits, back to back
     - 4 + ceil(*K* *P* / 16)
     - 2 + ceil(*K* *P* / 32)
   * - CAPTURE, RESET
     - none
     - 2
     - 1

The last word of a LOAD payload is padded with zeros above bit *K* *P*. A bad header makes a
frame of the header alone.

A word with ``sof`` high that comes before the end of the current frame ends that frame
(truncation) and starts a new one. Every node that sees it sets its ``TRUNC``, whatever the
frame's type and whether or not the node took part in it. A word with ``sof`` low that comes outside any frame belongs
to no frame, and every node ignores it.

Frame types
~~~~~~~~~~~

ENUM
  Each node takes the count *c* in bits 5:0 of the count word. If *c* is 61 or less, the node
  takes *c* as its address and writes *c* + 1 into those bits. If *c* is 62 or more, the node
  takes no address, drops any earlier address, and writes 63. The host reads the node count from the returned word, so 63
  means more than 62 nodes. The other bits of the count word pass unchanged. The node takes its
  address when the first word of the count word passes it, and it is valid from the next cycle. Before its first ENUM, and after a
  reset, a node has no address and answers only broadcast frames.

WRITE
  The node whose address matches (or every node, for broadcast) writes the data word into the
  register ``REG``. The write takes effect at the end of the cycle in which the last data word is
  on the node's input, so in the following cycle the register holds the new value. Writes to
  read-only or unknown registers are ignored.

READ
  The node whose address matches replaces the slot with the value of register ``REG`` as it was in
  the cycle in which the first slot word is on its input. Unknown registers read 0. A READ to the
  broadcast address, or to an address that no node holds, returns the slot as it was sent.

LOAD
  See Scan node and Repair node. A scan node takes part in broadcast LOADs and in LOADs addressed
  to it. A repair node takes part only in LOADs addressed to it.

CAPTURE
  Every scan node that is in test mode and enabled runs its capture procedure. Repair nodes
  ignore it. A capture procedure must end within *G* cycles, counted from the cycle after the
  header's last word.

RESET
  Every node stops its load or capture (see Scan node and Repair node). Configuration and sticky
  status are kept.

Node registers
--------------

Every node answers READ and WRITE for these register indices. Each register is 32 bits, and
unused bits read 0.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Access
     - Fields
   * - 0
     - ``ID``
     - RO
     - 7:0 node type (1 scan node, 2 repair node), 15:8 ``N_CH`` (scan node) or 0, 31:16 0x5053
   * - 1
     - ``ADDR``
     - RO
     - 5:0 address, 8 address valid
   * - 2
     - ``CTRL``
     - RW
     - 0 ``TEST_MODE``, 1 ``ENABLE``
   * - 3
     - ``STATUS``
     - RW1C
     - 0 ``HDR_ERR``, 1 ``TRUNC``, 2 ``CFG_ERR``, 3 ``CAP_OVERRUN``, 4 ``CAP_TIMEOUT``,
       5 ``BUSY_ERR``, 6 ``FAIL``, 7 ``SHIFT_OVERRUN``

Scan node only:

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Access
     - Fields
   * - 4
     - ``SLICE``
     - RW
     - 11:0 ``OFFSET`` *O*, 20:16 ``N_SI``, 28:24 ``N_SO``
   * - 5
     - ``MODE``
     - RW
     - 1:0 ``RESP`` (0 off, 1 compare, 2 unload, 3 reserved), 4 ``CAP_HS`` (handshake capture),
       10:8 ``SETTLE`` *S*
   * - 6
     - ``FAIL_COUNT``
     - RW
     - 15:0 failing packets, saturating at 65,535; any write clears it
   * - 7
     - ``FIRST_FAIL``
     - RO
     - 15:0 load index, 31:16 packet index of the first failing packet
   * - 8
     - ``LOAD_INDEX``
     - RO
     - 15:0 index of the last load the node took part in

Repair node only:

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Access
     - Fields
   * - 4
     - ``RCMD``
     - WO
     - 0 capture pulse, 1 update pulse; each written 1 gives one pulse

Every register resets to 0. A status bit is set by its event and cleared by writing 1 to it; if
both happen in one cycle, the bit stays set. ``TRUNC`` and ``CAP_OVERRUN`` are set at the end of
the cycle of the ``sof`` that causes them, ``HDR_ERR``, ``CFG_ERR`` and ``BUSY_ERR`` at the end of
the header's last cycle, and ``CAP_TIMEOUT`` at the end of cycle *T*. Every WRITE reaches the registers, in or out of test
mode.

Scan node
---------

Core ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Functional value
     - Description
   * - ``o_si``
     - out
     - ``N_CH``
     - 0
     - Chain scan-ins, registered; channels at and above ``N_SI`` are 0
   * - ``i_so``
     - in
     - ``N_CH``
     - 
     - Chain scan-outs
   * - ``o_se``
     - out
     - 1
     - 0
     - Scan enable, registered
   * - ``o_clk_en``
     - out
     - 1
     - 1
     - Enable of the test clock cell's ``i_clk`` gate, registered
   * - ``o_clk_sel_func``
     - out
     - 1
     - 1
     - Test clock cell select: 1 the core's functional clock, 0 ``i_clk``
   * - ``o_cap_req``
     - out
     - 1
     - 0
     - Capture request to the core's clock controller
   * - ``i_cap_ack``
     - in
     - 1
     - 
     - Capture acknowledge, synchronized in the node by two flops
   * - ``o_test_mode``
     - out
     - 1
     - 0
     - The node is in test mode

In test mode and idle, ``o_se`` is 1, ``o_clk_en`` is 0 and ``o_clk_sel_func`` is 0. A pulse is a
cycle with ``o_clk_en`` high in test mode. The gated core clock gives the core one rising edge at
the end of each pulse cycle, so the core's flops take ``o_si`` and ``o_se`` as they are in that
cycle. The synchronized acknowledge ``ack_s`` in cycle *n* is ``i_cap_ack`` of cycle *n* - 2.

Test mode entry and exit
~~~~~~~~~~~~~~~~~~~~~~~~

A WRITE to ``CTRL`` that changes ``TEST_MODE`` from 0 to 1 and ends in cycle *w* gives
``o_test_mode`` high and ``o_clk_en`` low from *w* + 1, and ``o_clk_sel_func`` low and ``o_se``
high from *w* + 2. A WRITE that changes it from 1 to 0 gives ``o_test_mode`` low, ``o_se`` low and
``o_clk_en`` low from *w* + 1, ``o_clk_sel_func`` high from *w* + 2 and ``o_clk_en`` high from
*w* + 2 + ``MUX_SETTLE``. After either change, a LOAD for the node or a CAPTURE whose header ends
in cycles *w* + 1 to *w* + 2 + ``MUX_SETTLE`` + *S*, with *S* as it is in cycle *w*, is ignored
with ``BUSY_ERR``. Clearing ``TEST_MODE`` or ``ENABLE`` during a capture, or while pulses and compares
of a cut load are still due, ends it as a RESET in cycle *w* would (see RESET), and, if
``TEST_MODE`` was cleared, the exit sequence above then drives the outputs. Packets whose
scan-in ended before the WRITE's ``sof`` still get their pulse and compare. A node drives
the functional values from the cycle after ``i_rst_n`` is first low.

LOAD
~~~~

A scan node takes part in a LOAD when it is in test mode, enabled, idle (no capture running and
not busy), and the LOAD is broadcast or addressed to it. Let *h* be the cycle in which the last
header word is on the node's input. The node's slice of each packet is *S_L* = ``N_SI`` + *R*
bits from bit *O*, where *R* is 2 ``N_SO`` in compare mode, ``N_SO`` in unload mode and 0 with
responses off. At a LOAD or CAPTURE header the node checks, in this order: the test-mode window
(``BUSY_ERR``), test mode and enable (ignored silently when off), a running capture (ignored),
busy (``BUSY_ERR``), then its configuration. The node refuses the LOAD with ``CFG_ERR`` and
ignores it when any of these holds:

* ``N_SI`` is 0 or above ``N_CH``, or ``N_SO`` is above ``N_CH``
* ``RESP`` is 3
* *O* + *S_L* is above *P*
* *P* is below ``W``
* ``RESP`` is unload and *P* is below 3 ``W`` - 1

Within packet *k* (from 0), payload bit *kP* + *O* + *i* is scan-in bit *i* (channel *i*). In
compare mode bit *kP* + *O* + ``N_SI`` + *i* is the expected value of channel *i* and bit
*kP* + *O* + ``N_SI`` + ``N_SO`` + *i* its care bit. In unload mode bit
*kP* + *O* + ``N_SI`` + *i* is the response bit of channel *i*.

Let *t_k* be the cycle in which the word holding the last scan-in bit of packet *k* is on the
node's input. Then ``o_si`` holds packet *k*'s scan-in bits from *t_k* + 1, and cycle *t_k* + 1
is a pulse: one pulse per packet. ``o_se`` stays 1 through the load.

The response of packet *k* is ``i_so`` as it is in cycle *t_k* + 1, the chain ends before pulse
*k* (for the first packet after a capture, the captured values).

Compare mode
  The node compares in cycle *t_k* + 3, or in the cycle after the word that holds packet *k*'s
  last care bit if that is later (idle cycles can delay it), and the result is readable from the
  next cycle. A packet
  fails when a cared bit differs from its expected value. A failing packet sets ``FAIL``,
  increments ``FAIL_COUNT`` (saturating) and, if ``FAIL`` is clear or being cleared in that cycle,
  writes ``FIRST_FAIL`` with the index of the load that carried the packet and *k*. A write to
  ``FAIL_COUNT`` in the same cycle wins over the increment. A load uses ``SLICE`` and ``MODE`` as
  they were at its header. A care bit of 0 masks the bit, so an X on that chain is never seen.

Unload mode
  The node writes into each response bit of packet *k* the value of ``i_so`` in the cycle before
  the word that carries it is on its input, or in cycle *t_k* + 1 if that is earlier. ``i_so``
  holds the value before pulse *k* from *t_(k-1)* + 2 to *t_k* + 1. With *P* of at least
  3 ``W`` - 1, the word comes at least three cycles after *t_(k-1)*, so either way the value is
  the one before pulse *k*, also with idle cycles. With a smaller *P* the value of an earlier
  packet could come out, which is why it is refused (design review, N1).

Load index
  A LOAD with ``FIRST`` that the node takes part in sets ``LOAD_INDEX`` to 0, and every other one
  increments it, saturating at 65,535. The new value is readable from *h* + 1. ``LAST`` has no
  effect in the node.

Truncation
  A ``sof`` before the LOAD's last word ends the load and sets ``TRUNC``. A packet whose last
  scan-in bit came before the cut still gets its pulse, and a packet whose response field came
  whole before the cut is still compared. Nothing else of the load happens.

Capture procedure
~~~~~~~~~~~~~~~~~

Let *h* be the cycle in which the CAPTURE header's last word is on the node's input, and *S* the
settle value. A node in test mode and enabled captures when it is idle. If *G* is below the
node's own least capture length (2 *S* + 1 for a single pulse, 2 *S* + 2 ``MUX_SETTLE`` + 9 for
a handshake), the node sets ``CFG_ERR`` and does not capture.

Single pulse
  ``o_se`` is 0 from *h* + 1, cycle *h* + 1 + *S* is the capture pulse, ``o_se`` is 1 again from
  *h* + 2 + *S*, and the procedure ends with cycle *h* + 1 + 2 *S*.

Handshake (``CAP_HS``)
  ``o_se`` is 0 from *h* + 1 and ``o_clk_sel_func`` is 1 from *h* + 1 + *S*, so the core's root
  takes its functional clock. The request phase starts in cycle *c* = *h* + 1 + *S* +
  ``MUX_SETTLE``: from the first cycle *q* of *c* or later that follows a cycle with ``ack_s`` low,
  ``o_cap_req`` is 1. Let *a* be the first cycle after *q* with ``ack_s`` high. ``o_cap_req`` is 0
  from *a* + 1. Let *b* be the first cycle after *a* with ``ack_s`` low. ``o_clk_sel_func`` is 0
  from *b* + 1, ``o_se`` is 1 from *b* + 1 + ``MUX_SETTLE``, and the procedure ends with cycle
  *b* + ``MUX_SETTLE`` + *S*. ``o_clk_en`` stays 0 throughout.

Core clock controller
  The capture pulses come from the core's own clock controller, which gates its functional clock
  into the test clock cell (``i_func_en``). While ``o_test_mode`` is high it keeps that gate
  closed except for the capture pulses, which it gives only after it has seen ``o_cap_req`` high
  and before it raises ``i_cap_ack``. It raises ``i_cap_ack`` only while it sees ``o_cap_req``
  high, and ``i_cap_ack`` is low from at most four cycles after the first cycle with
  ``o_cap_req`` low.

Timeout
  If no *a* has come by cycle *T* = *h* + *G* - *S* - ``MUX_SETTLE`` - 7, the node sets
  ``CAP_TIMEOUT`` and ``o_cap_req`` is 0 from *T* + 1. With this *T*, a capture that does not time
  out ends by cycle *h* + *G*. The node is busy from then on. It waits for the first cycle *b* of
  *T* + 1 or later such that ``ack_s`` is low in cycles *b* - 3 to *b*, then ``o_clk_sel_func`` is
  0 from *b* + 1, ``o_se`` is 1 from *b* + 1 + ``MUX_SETTLE``, and the node is idle again from
  *b* + 1 + ``MUX_SETTLE`` + *S*. The core's controller may still pulse until it drops its
  acknowledge, and that is why scan enable stays at its capture value until then. A ``sof``
  during this wait sets no ``CAP_OVERRUN``, and a RESET during it changes nothing. The *S* of a
  capture is the one taken at its start.

A ``sof`` that reaches the node while a capture procedure runs sets ``CAP_OVERRUN``. A LOAD or
CAPTURE that starts then is ignored; other frames are served, and a RESET stops the capture.

RESET
~~~~~

Let *r* be the cycle in which the RESET header's last word is on the node's input. A load in
progress was already cut by the RESET's ``sof`` (so ``TRUNC`` is set). A single-pulse capture
whose pulse has not come gets none. ``o_se`` is 1 from *r* + 1 (if it was 0), and the node is
idle from *r* + 1 + *S*. A handshake capture drops ``o_cap_req`` from *r* + 1 and then waits, busy,
exactly as after a timeout (with *r* in place of *T*). This holds at any
point of a handshake capture, also after *b*. A RESET to an idle
node changes nothing. A LOAD for the node or a CAPTURE that starts while the node is busy is
ignored with ``BUSY_ERR``.

Repair node
-----------

Core ports: ``o_rep_shift``, ``o_rep_si``, ``i_rep_so``, ``o_rep_update``, ``o_rep_capture`` and
``o_test_mode``; each output is 0 when the node is not in test mode. The repair chain shifts at
the end of every cycle with ``o_rep_shift`` high, taking ``o_rep_si`` into its first cell;
``i_rep_so`` is its last cell. An update pulse copies the chain into the memories' repair latches
and a capture pulse loads the repair analysis results into the chain.

Chain order
  Memory 0 is next to the scan-in. Memory *m* holds chain cells *s_m* to *s_m* + *len_m* - 1, and
  bit *j* of its repair register is cell *s_m* + *j*. A chain of *L* cells is loaded by a LOAD
  with *K* = 1 and *P* = *L*, whose payload bit *j* ends in cell *L* - 1 - *j*. Payload bit 0 is
  therefore the last bit of the last memory.

Load
  The node takes part in a LOAD addressed to it while in test mode and enabled. Payload word *n*
  on the node's input in cycle *t_n* is shifted in during cycles *t_n* + 1 to *t_n* + *m_n*, one
  bit per cycle from bit 0, where *m_n* is the number of payload bits in the word. A payload word
  that comes less than ``W`` cycles after the node's previous payload word of a load that is not
  recirculating (whether or not that word was shifted, and for a first word, the last word of the
  node's previous LOAD), or while a recirculating shift runs, sets ``SHIFT_OVERRUN`` and is not shifted. With
  ``UPDATE``, the cycle after the last shift is an update pulse, unless the load had an overrun
  or was truncated.

Recirculating load (``RECIRC``)
  The node shifts for *K* *P* cycles from *h* + 1, with ``o_rep_si`` equal to ``i_rep_so`` in the
  same cycle, so the chain ends as it began. Bit *i* of payload word *n* is overwritten with
  ``i_rep_so`` of cycle *h* + 1 + *n* ``W`` + *i*, the value shifted out by that shift. The node
  keeps two words of shifted-out bits, so payload word *n* must reach the node in cycles
  *h* + 1 + (*n* + 1) ``W`` to *h* + 1 + (*n* + 2) ``W``, or later if bit (*n* + 2) ``W`` is never
  shifted. Any other word sets ``SHIFT_OVERRUN`` and passes unchanged. A recirculating LOAD whose
  header ends while the node still shifts for an earlier LOAD is ignored with ``SHIFT_OVERRUN``.

Commands
  A WRITE to ``RCMD`` that ends in cycle *w* gives a capture or update pulse in cycle *w* + 1.

A RESET stops shifting from *r* + 1 and gives no update. Truncation by a ``sof`` in cycle
*h* + *K* *P* or earlier sets ``TRUNC``, stops shifting after the bits already received (for a
recirculating load, from the cycle after the ``sof``), and gives no update. Clearing
``TEST_MODE`` or ``ENABLE`` during a load sets the outputs to 0 at once, so the rest of the load's
shifts and its update never reach the chain.

Test clock cell
---------------

``psn_test_clock_cell`` sits at each scanned core's clock root. Its ports are ``i_clk`` with
``i_clk_en`` (the scan node's ``o_clk_en``), ``i_func_clk`` (the core's free-running functional
clock) with ``i_func_en`` (the gate enable of the core's own clock controller, in that clock's
domain), ``i_sel_func`` (the scan node's ``o_clk_sel_func``), ``i_rst_n`` (held low for at least
two falling edges of ``i_func_clk``) and ``o_core_clk``. Each clock is gated in its own domain by
a clock gate (``pl_lbist_clk_gate``), so an enable never changes at a random phase of the clock
it gates. A glitch-free mux then selects the gated functional clock when ``i_sel_func`` is 1 and
the gated ``i_clk`` otherwise. Each side of the mux is enabled through two flops on the falling
edge of its free-running clock, a side is enabled only after the other side's enable has dropped,
and the ``i_clk`` side grants the functional side by a four-phase handshake, so a select that
changes back in mid-switch never enables both sides. A switch takes up to about two functional
periods and four ``i_clk`` cycles, which ``MUX_SETTLE`` covers. In reset, the mux selects the
functional side. The cell asserts that every high and low phase of ``o_core_clk`` lasts at least
as long as the shorter high phase of its two clocks.

Bus stage
---------

``psn_bus_stage`` is one register of the bus, with its own reset. It changes nothing.

Host
----

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Clock and reset
   * - ``i_tp_vld``, ``i_tp_sof``, ``i_tp_data``
     - in
     - 1, 1, ``W``
     - Tester pins in
   * - ``o_tp_vld``, ``o_tp_sof``, ``o_tp_data``
     - out
     - 1, 1, ``W``
     - Tester pins out (returns of pin frames)
   * - ``o_ring_vld``, ``o_ring_sof``, ``o_ring_data``
     - out
     - 1, 1, ``W``
     - Bus to the first node
   * - ``i_ring_vld``, ``i_ring_sof``, ``i_ring_data``
     - in
     - 1, 1, ``W``
     - Bus back from the last node
   * - ``i_st_tvalid``, ``o_st_tready``, ``i_st_tdata``, ``i_st_tuser``
     - 
     - 1, 1, ``W``, 1
     - Stream in; ``tuser`` is ``sof``
   * - ``o_sr_tvalid``, ``i_sr_tready``, ``o_sr_tdata``, ``o_sr_tuser``
     - 
     - 1, 1, ``W``, 1
     - Stream return; ``tuser`` is ``sof``
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr`` (12), ``i_pwdata`` (32),
       ``i_pstrb`` (4), ``i_pprot`` (3), ``o_pready``, ``o_prdata`` (32), ``o_pslverr``
     - 
     - 
     - APB4
   * - ``o_fuse_req``, ``o_fuse_addr``, ``i_fuse_ack``, ``i_fuse_data``
     - 
     - 1, 8, 1, 32
     - Fuse array read port
   * - ``i_repair_auto``
     - in
     - 1
     - Strap: repair from the fuses after reset
   * - ``o_repair_fail``
     - out
     - 1
     - The last repair, readback or soft repair failed
   * - ``o_irq``
     - out
     - 1
     - Interrupt, high while any enabled cause is pending

Admission
~~~~~~~~~

The host admits at most one word per cycle into the ring. A word is admitted in cycle *n* when it
is on ``o_ring`` in cycle *n*. Every admitted word carries a tag of its source in a route FIFO,
and every valid word returned on ``i_ring`` pops the oldest tag and goes to that source's return:
the output pins, the stream return buffer, the RX FIFO or the repair controller.

Sources, in the order of ``CTRL.SRC``: 0 tester pins, 1 stream, 2 APB TX FIFO. The repair
controller is source 3 and takes the ring when it runs. The active source changes only at a frame
end. A change written to ``CTRL.SRC`` is pending from the cycle after the access, and takes effect
in the first cycle *g* in which no frame of the active source is open after the word on
``o_ring``; a change to the pins also waits until no gap runs, so after a gap that ends in cycle
*n* + *G* the first pin word can be admitted in *n* + *G* + 2. The old source takes nothing after *g*, ``STATUS`` shows the
new source from *g* + 1, and the new source can be admitted from *g* + 1. The controller's own
request for the ring also shows as change pending. A source that pauses in mid-frame keeps the
ring, and its pause is idle cycles.

Tester pins
  A valid word on ``i_tp`` in cycle *c* is registered at the edge and admitted in *c* + 2 if the
  pins own the ring in *c* + 2 and the host is not flushing in *c* + 2. Otherwise it is dropped
  and ``PIN_IGNORED`` is set. A pin return on
  ``i_ring`` in cycle *d* is on ``o_tp`` in *d* + 1. The host has no buffer on this path, so the
  tester must leave the gaps itself.

Stream
  A word taken in cycle *c* (``i_st_tvalid`` and ``o_st_tready`` high) is admitted in *c* + 1.
  ``o_st_tready`` is a register. It is high in cycle *c* exactly when the stream owns the ring in
  *c* + 1, the host is not flushing, no gap is running in *c* + 1, and the words in flight for the
  stream plus the words in the stream return buffer are below 128, counting a word taken in
  *c* - 1 as in flight.

APB TX FIFO
  The TX FIFO's head word is taken in cycle *c* when the conditions of ``o_st_tready`` hold for
  the APB source, with the RX FIFO (32 words) in place of the stream return buffer, and is
  admitted in *c* + 1. When only the RX credit holds the head word back, ``STATUS.RX_HELD`` is 1.

Repair controller
  The controller offers a word in cycle *c*, and it is admitted in *c* + 1 when the controller
  has the ring. Its returns are taken at full rate.

Gaps
  When the last header word of a CAPTURE or RESET with a good header and gap *G* is admitted in cycle *n*, nothing
  is admitted in cycles *n* + 1 to *n* + *G* from any internal source. From the pins, a word that
  would be admitted in those cycles is still admitted and sets ``GAP_ERR``.

Frame decode
  The host decodes every admitted header, so it knows where each frame ends without waiting for
  the next ``sof``. For a LOAD it takes ceil(*K* *P* / ``W``) from a short pipelined multiply and
  never stalls for it. A bad header sets ``HDR_ERR`` and makes a frame of the header alone. A
  ``sof`` inside an open frame sets ``TRUNC`` and starts a new frame, and a word without ``sof``
  outside a frame sets ``FRAMING_ERR``; both are admitted.

Flow control
  Words in flight are counted per return: one more on admission, one less on its return. A word
  on ``i_ring`` in cycle *d* is in the stream return buffer or the RX FIFO from *d* + 1 (it can be
  on ``o_sr_tdata`` from *d* + 1), and a word that leaves in cycle *c* (by the ``o_sr``
  handshake, or by the ``RX_DATA`` read's access cycle) no longer counts from *c* + 1. A
  stream or TX word is admitted only while its return's in-flight count plus its occupancy is
  below its depth, so no return is ever dropped, and a long frame is admitted word by word.

Flush
  After a host reset, and after a ``CTRL.FLUSH`` command written in cycle *a*, the host takes no
  word from any source from *a* + 1, and flushes from *a* + 2 (a word taken in *a* is still
  admitted in *a* + 1). While flushing it admits nothing, discards every
  returned word and clears its route FIFO and in-flight counts until it has seen
  ``MAX_RING_LATENCY`` consecutive cycles without a valid word on ``i_ring``. ``STATUS.FLUSHING``
  is 1 meanwhile. A ``CTRL.FLUSH`` written during a flush restarts the count. A flush closes the
  host's open frame and ends any gap. A ``CTRL`` write with ``FLUSH`` set while the repair
  controller has the ring (from the cycle in which the change to it takes effect until the change
  back) is ignored whole, ``SRC`` included, with ``o_pslverr``. A flush is needed after a node or
  stage alone was reset with words in the ring.

ENUM result
  When the first word of an ENUM is admitted in cycle *n* and returns on ``i_ring`` in cycle *d*,
  the ring latency is *d* - *n*. From the cycle after the last bus word of the returned count word
  is on ``i_ring``, ``ENUM`` reads the node count and the latency and ``ENUM_DONE`` is set, and
  ``NODE_OVERFLOW`` is set if the count is 63 and ``LATENCY_ERR`` if the latency is above
  ``MAX_RING_LATENCY``.

Registers
~~~~~~~~~

APB accesses complete in their first access cycle (``o_pready`` high), except reads of the
readback window, which take one wait cycle. ``o_pready`` is low while the host is in reset.
``o_pslverr`` is set for an address that is not listed, a write to a read-only register, a write
to the TX FIFO when it is full (which also sets ``TX_OVERFLOW``), a read of the RX FIFO when it
is empty, and a write with ``i_pstrb`` other than all ones (which writes nothing). Write-only
registers read 0 without an error. A read of the buffer window returns the word as it is in the
read's first access cycle, so a controller write in that cycle is not seen. A word that has not
been written since reset reads 0, in the window and for the controller's own checks and loads.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 7:0 ``W``, 8 ``REPAIR_EN``, 23:16 ``MAX_RING_LATENCY``, 31:24 0x50
   * - 0x004
     - ``CTRL``
     - RW
     - 1:0 ``SRC`` (3 is treated as 0), 8 ``FLUSH`` (write 1 to start a flush, reads 0)
   * - 0x008
     - ``STATUS``
     - RO
     - 1:0 active source (3 repair controller), 2 change pending, 3 ``FLUSHING``, 4 frame open,
       5 gap running, 6 ``RX_HELD``, 7 repair running
   * - 0x00C
     - ``ERR``
     - RW1C
     - 0 ``GAP_ERR``, 1 ``NODE_OVERFLOW``, 2 ``LATENCY_ERR``, 3 ``HDR_ERR``, 4 ``TRUNC``,
       5 ``FRAMING_ERR``, 6 ``PIN_IGNORED``, 7 ``TX_OVERFLOW``
   * - 0x010
     - ``ENUM``
     - RO
     - 5:0 node count, 15:8 ring latency (saturating at 255), 16 valid
   * - 0x014
     - ``TX_DATA``
     - WO
     - Pushes data bits ``W``-1:0 with ``sof`` 0
   * - 0x018
     - ``TX_DATA_SOF``
     - WO
     - Pushes data bits ``W``-1:0 with ``sof`` 1
   * - 0x01C
     - ``RX_DATA``
     - RO
     - Pops the RX FIFO and returns its data word
   * - 0x020
     - ``FIFO_STATUS``
     - RO
     - 7:0 RX level, 8 ``sof`` of the RX head word, 23:16 TX level
   * - 0x024
     - ``IRQ_STATUS``
     - RW1C
     - 0 ``ENUM_DONE``, 1 error (set in the cycle after any ``ERR`` bit is set by its event),
       2 ``REPAIR_DONE``, 3 ``REPAIR_ERR``
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``
   * - 0x030
     - ``REPAIR_CMD``
     - WO
     - 0 repair from the fuses, 1 readback, 2 soft repair from the buffer
   * - 0x034
     - ``REPAIR_STATUS``
     - RO
     - 1:0 state (0 idle, 1 running, 2 done, 3 failed), 2 command refused, 15:8 error code,
       31:16 records applied
   * - 0x038
     - ``FUSE_TIMEOUT``
     - RW
     - 15:0 cycles, reset value 1,000
   * - 0x03C
     - ``RB_COUNT``
     - RO
     - Records in the buffer
   * - 0x040
     - ``RB_CRC``
     - RO
     - CRC-32 of the buffer image
   * - 0x400 to 0x7FC
     - ``RB_WINDOW``
     - RO
     - Word *i* of the fuse and readback buffer at 0x400 + 4 *i*

``HDR_ERR``, ``TRUNC``, ``FRAMING_ERR`` and ``GAP_ERR`` read 1 from the cycle in which the word that
causes them is admitted, ``PIN_IGNORED`` from the cycle in which the dropped word would have been
admitted, and ``TX_OVERFLOW`` from the cycle after the refused write. An ``ERR`` bit set in the
same cycle as its clear stays set. ``IRQ_STATUS`` bit 1 is an event of its own and can be cleared
while ``ERR`` bits stay set. ``ERR``, ``IRQ_STATUS`` and ``IRQ_ENABLE`` reset to 0, and a reset
also drops an error event of the cycle before it, so ``IRQ_STATUS`` bit 1 is not raised after the
reset.

Repair controller
-----------------

Built with ``REPAIR_EN``. Without it, a write of ``REPAIR_CMD``, whatever bits it writes, sets
``REPAIR_STATUS`` to failed with error code 11, raises ``REPAIR_ERR`` and sets ``o_repair_fail``,
and ``i_repair_auto`` is ignored.

Repair map
~~~~~~~~~~

A constant table (``psn_repair_map_pkg``), generated by a committed script from a map file, lists
the repair chains in order. For each chain it gives the enumeration index of its repair node and
the lengths of its memories' repair registers in chain order. The reference ring's map has two
chains: chain 0 on node 4 with registers of 8, 12, 4, 32 and 16 bits (72 cells), and chain 1 on
node 5 with registers of 24, 6 and 10 bits (40 cells).

Image format
~~~~~~~~~~~~

The fuse image and the readback buffer have one format of 32-bit words: word 0 is the magic
0x52505246, word 1 the record count *N*, words 2 to 2 *N* + 1 the records, two words each, and
word 2 *N* + 2 the CRC-32 of words 0 to 2 *N* + 1. The CRC is the IEEE 802.3 CRC-32 (reflected,
initial value and final XOR 0xFFFFFFFF) over the bytes of each word, least significant byte
first. A record's first word holds the chain in bits 3:0 and the memory in bits 9:4, with bits
31:10 zero; its second word is the repair register's value. An image holds at most 126 records.

Checks and error codes
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Error
   * - 1
     - Magic word wrong
   * - 2
     - Record count above 126
   * - 3
     - CRC wrong
   * - 4
     - Records out of order (not ascending by chain, then memory)
   * - 5
     - Duplicate record (same chain and memory as the one before)
   * - 6
     - Record out of range (chain not in the map, memory not on its chain, nonzero bits 31:10,
       or a value wider than the register)
   * - 7
     - Fuse word not acknowledged within ``FUSE_TIMEOUT`` cycles
   * - 8
     - A mapped node is missing (its index is at or above the node count, or its READ returned
       unchanged)
   * - 9
     - A mapped node is not a repair node
   * - 10
     - Readback buffer overflow (more than 126 nonzero registers)
   * - 11
     - Repair controller not built
   * - 12
     - Reserved
   * - 13
     - A return that the controller waits for (an ENUM, an identity READ, a ``CTRL`` READ or the
       run's last frame)
       has not come by cycle *a* + 2 ``MAX_RING_LATENCY``, where *a* is the cycle in which the
       frame's last word was admitted (a word was lost in the ring); the run shows failed from
       *a* + 2 ``MAX_RING_LATENCY`` + 2
   * - 14
     - A repair node lost its run: the READ of its ``CTRL`` after its chain's LOAD returned a
       value other than 3 (the node was reset during its chain's step)

The checks run in this order, and the first that fails ends the run: magic, count, CRC, then each
record in order (range, duplicate, order), then the node checks. On any failure of these
checks no chain is loaded, so the repair latches keep their reset value.

Commands and refusals
~~~~~~~~~~~~~~~~~~~~~

Let *a* be the ``REPAIR_CMD`` access cycle of a command. The automatic start counts as a command
written in the cycle in which the host's first flush ends. A command that starts a run shows
running in ``REPAIR_STATUS`` from *a* + 2. A command is refused when ``REPAIR_STATUS`` shows
running in *a* + 1, that is, while a run is active: the run goes on, ``REPAIR_STATUS`` bit 2 is
set from *a* + 2, and ``IRQ_STATUS.REPAIR_ERR`` (and ``o_irq``, if enabled) is raised from
*a* + 3. An automatic start while a run is active is refused in the same way. Bit 2 stays set
until the next run starts, and it reads 0 from the cycle in which that run shows running.

Of several command bits in one write, and of a command and the automatic start in one cycle, the
automatic start comes first, then bits 0, 1 and 2. The first of them starts its run and every
other is refused, as if the run were already active, so software always learns that a command
did not run. In that case the run shows running and bit 2 is set, both from *a* + 2. For example,
``REPAIR_CMD`` = 0x6 written with no run active starts a readback and refuses the soft repair.

Repair from the fuses
~~~~~~~~~~~~~~~~~~~~~

It starts on ``REPAIR_CMD`` bit 0, or after reset when ``i_repair_auto`` is high in the cycle in
which the host's first flush ends. The first fuse request is raised in cycle *q*, two cycles after the
``REPAIR_CMD`` access cycle or after the cycle in which that flush ends. The flush ends in its last
flushing cycle, the ``MAX_RING_LATENCY``-th in a row without a word on ``i_ring``, so with an
empty ring the first flush after a reset that ends with ``i_rst_n`` high in cycle *r* ends in
*r* + ``MAX_RING_LATENCY`` + 1. The controller reads fuse words 0, 1, 2 and on into the buffer.
For each word it raises ``o_fuse_req`` with ``o_fuse_addr``; in the first cycle with
``i_fuse_ack`` high it takes ``i_fuse_data`` and drops the request in the next cycle, and it
raises the next request in the cycle after ``i_fuse_ack`` is seen low. If ``i_fuse_ack`` does not
rise within ``FUSE_TIMEOUT`` cycles of the request, or does not fall within ``FUSE_TIMEOUT`` cycles
after the request drops, the run fails with code 7. After the image's last word the controller
does not wait for the acknowledge to fall, and the next run's first request waits for it. That
request then rises in the cycle after the first cycle from *q* - 1 on in which ``i_fuse_ack`` is
low, and if ``i_fuse_ack`` is still high in *q* + ``FUSE_TIMEOUT``, the run fails with code 7 as
if a request had fallen in *q*. The controller
stops reading after word 1 when the count is out of range and after word 0 when the magic is
wrong. The image checks run as the words arrive. A failed check fails the run two cycles after
the acknowledge of the word that shows it (for the record checks, of the CRC word), and a fuse
timeout in cycle *q* + ``FUSE_TIMEOUT`` + 1, where *q* is the cycle in which the unanswered request
rose or fell. When every check passes, the controller asks for the ring, and with no frame open
and no gap running the ENUM's first word is admitted four cycles after the cycle of the last
fuse acknowledge.

Each word is written into the buffer in the cycle after its acknowledge, so a fuse run that fails
leaves in the buffer the words it has read (words 0 to *k*, where *k* is the last word
acknowledged) and every later word as it was. A soft repair then checks that image.

Loading the chains
~~~~~~~~~~~~~~~~~~

The controller takes the ring at the next frame end and sends, back to back, one step after
another:

1. ENUM, and waits for its count word to return.
2. For each mapped chain, a READ of its node's ``ID``, sent with a slot of 0, and waits for its
   slot to return. A slot of 0 shows code 8, and any value other than 0x50530002 code 9. Every
   identity READ is sent whatever the earlier ones returned, and the run fails when the last
   one's slot has returned, with the code of the first chain whose check failed. The node checks
   add no cycle.
3. For each mapped chain: a WRITE of ``CTRL`` = 3 to its node, a LOAD addressed to the node with
   *K* = 1, *P* = the chain's length and ``UPDATE``, a READ of the node's ``CTRL`` sent with a
   slot of 0, for whose return it waits, and a WRITE of ``CTRL`` = 0. A node reset sets ``CTRL``
   to 0 and clears the node's address, so a slot other than 3 shows that the node was reset after
   the first WRITE, and the chain may be part-loaded or without its update: the run fails with
   code 14 and sends nothing more. The chains before it stay loaded. A node reset at any time
   after its identity READ has passed it and before its ``CTRL`` READ reaches it counts as after
   the first WRITE, also while an earlier chain's step runs, because the node then takes none of
   its chain's frames.

The ring changes to the controller in some cycle *g* (see Admission), and the ENUM's first word is
admitted in the first cycle after *g* in which no gap runs. The words of a frame are admitted one per cycle, and the next frame's first
word in the cycle after the previous frame's last word. A step that waits for a return goes on
three cycles after the cycle in which the awaited frame's last word is on ``i_ring``: its next
word is admitted then.
The LOAD payload is paced: with the header's last word admitted in cycle *H*, payload word *n* is
admitted in cycle *H* + 1 + (*n* + 1) ``W``, and the frame after the LOAD is admitted from cycle
*H* + 1 + (*N* + 1) ``W``, where *N* is its number of payload words, so that the node's last
shifts and its update pulse come while it is still in test mode. The image of a chain sets each memory with a record
to the record's value and every other memory to 0. The ``ADDR`` field of the controller's ENUM,
the ``FIRST`` and ``LAST`` bits of its LOADs and the payload of a recirculating LOAD are not specified.
The run ends when the last word of its last frame is on ``i_ring`` in cycle *d*, so every update
has come by then; for a node check that fails, the run's last frame is the last identity READ
(codes 8 and 9) or the ``CTRL`` READ that shows it (code 14). ``REPAIR_STATUS`` shows done and ``o_repair_fail`` is 0 from *d* + 2, and
``IRQ_STATUS.REPAIR_DONE`` (and ``o_irq``, if enabled) from *d* + 3. A failed run shows the same
one-cycle step between ``o_repair_fail`` and the interrupt. The state is then done, ``RECORDS_APPLIED`` is *N* and
``REPAIR_DONE`` is raised. The ring goes back to ``CTRL.SRC`` as if ``CTRL.SRC`` had been written
in the cycle in which the run shows done or failed. When a return is lost (code 13), the run fails, the host takes no word in the cycle in which the
failure shows, and it flushes from the next cycle.

Readback and soft repair
~~~~~~~~~~~~~~~~~~~~~~~~

Readback (``REPAIR_CMD`` bit 1) takes the ring at once, so with no frame open and no gap running
the ENUM's first word is admitted four cycles after the ``REPAIR_CMD`` access cycle. It sends ENUM and the identity READs with their
checks as above, then for each chain a WRITE of ``CTRL`` = 3, a WRITE of ``RCMD`` = 1 (capture),
a recirculating LOAD of the chain (without ``UPDATE``) paced as above, the READ of ``CTRL``
with its check (code 14) as above, and a WRITE of ``CTRL`` = 0. It compresses the
returned chain images into records of the nonzero registers, in chain and memory order, and
writes the buffer from *d* + 2, where *d* is the cycle in which the run's last word is on
``i_ring``: magic, count, then for each chain one idle cycle and its records, and the CRC, one
word per cycle. ``REPAIR_STATUS`` shows done, ``o_repair_fail`` is 0, and ``RB_COUNT`` and
``RB_CRC`` show the new image's values from *d* + 5 + *C* + 2 *N*, where *C* is the number of
mapped chains, and ``IRQ_STATUS.REPAIR_DONE`` is raised from *d* + 6 + *C* + 2 *N*. Only a
readback changes ``RB_COUNT`` and ``RB_CRC``. More than 126 records fail the run with code 10
from *d* + 2, with ``REPAIR_ERR`` from *d* + 3, and the buffer, ``RB_COUNT`` and ``RB_CRC`` are
left as they were, as after any other failure of a readback or a soft repair.

Soft repair (``REPAIR_CMD`` bit 2) runs the image checks on the buffer as it is and, if they pass,
loads the chains from it as in a repair from the fuses. With the access cycle *a*, buffer word *k*
is checked in *a* + 3 + *k*, one word per cycle. A check that fails on word *k* fails the run from
*a* + 4 + *k*, where *k* is 0 for the magic, 1 for the count and 2 *N* + 2 (the CRC word) for the
CRC and the record checks of an image of *N* records. When every check passes, the ENUM's first
word is admitted in *a* + 2 *N* + 8 with no frame open and no gap running. Without an image written
into the buffer since reset (by a fuse read or a readback), it fails exactly as with a wrong
magic word.

Failure
  ``REPAIR_STATUS`` shows failed with the error code and ``RECORDS_APPLIED`` of 0,
  ``o_repair_fail`` is 1 and ``REPAIR_ERR`` is raised. A readback leaves ``RECORDS_APPLIED`` as it
  was. ``o_repair_fail`` clears when a later run succeeds, a readback included.

Resets
------

Each top, and each bus stage, has its own reset. From the cycle after ``i_rst_n`` is first low,
a part's bus output is idle and its core outputs take their functional values.

* A node or stage reset alone loses the words that pass it. The host's in-flight counts then never
  come back down, so software runs a flush after such a reset. The node's registers and address
  are back at their reset values, so the ring needs a new ENUM.
* A host reset alone stops admission, drops its FIFOs and buffers and flushes. Words of the old
  frames that come back are discarded.
* ``o_pready``, ``o_st_tready`` and ``o_fuse_req`` are low while the host is in reset, and
  ``o_st_tready`` also while it flushes. The host's other outputs, ``o_ring`` aside, are 0 from
  the first cycle of its reset. The first APB access after a reset can come in the first cycle
  after reset ends.
* A reset during a repair load leaves that chain part-loaded without an update, so the repair
  latches keep the value of the last completed update (their reset value after a chip reset). A
  reset of the chain's node alone during its step fails the run with code 14 (see Loading the
  chains).

Reference ring
--------------

``psn_ring`` contains the host, four scan nodes with ``N_CH`` of 8, 8, 1 and 16 (enumeration
indices 0 to 3), two repair nodes (indices 4 and 5) and a bus stage after every node, so its ring
latency is 12 + ``EXTRA_NODES`` + ``EXTRA_STAGES``. Its parameters are ``W``, ``REPAIR_EN``,
``MAX_RING_LATENCY``, ``MUX_SETTLE`` (passed to every scan node), ``EXTRA_STAGES``
(more bus stages before the return, default 0) and ``EXTRA_NODES`` (more scan nodes with
``N_CH`` 1 after the repair nodes, without stages, default 0). The extra nodes' core inputs are
tied to 0 inside the ring. Together they make long rings and rings of more than 62 nodes.

Its ports are the host's ports, every one under the same name except ``i_ring_*``, which the
ring closes (``o_ring_*`` show the words the host admits), and the core ports of the six nodes as
arrays:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_si``, ``i_so``
     - out, in
     - [4][16]
     - Scan node *j*'s ``o_si`` and ``i_so``; bits at and above its ``N_CH`` are 0 or ignored
   * - ``o_se``, ``o_clk_en``, ``o_clk_sel_func``, ``o_cap_req``, ``o_test_mode``
     - out
     - [4]
     - Scan node *j*'s outputs
   * - ``i_cap_ack``
     - in
     - [4]
     - Scan node *j*'s acknowledge
   * - ``o_rep_shift``, ``o_rep_si``, ``o_rep_update``, ``o_rep_capture``, ``o_rep_test_mode``
     - out
     - [2]
     - Repair node *r*'s outputs (enumeration index 4 + *r*)
   * - ``i_rep_so``
     - in
     - [2]
     - Repair node *r*'s chain scan-out
   * - ``i_node_rst_n``
     - in
     - [6]
     - Reset of each node and of the stage after it. A node is in reset while ``i_rst_n`` or its
       own ``i_node_rst_n`` is low, and the host while ``i_rst_n`` is low.
