-- Same-address ordering of one channel, message level

const
  ADDRS : 1;
  IDS : 2;
  READ_DEPTH : 2;
  WRITE_DEPTH : 2;

  -- Port 0 carries two writes and two reads, port 1 one of each.
  WRITES_P0 : 2;
  WRITES : 3;
  READS_P0 : 2;
  READS : 3;

  -- Fault switch. With false, a read forwards from the youngest full-mask
  -- write even when a younger partial write to the same address is queued.
  YOUNGEST_DECIDES : true;

  NO_WRITE : WRITES;
  NO_READ : READS;

type
  port_t : 0..1;
  addr_t : 0..ADDRS-1;
  id_t : 0..IDS-1;
  half_t : 0..1;
  write_n : 0..WRITES-1;
  write_ref : 0..WRITES;
  read_n : 0..READS-1;
  read_ref : 0..READS;
  value_t : 0..WRITES;
  data_t : array [half_t] of value_t;
  mask_t : enum { FULL, PARTIAL };
  age_t : 0..WRITE_DEPTH-1;
  write_count_t : 0..WRITE_DEPTH;
  read_count_t : 0..READ_DEPTH;

  write_state : enum { W_IDLE, W_PORT, W_ERROR, W_QUEUED, W_ISSUED, W_DONE };
  read_state : enum { R_IDLE, R_QUEUED, R_FILLED, R_DONE };

  write_t : record
    state : write_state;
    addr : addr_t;
    mask : mask_t;
    read_dep : array [read_n] of boolean;
    write_dep : write_ref;
    b_sent : boolean;
  end;

  read_t : record
    state : read_state;
    addr : addr_t;
    id : id_t;
    write_dep : write_ref;
    expect : data_t;
  end;

var
  writes : array [write_n] of write_t;
  reads : array [read_n] of read_t;
  write_age : array [age_t] of write_n;
  image : array [addr_t] of data_t;
  memory : array [addr_t] of data_t;

-- Helpers

function write_port(w : write_n) : port_t;
begin
  return (w < WRITES_P0 ? 0 : 1);
end;

function read_port(r : read_n) : port_t;
begin
  return (r < READS_P0 ? 0 : 1);
end;

function covers(m : mask_t; h : half_t) : boolean;
begin
  return m = FULL | h = 0;
end;

function queued_writes() : write_count_t;
var n : write_count_t;
begin
  n := 0;
  for w : write_n do
    if writes[w].state = W_QUEUED then
      n := n + 1;
    end;
  end;
  return n;
end;

function queued_reads() : read_count_t;
var n : read_count_t;
begin
  n := 0;
  for r : read_n do
    if reads[r].state = R_QUEUED then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Oldest write of port p in state s
function first_write(p : port_t; s : write_state) : write_ref;
begin
  for w : write_n do
    if write_port(w) = p & writes[w].state = s then
      return w;
    end;
  end;
  return NO_WRITE;
end;

function next_read(p : port_t) : read_ref;
begin
  for r : read_n do
    if read_port(r) = p & reads[r].state = R_IDLE then
      return r;
    end;
  end;
  return NO_READ;
end;

-- Youngest queued write to a, or with full_only the youngest full-mask one
function youngest_write(a : addr_t; full_only : boolean) : write_ref;
var found : write_ref;
begin
  found := NO_WRITE;
  for s : age_t do
    if s < queued_writes() then
      if writes[write_age[s]].addr = a & (!full_only | writes[write_age[s]].mask = FULL) then
        found := write_age[s];
      end;
    end;
  end;
  return found;
end;

procedure check_read_data(r : read_n; d : data_t);
begin
  if d != reads[r].expect then
    error "read data differs from admission order";
  end;
  undefine reads[r].expect;
  undefine reads[r].write_dep;
  reads[r].state := R_FILLED;
end;

procedure retire_write(w : write_n);
begin
  if writes[w].b_sent & (writes[w].state = W_ISSUED | writes[w].state = W_ERROR) then
    undefine writes[w];
    writes[w].state := W_DONE;
  end;
end;

function quiescent() : boolean;
begin
  return (forall w : write_n do
            writes[w].state = W_IDLE | writes[w].state = W_DONE
          end)
       & (forall r : read_n do
            reads[r].state = R_IDLE | reads[r].state = R_DONE
          end);
end;

startstate
begin
  undefine writes;
  undefine reads;
  undefine write_age;
  for w : write_n do
    writes[w].state := W_IDLE;
  end;
  for r : read_n do
    reads[r].state := R_IDLE;
  end;
  for a : addr_t do
    for h : half_t do
      image[a][h] := 0;
      memory[a][h] := 0;
    end;
  end;
end;

-- Write port

ruleset p : port_t; a : addr_t; m : mask_t do
  rule "AW"
    first_write(p, W_IDLE) != NO_WRITE
  ==>
  var w : write_n;
  begin
    w := first_write(p, W_IDLE);
    writes[w].state := W_PORT;
    writes[w].addr := a;
    writes[w].mask := m;
    writes[w].b_sent := false;
  end;
end;

-- A decode error burst admits no granule.
ruleset p : port_t do
  rule "AW with decode error"
    first_write(p, W_IDLE) != NO_WRITE
  ==>
  var w : write_n;
  begin
    w := first_write(p, W_IDLE);
    writes[w].state := W_ERROR;
    writes[w].b_sent := false;
  end;
end;

-- Admission

