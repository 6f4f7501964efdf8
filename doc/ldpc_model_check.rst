Model check of the kpd_ldpc HARQ protocol and CB pipeline
=========================================================

Two Murphi models check the protocols of ``kpd_ldpc`` whose job is ordering
and ownership: the read-after-write rule of harq against the HARQ memory
(``harq_order.m``, message level) and the CB buffers, cores and out
(``cb_pipeline.m``, cycle by cycle). Both are in ``dv/ldpc/model_check`` and
are checked with rumur 2025.02.02 (Debian package ``rumur``). Neither found
a fault in the design as the specification describes it. What their writing
needed us to decide is listed below for the specification, and each
counterexample of a rejected rule or planted fault is listed as a test.

Running
-------

``make model-ldpc`` runs outside CI. For each run it translates the model
with ``rumur``, compiles the verifier with ``cc -O2 -mcx16 ... -lpthread``
and runs it, all in ``build/ldpc_model/model_check/<run>`` (the model, the
C, the verifier and ``run.log`` with any counterexample trace). It prints
one line per run, ``PASS model_<run>`` or ``FAIL model_<run>: <reason>``,
then a count, and exits non-zero on any failure. A run still going after
``LDPC_MC_TIMEOUT`` (300 s) fails. The two product runs must end with
``No error found``. The six planted runs set one constant of a model and must
end with the error named for them. They run on one thread, so their
counterexample is the shortest one and the same every time.
``LDPC_MC_ONLY=<regex>`` selects runs and ``LDPC_MC_THREADS`` sets the
verifier's threads (0, the default, is one per hardware thread).

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Run
     - Setting
     - Must end with
   * - ``harq_order``
     - the product rule
     - no error
   * - ``cb_pipeline``
     - the product pipeline
     - no error
   * - ``harq_order_gate1``
     - ``GATE=1``: no write outstanding now
     - data error (C1)
   * - ``harq_order_gate2``
     - ``GATE=2``: only the job just before answered
     - data error (C2)
   * - ``harq_order_gate3``
     - ``GATE=3``: every earlier write issued, not answered
     - read and write of one word in flight (C3)
   * - ``harq_order_issuer``
     - ``ONE_ISSUER=true``: writes wait while reads wait at the gate
     - deadlock (C4)
   * - ``cb_pipeline_mut1``
     - ``MUTANT=1``: the gate also waits for the job's own writes
     - deadlock (C5)
   * - ``cb_pipeline_mut2``
     - ``MUTANT=2``: a buffer freed at hand-off, not at ``ld_done``
     - ownership invariant (C6)

Measured with ``make model-ldpc`` on the shared development server (8
hardware threads, load average 50 to 60 from other work during the run):
``harq_order`` 3,121,335 states and 6,837,865 rules fired in 95 s,
``cb_pipeline`` 194,606 states and 1,976,228 rules fired in 74 s, each planted
fault found in under a second, and the whole target in 3 min 25 s including
the eight compilations (2 min 58 s of CPU time). Earlier runs on the same
server under other loads took 95 to 116 s and 74 to 86 s, all within the
300 s limit. ``harq_order`` needs about 115 MB of memory, ``cb_pipeline``
about 10 MB.

harq_order.m
------------

Contents. Jobs are configured one after another, then run. harq's read side
takes the CB commands in order and issues one read burst per word of the
stored length, the first read of a combining job behind the gate. The memory
answers reads in order with the word as it is at that moment, performs writes
in order and answers them (B) in order, reads and writes independent of each
other. The read buffer holds the answered words for rx. rx passes each CB
word by word: it takes the stored word below the old length and, with
write-back, issues the combined word as a write burst, which takes its
address from harq's copy of the command. A job's status is posted in push
order once rx has passed it, harq has taken all its commands and all its
writes are answered. A word holds a tag: 0 initially, j + 1 once job j wrote
it.

Size. Three jobs, the smallest number at which a job can depend on one two
places earlier. Each job has 1 or 2 CBs, a base of 0 or 1 in units of the
stride, so a base-1 job's CB 0 shares its region with a base-0 job's CB 1,
a read length (old) of 0 to 2 words, 0 meaning no combining, and a write
length (Lc) of 0 to 2 words, 0 meaning no write-back, with Lc ≥ old as the
specification's Lc = min(W, max(old, ...)) gives. A job that neither reads
nor writes is configured once. That gives 29 configurations a job and
24,389 job sequences. Bursts are one word. Two read bursts may be
outstanding in a three-beat read buffer (eight and 128 in the RTL), and at
most two writes are in flight, issued and not answered (the write FIFO and
the memory bound this in the RTL). The model holds every configuration at
this size; left out are only the pairs the specification cannot produce
(write-back with Lc < old) and copies of a job without memory traffic.

