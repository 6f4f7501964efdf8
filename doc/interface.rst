Kenton-PDCCH interface
======================

Kenton-PDCCH sits between the control-region demapper and the control
processor. It takes the demapped LLRs of the PDCCH region of up to four
serving cells, plans the candidates of every slot at the cell's slot tick,
and posts every DCI whose CRC and RNTI both match on the result stream.
Everything here is seen at the ports and registers of ``kpd_top``. The
behaviour behind them is in ``specification.rst``.

The block has one clock, ``clk`` (450 MHz), and one synchronous active-low
reset, ``rst_n``. All ports are sampled on the rising edge of ``clk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control.
   * - ``s_apb_paddr``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored.
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write strobes. Registers ignore them. RAM writes need all four.
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``s_apb_pready``
     - out
     - 1
     - Low for wait states.
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, valid with ``pready`` on a read.
   * - ``s_apb_pslverr``
     - out
     - 1
     - Error response, valid with ``pready``.
   * - ``s_axis_llr_tvalid``, ``s_axis_llr_tready``
     - in, out
     - 1
     - LLR stream handshake.
   * - ``s_axis_llr_tdata``
     - in
     - 96
     - 16 six-bit two's-complement LLRs. LLR ``i`` is bits ``6i+5:6i``.
   * - ``s_axis_llr_tuser``
     - in
     - 30
     - Beat location, see below.
   * - ``s_axis_llr_tlast``
     - in
     - 1
     - Last beat of one symbol of one cell.
   * - ``slot_tick``
     - in
     - 4
     - One single-cycle pulse per cell and slot. Bit ``c`` is cell ``c``.
   * - ``slot_frame``
     - in
     - 4 x 10
     - Frame number of cell ``c`` in bits ``10c+9:10c``.
   * - ``slot_num``
     - in
     - 4 x 7
     - Slot number in the frame of cell ``c`` in bits ``7c+6:7c``.
   * - ``slot_bwp``
     - in
     - 4 x 2
     - Active BWP of cell ``c`` in bits ``2c+1:2c``.
   * - ``m_axis_dci_tvalid``, ``m_axis_dci_tready``
     - out, in
     - 1
     - Result stream handshake.
   * - ``m_axis_dci_tdata``
     - out
     - 64
     - Result beat, see below.
   * - ``m_axis_dci_tlast``
     - out
     - 1
     - High on the fourth beat of a result.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of ``IRQ_STATUS & IRQ_ENABLE``.

LLR stream
----------

The demapper sends only the payload REs of the control region, nine per REG
(the three DMRS REs of every REG are left out), as QPSK LLRs. LLRs ``2j`` and
``2j+1`` of a beat come from its RE ``j`` and carry the bits ``b(2j)`` and
``b(2j+1)`` of that RE. A positive LLR means bit 0. The value -32 is taken as
-31.

.. list-table:: ``s_axis_llr_tuser``
   :header-rows: 1
   :widths: 14 10 76

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - cell
     - Serving cell, 0 to 3.
   * - 8:2
     - slot
     - Slot number in the frame, as given by the tick.
   * - 12:9
     - symbol
     - OFDM symbol in the slot, 0 to 13.
   * - 21:13
     - reg
     - BWP-relative PRB of the beat's first RE, 0 to 274.
   * - 25:22
     - re
     - Payload RE index of that RE in its REG, 0 to 8.
   * - 29:26
     - nre
     - Valid REs in the beat, 1 to 8, from LLR 0. LLRs past ``2 nre`` are ignored.

A beat holds consecutive payload REs of one symbol of one cell. It may run
from the end of PRB ``reg`` into the start of PRB ``reg + 1`` and no further.
A REG is never split across symbols or cells. REGs of one symbol can be sent
in any order, but the REs of a REG must be sent in order, in one beat or in
consecutive beats of the same cell. ``tlast`` closes the symbol of the
beat's cell. Beats of different cells may be interleaved freely.

REG continuity is checked per cell over the beats that a window takes. A
beat breaks it when it starts or continues another REG while one is
incomplete, or when it starts a REG at a non-zero ``re``. A ``tlast`` that
leaves a REG incomplete breaks it too. Each breaking beat raises
``INPUT_FRAMING`` once. The incomplete REG, and a REG started at a non-zero
``re``, are dropped. Only whole REGs are stored. A PRB of the window that
never arrives reads as zero LLRs.

``tready`` is held low only while the beat's cell has a tick whose first
planning pass has not finished and no published window covers the beat, or
while a beat waits for a closed window's buffer to be read out (this needs no
further input, so the stream cannot deadlock). Under the specified load
``tready`` stays high.

