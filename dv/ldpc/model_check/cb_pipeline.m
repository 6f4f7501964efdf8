-- kpd_ldpc CB-buffer / core / out pipeline, cycle by cycle (rumur).
--
-- One rule is one clock cycle. Every unit decides from the registered state
-- of the cycle (the snapshot taken at the top of the rule) and its writes
-- take effect at the next cycle: there is no bypass, a resource freed in
-- cycle t is seen free in t + 1. The environment chooses each cycle:
--   f       the CB taking input gets its last LLR beat
--   g       the bank queues of the oldest filling buffer whose input is over
--           have drained (its fill is over)
--   p       the pass of the current CB ends (its stored words have come and
--           harq took its combined words)
--   b       a write response comes (one ID: the oldest open write)
--   e0, e1  core 0 / 1 ends its current phase: the load of its buffer
--           (ld_done) or its decode (any number of cycles: short or long)
--   o       the data port takes a CB's hard decisions
--   s       the status port takes a status beat
-- An input that no unit can use in a cycle is held false (rule guard), which
-- leaves out only copies of the same transition.
--
-- Units and tables (spec "Ordering and ownership", the rx, harq and out units):
--   rx input   in_cb, in_buf: takes CB in_cb into the lowest free buffer; the
--              fill waits for a free buffer (TREADY low)
--   rx fill    a buffer's fill is over when its input is over and its bank
--              queues have drained, oldest first; the next CB's input may run
--              meanwhile in the other buffer
--   rx pass    pass_cb: one pass at a time in CB order; a combining job's pass
--              waits for the read-after-write gate (L5: every earlier job has
--              all its expected writes answered), a write-back pass for room
--              among the WQ write bursts harq may have open
--   harq       issued / answered write bursts per job, answered in order
--   dispatch   dec_cb: the next CB in order goes to the first free core (core
--              0 when both are free); a core holding a finished CB is not free
--   cores      idle -> loading -> decoding -> (hold) -> idle, with a one-CB
--              hard-decision buffer hd: a core may take its next CB while hd
--              waits for out, but finishes it only into an empty hd
--   out        takes hard decisions strictly in CB order; the last CB of a job
--              reserves a slot of the SQ-entry status queue; the head status
--              is posted once harq has all write responses of its job
-- CB buffers: free -> fill -> pass -> load -> free, one owner at a time.

const
  NJ    : 2;      -- jobs
  CMIN  : 2;      -- CBs a job, chosen per job
  CMAX  : 3;
  NCB   : 6;      -- NJ * CMAX
  NB    : 2;      -- CB buffers
  NK    : 2;      -- cores
  WQ    : 2;      -- harq write bursts open (one burst a CB here)
  SQ    : 1;      -- status queue entries of out (4 in the RTL)
  -- planted faults, each of which the checks must find (make model-ldpc):
  --   0 none
  --   1 the gate also waits for the job's own writes (off by one: j <= k)
  --   2 a buffer is freed when its CB is given to a core, not after the load
  MUTANT : 0;
  RANK_MAX : 127;

type
  job_t  : 0..NJ-1;
  jobp_t : 0..NJ;
  cb_t   : 0..NCB-1;
  cbp_t  : 0..NCB;
  buf_t  : 0..NB-1;
  core_t : 0..NK-1;
  cnt_t  : 0..CMAX;

  bst_t : enum { B_FREE, B_FILL, B_PASS, B_LOAD };
  kst_t : enum { K_IDLE, K_LOADING, K_DECODING, K_HOLD };

  -- st: the owner; cb: the CB the table says it holds; in_done: its input is
  -- over (fill draining); data: the CB whose soft bits the RAM holds; passed:
  -- the pass has written it; core: the core it is given to (undefined before)
  buf_r  : record st : bst_t; cb : cb_t; in_done : boolean; data : cb_t;
                  passed : boolean; core : core_t; end;
  core_r : record st : kst_t; cb : cb_t; buf : buf_t; data : cb_t; end;
  hd_r   : record valid : boolean; cb : cb_t; data : cb_t; end;

  buf_a  : array[buf_t] of buf_r;
  core_a : array[core_t] of core_r;
  hd_a   : array[core_t] of hd_r;
  cnt_a  : array[job_t] of cnt_t;

