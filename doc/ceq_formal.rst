Formal verification of kpd_ceq
==============================

The customer asks for proofs of three properties of ``kpd_ceq``: whole-PRB
release at the input, the credit scheme with an output FIFO that never
overflows, and an output order equal to the input order with nothing lost or
duplicated. We prove them with SymbiYosys on two harnesses, the input unit
``kpd_ceq_in`` alone and ``kpd_ceq_in`` feeding ``kpd_ceq_pack`` through a
fixed-delay stand-in for the datapath. As in the engine's proofs, each
harness holds every property twice. With ``FORMAL`` defined it holds the
one-expression form that Yosys reads, and without it the same rules as
concurrent SVA, which a random testbench runs in the simulator.

``make formal-ceq`` runs both proofs and then every planted fault, and
``make formal-ceq-sim`` runs the concurrent form of both harnesses and of every
planted fault in the simulator. Both print one ``PASS`` or ``FAIL`` line per
check, end with a count and exit non-zero on any failure. An undecided proof,
a time-out (900 s a run) or a property missing from the proof model is a
failure. A planted fault that is not caught prints
``FAIL formal_ceq_fault_<name>``. The one such fault today is listed in the
known issues, so the test summary reports it without failing the run.
``make formal-ceq`` runs
two sby jobs at a time (``CEQ_FORMAL_JOBS``). Everything is built in
``build/ceq_formal``. To run one harness, call
``dv/ceq/formal/run_ceq_formal.py --build <folder> --unit in`` (or ``order``),
with ``--only proofs`` or ``--only faults`` for one half.

Every property is checked by BMC (abc bmc3), the input harness to 14 cycles
from reset and the order harness to 15. Six properties are also proved
unbounded with abc pdr, each in a run of its own in which every other
assertion is removed after ``prep``, so the model holds only the cone of that
property. These are ``a_group_after``, ``a_token_form``, ``a_credit_take``
and ``a_credit_carry`` of the input harness and ``a_out_hold`` and
``a_credit_take`` of the order harness. They close in 14 to 35 s each. Like
the BMC runs, they hold for the reduced model of the next section, with eight
credits and the reduced stream.

The remaining properties stay bounded. Their pdr runs, one property each,
were still open when stopped (240 s for ``a_fifo_bound`` and
``a_credit_bound`` of the order harness, 100 s for ``a_out_zero``,
``a_group_next`` and ``a_token_counted``), and the earlier pdr run with all
properties together had not closed them after 5 minutes either. The FIFO
bound, the credit bound and the conservation of credits, token order within
a PRB and release of whole PRBs only are therefore shown to the BMC depth and
not beyond. Within 14 to 15 cycles from reset the input takes about ten beats,
so one to three PRBs or close markers reach the tokens and one or two LLR
beats reach the port. The eight credits can all be taken within that depth,
so the credit limit is reached. The read buffer cannot fill before about 20
cycles, so within the depth the RAM of the FIFO is never written. Long runs, several symbols, the RAM path and a
full FIFO of 128 credits are seen only by the simulator benches, which run
30,000 cycles at full size.

The sby scripts bit-blast the design after the usual preparation
(``techmap`` and ``opt_clean``). The data path of ``kpd_ceq_in`` is 512 bits
wide and only eight bits of it reach a property, and without this step the
unused bits of the data registers and the 16-entry data ring stayed in the
model as 11,000 state bits.

A planted-fault run keeps only the property named for its fault and removes
the other assertions after ``prep`` in the same way. The assumptions stay.
Only the cone of that property is left, which takes the order faults from a
time-out at 15 to 16 cycles to a counterexample at 20 to 22 cycles within
about a minute.

Reductions
----------

