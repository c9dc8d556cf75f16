-- Compounding read-modify-write, AXI message model

const
  CHUNKS: 2;
  BEATS: 2;
  OUTS: 4;
  PASSES: 3;
  EVENTS: 4;
  ENTRIES: 2;
  IDS: 2;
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
  attempt_t: 0..1;
  contrib_t: 0..CONTRIBS-1;
  entry_t: 0..ENTRIES-1;
  entry_count_t: 0..ENTRIES;
  id_t: 0..IDS-1;
  addr_t: 0..HDR_ADDR;
  resp_t: enum { OKAY, SLVERR };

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
  phase_t: enum { P_READ, P_DRAIN, P_MERGE, P_READY, P_WRITE };
  seq_state_t: enum { SEQ_ACTIVE, SEQ_ENDED, SEQ_ABORTED, SEQ_DONE };

  table_entry_t: record
    valid: boolean;
    event: event_t;
    kind: kind_t;
    addr: addr_t;
    phase: phase_t;
    beats: beat_count_t;
    status: status_t;
  end;

  entry_queue_t: record
    count: entry_count_t;
    entry: array [entry_t] of entry_t;
  end;

  read_req_t: record
    addr: addr_t;
    beat: beat_t;
    entry: entry_t;
  end;

  read_queue_t: record
    count: entry_count_t;
    req: array [entry_t] of read_req_t;
  end;

  -- Write data stays in its entry from AW to B, so requests name the entry
  write_req_t: record
    addr: addr_t;
    id: id_t;
    entry: entry_t;
  end;

  write_queue_t: record
    count: entry_count_t;
    req: array [entry_t] of write_req_t;
  end;

var
  -- gbf_seq
  seq_event: event_t;
  seq_state: seq_state_t;
  failed_event: event_or_none_t;

  -- gbf_cmp
  table: array [entry_t] of table_entry_t;
  buffer_rec: array [entry_t] of array [beat_t] of record_t;
  buffer_out: array [entry_t] of array [out_t] of set_t;
  read_queue: entry_queue_t;
  resp_order: array [id_t] of entry_queue_t;
  data_order: entry_queue_t;
  data_sent: beat_count_t;
  issue_event: event_t;
  issue_chunk: chunk_count_t;
  merge_event: 0..EVENTS;
  merge_chunk: chunk_t;
  merge_beat: beat_t;
  abort: boolean;
  header_issued: boolean;
  done: boolean;

  -- Interconnect and memory
  aw_channel: write_queue_t;
  w_beats: 0..ENTRIES*BEATS;
  w_taken: beat_count_t;
  slave_reads: read_queue_t;
  slave_writes: array [id_t] of write_queue_t;
  rec_mem: array [chunk_t] of array [beat_t] of record_t;
  out_mem: array [out_t] of set_t;
  hdr_mem: status_t;
  error_used: boolean;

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

-- gbf_env sends an event's last voxel only after its last window read
function voxel_available(): boolean;
begin
  if merge_event > seq_event then
    return false;
  end;
  return merge_chunk != CHUNKS - 1 | merge_beat != BEATS - 1
         | merge_event < seq_event | seq_state = SEQ_ENDED | seq_state = SEQ_DONE;
end;

procedure next_voxel();
begin
  if merge_beat = BEATS - 1 & merge_chunk = CHUNKS - 1 then
    merge_event := merge_event + 1;
    merge_chunk := 0;
    merge_beat := 0;
  elsif merge_beat = BEATS - 1 then
    merge_chunk := merge_chunk + 1;
    merge_beat := 0;
  else
    merge_beat := merge_beat + 1;
  end;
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

-- Queues

procedure entry_push(var q: entry_queue_t; s: entry_t);
begin
  assert q.count < ENTRIES "entry queue overflow";
  q.entry[q.count] := s;
  q.count := q.count + 1;
end;

procedure entry_pop(var q: entry_queue_t);
begin
  for i: entry_t do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

function entry_queued(q: entry_queue_t; s: entry_t): boolean;
begin
  for i: entry_t do
    if i < q.count & q.entry[i] = s then
      return true;
    end;
  end;
  return false;
end;

