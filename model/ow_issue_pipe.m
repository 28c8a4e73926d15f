-- ============================================================================
-- ow_issue_pipe.m : issue pipeline, one rule a clock cycle
-- ============================================================================

-- Two addresses on two rows, program up(w0), up(r0,w1), down(r1,w0), up(r0),
-- run again and again. Each clock the controller's AR, AW and W ready and the
-- returned R and B are free choices. The controller performs a request when it
-- answers it, in any order across IDs. The pipeline has the tables of the
-- plan: contexts, a registered AR pick, a write data pipe of WPIPE stages into
-- an eager fork of FORK_DEPTH entries reserved by credit, a read tracker read
-- in the cycle after R and a write tracker in flops.

const
  NADDR      : 2;
  NCTX       : 2;
  NRID       : 2;
  NWID       : 2;
  NELEM      : 4;
  MAXOPS     : 2;
  WPIPE      : 2;
  FORK_DEPTH : 2;

type
  addr_t   : 0..NADDR-1;
  pos_t    : 0..NADDR;
  ctx_t    : 0..NCTX-1;
  rid_t    : 0..NRID-1;
  wid_t    : 0..NWID-1;
  elem_t   : 0..NELEM-1;
  op_t     : 0..MAXOPS-1;
  bit_t    : 0..1;
  tag_t    : 0..3;
  stage_t  : 0..WPIPE-1;
  slot_t   : 0..FORK_DEPTH-1;
  count_t  : 0..FORK_DEPTH;
  rsel_t   : 0..NRID;
  wsel_t   : 0..NWID;
  pick_t   : 0..NCTX*MAXOPS;

  op_state_t : enum { OP_WAIT, OP_PICKED, OP_DONE };
  ctrl_rd_t  : enum { CR_FREE, CR_HELD };
  ctrl_wr_t  : enum { CW_FREE, CW_AW, CW_FULL };

  context_t : record
    busy  : boolean;
    addr  : addr_t;
    elem  : elem_t;
    tag   : tag_t;
    ops   : array [op_t] of op_state_t;
  end;

  -- Issued op as carried by pick register, pipe, fork and trackers
  op_ref_t : record
    valid : boolean;
    ctx   : ctx_t;
    op    : op_t;
    tag   : tag_t;
    elem  : elem_t;
    addr  : addr_t;
    last  : boolean;   -- its context was freed when it was picked
  end;

  write_ref_t : record
    valid  : boolean;
    ctx    : ctx_t;
    op     : op_t;
    tag    : tag_t;
    addr   : addr_t;
    data   : bit_t;
    wid    : wid_t;
    last   : boolean;
    aw_out : boolean;
    w_out  : boolean;
  end;

var
  mem        : array [addr_t] of bit_t;

  -- sequencer
  seq_elem   : elem_t;
  seq_pos    : pos_t;
  seq_prev_wr: boolean;
  next_tag   : tag_t;
  run_done   : boolean;
  aborting   : boolean;

  -- issue tables
  ctx        : array [ctx_t] of context_t;
  ar_pick    : op_ref_t;
  ar_pick_id : rid_t;
  wpipe      : array [stage_t] of write_ref_t;
  fork       : array [slot_t] of write_ref_t;
  fork_count : count_t;
  rtrack     : array [rid_t] of op_ref_t;
  wtrack     : array [wid_t] of op_ref_t;
  ret_reg    : op_ref_t;
  ret_data   : bit_t;

  -- controller
  crd        : array [rid_t] of ctrl_rd_t;
  crd_addr   : array [rid_t] of addr_t;
  cwr        : array [wid_t] of ctrl_wr_t;
  cwr_addr   : array [wid_t] of addr_t;
  cwr_data   : array [wid_t] of bit_t;
  w_early    : 0..FORK_DEPTH;        -- W beats taken before their AW
  w_early_d  : array [slot_t] of bit_t;
  aw_order   : array [wid_t] of wid_t;  -- AWs waiting for W, oldest first
  aw_waiting : 0..NWID;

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
-- Table queries on the state at the start of the cycle
-- ============================================================================

