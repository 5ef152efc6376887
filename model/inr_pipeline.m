-- ==============================================================================
-- inr_pipeline.m : event pipeline of one inner node, cycle by cycle
-- ==============================================================================

-- ==============================================================================
-- Sizes and forwarding
-- ==============================================================================

const
  SEQ_SPACE     : 4;  -- two-bit sequence numbers
  WINDOW        : 2;
  SLOTS         : 2;
  CONTEXTS      : 1;  -- send contexts
  RETRIES       : 1;
  DEADLINE      : 2;
  HEADERS       : 4;  -- ingress headers per run
  INTERNAL      : 1;  -- timer, group timer and poison events per run

  -- Forwarding paths. P6 is the write-back stage and P7 the write that
  -- left it in the previous cycle. A RAM read of the row written in the
  -- same cycle returns undefined data, and the P7 paths replace it.
  CTX_P2_FROM_P7 : true;
  CTX_P2_FROM_P6 : true;
  CTX_P4_FROM_P7 : true;
  CTX_P4_FROM_P6 : true;
  CTX_P5_FROM_P6 : true;
  TRK_P5_FROM_P7 : true;
  TRK_P5_FROM_P6 : true;

  -- Free-list candidates read at P3 that a decision must pass over
  CAND_P3_SKIP_P6 : true;
  CAND_P4_SKIP_P6 : true;
  CAND_P5_SKIP_P6 : true;

type
  seq_t     : 0..SEQ_SPACE-1;
  index_t   : 0..WINDOW-1;
  slot_t    : 0..SLOTS-1;
  gen_t     : 0..1;
  tick_t    : 0..DEADLINE;
  stage_t   : 1..6;
  credit_t  : 0..CONTEXTS;
  child_t   : scalarset(2);

  state_t    : enum { IDLE, COLLECT, UPWAIT, RETAIN, ABORTED, RELEASED };
  class_t    : enum { OLDER, INSIDE, BEYOND };
  kind_t     : enum { EV_SENT, EV_POISON, EV_TIMER, EV_GROUP_TIMER, EV_CONTRIB, EV_RESULT };
  send_t     : enum { SEND_PARTIAL, SEND_MULTICAST, SEND_REPLAY, SEND_RESEND };
  decision_t : enum { D_NONE, D_MERGE, D_STORE, D_DROP, D_ABORT_SENDER,
                      D_NACK_STALE, D_NACK_WINDOW, D_NACK_NO_SLOT };

-- ==============================================================================
-- Tables
-- ==============================================================================

  entry_t : record
    state    : state_t;
    slot     : slot_t;
    complete : boolean;
    below    : boolean;
  end;

  ctx_t : record
    base  : seq_t;
    entry : array [index_t] of entry_t;
  end;

  track_t : record
    arrived : array [child_t] of boolean;
    ticks   : tick_t;
    poison  : boolean;
    gen     : gen_t;
  end;

  out_t : record
    decision : decision_t;
    send     : send_t;   -- undefined when nothing is sent
    pending  : boolean;  -- completion went to the pending-send queue
    control  : 0..1;     -- retransmit request
    abort    : slot_t;   -- operation aborted, undefined when none
    free     : slot_t;   -- undefined when no slot is released
    unpend   : slot_t;   -- pending-send entry withdrawn
    arm      : boolean;
  end;

  event_t : record
    kind   : kind_t;
    seq    : seq_t;
    child  : child_t;
    slot   : slot_t;
    gen    : gen_t;
    skind  : send_t;
    class  : class_t;
    alloc  : boolean;
    noslot : boolean;
    credit : boolean;
    view   : ctx_t;
    read   : track_t;
    trk    : track_t;
    out    : out_t;
    pop    : slot_t;     -- pending entry started by a send-done
    cand   : array [slot_t] of slot_t;  -- free-list candidates, in order
  end;

  context_t : record
    kind : send_t;
    seq  : seq_t;
    slot : slot_t;
  end;

  sent_t : record
    kind : send_t;
    seq  : seq_t;
    slot : slot_t;
  end;

