kpd_ldpc test plan
==================

The LDPC decoder is checked at four levels. Each unit has a bench of its
own. A bit-true reference model, written from the specification alone,
decodes whole cases and is itself checked against py3gpp. The decoder core
is compared with the model CB by CB. Finally the top-level testbench plays a
case through ``kpd_ldpc_top`` and compares everything that leaves its ports
with the model's expected outputs. Expected values come from the model, from
py3gpp or from the transmitted data, and never from the RTL.

A top-level case starts as a scenario in JSON (``dv/tests/cases/ldpc``). The
case generator draws the TB bits, encodes and rate-matches them, turns them
into LLRs and writes a stimulus file. The model plays that file and writes
the expected outputs, and the testbench plays the stimulus against the RTL
and compares. Every scenario runs under Verilator (``make test-ldpc-top``).
The simulator (``make test-ldpc-top-sim``) runs the base, ``tb_`` and
``dr_l11_reset_sinks`` scenarios in four states, because the whole set took
half an hour there on a loaded machine.

Unit benches
------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - What it checks
   * - ``make test-ldpc_cfg``
     - ``kpd_ldpc_cfg`` against a cycle model of the register map, with its
       bound checker, and the C register header against the map.
   * - ``make test-ldpc_job``
     - ``kpd_ldpc_job`` against vectors computed from the TS 38.212 formulas,
       which are themselves checked against py3gpp. The vectors include one
       of each descriptor error and E_r at and just above 16·Ncb'.
   * - ``make test-ldpc_rx``
     - ``kpd_ldpc_rx`` on random jobs, with models of job, harq, the cores and
       out around it, against a Python model of rate recovery and combining.
   * - ``make test-ldpc_harq``
     - ``kpd_ldpc_harq`` with an AXI memory model and an rx model. Every burst
       and word is predicted by the bench, including the read-after-write
       rule between jobs (``retransmission_same_base_*``).
   * - ``make test-ldpc_core``
     - Smoke bench of ``kpd_ldpc_core`` on py3gpp-encoded CBs. The next CB is
       handed over while the previous hard decisions still wait for their
       release.
   * - ``make test-ldpc_out``
     - ``kpd_ldpc_out`` with two bench cores, on random cases and on the
       throughput case, and its CRC tables against py3gpp.
   * - ``make test-ldpc-tables``
     - The generated graph and schedule, lifting and CRC tables against
       their generators.
   * - ``make test-ldpc-core-model``
     - The core against the bit-true model, CB by CB, over every lifting
       size of both graphs. ``make test-ldpc-core-model-long`` runs the long
       set.

The message-level models of the CB pipeline and of the HARQ order
(``dv/ldpc/model_check``) sit outside this plan.

Reference model
---------------

The model (``dv/ldpc/model``, built by ``make ldpc-model``) holds the
register map, the job FIFO, pairing by tag, the derivation, rate recovery,
combining, the decoder with the decoder's row order, the CRCs and the HARQ
memory. It reads a stimulus file and prints the expected outputs. ``make
test-ldpc-model`` runs its self-tests:

- the model's graphs against py3gpp's base graphs,
- the derivation against ``nrDLSCHInfo`` over every TBS from 24 to 4,192
  bits, the segmentation limits and 400 random sizes, for both graphs, and
  against the generator's own derivation,
- each descriptor error and the interface document's worked example,
- rate recovery against ``nrRateRecoverLDPC``, and the generator's rate
  matching back through the model's recovery for NL 1 to 4 and limited
  buffers,
- noise-free decoding and the CRCs,
- the decoder against ``nrLDPCDecode`` (BG1) and against a floating-point
  layered decoder (BG2),
- every scenario of ``dv/tests/cases/ldpc``: the model must complete it,
  every status must carry the flags its job expects, and every TB decoded
  with a passing CRC must equal its source bits (unless its LLRs are zero or
  random).

Top-level testbench
-------------------

