Verification plan
=================

The design is verified at two levels. The top-level testbench runs two adapters of one build back to back
through a PHY model and checks every delivered stream and AXI4 response against a C reference model, and an
independent wire checker decodes and checks every flit. The hardest units (CRC, SECDED, the lane receiver, the
retry pair, the packer with the unpacker, the link state machine and the bridges) have testbenches of their
own. Every test has a fixed seed, runs with the design's assertions bound in, starts the design from a random
register state, and ends through a cycle watchdog if it hangs. Expected values come from the reference model,
from a model written from the specification or from an independent implementation (zlib for CRC-32, a C Hsiao
decoder for SECDED), never from the design.

``make test`` runs the suite in ``tests/cases`` on both simulators. A test passes only when the simulator exits
cleanly, the log holds ``TEST PASSED``, and no error or assertion message appears. A test that checks nothing
fails. A test listed as a known issue carries an ``xfail`` line with its reason and is reported, not counted.

The retry and acknowledge protocol is model-checked outside the suite by ``make model`` (see the model section
of the architecture document). ``make formal`` proves the voted registers, the credit rule and the retry pair on
the RTL (see Formal proofs below).

Reference model
---------------

The C reference model (``dv/model``) works at transaction level. It records every stream packet and every AXI4
request as the drivers send them, and answers each delivered beat or response with the expected one. It predicts
the error outcomes of a loss: a stream packet cut by a loss ends with TUSER set, and every AXI4 transaction
outstanding at a cut completes with SLVERR. A fault test tells the model when each die cuts its session, which
the test sees as the rising interrupt with only the session-lost bit enabled. From then on the model requires
SLVERR in every response beat of a transaction that was outstanding at the cut, allows the packets in flight to
be lost or cut, and requires exact delivery of everything started afterwards. It does not model timing, credits or
the flit stream, which the wire checker and the assertions cover. The wire checker aligns, deskews and
descrambles the lanes itself and checks the CRC of every flit with zlib. A second decoder follows the words that
each die sends, before the PHY faults, so a test can corrupt one chosen flit and follow sequence numbers,
replays and sessions.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - feature or corner case
     - tests
   * - CRC-32 over 256-bit beats against zlib
     - ``crc32``
   * - SECDED, every single and many double errors
     - ``secded``
   * - FIFO and RAM wrappers
     - ``fifo``, ``ram``
   * - reset nets: a transient on one copy net, one net released a cycle late, upsets of the synchronizer
     - ``tmr_reg``, ``reset_sync``, ``top_upset_*``
   * - no decoder event from the unknown contents of registers without reset
     - ``top_train_ms``, ``top_train_s4``
   * - word alignment with random slip, skew up to three words, deskew
     - ``lane_rx``, ``lane_rx_gaps``, ``lane_rx_seed8``, ``top_train_ms``, ``top_train_s4``
   * - lane repair with one and two bad lanes
     - ``lane_rx_stuck0``, ``lane_rx_two_bad``, ``lane_rx_bad_spare``, ``top_repair1_*``, ``top_repair2_*``
   * - stuck lane under an all-zero payload (scrambler)
     - ``lane_rx_zero``, ``lane_rx_zero_spare``, ``top_idle_stuck_*``
   * - a lane failing during the lane test, and retraining in the deskew lead
     - ``lane_rx_prbs_stuck``, ``lane_rx_lead_retrain``
   * - training, timeouts, attempts, failed state
     - ``link_train``, ``link_fail``
   * - a repeated LOSS in the failed state and its late answer, not counted as a sideband error
     - ``link_loss_answer``
   * - watchdog on stalled acknowledges and on missing good flits, retrain with resume
     - ``link_watchdog``, ``retry_resume``
   * - peer reset seen as a HELLO in the active state
     - ``link_reset``, ``top_reset_die_*``, ``top_reset_traffic0_*``, ``top_reset_traffic1_*``
   * - sideband CRC errors
     - ``link_sberr``
   * - ``voted_n`` held low for one to four cycles in the middle of sideband messages, on the sending and on
       the receiving die: every message leaves with its own CRC and is delivered as sent
     - ``link_sb_voted``
   * - an upset of the received sideband message register in the cycle of its CRC check, in the cycle after and
       in none: a message with a good CRC is delivered as sent, one with a bad CRC is dropped and counted
     - ``link_sb_msg_upset``
   * - runs of the AXI4 manager's response ingress that end after their last beat was granted, runs broken by
       another ID and RLAST on the eighth beat of a segment: every end of packet falls on a run end and every
       packet start matches the open state of its ID
     - ``axi_mgr_ingress``
   * - TMR upsets in one copy of the link state machine
     - ``link_tmr``, ``top_tmr_*`` (every training step and a retrain, per-copy mismatch counters)
   * - error-free replay path and throughput
     - ``retry_stream``
   * - CRC errors and dropped flits in both directions
     - ``retry_errors``, ``retry_stress``, ``top_bit_errors_*``
   * - NAK at the sequence wrap
     - ``retry_wrap``, ``top_nak_wrap_*`` (flits 255 and 0 corrupted on the wire)
   * - NAK arriving mid-replay, lost NAK
     - ``retry_midreplay``, ``top_nak_wrap_*``
   * - upset in the very word being replayed, single and double
     - ``retry_ecc``, ``top_replay_upset_*`` (single), ``top_replay_double_*`` (double, a predicted loss),
       ``top_replay_banks_*`` (single and double in each bank)
   * - single upsets in live and idle replay slots, double upsets in acknowledged and idle slots, a poisoned
       slot written again and replayed
     - ``top_replay_upset_*``
   * - scrubber correction, pass time, poisoned slot, starved scrubber, write-back races
     - ``retry_scrub``, ``retry_scrub_starve``, ``retry_scrub_race``, ``top_replay_upset_*``
   * - upsets in the triplicated sequence state
     - ``retry_upset``, ``top_tmr_*`` (retry window copies), ``top_tmr_window_*`` (their mismatch counter)
   * - the watchdog firing during a retrain: a lane stuck in each step of a retrain, a retrain requested while
       the watchdog counts, and a lane stuck while the link trains after a loss
     - ``top_watchdog_retrain_*``, ``top_watchdog_report_*`` (the lane report step)
   * - a second lane failing during repair, a third leaving the link failed, SLVERR at once and stream inputs held
       off while failed
     - ``top_repair_second_*``
   * - a training step failing in every attempt until the link fails, and failing once in a retrain that then
       recovers without a loss: the lane test, the deskew and the link up, a peer reset in the lane test and
       in the lane report of a retrain, and a peer held in reset through the lane test
     - ``top_train_fail_lane_*``, ``top_train_fail_report_*``, ``top_train_fail_link_up_*``
   * - the cause field of RETRAIN after a register and a watchdog retrain, and LOSS from a die whose link
       failed
     - ``top_train_fail_messages_*``
   * - stuck-lane detection within 2,048 cycles and recovery within 20,000, on an idle direction and under full
       traffic
     - ``top_idle_stuck_*``, ``top_stuck_traffic_*``
   * - session cut in the retry pair
     - ``retry_cut``
   * - segments, flag qwords, padding and all channels against a model
     - ``flit``, ``flit_seed11``
   * - the deficit round robin against a reference of the rule: one-beat, three-beat and eight-beat segments,
       credits running out, a channel with credits and no data, a channel with data and no credits, the share
       of every ready channel
     - ``flit_arbiter``
   * - receive buffer SECDED, pointer upsets, full buffers
     - ``flit_buffer``
   * - cut with an open packet, abort marker, credit rebase, two cuts with a stalled sink
     - ``flit``, ``top_loss_traffic_*``
   * - AXI4 bridges: every burst type and length, IDs, strobes, 32 outstanding, cut, failed, copying DMA
     - ``axi_bridges``, ``axi_bridges_slow``, ``top_axi_ms``
   * - stream bridges: TKEEP rule, cut, held-off input, slow sources
     - ``stream``
   * - register file, header constants
     - ``regs``, ``regs_header``
   * - streams on one and all channels, with and without backpressure
     - ``top_stream_one_*``, ``top_stream_all_*``, ``top_stream_one_bp_*``, ``top_stream_all_bp_*``
   * - error-free goodput of at least 85%
     - ``top_goodput_*``
   * - error-free goodput of at least 85% on one stream channel alone
     - ``top_goodput_one_*``
   * - long INCR bursts with 32 outstanding, alone and beside a full-rate stream, and their throughput, with
       interleaved R beats and W beats taking half of the beats beside the stream, and whole-burst reads
       taking half
     - ``top_axi_rate_ms``, ``top_axi_rate_256_ms``, ``top_axi_rate_whole_ms``
   * - goodput at one flit in 100 corrupted of at least 70% of error free
     - ``top_bit_errors_*``
   * - two channels freeing credits in the same cycles (R1)
     - ``flit``, ``top_credit_pair_*``
   * - slow and pausing sources beside a full-rate channel (R6)
     - ``stream``, ``top_pause_*``
   * - back-to-back short packets and B responses (R7)
     - ``top_short_*``
   * - an access on every port in the first cycle after reset
     - ``top_reset_first_*``, ``top_reset_traffic0_*``, ``top_reset_traffic1_*``
   * - no port taking a transfer in reset, checked in every cycle
     - every top-level test, counted in ``top_reset_traffic0_*`` and ``top_reset_traffic1_*``
   * - a reset of one die while the other is idle, and under traffic
     - ``top_reset_die_*``, ``top_reset_traffic0_*`` (die 0), ``top_reset_traffic1_*`` (die 1)
   * - a loss under traffic, predicted by the model: SLVERR on every outstanding transaction, TUSER on every cut
       packet, loss bit and interrupt on both dies, a new session, exact delivery afterwards
     - ``top_loss_traffic_*``, ``top_replay_double_*``, ``top_repair_second_*``, ``top_reset_traffic0_*``,
       ``top_reset_traffic1_*``
   * - payload code words through each unit: single-bit flips in every payload register and array of the unit
       corrected and counted once, double errors with the unit's loss action, a double error in a new flit
       sent with an inverted CRC, a double error in a parsed segment header stopping the unpacker until the cut
     - ``stream``, ``flit_payload_upset``, ``flit_buffer``, ``retry_payload_upset``, ``retry_new_double``,
       ``axi_sub_payload``, ``axi_mgr_ecc``
   * - single and double errors in stored words of the stream receive and ingress buffers, the request and
       response buffers of MS and the AXI4 manager's arrays, with their counters, TUSER, loss bit and interrupt
     - ``top_ecc_stream_*``, ``top_ecc_ingress_*``, ``top_ecc_mm_receive_ms``, ``top_ecc_manager_ms``
   * - single upsets in one copy of every voted register of both dies under full traffic, single-bit errors in
       stored receive, ingress and replay words, each corrected and counted once, and the upset counters
     - ``top_upset_ms``, ``top_upset_s4``
   * - every voted register of the design listed exactly once among the upset sites
     - ``top_upset_sites_ms``, ``top_upset_sites_s4``, ``top_upset_ms``, ``top_upset_s4``
   * - single-bit errors in the payload code registers between the fabric pins of the two dies under full
       traffic, each counted once by the decoder that the specification names
     - ``top_payload_upset_ms``, ``top_payload_upset_s4``
   * - two bridges correcting a word in the same cycle, counted as two
     - ``top_payload_pair_ms``, ``top_payload_pair_s4``, ``regs``
   * - a word corrected on the request side and one on the response side of each AXI4 bridge in the same cycle,
       counted as two
     - ``top_payload_sides_ms``
   * - one-cycle transients on each reset tree copy net of both dies under full traffic, with the mismatch
       counts that the specification gives, exact delivery and no loss
     - ``top_reset_tree_ms``, ``top_reset_tree_s4``
   * - one-cycle transients on ``voted_n`` of the sending die at chosen beats of the first DATA flit after idle,
       of later DATA flits and of IDLE flits, each costing at most one NAK and replay, with exact delivery
     - ``top_voted_pulse_ms``, ``top_voted_pulse_s4``, ``retry_voted`` (48 pulses on each beat of DATA and IDLE
       flits at the retry transmitter alone)
   * - one-cycle transients on ``voted_n`` of either die at chosen bits of sideband messages, on the sending and
       on the receiving die, in the RETRAIN exchange of an active link and in the later training steps: every
       message that passes the CRC equal to the one the sender sends without a pulse, every other one dropped
       and counted, exact delivery and no loss
     - ``top_voted_sideband_ms``, ``top_voted_sideband_s4``
   * - the cause field of the RETRAIN request that a write of the retrain bit starts, and 33 idle cycles at
       least between sideband messages
     - ``top_sideband_cause_ms``, ``top_sideband_cause_s4``, ``top_voted_sideband_ms``,
       ``top_voted_sideband_s4``
   * - a start from a random register state and from unknown values: nothing corrected, uncorrectable, lost or
       mismatched after reset, and no control output unknown
     - ``top_start_random_ms``, ``top_start_random_s4``, ``top_start_x_ms``, ``top_start_x_s4``
   * - a stream sink stalled across two losses in a row, the second abort marker stored in the reserved entry,
       no packets of two sessions merged
     - ``top_stall_losses_ms``, ``top_stall_losses_s4``
   * - a LINK_UP step that ends without a session after DATA was taken (peer reset, or this die's step timed
       out while the peer went active): the new session's receiver expects sequence 0, acknowledges 255 and
       reports every credit from the free space, and every packet of the new session arrives
     - ``link_up_abort``, ``top_session_link_up_ms``, ``top_session_link_up_s4``,
       ``top_session_link_up_timeout_s4``
   * - AXI4 manager requests of a LINK_UP step without a session never issued, and requests issued only
       within a session
     - ``axi_mgr_session``
   * - a step request of an earlier attempt taken in HELLO: dropped and counted, and the die waits for the
       report of its own attempt
     - ``link_report_hello``, ``top_session_report_s4``
   * - a cut while the lanes are out of the data phase (a LOSS in LANE_TEST, a failure within a session): every
       flit of the next flit stream has a good CRC and no CRC error is counted
     - ``retry_cut_stopped``, ``top_session_cut_crc_s4``, ``top_session_fail_crc_s4``
   * - acknowledges that overtake a NAK replay: the replay skips the flits they cover without another IDLE flit
       first, and a flit acknowledged a cycle before its choice is never replayed
     - ``retry_ack_replay``, ``top_ack_in_replay_s4``
   * - a failed link without a session: requests taken while training complete with SLVERR and are never
       sent, new requests complete within a bound that does not depend on other IDs
     - ``axi_sub_fail_training``, ``axi_sub_drain_fair``, ``top_slverr_waiting_ms``, ``top_slverr_fair_ms``
   * - the head of a paused packet or write burst sent while its source waits
     - ``flit_arbiter_pause``, ``axi_sub_write_trickle``, ``stream``, ``top_pause_head_ms``,
       ``top_pause_head_s4``

