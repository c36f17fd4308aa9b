-- Move-and-search message protocol

-- Narrow case: an ancestor rule A at slot 1 and a longer prefix P that must
-- take slot 1. A moves up into free slot 2, then P is written into slot 1.
-- Wide case: wide rule A in pair (0, 1) moves up into free pair (2, 3), then
-- wide rule P is written into pair (0, 1). Each wide search is split into
-- LOAD_KEY and SEARCH_WIDE, and update ops may come between the two.
-- Both rules match the searched key, so the table before the command answers
-- A and the table after it answers P.
--
-- Each start state may also carry one device fault. A failed write of a move
-- target, taken or not, is followed by INVALIDATEs of the target and their
-- quarantine, and the command stops with A where it was. A failed INVALIDATE
-- of the source is reissued, and after the last attempt the command stops
-- with both copies of A in place. In the wide case a failed write of P's pair
-- is rolled back the same way, except that a failed WRITE_MASK_VALID of the
-- head is read back first and kept when the head reads valid.

const
  SLOT_COUNT: 4;
  SEARCH_COUNT: 4;
  INVALIDATE_ATTEMPTS: 4;
  STEP_MAX: 23;

  -- Narrow steps
  NARROW_DONE: 8;
  NARROW_ROLLBACK: 9;

  -- Wide steps
  WIDE_DONE: 13;
  WIDE_MOVE_ROLLBACK: 14;
  WIDE_INSERT_ROLLBACK: 18;
  WIDE_READ_BACK: 22;
  WIDE_STOPPED: 23;

type
  slot_t: 0..SLOT_COUNT-1;
  search_id_t: 0..SEARCH_COUNT-1;
  step_t: 0..STEP_MAX;
  mode_t: enum { NARROW, WIDE };
  rule_t: enum { NONE, RULE_A, RULE_P };
  search_state_t: enum { SEARCH_IDLE, SEARCH_HELD, SEARCH_ON_BUS, SEARCH_DONE };
  op_t: enum { OP_NONE, OP_ACTION, OP_WRITE_DATA, OP_WRITE_MASK_VALID,
               OP_INVALIDATE, OP_RELEASE, OP_READ_BACK, OP_END };

  entry_t: record
    valid: boolean;
    data: rule_t;
    mask: rule_t;
  end;

  search_t: record
    state: search_state_t;
    hit: boolean;
    index: slot_t;
    after_command: boolean;
    before_invalidate: array [slot_t] of boolean;
    answer: rule_t;
  end;

var
  mode: mode_t;
  device: array [slot_t] of entry_t;
  wide_key_loaded: boolean;
  action_bank: array [slot_t] of rule_t;
  searches: array [search_id_t] of search_t;
  issued: 0..SEARCH_COUNT;
  step: step_t;
  op_in_flight: boolean;
  op_failed: boolean;
  read_back_valid: boolean;
  quarantined: array [slot_t] of boolean;
  fault_step: step_t;
  fault_fired: boolean;
  attempts: 0..INVALIDATE_ATTEMPTS;

-- Narrow steps, each waiting for the response of the one before. Steps 9 and
-- 10 take a failed copy back, and steps 8, 11 and 12 end the command.
function narrow_op(s: step_t): op_t;
begin
  switch s
  case 0: return OP_ACTION;
  case 1: return OP_WRITE_DATA;
  case 2: return OP_WRITE_MASK_VALID;
  case 3: return OP_INVALIDATE;
  case 4: return OP_RELEASE;
  case 5: return OP_ACTION;
  case 6: return OP_WRITE_DATA;
  case 7: return OP_WRITE_MASK_VALID;
  case 9: return OP_INVALIDATE;
  case 10: return OP_RELEASE;
  else return OP_END;
  endswitch;
end;

function narrow_slot(s: step_t): slot_t;
begin
  if s <= 2 | s = 9 | s = 10 then return 2; else return 1; endif;
end;

function narrow_rule(s: step_t): rule_t;
begin
  if s <= 4 | s >= 8 then return RULE_A; else return RULE_P; endif;
end;

