-- =============================================================================
-- ownership.m: context ownership protocol, message level
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  CELL_COUNT  : 4;   -- two engines of two cells
  FLOW_COUNT  : 2;
  SLOT_COUNT  : 4;   -- one bucket pair, two buckets of two slots
  REF_CAP     : 2;
  BUDGET      : 4;   -- lookups between two quiet points
  QUEUE_DEPTH : 2;   -- writes queued per address in the memory interface
  SEQ_MAX     : BUDGET + 1;

type
  Cell  : scalarset(CELL_COUNT);
  Flow  : scalarset(FLOW_COUNT);
  Slot  : scalarset(SLOT_COUNT);

  -- A context is the sequence number of the task that produced it, so every
  -- context of a flow is distinct. Zero is a flow that has no record.
  Seq   : 0..SEQ_MAX;
  Count : 0..REF_CAP;

  CellState : enum {FREE, PENDING, LOADED, DRAINING};

  -- Load path of a cell: CtxReq waiting in the flow table, read at the memory
  LoadStage : enum {LOAD_IDLE, LOAD_REQUEST, LOAD_READ};

  -- Write-back of a cell: WbCmd at the binder, Insert or Delete at the flow
  -- table, insert slot reserved, WbDone on its way to the context manager
  WbStage : enum {WB_IDLE, WB_COMMAND, WB_INSERT, WB_RESERVED, WB_DELETE, WB_DONE};

  OptSlot : record
    valid : boolean;
    slot  : Slot;
  end;

  SlotData : record
    valid : boolean;
    key   : Flow;
    seq   : Seq;
  end;

  -- A full write carries both lines of the record (insert, delete). A state
  -- write carries only the state line.
  Write : record
    full : boolean;
    data : SlotData;
  end;

  WriteQueue : record
    count : 0..QUEUE_DEPTH;
    entry : array [0..QUEUE_DEPTH - 1] of Write;
  end;

  CellRec : record
    -- directory
    state     : CellState;
    key       : Flow;
    count     : Count;
    changed   : boolean;   -- released since the last WbCmd
    wb_busy   : boolean;
    -- engine cell
    loaded    : boolean;
    context   : Seq;
    slot      : OptSlot;
    -- tasks not yet in the egress order, oldest first. The first `ran` have
    -- run and wait in the binder, the rest wait in the task queue.
    task      : array [0..REF_CAP - 1] of Seq;
    tasks     : 0..REF_CAP;
    ran       : 0..REF_CAP;
    releases  : 0..REF_CAP;   -- Release messages on their way to the directory
    -- load path
    load      : LoadStage;
    read_slot : Slot;
    -- write-back path
    wb        : WbStage;
    wb_seq    : Seq;
    wb_slot   : Slot;
  end;

var
  cell     : array [Cell] of CellRec;
  hbm      : array [Slot] of SlotData;
  queue    : array [Slot] of WriteQueue;
  reserved : array [Slot] of boolean;
  issued   : array [Flow] of Seq;   -- last sequence number handed out
  egressed : array [Flow] of Seq;   -- last sequence number in the egress order
  latest   : array [Flow] of Seq;   -- last context produced
  budget   : 0..BUDGET;

-- -----------------------------------------------------------------------------
-- Memory interface
-- -----------------------------------------------------------------------------

function merge(r : SlotData; w : Write) : SlotData;
var
  result : SlotData;
begin
  result := r;
  if w.full then
    result := w.data;
  else
    result.seq := w.data.seq;
  end;
  return result;
end;

-- What a read of a slot returns: HBM with the unacknowledged writes merged in order
function view(s : Slot) : SlotData;
var
  r : SlotData;
begin
  r := hbm[s];
  for i : 0..QUEUE_DEPTH - 1 do
    if i < queue[s].count then
      r := merge(r, queue[s].entry[i]);
    end;
  end;
  return r;
end;

function occupied(s : Slot) : boolean;
var
  r : SlotData;
begin
  r := view(s);
  return r.valid;
end;

function view_seq(s : Slot) : Seq;
var
  r : SlotData;
begin
  r := view(s);
  return r.seq;
end;

-- Slots a and b hold one key
function same_key(a : Slot; b : Slot) : boolean;
var
  ra : SlotData;
  rb : SlotData;
begin
  ra := view(a);
  rb := view(b);
  return ra.valid & rb.valid & ra.key = rb.key;
end;

function holds(s : Slot; f : Flow) : boolean;
var
  r : SlotData;
begin
  r := view(s);
  return r.valid & r.key = f;
end;

function queue_room(s : Slot) : boolean;
begin
  return queue[s].count < QUEUE_DEPTH;
end;

