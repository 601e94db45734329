Flit unit
=========

The flit unit moves channel data between the bridges and the retry unit. On
the transmit side ``ptd_tx_arbiter`` chooses segments of the packets that the
bridges hold, within the credits of each virtual channel, and
``ptd_flit_packer`` turns them into the payload qword stream of DATA flits. On
the receive side ``ptd_flit_unpacker`` parses the accepted payload stream back
into entries and writes them into four ``ptd_rx_vc_buffer`` instances, one per
channel. The unpacker also chooses the credit report that goes into every
outgoing flit header (``ptd_credit_report``). The whole path carries one
256-bit beat per cycle, with no idle cycle at segment or flit boundaries.

Transmit arbiter
----------------

Credits
~~~~~~~

Each channel has two 8-bit counters, both modulo 256. The consumed count
``C`` grows by the segment length in the cycle of the grant. The reported
count ``R`` is loaded from ``rr_ta_credit_count`` whenever
``rr_ta_credit_valid`` is high for that channel. The credits available are
``(R - C) mod 256``. Both counters are zero after reset and after
``fsm_cut``, so no segment is granted in a new session before the first
report for its channel arrives. Because the peer never advertises more than
128 entries, a correct stream keeps the available count between 0 and 128.

Segment sizing
~~~~~~~~~~~~~~

``reg_ta_max_seg`` is clamped to 1..8 (0 counts as 1, 9 to 15 count as 8).
A write of ``MAX_SEGMENT`` applies to segments granted after it. For every
channel the arbiter computes

``L = min(held, available, max)``

and the channel is ready when ``L`` is at least 1, that is whenever it holds
a beat of the packet and a credit, so a paused source never keeps its beats
back. Among the ready channels the grant follows the deficit round robin of
the specification (see Turns below). A grant pulses
``ta_br_grant`` for that channel. Each channel has its own
``ta_br_grant_len``, which carries its ``L`` in every cycle and counts only
with the grant. The bridge commits the granted beats in the same cycle and
offers the rest from the next cycle, so one channel can be granted in
consecutive cycles.

Every bridge shows its offer from a voted register, and the grant length goes
back into the bridge's grant pointer in the same cycle. The arbiter forms the
credit limit ``min(available, max)`` from its own registers alone. The offer
then meets one 4-bit comparison per channel (``held`` against the limit),
which selects ``L`` between the limit and ``held``. The channel is ready when
neither is 0. Every grant, its length and its ``eop`` are therefore those of
the rule, and a channel is never granted more beats than it holds or more than
its credits allow. The turn order is decoded from registers alone, and each
channel compares the ready channels ahead of it in parallel, so the grant is
one-hot without a priority chain. The descriptor is selected with that one-hot
vector, and the consumed count of each channel adds its own ``L``. A bridge
sees its own ``L`` rather than the granted one, so the path from its offer
back into it passes only the comparison and the length multiplexer of its own
channel, and the round robin reaches it through the one-bit grant alone.

Turns
~~~~~

Each channel has a signed 5-bit deficit, and ``live`` marks that the
channel granted last (``last_vc``) still holds its turn. The turn order
starts at ``last_vc`` while ``live`` is set and at the next channel
otherwise, so the head of the order comes from three register bits, as the
plain round robin's did from two. A grant to the live channel spends from
its deficit, and a grant to any other channel starts a turn, which adds the
clamped maximum segment ``Q`` first. In both cases the budget ``B`` (the
deficit, plus ``Q`` for a new turn) is formed from registers, and the grant
leaves ``B - L``. ``live`` is loaded with ``L < B``, which the channel's
held compare already selects between ``limit < B`` (registers only) and
``held < B``. A grant to another channel while ``live`` is set clears the
positive rest of the old channel's deficit. These compares load the turn
registers and never reach the grant, so back-to-back grants and the path from
the offer to ``ta_br_grant`` are those of the plain round robin.

A deficit stays between -7 and 8. A live turn goes on only with a positive
deficit, a new turn adds ``Q`` first, and a grant is never longer than the
``Q`` in force in its cycle. A remainder is therefore never below the lower of
the deficit before the grant and ``1 - Q``, no remainder falls below the floor
of -7, and the clamp to it never acts. A write of ``MAX_SEGMENT`` keeps every
deficit (interface specification, Credits).
``fsm_cut`` clears every deficit and ``live``, and the turn order then
starts after ``last_vc``, which keeps its value.

The offer is not registered again in the arbiter. Each bridge forms the
offer that follows a grant of all its held beats before the grant arrives, so
the stream bridges and the AXI4 manager can be granted in consecutive cycles,
one-beat segments (B responses and short R runs) included. The AXI4
subordinate does the same after a read grant, but empties its offer for one
cycle after a write grant, so a write segment is followed by a cycle without
its offer. Its segments of a single beat are AR requests, and write segments
that found one beat held (a header or a W beat of a paused burst).

The descriptor built at the grant takes ``sop``, ``kind``, ``id`` and
``last_bytes`` from the offer. Its ``eop`` is ``eop_held`` and ``L == held``,
and its ``flags`` bit is the OR of ``flag_mask[L-1:0]``.

