-- Release, acquire and link protocol of bathurst-ccb, message level

const
  context_count: 2;
  line_count: 2;
  socket_count: 2;
  slice_count: 2;
  generation_count: 2;
  queue_depth: 2;
  home_slot_count: 2;
  counter_limit: 5;
  rank_limit: 4;
  fault_limit: 1;
  reset_limit: 1;
  operation_limit: 4;
  command_limit: 2;

type
  context_t: scalarset(context_count);
  line_t: 0 .. line_count - 1;
  socket_t: 0 .. socket_count - 1;
  slice_t: 0 .. slice_count - 1;
  byte_t: 0 .. 1;
  mask_t: array [byte_t] of boolean;
  store_mask_t: 1 .. 3;
  age_t: 0 .. generation_count - 1;
  epoch_t: 0 .. 1;
  count_t: 0 .. counter_limit;
  rank_t: 0 .. rank_limit;
  queue_index_t: 0 .. queue_depth - 1;
  queue_fill_t: 0 .. queue_depth;
  home_index_t: 0 .. home_slot_count - 1;
  home_fill_t: 0 .. home_slot_count;

  layout_t: enum { layout_split, layout_joint };
  config_t: enum { config_release, config_queue, config_fault, config_reset, config_shared_failure, config_poison };
  value_t: enum { value_old, value_new };
  payload_t: enum { payload_none, payload_old, payload_new };
  request_kind_t: enum { request_read, request_write, request_atomic };
  reply_t: enum { reply_good, reply_error, reply_error_applied, reply_poison, reply_lost };
  scan_t: enum { scan_idle, scan_row, scan_flush, scan_done };
  drain_t: enum { drain_none, drain_both, drain_context };
  range_state_t: enum { range_idle, range_walk, range_revisit, range_flip, range_drain };
  link_state_t: enum { link_up, link_reset_send, link_reset_wait };

  -- Cache frame of one line
  -- Generations are held as ages, 0 being the current generation. data is
  -- the watched byte (line 0, byte 0), defined only while that byte is valid,
  -- dirty or kept by a fetch. fresh is a check-only bit.
  frame_t: record
    valid: boolean;
    full_valid: boolean;
    age: age_t;
    dirty: mask_t;
    owner: context_t;
    shared: boolean;
    poison: boolean;
    pending: boolean;
    keep: mask_t;
    fetch_age: age_t;
    load_check: boolean;
    refetch: boolean;
    data: value_t;
    fresh: boolean;
  end;

  slice_state_t: record
    summary: array [context_t] of boolean;
    pass_vector: boolean;
    scan: scan_t;
    row: array [line_t] of boolean;
    dirty_count: array [context_t] of 0 .. line_count;
    shared_count: 0 .. line_count;
  end;

  -- Counter that a write decrements when it is answered
  -- Epoch 0 is the current epoch and epoch 1 the draining one.
  account_t: record
    shared_count: boolean;
    owner: context_t;
    epoch: epoch_t;
    range_waiter: boolean;
    atomic_waiter: boolean;
  end;

  -- Link request
  -- writers, owed and rank are check-only fields.
  request_t: record
    kind: request_kind_t;
    line: line_t;
    account: account_t;
    poison: boolean;
    payload: payload_t;
    check: boolean;
    writers: array [context_t] of boolean;
    owed: array [context_t] of boolean;
    rank: rank_t;
  end;

  queue_t: record
    entry: array [queue_index_t] of request_t;
    fill: queue_fill_t;
    aside: request_t;
    aside_full: boolean;
  end;

  write_tracker_t: record
    busy: boolean;
    timed_out: boolean;
    lost: boolean;
    kind: request_kind_t;
    line: line_t;
    account: account_t;
    check: boolean;
    writers: array [context_t] of boolean;
    owed: array [context_t] of boolean;
  end;

  read_tracker_t: record
    busy: boolean;
    timed_out: boolean;
    lost: boolean;
    line: line_t;
  end;

  -- One write and one read tracker per link
  link_t: record
    state: link_state_t;
    write_tracker: write_tracker_t;
    read_tracker: read_tracker_t;
  end;

  home_message_t: record
    kind: request_kind_t;
    line: line_t;
    poison: boolean;
    payload: payload_t;
    rank: rank_t;
    stale: boolean;
  end;

  home_t: record
    message: array [home_index_t] of home_message_t;
    fill: home_fill_t;
    resetting: boolean;
  end;

var
  config: config_t;
  layout: layout_t;

  -- Slices
  frame: array [line_t] of frame_t;
  leaf: array [line_t] of boolean;
  slice: array [slice_t] of slice_state_t;

  -- Scope engine
  -- A status is true once a write it covers has failed.
  queued: array [context_t] of boolean;
  in_pass: array [context_t] of boolean;
  drain: array [context_t] of drain_t;
  drain_status: array [context_t] of boolean;
  counter: array [context_t] of array [epoch_t] of count_t;
  sticky: array [context_t] of array [epoch_t] of boolean;
  shared_failure: array [context_t] of boolean;
  shared_counter: array [epoch_t] of count_t;
  shared_sticky: array [epoch_t] of boolean;
  pass_active: boolean;
  acquire_waiting: boolean;
  acquire_context: context_t;
  scrub_busy: boolean;
  scrub_line: line_t;
  scrub_start: age_t;
  scrub_base: age_t;
  range_state: range_state_t;
  range_count: count_t;
  range_status: boolean;
  range_wait: array [context_t] of boolean;
  range_wait_shared: boolean;
  atomic_busy: boolean;

  -- Link layer and sockets
  queue: array [slice_t] of array [socket_t] of queue_t;
  link: array [socket_t] of link_t;
  home: array [socket_t] of home_t;
  memory: value_t;

  -- Checks
  -- One store to line 0 byte 0 is watched. Every copy of that byte is old or
  -- new relative to it, and the flags below say who must see it.
  watched: boolean;
  watcher: context_t;
  must_see: array [context_t] of boolean;
  home_required: boolean;
  lost: boolean;
  cover_queued: boolean;
  cover_pass: boolean;
  cover_drain: boolean;
  range_cover: boolean;
  faults: 0 .. fault_limit;
  resets: 0 .. reset_limit;
  operations: 0 .. operation_limit;
  commands: 0 .. command_limit;

-- Configurations
-- Each start state fixes a configuration: the address layout, how many GPU
-- operations, commands, faults and resets it allows, and which operations it
-- uses. The shared-failure configuration only runs device stores, evictions
-- and releases. The poison configuration only runs loads and system-scope
-- stores of line 0, releases and acquires, and its one fault is a poisoned
-- read.

function operation_budget(): 0 .. operation_limit;
begin
  switch config
  case config_release, config_queue, config_poison: return 3;
  case config_shared_failure: return 4;
  else return 2;
  end;
end;

function command_budget(): 0 .. command_limit;
begin
  return 2;
end;

function fault_budget(): 0 .. fault_limit;
begin
  if config = config_fault | config = config_shared_failure | config = config_poison then
    return 1;
  end;
  return 0;
end;

function reset_budget(): 0 .. reset_limit;
begin
  if config = config_reset then
    return 1;
  end;
  return 0;
end;

