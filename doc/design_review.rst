Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They worked concrete
cases through it, recomputed its budgets and reported the faults they could show. A second reading of the plan
and the requirements added cases S1 to S6. The table keeps each finding with the fix that the design carries
and the test or run that covers it. Where the covering test does not exist yet, the row says so.

Serious findings
----------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Two channels free entries in the same cycles and the header always reports the one that changed last, so
       the other channel's credits are never reported while the first stays busy.
     - serious
     - A dirty bit per channel, with dirty channels reported round robin.
     - ``flit`` (two busy channels), ``top_credit_pair_ms``, ``top_credit_pair_s4``
   * - R2
     - A replayed flit with a double error in one word goes out with a CRC rebuilt over the wrong data and is
       accepted, delivering corrupt data as good.
     - serious
     - A flit with an uncorrectable word or from a poisoned slot is sent with its CRC inverted, no further DATA
       flit is sent, and the session is cut.
     - ``retry_ecc`` (double error in the replayed word), ``retry_scrub`` (poisoned slot)
   * - R3
     - A side restarts at sequence 0 after a loss while the LOSS message is still on its way, and the peer takes
       new-session flits as old ones, acknowledging flits it never delivered.
     - serious
     - Every loss ends in a link reset. No flit is accepted while the link is down, and both sides start the new
       session's state at LINK_UP.
     - ``retry_cut``, ``link_reset``, ``top_reset_die_*``, ``top_loss_traffic_*``, and the message model of ``make model``
   * - R4
     - Entries held across a loss join an old truncated packet to a new one, or issue a stale request whose
       response matches a new request of the same ID.
     - serious
     - Stream buffers append an abort marker after an open packet, and the MS request and response buffers
       discard their content at the cut.
     - ``flit`` (cut with an open packet, MS buffers emptied), ``stream``, ``top_loss_traffic_*``
   * - R5
     - A retrain cuts a new flit in the middle, so a slot holds half of a new flit and half of an old one, and
       the replay delivers old bytes twice.
     - serious
     - Flits are committed whole, and lane modes change only at a transmit flit boundary.
     - the transmit lane checker (mode change only at a flit boundary), ``retry_resume``, ``lane_rx_lead_retrain``, and the pipeline model of ``make model``
   * - R6
     - A segment sized from the rest of the packet waits for data, so a slow or paused stream source holds the
       link at its own rate.
     - serious
     - Ingress buffers of two maximum segments, and segments sized from the beats held and started only when
       whole.
     - ``stream`` (50% source beside a full-rate one), ``top_pause_*``
   * - R7
     - Two entries of one channel complete in one received beat, and one write port per buffer loses one.
     - serious
     - Last beats are padded to whole beats, so at most one entry completes per beat. An assertion holds the
       bound.
     - the unpacker checker (one entry per channel per cycle) in every test, ``top_short_*``
   * - R8
     - Per-beat WSTRB and RRESP have no place on the wire, so partial writes overwrite bytes and a burst that
       turns SLVERR loses its code.
     - serious
     - A flag qword after each beat of a segment that needs one.
     - ``axi_bridges`` (partial strobes, SLVERR beats), ``flit`` (flag qwords), ``top_axi_ms``
   * - R9
     - A lane stuck at zero is never detected while its direction carries only IDLE flits, because an all-zero
       IDLE flit still has a good CRC.
     - serious
     - Every logical lane is scrambled from the deskew marker on, so a stuck lane fails every flit.
     - ``lane_rx_zero``, ``lane_rx_zero_spare``, ``top_idle_stuck_*`` (detection after 1,140 cycles on both builds)

