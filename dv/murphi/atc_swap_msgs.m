-- Table swap between the two beats of a wide search

-- Table 0 is searched by wide requests and starts on region 0, whose pair
-- (0, 1) holds wide rule A. Wide rule B, for the same key, is built in the
-- spare region 1 at pair (2, 3), and a SWAP then maps table 0 to region 1 and
-- table 1 to region 0. After the SWAP's completion the old region is either
-- swapped back at once or flushed for reuse. Every op may fall between the
-- LOAD_KEY and the SEARCH_WIDE of a search.

const
  SEARCH_COUNT: 4;
  STEP_MAX: 12;

  -- Steps shared by both scripts
  STEP_SWAP: 5;
  STEP_SWAP_COMPLETION: 6;

  -- Steps of the undo script
  STEP_SWAP_BACK: 7;
  STEP_SWAP_BACK_COMPLETION: 8;

  -- Steps of the recycle script
  STEP_FLUSH: 7;
  STEP_FLUSH_RELEASE: 10;

type
  slot_t: 0..3;
  region_t: 0..1;
  search_id_t: 0..SEARCH_COUNT-1;
  command_t: 0..3;
  step_t: 0..STEP_MAX;
  script_t: enum { UNDO, RECYCLE };
  rule_t: enum { NONE, RULE_A, RULE_B };
  search_state_t: enum { SEARCH_IDLE, SEARCH_HELD, SEARCH_ON_BUS, SEARCH_DONE };
  op_t: enum { OP_ACTION, OP_WRITE_DATA, OP_WRITE_MASK_VALID, OP_SWAP,
               OP_COMPLETION, OP_FLUSH_OVERRIDE, OP_INVALIDATE, OP_RELEASE,
               OP_CLEAR_ACTION, OP_END };

  entry_t: record
    valid: boolean;
    region: region_t;
    data: rule_t;
    mask: rule_t;
  end;

  search_t: record
    state: search_state_t;
    command: command_t;
    issue_commits: 0..2;
    hit: boolean;
    index: slot_t;
    map_answer: rule_t;
    answer: rule_t;
    before_invalidate: boolean;
  end;

var
  script: script_t;
  step: step_t;
  device: array [slot_t] of entry_t;
  wide_key_loaded: boolean;
  action_bank: array [slot_t] of rule_t;
  table_map: array [region_t] of region_t;
  region_rule: array [region_t] of rule_t;
  flush_override: array [region_t] of boolean;
  quarantined: boolean;
  commits: 0..2;
  searches: array [search_id_t] of search_t;
  issued: 0..SEARCH_COUNT;

-- Build B (action, tail, head), then the SWAP and its completion
function step_op(s: step_t): op_t;
begin
  switch s
  case 0: return OP_ACTION;
  case 1, 3: return OP_WRITE_DATA;
  case 2, 4: return OP_WRITE_MASK_VALID;
  case STEP_SWAP: return OP_SWAP;
  case STEP_SWAP_COMPLETION: return OP_COMPLETION;
  endswitch;
  if script = UNDO then
    switch s
    case STEP_SWAP_BACK: return OP_SWAP;
    case STEP_SWAP_BACK_COMPLETION: return OP_COMPLETION;
    else return OP_END;
    endswitch;
  else
    switch s
    case STEP_FLUSH: return OP_FLUSH_OVERRIDE;
    case 8, 9: return OP_INVALIDATE;
    case STEP_FLUSH_RELEASE: return OP_RELEASE;
    case 11: return OP_CLEAR_ACTION;
    else return OP_END;
    endswitch;
  endif;
end;

-- Slot of each write: B's tail then head, then the old pair's head and tail
function step_slot(s: step_t): slot_t;
begin
  switch s
  case 0, 3, 4: return 2;
  case 1, 2: return 3;
  case 9: return 1;
  else return 0;
  endswitch;
end;

-- Lowest aligned pair with both slots valid whose halves match the key in the
-- given regions; the head's region comes from the register side
procedure device_search_wide(head_region: region_t; tail_region: region_t;
                             var hit: boolean; var index: slot_t);
