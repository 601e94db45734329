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
with a one-cycle ``grant``. Every port has its own ``grant_len``, which shows in every cycle the ``L`` of that
port's offer and counts only with ``grant``, so the length seen by one bridge never depends on the offers of
the others. The bridge moves the granted beats from held to committed in that cycle. The packer takes the
committed beats one per cycle with ``pop``, and the bridge shows the head committed beat (``txc_beat_t``) from
flops.

Every bridge shows its offer from a voted register, whose held count and end mark change only on a push or a
grant. The offer of the next cycle is formed from the bridge's own flops before the grant arrives, so the grant
and the pop steer only flops of the bridge and no path runs from one unit through the arbiter or the packer into
another in one cycle. A stream bridge and the AXI4 manager form two offers, one for no grant and one for a grant
of every held beat, and a shorter grant only shortens the held count, so they can be granted in consecutive
cycles. The AXI4 subordinate forms the offer that follows the grant of a read, and after any other grant its
offer is empty for one cycle. The ready, room and read enable of an ingress buffer are formed as two values, one
for a pop in the cycle and one without, between which the pop selects.

The registered offers add one cycle in the AXI4 subordinate only. A request there is offered from the second
cycle after its handshake, and its header and W beats reach the output stage three cycles after their write,
because the RAM is read from the fetch pointer alone. The stream bridges and the AXI4 manager decode their
windows from the write pointer into the offer register and add no cycle. The measured credit round trip is in
the README's measured results (test ``top_credit_rtt_s4``).

A receive channel port is the first-word-fall-through output of a receive buffer (``rx_entry_t`` with valid and
ready). An entry leaves the buffer, and its credit is released, when valid and ready are both high.

The link state machine gives the bridges ``fsm_cut`` (a one-cycle pulse at a session cut), ``fsm_rx_restart``
(a one-cycle pulse at a cut and when a LINK_UP step ends without a session), ``fsm_link_up`` (the active state)
and ``fsm_failed``.

Clocks and resets
-----------------

There is one clock domain. APB runs on ``clk``. The only asynchronous inputs are the two receive sideband wires,
which pass through ``ptd_sync``. ``rst_n`` is asserted asynchronously and released through ``ptd_reset_sync``
in the top. Ready outputs are registered, so they are low in reset and in the first cycle after it.