Minor findings
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R10
     - A corrupted IDLE flit on an idle direction sets a NAK state that never clears, and a later real error gets
       no prompt NAK.
     - minor
     - IDLE flits carry the last DATA sequence number sent. A matching one clears the pending NAK and a newer one
       sends a NAK at once.
     - ``retry_errors``, ``retry_stress`` (corrupted IDLE flits in both directions), and the message model of ``make model``
   * - R11
     - A replay cannot start at the next flit boundary, because the last beat of the current flit is still being
       written into three banks.
     - minor
     - One IDLE flit before every replay.
     - the transmit retry checker (a replay flit follows an IDLE flit), ``retry_midreplay``, ``retry_wrap``, and the pipeline model (``pipe_no_idle``)
   * - R12
     - The first scrub pass after power-up reads random RAM contents and reports most words as uncorrectable.
     - minor
     - The scrubber writes a valid zero word into every row after reset, uncounted.
     - ``retry_scrub`` (the replay buffer checker allows no access during the fill)
   * - R13
     - A pipelined poison mark lands on a slot that was acknowledged and rewritten in between, and a later replay
       declares a false loss.
     - minor
     - Poison marks pass the same row-write check as write-backs.
     - ``retry_scrub_race``, and the pipeline model (``pipe_late_check``)
   * - R14
     - A HELLO received in the active state is dropped, so a peer reset is found only by the watchdog.
     - minor
     - A HELLO in the active state starts training at once.
     - ``link_reset`` (die A leaves ACTIVE one cycle after it receives the HELLO, 269 cycles after die B's reset,
       before its watchdog), ``top_reset_die_*``
   * - R15
     - With NAK and replay timeouts above the watchdog period, a lost NAK costs a retrain and goodput at one flit
       in a hundred falls below target.
     - minor
     - Both timeouts are set well below the watchdog period, and one training attempt stays under 8,000 cycles.
     - ``top_bit_errors_*`` (86.8% and 86.9% of error-free goodput, no retrain), ``retry_midreplay`` (a lost NAK costs a replay). One attempt adds up to 7,936 cycles by construction.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A corrupted header carries the only report of a channel whose count then stops changing, so that channel's
       transmitter waits for credits for ever and the watchdog stays quiet.
     - serious
     - Every eighth header reports a channel of a fixed rotation whether dirty or not, and every channel is
       dirty after each training.
     - ``flit`` (3% of credit reports lost at random). No test loses exactly the first report of a channel yet.
   * - S2
     - An upset in state outside the replay RAM and the link state machine (the expected sequence number, a
       receive-buffer word) drops or corrupts data without any error.
     - serious
     - The retry sequence and window registers and the receive-buffer pointers are triplicated and voted, and the
       receive buffers and stream ingress buffers are SECDED protected. The rest is still open.
     - ``retry_upset`` (sequence state), ``flit_buffer`` (buffer words and pointers), ``retry_ecc``, ``link_tmr``. The packer, the parser of the unpacker, the bridges and the stream ingress pointers are not protected, which is listed as a known issue.
   * - S3
     - Requests and responses waiting in ingress buffers survive a loss and are sent in the new session, where a
       stale response matches a new request of the same ID.
     - serious
     - At the cut the request and response ingress buffers, the packer's segment and partial flit are emptied,
       and the remaining W beats of a write already completed with SLVERR are discarded.
     - ``stream`` (cut mid-packet), ``axi_bridges`` (cut with requests queued), ``top_loss_traffic_*``
   * - S4
     - An AR queued behind an open write burst deadlocks a master whose write data depends on that read.
     - serious
     - AR packets go between segments of an open write packet, and the manager keeps read and write packet
       state apart.
     - ``axi_bridges`` (copying DMA case)
   * - S5
     - An orphaned write lands after a newer write of another ID to the same address, so old data overwrites new
       data silently.
     - serious
     - After a cut the manager holds new-session requests until every orphaned write has returned its B.
     - ``axi_bridges`` (a new-session write is not overtaken by an orphaned one)
   * - S6
     - After a loss that fills a stream buffer, the reserved entry is used by new data, and a second loss finds
       no room for the abort marker, joining two packets without error.
     - serious
     - Buffers advertise their free space minus the reserve, and the first entry released after a full cut is
       withheld as the new reserve.
     - ``flit`` (two cuts with a stalled sink)

Upset protection
----------------

