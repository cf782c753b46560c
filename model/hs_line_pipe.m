-- Cycle-by-cycle model of one tag-pipeline bank and the line tables it reads.
--
-- Requests wait in the bank queue, issue past the same-set hold and the line
-- checks, and commit four cycles later, where they write tags and allocate
-- MSHRs and WBB entries. The line checks read a registered search of the
-- MSHR, WBB and OWT tables, one cycle old, which a bypass corrects with the
-- commit stage's allocations and the tables' frees. One rule is the clock
-- edge: its ruleset parameters are the environment's choices for the cycle,
-- and it computes every next-state value from the current state.
--
-- Left out, because they cannot change the line checks at this size or are
-- covered by the message model: the second bank and the one-prediction rule,
-- the tag SRAM's single port and the data-queue credits, partition masks,
-- tag ECC, fill and write errors and the fill invalidate, MSHR merging (not
-- built: a request to a line with an MSHR waits), the order of responses per
-- ID, and the replacement policy (the victim and the bypass bit are free
-- choices). Data is the number of the write that produced it, and any write
-- sets the whole line.

const
  NUM_SETS    : 1;
  NUM_WAYS    : 1;
  NUM_LINES   : 2;
  NUM_OPS     : 3;
  QUEUE_DEPTH : 2;
  NUM_MSHRS   : 2;
  NUM_WBB     : 2;
  NUM_OWT     : 2;

  -- Search correction. SEARCH_BYPASS = 0 leaves the registered search alone,
  -- 1 adds the commit stage's allocations and drops the tables' frees.
  -- AW_BYPASS = 1 also adds the OWT entries that the memory port allocated
  -- in the cycle before, which the plan's bypass does not name.
  SEARCH_BYPASS : 1;
  AW_BYPASS     : 1;

  -- Line l holds value l at reset, op o writes NUM_LINES + o, and a way
  -- allocated for a fill holds JUNK until the fill arrives.
  JUNK : NUM_LINES + NUM_OPS;

type
  set_t   : 0 .. NUM_SETS - 1;
  way_t   : 0 .. NUM_WAYS - 1;
  line_t  : 0 .. NUM_LINES - 1;
  op_t    : 0 .. NUM_OPS - 1;
  count_t : 0 .. 8;
  val_t   : 0 .. JUNK;
  mshr_t  : 0 .. NUM_MSHRS - 1;
  wbb_t   : 0 .. NUM_WBB - 1;
  owt_t   : 0 .. NUM_OWT - 1;

  arrival_t   : 0 .. 3 * NUM_LINES;
  choice_t    : 0 .. NUM_WAYS;
  mshr_mask_t : 0 .. (1 << NUM_MSHRS) - 1;
  wbb_mask_t  : 0 .. (1 << NUM_WBB) - 1;
  owt_mask_t  : 0 .. (1 << NUM_OWT) - 1;

  stage_t   : enum { LOOKUP, CHECK, DECIDE, COMMIT };
  kind_t    : enum { READ, WRITE_FULL, WRITE_PART };
  ostate_t  : enum { O_IDLE, O_QUEUED, O_PIPE, O_WAIT, O_DONE };
  mstate_t  : enum { M_FREE, M_FETCH, M_FORWARD, M_REPLAY };
  outcome_t : enum { HIT, ALLOC, BYPASS, NOALLOC };
  step_t    : enum { S_NONE, S_READOUT, S_AW, S_W };

  op_rec : record
    state : ostate_t;
    kind  : kind_t;
    line  : line_t;
  end;

  stage_rec : record
    valid   : boolean;
    op      : op_t;
    replay  : boolean;
    pinned  : boolean;
    pin     : wbb_t;
    hit     : boolean;
    way     : way_t;
    outcome : outcome_t;
  end;

  way_rec : record
    valid : boolean;
    dirty : boolean;
    line  : line_t;
    data  : val_t;
  end;

  mshr_rec : record
    state   : mstate_t;
    line    : line_t;
    alloc   : boolean;
    way     : way_t;
    primary : op_t;
    expect  : val_t;
    fwd     : wbb_t;
  end;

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
    around : boolean;
    owt    : boolean;
    full   : boolean;
    newest : wbb_t;
  end;

  issue_rec : record
    valid  : boolean;
    replay : boolean;
    op     : op_t;
    mshr   : mshr_t;
    pinned : boolean;
    pin    : wbb_t;
  end;

