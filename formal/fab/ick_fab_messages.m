-- =============================================================================
-- ick_fab_messages.m : message model of the fabric flow protocol
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  WINDOW      : 2;
  COUNT_MOD   : 8;
  COUNT_HALF  : 4;
  NUMBER_MOD  : 4;
  NUMBER_HALF : 2;
  PLACES      : 2;
  BACKLOG_MAX : 1;

  -- Resets and peer disables in one run, together and over both nodes
  FAULTS_MAX  : 1;

  -- The quiet time exceeds two fabric delays. With false it exceeds one.
  ROUND_TRIP  : true;

  -- Both data flows, or only the flow from node 0 to node 1
  BOTH_FLOWS  : false;

  -- Faults can stop, for the liveness check. With false they never stop.
  FAULTS_STOP : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  Node      : 0 .. 1;
  Count     : 0 .. COUNT_MOD - 1;
  Number    : 0 .. NUMBER_MOD - 1;
  Backlog   : 0 .. BACKLOG_MAX;
  Slot      : 0 .. WINDOW - 1;
  Grant     : 1 .. WINDOW;
  Place     : scalarset (PLACES);
  Kind      : enum { DATA, CREDIT, STATUS };
  TxState   : enum { TX_DOWN, TX_INIT, TX_WAIT, TX_UP };
  RxState   : enum { RX_DOWN, RX_UP };

  -- Age of a message against the last quiet event of one node: sent before
  -- it, or sent before a message of the first kind arrived (so within one
  -- fabric delay after it).
  Age       : enum { FRESH, BEFORE_EVENT, WITHIN_DELAY };

  -- DATA: number is the sequence number. CREDIT: number is the limit, base
  -- is set with ACK. STATUS: number is the status number, sent and backlog
  -- are set, flag is INIT. Fields a kind does not use stay undefined.
  Message : record
    kind    : Kind;
    number  : Count;
    base    : Count;
    backlog : Backlog;
    flag    : boolean;
    resync  : boolean;
    -- ghost: flow generation of the sender, age against each node's quiet
    gen     : 0 .. 1;
    age     : array [Node] of Age;
  end;

  Sender : record
    state   : TxState;
    limit   : Count;
    sent    : Count;
    number  : Number;
    backlog : Backlog;
    gen     : 0 .. 1;
  end;

  Receiver : record
    state       : RxState;
    expected    : Count;
    granted     : Count;
    freed       : Count;
    sent        : Count;
    last_number : Number;
    backlog     : Backlog;
    stored      : array [Slot] of boolean;
    resync_due  : boolean;
    -- ghost: generation of the INIT taken last
    gen         : 0 .. 1;
  end;

  NodeState : record
    active       : boolean;
    peer_enabled : boolean;
    tx           : Sender;
    rx           : Receiver;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  node        : array [Node] of NodeState;
  -- in flight towards each node, over all links of that direction
  fabric      : array [Node] of array [Place] of Message;
  faults_on   : boolean;
  faults_left : 0 .. FAULTS_MAX;

-- -----------------------------------------------------------------------------
-- Count arithmetic
-- -----------------------------------------------------------------------------
function distance (a : Count; b : Count) : Count;
begin
  return (a + COUNT_MOD - b) % COUNT_MOD;
end;

function newer (a : Count; b : Count) : boolean;
begin
  return distance(a, b) >= 1 & distance(a, b) <= COUNT_HALF;
end;

-- Status numbers have a range of their own.
function newer_number (a : Number; b : Number) : boolean;
begin
  return (a + NUMBER_MOD - b) % NUMBER_MOD >= 1
         & (a + NUMBER_MOD - b) % NUMBER_MOD <= NUMBER_HALF;
end;

function plus (a : Count; n : 0 .. WINDOW) : Count;
begin
  return (a + n) % COUNT_MOD;
end;

function peer (n : Node) : Node;
begin
  return 1 - n;
end;

