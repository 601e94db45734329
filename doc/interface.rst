Patan-D2D interface specification
=================================

Patan-D2D joins two dies in one package. Two adapters are always used as a pair, one on each die, and both
run the same design. Each direction has 16 data lanes and 2 spare lanes of 16-bit words, a valid strobe and a
sideband pair. On the fabric side the MS build has an AXI4 subordinate port, an AXI4 manager port and two
AXI4-Stream channels in each direction, and the S4 build has four AXI4-Stream channels in each direction. Both
builds have an APB port and one interrupt.

This document gives what is seen at the ports and registers. Constants named in capitals are defined in the
package ``ptd_pkg`` with the values given here.

Ports
-----

Common ports
~~~~~~~~~~~~

Both tops (``ptd_top_ms`` and ``ptd_top_s4``) have these ports.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - core clock, 64 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asserted asynchronously, released synchronously inside
   * - ``phy_tx_data``
     - out
     - 18 x 16
     - transmit word of every physical lane, ``phy_tx_data[p]`` is lane ``p``
   * - ``phy_tx_valid``
     - out
     - 1
     - a word is sent on all 18 lanes in this cycle
   * - ``sb_tx_clk``, ``sb_tx_data``
     - out
     - 1, 1
     - transmit sideband clock and data
   * - ``phy_rx_data``
     - in
     - 18 x 16
     - receive word of every physical lane
   * - ``phy_rx_valid``
     - in
     - 1
     - a word is present on all 18 lanes in this cycle
   * - ``sb_rx_clk``, ``sb_rx_data``
     - in
     - 1, 1
     - receive sideband clock and data, asynchronous to ``clk``
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB control
   * - ``apb_paddr``
     - in
     - 12
     - byte address
   * - ``apb_pwdata``, ``apb_pstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1, 1
     - APB completion and error
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level

Fabric ports of MS
~~~~~~~~~~~~~~~~~~

The AXI4 subordinate port (prefix ``s_axi_``) is where local masters reach the far die. The AXI4 manager port
(prefix ``m_axi_``) issues the far die's requests to the local fabric. Both have every AXI4 signal except the
user signals: ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot``,
``awqos``, ``awregion``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``,
``bid``, ``bresp``, ``bvalid``, ``bready``, and the read channels with the same names. Widths: ID 6 bits,
address 64 bits, data 256 bits, strobe 32 bits.

The stream inputs ``s_axis0_`` and ``s_axis1_`` have ``tdata`` (256), ``tkeep`` (32), ``tlast``, ``tvalid``
and ``tready``. The stream outputs ``m_axis0_`` and ``m_axis1_`` add ``tuser`` (1 bit, packet error).

Fabric ports of S4
~~~~~~~~~~~~~~~~~~

Four stream inputs ``s_axis0_`` to ``s_axis3_`` and four stream outputs ``m_axis0_`` to ``m_axis3_``, with
the signals given above.

Channel assignment
~~~~~~~~~~~~~~~~~~

Every build has four virtual channels, each with its own receive buffer and credits.

.. list-table::
   :header-rows: 1

   * - channel
     - MS
     - S4
   * - 0
     - requests (AW with W data, AR), from ``s_axi_`` to the far ``m_axi_``
     - stream 0
   * - 1
     - responses (B, R), from ``m_axi_`` to the far ``s_axi_``
     - stream 1
   * - 2
     - stream 0
     - stream 2
   * - 3
     - stream 1
     - stream 3

A stream input ``s_axisN_`` of one die is delivered on the stream output ``m_axisN_`` of the other die.

Clocking and reset
------------------

Every port is synchronous to ``clk`` except the two receive sideband wires. Each die has its own ``clk``.
Both clocks come from one reference, so they have the same frequency and an unknown fixed phase. The PHY
presents received words on the local ``clk``.

While ``rst_n`` is low, and in the first cycle after it rises, every ready output (``s_axi_awready``,
``s_axi_wready``, ``s_axi_arready``, ``m_axi_bready``, ``m_axi_rready``, every ``s_axisN_tready`` and
``apb_pready``) is low, every valid output is low, ``phy_tx_valid`` is low, the sideband clock and data are
low and ``irq`` is low. No port accepts a transfer while the logic behind it is in reset. A transfer offered
in the second cycle after reset is accepted normally (APB is answered, stream and AXI4 readies follow the
rules below).

A die that comes out of reset holds no session. The other die sees its reset as a loss: it cuts its session
(see Loss and sessions), both dies train, and a new session starts. Transfers that were outstanding on the
other die complete with an error there. The die that was reset starts empty and has no record of them.

