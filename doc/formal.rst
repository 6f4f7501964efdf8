Formal verification
===================

Six blocks have properties that random simulation misses most easily, and we
prove them with SymbiYosys at small sizes: the flop FIFO ``kpd_fifo``, the
list-decoder dispatcher in ``kpd_scl``, the scheduler ``kpd_sched``, the
LLR buffers ``kpd_llrbuf``, pass 2 of the planner with its limit and list
units, and the CRC check ``kpd_crc``. The last two carry two of the three
invariants of the requirements: per-slot counts stay within the limits with
sets mapped whole in priority order, and a result is posted only when both
the CRC and the RNTI match. Yosys reads the sources through its
built-in slang front end. It accepts immediate assertions and a clocked
``assert property`` of one expression only, so every property is written
twice in the same harness. With ``FORMAL`` defined the harness holds the
one-expression form, in which the previous cycle comes from registers of the
harness. Without it the harness holds the same rules as concurrent SVA
(``|->``, ``|=>``, ``$stable``), and a random testbench runs them in the
simulator.

``make formal`` runs the proofs and then every planted fault, and
``make formal-sim`` runs the concurrent form in the simulator. Both print one
``PASS`` or ``FAIL`` line per check and end with a count. To run one harness,
call ``dv/formal/run_formal.py --build <folder> --unit llrbuf`` (or ``fifo``,
``scl``, ``sched``), which takes that harness's proofs and the faults named
after it, and add ``--only proofs`` or ``--only faults`` for one half. An undecided proof,
a time-out or a property that is missing from the proof model is a failure.
Everything is built in ``build/formal``.

Every proof is unbounded. The FIFO, scheduler and LLR-buffer proofs use abc
pdr. The dispatcher, planner and CRC proofs use k-induction of depth 3 with
smtbmc, where the basecase checks three cycles from reset and the step shows
that three cycles satisfying every assertion are always followed by one that
does. Helper assertions (named ``h_``) state the agreements between the
harness and the design that make the properties inductive, and they are
proved like the others.

FIFO
----

The harness instantiates ``kpd_fifo`` with ``WIDTH = 4`` and ``DEPTH_W = 2``
(four entries) and leaves every input free, apart from reset in the first
cycle. It tracks one word chosen by a free input (``track_pick``) at its push.
It records the word's data and the number of words ahead of it, and counts
that number down at every pop. When the count reaches zero the word must be
at the head. Because the tracked word can be any word with any data, a lost,
duplicated or reordered word fails this check.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Rule
     - Kind
   * - ``a_level_bound``
     - ``level`` never exceeds the depth.
     - unbounded (abc pdr)
   * - ``a_level_count``
     - ``level`` equals pushes minus pops since reset.
     - unbounded (abc pdr)
   * - ``a_valid_empty``
     - ``m_valid`` is high exactly when ``level`` is not zero.
     - unbounded (abc pdr)
   * - ``a_output_hold``
     - A stalled output keeps ``m_valid`` high and ``m_data`` stable.
     - unbounded (abc pdr)
   * - ``a_track_head``
     - The tracked word is at the head, valid and with its own data, once
       every word ahead of it has left.
     - unbounded (abc pdr)

All five are proved together in about 1 s.

Dispatcher
----------

The harness instantiates ``kpd_scl`` with ``DECODERS = 2``. The real decoder
is far too large for a proof, so the proof and its testbench read
``dv/formal/kpd_scl_dec_stub.sv`` in place of ``rtl/scl/kpd_scl_dec.v``. The
stand-in has the ports of ``kpd_scl_dec``. It reads its buffer for any number
of cycles, pulses ``buf_release``, works for any number of cycles and then
sends eight path beats through an output register. Like the real decoder it
reports idle as soon as its last beat is loaded, even while that beat still
waits for ``m_ready``. The two wait decisions are left undriven in the proof,
so SymbiYosys treats them as free inputs, and they are random in simulation.
The channel LLRs are not read, so their flops drop out of the model.

The harness constrains the rate-recovery side as the specification does:

* a beat that is not taken stays valid with the same payload,
* ``s_first`` is set exactly on the first beat of a candidate,
* candidates carry consecutive sequence numbers.

