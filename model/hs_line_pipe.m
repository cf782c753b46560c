-- Cycle-by-cycle model of one tag-pipeline bank and the line tables it reads.
--
-- Requests wait in the bank queue, issue past the same-set hold and the line
-- checks, and commit four cycles later, where they write tags and allocate
-- MSHRs and WBB entries. A request whose line has an MSHR is appended to its
-- target list at issue instead. The line checks read a registered search of
-- the MSHR, WBB and OWT tables, one cycle old, which a bypass corrects with
-- the commit stage's allocations and the tables' frees. The MSHRs send their
-- targets back through the replay port, a pick register, a read copy and a
-- replay register, and a replay held by a write of its line gives way until
-- an OWT entry of the line retires. One rule is the clock edge: its ruleset
-- parameters are the environment's choices for the cycle, and it computes
-- every next-state value from the current state.
--
-- Left out, because they cannot change the line checks at this size or are
-- covered by the message model: the second bank and the one-prediction rule,
-- the tag SRAM's single port and the data-queue credits, partition masks,
-- tag ECC, write errors, atomics, the order of responses per ID (the model
-- checks the order of commits per line instead), and the replacement policy
-- (the victim and the bypass bit are free choices). A fill arrives whole
-- unless TWO_BEATS is set, and is done when it arrives, so the copy walk
-- of served reads and its hold on the target RAM are left out too.
-- Data is the number of the write that produced it, and any write sets the
-- whole line.

const
  NUM_SETS    : 1;
  NUM_WAYS    : 1;
  NUM_LINES   : 2;
  NUM_OPS     : 3;
  QUEUE_DEPTH : 2;
  NUM_MSHRS   : 2;
  NUM_TARGETS : 2;
  NUM_WBB     : 2;
  NUM_OWT     : 2;
  ERRORS      : 1;

  -- Search correction. SEARCH_BYPASS = 0 leaves the registered search alone,
  -- 1 adds the commit stage's allocations and drops the tables' frees.
  -- AW_BYPASS = 1 also adds the OWT entries that the memory port allocated
  -- in the cycle before, which the plan's bypass does not name.
  SEARCH_BYPASS : 1;
  AW_BYPASS     : 1;

  -- Merging rules. MERGE_SET_HOLD = 1 holds an append behind an operation
  -- of its set in lookup to commit. FREE_SEES_APPEND = 1 keeps an MSHR that
  -- would free in the cycle a target is appended to it.
  MERGE_SET_HOLD   : 1;
  FREE_SEES_APPEND : 1;

  -- Replay port. SLOT_AHEAD = 1 fixes a target's ring slot at its pick as
  -- the list head plus the MSHR's targets in flight, and 0 as the head
  -- alone. WAIT_DROPS_LATER = 1 drops the other targets of a waiting MSHR
  -- from the read copy and the pick register. OFFER_REGISTERED = 1 offers
  -- an OWT entry from the valid bits of the cycle before, and 0 offers an
  -- entry in the cycle of its B, so its valid bit may never fall.
  SLOT_AHEAD       : 1;
  WAIT_DROPS_LATER : 1;
  OFFER_REGISTERED : 1;

  -- TWO_BEATS = 1 brings a fill in as two beats in two cycles, either of
  -- which can fail. The fill's targets are those held at the first beat.
  TWO_BEATS : 0;

  -- Line l holds value l at reset, op o writes NUM_LINES + o, and a way
  -- allocated for a fill holds JUNK until the fill arrives.
  JUNK : NUM_LINES + NUM_OPS;

type
  set_t    : 0 .. NUM_SETS - 1;
  way_t    : 0 .. NUM_WAYS - 1;
  line_t   : 0 .. NUM_LINES - 1;
  op_t     : 0 .. NUM_OPS - 1;
  count_t  : 0 .. 8;
  val_t    : 0 .. JUNK;
  mshr_t   : 0 .. NUM_MSHRS - 1;
  target_t : 0 .. NUM_TARGETS - 1;
  tcount_t : 0 .. NUM_TARGETS;
  ahead_t  : 0 .. 3;
  wbb_t    : 0 .. NUM_WBB - 1;
  owt_t    : 0 .. NUM_OWT - 1;

  arrival_t   : 0 .. 3 * NUM_LINES;
  choice_t    : 0 .. NUM_WAYS;
  mshr_mask_t : 0 .. (1 << NUM_MSHRS) - 1;
  err_t       : 0 .. NUM_MSHRS;
  wbb_mask_t  : 0 .. (1 << NUM_WBB) - 1;
  write_t     : 0 .. NUM_OWT;

  stage_t   : enum { LOOKUP, CHECK, DECIDE, COMMIT };
  kind_t    : enum { READ, WRITE_FULL, WRITE_PART };
  ostate_t  : enum { O_IDLE, O_QUEUED, O_PIPE, O_WAIT, O_DONE };
  outcome_t : enum { HIT, ALLOC, BYPASS, NOALLOC };
  step_t    : enum { S_NONE, S_READOUT, S_AW, S_W };

  -- What an operation in the pipeline is: a new request, a replay into a
  -- filled way, a read served from a fill, a target answered with the fill's
  -- error, an MSHR's invalidate after a fill error, or the first remaining
  -- target of an MSHR that re-arms it
  pkind_t : enum { P_REQ, P_REPLAY, P_SERVE, P_ERROR, P_INVAL, P_REARM };

  -- What the replay port carries, as the MSHR file names it
  rkind_t : enum { K_PRIMARY, K_MERGED, K_SERVED, K_ERROR, K_INVAL, K_REARM };

  -- M_FETCH and M_FORWARD wait for the fill, and M_BEAT for its second
  -- beat when fills come in two. M_LEAD completes the first
  -- lead targets (served from the fill, or answered SLVERR when err is set),
  -- M_REPLAY replays into the way, M_INVAL issues the invalidate and
  -- M_INVAL_WAIT waits for its commit, M_REARM issues the first remaining
  -- target and M_ARMING waits for its commit.
  mstate_t : enum { M_FREE, M_FETCH, M_FORWARD, M_BEAT, M_LEAD, M_REPLAY, M_INVAL, M_INVAL_WAIT,
                    M_REARM, M_ARMING };

  op_rec : record
    state  : ostate_t;
    kind   : kind_t;
    line   : line_t;
    merged : boolean;
  end;

  stage_rec : record
    valid   : boolean;
    line    : line_t;
    op      : op_t;
    pk      : pkind_t;
    mshr    : mshr_t;
    pinned  : boolean;
    pin     : wbb_t;
    hit     : boolean;
    way     : way_t;
    outcome : outcome_t;
    data    : val_t;
  end;

  way_rec : record
    valid : boolean;
    dirty : boolean;
    line  : line_t;
    data  : val_t;
  end;

  mshr_rec : record
    state  : mstate_t;
    line   : line_t;
    alloc  : boolean;
    way    : way_t;
    expect : val_t;
    fwd    : wbb_t;
    tgt    : array [target_t] of op_t;
    head   : target_t;
    count  : tcount_t;
    lead   : tcount_t;
    err    : boolean;
    fill   : val_t;
    held   : tcount_t;
    fwding : boolean;
    ahead   : ahead_t;
    waiting : boolean;
    req     : boolean;
    rkind   : rkind_t;
  end;

  -- One register of the replay port. The pick register holds a ring slot,
  -- the read copy and the replay register the target read from it.
  port_rec : record
    valid : boolean;
    mshr  : mshr_t;
    kind  : rkind_t;
    slot  : target_t;
    op    : op_t;
  end;

  port_stage_t : enum { PICK, COPY, REPLAY };

  wbb_rec : record
    valid   : boolean;
    around  : boolean;
    ready   : boolean;
    sent    : boolean;
    written : boolean;
    younger : boolean;
    line    : line_t;
    data    : val_t;
  end;

  owt_rec : record
    valid : boolean;
    line  : line_t;
    data  : val_t;
  end;

  -- Line checks of one line: what the issue stage needs from the tables
  search_rec : record
    mshr   : boolean;
    idx    : mshr_t;
    around : boolean;
    owt    : boolean;
    full   : boolean;
    newest : wbb_t;
  end;

  issue_rec : record
    valid  : boolean;
    merge  : boolean;
    pk     : pkind_t;
    op     : op_t;
    mshr   : mshr_t;
    pinned : boolean;
    pin    : wbb_t;
  end;

