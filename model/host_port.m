-- SIZES
const
  TRACKERS: 1;
  HOST_LINE: 0;
  DEVICE_LINE: 1;
  PARK_ENTRIES: 2;  -- device requests parked on the device line

-- TYPES
type
  line_t: 0..1;
  tracker_t: scalarset(TRACKERS);
  park_count_t: 0..PARK_ENTRIES;
  park_index_t: 0..PARK_ENTRIES - 1;
  park_op_t: enum { PARK_READ, PARK_WRITE_FULL, PARK_WRITE_PARTIAL };
  source_t: enum { SRC_TRACKER, SRC_VICTIM, SRC_FLIP };
  value_t: enum { D0, D1, DBAD };  -- DBAD is data damaged on a channel
  mesi_t: enum { I, S, E, M };
  bias_t: enum { HOST_BIAS, DEVICE_BIAS };
  directory_t: enum { DIR_I, DIR_S, DIR_E };

  data_t: record
    value: value_t;
    poison: boolean;
  end;

  -- host coherence port messages, names as in the type package
  req_op_t: enum { RD_SHARED, RD_OWN, RD_CURR, RD_OWN_NO_DATA, CLEAN_EVICT, DIRTY_EVICT };
  rsp_op_t: enum { GO_I, GO_S, GO_E, GO_M, WRITE_PULL, WRITE_PULL_DROP };
  snoop_op_t: enum { SNP_DATA, SNP_INV, SNP_CUR };
  snoop_rsp_t: enum { RSP_I_HIT_I, RSP_I_HIT_SE, RSP_S_HIT_SE, RSP_I_FWD_M, RSP_S_FWD_M, RSP_V_HIT_V, RSP_V_FWD_V };

  request_slot_t: record
    valid: boolean;
    op: req_op_t;
    line: line_t;
  end;

  response_slot_t: record
    valid: boolean;
    op: rsp_op_t;
    line: line_t;
  end;

  data_slot_t: record
    valid: boolean;
    line: line_t;
    data: data_t;
  end;

  snoop_slot_t: record
    valid: boolean;
    op: snoop_op_t;
  end;

  snoop_rsp_slot_t: record
    valid: boolean;
    op: snoop_rsp_t;
  end;

  -- host memory port, one read and one write in flight
  hm_read_cpl_t: record
    valid: boolean;
    keep: boolean;
    data: data_t;
  end;

  hm_write_req_t: record
    valid: boolean;
    full: boolean;
    fresh: boolean;  -- new value, not a write-back
    data: data_t;
  end;

  -- device cache
  cache_line_t: record
    state: mesi_t;
    data: data_t;
    bias: bias_t;  -- stored at install, device line only
  end;

  tracker_kind_t: enum { T_RD_SHARED, T_RD_OWN, T_RD_CURR, T_OWN_DEVICE, T_FILL_HBM };

  tracker_entry_t: record
    busy: boolean;
    kind: tracker_kind_t;
    line: line_t;
    bias: bias_t;
    has_go: boolean;
    go: rsp_op_t;
    has_data: boolean;
    data: data_t;
    hbm_read: boolean;  -- HBM read outstanding
    write: boolean;     -- accelerator write merged at install
    write_full: boolean;
  end;

  victim_kind_t: enum { VB_DIRTY_HOST, VB_DIRTY_DEVICE, VB_CLEAN_NOTICE };

  victim_entry_t: record
    busy: boolean;
    kind: victim_kind_t;
    line: line_t;
    data: data_t;
    snooped: boolean;  -- a snoop took the dirty data
  end;

  -- host memory engine slots
  hm_read_slot_t: record
    busy: boolean;
    looked_up: boolean;
    ahead: park_count_t;  -- parked device requests that arrived first
    bias: bias_t;
    keep: boolean;
    before_hold: boolean;
  end;

  hm_write_slot_t: record
    busy: boolean;
    looked_up: boolean;
    ahead: park_count_t;
    passed: boolean;  -- looked up ahead of parked device requests
    bias: bias_t;
    full: boolean;
    fresh: boolean;
    data: data_t;
  end;

  flip_phase_t: enum { F_IDLE, F_DRAIN, F_FLUSH, F_FLUSH_WAIT, F_OWN, F_OWN_WAIT, F_COMMIT };

  -- host side
  host_line_t: record
    state: mesi_t;  -- I, S or M
    data: data_t;
  end;

  home_kind_t: enum { H_IDLE, H_DEVICE, H_READ, H_OWN, H_WRITE, H_CURRENT, H_WRITE_BACK };
  home_phase_t: enum { P_SNOOP, P_PULL, P_HM_WRITE, P_HM_READ };

  home_entry_t: record
    kind: home_kind_t;
    phase: home_phase_t;
    source: source_t;  -- device request being served
    tracker: tracker_t;
    op: req_op_t;
    write_full: boolean;
  end;

-- STATE
var
  d2h_request: array [tracker_t] of request_slot_t;
  victim_request: request_slot_t;
  flip_request: request_slot_t;
  h2d_response: array [tracker_t] of response_slot_t;
  victim_response: response_slot_t;
  flip_response: response_slot_t;
  h2d_data: array [tracker_t] of data_slot_t;
  d2h_evict_data: data_slot_t;
  h2d_snoop: array [line_t] of snoop_slot_t;
  d2h_snoop_rsp: array [line_t] of snoop_rsp_slot_t;
  d2h_snoop_data: array [line_t] of data_slot_t;
  hm_read_req: boolean;
  hm_read_cpl: hm_read_cpl_t;
  hm_write_req: hm_write_req_t;
  hm_write_cpl: boolean;

  cache: array [line_t] of cache_line_t;
  tracker: array [tracker_t] of tracker_entry_t;
  victim: victim_entry_t;
  hm_read: hm_read_slot_t;
  hm_write: hm_write_slot_t;
  page_bias: bias_t;
  flip_phase: flip_phase_t;
  flip_target: bias_t;
  hbm: data_t;

  host: array [line_t] of host_line_t;
  home: array [line_t] of home_entry_t;
  directory: array [line_t] of directory_t;
  memory: data_t;

  latest: array [line_t] of value_t;  -- value of the last write, for the data checks
  damage_left: boolean;  -- one channel error per run
  active_line: line_t;   -- the line this run exercises
  park_run: boolean;     -- both lines, device requests of the device line park
  park_count: park_count_t;
  park_op: array [park_index_t] of park_op_t;