var
  -- job table, fixed at the start
  NC   : array[job_t] of cnt_t;
  COMB : array[job_t] of boolean;
  WB   : array[job_t] of boolean;
  NCBS : cbp_t;                    -- CBs in all
  JOB  : array[cb_t] of job_t;     -- job of each CB (0 past the last)
  JEND : array[job_t] of cbp_t;    -- one past the last CB of each job

  buf      : buf_a;
  in_cb    : cbp_t;          -- next CB to take input
  in_buf   : buf_t;          -- buffer taking input, undefined if none
  pass_cb  : cbp_t;          -- next CB to pass
  issued   : cnt_a;          -- write bursts issued by passes, per job
  answered : cnt_a;          -- write responses received, per job
  dec_cb   : cbp_t;          -- next CB to give to a core
  core     : core_a;
  hd       : hd_a;
  out_cb   : cbp_t;          -- next CB out takes
  sq_n     : 0..SQ;          -- status queue: jobs out_job - sq_n .. out_job - 1
  out_job  : jobp_t;         -- jobs whose last CB out has taken
  posted   : jobp_t;         -- statuses posted

-------------------------------------------------------------------------------

function expected(j : job_t) : cnt_t;
begin
  if WB[j] then return NC[j]; else return 0; endif;
end;

function outstanding() : 0..NJ*CMAX;
var n : 0..NJ*CMAX;
begin
  n := 0;
  for j : job_t do n := n + issued[j] - answered[j]; endfor;
  return n;
end;

-- L5, counted per job
function gate_open(k : job_t) : boolean;
begin
  for j : job_t do
    if (j < k | (MUTANT = 1 & j = k)) & answered[j] != expected(j) then return false; endif;
  endfor;
  return true;
end;

-- the buffer whose fill ends next: input over, no older buffer still filling
function fill_over_buf() : 0..NB;
var r : 0..NB;
begin
  r := NB;
  for i : buf_t do
    if buf[i].st = B_FILL & buf[i].in_done
       & !(exists k : buf_t do buf[k].st = B_FILL & buf[k].cb < buf[i].cb end) then
      r := i;
    endif;
  endfor;
  return r;
end;

-- the buffer of CB pass_cb if its fill is over and its pass could end now
function pass_buf() : 0..NB;
var r : 0..NB; j : job_t;
begin
  r := NB;
  if pass_cb >= NCBS then return NB; endif;
  j := JOB[pass_cb];
  if (COMB[j] & !gate_open(j)) | (WB[j] & outstanding() >= WQ) then return NB; endif;
  for i : buf_t do
    if buf[i].st = B_PASS & buf[i].cb = pass_cb then r := i; endif;
  endfor;
  return r;
end;

-- the core whose hard decisions out can take now, NK if none
function out_core() : 0..NK;
var r : 0..NK;
begin
  r := NK;
  if out_cb >= NCBS then return NK; endif;
  if out_cb + 1 = JEND[out_job] & sq_n = SQ then return NK; endif;
  for c : core_t do
    if hd[c].valid & hd[c].cb = out_cb then r := c; endif;
  endfor;
  return r;
end;

-- the head status can be posted now
function status_ready() : boolean;
begin
  return sq_n > 0 & answered[out_job - sq_n] = expected(out_job - sq_n);
end;

-- How far CB x has come: 0 not started, 1 taking input, 2 draining, 3 in
-- pass, 4 waiting for a core, 5 loading, 6 decoding, 7 held, 8 in the
-- hard-decision buffer, 9 taken by out.
function cb_stage(x : cb_t) : 0..9;
begin
  if x < out_cb then return 9; endif;
  for c : core_t do
    if hd[c].valid & hd[c].cb = x then return 8; endif;
  endfor;
  for c : core_t do
    if core[c].st != K_IDLE & core[c].cb = x then
      switch core[c].st
      case K_LOADING: return 5;
      case K_DECODING: return 6;
      else return 7;
      endswitch;
    endif;
  endfor;
  for i : buf_t do
    if buf[i].st != B_FREE & buf[i].cb = x then
      switch buf[i].st
      case B_FILL: if buf[i].in_done then return 2; else return 1; endif;
      case B_PASS: return 3;
      else return 4;
      endswitch;
    endif;
  endfor;
  return 0;
end;

-- Progress rank: every cycle that changes the state raises it (asserted in
-- the cycle rule), and it is bounded, so no run of states returns to an
-- earlier one except through the restart after the last status. With the
-- stuttering check of rumur this shows that from every state the end, all
-- statuses posted, can be reached.
function rank() : 0..RANK_MAX;
var r : 0..RANK_MAX;
begin
  r := posted;
  for x : cb_t do
    if x < NCBS then r := r + cb_stage(x); endif;
  endfor;
  for j : job_t do r := r + answered[j]; endfor;
  return r;
