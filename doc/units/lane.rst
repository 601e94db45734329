Lane adapter
============

The lane adapter sits between the retry unit and the PHY. Its transmitter
``ptd_lane_tx`` turns one 256-bit beat per cycle into sixteen 16-bit lane words
and places them on 16 of the 18 physical lanes. Its receiver ``ptd_lane_rx``
finds the word boundary on every physical lane, tests the lanes during
training, removes the lane-to-lane skew and rebuilds the beats. The link state
machine selects the mode of each side and the lane masks. Both sides run on
``clk`` and every control flop is reset by ``rst_n``.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``ptd_lane_tx``
     - 1
     - transmit modes, lead and marker, transmit remap, output registers
   * - ``ptd_prbs``
     - 18 in the transmitter
     - PRBS-15 generator, 16 bits per step
   * - ``ptd_scrambler``
     - 16 in each direction
     - 23-bit scrambler, 16 bits per step
   * - ``ptd_lane_rx``
     - 1
     - mode decode, valid pipeline, good mask, receive remap, beat output
   * - ``ptd_lane_align``
     - 18
     - input register, 32-bit window, 16 comparators, lock
   * - ``ptd_lane_test``
     - 18
     - lane test sequence of one physical lane
   * - ``ptd_prbs_check``
     - 18
     - self-synchronising PRBS-15 checker with error count and lock
   * - ``ptd_lane_deskew``
     - 16
     - marker detection and an 8-word deskew FIFO of one logical lane

Ports
-----

.. list-table:: ``ptd_lane_tx`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``fsm_lt_mode``
     - in
     - requested mode (``lane_tx_mode_e``)
   * - ``fsm_lt_lane_mask``
     - in
     - 18-bit good mask of the far receiver, at least 16 bits set in LINK
   * - ``lt_fsm_mode``
     - out
     - mode in force
   * - ``rt_lt_beat``, ``rt_lt_last``
     - in
     - beat offered by the retry transmitter, and the last beat of its flit
   * - ``lt_rt_ready``
     - out
     - the offered beat is taken in this cycle
   * - ``phy_tx_data``, ``phy_tx_valid``
     - out
     - lane words, registered
   * - ``lt_reg_mismatch``
     - out
     - one copy of a voted register differs from the vote

.. list-table:: ``ptd_lane_rx`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``phy_rx_data``, ``phy_rx_valid``
     - in
     - lane words, one on every lane in a cycle with valid high
   * - ``fsm_lr_mode``
     - in
     - receive mode (``lane_rx_mode_e``)
   * - ``fsm_lr_lane_mask``
     - in
     - 18-bit lane mask, the same as the far transmitter uses
   * - ``lr_fsm_test_done``
     - out
     - the lane test has finished on every lane
   * - ``lr_fsm_good_mask``
     - out
     - lanes that passed the test, valid with ``lr_fsm_test_done``
   * - ``lr_fsm_deskew_done``
     - out
     - every logical lane has seen its marker
   * - ``lr_rr_beat``, ``lr_rr_valid``
     - out
     - received beat, descrambled
   * - ``lr_rr_beat_idx``
     - out
     - position of the beat in its flit, 0 for the first beat after the marker
   * - ``lr_reg_mismatch``
     - out
     - one copy of a voted register differs from the vote

``ptd_lane_rx`` has one parameter, ``TEST_LIMIT_WORDS`` (default 1024), which
bounds the lane test as described below.

Transmitter
-----------

The mode in force is held in a register and reported on ``lt_fsm_mode``. A
change of ``fsm_lt_mode`` is taken at the next clock edge, with one exception.
Once the first beat of a LINK stream has been taken, the transmitter leaves
LINK only at the clock edge that ends a cycle in which ``rt_lt_last`` and
``lt_rt_ready`` were both high, so a flit is never cut. Until the first beat is
taken no flit is open, and a change away from LINK is taken at once. Every
entry into LINK restarts the lead count.