Upset injection
---------------

The top-level tests ``top_upset_ms`` and ``top_upset_s4`` run every channel in both directions (40 random
packets of 64 to 4,096 bytes per stream, every sink ready in 60% of the cycles, and on MS 300 transactions per
die with IDs 0 to 63). During the traffic one bit of one copy of a voted register is inverted with
``TB_UPSET`` on the falling edge of the die's clock, and released 1 ns later. One upset is made at a time, 2 to
12 cycles apart, with die, copy and bit drawn at random. Half of the upsets take the next register of the die
from a random order of all its registers, and the other half draw a unit first and then one of its registers,
so that every register is reached and a unit of a single register is still upset often. The voted value must
not change, so delivery must match the reference model exactly, with no TUSER, no SLVERR, no CRC error, no
replay and no retrain. Every register must be upset at least once on each die, every unit at least three times
on each die, and every copy index of every unit must be used.

Stored code words are flipped one at a time, and the next flip waits until the previous one has been counted.
A flipped word must be corrected and counted once, by the first decoder that reads it, and every later stage
must see the corrected word. A receive buffer or ingress buffer word is flipped in the cycle after it is
written, because such a word is read exactly once, so ``CNT_BUFFER_CORRECT`` must rise by exactly one. A replay
RAM word may be overwritten by a new flit before the scrubber reads it, so replay words are flipped after the
traffic, with the link idle, at distinct rows. ``CNT_SCRUB_CORRECT`` must then rise by one within 9,000 cycles.
The receive and ingress flips are made in 40 words and the replay flips in 24 words, spread over both dies.

.. list-table:: Counters and status of each die at the end of an upset test
   :header-rows: 1
   :widths: 40 60

   * - register
     - expected
   * - ``CNT_UPSET`` (``COUNT[21]``)
     - register upsets of the die outside the link state machine, plus one more for each upset of a second
       stage of the reset synchronizer
   * - ``CNT_TMR_MISMATCH0`` to ``CNT_TMR_MISMATCH2`` (``COUNT[8]`` to ``COUNT[10]``)
     - upsets of each copy of the die's link state machine, plus two for each upset of the second stage of
       the same copy of the reset synchronizer
   * - ``CNT_BUFFER_CORRECT`` (``COUNT[20]``)
     - receive and ingress buffer words flipped on the die
   * - ``CNT_SCRUB_CORRECT`` (``COUNT[6]``)
     - replay words flipped on the die
   * - ``CNT_REPLAY_CORRECT``, ``CNT_UNCORRECTABLE``, ``CNT_CRC_ERROR`` (``COUNT[16]``, ``COUNT[7]``,
       ``COUNT[0]``)
     - 0
   * - ``CNT_RETRAIN``, ``CNT_REPLAY`` (``COUNT[4]``, ``COUNT[3]``)
     - unchanged from the start of the traffic
   * - ``ERR_STATUS``
     - upset, TMR mismatch and corrected bits set, and the loss, link failed, uncorrectable, CRC, sideband and
       retrain bits clear
   * - ``STATUS``
     - active, session held

The injector is ``tb_upset_ms`` or ``tb_upset_s4``, placed in the testbench top (see the upset injector section
of the top-level verification document). The upset paths are given below, relative to ``g_die[d].u_dut`` for
both dies. Each path takes ``copy0_q`` to ``copy2_q``. Every path is a ``ptd_tmr_reg`` except
``u_reset_sync`` and ``u_link_core.u_link_fsm``, whose copies are plain registers of their own modules. The
index of a register within its unit follows the order of the table, with lanes and banks counting up within
each path. The registers of receive buffer ``v`` and of stream channel ``c`` take the indices from ``5v``,
``7c`` (transmit) or ``4c`` (receive) in the order listed. Registers are forced, and RAM words are written.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - unit
     - registers per die (MS, S4)
     - paths
   * - reset synchronizer
     - 1, 1
     - ``u_reset_sync``
   * - lane transmitter
     - 36, 36
     - ``u_link_core.u_lane_tx.`` ``u_state``, ``u_map``, ``g_prbs[0..17].u_prbs.u_state``,
       ``g_scramble[0..15].u_scrambler.u_state``
   * - lane receiver
     - 107, 107
     - ``u_link_core.u_lane_rx.`` ``u_state``, ``u_test``, ``u_map``, ``g_align[0..17].u_align.u_state``,
       ``g_test[0..17].u_test.u_state``, ``g_test[0..17].u_test.u_check.u_history``,
       ``g_test[0..17].u_test.u_check.u_count``, ``g_deskew[0..15].u_deskew.u_state``,
       ``g_descramble[0..15].u_scrambler.u_state``
   * - sideband
     - 4, 4
     - ``u_link_core.u_sb_engine.`` ``u_answers``, ``u_request``, ``u_phy.u_tx_state``, ``u_phy.u_rx_state``
   * - link state machine
     - 1, 1
     - ``u_link_core.u_link_fsm``
   * - retry transmitter
     - 17, 17
     - ``u_link_core.u_retry_tx.`` ``u_window``, ``u_prefetch``, ``u_flit``, ``u_timer``, ``u_occupancy``,
       ``u_down``, ``u_events``, ``u_buffer.u_read``, ``u_buffer.u_queue``, ``u_buffer.u_scrubber.``
       ``u_fill``, ``u_timer``, ``u_poison``, ``u_events``, ``g_bank[0..3].u_walk``
   * - retry receiver
     - 6, 6
     - ``u_link_core.u_retry_rx.`` ``u_state``, ``u_assembly``, ``u_check``, ``u_nak``, ``u_delivery``,
       ``u_header``
   * - arbiter
     - 7, 7
     - ``u_link_core.u_tx_arbiter.`` ``u_last_vc``, ``u_consumed``, ``u_reported``, ``u_queue_count``,
       ``u_queue``, ``u_deficit``, ``u_live``
   * - packer
     - 1, 1
     - ``u_link_core.u_flit_packer.u_state``
   * - unpacker
     - 5, 5
     - ``u_link_core.u_flit_unpacker.`` ``u_in_state``, ``u_parse``, ``u_write``, ``u_tag``,
       ``u_credit_report.u_state``
   * - receive buffers
     - 20, 20
     - ``u_link_core.g_vc_buffer[v].u_rx_vc_buffer.`` ``u_wr_ptr``, ``u_rd_ptr``, ``u_freed``, ``u_bad``,
       ``u_control``, for ``v`` from 0 to 3
   * - register file
     - 10, 10
     - ``u_link_core.u_regs.`` ``u_ready_reg``, ``u_ctrl_reg``, ``u_retrain_reg``, ``u_watchdog_reg``,
       ``u_nak_timeout_reg``, ``u_replay_timeout_reg``, ``u_max_segment_reg``, ``u_int_enable_reg``,
       ``u_err_status_reg``, ``u_irq_reg``
   * - stream transmit bridges
     - 14, 28
     - ``u_axis_tx<c>.`` ``u_input_reg``, ``u_pointer_reg``, ``u_last_reg``, ``u_bytes_reg``,
       ``u_fetch_reg``, ``u_event_reg``, ``u_offer_reg``, for ``c`` from 0 to 1 (MS) or 3 (S4)
   * - stream receive bridges
     - 8, 16
     - ``u_axis_rx<c>.`` ``u_packet_reg``, ``u_valid_reg``, ``u_out_side_reg``, ``u_skid_side_reg``
   * - subordinate bridge (MS)
     - 40
     - ``u_axi_sub.u_req.`` ``u_aw_ptr``, ``u_ar_ptr``, ``u_aw_ctrl``, ``u_ar_id``, ``u_aw_queue.u_bypass``,
       ``u_ar_queue.u_bypass``, ``u_w_state``, ``u_w_side``, ``u_w_queue.u_bypass``, ``u_burst_count``,
       ``u_seg_mem``, ``u_open_state``, ``u_seg_state``, then ``u_axi_sub.u_rsp.`` ``u_in_state``,
       ``u_in_meta``, ``u_in_queue.u_bypass``, ``u_write_seq``, ``u_write_blocked``, ``u_r_held``,
       ``u_r_port``, ``u_b_port``, then ``u_read_tracker`` and ``u_write_tracker``, each ``u_drain``,
       ``u_count``, ``u_doomed``, ``u_total``, ``u_slot_busy``, ``u_slot_next``, ``u_slot_info``,
       ``u_head``, ``u_tail``, and last ``u_axi_sub.u_loss``
   * - manager bridge (MS)
     - 25
     - ``u_axi_mgr.u_req.`` ``u_in_wr``, ``u_in_rd``, ``u_in_ready``, ``u_in_meta``, ``u_in_bypass``, then
       ``u_axi_mgr.`` ``u_ar_valid``, ``u_ar_id``, ``u_aw_valid``, ``u_aw_id``, ``u_w_port``, ``u_w_open``,
       ``u_w_left``, ``u_filler``, ``u_rsp_port``, ``u_rsp.u_queue``, ``u_rsp.u_packet``, ``u_rsp.u_meta``,
       ``u_rsp.u_fetch``, ``u_rsp.u_ecc``, ``u_read_total``, ``u_write_total``, ``u_write_orphan_total``,
       ``u_read_track``, ``u_write_track``, ``u_ecc``
   * - receive buffer words
     -
     - ``u_link_core.g_vc_buffer[0..3].u_rx_vc_buffer.u_ram.g_model.memory_q[address]``, the address taken
       from ``wr_addr`` of that RAM while ``wr_en`` is high
   * - ingress buffer words
     -
     - ``u_axis_tx<c>.g_half[0..1].u_ram.g_model.memory_q[address]``, likewise
   * - replay RAM words
     -
     - ``u_link_core.u_retry_tx.u_buffer.g_bank[0..3].u_ram.g_model.memory_q[row]``

A die of MS holds 312 ``ptd_tmr_reg`` instances and a die of S4 263, as both simulators elaborate them. Every
upset test, and the short tests ``top_upset_sites_ms`` and ``top_upset_sites_s4``, which only train the link,
fail when a ``ptd_tmr_reg`` of the design has no path in this table or more than one (see the upset injector
section of the top-level verification document).

.. list-table:: Upset test results
   :header-rows: 1

   * - test
     - simulator
     - cycles
     - register upsets outside the link state machine (die 0, die 1)
     - upsets of link state machine copies 0/1/2 (die 0, die 1)
     - receive, ingress and replay words flipped (die 0, die 1)
     - result
   * - ``top_upset_ms``
     - simulator of record
     - 29,188
     - 1,862 and 1,851
     - 43/38/44 and 47/38/41
     - 18/8/12 and 7/7/12
     - pass
   * - ``top_upset_ms``
     - Verilator
     - 29,840
     - 1,917 and 1,916
     - 45/43/43 and 47/36/34
     - 13/8/16 and 11/8/8
     - pass
   * - ``top_upset_s4``
     - simulator of record
     - 14,208
     - 767 and 831
     - 30/14/16 and 13/12/31
     - 15/12/13 and 6/7/11
     - pass
   * - ``top_upset_s4``
     - Verilator
     - 14,202
     - 770 and 831
     - 29/15/15 and 14/12/31
     - 14/10/14 and 7/9/10
     - pass
   * - ``top_upset_sites_ms``, ``top_upset_sites_s4``
     - both
     -
     -
     -
     -
     - pass

The cycles are those until the traffic and the register upsets have ended. Verilator starts MS from another
random state than the simulator of record. Every register of both dies was upset,
and every copy index of every unit was used. Delivery was exact, and ``CNT_UPSET``, the mismatch counters, the
correction counters, ``CNT_UNCORRECTABLE`` and the status registers read as expected, with every flipped buffer
word counted once where it was first read.

Fault injection
---------------

