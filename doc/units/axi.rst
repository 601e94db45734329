AXI4 memory bridges
===================

The MS build carries AXI4 memory traffic between the dies through two bridges.
``ptd_axi_sub`` is an AXI4 subordinate port. Local managers issue requests to it,
and it sends them to the far die as request packets on VC 0. ``ptd_axi_mgr`` is
an AXI4 manager port. It takes the request packets arriving from the far die,
issues them on the local fabric and returns the responses as response packets on
VC 1. Both bridges use a 256-bit data bus, 64-bit addresses and 6-bit IDs, and
each moves one beat per cycle in each direction.

Packets
-------

A beat is one receive-buffer entry and one credit. Header beats carry
``mm_hdr_t`` with the AXI address-channel fields in their own positions. The
reserved bits are zero.

.. list-table:: Packets on the memory channels
   :header-rows: 1

   * - Packet
     - VC
     - Kind
     - Beats
     - Flag qwords
   * - Write
     - 0
     - write
     - header beat (AW fields), then AWLEN+1 W beats, eop on WLAST
     - on W beats whose WSTRB is not all ones
   * - Read
     - 0
     - read
     - header beat (AR fields), sop and eop set
     - never
   * - Write response
     - 1
     - write
     - one header beat with ``resp`` = BRESP and ``id`` = BID
     - never
   * - Read data
     - 1
     - read
     - the R beats of one burst, in segments of one ID, see below
     - on beats whose RRESP is not OKAY, and on the last beat of a packet that
       ends before RLAST

A flag qword for a W beat holds WSTRB in ``strb`` and WLAST in ``last``. A flag
qword for an R beat holds RRESP in ``resp``, RLAST in ``last`` and all ones in
``strb``. The bridges fill the flag field of every beat they offer, so a segment
that needs flags for one beat carries correct flags on all of its beats. The
``last_bytes`` field is always 31 because memory beats are full beats.

Read data leaves in runs. A run is a sequence of R beats of one ID that arrived
back to back from the fabric, and it ends at RLAST or where the next beat in
the response ingress belongs to another ID or is a B. A segment holds beats of
one run. Every beat of a run is offered as soon as it is held, the newest one
included, so a segment of eight beats can be granted once eight beats are
waiting.

A packet is open from its sop to its eop, and the bridge keeps one open bit per
ID. A run that ends at RLAST closes the packet with eop and may use implied
flags. A run that is broken by another ID while its last beat is still held also
gets eop, and that beat is given an explicit flag qword with ``last`` = 0, so the
subordinate never takes RLAST from eop alone. A run whose end arrives after its
last beat was granted leaves its packet open without a beat or mark being added.
The segments of other IDs then come in between, as the R packets of different
IDs may interleave at segment boundaries, and the next segment of the open ID
continues its packet with sop clear. The burst's RLAST beat closes it in every
case. The segment format is unchanged.

Subordinate bridge
------------------

Request path
~~~~~~~~~~~~

Accepted AW and AR requests are written into two address queues of 32 entries
each, which hold the two used qwords of the header beat as code words. W beats
are written into a 16-entry write data buffer as four data code words and a flag
code word that holds WSTRB and WLAST. WLAST and a partial-strobe bit are also
kept in a voted register, because they steer the offer.
W beats can arrive before their AW. They wait in the buffer, and WREADY is low
only while the buffer is full. AWREADY never depends on W.

Each queue has a write pointer and a commit pointer. Beats between the commit
and write pointers are held, and granted beats that have not been popped are
committed. The write data buffer also has a read pointer, which moves when a
beat is popped or dropped. The offer always describes one packet:

* the open write packet, or the oldest write whose header has not been granted,
  with ``held`` = header + W beats present, saturated at 8, or
* the oldest AR whose header has not been granted, as a one-beat packet.

The read is offered when no write can be offered, when the last grant was a
write segment, or when the write holds no W beat. A write that holds W beats is
offered with what it holds, and the turn after each write segment lets a read
pass a write burst whose remaining data depends on that read. The offer is
formed from the state of one cycle and shown from a voted register
(``u_offer``) in the next. After a read grant the offer of the next AR is
formed ahead of the grant, so reads can be granted in consecutive cycles. A write grant or a cut empties the offer for one cycle, in
which it is formed again from the state that the grant left. Until
then a push only adds beats and a pop only frees room, so the registered offer
never claims more than the bridge holds. On a grant, the commit pointers of the offered packet move
by the granted length and a segment record (read or write, header present,
length) is written into an eight-entry segment order queue. The offer is empty
while that queue is full. A pop takes the head beat of the head segment from the
AR queue, the AW queue or the write data buffer.

The offer is formed from registers, and the grant and the pop steer only
registers of the bridge. The AWID, AWLEN and ARID of the oldest
ungranted request of each queue are looked up one cycle ahead, at the commit
pointer and one past it, and the grant only selects which of the two is loaded
into ``u_write_head`` or ``u_read_head``. The AW entry also carries its burst
length clipped to eight beats and a flag that its remaining beats and header
fit in one segment. The number of W beats not yet committed and the full flag
of the segment order queue are kept in voted registers beside the pointers, so
the offer starts from compares of small registers rather than from pointer
differences.

Each queue is a ``ptd_axi_sub_stage``, which holds a ``ptd_ram_2p``, its read
register and a two-entry output stage. The RAM is read at the fetch pointer
while the read register is free or the stage has a free entry, and the word in
the read register is corrected and moved into the stage while the stage has a
free entry. Both conditions count the stage without this cycle's pop, so the
RAM's read enable and address come from flops only and the pop steers only the
stage. The read register and two stage entries still give one word per cycle.
The fetch pointer and the read register's valid bit are voted (``u_fetch``), and
so is the stage count (``u_count``). A word is read at the earliest in the cycle
after its write, so no read meets a write of its own address.
``br_pk_beat`` is a multiplexer over the three stages, selected by the head
segment record. A word written in one cycle is in its stage three cycles later.
It is counted in the offer from the cycle after its write and shown in the offer
one cycle later again, so its grant and the first cycle in which the packer can
pop it come no earlier than that. A W beat of a doomed write is dropped from the
stage in the same way as it is popped.

Outstanding tracker
~~~~~~~~~~~~~~~~~~~

