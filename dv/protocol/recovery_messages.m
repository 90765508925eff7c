const
  COLUMNS: 2;
  ROWS: 4;
  SLICE_ROWS: 2;
  SLICES: 2;
  MBS: 8;
  VECTOR_ROWS: 1;
  BAND_WIDTH: 1;
  DEPTH: 3;
  NUM_MOD: 8;
  NUM_HALF: 4;
  SEQ_MOD: 8;
  SEQ_HALF: 4;
  CHANNEL: 2;
  TARGET: 3;
  OTHER_FRAMES: false;
  WATCH_TAINT: false;

  KIND_FALLBACK: 0;
  KIND_INTRA: 1;
  KIND_SKIP: 2;
  KIND_INTER: 3;
  KINDS: 18;

  FATE_DELIVER: 0;
  FATE_DROP: 1;
  FATES: 6;

type
  row_t: 0..ROWS - 1;
  column_t: 0..COLUMNS - 1;
  slice_t: 0..SLICES - 1;
  entry_t: 0..DEPTH - 1;
  num_t: 0..NUM_MOD - 1;
  age_t: 0..NUM_HALF;
  seq_t: 0..SEQ_MOD - 1;
  pos_t: 0..MBS;
  kind_t: 0..KINDS - 1;
  fate_t: 0..FATES - 1;
  since_t: 0..TARGET;
  count_t: 0..CHANNEL;
  channel_t: 0..CHANNEL - 1;

  rows_t: array[row_t] of boolean;
  mbs_t: array[row_t] of array[column_t] of boolean;

  history_t: record
    present: boolean;
    age: age_t;
    intra: boolean;
  end;

  report_t: record
    frame: num_t;
    slice: slice_t;
    header: boolean;
    tracked: boolean;
  end;

  track_t: enum { TRACK_IDLE, TRACK_WAITING, TRACK_APPLIED };

var
  -- encoder
  frame_num: num_t;
  history: array[entry_t] of history_t;
  intra_age: age_t;
  live: rows_t;
  pending: rows_t;
  intra_request: boolean;
  lost_header: boolean;
  set_built: boolean;
  set_sent: boolean;
  seq: seq_t;
  record_ref: array[column_t] of seq_t;
  record_cur: array[column_t] of seq_t;
  band_pos: column_t;
  band_restart: boolean;
  pos: pos_t;
  frame_intra: boolean;
  header_tracked: boolean;
  slice_default: boolean;
  slice_conceal: boolean;
  slice_report: boolean;
  slice_tracked: boolean;

  -- receiver
  rx_header: boolean;
  rx_set: boolean;
  rx_ref: mbs_t;
  rx_cur: mbs_t;

  -- report channel
  channel: array[channel_t] of report_t;
  channel_count: count_t;

  -- loss under watch and frames since the last drop
  track: track_t;
  taint_ref: mbs_t;
  taint_cur: mbs_t;
  since: since_t;

function wrap_num(value: 0..2 * NUM_MOD): num_t;
begin
  return value % NUM_MOD;
end;

function no_older(a: seq_t; b: seq_t): boolean;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD < SEQ_HALF;
end;

function clamp(value: -32..96; high: 0..96): 0..96;
begin
  if value < 0 then
    return 0;
  elsif value > high then
    return high;
  end;
  return value;
end;

function first_row(offset: -2..2; y: row_t): row_t;
begin
  return clamp(16 * y + 8 * offset, 16 * ROWS - 1) / 16;
end;

function last_row(offset: -2..2; y: row_t): row_t;
begin
  return clamp(16 * y + 15 + 8 * offset, 16 * ROWS - 1) / 16;
end;

-- column sets that a vector within 16 samples can read
function first_column(kind: kind_t): 0..1;
begin
  return ((kind - KIND_INTER) % 3) / 2;
end;

function last_column(kind: kind_t): 0..1;
begin
  return ((kind - KIND_INTER) % 3 + 1) / 2;
end;

function offset_y(kind: kind_t): -2..2;
begin
  return (kind - KIND_INTER) / 3 - 2;
end;

function column_allowed(c: column_t; x: column_t): boolean;
begin
  return BAND_WIDTH = 0 | no_older(record_ref[c], record_cur[x]);
end;