Reset nets
~~~~~~~~~~

``rst_n`` is synchronized by three synchronizers and a voter, which drive four reset nets. Every voted register
is held in three copies, and each copy is cleared by its own net.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - net
     - clears
   * - ``copy_n[0]``
     - copy 0 of every voted register, of the link state machine and of the sideband pin synchronizers
   * - ``copy_n[1]``
     - copy 1 of every voted register, of the link state machine and of the sideband pin synchronizers
   * - ``copy_n[2]``
     - copy 2 of every voted register, of the link state machine and of the sideband pin synchronizers
   * - ``voted_n``
     - the statistics counters, the registered event outputs that feed the counters and status bits, and the
       retry transmitter's output beat and running CRC

The three copy nets release at the same clock edge. Registers that hold only payload code words have no reset
and start with unknown contents. Their contents are used only while a voted valid flag is set, and the
correction and uncorrectable events of their decoders are counted only then. For that reason every payload
output (the data, keep, strobe, response and side fields of an AXI4 or AXI4-Stream channel, and
``phy_tx_data``) may carry any value, unknown values in simulation included, while the valid that qualifies it
is low. Likewise, the adapter ignores every payload input while its valid is low.

A transient that pulls one copy net low clears one copy of each voted register, which the other two copies
outvote, so no output changes and the cleared copy reloads the vote at the first edge after the net rises. The
copies that differ are counted as mismatches. For a transient that holds ``copy_n[k]`` low for exactly one
clock period, asserted just after a rising edge and released just after the next, the following holds while
the link is active.

- ``COUNT[8+k]`` (copy ``k`` of the link state machine) increases by exactly 2, because copy ``k`` holds its
  reset value at the two edges that follow the assertion, and the active state differs from the reset state.