Reads and writes have separate trackers of 32 slots. A transaction takes the
lowest free slot when its address is accepted. Slots of one ID form a linked
list in acceptance order, with a head and tail pointer and a count per ID. A read
slot holds the number of beats still to come. A write slot holds a 7-bit write
sequence number, which is compared with the number of WLAST beats accepted so
far to tell whether all of its data has arrived. A per-ID doomed count marks the
oldest entries of the list as failed. A slot is freed when the last response is
loaded into the output register, and that transaction is counted until the
manager takes the response. AWREADY and ARREADY are registered and fall when
this count reaches 32, so at most 32 reads and 32 writes are outstanding as seen
from the port.

Response path
~~~~~~~~~~~~~

Receive entries pass through a two-entry ingress with a registered ready. The
tag of each entry is decoded as it is written, and its kind, ID and a bad flag
are kept in a voted register (``u_in_meta``), so the tracker lookup starts from
voted state. The data and flag code words are kept in a ``ptd_axi_sub_queue``.
A B
entry pops the head of the write list of its ID and is issued on the B channel.
An R entry decrements the head of the read list of its ID and is issued on the R
channel with RRESP and RLAST from its flag qword. R beats leave in arrival order,
so read data of different IDs interleaves where the far side interleaved it. The
R and B outputs are registers that are loaded when empty or accepted.

A response for an ID whose oldest entry is doomed waits until error completion
has removed the doomed entries. Normal responses only arrive for transactions of
the current session, so this wait ends once error completion has run.

Error completion
~~~~~~~~~~~~~~~~

At ``fsm_cut`` every tracked transaction becomes doomed. This includes the
requests still in the address queues, which are emptied, and any request
accepted in the cut cycle. The segment order queue and every commit pointer are
cleared, and the response ingress is flushed. A failed link acts as a cut for
as long as ``fsm_failed`` is high. Every transaction that waits for the link,
also one accepted while it trained without a session, is then doomed and leaves
the queues, so it is never sent. A request accepted while failed is doomed at
once and never enters the address queues.

Doomed reads are completed on the R channel, one ID at a time. The remaining
beats of the head transaction are issued with RRESP SLVERR and zero data, with
RLAST on the last. Doomed writes are completed on the B channel with BRESP
SLVERR once all of their W beats have been accepted. An ID whose head write
still lacks data is blocked until the next WLAST is accepted, to avoid waiting
on one ID while another could complete. Error completion has priority over
normal responses on both channels.

Each tracker registers its drain candidate (``u_drain``): the first ID, in
round-robin order from the one after the ID drained last, that was doomed and,
for writes, not blocked in the previous cycle, together with the head slot of
that ID. A doomed ID therefore waits for at most one transaction of every other
ID. The search over 64 IDs and the head lookup end at a register, and error
completion reads only the slot information of the registered slot. The
candidate is dropped for one cycle after every error completion that frees a
slot, because it was chosen before that completion and can name the same ID
with its old head. A drained read therefore takes one idle cycle after its last
beat, and a drained write one cycle after its B. The first error completion
after a cut comes one cycle later than the search alone would allow. The order
within an ID is kept because only the head of an ID is ever completed, and the
round robin sets the order between IDs.

W beats of doomed writes are discarded at the head of the write data buffer. At
the cut, and in every cycle while the link is failed, the number of bursts to
discard is set to the number of accepted writes whose last beat has not left the
buffer. Beats of writes whose AW has not been accepted yet are kept and sent in
the new session. Requests accepted while the link is training wait in the queues
until a session starts or the link fails.

Upset protection
~~~~~~~~~~~~~~~~

The control state of the subordinate bridge is held in voted registers
(``ptd_tmr_reg``). Each register has three copies that reload the voted value
every cycle, so an upset in one copy is outvoted at once and overwritten at the
next clock edge. The mismatch outputs of all of them are ORed into
``br_reg_mismatch``, which is high in every cycle in which any copy differs
from its vote. Related fields share one register, and a table of the tracker
(slot busy flags, for example) is one register with one enable.

.. list-table:: Voted registers
   :header-rows: 1
   :widths: 20 30 10 40

   * - Module
     - Register
     - Bits
     - Contents
   * - ``ptd_axi_sub_req``
     - ``u_aw_ptr``, ``u_ar_ptr``
     - 12 each
     - write and commit pointers of the AW and AR queues
   * -
     - ``u_aw_ctrl``
     - 448
     - AWID and AWLEN of each of the 32 queued writes
   * -
     - ``u_ar_id``
     - 192
     - ARID of each of the 32 queued reads
   * -
     - ``u_write_head``, ``u_read_head``
     - 21, 7
     - oldest ungranted AW (valid, AWID, beats, clipped beats, one-segment
       flag) and AR (valid, ARID)
   * -
     - ``u_w_state``
     - 21
     - write data buffer pointers, uncommitted beat count and WREADY
   * -
     - ``u_w_side``
     - 32
     - WLAST and partial-strobe flag of each buffer entry
   * -
     - ``u_burst_count``
     - 21
     - write bursts accepted, bursts whose last beat has left, bursts to
       discard
   * -
     - ``u_seg_mem``
     - 48
     - segment order queue (read, header present, length)
   * -
     - ``u_seg_state``
     - 13
     - segment order pointers, full flag and beat position in the head segment
   * -
     - ``u_open_state``
     - 17
     - open write packet (open flag, beats left, ID) and the read preference
   * -
     - ``u_aw_queue.u_fetch``, ``u_ar_queue.u_fetch``, ``u_w_queue.u_fetch``
     - 7, 7, 6
     - fetch pointer and read register valid
   * -
     - ``u_aw_queue.u_count``, ``u_ar_queue.u_count``, ``u_w_queue.u_count``
     - 2 each
     - output stage count
   * -
     - ``u_offer``
     - 37
     - registered offer, its read or write choice, header flag and the beats
       left of the packet before the grant
   * - ``ptd_axi_sub``
     - ``u_loss``
     - 2
     - loss pulse and a held response entry
   * - ``ptd_axi_sub_rsp``
     - ``u_in_state``
     - 5
     - response ingress pointers and its ready
   * -
     - ``u_in_meta``
     - 16
     - kind, ID and bad flag of each ingress entry, from its decoded tag
   * -
     - ``u_in_queue.u_bypass``
     - 1
     - ingress head taken from the bypass register
   * -
     - ``u_write_seq``
     - 14
     - write sequence numbers of accepted AW and accepted WLAST
   * -
     - ``u_write_blocked``
     - 64
     - per-ID block of error completion until the next WLAST
   * -
     - ``u_r_held``
     - 1
     - completed read whose last beat still waits in the R register
   * -
     - ``u_r_port``
     - 10
     - RVALID, RID, RRESP and RLAST
   * -
     - ``u_b_port``
     - 9
     - BVALID, BID and BRESP
   * - ``ptd_axi_sub_tracker`` (read and write)
     - ``u_total``
     - 7
     - transactions tracked and the registered AWREADY or ARREADY
   * -
     - ``u_count``, ``u_doomed``
     - 384 each
     - transactions and doomed transactions per ID
   * -
     - ``u_head``, ``u_tail``
     - 320 each
     - head and tail slot of the list of each ID
   * -
     - ``u_slot_busy``
     - 32
     - slot in use
   * -
     - ``u_slot_next``
     - 160
     - next slot of the same ID
   * -
     - ``u_slot_info``
     - 288 or 224
     - beats still to come (read) or write sequence number (write)
   * -
     - ``u_drain``
     - 18
     - drain candidate (valid, ID, head slot) and the ID after the one drained
       last

