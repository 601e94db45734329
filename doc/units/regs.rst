Register file
=============

``ptd_regs`` is the APB completer of the adapter. It holds the control registers, shows the link status,
collects error events into a sticky status register with an interrupt, and keeps 22 event counters. The
parameter ``BUILD_S4`` (0 for MS, 1 for S4) appears in ``VERSION``. Software uses the offsets, fields and
counter indices of ``sw/ptd_regs.h``, which match ``ptd_pkg``.

APB port
--------

The port is APB4 with 32-bit data, a 12-bit byte address and byte strobes. Every transfer completes in its
first access cycle. PREADY is a flop that is low during reset and in the first cycle after it, and high from
then on.

An access is decoded on the full address, so an offset that is not listed below, including one that is not a
multiple of four, is unmapped. An unmapped access completes with PSLVERR, a read of it returns zero and a write
has no effect. PRDATA is zero except in the access cycle of a read of a mapped register. A write to a read-only
register is ignored without an error.

A write changes only the byte lanes whose PSTRB bit is set. This holds for the RW registers and for the
write-one-to-clear bits of ``ERR_STATUS``. A counter is cleared by any write to its address, whatever the data
and the strobes.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 10 44

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Field
   * - 0x000
     - ``ID``
     - [31:0]
     - RO
     - 0x50544432
     - identification
   * - 0x004
     - ``VERSION``
     - [7:0]
     - RO
     - 0x01
     - version
   * -
     -
     - [8]
     - RO
     - ``BUILD_S4``
     - build, 0 MS, 1 S4
   * - 0x008
     - ``CTRL``
     - [0]
     - RW
     - 1
     - link enable
   * -
     -
     - [1]
     - W
     - 0
     - retrain, a write of 1 gives one pulse on ``reg_retrain``, reads 0
   * -
     -
     - [2]
     - RW
     - 1
     - scrubber enable
   * - 0x00C
     - ``WATCHDOG``
     - [15:0]
     - RW
     - 1024
     - watchdog period in cycles
   * - 0x010
     - ``NAK_TIMEOUT``
     - [15:0]
     - RW
     - 256
     - NAK repeat time in cycles, values below 64 are not supported
   * - 0x014
     - ``REPLAY_TIMEOUT``
     - [15:0]
     - RW
     - 384
     - replay timeout in cycles, values below 64 are not supported
   * - 0x018
     - ``MAX_SEGMENT``
     - [3:0]
     - RW
     - 8
     - maximum segment length in beats
   * - 0x020
     - ``STATUS``
     - [3:0]
     - RO
     - 0
     - link state (``link_state_e``)
   * -
     -
     - [4]
     - RO
     - 0
     - session held
   * -
     -
     - [11:8]
     - RO
     - 0
     - training attempt
   * - 0x024
     - ``TX_LANES``
     - [17:0]
     - RO
     - 0
     - good-lane mask of the last LANE_REPORT step, the peer's
   * - 0x028
     - ``RX_LANES``
     - [17:0]
     - RO
     - 0
     - good-lane mask of the last LANE_REPORT step, this die's
   * - 0x030
     - ``ERR_STATUS``
     - [10:0]
     - W1C
     - 0
     - sticky error bits
   * - 0x034
     - ``INT_ENABLE``
     - [10:0]
     - RW
     - 0
     - interrupt enable per ``ERR_STATUS`` bit
   * - 0x100 + 4n
     - ``COUNT[n]``
     - [31:0]
     - RO, write clears
     - 0
     - counter ``n``, n = 0 to 21

Bits not listed read as zero and ignore writes. The reset values of ``STATUS``, ``TX_LANES`` and
``RX_LANES`` are those of the link state machine, which drives them directly.

``MAX_SEGMENT`` reads back the value written, but ``reg_max_seg`` is clamped to 1 to 8: a value of 0 gives 1
and a value above 8 gives 8. A write applies to segments granted after it.

``reg_retrain`` is high for exactly the cycle after the access that writes 1 to bit 1 of ``CTRL``.

Error status and interrupt
--------------------------