.. list-table:: Transmit modes
   :header-rows: 1

   * - Mode
     - ``phy_tx_valid``
     - Mapped lanes
     - Unmapped lanes
   * - OFF
     - 0
     - zero
     - zero
   * - ALIGN
     - 1
     - ``ALIGN_WORD``
     - ``ALIGN_WORD``
   * - PRBS
     - 1
     - PRBS
     - PRBS
   * - LINK
     - 1
     - 32 ``ALIGN_WORD``, one ``MARKER_WORD``, then scrambled beats
     - PRBS

In LINK the transmitter sends ``DESKEW_LEAD_WORDS`` (32) align words on every
mapped lane, then the marker, and then raises ``lt_rt_ready`` in every cycle.
The beat on ``rt_lt_beat`` is taken in each of those cycles and appears on the
lanes one cycle later. Mapped and unmapped refer to the PRBS mode too, where
every lane is unmapped.

Every physical lane p has its own generator seeded with ``prbs_seed(p)``. The
generator is reloaded with its seed in OFF and ALIGN and advances by one word
in every cycle in which its lane sends PRBS. The far checker synchronises itself
to the received bits, so the seed only fixes the sequence for simulation.

Logical lane i carries beat bits ``[16i+15:16i]``. It is scrambled with the
23-bit scrambler of lane i, loaded with ``scramble_seed(i)`` until the first
beat and advanced on every beat taken. The scrambled word is placed on the
i-th set bit of ``fsm_lt_lane_mask``, which is physical lane i, i+1 or i+2.
The remap is computed from the mask into a register of one-hot selects, one
per physical lane, so the mask must be set no later than the mode. It must not
change while the mode in force is LINK.

Receiver
--------

Valid pipeline
~~~~~~~~~~~~~~

A cycle with ``phy_rx_valid`` low carries no word on any lane. Every stage of
the receiver carries the valid bit with its data, and every state element
(aligner window, lock count, PRBS history, error count, marker search, FIFO
write, scrambler) advances only on a valid word. The FIFO read and everything
after it follow the FIFO contents, as described under deskew.

.. list-table:: Receive pipeline
   :header-rows: 1

   * - Stage
     - Register
     - Logic ahead of the register
   * - s1
     - input word, per physical lane
     - none
   * - s2
     - aligned word, per physical lane
     - 32-bit window and 16:1 word select
   * - s3
     - logical lane word
     - 3:1 remap select
   * - FIFO
     - deskew FIFO entry
     - marker detection
   * - out
     - ``lr_rr_beat``
     - FIFO read, descrambler XOR

Word alignment
~~~~~~~~~~~~~~

Each physical lane keeps its current and previous valid words as a 32-bit
window ``{r[n], r[n-1]}``. Sixteen comparators check
``({r[n], r[n-1]} >> o)[15:0]`` against ``ALIGN_WORD`` for o = 0..15. The aligner
counts valid words that match at the same offset. A word with no match clears
the count, and a match at another offset restarts it at one. After
``ALIGN_LOCK_WORDS`` (8) consecutive matches at one offset the lane is locked
and the offset is frozen.

The aligner searches only while it is not locked and the mode is ALIGN or TEST.
It keeps its lock in TEST and LINK. The lock and the count are cleared while
the mode is OFF and in the first cycle of ALIGN after any other mode. A lane
that is still unlocked in LINK stays unlocked. The aligned word is
``window >> offset`` and is registered in every valid cycle, so a lane word
leaves the aligner when the received word that holds its last bit arrives. At a
slip of zero the offset is 0 and the word leaves one valid word later.

Lane test
~~~~~~~~~

In TEST every physical lane runs its own test.

1. The lane waits until it is locked and a word other than ``ALIGN_WORD``
   arrives. That word is loaded into the checker history and is not checked.
