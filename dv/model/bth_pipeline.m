-- Tag pipeline of one bathurst-ccb slice, cycle by cycle

const
  context_count: 2;
  generation_count: 2;
  operation_limit: 2;
  release_limit: 1;
  acquire_limit: 2;
  acquire_wait_limit: 6;

type
  context_t: scalarset(context_count);
  way_t: 0 .. 1;
  line_t: 0 .. 1;
  byte_t: 0 .. 1;
  mask_t: array [byte_t] of boolean;
  store_mask_t: 1 .. 3;
  age_t: 0 .. generation_count - 1;
  stage_t: 0 .. 4;
  replay_index_t: 0 .. 1;
  acquire_count_t: 0 .. acquire_limit;
  value_t: enum { value_old, value_new };
  kind_t: enum { op_load, op_store, op_flush, op_scrub };
  scan_t: enum { scan_idle, scan_row, scan_issue };
  fill_t: enum { fill_idle, fill_write };

  -- Tag of one way. Ages count generations back from the current one.
  tag_t: record
    valid: boolean;
    line: line_t;
    full_valid: boolean;
    age: age_t;
    dirty: boolean;
    owner: context_t;
    shared: boolean;
  end;

  owner_entry_t: record
    owner: context_t;
    shared: boolean;
  end;

  -- Operation in the lookup pipeline
  -- snapshot is the set's tags as read in stage 1. value, check, acquires
  -- and watched are check-only fields.
  op_t: record
    kind: kind_t;
    context: context_t;
    line: line_t;
    mask: mask_t;
    way: way_t;
    snapshot: array [way_t] of tag_t;
    hit: boolean;
    matched: boolean;
    read_mask: mask_t;
    data: value_t;
    value: value_t;
    plane: owner_entry_t;
    watched: boolean;
    check: boolean;
    acquires: acquire_count_t;
    start_age: age_t;
  end;

  -- MSHR of a pending way: flop CAM entry and keep mask
  -- load_kept says whether the waiting load's byte was dirty when the fetch
  -- was issued, and so comes from the cache rather than the fill.
  mshr_t: record
    pending: boolean;
    keep: mask_t;
    age: age_t;
    issued: boolean;
    home_at_issue: value_t;
    load_byte: byte_t;
    load_kept: boolean;
    load_check: boolean;
  end;

var
  -- Pipeline registers: stage 0 holds the operation that won arbitration,
  -- then tag read, compare and data address, data read, data write.
  stage: array [stage_t] of op_t;
  busy: array [stage_t] of boolean;

  -- Tables of the slice (one set of two ways)
  tag: array [way_t] of tag_t;
  dirty_mask: array [way_t] of mask_t;
  data: array [way_t] of value_t;
  leaf: array [way_t] of boolean;
  owner_plane: array [way_t] of owner_entry_t;
  summary: array [context_t] of boolean;
  mshr: array [way_t] of mshr_t;

  -- Port, replay and fill buffers
  port_full: boolean;
  port: op_t;
  replay_full: array [replay_index_t] of boolean;
  replay: array [replay_index_t] of op_t;
  fill_ready: boolean;
  fill_way: way_t;
  fill_value: value_t;
  fill_state: fill_t;

  -- Release pass, acquire and scrub
  queued: array [context_t] of boolean;
  queued_covers: boolean;
  in_pass: array [context_t] of boolean;
  pass_active: boolean;
  pass_vector: boolean;
  scan: scan_t;
  row: array [way_t] of boolean;
  acquire_waiting: boolean;
  acquire_wait: 0 .. acquire_wait_limit;
  scrub_base: age_t;

  -- Home image of the watched byte (line 0, byte 0), and checks
  home: value_t;
  watched: boolean;
  watcher: context_t;
  watched_done: boolean;
  pass_covers: boolean;
  acquires_done: acquire_count_t;
  filled_after: array [way_t] of acquire_count_t;
  operations: 0 .. operation_limit;
  releases: 0 .. release_limit;
  acquires: 0 .. acquire_limit;

-- Helpers