var
  ctx_ram       : ctx_t;
  trk_ram       : array [slot_t] of track_t;
  stage         : array [stage_t] of event_t;
  last          : event_t;                     -- P7, the write of the previous cycle

  free          : array [slot_t] of boolean;
  fifo          : array [slot_t] of slot_t;    -- free list in order, undefined past the end
  gen           : array [slot_t] of gen_t;
  release       : array [slot_t] of boolean;
  held          : array [slot_t] of boolean;   -- ingress payload or ABORT packets outstanding
  armed         : array [slot_t] of boolean;
  pending       : array [slot_t] of seq_t;     -- undefined entries are empty

  credits       : credit_t;
  context       : context_t;                   -- undefined when idle
  sent          : sent_t;                      -- send-done queue, undefined when empty
  headers_left  : 0..HEADERS;
  internal_left : 0..INTERNAL;

  -- checking state
  owner         : array [slot_t] of seq_t;
  merged        : array [slot_t] of array [child_t] of boolean;

-- ==============================================================================
-- Sequential semantics
-- ==============================================================================

-- With two-bit numbers the serial compare keeps one value beyond the
-- window and one older than the base.
function classify(c : ctx_t; s : seq_t) : class_t;
var d : seq_t;
begin
  d := (s + SEQ_SPACE - c.base) % SEQ_SPACE;
  if d < WINDOW then
    return INSIDE;
  elsif d = WINDOW then
    return BEYOND;
  else
    return OLDER;
  end;
end;

procedure clear_out(var o : out_t);
begin
  undefine o;
  o.decision := D_NONE;
  o.pending  := false;
  o.control  := 0;
  o.arm      := false;
end;

procedure advance_base(var c : ctx_t);
begin
  for k : index_t do
    if c.entry[c.base % WINDOW].state = RELEASED then
      undefine c.entry[c.base % WINDOW];
      c.entry[c.base % WINDOW].state := IDLE;
      c.base := (c.base + 1) % SEQ_SPACE;
    end;
  end;
end;

-- Leaves the entry without a slot, so its fields go undefined.
procedure retire(var c : ctx_t; i : index_t; next : state_t; var o : out_t);
var below : boolean;
begin
  if !isundefined(c.entry[i].slot) then
    o.free := c.entry[i].slot;
    o.unpend := c.entry[i].slot;
  end;
  below := !isundefined(c.entry[i].below) & c.entry[i].below;
  undefine c.entry[i];
  c.entry[i].state := next;
  c.entry[i].below := below;
end;

procedure abort_entry(var c : ctx_t; i : index_t; var o : out_t);
begin
  o.abort := c.entry[i].slot;
  retire(c, i, ABORTED, o);
end;

procedure start_send(var o : out_t; k : send_t; credit : boolean);
begin
  if credit then
    o.send := k;
  else
    o.pending := true;
  end;
end;

-- Completion of s releases s - 1 whatever it waits for, the scaled form of
-- s + 4 releasing s.
procedure release_older(var c : ctx_t; s : seq_t; var o : out_t);
var i : index_t;
begin
  i := (s + SEQ_SPACE - 1) % SEQ_SPACE % WINDOW;
  if classify(c, (s + SEQ_SPACE - 1) % SEQ_SPACE) = INSIDE then
    switch c.entry[i].state
    case IDLE, RETAIN, ABORTED:
      retire(c, i, RELEASED, o);
      advance_base(c);
    else
    end;
  end;
end;

-- One event against one context and the track entry of its slot. The
-- allocation and the credit were decided by the pipeline and are inputs.
procedure execute(e : event_t; cls : class_t; var c : ctx_t; var t : track_t;
                  var o : out_t; reference : boolean);
