-- secured PDUs of one channel, message by message

const
  NUM_PDU: 3;
  DEPTH: 3;
  NUM_ROUTE: 2;
  WINDOW: 2;
  VMAX: 20;
  TAU: 1;
  TMAX: 1;
  SMAX: 3;
  NUM_GEN: 4;
  MAX_INIT: 1;

type
  route_t: 0..NUM_ROUTE-1;
  slot_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  pdu_t: 0..NUM_PDU-1;
  sent_t: 0..NUM_PDU;
  value_t: 0..VMAX;
  time_t: 0..TMAX;
  stime_t: 0..SMAX;
  gen_t: 0..NUM_GEN-1;
  outcome_t: enum {ACCEPT, DROP_FRAME, DROP_REPLACED, DROP_RATE, DROP_FRESH, DROP_MAC, REPLAY};

  entry_t: record
    pdu: pdu_t;
    route: route_t;
    sent: value_t;
    forged: boolean;
    big: boolean;
    stamp: time_t;
    gen: gen_t;
    has_pdu: boolean;
    has_end: boolean;
    frame_bad: boolean;
    predicted: boolean;
    ref: value_t;
    cand: value_t;
    usable: boolean;
    mac_ok: boolean;
    replays: 0..MAX_INIT+1;
  end;

var
  -- ingress side
  sent_count: sent_t;
  frame_open: boolean;
  frame_left: 0..2;
  pdu_left: 0..2;
  counter: array[route_t] of value_t;
  now: time_t;
  inits: 0..MAX_INIT;
  table_gen: array[route_t] of gen_t;

  -- reorder queue
  queue: array[slot_t] of entry_t;
  head: slot_t;
  count: count_t;

  -- committed route state
  fresh: array[route_t] of value_t;
  stime: array[route_t] of stime_t;
  gen: array[route_t] of gen_t;

  -- sequential reference
  ref_fresh: array[route_t] of value_t;
  ref_stime: array[route_t] of stime_t;
  ref_gen: array[route_t] of gen_t;
  last_accept: array[route_t] of value_t;
  outcomes: array[pdu_t] of 0..2;

function fresh_bits(route: route_t): 0..2;
begin
  if route = 0 then return 2; else return 0; end;
end;

function span(bits: 0..2): 1..4;
begin
  if bits = 0 then return 1; elsif bits = 1 then return 2; else return 4; end;
end;

function low_bits(value: value_t; bits: 0..2): 0..3;
begin
  return value % span(bits);
end;

-- hardware form: splice the received bits into the reference
function splice(reference: value_t; received: 0..3; bits: 0..2): value_t;
var base: 0..VMAX+4;
begin
  base := reference - reference % span(bits) + received;
  if base <= reference then base := base + span(bits); end;
  return base;
end;

-- definition: the smallest value above the committed one with the received bits
function search(committed: value_t; received: 0..3; bits: 0..2): value_t;
var value: 0..VMAX+4;
begin
  value := committed + 1;
  while low_bits(value, bits) != received do value := value + 1; end;
  return value;
end;

function slot_of(position: count_t): slot_t;
begin
  return (head + position) % DEPTH;
end;

-- rate time after a backward step: a stored time beyond t + tau is taken as t
function rate_base(stored: stime_t; stamp: time_t): stime_t;
begin
  if stored > stamp + TAU then return stamp; else return stored; end;
end;

