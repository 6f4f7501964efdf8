kpd_ldpc interface
==================

``kpd_ldpc`` is the PDSCH LDPC decoder with HARQ soft combining. Software
pushes one job per transport block (TB) over APB, the demapper sends the
TB's LLRs as one packet with the job's tag, and the block returns the TB's
bytes and one status beat per job. The soft bits of each HARQ process are
kept in memory behind an AXI4 master. Everything here is seen at the ports
and registers of ``kpd_ldpc_top``. The arithmetic behind it is in
``ldpc_specification.rst``.

The block has one clock, ``clk`` (450 MHz), and one synchronous active-low
reset, ``rst_n``. All ports are sampled on the rising edge of ``clk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 6 8 56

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
     - Low in the first cycle of every access phase and high in the second,
       so every access has exactly one wait state. Low while ``rst_n`` is low.
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, valid with ``pready`` on a read, zero otherwise.
   * - ``s_apb_pslverr``
     - out
     - 1
     - Error, valid with ``pready`` (see Registers).
   * - ``s_axis_llr_tvalid``, ``s_axis_llr_tready``
     - in, out
     - 1
     - LLR stream handshake.
   * - ``s_axis_llr_tdata``
     - in
     - 256
     - 32 two's-complement 8-bit LLRs, LLR k in bits 8k+7:8k, lane 0 first.
       A positive LLR favours bit 0.
   * - ``s_axis_llr_tuser``
     - in
     - 8
     - The job's tag, on every beat of the packet.
   * - ``s_axis_llr_tlast``
     - in
     - 1
     - Last beat of the packet.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 master for the soft buffers (see Memory).
   * - ``m_axis_tb_tvalid``, ``m_axis_tb_tready``
     - out, in
     - 1
     - TB byte stream handshake.
   * - ``m_axis_tb_tdata``
     - out
     - 128
     - 16 bytes of the TB, byte 16j + k of the TB in bits 8k+7:8k of beat j.
   * - ``m_axis_tb_tkeep``
     - out
     - 16
     - Bit k set when byte k is part of the TB. All ones except in the last
       beat, where the TB's bytes are the lowest ones. Bytes not kept are zero.
   * - ``m_axis_tb_tuser``
     - out
     - 8
     - The job's tag.
   * - ``m_axis_tb_tlast``
     - out
     - 1
     - Last beat of the TB.
   * - ``m_axis_sts_tvalid``, ``m_axis_sts_tready``
     - out, in
     - 1
     - Status stream handshake.
   * - ``m_axis_sts_tdata``
     - out
     - 64
     - One status beat per job (see Status).
   * - ``irq``
     - out
     - 1
     - High while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

Jobs
----