var head: slot_t;
begin
  hit := false;
  index := 0;
  assert wide_key_loaded "SEARCH_WIDE without its LOAD_KEY";
  for pair: 0..1 do
    head := 2 * pair;
    if !hit & device[head].valid & device[head+1].valid then
      assert device[head].data = device[head].mask "valid head with a partly written entry";
      assert device[head+1].data = device[head+1].mask "valid tail with a partly written entry";
      if device[head].region = head_region & device[head+1].region = tail_region
         & device[head].data != NONE & device[head+1].data != NONE then
        assert device[head].data = device[head+1].data "search matched a pair of halves from two rules";
        assert device[head].region = device[head+1].region "search matched a pair of halves from two regions";
        hit := true;
        index := head;
      endif;
    endif;
  endfor;
  wide_key_loaded := false;
end;

-- Command running at a step: the INSERT of B, the SWAP, then the SWAP back or
-- the flush of the old region, and 3 once the script has ended
function running_command(s: step_t): command_t;
begin
  if s < STEP_SWAP then
    return 0;
  elsif s <= STEP_SWAP_COMPLETION then
    return 1;
  elsif step_op(s) != OP_END then
    return 2;
  else
    return 3;
  endif;
end;

-- Rule that table 0 answers with before and after each command
function table_before(c: command_t): rule_t;
begin
  if c <= 1 | (c = 3 & script = UNDO) then return RULE_A; else return RULE_B; endif;
end;

function table_after(c: command_t): rule_t;
begin
  if c = 0 | (c >= 2 & script = UNDO) then return RULE_A; else return RULE_B; endif;
end;

procedure clear_search(i: search_id_t);
begin
  searches[i].state := SEARCH_IDLE;
  searches[i].command := 0;
  searches[i].issue_commits := 0;
  searches[i].hit := false;
  searches[i].index := 0;
  searches[i].map_answer := NONE;
  searches[i].answer := NONE;
  searches[i].before_invalidate := false;
end;

ruleset chosen: script_t do
startstate "A live in region 0"
  script := chosen;
  step := 0;
  for s: slot_t do
    device[s].valid := false;
    device[s].region := s / 2;
    device[s].data := NONE;
    device[s].mask := NONE;
    action_bank[s] := NONE;
  endfor;
  for s := 0 to 1 do
    device[s].valid := true;
    device[s].data := RULE_A;
    device[s].mask := RULE_A;
  endfor;
  action_bank[0] := RULE_A;
  wide_key_loaded := false;
  for r: region_t do
    table_map[r] := r;
    flush_override[r] := false;
  endfor;
  region_rule[0] := RULE_A;
  region_rule[1] := NONE;
  quarantined := false;
  commits := 0;
  for i: search_id_t do
    clear_search(i);
  endfor;
  issued := 0;
endstartstate;
endruleset;

-- First beat of a search of table 0: LOAD_KEY loads the key bits only. The
-- next first beat can only come after this search's second beat.
rule "wide first beat"
  issued < SEARCH_COUNT
  & forall i: search_id_t do searches[i].state != SEARCH_HELD endforall
==>
begin
  wide_key_loaded := true;
  searches[issued].state := SEARCH_HELD;
  issued := issued + 1;
endrule;

-- Second beat: the map is read here, and SEARCH_WIDE takes that region for
-- both halves. The running command and the rule of the region are noted for
-- the checks.
ruleset i: search_id_t do
  rule "wide second beat"
    searches[i].state = SEARCH_HELD
  ==>
  var hit: boolean; index: slot_t; region: region_t;
  begin
    region := table_map[0];
    searches[i].command := running_command(step);
    searches[i].issue_commits := commits;
    searches[i].map_answer := region_rule[region];
    if flush_override[region] then
      hit := false;
      index := 0;
      wide_key_loaded := false;
    else
      device_search_wide(region, region, hit, index);
    endif;
    searches[i].hit := hit;
    searches[i].index := index;
    searches[i].state := SEARCH_ON_BUS;
  endrule;
endruleset;