var i : index_t;
var full : boolean;
var first : boolean;
begin
  clear_out(o);
  i := e.seq % WINDOW;

  switch e.kind
  case EV_CONTRIB:
    if cls = OLDER then
      o.decision := D_NACK_STALE;
      return;
    end;
    if cls = BEYOND then
      o.decision := D_NACK_WINDOW;
      return;
    end;

    if reference & c.entry[i].state = IDLE & e.alloc then
      c.entry[i].state    := COLLECT;
      c.entry[i].slot     := e.slot;
      c.entry[i].complete := false;
      c.entry[i].below    := true;
      for d : child_t do
        t.arrived[d] := false;
      end;
      t.ticks  := 0;
      t.poison := false;
      t.gen    := gen[e.slot];
    elsif reference & e.alloc then
      error "slot allocated for an entry that was not IDLE";
    end;

    switch c.entry[i].state
    case IDLE:
      if !e.noslot then
        error "IDLE entry decided without an allocation attempt";
      end;
      o.decision := D_NACK_NO_SLOT;

    case COLLECT:
      if t.arrived[e.child] then
        o.decision := D_DROP;
        return;
      end;
      first := true;
      full  := true;
      for d : child_t do
        if t.arrived[d] then
          first := false;
        end;
        if !t.arrived[d] & d != e.child then
          full := false;
        end;
      end;
      t.arrived[e.child] := true;
      o.decision := D_MERGE;
      o.arm      := first;
      if full then
        c.entry[i].state := UPWAIT;
        t.ticks := 0;
        o.arm   := true;
        start_send(o, SEND_PARTIAL, e.credit);
        release_older(c, e.seq, o);
      end;

    case UPWAIT:
      o.decision := D_DROP;

    case RETAIN:
      if !c.entry[i].complete then
        o.decision := D_DROP;
      elsif t.poison then
        o.decision := D_ABORT_SENDER;
      elsif e.credit then
        o.decision := D_DROP;
        o.send     := SEND_REPLAY;
      else
        o.decision := D_DROP;
      end;

    case ABORTED:
      o.decision := D_ABORT_SENDER;

    case RELEASED:
      o.decision := D_NACK_STALE;
    end;

  case EV_RESULT:
    if cls = INSIDE & c.entry[i].state = UPWAIT then
      o.decision := D_STORE;
      c.entry[i].state    := RETAIN;
      c.entry[i].complete := false;
      o.arm := true;
      start_send(o, SEND_MULTICAST, e.credit);
    else
      o.decision := D_DROP;
    end;

  case EV_TIMER, EV_POISON:
    if cls != INSIDE then
      return;
    end;
    if isundefined(c.entry[i].slot) then
      return;
    end;
    -- The generation is compared against the track entry, which is how an
    -- event of a slot freed or reallocated since is ignored.
    if c.entry[i].slot != e.slot | t.gen != e.gen then
      return;
    end;

    switch c.entry[i].state
    case COLLECT, UPWAIT:
      if e.kind = EV_POISON then
        abort_entry(c, i, o);
        return;
      end;
      t.ticks := t.ticks + 1;
      if t.ticks <= RETRIES then
        o.arm := true;
        if c.entry[i].state = COLLECT then
          o.control := 1;
        elsif c.entry[i].complete & e.credit then
          o.send := SEND_RESEND;
        end;
      else
        abort_entry(c, i, o);
      end;

    case RETAIN:
      if e.kind = EV_POISON then
        t.poison := true;
      elsif c.entry[i].complete then
        retire(c, i, RELEASED, o);
        advance_base(c);
      else
        o.arm := true;
      end;
    else
    end;

  case EV_GROUP_TIMER:
    for k : index_t do
      if c.entry[k].state = ABORTED then
        c.entry[k].state := RELEASED;
      end;
    end;
    if c.entry[c.base % WINDOW].state = IDLE then
      for k : index_t do
        if k != c.base % WINDOW & c.entry[k].state != IDLE then
          if c.entry[k].below then
            c.entry[c.base % WINDOW].state := RELEASED;
          end;
        end;
      end;
    end;
    advance_base(c);

  case EV_SENT:
    if cls != INSIDE then
      return;
    end;
    if isundefined(c.entry[i].slot) then
      return;
    end;
    if c.entry[i].slot != e.slot | c.entry[i].complete then
      return;
    end;
    if (e.skind = SEND_PARTIAL & c.entry[i].state = UPWAIT)
       | (e.skind = SEND_MULTICAST & c.entry[i].state = RETAIN) then
      c.entry[i].complete := true;
    end;
  end;