A job is pushed by writing the eight staging words JOB_DESC0 to JOB_DESC7
and then any value to JOB_PUSH. The push copies the staging words, the
MAX_ITER register (when the descriptor's own field is 0) and AXI_ATTR into
the eight-entry job FIFO, so a later register write never changes a queued
or running job. The staging words keep their values after a push, so
software writes only the words that change. A push into a full FIFO is
refused with ``pslverr``, counted in PUSH_REJECTS, and must be retried.

.. list-table:: Descriptor
   :header-rows: 1
   :widths: 16 14 70

   * - Word
     - Bits
     - Field
   * - JOB_DESC0
     - 7:0
     - TAG. Tags of queued jobs must differ (software uses a sequence number).
   * - 
     - 8
     - BG, 0 for base graph 1, 1 for base graph 2.
   * - 
     - 10:9
     - RV, the redundancy version 0 to 3.
   * - 
     - 14:11
     - QM, the modulation order, 2, 4, 6 or 8.
   * - 
     - 17:15
     - NL, the number of layers, 1 to 4.
   * - 
     - 23:18
     - MAX_ITER, the iteration limit of this job, 1 to 63. 0 takes the MAX_ITER
       register at the push.
   * - 
     - 24
     - ET, early termination enable.
   * - 
     - 25
     - COMBINE, add the soft bits stored in memory.
   * - 
     - 26
     - WRITE_BACK, write the combined soft bits to memory.
   * - JOB_DESC1
     - 20:0
     - TBS, the TB size in bits, a multiple of 8 from 24 to 1,277,992.
   * - JOB_DESC2
     - 23:0
     - G, the number of LLRs of the TB.
   * - JOB_DESC3
     - 20:0
     - TBS_LBRM for limited-buffer rate matching, 0 for a full buffer.
   * - JOB_DESC4
     - 31:0
     - HARQ base address, bits 31:0. Bits 8:0 must be zero.
   * - JOB_DESC5
     - 7:0
     - HARQ base address, bits 39:32.
   * - JOB_DESC6
     - 9:0
     - STORED_LEN, the soft-buffer length now in memory, in 32-LLR words.
   * - JOB_DESC7
     - 31:0
     - Not used by the block. Reads back as written.

Bits of the staging words outside these fields read back as written and are
ignored.

A job starts when the block takes it from the FIFO, which happens only while
CTRL.ENABLE is set. Clearing ENABLE stops new jobs from starting; jobs already
started finish.

Packets
-------

A packet carries exactly G LLRs of one TB, with the job's tag in TUSER on
every beat and TLAST on the beat of the G-th LLR. The lanes after the G-th
LLR of that beat are ignored. CB boundaries fall anywhere inside a beat.
Packets pair with jobs by tag:

- A packet whose tag is the oldest started job's is that job's packet.
- A packet whose tag is a later queued job's closes every job before it as
  packet missing (status only, no decoding, no data), then serves its own
  job.
- A packet whose tag matches no queued or started job waits (TREADY low)
  until its job is pushed. A packet may therefore arrive before its push.
- A beat whose tag differs from the packet's tag ends that packet as if
  TLAST had come before it, and starts a new packet.

So a lost TLAST, a lost packet or an orphan packet costs at most the jobs
involved, and later jobs always decode their own LLRs.

Status
------

.. list-table:: Status beat
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - TAG
     - The job's tag.
   * - 8
     - TB_CRC_FAIL
     - The TB CRC failed.
   * - 9
     - DESC_ERROR
     - The descriptor was in error. No decoding, no data beats.
   * - 10
     - PACKET_MISSING
     - A later job's packet came first. No decoding, no data beats.
   * - 11
     - PACKET_SHORT
     - The packet ended before its G-th LLR. The missing LLRs were taken as
       erasures (0) and the TB was decoded.
   * - 12
     - PACKET_LONG
     - The G-th LLR's beat had no TLAST. Later beats were dropped through
       TLAST or up to the next tag change.
   * - 13
     - AXI_READ_ERROR
     - A read burst had an error response. Its stored words were taken as zero.
   * - 14
     - AXI_WRITE_ERROR
     - A write burst had an error response.
   * - 15
     - DECODED
     - The TB was decoded and its bytes were sent.
   * - 24:16
     - CBS
     - C, the number of CBs, when decoded, else 0.
   * - 33:25
     - CB_CRC_FAILS
     - The number of CBs whose CRC24B failed (0 when C = 1).
   * - 43:34
     - STORED_LEN
     - The soft-buffer length now in memory, in words (see Soft buffers).
   * - 59:44
     - ITERATIONS
     - The iterations run, summed over the TB's CBs.
   * - 63:60
     - 
     - Zero.

The TB's bytes are sent whether the CRCs pass or not. The status beat of a
job follows its last data beat, and is posted only after every write
response of the job.

Output order
------------

The TB's TBS/8 bytes go out in order, byte k made of TB bits a_{8k} (bit 7)
to a_{8k+7} (bit 0), without CRC or filler bits. Data beats and status
beats keep push order, and every job yields exactly one status beat.

Soft buffers
------------

Each CB r of a TB keeps its soft bits at ``base + r·stride``, with
``stride = ⌈W/16⌉·512`` bytes. The buffer is a list of 32-LLR words in the
rate matcher's compressed order, 8 bits per LLR, LLR l of a word in bits
8l+7:8l. W = ⌈Ncb'/32⌉ is the length of a full buffer, and the lanes past
Ncb' in its last word are zero.

Lengths are in words everywhere. The old length is the descriptor's
STORED_LEN when COMBINE is set, and 0 when it is clear. The combined length
is

    Lc = min(W, max(old, ⌈(k0' + E_max)/32⌉)),

the same for every CB of the TB, where E_max is the larger of the TB's two E
values and k0' is k0 less the filler bits before it. The job writes words 0
to Lc − 1 of every CB when WRITE_BACK is set. The status returns Lc when
WRITE_BACK is set, and the descriptor's STORED_LEN when it is clear.

Software can therefore push a retransmission before the previous status has
come back. For example, a TB of TBS 53,288 with BG1, G = 104,544, 64QAM and
two layers has C = 7, Zc = 352, F = 104, Ncb' = 23,128, W = 723, E = 14,928
and 14,940 (E_max = 14,940) and a stride of ⌈723/16⌉·512 = 23,552 bytes.
Sent as rv 0 with WRITE_BACK, k0' = 0 and Lc = min(723, ⌈14,940/32⌉) = 467.
Its rv 2 retransmission, pushed at once with COMBINE, WRITE_BACK and
STORED_LEN = 467, has k0 = 11,616 and k0' = 11,512, so Lc = min(723,
max(467, 827)) = 723, and every one of the 46 rows is decoded. Had the rv 2
job been pushed with WRITE_BACK clear, its status would return 467, and an
rv 3 job after it would combine words 0 to 466 only.

Memory
------

``m_axi_*`` is an AXI4 master with a 40-bit address, 256-bit data and one ID
(``awid`` and ``arid`` are 0; ``bid`` and ``rid`` are ignored). Every burst
is INCR (``axburst`` = 1), full width (``axsize`` = 5), at most 16 beats, and
lies inside one 512-byte block, so it never crosses 4 KB. ``wstrb`` is all
ones. ``awcache``, ``arcache``, ``awprot`` and ``arprot`` come from the job's
copy of AXI_ATTR. For each CB the block reads words 0 to old − 1 and writes
words 0 to Lc − 1.

- At most eight read bursts are outstanding, and each is issued only when
  its beats have room in the block's read buffer, so ``rready`` stays high
  except in reset.
- The W beats of a burst follow its AW handshake.
- A job with COMBINE issues its first read only after every write of every
  earlier job has been issued and answered, so a retransmission pushed right
  behind its own previous transmission reads the soft bits that
  transmission wrote.
- The memory system must make a write visible to every read issued after
  its write response, and must perform writes in order, whatever AxCACHE
  says. The read-after-write rule relies on both.
- A read burst with an error response on any beat is taken as zeros, and the
  job's AXI_READ_ERROR is set. A write error response sets AXI_WRITE_ERROR.
  Either way the job completes normally.

Registers
---------

Every register is 32 bits wide. An access to an address not in the table, or
a write to a read-only register, completes with ``pslverr`` and has no
effect; such a read returns zero. Reads of JOB_PUSH return zero.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Register
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - ``0x4B4C4450``.
   * - 0x004
     - VERSION
     - RO
     - ``0x00010000`` (0.1).
   * - 0x008
     - CTRL
     - RW
     - [0] ENABLE, jobs start only while set. Reset 0. [1] CLEAR_COUNTERS,
       write 1 to clear every counter; reads 0.
   * - 0x00C
     - STATUS
     - RO
     - [0] BUSY, a job is queued or started and its status has not been
       accepted. [11:8] LEVEL, the number of jobs in the FIFO (0 to 8).
   * - 0x010
     - IRQ_STATUS
     - W1C
     - Sticky bits, set by their events: [0] JOB_DONE (a status beat was
       accepted), [1] DESC_ERROR, [2] FRAMING (PACKET_MISSING, PACKET_SHORT
       or PACKET_LONG), [3] AXI_ERROR (either AXI flag), [4] CRC_FAIL
       (TB_CRC_FAIL), [5] PUSH_REJECT. Bits 0 to 4 are set when the status
       beat carrying the flag is accepted.
   * - 0x014
     - IRQ_ENABLE
     - RW
     - [5:0], one enable per IRQ_STATUS bit. Reset 0.
   * - 0x018
     - MAX_ITER
     - RW
     - [5:0], the iteration limit for jobs whose descriptor field is 0.
       Reset 8. A write of 0 is taken as 1.
   * - 0x01C
     - AXI_ATTR
     - RW
     - [3:0] AxCACHE, [6:4] AxPROT. Reset 0.
   * - 0x020 to 0x03C
     - JOB_DESC0 to JOB_DESC7
     - RW
     - Staging words of the next job. Reset 0.
   * - 0x040
     - JOB_PUSH
     - WO
     - A write pushes the staged job.
   * - 0x080
     - JOBS
     - RO
     - Status beats accepted.
   * - 0x084
     - TB_CRC_FAIL
     - RO
     - Status beats with TB_CRC_FAIL.
   * - 0x088
     - CB_CRC_FAIL
     - RO
     - Sum of CB_CRC_FAILS over accepted status beats.
   * - 0x08C
     - DESC_ERRORS
     - RO
     - Status beats with DESC_ERROR.
   * - 0x090
     - FRAMING
     - RO
     - Status beats with PACKET_MISSING, PACKET_SHORT or PACKET_LONG.
   * - 0x094
     - AXI_ERRORS
     - RO
     - Status beats with AXI_READ_ERROR or AXI_WRITE_ERROR.
   * - 0x098
     - PUSH_REJECTS
     - RO
     - Refused pushes.
   * - 0x09C
     - ITERATIONS
     - RO
     - Sum of ITERATIONS over accepted status beats.

Counters are 32 bits and saturate at their maximum. They count when the
status beat is accepted on ``m_axis_sts``.

Errors
------

No error stalls the block or breaks the output framing.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Descriptor in error: TBS not a multiple of 8 or outside 24 to
       1,277,992; QM not 2, 4, 6 or 8; NL not 1 to 4; B' not a multiple of C;
       G not a multiple of NL·Qm or fewer than C·NL·Qm; Ncb below K − 2Zc;
       E_max above 16·Ncb'; base not a multiple of 512; COMBINE with
       STORED_LEN above W
     - No decoding, no data, no memory access. The packet is paired by tag
       and dropped through its end. Status with DESC_ERROR and STORED_LEN as
       given, counter, interrupt.
   * - Packet ends (TLAST or a new tag) before the G-th LLR
     - Missing LLRs are erasures (0). The TB is decoded. PACKET_SHORT.
   * - No TLAST on the G-th LLR's beat
     - Later beats are dropped through TLAST or up to the next tag change.
       PACKET_LONG.
   * - Packet of a later queued job arrives
     - Earlier jobs close with PACKET_MISSING, STORED_LEN as given, no
       decoding, no data.
   * - Packet whose tag matches no queued job
     - Waits with TREADY low for its job's push.
   * - AXI read error response
     - That burst's stored words are zero. AXI_READ_ERROR.
   * - AXI write error response
     - AXI_WRITE_ERROR. The status still waits for every response.
   * - Push into a full job FIFO
     - ``pslverr``, push ignored, PUSH_REJECTS, PUSH_REJECT interrupt.
   * - CB or TB CRC failure
     - Counts and flags in the status. The bytes are still sent.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two cores finish out of order
     - The bytes leave in CB order. The core that finished early keeps its
       hard decisions until out has taken the older CB.
   * - A retransmission pushed behind its own previous transmission
     - Its reads wait until every write of every earlier job has been
       answered, so it combines with what that transmission wrote.
   * - MAX_ITER or AXI_ATTR written while jobs are queued or running
     - Only jobs pushed after the write use the new value.
   * - CTRL.ENABLE cleared in mid-job
     - The started job finishes. Jobs in the FIFO wait.
   * - JOB_DESC written while jobs are queued
     - No effect on queued jobs.
   * - A push and a job start in the same cycle
     - Both take effect. A push into a FIFO that is full at that cycle is
       refused even if a job starts in it.
   * - IRQ_STATUS written to clear a bit in the cycle its event sets it
     - The bit stays set.
   * - CLEAR_COUNTERS in the cycle a status beat is accepted
     - The counters read zero afterwards, and that beat is not counted.
   * - A packet arrives before its job is pushed
     - It waits with TREADY low, and is taken once the job is pushed.

Reset
-----

``rst_n`` resets the whole block: the FIFO, every started job, the CB
buffers, the counters, the registers and the interrupt. While ``rst_n`` is
low ``s_axis_llr_tready`` is low, ``s_apb_pready`` is low, and no valid is
driven on ``m_axis_tb``, ``m_axis_sts`` or ``m_axi``. An APB access may
start in the first cycle after ``rst_n`` rises. Because AXI4 allows a master
to be reset only together with its slaves, the memory system, the LLR
source and the output sinks must be reset together with the block. A packet
or TB cut by a reset is not continued.
