-- ============================================================================
-- ow_window.m : quarantine window commit, drain, hold and firewall
-- ============================================================================

-- One window over two rows, whose value is none, row 0, row 1 or both rows.
-- Software commits any value at any time. A committed set waits as the
-- pending set while a drain is in progress or while the window is changed and
-- its old version is still held, and a later commit replaces it. Activation,
-- the move of the old version into the held slot and the drain snapshot are
-- one step, as ow_share must treat the cycle of the commit pulse.
--
-- One mission port and one mission ID send read bursts of two fragments to
-- one row, with at most two bursts and three fragments outstanding. The
-- firewall refuses a fragment at its grant when its row is in the active or
-- the held window, and a refused fragment is answered locally. Granted
-- fragments pass a controller stage in order, and the controller answers the
-- mission ID in order and the BIST ID at any point between. Fragment answers
-- merge in order into one response per burst, with rlast on its last
-- fragment. A new window starts a drain that counts the fragments granted and
-- not yet answered, those still in the controller stage included, taken after
-- any completion of the same cycle.
--
-- The BIST has one ID and runs one element over the rows of the active
-- window, one op at a time. ow_issue presents the op to ow_share, which
-- checks it against the BIST set (the active window unless it drains, and the
-- held window), and the presented op then waits any time for a token before
-- its grant to the controller. A presented op counts as outstanding for the
-- hold and for the soft reset. An element starts only when no drain is in
-- progress. A commit that changes the window in use stops the run with the
-- window change error, and ops already emitted complete in the held old
-- version. ABORT drops an op not yet presented. The soft reset clears the
-- sequencer and ow_issue, which withdraws a presented op, and is allowed
-- once, so a run must also be able to complete without it.
--
-- The invariants are that no mission fragment in the controller stage or at
-- the controller lies in a closed window unless that window drains, that a
-- mission fragment and a BIST request never sit in one row together, that
-- every BIST request presented or at the controller lies in the BIST set,
-- and that the drain count never exceeds the fragments it waits for. Any
-- response that its receiver does not expect, out of order or with rlast in
-- the wrong place, is an error. A run, a drain, a hold and a pending set must
-- always be able to complete. The covers show that a stopped run finishing in
-- the held window, a drained fragment in the controller stage, a burst cut by
-- a commit and a pending set held back by a hold are all reached.
--
-- Left out are more than one window, rank and the address map, write data
-- and the W channel, AR and AW as separate channels, the bucket level and the
-- share (a token may arrive in any step), port arbitration and the wait bound,
-- offline and diagnostic mode, loops and fences, more than one BIST op in
-- flight, and the local responder's capacity.

const
  NROW      : 2;
  MAXF      : 3;
  MAXB      : 2;
  SRST_USES : 1;

type
  row_t      : 0..NROW-1;
  pos_t      : 0..NROW;
  tag_t      : 0..1;
  fidx_t     : 0..MAXF-1;
  fcount_t   : 0..MAXF;
  bcount_t   : 0..MAXB;

  win_t      : enum { W_NONE, W_ROW0, W_ROW1, W_BOTH };
  frag_st_t  : enum { F_LOCAL, F_STAGE, F_CTRL, F_DONE };
  seq_st_t   : enum { S_IDLE, S_RUN, S_STOP };
  issue_st_t : enum { B_FREE, B_WAIT, B_SENT };

  frag_t : record
    st      : frag_st_t;
    row     : row_t;
    last    : boolean;
    tag     : tag_t;
  end;

var
  -- windows
  active        : win_t;
  held          : win_t;
  pending       : win_t;
  pending_valid : boolean;
  draining      : boolean;
  drain_count   : fcount_t;

  -- mission initiator and port
  next_tag      : tag_t;
  expect_tag    : tag_t;
  mid_burst     : boolean;
  bursts_out    : bcount_t;
  head_valid    : boolean;
  head_row      : row_t;
  head_second   : boolean;
  head_tag      : tag_t;
  frags         : array [fidx_t] of frag_t;
  frag_count    : fcount_t;
  ctrl_mission  : fcount_t;

  -- BIST
  seq           : seq_st_t;
  elem          : win_t;
  pos           : pos_t;
  in_use        : boolean;
  issue         : issue_st_t;
  issue_row     : row_t;
  offer_valid   : boolean;
  offer_row     : row_t;
  ctrl_bist     : boolean;
  ctrl_bist_row : row_t;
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
  return covers(active, r) | covers(held, r);