function full_set(): boolean;
begin
  return config != config_shared_failure;
end;

function poison_only(): boolean;
begin
  return config = config_poison;
end;

function timing_fault_allowed(): boolean;
begin
  return faults < fault_budget() & !poison_only();
end;

function reply_allowed(reply: reply_t): boolean;
begin
  return reply = reply_good
    | (faults < fault_budget() & (!poison_only() | reply = reply_poison));
end;

-- Address map

function slice_of(l: line_t): slice_t;
begin
  if layout = layout_split then
    return l;
  end;
  return 0;
end;

function home_of(l: line_t): socket_t;
begin
  if layout = layout_split then
    return l;
  end;
  return 0;
end;

function in_mask(m: store_mask_t; b: byte_t): boolean;
begin
  return (b = 0 & (m = 1 | m = 3)) | (b = 1 & (m = 2 | m = 3));
end;

-- Frame state

function any_dirty(l: line_t): boolean;
begin
  return frame[l].valid & (frame[l].dirty[0] | frame[l].dirty[1]);
end;

function writer(l: line_t; c: context_t): boolean;
begin
  return any_dirty(l) & (frame[l].shared | frame[l].owner = c);
end;

function current(l: line_t): boolean;
begin
  return frame[l].full_valid & frame[l].age = 0;
end;

function byte_valid(l: line_t; b: byte_t): boolean;
begin
  return frame[l].valid & !frame[l].pending & (frame[l].dirty[b] | current(l));
end;

-- A poisoned line refuses loads while it is current or dirty. A clean line
-- that an acquire made stale is fetched again, and the fetch clears the mark.
function refuses_load(l: line_t): boolean;
begin
  return frame[l].valid & !frame[l].pending & frame[l].poison & (current(l) | any_dirty(l));
end;

function current_value(): value_t;
begin
  if watched then
    return value_new;
  end;
  return value_old;
end;

function payload_of(v: value_t): payload_t;
begin
  if v = value_new then
    return payload_new;
  end;
  return payload_old;
end;

procedure uncount(l: line_t);
begin
  if any_dirty(l) then
    if frame[l].shared then
      slice[slice_of(l)].shared_count := slice[slice_of(l)].shared_count - 1;
    else
      slice[slice_of(l)].dirty_count[frame[l].owner] := slice[slice_of(l)].dirty_count[frame[l].owner] - 1;
    end;
  end;
end;

procedure count(l: line_t);
begin
  if any_dirty(l) then
    if frame[l].shared then
      slice[slice_of(l)].shared_count := slice[slice_of(l)].shared_count + 1;
    else
      slice[slice_of(l)].dirty_count[frame[l].owner] := slice[slice_of(l)].dirty_count[frame[l].owner] + 1;
    end;
  end;
end;

-- Fields that carry no meaning are left undefined, so that equal states
-- compare equal.
procedure tidy_frame(l: line_t);
begin
  alias f: frame[l] do
    if !f.valid then
      undefine f;
      f.valid := false;
      f.full_valid := false;
      f.shared := false;
      f.poison := false;
      f.pending := false;
      f.fresh := false;
      f.dirty[0] := false;
      f.dirty[1] := false;
    else
      if !f.full_valid then
        undefine f.age;
      end;
      if !(f.dirty[0] | f.dirty[1]) then
        undefine f.owner;
        f.shared := false;
      end;
      if !f.pending then
        undefine f.keep;
        undefine f.fetch_age;
        undefine f.load_check;
        undefine f.refetch;
      end;
      if !current(l) then
        f.fresh := false;
      end;
      if l != 0 | !(f.dirty[0] | (f.pending & f.keep[0]) | (current(l) & !f.pending)) then
        undefine f.data;
      end;
    end;
  end;
end;

procedure tidy();
begin
  for l: line_t do
    tidy_frame(l);
  end;
end;

procedure invalidate(l: line_t);
begin
  assert !any_dirty(l) "dirty frame dropped";
  assert !frame[l].pending "pending frame dropped";
  frame[l].valid := false;
  leaf[l] := false;
  tidy_frame(l);
end;

-- Live writes
-- A write is live from its entry into the link queue until the home applies,
-- refuses or discards it. Its rank counts the older live writes of its line.

function live_writes(l: line_t): rank_t;
var
  n: 0 .. rank_limit + 8;
begin
  n := 0;
  for s: slice_t do
    for k: socket_t do
      for i: queue_index_t do
        if i < queue[s][k].fill then
          if queue[s][k].entry[i].kind != request_read & queue[s][k].entry[i].line = l then
            n := n + 1;
          end;
        end;
      end;
      if queue[s][k].aside_full then
        if queue[s][k].aside.kind != request_read & queue[s][k].aside.line = l then
          n := n + 1;
        end;
      end;
    end;
  end;
  for k: socket_t do
    for i: home_index_t do
      if i < home[k].fill then
        if home[k].message[i].kind != request_read & home[k].message[i].line = l then
          n := n + 1;
        end;
      end;
    end;
  end;
  assert n <= rank_limit "rank limit too small";
  return n;
end;

procedure retire_rank(l: line_t; r: rank_t);
begin
  for s: slice_t do
    for k: socket_t do
      for i: queue_index_t do
        if i < queue[s][k].fill then
          if queue[s][k].entry[i].kind != request_read & queue[s][k].entry[i].line = l
            & queue[s][k].entry[i].rank > r then
            queue[s][k].entry[i].rank := queue[s][k].entry[i].rank - 1;
          end;
        end;
      end;
      if queue[s][k].aside_full then
        if queue[s][k].aside.kind != request_read & queue[s][k].aside.line = l & queue[s][k].aside.rank > r then
          queue[s][k].aside.rank := queue[s][k].aside.rank - 1;
        end;
      end;
    end;
  end;
  for k: socket_t do
    for i: home_index_t do
      if i < home[k].fill then
        if home[k].message[i].kind != request_read & home[k].message[i].line = l & home[k].message[i].rank > r then
          home[k].message[i].rank := home[k].message[i].rank - 1;
        end;
      end;
    end;
  end;
end;

-- Watched byte
-- The watched byte is alive while a copy of it is on its way home: dirty in
-- the cache, in a write that has not been answered, or at home. A far
-- atomic reads the byte before it writes, so its own value does not count.

function new_alive(): boolean;
begin
  if memory = value_new then
    return true;
  end;
  if frame[0].dirty[0] then
    if frame[0].data = value_new then
      return true;
    end;
  end;
  for s: slice_t do
    for k: socket_t do
      for i: queue_index_t do
        if i < queue[s][k].fill then
          if queue[s][k].entry[i].kind = request_write then
            if queue[s][k].entry[i].payload = payload_new then
              return true;
            end;
          end;
        end;
      end;
      if queue[s][k].aside_full then
        if queue[s][k].aside.kind = request_write then
          if queue[s][k].aside.payload = payload_new then
            return true;
          end;
        end;
      end;
    end;
  end;
  for k: socket_t do
    for i: home_index_t do
      if i < home[k].fill then
        if home[k].message[i].kind = request_write & !home[k].message[i].stale then
          if home[k].message[i].payload = payload_new & !link[k].write_tracker.timed_out then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

