Formal verification
===================

Two blocks have properties that random simulation misses most easily, and we
prove them with SymbiYosys at small sizes: the flop FIFO ``kpd_fifo`` and the
list-decoder dispatcher in ``kpd_scl``. Yosys reads the sources through its
built-in slang front end. It accepts immediate assertions and a clocked
``assert property`` of one expression only, so every property is written
twice in the same harness. With ``FORMAL`` defined the harness holds the
one-expression form, in which the previous cycle comes from registers of the
harness. Without it the harness holds the same rules as concurrent SVA
(``|->``, ``|=>``, ``$stable``), and a random testbench runs them in the
simulator.

``make formal`` runs the proofs and then every planted fault, and
``make formal-sim`` runs the concurrent form in the simulator. Both print one
``PASS`` or ``FAIL`` line per check and end with a count. An undecided proof,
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

Planted faults
--------------

Every property was shown to fail. ``run_formal.py`` copies the product file
into ``build/formal/faults``, changes one line in the copy and runs a 20-cycle
(FIFO) or 24-cycle (dispatcher) BMC with yices. The fault passes only when the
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
   * - 15 planted faults, BMC
     - all caught by their property
     - 1 to 5 s each
   * - Simulator, both harnesses, 20,000 and 30,000 cycles
     - no assertion failed
     - under 1 s each
   * - Simulator, 15 planted faults
     - all caught by their property
     - under 1 s each

A whole ``make formal`` takes about 6 minutes on this machine, most of it in
the bounded dispatcher run.

Not covered
-----------

* The dispatcher proofs other than ``a_start_idle`` are bounded, as above.
* ``m_k`` and the path payload are not compared with the candidate's own
  values, only ``m_seq``.
* The scheduler (release once, verdict count, single issue, CRC queue),
  ``kpd_llrbuf`` (buffer binding and release progress) and ``kpd_cfg``
  (shadow writes during the copy, COMMIT clearing) have no proofs yet. The
  scheduler and the LLR buffers would need the RAMs replaced by a small
  free-read model in the same way as the decoder.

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