Descriptor queue
~~~~~~~~~~~~~~~~

Descriptors wait in a two-entry queue whose head drives ``ta_pk_desc`` and
``ta_pk_valid``. A grant is made only while the queue holds fewer than two
descriptors and never in the cycle of ``fsm_cut``. The condition uses the
registered queue count, so the grant does not depend on ``pk_ta_ready``. The
packer takes at most one descriptor per cycle and each descriptor occupies
the packer for at least one cycle, so two entries keep the packer supplied
whenever a credited segment exists.

Packer
------

Payload stream
~~~~~~~~~~~~~~

The packer writes every segment as its header qword (``seg_hdr_t``) followed
by its beats. A beat is four qwords (beat bits [63:0] first) and is followed
by the beat's flag qword from ``br_pk_beat`` when the segment's ``flags`` bit
is set. Beats are popped from the committed queue of the segment's channel
with ``pk_br_pop``, one per cycle.

Every qword is held and sent as a (72,64) code word (``qword_code_t``). Beats
and flag qwords arrive from the bridges as code words and are moved
unchanged, and the packer has no decoder. The segment header is the only
qword made here. It is encoded from the descriptor at the head of the
arbiter's voted queue in the cycle it enters the residue.

In every cycle that has room and a beat to send, the packer appends one chunk
to a residue buffer of 14 code words.
A chunk is the next beat with its flag qword, and for the first beat of a
segment also the segment header, so it holds 4, 5 or 6 qwords. A new
descriptor is taken (``pk_ta_ready``) in the cycle its first chunk is
written.

Retry handshake
~~~~~~~~~~~~~~~

``pk_rt_payload`` comes straight from the first four residue registers, so
the CRC step of the retry transmitter sees it early in the cycle. In every
cycle with ``rt_pk_take`` the residue shifts by the qwords used (4, or 3 for
beat 3), and the new chunk lands behind the qwords that remain. A chunk is
written only when the residue holds at most 8 qwords at the start of the
cycle. The rule ignores the take of the same cycle, so ``pk_br_pop`` and
``pk_ta_ready`` depend only on registers, and the buffer stays within 14
qwords. A residue of 9 or more qwords still holds at least 5 after a take,
and a chunk adds at least as many qwords as a take removes. The residue
therefore never drops below 4 qwords while the current segment still has
beats to pop, and a DATA flit that has started is always supplied.

``pk_rt_avail`` is high when the residue holds at least 4 qwords, or when it
holds the tail of the last segment and no descriptor is waiting. The second
case lets the tail go out in a flit that is completed with padding. When a
descriptor has just arrived and the residue is short, ``pk_rt_avail`` stays
low for the one cycle that the first chunk needs.

Padding
~~~~~~~

If a take finds fewer qwords than it needs, the segment has ended and no
descriptor was ready in time. The missing qwords are sent as the zero code
word (all 72 bits zero, which is the code of a zero qword), and every later
beat of the same flit is all zero, even if a descriptor arrives in the
meantime. The next segment then starts at qword 0 of a later flit.

Unpacker
--------

Parsing
~~~~~~~

``rr_up_payload`` arrives as four code words and is registered first. In the
next cycle, the decode stage, each of the four code words is decoded into a
corrected copy in parallel. The stage registers the code words beside the
fields of each copy that the parse reads: the decoder's single and double
error flags, whether the copy is zero, and the segment header fields. In the
cycle after that the valid qwords of the beat (4, or qwords 0 to 2 of beat 3)
pass through four copies of the parse step, in qword order. The header phase
works on the registered fields of the corrected copy, and data and flag qwords
are passed on as the received code words. The parser has three phases.

.. list-table:: Unpacker parse phases
   :header-rows: 1
   :widths: 15 85

   * - Phase
     - Action on a qword
   * - header
     - A qword whose copy is zero is padding and is skipped. Any other
       qword is taken as a segment header, which sets the remaining beat
       count to ``len``. An uncorrectable qword stops the parser (see
       below).
   * - data
     - The qword goes into the next of four assembly slots. After the fourth
       the entry is complete if ``flags`` is clear, otherwise the flag phase
       follows.
   * - flag
     - The qword is the entry's flag qword and the entry is complete.

After the last beat of a segment the parser returns to the header phase.
Segments span flits freely, since the parse state is kept between beats and
gaps in ``rr_up_valid`` simply hold it.

An entry needs at least four qwords after the one that completed the
previous entry, so at most one entry completes per received beat. The
completed entry uses the segment fields held at the start of the cycle.
Its fields are set as follows.

.. list-table:: Entry fields written by the unpacker
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``data``
     - the four assembled code words
   * - ``flag``
     - the received flag code word, or when ``flags`` is clear the code of
       the implied flag qword (``strb`` all ones, ``resp`` OKAY, ``last`` =
       segment ``eop`` and last beat of the segment), encoded from the voted
       segment state
   * - ``tag.tag.sop``
     - segment ``sop`` and first beat of the segment
   * - ``tag.tag.eop``
     - segment ``eop`` and last beat of the segment
   * - ``tag.tag.last_bytes``, ``kind``, ``id``
     - from the segment header
   * - ``tag.tag.abort``
     - 0
   * - ``tag.check``
     - check bits of the zero-extended tag, encoded from the voted tag
       register ``u_tag`` after it
   * - ``data_bad``, ``tag_bad``
     - 0

