Link state machine and sideband
===============================

The link state machine trains the lanes, holds the session and starts a
retrain when the link stops making progress. It talks to the far die over the
sideband, a slow serial link with one clock and one data wire per direction.
``ptd_sb_engine`` sends and receives the sideband messages, and
``ptd_link_fsm`` decides what to send, drives the lane modes and tells the
retry, flit and bridge units about session changes. The state machine is
triplicated and voted every cycle.

Sideband
--------

``ptd_sb_phy`` serialises one 64-bit ``sb_msg_t`` at a time. The field bits
[55:0] are taken from the engine and the CRC-8 in bits [63:56] is computed on
loading, so the ``crc`` field offered by the state machine is ignored. Each bit
occupies four cycles: two with ``sb_tx_clk`` low, in which ``sb_tx_data``
changes, and two with the clock high. Bit 0 is sent first and a message takes
256 cycles. Both pins come from flops, the clock pin through the voter of its
three copies. They are low while idle, and a waiting message starts after
exactly 33 idle cycles (``SB_GAP_CYCLES + 1``).

The receiver passes ``sb_rx_clk`` and ``sb_rx_data`` through one two-stage
``ptd_sync`` and samples the synchronised data on the rising edge of the
synchronised clock. Both pins see the same synchronizer delay, and the data is
stable for two cycles on either side of the edge. After 16 cycles without a
rising edge the bit count restarts, so a message cut short by a reset of the
far die is dropped and not counted. The CRC is checked in the cycle after the
64th bit, and in that same cycle either the received-message strobe or the
CRC-error strobe is asserted. The strobe is not registered after the check,
because the message register has no vote and an upset between the check and
the strobe would reach all three state machine copies as a good message. The
message output holds its value until the next message has been received
completely.

``ptd_sb_engine`` places the phy and arbitrates between two sources:

* Answers. Each ``lf_sb_ans_valid`` pulse is queued in a two-entry queue and
  sent once. Answers are sent before requests.
* The request. While ``lf_sb_req_valid`` is asserted the request is sent at
  once, and again every ``SB_REPEAT_CYCLES`` (384) counted from the start of the
  previous send. A change of any field restarts the schedule, so a new request
  goes out as soon as the transmitter is free. Dropping the valid clears the
  schedule.

The engine parameter ``REPEAT_CYCLES`` defaults to ``SB_REPEAT_CYCLES``.

Sideband upset protection
~~~~~~~~~~~~~~~~~~~~~~~~~

The control state of the engine and the phy is held in ``ptd_tmr_reg``
instances, three copies and a voter each, and every copy loads the voted value
in every cycle. ``sb_reg_mismatch`` is the OR of their mismatch flags and is
high in the cycle between an upset and its repair at the next clock edge.

.. list-table:: Voted registers of ``ptd_sb_engine``
   :header-rows: 1

   * - Instance
     - Bits
     - Contents
   * - ``u_answers``
     - 130
     - valid flags (2) and messages (128) of the answer queue
   * - ``u_request``
     - 65
     - repeat count (9) and fields of the last request sent (56)
   * - ``u_phy.u_tx_state``
     - 17
     - bit-time counter (8), busy, gap count (6), ``sb_tx_clk``, ``sb_tx_data``
   * - ``u_phy.u_rx_state``
     - 15
     - last synchronised clock, bit count (6), idle count (5), check strobe,
       ``phy_eng_rx_valid``, ``phy_eng_crc_error``

The queued answers are voted because the phy computes the CRC-8 from them when
it loads a message, so an upset there would leave with a good CRC. The voters on
``sb_tx_clk`` and ``sb_tx_data`` cannot glitch, because a majority gate holds
its output while one input changes and the three copies change together only
at a clock edge.

The message bits stay in plain flops without reset, because the CRC-8 covers
them and they are read only under voted state. ``tx_shift_q`` is loaded when a
message starts and read only while the voted busy flag is set, and
``rx_shift_q`` and ``phy_eng_rx_msg`` are read only under the voted check and
valid strobes. An upset in one of them gives a CRC error, and the message is
dropped and repeated. A transient on ``voted_n`` leaves them alone. A reset
would be a hazard here, because a clear in the middle of a message sends the
rest of it and its CRC as zeros, which the CRC-8 passes about once in 256.

Each receive pin passes through ``ptd_sync``, which holds three two-flop
chains, each cleared by one copy net, and votes their last stages. No logic
sits between the two flops of a chain, so metastability has the whole cycle to
settle. The chains can resolve one change of the pin in different cycles, but
the vote of a single change moves once, so the receiver sees one rising edge
per bit. An upset in one chain is outvoted.