function in_mask(m: store_mask_t; b: byte_t): boolean;
begin
  return (b = 0 & (m = 1 | m = 3)) | (b = 1 & (m = 2 | m = 3));
end;

function dirty_way(w: way_t): boolean;
begin
  return tag[w].valid & (dirty_mask[w][0] | dirty_mask[w][1]);
end;

function writer(w: way_t; c: context_t): boolean;
begin
  return owner_plane[w].shared | owner_plane[w].owner = c;
end;

function flush_in_flight(w: way_t): boolean;
begin
  return exists i: stage_t do busy[i] & stage[i].kind = op_flush & stage[i].way = w end;
end;

function scrub_in_flight(): boolean;
begin
  return exists i: stage_t do busy[i] & stage[i].kind = op_scrub end;
end;

function scrub_due(): boolean;
begin
  return scrub_base != 0 & !scrub_in_flight();
end;

function window_open(): boolean;
begin
  return scrub_base != generation_count - 1
    & !exists w: way_t do mshr[w].pending & mshr[w].age = generation_count - 1 end;
end;

function covered(w: way_t; c: context_t): boolean;
begin
  return summary[c]
    | (in_pass[c] & ((scan = scan_row & pass_vector) | row[w] | flush_in_flight(w)));
end;

-- Which operations write the tag array in compare
function writes_tags(o: op_t): boolean;
begin
  return o.kind != op_load | !o.hit;
end;

function find_way(o: op_t; l: line_t): way_t;
begin
  if o.snapshot[0].valid & o.snapshot[0].line = l then
    return 0;
  end;
  if o.snapshot[1].valid & o.snapshot[1].line = l then
    return 1;
  end;
  if !o.snapshot[0].valid then
    return 0;
  end;
  return 1;
end;

function present(o: op_t; l: line_t): boolean;
begin
  return (o.snapshot[0].valid & o.snapshot[0].line = l) | (o.snapshot[1].valid & o.snapshot[1].line = l);
end;

-- A load that meets a pending frame waits in the replay buffer for the fill
function needs_replay(o: op_t): boolean;
begin
  return o.kind = op_load & present(o, o.line) & mshr[find_way(o, o.line)].pending;
end;

procedure tidy();
begin
  for w: way_t do
    if !tag[w].valid then
      undefine tag[w];
      tag[w].valid := false;
      tag[w].full_valid := false;
      tag[w].dirty := false;
      tag[w].shared := false;
      dirty_mask[w][0] := false;
      dirty_mask[w][1] := false;
      undefine data[w];
      undefine owner_plane[w];
      leaf[w] := false;
    else
      if !tag[w].full_valid then
        undefine tag[w].age;
      end;
      if !tag[w].dirty then
        undefine tag[w].owner;
        tag[w].shared := false;
      end;
      if !leaf[w] then
        undefine owner_plane[w];
      end;
      if tag[w].line != 0 then
        undefine data[w];
      end;
    end;
    if !mshr[w].pending then
      undefine mshr[w];
      mshr[w].pending := false;
    end;
  end;
  for i: stage_t do
    if !busy[i] then
      undefine stage[i];
    end;
  end;
end;

procedure bump_age(var a: age_t);
begin
  a := (a + 1) % generation_count;
end;

-- One clock cycle

procedure clock();
var
  go: array [stage_t] of boolean;
  bank_busy: array [way_t] of boolean;
  fill_start: boolean;
  summary_before: array [context_t] of boolean;
  tags_before: array [way_t] of tag_t;
  leaf_before: array [way_t] of boolean;
  owner_before: array [way_t] of owner_entry_t;
  o: op_t;
  w: way_t;
  returned: value_t;
  take: boolean;
  set_now: array [context_t] of boolean;
  stage_was_store: boolean;