The entry is registered, and ``up_vb_write`` is one-hot on the segment's
channel in the following cycle. A received beat therefore reaches the buffer
write port three cycles after it is presented (input register, decode stage
and entry register). The write is suppressed in the
cycle of ``fsm_cut``, so an entry that completes just before the cut is
dropped along with the partial segment.

Header errors
~~~~~~~~~~~~~

A single error in a qword parsed in the header phase (a header or padding)
is corrected in the copy, and ``up_reg_corrected`` pulses in the cycle after
the parse.
It pulses once per beat, however many qwords of the beat were corrected.

A double error in such a qword leaves the segment boundaries unknown. The
parser stops at that qword and sets the halt bit of its voted state. Qwords
before it in the same beat are still parsed, so an entry that they complete
is written in the next cycle. While the halt bit is set no qword is parsed,
no entry is written and ``up_fsm_loss`` is high. The link core ORs the
request into the session loss, and the cut clears the halt bit. Errors in
data and flag qwords are not seen here, because their code words go on to
the receive buffers.

.. list-table:: Unpacker decoder outputs
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Meaning
   * - ``up_reg_corrected``
     - one-cycle pulse for a beat in which a parsed qword was corrected
   * - ``up_fsm_loss``
     - level from the first cycle after an uncorrectable parsed qword until
       the cut

Credit report
~~~~~~~~~~~~~

The unpacker presents ``cr_rt_vc`` and ``cr_rt_count`` to the retry
transmitter at all times. ``cr_rt_vc`` is a register and ``cr_rt_count`` is
the live freed counter of that channel. When ``rt_cr_sent`` is high the
presented count is recorded as the last value reported for the channel.

A channel is dirty when its freed counter differs from the last value
reported for it, or when its force bit is set. All force bits are set at
reset and on the rising edge of ``fsm_link_up`` (the end of every training),
and a channel's force bit clears when it is reported. The channel for the
next header is chosen in each cycle from the state that follows any header
sent in that cycle, by these rules in order:

#. Every eighth header (``CREDIT_FORCE_PERIOD``) reports the next channel of
   the rotation 0, 1, 2, 3, dirty or not.
#. Otherwise the first dirty channel after the round-robin turn is reported.
#. With no channel dirty the last channel reported is repeated.

The header count and the rotation restart at ``fsm_cut``. The round-robin
turn advances only on headers chosen by rule 2. If a forced header moved the
turn as well, it could send the turn back behind a channel that is waiting,
and that channel would wait up to three more headers. With the separate turn
a dirty channel is reported within five headers (four headers at most pass
it by), and two channels that free entries in every cycle are reported
alternately.

Receive buffer
--------------

Organisation
~~~~~~~~~~~~

Each buffer holds ``RX_DEPTH`` (128) entries in one ``ptd_ram_2p``, with one
write port and one read port. The write and read pointers are 8 bits (7
address bits and a wrap bit).

The dual-port macros return undefined data when one address is read and
written in the same cycle, and the buffer never does so. A read is issued
only while the RAM holds at least one entry, and a write is accepted only
while it holds fewer than ``RX_DEPTH`` entries (the advertised space and the
marker reserve guarantee this). With 0 < count < ``RX_DEPTH`` the address
bits of the two pointers differ, so a read and a write in the same cycle
always go to different words. An entry written in cycle ``t`` is read in
cycle ``t + 1`` at the earliest. The checker asserts the rule.

The buffer stores the code words of an entry as the unpacker delivers them
and has no encoder. Data qword ``q`` occupies word bits [72q +: 72], and the
eight check bits of the tag are the top eight bits of the word. Between them
lie the stored bits of the flag code and of the tag. Fields that a channel
never varies are not stored. They are restored on read with the values
below, so an entry that arrives with other values reads back as
uncorrectable. The abort marker of a stream buffer is written with a
constant tag code.

.. list-table:: Stored entry
   :header-rows: 1
   :widths: 20 50 15

   * - Buffer
     - Stored fields above the data codes, from the bottom
     - RAM width
   * - stream
     - tag ``abort``, ``last_bytes``, ``eop``, ``sop``, tag check bits.
       Not stored: the flag code, tag ``kind`` and ``id`` (restored as 0)
     - 128 x 304
   * - request and response (MS)
     - flag bits [34:0] (``strb``, ``resp``, ``last``), flag check bits,
       tag ``id``, ``kind``, ``eop``, ``sop``, tag check bits. Not stored:
       flag bits [63:35] (restored as 0), tag ``last_bytes`` (restored as
       all ones, as the memory-mapped bridges send whole beats) and
       ``abort`` (restored as 0)
     - 128 x 348

A stream entry fills ten macros and an MS entry eleven (Receive buffer macros
below). A stream buffer outputs ``flag`` as the zero code word.