Properties. Data: every read returns the tag of the latest earlier job that
writes that word, or 0 (assertion), and at the end every word holds the
latest job's tag (invariant). Order: no read and no write of the same word
are ever in flight together (invariant); no write is issued while a read of
the same word by the same or an earlier job is open (assertion); rx takes
the stored words of its own CB, in word order (assertion); the read buffer
never overflows, so RREADY can stay high (assertion, invariant). Status:
posted in push order, each after all the job's writes are answered, with
exactly C·Lc written words (assertions, invariant). Deadlock: rumur's
stuck-state check, and every rule but the final idle one raises a bounded
progress rank (asserted in each rule), so every run ends, and ends with all
statuses posted. Six covers show that the collisions are reached: a first
read waiting at the gate, one waiting for a job two places earlier, reads
running ahead of an earlier job's pass, a full read buffer, writes of two jobs
in flight and reads of words another job wrote.

Left out. Bursts of up to 16 beats and the eight-word write FIFO: AW and W go
together here. This relies on a burst's data never waiting for a read that
has not fully returned (decision 6). Error responses: RESP is not modelled;
the B rule counts every response, as the specification's error responses
count as answers, and an error only sets a status flag that no ordering rule
reads. What memory holds after a write error, and the zeros of a read error,
are left out. Only a job's first read waits at the gate, as in the plan; the
RTL checks every read burst, which is the same because the gate stays open
once it opens. The four-slot job table of harq and out's report queue: with
three jobs the table never fills (decision 7). Jobs with a descriptor error
or a missing packet, which send harq nothing; packets; CB buffers and cores
(in ``cb_pipeline.m``); reset.

cb_pipeline.m
-------------

Contents. One rule is one clock cycle. Each unit decides from the
registered state of the cycle, and the environment chooses each cycle
whether the CB taking input gets its last beat, whether the oldest filling
buffer's bank queues have drained, whether the current pass ends, whether a
write response comes, whether each core ends its load or its decode (any
number of cycles, so short and long decodes), whether the data port takes
hard decisions and whether the status port takes a status. The tables are
those of the specification and the RTL: the buffer table (free, fill, pass,
load, with its CB, input-over flag, RAM contents and core), the input,
pass, dispatch and out pointers, the core table (idle, loading, decoding,
holding a finished CB), the hard-decision buffers, harq's issued and
answered write bursts per job, the job table (CBs, combine, write-back) and
out's status queue. rx takes each CB into the lowest free buffer (the fill
waits for one); fills end oldest first; one pass at a time in CB order, a
combining job's pass behind the gate and a write-back pass behind room among
harq's open writes; each ready buffer goes in CB order to the first free
core; a core may take its next CB while its hard decisions wait, but
finishes it only into an empty hard-decision buffer; out takes hard
decisions strictly in CB order, the last CB of a job reserving a status
slot, and posts the head status once harq has all the job's write
responses.

Size. Two jobs of 2 or 3 CBs each (4 to 6 CBs), job 1 combining or not,
each job writing back or not: 32 configurations. Two buffers and two cores
as in the RTL, two open write bursts (one a CB), a one-entry status queue
(four in the RTL) so that out can find it full. Job 0 does not combine: it
has no earlier job, so its gate is always open.

Properties. Ownership: every buffer state matches the unit that owns it, a
filling buffer the input or the drain, a loading buffer exactly one core
(invariants, and assertions at each hand-over); fills end in CB order. Data:
the pass, the core's load and out each check that the RAM or buffer holds the
CB the table names. Exactly once and in order: every started CB is in exactly
one of buffer, core or hard-decision buffer until out takes it, no CB is held
twice, and out takes only the CB it expects (invariants, assertion). The
oldest CB never waits on a younger one: a held hard-decision buffer is older
than its core's next CB, every hard decision still held is at or after out's
next CB, cores hold only CBs older than any not yet given out (invariants).
Status: in push order, after all the job's write responses (assertions).
Deadlock: rumur's stuttering check (no state whose every transition leads
back to itself), and every cycle that changes the state raises a bounded
progress rank, the sum of how far each CB has come plus the answered writes
and posted statuses (asserted in the cycle rule against a copy of the whole
state). So from every reachable state the end, all statuses posted, can be
reached; there the same jobs start again from reset, so the end is not a
deadlock. Nine covers show the collisions reached, among them a core decoding
while its hard decisions wait, a core holding a finished CB, a younger CB
finishing first, the input waiting for a buffer, one buffer draining while
the other takes input, a pass waiting at the gate and out waiting for a
status slot.

Left out. CB contents are tags and the pass is one event (the word-by-word
pass, the stored words and the read buffer are in ``harq_order.m``; the gate
is checked when the pass ends, which is the same because the gate, once open,
stays open). One write burst per CB. The one-cycle offer register before a
hand-off, the load's word timing, the hard-decision read beats (one event per
CB) and the end token (merged with the last CB). TB bytes, CRCs, rx's done
reports, the 4-bit sequence numbers (full CB numbers here, see decision 13),
descriptor errors, missing, short and long packets, and reset.

Decisions for the specification
-------------------------------

1. The gate compares every earlier job's answered words with its expected
   words, not only the job just before: the job before may have nothing to
   write (C2).
2. The gate waits for write responses, not for the writes' issue: the
   memory may answer a later read before an earlier write (C3).