function left_available(x: column_t): boolean;
begin
  return x >= 1 & (BAND_WIDTH = 0 | no_older(record_cur[x - 1], record_cur[x]));
end;

function above_available(y: row_t): boolean;
begin
  return y % SLICE_ROWS != 0;
end;

-- region check of skip and inter
function candidate_allowed(kind: kind_t; y: row_t; x: column_t): boolean;
var oy: -2..2;
begin
  if kind = KIND_FALLBACK | kind = KIND_INTRA then
    return true;
  end;
  if kind >= KIND_INTER & last_column(kind) >= COLUMNS then
    return false;
  end;
  if frame_intra then
    return false;
  end;
  if kind = KIND_SKIP then
    return live[y] & column_allowed(x, x);
  end;
  oy := offset_y(kind);
  for r: row_t do
    if r >= first_row(oy, y) & r <= last_row(oy, y) & !live[r] then
      return false;
    end;
  end;
  for c: column_t do
    if c >= first_column(kind) & c <= last_column(kind) & !column_allowed(c, x) then
      return false;
    end;
  end;
  return true;
end;

-- whether the reference region that the candidate reads holds a marked MB
function reads_marked(marks: mbs_t; kind: kind_t; y: row_t; x: column_t): boolean;
var oy: -2..2;
begin
  if kind = KIND_SKIP then
    return marks[y][x];
  end;
  oy := offset_y(kind);
  for r: row_t do
    for c: column_t do
      if r >= first_row(oy, y) & r <= last_row(oy, y) & c >= first_column(kind) & c <= last_column(kind) & marks[r][c] then
        return true;
      end;
    end;
  end;
  return false;
end;

-- intra reads the MB above, the MB to the left and the corner when available
function intra_marked(marks: mbs_t; y: row_t; x: column_t): boolean;
var above: boolean; left: boolean;
begin
  above := above_available(y);
  left := left_available(x);
  if above & marks[y - 1][x] then
    return true;
  end;
  if left & marks[y][x - 1] then
    return true;
  end;
  if above & left & marks[y - 1][x - 1] then
    return true;
  end;
  return false;
end;

function any_taint(): boolean;
begin
  for r: row_t do
    for c: column_t do
      if taint_ref[r][c] then
        return true;
      end;
      if r * COLUMNS + c < pos & taint_cur[r][c] then
        return true;
      end;
    end;
  end;
  return false;
end;

function header_report_waiting(): boolean;
begin
  for i: channel_t do
    if i < channel_count & channel[i].header then
      return true;
    end;
  end;
  return false;
end;

-- a report must reach the encoder before its frame number could wrap
function channel_allows_start(): boolean;
begin
  for i: channel_t do
    if i < channel_count & wrap_num(frame_num + NUM_MOD - channel[i].frame) >= NUM_HALF - 1 then
      return false;
    end;
  end;
  return true;
end;

procedure send_report(frame: num_t; slice: slice_t; header: boolean; tracked: boolean);
begin
  assert channel_count < CHANNEL "report channel overflow";
  channel[channel_count].frame := frame;
  channel[channel_count].slice := slice;
  channel[channel_count].header := header;
  channel[channel_count].tracked := tracked;
  channel_count := channel_count + 1;
end;

-- a tracked slice or frame is still being coded
function track_pinned(): boolean;
begin
  if pos = MBS then
    return false;
  end;
  if !rx_header & header_tracked then
    return true;
  end;
  if isundefined(slice_tracked) then
    return false;
  end;
  return slice_tracked;
end;

-- forget the loss under watch once no MB differs because of it
procedure settle_track();
begin
  if WATCH_TAINT & track != TRACK_IDLE & !track_pinned() & !any_taint() then
    track := TRACK_IDLE;
    for i: channel_t do
      if i < channel_count then
        channel[i].tracked := false;
      end;
    end;
  end;
end;

procedure age_history();
begin
  for e: entry_t do
    if history[e].present & history[e].age < NUM_HALF then
      history[e].age := history[e].age + 1;
    end;
  end;
  if intra_age < NUM_HALF then
    intra_age := intra_age + 1;
  end;
end;

procedure install_set();
begin
  set_built := true;
  set_sent := false;
  rx_set := false;
end;

