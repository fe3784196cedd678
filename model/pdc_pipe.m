-- Admission, queues, scheduler and write buffer of one channel, one step per clock

const
  ADDRS : 1;
  READ_DEPTH : 2;
  WRITE_DEPTH : 2;
  READS : 4;
  WRITES : 4;
  MAX_STALL : 2;

  -- Fault switches, each true in the design. With false:
  -- a read forwards from the youngest full-mask write even behind a younger partial one
  YOUNGEST_DECIDES : true;
  -- a dependency found by the lookup ignores issues between lookup and queue write
  CLEAR_IN_WINDOW : true;
  -- the lookup ignores granules admitted in the previous cycle
  COMPARE_IN_FLIGHT : true;
  -- a write-buffer entry is freed once fetched, with forwards still pending
  HOLD_FOR_FORWARDS : true;
  -- a write ignores the read admitted in the same cycle
  COMPARE_SAME_CYCLE : true;

  NO_READ_ENTRY : READ_DEPTH;
  NO_WRITE_ENTRY : WRITE_DEPTH;
  NO_FORWARD : READS;
  NO_ISSUE : READ_DEPTH + WRITE_DEPTH;
  NO_WRITE_IN : 2 * ADDRS;
  PORT_IDLE : WRITE_DEPTH + READS;

type
  addr_t : 0..ADDRS-1;
  addr_in : 0..ADDRS;
  half_t : 0..1;
  value_t : 0..WRITES;
  data_t : array [half_t] of value_t;
  mask_t : enum { FULL, PARTIAL };
  read_n : 0..READ_DEPTH-1;
  read_ref : 0..READ_DEPTH;
  write_n : 0..WRITE_DEPTH-1;
  write_ref : 0..WRITE_DEPTH;
  forward_n : 0..READS-1;
  forward_ref : 0..READS;
  write_in : 0..2*ADDRS;
  pick_t : 0..READ_DEPTH+WRITE_DEPTH;
  port_t : 0..WRITE_DEPTH+READS;
  seq_t : 0..READS+WRITES-1;
  read_count : 0..READS;
  write_count : 0..WRITES;
  stall_t : 0..MAX_STALL;

  -- PIPE: admitted and holding its index, queue write in the next cycle
  -- ISSUED: write entry waiting for fetch and forwards before it is freed
  entry_state : enum { FREE, PIPE, QUEUED, ISSUED };

  read_entry : record
    state : entry_state;
    addr : addr_t;
    seq : seq_t;
    write_dep : write_ref;
    expect : data_t;
  end;

  write_entry : record
    state : entry_state;
    addr : addr_t;
    mask : mask_t;
    seq : seq_t;
    value : value_t;
    read_dep : array [read_n] of boolean;
    write_dep : write_ref;
    fetched : boolean;
  end;

  forward_t : record
    valid : boolean;
    source : write_n;
    expect : data_t;
  end;

var
  reads : array [read_n] of read_entry;
  writes : array [write_n] of write_entry;
  buffer : array [write_n] of value_t;
  forwards : array [forward_n] of forward_t;
  image : array [addr_t] of data_t;
  memory : array [addr_t] of data_t;
  reads_admitted : read_count;
  reads_answered : read_count;
  writes_admitted : write_count;
  writes_done : write_count;
  stall : stall_t;

-- Helpers

function covers(m : mask_t; h : half_t) : boolean;
begin
  return m = FULL | h = 0;
end;

function live(s : entry_state) : boolean;
begin
  return s = PIPE | s = QUEUED;
end;

function read_ready(i : read_n) : boolean;
begin
  return reads[i].state = QUEUED & reads[i].write_dep = NO_WRITE_ENTRY;
end;

function write_ready(j : write_n) : boolean;
begin
  return writes[j].state = QUEUED & writes[j].write_dep = NO_WRITE_ENTRY
       & forall i : read_n do !writes[j].read_dep[i] end;
end;

function free_read() : read_ref;
begin
  for i : read_n do
    if reads[i].state = FREE then
      return i;
    end;
  end;
  return NO_READ_ENTRY;
end;

function free_write() : write_ref;
begin
  for j : write_n do
    if writes[j].state = FREE then
      return j;
    end;
  end;
  return NO_WRITE_ENTRY;
end;

function free_forward() : forward_ref;
begin
  for f : forward_n do
    if !forwards[f].valid then
      return f;
    end;
  end;
  return NO_FORWARD;
