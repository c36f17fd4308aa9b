-- Move-and-search message protocol

-- Three slots, an ancestor rule A at slot 1 and a longer prefix P that must
-- take slot 1: A moves up into free slot 2, then P is written into slot 1.
-- Both rules match the searched key, so the table before the command answers
-- A and the table after it answers P.
--
-- Each start state may also carry one device fault on the move. A failed
-- WRITE_DATA or WRITE_MASK_VALID of the move, taken or not, is followed by an
-- INVALIDATE of slot 2 and its quarantine, and the command stops with A where
-- it was. A failed INVALIDATE of slot 1 is reissued, and after the last
-- attempt the command stops with both copies of A in place.

const
  SLOT_COUNT: 3;
  SEARCH_COUNT: 3;
  INVALIDATE_ATTEMPTS: 4;

type
  slot_t: 0..SLOT_COUNT-1;
  search_id_t: 0..SEARCH_COUNT-1;
  rule_t: enum { NONE, RULE_A, RULE_P };
  search_state_t: enum { SEARCH_IDLE, SEARCH_ON_BUS, SEARCH_DONE };
  op_t: enum { OP_NONE, OP_ACTION, OP_WRITE_DATA, OP_WRITE_MASK_VALID,
               OP_INVALIDATE, OP_RELEASE, OP_END };
  fault_t: enum { FAULT_NONE, FAULT_DATA, FAULT_MASK, FAULT_INVALIDATE };
  step_t: 0..12;

  entry_t: record
    valid: boolean;
    data: rule_t;
    mask: rule_t;
  end;

  search_t: record
    state: search_state_t;
    hit: boolean;
    index: slot_t;
    before_invalidate: boolean;
    answer: rule_t;
  end;

var
  device: array [slot_t] of entry_t;
  action_bank: array [slot_t] of rule_t;
  searches: array [search_id_t] of search_t;
  issued: 0..SEARCH_COUNT;
  step: step_t;
  op_in_flight: boolean;
  response_due: boolean;
  quarantined: array [slot_t] of boolean;
  fault: fault_t;
  fault_fired: boolean;
  attempts: 0..INVALIDATE_ATTEMPTS;

-- The command's steps, each waiting for the response of the one before; steps
-- 9 and 10 take a failed copy back, and steps 8, 11 and 12 end the command
function step_op(s: step_t): op_t;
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

function step_slot(s: step_t): slot_t;
begin
  if s <= 2 | s = 9 | s = 10 then return 2; else return 1; endif;
end;

function step_rule(s: step_t): rule_t;
begin
  if s <= 4 | s >= 8 then return RULE_A; else return RULE_P; endif;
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

ruleset f: fault_t do
startstate "A in slot 1"
  fault := f;
  fault_fired := false;
  attempts := 0;
  for s: slot_t do
    device[s].valid := false;
    device[s].data := NONE;
    device[s].mask := NONE;
    action_bank[s] := NONE;
    quarantined[s] := false;
  endfor;
  device[1].valid := true;
  device[1].data := RULE_A;
  device[1].mask := RULE_A;
  action_bank[1] := RULE_A;
  for i: search_id_t do
    searches[i].state := SEARCH_IDLE;
    searches[i].hit := false;
    searches[i].index := 0;
    searches[i].before_invalidate := false;
    searches[i].answer := NONE;
  endfor;
  issued := 0;
  step := 0;
  op_in_flight := false;
  response_due := false;
endstartstate;
endruleset;

-- A search goes on the bus at once and is never delayed
rule "search on the bus"
  issued < SEARCH_COUNT
==>
var hit: boolean; index: slot_t;
begin
  device_search(hit, index);
  searches[issued].state := SEARCH_ON_BUS;
  searches[issued].hit := hit;
  searches[issued].index := index;
  searches[issued].before_invalidate := false;
  issued := issued + 1;
