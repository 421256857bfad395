-- Selective replay, placement and credits of the package link, both ends, message level

const
  -- Reduced sizes
  SEQ_MOD: 8;
  WINDOW: 4;
  REQ_MOD: 4;
  QUEUE: 2;
  CLASSES: 2;
  DEPTH: 2;
  INDEX_MOD: 4;
  CHANNEL: 1;

  -- Slots each class sends, and where the counters stand at the start, as if
  -- a lossless run had gone before, so that they wrap during the run
  STREAM_0: 2;
  STREAM_1: 1;
  SEQ_START: 6;
  NUMBER_START: 2;
  INDEX_START: 3;

  -- Scenario, set per run by the Makefile
  B_DATA: 0;
  RETRAINS: 0;
  RESETS: 0;
  COPY_BY_WINDOW: 0;

type
  end_t: 0..1;
  seq_t: 0..SEQ_MOD-1;
  position_t: 0..WINDOW-1;
  span_t: 0..WINDOW;
  number_t: 0..REQ_MOD-1;
  class_t: 0..CLASSES-1;
  index_t: 0..INDEX_MOD-1;
  entry_t: 0..DEPTH-1;
  fill_t: 0..DEPTH;
  queue_t: 0..QUEUE-1;
  queued_t: 0..QUEUE;
  channel_t: 0..CHANNEL-1;
  carried_t: 0..CHANNEL;
  epoch_t: 0..1;
  stream_t: 0..STREAM_0;

  -- A slot is its class and index. The epoch is a checker field that tells the
  -- streams before and after a cold restart apart.
  slot_t: record
    cls: class_t;
    index: index_t;
    epoch: epoch_t;
  end;

  request_t: record
    valid: boolean;
    number: number_t;
    seq: seq_t;
  end;

  flit_t: record
    is_data: boolean;
    seq: seq_t;
    slot: slot_t;
    next_seq: seq_t;
    ack: seq_t;
    req_newest: request_t;
    req_older: request_t;
    credits: array [class_t] of index_t;
  end;

  -- received is a checker field: the far RX has taken this flit as new
  replay_entry_t: record
    slot: slot_t;
    received: boolean;
  end;

  tx_t: record
    next_seq: seq_t;
    una: seq_t;
    replay: array [position_t] of replay_entry_t;
    queue: array [queue_t] of seq_t;
    queued: queued_t;
    last: number_t;
    index: array [class_t] of index_t;
    credits: array [class_t] of index_t;
    epoch: epoch_t;
    remaining: array [class_t] of stream_t;
  end;

  -- Maps are kept relative to E: bit i is sequence number E + i
  rx_t: record
    expected: seq_t;
    frontier: seq_t;
    received: array [position_t] of boolean;
    requested: array [position_t] of boolean;
    number: number_t;
    req_newest: request_t;
    req_older: request_t;
    valid: array [class_t] of array [entry_t] of boolean;
    buffer: array [class_t] of array [entry_t] of slot_t;
    read: array [class_t] of entry_t;
    base: array [class_t] of entry_t;
    credits: array [class_t] of index_t;
    expect: array [class_t] of index_t;
    expect_epoch: array [class_t] of epoch_t;
  end;

  channel_state_t: record
    flits: array [channel_t] of flit_t;
    count: carried_t;
  end;

var
  tx: array [end_t] of tx_t;
  rx: array [end_t] of rx_t;
  -- chan[e] carries the flits that end e sends
  chan: array [end_t] of channel_state_t;
  retrains_left: 0..RETRAINS;
  resets_left: 0..RESETS;

  -- Flush events seen, for the cover properties
  flush_kept: boolean;
  flush_dropped: boolean;
  stream_cut: boolean;

-- Modular helpers
function seq_add(a: seq_t; b: 0..SEQ_MOD): seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function index_diff(a: index_t; b: index_t): index_t;
begin
  return (a + INDEX_MOD - b) % INDEX_MOD;
end;

function far(e: end_t): end_t;
begin
  return 1 - e;
end;

