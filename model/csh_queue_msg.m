-- ============================================================================
-- csh_queue_msg.m
-- NVMe queue message protocol model
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  SQ_SIZE     : 3;
  CQ_SIZE     : 2;
  NUM_CIDS    : 2;
  NUM_CTX     : 2;
  STAGE_SIZE  : 2;
  WRITE_DEPTH : 4;
  DB_DEPTH    : 2;

type
  sq_ptr_t    : 0..SQ_SIZE-1;
  sq_count_t  : 0..SQ_SIZE;
  cq_ptr_t    : 0..CQ_SIZE-1;
  cid_t       : 0..NUM_CIDS-1;
  ctx_t       : 0..NUM_CTX-1;
  stage_t     : 0..STAGE_SIZE-1;
  stage_cnt_t : 0..STAGE_SIZE;
  write_cnt_t : 0..WRITE_DEPTH;
  db_cnt_t    : 0..DB_DEPTH;
  ctx_cnt_t   : 0..NUM_CTX;

  write_kind_t : enum { W_DATA, W_CQE, W_MSIX, W_ADMIN_CQE };
  db_kind_t    : enum { DB_SQ_TAIL, DB_CQ_HEAD };
  host_cmd_t   : enum { H_FREE, H_OUT };
  done_kind_t  : enum { DONE_NONE, DONE_POSTED, DONE_IMPLICIT };
  sq_state_t   : enum { SQ_LIVE, SQ_DELETING, SQ_GONE };
  stage_st_t   : enum { STG_FREE, STG_WAIT, STG_LANDED };
  ctx_st_t     : enum { CTX_FREE, CTX_ACTIVE, CTX_LISTED };

  -- posted host write, one AXI write ID
  write_t : record
    kind  : write_kind_t;
    cid   : cid_t;
    slot  : cq_ptr_t;
    sqhd  : sq_ptr_t;
    phase : boolean;
  end;

  doorbell_t : record
    kind  : db_kind_t;
    value : sq_ptr_t;
  end;

  sq_entry_t : record
    valid : boolean;
    cid   : cid_t;
  end;

  cq_entry_t : record
    phase : boolean;
    cid   : cid_t;
    sqhd  : sq_ptr_t;
  end;

  fetch_read_t : record
    valid   : boolean;
    sq_slot : sq_ptr_t;
    first   : stage_t;
    count   : 1..STAGE_SIZE;
  end;

  stage_entry_t : record
    state : stage_st_t;
    cid   : cid_t;
  end;

  context_t : record
    state   : ctx_st_t;
    cid     : cid_t;
    data    : boolean;
    aborted : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- host driver
  host_cmd       : array [cid_t] of host_cmd_t;
  host_sq_tail   : sq_ptr_t;
  host_sq_rung   : sq_ptr_t;
  host_sq_head   : sq_ptr_t;
  host_cq_head   : cq_ptr_t;
  host_cq_rung   : cq_ptr_t;
  host_phase     : boolean;
  host_deleted   : boolean;
  host_hold      : boolean;

  -- host memory
  sq_mem         : array [sq_ptr_t] of sq_entry_t;
  cq_mem         : array [cq_ptr_t] of cq_entry_t;
  data_arrived   : array [cid_t] of boolean;

  -- channels
  write_fifo     : array [0..WRITE_DEPTH-1] of write_t;
  write_count    : write_cnt_t;
  db_fifo        : array [0..DB_DEPTH-1] of doorbell_t;
  db_count       : db_cnt_t;
  fetch_reads    : array [stage_t] of fetch_read_t;

  -- controller
  sq_state       : sq_state_t;
  sq_tail_db     : sq_ptr_t;
  sq_fetch       : sq_ptr_t;
  sq_head        : sq_ptr_t;
  sq_inflight    : sq_count_t;
  stage          : array [stage_t] of stage_entry_t;
  stage_head     : stage_t;
  stage_tail     : stage_t;
  stage_used     : stage_cnt_t;
  ctx            : array [ctx_t] of context_t;
  pend_list      : array [ctx_t] of ctx_t;
  pend_count     : ctx_cnt_t;
  cq_tail        : cq_ptr_t;
  cq_phase       : boolean;
  cq_head_db     : cq_ptr_t;
  irq_req        : boolean;
  irq_slot       : cq_ptr_t;
  irq_phase      : boolean;

  -- checker ghosts
  ghost_fetched  : array [cid_t] of boolean;
  ghost_done     : array [cid_t] of done_kind_t;
  ghost_cq_live  : array [cq_ptr_t] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function sq_next(p : sq_ptr_t) : sq_ptr_t;