The upset-protection scheme was reviewed by a reviewer who had no part in it, with the requirements and the
whole plan. The control-state part of the scheme is built. The end-to-end code on payload is specified in the
architecture document and not yet built, so the rows that depend on it stay open and are listed in the README.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - U1
     - An upset sets a stream TVALID flop after its beat was taken and the beat is delivered twice, flips a TDATA
       bit while TREADY is low, or sets AWREADY with 32 writes outstanding, so a write is never recorded.
     - serious
     - Valid, ready and last flops at every fabric port are voted (fixed). Encoding the input data before its
       first register and decoding registered codes to the output pins is still open.
     - ``stream`` (upset phase), ``axi_sub_upset``, ``axi_mgr_upset``
   * - U2
     - An upset changes the ID or TLAST of a buffer entry, so a burst is a beat short and hangs, or one packet
       leaves as two clean packets, or an abort mark is cleared and two sessions' packets merge.
     - serious
     - Still open. The unpacker's entry side fields are voted until they are written, but the tag with its own
       check bits in the buffers is not built.
     - ``flit_upset`` (unpacker side fields)
   * - U3
     - A double error found in a new flit goes out with a good CRC, because the inversion rule covers only
       replays, and the far side delivers the packet as good.
     - serious
     - Still open. New flits are not decoded before their CRC step until payload carries its code from the
       fabric pins.
     - none yet
   * - U4
     - An uncorrectable tracker entry of an outstanding read leaves the cut without the RID and beat count it
       needs, so the ID hangs or the protocol breaks.
     - serious
     - Fixed. Every tracker and ID-table field that loss recovery reads is voted in both AXI4 bridges.
     - ``axi_sub_upset``, ``axi_mgr_upset``
   * - U5
     - A double error in a stream receive-buffer word gives TUSER without a sticky bit or interrupt, drops an
       intact packet after a bad end mark, or lets a cut during a drop close a closed packet again.
     - serious
     - Fixed. The buffer flags an entry whose data qword (``data_bad``) or side word (``tag_bad``) is
       uncorrectable. A bad data qword lets the packet run to its own end with TUSER on the TLAST beat. A bad
       tag gives an empty TLAST and TUSER beat and drops to the next start of packet or abort marker, and a
       marker met while dropping emits nothing. Both pulse ``br_reg_loss``, which sets the loss bit, counts
       the channel and raises the interrupt. An MS buffer holds a flagged entry and cuts the session.
     - ``stream`` (damaged entries), ``flit_buffer`` (stream and MS double errors). No top-level test places a
       double error in a receive buffer yet.
   * - U6
     - One upset in the reset synchronizer's output flop resets the die and loses the peer's session.
     - minor
     - Fixed. The reset synchronizer is three synchronizers whose second stages load the vote of the first
       stages, and the output is the vote of the second stages.
     - ``reset_sync``

Later changes
-------------

The deeper receive buffers (128 entries), the flit finished with an inverted CRC at a cut, the voted control
state with its reset synchronizer, and the 16-beat stream ingress buffer in flops were reviewed in the same way.
The reviewer worked cuts at buffer fills of 126 to 128 entries, cuts at every beat of new, replayed and IDLE
flits, late reset releases in one and two synchronizers, and the refill timing of one channel at full rate, and
found the following.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - The scrubber holds a corrected word as decoded data while it waits for a free cycle of its bank. An upset
       in that word is written back with fresh check bits, so a later replay sends wrong data with a good CRC.
     - serious
     - The corrected word is held as a code word, so an upset there is one more single error in the RAM.
     - ``retry_scrub``, ``retry_scrub_race``, ``retry_upset``
   * - F2
     - The sideband answer queue holds a HELLO answer for up to about 290 cycles in plain flops before its CRC
       is computed. An upset of its session bit makes the peer cut the session.
     - serious
     - The answer queue and every other control register of the sideband and lane units are voted.
     - ``link_sb_upset``, ``lane_rx_upset``, ``lane_rx_upset_spare``
   * - F3
     - The synchronized reset is one net into all three copies of every voted register. A transient on a branch
       of its tree clears all copies of, for example, the consumed-credit counts, so the arbiter grants beyond
       the credits and a receive buffer overruns.
     - serious
     - Fixed. Each copy has its own reset net from its own synchronizer, the three release at the same edge,
       and payload registers have no reset (rows V1 to V5).
     - ``tmr_reg``, ``reset_sync``, synthesis summary (reset nets)
   * - F4
     - The memory table, the stream bridge section, the test descriptions and the README still described
       64-entry receive buffers and a 16-beat ingress buffer in macros.
     - minor
     - Documents updated.
     - documents