The fault tests use the same injector, through the sites below. A forced register takes its new value between
two clock edges for 1 ns and is then released, so it keeps the value until the design writes it. A replay RAM
word is written with its one or two bits inverted. Each path below is relative to ``g_die[d].u_dut`` of
``tb_top_ms`` or ``tb_top_s4``, and a path that does not exist stops the build.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - upset path
     - upset
   * - ``u_link_core.u_link_fsm.copy0_q``, ``copy1_q``, ``copy2_q``
     - one bit of one copy of the link state machine
   * - ``u_link_core.u_retry_tx.u_window.copy0_q``, ``copy1_q``, ``copy2_q``
     - one bit of one copy of the retry window state
   * - ``u_link_core.u_retry_tx.u_buffer.g_bank[b].u_ram.g_model.memory_q[row]``, ``b`` 0 to 3, ``row`` 0 to 127
     - one or two bits of a 72-bit replay RAM word

The link state machine copies are also read, to vote the link state in every cycle. Qword ``k`` (0 to 14) of the
flit in slot ``s`` (its sequence number modulo 32) lives in bank ``(k mod 4 + s) mod 4`` at row ``4s + k/4``.

Flits are corrupted on the wire by the PHY model, which inverts one CRC bit of a chosen flit: the first
transmission of a sequence number, a given flit of the next replay, or the next flit that carries a NAK.

Failed training steps
---------------------

The tests ``top_train_fail_*`` train the link, start the background traffic of the fault tests and then make a
training step fail, either in every attempt or once in a retrain. The PHY model adds the faults that the steps
need, each per direction: it can lose every word while valid stays low, delay one lane by up to 16 words, and
drop or corrupt the sideband messages of chosen types. A dropped message has its clock held low from the bit
after its type, so the receiver restarts on a short message. A corrupted one has bit 58 inverted, which its
CRC-8 catches. The model also decodes every message that a die sends, before the faults.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - case
     - fault
     - transitions reached
   * - lane test failed once
     - a retrain from the control register, with the words into each die lost during its first lane test
     - LANE_TEST to BACKOFF while the session is held
   * - lane test failed
     - the words into each die lost during every lane test of a retrain
     - LANE_TEST to BACKOFF, LANE_TEST to FAILED
   * - peer reset in the lane test
     - one die reset while the other is in the lane test of a retrain
     - LANE_TEST to HELLO
   * - peer reset in the lane report
     - one die reset while the other is in the lane report of a retrain
     - LANE_REPORT to HELLO
   * - peer held in reset
     - one die held in reset from the lane test of the other until that die has failed the lane test, backed
       off and started its next HELLO step
     - LANE_TEST to BACKOFF while the session is held
   * - lane skewed
     - one mapped lane of one direction delayed by 12 words under traffic, with a watchdog period of 400 to
       799 cycles
     - ACTIVE to HELLO by the watchdog, DESKEW to BACKOFF, DESKEW to FAILED
   * - link up failed once
     - the LINK_UP messages of one direction dropped in the first attempt of a retrain
     - LINK_UP to BACKOFF while the session is held
   * - link up failed
     - the LINK_UP messages of one direction corrupted in every attempt of a retrain
     - LINK_UP to BACKOFF, LINK_UP to FAILED

The test records every change of the voted link state of both dies and checks it against the training rules
of the specification. A retrain that fails once must show exactly one failed attempt, in the faulted step, and
end active with its session held, two training attempts and one retrain counted, the retrain and link-up bits
set and no loss, cut or TUSER. When the step fails in every attempt, every failed attempt of either die must
have failed in that step, each stay in the step must last its timeout and each backoff 512 cycles (within 4
cycles), and the first die to fail must do so at its eighth attempt in a row. The failed die must read the
failed state with no session in ``STATUS``, the link-failed and session-lost bits in ``ERR_STATUS``, and raise
the interrupt with only the link-failed bit enabled and drop it once that bit is cleared. Both dies must cut
the session, with the interrupt, the session-lost bit and a loss counter, and on MS a request to the failed die
must be answered with SLVERR at once. A peer reset must restart the other die from its step straight to HELLO
with a cut, after a HELLO without a session from the reset die. A peer held in reset must leave the other die
holding its session through the failed lane test and its backoff, and cut it only when the first HELLO of the
released peer arrives. The skewed lane must start the first retrain
between 8 cycles before and 200 cycles after the watchdog period, and the corrupted messages must be counted
in ``COUNT[11]`` and the sideband error bit of the receiving die. After every case the faults are removed, both
dies are told to retrain where the link failed, a new session must start at sequence 0, and the traffic of
every channel must match the reference model, with SLVERR on every outstanding AXI4 transaction and TUSER on
the stream packets that the cuts ended.

The tests ``top_train_fail_messages_ms`` and ``top_train_fail_messages_s4`` run the first, second and fifth
case and also check the cause field of each RETRAIN request and the LOSS message of the failed die. Both pass
in the simulator of record with the seeds of their test files.

The six tests ``top_train_fail_lane_*``, ``top_train_fail_report_*`` and ``top_train_fail_link_up_*`` pass in
the simulator of record with the seeds of their test files and with a second seed each (``make test``). Their
state records show every transition named in the table above, among them the transitions named by the eight
cover points of the link state machine checker that had no hit before (``c_lane_test_to_failed``,
``c_lane_test_to_hello``, ``c_lane_report_to_hello``, ``c_deskew_to_failed``, ``c_link_up_to_backoff``,
``c_link_up_to_failed``, ``c_retrain_fail_lane_test`` and ``c_retrain_fail_link_up``). They have not run on
Verilator yet, because the coverage build of the S4 testbench was stopped by its one-hour limit on a loaded
machine, so the hits of these cover points are not yet counted by ``make coverage``.

Buffer code words
-----------------

The ``top_ecc_*`` tests flip one or two bits of a stored code word in every buffer class except the replay RAM,
under the background traffic of the fault tests. The injector (``tb_ecc_ms`` or ``tb_ecc_s4``, bound into the
testbench top) follows the write and read ports of each RAM wrapper below, and a word is pending from its write
until the next read of its address. The test holds off whatever drains the buffer, so that entries wait, flips
the newest pending word on a falling clock edge, releases the stall, and then requires a read of that word.

Every error is placed in one code, except that a single error in a request, response or ingress buffer word may
fall anywhere in the word. In a stream receive buffer it goes into the code of a data qword that holds valid bytes,
or into the tag's eight check bits, and in the other buffers into bits 71:0. A single error must raise
``CNT_BUFFER_CORRECT`` by exactly one and set the corrected bit, while ``CNT_UNCORRECTABLE``, the loss bit, the
interrupt and delivery stay unchanged.

.. list-table:: Outcome of a double error
   :header-rows: 1
   :widths: 30 70

   * - word
     - checked outcome
   * - stream receive buffer, data qword
     - the packet arrives whole with TUSER on its TLAST beat, and only the bad qword is not compared
   * - stream receive buffer, tag
     - the packet ends at that beat with the abort beat, or is the abort beat alone when the beat started it,
       and the rest of the packet is dropped
   * - stream ingress buffer, request and response buffers of MS, manager input and response arrays
     - a loss, which the reference model predicts as for ``top_replay_double``: both dies cut the session with
       the loss bit, the interrupt and a loss counter, outstanding transactions end with SLVERR, a new session
       starts at sequence 0 and later traffic is exact

After a stream receive buffer error the session must go on, with the loss bit, the uncorrectable bit, the interrupt,
the channel's loss counter and ``CNT_UNCORRECTABLE`` each raised by one, and the interrupt must fall when
``ERR_STATUS`` is cleared. After a loss ``CNT_UNCORRECTABLE`` of the die that read the word must rise by exactly one.
Every other packet and response must match the reference model exactly.

The reference model learns which packet a flip damages from the write count of the flipped word, less the writes
counted before traffic started. That count is the index of the beat in the order in which the source handed its
beats over, which holds only while no session has been cut, so the stream receive buffer test cuts none.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - forced path, relative to ``g_die[d].u_dut``
     - words
   * - ``u_link_core.g_vc_buffer[v].u_rx_vc_buffer.u_ram``, ``v`` 0 to 3
     - 128, the codes of data qwords 0 to 3 (qword ``q`` at bits ``72q+71:72q``), the tag, and its eight check
       bits at the top
   * - ``u_axis_tx<c>.g_half[h].u_ram``, ``h`` 0 and 1
     - 16, the codes of qwords ``2h`` (bits 71:0) and ``2h+1``
   * - ``u_axi_mgr.u_req.u_in_ram`` (MS)
     - 2, a code in bits 71:0
   * - ``u_axi_mgr.u_rsp.g_half[h].u_ram`` (MS)
     - 16, a code in bits 71:0

Each wrapper is read at ``wr_en``, ``wr_addr``, ``rd_en`` and ``rd_addr``, and a flip inverts bits of
``g_model.memory_q[address]``.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - test
     - words flipped, and what is held off
     - result
   * - ``top_ecc_stream_ms``, ``top_ecc_stream_s4``
     - a single error in a data code and in the tag, then a double error in each, in the receive buffer of
       every stream channel with the direction alternating; the sink of that channel
     - passes on both simulators
   * - ``top_ecc_ingress_ms``, ``top_ecc_ingress_s4``
     - a single and a double error in the ingress buffer of a random channel, from die 0 and then from die 1;
       the far sink of that channel
     - passes on both simulators
   * - ``top_ecc_mm_receive_ms``
     - a single and a double error in the request buffer of die 1, with the memory model of die 1 not ready, and in the
       response buffer of die 0, with BREADY and RREADY of its manager model low
     - passes on both simulators
   * - ``top_ecc_manager_ms``
     - a single and a double error in the manager input array of die 1, with its memory not ready, and in a
       manager response array of die 1, with BREADY and RREADY of the manager model of die 0 low
     - passes on both simulators

Payload code registers
----------------------

The tests ``top_payload_upset_ms`` and ``top_payload_upset_s4`` run the background traffic of the fault tests
and invert one bit of a payload code register on the path between the dies. The register is forced with the
bit inverted on a falling clock edge and released 1 ns later, so it keeps the word until the design writes it
again. A register is flipped only while it holds a word that will still be used, and the next flip waits until
the previous one has been counted. The dies take turns, and each flip goes to the live register of that die
with the fewest flips so far. The injector (``tb_payload_ms`` or ``tb_payload_s4``) is bound into the testbench
top. Paths are relative to ``g_die[d].u_dut``.

.. list-table::
   :header-rows: 1
   :widths: 30 36 20 14

   * - forced path
     - flipped while
     - bits
     - counted in
   * - ``u_axis_tx<c>.stage_head_q``, ``stage_tail_q``
     - ``fetch_q.stage_count`` is at least 1 (head) or 2 (tail)
     - any
     - ``CNT_REPLAY_CORRECT``
   * - ``u_link_core.u_flit_packer.residue_q``
     - qwords below ``count_q``
     - any
     - ``CNT_REPLAY_CORRECT``
   * - ``u_axi_mgr.u_rsp.stage_head_q``, ``stage_tail_q`` (MS)
     - ``fetch_q.stage_count`` is at least 1 (head) or 2 (tail)
     - data codes
     - ``CNT_REPLAY_CORRECT``
   * - ``u_link_core.u_retry_rx.store_q``, ``store_tail_q``
     - beats from ``dl_q.next`` of the flit under delivery, or every beat of the flit accepted for delivery in
       the cycle (``deliver``)
     - restricted on MS
     - ``CNT_BUFFER_CORRECT``
   * - ``u_link_core.u_retry_rx.up_payload_q``, ``u_link_core.u_flit_unpacker.in_payload_q``
     - ``rr_up_valid`` or ``in_valid_q``, qwords 0 to 2 in beat 3
     - restricted on MS
     - ``CNT_BUFFER_CORRECT``
   * - ``u_link_core.u_flit_unpacker.assembly_q``
     - filled slots in the data and flag phases
     - any
     - ``CNT_BUFFER_CORRECT``
   * - ``u_link_core.u_flit_unpacker.entry_data_q``, ``entry_flag_q`` (MS)
     - ``write_q`` set, for the flag on channel 0 or 1
     - any, restricted for the flag
     - ``CNT_BUFFER_CORRECT``
   * - ``u_link_core.g_vc_buffer[v].u_rx_vc_buffer.out_q``
     - entries below ``out_count_q``
     - data codes, tag, and the flag on MS channels 0 and 1 (restricted)
     - ``CNT_BUFFER_CORRECT``
   * - ``u_axis_rx<c>.out_payload_q``, ``skid_payload_q``
     - ``out_valid_q`` or ``skid_valid_q``
     - data codes and tag
     - ``CNT_BUFFER_CORRECT``
   * - ``u_axi_mgr.ar_code_q``, ``aw_code_q``, ``w_code_q`` (MS)
     - ARVALID, AWVALID or WVALID at the manager port
     - any
     - ``CNT_BUFFER_CORRECT``
   * - ``u_axi_sub.u_rsp.r_code_q`` (MS)
     - RVALID at the subordinate port
     - any
     - ``CNT_BUFFER_CORRECT``

A flip that is restricted goes into bits 34:0 or the check bits of its code. On MS a word ahead of the receive
buffers may be a flag qword, which the memory-mapped buffers and the manager's input array store without bits
63:35, so a flip there would vanish uncounted. A response stage entry of the manager sends its flag code only in
a segment with flags, so only its data codes are flipped. Qword 3 of beat 3 is the flit header and CRC, which no
decoder reads. The head of a receive buffer output stage is left alone in the cycle after it was presented and
not taken, because the buffer checker requires it to hold steady.

