const
  QUEUE: 4;
  WIDEN_MAX: 16;
  VERDICT_MIN: 2;
  VERDICT_MAX: 6;
  BOUND_STEP: 20;
  BOUND_FROM_VERDICT: true;

  EVENT_NONE: 0;
  EVENT_CONDITION: 1;
  EVENT_DONE: 2;

type
  count_t: 0..QUEUE;
  position_t: 0..QUEUE - 1;
  widen_t: 1..WIDEN_MAX;
  window_t: 1..VERDICT_MAX;
  bound_t: 0..BOUND_STEP * (QUEUE + 1);
  starts_t: 0..QUEUE + 2;

  frame_t: enum { FRAME_IDLE, FRAME_READY, FRAME_WINDOW, FRAME_OPEN };
  watch_t: enum { WATCH_NONE, WATCH_QUEUED, WATCH_WIDENING };

var
  -- report queue and widening
  queue_count: count_t;
  widening: boolean;
  widen_cycles: widen_t;

  -- frame start: READY once the condition has been met, WINDOW from the frame-start cycle to the verdict
  frame: frame_t;
  window_cycles: window_t;
  ready_cycles: 0..WIDEN_MAX;

  -- one report under watch, from its transfer to the edge that ends its widening
  watch: watch_t;
  watch_position: position_t;
  watch_ahead: count_t;
  watch_window: boolean;
  watch_condition: boolean;
  watch_before: boolean;
  watch_starts: starts_t;
  watch_verdicts: 0..2;
  watch_bound: bound_t;
  watch_bound_live: boolean;
  watch_bound_void: boolean;

procedure release_watch();
begin
  watch := WATCH_NONE;
  undefine watch_position;
  undefine watch_ahead;
  undefine watch_window;
  undefine watch_condition;
  undefine watch_before;
  undefine watch_starts;
  undefine watch_verdicts;
  undefine watch_bound;
  undefine watch_bound_live;
  undefine watch_bound_void;
end;

-- the widening in progress in this cycle may end at its edge, and must by its 16th cycle
function finish_allowed(finish: boolean): boolean;
var in_window: boolean; active: boolean;
begin
  in_window := (frame = FRAME_READY & !widening) | frame = FRAME_WINDOW;
  active := widening | (queue_count > 0 & !in_window);
  if !active then
    return !finish;
  end;
  return finish | !widening | widen_cycles + 1 < WIDEN_MAX;
end;