``tb_ldpc_top`` drives the APB and LLR ports from two threads, plays an AXI
memory with random ready and a latency range per channel, and drives random
``tready`` on both outputs. The memory, the LLR source and the sinks are
reset with the block. It checks, cycle by cycle:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Checks
   * - ``m_axis_tb``
     - Every beat's tag, TLAST, TKEEP and data against the model, in order.
       The payload holds while ``tvalid`` is high and ``tready`` low.
   * - ``m_axis_sts``
     - Every status beat exactly. A status may not come before the last data
       beat of its TB, nor while a write burst of its job is unanswered. The
       payload holds under backpressure.
   * - ``m_axi`` reads
     - Address and length of every burst, per job in the model's order. INCR,
       size 5, at most 16 beats, inside one 512-byte block, ID 0, AxCACHE and
       AxPROT from the job's copy of AXI_ATTR, at most eight outstanding, and
       ``rready`` high out of reset. A read of a word that an earlier job
       writes before that write is answered fails the case.
   * - ``m_axi`` writes
     - The same burst checks, ``wstrb`` all ones, ``wlast`` on the last beat
       and no W beat before its AW. At the end every word the model writes
       must hold the model's value, and no other word may have been written.
   * - APB
     - Exactly one wait state, ``pslverr`` as the model answers, read data
       where the case gives it, and ``prdata`` zero outside a read's ready
       cycle.
   * - Registers and ``irq``
     - At the end, every register the model lists is read and compared.
       ``irq`` is compared throughout with IRQ_STATUS and IRQ_ENABLE as
       rebuilt from the port events, once the expected level has held for
       four cycles.
   * - Reset
     - From the second cycle of a reset, no ``tready``, ``pready``, valid,
       ``rready``, ``bready`` or ``irq`` may be high. The outputs after a
       reset are compared with the model's next segment. Outputs that a reset
       cuts short are reported in the log and not failed.
   * - All
     - An unknown value on a handshake output or ``irq`` fails, as does a
       watchdog of 200,000 cycles (or the case's own) without progress.

The runner (``dv/ldpc/scripts/run_ldpc_cases.py``) generates each case,
runs the model, packs both into one record file and runs the simulation. A
case passes only with its PASS line and a clean exit, and a generator or
model failure fails it. The generator also runs the model on its own output
and fails when a job's ``expect_flags`` or ``expect_status`` differ from the
model's status, when a job expected decoded with a passing CRC does not
return its source bytes, or when ``expect_derived`` no longer holds. So a
scenario cannot lose the corner it was written for without failing.

Scenarios
---------

Every scenario below runs in ``make test-ldpc-top`` and ``make
test-ldpc-top-sim``. The ``dr_`` scenarios answer rows of the design review
and the ``cc_`` scenarios the corner cases of the plan.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Scenario
     - Covers
   * - ``main_path``
     - One BG1 CB at Zc 384 with clean LLRs.
   * - ``multi_cb``
     - A TB of 7 CBs, 64QAM on two layers, with noise.
   * - ``bg2_small``
     - BG2 TBs of 24, 256 and 3,000 bits.
   * - ``harq_rv0_rv2``
     - The interface document's TB as rv 0 and rv 2, pushed back to back.
   * - ``harq_prior_rv3``
     - rv 3 combining the soft bits that the model computes for an earlier rv 0.
   * - ``errors``
     - Every descriptor error with ENABLE clear, a refused push, framing
       errors, read and write error responses, a failing CRC and MAX_ITER
       written as 0.
   * - ``reset_between_jobs``
     - A reset between two jobs and the reset values after it.
   * - ``tb_apb_regs``
     - Reset values, access types, field masks, ``pslverr``, W1C,
       CLEAR_COUNTERS and the ignored address bits.
   * - ``tb_axi_errors``, ``tb_axi_random``
     - Error responses on chosen bursts, and random ready and latencies up to
       250 cycles on every AXI channel.
   * - ``tb_backpressure``
     - Random ``tready`` on both outputs and gaps in the LLR stream.
   * - ``tb_desc_error``
     - Raw descriptor words in error between good jobs.
   * - ``tb_harq_back_to_back``
     - Three transmissions of one TB pushed together, with writes answered
       after 300 to 400 cycles.
   * - ``tb_lost_tlast``, ``tb_lost_packet``, ``tb_orphan_packet``, ``tb_packet_before_push``
     - The framing faults of the interface, one each.
   * - ``tb_maxiter_enable_mid``
     - MAX_ITER and ENABLE written while a job runs.
   * - ``tb_push_full``
     - Eight queued jobs, a refused ninth push and its retry.
   * - ``tb_reset_mid``
     - A reset while a packet streams and a job is queued.
   * - ``dr_l4_framing``
     - One TB's transmissions threaded through a lost TLAST, a short packet
       without TLAST, a lost packet, a stray packet that blocks a job until
       its own job is pushed (the blocked job is pushed again and takes its
       packet), and a packet ahead of its push. Every job's flags, the
       decoded bytes and the HARQ memory are asserted.
   * - ``dr_l5_slow_writes``
     - rv 0, 2, 3 and 1 of a 3-CB TB pushed together with an unrelated job,
       writes answered after 500 to 700 cycles.
   * - ``dr_l6_writeback_off``
     - rv 0, rv 2 without write-back (its status returns the old length) and
       rv 3 combining that length, pushed back to back, with stale words past
       the stored length. The second TB is the interface document's, whose
       rv 2 status must return 467.
   * - ``dr_l7_three_tx``
     - Three transmissions of two TBs whose Ncb' (18,708 and 7,317, the second
       with a limited buffer) is not a multiple of 32, up to a full buffer.
   * - ``dr_l9_maxiter_queued``
     - MAX_ITER copied at the push for queued jobs, a started job held with
       ENABLE clear, and ENABLE cleared while a job runs. Each job's
       iteration count is asserted with ET off.
   * - ``dr_l11_formula_b2b``
     - The interface document's TB as rv 0, 2 and 3 pushed before any status,
       STORED_LEN 467 and 723 written from the formula, slow writes.
   * - ``dr_l11_reset_sinks``
     - Two resets while both sinks stall, writes are in flight and a packet
       streams, each followed by an APB access in the first cycle.
   * - ``dr_l12_e_limit``
     - E_r = 16·Ncb' decoded (full buffer with LLRs of +127 and -128, a
       limited buffer, Qm 8 on four layers), and the next E_r above it, or
       one of two E values above it, refused.
   * - ``cc_filler_column``
     - F = 0 in both graphs, and filler over whole columns (BG1 Zc 192, BG2
       Zc 30 and a 2-CB BG2 TB), each crossed by a retransmission.
   * - ``cc_k0_in_filler``
     - k0 inside the filler, at its first position and just after it, in
       both graphs, with the combined retransmission.
   * - ``cc_lbrm``
     - Limited buffers on 3-CB and 2-CB TBs through rv 0 to 3, a TBS_LBRM
       large enough to change nothing, and Ncb at K - 2Zc and one below.
   * - ``cc_wraps``
     - E up to 16 times Ncb', with E/Qm = Ncb' for Qm 8, tiny lifting sizes
       and a 2-CB limited buffer.
   * - ``cc_qm_nl``
     - Qm 2, 4, 6 and 8 on 1 to 4 layers, each with two E values and, below
       Qm·NL = 32, CB boundaries inside a beat.
   * - ``cc_crc16_crc24a``
     - C = 1 with CRC16 and CRC24A at the size limits of both graphs, and
       failing TB and CB CRCs with their counts.
   * - ``cc_many_cb``
     - C = 20 in each graph.
   * - ``cc_maxiter1_et``
     - MAX_ITER 1 from the descriptor and from the register, 63 iterations,
       ET on and off with exact iteration counts.
   * - ``cc_lifting_bg1``, ``cc_lifting_bg2``
     - The smallest lifting size of each of the eight sets and a large one of
       each, for each graph.
   * - ``cc_backpressure_multi``
     - Multi-CB TBs with ``tready`` at 6 % and 3 %, so backpressure reaches
       the input.
   * - ``cc_desc_limits``
     - The descriptor rows that ``errors`` leaves out (TBS below 24 and above
       1,277,992, NL 0, Qm 0 and 10, Q below C, COMBINE with STORED_LEN W + 1)
       and the values just inside (STORED_LEN = W, Q = C, a base above 4 GB,
       STORED_LEN 1,023 without COMBINE). A refused job whose packet has no
       TLAST and a refused job whose packet never comes are included.