2. The next ``PRBS_WINDOW_WORDS`` (512) valid words are checked.
3. If one of the first 8 checked words is ``ALIGN_WORD``, the start was a bit
   error in the align stream. The lane clears its count and returns to step 1.
4. After the last word the lane has finished.

The checker predicts every received bit from the 15 bits before it,
``x[n] = x[n-15] ^ x[n-14]``, using the last 15 bits of the previous word as
history. A checked word is in error if any of its 16 bits is mispredicted, or if
it is all zeros or all ones. An all-zero word satisfies the prediction but is the
lock-up state of the LFSR, and neither word occurs in the PRBS-15 sequence,
because its longest runs are 14 zeros and 15 ones. This makes a lane stuck at 0
or 1 fail. The checker is locked after 8 consecutive error-free checked words
and loses lock on an error.

A lane passes when it has finished, is still aligned, has counted at most
``PRBS_ERR_MAX`` (8) erroneous words and has been locked at least once. The test
bound counts valid words from the first cycle of TEST. A lane can start its
window only while fewer than ``TEST_LIMIT_WORDS - PRBS_WINDOW_WORDS`` (512) valid
words have arrived. A lane that has not started by then can no longer finish and
fails, so every lane has finished or failed within ``TEST_LIMIT_WORDS`` (1024)
valid words. Without valid words the test does not advance, and the step
timeout of the link state machine ends it. ``lr_fsm_test_done`` rises one cycle after the last lane finishes.
``lr_fsm_good_mask`` holds the pass bits from that cycle on. Leaving TEST drops
``lr_fsm_test_done`` and stops every lane test. The mask itself is held until
the next TEST, so the link state machine can read it after it has changed the
mode.

Remap and deskew
~~~~~~~~~~~~~~~~

In LINK, logical lane i takes the aligned word of the i-th set bit of
``fsm_lr_lane_mask``. The remap uses a registered one-hot select per logical
lane, computed from the mask in every cycle. The mask must not change in LINK.

Each logical lane has its own deskew block. A marker is accepted when
``MARKER_WORD`` arrives on the lane directly after ``ALIGN_WORD`` and the lane
has no marker yet. From the next valid word on, every valid word of the lane is
written into its FIFO of ``DESKEW_DEPTH`` (8) words. All 16 FIFOs are read
together in every cycle in which each of them holds a word. Because writes to
the lanes that have their marker happen in the same cycles, the lane whose
marker came last holds one word when reading starts and the others hold one
more word per word of skew. Three words of skew fill at most four entries. A
skew of up to seven words fits. A write to a full FIFO is dropped and marks the
lane as overflowed, which happens when a lane fails after the lane test and its
marker never arrives, or when the skew is beyond the FIFO. While any lane is
marked, the FIFOs are not read and the deskew does not complete, so the DESKEW
step times out and the next attempt tests the lanes again.

``lr_fsm_deskew_done`` rises in the cycle after every logical lane has its
marker, if no lane is marked as overflowed, and stays high until the mode
leaves LINK. Leaving LINK empties the
FIFOs, clears the markers and reloads the descramblers.

Descrambler and beat output
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The descrambler of logical lane i is loaded with ``scramble_seed(i)`` until
the first FIFO read and advances on every read. The beat is the XOR of the 16
FIFO heads with the 16 keystream words and is registered into ``lr_rr_beat``,
with ``lr_rr_valid`` high for one cycle per beat. ``lr_rr_beat_idx`` is 0 for
the first beat after the marker and counts 0, 1, 2, 3 with every beat.

Latency
~~~~~~~

With ``phy_rx_valid`` high in every cycle, a beat appears on ``lr_rr_beat``
five cycles after the cycle in which the last bit of its lane word was on
``phy_rx_data`` on the lane whose marker came last. At a slip of zero this is
the cycle of the following word. Words of the other lanes wait in their FIFOs
for as many words as their skew. Each cycle without a valid word delays the
stages ahead of the FIFO by one cycle.

