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
     - TESTS_R1
   * - R2
     - A replayed flit with a double error in one word goes out with a CRC rebuilt over the wrong data and is
       accepted, delivering corrupt data as good.
     - serious
     - A flit with an uncorrectable word or from a poisoned slot is sent with its CRC inverted, no further DATA
       flit is sent, and the session is cut.
     - TESTS_R2
   * - R3
     - A side restarts at sequence 0 after a loss while the LOSS message is still on its way, and the peer takes
       new-session flits as old ones, acknowledging flits it never delivered.
     - serious
     - Every loss ends in a link reset. No flit is accepted while the link is down, and both sides start the new
       session's state at LINK_UP.
     - TESTS_R3
   * - R4
     - Entries held across a loss join an old truncated packet to a new one, or issue a stale request whose
       response matches a new request of the same ID.
     - serious
     - Stream buffers append an abort marker after an open packet, and the MS request and response buffers
       discard their content at the cut.
     - TESTS_R4
   * - R5
     - A retrain cuts a new flit in the middle, so a slot holds half of a new flit and half of an old one, and
       the replay delivers old bytes twice.
     - serious
     - Flits are committed whole, and lane modes change only at a transmit flit boundary.
     - TESTS_R5
   * - R6
     - A segment sized from the rest of the packet waits for data, so a slow or paused stream source holds the
       link at its own rate.
     - serious
     - Ingress buffers of two maximum segments, and segments sized from the beats held and started only when
       whole.
     - TESTS_R6
   * - R7
     - Two entries of one channel complete in one received beat, and one write port per buffer loses one.
     - serious
     - Last beats are padded to whole beats, so at most one entry completes per beat. An assertion holds the
       bound.
     - TESTS_R7
   * - R8
     - Per-beat WSTRB and RRESP have no place on the wire, so partial writes overwrite bytes and a burst that
       turns SLVERR loses its code.
     - serious
     - A flag qword after each beat of a segment that needs one.
     - TESTS_R8
   * - R9
     - A lane stuck at zero is never detected while its direction carries only IDLE flits, because an all-zero
       IDLE flit still has a good CRC.
     - serious
     - Every logical lane is scrambled from the deskew marker on, so a stuck lane fails every flit.
     - TESTS_R9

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
     - TESTS_R10
   * - R11
     - A replay cannot start at the next flit boundary, because the last beat of the current flit is still being
       written into three banks.
     - minor
     - One IDLE flit before every replay.
     - TESTS_R11
   * - R12
     - The first scrub pass after power-up reads random RAM contents and reports most words as uncorrectable.
     - minor
     - The scrubber writes a valid zero word into every row after reset, uncounted.
     - TESTS_R12
   * - R13
     - A pipelined poison mark lands on a slot that was acknowledged and rewritten in between, and a later replay
       declares a false loss.
     - minor
     - Poison marks pass the same row-write check as write-backs.
     - TESTS_R13
   * - R14
     - A HELLO received in the active state is dropped, so a peer reset is found only by the watchdog.
     - minor
     - A HELLO in the active state starts training at once.
     - TESTS_R14
   * - R15
     - With NAK and replay timeouts above the watchdog period, a lost NAK costs a retrain and goodput at one flit
       in a hundred falls below target.
     - minor
     - Both timeouts are set well below the watchdog period, and one training attempt stays under 8,000 cycles.
     - TESTS_R15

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
     - TESTS_S1
   * - S2
     - An upset in state outside the replay RAM and the link state machine (the expected sequence number, a
       receive-buffer word) drops or corrupts data without any error.
     - serious
     - The sequence, acknowledge and buffer-pointer registers are triplicated and voted, and the receive and
       ingress buffers are SECDED protected.
     - TESTS_S2
   * - S3
     - Requests and responses waiting in ingress buffers survive a loss and are sent in the new session, where a
       stale response matches a new request of the same ID.
     - serious
     - At the cut the request and response ingress buffers, the packer's segment and partial flit are emptied,
       and the remaining W beats of a write already completed with SLVERR are discarded.
     - TESTS_S3
   * - S4
     - An AR queued behind an open write burst deadlocks a master whose write data depends on that read.
     - serious
     - AR packets go between segments of an open write packet, and the manager keeps read and write packet
       state apart.
     - TESTS_S4
   * - S5
     - An orphaned write lands after a newer write of another ID to the same address, so old data overwrites new
       data silently.
     - serious
     - After a cut the manager holds new-session requests until every orphaned write has returned its B.
     - TESTS_S5
   * - S6
     - After a loss that fills a stream buffer, the reserved entry is used by new data, and a second loss finds
       no room for the abort marker, joining two packets without error.
     - serious
     - Buffers advertise their free space minus the reserve, and the first entry released after a full cut is
       withheld as the new reserve.
     - TESTS_S6
