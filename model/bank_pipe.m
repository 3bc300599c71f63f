-- SIZES
const
  LINES: 2;         -- lines 0 and 1 share set 0, and set 1 stays empty
  TRACKERS: 3;
  WAIT_ENTRIES: 2;
  PORT_OPS: 3;
  STAGES: 7;        -- five tag stages, then data read and data correct
  WAKE_LAG: false;  -- offer parked entries a cycle after their condition holds
  HOST_LINE: 0;     -- host-bias line, filled from the host
  SELF_LINE: 1;     -- device-bias line, filled from HBM and reached by the host memory port
  SELF_PASS: true;  -- a self-snoop passes parked requests that wait for a bank resource

-- TYPES
type
  line_t: 0..LINES - 1;
  set_t: 0..1;
  tracker_t: scalarset(TRACKERS);
  wait_t: 0..WAIT_ENTRIES - 1;
  wait_count_t: 0..WAIT_ENTRIES;
  use_count_t: 0..2 * WAIT_ENTRIES;
  seq_t: 0..PORT_OPS - 1;
  seq_count_t: 0..PORT_OPS;
  stage_t: 1..STAGES;
  value_t: 0..1;
  row_state_t: enum { INVALID, CLEAN, DIRTY };
  class_t: enum { C_NONE, C_PORT, C_RELEASE, C_INSTALL, C_WRITE_PASS, C_SNOOP, C_FIXUP, C_SELF };

  operation_t: record
    class: class_t;
    line: line_t;
    write: boolean;
    seq: seq_t;            -- port operations
    tracker: tracker_t;    -- install and write passes
    entry: boolean;        -- holds a reserved or released wait entry
    hit: boolean;          -- tag lookup
    blocked: boolean;      -- tracker or victim lookup
    queued: boolean;       -- older wait entries of the line
    data_error: boolean;   -- uncorrectable data error seen at data read
    clean: boolean;        -- read hit on a clean line
    value: value_t;        -- read hit data
  end;

  wait_state_t: enum { W_FREE, W_PARKED, W_RELEASED, W_IN_FLIGHT };

  wait_entry_t: record
    state: wait_state_t;
    line: line_t;
    write: boolean;
    seq: seq_t;
    awake: boolean;        -- wake condition as sampled at the start of the cycle
    bank_wait: boolean;    -- parked for a bank resource that no operation of the line holds
  end;

  insert_kind_t: enum { I_NONE, I_NEW, I_HELD };

  park_register_t: record
    kind: insert_kind_t;
    line: line_t;
    write: boolean;
    seq: seq_t;
    bank_wait: boolean;
  end;

  -- one host memory access of the device-bias line, as its self-snoop in the bank
  self_state_t: enum { S_NONE, S_ASKED, S_PIPE, S_PARKED, S_LOCK, S_DONE };

  tracker_kind_t: enum { T_FILL, T_LOCK };
  tracker_phase_t: enum { T_EXTERNAL, T_READY, T_PASS, T_DONE };

  tracker_entry_t: record
    busy: boolean;
    kind: tracker_kind_t;
    phase: tracker_phase_t;
    line: line_t;
    write: boolean;
    seq: seq_t;
  end;

  row_t: record
    state: row_state_t;
    line: line_t;
    value: value_t;
  end;

-- STATE
var
  stage: array [stage_t] of operation_t;
  wait: array [wait_t] of wait_entry_t;   -- in arrival order
  reserved: wait_count_t;                  -- reserved at stage 1, not yet in the queue
  park_reg: park_register_t;               -- park of stage 5, written into the buffer a cycle later
  inserting: park_register_t;              -- the park register of the cycle before, written now
  tracker: array [tracker_t] of tracker_entry_t;
  row: array [set_t] of row_t;
  memory: array [line_t] of value_t;
  latest: array [line_t] of value_t;
  victim_busy: boolean;
  victim_line: line_t;
  victim_value: value_t;
  fixup_pending: boolean;
  fixup_line: line_t;

  port_valid: boolean;                     -- head of the port input queue
  port_line: line_t;
  port_write: boolean;
  issued: seq_count_t;
  op_line: array [seq_t] of line_t;
  op_write: array [seq_t] of boolean;
  op_done: array [seq_t] of boolean;

  snoop_left: boolean;
  snoop_pending: boolean;
  snoop_line: line_t;
  error_left: boolean;
  error_armed: boolean;
  self_state: self_state_t;
  self_write: boolean;
  self_bound: seq_count_t;                 -- port operations from this sequence number on are younger
  self_passed: boolean;                    -- performed ahead of an older parked request
  self_offered: boolean;                   -- offered from the park, ahead of the older entries
  tag_write: boolean;                      -- stage 5 writes the tag row this cycle