procedure enqueue(s : Slot; w : Write);
begin
  assert queue[s].count < QUEUE_DEPTH "write queue overflow";
  -- The read of a context is never in flight beside a write to its slot, so
  -- the time at which HBM serves the read can't change its data.
  assert !(exists c : Cell do
             cell[c].state = PENDING & cell[c].load = LOAD_READ & cell[c].read_slot = s
           end) "write to a slot while a context read of it is outstanding";
  queue[s].entry[queue[s].count] := w;
  queue[s].count := queue[s].count + 1;
end;

-- SlotData of a flow as a later read would see it, against the last context produced
function record_current(f : Flow) : boolean;
begin
  if latest[f] = 0 then
    return forall s : Slot do !holds(s, f) end;
  else
    return exists s : Slot do holds(s, f) & view_seq(s) = latest[f] end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Directory helpers
-- -----------------------------------------------------------------------------

procedure free_cell(c : Cell);
begin
  cell[c].state := FREE;
  undefine cell[c].key;
  undefine cell[c].count;
  undefine cell[c].changed;
  undefine cell[c].wb_busy;
  undefine cell[c].loaded;
  undefine cell[c].context;
  undefine cell[c].slot;
  undefine cell[c].task;
  undefine cell[c].tasks;
  undefine cell[c].ran;
  undefine cell[c].releases;
  cell[c].load := LOAD_IDLE;
  undefine cell[c].read_slot;
  cell[c].wb := WB_IDLE;
  undefine cell[c].wb_seq;
  undefine cell[c].wb_slot;
end;

procedure append_task(c : Cell);
var
  f : Flow;
begin
  f := cell[c].key;
  issued[f] := issued[f] + 1;
  cell[c].task[cell[c].tasks] := issued[f];
  cell[c].tasks := cell[c].tasks + 1;
end;

procedure write_back(c : Cell);
begin
  assert !cell[c].wb_busy "second write-back started";
  cell[c].wb_busy := true;
  cell[c].wb := WB_COMMAND;
  cell[c].changed := false;
end;

function resident(f : Flow) : boolean;
begin
  return exists c : Cell do cell[c].state != FREE & cell[c].key = f end;
end;

function quiet() : boolean;
begin
  return (forall c : Cell do cell[c].state = FREE end)
       & (forall s : Slot do queue[s].count = 0 end);
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate "empty table"
begin
  for c : Cell do
    free_cell(c);
  end;
  for s : Slot do
    hbm[s].valid := false;
    undefine hbm[s].key;
    hbm[s].seq := 0;
    queue[s].count := 0;
    undefine queue[s].entry;
    reserved[s] := false;
  end;
  for f : Flow do
    issued[f] := 0;
    egressed[f] := 0;
    latest[f] := 0;
  end;
  budget := BUDGET;
end;

-- -----------------------------------------------------------------------------
-- Lookup at the directory
-- -----------------------------------------------------------------------------

ruleset f : Flow do
  rule "lookup hit"
    budget > 0 & resident(f)
  ==>
  begin
    budget := budget - 1;
    for c : Cell do
      if cell[c].state != FREE & cell[c].key = f then
        if cell[c].state = DRAINING then
          assert cell[c].count = 0 "draining cell holds references";
          cell[c].state := LOADED;
          cell[c].count := 1;
          append_task(c);
        elsif cell[c].count < REF_CAP then
          cell[c].count := cell[c].count + 1;
          append_task(c);
        end;
      end;
    end;
  end;
end;

ruleset f : Flow; c : Cell do
  rule "lookup miss"
    budget > 0 & !resident(f) & cell[c].state = FREE
  ==>
  begin
    budget := budget - 1;
    cell[c].state := PENDING;
    cell[c].key := f;
    cell[c].count := 1;
    cell[c].changed := false;
    cell[c].wb_busy := false;
    cell[c].loaded := false;
    cell[c].slot.valid := false;
    cell[c].tasks := 0;
    cell[c].ran := 0;
    cell[c].releases := 0;
    append_task(c);
    cell[c].load := LOAD_REQUEST;
  end;
end;

-- -----------------------------------------------------------------------------
-- Flow table: CtxReq and Deliver
-- -----------------------------------------------------------------------------