end;

function forwarding_from(j : write_n) : boolean;
begin
  return exists f : forward_n do forwards[f].valid & forwards[f].source = j end;
end;

-- Entries the lookup compares against
function visible(s : entry_state) : boolean;
begin
  return s = QUEUED | (COMPARE_IN_FLIGHT & s = PIPE);
end;

-- Youngest visible write to a, or with full_only the youngest full-mask one
function youngest_write(a : addr_t; full_only : boolean) : write_ref;
var found : write_ref;
begin
  found := NO_WRITE_ENTRY;
  for j : write_n do
    if visible(writes[j].state) then
      if writes[j].addr = a & (!full_only | writes[j].mask = FULL) then
        if found = NO_WRITE_ENTRY then
          found := j;
        elsif writes[j].seq > writes[found].seq then
          found := j;
        end;
      end;
    end;
  end;
  return found;
end;

function choice_ok(ra : addr_in; wr : write_in; pick : pick_t; port : port_t) : boolean;
begin
  if ra != ADDRS & (reads_admitted = READS | free_read() = NO_READ_ENTRY) then
    return false;
  end;
  if wr != NO_WRITE_IN & (writes_admitted = WRITES | free_write() = NO_WRITE_ENTRY) then
    return false;
  end;
  if pick < READ_DEPTH then
    if !read_ready(pick) then
      return false;
    end;
  elsif pick != NO_ISSUE then
    if !write_ready(pick - READ_DEPTH) then
      return false;
    end;
  end;
  if port < WRITE_DEPTH then
    if writes[port].state != ISSUED then
      return false;
    end;
    return !writes[port].fetched;
  elsif port != PORT_IDLE then
    if !forwards[port - WRITE_DEPTH].valid then
      return false;
    end;
    return writes[forwards[port - WRITE_DEPTH].source].state != PIPE;
  end;
  return true;
end;

-- One clock

procedure clock(ra : addr_in; wr : write_in; pick : pick_t; port : port_t);
var
  wa : addr_in;
  wm : mask_t;
  copy : forward_ref;
  issue_read : read_ref;
  issue_write : write_ref;
  stalled : boolean;
  new_read : read_ref;
  read_dep : write_ref;
  read_expect : data_t;
  forward_source : write_ref;
  new_write : write_ref;
  write_read_dep : array [read_n] of boolean;
  write_write_dep : write_ref;
  full : write_ref;
  f : forward_ref;
  a : addr_t;
  seq : 0..READS+WRITES;
