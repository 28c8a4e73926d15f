-- ============================================================================
-- ow_window.m : quarantine window commit, drain, hold and firewall
-- ============================================================================

-- Two windows over two rows, each of value none, row 0, row 1 or both rows,
-- so the windows may overlap. Software commits a set that changes one window
-- while no set is pending. The set waits as the pending set while a drain is
-- in progress or while a window that it changes still has its old version in
-- the held slot. The commit pulse, the activation edge, the load of the held
-- slots, the drain snapshot and the remap of the BIST stage are one step.
--
-- One mission port and one mission ID send single-fragment reads to one row,
-- one at a time, and a read is granted as it is made. The firewall refuses a
-- fragment at its grant when its row lies in an active or a held window, and
-- a refused fragment is answered locally. A granted
-- fragment passes the controller stage, and the controller answers the
-- mission ID in order and the BIST ops in any order between. A new window
-- starts a drain that counts the fragments granted and not yet answered, the
-- controller stage included, taken after any completion of the same cycle.
--
-- The BIST runs elements whose range is one row or both rows and lies in an
-- active window. The windows that hold the whole range at the start are the
-- windows in use. A run goes on from one element to the next, fenced or not,
-- and a fenced start that leaves a window waits until the engine is empty.
-- An endless run is a diagnostic loop on one range that software neither
-- aborts nor resets. Ops pass one engine slot (sequencer, ow_addr and
-- ow_issue), the two-entry BIST stage of ow_share, whose hits are taken at the
-- load and remapped on the activation edge, and the controller, with at most
-- two ops allocated. A stage head waits any time for a token.
--
-- The busy mask follows the windows in use and is cleared when the run ends
-- with the engine empty or at a soft reset. A held slot is released when its
-- window is not busy and no soft reset is in progress, or when the whole BIST
-- is idle. A release and an element start that marks the same window busy
-- may come in either order. A commit that changes a window in use stops
-- the run with the window change error, and the op in the engine slot then
-- either completes in the held old version or is dropped by the halt. ABORT
-- drops the op in the engine slot. The soft reset clears the sequencer, the
-- engine slot and the stage, and the ops at the controller become orphans
-- that hold SRST_BUSY. It is allowed once, so a run must also be able to
-- complete without it.
--
-- Left out, to keep the run under five minutes: more than two windows or
-- rows, a commit that changes both windows or replaces a pending set, bursts
-- of more than one fragment (the burst merge and rlast), more than one
-- mission request outstanding, the mission head register, rank and the
-- address map, write data and the W channel, AR and AW as separate channels
-- (each has its own stage with the same rules), the bucket level and the wait
-- bound, the second mission port, offline mode, hammer and pause, the issue
-- unit's fence and row order, more than two BIST ops allocated, the fatal
-- stop of an illegal program, and the local responder's capacity.

const
  NROW      : 2;
  NWIN      : 2;
  MAXF      : 1;
  MAXB      : 1;
  NOPS      : 2;
  DEPTH     : 2;
  SRST_USES : 1;

type
  row_t      : 0..NROW-1;
  pos_t      : 0..NROW;
  widx_t     : scalarset(NWIN);
  tag_t      : 0..MAXB-1;
  fidx_t     : 0..MAXF-1;
  fcount_t   : 0..MAXF;
  rcount_t   : 0..MAXB;
  ocount_t   : 0..NOPS;
  sidx_t     : 0..DEPTH-1;
  scount_t   : 0..DEPTH;

  win_t      : enum { W_NONE, W_ROW0, W_ROW1, W_BOTH };
  frag_st_t  : enum { F_LOCAL, F_STAGE, F_CTRL, F_DONE };
  seq_st_t   : enum { S_IDLE, S_RUN, S_STOP };

  set_t      : array [widx_t] of win_t;
  mask_t     : array [widx_t] of boolean;

  frag_t : record
    st      : frag_st_t;
    row     : row_t;
    tag     : tag_t;
  end;

  entry_t : record
    row        : row_t;
    hit_active : mask_t;
    hit_held   : mask_t;
  end;