The voted state totals 4,751 bits, held in 14,253 flops.

Payload code words
~~~~~~~~~~~~~~~~~~

Payload carries (72,64) SECDED code words through the bridge, with the check
bits above the data and qword 0 in the low bits. Every RAM word keeps a whole
code word in bits 71:0.

.. list-table:: Code words in the subordinate bridge
   :header-rows: 1
   :widths: 25 35 40

   * - Payload
     - Encoded
     - Decoded
   * - AW and AR header qwords 0 and 1
     - at the pins, before the queue
     - fetched word, corrected on its way into the output stage
   * - W data and the flag qword (WSTRB, WLAST)
     - at the pins, before the buffer
     - fetched word, corrected on its way into the output stage
   * - header qwords 2 and 3, flag qword of a header beat
     - all zero, which is a code word
     - by the retry transmitter
   * - response entry tag
     - by the unpacker
     - as the entry is written, into ``u_in_meta``
   * - response entry data and flag qwords
     - by the retry receiver
     - ingress head, every qword, corrected into the R code register
   * - R data
     - by the retry receiver, or all zero for an error completion
     - combinationally from the R code register to RDATA

A decoder that checks a word on its way to another stage is a
``ptd_secded_fix``, which passes on the corrected code word. It inverts the one
data or check bit that the syndrome names and keeps the other stored bits, so
the word is never encoded again, and an upset inside the decoder leaves at most
one wrong bit for the next decoder. A request word therefore enters its output
stage as a clean code word, and the stage passes it to the packer without a
further check. An upset of the stage is corrected by the retry transmitter,
which decodes every beat. RRESP, RLAST and BRESP are loaded into the voted
port registers from the corrected flag qword and header, the R code register
is loaded with the corrected data codes, and RDATA is decoded from that
register.

A single error is counted once, on the bit of ``br_reg_corrected`` of its
side, by the first decoder that finds it: when a request word enters its output stage, when a response entry is written
(tag) or popped (every qword), and when an R beat is taken at the port (an
upset of the R code register). A double error is a loss, and the word goes on
as it was read. In a request word entering its output stage it raises
``br_fsm_loss`` and ``br_reg_uncorrectable``, also for a W beat that is later
dropped, and the word still goes to the packer, where the retry transmitter
inverts the CRC of its flit. A tag
with a double error, or with a correction that names a bit outside the tag, and
a response entry with a double error in any qword are held at the ingress head,
which raises one loss pulse. The cut flushes the entry, and its transaction
completes with SLVERR. A double error in the R code register is found when the
beat is taken and raises the loss in the next cycle.

.. list-table:: Error outputs of ``ptd_axi_sub``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``br_reg_corrected``
     - out
     - 2
     - a single error was corrected in the cycle before, bit 0 on the request
       side (AW, AR and W queues), bit 1 on the response side (tag, response
       entry and R register)
   * - ``br_reg_uncorrectable``
     - out
     - 2
     - an uncorrectable word was found in the cycle before, bit 0 on the
       request side, bit 1 on the response side (a held response entry
       included)
   * - ``br_fsm_loss``
     - out
     - 1
     - one-cycle loss event for the link state machine

All three outputs are registered. Events in one cycle give one pulse. The
correction and uncorrectable flops of the subordinate bridge only feed the
counters and are cleared by ``voted_n``. The registers and arrays below have no
reset, and every decoder on them counts only under the voted valid or pointer
of its word.

.. list-table:: Plain payload registers and arrays
   :header-rows: 1
   :widths: 35 15 50

   * - Registers
     - Bits
     - Contents
   * - ``u_aw_queue``, ``u_ar_queue``
     - 32 x 144 each
     - AW and AR header code words, RAM output and the two-entry output
       stage (``head_code_q``, ``stage_tail_q``)
   * - ``u_w_queue``
     - 16 x 360
     - W data and flag code words, RAM output and the two-entry output
       stage (``head_code_q``, ``stage_tail_q``)
   * - ``u_rsp.u_in_queue``
     - 2 x 360
     - response ingress data and flag code words, RAM output and bypass
       register
   * - ``u_rsp.r_code_q``
     - 288
     - R data code words

The queued header beats include the AWID and AWLEN that the bridge also keeps
voted in ``u_aw_ctrl``, because the beat travels as payload while the voted
copy steers the offer. The bridge has no statistics counters. A voter follows
every voted flop and adds about two gate levels to each path that starts there.
The ingress head correction runs beside the tracker lookup and ends at the R
code register and the voted port registers. The request corrections end at the
output stages.

Upset test
~~~~~~~~~~

``axi_sub_upset`` runs the unit testbench with ``+upset_sub`` (phases random,
cut, random, failed, random, random, seed 5). A second subordinate bridge,
which is never upset, takes the same inputs in lockstep. Every cycle out of
reset, the readies, valids and offer of both are compared, and so are the B, R
and popped request beats wherever their valid qualifies them. The
second bridge's ``br_reg_mismatch`` must stay low. During the run the test
flips one random bit of one random copy of a voted register, at a random
cycle 1 to 24 cycles after the previous upset. Every register is hit once
per round, in a new order, for 50 rounds (46 registers). The number of cycles in which
``br_reg_mismatch`` is high must equal the number of upsets, every register and
every copy index must have been used, and the campaign must finish before the
test ends.

The upset paths, relative to the subordinate bridge, are:

