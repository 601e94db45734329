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

``make test`` runs the suite in ``dv/suite`` on both simulators. A test passes only when the simulator exits
cleanly, the log holds ``TEST PASSED``, and no error or assertion message appears. A test that checks nothing
fails. A test listed as a known issue carries an ``xfail`` line with its reason and is reported, not counted.

The retry and acknowledge protocol is model-checked outside the suite by ``make model`` (see the model section
of the architecture document).

Reference model
---------------

The C reference model (``dv/model``) works at transaction level. It records every stream packet and every AXI4
request as the drivers send them, and answers each delivered beat or response with the expected one. It predicts
the error outcomes of a loss: a stream packet cut by a loss ends with TUSER set, and every AXI4 transaction
outstanding at a cut completes with SLVERR. It does not model timing, credits or the flit stream, which the wire
checker and the assertions cover. The wire checker aligns, deskews and descrambles the lanes itself and checks
the CRC of every flit with zlib.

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
   * - watchdog on stalled acknowledges and on missing good flits, retrain with resume
     - ``link_watchdog``, ``retry_resume``
   * - peer reset seen as a HELLO in the active state
     - ``link_reset``, ``top_reset_die_*``
   * - sideband CRC errors
     - ``link_sberr``
   * - TMR upsets in one copy of the link state machine
     - ``link_tmr``
   * - error-free replay path and throughput
     - ``retry_stream``
   * - CRC errors and dropped flits in both directions
     - ``retry_errors``, ``retry_stress``, ``top_bit_errors_*``
   * - NAK at the sequence wrap
     - ``retry_wrap``
   * - NAK arriving mid-replay, lost NAK
     - ``retry_midreplay``
   * - upset in the very word being replayed, single and double
     - ``retry_ecc``
   * - scrubber correction, pass time, poisoned slot, starved scrubber, write-back races
     - ``retry_scrub``, ``retry_scrub_starve``, ``retry_scrub_race``
   * - upsets in the triplicated sequence state
     - ``retry_upset``
   * - session cut in the retry pair
     - ``retry_cut``
   * - segments, flag qwords, padding and all channels against a model
     - ``flit``, ``flit_seed11``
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
   * - long INCR bursts with 32 outstanding, alone and beside a full-rate stream, and their throughput
     - ``top_axi_rate_ms``, ``top_axi_rate_256_ms``
   * - goodput at one flit in 100 corrupted of at least 70% of error free
     - ``top_bit_errors_*``
   * - two channels freeing credits in the same cycles (R1)
     - ``flit``, ``top_credit_pair_*``
   * - slow and pausing sources beside a full-rate channel (R6)
     - ``stream``, ``top_pause_*``
   * - back-to-back short packets and B responses (R7)
     - ``top_short_*``
   * - an access on every port in the first cycle after reset
     - ``top_reset_first_*``
   * - a reset of one die while the other is idle, and under traffic
     - ``top_reset_die_*``, ``top_loss_traffic_*``

Cover points
------------

The following cover points are part of the plan. They are not yet collected as covergroups, so whether the
tests reach each of them is not measured yet.

- every training step timing out, and each attempt count up to the failed state
- a NAK for every sequence number modulo 32, and at the wrap from 255 to 0
- a NAK arriving in each beat of a replay, and a replay timeout with a full window
- a single and a double error in each of the four banks during replay and scrubbing
- every channel with its credits at zero, and a segment of every length from 1 to 8
- a segment header in each of the 15 payload positions of a flit, and padding in each position
- a flag qword after every beat position, for W and R
- a stream buffer full at a cut, and a cut with no open packet
- every AXI4 burst type with lengths 1, 2, 16 and 256, and 32 outstanding reads and writes
- a cut with reads, writes and write data outstanding on the subordinate port

Not yet covered
---------------

- Line and branch coverage, formal proofs and the mutant run are not yet part of CI.
- Upsets are injected into the link state machine, the retry sequence state, the replay buffer and the receive
  buffers. The packer, the unpacker's parser, the bridges' trackers and the ingress pointers are not protected
  and not upset in any test.
- The synthesized netlist is not simulated.
- A reset of one die is tested with both dies idle (``top_reset_die_*``) and a loss under traffic is tested
  through stuck lanes (``top_loss_traffic_*``), but no test resets one die in the middle of traffic.
