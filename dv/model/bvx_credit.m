-- Credit, reservation and flow-close protocol

-- Sizes, in units of the smallest packet
const
  FLOWS: 1;
  QUEUE_DEPTH: 1;
  DATA_CAPACITY: 2;
  STATUS_CAPACITY: 2;
  GRANT_CAPACITY: 2;

  TOTAL_RANGE: 16;
  TOTAL_HALF: 8;
  SEQ_RANGE: 8;
  SEQ_HALF: 4;

  CELL_SIZE: 2;
  CREDIT: 2;
  MAX_PACKET: 3;
  BALANCE_LIMIT: 5;
  PACKET_SLOTS: 2;
  CREDIT_SLOTS: 2;
  BUFFER_SLOTS: 4;
  FLOW_QUOTA: 1;
  CREDIT_SLOTS_MAX: 7;

  PACKET_BUDGET: 2;
  FAULT_BUDGET: 1;
  TOTAL_START: 12;
  SEQ_START: 5;

  -- Rule variants, each set to 1 only to show the fault it prevents
  ACTIVE_WITHOUT_AGED: 0;
  CLOSE_ON_ARRIVED: 0;
  NO_WRITE_OFF: 0;
  NO_POLL: 0;
  NO_ECHO_LIMIT: 0;
  SENT_AT_START: 0;

  SEND_SPAN: 3;
  LOSS_SPAN: 2;

type
  num_t: -100..100;
  total_t: 0..TOTAL_RANGE-1;
  seq_t: 0..SEQ_RANGE-1;
  flow_t: scalarset(FLOWS);
  size_t: 1..MAX_PACKET;
  index_t: 0..1;
  offset_t: 0..SEQ_HALF-1;
  data_slot_t: scalarset(DATA_CAPACITY);
  status_slot_t: scalarset(STATUS_CAPACITY);
  grant_slot_t: scalarset(GRANT_CAPACITY);

  cell_t: record
    flow: flow_t;
    seq: seq_t;
    index: index_t;
    size: size_t;
  end;

  status_t: record
    flow: flow_t;
    queued_bytes: total_t;
    queued_cells: total_t;
    sent_bytes: total_t;
    aged_bytes: total_t;
  end;

  grant_t: record
    flow: flow_t;
    granted_bytes: total_t;
    granted_cells: total_t;
  end;

  waiting_t: record
    flow: flow_t;
    index: index_t;
    size: size_t;
  end;

  voq_t: record
    depth: 0..QUEUE_DEPTH;
    sizes: array [0..QUEUE_DEPTH-1] of size_t;
    current_size: size_t;
    current_index: index_t;
    current_packet: seq_t;
    queued_bytes: total_t;
    queued_cells: total_t;
    aged_bytes: total_t;
    granted_bytes: total_t;
    granted_cells: total_t;
  end;

  flow_entry_t: record
    queued_bytes: total_t;
    queued_cells: total_t;
    sent_bytes: total_t;
    aged_bytes: total_t;
    granted_bytes: total_t;
    echo_cells: total_t;
    arrived_bytes: total_t;
    arrived_cells: total_t;
    written_off: total_t;
    open: boolean;
    credit_slots: 0..CREDIT_SLOTS_MAX;
    grants: 0..FLOW_QUOTA;
    partial_packet: seq_t;
    output_slots: 0..BUFFER_SLOTS;
    last_packet: seq_t;
  end;

var
  voq: array [flow_t] of voq_t;
  next_seq: seq_t;
  packets_left: 0..PACKET_BUDGET;
  faults_left: 0..FAULT_BUDGET;
  data_plane: array [data_slot_t] of cell_t;
  status_plane: array [status_slot_t] of status_t;
  grant_plane: array [grant_slot_t] of grant_t;
  flow: array [flow_t] of flow_entry_t;
  release_point: seq_t;
  window: array [offset_t] of waiting_t;

-- Modular arithmetic on totals
function wrap(x: num_t): total_t;
begin
  return (x + 8 * TOTAL_RANGE) % TOTAL_RANGE;
end;

function wrap_seq(x: num_t): seq_t;
begin
  return (x + 8 * SEQ_RANGE) % SEQ_RANGE;
end;

function ahead(a: num_t; b: num_t): boolean;
var difference: total_t;
begin
  difference := wrap(a - b);
  return difference >= 1 & difference < TOTAL_HALF;
end;

function signed(x: num_t): num_t;
var value: total_t;
begin
  value := wrap(x);
  if value >= TOTAL_HALF then
    return value - TOTAL_RANGE;
  end;
  return value;