* ``u_req.u_aw_ptr``, ``u_req.u_ar_ptr``, ``u_req.u_aw_ctrl``,
  ``u_req.u_ar_id``, ``u_req.u_w_state``, ``u_req.u_w_side``,
  ``u_req.u_burst_count``, ``u_req.u_seg_mem``, ``u_req.u_seg_state``,
  ``u_req.u_open_state``, ``u_req.u_write_head``, ``u_req.u_read_head``, ``u_req.u_offer``, and
  ``u_fetch`` and ``u_count`` of ``u_req.u_aw_queue``,
  ``u_req.u_ar_queue`` and ``u_req.u_w_queue``
* ``u_loss``
* ``u_rsp.u_in_state``, ``u_rsp.u_in_meta``, ``u_rsp.u_in_queue.u_bypass``, ``u_rsp.u_write_seq``, ``u_rsp.u_write_blocked``,
  ``u_rsp.u_r_held``, ``u_rsp.u_r_port``, ``u_rsp.u_b_port``
* ``u_rsp.u_read_tracker`` and ``u_rsp.u_write_tracker``, each with
  ``u_total``, ``u_count``, ``u_doomed``, ``u_slot_busy``, ``u_slot_next``,
  ``u_slot_info``, ``u_head``, ``u_tail`` and ``u_drain``

.. list-table:: Upset test results
   :header-rows: 1

   * - Simulator
     - Upsets
     - Mismatch cycles
     - Lockstep checks
     - Result
   * - simulator of record
     - 2,300
     - 2,300
     - 28,851
     - pass
   * - Verilator
     - 2,300
     - 2,300
     - 28,851
     - pass

Payload upset test
~~~~~~~~~~~~~~~~~~

``axi_sub_payload`` runs the unit testbench with phases random, payload, double
and random (seed 13). The payload phase keeps random traffic running and flips
one bit of one qword code in one payload word at a time. The word must hold an
entry that is still to be consumed and must equal the same word of the lockstep
bridge. The next flip waits until the flip before it has been counted. Each
flip must give exactly one ``br_reg_corrected`` pulse within 30,000 cycles. The
ten targets are hit in a new order in each of eight rounds, and each must
be hit at least once. Every popped request beat must equal the lockstep beat
exactly, because a flipped word is corrected on its way into the output stage,
and the check bits of every lockstep beat must match an encoder written in the
testbench. Request words that differed from the lockstep bridge as they
entered an output stage are counted, and there must be at least one. RDATA must equal the
lockstep bridge and the reference memory exactly.

The double phase flips two bits of one qword code in a W buffer RAM word, an AR
queue RAM word and the ingress RAM output register, in both bridges, in three
separate cases. Each must raise ``br_fsm_loss`` and ``br_reg_uncorrectable``.
The testbench then cuts the session, and every transaction open at the cut must
complete, with at least one SLVERR.

Forced payload paths
^^^^^^^^^^^^^^^^^^^^

RAM words are changed by assignment and registers with ``force`` and
``release``. The paths, relative to the subordinate bridge, are:

* ``u_req.u_aw_queue``, ``u_req.u_ar_queue`` and ``u_req.u_w_queue``, each
  with ``u_ram.g_model.memory_q[i]`` (a word not yet read, at or behind the
  fetch pointer) and
  ``u_ram.g_model.rd_data_q`` (the read word, before it enters the stage)
* ``u_rsp.u_in_queue``, with ``u_ram.g_model.memory_q[i]`` (a live word
  behind the head), ``u_ram.g_model.rd_data_q`` and ``bypass_code_q`` (the head)
* ``u_rsp.r_code_q``, while RVALID is high and RREADY low

.. list-table:: Payload upset test results
   :header-rows: 1

   * - Simulator
     - Flips
     - Corrections
     - Flipped request words
     - Result
   * - simulator of record
     - 80
     - 80
     - 48
     - pass
   * - Verilator
     - 80
     - 80
     - 48
     - pass

Manager bridge
--------------

Request path
~~~~~~~~~~~~

Receive entries pass through a two-entry ingress (``ptd_axi_mgr_req``, instance
``u_req``) with a registered ready and are dispatched by kind from its head. The
tag of each entry is decoded on arrival, and its control fields (sop, eop, kind
and ID) are held in a voted register. The payload code words go into the
ingress RAM described below. A read header loads the AR output register. A
write header loads the AW output register and opens the write packet with
AWLEN+1 beats to go. A W beat loads the W output register with WSTRB from its
flag qword and WLAST on the last beat of the packet. A read header at the head
is never held back by the W channel, and read and write packets have separate
state. Each output register keeps its payload until the fabric takes it. The AR
and AW registers hold the first two qwords of the header beat as code words
and the ID in a voted register. The W register holds the four data qwords and
the strobes as code words. The pins are driven by decoders on these registers.

Nothing is dispatched until a session has started. A voted flag
(``u_session``) is set while the link is active and cleared at the cut, so the
requests taken in a LINK_UP step wait in the ingress until the link is active,
because a LINK_UP step that ends without a session takes them back.

A request is counted as outstanding when it is loaded into its output register.
Per-ID counts of reads and writes, and their totals, limit the fabric to 32
outstanding reads and 32 outstanding writes.

Response path
~~~~~~~~~~~~~

RREADY and BREADY are registered and never high together. The channel that was
not served last is preferred when both have a response waiting. Accepted
responses are written into a 16-entry response ingress. The data and the
response code are in the response RAM described below. The control fields (B or
R, ID, RLAST, a chain mark and a flag that the response is not OKAY) are in a
voted register. The chain mark is set when an R beat is written directly after an
R beat of the same ID without RLAST. Run detection follows the chain marks of
the nine entries after the commit pointer. The offer is the B at the commit
pointer as a one-beat packet, or the run starting there.

The offer is formed one cycle ahead into a voted register (``u_offer``), from
two windows of the ingress. One starts at the commit pointer and gives the
offer of the next cycle when there is no grant. The other starts past the beats
of the current offer and gives the offer after a grant of all of them. A
shorter grant keeps the end mark of the current offer, shortens its held count
and shifts its flag mask. The grant therefore selects among three values that
were formed from flops, and a burst at full rate shows a whole segment of eight
beats in the cycle after its eighth beat is counted. An uncorrectable word in
the output stage empties the offer until the cut.

The offer counts an entry from the second cycle after it is written, because
the windows are formed from the write pointer of the cycle before. Its RAM read
has then been issued, and the beat is in the output stage by the first cycle in
which it can be popped. The
output stage holds two entries as code words. A read is issued while the stage,
counting the read in flight and this cycle's pop, has room, so one beat per
cycle keeps flowing. A 64-beat burst at full rate is popped in 64 consecutive
cycles, and its first beat is popped 10 cycles after the fabric delivers it.
The room for the next response is formed from the pointers with two compares,
one for a pop in this cycle and one without, and the pop only selects between
them.

