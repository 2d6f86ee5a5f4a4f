-- Restart handshake and epoch filter between two adapters

const
  NUMBER_RANGE: 8;
  NUMBER_HALF: 4;
  RESET_BUDGET: 2;
  PLANE_CAPACITY: 3;
  FAULT_BUDGET: 2;
  DATA_BUDGET: 3;

  -- Rule variants, each set to 1 only to show the fault it prevents
  NO_EPOCH: 0;

type
  adapter_t: 0..1;
  number_t: 0..NUMBER_RANGE-1;
  life_t: 0..RESET_BUDGET;
  slot_t: scalarset(PLANE_CAPACITY);

  message_t: record
    source: adapter_t;
    restart: boolean;
    number: number_t;
    echo: number_t;
    answer: boolean;
    source_life: life_t;
    target_life: life_t;
  end;

  adapter_state_t: record
    number: number_t;
    life: life_t;
    peer_number: number_t;
    peer_life: life_t;
    complete: boolean;
  end;

var
  adapter: array [adapter_t] of adapter_state_t;
  plane: array [slot_t] of message_t;
  resets_left: 0..RESET_BUDGET;
  faults_left: 0..FAULT_BUDGET;
  data_left: 0..DATA_BUDGET;

function ahead(a: number_t; b: number_t): boolean;
var difference: number_t;
begin
  difference := (a - b + NUMBER_RANGE) % NUMBER_RANGE;
  return difference >= 1 & difference < NUMBER_HALF;
end;

function peer(a: adapter_t): adapter_t;
begin
  return 1 - a;
end;

procedure place(message: message_t);
var placed: boolean;
begin
  placed := false;
  for s: slot_t do
    if !placed & isundefined(plane[s].source) then
      plane[s] := message;
      placed := true;
    end;
  end;
end;

procedure send_restart(a: adapter_t; answer: boolean);
var message: message_t;
begin
  undefine message;
  message.source := a;
  message.restart := true;
  message.number := adapter[a].number;
  if !isundefined(adapter[a].peer_number) then
    message.echo := adapter[a].peer_number;
  end;
  message.answer := answer;
  message.source_life := adapter[a].life;
  place(message);
end;

function plane_full(): boolean;
begin
  return forall s: slot_t do !isundefined(plane[s].source) end;
end;

startstate
begin
  undefine adapter;
  undefine plane;
  for a: adapter_t do
    adapter[a].number := a;
    adapter[a].life := 0;
    adapter[a].peer_number := 1 - a;
    adapter[a].peer_life := 0;
    adapter[a].complete := true;
  end;
  resets_left := RESET_BUDGET;
  faults_left := FAULT_BUDGET;
  data_left := DATA_BUDGET;
end;

ruleset a: adapter_t do
  rule "software resets an adapter"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    adapter[a].life := adapter[a].life + 1;
    adapter[a].number := (adapter[a].number + 1) % NUMBER_RANGE;
    undefine adapter[a].peer_number;
    undefine adapter[a].peer_life;
    adapter[a].complete := false;
  end;

  rule "adapter repeats its restart message"
    !adapter[a].complete & !plane_full()
  ==>
  begin
    send_restart(a, false);
  end;

  rule "adapter sends a data cell"
    adapter[a].complete & data_left > 0 & !plane_full()
  ==>
  var message: message_t;
  begin
    data_left := data_left - 1;
    undefine message;
    message.source := a;
    message.restart := false;
    message.number := adapter[a].number;
    message.echo := adapter[a].peer_number;
    message.source_life := adapter[a].life;
    message.target_life := adapter[a].peer_life;
    place(message);
  end;
end;

ruleset s: slot_t; copy: boolean do
  rule "adapter receives a message"
    !isundefined(plane[s].source) & (!copy | faults_left > 0)
  ==>
  var message: message_t;
  var b: adapter_t;
  var stale: boolean;
  begin
    message := plane[s];
    if copy then
      faults_left := faults_left - 1;
    else
      undefine plane[s];
    end;
    b := peer(message.source);
    alias receiver: adapter[b] do
      if message.restart then
        stale := false;
        if isundefined(receiver.peer_number)
           | message.number != receiver.peer_number
           & !ahead(receiver.peer_number, message.number) then
          receiver.peer_number := message.number;
          receiver.peer_life := message.source_life;
          receiver.complete := false;
        elsif ahead(receiver.peer_number, message.number) then
          stale := true;
        end;
        if !stale then
          if !isundefined(message.echo) & message.echo = receiver.number
             & receiver.peer_number = message.number then
            receiver.complete := true;
          end;
          if !message.answer & !plane_full() then
            send_restart(b, true);
          end;
        end;
      elsif NO_EPOCH = 1
            | !isundefined(receiver.peer_number)
            & message.number = receiver.peer_number & message.echo = receiver.number then
        assert !isundefined(receiver.peer_life)
             & message.source_life = receiver.peer_life & message.target_life = receiver.life
          "cell of another epoch accepted";
      end;
    end;
  end;

  rule "plane loses a message"
    !isundefined(plane[s].source) & faults_left > 0
  ==>
  begin
    faults_left := faults_left - 1;
    undefine plane[s];
  end;
end;

invariant "a complete handshake knows the peer's present number"
  forall a: adapter_t do
    adapter[a].complete & adapter[peer(a)].complete ->
      adapter[a].peer_number = adapter[peer(a)].number
  end;

liveness "both handshakes complete"
  forall a: adapter_t do
    adapter[a].complete & adapter[a].peer_number = adapter[peer(a)].number
  end;
