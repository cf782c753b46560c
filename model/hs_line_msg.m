-- Message-level model of one set of the slice: commits, MSHRs with merged
-- targets, the writeback buffer, outstanding writes and a memory that
-- reorders its responses.
--
-- One set holds one way, so two lines collide. Data is abstracted to the
-- number of the write that produced it, and a write (full or partial) sets
-- the whole line. Every commit is one atomic step in commit order; the
-- pipeline timing that makes those checks exact is the other model's job.
-- A request to a line with an MSHR is appended to its target list instead of
-- committing, and commits later as a replay, a read served from the fill, an
-- error completion or the primary of a re-armed fetch.

const
  NUM_LINES   : 2;
  NUM_REQS    : 2;
  NUM_OPS     : 3;
  NUM_MSHRS   : 2;
  NUM_TARGETS : 2;
  NUM_WBB     : 2;
  NUM_OWT     : 2;
  MAX_OUT     : 2;
  ERRORS      : 1;

  -- SERVE_PAST_WRITE = 1 serves every read of a fill that allocated nothing,
  -- also those behind a write, which the design does not do
  SERVE_PAST_WRITE : 0;

type
  -- Lines and requesters are symmetric, which the verifier exploits
  line_t   : scalarset(NUM_LINES);
  req_t    : scalarset(NUM_REQS);
  op_t     : 0 .. NUM_OPS - 1;
  val_t    : 0 .. NUM_OPS;
  mshr_t   : 0 .. NUM_MSHRS - 1;
  target_t : 0 .. NUM_TARGETS - 1;
  count_t  : 0 .. NUM_TARGETS;
  wbb_t    : 0 .. NUM_WBB - 1;
  owt_t    : 0 .. NUM_OWT - 1;
  age_t    : 0 .. NUM_OPS + NUM_OPS;

  kind_t  : enum { READ, WRITE_FULL, WRITE_PART };
  ostate_t: enum { O_FREE, O_QUEUED, O_WAIT, O_DONE, O_RETIRED };

  -- M_SEND to M_FILL is the fetch. After the fill the MSHR serves reads
  -- (M_SERVE), replays into its way (M_REPLAY), invalidates its way after an
  -- error (M_INVAL) or re-arms with its first remaining target (M_REARM).
  mstate_t: enum { M_FREE, M_SEND, M_FILL, M_SERVE, M_REPLAY, M_REARM, M_INVAL };

  op_rec : record
    state  : ostate_t;
    req    : req_t;
    kind   : kind_t;
    line   : line_t;
    age    : age_t;
    expect : val_t;
    data   : val_t;
    err    : boolean;
    done   : boolean;
  end;

  way_rec : record
    valid : boolean;
    dirty : boolean;
    line  : line_t;
    data  : val_t;
  end;

  -- tgt[0] is the primary while the fetch is out
  mshr_rec : record
    state   : mstate_t;
    line    : line_t;
    alloc   : boolean;
    fwd     : boolean;
    fwd_idx : wbb_t;
    tgt     : array [target_t] of op_t;
    count   : count_t;
    serve   : count_t;
    fill    : val_t;
  end;

  wbb_rec : record
    valid  : boolean;
    around : boolean;
    ready  : boolean;
    sent   : boolean;
    line   : line_t;
    data   : val_t;
    age    : age_t;
  end;

  owt_rec : record
    valid : boolean;
    line  : line_t;
    data  : val_t;
  end;

  ar_msg : record
    valid : boolean;
  end;

  r_msg : record
    valid : boolean;
    data  : val_t;
    err   : boolean;
  end;

var
  ops       : array [op_t] of op_rec;
  next_op   : 0 .. NUM_OPS;
  next_age  : age_t;
  way       : way_rec;
  mshrs     : array [mshr_t] of mshr_rec;
  wbb       : array [wbb_t] of wbb_rec;
  owt       : array [owt_t] of owt_rec;
  ar_chan   : array [mshr_t] of ar_msg;
  r_chan    : array [mshr_t] of r_msg;
  w_chan    : array [owt_t] of boolean;
  b_chan    : array [owt_t] of boolean;
  mem       : array [line_t] of val_t;
  golden    : array [line_t] of val_t;
  errs_left : 0 .. ERRORS;

-- Helpers

function outstanding(r : req_t) : 0 .. NUM_OPS;
var n : 0 .. NUM_OPS;
begin
  n := 0;
  for o : op_t do
    if ops[o].state != O_FREE & ops[o].state != O_RETIRED & ops[o].req = r then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function line_mshr_exists(l : line_t) : boolean;