-- The action is read at response time, some while after the bus cycle
ruleset i: search_id_t do
  rule "search reads its action"
    searches[i].state = SEARCH_ON_BUS
  ==>
  var answer: rule_t; before: rule_t; after: rule_t;
  begin
    if searches[i].hit then
      answer := action_bank[searches[i].index];
    else
      answer := NONE;
    endif;
    before := table_before(searches[i].command);
    after := table_after(searches[i].command);
    assert answer != NONE "no hit although table 0 holds the rule before and after the command";
    assert answer = before | answer = after "answer from neither the table before nor the table after the command";
    assert answer = searches[i].map_answer "answer not from the region of the map at the second beat";

    -- Check that no search sees the table before after an older one saw the table after
    if answer = before & before != after then
      for j: search_id_t do
        if j < i & searches[j].state = SEARCH_DONE & searches[j].command = searches[i].command then
          assert searches[j].answer != after "search saw the table before after an older one saw the table after";
        endif;
      endfor;
    endif;
    searches[i].answer := answer;
    searches[i].hit := false;
    searches[i].index := 0;
    searches[i].map_answer := NONE;
    searches[i].before_invalidate := false;
    searches[i].state := SEARCH_DONE;
  endrule;
endruleset;

-- One update op at a time, each after the response of the one before; any
-- number of them may fall between the two beats of a search
rule "update op"
  step_op(step) != OP_END & step_op(step) != OP_COMPLETION & step_op(step) != OP_RELEASE
==>
var target: slot_t;
begin
  target := step_slot(step);
  switch step_op(step)
  case OP_ACTION:
    action_bank[target] := RULE_B;
  case OP_WRITE_DATA:
    assert !device[target].valid "data written under a valid entry";
    device[target].data := RULE_B;
  case OP_WRITE_MASK_VALID:
    device[target].mask := RULE_B;
    device[target].valid := true;
    if target = 2 then
      region_rule[1] := RULE_B;
    endif;
  case OP_SWAP:
    -- Exchange the regions of tables 0 and 1 in one step
    table_map[0] := 1 - table_map[0];
    table_map[1] := 1 - table_map[1];
    commits := commits + 1;
  case OP_FLUSH_OVERRIDE:
    flush_override[0] := true;
    region_rule[0] := NONE;
  case OP_INVALIDATE:
    device[target].valid := false;
    device[target].data := NONE;
    device[target].mask := NONE;
    quarantined := true;
    for i: search_id_t do
      if searches[i].state = SEARCH_ON_BUS then
        searches[i].before_invalidate := true;
      endif;
    endfor;
  case OP_CLEAR_ACTION:
    assert !quarantined "action cleared in a quarantined slot";
    action_bank[target] := NONE;
    flush_override[0] := false;
  endswitch;
  step := step + 1;
endrule;

-- The SWAP completes once every search taken with the old map has returned
rule "swap completion"
  step_op(step) = OP_COMPLETION
  & forall i: search_id_t do !(searches[i].state = SEARCH_ON_BUS & searches[i].issue_commits < commits) endforall
==>
begin
  step := step + 1;
endrule;

-- The flushed pair is released once every search on the bus at its
-- INVALIDATEs has read its action
rule "quarantine release"
  quarantined
  & forall i: search_id_t do !(searches[i].state = SEARCH_ON_BUS & searches[i].before_invalidate) endforall
==>
begin
  quarantined := false;
  for i: search_id_t do
    searches[i].before_invalidate := false;
  endfor;
endrule;

rule "released"
  step_op(step) = OP_RELEASE & !quarantined
==>
begin
  step := step + 1;
endrule;

rule "all done"
  step_op(step) = OP_END
  & forall i: search_id_t do searches[i].state != SEARCH_ON_BUS & searches[i].state != SEARCH_HELD endforall
==>
begin
  for i: search_id_t do
    clear_search(i);
  endfor;
endrule;

invariant "the map is a permutation"
  table_map[0] != table_map[1];

invariant "no valid slot holds a partly written entry"
  forall s: slot_t do
    device[s].valid -> (device[s].data = device[s].mask)
  endforall;

invariant "a valid pair's action belongs to its rule"
  forall pair: 0..1 do
    (device[2*pair].valid & device[2*pair+1].valid) -> (action_bank[2*pair] = device[2*pair].data)
  endforall;
