Top-level verification
======================

The top-level testbench joins two adapters of one build back to back, as they sit in the package. Each die
has its own clock, reset, APB driver and fabric models, and the lanes between the dies pass through a PHY
model, one per direction. A reference model in C predicts every delivered stream packet and every AXI4
response, and an independent wire checker decodes every flit on the lanes. The testbench uses plain modules,
queues and DPI-C, so that both simulators build and run it unchanged.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - module or file
     - role
   * - ``tb_top_ms``, ``tb_top_s4``
     - testbench tops, two instances of ``ptd_top_ms`` or ``ptd_top_s4`` with their fabric models
   * - ``tb_test``
     - clocks, resets, APB accesses, the test sequences, the watchdog and the final verdict
   * - ``tb_phy``
     - PHY model of one direction, from the clock of the sending die to that of the receiving die
   * - ``tb_axis_source``, ``tb_axis_sink``
     - AXI4-Stream driver and monitor of one channel
   * - ``tb_axi_manager``
     - AXI4 manager model on the ``s_axi_`` port of a die (MS)
   * - ``tb_axi_memory``
     - memory model on the ``m_axi_`` port of a die (MS)
   * - ``tb_reset_check``
     - checks that every ready and valid output, the sideband wires and ``irq`` are low in reset and at the
       first clock edge after it, counts the cycles it checked, and records which fabric inputs offered a
       transfer at that first edge
   * - ``tb_upset_ms``, ``tb_upset_s4``
     - upset injector of both dies, which inverts bits of one copy of a voted register or of a stored RAM word
       on request from ``tb_test``, and votes the link state from the three copies of the link state machine
   * - ``tb_ecc_ms``, ``tb_ecc_s4``
     - bound into the testbench top, follows the write and read ports of the receive, ingress and AXI4 manager
       RAMs of both dies, so that a test knows which words wait to be read, and inverts bits of a stored word on
       request from ``tb_test``
   * - ``tb_payload_ms``, ``tb_payload_s4``
     - bound into the testbench top, shows which payload code registers of both dies hold a live word and
       inverts one bit of such a register on request from ``tb_test``
   * - ``tb_pkg``
     - testbench constants, control structures and the DPI-C imports
   * - ``dv/model/tb_model.c``
     - reference model and the memory behind the manager ports
   * - ``dv/model/tb_wire.c``
     - wire checker, and the decoder of the transmit side that corrupts chosen flits

The file lists ``dv/tb_ms.f`` and ``dv/tb_s4.f`` take the design and its checker lists, so every bound
assertion of the design is active in every top-level test. Die 0 is the first instance, and direction 0 runs
from die 0 to die 1. The clock of die 1 lags that of die 0 by a random phase (``+phase_ps``), and both run at
15.625 ns. Reset is asserted 1 ns after time zero, so that it has an edge, and the two resets are released on
falling clock edges a few cycles apart. Every unit of the testbench draws its random numbers from its own
generator, seeded from ``+seed`` and the unit's place in the bench, because a simulator may give every instance
of a module the same ``$urandom`` stream.

PHY model
---------

The transmit side of ``tb_phy`` takes a word on every clock edge of the sending die where ``phy_tx_valid`` is
high, applies the lane faults in the order below, and queues it with its time. The receive side presents the
head of the queue on the receiving die's clock once it is ``latency`` cycles old, so the queue is the small
elastic buffer between the two clocks.

1. Skew: lane ``p`` is delayed by ``skew[p]`` words.
2. Slip: ``r[n] = ({w[n], w[n-1]} >> (16 - slip[p]))[15:0]``, serial order bit 0 first.
3. Stuck lanes: forced to zero or to all ones.
4. Bit errors: one bit of one random lane is inverted.

A valid gap holds the queue for one receive cycle and drives ``phy_rx_valid`` low, which delays every lane by
one word. Gaps add to the latency, because the transmitter never pauses.

.. list-table:: PHY knobs
   :header-rows: 1
   :widths: 22 14 64

   * - knob
     - default
     - effect
   * - ``+phy_slip=N``
     - 0
     - slip of every lane in bits, ``-1`` draws each lane from 0 to 15
   * - ``+phy_skew=N``
     - 0
     - each lane is delayed by a random 0 to ``N`` words (``N`` up to 3)
   * - ``+phy_latency=N``
     - 2
     - a word appears at the receiving port on the first receive clock edge at least ``N`` - 1/2 cycles
       after the edge that sent it
   * - ``+phy_gap_ppm=N``
     - 0
     - probability of a valid gap per receive cycle, in parts per million
   * - ``+phy_error_ppm=N``
     - 0
     - probability per word of a single bit error, in parts per million (a test can raise it at any time)
   * - ``+phyD_stuck_zero=H``, ``+phyD_stuck_one=H``
     - none
     - 18-bit hexadecimal masks of lanes stuck at zero or one in direction ``D`` (a test can add lanes at any
       time)

