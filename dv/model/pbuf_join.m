-- ============================================================================
-- pbuf_join.m : Shared fill of one LLC read for two cores
-- ============================================================================

-- Sharer bits are set when a read is served and cleared only by a snoop. The
-- home node snoops the buffers of its sharers, then their L1s, before it grants
-- ownership.

const
  CoreCount  : 3;
  ValueCount : 2;

type
  core_t  : 0..CoreCount-1;
  value_t : 0..ValueCount-1;

  buf_state_t : enum { BufInvalid, BufPending, BufPendingDrop, BufValid };

  buf_entry_t : record
    state : buf_state_t;
    value : value_t;
  end;

  -- Cores only load, so the L1 needs no ownership states
  l1_state_t : enum { L1I, L1IS, L1Install, L1S };

  l1_line_t : record
    state : l1_state_t;
    value : value_t;
  end;

  home_busy_t : enum { HomeIdle, HomeSnoopBuffers, HomeSnoopL1s };

  -- Prefetch read in flight
  read_t : record
    out       : boolean;
    core      : core_t;
    has_join  : boolean;
    joiner    : core_t;
    join_sent : boolean;
    joined    : boolean;
    served    : boolean;
  end;

  fill_msg_t : record
    valid  : boolean;
    joined : boolean;
    poison : boolean;
    value  : value_t;
  end;

var
  cur        : value_t;
  mem        : value_t;
  other_owns : boolean;
  busy       : home_busy_t;
  sharer     : array [core_t] of boolean;

  buf        : array [core_t] of buf_entry_t;
  l1         : array [core_t] of l1_line_t;
  l1_req     : array [core_t] of boolean;
  l1_data    : array [core_t] of boolean;
  l1_data_v  : array [core_t] of value_t;

  rd         : read_t;
  fill       : fill_msg_t;

  snoop      : boolean;
  snoop_ack  : boolean;
  snoop_mask : array [core_t] of boolean;
  l1_inv     : array [core_t] of boolean;
  l1_inv_ack : array [core_t] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

procedure free_entry(c : core_t);
begin
  buf[c].state := BufInvalid;
  undefine buf[c].value;
end;

procedure l1_invalid(c : core_t);
begin
  l1[c].state := L1I;
  undefine l1[c].value;
end;

procedure clear_read();
begin
  rd.out := false;
  undefine rd.core;
  rd.has_join := false;
  undefine rd.joiner;
  rd.join_sent := false;
  rd.joined := false;
  rd.served := false;
end;

procedure take_ownership_back();
begin
  if other_owns then
    mem := cur;
    other_owns := false;
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  cur := 0;
  mem := 0;
  other_owns := false;
  busy := HomeIdle;
  clear_read();
  fill.valid := false;
  undefine fill.joined;
  undefine fill.poison;
  undefine fill.value;
  snoop := false;
  snoop_ack := false;
  for c : core_t do
    sharer[c] := false;
    free_entry(c);
    l1_invalid(c);
    l1_req[c] := false;
    l1_data[c] := false;
    undefine l1_data_v[c];
    snoop_mask[c] := false;
    l1_inv[c] := false;
    l1_inv_ack[c] := false;
  end;
end;

-- ============================================================================
-- Arbiter
-- ============================================================================

ruleset c : core_t do
  -- Read for a buffer miss
  rule "prefetch read"
    !rd.out & !fill.valid & buf[c].state = BufInvalid
  ==>
  begin
    rd.out := true;
    rd.core := c;
    buf[c].state := BufPending;
    undefine buf[c].value;
  end;

  -- Join until the fill lands
  rule "join read"
    rd.out & rd.core != c & !rd.has_join & buf[c].state = BufInvalid
  ==>
  begin
    rd.has_join := true;
    rd.joiner := c;
    rd.join_sent := true;
    buf[c].state := BufPending;
    undefine buf[c].value;
  end;
end;

-- ============================================================================
-- Buffers
-- ============================================================================

rule "buffers take snoop"
  snoop
==>
begin
  for c : core_t do
    if snoop_mask[c] then
      switch buf[c].state
      case BufValid:
        free_entry(c);
      case BufPending:
        buf[c].state := BufPendingDrop;
      else
      end;
    end;
  end;
  snoop := false;
  snoop_ack := true;
end;

-- The joiner's line is installed only if the home node took the join.
rule "buffers take fill"
  fill.valid
==>
begin
  if buf[rd.core].state != BufPending & buf[rd.core].state != BufPendingDrop then
    error "fill for a requester line that is not pending";
  end;
  if buf[rd.core].state = BufPending & !fill.poison then
    buf[rd.core].state := BufValid;
    buf[rd.core].value := fill.value;
  else
    free_entry(rd.core);
  end;
  if rd.has_join then
    if buf[rd.joiner].state != BufPending & buf[rd.joiner].state != BufPendingDrop then
      error "fill for a joiner line that is not pending";
    end;
    if buf[rd.joiner].state = BufPending & !fill.poison & fill.joined then
      buf[rd.joiner].state := BufValid;
      buf[rd.joiner].value := fill.value;
    else
      free_entry(rd.joiner);
    end;
  end;
  fill.valid := false;
  undefine fill.joined;
  undefine fill.poison;
  undefine fill.value;
  clear_read();
