-- ============================================================================
-- cq_pipeline.m : completion engine CQ pipeline, cycle by cycle
-- ============================================================================
-- One CQ of three entries (two usable) and its wait list. Every operation on
-- the CQ passes one pipeline: stage A reads head, tail, phase and the wait
-- list with same-CQ forwarding from stage B, and stage B commits. Operations
-- are new CQEs from the tracker, head updates from doorbells and releases of
-- parked CQEs. One rule is one clock cycle.

const
  QSIZE    : 3;        -- entries; full when tail + 1 = head
  MAX_WAIT : 3;        -- parked CQEs the wait list can hold in the model
  MAX_SEQ  : 7;        -- CQE sequence numbers, for the order check

type
  ptr_t  : 0..QSIZE-1;
  seq_t  : 0..MAX_SEQ;
  wcnt_t : 0..MAX_WAIT;

  op_e : enum { OP_NONE, OP_CPL, OP_HEAD, OP_REL };

  stage_rec : record
    op    : op_e;
    head  : ptr_t;     -- new head of a head update
    seq   : seq_t;     -- sequence number of a new CQE
    post  : boolean;   -- decision from stage A: write the CQE now
  end;

var
  head      : ptr_t;
  tail      : ptr_t;
  phase     : boolean;
  wait_q    : array [0..MAX_WAIT-1] of seq_t;
  wait_n    : wcnt_t;
  rel_arm   : boolean;           -- a head update asked for releases
  st_a      : stage_rec;
  st_b      : stage_rec;
  next_seq  : seq_t;             -- next CQE the tracker hands over
  next_post : seq_t;             -- CQE the host expects next
  host_head : ptr_t;             -- entries the host has consumed
  db_pend   : boolean;           -- head doorbell waiting to enter
  db_head   : ptr_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function full(h : ptr_t; t : ptr_t) : boolean;
begin
  return (t + 1) % QSIZE = h;
end;

procedure clear_stage(var s : stage_rec);
begin
  s.op := OP_NONE;
  undefine s.head;
  undefine s.seq;
  undefine s.post;
end;

-- Stage A decision, made on the state as stage B leaves it
procedure decide(var s : stage_rec);
begin
  switch s.op
    case OP_CPL:
      -- a new CQE behind parked ones parks too, so order is kept
      s.post := !full(head, tail) & wait_n = 0;
    case OP_REL:
      s.post := !full(head, tail) & wait_n > 0;
      if s.post then
        s.seq := wait_q[0];
      end;
    else
      undefine s.post;
  end;
end;

procedure post_cqe(q : seq_t);
begin
  assert !full(head, tail) "CQE written into a full CQ";
  assert q = next_post "CQE out of order";
  next_post := (next_post + 1) % (MAX_SEQ + 1);
  tail := (tail + 1) % QSIZE;
  if tail = 0 then
    phase := !phase;
  end;
end;

procedure pop_wait();
begin
  for i : 0..MAX_WAIT-2 do
    if i + 1 < wait_n then
      wait_q[i] := wait_q[i + 1];
    else
      undefine wait_q[i];
    end;
  end;
  undefine wait_q[MAX_WAIT-1];
  wait_n := wait_n - 1;
end;

-- Stage B commit
procedure commit(s : stage_rec);
begin
  switch s.op
    case OP_CPL:
      if s.post then
        post_cqe(s.seq);
      else
        assert wait_n < MAX_WAIT "wait list overflow in the model";
        wait_q[wait_n] := s.seq;
        wait_n := wait_n + 1;
      end;
    case OP_HEAD:
      head := s.head;
      if wait_n > 0 then
        rel_arm := true;
      end;
    case OP_REL:
      if s.post then
        pop_wait();
        post_cqe(s.seq);
      end;
    else
  end;
end;

-- Entries the host may still read
function posted() : 0..QSIZE;
begin
  return (tail + QSIZE - host_head) % QSIZE;
end;

-- ============================================================================
-- Host
-- ============================================================================

rule "host consumes an entry"
  posted() > 0
==>
  host_head := (host_head + 1) % QSIZE;
end;

rule "host rings the CQ head doorbell"
  !db_pend & host_head != head
==>
  db_pend := true;
  db_head := host_head;
end;

-- ============================================================================
-- Clock
-- ============================================================================

ruleset pick : op_e do
  rule "clock"
    -- the input that enters stage A this cycle
    (pick = OP_NONE)
    | (pick = OP_HEAD & db_pend)
    | (pick = OP_REL & rel_arm & wait_n > 0 & st_a.op != OP_REL & st_b.op != OP_REL)
    | (pick = OP_CPL & wait_n < MAX_WAIT - 1 & next_seq != (next_post + MAX_WAIT) % (MAX_SEQ + 1))
  ==>
  var s : stage_rec;
  begin
    -- stage B commits
    commit(st_b);

    -- stage A moves to B, deciding on the forwarded state
    s := st_a;
    decide(s);
    st_b := s;
    if s.op = OP_REL then
      rel_arm := s.post;
    end;

    -- a new operation enters A
    clear_stage(st_a);
    switch pick
      case OP_HEAD:
        st_a.op := OP_HEAD;
        st_a.head := db_head;
        db_pend := false;
        undefine db_head;
      case OP_REL:
        st_a.op := OP_REL;
      case OP_CPL:
        st_a.op := OP_CPL;
        st_a.seq := next_seq;
        next_seq := (next_seq + 1) % (MAX_SEQ + 1);
      else
    end;
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no CQE stays parked with space in its CQ once the pipeline drains"
  (st_a.op = OP_NONE & st_b.op = OP_NONE & !db_pend & !rel_arm)
    -> (wait_n = 0 | full(head, tail));

invariant "the host never sees more entries than were posted"
  posted() <= QSIZE - 1;

liveness "every parked CQE is posted"
  wait_n = 0;

-- ============================================================================
-- Start
-- ============================================================================

startstate
begin
  head := 0;
  tail := 0;
  phase := true;
  for i : 0..MAX_WAIT-1 do
    undefine wait_q[i];
  end;
  wait_n := 0;
  rel_arm := false;
  clear_stage(st_a);
  clear_stage(st_b);
  next_seq := 0;
  next_post := 0;
  host_head := 0;
  db_pend := false;
  undefine db_head;
end;