Each flip must raise the named counter of its die by exactly one within 20,000 cycles and leave the other
counter unchanged. After the traffic has drained, both counters of each die must equal their values before the
flips plus the flips counted there, ``CNT_UNCORRECTABLE`` must be zero, the scrub, CRC error, replay, retrain,
upset and loss counters must be unchanged, ``ERR_STATUS`` must hold the corrected bit alone, and no session may
be cut. The reference model checks every delivered beat and response. Every register of the table, per channel
and buffer, must take at least 20 flips on each die (``+least_flips``).

.. list-table:: Payload register flip results
   :header-rows: 1

   * - test
     - simulator
     - flips (die 0, die 1)
     - counted in ``CNT_REPLAY_CORRECT`` and ``CNT_BUFFER_CORRECT`` (die 0, die 1)
     - cycles
     - checks
   * - ``top_payload_upset_s4``
     - simulator of record
     - 540 and 540
     - 180 and 360, 180 and 360
     - 31,877
     - 1,187
   * - ``top_payload_upset_s4``
     - Verilator
     - 540 and 540
     - 180 and 360, 180 and 360
     - 31,476
     - 1,187
   * - ``top_payload_upset_ms``
     - simulator of record
     - 526 and 525
     - 143 and 383, 143 and 382
     - 67,636
     - 1,154
   * - ``top_payload_upset_ms``
     - Verilator
     - 522 and 522
     - 142 and 380, 141 and 381
     - 60,872
     - 1,147

Both tests pass on both simulators. The cycles are those until the traffic has drained. Every flip was counted
once, where the table says. The MS figures differ between the simulators because each starts the design from
its own random state.

Both sides of an AXI4 bridge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test ``top_payload_sides_ms`` runs the background traffic and makes each AXI4 bridge of each die correct a
word on its request side and one on its response side in the same cycle, twice per bridge of each die
(``+sides=4`` gives eight pairs), with the dies and bridges in turn. The paths below are relative to ``g_die[d]``.

In the subordinate, RREADY of the testbench manager (``u_manager.rready``) is held low until an R beat waits at
the port, and one bit of ``u_dut.u_axi_sub.u_rsp.r_code_q`` is inverted. The test then waits for a cycle in which
exactly one of the AW, AR and W queues moves the word of its RAM read register into its output stage
(``move`` high). It inverts one bit of that word (``u_ram.g_model.rd_data_q`` of the queue) and raises RREADY for
the same cycle. After that edge one of the two stage entries (``head_code_q`` or ``stage_tail_q``) must hold the
word as it was before the flip. The test waits up to 20,000 cycles for such a move.

In the manager, the test first measures two delays on each die, from the edge at which the fetch pointer of the
response RAM passes a word with one inverted bit (qword 1 in ``u_dut.u_axi_mgr.u_rsp.g_half[0]``) to the pulse
of ``br_reg_corrected``, and from the handshake of an AR, AW or W beat with one inverted bit in its code
register, held by the testbench memory's ready, to that pulse. Each must add exactly one to ``COUNT[20]``. In a
pair, the port beat is held, the next unread response word is flipped, and the port's ready is raised so that
the handshake falls in the cycle of the response correction. Exactly one cycle with ``br_reg_corrected`` high
must follow in the next 40 cycles.

Every pair must raise ``COUNT[20]`` by exactly two (see the counters of the interface specification). After the
traffic has drained, delivery must match the reference model exactly, no loss may be seen and
``CNT_UNCORRECTABLE`` must not have changed.

The test passes in the simulator of record (47 checks, traffic drained at cycle 10,075) and on Verilator (47
checks, drained at cycle 10,124). Every subordinate pair aligned at its first attempt, and both manager delays were
the same on both dies (the pulse one cycle after the response fetch, and in the cycle after the handshake).

Coverage
--------

``make coverage`` runs every test of ``tests/cases`` on Verilator and reports line and branch coverage of the
design and the hit count of every cover point. It runs outside CI, because the coverage builds of the top-level
testbenches take most of an hour on two processors. Its Verilator builds are compiled with ``--coverage-line``,
``--coverage-user`` and ``--coverage-per-instance`` (the builds of ``make test`` have no coverage), and each test
writes ``coverage.dat`` into its own result folder under ``build/coverage``. The report merges these files with
``verilator_coverage`` into ``build/coverage/coverage`` and fails when a test of the list has no coverage file,
unless the test is a known failure on Verilator.

A unit is a folder of ``rtl/``. The bound checkers (``*_chk.sv``) and the testbench are left out. A line counts
as covered when a coverage point on it was hit, as the lcov data that ``verilator_coverage --write-info`` writes
gives it. That lcov data does hold branch records in Verilator 5.052, but only where two arms share a line, and
it also lists the statement blocks of a line as branches, so branches are taken from the coverage points
instead. A branch is a point of type branch (both arms of an ``if`` without ``else`` and of ``?:``) or a line
point that opens an ``if``, ``else if``, ``else`` or ``case`` arm. Points of every instance of a module are added
together. Each unit must reach 90% of its lines and 90% of its branches.

The figures below are those of ``make coverage`` on commit b194a19, merged over 150 of the 160 tests. The run was
stopped after 140 minutes on a machine shared with other work, because its coverage build of the credit probe
testbench had been stopped by the one-hour limit of a test and those of the two reset tree testbenches were about
to be. Every test that the run finished passed on Verilator except ``top_credit_rtt_s4``, whose build was the one
stopped. 20 of the merged tests
(``top_tmr_ms``, ``top_tmr_window_ms``, ``top_tmr_window_s4``, ``top_train_fail_lane_ms``,
``top_train_fail_lane_s4``, ``top_train_fail_link_up_ms``, ``top_train_fail_link_up_s4``,
``top_train_fail_messages_s4``, ``top_train_fail_report_ms``, ``top_train_fail_report_s4``, ``top_train_ms``,
``top_train_s4``, ``top_upset_ms``, ``top_upset_s4``, ``top_upset_sites_ms``, ``top_upset_sites_s4``,
``top_watchdog_report_ms``, ``top_watchdog_report_s4``, ``top_watchdog_retrain_ms`` and
``top_watchdog_retrain_s4``) had not yet been reached by the run and were run with its own coverage builds and
the arguments of their test files, one at a time. The tests ``top_credit_rtt_s4``, ``top_reset_tree_ms``,
``top_reset_tree_s4``, ``top_sideband_cause_ms``, ``top_sideband_cause_s4``, ``top_train_fail_messages_ms``,
``top_voted_pulse_ms``, ``top_voted_pulse_s4``, ``top_voted_sideband_ms`` and ``top_voted_sideband_s4`` are not
merged.

Every unit reaches both limits except ``common``, whose lines stay below 90% because the matrix function of the
CRC unit runs only at elaboration (a known issue).

.. list-table:: Line and branch coverage per unit (``make coverage``, 150 tests)
   :header-rows: 1

   * - unit
     - lines covered
     - branches covered
   * - ``bridge``
     - 680 of 680 (100.0%)
     - 307 of 307 (100.0%)
   * - ``common``
     - 72 of 88 (81.8%)
     - 40 of 42 (95.2%)
   * - ``ctrl``
     - 60 of 60 (100.0%)
     - 35 of 35 (100.0%)
   * - ``flit``
     - 456 of 456 (100.0%)
     - 160 of 160 (100.0%)
   * - ``lane``
     - 174 of 174 (100.0%)
     - 97 of 97 (100.0%)
   * - ``link``
     - 315 of 316 (99.7%)
     - 131 of 132 (99.2%)
   * - ``retry``
     - 311 of 311 (100.0%)
     - 170 of 173 (98.3%)
   * - ``sideband``
     - 68 of 68 (100.0%)
     - 32 of 32 (100.0%)
   * - ``top``
     - 46 of 46 (100.0%)
     - 2 of 2 (100.0%)

Every line and branch that this run left unreached is listed below. The reasons were read from the code and
the tests.

.. list-table:: Lines and branches not covered
   :header-rows: 1
   :widths: 40 60

   * - file, line and point
     - reason
   * - ``rtl/common/ptd_crc32.sv`` lines 18 to 36 (16 lines) and both arms of line 34
     - the matrix function is a constant function, evaluated once at elaboration and never in simulation
   * - ``rtl/link/ptd_link_fsm_core.sv`` line 127 and its branch ``127:9 case``
     - default arm of the received request type. The sideband engine delivers any message with a good CRC-8, but
       the link state machines send only the six defined types, and the PHY model only drops messages or inverts
       bit 58, which the CRC-8 catches, so no test delivers a request of another type.
   * - ``rtl/retry/ptd_retry_rx.sv:338:15 branch else``
     - the NAK timer held at its all-ones value. The 16-bit timer is cleared at the NAK timeout, and no test sets
       that timeout to zero (off) or near 65,535 cycles.
   * - ``rtl/retry/ptd_retry_tx.sv:478:15 branch else``
     - the replay timer held at its all-ones value. The 16-bit timer is cleared at the replay timeout, and no test
       sets that timeout to zero (off) or near 65,535 cycles.
   * - ``rtl/retry/ptd_scrubber.sv:228:15 branch else``
     - the pass timer held at its largest value, about four times the pass budget. The end of a scrub pass clears
       it first in every test, the starved scrubber of ``retry_scrub_starve`` included.

Reset nets and start state
--------------------------

Checker reset
~~~~~~~~~~~~~

Every bound checker takes as its reset the majority of the three copy nets of its unit's reset tree
(``rst_n.copy_n``). The majority is formed in the port connection of the checker's bind line, so the net exists
only beside the checker and never in the synthesized design. A one-cycle pulse on one copy net or on ``voted_n``
alone leaves the voted state of the design as it was, and the checker's own state (expected beat indices, first
cycle flags, shadow counts of beats and entries) must hold with it. A checker reset by ``voted_n`` was cleared by
such a pulse and then reported the held design state as a fault. The RAM checker has no reset. No checker
models a statistics counter or an event flop that ``voted_n`` clears.

Reset tree transients
~~~~~~~~~~~~~~~~~~~~~

The tests ``top_reset_tree_ms`` and ``top_reset_tree_s4`` run the background traffic of the fault tests (every
channel in both directions, sinks ready in 70% of the cycles, sources valid in 80%, and on MS the managers with
IDs 0 to 63). The injector ``tb_reset_tree``, bound into the testbench top by the file lists
``dv/tb_ms_tree.f`` and ``dv/tb_s4_tree.f``, forces the whole net ``rst_tree_n`` of ``g_die[d].u_dut`` to a
value with ``voted_n`` and two copy nets high and ``copy_n[k]`` low. The force starts 0.5 to 3 ns after a rising
edge of the die's clock and is released exactly one clock period later. The injector checks that the net took
the forced value. Each of the six copy nets is pulsed 6 times (``+tree_pulses``), one net at a time, in a
random order and 20 to 320 cycles apart.

Around every pulse the test reads ``COUNT[8]`` to ``COUNT[10]`` and ``COUNT[21]`` of the die, and again 8 cycles
after the release. ``COUNT[8+k]`` and ``COUNT[21]`` must each rise by 2, and the two other mismatch counters
must not move (see the reset nets section of the interface specification). At the end the counters of each
die must equal their values before the pulses plus 2 for each pulse on the die. Delivery must match the
reference model exactly, the wire checker must see no bad flit, and no cut may be seen. ``CNT_UNCORRECTABLE``
must be zero, ``CNT_CRC_ERROR``, ``CNT_REPLAY`` and ``CNT_RETRAIN`` must not change, ``ERR_STATUS`` must hold the
TMR mismatch and upset bits with the loss, link failed, uncorrectable and CRC bits clear, and ``STATUS`` must
show the active state with the session held.

Voted net transients
~~~~~~~~~~~~~~~~~~~~

The tests ``top_voted_pulse_ms`` and ``top_voted_pulse_s4`` train the link and leave it idle. Each die then
sends 24 stream packets or bursts of up to three packets (1 to 600 bytes), one at a time, while the same injector
holds ``voted_n`` of the sending die low for one clock period. The injector waits until the next edge loads the
chosen beat of the retry transmitter (``u_retry_tx.load_beat`` with ``advance`` and ``kind_now``). The targets are
beats 0 to 3 of a DATA flit and beats 0 to 3 of an IDLE flit, three pulses each per die. A DATA beat 0 target is
the first DATA flit after idle. The pulse clears the output beat, the running CRC and the lane transmitter's
output word, but not the voted flit position, so the flit in progress must fail its CRC (see the reset nets
sections of the interface specification and the architecture description).

Each pulse must leave one or two bad flits on the wire checker, because the cleared lane word can belong to the
flit before. The receiving die must send exactly one NAK for a DATA target and at most one for an IDLE target,
neither direction may retrain, and a DATA flit must arrive. After the traffic has drained, delivery must match
the reference model exactly, no cut or loss may be seen and both dies must be active. The statistics counters
are not read, because ``voted_n`` clears them. The transmit side of the wire checker never sees the sequence
number of a DATA flit that left with a bad CRC, so its bad CRC and sequence counts are accepted up to what the
pulses added.

