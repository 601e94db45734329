Retry unit
==========

The retry unit makes the flit stream reliable. ``ptd_retry_tx`` numbers the
DATA flits, builds the header and the CRC, keeps every unacknowledged flit in
the replay buffer (``ptd_replay_buffer``) and replays on a NAK, on a timeout
or after a retrain. The scrubber (``ptd_scrubber``) keeps the SECDED protected
replay RAM free of accumulated upsets. ``ptd_retry_rx`` checks each received
flit, delivers in-order DATA payloads to the unpacker and produces the
acknowledge and NAK that go back in the other direction.

All control state of the four modules is held in voted registers
(``ptd_tmr_reg``). A single upset in any copy is outvoted in the cycle it
occurs, so it can neither drop nor duplicate a flit. The voted registers and
the flops that stay plain are listed under Upset protection.

Transmit pipeline
-----------------

``rt_lt_beat`` is a register. In every cycle in which ``lt_rt_ready`` is high
the lane transmitter takes that beat and the next beat is loaded. When
``lt_rt_ready`` is low nothing in the unit advances. The ready signal only
changes at flit boundaries, so a stall always falls between beat 0 and beat 1
of a flit. After reset the register holds beat 0 of an IDLE flit.

The kind of the next flit is chosen in the cycle its beat 0 is loaded, in
this order:

#. IDLE after ``fsm_cut``, after a loss, or when a replay restart is waiting
   (this is the IDLE flit before every replay).
#. IDLE while ``fsm_rt_data_en`` is low or the scrubber requests an IDLE flit.
#. A replay flit when a replay is running and its first two beats have been
   read ahead for the sequence number at the replay pointer.
#. A new DATA flit when no replay is running, ``pk_rt_avail`` is high, fewer
   than 32 flits are unacknowledged and the initial RAM fill has finished.
#. IDLE otherwise.

For a new DATA flit ``rt_pk_take`` is high in each of the four load cycles
and ``pk_rt_payload`` is taken in that cycle, with ``rt_pk_beat_idx`` giving
the beat. The beat is four (72,64) code words. Beat 3 uses code words 0 to 2,
and code word 3 is ignored. In the same cycle the code words are decoded, and
the corrected code words are written to the replay RAM while the corrected
data goes into the CRC step (see Payload code).
The sequence number counts as sent when beat 3 has been written, so a flit
cut short by ``fsm_cut`` is never committed and goes out with an IDLE header.

Each load cycle advances the CRC state by one 256-bit step. Beat 3 takes a
single 224-bit step over payload qwords 12 to 14 and the header, starting from
the registered state after beat 2, and its result is inverted into bits
[255:224]. The header is assembled in the same cycle from ``rr_rt_tx_nak``,
``rr_rt_tx_ack``, ``cr_rt_vc`` and ``cr_rt_count``. ``rt_rr_nak_sent`` (when
the nak bit is set) and ``rt_cr_sent`` are pulsed in that cycle, which is the
cycle before the header appears on ``rt_lt_beat``. An IDLE header carries the
newest DATA sequence number sent (255 at the start of a session).

A cut (``fsm_cut``) that comes after beat 0 of a flit has been loaded ends
that flit. Its remaining beats are loaded with a zero payload and an IDLE
header, and its CRC is inverted, so the receiver drops it as a CRC error and
never uses its header. ``rt_fsm_loss`` does not pulse for such a flit. A cut in
the cycle that loads beat 0 makes that flit an ordinary IDLE flit. The lane
transmitter stops only at a flit boundary, so a cut while the lanes are out of
the data phase finds beat 0 of the next flit loaded and not yet sent. The cut
reloads it as beat 0 of an IDLE flit and does not mark the transmitter down,
so the output register holds no half-formed flit and every flit of the next
training's flit stream has a good CRC.

Acknowledges and replay
-----------------------

