-- Budget sharing between sockets, protocol model

const
  SOCKETS : 2;
  FLOOR : 1;
  P_LOW : 2;
  P_HIGH : 3;
  DEMAND : 3;
  SEQ_COUNT : 4;
  UNANSWERED_LIMIT : 2;
  GRANT_DEPTH : 1;
  REPORT_DEPTH : 1;
  GRID : 256;
  GRID_TOP : 1280;
  PROGRESS : true;
  RESTARTS : true;
  P_FIRST : P_LOW;

  -- Deliberate protocol fault of a check run, 0 for none: 1 a retry keeps
  -- the sequence number, 2 the quiet time ignores the member's fall, 3 the
  -- start quiet time ignores it, and from 4 on every probe takes a new
  -- number as well: 4 alone, 5 an answer in OUT takes the report's hold, 6 a
  -- member keeps its last grant's number when it falls, 7 the first report
  -- after a reclaim can return a socket to CONTACT
  FAULT : 0;

type
  socket_t : 0..SOCKETS-1;
  value_t : 0..P_HIGH;
  seq_t : 0..SEQ_COUNT-1;
  grant_depth_t : 0..GRANT_DEPTH;
  grant_slot_t : 0..GRANT_DEPTH-1;
  report_depth_t : 0..REPORT_DEPTH;
  report_slot_t : 0..REPORT_DEPTH-1;
  unanswered_t : 0..UNANSWERED_LIMIT;
  wide_t : 0..100000;

  grant_t : record
    value : value_t;
    seq : seq_t;
  end;

  report_t : record
    hold : value_t;
    ack : boolean;
    seq : seq_t;
  end;

  grant_channel_t : record
    count : grant_depth_t;
    slot : array [grant_slot_t] of grant_t;
  end;

  report_channel_t : record
    count : report_depth_t;
    slot : array [report_slot_t] of report_t;
  end;

  member_t : record
    share : value_t;
    timer_running : boolean;
    applied : boolean;
    last_seq : seq_t;
  end;

  mode_t : enum { C_START, C_RUN };
  contact_t : enum { S_START, S_CONTACT, S_QUIET, S_OUT };
  sweep_t : enum { I_IDLE, I_LOW, I_HIGH };

  entry_t : record
    committed : value_t;
    pending : value_t;
    contact : contact_t;
    newest_value : value_t;
    unanswered : unanswered_t;
    granted : boolean;
    held : boolean;
    due : boolean;
    copy : contact_t;
    target : value_t;
    heard : boolean;
  end;

var
  member : array [socket_t] of member_t;
  to_member : array [socket_t] of grant_channel_t;
  to_coordinator : array [socket_t] of report_channel_t;
  mode : mode_t;
  p : value_t;
  p_held : value_t;
  table : array [socket_t] of entry_t;
  sweep : sweep_t;
  sweep_socket : socket_t;
  platform_p : value_t;
  settled : boolean;

-- Member hold and sums

function weight(s : socket_t) : wide_t;
begin
  if s = 0 then return 1; else return 2; end;
end;

function hold(s : socket_t) : value_t;
begin
  return member[s].share;
end;

function hold_sum() : wide_t;
var sum : wide_t;
begin
  sum := 0;
  for s : socket_t do sum := sum + hold(s); end;
  return sum;
end;

function committed_sum() : wide_t;
var sum : wide_t;
begin
  sum := 0;
  for s : socket_t do sum := sum + table[s].committed; end;
  return sum;
end;

-- Weighted max-min fill

function in_fill(s : socket_t; ideal : boolean) : boolean;
begin
  return ideal | table[s].contact = S_CONTACT;
end;

function want(s : socket_t; ideal : boolean) : wide_t;
begin
  return DEMAND - FLOOR;
end;

function part(s : socket_t; k : wide_t; capped : boolean; ideal : boolean) : wide_t;
var t : wide_t;
begin
  t := (k * weight(s)) / GRID;
  if capped & t > want(s, ideal) then t := want(s, ideal); end;
  return t;
end;

