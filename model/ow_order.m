-- ============================================================================
-- ow_order.m : BIST ordering protocol at message level
-- ============================================================================

-- Three addresses: 0 and 1 share row 0, address 2 is row 1. The program is
-- up(w0), up(r0,w1), down(r1,w0), up(r0), run again and again. A write of a
-- rising edge to address 0 sets address 1 in the start state with the
-- coupling fault, which March C- must catch in up(r0,w1). ROW_ORDER switches the same-row step rule.

const
  NADDR      : 3;
  NCTX       : 2;
  NRID       : 2;
  NWID       : 2;
  NELEM      : 4;
  MAXOPS     : 2;
  ROW_ORDER  : true;
  MAX_STRAYS : 1;

type
  addr_t  : 0..NADDR-1;
  pos_t   : 0..NADDR;
  ctx_t   : 0..NCTX-1;
  rid_t   : 0..NRID-1;
  wid_t   : 0..NWID-1;
  elem_t  : 0..NELEM-1;
  op_t    : 0..MAXOPS-1;
  bit_t   : 0..1;
  gen_t   : 0..1;

  op_state_t : enum { OP_WAIT, OP_ISSUED, OP_DONE };
  req_state_t : enum { REQ_FREE, REQ_AT_CTRL, REQ_RESPONDED };

  context_t : record
    busy    : boolean;
    addr    : addr_t;
    elem    : elem_t;
    ops     : array [op_t] of op_state_t;
  end;

  request_t : record
    state   : req_state_t;
    addr    : addr_t;
    ctx     : ctx_t;
    op      : op_t;
    gen     : gen_t;
    data    : bit_t;
  end;

var
  -- memory and fault bookkeeping
  mem           : array [addr_t] of bit_t;
  mismatch      : boolean;
  coupling      : boolean;

  -- sequencer
  seq_elem      : elem_t;
  seq_pos       : pos_t;
  seq_prev_wr   : boolean;
  seq_fatal     : boolean;
  run_done      : boolean;

  -- issue
  ctx           : array [ctx_t] of context_t;
  rid_busy      : array [rid_t] of boolean;
  wid_busy      : array [wid_t] of boolean;

  -- share and controller
  rd_req        : array [rid_t] of request_t;
  wr_req        : array [wid_t] of request_t;
  generation    : gen_t;
  srst_busy     : boolean;
  strays        : 0..MAX_STRAYS;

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
  if e = 0 then return 0; endif;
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

function row_of(a : addr_t) : 0..1;
begin
  if a = 2 then return 1; endif;
  return 0;
end;

-- ============================================================================
-- Helpers
-- ============================================================================

function engine_empty() : boolean;
begin
  for c : ctx_t do
    if ctx[c].busy then return false; endif;
  endfor;
  for r : rid_t do
    if rid_busy[r] then return false; endif;
  endfor;
  for w : wid_t do
    if wid_busy[w] then return false; endif;
  endfor;
  return true;
end;

function row_clear(e : elem_t; a : addr_t) : boolean;
begin
  if !ROW_ORDER | !elem_mixed(e) then return true; endif;
  for c : ctx_t do
    if ctx[c].busy & ctx[c].elem = e & row_of(ctx[c].addr) = row_of(a) then
      return false;
    endif;
  endfor;
  return true;
end;

-- Op k of a context may issue under the per-step order rule
function op_ready(c : ctx_t; k : op_t) : boolean;
var e : elem_t;
begin
  e := ctx[c].elem;
  if ctx[c].ops[k] != OP_WAIT then return false; endif;
  if k >= elem_ops(e) then return false; endif;
  for j : op_t do
    if j < k then
      if op_is_write(e, k) then
        if ctx[c].ops[j] != OP_DONE then return false; endif;
      else
        if op_is_write(e, j) & ctx[c].ops[j] != OP_DONE then return false; endif;
        if ctx[c].ops[j] = OP_WAIT then return false; endif;
      endif;
    endif;
  endfor;
  return true;
end;

procedure release_context(c : ctx_t);
var all_done : boolean;
begin
  all_done := true;
  for k : op_t do
    if k < elem_ops(ctx[c].elem) & ctx[c].ops[k] != OP_DONE then
      all_done := false;
    endif;
  endfor;
  if all_done then
    undefine ctx[c].addr;
    undefine ctx[c].elem;
    for k : op_t do
      ctx[c].ops[k] := OP_WAIT;
    endfor;
    ctx[c].busy := false;
  endif;
