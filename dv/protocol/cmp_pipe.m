-- Compounding pipeline, cycle model

const
  CHUNKS: 2;
  BEATS: 2;
  OUTS: 4;
  PASSES: 3;
  EVENTS: 4;
  ENTRIES: 2;
  FIFO_DEPTH: 3;
  CONTRIBS: 6;
  OUT_ADDR: 2;
  HDR_ADDR: 3;
  BAD: 64;
  NO_EVENT: 4;

type
  chunk_t: 0..CHUNKS-1;
  chunk_count_t: 0..CHUNKS;
  beat_t: 0..BEATS-1;
  beat_count_t: 0..BEATS;
  out_t: 0..OUTS-1;
  pass_t: 0..PASSES-1;
  event_t: 0..EVENTS-1;
  event_or_none_t: 0..NO_EVENT;
  out_event_t: 0..EVENTS;
  attempt_t: 0..1;
  contrib_t: 0..CONTRIBS-1;
  entry_t: 0..ENTRIES-1;
  entry_count_t: 0..ENTRIES;
  fifo_count_t: 0..FIFO_DEPTH;
  addr_t: 0..HDR_ADDR;

  -- One bit per contribution, BAD for stale or error data
  set_t: 0..BAD;

  -- acc stands for acc_sum and acc_ext, which are folded in the same step
  record_t: record
    good: boolean;
    acc: set_t;
    last: contrib_t;
    tag: 0..1;
  end;

  status_t: enum { ST_COMPLETE, ST_ABORTED };
  kind_t: enum { K_FIRST, K_MID, K_LAST, K_OUT, K_HDR };
  phase_t: enum { P_READ, P_MERGE, P_READY, P_WRITE };

  table_entry_t: record
    valid: boolean;
    event: event_t;
    kind: kind_t;
    addr: addr_t;
    phase: phase_t;
    beats: beat_count_t;
    drop: boolean;
  end;

  -- Voxel from gbf_env with its event and place in the brick
  item_t: record
    event: event_t;
    chunk: chunk_t;
    beat: beat_t;
  end;

  -- Voxel between the merge read and the merge write
  merge_reg_t: record
    valid: boolean;
    entry: entry_t;
    out_entry: entry_t;
    chunk: chunk_t;
    beat: beat_t;
    v: contrib_t;
  end;

  source_t: enum { SRC_IDLE, SRC_PUSH, SRC_SKIP, SEQ_END, SEQ_FAIL, SEQ_NEXT };
  seq_state_t: enum { SEQ_ACTIVE, SEQ_ENDED, SEQ_ABORTED, SEQ_DONE };
  resp_t: enum { RESP_NONE, RESP_OKAY, RESP_ERR };

var
  -- gbf_seq
  seq_event: event_t;
  seq_state: seq_state_t;
  failed_event: event_or_none_t;
  abort_pulse: boolean;

  -- gbf_env and the input FIFO
  out_event: out_event_t;
  out_chunk: chunk_t;
  out_beat: beat_t;
  fifo: array [0..FIFO_DEPTH-1] of item_t;
  fifo_count: fifo_count_t;

  -- In-flight table and chunk buffers
  table: array [entry_t] of table_entry_t;
  buffer_rec: array [entry_t] of array [beat_t] of record_t;
  buffer_out: array [entry_t] of array [out_t] of set_t;
  header_status: status_t;

  -- Issue stage
  issue_event: event_t;
  issue_chunk: chunk_count_t;
  ar_valid: boolean;
  ar_entry: entry_t;

  -- Merge stage
  merge_reg: merge_reg_t;

  -- Write stage
  aw_valid: boolean;
  w_active: boolean;
  w_entry: entry_t;
  w_sent: beat_count_t;

  -- AXI order, one ARID and one AWID
  read_queue: array [entry_t] of entry_t;
  read_count: entry_count_t;
  read_beat: beat_t;
  write_queue: array [entry_t] of entry_t;
  write_count: entry_count_t;

  -- Control
  abort: boolean;
  header_issued: boolean;
  done: boolean;
  error_used: boolean;

  -- Memory
  rec_mem: array [chunk_t] of array [beat_t] of record_t;
  out_mem: array [out_t] of set_t;
  hdr_mem: status_t;

-- Scenario

function last_event(): event_t;
begin
  if failed_event = NO_EVENT then
    return PASSES - 1;
  end;
  return PASSES;
end;

function pass_of(e: event_t): pass_t;
begin
  if failed_event != NO_EVENT & e > failed_event then
    return e - 1;
  end;
  return e;