-- Wide steps: the move target (0 to 4), the source (5 to 7), P's pair (8 to
-- 12), the move rollback (14 to 16), P's rollback (18 to 20) and the head's
-- read-back (22). Steps 13, 17, 21 and 23 end the command.
function wide_op(s: step_t): op_t;
begin
  switch s
  case 0, 8: return OP_ACTION;
  case 1, 3, 9, 11: return OP_WRITE_DATA;
  case 2, 4, 10, 12: return OP_WRITE_MASK_VALID;
  case 5, 6, 14, 15, 18, 19: return OP_INVALIDATE;
  case 7, 16, 20: return OP_RELEASE;
  case 22: return OP_READ_BACK;
  else return OP_END;
  endswitch;
end;

-- Slot of each wide step; a release names the head of its pair
function wide_slot(s: step_t): slot_t;
begin
  switch s
  case 0, 3, 4, 14, 16: return 2;
  case 1, 2, 15: return 3;
  case 5, 7, 8, 11, 12, 18, 20, 22: return 0;
  case 6, 9, 10, 19: return 1;
  else return 0;
  endswitch;
end;

function wide_rule(s: step_t): rule_t;
begin
  if s >= 8 & s <= 12 then return RULE_P; else return RULE_A; endif;
end;

function step_op(s: step_t): op_t;
begin
  if mode = NARROW then return narrow_op(s); else return wide_op(s); endif;
end;

function step_slot(s: step_t): slot_t;
begin
  if mode = NARROW then return narrow_slot(s); else return wide_slot(s); endif;
end;

function step_rule(s: step_t): rule_t;
begin
  if mode = NARROW then return narrow_rule(s); else return wide_rule(s); endif;
end;

-- The command ended without P
function command_failed(): boolean;
begin
  if mode = NARROW then
    return step > NARROW_DONE;
  else
    return step_op(step) = OP_END & step != WIDE_DONE;
  endif;
end;

-- Device ops that may carry the start state's fault
function faultable(m: mode_t; s: step_t): boolean;
begin
  if m = NARROW then
    return s >= 1 & s <= 3;
  else
    return (s >= 1 & s <= 6) | (s >= 9 & s <= 12);
  endif;
end;

-- Lowest valid slot whose rule matches the key; a torn entry is an error
procedure device_search(var hit: boolean; var index: slot_t);
begin
  hit := false;
  index := 0;
  for s: slot_t do
    if !hit & device[s].valid then
      assert device[s].data = device[s].mask "valid slot with a partly written entry";
      if device[s].data != NONE then
        hit := true;
        index := s;
      endif;
    endif;
  endfor;
end;

-- Lowest aligned pair with both slots valid and matching; the whole key is
-- compared in this one step, against the register that LOAD_KEY filled
procedure device_search_wide(var hit: boolean; var index: slot_t);
var head: slot_t;
begin
  hit := false;
  index := 0;
  assert wide_key_loaded "SEARCH_WIDE without its LOAD_KEY";
  for pair: 0..SLOT_COUNT/2-1 do
    head := 2 * pair;
    if !hit & device[head].valid & device[head+1].valid then
      assert device[head].data = device[head].mask "valid head with a partly written entry";
      assert device[head+1].data = device[head+1].mask "valid tail with a partly written entry";
      assert device[head].data = device[head+1].data "search matched a pair of halves from two rules";
      if device[head].data != NONE then
        hit := true;
        index := head;
      endif;
    endif;
  endfor;
  wide_key_loaded := false;
end;

procedure clear_search(i: search_id_t);
begin
  searches[i].state := SEARCH_IDLE;
  searches[i].hit := false;
  searches[i].index := 0;
  searches[i].after_command := false;
  for s: slot_t do
    searches[i].before_invalidate[s] := false;
  endfor;
  searches[i].answer := NONE;
end;

procedure put_search_on_bus(i: search_id_t; hit: boolean; index: slot_t);
begin
  searches[i].state := SEARCH_ON_BUS;
  searches[i].hit := hit;
  searches[i].index := index;
  searches[i].after_command := step_op(step) = OP_END;
end;