procedure note_loss();
begin
  if watched & !new_alive() then
    lost := true;
  end;
end;

function must_check(c: context_t): boolean;
begin
  return watched & !lost & (c = watcher | must_see[c]);
end;

procedure retire_watch();
begin
  watched := false;
  undefine watcher;
  for c: context_t do
    must_see[c] := false;
  end;
  home_required := false;
  lost := false;
  cover_queued := false;
  cover_pass := false;
  cover_drain := false;
  range_cover := false;
  memory := value_old;
  if !isundefined(frame[0].data) then
    frame[0].data := value_old;
  end;
  if frame[0].pending then
    frame[0].load_check := false;
  end;
  for s: slice_t do
    for k: socket_t do
      for i: queue_index_t do
        if i < queue[s][k].fill then
          if queue[s][k].entry[i].kind != request_read then
            if queue[s][k].entry[i].payload = payload_new then
              queue[s][k].entry[i].payload := payload_old;
            end;
            if queue[s][k].entry[i].kind = request_atomic then
              queue[s][k].entry[i].check := false;
            end;
          end;
        end;
      end;
      if queue[s][k].aside_full then
        if queue[s][k].aside.kind != request_read then
          if queue[s][k].aside.payload = payload_new then
            queue[s][k].aside.payload := payload_old;
          end;
          if queue[s][k].aside.kind = request_atomic then
            queue[s][k].aside.check := false;
          end;
        end;
      end;
    end;
  end;
  for k: socket_t do
    if link[k].write_tracker.busy then
      if link[k].write_tracker.kind = request_atomic then
        link[k].write_tracker.check := false;
      end;
    end;
    for i: home_index_t do
      if i < home[k].fill then
        if home[k].message[i].kind != request_read then
          if home[k].message[i].payload = payload_new then
            home[k].message[i].payload := payload_old;
          end;
        end;
      end;
    end;
  end;
end;

procedure start_watch(c: context_t);
begin
  watched := true;
  watcher := c;
  lost := false;
  home_required := false;
  cover_queued := false;
  cover_pass := false;
  cover_drain := false;
end;

-- Unanswered writes, for the ordering of releases

procedure mark_owed(c: context_t);
begin
  for s: slice_t do
    for k: socket_t do
      for i: queue_index_t do
        if i < queue[s][k].fill then
          if queue[s][k].entry[i].kind = request_write then
            if queue[s][k].entry[i].writers[c] then
              queue[s][k].entry[i].owed[c] := true;
            end;
          end;
        end;
      end;
      if queue[s][k].aside_full then
        if queue[s][k].aside.kind = request_write then
          if queue[s][k].aside.writers[c] then
            queue[s][k].aside.owed[c] := true;
          end;
        end;
      end;
    end;
  end;
  for k: socket_t do
    if link[k].write_tracker.busy & !link[k].write_tracker.timed_out then
      if link[k].write_tracker.kind = request_write then
        if link[k].write_tracker.writers[c] then
          link[k].write_tracker.owed[c] := true;
        end;
      end;
    end;
  end;
end;

function owed_open(c: context_t): boolean;
begin
  for s: slice_t do
    for k: socket_t do
      for i: queue_index_t do
        if i < queue[s][k].fill then
          if queue[s][k].entry[i].kind = request_write then
            if queue[s][k].entry[i].owed[c] then
              return true;
            end;
          end;
        end;
      end;
      if queue[s][k].aside_full then
        if queue[s][k].aside.kind = request_write then
          if queue[s][k].aside.owed[c] then
            return true;
          end;
        end;
      end;
    end;
  end;
  for k: socket_t do
    if link[k].write_tracker.busy & !link[k].write_tracker.timed_out then
      if link[k].write_tracker.kind = request_write then
        if link[k].write_tracker.owed[c] then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- Link queues

function room(l: line_t; n: queue_fill_t): boolean;
begin
  return queue[slice_of(l)][home_of(l)].fill + n <= queue_depth;
end;

procedure push(r: request_t);
begin
  alias q: queue[slice_of(r.line)][home_of(r.line)] do
    assert q.fill < queue_depth "link queue overflow";
    q.entry[q.fill] := r;
    q.fill := q.fill + 1;
  end;
end;

procedure queue_remove(s: slice_t; k: socket_t; i: queue_index_t);
begin
  alias q: queue[s][k] do
    for j: queue_index_t do
      if j >= i & j + 1 < q.fill then
        q.entry[j] := q.entry[j + 1];
      end;
    end;
    q.fill := q.fill - 1;
    undefine q.entry[q.fill];
  end;
end;

-- Write accounting

procedure count_write(var a: account_t; as_shared: boolean; c: context_t; range_waiter: boolean;
                      atomic_waiter: boolean);
begin
  undefine a;
  a.shared_count := as_shared;
  a.range_waiter := range_waiter;
  a.atomic_waiter := atomic_waiter;
  a.epoch := 0;
  if as_shared then
    assert shared_counter[0] < counter_limit "counter limit too small";
    shared_counter[0] := shared_counter[0] + 1;
  else
    a.owner := c;
    assert counter[c][0] < counter_limit "counter limit too small";
    counter[c][0] := counter[c][0] + 1;
  end;
  if range_waiter then
    assert range_count < counter_limit "counter limit too small";
    range_count := range_count + 1;
  end;
end;

-- A far atomic whose writeback failed or timed out is not performed: it is
-- still waiting behind that write, and it is answered with SLVERR.
procedure cancel_atomic();
var
  found: boolean;
begin
  found := false;
  for s: slice_t do
    for k: socket_t do
      if queue[s][k].aside_full then
        if queue[s][k].aside.kind = request_atomic then
          retire_rank(queue[s][k].aside.line, queue[s][k].aside.rank);
          undefine queue[s][k].aside;
          queue[s][k].aside_full := false;
          found := true;
        end;
      end;
      for i: queue_index_t do
        if !found & i < queue[s][k].fill then
          if queue[s][k].entry[i].kind = request_atomic then
            retire_rank(queue[s][k].entry[i].line, queue[s][k].entry[i].rank);
            queue_remove(s, k, i);
            found := true;
          end;
        end;
      end;
    end;
  end;
  -- The far atomic may have expired already. It is never sent while its
  -- writeback is unanswered.
  assert found | !atomic_busy "far atomic sent ahead of its writeback";
  if found then
    cover "far atomic cancelled after its writeback failed" true;
  end;
  atomic_busy := false;
end;

-- A failed write of a shared line is also recorded for every context.
procedure settle(a: account_t; failed: boolean);
begin
  if a.shared_count then
    assert shared_counter[a.epoch] > 0 "shared counter decremented below zero";
    shared_counter[a.epoch] := shared_counter[a.epoch] - 1;
    if failed then
      shared_sticky[a.epoch] := true;
      for d: context_t do
        shared_failure[d] := true;
      end;
    end;
  else
    assert counter[a.owner][a.epoch] > 0 "counter decremented below zero";
    counter[a.owner][a.epoch] := counter[a.owner][a.epoch] - 1;
    if failed then
      sticky[a.owner][a.epoch] := true;
    end;
  end;
  if a.atomic_waiter & failed then
    cancel_atomic();
  end;
  if a.range_waiter then
    assert range_count > 0 "range count decremented below zero";
    range_count := range_count - 1;
    if failed then
      range_status := true;
    end;
  end;
  if failed then
    note_loss();
  end;