- ``COUNT[8+j]`` for the two other copies does not change.
- ``COUNT[21]`` increases by exactly 2, because the mismatch events of all units other than the link state
  machine reach it in the same cycle and are ORed, and an active link always holds voted registers outside the
  link state machine away from their reset values (the lane adapter's modes, for one).
- ``ERR_STATUS`` bits 4 and 10 are set, and no other counter or status bit changes. The link stays active and
  no flit is lost, replayed or corrupted.

Every count has been made 8 cycles after the net rises. A transient of ``n`` clock periods gives ``n + 1``
counts in each of the two counters, under the same conditions.

A transient on ``voted_n`` clears the statistics counters, and an event in the cycles of the transient can go
uncounted and leave its ``ERR_STATUS`` bit clear. It changes no delivered data and no sideband message, and
it costs at most one NAK and replay of the flit that the retry transmitter is sending. A transient on ``rst_n``
itself, before it branches to the three synchronizers, is a reset of the die: the other die sees it as a peer
reset and signals a loss, as described above. Neither is masked.

PHY lanes
---------

Words and valid
~~~~~~~~~~~~~~~

A lane word is 16 bits, and the serial order on the wire is bit 0 first. ``phy_tx_valid`` is high in every
cycle after reset except while the link is disabled. ``phy_rx_valid`` low means that no word is present on
any lane in that cycle. The receiver advances nothing on such a cycle (alignment, PRBS check, deskew, descrambler
and flit position all stall), so the valid strobe stalls all lanes together.

The PHY may slip each lane by 0 to 15 bits. With a slip of ``s`` the received word ``r[n]`` equals bits
``s`` to ``s+15`` counted from the end of the previous word, that is ``r[n] = ({w[n], w[n-1]} >> (16-s))[15:0]``.
The PHY may skew lanes against each other by up to three words.

Logical lanes and remapping
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A beat is 256 bits (32 bytes). Logical lane ``i`` (0 to 15) carries beat bits ``16i+15:16i``. Byte ``k`` of a
beat is bits ``8k+7:8k``. A lane mask of 18 bits marks the good physical lanes. Logical lane ``i`` is carried by
the physical lane of the ``i``-th set bit of the mask, counting from bit 0, so it is physical lane ``i``, ``i+1``
or ``i+2``. Both ends of a direction use the mask that the receiver reported during training. Physical lanes that
carry no logical lane send PRBS.

Lane patterns
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - pattern
     - definition
   * - alignment word
     - ``ALIGN_WORD`` = 0xF628, whose 16 rotations are all different
   * - deskew marker
     - ``MARKER_WORD`` = 0xE41B
   * - PRBS
     - per physical lane ``p``, a 15-bit LFSR ``x^15 + x^14 + 1`` with state ``s``, seed
       ``0x7FFF ^ (p << 3)``. For each bit, ``b = s[14] ^ s[13]``, ``s = {s[13:0], b}``, and word bit ``j``
       is the ``j``-th bit produced. Sixteen bits per word.
   * - scrambler
     - per logical lane ``i``, a 23-bit LFSR ``x^23 + x^18 + 1`` with seed ``0x7FFFFF ^ (i << 4)``. For each
       bit, ``b = s[22] ^ s[17]``, ``s = {s[21:0], b}``, and word bit ``j`` is XORed with the ``j``-th bit
       produced. Sixteen bits per word.

The receiver finds the word boundary of each lane by comparing ``ALIGN_WORD`` with the 16 candidates
``({r[n], r[n-1]} >> o)[15:0]``, ``o`` = 0 to 15, and locks on an offset that matches on
``ALIGN_LOCK_WORDS`` (8) consecutive words. The lock is held until the next training.

The PRBS check of a lane starts at the first word after its alignment words and covers
``PRBS_WINDOW_WORDS`` (512) words. A lane passes when it is aligned and has seen at most ``PRBS_ERR_MAX`` (8)
words with a wrong bit in the window. The checker predicts each bit from the 15 bits received before it, so it
needs no seed. A stuck lane never locks.

In the link mode the transmitter sends ``ALIGN_WORD`` on every mapped lane for ``DESKEW_LEAD_WORDS`` (32) words,
then one ``MARKER_WORD``, and then the flit stream. The first word after the marker is beat 0 of a flit, and
the flit stream never pauses (IDLE flits fill it). A receiver takes a marker only directly after an alignment
word on the same lane. The scrambler of every logical lane starts from its seed at the first word after the
marker and advances on every word after it, at both ends, so a lane stuck at any value fails the CRC of every
flit.

Flits
-----

A flit is 128 bytes in four consecutive beats. Flit byte ``k`` is in beat ``k/32``, byte ``k mod 32``.

.. list-table::
   :header-rows: 1

   * - bytes
     - content
   * - 0 to 119
     - payload, 15 qwords, qword ``q`` in bytes ``8q`` to ``8q+7``, least significant byte first
   * - 120 to 123
     - header, least significant byte first
   * - 124 to 127
     - CRC-32, least significant byte first

The CRC is the standard reflected CRC-32 (polynomial 0x04C11DB7, initial value and final inversion 0xFFFFFFFF),
the value that zlib's ``crc32`` returns, over bytes 0 to 123. A flit whose CRC is the inverse of this value is
one that the transmitter knows to be corrupt, and the receiver drops it like any other CRC error.

.. list-table:: Flit header
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 1:0
     - type
     - 0 IDLE, 1 DATA, 2 and 3 reserved (treated as a CRC error)
   * - 2
     - nak
     - the ack field is a NAK
   * - 10:3
     - seq
     - DATA: the sequence number of the flit. IDLE: the newest DATA sequence number sent, 255 before
       the first one of a session
   * - 18:11
     - ack
     - the last sequence number received in order, 255 before the first one of a session
   * - 20:19
     - credit vc
     - the channel whose credit count follows
   * - 28:21
     - credit count
     - the channel's cumulative count of freed receive-buffer entries, modulo 256
   * - 31:29
     - reserved
     - zero

An IDLE flit has an all-zero payload before scrambling. IDLE flits are neither sequenced nor stored for replay.

Segments and packets
--------------------

The payloads of the DATA flits of a session, taken in sequence order, form one continuous stream of qwords. The
stream carries segments, and a segment can span flits. A segment is a header qword followed by its beats, each
beat being four qwords (beat bits 63:0 first). A zero qword where a segment header is expected is padding and is
skipped, so a DATA flit can end with padding.

.. list-table:: Segment header
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - valid
     - 1, so a header is never zero
   * - 2:1
     - vc
     - channel
   * - 3
     - sop
     - the first beat of the segment starts a packet
   * - 4
     - eop
     - the last beat of the segment ends the packet
   * - 8:5
     - len
     - beats in the segment, 1 to 8
   * - 13:9
     - last bytes
     - valid bytes in the packet's last beat, minus one, used when eop is set. 31 in every segment of
       channels 0 and 1 of MS
   * - 14
     - flags
     - every beat of the segment is followed by a flag qword
   * - 15
     - kind
     - 0: write, B or stream. 1: read (AR on channel 0, R on channel 1)
   * - 21:16
     - id
     - AXI ID on the memory-mapped channels, zero otherwise
   * - 63:22
     - reserved
     - zero

.. list-table:: Flag qword
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - WSTRB of the beat
   * - 33:32
     - RRESP of the beat
   * - 34
     - RLAST of the beat
   * - 63:35
     - zero

When a segment has no flag qwords, every beat has full strobes (W) or is an OKAY beat (R), and RLAST is set on the
packet's last beat only.

The last beat of a packet is padded to a whole beat, so every beat takes at least four qwords of the stream. A
beat is one receive-buffer entry and one credit.

Packets by channel
~~~~~~~~~~~~~~~~~~

A stream packet is one AXI4-Stream packet, one beat per TDATA beat, with TLAST on the packet's last beat and the
number of valid bytes of that beat in the last-bytes field.

A memory-mapped packet on the request channel starts with one header beat.

.. list-table:: Header beat of a memory-mapped packet
   :header-rows: 1

   * - bits
     - field
   * - 63:0
     - address
   * - 71:64
     - len
   * - 74:72
     - size
   * - 76:75
     - burst
   * - 77
     - lock
   * - 81:78
     - cache
   * - 84:82
     - prot
   * - 88:85
     - qos
   * - 92:89
     - region
   * - 98:93
     - id
   * - 100:99
     - resp (B packets)
   * - 255:101
     - zero

A write packet is the AW header beat followed by the burst's W beats, with WLAST on the packet's last beat. A
read packet is one AR header beat. On the response channel a B packet is one header beat with BRESP in the resp
field, and an R packet is the R beats of one burst with no header beat. W beats whose strobes are not all ones,
and R beats whose RRESP is not OKAY, are sent in segments with flag qwords.

An AR packet may be placed between two segments of an open write packet, so a read never waits for the end of
a write burst. R packets of different IDs may interleave at segment boundaries, and every segment carries its
ID. A B packet may come between two segments of an R packet.

Credits
-------

Credits are counted per channel, cumulatively and modulo 256. The transmitter counts the entries it has
consumed, one per beat including header beats. The receiver counts the entries freed plus its advertised depth.
A receive buffer holds ``RX_DEPTH`` (128) entries. A stream buffer keeps one entry for the abort marker and
advertises 127. The request and response buffers of MS advertise 128. The credits available to the transmitter
are the last count received for the channel minus the entries consumed, modulo 256. Both are zero at the start
of a session, so nothing is sent on a channel before its first report.

Every flit header reports one channel. A channel is dirty when its count differs from the last value reported
for it. Every eighth header (``CREDIT_FORCE_PERIOD``) reports the next channel of a fixed rotation 0, 1, 2, 3,
whether dirty or not. Every other header reports the next dirty channel in round-robin order after the last one
reported, or repeats the last one reported when none is dirty. Every channel is marked dirty after reset and at
the end of every training. A lost or replayed report therefore cannot leak or duplicate credits, and a channel
waits at most 32 flits for a report even when every report of it was lost.

A segment is at most 8 beats (``MAX_SEGMENT`` register). A transmitter starts a segment only when all its beats
are held and credited. The segment is as long as the smallest of the beats held of the packet, the credits and
the maximum, so a slow or paused source never holds up the link.

The link is shared by beats in a deficit round robin among the channels that are ready, where a channel is ready
when it holds a beat of its packet and a credit. The quantum is the maximum segment ``Q`` (``MAX_SEGMENT``, 8 by
default). Ready channels take turns in channel order. At the start of its turn a channel's deficit grows by ``Q``,
every segment that it sends subtracts its length, and it keeps the turn while its deficit is positive and it stays
ready. Segments are never split, so a turn ends with a deficit between ``1 - Q'`` and 0 (``Q'`` is the largest
``Q`` of the session), which is carried into the channel's next turn, and a turn is at most ``2Q - 1`` beats (15).
A channel that is not ready when its turn would come is passed over and keeps its deficit. A channel whose turn
ends because it is no longer ready loses the positive rest of its deficit. Every deficit is zero at the start of a
session, and a write of ``MAX_SEGMENT`` keeps every deficit.