-- HELPERS
function set_of(line: line_t): set_t;
begin
  if line = 2 then
    return 1;
  else
    return 0;
  end;
end;

function other_value(value: value_t): value_t;
begin
  return 1 - value;
end;

function idle(op: operation_t): boolean;
begin
  return op.class = C_NONE;
end;

function wait_used(): use_count_t;
var count: use_count_t;
begin
  count := reserved;
  for w: wait_t do
    if wait[w].state != W_FREE then
      count := count + 1;
    end;
  end;
  return count;
end;

function line_tracked(line: line_t): boolean;
begin
  return (exists t: tracker_t do
    tracker[t].busy & tracker[t].line = line & tracker[t].phase != T_DONE end) |
    (self_state = S_LOCK & line = SELF_LINE);
end;

function self_outstanding(): boolean;
begin
  return self_state = S_ASKED | self_state = S_PIPE | self_state = S_PARKED | self_state = S_LOCK;
end;

function line_blocked(line: line_t): boolean;
begin
  return line_tracked(line) | (victim_busy & victim_line = line);
end;

-- An older entry of the line that this operation must queue behind.
-- An entry still in the park register is the newest of its line, and the
-- stage-3 lookup sees it through the bypass.
function line_queued(op: operation_t): boolean;
var seen_self: boolean;
var result: boolean;
begin
  result := false;
  seen_self := false;
  for w: wait_t do
    if wait[w].state != W_FREE & !seen_self then
      if op.entry & (op.class = C_RELEASE) & wait[w].seq = op.seq & wait[w].line = op.line then
        seen_self := true;
      elsif wait[w].line = op.line & (op.write | wait[w].state != W_IN_FLIGHT) then
        result := true;
      end;
    end;
  end;
  if !seen_self then
    if inserting.kind = I_NEW & inserting.line = op.line then
      result := true;
    end;
    if park_reg.kind = I_NEW & park_reg.line = op.line then
      result := true;
    end;
  end;
  if (op.class = C_PORT | op.class = C_RELEASE) & op.line = SELF_LINE & op.seq >= self_bound &
     (self_state = S_PIPE | self_state = S_PARKED) then
    result := true;
  end;
  return result;
end;

function find_entry(seq: seq_t): wait_t;
var found: wait_t;
begin
  found := 0;
  for w: wait_t do
    if wait[w].state != W_FREE & wait[w].seq = seq then
      found := w;
    end;
  end;
  return found;
end;

procedure append_entry(state: wait_state_t; line: line_t; write: boolean; seq: seq_t);
var placed: boolean;
begin
  placed := false;
  for w: wait_t do
    if !placed & wait[w].state = W_FREE then
      wait[w].state := state;
      wait[w].line := line;
      wait[w].write := write;
      wait[w].seq := seq;
      wait[w].awake := false;
      wait[w].bank_wait := false;
      placed := true;
    end;
  end;
  assert placed "wait buffer overflow";
end;

procedure remove_entry(w: wait_t);
begin
  for v: wait_t do
    if v >= w & v < WAIT_ENTRIES - 1 then
      wait[v] := wait[v + 1];
    end;
  end;
  undefine wait[WAIT_ENTRIES - 1];
  wait[WAIT_ENTRIES - 1].state := W_FREE;
end;

-- Park an operation into the park register. A released operation keeps its
-- entry, which stays in flight until the insert writes its new record.
procedure park(op: operation_t; bank_wait: boolean);
begin
  assert park_reg.kind = I_NONE "two parks in one cycle";
  if op.class = C_RELEASE then
    park_reg.kind := I_HELD;
  else
    assert reserved > 0 "parking without a reserved entry";
    park_reg.kind := I_NEW;
  end;
  park_reg.line := op.line;
  park_reg.write := op.write;
  park_reg.seq := op.seq;
  park_reg.bank_wait := bank_wait;
