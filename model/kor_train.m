-- Training handshake of two adapters, one step per training set (4 cycles)

const
  -- Channel delay each way, in sets, set per run by the Makefile
  DELAY: 8;

  -- Retrain commands the environment may issue, to either side at any set
  RETRAINS: 3;

  -- Training rules
  FOUND_SETS: 6;
  READY_SETS: 4;
  COUNTDOWN_SETS: 8;
  SEEN_SETS: 2;
  EPOCHS: 4;

  -- Checker count of trainings, wider than the epoch so that an epoch that
  -- has wrapped can be told from the current one
  TRAININGS: 8;

type
  side_t: enum {A, B};
  position_t: 0..DELAY-1;
  value_t: 0..COUNTDOWN_SETS-1;
  epoch_t: 0..EPOCHS-1;
  training_t: 0..TRAININGS-1;
  found_t: 0..FOUND_SETS;
  ready_count_t: 0..READY_SETS;
  seen_t: 0..SEEN_SETS;
  commands_t: 0..RETRAINS;

  tx_t: enum {TRAIN, READY, COUNTDOWN, FLIT};
  rx_t: enum {TRAINING, TRAINED, FLIT_MODE};

  -- What one set time on the lanes carries: zeros, one training set, or
  -- flit beats (state FLIT). training and answers are checker fields, the
  -- exact counts behind epoch and echo.
  word_t: record
    zeros: boolean;
    state: tx_t;
    value: value_t;
    epoch: epoch_t;
    echo: epoch_t;
    training: training_t;
    answers: training_t;
  end;

var
  -- TX
  tx: array [side_t] of tx_t;
  countdown: array [side_t] of value_t;
  countdown_echo: array [side_t] of epoch_t;
  back_to_ready: array [side_t] of boolean;

  -- RX
  rx: array [side_t] of rx_t;
  found: array [side_t] of found_t;
  last_epoch: array [side_t] of epoch_t;
  ready_count: array [side_t] of ready_count_t;
  ready_epoch: array [side_t] of epoch_t;
  armed: array [side_t] of boolean;
  wait: array [side_t] of value_t;
  seen: array [side_t] of seen_t;
  restart_due: array [side_t] of boolean;

  -- Epoch of each side's training
  epoch: array [side_t] of epoch_t;

  -- Checker fields: the exact training count of each side, the one behind
  -- the ready run, the one its countdown answers and the one the countdown
  -- that armed its RX answers
  training: array [side_t] of training_t;
  ready_training: array [side_t] of training_t;
  countdown_answers: array [side_t] of training_t;
  armed_by: array [side_t] of training_t;

  -- Channel into each side, entry 0 arrives next
  lanes: array [side_t] of array [position_t] of word_t;

  -- Commands, and the retrains on training sets seen in flit mode
  commands_left: commands_t;
  commands_used: commands_t;
  followed: 0..RETRAINS+1;

function partner(s: side_t): side_t;
begin
  return s = A ? B : A;
end;

function is_set(w: word_t): boolean;
begin
  return !w.zeros & w.state != FLIT;
end;

function settled(): boolean;
begin
  return forall s: side_t do
    tx[s] = FLIT & rx[s] = FLIT_MODE &
    forall i: position_t do !lanes[s][i].zeros & lanes[s][i].state = FLIT end
  end;
end;

-- Epoch rules
function counts_as_ready(s: side_t; w: word_t): boolean;
begin
  return (w.state = READY | w.state = COUNTDOWN) & w.echo = epoch[s];
end;

function continues_run(s: side_t; w: word_t): boolean;
begin
  return ready_count[s] > 0 & w.epoch = ready_epoch[s];
end;

function arms(s: side_t; w: word_t): boolean;
begin
  return w.state = COUNTDOWN & w.echo = epoch[s] & w.value > 0;
end;

function shows_restart(s: side_t; w: word_t): boolean;
begin
  return (tx[s] = COUNTDOWN | tx[s] = FLIT) & w.epoch != countdown_echo[s];
end;

-- Word sent by a TX in its current state. The echo of a TRAIN set is read
-- by no rule, so it is left undefined to keep the channels small.
function sent(s: side_t): word_t;
var w: word_t;
begin
  undefine w;
  w.zeros := false;
  w.state := tx[s];
  if tx[s] != FLIT then
    w.epoch := epoch[s];
    w.training := training[s];
  end;
  if tx[s] = READY then
    w.echo := last_epoch[s];
  end;
  if tx[s] = COUNTDOWN then
    w.value := countdown[s];
    w.echo := countdown_echo[s];
    w.answers := countdown_answers[s];
  end;
  return w;
end;

-- Entry to training, by a command or by training sets seen in flit mode
procedure enter_training(s: side_t);
begin
  tx[s] := TRAIN;
  undefine countdown[s];
  undefine countdown_echo[s];
  undefine countdown_answers[s];
  back_to_ready[s] := false;

  rx[s] := TRAINING;
  found[s] := 0;
  ready_count[s] := 0;
  undefine ready_epoch[s];
  undefine ready_training[s];
  armed[s] := false;
  undefine wait[s];
  undefine armed_by[s];
  undefine seen[s];
  restart_due[s] := false;

  epoch[s] := (epoch[s] + 1) % EPOCHS;
  training[s] := (training[s] + 1) % TRAININGS;