Sequence numbers are compared on their low three bits. At most seven
candidates are in flight (three buffers and four entries of the order queue,
which overlap), so any lost, repeated or reordered candidate still shows. The
harness reads the dispatcher's buffer states, the buffer held by each decoder
and the dispatch strobes by hierarchical reference. A decoder holds its
buffer from its start until its ``buf_release``.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Rule
     - Kind
   * - ``a_load_owned``
     - A beat is written only into a free buffer (first beat) or the buffer
       being loaded.
     - unbounded (k-induction, depth 3)
   * - ``a_dispatch_full``
     - Only a fully loaded buffer is dispatched.
     - unbounded (k-induction, depth 3)
   * - ``a_dispatch_order``
     - Candidates leave the buffers in arrival order, each once.
     - unbounded (k-induction, depth 3)
   * - ``a_start_idle``
     - A decoder is started only when idle, and never two in one cycle.
     - unbounded (k-induction, depth 3)
   * - ``a_owner_busy``
     - A buffer held by a decoder is in the busy state.
     - unbounded (k-induction, depth 3)
   * - ``a_owner_exclusive``
     - The two decoders never hold the same buffer.
     - unbounded (k-induction, depth 3)
   * - ``a_dispatch_prompt``
     - A loaded buffer is dispatched in the same cycle when any decoder is
       idle.
     - unbounded (k-induction, depth 3)
   * - ``a_path_order``
     - Path beats leave in sequence-number order, with nothing lost or
       repeated.
     - unbounded (k-induction, depth 3)
   * - ``a_path_eight``
     - Every decode gives exactly eight path beats, the last one flagged.
     - unbounded (k-induction, depth 3)
   * - ``a_path_hold``
     - A stalled path beat stays valid with the same payload.
     - unbounded (k-induction, depth 3)
   * - ``h_buffers``
     - Helper: the buffer states agree with the load in progress, with the
       queue of loaded buffers (every entry full and carrying the next
       sequence numbers) and with the buffers held by the decoders.
     - unbounded (k-induction, depth 3)
   * - ``h_order``
     - Helper: every order-queue entry matches the current decode of its
       decoder, or the last path of the previous decode when the decoder
       was started again while that path still waits at the head.
     - unbounded (k-induction, depth 3)
   * - ``h_decoders``
     - Helper: each stand-in decoder is queued once while busy, and twice
       in the restarted case above. Its output register and path count
       agree with the beats sent at the port.
     - unbounded (k-induction, depth 3)

All thirteen are proved together by smtbmc with yices in about 3 s.
Without the helpers abc pdr decided none of the properties but
``a_start_idle`` within 4 minutes each, and the others were checked only to
30 cycles from reset. The helpers also run in the simulator, where they
held for 30,000 cycles with three seeds.

Scheduler
---------

``kpd_sched`` has no size parameters, so the harness keeps all 32 contexts and
narrows the environment instead. Only contexts 0 and 1 of cell 0 are ever
committed, each with up to three decodes in its C list and three in its
special list. Progress and verdicts name the same two contexts. The
descriptor and snapshot RAMs are replaced by
``dv/formal/kpd_ram_sp_stub.sv``, which has the module name and ports of
``kpd_ram_sp`` and leaves its read data undriven, so every read returns a free
value. The sby file reads the stand-in in place of ``rtl/common/kpd_ram_sp.v``
and the simulator bench uses the real RAM.

The harness follows each context from its commit to its release pulse and
counts the jobs issued and the verdicts received for it. It constrains the
other units as follows:

* a context is committed only after its previous release,
* progress for a context stops at its closed event, and a zero-count context
  gets none after its commit,
* a verdict only arrives for a context that has a decode in flight,
* ``crcq_full`` rises only in the cycle after a job transfer, because only a
  job fills the CRC queue.

