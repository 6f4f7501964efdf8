LDPC decoder formal verification
================================

Five properties of ``kpd_ldpc`` are easy for random simulation to miss,
because they only break in rare overlaps of jobs, buffers and bursts. We
check them with SymbiYosys on one unit at a time, at small sizes, with the
other units replaced by free inputs that follow the interface rules of
``ldpc_specification.rst``:

* every job yields exactly one status, in push order, and its commands
  reach rx, harq and out complete and in order (``kpd_ldpc_out`` and
  ``kpd_ldpc_job``),
* a CB buffer has one owner at a time, from fill to pass to load to free,
  and moves on in CB order (``kpd_ldpc_rx``),
* the core never reads an APP column while a write of it is pending, and
  every read takes the latest write (``kpd_ldpc_core``),
* harq keeps the AXI rules, its outstanding limits, its read buffer and the
  read-after-write rule between jobs (``kpd_ldpc_harq``),
* a TB has exactly TBS/8 bytes on the stream, with TLAST on its last beat
  (``kpd_ldpc_out``).

Each harness (``dv/ldpc/formal/kpd_ldpc_<unit>_props.sv``) instantiates the
unit and writes every property twice, as in ``formal.rst``. With ``FORMAL``
defined it holds the one-expression form that Yosys's slang front end takes,
and otherwise the concurrent form, which a random testbench
(``tb_kpd_ldpc_<unit>_props.sv``) runs in the simulator and under Verilator.
Assumptions on the environment are named ``m_`` and properties ``a_``.

The figures below were measured on a working copy of the RTL that also held
timing edits of the core, rx, harq and job units which are not part of the
committed RTL, and the targets have not been run again on the committed RTL.
Neither target is part of ``make check`` yet.

``make formal-ldpc`` runs the proofs and then every planted fault, three sby
runs at a time, and prints one ``PASS`` or ``FAIL`` line per check with a
count at the end. ``make formal-ldpc-sim`` runs the five benches in the
simulator and under Verilator and every planted fault in the simulator.
Everything is built in ``build/ldpc_formal``. To run one harness, call
``dv/ldpc/formal/run_ldpc_formal.py --unit rx`` (or ``out``, ``job``,
``core``, ``harq``), with ``--only proofs`` or ``--only faults`` for one
half. A time-out, an undecided proof or a property that is missing from the
proof model is a failure.

All results below are for the RTL as it stood when these proofs were last
run. Small timing fixes in the RTL can move the depth at which a fault is
found, so the fault list is rerun with every change.

Proof runs
----------

Every property is checked by BMC (abc bmc3) from reset to the depth of its
harness. Eight properties are also proved unbounded with abc pdr, each in a
run that keeps only its own assertion (every other one is removed after
``prep``). The sby scripts bit-blast the design after preparation, so that
data bits that reach no property (LLRs, hard decisions, AXI data) leave the
model.

.. list-table::
   :header-rows: 1
   :widths: 14 46 16 24

   * - Harness
     - Reduced model
     - Depth
     - Reached within the depth
   * - out
     - Tags take four values. TBS is 24 to 272 bits, one or two CBs.
     - BMC 18
     - A stalled status behind another and a whole TB, as the fault runs show
   * - job
     - The derive stage is a stand-in with a free CB count (1 to 3) and
       error flag.
     - BMC 30
     - Decoded, dropped and missing jobs in turn
   * - rx
     - Four words a bank (the runner writes a reduced copy of the header),
       Ncb' = 48, E = 1 to 64, Qm = 2, RAM data free.
     - BMC 16
     - The first CBs' commands and fills. No buffer reaches its hand-off.
   * - core
     - ``KPD_LDPC_LANES`` = 4, Zc = 2 to 4, R = 4 to 7. The RAMs keep one
       word, the APP RAM the tracked column's.
     - BMC 20
     - Loads and reads forwarded from the load and write stages, but no
       read from the RAM after a write-pass write
   * - harq
     - CBs of 0 to 31 words, one or two a job, full-size read buffer.
     - BMC 14
     - Two-burst CBs, WLAST and a ninth read in the fault runs, never a
       full read buffer

