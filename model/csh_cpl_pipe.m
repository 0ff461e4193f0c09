-- ============================================================================
-- csh_cpl_pipe.m
-- Completion scheduler and claim pipeline model
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NUM_SQ   : 3;
  NUM_CQ   : 2;
  CQ_SIZE  : 2;
  NUM_REC  : 4;
  CQ_RECS  : 2;

  -- rule choices that mean "nothing this cycle"
  NO_CQ    : NUM_CQ;
  NO_SQ    : NUM_SQ;
  NO_REC   : NUM_REC;

type
  sq_t      : 0..NUM_SQ-1;
  cq_t      : 0..NUM_CQ-1;
  cq_ptr_t  : 0..CQ_SIZE-1;
  rec_t     : 0..NUM_REC-1;
  rec_opt_t : 0..NUM_REC;
  sq_opt_t  : 0..NUM_SQ;
  cq_opt_t  : 0..NUM_CQ;

  rec_st_t  : enum { REC_FREE, REC_LISTED };

  -- S1 to S2 and S2 to S3 pipeline registers
  stage_t : record
    valid : boolean;
    cq    : cq_t;
    sq    : sq_t;
    rec   : rec_t;
    next  : rec_opt_t;
    tail  : cq_ptr_t;
    phase : boolean;
    head  : cq_ptr_t;
  end;

  cq_slot_t : record
    live  : boolean;
    phase : boolean;
    rec   : rec_t;
    sq    : sq_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- completion record RAM and per-SQ pending lists
  rec_state   : array [rec_t] of rec_st_t;
  rec_sq      : array [rec_t] of sq_t;
  rec_next    : array [rec_t] of rec_opt_t;
  list_valid  : array [sq_t] of boolean;
  list_head   : array [sq_t] of rec_t;
  list_tail   : array [sq_t] of rec_t;

  -- per-CQ tables
  cq_tail     : array [cq_t] of cq_ptr_t;
  cq_phase    : array [cq_t] of boolean;
  cq_busy     : array [cq_t] of boolean;
  cq_recheck  : array [cq_t] of boolean;
  cq_parked   : array [cq_t] of boolean;
  head_db     : array [cq_t] of cq_ptr_t;

  -- claim pipeline
  s2          : stage_t;
  s3          : stage_t;

  -- host
  cq_mem      : array [cq_t] of array [cq_ptr_t] of cq_slot_t;
  host_head   : array [cq_t] of cq_ptr_t;
  host_phase  : array [cq_t] of boolean;
  host_rung   : array [cq_t] of cq_ptr_t;
  host_frozen : array [cq_t] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function cq_of(s : sq_t) : cq_t;
begin
  if s = NUM_SQ - 1 then return 1; else return 0; endif;
end;

function cq_next(p : cq_ptr_t) : cq_ptr_t;
begin
  return (p + 1) % CQ_SIZE;
end;

function eligible(s : sq_t) : boolean;
begin
  return list_valid[s] & !cq_busy[cq_of(s)] & !cq_parked[cq_of(s)];
end;

function any_eligible() : boolean;
begin
  for s : sq_t do
    if eligible(s) then return true; endif;
  endfor;
  return false;
end;

function free_rec() : rec_opt_t;
begin
  for r : rec_t do
    if rec_state[r] = REC_FREE then return r; endif;
  endfor;
  return NO_REC;
end;

function cq_recs(q : cq_t) : 0..NUM_REC;
var
  n : 0..NUM_REC;
begin
  n := 0;
  for r : rec_t do
    if rec_state[r] = REC_LISTED then
      if cq_of(rec_sq[r]) = q then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- The pick reads the head record's link at S1 and the pop uses it at S3,
-- so an append to a list in the pipeline would be lost. Appends stall.
function list_in_pipe(s : sq_t; pick : sq_opt_t) : boolean;
begin
  return pick = s | (s2.valid & s2.sq = s) | (s3.valid & s3.sq = s);
end;

-- walk the list and compare with the records held for the SQ
function list_matches(s : sq_t) : boolean;
var
  held : 0..NUM_REC;
  seen : 0..NUM_REC;
  r    : rec_opt_t;
  done : boolean;