An ``ev_reg_err`` pulse sets its bit of ``ERR_STATUS``, and the bit stays set until software writes 1 to it.
When a bit is cleared and its event arrives in the same cycle, the bit stays set. ``irq`` is a flop that holds
the OR of the ``ERR_STATUS`` bits whose ``INT_ENABLE`` bit is set, so it follows a change of either register
one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Name
     - Event
   * - 0
     - ``ERR_LOSS``
     - session lost
   * - 1
     - ``ERR_LINK_FAILED``
     - link failed
   * - 2
     - ``ERR_UNCORRECTABLE``
     - uncorrectable memory word
   * - 3
     - ``ERR_CRC``
     - flit CRC error
   * - 4
     - ``ERR_TMR``
     - TMR copy mismatch
   * - 5
     - ``ERR_SIDEBAND``
     - sideband error
   * - 6
     - ``ERR_KEEP``
     - TKEEP rule broken on a stream input
   * - 7
     - ``ERR_LINK_UP``
     - link up
   * - 8
     - ``ERR_RETRAIN``
     - retrain
   * - 9
     - ``ERR_CORRECTED``
     - corrected payload word
   * - 10
     - ``ERR_UPSET``
     - upset in a voted register outside the link state machine

Counters
--------

Each counter is 32 bits wide and stops at 0xFFFFFFFF. Counters 7 and 20 add the number of decoder events of a
cycle (``ev_reg_uncorrected`` and ``ev_reg_corrections``, 0 to 15), which ``ptd_link_core`` sums into a register
one cycle before the add. Every other counter adds one ``ev_reg_count`` pulse per cycle. A write to the counter
clears it. Events in the cycle of the clearing write are counted, so the counter then reads their number.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - n
     - Name
     - Counts
   * - 0
     - ``CNT_CRC_ERROR``
     - flits received with a CRC error
   * - 1
     - ``CNT_NAK_SENT``
     - NAKs sent
   * - 2
     - ``CNT_NAK_RECEIVED``
     - NAKs received
   * - 3
     - ``CNT_REPLAY``
     - replays started
   * - 4
     - ``CNT_RETRAIN``
     - retrains
   * - 5
     - ``CNT_LANE_REPAIR``
     - trainings that repaired lanes onto spares
   * - 6
     - ``CNT_SCRUB_CORRECT``
     - replay-buffer words corrected by the scrubber
   * - 7
     - ``CNT_UNCORRECTABLE``
     - uncorrectable words, one per decoder and cycle, summed over the decoders
   * - 8 to 10
     - ``CNT_TMR_MISMATCH0`` to ``2``
     - cycles in which TMR copy 0, 1 or 2 differed from the vote
   * - 11
     - ``CNT_SB_ERROR``
     - sideband messages dropped
   * - 12 to 15
     - ``CNT_LOSS_VC0`` to ``3``
     - cuts that found beats of channel 0 to 3 in its input not yet sent or in its receive buffer not yet at the
       output port, and uncorrectable stream buffer entries
   * - 16
     - ``CNT_REPLAY_CORRECT``
     - beats sent, new or replayed, in which the retry transmitter corrected a word
   * - 17
     - ``CNT_TRAIN_ATTEMPT``
     - training attempts
   * - 18
     - ``CNT_FLIT_SENT``
     - flits sent
   * - 19
     - ``CNT_FLIT_RECEIVED``
     - flits received with a good CRC
   * - 20
     - ``CNT_BUFFER_CORRECT``
     - payload words corrected by a buffer, the unpacker or a bridge, one per decoder and cycle, summed over the
       decoders
   * - 21
     - ``CNT_UPSET``
     - cycles in which a copy of a voted register outside the link state machine differed from the vote

Upset protection
----------------

Every register that holds control state is a ``ptd_tmr_reg``, with three copies, a majority vote and a reload
of the vote into every copy in each cycle. An upset of one copy therefore never reaches an output, and the
copy is repaired at the next edge.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Instance
     - Width
     - Holds
   * - ``u_ready_reg``
     - 1
     - PREADY
   * - ``u_ctrl_reg``
     - 2
     - ``CTRL`` link enable and scrubber enable
   * - ``u_retrain_reg``
     - 1
     - ``reg_retrain`` pulse
   * - ``u_watchdog_reg``
     - 16
     - ``WATCHDOG``
   * - ``u_nak_timeout_reg``
     - 16
     - ``NAK_TIMEOUT``
   * - ``u_replay_timeout_reg``
     - 16
     - ``REPLAY_TIMEOUT``
   * - ``u_max_segment_reg``
     - 4
     - ``MAX_SEGMENT``
   * - ``u_int_enable_reg``
     - 11
     - ``INT_ENABLE``
   * - ``u_err_status_reg``
     - 11
     - ``ERR_STATUS`` sticky bits
   * - ``u_irq_reg``
     - 1
     - ``irq``

