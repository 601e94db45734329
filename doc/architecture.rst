Patan-D2D architecture
======================

Patan-D2D moves one 256-bit beat per cycle in each direction between two dies, on one core clock of 64 MHz.
Both builds share ``ptd_link_core``, which holds everything from the transmit arbiter down to the lane adapter,
the link state machine, the sideband and the register file. The tops ``ptd_top_ms`` and ``ptd_top_s4`` differ
only in the bridges attached to the core's four channel ports.

.. code-block:: text

     fabric ports                   ptd_link_core                                      PHY
   +-------------+   offer/beat  +-----------+   +--------+   +----------+   +---------+
   | axi_sub     |-------------->| tx_arbiter|-->| flit_  |-->| retry_tx |-->| lane_tx |--> 18 lanes
   | axi_mgr     |   grant/pop   |           |   | packer |   | replay   |   +---------+
   | axis_tx x N |<--------------|           |   +--------+   | scrubber |
   +-------------+               +-----------+                +----------+
   +-------------+   entries     +-----------+   +----------+  +----------+   +---------+
   | axi_sub     |<--------------| rx_vc_    |<--| flit_    |<-| retry_rx |<--| lane_rx |<-- 18 lanes
   | axi_mgr     |   ready       | buffer x4 |   | unpacker |  +----------+   +---------+
   | axis_rx x N |-------------->+-----------+   +----------+
   +-------------+                link_fsm (x3, voted), sb_engine, regs (APB, irq)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - unit
     - modules
     - job
   * - common
     - ``ptd_pkg``, ``ptd_ram_1p``, ``ptd_ram_2p``, ``ptd_sync``, ``ptd_reset_sync``, ``ptd_fifo``,
       ``ptd_crc32``, ``ptd_secded_enc``, ``ptd_secded_dec``, ``ptd_tmr_voter``, ``ptd_tmr_reg``
     - shared types, RAM and synchronizer wrappers, CRC-32, (72,64) SECDED, voted registers
   * - stream bridges
     - ``ptd_axis_tx``, ``ptd_axis_rx``
     - AXI4-Stream to packets and back
   * - memory bridges (MS)
     - ``ptd_axi_sub``, ``ptd_axi_mgr``
     - AXI4 to packets and back, outstanding tracking, error completion
   * - arbiter and packer
     - ``ptd_tx_arbiter``, ``ptd_flit_packer``
     - credit-aware choice of channel, segments into flit payloads
   * - retry transmitter
     - ``ptd_retry_tx``, ``ptd_replay_buffer``, ``ptd_scrubber``
     - sequence numbers, replay buffer, header and CRC, replay, scrubbing
   * - retry receiver
     - ``ptd_retry_rx``
     - CRC and sequence check, duplicate discard, acknowledge and NAK, credit extraction
   * - unpacker
     - ``ptd_flit_unpacker``, ``ptd_rx_vc_buffer``
     - payloads into entries, receive buffers, credit release and reporting
   * - lane adapter
     - ``ptd_lane_tx``, ``ptd_lane_rx``, ``ptd_prbs``
     - PRBS, word alignment, deskew, scrambling, lane remap
   * - link state machine
     - ``ptd_link_fsm``, ``ptd_link_fsm_core``
     - training, repair, watchdog, sessions, triplicated and voted
   * - sideband
     - ``ptd_sb_phy``, ``ptd_sb_engine``
     - serial sideband and its messages
   * - control
     - ``ptd_regs``
     - APB register file, counters, interrupt
   * - tops
     - ``ptd_link_core``, ``ptd_top_ms``, ``ptd_top_s4``
     - the shared link layer and the two shipped tops

Channel ports
-------------

A transmit channel port connects a bridge's ingress buffer to the arbiter and the packer. The bridge offers the
beats it holds of its current packet (``txc_offer_t``): the number held and not yet granted (saturating at 8),
whether the packet's last beat is the last of them, whether the first of them starts a packet, which of them need
a flag qword, and the packet's ID, kind and last-beat byte count. The arbiter grants a segment of ``L`` beats
with a one-cycle ``grant`` and ``grant_len``. The bridge moves those beats from held to committed in that cycle,
so its offer of the next cycle can already be granted again. The packer takes the committed beats one per
cycle with ``pop``, and the bridge shows the head committed beat (``txc_beat_t``) from flops.

A receive channel port is the first-word-fall-through output of a receive buffer (``rx_entry_t`` with valid and
ready). An entry leaves the buffer, and its credit is released, when valid and ready are both high.

The link state machine gives the bridges ``fsm_cut`` (a one-cycle pulse at a session cut), ``fsm_link_up`` (the
active state) and ``fsm_failed``.

Clocks and resets
-----------------

There is one clock domain. APB runs on ``clk``. The only asynchronous inputs are the two receive sideband wires,
which pass through ``ptd_sync``. ``rst_n`` is asserted asynchronously and released through ``ptd_reset_sync``
in the top. Every control register is reset. Ready outputs are registered, so they are low in reset and in the
first cycle after it.

Memories
--------

Every RAM sits behind ``ptd_ram_1p`` or ``ptd_ram_2p``. Arrays of more than 4,096 bits map to the SRAM macros of
the IHP SG13G2 kit when ``PTD_SRAM_MACROS`` is defined, and smaller arrays stay as flops. The mapping of each
memory is given in the common unit's section below.

Triplicated and protected state
-------------------------------

The link state machine keeps all of its state in one packed struct. Three copies compute their next state from
the voted state and load the voted result, so an upset copy is corrected in the next cycle, and every output is
decoded from the voted state. The same scheme (``ptd_tmr_reg``) holds the retry units' sequence and window
state and the receive buffers' pointers. The replay buffer, the receive buffers and the ingress buffers store
(72,64) SECDED code words.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - item
     - figure
     - how measured
   * - link efficiency
     - 15 payload qwords in 16, 93.75%
     - by construction
   * - segment headers and last-beat padding, 64 to 4,096-byte packets
     - about 4%
     - part of the goodput figure
   * - error-free stream goodput
     - target at least 85% of the raw rate
     - ``make test`` (top-level goodput test), see the README
   * - credit round trip, PHY at 2 cycles plus 3 words of skew
     - plan about 47 cycles, so that it plus one 8-beat segment fits 64 entries
     - measured 56 cycles on average and 65 at worst, from the grant of an entry to the report that returns
       its credit, one stream channel at full rate (``make test``, test ``top_credit_rtt_s4``). The budget is
       missed, see the README's known issues.
   * - acknowledge round trip
     - plan about 36 cycles, within 32 flits
     - see the retry unit section
   * - goodput at one flit in 100 corrupted
     - target at least 70% of error free
     - ``make test`` (top-level error test)
   * - scrub pass
     - every word within 8,192 cycles
     - see the retry unit section
   * - stuck lane detection
     - target 2,048 cycles
     - ``make test`` (top-level stuck-lane test)
   * - retrain after a stuck lane
     - target 20,000 cycles
     - ``make test`` (top-level stuck-lane test)
   * - clock
     - 15.6 ns per cycle
     - synthesis has not been run

Unit reference
--------------

The sections below describe each unit. A figure in them that comes from a test was measured by ``make test``,
in the test that the section names.

.. include:: units/common.rst
.. include:: units/lane.rst
.. include:: units/link.rst
.. include:: units/retry.rst
.. include:: units/flit.rst
.. include:: units/stream.rst
.. include:: units/axi.rst
.. include:: units/regs.rst
