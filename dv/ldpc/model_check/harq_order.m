-- kpd_ldpc HARQ memory ordering, message level (rumur).
--
-- Jobs are pushed in order. Job j has NC[j] code blocks; CB r of job j uses
-- region BASE[j] + r (stride one region). harq reads words [0, OLEN[j]) of a
-- region for a combining job (OLEN 0 = no combining), rx combines them word
-- by word with the new soft bits, and with write-back harq writes words
-- [0, WLEN[j]) back (WLEN 0 = no write-back). One read or write burst is one
-- word, its AW and W issued together. The memory answers reads and writes in
-- any order that AXI with one ID allows: reads in order, writes performed in
-- order, B in order after the write is performed, reads and writes
-- independent of each other. A read returns the word as it is when answered.
--
-- Values are tags: a word holds 0 (initial) or j+1 (written by job j).
--
-- GATE selects the read-after-write gate before a combining job's first read:
--   0  the product rule (L5): every earlier job has its expected number of
--      written words answered (B), counted per job. Must pass.
--   1  the rejected rule: no write outstanding now (issued, not answered).
--   2  only the job just before has its expected words answered.
--   3  every earlier job has its expected words issued, not waiting for B.
-- Rules 1 to 3 must fail the data check (or the in-flight invariant, which
-- fails one step earlier); make model-ldpc runs each of them and passes only
-- if the counterexample is found.

const
  NJ         : 3;      -- jobs
  MAXC       : 2;      -- CBs a job
  MAXW       : 2;      -- words a CB region
  NBASE      : 2;      -- HARQ bases 0 .. NBASE-1 (in regions)
  NREG       : 3;      -- NBASE - 1 + MAXC
  MAXRD      : 2;      -- read bursts outstanding (8 in the RTL)
  RBUF       : 3;      -- read buffer beats (128 in the RTL)
  WQ         : 2;      -- write bursts outstanding at the memory
  GATE       : 0;
  -- true: one issue machine waits in place at a closed gate, so no write can
  -- be issued meanwhile. Must deadlock; make model-ldpc runs it too.
  ONE_ISSUER : false;
  RANK_MAX   : 255;

type
  job_t   : 0..NJ-1;
  jobp_t  : 0..NJ;               -- NJ = past the last job
  cb_t    : 0..MAXC-1;
  nc_t    : 1..MAXC;
  word_t  : 0..MAXW-1;
  len_t   : 0..MAXW;
  base_t  : 0..NBASE-1;
  reg_t   : 0..NREG-1;
  val_t   : 0..NJ;               -- 0 initial, j+1 written by job j
  cnt_t   : 0..MAXC*MAXW;

  rd_t : record j : job_t; c : cb_t; w : word_t; end;
  rb_t : record j : job_t; c : cb_t; w : word_t; v : val_t; end;
  wr_t : record j : job_t; c : cb_t; w : word_t; done : boolean; end;

var
  -- configuration, fixed after the configuration phase
  cfg_n : jobp_t;                        -- jobs configured so far
  NC    : array[job_t] of nc_t;
  BASE  : array[job_t] of base_t;
  OLEN  : array[job_t] of len_t;
  WLEN  : array[job_t] of len_t;

  -- memory
  mem    : array[reg_t] of array[word_t] of val_t;

  -- AR/R: issued reads not yet answered, in order
  rq   : array[0..MAXRD-1] of rd_t;
  rq_n : 0..MAXRD;
  -- read buffer: answered read beats waiting for rx
  rb   : array[0..RBUF-1] of rb_t;
  rb_n : 0..RBUF;
  -- AW/W/B: issued writes, performed ones first, then the B responses in order
  wq   : array[0..WQ-1] of wr_t;
  wq_n : 0..WQ;

  -- harq read side: current CB command and next word to read
  hj : jobp_t; hc : cb_t; hw : len_t;
  -- rx pass: current CB and word
  xj : jobp_t; xc : cb_t; xw : len_t;
  -- harq write bookkeeping, per job
  answered : array[job_t] of cnt_t;
  issued   : array[job_t] of cnt_t;      -- ghost
  -- status: next job to post
  sj : jobp_t;

