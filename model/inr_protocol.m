-- ==============================================================================
-- inr_protocol.m : retransmission protocol, one root and two children
-- ==============================================================================

-- ==============================================================================
-- Sizes
-- ==============================================================================

const
  SEQS         : 2;  -- operations of the group
  RETRIES      : 1;
  DEADLINE     : 2;  -- timeouts from first acceptance to the abort
  SLOTS        : 2;  -- at the root
  ENGINE_SLOTS : 1;  -- at each child engine
  DEPTH        : 1;  -- packets in flight per link and direction
  FAULTS       : 1;  -- poison or truncation events per run

  -- A replay or resend that finds the context busy waits in one place per
  -- node when these are set, and is dropped otherwise. Both are off to keep
  -- the run of make model under five minutes.
  ENGINE_WAIT  : false;
  ROOT_WAIT    : false;

type
  child_t      : scalarset(2);
  seq_t        : 0..SEQS-1;
  base_t       : 0..SEQS;
  slot_index_t : 0..SLOTS-1;
  tick_t       : 0..DEADLINE;
  count_t      : 0..DEPTH;
  load_t       : 0..16;

  entry_state_t  : enum { IDLE, COLLECT, UPWAIT, RETAIN, ABORTED, RELEASED };
  send_kind_t    : enum { SEND_PARTIAL, SEND_MULTICAST, SEND_REPLAY, SEND_RESEND };
  up_kind_t      : enum { UP_CONTRIBUTION, UP_ABORT };
  down_kind_t    : enum { DN_RESULT, DN_REQUEST, DN_ABORT,
                          DN_NACK_NO_SLOT, DN_NACK_WINDOW, DN_NACK_STALE };
  source_state_t : enum { WAITING, SENT, DONE };

-- ==============================================================================
-- Node state
-- ==============================================================================

  -- Fields that do not apply to the current state are left undefined.
  entry_t : record
    state    : entry_state_t;
    slot     : slot_index_t;
    arrived  : array [child_t] of boolean;
    ticks    : tick_t;
    complete : boolean;
    pending  : boolean;
    below    : boolean;  -- opened by a child's packet
  end;

  slot_t : record
    owner    : seq_t;
    draining : boolean;
    settled  : boolean;
    merged   : array [child_t] of boolean;
    own      : boolean;
    result   : boolean;
    poison   : boolean;
  end;

  context_t : record
    kind   : send_kind_t;
    seq    : seq_t;
    slot   : slot_index_t;
    target : child_t;
    torn   : boolean;
  end;

  node_t : record
    base    : base_t;
    entry   : array [seq_t] of entry_t;
    slot    : array [slot_index_t] of slot_t;
    context : context_t;
    waiting : context_t;  -- replay or resend waiting for the context
  end;

var
  root        : node_t;
  engine      : array [child_t] of node_t;
  source      : array [child_t] of array [seq_t] of source_state_t;
  up          : array [child_t] of array [seq_t] of array [up_kind_t] of count_t;
  down        : array [child_t] of array [seq_t] of array [down_kind_t] of count_t;
  faults_left : 0..FAULTS;

-- ==============================================================================
-- Links
-- ==============================================================================

function up_load(c : child_t) : load_t;
var total : load_t;
begin
  total := 0;
  for s : seq_t do
    for k : up_kind_t do
      total := total + up[c][s][k];
    end;
  end;
  return total;
end;

function down_load(c : child_t) : load_t;
var total : load_t;
begin
  total := 0;
  for s : seq_t do
    for k : down_kind_t do
      total := total + down[c][s][k];
    end;
  end;
  return total;
end;

-- A packet sent into a full link is lost.
procedure send_up(c : child_t; s : seq_t; k : up_kind_t);
begin
  if up_load(c) < DEPTH then
    up[c][s][k] := up[c][s][k] + 1;
  end;
end;

procedure send_down(c : child_t; s : seq_t; k : down_kind_t);
begin
  if down_load(c) < DEPTH then
    down[c][s][k] := down[c][s][k] + 1;
  end;
end;

-- ==============================================================================
-- Window and slots
-- ==============================================================================