Slot tick
---------

A pulse on ``slot_tick[c]`` marks the start of slot ``slot_num[c]`` of frame
``slot_frame[c]`` for cell ``c`` and names its active BWP. The three fields are
sampled with the pulse. A tick of a disabled cell, or while ``CTRL.ENABLE`` is
clear or ``CTRL.DP_RESET`` is set, is ignored. ``CTRL.ENABLE`` and
``CELL_CFG.ENABLE`` are checked only at the tick. A tick that was not
ignored is planned and decoded, even if either bit is cleared later.

Each cell has one pending tick. A second tick before the first has been
taken by the planner raises ``TICK_OVERRUN``. It replaces the first while
that one still waits in the queue. If the first is already offered to the
planner, both are planned. Whether the first is still waiting or already
offered is not visible at the ports, so either outcome can occur. Setting
``CTRL.DP_RESET`` drops every pending tick. Ticks of several cells in the
same cycle are planned together, which matters for cells in one band group.

Results
-------

Every DCI found is one beat set of four beats. Beat 0 is the header. Beats 1
to 3 carry the payload: bit ``i`` of the DCI (``a_i``, the first bit sent over
the air is ``a_0``) is bit ``i mod 64`` of beat ``1 + i / 64``. Bits past the
DCI size are zero.

.. list-table:: Header beat
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - cell
     - Serving cell.
   * - 11:2
     - frame
     - Frame of the slot the DCI was found in.
   * - 18:12
     - slot
     - Slot number.
   * - 22:19
     - symbol
     - First symbol of the monitoring occasion.
   * - 28:23
     - set
     - Search-space set, 0 to 39 (``10 x BWP + local index``).
   * - 31:29
     - al
     - Aggregation level code, ``L = 2^al``.
   * - 39:32
     - cce
     - First CCE of the candidate.
   * - 42:40
     - rnti_type
     - Type of the matched RNTI, see the RNTI table.
   * - 50:43
     - size
     - DCI payload size ``A`` in bits, 1 to 140.
   * - 62:51
     - margin
     - Path-metric margin, signed, saturated to -2048 to 2047.
   * - 63
     - \-
     - Zero.

Results leave in the order of their decodes. Decodes are issued occasion by
occasion in the order the occasions become ready. Inside an occasion, the
C-RNTI-class list goes first, then the special-purpose list, each in the
order its entries were written. The result stream follows the AXI4-Stream
rules: once ``tvalid`` is high, the beat and ``tlast`` are held until taken.
A full result queue stalls the decoders and then the scheduler, never the
LLR input directly, and no result is lost.

Register map
------------

Registers are 32 bits wide at word addresses. An access to an unmapped
address, a write to a read-only location or a RAM write with a strobe low
gets ``PSLVERR`` and changes nothing. Reads of unmapped addresses return 0.
Register accesses take no wait states.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 64

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0000
     - ID
     - RO
     - ``0x4B504443``.
   * - 0x0004
     - VERSION
     - RO
     - [31:24] major, [23:16] minor, [15:0] patch. Release 1.0 reads ``0x01000000``.
   * - 0x0008
     - CTRL
     - RW
     - [0] ENABLE, [1] DP_RESET. Reset 0.
   * - 0x000C
     - STATUS
     - RO
     - [3:0] tick pending per cell, [7:4] COMMIT copy scheduled by a tick and not yet finished, per cell, [8] decode in flight.
   * - 0x0010 + 4c
     - CELL_CFG[c]
     - RW
     - [0] ENABLE, [1] PRIMARY, [5:4] BAND_GROUP. Reset 0.
   * - 0x0020
     - COMMIT
     - RW1S
     - [3:0] one bit per cell. Writing 1 requests a copy at the cell's next tick. Reads 1 until the copy ends.
   * - 0x0030 + 4m
     - M_MAX[m]
     - RW
     - [5:0] blind-decode limit for mu = m. Reset 44, 36, 22, 20. A write above 63 gets ``PSLVERR``.
   * - 0x0040 + 4m
     - C_MAX[m]
     - RW
     - [7:0] CCE limit for mu = m. Reset 56, 56, 48, 32.
   * - 0x0050
     - N_CAP
     - RW
     - [4:0] carrier-aggregation capability. Reset 4.
   * - 0x0060 + 4m
     - N_CELLS[m]
     - RW
     - [3:0] configured downlink cells with mu = m. Reset 0.
   * - 0x0080
     - IRQ_STATUS
     - W1C
     - [11:0] error causes, [16] RESULT. Bits are sticky.
   * - 0x0084
     - IRQ_ENABLE
     - RW
     - Same layout. Reset 0.
   * - 0x0088
     - RESULT_LEVEL
     - RO
     - [4:0] results waiting in the queue, 0 to 16. A result in the output stage is not counted.
   * - 0x008C
     - BUSY_CYCLES
     - RW
     - Cycles with a decode in flight. It wraps at 2^32. A write loads the written value.
   * - 0x00C0 + 4i
     - ERR_COUNT[i]
     - RW
     - [15:0] events of cause ``i`` (0 to 11), saturating. Any write clears it.
   * - 0x1000 to 0x1FFC
     - SHADOW
     - RW
     - Shadow bank of the configuration RAM, word ``256c + w`` at ``0x1000 + 4(256c + w)``.
   * - 0x2000 to 0x2FFC
     - ACTIVE
     - RO
     - Active bank, same layout. For debug.