end;

procedure free_buf(b : buf_t);
begin
  buf[b].st := B_FREE;
  undefine buf[b].cb; undefine buf[b].in_done; undefine buf[b].data;
  undefine buf[b].passed; undefine buf[b].core;
end;

procedure idle_core(c : core_t);
begin
  core[c].st := K_IDLE;
  undefine core[c].cb; undefine core[c].buf; undefine core[c].data;
end;

procedure empty_hd(c : core_t);
begin
  hd[c].valid := false;
  undefine hd[c].cb; undefine hd[c].data;
end;

procedure reset_pipeline();
begin
  for b : buf_t do free_buf(b); endfor;
  for c : core_t do idle_core(c); empty_hd(c); endfor;
  for j : job_t do issued[j] := 0; answered[j] := 0; endfor;
  in_cb := 0; undefine in_buf; pass_cb := 0; dec_cb := 0;
  out_cb := 0; sq_n := 0; out_job := 0; posted := 0;
end;

-------------------------------------------------------------------------------

-- Job 0 has no earlier job, so whether it combines changes nothing: it does not.
ruleset c0 : CMIN..CMAX; c1 : CMIN..CMAX; m1 : boolean; w0 : boolean; w1 : boolean do
  startstate "jobs"
  begin
    NC[0] := c0; NC[1] := c1;
    COMB[0] := false; COMB[1] := m1;
    WB[0] := w0; WB[1] := w1;
    NCBS := c0 + c1;
    JEND[0] := c0; JEND[1] := c0 + c1;
    for x : cb_t do
      if x < c0 then JOB[x] := 0; elsif x < c0 + c1 then JOB[x] := 1; else JOB[x] := 0; endif;
    endfor;
    reset_pipeline();
  end;
end;