begin
  wa := ADDRS;
  wm := FULL;
  if wr != NO_WRITE_IN then
    wa := wr / 2;
    if wr % 2 = 1 then
      wm := PARTIAL;
    end;
  end;

  issue_read := NO_READ_ENTRY;
  issue_write := NO_WRITE_ENTRY;
  if pick < READ_DEPTH then
    issue_read := pick;
  elsif pick != NO_ISSUE then
    issue_write := pick - READ_DEPTH;
  end;

  stalled := (exists i : read_n do reads[i].state = QUEUED end
              | exists j : write_n do writes[j].state = QUEUED end)
           & !(exists i : read_n do read_ready(i) end)
           & !(exists j : write_n do write_ready(j) end);

  -- s1 lookup on the state at the start of the cycle
  new_read := NO_READ_ENTRY;
  read_dep := NO_WRITE_ENTRY;
  forward_source := NO_WRITE_ENTRY;
  if ra != ADDRS then
    read_expect := image[ra];
    read_dep := youngest_write(ra, false);
    full := youngest_write(ra, true);
    if !YOUNGEST_DECIDES & full != NO_WRITE_ENTRY then
      read_dep := full;
    end;
    if read_dep != NO_WRITE_ENTRY then
      if writes[read_dep].mask = FULL then
        forward_source := read_dep;
        read_dep := NO_WRITE_ENTRY;
      end;
    end;
    if forward_source = NO_WRITE_ENTRY then
      new_read := free_read();
    end;
  end;

  -- A read and a write admitted together are ordered read first.
  new_write := NO_WRITE_ENTRY;
  write_write_dep := NO_WRITE_ENTRY;
  if wa != ADDRS then
    new_write := free_write();
    for i : read_n do
      write_read_dep[i] := (visible(reads[i].state) & reads[i].addr = wa)
                         | (COMPARE_SAME_CYCLE & i = new_read & ra = wa);
    end;
    write_write_dep := youngest_write(wa, false);
  end;

  -- Column command
  if issue_read != NO_READ_ENTRY then
    if memory[reads[issue_read].addr] != reads[issue_read].expect then
      error "RD data differs from admission order";
    end;
    undefine reads[issue_read];
    reads[issue_read].state := FREE;
    reads_answered := reads_answered + 1;
    for j : write_n do
      if writes[j].state = QUEUED then
        writes[j].read_dep[issue_read] := false;
      end;
    end;
  end;

  if issue_write != NO_WRITE_ENTRY then
    a := writes[issue_write].addr;
    for j : write_n do
      if live(writes[j].state) then
        if writes[j].addr = a & writes[j].seq < writes[issue_write].seq then
          error "WR passes an older write to the same address";
        end;
      end;
    end;
    for h : half_t do
      if covers(writes[issue_write].mask, h) then
        memory[a][h] := buffer[issue_write];
      end;
    end;
    writes[issue_write].state := ISSUED;
    writes[issue_write].fetched := false;
    undefine writes[issue_write].read_dep;
    undefine writes[issue_write].write_dep;
    writes_done := writes_done + 1;
    for i : read_n do
      if reads[i].state = QUEUED & reads[i].write_dep = issue_write then
        reads[i].write_dep := NO_WRITE_ENTRY;
      end;
    end;
    for j : write_n do
      if writes[j].state = QUEUED & writes[j].write_dep = issue_write then
        writes[j].write_dep := NO_WRITE_ENTRY;
      end;
    end;
  end;

  -- s2 queue write of last cycle's granules
  for i : read_n do
    if reads[i].state = PIPE then
      if CLEAR_IN_WINDOW & reads[i].write_dep = issue_write then
        reads[i].write_dep := NO_WRITE_ENTRY;
      end;
      reads[i].state := QUEUED;
    end;
  end;
  for j : write_n do
    if writes[j].state = PIPE then
      if CLEAR_IN_WINDOW & issue_read != NO_READ_ENTRY then
        writes[j].read_dep[issue_read] := false;
      end;
      if CLEAR_IN_WINDOW & writes[j].write_dep = issue_write then
        writes[j].write_dep := NO_WRITE_ENTRY;
      end;
      buffer[j] := writes[j].value;
      writes[j].state := QUEUED;
    end;
  end;

  -- s1 to s2
  seq := reads_admitted + writes_admitted;
  if ra != ADDRS then
    if forward_source != NO_WRITE_ENTRY then
      f := free_forward();
      forwards[f].valid := true;
      forwards[f].source := forward_source;
      forwards[f].expect := read_expect;
    else
      if CLEAR_IN_WINDOW & read_dep = issue_write then
        read_dep := NO_WRITE_ENTRY;
      end;
      reads[new_read].state := PIPE;
      reads[new_read].addr := ra;
      reads[new_read].seq := seq;
      reads[new_read].write_dep := read_dep;
      reads[new_read].expect := read_expect;
    end;
    reads_admitted := reads_admitted + 1;
    seq := seq + 1;
  end;

  if wa != ADDRS then
    if CLEAR_IN_WINDOW & issue_read != NO_READ_ENTRY then
      write_read_dep[issue_read] := false;
    end;
    if CLEAR_IN_WINDOW & write_write_dep = issue_write then
      write_write_dep := NO_WRITE_ENTRY;
    end;
    writes_admitted := writes_admitted + 1;
    writes[new_write].state := PIPE;
    writes[new_write].addr := wa;
    writes[new_write].mask := wm;
    writes[new_write].seq := seq;
    writes[new_write].value := writes_admitted;
    writes[new_write].read_dep := write_read_dep;
    writes[new_write].write_dep := write_write_dep;
    for h : half_t do
      if covers(wm, h) then
        image[wa][h] := writes_admitted;
      end;
    end;
  end;

  -- Write-buffer read port, PHY fetch first
  if port < WRITE_DEPTH then
    writes[port].fetched := true;
  elsif port != PORT_IDLE then
    copy := port - WRITE_DEPTH;
    for h : half_t do
      if buffer[forwards[copy].source] != forwards[copy].expect[h] then
        error "forwarded data differs from admission order";
      end;
    end;
    undefine forwards[copy];
    forwards[copy].valid := false;
    reads_answered := reads_answered + 1;
  end;

  -- Free write-buffer entries. The RAM keeps its data, so a stale forward
  -- reads the old write until the entry is written again.
  for j : write_n do
    if writes[j].state = ISSUED then
      if writes[j].fetched & (!HOLD_FOR_FORWARDS | !forwarding_from(j)) then
        undefine writes[j];
        writes[j].state := FREE;
        if !forwarding_from(j) then
          undefine buffer[j];
        end;
      end;
    end;
  end;

  if stalled then
    if stall < MAX_STALL then
      stall := stall + 1;
    end;
  else
    stall := 0;
  end;