end;

function minimum(a: num_t; b: num_t): num_t;
begin
  if a < b then
    return a;
  end;
  return b;
end;

-- Packet geometry
function cells_of(size: size_t): num_t;
begin
  return (size + CELL_SIZE - 1) / CELL_SIZE;
end;

function bytes_of(size: size_t; index: index_t): num_t;
begin
  if index < cells_of(size) - 1 then
    return CELL_SIZE;
  end;
  return size - CELL_SIZE * index;
end;

-- Source totals derived from the queue
function queue_bytes(v: flow_t): num_t;
var sum: num_t;
begin
  sum := 0;
  for i: 0..QUEUE_DEPTH-1 do
    if i < voq[v].depth then
      sum := sum + voq[v].sizes[i];
    end;
  end;
  return sum;
end;

function queue_cells(v: flow_t): num_t;
var sum: num_t;
begin
  sum := 0;
  for i: 0..QUEUE_DEPTH-1 do
    if i < voq[v].depth then
      sum := sum + cells_of(voq[v].sizes[i]);
    end;
  end;
  return sum;
end;

function in_progress(v: flow_t): boolean;
begin
  return !isundefined(voq[v].current_size);
end;

function dequeued_bytes(v: flow_t): total_t;
begin
  return wrap(voq[v].queued_bytes - queue_bytes(v));
end;

function dequeued_cells(v: flow_t): total_t;
begin
  return wrap(voq[v].queued_cells - queue_cells(v));
end;

function sent_bytes(v: flow_t): total_t;
begin
  if in_progress(v) & SENT_AT_START = 0 then
    return wrap(dequeued_bytes(v) - voq[v].current_size);
  end;
  return dequeued_bytes(v);
end;

function balance(v: flow_t): num_t;
begin
  return signed(voq[v].granted_bytes - dequeued_bytes(v) - voq[v].aged_bytes);
end;

function needy(v: flow_t): boolean;
begin
  return ahead(voq[v].queued_bytes + voq[v].aged_bytes, voq[v].granted_bytes);
end;

function head_covered(v: flow_t): boolean;
begin
  return voq[v].depth > 0
       & (NO_ECHO_LIMIT = 1
          | !ahead(dequeued_cells(v) + cells_of(voq[v].sizes[0]), voq[v].granted_cells));
end;

function waits_for_echo(v: flow_t): boolean;
begin
  return voq[v].depth > 0 & balance(v) > 0 & !head_covered(v);
end;

-- Destination views
function active(v: flow_t): boolean;
begin
  if ACTIVE_WITHOUT_AGED = 1 then
    return ahead(flow[v].queued_bytes, flow[v].granted_bytes);
  end;
  return ahead(flow[v].queued_bytes + flow[v].aged_bytes, flow[v].granted_bytes);
end;

function credit_unused(v: flow_t): boolean;
begin
  return ahead(flow[v].granted_bytes, flow[v].sent_bytes + flow[v].aged_bytes);
end;

function echo_slots(v: flow_t): num_t;
begin
  return wrap(flow[v].echo_cells - flow[v].arrived_cells);
end;

function reservation(v: flow_t): num_t;
begin
  if !flow[v].open then
    return 0;
  end;
  return minimum(flow[v].credit_slots, echo_slots(v));
end;

function window_cells(): num_t;
var sum: num_t;
begin
  sum := 0;
  for d: offset_t do
    if !isundefined(window[d].flow) then
      sum := sum + 1;
    end;
  end;
  return sum;
end;

function occupancy(): num_t;
var sum: num_t;
begin
  sum := window_cells();
  for v: flow_t do
    if !isundefined(flow[v].partial_packet) then
      sum := sum + 1;
    end;
    sum := sum + flow[v].output_slots;
  end;
  return sum;
end;

function reserved_except(w: flow_t): num_t;
var sum: num_t;
begin
  sum := 0;
  for v: flow_t do
    if v != w then
      sum := sum + reservation(v);
    end;
  end;
  return sum;
end;

function reserved(): num_t;
var sum: num_t;
begin
  sum := 0;
  for v: flow_t do
    sum := sum + reservation(v);
  end;
  return sum;
end;

-- Plane occupancy
function data_count(): num_t;
var n: num_t;
begin
  n := 0;
  for s: data_slot_t do
    if !isundefined(data_plane[s].flow) then
      n := n + 1;
    end;
  end;
  return n;