ruleset f : boolean; g : boolean; p : boolean; b : boolean; e0 : boolean; e1 : boolean;
        o : boolean; s : boolean do
  rule "cycle"
    (!e0 | core[0].st = K_LOADING | core[0].st = K_DECODING)
    & (!e1 | core[1].st = K_LOADING | core[1].st = K_DECODING)
    & (!f | !isundefined(in_buf))
    & posted < NJ
    & (!b | outstanding() > 0)
    & (!s | status_ready())
    & (!g | fill_over_buf() < NB)
    & (!p | pass_buf() < NB)
    & (!o | out_core() < NK)
  ==>
  var
    -- registered state of this cycle
    B : buf_a; K : core_a; H : hd_a; ISS : cnt_a; ANS : cnt_a;
    icb : cbp_t; ibuf_busy : boolean; ibuf : buf_t;
    pcb : cbp_t; dcb : cbp_t; ocb : cbp_t; sqn : 0..SQ; ojob : jobp_t;
    fo : 0..NB; pb : 0..NB; oc : 0..NK; srdy : boolean;
    nb : 0..NB; kk : 0..NK; j : job_t; dn : boolean;
    r0 : 0..RANK_MAX; pst : jobp_t;
  begin
    r0 := rank(); pst := posted;
    B := buf; K := core; H := hd; ISS := issued; ANS := answered;
    icb := in_cb; ibuf_busy := !isundefined(in_buf);
    if ibuf_busy then ibuf := in_buf; endif;
    pcb := pass_cb; dcb := dec_cb; ocb := out_cb; sqn := sq_n; ojob := out_job;
    -- decisions that read several tables, all from the snapshot
    fo := fill_over_buf(); pb := pass_buf(); oc := out_core(); srdy := status_ready();

    ---- rx input: last beat of the CB, or take a free buffer for the next CB
    if ibuf_busy then
      if f then
        assert (B[ibuf].st = B_FILL & B[ibuf].cb = icb & !B[ibuf].in_done) "input: buffer not owned by the input";
        buf[ibuf].in_done := true;
        undefine in_buf;
        in_cb := icb + 1;
      endif;
    elsif icb < NCBS then
      nb := NB;
      for i : buf_t do
        if nb = NB & B[i].st = B_FREE then nb := i; endif;
      endfor;
      if nb < NB then
        buf[nb].st := B_FILL; buf[nb].cb := icb; buf[nb].in_done := false; buf[nb].passed := false;
        in_buf := nb;
      endif;
    endif;

    ---- rx fill over, oldest first: the RAM holds the CB's new soft bits
    if g then
      buf[fo].data := B[fo].cb;
      buf[fo].st := B_PASS;
      undefine buf[fo].in_done;
    endif;

    ---- rx pass of CB pcb, in CB order
    if p then
      j := JOB[pcb];
      assert (B[pb].data = pcb & B[pb].cb = pcb) "pass: buffer RAM holds another CB";
      buf[pb].passed := true;
      buf[pb].st := B_LOAD;
      if WB[j] then issued[j] := ISS[j] + 1; endif;
      pass_cb := pcb + 1;
    endif;

    ---- harq: the oldest open write is answered
    if b then
      dn := false;
      for i : job_t do
        if !dn & ANS[i] < ISS[i] then
          answered[i] := ANS[i] + 1; dn := true;
        endif;
      endfor;
    endif;

    ---- dispatch: CB dcb to the first free core
    if dcb < NCBS then
      nb := NB;
      for i : buf_t do
        if B[i].st = B_LOAD & B[i].cb = dcb & isundefined(B[i].core) then nb := i; endif;
      endfor;
      kk := NK;
      for c : core_t do
        if kk = NK & K[c].st = K_IDLE then kk := c; endif;
      endfor;
      if nb < NB & kk < NK then
        core[kk].st := K_LOADING; core[kk].cb := dcb; core[kk].buf := nb;
        buf[nb].core := kk;
        if MUTANT = 2 then free_buf(nb); endif;
        dec_cb := dcb + 1;
      endif;
    endif;

    ---- cores
    for c : core_t do
      switch K[c].st
      case K_LOADING:
        -- ld_done: the core has read the buffer, which is free from then on
        if (c = 0 & e0) | (c = 1 & e1) then
          assert (B[K[c].buf].st = B_LOAD & B[K[c].buf].cb = K[c].cb & B[K[c].buf].core = c)
            "load: buffer not owned by this core";
          assert (B[K[c].buf].passed & B[K[c].buf].data = K[c].cb) "load: buffer RAM not the passed CB";
          core[c].data := B[K[c].buf].data;
          core[c].st := K_DECODING;
          undefine core[c].buf;
          free_buf(K[c].buf);
        endif;
      case K_DECODING, K_HOLD:
        if (K[c].st = K_HOLD) | (c = 0 & e0) | (c = 1 & e1) then
          if !H[c].valid then
            hd[c].valid := true; hd[c].cb := K[c].cb; hd[c].data := K[c].data;
            idle_core(c);
          else
            core[c].st := K_HOLD;
          endif;
        endif;
      endswitch;
    endfor;

    ---- out: hard decisions strictly in CB order; a job's last CB takes a
    ---- status slot
    if o then
      assert H[oc].data = ocb "out: hard decisions of another CB";
      empty_hd(oc);
      out_cb := ocb + 1;
      if ocb + 1 = JEND[ojob] then
        out_job := ojob + 1;
        sq_n := sqn + 1;
      endif;
    endif;

    ---- status: the head job once harq has all its write responses
    if s then
      assert (ANS[ojob - sqn] = expected(ojob - sqn) & ISS[ojob - sqn] = expected(ojob - sqn))
        "status: posted before all write responses of the job";
      assert posted = ojob - sqn "status: not in push order";
      posted := posted + 1;
      if o & ocb + 1 = JEND[ojob] then sq_n := sqn; else sq_n := sqn - 1; endif;
    endif;

    assert (rank() > r0
            | (buf = B & core = K & hd = H & issued = ISS & answered = ANS
               & in_cb = icb & pass_cb = pcb & dec_cb = dcb & out_cb = ocb
               & sq_n = sqn & out_job = ojob & posted = pst
               & isundefined(in_buf) = !ibuf_busy
               & (!ibuf_busy | isundefined(in_buf) | in_buf = ibuf)))
      "progress: a cycle changed the state without raising the rank";
  end;
end;

-- after the last status the same jobs run again from reset, so that the end
-- state is not mistaken for a deadlock
rule "all jobs done, run again"
  posted = NJ
==>
begin
  reset_pipeline();
end;

-------------------------------------------------------------------------------

invariant "buffer: one owner, consistent with the units"
  forall i : buf_t do
    (buf[i].st = B_FILL -> (buf[i].cb >= pass_cb
       & (buf[i].in_done -> buf[i].cb < in_cb)
       & (!buf[i].in_done -> (!isundefined(in_buf) & in_buf = i & buf[i].cb = in_cb))))
  & (buf[i].st = B_PASS -> (buf[i].cb >= pass_cb & buf[i].cb < in_cb))
  & (buf[i].st = B_LOAD -> (buf[i].passed & buf[i].cb < pass_cb
       & (isundefined(buf[i].core) -> buf[i].cb >= dec_cb)
       & (!isundefined(buf[i].core) -> (core[buf[i].core].st = K_LOADING
                                        & core[buf[i].core].buf = i
                                        & core[buf[i].core].cb = buf[i].cb))))
  end;

