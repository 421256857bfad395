-- Map pipeline of the retry receiver, one rule firing per clock cycle, against the message-level rules

const
  SEQ_MOD: 8;
  WINDOW: 4;
  SLOTS: 2;
  SPACING: 4;
  EXPIRY_TICKS: 2;

type
  seq_t: 0..SEQ_MOD-1;
  position_t: 0..WINDOW-1;
  span_t: 0..WINDOW;
  age_t: 0..EXPIRY_TICKS;
  pending_t: 0..SLOTS;
  gap_t: 0..SPACING-1;
  kind_t: enum {NONE, NOP, DATA};
  event_t: enum {QUIET, TICK, EXPIRE, RETRAIN};

  -- Inputs of one cycle: no flit, a NOP, or a DATA flit, with seq and
  -- next_seq given as distances from E. A distance of WINDOW + 1 for next_seq
  -- stands for every value past the window.
  next_dist_t: 0..WINDOW+1;
  input_t: 0..(1 + (WINDOW + 2) * (SEQ_MOD + 1) - 1);
  verdict_t: enum {NEW, DUPLICATE, PROTOCOL_ERROR, NOT_DATA};

var
  -- Pipeline state, maps at absolute positions (seq mod WINDOW)
  expected: seq_t;
  frontier: seq_t;
  received: array [position_t] of boolean;
  requested: array [position_t] of boolean;
  age: array [position_t] of age_t;
  advance_go: boolean;
  pending: pending_t;
  candidate_valid: boolean;
  candidate_seq: seq_t;
  carried: boolean;
  newest_valid: boolean;
  older_valid: boolean;

  -- Message-level reference, updated at once when a flit is accepted
  ref_expected: seq_t;
  ref_frontier: seq_t;
  ref_received: array [position_t] of boolean;
  ref_requested: array [position_t] of boolean;

  -- Checker state
  since_flit: gap_t;
  placing_new: boolean;
  newest_in_header: boolean;
  older_in_header: boolean;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function seq_add(a: seq_t; b: seq_t): seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function in_window(s: seq_t): boolean;
begin
  return seq_diff(s, expected) < seq_diff(frontier, expected);
end;

function classify(is_data: boolean; seq: seq_t; next_seq: seq_t; e: seq_t; bit: boolean): verdict_t;
begin
  if seq_diff(next_seq, e) > WINDOW then
    return PROTOCOL_ERROR;
  end;
  if !is_data then
    return NOT_DATA;
  end;
  if seq_diff(seq, e) < WINDOW & !bit then
    return NEW;
  end;
  if seq_diff(seq, e) < WINDOW | seq_diff(e, seq) >= 1 & seq_diff(e, seq) <= WINDOW then
    return DUPLICATE;
  end;
  return PROTOCOL_ERROR;
end;

-- Oldest missing flit that is not requested, searched in the reference maps
function ref_candidate(): span_t;
var s: seq_t;
begin
  for i: position_t do
    s := seq_add(ref_expected, i);
    if i < seq_diff(ref_frontier, ref_expected)
       & !ref_received[s % WINDOW] & !ref_requested[s % WINDOW] then
      return i;
    end;
  end;
  return WINDOW;
end;

procedure ref_later_frontier(s: seq_t);
begin
  if seq_diff(s, ref_expected) > seq_diff(ref_frontier, ref_expected) then
    ref_frontier := s;
  end;
end;

function input_kind(input: input_t): kind_t;
begin
  if input = 0 then
    return NONE;
  end;
  return (input - 1) / (WINDOW + 2) = 0 ? NOP : DATA;
end;

function input_next_dist(input: input_t): next_dist_t;
begin
  return (input - 1) % (WINDOW + 2);
end;

function input_seq_dist(input: input_t): seq_t;
begin
  return (input - 1) / (WINDOW + 2) - 1;
end;