Descriptor and snapshot writes are free, so reads are stalled at random.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Rule
     - Kind
   * - ``a_release_live``
     - A release pulse names a committed context that has not been released
       since its commit, so every commit is released once.
     - unbounded (abc pdr)
   * - ``a_release_verdicts``
     - A context is released only when it is closed and has one verdict per
       decode, or when its commit had no decodes.
     - unbounded (abc pdr)
   * - ``a_release_prompt``
     - A context that is due (as in ``a_release_verdicts``) is released no
       more than two cycles later. The second cycle is needed when both
       contexts become due together, and a bound of one cycle fails.
     - unbounded (abc pdr)
   * - ``a_cancel_zero``
     - ``cancel_valid`` pulses, with the cell and context, exactly in the
       cycle after a commit with no decodes.
     - unbounded (abc pdr)
   * - ``a_issue_bound``
     - A job belongs to a committed context and never takes its issued count
       past its committed count.
     - unbounded (abc pdr)
   * - ``a_issue_order``
     - The descriptor read for a job is entry ``n`` of the C list for the
       ``n``-th job, and entry ``63 - m`` for the ``m``-th special job after
       it, so no descriptor is issued twice or skipped.
     - unbounded (abc pdr)
   * - ``a_release_issued``
     - At its release a context has issued every committed decode.
     - unbounded (abc pdr)
   * - ``a_offer_crcq``
     - ``m_job_valid`` is never high while ``crcq_full`` is.
     - unbounded (abc pdr)
   * - ``a_busy``
     - ``busy`` is high exactly while an issued decode has no verdict.
     - unbounded (abc pdr)
   * - ``h_tracked``
     - Helper: the context table, issue and verdict counters and
       ``outstanding_reg`` equal the harness counts, and the other 30
       contexts stay empty.
     - unbounded (abc pdr)

In a first run without ``h_tracked`` (and with the memories mapped late, as
below) abc pdr had proved three of the nine properties after three minutes.
With the helper all ten are proved together in about 60 s. The harness reads
``committed_reg``, the counters of contexts 0 and 1, ``state_reg``,
``sel_reg`` and the descriptor read address by hierarchical reference, so
renaming them inside ``kpd_sched`` means editing ``kpd_sched_props.sv``.

The sby script makes undriven nets free inputs, then maps the memories to
flops and optimizes before the proof (``setundef -undriven -anyseq``,
``memory_map`` and ``opt -full``). Without the first step ``opt`` fixed the
undriven read data of the RAM stand-in, and with it the descriptor's last
symbol that readiness compares, to a constant. SymbiYosys otherwise maps them after its
own optimization, and the model of the 32-entry tables grows to over two
million gates, which took 90 s to build and made BMC impractical.

LLR buffers
-----------

The harness instantiates ``kpd_llrbuf`` with the RAM stand-in in the four
buffer banks and the row read port idle, so the written bits and the LLR
data drop out of the model. The stream is limited to cells 0 and 1, four
contexts a cell, slots 0 and 1, symbols 0 to 3 and PRBs 0 and 1. The RE
position, RE count and ``tlast`` of a beat are free, so malformed beats and
framing breaks are included. Eight contexts allow a fifth window to wait for
a buffer while all four are bound.

The harness records every binding (the buffer and the window's cell and
context), the closed events and buffer releases it has seen, and every free.
It constrains the planner, the scheduler and the gather:

* a window is published only for a context that is not live, with
  ``first <= last <= first + 2``,
* a cancel names a live context once, and never one whose buffer the gather
  has released,
* the gather releases only a buffer that progress has reported as bound, once
  a binding, and never a buffer of a cancelled context,
* a context is retired (released by the scheduler) once it is cancelled, or
  once it is closed and holds no buffer, never in the cycle of its own
  cancel, and only then can it be published again.

A cancelled context may be retired while it still holds a buffer, as the
scheduler does one cycle after the cancel. That is the buffer a beat bound in
the cycle of the cancel, which ``kpd_llrbuf`` frees one cycle after the
cancel.