invariant "fills end in CB order"
  forall i : buf_t do forall k : buf_t do
    (buf[i].st = B_PASS & buf[k].st = B_FILL) -> buf[i].cb < buf[k].cb
  end end;

invariant "core: loading core owns its buffer"
  forall c : core_t do
    core[c].st = K_LOADING ->
      (buf[core[c].buf].st = B_LOAD & !isundefined(buf[core[c].buf].core) & buf[core[c].buf].core = c)
  end;

invariant "every started CB is in exactly one place until out takes it"
  forall x : cb_t do
    x < NCBS ->
      ((exists i : buf_t do buf[i].st != B_FREE & isundefined(buf[i].core) & buf[i].cb = x end ? 1 : 0)
     + (exists c : core_t do core[c].st != K_IDLE & core[c].cb = x end ? 1 : 0)
     + (exists c : core_t do hd[c].valid & hd[c].cb = x end ? 1 : 0)
     = ((x >= out_cb & (x < in_cb | (!isundefined(in_buf) & x = in_cb))) ? 1 : 0))
  end;

invariant "no CB held twice in one table"
  forall i : buf_t do forall i2 : buf_t do
    (i < i2 & buf[i].st != B_FREE & buf[i2].st != B_FREE) -> buf[i].cb != buf[i2].cb end end
  & forall c : core_t do forall c2 : core_t do
    (c < c2 & core[c].st != K_IDLE & core[c2].st != K_IDLE) -> core[c].cb != core[c2].cb end end
  & forall c : core_t do forall c2 : core_t do
    (c < c2 & hd[c].valid & hd[c2].valid) -> hd[c].cb != hd[c2].cb end end;

-- the oldest CB never waits on a resource that a younger CB holds
invariant "a held hard-decision buffer is older than the core's CB"
  forall c : core_t do
    core[c].st = K_HOLD -> (!hd[c].valid | hd[c].cb < core[c].cb)
  end;

invariant "hard decisions not yet taken are at or after out"
  forall c : core_t do hd[c].valid -> hd[c].cb >= out_cb end;

invariant "cores hold CBs older than any not yet given out"
  forall c : core_t do core[c].st != K_IDLE -> core[c].cb < dec_cb end;

invariant "pointers in pipeline order"
  out_cb <= dec_cb & dec_cb <= pass_cb & pass_cb <= in_cb & in_cb <= NCBS
  & posted + sq_n = out_job;

invariant "harq counts"
  forall j : job_t do answered[j] <= issued[j] & issued[j] <= expected(j) end
  & outstanding() <= WQ;

-- the collisions the size is chosen for are reached (an unreached cover is
-- an error)
cover "a core decodes its next CB while its hard decisions wait for out"
  exists c : core_t do core[c].st = K_DECODING & hd[c].valid end;
cover "a core has finished a CB and waits for its hard-decision buffer"
  exists c : core_t do core[c].st = K_HOLD & hd[c].valid end;
cover "a younger CB's decode ends before an older one's"
  core[0].st = K_DECODING & hd[1].valid & hd[1].cb > core[0].cb;
cover "the input waits for a buffer"
  isundefined(in_buf) & in_cb < NCBS & forall i : buf_t do buf[i].st != B_FREE end;
cover "one buffer drains its fill while the other takes input"
  !isundefined(in_buf) & exists i : buf_t do buf[i].st = B_FILL & buf[i].in_done end;
cover "a combining pass waits for the earlier job's write responses"
  pass_cb < NCBS & COMB[JOB[pass_cb]] & !gate_open(JOB[pass_cb])
  & exists i : buf_t do buf[i].st = B_PASS & buf[i].cb = pass_cb end;
cover "a write-back pass waits for room among the open writes"
  pass_cb < NCBS & WB[JOB[pass_cb]] & outstanding() = WQ
  & exists i : buf_t do buf[i].st = B_PASS & buf[i].cb = pass_cb end;
cover "out waits for a status slot while the next hard decisions are ready"
  sq_n = SQ & out_job < NJ & out_cb + 1 = JEND[out_job] & exists c : core_t do hd[c].valid & hd[c].cb = out_cb end;
cover "out takes the next job's CB while a status waits for write responses"
  sq_n > 0 & !status_ready() & out_cb > JEND[0];