-- The flow into node n is modelled.
function flow_on (n : Node) : boolean;
begin
  return BOTH_FLOWS | n = 1;
end;

-- -----------------------------------------------------------------------------
-- Fabric
-- -----------------------------------------------------------------------------
function has_room (dest : Node) : boolean;
begin
  for p : Place do
    if isundefined(fabric[dest][p].kind) then
      return true;
    end;
  end;
  return false;
end;

procedure place_message (dest : Node; m : Message);
var
  done : boolean;
begin
  done := false;
  for p : Place do
    if !done & isundefined(fabric[dest][p].kind) then
      fabric[dest][p] := m;
      done := true;
    end;
  end;
  assert done "message sent without room";
end;

-- A quiet time has run out once no message of either direction that is old
-- against it is still in the fabric.
function old_in_flight (n : Node) : boolean;
begin
  for dest : Node do
    for p : Place do
      if !isundefined(fabric[dest][p].kind) then
        if fabric[dest][p].age[n] != FRESH then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

procedure start_quiet (n : Node);
begin
  for dest : Node do
    for p : Place do
      if !isundefined(fabric[dest][p].kind) then
        fabric[dest][p].age[n] := BEFORE_EVENT;
      end;
    end;
  end;
end;

-- A message sent before a quiet event has arrived, so everything in flight
-- now, replies included, was sent within one fabric delay of that event.
procedure age_on_arrival (m : Message);
begin
  for q : Node do
    if ROUND_TRIP & m.age[q] = BEFORE_EVENT then
      for dest : Node do
        for p : Place do
          if !isundefined(fabric[dest][p].kind) then
            if fabric[dest][p].age[q] = FRESH then
              fabric[dest][p].age[q] := WITHIN_DELAY;
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- Delay bound: the fabric delivers or drops a message before its flow's
-- count has moved half the count range on. A count moves to next only while
-- every message towards the node whose field of this kind holds that count
-- stays less than half the range behind.
function within_delay (dest : Node; k : Kind; next : Count) : boolean;
begin
  for p : Place do
    if !isundefined(fabric[dest][p].kind) & fabric[dest][p].kind = k then
      if !isundefined(fabric[dest][p].number) then
        if k = STATUS then
          if (next + NUMBER_MOD - fabric[dest][p].number) % NUMBER_MOD >= NUMBER_HALF then
            return false;
          end;
        elsif distance(next, fabric[dest][p].number) >= COUNT_HALF then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- The receiver's flow and its sender's flow come from one INIT.
function same_flow (n : Node) : boolean;
begin
  return (node[peer(n)].tx.state = TX_WAIT | node[peer(n)].tx.state = TX_UP)
         & node[peer(n)].tx.gen = node[n].rx.gen;
end;

-- -----------------------------------------------------------------------------
-- Messages
-- -----------------------------------------------------------------------------
procedure send_data (n : Node);
var
  m : Message;
begin
  undefine m;
  m.kind := DATA;
  m.number := node[n].tx.sent;
  m.gen := node[n].tx.gen;
  for q : Node do m.age[q] := FRESH; end;
  place_message(peer(n), m);
end;

procedure send_status (n : Node; init : boolean);
var
  m : Message;
begin
  undefine m;
  m.kind := STATUS;
  m.number := node[n].tx.number;
  if !init then
    m.base := node[n].tx.sent;
  end;
  m.backlog := node[n].tx.backlog;
  m.flag := init;
  m.gen := node[n].tx.gen;
  for q : Node do m.age[q] := FRESH; end;
  place_message(peer(n), m);
  node[n].tx.number := (node[n].tx.number + 1) % NUMBER_MOD;
end;

procedure send_credit (n : Node; ack : boolean; resync : boolean);
var
  m : Message;
begin
  undefine m;
  m.kind := CREDIT;
  m.flag := ack;
  m.resync := resync;
  for q : Node do m.age[q] := FRESH; end;
  if !resync then
    m.number := node[n].rx.granted;
  end;
  if ack then
    m.base := node[n].rx.expected;
  end;
  place_message(peer(n), m);
