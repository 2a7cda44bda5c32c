-- =============================================================================
-- lookup_pipe.m: context manager lookup pipeline, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  ENGINE_COUNT     : 2;
  CELLS_PER_ENGINE : 2;
  CELL_COUNT       : ENGINE_COUNT * CELLS_PER_ENGINE;
  NO_CELL          : CELL_COUNT;
  FLOW_COUNT       : 3;
  REF_CAP          : 2;
  BUDGET           : 6;    -- lookups between two quiet points

type
  Engine    : 0..ENGINE_COUNT - 1;
  Cell      : 0..CELL_COUNT - 1;
  OptCell   : 0..CELL_COUNT;
  Flow      : scalarset(FLOW_COUNT);
  Count     : 0..REF_CAP;
  Load      : 0..CELLS_PER_ENGINE * REF_CAP;
  CellState : enum {FREE, PENDING, LOADED, DRAINING};

  Entry : record
    state   : CellState;
    key     : Flow;
    count   : Count;
    changed : boolean;   -- released since the last WbCmd
    wb_busy : boolean;
  end;

  FreeList : record
    count : 0..CELLS_PER_ENGINE;
    cell  : array [0..CELLS_PER_ENGINE - 1] of Cell;
  end;

  -- Lookup in a pipeline stage and the cell it matched or was given
  Stage : record
    valid : boolean;
    key   : Flow;
    hit   : boolean;
    cell  : Cell;
  end;

  -- Environment of one cell outside the context manager
  Outside : record
    refs     : 0..BUDGET;   -- references handed out and not returned
    loaded   : boolean;     -- Deliver has reached the engine cell
    request  : boolean;     -- CtxReq outstanding
    wb_out   : boolean;     -- WbCmd issued, WbDone not taken
  end;

var
  dir      : array [Cell] of Entry;
  free     : array [Engine] of FreeList;
  load     : array [Engine] of Load;
  s1       : Stage;
  s2       : Stage;
  s3       : Stage;
  held     : OptCell;       -- WbDone held for a pinned cell
  outside  : array [Cell] of Outside;
  budget   : 0..BUDGET;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function engine_of(c : Cell) : Engine;
begin
  return c / CELLS_PER_ENGINE;
end;

procedure clear_stage(var s : Stage);
begin
  s.valid := false;
  undefine s.key;
  undefine s.hit;
  undefine s.cell;
end;

procedure clear_entry(var e : Entry);
begin
  e.state := FREE;
  undefine e.key;
  undefine e.count;
  undefine e.changed;
  undefine e.wb_busy;
end;

procedure clear_outside(var o : Outside);
begin
  o.refs := 0;
  o.loaded := false;
  o.request := false;
  o.wb_out := false;
end;

procedure issue_wb(c : Cell);
begin
  dir[c].wb_busy := true;
  outside[c].wb_out := true;
  dir[c].changed := false;
end;

function engine_refs(e : Engine) : Load;
var
  total : Load;
begin
  total := 0;
  for c : Cell do
    if engine_of(c) = e & dir[c].state != FREE then
      total := total + dir[c].count;
    end;
  end;
  return total;
end;

-- Times that cell c appears on the free lists
function listed(c : Cell) : 0..CELL_COUNT;
var
  n : 0..CELL_COUNT;
begin
  n := 0;
  for e : Engine do
    for i : 0..CELLS_PER_ENGINE - 1 do
      if i < free[e].count then
        if free[e].cell[i] = c then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function quiet() : boolean;
begin
  return !s1.valid & !s2.valid & !s3.valid & held = NO_CELL
       & forall c : Cell do dir[c].state = FREE end;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate "empty directory"
begin
  for c : Cell do
    clear_entry(dir[c]);
    clear_outside(outside[c]);
  end;
  for e : Engine do
    free[e].count := CELLS_PER_ENGINE;
    for i : 0..CELLS_PER_ENGINE - 1 do
      free[e].cell[i] := e * CELLS_PER_ENGINE + i;
    end;
    load[e] := 0;
  end;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  held := NO_CELL;
  budget := BUDGET;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