var
  ops    : array [op_t] of op_rec;
  pipe   : array [stage_t] of stage_rec;
  ways   : array [set_t] of array [way_t] of way_rec;
  mshrs  : array [mshr_t] of mshr_rec;
  wbb    : array [wbb_t] of wbb_rec;
  owt    : array [owt_t] of owt_rec;
  seen   : array [line_t] of search_rec;
  mem    : array [line_t] of val_t;
  golden : array [line_t] of val_t;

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
  undefine r.newest;
  for m : mshr_t do
    if mshrs[m].state != M_FREE & mshrs[m].line = l then
      r.mshr := true;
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
    pipe[st].valid & set_of(ops[pipe[st].op].line) = s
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

-- Credits held by operations between issue and commit
function reserved_mshrs() : count_t;
var n : count_t;
begin
  n := 0;
  for st : stage_t do
    if pipe[st].valid & !pipe[st].replay then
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
    if pipe[st].valid & !pipe[st].replay then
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
    (exists m : mshr_t do mshrs[m].state = M_FORWARD & mshrs[m].fwd = e endexists);
end;

function owt_has_line(l : line_t) : boolean;
begin
  return exists k : owt_t do owt[k].valid & owt[k].line = l endexists;
end;

function owt_free() : boolean;
begin
  return exists k : owt_t do !owt[k].valid endexists;
end;

-- Issue checks, from the registered search only
function issue_ok(o : op_t) : boolean;
var l : line_t;
begin
  if ops[o].state != O_QUEUED then
    return false;
  endif;
  l := ops[o].line;
  return
    !(exists p : op_t do p < o & ops[p].state = O_QUEUED & ops[p].line = l endexists) &
    !set_busy(set_of(l)) &
    !seen[l].mshr & !seen[l].around & !seen[l].owt &
    (!needs_mshr(ops[o].kind) | free_mshrs() > reserved_mshrs()) &
    free_wbbs() > reserved_wbbs();
end;

-- A replay is exempt from its own MSHR and needs no credit, because it hits
function replay_ok(m : mshr_t) : boolean;
var l : line_t;
begin
  if mshrs[m].state != M_REPLAY then
    return false;
  endif;
  l := mshrs[m].line;
  return !set_busy(set_of(l)) & !seen[l].around & !seen[l].owt;
end;

-- Issue: replays first, then the oldest eligible request
function issue_pick() : issue_rec;
var r : issue_rec;
    l : line_t;
begin
  r.valid  := false;
  r.replay := false;
  r.pinned := false;
  undefine r.op;
  undefine r.mshr;
  undefine r.pin;
  for m : mshr_t do
    if !r.valid & replay_ok(m) then
      r.valid  := true;
      r.replay := true;
      r.mshr   := m;
      r.op     := mshrs[m].primary;
    endif;
  endfor;
  for o : op_t do
    if !r.valid & issue_ok(o) then
      r.valid := true;
      r.op    := o;
      l := ops[o].line;
      r.pinned := seen[l].full;
      if seen[l].full then
        r.pin := seen[l].newest;
      endif;
    endif;
  endfor;
  return r;
end;

function wbb_step(e : wbb_t) : step_t;
begin
  if !wbb[e].valid then
    return S_NONE;
  elsif !wbb[e].ready then
    return S_READOUT;
  elsif !wbb[e].sent then
    if !wbb[e].younger & !owt_has_line(wbb[e].line) & owt_free() then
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
         (mshrs[m].state = M_FORWARD & wbb[mshrs[m].fwd].valid & wbb[mshrs[m].fwd].ready);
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

-- Every allowed set of choices leads to its own next state
function choices_ok(arrival : arrival_t; choice : choice_t;
                    fills : mshr_mask_t; steps : wbb_mask_t; writes : owt_mask_t) : boolean;
var aws : 0 .. NUM_WBB;
    o   : op_t;
    s   : set_t;