-- one clock cycle; the ruleset picks the inputs and the free durations
ruleset valid: boolean; pick: boolean; event: 0..2; verdict: boolean; finish: boolean do
  rule "cycle"
    (!pick | (valid & queue_count < QUEUE & watch = WATCH_NONE))
    & (event != EVENT_CONDITION | frame = FRAME_IDLE | frame = FRAME_OPEN)
    & (event != EVENT_DONE | frame = FRAME_OPEN)
    & (!verdict | (frame = FRAME_WINDOW & window_cycles >= VERDICT_MIN))
    & !(frame = FRAME_WINDOW & window_cycles = VERDICT_MAX & !verdict)
    & finish_allowed(finish)
  ==>
  var busy: boolean; start: boolean; in_window: boolean; take: boolean; active: boolean;
      cycles: widen_t; ends: boolean; transfer: boolean; ahead: 0..QUEUE + 1; verdict_edge: boolean;
  begin
    -- this cycle
    busy := widening;
    start := frame = FRAME_READY & !busy;
    in_window := start | frame = FRAME_WINDOW;
    take := !busy & queue_count > 0 & !in_window;
    active := busy | take;
    if busy then
      cycles := widen_cycles + 1;
    else
      cycles := 1;
    end;
    ends := active & finish;
    transfer := valid & queue_count < QUEUE;
    verdict_edge := frame = FRAME_WINDOW & verdict;

    -- frame start waits for at most the widening in progress, never for the queue
    if frame = FRAME_READY then
      cover "frame start held by a widening of 16 cycles" busy & ready_cycles = WIDEN_MAX - 2;
      if take then
        error "a report was taken while a frame start waits";
      end;
      if busy & ready_cycles = WIDEN_MAX - 1 then
        error "frame start waited past one widening";
      end;
    end;

    -- the watched report at its take
    if watch = WATCH_QUEUED & take & watch_position = 0 then
      cover "report from a frame-start window taken" watch_window;
      cover "report from the condition cycle taken" watch_condition;
      cover "report from before the condition taken" watch_before;
      cover "report taken with four ahead of it" watch_ahead = QUEUE;
      if watch_window & watch_verdicts = 0 then
        error "report from a frame-start window taken before the verdict";
      end;
      if watch_condition & watch_verdicts = 0 then
        error "report from the condition cycle taken before the verdict";
      end;
      if watch_before & watch_starts != 0 then
        error "report from before the frame-start condition taken after the frame start";
      end;
    end;

    -- the edge
    if watch = WATCH_QUEUED then
      if take & watch_position = 0 then
        watch := WATCH_WIDENING;
      elsif take then
        watch_position := watch_position - 1;
      end;
    end;
    if watch != WATCH_NONE then
      if start & watch_starts < QUEUE + 2 then
        watch_starts := watch_starts + 1;
      end;
      if start then
        watch_bound_void := true;
      end;
      if verdict_edge & watch_verdicts < 2 then
        watch_verdicts := watch_verdicts + 1;
      end;
      if watch_starts > watch_ahead + 1 then
        error "report passed over by more frame starts than reports ahead of it";
      end;
      if watch_bound_live & watch_bound > 0 then
        watch_bound := watch_bound - 1;
      end;
      if verdict_edge then
        watch_bound_live := true;
      end;
      if watch = WATCH_WIDENING & ends then
        cover "report applied four cycles before its bound edge" watch_bound_live & !watch_bound_void & watch_bound = 4;
        release_watch();
      end;
    end;

    ahead := queue_count - (take ? 1 : 0) + ((active & !ends) ? 1 : 0);
    if transfer & pick then
      watch := WATCH_QUEUED;
      watch_position := queue_count - (take ? 1 : 0);
      watch_ahead := ahead;
      watch_window := in_window;
      watch_condition := event = EVENT_CONDITION;
      watch_before := queue_count = 0 & !busy & !in_window & frame != FRAME_READY & event != EVENT_CONDITION;
      watch_starts := 0;
      watch_verdicts := verdict_edge ? 1 : 0;
      watch_bound := BOUND_STEP * (ahead + 1);
      watch_bound_live := !(BOUND_FROM_VERDICT & in_window & !verdict_edge);
      watch_bound_void := false;
    end;
    queue_count := queue_count - (take ? 1 : 0) + (transfer ? 1 : 0);

    if ends then
      widening := false;
      undefine widen_cycles;
    elsif active then
      widening := true;
      widen_cycles := cycles;
    end;

    if start then
      frame := FRAME_WINDOW;
      window_cycles := 1;
      undefine ready_cycles;
    elsif frame = FRAME_READY then
      ready_cycles := ready_cycles + 1;
    elsif frame = FRAME_WINDOW then
      if verdict then
        frame := FRAME_OPEN;
        undefine window_cycles;
      else
        window_cycles := window_cycles + 1;
      end;
    elsif event = EVENT_CONDITION then
      frame := FRAME_READY;
      ready_cycles := 0;
    elsif event = EVENT_DONE then
      frame := FRAME_IDLE;
    end;
  end;
end;

-- the edge that ends the widening is at or before t + 20 (q + 1)
invariant "report seen by the bound"
  !(watch != WATCH_NONE & watch_bound_live & !watch_bound_void & watch_bound = 0);

startstate "reset"
begin
  queue_count := 0;
  widening := false;
  undefine widen_cycles;
  frame := FRAME_IDLE;
  undefine window_cycles;
  undefine ready_cycles;
  release_watch();
end;