end;

-- ==============================================================================
-- Forwarding
-- ==============================================================================

function holds_context(e : event_t) : boolean;
begin
  return !isundefined(e.kind) & !isundefined(e.view.base);
end;

-- The copy of an older event replaces the reader's, and the reader's own
-- allocation is laid on top again.
procedure forward_context(var e : event_t; from : event_t);
var i : index_t;
begin
  if holds_context(from) then
    e.view := from.view;
    if e.alloc then
      i := e.seq % WINDOW;
      e.view.entry[i].state    := COLLECT;
      e.view.entry[i].slot     := e.slot;
      e.view.entry[i].complete := false;
      e.view.entry[i].below    := true;
    end;
  end;
end;

procedure forward_track(var e : event_t; from : event_t);
begin
  if !isundefined(from.kind) & !isundefined(e.slot) & !isundefined(from.slot) then
    if from.slot = e.slot & !isundefined(from.trk.ticks) then
      e.trk := from.trk;
    end;
  end;
end;

-- ==============================================================================
-- Environment
-- ==============================================================================

function owned(s : slot_t) : boolean;
begin
  return !isundefined(owner[s]);
end;

procedure fifo_push(s : slot_t);
var placed : boolean;
begin
  placed := false;
  for i : slot_t do
    if !placed & isundefined(fifo[i]) then
      fifo[i] := s;
      placed := true;
    end;
  end;
end;

procedure drain_slots();
begin
  for s : slot_t do
    if release[s] & !held[s] then
      if isundefined(context.slot) | context.slot != s then
        release[s] := false;
        free[s]    := true;
        fifo_push(s);
        armed[s]   := false;
        gen[s]     := (gen[s] + 1) % 2;
        undefine owner[s];
        undefine merged[s];
        undefine pending[s];
      end;
    end;
  end;
end;

-- ==============================================================================
-- Start state
-- ==============================================================================

startstate "idle group"
begin
  undefine ctx_ram;
  ctx_ram.base := 0;
  for k : index_t do
    ctx_ram.entry[k].state := IDLE;
  end;
  -- The track RAM holds whatever the previous owner left.
  for s : slot_t do
    for d : child_t do
      trk_ram[s].arrived[d] := true;
    end;
    trk_ram[s].ticks  := DEADLINE;
    trk_ram[s].poison := true;
    trk_ram[s].gen    := 1;
  end;
  undefine stage;
  undefine last;
  for s : slot_t do
    fifo[s]    := s;
    free[s]    := true;
    gen[s]     := 0;
    release[s] := false;
    held[s]    := false;
    armed[s]   := false;
  end;
  undefine pending;
  undefine owner;
  undefine merged;
  credits := CONTEXTS;
  undefine context;
  undefine sent;
  headers_left  := HEADERS;
  internal_left := INTERNAL;
end;

-- ==============================================================================
-- Commit at P6
-- ==============================================================================