function stream(e: end_t; c: class_t): stream_t;
begin
  if e = 1 & B_DATA = 0 then
    return 0;
  end;
  return c = 0 ? STREAM_0 : STREAM_1;
end;

-- TX side
function outstanding(e: end_t): span_t;
begin
  return seq_diff(tx[e].next_seq, tx[e].una);
end;

function unacked(e: end_t; s: seq_t): boolean;
begin
  return seq_diff(s, tx[e].una) < outstanding(e);
end;

function live_request(e: end_t): boolean;
begin
  for i: queue_t do
    if i < tx[e].queued & unacked(e, tx[e].queue[i]) then
      return true;
    end;
  end;
  return false;
end;

procedure queue_pop(e: end_t);
begin
  for i: queue_t do
    if i + 1 < tx[e].queued then
      tx[e].queue[i] := tx[e].queue[i + 1];
    end;
  end;
  tx[e].queued := tx[e].queued - 1;
  undefine tx[e].queue[tx[e].queued];
end;

-- Queued requests whose flit was acknowledged meanwhile cost no flit time
procedure queue_skip(e: end_t);
begin
  while tx[e].queued > 0 & !unacked(e, tx[e].queue[0]) do
    cover "queued request skipped after its ack" true;
    queue_pop(e);
  end;
end;

function credit_left(e: end_t; c: class_t): index_t;
begin
  return index_diff(tx[e].credits[c], tx[e].index[c]);
end;

-- RX side
function window_span(e: end_t): seq_t;
begin
  return seq_diff(rx[e].frontier, rx[e].expected);
end;

procedure rx_advance(e: end_t);
begin
  while rx[e].received[0] do
    for i: position_t do
      if i < WINDOW - 1 then
        rx[e].received[i] := rx[e].received[i + 1];
        rx[e].requested[i] := rx[e].requested[i + 1];
      end;
    end;
    rx[e].received[WINDOW - 1] := false;
    rx[e].requested[WINDOW - 1] := false;
    rx[e].expected := seq_add(rx[e].expected, 1);
  end;
end;

procedure rx_later_frontier(e: end_t; s: seq_t);
begin
  if seq_diff(s, rx[e].expected) > window_span(e) then
    rx[e].frontier := s;
  end;
end;

-- Oldest missing flit that is not requested, WINDOW if none
function request_candidate(e: end_t): span_t;
begin
  for i: position_t do
    if i < window_span(e) & !rx[e].received[i] & !rx[e].requested[i] then
      return i;
    end;
  end;
  return WINDOW;
end;

-- One new request at most per header, made as the header is built
procedure rx_make_request(e: end_t);
var i: span_t;
begin
  i := request_candidate(e);
  if i < WINDOW then
    rx[e].requested[i] := true;
    rx[e].number := (rx[e].number + 1) % REQ_MOD;
    rx[e].req_older := rx[e].req_newest;
    rx[e].req_newest.valid := true;
    rx[e].req_newest.number := rx[e].number;
    rx[e].req_newest.seq := seq_add(rx[e].expected, i);
  end;
end;

procedure place(e: end_t; s: slot_t);
var position: entry_t;
begin
  position := (rx[e].base[s.cls] + s.index) % DEPTH;
  if rx[e].valid[s.cls][position] then
    error "slot placed into a valid entry";
  end;
  if rx[e].read[s.cls] != position then
    cover "slot placed ahead of an empty entry" true;
  end;
  rx[e].valid[s.cls][position] := true;
  rx[e].buffer[s.cls][position] := s;
end;

-- Channels
procedure push(e: end_t; f: flit_t);
begin
  chan[e].flits[chan[e].count] := f;
  chan[e].count := chan[e].count + 1;
end;

procedure pop(e: end_t);
begin
  for i: channel_t do
    if i + 1 < chan[e].count then
      chan[e].flits[i] := chan[e].flits[i + 1];
    end;
  end;
  chan[e].count := chan[e].count - 1;
  undefine chan[e].flits[chan[e].count];
end;