-------------------------------------------------------------------------------

function expected(j : job_t) : cnt_t;
begin
  return NC[j] * WLEN[j];
end;

function region(j : job_t; c : cb_t) : reg_t;
begin
  return BASE[j] + c;
end;

function passlen(j : job_t) : len_t;
begin
  if OLEN[j] > WLEN[j] then return OLEN[j]; else return WLEN[j]; endif;
end;

-- the read-after-write gate before job k's first read
function gate_open(k : job_t) : boolean;
begin
  if GATE = 1 then
    return wq_n = 0;
  endif;
  for j : job_t do
    if GATE = 0 & j < k & answered[j] != expected(j) then return false; endif;
    if GATE = 2 & j + 1 = k & answered[j] != expected(j) then return false; endif;
    if GATE = 3 & j < k & issued[j] != expected(j) then return false; endif;
  endfor;
  return true;
end;

-- value that a read by job k must return at (g, w): that of the latest job
-- before k that writes it, 0 if none. k = NJ gives the final memory.
function want(k : jobp_t; g : reg_t; w : word_t) : val_t;
var v : val_t;
begin
  v := 0;
  for j : job_t do
    if j < k & WLEN[j] > w & g >= BASE[j] & g < BASE[j] + NC[j] then
      v := j + 1;
    endif;
  endfor;
  return v;
end;

-- harq takes the next CB command. Commands of jobs that read nothing are
-- taken at once: they have no guard and touch no memory.
procedure skip_hcmd();
begin
  while hj < NJ & OLEN[hj] = 0 do hj := hj + 1; end;
end;

-- harq has taken the command of CB (j, c): a write takes its address from it
function harq_has(j : job_t; c : cb_t) : boolean;
begin
  return hj > j | (hj = j & hc >= c);
end;

-- harq's read side waits at a closed gate
function gate_waiting() : boolean;
begin
  return hj < NJ & hc = 0 & hw = 0 & !gate_open(hj);
end;

procedure next_hcmd();
begin
  hw := 0;
  if hc + 1 < NC[hj] then
    hc := hc + 1;
  else
    hc := 0;
    hj := hj + 1;
    skip_hcmd();
  endif;
end;

-- rx takes the next CB; the passes of jobs that neither read nor write are
-- left out in the same way.
procedure skip_xcb();
begin
  while xj < NJ & passlen(xj) = 0 do xj := xj + 1; end;
end;

procedure next_xcb();
begin
  xw := 0;
  if xc + 1 < NC[xj] then
    xc := xc + 1;
  else
    xc := 0;
    xj := xj + 1;
    skip_xcb();
  endif;
end;

-- Progress rank. Every rule but the last raises it by at least one (each rule
-- asserts so), and it is bounded, so every run ends; with the stuck-state
-- check of rumur this shows that every run ends with all statuses posted.
-- Reads count 1 issued, 2 answered, 3 taken by rx; writes 1 issued,
-- 2 performed, 3 answered; plus configured jobs, rx words and statuses.
function rank() : 0..RANK_MAX;
var i, x, d, a : 0..RANK_MAX;
begin
  i := 0; x := 0; d := 0; a := 0;
  for j : job_t do
    if j < hj then i := i + NC[j] * OLEN[j]; endif;
    if j < xj then x := x + NC[j] * passlen(j); endif;
    a := a + answered[j];
  endfor;
  if hj < NJ then i := i + hc * OLEN[hj] + hw; endif;
  if xj < NJ then x := x + xc * passlen(xj) + xw; endif;
  for k : 0..WQ-1 do
    if k < wq_n then if wq[k].done then d := d + 1; endif; endif;
  endfor;
  return cfg_n + 3 * i - 2 * rq_n - rb_n + x + wq_n + d + 3 * a + sj;
end;

-------------------------------------------------------------------------------