The planner reads M_MAX, C_MAX, N_CAP and N_CELLS when it starts mapping a
cell's candidates (pass 2 in ``specification.rst``, section Planning).

.. list-table:: Error causes
   :header-rows: 1
   :widths: 8 24 68

   * - Bit
     - Name
     - Raised when
   * - 0
     - TICK_OVERRUN
     - A second tick of a cell arrives before the planner has taken the first.
   * - 1
     - OCCASION_OVERFLOW
     - A window finds no free context, or a slot needs a fifth window.
   * - 2
     - OCCASION_CROSSING
     - An occasion starts inside a window but ends after it.
   * - 3
     - CSS_OVER_LIMIT
     - A CSS set does not fit the limits.
   * - 4
     - OVERBOOK_SCELL
     - A secondary cell drops a set at the limits.
   * - 5
     - SIZE_BUDGET
     - More than three C-RNTI-class sizes are monitored.
   * - 6
     - K_GT_E
     - A candidate has more bits than its rate-matched length.
   * - 7
     - CFG_GEOMETRY
     - A CORESET is unusable (empty, past PRB 274, interleaver rows not integral, bad bundle size) or a set names a missing CORESET.
   * - 8
     - INPUT_SHORT
     - A window is closed early by a beat of a later window or a newer slot.
   * - 9
     - INPUT_UNPLANNED
     - A beat is dropped because no live window covers it.
   * - 10
     - INPUT_FRAMING
     - A beat breaks REG continuity (one event per beat).
   * - 11
     - OVERBOOK_PCELL
     - The primary cell drops a USS set at the limits (overbooking).

APB timing
~~~~~~~~~~

A read of the shadow bank takes one wait state. A read of the active bank
takes one or more wait states, because the planner's reads of that bank come
first. Every access to the shadow bank waits while a copy for any cell is
pending or running. A tick of a cell whose COMMIT bit is set takes the copy
from the tick's cycle on. An access that completes in that cycle or earlier
is in the copy, and a later one waits for its end. A COMMIT write that
completes in the tick's cycle or later is copied at the next tick.

Configuration RAM
-----------------

Each cell has 256 words. A BWP ``b`` owns CORESETs ``3b`` to ``3b + 2`` and
search-space sets ``10b`` to ``10b + 9``. The planner reads only the active
bank, and only the words of the ticked BWP and the cell-wide words.

.. list-table:: Words of one cell
   :header-rows: 1
   :widths: 16 20 64

   * - Word
     - Content
     - Fields
   * - 0x00 + b
     - BWP ``b``
     - [2:0] mu, [31] valid.
   * - 0x04
     - Cell
     - [9:0] physical cell ID.
   * - 0x08 + s
     - DCI size ``s``
     - [7:0] payload size ``A`` (1 to 140, 0 is unused), [8] class (0 C-RNTI, 1 special), [23:16] RNTI-type mask.
   * - 0x10 + r
     - RNTI ``r``
     - [15:0] value, [18:16] type, [31] valid.
   * - 0x20 + 6k + 0
     - CORESET ``k``
     - [31:0] 6-RB group bitmap bits 31:0. Bit ``g`` is group ``g``.
   * - 0x20 + 6k + 1
     -
     - [12:0] bitmap bits 44:32, [24:16] PRB of group 0's first RB, [27:26] duration 1 to 3, [28] interleaved, [31] valid.
   * - 0x20 + 6k + 2
     -
     - [1:0] bundle size code (0: 2, 1: 3, 2: 6), [3:2] interleaver size code (0: 2, 1: 3, 2: 6), [16:8] shift index, [22:20] QCL-TypeD id, [23] QCL-TypeD valid.
   * - 0x20 + 6k + 3
     -
     - [15:0] DMRS scrambling ID, [16] valid.
   * - 0x20 + 6k + 4
     -
     - [15:0] hash multiplier ``A``, [31:16] seed ``Y(-1)``.
   * - 0x20 + 6k + 5
     -
     - [16:0] hash modulus ``D``.
   * - 0x68 + 3s + 0
     - SS set ``s``
     - [11:0] periodicity in slots, [23:12] offset in slots, [25:24] CORESET (local, 0 to 2), [28] CSS, [31] enable.
   * - 0x68 + 3s + 1
     -
     - [11:0] duration in slots, [25:12] symbol bitmap (bit ``n`` is symbol ``n``), [29:26] size mask.
   * - 0x68 + 3s + 2
     -
     - [3:0], [7:4], [11:8], [15:12], [19:16] candidates at AL 1, 2, 4, 8, 16 (0 to 8), [27:20] RNTI-type mask.