The end-to-end code on payload (code words between units, the coded tag of a receive-buffer entry, the loss
outputs of the bridges and the unpacker) was reviewed in the same way. The reviewer worked single and double
errors in every register and array on the payload path, an uncorrectable header in mid-flit, a stale poison mark
on a reused slot, and the counting of one upset by several decoders, and found the following.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - A beat waits in the stream output register with TREADY low, and its code word takes two errors (one
       carried from the receive buffer, one in the register). The pins show wrong TDATA with TUSER clear.
     - serious
     - Not fixed. The case needs two upsets of one word. It is stated as a limit in the architecture document.
     - none
   * - E2
     - The AW header code of the manager takes two errors while AWVALID waits for AWREADY. The fabric takes a
       write to the wrong address, or a wrong AWLEN, and the burst never ends.
     - serious
     - Partly fixed. The loss is raised at the handshake and a bad W beat leaves with zero strobes, but the
       address and length still come from the decoded word. The case needs two upsets of one word and is stated
       as a limit.
     - ``axi_mgr_upset``
   * - E3
     - A segment header with a double error is parsed as a header of another channel and length, and its beats
       overflow that channel's receive buffer before the cut arrives.
     - serious
     - Fixed. A double error in a parsed header sets a voted halt bit, and nothing is parsed or written until
       the cut.
     - ``flit_payload_upset``
   * - E4
     - The received flit header waits in a plain register while its CRC result is pending, and an upset of its
       credit count grants 128 credits too many.
     - serious
     - No change needed. The header is taken in the cycle of the CRC compare into a voted register.
     - ``retry_upset``
   * - E5
     - One upset in a stream ingress word is counted at the ingress read and again in the retry transmitter, and
       the flipped word is stored in the replay buffer, where one more upset would make it uncorrectable.
     - minor
     - Fixed. A decoder that checks a word on its way passes on the corrected code word, with the named bit
       inverted and no re-encode, so an upset is counted once where it is found and the replay buffer gets a
       clean word.
     - ``stream``, ``flit_buffer``, ``flit_payload_upset``, ``retry_payload_upset``, ``axi_sub_payload``,
       ``axi_mgr_ecc``, ``top_ecc_stream_ms``, ``top_ecc_stream_s4``, ``top_ecc_mm_receive_ms``
   * - E6
     - A slot is marked poisoned while its flit is acknowledged without a replay, and the new flit written into
       the slot finds the old mark and is sent as a loss.
     - minor
     - No change needed. The poison mark is checked on replays only.
     - ``retry_new_double``, ``retry_scrub``
   * - E7
     - The interface specification listed neither the new loss causes nor a sideband cause code for them, and
       the architecture document still said an ingress double error was only counted.
     - minor
     - Documents updated (Loss and sessions, the sideband cause field, Upset protection).
     - documents

Reset trees, arbitration and counting
-------------------------------------

