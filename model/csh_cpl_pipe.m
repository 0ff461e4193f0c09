-- ============================================================================
-- csh_cpl_pipe.m
-- Completion row pipeline model
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NUM_SQ   : 3;
  NUM_CQ   : 2;
  CQ_SIZE  : 2;
  SQ_SIZE  : 2;
  NUM_REC  : 3;
  CQ_RECS  : 2;

  -- rule choices that mean "nothing this cycle"
  NO_CQ    : NUM_CQ;
  NO_SQ    : NUM_SQ;
  NO_REC   : NUM_REC;

type
  sq_t      : 0..NUM_SQ-1;
  cq_t      : 0..NUM_CQ-1;
  cq_ptr_t  : 0..CQ_SIZE-1;
  sq_ptr_t  : 0..SQ_SIZE-1;
  rec_t     : 0..NUM_REC-1;
  rec_opt_t : 0..NUM_REC;
  sq_opt_t  : 0..NUM_SQ;
  cq_opt_t  : 0..NUM_CQ;

  rec_st_t  : enum { REC_FREE, REC_LISTED };
  op_t      : enum { OP_LINK, OP_POST, OP_DB };

  -- S1 and S2 stage registers
  stage_t : record
    valid : boolean;
    op    : op_t;
    sq    : sq_t;
    cq    : cq_t;
    rec   : rec_t;
    next  : rec_opt_t;
    tail  : cq_ptr_t;
    phase : boolean;
    head  : cq_ptr_t;
    sqhd  : sq_ptr_t;
    value : cq_ptr_t;
  end;

  cq_slot_t : record
    live  : boolean;
    phase : boolean;
    sq    : sq_t;
    slot  : sq_ptr_t;
    sqhd  : sq_ptr_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- record RAM, link RAM and per-SQ pending lists
  rec_state   : array [rec_t] of rec_st_t;
  rec_sq      : array [rec_t] of sq_t;
  rec_slot    : array [rec_t] of sq_ptr_t;
  rec_next    : array [rec_t] of rec_opt_t;
  list_valid  : array [sq_t] of boolean;
  list_head   : array [sq_t] of rec_t;
  list_tail   : array [sq_t] of rec_t;

  -- SQ rows and flags
  sq_copy     : array [sq_t] of sq_ptr_t;
  sq_busy     : array [sq_t] of boolean;
  sq_wait     : array [sq_t] of boolean;

  -- CQ rows and flags
  cq_tail     : array [cq_t] of cq_ptr_t;
  cq_phase    : array [cq_t] of boolean;
  cq_head     : array [cq_t] of cq_ptr_t;
  cq_busy     : array [cq_t] of boolean;
  cq_parked   : array [cq_t] of boolean;

  -- row pipeline
  s1          : stage_t;
  s2          : stage_t;

  -- fetch side
  fetch_ptr   : array [sq_t] of sq_ptr_t;

  -- host
  cq_mem      : array [cq_t] of array [cq_ptr_t] of cq_slot_t;
  host_head   : array [cq_t] of cq_ptr_t;
  host_phase  : array [cq_t] of boolean;
  host_rung   : array [cq_t] of cq_ptr_t;
  host_sqhd   : array [sq_t] of sq_ptr_t;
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

function sq_dist(a : sq_ptr_t; b : sq_ptr_t) : 0..SQ_SIZE-1;
begin
  return (b + SQ_SIZE - a) % SQ_SIZE;
end;

function cq_dist(a : cq_ptr_t; b : cq_ptr_t) : 0..CQ_SIZE-1;
begin
  return (b + CQ_SIZE - a) % CQ_SIZE;
end;

function post_in_s1() : boolean;
begin
  return s1.valid & s1.op = OP_POST;
end;

function eligible(s : sq_t) : boolean;
begin
  return list_valid[s] & !sq_busy[s] & !sq_wait[s];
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

-- The host submits only while its view of the SQ is not full, so a fetch
-- finds an entry only below that bound.
function sq_room(s : sq_t) : boolean;
begin
  return sq_dist(host_sqhd[s], fetch_ptr[s]) < SQ_SIZE - 1;
end;

-- Walk the list and compare with the records held for the SQ
function list_matches(s : sq_t) : boolean;
var
  held : 0..NUM_REC;
  seen : 0..NUM_REC;
  r    : rec_opt_t;
  done : boolean;