startstate "reset"
begin
  cfg_n := 0;
  for j : job_t do
    NC[j] := 1; BASE[j] := 0; OLEN[j] := 0; WLEN[j] := 0;
    answered[j] := 0; issued[j] := 0;
  endfor;
  for g : reg_t do
    for w : word_t do mem[g][w] := 0; endfor;
  endfor;
  for i : 0..MAXRD-1 do undefine rq[i]; endfor;
  for i : 0..RBUF-1 do undefine rb[i]; endfor;
  for i : 0..WQ-1 do undefine wq[i]; endfor;
  rq_n := 0; rb_n := 0; wq_n := 0;
  hj := 0; hc := 0; hw := 0;
  xj := 0; xc := 0; xw := 0;
  sj := 0;
end;

-- configuration phase: each job's CB count, base and lengths. With
-- write-back the write length Lc is at least the read length (spec: Lc =
-- min(W, max(old, ...)) and old <= W). A job that neither reads nor writes
-- is configured once: its CB count and base change nothing.
ruleset c : nc_t; b : base_t; o : len_t; l : len_t do
  rule "configure job"
    cfg_n < NJ & (l = 0 | l >= o) & (o + l > 0 | (c = 1 & b = 0))
  ==>
  var r0 : 0..RANK_MAX;
  begin
    r0 := rank();
    NC[cfg_n] := c; BASE[cfg_n] := b; OLEN[cfg_n] := o; WLEN[cfg_n] := l;
    cfg_n := cfg_n + 1;
    if cfg_n = NJ then skip_hcmd(); skip_xcb(); endif;
    assert rank() > r0 "progress";
  end;
end;

-- harq: issue the next read burst of the current CB
rule "harq: issue read"
  cfg_n = NJ & hj < NJ & OLEN[hj] > 0 & hw < OLEN[hj]
  & rq_n < MAXRD & rq_n + rb_n < RBUF
  & (hc != 0 | hw != 0 | gate_open(hj))
==>
var r0 : 0..RANK_MAX;
begin
  r0 := rank();
  rq[rq_n].j := hj; rq[rq_n].c := hc; rq[rq_n].w := hw;
  rq_n := rq_n + 1;
  hw := hw + 1;
  if hw = OLEN[hj] then next_hcmd(); endif;
  assert rank() > r0 "progress";
end;

-- memory: answer the oldest read with the value it holds now
rule "memory: answer read"
  rq_n > 0
==>
var k : job_t; g : reg_t; w : word_t; v : val_t; r0 : 0..RANK_MAX;
begin
  r0 := rank();
  k := rq[0].j; w := rq[0].w; g := region(k, rq[0].c);
  v := mem[g][w];
  assert v = want(k, g, w) "data: a combining read returned a value other than the latest earlier write";
  assert rb_n < RBUF "read buffer full when read data arrived (RREADY low)";
  rb[rb_n].j := k; rb[rb_n].c := rq[0].c; rb[rb_n].w := w; rb[rb_n].v := v;
  rb_n := rb_n + 1;
  for i : 0..MAXRD-2 do rq[i] := rq[i+1]; endfor;
  undefine rq[MAXRD-1];
  rq_n := rq_n - 1;
  assert rank() > r0 "progress";
end;

-- rx: one word of the current CB's pass. Stored word from the read buffer if
-- the job combines, combined word to harq as a write burst if it writes back.
rule "rx: pass word"
  cfg_n = NJ & xj < NJ & xw < passlen(xj)
  & (xw >= OLEN[xj] | rb_n > 0)
  & (xw >= WLEN[xj] | (wq_n < WQ & harq_has(xj, xc) & !(ONE_ISSUER & gate_waiting())))
==>
var g : reg_t; r0 : 0..RANK_MAX;
begin
  r0 := rank();
  g := region(xj, xc);
  if xw < OLEN[xj] then
    assert (rb[0].j = xj & rb[0].c = xc & rb[0].w = xw) "rx took a stored word of another CB or word";
    for i : 0..RBUF-2 do rb[i] := rb[i+1]; endfor;
    undefine rb[RBUF-1];
    rb_n := rb_n - 1;
  endif;
  if xw < WLEN[xj] then
    -- ownership: no read of this word by this or an earlier job still open
    for i : 0..MAXRD-1 do
      if i < rq_n then
        assert !(region(rq[i].j, rq[i].c) = g & rq[i].w = xw & rq[i].j <= xj)
          "order: a write was issued before an open read of the same word by the same or an earlier job";
      endif;
    endfor;
    wq[wq_n].j := xj; wq[wq_n].c := xc; wq[wq_n].w := xw;
    wq[wq_n].done := false;
    wq_n := wq_n + 1;
    issued[xj] := issued[xj] + 1;
  endif;
  xw := xw + 1;
  if xw = passlen(xj) then next_xcb(); endif;
  assert rank() > r0 "progress";
