-- Move-and-search pipeline, cycle by cycle

-- One clock per rule firing. The lookup pipeline is L + 4 stages with the
-- action read at response time, the bus has one reserved cycle per period, the
-- update engine waits for each response, freed slots sit in quarantine for a
-- fixed time, and MODIFY_ACTION holds its write for the lookup latency.
-- Command 1 moves ancestor A from slot 1 to slot 2 and inserts P into slot 1.
-- Command 2 changes P's action. Table ordinals: A 1, P 2, P with new action 3.

const
  SLOT_COUNT: 3;
  LATENCY: 2;
  SLOT_PERIOD: 2;
  PIPE_DEPTH: 7;              -- LATENCY + 5 ages, 0..LATENCY+4
  QUARANTINE_CYCLES: 4;
  MODIFY_HOLD: 8;             -- DEVICE_LATENCY_MAX + 6 with a maximum of 2
  TIMER_MAX: 15;

type
  slot_t: 0..SLOT_COUNT-1;
  age_t: 0..PIPE_DEPTH-1;
  table_t: 0..3;              -- 0 no rule, 1 A, 2 P, 3 P with its new action
  engine_t: enum { ENG_ACTION_A, ENG_DATA_A, ENG_MASK_A, ENG_INVAL_1,
                   ENG_RELEASE_WAIT, ENG_ACTION_P, ENG_DATA_P, ENG_MASK_P,
                   ENG_DONE_1, ENG_MODIFY_WAIT, ENG_DONE_2 };

  entry_t: record
    valid: boolean;
    data: table_t;
    mask: table_t;
  end;

  stage_t: record
    valid: boolean;
    low: table_t;             -- oldest table this search may return
    high: table_t;            -- newest table this search may return
    hit: boolean;
    index: slot_t;
    answer: table_t;
  end;

var
  device: array [slot_t] of entry_t;
  action_bank: array [slot_t] of table_t;
  pipe: array [age_t] of stage_t;
  slot_counter: 0..SLOT_PERIOD-1;
  engine: engine_t;
  waiting: boolean;           -- an op is on its way to the device
  wait_timer: 0..TIMER_MAX;
  quarantine_timer: 0..TIMER_MAX;
  quarantined: boolean;
  modify_timer: 0..TIMER_MAX;
  committed: table_t;         -- table as of the last committed command
  running: boolean;
  newest_seen: table_t;

procedure clear_stage(a: age_t);
begin
  pipe[a].valid := false;
  pipe[a].low := 0;
  pipe[a].high := 0;
  pipe[a].hit := false;
  pipe[a].index := 0;
  pipe[a].answer := 0;
end;

-- Lowest valid matching slot, never a torn entry
procedure device_search(var hit: boolean; var index: slot_t);
begin
  hit := false;
  index := 0;
  for s: slot_t do
    if !hit & device[s].valid then
      assert device[s].data = device[s].mask "valid slot with a partly written entry";
      hit := true;
      index := s;
    endif;
  endfor;
end;

startstate "A in slot 1"
  for s: slot_t do
    device[s].valid := false;
    device[s].data := 0;
    device[s].mask := 0;
    action_bank[s] := 0;
  endfor;
  device[1].valid := true;
  device[1].data := 1;
  device[1].mask := 1;
  action_bank[1] := 1;
  for a: age_t do
    clear_stage(a);
  endfor;
  slot_counter := 0;
  engine := ENG_ACTION_A;
  waiting := false;
  wait_timer := 0;
  quarantine_timer := 0;
  quarantined := false;
  modify_timer := 0;
  committed := 1;
  running := true;
  newest_seen := 1;
endstartstate;