An acknowledge ``a`` from ``rr_rt_ack_valid`` is used only when ``a`` lies
between the last acknowledged flit and the newest flit sent. It frees every
flit up to and including ``a`` and pulses ``rt_fsm_ack_advance`` when it moves
the window. If a running replay has not yet reached ``a``, the replay pointer
skips to ``a+1`` and the replay goes on without another IDLE flit, so no flit
already acknowledged is replayed ahead of one that is not. The flit choice
takes the replay pointer as registered, which keeps the acknowledge compare off
the replay RAM read. A replay flit chosen in the cycle of an acknowledge that
covers it is therefore still sent, and the pointer moves past it.

A replay is started by a NAK (``rr_rt_nak`` with the acknowledge ``a``, from
``a+1``), by the replay timeout or by ``fsm_rt_resume`` (both from the oldest
unacknowledged flit). A start only records the restart. At the next flit
boundary an IDLE flit is sent and the replay begins, so a NAK that arrives
during a replay abandons the flits already read ahead and restarts after one
IDLE flit. Replay flits go out back to back up to the newest flit sent, and
new DATA flits follow. ``rt_reg_replay`` counts each start.

The window update is arranged for timing. The comparisons of the acknowledge
with the window are made from the registered sequence numbers, once for the
current next sequence number and once for the one after it, and the commit of
beat 3 or the start of a replay flit only selects one result. Two flags of the
next window, flits outstanding and window full, are registered with the window
(``u_occupancy``). The full flag is used in the flit choice and the outstanding
flag drives ``rt_fsm_outstanding`` and the replay timer. Both equal what the
window registers hold in the same cycle, so the flit choice and the output keep
their cycle timing.

Replay read pipeline
--------------------

The replay path reads the RAM two load cycles ahead of the output:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - r
     - RAM read of one beat (four banks, three for beat 3)
   * - r+1
     - rotation of the code words into qword order, push into a two-entry
       queue
   * - r+2
     - pop in the load cycle, SECDED decode, CRC step, output register

Beats 0 and 1 of the next replay flit are read in the load cycles of beats 2
and 3 of the current flit, which must be an IDLE or a replay flit. Beats 2
and 3 of a replay flit are read in its own load cycles 0 and 1. The IDLE flit
before a replay gives the lead time for the first flit and keeps the banks
free of new-flit writes. The queue holds the one beat that arrives during a
lane stall. Read-ahead data that is not used at a flit boundary is flushed
together with any read still in flight.

From the cycle in which ``rr_rt_ack_valid`` shows a NAK, the first replayed
beat appears on ``rt_lt_beat`` 6 to 9 cycles later, depending on where the
current flit is. This is the wait for the flit boundary, the four beats of the
IDLE flit and the output register. A lane stall adds its own length.

Payload code
------------

Payload travels through the unit as (72,64) SECDED code words, check bits
[71:64] above the data. In the load cycle of every beat, new or replayed,
``ptd_retry_tx`` decodes the four code words and the corrected data goes into
the CRC step and the output register, so a payload word is always covered by
its code or by the flit CRC. The new beat and the queued replay beat have a
decoder each, and the corrected data is selected after them. The decoders are
therefore in parallel with the flit choice, and the longest path is one
decode followed by the 256-bit CRC step. Code word 3 of beat 3 is neither
stored nor decoded, because the header and CRC take its place.

The decoder of the new beat (``ptd_secded_fix``) also gives the corrected
code word, which is the word from ``pk_rt_payload`` with the one bit that the
syndrome names inverted, data or check bit. That word is written to the
replay RAM in the same load cycle. It is never encoded again, so an upset in
the decode logic leaves at most one wrong bit in the stored word, which the
scrubber or the replay decode then corrects. The path from the packer's
payload flops through the decoder and the bank select to the RAM write data
is shorter than the decode and CRC step beside it. A word with a double error
is written as taken.

The replay read passes the stored code words through the read queue
unchanged. The decoder of the replayed beat is the last one before the CRC,
so its corrected data goes only into the CRC step, and a word that it
corrects stays in the RAM until the scrubber rewrites it. A single error in a
new beat is therefore counted once. An upset in a stored word is counted by
every replay that reads it and again by the scrubber that rewrites it.