procedure drain();
begin
  for e: end_t do
    undefine chan[e].flits;
    chan[e].count := 0;
  end;
end;

-- Header fields are always fresh, whatever the flit carries
procedure build_header(e: end_t; var f: flit_t);
begin
  rx_make_request(e);
  f.next_seq := tx[e].next_seq;
  f.ack := seq_add(rx[e].expected, SEQ_MOD - 1);
  f.req_newest := rx[e].req_newest;
  f.req_older := rx[e].req_older;
  for c: class_t do
    f.credits[c] := rx[e].credits[c];
  end;
end;

-- The TX takes the newest request as new when its number differs from last,
-- and the older one when neither number equals last. COPY_BY_WINDOW selects
-- the range rule, (number - last) mod 256 in 1 to 127, which takes new
-- requests for copies once the RX runs half the number space ahead.
function request_is_new(e: end_t; r: request_t; newest: request_t): boolean;
begin
  if COPY_BY_WINDOW = 1 then
    return (r.number + REQ_MOD - tx[e].last) % REQ_MOD >= 1
         & (r.number + REQ_MOD - tx[e].last) % REQ_MOD < REQ_MOD / 2;
  end;
  return r.number != tx[e].last & newest.number != tx[e].last;
end;

-- Only differences of request numbers matter, so every number of a direction
-- is kept relative to the last one its TX took. That folds states that
-- differ only in where the numbers stand.
procedure rebase_numbers(e: end_t; number: number_t; var f: flit_t);
var shift: number_t;
begin
  shift := (number + REQ_MOD - NUMBER_START) % REQ_MOD;
  tx[e].last := NUMBER_START;
  f.req_newest.number := (f.req_newest.number + REQ_MOD - shift) % REQ_MOD;
  if f.req_older.valid then
    f.req_older.number := (f.req_older.number + REQ_MOD - shift) % REQ_MOD;
  end;
  rx[far(e)].number := (rx[far(e)].number + REQ_MOD - shift) % REQ_MOD;
  if rx[far(e)].req_newest.valid then
    rx[far(e)].req_newest.number := (rx[far(e)].req_newest.number + REQ_MOD - shift) % REQ_MOD;
  end;
  if rx[far(e)].req_older.valid then
    rx[far(e)].req_older.number := (rx[far(e)].req_older.number + REQ_MOD - shift) % REQ_MOD;
  end;
  for i: channel_t do
    if i < chan[far(e)].count then
      if chan[far(e)].flits[i].req_newest.valid then
        chan[far(e)].flits[i].req_newest.number
          := (chan[far(e)].flits[i].req_newest.number + REQ_MOD - shift) % REQ_MOD;
      end;
      if chan[far(e)].flits[i].req_older.valid then
        chan[far(e)].flits[i].req_older.number
          := (chan[far(e)].flits[i].req_older.number + REQ_MOD - shift) % REQ_MOD;
      end;
    end;
  end;
end;

procedure tx_take_request(e: end_t; r: request_t; var f: flit_t);
begin
  if !r.valid then
    return;
  end;
  if !request_is_new(e, r, f.req_newest) then
    cover "copy of a served request ignored" true;
    return;
  end;
  rebase_numbers(e, r.number, f);
  if unacked(e, r.seq) then
    if tx[e].queued < QUEUE then
      tx[e].queue[tx[e].queued] := r.seq;
      tx[e].queued := tx[e].queued + 1;
    else
      cover "request dropped on a full queue" true;
    end;
  elsif seq_diff(tx[e].una, r.seq) >= 1 & seq_diff(tx[e].una, r.seq) <= WINDOW then
    cover "request for an acknowledged flit dropped" true;
  else
    error "request for a flit never sent";
  end;
end;