end;

-- ============================================================================
-- Cores and L1s
-- ============================================================================

ruleset c : core_t do
  rule "core load misses L1"
    l1[c].state = L1I & !l1_req[c]
  ==>
  begin
    switch buf[c].state
    case BufValid:
      if buf[c].value != cur then
        error "buffer hit returns a stale value";
      end;
      l1[c].state := L1Install;
      l1[c].value := buf[c].value;
      free_entry(c);
    case BufPending:
      buf[c].state := BufPendingDrop;
      l1[c].state := L1IS;
      l1_req[c] := true;
    else
      l1[c].state := L1IS;
      l1_req[c] := true;
    end;
  end;

  rule "L1 install completes"
    l1[c].state = L1Install
  ==>
  begin
    l1[c].state := L1S;
  end;

  rule "L1 evicts shared line"
    l1[c].state = L1S
  ==>
  begin
    l1_invalid(c);
  end;

  rule "L1 takes data"
    l1_data[c]
  ==>
  begin
    if l1[c].state != L1IS then
      error "read data in unexpected L1 state";
    end;
    l1[c].state := L1S;
    l1[c].value := l1_data_v[c];
    l1_data[c] := false;
    undefine l1_data_v[c];
  end;

  -- Installing line removed too
  rule "L1 takes invalidation"
    l1_inv[c]
  ==>
  begin
    if l1[c].state = L1S | l1[c].state = L1Install then
      l1_invalid(c);
    end;
    l1_inv[c] := false;
    l1_inv_ack[c] := true;
  end;
end;

-- ============================================================================
-- Other agent
-- ============================================================================

ruleset v : value_t do
  rule "other agent stores"
    other_owns
  ==>
  begin
    cur := v;
  end;
end;

rule "other agent writes back"
  other_owns & busy = HomeIdle
==>
begin
  mem := cur;
  other_owns := false;
end;

-- ============================================================================
-- Home node
-- ============================================================================

-- A new transaction starts only after the L1s have taken the replies of the
-- previous ones. This stands for the requesters' completion messages.
function home_free() : boolean;
begin
  return busy = HomeIdle & forall c : core_t do !l1_data[c] end;
end;

-- Early join added to read
rule "home takes join"
  rd.join_sent
==>
begin
  if !rd.served then
    rd.joined := true;
  end;
  rd.join_sent := false;
end;

ruleset poison : boolean do
  rule "home serves prefetch read"
    rd.out & !rd.served & busy = HomeIdle
  ==>
  begin
    take_ownership_back();
    sharer[rd.core] := true;
    if rd.joined then
      sharer[rd.joiner] := true;
    end;
    rd.served := true;
    fill.valid := true;
    fill.joined := rd.joined;
    fill.poison := poison;
    if poison then
      undefine fill.value;
    else
      fill.value := mem;
    end;
  end;
end;

ruleset c : core_t do
  rule "home serves core read"
    l1_req[c] & busy = HomeIdle & !l1_data[c]
  ==>
  begin
    take_ownership_back();
    sharer[c] := true;
    l1_req[c] := false;
    l1_data[c] := true;
    l1_data_v[c] := mem;
  end;
end;

rule "other agent asks ownership"
  home_free() & !other_owns
==>
begin
  for c : core_t do
    snoop_mask[c] := sharer[c];
  end;
  snoop := true;
  busy := HomeSnoopBuffers;
end;

rule "home takes buffer acknowledge"
  snoop_ack
==>
begin
  if busy != HomeSnoopBuffers then
    error "snoop acknowledge in unexpected home state";
  end;
  snoop_ack := false;
  for c : core_t do
    if snoop_mask[c] then
      l1_inv[c] := true;
    end;
  end;
  busy := HomeSnoopL1s;
end;

rule "home takes L1 acknowledges"
  busy = HomeSnoopL1s &
  forall c : core_t do !l1_inv[c] end
==>
begin
  for c : core_t do
    if snoop_mask[c] then
      sharer[c] := false;
    end;
    snoop_mask[c] := false;
    l1_inv_ack[c] := false;
  end;
  other_owns := true;
  busy := HomeIdle;
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "an L1 copy is current"
  forall c : core_t do
    l1[c].state = L1S -> l1[c].value = cur
  end;

invariant "every pending line belongs to the read in flight"
  forall c : core_t do
    (buf[c].state = BufPending | buf[c].state = BufPendingDrop) ->
      (rd.out & (rd.core = c | (rd.has_join & rd.joiner = c)))
  end;

invariant "the read in flight has its requester line"
  rd.out -> (buf[rd.core].state = BufPending | buf[rd.core].state = BufPendingDrop);

invariant "a joined read names two cores"
  rd.has_join -> rd.joiner != rd.core;

invariant "a valid buffer line is attributed to its core"
  forall c : core_t do
    buf[c].state = BufValid -> sharer[c]
  end;