begin
  for m : mshr_t do
    if mshrs[m].state != M_FREE & mshrs[m].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

function line_blocked_by_writes(l : line_t) : boolean;
begin
  for e : wbb_t do
    if wbb[e].valid & wbb[e].around & wbb[e].line = l then
      return true;
    endif;
  endfor;
  for k : owt_t do
    if owt[k].valid & owt[k].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

function oldest_to_line(o : op_t) : boolean;
begin
  for p : op_t do
    if ops[p].state = O_QUEUED & ops[p].line = ops[o].line & ops[p].age < ops[o].age then
      return false;
    endif;
  endfor;
  return true;
end;

function way_pending() : boolean;
begin
  for m : mshr_t do
    if mshrs[m].state != M_FREE & mshrs[m].alloc then
      return true;
    endif;
  endfor;
  return false;
end;

function free_mshr_exists() : boolean;
begin
  for m : mshr_t do
    if mshrs[m].state = M_FREE then
      return true;
    endif;
  endfor;
  return false;
end;

function free_wbb_exists() : boolean;
begin
  for e : wbb_t do
    if !wbb[e].valid then
      return true;
    endif;
  endfor;
  return false;
end;

function wbb_pinned(e : wbb_t) : boolean;
begin
  for m : mshr_t do
    if mshrs[m].state = M_SEND & mshrs[m].fwd & mshrs[m].fwd_idx = e then
      return true;
    endif;
  endfor;
  return false;
end;

function older_write_of_line(e : wbb_t) : boolean;
begin
  for f : wbb_t do
    if f != e & wbb[f].valid & wbb[f].line = wbb[e].line & wbb[f].age < wbb[e].age then
      return true;
    endif;
  endfor;
  for k : owt_t do
    if owt[k].valid & owt[k].line = wbb[e].line then
      return true;
    endif;
  endfor;
  return false;
end;

function quiet() : boolean;
begin
  if next_op < NUM_OPS then
    return false;
  endif;
  for o : op_t do
    if ops[o].state != O_RETIRED then
      return false;
    endif;
  endfor;
  for m : mshr_t do
    if mshrs[m].state != M_FREE then
      return false;
    endif;
  endfor;
  for e : wbb_t do
    if wbb[e].valid then
      return false;
    endif;
  endfor;
  for k : owt_t do
    if owt[k].valid then
      return false;
    endif;
  endfor;
  return true;
end;

-- Reads at the head of the list, ahead of the first write
function leading_reads(m : mshr_t) : count_t;
var n : count_t;
    stop : boolean;
begin
  n := 0;
  stop := false;
  for t : target_t do
    if !stop & t < mshrs[m].count then
      if ops[mshrs[m].tgt[t]].kind = READ then
        if SERVE_PAST_WRITE = 1 then
          n := n + 1;
        else
          n := t + 1;
        endif;
      elsif SERVE_PAST_WRITE = 0 then
        stop := true;
      endif;
    endif;
  endfor;
  return n;
end;

-- Every commit of one line comes in arrival order
procedure commit_order(o : op_t);
begin
  for p : op_t do
    if p != o & (ops[p].state = O_QUEUED | ops[p].state = O_WAIT) &
       ops[p].line = ops[o].line & ops[p].age < ops[o].age & !ops[p].done then
      error "two accesses to one line committed out of arrival order";
    endif;
  endfor;
  ops[o].done := true;
end;

procedure evict_to_wbb();
begin
  if way.valid & way.dirty then
    for e : wbb_t do
      if !wbb[e].valid then
        wbb[e].valid  := true;
        wbb[e].around := false;
        wbb[e].ready  := false;
        wbb[e].sent   := false;
        wbb[e].line   := way.line;
        wbb[e].data   := way.data;
        wbb[e].age    := next_age;
        next_age := next_age + 1;
        return;
      endif;
    endfor;
    error "no WBB entry for a dirty victim";
  endif;
end;

procedure write_around(o : op_t);
var placed : boolean;
begin
  placed := false;
  for e : wbb_t do
    if !placed & !wbb[e].valid then
      placed := true;
      wbb[e].valid  := true;
      wbb[e].around := true;
      wbb[e].ready  := true;
      wbb[e].sent   := false;
      wbb[e].line   := ops[o].line;
      wbb[e].data   := o + 1;
      wbb[e].age    := next_age;
      next_age := next_age + 1;
      golden[ops[o].line] := o + 1;
      ops[o].state := O_DONE;
    endif;
  endfor;
  assert placed "write-around without a WBB entry";