var
  -- windows
  active        : set_t;
  held          : set_t;
  pending       : set_t;
  pending_valid : boolean;
  draining      : mask_t;
  drain_count   : fcount_t;

  -- mission initiator and port
  next_tag      : tag_t;
  expect_tag    : tag_t;
  requests_out  : rcount_t;
  frags         : array [fidx_t] of frag_t;
  frag_count    : fcount_t;
  ctrl_mission  : fcount_t;

  -- sequencer
  seq           : seq_st_t;
  elem          : win_t;
  elem_hits     : mask_t;
  endless       : boolean;
  pos           : pos_t;
  in_use        : mask_t;
  busy          : mask_t;

  -- engine slot, BIST stage and controller
  engine_valid  : boolean;
  engine_row    : row_t;
  stage         : array [sidx_t] of entry_t;
  stage_count   : scount_t;
  ctrl_ops      : array [row_t] of ocount_t;
  orphans       : array [row_t] of ocount_t;

  -- soft reset
  srst_busy     : boolean;
  srst_left     : 0..SRST_USES;

-- ============================================================================
-- Windows
-- ============================================================================

function covers(w : win_t; r : row_t) : boolean;
begin
  switch w
    case W_BOTH : return true;
    case W_ROW0 : return r = 0;
    case W_ROW1 : return r = 1;
  endswitch;
  return false;
end;

function contains(w : win_t; range : win_t) : boolean;
begin
  switch range
    case W_NONE : return false;
    case W_ROW0 : return covers(w, 0);
    case W_ROW1 : return covers(w, 1);
  endswitch;
  return w = W_BOTH;
end;

function first_row(w : win_t) : row_t;
begin
  if w = W_ROW1 then return 1; endif;
  return 0;
end;

function last_row(w : win_t) : row_t;
begin
  if w = W_ROW0 then return 0; endif;
  return 1;
end;

function closed(r : row_t) : boolean;
begin
  return exists w : widx_t do
    covers(active[w], r) | covers(held[w], r)
  endexists;
end;

function drained(r : row_t) : boolean;
begin
  return exists w : widx_t do
    draining[w] & covers(active[w], r)
  endexists;
end;

function any_draining() : boolean;
begin
  return exists w : widx_t do draining[w] endexists;
end;

function bist_set(r : row_t) : boolean;
begin
  return exists w : widx_t do
    (covers(active[w], r) & !draining[w]) | covers(held[w], r)
  endexists;
end;

function changed(w : widx_t) : boolean;
begin
  return active[w] != W_NONE & pending[w] != active[w];
end;

function fresh(w : widx_t) : boolean;
begin
  return pending[w] != W_NONE & pending[w] != active[w];
end;

function hits_of(range : win_t) : mask_t;
var m : mask_t;
begin
  for w : widx_t do
    m[w] := contains(active[w], range);
  endfor;
  return m;
end;

function leaves(range : win_t) : boolean;
begin
  return exists w : widx_t do in_use[w] & !contains(active[w], range) endexists;
end;

function legal(range : win_t) : boolean;
begin
  return exists w : widx_t do contains(active[w], range) endexists;
end;

-- An op keeps its row closed through a window that the sequencer marks busy,
-- or through any window while a soft reset waits for its orphans
function kept_closed(r : row_t) : boolean;
begin
  return exists w : widx_t do
    (busy[w] | srst_busy) & (covers(active[w], r) | covers(held[w], r))
  endexists;
end;

function allowed(e : entry_t) : boolean;
begin
  return exists w : widx_t do
    (e.hit_active[w] & active[w] != W_NONE & !draining[w]) |
    (e.hit_held[w] & held[w] != W_NONE)
  endexists;
end;

-- ============================================================================
-- Helpers
-- ============================================================================

function granted_open() : fcount_t;
var n : fcount_t;
begin
  n := 0;
  for i : fidx_t do
    if i < frag_count & (frags[i].st = F_STAGE | frags[i].st = F_CTRL) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function count_at_ctrl() : fcount_t;
var n : fcount_t;
begin
  n := 0;
  for i : fidx_t do
    if i < frag_count & frags[i].st = F_CTRL then n := n + 1; endif;
  endfor;
  return n;
end;

function ctrl_count() : ocount_t;
var n : ocount_t;
begin
  n := 0;
  for r : row_t do n := n + ctrl_ops[r] + orphans[r]; endfor;
  return n;
end;

function orphan_count() : ocount_t;
var n : ocount_t;
begin
  n := 0;
  for r : row_t do n := n + orphans[r]; endfor;
  return n;
end;