-- Inputs of the cycle: a new lookup, a Release from the binder, a Deliver from
-- the flow table and a WbDone from the write-back path, each optional.
ruleset accept : boolean; f : Flow; rel : OptCell; dl : OptCell; wd : OptCell do
  rule "cycle"
    (!accept | (budget > 0 & !s1.valid))
    & (rel = NO_CELL | (outside[rel].refs > 0 & outside[rel].loaded))
    & (dl = NO_CELL | outside[dl].request)
    & (wd = NO_CELL | (outside[wd].wb_out & held = NO_CELL))
  ==>
  var
    old     : array [Cell] of Entry;
    oldfree : array [Engine] of FreeList;
    oldload : array [Engine] of Load;
    n1      : Stage;
    n2      : Stage;
    n3      : Stage;
    w       : OptCell;
    c       : Cell;
    e       : Engine;
    best    : Engine;
    found   : boolean;
    pinned  : boolean;
    removed : OptCell;
    v       : Stage;
  begin
    old := dir;
    oldfree := free;
    oldload := load;
    removed := NO_CELL;

    -- Release, ahead of the commit
    if rel != NO_CELL then
      assert old[rel].state = LOADED "Release to a cell that is not loaded";
      assert old[rel].count > 0 "Release at zero references";
      dir[rel].count := old[rel].count - 1;
      dir[rel].changed := true;
      outside[rel].refs := outside[rel].refs - 1;
      load[engine_of(rel)] := load[engine_of(rel)] - 1;
      if dir[rel].count = 0 then
        dir[rel].state := DRAINING;
        if !old[rel].wb_busy then
          issue_wb(rel);
        end;
      end;
    end;

    -- C3 commit
    if s3.valid then
      -- Count and state are read here, after the release of this cycle, and
      -- not carried from C1, which would miss the join committed ahead.
      v := s3;
      c := v.cell;
      e := engine_of(c);
      if v.hit then
        assert dir[c].state != FREE & dir[c].key = v.key "lookup joins a removed cell";
        if dir[c].state = DRAINING then
          dir[c].state := LOADED;
          dir[c].count := 1;
          outside[c].refs := outside[c].refs + 1;
          load[e] := load[e] + 1;
        elsif dir[c].count < REF_CAP then
          dir[c].count := dir[c].count + 1;
          outside[c].refs := outside[c].refs + 1;
          load[e] := load[e] + 1;
        end;
      else
        assert dir[c].state = FREE "allocation of a cell that is not free";
        assert !(exists d : Cell do dir[d].state != FREE & dir[d].key = v.key end)
          "flow allocated a second cell";
        dir[c].state := PENDING;
        dir[c].key := v.key;
        dir[c].count := 1;
        dir[c].changed := false;
        dir[c].wb_busy := false;
        outside[c].refs := 1;
        outside[c].request := true;
        load[e] := load[e] + 1;
      end;
    end;

    -- WbDone, a held one first. It sees the release and commit of this cycle,
    -- so a release to zero beside it is never left without a write-back.
    if held != NO_CELL then
      w := held;
    else
      w := wd;
    end;
    if w != NO_CELL then
      pinned := (s2.valid & s2.hit & s2.cell = w) | (s3.valid & s3.hit & s3.cell = w);
      if dir[w].count = 0 & !dir[w].changed & pinned then
        held := w;
      else
        held := NO_CELL;
        outside[w].wb_out := false;
        dir[w].wb_busy := false;
        if dir[w].count = 0 & !dir[w].changed then
          assert dir[w].state = DRAINING "removal of a cell that is not draining";
          clear_entry(dir[w]);
          clear_outside(outside[w]);
          e := engine_of(w);
          free[e].cell[free[e].count] := w;
          free[e].count := free[e].count + 1;
          removed := w;
        elsif dir[w].count = 0 then
          issue_wb(w);
        end;
      end;
    end;

    -- Deliver
    if dl != NO_CELL then
      assert dir[dl].state = PENDING "Deliver to a cell that is not pending";
      dir[dl].state := LOADED;
      outside[dl].request := false;
      outside[dl].loaded := true;
    end;

    -- C2 resolve
    clear_stage(n3);
    if s2.valid then
      n3 := s2;
      if !n3.hit then
        found := false;
        best := 0;
        for x : Engine do
          if oldfree[x].count > 0 & (!found | oldload[x] < oldload[best]) then
            found := true;
            best := x;
          end;
        end;
        assert found "no free cell";
        n3.cell := free[best].cell[0];
        for i : 0..CELLS_PER_ENGINE - 1 do
          if i + 1 < free[best].count then
            free[best].cell[i] := free[best].cell[i + 1];
          else
            undefine free[best].cell[i];
          end;
        end;
        free[best].count := free[best].count - 1;
      end;
    end;

    -- C1 match
    clear_stage(n2);
    if s1.valid then
      n2.valid := true;
      n2.key := s1.key;
      n2.hit := false;
      for x : Cell do
        if old[x].state != FREE & old[x].key = s1.key & removed != x then
          n2.hit := true;
          n2.cell := x;
        end;
      end;
      -- allocation committed ahead
      if s3.valid & !s3.hit & s3.key = s1.key then
        assert !n2.hit "two matches";
        n2.hit := true;
        n2.cell := s3.cell;
      end;
      if !n2.hit then
        undefine n2.cell;
      end;
    end;

    -- Accept
    clear_stage(n1);
    if accept then
      n1.valid := true;
      n1.key := f;
      budget := budget - 1;
    end;

    s1 := n1;
    s2 := n2;
    s3 := n3;
  end;
end;

-- -----------------------------------------------------------------------------
-- Next round of lookups once everything has drained
-- -----------------------------------------------------------------------------

rule "quiet, next round"
  budget = 0 & quiet()
==>
begin
  budget := BUDGET;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "no flow in two cells"
  forall a : Cell do forall b : Cell do
    a = b | dir[a].state = FREE | dir[b].state = FREE | dir[a].key != dir[b].key
  end end;

invariant "count equals references handed out minus returned"
  forall c : Cell do
    (dir[c].state = FREE & outside[c].refs = 0)
    | (dir[c].state != FREE & dir[c].count = outside[c].refs)
  end;

invariant "engine load equals its references"
  forall e : Engine do
    load[e] = engine_refs(e)
  end;

invariant "a cell at zero references has its write-back in progress"
  forall c : Cell do
    dir[c].state = FREE | dir[c].count > 0 | dir[c].wb_busy
  end;

invariant "a free cell is listed once, an allocated or used one never"
  forall c : Cell do
    listed(c) = ((dir[c].state = FREE & !(s3.valid & !s3.hit & s3.cell = c)) ? 1 : 0)
  end;

liveness "everything can drain"
  quiet();