.. list-table::
   :header-rows: 1

   * - Decode in the load cycle
     - Action
   * - single error in a used code word of a new flit
     - corrected data sent and corrected code word stored,
       ``rt_reg_replay_correct`` in the next cycle
   * - single error in a used code word of a replayed flit
     - corrected data sent, stored word left for the scrubber,
       ``rt_reg_replay_correct`` in the next cycle
   * - double error in a used code word of a new or a replayed flit, or a
       poison mark on the slot of a replayed flit
     - CRC of that flit inverted at beat 3, ``rt_fsm_loss`` and
       ``rt_reg_uncorrectable`` in the next cycle, replay stopped, only IDLE
       flits until ``fsm_cut``

A new flit with a double error is still written to the replay RAM and
committed, and the scrubber may later count the stored word again. The peer
drops the flit as a CRC error and no DATA flit follows it, so the loss cuts
the session before any later flit is delivered.

``ptd_retry_rx`` encodes the four qwords of each arriving beat in the same
cycle as the CRC step over the received bits, and the flit stores and the
delivery register hold code words. ``rr_up_payload`` therefore carries code
words, and the unpacker decodes them. The receiver has no decoder, so an
upset in a store reaches the unpacker as a code word with one bit flipped.
The header and CRC qword of beat 3 is not stored, and code word 3 of
delivered beat 3 is zero, which is the code of a zero qword.

The scrubber decodes its own reads of the RAM and writes a corrected word
back with fresh check bits (see Scrubber). No other part of the unit
encodes payload again.

Replay RAM and bank schedule
----------------------------

The buffer has 32 slots (slot = sequence number mod 32) in four single-port
banks of 128 words of 72 bits (``ptd_ram_1p``). Qword ``k`` of slot ``s`` is
placed in bank ``((k mod 4) + s) mod 4`` at row ``4s + k/4``. Each beat of a
flit therefore uses one row in every bank, and beat 3, with its three qwords,
leaves bank ``(3 + s) mod 4`` free. That word is never written by a flit.

Each bank port is given, in this order of priority, to the new-flit write,
the replay read and the scrubber. The write and the replay read never meet in
one cycle because a replay flit is never sent in place of a new one and always
follows an IDLE flit. The write is never delayed.

Scrubber
--------

After reset the scrubber writes the valid code word of zero to every row of
every bank, one row of all four banks per cycle (128 cycles, not counted).
New DATA flits wait for this fill.

The walk then reads every word with its own row pointer per bank, using
cycles in which that bank has neither a write nor a replay read. A read is
decoded by the scrubber's own decoder of that bank in the next cycle, and the
bank issues no other scrub read meanwhile.
The result is handled as follows:

.. list-table::
   :header-rows: 1

   * - Decode
     - Word
     - Action
   * - single error
     - any
     - corrected word written back in a later free cycle, ``rt_reg_scrub_correct``
   * - double error
     - used word of an unacknowledged slot
     - slot marked poisoned, ``rt_reg_uncorrectable``
   * - double error
     - any other
     - zero word written in a later free cycle, ``rt_reg_uncorrectable``

A write-back or a poison mark is dropped when a new flit has written that row
of that bank since the read. A poison mark is cleared when its slot is
written and by ``fsm_cut``. A poisoned word is counted once, although later
passes read it again. The walk, but not the fill, stops while
``reg_rt_scrub_en`` is low, and the pass starts again from row 0 when it is
set.

A pass ends when every bank has read all 128 rows and has no write-back
waiting. Each pass has a budget of 4,096 cycles. A row costs at most three
free cycles of its bank (read, decode, write-back). When the cycles left in
the budget fall to three per remaining row plus a margin of 32 for any bank,
the scrubber requests IDLE flits, which leave every bank free. Because two
consecutive passes both end within 4,096 cycles of their start, any word is
read again within 8,192 cycles.

