-- ============================================================================
-- ow_issue_pipe.m : issue pipeline, one rule a clock cycle
-- ============================================================================

-- Three addresses, program up(w0), up(r0,w1), down(r1,w0), up(r0),
-- run again and again, with an abort that may come at any cycle. Each clock
-- the controller's AR, AW and W ready and the returned R and B are free
-- choices, and the controller performs a request when it answers it, in any
-- order across IDs.
--
-- The tables are those of ow_issue: contexts with the next op and in-flight
-- counts that belong to the context slot, an AR pick stage into an AR queue
-- reserved by credit, the read tracker written in the pick stage and read in
-- the cycle after R, a write pick stage into a data pipe of WPIPE stages and a
-- write queue reserved by credit, whose head feeds an eager AW/W fork, the
-- write tracker in flops read in the cycle after B, and the fence flag
-- registered one cycle behind the drain test.

const
  NADDR     : 3;
  NCTX      : 2;
  NRID      : 2;
  NWID      : 2;
  NELEM     : 4;
  MAXOPS    : 2;
  WPIPE     : 2;
  AR_DEPTH  : 2;
  WQ_DEPTH  : 3;

type
  addr_t    : 0..NADDR-1;
  pos_t     : 0..NADDR;
  ctx_t     : 0..NCTX-1;
  rid_t     : 0..NRID-1;
  wid_t     : 0..NWID-1;
  elem_t    : 0..NELEM-1;
  op_t      : 0..MAXOPS-1;
  opn_t     : 0..MAXOPS;
  bit_t     : 0..1;
  stage_t   : 0..WPIPE-1;
  arq_t     : 0..AR_DEPTH-1;
  arn_t     : 0..AR_DEPTH;
  wq_t      : 0..WQ_DEPTH-1;
  wqn_t     : 0..WQ_DEPTH;
  rsel_t    : 0..NRID;
  wsel_t    : 0..NWID;
  csel_t    : 0..NCTX;
  reads_t   : 0..NRID;

  ctrl_rd_t : enum { CR_FREE, CR_HELD };
  ctrl_wr_t : enum { CW_FREE, CW_AW, CW_FULL };

  context_t : record
    busy      : boolean;
    addr      : addr_t;
    elem      : elem_t;
    next_op   : opn_t;
    reads_out : reads_t;
    write_out : boolean;
  end;

  -- An op on its way: pick stage, pipe, queue and trackers
  issued_t : record
    valid : boolean;
    ctx   : ctx_t;
    op    : op_t;
    elem  : elem_t;
    addr  : addr_t;
    id    : rid_t;   -- read and write IDs share one range here
  end;

var
  mem         : array [addr_t] of bit_t;

  -- sequencer
  seq_elem    : elem_t;
  seq_pos     : pos_t;
  seq_prev_wr : boolean;
  run_done    : boolean;
  aborting    : boolean;

  -- issue tables
  ctx         : array [ctx_t] of context_t;
  empty_q     : boolean;
  ar_stage    : issued_t;
  ar_queue    : array [arq_t] of issued_t;
  ar_count    : arn_t;
  ar_pending  : arn_t;
  aw_stage    : issued_t;
  wpipe       : array [stage_t] of issued_t;
  wqueue      : array [wq_t] of issued_t;
  wq_count    : wqn_t;
  wq_pending  : wqn_t;
  fork_aw     : boolean;
  fork_w      : boolean;
  rtrack      : array [rid_t] of issued_t;
  wtrack      : array [wid_t] of issued_t;
  r_stage     : issued_t;
  r_data      : bit_t;
  b_stage     : issued_t;

  -- controller
  crd         : array [rid_t] of ctrl_rd_t;
  crd_addr    : array [rid_t] of addr_t;
  cwr         : array [wid_t] of ctrl_wr_t;
  cwr_addr    : array [wid_t] of addr_t;
  cwr_data    : array [wid_t] of bit_t;
  w_early     : 0..1;
  w_early_d   : bit_t;
  aw_head     : 0..NWID;            -- AW waiting for its W, NWID for none

-- ============================================================================
-- Program
-- ============================================================================

function elem_ops(e : elem_t) : 1..MAXOPS;
begin
  if e = 1 | e = 2 then return 2; endif;
  return 1;
end;

function op_is_write(e : elem_t; k : op_t) : boolean;
begin
  if e = 0 then return true; endif;
  if e = 3 then return false; endif;
  return k = 1;
end;