begin
  return (p + 1) % SQ_SIZE;
end;

function sq_dist(from : sq_ptr_t; upto : sq_ptr_t) : sq_count_t;
begin
  return (upto + SQ_SIZE - from) % SQ_SIZE;
end;

function cq_next(p : cq_ptr_t) : cq_ptr_t;
begin
  return (p + 1) % CQ_SIZE;
end;

function cq_dist(from : cq_ptr_t; upto : cq_ptr_t) : cq_ptr_t;
begin
  return (upto + CQ_SIZE - from) % CQ_SIZE;
end;

procedure write_push(kind : write_kind_t);
begin
  assert write_count < WRITE_DEPTH "write queue overflow";
  write_fifo[write_count].kind := kind;
  write_count := write_count + 1;
end;

procedure write_pop();
begin
  for i : 0..WRITE_DEPTH-2 do
    if i + 1 < write_count then
      write_fifo[i] := write_fifo[i + 1];
    endif;
  endfor;
  write_count := write_count - 1;
  undefine write_fifo[write_count];
end;

procedure db_push(kind : db_kind_t; value : sq_ptr_t);
begin
  db_fifo[db_count].kind  := kind;
  db_fifo[db_count].value := value;
  db_count := db_count + 1;
end;

procedure db_pop();
begin
  for i : 0..DB_DEPTH-2 do
    if i + 1 < db_count then
      db_fifo[i] := db_fifo[i + 1];
    endif;
  endfor;
  db_count := db_count - 1;
  undefine db_fifo[db_count];
end;

procedure ctx_free(k : ctx_t);
begin
  undefine ctx[k];
  ctx[k].state := CTX_FREE;
  assert sq_inflight > 0 "in-flight count underflow";
  sq_inflight := sq_inflight - 1;
end;

procedure host_release_cid(c : cid_t);
begin
  host_cmd[c]      := H_FREE;
  data_arrived[c]  := false;
  ghost_fetched[c] := false;
  ghost_done[c]    := DONE_NONE;
end;

-- a fetched command with no completion yet, anywhere in the controller
function cmd_open(c : cid_t) : boolean;
begin
  return ghost_fetched[c] & ghost_done[c] = DONE_NONE;
end;

function quiescent() : boolean;
begin
  for c : cid_t do
    if host_cmd[c] != H_FREE then return false; endif;
  endfor;
  return write_count = 0 & db_count = 0 & sq_inflight = 0 & !irq_req;
end;

-- ============================================================================
-- Reset
-- ============================================================================

startstate "reset"
begin
  for c : cid_t do
    host_release_cid(c);
  endfor;
  host_sq_tail := 0;
  host_sq_rung := 0;
  host_sq_head := 0;
  host_cq_head := 0;
  host_cq_rung := 0;
  host_phase   := true;
  host_deleted := false;
  host_hold    := false;

  for s : sq_ptr_t do
    undefine sq_mem[s];
    sq_mem[s].valid := false;
  endfor;

  -- host zeroes the CQ before creating it
  for s : cq_ptr_t do
    undefine cq_mem[s];
    cq_mem[s].phase  := false;
    ghost_cq_live[s] := false;
  endfor;

  undefine write_fifo;
  write_count := 0;
  undefine db_fifo;
  db_count := 0;
  for r : stage_t do
    undefine fetch_reads[r];
    fetch_reads[r].valid := false;
  endfor;

  sq_state    := SQ_LIVE;
  sq_tail_db  := 0;
  sq_fetch    := 0;
  sq_head     := 0;
  sq_inflight := 0;
  for r : stage_t do
    undefine stage[r];
    stage[r].state := STG_FREE;
  endfor;
  stage_head := 0;
  stage_tail := 0;
  stage_used := 0;
  for k : ctx_t do
    undefine ctx[k];
    ctx[k].state := CTX_FREE;
  endfor;
  undefine pend_list;
  pend_count := 0;
  cq_tail    := 0;
  cq_phase   := true;
  cq_head_db := 0;
  irq_req    := false;
  undefine irq_slot;
  undefine irq_phase;
end;

-- ============================================================================
-- Host driver
-- ============================================================================