``ptd_reset_sync`` drives four reset nets, carried to every unit as one ``ptd_pkg::rst_tree_t`` named
``rst_tree_n`` in the top and ``rst_n`` in the units. The second stage of synchronizer ``k`` drives
``copy_n[k]``, which clears copy ``k`` of every voted register and of the link state machine and nothing else.
The vote of the three second stages drives ``voted_n``. Every second stage loads the vote of the first stages,
so the three copy nets release at the same edge. After clock-tree synthesis, recovery and removal must be timed
on each of the four nets at both corners, because a copy net that is buffered late would keep its copies in
reset for one more cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - flops
     - reset
   * - copy ``k`` of every voted register, of the link state machine and of each sideband synchronizer chain
     - ``copy_n[k]``
   * - statistics counters, event pulses that only feed counters, the mismatch flops of the link state
       machine, and the exceptions listed under Flops on the voted net
     - ``voted_n``
   * - registers and arrays that hold only payload code words qualified by a voted valid, count or pointer,
       and data flops that are read only under a voted valid or count (sideband message registers, lane
       words, the retry receiver's running CRC)
     - none
   * - the three synchronizers of ``ptd_reset_sync``
     - ``rst_n``

Payload registers have no reset, because a code word cleared to zero by a transient on its reset net is a
valid word and would be delivered silently. Their contents are unknown after reset, so every decoder qualifies
its correction and uncorrectable events with the voted valid, count or pointer of the word that it checks, and
the payload pins may carry any value while their valid is low. The data flops under the flit and sideband CRCs
have no reset either (see Flops on the voted net). Only the retry transmitter's output beat and running CRC
stay on ``voted_n``, with a flag that turns a clear into a bad flit CRC (review row W1).

The synthesis summary of ``make synth`` lists the flops on each net, and the README's measured results give
those of MS.

Memories
--------

Every RAM sits behind ``ptd_ram_1p`` or ``ptd_ram_2p``. Arrays of more than 4,096 bits map to the SRAM macros of
the IHP SG13G2 kit when ``PTD_SRAM_MACROS`` is defined, and smaller arrays stay as flops. The mapping of each
memory is given in the common unit's section below.

Upset protection
----------------

Every bit of state in the block is covered by one of three schemes, so a single upset anywhere is either masked
or signaled. Control state is held in voted registers, payload carries (72,64) SECDED check bits, and the flit
path between the two dies is covered by the flit CRC and replay.

Voted registers
~~~~~~~~~~~~~~~

``ptd_tmr_reg`` holds three copies of a register, each with a keep attribute, and a majority voter. Every copy
reloads the voted value in every cycle, so an upset copy is corrected at the next clock edge and never changes
the voted value. The link state machine keeps its whole state in one packed struct with three copies of its
next-state logic, as described in its unit section. Every other unit holds its control state in
``ptd_tmr_reg`` instances: state machines, pointers and counts, counters that steer data, sequence and credit
counters, segment and packet positions, configuration registers, lane masks and selects, LFSR states, and every
valid, ready and last flop at a fabric port. In the outstanding-transaction trackers and ID tables of the AXI4
bridges, every field that loss recovery reads is voted (valid, direction, ID, beats remaining, same-ID order,
orphan and doomed flags). The reset synchronizer is three synchronizers and a voter. Each unit section lists
its voted registers and the flops it leaves plain.

Every voted register reports a mismatch when one copy differs from the vote. The mismatches of the link state
machine are counted per copy (``CNT_TMR_MISMATCH0`` to ``CNT_TMR_MISMATCH2`` and sticky bit ``ERR_TMR``). The
mismatches of every other unit are ORed into one event per cycle, which counts ``CNT_UPSET`` and sets the sticky
bit ``ERR_UPSET``, with its own interrupt enable.

The voters are not triplicated. A transient in one copy's next-state logic is outvoted, but a transient at a
voter's output that coincides with a clock edge is loaded by all three copies. The design does not protect
against that case, whose rate is set by the width of the voter's output window in one cycle.

Each copy of a voted register has its own reset net (see Clocks and resets). A transient on one copy net,
or an upset of one synchronizer copy, clears one copy of the registers behind it for at most the length of the
transient plus one cycle. The other two copies outvote it, no output changes, and the copy reloads the vote.
The mismatch counters record it as the interface specification defines. A transient on ``voted_n`` clears the
statistics counters, the event pulses and the exceptions listed below, which costs counts and at most one
replay, and never changes what is delivered. A transient on ``rst_n`` before it branches to the three
synchronizers clears all of them. That is a reset of the die, which the far die sees as a peer reset and
signals as a loss, and it is not masked.

Flops on the voted net
~~~~~~~~~~~~~~~~~~~~~~

``voted_n`` is the vote of the three synchronizers, so a transient on it alone clears every flop behind it while
the voted registers hold. Only statistics counters, single-cycle event flops that feed the counters and sticky
bits, and the mismatch flops of the link state machine are placed on it, because a clear of those changes
counts and nothing else. A clear in the cycle of an event loses that event's count, and a clear of a decoder
event also loses its sticky bit. The loss action of an uncorrectable word is taken from voted state, so it is
never lost.

Data flops that are read only under a voted valid or count have no reset. The sideband shift registers and
received message are examples, and a reset would be a hazard there. A clear in the middle of a message would
send the rest of the message and its CRC as zeros, which the CRC-8 passes about once in 256, so the far die
would act on a corrupt message. The sideband's transmit data pin is voted with its clock pin, and each receive
pin passes through three synchronizer chains on the copy nets whose last stages are voted.

The following flops stay on ``voted_n`` although they are neither counters, event flops nor mismatch flops.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - flops
     - what a clear does
     - how it is detected
   * - retry transmitter output beat ``out_q`` and running CRC ``crc_q``
     - The beat on its way to the lanes becomes zero and the running CRC becomes the CRC of a zero beat 0,
       while the voted flit position goes on. A flit in flight would leave with a consistent CRC over the
       wrong beats.
     - The cleared flag below inverts the CRC of a DATA flit that ends while it is set, so the far receiver
       fails the flit's CRC, sends a NAK and the flit is replayed from the replay buffer. A clear while the
       last beat of any flit is on its way zeroes the header and CRC, which fails the CRC, so a DATA flit hit
       there is replayed in the same way. The payload beats of an IDLE flit are zero, so a clear before its
       last beat leaves it as sent or fails its CRC. The reset values are needed because the first flit after
       reset starts from them.
   * - retry transmitter cleared flag ``cleared_q``
     - The flag is set until a flit starts afresh at beat 0, so the DATA flit in flight is sent with an
       inverted CRC even when the clear did not reach its beats.
     - The far receiver fails that flit's CRC and it is replayed. The cost is one NAK and replay.
   * - the unpacker's last loss request in ``ptd_link_core`` (``up_loss_q``)
     - The unpacker holds its loss request until the cut, and its uncorrectable header is counted at the rise.
       A clear while the request is held counts that header once more in counter 7.
     - Nothing is delivered differently, so the far side sees nothing. The loss itself is taken from the
       unpacker's voted request.

Cost
~~~~

Every voted register keeps three copies of its state, which triples the flops of the control state. The arrays of
the AXI4 subordinate bridge are held in 22 small two-port macros rather than in flops. The README's measured
results give the flops, area and SRAM macros of each build (``make synth``).

Plain flops
~~~~~~~~~~~

The following flops are left plain, each for the reason given.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - flops
     - reason
   * - 32-bit statistics counters of the register file
     - an upset changes a count, never data or the protocol
   * - event pulses that only feed the counters
     - as above
   * - lane words at the transmit pins and in the alignment window, lane data on the way to the retry receiver,
       deskew FIFO words, the retry receiver's running CRC, sideband message shift registers and the received
       message
     - an upset fails the flit CRC or the sideband CRC, and the flit is replayed or the message repeated (these
       have no reset, see Flops on the voted net)
   * - payload registers and arrays of the bridges, the packer, the replay read queue, the unpacker and the
       receive buffers
     - they hold (72,64) code words, see End-to-end code below

End-to-end code on payload
~~~~~~~~~~~~~~~~~~~~~~~~~~

Payload carries (72,64) SECDED code words from the fabric input pins to the fabric output pins, and the
hand-over to and from the flit CRC overlaps, so no payload register sits outside both the code and the CRC. The
check bits sit above the data in a 72-bit word (``qword_code_t``), and a beat is four such words
(``beat_code_t``).

* Each bridge encodes every input qword from its pins before its first register: stream TDATA, W data and the
  W flag qword, AW and AR header qwords in the subordinate, B and R data and their header and flag qwords in the
  manager. Codes then travel through the ingress buffers, the output stages and the packer into the replay
  buffer without being re-encoded. Every bridge array sits behind a RAM wrapper and stores code words.
* The packer encodes each segment header qword from the voted segment descriptor. Padding is the zero code
  word.
* The retry transmitter decodes each beat, new or replayed, in the cycle in which it takes the beat's CRC step,
  and sends the corrected data.
* The retry receiver encodes each qword beside its CRC step and holds codes until the CRC is known. The flit
  header is held in a voted register.
* The unpacker decodes every qword of a beat in a stage of its own and parses the segment headers from the
  corrected copies in the next cycle. The fields of the copies that the parse reads lie outside the code, so
  they are held in voted registers (``ptd_tmr_reg``), and a single upset there is outvoted and counted. The
  unpacker passes the codes of data and flag qwords on, and encodes the implied flag qword of a segment
  without flags and the entry's tag.
* The side fields of a receive-buffer entry (start and end of packet, valid bytes, ID, kind, abort mark) form a
  tag (``rx_tag_t``). The tag is zero-extended to 64 bits and encoded with the same code, and only its eight
  check bits are stored beside it. A syndrome that names a bit outside the tag is uncorrectable.
* The receive buffers store codes as they arrive. They check every word on read, pass the corrected words on,
  mark a bad entry and count corrections. The marks are voted.
* The bridges register codes and decode them combinationally to their output pins.

Decoders correct single errors and report them. A decoder that checks a word on its way, and is not the last
one before the pins or the CRC, passes on the corrected code word (``ptd_secded_fix``). That word is the word as
read with the one bit inverted that the syndrome names, a data or a check bit, and it is never re-encoded, so an
upset inside the decode logic leaves at most one wrong bit, which the next decoder corrects. Every upset is
therefore corrected and counted once, where it is first found, and later decoders and the replay buffer see clean
words. A double error goes on as read, with the loss action of the place where it is found. Such a decoder sits
in series between a RAM read or a register and the next register, which fits the cycle of one RAM read and one
decode.

Uncorrectable words
~~~~~~~~~~~~~~~~~~~

A double error is handled where it is found.

* In the retry transmitter, a double error or a poisoned slot in any beat of any flit, new or replayed, inverts
  that flit's CRC at its last beat and ends DATA. Only IDLE flits follow until the cut, which is a loss. The
  poison mark is checked on replays only, because a new flit overwrites its slot.
* In a stream receive buffer, a bad data qword lets the packet run to its own end with TUSER set on its last
  beat. A bad tag ends the packet at that beat with TLAST and TUSER and drops entries up to the next start of
  packet or abort marker, and a marker met while dropping emits nothing. Both set ``ERR_LOSS``, count the
  channel's loss counter and raise the interrupt, and the session goes on.
* In the unpacker, a double error in a segment header being parsed stops all parsing and writes until the cut,
  so no entry is made from a bad header, and the session is cut.
* In a stream ingress buffer, a memory-mapped receive buffer and the arrays and registers of the AXI4 bridges,
  the session is cut, with the SLVERR completions of any other loss.

A double error in a word that a bridge has already put on its output pins (a registered R, W, AW or AR code, or
a stream output code) needs two upsets of one word. The subordinate and manager raise the loss at the handshake
(the manager sends a bad W beat with zero strobes), and the stream output decodes it as it is. The design does
not protect against that case.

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
     - at most 119 cycles, so that it plus one 8-beat segment fits the 127 entries a 128-entry stream buffer
       advertises
     - measured from the grant of an entry to the report that returns its credit, one stream channel at full
       rate (``make test``, test ``top_credit_rtt_s4``), figure in the README's measured results. Each receive
       buffer is 128 x 304 bits (stream) or 128 x 348 bits (MS) in 10 or 11 dual-port macros of 256 words
       (``RM_IHPSG13_2P_256x32`` and, for a stream buffer, one ``RM_IHPSG13_2P_256x16``), upper half unused.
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
     - ``make synth``: met by the synthesis tool's estimate of the layout. In timing of the netlist with an
       ideal clock, missed by 0.80 ns on MS in the AXI4 subordinate's request side and met with 0.83 ns to
       spare on S4, see the README

Pipeline stages added for the clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stages added to meet the clock are listed here with the cycles that they add. Throughput stays at one beat per
cycle in each direction.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - stage
     - cycles added
     - effect
   * - unpacker decode stage
     - 1
     - a received beat reaches the receive-buffer write port three cycles after ``rr_up_payload`` instead of
       two, and ``up_reg_corrected`` and ``up_fsm_loss`` follow the parse one cycle later. The credit round
       trip grows by the same cycle.
   * - link state machine, mismatch of a core
     - 1
     - a transient in one core is reported in ``fsm_reg_tmr_mismatch`` two cycles after it, once the register
       of that copy has loaded it. Upsets of a register are reported one cycle after them, as before. No
       output of the machine changes its timing.

Layout
------

Both builds are placed and routed on IHP SG13G2 by the OpenROAD flow (the ``ihp-sg13g2`` platform of
OpenROAD-flow-scripts), from the netlist that ``make synth`` leaves in ``build/synth/<build>``. The settings
shared by the builds are in ``syn/ptd_layout.mk``, which ``syn/config_ms.mk`` and ``syn/config_s4.mk`` include.
The constraints are in ``syn/ptd_layout.sdc`` and the power grid in ``syn/ptd_pdn.tcl``. ``make pnr`` runs the
flow into ``build/pnr/<build>`` and summarizes its reports with ``scripts/pnr_report.py``. The routed netlist of
each build is ``build/pnr/<build>/results/6_final.v``, beside its DEF, SDC and GDS. The flow's own
extraction is turned off, and the corner report extracts the parasitics for its timing without writing a file
and without couplings.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - item
     - setting
   * - netlist
     - the netlist of ``make synth`` as it is, with the SRAM macros that it instantiates. Their LEF, GDS and
       slow, typical and fast Liberty files are taken from the kit by the macro names found in the netlist.
   * - floorplan
     - square die, the core filled by cells and macros to 45% on S4 and 38% on MS, 20 um between die and core
       for the power ring
   * - macro placement
     - by the macro placer, with a halo of 20 um on each side of every macro, in which no cell is placed
   * - placement density
     - 0.60 on S4, 0.50 on MS
   * - global placement
     - timing-driven and routability-driven on S4, neither on MS
   * - power grid
     - Metal1 rails on every row, TopMetal1 and TopMetal2 stripes of 2.2 um at a pitch of 75.6 um and a ring on
       both. Over each macro, Metal5 stripes of 2 um at a pitch of 12 um cross the macro's Metal4 supply pins
       and are joined to them and to the TopMetal1 stripes above. ``VDD!`` and ``VDDARRAY!`` of the macros
       connect to ``VDD``, ``VSS!`` to ``VSS``.
   * - corners
     - slow (1.08 V, 125 C) and fast (1.32 V, -40 C, macros at -55 C), both repaired and reported
   * - timing repair
     - setup margin 0.05 ns and hold margin 0.2 ns, at both corners
   * - tie cells
     - one tie cell per tied pin, so that a transient on one tie cell reaches one pin
   * - fill
     - fill cells only, because the decap cells break rule M1.b of the kit's DRC
   * - routing
     - Metal2 to Metal5, antenna violations repaired by diodes after detailed routing

The layout constraints read the synthesis constraints (``syn/ptd.sdc``) and add a drive of a ``sg13g2_buf_4``
on every input, a load of 10 fF on every output, and a clock uncertainty of 0.1 ns for setup and 0.05 ns for
hold. Every port thus has a separate minimum and maximum delay, as in synthesis. Up to placement the reset
pins of the flops are not timed, because the synchronized reset is one unbuffered net there. From clock tree
synthesis on, that exception is removed, so recovery and removal are timed on the buffered reset tree and
repaired with setup and hold. ``rst_n`` and the sideband receive pins stay false paths.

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
