-- ============================================================================
-- pbuf_msg.m : Buffer, L1 and home node message model
-- ============================================================================

-- The home node serves one transaction per memory line at a time.

const
  LineCount  : 2;
  ValueCount : 2;
  SlotCount  : 2;

type
  line_t  : 0..LineCount-1;
  value_t : 0..ValueCount-1;
  slot_t  : 0..SlotCount-1;

  buf_state_t : enum { BufInvalid, BufPending, BufPendingDrop, BufValid };

  buf_entry_t : record
    state : buf_state_t;
    addr  : line_t;
    value : value_t;
  end;

  -- L1 states and transients
  l1_state_t : enum { L1I, L1IS, L1IM, L1SM, L1Install, L1S, L1M };

  l1_line_t : record
    state : l1_state_t;
    value : value_t;
  end;

  owner_t : enum { OwnNone, OwnCore, OwnOther };

  home_busy_t : enum {
    HomeIdle,
    HomePfDowngrade,
    HomeCoreGetMSnoop,
    HomeOtherSnoopBuffer,
    HomeOtherSnoopL1
  };

  home_line_t : record
    busy   : home_busy_t;
    owner  : owner_t;
    mem    : value_t;
  end;

  l1_req_t    : enum { ReqNone, ReqGetS, ReqGetM };
  to_l1_t     : enum { ToL1None, ToL1Data, ToL1Grant, ToL1Inv, ToL1Down };
  from_l1_t   : enum { FromL1None, FromL1InvAck, FromL1InvData, FromL1DownData };

  fill_msg_t : record
    valid  : boolean;
    slot   : slot_t;
    poison : boolean;
    value  : value_t;
  end;

  to_l1_msg_t : record
    kind  : to_l1_t;
    value : value_t;
  end;

  from_l1_msg_t : record
    kind  : from_l1_t;
    value : value_t;
  end;

var
  cur       : array [line_t] of value_t;
  buf       : array [slot_t] of buf_entry_t;
  l1        : array [line_t] of l1_line_t;
  home      : array [line_t] of home_line_t;

  pf_req    : array [line_t] of boolean;
  pf_slot   : array [line_t] of slot_t;
  l1_req    : array [line_t] of l1_req_t;
  snoop     : array [line_t] of boolean;
  snoop_ack : array [line_t] of boolean;
  fill      : array [line_t] of fill_msg_t;
  to_l1     : array [line_t] of to_l1_msg_t;
  from_l1   : array [line_t] of from_l1_msg_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function buffer_holds(a : line_t) : boolean;
begin
  for s : slot_t do
    if buf[s].state != BufInvalid & buf[s].addr = a then
      return true;
    end;
  end;
  return false;
end;

procedure free_slot(s : slot_t);
begin
  buf[s].state := BufInvalid;
  undefine buf[s].addr;
  undefine buf[s].value;
end;

procedure send_to_l1(a : line_t; k : to_l1_t; v : value_t);
begin
  if to_l1[a].kind != ToL1None then
    error "home to L1 channel already busy";
  end;
  to_l1[a].kind := k;
  to_l1[a].value := v;
end;

procedure send_from_l1(a : line_t; k : from_l1_t);
begin
  if from_l1[a].kind != FromL1None then
    error "L1 to home channel already busy";
  end;
  from_l1[a].kind := k;
  if k = FromL1InvData | k = FromL1DownData then
    from_l1[a].value := l1[a].value;
  else
    undefine from_l1[a].value;
  end;
end;

procedure send_snoop(a : line_t);
begin
  if snoop[a] | snoop_ack[a] then
    error "snoop channel already busy";
  end;
  snoop[a] := true;
end;

procedure send_fill(a : line_t; poison : boolean);
begin
  if fill[a].valid then
    error "second fill in flight for one line";
  end;
  fill[a].valid := true;
  fill[a].slot := pf_slot[a];
  fill[a].poison := poison;
  if poison then
    undefine fill[a].value;
  else
    fill[a].value := home[a].mem;
  end;
  pf_req[a] := false;
  undefine pf_slot[a];
