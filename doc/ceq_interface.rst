kpd_ceq interface
=================

``kpd_ceq`` is the control-region channel estimator and equalizer. It takes
the frequency-domain resource elements (REs) of the PDCCH CORESETs of up to
four serving cells and up to four receive antennas, estimates the channel
from the PDCCH DMRS, combines the antennas and turns every payload RE into
two six-bit QPSK LLRs. Its output is the LLR stream of Kenton-PDCCH, bit for
bit, so ``m_axis_llr`` connects straight to the engine's ``s_axis_llr``. It
can also be used on its own. Everything here is seen at the ports and
registers of ``kpd_ceq_top``. The arithmetic behind them is in
``ceq_specification.rst``.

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
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``s_apb_pstrb``, ``s_apb_pprot``
     - in
     - 4, 3
     - Ignored. Every write is a whole word.
   * - ``s_apb_pready``
     - out
     - 1
     - High in every access phase (no wait states). Low while ``rst_n`` is low.
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, valid with ``pready`` on a read.
   * - ``s_apb_pslverr``
     - out
     - 1
     - Error response, valid with ``pready``.
   * - ``s_axis_re_tvalid``, ``s_axis_re_tready``
     - in, out
     - 1
     - RE stream handshake.
   * - ``s_axis_re_tdata``
     - in
     - 512
     - Four REs of one group for each of four antennas, see below.
   * - ``s_axis_re_tuser``
     - in
     - 29
     - Beat location, see below.
   * - ``s_axis_re_tlast``
     - in
     - 1
     - Last beat of one symbol of one cell.
   * - ``m_axis_llr_tvalid``, ``m_axis_llr_tready``
     - out, in
     - 1
     - LLR stream handshake.
   * - ``m_axis_llr_tdata``
     - out
     - 96
     - 16 six-bit LLRs. LLR ``i`` is bits ``6i+5:6i``.
   * - ``m_axis_llr_tuser``
     - out
     - 30
     - Beat location in the engine's format, see below.
   * - ``m_axis_llr_tlast``
     - out
     - 1
     - Last beat of one symbol of one cell.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of ``IRQ_STATUS & IRQ_ENABLE``.

RE stream
---------

A PRB of one symbol holds 12 REs. They are sent as three groups of four REs:
group ``g`` holds subcarriers ``4g`` to ``4g+3`` of the PRB, and its
subcarrier ``4g+1`` carries the PDCCH DMRS. One beat is one group of one PRB
for all antennas.

RE ``j`` (0 to 3) of antenna ``a`` (0 to 3) is the 32-bit lane
``k = 4a + j``. Its real part is ``tdata[32k+15:32k]`` and its imaginary part
``tdata[32k+31:32k+16]``, both 16-bit two's complement. Lanes of antennas at
or above the cell's antenna count are ignored.

.. list-table:: ``s_axis_re_tuser``
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - cell
     - Serving cell, 0 to 3.
   * - 8:2
     - slot
     - Slot number in the frame. It is passed to the LLR stream as it is and
       is the ``n_s`` of the DMRS sequence.
   * - 12:9
     - symbol
     - OFDM symbol in the slot, 0 to 13.
   * - 16:13
     - coreset
     - CORESET of the cell, 0 to 11. It selects the descriptor.
   * - 25:17
     - prb
     - BWP-relative PRB, 0 to 274.
   * - 27:26
     - group
     - Group in the PRB, 0 to 2.
   * - 28
     - run end
     - Last beat of the run.

Runs
~~~~

The stream is cut into runs. A run is a set of beats of one CORESET in one
symbol of one cell, sent one after another, in ascending PRB order, each PRB
as groups 0, 1 and 2. The last beat of a run has run end set. The run key is
(cell, slot, symbol, coreset). A CORESET can be sent as several runs in one
symbol, and runs of different cells or CORESETs follow each other in any
order, but runs are never interleaved. PRBs of the CORESET can be left out of
a run. ``tlast`` closes the symbol of the beat's cell in the engine's sense,
and is taken as run end as well.