The 22 counters (704 flops) are plain, because an upset there changes a statistic and nothing that the link
does. They are cleared by ``voted_n``, so a transient on one copy net, which the mismatch counters must record,
leaves them alone. PRDATA and PSLVERR are combinational. The voted registers take 237 flops.

A mismatch of any copy of these registers is ORed with ``ev_reg_count[CNT_UPSET]`` and
``ev_reg_err[ERR_UPSET]``, so ``CNT_UPSET`` counts the cycles in which a copy anywhere outside the link state
machine, the register file included, differs from its vote. An upset of the register file and an upset
elsewhere in the same cycle are counted once.

C header
--------

``sw/ptd_regs.h`` defines ``PTD_REG_*`` offsets with ``PTD_REG_COUNT(n)``, a ``_SHIFT`` and ``_MASK`` pair for
every field, the reset values, the link states ``PTD_LINK_*``, the error bits ``PTD_ERR_*`` and the counter
indices ``PTD_CNT_*``. ``PTD_FIELD_GET`` and ``PTD_FIELD_SET`` extract and place a field by its name.

Assertions
----------

``ptd_regs_chk`` is bound to the register file (``rtl/ctrl/chk.f``).

.. list-table::
   :header-rows: 1
   :widths: 100

   * - Property
   * - a setup phase is followed by an access phase, and a transfer keeps its address, direction, data and
       strobes until it completes
   * - PREADY is high from the second cycle after reset
   * - PSLVERR only in an access cycle, PRDATA zero outside a good read
   * - ``reg_retrain`` lasts one cycle and ``reg_max_seg`` stays within 1 to 8
   * - ``irq`` equals the OR of the enabled status bits of the cycle before

Verification
------------

The unit test ``regs`` drives two instances (MS and S4) with an APB driver and compares every read with a
register model written from the map above. Both instances start from a random state, and the test reaches every
line of ``ptd_regs`` in the line coverage of Verilator. The test ``regs_header`` compares every constant of
``sw/ptd_regs.h`` with ``ptd_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Checked
   * - reset
     - PREADY low in reset, every register and every control output at its reset value, ``VERSION`` of both
       builds
   * - status
     - ``STATUS``, ``TX_LANES`` and ``RX_LANES`` for random inputs
   * - read and write
     - every RW register with full and random strobes, the control outputs after each write, writes to RO
       registers ignored
   * - ``MAX_SEGMENT``
     - the values 0 to 15 read back and clamp
   * - ``CTRL``
     - enable and scrub bits, the retrain pulse count, retrain reads 0
   * - unmapped
     - twelve addresses including unaligned ones, reads and writes give PSLVERR, reads give 0, writes change
       nothing
   * - ``ERR_STATUS``
     - set by events, cleared by writes of 1 per byte lane
   * - interrupt
     - ``irq`` after random enables, events and clears
   * - counters
     - 200 cycles of random events, two decoder events in one cycle counted as two, 100 cycles of random sums of
       0 to 14, clear by write, saturation at 0xFFFFFFFF by single events and by sums, clear and event in one
       cycle
   * - upsets
     - about 2,000 upsets, one copy of one voted register at a time in about one cycle of three, under 2,000
       random APB accesses and random events, every register and every copy hit, ``CNT_UPSET`` equal to the
       number of upsets and ``ERR_UPSET`` set

During the whole test a third instance, which is never upset, runs in lockstep with the MS instance. It sees
every upset as an ``ev_reg_count[CNT_UPSET]`` and ``ev_reg_err[ERR_UPSET]`` event of the same cycle, so every
output of the two instances, PRDATA and ``irq`` included, must agree in every cycle.

Upset paths
~~~~~~~~~~~

The test upsets ``u_ms.<instance>`` for every instance of the table in `Upset protection`_.