ruleset c : cid_t do
  rule "host writes SQ entry"
    !host_deleted & host_cmd[c] = H_FREE & sq_next(host_sq_tail) != host_sq_head
  ==>
  begin
    assert !sq_mem[host_sq_tail].valid "host reuses an SQ slot it still owns";
    sq_mem[host_sq_tail].valid := true;
    sq_mem[host_sq_tail].cid   := c;
    host_cmd[c]  := H_OUT;
    host_sq_tail := sq_next(host_sq_tail);
  end;
end;

rule "host rings SQ tail doorbell"
  host_sq_rung != host_sq_tail & db_count < DB_DEPTH
==>
begin
  db_push(DB_SQ_TAIL, host_sq_tail);
  host_sq_rung := host_sq_tail;
end;

-- The host reaps by phase only, so a stale entry that carried the current
-- phase would be taken as new. The asserts below catch that case.
rule "host reaps CQ entry"
  cq_mem[host_cq_head].phase = host_phase & !host_hold
==>
var
  c    : cid_t;
  sqhd : sq_ptr_t;
begin
  assert ghost_cq_live[host_cq_head] "host reads a stale CQ entry as new";
  c    := cq_mem[host_cq_head].cid;
  sqhd := cq_mem[host_cq_head].sqhd;
  assert host_cmd[c] = H_OUT "CQ entry for a CID the host has not issued";
  assert ghost_done[c] = DONE_POSTED "CQ entry without a posted completion";
  assert data_arrived[c] "CQ entry seen before its data";

  -- SQ head report, meaningless once the SQ is deleted
  if !host_deleted then
    assert sq_dist(host_sq_head, sqhd) <= sq_dist(host_sq_head, host_sq_tail)
      "reported SQ head passes the host tail";
    while host_sq_head != sqhd do
      undefine sq_mem[host_sq_head];
      sq_mem[host_sq_head].valid := false;
      host_sq_head := sq_next(host_sq_head);
    endwhile;
  endif;

  host_release_cid(c);
  ghost_cq_live[host_cq_head] := false;
  if host_cq_head = CQ_SIZE - 1 then
    host_phase := !host_phase;
  endif;
  host_cq_head := cq_next(host_cq_head);
end;

rule "host rings CQ head doorbell"
  host_cq_rung != host_cq_head & db_count < DB_DEPTH
==>
begin
  db_push(DB_CQ_HEAD, host_cq_head);
  host_cq_rung := host_cq_head;
end;

-- ============================================================================
-- Host memory, posted writes in order
-- ============================================================================

rule "host memory takes posted write"
  write_count > 0
==>
var
  w     : write_t;
  c     : cid_t;
  keep  : boolean;
  probe : cq_ptr_t;
begin
  w := write_fifo[0];
  write_pop();

  switch w.kind
  case W_DATA:
    if host_cmd[w.cid] != H_OUT then
      error "data write for a CID the host has not issued";
    endif;
    data_arrived[w.cid] := true;

  case W_CQE:
    if ghost_cq_live[w.slot] then
      error "CQ entry overwrites one the host has not consumed";
    endif;
    if host_cmd[w.cid] != H_OUT then
      error "CQ entry for a CID the host has not issued";
    endif;
    cq_mem[w.slot].phase := w.phase;
    cq_mem[w.slot].cid   := w.cid;
    cq_mem[w.slot].sqhd  := w.sqhd;
    ghost_cq_live[w.slot] := true;

  case W_MSIX:
    if cq_mem[w.slot].phase != w.phase then
      error "MSI-X arrives before the CQ entry it signals";
    endif;

  case W_ADMIN_CQE:
    -- Delete SQ done: CIDs without a visible CQ entry were completed implicitly
    if sq_state != SQ_GONE | host_deleted then
      error "Delete SQ completion while the SQ is not deleted";
    endif;
    host_deleted := true;
    host_hold    := false;
    for cc : cid_t do
      if host_cmd[cc] = H_OUT then
        keep  := false;
        probe := host_cq_head;
        for i : cq_ptr_t do
          if cq_mem[probe].phase = (host_phase != (probe < host_cq_head)) then
            if cq_mem[probe].cid = cc then keep := true; endif;
          endif;
          probe := cq_next(probe);
        endfor;
        if !keep then
          assert !ghost_fetched[cc] | ghost_done[cc] = DONE_IMPLICIT
            "fetched command left without any completion";
          host_release_cid(cc);
        endif;
      endif;
    endfor;
    for s : sq_ptr_t do
      undefine sq_mem[s];
      sq_mem[s].valid := false;
    endfor;
    host_sq_tail := 0;
    host_sq_rung := 0;
    host_sq_head := 0;
  endswitch;
end;