procedure tx_take_header(e: end_t; var f: flit_t);
var span: seq_t;
begin
  -- Ack first
  span := seq_diff(seq_add(f.ack, 1), tx[e].una);
  if span > outstanding(e) then
    error "ack for a flit never sent";
  end;
  for k: position_t do
    if k < span then
      assert tx[e].replay[seq_add(tx[e].una, k) % WINDOW].received "ack for a flit the far end never received";
      undefine tx[e].replay[seq_add(tx[e].una, k) % WINDOW];
    end;
  end;
  tx[e].una := seq_add(tx[e].una, span);

  for c: class_t do
    if index_diff(f.credits[c], tx[e].index[c]) > DEPTH then
      error "credit count beyond the buffer";
    end;
    tx[e].credits[c] := f.credits[c];
  end;

  -- Requests, older first
  if f.req_older.valid then
    assert f.req_newest.valid & f.req_older.number = (f.req_newest.number + REQ_MOD - 1) % REQ_MOD
      "older request is not the one before the newest";
    if request_is_new(e, f.req_older, f.req_newest) & request_is_new(e, f.req_newest, f.req_newest) then
      cover "both requests of a header new" true;
    end;
  end;
  tx_take_request(e, f.req_older, f);
  tx_take_request(e, f.req_newest, f);
end;

procedure rx_take_flit(e: end_t; f: flit_t);
var d: seq_t;
begin
  if seq_diff(f.next_seq, rx[e].expected) > WINDOW then
    error "next_seq more than a window past E";
  end;
  rx_later_frontier(e, f.next_seq);

  if f.is_data then
    d := seq_diff(f.seq, rx[e].expected);
    if d < WINDOW & !rx[e].received[d] then
      assert !tx[far(e)].replay[f.seq % WINDOW].received "flit taken as new twice";
      tx[far(e)].replay[f.seq % WINDOW].received := true;
      rx[e].received[d] := true;
      rx[e].requested[d] := false;
      rx_later_frontier(e, seq_add(f.seq, 1));
      place(e, f.slot);
      rx_advance(e);
    elsif d < WINDOW then
      cover "duplicate ahead of E" true;
    elsif seq_diff(rx[e].expected, f.seq) >= 1 & seq_diff(rx[e].expected, f.seq) <= WINDOW then
      cover "duplicate behind E" true;
    else
      error "sequence number outside the window";
    end;
  end;
end;

-- Reset values of the sequence and request state
procedure restart_tx(e: end_t);
begin
  tx[e].next_seq := 0;
  tx[e].una := 0;
  undefine tx[e].replay;
  undefine tx[e].queue;
  tx[e].queued := 0;
  tx[e].last := 0;
  for c: class_t do
    tx[e].index[c] := 0;
    tx[e].credits[c] := 0;
  end;
end;

procedure restart_rx(e: end_t);
begin
  rx[e].expected := 0;
  rx[e].frontier := 0;
  for i: position_t do
    rx[e].received[i] := false;
    rx[e].requested[i] := false;
  end;
  rx[e].number := 0;
  undefine rx[e].req_newest;
  rx[e].req_newest.valid := false;
  undefine rx[e].req_older;
  rx[e].req_older.valid := false;
end;

procedure clear_buffers(e: end_t);
begin
  for c: class_t do
    for i: entry_t do
      rx[e].valid[c][i] := false;
    end;
    undefine rx[e].buffer[c];
    rx[e].read[c] := 0;
    rx[e].base[c] := 0;
    rx[e].credits[c] := DEPTH;
  end;
end;

-- Cold flush of a buffer that was not reset: keep the slots before the first
-- gap, place the new stream after them, return credit for the free space
procedure flush_buffers(e: end_t);
var kept: fill_t;
var position: entry_t;
begin
  for c: class_t do
    kept := 0;
    while kept < DEPTH & rx[e].valid[c][(rx[e].read[c] + kept) % DEPTH] do
      kept := kept + 1;
    end;
    for i: fill_t do
      if i >= kept & i < DEPTH then
        position := (rx[e].read[c] + i) % DEPTH;
        if rx[e].valid[c][position] then
          flush_dropped := true;
        end;
        rx[e].valid[c][position] := false;
        undefine rx[e].buffer[c][position];
      end;
    end;
    if kept > 0 then
      flush_kept := true;
    end;
    rx[e].base[c] := (rx[e].read[c] + kept) % DEPTH;
    rx[e].credits[c] := DEPTH - kept;
  end;