end;

procedure clear_issue();
begin
  for c : ctx_t do
    ctx[c].busy := false;
    undefine ctx[c].addr;
    undefine ctx[c].elem;
    for k : op_t do
      ctx[c].ops[k] := OP_WAIT;
    endfor;
  endfor;
  for r : rid_t do rid_busy[r] := false; endfor;
  for w : wid_t do wid_busy[w] := false; endfor;
end;

function share_busy() : boolean;
begin
  for r : rid_t do
    if rd_req[r].state != REQ_FREE then return true; endif;
  endfor;
  for w : wid_t do
    if wr_req[w].state != REQ_FREE then return true; endif;
  endfor;
  return false;
end;

procedure free_request_rd(r : rid_t);
begin
  rd_req[r].state := REQ_FREE;
  undefine rd_req[r].addr;
  undefine rd_req[r].ctx;
  undefine rd_req[r].op;
  undefine rd_req[r].gen;
  undefine rd_req[r].data;
end;

procedure free_request_wr(w : wid_t);
begin
  wr_req[w].state := REQ_FREE;
  undefine wr_req[w].addr;
  undefine wr_req[w].ctx;
  undefine wr_req[w].op;
  undefine wr_req[w].gen;
  undefine wr_req[w].data;
end;

-- ============================================================================
-- Start
-- ============================================================================

ruleset fault : boolean do
startstate
begin
  coupling := fault;
  for a : addr_t do mem[a] := 1; endfor;
  mismatch := false;
  seq_elem := 0;
  seq_pos := 0;
  seq_prev_wr := false;
  seq_fatal := false;
  run_done := false;
  clear_issue();
  for r : rid_t do free_request_rd(r); endfor;
  for w : wid_t do free_request_wr(w); endfor;
  generation := 0;
  srst_busy := false;
  strays := 0;
end;
endruleset;

-- ============================================================================
-- Sequencer: one step into a free context
-- ============================================================================

ruleset c : ctx_t do
  rule "step"
    !seq_fatal & seq_pos < NADDR & !ctx[c].busy &
    (seq_pos != 0 | !(seq_prev_wr | elem_has_write(seq_elem)) | engine_empty()) &
    row_clear(seq_elem, walk_addr(seq_elem, seq_pos))
  ==>
  begin
    ctx[c].busy := true;
    ctx[c].addr := walk_addr(seq_elem, seq_pos);
    ctx[c].elem := seq_elem;
    for k : op_t do ctx[c].ops[k] := OP_WAIT; endfor;
    seq_pos := seq_pos + 1;
  end;
endruleset;

rule "next element"
  !seq_fatal & seq_pos = NADDR & (seq_elem != NELEM - 1 | engine_empty())
==>
begin
  seq_prev_wr := elem_has_write(seq_elem);
  if seq_elem = NELEM - 1 then
    -- March must have seen the coupling fault by the end of a run
    if coupling then
      assert mismatch "coupling fault missed";
    endif;
    seq_elem := 0;
    seq_pos := 0;
    mismatch := false;
    run_done := true;
  else
    run_done := false;
    seq_elem := seq_elem + 1;
    seq_pos := 0;
  endif;
end;

-- ============================================================================
-- Issue: picks
-- ============================================================================

ruleset c : ctx_t; k : op_t; r : rid_t do
  rule "issue read"
    ctx[c].busy & !op_is_write(ctx[c].elem, k) & op_ready(c, k) &
    !rid_busy[r] & rd_req[r].state = REQ_FREE & !srst_busy & !seq_fatal
  ==>
  begin
    ctx[c].ops[k] := OP_ISSUED;
    rid_busy[r] := true;
    rd_req[r].state := REQ_AT_CTRL;
    rd_req[r].addr := ctx[c].addr;
    rd_req[r].ctx := c;
    rd_req[r].op := k;
    rd_req[r].gen := generation;
  end;
endruleset;