The test ``link_sb_voted`` holds ``voted_n`` of one engine low for one to four
cycles at a random bit in the middle of a message, twelve times, on the sending
die and on the receiving die in each direction, during three trainings. A
monitor on each wire decodes every message at the transmitter's pins and checks
its CRC-8 against its own implementation of the specification's code, and
checks that the far engine delivers each message as sent or drops it with a CRC
error. Every message must be delivered, and die A's engine must match an
engine with a clean reset in every cycle.

.. list-table:: Flop count of ``ptd_sb_engine``
   :header-rows: 1

   * - Voted bits
     - Synchronizer flops
     - Plain flops
     - Flops
     - Flops before voting
   * - 227
     - 12
     - 191
     - 884
     - 422

The upset test ``link_sb_upset`` flips one bit of one copy (``copy0_q`` to
``copy2_q``) of these registers of die A's engine ``u_sb_a``.

::

   u_sb_a.u_answers
   u_sb_a.u_request
   u_sb_a.u_phy.u_tx_state
   u_sb_a.u_phy.u_rx_state

Engine ports toward the state machine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both modules carry these ports after the comment "sideband engine (ports below
are the designer's)". The integrator connects them by equal names, one net per
port.

.. list-table::
   :header-rows: 1

   * - Net
     - Type
     - Driven by
     - Meaning
   * - ``lf_sb_req_valid``
     - ``logic``
     - ``ptd_link_fsm``
     - request to send and repeat
   * - ``lf_sb_req_msg``
     - ``sb_msg_t``
     - ``ptd_link_fsm``
     - the request, ``answer`` = 0
   * - ``lf_sb_ans_valid``
     - ``logic``
     - ``ptd_link_fsm``
     - one-cycle pulse, send ``lf_sb_ans_msg`` once
   * - ``lf_sb_ans_msg``
     - ``sb_msg_t``
     - ``ptd_link_fsm``
     - the answer, ``answer`` = 1
   * - ``sb_lf_rx_valid``
     - ``logic``
     - ``ptd_sb_engine``
     - one-cycle pulse, a message with a good CRC is on ``sb_lf_rx_msg``
   * - ``sb_lf_rx_msg``
     - ``sb_msg_t``
     - ``ptd_sb_engine``
     - last received message
   * - ``sb_lf_crc_error``
     - ``logic``
     - ``ptd_sb_engine``
     - one-cycle pulse, a message with a bad CRC was dropped

Every message from the state machine carries its own session flag, its own
receive good mask in ``lane_mask``, the attempt number and, for RETRAIN and
LOSS, the cause code.

.. list-table:: Cause codes
   :header-rows: 1

   * - Code
     - Cause
   * - 1
     - RETRAIN of the watchdog, either timer
   * - 2
     - RETRAIN of ``reg_retrain``
   * - 3
     - LOSS of ``rt_fsm_loss``, an uncorrectable word that cuts the session
   * - 4
     - LOSS at entry to FAILED within a session

Training
--------

Reset leaves the machine in DISABLED. With ``reg_enable`` set it enters HELLO
in the next cycle and starts attempt 1. An attempt walks through five steps,
and each step ends when the own request of the step has been answered and the
peer's request of the same type has been received. The peer flags are kept
for the whole attempt, because the peer's LANE_REPORT request can arrive while
the local lane test is still running.

.. list-table:: States
   :header-rows: 1

   * - State
     - Request sent
     - Leaves to
     - When
   * - DISABLED
     - none
     - HELLO
     - ``reg_enable`` is set
   * - HELLO
     - RETRAIN or LOSS while a notice is pending, then HELLO
     - LANE_TEST
     - no notice pending, own HELLO answered, peer HELLO received and the lane
       transmitter reports ALIGN
   * - LANE_TEST
     - none
     - LANE_REPORT
     - the lane receiver reports its test done (the good mask is taken then)
   * - LANE_REPORT
     - LANE_REPORT
     - DESKEW
     - own report answered, peer report received, and both masks hold at least
       16 good lanes (otherwise the attempt fails)
   * - DESKEW
     - DESKEW_DONE, once the receiver has deskewed and then seen a good flit
     - LINK_UP
     - own DESKEW_DONE answered and the peer's received
   * - LINK_UP
     - LINK_UP
     - ACTIVE
     - own LINK_UP answered and the peer's received
   * - ACTIVE
     - none
     - HELLO
     - retrain or loss (see below)
   * - BACKOFF
     - none
     - HELLO
     - ``BACKOFF_CYCLES`` have passed, the next attempt starts
   * - FAILED
     - LOSS while a notice is pending
     - HELLO
     - a HELLO request from the peer or ``reg_retrain``