While ``MAX_SEGMENT`` is not changed and ``Q`` equals ``Q'``, a channel sends between ``kQ - (Q - 1)`` and
``kQ + (Q - 1)`` beats in every ``k`` consecutive turns in which it stays ready. With ``N`` channels that stay
ready, each therefore gets 1/``N`` of the payload beats, and two of them differ by at most ``2(Q - 1)`` beats (14)
over the same rounds, whatever their segment lengths. Header beats count as payload beats, segment headers and flag
qwords do not, so a channel of one-beat segments uses more link time for its share than one of full segments. A
channel with credits but no data, or with data but no credits, gets no beats and builds up no deficit, and the
ready channels share the link among them. A channel that its credits hold below its share gets what the credits
allow.

After ``Q`` is lowered below ``Q'``, a turn still sends at least one segment, and a deficit below ``1 - Q`` rises
only in turns that end on a segment shorter than ``Q``, by the difference. Until every deficit is back at ``1 - Q``
or above, a channel can get up to ``Q' - Q`` beats fewer than these bounds give.

Retry
-----

Sequence numbers and acknowledges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each DATA flit of a session takes the next 8-bit sequence number, starting at 0. At most 32 DATA flits can be
unacknowledged. An acknowledge of ``a`` acknowledges every flit up to and including ``a``. Received sequence
numbers are compared only within the 32-flit window. Every outgoing header carries the last sequence number
received in order, so acknowledges are coalesced.