Both tests pass in the simulator of record (380 checks on MS, 384 on S4, traffic drained at cycles 27,260 and
27,618) and on Verilator. Every DATA and IDLE target cost one NAK, and every pulse left one bad flit.
The bound checkers hold their state through every pulse, because their reset is the majority of the copy nets
(see Checker reset). The wire checker prints the out-of-sequence flits of the transmit side as notes, not as
errors, and the test compares their count with what the pulses added.

Sideband transients
~~~~~~~~~~~~~~~~~~~

The tests ``top_voted_sideband_ms`` and ``top_voted_sideband_s4`` aim the same one-cycle ``voted_n`` pulse at
sideband messages. The injector decodes every message from the ``sb_tx_clk`` and ``sb_tx_data`` pins of each
die, as the message format of the interface specification gives it: a bit is the data at a rising edge of the
sideband clock, sampled on the falling edge of the die's clock, and 16 cycles without a rising edge end a
message. Every decoded message has its CRC-8 recomputed by the testbench, and no message of a die may start
after fewer than 33 idle cycles. A pulse is aimed at a message of one
die's pins by its bit count: it falls in the second low cycle of the sideband clock before bit ``b`` (``b`` from
1 to 63), or in the first high cycle of bit ``b``, one pulse in three. The pulsed die is the sender of that
message, or its receiver.

The tests run the background traffic of the fault tests. Each round writes the retrain bit of one die, the
dies in turn, and waits until both are active again, so every round is a retrain under traffic that keeps the
session. The first two rounds have no pulse and record the message of every type and answer bit that each die
sends in either role. Each of the 24 further rounds (``+sb_rounds``) then has two pulses, at most one per
training step:

- one aimed at the RETRAIN exchange, armed before the write, in turn on the requester's RETRAIN as its sender,
  on the same message as the receiver (which is still in the active state) and on the RETRAIN answer as its
  sender, and
- one aimed at a message sent after the sender's first LANE_REPORT of the round, zero to three messages later,
  on the sender and on the receiver in turn.

The bit positions of each side are drawn in turn from a shuffled list of 1 to 63.

The messages of a retrain are the same in every round, so a transmitter whose shift register a pulse clears
sends the head of its message and then zeros. The far CRC passes such a message only where the head alone gives
a zero CRC over the 56 bits, which for these messages is the RETRAIN answer cleared at bits 24 to 28 (the attempt
field). A pulse at a random bit of a random message of a retrain would find such a bit in about one case in 300.
Every second RETRAIN answer pulse therefore waits for a bit at which the decoded head has a zero CRC and the data on the
wire is zero, and pulses there. A transmitter that loses its message then always sends one that the far side
accepts, and the test fails unless at least one pulse found such a bit.

For a pulse on the sender, a message that fails its CRC must raise ``COUNT[11]`` of the far die, read before the
pulse and 40 cycles after the message ends. A message that passes must hold the fields that the message format
defines for its type (type, answer, the session bit of HELLO, the mask of LANE_REPORT, the cause of RETRAIN and
LOSS, the attempt and the reserved bits) exactly as in the message of the same type and answer bit that the
sender last sent without a pulse in the same role. For a pulse on the receiver, the message on the wire must
pass its CRC. Every round must end with both dies active, the session held and every lane in use within two
training attempts, and the rounds that needed a second attempt are reported. At the end, delivery must match
the reference model exactly and no cut or loss may be seen. The transmit side of the wire checker is allowed the
bad and out-of-sequence flits that the pulses added, as in the voted net tests.

The tests ``top_sideband_cause_ms`` and ``top_sideband_cause_s4`` write the retrain bit of each die in turn on an
active link, and the next message that the die sends must be a RETRAIN request with cause 2 (register). They
check the gap between messages as the transient tests do. All four tests print the shortest gap, and each saw
33 idle cycles. A copy of the design that waits 32 idle cycles fails both cause tests.

.. list-table:: Sideband transient results in the simulator of record
   :header-rows: 1

   * - test
     - pulses
     - cycles
     - checks
     - result
   * - ``top_voted_sideband_ms``
     - 48 (8 of each RETRAIN case, 12 of each training case)
     - 121,179
     - 426
     - own checks pass
   * - ``top_voted_sideband_s4``
     - 48
     - 113,673
     - 428
     - own checks pass
   * - ``top_sideband_cause_ms``, ``top_sideband_cause_s4``
     - none
     -
     - 26 (MS), 28 (S4)
     - pass, each RETRAIN request carries cause 2 (register)

In both transient tests every pulsed message left the sender unchanged, no receiver dropped a message after a
pulse, every retrain took one attempt (3,627 to 3,642 cycles from the write) and four RETRAIN answer pulses found a
bit with a zero CRC. Every bound checker takes the majority of its unit's three copy nets as its reset, so a
pulse on ``voted_n`` leaves the checkers' own state in place and both tests pass with the checkers on.

Start state
~~~~~~~~~~~

The tests ``top_start_random_ms`` and ``top_start_random_s4`` start the design from a random register state,
and ``top_start_x_ms`` and ``top_start_x_s4`` start it from unknown values in the simulator of record, in four
states, where every register without a reset holds X until it is written. Verilator runs all four from a
random state. Both dies are reset, trained and loaded with the background traffic for 8,000 cycles, which then
drains. Right after reset, after training and after the traffic, ``COUNT[6]``, ``COUNT[7]``, ``COUNT[8]`` to
``COUNT[15]``, ``COUNT[16]``, ``COUNT[20]`` and ``COUNT[21]`` must read zero, the loss, link failed,
uncorrectable, TMR mismatch, corrected and upset bits of ``ERR_STATUS`` must be clear, and ``irq`` must be low.
Delivery must match the reference model exactly.

The checker ``tb_known_check`` samples the control outputs of each die at every rising edge out of reset.
Every valid and ready output, ``apb_pready``, ``phy_tx_valid`` and ``irq`` must be known in every cycle, and
every TLAST, RLAST, WLAST and ``apb_pslverr`` whenever its valid or PREADY is high. A cycle with an unknown
value is counted, and every top-level test fails when the count is not zero. The checker also reports the
cycles in which a last or error flag was unknown while its valid was low, which the specification allows. To
show that the check can fail, the four-state tests force ``irq`` of each die to X for one clock period at the end
and require exactly one counted cycle (``+unknown_states``).

Stalled sink across two losses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests ``top_stall_losses_ms`` and ``top_stall_losses_s4`` run the background traffic and hold TREADY of one
stream sink low from before the first loss until after the second (design review row V6). The stream and
the receiving die are drawn from the seed. The receive buffer of the stream is followed at its RAM ports as in
the buffer code word tests.

1. With 16 to 79 words held in the stalled buffer, the sending die is reset, and the receiving die cuts its
   session.
2. In the new session the buffer fills until it takes no entry for 1,500 cycles.
3. A double error in a replayed word of the sending die cuts the session again on both dies (as in
   ``top_replay_double``). The full buffer must store exactly one more word, the abort marker.
4. The sink stays stalled for 3,000 cycles of the third session, in which the buffer must take no entry.
5. The sink is released and the traffic drains.

Each cut must count a loss of the stream's channel on the receiving die. After the release the reference model
requires every delivered packet to be a whole packet of one session or a packet of a cut session closed with the
abort beat (TLAST and TUSER, TKEEP and TDATA zero), and at least two packets of the stalled stream must end with
the abort beat.

.. list-table:: Reset net, start state and stalled sink results in the simulator of record
   :header-rows: 1

   * - test
     - cycles
     - checks
     - result
   * - ``top_reset_tree_ms``
     - 20,923
     - 185
     - pass
   * - ``top_reset_tree_s4``
     - 15,938
     - 187
     - pass
   * - ``top_start_random_ms``
     - 15,864
     - 109
     - pass
   * - ``top_start_random_s4``
     - 11,200
     - 111
     - pass
   * - ``top_start_x_ms``
     - 16,238
     - 111
     - pass, the planted X counted once on each die
   * - ``top_start_x_s4``
     - 11,256
     - 113
     - pass, the planted X counted once on each die
   * - ``top_stall_losses_ms``
     - 32,177
     - 51
     - pass
   * - ``top_stall_losses_s4``
     - 22,146
     - 53
     - pass

The cycles are those until the traffic has drained. In both reset tree tests each of the six copy nets was
pulsed 6 times. Every pulse moved its copy's mismatch counter and ``COUNT[21]`` by 2 and no other mismatch
counter, so each die ended with 12 in each of ``COUNT[8]`` to ``COUNT[10]`` and 36 in ``COUNT[21]``. Delivery
was exact, and no cut, bad flit, replay or retrain was seen. In the start state tests no last or error flag
was unknown even while its valid was low. In both stall tests the seed stalled stream 0 into die 0. The
stalled buffer held 42 (MS) and 77 (S4) words when the sender was reset, took in-flight words and the first
abort marker, filled to 125 words in the second session, and stored exactly one word at the second cut. Two
packets of the stream ended with the abort beat after the release, and no other packet differed from the
reference model.

``top_reset_tree_ms`` and ``top_reset_tree_s4`` also pass on Verilator, and so do the four start state tests
(``make coverage``), which it runs from a random state because it holds no unknown values.

Planted faults
--------------

The planted faults of ``mutants/table.tsv`` measure whether the unit tests see a fault in the lines they are
meant to cover. Each row names a design line, its text, a changed text and the unit test of the line's unit.
``make mutants`` copies the repository once per row, writes the changed text over the line, and runs the test
in the simulator of record. ``make check`` includes it, so CI runs every row and prints the counts. A row is
killed only when the log of its run shows that the simulation ran and that the testbench or a bound checker
reported a failure, which includes the cycle watchdog. A build error, a wall-clock time-out, a crash or a
missing simulator, a failed run without such a report, or a line that no longer holds the row's text is no
kill and fails the target. A surviving row must be killed by a stronger test, proved equal to the design by a
proof that runs in the same target, or waived with a written reason, and at most two rows are waived. The
draws that made the table, the rows retired from it and the retired rows that came back are recorded in the
README of the mutant folder.

The stream unit testbench ends the run at its tenth error, with ``$fatal``, so a mutant that breaks the
stream bridge fails within a few hundred cycles. The messages of the bound checkers are not counted toward
that limit.

.. list-table:: Planted faults per unit test (``make mutants``)
   :header-rows: 1

   * - unit test
     - rows
     - killed
     - proved equivalent
     - waived
   * - ``axi_bridges``
     - 22
     - 21
     - 1 (M15)
     - 0
   * - ``axi_sub_payload``
     - 1
     - 1
     - 0
     - 0
   * - ``crc32``, ``secded``, ``ram``, ``reset_sync``, ``retry_ecc``
     - 2 each
     - 2 each
     - 0
     - 0
   * - ``fifo``, ``flit_buffer``, ``retry_scrub``
     - 3 each
     - 3 each
     - 0
     - 0
   * - ``regs``, ``link_sberr``
     - 4 each
     - 4 and 3
     - 0 and 1 (M21)
     - 0
   * - ``flit``
     - 8
     - 6
     - 2 (M64, M88)
     - 0
   * - ``lane_rx_two_bad``
     - 16
     - 16
     - 0
     - 0
   * - ``link_watchdog``
     - 10
     - 10
     - 0
     - 0
   * - ``retry_errors``
     - 8
     - 8
     - 0
     - 0
   * - ``stream``
     - 5
     - 5
     - 0
     - 0
   * - all
     - 97
     - 93
     - 4
     - 0

Four survivors are proved equal to the design, and no row is waived. In M15 a count equal to the segment length
is clipped to that length either way. In M21 the changed signal only feeds the bound checker of
``ptd_sb_engine``. In M88 a remainder equal to the deficit floor is loaded as the floor either way. These three
are proved at the ports of their modules by Yosys's equivalence passes. M64 changes the reset value of the credit
report's copy of link-up, which is read only as the rise of link-up, and its effect ends before the link state
machine lets link-up rise. The proof ``ptd_link_fsm_reset`` first shows on the design that the link state
machine, with every input free and its reset tree from the synchronizer, keeps link-up low and the receive lane
mode OFF in every reset cycle and in the first cycle after the release. A harness then places the credit report
and its mutant side by side under that behaviour of link-up and proves every port equal in every cycle by
k-induction. The harness also asserts every register of the two copies equal, except the changed one inside that
window, which makes the induction close. A mutant on a line of the link state machine's own proof is refused. The
four proofs take about 20 s together. The context proof takes the reset tree as the synchronizer gives it, with
the four nets asserted and released together, so a transient on one of the nets in mid-operation is outside it.