end;

function flow_cells_in_plane(v: flow_t): boolean;
begin
  return exists s: data_slot_t do
    !isundefined(data_plane[s].flow) & data_plane[s].flow = v
  end;
end;

function status_in_plane(v: flow_t): boolean;
begin
  return exists s: status_slot_t do
    !isundefined(status_plane[s].flow) & status_plane[s].flow = v
  end;
end;

function grant_in_plane(v: flow_t): boolean;
begin
  return exists s: grant_slot_t do
    !isundefined(grant_plane[s].flow) & grant_plane[s].flow = v
  end;
end;

function seq_in_plane(q: seq_t): boolean;
begin
  return exists s: data_slot_t do
    !isundefined(data_plane[s].flow) & data_plane[s].seq = q
  end;
end;

function seq_waiting(q: seq_t): boolean;
var d: num_t;
begin
  d := wrap_seq(q - release_point);
  return d < SEQ_HALF & !isundefined(window[d].flow);
end;

-- Keep every sequence number in flight within half the space
function span_allows_send(): boolean;
begin
  return wrap_seq(next_seq - release_point) <= SEND_SPAN
       & forall s: data_slot_t do
           isundefined(data_plane[s].flow)
           | wrap_seq(next_seq - data_plane[s].seq) <= SEND_SPAN
         end;
end;

-- Credit slots after one more grant, where the top value means unlimited
function granted_slots(v: flow_t): num_t;
var slots: num_t;
begin
  if flow[v].open then
    slots := flow[v].credit_slots;
  else
    slots := PACKET_SLOTS;
  end;
  if slots + CREDIT_SLOTS >= CREDIT_SLOTS_MAX then
    return CREDIT_SLOTS_MAX;
  end;
  return slots + CREDIT_SLOTS;
end;

-- Message senders, a full plane loses the message
procedure send_status(v: flow_t);
var placed: boolean;
begin
  placed := false;
  for s: status_slot_t do
    if !placed & isundefined(status_plane[s].flow) then
      status_plane[s].flow := v;
      status_plane[s].queued_bytes := voq[v].queued_bytes;
      status_plane[s].queued_cells := voq[v].queued_cells;
      status_plane[s].sent_bytes := sent_bytes(v);
      status_plane[s].aged_bytes := voq[v].aged_bytes;
      placed := true;
    end;
  end;
end;

procedure send_grant(v: flow_t);
var placed: boolean;
begin
  placed := false;
  for s: grant_slot_t do
    if !placed & isundefined(grant_plane[s].flow) then
      grant_plane[s].flow := v;
      grant_plane[s].granted_bytes := flow[v].granted_bytes;
      grant_plane[s].granted_cells := flow[v].echo_cells;
      placed := true;
    end;
  end;
end;

procedure send_cell(v: flow_t);
var placed: boolean;
begin
  placed := false;
  for s: data_slot_t do
    if !placed & isundefined(data_plane[s].flow) then
      data_plane[s].flow := v;
      data_plane[s].seq := next_seq;
      data_plane[s].index := voq[v].current_index;
      data_plane[s].size := voq[v].current_size;
      placed := true;
    end;
  end;
  assert placed "data cell sent into a full plane";
  next_seq := wrap_seq(next_seq + 1);
end;

-- Source clamp of a balance above the limit
procedure clamp(v: flow_t);
var excess: num_t;
begin
  excess := balance(v) - BALANCE_LIMIT;
  if excess > 0 then
    voq[v].aged_bytes := wrap(voq[v].aged_bytes + excess);
    send_status(v);
  end;
end;

-- Reassembly and delivery at the destination
procedure deliver(v: flow_t; packet: seq_t; cells: num_t);
begin
  if !isundefined(flow[v].last_packet) then
    assert wrap_seq(packet - flow[v].last_packet) >= 1
         & wrap_seq(packet - flow[v].last_packet) < SEQ_HALF
      "packet delivered out of order";
  end;
  flow[v].last_packet := packet;
  flow[v].output_slots := flow[v].output_slots + cells;
end;

procedure reassemble(v: flow_t; seq: seq_t; index: index_t; size: size_t);
var packet: seq_t;
begin
  packet := wrap_seq(seq - index);
  if index = 0 then
    undefine flow[v].partial_packet;
    if cells_of(size) = 1 then
      deliver(v, packet, 1);
    else
      flow[v].partial_packet := packet;
    end;
  else
    if !isundefined(flow[v].partial_packet) & flow[v].partial_packet = packet then
      undefine flow[v].partial_packet;
      deliver(v, packet, 2);
    else
      undefine flow[v].partial_packet;
    end;
  end;