begin
  for c: context_t do
    set_now[c] := false;
  end;
  summary_before := summary;
  tags_before := tag;
  leaf_before := leaf;
  owner_before := owner_plane;

  -- Stage moves. Stage 4 always retires. Stage 3 needs its data bank, which
  -- stage 4 or a fill may hold. Stage 1 holds while compare writes the set's
  -- tags, because its read in this cycle misses that write.
  for v: way_t do
    bank_busy[v] := (busy[4] & stage[4].way = v) | (fill_state = fill_write & fill_way = v);
  end;
  go[4] := busy[4];
  go[3] := busy[3] & !bank_busy[stage[3].way];
  if go[3] then
    bank_busy[stage[3].way] := true;
  end;
  go[2] := busy[2] & (!busy[3] | go[3]) & !(replay_full[1] & needs_replay(stage[2]));
  go[1] := busy[1] & (!busy[2] | go[2]) & !(busy[2] & go[2] & writes_tags(stage[2]));
  go[0] := busy[0] & (!busy[1] | go[1]);
  if busy[1] & busy[2] & go[2] & writes_tags(stage[2]) then
    cover "tag read waits for the tag write of compare" true;
  end;
  if busy[3] & !go[3] then
    cover "data read waits for its bank" true;
  end;
  fill_start := fill_state = fill_idle & fill_ready & !bank_busy[fill_way];

  -- Stage 4: data write. Mask, data, leaf, owner plane and summary change
  -- together, then the store's B or the flush's write and increment leave.
  stage_was_store := busy[4] & stage[4].kind = op_store;
  if go[4] then
    o := stage[4];
    w := o.way;
    if o.kind = op_store then
      for b: byte_t do
        dirty_mask[w][b] := o.read_mask[b] | o.mask[b];
      end;
      if o.line = 0 then
        if o.mask[0] then
          data[w] := o.value;
        else
          if !isundefined(o.data) then
            data[w] := o.data;
          end;
        end;
      end;
      leaf[w] := true;
      owner_plane[w] := o.plane;
      summary[o.context] := true;
      set_now[o.context] := true;
      if o.watched then
        watched_done := true;
      end;
    else
      -- flush
      if o.line = 0 & o.read_mask[0] then
        home := o.data;
      end;
      dirty_mask[w][0] := false;
      dirty_mask[w][1] := false;
      leaf[w] := false;
    end;
    busy[4] := false;
  end;

  -- Stage 3: data read
  if go[3] then
    o := stage[3];
    w := o.way;
    switch o.kind
    case op_load:
      if o.hit then
        if o.line = 0 & o.mask[0] & o.check then
          assert data[w] = value_new "load returned a byte older than the store it must observe";
        end;
        if !dirty_mask[w][o.mask[1] ? 1 : 0] then
          assert filled_after[w] >= o.acquires "clean line survived an acquire";
        end;
      else
        -- allocating load: the keep mask gathers the dirty mask, then the
        -- fetch leaves
        for b: byte_t do
          mshr[w].keep[b] := mshr[w].keep[b] | dirty_mask[w][b];
        end;
        mshr[w].load_kept := dirty_mask[w][mshr[w].load_byte];
        mshr[w].issued := true;
        mshr[w].home_at_issue := home;
      end;
      busy[3] := false;
    case op_store, op_flush:
      if o.kind = op_store | o.matched then
        o.read_mask := dirty_mask[w];
        if o.line = 0 & !isundefined(data[w]) then
          o.data := data[w];
        end;
        undefine o.snapshot;
        stage[4] := o;
        busy[4] := true;
      end;
      busy[3] := false;
    end;
  end;

  -- Stage 2: compare, tag write, MSHR CAM
  if go[2] then
    o := stage[2];
    busy[2] := false;
    switch o.kind
    case op_load:
      w := find_way(o, o.line);
      o.way := w;
      if present(o, o.line) & mshr[w].pending then
        -- secondary miss: looks up again after the fill
        cover "load meets a pending frame" true;
        undefine o.snapshot;
        if replay_full[0] then
          replay[1] := o;
          replay_full[1] := true;
        else
          replay[0] := o;
          replay_full[0] := true;
        end;
      elsif o.hit then
        undefine o.snapshot;
        stage[3] := o;
        busy[3] := true;
      else
        if present(o, o.line) then
          cover "load of a stale line allocates over its dirty bytes" o.snapshot[w].dirty;
        end;
        assert !mshr[w].pending "MSHR allocated twice";
        if !present(o, o.line) then
          tag[w].valid := true;
          tag[w].line := o.line;
          tag[w].dirty := false;
          tag[w].shared := false;
        end;
        tag[w].full_valid := true;
        tag[w].age := 0;
        filled_after[w] := acquires_done;
        mshr[w].pending := true;
        mshr[w].keep[0] := false;
        mshr[w].keep[1] := false;
        mshr[w].age := 0;
        mshr[w].issued := false;
        mshr[w].load_byte := o.mask[1] ? 1 : 0;
        mshr[w].load_check := o.line = 0 & o.mask[0] & o.check;
        undefine o.snapshot;
        stage[3] := o;
        busy[3] := true;
      end;
    case op_store:
      w := find_way(o, o.line);
      o.way := w;
      if !present(o, o.line) then
        assert !dirty_mask[w][0] & !dirty_mask[w][1] "store allocates over a dirty mask";
        tag[w].valid := true;
        tag[w].line := o.line;
        tag[w].full_valid := false;
        tag[w].dirty := false;
        tag[w].shared := false;
      end;
      if !present(o, o.line) | !o.snapshot[w].dirty then
        tag[w].owner := o.context;
        tag[w].shared := false;
      elsif o.snapshot[w].owner != o.context | o.snapshot[w].shared then
        tag[w].owner := o.snapshot[w].owner;
        tag[w].shared := true;
      end;
      if flush_in_flight(w) then
        cover "store updates a frame whose flush is in the data stages" true;
      end;
      tag[w].dirty := true;
      o.plane.owner := tag[w].owner;
      o.plane.shared := tag[w].shared;
      if mshr[w].pending then
        cover "store to a pending frame sets keep bits" true;
        for b: byte_t do
          mshr[w].keep[b] := mshr[w].keep[b] | o.mask[b];
        end;
      end;
      undefine o.snapshot;
      stage[3] := o;
      busy[3] := true;
    case op_flush:
      w := o.way;
      -- the flush checks the tag again
      o.matched := o.snapshot[w].valid & o.snapshot[w].dirty
        & (o.snapshot[w].shared | in_pass[o.snapshot[w].owner]);
      o.line := o.snapshot[w].line;
      if o.matched then
        tag[w].dirty := false;
        tag[w].shared := false;
        undefine o.snapshot;
        stage[3] := o;
        busy[3] := true;
      end;
    case op_scrub:
      for v: way_t do
        if o.snapshot[v].valid & !(o.snapshot[v].full_valid & o.snapshot[v].age = 0) then
          if mshr[v].pending & tag[v].full_valid then
            cover "scrub clears a pending frame's full-valid" true;
          end;
          tag[v].full_valid := false;
          if !o.snapshot[v].dirty & !mshr[v].pending then
            tag[v].valid := false;
          end;
        end;
      end;
      scrub_base := o.start_age;
    end;
  end;

  -- Stage 1: tag read, and the moves of stages 0 and 1
  if go[1] then
    o := stage[1];
    o.snapshot := tags_before;
    if o.kind = op_load then
      w := find_way(o, o.line);
      o.hit := present(o, o.line) & o.snapshot[w].full_valid & o.snapshot[w].age = 0 & !mshr[w].pending;
    end;
    stage[2] := o;
    busy[2] := true;
    busy[1] := false;
  end;
  if go[0] then
    stage[1] := stage[0];
    busy[1] := true;
    busy[0] := false;
  end;

  -- Fill: read the bank, then write the bytes outside the keep mask. The
  -- fill answers the load that allocated the MSHR.
  if fill_state = fill_write then
    w := fill_way;
    if tag[w].line = 0 then
      if mshr[w].load_check then
        if mshr[w].load_kept then
          returned := data[w];
        else
          returned := fill_value;
        end;
        assert returned = value_new "load returned a byte older than the store it must observe";
      end;
      if !mshr[w].keep[0] then
        data[w] := fill_value;
      end;
    end;
    if !tag[w].full_valid then
      cover "fill lands on a frame whose full-valid the scrub cleared" true;
    end;
    mshr[w].pending := false;
    fill_ready := false;
    undefine fill_way;
    undefine fill_value;
    fill_state := fill_idle;
  elsif fill_start then
    fill_state := fill_write;
  end;

  -- Release pass. A summary bit set in the cycle the pass starts stays set.
  if pass_active & scan = scan_row then
    if go[4] & stage_was_store then
      cover "row read in the cycle a store writes the leaf bitmap" true;
    end;
    for v: way_t do
      row[v] := pass_vector & leaf_before[v] & (owner_before[v].shared | in_pass[owner_before[v].owner]);
    end;
    pass_vector := false;
    scan := scan_issue;
  elsif pass_active & scan = scan_issue & !row[0] & !row[1]
    & !flush_in_flight(0) & !flush_in_flight(1) then
    -- done marker: every byte the pass owes is home
    if pass_covers then
      assert home = value_new "pass finished without writing a byte stored before it started";
    end;
    for c: context_t do
      in_pass[c] := false;
    end;
    pass_active := false;
    pass_covers := false;
    scan := scan_idle;
  elsif !pass_active & exists c: context_t do queued[c] end then
    pass_vector := false;
    for c: context_t do
      if queued[c] then
        in_pass[c] := true;
        queued[c] := false;
        pass_vector := pass_vector | summary_before[c];
        if set_now[c] then
          cover "pass starts in the cycle a store sets its summary" true;
        end;
        summary[c] := set_now[c];
      end;
    end;
    pass_covers := queued_covers & in_pass[watcher];
    queued_covers := false;
    pass_active := true;
    scan := scan_row;
  end;

  -- Acquire: the bump waits for the generation window
  if acquire_waiting then
    if window_open() then
      for v: way_t do
        if tag[v].full_valid then
          bump_age(tag[v].age);
        end;
        if mshr[v].pending then
          bump_age(mshr[v].age);
        end;
      end;
      for i: stage_t do
        if busy[i] then
          if stage[i].kind = op_scrub then
            bump_age(stage[i].start_age);
          end;
          if i = 2 then
            for v: way_t do
              if stage[i].snapshot[v].full_valid then
                bump_age(stage[i].snapshot[v].age);
              end;
            end;
          end;
        end;
      end;
      bump_age(scrub_base);
      acquires_done := acquires_done + 1;
      acquire_waiting := false;
      acquire_wait := 0;
    elsif scrub_base = generation_count - 1 then
      -- Waiting for a fill is bounded by the link timeout, and waiting for
      -- the scrub by the slot priority below.
      cover "acquire waits for the scrub" true;
      assert acquire_wait < acquire_wait_limit "acquire starved by the lookup slots";
      acquire_wait := acquire_wait + 1;
    else
      cover "acquire waits for a fill of the generation it would reuse" true;
    end;
  end;

  -- Arbitration into stage 0. A replay waits for its fill. While an acquire
  -- waits on the window the scrub goes first, then the scan's flushes, then
  -- the port, then a due scrub.
  if !busy[0] then
    take := false;
    if replay_full[0] then
      if !exists v: way_t do mshr[v].pending & tag[v].valid & tag[v].line = replay[0].line end then
        stage[0] := replay[0];
        replay[0] := replay[1];
        replay_full[0] := replay_full[1];
        undefine replay[1];
        replay_full[1] := false;
        take := true;
      end;
    end;
    if !take & acquire_waiting & scrub_due() then
      undefine o;
      o.kind := op_scrub;
      o.start_age := 0;
      stage[0] := o;
      take := true;
    end;
    if !take & (row[0] | row[1]) then
      undefine o;
      o.kind := op_flush;
      o.way := row[0] ? 0 : 1;
      o.matched := false;
      row[o.way] := false;
      stage[0] := o;
      take := true;
    end;
    if !take & port_full then
      o := port;
      if o.kind = op_load then
        o.check := watched_done;
        o.acquires := acquires_done;
      end;
      stage[0] := o;
      undefine port;
      port_full := false;
      take := true;
    end;
    if !take & scrub_due() then
      undefine o;
      o.kind := op_scrub;
      o.start_age := 0;
      stage[0] := o;
      take := true;
    end;
    busy[0] := take;
  end;
  tidy();