-- ============================================================================
-- Controller, doorbells
-- ============================================================================

rule "controller takes doorbell"
  db_count > 0
==>
var
  d : doorbell_t;
begin
  d := db_fifo[0];
  db_pop();

  switch d.kind
  case DB_SQ_TAIL:
    -- a doorbell for a deleted SQ is an invalid write, ignored and reported
    if sq_state != SQ_GONE then
      sq_tail_db := d.value;
    endif;

  case DB_CQ_HEAD:
    if d.value >= CQ_SIZE then
      error "CQ head doorbell value out of range";
    endif;
    if cq_dist(cq_head_db, d.value) > cq_dist(cq_head_db, cq_tail) then
      error "CQ head doorbell beyond the posted entries";
    endif;
    cq_head_db := d.value;
  endswitch;
end;

-- ============================================================================
-- Controller, SQ fetch
-- ============================================================================

ruleset n : 1..STAGE_SIZE do
  rule "fetch issues read"
    sq_state = SQ_LIVE
    & n <= sq_dist(sq_fetch, sq_tail_db)
    & n <= SQ_SIZE - sq_fetch
    & n <= STAGE_SIZE - stage_used
  ==>
  var
    r : stage_t;
  begin
    r := stage_tail;
    assert !fetch_reads[r].valid "read tag still busy";
    fetch_reads[r].valid   := true;
    fetch_reads[r].sq_slot := sq_fetch;
    fetch_reads[r].first   := stage_tail;
    fetch_reads[r].count   := n;
    for i : 0..STAGE_SIZE-1 do
      if i < n then
        stage[stage_tail].state := STG_WAIT;
        stage_tail := (stage_tail + 1) % STAGE_SIZE;
      endif;
    endfor;
    stage_used  := stage_used + n;
    sq_inflight := sq_inflight + n;
    for i : 0..STAGE_SIZE-1 do
      if i < n then sq_fetch := sq_next(sq_fetch); endif;
    endfor;
  end;
end;

-- reads return in any order
ruleset r : stage_t do
  rule "fetch read lands"
    fetch_reads[r].valid
  ==>
  var
    slot : sq_ptr_t;
    pos  : stage_t;
    c    : cid_t;
  begin
    slot := fetch_reads[r].sq_slot;
    pos  := fetch_reads[r].first;
    for i : 0..STAGE_SIZE-1 do
      if i < fetch_reads[r].count then
        if !sq_mem[slot].valid then
          error "fetch reads an SQ slot the host has not written";
        endif;
        if stage[pos].state != STG_WAIT then
          error "read lands in a staging slot that was not reserved";
        endif;
        c := sq_mem[slot].cid;
        assert host_cmd[c] = H_OUT & !ghost_fetched[c] "command fetched twice";
        ghost_fetched[c]  := true;
        stage[pos].state := STG_LANDED;
        stage[pos].cid   := c;
        slot := sq_next(slot);
        pos  := (pos + 1) % STAGE_SIZE;
      endif;
    endfor;
    undefine fetch_reads[r];
    fetch_reads[r].valid := false;
  end;
end;

-- ============================================================================
-- Controller, parser and command tracker
-- ============================================================================

rule "parser takes staged entry"
  stage_used > 0 & stage[stage_head].state = STG_LANDED
==>
var
  k     : ctx_t;
  found : boolean;
begin
  found := false;
  for i : ctx_t do
    if !found & ctx[i].state = CTX_FREE then
      k := i;
      found := true;
    endif;
  endfor;
  assert found "allocation waits although a credit was taken";

  ctx[k].state   := CTX_ACTIVE;
  ctx[k].cid     := stage[stage_head].cid;
  ctx[k].data    := false;
  ctx[k].aborted := sq_state != SQ_LIVE;

  undefine stage[stage_head];
  stage[stage_head].state := STG_FREE;
  stage_head := (stage_head + 1) % STAGE_SIZE;
  stage_used := stage_used - 1;
  sq_head    := sq_next(sq_head);
end;