3. harq's write side keeps issuing writes and taking responses while its
   read side waits at the gate. An issue machine that waits in place
   deadlocks at the first write-back job followed by a combining job (C4).
   The RTL's split into a read side and a write side meets this.
4. The gate counts earlier jobs only; a job never waits for its own writes,
   or a job with COMBINE and WRITE_BACK deadlocks at its first pass (C5).
5. Every decoded job reaches harq's per-job counting, also with neither
   COMBINE nor WRITE_BACK (expected words 0), so the counts and completion
   reports stay in job order. Jobs with a descriptor error or a missing
   packet send harq nothing and need no slot. Expected words are C·Lc
   because Lc is one value per TB; if CBs ever get their own lengths, the
   expected words become their sum.
6. The model's one-word bursts stand for the RTL's rule that an AW is issued
   only once the burst's first word is in the write FIFO. The rest of the
   burst's data then never waits for a read that has not returned, because
   a read burst's words reach rx only after its last beat and read and write
   bursts cover the same 16-word blocks. A change to either breaks this.
7. A full four-slot job table cannot deadlock: a slot frees when its job's
   reads have returned and its writes are answered, which needs only older
   jobs and the memory, never a younger job's command. The model has three
   jobs and does not fill the table.
8. Writes take their address from harq's copy of the CB command, so a write
   of a CB waits until harq has taken that command. In the model this never
   holds back a write: rx cannot pass a CB whose reads harq has not issued,
   and harq takes commands without reads at once.
9. The model assumes that a write response means that every later read sees
   the data, and that writes with one ID are performed in order. The
   specification should state both as requirements on the memory system
   (in particular for bufferable AxCACHE values).
10. Under the gate no read and no write of the same word are ever in flight
    together, so the result does not depend on how the memory orders reads
    against writes. The price is that a combining job's reads wait for every
    earlier job's writes, also to other regions.
11. Hand-offs have no bypass: a buffer freed at ``ld_done``, a hard-decision
    buffer released by out and a status slot freed by a post are seen free
    one cycle later. A core holding a finished CB writes it one cycle after
    the release. An RTL bypass needs the model run again with it.
12. A core holding a finished CB is not free (``cb_ready`` low). Fills end
    oldest first and passes run one at a time in CB order. Together with
    dispatch in CB order, every core and hard-decision buffer holds CBs
    older than any still in a buffer, which is why the oldest CB never waits
    on a younger one.
13. out does not hold the next job's hard decisions until a status is
    posted. The last CB of a job reserves a status slot, and out waits only
    while the status queue is full. At most six CBs (two buffers, two
    cores, two hard-decision buffers) lie between rx's input and out, so a
    4-bit sequence number never names two live CBs.

Counterexamples and tests
-------------------------

The product models have none. Each counterexample below comes from a
rejected rule or a planted fault; its shortest trace is in ``run.log`` of its
run, and each becomes a test of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 60

   * - #
     - Counterexample
     - Test stimulus
   * - C1
     - ``GATE=1``. Job 1 writes back word 0 of a region, job 2 combines it.
       No write is outstanding yet, so job 2's read goes first and reads the
       initial value (the case that motivated L5).
     - Push an rv 0 write-back job and an rv 2 combining job on the same
       base back to back, with AWREADY mostly low so that the first job's
       writes are not issued when the second's commands arrive, and check
       the second job's soft bits (``tb_harq_back_to_back``,
       ``harq_rv0_rv2``).
   * - C2
     - ``GATE=2``. Job 0 writes back a word, job 1 neither reads nor writes,
       job 2 combines the word: job 1 has nothing to answer, so job 2 reads
       before job 0's write is issued.
     - Push an rv 0 write-back job with slow writes, then a job with COMBINE
       and WRITE_BACK clear on another base, then an rv 2 combining job on
       the first base. ``dr_l5_slow_writes`` puts a write-back job in the
       middle and so does not show it; a new case is needed.
   * - C3
     - ``GATE=3``. Job 1's write is issued, job 2's read of the same word
       follows before the response, and the memory may answer the read
       first.
     - Back-to-back write-back and combining jobs on one base, with write
       responses and memory updates 300 cycles or more after the data and
       reads answered within 60 (the settings of ``tb_harq_back_to_back``).
   * - C4
     - ``ONE_ISSUER=true``. Job 0 writes back, job 2 combines the same
       word: right after the jobs arrive harq waits at job 2's gate and can
       never issue job 0's write.
     - The same back-to-back pair with the second job's commands at harq
       before the first job's pass; the run must end without the watchdog.
   * - C5
     - ``MUTANT=1``. Job 1 combines and writes back: its first pass waits
       for its own writes, which come only from its passes.
     - Any job with COMBINE and WRITE_BACK after any other job
       (``harq_rv0_rv2``).
   * - C6
     - ``MUTANT=2``. The buffer of CB 0 is freed when core 0 takes it,
       while core 0 still loads it, so the input of a later CB may take and
       overwrite it. The ownership invariant fails at the hand-off.
     - A TB of three or more CBs with the input always valid and both cores
       free, so that the third CB's input is ready the cycle after the first
       hand-off; check every CB's hard decisions (``multi_cb`` has seven
       CBs).