end;

function bist_set(r : row_t) : boolean;
begin
  return (covers(active, r) & !draining) | covers(held, r);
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

function bist_outstanding() : boolean;
begin
  return offer_valid | ctrl_bist;
end;

function steps_left() : boolean;
begin
  return seq = S_RUN & pos <= last_row(elem);
end;

function engine_idle() : boolean;
begin
  return issue != B_WAIT & !steps_left();
end;

function activation_allowed() : boolean;
begin
  if !pending_valid | draining then return false; endif;
  if active != W_NONE & pending != active & held != W_NONE then
    return false;
  endif;
  return true;
end;

procedure clear_frag(i : fidx_t);
begin
  undefine frags[i];
end;

procedure activate_set();
var changed : boolean;
var fresh   : boolean;
begin
  changed := active != W_NONE & pending != active;
  fresh   := pending != W_NONE & pending != active;
  if changed then
    held := active;
    if in_use & seq = S_RUN then
      seq := S_STOP;
    endif;
  endif;
  if fresh then
    drain_count := granted_open();
    draining := drain_count > 0;
  endif;
  active := pending;
  pending := W_NONE;
  pending_valid := false;
end;

-- Fragment answers leave in request order, and the tracker's last bit puts
-- rlast on the last fragment of the burst. The initiator takes every answer
-- at once and checks it against its own bursts of two fragments.
procedure merge();
var last : boolean;
var tag  : tag_t;
begin
  while frag_count > 0 & (frags[0].st = F_LOCAL | frags[0].st = F_DONE) do
    last := frags[0].last;
    tag := frags[0].tag;
    for i : fidx_t do
      if i < MAXF - 1 then
        frags[i] := frags[i + 1];
      endif;
    endfor;
    clear_frag(MAXF - 1);
    frag_count := frag_count - 1;

    assert bursts_out > 0 "response with no burst outstanding";
    assert tag = expect_tag "response out of request order";
    if !mid_burst then
      assert !last "rlast before the last fragment of the burst";
      mid_burst := true;
    else
      assert last "second fragment of a burst without rlast";
      mid_burst := false;
      expect_tag := 1 - expect_tag;
      bursts_out := bursts_out - 1;
    endif;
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
  if draining then
    drain_count := drain_count - 1;
    if drain_count = 0 then draining := false; endif;
  endif;
  merge();
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate
begin
  active := W_NONE;
  held := W_NONE;
  pending := W_NONE;
  pending_valid := false;
  draining := false;
  drain_count := 0;

  next_tag := 0;
  expect_tag := 0;
  mid_burst := false;
  bursts_out := 0;
  head_valid := false;
  undefine head_row;
  head_second := false;
  undefine head_tag;
  for i : fidx_t do clear_frag(i); endfor;
  frag_count := 0;
  ctrl_mission := 0;

  seq := S_IDLE;
  undefine elem;
  pos := 0;
  in_use := false;
  issue := B_FREE;
  undefine issue_row;
  offer_valid := false;
  undefine offer_row;
  ctrl_bist := false;
  undefine ctrl_bist_row;
  srst_busy := false;
  srst_left := SRST_USES;
end;

-- ============================================================================
-- Software: commit
-- ============================================================================

ruleset v : win_t do
  rule "commit"
    !(pending_valid & pending = v)
  ==>
  begin
    pending := v;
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

rule "release hold"
  held != W_NONE & !bist_outstanding() & engine_idle()
==>
begin
  held := W_NONE;
end;

-- ============================================================================
-- Mission port
-- ============================================================================

ruleset r : row_t do
  rule "mission burst"
    !head_valid & bursts_out < MAXB
  ==>
  begin
    head_valid := true;
    head_row := r;
    head_second := false;
    head_tag := next_tag;
    next_tag := 1 - next_tag;
    bursts_out := bursts_out + 1;
  end;
endruleset;

rule "mission grant"
  head_valid & frag_count < MAXF
==>
begin
  frags[frag_count].row := head_row;
  frags[frag_count].last := head_second;
  frags[frag_count].tag := head_tag;
  if closed(head_row) then
    frags[frag_count].st := F_LOCAL;
  else
    frags[frag_count].st := F_STAGE;
  endif;
  frag_count := frag_count + 1;
  merge();
  if head_second then
    head_valid := false;
    undefine head_row;
    head_second := false;
    undefine head_tag;
  else
    head_second := true;
  endif;