function ops_live() : ocount_t;
var n : ocount_t;
begin
  n := stage_count + ctrl_count() - orphan_count();
  if engine_valid then n := n + 1; endif;
  return n;
end;

function engine_empty() : boolean;
begin
  return !engine_valid & stage_count = 0 & ctrl_count() = 0;
end;

function steps_left() : boolean;
begin
  return seq = S_RUN & pos <= last_row(elem);
end;

function row_in_flight(r : row_t) : boolean;
begin
  if engine_valid & engine_row = r then return true; endif;
  for s : sidx_t do
    if s < stage_count & stage[s].row = r then return true; endif;
  endfor;
  return ctrl_ops[r] + orphans[r] > 0;
end;

function activation_allowed() : boolean;
begin
  if !pending_valid | any_draining() then return false; endif;
  for w : widx_t do
    if changed(w) & held[w] != W_NONE then return false; endif;
  endfor;
  return true;
end;

procedure clear_frag(i : fidx_t);
begin
  undefine frags[i];
end;

-- A changed window moves to its held slot, and changed or new windows lose
-- their active hit
procedure remap(var active_mask : mask_t; var held_mask : mask_t);
begin
  for w : widx_t do
    if changed(w) then
      held_mask[w] := active_mask[w];
    endif;
    if changed(w) | fresh(w) then
      active_mask[w] := false;
    endif;
  endfor;
end;

procedure activate_set();
var any_fresh : boolean;
var stop      : boolean;
begin
  any_fresh := false;
  stop := false;
  for w : widx_t do
    if fresh(w) then any_fresh := true; endif;
    if changed(w) & in_use[w] then stop := true; endif;
  endfor;

  -- stage hits
  for s : sidx_t do
    if s < stage_count then
      remap(stage[s].hit_active, stage[s].hit_held);
    endif;
  endfor;

  -- held slots and drain
  for w : widx_t do
    if changed(w) then
      assert held[w] = W_NONE "held slot loaded while it holds a window";
      held[w] := active[w];
    endif;
  endfor;
  if any_fresh then
    drain_count := granted_open();
    for w : widx_t do
      draining[w] := fresh(w) & drain_count > 0;
    endfor;
  endif;

  if stop & seq = S_RUN then
    seq := S_STOP;
  endif;

  active := pending;
  for w : widx_t do pending[w] := W_NONE; endfor;
  pending_valid := false;
end;

-- Fragment answers leave in request order, and the initiator takes every
-- answer at once
procedure merge();
var tag : tag_t;
begin
  while frag_count > 0 & (frags[0].st = F_LOCAL | frags[0].st = F_DONE) do
    tag := frags[0].tag;
    for i : fidx_t do
      if i < MAXF - 1 then
        frags[i] := frags[i + 1];
      endif;
    endfor;
    clear_frag(MAXF - 1);
    frag_count := frag_count - 1;

    assert requests_out > 0 "response with no request outstanding";
    assert tag = expect_tag "response out of request order";
    expect_tag := (expect_tag + 1) % MAXB;
    requests_out := requests_out - 1;
  endwhile;
end;

-- The controller answers the oldest mission fragment it holds
procedure mission_response();
var found : boolean;
begin
  found := false;
  for i : fidx_t do
    if !found & i < frag_count & frags[i].st = F_CTRL then
      frags[i].st := F_DONE;
      found := true;
    endif;
  endfor;
  assert found "mission response with no fragment at the controller";
  ctrl_mission := ctrl_mission - 1;
  if any_draining() then
    drain_count := drain_count - 1;
    if drain_count = 0 then
      for w : widx_t do draining[w] := false; endfor;
    endif;
  endif;
  merge();
end;

procedure end_run();
begin
  seq := S_IDLE;
  undefine elem;
  undefine elem_hits;
  endless := false;
  pos := 0;
  for w : widx_t do
    in_use[w] := false;
    busy[w] := false;
  endfor;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate
begin
  for w : widx_t do
    active[w] := W_NONE;
    held[w] := W_NONE;
    pending[w] := W_NONE;
    draining[w] := false;
  endfor;
  pending_valid := false;
  drain_count := 0;

  next_tag := 0;
  expect_tag := 0;
  requests_out := 0;
  for i : fidx_t do clear_frag(i); endfor;
  frag_count := 0;
  ctrl_mission := 0;

  end_run();

  engine_valid := false;
  undefine engine_row;
  undefine stage;
  stage_count := 0;
  for r : row_t do
    ctrl_ops[r] := 0;
    orphans[r] := 0;
  endfor;

  srst_busy := false;
  srst_left := SRST_USES;