begin
  for k : owt_t do
    if bit(writes, k) & !b_ok(k) then
      return false;
    endif;
  endfor;

  for m : mshr_t do
    if bit(fills, m) & !fill_ok(m) then
      return false;
    endif;
  endfor;

  aws := 0;
  for e : wbb_t do
    if bit(steps, e) then
      if wbb_step(e) = S_NONE then
        return false;
      endif;
      if wbb_step(e) = S_AW then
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

  if pipe[DECIDE].valid & !pipe[DECIDE].hit then
    o := pipe[DECIDE].op;
    s := set_of(ops[o].line);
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
  undefine pipe[st].op;
  undefine pipe[st].replay;
  undefine pipe[st].pinned;
  undefine pipe[st].pin;
  undefine pipe[st].hit;
  undefine pipe[st].way;
  undefine pipe[st].outcome;
end;

procedure clear_mshr(m : mshr_t);
begin
  mshrs[m].state := M_FREE;
  undefine mshrs[m].line;
  undefine mshrs[m].alloc;
  undefine mshrs[m].way;
  undefine mshrs[m].primary;
  undefine mshrs[m].expect;
  undefine mshrs[m].fwd;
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

procedure clear_owt(k : owt_t);
begin
  owt[k].valid := false;
  undefine owt[k].line;
  undefine owt[k].data;
end;

procedure finish(o : op_t);
begin
  ops[o].state := O_DONE;
  undefine ops[o].kind;
  undefine ops[o].line;
end;

-- Start

procedure reset();
begin
  for o : op_t do
    ops[o].state := O_IDLE;
    undefine ops[o].kind;
    undefine ops[o].line;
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
    clear_mshr(m);
  endfor;
  for e : wbb_t do
    clear_wbb(e);
  endfor;
  for k : owt_t do
    clear_owt(k);
  endfor;
  for l : line_t do
    seen[l] := live_search(l);
    mem[l]    := l;
    golden[l] := l;
  endfor;
end;

startstate "reset"
begin
  reset();
end;

-- Clock edge