Receiver
~~~~~~~~

The receiver checks a flit's CRC before it uses any of it. In the LINK_UP step and in the active state, the
ack, nak and credit fields of every flit with a good CRC are used, whether IDLE, DATA, duplicate or out of order,
and DATA flits are taken. Outside these states a good flit only counts for training and the watchdog, because a
flit that leaves the receive pipeline after a cut still carries the old session's counts. A flit with a bad CRC
raises a NAK only in these states, so a flit ended by a cut leaves no NAK pending for the next session.

.. list-table::
   :header-rows: 1

   * - received flit
     - action
   * - DATA, good CRC, expected sequence number
     - payload delivered, expected number advances, pending NAK cleared
   * - DATA, good CRC, older sequence number
     - duplicate, dropped
   * - DATA, good CRC, newer sequence number
     - dropped, NAK unless one is pending
   * - bad CRC or reserved type
     - dropped, NAK unless one is pending
   * - IDLE, good CRC, seq equal to the last received
     - pending NAK cleared
   * - IDLE, good CRC, seq newer than the last received
     - NAK at once unless one is pending

A NAK goes out in the next header as the last in-order sequence number with the nak bit set. If the expected flit
has not arrived ``NAK_TIMEOUT`` cycles (default 256) after a NAK, the NAK is sent again.

Transmitter
~~~~~~~~~~~

On a NAK of ``a`` the transmitter acknowledges up to ``a``, sends one IDLE flit, replays ``a+1`` to the newest flit
sent, and then continues with new flits. A NAK that arrives during a replay restarts the replay from its own
``a+1``, again after one IDLE flit. An acknowledge that arrives during a replay moves the replay past the flits it
covers, without another IDLE flit. An acknowledge counts from the cycle after it arrives, so a replay flit
chosen at its beat 0 in the cycle of its acknowledge is still sent, and the slot of a flit read ahead before its
acknowledge arrived is taken by an IDLE flit. If flits are outstanding and no acknowledge has advanced for
``REPLAY_TIMEOUT`` cycles (default 384), the transmitter replays from the oldest unacknowledged flit. After a
retrain within a session it replays every unacknowledged flit. Both timeouts stay well below the watchdog period,
so a lost NAK or a corrupted replay costs a replay, never a retrain.

A cut in the middle of a flit ends that flit on the wire. Its beats after the cut carry a zero payload and an
IDLE header, and its CRC is inverted, so the receiver drops it as a CRC error and uses none of its header. Every
later flit is an IDLE flit with its CRC inverted until the lanes leave the data phase for training. The peer may
still be in the old session until the LOSS message reaches it, and it must not take the new session's
acknowledge and credit fields, so it counts these flits as CRC errors and drops them.

The replay buffer is SECDED protected and scrubbed. A single-bit error in a replayed word is corrected. A double
error, or a slot marked poisoned by the scrubber, is an uncorrectable loss. That flit is sent with its CRC
inverted, no further DATA flit is sent in the session, and the session is cut.

Sideband
--------

Each direction has a sideband clock and data wire. The clock runs at ``clk``/4 (two cycles low and two high per
bit) while a message is sent and is low between messages. Data changes while the clock is low, and the receiver
samples on the rising edge of its synchronized copy of the clock. A die sends a waiting message after exactly 33
idle cycles, sends its answers ahead of its request, and has one request outstanding at a time. A receiver
restarts its bit count after 16 cycles without a rising edge.

A message is 64 bits sent bit 0 first. Bits 63:56 are a CRC-8 (CRC bit 0 in message bit 56) over bits 0 to 55
in sending order, polynomial 0x07, initial value 0xFF, no reflection and no final inversion.