Output stage
~~~~~~~~~~~~

The buffer reads ahead into a two-entry output stage whose head drives
``vb_br_entry`` and ``vb_br_valid`` (first word falls through). A RAM read
is issued whenever the RAM holds an entry and the output stage, counting the
read already in flight and this cycle's pop, has room. In the cycle after
the read every code word of the entry passes a ``ptd_secded_fix`` check
(``g_data_decode``, ``g_ms_flag``, ``u_tag_fix``), and the output stage
loads the corrected code words with the damage flags. The check sits in
series between the RAM output and the output stage, which is one RAM read
and one decode in the cycle. The bridge decodes the codes again at its pins.
An entry written in cycle ``t`` is valid at the output in cycle ``t + 3`` at
the earliest, and a full buffer delivers one entry per cycle while
``br_vb_ready`` stays high.

A corrected code word is the word as read with the one bit inverted that
the syndrome names, a data or a check bit. It is never re-encoded, so an
upset inside the check logic leaves at most one wrong bit, which the
bridge corrects. ``vb_reg_corrected`` pulses for one cycle, one cycle after
the decode, for every entry in which at least one code word has a single
error, and ``vb_reg_uncorrectable`` in the same way for an entry with an
uncorrectable word. The entry leaves with clean code words, so the bridge
does not count the error again. A single error that the decoder places in an
unstored bit can only come from a multiple error and counts as
uncorrectable. The flag and tag then keep their stored bits as read, and
the unstored bits keep their restored values.

Uncorrectable entries
~~~~~~~~~~~~~~~~~~~~~

The decoders mark each entry that goes into the output stage with two flags
of ``rx_entry_t``. ``data_bad`` is set when one of the four data code words
or the flag code word (MS only) is uncorrectable, and ``tag_bad`` when the
tag code word is. An uncorrectable code word goes into the output stage as
read.

A stream buffer delivers a flagged entry like any other, and the receive
bridge applies the rules of the stream unit.

An MS buffer never delivers a flagged entry. When the head of the output stage
is flagged, ``vb_br_valid`` stays low, and ``vb_fsm_loss`` is high while
either entry of the output stage is flagged. The request is a level that stays
high until the cut empties the buffer. The link state machine acts on it only
while it holds a session, so the request that is still high in the cut cycle
starts nothing further. The link core ORs it with the replay loss of the retry
transmitter, so the cut follows one cycle later and discards the entry with
the rest of the buffer. Entries ahead of the flagged one are still delivered
until the cut. A stream buffer holds ``vb_fsm_loss`` low.

Freed counter
~~~~~~~~~~~~~

``vb_up_freed`` starts at 127 for a stream buffer (one entry is kept for the
abort marker) and at 128 for an MS buffer, and grows by one, modulo 256, for
every entry that leaves on ``vb_br_valid`` and ``br_vb_ready``.

Session cut
-----------

``fsm_cut`` acts in the cycle it is high. The link core drives the cut input
of the unpacker and the receive buffers with ``fsm_rx_restart``, so the
receive side also restarts as below when a LINK_UP step ends without a
session. The arbiter and the packer take ``fsm_cut``.

.. list-table:: State at a cut
   :header-rows: 1
   :widths: 20 80

   * - Block
     - Action
   * - arbiter
     - No grant in the cut cycle. The descriptor queue is emptied, and the
       consumed and reported counters and the deficit of every channel
       return to zero.
   * - packer
     - The residue, the current segment and the padding state are dropped.
       Committed beats that were not popped stay with the bridges, which
       empty their own ingress at the cut.
   * - unpacker
     - The input register, the partial segment and the entry completing in
       the cut cycle are dropped. The parser restarts in the header phase and
       its halt bit clears, which drops ``up_fsm_loss``. The credit report
       restarts its header count and rotation.
   * - stream buffer
     - Every entry written stays. If the last entry written has ``eop``
       clear, an abort marker (``abort`` = 1, ``eop`` = 1, all other fields
       zero) is written in the cut cycle.
   * - MS buffer
     - The RAM, the read in flight and the output stage are emptied.

Every buffer then rebases its freed counter to the space it advertises to
the new session. An MS buffer restarts at 128. A stream buffer that holds
``n`` entries after the marker restarts at ``127 - n``. When ``n`` is 128 it
restarts at 0 and does not count the next entry released, which restores the
reserved entry. An entry popped in the cut cycle counts as released before
the rebase. Every channel is marked dirty again at the end of the training
that follows, so the rebased counts reach the peer.

``vb_held`` is high while a buffer holds an entry in its RAM, in a read in
flight or in its output stage. The link core counts a loss of the channel
when ``fsm_cut`` finds it high.

Credit loop
-----------

The receive buffer must hold every entry that can be in flight during one
credit round trip plus one maximum segment, because the arbiter grants a
whole segment against the credits it holds. The round trip is counted from
the grant of an entry to the arrival at the arbiter of the report that
returns its credit. With one stream channel at full rate, the PHY model at 2
cycles of latency and 3 words of skew (test ``top_credit_rtt_s4``), the
cycles of one entry divide as follows.

