-- Go-back-N, credits, map switch and restarts of one link direction (A sends data to B)

const
  -- Reduced sizes
  WINDOW: 2;
  SEQ_MOD: 6;
  EPOCH_MOD: 3;
  POOL: 2;
  CREDIT_MOD: 3;
  LEAD: 1;
  LATE: 1;
  AB_DEPTH: 1;
  BA_DEPTH: 1;
  CLASSES: 2;
  STREAM: 3;

  -- Scenario, set per run by the Makefile
  TIMERS: 1;
  REPAIRS: 0;
  HALF_WIDTH: 0;
  MGMT_RETRAINS: 0;
  RESETS: 0;

type
  seq_t: 0..SEQ_MOD-1;
  count_t: 0..SEQ_MOD;
  index_t: 0..WINDOW-1;
  epoch_t: 0..EPOCH_MOD-1;
  credit_t: 0..CREDIT_MOD-1;
  class_t: 0..CLASSES-1;
  pos_t: 0..STREAM;
  map_t: 0..1;
  dist_t: -1..LEAD;
  fill_t: 0..POOL+1;
  buf_index_t: 0..POOL;
  ab_index_t: 0..AB_DEPTH-1;
  ab_count_t: 0..AB_DEPTH;
  ba_index_t: 0..BA_DEPTH-1;
  ba_count_t: 0..BA_DEPTH;
  mode_t: enum {FLIT, TRAIN};
  kind_t: enum {DATA, NOP, JUNK};
  verdict_t: enum {ACCEPT, RECORD_ONLY, REJECT};

  slot_t: record
    cls: class_t;
    pos: pos_t;
  end;

  -- A to B flit. The record part is only the map acknowledgement, the rest
  -- of A's record belongs to the B to A data, which is not modelled.
  ab_flit_t: record
    kind: kind_t;
    seq: seq_t;
    slot: slot_t;
    epoch: epoch_t;
    map: map_t;
    map_ack: boolean;
  end;

  -- B to A flit: link record and sideband only
  ba_flit_t: record
    junk: boolean;
    ack: seq_t;
    nak: boolean;
    nak_epoch: epoch_t;
    credit: array [class_t] of credit_t;
    map_req: boolean;
    req_map: map_t;
    req_half: boolean;
    req_dist: dist_t;
  end;

  buf_entry_t: record
    cut: boolean;
    pos: pos_t;
  end;

var
  -- A: transmitter of the modelled direction
  a_mode: mode_t;
  a_cold: boolean;
  ingress: array [class_t] of pos_t;
  hold: slot_t;
  hold_valid: boolean;
  next_seq: seq_t;
  oldest: seq_t;
  replay_ptr: seq_t;
  replay: array [index_t] of slot_t;
  honoured: epoch_t;
  credit_seen: array [class_t] of credit_t;
  credit_used: array [class_t] of credit_t;
  tx_map: map_t;
  a_switch_valid: boolean;
  a_switch_map: map_t;
  a_switch_dist: dist_t;
  a_req_taken: boolean;

  -- B: receiver of the modelled direction
  b_mode: mode_t;
  b_cold: boolean;
  expected: seq_t;
  nak: boolean;
  nak_epoch: epoch_t;
  rx_buf: array [class_t] of array [buf_index_t] of buf_entry_t;
  rx_fill: array [class_t] of fill_t;
  cell_open: array [class_t] of boolean;
  freed: array [class_t] of credit_t;
  rx_map: map_t;
  want_map: map_t;
  b_switch_valid: boolean;
  b_switch_dist: dist_t;
  req_half: boolean;
  req_active: boolean;
  late_left: 0..LATE;
  ack_pending: boolean;

  -- Channels, first entry is the oldest
  ab: array [ab_index_t] of ab_flit_t;
  ab_count: ab_count_t;
  ba: array [ba_index_t] of ba_flit_t;
  ba_count: ba_count_t;

  -- Checker and event budgets
  late_taken: boolean;
  delivered: array [class_t] of pos_t;
  skip_valid: array [class_t] of boolean;
  skip_to: array [class_t] of pos_t;
  flush_due: boolean;
  repairs_left: 0..REPAIRS;
  retrains_left: 0..MGMT_RETRAINS;
  resets_left: 0..RESETS;