The reset trees (one net per copy, a voted net for plain counters, no reset on payload registers), the deficit
round robin arbiter and the counting rule were reviewed before they were built. The reviewer found no fault in
the arbiter. Its quantum of one maximum segment is never smaller than a segment, so no ready channel starves, a
turn lasts at most 15 beats, and segments are not split, so the goodput budget holds. The other findings
follow.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - Registers without reset start with random bits, so a decoder whose events are not masked counts phantom
       corrections and uncorrectable words after each reset and sets the sticky loss bit. In a netlist started
       from unknown values the payload pins are unknown after reset.
     - serious
     - Every decoder qualifies its events with the voted valid, count or pointer of the word it checks (every
       instance was checked). The interface specification states that the payload pins may carry any value
       while their valid is low.
     - ``top_train_ms``, ``top_train_s4`` (random start state, no decoder event after training), ``flit``
   * - V2
     - Plain statistics counters on one copy's net are all cleared by one upset in that copy of the
       synchronizer, including the counters that should record it.
     - serious
     - Statistics counters, event pulses that feed them and the mismatch flops of the link state machine are
       cleared by the voted net.
     - synthesis summary (flops on ``voted_n``), ``tmr_reg``
   * - V3
     - One counter ORed the events of several decoders while another was to add them, and adding every
       mismatch event would count one transient on a reset tree hundreds of times.
     - minor
     - Every counter has one event (Registers, Counters). The correction and uncorrectable counters add the
       decoders' events of a cycle from a registered sum, and the mismatch counters count cycles with a
       differing copy.
     - ``regs``, ``top_payload_pair_ms``, ``top_payload_pair_s4``
   * - V4
     - Nothing times the release of three separately buffered nets, so a late net keeps its copies in reset a
       cycle longer, and two late nets at one register keep its vote in reset, which loses an access in the
       first cycle after reset.
     - minor
     - Recovery and removal must be timed on every net at both corners after clock-tree synthesis, which the
       architecture document requires. The synchronizer releases the three nets at the same edge.
     - ``reset_sync``, ``tmr_reg`` (one net a cycle late); the timing after clock-tree synthesis has not been run
   * - V5
     - A transient on ``rst_n`` before it branches to the three synchronizers clears all of them and resets the
       die in mid-traffic.
     - minor
     - Stated as a limit in the interface specification. It is a reset of the die, which the far die signals
       as a peer reset and loss.
     - ``top_reset_die_ms``, ``top_reset_die_s4``
   * - V6
     - The plan let a buffer advertise its free space at the rebase, which gives away a stream buffer's reserved
       entry, so a second loss with the sink stalled finds no room for its abort marker and the packets of two
       sessions merge.
     - minor
     - The specification already held the reserved entry back at the rebase and restored it before any credit
       is returned. The plan now says the same.
     - ``top_stall_losses_ms``, ``top_stall_losses_s4`` (sink stalled across two losses in a row)

Per-core loading, decode stage and event counting
-------------------------------------------------

Three changes made to meet the clock and the counting rule were reviewed after they were built, by a reviewer
who had no part in them: each copy of the link state machine's register loads its own core's next state instead
of the vote of the three, the unpacker decodes a beat in a stage of its own and parses from voted copies of the
decoded header fields, and the decoder counters add a registered sum of the events of a cycle. The reviewer
worked upsets and transients in one copy, one core and one reset net at state changes, cuts and training steps,
a cut while a segment runs across beats, and the first cycles after reset, and found no fault in these. The
reviewer also worked the reset trees once more and found the first fault below (W1). The second (W5) lies in the
bound checkers and was shown by the voted net transient tests.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - The link is idle and the first DATA flit starts. A transient on ``voted_n`` in the cycle in which the
       retry transmitter holds beat 0 of that flit clears its output beat to zero and its running CRC to the CRC
       of a zero beat, while the voted flit position goes on. The flit leaves with beat 0 zeroed and a good CRC,
       and the receiver parses the data qwords as segment headers, silently.
     - serious
     - A plain flag on ``voted_n`` marks the output beat and running CRC as cleared until the next flit starts
       afresh. A DATA flit that ends while the flag is set is sent with a bad CRC, so the peer drops it and it
       is replayed from the replay buffer. An IDLE flit, whose payload is zero, is left alone.
     - ``top_voted_pulse_ms``, ``top_voted_pulse_s4``
   * - W5
     - A one-cycle transient on ``voted_n`` alone, under traffic. The voted state of the design holds, but the
       bound checkers take ``voted_n`` as their reset, so the pulse clears their own state (the lane receiver's
       expected beat index, the packer's next flit beat, the stream bridge's first-cycle flag). They then report
       the held design state as a fault, and on Verilator the first report ends the run. A checker reset by one
       copy net would fail the same way on a pulse of that net.
     - minor (verification only)
     - Every bound checker takes the majority of the three copy nets as its reset, formed in its bind line, so
       the net exists only beside the checkers and the synthesized design is unchanged.
     - ``top_voted_pulse_ms``, ``top_voted_pulse_s4``, ``top_reset_tree_ms``, ``top_reset_tree_s4``, on both
       simulators
   * - W6
     - A one-cycle transient on ``voted_n`` alone while beat 3 of a DATA flit is on its way to the lanes. The
       retry transmitter's output beat is cleared, so the flit ends with a zero header and CRC field, which
       fails the CRC and is replayed. The bound checker had taken the flit's CRC as good when the beat was
       loaded, and that shadow now survives the transient (W5), so ``a_idle_flit_zero`` reported an IDLE flit
       with a good CRC and the DATA payload.
     - minor (verification only)
     - The checker recomputes the CRC from the beats on the wire and applies the check to IDLE flits whose
       CRC is good there. The design is unchanged.
     - ``retry_voted``, ``top_voted_sideband_ms``, ``top_voted_sideband_s4``