Words 0x05 to 0x07, 0x0C to 0x0F and 0xE0 to 0xFF are unused. A bundle size
code of 3 or an interleaver size code of 3 is a geometry error.

.. list-table:: RNTI types
   :header-rows: 1
   :widths: 10 90

   * - Type
     - RNTI
   * - 0
     - C-RNTI
   * - 1
     - MCS-C-RNTI
   * - 2
     - CS-RNTI
   * - 3
     - TC-RNTI
   * - 4
     - SI-RNTI
   * - 5
     - P-RNTI
   * - 6
     - RA-RNTI
   * - 7
     - Group-common (SFI, INT, TPC)

A mask bit ``t`` selects type ``t``. The PDCCH of a USS set whose CORESET has
a valid DMRS scrambling ID is scrambled with the lowest-indexed valid RNTI of
type 0.

Resets
------

``rst_n`` resets all control state of the block. RAM contents are undefined
afterwards, registers return to their reset values, and every cell comes up
disabled. While ``rst_n`` is low, ``s_axis_llr_tready``, ``m_axis_dci_tvalid``
and ``s_apb_pready`` are low, so no port accepts or offers a transfer. The
first access after ``rst_n`` rises is served normally.

``CTRL.DP_RESET`` resets the planner, the LLR buffers, the scheduler, gather,
rate recovery, decoders and CRC check, with every queue and context. It keeps
the registers, the error counters and both configuration banks. While it is
set, ``s_axis_llr_tready`` is low and ticks are ignored. The result queue is
emptied at once. A beat set already started on the result port is finished,
so the port keeps the AXI4-Stream rules, and no result from before the reset
follows it. APB stays available throughout.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - APB access to the shadow bank during a copy
     - Waits (``pready`` low) until every pending copy has ended.
   * - APB read of the active bank while the planner reads it
     - The planner goes first. The APB read waits.
   * - Two ticks of one cell before the planner has taken the first
     - TICK_OVERRUN. The second replaces the first, unless the first is already offered to the planner.
   * - APB read of the active bank and a COMMIT copy write
     - The planner's read goes first, then the APB read, then the copy.
   * - COMMIT write and tick of the same cell in one cycle
     - The copy happens at the following tick.
   * - Ticks of several cells in one cycle
     - Planned together, in cell-index order within each step.
   * - A beat of a cell whose tick is still in its first planning pass
     - Held if no published window covers it, otherwise written.
   * - Beats for a window already closed, cancelled or of an older slot
     - Dropped. Beats of a cancelled window or of an older slot are dropped
       silently, even if their window has closed, and the others raise
       INPUT_UNPLANNED. A slot is older when no live window of the cell has
       it, it is one of the cell's last two slots in which a window has
       closed, and a window of another slot is live or has closed since.
   * - A window cancelled while beats of its cell arrive
     - Beats taken at the LLR port in or after the cycle of the cancel find the window cancelled. Earlier beats are handled as before the cancel, including an early close of the cancelled window (INPUT_SHORT) by a beat of a later window. ``tready`` is never lowered by a cancel.
   * - A window cancelled while later windows of its cell are published
     - The cancelled window leaves at once, head or not, and never delays a later window or a publish.
   * - A beat for a later window or a newer slot while a window is open
     - Closes the open window early (INPUT_SHORT), then is taken as a new beat.
   * - Result queue full
     - The decoders stall. Decodes are never dropped.
   * - IRQ_STATUS write-one-to-clear and a new event on the same bit in one cycle
     - The bit stays set.
   * - ERR_COUNT write and an event of that cause in one cycle
     - The counter reads 0 afterwards. The event is lost from the count but sets IRQ_STATUS.