function context_busy(var n : node_t) : boolean;
begin
  return !isundefined(n.context.kind);
end;

function send_waits(var n : node_t) : boolean;
begin
  return !isundefined(n.waiting.kind);
end;

-- A slot stays while a send in the context or waiting for it still reads it.
function slot_read(var n : node_t; i : slot_index_t) : boolean;
begin
  if context_busy(n) then
    if n.context.slot = i then
      return true;
    end;
  end;
  if send_waits(n) then
    if n.waiting.slot = i then
      return true;
    end;
  end;
  return false;
end;

procedure advance_base(var n : node_t);
begin
  for s : seq_t do
    if s = n.base & n.entry[s].state = RELEASED then
      n.base := n.base + 1;
    end;
  end;
end;

procedure free_slot(var n : node_t; i : slot_index_t);
begin
  if slot_read(n, i) then
    n.slot[i].draining := true;
  else
    undefine n.slot[i];
  end;
end;

procedure drop_slot(var n : node_t; s : seq_t);
begin
  if !isundefined(n.entry[s].slot) then
    free_slot(n, n.entry[s].slot);
  end;
  undefine n.entry[s].slot;
  undefine n.entry[s].arrived;
  undefine n.entry[s].ticks;
  undefine n.entry[s].complete;
  undefine n.entry[s].pending;
end;

procedure release(var n : node_t; s : seq_t);
begin
  drop_slot(n, s);
  n.entry[s].state := RELEASED;
  advance_base(n);
end;

-- Completion of s releases s - 1, the scaled form of s + 4 releasing s.
-- Every child has then closed s - 1, so an entry left IDLE by lost
-- packets goes as well.
procedure release_older(var n : node_t; s : seq_t);
begin
  if s > 0 then
    switch n.entry[s - 1].state
    case IDLE, RETAIN, ABORTED:
      release(n, s - 1);
    else
    end;
  end;
end;

-- An IDLE base entry behind one opened from below is released by the
-- group deadline. A child opens s + 1 only after it has closed s, so no
-- child can still be waiting on it.
function forgotten(var n : node_t) : boolean;
begin
  if n.base = SEQS then
    return false;
  end;
  if n.entry[n.base].state != IDLE then
    return false;
  end;
  for s : seq_t do
    if s > n.base & n.entry[s].state != IDLE then
      if n.entry[s].below then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure start_send(var n : node_t; k : send_kind_t; s : seq_t);
begin
  n.context.kind := k;
  n.context.seq  := s;
  n.context.slot := n.entry[s].slot;
  n.context.torn := false;
end;

-- The one waiting place is the scaled form of the 64 in the engine.
procedure queue_send(var n : node_t; k : send_kind_t; s : seq_t; wait : boolean);
begin
  if !context_busy(n) then
    start_send(n, k, s);
  elsif wait & !send_waits(n) then
    n.waiting.kind := k;
    n.waiting.seq  := s;
    n.waiting.slot := n.entry[s].slot;
    n.waiting.torn := false;
  end;
end;

procedure new_slot(var n : node_t; i : slot_index_t; s : seq_t);
begin
  n.slot[i].owner    := s;
  n.slot[i].draining := false;
  n.slot[i].settled  := true;
  n.slot[i].poison   := false;
  n.entry[s].slot    := i;
  n.entry[s].ticks   := 0;
  n.entry[s].pending := false;
end;

-- ==============================================================================
-- Root
-- ==============================================================================

function root_free_slot() : 0..SLOTS;
begin
  for i : slot_index_t do
    if isundefined(root.slot[i].owner) then
      return i;
    end;
  end;
  return SLOTS;
end;

procedure root_abort(s : seq_t);
begin
  drop_slot(root, s);
  root.entry[s].state := ABORTED;
  for c : child_t do
    send_down(c, s, DN_ABORT);
  end;
end;

procedure root_complete(s : seq_t);
begin
  alias e : root.entry[s] do
    e.state    := RETAIN;
    e.complete := false;
    undefine e.ticks;
    undefine e.arrived;
    root.slot[e.slot].settled := false;
    if context_busy(root) then
      e.pending := true;
    else
      start_send(root, SEND_MULTICAST, s);
    end;
  end;
  release_older(root, s);