Memories and ECC
~~~~~~~~~~~~~~~~

Every payload qword of the manager bridge is carried as a (72,64) SECDED code
word, with the check bits above the data. Request code words arrive from the
receive buffer and response code words are made at the fabric pins. A decoder
that checks a word on its way to a register (``ptd_secded_fix``) loads the
corrected code word, with its stored check bits and only the named bit
inverted. The decoders on the output registers drive the pins. No word is
encoded again inside the bridge.

.. list-table:: Code words in the manager bridge
   :header-rows: 1

   * - Word
     - Made
     - Decoded
   * - request data, header and flag qwords
     - far subordinate bridge, arrive in ``vb_br_entry``
     - ingress head, corrected into the AR, AW and W registers, then the pins
   * - request tag
     - far unpacker
     - on arrival, into the voted ingress control fields
   * - R data
     - encoder on RDATA before the response RAM
     - RAM read, corrected into the output stage, then the retry transmitter
   * - B header qword 1 (BID and BRESP)
     - encoder on BID and BRESP before the response RAM
     - RAM read, corrected into the output stage, then the retry transmitter
   * - response flag qword (RRESP, RLAST, all strobes)
     - encoder on RRESP and RLAST before the response RAM
     - RAM read, corrected into the output stage, then the retry transmitter

A flag qword is stored shortened, as its eight check bits and the data bits
that can be set. The reserved bits, and the strobes of a response flag, have a
known value and are restored before a decoder. This is a shortened code with
the same correction. A B entry carries a flag qword like an R beat with RLAST
set, which the packer does not send because a B segment uses implied flags.

.. list-table:: Arrays and code registers of the manager bridge
   :header-rows: 1

   * - Storage
     - Words x bits
     - Contents
     - Built as
   * - request ingress (``u_req.u_in_ram``)
     - 2 x 331
     - four data code words, then the flag code (strobes, response and last)
     - ``ptd_ram_2p``, flops
   * - ingress bypass (``u_req.bypass_code_q``)
     - 331
     - the entry that becomes the head in the cycle it is written
     - flops
   * - response ingress (``u_rsp.g_half[0].u_ram``)
     - 16 x 144
     - code words of qwords 0 and 1
     - ``ptd_ram_2p``, flops
   * - response ingress (``u_rsp.g_half[1].u_ram``)
     - 16 x 155
     - code words of qwords 2 and 3, then the flag code (response and last)
     - ``ptd_ram_2p``, flops
   * - AR and AW registers (``ar_code_q``, ``aw_code_q``)
     - 2 x 144
     - header qwords 0 and 1
     - flops
   * - W register (``w_code_q``)
     - 331
     - data and flag codes
     - flops
   * - response output stage (``u_rsp.stage_head_q``, ``u_rsp.stage_tail_q``)
     - 2 x 299
     - data and flag codes of the next two beats to pop
     - flops

Bits 71:0 of every array word hold the whole code word of qword 0 (or qword 2
in the upper response array). The response entry is split into two arrays
because 16 entries of 299 bits would exceed the 4,096-bit limit above which the
RAM wrapper maps an array to SRAM macros. A macro of this depth would use nine
or ten dual-port 64-word macros with three quarters of every macro unused,
which costs more area than the flops.

The ingress RAM reads the head one cycle ahead, at the address that the head
will have after the current cycle's pop. The RAM must not read the word it
writes, so an entry that becomes the head in the cycle it is written is also
loaded into the bypass register, and the head is taken from there. The head
is corrected to find uncorrectable words and to read the burst length, and
the corrected code words are loaded into the output registers. The pins are
driven by decoders on those registers.

The code registers and arrays of the manager bridge have no reset. The AR, AW
and W decoders count only at the port handshake, and the head decoders only
while the voted head valid is set.

A single error is counted once on ``br_reg_corrected``, by the first decoder of
the bridge that sees it, as listed below. The words after that decoder are
clean. The response output stage follows the last decoder of the bridge, so a
single error there leaves in ``br_pk_beat`` with one flipped bit and is
corrected in the retry transmitter.

.. list-table:: Where the manager bridge counts a corrected word
   :header-rows: 1

   * - Word
     - Counted
   * - request tag
     - when the entry is written into the ingress
   * - request data, header and flag qwords
     - when the entry leaves the ingress head
   * - upsets of the AR, AW and W registers
     - at the fabric handshake of the register
   * - response word
     - when it is read from the response RAM into the output stage
   * - response output stage
     - not in this bridge (the retry transmitter counts it)

Uncorrectable words
~~~~~~~~~~~~~~~~~~~

A double error found by a decoder of the manager bridge is a loss. The bridge
asserts ``br_fsm_loss`` for one cycle, and the link state machine cuts the
session in the next cycle. The bridge holds the bad word until the cut.

* A request ingress head with an uncorrectable data, header or flag qword, or
  with an uncorrectable tag, is not dispatched. The cut empties the ingress, and
  the filler completes a write burst that had started. An entry that arrives
  with ``data_bad`` or ``tag_bad`` set is held in the same way, but the bridge
  does not raise ``br_fsm_loss`` or ``br_reg_uncorrectable`` for it, because the
  receive buffer has already signaled that loss.
* An uncorrectable response word is found when it is read into the output
  stage, which is at least one cycle before it can be popped. The offer is
  empty from the next cycle until the cut. A beat that had already been
  granted can be popped at the earliest in the cycle in which ``br_fsm_loss``
  is high, so it reaches the packer in the cut cycle and is dropped there.
  ``br_fsm_loss`` must reach the loss input of the link state machine without
  another register.
* An uncorrectable W register goes out with all strobes low, so it writes
  nothing. An uncorrectable AR or AW register is delivered as it decodes,
  because AXI4 does not allow ARVALID or AWVALID to fall before the handshake.
  It is counted and signaled as a loss in the cycle of its handshake. In both
  cases the pins can change while the valid is high.
* A double error in the response output stage is not seen by the bridge. The
  retry transmitter finds it and ends the session.

Only the first uncorrectable word before a cut raises ``br_fsm_loss``.

.. list-table:: ECC event outputs of ``ptd_axi_mgr``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``br_reg_corrected``
     - out
     - 2
     - a corrected word was seen in the cycle before, at one of the points
       listed above, bit 0 on the request side (tag, ingress head, AR, AW and
       W registers), bit 1 on the response side
   * - ``br_reg_uncorrectable``
     - out
     - 2
     - an uncorrectable word was found in the cycle before, bit 0 on the
       request side, bit 1 on the response side
   * - ``br_fsm_loss``
     - out
     - 1
     - one-cycle loss event, ORed into the loss input of the link state
       machine