end;

-- A good set read by a trained RX
procedure read_set(s: side_t; w: word_t);
begin
  last_epoch[s] := w.epoch;

  -- Ready count
  if counts_as_ready(s, w) then
    if !continues_run(s, w) then
      ready_count[s] := 0;
      ready_epoch[s] := w.epoch;
    end;
    if ready_count[s] < READY_SETS then
      ready_count[s] := ready_count[s] + 1;
    end;
    ready_training[s] := w.training;
  else
    ready_count[s] := 0;
    undefine ready_epoch[s];
    undefine ready_training[s];
  end;

  -- Arm and disarm of the flit start
  if w.state = COUNTDOWN then
    if arms(s, w) then
      if !armed[s] then
        armed[s] := true;
        wait[s] := w.value;
        armed_by[s] := w.answers;
        cover "armed by a countdown whose sender has restarted since"
          w.training != training[partner(s)];
      end;
    else
      cover "countdown of an earlier training ignored" w.echo != epoch[s];
    end;
  elsif armed[s] then
    cover "flit start disarmed" true;
    armed[s] := false;
    undefine wait[s];
    undefine armed_by[s];
  end;

  -- Partner restarted
  if shows_restart(s, w) then
    back_to_ready[s] := true;
  end;
end;

-- Training sets seen in flit mode
procedure watch(s: side_t; w: word_t);
begin
  if is_set(w) then
    seen[s] := seen[s] + 1;
    if seen[s] = SEEN_SETS then
      restart_due[s] := true;
      seen[s] := 0;
    end;
  else
    seen[s] := 0;
  end;
end;

procedure receive(s: side_t; w: word_t);
begin
  switch rx[s]
  case TRAINING:
    if is_set(w) then
      found[s] := found[s] + 1;
    else
      found[s] := 0;
    end;
    if found[s] = FOUND_SETS then
      rx[s] := TRAINED;
      undefine found[s];
    end;

  case TRAINED:
    if armed[s] & wait[s] = 0 then
      rx[s] := FLIT_MODE;
      armed[s] := false;
      undefine wait[s];
      seen[s] := 0;
      watch(s, w);
    else
      if armed[s] then
        wait[s] := wait[s] - 1;
      end;
      if is_set(w) then
        read_set(s, w);
      end;
    end;

  case FLIT_MODE:
    watch(s, w);
  end;
end;

-- TX at the set boundary
procedure boundary(s: side_t);
begin
  if restart_due[s] then
    if followed <= RETRAINS then
      followed := followed + 1;
    end;
    enter_training(s);

  elsif back_to_ready[s] then
    cover "TX back to READY for a restarted partner" tx[s] = FLIT;
    tx[s] := READY;
    undefine countdown[s];
    undefine countdown_echo[s];
    undefine countdown_answers[s];
    back_to_ready[s] := false;

  else
    switch tx[s]
    case TRAIN:
      if rx[s] != TRAINING then
        tx[s] := READY;
      end;
    case READY:
      if ready_count[s] = READY_SETS then
        tx[s] := COUNTDOWN;
        countdown[s] := COUNTDOWN_SETS - 1;
        countdown_echo[s] := ready_epoch[s];
        countdown_answers[s] := ready_training[s];
      end;
    case COUNTDOWN:
      if countdown[s] = 0 then
        tx[s] := FLIT;
        undefine countdown[s];
      else
        countdown[s] := countdown[s] - 1;
      end;
    case FLIT:
    end;
  end;
end;

startstate
begin
  for s: side_t do
    -- The first training after reset has epoch 0
    epoch[s] := EPOCHS - 1;
    training[s] := TRAININGS - 1;
    enter_training(s);
    last_epoch[s] := 0;
    for i: position_t do
      undefine lanes[s][i];
      lanes[s][i].zeros := true;
    end;
  end;
  commands_left := RETRAINS;
  commands_used := 0;
  followed := 0;
end;

-- Both TXs send, both channels move, both RXs read, then both TXs move on
rule "one set time"
  true
==>
var arriving: array [side_t] of word_t;
begin
  for s: side_t do
    arriving[s] := lanes[s][0];
    for i: position_t do
      if i < DELAY - 1 then
        lanes[s][i] := lanes[s][i + 1];
      end;
    end;
    lanes[s][DELAY - 1] := sent(partner(s));
  end;

  for s: side_t do
    receive(s, arriving[s]);
  end;

  for s: side_t do
    boundary(s);
  end;
end;

ruleset s: side_t do
  rule "retrain command"
    commands_left > 0
  ==>
  begin
    cover "command with the link up" settled();
    cover "command during the partner's countdown" tx[partner(s)] = COUNTDOWN;
    commands_left := commands_left - 1;
    commands_used := commands_used + 1;
    enter_training(s);
  end;
end;

-- The environment may stop before its last command
rule "no more commands"
  commands_left > 0
==>
begin
  commands_left := 0;
end;

invariant "flit mode only on a countdown that answers the current training"
  forall s: side_t do
    (armed[s] | rx[s] = FLIT_MODE) -> armed_by[s] = training[s]
  end;

invariant "a restart makes the partner restart at most once"
  followed <= commands_used;

liveness "the link comes up once the commands are used up"
  commands_left = 0 & settled();

cover "partner followed into training"
  followed > 0;