Every stage holds at most a 16:1 word select, a 3:1 select or one XOR level
between registers, behind the voter where the register is voted.

Upset protection
----------------

All control state of the lane adapter is held in ``ptd_tmr_reg`` instances.
Each has three copies and a voter, and every copy loads the voted value in
every cycle, so an upset in one copy is outvoted at once and repaired at the
next clock edge. The voted registers sit in the lane-level modules, one set per
lane. The mismatch flags of all voted registers of a side are ORed into
``lt_reg_mismatch`` or ``lr_reg_mismatch``, which is high in the cycle between
an upset and the repair and is counted by the register file.

.. list-table:: Voted registers of ``ptd_lane_tx``
   :header-rows: 1

   * - Instance
     - Bits
     - Contents
   * - ``u_state``
     - 9
     - mode in force (2), lead count (6), ``phy_tx_valid``
   * - ``u_map``
     - 72
     - one-hot source select (54) and used flag (18) of every physical lane
   * - ``g_prbs[p].u_prbs.u_state``
     - 15, 18 times
     - PRBS-15 generator state
   * - ``g_scramble[i].u_scrambler.u_state``
     - 23, 16 times
     - scrambler state

.. list-table:: Voted registers of ``ptd_lane_rx``
   :header-rows: 1

   * - Instance
     - Bits
     - Contents
   * - ``u_state``
     - 12
     - previous mode (2), valid bits of s1 to s3, read started, deskew done,
       ``lr_rr_valid``, ``lr_rr_beat_idx`` (2), next beat index (2)
   * - ``u_test``
     - 30
     - lane test word count (11), test done, good mask (18)
   * - ``u_map``
     - 48
     - one-hot source select of every logical lane
   * - ``g_align[p].u_align.u_state``
     - 9, 18 times
     - offset (4), match run (4), locked
   * - ``g_test[p].u_test.u_state``
     - 12, 18 times
     - test step (2), window word count (9), checker lock seen
   * - ``g_test[p].u_test.u_check.u_history``
     - 15, 18 times
     - last 15 received bits of the PRBS checker
   * - ``g_test[p].u_test.u_check.u_count``
     - 14, 18 times
     - lock run (4), error count (10)
   * - ``g_deskew[i].u_deskew.u_state``
     - 12, 16 times
     - previous word was ``ALIGN_WORD``, marker seen, write and read pointers
       (3 each), fill count (4)
   * - ``g_descramble[i].u_scrambler.u_state``
     - 23, 16 times
     - descrambler state

The deskew block keeps one bit that says whether the previous valid word was
``ALIGN_WORD`` in place of the whole previous word, which the marker detection
needs and nothing else.

The lane words stay in plain flops, because they are covered by the flit CRC.
An upset in one of them fails the CRC of its flit, which is then replayed.
During training the same upset looks like a bit error on one lane, which the
aligner and the lane test already tolerate. The lane words have no reset, so a
transient on ``voted_n`` leaves a lane test or a flit alone. ``phy_data_q``
drives the pins and loads in every cycle, so ``phy_tx_data`` is zero from the
first clock edge in reset. The alignment window (``word_s1_q`` and
``word_prev_q``) is unknown until it has been loaded, so a flag in the voted
alignment state (``primed``) holds off every match until the first valid window
word.

.. list-table:: Plain flops
   :header-rows: 1

   * - Module
     - Flops
     - Bits
   * - ``ptd_lane_tx``
     - ``phy_data_q``, the lane words on ``phy_tx_data``
     - 288
   * - ``ptd_lane_align``
     - ``word_s1_q``, ``word_prev_q`` and ``al_word_q``
     - 48, 18 times
   * - ``ptd_lane_rx``
     - ``lg_word_s3_q``, logical lane words
     - 256
   * - ``ptd_lane_deskew``
     - ``mem_q``, eight FIFO words
     - 128, 16 times
   * - ``ptd_lane_rx``
     - ``beat_q``, the beat on ``lr_rr_beat``
     - 256