-- Cell layout. Class 0 sends a two-chunk cell then a one-chunk cell, class 1
-- one single-chunk cell.
function stream_end(cls: class_t): pos_t;
begin
  return cls = 0 ? STREAM : 1;
end;

function pool(cls: class_t): fill_t;
begin
  return cls = 0 ? POOL : 1;
end;

function cell_start(cls: class_t; pos: pos_t): boolean;
begin
  return pos = 0 | pos >= stream_end(cls) | cls = 0 & pos = 2;
end;

function next_start(cls: class_t; pos: pos_t): pos_t;
var p: pos_t;
begin
  p := pos;
  while !cell_start(cls, p) do
    p := p + 1;
  end;
  return p;
end;

function cell_last(cls: class_t; pos: pos_t): boolean;
begin
  return cell_start(cls, pos + 1);
end;

function seq_add(a: seq_t; b: count_t): seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_diff(a: seq_t; b: seq_t): count_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function entry(s: seq_t): index_t;
begin
  return s % WINDOW;
end;

function outstanding(): count_t;
begin
  return seq_diff(next_seq, oldest);
end;

function credit_avail(cls: class_t): credit_t;
begin
  return (credit_seen[cls] - credit_used[cls] + CREDIT_MOD) % CREDIT_MOD;
end;

-- Rejected-flit hold: from the decision to the switch flit, then while the
-- request is unanswered for at most LATE more flits
function b_held(): boolean;
begin
  return b_switch_valid | ack_pending | late_left > 0;
end;

-- Slots taken by A and not yet in the RX buffer
function in_flight(cls: class_t): count_t;
var n: count_t;
begin
  n := 0;
  if hold_valid & hold.cls = cls then
    n := n + 1;
  end;
  for k: index_t do
    if k >= seq_diff(expected, oldest) & k < outstanding() then
      if replay[entry(seq_add(oldest, k))].cls = cls then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Checker
procedure check_deliver(cls: class_t; pos: pos_t);
begin
  if pos = delivered[cls] then
    delivered[cls] := pos + 1;
  elsif skip_valid[cls] & pos = skip_to[cls] & delivered[cls] <= pos
        & cell_start(cls, delivered[cls]) then
    delivered[cls] := pos + 1;
    skip_valid[cls] := false;
  else
    error "chunk delivered twice, out of order or without its head";
  end;
end;

procedure check_cut(cls: class_t);
begin
  assert !cell_start(cls, delivered[cls]) "cut delivered outside a cell";
  delivered[cls] := next_start(cls, delivered[cls]);
end;

-- Post-reset states
procedure reset_a_link();
begin
  next_seq := 0;
  oldest := 0;
  replay_ptr := 0;
  undefine replay;
  honoured := 0;
  for c: class_t do
    credit_seen[c] := 0;
    credit_used[c] := 0;
  end;
  undefine hold;
  hold_valid := false;
  a_switch_valid := false;
  undefine a_switch_map;
  undefine a_switch_dist;
  a_req_taken := false;
end;

procedure reset_b_link();
begin
  expected := 0;
  nak := false;
  nak_epoch := 0;
end;

procedure clear_ab();
begin
  undefine ab;
  ab_count := 0;
end;

procedure clear_ba();
begin
  undefine ba;
  ba_count := 0;
end;

procedure push_ab(f: ab_flit_t);
begin
  ab[ab_count] := f;
  ab_count := ab_count + 1;
end;

procedure pop_ab();
begin
  for i: ab_index_t do
    if i < AB_DEPTH - 1 then
      ab[i] := ab[i + 1];
    end;
  end;
  undefine ab[AB_DEPTH - 1];
  ab_count := ab_count - 1;
end;

procedure push_ba(f: ba_flit_t);
begin
  ba[ba_count] := f;
  ba_count := ba_count + 1;
end;

procedure pop_ba();
begin
  for i: ba_index_t do
    if i < BA_DEPTH - 1 then
      ba[i] := ba[i + 1];
    end;
  end;
  undefine ba[BA_DEPTH - 1];
  ba_count := ba_count - 1;