-- HELPERS
function merge(old: data_t; full: boolean; value: value_t; poison: boolean): data_t;
var result: data_t;
begin
  if full then
    result.value := value;
    result.poison := poison;
  else
    if old.value = DBAD | value = DBAD then
      result.value := DBAD;
    else
      result.value := value;
    end;
    result.poison := old.poison | poison;
  end;
  return result;
end;

function clean(value: value_t): data_t;
var result: data_t;
begin
  result.value := value;
  result.poison := false;
  return result;
end;

function current(data: data_t; line: line_t): boolean;
begin
  return data.poison | data.value = latest[line];
end;

function tracker_on(line: line_t): boolean;
begin
  return exists t: tracker_t do tracker[t].busy & tracker[t].line = line end;
end;

function victim_on(line: line_t): boolean;
begin
  return victim.busy & victim.line = line;
end;

function self_snoop_lock(line: line_t): boolean;
begin
  return line = DEVICE_LINE & hm_write.busy & hm_write.looked_up & hm_write.bias = DEVICE_BIAS;
end;

function line_free(line: line_t): boolean;
begin
  return !tracker_on(line) & !victim_on(line) & !self_snoop_lock(line);
end;

function page_held(line: line_t): boolean;
begin
  return line = DEVICE_LINE & flip_phase != F_IDLE;
end;

function response_pending(line: line_t): boolean;
begin
  return (exists t: tracker_t do h2d_response[t].valid & h2d_response[t].line = line end) |
         (victim_response.valid & victim_response.line = line) |
         (flip_response.valid & flip_response.line = line);
end;

function next_value(line: line_t): value_t;
begin
  if latest[line] = D0 then
    return D1;
  else
    return D0;
  end;
end;

function free_tracker_exists(): boolean;
begin
  return exists t: tracker_t do !tracker[t].busy end;
end;

-- The host may hold its answers to the device while one of its own host memory accesses is open.
function host_access_open(): boolean;
begin
  return hm_read_req | hm_read.busy | hm_read_cpl.valid |
         hm_write_req.valid | hm_write.busy | hm_write_cpl;
end;

function accelerator_on(x: line_t): boolean;
begin
  if park_run then
    return x = HOST_LINE;
  end;
  return x = active_line;
end;

-- PARKED DEVICE REQUESTS
function park_head_needs_tracker(): boolean;
begin
  if park_count = 0 then
    return false;
  end;
  return park_op[0] != PARK_READ | cache[DEVICE_LINE].state = I;
end;

-- A self-snoop passes the parked requests ahead of it when the oldest waits for a free tracker.
function self_snoop_may_pass(ahead: park_count_t): boolean;
begin
  return ahead = 0 | (park_head_needs_tracker() & !free_tracker_exists());
end;

function self_snoop_first(): boolean;
begin
  return (hm_read.busy & !hm_read.looked_up & hm_read.ahead = 0) |
         (hm_write.busy & !hm_write.looked_up & hm_write.ahead = 0);
end;

procedure clear_tracker(t: tracker_t);
begin
  undefine tracker[t];
  tracker[t].busy := false;
end;

procedure clear_home(line: line_t);
begin
  undefine home[line];
  home[line].kind := H_IDLE;
end;

procedure clear_cache(line: line_t);
begin
  undefine cache[line];
  cache[line].state := I;
end;

procedure send_request(var slot: request_slot_t; op: req_op_t; line: line_t);
begin
  assert !slot.valid "request slot busy";
  slot.valid := true;
  slot.op := op;
  slot.line := line;
end;

procedure send_response(var slot: response_slot_t; op: rsp_op_t; line: line_t);
begin
  assert !slot.valid "response slot busy";
  slot.valid := true;
  slot.op := op;
  slot.line := line;
end;

procedure clear_request(var slot: request_slot_t);
begin
  undefine slot;
  slot.valid := false;
end;

procedure clear_response(var slot: response_slot_t);
begin
  undefine slot;
  slot.valid := false;
end;

procedure send_snoop(line: line_t; op: snoop_op_t);
begin
  assert !h2d_snoop[line].valid "snoop slot busy";
  h2d_snoop[line].valid := true;
  h2d_snoop[line].op := op;
end;

procedure send_snoop_rsp(line: line_t; op: snoop_rsp_t);
begin
  d2h_snoop_rsp[line].valid := true;
  d2h_snoop_rsp[line].op := op;
end;

procedure send_snoop_data(line: line_t; data: data_t);
begin
  d2h_snoop_data[line].valid := true;
  d2h_snoop_data[line].line := line;
  d2h_snoop_data[line].data := data;
end;

procedure send_hm_write(full: boolean; fresh: boolean; data: data_t);
begin
  assert !hm_write_req.valid & !hm_write.busy "host memory write in flight";
  hm_write_req.valid := true;
  hm_write_req.full := full;
  hm_write_req.fresh := fresh;
  hm_write_req.data := data;
end;

procedure allocate(t: tracker_t; kind: tracker_kind_t; line: line_t; write: boolean; full: boolean);
begin
  undefine tracker[t];
  tracker[t].busy := true;
  tracker[t].kind := kind;
  tracker[t].line := line;
  tracker[t].has_go := false;
  tracker[t].has_data := false;
  tracker[t].hbm_read := false;
  tracker[t].write := write;
  if write then
    tracker[t].write_full := full;
  end;
  if line = DEVICE_LINE then
    tracker[t].bias := page_bias;
  end;
end;