A step that reaches its timeout, or a lane report with fewer than 16 good
lanes in either mask, fails the attempt. The machine then enters BACKOFF, or
FAILED if the failed attempt was attempt ``MAX_ATTEMPTS``. Clearing
``reg_enable`` enters DISABLED from any state and cuts a held session. Each
step timer starts at zero on entry and counts every cycle.

.. list-table:: Timeouts and counts
   :header-rows: 1

   * - Name
     - Value
     - Use
   * - ``HELLO_TIMEOUT``
     - 1536
     - HELLO step, including a pending notice
   * - ``LANE_TEST_TIMEOUT``
     - 1280
     - LANE_TEST step
   * - ``LANE_REPORT_TIMEOUT``
     - 1536
     - LANE_REPORT step
   * - ``DESKEW_TIMEOUT``
     - 1536
     - DESKEW step
   * - ``LINK_UP_TIMEOUT``
     - 1536
     - LINK_UP step
   * - ``BACKOFF_CYCLES``
     - 512
     - wait before the next attempt
   * - ``MAX_ATTEMPTS``
     - 8
     - failed attempts in a row before FAILED
   * - ``reg_watchdog``
     - 1024 after reset
     - watchdog period in ACTIVE, 0 turns the watchdog off
   * - ``SB_REPEAT_CYCLES``
     - 384
     - request repeat period

The attempt number is 1 for a training that starts from DISABLED, ACTIVE or
FAILED and grows by one with every further attempt, up to ``MAX_ATTEMPTS``. A
restart of the training in the middle of an attempt, by the peer or by
``reg_retrain``, also counts as a new attempt.

The lane test result and the deskew result are taken only after they have
been seen low in the current attempt. A level left high from an earlier
training is therefore never taken as a new result.

Lane modes
~~~~~~~~~~

The transmitter mode is a request. The lane transmitter changes mode at the
next flit boundary and reports the mode in force on ``lt_fsm_mode``. A HELLO
request is only sent, and the HELLO step only ends, while ``lt_fsm_mode`` shows
ALIGN, so the peer never sees a HELLO before the lanes carry the alignment
pattern. A RETRAIN or LOSS notice does not wait for the lanes.

.. list-table::
   :header-rows: 1

   * - State
     - ``fsm_lt_mode``
     - ``fsm_lr_mode``
   * - DISABLED
     - OFF
     - OFF
   * - HELLO, BACKOFF, FAILED
     - ALIGN
     - ALIGN
   * - LANE_TEST
     - PRBS
     - TEST
   * - LANE_REPORT
     - PRBS, then LINK once the peer's report holds 16 good lanes
     - LINK
   * - DESKEW, LINK_UP, ACTIVE
     - LINK
     - LINK

``fsm_lt_lane_mask`` is the mask from the peer's report and
``fsm_lr_lane_mask`` is the own good mask taken at the end of the lane test.

Sideband message rules
~~~~~~~~~~~~~~~~~~~~~~

The steps are numbered by their message type: HELLO 1, LANE_REPORT 2 (also
LANE_TEST), DESKEW_DONE 3, LINK_UP 4 and ACTIVE 5. A message is handled as
follows. A message that matches no row is dropped and counted on
``fsm_reg_sb_error``, as is every CRC error. A step request of a later step
matches no row, because it can be left over from an earlier attempt. In
DISABLED every message is ignored and nothing is counted.

.. list-table::
   :header-rows: 1

   * - Message
     - States
     - Action
   * - HELLO request
     - HELLO, LANE_TEST, LANE_REPORT, BACKOFF
     - answer and note the peer HELLO
   * - HELLO request
     - DESKEW, LINK_UP, ACTIVE, FAILED
     - answer, note the peer HELLO and restart at HELLO
   * - LANE_REPORT, DESKEW_DONE or LINK_UP request
     - training states and ACTIVE, when its step is the current or the
       previous step
     - answer and note it (LANE_REPORT also gives the transmit mask)
   * - RETRAIN or LOSS request
     - every enabled state
     - answer, clear an own pending notice in HELLO (a LOSS notice in FAILED
       waits for its answer), restart at HELLO from LANE_TEST to ACTIVE and
       from BACKOFF
   * - answer of the current request
     - any
     - the request is done (or the notice is cleared)
   * - other answer
     - BACKOFF, or the step of the answer is the current or the previous step,
       or RETRAIN or LOSS in HELLO or LANE_TEST, or LOSS in FAILED
     - dropped quietly, it answers a repeat