end;

function buf_slots(cls: class_t): fill_t;
var n: fill_t;
begin
  n := 0;
  for i: buf_index_t do
    if i < rx_fill[cls] & !rx_buf[cls][i].cut then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure buf_push(cls: class_t; cut: boolean; pos: pos_t);
begin
  assert cut | buf_slots(cls) < pool(cls) "RX buffer overrun";
  rx_buf[cls][rx_fill[cls]].cut := cut;
  if !cut then
    rx_buf[cls][rx_fill[cls]].pos := pos;
  end;
  rx_fill[cls] := rx_fill[cls] + 1;
end;

-- Cold flush of both ends, done where training meets a cold side
procedure flush_link();
begin
  reset_a_link();
  reset_b_link();
  for c: class_t do
    ingress[c] := next_start(c, ingress[c]);
    if cell_open[c] then
      buf_push(c, true, 0);
      cell_open[c] := false;
    end;
    freed[c] := (pool(c) - buf_slots(c)) % CREDIT_MOD;
    skip_valid[c] := true;
    skip_to[c] := ingress[c];
  end;
  flush_due := false;
end;

procedure a_enter_training();
begin
  a_mode := TRAIN;
end;

procedure b_enter_training();
begin
  b_mode := TRAIN;
  b_switch_valid := false;
  undefine b_switch_dist;
  req_active := false;
  late_left := 0;
end;

-- Sequence check of B
procedure b_open_epoch();
begin
  nak := true;
  nak_epoch := (nak_epoch + 1) % EPOCH_MOD;
end;

procedure b_loss();
begin
  if !nak then
    b_open_epoch();
  end;
end;

procedure b_take_data(f: ab_flit_t);
var d: count_t;
begin
  d := seq_diff(f.seq, expected);
  assert d < WINDOW | d >= SEQ_MOD - WINDOW "sequence number outside the window";
  if d = 0 then
    buf_push(f.slot.cls, false, f.slot.pos);
    cell_open[f.slot.cls] := !cell_last(f.slot.cls, f.slot.pos);
    expected := seq_add(expected, 1);
    nak := false;
  elsif nak & f.epoch = nak_epoch then
    b_open_epoch();
  elsif d < SEQ_MOD / 2 then
    b_loss();
  end;
end;

-- Link record of B, as read by A
procedure a_take_record(f: ba_flit_t);
var d: count_t;
begin
  d := seq_diff(seq_add(f.ack, 1), oldest);
  assert d <= outstanding() "retry protocol error: ack outside the window";
  if seq_diff(replay_ptr, oldest) < d then
    replay_ptr := seq_add(oldest, d);
  end;
  for k: index_t do
    if k < d then
      undefine replay[entry(seq_add(oldest, k))];
    end;
  end;
  oldest := seq_add(oldest, d);
  for c: class_t do
    credit_seen[c] := f.credit[c];
    assert credit_avail(c) <= pool(c) "credit above the pool";
  end;
  if f.nak & f.nak_epoch != honoured then
    replay_ptr := oldest;
    honoured := f.nak_epoch;
  end;
end;

procedure a_take_sideband(f: ba_flit_t);
var d: -1 - AB_DEPTH..LEAD;
begin
  if f.map_req & !a_switch_valid & tx_map != f.req_map then
    a_req_taken := true;
    d := f.req_dist - ab_count;
    if d >= 0 then
      a_switch_valid := true;
      a_switch_map := f.req_map;
      a_switch_dist := d;
    elsif f.req_half then
      a_enter_training();
    else
      a_switch_valid := true;
      a_switch_map := f.req_map;
      a_switch_dist := 0;
      late_taken := true;
    end;
  end;
end;