end;

procedure l1_invalid(a : line_t);
begin
  l1[a].state := L1I;
  undefine l1[a].value;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  for a : line_t do
    cur[a] := 0;
    home[a].busy := HomeIdle;
    home[a].owner := OwnNone;
    home[a].mem := 0;
    l1_invalid(a);
    pf_req[a] := false;
    undefine pf_slot[a];
    l1_req[a] := ReqNone;
    snoop[a] := false;
    snoop_ack[a] := false;
    fill[a].valid := false;
    undefine fill[a].slot;
    undefine fill[a].poison;
    undefine fill[a].value;
    to_l1[a].kind := ToL1None;
    undefine to_l1[a].value;
    from_l1[a].kind := FromL1None;
    undefine from_l1[a].value;
  end;
  for s : slot_t do
    free_slot(s);
  end;
end;

-- ============================================================================
-- Prefetcher
-- ============================================================================

-- Any non-pending entry may be the victim, which covers every replacement
-- order. The prefetcher never asks for a line the buffer already holds.
ruleset a : line_t; s : slot_t do
  rule "allocate"
    buf[s].state != BufPending & buf[s].state != BufPendingDrop &
    !buffer_holds(a) & !pf_req[a] & !fill[a].valid
  ==>
  begin
    buf[s].state := BufPending;
    buf[s].addr := a;
    undefine buf[s].value;
    pf_req[a] := true;
    pf_slot[a] := s;
  end;
end;

-- ============================================================================
-- Buffer
-- ============================================================================

ruleset a : line_t do
  rule "buffer takes snoop"
    snoop[a]
  ==>
  begin
    for s : slot_t do
      if buf[s].state != BufInvalid & buf[s].addr = a then
        switch buf[s].state
        case BufValid:
          free_slot(s);
        case BufPending:
          buf[s].state := BufPendingDrop;
        else
        end;
      end;
    end;
    snoop[a] := false;
    snoop_ack[a] := true;
  end;

  rule "buffer takes fill"
    fill[a].valid
  ==>
  var s : slot_t;
  begin
    s := fill[a].slot;
    if buf[s].state = BufInvalid | buf[s].state = BufValid then
      error "fill for a line that is not pending";
    end;
    if buf[s].addr != a then
      error "fill lands on a line holding another address";
    end;
    if buf[s].state = BufPending & !fill[a].poison then
      buf[s].state := BufValid;
      buf[s].value := fill[a].value;
    else
      free_slot(s);
    end;
    fill[a].valid := false;
    undefine fill[a].slot;
    undefine fill[a].poison;
    undefine fill[a].value;
  end;
end;

-- ============================================================================
-- Core and L1
-- ============================================================================