function engine_empty() : boolean;
begin
  for c : ctx_t do
    if ctx[c].busy then return false; endif;
  endfor;
  if ar_pick.valid | ret_reg.valid | fork_count != 0 then return false; endif;
  for s : stage_t do
    if wpipe[s].valid then return false; endif;
  endfor;
  for r : rid_t do
    if rtrack[r].valid then return false; endif;
  endfor;
  for w : wid_t do
    if wtrack[w].valid then return false; endif;
  endfor;
  return true;
end;

function op_ready(c : ctx_t; k : op_t) : boolean;
var e : elem_t;
begin
  if !ctx[c].busy then return false; endif;
  e := ctx[c].elem;
  if k >= elem_ops(e) then return false; endif;
  if ctx[c].ops[k] != OP_WAIT then return false; endif;
  for j : op_t do
    if j < k then
      if op_is_write(e, k) | op_is_write(e, j) then
        if ctx[c].ops[j] != OP_DONE then return false; endif;
      else
        if ctx[c].ops[j] = OP_WAIT then return false; endif;
      endif;
    endif;
  endfor;
  return true;
end;

function pick_ctx(p : pick_t) : ctx_t;
begin
  return (p - 1) / MAXOPS;
end;

function pick_op(p : pick_t) : op_t;
begin
  return (p - 1) % MAXOPS;
end;

function read_pick_ok(p : pick_t) : boolean;
begin
  if p = 0 then return true; endif;
  return op_ready(pick_ctx(p), pick_op(p)) &
         !op_is_write(ctx[pick_ctx(p)].elem, pick_op(p));
end;

function write_pick_ok(p : pick_t) : boolean;
begin
  if p = 0 then return true; endif;
  return op_ready(pick_ctx(p), pick_op(p)) &
         op_is_write(ctx[pick_ctx(p)].elem, pick_op(p));
end;

-- Picking this op leaves nothing else for its context to issue
function last_to_issue(c : ctx_t; k : op_t) : boolean;
begin
  if elem_mixed(ctx[c].elem) then return false; endif;
  return k = elem_ops(ctx[c].elem) - 1;
end;

function pipe_count() : 0..WPIPE;
var n : 0..WPIPE;
begin
  n := 0;
  for s : stage_t do
    if wpipe[s].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function free_rid_exists() : boolean;
begin
  for r : rid_t do
    if !rtrack[r].valid then return true; endif;
  endfor;
  return false;
end;

function first_free_rid() : rid_t;
begin
  for r : rid_t do
    if !rtrack[r].valid then return r; endif;
  endfor;
  return 0;
end;

function free_wid_exists() : boolean;
begin
  for w : wid_t do
    if !wtrack[w].valid then return true; endif;
  endfor;
  return false;
end;

function first_free_wid() : wid_t;
begin
  for w : wid_t do
    if !wtrack[w].valid then return w; endif;
  endfor;
  return 0;
end;

function first_aw_slot() : count_t;
begin
  for s : slot_t do
    if s < fork_count & !fork[s].aw_out then return s; endif;
  endfor;
  return FORK_DEPTH;
end;

function first_w_slot() : count_t;
begin
  for s : slot_t do
    if s < fork_count & !fork[s].w_out then return s; endif;
  endfor;
  return FORK_DEPTH;
end;

function free_context_exists() : boolean;
begin
  for c : ctx_t do
    if !ctx[c].busy then return true; endif;
  endfor;
  return false;
end;

function first_free_context() : ctx_t;
begin
  for c : ctx_t do
    if !ctx[c].busy then return c; endif;
  endfor;
  return 0;
end;

procedure clear_context(c : ctx_t);
begin
  ctx[c].busy := false;
  undefine ctx[c].addr;
  undefine ctx[c].elem;
  undefine ctx[c].tag;
  for k : op_t do ctx[c].ops[k] := OP_WAIT; endfor;