end;

-- Flush of a dirty frame: one masked write, counted against its owner or,
-- for a shared line, the shared counter. The dirty state clears at once.
procedure flush(l: line_t; range_waiter: boolean; atomic_waiter: boolean);
var
  r: request_t;
begin
  assert any_dirty(l) "flush of a clean frame";
  undefine r;
  r.kind := request_write;
  r.line := l;
  r.poison := frame[l].poison;
  if l = 0 & frame[l].dirty[0] then
    r.payload := payload_of(frame[l].data);
  else
    r.payload := payload_none;
  end;
  for c: context_t do
    r.writers[c] := writer(l, c);
    r.owed[c] := false;
  end;
  r.rank := live_writes(l);
  count_write(r.account, frame[l].shared, frame[l].owner, range_waiter, atomic_waiter);
  uncount(l);
  frame[l].dirty[0] := false;
  frame[l].dirty[1] := false;
  frame[l].shared := false;
  leaf[l] := false;
  push(r);
end;

-- Epochs
-- A flip moves the current epoch's count to the draining one, which must be
-- empty, and retags the unanswered writes of that counter.

procedure retag(var a: account_t; as_shared: boolean; c: context_t);
begin
  if a.shared_count = as_shared then
    if as_shared | a.owner = c then
      assert a.epoch = 0 "write left in a drained epoch";
      a.epoch := 1;
    end;
  end;
end;

procedure retag_writes(as_shared: boolean; c: context_t);
begin
  for s: slice_t do
    for k: socket_t do
      for i: queue_index_t do
        if i < queue[s][k].fill then
          if queue[s][k].entry[i].kind = request_write then
            retag(queue[s][k].entry[i].account, as_shared, c);
          end;
        end;
      end;
      if queue[s][k].aside_full then
        if queue[s][k].aside.kind = request_write then
          retag(queue[s][k].aside.account, as_shared, c);
        end;
      end;
    end;
  end;
  for k: socket_t do
    if link[k].write_tracker.busy & !link[k].write_tracker.timed_out then
      if link[k].write_tracker.kind = request_write then
        retag(link[k].write_tracker.account, as_shared, c);
      end;
    end;
  end;
end;

-- A release or range walk still waiting on the drained shared epoch is done
-- with it when the epoch is reused. A release does not take the shared
-- epoch's status, because every writer of a failed shared line already has
-- it in its own record; only a range walk reports it.
procedure flip_shared();
var
  retagged: boolean;
begin
  assert shared_counter[1] = 0 "shared epoch flipped while its counter is busy";
  for c: context_t do
    if drain[c] = drain_both then
      drain[c] := drain_context;
    end;
  end;
  if range_wait_shared then
    range_status := range_status | shared_sticky[1];
  end;
  range_wait_shared := false;
  retagged := false;
  for c: context_t do
    if !retagged then
      retag_writes(true, c);
      retagged := true;
    end;
  end;
  shared_counter[1] := shared_counter[0];
  shared_counter[0] := 0;
  shared_sticky[1] := shared_sticky[0];
  shared_sticky[0] := false;
end;

-- The status a range walk left in the drained epoch moves to the current
-- one, where the next release of the context picks it up. A range walk
-- still waiting on that epoch reports it first.
procedure flip_context(c: context_t; take_leftover: boolean);
var
  leftover: boolean;
begin
  assert counter[c][1] = 0 "context epoch flipped while its counter is busy";
  assert drain[c] = drain_none "context epoch flipped while its release drains";
  if range_wait[c] then
    range_status := range_status | sticky[c][1];
  end;
  range_wait[c] := false;
  retag_writes(false, c);
  leftover := sticky[c][1];
  counter[c][1] := counter[c][0];
  counter[c][0] := 0;
  sticky[c][1] := sticky[c][0];
  if take_leftover then
    drain_status[c] := drain_status[c] | leftover;
    sticky[c][0] := false;
  else
    sticky[c][0] := leftover;
  end;
end;

procedure start_drain(c: context_t);
begin
  drain_status[c] := false;
  flip_context(c, true);
  drain[c] := drain_both;
  mark_owed(c);
end;

function skip_eligible(c: context_t): boolean;
begin
  return drain[c] = drain_none
    & forall s: slice_t do slice[s].dirty_count[c] = 0 & slice[s].shared_count = 0 end;
end;

function flip_ready(c: context_t): boolean;
begin
  return drain[c] = drain_none & counter[c][1] = 0;
end;

function window_open(): boolean;
begin
  return scrub_base != generation_count - 1
    & !exists l: line_t do frame[l].pending & frame[l].fetch_age = generation_count - 1 end;
end;

function covered(l: line_t; c: context_t): boolean;
var
  s: slice_t;
begin
  s := slice_of(l);
  return slice[s].summary[c]
    | (in_pass[c] & (slice[s].scan = scan_row | (slice[s].scan = scan_flush & slice[s].row[l])));
end;

-- Answers

procedure fill(l: line_t; ok: boolean; value: value_t; poisoned: boolean);
var
  returned: value_t;
begin
  alias f: frame[l] do
    assert f.valid & f.pending "fill for a frame with no fetch";
    if ok then
      if !f.full_valid then
        cover "fill lands on a frame whose full-valid the scrub cleared" true;
      end;
      if l = 0 then
        if f.keep[0] then
          returned := f.data;
        else
          returned := value;
          f.data := value;
        end;
        if f.load_check & !lost & !poisoned then
          assert returned = value_new "load returned a byte older than a release it must observe";
          if f.refetch then
            cover "load that must see the watched store refetches a line once poisoned" true;
          end;
        end;
      end;
      if poisoned then
        f.poison := true;
      else
        assert !f.poison "a clean fill left the line poisoned";
      end;
    else
      f.full_valid := false;
    end;
    f.pending := false;
  end;
  tidy_frame(l);
end;

procedure free_write_tracker(k: socket_t);
begin
  undefine link[k].write_tracker;
  link[k].write_tracker.busy := false;
  link[k].write_tracker.timed_out := false;
end;

procedure free_read_tracker(k: socket_t);
begin
  undefine link[k].read_tracker;
  link[k].read_tracker.busy := false;
end;

-- The bridge takes an answer. Before the reset acknowledgement every answer
-- is dropped.
procedure receive(k: socket_t; m: home_message_t; ok: boolean; value: value_t; poisoned: boolean);
begin
  if link[k].state != link_up then
    cover "completion dropped while waiting for the reset acknowledgement" true;
  else
    assert !m.stale "completion from before the reset reached a tracker";
    if m.kind = request_read then
      assert link[k].read_tracker.busy "read completion without a tracker";
      if link[k].read_tracker.timed_out then
        cover "late read answer dropped" true;
      else
        fill(link[k].read_tracker.line, ok, value, poisoned);
      end;
      free_read_tracker(k);
    else
      alias t: link[k].write_tracker do
        assert t.busy "write completion without a tracker";
        if t.timed_out then
          cover "late write answer frees a held tracker" true;
        elsif t.kind = request_write then
          settle(t.account, !ok | poisoned);
        else
          if ok & t.check & !lost then
            assert value = value_new "far atomic returned a byte older than a release it must observe";
          end;
          atomic_busy := false;
        end;
      end;
      free_write_tracker(k);
    end;
  end;