Under continuous DATA traffic the free bank of beat 3 rotates with the
sequence number, so every bank has one free cycle per four flits (16 cycles)
and a pass takes about 2,048 cycles without any IDLE request. While the link
is idle or stalled a pass takes about 256 cycles.

Receive pipeline
----------------

Beats arrive with ``lr_rr_valid`` and ``lr_rr_beat_idx`` and may be separated
by invalid cycles. Each beat advances the CRC state by one step as it arrives
and is written into one of two flit stores, so a flit can arrive while the
previous one is delivered. A beat out of order aborts the flit and counts as a
CRC error. The cycle after beat 3 holds the CRC result and the header, and the
flit is classified:

.. list-table::
   :header-rows: 1

   * - Flit
     - Action
   * - bad CRC or reserved type
     - dropped, NAK unless one is pending
   * - DATA, expected seq, ``fsm_rr_accept_en`` high
     - delivered, last in-order seq advances, pending NAK cleared
   * - DATA, expected seq, ``fsm_rr_accept_en`` low
     - dropped
   * - DATA, one of the 32 seq below the expected one
     - duplicate, dropped
   * - DATA, any other seq
     - dropped, NAK unless one is pending
   * - IDLE, seq equal to the last in-order seq
     - pending NAK cleared
   * - IDLE, seq 1 to 32 above the last in-order seq
     - NAK unless one is pending

The ack, nak and credit fields of every flit with a good CRC are passed on
(``rr_rt_ack_valid``, ``rr_ta_credit_valid``, ``rr_fsm_good_flit``) one cycle
after the classification. A delivered flit goes to the unpacker as four beats
of code words on consecutive cycles, starting one cycle after the
classification, with code word 3 of beat 3 set to zero.

``rr_rt_tx_nak`` is high while a NAK waits to be sent and is cleared by
``rt_rr_nak_sent``. ``rr_rt_tx_ack`` is the last in-order sequence number.
``fsm_cut`` resets the last in-order seq to 255, clears the NAK state, drops a
flit being assembled and stops a delivery. The link core drives this input of
the receiver with ``fsm_rx_restart``, so the receiver also restarts when a
LINK_UP step ends without a session.

Timeouts
--------

.. list-table::
   :header-rows: 1

   * - Register
     - Default
     - Counts
     - On expiry
   * - ``reg_rt_replay_timeout``
     - 384
     - cycles with flits outstanding, ``fsm_rt_data_en`` high and no loss,
       restarted one cycle after every acknowledge advance and every replay
       start
     - replay from the oldest unacknowledged flit
   * - ``reg_rr_nak_timeout``
     - 256
     - cycles after a NAK was sent while it is still pending
     - the NAK is sent again

A value of zero disables the timeout.

Events
------

.. list-table::
   :header-rows: 1

   * - Output
     - Pulses once per
   * - ``rt_reg_replay``
     - replay started (NAK, timeout, resume)
   * - ``rt_reg_nak_received``
     - good flit received with the nak bit set
   * - ``rt_reg_scrub_correct``
     - cycle in which the scrubber found one or more single errors
   * - ``rt_reg_uncorrectable``
     - loss, or cycle in which the scrubber found new double errors
   * - ``rt_reg_replay_correct``
     - beat sent, new or replayed, in which the transmitter corrected one or
       more words
   * - ``rt_reg_flit_sent``
     - flit sent (IDLE or DATA)
   * - ``rr_reg_flit_received``
     - flit received with a good CRC
   * - ``rr_reg_crc_error``
     - flit with a bad CRC, a reserved type or a broken beat order
   * - ``rr_reg_nak_sent``
     - NAK placed in an outgoing header

Assertions
----------

The bound checkers hold the following properties.