end;

procedure complete_op(o : op_ref_t);
var all_done : boolean;
begin
  if !o.last then
    assert ctx[o.ctx].busy & ctx[o.ctx].tag = o.tag
      "response updates a context of another step";
    assert ctx[o.ctx].ops[o.op] = OP_PICKED "response for an op not issued";
    ctx[o.ctx].ops[o.op] := OP_DONE;
    all_done := true;
    for k : op_t do
      if k < elem_ops(ctx[o.ctx].elem) & ctx[o.ctx].ops[k] != OP_DONE then
        all_done := false;
      endif;
    endfor;
    if all_done then clear_context(o.ctx); endif;
  endif;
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
  next_tag := 0;
  run_done := false;
  aborting := false;
  for c : ctx_t do clear_context(c); endfor;
  undefine ar_pick;
  ar_pick.valid := false;
  undefine ar_pick_id;
  for s : stage_t do undefine wpipe[s]; wpipe[s].valid := false; endfor;
  for s : slot_t do undefine fork[s]; fork[s].valid := false; endfor;
  fork_count := 0;
  for r : rid_t do undefine rtrack[r]; rtrack[r].valid := false; endfor;
  for w : wid_t do undefine wtrack[w]; wtrack[w].valid := false; endfor;
  undefine ret_reg;
  ret_reg.valid := false;
  undefine ret_data;
  for r : rid_t do crd[r] := CR_FREE; undefine crd_addr[r]; endfor;
  for w : wid_t do
    cwr[w] := CW_FREE;
    undefine cwr_addr[w];
    undefine cwr_data[w];
    undefine aw_order[w];
  endfor;
  w_early := 0;
  for s : slot_t do undefine w_early_d[s]; endfor;
  aw_waiting := 0;
end;

-- ============================================================================
-- One clock
-- ============================================================================

ruleset ar_ready : boolean; aw_ready : boolean; w_ready : boolean;
        rsel : rsel_t; bsel : wsel_t; rpick : pick_t; wpick : pick_t;
        abort : boolean do
rule "clock"
  (!abort | !aborting) &
  (!aborting | (rpick = 0 & wpick = 0)) &
  -- the controller answers only what it holds
  (rsel = NRID | crd[rsel] = CR_HELD) &
  (bsel = NWID | cwr[bsel] = CW_FULL) &
  read_pick_ok(rpick) & write_pick_ok(wpick) &
  (rpick = 0 | wpick = 0 | pick_ctx(rpick) != pick_ctx(wpick))
==>
var
  ar_fire, aw_fire, w_fire   : boolean;
  aw_slot, w_slot            : count_t;
  pick_reg_free, take_read   : boolean;
  take_write                 : boolean;
  step_fire                  : boolean;
  fence_needed               : boolean;
  rid_new                    : rid_t;
  wid_new                    : wid_t;
  new_ctx                    : ctx_t;
  incoming                   : write_ref_t;
  response                   : op_ref_t;
  head                       : wid_t;
  a                          : addr_t;