end;

-- Sending

procedure send(k: socket_t; r: request_t);
var
  m: home_message_t;
begin
  undefine m;
  m.kind := r.kind;
  m.line := r.line;
  m.stale := false;
  if r.kind = request_read then
    alias t: link[k].read_tracker do
      assert !t.busy "read tracker taken twice";
      t.busy := true;
      t.timed_out := false;
      t.lost := false;
      t.line := r.line;
    end;
  else
    m.poison := r.poison;
    m.payload := r.payload;
    m.rank := r.rank;
    alias t: link[k].write_tracker do
      assert !t.busy "write tracker taken twice";
      t.busy := true;
      t.timed_out := false;
      t.lost := false;
      t.kind := r.kind;
      t.line := r.line;
      if r.kind = request_write then
        t.account := r.account;
        t.writers := r.writers;
        t.owed := r.owed;
      else
        t.check := r.check;
      end;
    end;
  end;
  assert home[k].fill < home_slot_count "send without a credit";
  home[k].message[home[k].fill] := m;
  home[k].fill := home[k].fill + 1;
end;

function compare_hit(k: socket_t; l: line_t): boolean;
begin
  return link[k].write_tracker.busy & link[k].write_tracker.line = l;
end;

function can_send(k: socket_t; r: request_t): boolean;
begin
  return link[k].state = link_up & home[k].fill < home_slot_count & !compare_hit(k, r.line)
    & ((r.kind = request_read & !link[k].read_tracker.busy)
       | (r.kind != request_read & !link[k].write_tracker.busy));
end;

function link_stuck(k: socket_t): boolean;
begin
  return (link[k].write_tracker.busy & link[k].write_tracker.lost)
    | (link[k].read_tracker.busy & link[k].read_tracker.lost);
end;

-- An expired request that was never sent is answered inside the bridge and
-- dropped. A fetch answered that way returns SLVERR.
procedure expire(r: request_t);
begin
  switch r.kind
  case request_read:
    fill(r.line, false, value_old, false);
  case request_write:
    retire_rank(r.line, r.rank);
    settle(r.account, true);
  case request_atomic:
    retire_rank(r.line, r.rank);
    atomic_busy := false;
    note_loss();
  end;
end;

procedure home_remove(k: socket_t; i: home_index_t);
begin
  alias h: home[k] do
    for j: home_index_t do
      if j >= i & j + 1 < h.fill then
        h.message[j] := h.message[j + 1];
      end;
    end;
    h.fill := h.fill - 1;
    undefine h.message[h.fill];
  end;
end;

-- Reset of the bridge alone. The sockets keep what they hold.
procedure reset_bridge();
begin
  retire_watch();
  for l: line_t do
    frame[l].valid := false;
    leaf[l] := false;
    tidy_frame(l);
  end;
  for s: slice_t do
    undefine slice[s];
    for c: context_t do
      slice[s].summary[c] := false;
      slice[s].dirty_count[c] := 0;
    end;
    slice[s].shared_count := 0;
    slice[s].pass_vector := false;
    slice[s].scan := scan_idle;
    for l: line_t do
      slice[s].row[l] := false;
    end;
  end;
  for c: context_t do
    queued[c] := false;
    in_pass[c] := false;
    drain[c] := drain_none;
    undefine drain_status[c];
    shared_failure[c] := false;
    range_wait[c] := false;
    must_see[c] := false;
    for e: epoch_t do
      counter[c][e] := 0;
      sticky[c][e] := false;
    end;
  end;
  for e: epoch_t do
    shared_counter[e] := 0;
    shared_sticky[e] := false;
  end;
  pass_active := false;
  acquire_waiting := false;
  undefine acquire_context;
  scrub_busy := false;
  undefine scrub_line;
  undefine scrub_start;
  scrub_base := 0;
  range_state := range_idle;
  undefine range_count;
  undefine range_status;
  range_wait_shared := false;
  atomic_busy := false;
  for s: slice_t do
    for k: socket_t do
      undefine queue[s][k];
      queue[s][k].fill := 0;
      queue[s][k].aside_full := false;
    end;
  end;
  for k: socket_t do
    link[k].state := link_reset_send;
    free_write_tracker(k);
    free_read_tracker(k);
    for i: home_index_t do
      if i < home[k].fill then
        home[k].message[i].stale := true;
        if home[k].message[i].kind != request_read then
          home[k].message[i].rank := 0;
          for j: home_index_t do
            if j < i then
              if home[k].message[j].kind != request_read & home[k].message[j].line = home[k].message[i].line then
                home[k].message[i].rank := home[k].message[i].rank + 1;
              end;
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- Start

ruleset start_config: config_t do
  startstate "bridge after reset"
  begin
    config := start_config;
    if config = config_queue then
      layout := layout_joint;
    else
      layout := layout_split;
    end;
    for l: line_t do
      undefine frame[l];
      frame[l].valid := false;
      tidy_frame(l);
      leaf[l] := false;
    end;
    for k: socket_t do
      undefine home[k];
      home[k].fill := 0;
      home[k].resetting := false;
      undefine link[k];
      free_write_tracker(k);
      free_read_tracker(k);
    end;
    for s: slice_t do
      for k: socket_t do
        undefine queue[s][k];
        queue[s][k].fill := 0;
        queue[s][k].aside_full := false;
      end;
    end;
    memory := value_old;
    undefine watcher;
    watched := false;
    faults := 0;
    resets := 0;
    operations := 0;
    commands := 0;
    reset_bridge();
    for k: socket_t do
      link[k].state := link_up;
    end;
  end;
end;

-- GPU stores
-- Line 1 only takes whole-line device-scope stores. It is there to load the
-- counters, trackers and queues that line 0 shares with it.