All three outputs are registered and are high for one cycle per event. Events
of the request and the response side in the same cycle set both bits of
``br_reg_corrected`` or ``br_reg_uncorrectable`` and give one ``br_fsm_loss``
pulse.

Orphan handling
~~~~~~~~~~~~~~~

The request side restarts at ``fsm_rx_restart``, which pulses at every cut and
when a LINK_UP step ends without a session, because the requests taken in such
a step belong to no session. Every outstanding count is then copied into an
orphan count of the same ID, and the request ingress is emptied. Responses for
an ID with a nonzero orphan count are dropped, and R beats are counted against
it at RLAST. The response ingress is emptied at ``fsm_cut``. If a write burst
has started toward the fabric, or its AW has been loaded, the remaining beats
are sent with WSTRB zero and WLAST on the last. The output registers finish the
handshakes they hold. Dispatch of new requests stops until the filler beats are
sent and every orphaned write has returned its B. A new-session write therefore
reaches the fabric after every orphaned write has completed.

Upset protection
~~~~~~~~~~~~~~~~

The control state of the manager bridge is held in voted registers
(``ptd_tmr_reg``). The mismatch outputs of all of them are ORed into
``br_reg_mismatch``.

.. list-table:: Voted registers of the manager bridge
   :header-rows: 1

   * - Register
     - Bits
     - Contents
   * - ``u_req.u_in_wr``, ``u_req.u_in_rd``
     - 2 + 2
     - request ingress write and read pointers
   * - ``u_req.u_in_ready``
     - 1
     - ``br_vb_ready``
   * - ``u_req.u_in_meta``
     - 2 x 11
     - sop, eop, kind and ID of each ingress entry, its bad mark from the
       receive buffer and its uncorrectable tag
   * - ``u_req.u_in_bypass``
     - 1
     - head taken from the bypass register
   * - ``u_ar_id``, ``u_aw_id``
     - 6 + 6
     - ARID and AWID
   * - ``u_ecc``, ``u_rsp.u_ecc``
     - 4 + 4
     - corrected, uncorrectable and loss events, and the lost flag that holds
       the path until the cut
   * - ``u_ar_valid``, ``u_aw_valid``
     - 1 + 1
     - ARVALID and AWVALID
   * - ``u_w_port``
     - 2
     - WVALID and WLAST
   * - ``u_w_open``, ``u_w_left``
     - 1 + 9
     - open write packet and its beats to go
   * - ``u_filler``
     - 1
     - zero-strobe completion of a burst cut short
   * - ``u_session``
     - 1
     - a session has started since the last cut
   * - ``u_rsp_port``
     - 3
     - preferred response channel, RREADY and BREADY
   * - ``u_read_total``, ``u_write_total``
     - 6 + 6
     - outstanding reads and writes
   * - ``u_write_orphan_total``
     - 6
     - orphaned writes still to return a B
   * - ``u_read_track``, ``u_write_track``
     - 768 + 768
     - outstanding and orphan count of every ID (64 x 12 bits each)
   * - ``u_rsp.u_queue``
     - 15
     - response ingress write, commit and read pointers
   * - ``u_rsp.u_meta``
     - 16 x 10
     - B or R, ID, not-OKAY flag, RLAST and chain mark of each entry
   * - ``u_rsp.u_fetch``
     - 8
     - prefetch read pointer, read in flight and stage count
   * - ``u_rsp.u_open``
     - 64
     - open response packet of every ID
   * - ``u_rsp.u_offer``
     - 26
     - registered offer

The voted registers hold 1,894 bits, or 5,682 flops with their three copies.
The arrays and code registers listed under memories and ECC stay plain
(6,994 bits), because every bit of them belongs to a SECDED code word.

Manager tests
~~~~~~~~~~~~~

The testbench follows every granted R segment of the manager bridge.
A segment must have sop set exactly when no packet of its ID is open, in every
test of the bench. The testbench also records, from its own model of the
fabric, where every run of the two IDs ended and which beat carries RLAST. An
eop must fall on the end of a run, the segment that holds RLAST must end with it
and carry eop, and the beats of every burst must add up to its length. The
``e`` phase sends read data from the memory model at full rate in runs of 8, 16,
24, 32, 40 and 64 beats, alternating between two IDs, so that most runs stop
without RLAST right after a whole number of segments. The number of stops, and
a number of packets between one per burst and one per run, are checked. The
phase ends with one 64-beat burst, whose beats must be popped in 64 consecutive
cycles.

The ``g`` phase sends two 48-beat bursts in runs of 8, 5, 16, 3, 12, 1, 9 and 24
beats, at grant rates of 100%, 40% and 10%, with the same checks. It must see at
least one run whose end arrived after its last beat was granted (a run end with
no eop), one run broken by the other ID and closed with eop while its last beat
was held, and one segment of eight beats that ends at RLAST.

The ``a`` phase (test ``axi_mgr_session``) sends requests from an active far
die while this die waits in LINK_UP, and then ends the step without a session,
twice. Nothing may leave the manager port while the step lasts, no request of
such a step may ever reach the fabric, each must complete at the far
subordinate, and the session that follows must carry its own requests only.
No AR, AW or W beat with strobes may be issued outside a session.

The ``m`` phase runs random traffic, a cut and more random traffic while a
second ``ptd_axi_mgr``, which is never upset, runs in lockstep on the same
inputs. One bit of one copy of a voted register, all chosen at random, is
inverted between the falling and the rising clock edge, with 0 to 5 idle cycles
between upsets. Every output is compared with the lockstep copy in every cycle
(``br_pk_beat`` in the cycles in which it is popped). ``br_reg_mismatch`` must
be high after every upset and low in every other cycle, and every copy of every
voted register must have been upset. The upset paths are the following.

