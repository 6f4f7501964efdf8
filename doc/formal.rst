Formal verification
===================

Four blocks have properties that random simulation misses most easily, and we
prove them with SymbiYosys at small sizes: the flop FIFO ``kpd_fifo``, the
list-decoder dispatcher in ``kpd_scl``, the scheduler ``kpd_sched`` and the
LLR buffers ``kpd_llrbuf``. Yosys reads the sources through its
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
     - bounded, 30 cycles
   * - ``a_dispatch_full``
     - Only a fully loaded buffer is dispatched.
     - bounded, 30 cycles
   * - ``a_dispatch_order``
     - Candidates leave the buffers in arrival order, each once.
     - bounded, 30 cycles
   * - ``a_start_idle``
     - A decoder is started only when idle, and never two in one cycle.
     - unbounded (abc pdr), and in the bounded run
   * - ``a_owner_busy``
     - A buffer held by a decoder is in the busy state.
     - bounded, 30 cycles
   * - ``a_owner_exclusive``
     - The two decoders never hold the same buffer.
     - bounded, 30 cycles
   * - ``a_dispatch_prompt``
     - A loaded buffer is dispatched in the same cycle when any decoder is
       idle.
     - bounded, 30 cycles
   * - ``a_path_order``
     - Path beats leave in sequence-number order, with nothing lost or
       repeated.
     - bounded, 30 cycles
   * - ``a_path_eight``
     - Every decode gives exactly eight path beats, the last one flagged.
     - bounded, 30 cycles
   * - ``a_path_hold``
     - A stalled path beat stays valid with the same payload.
     - bounded, 30 cycles

The bounded run checks every property for 30 cycles from reset with
smtbmc and bitwuzla. With the shortest stand-in latencies a single-beat
candidate has all eight paths out 12 cycles after it is taken. In 30 cycles
both decoders finish two decodes each, buffers are freed and loaded again,
and both the queue of loaded buffers and the order queue wrap (the order
queue at its fifth dispatch, near cycle 25). abc pdr did not decide any of
the dispatcher properties except ``a_start_idle`` within 4 minutes each, so
the others stay bounded until the harness gets helper invariants.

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

The sby script maps the memories to flops and optimizes before the proof
(``memory_map`` and ``opt -full``). SymbiYosys otherwise maps them after its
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

All nine are proved together in 36 s (134 s while the machine was loaded). In a run without the helper,
``a_free_prompt`` was still undecided when the five-minute limit stopped it.
The harness reads the binding strobe, ``free_buf``, the head registers, the
buffer state and owner registers, the ``free_this`` strobes of ``g_alloc``,
the write port of ``u_bank``, the input queue handshake, ``act_close_early``
and the ``valid_reg`` of every ``g_win`` window block by hierarchical
reference.

Planted faults
--------------

Every property was shown to fail. ``run_formal.py`` copies the product file
into ``build/formal/faults``, changes one line in the copy and runs a BMC with
yices of 20 cycles (FIFO, LLR buffers), 24 cycles (dispatcher) or 32 cycles
(scheduler, which needs two whole jobs for some faults). The helpers are
removed for these runs, so the fault must be caught by the named property. The fault passes only when the
named property is among those that fail. A fault whose text is no longer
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
   * - Dispatcher ``a_start_idle``, unbounded
     - proved
     - 2 s
   * - Dispatcher, ten properties, 30 cycles
     - no counterexample
     - 300 s
   * - Scheduler, ten properties, unbounded
     - proved
     - 63 s
   * - LLR buffers, nine properties, unbounded
     - proved
     - 36 to 134 s
   * - 33 planted faults, BMC
     - all caught by their property
     - 1 to 7 s each, 22 s for ``sched_busy_both``, 2 to 22 s for the
       nine LLR buffer faults
   * - Simulator, four harnesses, 20,000 or 30,000 cycles
     - no assertion failed
     - under 1 s each
   * - Simulator, 33 planted faults
     - all caught by their property
     - under 1 s each

A whole ``make formal`` took about 7 minutes on this machine before the
three cancel properties were added, most of it in the bounded dispatcher run.
Run alone with ``--unit``, the scheduler took 94 s for its proof and 10 to
38 s for each of its nine faults, and the LLR buffers 36 s for the proof and
2 to 4 s for each of theirs (134 s and 8 to 22 s while the machine was loaded).

Not covered
-----------

* The dispatcher proofs other than ``a_start_idle`` are bounded, as above.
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
``kpd_scl_props.sv`` and the fault texts in ``run_formal.py`` follow.