-- START
procedure start(line: line_t; parking: boolean);
begin
  active_line := line;
  park_run := parking;
  park_count := 0;
  undefine park_op;
  undefine d2h_request;
  undefine h2d_response;
  clear_request(victim_request);
  clear_request(flip_request);
  clear_response(victim_response);
  clear_response(flip_response);
  damage_left := true;
  undefine h2d_data;
  undefine d2h_evict_data;
  undefine h2d_snoop;
  undefine d2h_snoop_rsp;
  undefine d2h_snoop_data;
  undefine hm_read_cpl;
  undefine hm_write_req;
  for t: tracker_t do
    d2h_request[t].valid := false;
    h2d_response[t].valid := false;
    h2d_data[t].valid := false;
    clear_tracker(t);
  end;
  d2h_evict_data.valid := false;
  for x: line_t do
    h2d_snoop[x].valid := false;
    d2h_snoop_rsp[x].valid := false;
    d2h_snoop_data[x].valid := false;
    clear_cache(x);
    clear_home(x);
    undefine host[x];
    host[x].state := I;
    directory[x] := DIR_I;
    latest[x] := D0;
  end;
  hm_read_req := false;
  hm_read_cpl.valid := false;
  hm_write_req.valid := false;
  hm_write_cpl := false;
  undefine victim;
  victim.busy := false;
  undefine hm_read;
  hm_read.busy := false;
  undefine hm_write;
  hm_write.busy := false;
  if parking then
    page_bias := DEVICE_BIAS;
  else
    page_bias := HOST_BIAS;
  end;
  flip_phase := F_IDLE;
  undefine flip_target;
  hbm.value := D0;
  hbm.poison := false;
  memory.value := D0;
  memory.poison := false;
end;

ruleset start_line: line_t do
  startstate "one line"
  begin
    start(start_line, false);
  end;
end;

-- The device line is device-bias and its requests park while the host line holds the tracker.
startstate "parked requests"
begin
  start(DEVICE_LINE, true);
end;

-- ACCELERATOR REQUESTS
ruleset x: line_t do

  rule "accelerator read hit"
    accelerator_on(x) & cache[x].state != I & line_free(x) & !page_held(x)
  ==>
  begin
    assert current(cache[x].data, x) "stale read hit";
  end;

  ruleset t: tracker_t do
    rule "accelerator read miss"
      accelerator_on(x) & cache[x].state = I & line_free(x) & !page_held(x) & !tracker[t].busy
    ==>
    begin
      if x = HOST_LINE then
        allocate(t, T_RD_SHARED, x, false, false);
        send_request(d2h_request[t], RD_SHARED, x);
      elsif page_bias = HOST_BIAS then
        allocate(t, T_OWN_DEVICE, x, false, false);
        send_request(d2h_request[t], RD_OWN_NO_DATA, x);
      else
        allocate(t, T_FILL_HBM, x, false, false);
        tracker[t].hbm_read := true;
      end;
    end;

    rule "accelerator read no-allocate miss"
      x = HOST_LINE & accelerator_on(x) & cache[x].state = I & line_free(x) & !tracker[t].busy
    ==>
    begin
      allocate(t, T_RD_CURR, x, false, false);
      send_request(d2h_request[t], RD_CURR, x);
    end;
  end;

  ruleset full: boolean do
    rule "accelerator write hit"
      accelerator_on(x) & (cache[x].state = E | cache[x].state = M) & line_free(x) & !page_held(x)
    ==>
    begin
      cache[x].data := merge(cache[x].data, full, next_value(x), false);
      cache[x].state := M;
      latest[x] := cache[x].data.value;
    end;

    rule "device-bias full write miss"
      full & x = DEVICE_LINE & accelerator_on(x) & page_bias = DEVICE_BIAS & cache[x].state = I &
      line_free(x) & !page_held(x) & free_tracker_exists()
    ==>
    begin
      cache[x].state := M;
      cache[x].data := clean(next_value(x));
      cache[x].bias := DEVICE_BIAS;
      latest[x] := cache[x].data.value;
    end;

    ruleset t: tracker_t do
      rule "accelerator write miss"
        accelerator_on(x) & (cache[x].state = I | cache[x].state = S) & line_free(x) & !page_held(x) &
        !tracker[t].busy & !(full & x = DEVICE_LINE & page_bias = DEVICE_BIAS)
      ==>
      begin
        if x = HOST_LINE then
          allocate(t, T_RD_OWN, x, true, full);
          send_request(d2h_request[t], RD_OWN, x);
        elsif page_bias = HOST_BIAS then
          allocate(t, T_OWN_DEVICE, x, true, full);
          send_request(d2h_request[t], RD_OWN_NO_DATA, x);
        else
          allocate(t, T_FILL_HBM, x, true, full);
          tracker[t].hbm_read := true;
        end;
      end;
    end;
  end;

  -- EVICTION
  rule "evict"
    cache[x].state != I & line_free(x) & !victim.busy
  ==>
  var host_home: boolean;
  begin
    host_home := x = HOST_LINE | cache[x].bias = HOST_BIAS;
    if cache[x].state = M | (cache[x].state = E & host_home) then
      undefine victim;
      victim.busy := true;
      victim.line := x;
      victim.data := cache[x].data;
      victim.snooped := false;
      if !host_home then
        victim.kind := VB_DIRTY_DEVICE;
      elsif cache[x].state = M then
        victim.kind := VB_DIRTY_HOST;
        send_request(victim_request, DIRTY_EVICT, x);
      else
        victim.kind := VB_CLEAN_NOTICE;
        undefine victim.data;
        send_request(victim_request, CLEAN_EVICT, x);
      end;
    end;
    clear_cache(x);
  end;
end;

-- PARKED DEVICE REQUESTS
-- Requests of the device line queue in arrival order. A write always needs a tracker, as a lock on a
-- hit, and a read needs one only on a miss.
ruleset op: park_op_t do
  rule "device request parks"
    park_run & park_count < PARK_ENTRIES
  ==>
  begin
    park_op[park_count] := op;
    park_count := park_count + 1;
  end;
end;