.. list-table:: Sideband message
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - type
     - 1 HELLO, 2 LANE_REPORT, 3 DESKEW_DONE, 4 LINK_UP, 5 RETRAIN, 6 LOSS
   * - 4
     - answer
     - this message answers the peer's request of the same type
   * - 5
     - session
     - HELLO: the sender holds a session
   * - 23:6
     - lane mask
     - LANE_REPORT: the sender's receive good-lane mask
   * - 27:24
     - cause
     - RETRAIN and LOSS: the reason (1 watchdog, 2 register, 3 uncorrectable word, 4 link failed). Either
       watchdog timer gives 1, a write of the retrain bit 2, an uncorrectable word that cuts the session 3, and
       the entry to the failed state 4. Every other message, answers included, carries the cause with which
       the sender's present attempt started (0 if none), and the receiver ignores it.
   * - 31:28
     - attempt
     - the sender's training attempt number
   * - 55:32
     - reserved
     - zero
   * - 63:56
     - CRC-8
     -

Every request is repeated every 384 cycles until its answer arrives or its step times out. HELLO, RETRAIN and
LOSS requests are answered in every state but the disabled one. A received LANE_REPORT, DESKEW_DONE or LINK_UP
request of the current or the previous step is answered, where LANE_TEST counts as part of the LANE_REPORT
step. A message with a bad CRC, or one that the current state does not
expect, is dropped and counted. An answer of the current or the previous step that is no longer awaited, and a
message broken off before its 64th bit, are dropped without a count.

Training
--------

The link state machine trains the link after reset, after a loss and on a retrain. An attempt runs through the
following steps.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - step
     - timeout
     - action
   * - HELLO
     - 1,536
     - All 18 lanes send ``ALIGN_WORD`` and the receiver aligns words. Both sides exchange HELLO. The step is
       done when the own HELLO was answered and a HELLO request of the peer was received.
   * - LANE_TEST
     - 1,280
     - All 18 lanes send PRBS, and the receiver checks every lane. Done when the own check is complete.
   * - LANE_REPORT
     - 1,536
     - Each side reports its receive good-lane mask and receives the peer's. The transmitter keeps sending PRBS
       until the peer's report has arrived. A mask with fewer than 16 good lanes fails the attempt.
   * - DESKEW
     - 1,536
     - The transmitter maps the logical lanes by the peer's mask and sends the lead, the marker and IDLE flits.
       The receiver deskews, and its first flit with a good CRC makes it send DESKEW_DONE. Done when the own
       DESKEW_DONE was answered and the peer's was received.
   * - LINK_UP
     - 1,536
     - Both sides exchange LINK_UP. DATA flits are accepted from this step on. At its end the link is active.
   * - BACKOFF
     - 512
     - After a failed or timed-out step. Then a new attempt starts.

The timeouts and the backoff of one attempt add up to 7,936 cycles. After 8 failed attempts in a row
(``MAX_ATTEMPTS``) the link is failed. It leaves the failed state on a HELLO request from the peer, on a write of
the retrain bit, or when the enable bit is cleared and set again. A lane mask other than lanes 0 to 15 is a lane
repair and is counted.

In the active state the watchdog forces a retrain when flits are outstanding and the acknowledge has not
advanced for the watchdog period, or when no flit with a good CRC has arrived for the watchdog period (default
1,024 cycles, ``WATCHDOG`` register). A retrain also starts on a RETRAIN request, on a HELLO request received in
the active state and on a write of the retrain bit. The side that decides to retrain sends RETRAIN and then
HELLO. A retrain keeps the session. Lane modes change only at a transmit flit boundary.

Loss and sessions
-----------------

A session runs from the end of the LINK_UP step to the next cut. Within a session sequence numbers, credits and
packet positions carry over retrains, so a retrain loses nothing. A session is cut by an uncorrectable word
outside the stream receive buffers, by a failed link, by a LOSS message, by a HELLO that holds no session (the
peer was reset or cut its session), by clearing the enable bit and by a reset of this die. Uncorrectable words
that cut are those of a flit being sent, new or replayed, of a stream ingress buffer, of a segment header being
parsed, of a request or response buffer of MS and of an array of either AXI4 bridge. The side that detects a loss
stops sending DATA flits at once, sends LOSS and trains with a HELLO that holds no session. A die whose link
fails while it holds a session sends LOSS (cause 4) from the failed state, repeated until it is answered, and
does not train. A die that fails without a session has nothing to cut and sends no LOSS. No flit of either
session is accepted while the link is down. Each side restarts its sequence numbers, acknowledges and credit
counts at its cut and when a LINK_UP step ends without a session, and uses the peer's from LINK_UP on.

At the cut each side does the following.