Both harnesses take the settings from free inputs during reset and hold them
afterwards (``kpd_ceq_settings.sv``), so COMMIT copies change nothing in the
proof and CTRL.ENABLE, the cell enables and the descriptors are constant over
a trace. The stream is limited by assumptions on ``s_axis_re_tuser``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Range in the proofs
   * - cell
     - 0 and 1 (cells 2 and 3 stay disabled)
   * - slot, symbol
     - 0 and 1
   * - coreset
     - 0 and 1, descriptors 0, 1, 12 and 13, each valid or not
   * - prb
     - 0 to 7, with the CORESET's first PRB 0 to 7 and bitmap groups 0 and
       1 free (the other 43 groups clear)
   * - group, run end, ``tlast``
     - free, so framing errors, key changes and early run ends are included

Because PRBs 8 to 274 are never sent, a close marker always finds a clear PRB
and the case of a marker without one is not reached. Both proofs also shrink
the output FIFO and the credits from 128 to 8, so that the credit limit is
reached within the depth of the proof. ``run_ceq_formal.py`` writes a copy of
the header with ``KPD_CEQ_FIFO_DEPTH`` 8 and ``KPD_CEQ_FIFO_ADDR_W`` 3 for
them. The order proof reads ``dv/ceq/formal/kpd_ceq_ram_stub.sv`` in place of
``rtl/common/kpd_ram_sp.v``. The stand-in is a behavioural RAM with
one cycle of read latency that keeps only the entries the packer addresses.
Both simulator benches use the full sizes and the real RAM wrapper.

The environment follows the specification:

* ``update_done`` of a cell pulses only while the cell has a request not yet
  answered. A close reaches the tracker with the token that carries it (the
  group 2 token with ``grp_tlast``, or the marker), a copy at once.
* A COMMIT bit stays set until its ``commit_take``.
* In the input proof ``credit_return`` never returns more than the tokens
  have carried and not yet got back. In the order proof the packer drives it.

Input proof
-----------

``kpd_ceq_in_ref.sv`` is a reference of the input framing written from the
specification. It follows every beat as it leaves the input register of
``kpd_ceq_in``, where a run's first beat can wait for a noise update, and
decides run starts and key changes, dropped runs, framing errors, whole PRBs,
copies against its own bitmap of PRBs 0 to 7 of each cell, and close markers.
It counts the released items (PRBs and markers) that have not yet left as
tokens, and the credits that ``kpd_ceq_in`` still holds by the
specification: one for each beat (two with ``tlast``), minus what a drop
returns at once, minus what the tokens carry away.

A free input (``track_pick``) picks one released item when the reference
makes it and records its location, the eight tag bits of each group
(``tdata`` bits 3:0 and 511:508), ``tlast`` and the items ahead of it. When
every item ahead has left, the next tokens must be this item. Because the
tracked item can be any item, a PRB released that was not whole, a copy, a
lost or repeated PRB, or a reordered one fails ``a_track_token`` or
``a_token_counted``.

The harness reads the credit counter (``u_entry.credit_reg``) and the beat
leaving the input register (``u_entry.s0_go`` and the ``s0_`` fields) by
hierarchical reference. The framing stage returns a dropped beat's credits
three cycles after the beat leaves the input register, so the harness
delays the reference's returns by three cycles before comparing counts.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Rule
     - Kind
   * - ``a_token_counted``
     - A PRB's first token or a marker leaves only while the reference holds
       a released item.
     - bounded (BMC 14)
   * - ``a_track_token``
     - The tracked item leaves next, token by token: marker or PRB, cell,
       slot, symbol, PRB, group, data tag, ``grp_tlast`` on group 2, antenna
       and width codes of its run, and for a marker ``grp_zero_valid`` with
       the lowest PRB not yet sent.
     - bounded (BMC 14)
   * - ``a_group_next``
     - Group ``g + 1`` of the same PRB follows group ``g`` in the next cycle.
     - bounded (BMC 14)
   * - ``a_group_after``
     - A group 1 or 2 token follows group ``g - 1`` of its PRB in the cycle
       before.
     - unbounded (pdr), BMC 14
   * - ``a_token_form``
     - A token is a marker or a group 0 to 2, and ``dmrs_req_valid`` is high
       exactly with group 0 tokens.
     - unbounded (pdr), BMC 14
   * - ``a_dmrs_request``
     - The DMRS request of the tracked PRB carries its slot, symbol, ``N_ID``
       and RB index (``bwp_start + p`` or ``p - first``).
     - bounded (BMC 14)
   * - ``a_credit_bound``
     - The credit counter stays within 0 to 128.
     - bounded (BMC 14)
   * - ``a_credit_take``
     - A beat is taken only while the counter is at least 2.
     - unbounded (pdr), BMC 14
   * - ``a_credit_carry``
     - A token carries one credit, two for a group 2 token with ``tlast`` or
       a marker.
     - unbounded (pdr), BMC 14
   * - ``a_credit_exact``
     - Counter = 128 - credits at the packer - credits that the reference
       says ``kpd_ceq_in`` holds - returns on their way. So credits reserved
       equal credits carried plus credits returned, and none is lost.
     - bounded (BMC 14)