.. list-table::
   :header-rows: 1

   * - Checker
     - Property
   * - ``ptd_retry_tx_chk``
     - at most 32 flits outstanding
   * -
     - a slot is never written while its flit is unacknowledged
   * -
     - the acknowledge only moves forward, within the window
   * -
     - the next sequence number changes only by a commit or a cut
   * -
     - the replay pointer stays inside the window
   * -
     - a replay flit follows an IDLE flit or a replay flit, and is the next
       in sequence unless an acknowledge moved the replay to the oldest
       unacknowledged flit
   * -
     - no replay flit is one that an acknowledge of an earlier cycle covers
   * -
     - no DATA flit is chosen after a loss
   * -
     - an inverted CRC always comes with a loss pulse, and the reverse
   * -
     - an uncorrectable word in a beat of a new or replayed flit marks the
       flit, and one in beat 3 inverts its CRC
   * -
     - a flit is taken only with ``pk_rt_avail``, and a replay beat is always
       ready when it is loaded
   * -
     - every used word of a new beat is written to the replay RAM as a valid
       code word at most one bit from the word taken, or as taken when its
       decoder reports a double error
   * -
     - no new-flit write meets a replay read
   * -
     - a replay flit is chosen only when its beats 0 and 1 were read ahead for
       the replay pointer during the current flit
   * -
     - every beat of an IDLE flit, and every beat loaded after a cut, has a
       zero payload, and an IDLE flit whose CRC, recomputed from the beats on
       the wire, is good has a zero payload on the wire
   * -
     - a flit ended by a cut always has an inverted CRC
   * -
     - a cut while the lanes are stopped leaves beat 0 of an IDLE flit in the
       output register and the transmitter not down
   * -
     - the lane pauses only after the last beat of a flit
   * - ``ptd_replay_buffer_chk``
     - the scrubber only uses free banks, and write and replay read never
       share a bank
   * -
     - no access during the initial fill
   * -
     - the read queue is never popped empty, and no read is issued with a
       flush
   * -
     - the read queue never overflows, its count follows pushes and pops, and
       a flush empties it
   * - ``ptd_scrubber_chk``
     - every pass ends within its 4,096-cycle budget
   * - ``ptd_retry_rx_chk``
     - the last in-order sequence number advances by one and only with a
       delivery
   * -
     - payload beats 0 to 3 are delivered on consecutive cycles
   * -
     - a NAK is requested only while pending, and sent only when requested
   * -
     - a flit with a bad CRC, with no NAK pending, requests a NAK in the next
       cycle and is never delivered
   * -
     - acknowledge and credit fields are passed on only within the session
       (LINK_UP step and ACTIVE), never in the cycle after a cut

Verification
------------