ruleset t: tracker_t do
  rule "parked request leaves"
    park_count > 0 & line_free(DEVICE_LINE) & !self_snoop_first() &
    (!park_head_needs_tracker() | !tracker[t].busy)
  ==>
  var x: line_t;
  begin
    x := DEVICE_LINE;
    switch park_op[0]
    case PARK_READ:
      if cache[x].state != I then
        assert current(cache[x].data, x) "stale parked read hit";
      else
        allocate(t, T_FILL_HBM, x, false, false);
        tracker[t].hbm_read := true;
      end;
    case PARK_WRITE_FULL:
      cache[x].state := M;
      cache[x].data := clean(next_value(x));
      cache[x].bias := DEVICE_BIAS;
      latest[x] := cache[x].data.value;
    case PARK_WRITE_PARTIAL:
      if cache[x].state = M | cache[x].state = E then
        cache[x].data := merge(cache[x].data, false, next_value(x), false);
        cache[x].state := M;
        latest[x] := cache[x].data.value;
      else
        allocate(t, T_FILL_HBM, x, true, false);
        tracker[t].hbm_read := true;
      end;
    end;

    for i: park_index_t do
      if i + 1 < park_count then
        park_op[i] := park_op[i + 1];
      end;
    end;
    undefine park_op[park_count - 1];
    park_count := park_count - 1;
    if hm_read.busy & !hm_read.looked_up & hm_read.ahead > 0 then
      hm_read.ahead := hm_read.ahead - 1;
    end;
    if hm_write.busy & !hm_write.looked_up & hm_write.ahead > 0 then
      hm_write.ahead := hm_write.ahead - 1;
    end;
  end;
end;

-- TRACKERS
ruleset t: tracker_t do

  rule "GO to tracker"
    h2d_response[t].valid
  ==>
  var op: rsp_op_t;
  begin
    op := h2d_response[t].op;
    clear_response(h2d_response[t]);
    assert tracker[t].busy & !tracker[t].has_go "GO for an idle tracker";
    switch tracker[t].kind
    case T_RD_SHARED:
      assert op = GO_S | op = GO_E "RdShared answered with a wrong GO";
    case T_RD_OWN:
      assert op = GO_E | op = GO_M "RdOwn answered with a wrong GO";
    case T_RD_CURR:
      assert op = GO_I "RdCurr answered with a wrong GO";
    case T_OWN_DEVICE:
      assert op = GO_E "RdOwnNoData answered with a wrong GO";
      if tracker[t].write & tracker[t].write_full then
        tracker[t].has_data := true;
        tracker[t].data.value := D0;
        tracker[t].data.poison := false;
      else
        tracker[t].hbm_read := true;
      end;
    else
      error "GO for a tracker that sent no host request";
    end;
    tracker[t].has_go := true;
    tracker[t].go := op;
  end;

  rule "data to tracker"
    h2d_data[t].valid
  ==>
  begin
    assert tracker[t].busy & !tracker[t].has_data "host data for an idle tracker";
    assert tracker[t].kind = T_RD_SHARED | tracker[t].kind = T_RD_OWN | tracker[t].kind = T_RD_CURR
      "host data for a request that carries none";
    tracker[t].has_data := true;
    tracker[t].data := h2d_data[t].data;
    undefine h2d_data[t];
    h2d_data[t].valid := false;
  end;

  rule "HBM read returns"
    tracker[t].busy & tracker[t].hbm_read
  ==>
  begin
    tracker[t].hbm_read := false;
    tracker[t].has_data := true;
    tracker[t].data := hbm;
  end;

  rule "install"
    tracker[t].busy & tracker[t].has_data & (tracker[t].has_go | tracker[t].kind = T_FILL_HBM)
  ==>
  var x: line_t;
  begin
    x := tracker[t].line;
    if tracker[t].kind = T_RD_CURR then
      clear_tracker(t);
    else
      if !(tracker[t].write & tracker[t].write_full) then
        assert current(tracker[t].data, x) "stale fill";
      end;
      if tracker[t].write then
        cache[x].state := M;
        cache[x].data := merge(tracker[t].data, tracker[t].write_full, next_value(x), false);
        latest[x] := cache[x].data.value;
      elsif tracker[t].kind = T_RD_SHARED & tracker[t].go = GO_S then
        cache[x].state := S;
        cache[x].data := tracker[t].data;
      else
        cache[x].state := E;
        cache[x].data := tracker[t].data;
      end;
      if x = DEVICE_LINE then
        cache[x].bias := tracker[t].bias;
      end;
      clear_tracker(t);
    end;
  end;
end;

-- VICTIM BUFFER
rule "write-pull or drop to victim"
  victim_response.valid
==>
var op: rsp_op_t;
begin
  op := victim_response.op;
  clear_response(victim_response);
  assert victim.busy "response for an idle victim entry";
  switch victim.kind
  case VB_CLEAN_NOTICE:
    assert op = GO_I "CleanEvict answered with other than GO-I";
  case VB_DIRTY_HOST:
    if op = WRITE_PULL then
      assert !victim.snooped "write-pull after a snoop took the data";
      d2h_evict_data.valid := true;
      d2h_evict_data.line := victim.line;
      d2h_evict_data.data := victim.data;
    else
      assert op = WRITE_PULL_DROP "DirtyEvict answered with a GO";
      assert victim.snooped "dirty data dropped";
    end;
  else
    error "response for a device-bias victim";
  end;
  undefine victim;
  victim.busy := false;
end;

rule "victim writes HBM"
  victim.busy & victim.kind = VB_DIRTY_DEVICE
==>
begin
  hbm := victim.data;
  undefine victim;
  victim.busy := false;
end;