Flops on the voted net
----------------------

Every flop on ``voted_n`` was checked against the rule that a transient on that net alone must never change what
is delivered, and that only statistics counters, single-cycle event flops and mismatch flops may sit on it. The
faults found are kept below. The exceptions that remain are listed in the architecture description (Upset
protection, Flops on the voted net).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - W2
     - A transient on ``voted_n`` alone in the middle of a sideband message clears the transmitter's shift
       register and data pin flop while the voted busy flag and bit-time count go on. The rest of the message
       and its CRC-8 leave as zeros, and the far receiver passes such a message about once in 256, so the far
       state machine acts on a corrupt message (a wrong lane mask in LANE_REPORT, for one).
     - serious
     - The shift registers and the received message have no reset and are read only under voted state. The
       data pin is a voted register beside the clock pin.
     - ``link_sb_voted``, ``top_voted_sideband_ms``, ``top_voted_sideband_s4``
   * - W3
     - The same transient on the receiving die clears the receive shift register and both pin synchronizers.
       The synchronized clock falls and rises again under the voted last-clock flop, so the receiver counts an
       extra bit and frames the message one bit off. Most such messages fail the CRC-8 and are repeated, about
       one in 256 is delivered corrupt, and one cut short is abandoned without a count.
     - serious
     - Each receive pin passes through three synchronizer chains, one on each copy net, whose last stages are
       voted. The receive registers have no reset.
     - ``link_sb_voted``, ``top_voted_sideband_ms``, ``top_voted_sideband_s4``
   * - W4
     - A transient on ``voted_n`` during the lane test or alignment clears the transmit lane words of every
       lane for a cycle and the alignment windows of the receiving die. The far PRBS checkers count errors on
       every lane at once, and an alignment run restarts. On an active link the cleared lane words fail one
       flit's CRC, and a clear of the retry receiver's running CRC fails the flit under check.
     - minor
     - The lane words, the alignment windows and the retry receiver's running CRC have no reset. A flag in the
       voted alignment state holds off alignment matches until the window has been loaded once.
     - ``lane_rx`` tests, ``top_train_ms``, ``top_train_s4``, ``top_voted_pulse_ms``, ``top_voted_pulse_s4``;
       no test pulses ``voted_n`` during a lane test

Registered offers and the sideband strobe
-----------------------------------------

The registered channel-port offers, the open packet per ID of the AXI4 manager's response ingress and the moves
off the voted net were reviewed by a reviewer who had no part in them. Rows X1 and X2 are its findings. Rows O1
to O4 are cases that the unit tests showed while the offers were built, kept here with their fixes.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - X1
     - A sideband message passes its CRC check in one cycle and was strobed to the link state machine copies
       in the next. An upset of the received message register, which has no vote, in the strobe cycle is
       taken by all three copies as a good message. A HELLO whose session bit falls to 0 then cuts the session
       with signaled loss, and a flipped LANE_REPORT mask bit sets a wrong transmit mask.
     - serious
     - The valid and CRC error strobes are taken in the cycle of the check, so the copies read the value that
       passed the CRC. The bound checker asserts that every strobed message holds a good CRC.
     - ``link_sb_msg_upset``
   * - X2
     - After a read grant the AXI4 subordinate offers the next AR in the following cycle, while the unit
       documents said its offer is empty for a cycle after every grant.
     - minor
     - The unit documents give the offer after a read grant and after a write grant as built.
     - reading, ``axi_sub_payload``
   * - O1
     - A run of the AXI4 manager's response ingress ends after its last beat was granted, without an end of
       packet, and the next run of that ID starts a packet while the first is still open.
     - moderate
     - One open-packet bit per ID. The next segment of that ID continues the packet, and its RLAST beat
       closes it.
     - ``axi_mgr_ingress``, ``axi_mgr_runs``
   * - O2
     - The registered subordinate offer counts a beat pushed in the same cycle, so that beat is popped before it
       reaches the output stage.
     - serious
     - The offer is formed from state that leaves out the pushes of its own cycle.
     - ``axi_bridges``, ``axi_sub_payload``
   * - O3
     - A grant shorter than a registered offer leaves beats in the offer that were already granted, so they are
       sent twice.
     - serious
     - A shorter grant only subtracts from the held count and keeps the end mark. Only a grant of every held
       beat takes the window formed for it.
     - ``stream``, ``top_credit_pair_ms``, ``top_credit_pair_s4``
   * - O4
     - A RAM read enable that counts the output stage without the pop halves the subordinate's write rate when
       one stage entry follows the read.
     - moderate
     - A read register and two stage entries.
     - ``top_axi_rate_ms`` (writes at 87.9% of the beats)