end;

procedure clear_targets(m : mshr_t);
begin
  for t : target_t do
    mshrs[m].tgt[t] := 0;
  endfor;
  mshrs[m].count := 0;
end;

procedure free_mshr(m : mshr_t);
begin
  assert mshrs[m].count = 0 "MSHR freed with targets left";
  mshrs[m].state   := M_FREE;
  undefine mshrs[m].line;
  mshrs[m].alloc   := false;
  mshrs[m].fwd     := false;
  mshrs[m].fwd_idx := 0;
  mshrs[m].serve   := 0;
  mshrs[m].fill    := 0;
  clear_targets(m);
end;

procedure remove_target(m : mshr_t; r : target_t);
begin
  for t : target_t do
    if t >= r then
      if t + 1 < NUM_TARGETS then
        mshrs[m].tgt[t] := mshrs[m].tgt[t + 1];
      else
        mshrs[m].tgt[t] := 0;
      endif;
    endif;
  endfor;
  mshrs[m].count := mshrs[m].count - 1;
  if mshrs[m].count < NUM_TARGETS then
    mshrs[m].tgt[mshrs[m].count] := 0;
  endif;
end;

procedure pop_target(m : mshr_t);
begin
  remove_target(m, 0);
end;

-- The first read of the list
function first_read(m : mshr_t) : target_t;
begin
  for t : target_t do
    if t < mshrs[m].count & ops[mshrs[m].tgt[t]].kind = READ then
      return t;
    endif;
  endfor;
  error "no read to serve";
  return 0;
end;

-- The fetch of an MSHR whose primary is tgt[0]
procedure arm(m : mshr_t; alloc : boolean);
begin
  mshrs[m].state   := M_SEND;
  mshrs[m].alloc   := alloc;
  mshrs[m].fwd     := false;
  mshrs[m].fwd_idx := 0;
  mshrs[m].serve   := 0;
  mshrs[m].fill    := 0;
  for e : wbb_t do
    -- forward from the youngest full entry of the line
    if wbb[e].valid & !wbb[e].around & wbb[e].line = mshrs[m].line then
      if !mshrs[m].fwd | wbb[e].age > wbb[mshrs[m].fwd_idx].age then
        mshrs[m].fwd     := true;
        mshrs[m].fwd_idx := e;
      endif;
    endif;
  endfor;
end;

-- What follows a fill, an invalidate or a re-armed write: replay into the
-- way, start a new round, or free
procedure next_round(m : mshr_t);
begin
  if mshrs[m].count = 0 then
    free_mshr(m);
  elsif mshrs[m].alloc then
    mshrs[m].state := M_REPLAY;
  else
    mshrs[m].state := M_REARM;
  endif;
end;

-- The miss of op o, a new request or the primary of a re-armed MSHR m. A
-- choice picks bypass for a read or write-around for a write; otherwise the
-- way is allocated when no fill holds it.
procedure miss(o : op_t; m : mshr_t; rearm : boolean; choice : boolean);
var l : line_t;
    n : mshr_t;
    found : boolean;
begin
  l := ops[o].line;
  if way_pending() | choice then
    if ops[o].kind = READ then
      ops[o].expect := golden[l];
      ops[o].state  := O_WAIT;
      if rearm then
        arm(m, false);
      else
        found := false;
        for x : mshr_t do
          if !found & mshrs[x].state = M_FREE then
            found := true;
            n := x;
          endif;
        endfor;
        assert found "no free MSHR at a miss";
        mshrs[n].line   := l;
        mshrs[n].tgt[0] := o;
        mshrs[n].count  := 1;
        arm(n, false);
      endif;
    else
      write_around(o);
      if rearm then
        pop_target(m);
        mshrs[m].alloc := false;
        next_round(m);
      endif;
    endif;
  else
    evict_to_wbb();
    way.valid := true;
    way.line  := l;
    if ops[o].kind = WRITE_FULL then
      way.dirty := true;
      way.data  := o + 1;
      golden[l] := o + 1;
      ops[o].state := O_DONE;
      if rearm then
        -- the line is now in its way, so the rest of the list replays
        pop_target(m);
        mshrs[m].alloc := true;
        next_round(m);
      endif;
    else
      way.dirty := false;
      way.data  := 0;
      ops[o].state := O_WAIT;
      if ops[o].kind = READ then
        ops[o].expect := golden[l];
      endif;
      if rearm then
        arm(m, true);
      else
        found := false;
        for x : mshr_t do
          if !found & mshrs[x].state = M_FREE then
            found := true;
            n := x;
          endif;
        endfor;
        assert found "no free MSHR at a miss";
        mshrs[n].line   := l;
        mshrs[n].tgt[0] := o;
        mshrs[n].count  := 1;
        arm(n, true);
      endif;
    endif;
  endif;