``make test-ldpc-top-long`` runs the scenarios in
``dv/tests/cases/ldpc/long``, which are too slow for CI. ``cc_max_cb``
decodes the largest TB (BG1, TBS 1,277,992, C = 152) as rv 0 and then as a
combined rv 2.

Random regression
-----------------

``make regress-ldpc-ci`` runs seeds 1 to 10 of the constrained-random
generator in CI, and ``make regress-ldpc SEEDS=N`` runs seeds 1 to N (20
unless set, since the shared regression fragment sets SEEDS). A seed draws
one to five jobs (nine in the full-FIFO order below) of both graphs, Qm, NL
1 to 4, limited buffers, rv, ET, MAX_ITER, write-back, combining with random
stored words, read and write error responses, framing faults, LLR gaps,
memory latencies and ready rates, and output backpressure. About one job in
two that could be a retransmission continues an earlier TB, combining the
length its last transmission's status returns, so chains of several
transmissions occur. About one job in twelve gets a descriptor error.

Each seed then takes one of four step orders: plain interleaving of pushes
and packets, a full FIFO (nine small jobs pushed with ENABLE clear, the
refused push and its retry), an ENABLE toggle (every earlier status first,
then pushes with ENABLE clear, STATUS read, MAX_ITER written) or a reset in
the middle of traffic, followed at once by APB accesses. Jobs before a reset
write nothing and no later job refers to them, because a reset cuts them at
an unknown point.