-- SNOOPS AT THE DEVICE
ruleset x: line_t do
  rule "snoop"
    h2d_snoop[x].valid & !d2h_snoop_rsp[x].valid & !d2h_snoop_data[x].valid &
    !response_pending(x) &
    !(exists t: tracker_t do tracker[t].busy & tracker[t].line = x & tracker[t].has_go &
                             tracker[t].kind != T_RD_CURR end) &
    !self_snoop_lock(x)
  ==>
  var op: snoop_op_t;
  begin
    op := h2d_snoop[x].op;
    undefine h2d_snoop[x];
    h2d_snoop[x].valid := false;

    if victim_on(x) then
      if victim.kind = VB_DIRTY_HOST & !victim.snooped then
        send_snoop_data(x, victim.data);
        if op = SNP_CUR then
          send_snoop_rsp(x, RSP_V_FWD_V);
        else
          send_snoop_rsp(x, RSP_I_FWD_M);
          victim.snooped := true;
        end;
      else
        send_snoop_rsp(x, RSP_I_HIT_I);
      end;

    elsif cache[x].state = I | (x = DEVICE_LINE & cache[x].bias = DEVICE_BIAS) then
      send_snoop_rsp(x, RSP_I_HIT_I);

    else
      switch op
      case SNP_DATA:
        if cache[x].state = M then
          send_snoop_data(x, cache[x].data);
          send_snoop_rsp(x, RSP_I_FWD_M);
          clear_cache(x);
        else
          send_snoop_rsp(x, RSP_S_HIT_SE);
          cache[x].state := S;
        end;
      case SNP_INV:
        if cache[x].state = M then
          send_snoop_data(x, cache[x].data);
          send_snoop_rsp(x, RSP_I_FWD_M);
        else
          send_snoop_rsp(x, RSP_I_HIT_SE);
        end;
        clear_cache(x);
      case SNP_CUR:
        if cache[x].state = M then
          send_snoop_data(x, cache[x].data);
          send_snoop_rsp(x, RSP_V_FWD_V);
        else
          send_snoop_rsp(x, RSP_V_HIT_V);
        end;
      end;
    end;
  end;
end;

-- HOST MEMORY ENGINE
rule "host memory read accepted"
  hm_read_req & !hm_read.busy
==>
begin
  hm_read_req := false;
  undefine hm_read;
  hm_read.busy := true;
  hm_read.looked_up := false;
  hm_read.ahead := park_count;
  hm_read.before_hold := flip_phase = F_IDLE;
end;

rule "host memory read lookup"
  hm_read.busy & !hm_read.looked_up &
  (page_bias = HOST_BIAS | (line_free(DEVICE_LINE) & self_snoop_may_pass(hm_read.ahead)))
==>
var data: data_t;
begin
  hm_read.bias := page_bias;
  hm_read.keep := page_bias = HOST_BIAS & flip_phase = F_IDLE;
  undefine hm_read.ahead;
  if page_bias = HOST_BIAS then
    hm_read.looked_up := true;
  else
    if cache[DEVICE_LINE].state = M then
      data := cache[DEVICE_LINE].data;
    else
      data := hbm;
    end;
    assert current(data, DEVICE_LINE) "stale self-snoop read";
    hm_read_cpl.valid := true;
    hm_read_cpl.keep := false;
    hm_read_cpl.data := data;
    undefine hm_read;
    hm_read.busy := false;
  end;
end;

rule "host memory read from HBM"
  hm_read.busy & hm_read.looked_up
==>
begin
  assert current(hbm, DEVICE_LINE) "stale host memory read";
  hm_read_cpl.valid := true;
  hm_read_cpl.keep := hm_read.keep;
  hm_read_cpl.data := hbm;
  undefine hm_read;
  hm_read.busy := false;
end;

rule "host memory write accepted"
  hm_write_req.valid & !hm_write.busy
==>
begin
  undefine hm_write;
  hm_write.busy := true;
  hm_write.looked_up := false;
  hm_write.ahead := park_count;
  hm_write.passed := false;
  hm_write.full := hm_write_req.full;
  hm_write.fresh := hm_write_req.fresh;
  hm_write.data := hm_write_req.data;
  undefine hm_write_req;
  hm_write_req.valid := false;
end;

rule "host memory write lookup"
  hm_write.busy & !hm_write.looked_up &
  (page_bias = HOST_BIAS | (line_free(DEVICE_LINE) & self_snoop_may_pass(hm_write.ahead)))
==>
begin
  hm_write.bias := page_bias;
  hm_write.looked_up := true;
  hm_write.passed := hm_write.ahead > 0;
  undefine hm_write.ahead;
  if page_bias = DEVICE_BIAS then
    if cache[DEVICE_LINE].state = M then
      hm_write.data := merge(cache[DEVICE_LINE].data, hm_write.full, hm_write.data.value, hm_write.data.poison);
      hm_write.full := true;
    end;
    clear_cache(DEVICE_LINE);
  end;
end;

rule "host memory write to HBM"
  hm_write.busy & hm_write.looked_up
==>
begin
  hbm := merge(hbm, hm_write.full, hm_write.data.value, hm_write.data.poison);
  if hm_write.fresh then
    latest[DEVICE_LINE] := hbm.value;
  else
    assert current(hbm, DEVICE_LINE) "stale write-back";
  end;
  hm_write_cpl := true;
  undefine hm_write;
  hm_write.busy := false;
end;

-- BIAS FLIP
rule "flip command"
  active_line = DEVICE_LINE & !park_run & flip_phase = F_IDLE
==>
begin
  flip_phase := F_DRAIN;
  if page_bias = HOST_BIAS then
    flip_target := DEVICE_BIAS;
  else
    flip_target := HOST_BIAS;
  end;
end;

rule "flip drained"
  flip_phase = F_DRAIN & !tracker_on(DEVICE_LINE)
==>
begin
  flip_phase := F_FLUSH;
end;

rule "flip flush pass"
  flip_phase = F_FLUSH & !self_snoop_lock(DEVICE_LINE) & !victim.busy
==>
var host_home: boolean;
begin
  if cache[DEVICE_LINE].state != I then
    host_home := cache[DEVICE_LINE].bias = HOST_BIAS;
    if cache[DEVICE_LINE].state = M | (cache[DEVICE_LINE].state = E & host_home) then
      undefine victim;
      victim.busy := true;
      victim.line := DEVICE_LINE;
      victim.data := cache[DEVICE_LINE].data;
      victim.snooped := false;
      if !host_home then
        victim.kind := VB_DIRTY_DEVICE;
      elsif cache[DEVICE_LINE].state = M then
        victim.kind := VB_DIRTY_HOST;
        send_request(victim_request, DIRTY_EVICT, DEVICE_LINE);
      else
        victim.kind := VB_CLEAN_NOTICE;
        undefine victim.data;
        send_request(victim_request, CLEAN_EVICT, DEVICE_LINE);
      end;
    end;
    clear_cache(DEVICE_LINE);
  end;
  flip_phase := F_FLUSH_WAIT;
end;

rule "flip flush done"
  flip_phase = F_FLUSH_WAIT & !victim_on(DEVICE_LINE)