end;

-- Start

startstate "slice after its init walk"
begin
  undefine stage;
  for i: stage_t do
    busy[i] := false;
  end;
  for w: way_t do
    undefine tag[w];
    tag[w].valid := false;
    undefine mshr[w];
    mshr[w].pending := false;
    filled_after[w] := 0;
  end;
  for c: context_t do
    summary[c] := false;
    queued[c] := false;
    in_pass[c] := false;
  end;
  port_full := false;
  undefine port;
  replay_full[0] := false;
  replay_full[1] := false;
  undefine replay;
  fill_ready := false;
  undefine fill_way;
  undefine fill_value;
  fill_state := fill_idle;
  pass_active := false;
  pass_vector := false;
  scan := scan_idle;
  row[0] := false;
  row[1] := false;
  acquire_waiting := false;
  acquire_wait := 0;
  scrub_base := 0;
  home := value_old;
  watched := false;
  undefine watcher;
  watched_done := false;
  pass_covers := false;
  queued_covers := false;
  acquires_done := 0;
  operations := 0;
  releases := 0;
  acquires := 0;
  tidy();
end;

-- Inputs between clock edges

rule "clock"
  true
==>
begin
  clock();
end;

-- Line 1 takes whole-line stores and loads of byte 0. It is there to share
-- the set, the pipeline and the scan with line 0.