end;

startstate
begin
  for e: end_t do
    restart_tx(e);
    tx[e].epoch := 0;
    tx[e].next_seq := SEQ_START;
    tx[e].una := SEQ_START;
    tx[e].last := NUMBER_START;
    restart_rx(e);
    rx[e].expected := SEQ_START;
    rx[e].frontier := SEQ_START;
    rx[e].number := NUMBER_START;
    clear_buffers(e);
    for c: class_t do
      tx[e].remaining[c] := stream(e, c);
      tx[e].index[c] := INDEX_START;
      tx[e].credits[c] := (INDEX_START + DEPTH) % INDEX_MOD;
      rx[e].read[c] := INDEX_START % DEPTH;
      rx[e].credits[c] := (INDEX_START + DEPTH) % INDEX_MOD;
      rx[e].expect[c] := INDEX_START;
      rx[e].expect_epoch[c] := 0;
    end;
  end;
  drain();
  retrains_left := RETRAINS;
  resets_left := RESETS;
  flush_kept := false;
  flush_dropped := false;
  stream_cut := false;
end;

-- TX ticks, in order of preference
ruleset e: end_t do
  rule "send replay"
    chan[e].count < CHANNEL & live_request(e)
  ==>
  var f: flit_t;
  begin
    undefine f;
    queue_skip(e);
    f.is_data := true;
    f.seq := tx[e].queue[0];
    f.slot := tx[e].replay[f.seq % WINDOW].slot;
    queue_pop(e);
    build_header(e, f);
    push(e, f);
  end;

  ruleset c: class_t do
    rule "send new data"
      chan[e].count < CHANNEL & !live_request(e) & tx[e].remaining[c] > 0
      & outstanding(e) < WINDOW & credit_left(e, c) > 0
    ==>
    var f: flit_t;
    begin
      undefine f;
      queue_skip(e);
      f.is_data := true;
      f.seq := tx[e].next_seq;
      f.slot.cls := c;
      f.slot.index := tx[e].index[c];
      f.slot.epoch := tx[e].epoch;
      tx[e].replay[f.seq % WINDOW].slot := f.slot;
      tx[e].replay[f.seq % WINDOW].received := false;
      tx[e].index[c] := (tx[e].index[c] + 1) % INDEX_MOD;
      tx[e].remaining[c] := tx[e].remaining[c] - 1;
      tx[e].next_seq := seq_add(tx[e].next_seq, 1);
      build_header(e, f);
      push(e, f);
    end;
  end;

  rule "send NOP"
    chan[e].count < CHANNEL & !live_request(e)
  ==>
  var f: flit_t;
  begin
    undefine f;
    queue_skip(e);
    f.is_data := false;
    build_header(e, f);
    push(e, f);
  end;
end;

-- The far end accepts the oldest flit of a channel, or rejects it
ruleset e: end_t do
  rule "accept flit"
    chan[far(e)].count > 0
  ==>
  var f: flit_t;
  begin
    f := chan[far(e)].flits[0];
    pop(far(e));
    tx_take_header(e, f);
    rx_take_flit(e, f);
  end;

  rule "reject flit"
    chan[far(e)].count > 0
  ==>
  begin
    pop(far(e));
  end;
end;

-- Class readers return one credit per slot read
ruleset e: end_t do
  ruleset c: class_t do
    rule "read slot"
      rx[e].valid[c][rx[e].read[c]]
    ==>
    var s: slot_t;
    begin
      s := rx[e].buffer[c][rx[e].read[c]];
      if s.epoch = rx[e].expect_epoch[c] then
        if s.index != rx[e].expect[c] then
          error "slot delivered twice or out of order";
        end;
      else
        if s.index != 0 | s.epoch != tx[far(e)].epoch then
          error "stream after a flush does not start at its first slot";
        end;
        stream_cut := true;
        rx[e].expect_epoch[c] := s.epoch;
      end;
      rx[e].expect[c] := (s.index + 1) % INDEX_MOD;
      rx[e].valid[c][rx[e].read[c]] := false;
      undefine rx[e].buffer[c][rx[e].read[c]];
      rx[e].read[c] := (rx[e].read[c] + 1) % DEPTH;
      rx[e].credits[c] := (rx[e].credits[c] + 1) % INDEX_MOD;
    end;
  end;