end;

procedure clear_wbb(e : wbb_t);
begin
  wbb[e].valid  := false;
  wbb[e].around := false;
  wbb[e].ready  := false;
  wbb[e].sent   := false;
  undefine wbb[e].line;
  wbb[e].data   := 0;
  wbb[e].age    := 0;
end;

-- Start

startstate "reset"
begin
  for o : op_t do
    ops[o].state  := O_FREE;
    undefine ops[o].req;
    ops[o].kind   := READ;
    undefine ops[o].line;
    ops[o].age    := 0;
    ops[o].expect := 0;
    ops[o].data   := 0;
    ops[o].err    := false;
    ops[o].done   := false;
  endfor;
  next_op   := 0;
  next_age  := 0;
  way.valid := false;
  way.dirty := false;
  undefine way.line;
  way.data  := 0;
  for m : mshr_t do
    mshrs[m].count := 0;
    free_mshr(m);
    ar_chan[m].valid := false;
    r_chan[m].valid  := false;
    r_chan[m].data   := 0;
    r_chan[m].err    := false;
  endfor;
  for e : wbb_t do
    clear_wbb(e);
  endfor;
  for k : owt_t do
    owt[k].valid := false;
    undefine owt[k].line;
    owt[k].data  := 0;
    w_chan[k] := false;
    b_chan[k] := false;
  endfor;
  for l : line_t do
    mem[l]    := 0;
    golden[l] := 0;
  endfor;
  errs_left := ERRORS;
end;

-- Requesters

ruleset r : req_t; l : line_t; k : kind_t do
  rule "request arrives"
    next_op < NUM_OPS & outstanding(r) < MAX_OUT
  ==>
  begin
    ops[next_op].state := O_QUEUED;
    ops[next_op].req   := r;
    ops[next_op].kind  := k;
    ops[next_op].line  := l;
    ops[next_op].age   := next_age;
    next_age := next_age + 1;
    next_op  := next_op + 1;
  end;
end;

-- Responses leave in order per requester

ruleset o : op_t do
  rule "response"
    ops[o].state = O_DONE &
    !exists p : op_t do
      (ops[p].state = O_QUEUED | ops[p].state = O_WAIT | ops[p].state = O_DONE) &
      ops[p].req = ops[o].req & ops[p].age < ops[o].age
    endexists
  ==>
  begin
    if ops[o].kind = READ & !ops[o].err then
      assert ops[o].data = ops[o].expect "read returned a value other than the last write before it";
    endif;
    ops[o].state := O_RETIRED;
    ops[o].done  := false;
  end;
end;

-- Issue of a queued request: appended to the MSHR of its line while the
-- list has room, else a commit of its own

ruleset o : op_t do
  rule "merge"
    ops[o].state = O_QUEUED & oldest_to_line(o) &
    exists m : mshr_t do
      mshrs[m].state != M_FREE & mshrs[m].line = ops[o].line & mshrs[m].count < NUM_TARGETS
    endexists
  ==>
  begin
    for m : mshr_t do
      if mshrs[m].state != M_FREE & mshrs[m].line = ops[o].line then
        mshrs[m].tgt[mshrs[m].count] := o;
        mshrs[m].count := mshrs[m].count + 1;
      endif;
    endfor;
    ops[o].state := O_WAIT;
  end;
end;

ruleset o : op_t; choice : boolean do
  rule "commit"
    ops[o].state = O_QUEUED & oldest_to_line(o) &
    !line_mshr_exists(ops[o].line) & !line_blocked_by_writes(ops[o].line) &
    free_mshr_exists() & free_wbb_exists() &
    (choice -> !(way.valid & way.line = ops[o].line))
  ==>
  var l : line_t;
  begin
    l := ops[o].line;
    commit_order(o);
    if way.valid & way.line = l then
      if ops[o].kind = READ then
        ops[o].expect := golden[l];
        ops[o].data   := way.data;
        ops[o].state  := O_DONE;
      else
        way.dirty := true;
        way.data  := o + 1;
        golden[l] := o + 1;
        ops[o].state := O_DONE;
      endif;
    else
      miss(o, 0, false, choice);
    endif;
  end;