ruleset k : ctx_t do
  rule "data write issued"
    ctx[k].state = CTX_ACTIVE & !ctx[k].data & !ctx[k].aborted
    & write_count < WRITE_DEPTH
  ==>
  begin
    write_push(W_DATA);
    write_fifo[write_count - 1].cid := ctx[k].cid;
    ctx[k].data := true;
  end;

  rule "abort checkpoint marks context"
    sq_state = SQ_DELETING & ctx[k].state = CTX_ACTIVE
    & !ctx[k].data & !ctx[k].aborted
  ==>
  begin
    ctx[k].aborted := true;
  end;

  rule "tracker completes command"
    ctx[k].state = CTX_ACTIVE & (ctx[k].data | ctx[k].aborted)
  ==>
  begin
    if sq_state = SQ_LIVE then
      ctx[k].state := CTX_LISTED;
      pend_list[pend_count] := k;
      pend_count := pend_count + 1;
    else
      assert cmd_open(ctx[k].cid) "implicit completion of a closed command";
      ghost_done[ctx[k].cid] := DONE_IMPLICIT;
      ctx_free(k);
    endif;
  end;
end;

-- ============================================================================
-- Controller, completion engine
-- ============================================================================

procedure pend_pop();
begin
  for i : 0..NUM_CTX-2 do
    if i + 1 < pend_count then
      pend_list[i] := pend_list[i + 1];
    endif;
  endfor;
  pend_count := pend_count - 1;
  undefine pend_list[pend_count];
end;

rule "completion posts CQ entry"
  sq_state = SQ_LIVE & pend_count > 0
  & cq_next(cq_tail) != cq_head_db
  & write_count < WRITE_DEPTH
==>
var
  k : ctx_t;
  c : cid_t;
begin
  k := pend_list[0];
  c := ctx[k].cid;
  assert cmd_open(c) "second completion for one command";
  ghost_done[c] := DONE_POSTED;

  write_push(W_CQE);
  write_fifo[write_count - 1].cid   := c;
  write_fifo[write_count - 1].slot  := cq_tail;
  write_fifo[write_count - 1].sqhd  := sq_head;
  write_fifo[write_count - 1].phase := cq_phase;

  irq_req   := true;
  irq_slot  := cq_tail;
  irq_phase := cq_phase;

  if cq_tail = CQ_SIZE - 1 then
    cq_phase := !cq_phase;
  endif;
  cq_tail := cq_next(cq_tail);

  pend_pop();
  ctx_free(k);
end;

-- records of a deleting SQ never wait for CQ space
rule "completion frees record implicitly"
  sq_state = SQ_DELETING & pend_count > 0
==>
var
  k : ctx_t;
  c : cid_t;
begin
  k := pend_list[0];
  c := ctx[k].cid;
  assert cmd_open(c) "implicit completion of a closed command";
  ghost_done[c] := DONE_IMPLICIT;
  pend_pop();
  ctx_free(k);
end;

rule "interrupt unit sends MSI-X"
  irq_req & write_count < WRITE_DEPTH
==>
begin
  write_push(W_MSIX);
  write_fifo[write_count - 1].slot  := irq_slot;
  write_fifo[write_count - 1].phase := irq_phase;
  irq_req := false;
  undefine irq_slot;
  undefine irq_phase;
end;

-- ============================================================================
-- Firmware, SQ deletion
-- ============================================================================

-- A host may hold its CQ until Delete SQ completes, so try both.
ruleset hold : boolean do
  rule "firmware starts Delete SQ"
    sq_state = SQ_LIVE
  ==>
  begin
    sq_state  := SQ_DELETING;
    host_hold := hold;
  end;
end;

rule "Delete SQ ends"
  sq_state = SQ_DELETING & sq_inflight = 0 & write_count < WRITE_DEPTH
==>
begin
  for r : stage_t do
    assert !fetch_reads[r].valid "deletion ends with a fetch in flight";
  endfor;
  assert stage_used = 0 & pend_count = 0 "deletion ends with work queued";
  for c : cid_t do
    assert !cmd_open(c) "deletion ends with an open command";
  endfor;
  sq_state := SQ_GONE;
  sq_tail_db := 0;
  sq_fetch   := 0;
  sq_head    := 0;
  write_push(W_ADMIN_CQE);
end;

-- explicit end state so that the stuck check only fires elsewhere
rule "idle after deletion"
  host_deleted & quiescent()
==>
begin
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "SQ fetch pointer stays between head and tail"
  sq_state = SQ_GONE
  | sq_dist(sq_head, sq_fetch) <= sq_dist(sq_head, sq_tail_db);

invariant "new CQ entry at host head carries the host phase"
  !ghost_cq_live[host_cq_head] | cq_mem[host_cq_head].phase = host_phase;

invariant "in-flight count matches the work held"
  sq_inflight = stage_used
    + (ctx[0].state != CTX_FREE ? 1 : 0)
    + (ctx[1].state != CTX_FREE ? 1 : 0);

liveness "every command completes while the host reaps"
  quiescent();