procedure clear_slice();
begin
  undefine slice_default;
  undefine slice_conceal;
  undefine slice_report;
  undefine slice_tracked;
end;

-- widening through entries k - 1 down to 0
procedure apply_slice_report(k: entry_t; s: slice_t);
var a: row_t; b: row_t; widened: row_t; empty: boolean; cleared: rows_t; marked: rows_t;
begin
  a := s * SLICE_ROWS;
  b := (s * SLICE_ROWS + SLICE_ROWS - 1 < ROWS) ? s * SLICE_ROWS + SLICE_ROWS - 1 : ROWS - 1;
  empty := false;
  for r: row_t do
    cleared[r] := r >= a & r <= b;
  end;
  for g := DEPTH - 1 to 0 by -1 do
    if g < k & !empty then
      if history[g].intra then
        empty := true;
      else
        a := (a >= VECTOR_ROWS) ? a - VECTOR_ROWS : 0;
        widened := (b + VECTOR_ROWS < ROWS) ? b + VECTOR_ROWS : ROWS - 1;
        b := (SLICE_ROWS * (widened / SLICE_ROWS + 1) - 1 < ROWS) ? SLICE_ROWS * (widened / SLICE_ROWS + 1) - 1 : ROWS - 1;
      end;
      if g = 1 then
        for r: row_t do
          cleared[r] := !empty & r >= a & r <= b;
        end;
      end;
    end;
  end;
  for r: row_t do
    marked[r] := !empty & r >= a & r <= b;
  end;
  for r: row_t do
    if cleared[r] then
      live[r] := false;
    end;
    if marked[r] then
      pending[r] := true;
    end;
  end;
end;

procedure apply_report(report: report_t);
var distance: num_t; found: boolean; k: entry_t; oldest: age_t; any_young: boolean; before_intra: boolean;
begin
  assert history[0].present "report before the first link frame";
  distance := wrap_num(frame_num + NUM_MOD - report.frame);
  if distance >= NUM_HALF then
    error "report names a frame not yet started";
  end;
  found := false;
  any_young := false;
  oldest := 0;
  for e: entry_t do
    if history[e].present & history[e].age < NUM_HALF then
      any_young := true;
      oldest := history[e].age;
      if history[e].age = distance then
        found := true;
        k := e;
      end;
    end;
  end;

  if found then
    before_intra := false;
    for e: entry_t do
      if e < k & history[e].intra then
        before_intra := true;
      end;
    end;
    if !report.header then
      if k = 0 then
        cover "taint: slice report on the current frame" true;
        for r: row_t do
          if r / SLICE_ROWS = report.slice then
            pending[r] := true;
          end;
        end;
      elsif !before_intra then
        cover "taint: slice report widened through two frames" k = 2;
        apply_slice_report(k, report.slice);
      else
        cover "taint: slice report on a frame before the last intra frame" true;
      end;
    else
      if k = 0 then
        intra_request := true;
      elsif !before_intra then
        cover "taint: header report on an earlier frame" true;
        intra_request := true;
        for r: row_t do
          live[r] := false;
        end;
      end;
      lost_header := true;
    end;
  elsif any_young & distance < oldest then
    error "report names a JPEG or rejected frame";
  elsif intra_age < NUM_HALF & distance > intra_age then
    cover "taint: report older than the history and the last intra frame" true;
    if report.header then
      lost_header := true;
    end;
  else
    cover "taint: report older than the history" true;
    intra_request := true;
    for r: row_t do
      live[r] := false;
    end;
    if report.header then
      lost_header := true;
    end;
  end;
end;