end;

-- ============================================================================
-- Software: commit
-- ============================================================================

ruleset w : widx_t; value : win_t do
  rule "commit"
    !pending_valid & value != active[w]
  ==>
  begin
    pending := active;
    pending[w] := value;
    pending_valid := true;
  end;
endruleset;

rule "activate"
  activation_allowed()
==>
begin
  activate_set();
end;

-- The set becomes active in the cycle of a mission completion
rule "activate with a completion"
  activation_allowed() & ctrl_mission > 0
==>
begin
  mission_response();
  activate_set();
end;

ruleset w : widx_t do
  rule "release hold"
    held[w] != W_NONE & ((!busy[w] & !srst_busy) | engine_empty())
  ==>
  begin
    held[w] := W_NONE;
  end;
endruleset;

-- ============================================================================
-- Mission port
-- ============================================================================

-- The firewall decides at the grant with the windows of that cycle, so the
-- request is granted as it is made
ruleset r : row_t do
  rule "mission grant"
    requests_out < MAXB & frag_count < MAXF
  ==>
  begin
    requests_out := requests_out + 1;
    frags[frag_count].row := r;
    frags[frag_count].tag := next_tag;
    next_tag := (next_tag + 1) % MAXB;
    if closed(r) then
      frags[frag_count].st := F_LOCAL;
    else
      frags[frag_count].st := F_STAGE;
    endif;
    frag_count := frag_count + 1;
    merge();
  end;
endruleset;

rule "mission to controller"
  exists i : fidx_t do i < frag_count & frags[i].st = F_STAGE endexists
==>
var found : boolean;
begin
  found := false;
  for i : fidx_t do
    if !found & i < frag_count & frags[i].st = F_STAGE then
      frags[i].st := F_CTRL;
      found := true;
    endif;
  endfor;
  ctrl_mission := ctrl_mission + 1;
end;

rule "mission response"
  ctrl_mission > 0
==>
begin
  mission_response();
end;

-- ============================================================================
-- BIST: sequencer
-- ============================================================================

ruleset range : win_t; loop : boolean do
  rule "start"
    range != W_NONE & seq = S_IDLE & !srst_busy & !any_draining() &
    legal(range)
  ==>
  begin
    seq := S_RUN;
    elem := range;
    elem_hits := hits_of(range);
    endless := loop;
    pos := first_row(range);
    in_use := elem_hits;
    busy := in_use;
  end;
endruleset;

-- A fenced start that leaves a window of the earlier passes waits for the
-- engine to empty, and any other start adds its windows to the mask
ruleset range : win_t; fenced : boolean do
  rule "next element"
    range != W_NONE & seq = S_RUN & !steps_left() & !any_draining() &
    legal(range) & (!endless | range = elem) &
    (!fenced | !leaves(range) | engine_empty())
  ==>
  var hits : mask_t;
  begin
    hits := hits_of(range);
    elem := range;
    elem_hits := hits;
    pos := first_row(range);
    for w : widx_t do
      if fenced then
        in_use[w] := hits[w];
      else
        in_use[w] := in_use[w] | hits[w];
      endif;
    endfor;
    busy := in_use;
  end;
endruleset;

rule "step"
  steps_left() & !engine_valid & ops_live() < NOPS
==>
begin
  engine_valid := true;
  engine_row := pos;
  pos := pos + 1;
end;

rule "run end"
  ((seq = S_RUN & !steps_left() & !endless) | seq = S_STOP) & engine_empty()
==>
begin
  end_run();
end;

rule "abort"
  seq = S_RUN & !endless
==>
begin
  seq := S_STOP;
  engine_valid := false;
  undefine engine_row;
end;

rule "halt"
  seq = S_STOP & engine_valid
==>
begin
  engine_valid := false;
  undefine engine_row;
end;

rule "soft reset"
  srst_left > 0 & !srst_busy & !endless & (seq != S_IDLE | !engine_empty())