ruleset c : Cell do
  rule "flow table takes CtxReq"
    cell[c].load = LOAD_REQUEST
  ==>
  var
    f     : Flow;
    found : boolean;
  begin
    assert cell[c].state = PENDING "CtxReq for a cell that is not pending";
    f := cell[c].key;
    found := false;
    for s : Slot do
      if holds(s, f) then
        found := true;
        cell[c].read_slot := s;
      end;
    end;
    if found then
      cell[c].load := LOAD_READ;
    else
      -- fresh context, delivered at once
      assert latest[f] = 0 "fresh context for a flow whose record exists";
      cell[c].load := LOAD_IDLE;
      cell[c].context := 0;
      cell[c].slot.valid := false;
      cell[c].loaded := true;
      cell[c].state := LOADED;
    end;
  end;

  rule "read data returns, Deliver"
    cell[c].load = LOAD_READ
  ==>
  var
    r : SlotData;
  begin
    assert cell[c].state = PENDING "Deliver to a cell that is not pending";
    r := view(cell[c].read_slot);
    assert r.valid & r.key = cell[c].key "record left its slot during the read";
    assert r.seq = latest[cell[c].key] "context read is not the latest write";
    cell[c].context := r.seq;
    cell[c].slot.valid := true;
    cell[c].slot.slot := cell[c].read_slot;
    undefine cell[c].read_slot;
    cell[c].load := LOAD_IDLE;
    cell[c].loaded := true;
    cell[c].state := LOADED;
  end;
end;

-- -----------------------------------------------------------------------------
-- Engine, binder and release
-- -----------------------------------------------------------------------------

-- A task either updates the context or tears the flow down.
ruleset c : Cell; teardown : boolean do
  rule "engine runs next task"
    cell[c].state != FREE & cell[c].loaded & cell[c].ran < cell[c].tasks
  ==>
  var
    f : Flow;
  begin
    f := cell[c].key;
    assert cell[c].context = latest[f] "task runs on a stale context";
    if teardown then
      cell[c].context := 0;
    else
      cell[c].context := cell[c].task[cell[c].ran];
    end;
    latest[f] := cell[c].context;
    cell[c].ran := cell[c].ran + 1;
  end;
end;

ruleset c : Cell do
  rule "binder enters completion in egress order, sends Release"
    cell[c].state != FREE & cell[c].ran > 0
  ==>
  var
    f : Flow;
  begin
    f := cell[c].key;
    assert cell[c].task[0] = egressed[f] + 1 "flow tasks leave out of lookup order";
    egressed[f] := cell[c].task[0];
    for i : 0..REF_CAP - 1 do
      if i + 1 < cell[c].tasks then
        cell[c].task[i] := cell[c].task[i + 1];
      else
        undefine cell[c].task[i];
      end;
    end;
    cell[c].tasks := cell[c].tasks - 1;
    cell[c].ran := cell[c].ran - 1;
    cell[c].releases := cell[c].releases + 1;
  end;

  rule "directory takes Release"
    cell[c].state != FREE & cell[c].releases > 0
  ==>
  begin
    assert cell[c].count > 0 "Release at zero references";
    assert cell[c].state = LOADED "Release to a cell that is not loaded";
    cell[c].releases := cell[c].releases - 1;
    cell[c].count := cell[c].count - 1;
    cell[c].changed := true;
    if cell[c].count = 0 then
      cell[c].state := DRAINING;
      if !cell[c].wb_busy then
        write_back(c);
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Write-back
-- -----------------------------------------------------------------------------

ruleset c : Cell do
  rule "binder takes WbCmd, snapshot"
    cell[c].wb = WB_COMMAND
    & (!cell[c].slot.valid | cell[c].context = 0 | queue_room(cell[c].slot.slot))
  ==>
  var
    w : Write;
  begin
    if cell[c].slot.valid & cell[c].context != 0 then
      -- state line write
      assert holds(cell[c].slot.slot, cell[c].key) "state write to a slot the flow does not own";
      w.full := false;
      w.data.valid := true;
      w.data.key := cell[c].key;
      w.data.seq := cell[c].context;
      enqueue(cell[c].slot.slot, w);
      cell[c].wb := WB_DONE;
    elsif cell[c].slot.valid then
      cell[c].wb := WB_DELETE;
      cell[c].wb_slot := cell[c].slot.slot;
    elsif cell[c].context != 0 then
      cell[c].wb := WB_INSERT;
      cell[c].wb_seq := cell[c].context;
    else
      -- torn down before it had a record, nothing to write
      cell[c].wb := WB_DONE;
    end;
  end;
end;

-- Insert: the flow's own record if present, else a free slot nobody reserved
ruleset c : Cell; s : Slot do
  rule "flow table reserves insert slot"
    cell[c].wb = WB_INSERT
    & (holds(s, cell[c].key)
       | (!occupied(s) & !reserved[s]
          & !(exists t : Slot do holds(t, cell[c].key) end)))
  ==>
  begin
    reserved[s] := true;
    cell[c].wb_slot := s;
    cell[c].wb := WB_RESERVED;
  end;