end;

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
-- BIST: sequencer and ow_issue
-- ============================================================================

rule "start"
  seq = S_IDLE & !srst_busy & active != W_NONE & !draining
==>
begin
  seq := S_RUN;
  elem := active;
  pos := first_row(active);
  in_use := true;
end;

rule "step"
  steps_left() & issue = B_FREE
==>
begin
  issue := B_WAIT;
  issue_row := pos;
  pos := pos + 1;
end;

rule "run end"
  (seq = S_STOP | (seq = S_RUN & !steps_left())) &
  issue = B_FREE & !bist_outstanding()
==>
begin
  seq := S_IDLE;
  undefine elem;
  pos := 0;
  in_use := false;
end;

rule "abort"
  seq = S_RUN
==>
begin
  seq := S_STOP;
  in_use := false;
  if issue = B_WAIT then
    issue := B_FREE;
    undefine issue_row;
  endif;
end;

rule "soft reset"
  srst_left > 0 & !srst_busy & (seq != S_IDLE | issue != B_FREE)
==>
begin
  srst_left := srst_left - 1;
  seq := S_IDLE;
  undefine elem;
  pos := 0;
  in_use := false;
  issue := B_FREE;
  undefine issue_row;
  offer_valid := false;
  undefine offer_row;
  srst_busy := bist_outstanding();
end;

rule "soft reset done"
  srst_busy & !bist_outstanding()
==>
begin
  srst_busy := false;
end;

-- ============================================================================
-- BIST: offer to ow_share, grant and controller
-- ============================================================================

rule "bist offer"
  issue = B_WAIT & !offer_valid & !srst_busy
==>
begin
  if !bist_set(issue_row) then
    error "BIST request outside the BIST set on a legal program";
  endif;
  offer_valid := true;
  offer_row := issue_row;
  issue := B_SENT;
  undefine issue_row;
end;

rule "bist grant"
  offer_valid & !ctrl_bist
==>
begin
  ctrl_bist := true;
  ctrl_bist_row := offer_row;
  offer_valid := false;
  undefine offer_row;
end;

rule "bist response"
  ctrl_bist
==>
begin
  ctrl_bist := false;
  undefine ctrl_bist_row;
  if !srst_busy then
    assert issue = B_SENT "BIST response that ow_issue does not expect";
    issue := B_FREE;
  endif;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no mission fragment at the controller in a closed window outside a drain"
  forall i : fidx_t do
    (i < frag_count & (frags[i].st = F_STAGE | frags[i].st = F_CTRL) &
     closed(frags[i].row)) -> draining
  endforall;

invariant "a mission fragment and a BIST request never share a row"
  forall i : fidx_t do
    (i < frag_count & (frags[i].st = F_STAGE | frags[i].st = F_CTRL)) ->
    (!(offer_valid & offer_row = frags[i].row) &
     !(ctrl_bist & ctrl_bist_row = frags[i].row))
  endforall;

invariant "every BIST request presented or at the controller lies in the BIST set"
  (offer_valid -> bist_set(offer_row)) &
  (ctrl_bist -> bist_set(ctrl_bist_row));

invariant "the drain waits for no more fragments than are open"
  drain_count <= granted_open();

invariant "controller and share agree on the mission fragments"
  ctrl_mission = count_at_ctrl();

liveness "a run can always complete"
  seq = S_IDLE;

liveness "a drain can always complete"
  !draining;

liveness "a held window is always released"
  held = W_NONE;

liveness "a pending set always becomes active"
  !pending_valid;

cover "a run stopped by a window change finishes in the held window"
  seq = S_STOP & ctrl_bist & covers(held, ctrl_bist_row) &
  !covers(active, ctrl_bist_row);

cover "a fragment in the controller stage is drained"
  draining & exists i : fidx_t do
    i < frag_count & frags[i].st = F_STAGE & covers(active, frags[i].row)
  endexists;

cover "a burst cut by a commit"
  frag_count >= 2 & frags[0].st = F_CTRL & frags[1].st = F_LOCAL &
  frags[1].tag = frags[0].tag;

cover "a pending set waits for a held window"
  pending_valid & held != W_NONE & active != W_NONE & pending != active;