Sessions without a session, failure as a cut, segment sizing and replay skips
-------------------------------------------------------------------------------

The receive restart at the end of a LINK_UP step without a session, the sideband step rule, the failed link
as a cut at the AXI4 subordinate, channels ready on any held and credited beat, and the replay that skips
acknowledged flits were reviewed by a reviewer who had no part in them. Rows Y1 to Y6 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - Y1
     - On MS one die goes active and sends an AR, while the other's LINK_UP step times out after it took the
       DATA flit. Its manager port issues the read, keeps the R beats in its response ingress with no session
       to send them in, and sends them in the next session, where a new read of the same ID takes them as its
       data with OKAY.
     - serious
     - The manager's request side restarts with the receive side, and the manager issues requests on
       ``m_axi`` only within a session, from the entry to the active state to the cut. A response already
       granted to the packer before the restart is not covered (known issue).
     - ``axi_mgr_session``, ``link_up_abort``
   * - Y2
     - A flit that holds a whole packet is acknowledged, and a cut drops its segment from the unpacker before
       it reaches the receive buffer. Neither die finds beats of that channel, so no loss is counted for it.
     - minor
     - None. The loss bit and the interrupt are still raised, and only the channel's count misses the packet
       (known issue).
     - reading
   * - Y3
     - Read literally, the step rule gives HELLO, RETRAIN and LOSS no step, so a RETRAIN taken in HELLO or a
       LOSS taken in a training step would be dropped and counted, and both watchdogs firing together would
       cost an attempt.
     - moderate
     - HELLO, RETRAIN and LOSS requests are answered in every state but the disabled one, as the design does.
       The specification says so, and gives LANE_TEST the report step.
     - ``top_watchdog_retrain_*``, ``top_sideband_cause_*``, ``link_watchdog``
   * - Y4
     - A request meets an idle peer. Its answer is known about 550 cycles after the request started, but the
       request repeats 384 cycles after its start, so the peer answers twice and the second answer is dropped.
     - minor
     - None. The duplicate answer is dropped without a count, and only sideband time is lost (known issue).
     - reading, ``link_train``
   * - Y5
     - W beats that arrive ahead of their AW are flushed at a failure, so the next AW takes the beats of the
       write after it.
     - serious if so built
     - The W discard count covers only the bursts whose AW was taken, so beats ahead of their AW stay and
       belong to the next AW. The specification says so.
     - reading of the W discard count (no test sends W beats ahead of their AW across a failure, known issue)
   * - Y6
     - An acknowledge that arrives in the cycles between the read-ahead of a replay flit and its first beat
       leaves the outcome to one cycle of lane skew, so the rule that no acknowledged flit is replayed cannot
       hold without a lead time.
     - moderate
     - An acknowledge removes a replay flit when it arrives at least one cycle before the flit is chosen at
       beat 0. A flit chosen in the cycle of its acknowledge is sent, and the receiver drops it as a
       duplicate. A read-ahead flit that an acknowledge covers gives its slot to an IDLE flit.
     - ``retry_ack_replay``, ``top_ack_in_replay_s4``