A PRB enters processing only once all three of its groups have arrived in
order, so a broken PRB never reaches the output or the noise estimate. Each
PRB of a cell's symbol is equalized once. The first run that carries a PRB
in a symbol owns it, and a later copy in the same symbol is dropped and
counted in OVERLAP. The record of PRBs sent in a cell's symbol is cleared by
the cell's ``tlast`` and when a run of the cell starts with another slot or
symbol.

The channel estimate is smoothed and interpolated inside precoding units. A
unit never spans two runs or a PRB that did not enter processing, so a left
out PRB, a bitmap hole or a dropped copy ends the unit.

``s_axis_re_tready`` is low only while the output FIFO has no room for the
beat (backpressure on ``m_axis_llr``), while a beat of a cell waits for that
cell's noise update (at most 64 cycles per symbol of a cell, see the
specification), and during reset. Beats of dropped runs are taken at the
same rate as any other beat.

LLR stream
----------

The output is the engine's LLR stream. A beat holds up to eight consecutive
payload REs of one symbol of one cell, each as two LLRs: LLR ``2j`` carries
bit ``b(2i)`` of RE ``j`` of the beat (from the real part) and LLR ``2j+1``
carries ``b(2i+1)`` (from the imaginary part). A positive LLR means bit 0.
The LLRs lie in -31 to 31.

.. list-table:: ``m_axis_llr_tuser``
   :header-rows: 1
   :widths: 14 10 76

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - cell
     - Serving cell.
   * - 8:2
     - slot
     - Slot number, from the RE stream.
   * - 12:9
     - symbol
     - OFDM symbol in the slot.
   * - 21:13
     - reg
     - BWP-relative PRB of the beat's first RE.
   * - 25:22
     - re
     - Payload RE index of that RE in its PRB, 0 to 8.
   * - 29:26
     - nre
     - Valid REs in the beat, 1 to 8, from LLR 0. LLRs past ``2 nre`` are zero.

The nine payload REs of a PRB are subcarriers 0, 2, 3, 4, 6, 7, 8, 10 and 11,
with payload indices 0 to 8 in that order. The payload REs of a run are
packed in PRB order, eight to a beat. A beat can run from the end of one PRB
into the start of the next PRB of the run only if that PRB is the adjacent
one (``reg + 1``). Otherwise, and at the end of every run, the beat is sent
short.

``tlast`` is set on the last beat of the last PRB that the symbol's ``tlast``
run delivers, when that PRB is the beat that carried ``tlast`` at the input.
When the input beat that carried ``tlast`` delivers no PRB (the run was
dropped, its last PRB was broken or a dropped copy), the block closes the
symbol with one REG of zero LLRs at the lowest PRB of the symbol not yet sent
for that cell: a beat of eight REs at ``re`` 0 and a beat of one RE at ``re``
8 with ``tlast``. The engine reads a PRB that never arrived as zero LLRs, so
this REG changes nothing. If every PRB 0 to 274 of the cell's symbol was
already sent, there is no such PRB and the ``tlast`` is not passed on. This
is a stated limit.

Output order is input order. The stream follows the AXI4-Stream rules:
``tdata``, ``tuser`` and ``tlast`` hold while ``tvalid`` is high and
``tready`` is low.

Registers
---------

Registers are 32 bits wide at word addresses. Fields not listed read as 0
and ignore writes. A read of an unmapped address returns 0 with
``pslverr``. A write to an unmapped address or a read-only register is
ignored and answered with ``pslverr``.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 16 8 66

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - ``0x4B434551``.
   * - 0x004
     - VERSION
     - RO
     - [31:24] major, [23:16] minor, [15:0] patch. This version reads
       ``0x01000000`` (1.0).
   * - 0x008
     - CTRL
     - RW
     - [0] ENABLE. Reset 0.
   * - 0x00C
     - STATUS
     - RO
     - [3:0] run open, per cell. [7:4] noise update pending, per cell.
       [11:8] COMMIT pending, per cell.
   * - 0x010
     - IRQ_STATUS
     - W1C
     - Sticky event bits: [0] DROPPED, [1] FRAMING, [2] OVERLAP, [3] FLOOR
       (a noise update was clamped to the floor), [4] COMMIT (a copy took
       effect).
   * - 0x014
     - IRQ_ENABLE
     - RW
     - Same layout. Reset 0.
   * - 0x018
     - COMMIT
     - RW1S
     - [3:0] one bit per cell. Writing 1 requests a copy of the cell's
       shadow settings at the cell's next slot boundary. Reads 1 until the
       copy has taken effect.
   * - 0x01C
     - NOISE_FLOOR
     - RW
     - [31:0] least noise variance ``F`` of every cell. 0 is taken as 1.
       Reset 1.

