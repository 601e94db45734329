Common unit
===========

The common unit contains the building blocks that the other units share: the
CRC-32 update, the SECDED codec, the FIFO, the synchronizers and the RAM
wrappers. Every block is parameterized and has no knowledge of the protocol.
The shared package ``ptd_pkg``, the TMR voter and the TMR register are also
placed in ``rtl/common`` and are described with the link state machine, except
for the reset nets of the TMR register, which are given below.

TMR register
------------

``ptd_tmr_reg`` takes the four reset nets of ``ptd_pkg::rst_tree_t`` on
``rst_n``. Copy ``k`` is cleared to ``RESET`` only by ``copy_n[k]``, in a
process of its own, and ``voted_n`` is not used. A transient that holds one net
low for ``n`` clock periods leaves ``q`` unchanged, and ``mismatch[k]`` is high
at ``n + 1`` edges when the register holds a value other than ``RESET``, and at
none otherwise. When one net is released a cycle after the other two, ``q``
follows the two released copies, and the late copy differs from the vote for
one cycle if the register loads a value other than ``RESET`` at the first edge.

The unit test ``tmr_reg`` holds a value and pulses each net alone for one, two
and three periods, pulses each net over a held ``RESET``, pulses ``voted_n``,
releases each net a cycle late after a full reset with a load at the first
edge, and then pulses random nets for 200 transients while the register loads
random values. ``q`` is compared with a plain reference register at every edge
and the mismatch cycles of each copy with the counts above.

CRC-32 update
-------------

``ptd_crc32`` advances a reflected CRC-32 state (polynomial 0x04C11DB7,
reflected form 0xEDB88320) over ``DATA_W`` bits in one combinational step.
Bytes are taken in ascending order (``data[7:0]`` first) and each byte is
taken bit 0 first. The block applies neither the initial value nor the final
inversion, so a message is checked by starting from ``32'hFFFFFFFF`` and
inverting the state after the last byte. The result then equals the zlib
``crc32`` of the same bytes.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``crc_in``
     - in
     - 32
     - state before ``data``
   * - ``data``
     - in
     - ``DATA_W``
     - bytes to add, byte 0 in bits [7:0]
   * - ``crc_out``
     - out
     - 32
     - state after ``data``

``DATA_W`` can be any multiple of 8. The flit path uses 256 for beats 0 to 2
and 224 for beat 3, which ends before the CRC field. Widths of 64 and 8 are
also tested.

The update is linear, so every output bit is the XOR of a fixed set of the
``DATA_W + 32`` input bits. The module finds these sets at elaboration time by
running the bit-serial update on symbolic inputs and then builds each output
as one flat XOR tree. At ``DATA_W = 256`` no output has more than 288 terms,
which is nine levels of two-input XOR gates, so one step is placed between
registers and a flit check takes one cycle per beat.

SECDED codec
------------

``ptd_secded_enc`` and ``ptd_secded_dec`` implement a Hsiao (72,64) code.
Both are combinational. The code word holds the data in ``code[63:0]`` and the
eight check bits in ``code[71:64]``.

Check bit ``i`` is the XOR of the data bits whose column has bit ``i`` set.
The columns are:

* data bits 0 to 55: the 56 patterns of weight 3, in ascending order of their
  lowest set bit, then the middle bit, then the highest bit (bit 0 has column
  ``8'h07``, bit 1 has ``8'h0B``, bit 55 has ``8'hE0``),
* data bits 56 to 63: ``8'h1F`` rotated left by 0 to 7 places,
* check bit ``i``: ``1 << i``.

Every row of the check matrix then contains exactly 27 ones. The encoder adds
no inversion, so the all-zero data word encodes to the all-zero code word.
A cleared RAM therefore holds valid code words, which the replay buffer
scrubber relies on.

The decoder forms the syndrome from the received code word and compares it
with every column.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - ``single``
     - ``double``
     - ``data``
   * - zero
     - 0
     - 0
     - received data
   * - equal to a data column
     - 1
     - 0
     - that bit inverted
   * - equal to a check column
     - 1
     - 0
     - received data
   * - any other value
     - 0
     - 1
     - received data


Every double error gives a non-zero syndrome of even weight and is reported on
``double``. Errors of three or more bits can give the column of a fourth bit
and are then miscorrected. ``single`` and ``double`` are never set together.

FIFO
----

``ptd_fifo`` is a first-word-fall-through FIFO built from flops. ``pop_data``
shows the oldest entry whenever ``empty`` is low, and ``pop`` removes it at the
clock edge. ``DEPTH`` need not be a power of two.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``flush``
     - in
     - 1
     - empties the FIFO, has priority over ``push`` and ``pop``
   * - ``push``, ``push_data``
     - in
     - 1, ``WIDTH``
     - writes one entry
   * - ``full``
     - out
     - 1
     - ``count == DEPTH``
   * - ``pop``
     - in
     - 1
     - removes the head entry
   * - ``pop_data``
     - out
     - ``WIDTH``
     - head entry, valid while ``empty`` is low
   * - ``empty``
     - out
     - 1
     - ``count == 0``
   * - ``count``
     - out
     - ``$clog2(DEPTH)+1``
     - entries held

A push while full or a pop while empty is a protocol error of the user. The
FIFO ignores such a request and the checker reports it. A push and a pop in
the same cycle are both carried out when neither is an error. A full FIFO
cannot accept a push in the cycle of a pop, and an empty FIFO cannot pass a
pushed word through in the same cycle. The storage flops have no reset. The
pointers and the count are control state and are held in one ``ptd_tmr_reg``,
whose copies are cleared by their own reset nets, and ``mismatch`` is high in a
cycle in which a copy differs from the vote. Neither build instantiates the
FIFO at present.

Synchronizers
-------------

``ptd_sync`` passes each bit of ``async_in`` through three chains of
``STAGES`` flops (at least two) that reset to zero, and votes the last stages
into ``sync_out``. Chain ``k`` is cleared by ``copy_n[k]``, so a transient on
one copy net or an upset in one chain is outvoted, and ``voted_n`` is not used.
No logic sits between the stages of a chain, because a voter there would take
part of the cycle that metastability needs to settle. The chains can resolve
one input change in different cycles, so they report no mismatch. The vote of
a single change moves once, when the second chain has resolved it. The bits
are synchronized independently, so a multi-bit value is only safe when at most
one bit changes at a time, or when it is held stable for longer than the
synchronizer delay and qualified by a synchronized flag.

``ptd_reset_sync`` drives the four reset nets of ``rst_tree_n``
(``ptd_pkg::rst_tree_t``). All four fall as soon as ``rst_n`` falls, and all
four rise on the second rising edge of ``clk`` after ``rst_n`` rises, or on
the third when a first stage resolves the release a cycle late.

It is built as three two-stage synchronizers (``copy0_q`` to ``copy2_q``, each
holding second and first stage) and a voter. The second stage of synchronizer
``k`` drives ``copy_n[k]``, and ``voted_n`` is the vote of the second stages.
Every first stage loads 1 and every second stage loads the vote of the first
stages, so an upset of one flop lasts one cycle. An upset first stage changes
no net. An upset second stage pulls its own copy net low until the next edge,
which clears one copy of each voted register and is outvoted, and never
reaches ``voted_n``. The three first stages may see the release one cycle
apart. Because all second stages load the same vote, they still change
together, and the four nets rise at the same edge. ``rs_reg_mismatch`` is
high in a cycle in which a copy differs from the vote while ``voted_n`` is
high, so the first stages that differ during a release are not reported. This
assumes that a metastable first stage resolves within one cycle.

The flops of all three synchronizers are cleared by ``rst_n`` itself, which is
the one point of the reset that is not triplicated.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - reset input, asynchronous
   * - ``rst_tree_n``
     - out
     - ``rst_tree_t``
     - ``copy_n[2:0]``, one net per copy, and ``voted_n``
   * - ``rs_reg_mismatch``
     - out
     - 1
     - a synchronizer copy differs from the vote

The unit test ``reset_sync`` releases the reset with zero, one and two late
first stages (emulated by clearing a first stage after the first edge) and
checks the release edge of all four nets, asserts the reset between edges and
checks that all four fall at once, and makes 600 upsets of random copies and
stages out of reset. ``voted_n`` must never fall while ``rst_n`` is high, a
copy net only after an upset of its own second stage and only until the next
edge, and the three copy nets must equal ``voted_n`` at every other edge. The
cycles with ``rs_reg_mismatch`` high must equal the upsets. The test upsets
``u_dut`` (``copy0_q`` to ``copy2_q``, bits 0 and 1).

The synchronizer flops carry the ``async_reg`` attribute, so synthesis keeps
them together and does not retime them.

RAM wrappers
------------

All RAMs of the design are instantiated through two wrappers. Read data
appears one cycle after the address is presented and is held until the next
read of the same port. The wrappers have no reset. Their words are SECDED code
words whose validity is held by voted pointers and counts in the user, and a
RAM macro cannot be cleared.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Ports
     - Behaviour
   * - ``ptd_ram_1p``
     - ``en``, ``we``, ``addr``, ``wdata``, ``rdata``
     - ``en & we`` writes, ``en & !we`` reads. The read data is undefined after
       a write cycle and must not be used.
   * - ``ptd_ram_2p``
     - ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``,
       ``rd_data``
     - One write port and one read port, both on ``clk``.

In the behavioural model of ``ptd_ram_2p``, a read of the address that is
written in the same cycle returns the old word. The SRAM macros have no
conflict handling between their ports, so under ``PTD_SRAM_MACROS`` that read
returns an undefined word. The design must not issue such a read, and the
checker ``ptd_ram_2p_chk``, bound to every ``ptd_ram_2p``
(``rtl/common/chk.f``), flags a read of the address written in the same
cycle. Neither wrapper resets its contents, and nothing may be read before it
has been written.

Without the define ``PTD_SRAM_MACROS`` every array is a behavioural model.
With the define, an array of more than 4,096 bits (``WORDS * WIDTH``) is built
from the SRAM macros of the PDK, and smaller arrays stay as flops. The wrapper
picks the macro depth as the smallest of 64, 256, 512 and 1024 that holds
``WORDS``, and stacks macros of 1024 words for larger arrays. The width is
covered by 64-bit macros for single-port and 32-bit macros for dual-port
arrays, and the remaining bits use the narrowest macro of the same depth that
holds them. Unused upper addresses and data bits of a macro are tied off.

Every macro is connected with ``A_DLY`` and ``B_DLY`` at 1, the bit mask at all
ones, and the BIST inputs at 0. A single-port macro reads with
``A_REN = !we``. In a dual-port macro port A only writes and port B only reads.

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Size (bits)
     - Mapping per instance
   * - replay bank
     - 4
     - 128 x 72 (9,216)
     - ``RM_IHPSG13_1P_256x64_c2_bm_bist`` and
       ``RM_IHPSG13_1P_256x8_c3_bm_bist``, upper half unused
   * - receive buffer, memory-mapped channel
     - per channel
     - 128 x 348 (44,544)
     - 11 x ``RM_IHPSG13_2P_256x32_c2_bm_bist``, upper half unused
   * - receive buffer, stream channel
     - per channel
     - 128 x 304 (38,912)
     - 9 x ``RM_IHPSG13_2P_256x32_c2_bm_bist`` and 1 x ``RM_IHPSG13_2P_256x16_c2_bm_bist``, upper half unused
   * - receive buffer, largest entry
     - per channel
     - 128 x 432 (55,296)
     - 13 x ``RM_IHPSG13_2P_256x32_c2_bm_bist`` and 1 x ``RM_IHPSG13_2P_256x16_c2_bm_bist``, upper half unused
   * - stream ingress buffer
     - per stream bridge
     - 2 arrays of 16 x 144 (2,304 each)
     - flops
   * - ingress buffer, largest entry
     - per bridge
     - 32 x 336 (10,752)
     - 10 x ``RM_IHPSG13_2P_64x32_c2`` and 1 x ``RM_IHPSG13_2P_64x22_c2``,
       upper half unused

The two receive buffers and the stream ingress buffer above have the widths
that the flit and bridge units use (four SECDED-coded qwords plus side
bits). The rows marked largest entry give the mapping at the upper bound of
each buffer, and any other width follows the same rule. The single-port
128 x 72 bank has no exact macro, and the pair above (about 0.11 mm\ :sup:`2`)
is smaller than any other combination of the available macros.

Assertions
----------

``ptd_fifo_chk`` is bound to every ``ptd_fifo`` and is listed in
``rtl/common/chk.f``.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_push_full``
     - no ``push`` while ``full``
   * - ``a_pop_empty``
     - no ``pop`` while ``empty``
   * - ``a_count_range``
     - ``count`` never exceeds ``DEPTH``
   * - ``a_empty_flag``, ``a_full_flag``
     - the flags agree with ``count``
   * - ``a_count_step``
     - without ``flush``, ``count`` changes by ``push - pop``
   * - ``a_flush_empty``
     - the FIFO is empty in the cycle after ``flush``
   * - ``a_no_x``
     - ``flush``, ``push`` and ``pop`` are never unknown after reset

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Reference
   * - ``crc32``
     - 12,000 messages of 0 to 400 random bytes and complete 124-byte flits,
       fed through random mixes of 256, 224, 64 and 8-bit steps, and the
       string ``123456789``
     - zlib ``crc32``, and ``CBF43926`` for the string
   * - ``secded``
     - 300 random words with every single error, every double error of four
       words (all zeros, all ones, two random), 4,000 random double errors,
       2,000 random triple errors, and every walking-one word
     - a C decoder that builds its syndrome table from the construction above
   * - ``fifo``
     - random push, pop and flush with varying fill bias at depths 1, 4, 5
       and 16, 40,000 cycles each
     - a queue
   * - ``ram``
     - random reads and writes, often of the word written in the cycle
       before, on the design's array sizes, a small flop array and two tall
       arrays, never a read of the word being written
     - an array

The ``ram`` test lives in ``dv/unit/common/ram.test``. It also passes with
``PTD_SRAM_MACROS`` defined and the PDK macro models compiled in.