``hold_cells`` is free.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Rule
     - Kind
   * - ``a_bind_clean``
     - A buffer is bound only when it is free, so a bound buffer is never
       bound again before it is freed.
     - unbounded (abc pdr)
   * - ``a_bind_single``
     - The bound head window of each cell holds its buffer under its own
       cell and context, so no buffer serves two windows.
     - unbounded (abc pdr)
   * - ``a_free_cause``
     - A buffer is freed only after its closed event and its release have
       both arrived, or when its context is cancelled in this or the
       previous cycle.
     - unbounded (abc pdr)
   * - ``a_write_bound``
     - A row write goes only to a buffer that is bound to the context of the
       beat.
     - unbounded (abc pdr)
   * - ``a_free_prompt``
     - A buffer is free in the cycle after both its closed event and its
       release have arrived.
     - unbounded (abc pdr)
   * - ``a_publish_ready``
     - Every publish that the planner may make (a context that is not live)
       is accepted in its own cycle, however many windows were cancelled
       before it.
     - unbounded (abc pdr)
   * - ``a_queue_live``
     - Every window entry of cells 0 and 1 belongs to a live context that is
       neither cancelled nor closed, and no other entry is valid. A cancelled
       window is therefore never the head, from the cycle after its cancel.
     - unbounded (abc pdr)
   * - ``a_input_flows``
     - The beat at the head of the input queue is taken, or closes a window
       early, in every cycle unless its cell is on hold or all four buffers
       are bound. A cancel never holds it.
     - unbounded (abc pdr)
   * - ``h_tracked``
     - Helper: allocation, closed and released flags and the owner of every
       buffer equal the harness record.
     - unbounded (abc pdr)

Its sby script makes undriven nets free before it maps the memories and
optimizes, as the scheduler's does, so no undriven stand-in output is folded
to a constant. All nine are proved together in 36 s (134 s while the machine was loaded). In a run without the helper,
``a_free_prompt`` was still undecided when the five-minute limit stopped it.
The harness reads the binding strobe, ``free_buf``, the head registers, the
buffer state and owner registers, the ``free_this`` strobes of ``g_alloc``,
the write port of ``u_bank``, the input queue handshake, ``act_close_early``
and the ``valid_reg`` of every ``g_win`` window block by hierarchical
reference.

Planner limits and set order
----------------------------