.. list-table:: Credit round trip of one entry
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycles
   * - grant to pop by the packer, behind the segments granted before it
     - 7 to 10
   * - pop to write into the peer's buffer (packer residue, retry
       transmitter, lanes, PHY, deskew, CRC check of the whole flit,
       unpacker with its decode stage)
     - 23
   * - write to read by the bridge
     - 3
   * - read to the header that reports the freed count
     - 1 to 8, 2.8 on average
   * - header to the credit at the arbiter
     - 17

Only the wait behind earlier segments, the three buffer cycles and the
report choice lie in this unit, and none of them can be shortened by the
12 or more cycles that a 64-entry buffer would need. ``RX_DEPTH`` is
therefore 128. The depth must be a power of two for the wrap bit of the
pointers, and an MS buffer advertises the whole depth in the 8-bit count,
so it must stay below 256. A stream buffer advertises 127 entries, which
covers a round trip of up to 119 cycles with one 8-beat segment. The test
bounds the round trip at 119 cycles, and the measured mean and worst case
are in the README's measured results.

The buffers map onto the dual-port macros of the kit as below. The kit has
no 128-word dual-port macro, so ``ptd_ram_2p`` uses 256-word macros with the
upper half unused.

.. list-table:: Receive buffer macros
   :header-rows: 1
   :widths: 25 25 50

   * - Buffer
     - Array (bits)
     - Macros per buffer
   * - stream
     - 128 x 304 (38,912)
     - 9 x ``RM_IHPSG13_2P_256x32`` and 1 x ``RM_IHPSG13_2P_256x16``
   * - request and response (MS)
     - 128 x 348 (44,544)
     - 11 x ``RM_IHPSG13_2P_256x32``

An S4 die therefore uses 40 macros for its receive buffers and an MS die 42.

Upset protection
----------------