end;

-- The insert cycle: the reservation is given back as the entry becomes valid.
procedure insert_parked();
begin
  switch inserting.kind
  case I_NEW:
    reserved := reserved - 1;
    append_entry(W_PARKED, inserting.line, inserting.write, inserting.seq);
    wait[find_entry(inserting.seq)].bank_wait := inserting.bank_wait;
  case I_HELD:
    assert wait[find_entry(inserting.seq)].state = W_RELEASED "held entry not in flight";
    wait[find_entry(inserting.seq)].state := W_PARKED;
    wait[find_entry(inserting.seq)].awake := false;
    wait[find_entry(inserting.seq)].bank_wait := inserting.bank_wait;
  else
  end;
  undefine inserting;
  inserting.kind := I_NONE;
end;

procedure give_back(op: operation_t);
begin
  if op.class = C_RELEASE then
    remove_entry(find_entry(op.seq));
  else
    reserved := reserved - 1;
  end;
end;

-- Same-line order: a write never passes, or is passed by, an older operation of its line.
procedure complete(seq: seq_t);
begin
  for s: seq_t do
    if s < seq & !op_done[s] & op_line[s] = op_line[seq] then
      assert !(op_write[s] | op_write[seq]) "same-line order broken";
    end;
  end;
  op_done[seq] := true;
end;

procedure lookup_tag(var op: operation_t);
begin
  op.hit := row[set_of(op.line)].state != INVALID & row[set_of(op.line)].line = op.line;
end;

procedure lookup_tables(var op: operation_t);
begin
  op.blocked := line_blocked(op.line);
  op.queued := line_queued(op);
end;

function way_reserved(s: set_t): boolean;
begin
  return exists t: tracker_t do
    tracker[t].busy & tracker[t].phase != T_DONE & set_of(tracker[t].line) = s end;
end;

function free_tracker_exists(): boolean;
begin
  return exists t: tracker_t do !tracker[t].busy end;
end;

procedure allocate(kind: tracker_kind_t; op: operation_t);
var done: boolean;
begin
  done := false;
  for t: tracker_t do
    if !done & !tracker[t].busy then
      tracker[t].busy := true;
      tracker[t].kind := kind;
      tracker[t].line := op.line;
      tracker[t].write := op.write;
      tracker[t].seq := op.seq;
      if kind = T_FILL then
        tracker[t].phase := T_EXTERNAL;
      else
        tracker[t].phase := T_READY;  -- write data is pulled from the port in one step
      end;
      done := true;
    end;
  end;
end;

-- With WAKE_LAG the condition is sampled before this cycle's actions, as the
-- wait buffer's awake flops do, so an entry is offered a cycle after its
-- condition holds. Without it the arbiter sees the condition of the same cycle.
procedure sample_wake();
begin
  for w: wait_t do
    if wait[w].state = W_PARKED then
      wait[w].awake := !line_blocked(wait[w].line);
    end;
  end;
end;

procedure clear_op(var op: operation_t);
begin
  undefine op;
  op.class := C_NONE;
end;

-- SELF-SNOOP ORDER
-- The oldest request of the line that is older than the self-snoop, in the
-- buffer or in the park register, decides. A released entry whose park record
-- is in the register counts as parked with that record's reason.
function record_of(seq: seq_t; var bank_wait: boolean): boolean;
begin
  if inserting.kind = I_HELD & inserting.seq = seq then
    bank_wait := inserting.bank_wait;
    return true;
  elsif park_reg.kind = I_HELD & park_reg.seq = seq then
    bank_wait := park_reg.bank_wait;
    return true;
  end;
  return false;
end;

-- Returns true when no older request of the line is left, or when the oldest
-- is parked for a bank resource and none of them is in flight.
function self_may_go(): boolean;
var found: boolean;
var go: boolean;
var bank_wait: boolean;
begin
  found := false;
  go := true;
  bank_wait := false;
  for w: wait_t do
    if wait[w].state != W_FREE & wait[w].line = SELF_LINE & wait[w].seq < self_bound then
      if wait[w].state = W_PARKED then
        if !found then
          go := wait[w].bank_wait & SELF_PASS;
        end;
      elsif wait[w].state = W_RELEASED & record_of(wait[w].seq, bank_wait) then
        if !found then
          go := bank_wait & SELF_PASS;
        end;
      else
        go := false;
      end;
      found := true;
    end;
  end;
  if !found then
    if inserting.kind = I_NEW & inserting.line = SELF_LINE & inserting.seq < self_bound then
      go := inserting.bank_wait & SELF_PASS;
      found := true;
    elsif park_reg.kind = I_NEW & park_reg.line = SELF_LINE & park_reg.seq < self_bound then
      go := park_reg.bank_wait & SELF_PASS;
      found := true;
    end;
  end;
  return go;