.. list-table:: Registers of cell ``c``, at ``0x100 + 0x40 c`` plus the offset
   :header-rows: 1
   :widths: 10 16 10 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - CELL_CFG
     - RW, shadow
     - [0] enable. [2:1] antennas (0: one, 1: two, 2: four, 3: four).
       [6:3] tracker shift ``alpha``, 0 to 15. Reset 0.
   * - 0x04
     - LLR_SCALE
     - RW, shadow
     - [15:0] LLR scale, unsigned, eight fractional bits. Reset ``0x0800``.
   * - 0x08
     - NOISE_INIT
     - RW, shadow
     - [31:0] noise variance that the tracker starts from. Reset
       ``0x00010000``.
   * - 0x0C
     - NOISE_EST
     - RO
     - [31:0] the cell's tracked noise variance ``sigma2``.
   * - 0x10
     - NOISE_SCALE
     - RO
     - [15:0] scale mantissa ``M``, [21:16] scale shift ``e``. The scale in
       force for the cell's next run.
   * - 0x14
     - DROPPED_RUNS
     - RW
     - [15:0] runs dropped whole, saturating. Any write clears it.
   * - 0x18
     - FRAMING
     - RW
     - [15:0] framing errors, saturating. Any write clears it.
   * - 0x1C
     - OVERLAP
     - RW
     - [15:0] PRB copies dropped, saturating. Any write clears it.
   * - 0x20
     - SATURATED_LLRS
     - RW
     - [31:0] LLRs saturated at -31 or 31, saturating. Any write clears it.

Offsets 0x24 to 0x3C of a cell are unmapped. The counters count events of
the cell at the input (DROPPED_RUNS, FRAMING, OVERLAP) and at the equalizer
(SATURATED_LLRS). Counters and events are described in the specification.

CORESET descriptors
~~~~~~~~~~~~~~~~~~~

Descriptor ``k`` (0 to 11) of cell ``c`` is four words at
``0x400 + 0x10 (12 c + k)``, so the table spans 0x400 to 0x6FC. The words
are the shadow bank, read and written by software. The block uses the
active bank, which the COMMIT copy fills.