function part_sum(k : wide_t; capped : boolean; ideal : boolean) : wide_t;
var sum : wide_t;
begin
  sum := 0;
  for s : socket_t do
    if in_fill(s, ideal) then sum := sum + part(s, k, capped, ideal); end;
  end;
  return sum;
end;

function largest(limit : wide_t; capped : boolean; ideal : boolean) : wide_t;
var low : wide_t; high : wide_t; middle : wide_t;
begin
  low := 0;
  high := GRID_TOP;
  while low < high do
    middle := (low + high + 1) / 2;
    if part_sum(middle, capped, ideal) <= limit then low := middle; else high := middle - 1; end;
  end;
  return low;
end;

function fill_target(s : socket_t; ideal : boolean) : value_t;
var used : wide_t; excess : wide_t; wants : wide_t; k : wide_t; share : wide_t;
begin
  used := 0;
  wants := 0;
  for t : socket_t do
    if in_fill(t, ideal) then
      used := used + FLOOR;
      wants := wants + want(t, ideal);
    else
      used := used + table[t].committed;
    end;
  end;
  if p > used then excess := p - used; else excess := 0; end;

  if wants <= excess then
    k := largest(excess - wants, false, ideal);
    share := want(s, ideal) + part(s, k, false, ideal);
  else
    k := largest(excess, true, ideal);
    share := part(s, k, true, ideal);
  end;
  if FLOOR + share > P_HIGH then return P_HIGH; end;
  return FLOOR + share;
end;

-- Channels

procedure put_grant(s : socket_t; v : value_t; q : seq_t);
begin
  assert to_member[s].count < GRANT_DEPTH "grant channel overflow";
  to_member[s].slot[to_member[s].count].value := v;
  to_member[s].slot[to_member[s].count].seq := q;
  to_member[s].count := to_member[s].count + 1;
end;

procedure drop_grant(s : socket_t; i : grant_slot_t);
begin
  for j : grant_slot_t do
    if j >= i & j + 1 < to_member[s].count then
      to_member[s].slot[j] := to_member[s].slot[j + 1];
    end;
  end;
  to_member[s].count := to_member[s].count - 1;
  undefine to_member[s].slot[to_member[s].count];
end;

procedure drop_report(s : socket_t; i : report_slot_t);
begin
  for j : report_slot_t do
    if j >= i & j + 1 < to_coordinator[s].count then
      to_coordinator[s].slot[j] := to_coordinator[s].slot[j + 1];
    end;
  end;
  to_coordinator[s].count := to_coordinator[s].count - 1;
  undefine to_coordinator[s].slot[to_coordinator[s].count];
end;

function grant_room(s : socket_t) : boolean;
begin
  return to_member[s].count < GRANT_DEPTH;
end;

-- Coordinator table

procedure leave_contact(s : socket_t);
begin
  table[s].contact := S_QUIET;
  table[s].held := false;
end;

-- Sequence numbers are kept relative to the newest grant of their socket,
-- which is always 0, so that states that differ only in the count of grants
-- issued are one state
procedure renumber(s : socket_t; shift : seq_t);
begin
  if member[s].applied then
    member[s].last_seq := (member[s].last_seq + shift) % SEQ_COUNT;
  end;
  for i : grant_slot_t do
    if i < to_member[s].count then
      to_member[s].slot[i].seq := (to_member[s].slot[i].seq + shift) % SEQ_COUNT;
    end;
  end;
  for i : report_slot_t do
    if i < to_coordinator[s].count & to_coordinator[s].slot[i].ack then
      to_coordinator[s].slot[i].seq := (to_coordinator[s].slot[i].seq + shift) % SEQ_COUNT;
    end;
  end;
end;

procedure issue_numbered(s : socket_t; v : value_t; new_number : boolean);
begin
  if table[s].contact = S_QUIET | table[s].contact = S_START then
    error "grant issued in a quiet time";
  end;
  if v < FLOOR then error "grant below the floor"; end;
  if new_number then
    renumber(s, SEQ_COUNT - 1);
  end;
  table[s].granted := true;
  if v > table[s].pending then table[s].pending := v; end;
  table[s].newest_value := v;
  if table[s].unanswered < UNANSWERED_LIMIT then
    table[s].unanswered := table[s].unanswered + 1;
  end;

  -- The grant that reaches the limit is sent here, unlike the eighth of the
  -- RTL, because at 2 bits no retry would be sent otherwise
  put_grant(s, v, 0);
  if table[s].contact = S_CONTACT & table[s].unanswered = UNANSWERED_LIMIT then
    leave_contact(s);
  end;