ruleset c : ctx_t; k : op_t; w : wid_t do
  rule "issue write"
    ctx[c].busy & op_is_write(ctx[c].elem, k) & op_ready(c, k) &
    !wid_busy[w] & wr_req[w].state = REQ_FREE & !srst_busy & !seq_fatal
  ==>
  begin
    ctx[c].ops[k] := OP_ISSUED;
    wid_busy[w] := true;
    wr_req[w].state := REQ_AT_CTRL;
    wr_req[w].addr := ctx[c].addr;
    wr_req[w].ctx := c;
    wr_req[w].op := k;
    wr_req[w].gen := generation;
    wr_req[w].data := op_value(ctx[c].elem, k);
  end;
endruleset;

-- ============================================================================
-- Controller: performs requests in any order
-- ============================================================================

ruleset r : rid_t do
  rule "controller read"
    rd_req[r].state = REQ_AT_CTRL
  ==>
  begin
    rd_req[r].data := mem[rd_req[r].addr];
    rd_req[r].state := REQ_RESPONDED;
  end;
endruleset;

ruleset w : wid_t do
  rule "controller write"
    wr_req[w].state = REQ_AT_CTRL
  ==>
  begin
    if coupling & wr_req[w].addr = 0 & mem[0] = 0 & wr_req[w].data = 1 then
      mem[1] := 1;
    endif;
    mem[wr_req[w].addr] := wr_req[w].data;
    wr_req[w].state := REQ_RESPONDED;
  end;
endruleset;

-- ============================================================================
-- Responses through share to issue
-- ============================================================================

ruleset r : rid_t do
  rule "read response"
    rd_req[r].state = REQ_RESPONDED
  ==>
  var c : ctx_t;
  var k : op_t;
  begin
    if srst_busy | rd_req[r].gen != generation then
      -- consumed and dropped after a soft reset
      free_request_rd(r);
    else
      c := rd_req[r].ctx;
      k := rd_req[r].op;
      assert rid_busy[r] "read response for an ID issue does not own";
      assert ctx[c].busy & ctx[c].ops[k] = OP_ISSUED "read response unexpected";
      if rd_req[r].data != op_value(ctx[c].elem, k) then
        mismatch := true;
        assert coupling "read saw data other than its last write";
      endif;
      ctx[c].ops[k] := OP_DONE;
      rid_busy[r] := false;
      free_request_rd(r);
      release_context(c);
    endif;
  end;
endruleset;

ruleset w : wid_t do
  rule "write response"
    wr_req[w].state = REQ_RESPONDED
  ==>
  var c : ctx_t;
  var k : op_t;
  begin
    if srst_busy | wr_req[w].gen != generation then
      free_request_wr(w);
    else
      c := wr_req[w].ctx;
      k := wr_req[w].op;
      assert wid_busy[w] "write response for an ID issue does not own";
      assert ctx[c].busy & ctx[c].ops[k] = OP_ISSUED "write response unexpected";
      ctx[c].ops[k] := OP_DONE;
      wid_busy[w] := false;
      free_request_wr(w);
      release_context(c);
    endif;
  end;
endruleset;

-- A stray response names an ID with nothing outstanding. Share drops it and
-- stops the BIST, so issue never sees it.
ruleset r : rid_t do
  rule "stray read response"
    strays < MAX_STRAYS & rd_req[r].state = REQ_FREE
  ==>
  begin
    strays := strays + 1;
    seq_fatal := true;
  end;
endruleset;

-- ============================================================================
-- Soft reset
-- ============================================================================

rule "soft reset"
  !srst_busy & (seq_fatal | !engine_empty())
==>
begin
  clear_issue();
  seq_elem := 0;
  seq_pos := 0;
  seq_prev_wr := false;
  seq_fatal := false;
  mismatch := false;
  generation := 1 - generation;
  srst_busy := share_busy();
end;

rule "soft reset done"
  srst_busy & !share_busy()
==>
begin
  srst_busy := false;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "write and read of one address never outstanding together"
  forall r : rid_t do forall w : wid_t do
    !(rd_req[r].state = REQ_AT_CTRL & wr_req[w].state = REQ_AT_CTRL &
      rd_req[r].gen = generation & wr_req[w].gen = generation &
      rd_req[r].addr = wr_req[w].addr)
  endforall endforall;

invariant "issue owns exactly the outstanding IDs"
  srst_busy |
  ((forall r : rid_t do rid_busy[r] = (rd_req[r].state != REQ_FREE) endforall) &
   (forall w : wid_t do wid_busy[w] = (wr_req[w].state != REQ_FREE) endforall));

liveness "a run can always complete"
  run_done;