-- accepted link frame: verdict, header packet and its fate at the receiver
ruleset install: boolean; header_fate: 0..2 do
  rule "link frame start"
    pos = MBS & channel_allows_start()
    & (header_fate = 0 | (WATCH_TAINT & channel_count < CHANNEL))
    & (header_fate != 2 | track = TRACK_IDLE)
  ==>
  var intra: boolean; carries: boolean; start: column_t;
  begin
    frame_num := wrap_num(frame_num + 1);
    age_history();
    if install then
      install_set();
    end;

    -- verdict
    intra := intra_request;
    for r: row_t do
      live[r] := !pending[r];
      pending[r] := false;
    end;
    for e := DEPTH - 1 to 1 by -1 do
      history[e] := history[e - 1];
    end;
    history[0].present := true;
    history[0].age := 0;
    history[0].intra := intra;
    if intra then
      intra_age := 0;
      intra_request := false;
    end;

    -- refresh records and band
    seq := (seq + 1) % SEQ_MOD;
    for c: column_t do
      record_ref[c] := record_cur[c];
    end;
    if intra | BAND_WIDTH = 0 then
      for c: column_t do
        record_cur[c] := seq;
      end;
      band_pos := 0;
      band_restart := true;
    else
      if band_restart | band_pos + BAND_WIDTH >= COLUMNS then
        start := 0;
      else
        start := band_pos + BAND_WIDTH;
      end;
      for c: column_t do
        if c >= start & c < start + BAND_WIDTH then
          record_cur[c] := seq;
        end;
      end;
      band_pos := start;
      band_restart := false;
    end;

    -- header packet
    carries := !set_sent | lost_header;
    lost_header := false;
    set_sent := true;
    if WATCH_TAINT then
      taint_ref := taint_cur;
      undefine taint_cur;
    else
      rx_ref := rx_cur;
      undefine rx_cur;
    end;
    if header_fate = 0 then
      rx_header := true;
      if carries then
        rx_set := true;
      end;
      header_tracked := false;
    else
      rx_header := false;
      rx_set := false;
      header_tracked := header_fate = 2;
      if header_tracked then
        track := TRACK_WAITING;
      end;
      send_report(frame_num, 0, true, header_tracked);
    end;
    if WATCH_TAINT then
    elsif header_fate != 0 then
      since := 1;
    elsif since < TARGET then
      since := since + 1;
    end;

    frame_intra := intra;
    pos := 0;
    settle_track();
  end;
end;

-- JPEG or rejected frame: ages the history and may install a set
ruleset install: boolean do
  rule "other frame start"
    OTHER_FRAMES & pos = MBS & channel_allows_start()
  ==>
  begin
    frame_num := wrap_num(frame_num + 1);
    age_history();
    if install then
      install_set();
    end;
  end;
end;

-- fate of a slice before its first MB: delivered or dropped, and for a concealed slice its report
function fate_allowed(fate: fate_t): boolean;
var decodable: boolean; conceal: boolean;
begin
  if !rx_header then
    return fate = FATE_DELIVER;
  end;
  decodable := lost_header | !set_built | rx_set;
  conceal := fate % 2 = FATE_DROP | !decodable;
  if fate / 2 != 0 & !conceal then
    return false;
  end;
  if WATCH_TAINT then
    return !(conceal & fate / 2 = 0) & !(fate / 2 = 2 & track != TRACK_IDLE);
  end;
  return fate / 2 = 0;
end;

ruleset fate: fate_t do
  rule "slice start"
    pos < MBS & pos % (SLICE_ROWS * COLUMNS) = 0 & isundefined(slice_conceal) & fate_allowed(fate)
  ==>
  var decodable: boolean;
  begin
    slice_default := lost_header;
    decodable := rx_header & (slice_default | !set_built | rx_set);
    if rx_header & !decodable & !header_report_waiting() then
      error "slice on a set that the receiver does not hold, with no header report on its way";
    end;
    cover "taint: slice on a set that the receiver does not hold" rx_header & !decodable;
    cover "taint: slice on the default set under the lost-header rule" slice_default & set_built;
    slice_conceal := fate % 2 = FATE_DROP | !decodable;
    if !rx_header then
      slice_report := false;
      slice_tracked := header_tracked;
    else
      slice_report := fate / 2 != 0;
      slice_tracked := fate / 2 = 2;
      if slice_tracked then
        track := TRACK_WAITING;
      end;
    end;
    if slice_conceal & !WATCH_TAINT then
      since := 1;
    end;
  end;
end;