var
  ops       : array [op_t] of op_rec;
  pipe      : array [stage_t] of stage_rec;
  ways      : array [set_t] of array [way_t] of way_rec;
  mshrs     : array [mshr_t] of mshr_rec;
  wbb       : array [wbb_t] of wbb_rec;
  owt       : array [owt_t] of owt_rec;
  seen      : array [line_t] of search_rec;
  mem       : array [line_t] of val_t;
  golden    : array [line_t] of val_t;
  errs_left : 0 .. ERRORS;
  port      : array [port_stage_t] of port_rec;
  rr_next   : mshr_t;
  owt_was   : array [owt_t] of boolean;
  retired   : boolean;
  retired_line : line_t;

-- Helpers

function set_of(l : line_t) : set_t;
begin
  return l % NUM_SETS;
end;

function value_of(o : op_t) : val_t;
begin
  return NUM_LINES + o;
end;

function live_search(l : line_t) : search_rec;
var r : search_rec;
begin
  r.mshr   := false;
  r.around := false;
  r.owt    := false;
  r.full   := false;
  undefine r.idx;
  undefine r.newest;
  for m : mshr_t do
    if mshrs[m].state != M_FREE & mshrs[m].line = l then
      r.mshr := true;
      r.idx  := m;
    endif;
  endfor;
  for e : wbb_t do
    if wbb[e].valid & wbb[e].line = l then
      if wbb[e].around then
        r.around := true;
      elsif !exists f : wbb_t do
              f != e & wbb[f].valid & wbb[f].line = l & wbb[f].younger
            endexists then
        r.full   := true;
        r.newest := e;
      endif;
    endif;
  endfor;
  for k : owt_t do
    if owt[k].valid & owt[k].line = l then
      r.owt := true;
    endif;
  endfor;
  return r;
end;

function set_busy(s : set_t) : boolean;
begin
  return exists st : stage_t do
    pipe[st].valid & set_of(pipe[st].line) = s
  endexists;
end;

function needs_mshr(k : kind_t) : boolean;
begin
  return k = READ | k = WRITE_PART;
end;

function free_mshrs() : count_t;
var n : count_t;
begin
  n := 0;
  for m : mshr_t do
    if mshrs[m].state = M_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_wbbs() : count_t;
var n : count_t;
begin
  n := 0;
  for e : wbb_t do
    if !wbb[e].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Credits held by operations between issue and commit. A re-arm uses its
-- own MSHR but may evict or write around, so it holds a WBB credit.
function reserved_mshrs() : count_t;
var n : count_t;
begin
  n := 0;
  for st : stage_t do
    if pipe[st].valid & pipe[st].pk = P_REQ then
      if needs_mshr(ops[pipe[st].op].kind) then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function reserved_wbbs() : count_t;
var n : count_t;
begin
  n := 0;
  for st : stage_t do
    if pipe[st].valid & (pipe[st].pk = P_REQ | pipe[st].pk = P_REARM) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function pending(s : set_t; w : way_t) : boolean;
begin
  return exists m : mshr_t do
    mshrs[m].state != M_FREE & mshrs[m].alloc & set_of(mshrs[m].line) = s & mshrs[m].way = w
  endexists;
end;

function has_candidate(s : set_t) : boolean;
begin
  return exists w : way_t do !pending(s, w) endexists;
end;

function pinned(e : wbb_t) : boolean;
begin
  return
    (exists st : stage_t do pipe[st].valid & pipe[st].pinned & pipe[st].pin = e endexists) |
    (exists m : mshr_t do
       (mshrs[m].state = M_FORWARD | (mshrs[m].state = M_BEAT & mshrs[m].fwding)) &
       mshrs[m].fwd = e
     endexists);
end;

function owt_has_line(l : line_t) : boolean;
begin
  return exists k : owt_t do owt[k].valid & owt[k].line = l endexists;
end;

-- An OWT entry offered for the AW of this cycle. Without the registered
-- offer, an entry whose B comes in the same cycle is offered too.
function owt_offered(k : owt_t; write : write_t) : boolean;
begin
  if OFFER_REGISTERED = 1 then
    return !owt[k].valid & !owt_was[k];
  endif;
  return !owt[k].valid | write = k + 1;
end;

function owt_free(write : write_t) : boolean;
begin
  return exists k : owt_t do owt_offered(k, write) endexists;
end;

-- Issue checks of a new request, from the registered search only. With an
-- MSHR on its line it merges, if the list has room.
function issue_ok(o : op_t) : boolean;
var l : line_t;
begin
  if ops[o].state != O_QUEUED then
    return false;
  endif;
  l := ops[o].line;
  if (exists p : op_t do p < o & ops[p].state = O_QUEUED & ops[p].line = l endexists) then
    return false;
  endif;
  if seen[l].mshr then
    return (MERGE_SET_HOLD = 0 | !set_busy(set_of(l))) &
           mshrs[seen[l].idx].count < NUM_TARGETS;
  endif;
  return
    !set_busy(set_of(l)) &
    !seen[l].around & !seen[l].owt &
    (!needs_mshr(ops[o].kind) | free_mshrs() > reserved_mshrs()) &
    free_wbbs() > reserved_wbbs();
end;

-- Lists are rings of NUM_TARGETS slots, with the primary at the head
function slot_of(m : mshr_t; i : tcount_t) : target_t;
begin
  return (mshrs[m].head + i) % NUM_TARGETS;
end;

function list_at(m : mshr_t; i : tcount_t) : op_t;
begin
  return mshrs[m].tgt[slot_of(m, i)];
end;

-- Hold rule 4 from the live tables, which the tag pipeline applies to the
-- replay register
function write_held(l : line_t) : boolean;
var r : search_rec;
begin
  r := live_search(l);
  return r.around | r.owt;
end;