begin
  held := 0;
  for x : rec_t do
    if rec_state[x] = REC_LISTED then
      if rec_sq[x] = s then held := held + 1; endif;
    endif;
  endfor;
  if !list_valid[s] then return held = 0; endif;

  seen := 0;
  r    := list_head[s];
  done := false;
  for i : rec_t do
    if !done then
      if r = NO_REC then return false; endif;
      if rec_state[r] != REC_LISTED then return false; endif;
      if rec_sq[r] != s then return false; endif;
      seen := seen + 1;
      if r = list_tail[s] then
        done := true;
      else
        r := rec_next[r];
      endif;
    endif;
  endfor;
  return done & seen = held;
end;

procedure clear_stage(var st : stage_t);
begin
  undefine st;
  st.valid := false;
end;

-- ============================================================================
-- Reset
-- ============================================================================

startstate "reset"
begin
  for r : rec_t do
    rec_state[r] := REC_FREE;
    undefine rec_sq[r];
    undefine rec_next[r];
  endfor;
  for s : sq_t do
    list_valid[s] := false;
    undefine list_head[s];
    undefine list_tail[s];
  endfor;
  for q : cq_t do
    cq_tail[q]     := 0;
    cq_phase[q]    := true;
    cq_busy[q]     := false;
    cq_recheck[q]  := false;
    cq_parked[q]   := false;
    head_db[q]     := 0;
    host_head[q]   := 0;
    host_phase[q]  := true;
    host_rung[q]   := 0;
    host_frozen[q] := false;
    for i : cq_ptr_t do
      undefine cq_mem[q][i];
      cq_mem[q][i].live  := false;
      cq_mem[q][i].phase := false;
    endfor;
  endfor;
  clear_stage(s2);
  clear_stage(s3);
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