ruleset p : port_t do
  rule "admit write"
    first_write(p, W_PORT) != NO_WRITE & queued_writes() < WRITE_DEPTH
  ==>
  var w : write_n;
  var a : addr_t;
  begin
    w := first_write(p, W_PORT);
    a := writes[w].addr;

    for h : half_t do
      if covers(writes[w].mask, h) then
        image[a][h] := w + 1;
      end;
    end;

    for r : read_n do
      writes[w].read_dep[r] := reads[r].state = R_QUEUED & reads[r].addr = a;
    end;
    writes[w].write_dep := youngest_write(a, false);

    write_age[queued_writes()] := w;
    writes[w].state := W_QUEUED;
  end;
end;

-- A read is admitted in the step that accepts its AR, because reads of a
-- port reach admission in AR order and nothing else is ordered against AR.
ruleset p : port_t; a : addr_t; i : id_t do
  rule "AR and admit read"
    next_read(p) != NO_READ & queued_reads() < READ_DEPTH
    & (i = 0 | next_read(p) != 0)
  ==>
  var r : read_n;
  var w : write_ref;
  var d : data_t;
  begin
    r := next_read(p);
    reads[r].addr := a;
    reads[r].id := i;
    reads[r].expect := image[a];

    w := youngest_write(a, false);
    if !YOUNGEST_DECIDES & youngest_write(a, true) != NO_WRITE then
      w := youngest_write(a, true);
    end;

    if w != NO_WRITE & writes[w].mask = FULL then
      for h : half_t do
        d[h] := w + 1;
      end;
      check_read_data(r, d);
    else
      reads[r].write_dep := w;
      reads[r].state := R_QUEUED;
    end;
  end;
end;

-- Scheduler

ruleset r : read_n do
  rule "issue RD"
    reads[r].state = R_QUEUED & reads[r].write_dep = NO_WRITE
  ==>
  begin
    check_read_data(r, memory[reads[r].addr]);

    for w : write_n do
      if writes[w].state = W_QUEUED then
        writes[w].read_dep[r] := false;
      end;
    end;
  end;
end;

ruleset w : write_n do
  rule "issue WR"
    writes[w].state = W_QUEUED & writes[w].write_dep = NO_WRITE
    & !(exists r : read_n do writes[w].read_dep[r] end)
  ==>
  var a : addr_t;
  var older : boolean;
  begin
    a := writes[w].addr;

    older := true;
    for s : age_t do
      if s < queued_writes() then
        if write_age[s] = w then
          older := false;
        elsif older & writes[write_age[s]].addr = a then
          error "WR passes an older write to the same address";
        end;
      end;
    end;

    for h : half_t do
      if covers(writes[w].mask, h) then
        memory[a][h] := w + 1;
      end;
    end;

    -- age list without w
    older := false;
    for s : age_t do
      if s < queued_writes() - 1 then
        if write_age[s] = w then
          older := true;
        end;
        if older then
          write_age[s] := write_age[s + 1];
        end;
      end;
    end;
    undefine write_age[queued_writes() - 1];

    writes[w].state := W_ISSUED;
    undefine writes[w].read_dep;
    undefine writes[w].write_dep;

    for v : write_n do
      if writes[v].state = W_QUEUED & writes[v].write_dep = w then
        writes[v].write_dep := NO_WRITE;
      end;
    end;
    for r : read_n do
      if reads[r].state = R_QUEUED & reads[r].write_dep = w then
        reads[r].write_dep := NO_WRITE;
      end;
    end;

    retire_write(w);
  end;
end;

-- Responses

-- B goes out once the burst is admitted, in AW order per port.
ruleset w : write_n do
  rule "B"
    !isundefined(writes[w].b_sent) & !writes[w].b_sent
    & (writes[w].state = W_QUEUED | writes[w].state = W_ISSUED | writes[w].state = W_ERROR)
    & forall v : write_n do
        write_port(v) != write_port(w) | v >= w | writes[v].state = W_DONE | writes[v].b_sent
      end
  ==>
  begin
    writes[w].b_sent := true;
    retire_write(w);
  end;
end;

-- R goes out per ID in AR order.
ruleset r : read_n do
  rule "R"
    reads[r].state = R_FILLED
    & forall q : read_n do
        read_port(q) != read_port(r) | q >= r
        | reads[q].state = R_DONE | reads[q].id != reads[r].id
      end
  ==>
  begin
    undefine reads[r].addr;
    reads[r].state := R_DONE;
  end;
end;

rule "quiescent"
  quiescent()
==>
begin
end;

-- Master checks

invariant "B only after admission and in AW order"
  forall w : write_n do
    writes[w].state = W_IDLE | writes[w].state = W_DONE | !writes[w].b_sent
    | (writes[w].state != W_PORT
       & forall v : write_n do
           write_port(v) != write_port(w) | v >= w
           | writes[v].state = W_DONE | writes[v].b_sent
         end)
  end;

invariant "R in AR order per ID"
  forall r : read_n do
    reads[r].state != R_DONE
    | forall q : read_n do
        read_port(q) != read_port(r) | q >= r
        | reads[q].state = R_DONE | reads[q].id != reads[r].id
      end
  end;

invariant "device memory follows admission order"
  forall a : addr_t do
    (exists w : write_n do writes[w].state = W_QUEUED & writes[w].addr = a end)
    | memory[a] = image[a]
  end;

invariant "dependencies point to queued requests"
  (forall r : read_n do
     reads[r].state != R_QUEUED | reads[r].write_dep = NO_WRITE
     | writes[reads[r].write_dep].state = W_QUEUED
   end)
  & (forall w : write_n do
       writes[w].state != W_QUEUED
       | ((writes[w].write_dep = NO_WRITE | writes[writes[w].write_dep].state = W_QUEUED)
          & forall r : read_n do !writes[w].read_dep[r] | reads[r].state = R_QUEUED end)
     end);

liveness "every request completes"
  quiescent();