end;

procedure check_balance(v: flow_t);
begin
  assert balance(v) > -MAX_PACKET & balance(v) <= BALANCE_LIMIT "balance out of bounds";
end;

startstate
begin
  undefine voq;
  undefine flow;
  undefine data_plane;
  undefine status_plane;
  undefine grant_plane;
  undefine window;
  for v: flow_t do
    voq[v].depth := 0;
    voq[v].queued_bytes := TOTAL_START;
    voq[v].queued_cells := TOTAL_START;
    voq[v].aged_bytes := 0;
    voq[v].granted_bytes := TOTAL_START;
    voq[v].granted_cells := TOTAL_START;
    flow[v].queued_bytes := TOTAL_START;
    flow[v].queued_cells := TOTAL_START;
    flow[v].sent_bytes := TOTAL_START;
    flow[v].aged_bytes := 0;
    flow[v].granted_bytes := TOTAL_START;
    flow[v].echo_cells := TOTAL_START;
    flow[v].arrived_bytes := TOTAL_START;
    flow[v].arrived_cells := TOTAL_START;
    flow[v].written_off := 0;
    flow[v].open := false;
    flow[v].grants := 0;
    flow[v].output_slots := 0;
  end;
  next_seq := SEQ_START;
  packets_left := PACKET_BUDGET;
  faults_left := FAULT_BUDGET;
  release_point := SEQ_START;
end;

-- Source rules

ruleset v: flow_t; size: size_t do
  rule "host appends a packet"
    (size = 1 | size = MAX_PACKET) & voq[v].depth < QUEUE_DEPTH & packets_left > 0
  ==>
  var was_positive: boolean;
  begin
    was_positive := balance(v) > 0;
    packets_left := packets_left - 1;
    voq[v].sizes[voq[v].depth] := size;
    voq[v].depth := voq[v].depth + 1;
    voq[v].queued_bytes := wrap(voq[v].queued_bytes + size);
    voq[v].queued_cells := wrap(voq[v].queued_cells + cells_of(size));
    if needy(v) | was_positive then
      send_status(v);
    end;
  end;
end;

ruleset v: flow_t do
  rule "dispatcher starts the head packet"
    !in_progress(v) & voq[v].depth > 0 & balance(v) > 0 & head_covered(v)
    & data_count() < DATA_CAPACITY & span_allows_send()
  ==>
  begin
    voq[v].current_size := voq[v].sizes[0];
    voq[v].current_index := 0;
    voq[v].current_packet := next_seq;
    for i: 0..QUEUE_DEPTH-1 do
      if i + 1 < voq[v].depth then
        voq[v].sizes[i] := voq[v].sizes[(i + 1) % QUEUE_DEPTH];
      end;
    end;
    voq[v].depth := voq[v].depth - 1;
    undefine voq[v].sizes[voq[v].depth];
    check_balance(v);
    send_cell(v);
    if cells_of(voq[v].current_size) = 1 then
      undefine voq[v].current_size;
      undefine voq[v].current_index;
      undefine voq[v].current_packet;
      if balance(v) <= 0 then
        send_status(v);
      end;
    else
      voq[v].current_index := 1;
    end;
  end;

  rule "dispatcher sends the next cell"
    in_progress(v) & data_count() < DATA_CAPACITY & span_allows_send()
  ==>
  begin
    send_cell(v);
    undefine voq[v].current_size;
    undefine voq[v].current_index;
    undefine voq[v].current_packet;
    if balance(v) <= 0 then
      send_status(v);
    end;
  end;

  rule "walker ages an idle balance"
    !in_progress(v) & voq[v].depth = 0 & balance(v) > 0
  ==>
  begin
    voq[v].aged_bytes := wrap(voq[v].aged_bytes + balance(v));
    send_status(v);
  end;

  rule "walker refreshes flow status"
    (needy(v) | waits_for_echo(v)) & !status_in_plane(v)
  ==>
  begin
    send_status(v);
  end;
end;