-- Freshness matters only relative to the committed value and modulo the span
-- of the received bits, so every value of a route is moved down by whole
-- spans as far as the smallest allows.
procedure normalize(route: route_t);
var low: value_t;
var shift: value_t;
var slot: slot_t;
begin
  low := counter[route];
  if fresh[route] < low then low := fresh[route]; end;
  if !isundefined(last_accept[route]) then
    if last_accept[route] < low then low := last_accept[route]; end;
  end;
  for p: 0..DEPTH-1 do
    if p < count then
      slot := slot_of(p);
      if queue[slot].route = route then
        if queue[slot].sent < low then low := queue[slot].sent; end;
        if queue[slot].predicted then
          if queue[slot].cand < low then low := queue[slot].cand; end;
          if queue[slot].ref < low then low := queue[slot].ref; end;
        end;
      end;
    end;
  end;
  shift := low - low % span(fresh_bits(route));
  if shift > 0 then
    counter[route] := counter[route] - shift;
    fresh[route] := fresh[route] - shift;
    ref_fresh[route] := ref_fresh[route] - shift;
    if !isundefined(last_accept[route]) then last_accept[route] := last_accept[route] - shift; end;
    for p: 0..DEPTH-1 do
      if p < count then
        slot := slot_of(p);
        if queue[slot].route = route then
          queue[slot].sent := queue[slot].sent - shift;
          if queue[slot].predicted then
            queue[slot].cand := queue[slot].cand - shift;
            queue[slot].ref := queue[slot].ref - shift;
          end;
        end;
      end;
    end;
  end;
end;

-- value an entry passes to the next PDU of its route: its candidate when
-- usable, else its own reference
function next_value(e: entry_t): value_t;
begin
  if e.usable then return e.cand; else return e.ref; end;
end;

-- reference service: chained to the youngest older PDU of the route, whose
-- value for the next PDU is the reference, else the committed value; the
-- MAC engine answers before the entry can commit
procedure predict(position: count_t);
var slot: slot_t;
var route: route_t;
var reference: value_t;
begin
  slot := slot_of(position);
  route := queue[slot].route;
  reference := fresh[route];
  for q: 0..DEPTH-1 do
    if q < position then
      if queue[slot_of(q)].route = route then
        if !queue[slot_of(q)].predicted then error "older PDU of the route not predicted"; end;
        reference := next_value(queue[slot_of(q)]);
      end;
    end;
  end;
  queue[slot].ref := reference;
  queue[slot].cand := splice(reference, low_bits(queue[slot].sent, fresh_bits(route)), fresh_bits(route));
  queue[slot].usable := queue[slot].cand - reference <= WINDOW;
  queue[slot].mac_ok := !queue[slot].forged & queue[slot].cand = queue[slot].sent;
  queue[slot].predicted := true;
end;

-- sequential outcome, from the definition alone
function reference_outcome(e: entry_t): outcome_t;
var value: value_t;
var stored: stime_t;
begin
  if e.frame_bad then return DROP_FRAME; end;
  if e.gen != ref_gen[e.route] then return DROP_REPLACED; end;
  if e.big then return DROP_RATE; end;
  stored := ref_stime[e.route];
  if stored > e.stamp + TAU then stored := e.stamp; end;
  if !(stored <= e.stamp + TAU - 1) then return DROP_RATE; end;
  value := search(ref_fresh[e.route], low_bits(e.sent, fresh_bits(e.route)), fresh_bits(e.route));
  if value - ref_fresh[e.route] > WINDOW then return DROP_FRESH; end;
  if e.forged | value != e.sent then return DROP_MAC; end;
  return ACCEPT;
end;

procedure reference_commit(e: entry_t; outcome: outcome_t);
var stored: stime_t;
begin
  if outcome = ACCEPT then
    stored := ref_stime[e.route];
    if stored > e.stamp + TAU then stored := e.stamp; end;
    if stored > e.stamp then ref_stime[e.route] := stored + 1; else ref_stime[e.route] := e.stamp + 1; end;
    ref_fresh[e.route] := search(ref_fresh[e.route], low_bits(e.sent, fresh_bits(e.route)), fresh_bits(e.route));
  end;
end;

