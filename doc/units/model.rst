Retry protocol models
=====================

Two Murphi models check the retry protocol. The message model follows one
direction of the link at the level of flits, from sequence numbers and the
replay window to NAKs, retraining and session loss. The pipeline model follows
the transmitter cycle by cycle, with the replay banks, the replay read ahead
of the output and the scrubber. Both are checked with rumur, whose deadlock
check is on in every run.

The models are run outside CI by ``make model``, which calls ``model/run.sh``.
The script checks both models, then checks that every unsafe variant listed
under Counterexamples is caught, and fails on any other outcome or when rumur
is missing.

Message model
-------------

``model/ptd_retry_msg.m`` has a transmitter (adapter A), a receiver
(adapter B) and one channel in each direction. A sends DATA flits and IDLE
flits. B answers with IDLE flits whose header carries ack, nak and the credit
report of one virtual channel. Each channel keeps its order, holds a few flits
and can lose any flit or deliver it with a CRC error. The data field of
IDLE flits and every unused field are left undefined, so states differ only
in what the protocol can see.

Each DATA item carries its index modulo twice the sequence space, so a flit
that is delivered twice, out of order or in place of a lost one carries the
wrong value even when its sequence number has wrapped. B checks the value and
the session of every item that it delivers.

The following events are nondeterministic and allowed whenever their
precondition holds:

* the replay timeout, while flits are outstanding,
* the NAK timeout, while a NAK is pending,
* release of a receive buffer entry,
* retrain with resume, which empties both channels and makes A replay every
  unacknowledged flit after one IDLE,
* an uncorrectable replay at A, which sends the flit as a CRC error and cuts
  the session,
* a cut at B, standing for every other cause,
* LOSS reaching the side that has not cut yet,
* the end of training, once both sides have cut, which empties both channels
  and starts a new session.

A side that has cut neither sends flits nor accepts DATA. Flits already in
flight can still reach it until training empties the channels, as flits in a
receive pipeline do in the design.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - delivered item has the expected value and the current session
     - assertion at delivery
   * - receive buffer never overflows
     - assertion at delivery
   * - slot never written while it holds an unacknowledged flit
     - assertion at write
   * - only busy slots are acknowledged or replayed
     - assertion
   * - an ack never names a flit that was not sent (same session)
     - error
   * - an IDLE never names a sequence number older than the last received
     - error
   * - available credit ``(R - C) mod 256`` never exceeds the advertised start
     - invariant
   * - outstanding flits never exceed the window
     - invariant
   * - from every state, a state is reachable in which the next item to send
       has a fixed value and every flit is delivered and acknowledged
     - liveness

Pipeline model
--------------

``model/ptd_retry_pipe.m`` fires one rule per clock cycle. A three-entry plan
holds the beat sent in this cycle and the next two. A beat of a new flit is
written to its row in all four banks in the cycle it is sent. A replayed beat
is read two cycles before it is sent (one cycle of RAM read and one of SECDED
decode). The next flit is therefore chosen two cycles before its first beat.
The sequence number is allocated when the flit is chosen and committed when
its last beat is written.

Every beat uses all four banks, so the bank rotation of the slot layout has
no effect on conflicts, and the model tracks rows without their bank. One row
at a time can hold a single or a double error. The scrubber uses cycles in
which the flit path leaves the banks free. It reads either the faulty row or a
clean one, decodes in the next cycle, and then holds at most one result. A
single error gives a corrected write-back. A double error gives a poison mark
on a committed, unacknowledged slot, and a zero write-back otherwise. Every
write-back waits for a free cycle and is dropped if a flit wrote its row after
the read. A replayed beat from a poisoned slot or from a row with a double
error ends the session, which resets the model.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - no flit write and replay read in the same cycle
     - assertion
   * - no slot allocated while it is busy or being written
     - assertion
   * - flits commit in sequence order
     - assertion
   * - no write-back to a row written since the read (against a ghost flag
       that the design cannot see)
     - assertion
   * - no zero write-back to an unacknowledged slot
     - assertion
   * - no poison mark from a stale read
     - assertion
   * - no replay read of a slot that is being rewritten
     - assertion
   * - a poisoned, unacknowledged slot really holds a double error
     - invariant
   * - the window is never exceeded
     - invariant

Sizes and run time
------------------

.. list-table::
   :header-rows: 1

   * - Run
     - Sizes
     - States
   * - ``msg``
     - sequence numbers 0 to 7, window 4, 2 receive entries, 2 flits per
       channel, 3 sessions, liveness on
     - 2,462,706
   * - ``msg_window``
     - sequence numbers 0 to 3, window 2, 3 receive entries, so the window
       rather than the credit limits the transmitter, no liveness
     - 3,435,562
   * - ``msg_stream``
     - as ``msg``, with the receive buffer keeping its entries over a cut and
       restarting its freed counter at the free space, no liveness
     - 2,647,190
   * - ``pipe``
     - 4 beats per flit, 2 slots, sequence numbers 0 to 3, read lead 2
     - 277,628