end;

procedure issue(s : socket_t; v : value_t; retry : boolean);
begin
  issue_numbered(s, v, !(retry & FAULT = 1));
end;

-- Every probe of one OUT spell carries the number after the newest grant
-- before it, so that a report naming it was sent after a probe arrived
procedure probe(s : socket_t);
begin
  issue_numbered(s, FLOOR, FAULT >= 4);
end;

procedure raise_and_issue(s : socket_t);
var room : wide_t; step : wide_t;
begin
  if table[s].target < table[s].committed then error "raise with the target below C"; end;
  if p > committed_sum() then room := p - committed_sum(); else room := 0; end;
  step := table[s].target - table[s].committed;
  if step > room then step := room; end;
  table[s].committed := table[s].committed + step;
  issue(s, table[s].committed, false);
  table[s].held := table[s].committed < table[s].target;
end;

procedure tidy_entry(s : socket_t);
begin
  if !table[s].held & !table[s].due then undefine table[s].target; end;
  if !table[s].due then undefine table[s].copy; end;
  if table[s].unanswered = 0 | table[s].contact != S_CONTACT then
    undefine table[s].newest_value;
  end;
  if table[s].contact != S_OUT then undefine table[s].heard; end;
end;

procedure reset_table();
begin
  for s : socket_t do
    table[s].committed := FLOOR;
    table[s].pending := 0;
    table[s].contact := S_START;
    undefine table[s].newest_value;
    table[s].unanswered := 0;
    table[s].granted := false;
    table[s].held := false;
    table[s].due := false;
    undefine table[s].copy;
    undefine table[s].target;
    undefine table[s].heard;
  end;
  sweep := I_IDLE;
  undefine sweep_socket;
end;

procedure reclaim(s : socket_t);
begin
  if FAULT < 4 then renumber(s, SEQ_COUNT - 1); end;
  table[s].committed := FLOOR;
  table[s].pending := 0;
  table[s].unanswered := 0;
  table[s].contact := S_OUT;
  table[s].heard := false;
end;

-- The quiet time has passed once every grant sent to s has arrived or been
-- lost and the member's timer has run out, or it restarted. Its pass has
-- then applied the fall, which the model takes at once.
function quiet_over(s : socket_t; fault : boolean) : boolean;
begin
  if fault then return to_member[s].count = 0; end;
  return to_member[s].count = 0 & !member[s].timer_running;
end;

-- Held P and the platform's P in force

procedure bookkeep();
begin
  if committed_sum() <= p then p_held := p; end;
  if mode = C_RUN then platform_p := p_held; end;
end;

-- Member

procedure member_start(s : socket_t);
begin
  member[s].share := FLOOR;
  member[s].timer_running := false;
  member[s].applied := false;
  undefine member[s].last_seq;
end;