procedure commit(e : event_t);
var c : ctx_t;
var t : track_t;
var o : out_t;
var i : index_t;
begin
  -- in-order execution on the tables as every older event left them
  c := ctx_ram;
  undefine t;
  if !isundefined(e.slot) then
    t := trk_ram[e.slot];
  end;
  execute(e, classify(c, e.seq), c, t, o, true);
  assert c = e.view "context write differs from in-order execution";
  assert o = e.out "outputs differ from in-order execution";
  if !isundefined(e.slot) & !isundefined(t.ticks) then
    assert t = e.trk "track write differs from in-order execution";
  end;

  ctx_ram := e.view;
  if !isundefined(e.slot) & !isundefined(e.trk.ticks) then
    trk_ram[e.slot] := e.trk;
  end;

  -- ingress decision
  switch o.decision
  case D_MERGE:
    assert owner[e.slot] = e.seq "merge into a slot of another operation";
    assert !merged[e.slot][e.child] "child counted twice";
    merged[e.slot][e.child] := true;
    held[e.slot] := true;
  case D_STORE:
    assert owner[e.slot] = e.seq "store into a slot of another operation";
    held[e.slot] := true;
  else
  end;

  i := e.seq % WINDOW;
  if e.kind = EV_CONTRIB & o.decision = D_MERGE & c.entry[i].state = UPWAIT then
    for d : child_t do
      assert merged[e.slot][d] "completion with a child missing";
    end;
  end;

  -- An aborted operation keeps its slot until its ABORT packets have left.
  if !isundefined(o.abort) then
    held[o.abort] := true;
  end;

  -- send request
  if !isundefined(o.send) then
    assert isundefined(context.kind) "send request without a free context";
    assert owned(e.slot) "send from a free slot";
    context.kind := o.send;
    context.seq  := e.seq;
    context.slot := e.slot;
  end;

  -- pending entry started by a send-done
  if !isundefined(e.pop) then
    assert isundefined(context.kind) "pending send without a free context";
    assert owned(e.pop) "pending send from a free slot";
    i := owner[e.pop] % WINDOW;
    assert !isundefined(ctx_ram.entry[i].slot) & ctx_ram.entry[i].slot = e.pop
      "pending send for an operation that left its slot";
    context.seq  := owner[e.pop];
    context.slot := e.pop;
    if ctx_ram.entry[i].state = UPWAIT then
      context.kind := SEND_PARTIAL;
    else
      assert ctx_ram.entry[i].state = RETAIN "pending send for an operation out of phase";
      context.kind := SEND_MULTICAST;
    end;
  end;

  if !isundefined(o.free) then
    assert owned(o.free) "release of a free slot";
    release[o.free] := true;
  end;
  if o.arm then
    armed[e.slot] := true;
  end;
end;

-- ==============================================================================
-- Clock
-- ==============================================================================

procedure fifo_pop();
begin
  for i : slot_t do
    if i = SLOTS - 1 then
      undefine fifo[i];
    elsif isundefined(fifo[i + 1]) then
      undefine fifo[i];
    else
      fifo[i] := fifo[i + 1];
    end;
  end;
end;

-- A one-place shift on the allocation flag of the older event, as in the
-- RTL. It assumes that event took the first remaining candidate, which the
-- free-list head check at P6 holds it to.
procedure cand_skip(var e : event_t; from : event_t);
begin
  if !isundefined(from.kind) & !isundefined(from.alloc) then
    if from.alloc then
      for i : slot_t do
        if i = SLOTS - 1 then
          undefine e.cand[i];
        elsif isundefined(e.cand[i + 1]) then
          undefine e.cand[i];
        else
          e.cand[i] := e.cand[i + 1];
        end;
      end;
    end;
  end;
end;

function writes_track(e : event_t; s : slot_t) : boolean;
begin
  if isundefined(e.kind) | isundefined(e.slot) | isundefined(e.trk.ticks) then
    return false;
  end;
  return e.slot = s;
end;