startstate
begin
  a_mode := TRAIN;
  a_cold := true;
  b_mode := TRAIN;
  b_cold := true;
  tx_map := 0;
  rx_map := 0;
  want_map := 0;
  reset_a_link();
  reset_b_link();
  for c: class_t do
    ingress[c] := 0;
    undefine rx_buf[c];
    rx_fill[c] := 0;
    cell_open[c] := false;
    freed[c] := 0;
    delivered[c] := 0;
    skip_valid[c] := false;
    skip_to[c] := 0;
  end;
  b_switch_valid := false;
  undefine b_switch_dist;
  req_half := false;
  req_active := false;
  late_left := 0;
  ack_pending := false;
  late_taken := false;
  clear_ab();
  clear_ba();
  flush_due := false;
  repairs_left := REPAIRS;
  retrains_left := MGMT_RETRAINS;
  resets_left := RESETS;
end;

-- Training, abstracted to one step once both ends train
rule "link up"
  a_mode = TRAIN & b_mode = TRAIN
==>
begin
  clear_ab();
  clear_ba();
  tx_map := want_map;
  rx_map := want_map;
  a_switch_valid := false;
  undefine a_switch_map;
  undefine a_switch_dist;
  a_req_taken := false;
  late_taken := false;
  if a_cold | b_cold then
    flush_link();
  else
    replay_ptr := oldest;
  end;
  a_cold := false;
  b_cold := false;
  a_mode := FLIT;
  b_mode := FLIT;
end;

-- Arbiter fills the holding register
ruleset c: class_t do
  rule "take slot"
    a_mode = FLIT & !hold_valid & ingress[c] < stream_end(c) & credit_avail(c) >= 1
  ==>
  begin
    hold.cls := c;
    hold.pos := ingress[c];
    hold_valid := true;
    ingress[c] := ingress[c] + 1;
    credit_used[c] := (credit_used[c] + 1) % CREDIT_MOD;
  end;
end;

-- A sends one flit
rule "A sends"
  ab_count < AB_DEPTH
==>
var f: ab_flit_t;
begin
  undefine f;
  if a_mode = TRAIN then
    f.kind := JUNK;
  else
    if a_switch_valid then
      if a_switch_dist = 0 then
        tx_map := a_switch_map;
        a_switch_valid := false;
        undefine a_switch_map;
        undefine a_switch_dist;
        replay_ptr := oldest;
      else
        a_switch_dist := a_switch_dist - 1;
      end;
    end;
    f.map := tx_map;
    f.epoch := honoured;
    f.map_ack := a_req_taken;
    if replay_ptr != next_seq then
      assert !isundefined(replay[entry(replay_ptr)].cls) "replay read of a free entry";
      f.kind := DATA;
      f.seq := replay_ptr;
      f.slot := replay[entry(replay_ptr)];
      replay_ptr := seq_add(replay_ptr, 1);
    elsif hold_valid & outstanding() < WINDOW then
      assert isundefined(replay[entry(next_seq)].cls) "replay entry overwritten while owned";
      replay[entry(next_seq)] := hold;
      f.kind := DATA;
      f.seq := next_seq;
      f.slot := hold;
      next_seq := seq_add(next_seq, 1);
      replay_ptr := next_seq;
      undefine hold;
      hold_valid := false;
    else
      f.kind := NOP;
    end;
  end;
  push_ab(f);
end;

-- B receives one flit
ruleset v: verdict_t do
  rule "B receives"
    ab_count > 0 & (v = ACCEPT | b_mode = FLIT)
  ==>
  var f: ab_flit_t;
  var verdict: verdict_t;
  begin
    f := ab[0];
    pop_ab();
    if b_mode = FLIT then
      -- Flit counter and the switch flit
      if b_switch_valid then
        if b_switch_dist = 0 then
          rx_map := want_map;
          b_switch_valid := false;
          undefine b_switch_dist;
          if req_active then
            late_left := LATE;
          end;
          if nak then
            b_open_epoch();
          end;
        else
          b_switch_dist := b_switch_dist - 1;
        end;
      elsif late_left > 0 then
        late_left := late_left - 1;
      end;
      for i: ba_index_t do
        if i < ba_count & !ba[i].junk & ba[i].map_req & ba[i].req_dist >= 0 then
          ba[i].req_dist := ba[i].req_dist - 1;
        end;
      end;

      verdict := v;
      if f.kind = JUNK then
        verdict := REJECT;
      elsif f.map != rx_map & verdict = ACCEPT then
        verdict := RECORD_ONLY;
      end;

      if verdict != REJECT & f.kind != JUNK then
        if f.map_ack & req_active then
          req_active := false;
          late_left := 0;
        end;
      end;

      if verdict = ACCEPT then
        if f.kind = DATA then
          b_take_data(f);
        elsif nak & f.epoch = nak_epoch then
          b_open_epoch();
        end;
      else
        b_loss();
      end;
    end;
  end;