end;

function self_has_older(): boolean;
begin
  return (exists w: wait_t do
      wait[w].state != W_FREE & wait[w].line = SELF_LINE & wait[w].seq < self_bound end) |
    (inserting.kind = I_NEW & inserting.line = SELF_LINE & inserting.seq < self_bound) |
    (park_reg.kind = I_NEW & park_reg.line = SELF_LINE & park_reg.seq < self_bound);
end;

-- Performs the self-snoop. A write locks the line until the host's write
-- reaches HBM, and a read takes the line as the bank or HBM holds it.
procedure self_perform(s: set_t);
begin
  if row[s].state != INVALID & row[s].line = SELF_LINE then
    assert row[s].value = latest[SELF_LINE] "stale host read";
    if row[s].state = DIRTY then
      memory[SELF_LINE] := row[s].value;
    end;
    if self_write then
      undefine row[s];
      row[s].state := INVALID;
      tag_write := true;
    elsif row[s].state = DIRTY then
      row[s].state := CLEAN;
      tag_write := true;
    end;
  else
    assert memory[SELF_LINE] = latest[SELF_LINE] "stale host read";
  end;
  if self_write then
    self_state := S_LOCK;
  else
    self_state := S_DONE;
  end;
  self_offered := false;
end;

-- STAGE 5
-- Returns true when the action changes what a younger lookup sees.
function stage_five(var op: operation_t): boolean;
var x: line_t;
var s: set_t;
var changed: boolean;
begin
  x := op.line;
  s := set_of(x);
  changed := false;

  switch op.class
  case C_PORT, C_RELEASE:
    if op.blocked | op.queued then
      park(op, false);
      clear_op(op);
      changed := true;
    elsif op.hit & !op.write then
      -- the read goes to the data array and keeps its entry as a queued entry of the line
      op.clean := row[s].state = CLEAN;
      op.value := row[s].value;
      if op.class = C_RELEASE then
        wait[find_entry(op.seq)].state := W_IN_FLIGHT;
      else
        reserved := reserved - 1;
        append_entry(W_IN_FLIGHT, op.line, op.write, op.seq);
      end;
      changed := true;
    elsif !free_tracker_exists() |
          (!op.hit & (way_reserved(s) | (row[s].state = DIRTY & victim_busy))) then
      park(op, true);
      clear_op(op);
      changed := true;
    else
      if !op.hit & row[s].state != INVALID then
        if row[s].state = DIRTY then
          victim_busy := true;
          victim_line := row[s].line;
          victim_value := row[s].value;
        end;
        undefine row[s];
        row[s].state := INVALID;
        tag_write := true;
      end;
      if op.hit then
        allocate(T_LOCK, op);
      else
        allocate(T_FILL, op);
      end;
      give_back(op);
      clear_op(op);
      changed := true;
    end;

  case C_INSTALL:
    tag_write := true;
    row[s].state := CLEAN;
    row[s].line := x;
    row[s].value := memory[x];
    tracker[op.tracker].phase := T_DONE;
    assert row[s].value = latest[x] "stale fill";
    if tracker[op.tracker].write then
      row[s].value := other_value(latest[x]);
      row[s].state := DIRTY;
      latest[x] := row[s].value;
    end;
    complete(tracker[op.tracker].seq);
    changed := true;

  case C_WRITE_PASS:
    tag_write := true;
    assert row[s].state != INVALID & row[s].line = x "write pass without its line";
    row[s].value := other_value(latest[x]);
    row[s].state := DIRTY;
    latest[x] := row[s].value;
    tracker[op.tracker].phase := T_DONE;
    complete(tracker[op.tracker].seq);
    changed := true;

  case C_SNOOP:
    if op.blocked then
      snoop_pending := true;
      snoop_line := x;
    elsif op.hit then
      assert row[s].value = latest[x] "stale snoop data";
      if row[s].state = DIRTY then
        memory[x] := row[s].value;
      end;
      undefine row[s];
      row[s].state := INVALID;
      tag_write := true;
      changed := true;
    end;
    clear_op(op);

  case C_SELF:
    if line_blocked(x) | (!self_offered & !self_may_go()) then
      self_state := S_PARKED;
      self_offered := false;
    else
      if self_has_older() then
        self_passed := true;
      end;
      self_perform(s);
    end;
    clear_op(op);
    changed := true;

  case C_FIXUP:
    if row[s].state = CLEAN & row[s].line = x then
      undefine row[s];
      row[s].state := INVALID;
      tag_write := true;
      changed := true;
    end;
    clear_op(op);
  end;
  return changed;