The harness instantiates ``kpd_plan_pass2`` for cell 0, with its own
``kpd_plan_visit``, ``kpd_plan_limits`` and ``kpd_plan_list``, and keeps the
cell small: sets 0 to 3 are monitored, each with a free class (CSS or USS), a
free CORESET and occasions at symbols 0 and 1, and sets 4 to 9 and cells 1 to
3 monitor nothing. The four windows, their contexts and first symbols, the
CORESET sizes, the slot, the numerology, the limit registers and the cell
counts are free, but are taken only while pass 2 is idle, so they stay
still while a cell is mapped. The limits themselves are free (any
``M_MAX``, ``C_MAX``, ``N_CAP`` and cell counts of the registers' widths).

Everything that only decides where a candidate lands is abstracted, because
the limit rule must hold wherever it lands:

* configuration reads and the divider's quotient and remainder are free
  inputs, so the candidate counts, sizes, RNTI masks and first CCEs are
  arbitrary,
* ``dv/formal/kpd_plan_hash_stub.sv`` stands in for ``kpd_plan_hash``, busy
  from its start to a done pulse of free latency, with a free seed,
* ``dv/formal/kpd_plan_cam_stub.sv`` stands in for ``kpd_plan_cam`` and
  answers any lookup with a free hit and index at a free time,
* the decode data and occupancy RAMs of the list are the RAM stand-in, so
  every read returns a free value.

With a free occupancy map the CCE counter of the list can be compared with
``C`` but not with the real number of distinct CCEs, and a merge can name
any entry. The simulator bench runs the same harness on the real CAM, hash,
RAMs and divider, with random configuration reads.

The harness counts the new decodes (list state ``L_NEW_WR``) of the set
being mapped per window and class. It folds them into the kept counts at the
next set's checkpoint or at the commit, and discards them when the list
enters its rollback. It also records the visit index of every checkpoint, a
rollback, and the quotients that the limit unit receives. The rule we prove
is the specification's, for the mapping of one cell in one slot:

* sets are started in ascending visit order, where visit ``v`` is CSS set
  ``v`` for ``v < 10`` and USS set ``v - 10`` from 10 up,
* once a set is rolled back, no decode is added and no set is started
  before the commit,
* a rolled-back set adds nothing to the committed counts, and every
  committed count is exactly the number of new decodes of its window and
  class in the sets that were kept.

Together these mean that no decode of a set is committed once an earlier
CSS set or lower-indexed USS set of the same slot was dropped for the
limit, and that a set is either mapped whole or not at all.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Rule
     - Kind
   * - ``a_count_limit``
     - The list's decode count never exceeds ``M`` and its CCE count never
       exceeds ``C``.
     - unbounded (k-induction, depth 3)
   * - ``a_commit_limit``
     - The decodes committed for the cell, over all windows and both
       classes, never exceed ``M``.
     - unbounded (k-induction, depth 3)
   * - ``a_commit_whole``
     - A commit carries, for its window, exactly the C and special decodes
       added by the sets that were not rolled back.
     - unbounded (k-induction, depth 3)
   * - ``a_set_order``
     - Sets are started in ascending visit order, CSS sets by index before
       USS sets by index.
     - unbounded (k-induction, depth 3)
   * - ``a_drop_final``
     - After a rollback, no decode is added and no set is started before
       the commit.
     - unbounded (k-induction, depth 3)
   * - ``a_limit_value``
     - While the cell is mapped, ``M`` is ``M_MAX[mu]`` and ``C`` is
       ``C_MAX[mu]``, each capped at the quotient returned by the divider
       when the cell counts sum past ``N_CAP``.
     - unbounded (k-induction, depth 3)
   * - ``a_limit_request``
     - The limit unit divides ``N_CAP x M_MAX[mu] x N_CELLS[mu]`` (and the
       same for ``C``) by the sum of the cell counts.
     - unbounded (k-induction, depth 3)
   * - ``h_counts``, ``h_steps``, ``h_commit``, ``h_limit_idle``,
       ``h_limits``
     - Helpers: the list's counts and checkpoint equal the harness counts,
       a new decode in flight is below both limits, the states of pass 2,
       the list and the limit unit agree, and the limit unit's registers
       equal the products of the configuration.
     - unbounded (k-induction, depth 3)

Without the helpers the induction step failed on unreachable states, such
as a commit in flight during mapping. The harness reads the states and
counters of pass 2, the list and the limit unit by hierarchical reference,
so renaming them means editing ``kpd_plan_props.sv``. The proof uses smtbmc
with bitwuzla, which took 144 to 170 s for all twelve. With yices the
induction step had not finished after 10 minutes.

CRC check and result queue
--------------------------

The harness instantiates ``kpd_crc`` with the datapath reset held
inactive. ``dv/formal/kpd_crc_path_stub.sv`` stands in for
``kpd_crc_path``. After a start it works for a free number of cycles and
then loads a free 24-bit syndrome and free info bits into its output
registers, with ``done`` one cycle later as in the real unit. The
deinterleaving and the CRC itself are therefore not part of this proof
(the CRC bench checks them against the model). The snapshot RAM is the RAM
stand-in, so every snapshot word is free. RNTI entries 0 to 3 are followed
and entries 4 to 15 are assumed to read as invalid. The scheduler never
pushes into a full descriptor queue, and paths and the result port are
free.

The harness keeps its own copy of RNTI entries 0 to 3 as read from the
snapshot, and at every path check it decides itself whether the syndrome
passes, that is whether ``z_0 .. z_7`` are zero and ``z_8 .. z_23`` equal a
valid entry whose type is in the descriptor's RNTI-type mask. It records this for the path
that the check declares the winner (the pass signal in its decide state).
For the result queue it counts results pushed and beat sets sent at the
port, and tracks one result chosen by a free input (``track_pick``) at its
push, as the FIFO proof tracks a word. It records four bits of the result
(frame bits 0 to 3 of the header) and the number of results ahead of it,
counts that down at every last beat sent, and expects the tracked bits on
the first beat of the next set once nothing is ahead.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Rule
     - Kind
   * - ``a_post_match``
     - A result is pushed only for a decode whose winning path passed the
       CRC and matched a usable RNTI.
     - unbounded (k-induction, depth 3)
   * - ``a_post_once``
     - At most one result is pushed per decode.
     - unbounded (k-induction, depth 3)
   * - ``a_verdict_result``
     - At the verdict of a decode a result is pushed exactly when a winner
       was declared, so no hit is lost.
     - unbounded (k-induction, depth 3)
   * - ``a_result_beats``
     - Every result leaves as four beats, ``tlast`` on the fourth.
     - unbounded (k-induction, depth 3)
   * - ``a_track_result``
     - The tracked result is the next set at the port once every result
       pushed before it has been sent, so none is lost, repeated or
       reordered.
     - unbounded (k-induction, depth 3)
   * - ``h_in_flight``, ``h_snapshot``, ``h_check``, ``h_queues``
     - Helpers: results in flight equal the queue level plus the output
       stage, the check's RNTI copies equal the harness copy during and
       after the load, the path unit, hit flag and winner agree with the
       harness, both queues' pointers match their counts, and the tracked
       result sits at its slot in the queue or in the output stage.
     - unbounded (k-induction, depth 3)

All nine are proved together by smtbmc with yices in 4 to 11 s. The harness
reads the state, the snapshot copies, the winner flag and both queues of
``kpd_crc`` by hierarchical reference. With abc
pdr and no helpers, ``a_post_match`` and ``a_track_result`` were still open
after three minutes.

Note that ``opt -full`` in the sby script runs after ``setundef -undriven
-anyseq``. Run the other way round, ``opt`` turns the stand-in's undriven
``finish`` into a constant, the path unit never finishes, and every
property holds vacuously. We found this with a cover run before the first
proof.

Planted faults
--------------

Every property was shown to fail. The faults below are deliberate test bugs,
applied only to copies of the product files. ``run_formal.py`` copies the
product file into ``build/formal/faults``, changes one line in the copy and
runs a BMC with yices of 20 cycles (FIFO, LLR buffers), 24 cycles
(dispatcher), 32 cycles (scheduler, which needs two whole jobs for some
faults), 50 cycles (CRC check) or 60 cycles (planner). The helpers are
removed for these runs, so the fault must be caught by the named property.
For the CRC check and the planner every other property is removed as well,
because the BMC stalled near 40 cycles when it had to clear all of them at
every step. The first decode of the CRC harness ends about 43 cycles after
reset (the snapshot copy takes 31 reads), and the planner's first new
decode comes about 40 cycles after its start. The fault passes only when
the named property is among those that fail. A fault whose text is no longer
found in the product fails too, so the list must follow edits of the RTL.
``make formal-sim`` runs the same copies in the simulator and expects it to
stop on the same assertion.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Fault
     - Change in the copy
     - Caught by
   * - ``fifo_overfill``
     - ``s_ready`` tied high.
     - ``a_level_bound``
   * - ``fifo_count_both``
     - A push and a pop in one cycle decrement the count.
     - ``a_level_count``
   * - ``fifo_valid_late``
     - ``m_valid`` only from two entries up.
     - ``a_valid_empty``
   * - ``fifo_write_full``
     - Write on ``s_valid`` alone, which overwrites the head when full.
     - ``a_output_hold``
   * - ``fifo_read_skip``
     - The read pointer skips an entry at a level of three.
     - ``a_track_head``
   * - ``scl_load_first``
     - A new candidate always loads into buffer 0.
     - ``a_load_owned``
   * - ``scl_queue_first``
     - A buffer is queued at its first beat instead of its last.
     - ``a_dispatch_full``
   * - ``scl_queue_skip``
     - The wrong buffer number is queued for some sequence numbers.
     - ``a_dispatch_order``
   * - ``scl_start_busy``
     - Decoder start ignores the idle flags.
     - ``a_start_idle``
   * - ``scl_busy_unmarked``
     - A dispatched buffer stays in the full state.
     - ``a_owner_busy``
   * - ``scl_buffer_copied``
     - Decoder 1 takes the buffer of decoder 0 while that one is busy.
     - ``a_owner_exclusive``
   * - ``scl_wait_both``
     - Dispatch waits until both decoders are idle.
     - ``a_dispatch_prompt``
   * - ``scl_order_swap``
     - The order queue records the other decoder.
     - ``a_path_order``
   * - ``scl_last_any``
     - ``m_last`` taken from either decoder.
     - ``a_path_eight``
   * - ``scl_ready_ignored``
     - A decoder's output advances without ``m_ready``.
     - ``a_path_hold``
   * - ``sched_release_twice``
     - ``committed_reg`` is not cleared by a release.
     - ``a_release_live``
   * - ``sched_release_open``
     - Release does not wait for the closed flag.
     - ``a_release_verdicts``
   * - ``sched_release_lost``
     - A release in the cycle after a cancel is dropped.
     - ``a_release_prompt``
   * - ``sched_cancel_c_only``
     - Cancel on a zero C count alone.
     - ``a_cancel_zero``
   * - ``sched_issue_extra``
     - A context stays pending until one past its total.
     - ``a_issue_bound``
   * - ``sched_entry_skip``
     - The C-list index steps by two.
     - ``a_issue_order``
   * - ``sched_release_c_only``
     - Release compares the verdicts with the C count.
     - ``a_release_issued``
   * - ``sched_offer_full``
     - The offer does not wait for ``crcq_full`` to fall.
     - ``a_offer_crcq``
   * - ``sched_busy_both``
     - A job and a verdict in one cycle decrement the count.
     - ``a_busy``
   * - ``llrbuf_bind_open``
     - A bound buffer that is not yet closed counts as free.
     - ``a_bind_clean``
   * - ``llrbuf_bind_full``
     - ``free_any`` tied high, so a fifth window binds buffer 0.
     - ``a_bind_clean``
   * - ``llrbuf_head_moves``
     - The head window takes the first free buffer at every beat.
     - ``a_bind_single``
   * - ``llrbuf_free_open``
     - A buffer is freed on its release alone.
     - ``a_free_cause``
   * - ``llrbuf_kill_late``
     - A cancel no longer kills a beat in the gearbox stage.
     - ``a_write_bound``
   * - ``llrbuf_release_lost``
     - A release that comes before the closed event is forgotten.
     - ``a_free_prompt``
   * - ``plan_limit_past``
     - The decode limit is compared with one more than ``M``.
     - ``a_count_limit``
   * - ``plan_commit_extra``
     - A commit reports one C decode more than the list holds.
     - ``a_commit_whole``
   * - ``plan_drop_continues``
     - After a rollback pass 2 goes on with the next occasion.
     - ``a_drop_final``
   * - ``plan_uss_first``
     - The visit unit takes visits 0 to 9 as USS.
     - ``a_set_order``
   * - ``plan_quotient_raises``
     - The scaled ``M`` is taken even when it is above ``M_MAX``.
     - ``a_limit_value``
   * - ``plan_sum_three``
     - The cell sum leaves out the cells of mu = 3.
     - ``a_limit_request``
   * - ``crc_check_no_crc``
     - The RNTI match ignores ``z_0 .. z_7``.
     - ``a_post_match``
   * - ``crc_check_any_type``
     - An RNTI is usable whatever its type.
     - ``a_post_match``
   * - ``crc_push_twice``
     - A hit is pushed in the finish state as well.
     - ``a_post_once``
   * - ``crc_push_valid``
     - The push waits for a non-empty result queue instead of room.
     - ``a_verdict_result``
   * - ``crc_out_header_lost``
     - The output stage drops the first beat of a result.
     - ``a_track_result``
   * - ``llrbuf_publish_any``
     - A publish waits while any window of the cell is queued (in
       ``kpd_llrbuf_window.v``).
     - ``a_publish_ready``
   * - ``llrbuf_cancel_kept``
     - A cancel leaves its window in the queue (in
       ``kpd_llrbuf_window.v``).
     - ``a_queue_live``
   * - ``llrbuf_cancel_holds``
     - No beat is taken into a window in the cycle of a cancel.
     - ``a_input_flows``

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Result
     - Time
   * - FIFO, five properties, unbounded
     - proved
     - 1 s
   * - Dispatcher, ten properties and three helpers, unbounded
     - proved
     - 3 to 4 s
   * - Scheduler, ten properties, unbounded
     - proved
     - 63 to 94 s
   * - LLR buffers, nine properties, unbounded
     - proved
     - 36 to 134 s
   * - Planner, seven properties and five helpers, unbounded
     - proved
     - 144 to 170 s
   * - CRC check, five properties and four helpers, unbounded
     - proved
     - 4 to 11 s
   * - 33 planted faults of the first four blocks, BMC
     - all caught by their property
     - 1 to 16 s each, 22 to 45 s for ``sched_busy_both``
   * - 5 planted faults of the CRC check, BMC
     - all caught by their property
     - 13 to 29 s each
   * - 6 planted faults of the planner, BMC
     - all caught by their property
     - 3 to 58 s each
   * - Simulator, six harnesses, 20,000 to 40,000 cycles
     - no assertion failed
     - under 1 s each
   * - Simulator, 44 planted faults
     - all caught by their property
     - under 1 s each

These times were taken in separate runs while other jobs loaded the
machine. Before the three cancel properties of the LLR buffers were added,
a whole ``make formal`` took 9 minutes 17 s and ``make formal-sim`` 13 to
22 s. The planner proof and its faults take about 4 minutes of it, the
scheduler proof and its faults about 3. Run alone with ``--unit``, the LLR
buffers took 36 s for the proof and 2 to 4 s for each of their faults.

Not covered
-----------

* The planner proof covers pass 2 of one cell with sets 0 to 3 and
  occasions at symbols 0 and 1. Pass 1, the windows and the QCL-TypeD rule
  are outside it. The first CCE, merging and the number of distinct CCEs
  are not checked, because the CAM, the occupancy map and the divider are
  free, and the masks that a rollback restores in the decode list are not
  compared with their values before the set.
* A rollback that keeps the counts of the rolled-back set shows at the
  commit about 75 cycles after the cell's start, past the fault BMC. In a
  run by hand it was caught by ``a_commit_whole`` in the simulator, and the
  BMC had reached cycle 48 after 4 minutes. It is not in the fault list.
* The CRC proof takes the syndrome and info bits of a path as free values,
  so deinterleaving and the CRC computation rest on the CRC bench. Size
  qualification, the reported set, the margin and the payload are not
  checked. RNTI entries 4 to 15 are assumed invalid, and the datapath reset
  is held inactive.
* A whole result lost from the result queue needs three decodes, about
  130 cycles, which is past the fault BMC. In a run by hand such a fault
  (the queue popped on any beat of the output stage) was caught by
  ``a_track_result`` in the simulator, while a BMC of 140 cycles had
  reached cycle 90 after 5 minutes. It is not in the fault list, and the
  listed fault ``crc_out_header_lost`` drops the first beat of a result
  instead.
* ``m_k`` and the path payload are not compared with the candidate's own
  values, only ``m_seq``.
* ``kpd_cfg`` (shadow writes during the copy, COMMIT clearing) has no proofs
  yet.
* The scheduler proofs cover two of the 32 contexts with up to three decodes
  in each list. The pick of the oldest ready context, readiness against the
  completed symbol, and the job payload (descriptor, geometry, buffer,
  sequence number, last flag) are not checked. That a committed context
  eventually gets all its jobs issued is not proved, only that it is released
  promptly once due.
* The LLR buffer proofs cover cells 0 and 1 with the small ranges above. Row
  addresses and data, the written bits, the read port, the error events and
  the symbol reported in progress are not checked. ``a_free_prompt`` counts
  from the closed event at the write stage, not from the ``tlast`` of the
  beat.

Adapting the stand-in decoder
-----------------------------

The stand-in must keep the module name and port list of ``kpd_scl_dec``,
because ``kpd_scl`` instantiates it by name. When the decoder's ports change,
the stand-in gets the same ports, with outputs that the dispatcher does not
need tied to zero. Its timing contract is what the dispatcher relies on:
``start_ready`` only when idle, one ``buf_release`` pulse after the last
buffer read, and eight beats with ``m_last`` on the eighth. If the dispatcher
is renamed inside, the hierarchical references at the top of
``kpd_scl_props.sv`` and the fault texts in ``run_formal.py`` follow. The
helpers also read the registers of both queues and of the stand-in, so a
change of the stand-in's registers means editing them too.
