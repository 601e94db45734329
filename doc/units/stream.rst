AXI4-Stream bridges
===================

Each stream channel has a transmit bridge ``ptd_axis_tx`` and a receive bridge ``ptd_axis_rx``. The transmit
bridge takes the AXI4-Stream input into an ingress buffer and offers the buffered beats to the arbiter as
segments. The receive bridge reads the entries of its receive buffer and drives the AXI4-Stream output. A stream
packet travels as one packet of kind 0 with ID 0 and no flag qwords, one beat per TDATA beat.

Payload crosses both bridges as (72,64) SECDED code words (``qword_code_t``, check bits in [71:64]). TDATA is
encoded at the transmit input pins and decoded at the receive output pins. No bridge re-encodes a word on the
way, and the check of the ingress read passes on the corrected code word.

Transmit bridge
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Direction
     - Type
     - Description
   * - ``s_axis_tdata``
     - in
     - 256
     - input beat, byte 0 in bits [7:0]
   * - ``s_axis_tkeep``
     - in
     - 32
     - kept bytes
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of the packet
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - input handshake
   * - ``br_ta_offer``
     - out
     - ``txc_offer_t``
     - beats of the current packet held and not yet granted
   * - ``br_pk_beat``
     - out
     - ``txc_beat_t``
     - head committed beat as four code words, flag code zero
   * - ``ta_br_grant``, ``ta_br_grant_len``
     - in
     - 1, 4
     - commits the first ``ta_br_grant_len`` held beats
   * - ``pk_br_pop``
     - in
     - 1
     - takes the head committed beat
   * - ``fsm_cut``
     - in
     - 1
     - one-cycle pulse at the end of a session
   * - ``fsm_failed``
     - in
     - 1
     - the link is failed
   * - ``br_reg_keep_error``
     - out
     - 1
     - one-cycle pulse for a beat that breaks the TKEEP rule
   * - ``br_reg_corrected``
     - out
     - 1
     - one-cycle pulse for a beat read with a single error
   * - ``br_reg_uncorrectable``, ``br_fsm_loss``
     - out
     - 1, 1
     - one-cycle pulses for a beat read with an uncorrectable word
   * - ``br_reg_mismatch``
     - out
     - 1
     - a copy of a voted register differs from the vote

Ingress buffer
~~~~~~~~~~~~~~

The buffer holds ``DEPTH`` beats (parameter, default ``INGRESS_DEPTH``, 16, a power of two). Four encoders make
the code words of a beat from ``s_axis_tdata`` before the RAM write, which is the first register of the data.
The codes are split over two ``ptd_ram_2p`` arrays of 144 bits (``g_half[h].u_ram``). Array ``h`` holds qwords
``2h`` and ``2h + 1``, with qword ``2h`` in bits [71:0]. The end-of-packet flag and the index of the highest kept
byte of every beat are held in voted registers beside the RAM, because the offer needs them without a read.

The buffer stays at 16 beats, two maximum segments, and is built from flops. As one array of 16 words of 288
bits (4,608 bits) it would pass the wrapper's 4,096-bit threshold and map to nine two-port macros of 64 words by
32 bits, with three quarters of every macro unused. Split into two arrays of 2,304 bits, it stays in flops and
costs less area than the nine macros. A depth of 64 would fill the macros, but it puts a 64-entry select into the
offer, which is on the longest path of the transmit side, and a cut would discard up to 64 accepted beats. The
bridge and its test also work at a depth of 64.

The RAM is never read at the address that is written in the same cycle, because a read needs a fetch pointer
behind the write pointer and a write needs a free entry.

Four pointers of ``$clog2(DEPTH) + 1`` bits walk the buffer in order: write, grant, fetch and pop. Beats from
pop to grant are committed, beats from grant to write are held. A beat leaves the buffer when it is popped.

TREADY is a flop. It is set when the buffer has room for one more beat after the writes and pops of the
current cycle, so the input runs at one beat per cycle while the link keeps up. TREADY is low during reset and
in the first cycle after it, and it is forced low while ``fsm_failed`` is high.