ruleset a : line_t do
  -- Buffer lookup on L1 miss
  rule "core load misses L1"
    l1[a].state = L1I & l1_req[a] = ReqNone
  ==>
  var hit : boolean;
  begin
    hit := false;
    for s : slot_t do
      if buf[s].state != BufInvalid & buf[s].addr = a then
        switch buf[s].state
        case BufValid:
          if buf[s].value != cur[a] then
            error "buffer hit returns a stale value";
          end;
          hit := true;
          l1[a].state := L1Install;
          l1[a].value := buf[s].value;
          free_slot(s);
        case BufPending:
          buf[s].state := BufPendingDrop;
        else
        end;
      end;
    end;
    if !hit then
      l1[a].state := L1IS;
      l1_req[a] := ReqGetS;
    end;
  end;

  rule "L1 install completes"
    l1[a].state = L1Install
  ==>
  begin
    l1[a].state := L1S;
  end;

  rule "core store needs ownership"
    (l1[a].state = L1S | l1[a].state = L1I) & l1_req[a] = ReqNone
  ==>
  begin
    if l1[a].state = L1S then
      l1[a].state := L1SM;
    else
      l1[a].state := L1IM;
    end;
    undefine l1[a].value;
    l1_req[a] := ReqGetM;
  end;

  rule "L1 evicts shared line"
    l1[a].state = L1S
  ==>
  begin
    l1_invalid(a);
  end;

  -- Writeback taken at once
  rule "L1 writes back owned line"
    l1[a].state = L1M & home[a].busy = HomeIdle & to_l1[a].kind = ToL1None
  ==>
  begin
    home[a].mem := l1[a].value;
    home[a].owner := OwnNone;
    l1_invalid(a);
  end;

  ruleset v : value_t do
    rule "core stores"
      l1[a].state = L1M
    ==>
    begin
      l1[a].value := v;
      cur[a] := v;
    end;
  end;

  rule "L1 takes home message"
    to_l1[a].kind != ToL1None
  ==>
  begin
    switch to_l1[a].kind
    case ToL1Data:
      if l1[a].state != L1IS then
        error "read data in unexpected L1 state";
      end;
      l1[a].state := L1S;
      l1[a].value := to_l1[a].value;
    case ToL1Grant:
      if l1[a].state != L1IM & l1[a].state != L1SM then
        error "ownership grant in unexpected L1 state";
      end;
      l1[a].state := L1M;
      l1[a].value := to_l1[a].value;
    case ToL1Down:
      if l1[a].state != L1M then
        error "downgrade in unexpected L1 state";
      end;
      l1[a].state := L1S;
      send_from_l1(a, FromL1DownData);
    case ToL1Inv:
      switch l1[a].state
      case L1M:
        send_from_l1(a, FromL1InvData);
        l1_invalid(a);
      case L1S, L1Install:
        send_from_l1(a, FromL1InvAck);
        l1_invalid(a);
      case L1SM:
        send_from_l1(a, FromL1InvAck);
        l1[a].state := L1IM;
      case L1I, L1IS, L1IM:
        send_from_l1(a, FromL1InvAck);
      end;
    else
    end;
    to_l1[a].kind := ToL1None;
    undefine to_l1[a].value;
  end;
end;

-- ============================================================================
-- Other agent
-- ============================================================================

ruleset a : line_t do
  ruleset v : value_t do
    rule "other agent stores"
      home[a].owner = OwnOther
    ==>
    begin
      cur[a] := v;
    end;
  end;

  rule "other agent writes back"
    home[a].owner = OwnOther & home[a].busy = HomeIdle
  ==>
  begin
    home[a].mem := cur[a];
    home[a].owner := OwnNone;
  end;
end;

-- ============================================================================
-- Home node
-- ============================================================================

-- A new transaction starts only after the previous one's message to the L1 has
-- been consumed. This stands for the requester's completion message.
function home_free(a : line_t) : boolean;
begin
  return home[a].busy = HomeIdle & to_l1[a].kind = ToL1None &
         from_l1[a].kind = FromL1None;
end;

procedure other_to_shared(a : line_t);
begin
  if home[a].owner = OwnOther then
    home[a].mem := cur[a];
    home[a].owner := OwnNone;
  end;
end;