Before these faults, the words a die sends pass a decoder of the transmit side (see Wire checker), which can
invert one CRC bit of one chosen flit in its last beat. The receiver then drops exactly that flit. The slips and
skews drawn are printed at the start of the run. A corruption rate of one flit in a hundred
needs about 2,800 ppm, because a flit takes four words and two of the 18 lanes carry no flit data.

Fabric models
-------------

A stream source sends packets of ``min_bytes`` to ``max_bytes`` bytes with random data. TKEEP is all ones
except on the last beat, where it holds the packet's remaining bytes from byte 0. The source raises TVALID with
a set probability per cycle and holds the beat until it is taken. A test can pause a source in the middle of a
packet. The beat is prepared while the die is in reset and offered from the moment reset is released. A sink
drives TREADY from its own random pattern or from a pattern shared by all sinks of its die.

When its die is reset in the middle of a packet, a source leaves that packet unfinished and starts a new one
after reset. When its die is reset, the manager model drops every request it holds and the model forgets them.
The manager model prepares its requests in reset as well, so they are offered from the cycle reset ends. It
draws FIXED, INCR and WRAP bursts of every size from 1 to 32 bytes. INCR lengths step through 1 to 256 beats on
three quarters of the INCR bursts, FIXED lengths through 1 to 16 and WRAP lengths through 2, 4, 8 and 16. Bursts
never cross a 4 KB boundary. Addresses may be unaligned, IDs are random within a set range, and a set share of W
beats has partial strobes. Write data is queued at once, while an AW can be held back for up to 63 cycles, so W
can lead AW. At most 36 reads and 36 writes are in flight, a little above the port's limit of 32, so that the
limit is reached. A new transaction never overlaps an outstanding write, and a write never overlaps any
outstanding transaction, because the order of such accesses is free at the far fabric. The model also counts the
transactions outstanding at the port, from the address handshake to the last R beat or the B taken, and reports
an error when there are more than 32 of either kind. For rate tests the model can instead issue only writes or
only reads, all INCR bursts of one length and size with full strobes and no AW hold-back, each on the next 4 KB
page of the first megabyte, so the bursts never overlap and every response is OKAY.

The memory model accepts AW, W and AR with random ready, writes into a 4 MB memory in the C model, and
returns B and R after a random delay. It picks a random ID among the pending responses and takes that ID's
oldest, so responses of different IDs come out of order and R beats of different IDs interleave beat by beat.
A test can have it return reads as whole bursts in arrival order instead.
Bits 21:20 of the address select the response code: 1 gives SLVERR and 2 gives DECERR for the whole burst,
and such writes leave the memory unchanged. Every AW, AR and W beat that reaches a manager port is compared
with the request that the far manager model issued, including lock, cache, prot, qos and region.

Reference model
---------------

The reference model works at transaction level. For streams it keeps, per direction and channel, the queue of
packets that the source handed to the adapter, and compares every delivered beat with the head packet (data
within TKEEP, TKEEP, TLAST). For the manager ports it keeps a byte image of the far memory, updated when a
write is issued, and per ID the queue of outstanding transactions. Every B is compared for its response code,
and every R beat for data on its active byte lanes, response code and RLAST. A response that arrives for an
ID must belong to the oldest outstanding transaction of that ID, which checks the ordering per ID.

A test that cuts the session declares a loss window. Packets and transactions that are outstanding when the
window opens, or that start inside it, may then be lost: a packet may be missing or end with the abort beat
(TLAST and TUSER set, TKEEP and TDATA zero), and a transaction may end with SLVERR. The bytes of a write that
ended with SLVERR become unknown and are not compared by later reads. Outside a loss window the model accepts
no loss, no TUSER and no error response that the memory did not give.

The fault tests predict each cut instead of declaring a window. They enable only the session-lost interrupt,
and a rising ``irq`` of a die tells the model that the die has cut its session. The model then applies the
following rules, with a slack of 8 cycles around the cut for the pipeline between the cut and the interrupt.

- Every transaction accepted at the subordinate port of that die before the cut must answer SLVERR in every
  response beat first offered after the cut. One accepted within the slack may end either way, and one accepted
  later must complete normally.