end;

-- Victim readout reaches its WBB entry

ruleset e : wbb_t do
  rule "readout done"
    wbb[e].valid & !wbb[e].ready
  ==>
  begin
    wbb[e].ready := true;
  end;
end;

-- Fetch: forward from the WBB or read from memory

ruleset m : mshr_t do
  rule "forward"
    mshrs[m].state = M_SEND & mshrs[m].fwd & wbb[mshrs[m].fwd_idx].ready
  ==>
  begin
    assert wbb[mshrs[m].fwd_idx].valid "forward from a freed WBB entry";
    assert wbb[mshrs[m].fwd_idx].line = mshrs[m].line "forward from an entry of another line";
    r_chan[m].valid := true;
    r_chan[m].data  := wbb[mshrs[m].fwd_idx].data;
    r_chan[m].err   := false;
    mshrs[m].state  := M_FILL;
  end;

  rule "send AR"
    mshrs[m].state = M_SEND & !mshrs[m].fwd
  ==>
  begin
    assert !line_blocked_by_writes(mshrs[m].line) "read sent to memory while a write of its line is outstanding";
    ar_chan[m].valid := true;
    mshrs[m].state   := M_FILL;
  end;
end;

-- Memory: reads and writes are served in any order

ruleset m : mshr_t; fail : boolean do
  rule "memory read"
    ar_chan[m].valid & (!fail | errs_left > 0)
  ==>
  begin
    ar_chan[m].valid := false;
    assert !r_chan[m].valid "second R burst for one ARID";
    r_chan[m].valid := true;
    r_chan[m].data  := mem[mshrs[m].line];
    r_chan[m].err   := fail;
    if fail then
      errs_left := errs_left - 1;
    endif;
  end;
end;

ruleset k : owt_t do
  rule "memory write"
    w_chan[k]
  ==>
  begin
    w_chan[k] := false;
    mem[owt[k].line] := owt[k].data;
    b_chan[k] := true;
  end;

  rule "B response"
    b_chan[k]
  ==>
  begin
    assert owt[k].valid "B for an AWID with no outstanding write";
    b_chan[k] := false;
    owt[k].valid := false;
    undefine owt[k].line;
    owt[k].data  := 0;
  end;
end;

-- Fill

ruleset m : mshr_t do
  rule "fill"
    r_chan[m].valid
  ==>
  var o : op_t;
  begin
    assert mshrs[m].state = M_FILL "R burst for an MSHR that is not waiting";
    assert mshrs[m].count > 0 "fill for an MSHR with no targets";
    r_chan[m].valid := false;
    o := mshrs[m].tgt[0];
    if r_chan[m].err then
      -- every target present at the error completes with SLVERR
      while mshrs[m].count > 0 do
        ops[mshrs[m].tgt[0]].err   := true;
        ops[mshrs[m].tgt[0]].state := O_DONE;
        if mshrs[m].tgt[0] != o then
          commit_order(mshrs[m].tgt[0]);
        endif;
        pop_target(m);
      endwhile;
      if mshrs[m].alloc then
        mshrs[m].state := M_INVAL;
      else
        next_round(m);
      endif;
    else
      if mshrs[m].alloc then
        assert way.valid & way.line = mshrs[m].line "fill into a way that lost its line";
        assert !way.dirty "fill over a dirty line";
        way.data := r_chan[m].data;
      endif;
      if ops[o].kind = READ then
        -- the primary read takes the fill beats
        ops[o].data  := r_chan[m].data;
        ops[o].state := O_DONE;
        pop_target(m);
      endif;
      if mshrs[m].alloc then
        next_round(m);
      else
        -- the merged reads ahead of the first write are served from this
        -- fill, and the list is fixed for that now
        mshrs[m].fill  := r_chan[m].data;
        mshrs[m].serve := leading_reads(m);
        if mshrs[m].serve > 0 then
          mshrs[m].state := M_SERVE;
        else
          next_round(m);
        endif;
      endif;
    endif;
    r_chan[m].data := 0;
    r_chan[m].err  := false;
  end;

  -- A read served from the fill commits in list order
  rule "serve read"
    mshrs[m].state = M_SERVE
  ==>
  var o : op_t;
      t : target_t;
  begin
    t := first_read(m);
    o := mshrs[m].tgt[t];
    commit_order(o);
    ops[o].expect := golden[mshrs[m].line];
    ops[o].data   := mshrs[m].fill;
    ops[o].state  := O_DONE;
    remove_target(m, t);
    mshrs[m].serve := mshrs[m].serve - 1;
    if mshrs[m].serve = 0 then
      mshrs[m].fill := 0;
      next_round(m);
    endif;
  end;

  -- After an allocating fill the targets replay in order and hit
  rule "replay"
    mshrs[m].state = M_REPLAY & !line_blocked_by_writes(mshrs[m].line)
  ==>
  var o : op_t;
  begin
    o := mshrs[m].tgt[0];
    commit_order(o);
    assert way.valid & way.line = mshrs[m].line "replay missed its filled way";
    if ops[o].kind = READ then
      ops[o].expect := golden[mshrs[m].line];
      ops[o].data   := way.data;
    else
      way.dirty := true;
      way.data  := o + 1;
      golden[mshrs[m].line] := o + 1;
    endif;
    ops[o].state := O_DONE;
    pop_target(m);
    if mshrs[m].count = 0 then
      free_mshr(m);
    endif;
  end;

  -- The first remaining target misses again and re-arms the same MSHR
  ruleset choice : boolean do
    rule "re-arm"
      mshrs[m].state = M_REARM & !line_blocked_by_writes(mshrs[m].line) & free_wbb_exists()
    ==>
    var o : op_t;
    begin
      o := mshrs[m].tgt[0];
      commit_order(o);
      assert !(way.valid & way.line = mshrs[m].line) "re-armed target hit";
      miss(o, m, true, choice);
    end;
  end;

  rule "invalidate after fill error"
    mshrs[m].state = M_INVAL
  ==>
  begin
    if way.valid & way.line = mshrs[m].line then
      assert !way.dirty "fill error invalidates a dirty line";
      way.valid := false;
      way.data  := 0;
      undefine way.line;
    endif;
    -- targets appended since the error start a new round
    mshrs[m].alloc := false;
    next_round(m);
  end;