-- What an MSHR sends next, from its state
function sends(m : mshr_t) : boolean;
begin
  return mshrs[m].state = M_LEAD | mshrs[m].state = M_REPLAY | mshrs[m].state = M_INVAL |
         mshrs[m].state = M_REARM;
end;

function due_kind(m : mshr_t) : rkind_t;
begin
  switch mshrs[m].state
  case M_LEAD:
    if mshrs[m].err then
      return K_ERROR;
    else
      return K_SERVED;
    endif;
  case M_REPLAY:
    if ops[list_at(m, 0)].merged then
      return K_MERGED;
    else
      return K_PRIMARY;
    endif;
  case M_INVAL:
    return K_INVAL;
  else
    return K_REARM;
  endswitch;
end;

-- One more target of the kind in flight is due
function more_due(m : mshr_t) : boolean;
begin
  if !sends(m) then
    return false;
  endif;
  switch due_kind(m)
  case K_SERVED, K_ERROR:
    return mshrs[m].lead > mshrs[m].ahead;
  case K_MERGED:
    return mshrs[m].count > mshrs[m].ahead;
  else
    return false;
  endswitch;
end;

function pkind_of(k : rkind_t) : pkind_t;
begin
  switch k
  case K_PRIMARY, K_MERGED:
    return P_REPLAY;
  case K_SERVED:
    return P_SERVE;
  case K_ERROR:
    return P_ERROR;
  case K_INVAL:
    return P_INVAL;
  else
    return P_REARM;
  endswitch;
end;

function idle_port() : port_rec;
var r : port_rec;
begin
  r.valid := false;
  undefine r.mshr;
  undefine r.kind;
  undefine r.slot;
  undefine r.op;
  return r;
end;

function in_port(m : mshr_t) : ahead_t;
var n : ahead_t;
begin
  n := 0;
  for st : port_stage_t do
    if port[st].valid & port[st].mshr = m then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Round-robin pick over the registered request bits, leaving out the MSHR
-- in the pick register. NUM_MSHRS is no pick.
function pick_req(m : mshr_t) : boolean;
begin
  return mshrs[m].req & !(port[PICK].valid & port[PICK].mshr = m);
end;

function grant() : 0 .. NUM_MSHRS;
var g : 0 .. NUM_MSHRS;
begin
  g := NUM_MSHRS;
  for m : mshr_t do
    if g = NUM_MSHRS & m >= rr_next & pick_req(m) then
      g := m;
    endif;
  endfor;
  for m : mshr_t do
    if g = NUM_MSHRS & pick_req(m) then
      g := m;
    endif;
  endfor;
  return g;
end;

-- The replay register issues past every hold but the write holds, which
-- make it give way. A re-arm also needs a WBB credit.
function replay_fires() : boolean;
var l : line_t;
begin
  if !port[REPLAY].valid then
    return false;
  endif;
  l := mshrs[port[REPLAY].mshr].line;
  if write_held(l) | set_busy(set_of(l)) then
    return false;
  endif;
  if port[REPLAY].kind = K_REARM then
    return free_wbbs() > reserved_wbbs();
  endif;
  return true;
end;

-- Issue: replays first, then the oldest eligible request
function issue_pick() : issue_rec;
var r    : issue_rec;
    l    : line_t;
    live : search_rec;
begin
  r.valid  := false;
  r.merge  := false;
  r.pinned := false;
  r.pk     := P_REQ;
  undefine r.op;
  undefine r.mshr;
  undefine r.pin;
  if replay_fires() then
    r.valid := true;
    r.pk    := pkind_of(port[REPLAY].kind);
    r.mshr  := port[REPLAY].mshr;
    if r.pk != P_INVAL then
      r.op := port[REPLAY].op;
    endif;
    if r.pk = P_REARM then
      live := live_search(mshrs[r.mshr].line);
      r.pinned := live.full;
      if live.full then
        r.pin := live.newest;
      endif;
    endif;
  endif;
  for o : op_t do
    if !r.valid & issue_ok(o) then
      r.valid := true;
      r.op    := o;
      l := ops[o].line;
      if seen[l].mshr then
        r.merge := true;
        r.mshr  := seen[l].idx;
      else
        r.pinned := seen[l].full;
        if seen[l].full then
          r.pin := seen[l].newest;
        endif;
      endif;
    endif;
  endfor;
  return r;
end;

function wbb_step(e : wbb_t; write : write_t) : step_t;
begin
  if !wbb[e].valid then
    return S_NONE;
  elsif !wbb[e].ready then
    return S_READOUT;
  elsif !wbb[e].sent then
    if !wbb[e].younger & !owt_has_line(wbb[e].line) & owt_free(write) then
      return S_AW;
    else
      return S_NONE;
    endif;
  elsif !wbb[e].written then
    return S_W;
  else
    return S_NONE;
  endif;
end;

-- B comes after the last W beat
function b_ok(k : owt_t) : boolean;
begin
  return owt[k].valid &
         !exists e : wbb_t do
           wbb[e].valid & wbb[e].sent & !wbb[e].written & wbb[e].line = owt[k].line
         endexists;
end;

function fill_ok(m : mshr_t) : boolean;
begin
  return mshrs[m].state = M_FETCH |
         (mshrs[m].state = M_FORWARD & wbb[mshrs[m].fwd].valid & wbb[mshrs[m].fwd].ready) |
         mshrs[m].state = M_BEAT;
end;

function bit(mask : 0 .. 255; i : 0 .. 7) : boolean;
begin
  return ((mask >> i) & 1) = 1;
end;

function queued() : count_t;
var n : count_t;
begin
  n := 0;
  for o : op_t do
    if ops[o].state = O_QUEUED then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function quiet() : boolean;
begin
  return
    (forall o : op_t do ops[o].state = O_DONE endforall) &
    (forall st : stage_t do !pipe[st].valid endforall) &
    (forall m : mshr_t do mshrs[m].state = M_FREE endforall) &
    (forall e : wbb_t do !wbb[e].valid endforall) &
    (forall k : owt_t do !owt[k].valid endforall);
end;

-- Reads at the head of a list of n targets, ahead of the first write
function leading_reads(m : mshr_t; n : tcount_t) : tcount_t;
var r : tcount_t;
    stop : boolean;
begin
  r := 0;
  stop := false;
  for t : target_t do
    if !stop & t < n then
      if ops[list_at(m, t)].kind = READ then
        r := t + 1;
      else
        stop := true;
      endif;
    endif;
  endfor;
  return r;
end;

-- Arrival 0 is none, and a + 1 is line a / 3 with kind a % 3. Choice
-- NUM_WAYS is the bypass bit, and a lower value names the victim way.
function arrival_kind(a : arrival_t) : kind_t;
begin
  switch (a - 1) % 3
  case 0: return READ;
  case 1: return WRITE_FULL;
  else return WRITE_PART;
  endswitch;
end;

function arrival_line(a : arrival_t) : line_t;
begin
  return (a - 1) / 3;
end;

-- An operation in decide that takes a replacement decision
function deciding() : boolean;
begin
  return pipe[DECIDE].valid & !pipe[DECIDE].hit &
         (pipe[DECIDE].pk = P_REQ | pipe[DECIDE].pk = P_REARM);