end;

procedure root_contribution(c : child_t; s : seq_t; truncated : boolean);
var i : 0..SLOTS;
var full : boolean;
begin
  if s < root.base then
    send_down(c, s, DN_NACK_STALE);
    return;
  end;

  alias e : root.entry[s] do
    switch e.state
    case IDLE:
      i := root_free_slot();
      if i = SLOTS then
        send_down(c, s, DN_NACK_NO_SLOT);
        return;
      end;
      new_slot(root, i, s);
      for d : child_t do
        root.slot[i].merged[d] := false;
        e.arrived[d] := false;
      end;
      e.state := COLLECT;
      e.below := true;

    case COLLECT:
      if e.arrived[c] then
        return;
      end;

    case RETAIN:
      if !e.complete then
        return;
      end;
      if root.slot[e.slot].poison then
        send_down(c, s, DN_ABORT);
        return;
      end;
      if !context_busy(root) then
        start_send(root, SEND_REPLAY, s);
        root.context.target := c;
      elsif ROOT_WAIT & !send_waits(root) then
        queue_send(root, SEND_REPLAY, s, true);
        root.waiting.target := c;
      end;
      return;

    case ABORTED:
      send_down(c, s, DN_ABORT);
      return;

    case RELEASED:
      send_down(c, s, DN_NACK_STALE);
      return;

    else
      error "root: contribution in an unexpected state";
    end;

    -- accept and merge
    assert !root.slot[e.slot].merged[c] "root: child counted twice";
    e.arrived[c] := true;
    root.slot[e.slot].merged[c] := true;
    if truncated then
      root.slot[e.slot].poison := true;
    end;

    full := true;
    for d : child_t do
      if !e.arrived[d] then
        full := false;
      end;
    end;
    if full then
      root_complete(s);
    elsif truncated then
      root_abort(s);
    end;
  end;
end;

procedure root_abort_from_child(c : child_t; s : seq_t);
begin
  if s < root.base then
    return;
  end;

  switch root.entry[s].state
  case IDLE:
    root.entry[s].state := ABORTED;
    root.entry[s].below := true;
    for d : child_t do
      send_down(d, s, DN_ABORT);
    end;
  case COLLECT:
    root_abort(s);
  case RETAIN, ABORTED, RELEASED:
  else
    error "root: ABORT in an unexpected state";
  end;
end;

procedure root_receive(c : child_t; s : seq_t; k : up_kind_t);
begin
  switch k
  case UP_CONTRIBUTION:
    root_contribution(c, s, false);
  case UP_ABORT:
    root_abort_from_child(c, s);
  end;
end;

-- ==============================================================================
-- Child engines
-- ==============================================================================

function engine_free_slot(c : child_t) : 0..SLOTS;
begin
  for i : slot_index_t do
    if i < ENGINE_SLOTS & isundefined(engine[c].slot[i].owner) then
      return i;
    end;
  end;
  return SLOTS;
end;

-- The engine's own children are folded into one source per child engine,
-- and the engine's packets to it are delivered at once.
procedure source_abort(c : child_t; s : seq_t);
begin
  if source[c][s] = WAITING | source[c][s] = SENT then
    source[c][s] := DONE;
  end;
end;

procedure engine_abort(c : child_t; s : seq_t; from_parent : boolean);
begin
  drop_slot(engine[c], s);
  engine[c].entry[s].state := ABORTED;
  source_abort(c, s);
  if !from_parent then
    send_up(c, s, UP_ABORT);
  end;
end;