end;

-- Writebacks

ruleset e : wbb_t; k : owt_t do
  rule "send AW and W"
    wbb[e].valid & wbb[e].ready & !wbb[e].sent & !owt[k].valid &
    !older_write_of_line(e)
  ==>
  begin
    owt[k].valid := true;
    owt[k].line  := wbb[e].line;
    owt[k].data  := wbb[e].data;
    w_chan[k]    := true;
    wbb[e].sent  := true;
  end;
end;

ruleset e : wbb_t do
  rule "free WBB entry"
    wbb[e].valid & wbb[e].sent & !wbb_pinned(e)
  ==>
  begin
    clear_wbb(e);
  end;
end;

rule "quiescent"
  quiet()
==>
begin
end;

-- Properties

invariant "one MSHR per line"
  forall m : mshr_t do
    forall n : mshr_t do
      (m != n & mshrs[m].state != M_FREE & mshrs[n].state != M_FREE) -> mshrs[m].line != mshrs[n].line
    endforall
  endforall;

invariant "a live MSHR holds targets, or invalidates its way"
  forall m : mshr_t do
    (mshrs[m].state != M_FREE & mshrs[m].state != M_INVAL) -> mshrs[m].count > 0
  endforall;

invariant "targets of an MSHR are waiting requests of its line"
  forall m : mshr_t do
    forall t : target_t do
      (mshrs[m].state != M_FREE & t < mshrs[m].count) ->
        (ops[mshrs[m].tgt[t]].state = O_WAIT & ops[mshrs[m].tgt[t]].line = mshrs[m].line)
    endforall
  endforall;

invariant "memory and cache agree with the last write when quiet"
  quiet() ->
  forall l : line_t do
    ((way.valid & way.line = l & way.dirty) -> way.data = golden[l]) &
    ((way.valid & way.line = l & !way.dirty) -> way.data = golden[l] & mem[l] = golden[l]) &
    (!(way.valid & way.line = l) -> mem[l] = golden[l])
  endforall;

invariant "one outstanding write per line at memory"
  forall j : owt_t do
    forall k : owt_t do
      (j != k & owt[j].valid & owt[k].valid) -> owt[j].line != owt[k].line
    endforall
  endforall;

invariant "every waiting request is a target of the MSHR of its line"
  forall o : op_t do
    ops[o].state = O_WAIT ->
      exists m : mshr_t do
        mshrs[m].state != M_FREE & mshrs[m].line = ops[o].line &
        exists t : target_t do t < mshrs[m].count & mshrs[m].tgt[t] = o endexists
      endexists
  endforall;