Out
---

The harness feeds ``kpd_ldpc_out`` from its own command source: each job is
one DROP or MISSING command, or one or two CB commands with the same tag,
TBS and K', where K' carries TBS plus the TB CRC bits, and 24 CB CRC bits
with two CBs. Sequence numbers count up over CB commands. The two cores
are free, except that a core keeps ``hd_valid`` and ``hd_seq`` until its
release (``m_hd_held_0``, ``m_hd_held_1``). The reports of rx and harq and
both sinks are free.

A free input picks one job at its first command and one decoded job for the
TB stream. The harness records the tag and kind, TBS/8 and how many jobs are
ahead. Because any job can be picked, a lost, repeated or reordered status
fails ``a_sts_track``, and a TB cut short or too long fails ``a_tb_bytes``.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Property
     - Rule
     - Kind
   * - ``a_sts_counted``
     - A status is offered only while a job is waiting for one.
     - BMC 18
   * - ``a_sts_track``
     - The tracked job's status comes when every job ahead has had its own,
       with the job's tag and exactly one of DECODED, DESC_ERROR and MISSING
       as its kind says.
     - BMC 18
   * - ``a_sts_after_data``
     - A decoded status follows a TLAST not yet matched by one.
     - BMC 18
   * - ``a_tb_counted``
     - A TB beat is offered only while a decoded job has not had its TLAST.
     - BMC 18
   * - ``a_tb_bytes``
     - Every beat of the tracked TB has its tag, full TKEEP before TLAST,
       and TLAST exactly on the beat that brings the byte count to TBS/8.
     - BMC 18
   * - ``a_tb_keep``
     - TKEEP of a TLAST beat is a non-empty run of low bytes.
     - unbounded (pdr), BMC 18

Job
---

The job harness replaces ``kpd_ldpc_job_derive`` with
``kpd_ldpc_job_derive_stub.sv``, which pops a descriptor, waits a free time
and hands over a CB count of 1 to 3 and a descriptor error flag, both free.
The queued tags and the front beat of rx are free, with two rules of rx:
no beat is offered while a packet is bound (``m_unbound``), and an unbound
beat stays at the front until rx takes a command (``m_front``). The harness
follows the job in the issue stage and counts what each destination takes.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Property
     - Rule
     - Kind
   * - ``a_rx_command``
     - An rx command carries the tag of the popped job, seen at the front
       of rx. A CB command comes only for a job without error, with the
       right first and last flags, at most C of them, and a sequence number
       that counts every CB command. A drop command comes only for a job in
       error, once.
     - unbounded (pdr), BMC 30
   * - ``a_hq_command``
     - A harq command comes only for a decoded job, with the right flags, at
       most C of them, and the job's expected words.
     - unbounded (pdr), BMC 30
   * - ``a_out_command``
     - An out command carries the job's tag and the job's one kind. CB
       commands count and number as for rx. DROP comes for a job in error,
       MISSING only after a beat of another tag was at the front, each once.
     - unbounded (pdr), BMC 30
   * - ``a_job_complete``
     - When the next job is taken, the last one has sent C commands to each
       unit (decoded), one drop command to rx and one to out (error), or
       one command to out (missing).
     - unbounded (pdr), BMC 30

Rx
--