M102, the receive pipeline valid flag reset to 1, was first proved the same way. A transient on one copy net,
which the interface specification allows, then showed it at ``lr_reg_mismatch``: a cleared copy of the receiver's
state differs from the vote only in the mutant. The lane unit test now pulses each copy net of the receiver while
it holds its reset state and expects no mismatch, which kills M102.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, one ``.sby`` file per proof. Yosys reads the RTL
itself through ``read_slang``, and each harness drives the real ports of the units. The proof properties are
immediate assertions in the harnesses, because that is the form the proofs take. A harness may read a unit's
internal signals by hierarchical name, to state an invariant that makes an induction close. The target fails
on a failed task, an undecided induction, a cover statement not reached, a task past its time limit or a
missing result, and prints one line per task with its depth or induction result and its time. Every harness
starts the units from reset. The reset port type of the units is ``reset_t`` in ``ptd_formal_pkg``, so a
change of that port is one line there.

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - proof
     - claim
     - engine
     - result (``make formal``)
   * - ``ptd_tmr_reg``
     - with any one copy free at every cycle, the voted output equals that of an upset-free register
     - ``abc pdr``
     - proved unbounded for each copy
   * - ``ptd_link_fsm``
     - with any one register copy or any one next-state core free at every cycle, every voted output equals
       that of an upset-free link state machine
     - ``smtbmc`` yices, k-induction
     - proved unbounded for each copy and each core, depth 3
   * - ``ptd_link_fsm_reset``
     - link-up is low and the receive lane mode is OFF in every reset cycle and in the first cycle after the
       release, with every input free and the reset tree from the synchronizer (the context of the proofs of
       M64)
     - ``smtbmc`` yices, k-induction
     - proved unbounded, depth 3
   * - ``ptd_credit``
     - the arbiter never grants beyond the credit last reported, and the receive buffer never takes a write
       without room, for a stream and a memory-mapped buffer
     - ``smtbmc`` yices, k-induction
     - proved unbounded, depth 4
   * - ``ptd_retry``
     - every flit handed to the retry transmitter is delivered exactly once and in order, and no replay slot is
       written before its flit is acknowledged, over a channel that drops, corrupts and delays flits
     - ``abc pdr``, ``abc bmc3``, ``smtbmc`` yices for the covers
     - free replay slot and no loss proved unbounded, delivery bounded at depth 66 for the sequence check
       (past the first wrap) and 36 for the payload check

``FORMAL_JOBS`` sets the number of solver processes that each proof runs at once. The retry proof, whose tasks
run two at a time, takes most of the run, and the README's measured results give its running time.

A free copy or core is made by a Yosys ``cutpoint`` on its register or next-state output in one of two
instances that share every input. This is stronger than one upset, because the copy takes any value at every
cycle. Each of these proofs has a task that frees two copies and must fail, which shows that the compare can
fail, and cover statements that show the free part disagreeing with the others while training moves on. The
link state machine's mismatch output is not compared, because it reports the disagreement.

The credit proof runs the real arbiter, credit report and receive buffer of channel 0 at full width (8-bit
credit counters, 128 entries). Between them the harness models the link. Every granted beat is written to the
buffer exactly once, at any later cycle, and a cut loses the beats in flight. Credit headers go back in order,
and any of them can be lost or delayed. The bridge offers, the packer and the sink that frees entries are free
inputs, and so are the counts of the other channels. The RAM read data of the buffer is cut free, so an
uncorrectable word can hold the head of a memory-mapped buffer at any cycle. Both sides cut in the same cycle.
The induction closes with invariants stated in the harness: the freed count leads the consumed count by exactly
the free room, and every count on its way back lies between the reported and the freed count. Cover statements
reach grants, returned credit, a write with a release, spent credit and a cut with entries held. A full buffer
lies beyond the cover depth at 128 entries and is reached only by the induction.

The retry proof runs the real retry transmitter and receiver with a 3-bit sequence number and a four-flit
replay buffer (``SEQ_W`` and ``REPLAY_SLOTS`` of both units), with 256-bit beats and the SECDED replay RAM at
full width. Four slots are the fewest the RAM takes, because it rotates the qwords of a slot over four banks,
and three bits the fewest that hold a window of four. The scrubber is off after its initial fill, and the link
stays active without a cut, because a cut loses the flits in flight by design. The packer offers a flit at
any cycle, and the NAK and replay timeouts are any values held from reset. The link state machine can ask for
a resume at any cycle.

The forward channel holds up to four beats in order and releases at most one a cycle, at cycles of its own
choice, so every flit is delayed by a varying number of cycles. It can cut a flit short from any beat to its
end, because the lane receiver keeps the beat numbers and never joins the front of one flit to the end of
another, and it loses the rest of a flit that finds it full. Any beat can be corrupted, which marks its flit.
The reverse channel carries the acknowledge and NAK request of the receiver in the header of the peer's flits,
one every four cycles at a phase held from reset. It holds up to two headers in order, releases them at
cycles of its own choice and can lose any of them (a corrupted header fails its CRC and is lost the same
way).

The CRC trees of both units are cut free, and the harness assumes instead that the flit check passes exactly
the flits that arrive whole and unmarked, so the proof treats every corrupted flit as detected. CRC-32
guarantees this for a single flipped bit and a burst of up to 32 bits, and misses other errors with a chance
of about one in 2\ :sup:`32`. The receiver reads nothing of a flit that fails its check, so a
corrupted beat is only marked and its bits are not flipped.

Two checks follow the flits. In the data check, tracking starts with any new flit that the harness chooses.
The tracked flit and the one after it carry bits held from reset in bit 0 of the first qword of each beat, and
every other flit carries zero. The harness counts the flits handed over and not yet delivered, so it knows
how many flits the receiver must deliver ahead of the tracked one, and the two tracked flits must then arrive
beat by beat with their own bits. A lost, doubled or reordered flit or beat, or one read from the wrong replay
slot, shows as a wrong bit for some choice of the bits. In the sequence check, the last beat of every flit on
the wire also carries the number of the newest flit handed over with the sequence number of its header, and
every flit that the receiver accepts must carry the number of the next flit in order. This check does not
follow the payload, so it is cheaper and reaches past the sequence wrap, where a stale flit with a reused
sequence number would be taken for a new one.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - assertion
     - claim
   * - ``a_delivered_tracked``
     - the tracked flit and the one after it are delivered in their turn, beat by beat, with their own payload
       (data check)
   * - ``a_accepted_flit``
     - every flit the receiver accepts is the next one handed over (sequence check)
   * - ``a_delivered_handed``
     - no flit is delivered that was not handed over
   * - ``a_in_flight``
     - at most four flits are handed over and not yet delivered
   * - ``a_slot_free``
     - no replay slot is written before its flit is acknowledged
   * - ``a_no_loss``
     - the transmitter never declares a loss
   * - ``a_read_after_fill``
     - the replay RAM is not read before its initial fill
   * - ``a_wire_beat``
     - the last-beat flag of the transmitter marks every fourth beat

.. list-table::
   :header-rows: 1
   :widths: 14 14 44 28

   * - task
     - engine
     - checks
     - result (``make formal``)
   * - ``slot``
     - ``abc pdr``
     - ``a_slot_free``, ``a_no_loss``, ``a_read_after_fill``, ``a_wire_beat``
     - proved unbounded
   * - ``seq``
     - ``abc bmc3``
     - every assertion except the data check
     - bounded, depth 66, past the first wrap
   * - ``data``
     - ``abc bmc3``
     - every assertion except the sequence check
     - bounded, depth 36, before the first wrap
   * - ``cover``
     - ``smtbmc`` yices
     - cover statements, to depth 100
     - every one reached, see below
   * - ``miss_data``, ``miss_seq``
     - ``abc bmc3``
     - the data check and the sequence check, each with a channel whose corruption flips bit 0 of the first
       qword and bit 0 of the sequence number and passes the flit check
     - must fail, and pass only on ``a_delivered_tracked`` and ``a_accepted_flit`` respectively

The cover task reaches a NAK during a replay (``c_nak_mid_replay``) at step 25, a NAK at the first wrap, which
acknowledges sequence number 7 and asks for the replay of the flit with sequence number 0 after more than eight
flits were handed over (``c_nak_at_wrap``), at step 60, the delivery of the first flit after the first wrap
(``c_first_wrap``) at step 62, and the delivery of the first flit after the second wrap (``c_second_wrap``) at
step 94. These steps are the earliest possible, because the cover search tries every shorter depth first. The
first steps are the reset and the 16-cycle fill of the replay RAM. A bound therefore passes the first wrap
from depth 63 and the second from depth 95. The ``seq`` task passes the first wrap, with a NAK at the wrap
inside its bound, but not the second, and the ``data`` task reaches neither. A run of the ``seq`` task to depth 96
had passed step 72 after 13 minutes, with four minutes for that step alone, and was stopped, so the
second wrap lies far outside the time of the target.

Before the search, the triplicated registers of the units are merged into one copy, which is exact with every
copy on the same reset net and no upset, and the registers without reset (the replay RAM, the read queue and
the flit store of the receiver) start at zero. A stored word is never read before it is written:
``a_read_after_fill`` holds this for the replay RAM, whose fill writes zero to every row, and the flit store
delivers only beats taken by the check. ABC then merges the registers that equal each other or a constant in
every reachable state (``scorr``), which removes the constant qwords of the 256-bit beats and leaves a few
hundred registers. The delivery checks did not close in an unbounded search: PDR ran for about a quarter
of an hour on the sequence check and on the data check each, and interpolation for ten minutes on the data
check, all without a result.

The proofs run with the sequence width and replay depth as parameters of the real units, which keep the
values of the package as defaults:

.. list-table::
   :header-rows: 1

   * - unit
     - parameter
     - default
     - in the retry proof
   * - ``ptd_retry_tx``, ``ptd_retry_rx``
     - ``SEQ_W``
     - 8
     - 3
   * - ``ptd_retry_tx``, ``ptd_retry_rx``, ``ptd_replay_buffer``, ``ptd_scrubber``
     - ``REPLAY_SLOTS``
     - 32
     - 4