Control state of every block is held in ``ptd_tmr_reg`` voted registers.
The mismatch outputs of all voted registers of a block are ORed into its
``*_reg_mismatch`` output (the credit report's into ``up_reg_mismatch``),
which pulses for one cycle for every upset copy.

.. list-table:: Voted registers
   :header-rows: 1
   :widths: 35 10 55

   * - Register
     - Bits
     - Contents
   * - ``u_tx_arbiter.u_consumed``
     - 32
     - consumed credit count of each channel
   * - ``u_tx_arbiter.u_reported``
     - 32
     - reported credit count of each channel
   * - ``u_tx_arbiter.u_last_vc``
     - 2
     - channel granted last
   * - ``u_tx_arbiter.u_live``
     - 1
     - the channel granted last holds its turn
   * - ``u_tx_arbiter.u_deficit``
     - 20
     - deficit of each channel
   * - ``u_tx_arbiter.u_queue_count``
     - 2
     - descriptor queue occupancy
   * - ``u_tx_arbiter.u_queue``
     - 42
     - two queued segment descriptors
   * - ``u_flit_packer.u_state``
     - 12
     - residue qword count, beats left, channel and ``flags`` of the segment
       in progress, padding state
   * - ``u_flit_unpacker.u_in_state``
     - 3
     - input valid and beat index
   * - ``u_flit_unpacker.u_decode_valid``
     - 4
     - valid qwords of the beat in the decode stage
   * - ``u_flit_unpacker.u_decode_fields``
     - 96
     - for each qword of the decode stage, the single and double error flags
       of its decoder, a zero flag of the corrected copy and the header
       fields that the parse takes (``vc``, ``sop``, ``eop``, ``len``,
       ``last_bytes``, ``flags``, ``kind``, ``id``)
   * - ``u_flit_unpacker.u_parse``
     - 30
     - halt bit (loss request), parse phase, assembly slot (flag-qword
       position), beats left, and
       ``vc``, ``sop``, ``eop``, ``len``, ``last_bytes``, ``flags``,
       ``kind`` and ``id`` of the open segment
   * - ``u_flit_unpacker.u_write``
     - 4
     - write strobe per channel
   * - ``u_flit_unpacker.u_tag``
     - 15
     - ``sop``, ``eop``, ``last_bytes``, ``kind``, ``id`` and ``abort`` of
       the completed entry
   * - ``u_flit_unpacker.u_credit_report.u_state``
     - 49
     - last reported counts, force bits, header count, rotation, last
       channel, round-robin turn, presented channel and its forced bit, and
       the previous ``fsm_link_up``
   * - ``u_rx_vc_buffer.u_wr_ptr``, ``u_rd_ptr``
     - 8 each
     - RAM write and read pointers
   * - ``u_rx_vc_buffer.u_freed``
     - 8
     - freed counter
   * - ``u_rx_vc_buffer.u_control``
     - 5
     - open packet, withheld release, read in flight, output stage count
   * - ``u_rx_vc_buffer.u_bad``
     - 4
     - data and tag damage marks of the two output stage entries

The unit holds 455 voted bits (1,365 flops), of which 132 are in the four
receive buffers. The flops below stay plain. The payload registers hold
(72,64) code words, and an upset in one is corrected by the next decoder on
the path. They have no reset and load only under an explicit enable, and their
words are used only where a voted count, valid or write strobe says that they
are live (the packer's count, the unpacker's input valid and entry write, the
buffer's output count). The event pulses only feed counters and are cleared by
``voted_n``.

The decoded fields of the decode stage lie outside the code, because they are
taken from the corrected copy, so they are voted. A single upset there is
outvoted and counted as a mismatch, and never changes the parse. The code
words of the decode stage are plain, and a header or padding code word there
is not read again.

.. list-table:: Plain flops
   :header-rows: 1
   :widths: 32 12 12 44

   * - Register
     - Bits
     - Reset
     - Contents
   * - packer ``residue_q``
     - 1,008
     - none
     - 14 code words waiting for the flit (headers, beats, flag qwords)
   * - unpacker ``in_payload_q``
     - 288
     - none
     - received beat, four code words
   * - unpacker ``decode_payload_q``
     - 288
     - none
     - the same beat in the decode stage, of which only the qwords that
       ``u_decode_valid`` marks are read
   * - unpacker ``assembly_q``
     - 288
     - none
     - partial beat being assembled, four code words
   * - unpacker ``entry_data_q``, ``entry_flag_q``
     - 360
     - none
     - data and flag code words of the completed entry
   * - unpacker ``up_reg_corrected``
     - 1
     - ``voted_n``
     - header correction pulse
   * - buffer ``out_q``
     - 2 x 383
     - none
     - output stage entries (data, flag and tag code words)
   * - buffer ``vb_reg_corrected``, ``vb_reg_uncorrectable``
     - 2
     - ``voted_n``
     - decoder event pulses for the counters

The output stage holds the code words of an entry (``ptd_pkg::rx_code_entry_t``)
and no bad marks. The marks of both entries live only in the voted ``u_bad``,
and ``vb_br_entry`` takes them from there.

Payload code
~~~~~~~~~~~~

Payload crosses the unit as (72,64) code words and is never decoded and
re-encoded on the way. The unpacker decodes copies beside the code words,
the receive buffer passes on the corrected code words of its read check,
and the words made inside the unit are encoded from voted state where they
are made.

.. list-table:: Code words in the unit
   :header-rows: 1
   :widths: 25 75

   * - Block
     - Made, passed and decoded
   * - packer
     - Passes beat and flag codes from ``br_pk_beat`` to ``pk_rt_payload``.
       Encodes each segment header from the voted descriptor. Padding is
       the zero code word.
   * - unpacker
     - Passes data and flag codes from ``rr_up_payload`` to
       ``up_vb_entry``. Decodes copies of every valid qword in the decode
       stage, votes the fields that the parse reads, and parses headers and
       padding from them. Encodes the implied flag
       qword from the voted segment state and the tag check bits from the
       voted tag register.
   * - receive buffer
     - Stores data, flag and tag codes as written. Checks them on read,
       sets ``data_bad``, ``tag_bad`` and the events, and passes the
       corrected codes to ``vb_br_entry``.

.. list-table:: Error handling
   :header-rows: 1
   :widths: 25 35 40

   * - Where found
     - Single error
     - Double error
   * - unpacker, header or padding qword
     - corrected in the copy, ``up_reg_corrected``
     - parser halted, ``up_fsm_loss`` until the cut
   * - receive buffer, data or flag code
     - ``vb_reg_corrected``, corrected code passed on
     - ``data_bad`` and ``vb_reg_uncorrectable``, code passed on as read
   * - receive buffer, tag code
     - ``vb_reg_corrected``, corrected code passed on
     - ``tag_bad`` and ``vb_reg_uncorrectable``, code passed on as read

A flagged entry then follows the rules of the section on uncorrectable
entries. A code word that leaves the packer with an error is decoded by the
retry transmitter, and one that leaves the output stage by the bridge.

The header decoders and the four parse steps of the unpacker sit in separate
cycles, because together they do not fit one cycle. The parse starts from
the voted fields of the decode stage and the voted parse state. Only the
phase, the slot, the halt bit, the segment's ``flags`` and whether its last
beat is reached pass from step to step. Each step gives its qword a role
(header phase, opening header, data slot, flag, completion), and the segment
fields, the beat count, the assembly slots and the entry are chosen from the
roles afterwards. This is exact because a beat holds at most one completion
and one header, and a header always follows the completion.

Assertions
----------

Each block has a bound checker (``ptd_<module>_chk``).

.. list-table:: Checked properties
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Property
   * - arbiter
     - One grant at most per cycle. The grant length is 1..max and at most
       ``held``, and it equals ``held``, the available credits or the
       maximum. The length never exceeds the available credits, and the available count of every channel stays
       at or below 128, so consumed never passes reported. No grant in the
       cut cycle. A ready channel with room in the queue is always granted.
       Readiness, grant length and ``eop`` are recomputed in the plain form
       of the segment rule and must match, and the grant goes to the first
       ready channel of the turn order. A turn is at most 15 beats, every
       deficit stays within -7..8 and is positive only for the live channel,
       ``live`` follows the sign of the granted channel's remainder, and the
       cut clears the deficits. A waiting descriptor holds steady until taken
       and has a length of 1..8.
   * - packer
     - One pop at most per cycle. A DATA flit starts only with
       ``pk_rt_avail``. Beats are taken in order 0 to 3. The residue stays
       within 14 qwords. A take runs short only once the segment has been
       popped whole, and after the first padding qword the rest of the flit
       is zero.
   * - unpacker
     - At most one entry completes per cycle and ``up_vb_write`` is one-hot
       or zero (design review case R7). No write in the cut cycle. Every
       segment header has a length of 1..8. Payload beats arrive in order.
   * - receive buffer
     - A write finds fewer than 128 entries held (127 for a stream buffer,
       so the reserve is kept). The abort marker finds room. A RAM read finds
       an entry and never goes to the word written in the same cycle. The
       held count stays within 128 and the output stage within two. No write
       in the cut cycle. Data, flag and tag codes enter the output stage
       clean unless their damage flag is set. A presented entry holds steady
       until taken. An MS buffer never presents a flagged entry, and its loss
       request stays high until the cut. A stream buffer never raises a loss
       request.

Verification
------------

Seven tests drive the unit. The benches
encode and decode with the C reference code of the ``secded`` test
(``dv/unit/common/secded_dpi.c``) over DPI and never with the design's
functions.

``flit`` (and ``flit_seed11`` with another seed) connects the arbiter and the
packer through a retry transmitter model to the unpacker and four buffers
(channels 0 and 1 MS, 2 and 3 stream). Four bridge models offer random
packets of 1 to 24 beats with held counts that grow at random rates and an
ingress limit of 16 beats. The MS channels set flag masks, every stream
packet has a random ``last_bytes`` and every MS packet has whole beats.
The bridge models encode every qword. The transmitter model starts a DATA flit whenever
``pk_rt_avail`` is high, with random IDLE flits and random stalls between
beats 0 and 1 of a flit. It decodes every qword it takes, as the retry
transmitter does, and requires it clean. The payload is encoded again and
reaches the unpacker with random invalid cycles, and the credit report of every header
returns to the arbiter 36 cycles later, with 3 % of reports lost in the first
phase. A scoreboard written from the packet model decodes every entry read
from the buffers, as a bridge does, and checks it in order with both damage
flags clear and no code word in error. It checks the freed counters against
their own model in every cycle. No buffer and no unpacker may raise a loss
request or report a correction. The phases cover mixed traffic with maximum segments of 8, 3 and
the clamped values 1 and 8, a throughput window with every channel busy, two
stream channels freeing entries in the same cycles (R1), a cut in the middle
of traffic and a cut with a full stream buffer. In every header the test
requires each dirty channel to be reported within five headers.

``flit_arbiter`` drives the arbiter alone. Four channel models refill their
ingress at one beat per cycle, and a packer model takes a descriptor when the
previous segment has had one cycle per beat. A reference of the deficit round
robin, written from the rule of the specification with its own readiness,
deficits and turn, predicts every grant and its length from the offers and
the credits that the bench has reported, and each grant of the design must
match it. Each phase starts with a cut and measures 20,000 cycles after 400
cycles of warm-up. With one-beat segments beside eight-beat segments, and with
one-beat, eight-beat, three-beat packets and long packets together at
``MAX_SEGMENT`` 8 and 5, every channel must stay ready, get its 1/``N`` share
of the beats within three maximum segments, and the packer must never wait.
A last phase gives channel 1 one credit every ten cycles, channel 2 data and
no credits, and channel 3 credits and no data. Channel 1 must send what its
credits allow, channels 2 and 3 nothing, and channel 0 the rest of the
beats. A plain round robin by segments would give the one-beat channel one beat
in nine (11 %) in the first phase, below the share the test requires.

``flit_arbiter_pause`` runs the same bench with ``+pause``. Two phases hand
channel 0 the first 1 to 16 beats of a 20-beat packet, with the other
channels idle and busy. The held beats must be granted in the fewest
segments, no segment may end the packet during the pause that follows, and
the rest of the packet must end it. A last phase holds the packer with two
8-beat segments waiting and writes ``MAX_SEGMENT`` 3. Those two keep their
length, and every later segment has 3 beats or ends a packet.

``flit_buffer`` drives a stream and an MS buffer directly with random traffic,
fills both to their advertised depth and reads them back one entry per cycle,
and flips stored RAM bits to check correction and detection in the data
codes, the flag code, the tag code and their check bits. Each single error
must be counted once, and every delivered code word must be clean. Double errors in a data code and in the tag code of the stream
buffer must be delivered with ``data_bad`` or ``tag_bad`` set. In the MS
buffer double errors in a data code, the tag code and the flag code (one per
round) are placed behind a good entry,
and the test checks that the loss request rises while the good head is
presented, that the flagged head is then held with ``vb_br_valid`` low and the
request high for 20 cycles, and that a cut empties the buffer, drops the
request and rebases the freed counter, with the stream buffer closing its open
packet at the same cut. During its random traffic it flips one bit of one copy
of a random voted register of either buffer every five cycles (800 upsets).
The scoreboard and the freed-counter model must stay exact, and every upset
must give exactly one mismatch pulse.

``flit_upset`` runs the ``flit`` bench with ``+upset``. A second chain of
arbiter, packer, unpacker and buffers, which is never upset, runs in
lockstep on the same inputs, and every output of every block is compared
with it in every cycle. In each cycle, with a probability of 20 %, one bit
of one copy of a random voted register is flipped with ``TB_UPSET``. The
test counts the mismatch pulses of each block and requires them to equal
the upsets injected into it, and it requires every copy of every register
below to be hit. The scoreboard of the ``flit`` test runs unchanged.

``flit_payload_upset`` runs the ``flit`` bench with ``+payload`` for 18,000
cycles of traffic with 30 % flag qwords and changing rates. In each cycle,
with a probability of 30 %, one bit of a live code word in a random payload
register or RAM word below is flipped. Only one flip at a time is pending on
each side of the retry model, so every flip must come back exactly once: a
packer flip as one single error in the retry transmitter model, a header
flip as one ``up_reg_corrected`` pulse, any other unpacker or RAM flip as
one ``vb_reg_corrected`` pulse with no single error at the bench's bridge
decoder, and an output stage flip as one single error there. The
scoreboard must stay exact, and every target must be hit at least three
times. A flip into a qword that can be a flag qword uses only the stored
flag bits ([34:0] and the check bits). The head of an output stage is not
flipped while it waits to be taken, because the buffer checker requires it
to hold steady. The test then flips two bits of the first qword of a beat
parsed in the header phase and requires ``up_fsm_loss`` in the next cycle,
held with no entry written for 20 cycles until the cut, and low after it.
Traffic and the scoreboard go on after the cut.

.. list-table:: Payload upset paths in ``tb_flit``
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Live words
   * - ``u_flit_packer.residue_q``
     - below ``count_q``
   * - ``u_flit_unpacker.in_payload_q``
     - valid lanes while ``in_valid_q``
   * - ``u_flit_unpacker.assembly_q``
     - filled slots in the data and flag phases
   * - ``u_flit_unpacker.entry_data_q``, ``entry_flag_q``
     - while ``write_q`` is set (flag only for MS channels)
   * - ``g_buffer[0..3].u_rx_vc_buffer.u_ram.g_model.memory_q[address]``
     - from ``rd_ptr_q`` up to ``wr_ptr_q``, written directly
   * - ``g_buffer[0..3].u_rx_vc_buffer.out_q``
     - below ``out_count_q``

Registers are flipped with ``force`` and ``release`` of the whole vector.
RAM words are written directly, as the other RAM fault tests do.

.. list-table:: Upset paths in ``tb_flit``
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Block
   * - ``u_tx_arbiter.u_last_vc``, ``u_live``, ``u_deficit``,
       ``u_consumed``, ``u_reported``, ``u_queue_count``, ``u_queue``
     - arbiter
   * - ``u_flit_packer.u_state``
     - packer
   * - ``u_flit_unpacker.u_in_state``, ``u_parse``, ``u_write``, ``u_tag``,
       ``u_decode_valid``, ``u_decode_fields``, ``u_credit_report.u_state``
     - unpacker
   * - ``g_buffer[0..3].u_rx_vc_buffer.u_wr_ptr``, ``u_rd_ptr``,
       ``u_freed``, ``u_control``, ``u_bad``
     - receive buffers

.. list-table:: Results
   :header-rows: 1
   :widths: 60 40

   * - Measure
     - Result
   * - payload efficiency, every channel busy, no flag qwords, no IDLE flits
     - 0.892 to 0.893 beats per cycle, depending on the random traffic of
       each simulator (bound 0.909 for 8-beat segments)
   * - padding qwords and IDLE flits in that window
     - 0 and 0
   * - reports to each of the two busy channels in 3,000 cycles (R1)
     - about 350 each
   * - back-to-back read of a full buffer
     - 40 entries in 40 cycles
   * - injected single errors (3 in the stream buffer, 5 in the MS buffer)
     - 3 and 5 corrected, every delivered code word clean
   * - stream double errors (data code, tag code)
     - 2 uncorrectable reported, entries delivered with ``data_bad`` and
       ``tag_bad``
   * - MS double errors (data code, tag code, flag code, one per round)
     - 1 uncorrectable reported per round, the entry held, loss request
       high until the cut, no flagged entry delivered
   * - ``flit_buffer``, single-copy upsets
     - 800 upsets and 800 mismatch pulses, no entry lost or repeated,
       freed counters exact
   * - ``flit_upset``, single-copy upsets
     - 6,491 and 6,471 upsets in about 32,350 cycles, as many mismatch
       pulses per block, every copy of all 35 registers hit, no lockstep
       difference
   * - ``flit_payload_upset``, packer flips
     - 349 and 402 flips, as many single errors at the retry model
   * - ``flit_payload_upset``, unpacker and buffer flips
     - 1,440 and 1,443 flips, each corrected once where expected, every
       one of the 13 targets hit at least 63 times (56 on Verilator)
   * - ``flit_payload_upset``, uncorrectable header
     - loss request in the next cycle and held to the cut, no entry written
       (42 checks)