ruleset a : line_t do
  ruleset poison : boolean do
    rule "home serves prefetch read"
      home_free(a) & pf_req[a]
    ==>
    begin
      if home[a].owner = OwnCore then
        send_to_l1(a, ToL1Down, 0);
        undefine to_l1[a].value;
        home[a].busy := HomePfDowngrade;
      else
        other_to_shared(a);
        send_fill(a, poison);
      end;
    end;

    rule "home finishes prefetch read"
      home[a].busy = HomePfDowngrade & from_l1[a].kind != FromL1None
    ==>
    begin
      if from_l1[a].kind != FromL1DownData then
        error "unexpected L1 answer to a downgrade";
      end;
      home[a].mem := from_l1[a].value;
      home[a].owner := OwnNone;
      from_l1[a].kind := FromL1None;
      undefine from_l1[a].value;
      home[a].busy := HomeIdle;
      send_fill(a, poison);
    end;
  end;

  rule "home serves core read"
    home_free(a) & l1_req[a] = ReqGetS
  ==>
  begin
    if home[a].owner = OwnCore then
      error "core read while the core owns the line";
    end;
    other_to_shared(a);
    send_to_l1(a, ToL1Data, home[a].mem);
    l1_req[a] := ReqNone;
  end;

  -- Own upgrade snoops buffer
  rule "home serves core ownership"
    home_free(a) & l1_req[a] = ReqGetM
  ==>
  begin
    if home[a].owner = OwnCore then
      error "core ownership request while it owns the line";
    end;
    other_to_shared(a);
    l1_req[a] := ReqNone;
    send_snoop(a);
    home[a].busy := HomeCoreGetMSnoop;
  end;

  rule "other agent asks ownership"
    home_free(a) & home[a].owner != OwnOther
  ==>
  begin
    send_snoop(a);
    home[a].busy := HomeOtherSnoopBuffer;
  end;

  rule "home takes buffer acknowledge"
    snoop_ack[a]
  ==>
  begin
    snoop_ack[a] := false;
    switch home[a].busy
    case HomeCoreGetMSnoop:
      send_to_l1(a, ToL1Grant, home[a].mem);
      home[a].owner := OwnCore;
      home[a].busy := HomeIdle;
    case HomeOtherSnoopBuffer:
      send_to_l1(a, ToL1Inv, 0);
      undefine to_l1[a].value;
      home[a].busy := HomeOtherSnoopL1;
    else
      error "snoop acknowledge in unexpected home state";
    end;
  end;

  rule "home takes L1 acknowledge"
    home[a].busy = HomeOtherSnoopL1 & from_l1[a].kind != FromL1None
  ==>
  begin
    switch from_l1[a].kind
    case FromL1InvData:
      home[a].mem := from_l1[a].value;
    case FromL1InvAck:
    else
      error "unexpected L1 answer to an invalidation";
    end;
    from_l1[a].kind := FromL1None;
    undefine from_l1[a].value;
    home[a].owner := OwnOther;
    home[a].busy := HomeIdle;
  end;
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "no line twice in the buffer"
  forall s : slot_t do
    forall t : slot_t do
      (s != t & buf[s].state != BufInvalid & buf[t].state != BufInvalid) ->
        buf[s].addr != buf[t].addr
    end
  end;

invariant "no line twice in flight"
  forall a : line_t do
    !(pf_req[a] & fill[a].valid)
  end;

invariant "every pending entry has exactly one read in flight"
  forall s : slot_t do
    (buf[s].state = BufPending | buf[s].state = BufPendingDrop) ->
      ((pf_req[buf[s].addr] & pf_slot[buf[s].addr] = s) |
       (fill[buf[s].addr].valid & fill[buf[s].addr].slot = s))
  end;

invariant "every read in flight has its pending entry"
  forall a : line_t do
    (pf_req[a] ->
       (buf[pf_slot[a]].state != BufInvalid & buf[pf_slot[a]].state != BufValid &
        buf[pf_slot[a]].addr = a)) &
    (fill[a].valid ->
       (buf[fill[a].slot].state != BufInvalid & buf[fill[a].slot].state != BufValid &
        buf[fill[a].slot].addr = a))
  end;

invariant "an L1 copy is current"
  forall a : line_t do
    (l1[a].state = L1S | l1[a].state = L1M) -> l1[a].value = cur[a]
  end;

invariant "home copy is current without an owner"
  forall a : line_t do
    (home[a].owner = OwnNone & home[a].busy = HomeIdle) -> home[a].mem = cur[a]
  end;
