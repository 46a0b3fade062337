-- FRER stream-state read-modify-write loop with bypass and scrub corrections, cycle by cycle

const
  STREAMS : 2;
  SEQ_SPACE : 4;
  HISTORY_LENGTH : 2;
  -- request cycle to data cycle of the stream table
  READ_LATENCY : 3;
  -- one frame every two cycles
  ISSUE_INTERVAL : 2;
  -- false: bypass only from a frame issued exactly ISSUE_INTERVAL cycles earlier
  BYPASS_LAST_RESULT : true;
  -- false: a frame write in the scrub read's own cycle does not cancel the correction
  WATCH_FROM_READ_CYCLE : true;

type
  stream_t : 0..STREAMS-1;
  seq_t : 0..SEQ_SPACE-1;
  delta_t : -SEQ_SPACE..SEQ_SPACE;
  history_index_t : 0..HISTORY_LENGTH-1;
  stage_t : 0..READ_LATENCY-1;
  spacing_t : 0..ISSUE_INTERVAL+1;

  entry_t : record
    recov_seq_num : seq_t;
    sequence_history : array [history_index_t] of boolean;
    take_any : boolean;
  end;

  op_kind_t : enum { OP_FRAME, OP_CONFIG, OP_SCRUB };

  op_t : record
    kind : op_kind_t;
    stream : stream_t;
    seq : seq_t;
    back_to_back : boolean;
    data : entry_t;
    data_upset : boolean;
  end;

  result_t : record
    stream : stream_t;
    entry : entry_t;
  end;

  correction_t : record
    stream : stream_t;
    entry : entry_t;
  end;

  watch_t : record
    stream : stream_t;
    dirty : boolean;
  end;

var
  table : array [stream_t] of entry_t;
  table_upset : array [stream_t] of boolean;
  reference : array [stream_t] of entry_t;
  read_pipe : array [stage_t] of op_t;
  last_result : result_t;
  since_issue : spacing_t;
  correction : correction_t;
  watch : watch_t;

function signed_delta(seq : seq_t; reference_seq : seq_t) : delta_t;
var raw : delta_t;
begin
  raw := (seq + SEQ_SPACE - reference_seq) % SEQ_SPACE;
  if raw >= SEQ_SPACE / 2 then
    return raw - SEQ_SPACE;
  end;
  return raw;
end;

procedure configure(var entry : entry_t);
begin
  entry.recov_seq_num := SEQ_SPACE - 1;
  for k : history_index_t do entry.sequence_history[k] := false; end;
  entry.take_any := true;
end;

-- vector recovery of one frame, as one atomic step; the reset timeout is left to the
-- message model, since a reset is one more entry update to the pipeline
function recover(var entry : entry_t; seq : seq_t) : boolean;
var
  delta : delta_t;
  pass : boolean;
begin
  delta := signed_delta(seq, entry.recov_seq_num);
  if entry.take_any then
    entry.take_any := false;
    entry.recov_seq_num := seq;
    for k : history_index_t do entry.sequence_history[k] := false; end;
    entry.sequence_history[0] := true;
    pass := true;
  elsif delta >= HISTORY_LENGTH | delta <= -HISTORY_LENGTH then
    pass := false;
  elsif delta <= 0 then
    pass := !entry.sequence_history[-delta];
    entry.sequence_history[-delta] := true;
  else
    for k := HISTORY_LENGTH - 1 to 0 by -1 do
      if k >= delta then
        entry.sequence_history[k] := entry.sequence_history[k - delta];
      else
        entry.sequence_history[k] := false;
      end;
    end;
    entry.sequence_history[0] := true;
    entry.recov_seq_num := seq;
    pass := true;
  end;
  return pass;
end;

function in_flight(stream : stream_t) : boolean;
begin
  for k : stage_t do
    if !isundefined(read_pipe[k].kind) & read_pipe[k].kind != OP_SCRUB
       & read_pipe[k].stream = stream then
      return true;
    end;
  end;
  return false;
end;

startstate "table initialized"
begin
  for s : stream_t do
    configure(table[s]);
    table_upset[s] := false;
    configure(reference[s]);
  end;
  for k : stage_t do undefine read_pipe[k]; end;
  undefine last_result;
  since_issue := ISSUE_INTERVAL + 1;
  undefine correction;
  undefine watch;