==>
begin
  srst_left := srst_left - 1;
  end_run();
  engine_valid := false;
  undefine engine_row;
  undefine stage;
  stage_count := 0;
  for r : row_t do
    orphans[r] := orphans[r] + ctrl_ops[r];
    ctrl_ops[r] := 0;
  endfor;
  srst_busy := orphan_count() > 0;
end;

-- ============================================================================
-- BIST: stage in ow_share and controller
-- ============================================================================

rule "stage load"
  engine_valid & stage_count < DEPTH
==>
begin
  stage[stage_count].row := engine_row;
  for w : widx_t do
    stage[stage_count].hit_active[w] := covers(active[w], engine_row);
    stage[stage_count].hit_held[w] := covers(held[w], engine_row);
  endfor;
  stage_count := stage_count + 1;
  engine_valid := false;
  undefine engine_row;
end;

rule "bist grant"
  stage_count > 0 & allowed(stage[0])
==>
begin
  if !bist_set(stage[0].row) then
    error "BIST request granted outside the BIST set";
  endif;
  ctrl_ops[stage[0].row] := ctrl_ops[stage[0].row] + 1;
  for s : sidx_t do
    if s < DEPTH - 1 then stage[s] := stage[s + 1]; endif;
  endfor;
  undefine stage[DEPTH - 1];
  stage_count := stage_count - 1;
end;

ruleset r : row_t do
  rule "bist response"
    ctrl_ops[r] > 0
  ==>
  begin
    ctrl_ops[r] := ctrl_ops[r] - 1;
  end;

  rule "orphan response"
    orphans[r] > 0
  ==>
  begin
    orphans[r] := orphans[r] - 1;
    srst_busy := orphan_count() > 0;
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no mission fragment at the controller in a closed window outside a drain"
  forall i : fidx_t do
    (i < frag_count & (frags[i].st = F_STAGE | frags[i].st = F_CTRL) &
     closed(frags[i].row)) -> drained(frags[i].row)
  endforall;

invariant "a mission fragment and a BIST op never share a row"
  forall i : fidx_t do
    (i < frag_count & (frags[i].st = F_STAGE | frags[i].st = F_CTRL)) ->
    !row_in_flight(frags[i].row)
  endforall;

invariant "every BIST op keeps its row closed through a busy window"
  (engine_valid -> kept_closed(engine_row)) &
  (forall s : sidx_t do s < stage_count -> kept_closed(stage[s].row) endforall) &
  (forall r : row_t do ctrl_ops[r] + orphans[r] > 0 -> kept_closed(r) endforall);

invariant "the stage head is never decided outside"
  stage_count > 0 -> allowed(stage[0]);

invariant "the drain waits for no more fragments than are open"
  drain_count <= granted_open();

invariant "controller and share agree on the mission fragments"
  ctrl_mission = count_at_ctrl();

-- One property, because the conjunction is the stronger check and the
-- liveness pass grows with the number of properties
liveness "runs, drains, holds and pending sets can always all complete"
  (seq = S_IDLE | endless) & !any_draining() & !pending_valid &
  forall w : widx_t do held[w] = W_NONE endforall;

cover "a window not in use is held while ops of the other window are out"
  ctrl_count() > 0 & exists w : widx_t do exists other : widx_t do
    w != other & held[w] != W_NONE & !busy[w] & busy[other]
  endexists endexists;

cover "a stage head allowed only by a remapped held hit"
  stage_count > 0 & !srst_busy &
  (forall w : widx_t do !stage[0].hit_active[w] endforall) &
  (exists w : widx_t do stage[0].hit_held[w] & held[w] != W_NONE endexists);

cover "a stopped run finishes an op in the held version"
  seq = S_STOP & exists r : row_t do
    ctrl_ops[r] > 0 & !(exists w : widx_t do covers(active[w], r) endexists)
  endexists;

cover "a loop runs while the other window is changed"
  endless & seq = S_RUN & exists w : widx_t do held[w] != W_NONE & !busy[w] endexists;

cover "a soft reset leaves an orphan op in a held window"
  srst_busy & exists w : widx_t do held[w] != W_NONE endexists;

cover "a fragment in the controller stage is drained"
  exists i : fidx_t do
    i < frag_count & frags[i].st = F_STAGE & drained(frags[i].row)
  endexists;

cover "a pending set waits for a held window"
  pending_valid & exists w : widx_t do changed(w) & held[w] != W_NONE endexists;
