-- secured PDUs of one channel, cycle by cycle

const
  NUM_PDU: 3;
  DEPTH: 3;
  NUM_ROUTE: 2;
  WINDOW: 2;
  VMAX: 20;
  NUM_GEN: 4;
  MAX_INIT: 1;
  MAC_LAT: 2;
  PATIENCE: 12;

type
  route_t: 0..NUM_ROUTE-1;
  slot_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  pdu_t: 0..NUM_PDU-1;
  sent_t: 0..NUM_PDU;
  value_t: 0..VMAX;
  gen_t: 0..NUM_GEN-1;
  phase_t: enum {PREDICT, MAC_WAIT, READY, ISSUED};
  outcome_t: enum {ACCEPT, DROP_FRAME, DROP_REPLACED, DROP_FRESH, DROP_MAC, REPLAY};
  op_t: enum {OP_COMMIT, OP_INIT};

  entry_t: record
    pdu: pdu_t;
    route: route_t;
    sent: value_t;
    forged: boolean;
    frame_bad: boolean;
    gen: gen_t;
    phase: phase_t;
    ref: value_t;
    cand: value_t;
    usable: boolean;
    mac_ok: boolean;
    failed: boolean;
    tag: boolean;
  end;

  state_t: record
    fresh: value_t;
    gen: gen_t;
  end;

  -- an operation of the state pipeline, commit or init
  op_rec_t: record
    valid: boolean;
    op: op_t;
    slot: slot_t;
    route: route_t;
    init_fresh: value_t;
  end;

  mac_rec_t: record
    valid: boolean;
    slot: slot_t;
    tag: boolean;
    cand: value_t;
  end;

var
  -- ingress and software
  sent_count: sent_t;
  counter: array[route_t] of value_t;
  inits: 0..MAX_INIT;
  init_pending: boolean;
  init_route: route_t;
  init_fresh: value_t;
  table_gen: array[route_t] of gen_t;

  -- reorder queue
  queue: array[slot_t] of entry_t;
  head: slot_t;
  count: count_t;

  -- MAC engine, a fixed latency pipeline
  mac: array[0..MAC_LAT-1] of mac_rec_t;

  -- state pipeline: read in s3, modify in s4, write in s5, s6 kept for forwarding
  ram: array[route_t] of state_t;
  op_s3: op_rec_t;
  op_s4: op_rec_t;
  rdata_s4: state_t;
  forward_s5_s4: boolean;
  forward_s6_s4: boolean;
  valid_s5: boolean;
  route_s5: route_t;
  value_s5: state_t;
  valid_s6: boolean;
  route_s6: route_t;
  value_s6: state_t;

  -- sequential reference
  ref: array[route_t] of state_t;
  last_accept: array[route_t] of value_t;
  outcomes: array[pdu_t] of 0..2;
  waited: 0..PATIENCE;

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

function splice(reference: value_t; received: 0..3; bits: 0..2): value_t;
var base: 0..VMAX+4;
begin
  base := reference - reference % span(bits) + received;
  if base <= reference then base := base + span(bits); end;
  return base;
end;

-- value an entry passes to the next PDU of its route: its candidate when
-- usable, else its own reference
function next_value(e: entry_t): value_t;
begin
  if e.usable then return e.cand; else return e.ref; end;
end;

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

function position_of(slot: slot_t): count_t;
begin
  return (slot + DEPTH - head) % DEPTH;
end;

function reference_outcome(e: entry_t): outcome_t;
var value: value_t;
begin
  if e.frame_bad then return DROP_FRAME; end;
  if e.gen != ref[e.route].gen then return DROP_REPLACED; end;
  value := search(ref[e.route].fresh, low_bits(e.sent, fresh_bits(e.route)), fresh_bits(e.route));
  if value - ref[e.route].fresh > WINDOW then return DROP_FRESH; end;
  if e.forged | value != e.sent then return DROP_MAC; end;
  return ACCEPT;
end;

-- back to the reference service, its old prediction forgotten
procedure repredict(var e: entry_t);
begin
  e.phase := PREDICT;
  undefine e.ref;
  undefine e.cand;
  undefine e.usable;
  undefine e.mac_ok;
  e.failed := false;
end;