-- Contribution from the engine's own children, folded into one source.
procedure engine_take(c : child_t; s : seq_t);
var i : 0..SLOTS;
begin
  if s < engine[c].base then
    source_abort(c, s);
    return;
  end;

  alias n : engine[c]; e : engine[c].entry[s] do
    switch e.state
    case IDLE:
      i := engine_free_slot(c);
      if i = SLOTS then
        return;
      end;
      new_slot(n, i, s);
      n.slot[i].own     := true;
      n.slot[i].settled := false;

      -- one child, so the bitmap is full at once
      e.state    := UPWAIT;
      e.below    := true;
      e.complete := false;
      if context_busy(n) then
        e.pending := true;
      else
        start_send(n, SEND_PARTIAL, s);
      end;
      release_older(n, s);

    case UPWAIT:

    case RETAIN:
      if !e.complete then
        return;
      end;
      if n.slot[e.slot].poison then
        source_abort(c, s);
        return;
      end;
      queue_send(n, SEND_REPLAY, s, ENGINE_WAIT);

    case ABORTED, RELEASED:
      source_abort(c, s);

    else
      error "engine: contribution in an unexpected state";
    end;
  end;
end;

procedure engine_resend(c : child_t; s : seq_t);
begin
  if engine[c].entry[s].complete then
    queue_send(engine[c], SEND_RESEND, s, ENGINE_WAIT);
  end;
end;

procedure engine_result(c : child_t; s : seq_t);
begin
  if s < engine[c].base then
    return;
  end;

  alias n : engine[c]; e : engine[c].entry[s] do
    switch e.state
    case UPWAIT:
      -- A resend that reads the slot after the store carries the result,
      -- so it ends with the discard flag.
      if context_busy(n) then
        if n.context.slot = e.slot then
          n.context.torn := true;
        end;
      end;
      if send_waits(n) then
        if n.waiting.slot = e.slot then
          n.waiting.torn := true;
        end;
      end;
      n.slot[e.slot].result  := true;
      n.slot[e.slot].settled := false;
      undefine n.slot[e.slot].own;
      undefine e.ticks;
      e.state    := RETAIN;
      e.complete := false;
      if context_busy(n) then
        e.pending := true;
      else
        start_send(n, SEND_MULTICAST, s);
      end;
    else
    end;
  end;
end;

procedure engine_request(c : child_t; s : seq_t);
begin
  if s < engine[c].base then
    return;
  end;

  switch engine[c].entry[s].state
  case UPWAIT:
    engine_resend(c, s);
  else
  end;
end;

procedure engine_nack(c : child_t; s : seq_t; k : down_kind_t);
begin
  if s < engine[c].base then
    return;
  end;

  -- NO_SLOT and WINDOW wait for the next retry deadline.
  if engine[c].entry[s].state = UPWAIT & k = DN_NACK_STALE then
    engine_abort(c, s, true);
  end;
end;

procedure engine_abort_from_parent(c : child_t; s : seq_t);
begin
  if s < engine[c].base then
    return;
  end;

  switch engine[c].entry[s].state
  case IDLE:
    engine[c].entry[s].state := ABORTED;
    engine[c].entry[s].below := false;
    source_abort(c, s);
  case UPWAIT:
    engine_abort(c, s, true);
  case RETAIN, ABORTED, RELEASED:
  else
    error "engine: ABORT in an unexpected state";
  end;
end;

procedure engine_receive(c : child_t; s : seq_t; k : down_kind_t);
begin
  switch k
  case DN_RESULT:
    engine_result(c, s);
  case DN_REQUEST:
    engine_request(c, s);
  case DN_ABORT:
    engine_abort_from_parent(c, s);
  else
    engine_nack(c, s, k);
  end;
end;

-- ==============================================================================
-- Start state
-- ==============================================================================

startstate "idle tree"
begin
  undefine root;
  undefine engine;
  root.base := 0;
  for s : seq_t do
    root.entry[s].state := IDLE;
  end;
  for c : child_t do
    engine[c].base := 0;
    for s : seq_t do
      engine[c].entry[s].state := IDLE;
      source[c][s] := WAITING;
      for k : up_kind_t do
        up[c][s][k] := 0;
      end;
      for k : down_kind_t do
        down[c][s][k] := 0;
      end;
    end;
  end;
  faults_left  := FAULTS;
end;

-- ==============================================================================
-- Root rules
-- ==============================================================================