The same rules stand as concurrent assertions in the bound checkers, where they run in every test: the
credit limit (``credit_positive`` of the arbiter's checker), the buffer room (``no_overflow``), the free
replay slot (``a_slot_free`` of the retry transmitter's checker), the in-order step of the receiver
(``a_in_order``), the window limit (``a_window_limit``) and a loss only after an uncorrectable word
(``a_loss_invert``). The tracked delivery, the sequence check, the count of flits in flight, the read after
the fill, the last-beat flag and the compare against an upset-free instance exist only in the proofs. In
simulation the reference model checks every delivered packet end to end in their place.

Netlists
--------

``make eqcheck`` proves the netlists of both builds equal to the RTL, outside CI. Each build is synthesized
again with its units kept whole (``make synth-hier-<build>``), and every unit of that netlist is proved equal to
its RTL with the units that it places as black boxes on both sides. One more job proves the wiring and glue logic
of the top with every unit as the same box. The check is sequential, with ``clk`` as the only clock, and an
unknown value of the RTL is not a don't-care, except in the RAM wrappers mapped to SRAM macros (known issue). A
job that stays undecided runs again from the end of a reset. The routed netlist of each build is then proved
equal to its flat synthesized netlist, and a build without a routed netlist fails the target. The check passes
only on a proof. A difference, a refused input and an undecided job fail. No proof links the netlist with the
units kept to the flat netlist that is laid out (known issue).

``make gls`` runs the test ``top_reset_first`` of each build (``tests/netlist``) on its synthesized netlist in the
simulator of record, outside CI. The netlist runs in four states from unknown values, with the kit's cell models,
the kit's functional models of the SRAM macros and no timing, and the target fails when the test fails. The test
releases reset with an APB read of the ID register whose setup phase is the first cycle after reset, trains the
link and sends eight packets of 64 to 4,096 bytes on every stream channel in each direction, with 20 AXI4
transactions per die on MS, all checked against the reference model. The reset check of the top-level tests runs
as in the RTL tests.

A netlist keeps none of the design's hierarchy, so its testbench configuration (``dv/tb_netlist_ms.f`` and
``dv/tb_netlist_s4.f``) leaves out the bound checkers and the injectors of upsets, buffer words and payload words.
Stand-ins take the injectors' places and end the run with an error at any injection, so a fault test cannot pass
on a netlist. The configuration adds a check that every control output of both dies is known at every falling
clock edge from the first one in reset to the end of the run. These are TVALID, TREADY and TLAST of every stream
port, VALID, READY and LAST of every AXI4 channel on MS, PREADY, PSLVERR, the interrupt, the PHY valid and the two
sideband outputs. The check was seen to fail on a copy of the S4 netlist with one input of the PSLVERR gate made
unknown.

The README's measured results give the outcome and running time of both targets.

Cover points
------------

The cover points are cover properties in the bound checkers, and two cover properties in the testbench's reset
checker. Verilator builds every testbench with ``--coverage-per-instance``, so each instance of a checker keeps
counts of its own. A point is named by its checker and label and counts as hit when any instance hit it. Beside
its total, ``make coverage`` lists the counts of the instances outside the dies of the top-level testbench
(the unit testbenches) together, then those of each die (``g_die[0]`` and ``g_die[1]``) and, for the stream
bridges and the receive buffers, of each channel of the die. The list of points with their counts per instance
and the tests that hit them is ``build/coverage/coverage/points.txt``. The target fails on a point without a hit that
neither the known issues of the README nor the table of points without a hit below names.

The tests below are those that hit each point in ``make coverage`` over the whole suite (see Coverage). A name
ending in ``_*`` stands for its MS and S4 tests. "Both dies" means that the top-level tests named hit the point on
die 0 and on die 1. A stream bridge is numbered by its stream (``u_axis_tx0`` is stream 0) and a receive buffer by
its channel, which is 0 to 3 on S4 and 2 and 3 for the streams of MS.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 44 22 34

   * - cover point
     - checker, labels
     - tests that hit it
   * - every state of the link state machine
     - ``ptd_link_fsm_chk``, ``c_state_*``
     - every state in ``link_disable`` and ``link_fail``; every state but BACKOFF and FAILED in every top-level test
       and every test of the link testbench, both dies; BACKOFF in ``link_disable``, ``link_fail``,
       ``link_sb_upset``, ``link_watchdog``, ``top_loss_traffic_*``, ``top_repair_second_*``,
       ``top_train_fail_lane_*``, ``top_train_fail_link_up_*``, ``top_train_fail_messages_s4``,
       ``top_train_fail_report_*`` and ``top_watchdog_report_*``; FAILED in ``link_disable``, ``link_fail``,
       ``top_loss_traffic_*``, ``top_repair_second_*``, ``top_train_fail_lane_*``, ``top_train_fail_link_up_*``,
       ``top_train_fail_messages_s4`` and ``top_train_fail_report_*``; both dies
   * - every transition: each training step to the next, BACKOFF to HELLO, each step to BACKOFF and to FAILED (every
       training step's failure), a restart from every state past HELLO, and the enable bit cleared in every state
     - ``ptd_link_fsm_chk``, ``c_<from>_to_<to>``
     - each step to the next and DISABLED to HELLO: every top-level test and every test of the link testbench, both
       dies; the enable bit cleared (every state to DISABLED): ``link_disable`` only, ACTIVE also ``link_watchdog``;
       HELLO to BACKOFF: ``link_disable``, ``link_sb_upset``, ``link_watchdog``; HELLO to FAILED, DESKEW to HELLO:
       ``link_disable``; LINK_UP to HELLO: ``link_disable``, ``link_sb_upset``; LANE_REPORT to BACKOFF and to
       FAILED: ``link_disable``, ``link_fail``, ``top_loss_traffic_*``, ``top_repair_second_*`` (both dies); FAILED
       to HELLO: ``link_disable``, ``link_fail``, ``top_loss_traffic_*``, ``top_repair_second_*``,
       ``top_train_fail_lane_*``, ``top_train_fail_link_up_*``, ``top_train_fail_messages_s4`` and
       ``top_train_fail_report_*``; BACKOFF to HELLO: ``link_disable``, ``link_fail``, ``link_sb_upset``,
       ``link_watchdog``, ``top_loss_traffic_*``, ``top_repair_second_*``, ``top_train_fail_lane_*``,
       ``top_train_fail_link_up_*``, ``top_train_fail_messages_s4``, ``top_train_fail_report_*`` and
       ``top_watchdog_report_*``; LANE_TEST to BACKOFF: ``link_disable``, ``link_sb_upset`` and
       ``top_train_fail_lane_*`` and ``top_train_fail_messages_s4`` (both dies); LANE_TEST to FAILED:
       ``top_train_fail_lane_*`` and ``top_train_fail_messages_s4`` (both dies); LANE_TEST to HELLO:
       ``top_train_fail_lane_*`` and ``top_train_fail_messages_s4`` (die 0); LANE_REPORT to HELLO:
       ``top_train_fail_messages_s4`` and ``top_train_fail_report_*`` (both dies); DESKEW to BACKOFF and to FAILED:
       ``top_train_fail_messages_s4`` and ``top_train_fail_report_*`` (both dies); LINK_UP to BACKOFF and to FAILED:
       ``top_train_fail_link_up_*`` (both dies); ACTIVE to HELLO: the link testbench, the retrain, loss and reset
       tests and ``top_train_fail_lane_*``, ``top_train_fail_link_up_*`` and ``top_train_fail_report_*``
   * - a step failure at each attempt number from 1 to 8
     - ``ptd_link_fsm_chk``, ``c_fail_attempt_*``
     - every attempt in ``link_disable`` and ``link_fail``, and at the top level in ``top_loss_traffic_*``,
       ``top_repair_second_*`` and ``top_train_fail_lane_*``, ``top_train_fail_link_up_*`` and
       ``top_train_fail_report_*``, both dies; attempt 1: ``link_disable``, ``link_fail``, ``link_watchdog``,
       ``top_loss_traffic_*``, ``top_repair_second_*``, ``top_train_fail_lane_*``, ``top_train_fail_link_up_*``,
       ``top_train_fail_messages_s4``, ``top_train_fail_report_*`` and ``top_watchdog_report_*``; attempt 2:
       ``link_disable``, ``link_fail``, ``link_sb_upset``, ``top_loss_traffic_*``, ``top_repair_second_*``,
       ``top_train_fail_lane_*``, ``top_train_fail_link_up_*``, ``top_train_fail_messages_s4`` and
       ``top_train_fail_report_*``
   * - the watchdog firing during a retrain: a step timing out while the session is held, for every step
     - ``ptd_link_fsm_chk``, ``c_retrain_fail_*``
     - HELLO: ``link_disable``, ``link_watchdog``; LANE_TEST: ``top_train_fail_lane_*`` and
       ``top_train_fail_messages_s4``; LANE_REPORT: ``link_disable``, ``link_fail``, ``top_loss_traffic_*``,
       ``top_repair_second_*``; DESKEW: ``top_train_fail_messages_s4`` and ``top_train_fail_report_*``; LINK_UP:
       ``top_train_fail_link_up_*``; at the top level on both dies
   * - a retrain by each cause (acknowledge watchdog, receive watchdog, control bit, replay loss), and a retrain
       requested while the acknowledge watchdog counts
     - ``ptd_link_fsm_chk``, ``c_restart_*``, ``c_retrain_watchdog_counting``
     - watchdog (``c_restart_watchdog_ack`` and ``c_restart_watchdog_rx`` count the same event, see the known
       issues): ``link_disable``, ``link_watchdog``, ``top_idle_stuck_*``, ``top_loss_traffic_*``,
       ``top_repair_second_*``, ``top_stuck_traffic_*``, ``top_train_fail_messages_s4``, ``top_train_fail_report_*``
       and ``top_watchdog_retrain_*``; control bit: ``link_disable``, ``link_fail``, ``link_sb_upset``,
       ``link_sb_voted``, ``link_tmr``, ``link_watchdog``, ``top_stuck_traffic_*``, ``top_tmr_*``,
       ``top_tmr_window_*``, ``top_train_fail_lane_*``, ``top_train_fail_link_up_*``,
       ``top_train_fail_messages_s4``, ``top_train_fail_report_*``, ``top_watchdog_report_*`` and
       ``top_watchdog_retrain_*``; replay loss: ``link_watchdog``, ``top_ecc_ingress_*``, ``top_ecc_manager_ms``,
       ``top_ecc_mm_receive_ms``, ``top_replay_double_*`` and ``top_stall_losses_*``; a retrain requested while the
       watchdog counts: ``top_tmr_*``, ``top_tmr_window_ms``, ``top_train_fail_lane_*``,
       ``top_train_fail_link_up_*``, ``top_train_fail_messages_s4``, ``top_train_fail_report_s4``,
       ``top_watchdog_report_*`` and ``top_watchdog_retrain_*``
   * - each loss cause: the enable bit, a peer HELLO without a session (peer reset), a peer LOSS, a local loss and
       FAILED, and each local source (uncorrectable replay, memory-mapped receive word, segment header, stream
       ingress word, subordinate and manager bridge words)
     - ``ptd_link_fsm_chk``, ``c_cut_*``; ``c_loss_*`` in ``ptd_retry_tx_chk``, ``ptd_rx_vc_buffer_chk``,
       ``ptd_flit_unpacker_chk``, ``ptd_axis_tx_chk``, ``ptd_axi_sub_chk``, ``ptd_axi_mgr_chk``
     - enable bit: ``link_disable``, ``link_watchdog``; peer reset: ``link_disable``, ``link_reset``,
       ``link_watchdog``, ``top_reset_die_*``, ``top_reset_traffic0_*``, ``top_reset_traffic1_*``,
       ``top_stall_losses_*``, ``top_train_fail_lane_*``, ``top_train_fail_report_*`` and ``top_watchdog_retrain_*``
       (``top_reset_traffic0_*`` on die 1 and ``top_reset_traffic1_*`` on die 0); peer LOSS and local loss:
       ``link_watchdog``, ``top_ecc_ingress_*``, ``top_ecc_manager_ms``, ``top_ecc_mm_receive_ms``,
       ``top_replay_double_*``, ``top_stall_losses_*``; FAILED: ``link_disable``, ``link_fail``,
       ``top_loss_traffic_*``, ``top_repair_second_*``, ``top_train_fail_lane_*``, ``top_train_fail_link_up_*`` and
       ``top_train_fail_report_*``; uncorrectable replay: ``retry_ecc``, ``retry_new_double``, ``retry_scrub``,
       ``top_replay_double_*``, ``top_stall_losses_*``; receive word: ``flit_buffer``, ``top_ecc_mm_receive_ms``
       (channel 1 of die 0, channel 0 of die 1); segment header: ``flit_payload_upset`` only; ingress word:
       ``stream``, ``top_ecc_ingress_*`` (one stream of each die); subordinate word: ``axi_sub_payload`` only;
       manager word: ``axi_mgr_ecc``, ``top_ecc_manager_ms`` (die 1)
   * - one lane repaired, a second lane failing while one is repaired, and a third leaving the link failed
     - ``ptd_link_fsm_chk``, ``c_repair_one_lane``, ``c_repair_second_lane``, ``c_repair_third_lane_failed``
     - one lane: ``link_train``, ``top_idle_stuck_*``, ``top_repair1_*``, ``top_repair_second_s4``,
       ``top_stuck_traffic_*``, ``top_watchdog_report_*`` and ``top_watchdog_retrain_*``; second lane:
       ``top_repair_second_s4`` only; third lane: ``top_repair_second_*``; both dies
   * - a NAK for every sequence number modulo 32
     - ``ptd_retry_tx_chk``, ``c_nak_slot_*``
     - every slot in ``retry_errors``, ``retry_payload_upset`` and ``retry_stress``, and at the top level on both
       dies in ``top_bit_errors_*``, ``top_nak_wrap_*``, ``top_replay_upset_*`` and other fault tests
   * - a NAK at the sequence wrap (NAK of flit 255, so the replay starts at 0) and a NAK with the window across the
       wrap
     - ``ptd_retry_tx_chk``, ``c_nak_wrap``, ``c_nak_across_wrap``
     - ``c_nak_wrap``: ``retry_wrap`` and ``top_nak_wrap_*`` (both dies); ``c_nak_across_wrap``: ``retry_errors``,
       ``retry_payload_upset``, ``retry_stress``, ``retry_wrap``, ``top_bit_errors_*``, ``top_nak_wrap_*`` and other
       fault tests, both dies
   * - a NAK during a replay, and in each replay beat read
     - ``ptd_retry_tx_chk``, ``c_nak_during_replay``, ``c_nak_replay_beat_*``
     - a NAK during a replay: ``retry_errors``, ``retry_midreplay``, ``retry_payload_upset``, ``retry_resume``,
       ``retry_stress``, and at the top level ``top_bit_errors_ms`` (die 1), ``top_nak_wrap_*`` (both dies),
       ``top_repair_second_*`` (die 0), ``top_stuck_traffic_*`` (die 1), ``top_tmr_ms`` (die 0), ``top_tmr_s4`` (die
       1), ``top_tmr_window_*`` (die 1), ``top_train_fail_lane_*`` (die 1), ``top_train_fail_link_up_ms`` (both
       dies), ``top_train_fail_link_up_s4`` (die 1), ``top_train_fail_messages_s4`` (die 0),
       ``top_watchdog_report_s4`` (both dies), ``top_watchdog_report_ms`` (die 1) and ``top_watchdog_retrain_*``
       (both dies); beat 0: ``retry_errors``, ``retry_stress`` and ``top_nak_wrap_s4`` (die 0); beat 1:
       ``retry_errors``, ``retry_midreplay``, ``retry_payload_upset``, ``retry_resume``, ``retry_stress`` and
       ``top_bit_errors_ms`` (die 1), ``top_nak_wrap_ms`` (both dies) and ``top_watchdog_retrain_ms`` (die 0); beat
       2: ``top_nak_wrap_s4`` (die 1); beat 3: ``top_watchdog_retrain_s4`` (die 0)
   * - a full replay window, and a replay timeout with a full window
     - ``ptd_retry_tx_chk``, ``c_window_full``, ``c_replay_timeout_full``
     - ``c_window_full``: ``retry_errors``, ``retry_midreplay``, ``retry_payload_upset``, ``retry_scrub`` and the
       top-level tests with losses or NAKs under traffic, both dies; ``c_replay_timeout_full``: ``retry_scrub`` and
       ``top_loss_traffic_*`` (die 1), ``top_repair_second_*`` (die 1), ``top_stuck_traffic_*`` (both dies),
       ``top_train_fail_messages_s4`` (die 0), ``top_train_fail_report_ms`` (die 0), ``top_train_fail_report_s4``
       (die 1) and ``top_watchdog_retrain_*`` (both dies)
   * - a replay that skips acknowledged flits without an IDLE flit first, and a cut while the lanes are stopped
     - ``ptd_retry_tx_chk``, ``c_replay_skip``, ``c_cut_stopped``
     - ``retry_ack_replay`` and ``retry_cut_stopped`` in simulation; not yet counted by ``make coverage`` (known
       issue)
   * - a single and a double upset in the very word being replayed
     - ``ptd_retry_tx_chk``, ``c_replay_single``, ``c_replay_double``
     - ``c_replay_single``: ``retry_ecc``, ``retry_payload_upset``, ``top_replay_upset_*`` (both dies);
       ``c_replay_double``: ``retry_ecc``, ``retry_scrub``, ``top_replay_double_*`` (both dies),
       ``top_stall_losses_*`` (die 1)
   * - a single and a double error found by the scrubber in each bank, and a scrubber write-back dropped for a newer
       write of its row
     - ``ptd_scrubber_chk``, ``c_scrub_single_bank*``, ``c_scrub_double_bank*``, ``c_writeback_dropped``
     - single errors in every bank: ``retry_scrub``, ``retry_scrub_race``, ``retry_scrub_starve``, ``retry_upset``,
       ``retry_payload_upset`` and ``top_replay_upset_*`` (both dies); double errors: bank 0 ``retry_new_double``,
       bank 1 ``retry_new_double``, ``retry_scrub``, ``retry_scrub_race``, ``top_replay_double_s4``,
       ``top_replay_upset_s4``, ``top_stall_losses_ms``, bank 2 ``top_replay_upset_*`` only, bank 3
       ``retry_scrub_race``, ``top_replay_double_*``, ``top_stall_losses_s4``; write-back dropped:
       ``retry_payload_upset``, ``retry_scrub_race``, ``retry_upset``, ``top_replay_upset_*`` (both dies)
   * - credits exhausted on every channel while data waits, and a segment of every length from 1 to 8 beats
     - ``ptd_tx_arbiter_chk``, ``c_credits_exhausted_vc*``, ``c_segment_beats_*``
     - ``flit``, ``flit_arbiter``, ``flit_payload_upset``, ``flit_seed11``, ``flit_upset``; at the top level every
       length in every test but ``top_short_*`` (1 to 3 beats), and credits exhausted on both dies in the fault
       tests under traffic (``top_loss_traffic_*``, ``top_replay_double_*``, ``top_reset_traffic*``, ``top_ecc_*``
       and others), on channel 1 of MS only in ``top_ecc_manager_ms`` (die 1)
   * - every AXI4 burst type with lengths 1, 2, 16 and 256 (FIXED up to 16, WRAP 2 and 16), for writes and reads,
       narrow transfers and partial strobes
     - ``ptd_axi_sub_chk``, ``c_sub_write_*``, ``c_sub_read_*``, ``c_sub_narrow_*``, ``c_sub_partial_strobe``
     - every point in ``axi_bridges``, ``axi_mgr_ecc`` and ``top_axi_ms``; the other ``axi_*`` unit tests and the MS
       fault tests under traffic (``top_loss_traffic_ms``, ``top_ecc_*_ms``, ``top_replay_*_ms`` and others) hit all
       but some of the 16-beat and the 256-beat bursts, on both dies; 256-beat bursts also in ``axi_sub_payload``
       (reads), ``axi_sub_upset`` (reads) and ``top_axi_rate_256_ms`` (both dies)
   * - 32 outstanding reads and 32 outstanding writes, a request behind an outstanding one of the same ID, and a cut
       with reads, writes and write data outstanding
     - ``ptd_axi_sub_chk``, ``c_sub_reads_32``, ``c_sub_writes_32``, ``c_sub_*_same_id``, ``c_sub_cut_outstanding``
     - ``axi_bridges``, ``axi_mgr_ecc``, ``axi_sub_payload``, and the other ``axi_*`` unit tests but for some
       points, and the MS top-level tests with AXI4 traffic on both dies; the cut in ``axi_bridges``,
       ``axi_bridges_slow``, ``axi_mgr_ecc``, ``axi_mgr_upset``, ``axi_sub_payload``, ``axi_sub_upset`` and the MS
       loss tests ``top_loss_traffic_ms``, ``top_replay_double_ms``, ``top_ecc_ingress_ms``, ``top_ecc_manager_ms``,
       ``top_ecc_mm_receive_ms``, ``top_reset_traffic0_ms`` (die 1), ``top_reset_traffic1_ms`` (die 0),
       ``top_repair_second_ms`` and ``top_stall_losses_ms``
   * - stream packets below 64 bytes, at 64, between and at 4,096 bytes
     - ``ptd_axis_tx_chk``, ``c_packet_*``
     - below 64 bytes: ``stream`` and ``top_short_*``, every stream of both dies; at 64 bytes: ``stream``,
       ``top_short_*`` (every stream of both dies), ``top_goodput_s4`` (die 0, stream 1) and ``top_goodput_one_ms``
       (die 0, stream 0); between: ``stream`` and every top-level test with stream traffic, every stream of both
       dies; at 4,096 bytes: ``stream`` and one packet each in ``top_bit_errors_s4`` (die 1, stream 0),
       ``top_credit_pair_ms`` (die 0, stream 1), ``top_goodput_one_ms`` (die 1, stream 0), ``top_stream_all_ms``
       (die 1, stream 1) and ``top_train_fail_report_s4`` (die 0, stream 0)
   * - backpressure on every fabric port: stream input and output, the five channels of the subordinate and of the
       manager port
     - ``ptd_axis_tx_chk``, ``ptd_axis_rx_chk``, ``ptd_axi_sub_chk``, ``ptd_axi_mgr_chk``, ``c_*_backpressure``
     - the AXI4 channels in every ``axi_*`` unit test and most MS top-level tests with AXI4 traffic, both dies;
       stream input in ``stream`` and every top-level test with stream traffic, every stream of both dies; stream
       output in ``stream``, ``top_stream_*_bp_*``, ``top_credit_pair_*`` and the fault tests, every stream of both
       dies
   * - a stream receive buffer full at a cut, and a cut with the stream receive buffer empty
     - ``ptd_rx_vc_buffer_chk``, ``c_stream_full_at_cut``, ``c_stream_cut_empty``
     - full at a cut: ``flit``, ``flit_seed11``, ``flit_upset``, and ``top_stall_losses_*`` on die 0 only (channel 2
       of MS, channel 0 of S4); empty at a cut: ``flit``, ``flit_buffer``, ``flit_payload_upset``, ``flit_seed11``,
       ``flit_upset`` and the top-level loss and reset tests on every channel of both dies
   * - a reset of die 0 and of die 1 under traffic, with a transfer offered at the first clock edge after it
     - ``tb_reset_check`` (testbench), ``c_reset_traffic_access_die0``, ``c_reset_traffic_access_die1``
     - die 0: ``top_reset_traffic0_*``, ``top_train_fail_lane_s4``, ``top_train_fail_report_ms`` and
       ``top_watchdog_retrain_s4``; die 1: ``top_reset_die_*``, ``top_reset_traffic1_*``, ``top_stall_losses_*``,
       ``top_train_fail_lane_*``, ``top_train_fail_report_s4`` and ``top_watchdog_retrain_ms``
   * - a segment header in each of the 15 payload positions of a flit, and padding in each position
     - ``ptd_flit_unpacker_chk``, ``c_header_pos_*``, ``c_padding_pos_*``
     - every header position in ``flit``, ``flit_seed11``, ``flit_upset``, ``flit_payload_upset`` and every
       top-level test, both dies; padding in positions 1 to 14 on both dies, in ``flit_payload_upset`` and, for
       positions 10 to 14, in nearly every top-level test, for positions 1 to 4 only in tests whose segments end
       early in a flit (such as ``top_short_ms``, ``top_stream_all_bp_*``, ``top_goodput_s4`` and
       ``top_repair2_ms``); no hit of ``c_padding_pos_0`` (see below)
   * - a flag qword after each beat of a segment (beats 1 to 8), for W and for R
     - ``ptd_flit_unpacker_chk``, ``c_flag_write_beat_*``, ``c_flag_read_beat_*``
     - W after beats 1 to 8 and R after beats 1 to 6: ``flit``, ``flit_seed11``, ``flit_upset``,
       ``flit_payload_upset`` and the MS top-level tests with AXI4 traffic, both dies; R after beat 7: the same unit
       tests and ``top_axi_ms`` (both dies), ``top_axi_rate_ms`` (die 0), ``top_ecc_ingress_ms`` (die 0),
       ``top_ecc_manager_ms`` (both dies), ``top_ecc_mm_receive_ms`` (both dies), ``top_idle_stuck_ms`` (die 1),
       ``top_loss_traffic_ms`` (both dies), ``top_nak_wrap_ms`` (die 1), ``top_payload_sides_ms`` (die 1),
       ``top_payload_upset_ms`` (die 1), ``top_repair2_ms`` (die 1), ``top_repair_second_ms`` (die 0),
       ``top_replay_double_ms`` (die 0), ``top_replay_upset_ms`` (both dies), ``top_stall_losses_ms`` (die 1),
       ``top_tmr_ms`` (die 1), ``top_tmr_window_ms`` (die 0), ``top_train_ms`` (die 1), ``top_train_fail_lane_ms``
       (die 0), ``top_train_fail_link_up_ms`` (both dies), ``top_train_fail_report_ms`` (die 0), ``top_upset_ms``
       (die 1), ``top_watchdog_report_ms`` (die 1) and ``top_watchdog_retrain_ms`` (die 0); R after beat 8: the same
       unit tests and ``top_axi_ms`` (both dies), ``top_ecc_mm_receive_ms`` (die 0), ``top_idle_stuck_ms`` (die 1),
       ``top_loss_traffic_ms`` (die 0), ``top_payload_upset_ms`` (die 1), ``top_repair2_ms`` (die 1),
       ``top_replay_double_ms`` (die 0), ``top_replay_upset_ms`` (die 1), ``top_stall_losses_ms`` (die 1),
       ``top_tmr_window_ms`` (die 0), ``top_train_fail_lane_ms`` (die 0), ``top_watchdog_report_ms`` (die 1) and
       ``top_watchdog_retrain_ms`` (die 0)
   * - a single and a double error found during a replay, in each of the four banks
     - ``ptd_retry_tx_chk``, ``c_replay_single_bank*``, ``c_replay_double_bank*``
     - single errors: bank 0 ``retry_payload_upset``, ``top_replay_upset_*`` (both dies); bank 1 ``retry_ecc`` and
       ``retry_payload_upset`` only; bank 2 ``retry_payload_upset``, ``top_replay_upset_*`` (die 0); bank 3
       ``retry_payload_upset``, ``top_replay_upset_*`` (both dies); double errors: bank 1 ``retry_ecc``,
       ``retry_scrub``, ``top_replay_double_s4`` (die 1), ``top_stall_losses_ms`` (die 1); bank 3
       ``top_replay_double_*`` (both dies), ``top_stall_losses_s4`` (die 1); banks 0 and 2 no hit (see below)

The payload positions are counted at the unpacker's decode stage. Position 4b + q is qword q of beat b of the
flit, and the last qword of beat 3 holds the flit header. A padding qword is a zero qword where a segment header
is expected, and an uncorrectable header is not counted as padding. A W flag qword belongs to a write segment on
channel 0 and an R flag qword to a read segment on channel 1, and its beat is counted from the segment header.
Qword q of a beat of replay slot s lies in bank (q + s) mod 4, and the unused qword of beat 3 is not counted. A cut
with no open packet is counted as a cut with the stream receive buffer empty. Covergroups are not used, because
Verilator 5.052 samples the signals of the first instance of a module in the covergroups of all its instances.

.. list-table:: Cover points without a hit
   :header-rows: 1
   :widths: 40 60

   * - cover point
     - reason
   * - ``ptd_flit_unpacker_chk.c_padding_pos_0``
     - A DATA flit starts only when the packer holds payload (assertion ``flit_start_available`` of the packer's
       checker), so the first payload qword of a flit is a segment header or data and never padding. Judged
       from the code.
   * - ``ptd_retry_tx_chk.c_replay_double_bank0``
     - The unit tests ``retry_ecc`` and ``retry_scrub`` put their double error into a fixed word, which lies in
       bank 1. ``top_replay_double_*`` and ``top_stall_losses_*`` put one double error per direction into a
       qword of the first replayed flit drawn at random, and the draws of this run fell in banks 1 and 3.
   * - ``ptd_retry_tx_chk.c_replay_double_bank2``
     - As for bank 0: the fixed words of the unit tests lie in bank 1, and the random draws of the top-level
       tests fell in banks 1 and 3.

The test ``top_replay_banks_*``, added after that run, aims a single and a double upset at a replayed word of
each bank on both dies. Run alone with coverage on the final design (``make coverage-run``), it hit each of the
sixteen points ``c_replay_single_bank*`` and ``c_replay_double_bank*`` once on each die of both builds.

Not yet covered
---------------

- Upsets at the top level are single upsets of voted registers and single-bit errors in stored words and in
  payload code registers. Double errors and transients in the next-state cores of the link state machine are
  injected only in the unit tests, and other plain flops are not upset at the top level.
- One test per build runs on the synthesized netlist, and none on the routed netlist. No test runs a netlist
  with timing.
- Double errors in the AXI4 subordinate bridge's arrays are injected only in its unit tests, and a double error in
  a buffer word is injected at most twice per test.
- A double upset is injected only into the first replayed flit, and single upsets only into one word per replay.
- The RAM upsets use the RAM model of the simulation build, so the macro build is not upset.
- A die reset is tested once per die and test, at a random point of the traffic, but not during a training or
  while the other die is failed.
- The sideband transient tests pulse ``voted_n`` only. A sideband message lost to a bit error on the wire during
  a retrain under traffic is not tested at the top level, and neither is a pulse on a LOSS message or in the
  first training after reset.
- The sideband transient and RETRAIN cause tests have run only in the simulator of record.
- Only the subordinate port and the stream inputs are checked while the link is failed. The manager port of a
  failed die is not driven by far requests, which cannot arrive.