end;

-- Every allowed set of choices leads to its own next state
function choices_ok(arrival : arrival_t; choice : choice_t; fills : mshr_mask_t;
                    err : err_t; steps : wbb_mask_t; write : write_t) : boolean;
var aws : 0 .. NUM_WBB;
    o   : op_t;
    s   : set_t;
begin
  if write != 0 then
    if !b_ok(write - 1) then
      return false;
    endif;
  endif;

  for m : mshr_t do
    if bit(fills, m) & !fill_ok(m) then
      return false;
    endif;
  endfor;
  if err != 0 then
    if errs_left = 0 | !bit(fills, err - 1) |
       !(mshrs[err - 1].state = M_FETCH | (mshrs[err - 1].state = M_BEAT & !mshrs[err - 1].fwding)) then
      return false;
    endif;
  endif;

  aws := 0;
  for e : wbb_t do
    if bit(steps, e) then
      if wbb_step(e, write) = S_NONE then
        return false;
      endif;
      if wbb_step(e, write) = S_AW then
        aws := aws + 1;
      endif;
    endif;
  endfor;
  if aws > 1 then
    return false;
  endif;

  if arrival != 0 then
    if !(exists p : op_t do ops[p].state = O_IDLE endexists) | queued() >= QUEUE_DEPTH then
      return false;
    endif;
  endif;

  if deciding() then
    o := pipe[DECIDE].op;
    s := set_of(pipe[DECIDE].line);
    if choice = NUM_WAYS then
      return ops[o].kind = READ;
    elsif has_candidate(s) then
      return !pending(s, choice);
    else
      return choice = 0;
    endif;
  endif;
  return choice = 0;
end;

-- Idle entries

procedure clear_stage(st : stage_t);
begin
  pipe[st].valid := false;
  undefine pipe[st].line;
  undefine pipe[st].op;
  undefine pipe[st].pk;
  undefine pipe[st].mshr;
  undefine pipe[st].pinned;
  undefine pipe[st].pin;
  undefine pipe[st].hit;
  undefine pipe[st].way;
  undefine pipe[st].outcome;
  undefine pipe[st].data;
end;

procedure clear_mshr(m : mshr_t);
begin
  assert mshrs[m].count = 0 "MSHR freed with targets left";
  mshrs[m].state := M_FREE;
  undefine mshrs[m].line;
  undefine mshrs[m].alloc;
  undefine mshrs[m].way;
  undefine mshrs[m].expect;
  undefine mshrs[m].fwd;
  undefine mshrs[m].tgt;
  undefine mshrs[m].lead;
  undefine mshrs[m].err;
  undefine mshrs[m].fill;
  undefine mshrs[m].held;
  undefine mshrs[m].fwding;
  mshrs[m].head := 0;
end;

procedure clear_wbb(e : wbb_t);
begin
  wbb[e].valid := false;
  undefine wbb[e].around;
  undefine wbb[e].ready;
  undefine wbb[e].sent;
  undefine wbb[e].written;
  undefine wbb[e].younger;
  undefine wbb[e].line;
  undefine wbb[e].data;
end;

-- The line stays for the cycle after the B, when the replay port reads it
procedure clear_owt(k : owt_t);
begin
  owt[k].valid := false;
  undefine owt[k].data;
end;

procedure finish(o : op_t);
begin
  ops[o].state := O_DONE;
  undefine ops[o].kind;
  undefine ops[o].line;
  undefine ops[o].merged;
end;

procedure pop_target(m : mshr_t);
begin
  assert mshrs[m].count > 0 "pop from an empty target list";
  undefine mshrs[m].tgt[mshrs[m].head];
  mshrs[m].head  := (mshrs[m].head + 1) % NUM_TARGETS;
  mshrs[m].count := mshrs[m].count - 1;
end;

procedure append(m : mshr_t; o : op_t);
begin
  assert mshrs[m].state != M_FREE "request appended to an MSHR that freed in the same cycle";
  assert mshrs[m].count < NUM_TARGETS "append to a full target list";
  mshrs[m].tgt[slot_of(m, mshrs[m].count)] := o;
  mshrs[m].count := mshrs[m].count + 1;
  ops[o].state  := O_WAIT;
  ops[o].merged := true;
end;

-- What follows a fill, an invalidate or a re-armed write: replay into the
-- way, start a new round with the first remaining target, or free
procedure next_round(m : mshr_t);
begin
  undefine mshrs[m].lead;
  undefine mshrs[m].err;
  undefine mshrs[m].fill;
  undefine mshrs[m].expect;
  undefine mshrs[m].fwd;
  if mshrs[m].count = 0 then
    clear_mshr(m);
  elsif mshrs[m].alloc then
    mshrs[m].state := M_REPLAY;
  else
    mshrs[m].state := M_REARM;
    undefine mshrs[m].way;
  endif;
end;

-- Every commit of one line comes in arrival order, and ops are numbered in
-- arrival order
procedure commit_order(o : op_t);
begin
  for p : op_t do
    if p < o & ops[p].state != O_DONE & ops[p].state != O_IDLE then
      if ops[p].line = ops[o].line & (ops[p].state != O_WAIT | ops[p].merged) then
        error "two accesses to one line committed out of arrival order";
      endif;
    endif;
  endfor;
end;

-- Start

procedure reset();
begin
  for o : op_t do
    ops[o].state := O_IDLE;
    undefine ops[o].kind;
    undefine ops[o].line;
    undefine ops[o].merged;
  endfor;
  for st : stage_t do
    clear_stage(st);
  endfor;
  for s : set_t do
    for w : way_t do
      ways[s][w].valid := false;
      ways[s][w].dirty := false;
      undefine ways[s][w].line;
      undefine ways[s][w].data;
    endfor;
  endfor;
  for m : mshr_t do
    mshrs[m].count   := 0;
    clear_mshr(m);
    mshrs[m].ahead   := 0;
    mshrs[m].waiting := false;
    mshrs[m].req     := false;
    undefine mshrs[m].rkind;
  endfor;
  for st : port_stage_t do
    port[st] := idle_port();
  endfor;
  rr_next := 0;
  retired := false;
  undefine retired_line;
  for e : wbb_t do
    clear_wbb(e);
  endfor;
  for k : owt_t do
    clear_owt(k);
    undefine owt[k].line;
    owt_was[k] := false;
  endfor;
  for l : line_t do
    seen[l] := live_search(l);
    mem[l]    := l;
    golden[l] := l;
  endfor;
  errs_left := ERRORS;
end;

startstate "reset"
begin
  reset();
end;

-- Clock edge