The unit testbench connects die A's transmitter to die B's receiver through a
channel model with a set delay, random gaps, corruption of whole flits and
flit drops. Die B's transmitter sends IDLE flits that return B's acknowledges
and NAKs to die A's receiver. A packer model offers numbered payloads as code words made by the
testbench's own SECDED encoder (the C model that the ``secded`` test checks),
with a double error in the ignored code word 3 of beat 3. Every
flit leaving either transmitter is checked against zlib's ``crc32``, and every
DATA payload on the wire and at B's unpacker is compared with the number it
must carry, so each flit must arrive exactly once and in order. At the
unpacker the code words are compared with the testbench's encoding, and a
code word one bit off counts as a delivered flip. Every test requires the
number of delivered flips to equal the number of flips made in the receiver.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``retry_stream``
     - error-free streaming, 0.25 flits per cycle (one flit every four
       cycles)
   * - ``retry_errors``
     - 1 % of flits corrupted and 0.2 % dropped toward B, 1 % corrupted
       toward A, no loss; then a replay timeout shorter than the acknowledge
       round trip, so acknowledges pass the replay pointer (no acknowledged
       flit may be replayed); then 5 % corruption while the scrubber only gets
       IDLE cycles
   * - ``retry_wrap``
     - NAKs of seq 254 and 255, with the replay crossing the wrap to 0
   * - ``retry_midreplay``
     - a lost NAK, a replay of a full window, and a NAK that arrives during
       that replay
   * - ``retry_ecc``
     - single-bit upset in the RAM word being replayed (corrected and
       counted), then a double-bit upset (loss, inverted CRC, no further
       DATA) and a cut
   * - ``retry_new_double``
     - a double error in one code word of ``pk_rt_payload`` for one take, at
       each beat position of a new flit: that flit leaves with its CRC
       inverted, ``rt_fsm_loss`` and ``rt_reg_uncorrectable`` pulse, no DATA
       flit follows, and the peer delivers exactly the flits before it
   * - ``retry_payload_upset``
     - single-bit flips in every payload register and RAM bank of the unit
       under traffic with 3 % corruption (see Payload upset test)
   * - ``retry_scrub``
     - single-bit errors found and corrected within 8,192 cycles under full
       traffic and while idle, a double error in an idle word cleared, and a
       poisoned live slot ending in a loss
   * - ``retry_resume``
     - three simulated retrains with lost flits in flight, followed by a
       resume
   * - ``retry_cut``
     - a cut at each of the four beat positions of a new, a replayed and an
       IDLE flit with the lanes running, so that B takes the flit ended by
       the cut (exactly one CRC error when the cut comes after beat 0, none
       otherwise), then a cut during a lane stall, each new session starting
       at seq 0
   * - ``retry_cut_stopped``
     - a cut while the lanes are out of the data phase, with beat 0 of a new,
       a replayed or an IDLE flit loaded, in the first, a middle and the last
       stopped cycle, then cuts with the lanes running. Every flit of each
       new flit stream must pass its CRC at both dies, and no cut may give a
       loss pulse
   * - ``retry_ack_replay``
     - IDLE flits toward B corrupted right after a DATA flit, so that B's
       acknowledges of the flits that follow reach A during the replay, in
       every cycle of a flit. The replay must move past acknowledged flits
       without an IDLE flit. An acknowledge must meet a read-ahead replay
       flit one cycle before its choice, which drops it, and in the cycle of
       its choice, which sends it
   * - ``retry_scrub_starve``
     - the scrubber limited to the cycles of IDLE flits under full traffic,
       so that it must request IDLE flits, errors still found within the
       pass budget
   * - ``retry_scrub_race``
     - 400 single and double upsets in live replay words under full
       traffic, so that write-backs, zero words and poison marks race new
       flits, and every slot still holds its last flit at the end
   * - ``retry_stress``
     - 5 % corruption both ways, 2 % drops, gaps, a bursty packer, short
       timeouts and four retrains, no loss
   * - ``retry_upset``
     - single upsets in one copy of every voted register (see Upset
       protection) with 1 % corruption and single-bit RAM errors, no loss and
       no duplicate
   * - ``retry_voted``
     - 48 one-cycle pulses on ``voted_n`` of die A's transmitter, each while
       one beat of a DATA or an IDLE flit is on the wire, beat 3 of a DATA
       flit followed by another DATA flit included. Every flit that differs
       from the lockstep copy's must fail its CRC, every pulse on a DATA flit
       must cost a CRC error at B, and no loss is allowed

In every test a second transmitter and a second receiver run in lockstep
with die A's transmitter and die B's receiver on the same inputs, and every
output of the pair is compared with its lockstep copy in every cycle. The RAM
upsets of the tests are applied to both transmitters. In ``retry_voted`` the
compare rests from each pulse until the flit after the one hit has started,
and the wire checks take the lockstep copy's flit in place of a changed one.

Together the tests reach every line of the four retry modules in the
line coverage that Verilator collects.

Upset protection
----------------

