-- Reorder release pipeline, one context, cycle by cycle

const
  WINDOW: 8;
  SEQ_RANGE: 32;
  SEQ_HALF: 16;
  SKEW_TIMEOUT: 4;
  MAX_SKEW: 3;
  IN_FLIGHT: 3;
  SEND_BUDGET: 9;
  FAULT_BUDGET: 1;
  HOLD_BUDGET: 2;
  SEQ_START: 26;

  -- Rule variants, each set to 1 only to show the fault it prevents
  NO_BYPASS: 0;
  SEND_DURING_HOLD: 0;

type
  num_t: -128..128;
  seq_t: 0..SEQ_RANGE-1;
  offset_t: 0..WINDOW-1;
  age_t: 0..SKEW_TIMEOUT;
  flight_t: scalarset(IN_FLIGHT);

  entry_t: record
    valid: boolean;
    age: age_t;
    seq: seq_t;
  end;

  flight_entry_t: record
    seq: seq_t;
    age: 0..MAX_SKEW;
    spare: boolean;
  end;

var
  synchronized: boolean;
  release_point: seq_t;
  window: array [offset_t] of entry_t;
  overrun_pending: boolean;
  overrun_seq: seq_t;
  overrun_target: seq_t;

  next_seq: seq_t;
  sends_left: 0..SEND_BUDGET;
  faults_left: 0..FAULT_BUDGET;
  holds_left: 0..HOLD_BUDGET;
  flight: array [flight_t] of flight_entry_t;
  accepted: array [seq_t] of boolean;
  released_any: boolean;
  last_released: seq_t;

function wrap_seq(x: num_t): seq_t;
begin
  return (x + 4 * SEQ_RANGE) % SEQ_RANGE;
end;

function below(a: seq_t; b: seq_t): boolean;
begin
  return wrap_seq(b - a) >= 1 & wrap_seq(b - a) < SEQ_HALF;
end;

function slot_of(s: seq_t): offset_t;
begin
  return s % WINDOW;
end;

-- Offset of the lowest waiting cell from the release point, or -1
function lowest_offset(): num_t;
begin
  for d: offset_t do
    if window[slot_of(wrap_seq(release_point + d))].valid then
      return d;
    end;
  end;
  return -1;
end;

function waiting_below(target: seq_t): boolean;
begin
  return exists d: offset_t do
    window[slot_of(wrap_seq(release_point + d))].valid
    & below(wrap_seq(release_point + d), target)
  end;
end;

function flight_count(): num_t;
var n: num_t;
begin
  n := 0;
  for f: flight_t do
    if !isundefined(flight[f].seq) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Release one cell and check order
procedure release(s: seq_t);
begin
  if released_any then
    assert below(last_released, s) "released out of order or twice";
  end;
  released_any := true;
  last_released := s;
  assert window[slot_of(s)].seq = s "window entry holds another sequence number";
  undefine window[slot_of(s)].age;
  undefine window[slot_of(s)].seq;
  window[slot_of(s)].valid := false;
  release_point := wrap_seq(s + 1);
end;

procedure store(s: seq_t);
begin
  window[slot_of(s)].valid := true;
  window[slot_of(s)].age := 0;
  window[slot_of(s)].seq := s;
  accepted[s] := true;
end;

-- Arrival stage classification
procedure classify(s: seq_t; point: seq_t);
var d: num_t;
begin
  d := wrap_seq(s - point);
  if !synchronized then
    release_point := wrap_seq(s - (WINDOW - 1));
    synchronized := true;
    store(s);
  elsif d < WINDOW then
    if window[slot_of(s)].valid then
      assert accepted[s] "first arrival dropped as a duplicate";
    else
      store(s);
    end;
  elsif d < SEQ_HALF & !waiting_below(wrap_seq(s - (WINDOW - 1))) then
    release_point := wrap_seq(s - (WINDOW - 1));
    store(s);
  elsif d < SEQ_HALF then
    overrun_pending := true;
    overrun_seq := s;
    overrun_target := wrap_seq(s - (WINDOW - 1));
  else
    assert accepted[s] "cell that arrived in time dropped as late";
  end;
end;

startstate
begin
  synchronized := false;
  undefine release_point;
  for d: offset_t do
    window[d].valid := false;
    undefine window[d].age;
  end;
  overrun_pending := false;
  undefine overrun_seq;
  undefine overrun_target;
  next_seq := SEQ_START;
  sends_left := SEND_BUDGET;
  faults_left := FAULT_BUDGET;
  holds_left := HOLD_BUDGET;
  undefine flight;
  for q: seq_t do
    accepted[q] := false;
  end;
  released_any := false;
  undefine last_released;