end;

-- memory: perform the oldest write not yet performed
rule "memory: perform write"
  wq_n > 0 & !wq[wq_n - 1].done
==>
var i : 0..WQ-1; g : reg_t; w : word_t; r0 : 0..RANK_MAX;
begin
  r0 := rank();
  i := 0;
  while wq[i].done do i := i + 1; end;
  g := region(wq[i].j, wq[i].c); w := wq[i].w;
  mem[g][w] := wq[i].j + 1;
  wq[i].done := true;
  assert rank() > r0 "progress";
end;

-- harq: the oldest write's B response. An error response is counted the
-- same way (the model has no RESP field, see the document).
rule "harq: B response"
  wq_n > 0 & wq[0].done
==>
var j : job_t; r0 : 0..RANK_MAX;
begin
  r0 := rank();
  j := wq[0].j;
  answered[j] := answered[j] + 1;
  for i : 0..WQ-2 do wq[i] := wq[i+1]; endfor;
  undefine wq[WQ-1];
  wq_n := wq_n - 1;
  assert rank() > r0 "progress";
end;

-- status of the oldest job, after its pass, its reads and all its B responses
rule "post status"
  cfg_n = NJ & sj < NJ & xj > sj & hj > sj & answered[sj] = expected(sj)
==>
var r0 : 0..RANK_MAX;
begin
  r0 := rank();
  assert issued[sj] = expected(sj) "status: job wrote another number of words than expected";
  for j : job_t do
    assert (j >= sj | answered[j] = expected(j)) "status: an earlier job still has writes open";
  endfor;
  sj := sj + 1;
  assert rank() > r0 "progress";
end;

-- the end: the only rule that does not raise the rank
rule "all jobs done"
  sj = NJ
==>
begin
end;

-------------------------------------------------------------------------------

invariant "counts bounded"
  forall j : job_t do answered[j] <= issued[j] & issued[j] <= NC[j] * WLEN[j] end;

invariant "read buffer reservation"
  rq_n + rb_n <= RBUF;

invariant "writes performed in order"
  forall i : 0..WQ-2 do (i + 1 < wq_n & wq[i+1].done) -> wq[i].done end;

invariant "status in push order after all writes answered"
  forall j : job_t do j < sj -> (answered[j] = expected(j) & issued[j] = expected(j)) end;

-- Under the gate no read and no write of the same word are ever in flight
-- together, so the result does not depend on how the memory orders them.
invariant "no read and write of one word in flight together"
  forall i : 0..MAXRD-1 do forall k : 0..WQ-1 do
    (i < rq_n & k < wq_n) ->
      !(region(rq[i].j, rq[i].c) = region(wq[k].j, wq[k].c) & rq[i].w = wq[k].w)
  end end;

invariant "final memory holds the latest write of every word"
  sj = NJ -> forall g : reg_t do forall w : word_t do mem[g][w] = want(NJ, g, w) end end;

-- the collisions the sizes are chosen for are reached (an unreached cover
-- is an error)
cover "a combining job's first read waits at a closed gate"
  cfg_n = NJ & gate_waiting();
cover "a job's first read waits for a job two places earlier"
  cfg_n = NJ & hj = 2 & gate_waiting() & answered[0] != expected(0) & answered[1] = expected(1);
cover "reads run ahead of the pass of an earlier job"
  rq_n > 0 & rq[0].j > xj & xj < NJ;
cover "read buffer full"
  rq_n + rb_n = RBUF & rq_n > 0;
cover "writes of two jobs in flight"
  wq_n = 2 & wq[0].j != wq[1].j;
cover "a read of a word another job wrote"
  cfg_n = NJ & exists i : 0..RBUF-1 do i < rb_n & rb[i].v != 0 & rb[i].v != rb[i].j + 1 end;