-- Each firing is one clock edge. Every next value is computed from the
-- values held at the start of the cycle, as the RTL registers would be.
ruleset db : cq_opt_t; pick : sq_opt_t; arrive : sq_opt_t do
  rule "clock"
    (db = NO_CQ | (!host_frozen[db] & host_rung[db] != host_head[db]))
    & (pick = NO_SQ ? !any_eligible() : eligible(pick))
    & (arrive = NO_SQ | (free_rec() != NO_REC & cq_recs(cq_of(arrive)) < CQ_RECS
                         & !list_in_pipe(arrive, pick)))
  ==>
  var
    busy_q    : array [cq_t] of boolean;
    recheck_q : array [cq_t] of boolean;
    parked_q  : array [cq_t] of boolean;
    tail_q    : array [cq_t] of cq_ptr_t;
    phase_q   : array [cq_t] of boolean;
    db_old    : array [cq_t] of cq_ptr_t;
    n2        : stage_t;
    n3        : stage_t;
    q         : cq_t;
    full      : boolean;
    r         : rec_t;
    popped    : boolean;
    pop_sq    : sq_t;
    pop_next  : rec_opt_t;
  begin
    busy_q    := cq_busy;
    recheck_q := cq_recheck;
    parked_q  := cq_parked;
    tail_q    := cq_tail;
    phase_q   := cq_phase;
    db_old    := head_db;
    clear_stage(n2);
    clear_stage(n3);
    popped := false;

    -- S3 claim
    if s3.valid then
      q := s3.cq;
      if cq_mem[q][s3.tail].live then
        error "CQ slot claimed while the host still owns it";
      endif;
      if rec_state[s3.rec] != REC_LISTED then
        error "record posted twice";
      endif;
      if rec_sq[s3.rec] != s3.sq | cq_of(s3.sq) != q then
        error "record posted to the wrong CQ";
      endif;
      cq_mem[q][s3.tail].live  := true;
      cq_mem[q][s3.tail].phase := s3.phase;
      cq_mem[q][s3.tail].rec   := s3.rec;
      cq_mem[q][s3.tail].sq    := s3.sq;
      cq_tail[q] := cq_next(s3.tail);
      if s3.tail = CQ_SIZE - 1 then
        cq_phase[q] := !s3.phase;
      endif;
      cq_busy[q] := false;

      popped   := true;
      pop_sq   := s3.sq;
      pop_next := s3.next;
      assert list_valid[pop_sq] & list_head[pop_sq] = s3.rec
        "claimed record is not at its list head";
    endif;

    -- S2 full check
    if s2.valid then
      q    := s2.cq;
      full := cq_next(s2.tail) = s2.head;
      if !full then
        n3 := s2;
      elsif recheck_q[q] | db = q then
        cq_busy[q] := false;
      else
        cq_busy[q]   := false;
        cq_parked[q] := true;
      endif;
    endif;

    -- S1 pick and reads
    if pick != NO_SQ then
      q := cq_of(pick);
      r := list_head[pick];
      n2.valid := true;
      n2.cq    := q;
      n2.sq    := pick;
      n2.rec   := r;
      n2.next  := rec_next[r];
      n2.tail  := tail_q[q];
      n2.phase := phase_q[q];
      n2.head  := db_old[q];
      cq_busy[q]    := true;
      cq_recheck[q] := false;
    endif;

    -- head doorbell write and event
    -- The pointer RAM returns the old value when S1 reads it in the write
    -- cycle, so an event in the pick cycle must also set recheck.
    if db != NO_CQ then
      head_db[db]   := host_head[db];
      host_rung[db] := host_head[db];
      if busy_q[db] | (pick != NO_SQ & cq_of(pick) = db) then
        cq_recheck[db] := true;
      elsif parked_q[db] then
        cq_parked[db] := false;
      endif;
    endif;

    -- list pop and record free, then tracker append
    if popped then
      rec_state[s3.rec] := REC_FREE;
      undefine rec_sq[s3.rec];
      undefine rec_next[s3.rec];
      if list_head[pop_sq] = list_tail[pop_sq] then
        list_valid[pop_sq] := false;
        undefine list_head[pop_sq];
        undefine list_tail[pop_sq];
      else
        if pop_next = NO_REC then
          error "list link lost by the claim pipeline";
        endif;
        list_head[pop_sq] := pop_next;
      endif;
    endif;

    if arrive != NO_SQ then
      r := free_rec();
      rec_state[r] := REC_LISTED;
      rec_sq[r]    := arrive;
      rec_next[r]  := NO_REC;
      if list_valid[arrive] then
        rec_next[list_tail[arrive]] := r;
      else
        list_valid[arrive] := true;
        list_head[arrive]  := r;
      endif;
      list_tail[arrive] := r;
    endif;

    s2 := n2;
    s3 := n3;
  end;
end;

-- ============================================================================
-- Host
-- ============================================================================

ruleset q : cq_t do
  rule "host reaps CQ entry"
    !host_frozen[q] & cq_mem[q][host_head[q]].phase = host_phase[q]
  ==>
  begin
    assert cq_mem[q][host_head[q]].live "host reads a stale CQ entry as new";
    assert cq_of(cq_mem[q][host_head[q]].sq) = q "CQ entry of a foreign SQ";
    cq_mem[q][host_head[q]].live := false;
    undefine cq_mem[q][host_head[q]].rec;
    undefine cq_mem[q][host_head[q]].sq;
    if host_head[q] = CQ_SIZE - 1 then
      host_phase[q] := !host_phase[q];
    endif;
    host_head[q] := cq_next(host_head[q]);
  end;

  -- The host stops reaping this CQ for good, to show the other CQ
  -- still drains.
  rule "host abandons CQ"
    !host_frozen[0] & !host_frozen[1]
  ==>
  begin
    host_frozen[q] := true;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "parked CQ is full at the head doorbell value"
  forall q : cq_t do
    !cq_parked[q] | cq_next(cq_tail[q]) = head_db[q]
  end;

invariant "busy and parked are exclusive"
  forall q : cq_t do
    !(cq_parked[q] & cq_busy[q])
  end;

invariant "every held record is on its own SQ list"
  forall s : sq_t do
    list_matches(s)
  end;

liveness "CQ0 records all post while the host reaps"
  host_frozen[0] | (cq_recs(0) = 0 & !cq_busy[0]);

liveness "CQ1 records all post while the host reaps"
  host_frozen[1] | (cq_recs(1) = 0 & !cq_busy[1]);