ruleset m: mode_t; f: step_t do
startstate "A in place"
  mode := m;
  if faultable(m, f) then fault_step := f; else fault_step := 0; endif;
  fault_fired := false;
  attempts := 0;
  for s: slot_t do
    device[s].valid := false;
    device[s].data := NONE;
    device[s].mask := NONE;
    action_bank[s] := NONE;
    quarantined[s] := false;
  endfor;
  if m = NARROW then
    device[1].valid := true;
    device[1].data := RULE_A;
    device[1].mask := RULE_A;
    action_bank[1] := RULE_A;
  else
    for s := 0 to 1 do
      device[s].valid := true;
      device[s].data := RULE_A;
      device[s].mask := RULE_A;
    endfor;
    action_bank[0] := RULE_A;
  endif;
  wide_key_loaded := false;
  for i: search_id_t do
    clear_search(i);
  endfor;
  issued := 0;
  step := 0;
  op_in_flight := false;
  op_failed := false;
  read_back_valid := false;
endstartstate;
endruleset;

-- A narrow search goes on the bus at once and is never delayed
rule "search on the bus"
  mode = NARROW & issued < SEARCH_COUNT
==>
var hit: boolean; index: slot_t;
begin
  device_search(hit, index);
  put_search_on_bus(issued, hit, index);
  issued := issued + 1;
endrule;

-- First beat of a wide search: LOAD_KEY fills the device's key register.
-- The next first beat can only come after this search's second beat.
rule "wide first beat"
  mode = WIDE & issued < SEARCH_COUNT
  & forall i: search_id_t do searches[i].state != SEARCH_HELD endforall
==>
begin
  wide_key_loaded := true;
  searches[issued].state := SEARCH_HELD;
  issued := issued + 1;
endrule;

-- Second beat of a wide search: SEARCH_WIDE, after any number of update ops
ruleset i: search_id_t do
  rule "wide second beat"
    searches[i].state = SEARCH_HELD
  ==>
  var hit: boolean; index: slot_t;
  begin
    device_search_wide(hit, index);
    put_search_on_bus(i, hit, index);
  endrule;
endruleset;

-- The action is read at response time, some while after the bus cycle
ruleset i: search_id_t do
  rule "search reads its action"
    searches[i].state = SEARCH_ON_BUS
  ==>
  var answer: rule_t;
  begin
    if searches[i].hit then
      answer := action_bank[searches[i].index];
    else
      answer := NONE;
    endif;
    assert answer = RULE_A | answer = RULE_P "answer from neither table";
    assert !(answer = RULE_P & command_failed()) "a failed command changed an answer";
    assert !(searches[i].after_command & answer = RULE_A & !command_failed()) "search after the command saw the table before";

    -- Check that no search sees the table before after an older one saw the table after
    if answer = RULE_A then
      for j: search_id_t do
        if j < i then
          assert searches[j].answer != RULE_P "search saw the table before after an older one saw the table after";
        endif;
      endfor;
    endif;
    searches[i].answer := answer;
    searches[i].state := SEARCH_DONE;
  endrule;
endruleset;

-- A device op that may fail here: the start state's faulty write, once, or
-- each attempt of the faulty INVALIDATE
function may_fail(): boolean;
begin
  if step != fault_step then
    return false;
  elsif step_op(step) = OP_INVALIDATE then
    return attempts < INVALIDATE_ATTEMPTS;
  else
    return !fault_fired;
  endif;
end;