The rx harness drives ``kpd_ldpc_rx`` with jobs of one drop command or one
to two CB commands. LLR beats are free, with a tag out of four, so packets
end early, run long and change tag at any point. The harq and out sides are
free. Each core is a model that may raise ``cb_ready`` while idle, sends
load requests after a hand-off, ends the load with one ``ld_done`` and is
idle again after a free time. The properties read the buffer states and the
enables at each buffer's ports by hierarchical reference. Each buffer gets a
ticket when its fill begins, and the pass and the hand-off must take the
tickets in order.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Property
     - Rule
     - Kind
   * - ``a_states_legal``
     - Both buffer states are FREE to LOAD.
     - BMC 16
   * - ``a_states_step``
     - A buffer stays or moves one step: FREE, FILL, FILLED, PASS, READY,
       LOAD, FREE.
     - BMC 16
   * - ``a_fill_owner``
     - Bank writes reach a buffer only in FILL, and a clear only in FREE.
     - BMC 16
   * - ``a_pass_owner``
     - While the pass is busy or accesses a buffer, its buffer is in PASS,
       and at most one buffer is in PASS.
     - BMC 16
   * - ``a_load_owner``
     - A core is loading exactly when one buffer is in LOAD with that core
       as owner.
     - BMC 16, trivial within it
   * - ``a_hand_owner``
     - ``cb_valid`` is high for one core, which is not loading, and the
       offered buffer is READY.
     - BMC 16, trivial within it
   * - ``a_in_order``
     - The pass and the hand-off take buffers in the order their fills
       began.
     - BMC 16, hand-off trivial within it

Core
----

The core harness offers CBs of BG1 or BG2 with Zc of 2, 3 or 4 and R of 4 to
7, so BG2 loads 14 to 17 columns. Load data are free, and the out side reads
and releases at free times. ``dv/ldpc/formal/kpd_ldpc_ram_1r1w_stub.sv``
stands in for the RAM wrapper. It keeps the word at one free address with
the wrapper's timing and leaves every other read free. The harness takes
the APP RAM's kept address as the tracked column and assumes it stable
(``m_track_col``). It counts the writes owed to that column as the
specification defines them: one for the load at the CB's start, one for
every read-pass read, each paid by a write in the write stage. It also
keeps the last word and rotation written to the column.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Property
     - Rule
     - Kind
   * - ``a_read_clear``
     - A read of the tracked column issues only with no write owed, or with
       one owed whose write is in the write stage now or next cycle.
     - BMC 20
   * - ``a_owed_bound``
     - At most two writes are owed.
     - BMC 20
   * - ``a_read_latest``
     - The data and the rotation that a read of the tracked column takes
       one stage later are the latest written, the forwarded ones included.
     - BMC 20

Harq
----

The harq harness offers jobs of one or two CB commands at a 512-byte aligned
base with read and write lengths of 0 to 31 words, the second CB one or two
blocks on, and the job's expected words (C·Lc) in each command. rx sends no
more combined words than the commands ask for. The memory takes AR and AW
at free times and answers only what it has taken: R beats only while a read
burst is open, B only for a burst whose last W beat has gone. Responses may
carry errors. The harness keeps the burst lengths in AXI order, counts the
read bursts and the expected words of the jobs ahead of a tracked job, and
counts the beats in the read buffer from its write and read enables.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Property
     - Rule
     - Kind
   * - ``a_ar_burst``
     - An AR is INCR, 32 bytes a beat, at most 16 beats, within one 4 KB
       page.
     - unbounded (pdr), BMC 14
   * - ``a_aw_burst``
     - The same for AW.
     - unbounded (pdr), BMC 14
   * - ``a_w_last``
     - A W beat belongs to a taken AW, and WLAST is high exactly on its
       burst's last beat.
     - BMC 14
   * - ``a_reads_bound``
     - At most 8 read bursts are outstanding.
     - BMC 14
   * - ``a_writes_bound``
     - At most 8 write bursts are outstanding.
     - BMC 14
   * - ``a_buffer_bound``
     - The read buffer holds at most 128 beats.
     - BMC 14
   * - ``a_rready``
     - RREADY is high out of reset.
     - unbounded (pdr), BMC 14
   * - ``a_read_after_write``
     - No AR of the tracked job is offered while an expected write word of
       an earlier job is unanswered.
     - BMC 14

Planted faults
--------------