.. code-block:: text

   ptd_axi_tb.u_mgr.u_req.u_in_wr
   ptd_axi_tb.u_mgr.u_req.u_in_rd
   ptd_axi_tb.u_mgr.u_req.u_in_ready
   ptd_axi_tb.u_mgr.u_ar_valid
   ptd_axi_tb.u_mgr.u_aw_valid
   ptd_axi_tb.u_mgr.u_w_port
   ptd_axi_tb.u_mgr.u_w_open
   ptd_axi_tb.u_mgr.u_w_left
   ptd_axi_tb.u_mgr.u_filler
   ptd_axi_tb.u_mgr.u_rsp_port
   ptd_axi_tb.u_mgr.u_read_total
   ptd_axi_tb.u_mgr.u_write_total
   ptd_axi_tb.u_mgr.u_write_orphan_total
   ptd_axi_tb.u_mgr.u_read_track
   ptd_axi_tb.u_mgr.u_write_track
   ptd_axi_tb.u_mgr.u_rsp.u_queue
   ptd_axi_tb.u_mgr.u_rsp.u_open
   ptd_axi_tb.u_mgr.u_req.u_in_meta
   ptd_axi_tb.u_mgr.u_req.u_in_bypass
   ptd_axi_tb.u_mgr.u_ar_id
   ptd_axi_tb.u_mgr.u_aw_id
   ptd_axi_tb.u_mgr.u_ecc
   ptd_axi_tb.u_mgr.u_rsp.u_meta
   ptd_axi_tb.u_mgr.u_rsp.u_fetch
   ptd_axi_tb.u_mgr.u_rsp.u_offer
   ptd_axi_tb.u_mgr.u_rsp.u_ecc

The ``x`` and ``y`` phases run random traffic while bits of payload code words
are inverted in ``u_mgr`` and, at the same place, in its lockstep copy, at
random cycles. A word is chosen only while it is live (read later, held in an
output register before its handshake, or waiting in the output stage to be
popped), and the request and the response side each get their next error only
after the previous one has been reported or has left the bridge. The testbench
decodes with its own encoder, built from the Hsiao columns of the code, and
never with the design's functions.

The ``x`` phase inverts one bit of 400 words and hits every array and code
register. All traffic must be delivered exactly at the fabric pins and, after
the far subordinate, at the local master. On the request side the corrected
events must equal the errors. On the response side the corrected events must
equal the errors in the response RAM, and every popped word of ``br_pk_beat``
must be a clean code word or carry exactly one flipped bit, with one such word
for each error of the output stage. No uncorrectable event or loss may occur.
Outside these phases every popped word must be clean.

The response beats reach the subordinate bridge and its lockstep copy alike,
so a flipped output stage word is corrected by both. During the ``x`` and
``y`` phases the lockstep compare requires equal error outputs of the two
subordinates instead of none.

The ``y`` phase inverts two bits of one code word of 40 words, one at a time,
in turn in the response RAM, the request ingress RAM, the bypass register and
the AR, AW and W registers. In the AR and AW registers the two bits are check
bits, so the address that is delivered is the one sent. Each must give exactly
one ``br_fsm_loss`` within 2,000 cycles and one uncorrectable event, and the
testbench then cuts the session as the link state machine would, in the cycle
after the loss. Every W beat whose register decodes as uncorrectable must be
taken with all strobes low, and their number must equal the double errors of
the W register. No AR or AW address, W beat with strobes, or response beat
popped before the loss may hold a corrupted qword, and every transaction must
complete with its normal response or SLVERR.

Forced payload paths
~~~~~~~~~~~~~~~~~~~~

Registers are inverted with ``force`` and ``release``. Array words are written
through the hierarchical path of the RAM model, because a word of an unpacked
array cannot be forced with a variable address.

.. code-block:: text

   ptd_axi_tb.u_mgr.u_req.u_in_ram.g_model.memory_q
   ptd_axi_tb.u_mgr.u_req.bypass_code_q
   ptd_axi_tb.u_mgr.ar_code_q
   ptd_axi_tb.u_mgr.aw_code_q
   ptd_axi_tb.u_mgr.w_code_q
   ptd_axi_tb.u_mgr.u_rsp.g_half[0].u_ram.g_model.memory_q
   ptd_axi_tb.u_mgr.u_rsp.g_half[1].u_ram.g_model.memory_q
   ptd_axi_tb.u_mgr.u_rsp.stage_head_q
   ptd_axi_tb.u_mgr.u_rsp.stage_tail_q

The same paths under ``ptd_axi_tb.u_mgr_shadow`` are inverted in the same
cycle.

.. list-table:: Manager tests
   :header-rows: 1

   * - Test
     - Phases
     - Result
   * - ``axi_mgr_runs``
     - runs, random traffic, copying DMA, runs (seed 3)
     - passes on both simulators, 26 run packets and 44 stops
   * - ``axi_mgr_ingress``
     - ingress runs, random traffic, runs (seed 21)
     - passes on both simulators, 188 and 193 late run ends, 319 and 315
       breaks closed while held, 3 segments of eight beats ending at RLAST
   * - ``axi_mgr_upset``
     - random traffic, upsets (seed 5)
     - passes on both simulators
   * - ``axi_mgr_ecc``
     - random traffic, single errors, random traffic, double errors (seed 9)
     - passes on both simulators, 400 single and 40 double errors

Ordering
--------

.. list-table:: Ordering rules
   :header-rows: 1

   * - Traffic
     - Order
   * - Responses of one ID and direction
     - Kept. The fabric keeps it, the far side forwards in arrival order, and the
       subordinate checks every response against the head of its ID list.
   * - Responses of different IDs
     - Free. R beats of different IDs may interleave at run boundaries.
   * - Reads and writes
     - Free. A read may pass the rest of an open write packet.
   * - Error completions of one ID
     - Kept, in acceptance order.
   * - Error completions of different IDs
     - Round robin, one transaction of each ID in turn. Writes may wait for
       their data.

Buffers
-------

.. list-table:: Storage
   :header-rows: 1

   * - Block
     - Contents
     - Size
   * - Subordinate AW queue
     - code words of the accepted AW fields
     - 32 x 144 bits
   * - Subordinate AR queue
     - code words of the accepted AR fields
     - 32 x 144 bits
   * - Subordinate write data buffer
     - code words of W data and of WSTRB with WLAST
     - 16 x 360 bits
   * - Subordinate segment order queue
     - granted segments (read or write, header, length)
     - 8 x 6 bits
   * - Subordinate response ingress
     - code words of data and flag qword, and the voted kind and ID
     - 2 x 360 bits
   * - Subordinate trackers
     - two sets of 32 slots, with per-ID head, tail, count and doomed count
     - 32 slots each
   * - Manager request ingress
     - code words of receive entries, and their control fields
     - 2 x 331 bits
   * - Manager response ingress
     - code words of R data, B headers and flags, and the control fields
     - 16 x 144 and 16 x 155 bits