- The replay buffer is emptied and sequence numbers restart at 0. The receiver expects sequence 0 and drops any
  partial segment, and the segments of flits that it has taken but not yet written into a receive buffer,
  acknowledged or not.
- The packer drops its current segment and partial flit, and every transmit credit count restarts at zero.
- Every stream input bridge drops the rest of a packet it has started and empties its ingress buffer.
- Every stream receive buffer keeps its complete entries. When its last packet is open, it appends an abort
  marker in its reserved entry, and the stream output ends that packet with one extra beat that has TLAST and
  TUSER set, TKEEP zero and TDATA zero.
- The request and response receive buffers of MS discard what they hold.
- Every receive buffer advertises its free space minus its reserved entry, never less than zero. When a stream
  buffer was full at the cut, the first entry read afterwards is withheld to restore the reserve.
- The AXI4 subordinate port completes every outstanding transaction with SLVERR (see below).
- The AXI4 manager port marks its outstanding transactions orphaned.
- The loss bit of ``ERR_STATUS`` is set and the interrupt is raised if enabled. The cut counts a loss for every
  channel of which it finds beats in the channel's input not yet sent or in its receive buffer not yet at the
  output port.

AXI4-Stream channels
--------------------

An input beat is taken when TVALID and TREADY are both high. TREADY is low while the link is failed. Packets of
any length from one byte are carried. TKEEP must be all ones on every beat except the last, and on the last
beat a run of ones starting at byte 0. A beat that breaks the rule is carried with bytes 0 to ``h`` kept, where
``h`` is the highest set TKEEP bit (byte 0 alone when TKEEP is zero), and the keep-error bit of ``ERR_STATUS`` is
set. An output beat has TKEEP all ones except on the TLAST beat, where TKEEP marks the packet's valid bytes from
byte 0. TUSER is set only on the TLAST beat of a packet that lost data. Outputs tolerate any TREADY
pattern. Packets of one channel arrive in order and exactly once. Channels are independent, and the order of
packets of different channels is free.

An uncorrectable word in a stream receive buffer does not cut the session. When a data qword is bad, the packet
is delivered to its own end and its TLAST beat has TUSER set. When the side fields of an entry are bad, the
output ends the open packet with an empty beat that has TLAST and TUSER set (TKEEP and TDATA zero), and drops
the following entries up to the next start of packet or abort marker. With no packet open, that empty beat
forms a one-beat packet. Every such entry sets the loss bit of ``ERR_STATUS``, counts the channel's loss
counter and raises the interrupt if enabled.

AXI4 ports of MS
----------------

Subordinate port
~~~~~~~~~~~~~~~~

All burst types (FIXED, INCR and WRAP), lengths of 1 to 256 beats and sizes up to 32 bytes are carried. W data
may arrive before its AW. At most 32 reads and 32 writes are outstanding, and ARREADY or AWREADY stays low while
the limit is reached. A transaction is outstanding from its address handshake until its last R beat or its B is
taken. Responses of one ID come back in the order the requests were issued. R beats of different IDs may
interleave, and the order between different IDs, and between reads and writes, is free, as AXI4 allows. A read
and a write to one address with no response between them may be performed at the far fabric in either order.

Requests are accepted while the link trains and wait for it. When the link fails, every transaction that waits
for it completes with SLVERR as at a cut and is never sent. When the session is cut, every outstanding
transaction completes with SLVERR, in request order per ID: the remaining R beats of a read each with RRESP
SLVERR and RLAST on the burst's last beat, and a B with SLVERR for a write. A write whose W beats have not all
arrived gets its B after the last of them, and those beats are discarded. W beats that arrive ahead of their
AW are kept and belong to the next AW. While the link is failed every new
request completes at once with SLVERR (a write after its W beats).

Manager port
~~~~~~~~~~~~

Requests are issued with their ID, address, length, size, burst, lock, cache, prot, qos, region and strobes
exactly as the far master gave them, and only within a session. A request taken in a LINK_UP step that ends
without a session is dropped and never issued. At most 32 reads and 32 writes are outstanding. RRESP, RLAST and
BRESP are carried back exactly. After a cut, a write burst already started on the port is finished with beats whose WSTRB
is zero, the responses of orphaned transactions are dropped when they arrive, and no request of the new session
is issued until every orphaned write has returned its B. A write issued after an earlier write's SLVERR can
therefore never be overtaken by it.

Registers
---------