-- Stage logic reads the registers as they stood at the start of the cycle.
-- The free list returns its contents from before this cycle's pop, and a
-- RAM read of a row that P6 writes in the same cycle is undefined.
procedure clock(n : event_t);
var e1 : event_t;
var e2 : event_t;
var e3 : event_t;
var e4 : event_t;
var e5 : event_t;
var e6 : event_t;
var ctx_before : ctx_t;
var trk_before : array [slot_t] of track_t;
var i : index_t;
var s : 0..SLOTS;
begin
  e1 := stage[1];
  e2 := stage[2];
  e3 := stage[3];
  e4 := stage[4];
  e5 := stage[5];
  e6 := stage[6];
  ctx_before := ctx_ram;
  trk_before := trk_ram;

  -- P2: context data and its bypass
  if !isundefined(e2.kind) then
    if CTX_P2_FROM_P7 then
      forward_context(e2, last);
    end;
    if CTX_P2_FROM_P6 then
      forward_context(e2, stage[6]);
    end;
  end;

  -- P3: free-list candidates
  if !isundefined(e3.kind) then
    e3.cand := fifo;
    if CAND_P3_SKIP_P6 then
      cand_skip(e3, stage[6]);
    end;
  end;

  -- P4: context bypass, window classification and track read
  if !isundefined(e4.kind) then
    if CTX_P4_FROM_P7 then
      forward_context(e4, last);
    end;
    if CTX_P4_FROM_P6 then
      forward_context(e4, stage[6]);
    end;
    e4.class := classify(e4.view, e4.seq);
    if (e4.kind = EV_CONTRIB | e4.kind = EV_RESULT) & e4.class = INSIDE then
      i := e4.seq % WINDOW;
      if !isundefined(e4.view.entry[i].slot) then
        e4.slot := e4.view.entry[i].slot;
      end;
    end;
    if !isundefined(e4.slot) then
      if writes_track(stage[6], e4.slot) then
        undefine e4.read;
      else
        e4.read := trk_before[e4.slot];
      end;
    end;
    if CAND_P4_SKIP_P6 then
      cand_skip(e4, stage[6]);
    end;
  end;

  -- P5: decision, with the copy of the event decided in the previous cycle
  if !isundefined(e5.kind) then
    if CTX_P5_FROM_P6 then
      forward_context(e5, stage[6]);
    end;
    e5.class := classify(e5.view, e5.seq);

    -- A header takes the slot of its entry in the final copy. The track
    -- read at P4 is kept only if it was for that slot.
    if e5.kind = EV_CONTRIB | e5.kind = EV_RESULT then
      i := e5.seq % WINDOW;
      if e5.class != INSIDE | isundefined(e5.view.entry[i].slot) then
        undefine e5.slot;
        undefine e5.read;
      elsif isundefined(e5.slot) then
        undefine e5.read;
        e5.slot := e5.view.entry[i].slot;
      elsif e5.slot != e5.view.entry[i].slot then
        undefine e5.read;
        e5.slot := e5.view.entry[i].slot;
      end;
    end;

    -- allocation
    i := e5.seq % WINDOW;
    if CAND_P5_SKIP_P6 then
      cand_skip(e5, stage[6]);
    end;
    if e5.kind = EV_CONTRIB & e5.class = INSIDE then
      if e5.view.entry[i].state = IDLE then
        if isundefined(e5.cand[0]) then
          e5.noslot := true;
        else
          s := e5.cand[0];
          assert free[s] & !owned(s) "allocation of a slot that is not free";
          free[s]  := false;
          owner[s] := e5.seq;
          for d : child_t do
            merged[s][d] := false;
          end;
          e5.alloc := true;
          e5.slot  := s;
          e5.view.entry[i].state    := COLLECT;
          e5.view.entry[i].slot     := s;
          e5.view.entry[i].complete := false;
          e5.view.entry[i].below    := true;
        end;
      end;
    end;
    undefine e5.cand;

    if !isundefined(e5.slot) then
      if e5.alloc then
        undefine e5.trk;
        for d : child_t do
          e5.trk.arrived[d] := false;
        end;
        e5.trk.ticks  := 0;
        e5.trk.poison := false;
        e5.trk.gen    := gen[e5.slot];
      else
        e5.trk := e5.read;

        -- A new owner starts from a cleared entry, so a write of the
        -- previous owner still in P6 or P7 is not forwarded to it.
        if TRK_P5_FROM_P7 then
          forward_track(e5, last);
        end;
        if TRK_P5_FROM_P6 then
          forward_track(e5, stage[6]);
        end;
      end;
      assert !isundefined(e5.trk.ticks) "track copy undefined at the decision";
    end;

    e5.credit := credits > 0;
    execute(e5, e5.class, e5.view, e5.trk, e5.out, false);
    if !isundefined(e5.out.send) then
      credits := credits - 1;
    end;
    if e5.out.pending then
      pending[e5.slot] := e5.seq;
    end;
    if !isundefined(e5.out.unpend) then
      undefine pending[e5.out.unpend];
    end;
    if e5.kind = EV_SENT & credits > 0 then
      for k : slot_t do
        if isundefined(e5.pop) & !isundefined(pending[k]) then
          e5.pop := k;
          undefine pending[k];
          credits := credits - 1;
        end;
      end;
    end;
    undefine e5.read;
  end;

  -- P6: in-order check, write-back and outputs
  if !isundefined(e6.kind) then
    commit(e6);
    if e6.alloc then
      assert !isundefined(fifo[0]) & fifo[0] = e6.slot
        "allocation not from the head of the free list";
      fifo_pop();
    end;
  end;

  -- P1: context read. The row written by P6 in this cycle reads undefined.
  if !isundefined(e1.kind) then
    if holds_context(stage[6]) then
      undefine e1.view;
    else
      e1.view := ctx_before;
    end;
  end;

  -- only the copies stay for forwarding
  last := e6;
  if !isundefined(last.kind) then
    undefine last.child;
    undefine last.gen;
    undefine last.skind;
    undefine last.class;
    undefine last.noslot;
    undefine last.credit;
    undefine last.read;
    undefine last.out;
    undefine last.pop;
  end;
  stage[6] := e5;
  stage[5] := e4;
  stage[4] := e3;
  stage[3] := e2;
  stage[2] := e1;
  stage[1] := n;
  drain_slots();