ruleset arrival : arrival_t; choice : choice_t;
        fills : mshr_mask_t; steps : wbb_mask_t; writes : owt_mask_t do
  rule "clock"
    choices_ok(arrival, choice, fills, steps, writes) & !quiet()
  ==>
  var iss       : issue_rec;
      live      : search_rec;
      old_seen  : array [line_t] of search_rec;
      step      : array [wbb_t] of step_t;
      new_owt   : array [owt_t] of boolean;
      look_hit  : boolean;
      look_way  : way_t;
      outcome   : outcome_t;
      commit_m  : mshr_t;
      commit_e  : wbb_t;
      got_m     : boolean;
      got_e     : boolean;
      o         : op_t;
      l         : line_t;
      s         : set_t;
      w         : way_t;
      k         : owt_t;
      data      : val_t;
      st        : stage_rec;
  begin
    -- Everything below up to the table updates reads the current state only

    iss := issue_pick();

    -- The registered checks must agree with the tables as they are now
    if iss.valid then
      l := ops[iss.op].line;
      live := live_search(l);
      if !iss.replay then
        assert !live.mshr "request issued while an MSHR holds its line";
      endif;
      assert !live.around "request issued while a write-around of its line is buffered";
      assert !live.owt "request issued while a write of its line is outstanding";
      if !iss.replay then
        assert iss.pinned = live.full "request issued with a stale forward match";
        if live.full then
          assert iss.pin = live.newest "request pinned an entry other than the newest of its line";
        endif;
      endif;
    endif;

    -- Lookup reads the tags
    if pipe[LOOKUP].valid then
      l := ops[pipe[LOOKUP].op].line;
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
      o := pipe[DECIDE].op;
      if pipe[DECIDE].hit then
        outcome := HIT;
      else
        assert !pipe[DECIDE].replay "replayed write missed";
        if choice = NUM_WAYS then
          outcome := BYPASS;
        elsif has_candidate(set_of(ops[o].line)) then
          outcome := ALLOC;
        else
          outcome := NOALLOC;
        endif;
      endif;
    endif;

    -- Entries for the commit stage: the ones its credits reserved
    got_m := false;
    got_e := false;
    for m : mshr_t do
      if !got_m & mshrs[m].state = M_FREE then
        got_m    := true;
        commit_m := m;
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
        step[e] := wbb_step(e);
      else
        step[e] := S_NONE;
      endif;
    endfor;

    for x : line_t do
      old_seen[x] := live_search(x);
    endfor;

    -- Fills and forwards
    for m : mshr_t do
      if bit(fills, m) then
        l := mshrs[m].line;
        o := mshrs[m].primary;
        if mshrs[m].state = M_FORWARD then
          assert wbb[mshrs[m].fwd].valid & wbb[mshrs[m].fwd].line = l "forward from an entry of another line";
          data := wbb[mshrs[m].fwd].data;
        else
          data := mem[l];
        endif;
        if mshrs[m].alloc then
          w := mshrs[m].way;
          assert ways[set_of(l)][w].valid & ways[set_of(l)][w].line = l "fill into a way that lost its line";
          assert !ways[set_of(l)][w].dirty "fill over a dirty line";
          ways[set_of(l)][w].data := data;
        endif;
        if ops[o].kind = READ then
          assert data = mshrs[m].expect "read miss returned a value other than the last write before it";
          finish(o);
          clear_mshr(m);
        else
          mshrs[m].state := M_REPLAY;
          undefine mshrs[m].expect;
          undefine mshrs[m].fwd;
        endif;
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
          if !owt[x].valid then
            k := x;
          endif;
        endfor;
        owt[k].valid := true;
        owt[k].line  := wbb[e].line;
        owt[k].data  := wbb[e].data;
        wbb[e].sent  := true;
      case S_W:
        wbb[e].written := true;
      endswitch;
    endfor;

    -- Memory takes the write and answers B
    for x : owt_t do
      new_owt[x] := false;
    endfor;
    for x : owt_t do
      if bit(writes, x) then
        l := owt[x].line;
        assert owt[x].data != JUNK "unfilled data written back";
        assert owt[x].data > mem[l] "writebacks of one line reached memory out of commit order";
        mem[l] := owt[x].data;
        clear_owt(x);
      endif;
    endfor;
    for e : wbb_t do
      if step[e] = S_AW then
        for x : owt_t do
          if owt[x].valid & owt[x].line = wbb[e].line & !bit(writes, x) then
            new_owt[x] := true;
          endif;
        endfor;
      endif;
    endfor;

    -- Commit
    if pipe[COMMIT].valid then
      st := pipe[COMMIT];
      o  := st.op;
      l  := ops[o].line;
      s  := set_of(l);

      switch st.outcome
      case HIT:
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

      -- Misses that fetch get an MSHR
      if ops[o].state != O_DONE then
        assert got_m "miss without an MSHR";
        mshrs[commit_m].line    := l;
        mshrs[commit_m].alloc   := st.outcome = ALLOC;
        mshrs[commit_m].primary := o;
        if st.outcome = ALLOC then
          mshrs[commit_m].way := w;
        endif;
        if ops[o].kind = READ then
          mshrs[commit_m].expect := golden[l];
        endif;
        if st.pinned then
          mshrs[commit_m].state := M_FORWARD;
          mshrs[commit_m].fwd   := st.pin;
        else
          assert !(exists f : wbb_t do wbb[f].valid & wbb[f].line = l endexists) &
                 !owt_has_line(l)
                 "read sent to memory while a write of its line is outstanding";
          mshrs[commit_m].state := M_FETCH;
        endif;
        ops[o].state := O_WAIT;
      endif;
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

    if iss.valid then
      pipe[LOOKUP].valid  := true;
      pipe[LOOKUP].op     := iss.op;
      pipe[LOOKUP].replay := iss.replay;
      pipe[LOOKUP].pinned := iss.pinned;
      if iss.pinned then
        pipe[LOOKUP].pin := iss.pin;
      endif;
      if iss.replay then
        clear_mshr(iss.mshr);
      endif;
      ops[iss.op].state := O_PIPE;
    endif;

    -- Arrival
    if arrival != 0 then
      got_m := false;
      for p : op_t do
        if !got_m & ops[p].state = O_IDLE then
          got_m := true;
          ops[p].state := O_QUEUED;
          ops[p].kind  := arrival_kind(arrival);
          ops[p].line  := arrival_line(arrival);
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