Answers to repeats arrive late as a matter of course, because the round trip of
a request and its answer (about 550 cycles) exceeds the repeat period.

Retrain
~~~~~~~

In ACTIVE the following start a retrain, which keeps the session:

* a HELLO request from the peer (handled at once),
* a RETRAIN request from the peer,
* ``reg_retrain``,
* the watchdog.

A local decision (watchdog or ``reg_retrain``) sends a RETRAIN notice first,
which is repeated until it is answered, and then HELLO. The peer answers the
notice and enters HELLO. The watchdog has two timers, both reset on entry to
ACTIVE. The acknowledge timer counts cycles in which ``rt_fsm_outstanding`` is
set and ``rt_fsm_ack_advance`` is not, and restarts otherwise. The receive
timer counts cycles without ``rr_fsm_good_flit``. The watchdog fires when
either timer reaches ``reg_watchdog``. The NAK and replay timeouts belong to
the retry units and are not involved.

Sessions
--------

The session flag is set when ACTIVE is entered. A cut clears it and pulses
``fsm_cut`` (and ``fsm_reg_loss``) for one cycle. A cut happens only while a
session is held, at any of these events:

* ``rt_fsm_loss``, which also restarts the training with a LOSS notice,
* a LOSS request from the peer,
* any HELLO (request or answer) with the session flag clear,
* entry to FAILED, which also leaves a LOSS notice,
* ``reg_enable`` cleared.

A cut in LANE_TEST, LANE_REPORT, DESKEW, LINK_UP or ACTIVE restarts the
training at HELLO, because the peer has already been told in HELLO that the
session resumes. A die out of reset holds no session, so its HELLO carries a
clear flag and the far die cuts. No cut pulse is given at the local reset
itself because every unit is in its reset state already.

When ACTIVE is entered with the session still held, ``fsm_rt_resume`` pulses
for one cycle and the retry transmitter replays what is unacknowledged.

``fsm_rx_restart`` pulses with every cut, and also when a LINK_UP step ends
without a session (timeout, restart of the training or ``reg_enable``
cleared). The receive side then starts over as at a cut: the retry
receiver's expected sequence, acknowledge and NAK state, the unpacker's
segment state, the credit counts and open packets of the receive buffers, and
the request side of the AXI4 manager. DATA flits taken in such a step belong
to no session. ``fsm_cut`` does not
pulse, so the AXI4 subordinate keeps the requests that wait for their first
session.

.. list-table:: Outputs to the other units
   :header-rows: 1

   * - Output
     - Asserted
   * - ``fsm_rt_data_en``
     - in ACTIVE
   * - ``fsm_rr_accept_en``
     - in LINK_UP and ACTIVE
   * - ``fsm_link_up``
     - in ACTIVE
   * - ``fsm_failed``
     - in FAILED
   * - ``fsm_cut``
     - one cycle at a cut
   * - ``fsm_rx_restart``
     - one cycle at a cut and when a LINK_UP step ends without a session
   * - ``fsm_rt_resume``
     - one cycle at ACTIVE entry within a held session

``fsm_rt_data_en`` drops in the cycle after ``rt_fsm_loss`` because ACTIVE is
left at once.

A die that enters FAILED while it holds a session sends LOSS with cause 4,
repeated until the peer answers it. FAILED has no timeout, so a peer that
never answers keeps the request going until FAILED is left. A die that fails
without a session sends nothing, because it has no session to cut.

Events
~~~~~~

Every event is a one-cycle pulse for the counter block.

.. list-table::
   :header-rows: 1

   * - Output
     - Pulses
   * - ``fsm_reg_train_attempt``
     - at the start of every attempt (entry to HELLO)
   * - ``fsm_reg_retrain``
     - when ACTIVE is left for a training
   * - ``fsm_reg_lane_repair``
     - once per training, at the end of LANE_REPORT, when either mask lacks
       one of lanes 0 to 15
   * - ``fsm_reg_sb_error``
     - a dropped message or a CRC error
   * - ``fsm_reg_loss``
     - at a cut, with ``fsm_cut``
   * - ``fsm_reg_link_failed``
     - at entry to FAILED
   * - ``fsm_reg_link_up``
     - at entry to ACTIVE
   * - ``fsm_reg_tmr_mismatch[k]``
     - copy k differs from the vote