ruleset s : socket_t do

  rule "member takes grant"
    to_member[s].count > 0
  ==>
  var g : grant_t;
  begin
    g := to_member[s].slot[0];
    drop_grant(s, 0);
    if g.value < FLOOR then error "member takes a grant below its floor"; end;
    if !member[s].applied | g.seq != member[s].last_seq then
      member[s].share := g.value;
      member[s].last_seq := g.seq;
      member[s].applied := true;
    end;
    member[s].timer_running := true;
    bookkeep();
  end;

  -- Epoch reports can be due at any time, so a report, which also carries
  -- any answer that waits, can be sent at any time
  rule "member sends report"
    to_coordinator[s].count < REPORT_DEPTH
  ==>
  begin
    alias r : to_coordinator[s].slot[to_coordinator[s].count] do
      r.hold := hold(s);
      r.ack := member[s].applied;
      if member[s].applied then r.seq := member[s].last_seq; else undefine r.seq; end;
    end;
    to_coordinator[s].count := to_coordinator[s].count + 1;
    bookkeep();
  end;

  rule "member contact timeout"
    member[s].timer_running
  ==>
  begin
    member[s].share := FLOOR;
    member[s].timer_running := false;
    if FAULT != 6 then
      member[s].applied := false;
      undefine member[s].last_seq;
    end;
    bookkeep();
  end;

  -- A disable is a reset whose member stays silent and drops grants, which
  -- losses cover, so one rule stands for both
  rule "member reset or disable"
    !settled
  ==>
  begin
    member_start(s);
    bookkeep();
  end;

  ruleset i : grant_slot_t do
    rule "link loses grant"
      !settled & i < to_member[s].count
    ==>
    begin
      drop_grant(s, i);
      bookkeep();
    end;
  end;

  ruleset i : report_slot_t do
    rule "link loses report"
      !settled & i < to_coordinator[s].count
    ==>
    begin
      drop_report(s, i);
      bookkeep();
    end;
  end;

  -- Coordinator rules for socket s

  rule "coordinator takes report"
    to_coordinator[s].count > 0
  ==>
  var r : report_t;
  begin
    r := to_coordinator[s].slot[0];
    drop_report(s, 0);
    alias e : table[s] do
      if e.granted & r.ack & r.seq = 0 then
        switch e.contact
          case S_OUT:
            if FAULT = 5 & r.hold > e.committed then e.committed := r.hold; end;
            if e.heard | FAULT = 7 then e.contact := S_CONTACT; end;
          case S_START, S_CONTACT, S_QUIET:
            e.committed := FLOOR;
            if r.hold > e.committed then e.committed := r.hold; end;
          else error "report in an unknown contact state";
        end;
        e.pending := 0;
        e.unanswered := 0;
      else
        switch e.contact
          case S_OUT:
          case S_START, S_CONTACT, S_QUIET:
            e.committed := FLOOR;
            if r.hold > e.committed then e.committed := r.hold; end;
            if e.pending > e.committed then e.committed := e.pending; end;
          else error "report in an unknown contact state";
        end;
      end;
      if e.contact = S_OUT then e.heard := true; end;
      tidy_entry(s);
    end;
    bookkeep();
  end;

  rule "coordinator retry"
    mode = C_RUN & table[s].contact = S_CONTACT & table[s].unanswered > 0 & grant_room(s)
  ==>
  begin
    issue(s, table[s].newest_value, true);
    tidy_entry(s);
    bookkeep();
  end;

  rule "coordinator loss time"
    mode = C_RUN & table[s].contact = S_CONTACT & table[s].unanswered > 0
  ==>
  begin
    leave_contact(s);
    tidy_entry(s);
    bookkeep();
  end;

  rule "coordinator quiet time ends"
    mode = C_RUN & table[s].contact = S_QUIET & quiet_over(s, FAULT = 2)
  ==>
  begin
    reclaim(s);
    tidy_entry(s);
    bookkeep();
  end;

  rule "coordinator held issue"
    mode = C_RUN & table[s].contact = S_CONTACT & table[s].held & table[s].unanswered = 0
    & p > committed_sum() & grant_room(s)
  ==>
  begin
    raise_and_issue(s);
    tidy_entry(s);
    bookkeep();
  end;
end;

-- Coordinator epoch, issue sweeps, start, reset and P

-- An epoch that comes before the last issue has finished drops its rest
rule "coordinator epoch fill"
  mode = C_RUN
==>
var target : array [socket_t] of value_t;
begin
  for s : socket_t do
    if table[s].contact = S_CONTACT then
      target[s] := fill_target(s, false);
    else
      target[s] := FLOOR;
    end;
  end;
  for s : socket_t do
    table[s].target := target[s];
    table[s].held := false;
    table[s].due := table[s].contact = S_CONTACT | table[s].contact = S_OUT;
    table[s].copy := table[s].contact;
    tidy_entry(s);
  end;
  sweep := I_LOW;
  sweep_socket := 0;
  bookkeep();
end;