end;

-- DATA CORRECT STAGE
procedure stage_seven(op: operation_t);
var w: wait_t;
begin
  switch op.class
  case C_PORT, C_RELEASE:
    w := find_entry(op.seq);
    assert wait[w].state = W_IN_FLIGHT "read left the data array without its entry";
    if op.data_error & op.clean then
      wait[w].state := W_PARKED;
      wait[w].awake := false;
      fixup_pending := true;
      fixup_line := op.line;
    else
      if !op.data_error then
        assert op.value = latest[op.line] "stale read";
      end;
      remove_entry(w);
      complete(op.seq);
    end;
  case C_INSTALL, C_WRITE_PASS:
    undefine tracker[op.tracker];
    tracker[op.tracker].busy := false;
  else
  end;
end;

-- ARBITER
-- Snoops, then tracker passes and fix-ups, then wait-buffer releases, then the port.
procedure arbitrate(var op: operation_t);
var picked: boolean;
begin
  picked := false;
  clear_op(op);
  op.write := false;

  if snoop_pending then
    op.class := C_SNOOP;
    op.line := snoop_line;
    op.entry := false;
    snoop_pending := false;
    picked := true;
  end;

  if !picked & fixup_pending then
    op.class := C_FIXUP;
    op.line := fixup_line;
    op.entry := false;
    fixup_pending := false;
    picked := true;
  end;

  for t: tracker_t do
    if !picked & tracker[t].busy & tracker[t].phase = T_READY then
      if tracker[t].kind = T_FILL then
        op.class := C_INSTALL;
      else
        op.class := C_WRITE_PASS;
      end;
      op.line := tracker[t].line;
      op.tracker := t;
      op.entry := false;
      tracker[t].phase := T_PASS;
      picked := true;
    end;
  end;

  -- a parked self-snoop goes ahead of the entries of its line
  if !picked & self_state = S_PARKED & !line_blocked(SELF_LINE) & self_may_go() then
    op.class := C_SELF;
    op.line := SELF_LINE;
    op.write := self_write;
    op.entry := false;
    self_state := S_PIPE;
    self_offered := true;
    picked := true;
  end;

  -- Oldest parked entry of a line whose blocking has cleared. Entries that an
  -- offered self-snoop passes stay behind it.
  for w: wait_t do
    if !picked & wait[w].state = W_PARKED & wait[w].awake &
       !(self_offered & wait[w].line = SELF_LINE & wait[w].seq < self_bound) &
       !(exists v: wait_t do v < w & wait[v].state != W_FREE & wait[v].line = wait[w].line end) then
      op.class := C_RELEASE;
      op.line := wait[w].line;
      op.write := wait[w].write;
      op.seq := wait[w].seq;
      op.entry := true;
      wait[w].state := W_RELEASED;
      picked := true;
    end;
  end;

  if !picked & self_state = S_ASKED then
    op.class := C_SELF;
    op.line := SELF_LINE;
    op.write := self_write;
    op.entry := false;
    self_state := S_PIPE;
    if port_valid then
      self_bound := issued - 1;
    else
      self_bound := issued;
    end;
    picked := true;
  end;

  if !picked & port_valid & wait_used() < WAIT_ENTRIES then
    op.class := C_PORT;
    op.line := port_line;
    op.write := port_write;
    op.seq := issued - 1;
    op.entry := true;
    reserved := reserved + 1;
    port_valid := false;
    picked := true;
  end;
end;