ruleset arrival : arrival_t; choice : choice_t; fills : mshr_mask_t; err : err_t;
        steps : wbb_mask_t; write : write_t do
  rule "clock"
    choices_ok(arrival, choice, fills, err, steps, write) & !quiet()
  ==>
  var iss       : issue_rec;
      live      : search_rec;
      old_seen  : array [line_t] of search_rec;
      base      : array [mshr_t] of tcount_t;
      step      : array [wbb_t] of step_t;
      new_owt   : array [owt_t] of boolean;
      offered   : array [owt_t] of boolean;
      look_hit  : boolean;
      look_way  : way_t;
      outcome   : outcome_t;
      commit_m  : mshr_t;
      commit_e  : wbb_t;
      got_m     : boolean;
      got_e     : boolean;
      o         : op_t;
      m         : mshr_t;
      l         : line_t;
      s         : set_t;
      w         : way_t;
      k         : owt_t;
      data      : val_t;
      failed    : boolean;
      st        : stage_rec;
      fire      : boolean;
      wait_now  : boolean;
      replay_free : boolean;
      copy_drop : boolean;
      copy_move : boolean;
      copy_free : boolean;
      pick_drop : boolean;
      pick_move : boolean;
      pick_free : boolean;
      pick_now  : boolean;
      g         : 0 .. NUM_MSHRS;
      next_port : array [port_stage_t] of port_rec;
      next_ahead : array [mshr_t] of 0 .. 4;
      next_wait : array [mshr_t] of boolean;
      next_req  : array [mshr_t] of boolean;
      next_kind : array [mshr_t] of rkind_t;
      next_was  : array [owt_t] of boolean;
      filled    : array [mshr_t] of boolean;
      appended  : array [mshr_t] of 0 .. 1;
      fallen    : 0 .. NUM_OWT;
      fall_line : line_t;
  begin
    -- Everything below up to the table updates reads the current state only

    iss := issue_pick();
    fire := iss.valid & iss.pk != P_REQ;

    -- A replay leaves the port in list order, of the kind its MSHR sends now
    if fire then
      m := iss.mshr;
      assert mshrs[m].state != M_FREE & !mshrs[m].waiting "a replay issued for a free or waiting MSHR";
      switch port[REPLAY].kind
      case K_PRIMARY:
        assert mshrs[m].state = M_REPLAY & !ops[list_at(m, 0)].merged "primary replay that is not due";
      case K_MERGED:
        assert mshrs[m].state = M_REPLAY & ops[list_at(m, 0)].merged "replay into the way that is not due";
      case K_SERVED:
        assert mshrs[m].state = M_LEAD & !mshrs[m].err "served read that is not due";
      case K_ERROR:
        assert mshrs[m].state = M_LEAD & mshrs[m].err "error completion that is not due";
      case K_INVAL:
        assert mshrs[m].state = M_INVAL "invalidate that is not due";
      case K_REARM:
        assert mshrs[m].state = M_REARM "re-arm that is not due";
      endswitch;
      if port[REPLAY].kind != K_INVAL then
        assert mshrs[m].count > 0 & iss.op = list_at(m, 0) "replay issued out of list order";
      endif;
    endif;

    -- Replay port moves and drops
    wait_now    := port[REPLAY].valid & write_held(mshrs[port[REPLAY].mshr].line);
    replay_free := !port[REPLAY].valid | fire | wait_now;
    copy_drop   := wait_now & WAIT_DROPS_LATER = 1 & port[COPY].valid &
                   port[COPY].mshr = port[REPLAY].mshr;
    copy_move   := port[COPY].valid & !copy_drop & replay_free;
    copy_free   := !port[COPY].valid | copy_move | copy_drop;
    pick_drop   := wait_now & WAIT_DROPS_LATER = 1 & port[PICK].valid &
                   port[PICK].mshr = port[REPLAY].mshr;
    pick_move   := port[PICK].valid & !pick_drop & copy_free;
    pick_free   := !port[PICK].valid | pick_move | pick_drop;
    g           := grant();
    pick_now    := g != NUM_MSHRS & pick_free;
    if pick_now & wait_now then
      pick_now := g != port[REPLAY].mshr;
    endif;

    next_port := port;
    if copy_move then
      next_port[REPLAY] := port[COPY];
    elsif fire | wait_now then
      next_port[REPLAY] := idle_port();
    endif;

    -- The target RAM is read from the pick register alone
    if pick_move then
      m := port[PICK].mshr;
      next_port[COPY] := port[PICK];
      undefine next_port[COPY].slot;
      if port[PICK].kind = K_INVAL then
        undefine next_port[COPY].op;
      else
        assert (port[PICK].slot + NUM_TARGETS - mshrs[m].head) % NUM_TARGETS < mshrs[m].count
               "target read outside its list";
        if iss.valid & iss.merge then
          if iss.mshr = m then
            assert slot_of(m, mshrs[m].count) != port[PICK].slot "one target row read and written in one cycle";
          endif;
        endif;
        next_port[COPY].op := mshrs[m].tgt[port[PICK].slot];
      endif;
    elsif copy_move | copy_drop then
      next_port[COPY] := idle_port();
    endif;

    if pick_now then
      assert mshrs[g].state != M_FREE "a free MSHR picked";
      next_port[PICK].valid := true;
      next_port[PICK].mshr  := g;
      next_port[PICK].kind  := mshrs[g].rkind;
      next_port[PICK].slot  := slot_of(g, SLOT_AHEAD * mshrs[g].ahead);
      undefine next_port[PICK].op;
    elsif pick_move | pick_drop then
      next_port[PICK] := idle_port();
    endif;

    -- Targets in flight, waiting marks and request bits, from the current
    -- state. A fill that is done overrides the request bit below.
    for x : mshr_t do
      if wait_now & port[REPLAY].mshr = x then
        next_ahead[x] := 0;
        next_wait[x]  := true;
      else
        next_ahead[x] := mshrs[x].ahead;
        if fire then
          if iss.mshr = x then
            next_ahead[x] := next_ahead[x] - 1;
          endif;
        endif;
        next_wait[x] := mshrs[x].waiting & !(retired & mshrs[x].line = retired_line);
      endif;
      if pick_now & g = x then
        next_ahead[x] := next_ahead[x] + 1;
      endif;
      if mshrs[x].state = M_FREE then
        next_wait[x] := false;
      endif;

      next_req[x] := mshrs[x].state != M_FREE & !mshrs[x].waiting &
                     !(wait_now & port[REPLAY].mshr = x);
      if next_req[x] then
        if mshrs[x].ahead = 0 then
          next_req[x] := sends(x);
        else
          next_req[x] := more_due(x);
        endif;
      endif;
      if next_req[x] then
        next_kind[x] := due_kind(x);
      else
        undefine next_kind[x];
      endif;
      filled[x]   := false;
      appended[x] := 0;
    endfor;

    -- OWT retirement, seen from the valid bits of the cycle before
    fallen := 0;
    undefine fall_line;
    for x : owt_t do
      next_was[x] := owt[x].valid;
      if owt_was[x] & !owt[x].valid then
        fallen    := fallen + 1;
        fall_line := owt[x].line;
      endif;
    endfor;
    assert fallen <= 1 "two OWT entries retired in one cycle";

    -- The registered checks must agree with the tables as they are now
    if iss.valid then
      if iss.pk = P_INVAL then
        l := mshrs[iss.mshr].line;
      else
        l := ops[iss.op].line;
      endif;
      live := live_search(l);
      if iss.merge then
        assert live.mshr & live.idx = iss.mshr "request appended to an MSHR that no longer holds its line";
      elsif iss.pk = P_REQ then
        assert !live.mshr "request issued while an MSHR holds its line";
      endif;
      if !iss.merge then
        assert !live.around "request issued while a write-around of its line is buffered";
        assert !live.owt "request issued while a write of its line is outstanding";
      endif;
      if !iss.merge & (iss.pk = P_REQ | iss.pk = P_REARM) then
        assert iss.pinned = live.full "request issued with a stale forward match";
        if live.full then
          assert iss.pin = live.newest "request pinned an entry other than the newest of its line";
        endif;
      endif;
    endif;

    -- Lookup reads the tags
    if pipe[LOOKUP].valid then
      l := pipe[LOOKUP].line;
      look_hit := false;
      undefine look_way;
      for x : way_t do
        if ways[set_of(l)][x].valid & ways[set_of(l)][x].line = l then
          look_hit := true;
          look_way := x;
        endif;
      endfor;
    endif;

    -- Decide sees the pending ways of this cycle
    if pipe[DECIDE].valid then
      if pipe[DECIDE].hit | !(pipe[DECIDE].pk = P_REQ | pipe[DECIDE].pk = P_REARM |
                              pipe[DECIDE].pk = P_REPLAY) then
        outcome := HIT;
      elsif pipe[DECIDE].pk = P_REPLAY then
        error "a replay missed its filled way";
      elsif choice = NUM_WAYS & deciding() then
        outcome := BYPASS;
      elsif has_candidate(set_of(pipe[DECIDE].line)) then
        outcome := ALLOC;
      else
        outcome := NOALLOC;
      endif;
    endif;

    -- Entries for the commit stage: the ones its credits reserved
    got_m := false;
    got_e := false;
    for x : mshr_t do
      if !got_m & mshrs[x].state = M_FREE then
        got_m    := true;
        commit_m := x;
      endif;
    endfor;
    for e : wbb_t do
      if !got_e & !wbb[e].valid then
        got_e    := true;
        commit_e := e;
      endif;
    endfor;

    for e : wbb_t do
      if bit(steps, e) then
        step[e] := wbb_step(e, write);
      else
        step[e] := S_NONE;
      endif;
    endfor;

    for x : line_t do
      old_seen[x] := live_search(x);
    endfor;

    -- Table updates. An append lands first, so that a fill or a free in
    -- the same cycle sees it, but the fill completes only the targets that
    -- were held before it.
    for x : mshr_t do
      if mshrs[x].state != M_FREE then
        base[x] := mshrs[x].count;
      else
        base[x] := 0;
      endif;
    endfor;
    if iss.valid & iss.merge then
      appended[iss.mshr] := 1;
    endif;
    if iss.valid & iss.merge & FREE_SEES_APPEND = 1 then
      append(iss.mshr, iss.op);
    endif;

    -- Fills and forwards
    for x : mshr_t do
      if bit(fills, x) then
        l := mshrs[x].line;
        o := list_at(x, 0);
        assert base[x] > 0 "fill for an MSHR with no targets";
        if mshrs[x].state = M_BEAT then
          data := mshrs[x].fill;
        elsif mshrs[x].state = M_FORWARD then
          assert wbb[mshrs[x].fwd].valid & wbb[mshrs[x].fwd].line = l "forward from an entry of another line";
          data := wbb[mshrs[x].fwd].data;
        else
          data := mem[l];
        endif;
        failed := err = x + 1;
        if failed then
          errs_left := errs_left - 1;
        endif;
      endif;

      if bit(fills, x) & TWO_BEATS = 1 & mshrs[x].state != M_BEAT then
        -- First of two beats: the fill's targets are fixed now
        mshrs[x].held   := base[x];
        mshrs[x].fill   := data;
        mshrs[x].err    := failed;
        mshrs[x].fwding := mshrs[x].state = M_FORWARD;
        if mshrs[x].state != M_FORWARD then
          undefine mshrs[x].fwd;
        endif;
        mshrs[x].state  := M_BEAT;
      elsif bit(fills, x) then
        filled[x] := true;
        if mshrs[x].state = M_BEAT then
          base[x] := mshrs[x].held;
          failed  := failed | mshrs[x].err;
          undefine mshrs[x].held;
          undefine mshrs[x].fwding;
        endif;
        if failed then
          -- The primary takes SLVERR from the fill, and the other targets
          -- held at its first beat complete with SLVERR in order
          finish(o);
          pop_target(x);
          mshrs[x].lead := base[x] - 1;
          mshrs[x].err  := true;
          undefine mshrs[x].expect;
          undefine mshrs[x].fwd;
          if mshrs[x].lead > 0 then
            mshrs[x].state := M_LEAD;
          elsif mshrs[x].alloc then
            mshrs[x].state := M_INVAL;
          else
            next_round(x);
          endif;
        else
          if mshrs[x].alloc then
            w := mshrs[x].way;
            assert ways[set_of(l)][w].valid & ways[set_of(l)][w].line = l "fill into a way that lost its line";
            assert !ways[set_of(l)][w].dirty "fill over a dirty line";
            ways[set_of(l)][w].data := data;
          endif;
          if ops[o].kind = READ then
            assert data = mshrs[x].expect "read miss returned a value other than the last write before it";
            finish(o);
            pop_target(x);
            base[x] := base[x] - 1;
          endif;
          if mshrs[x].alloc then
            next_round(x);
          else
            -- The reads ahead of the first write are served from this fill
            mshrs[x].lead := leading_reads(x, base[x]);
            if mshrs[x].lead > 0 then
              mshrs[x].state := M_LEAD;
              mshrs[x].err   := false;
              mshrs[x].fill  := data;
              undefine mshrs[x].expect;
              undefine mshrs[x].fwd;
            else
              next_round(x);
            endif;
          endif;
        endif;
      endif;
    endfor;

    if iss.valid & iss.merge & FREE_SEES_APPEND = 0 then
      append(iss.mshr, iss.op);
    endif;

    -- A fill that is done sets its request bit from the state it leaves,
    -- without the append of this cycle
    for x : mshr_t do
      if filled[x] then
        next_req[x] := sends(x) & !mshrs[x].waiting;
        if next_req[x] & (mshrs[x].state = M_REPLAY | mshrs[x].state = M_REARM) then
          next_req[x] := mshrs[x].count > appended[x] | due_kind(x) = K_PRIMARY;
        endif;
        if next_req[x] then
          next_kind[x] := due_kind(x);
        else
          undefine next_kind[x];
        endif;
      endif;
    endfor;

    -- Memory takes the write and answers B
    for x : owt_t do
      offered[x] := owt_offered(x, write);
      new_owt[x] := false;
      if write = x + 1 then
        l := owt[x].line;
        assert owt[x].data != JUNK "unfilled data written back";
        assert owt[x].data > mem[l] "writebacks of one line reached memory out of commit order";
        mem[l] := owt[x].data;
        clear_owt(x);
      endif;
    endfor;

    -- Writeback buffer: readout, AW, W
    for e : wbb_t do
      switch step[e]
      case S_READOUT:
        wbb[e].ready := true;
      case S_AW:
        k := 0;
        for x : owt_t do
          if offered[x] then
            k := x;
          endif;
        endfor;
        owt[k].valid := true;
        owt[k].line  := wbb[e].line;
        owt[k].data  := wbb[e].data;
        new_owt[k]   := true;
        wbb[e].sent  := true;
      case S_W:
        wbb[e].written := true;
      endswitch;
    endfor;

    -- Commit
    if pipe[COMMIT].valid then
      st := pipe[COMMIT];
      l  := st.line;
      s  := set_of(l);
      if st.pk != P_INVAL then
        o := st.op;
        commit_order(o);
      endif;

      switch st.pk
      case P_SERVE:
        assert st.data = golden[l] "read served from a fill returned a value other than the last write before it";
        finish(o);

      case P_ERROR:
        finish(o);

      case P_INVAL:
        m := st.mshr;
        assert mshrs[m].state = M_INVAL_WAIT "invalidate commit for an MSHR that did not send it";
        for x : way_t do
          if ways[s][x].valid & ways[s][x].line = mshrs[m].line then
            assert !ways[s][x].dirty "fill error invalidates a dirty line";
            ways[s][x].valid := false;
            ways[s][x].dirty := false;
            undefine ways[s][x].line;
            undefine ways[s][x].data;
          endif;
        endfor;
        -- targets appended since the error start a new round
        mshrs[m].alloc := false;
        next_round(m);

      else
        switch st.outcome
        case HIT:
          assert st.pk != P_REARM "a re-armed target hit";
          w := st.way;
          assert ways[s][w].valid & ways[s][w].line = l "hit way lost its line before commit";
          if ops[o].kind = READ then
            assert ways[s][w].data = golden[l] "read hit returned a value other than the last write before it";
          else
            ways[s][w].dirty := true;
            ways[s][w].data  := value_of(o);
            golden[l] := value_of(o);
          endif;
          finish(o);

        case ALLOC:
          w := st.way;
          assert !pending(s, w) "victim way has a fill pending";
          if ways[s][w].valid & ways[s][w].dirty then
            assert got_e "dirty victim without a WBB entry";
            wbb[commit_e].valid   := true;
            wbb[commit_e].around  := false;
            wbb[commit_e].ready   := false;
            wbb[commit_e].sent    := false;
            wbb[commit_e].written := false;
            wbb[commit_e].line    := ways[s][w].line;
            wbb[commit_e].data    := ways[s][w].data;
            wbb[commit_e].younger := exists f : wbb_t do
              f != commit_e & wbb[f].valid & wbb[f].line = ways[s][w].line
            endexists;
          endif;
          ways[s][w].valid := true;
          ways[s][w].line  := l;
          if ops[o].kind = WRITE_FULL then
            ways[s][w].dirty := true;
            ways[s][w].data  := value_of(o);
            golden[l] := value_of(o);
            finish(o);
          else
            ways[s][w].dirty := false;
            ways[s][w].data  := JUNK;
          endif;

        case NOALLOC:
          if ops[o].kind != READ then
            assert got_e "write-around without a WBB entry";
            wbb[commit_e].valid   := true;
            wbb[commit_e].around  := true;
            wbb[commit_e].ready   := false;
            wbb[commit_e].sent    := false;
            wbb[commit_e].written := false;
            wbb[commit_e].line    := l;
            wbb[commit_e].data    := value_of(o);
            wbb[commit_e].younger := exists f : wbb_t do
              f != commit_e & wbb[f].valid & wbb[f].line = l
            endexists;
            golden[l] := value_of(o);
            finish(o);
          endif;

        case BYPASS:
        endswitch;

        -- A re-armed MSHR keeps its remaining targets. When its first target
        -- finished at commit, the rest replay into the new way or start the
        -- next round.
        if st.pk = P_REARM then
          m := st.mshr;
          assert mshrs[m].state = M_ARMING "re-arm commit for an MSHR that did not send it";
          if ops[o].state = O_DONE then
            pop_target(m);
            if st.outcome = ALLOC then
              mshrs[m].alloc := true;
              mshrs[m].way   := st.way;
            else
              mshrs[m].alloc := false;
            endif;
            next_round(m);
          endif;
        endif;

        -- Misses that fetch get an MSHR, or re-arm their own
        if ops[o].state != O_DONE then
          if st.pk = P_REARM then
            m := st.mshr;
          else
            assert got_m "miss without an MSHR";
            m := commit_m;
            mshrs[m].line   := l;
            mshrs[m].tgt[mshrs[m].head] := o;
            mshrs[m].count  := 1;
          endif;
          ops[o].merged := false;
          mshrs[m].alloc := st.outcome = ALLOC;
          if st.outcome = ALLOC then
            mshrs[m].way := st.way;
          else
            undefine mshrs[m].way;
          endif;
          if ops[o].kind = READ then
            mshrs[m].expect := golden[l];
          else
            undefine mshrs[m].expect;
          endif;
          if st.pinned then
            mshrs[m].state := M_FORWARD;
            mshrs[m].fwd   := st.pin;
          else
            assert !(exists f : wbb_t do wbb[f].valid & wbb[f].line = l endexists) &
                   !owt_has_line(l)
                   "read sent to memory while a write of its line is outstanding";
            mshrs[m].state := M_FETCH;
            undefine mshrs[m].fwd;
          endif;
          ops[o].state := O_WAIT;
        endif;
      endswitch;
    endif;

    -- Stages advance
    clear_stage(COMMIT);
    if pipe[DECIDE].valid then
      pipe[COMMIT] := pipe[DECIDE];
      pipe[COMMIT].outcome := outcome;
      if outcome = ALLOC then
        pipe[COMMIT].way := choice;
      elsif outcome != HIT then
        undefine pipe[COMMIT].way;
      endif;
    endif;
    pipe[DECIDE] := pipe[CHECK];
    pipe[CHECK] := pipe[LOOKUP];
    if pipe[CHECK].valid then
      pipe[CHECK].hit := look_hit;
      if look_hit then
        pipe[CHECK].way := look_way;
      endif;
    endif;
    clear_stage(LOOKUP);

    -- Issue into the pipeline. An MSHR's replays, served reads and error
    -- completions leave its list at issue, and it frees after the last.
    if iss.valid & !iss.merge then
      pipe[LOOKUP].valid := true;
      if iss.pk = P_INVAL then
        pipe[LOOKUP].line := mshrs[iss.mshr].line;
      else
        pipe[LOOKUP].line := ops[iss.op].line;
        pipe[LOOKUP].op   := iss.op;
      endif;
      pipe[LOOKUP].pk     := iss.pk;
      pipe[LOOKUP].pinned := iss.pinned;
      if iss.pinned then
        pipe[LOOKUP].pin := iss.pin;
      endif;
      if iss.pk != P_REQ then
        pipe[LOOKUP].mshr := iss.mshr;
        m := iss.mshr;
      endif;
      switch iss.pk
      case P_REQ:
        ops[iss.op].state := O_PIPE;
      case P_REPLAY:
        ops[iss.op].state := O_PIPE;
        pop_target(m);
        if mshrs[m].count = 0 then
          clear_mshr(m);
        endif;
      case P_SERVE, P_ERROR:
        ops[iss.op].state := O_PIPE;
        if iss.pk = P_SERVE then
          pipe[LOOKUP].data := mshrs[m].fill;
        endif;
        pop_target(m);
        mshrs[m].lead := mshrs[m].lead - 1;
        if mshrs[m].lead = 0 then
          if mshrs[m].err & mshrs[m].alloc then
            mshrs[m].state := M_INVAL;
            undefine mshrs[m].lead;
            undefine mshrs[m].fill;
          else
            next_round(m);
          endif;
        endif;
      case P_INVAL:
        mshrs[m].state := M_INVAL_WAIT;
        undefine mshrs[m].err;
      case P_REARM:
        ops[iss.op].state := O_PIPE;
        mshrs[m].state := M_ARMING;
      endswitch;
    endif;

    -- Arrival
    if arrival != 0 then
      got_m := false;
      for p : op_t do
        if !got_m & ops[p].state = O_IDLE then
          got_m := true;
          ops[p].state  := O_QUEUED;
          ops[p].kind   := arrival_kind(arrival);
          ops[p].line   := arrival_line(arrival);
          ops[p].merged := false;
        endif;
      endfor;
    endif;

    -- A data entry frees in the cycle its W burst is done and no pin is
    -- left, counting the pin of this cycle's issue
    for e : wbb_t do
      if wbb[e].valid then
        if wbb[e].written & !pinned(e) then
          for f : wbb_t do
            if f != e & wbb[f].valid & wbb[f].line = wbb[e].line then
              wbb[f].younger := false;
            endif;
          endfor;
          clear_wbb(e);
        endif;
      endif;
    endfor;

    -- Registered search
    for x : line_t do
      if SEARCH_BYPASS = 1 then
        seen[x] := live_search(x);
        if AW_BYPASS = 0 & owt_has_line(x) &
           forall y : owt_t do (owt[y].valid & owt[y].line = x) -> new_owt[y] endforall then
          seen[x].owt := false;
        endif;
      else
        seen[x] := old_seen[x];
      endif;
    endfor;

    -- Replay port, counts in flight and request bits
    port := next_port;
    if pick_now then
      rr_next := (g + 1) % NUM_MSHRS;
    endif;
    for x : mshr_t do
      if mshrs[x].state = M_FREE then
        assert next_ahead[x] = 0 & !next_req[x] & !next_wait[x]
               "an MSHR freed with a target in the replay port or while waiting";
      endif;
      mshrs[x].ahead   := next_ahead[x];
      mshrs[x].waiting := next_wait[x];
      mshrs[x].req     := next_req[x];
      if next_req[x] then
        mshrs[x].rkind := next_kind[x];
      else
        undefine mshrs[x].rkind;
      endif;
    endfor;

    -- Retirement register. A line is kept for the cycle after its B.
    retired := fallen > 0;
    if fallen > 0 then
      retired_line := fall_line;
    else
      undefine retired_line;
    endif;
    for x : owt_t do
      owt_was[x] := next_was[x];
      if !owt[x].valid & !owt_was[x] then
        undefine owt[x].line;
      endif;
    endfor;
  end;