==>
begin
  if flip_target = DEVICE_BIAS then
    flip_phase := F_OWN;
  else
    flip_phase := F_COMMIT;
  end;
end;

-- Step 4 waits for host reads accepted before Hold, which may keep a copy.
rule "flip ownership request"
  flip_phase = F_OWN & !(hm_read.busy & hm_read.before_hold)
==>
begin
  send_request(flip_request, RD_OWN_NO_DATA, DEVICE_LINE);
  flip_phase := F_OWN_WAIT;
end;

rule "flip GO"
  flip_response.valid
==>
begin
  assert flip_phase = F_OWN_WAIT "GO for an idle flip";
  assert flip_response.op = GO_E "flip ownership answered with a wrong GO";
  clear_response(flip_response);
  flip_phase := F_COMMIT;
end;

-- Held device requests stay held until host accesses looked up under the old bit are done.
rule "flip commit"
  flip_phase = F_COMMIT &
  !(hm_write.busy & hm_write.looked_up & hm_write.bias != flip_target) &
  !(hm_read.busy & hm_read.looked_up & hm_read.bias != flip_target)
==>
begin
  page_bias := flip_target;
  undefine flip_target;
  flip_phase := F_IDLE;
end;

-- CHANNEL DAMAGE
ruleset t: tracker_t do
  rule "damage host data"
    damage_left & h2d_data[t].valid & !h2d_data[t].data.poison
  ==>
  begin
    damage_left := false;
    h2d_data[t].data.value := DBAD;
    h2d_data[t].data.poison := true;
  end;
end;

ruleset x: line_t do
  rule "damage snoop data"
    damage_left & d2h_snoop_data[x].valid & !d2h_snoop_data[x].data.poison
  ==>
  begin
    damage_left := false;
    d2h_snoop_data[x].data.value := DBAD;
    d2h_snoop_data[x].data.poison := true;
  end;
end;

rule "damage eviction data"
  damage_left & d2h_evict_data.valid & !d2h_evict_data.data.poison
==>
begin
  damage_left := false;
  d2h_evict_data.data.value := DBAD;
  d2h_evict_data.data.poison := true;
end;

rule "damage host memory read data"
  damage_left & hm_read_cpl.valid & !hm_read_cpl.data.poison
==>
begin
  damage_left := false;
  hm_read_cpl.data.value := DBAD;
  hm_read_cpl.data.poison := true;
end;

rule "damage host memory write data"
  damage_left & hm_write_req.valid & !hm_write_req.data.poison
==>
begin
  damage_left := false;
  hm_write_req.data.value := DBAD;
  hm_write_req.data.poison := true;
end;

-- HOST AGENT AND HOME
procedure host_write_local(x: line_t; full: boolean; v: value_t);
begin
  host[x].data := merge(host[x].data, full, v, false);
  host[x].state := M;
  latest[x] := host[x].data.value;
end;

ruleset x: line_t do

  rule "host read"
    x = active_line & home[x].kind = H_IDLE & host[x].state = I
  ==>
  begin
    if directory[x] != DIR_I then
      home[x].kind := H_READ;
      home[x].phase := P_SNOOP;
      send_snoop(x, SNP_DATA);
    elsif x = HOST_LINE then
      assert current(memory, x) "stale host memory";
      host[x].state := S;
      host[x].data := memory;
    else
      home[x].kind := H_READ;
      home[x].phase := P_HM_READ;
      hm_read_req := true;
    end;
  end;

  rule "host read for ownership"
    x = DEVICE_LINE & x = active_line & home[x].kind = H_IDLE & host[x].state != M
  ==>
  begin
    undefine host[x];
    host[x].state := I;
    if directory[x] != DIR_I then
      home[x].kind := H_OWN;
      home[x].phase := P_SNOOP;
      send_snoop(x, SNP_INV);
    elsif x = HOST_LINE then
      assert current(memory, x) "stale host memory";
      host[x].state := M;
      host[x].data := memory;
    else
      home[x].kind := H_OWN;
      home[x].phase := P_HM_READ;
      hm_read_req := true;
    end;
  end;

  rule "host read current"
    x = HOST_LINE & x = active_line & home[x].kind = H_IDLE & host[x].state = I & directory[x] = DIR_E
  ==>
  begin
    home[x].kind := H_CURRENT;
    home[x].phase := P_SNOOP;
    send_snoop(x, SNP_CUR);
  end;

  ruleset full: boolean do
    rule "host write"
      x = active_line & home[x].kind = H_IDLE
    ==>
    var v: value_t;
    begin
      v := next_value(x);
      if host[x].state = M then
        host_write_local(x, full, v);
      elsif x = HOST_LINE & directory[x] = DIR_I then
        host[x].data := memory;
        host_write_local(x, full, v);
      else
        undefine host[x];
        host[x].state := I;
        home[x].kind := H_WRITE;
        home[x].write_full := full;
        if directory[x] != DIR_I then
          home[x].phase := P_SNOOP;
          send_snoop(x, SNP_INV);
        else
          home[x].phase := P_HM_WRITE;
          send_hm_write(full, true, clean(v));
        end;
      end;
    end;
  end;

  rule "host evict"
    home[x].kind = H_IDLE & host[x].state != I
  ==>
  var data: data_t;
  begin
    data := host[x].data;
    if host[x].state = M then
      if x = HOST_LINE then
        memory := data;
      else
        home[x].kind := H_WRITE_BACK;
        home[x].phase := P_HM_WRITE;
        send_hm_write(true, false, data);
      end;
    end;
    undefine host[x];
    host[x].state := I;
  end;

  -- snoop response at the home
  rule "snoop response"
    home[x].kind != H_IDLE & home[x].phase = P_SNOOP & d2h_snoop_rsp[x].valid &
    (d2h_snoop_data[x].valid |
     !(d2h_snoop_rsp[x].op = RSP_I_FWD_M | d2h_snoop_rsp[x].op = RSP_S_FWD_M | d2h_snoop_rsp[x].op = RSP_V_FWD_V))
  ==>
  var op: snoop_rsp_t;
  var forwarded: boolean;
  var data: data_t;
  begin
    op := d2h_snoop_rsp[x].op;
    forwarded := d2h_snoop_data[x].valid;
    if forwarded then
      data := d2h_snoop_data[x].data;
    end;
    undefine d2h_snoop_rsp[x];
    d2h_snoop_rsp[x].valid := false;
    undefine d2h_snoop_data[x];
    d2h_snoop_data[x].valid := false;

    switch home[x].kind
    case H_READ:
      assert op = RSP_I_HIT_I | op = RSP_I_HIT_SE | op = RSP_S_HIT_SE | op = RSP_I_FWD_M | op = RSP_S_FWD_M
        "unexpected response to SnpData";
    case H_OWN, H_WRITE:
      assert op = RSP_I_HIT_I | op = RSP_I_HIT_SE | op = RSP_I_FWD_M "unexpected response to SnpInv";
    case H_CURRENT:
      assert op = RSP_I_HIT_I | op = RSP_V_HIT_V | op = RSP_V_FWD_V "unexpected response to SnpCur";
    else
      error "snoop response without a snoop";
    end;

    if op = RSP_S_HIT_SE | op = RSP_S_FWD_M then
      directory[x] := DIR_S;
    elsif op != RSP_V_HIT_V & op != RSP_V_FWD_V then
      directory[x] := DIR_I;
    end;

    switch home[x].kind
    case H_CURRENT:
      clear_home(x);
    case H_READ:
      if x = HOST_LINE then
        if forwarded then
          memory := data;
        end;
        assert current(memory, x) "stale host memory after snoop";
        host[x].state := S;
        host[x].data := memory;
        clear_home(x);
      elsif forwarded then
        home[x].phase := P_HM_WRITE;
        send_hm_write(true, false, data);
      else
        home[x].phase := P_HM_READ;
        hm_read_req := true;
      end;
    case H_OWN:
      if x = HOST_LINE | forwarded then
        if !forwarded then
          data := memory;
        end;
        assert current(data, x) "stale data for host ownership";
        host[x].state := M;
        host[x].data := data;
        clear_home(x);
      else
        home[x].phase := P_HM_READ;
        hm_read_req := true;
      end;
    case H_WRITE:
      if x = HOST_LINE then
        if forwarded then
          host[x].data := data;
        else
          host[x].data := memory;
        end;
        host_write_local(x, home[x].write_full, next_value(x));
        clear_home(x);
      else
        home[x].phase := P_HM_WRITE;
        if forwarded then
          send_hm_write(true, true, merge(data, home[x].write_full, next_value(x), false));
        else
          send_hm_write(home[x].write_full, true, clean(next_value(x)));
        end;
      end;
    end;
  end;