Every control flop of the four modules is one copy of a voted register. The
registers are grouped by the state they hold.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Register
     - Bits
     - Holds
   * - ``ptd_retry_tx.u_window``
     - 35
     - next, acknowledged, replay and current sequence numbers, replay,
       restart and loss flags
   * - ``ptd_retry_tx.u_occupancy``
     - 2
     - flits outstanding and window full flags of the window
   * - ``ptd_retry_tx.u_down``
     - 1
     - a cut was seen and the lanes are still in the data phase, so every flit leaves with a bad CRC
   * - ``ptd_retry_tx.u_flit``
     - 6
     - beat position and kind of the flit on the wire, cut and bad-word flags
   * - ``ptd_retry_tx.u_prefetch``
     - 10
     - read-ahead started and complete flags, and its sequence number
   * - ``ptd_retry_tx.u_timer``
     - 16
     - replay timer
   * - ``ptd_retry_tx.u_events``
     - 6
     - acknowledge advance, loss, replay start, scrub correction,
       uncorrectable and decode correction pulses
   * - ``ptd_replay_buffer.u_read``
     - 4
     - replay read in flight, its bank rotation and last-beat flag
   * - ``ptd_replay_buffer.u_queue``
     - 4
     - read queue pointers and count
   * - ``ptd_scrubber.u_fill``
     - 8
     - initial fill pointer
   * - ``ptd_scrubber.u_timer``
     - 14
     - pass timer
   * - ``ptd_scrubber.u_poison``
     - 32
     - poison mark of every slot
   * - ``ptd_scrubber.u_events``
     - 3
     - IDLE request, correction and uncorrectable pulses
   * - ``ptd_scrubber.g_bank[0:3].u_walk``
     - 4 x 24
     - row pointer, read in flight and its row, write-back pending and its row
   * - ``ptd_retry_rx.u_state``
     - 9
     - last in-order sequence number and pending-NAK flag
   * - ``ptd_retry_rx.u_assembly``
     - 4
     - assembly active flag, next beat index and flit store select
   * - ``ptd_retry_rx.u_check``
     - 35
     - flit-checked flag, CRC result, store select and header of the flit
       under check
   * - ``ptd_retry_rx.u_nak``
     - 17
     - NAK request and NAK timer
   * - ``ptd_retry_rx.u_delivery``
     - 7
     - delivery position and store select, ``rr_up_valid`` and
       ``rr_up_beat_idx``
   * - ``ptd_retry_rx.u_header``
     - 22
     - good-flit, header-valid and CRC-error pulses, and the acknowledge, nak
       and credit fields passed on

This is 330 voted bits, or 990 flops. The mismatch outputs of the registers
of ``ptd_retry_tx``, ``ptd_replay_buffer`` and ``ptd_scrubber`` are ORed into
``rt_reg_mismatch``, and those of ``ptd_retry_rx`` into ``rr_reg_mismatch``.

The following flops stay plain.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Flops
     - Bits
     - Reason
   * - ``ptd_retry_tx`` output beat
     - 256
     - decoded payload and header, covered by the flit CRC
   * - ``ptd_replay_buffer`` RAM banks
     - 4 x 128 x 72
     - code words, corrected on write
   * - ``ptd_replay_buffer`` read queue data
     - 2 x 288
     - code words
   * - ``ptd_scrubber`` write-back word
     - 4 x 72
     - code word
   * - ``ptd_retry_rx`` flit stores and ``rr_up_payload``
     - 2,160 and 288
     - code words
   * - running CRC state of ``ptd_retry_tx`` and ``ptd_retry_rx``
     - 2 x 32
     - an upset fails the CRC check of one flit, which is then replayed
   * - ``rt_reg_nak_received``, ``rt_reg_flit_sent``, ``rr_reg_nak_sent``
     - 3
     - statistics pulses that feed only counters

The code word flops have no reset and are read only under a voted valid or
pointer. The receiver's running CRC has no reset either, because the first
beat of a flit starts from ``CRC_INIT`` and only a beat taken in order reads
it. The transmitter's output beat and CRC state and the statistics pulses are
cleared by ``voted_n``. The reset value of the transmitter's beat and CRC state is the
first beat of an IDLE flit with its CRC, so the first flit after reset needs no
special case, and a transient on one copy net does not touch them.

An upset in a code word flop is corrected by the next decoder, which is the
transmitter's for the read queue, the unpacker's for the receiver, and a
later scrub read or replay for a write-back word. An upset in the packer's
payload flops is corrected by the transmitter before the word is stored. An
upset in the output beat or a CRC state fails the flit at the peer and is
replayed. The CRC state is kept plain also because the voter would lengthen
the decode and 256-bit CRC step, the longest path of the unit.