end;

-- Every request has finished: start again, so that only a hang stutters
rule "quiescent"
  quiet()
==>
begin
  reset();
end;

-- Properties

invariant "one MSHR per line"
  forall m : mshr_t do
    forall n : mshr_t do
      (m != n & mshrs[m].state != M_FREE & mshrs[n].state != M_FREE) -> mshrs[m].line != mshrs[n].line
    endforall
  endforall;

invariant "a live MSHR holds targets, or is about its invalidate"
  forall m : mshr_t do
    (mshrs[m].state != M_FREE & mshrs[m].state != M_INVAL & mshrs[m].state != M_INVAL_WAIT) ->
      mshrs[m].count > 0
  endforall;

invariant "every waiting request is a target of the MSHR of its line"
  forall o : op_t do
    ops[o].state = O_WAIT ->
      exists m : mshr_t do
        mshrs[m].state != M_FREE & mshrs[m].line = ops[o].line &
        exists t : target_t do t < mshrs[m].count & list_at(m, t) = o endexists
      endexists
  endforall;

invariant "the targets in flight of an MSHR are those in the replay port"
  forall m : mshr_t do
    mshrs[m].ahead = in_port(m)
  endforall;

invariant "the replay port holds live MSHRs that are not waiting"
  forall st : port_stage_t do
    port[st].valid -> (mshrs[port[st].mshr].state != M_FREE & !mshrs[port[st].mshr].waiting)
  endforall;