-- The update engine issues its next op once the last one has answered. An op
-- that fails may or may not have taken effect in the device, and which one
-- is decided here, at its bus cycle.
ruleset fails: boolean; applied: boolean do
  rule "update op on the bus"
    !op_in_flight & step_op(step) != OP_END & step_op(step) != OP_RELEASE
    & (fails -> (may_fail() & step_op(step) != OP_ACTION & step_op(step) != OP_READ_BACK))
    & (!fails -> applied)
  ==>
  var target: slot_t;
  begin
    target := step_slot(step);
    op_failed := fails;
    switch step_op(step)
    case OP_ACTION:
      assert !quarantined[target] "action written into a quarantined slot";
      action_bank[target] := step_rule(step);
      step := step + 1;
    case OP_WRITE_DATA:
      assert !quarantined[target] "data written into a quarantined slot";
      assert !device[target].valid "data written under a valid entry";
      if applied then
        device[target].data := step_rule(step);
      endif;
      op_in_flight := true;
    case OP_WRITE_MASK_VALID:
      assert device[target].data = step_rule(step) "mask set over other data";
      if applied then
        device[target].mask := step_rule(step);
        device[target].valid := true;
      endif;
      op_in_flight := true;
    case OP_INVALIDATE:
      if applied then
        device[target].valid := false;
        device[target].data := NONE;
        device[target].mask := NONE;
      endif;
      for i: search_id_t do
        if searches[i].state = SEARCH_ON_BUS then
          searches[i].before_invalidate[target] := true;
        endif;
      endfor;
      op_in_flight := true;
    case OP_READ_BACK:
      read_back_valid := device[target].valid & device[target].mask = RULE_P;
      op_in_flight := true;
    endswitch;
  endrule;
endruleset;

-- A clean INVALIDATE puts its slot into quarantine. A failed write leads to
-- the rollback of its target, except that a failed commit is read back. A
-- failed INVALIDATE is reissued, and after the last attempt the command stops
-- with both copies accounted for.
rule "op response"
  op_in_flight
==>
begin
  op_in_flight := false;
  if op_failed then
    op_failed := false;
    fault_fired := true;
    if step_op(step) = OP_INVALIDATE then
      attempts := attempts + 1;
      if attempts = INVALIDATE_ATTEMPTS then
        if mode = NARROW then
          step := 12;
        else
          step := WIDE_STOPPED;
        endif;
      endif;
    elsif mode = NARROW then
      step := NARROW_ROLLBACK;
    elsif step <= 4 then
      step := WIDE_MOVE_ROLLBACK;
    elsif step = 12 then
      step := WIDE_READ_BACK;
    else
      step := WIDE_INSERT_ROLLBACK;
    endif;
  elsif step_op(step) = OP_READ_BACK then
    if read_back_valid then
      step := WIDE_DONE;
    else
      step := WIDE_INSERT_ROLLBACK;
    endif;
    read_back_valid := false;
  else
    if step_op(step) = OP_INVALIDATE then
      quarantined[step_slot(step)] := true;
    endif;
    step := step + 1;
  endif;
endrule;

-- A slot leaves quarantine once every search that was on the bus at its
-- INVALIDATE has read its action
ruleset s: slot_t do
  rule "quarantine release"
    quarantined[s] &
    forall i: search_id_t do
      !(searches[i].state = SEARCH_ON_BUS & searches[i].before_invalidate[s])
    endforall
  ==>
  begin
    quarantined[s] := false;
    for i: search_id_t do
      searches[i].before_invalidate[s] := false;
    endfor;
  endrule;
endruleset;

-- The engine writes a slot again only once it is released, and a pair only
-- once both of its slots are
rule "released"
  step_op(step) = OP_RELEASE
  & !quarantined[step_slot(step)]
  & (mode = NARROW | !quarantined[step_slot(step) + 1])
==>
begin
  step := step + 1;
endrule;

rule "all done"
  step_op(step) = OP_END &
  forall i: search_id_t do
    searches[i].state != SEARCH_ON_BUS & searches[i].state != SEARCH_HELD
  endforall
==>
begin
  for i: search_id_t do
    assert !(command_failed() & searches[i].answer = RULE_P) "a failed command changed an answer";
    clear_search(i);
  endfor;
endrule;

invariant "no valid slot holds a partly written entry"
  forall s: slot_t do
    device[s].valid -> (device[s].data = device[s].mask)
  endforall;

invariant "a valid slot's action belongs to its rule"
  forall s: slot_t do
    (mode = NARROW & device[s].valid) -> (action_bank[s] = device[s].data)
  endforall;

invariant "a valid pair's action belongs to its rule"
  forall pair: 0..SLOT_COUNT/2-1 do
    (mode = WIDE & device[2*pair].valid & device[2*pair+1].valid)
      -> (action_bank[2*pair] = device[2*pair].data)
  endforall;

invariant "a quarantined slot is not valid"
  forall s: slot_t do
    quarantined[s] -> !device[s].valid
  endforall;