ruleset request: boolean do
  rule "clock"
    engine != ENG_DONE_2 | exists a: age_t do pipe[a].valid endexists
  ==>
  var hit: boolean;
  var index: slot_t;
  var bus_free: boolean;
  var reserved_next: boolean;
  var issue_op: boolean;
  begin
    -- Retire the result leaving the pipeline and check it
    if pipe[PIPE_DEPTH-1].valid then
      assert pipe[PIPE_DEPTH-1].answer >= pipe[PIPE_DEPTH-1].low "search returned a table older than the one at issue";
      assert pipe[PIPE_DEPTH-1].answer <= pipe[PIPE_DEPTH-1].high "search returned a table newer than the running command's";
      assert pipe[PIPE_DEPTH-1].answer >= newest_seen "search went back to an older table";
      newest_seen := pipe[PIPE_DEPTH-1].answer;
    endif;

    -- Age every search by one cycle
    for a := PIPE_DEPTH-1 to 1 by -1 do
      pipe[a] := pipe[a-1];
    endfor;
    clear_stage(0);

    -- The search taken last cycle owns the bus this cycle
    bus_free := !pipe[1].valid;
    if pipe[1].valid then
      device_search(hit, index);
      pipe[1].hit := hit;
      pipe[1].index := index;
    endif;

    -- Update engine
    issue_op := false;
    if waiting then
      if wait_timer = 0 then
        waiting := false;
      else
        wait_timer := wait_timer - 1;
      endif;
    endif;
    if quarantined then
      if quarantine_timer = 0 then
        quarantined := false;
      else
        quarantine_timer := quarantine_timer - 1;
      endif;
    endif;
    if !waiting then
      switch engine
      case ENG_ACTION_A:
        action_bank[2] := 1;
        engine := ENG_DATA_A;
      case ENG_DATA_A:
        if bus_free then
          device[2].data := 1;
          issue_op := true;
          engine := ENG_MASK_A;
        endif;
      case ENG_MASK_A:
        if bus_free then
          assert device[2].data = 1 "mask set over other data";
          device[2].mask := 1;
          device[2].valid := true;
          issue_op := true;
          engine := ENG_INVAL_1;
        endif;
      case ENG_INVAL_1:
        if bus_free then
          device[1].valid := false;
          issue_op := true;
          engine := ENG_RELEASE_WAIT;
        endif;
      case ENG_RELEASE_WAIT:
        quarantined := true;
        quarantine_timer := QUARANTINE_CYCLES - 1;
        engine := ENG_ACTION_P;
      case ENG_ACTION_P:
        if !quarantined then
          action_bank[1] := 2;
          engine := ENG_DATA_P;
        endif;
      case ENG_DATA_P:
        if bus_free then
          assert !device[1].valid "data written under a valid entry";
          device[1].data := 2;
          issue_op := true;
          engine := ENG_MASK_P;
        endif;
      case ENG_MASK_P:
        if bus_free then
          assert device[1].data = 2 "mask set over other data";
          device[1].mask := 2;
          device[1].valid := true;
          issue_op := true;
          engine := ENG_DONE_1;
        endif;
      case ENG_DONE_1:
        committed := 2;
        running := true;
        modify_timer := MODIFY_HOLD - 1;
        engine := ENG_MODIFY_WAIT;
      case ENG_MODIFY_WAIT:
        if modify_timer = 0 then
          action_bank[1] := 3;
          committed := 3;
          running := false;
          engine := ENG_DONE_2;
        else
          modify_timer := modify_timer - 1;
        endif;
      endswitch;
    endif;
    if issue_op then
      waiting := true;
      wait_timer := LATENCY;
    endif;

    -- Quarantine is checked where the action bank and device are written
    assert !(quarantined & action_bank[1] = 2 & engine = ENG_DATA_P) "slot written in quarantine";

    -- Read the action of the search whose response is registered now
    if pipe[LATENCY+2].valid then
      if pipe[LATENCY+2].hit then
        pipe[LATENCY+2].answer := action_bank[pipe[LATENCY+2].index];
      else
        pipe[LATENCY+2].answer := 0;
      endif;
    endif;

    -- Take a request unless its bus cycle is the reserved one
    reserved_next := (slot_counter = SLOT_PERIOD - 2) | (SLOT_PERIOD = 1);
    if request & !reserved_next then
      pipe[0].valid := true;
      pipe[0].low := committed;
      if running then
        pipe[0].high := committed + 1;
      else
        pipe[0].high := committed;
      endif;
    endif;
    if slot_counter = SLOT_PERIOD - 1 then
      slot_counter := 0;
    else
      slot_counter := slot_counter + 1;
    endif;
  endrule;
endruleset;

rule "finished"
  engine = ENG_DONE_2 & forall a: age_t do !pipe[a].valid endforall
==>
begin
  newest_seen := newest_seen;
endrule;

invariant "no valid slot holds a partly written entry"
  forall s: slot_t do
    device[s].valid -> (device[s].data = device[s].mask)
  endforall;