invariant "one outstanding write per line at memory"
  forall j : owt_t do
    forall k : owt_t do
      (j != k & owt[j].valid & owt[k].valid) -> owt[j].line != owt[k].line
    endforall
  endforall;

invariant "a forward reads a live entry of its line"
  forall m : mshr_t do
    mshrs[m].state = M_FORWARD ->
      (wbb[mshrs[m].fwd].valid & wbb[mshrs[m].fwd].line = mshrs[m].line & !wbb[mshrs[m].fwd].around)
  endforall;

invariant "a pending way keeps its line"
  forall m : mshr_t do
    (mshrs[m].state != M_FREE & mshrs[m].alloc) ->
      (ways[set_of(mshrs[m].line)][mshrs[m].way].valid &
       ways[set_of(mshrs[m].line)][mshrs[m].way].line = mshrs[m].line)
  endforall;

invariant "memory and cache agree with the last write when quiet"
  quiet() ->
  forall l : line_t do
    forall w : way_t do
      (ways[set_of(l)][w].valid & ways[set_of(l)][w].line = l) ->
        (ways[set_of(l)][w].data = golden[l] & (ways[set_of(l)][w].dirty | mem[l] = golden[l]))
    endforall &
    ((!exists w : way_t do ways[set_of(l)][w].valid & ways[set_of(l)][w].line = l endexists) ->
      mem[l] = golden[l])
  endforall;

-- Cases the default run must reach

cover "a read served from a fill commits"
  pipe[COMMIT].valid & pipe[COMMIT].pk = P_SERVE;

cover "a re-armed target commits"
  pipe[COMMIT].valid & pipe[COMMIT].pk = P_REARM;

cover "a merged target replays into its filled way"
  pipe[COMMIT].valid & pipe[COMMIT].pk = P_REPLAY;

cover "a merged target completes with the fill's error"
  pipe[COMMIT].valid & pipe[COMMIT].pk = P_ERROR;

cover "an invalidate commits with a target appended after the error"
  pipe[COMMIT].valid & pipe[COMMIT].pk = P_INVAL & mshrs[pipe[COMMIT].mshr].count > 0;

cover "a request waits on a full target list"
  exists o : op_t do
    ops[o].state = O_QUEUED & seen[ops[o].line].mshr & mshrs[seen[ops[o].line].idx].count = NUM_TARGETS
  endexists;

cover "a replay gives way"
  exists m : mshr_t do mshrs[m].waiting endexists;

cover "an OWT retirement releases a waiting MSHR"
  exists m : mshr_t do mshrs[m].waiting & retired & mshrs[m].line = retired_line endexists;