The subordinate arrays sit behind ``ptd_ram_2p``. The AW, AR and W arrays are
above 4,096 bits and become macros where the macros are built in. The manager
arrays are described in its own section.

Reset and timing
----------------

Every ready output (AWREADY, WREADY, ARREADY, RREADY, BREADY and
``br_vb_ready``) is a flop, low during reset and in the first cycle after it. A
request is offered from the second cycle after its address or data is accepted. The
subordinate issues an R or B one cycle after the entry reaches the head of its
ingress. The longest paths are the tracker lookup (ID to head slot to slot
information), the two offer windows of the manager (nine-entry run detection
into ``u_offer``) and the flag mask of the subordinate (eight write data
entries into ``u_offer``). On an error completion the
tracker reads the counts and head of the registered drain candidate and of the
ingress head ID in parallel, and the late choice between the two only selects.

In the subordinate, the request corrections lie between the queue RAM's read
register and the output stages, and ``br_pk_beat`` reaches the packer from the
stages through the three-way head select. Both bridges show their offer from a
voted register, so the arbiter starts from flops. After the grant the bridges
only select between values formed beforehand, except for the commit pointers and
the W count, which add the grant length. The packer's pop only steers the output
stages, the stage counts and the read pointers, and the RAM read enables and
addresses come from flops.

Assertions
----------

.. list-table:: Checkers
   :header-rows: 1

   * - Checker
     - Property
   * - ``ptd_axi_sub_chk``
     - Readies low in the first cycle after reset. AW, W and AR stable until
       accepted. B and R stable until accepted. At most 32 reads and 32 writes
       outstanding, counting a response held in the output register. Write data buffer within 16 entries. Every normal R or B has an
       outstanding, not doomed transaction at the head of its ID. RLAST matches
       the remaining beat count. Offer ``held`` at most 8, grant length between 1
       and ``held``, pop only with a committed beat. A request word is popped or
       dropped only from a full output stage. The registered request heads,
       uncommitted W count and segment queue full flag equal the values formed
       from the pointers and the voted AW and AR fields. From the second cycle
       of a failed link every tracked transaction is doomed, and the address
       queues, the segment order queue and the offer are empty.
   * - ``ptd_axi_mgr_chk``
     - Readies low in the first cycle after reset. RREADY and BREADY never both
       high. AW, W and AR stable until accepted. B and R stable until accepted.
       At most 32 reads and 32 writes outstanding. Every R and B matches an
       outstanding transaction of its ID. Response ingress within 16 entries. A
       write header never arrives while a write packet is open. W data never
       arrives without an open write packet. The packet end
       of a W beat matches AWLEN. Offer, grant and pop rules as above. A granted
       R segment has sop set exactly when no packet of its ID is open.

Verification
------------

The unit testbench joins the two bridges through a model of the link for each
VC. The model grants a segment of every held and credited beat up to eight,
pops the granted beats, applies the
segment header rules including implied flag qwords, and delivers the entries
after a random latency into a receive FIFO of ``RX_DEPTH`` entries with credit return. An AXI4
manager model drives the subordinate port with random IDs, FIXED, INCR and WRAP
bursts of 1 to 256 beats, sizes of 1 to 32 bytes, partial strobes, W before AW,
more than 32 outstanding requests and random BREADY and RREADY. A memory model
behind the manager port uses random AWREADY, WREADY and ARREADY, returns
responses out of order across IDs, interleaves R beats of different IDs and
returns SLVERR, DECERR and EXOKAY on marked pages.

Reads are checked byte by byte against a reference memory that is updated from
the write data and strobes when a B is received. Reads and writes to one 4 KB
page never overlap in time, so the expected data is known when the read is
issued. Per-ID order, RLAST and every response code are checked.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Phases
   * - ``axi_bridges``
     - random traffic, limits, held requests, copying DMA, cut, failed, random
       traffic, offer order, response rate (seed 1)
   * - ``axi_bridges_slow``
     - slow link, failed, cut, slow link, copying DMA (seed 7)
   * - ``axi_sub_payload``
     - random traffic, payload upsets, double errors, random traffic (seed 13)
   * - ``axi_sub_write_trickle``
     - paused write burst, random traffic (seed 41)
   * - ``axi_sub_fail_training``
     - failure with requests waiting for the link, random traffic (seed 31)
   * - ``axi_sub_drain_fair``
     - failure without requests, random traffic (seed 37)

The limits phase makes every memory response take 300 cycles and issues short
transactions, first writes only and then mixed, and fails unless the manager port
reaches 32 outstanding reads and 32 outstanding writes. The memory model fails
the test if more than 32 of either kind are open at the fabric. The held
requests phase stops the grants of the request link, issues 40 reads and fails
unless the subordinate's AR queue reaches 32 ungranted requests before the
grants resume. The copying DMA
phase sends the first 64 beats of a 128-beat write, then issues
a read, and sends the second half only after the read data has returned. The cut
phase cuts the session with reads and writes outstanding, including a write with
a 600-cycle response latency whose burst is only half sent. Every transaction
outstanding at the cut must complete with its normal response or SLVERR in
per-ID order, and none may complete twice. The testbench also counts
outstanding transactions at the subordinate port and fails above 32 of either
kind. A new-session write to the same
addresses must land after the orphaned one, and the orphaned burst must be
finished with zero-strobe beats. The failed phase checks that every request
accepted while ``fsm_failed`` is high completes with SLVERR before the link
returns.

The offer order phase holds the grants of the request link while a 16-beat
write, with all of its data, and three single-beat reads are accepted. Once
grants resume, a read grant must never be followed by another read grant while
the write still has a segment to send, and at least two reads must be granted
before the last write segment. The response rate phase holds RREADY and BREADY
high through 200 random transactions. The subordinate must take a receive
entry in every cycle in which one is offered, and at least 100 entries must
have been taken in the cycle after another.

The paused write phase holds a 16-beat write after its third W beat, with 24
reads queued behind it. The header and the three held beats must leave in one
segment with sop and without eop, at most one read may be granted before it,
and all 24 reads must be granted while the burst pauses.

The two failure phases fail the link without a session, with RREADY and BREADY
held high. In the first, six reads and writes are accepted while the link
trains and must stay open for 100 cycles, and the link then fails while reads
and writes of those and random IDs keep arriving. In the second, the link
fails before any request. In both, every transaction must complete with
SLVERR within 591 cycles of the latest of its acceptance, its last W beat and
the failure, which allows one 8-beat transaction of every other ID before it,
and none may reach the far fabric after the link returns.