- Every stream packet that the die has started, or that is on its way to the die, may be missing or end with the
  abort beat. A packet that was partly delivered must end, either whole or with the abort beat. The rest of a
  packet that the source was still sending is dropped, and the next packet must arrive exactly.
- Requests of either die still on their way may be missing at the far manager port, and a burst started there
  may be finished with zero strobes.
- While the link of a die is failed, every transaction accepted at its subordinate port must end with SLVERR.
- A reset of a die drops its own packets and transactions, drops the packet it was delivering, and no packet that
  the other die started before its own cut may be delivered after the reset.

A test can mark one beat of a queued stream packet as read from an uncorrectable receive buffer word. The beat is
named by its index among the beats that the source handed over, counted from the start of the test. With a bad
data qword the packet must arrive whole, with TUSER on its TLAST beat only, and that qword of the beat is not
compared. With a bad tag the packet must end at that beat with the abort beat, and the rest of it is dropped, so
the next packet must start exactly. The model counts the marked packets and those that arrived as predicted, and a
marked packet that never arrives is a mismatch.

The model records the time a response was first offered and the time of the last W beat, so it also measures
how long a failed link takes to answer.

Wire checker
------------

The wire checker sees the words that the receiving die sees, after the PHY faults. It has its own word
aligner per physical lane, which locks on eight consecutive alignment words at one offset. It takes the
deskew marker only directly after an alignment word, and 8 words after the first marker it maps the logical
lanes onto the lanes that showed a marker, in order. It then descrambles every logical lane from its seed,
builds beats and flits, and checks each flit's CRC with zlib's ``crc32``. A flit whose CRC field is the inverse
of the CRC is counted apart. It counts good and bad flits, IDLE and DATA flits, new and replayed sequence
numbers, NAKs, acknowledge advances and credit reports per channel, and the share of the flit bytes taken by
non-zero payload qwords (segment headers, data and flags). It flags an IDLE flit with a non-zero payload or a
good flit with a reserved type or reserved header bits set. When half of the lanes show alignment words
again, it returns to the marker search for the next training.

The decoder of the transmit side sees the words of each die before the PHY, without slip or skew. It takes the
lane map from the lanes that send the marker, descrambles the flits, and follows the sequence numbers: it counts
new and replayed DATA flits, replays and replays restarted before they reached the newest flit (a NAK during a
replay), flits sent with an inverted CRC, and sessions, a session being the first DATA flit after a cut, which
must carry sequence 0. It keeps the flit count at which each replay slot was last written, so a test knows
whether an upset word was written again. A test can ask it to corrupt the first transmission of a sequence
number, a given flit of the next replay, or the next flit that carries a NAK.

Upset injector
--------------

One injector module per build (``tb_upset_ms``, ``tb_upset_s4``) is placed in the testbench top and serves
every test that upsets state. Both modules include ``tb_upset_top.svh``, which holds the registers and RAMs
common to the builds, and add their own stream channels and, on MS, the AXI4 bridges. Each register is a site
named by a unit and an index within the unit, and each RAM by a word kind and an index. The site list is given
in the upset injection section of the verification plan.

.. list-table:: Injector tasks and functions
   :header-rows: 1
   :widths: 36 64

   * - task or function
     - effect
   * - ``hit(die, unit, index, copy, bit)``
     - forces copy ``copy`` of the register with bit ``bit`` (modulo its width) inverted, releases it 1 ns later
       and returns after 2 ns, so the copy keeps the value until the design next writes it
   * - ``flip(die, kind, index, address, mask)``
     - inverts the bits of ``mask`` in word ``address`` of the RAM model and returns after 1 ns
   * - ``post_hit``, ``post_flip``
     - the same, made on the next falling edge of the die's clock while the caller goes on, and counted in
       ``applied[die]``
   * - ``registers(unit)``
     - the number of register sites of a unit on one die
   * - ``check_sites(faults)``
     - appends a line to ``faults`` for every fault of the site list (see below)

``hit`` and ``flip`` must be called on a falling clock edge, so no clock edge falls inside the force. Both
check that exactly one site took the request and report an error otherwise. Each die has its own request
variables and events, so requests of the two dies can overlap. A register is forced through the ``TB_UPSET``
macro of ``tb_upset.svh``, which the unit testbenches share. A RAM word is written rather than forced,
because a forced array word needs a constant index and thus one force statement per word. Both leave the
upset in place until the design writes the register or the word again.