ruleset s: grant_slot_t; copy: boolean do
  rule "source takes a grant message"
    !isundefined(grant_plane[s].flow)
    & (!copy | faults_left > 0)
  ==>
  var message: grant_t;
  var advanced: boolean;
  begin
    message := grant_plane[s];
    if copy then
      faults_left := faults_left - 1;
    else
      undefine grant_plane[s];
    end;
    alias q: voq[message.flow] do
      assert !ahead(message.granted_bytes, flow[message.flow].granted_bytes)
        "grant total ahead of the destination";
      advanced := false;
      if ahead(message.granted_bytes, q.granted_bytes) then
        q.granted_bytes := message.granted_bytes;
        advanced := true;
      end;
      if ahead(message.granted_cells, q.granted_cells) then
        q.granted_cells := message.granted_cells;
        advanced := true;
      end;
      if advanced then
        clamp(message.flow);
      elsif balance(message.flow) <= 0 & !in_progress(message.flow) then
        send_status(message.flow);
      end;
      check_balance(message.flow);
    end;
  end;
end;

-- Destination rules

ruleset s: status_slot_t; copy: boolean do
  rule "destination takes flow status"
    !isundefined(status_plane[s].flow)
    & (!copy | faults_left > 0)
  ==>
  var message: status_t;
  var v: flow_t;
  var raised: num_t;
  begin
    message := status_plane[s];
    if copy then
      faults_left := faults_left - 1;
    else
      undefine status_plane[s];
    end;
    v := message.flow;
    assert !ahead(message.sent_bytes, message.queued_bytes) "sent ahead of queued";
    assert signed(message.sent_bytes + message.aged_bytes - flow[v].granted_bytes) < MAX_PACKET
      "source spent more than its grants";
    if ahead(message.queued_bytes, flow[v].queued_bytes) then
      flow[v].queued_bytes := message.queued_bytes;
    end;
    if ahead(message.queued_cells, flow[v].queued_cells) then
      flow[v].queued_cells := message.queued_cells;
    end;
    if ahead(message.sent_bytes, flow[v].sent_bytes) then
      flow[v].sent_bytes := message.sent_bytes;
    end;
    if ahead(message.aged_bytes, flow[v].aged_bytes) then
      flow[v].aged_bytes := message.aged_bytes;
    end;
    if credit_unused(v) then
      if flow[v].open & ahead(flow[v].queued_cells, flow[v].echo_cells) then
        raised := minimum(flow[v].credit_slots,
                          wrap(flow[v].queued_cells - flow[v].arrived_cells));
        if occupancy() + reserved_except(v) + raised <= BUFFER_SLOTS then
          flow[v].echo_cells := flow[v].queued_cells;
        end;
      end;
      send_grant(v);
    end;
  end;
end;

ruleset v: flow_t do
  rule "scheduler grants a credit"
    active(v)
    & (!flow[v].open | flow[v].grants < FLOW_QUOTA
       | !exists w: flow_t do w != v & active(w) & !flow[w].open end)
    & occupancy() + reserved_except(v)
      + minimum(granted_slots(v), wrap(flow[v].queued_cells - flow[v].arrived_cells))
      <= BUFFER_SLOTS
  ==>
  begin
    if flow[v].open then
      if flow[v].grants < FLOW_QUOTA then
        flow[v].grants := flow[v].grants + 1;
      end;
    else
      flow[v].grants := 1;
    end;
    flow[v].credit_slots := granted_slots(v);
    flow[v].open := true;
    flow[v].granted_bytes := wrap(flow[v].granted_bytes + CREDIT);
    flow[v].echo_cells := flow[v].queued_cells;
    send_grant(v);
  end;

  rule "walker polls an open flow"
    NO_POLL = 0 & flow[v].open & credit_unused(v) & !grant_in_plane(v)
  ==>
  begin
    send_grant(v);
  end;

  rule "walker writes off a lost cell"
    NO_WRITE_OFF = 0 & flow[v].open
    & ahead(flow[v].sent_bytes, flow[v].arrived_bytes + flow[v].written_off)
    & !flow_cells_in_plane(v)
  ==>
  begin
    flow[v].written_off := wrap(flow[v].sent_bytes - flow[v].arrived_bytes);
  end;

  rule "scheduler closes a flow"
    flow[v].open
    & (CLOSE_ON_ARRIVED = 1
       & !ahead(flow[v].granted_bytes, flow[v].arrived_bytes + flow[v].aged_bytes)
       | CLOSE_ON_ARRIVED = 0
       & !credit_unused(v)
       & !ahead(flow[v].sent_bytes, flow[v].arrived_bytes + flow[v].written_off))
  ==>
  begin
    flow[v].open := false;
    undefine flow[v].credit_slots;
    flow[v].grants := 0;
  end;

  rule "port transmits a flow's packets"
    flow[v].output_slots > 0
  ==>
  begin
    flow[v].output_slots := 0;
  end;

  rule "reassembly times out a partial packet"
    !isundefined(flow[v].partial_packet)
    & !seq_in_plane(wrap_seq(flow[v].partial_packet + 1))
    & !seq_waiting(wrap_seq(flow[v].partial_packet + 1))
    & !(in_progress(v) & voq[v].current_packet = flow[v].partial_packet)
  ==>
  begin
    undefine flow[v].partial_packet;
  end;