TKEEP rule
~~~~~~~~~~

TKEEP must be all ones on every beat except the last, and on the last beat a run of ones from byte 0 of at
least one byte. Every beat is taken whatever its TKEEP. The kept-byte count of a beat is the index of its
highest set TKEEP bit plus one, or one byte when TKEEP is zero, so a beat that breaks the rule is still
delivered. Only the count of the packet's last beat is carried (as ``last_bytes``). For a beat that breaks the
rule, ``br_reg_keep_error`` is high in the cycle after the handshake, which sets the keep bit of
``ERR_STATUS``.

Offer
~~~~~

The offer is shown from a voted register (``u_offer_reg``) and formed one cycle ahead. A window of the eight
beats that follow a start pointer is decoded for the first one that ends a packet.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``held``
     - beats up to and including the first packet end in the window, or the held beats capped at 8
   * - ``eop_held``
     - a packet end lies in the window, so it is the ``held``-th beat
   * - ``sop``
     - the last grant ended a packet, or no grant was made since reset or the last cut
   * - ``last_bytes``
     - kept bytes of the packet end minus one, zero when ``eop_held`` is low
   * - ``flag_mask``, ``id``, ``kind``
     - zero

Two windows are decoded in every cycle. One starts at the grant pointer and gives the offer of the next cycle
when there is no grant. The other starts past the beats of the current offer and gives the offer after a grant
of all of them. A shorter grant keeps the end mark and byte count and only shortens ``held``. A grant commits
the first ``ta_br_grant_len`` held beats at the clock edge, and the offer shows the next beats from the
following cycle, so the grant only selects among three values formed from flops and a channel can be granted in
consecutive cycles. ``sop`` comes from ``u_mid_reg``, which a grant loads. Because the offer only counts beats
that are already in the buffer, the arbiter never starts a segment that waits for input, and a slow or paused
source does not hold up the link.

Output stage
~~~~~~~~~~~~

A two-entry stage of flops holds the head of the buffer as code words, and ``br_pk_beat.data`` is its first
entry. The bridge reads the RAM at the fetch pointer whenever the stage, counting a read in flight and the pop of
the current cycle, has room. Read data passes the read check and is written into the stage at the next edge.
With two entries the stage supplies one beat per cycle for pops on consecutive cycles. The pop only selects
the read enable and the stage loads, and TREADY is formed from two compares of the pointers, one for a pop in
the cycle and one without, between which the pop selects.

A new beat is shown in the offer two cycles after it is written (the windows are decoded from the write pointer
into the offer register), so that the stage holds a beat by the first cycle in which it can be popped.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Event for a beat that arrives at an empty buffer
   * - t
     - input handshake, RAM write at the end of the cycle
   * - t + 1
     - RAM read
   * - t + 2
     - write into the stage, the beat is counted in the offer and can be granted
   * - t + 3
     - the beat is on ``br_pk_beat`` and can be popped

Payload code
~~~~~~~~~~~~

The RAM words and the two stage entries hold code words and are plain flops. Every word read from the RAM goes
through one of four ``ptd_secded_fix`` instances (``g_check``) on its way into the stage, and the stage loads the
corrected code word. That word is the word as read with the one bit inverted that the syndrome names, a data
or a check bit, and it is never re-encoded. An upset inside the check logic therefore leaves at most one wrong
bit, which the retry transmitter corrects.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Error in a word read from the RAM
     - Result
   * - single
     - the corrected word goes into the stage, and ``br_reg_corrected`` is high in the cycle after the word
       leaves the RAM
   * - uncorrectable
     - the word goes on as read, and ``br_reg_uncorrectable`` and ``br_fsm_loss`` are high in the cycle after the
       word leaves the RAM

The link core counts the pulses (``CNT_BUFFER_CORRECT`` and ``CNT_UNCORRECTABLE``) and treats ``br_fsm_loss``
as a loss, which cuts the session. A single error in the RAM is counted once, here, and the retry transmitter
and the replay buffer get a clean word. A double error reaches the retry transmitter as read, and the retry
transmitter inverts the flit CRC. An upset in a stage entry comes after the check, so it is not seen by the bridge
and reaches the retry transmitter as a single error.