Performance
-----------

The budgets of the specification are measured by these targets. Each run
also compares its outputs with the model.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Target
     - Figure
     - Limit
   * - ``make perf-ldpc-decoder``
     - BG1 Zc 384, 24 rows, 8 iterations, first column load to last hard
       decision, with circulant and stall cycles against the schedule
       generator's cycle model
     - 2,400 cycles
   * - ``make perf-ldpc-input``
     - Input rate over a CB with 8,192 ≤ E ≤ Ncb', Qm 2, 4, 6 and 8, and
       with repetition
     - 0.95 and 0.5 beats a cycle
   * - ``make perf-ldpc-latency``
     - One-CB TB, status after its last LLR, rv 0 and rv 2 at full length
     - 3,600 and 4,400 cycles
   * - ``make perf-ldpc-load-new``
     - Four TBs of TBS 53,288, first LLR beat to last status
     - 33,750 cycles
   * - ``make perf-ldpc-load-retx``
     - The same slot as rv 2 retransmissions
     - 56,250 cycles

Stimulus generated without py3gpp
---------------------------------

The generator uses py3gpp for the CRCs, segmentation, encoding and full-buffer
rate matching, and does these steps itself:

- Limited-buffer rate matching. py3gpp has none, so the generator selects
  bits from the first Ncb positions of the codeword, skips the filler and
  interleaves them.
- E_r for NL layers. ``nrRateMatchLDPC`` takes one layer, so each CB is
  matched alone with its own E_r computed for NL layers.
- BG2 with Zc up to 64. ``nrLDPCEncode`` picks the wrong shift set for these
  codes, so the generator calls py3gpp's base graph and encoder core
  directly and checks every codeword against its parity checks.

Two cross-checks of the model are narrower for the same reasons.
``nrRateRecoverLDPC`` fails when E is an exact multiple of Ncb', so the
model's recovery is compared with it only on other configurations, and cases
with E = k·Ncb' (such as ``dr_l12_e_limit``) rely on the round trip through
the generator. ``nrLDPCDecode`` makes the same shift-set choice for small BG2
codes, so the decoder is compared with it on BG1 only.

Case files
----------

The stimulus (``.stim``) and the expected outputs (``.exp``) are text, one
record a line, with ``#`` starting a comment. In the stimulus, gaps, waitsts
counts and ``set`` values are decimal. In the expected outputs, the TB
length, a burst's job index and beat count, and ``perf`` values are decimal.
Every other number is hex.

.. list-table:: Stimulus records
   :header-rows: 1
   :widths: 46 54

   * - Record
     - Meaning
   * - ``set NAME VALUE``
     - A testbench setting (seed, memory latencies, ready rates, watchdog).
   * - ``mem ADDR WORD``
     - Initial memory word, 32 LLRs with LLR 31 first.
   * - ``rderr ADDR``, ``wrerr ADDR``
     - The burst starting at ADDR answers with an error.
   * - ``apb GAP W ADDR DATA``, ``apb GAP R ADDR DATA|x``, ``apb GAP E ADDR``
     - A write, a read (checked unless ``x``) or an access that must end in
       ``pslverr``.
   * - ``push GAP TAG D0 .. D7``, ``pushfull GAP TAG D0 .. D7``
     - The eight descriptor words and JOB_PUSH, taken or refused.
   * - ``beat GAP TAG LAST DATA``
     - One LLR beat.
   * - ``waitsts [apb|llr] N``
     - Wait until N statuses have been accepted, in both threads unless one
       is named.
   * - ``reset GAP``, ``end``
     - A reset of the block, the source, the sinks and the memory, and the
       end of the case.