begin
  -- a record that arrived this cycle is linked in S1
  held := 0;
  for x : rec_t do
    if rec_state[x] = REC_LISTED then
      if rec_sq[x] = s & !(s1.valid & s1.op = OP_LINK & s1.rec = x) then
        held := held + 1;
      endif;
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
    undefine rec_slot[r];
    undefine rec_next[r];
  endfor;
  for s : sq_t do
    list_valid[s] := false;
    undefine list_head[s];
    undefine list_tail[s];
    sq_copy[s]    := 0;
    sq_busy[s]    := false;
    sq_wait[s]    := false;
    fetch_ptr[s]  := 0;
    host_sqhd[s]  := 0;
  endfor;
  for q : cq_t do
    cq_tail[q]     := 0;
    cq_phase[q]    := true;
    cq_head[q]     := 0;
    cq_busy[q]     := false;
    cq_parked[q]   := false;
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
  clear_stage(s1);
  clear_stage(s2);
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

-- Each firing is one clock edge, and at most one operation issues. Every next
-- value is computed from the values held at the start of the cycle. A waiting
-- doorbell keeps posts from issuing, as in the RTL.
ruleset db : cq_opt_t; pick : sq_opt_t; arrive : sq_opt_t do
  rule "clock"
    (db = NO_CQ | (!host_frozen[db] & host_rung[db] != host_head[db]
                   & !cq_busy[db] & !post_in_s1()))
    & (pick = NO_SQ | (db = NO_CQ & eligible(pick)))
    & (arrive = NO_SQ | (db = NO_CQ & pick = NO_SQ & free_rec() != NO_REC
                         & cq_recs(cq_of(arrive)) < CQ_RECS & sq_room(arrive)
                         & !sq_busy[arrive] & !post_in_s1()))
    -- the clock only idles when nothing can issue
    & (db != NO_CQ | pick != NO_SQ | arrive != NO_SQ | !any_eligible())
  ==>
  var
    n1      : stage_t;
    n2      : stage_t;
    q       : cq_t;
    r       : rec_t;
    wake    : boolean;
    full    : boolean;
    used    : 0..CQ_SIZE-1;
  begin
    clear_stage(n1);
    clear_stage(n2);
    wake := false;

    -- S2 writes
    if s2.valid then
      switch s2.op
      case OP_LINK:
        sq_busy[s2.sq] := false;

      case OP_DB:
        q := s2.cq;
        used := cq_dist(s2.head, s2.tail);
        -- the model host rings only heads it has reaped to
        if cq_dist(s2.head, s2.value) <= used then
          cq_head[q]   := s2.value;
          cq_parked[q] := false;
        else
          error "head doorbell of the host refused";
        endif;
        cq_busy[q] := false;
        wake := true;

      case OP_POST:
        q    := s2.cq;
        full := cq_next(s2.tail) = s2.head;
        sq_busy[s2.sq] := false;
        cq_busy[q]     := false;
        if full then
          cq_parked[q]  := true;
          sq_wait[s2.sq] := true;
        else
          if cq_mem[q][s2.tail].live then
            error "CQ slot claimed while the host still owns it";
          endif;
          if rec_state[s2.rec] != REC_LISTED | rec_sq[s2.rec] != s2.sq then
            error "record posted twice or to the wrong SQ";
          endif;
          if s2.sqhd = rec_slot[s2.rec]
             | sq_dist((rec_slot[s2.rec] + 1) % SQ_SIZE, s2.sqhd)
               > sq_dist((rec_slot[s2.rec] + 1) % SQ_SIZE, fetch_ptr[s2.sq]) then
            error "CQ entry reports an SQ head that is not past its own slot";
          endif;
          cq_mem[q][s2.tail].live  := true;
          cq_mem[q][s2.tail].phase := s2.phase;
          cq_mem[q][s2.tail].sq    := s2.sq;
          cq_mem[q][s2.tail].slot  := rec_slot[s2.rec];
          cq_mem[q][s2.tail].sqhd  := s2.sqhd;
          cq_tail[q] := cq_next(s2.tail);
          if s2.tail = CQ_SIZE - 1 then
            cq_phase[q] := !s2.phase;
          endif;
          wake := true;

          assert list_valid[s2.sq] & list_head[s2.sq] = s2.rec
            "claimed record is not at its list head";
          rec_state[s2.rec] := REC_FREE;
          undefine rec_sq[s2.rec];
          undefine rec_slot[s2.rec];
          undefine rec_next[s2.rec];
          if list_tail[s2.sq] = s2.rec then
            list_valid[s2.sq] := false;
            undefine list_head[s2.sq];
            undefine list_tail[s2.sq];
          else
            if s2.next = NO_REC then
              error "list link lost by the row pipeline";
            endif;
            list_head[s2.sq] := s2.next;
          endif;
        endif;
      endswitch;
    endif;

    -- S1 reads and claims
    if s1.valid then
      switch s1.op
      case OP_POST:
        q := cq_of(s1.sq);
        if cq_busy[q] | cq_parked[q] then
          sq_busy[s1.sq] := false;
          sq_wait[s1.sq] := true;
        else
          n2 := s1;
          n2.cq    := q;
          n2.rec   := list_head[s1.sq];
          n2.next  := rec_next[list_head[s1.sq]];
          n2.tail  := cq_tail[q];
          n2.phase := cq_phase[q];
          n2.head  := cq_head[q];
          n2.sqhd  := sq_copy[s1.sq];
          cq_busy[q] := true;
        endif;

      case OP_DB:
        n2 := s1;
        n2.tail  := cq_tail[s1.cq];
        n2.phase := cq_phase[s1.cq];
        n2.head  := cq_head[s1.cq];

      case OP_LINK:
        -- the list link and the head copy are written here; the model folds
        -- the RTL row write at S2 into this step, which the busy bit allows
        r := s1.rec;
        if list_valid[s1.sq] then
          rec_next[list_tail[s1.sq]] := r;
        else
          list_head[s1.sq] := r;
        endif;
        list_tail[s1.sq]  := r;
        list_valid[s1.sq] := true;
        n2 := s1;
      endswitch;
    endif;

    -- issue
    if db != NO_CQ then
      n1.valid := true;
      n1.op    := OP_DB;
      n1.cq    := db;
      n1.value := host_head[db];
      cq_busy[db] := true;
      host_rung[db] := host_head[db];
    endif;

    if pick != NO_SQ then
      n1.valid := true;
      n1.op    := OP_POST;
      n1.sq    := pick;
      sq_busy[pick] := true;
    endif;

    if arrive != NO_SQ then
      r := free_rec();
      rec_state[r] := REC_LISTED;
      rec_sq[r]    := arrive;
      rec_slot[r]  := fetch_ptr[arrive];
      rec_next[r]  := NO_REC;
      -- records of one SQ arrive in fetch order here, so each is newer
      sq_copy[arrive]   := (fetch_ptr[arrive] + 1) % SQ_SIZE;
      fetch_ptr[arrive] := (fetch_ptr[arrive] + 1) % SQ_SIZE;
      n1.valid := true;
      n1.op    := OP_LINK;
      n1.sq    := arrive;
      n1.rec   := r;
      sq_busy[arrive] := true;
    endif;

    -- a wake clears every wait bit and wins over a wait set this cycle
    if wake then
      for s : sq_t do
        sq_wait[s] := false;
      endfor;
    endif;

    s1 := n1;
    s2 := n2;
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
    host_sqhd[cq_mem[q][host_head[q]].sq] := cq_mem[q][host_head[q]].sqhd;
    cq_mem[q][host_head[q]].live := false;
    undefine cq_mem[q][host_head[q]].sq;
    undefine cq_mem[q][host_head[q]].slot;
    undefine cq_mem[q][host_head[q]].sqhd;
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
    !cq_parked[q] | cq_next(cq_tail[q]) = cq_head[q]
  end;

invariant "CQ head never passes the tail"
  forall q : cq_t do
    cq_dist(cq_head[q], host_head[q]) <= cq_dist(cq_head[q], cq_tail[q])
  end;

invariant "every held record is on its own SQ list"
  forall s : sq_t do
    list_matches(s)
  end;

liveness "CQ0 records all post while the host reaps"
  host_frozen[0] | (cq_recs(0) = 0 & !cq_busy[0]);

liveness "CQ1 records all post while the host reaps"
  host_frozen[1] | (cq_recs(1) = 0 & !cq_busy[1]);

liveness "SQ0 has room again while its CQ is reaped"
  host_frozen[0] | sq_room(0);