The check sits in series between the RAM read and the stage flops, which is one RAM read and one decode in the
cycle. ``br_pk_beat`` is driven by the stage flops, so the check is never in series with the packer's logic.

Voted registers
~~~~~~~~~~~~~~~

Every control register of the transmit bridge is a ``ptd_tmr_reg`` (three copies, a majority vote, and a
reload of the vote into every copy in each cycle). A mismatch of any copy raises ``br_reg_mismatch`` for that
cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Instance
     - Width
     - Holds
   * - ``u_input_reg``
     - 3
     - input packet open, drop after a cut, TKEEP error pulse
   * - ``u_pointer_reg``
     - ``3 * PTR_W + 1``
     - write, grant and pop pointers, TREADY
   * - ``u_fetch_reg``
     - ``PTR_W + 3``
     - fetch pointer, read in flight, output stage count
   * - ``u_last_reg``
     - ``DEPTH``
     - end-of-packet flag of every buffered beat
   * - ``u_bytes_reg``
     - ``5 * DEPTH``
     - index of the highest kept byte of every buffered beat
   * - ``u_offer_reg``
     - 26
     - the offer (``txc_offer_t``), ``sop`` unused
   * - ``u_mid_reg``
     - 1
     - packet open at the grant pointer (``sop`` of the offer)
   * - ``u_event_reg``
     - 2
     - corrected and uncorrectable pulses, the second also drives ``br_fsm_loss``

At 16 beats the transmit bridge has 393 voted flops, and at 64 beats 1,287. The RAM is covered by the code, and
the output stage adds 576 plain flops.

Cut and failed link
~~~~~~~~~~~~~~~~~~~

A ``fsm_cut`` pulse empties the buffer and the output stage, resets all pointers, and drops a read in flight.
Grants and pops in the cycle of the cut are ignored. When an input packet is open at the cut (a beat without
TLAST was taken, including in the cycle of the cut itself), the rest of that packet is taken and discarded up
to and including its TLAST beat. The next packet is stored normally.

While ``fsm_failed`` is high, TREADY is low and no beat is taken. Beats already in the buffer stay there.

Receive bridge
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Direction
     - Type
     - Description
   * - ``vb_br_entry``, ``vb_br_valid``
     - in
     - ``rx_entry_t``, 1
     - head entry of the receive buffer, first word fall through
   * - ``br_vb_ready``
     - out
     - 1
     - takes the head entry
   * - ``m_axis_tdata``, ``m_axis_tkeep``
     - out
     - 256, 32
     - output beat
   * - ``m_axis_tlast``, ``m_axis_tuser``
     - out
     - 1, 1
     - last beat, packet error
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - output handshake
   * - ``br_reg_corrected``
     - out
     - 1
     - one-cycle pulse for an output beat with a corrected single error
   * - ``br_reg_loss``
     - out
     - 1
     - loss event, one cycle
   * - ``br_reg_mismatch``
     - out
     - 1
     - a copy of a voted register differs from the vote

An entry becomes one output beat, unless it is dropped as described under Damaged entries. The fields ``sop``,
``eop``, ``last_bytes`` and ``abort`` below are those of the entry tag after correction.

.. list-table::
   :header-rows: 1
   :widths: 24 24 22 15 15

   * - Entry
     - TDATA
     - TKEEP
     - TLAST
     - TUSER
   * - ``abort`` = 0, ``eop`` = 0
     - entry data
     - all ones
     - 0
     - 0
   * - ``abort`` = 0, ``eop`` = 1
     - entry data
     - bytes 0 to ``last_bytes``
     - 1
     - 1 if the packet had a bad data qword
   * - ``abort`` = 1
     - zero
     - zero
     - 1
     - 1
   * - ``tag_bad`` = 1
     - zero
     - zero
     - 1
     - 1

