-- ============================================================================
-- pbuf_pipe.m : Prefetch buffer pipeline model, cycle by cycle
-- ============================================================================

-- The rule "cycle" is one clock edge, and a read is served between edges. The
-- new owner stores in the cycle its acknowledge arrives, the earliest the
-- contract allows. Data is held as a flag that says whether a copy still equals
-- memory, and a store clears it on every copy of its address. This stands for
-- any number of distinct values.

const
  LineCount  : 2;
  AddrCount  : 3;
  IdCount    : 2;

type
  line_t    : 0..LineCount-1;
  addr_t    : 0..AddrCount-1;
  id_t      : 0..IdCount-1;
  in_addr_t : 0..AddrCount;
  in_rsp_t  : 0..2*IdCount;

  line_state_t : enum { Invalid, Pending, PendingDrop, Valid };

  line_entry_t : record
    state : line_state_t;
    addr  : addr_t;
    id    : id_t;
    fresh : boolean;
    owed  : boolean;
    mark  : boolean;
  end;

  entry_state_t : enum { EntryFree, EntryRequested, EntryServed };

  inflight_entry_t : record
    state  : entry_state_t;
    line   : line_t;
    addr   : addr_t;
    fresh  : boolean;
  end;

  stage_t : record
    valid : boolean;
    addr  : addr_t;
  end;

  answer_t : record
    valid : boolean;
    hit   : boolean;
    fresh : boolean;
  end;

  fill_reg_t : record
    valid  : boolean;
    line   : line_t;
    id     : id_t;
    poison : boolean;
    fresh  : boolean;
  end;

  home_state_t : enum { HomeIdle, HomeSnooped };

var
  buf      : array [line_t] of line_entry_t;
  older    : array [line_t] of array [line_t] of boolean;
  lookup_q : stage_t;
  answer_q : answer_t;
  snoop_q  : stage_t;
  ack_q    : stage_t;
  fill_q   : fill_reg_t;
  inflight : array [id_t] of inflight_entry_t;
  home     : array [addr_t] of home_state_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function held(a : addr_t) : boolean;
begin
  for i : line_t do
    if buf[i].state != Invalid & buf[i].addr = a then
      return true;
    end;
  end;
  return false;
end;

function in_flight(a : addr_t) : boolean;
begin
  for e : id_t do
    if inflight[e].state != EntryFree & inflight[e].addr = a then
      return true;
    end;
  end;
  return false;
end;

function free_id_exists() : boolean;
begin
  for e : id_t do
    if inflight[e].state = EntryFree then
      return true;
    end;
  end;
  return false;
end;

function non_pending_exists() : boolean;
begin
  for i : line_t do
    if buf[i].state = Invalid | buf[i].state = Valid then
      return true;
    end;
  end;
  return false;
end;

procedure free_line(i : line_t);
begin
  buf[i].state := Invalid;
  undefine buf[i].addr;
  undefine buf[i].id;
  undefine buf[i].fresh;
  buf[i].mark := false;
  if buf[i].owed then
    error "line freed without its event";
  end;
end;

procedure raise_event(i : line_t);
begin
  if !buf[i].owed then
    error "second event for one issued line";
  end;
  buf[i].owed := false;
end;

procedure clear_stage(var s : stage_t);
begin
  s.valid := false;
  undefine s.addr;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  for i : line_t do
    buf[i].state := Invalid;
    undefine buf[i].addr;
    undefine buf[i].id;
    undefine buf[i].fresh;
    buf[i].owed := false;
    buf[i].mark := false;
    for j : line_t do
      older[i][j] := i < j;
    end;
  end;
  clear_stage(lookup_q);
  clear_stage(snoop_q);
  clear_stage(ack_q);
  answer_q.valid := false;
  undefine answer_q.hit;
  undefine answer_q.fresh;
  fill_q.valid := false;
  undefine fill_q.line;
  undefine fill_q.id;
  undefine fill_q.poison;
  undefine fill_q.fresh;
  for e : id_t do
    inflight[e].state := EntryFree;
    undefine inflight[e].line;
    undefine inflight[e].addr;
    undefine inflight[e].fresh;
  end;
  for a : addr_t do
    home[a] := HomeIdle;
  end;
end;

-- ============================================================================
-- Home node
-- ============================================================================