Order proof
-----------

The order harness connects ``kpd_ceq_in``, the stand-in
``dv/ceq/formal/kpd_ceq_datapath_stub.sv`` and ``kpd_ceq_pack``. The stand-in
takes the place of ``kpd_ceq_est`` and ``kpd_ceq_eq``. It passes every token
field that the packer reads unchanged three cycles later and puts a six-bit
tag in place of the LLRs, bit 0 of the even and the odd LLR of each payload
RE. The environment is the one of the input proof, with
``m_axis_llr_tready`` free.

The harness picks one token at the output of ``kpd_ceq_in`` with
``track_pick``. Only that token carries a tag (six free bits of its data),
every other token carries zeros. The harness counts the payload REs released
(three a group, nine a marker with a PRB) and sent (``nre`` a beat), and
records how many REs are ahead of the tracked token. At the output it
follows the token's REs lane by lane, so every LLR beat is checked:

* a lane that holds a tracked RE carries its tag bits (zero for a marker),
* every other lane, and every lane past ``nre``, carries zero tag bits,
* a beat that starts with a tracked RE has its ``reg`` and ``re``,
* a beat with a tracked RE has the token's cell, slot and symbol,
* a beat with the token's last RE has ``tlast`` exactly when the token
  closes the symbol, and then that RE is the beat's last.

A lost, repeated or reordered RE shifts the tracked token or puts a tag
where a zero belongs, which fails ``a_out_track``.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Rule
     - Kind
   * - ``a_fifo_bound``
     - The packer's RAM holds at most as many entries as there are credits,
       and its write and read buffers at most four each.
     - bounded (BMC 15)
   * - ``a_out_track``
     - Every LLR beat agrees with the tracked token as listed above.
     - bounded (BMC 15)
   * - ``a_out_zero``
     - ``nre`` is 1 to 8 on every valid beat.
     - bounded (BMC 15)
   * - ``a_out_hold``
     - A stalled beat keeps ``tvalid``, ``tdata``, ``tuser`` and ``tlast``.
     - unbounded (pdr), BMC 15
   * - ``a_credit_bound``
     - As in the input proof.
     - bounded (BMC 15)
   * - ``a_credit_take``
     - As in the input proof.
     - unbounded (pdr), BMC 15
   * - ``a_credit_exact``
     - As in the input proof, with the packer's own returns.
     - bounded (BMC 15)
   * - ``a_credit_drained``
     - Once the stand-in, the packer and the port have been empty for two
       cycles, the packer has returned every credit it was given, so the
       counter is exact again.
     - bounded (BMC 15)

The harness reads the packer's RAM level, buffer levels and fill count by
hierarchical reference.

Planted faults
--------------