Triple modular redundancy
-------------------------

All state of the machine is one packed struct, ``link_fsm_state_t`` in
``ptd_link_fsm_pkg``. It holds the state, the step and watchdog timers, the
attempt number, both lane masks, the session flag, the pending notice, the
peer flags, the request and answer to send, the lane modes and the event
pulses. Every output of ``ptd_link_fsm`` is a field of the voted struct or a
decode of the state, so outputs are registered.

Three registers (``copy0_q`` to ``copy2_q``) hold the struct and are voted by
``ptd_tmr_voter``. Three instances of ``ptd_link_fsm_core`` compute the next
state from the voted state and the inputs, and each register loads the result
of its own core. An upset in one register is therefore outvoted at once and
overwritten in the next cycle, because every core starts from the vote. A
transient in one core is loaded only by that core's register, where it is
outvoted in the same way. ``fsm_reg_tmr_mismatch[k]`` is the voter's mismatch
flag of copy k against the vote, registered, so it pulses one cycle after an
upset of a register and two cycles after a transient in a core. No mismatch is
taken from the next-state logic, which keeps the comparison off the longest
path of the machine. The registers carry ``keep`` and the core
instances ``keep_hierarchy``, so synthesis must not merge the copies.

Register ``copyk_q`` is cleared only by reset net ``copy_n[k]``. A transient on
one net clears one copy, which the other two outvote, and the copy loads the
next state of its own core at the first edge after its net rises. The mismatch flop
behind the voters is cleared by ``voted_n``, so such a transient is counted and
not lost.

The step and watchdog timers are compared with their limits before the
increment, against the limit less one, which gives the same decisions with the
adder outside the path into the restart logic.

Assertions
----------

``ptd_sb_engine_chk`` checks the clock shape (high for exactly two cycles, low
for at least two), that the data changes only while the clock is low, the idle
gap, that an accepted message reaches the pins, that the answer queue never
overflows, and that the receive strobes are single and exclusive.

``ptd_link_fsm_chk`` checks the following rules:

* the voted state is a legal state and the attempt number is in range,
* ``fsm_cut`` falls together with the session flag and the session only
  starts at ACTIVE entry,
* ``fsm_cut`` and ``fsm_rt_resume`` are single-cycle, the resume only at ACTIVE
  entry,
* ``fsm_rx_restart`` pulses exactly at a cut and when a LINK_UP step ends
  without a session,
* data and accept enables follow the state,
* at most one copy differs from the vote, and it is repaired by the next load,
* lane modes step only OFF, ALIGN, PRBS (TEST), LINK and back to ALIGN or OFF,
  and match the state,
* HELLO is requested and completed only with ALIGN in force,
* no sideband traffic in DISABLED,
* requests only in HELLO, LANE_REPORT, DESKEW and LINK_UP, and LOSS with
  cause 4 in FAILED,
* a LANE_REPORT, DESKEW_DONE or LINK_UP request of the current or the
  previous step is answered, and one of any other step is dropped and
  counted,
* no session is held while the link is disabled,
* a HELLO without a session, received while a session is held, cuts it in the
  next cycle,
* ACTIVE is entered only after the peer's LINK_UP request arrived in the
  current attempt,
* ACTIVE is left in the cycle after the checker's own acknowledge or receive
  timer reaches ``reg_watchdog``, and a retrain out of ACTIVE with cause 1
  needs one of those timers expired.

The checker keeps both watchdog timers itself, from the watchdog rules, apart
from the design's own timers.

Verification
------------

The unit testbench ``tb_link`` places two dies, each with an engine and a
state machine, with crossed sideband wires of three cycles of delay and a
3 ns clock phase between the dies. A test can hold one die's messages longer on
the wire. A lane model per die changes the transmit
mode on a four-cycle flit boundary, ends the lane test 530 cycles after the
peer starts PRBS, deskews 40 cycles after receiver and peer transmitter are
both in LINK and then delivers a good flit every fourth cycle. A second,
untouched state machine follows die A's inputs, and every cycle its voted
state and outputs must equal die A's. In the same way a second sideband engine
``u_sb_shadow`` follows the inputs of die A's engine, and every cycle its pins,
received message and strobes must equal die A's and its
``sb_reg_mismatch`` must be low.