-- Reads wait for ownership transactions
ruleset e : id_t do
  rule "home serves prefetch read"
    inflight[e].state = EntryRequested & home[inflight[e].addr] = HomeIdle
  ==>
  begin
    inflight[e].state := EntryServed;
    inflight[e].fresh := true;
  end;
end;

-- ============================================================================
-- Clock edge
-- ============================================================================

-- lookup, snoop, alloc: handshakes of this cycle (0 none, else address + 1)
-- rsp: LLC response of this cycle (0 none, else entry + 1, poisoned above IdCount)
ruleset lookup : in_addr_t; snoop : in_addr_t; alloc : in_addr_t;
        rsp : in_rsp_t do
  rule "cycle"
    (snoop = 0 | home[snoop - 1] = HomeIdle) &
    (alloc = 0 | (!held(alloc - 1) & !in_flight(alloc - 1) &
                  free_id_exists() & non_pending_exists())) &
    (rsp = 0 | inflight[(rsp - 1) % IdCount].state = EntryServed)
  ==>
  var
    lookup_match : array [line_t] of boolean;
    snoop_match  : array [line_t] of boolean;
    victim       : line_t;
    found        : boolean;
    candidate    : boolean;
    hit          : boolean;
    hit_fresh    : boolean;
    new_id       : id_t;
    i            : line_t;
    e            : id_t;
  begin
    -- Answer and acknowledge
    if answer_q.valid & answer_q.hit then
      if !answer_q.fresh then
        error "lookup hit returns a stale value";
      end;
    end;
    if ack_q.valid then
      if home[ack_q.addr] != HomeSnooped then
        error "snoop acknowledge without its snoop";
      end;
      home[ack_q.addr] := HomeIdle;
      for j : line_t do
        if buf[j].state = Valid & buf[j].addr = ack_q.addr then
          buf[j].fresh := false;
        end;
      end;
      for f : id_t do
        if inflight[f].state = EntryServed & inflight[f].addr = ack_q.addr then
          inflight[f].fresh := false;
        end;
      end;
      if fill_q.valid & !fill_q.poison & buf[fill_q.line].addr = ack_q.addr then
        fill_q.fresh := false;
      end;
    end;

    -- tag match on the flops
    for j : line_t do
      lookup_match[j] := lookup_q.valid & buf[j].state != Invalid &
                         buf[j].addr = lookup_q.addr;
      snoop_match[j]  := snoop_q.valid & buf[j].state != Invalid &
                         buf[j].addr = snoop_q.addr;
    end;

    -- Victim choice
    found := false;
    undefine victim;
    if alloc != 0 then
      for j : line_t do
        if !found & buf[j].state = Invalid then
          found := true;
          victim := j;
        end;
      end;
      for j : line_t do
        if !found & buf[j].state = Valid & !lookup_match[j] & !snoop_match[j] then
          candidate := true;
          for k : line_t do
            if k != j & buf[k].state = Valid & !lookup_match[k] & !snoop_match[k] &
               !older[j][k] then
              candidate := false;
            end;
          end;
          if candidate then
            found := true;
            victim := j;
          end;
        end;
      end;
      for j : line_t do
        if !found & buf[j].state = Valid then
          found := true;
          victim := j;
        end;
      end;
      if !found then
        error "allocation without a non-pending line";
      end;
    end;

    -- snoop, ordered first
    for j : line_t do
      if snoop_match[j] then
        switch buf[j].state
        case Valid:
          raise_event(j);
          free_line(j);
        case Pending:
          raise_event(j);
          buf[j].state := PendingDrop;
        else
        end;
      end;
    end;

    -- lookup
    hit := false;
    undefine hit_fresh;
    for j : line_t do
      if lookup_match[j] then
        switch buf[j].state
        case Valid:
          if buf[j].mark then
            error "lookup hits a line its earlier snoop covers";
          end;
          hit := true;
          hit_fresh := buf[j].fresh;
          raise_event(j);
          free_line(j);
        case Pending:
          raise_event(j);
          buf[j].state := PendingDrop;
        else
        end;
      end;
    end;

    -- fill from the pfq register
    if fill_q.valid then
      i := fill_q.line;
      if (buf[i].state != Pending & buf[i].state != PendingDrop) |
         buf[i].id != fill_q.id then
        error "fill for a line that does not hold its in-flight index";
      end;
      if buf[i].state = Pending & !fill_q.poison then
        if buf[i].mark then
          error "fill after a covering snoop becomes valid";
        end;
        buf[i].state := Valid;
        buf[i].fresh := fill_q.fresh;
      elsif buf[i].state = Pending then
        raise_event(i);
        free_line(i);
      else
        free_line(i);
      end;
    end;

    -- allocation
    if alloc != 0 then
      if buf[victim].state = Valid then
        raise_event(victim);
      end;
      if buf[victim].owed then
        error "victim still owes its event";
      end;
      new_id := 0;
      found := false;
      for f : id_t do
        if !found & inflight[f].state = EntryFree then
          found := true;
          new_id := f;
        end;
      end;
      buf[victim].state := Pending;
      buf[victim].owed := true;
      buf[victim].addr := alloc - 1;
      buf[victim].id := new_id;
      undefine buf[victim].fresh;
      buf[victim].mark := false;
      for k : line_t do
        if k != victim then
          older[victim][k] := false;
          older[k][victim] := true;
        end;
      end;
      inflight[new_id].state := EntryRequested;
      inflight[new_id].line := victim;
      inflight[new_id].addr := alloc - 1;
      undefine inflight[new_id].fresh;
    end;

    -- registers
    answer_q.valid := lookup_q.valid;
    if lookup_q.valid then
      answer_q.hit := hit;
      if hit then
        answer_q.fresh := hit_fresh;
      else
        undefine answer_q.fresh;
      end;
    else
      undefine answer_q.hit;
      undefine answer_q.fresh;
    end;

    ack_q := snoop_q;

    if lookup = 0 then
      clear_stage(lookup_q);
    else
      lookup_q.valid := true;
      lookup_q.addr := lookup - 1;
    end;

    -- A snoop covers every line allocated up to its handshake cycle.
    if snoop = 0 then
      clear_stage(snoop_q);
    else
      snoop_q.valid := true;
      snoop_q.addr := snoop - 1;
      home[snoop - 1] := HomeSnooped;
      for j : line_t do
        if buf[j].state != Invalid & buf[j].addr = snoop - 1 then
          buf[j].mark := true;
        end;
      end;
    end;

    if rsp = 0 then
      fill_q.valid := false;
      undefine fill_q.line;
      undefine fill_q.id;
      undefine fill_q.poison;
      undefine fill_q.fresh;
    else
      e := (rsp - 1) % IdCount;
      fill_q.valid := true;
      fill_q.line := inflight[e].line;
      fill_q.id := e;
      fill_q.poison := rsp > IdCount;
      if rsp > IdCount then
        undefine fill_q.fresh;
      else
        fill_q.fresh := inflight[e].fresh;
      end;
      inflight[e].state := EntryFree;
      undefine inflight[e].line;
      undefine inflight[e].addr;
      undefine inflight[e].fresh;
    end;
  end;
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "no address twice in the buffer"
  forall i : line_t do
    forall j : line_t do
      (i != j & buf[i].state != Invalid & buf[j].state != Invalid) ->
        buf[i].addr != buf[j].addr
    end
  end;

invariant "no address twice in flight"
  forall e : id_t do
    forall f : id_t do
      (e != f & inflight[e].state != EntryFree & inflight[f].state != EntryFree) ->
        inflight[e].addr != inflight[f].addr
    end
  end;

invariant "every pending line has exactly one fill coming"
  forall i : line_t do
    (buf[i].state = Pending | buf[i].state = PendingDrop) ->
      ((fill_q.valid & fill_q.line = i & fill_q.id = buf[i].id) !=
       (inflight[buf[i].id].state != EntryFree & inflight[buf[i].id].line = i))
  end;

invariant "every fill in flight has its pending line"
  forall e : id_t do
    inflight[e].state != EntryFree ->
      ((buf[inflight[e].line].state = Pending |
        buf[inflight[e].line].state = PendingDrop) &
       buf[inflight[e].line].id = e & buf[inflight[e].line].addr = inflight[e].addr)
  end;

invariant "an invalid line owes no event"
  forall i : line_t do
    buf[i].state = Invalid -> !buf[i].owed
  end;