end;

rule "host memory read completion"
  hm_read_cpl.valid
==>
var x: line_t;
begin
  x := DEVICE_LINE;
  assert home[x].phase = P_HM_READ & (home[x].kind = H_READ | home[x].kind = H_OWN)
    "host memory read completion without a read";
  if hm_read_cpl.keep then
    assert current(hm_read_cpl.data, x) "stale host fill";
    host[x].data := hm_read_cpl.data;
    if home[x].kind = H_OWN then
      host[x].state := M;
    else
      host[x].state := S;
    end;
  end;
  undefine hm_read_cpl;
  hm_read_cpl.valid := false;
  clear_home(x);
end;

rule "host memory write completion"
  hm_write_cpl
==>
var x: line_t;
begin
  x := DEVICE_LINE;
  hm_write_cpl := false;
  assert home[x].phase = P_HM_WRITE "host memory write completion without a write";
  if home[x].kind = H_DEVICE then
    if home[x].op = RD_OWN_NO_DATA then
      directory[x] := DIR_E;
      if home[x].source = SRC_TRACKER then
        send_response(h2d_response[home[x].tracker], GO_E, x);
      else
        send_response(flip_response, GO_E, x);
      end;
    else
      directory[x] := DIR_I;
    end;
  end;
  clear_home(x);
end;

-- device requests at the home, one at a time per line
procedure host_read_request(t: tracker_t; op: req_op_t; x: line_t);
begin
  assert x = HOST_LINE "host memory request for a device line";
  if op != RD_CURR then
    assert directory[x] != DIR_E "read request from the owner";
  end;
  if host[x].state = M then
    memory := host[x].data;
    host[x].state := S;
  end;
  assert current(memory, x) "stale host memory for a device request";
  if op = RD_SHARED then
    if host[x].state = I & directory[x] = DIR_I then
      send_response(h2d_response[t], GO_E, x);
      directory[x] := DIR_E;
    else
      send_response(h2d_response[t], GO_S, x);
      directory[x] := DIR_S;
    end;
  elsif op = RD_OWN then
    undefine host[x];
    host[x].state := I;
    send_response(h2d_response[t], GO_M, x);
    directory[x] := DIR_E;
  else
    send_response(h2d_response[t], GO_I, x);
  end;
  h2d_data[t].valid := true;
  h2d_data[t].line := x;
  h2d_data[t].data := memory;
end;

-- Returns true when the GO-E can be sent at once.
function ownership_request(x: line_t; source: source_t): boolean;
begin
  assert x = DEVICE_LINE "ownership request for a host memory line";
  if host[x].state = M then
    home[x].kind := H_DEVICE;
    home[x].source := source;
    home[x].op := RD_OWN_NO_DATA;
    home[x].phase := P_HM_WRITE;
    send_hm_write(true, false, host[x].data);
    undefine host[x];
    host[x].state := I;
    return false;
  end;
  undefine host[x];
  host[x].state := I;
  directory[x] := DIR_E;
  return true;
end;

ruleset t: tracker_t do
  rule "device request at home"
    d2h_request[t].valid & home[d2h_request[t].line].kind = H_IDLE & !host_access_open()
  ==>
  var x: line_t;
  var op: req_op_t;
  begin
    x := d2h_request[t].line;
    op := d2h_request[t].op;
    clear_request(d2h_request[t]);
    if op = RD_OWN_NO_DATA then
      if ownership_request(x, SRC_TRACKER) then
        send_response(h2d_response[t], GO_E, x);
      else
        home[x].tracker := t;
      end;
    else
      assert op = RD_SHARED | op = RD_OWN | op = RD_CURR "eviction from a tracker";
      host_read_request(t, op, x);
    end;
  end;