procedure clear_op(var op: op_rec_t);
begin
  undefine op;
  op.valid := false;
end;

startstate "reset"
begin
  sent_count := 0;
  inits := 0;
  init_pending := false;
  undefine init_route;
  undefine init_fresh;
  head := 0;
  count := 0;
  for r: route_t do
    counter[r] := 0;
    table_gen[r] := 0;
    ram[r].fresh := 0;
    ram[r].gen := 0;
    ref[r].fresh := 0;
    ref[r].gen := 0;
    undefine last_accept[r];
  end;
  for p: pdu_t do outcomes[p] := 0; end;
  waited := 0;
  for s: slot_t do undefine queue[s]; end;
  for i: 0..MAC_LAT-1 do undefine mac[i]; mac[i].valid := false; end;
  clear_op(op_s3);
  clear_op(op_s4);
  undefine rdata_s4;
  forward_s5_s4 := false;
  forward_s6_s4 := false;
  valid_s5 := false;
  undefine route_s5;
  undefine value_s5;
  valid_s6 := false;
  undefine route_s6;
  undefine value_s6;
end;

-- One rule is one clock cycle. Every stage works from the registers as they
-- were at the start of the cycle, so no bypass exists that is not written
-- out. arrive: 0 none, else 1 + route * 6 + kind with kind 0 next value,
-- 1 one value skipped, 2 far ahead, 3 damaged MAC, 4 frame error, 5 the
-- last value sent again. start: 0 none, 1 init to the sender value, 2 init
-- rolled back to 0.
ruleset arrive: 0..12; start: 0..2; start_route: route_t do
  rule "cycle"
    (arrive = 0 | (sent_count < NUM_PDU & count < DEPTH))
    & (start = 0 | (inits < MAX_INIT & !init_pending))
    & (start != 0 | start_route = 0)
  ==>
  var current: state_t;
  var next: state_t;
  var e: entry_t;
  var outcome: outcome_t;
  var expected: outcome_t;
  var replay: boolean;
  var retire: boolean;
  var head_slot: slot_t;
  var replay_cand: value_t;
  var committed: value_t;
  var bits: 0..2;
  var ram_before: array[route_t] of state_t;
  var out: mac_rec_t;
  var mac_busy: boolean;
  var found: boolean;
  var slot: slot_t;
  var route: route_t;
  var kind: 0..5;
  var reference: value_t;
  var issue_slot: slot_t;
  var issue: boolean;
  var old_s3: op_rec_t;
  var old_s4_valid: boolean;
  var old_s4_route: route_t;
  var old_s5_valid: boolean;
  var old_s5_route: route_t;
  var write_s5: boolean;
  var mac_out_ready: array[slot_t] of boolean;
  begin
    replay := false;
    retire := false;
    write_s5 := false;
    undefine head_slot;
    undefine replay_cand;
    undefine committed;
    ram_before := ram;
    old_s3 := op_s3;
    old_s4_valid := op_s4.valid;
    if op_s4.valid then old_s4_route := op_s4.route; else undefine old_s4_route; end;
    old_s5_valid := valid_s5;
    if valid_s5 then old_s5_route := route_s5; else undefine old_s5_route; end;

    -- modify stage, with the value forwarded from write or from the copy behind it
    if op_s4.valid then
      if forward_s5_s4 then current := value_s5;
      elsif forward_s6_s4 then current := value_s6;
      else current := rdata_s4;
      end;
      next := current;

      if op_s4.op = OP_INIT then
        next.gen := (current.gen + 1) % NUM_GEN;
        next.fresh := op_s4.init_fresh;
        ref[op_s4.route] := next;
        undefine last_accept[op_s4.route];
        write_s5 := true;
      else
        head_slot := op_s4.slot;
        assert count > 0 & position_of(head_slot) = 0 "commit of an entry that is not the head";
        e := queue[head_slot];
        bits := fresh_bits(e.route);
        committed := current.fresh;
        if e.frame_bad then outcome := DROP_FRAME;
        elsif e.gen != current.gen then outcome := DROP_REPLACED;
        elsif !(e.cand <= committed + span(bits) & committed < e.cand) then outcome := REPLAY;
        elsif e.cand - committed > WINDOW then outcome := DROP_FRESH;
        elsif !e.mac_ok then outcome := DROP_MAC;
        else outcome := ACCEPT;
        end;

        if outcome = REPLAY then
          replay := true;
          replay_cand := splice(committed, low_bits(e.sent, bits), bits);
        else
          expected := reference_outcome(e);
          assert outcome = expected "outcome differs from the sequential definition";
          assert outcomes[e.pdu] = 0 "second outcome for a PDU";
          outcomes[e.pdu] := 1;
          if outcome = ACCEPT then
            if !isundefined(last_accept[e.route]) then
              assert e.cand > last_accept[e.route] "accepted freshness does not increase";
            end;
            last_accept[e.route] := e.cand;
            next.fresh := e.cand;
            ref[e.route].fresh := e.cand;
          else
            assert next = current "a rejected PDU changes the route state";
          end;
          retire := true;
          write_s5 := true;
        end;
      end;
    end;

    -- write stage and the copy kept for forwarding
    if valid_s5 then ram[route_s5] := value_s5; end;
    valid_s6 := valid_s5;
    if valid_s5 then route_s6 := route_s5; value_s6 := value_s5; else undefine route_s6; undefine value_s6; end;
    valid_s5 := write_s5;
    if write_s5 then route_s5 := op_s4.route; value_s5 := next; else undefine route_s5; undefine value_s5; end;

    -- read stage: the ram returns the value before this cycle's write
    if old_s3.valid & !(replay & old_s3.op = OP_COMMIT) then
      op_s4 := old_s3;
      rdata_s4 := ram_before[old_s3.route];
      forward_s5_s4 := write_s5 & old_s4_route = old_s3.route;
      forward_s6_s4 := old_s5_valid & old_s5_route = old_s3.route;
    else
      clear_op(op_s4);
      undefine rdata_s4;
      forward_s5_s4 := false;
      forward_s6_s4 := false;
    end;

    -- retire the head; a drop marks no other PDU, the commit check replays
    -- any whose result does not stand
    if retire then
      undefine queue[head_slot];
      head := (head + 1) % DEPTH;
      count := count - 1;
    end;

    -- a replay keeps the PDU at the head, squashes the commit behind it and asks for a new MAC
    mac_busy := false;
    if replay then
      if old_s3.valid & old_s3.op = OP_COMMIT then queue[old_s3.slot].phase := READY; end;
      queue[head_slot].phase := MAC_WAIT;
      queue[head_slot].ref := committed;
      queue[head_slot].cand := replay_cand;
      queue[head_slot].usable := replay_cand - committed <= WINDOW;
      queue[head_slot].tag := !queue[head_slot].tag;
      queue[head_slot].mac_ok := false;
      queue[head_slot].failed := false;
      mac_busy := true;
      -- the younger PDUs of the route go back to the reference service, and
      -- a result still on its way for one of them is ignored by its tag
      for q: 1..DEPTH-1 do
        if q < count then
          slot := slot_of(q);
          if queue[slot].route = queue[head_slot].route & queue[slot].phase != PREDICT then
            repredict(queue[slot]);
          end;
        end;
      end;
    end;

    -- issue in queue order, one a cycle; a pending init goes first
    issue := false;
    undefine issue_slot;
    if init_pending then
      op_s3.valid := true;
      op_s3.op := OP_INIT;
      undefine op_s3.slot;
      op_s3.route := init_route;
      op_s3.init_fresh := init_fresh;
      init_pending := false;
      undefine init_route;
      undefine init_fresh;
    else
      found := false;
      for p: 0..DEPTH-1 do
        if !found & p < count then
          slot := slot_of(p);
          if queue[slot].phase != ISSUED then
            found := true;
            if queue[slot].phase = READY then
              issue := true;
              issue_slot := slot;
            end;
          end;
        end;
      end;
      if issue then
        queue[issue_slot].phase := ISSUED;
        op_s3.valid := true;
        op_s3.op := OP_COMMIT;
        op_s3.slot := issue_slot;
        op_s3.route := queue[issue_slot].route;
        undefine op_s3.init_fresh;
      else
        clear_op(op_s3);
      end;
    end;

    -- MAC engine: the result of the current request of an entry makes it ready
    out := mac[MAC_LAT - 1];
    for i: 0..MAC_LAT-2 do mac[MAC_LAT - 1 - i] := mac[MAC_LAT - 2 - i]; end;
    undefine mac[0];
    mac[0].valid := false;
    if out.valid then
      if position_of(out.slot) < count then
        if queue[out.slot].phase = MAC_WAIT & queue[out.slot].tag = out.tag then
          assert out.cand = queue[out.slot].cand "MAC result for an older candidate";
          queue[out.slot].mac_ok := !queue[out.slot].forged & out.cand = queue[out.slot].sent;
          queue[out.slot].phase := READY;
          -- a failed MAC within the window is passed over by later predictions,
          -- and the younger PDUs of its route without received bits are
          -- predicted again
          if queue[out.slot].usable & !queue[out.slot].mac_ok then
            queue[out.slot].failed := true;
            route := queue[out.slot].route;
            for q: 0..DEPTH-1 do
              if q < count & q > position_of(out.slot) then
                slot := slot_of(q);
                if queue[slot].route = route & fresh_bits(route) = 0 & queue[slot].phase != PREDICT then
                  assert queue[slot].phase != ISSUED "a PDU behind a pending MAC result was issued";
                  repredict(queue[slot]);
                end;
              end;
            end;
          end;
        end;
      end;
    end;
    if replay then
      mac[0].valid := true;
      mac[0].slot := head_slot;
      mac[0].tag := queue[head_slot].tag;
      mac[0].cand := replay_cand;
    end;

    -- reference service, one prediction a cycle when the MAC engine takes a
    -- request: chained to the youngest older PDU of the route, whose value for
    -- the next PDU is the reference, else the committed value
    if !mac_busy then
      found := false;
      for p: 0..DEPTH-1 do
        if !found & p < count then
          slot := slot_of(p);
          if queue[slot].phase = PREDICT then
            found := true;
            route := queue[slot].route;
            reference := ram_before[route].fresh;
            for q: 0..DEPTH-1 do
              if q < p then
                if queue[slot_of(q)].route = route then
                  if queue[slot_of(q)].phase = PREDICT then error "older PDU of the route not predicted"; end;
                  if !queue[slot_of(q)].failed then
                    reference := next_value(queue[slot_of(q)]);
                  end;
                end;
              end;
            end;
            queue[slot].ref := reference;
            queue[slot].cand := splice(reference, low_bits(queue[slot].sent, fresh_bits(route)), fresh_bits(route));
            queue[slot].usable := queue[slot].cand - reference <= WINDOW;
            queue[slot].phase := MAC_WAIT;
            queue[slot].mac_ok := false;
            queue[slot].failed := false;
            if isundefined(queue[slot].tag) then queue[slot].tag := false; else queue[slot].tag := !queue[slot].tag; end;
            mac[0].valid := true;
            mac[0].slot := slot;
            mac[0].tag := queue[slot].tag;
            mac[0].cand := queue[slot].cand;
          end;
        end;
      end;
    end;

    -- the head must retire within a bounded number of cycles
    if retire | count = 0 then waited := 0;
    else
      assert waited < PATIENCE "the head does not retire";
      waited := waited + 1;
    end;

    -- software: the table entry takes the new generation once the init is written
    for r: route_t do
      if table_gen[r] != ram[r].gen then table_gen[r] := ram[r].gen; end;
    end;
    if start != 0 then
      inits := inits + 1;
      init_pending := true;
      init_route := start_route;
      if start = 1 then init_fresh := counter[start_route]; else init_fresh := 0; end;
    end;

    -- ingress: one PDU, key, data and end together
    if arrive != 0 then
      route := (arrive - 1) / 6;
      kind := (arrive - 1) % 6;
      slot := slot_of(count);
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
      queue[slot].frame_bad := kind = 4;
      queue[slot].gen := table_gen[route];
      queue[slot].phase := PREDICT;
      queue[slot].failed := false;
      count := count + 1;
      sent_count := sent_count + 1;
    end;
  end;
end;

invariant "every PDU has exactly one outcome at the end"
  (sent_count = NUM_PDU & count = 0) -> forall p: pdu_t do outcomes[p] = 1 endforall;