ruleset c : child_t; s : seq_t; k : up_kind_t do
  rule "root receives"
    up[c][s][k] > 0
  ==>
  begin
    up[c][s][k] := up[c][s][k] - 1;
    root_receive(c, s, k);
  end;

  -- The network delivers a copy and keeps the packet, which is how
  -- duplication is modelled without room for a second packet.
  rule "root receives a duplicate"
    up[c][s][k] > 0
  ==>
  begin
    root_receive(c, s, k);
  end;

  rule "root receives truncated"
    up[c][s][k] > 0 & k = UP_CONTRIBUTION & faults_left > 0
  ==>
  begin
    up[c][s][k] := up[c][s][k] - 1;
    faults_left := faults_left - 1;
    root_contribution(c, s, true);
  end;

  rule "up packet lost"
    up[c][s][k] > 0
  ==>
  begin
    up[c][s][k] := up[c][s][k] - 1;
  end;


end;

ruleset s : seq_t do
  -- Retention outlasts the abort deadline of every child, so a child's
  -- operation has closed before the root lets go of its result.
  rule "root retention expires"
    (root.entry[s].state = RETAIN & root.entry[s].complete
     & forall c : child_t do
         engine[c].entry[s].state = RETAIN
         | engine[c].entry[s].state = ABORTED
         | engine[c].entry[s].state = RELEASED
       end)
    | root.entry[s].state = ABORTED
  ==>
  begin
    release(root, s);
  end;

  rule "root starts a pending send"
    !context_busy(root) & root.entry[s].state = RETAIN & root.entry[s].pending
  ==>
  begin
    root.entry[s].pending := false;
    start_send(root, SEND_MULTICAST, s);
  end;
end;

-- Every node runs the same timeout, so time advances for all open
-- operations at once.
function timers_running() : boolean;
begin
  for s : seq_t do
    if root.entry[s].state = COLLECT then
      return true;
    end;
    for c : child_t do
      if engine[c].entry[s].state = UPWAIT then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Packets still in flight at a timeout are lost, so the network delivers
-- within the timeout interval in which a packet was sent or not at all.
rule "timeout"
  timers_running()
==>
begin
  for c : child_t do
    for s : seq_t do
      for k : up_kind_t do
        up[c][s][k] := 0;
      end;
      for k : down_kind_t do
        down[c][s][k] := 0;
      end;
    end;
  end;

  for s : seq_t do
    if root.entry[s].state = COLLECT then
      root.entry[s].ticks := root.entry[s].ticks + 1;
      if root.entry[s].ticks <= RETRIES then
        for c : child_t do
          if !root.entry[s].arrived[c] then
            send_down(c, s, DN_REQUEST);
          end;
        end;
      else
        root_abort(s);
      end;
    end;
  end;

  for c : child_t do
    for s : seq_t do
      if engine[c].entry[s].state = UPWAIT then
        engine[c].entry[s].ticks := engine[c].entry[s].ticks + 1;
        if engine[c].entry[s].ticks <= RETRIES then
          engine_resend(c, s);
        else
          engine_abort(c, s, false);
        end;
      end;
    end;
  end;
end;

rule "root send done"
  context_busy(root)
==>
var i : slot_index_t;
var s : seq_t;
begin
  i := root.context.slot;
  s := root.context.seq;
  assert root.slot[i].owner = s "root: send context reads a slot it does not own";

  switch root.context.kind
  case SEND_MULTICAST:
    root.slot[i].settled := true;
    if !root.slot[i].poison then
      for c : child_t do
        assert root.slot[i].merged[c] "root: result misses a child";
        send_down(c, s, DN_RESULT);
      end;
    end;

    -- A send can outlive its phase under egress backpressure, so the
    -- send-done acts only on an entry still waiting for it.
    if root.entry[s].state = RETAIN then
      if root.slot[i].poison then
        root_abort(s);
      else
        root.entry[s].complete := true;
      end;
    end;

  case SEND_REPLAY:
    assert root.slot[i].settled "root: replay read an unsettled slot";
    if !root.slot[i].poison then
      send_down(root.context.target, s, DN_RESULT);
    end;

  else
    error "root: unexpected send kind";
  end;

  undefine root.context;
  if root.slot[i].draining & !slot_read(root, i) then
    undefine root.slot[i];
  end;