end;

rule "flip request at home"
  flip_request.valid & home[DEVICE_LINE].kind = H_IDLE & !host_access_open()
==>
begin
  assert flip_request.op = RD_OWN_NO_DATA "flip sent other than RdOwnNoData";
  clear_request(flip_request);
  if ownership_request(DEVICE_LINE, SRC_FLIP) then
    send_response(flip_response, GO_E, DEVICE_LINE);
  end;
end;

rule "eviction at home"
  victim_request.valid & home[victim_request.line].kind = H_IDLE & !host_access_open()
==>
var x: line_t;
var op: req_op_t;
begin
  x := victim_request.line;
  op := victim_request.op;
  clear_request(victim_request);
  if op = CLEAN_EVICT then
    send_response(victim_response, GO_I, x);
    directory[x] := DIR_I;
  else
    assert op = DIRTY_EVICT "read request from a victim entry";
    assert directory[x] != DIR_S "DirtyEvict from a sharer";
    if directory[x] = DIR_E then
      home[x].kind := H_DEVICE;
      home[x].source := SRC_VICTIM;
      home[x].op := op;
      home[x].phase := P_PULL;
      send_response(victim_response, WRITE_PULL, x);
    else
      send_response(victim_response, WRITE_PULL_DROP, x);
    end;
  end;
end;

rule "eviction data at home"
  d2h_evict_data.valid
==>
var x: line_t;
begin
  x := d2h_evict_data.line;
  assert home[x].kind = H_DEVICE & home[x].phase = P_PULL & home[x].source = SRC_VICTIM "eviction data without a write-pull";
  directory[x] := DIR_I;
  if x = HOST_LINE then
    memory := d2h_evict_data.data;
    clear_home(x);
  else
    home[x].phase := P_HM_WRITE;
    send_hm_write(true, false, d2h_evict_data.data);
  end;
  undefine d2h_evict_data;
  d2h_evict_data.valid := false;
end;

-- INVARIANTS
invariant "one writer per line"
  forall x: line_t do
    ((cache[x].state = E | cache[x].state = M) -> host[x].state = I) &
    (host[x].state = M -> cache[x].state = I) &
    ((victim_on(x) & victim.kind = VB_DIRTY_HOST & !victim.snooped) ->
       (host[x].state = I & cache[x].state = I))
  end;

invariant "poison never lost"
  forall x: line_t do
    (cache[x].state != I -> (cache[x].data.value = DBAD -> cache[x].data.poison)) &
    (host[x].state != I -> (host[x].data.value = DBAD -> host[x].data.poison))
  end &
  (memory.value = DBAD -> memory.poison) &
  (hbm.value = DBAD -> hbm.poison) &
  forall t: tracker_t do
    (tracker[t].busy & tracker[t].has_data) -> (tracker[t].data.value = DBAD -> tracker[t].data.poison)
  end &
  ((victim.busy & victim.kind != VB_CLEAN_NOTICE) -> (victim.data.value = DBAD -> victim.data.poison)) &
  ((hm_write.busy) -> (hm_write.data.value = DBAD -> hm_write.data.poison));

invariant "cached copies are current"
  forall x: line_t do
    (cache[x].state != I -> current(cache[x].data, x)) &
    (host[x].state != I -> current(host[x].data, x))
  end;

invariant "no device-bias line held by the host"
  page_bias = DEVICE_BIAS -> host[DEVICE_LINE].state = I;

invariant "stored bias matches the page"
  cache[DEVICE_LINE].state != I -> cache[DEVICE_LINE].bias = page_bias;

-- PROGRESS
ruleset t: tracker_t do
  liveness "tracker retires" !tracker[t].busy;
end;

ruleset x: line_t do
  liveness "host transaction and snoop retire" home[x].kind = H_IDLE;
end;

liveness "victim entry retires" !victim.busy;
liveness "flip completes" flip_phase = F_IDLE;
liveness "host memory accesses complete" !hm_read.busy & !hm_write.busy;
liveness "parked requests leave" park_count = 0;

-- REACHED
cover "snoop parked behind a GO" exists t: tracker_t do
  tracker[t].busy & tracker[t].has_go & !tracker[t].has_data & h2d_snoop[tracker[t].line].valid end;
cover "snoop served from a dirty victim" victim.busy & victim.snooped;
cover "host write to the page in flight at flip commit" flip_phase = F_COMMIT & hm_write.busy;
cover "host read of the page in flight during the flip ownership step" flip_phase = F_OWN_WAIT & hm_read.busy;
cover "self-snoop write lock held" self_snoop_lock(DEVICE_LINE);
cover "host holds the device line dirty" host[DEVICE_LINE].state = M;
cover "poisoned line in the device cache" exists x: line_t do cache[x].state != I & cache[x].data.poison end;
cover "poisoned line in host memory" memory.poison;
cover "poisoned line in HBM" hbm.poison;
cover "device-bias line modified" cache[DEVICE_LINE].state = M & cache[DEVICE_LINE].bias = DEVICE_BIAS;
cover "host-bias line modified" cache[DEVICE_LINE].state = M & cache[DEVICE_LINE].bias = HOST_BIAS;
cover "write-pull of a host memory line" home[HOST_LINE].kind = H_DEVICE & home[HOST_LINE].phase = P_PULL;
cover "write-pull drop" victim_response.valid & victim_response.op = WRITE_PULL_DROP;
cover "self-snoop behind two parked requests with the tracker held for the host"
  park_count = 2 & hm_write.busy & !hm_write.looked_up & hm_write.ahead = 2 &
  exists t: tracker_t do tracker[t].busy & tracker[t].line = HOST_LINE & !tracker[t].has_go end;
cover "host write passed parked requests" hm_write.busy & hm_write.passed & park_count = 2;
cover "host read behind two parked requests with the host line request held"
  hm_read.busy & !hm_read.looked_up & hm_read.ahead = 2 &
  exists t: tracker_t do d2h_request[t].valid & d2h_request[t].line = HOST_LINE end;