end;

-- Timers may expire whenever their condition holds
ruleset e: end_t do
  ruleset i: position_t do
    rule "request timeout"
      rx[e].requested[i]
    ==>
    begin
      rx[e].requested[i] := false;
    end;
  end;

  rule "replay timeout"
    rx[e].frontier != rx[e].expected
    & exists i: position_t do rx[e].requested[i] end
  ==>
  begin
    for i: position_t do
      rx[e].requested[i] := false;
    end;
  end;
end;

-- Warm retrain: E, maps of received flits, replay entries and numbering stay
rule "warm retrain"
  retrains_left > 0
==>
begin
  retrains_left := retrains_left - 1;
  drain();
  for e: end_t do
    for i: position_t do
      rx[e].requested[i] := false;
    end;
    undefine tx[e].queue;
    tx[e].queued := 0;
  end;
end;

-- Cold restart of end r. Its own buffers and client start empty, and the far
-- buffers flush by the rule.
ruleset r: end_t do
  rule "reset one end"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    drain();
    for e: end_t do
      restart_tx(e);
      tx[e].epoch := 1 - tx[e].epoch;
      restart_rx(e);
    end;
    clear_buffers(r);
    for c: class_t do
      rx[r].expect[c] := 0;
      rx[r].expect_epoch[c] := tx[far(r)].epoch;
    end;
    flush_buffers(far(r));
  end;
end;

-- Invariants
invariant "replay entries held exactly by unacknowledged flits"
  forall e: end_t do
    forall k: position_t do
      isundefined(tx[e].replay[seq_add(tx[e].una, k) % WINDOW].slot.cls) = (k >= outstanding(e))
    end
  end;

invariant "requested and received never both set"
  forall e: end_t do
    forall i: position_t do
      !(rx[e].requested[i] & rx[e].received[i])
    end
  end;

invariant "maps empty outside E to the frontier"
  forall e: end_t do
    !rx[e].received[0] &
    forall i: position_t do
      i < window_span(e) | !rx[e].received[i] & !rx[e].requested[i]
    end
  end;

invariant "frontier never passes the far next_seq"
  forall e: end_t do
    seq_diff(rx[e].frontier, tx[far(e)].una) <= outstanding(far(e))
    & seq_diff(rx[e].expected, tx[far(e)].una) <= seq_diff(rx[e].frontier, tx[far(e)].una)
  end;

invariant "request numbers stay inside the half window"
  COPY_BY_WINDOW = 0 |
  forall e: end_t do
    (rx[far(e)].number + REQ_MOD - tx[e].last) % REQ_MOD < REQ_MOD / 2
  end;

-- Every slot sent is delivered: from any state the link can reach one where
-- nothing is unacknowledged and every class buffer has been read empty
liveness "every slot delivered and acknowledged"
  forall e: end_t do
    outstanding(e) = 0
    & forall c: class_t do tx[e].remaining[c] = 0 end
    & forall c: class_t do
        forall i: entry_t do !rx[e].valid[c][i] end
      end
  end;

cover "class 1 slot readable while a class 0 flit is missing"
  exists e: end_t do
    rx[e].valid[1][rx[e].read[1]] & window_span(e) > 0
    & tx[far(e)].replay[rx[e].expected % WINDOW].slot.cls = 0
  end;

cover "window full"
  STREAM_0 + STREAM_1 < WINDOW | exists e: end_t do outstanding(e) = WINDOW end;

cover "slots kept across a flush"
  RESETS = 0 | flush_kept;

cover "slot beyond a gap dropped by a flush"
  RESETS = 0 | flush_dropped;

cover "old stream cut, new stream delivered"
  RESETS = 0 | stream_cut;