function op_value(e : elem_t; k : op_t) : bit_t;
begin
  if e = 1 then
    if k = 0 then return 0; endif;
    return 1;
  endif;
  if e = 2 then
    if k = 0 then return 1; endif;
    return 0;
  endif;
  return 0;
end;

function elem_has_write(e : elem_t) : boolean;
begin
  return e != 3;
end;

function elem_mixed(e : elem_t) : boolean;
begin
  return e = 1 | e = 2;
end;

function walk_addr(e : elem_t; p : pos_t) : addr_t;
begin
  if e = 2 then return NADDR - 1 - p; endif;
  return p;
end;

-- ============================================================================
-- Context requests, as the context table computes them
-- ============================================================================

function has_next(c : ctx_t) : boolean;
begin
  return ctx[c].busy & ctx[c].next_op < elem_ops(ctx[c].elem);
end;

function quiet(c : ctx_t) : boolean;
begin
  return ctx[c].reads_out = 0 & !ctx[c].write_out;
end;

function ar_request(c : ctx_t) : boolean;
begin
  return has_next(c) & !op_is_write(ctx[c].elem, ctx[c].next_op) &
         !ctx[c].write_out;
end;

function aw_request(c : ctx_t) : boolean;
begin
  return has_next(c) & op_is_write(ctx[c].elem, ctx[c].next_op) & quiet(c);
end;

function releases(c : ctx_t) : boolean;
begin
  return ctx[c].busy & !has_next(c) & (!elem_mixed(ctx[c].elem) | quiet(c));
end;

function free_rid_exists() : boolean;
begin
  for r : rid_t do
    if !rtrack[r].valid & !(r_stage.valid & r_stage.id = r) &
       !(ar_stage.valid & ar_stage.id = r) then
      return true;
    endif;
  endfor;
  return false;
end;

function first_free_rid() : rid_t;
begin
  for r : rid_t do
    if !rtrack[r].valid & !(r_stage.valid & r_stage.id = r) &
       !(ar_stage.valid & ar_stage.id = r) then
      return r;
    endif;
  endfor;
  return 0;
end;

function free_wid_exists() : boolean;
begin
  for w : wid_t do
    if !wtrack[w].valid & !(b_stage.valid & b_stage.id = w) &
       !(aw_stage.valid & aw_stage.id = w) then
      return true;
    endif;
  endfor;
  return false;
end;

function first_free_wid() : wid_t;
begin
  for w : wid_t do
    if !wtrack[w].valid & !(b_stage.valid & b_stage.id = w) &
       !(aw_stage.valid & aw_stage.id = w) then
      return w;
    endif;
  endfor;
  return 0;
end;

-- Free slot, one with nothing in flight first
function free_slot() : csel_t;
begin
  for c : ctx_t do
    if !ctx[c].busy & quiet(c) then return c; endif;
  endfor;
  for c : ctx_t do
    if !ctx[c].busy then return c; endif;
  endfor;
  return NCTX;
end;

-- The drain test behind the fence flag
function drained() : boolean;
begin
  for c : ctx_t do
    if ctx[c].busy then return false; endif;
  endfor;
  for r : rid_t do
    if rtrack[r].valid then return false; endif;
  endfor;
  for w : wid_t do
    if wtrack[w].valid then return false; endif;
  endfor;
  return !r_stage.valid & !b_stage.valid & ar_pending = 0 & wq_pending = 0;
end;

procedure clear_issued(var o : issued_t);
begin
  undefine o;
  o.valid := false;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate
begin
  for a : addr_t do mem[a] := 1; endfor;
  seq_elem := 0;
  seq_pos := 0;
  seq_prev_wr := false;
  run_done := false;
  aborting := false;
  for c : ctx_t do
    undefine ctx[c];
    ctx[c].busy := false;
    ctx[c].next_op := 0;
    ctx[c].reads_out := 0;
    ctx[c].write_out := false;
  endfor;
  empty_q := true;
  clear_issued(ar_stage);
  for q : arq_t do clear_issued(ar_queue[q]); endfor;
  ar_count := 0;
  ar_pending := 0;
  clear_issued(aw_stage);
  for s : stage_t do clear_issued(wpipe[s]); endfor;
  for q : wq_t do clear_issued(wqueue[q]); endfor;
  wq_count := 0;
  wq_pending := 0;
  fork_aw := false;
  fork_w := false;
  for r : rid_t do clear_issued(rtrack[r]); endfor;
  for w : wid_t do clear_issued(wtrack[w]); endfor;
  clear_issued(r_stage);
  undefine r_data;
  clear_issued(b_stage);
  for r : rid_t do crd[r] := CR_FREE; undefine crd_addr[r]; endfor;
  for w : wid_t do cwr[w] := CW_FREE; undefine cwr_addr[w]; undefine cwr_data[w]; endfor;
  w_early := 0;
  undefine w_early_d;
  aw_head := NWID;