endrule;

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
    assert !(answer = RULE_P & step >= 9) "a failed command changed an answer";
    -- A search issued after one that saw the new table must see it too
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

-- The update engine issues its next op once the last one has answered
rule "update op on the bus"
  !op_in_flight & !response_due & step_op(step) != OP_END & step_op(step) != OP_RELEASE
==>
var target: slot_t;
begin
  target := step_slot(step);
  switch step_op(step)
  case OP_ACTION:
    assert !quarantined[target] "action written into a quarantined slot";
    action_bank[target] := step_rule(step);
    step := step + 1;
  case OP_WRITE_DATA:
    assert !quarantined[target] "data written into a quarantined slot";
    assert !device[target].valid "data written under a valid entry";
    device[target].data := step_rule(step);
    op_in_flight := true;
  case OP_WRITE_MASK_VALID:
    assert device[target].data = step_rule(step) "mask set over other data";
    device[target].mask := step_rule(step);
    device[target].valid := true;
    op_in_flight := true;
  case OP_INVALIDATE:
    device[target].valid := false;
    device[target].data := NONE;
    device[target].mask := NONE;
    for i: search_id_t do
      if searches[i].state = SEARCH_ON_BUS then
        searches[i].before_invalidate := true;
      endif;
    endfor;
    op_in_flight := true;
  endswitch;
endrule;

rule "op response"
  op_in_flight
==>
begin
  op_in_flight := false;
  if step_op(step) = OP_INVALIDATE then
    quarantined[step_slot(step)] := true;
  endif;
  step := step + 1;
endrule;

-- A failed write of the move may or may not have taken effect; either way the
-- copy is invalidated and quarantined, and the command stops
ruleset taken: boolean do
  rule "move write fails"
    op_in_flight & !fault_fired
    & ((fault = FAULT_DATA & step = 1) | (fault = FAULT_MASK & step = 2))
  ==>
  begin
    op_in_flight := false;
    fault_fired := true;
    if !taken then
      if step = 1 then
        device[2].data := NONE;
      else
        device[2].mask := NONE;
        device[2].valid := false;
      endif;
    endif;
    step := 9;
  endrule;
endruleset;

-- A failed INVALIDATE of the source is reissued; after the last attempt the
-- command stops and both copies stay accounted for
ruleset taken: boolean do
  rule "source invalidate fails"
    op_in_flight & fault = FAULT_INVALIDATE & step = 3
  ==>
  begin
    op_in_flight := false;
    fault_fired := true;
    if !taken then
      device[1].valid := true;
      device[1].data := RULE_A;
      device[1].mask := RULE_A;
    endif;
    attempts := attempts + 1;
    if attempts = INVALIDATE_ATTEMPTS then
      step := 12;
    endif;
  endrule;
endruleset;

-- Release waits for every search that was on the bus before the invalidate
rule "quarantine release"
  step_op(step) = OP_RELEASE &
  forall i: search_id_t do
    !(searches[i].state = SEARCH_ON_BUS & searches[i].before_invalidate)
  endforall
==>
begin
  for s: slot_t do
    quarantined[s] := false;
  endfor;
  step := step + 1;
endrule;

rule "all done"
  step_op(step) = OP_END &
  forall i: search_id_t do searches[i].state != SEARCH_ON_BUS endforall
==>
begin
  for i: search_id_t do
    searches[i].state := SEARCH_IDLE;
    searches[i].hit := false;
    searches[i].index := 0;
    searches[i].before_invalidate := false;
    searches[i].answer := NONE;
  endfor;
endrule;

invariant "no valid slot holds a partly written entry"
  forall s: slot_t do
    device[s].valid -> (device[s].data = device[s].mask)
  endforall;

invariant "a valid slot's action belongs to its rule"
  forall s: slot_t do
    device[s].valid -> (action_bank[s] = device[s].data)
  endforall;

invariant "a quarantined slot is not valid"
  forall s: slot_t do
    quarantined[s] -> !device[s].valid
  endforall;