A ``ptd_tmr_reg`` is declared as a site with ``TB_UPSET_SITE``, and the reset synchronizer and the link state
machine, whose copies are plain registers of their own modules, with ``TB_UPSET_COPIES``. Every site records
its unit and index at time zero, and these records give ``registers(unit)``. The bench file lists add
``tb_voted_probe``, which is bound into every ``ptd_tmr_reg`` of the design, and ``TB_UPSET_SITE`` marks the
probe of its register. One nanosecond after time zero each probe counts itself in ``tb_pkg`` and reports its
path when it has no mark or more than one. ``check_sites`` then reports those paths, a design without any
probe, a number of marks that differs from the number of probes, and a unit whose indices on either die do not
run from 0 to one less than its count. A register site for a path that does not exist stops the build.

The width of a design register is never taken with ``$bits`` of its hierarchical path in a constant expression
(a localparam or a part-select bound). Verilator 5.052 then gives the variable of that path the width from the
module's default parameters, in every instance of the module. A localparam with ``$bits`` of
``u_retry_tx.u_window.copy0_q``, for example, makes ``copy0_q`` of every ``ptd_tmr_reg`` one bit wide in the
Verilator build. The mismatch counters then count from reset, and a single forced copy can change the vote. The
macro therefore lets the force truncate its word, and the link state is voted from copies declared with the
state type of the link state machine package.

Passing a test
--------------

A test passes when the final line reads ``TEST PASSED``, followed by the number of checks that ran. A test that
ran fewer checks than it plans fails. Passing requires that no assertion fired, that every
channel that sent traffic delivered at least one packet, that every active manager model compared responses
and far requests, that both directions carried good flits without protocol errors (and no bad flit in a test
that injects no fault), that every model queue is empty, and that no mismatch was found. A watchdog in
cycles (``+cycles``) ends a hung test with ``TEST FAILED``. Every test has a fixed seed and starts the design
from a random state.

The reset check skips the first clock edge after power-up. With a random start state, a flop whose reset
comes from a synchronizer that starts at zero sees no reset edge in simulation, so it clears only at the first
clock edge. Later resets are checked from their first edge.

Tests
-----