-- the last MB of a slice waits for room for its report
ruleset kind: kind_t do
  rule "decide MB"
    pos < MBS & !isundefined(slice_conceal)
    & !(slice_report & channel_count = CHANNEL & ((pos + 1) % (SLICE_ROWS * COLUMNS) = 0 | pos + 1 = MBS))
    & candidate_allowed(kind, pos / COLUMNS, pos % COLUMNS)
  ==>
  var y: row_t; x: column_t; s: slice_t;
  begin
    y := pos / COLUMNS;
    x := pos % COLUMNS;
    s := y / SLICE_ROWS;

    -- a report in the map keeps skip and inter off the rows it names
    if kind >= KIND_SKIP & track = TRACK_APPLIED & reads_marked(taint_ref, kind, y, x) then
      error "MB reads a region that differs at the receiver after its report was applied";
    end;
    cover "taint: skip or inter decided while an applied report's rows differ" kind >= KIND_SKIP & track = TRACK_APPLIED & any_taint();

    -- reconstruction at the receiver, or the part of it that differs because of the watched loss
    if WATCH_TAINT then
      if slice_conceal then
        taint_cur[y][x] := slice_tracked | (kind = KIND_SKIP & taint_ref[y][x]);
      elsif kind = KIND_FALLBACK then
        taint_cur[y][x] := false;
      elsif kind = KIND_INTRA then
        taint_cur[y][x] := intra_marked(taint_cur, y, x);
      else
        taint_cur[y][x] := reads_marked(taint_ref, kind, y, x);
      end;
    elsif slice_conceal then
      rx_cur[y][x] := kind != KIND_SKIP | rx_ref[y][x];
    elsif kind = KIND_FALLBACK then
      rx_cur[y][x] := false;
    elsif kind = KIND_INTRA then
      rx_cur[y][x] := intra_marked(rx_cur, y, x);
    else
      rx_cur[y][x] := reads_marked(rx_ref, kind, y, x);
    end;
    pos := pos + 1;

    -- slice end: report of a concealed slice
    if pos % (SLICE_ROWS * COLUMNS) = 0 | pos = MBS then
      if slice_report then
        send_report(frame_num, s, false, slice_tracked);
      end;
      clear_slice();
    end;

    -- frame end: the receiver matches once the band has passed
    if pos = MBS then
      undefine header_tracked;
      undefine frame_intra;
      cover "converge: frame checked after the refresh bound" !WATCH_TAINT & since >= TARGET;
      cover "converge: receiver differs at the end of a frame" !WATCH_TAINT & exists r: row_t do exists c: column_t do rx_cur[r][c] end end;
      if !WATCH_TAINT & since >= TARGET then
        for r: row_t do
          for c: column_t do
            if rx_cur[r][c] then
              error "receiver differs after the refresh bound";
            end;
          end;
        end;
      end;
    end;
    settle_track();
  end;
end;

-- without reports, any report could still have raised the intra request
rule "intra request"
  !WATCH_TAINT & !intra_request
==>
begin
  intra_request := true;
end;

-- a slice takes its set with its first MB, so no report falls between the two
rule "report arrives"
  channel_count > 0
  & !(pos < MBS & pos % (SLICE_ROWS * COLUMNS) = 0 & !isundefined(slice_conceal))
==>
var report: report_t;
begin
  report := channel[0];
  for i: channel_t do
    if i + 1 < channel_count then
      channel[i] := channel[i + 1];
    end;
  end;
  channel_count := channel_count - 1;
  undefine channel[channel_count];
  apply_report(report);
  if report.tracked then
    track := TRACK_APPLIED;
  end;
  settle_track();
end;

startstate "reset"
begin
  frame_num := 0;
  for e: entry_t do
    history[e].present := false;
    undefine history[e].age;
    undefine history[e].intra;
  end;
  intra_age := NUM_HALF;
  for r: row_t do
    live[r] := false;
    pending[r] := false;
  end;
  intra_request := true;
  lost_header := false;
  set_built := false;
  set_sent := false;
  seq := 0;
  for c: column_t do
    record_ref[c] := 0;
    record_cur[c] := 0;
  end;
  band_pos := 0;
  band_restart := true;
  pos := MBS;
  undefine frame_intra;
  undefine header_tracked;
  clear_slice();
  rx_header := false;
  rx_set := false;
  undefine rx_ref;
  undefine taint_ref;
  for r: row_t do
    for c: column_t do
      rx_cur[r][c] := false;
      taint_cur[r][c] := false;
    end;
  end;
  if WATCH_TAINT then
    undefine rx_cur;
    undefine since;
  else
    undefine taint_cur;
    since := 0;
  end;
  undefine channel;
  channel_count := 0;
  track := TRACK_IDLE;
end;