end;

-- One clock cycle: release, arrival, timers, send
function deadlines_met(arrival: flight_t; has_arrival: boolean; hold: boolean): boolean;
begin
  return forall f: flight_t do
    isundefined(flight[f].seq) | has_arrival & f = arrival | hold | overrun_pending
    | flight[f].spare | flight[f].age < MAX_SKEW
  end;
end;

-- Keep the deadlines of the cells in flight distinct
function send_allowed(send: boolean; hold: boolean): boolean;
begin
  return !send
       | sends_left > 0 & flight_count() < IN_FLIGHT
       & (!hold & !overrun_pending | SEND_DURING_HOLD = 1);
end;

procedure cycle(arrival: flight_t; has_arrival: boolean; send: boolean; hold: boolean);
var lowest: num_t;
var point: seq_t;
var arriving: flight_entry_t;
var placed: boolean;
var start_point: seq_t;
var stalled: boolean;
begin
    stalled := overrun_pending;
    if hold then
      holds_left := holds_left - 1;
    end;
    if synchronized then
      start_point := release_point;
    end;

    -- Release the lowest waiting cell
    if synchronized then
      lowest := lowest_offset();
      if lowest >= 0 then
        if lowest = 0
           | window[slot_of(wrap_seq(release_point + lowest))].age = SKEW_TIMEOUT
           | overrun_pending & below(wrap_seq(release_point + lowest), overrun_target) then
          release(wrap_seq(release_point + lowest));
        end;
      end;
    end;

    -- Finish a window overrun once nothing waits below its target
    if overrun_pending & !waiting_below(overrun_target) then
      if below(release_point, overrun_target) then
        release_point := overrun_target;
      end;
      overrun_pending := false;
      store(overrun_seq);
      undefine overrun_seq;
          undefine overrun_target;
    end;

    -- Classify the arriving cell
    if has_arrival then
      arriving := flight[arrival];
      undefine flight[arrival];
      if !synchronized then
        point := arriving.seq;
      elsif NO_BYPASS = 1 then
        point := start_point;
      else
        point := release_point;
      end;
      classify(arriving.seq, point);
    end;

    -- Advance the timers
    if !hold & !stalled then
      for d: offset_t do
        if window[d].valid & window[d].age < SKEW_TIMEOUT then
          window[d].age := window[d].age + 1;
        end;
      end;
    end;

    -- Age the cells in the planes, held ones wait at the input
    if !hold & !stalled then
      for f: flight_t do
        if !isundefined(flight[f].seq) then
          if flight[f].age < MAX_SKEW then
            flight[f].age := flight[f].age + 1;
          elsif flight[f].spare then
            undefine flight[f];
          end;
        end;
      end;
    end;

    -- Send the next cell into a plane
    if send then
      placed := false;
      for f: flight_t do
        if !placed & isundefined(flight[f].seq) then
          flight[f].seq := next_seq;
          flight[f].age := 0;
          flight[f].spare := false;
          placed := true;
        end;
      end;
      accepted[next_seq] := false;
      next_seq := wrap_seq(next_seq + 1);
      sends_left := sends_left - 1;
    end;
  end;

ruleset arrival: flight_t; send: boolean; hold: boolean do
  rule "cycle with an arrival"
    !isundefined(flight[arrival].seq) & !overrun_pending & (!hold | holds_left > 0)
    & send_allowed(send, hold) & deadlines_met(arrival, true, hold)
  ==>
  begin
    cycle(arrival, true, send, hold);
  end;
end;

ruleset arrival: flight_t; send: boolean; hold: boolean do
  rule "cycle without an arrival"
    (!hold | holds_left > 0) & send_allowed(send, hold) & deadlines_met(arrival, false, hold)
  ==>
  begin
    cycle(arrival, false, send, hold);
  end;
end;

ruleset f: flight_t do
  rule "plane loses a cell"
    !isundefined(flight[f].seq) & faults_left > 0
  ==>
  begin
    faults_left := faults_left - 1;
    undefine flight[f];
  end;
end;

ruleset f: flight_t; g: flight_t do
  rule "plane duplicates a cell"
    !isundefined(flight[f].seq) & isundefined(flight[g].seq) & faults_left > 0
  ==>
  begin
    faults_left := faults_left - 1;
    flight[g] := flight[f];
    flight[g].spare := true;
  end;
end;

invariant "waiting cells lie in the window"
  forall d: offset_t do
    window[d].valid ->
      slot_of(window[d].seq) = d
      & wrap_seq(window[d].seq - release_point) < WINDOW
  end;

liveness "every stored cell leaves"
  !overrun_pending & forall d: offset_t do !window[d].valid end;