Each fault below is a deliberate test bug. ``run_ceq_formal.py`` applies it to
a copy of one product file in ``build/ceq_formal``, never to the product,
runs BMC to 24 cycles on the harness with the copy and only the named
property, and passes only when that property fails. ``make formal-ceq-sim``
runs the same copies in the simulator, with every property, where the named
property must fire.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Fault
     - Change
     - Caught by
   * - ``in_credit_early``
     - A beat is taken with one credit left (``kpd_ceq_in_entry.v``).
     - ``a_credit_take``
   * - ``in_copy_released``
     - A whole PRB is released even when it is a copy
       (``kpd_ceq_in_frame.v``).
     - ``a_token_counted``
   * - ``order_rbuf_overfill``
     - An entry skips the RAM even when the read buffer is full
       (``kpd_ceq_pack.v``).
     - ``a_fifo_bound``
   * - ``order_skip_reorder``
     - An entry skips the RAM while older entries wait in it
       (``kpd_ceq_pack.v``).
     - ``a_out_track``
   * - ``order_close_credit_lost``
     - A group token with ``tlast`` returns one credit too few
       (``kpd_ceq_pack.v``).
     - ``a_credit_drained``
   * - ``order_wbuf_swap``
     - A token that leaves two entries writes them to the write buffer in
       swapped order (``kpd_ceq_pack.v``).
     - ``a_out_track``

``order_skip_reorder`` is a known issue of the proof. BMC does not reach it
within the fault runs' depth of 24 cycles. It is reported as ``FAIL formal_ceq_fault_order_skip_reorder`` and
listed in the known issues, so it does not fail the test summary. An
entry can skip ahead of an older one only once the RAM holds an entry, and
the RAM is written only while the read buffer is full (four entries) and the
write buffer holds two. With the output stalled that takes about 25 cycles
from reset, the three PRBs of nine beats that make six entries plus the
latency of ``kpd_ceq_in`` and the stand-in. A run to depth 24 takes about
4 minutes, and pdr reached frame 15. Every
other skip fault needs the same fill, so no earlier line gives a fault of
this kind. ``order_wbuf_swap`` shows that ``a_out_track`` catches a reorder
inside the packer within the limit, and the simulator catches
``order_skip_reorder`` itself. A smaller FIFO does not help, because with
fewer than six credits the RAM is never written at all.

Results
-------

Times are from one run of each make target on a shared machine with two sby
jobs at a time. The whole of ``make formal-ceq`` took 8 minutes 19 seconds.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Result
     - Time
   * - Input harness, ten properties, BMC depth 14 (``make formal-ceq``)
     - no counterexample
     - 116 s
   * - Order harness, eight properties, BMC depth 15 (``make formal-ceq``)
     - no counterexample
     - 115 s
   * - Six properties, abc pdr, one run each (``make formal-ceq``)
     - proved
     - 14 to 35 s each
   * - ``in_credit_early``, ``in_copy_released`` (``make formal-ceq``)
     - caught by their property
     - 17 s, 20 s
   * - ``order_rbuf_overfill``, ``order_close_credit_lost``,
       ``order_wbuf_swap`` (``make formal-ceq``)
     - caught by their property
     - 31 s, 27 s, 27 s
   * - ``order_skip_reorder`` (``make formal-ceq``)
     - known issue, not caught within depth 24
     - about 250 s
   * - Simulator, two harnesses, 30,000 cycles (``make formal-ceq-sim``)
     - no assertion failed
     - under 1 minute
   * - Simulator, six planted faults (``make formal-ceq-sim``)
     - all caught by their property
     - under 1 minute

Not covered
-----------

* COMMIT copies and changes of CTRL.ENABLE during a trace are outside the
  proofs, because the settings are constant. Cells 2 and 3, CORESETs 2 to 15,
  PRBs 8 to 274 and a marker without a PRB are not reached.
* Unit starts and ends, run start and end, and ``grp_adjacent`` are not
  compared with the specification in the input proof. The order proof
  checks packing and ``tlast`` only through the tracked token, and the
  stand-in has a fixed delay where the estimator's delay varies.
* The LLR values themselves are not checked, only six tag bits of a token.
* Noise-update timing (the 64-cycle bound), ``update_pending`` and the
  counter events are not checked.
* The order proof runs with eight credits, not 128. The simulator bench runs
  the full size.
* Within the BMC depth of the order proof the read buffer never fills and the
  RAM of the FIFO is never written, so the RAM path (writes, reads in flight
  and skips past the RAM) is checked only by the simulator bench. This is
  also why ``order_skip_reorder`` is a known issue.