-- START
startstate
begin
  for i: stage_t do
    clear_op(stage[i]);
  end;
  undefine wait;
  for w: wait_t do
    wait[w].state := W_FREE;
  end;
  reserved := 0;
  undefine park_reg;
  park_reg.kind := I_NONE;
  undefine inserting;
  inserting.kind := I_NONE;
  tag_write := false;
  undefine tracker;
  for t: tracker_t do
    tracker[t].busy := false;
  end;
  undefine row;
  for s: set_t do
    row[s].state := INVALID;
  end;
  for x: line_t do
    memory[x] := 0;
    latest[x] := 0;
  end;
  victim_busy := false;
  undefine victim_line;
  undefine victim_value;
  fixup_pending := false;
  undefine fixup_line;
  port_valid := false;
  undefine port_line;
  undefine port_write;
  issued := 0;
  undefine op_line;
  undefine op_write;
  for s: seq_t do
    op_done[s] := false;
  end;
  snoop_left := true;
  snoop_pending := false;
  undefine snoop_line;
  error_left := true;
  error_armed := false;
  self_state := S_NONE;
  undefine self_write;
  self_bound := 0;
  self_passed := false;
  self_offered := false;
end;

-- ENVIRONMENT
ruleset x: line_t; write: boolean do
  rule "port request"
    !port_valid & issued < PORT_OPS
  ==>
  begin
    port_valid := true;
    port_line := x;
    port_write := write;
    op_line[issued] := x;
    op_write[issued] := write;
    issued := issued + 1;
  end;
end;

-- Line 0 shares its set with line 1, so one snoop line covers the same-set cases.
rule "host snoop"
  snoop_left & self_state = S_NONE
==>
begin
  snoop_left := false;
  snoop_pending := true;
  snoop_line := 0;
end;

rule "arm a data error"
  error_left & self_state = S_NONE & (stage[5].class = C_PORT | stage[5].class = C_RELEASE)
==>
begin
  error_left := false;
  error_armed := true;
end;

-- A run takes either the host memory access or the snoop and the data
-- error, which keeps the state count within the run time.
ruleset write: boolean do
  rule "host memory access"
    self_state = S_NONE & snoop_left & error_left
  ==>
  begin
    self_state := S_ASKED;
    self_write := write;
  end;
end;

rule "host write reaches HBM"
  self_state = S_LOCK
==>
begin
  memory[SELF_LINE] := other_value(latest[SELF_LINE]);
  latest[SELF_LINE] := memory[SELF_LINE];
  self_state := S_DONE;
end;

-- The host may hold the answer of a host-bias fill while its own host memory
-- access is open.
ruleset t: tracker_t do
  rule "fill data arrives"
    tracker[t].busy & tracker[t].phase = T_EXTERNAL &
    !(tracker[t].line = HOST_LINE & self_outstanding())
  ==>
  begin
    tracker[t].phase := T_READY;
  end;
end;

rule "victim write-back done"
  victim_busy
==>
begin
  memory[victim_line] := victim_value;
  victim_busy := false;
  undefine victim_line;
  undefine victim_value;
end;

-- CLOCK
rule "clock"
  exists i: stage_t do !idle(stage[i]) end | snoop_pending | fixup_pending | port_valid |
  (exists t: tracker_t do tracker[t].busy & tracker[t].phase = T_READY end) |
  (exists w: wait_t do wait[w].state = W_PARKED end) | park_reg.kind != I_NONE |
  self_state = S_ASKED | self_state = S_PARKED