Every test runs on both builds, except the memory-mapped one. All of them use a random slip on every lane and
a random skew of up to three words.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - checks
   * - ``top_train``
     - the link reaches the active state on both dies, STATUS, TX_LANES and RX_LANES read all 18 lanes good,
       and a short run of traffic on every channel is delivered
   * - ``top_repair1``, ``top_repair2``
     - one or two random data lanes per direction are stuck at a random level, the link trains onto the
       spares, RX_LANES of the receiver and TX_LANES of the transmitter both read the broken lanes cleared,
       and the repair counter is non-zero on both dies
   * - ``top_stream_one``, ``top_stream_one_bp``
     - 150 random packets of 64 to 4,096 bytes on stream 0, without and with backpressure (TVALID 70%,
       TREADY 40%)
   * - ``top_stream_all``, ``top_stream_all_bp``
     - 60 packets on every stream channel in both directions, without backpressure (and with valid gaps) and
       with backpressure
   * - ``top_goodput``
     - every stream channel busy with packets of 64 to 4,096 bytes, no backpressure: the delivered payload over
       20,000 cycles against 32 bytes per cycle must be at least 85% in each direction, and the lower figure is
       printed as ``goodput``
   * - ``top_goodput_one``
     - stream 0 on MS and stream 2 on S4 (channel 2 in both builds) busy alone with packets of 64 to 4,096
       bytes in both directions, every other channel idle and no backpressure: the delivered payload over
       20,000 cycles must be at least 85% of 32 bytes per cycle in each direction, and both figures are printed
   * - ``top_axi_ms``
     - 600 transactions per die with every burst type and length, IDs 0 to 7, 30% partial strobes, random
       ready and valid at 80%, and responses out of order from the memory; the port must reach exactly 32
       reads and 32 writes outstanding, and W must lead AW on some writes
   * - ``top_axi_rate_ms``, ``top_axi_rate_256_ms``
     - both dies issue INCR bursts of 128 beats of 32 bytes, or of 256 beats of 16 bytes, with IDs 0 to 63 and
       up to 32 outstanding; first writes, then reads that the far memory interleaves beat by beat, then reads
       that it returns whole, each alone and then beside stream 0 at full rate in both directions. Every W beat
       at the far port and every B and R beat is compared with the model and must be OKAY, the beats counted
       must equal the bursts issued times their length, and nothing may stay outstanding. W beats per cycle at
       the far manager port and R beats per cycle at the subordinate port are printed for each window of
       10,000 cycles. No rate is required, but a window without a beat fails
   * - ``top_credit_pair``
     - streams 0 and 1 busy while both sinks of a die share one TREADY pattern, so both channels free
       credits in the same cycles; each channel must move at least 6,400 bytes in every window of 1,000
       cycles
   * - ``top_pause``
     - stream 0 at full rate, first alone, then beside stream 1 at 50% TVALID, then beside a source paused in
       the middle of a packet (stream 2, or stream 1 on MS); the streams that still send must keep 90% of the
       full-rate stream's rate alone
   * - ``top_short``
     - 400 back-to-back packets of 1 to 64 bytes on every channel, and on MS 400 back-to-back single-beat
       writes per die with immediate B responses
   * - ``top_idle_stuck``
     - with only IDLE flits on the lanes, a used lane of direction 0 is stuck at zero: a die must leave the
       active state, or count a retrain, within 2,048 cycles, both must be active again within 20,000 cycles
       with the lane removed from the masks, and traffic then passes
   * - ``top_reset_first``
     - every stream source and manager offers a transfer, and an APB read of ID starts, from the moment reset
       ends; no ready is high in reset, and every transfer completes correctly
   * - ``top_reset_die``
     - with both dies idle, die 1 is reset; die 0 must set the session-lost bit, both must train again with a
       new session, and traffic on every channel is then delivered
   * - ``top_loss_traffic``
     - with every channel busy, three lanes of direction 0 are stuck, so the link fails and the session is
       cut; both dies must reach the failed state with the session-lost bit set, and after the lanes are freed
       and the retrain bit is written, a new session must carry traffic again. Within the loss window a
       packet may be lost or end with the abort beat, and a transaction may end with SLVERR
   * - ``top_credit_rtt_s4``
     - stream 0 at full rate with a probe bound into the transmit arbiter that times every entry from its
       grant to the credit report that returns it; the worst round trip plus one 8-beat segment must fit the
       ``RX_DEPTH``-entry buffer (white-box)
   * - ``top_bit_errors``
     - goodput is measured error-free, then with one flit in a hundred corrupted in each direction; no
       packet may be lost, no session may be cut, and the goodput with errors must be at least 70% of the
       error-free figure (both are printed)
   * - ``top_upset``
     - every channel busy with random backpressure while single upsets go into random copies of every voted
       register of both dies, and single-bit errors into stored buffer and replay words (white-box, see the
       upset injection section of the verification plan); delivery must be exact, and the upset, mismatch
       and correction counters must equal the injected upsets
   * - ``top_upset_sites``
     - the link trains, and every ``ptd_tmr_reg`` of both dies must have exactly one site in the upset
       injector