The abort entry is placed by the receive buffer after an open packet at a cut, so the output closes that packet
with one empty error beat. The entry's ``flag`` code and the tag fields ``kind`` and ``id`` are not used, and
``sop`` is used only to end a drop.

Output registers
~~~~~~~~~~~~~~~~

The output is a skid buffer of two registers. TVALID, TLAST and TUSER come from the output register, TDATA and
TKEEP are decoded from it, and ``br_vb_ready`` is the inverted valid flop of the skid register. There is no
combinational path from ``m_axis_tready`` to ``br_vb_ready``. The bridge moves one entry per cycle while
TREADY is high and tolerates any TREADY pattern.

The valid flops, the TLAST, TUSER and error beat flags of both registers and the packet state are voted. A
mismatch of any copy raises ``br_reg_mismatch`` for that cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Instance
     - Width
     - Holds
   * - ``u_valid_reg``
     - 2
     - valid of the output and the skid register
   * - ``u_out_side_reg``
     - 3
     - TLAST, TUSER and error beat flag of the output register
   * - ``u_skid_side_reg``
     - 3
     - TLAST, TUSER and error beat flag of the skid register
   * - ``u_packet_reg``
     - 2
     - dropping to the next start of packet, bad data qword in the open packet

The loss event and correction flops are plain, because they only feed the counters, and are cleared by
``voted_n``. The output and skid code registers have no reset.

Payload code
~~~~~~~~~~~~

The receive buffer passes on corrected tag codes, but an upset in its output stage can still reach the bridge.
The bridge therefore decodes a copy of the tag code (``u_tag_dec``) before the packet rules read ``sop``,
``eop`` and ``abort``. A single error in the tag is corrected there and counted at the output decode below. An
uncorrectable tag arrives as ``tag_bad`` and the decoded fields are then ignored.

The output and skid registers hold the entry's four data codes and its tag code, 311 plain flops each. An error
beat holds zero codes in their place, which decode to zero data without an error. The output register is decoded
combinationally to the pins by four data decoders and one tag decoder. TDATA is the corrected data. TKEEP is
all ones on a beat without TLAST, zero on an error beat, and bytes 0 to ``last_bytes`` of the corrected tag on
any other last beat.

``br_reg_corrected`` is high for one cycle after an output handshake whose beat had a single error in any of
its five codes. A beat that waits under backpressure is counted once. A single error found at the receive
buffer read is corrected and counted there, and the word arrives here clean. Two errors in one word of the
output or skid register are beyond the upset model and are neither corrected nor reported.

Damaged entries
~~~~~~~~~~~~~~~

The receive buffer sets ``data_bad`` on an entry with an uncorrectable data qword and ``tag_bad`` on an entry
whose tag code is uncorrectable. The two cases are handled differently, because a bad data qword leaves the
packet boundaries intact and a bad tag does not.

A packet with a bad data qword is delivered to its own end with every beat, and its TLAST beat carries TUSER.
The data of the bad qword is delivered as the decoder returned it.

An entry with a bad tag becomes an empty error beat, since its ``eop``, ``last_bytes`` and ``abort`` fields
cannot be trusted. The beat ends the open packet, and the bridge then drops entries up to the next entry with
``sop`` or ``abort``. An abort entry met while dropping ends the drop and gives no beat, because the packet was
closed already. An entry with ``sop`` ends the drop and is delivered as the start of a new packet. When no
packet is open, which includes a bad tag met while dropping, the error beat forms a one-beat packet of its own.
The beat is not dropped silently, because the bad tag may have been the start of a packet whose later entries
are dropped, and the consumer must learn that a packet was lost.

``br_reg_loss`` is high for one cycle after the bridge takes an entry with ``tag_bad``, or an entry with
``data_bad`` that it delivers as a data beat. An abort entry or a dropped entry gives no event, whatever its data
flag. The link core turns the event into the loss bit of ``ERR_STATUS``, the channel's loss counter and the
interrupt if enabled. The session goes on.

Assertions
----------