ruleset c: context_t; l: line_t; m: store_mask_t; system: boolean; watch: boolean do
  rule "store"
    operations < operation_budget()
    & (l = 0 | (!system & m = 3))
    & (system | !poison_only())
    & (!system | full_set())
    & (!watch | (l = 0 & in_mask(m, 0) & !watched))
    & (!system | room(l, 1))
  ==>
  var
    r: request_t;
  begin
    operations := operations + 1;
    if watch then
      start_watch(c);
    end;
    alias f: frame[l] do
      if !system then
        -- device scope: allocate without a fetch
        if atomic_busy & !f.valid & l = 0 then
          cover "store allocates a line whose far atomic is outstanding" true;
        end;
        if !f.valid then
          f.valid := true;
          f.full_valid := false;
          f.pending := false;
          f.poison := false;
          f.shared := false;
          f.fresh := false;
          f.dirty[0] := false;
          f.dirty[1] := false;
        end;
        if slice[slice_of(l)].scan = scan_flush & in_pass[c] & !slice[slice_of(l)].row[l] then
          cover "store lands behind the scan pointer" true;
        end;
        uncount(l);
        if !any_dirty(l) then
          f.owner := c;
          f.shared := false;
        elsif f.owner != c then
          f.shared := true;
        end;
        for b: byte_t do
          if in_mask(m, b) then
            f.dirty[b] := true;
            if f.pending then
              f.keep[b] := true;
            end;
          end;
        end;
        if l = 0 & in_mask(m, 0) then
          f.data := current_value();
        end;
        count(l);
        leaf[l] := true;
        slice[slice_of(l)].summary[c] := true;
      else
        -- system scope: update the line if present and write through
        undefine r;
        r.kind := request_write;
        r.line := l;
        r.poison := false;
        if in_mask(m, 0) then
          r.payload := payload_of(current_value());
        else
          r.payload := payload_none;
        end;
        for d: context_t do
          r.writers[d] := d = c
            | (writer(l, d) & ((in_mask(m, 0) & f.dirty[0]) | (in_mask(m, 1) & f.dirty[1])));
          r.owed[d] := false;
        end;
        r.rank := live_writes(l);
        if any_dirty(l) & (f.shared | f.owner != c) then
          cover "write-through over another context's dirty line counted as shared" true;
          count_write(r.account, true, c, false, false);
        else
          count_write(r.account, false, c, false, false);
        end;
        if f.valid then
          uncount(l);
          for b: byte_t do
            if in_mask(m, b) then
              f.dirty[b] := false;
              if f.pending then
                f.keep[b] := true;
              end;
            end;
          end;
          if in_mask(m, 0) then
            f.data := current_value();
          end;
          if !(f.dirty[0] | f.dirty[1]) then
            f.shared := false;
            leaf[l] := false;
          end;
          count(l);
        end;
        push(r);
      end;
    end;
    tidy();
  end;
end;

-- GPU loads of line 0, device scope

ruleset c: context_t; b: byte_t do
  rule "load miss"
    full_set() & operations < operation_budget()
    & !frame[0].pending & !byte_valid(0, b) & !refuses_load(0) & room(0, 1)
  ==>
  var
    r: request_t;
  begin
    operations := operations + 1;
    alias f: frame[0] do
      if !f.valid then
        f.valid := true;
        f.shared := false;
        f.dirty[0] := false;
        f.dirty[1] := false;
      end;
      f.refetch := f.valid & f.poison;
      if f.refetch then
        cover "load fetches a poisoned line that an acquire made stale" true;
      end;
      f.poison := false;
      f.full_valid := true;
      f.age := 0;
      f.pending := true;
      f.keep := f.dirty;
      f.fetch_age := 0;
      f.fresh := true;
      f.load_check := b = 0 & must_check(c);
    end;
    undefine r;
    r.kind := request_read;
    r.line := 0;
    push(r);
    tidy();
  end;
end;

-- System-scope atomic on line 0: write back the dirty bytes and drop the
-- line in one operation, then the far atomic behind that write.

ruleset c: context_t; b: byte_t do
  rule "system atomic"
    full_set() & !poison_only() & operations < operation_budget() & !atomic_busy & !frame[0].pending & room(0, 2)
  ==>
  var
    r: request_t;
  begin
    operations := operations + 1;
    if any_dirty(0) then
      cover "system atomic writes back a dirty line" true;
      flush(0, false, true);
    end;
    if frame[0].valid then
      invalidate(0);
    end;
    undefine r;
    r.kind := request_atomic;
    r.line := 0;
    r.poison := false;
    r.rank := live_writes(0);
    if b = 0 then
      r.payload := payload_of(current_value());
      r.check := must_check(c);
    else
      r.payload := payload_none;
      r.check := false;
    end;
    push(r);
    atomic_busy := true;
    tidy();
  end;
end;

-- Eviction under capacity pressure

ruleset l: line_t do
  rule "evict"
    operations < operation_budget() & !poison_only()
    & frame[l].valid & !frame[l].pending & (!any_dirty(l) | room(l, 1))
  ==>
  begin
    operations := operations + 1;
    if any_dirty(l) then
      flush(l, false, false);
    end;
    invalidate(l);
    tidy();
  end;
end;

-- Releases

ruleset c: context_t do
  rule "release accepted"
    commands < command_budget()
  ==>
  begin
    commands := commands + 1;
    if in_pass[c] then
      cover "release accepted while its context's pass runs" true;
    end;
    queued[c] := true;
    if watched then
      if c = watcher then
        cover_queued := true;
      end;
    end;
  end;

  rule "empty release skips the scan"
    queued[c] & !in_pass[c] & skip_eligible(c) & counter[c][1] = 0 & shared_counter[1] = 0
  ==>
  begin
    if shared_counter[0] > 0 then
      cover "empty release drains a shared write" true;
    end;
    queued[c] := false;
    if watched then
      if c = watcher then
        cover_drain := cover_queued;
        cover_queued := false;
      end;
    end;
    flip_shared();
    start_drain(c);
  end;

  rule "release completes"
    drain[c] != drain_none & counter[c][1] = 0 & (drain[c] = drain_context | shared_counter[1] = 0)
  ==>
  var
    failed: boolean;
  begin
    -- The shared-line failures recorded for the context go to its first
    -- release to complete after them.
    failed := drain_status[c] | sticky[c][1] | shared_failure[c];
    shared_failure[c] := false;
    sticky[c][1] := false;
    drain[c] := drain_none;
    undefine drain_status[c];
    assert !owed_open(c) "release completed while an earlier write of its context was unacknowledged";
    -- Once the watched byte is lost, a release of its context must report a
    -- failure before or when the first release that covers the byte
    -- completes. Which release reports it follows the epochs it drained, so
    -- after any reported failure the byte is no longer checked.
    if watched then
      if c = watcher then
        if failed then
          cover "failure of the watched byte reported" true;
          retire_watch();
        elsif cover_drain & !failed then
          assert !lost "release reported ok although its context's bytes were lost";
          home_required := true;
        end;
        cover_drain := false;
      end;
    end;
  end;
end;

rule "pass starts"
  !pass_active & exists c: context_t do queued[c] & !skip_eligible(c) end
==>
begin
  for c: context_t do
    if queued[c] & !skip_eligible(c) then
      queued[c] := false;
      in_pass[c] := true;
      if watched then
        if c = watcher then
          cover_pass := cover_queued;
          cover_queued := false;
        end;
      end;
    end;
  end;
  for s: slice_t do
    slice[s].pass_vector := exists c: context_t do in_pass[c] & slice[s].summary[c] end;
    for c: context_t do
      if in_pass[c] then
        slice[s].summary[c] := false;
      end;
    end;
    if slice[s].pass_vector then
      slice[s].scan := scan_row;
    else
      slice[s].scan := scan_done;
    end;
  end;
  pass_active := true;
end;

function scan_match(l: line_t): boolean;
begin
  return any_dirty(l) & (frame[l].shared | in_pass[frame[l].owner]);
end;

ruleset s: slice_t do
  rule "scan reads the leaf and owner rows"
    slice[s].scan = scan_row
  ==>
  begin
    for l: line_t do
      slice[s].row[l] := slice_of(l) = s & leaf[l] & scan_match(l);
    end;
    slice[s].pass_vector := false;
    if exists l: line_t do slice[s].row[l] end then
      slice[s].scan := scan_flush;
    else
      slice[s].scan := scan_done;
    end;
  end;
end;