end;

function attempt_of(e: event_t): attempt_t;
begin
  if failed_event != NO_EVENT & e = failed_event + 1 then
    return 1;
  end;
  return 0;
end;

function final_attempt(p: pass_t): attempt_t;
begin
  if failed_event = p then
    return 1;
  end;
  return 0;
end;

function kind_of_pass(p: pass_t): kind_t;
begin
  if p = 0 then
    return K_FIRST;
  elsif p = PASSES - 1 then
    return K_LAST;
  end;
  return K_MID;
end;

-- Contributions

function contrib(p: pass_t; a: attempt_t): contrib_t;
begin
  return 2 * p + a;
end;

function bit(c: contrib_t): set_t;
var b: set_t;
begin
  b := 1;
  for i: contrib_t do
    if i < c then
      b := b * 2;
    end;
  end;
  return b;
end;

function has(s: set_t; c: contrib_t): boolean;
begin
  return s != BAD & (s / bit(c)) % 2 = 1;
end;

procedure add_contrib(var s: set_t; c: contrib_t);
begin
  assert !has(s, c) "contribution counted twice";
  s := s + bit(c);
end;

function expected_set(count: 0..PASSES): set_t;
var s: set_t;
begin
  s := 0;
  for p: pass_t do
    if p < count then
      add_contrib(s, contrib(p, final_attempt(p)));
    end;
  end;
  return s;
end;

-- Table, on the registered state