end;

ruleset c : Cell do
  rule "flow table finds no slot"
    cell[c].wb = WB_INSERT
    & !(exists s : Slot do
          holds(s, cell[c].key) | (!occupied(s) & !reserved[s])
        end)
  ==>
  begin
    error "table full with two flows in four slots";
  end;

  rule "insert write accepted"
    cell[c].wb = WB_RESERVED & queue_room(cell[c].wb_slot)
  ==>
  var
    w : Write;
    r : SlotData;
  begin
    r := view(cell[c].wb_slot);
    assert !r.valid | r.key = cell[c].key "insert overwrites another flow";
    w.full := true;
    w.data.valid := true;
    w.data.key := cell[c].key;
    w.data.seq := cell[c].wb_seq;
    enqueue(cell[c].wb_slot, w);
    reserved[cell[c].wb_slot] := false;
    -- result returned to the cell with the acceptance
    cell[c].slot.valid := true;
    cell[c].slot.slot := cell[c].wb_slot;
    undefine cell[c].wb_slot;
    undefine cell[c].wb_seq;
    cell[c].wb := WB_DONE;
  end;

  rule "delete write accepted"
    cell[c].wb = WB_DELETE & queue_room(cell[c].wb_slot)
  ==>
  var
    w : Write;
  begin
    assert holds(cell[c].wb_slot, cell[c].key) "delete frees a slot the flow does not own";
    assert !reserved[cell[c].wb_slot] "delete frees a reserved slot";
    w.full := true;
    w.data.valid := false;
    undefine w.data.key;
    w.data.seq := 0;
    enqueue(cell[c].wb_slot, w);
    cell[c].slot.valid := false;
    undefine cell[c].slot.slot;
    undefine cell[c].wb_slot;
    cell[c].wb := WB_DONE;
  end;

  rule "directory takes WbDone"
    cell[c].wb = WB_DONE
  ==>
  var
    f : Flow;
  begin
    assert cell[c].wb_busy "WbDone without a write-back";
    f := cell[c].key;
    cell[c].wb_busy := false;
    cell[c].wb := WB_IDLE;
    if cell[c].count = 0 & !cell[c].changed then
      assert cell[c].state = DRAINING "removal of a cell that is not draining";
      assert cell[c].context = latest[f] "cell leaves without the latest context";
      assert record_current(f) "cell leaves before its latest context is visible";
      free_cell(c);
    elsif cell[c].count = 0 then
      write_back(c);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- HBM write acknowledgements, in any order across addresses
-- -----------------------------------------------------------------------------

ruleset s : Slot do
  rule "HBM acknowledges write"
    queue[s].count > 0
  ==>
  begin
    hbm[s] := merge(hbm[s], queue[s].entry[0]);
    for i : 0..QUEUE_DEPTH - 1 do
      if i + 1 < queue[s].count then
        queue[s].entry[i] := queue[s].entry[i + 1];
      else
        undefine queue[s].entry[i];
      end;
    end;
    queue[s].count := queue[s].count - 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Next round of lookups once everything has drained
-- -----------------------------------------------------------------------------

rule "quiet, next round"
  budget = 0 & quiet()
==>
begin
  -- Renumber so that the next round starts from the same small values.
  for f : Flow do
    if latest[f] != 0 then
      latest[f] := 1;
    end;
    issued[f] := latest[f];
    egressed[f] := latest[f];
  end;
  for s : Slot do
    if hbm[s].valid then
      hbm[s].seq := 1;
    end;
  end;
  budget := BUDGET;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "a flow is resident in at most one cell"
  forall a : Cell do forall b : Cell do
    a = b | cell[a].state = FREE | cell[b].state = FREE | cell[a].key != cell[b].key
  end end;

invariant "no two records for one key"
  forall a : Slot do forall b : Slot do
    a = b | !same_key(a, b)
  end end;

invariant "reference count equals references handed out minus returned"
  forall c : Cell do
    cell[c].state = FREE | cell[c].count = cell[c].tasks + cell[c].releases
  end;

invariant "a cell at zero references has its write-back in progress"
  forall c : Cell do
    cell[c].state = FREE | cell[c].count > 0 | cell[c].wb_busy
  end;

invariant "a reserved slot is free or holds the inserting flow"
  forall s : Slot do
    !reserved[s] | !occupied(s)
    | exists c : Cell do
        cell[c].wb = WB_RESERVED & cell[c].wb_slot = s & holds(s, cell[c].key)
      end
  end;

invariant "after everything drains, HBM holds the last context of every flow"
  !quiet() | forall f : Flow do record_current(f) end;

liveness "everything can drain"
  quiet();