.. list-table:: Expected-output records
   :header-rows: 1
   :widths: 30 70

   * - Record
     - Meaning
   * - ``tb TAG LENGTH BYTES``
     - One TB's bytes.
   * - ``sts WORD``
     - One status beat.
   * - ``rd JOB ADDR BEATS``, ``wr JOB ADDR BEATS``
     - One burst of the job with this push index.
   * - ``memw ADDR WORD``
     - A memory word at the end of the case.
   * - ``reg ADDR VALUE``
     - A register at the end of the case.
   * - ``reset``
     - The start of the next segment.

Records are played in file order. A record of one thread is held up only by
its own thread, so the order of a refused push, a read of a changing
register, an IRQ_STATUS clear or a CTRL.ENABLE change must be made certain
by a ``waitsts`` before it, or by ENABLE being clear.

Results
-------

Every scenario passes under Verilator (``make test-ldpc-top``, 40 scenarios).
All 40 also passed once under the simulator, before its CI set was cut to
the base, ``tb_`` and reset scenarios (``make test-ldpc-top-sim``), ``make
regress-ldpc-ci`` passes its ten seeds, ``make regress-ldpc SEEDS=40`` its
40, and ``make test-ldpc-model`` passes with every scenario. ``make
test-ldpc-top-long`` passes ``cc_max_cb`` in 156,628 cycles. Its run takes
about half an hour on a shared machine, most of it in encoding 304 CBs,
which is why it stays out of CI. The three slowest scenarios in CI are
``dr_l6_writeback_off``, ``dr_l11_formula_b2b`` and ``dr_l5_slow_writes``.
The first two each carry three transmissions of the interface document's
7-CB TB, and the third four transmissions with slow writes.

A trace of ``dr_l5_slow_writes`` and of ``tb_harq_back_to_back`` shows every
combining job's first read issued four cycles after the last write response
of the job before it. In ``tb_harq_back_to_back`` that read came about
2,400 cycles after the job's packet had ended, so the read-after-write rule
is exercised and not merely met.

The unit benches, ``make test-ldpc-core-model`` and the performance targets
were not run for this plan.

Known gaps
----------

- ``waitsts`` counts statuses since the start of the case. After a reset
  the model also counts the statuses of jobs that the reset cut, which the
  testbench never sees, so a scenario must not wait on a status count
  after a reset. The scenarios and the random generator avoid it, and the
  final register reads still check the counters.
- A TB whose transmission carries no systematic bits (rv 1 or 2 of BG2
  without combining), or whose LLRs are all zero, decodes to zeros, and
  zeros pass the CRCs because they start from zero. The status then shows
  a decoded TB with passing CRCs. This is the specified behaviour, and the
  scenarios that assert a passing CRC avoid such transmissions.
- Seeds 1 to 10 of ``make regress-ldpc-ci`` happen to draw a single
  retransmission, no chain and no ENABLE toggle. Seeds 1 to 40 (``make
  regress-ldpc SEEDS=40``) draw each step order and chains of up to three.
- ``tb_harq_back_to_back`` gives its third job STORED_LEN 495 (W), while the
  job before it wrote 470 words, so words 470 to 494 are read without having
  been written. The model and the memory both return zeros there, so the
  case still checks the design, but it is not what software would send.
  ``dr_l5_slow_writes`` and ``dr_l11_formula_b2b`` take the length from the
  previous status instead.
- Expectations in a scenario are checked with the decoder's row order from
  the generated table. A run with another row order (``LDPC_ROW_ORDER``)
  can make an expectation on a noisy job fail in the generator.
- ``dr_l11_reset_sinks`` places its second reset in the middle of a packet
  by timing alone (a gap of 8,000 cycles before the packet and 9,000 before
  the reset). Nothing checks that the reset lands there.

Coverage
--------

The coverage target is not yet part of ``make check``, and it has not yet
finished a run on the committed RTL, so this section gives no figures. An
earlier run on a working copy with timing edits, whose benches were built at
different RTL states, is not a measurement and is not quoted.