procedure read_pop(var q: read_queue_t);
begin
  for i: entry_t do
    if i + 1 < q.count then
      q.req[i] := q.req[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.req[q.count];
end;

procedure write_push(var q: write_queue_t; r: write_req_t);
begin
  assert q.count < ENTRIES "write queue overflow";
  q.req[q.count] := r;
  q.count := q.count + 1;
end;

procedure write_pop(var q: write_queue_t);
begin
  for i: entry_t do
    if i + 1 < q.count then
      q.req[i] := q.req[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.req[q.count];
end;

function write_pending(q: write_queue_t; a: addr_t): boolean;
begin
  for i: entry_t do
    if i < q.count & q.req[i].addr = a then
      return true;
    end;
  end;
  return false;
end;

-- In-flight table

function free_entries(): entry_count_t;
var n: entry_count_t;
begin
  n := 0;
  for s: entry_t do
    if !table[s].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function first_free_entry(): entry_t;
begin
  for s: entry_t do
    if !table[s].valid then
      return s;
    end;
  end;
  error "no free entry";
end;

-- An address has at most one chunk in flight, from its opening to its B
function address_free(a: addr_t): boolean;
begin
  for s: entry_t do
    if table[s].valid & table[s].addr = a then
      return false;
    end;
  end;
  return true;
end;

function find_entry(ev: event_t; k: kind_t; a: addr_t): entry_count_t;
begin
  for s: entry_t do
    if table[s].valid & table[s].event = ev & table[s].kind = k
       & table[s].addr = a then
      return s;
    end;
  end;
  return ENTRIES;
end;

function merging(ev: event_t; k: kind_t; a: addr_t): boolean;
var s: entry_count_t;
begin
  s := find_entry(ev, k, a);
  return s != ENTRIES & table[s].phase = P_MERGE;
end;

procedure release(s: entry_t);
begin
  undefine table[s];
  undefine buffer_rec[s];
  undefine buffer_out[s];
  table[s].valid := false;
end;

procedure open_entry(s: entry_t; ev: event_t; k: kind_t; a: addr_t; p: phase_t);
begin
  undefine table[s];
  table[s].valid := true;
  table[s].event := ev;
  table[s].kind := k;
  table[s].addr := a;
  table[s].phase := p;
  table[s].beats := 0;
end;

-- Drop the open chunks of an aborted event or volume
procedure drop_entry(s: entry_t);
begin
  switch table[s].phase
    case P_READ:
      table[s].phase := P_DRAIN;
    case P_MERGE, P_READY:
      release(s);
    else
  end;
end;

procedure start_abort();
begin
  abort := true;
  for s: entry_t do
    if table[s].valid then
      drop_entry(s);
    end;
  end;
end;

startstate "volume start"
begin
  seq_event := 0;
  seq_state := SEQ_ACTIVE;
  failed_event := NO_EVENT;

  undefine table;
  undefine buffer_rec;
  undefine buffer_out;
  for s: entry_t do
    table[s].valid := false;
  end;
  undefine read_queue;
  undefine resp_order;
  undefine data_order;
  read_queue.count := 0;
  for i: id_t do
    resp_order[i].count := 0;
  end;
  data_order.count := 0;
  data_sent := 0;
  issue_event := 0;
  issue_chunk := 0;
  merge_event := 0;
  merge_chunk := 0;
  merge_beat := 0;
  abort := false;
  header_issued := false;
  done := false;

  undefine aw_channel;
  aw_channel.count := 0;
  w_beats := 0;
  w_taken := 0;
  undefine slave_reads;
  undefine slave_writes;
  slave_reads.count := 0;
  for i: id_t do
    slave_writes[i].count := 0;
  end;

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
  error_used := false;
end;

-- gbf_seq: last window read of the event
rule "end event"
  seq_state = SEQ_ACTIVE
==>
begin
  seq_state := SEQ_ENDED;
end;

-- gbf_seq: fail the event once, which gbf_cmp sees as seq_evt_abort
rule "abort event"
  seq_state = SEQ_ACTIVE & failed_event = NO_EVENT & !abort
==>
begin
  seq_state := SEQ_ABORTED;
  failed_event := seq_event;
  for s: entry_t do
    if table[s].valid & table[s].event = seq_event
       & (table[s].phase = P_READ | table[s].phase = P_MERGE) then
      drop_entry(s);
    end;
  end;
end;

-- gbf_seq: start the next event or end the volume
rule "next event"
  seq_state = SEQ_ENDED | seq_state = SEQ_ABORTED
==>
begin
  if abort | (seq_state = SEQ_ENDED & seq_event = last_event()) then
    seq_state := SEQ_DONE;
  else
    seq_event := seq_event + 1;
    seq_state := SEQ_ACTIVE;
  end;
end;

-- gbf_cmp: open first-pass chunks in stream order, ahead of the voxels
rule "open first-pass chunk"
  !abort & issue_event <= seq_event & issue_event != failed_event
  & issue_chunk < CHUNKS & kind_of_pass(pass_of(issue_event)) = K_FIRST
  & free_entries() > 0 & address_free(issue_chunk)
==>
begin
  open_entry(first_free_entry(), issue_event, K_FIRST, issue_chunk, P_MERGE);
  issue_chunk := issue_chunk + 1;
end;

-- gbf_cmp: open read chunks in stream order and issue their reads, all with one ID
rule "issue read"
  !abort & issue_event <= seq_event & issue_event != failed_event
  & issue_chunk < CHUNKS & kind_of_pass(pass_of(issue_event)) != K_FIRST
  & free_entries() > 0 & address_free(issue_chunk)
  & (kind_of_pass(pass_of(issue_event)) != K_LAST | issue_chunk != 0
     | (free_entries() > 1 & address_free(OUT_ADDR)))
==>
var s: entry_t;
    q: entry_count_t;
    k: kind_t;
begin
  -- Open the output chunk with the read of its first record chunk
  if kind_of_pass(pass_of(issue_event)) = K_LAST & issue_chunk = 0 then
    open_entry(first_free_entry(), issue_event, K_OUT, OUT_ADDR, P_MERGE);
  end;

  s := first_free_entry();
  k := kind_of_pass(pass_of(issue_event));
  open_entry(s, issue_event, k, issue_chunk, P_READ);
  assert read_queue.count < ENTRIES "read queue overflow";
  entry_push(read_queue, s);
  q := slave_reads.count;
  slave_reads.req[q].addr := issue_chunk;
  slave_reads.req[q].beat := 0;
  slave_reads.req[q].entry := s;
  slave_reads.count := q + 1;
  issue_chunk := issue_chunk + 1;
end;

-- gbf_cmp: move the issue stage to the next started event
rule "next issue event"
  (issue_chunk = CHUNKS | issue_event = failed_event) & issue_event < seq_event
==>
begin
  issue_event := issue_event + 1;
  issue_chunk := 0;
end;

-- gbf_cmp: merge the next voxel
rule "merge voxel"
  !abort & voxel_available() & merge_event != failed_event
  & merging(merge_event, kind_of_pass(pass_of(merge_event)), merge_chunk)
  & (kind_of_pass(pass_of(merge_event)) != K_LAST
     | merging(merge_event, K_OUT, OUT_ADDR))
==>
var s: entry_t;
    o: entry_t;
    k: kind_t;
    v: contrib_t;
    r: record_t;
    total: set_t;
begin
  k := kind_of_pass(pass_of(merge_event));
  s := find_entry(merge_event, k, merge_chunk);
  v := contrib(pass_of(merge_event), attempt_of(merge_event));

  switch k
    case K_FIRST:
      r.good := true;
      r.acc := 0;
      r.last := v;
      r.tag := 0;
      buffer_rec[s][merge_beat] := r;

    case K_MID:
      r := buffer_rec[s][merge_beat];
      if r.good then
        if r.tag = pass_of(merge_event) % 2 then
          r.last := v;
        else
          add_contrib(r.acc, r.last);
          r.last := v;
          r.tag := pass_of(merge_event) % 2;
        end;
      end;
      buffer_rec[s][merge_beat] := r;

    case K_LAST:
      o := find_entry(merge_event, K_OUT, OUT_ADDR);
      r := buffer_rec[s][merge_beat];
      total := BAD;
      if r.good then
        total := r.acc;
        add_contrib(total, r.last);
        add_contrib(total, v);
      end;
      buffer_out[o][merge_chunk * BEATS + merge_beat] := total;

    else
      error "bad pass kind";
  end;

  -- Close the chunk after its last voxel
  if merge_beat = BEATS - 1 then
    if k = K_LAST then
      release(s);
      if merge_chunk = CHUNKS - 1 then
        table[o].phase := P_READY;
      end;
    else
      table[s].phase := P_READY;
    end;
  end;
  next_voxel();
end;

-- gbf_cmp: drop the voxels of an aborted event or volume
rule "drop voxel"
  (abort | merge_event = failed_event) & voxel_available()
==>
begin
  next_voxel();
end;

rule "skip rest of aborted event"
  merge_event = failed_event & !voxel_available() & merge_event < seq_event
==>
begin
  merge_event := merge_event + 1;
  merge_chunk := 0;
  merge_beat := 0;
end;

-- gbf_cmp: open the header once every response is back
rule "open header"
  seq_state = SEQ_DONE & merge_event > seq_event & !header_issued
  & free_entries() = ENTRIES
==>
var s: entry_t;
begin
  s := first_free_entry();
  open_entry(s, seq_event, K_HDR, HDR_ADDR, P_READY);
  if abort then
    table[s].status := ST_ABORTED;
  else
    table[s].status := ST_COMPLETE;
  end;
  header_issued := true;
end;

-- gbf_cmp: issue a write address once its data is complete
ruleset s: entry_t; id: id_t do
  rule "issue write"
    table[s].valid & table[s].phase = P_READY
    & (!abort | table[s].kind = K_HDR)
  ==>
  var r: write_req_t;
  begin
    r.addr := table[s].addr;
    r.id := id;
    r.entry := s;
    write_push(aw_channel, r);
    table[s].phase := P_WRITE;
    entry_push(resp_order[id], s);
    entry_push(data_order, s);
  end;
end;

-- gbf_cmp: send write data in address order, also during an abort
rule "send write beat"
  data_order.count > 0
==>
begin
  w_beats := w_beats + 1;
  data_sent := data_sent + 1;
  if data_sent = BEATS then
    data_sent := 0;
    entry_pop(data_order);
  end;
end;

-- Interconnect: pair write data with its address
rule "slave takes write beat"
  w_beats > 0
==>
var id: id_t;
begin
  if aw_channel.count = 0 then
    error "write beat without write address";
  end;
  w_beats := w_beats - 1;
  w_taken := w_taken + 1;
  if w_taken = BEATS then
    w_taken := 0;
    id := aw_channel.req[0].id;
    write_push(slave_writes[id], aw_channel.req[0]);
    write_pop(aw_channel);
  end;
end;

-- Memory: return the reads in order, each burst's beats together
ruleset resp: resp_t do
  rule "return read beat"
    slave_reads.count > 0 & (resp = OKAY | !error_used)
  ==>
  var req: read_req_t;
      beat: record_t;
      last: boolean;
      s: entry_t;
  begin
    req := slave_reads.req[0];

    -- Check read-after-write order at the memory
    assert !write_pending(aw_channel, req.addr) "read overtakes write";
    for i: id_t do
      assert !write_pending(slave_writes[i], req.addr) "read overtakes write";
    end;

    -- Sample memory or return error data
    if resp = OKAY then
      beat := rec_mem[req.addr][req.beat];
    else
      error_used := true;
      undefine beat;
      beat.good := false;
    end;
    last := req.beat = BEATS - 1;
    if last then
      read_pop(slave_reads);
    else
      slave_reads.req[0].beat := req.beat + 1;
    end;

    -- gbf_cmp takes the beat
    if read_queue.count = 0 then
      error "read beat with no read outstanding";
    end;
    s := read_queue.entry[0];
    if s != req.entry then
      error "read beat out of order";
    end;
    if !(table[s].valid & (table[s].phase = P_READ | table[s].phase = P_DRAIN)) then
      error "read beat for an entry not reading";
    end;
    if last != (table[s].beats = BEATS - 1) then
      error "RLAST out of place";
    end;
    buffer_rec[s][table[s].beats] := beat;
    table[s].beats := table[s].beats + 1;
    if resp = SLVERR & !abort then
      start_abort();
    end;
    if last then
      entry_pop(read_queue);
      if table[s].phase = P_DRAIN then
        release(s);
      else
        table[s].phase := P_MERGE;
      end;
    end;
  end;
end;

-- Memory: complete a write and return its response, in order within one ID
ruleset id: id_t; resp: resp_t do
  rule "complete write"
    slave_writes[id].count > 0 & (resp = OKAY | !error_used)
  ==>
  var req: write_req_t;
      s: entry_t;
  begin
    req := slave_writes[id].req[0];
    write_pop(slave_writes[id]);
    s := req.entry;

    -- Apply to memory
    if resp = OKAY then
      if req.addr = HDR_ADDR then
        hdr_mem := table[s].status;
      elsif req.addr = OUT_ADDR then
        for o: out_t do
          assert buffer_out[s][o] != BAD "bad data written back";
        end;
        out_mem := buffer_out[s];
      else
        for b: beat_t do
          assert buffer_rec[s][b].good "bad data written back";
        end;
        rec_mem[req.addr] := buffer_rec[s];
      end;
    else
      error_used := true;
      if req.addr < OUT_ADDR then
        undefine rec_mem[req.addr];
        for b: beat_t do
          rec_mem[req.addr][b].good := false;
        end;
      end;
    end;

    -- gbf_cmp takes the response
    if resp_order[id].count = 0 then
      error "write response with no write outstanding";
    end;
    if resp_order[id].entry[0] != s then
      error "write response out of order";
    end;
    if !(table[s].valid & table[s].phase = P_WRITE) | entry_queued(data_order, s) then
      error "write response before its data";
    end;
    entry_pop(resp_order[id]);
    if table[s].kind = K_HDR then
      done := true;
    end;
    release(s);
    if resp = SLVERR & !abort then
      start_abort();
    end;
  end;
end;

rule "idle"
  done
==>
begin
end;

-- Properties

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