ruleset l: line_t; b: byte_t do
  rule "port offers a load"
    !port_full & operations < operation_limit & (l = 0 | b = 0)
  ==>
  begin
    operations := operations + 1;
    undefine port;
    port.kind := op_load;
    port.line := l;
    port.mask[0] := b = 0;
    port.mask[1] := b = 1;
    port_full := true;
  end;
end;

ruleset c: context_t; l: line_t; m: store_mask_t; watch: boolean do
  rule "port offers a store"
    !port_full & operations < operation_limit & (l = 0 | m = 3)
    & (!watch | (l = 0 & in_mask(m, 0) & !watched))
  ==>
  begin
    operations := operations + 1;
    undefine port;
    port.kind := op_store;
    port.context := c;
    port.line := l;
    for b: byte_t do
      port.mask[b] := in_mask(m, b);
    end;
    port.watched := watch;
    if watch then
      watched := true;
      watcher := c;
    end;
    port.value := watched ? value_new : value_old;
    port_full := true;
  end;
end;

ruleset c: context_t do
  rule "release accepted"
    releases < release_limit
  ==>
  begin
    releases := releases + 1;
    queued[c] := true;
    if watched_done then
      if c = watcher then
        queued_covers := true;
      end;
    end;
  end;
end;

rule "acquire accepted"
  acquires < acquire_limit & !acquire_waiting
==>
begin
  acquires := acquires + 1;
  acquire_waiting := true;
  acquire_wait := 0;
end;

-- The fill carries the home data as the socket read it, at the fetch's
-- issue or any time later.
ruleset w: way_t; early: boolean do
  rule "fill arrives"
    mshr[w].pending & mshr[w].issued & !fill_ready
  ==>
  begin
    fill_ready := true;
    fill_way := w;
    if early then
      fill_value := mshr[w].home_at_issue;
    else
      fill_value := home;
    end;
  end;
end;

-- Invariants

invariant "dirty bytes are in the leaf bitmap and in their writers' summaries"
  forall w: way_t do
    dirty_way(w) -> (leaf[w] & forall c: context_t do writer(w, c) -> covered(w, c) end)
  end;

invariant "a set never holds one line twice"
  !(tag[0].valid & tag[1].valid & tag[0].line = tag[1].line);

liveness "the pipeline drains"
  forall i: stage_t do !busy[i] end & !port_full & !replay_full[0] & fill_state = fill_idle & !fill_ready
  & !pass_active & !acquire_waiting & forall c: context_t do !queued[c] end;