function low_sends(s : socket_t) : boolean;
begin
  alias e : table[s] do
    return e.due & e.contact = e.copy & (e.contact = S_OUT | e.target <= e.committed);
  end;
end;

-- The decrease and probe sweep is one rule, because each of its steps reads
-- and writes only its own socket's entry
rule "coordinator decrease and probe sweep"
  mode = C_RUN & sweep = I_LOW & forall s : socket_t do !low_sends(s) | grant_room(s) end
==>
begin
  for s : socket_t do
    alias e : table[s] do
      if low_sends(s) then
        e.due := false;
        if e.contact = S_OUT then probe(s); else issue(s, e.target, false); end;
      elsif e.due & e.contact != e.copy then
        e.due := false;
      end;
      tidy_entry(s);
    end;
  end;
  sweep := I_HIGH;
  sweep_socket := 0;
  bookkeep();
end;

function high_sends(s : socket_t) : boolean;
begin
  alias e : table[s] do
    return e.due & e.contact = S_CONTACT & e.copy = S_CONTACT;
  end;
end;

-- A socket whose target has come down to its C by its turn gets its target
rule "coordinator raise step"
  mode = C_RUN & sweep = I_HIGH & (!high_sends(sweep_socket) | grant_room(sweep_socket))
==>
begin
  alias s : sweep_socket do
  alias e : table[sweep_socket] do
    if high_sends(s) then
      e.due := false;
      if e.target > e.committed then
        raise_and_issue(s);
      else
        issue(s, e.target, false);
      end;
    end;
    e.due := false;
    tidy_entry(s);
  end;
  end;

  if sweep_socket < SOCKETS - 1 then
    sweep_socket := sweep_socket + 1;
  else
    sweep := I_IDLE;
    undefine sweep_socket;
  end;
  bookkeep();
end;

rule "coordinator start quiet time ends"
  mode = C_START & forall s : socket_t do quiet_over(s, FAULT = 3) end
==>
begin
  for s : socket_t do
    reclaim(s);
    tidy_entry(s);
  end;
  mode := C_RUN;
  bookkeep();
end;

-- A disable and enable is a restart with the reports of the disabled time
-- lost, and a reset is a restart after a write of P_LOW. The restarted
-- coordinator numbers from 0 again, so every socket's numbers move by the
-- count of grants issued before, which can be any
ruleset shift : 0..SEQ_COUNT * SEQ_COUNT - 1 do
  rule "coordinator reset or disable"
    RESTARTS & !settled
  ==>
  begin
    renumber(0, shift % SEQ_COUNT);
    renumber(1, shift / SEQ_COUNT);
    mode := C_START;
    reset_table();
    bookkeep();
  end;
end;

ruleset v : P_FIRST..P_HIGH do
  rule "software writes P"
    !settled & v != p
  ==>
  begin
    p := v;
    bookkeep();
  end;
end;

rule "faults stop"
  PROGRESS & !settled
==>
begin
  settled := true;
end;

startstate "every block out of reset, strap high"
begin
  for s : socket_t do
    member_start(s);
    to_member[s].count := 0;
    undefine to_member[s].slot;
    to_coordinator[s].count := 0;
    undefine to_coordinator[s].slot;
  end;
  mode := C_START;
  p := P_FIRST;
  p_held := P_FIRST;
  platform_p := P_FIRST;
  reset_table();
  settled := false;
end;

-- Properties

invariant "platform sum of H within the P in force"
  hold_sum() <= platform_p;

invariant "table sum within the held P"
  mode = C_RUN -> committed_sum() <= p_held;

invariant "C bounds H, the pending value and every grant in flight"
  mode = C_RUN ->
    forall s : socket_t do
      hold(s) <= table[s].committed & table[s].pending <= table[s].committed
      & forall i : grant_slot_t do
          i < to_member[s].count -> to_member[s].slot[i].value <= table[s].committed
        end
    end;

liveness "with no further fault every socket is in contact at its target"
  !PROGRESS | settled & mode = C_RUN & sweep = I_IDLE
  & forall s : socket_t do
      table[s].contact = S_CONTACT & member[s].timer_running
      & member[s].share = fill_target(s, true) & table[s].committed = member[s].share
    end;