procedure reset_all();
begin
  expected := 0;
  frontier := 0;
  for p: position_t do
    received[p] := false;
    requested[p] := false;
    ref_received[p] := false;
    ref_requested[p] := false;
  end;
  undefine age;
  advance_go := false;
  pending := 0;
  candidate_valid := false;
  undefine candidate_seq;
  carried := true;
  newest_valid := false;
  older_valid := false;
  ref_expected := 0;
  ref_frontier := 0;
  since_flit := SPACING - 1;
  placing_new := false;
  newest_in_header := false;
  older_in_header := false;
end;

startstate
begin
  reset_all();
end;

-- One clock cycle. The inputs are the flit of this cycle, whether the flit
-- TX samples the header, and at most one of a request timer tick, a replay
-- timeout and a warm retrain.
ruleset input: input_t do
ruleset sampled: boolean do
ruleset event: event_t do
  rule "clock"
    (input = 0 | since_flit = SPACING - 1)
    & (event != EXPIRE | frontier != expected)
  ==>
  var kind: kind_t;
  var seq: seq_t;
  var next_seq: seq_t;
  var tick: boolean;
  var expire: boolean;
  var retrain: boolean;
  var verdict: verdict_t;
  var ref_verdict: verdict_t;
  var count: span_t;
  var moved: boolean;
  var write_event: boolean;
  var fire: boolean;
  var next_received: array [position_t] of boolean;
  var next_requested: array [position_t] of boolean;
  var next_age: array [position_t] of age_t;
  var found: span_t;
  var s: seq_t;
  var expired_any: boolean;
  begin
    kind := input_kind(input);
    if kind = DATA then
      seq := seq_add(expected, input_seq_dist(input));
    else
      seq := 0;
    end;
    if kind != NONE then
      next_seq := seq_add(expected, input_next_dist(input));
    else
      next_seq := 0;
    end;
    tick := event = TICK;
    expire := event = EXPIRE;
    retrain := event = RETRAIN;

    next_received := received;
    next_requested := requested;
    next_age := age;
    verdict := NOT_DATA;

    -- Stage M
    if kind != NONE then
      assert pending = 0 "placement of the last flit still running";
      verdict := classify(kind = DATA, seq, next_seq, expected, received[seq % WINDOW]);
      ref_verdict := classify(kind = DATA, seq, next_seq, ref_expected, ref_received[seq % WINDOW]);
      assert verdict = ref_verdict "classification differs from the message-level rules";
    end;

    -- Stage A, for the flit marked in the last cycle
    count := 0;
    moved := false;
    if advance_go then
      while count < WINDOW & received[seq_add(expected, count) % WINDOW] do
        count := count + 1;
      end;
      for i: position_t do
        if i < count then
          next_received[seq_add(expected, i) % WINDOW] := false;
          next_requested[seq_add(expected, i) % WINDOW] := false;
          undefine next_age[seq_add(expected, i) % WINDOW];
        end;
      end;
      moved := count > 0;
    end;

    -- Stage R, on the search result of the last cycle
    write_event := kind != NONE | advance_go | tick | (expire & !moved) | retrain;
    fire := candidate_valid & carried & !write_event;
    if kind != NONE & candidate_valid then
      cover "flit arrives while a search result waits" true;
    end;

    -- Stage S, on the state this cycle
    found := WINDOW;
    for i: position_t do
      s := seq_add(expected, i);
      if found = WINDOW & in_window(s) & !received[s % WINDOW] & !requested[s % WINDOW] then
        found := i;
      end;
    end;

    -- Map writes at the end of the cycle
    if verdict = NEW then
      next_received[seq % WINDOW] := true;
      next_requested[seq % WINDOW] := false;
      undefine next_age[seq % WINDOW];
    end;

    expired_any := false;
    if tick then
      for p: position_t do
        if requested[p] then
          if age[p] = EXPIRY_TICKS then
            next_requested[p] := false;
            undefine next_age[p];
            expired_any := true;
            assert ref_requested[p] "request timer of a flit the reference never asked for";
            ref_requested[p] := false;
          elsif next_requested[p] then
            next_age[p] := age[p] + 1;
          end;
        end;
      end;
    end;
    if expired_any then
      cover "request timer expires" true;
    end;

    if expire & !moved | retrain then
      for p: position_t do
        next_requested[p] := false;
        undefine next_age[p];
        ref_requested[p] := false;
      end;
    end;

    if fire then
      assert !(kind != NONE | advance_go | tick | expire | retrain) "request made in a cycle with another map write";
      assert ref_candidate() < WINDOW & seq_add(ref_expected, ref_candidate()) = candidate_seq
        "request names another flit than the oldest missing one not yet requested";
      assert !newest_valid | newest_in_header "newest request replaced before a header carried it";
      assert !older_valid | older_in_header "older request dropped before a header carried it";
      next_requested[candidate_seq % WINDOW] := true;
      next_age[candidate_seq % WINDOW] := 0;
      ref_requested[candidate_seq % WINDOW] := true;
    end;

    -- Header sampling sees the requests of this cycle
    if sampled then
      if newest_valid then
        newest_in_header := true;
      end;
      if older_valid then
        older_in_header := true;
      end;
    end;

    if fire then
      older_valid := newest_valid;
      newest_valid := true;
      carried := false;
      newest_in_header := false;
      older_in_header := false;
      cover "request made" true;
    elsif sampled then
      carried := true;
    end;

    candidate_valid := found < WINDOW & !write_event & !fire;
    if candidate_valid then
      candidate_seq := seq_add(expected, found);
    else
      undefine candidate_seq;
    end;

    -- Frontier and the reference update for an accepted flit
    if verdict != PROTOCOL_ERROR & kind != NONE then
      if seq_diff(next_seq, expected) > seq_diff(frontier, expected) then
        frontier := next_seq;
      end;
      if verdict = NEW & seq_diff(seq_add(seq, 1), expected) > seq_diff(frontier, expected) then
        frontier := seq_add(seq, 1);
      end;

      ref_later_frontier(next_seq);
      if verdict = NEW then
        ref_later_frontier(seq_add(seq, 1));
        ref_received[seq % WINDOW] := true;
        ref_requested[seq % WINDOW] := false;
        while ref_received[ref_expected % WINDOW] do
          ref_received[ref_expected % WINDOW] := false;
          ref_requested[ref_expected % WINDOW] := false;
          ref_expected := seq_add(ref_expected, 1);
        end;
      end;
    end;
    if verdict = DUPLICATE & received[seq % WINDOW] then
      cover "duplicate ahead of E" true;
    end;

    -- Placement of the last new flit
    if pending > 0 then
      assert placing_new "slot placed for a flit that was not new";
      pending := pending - 1;
    end;
    if verdict = NEW then
      pending := SLOTS;
      placing_new := true;
    elsif pending = 0 then
      placing_new := false;
    end;

    expected := seq_add(expected, count);
    received := next_received;
    requested := next_requested;
    age := next_age;
    advance_go := verdict = NEW;
    if kind != NONE then
      since_flit := 0;
    elsif since_flit < SPACING - 1 then
      since_flit := since_flit + 1;
    end;
    if count > 1 then
      cover "E moves past several flits at once" true;
    end;
  end;
end; end; end;

rule "flush"
  true
==>
begin
  reset_all();
end;

-- The pipeline matches the reference whenever no advance is pending
invariant "maps and E match the message-level rules"
  advance_go |
  expected = ref_expected & frontier = ref_frontier
  & forall p: position_t do
      received[p] = ref_received[p] & requested[p] = ref_requested[p]
    end;

invariant "requested and received never both set"
  forall p: position_t do !(requested[p] & received[p]) end;

invariant "maps empty outside E to the frontier"
  seq_diff(frontier, expected) <= WINDOW
  & forall i: position_t do
      i < seq_diff(frontier, expected)
      | !received[seq_add(expected, i) % WINDOW] & !requested[seq_add(expected, i) % WINDOW]
    end;

invariant "E is missing outside the advance cycle"
  advance_go | !received[expected % WINDOW];

-- Every missing flit is asked for: from any state the pipeline can reach one
-- where no missing flit is left unrequested
liveness "missing flits get requested"
  ref_candidate() = WINDOW;
