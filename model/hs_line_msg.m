-- Message-level model of one set of the slice: commits, MSHRs, the writeback
-- buffer, outstanding writes and a memory that reorders its responses.
--
-- One set holds one way, so two lines collide. Data is abstracted to the
-- number of the write that produced it, and a write (full or partial) sets
-- the whole line. Every commit is one atomic step in commit order; the
-- pipeline timing that makes those checks exact is the other model's job.

const
  NUM_LINES : 2;
  NUM_REQS  : 2;
  NUM_OPS   : 3;
  NUM_MSHRS : 2;
  NUM_WBB   : 2;
  NUM_OWT   : 2;
  MAX_OUT   : 2;
  ERRORS    : 1;

type
  line_t  : 0 .. NUM_LINES - 1;
  req_t   : 0 .. NUM_REQS - 1;
  op_t    : 0 .. NUM_OPS - 1;
  val_t   : 0 .. NUM_OPS;
  mshr_t  : 0 .. NUM_MSHRS - 1;
  wbb_t   : 0 .. NUM_WBB - 1;
  owt_t   : 0 .. NUM_OWT - 1;
  age_t   : 0 .. NUM_OPS + NUM_OPS;

  kind_t  : enum { READ, WRITE_FULL, WRITE_PART };
  ostate_t: enum { O_FREE, O_QUEUED, O_WAIT, O_DONE, O_RETIRED };
  mstate_t: enum { M_FREE, M_SEND, M_FILL, M_REPLAY, M_INVAL };

  op_rec : record
    state  : ostate_t;
    req    : req_t;
    kind   : kind_t;
    line   : line_t;
    age    : age_t;
    expect : val_t;
    data   : val_t;
    err    : boolean;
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
    primary : op_t;
    fwd     : boolean;
    fwd_idx : wbb_t;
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

function line_has_mshr(l : line_t) : boolean;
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

procedure alloc_mshr(o : op_t; alloc : boolean);
var found : boolean;
begin
  found := false;
  for m : mshr_t do
    if !found & mshrs[m].state = M_FREE then
      found := true;
      mshrs[m].state   := M_SEND;
      mshrs[m].line    := ops[o].line;
      mshrs[m].alloc   := alloc;
      mshrs[m].primary := o;
      mshrs[m].fwd     := false;
      mshrs[m].fwd_idx := 0;
      for e : wbb_t do
        -- forward from the youngest full entry of the line
        if wbb[e].valid & !wbb[e].around & wbb[e].line = ops[o].line then
          if !mshrs[m].fwd | wbb[e].age > wbb[mshrs[m].fwd_idx].age then
            mshrs[m].fwd     := true;
            mshrs[m].fwd_idx := e;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  assert found "no free MSHR at a miss";
end;

procedure free_mshr(m : mshr_t);
begin
  mshrs[m].state   := M_FREE;
  mshrs[m].line    := 0;
  mshrs[m].alloc   := false;
  mshrs[m].primary := 0;
  mshrs[m].fwd     := false;
  mshrs[m].fwd_idx := 0;
end;

procedure clear_wbb(e : wbb_t);
begin
  wbb[e].valid  := false;
  wbb[e].around := false;
  wbb[e].ready  := false;
  wbb[e].sent   := false;
  wbb[e].line   := 0;
  wbb[e].data   := 0;
  wbb[e].age    := 0;
end;

-- Start

startstate "reset"
begin
  for o : op_t do
    ops[o].state  := O_FREE;
    ops[o].req    := 0;
    ops[o].kind   := READ;
    ops[o].line   := 0;
    ops[o].age    := 0;
    ops[o].expect := 0;
    ops[o].data   := 0;
    ops[o].err    := false;
  endfor;
  next_op  := 0;
  next_age := 0;
  way.valid := false;
  way.dirty := false;
  way.line  := 0;
  way.data  := 0;
  for m : mshr_t do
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
    owt[k].line  := 0;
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
      ops[p].req = ops[o].req & ops[p].age < ops[o].age &
      (ops[p].state = O_QUEUED | ops[p].state = O_WAIT | ops[p].state = O_DONE)
    endexists
  ==>
  begin
    if ops[o].kind = READ & !ops[o].err then
      assert ops[o].data = ops[o].expect "read returned a value other than the last write before it";
    endif;
    ops[o].state := O_RETIRED;
  end;
end;

-- Commit of a queued request

ruleset o : op_t; choice : boolean do
  rule "commit"
    ops[o].state = O_QUEUED & oldest_to_line(o) &
    !line_has_mshr(ops[o].line) & !line_blocked_by_writes(ops[o].line) &
    free_mshr_exists() & free_wbb_exists()
  ==>
  var hit : boolean;
      l   : line_t;
  begin
    l := ops[o].line;
    hit := way.valid & way.line = l;

    if hit then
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

    -- a miss: choice picks bypass for a read or write-around for a write,
    -- otherwise the way is allocated when no fill holds it
    elsif way_pending() | choice then
      if ops[o].kind = READ then
        ops[o].expect := golden[l];
        ops[o].state  := O_WAIT;
        alloc_mshr(o, false);
      else
        -- write-around
        for e : wbb_t do
          if ops[o].state = O_QUEUED & !wbb[e].valid then
            wbb[e].valid  := true;
            wbb[e].around := true;
            wbb[e].ready  := true;
            wbb[e].sent   := false;
            wbb[e].line   := l;
            wbb[e].data   := o + 1;
            wbb[e].age    := next_age;
            next_age := next_age + 1;
            golden[l] := o + 1;
            ops[o].state := O_DONE;
          endif;
        endfor;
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
      else
        way.dirty := false;
        way.data  := 0;
        ops[o].state := O_WAIT;
        if ops[o].kind = READ then
          ops[o].expect := golden[l];
        endif;
        alloc_mshr(o, true);
      endif;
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
    owt[k].line  := 0;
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
    r_chan[m].valid := false;
    o := mshrs[m].primary;
    if r_chan[m].err then
      ops[o].err   := true;
      ops[o].state := O_DONE;
      if mshrs[m].alloc then
        mshrs[m].state := M_INVAL;
      else
        free_mshr(m);
      endif;
    else
      if mshrs[m].alloc then
        assert way.valid & way.line = mshrs[m].line "fill into a way that lost its line";
        way.data := r_chan[m].data;
      endif;
      if ops[o].kind = READ then
        ops[o].data  := r_chan[m].data;
        ops[o].state := O_DONE;
        free_mshr(m);
      else
        mshrs[m].state := M_REPLAY;
      endif;
    endif;
    r_chan[m].data := 0;
    r_chan[m].err  := false;
  end;

  rule "replay write"
    mshrs[m].state = M_REPLAY
  ==>
  var o : op_t;
  begin
    o := mshrs[m].primary;
    assert way.valid & way.line = mshrs[m].line "replayed write misses";
    way.dirty := true;
    way.data  := o + 1;
    golden[mshrs[m].line] := o + 1;
    ops[o].state := O_DONE;
    free_mshr(m);
  end;

  rule "invalidate after fill error"
    mshrs[m].state = M_INVAL
  ==>
  begin
    if way.valid & way.line = mshrs[m].line then
      assert !way.dirty "fill error invalidates a dirty line";
      way.valid := false;
      way.data  := 0;
    endif;
    free_mshr(m);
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