-- The flush checks the tag again, because the line may have changed since
-- the row was read.
ruleset s: slice_t; l: line_t do
  rule "scan flushes a frame"
    slice[s].scan = scan_flush & slice[s].row[l]
    & !exists j: line_t do j < l & slice[s].row[j] end
    & (!scan_match(l) | room(l, 1))
  ==>
  begin
    if !scan_match(l) then
      cover "flush finds its frame changed since the row read" true;
    end;
    slice[s].row[l] := false;
    if scan_match(l) then
      flush(l, false, false);
    end;
    if !exists j: line_t do slice[s].row[j] end then
      slice[s].scan := scan_done;
    end;
    tidy();
  end;
end;

rule "pass ends and flips the epochs"
  pass_active & forall s: slice_t do slice[s].scan = scan_done end
  & forall c: context_t do in_pass[c] -> flip_ready(c) end
  & shared_counter[1] = 0
==>
begin
  flip_shared();
  for c: context_t do
    if in_pass[c] then
      in_pass[c] := false;
      if watched then
        if c = watcher then
          cover_drain := cover_pass;
          cover_pass := false;
        end;
      end;
      start_drain(c);
    end;
  end;
  for s: slice_t do
    slice[s].scan := scan_idle;
    for l: line_t do
      slice[s].row[l] := false;
    end;
  end;
  pass_active := false;
end;

-- Acquire and scrub

ruleset c: context_t do
  rule "acquire accepted"
    full_set() & commands < command_budget() & !acquire_waiting
  ==>
  begin
    commands := commands + 1;
    acquire_waiting := true;
    acquire_context := c;
  end;
end;

rule "acquire bumps the generation"
  acquire_waiting & window_open()
==>
begin
  for l: line_t do
    frame[l].fresh := false;
    if frame[l].full_valid then
      frame[l].age := (frame[l].age + 1) % generation_count;
    end;
    if frame[l].pending then
      frame[l].fetch_age := (frame[l].fetch_age + 1) % generation_count;
    end;
  end;
  scrub_base := (scrub_base + 1) % generation_count;
  if scrub_busy then
    scrub_start := (scrub_start + 1) % generation_count;
  end;
  if home_required then
    must_see[acquire_context] := true;
  end;
  acquire_waiting := false;
  undefine acquire_context;
  tidy();
end;

rule "scrub pass starts"
  !scrub_busy & scrub_base != 0
==>
begin
  scrub_busy := true;
  scrub_line := 0;
  scrub_start := 0;
end;

rule "scrub visits a set"
  scrub_busy
==>
var
  was_open: boolean;
begin
  alias f: frame[scrub_line] do
    if f.valid & !current(scrub_line) then
      if f.pending & f.full_valid then
        cover "scrub clears a pending frame's full-valid" true;
      end;
      f.full_valid := false;
      if !any_dirty(scrub_line) & !f.pending then
        invalidate(scrub_line);
      end;
    end;
  end;
  if scrub_line = line_count - 1 then
    was_open := window_open();
    scrub_base := scrub_start;
    if acquire_waiting & !was_open & window_open() then
      cover "scrub pass opens the window for a waiting acquire" true;
    end;
    scrub_busy := false;
    undefine scrub_line;
    undefine scrub_start;
  else
    scrub_line := scrub_line + 1;
  end;
  tidy();
end;

-- Range invalidation of line 0

rule "range invalidation accepted"
  full_set() & !poison_only() & commands < command_budget() & range_state = range_idle
==>
begin
  commands := commands + 1;
  range_state := range_walk;
  range_count := 0;
  range_status := false;
end;

rule "range walk visits its line"
  range_state = range_walk & (!any_dirty(0) | frame[0].pending | room(0, 1))
==>
begin
  if frame[0].pending then
    cover "range walk meets a pending frame" true;
    range_state := range_revisit;
  else
    range_cover := watched & new_alive();
    if any_dirty(0) then
      flush(0, true, false);
    end;
    if frame[0].valid then
      invalidate(0);
    end;
    range_state := range_flip;
  end;
  tidy();
end;

rule "range walk revisits after the fill"
  range_state = range_revisit & !frame[0].pending
==>
begin
  range_state := range_walk;
end;

rule "range walk flips every epoch"
  range_state = range_flip & forall c: context_t do flip_ready(c) end & shared_counter[1] = 0
==>
begin
  if exists c: context_t do counter[c][0] > 0 end | shared_counter[0] > 0 then
    cover "range walk waits for writes of other contexts" true;
  end;
  flip_shared();
  for c: context_t do
    flip_context(c, false);
    range_wait[c] := true;
  end;
  range_wait_shared := true;
  range_state := range_drain;
end;

rule "range invalidation completes"
  range_state = range_drain & range_count = 0
  & forall c: context_t do !range_wait[c] | counter[c][1] = 0 end
  & (!range_wait_shared | shared_counter[1] = 0)
==>
begin
  -- the walk reports every write it drained, and leaves the sticky status
  -- for the next releases
  for c: context_t do
    if range_wait[c] then
      range_status := range_status | sticky[c][1];
    end;
  end;
  if range_wait_shared then
    range_status := range_status | shared_sticky[1];
  end;
  if range_status then
    cover "range walk reports a failed write it drained" true;
  end;
  if !range_status & range_cover & !lost then
    assert memory = value_new "range invalidation completed before its line reached home";
  end;
  for c: context_t do
    range_wait[c] := false;
  end;
  range_wait_shared := false;
  range_cover := false;
  range_state := range_idle;
  undefine range_count;
  undefine range_status;
end;

-- Link request layer

ruleset s: slice_t; k: socket_t do
  rule "queue head waits aside"
    queue[s][k].fill > 0 & !queue[s][k].aside_full & compare_hit(k, queue[s][k].entry[0].line)
  ==>
  begin
    if queue[s][k].entry[0].kind = request_read then
      cover "read waits aside behind a write of its line" true;
    end;
    queue[s][k].aside := queue[s][k].entry[0];
    queue[s][k].aside_full := true;
    queue_remove(s, k, 0);
  end;

  rule "queue head is sent"
    queue[s][k].fill > 0 & can_send(k, queue[s][k].entry[0])
    & !(queue[s][k].aside_full & queue[s][k].aside.line = queue[s][k].entry[0].line)
  ==>
  begin
    if queue[s][k].aside_full then
      cover "request passes a request waiting aside" true;
    end;
    send(k, queue[s][k].entry[0]);
    queue_remove(s, k, 0);
  end;

  rule "aside request is sent"
    queue[s][k].aside_full & can_send(k, queue[s][k].aside)
  ==>
  begin
    send(k, queue[s][k].aside);
    undefine queue[s][k].aside;
    queue[s][k].aside_full := false;
  end;

  -- Aging runs from entry into the link queue. An expiry counts as a fault
  -- unless the link holds a tracker whose answer will never come.
  rule "aside request expires"
    queue[s][k].aside_full & (timing_fault_allowed() | link_stuck(k))
  ==>
  var
    r: request_t;
  begin
    if link_stuck(k) then
      cover "request waiting aside expires behind a lost answer" true;
    else
      faults := faults + 1;
    end;
    r := queue[s][k].aside;
    undefine queue[s][k].aside;
    queue[s][k].aside_full := false;
    expire(r);
    tidy();
  end;