startstate "reset"
begin
  sent_count := 0;
  frame_open := false;
  frame_left := 0;
  pdu_left := 0;
  now := 0;
  inits := 0;
  head := 0;
  count := 0;
  for r: route_t do
    counter[r] := 0;
    table_gen[r] := 0;
    fresh[r] := 0;
    stime[r] := 0;
    gen[r] := 0;
    ref_fresh[r] := 0;
    ref_stime[r] := 0;
    ref_gen[r] := 0;
    undefine last_accept[r];
  end;
  for p: pdu_t do outcomes[p] := 0; end;
  for s: slot_t do undefine queue[s]; end;
end;

-- ingress: a frame of one or two PDUs with one stamp; between frames the
-- time may step forward or back
ruleset size: 1..2; step: boolean do
  rule "frame"
    !frame_open & sent_count + size <= NUM_PDU
  ==>
  begin
    frame_open := true;
    frame_left := size;
    if step then now := TMAX - now; end;
  end;
end;

-- the key allocates the next entry and takes its lookup result with the
-- route generation of the table; kind: 0 next value, 1 one value skipped,
-- 2 far ahead, 3 next value with a damaged MAC, 4 next value at a cost
-- above the burst, 5 the last value sent again
ruleset route: route_t; kind: 0..5 do
  rule "key"
    frame_open & frame_left > 0 & count < DEPTH
  ==>
  var slot: slot_t;
  begin
    slot := slot_of(count);
    if !isundefined(queue[slot].pdu) then error "key into an occupied entry"; end;
    queue[slot].pdu := sent_count;
    queue[slot].route := route;
    switch kind
      case 1: queue[slot].sent := counter[route] + 2;
      case 2: queue[slot].sent := counter[route] + WINDOW + 2;
      case 5: queue[slot].sent := counter[route];
      else queue[slot].sent := counter[route] + 1;
    end;
    counter[route] := queue[slot].sent;
    queue[slot].forged := kind = 3;
    queue[slot].big := kind = 4;
    queue[slot].stamp := now;
    queue[slot].gen := table_gen[route];
    queue[slot].has_pdu := false;
    queue[slot].has_end := false;
    queue[slot].predicted := false;
    queue[slot].replays := 0;
    count := count + 1;
    sent_count := sent_count + 1;
    frame_left := frame_left - 1;
    pdu_left := pdu_left + 1;
    normalize(route);
  end;
end;

-- the PDU message completes the oldest entry without one, whose data the
-- reference service then predicts
rule "pdu"
  pdu_left > 0
==>
var found: boolean;
begin
  pdu_left := pdu_left - 1;
  found := false;
  for p: 0..DEPTH-1 do
    if !found & p < count then
      if !queue[slot_of(p)].has_pdu then
        if queue[slot_of(p)].has_end then error "PDU message for a closed entry"; end;
        queue[slot_of(p)].has_pdu := true;
        predict(p);
        found := true;
      end;
    end;
  end;
  if !found then error "PDU message with no entry waiting for it"; end;
end;

-- the end message closes every entry that had its key; each of them must
-- have had its PDU message
ruleset bad: boolean do
  rule "end"
    frame_open & frame_left = 0 & pdu_left = 0
  ==>
  begin
    for p: 0..DEPTH-1 do
      if p < count then
        if !queue[slot_of(p)].has_end then
          if !queue[slot_of(p)].has_pdu then error "end message before a PDU message"; end;
          queue[slot_of(p)].has_end := true;
          queue[slot_of(p)].frame_bad := bad;
        end;
      end;
    end;
    frame_open := false;
  end;
end;

-- commit of the head
rule "commit"
  count > 0 & queue[head].has_end