Each fault below is a deliberate test bug. ``run_ldpc_formal.py`` applies it
to a copy of one product file in ``build/ldpc_formal``, never to the
product, runs BMC with only the named property and passes only when that
property fails. ``make formal-ldpc-sim`` runs the same copies in the
simulator, where the named property must fire.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Fault
     - Change
     - Caught by
   * - ``out_status_overwrite``
     - A status is posted while the last one is still stalled, so the stalled
       one is lost (``kpd_ldpc_out_status.v``).
     - ``a_sts_track``
   * - ``out_status_before_data``
     - A decoded status does not wait for its TLAST
       (``kpd_ldpc_out_status.v``).
     - ``a_sts_after_data``
   * - ``out_tlast_late``
     - A TB that ends on a whole 16-byte beat gets no TLAST there
       (``kpd_ldpc_out_pack.v``).
     - ``a_tb_bytes``
   * - ``job_seq_base``
     - Out commands number CBs from the next job's base
       (``kpd_ldpc_job.v``).
     - ``a_out_command``
   * - ``job_harq_on_drop``
     - A job with a descriptor error also sends harq commands
       (``kpd_ldpc_job.v``).
     - ``a_hq_command``
   * - ``job_missing_own_tag``
     - A job closes as missing when the front beat carries its own tag and
       a later job's (``kpd_ldpc_job.v``).
     - ``a_out_command``
   * - ``rx_fill_over_pending``
     - A fill is over while bank writes are still queued
       (``kpd_ldpc_rx.v``).
     - ``a_fill_owner``
   * - ``rx_owner_core_0``
     - A hand-off always records core 0 as the owner (``kpd_ldpc_rx.v``).
     - ``a_load_owner``, in the simulator only (known issue)
   * - ``rx_hand_younger``
     - Buffer 0 is handed to a core even when buffer 1 holds an older CB
       (``kpd_ldpc_rx.v``).
     - ``a_in_order``, in the simulator only (known issue)
   * - ``core_stall_without_forward``
     - A read issues with one write pending and nothing to forward
       (``kpd_ldpc_core.v``).
     - ``a_read_clear``
   * - ``core_forward_swap``
     - The read takes the word of the wrong write stage
       (``kpd_ldpc_core.v``).
     - ``a_read_latest``
   * - ``core_rotation_early``
     - A column's rotation is taken from the stage before the write
       (``kpd_ldpc_core.v``).
     - ``a_read_latest``, in the simulator only (known issue)
   * - ``harq_block_step``
     - The next read burst of a CB starts 256 bytes on instead of 512
       (``kpd_ldpc_harq_read.v``).
     - ``a_ar_burst``
   * - ``harq_wlast_record``
     - WLAST is taken from the burst being answered instead of the one being
       written (``kpd_ldpc_harq_write.v``).
     - ``a_w_last``
   * - ``harq_nine_reads``
     - Nine read bursts may be outstanding (``kpd_ldpc_harq_read.v``).
     - ``a_reads_bound``
   * - ``harq_read_early``
     - Reads do not wait for the writes of earlier jobs
       (``kpd_ldpc_harq_read.v``).
     - ``a_read_after_write``
   * - ``harq_buffer_overfill``
     - A read burst is issued without room in the read buffer
       (``kpd_ldpc_harq_read.v``).
     - ``a_buffer_bound``, in the simulator only (known issue)

Four faults are known issues of the proofs, because BMC does not reach them
within its depth. They are reported as ``FAIL formal_ldpc_fault_<name>``, and
the simulator catches each of them with the same property:

* ``rx_owner_core_0`` and ``rx_hand_younger`` need a hand-off. The first CB
  reaches its hand-off only after command, fill, bank writes and the pass,
  which is more than the 16 cycles of the rx runs, and ``rx_hand_younger``
  needs two buffers READY at once besides. So within the depth of the rx
  proof no buffer reaches READY or LOAD, and ``a_load_owner``,
  ``a_hand_owner`` and the hand-off half of ``a_in_order`` hold trivially
  there. A run to 16 cycles already takes two minutes on a quiet machine.