end;

ruleset s: slice_t; k: socket_t; i: queue_index_t do
  rule "queued request expires"
    i < queue[s][k].fill & (timing_fault_allowed() | link_stuck(k))
  ==>
  var
    r: request_t;
  begin
    if !link_stuck(k) then
      faults := faults + 1;
    end;
    r := queue[s][k].entry[i];
    queue_remove(s, k, i);
    expire(r);
    tidy();
  end;
end;

-- A timed-out tracker answers its requester and stays held, with its
-- same-line entry, until the late answer arrives.
ruleset k: socket_t do
  rule "write tracker times out"
    link[k].write_tracker.busy & !link[k].write_tracker.timed_out
    & (timing_fault_allowed() | link[k].write_tracker.lost)
  ==>
  begin
    alias t: link[k].write_tracker do
      if !t.lost then
        faults := faults + 1;
      end;
      t.timed_out := true;
      if t.kind = request_write then
        settle(t.account, true);
        undefine t.account;
        undefine t.writers;
        undefine t.owed;
      else
        atomic_busy := false;
        undefine t.check;
        note_loss();
      end;
    end;
  end;

  rule "read tracker times out"
    link[k].read_tracker.busy & !link[k].read_tracker.timed_out
    & (timing_fault_allowed() | link[k].read_tracker.lost)
  ==>
  begin
    if !link[k].read_tracker.lost then
      faults := faults + 1;
    end;
    link[k].read_tracker.timed_out := true;
    fill(link[k].read_tracker.line, false, value_old, false);
  end;

  rule "link-reset message sent"
    link[k].state = link_reset_send
  ==>
  begin
    home[k].resetting := true;
    link[k].state := link_reset_wait;
  end;
end;

-- Home agents
-- A socket answers its requests in any order, and the answer reaches the
-- bridge in the same step. A write may be refused with or without being
-- applied, a read may return poison, and any answer may be lost. A write
-- that carries poison is applied to a poisoned line and answered with
-- POISON, which the model treats as not applied.

ruleset k: socket_t; i: home_index_t; reply: reply_t do
  rule "home answers a request"
    i < home[k].fill
    & reply_allowed(reply)
    & !(reply = reply_poison & home[k].message[i].kind != request_read)
    & !(reply = reply_error_applied & home[k].message[i].kind != request_write)
  ==>
  var
    m: home_message_t;
    ok: boolean;
    poisoned: boolean;
    value: value_t;
  begin
    m := home[k].message[i];
    home_remove(k, i);
    if reply != reply_good then
      faults := faults + 1;
    end;
    ok := reply != reply_error & reply != reply_error_applied;
    poisoned := reply = reply_poison;
    value := value_old;
    if m.kind = request_read then
      if m.line = 0 then
        value := memory;
      end;
    else
      assert m.rank = 0 "same-line writes reach the home out of order";
      retire_rank(m.line, 0);
      if m.poison & ok then
        cover "poisoned line written back" true;
        poisoned := true;
      end;
      if m.kind = request_atomic then
        value := memory;
      end;
      if m.payload != payload_none & reply != reply_error & !poisoned then
        if m.payload = payload_new then
          memory := value_new;
        else
          memory := value_old;
        end;
      end;
    end;
    if reply = reply_lost then
      if !m.stale then
        if m.kind = request_read then
          link[k].read_tracker.lost := true;
        else
          link[k].write_tracker.lost := true;
        end;
      end;
    else
      receive(k, m, ok, value, poisoned);
    end;
    if m.kind != request_read & (!ok | poisoned) then
      note_loss();
    end;
    tidy();
  end;
end;

ruleset k: socket_t; i: home_index_t do
  rule "home discards a request older than the link reset"
    home[k].resetting & i < home[k].fill
  ==>
  var
    m: home_message_t;
  begin
    m := home[k].message[i];
    home_remove(k, i);
    if m.kind != request_read then
      retire_rank(m.line, m.rank);
    end;
  end;
end;

ruleset k: socket_t do
  rule "home acknowledges the link reset"
    home[k].resetting & home[k].fill = 0
  ==>
  begin
    assert link[k].state = link_reset_wait "reset acknowledgement before the link-reset message";
    home[k].resetting := false;
    link[k].state := link_up;
  end;
end;

-- Reset in mid-traffic

rule "bridge reset"
  resets < reset_budget()
==>
begin
  if exists k: socket_t do home[k].fill > 0 end then
    cover "reset with requests at a socket" true;
  end;
  resets := resets + 1;
  reset_bridge();
end;

-- With every budget spent and every request drained, nothing is left to do.
-- A state other than this one with no rule enabled is a deadlock.
rule "drained"
  !pass_active & !acquire_waiting & range_state = range_idle & !atomic_busy & !scrub_busy
  & forall c: context_t do !queued[c] & drain[c] = drain_none end
  & forall s: slice_t do forall k: socket_t do queue[s][k].fill = 0 & !queue[s][k].aside_full end end
  & forall k: socket_t do home[k].fill = 0 & link[k].state = link_up end
  & forall l: line_t do !frame[l].pending end
==>
begin
end;

-- Invariants

function shared_tags(s: slice_t): 0 .. line_count;
var
  n: 0 .. line_count;
begin
  n := 0;
  for l: line_t do
    if slice_of(l) = s & any_dirty(l) & frame[l].shared then
      n := n + 1;
    end;
  end;
  return n;
end;

function owned_tags(s: slice_t; c: context_t): 0 .. line_count;
var
  n: 0 .. line_count;
begin
  n := 0;
  for l: line_t do
    if slice_of(l) = s & any_dirty(l) & !frame[l].shared & frame[l].owner = c then
      n := n + 1;
    end;
  end;
  return n;
end;

-- A load hit could come at any time, so its check is an invariant: every
-- context that must see the watched store finds it in a valid byte.
invariant "a load hit returns the watched store to every context that must see it"
  forall c: context_t do
    (byte_valid(0, 0) & !frame[0].poison & must_check(c)) -> frame[0].data = value_new
  end;

-- CPU agent: having seen the completion of a release that covers the
-- watched store, it reads the home image.
invariant "home image holds every byte its context dirtied before a completed release"
  home_required -> memory = value_new;

invariant "dirty bytes are in the leaf bitmap and in their writers' summaries"
  forall l: line_t do
    any_dirty(l) -> (leaf[l] & forall c: context_t do writer(l, c) -> covered(l, c) end)
  end;

-- A load could be refused at any time, so its check is an invariant too. The
-- fresh bit says the line was fetched after the last acquire.
invariant "a load is refused only on a dirty line or one poisoned since the last acquire"
  refuses_load(0) -> (any_dirty(0) | frame[0].fresh);

cover "a load of a poisoned line is refused"
  refuses_load(0);

invariant "no clean line survives an acquire"
  forall l: line_t do
    (frame[l].valid & current(l)) -> frame[l].fresh
  end;

invariant "dirty-frame counts match the tags"
  forall s: slice_t do
    slice[s].shared_count = shared_tags(s)
    & forall c: context_t do slice[s].dirty_count[c] = owned_tags(s, c) end
  end;