``make coverage-ldpc`` builds the unit benches of ``kpd_ldpc_cfg``,
``kpd_ldpc_job``, ``kpd_ldpc_rx``, ``kpd_ldpc_harq``, ``kpd_ldpc_out`` and
``kpd_ldpc_core``, the core's model bench and the top-level testbench again
with line, branch and cover-point coverage. Each unit bench runs the seeds or
vectors of its own test target, the model bench runs the CI vectors, and the
top-level testbench runs every directed scenario and random seeds 1 to 10.
The data are then merged. Only files under ``rtl/ldpc`` count, the generated
tables included, and the target fails below 90 % of the lines or of the
branches, on a bench that fails, or on a cover point of the table below that
was never hit. A bench whose only failures are listed in the known issues
still counts. The harq bench is one, because it ends in ``$fatal`` on
``read_rate_latency_100``, so its data are written from an exit callback
(``dv/ldpc/cov/kpd_ldpc_cov_exit.sv``). Exclusions are listed in
``dv/ldpc/cov/exclusions.txt``, each with its reason.

The cover points are ``cover property`` statements in
``dv/sva/kpd_ldpc_cover.sv``, bound into ``kpd_ldpc_top``, so only the
top-level testbench can hit them. Several look inside the units by
hierarchical name (the cores' modes, rx's buffer states and streams, harq's
read cursor and write count, and the job unit's pairing), so a renamed
signal there breaks the coverage build rather than the cover point.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover points
     - Event
   * - ``ldpc_nl_1``, ``ldpc_nl_2``, ``ldpc_nl_3``, ``ldpc_nl_4``
     - A job with NL 1, 2, 3 or 4 leaves the job FIFO.
   * - ``ldpc_qm_2``, ``ldpc_qm_4``, ``ldpc_qm_6``, ``ldpc_qm_8``
     - rx takes a CB command with each Qm.
   * - ``ldpc_e_above_ncb``
     - rx takes a CB with E > Ncb', whose streams repeat.
   * - ``ldpc_two_e_values``
     - A CB's E differs from that of the first CB of its TB.
   * - ``ldpc_one_cb_crc16``, ``ldpc_one_cb_crc24a``
     - out takes a TB of one CB with CRC16, and one with CRC24A.
   * - ``ldpc_desc_error``
     - out takes the command of a job with a descriptor error.
   * - ``ldpc_packet_before_push``
     - A beat waits at the front of the input while no job in the FIFO, in
       the derivation or in the pairing carries its tag.
   * - ``ldpc_packet_missing``, ``ldpc_packet_short``, ``ldpc_packet_long``
     - A job closes as packet missing, and rx reports a short and a long
       packet.
   * - ``ldpc_cb_mid_beat``
     - A CB's first segment starts at a lane other than 0.
   * - ``ldpc_stream_wrap``
     - A stream wraps from Ncb' − 1 to 0.
   * - ``ldpc_buffers_full_stall``
     - Both CB buffers hold a filled CB (past their fill) while a beat waits
       at the input.
   * - ``ldpc_rows_4``, ``ldpc_rows_all``
     - A core takes a CB of 4 rows, and one of every row of its graph.
   * - ``ldpc_et_early``
     - ET stops a CB before MAX_ITER.
   * - ``ldpc_max_iter_reached``
     - A CB with ET set is still unsettled after MAX_ITER iterations.
   * - ``ldpc_core_holds_result``
     - A core holds its hard decisions while it decodes its next CB.
   * - ``ldpc_cores_out_of_order``
     - A core's hard decisions become valid while the other core still
       decodes an older CB.
   * - ``ldpc_read_raw_wait``
     - harq's read cursor holds a burst that waits on the read-after-write
       rule.
   * - ``ldpc_read_buffer_full``
     - A read burst waits for room in the 128-beat read buffer.
   * - ``ldpc_status_writes_outstanding``
     - A status beat is taken while write responses are outstanding.
   * - ``ldpc_axi_read_error``, ``ldpc_axi_write_error``
     - An error response on R and on B.
   * - ``ldpc_tb_backpressure``, ``ldpc_sts_backpressure``
     - The TB stream and the status stream are held by ``tready``.
   * - ``ldpc_push_refused``
     - A JOB_PUSH write ends in ``pslverr`` because the FIFO is full.

``make regress-ldpc-cov SEEDS=N`` runs random seeds 1 to N (500 unless
set) on the same coverage build, four at a time unless ``LDPC_RCOV_JOBS``
says otherwise. Every output is checked against the model as in ``make
regress-ldpc``, and the coverage of the seeds alone is reported with the
exclusions and cover points above. The target also writes how often each
main setting was drawn (BG, Qm, NL, C, rv, combining, errors and the step
order) to ``build/ldpc_regress_cov/settings.txt``. The seeds run on a copy
of the binary, and the RTL's difference from the last commit at the time of
the build is kept next to it in ``rtl_state.txt``. The target is not part
of CI.