.. list-table:: Descriptor words
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Fields
   * - 0
     - [0] valid. [1] reference point of the DMRS RB index (0: common RB 0,
       1: the CORESET's first RB, used for CORESET 0). [2] precoder
       granularity (0: sameAsREG-bundle, 1: allContiguousRBs). [4:3]
       smoothing width ``W`` (0: 1, 1: 3, 2: 5, 3: 7). [6:5] duration ``D``
       in symbols (1 to 3, 0 is taken as 1). [8:7] bundle size ``L`` (0: 2,
       1: 3, 2: 6, 3: 6). [31:16] DMRS scrambling identity ``N_ID``.
   * - 1
     - [11:0] BWP start in common RBs. [24:16] BWP-relative PRB of the
       CORESET's first RB (the first RB of bitmap group 0).
   * - 2
     - [31:0] bits 31:0 of the 6-RB group bitmap. Bit ``g`` is group ``g``.
   * - 3
     - [12:0] bits 44:32 of the bitmap.

A PRB ``p`` belongs to the CORESET when ``p >= first``, ``(p - first) / 6``
is below 45 and that bit of the bitmap is set. All descriptors reset to 0.

COMMIT and the slot boundary
----------------------------

CELL_CFG, LLR_SCALE, NOISE_INIT and the twelve descriptors of a cell have a
shadow copy, which software reads and writes, and an active copy, which the
block uses. Writing 1 to bit ``c`` of COMMIT requests a copy of cell ``c``.
The copy takes effect at the cell's next slot boundary in the stream, the
same model as the engine's COMMIT at its next tick: just before the first
run of the cell whose slot differs from the slot of the cell's previous run.
If the cell has had no run since it was last enabled (or since CTRL.ENABLE
was set), the copy takes effect at once, one cycle after the write. While a
first beat of the cell is held at the input, the copy waits until the cycle
after the beat leaves the hold.

Only runs of an enabled cell while CTRL.ENABLE is set count as the cell's
runs here. This includes runs dropped for an invalid descriptor. A COMMIT
that leaves the cell disabled, or clearing CTRL.ENABLE, forgets the cell's
previous run, so the next COMMIT of that cell again takes effect at once.

A copy that enables a disabled cell starts its noise tracker from
``max(NOISE_INIT, F)``. Every copy recomputes the cell's LLR scale. While
that is done (up to 64 cycles), a run of the cell waits.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - COMMIT write that completes in cycle ``t`` and the first beat of a run of the same cell, taken in cycle ``b``
     - If ``t <= b`` and the run is at a slot boundary, or the cell has had
       no run, the copy takes effect before the run. If ``t > b``, the run
       uses the old settings and the copy waits for the next slot boundary,
       or takes effect at once if the cell has had no run.
   * - Shadow write that completes in cycle ``t`` and a copy triggered by a first beat taken in cycle ``b``
     - The write is in the copy if ``t <= b``, otherwise it stays in the
       shadow bank for the next copy.
   * - COMMIT written while a run of the cell is open
     - The run finishes with the settings it started with. The copy waits
       for the slot boundary, or takes effect at once if the cell has no
       previous run because CTRL.ENABLE was cleared since.
   * - A run of a cell whose noise update is pending
     - The run's first beat is taken and held at the input. ``tready`` stays
       low from the next beat until the update is done.
   * - Two runs carrying the same PRB in one symbol of a cell
     - The first keeps it. The second drops its copy (OVERLAP) and its
       precoding unit ends there.
   * - IRQ_STATUS write-one-to-clear and a new event on the same bit in one cycle
     - The bit stays set.
   * - Counter write and an event of that counter in one cycle
     - The counter reads 0 afterwards.
   * - CTRL.ENABLE cleared while a run is open
     - The run finishes as it started. Runs that start later are dropped.

Errors
------

No error stalls the stream, and the output is always well formed for the
engine: whole REGs in PRB order, with ``tlast`` passed on.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - First beat of a run of a disabled cell, of a CORESET whose active descriptor is not valid (including CORESET 12 to 15), or while CTRL.ENABLE is clear
     - The whole run is dropped and DROPPED_RUNS counts it. If it carries
       ``tlast``, the symbol is closed with a zero REG.
   * - A beat whose group is not the expected one (a run starting at group 1 or 2, a group skipped or repeated), a PRB that is not above the previous PRB of the run, or a PRB outside the CORESET's bitmap
     - The PRB in progress is dropped and the run is closed at its last whole
       PRB. The remaining beats up to run end are dropped. FRAMING counts it
       once.
   * - Run end or ``tlast`` on group 0 or 1
     - The unfinished PRB is dropped, the run ends, FRAMING counts it.
   * - A beat whose run key differs from the open run's, without run end
     - The open run is closed at its last whole PRB, its unfinished PRB is
       dropped, FRAMING counts it (unless the run had already counted a
       framing error), and the beat starts a new run.
   * - PRB already sent in this symbol of the cell
     - The copy is dropped with its noise samples, OVERLAP counts it.
   * - A noise update below the floor
     - Clamped to ``F``, IRQ_STATUS.FLOOR is set.
   * - LLR beyond -31 or 31
     - Saturated. SATURATED_LLRS counts it. No interrupt.

Reset
-----

``rst_n`` resets the whole block. Every register returns to its reset value,
every cell comes up disabled, and the output FIFO and every run in progress
are emptied. While ``rst_n`` is low, ``s_axis_re_tready``,
``m_axis_llr_tvalid``, ``s_apb_pready`` and ``irq`` are low, so no port
accepts or offers a transfer. A beat on ``m_axis_llr`` that was offered and
not taken before the reset is lost. The first access and the first beat
after ``rst_n`` rises are served normally.