end;

-- -----------------------------------------------------------------------------
-- Flow changes
-- -----------------------------------------------------------------------------
procedure sender_down (n : Node);
begin
  if node[n].tx.state != TX_DOWN then
    node[n].tx.state := TX_DOWN;
    start_quiet(n);
  end;
  -- unused until an ACK sets them
  undefine node[n].tx.limit;
  undefine node[n].tx.sent;
end;

-- Stored cells are dropped and counted as restart drops; expected stays.
procedure flush_window (n : Node);
begin
  for s : Slot do
    if node[n].rx.stored[s] then
      node[n].rx.stored[s] := false;
    end;
  end;
end;

procedure receiver_down (n : Node);
begin
  flush_window(n);
  node[n].rx.state := RX_DOWN;
  node[n].rx.resync_due := false;
end;

-- A reset restarts the counts at zero. Neither zero nor the status number is
-- varied against the messages in flight, because none of them outlives the
-- quiet time and the receiver flow stays down until the next INIT.
procedure reset_node (n : Node);
begin
  receiver_down(n);
  sender_down(n);
  start_quiet(n);
  node[n].active := false;
  node[n].tx.number := node[peer(n)].rx.last_number;
  node[n].rx.expected := 0;
  node[n].rx.granted := 0;
  node[n].rx.last_number := 0;
end;

-- Ages against node n are read only while one of its quiet times runs, and
-- every quiet time starts by marking all messages in flight as old.
function quiet_pending (n : Node) : boolean;
begin
  return !node[n].active
         | (flow_on(peer(n)) & (node[n].tx.state = TX_DOWN | node[n].tx.state = TX_WAIT));
end;

-- -----------------------------------------------------------------------------
-- Relative counts
-- -----------------------------------------------------------------------------
-- The protocol only compares counts of one flow with each other, so each
-- flow's cell counts are kept relative to the receiver's expected number and
-- its status numbers relative to the last one the receiver took.
function less (a : Count; offset : Count) : Count;
begin
  return (a + COUNT_MOD - offset) % COUNT_MOD;
end;

procedure normalize ();
var
  offset        : Count;
  number_offset : Number;
  stored        : array [Slot] of boolean;
begin
  for n : Node do
    offset := node[n].rx.expected;
    number_offset := node[n].rx.last_number;

    -- Slots follow their sequence numbers
    for s : Slot do
      stored[s] := node[n].rx.stored[(s + offset) % WINDOW];
    end;
    node[n].rx.stored := stored;

    -- Receiver and sender
    node[n].rx.expected := less(node[n].rx.expected, offset);
    node[n].rx.granted := less(node[n].rx.granted, offset);
    if node[n].rx.state = RX_DOWN then
      undefine node[n].rx.freed;
      undefine node[n].rx.sent;
      undefine node[n].rx.backlog;
    else
      node[n].rx.freed := less(node[n].rx.freed, offset);
      node[n].rx.sent := less(node[n].rx.sent, offset);
    end;
    node[n].rx.last_number := 0;
    if !isundefined(node[peer(n)].tx.sent) then
      node[peer(n)].tx.sent := less(node[peer(n)].tx.sent, offset);
      node[peer(n)].tx.limit := less(node[peer(n)].tx.limit, offset);
    end;
    node[peer(n)].tx.number := (node[peer(n)].tx.number + NUMBER_MOD - number_offset) % NUMBER_MOD;

    -- Messages of the flow
    for p : Place do
      if !isundefined(fabric[n][p].kind) then
        if fabric[n][p].kind = DATA then
          fabric[n][p].number := less(fabric[n][p].number, offset);
        elsif fabric[n][p].kind = STATUS then
          fabric[n][p].number := (fabric[n][p].number + NUMBER_MOD - number_offset) % NUMBER_MOD;
          if !isundefined(fabric[n][p].base) then
            fabric[n][p].base := less(fabric[n][p].base, offset);
          end;
        end;
      end;
      if !isundefined(fabric[peer(n)][p].kind) then
        if fabric[peer(n)][p].kind = CREDIT then
          if !isundefined(fabric[peer(n)][p].number) then
            fabric[peer(n)][p].number := less(fabric[peer(n)][p].number, offset);
          end;
          if !isundefined(fabric[peer(n)][p].base) then
            fabric[peer(n)][p].base := less(fabric[peer(n)][p].base, offset);
          end;
        end;
      end;
    end;
  end;

  -- Idle ages
  for q : Node do
    if !quiet_pending(q) then
      for dest : Node do
        for p : Place do
          if !isundefined(fabric[dest][p].kind) then
            fabric[dest][p].age[q] := FRESH;
          end;
        end;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Arrivals