In every test, each die may leave HELLO for LANE_TEST only after a HELLO
request of the peer has been received since the die was last disabled or last
entered LANE_TEST. Each die may raise a DESKEW_DONE request only after a good flit has
arrived in LANE_REPORT or DESKEW of the same training. Each die may leave
LANE_REPORT only after a LANE_REPORT request of the peer has arrived in
LANE_TEST or LANE_REPORT, a LANE_REPORT request received in HELLO must be
dropped and counted, and ``fsm_rx_restart`` must pulse exactly at a cut and
when a LINK_UP step ends without a session.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``link_train``
     - both ACTIVE from reset within 8,000 cycles, one attempt, no cut, no
       sideband error, masks exchanged, one lane repair event per die
     - ACTIVE after 2,801 cycles
   * - ``link_reset``
     - die B reset while ACTIVE, die A cuts once, both train to a new session
       without resume
     - passes
   * - ``link_watchdog``
     - good flits stopped, detection 1,020 to 2,047 cycles after the stop (the
       period runs from the last good flit), resumed session
       on both dies, then the same with the acknowledge stalled, then a local
       loss cutting both sessions, then the enable bit cleared on one die
       while ACTIVE (both sessions cut, a new one trained), then the peer's
       first LINK_UP request of a retrain corrupted on the wire (ACTIVE waits
       for the repeat), then one die disabled until the other backs off and
       enabled again (a new session), then good flits blocked on one die
       through a retrain (no DESKEW_DONE request for 200 cycles in DESKEW, the
       session resumed once they return). The peer must receive RETRAIN with
       cause 1 after each watchdog retrain and LOSS with cause 3 after the
       local loss.
     - detection after 1,022 and 1,024 cycles
   * - ``link_fail``
     - 15 good lanes, ``MAX_ATTEMPTS`` attempts and FAILED on both dies with one
       cut each, RETRAIN with cause 2 after ``reg_retrain``, LOSS with cause 4
       from exactly the dies that entered FAILED in their session, answered,
       then FAILED left by ``reg_retrain`` and the peer's HELLO
     - FAILED after about 17,500 cycles
   * - ``link_loss_answer``
     - die B's messages held 150 cycles longer on the wire and 15 good lanes,
       so die A repeats LOSS in FAILED and its late answer arrives there. The
       late answer raises no ``sb_error`` and no count, and every sideband
       error counted in FAILED matches a message that the rules of the failed
       state count
     - two LOSS sent by die A, one late answer, two counted errors
   * - ``link_sberr``
     - one bit flipped in a message in each direction, each counted once
       together with any request of a later step that overtakes a lost
       answer, training done in the first attempt
     - passes
   * - ``link_report_hello``
     - die A retrains as die B starts to send LANE_REPORT, so that the
       request reaches die A in HELLO, both ACTIVE without a cut
     - passes, one drop counted on die A
   * - ``link_up_abort``
     - every LINK_UP request of die A lost, so that both LINK_UP steps time
       out, with one receive restart per die, no cut and a new session after;
       then die A reset and its LINK_UP answers lost, so that die B goes
       ACTIVE and die A times out, with one receive restart on die A, two
       cuts on die B and a new session on both
     - passes
   * - ``link_tmr``
     - 60 single-bit upsets into random copies during training and a retrain,
       one in four into a core result and the rest into a register, the voted
       state and outputs never differ from the shadow, one mismatch pulse per
       upset
     - passes
   * - ``link_sb_upset``
     - 240 single-bit upsets into the voted registers of die A's sideband
       engine every 2 to 41 cycles during training and a retrain, each register
       and copy hit, the engine never differs from its shadow, both dies
       ACTIVE without a CRC error, one ``sb_reg_mismatch`` cycle per upset on
       die A and none on die B
     - 240 upsets, 240 mismatch cycles

Limitations
-----------

The LANE_REPORT, DESKEW and LINK_UP steps allow 1,536 cycles. A lost request
is sent again ``SB_REPEAT_CYCLES`` (384) after the start of its first send, and
the request and its answer take about 550 cycles more. That leaves about 600
cycles in which the first send, the repeat and the answer can wait behind other
messages, up to 289 cycles for each message ahead (256 to send it and 33 idle),
so one lost request can cost the attempt when three messages or more are ahead
of them in all. Two requests lost in one step can cost it too. The next
attempt recovers after ``BACKOFF_CYCLES``. In ``link_watchdog`` the retrain in
which a LINK_UP request of die B is lost takes one attempt on each die (the test
prints ``attempts a 1 b 1`` and does not check it).