.. list-table:: Flop count
   :header-rows: 1

   * - Module
     - Voted bits
     - Plain flops
     - Flops
     - Flops before voting
   * - ``ptd_lane_tx``
     - 719
     - 288
     - 2,445
     - 1,007
   * - ``ptd_lane_rx``
     - 1,550
     - 3,424
     - 8,074
     - 5,214

The counts are taken from the RTL after elaboration, with each voted bit
counted three times.

Upset paths
~~~~~~~~~~~

The upset test flips one bit of one copy (``copy0_q`` to ``copy2_q``) of these
registers, given below the testbench instances ``u_tx`` and ``u_rx``::

   u_tx.u_state
   u_tx.u_map
   u_tx.g_prbs[0..17].u_prbs.u_state
   u_tx.g_scramble[0..15].u_scrambler.u_state
   u_rx.u_state
   u_rx.u_test
   u_rx.u_map
   u_rx.g_align[0..17].u_align.u_state
   u_rx.g_test[0..17].u_test.u_state
   u_rx.g_test[0..17].u_test.u_check.u_history
   u_rx.g_test[0..17].u_test.u_check.u_count
   u_rx.g_deskew[0..15].u_deskew.u_state
   u_rx.g_descramble[0..15].u_scrambler.u_state

Checkers
--------

The checkers are bound to the modules and listed in ``rtl/lane/chk.f``.

.. list-table:: Assertions
   :header-rows: 1

   * - Module
     - Assertion
     - Rule
   * - ``ptd_lane_tx``
     - ``a_ready_in_link``
     - ``lt_rt_ready`` only in LINK
   * - ``ptd_lane_tx``
     - ``a_beat_known``
     - a taken beat and its last bit are never unknown
   * - ``ptd_lane_tx``
     - ``a_leave_at_boundary``
     - LINK is left only with no flit open
   * - ``ptd_lane_tx``
     - ``a_mode_follows``
     - outside LINK a requested mode is in force one cycle later
   * - ``ptd_lane_tx``
     - ``a_mask_stable``, ``a_mask_enough``
     - the mask is stable in LINK and has at least 16 lanes
   * - ``ptd_lane_tx``
     - ``a_valid_on``, ``a_valid_off``
     - ``phy_tx_valid`` follows the mode, and OFF sends zero
   * - ``ptd_lane_rx``
     - ``a_beat_after_deskew``, ``a_beat_known``
     - beats only after deskew, never unknown
   * - ``ptd_lane_rx``
     - ``a_beat_index``
     - the beat index counts 0 to 3 without a gap
   * - ``ptd_lane_rx``
     - ``a_test_in_test``, ``a_good_mask_held``
     - test done only in TEST, the mask stable while it is high
   * - ``ptd_lane_rx``
     - ``a_deskew_in_link``, ``a_mask_stable``
     - deskew done only in LINK, the mask stable in LINK
   * - ``ptd_lane_rx``
     - ``a_read_together``, ``a_read_keeps_up``
     - the FIFOs are read together, and once reading has started every
       written word is read in the next cycle
   * - ``ptd_lane_deskew``
     - ``a_overflow_marked``, ``a_no_pop_after_overflow``, ``a_no_underflow``, ``a_count_range``
     - a write to a full FIFO marks the lane, no read after that, no read from an empty FIFO

Unit test
---------

The testbench ``tb_lane`` connects ``ptd_lane_tx`` to ``ptd_lane_rx`` through
a PHY model. The model stores the transmitted words and delivers them no
earlier than two cycles later, with a gap that delays every lane at a set
percentage of cycles. It applies to each lane a random bit slip of 0 to 15 and
a skew of 0 to 3 words, chosen anew for every training round. It can hold a lane
at 0 or 1, add bit errors to every lane during training and to chosen bad lanes
at all times, and hold a lane at 0 after deskew. The testbench drives the modes
as the link state machine does: ALIGN, PRBS with the receiver in TEST, then the
receiver good mask into LINK on both sides, the receiver first. It feeds random
beats with ``rt_lt_last`` from its own flit counter and finally requests ALIGN
in the middle of a flit.