begin
  run_done := false;

  -- decisions from the state at the clock edge
  ar_fire := ar_pick.valid & ar_ready;
  aw_slot := first_aw_slot();
  w_slot := first_w_slot();
  aw_fire := aw_slot != FORK_DEPTH & aw_ready & aw_waiting < NWID;
  w_fire := w_slot != FORK_DEPTH & w_ready & w_early < FORK_DEPTH;
  pick_reg_free := !ar_pick.valid | ar_fire;
  take_read := rpick != 0 & pick_reg_free & free_rid_exists();
  take_write := wpick != 0 & free_wid_exists() &
                pipe_count() + fork_count < FORK_DEPTH;
  fence_needed := seq_pos = 0 & (seq_prev_wr | elem_has_write(seq_elem));
  step_fire := !aborting & !abort & seq_pos < NADDR & free_context_exists() &
               (!fence_needed | engine_empty());

  -- controller R and B
  if rsel != NRID then
    a := crd_addr[rsel];
    assert rtrack[rsel].valid "read response for an ID not outstanding";
    response := rtrack[rsel];
    ret_data := mem[a];
    crd[rsel] := CR_FREE;
    undefine crd_addr[rsel];
  endif;

  if bsel != NWID then
    assert wtrack[bsel].valid "write response for an ID not outstanding";
    mem[cwr_addr[bsel]] := cwr_data[bsel];
    cwr[bsel] := CW_FREE;
    undefine cwr_addr[bsel];
    undefine cwr_data[bsel];
  endif;

  -- read return stage: tracker read last cycle, context update now
  if ret_reg.valid then
    assert ret_data = op_value(ret_reg.elem, ret_reg.op)
      "read saw data other than its last write";
    complete_op(ret_reg);
  endif;
  if rsel != NRID then
    ret_reg := response;
    rtrack[rsel].valid := false;
    undefine rtrack[rsel].ctx;
    undefine rtrack[rsel].op;
    undefine rtrack[rsel].tag;
    undefine rtrack[rsel].elem;
    undefine rtrack[rsel].addr;
    undefine rtrack[rsel].last;
  else
    undefine ret_reg;
    ret_reg.valid := false;
    undefine ret_data;
  endif;

  -- write return: flop tracker, update in the same cycle
  if bsel != NWID then
    complete_op(wtrack[bsel]);
    undefine wtrack[bsel];
    wtrack[bsel].valid := false;
  endif;

  -- AR channel
  if ar_fire then
    crd[ar_pick_id] := CR_HELD;
    crd_addr[ar_pick_id] := ar_pick.addr;
    undefine ar_pick;
    ar_pick.valid := false;
    undefine ar_pick_id;
  endif;

  -- AW and W through the eager fork
  if aw_fire then
    fork[aw_slot].aw_out := true;
    if w_early > 0 then
      cwr[fork[aw_slot].wid] := CW_FULL;
      cwr_data[fork[aw_slot].wid] := w_early_d[0];
      if w_early > 1 then
        w_early_d[0] := w_early_d[1];
      else
        undefine w_early_d[0];
      endif;
      undefine w_early_d[1];
      w_early := w_early - 1;
    else
      cwr[fork[aw_slot].wid] := CW_AW;
      aw_order[aw_waiting] := fork[aw_slot].wid;
      aw_waiting := aw_waiting + 1;
    endif;
    cwr_addr[fork[aw_slot].wid] := fork[aw_slot].addr;
  endif;
  if w_fire then
    fork[w_slot].w_out := true;
    if aw_waiting > 0 then
      head := aw_order[0];
      cwr[head] := CW_FULL;
      cwr_data[head] := fork[w_slot].data;
      if aw_waiting > 1 then
        aw_order[0] := aw_order[1];
      else
        undefine aw_order[0];
      endif;
      undefine aw_order[1];
      aw_waiting := aw_waiting - 1;
    else
      w_early_d[w_early] := fork[w_slot].data;
      w_early := w_early + 1;
    endif;
  endif;

  -- retire fork entries whose two branches are done
  if fork_count > 0 & fork[0].aw_out & fork[0].w_out then
    if fork_count > 1 then
      fork[0] := fork[1];
    else
      undefine fork[0];
      fork[0].valid := false;
    endif;
    undefine fork[1];
    fork[1].valid := false;
    fork_count := fork_count - 1;
  endif;

  -- write pipe advances into the fork
  if wpipe[WPIPE - 1].valid then
    fork[fork_count] := wpipe[WPIPE - 1];
    fork[fork_count].aw_out := false;
    fork[fork_count].w_out := false;
    fork_count := fork_count + 1;
  endif;
  for s := WPIPE - 1 to 1 by -1 do
    wpipe[s] := wpipe[s - 1];
  endfor;
  undefine wpipe[0];
  wpipe[0].valid := false;

  -- AR pick
  if take_read then
    rid_new := first_free_rid();
    ar_pick.valid := true;
    ar_pick.ctx := pick_ctx(rpick);
    ar_pick.op := pick_op(rpick);
    ar_pick.tag := ctx[pick_ctx(rpick)].tag;
    ar_pick.elem := ctx[pick_ctx(rpick)].elem;
    ar_pick.addr := ctx[pick_ctx(rpick)].addr;
    ar_pick.last := last_to_issue(pick_ctx(rpick), pick_op(rpick));
    ar_pick_id := rid_new;
    rtrack[rid_new] := ar_pick;
    ctx[pick_ctx(rpick)].ops[pick_op(rpick)] := OP_PICKED;
    if ar_pick.last then clear_context(pick_ctx(rpick)); endif;
  endif;

  -- AW pick into the write data pipe
  if take_write then
    wid_new := first_free_wid();
    incoming.valid := true;
    incoming.ctx := pick_ctx(wpick);
    incoming.op := pick_op(wpick);
    incoming.tag := ctx[pick_ctx(wpick)].tag;
    incoming.addr := ctx[pick_ctx(wpick)].addr;
    incoming.data := op_value(ctx[pick_ctx(wpick)].elem, pick_op(wpick));
    incoming.wid := wid_new;
    incoming.last := last_to_issue(pick_ctx(wpick), pick_op(wpick));
    incoming.aw_out := false;
    incoming.w_out := false;
    wpipe[0] := incoming;
    wtrack[wid_new].valid := true;
    wtrack[wid_new].ctx := incoming.ctx;
    wtrack[wid_new].op := incoming.op;
    wtrack[wid_new].tag := incoming.tag;
    wtrack[wid_new].elem := ctx[pick_ctx(wpick)].elem;
    wtrack[wid_new].addr := incoming.addr;
    wtrack[wid_new].last := incoming.last;
    ctx[pick_ctx(wpick)].ops[pick_op(wpick)] := OP_PICKED;
    if incoming.last then clear_context(pick_ctx(wpick)); endif;
  endif;

  -- abort drops every op not yet picked
  if abort then
    aborting := true;
    for c : ctx_t do
      if ctx[c].busy then
        for k : op_t do
          if ctx[c].ops[k] = OP_WAIT then ctx[c].ops[k] := OP_DONE; endif;
        endfor;
        if forall k : op_t do ctx[c].ops[k] = OP_DONE endforall then
          clear_context(c);
        endif;
      endif;
    endfor;
  endif;

  -- step admission
  if aborting & !abort & engine_empty() then
    aborting := false;
    seq_elem := 0;
    seq_pos := 0;
    seq_prev_wr := true;
    run_done := true;
  elsif aborting then
    -- hold the sequencer
  elsif step_fire then
    new_ctx := first_free_context();
    ctx[new_ctx].busy := true;
    ctx[new_ctx].addr := walk_addr(seq_elem, seq_pos);
    ctx[new_ctx].elem := seq_elem;
    ctx[new_ctx].tag := next_tag;
    for k : op_t do ctx[new_ctx].ops[k] := OP_WAIT; endfor;
    next_tag := (next_tag + 1) % 4;
    seq_pos := seq_pos + 1;
  elsif seq_pos = NADDR then
    seq_prev_wr := elem_has_write(seq_elem);
    if seq_elem = NELEM - 1 then
      seq_elem := 0;
      run_done := true;
    else
      seq_elem := seq_elem + 1;
    endif;
    seq_pos := 0;
  endif;
end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "read and write of one address never at the controller together"
  forall r : rid_t do forall w : wid_t do
    !(crd[r] = CR_HELD & cwr[w] != CW_FREE & crd_addr[r] = cwr_addr[w])
  endforall endforall;

invariant "fork never overflows"
  fork_count + pipe_count() <= FORK_DEPTH;

liveness "a run can always complete"
  run_done;