end;

rule "root starts a waiting send"
  !context_busy(root) & send_waits(root)
==>
begin
  root.context := root.waiting;
  undefine root.waiting;
end;

rule "root group deadline releases a forgotten operation"
  forgotten(root)
==>
begin
  release(root, root.base);
end;

ruleset i : slot_index_t do
  rule "root slot poisoned"
    faults_left > 0 & !isundefined(root.slot[i].owner) & !root.slot[i].draining
    & !root.slot[i].poison
  ==>
  var s : seq_t;
  begin
    faults_left := faults_left - 1;
    s := root.slot[i].owner;
    root.slot[i].poison := true;
    if root.entry[s].state = COLLECT then
      root_abort(s);
    end;
  end;
end;

-- ==============================================================================
-- Child engine rules
-- ==============================================================================

ruleset c : child_t; s : seq_t; k : down_kind_t do
  rule "engine receives"
    down[c][s][k] > 0
  ==>
  begin
    down[c][s][k] := down[c][s][k] - 1;
    engine_receive(c, s, k);
  end;

  rule "engine receives a duplicate"
    down[c][s][k] > 0
  ==>
  begin
    engine_receive(c, s, k);
  end;

  rule "down packet lost"
    down[c][s][k] > 0
  ==>
  begin
    down[c][s][k] := down[c][s][k] - 1;
  end;


end;

ruleset c : child_t; s : seq_t do
  rule "engine retention expires"
    (engine[c].entry[s].state = RETAIN & engine[c].entry[s].complete
     & source[c][s] != SENT)
    | engine[c].entry[s].state = ABORTED
  ==>
  begin
    release(engine[c], s);
  end;

  rule "engine starts a pending send"
    !context_busy(engine[c]) & !isundefined(engine[c].entry[s].pending)
    & engine[c].entry[s].pending
  ==>
  begin
    engine[c].entry[s].pending := false;
    switch engine[c].entry[s].state
    case UPWAIT:
      start_send(engine[c], SEND_PARTIAL, s);
    case RETAIN:
      start_send(engine[c], SEND_MULTICAST, s);
    else
      error "engine: pending send in an unexpected state";
    end;
  end;

  rule "source contributes"
    source[c][s] = WAITING
    & (s = 0 | source[c][s - 1] = DONE)
  ==>
  begin
    source[c][s] := SENT;
    engine_take(c, s);
  end;

  rule "source resends"
    source[c][s] = SENT
  ==>
  begin
    engine_take(c, s);
  end;
end;

ruleset c : child_t do
  rule "engine send done"
    context_busy(engine[c])
  ==>
  var i : slot_index_t;
  var s : seq_t;
  begin
    i := engine[c].context.slot;
    s := engine[c].context.seq;
    assert engine[c].slot[i].owner = s "engine: send context reads a slot it does not own";

    alias n : engine[c]; sl : engine[c].slot[i] do
      switch n.context.kind
      case SEND_PARTIAL:
        assert !n.context.torn "engine: upward partial overwritten by a RESULT";
        if n.entry[s].state = UPWAIT then
          n.entry[s].complete := true;
          sl.settled := true;
        end;
        if !sl.poison then
          send_up(c, s, UP_CONTRIBUTION);
        end;

      case SEND_RESEND:
        if !sl.poison & !n.context.torn then
          send_up(c, s, UP_CONTRIBUTION);
        end;

      case SEND_MULTICAST:
        sl.settled := true;
        if !sl.poison then
          assert sl.result "engine: multicast of a damaged result";
          if source[c][s] = SENT then
            source[c][s] := DONE;
          end;
        end;
        if n.entry[s].state = RETAIN then
          if sl.poison then
            engine_abort(c, s, true);
          else
            n.entry[s].complete := true;
          end;
        end;

      case SEND_REPLAY:
        assert sl.settled & sl.result "engine: replay read an unsettled slot";
        if !sl.poison & source[c][s] = SENT then
          source[c][s] := DONE;
        end;
      end;

      undefine n.context;
      if sl.draining & !slot_read(n, i) then
        undefine engine[c].slot[i];
      end;
    end;
  end;