The fault tests below run every channel with random packets of 64 to 4,096 bytes, sinks ready 70% of cycles,
sources valid 80%, and on MS reads and writes with IDs 0 to 63 and 32 of each outstanding.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - checks
   * - ``top_replay_upset``
     - single upsets in random words of live and acknowledged replay slots under traffic and while the traffic
       winds down; a flit corrupted on the wire and, when its NAK reaches the sender, a single upset in a word
       of that flit, which the replay must correct (replayed-word counter); double upsets in acknowledged slots;
       with the link idle, single and double upsets in idle slots, which the scrubber must count within 8,192
       cycles; then the slot of the double upset is written again and replayed. No session may be cut
   * - ``top_replay_double``
     - the same timing with a double upset: the flit must go out with its CRC inverted, both dies must set the
       loss bit, raise the interrupt and count the loss, a new session must start at sequence 0, and the model
       predicts every error; once from each die
   * - ``top_replay_banks``
     - with the scrubber walk stopped, a flit corrupted on the wire and, when its NAK reaches the sender, a single
       and then a double upset in its word of each of the four replay banks, on each die. Every counter named
       for a single error must step by exactly one on its die and no other may move, and each double must cut
       the session as in ``top_replay_double``
   * - ``top_tmr``
     - one copy of the link state machine upset at random cycles in every step of the first training and of a
       retrain, and in the active state; one copy of the retry window upset 40 times under bit errors; each
       training must take one attempt and at most 7,936 cycles, each copy's mismatch counter must count at
       least its upsets and a copy never upset none, and no session may be cut
   * - ``top_tmr_window``
     - the same, and the counter of voted-register mismatches (``COUNT[21]``, ERR_STATUS bit 10) must count the
       window upsets
   * - ``top_nak_wrap``
     - in each direction, the first transmissions of sequence 255 and of 0 corrupted, and the NAK and the replay
       from that flit checked; then a NAK lost on the wire and the second flit of the long replay that follows
       corrupted, so a NAK arrives during the replay and restarts it
   * - ``top_watchdog_retrain``
     - a lane stuck in the HELLO, lane test, deskew and link-up steps of a retrain, right after it, and while the
       watchdog counts when the retrain is requested; then a die reset and a lane stuck while the link trains
       after that loss; each time the link must be active with the lane out of both masks within 20,000 cycles
   * - ``top_watchdog_report``
     - the same for a lane stuck in the lane report step
   * - ``top_repair_second``
     - a lane stuck, and a second one in the lane test (MS) or deskew step (S4) of the repair training; the link
       must end active on both spares; a third lane then fails the link, and while it is failed every stream
       input must stay held off and, on MS, every new request must be answered with SLVERR within 256 cycles of
       the response channel being free; then a new session
   * - ``top_reset_traffic0``, ``top_reset_traffic1``
     - die 0 or die 1 reset for 20 to 60 cycles at a random point of a cycle; no ready output may be high in
       reset, every stream input, AW, W and AR must be offered in the first cycle after it and an APB read of ID
       must start there, the other die must see a loss, and a new session must carry later traffic exactly
   * - ``top_payload_upset``
     - one bit at a time inverted in a live payload code register between the fabric pins of the two dies
       (white-box, see the payload code register section of the verification plan); every flip must be
       corrected and counted once, in ``CNT_REPLAY_CORRECT`` or ``CNT_BUFFER_CORRECT`` as the specification
       places it, delivery must be exact and no session may be cut
   * - ``top_ecc_stream``, ``top_ecc_ingress``, ``top_ecc_mm_receive_ms``, ``top_ecc_manager_ms``
     - one or two bits flipped in a waiting word of a stream receive buffer, a stream ingress buffer, a request or
       response buffer of MS or an array of the AXI4 manager bridge (white-box, see the buffer code word section
       of the verification plan); a single error must be corrected and counted once, a double error in a stream
       receive buffer must mark or end its packet with TUSER while the session goes on, and any other double
       error must be a loss
   * - ``top_stuck_traffic``
     - a used lane stuck while only the other direction carries traffic, then a lane stuck under full traffic;
       detection within 2,048 cycles and active and repaired within 20,000, both printed
   * - ``top_session_link_up_ms``, ``top_session_link_up_s4``, ``top_session_link_up_timeout_s4``
     - a die takes DATA from its peer in a LINK_UP step that ends without a session, because the peer is reset
       meanwhile or the step times out; the new session must start with the acknowledge at 255 and every
       credit count at the free space, and must deliver every packet
   * - ``top_session_cut_crc_s4``, ``top_session_fail_crc_s4``
     - a LOSS from the peer while both dies run the lane test of a retrain, and a link that fails with the
       session held and trains again on a retrain write; the flit stream after each must carry only good flits
   * - ``top_session_report_s4``
     - the first attempt of a retrain fails in DESKEW, and die 0 receives die 1's LANE_REPORT request of that
       attempt in the HELLO step of the next one; die 0 must drop and count it, and take the mask of die 1's
       report of the new attempt
   * - ``top_pause_head_ms``, ``top_pause_head_s4``
     - sources that hold after the first 1 to 12 beats of a 20-beat packet, and on MS writes that hold after
       1 to 6 W beats; every beat held must leave within 256 cycles while the source holds
   * - ``top_slverr_waiting_ms``, ``top_slverr_fair_ms``
     - die 1 held in reset, so the link of die 0 fails without a session, with six requests taken during
       training or none; every request must complete with SLVERR within 256 cycles of its handshake or of a
       write's last W beat, whatever its ID
   * - ``top_ack_in_replay_s4``
     - IDLE flits corrupted after DATA flits so that acknowledges overtake the replay of a NAK, at least four
       times; replayed flits must follow in sequence order, and no flit that acknowledges covered 16 cycles
       before it started may be replayed

Results
-------

The README's measured results give the measured figures, each with the test that measured it. The burst rates count
data beats, whatever their width, against one beat per cycle, and have no target. A 16-byte W beat carries a flag
qword for its partial strobes, which explains the lower write rate of the 256-beat bursts. R beats that the far
memory interleaves across IDs travel in segments of one beat, because a segment carries one ID, which explains the
lower rate of interleaved reads.
