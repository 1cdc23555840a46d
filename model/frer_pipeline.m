-- sequence recovery read-modify-write pipeline, cycle by cycle

const
  SEQ_SPACE: 8;
  HISTORY: 3;
  NUM_FUNCTIONS: 2;

type
  seq_t: 0..SEQ_SPACE - 1;
  function_t: 0..NUM_FUNCTIONS - 1;
  offset_t: 0..HISTORY - 1;

  recovery_t: record
    take_any: boolean;
    last: seq_t;
    history: array [offset_t] of boolean;
  end;

  op_kind_t: enum { FRAME, TIMEOUT };

  -- ghost fields: expect and reference are the sequential reference's results
  stage_t: record
    valid: boolean;
    kind: op_kind_t;
    func: function_t;
    seq: seq_t;
    operand: recovery_t;
    result: recovery_t;
    accept: boolean;
    expect: boolean;
    reference: recovery_t;
  end;

var
  ram: array [function_t] of recovery_t;
  read_stage: stage_t;
  write_stage: stage_t;
  written_stage: stage_t;

  -- sequential reference and the numbers it has passed within its window
  sequential: array [function_t] of recovery_t;
  passed: array [function_t] of array [seq_t] of boolean;

function distance(later: seq_t; earlier: seq_t): seq_t;
begin
  return (later + SEQ_SPACE - earlier) % SEQ_SPACE;
end;

function cleared(): recovery_t;
var
  state: recovery_t;
begin
  state.take_any := true;
  state.last := 0;
  for offset: offset_t do
    state.history[offset] := false;
  end;
  return state;
end;

-- vector recovery: history[k] records whether last - k was passed
function recover(state: recovery_t; seq: seq_t; var accept: boolean): recovery_t;
var
  next: recovery_t;
  delta: seq_t;
begin
  next := state;
  accept := false;
  if state.take_any then
    next.take_any := false;
    next.last := seq;
    for offset: offset_t do
      next.history[offset] := (offset = 0);
    end;
    accept := true;
  else
    delta := distance(seq, state.last);
    if delta = 0 then
      -- duplicate of the newest number
    elsif delta < HISTORY then
      -- ahead: shift the window
      next.last := seq;
      for offset: offset_t do
        if offset = 0 then
          next.history[offset] := true;
        elsif offset >= delta then
          next.history[offset] := state.history[offset - delta];
        else
          next.history[offset] := false;
        end;
      end;
      accept := true;
    elsif delta > SEQ_SPACE - HISTORY then
      -- behind within the window
      if !state.history[SEQ_SPACE - delta] then
        next.history[SEQ_SPACE - delta] := true;
        accept := true;
      end;
    end;
    -- otherwise a rogue number, dropped without a state change
  end;
  return next;
end;

function apply(state: recovery_t; kind: op_kind_t; seq: seq_t; var accept: boolean): recovery_t;
begin
  if kind = TIMEOUT then
    accept := false;
    return cleared();
  end;
  return recover(state, seq, accept);
end;

procedure idle(var stage: stage_t);
begin
  undefine stage;
  stage.valid := false;
end;

procedure track_passed(func: function_t; kind: op_kind_t; seq: seq_t; accept: boolean; after: recovery_t);
begin
  if kind = TIMEOUT then
    for s: seq_t do
      passed[func][s] := false;
    end;
  elsif accept then
    assert !passed[func][seq] "number passed twice within the history";
    passed[func][seq] := true;
    for s: seq_t do
      if distance(after.last, s) >= HISTORY then
        passed[func][s] := false;
      end;
    end;
  end;
end;

-- one clock edge: write back, compute with forwarding, read for the arriving op
procedure clock(arrive: boolean; kind: op_kind_t; func: function_t; seq: seq_t);
var
  next_read: stage_t;
  next_write: stage_t;
  operand: recovery_t;
  accept: boolean;
  seq_in: seq_t;
begin
  -- read: the memory returns the contents before this cycle's write
  idle(next_read);
  if arrive then
    next_read.valid := true;
    next_read.kind := kind;
    next_read.func := func;
    if kind = FRAME then
      next_read.seq := seq;
    end;
    next_read.operand := ram[func];
    sequential[func] := apply(sequential[func], kind, seq, accept);
    next_read.expect := accept;
    next_read.reference := sequential[func];
  end;

  -- compute: the read missed the write at its own edge and the one at this edge
  idle(next_write);
  if read_stage.valid then
    operand := read_stage.operand;
    if written_stage.valid & written_stage.func = read_stage.func then
      operand := written_stage.result;
    end;
    if write_stage.valid & write_stage.func = read_stage.func then
      operand := write_stage.result;
    end;
    seq_in := 0;
    if read_stage.kind = FRAME then
      seq_in := read_stage.seq;
    end;
    next_write := read_stage;
    next_write.result := apply(operand, read_stage.kind, seq_in, accept);
    next_write.accept := accept;
    undefine next_write.operand;
    assert accept = read_stage.expect "pipeline decision differs from the reference";
    assert next_write.result = read_stage.reference "pipeline state differs from the reference";
    track_passed(read_stage.func, read_stage.kind, seq_in, accept, next_write.result);
  end;

  -- write stage
  if write_stage.valid then
    ram[write_stage.func] := write_stage.result;
  end;

  written_stage := write_stage;
  if written_stage.valid then
    undefine written_stage.operand;
    undefine written_stage.reference;
    undefine written_stage.expect;
    undefine written_stage.accept;
    undefine written_stage.seq;
    undefine written_stage.kind;
  end;
  write_stage := next_write;
  if write_stage.valid then
    undefine write_stage.reference;
    undefine write_stage.expect;
  end;
  read_stage := next_read;
end;

startstate "after reset"
begin
  for func: function_t do
    ram[func] := cleared();
    sequential[func] := cleared();
    for s: seq_t do
      passed[func][s] := false;
    end;
  end;
  idle(read_stage);
  idle(write_stage);
  idle(written_stage);
end;

rule "no arrival"
  true
==>
begin
  clock(false, FRAME, 0, 0);
end;

ruleset func: function_t; seq: seq_t do
  rule "frame"
    true
  ==>
  begin
    clock(true, FRAME, func, seq);
  end;
end;

ruleset func: function_t do
  rule "recovery timeout"
    true
  ==>
  begin
    clock(true, TIMEOUT, func, 0);
  end;
end;

-- with the pipeline empty, the memory holds the reference state
invariant "no lost state"
  (!read_stage.valid & !write_stage.valid)
  ->
  forall func: function_t do ram[func] = sequential[func] end;