end;

-- ============================================================================
-- One clock
-- ============================================================================

ruleset ar_ready : boolean; aw_ready : boolean; w_ready : boolean;
        rsel : rsel_t; bsel : wsel_t; rpick : csel_t; wpick : csel_t;
        abort : boolean do
rule "clock"
  (rsel = NRID | crd[rsel] = CR_HELD) &
  (bsel = NWID | cwr[bsel] = CW_FULL) &
  (rpick = NCTX | ar_request(rpick)) &
  (wpick = NCTX | aw_request(wpick)) &
  (!abort | !aborting)
==>
var
  halt        : boolean;
  ar_fire     : boolean;
  aw_fire     : boolean;
  w_fire      : boolean;
  take_read   : boolean;
  take_write  : boolean;
  admit       : boolean;
  fence_step  : boolean;
  slot        : csel_t;
  was_drained : boolean;
  done_read   : issued_t;
  done_write  : issued_t;
  pick        : issued_t;
  id_r        : rid_t;
  id_w        : wid_t;
  leave       : boolean;
begin
  run_done := false;
  halt := aborting;

  -- decisions on the state at the clock edge
  ar_fire := ar_count > 0 & ar_ready;
  aw_fire := wq_count > 0 & !fork_aw & aw_ready;
  w_fire := wq_count > 0 & !fork_w & w_ready & w_early = 0;
  take_read := rpick != NCTX & !halt & ar_pending < AR_DEPTH & free_rid_exists();
  take_write := wpick != NCTX & !halt & wq_pending < WQ_DEPTH & free_wid_exists();
  fence_step := seq_pos = 0 & (seq_prev_wr | elem_has_write(seq_elem));
  slot := free_slot();
  admit := !halt & !abort & seq_pos < NADDR & slot != NCTX & (!fence_step | empty_q);
  was_drained := drained();
  done_read := r_stage;
  done_write := b_stage;

  -- controller answers
  clear_issued(r_stage);
  undefine r_data;
  if rsel != NRID then
    assert rtrack[rsel].valid "read response for an ID not outstanding";
    r_stage := rtrack[rsel];
    r_data := mem[crd_addr[rsel]];
    clear_issued(rtrack[rsel]);
    crd[rsel] := CR_FREE;
    undefine crd_addr[rsel];
  endif;

  clear_issued(b_stage);
  if bsel != NWID then
    assert wtrack[bsel].valid "write response for an ID not outstanding";
    b_stage := wtrack[bsel];
    clear_issued(wtrack[bsel]);
    mem[cwr_addr[bsel]] := cwr_data[bsel];
    cwr[bsel] := CW_FREE;
    undefine cwr_addr[bsel];
    undefine cwr_data[bsel];
  endif;

  -- returns reach the contexts one cycle after the controller
  if done_read.valid then
    assert ctx[done_read.ctx].reads_out > 0 "read response with no read in flight";
    ctx[done_read.ctx].reads_out := ctx[done_read.ctx].reads_out - 1;
  endif;
  if done_write.valid then
    assert ctx[done_write.ctx].write_out "write response with no write in flight";
    ctx[done_write.ctx].write_out := false;
  endif;

  -- AR queue to the controller
  if ar_fire then
    crd[ar_queue[0].id] := CR_HELD;
    crd_addr[ar_queue[0].id] := ar_queue[0].addr;
    for q : arq_t do
      if q < AR_DEPTH - 1 then
        ar_queue[q] := ar_queue[q + 1];
      endif;
    endfor;
    clear_issued(ar_queue[AR_DEPTH - 1]);
    ar_count := ar_count - 1;
    ar_pending := ar_pending - 1;
  endif;

  -- AR pick stage into the queue and the read tracker
  if ar_stage.valid then
    assert ar_count < AR_DEPTH "AR queue overflow";
    ar_queue[ar_count] := ar_stage;
    ar_count := ar_count + 1;
    rtrack[ar_stage.id] := ar_stage;
  endif;
  clear_issued(ar_stage);

  -- AW/W fork at the head of the write queue
  if aw_fire then
    fork_aw := true;
    cwr_addr[wqueue[0].id] := wqueue[0].addr;
    if w_early = 1 then
      cwr[wqueue[0].id] := CW_FULL;
      cwr_data[wqueue[0].id] := w_early_d;
      w_early := 0;
      undefine w_early_d;
    else
      cwr[wqueue[0].id] := CW_AW;
      aw_head := wqueue[0].id;
    endif;
  endif;
  if w_fire then
    fork_w := true;
    if aw_head != NWID then
      cwr[aw_head] := CW_FULL;
      cwr_data[aw_head] := op_value(wqueue[0].elem, wqueue[0].op);
      aw_head := NWID;
    else
      w_early := 1;
      w_early_d := op_value(wqueue[0].elem, wqueue[0].op);
    endif;
  endif;
  leave := wq_count > 0 & fork_aw & fork_w;
  if leave then
    for q : wq_t do
      if q < WQ_DEPTH - 1 then
        wqueue[q] := wqueue[q + 1];
      endif;
    endfor;
    clear_issued(wqueue[WQ_DEPTH - 1]);
    wq_count := wq_count - 1;
    wq_pending := wq_pending - 1;
    fork_aw := false;
    fork_w := false;
  endif;

  -- write data pipe into the queue
  if wpipe[WPIPE - 1].valid then
    assert wq_count < WQ_DEPTH "write queue overflow";
    wqueue[wq_count] := wpipe[WPIPE - 1];
    wq_count := wq_count + 1;
  endif;
  for s := WPIPE - 1 to 1 by -1 do
    wpipe[s] := wpipe[s - 1];
  endfor;
  wpipe[0] := aw_stage;
  if aw_stage.valid then
    wtrack[aw_stage.id] := aw_stage;
  endif;
  clear_issued(aw_stage);

  -- pickers
  if take_read then
    id_r := first_free_rid();
    pick.valid := true;
    pick.ctx := rpick;
    pick.op := ctx[rpick].next_op;
    pick.elem := ctx[rpick].elem;
    pick.addr := ctx[rpick].addr;
    pick.id := id_r;
    ar_stage := pick;
    ar_pending := ar_pending + 1;
    ctx[rpick].next_op := ctx[rpick].next_op + 1;
    ctx[rpick].reads_out := ctx[rpick].reads_out + 1;
  endif;
  if take_write then
    id_w := first_free_wid();
    pick.valid := true;
    pick.ctx := wpick;
    pick.op := ctx[wpick].next_op;
    pick.elem := ctx[wpick].elem;
    pick.addr := ctx[wpick].addr;
    pick.id := id_w;
    aw_stage := pick;
    wq_pending := wq_pending + 1;
    ctx[wpick].next_op := ctx[wpick].next_op + 1;
    ctx[wpick].write_out := true;
  endif;

  -- release, halt and admission
  for c : ctx_t do
    if halt | releases(c) then
      ctx[c].busy := false;
    endif;
  endfor;
  if admit then
    ctx[slot].busy := true;
    ctx[slot].addr := walk_addr(seq_elem, seq_pos);
    ctx[slot].elem := seq_elem;
    ctx[slot].next_op := 0;
    seq_pos := seq_pos + 1;
  elsif !aborting & !abort & seq_pos = NADDR then
    seq_prev_wr := elem_has_write(seq_elem);
    if seq_elem = NELEM - 1 then
      seq_elem := 0;
      run_done := true;
    else
      seq_elem := seq_elem + 1;
    endif;
    seq_pos := 0;
  endif;
  empty_q := was_drained & !admit;

  -- abort ends once the unit has drained
  if abort then
    aborting := true;
  elsif aborting & was_drained & ar_count = 0 & wq_count = 0 then
    aborting := false;
    seq_elem := 0;
    seq_pos := 0;
    seq_prev_wr := true;
    run_done := true;
  endif;
end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

-- Every read answered by the controller returns its op's expected value
invariant "a read returns the last write to its address in program order"
  r_stage.valid -> r_data = op_value(r_stage.elem, r_stage.op);

invariant "read and write of one address never at the controller together"
  forall r : rid_t do forall w : wid_t do
    !(crd[r] = CR_HELD & cwr[w] != CW_FREE & crd_addr[r] = cwr_addr[w])
  endforall endforall;

invariant "W never runs ahead of AW by more than the fork allows"
  w_early = 0 | aw_head = NWID;

liveness "a run, aborted or not, can always complete"
  run_done;