-- -----------------------------------------------------------------------------
procedure receive_data (n : Node; m : Message);
var
  d    : Count;
  slot : Slot;
begin
  if node[n].active & node[n].rx.state = RX_DOWN & flow_on(n) then
    node[n].rx.resync_due := true;
  elsif node[n].active & node[n].rx.state = RX_UP then
    assert m.gen = node[n].rx.gen "cell of an earlier flow reached an up receiver";
    d := distance(m.number, node[n].rx.expected);
    slot := m.number % WINDOW;
    if d < WINDOW then
      assert !node[n].rx.stored[slot] "DUPLICATE arrival";
      node[n].rx.stored[slot] := true;
    elsif d < COUNT_HALF then
      error "OUT_OF_WINDOW arrival";
    end;
  end;
end;

procedure receive_status (n : Node; m : Message);
begin
  if !node[n].active then
    -- dropped while quiet
  elsif m.flag then
    if node[n].peer_enabled then
      flush_window(n);
      node[n].rx.freed := node[n].rx.expected;
      node[n].rx.sent := node[n].rx.expected;
      node[n].rx.last_number := m.number;
      node[n].rx.backlog := m.backlog;
      node[n].rx.state := RX_UP;
      node[n].rx.resync_due := false;
      node[n].rx.gen := m.gen;
      -- A reply that finds its direction full is lost, as in the fabric.
      if has_room(peer(n)) then
        send_credit(n, true, false);
      end;
    end;
  elsif node[n].rx.state = RX_DOWN then
    node[n].rx.resync_due := true;
  elsif node[n].rx.state = RX_UP then
    assert m.gen = node[n].rx.gen "STATUS of an earlier flow reached an up receiver";
    if newer_number(m.number, node[n].rx.last_number) then
      assert newer_number(m.number, node[n].rx.last_number)
             "receiver took a STATUS older than the one it took before";
      node[n].rx.sent := m.base;
      node[n].rx.backlog := m.backlog;
      node[n].rx.last_number := m.number;
    end;
  end;
end;

procedure receive_credit (n : Node; m : Message);
begin
  if !node[n].active then
    -- dropped while quiet
  elsif m.resync then
    if node[n].tx.state = TX_UP then
      sender_down(n);
    end;
  elsif m.flag & (node[n].tx.state = TX_INIT | node[n].tx.state = TX_WAIT) then
    if node[n].tx.state = TX_INIT then
      node[n].tx.state := TX_WAIT;
      start_quiet(n);
    end;
    node[n].tx.sent := m.base;
    node[n].tx.limit := m.number;
  elsif node[n].tx.state = TX_WAIT | node[n].tx.state = TX_UP then
    if newer(m.number, node[n].tx.limit) then
      node[n].tx.limit := m.number;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------
startstate "both nodes after reset"
  undefine fabric;
  for n : Node do
    undefine node[n];
    node[n].peer_enabled := true;
    node[n].tx.backlog := 0;
    node[n].tx.gen := 0;
    node[n].rx.gen := 0;
    for s : Slot do
      node[n].rx.stored[s] := false;
    end;
    node[n].tx.state := TX_DOWN;
    node[n].rx.last_number := 0;
  end;
  for n : Node do
    reset_node(n);
  end;
  faults_on := true;
  faults_left := FAULTS_MAX;