* ``core_rotation_early`` shows only on a read that takes a column's
  rotation from the RAM of rotations after a write-pass write. Within 22
  cycles every such read is forwarded, and loads write rotation 0, which the
  fault does not change.
* ``harq_buffer_overfill`` needs more than 128 beats in the read buffer,
  which at one R beat a cycle is far past the depth of the harq runs. The
  reservation that the fault removes is therefore checked by the simulator
  bench alone, where the slow phases of rx fill the buffer.

Results
-------

Times are wall-clock times of one run of each make target, with three sby
runs at a time, and the CPU time that sby reports in brackets. The machine
was shared and ran at a load average of 35 to 64 on eight cores, which
stretched every run about six times. An earlier run of ``make formal-ldpc``
on a quieter machine, with the out proof at depth 15 and without the pdr
runs of the job proof, took 5 minutes 8 seconds. Under the load above the whole target took 26 minutes 42 seconds,
most of it in the rx runs. That run took the harq proof to depth 16, which
was stopped unfinished after ten minutes, so the harq proof now stops at depth 14,
and the row below is from a run of the harq harness alone.

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - Run
     - Result
     - Time
   * - Out, six properties, BMC depth 18
     - no counterexample
     - 264 s (156 s)
   * - Out, ``a_tb_keep``, abc pdr
     - proved
     - 78 s (44 s)
   * - Job, four properties, BMC depth 30
     - no counterexample
     - 30 s (18 s)
   * - Job, four properties, abc pdr, one run each
     - proved
     - 1 to 40 s each
   * - Rx, seven properties, BMC depth 16
     - no counterexample
     - 870 s (140 s)
   * - Core, three properties, BMC depth 20
     - no counterexample
     - 63 s (34 s)
   * - Harq, eight properties, BMC depth 14
     - no counterexample
     - 26 s (19 s)
   * - Harq, ``a_ar_burst``, ``a_aw_burst``, ``a_rready``, abc pdr
     - proved
     - 1 to 9 s each
   * - 13 planted faults (``make formal-ldpc``)
     - caught by their property
     - 1 to 120 s each, rx 838 s under load
   * - ``rx_owner_core_0``, ``rx_hand_younger``, ``core_rotation_early``,
       ``harq_buffer_overfill`` (``make formal-ldpc``)
     - known issues, not caught within the depth
     - 4 to 113 s (CPU) each
   * - Simulator and Verilator, five benches, 30,000 to 40,000 cycles
       (``make formal-ldpc-sim``)
     - no assertion failed
     - under a minute each
   * - Simulator, 17 planted faults (``make formal-ldpc-sim``)
     - all caught by their property
     - under 10 s each

The whole of ``make formal-ldpc-sim`` took 14 minutes 26 seconds under the
same load, mostly in the Verilator builds.

Not covered
-----------

* The proofs are bounded apart from seven properties, and the depths cover
  only the first jobs, bursts or rows after reset. Longer traffic, full
  buffers and later iterations are seen by the simulator benches only.
* "Exactly one status per job" is shown as a safety property: no status
  without a waiting job and the tracked job's status in its place. That
  every job gets its status in the end is not proved. Tags take four values
  in the out proof, and CRC results and byte values are not checked.
* The job proof replaces the derivation with a stand-in, so the parameters
  themselves and the divider are not checked. A missing packet is accepted
  after any beat of another tag, not only of a later job's.
* The rx proof takes Qm = 2, four words a bank, Ncb' = 48 and E up to 64.
  Qm 4, 6 and 8 and longer CBs run in the simulator bench only.
* The core proof runs at four lanes with Zc of 2 to 4 and R up to 7, and its
  depth ends within the first iteration, so the wrap into the next
  iteration and the hard-decision pass are not reached. The owed count
  follows the specification's definition, which is the same rule the RTL
  counts with, so an error in that rule itself would not show.
* The harq proof covers CBs up to 31 words and never fills the read buffer
  (see the known issues above).
* The planted faults run in the simulator, not under Verilator, because a
  Verilator build of every copy would take longer than the target.