``bash model/run.sh`` measured each verifier with the shell's ``SECONDS``
on the 8-core development machine. The whole script took 2 min 24 s of wall
time at a load average that fell from about 90 to 9 during the run.

.. list-table::
   :header-rows: 1

   * - Run
     - Time (s)
   * - ``msg``
     - 50
   * - ``msg_window``
     - 37
   * - ``msg_stream``
     - 19
   * - ``pipe``
     - 9
   * - each unsafe variant
     - 1 or less

Most of the ``msg`` time is the liveness proof, which suffers most when the
machine is shared. An earlier run at a load average near 170 took 808 s for
``msg`` alone.

What had to be decided
----------------------

The following rules are part of the specification of the retry logic. The
models check them as stated.

* The sequence number of an IDLE flit is the newest committed sequence number,
  also during and after a replay.
* A replay runs from the oldest unacknowledged flit to the newest flit
  committed when each replayed flit is chosen, so a new flit that commits
  after the NAK is replayed too.
* An ack that passes the replay pointer moves the pointer to the oldest
  unacknowledged flit.
* A replayed flit whose slot was acknowledged after the flit was chosen never
  ends the session. If its decode fails it is still sent with an inverted CRC.
* The window counts flits from allocation, not from commit.
* One IDLE flit (four cycles) precedes every replay, which covers the two
  cycles of read lead.
* Ack, nak and credit fields are taken from a good flit only while DATA is
  accepted (``fsm_rr_accept_en``). Between a cut and the link-up step they
  are ignored.
* An ack outside the window is ignored.
* The scrubber holds one result at a time. The row-write check compares every
  flit write from the cycle after the scrub read until the write-back.
* A poison mark is cleared when the first beat of a new flit is written to
  its slot.

Whether a newer IDLE requests a NAK while one is pending makes no difference
in the message model, because the NAK timeout can fire at any time. It is
left as a NAK at once.

What the models leave out
-------------------------

The models use small widths: sequence numbers of 2 or 3 bits instead of 8, a
window of 2 or 4 instead of 32, and one virtual channel. The credit field
rotation, the data direction from B to A, segment packing and the CRC itself
are left out, and a CRC error is a flit marked as bad. Training is a single
step, and the timeouts carry no cycle counts. The scrubber pass limit and its
IDLE request are not modelled, so scrub progress is not checked. The
pipeline model has no receiver, and acks, NAKs and timeouts arrive as
nondeterministic events.

Counterexamples
---------------

Each unsafe variant below is caught by ``model/run.sh``. The first two also
exposed rules that were missing from the protocol description, which are
now listed under What had to be decided. The last column names the test and
check that hold each case in simulation.

.. list-table::
   :header-rows: 1

   * - Variant
     - Failed check
     - Case
     - Covered by
   * - header fields taken after the cut (``msg_stale_credit``)
     - credit above the advertised start
     - B cuts while an IDLE from B with credit report F is in flight, A then
       receives LOSS and cuts, and the IDLE arrives at A before training.
       Expected: A ignores its ack, nak and credit fields, and has no credit
       until the first report of the new session.
     - ``a_header_in_session`` in the receiver checker, reached by ``retry_cut``, ``top_reset_die_*`` and ``top_loss_traffic_*`` (it fires there when the rule is removed)
   * - replay pointer not moved by an ack (``msg_acked_replay``)
     - replay of a free slot
     - A sends DATA 0 and its replay timeout fires, then B acks 0 and the ack
       reaches A before the IDLE ahead of the replay is sent. Expected: A
       sends the IDLE and no replayed flit, and a poison mark or double error
       on slot 0 does not cut the session.
     - ``retry_errors`` (phase with a replay timeout shorter than the acknowledge round trip), ``a_replay_in_window``
   * - no IDLE before a replay (``pipe_no_idle``)
     - flit write and replay read in the same cycle
     - A sends two new flits back to back, and a NAK arrives while the
       second is being sent. Expected: one IDLE flit between the second flit
       and the first replayed flit, and no bank write in a cycle with a
       replay read.
     - the transmit checker (a replay flit follows an IDLE flit) and the buffer checker (no write and replay read in one bank), in ``retry_wrap`` and ``retry_midreplay``
   * - window counted from commit (``pipe_commit_window``)
     - slot overwritten before it was acknowledged
     - With a window of 2, two new flits are sent back to back without an
       ack and a third is ready. Expected: the third flit waits for the ack
       of the first and IDLE flits are sent meanwhile.
     - the transmit checker (at most 32 outstanding, no slot written while unacknowledged), in ``retry_stream`` and ``retry_errors``
   * - row-write check starting at the decode (``pipe_late_check``)
     - stale write-back
     - A double error sits in the beat 0 row of a free slot, the scrubber
       reads it in the last free cycle before a new flit starts writing that
       slot, and a free cycle follows the flit. Expected: the zero write-back
       is dropped, and a replay of the new flit carries its own data with a
       good CRC.
     - ``retry_scrub_race``