function free_entries(): entry_count_t;
var n: entry_count_t;
begin
  n := 0;
  for e: entry_t do
    if !table[e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function address_free(a: addr_t): boolean;
begin
  for e: entry_t do
    if table[e].valid & table[e].addr = a then
      return false;
    end;
  end;
  return true;
end;

function find_entry(ev: event_t; k: kind_t; a: addr_t): entry_count_t;
begin
  for e: entry_t do
    if table[e].valid & table[e].event = ev & table[e].kind = k
       & table[e].addr = a then
      return e;
    end;
  end;
  return ENTRIES;
end;

function merging(e: entry_count_t): boolean;
begin
  return e != ENTRIES & table[e].phase = P_MERGE;
end;

procedure release(e: entry_t);
begin
  undefine table[e];
  undefine buffer_rec[e];
  undefine buffer_out[e];
  table[e].valid := false;
end;

procedure open_entry(e: entry_t; ev: event_t; k: kind_t; a: addr_t; p: phase_t);
begin
  assert !table[e].valid "entry allocated twice";
  undefine table[e];
  table[e].valid := true;
  table[e].event := ev;
  table[e].kind := k;
  table[e].addr := a;
  table[e].phase := p;
  table[e].beats := 0;
  table[e].drop := false;
end;

procedure fifo_pop();
begin
  for i: 0..FIFO_DEPTH-1 do
    if i + 1 < fifo_count then
      fifo[i] := fifo[i + 1];
    end;
  end;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
end;

procedure queue_pop(var q: array [entry_t] of entry_t; var n: entry_count_t);
begin
  for i: entry_t do
    if i + 1 < n then
      q[i] := q[i + 1];
    end;
  end;
  n := n - 1;
  undefine q[n];
end;

function writing(a: addr_t): boolean;
begin
  for e: entry_t do
    if table[e].valid & table[e].phase = P_WRITE & table[e].addr = a then
      return true;
    end;
  end;
  return false;
end;

-- gbf_env may send the last voxel only after the event's last window read
function push_allowed(): boolean;
var last: boolean;
begin
  if fifo_count = FIFO_DEPTH | out_event > seq_event then
    return false;
  end;
  last := out_chunk = CHUNKS - 1 & out_beat = BEATS - 1;
  if out_event = failed_event then
    return !last;
  end;
  return !last | out_event < seq_event | seq_state = SEQ_ENDED | seq_state = SEQ_DONE;
end;

procedure next_out_event();
begin
  out_event := out_event + 1;
  out_chunk := 0;
  out_beat := 0;
end;

startstate "reset"
begin
  seq_event := 0;
  seq_state := SEQ_ACTIVE;
  failed_event := NO_EVENT;
  abort_pulse := false;
  out_event := 0;
  out_chunk := 0;
  out_beat := 0;
  undefine fifo;
  fifo_count := 0;

  undefine table;
  undefine buffer_rec;
  undefine buffer_out;
  for e: entry_t do
    table[e].valid := false;
  end;
  undefine header_status;

  issue_event := 0;
  issue_chunk := 0;
  ar_valid := false;
  undefine ar_entry;
  undefine merge_reg;
  merge_reg.valid := false;
  aw_valid := false;
  w_active := false;
  undefine w_entry;
  w_sent := 0;

  undefine read_queue;
  read_count := 0;
  read_beat := 0;
  undefine write_queue;
  write_count := 0;

  abort := false;
  header_issued := false;
  done := false;
  error_used := false;

  -- Memory holds an older volume
  undefine rec_mem;
  for c: chunk_t do
    for b: beat_t do
      rec_mem[c][b].good := false;
    end;
  end;
  for o: out_t do
    out_mem[o] := BAD;
  end;
  undefine hdr_mem;
end;

-- One clock edge for every choice of the environment
ruleset source: source_t; arready: boolean; rresp: resp_t;
        awready: boolean; wready: boolean; bresp: resp_t do
  rule "clock"
    !done
    & (source != SRC_PUSH | push_allowed())
    & (source != SRC_SKIP | (out_event <= seq_event & out_event = failed_event))
    & (source != SEQ_END | seq_state = SEQ_ACTIVE)
    & (source != SEQ_FAIL
       | (seq_state = SEQ_ACTIVE & failed_event = NO_EVENT & !abort))
    & (source != SEQ_NEXT | seq_state = SEQ_ENDED | seq_state = SEQ_ABORTED)
    & (!arready | ar_valid)
    & (rresp = RESP_NONE | read_count > 0)
    & (!awready | aw_valid)
    & (!wready | w_active)
    & (bresp = RESP_NONE
       | (write_count > 0 & !(w_active & write_queue[0] = w_entry)))
    & ((rresp != RESP_ERR & bresp != RESP_ERR)
       | (!error_used & (rresp = RESP_NONE | bresp = RESP_NONE)))
  ==>
  var
    before: array [entry_t] of table_entry_t;
    n_free: entry_count_t;
    free_first: entry_t;
    free_second: entry_t;
    head: item_t;
    k: kind_t;
    e: entry_count_t;
    o: entry_count_t;
    merge_drop: boolean;
    merge_take: boolean;
    merge_target: entry_t;
    merge_out: entry_t;
    issue: boolean;
    issue_out: boolean;
    aw_issue: boolean;
    aw_entry: entry_t;
    header_open: boolean;
    error_now: boolean;
    ent: entry_t;
    r: record_t;
    total: set_t;
    last_voxel: boolean;
  begin
    before := table;
    error_now := false;

    -- Find free entries
    n_free := free_entries();
    free_first := 0;
    free_second := 0;
    for i: entry_t do
      if !table[i].valid then
        free_second := free_first;
        free_first := i;
      end;
    end;

    -- Decide the merge stage on the head voxel
    merge_drop := false;
    merge_take := false;
    if fifo_count > 0 then
      head := fifo[0];
      if abort | head.event = failed_event then
        merge_drop := true;
      else
        k := kind_of_pass(pass_of(head.event));
        e := find_entry(head.event, k, head.chunk);
        switch k
          case K_FIRST, K_MID:
            if merging(e) then
              merge_take := true;
              merge_target := e;
            end;
          case K_LAST:
            o := find_entry(head.event, K_OUT, OUT_ADDR);
            if merging(e) & merging(o) then
              merge_take := true;
              merge_target := e;
              merge_out := o;
            end;
          else
        end;
      end;
    end;

    -- Decide the issue stage, the only allocator, in stream order
    issue := false;
    issue_out := false;
    if !abort & issue_event != failed_event & issue_chunk < CHUNKS then
      k := kind_of_pass(pass_of(issue_event));
      if k = K_FIRST then
        issue := n_free > 0 & address_free(issue_chunk);
      elsif k = K_LAST & issue_chunk = 0 then
        issue_out := true;
        issue := !ar_valid & n_free > 1 & address_free(issue_chunk)
                 & address_free(OUT_ADDR);
      else
        issue := !ar_valid & n_free > 0 & address_free(issue_chunk);
      end;
    end;

    -- Decide the write stage, one burst at a time
    aw_issue := false;
    if !aw_valid & !w_active then
      for i: entry_t do
        if !aw_issue & table[i].valid & table[i].phase = P_READY & !table[i].drop then
          aw_issue := true;
          aw_entry := i;
        end;
      end;
    end;

    -- Header once the volume has ended and everything is back
    header_open := seq_state = SEQ_DONE & out_event > seq_event & fifo_count = 0
                   & !merge_reg.valid & !header_issued & n_free = ENTRIES
                   & !aw_valid & !w_active;

    -- Accept the pending read address
    if arready then
      assert read_count < ENTRIES "read queue overflow";
      read_queue[read_count] := ar_entry;
      read_count := read_count + 1;
      ar_valid := false;
      undefine ar_entry;
    end;

    -- Take a read beat in order
    if rresp != RESP_NONE then
      ent := read_queue[0];
      assert table[ent].valid & table[ent].phase = P_READ
        "read beat for an entry not reading";
      if rresp = RESP_OKAY then
        assert !writing(table[ent].addr) "read overtakes write";
        buffer_rec[ent][read_beat] := rec_mem[table[ent].addr][read_beat];
      else
        undefine buffer_rec[ent][read_beat];
        buffer_rec[ent][read_beat].good := false;
        error_now := true;
        error_used := true;
      end;
      table[ent].beats := table[ent].beats + 1;
      if read_beat = BEATS - 1 then
        read_beat := 0;
        queue_pop(read_queue, read_count);
        table[ent].phase := P_MERGE;
      else
        read_beat := read_beat + 1;
      end;
    end;

    -- Accept the pending write address
    if awready then
      write_queue[write_count] := w_entry;
      write_count := write_count + 1;
      aw_valid := false;
    end;

    -- Complete the oldest write and take its response
    if bresp != RESP_NONE then
      ent := write_queue[0];
      assert table[ent].valid & table[ent].phase = P_WRITE
        "write response for an entry not writing";
      if bresp = RESP_OKAY then
        switch table[ent].kind
          case K_HDR:
            hdr_mem := header_status;
          case K_OUT:
            for i: out_t do
              assert buffer_out[ent][i] != BAD "bad data written back";
            end;
            out_mem := buffer_out[ent];
          else
            for b: beat_t do
              assert buffer_rec[ent][b].good "bad data written back";
            end;
            rec_mem[table[ent].addr] := buffer_rec[ent];
        end;
      else
        error_now := true;
        error_used := true;
        if table[ent].addr < OUT_ADDR then
          undefine rec_mem[table[ent].addr];
          for b: beat_t do
            rec_mem[table[ent].addr][b].good := false;
          end;
        end;
      end;
      if table[ent].kind = K_HDR then
        done := true;
      end;
      queue_pop(write_queue, write_count);
      release(ent);
    end;

    -- Send a write data beat, also during an abort
    if wready then
      w_sent := w_sent + 1;
      if w_sent = BEATS then
        w_sent := 0;
        w_active := false;
      end;
    end;

    -- Merge write of the voxel taken last cycle
    if merge_reg.valid & !abort then
      ent := merge_reg.entry;
      assert table[ent].valid & table[ent].phase = P_MERGE
        "merge into an entry not merging";
      last_voxel := merge_reg.beat = BEATS - 1;
      switch table[ent].kind
        case K_FIRST:
          r.good := true;
          r.acc := 0;
          r.last := merge_reg.v;
          r.tag := 0;
          buffer_rec[ent][merge_reg.beat] := r;
          if last_voxel then
            table[ent].phase := P_READY;
          end;
        case K_MID:
          r := buffer_rec[ent][merge_reg.beat];
          if r.good then
            if r.tag = pass_of(table[ent].event) % 2 then
              r.last := merge_reg.v;
            else
              add_contrib(r.acc, r.last);
              r.last := merge_reg.v;
              r.tag := pass_of(table[ent].event) % 2;
            end;
          end;
          buffer_rec[ent][merge_reg.beat] := r;
          if last_voxel then
            table[ent].phase := P_READY;
          end;
        case K_LAST:
          o := merge_reg.out_entry;
          assert table[o].valid "merge into a released output entry";
          r := buffer_rec[ent][merge_reg.beat];
          total := BAD;
          if r.good then
            total := r.acc;
            add_contrib(total, r.last);
            add_contrib(total, merge_reg.v);
          end;
          buffer_out[o][merge_reg.chunk * BEATS + merge_reg.beat] := total;
          if last_voxel then
            release(ent);
            if merge_reg.chunk = CHUNKS - 1 then
              table[o].phase := P_READY;
            end;
          end;
        else
          error "bad merge kind";
      end;
    end;
    undefine merge_reg;
    merge_reg.valid := false;

    -- Merge read: drop or take the head voxel
    if merge_drop then
      fifo_pop();
    elsif merge_take then
      merge_reg.valid := true;
      merge_reg.entry := merge_target;
      if kind_of_pass(pass_of(head.event)) = K_LAST then
        merge_reg.out_entry := merge_out;
      end;
      merge_reg.chunk := head.chunk;
      merge_reg.beat := head.beat;
      merge_reg.v := contrib(pass_of(head.event), attempt_of(head.event));
      fifo_pop();
    end;

    -- Drop what the aborted event left open, on the registered phases
    if abort_pulse then
      for i: entry_t do
        if before[i].valid & before[i].event = failed_event
           & (before[i].phase = P_READ | before[i].phase = P_MERGE) then
          table[i].drop := true;
        end;
      end;
      abort_pulse := false;
    end;

    -- Open the next chunk, with its read address at ARVALID
    if issue then
      k := kind_of_pass(pass_of(issue_event));
      if k = K_FIRST then
        open_entry(free_first, issue_event, k, issue_chunk, P_MERGE);
      else
        if issue_out then
          open_entry(free_second, issue_event, K_OUT, OUT_ADDR, P_MERGE);
        end;
        open_entry(free_first, issue_event, k, issue_chunk, P_READ);
        ar_valid := true;
        ar_entry := free_first;
      end;
      issue_chunk := issue_chunk + 1;
    end;

    -- Move the issue stage to the next started event
    if (issue_chunk = CHUNKS | issue_event = failed_event)
       & issue_event < seq_event then
      issue_event := issue_event + 1;
      issue_chunk := 0;
    end;

    -- Issue a write address with its data
    if aw_issue then
      table[aw_entry].phase := P_WRITE;
      aw_valid := true;
      w_active := true;
      w_entry := aw_entry;
      w_sent := 0;
    end;
    if !aw_valid & !w_active then
      undefine w_entry;
    end;

    -- Open the header
    if header_open then
      open_entry(free_first, seq_event, K_HDR, HDR_ADDR, P_READY);
      if abort then
        header_status := ST_ABORTED;
      else
        header_status := ST_COMPLETE;
      end;
      header_issued := true;
    end;

    -- gbf_env and gbf_seq: one action per cycle
    switch source
      case SRC_PUSH:
        fifo[fifo_count].event := out_event;
        fifo[fifo_count].chunk := out_chunk;
        fifo[fifo_count].beat := out_beat;
        fifo_count := fifo_count + 1;
        if out_beat = BEATS - 1 & out_chunk = CHUNKS - 1 then
          next_out_event();
        elsif out_beat = BEATS - 1 then
          out_beat := 0;
          out_chunk := out_chunk + 1;
        else
          out_beat := out_beat + 1;
        end;
      case SRC_SKIP:
        next_out_event();
      case SEQ_END:
        seq_state := SEQ_ENDED;
      case SEQ_FAIL:
        seq_state := SEQ_ABORTED;
        failed_event := seq_event;
        abort_pulse := true;
      case SEQ_NEXT:
        if abort | (seq_state = SEQ_ENDED & seq_event = last_event()) then
          seq_state := SEQ_DONE;
        else
          seq_event := seq_event + 1;
          seq_state := SEQ_ACTIVE;
        end;
      else
    end;

    -- Abort: stop issuing, finish issued writes, drop the rest
    if error_now & !abort then
      abort := true;
      for i: entry_t do
        if table[i].valid & table[i].phase != P_WRITE then
          table[i].drop := true;
        end;
      end;
    end;

    -- Release dropped entries with no burst outstanding
    for i: entry_t do
      if before[i].valid & before[i].drop
         & (before[i].phase = P_MERGE | before[i].phase = P_READY) then
        release(i);
      end;
    end;
  end;
end;

rule "idle"
  done
==>
begin
end;

-- Properties

invariant "one chunk in flight per address"
  forall i: entry_t do forall j: entry_t do
    i < j & table[i].valid & table[j].valid -> table[i].addr != table[j].addr
  end end;

invariant "complete header only after good data"
  !isundefined(hdr_mem) & hdr_mem = ST_COMPLETE ->
    !error_used
    & (forall c: chunk_t do forall b: beat_t do
        rec_mem[c][b].good
        & rec_mem[c][b].tag = (PASSES - 2) % 2
        & rec_mem[c][b].last = contrib(PASSES - 2, final_attempt(PASSES - 2))
        & rec_mem[c][b].acc = expected_set(PASSES - 2)
      end end)
    & (forall o: out_t do out_mem[o] = expected_set(PASSES) end);

invariant "aborted header only after an error"
  !isundefined(hdr_mem) & hdr_mem = ST_ABORTED -> error_used;

liveness "volume ends" done;