end;

ruleset c : child_t do
  rule "engine starts a waiting send"
    !context_busy(engine[c]) & send_waits(engine[c])
  ==>
  begin
    engine[c].context := engine[c].waiting;
    undefine engine[c].waiting;
  end;

  rule "engine group deadline releases a forgotten operation"
    forgotten(engine[c])
  ==>
  begin
    release(engine[c], engine[c].base);
  end;
end;

ruleset c : child_t; i : slot_index_t do
  rule "engine slot poisoned"
    faults_left > 0 & !isundefined(engine[c].slot[i].owner)
    & !engine[c].slot[i].draining & !engine[c].slot[i].poison
  ==>
  var s : seq_t;
  begin
    faults_left := faults_left - 1;
    s := engine[c].slot[i].owner;
    engine[c].slot[i].poison := true;
    if engine[c].entry[s].state = UPWAIT then
      engine_abort(c, s, false);
    end;
  end;
end;

-- ==============================================================================
-- Properties
-- ==============================================================================

function node_slots_consistent(var n : node_t) : boolean;
begin
  for s : seq_t do
    if !isundefined(n.entry[s].slot) then
      if isundefined(n.slot[n.entry[s].slot].owner) then
        return false;
      end;
      if n.slot[n.entry[s].slot].owner != s | n.slot[n.entry[s].slot].draining then
        return false;
      end;
    end;
  end;
  for i : slot_index_t do
    if !isundefined(n.slot[i].owner) & !n.slot[i].draining then
      if isundefined(n.entry[n.slot[i].owner].slot) then
        return false;
      end;
      if n.entry[n.slot[i].owner].slot != i then
        return false;
      end;
    end;
    if !isundefined(n.slot[i].owner) & n.slot[i].draining then
      if !slot_read(n, i) then
        return false;
      end;
    end;
  end;
  if context_busy(n) then
    if isundefined(n.slot[n.context.slot].owner) then
      return false;
    end;
  end;
  if send_waits(n) then
    if isundefined(n.slot[n.waiting.slot].owner) then
      return false;
    end;
  end;
  return true;
end;

invariant "a slot has one owner"
  node_slots_consistent(root)
  & forall c : child_t do node_slots_consistent(engine[c]) end;

invariant "open operations hold a slot and a live deadline"
  forall s : seq_t do
    ((root.entry[s].state = COLLECT)
      -> (!isundefined(root.entry[s].slot) & root.entry[s].ticks < DEADLINE))
    & forall c : child_t do
        (engine[c].entry[s].state = UPWAIT)
          -> (!isundefined(engine[c].entry[s].slot) & engine[c].entry[s].ticks < DEADLINE)
      end
  end;

invariant "the root bitmap matches the merged data"
  forall s : seq_t do
    root.entry[s].state = COLLECT
      -> forall c : child_t do
           root.entry[s].arrived[c] = root.slot[root.entry[s].slot].merged[c]
         end
  end;

function node_quiet(var n : node_t) : boolean;
begin
  if context_busy(n) | send_waits(n) then
    return false;
  end;
  for s : seq_t do
    if n.entry[s].state != IDLE & n.entry[s].state != RELEASED then
      return false;
    end;
  end;
  return true;
end;

function node_window_clear(var n : node_t) : boolean;
begin
  for s : seq_t do
    if n.entry[s].state = RELEASED & s >= n.base then
      return false;
    end;
  end;
  return true;
end;

-- Nothing in flight, every source has its outcome and no entry is open.
function quiet() : boolean;
begin
  if !node_quiet(root) then
    return false;
  end;
  for c : child_t do
    if !node_quiet(engine[c]) | up_load(c) != 0 | down_load(c) != 0 then
      return false;
    end;
    for s : seq_t do
      if source[c][s] = WAITING | source[c][s] = SENT then
        return false;
      end;
    end;
  end;
  return true;
end;

function settled_tree() : boolean;
begin
  return quiet() & node_window_clear(root)
         & forall c : child_t do node_window_clear(engine[c]) end;
end;

rule "tree settled"
  settled_tree()
==>
begin
end;