==>
var changed: boolean;
var five_set: set_t;
var moved: boolean;
begin
  if WAKE_LAG then
    sample_wake();
  end;

  -- The park of the cycle before is written into the buffer in this cycle
  inserting := park_reg;
  undefine park_reg;
  park_reg.kind := I_NONE;
  tag_write := false;

  -- data correct, then data read
  if !idle(stage[7]) then
    stage_seven(stage[7]);
  end;
  clear_op(stage[7]);
  stage[7] := stage[6];
  clear_op(stage[6]);

  -- way select
  changed := false;
  if !idle(stage[5]) then
    five_set := set_of(stage[5].line);
    changed := stage_five(stage[5]);
    if !idle(stage[5]) then
      stage[6] := stage[5];
      if error_armed & stage[6].class != C_INSTALL & stage[6].class != C_WRITE_PASS then
        stage[6].data_error := true;
        error_armed := false;
      else
        stage[6].data_error := false;
      end;
    end;
  end;

  -- Younger same-set operations see the stage-5 result through the bypass into stages 3 and 4.
  if changed then
    for i: stage_t do
      if i >= 2 & i <= 4 & !idle(stage[i]) then
        if set_of(stage[i].line) = five_set then
          lookup_tag(stage[i]);
          if i >= 3 then
            lookup_tables(stage[i]);
          end;
        end;
      end;
    end;
  end;

  insert_parked();
  if !WAKE_LAG then
    sample_wake();
  end;

  -- advance stages 1 to 4; a tag write takes the RAM, so stage 1 holds and the arbiter waits
  stage[5] := stage[4];
  stage[4] := stage[3];
  stage[3] := stage[2];
  if !idle(stage[3]) then
    lookup_tables(stage[3]);
  end;
  if tag_write then
    clear_op(stage[2]);
  else
    stage[2] := stage[1];
    if !idle(stage[2]) then
      lookup_tag(stage[2]);
    end;
    arbitrate(stage[1]);
  end;
  tag_write := false;
end;

-- INVARIANTS
invariant "one tracker per line"
  forall t: tracker_t do forall u: tracker_t do
    (t != u & tracker[t].busy & tracker[u].busy & tracker[t].phase != T_DONE & tracker[u].phase != T_DONE)
      -> tracker[t].line != tracker[u].line
  end end;

invariant "a filling line is not in the tag array"
  forall t: tracker_t do
    (tracker[t].busy & tracker[t].kind = T_FILL & tracker[t].phase != T_DONE) ->
      !(row[set_of(tracker[t].line)].state != INVALID & row[set_of(tracker[t].line)].line = tracker[t].line)
  end;

invariant "a locked line stays in the tag array"
  forall t: tracker_t do
    (tracker[t].busy & tracker[t].kind = T_LOCK & tracker[t].phase != T_DONE) ->
      (row[set_of(tracker[t].line)].state != INVALID & row[set_of(tracker[t].line)].line = tracker[t].line)
  end;

invariant "cached lines are current"
  forall s: set_t do
    row[s].state != INVALID -> row[s].value = latest[row[s].line]
  end;

invariant "memory is current when the line is clean and not in flight"
  forall x: line_t do
    (!(row[set_of(x)].state = DIRTY & row[set_of(x)].line = x) & !(victim_busy & victim_line = x))
      -> memory[x] = latest[x]
  end;

invariant "wait buffer within its size"
  wait_used() <= WAIT_ENTRIES;

-- PROGRESS
liveness "every operation, tracker, wait entry and self-snoop retires"
  (forall s: seq_t do s < issued -> op_done[s] end) &
  (forall t: tracker_t do !tracker[t].busy end) &
  (forall w: wait_t do wait[w].state = W_FREE end) & park_reg.kind = I_NONE &
  !self_outstanding();

-- REACHED
cover "operation parked behind a tracker" exists w: wait_t do wait[w].state = W_PARKED end;
cover "wait buffer full" wait_used() = WAIT_ENTRIES;
cover "wait buffer full with an entry in the park register"
  wait_used() = WAIT_ENTRIES & park_reg.kind = I_NEW;
cover "a park followed by its line one stage behind"
  park_reg.kind = I_NEW & !idle(stage[3]) & stage[3].line = park_reg.line & stage[3].queued;
cover "a released operation parks again" park_reg.kind = I_HELD;
cover "read replayed after a data error" fixup_pending;
cover "snoop parked on a lock" snoop_pending & !snoop_left & line_tracked(snoop_line);
cover "dirty victim in flight" victim_busy;
cover "same-set operations in stages 2 to 5" exists i: stage_t do exists j: stage_t do
  i >= 2 & i < j & j <= 5 & !idle(stage[i]) & !idle(stage[j]) &
  set_of(stage[i].line) = set_of(stage[j].line) end end;
cover "self-snoop parked" self_state = S_PARKED;
cover "self-snoop ahead of an older parked request" self_passed;
cover "host fill held for a host memory access"
  self_outstanding() & exists t: tracker_t do
    tracker[t].busy & tracker[t].phase = T_EXTERNAL & tracker[t].line = HOST_LINE end;