The APB port has 32-bit data, no wait states, and byte strobes on writes. An access to an address that is not
listed returns PSLVERR and reads as zero.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x50544432
     - identification
   * - 0x004
     - ``VERSION``
     - RO
     - 0x001 or 0x101
     - [7:0] version 1, [8] build (0 MS, 1 S4)
   * - 0x008
     - ``CTRL``
     - RW
     - 0x5
     - [0] link enable, [1] retrain (write 1 to request, reads 0), [2] scrubber enable
   * - 0x00C
     - ``WATCHDOG``
     - RW
     - 1024
     - [15:0] watchdog period in cycles
   * - 0x010
     - ``NAK_TIMEOUT``
     - RW
     - 256
     - [15:0] NAK repeat time in cycles, values below 64 are not supported
   * - 0x014
     - ``REPLAY_TIMEOUT``
     - RW
     - 384
     - [15:0] replay timeout in cycles, values below 64 are not supported
   * - 0x018
     - ``MAX_SEGMENT``
     - RW
     - 8
     - [3:0] maximum segment length in beats, used clamped to 1 to 8. A write applies to segments granted
       after it and keeps the deficits of the round robin (see Credits).
   * - 0x020
     - ``STATUS``
     - RO
     - 0
     - [3:0] link state, [4] session held, [11:8] training attempt
   * - 0x024
     - ``TX_LANES``
     - RO
     - 0
     - [17:0] good-lane mask of the last LANE_REPORT step, the peer's
   * - 0x028
     - ``RX_LANES``
     - RO
     - 0
     - [17:0] good-lane mask of the last LANE_REPORT step, this die's
   * - 0x030
     - ``ERR_STATUS``
     - W1C
     - 0
     - sticky event bits, see below
   * - 0x034
     - ``INT_ENABLE``
     - RW
     - 0
     - interrupt enable per ``ERR_STATUS`` bit
   * - 0x100 + 4n
     - ``COUNT[n]``
     - RO
     - 0
     - 32-bit saturating counter ``n``, a write clears it

Link states: 0 disabled, 1 HELLO, 2 LANE_TEST, 3 LANE_REPORT, 4 DESKEW, 5 LINK_UP, 6 active, 7 backoff,
8 failed.

.. list-table:: ERR_STATUS bits
   :header-rows: 1

   * - bit
     - event
   * - 0
     - session lost, or stream data lost to an uncorrectable buffer word
   * - 1
     - link failed
   * - 2
     - uncorrectable memory word
   * - 3
     - flit CRC error
   * - 4
     - TMR copy mismatch
   * - 5
     - sideband error
   * - 6
     - TKEEP rule broken on a stream input
   * - 7
     - link up
   * - 8
     - retrain
   * - 9
     - corrected payload word
   * - 10
     - upset in a voted register outside the link state machine

.. list-table:: Counters
   :header-rows: 1

   * - n
     - counts
   * - 0
     - flits received with a CRC error
   * - 1
     - NAKs sent
   * - 2
     - NAKs received
   * - 3
     - replays started
   * - 4
     - retrains
   * - 5
     - trainings that repaired lanes onto spares
   * - 6
     - replay-buffer words corrected by the scrubber
   * - 7
     - uncorrectable words, summed over the decoders that found one in the cycle
   * - 8 to 10
     - cycles in which TMR copy 0, 1 or 2 of the link state machine differed from the vote
   * - 11
     - sideband messages dropped (bad CRC or unexpected)
   * - 12 to 15
     - losses of channel 0 to 3: cuts that find beats of the channel (see Loss and sessions), and
       uncorrectable stream buffer entries
   * - 16
     - beats sent, new or replayed, in which the retry transmitter corrected a word
   * - 17
     - training attempts
   * - 18
     - flits sent
   * - 19
     - flits received with a good CRC
   * - 20
     - payload words corrected by a receive buffer, the unpacker or a bridge, summed over the decoders that
       corrected one in the cycle
   * - 21
     - cycles in which a copy of a voted register outside the link state machine differed from the vote

Each counter has one event. The decoder counters 7 and 20 add the events of every decoder in a cycle, so two
words corrected in one cycle by different decoders count two. A decoder is one receive buffer, the unpacker,
the retry transmitter (counter 7 only), the request or the response side of an AXI4 bridge, or one stream
bridge, and gives at most one event per cycle. Words corrected in one cycle on the two sides of one AXI4 bridge
therefore count two.
The unpacker gives one event for an uncorrectable segment header, in the cycle its loss request rises, and none
while the request is held until the cut.
The mismatch counters 8 to 10 and 21 count cycles in which a copy differed from the vote, so the mismatches of all
units in one cycle count once. Every other counter counts at most one event per cycle. ``irq`` is high while any
``ERR_STATUS`` bit is set whose ``INT_ENABLE`` bit is set.