A monitor checks every transmitted word against the testbench model of the
align, PRBS, lead, marker and scrambled streams, including the cycle in which
``lt_rt_ready`` rises. The receive check compares every beat and its index with
the beats sent. The good mask must hold exactly the lanes without a fault. With
``+noalign=N`` a further round ends after the lane test. In it, lane N carries
PRBS words in place of the align words, so it can never lock and must fail. For
a lane held at 0 while the beats are zero, the received bits of that lane must
equal the testbench keystream and must not all be zero.

A second transmitter and receiver (``u_tx_shadow`` and ``u_rx_shadow``) run in
lockstep on the same inputs and are never upset. With ``+upsets=1`` the
testbench upsets one copy of a voted register every 2 to 13 cycles from reset to
the end of the run. It takes all 143 voted registers in a new random order on
every pass, with a random copy and bit. In every cycle each output of the upset
side must equal the output of its lockstep copy (``lr_rr_beat`` while
``lr_rr_valid`` is high), and the model checks above still apply. At the end the
number of cycles with ``lt_reg_mismatch`` high must equal the number of upsets
of the transmitter, and the same holds for ``lr_reg_mismatch`` and the receiver.
Every register and every copy index must have been upset, and the lockstep
copies must never report a mismatch. Without ``+upsets`` neither side may
report a mismatch.

Ten cycles after reset, before the first round, each of the three copy nets of
the receiver's reset tree is pulled low for one cycle in turn. The receiver
still holds its reset state, so the cleared copies equal the vote and no
mismatch may follow.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Faults
     - Gaps
   * - ``lane_rx``
     - bit errors in training (20 ppm)
     - none
   * - ``lane_rx_gaps``
     - bit errors in training
     - 15 %
   * - ``lane_rx_stuck0``
     - lane 5 held at 0
     - none
   * - ``lane_rx_two_bad``
     - lane 0 held at 1, lane 12 with 2 % bit errors, then a lane test round
       with lane 7 sending PRBS in place of the align pattern
     - 5 %
   * - ``lane_rx_bad_spare``
     - spare lanes 16 (held at 0) and 17 (bit errors)
     - 10 %
   * - ``lane_rx_zero``
     - lane 7 held at 0 during zero beats
     - 5 %
   * - ``lane_rx_zero_spare``
     - lane 3 held at 0, lane 16 held at 0 during zero beats
     - none
   * - ``lane_rx_prbs_stuck``
     - lane 9 held at 0 from the start of PRBS, after it has aligned
     - 5 %
   * - ``lane_rx_lead_retrain``
     - spare lane 17 held at 1, ALIGN requested during the lead
     - 10 %
   * - ``lane_rx_seed8``
     - bit errors in training (40 ppm), three rounds
     - 20 %
   * - ``lane_rx_random_state``
     - bit errors in training, receiver flops start from random values
     - 5 %
   * - ``lane_rx_random_tx_state``
     - lane 2 held at 0, transmitter flops start from random values
     - 5 %
   * - ``lane_rx_upset``
     - bit errors in training, upsets in voted registers
     - 5 %
   * - ``lane_rx_upset_spare``
     - lane 4 held at 0, lane 17 with bit errors, upsets in voted registers,
       three rounds
     - 10 %

.. list-table:: Upset test results
   :header-rows: 1

   * - Test
     - Transmit upsets
     - Receive upsets
     - Mismatch pulses
     - Result
   * - ``lane_rx_upset``
     - 180
     - 535
     - 180 and 535
     - passes
   * - ``lane_rx_upset_spare``
     - 309
     - 930
     - 309 and 930
     - passes