==>
var e: entry_t;
var outcome: outcome_t;
var expected: outcome_t;
var base: stime_t;
var committed: value_t;
var bits: 0..2;
var slot: slot_t;
begin
  e := queue[head];
  if !e.has_pdu | !e.predicted then error "commit of an entry without its data"; end;
  bits := fresh_bits(e.route);
  committed := fresh[e.route];
  base := rate_base(stime[e.route], e.stamp);

  if e.frame_bad then outcome := DROP_FRAME;
  elsif e.gen != gen[e.route] then outcome := DROP_REPLACED;
  elsif e.big then outcome := DROP_RATE;
  elsif base + 1 > e.stamp + TAU then outcome := DROP_RATE;
  elsif !(e.cand <= committed + span(bits) & committed < e.cand) then outcome := REPLAY;
  elsif e.cand - committed > WINDOW then outcome := DROP_FRESH;
  elsif !e.mac_ok then outcome := DROP_MAC;
  else outcome := ACCEPT;
  end;

  if outcome = REPLAY then
    -- the head stays and is recomputed against the committed value; only
    -- an init of its route can make it replay again
    assert e.replays <= MAX_INIT "replay does not settle";
    queue[head].replays := e.replays + 1;
    queue[head].ref := committed;
    queue[head].cand := splice(committed, low_bits(e.sent, bits), bits);
    queue[head].usable := queue[head].cand - committed <= WINDOW;
    queue[head].mac_ok := !e.forged & queue[head].cand = e.sent;
    -- the younger PDUs of the route are predicted again, oldest first, each
    -- chained to the one before
    for q: 1..DEPTH-1 do
      if q < count then
        slot := slot_of(q);
        if queue[slot].route = e.route & queue[slot].predicted then
          queue[slot].predicted := false;
          undefine queue[slot].ref;
          undefine queue[slot].cand;
          undefine queue[slot].usable;
          undefine queue[slot].mac_ok;
        end;
      end;
    end;
    for p: 1..DEPTH-1 do
      if p < count then
        if queue[slot_of(p)].has_pdu & !queue[slot_of(p)].predicted then predict(p); end;
      end;
    end;
  else
    expected := reference_outcome(e);
    assert outcome = expected "outcome differs from the sequential definition";
    assert outcomes[e.pdu] = 0 "second outcome for a PDU";
    outcomes[e.pdu] := 1;
    reference_commit(e, expected);

    if outcome = ACCEPT then
      if !isundefined(last_accept[e.route]) then
        assert e.cand > last_accept[e.route] "accepted freshness does not increase";
      end;
      last_accept[e.route] := e.cand;
      fresh[e.route] := e.cand;
      if base < e.stamp then base := e.stamp; end;
      stime[e.route] := base + 1;
    end;

    -- a drop marks no other PDU: the commit check replays any whose result
    -- does not stand
    undefine queue[head];
    head := (head + 1) % DEPTH;
    count := count - 1;
    normalize(e.route);
  end;
end;

-- route replacement: a state init between two commits, the table entry
-- rewritten later; a rollback init also leaves the rate time ahead
ruleset route: route_t; rollback: boolean do
  rule "init"
    inits < MAX_INIT
  ==>
  begin
    inits := inits + 1;
    gen[route] := (gen[route] + 1) % NUM_GEN;
    ref_gen[route] := gen[route];
    if rollback then fresh[route] := 0; else fresh[route] := counter[route]; end;
    ref_fresh[route] := fresh[route];
    if rollback then stime[route] := SMAX; else stime[route] := 0; end;
    ref_stime[route] := stime[route];
    undefine last_accept[route];
    normalize(route);
  end;
end;

ruleset route: route_t do
  rule "table"
    table_gen[route] != gen[route]
  ==>
  begin
    table_gen[route] := gen[route];
  end;
end;

rule "finished"
  sent_count = NUM_PDU & !frame_open & count = 0
  & forall r: route_t do table_gen[r] = gen[r] endforall
==>
begin
end;

invariant "every PDU has exactly one outcome at the end"
  (sent_count = NUM_PDU & !frame_open & count = 0)
  -> forall p: pdu_t do outcomes[p] = 1 endforall;

invariant "committed state matches the sequential reference"
  forall r: route_t do fresh[r] = ref_fresh[r] & stime[r] = ref_stime[r] & gen[r] = ref_gen[r] endforall;