``ptd_axis_tx_chk`` and ``ptd_axis_rx_chk`` are bound to the bridges (``rtl/bridge/stream_chk.f``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Property
   * - ``ptd_axis_tx_chk``
     - TVALID held and the input beat stable until TREADY
   * -
     - TREADY low while failed and in the first cycle after reset
   * -
     - a grant is 1 to ``held`` beats, a pop finds a committed beat
   * -
     - ``held`` is at most 8, ``eop_held`` only with a held beat, ``last_bytes`` zero without a packet end
   * -
     - flag mask, ID and kind are zero, and ``sop`` follows a grant that ended a packet
   * -
     - the output stage holds a beat whenever a committed beat exists
   * -
     - pointers in order, the stage count equals the fetched and unpopped beats, no write into a full buffer
   * -
     - the flag code of ``br_pk_beat`` is zero, and ``br_fsm_loss`` equals ``br_reg_uncorrectable``
   * -
     - every qword without a double error enters the output stage as a clean code word
   * - ``ptd_axis_rx_chk``
     - TVALID held and the output beat stable until TREADY
   * -
     - TKEEP all ones before TLAST, and a run from byte 0 on every beat with TKEEP not zero
   * -
     - a beat with TKEEP zero has TUSER and TDATA zero, and a TUSER beat has TLAST
   * -
     - ``br_vb_ready`` equals the inverted skid flag, and the skid register is only used behind a full output
       register
   * -
     - ``br_reg_corrected`` follows an output handshake

Verification
------------

The unit test ``stream`` (``dv/unit/stream``) runs two channels. Each has a transmit bridge, a link model, a
receive-buffer model of ``RX_DEPTH`` entries and a receive bridge. The link model moves one beat per cycle over
all channels. When no segment is in progress it grants a channel round robin with
``L = min(held, credits, max segment)`` whenever ``L >= 1``. It pops the granted beats from the next
cycle, optionally with random gaps, and turns them into entries with ``sop`` on the first beat of a segment that
starts a packet and ``eop`` with ``last_bytes`` on the last beat of a segment that ends one. Credits are the free
entries of the buffer model.

The testbench makes and checks codes with the C encoder and decoder of ``dv/unit/common/secded_dpi.c`` over
DPI, never with the design's functions. The link model decodes every popped beat and hands a fresh code of the
decoded data to the receive side, as the retry units do across the link. Outside the cut cases, the decoded
beat is compared with the input beats in order. Every qword of a popped beat must be a clean code unless a stage
flip or a double error was made for it, and a flipped qword must differ from the clean code in exactly one bit.

Every output beat is compared with a scoreboard built from the input packets (TDATA, TKEEP, TLAST and TUSER),
and every grant checks ``sop``, ``flag_mask``, ``id`` and ``kind`` against the link model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Checked
   * - random packets
     - 1 to 4,096 bytes, TVALID at 20 to 100 % with pauses of 10 to 60 cycles inside packets, random TREADY,
       link gaps and maximum segments of 1 to 8, exact delivery
   * - slow source
     - a source at 50 % TVALID beside one at 100 %, the link must carry at least 0.9 beats per cycle
   * - paused packet
     - the first 1 to 16 beats of a 20-beat packet, then a pause of 200 cycles: every beat sent before the
       pause must reach the output within 40 cycles, and the packet arrives whole after the pause
   * - TKEEP rule
     - five beats that break the rule are delivered with the kept-byte count above and give five pulses
   * - cut mid-packet
     - ten beats of a packet of ``DEPTH`` + 24 beats cross, the buffer is cut, the output ends the packet with
       the abort beat, the rest of the input packet is taken and dropped, and the next packets arrive intact
   * - cut with whole packets
     - packets waiting in the buffer at the cut are never delivered
   * - failed
     - TREADY stays low for 60 cycles and no beat is taken
   * - single errors in the RAM
     - two stored words with one flipped bit each give two ``br_reg_corrected`` pulses, no loss, and only
       clean popped qwords
   * - double errors in the RAM
     - a word with two flipped bits in qword 1 (array 0) and in qword 2 (array 1) of each channel gives one
       ``br_fsm_loss`` and one ``br_reg_uncorrectable`` pulse each, and no correction
   * - damaged entries
     - entries handed straight to each receive bridge, with output backpressure: a bad data qword mid-packet,
       in a one-beat packet and in a last beat, a bad tag mid-packet, on a start of packet, where a packet
       ends, twice in a row, and followed by an abort entry and an entry without ``sop``, and a bad data qword
       in a packet cut by an abort entry whose own data is flagged. A bad data qword or tag holds a real double
       error, and the side fields of a bad tag are random. The expected beats come from a model of the rules
       above, and the test requires ten loss events per channel
   * - single errors in entries
     - a packet of five entries with one flipped bit each, in a tag check bit, in ``eop``, in ``abort``, in a
       data code and in ``last_bytes``, is delivered exactly and gives five ``br_reg_corrected`` pulses
   * - reset
     - TREADY low in reset and in the first cycle after it
   * - TREADY
     - in every cycle from the second after reset while ``fsm_failed`` is low, TREADY is high when the
       testbench's count of buffered beats was below ``DEPTH`` after the cycle before and low otherwise. The
       count is the beats written less the beats popped, a cut sets it to zero, and the beats of a packet
       dropped after a cut are not written. At least 100 checked cycles must have a full buffer
   * - payload upsets
     - six rounds of random traffic with one flipped payload bit at a time per channel and direction, as listed
       below, every target hit at least 20 times on each channel. Exact data at the pins and at the pop, one
       ``br_reg_corrected`` pulse of the transmit bridge for each RAM flip and none without one, one popped
       qword with one bit flipped for each stage flip, and one ``br_reg_corrected`` pulse of the receive
       bridge for each output or skid register flip
   * - voted registers
     - six rounds of random traffic with an upset in about one cycle of four, in one copy of a random voted
       register of either channel, every register and every copy hit, 1,000 upsets or more

Each bridge has a lockstep copy on the same inputs that is never upset, and TREADY, the offer, the TKEEP, ECC and
loss pulses, ``br_vb_ready``, the receive loss and correction pulses, TVALID, TLAST and TUSER of the two are
compared in every cycle, the popped beat when it is popped and TDATA and TKEEP while TVALID is high. The number
of cycles with ``br_reg_mismatch`` high must equal the number of upsets, and the lockstep copies never report a
mismatch. Payload flips are made in both copies.

Upset paths
~~~~~~~~~~~

The voted register upsets hit ``g_ch[c].u_tx.<instance>`` for the seven transmit instances and
``g_ch[c].u_rx.<instance>`` for the four receive instances above, for channels 0 and 1.

Payload upset paths
~~~~~~~~~~~~~~~~~~~

The payload upsets flip one bit of a word that is sure to be read from the RAM or to leave the unit, in both the
bridge and its lockstep copy. A flop is flipped with ``force`` and ``release`` just after a rising edge. A RAM word is written in place,
because an array word with a variable index cannot be forced.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Path
     - Flipped when
   * - ``g_ch[c].u_tx.g_half[0].u_ram.g_model.memory_q[a]``
     - ``a`` holds a stored beat that is not yet fetched
   * - ``g_ch[c].u_tx.g_half[1].u_ram.g_model.memory_q[a]``
     - ``a`` holds a stored beat that is not yet fetched
   * - ``g_ch[c].u_tx.stage_head_q``
     - the stage holds one beat or two
   * - ``g_ch[c].u_tx.stage_tail_q``
     - the stage holds two beats
   * - ``g_ch[c].u_rx.out_payload_q``
     - TVALID is high
   * - ``g_ch[c].u_rx.skid_payload_q``
     - the skid register is full

The test passes in both simulators with 17,500 to 19,200 output beats, 96,802 to 102,536 checks and 972 to 1,029
payload flips, and a link rate of 1.0 beats per cycle in the slow-source case. It also starts the transmit bridges
from a random state, and it reaches every line of both bridges in the line coverage of Verilator.