end;

procedure new_event(var n : event_t; k : kind_t);
begin
  undefine n;
  n.kind   := k;
  n.alloc  := false;
  n.noslot := false;
end;

-- ==============================================================================
-- Cycle rules
-- ==============================================================================

-- P0 priority: send-done, slot events, timer, ingress headers.
rule "cycle, send-done granted"
  !isundefined(sent.kind)
==>
var n : event_t;
begin
  new_event(n, EV_SENT);
  n.seq   := sent.seq;
  n.slot  := sent.slot;
  n.skind := sent.kind;
  undefine sent;
  clock(n);
end;

rule "cycle, no event"
  isundefined(sent.kind)
==>
var n : event_t;
begin
  undefine n;
  clock(n);
end;

ruleset s : slot_t do
  rule "cycle, poison event granted"
    isundefined(sent.kind) & owned(s) & internal_left > 0
  ==>
  var n : event_t;
  begin
    internal_left := internal_left - 1;
    new_event(n, EV_POISON);
    n.seq  := owner[s];
    n.slot := s;
    n.gen  := gen[s];
    clock(n);
  end;

  rule "cycle, timer event granted"
    isundefined(sent.kind) & owned(s) & armed[s] & internal_left > 0
  ==>
  var n : event_t;
  begin
    internal_left := internal_left - 1;
    armed[s] := false;
    new_event(n, EV_TIMER);
    n.seq  := owner[s];
    n.slot := s;
    n.gen  := gen[s];
    clock(n);
  end;
end;

-- An event of an older generation that carries the slot's new owner. Slot
-- events can wait in the owner lookup and timer events at P0 while their
-- slot is freed and reallocated, and only the generation in the track entry
-- then tells them apart.
ruleset s : slot_t; k : kind_t do
  rule "cycle, stale slot or timer event granted"
    isundefined(sent.kind) & owned(s) & internal_left > 0 & (k = EV_POISON | k = EV_TIMER)
  ==>
  var n : event_t;
  begin
    internal_left := internal_left - 1;
    new_event(n, k);
    n.seq  := owner[s];
    n.slot := s;
    n.gen  := (gen[s] + 1) % 2;
    clock(n);
  end;
end;

rule "cycle, group timer granted"
  isundefined(sent.kind) & internal_left > 0
  & exists k : index_t do ctx_ram.entry[k].state = ABORTED end
==>
var n : event_t;
begin
  internal_left := internal_left - 1;
  new_event(n, EV_GROUP_TIMER);
  n.seq := ctx_ram.base;
  clock(n);
end;