The ``retry_upset`` test upsets one copy of a random voted register every 2
to 31 cycles under traffic with 1 % corruption in both directions, until
4,000 flits are delivered. Every register and every copy index is hit. Every
output of the upset transmitter and receiver must equal that of its lockstep
copy in every cycle, and the mismatch outputs must pulse exactly once per
upset. The upset paths, below ``tb_retry.u_a_tx`` and ``tb_retry.u_b_rx``,
are:

.. code-block:: text

   u_a_tx.u_window
   u_a_tx.u_occupancy
   u_a_tx.u_down
   u_a_tx.u_flit
   u_a_tx.u_prefetch
   u_a_tx.u_timer
   u_a_tx.u_events
   u_a_tx.u_buffer.u_read
   u_a_tx.u_buffer.u_queue
   u_a_tx.u_buffer.u_scrubber.u_fill
   u_a_tx.u_buffer.u_scrubber.u_timer
   u_a_tx.u_buffer.u_scrubber.u_poison
   u_a_tx.u_buffer.u_scrubber.u_events
   u_a_tx.u_buffer.u_scrubber.g_bank[0].u_walk
   u_a_tx.u_buffer.u_scrubber.g_bank[1].u_walk
   u_a_tx.u_buffer.u_scrubber.g_bank[2].u_walk
   u_a_tx.u_buffer.u_scrubber.g_bank[3].u_walk
   u_b_rx.u_state
   u_b_rx.u_assembly
   u_b_rx.u_check
   u_b_rx.u_nak
   u_b_rx.u_delivery
   u_b_rx.u_header

Payload upset test
------------------

The ``retry_payload_upset`` test flips one bit of a code word every 2 to 21
cycles, plus the wait for a target, until 4,000 flits are delivered, with 3 %
of the flits toward B and 0.5 % toward A corrupted so that replays run. Each
flip is applied with force and release to the instance and to its lockstep
copy, in a word that is certain to be used, so that the lockstep compare
still holds and every flip has a known outcome.

.. list-table::
   :header-rows: 1

   * - Target
     - Chosen when
     - Required outcome
   * - a used code word of ``pk_rt_payload``, for one take
     - a new beat is loaded
     - corrected data on the wire, ``rt_reg_replay_correct`` in the next
       cycle, and the replay RAM word equal to the testbench's encoding of
       the qword
   * - the read queue entry being popped
     - a replay beat is loaded
     - corrected data on the wire, ``rt_reg_replay_correct`` in the next
       cycle
   * - a flit store word not yet delivered
     - a flit is classified for delivery or is being delivered
     - the code word reaches the unpacker exactly one bit off and decodes to
       the expected qword
   * - ``rr_up_payload``
     - ``rr_up_valid`` is high
     - as for a flit store word
   * - a replay RAM word that decodes clean
     - any cycle
     - corrected by the scrubber or a replay, no loss

The flip in ``pk_rt_payload`` stands for an upset in the packer's payload
register, because the transmitter holds no register for a new beat. The test
also requires every bank, every beat position of a new flit, both queue
entries, every flit store word, both tail stores and the delivery register to
be hit, every flit to be delivered once and in order, and no loss. The forced
paths, below ``tb_retry``, are:

.. code-block:: text

   pk_payload
   u_a_tx.u_buffer.queue_data_q
   u_a_tx_ref.u_buffer.queue_data_q
   u_b_rx.store_q
   u_b_rx_ref.store_q
   u_b_rx.store_tail_q
   u_b_rx_ref.store_tail_q
   u_b_rx.up_payload_q
   u_b_rx_ref.up_payload_q

The RAM words are flipped in ``u_a_tx.u_buffer.g_bank[0:3].u_ram`` and in the
same words of ``u_a_tx_ref``, as in the other tests.