end;

-- B sends one flit back
rule "B sends"
  ba_count < BA_DEPTH
==>
var f: ba_flit_t;
begin
  undefine f;
  f.junk := b_mode = TRAIN;
  if b_mode = FLIT then
    f.ack := seq_add(expected, SEQ_MOD - 1);
    f.nak := nak;
    if nak then
      f.nak_epoch := nak_epoch;
    end;
    for c: class_t do
      f.credit[c] := freed[c];
    end;
    f.map_req := req_active;
    if req_active then
      f.req_map := want_map;
      f.req_half := req_half;
      if b_switch_valid then
        f.req_dist := b_switch_dist;
      else
        f.req_dist := -1;
      end;
    end;
  end;
  push_ba(f);
end;

-- A receives one flit back
ruleset v: verdict_t do
  rule "A receives"
    ba_count > 0 & (v = ACCEPT | a_mode = FLIT)
  ==>
  var f: ba_flit_t;
  begin
    f := ba[0];
    pop_ba();
    if a_mode = FLIT & !f.junk then
      if v != REJECT then
        a_take_record(f);
      end;
      if v = ACCEPT then
        a_take_sideband(f);
      end;
    end;
  end;
end;

-- Egress client of B takes a slot
ruleset c: class_t do
  rule "B egress"
    rx_fill[c] > 0 & !flush_due
  ==>
  begin
    if rx_buf[c][0].cut then
      check_cut(c);
    else
      check_deliver(c, rx_buf[c][0].pos);
      freed[c] := (freed[c] + 1) % CREDIT_MOD;
    end;
    for i: buf_index_t do
      if i < POOL then
        rx_buf[c][i] := rx_buf[c][i + 1];
      end;
    end;
    undefine rx_buf[c][POOL];
    rx_fill[c] := rx_fill[c] - 1;
  end;
end;

-- Timers. Both are several round trips long, so they are modelled as able to
-- expire whenever no flit is in flight.
rule "B replay timeout"
  TIMERS = 1 & b_mode = FLIT & nak & ab_count = 0 & ba_count = 0
==>
begin
  b_open_epoch();
end;

rule "A ack timeout"
  TIMERS = 1 & a_mode = FLIT & outstanding() > 0 & ab_count = 0 & ba_count = 0
==>
begin
  replay_ptr := oldest;
end;

-- Repair decided by B, the receiver of the failing direction
rule "B repair, same width"
  HALF_WIDTH = 0 & b_mode = FLIT & repairs_left > 0 & !b_switch_valid & !ack_pending
==>
begin
  repairs_left := repairs_left - 1;
  want_map := 1 - rx_map;
  req_half := false;
  b_switch_valid := true;
  b_switch_dist := LEAD;
  req_active := true;
end;

rule "B repair, width change"
  HALF_WIDTH = 1 & b_mode = FLIT & repairs_left > 0 & !b_switch_valid & !ack_pending
==>
begin
  repairs_left := repairs_left - 1;
  ack_pending := true;
end;

rule "management acknowledgement"
  b_mode = FLIT & ack_pending
==>
begin
  ack_pending := false;
  want_map := 1 - rx_map;
  req_half := true;
  b_switch_valid := true;
  b_switch_dist := LEAD;
  req_active := true;
end;

-- Retrains
-- Training sets seen in flit mode start a retrain in every state
rule "A follows a training partner"
  a_mode = FLIT & b_mode = TRAIN
==>
begin
  a_enter_training();
end;

rule "B follows a training partner"
  b_mode = FLIT & a_mode = TRAIN
==>
begin
  b_enter_training();
end;

-- RETRAIN_LIMIT rejected flits in a row. A run of random losses that long
-- looks like a management retrain, so only the lasting cause is modelled: a
-- map mismatch after a request that never reached A.
rule "B retrain on rejected flits"
  b_mode = FLIT & tx_map != rx_map & !b_held()