end;

function reads_pending() : read_count;
var n : read_count;
begin
  n := 0;
  for i : read_n do
    if live(reads[i].state) then
      n := n + 1;
    end;
  end;
  for f : forward_n do
    if forwards[f].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function writes_pending() : write_count;
var n : write_count;
begin
  n := 0;
  for j : write_n do
    if live(writes[j].state) then
      n := n + 1;
    end;
  end;
  return n;
end;

function idle() : boolean;
begin
  return (forall i : read_n do reads[i].state = FREE end)
       & (forall j : write_n do writes[j].state = FREE end)
       & (forall f : forward_n do !forwards[f].valid end);
end;

startstate
begin
  undefine reads;
  undefine writes;
  undefine buffer;
  undefine forwards;
  for i : read_n do
    reads[i].state := FREE;
  end;
  for j : write_n do
    writes[j].state := FREE;
  end;
  for f : forward_n do
    forwards[f].valid := false;
  end;
  for a : addr_t do
    for h : half_t do
      image[a][h] := 0;
      memory[a][h] := 0;
    end;
  end;
  reads_admitted := 0;
  reads_answered := 0;
  writes_admitted := 0;
  writes_done := 0;
  stall := 0;
end;

-- Every choice of one clock. ra is the read address offered to admission
-- and wr the write address and mask (2 * address + 1 for partial), the top
-- value of each meaning none. pick is the read or write entry that issues.
-- port is the write-buffer read: a fetch of an entry, a forward copy, or idle.
ruleset ra : addr_in; wr : write_in; pick : pick_t; port : port_t do
  rule "clock"
    choice_ok(ra, wr, pick, port)
  ==>
  begin
    clock(ra, wr, pick, port);
  end;
end;

-- Properties

invariant "dependencies point to older live entries of the same address"
  (forall i : read_n do
     !live(reads[i].state) | reads[i].write_dep = NO_WRITE_ENTRY
     | (live(writes[reads[i].write_dep].state)
        & writes[reads[i].write_dep].seq < reads[i].seq
        & writes[reads[i].write_dep].addr = reads[i].addr)
   end)
  & (forall j : write_n do
       !live(writes[j].state)
       | ((writes[j].write_dep = NO_WRITE_ENTRY
           | (live(writes[writes[j].write_dep].state)
              & writes[writes[j].write_dep].seq < writes[j].seq
              & writes[writes[j].write_dep].addr = writes[j].addr))
          & forall i : read_n do
              !writes[j].read_dep[i]
              | (live(reads[i].state) & reads[i].seq < writes[j].seq
                 & reads[i].addr = writes[j].addr)
            end)
     end);

invariant "no hang"
  stall < MAX_STALL;

invariant "oldest queued entry can issue"
  (forall i : read_n do
     reads[i].state != QUEUED | read_ready(i)
     | (exists j : write_n do writes[j].state = QUEUED & writes[j].seq < reads[i].seq end)
     | (exists k : read_n do reads[k].state = QUEUED & reads[k].seq < reads[i].seq end)
   end)
  & (forall j : write_n do
       writes[j].state != QUEUED | write_ready(j)
       | (exists k : write_n do writes[k].state = QUEUED & writes[k].seq < writes[j].seq end)
       | (exists i : read_n do reads[i].state = QUEUED & reads[i].seq < writes[j].seq end)
     end);

invariant "device memory follows admission order"
  forall a : addr_t do
    (exists j : write_n do live(writes[j].state) & writes[j].addr = a end)
    | memory[a] = image[a]
  end;

invariant "nothing lost or duplicated"
  reads_admitted = reads_answered + reads_pending()
  & writes_admitted = writes_done + writes_pending();

liveness "every admitted request completes"
  idle();