end;

ruleset s: data_slot_t; copy: boolean do
  rule "destination admits a cell"
    !isundefined(data_plane[s].flow)
    & (!copy | faults_left > 0)
  ==>
  var cell: cell_t;
  var d: num_t;
  begin
    cell := data_plane[s];
    if copy then
      faults_left := faults_left - 1;
    else
      undefine data_plane[s];
    end;
    d := wrap_seq(cell.seq - release_point);
    if d < SEQ_HALF then
      if isundefined(window[d].flow) then
        alias f: flow[cell.flow] do
          assert f.open & reservation(cell.flow) >= 1 "cell arrived unreserved";
          if f.credit_slots < CREDIT_SLOTS_MAX then
            f.credit_slots := f.credit_slots - 1;
          end;
          f.arrived_bytes := wrap(f.arrived_bytes + bytes_of(cell.size, cell.index));
          f.arrived_cells := wrap(f.arrived_cells + 1);
        end;
        window[d].flow := cell.flow;
        window[d].index := cell.index;
        window[d].size := cell.size;
      end;
    end;
  end;

  rule "plane loses a cell"
    !isundefined(data_plane[s].flow) & faults_left > 0
    & (wrap_seq(next_seq - release_point) <= LOSS_SPAN
       | wrap_seq(data_plane[s].seq - release_point) >= SEQ_HALF)
  ==>
  begin
    faults_left := faults_left - 1;
    undefine data_plane[s];
  end;
end;

ruleset s: status_slot_t do
  rule "plane loses flow status"
    !isundefined(status_plane[s].flow) & faults_left > 0
  ==>
  begin
    faults_left := faults_left - 1;
    undefine status_plane[s];
  end;
end;

ruleset s: grant_slot_t do
  rule "plane loses a grant message"
    !isundefined(grant_plane[s].flow) & faults_left > 0
  ==>
  begin
    faults_left := faults_left - 1;
    undefine grant_plane[s];
  end;
end;

function lowest_waiting(): num_t;
begin
  for d: offset_t do
    if !isundefined(window[d].flow) then
      return d;
    end;
  end;
  return -1;
end;

-- Skew timeout: the cells of a gap are no longer in any plane
function gap_settled(lowest: num_t): boolean;
begin
  for e: offset_t do
    if e < lowest & seq_in_plane(wrap_seq(release_point + e)) then
      return false;
    end;
  end;
  return true;
end;

rule "reorder releases the lowest waiting cell"
  lowest_waiting() >= 0 & gap_settled(lowest_waiting())
==>
var lowest: num_t;
var cell: waiting_t;
var seq: seq_t;
var shifted: array [offset_t] of waiting_t;
begin
  lowest := -1;
  for d: offset_t do
    if lowest < 0 & !isundefined(window[d].flow) then
      lowest := d;
    end;
  end;
  cell := window[lowest];
  seq := wrap_seq(release_point + lowest);
  undefine shifted;
  for d: offset_t do
    if d + lowest + 1 < SEQ_HALF then
      shifted[d] := window[d + lowest + 1];
    end;
  end;
  window := shifted;
  release_point := wrap_seq(seq + 1);
  reassemble(cell.flow, seq, cell.index, cell.size);
end;

-- Properties

invariant "occupancy plus reservations fit the buffer"
  occupancy() + reserved() <= BUFFER_SLOTS;

invariant "echo never behind arrivals of an open flow"
  forall v: flow_t do
    flow[v].open -> echo_slots(v) < TOTAL_HALF
  end;


liveness "every packet is delivered or lost and every flow closes"
  (forall v: flow_t do
     voq[v].depth = 0 & !in_progress(v) & !flow[v].open
     & flow[v].output_slots = 0 & isundefined(flow[v].partial_packet)
   end)
  & data_count() = 0 & window_cells() = 0
  & (forall s: status_slot_t do isundefined(status_plane[s].flow) end)
  & (forall s: grant_slot_t do isundefined(grant_plane[s].flow) end);