==>
begin
  b_enter_training();
end;

rule "A management retrain"
  a_mode = FLIT & retrains_left > 0
==>
begin
  retrains_left := retrains_left - 1;
  a_enter_training();
end;

rule "B management retrain"
  b_mode = FLIT & retrains_left > 0
==>
begin
  retrains_left := retrains_left - 1;
  b_enter_training();
end;

-- Cold restart of one end. The client of a reset A offers its next whole
-- cell, the client of a reset B loses the cell it was receiving.
rule "A reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  reset_a_link();
  for c: class_t do
    ingress[c] := next_start(c, ingress[c]);
  end;
  tx_map := 0;
  a_cold := true;
  a_enter_training();
end;

rule "B reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  reset_b_link();
  for c: class_t do
    undefine rx_buf[c];
    rx_fill[c] := 0;
    cell_open[c] := false;
    freed[c] := 0;
    delivered[c] := next_start(c, delivered[c]);
  end;
  rx_map := 0;
  want_map := 0;
  ack_pending := false;
  flush_due := true;
  b_cold := true;
  b_enter_training();
end;

-- Invariants
invariant "replay entries held exactly by unacknowledged flits"
  forall k: index_t do
    isundefined(replay[entry(seq_add(oldest, k))].cls) = (k >= outstanding())
  end;

invariant "replay pointer inside the window"
  seq_diff(replay_ptr, oldest) <= outstanding();

invariant "credits conserved"
  a_cold | b_cold | flush_due |
  forall c: class_t do
    (freed[c] - credit_used[c] + buf_slots(c) + in_flight(c) + 2 * CREDIT_MOD - pool(c))
    % CREDIT_MOD = 0
  end;

invariant "nothing lost once the link is idle"
  a_mode = FLIT & b_mode = FLIT & !hold_valid & outstanding() = 0 ->
  forall c: class_t do
    ingress[c] < stream_end(c) | rx_fill[c] > 0 | delivered[c] = stream_end(c)
    | skip_valid[c] & skip_to[c] = stream_end(c) & cell_start(c, delivered[c])
  end;

liveness "every cell eventually leaves B"
  forall c: class_t do
    ingress[c] = stream_end(c) & rx_fill[c] = 0
  end & !hold_valid & outstanding() = 0 & a_mode = FLIT & b_mode = FLIT;

cover "replay window full"
  outstanding() = WINDOW;

cover "TX rewinds while the RX still asks"
  nak & replay_ptr != next_seq;

cover "both classes waiting in the RX buffer"
  rx_fill[0] > 0 & rx_fill[1] > 0;

cover "maps differ in flit mode"
  REPAIRS = 0 |
  a_mode = FLIT & b_mode = FLIT & tx_map != rx_map & !b_switch_valid;

cover "request in flight after its switch flit"
  REPAIRS = 0 |
  exists i: ba_index_t do i < ba_count & !ba[i].junk & ba[i].map_req & ba[i].req_dist < 0 end;

cover "late same-width request applied by A"
  REPAIRS = 0 | HALF_WIDTH = 1 |
  late_taken & a_mode = FLIT & b_mode = FLIT & tx_map = rx_map;

cover "hold over with the request unanswered"
  REPAIRS = 0 |
  b_mode = FLIT & req_active & !b_switch_valid & late_left = 0;

cover "A trains for a late width change"
  HALF_WIDTH = 0 |
  a_mode = TRAIN & b_mode = FLIT & req_half & tx_map != want_map;

cover "cut waiting in the RX buffer"
  RESETS = 0 |
  exists c: class_t do exists i: buf_index_t do i < rx_fill[c] & rx_buf[c][i].cut end end;

cover "cells dropped by a cold flush"
  RESETS = 0 |
  exists c: class_t do skip_valid[c] & delivered[c] < skip_to[c] end;

cover "warm retrain with flits unacknowledged"
  MGMT_RETRAINS = 0 |
  a_mode = TRAIN & b_mode = TRAIN & !a_cold & !b_cold & outstanding() > 0;