end;

-- -----------------------------------------------------------------------------
-- Rules of each node
-- -----------------------------------------------------------------------------
ruleset n : Node do

  -- Upstream queue
  rule "upstream queues a cell"
    flow_on(peer(n)) &
    (node[n].tx.backlog < BACKLOG_MAX)
  ==>
    node[n].tx.backlog := node[n].tx.backlog + 1;
    normalize();
  end;

  -- Node quiet
  rule "node quiet time runs out"
    !node[n].active & !old_in_flight(n)
  ==>
    node[n].active := true;
    normalize();
  end;

  -- Sender flow
  rule "sender enters INIT"
    flow_on(peer(n)) &
    (node[n].tx.state = TX_DOWN & node[n].active & node[n].peer_enabled
    & !old_in_flight(n))
  ==>
    node[n].tx.state := TX_INIT;
    node[n].tx.gen := 1 - node[n].tx.gen;
    normalize();
  end;

  rule "sender sends STATUS with INIT"
    flow_on(peer(n)) &
    (node[n].tx.state = TX_INIT & has_room(peer(n))
    & within_delay(peer(n), STATUS, node[n].tx.number))
  ==>
    send_status(n, true);
    normalize();
  end;

  rule "sender sends STATUS"
    flow_on(peer(n)) &
    ((node[n].tx.state = TX_WAIT | node[n].tx.state = TX_UP) & has_room(peer(n))
    & within_delay(peer(n), STATUS, node[n].tx.number))
  ==>
    send_status(n, false);
    normalize();
  end;

  rule "sender enters UP"
    flow_on(peer(n)) &
    (node[n].tx.state = TX_WAIT & !old_in_flight(n))
  ==>
    node[n].tx.state := TX_UP;
    normalize();
  end;

  rule "sender sends DATA"
    flow_on(peer(n)) &
    (node[n].tx.state = TX_UP & newer(node[n].tx.limit, node[n].tx.sent)
    & node[n].tx.backlog > 0 & has_room(peer(n))
    & within_delay(peer(n), DATA, plus(node[n].tx.sent, 1)))
  ==>
    send_data(n);
    node[n].tx.sent := plus(node[n].tx.sent, 1);
    node[n].tx.backlog := node[n].tx.backlog - 1;
    normalize();
  end;

  -- Credit scheduler: any size up to the room and the demand stands for the
  -- quantum, the weights and the rate bucket.
  ruleset g : Grant do
    rule "receiver grants credit"
      flow_on(n) &
      (node[n].rx.state = RX_UP
      & g + distance(node[n].rx.granted, node[n].rx.freed) <= WINDOW
      & g + distance(node[n].rx.granted, node[n].rx.sent) <= node[n].rx.backlog
      & within_delay(peer(n), CREDIT, plus(node[n].rx.granted, g)))
    ==>
      node[n].rx.granted := plus(node[n].rx.granted, g);
      normalize();
    end;
  end;

  -- Covers the CREDIT after a grant and the refresh of an up flow.
  rule "receiver sends CREDIT"
    flow_on(n) &
    (node[n].rx.state = RX_UP & has_room(peer(n)))
  ==>
    send_credit(n, false, false);
    normalize();
  end;

  -- RESYNC answers DATA or STATUS of a down flow. It can be sent any time
  -- later, which stands for the limit of one per refresh period.
  rule "receiver sends RESYNC"
    flow_on(n) &
    (node[n].rx.resync_due & has_room(peer(n)))
  ==>
    send_credit(n, false, true);
    node[n].rx.resync_due := false;
    normalize();
  end;

  -- Reorder window
  rule "receiver releases the head"
    flow_on(n) &
    (node[n].rx.state = RX_UP & node[n].rx.stored[node[n].rx.expected % WINDOW])
  ==>
    node[n].rx.stored[node[n].rx.expected % WINDOW] := false;
    node[n].rx.expected := plus(node[n].rx.expected, 1);
    node[n].rx.freed := node[n].rx.expected;
    normalize();
  end;

  -- The loss timeout is not timed, so the skipped cell can still arrive and
  -- is then STALE.
  rule "receiver skips a missing head"
    flow_on(n) &
    (node[n].rx.state = RX_UP & !node[n].rx.stored[node[n].rx.expected % WINDOW]
    & ((exists s : Slot do node[n].rx.stored[s] end)
       | newer(node[n].rx.sent, node[n].rx.expected)))
  ==>
    assert !same_flow(n) | newer(node[peer(n)].tx.sent, node[n].rx.expected)
           "receiver skipped a number its sender has not sent";
    node[n].rx.expected := plus(node[n].rx.expected, 1);
    node[n].rx.freed := node[n].rx.expected;
    normalize();
  end;

  -- Arrivals and loss
  ruleset p : Place do
    rule "message arrives"
      !isundefined(fabric[n][p].kind)
    ==>
    var
      m : Message;
    begin
      m := fabric[n][p];
      undefine fabric[n][p];
      switch m.kind
        case DATA:   receive_data(n, m);
        case STATUS: receive_status(n, m);
        case CREDIT: receive_credit(n, m);
      end;
      age_on_arrival(m);
      normalize();
    end;

    rule "fabric loses a message"
      faults_on & !isundefined(fabric[n][p].kind)
    ==>
      undefine fabric[n][p];
      normalize();
    end;
  end;

  -- Resets and configuration
  rule "node reset"
    faults_on & faults_left > 0
  ==>
    faults_left := faults_left - 1;
    reset_node(n);
    normalize();
  end;

  rule "peer disabled"
    faults_on & faults_left > 0 & node[n].peer_enabled
  ==>
    faults_left := faults_left - 1;
    node[n].peer_enabled := false;
    sender_down(n);
    receiver_down(n);
    normalize();
  end;

  rule "peer enabled"
    !node[n].peer_enabled
  ==>
    node[n].peer_enabled := true;
    normalize();
  end;