ruleset offset : 0..WINDOW; c : child_t do
  rule "cycle, contribution granted"
    isundefined(sent.kind) & headers_left > 0
  ==>
  var n : event_t;
  begin
    headers_left := headers_left - 1;
    new_event(n, EV_CONTRIB);
    n.seq   := (ctx_ram.base + offset) % SEQ_SPACE;
    n.child := c;
    clock(n);
  end;
end;

ruleset offset : 0..WINDOW-1 do
  -- The parent answers only an operation that was sent up.
  rule "cycle, result granted"
    isundefined(sent.kind) & headers_left > 0
    & ctx_ram.entry[(ctx_ram.base + offset) % SEQ_SPACE % WINDOW].state = UPWAIT
  ==>
  var n : event_t;
  begin
    headers_left := headers_left - 1;
    new_event(n, EV_RESULT);
    n.seq := (ctx_ram.base + offset) % SEQ_SPACE;
    clock(n);
  end;
end;

-- ==============================================================================
-- Egress and ingress
-- ==============================================================================

-- Credits return straight to the decision stage, and the send-done queue
-- holds one entry per context, so the egress never waits on the pipeline.
rule "egress finishes a send"
  !isundefined(context.kind)
==>
begin
  assert isundefined(sent.kind) "send-done queue full";
  sent.kind := context.kind;
  sent.seq  := context.seq;
  sent.slot := context.slot;
  undefine context;
  credits := credits + 1;
  drain_slots();
end;

ruleset s : slot_t do
  rule "ingress or egress lets go of a slot"
    held[s]
  ==>
  begin
    held[s] := false;
    drain_slots();
  end;
end;



-- ==============================================================================
-- Properties
-- ==============================================================================

function entry_seq(c : ctx_t; i : index_t) : seq_t;
begin
  return (c.base + (i + WINDOW - c.base % WINDOW) % WINDOW) % SEQ_SPACE;
end;

invariant "a free slot has no owner"
  forall s : slot_t do free[s] -> !owned(s) end;

invariant "a slot has one owner"
  forall i : index_t do
    !isundefined(ctx_ram.entry[i].slot)
      -> (owned(ctx_ram.entry[i].slot)
          & owner[ctx_ram.entry[i].slot] = entry_seq(ctx_ram, i)
          & !release[ctx_ram.entry[i].slot]
          & forall k : index_t do
              (k != i & !isundefined(ctx_ram.entry[k].slot))
                -> ctx_ram.entry[k].slot != ctx_ram.entry[i].slot
            end)
  end;

function send_coming() : boolean;
begin
  if !isundefined(context.kind) | !isundefined(sent.kind) then
    return true;
  end;
  for k : stage_t do
    if !isundefined(stage[k].kind) then
      if stage[k].kind = EV_SENT & k < 6 then
        return true;
      end;
      if k = 6 & !isundefined(stage[k].out.send) then
        return true;
      end;
      if k = 6 & !isundefined(stage[k].pop) then
        return true;
      end;
    end;
  end;
  return false;
end;

invariant "a pending send is always picked up"
  (exists s : slot_t do !isundefined(pending[s]) end) -> send_coming();

function pipeline_empty() : boolean;
begin
  return forall k : stage_t do isundefined(stage[k].kind) end;
end;

-- With the pipeline empty, every open entry waits on something that will
-- come: a timer, the egress or the group deadline.
function entry_wakes(i : index_t) : boolean;
var s : slot_t;
begin
  switch ctx_ram.entry[i].state
  case COLLECT, UPWAIT:
    return armed[ctx_ram.entry[i].slot];
  case RETAIN:
    s := ctx_ram.entry[i].slot;
    if ctx_ram.entry[i].complete then
      return armed[s];
    end;
    return !isundefined(pending[s])
           | (!isundefined(context.slot) & context.slot = s)
           | (!isundefined(sent.slot) & sent.slot = s);
  else
    return true;
  end;
end;

invariant "every open entry has a wake-up"
  pipeline_empty() -> forall i : index_t do entry_wakes(i) end;