end;

-- One core cycle. The environment picks what the admission issues (a frame,
-- a table write from software, or nothing), whether the scrubber reads, and
-- where an upset lands. Software writes, scrub reads and upsets go to stream 0
-- only, and frames to both streams, so every write can still meet a scrub of
-- its own address and a bypass can still be taken by the wrong stream.
ruleset issue : enum { NONE, FRAME, CONFIG }; stream : stream_t; seq : seq_t;
        scrub : boolean; upset : boolean do
  rule "cycle"
    (issue = NONE | since_issue >= ISSUE_INTERVAL)
    & (issue = FRAME | seq = 0)
    & (issue != CONFIG | stream = 0)
    & (!scrub | (issue = NONE & stream = 0 & isundefined(watch.stream)))
    & (issue != NONE | scrub | (stream = 0 & seq = 0))
    & (!upset | (issue = NONE & !scrub & stream = 0 & !table_upset[0]))
  ==>
  var
    op : op_t;
    state : entry_t;
    pass : boolean;
    write_stream : stream_t;
    write_entry : entry_t;
    write_valid : boolean;
  begin
    write_valid := false;

    -- data cycle of the oldest read
    op := read_pipe[READ_LATENCY - 1];
    if !isundefined(op.kind) then
      if op.kind = OP_SCRUB then
        if op.data_upset then
          correction.stream := op.stream;
          correction.entry := op.data;
        else
          undefine watch;
        end;
      else
        state := op.data;
        if !isundefined(last_result.stream) & last_result.stream = op.stream
           & (BYPASS_LAST_RESULT | op.back_to_back) then
          state := last_result.entry;
        end;
        -- the reference takes each op whole, in the same order
        if op.kind = OP_FRAME then
          pass := recover(state, op.seq);
          assert pass = recover(reference[op.stream], op.seq)
            "decision differs from one frame at a time";
        else
          configure(state);
          configure(reference[op.stream]);
        end;
        assert state = reference[op.stream] "stored state differs from one frame at a time";
        last_result.stream := op.stream;
        last_result.entry := state;
        write_valid := true;
        write_stream := op.stream;
        write_entry := state;
      end;
    end;

    -- the frame write has the port, a correction takes a free cycle
    if write_valid then
      if !isundefined(watch.stream) & watch.stream = write_stream then
        watch.dirty := true;
      end;
    elsif !isundefined(correction.stream) then
      if !watch.dirty then
        write_valid := true;
        write_stream := correction.stream;
        write_entry := correction.entry;
      end;
      undefine correction;
      undefine watch;
    end;

    -- pipeline advance
    for k := READ_LATENCY - 1 to 1 by -1 do
      read_pipe[k] := read_pipe[k - 1];
    end;
    undefine read_pipe[0];

    -- new read request; it sees the array before this cycle's write
    if issue != NONE then
      op.kind := (issue = FRAME ? OP_FRAME : OP_CONFIG);
      op.stream := stream;
      op.back_to_back := since_issue = ISSUE_INTERVAL;
      op.data := table[stream];
      undefine op.data_upset;
      if issue = FRAME then
        op.seq := seq;
      else
        undefine op.seq;
      end;
      read_pipe[0] := op;
      since_issue := 1;
    else
      if since_issue < ISSUE_INTERVAL + 1 then
        since_issue := since_issue + 1;
      end;
      if scrub then
        undefine op;
        op.kind := OP_SCRUB;
        op.stream := stream;
        op.data := table[stream];
        op.data_upset := table_upset[stream];
        read_pipe[0] := op;
        watch.stream := stream;
        watch.dirty := WATCH_FROM_READ_CYCLE & write_valid & write_stream = stream;
      end;
    end;

    -- array write at the end of the cycle
    if write_valid then
      table[write_stream] := write_entry;
      table_upset[write_stream] := false;
    end;

    if upset then
      table_upset[stream] := true;
    end;

    -- the bypass register only matters while a read it covers is in flight
    if !isundefined(last_result.stream) & !in_flight(last_result.stream) then
      undefine last_result;
    end;
  end;
end;

invariant "settled stream state matches one frame at a time"
  forall s : stream_t do
    in_flight(s) | table[s] = reference[s]
  end;

invariant "one correction at a time, under watch"
  isundefined(correction.stream) | !isundefined(watch.stream);