end;

rule "faults stop"
  FAULTS_STOP & faults_on
==>
  faults_on := false;
  faults_left := 0;
  normalize();
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "window at the receiver"
  forall n : Node do
    node[n].rx.state = RX_UP
    -> distance(node[n].rx.granted, node[n].rx.freed) <= WINDOW
  end;

-- The credit bound: sent <= limit, and never more credit than the window.
invariant "window at the sender"
  forall n : Node do
    node[n].tx.state = TX_UP | node[n].tx.state = TX_WAIT
    -> distance(node[n].tx.limit, node[n].tx.sent) <= WINDOW
  end;

-- Cells of the receiver's flow in flight are in the window or older than it.
invariant "cells in flight within the window"
  forall n : Node do
    forall p : Place do
      (node[n].rx.state = RX_UP & !isundefined(fabric[n][p].kind)
       & fabric[n][p].kind = DATA & fabric[n][p].gen = node[n].rx.gen)
      -> (distance(fabric[n][p].number, node[n].rx.freed) < WINDOW
          | distance(fabric[n][p].number, node[n].rx.freed) >= COUNT_HALF)
    end
  end;

-- From every state after the faults have stopped, each flow can reach a
-- state where its window head is stored and ready to leave.
liveness "flow into node 1 delivers again once faults stop"
  faults_on
  | (node[1].rx.state = RX_UP & node[1].rx.stored[node[1].rx.expected % WINDOW]);

liveness "flow into node 0 delivers again once faults stop"
  faults_on | !BOTH_FLOWS
  | (node[0].rx.state = RX_UP & node[0].rx.stored[node[0].rx.expected % WINDOW]);
