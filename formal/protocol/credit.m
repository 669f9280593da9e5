-- ============================================================================
-- credit.m
-- Credit, status and restart exchange between two cards
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and switches
-- ----------------------------------------------------------------------------
-- Counts are cells. run.sh edits the constant lines of this block to build
-- each configuration, so keep one constant a line.

const
  FLOWS            : 1;     -- flows each way, one egress port
  SENDERS          : 1;     -- cards that enqueue data (1 = card 0 only)
  MODULUS          : 16;    -- cumulative counter modulus
  HALF             : 8;
  STALE            : 2;     -- counter advance allowed under an entry in flight
  NORMALIZE        : 1;     -- rotate each flow's counters to zero at the source
  GRANT            : 2;     -- full grant
  FLOW_CAP         : 3;     -- outstanding credit per flow
  PACKET           : 3;     -- cells a packet can span
  QUEUE_MAX        : 2;     -- queued cells per VOQ
  ACTIVE_LIMIT     : 1;     -- active flows per port
  QUANTUM          : 2;     -- cells granted before an active flow gives way
  WINDOW           : 4;     -- resequencing window
  PORT_LIMIT       : 5;     -- port threshold
  GLOBAL_LIMIT     : 5;     -- global threshold
  BUFFER           : 6;     -- egress buffer, completion reserve included
  CONTROL_SLOTS    : 2;     -- control entries in flight each way
  DATA_SLOTS       : 2;     -- data cells in flight each way
  LIFETIME         : 2;     -- fabric cell lifetime in ticks
  RESETS           : 0;     -- card resets in one run
  RESET_MASK       : 3;     -- cards that may reset, bit per card
  STAGGER          : 0;     -- card 1 resets first, then card 0
  PRELOAD          : 0;     -- start after one cell of flow 0 was lost unnamed
  LOSE_CONTROL     : 1;
  DUPLICATE        : 1;
  LOSE_DATA        : 1;
  LATE_NAMING      : 0;     -- losses named late or never, expiry
  EXPIRY           : 3;     -- E in lifetimes, counted from the status arrival
  SOURCE_WAIT      : 0;     -- decided cells may wait a lifetime at the source
  ROUNDING         : 0;     -- a window may close up to a tick late
  SPLIT_CLASS      : 0;     -- last flow in a lower strict-priority class
  PAD_PAGES        : 2;     -- page end at least every PAD_PAGES cells
  STARVE_BOUND     : 6;     -- grants to others while a needy flow waits
  CHECK_STARVE     : 0;
  CHECK_LIVE       : 1;
  -- rules as fixed, 0 restores the first wording of each
  FIX_DROP_CONTROL : 1;     -- drop grants and status from a peer that is down
  FIX_HOLDOFF      : 1;     -- silence and ignored acks for 3 lifetimes after reset
  FIX_MARK_UP      : 1;     -- up only after both handshakes of a pair
  FIX_ROTATION     : 1;     -- padded page ends and giving way
  FIX_MARGIN       : 1;     -- restart timers one tick longer than their bound
  FIX_WINDOW       : 1;     -- each repeated request restarts the window
  FIX_ACTIVE       : 1;     -- activity and port gate count cells not yet arrived
  FIX_GIVE_WAY     : 1;     -- closing grants only while the open packet is uncovered
  FIX_REQUESTING   : 1;     -- requesting from reset, not from the end of silence
  FIX_SILENT       : 1;     -- silent period 3L + 2T rather than 3L + T
  FIX_CLEAR        : 1;     -- the clear at the end of quarantine zeroes the counts
  FIX_RENEW        : 1;     -- the pass that raises received takes a new mark
  FIX_YIELD_CLASS  : 1;     -- give way only to a flow of the own class
  FIX_POINTER      : 1;     -- a flow leaving after giving way moves the pointer
  FIX_PLACES       : 1;     -- the lower class keeps a place and is handed freed ones
  FIX_YIELD_UP     : 1;     -- give way also to a flow of a higher class
  FIX_YIELD_ROOM   : 1;     -- to a higher class only while it can take the place

-- Refresh sweeps only matter where an entry can be lost or dropped.
const
  REFRESH : LOSE_CONTROL = 1 | RESETS > 0;

-- Expiry runs on time: E in ticks, and the sweep passes each flow once a tick.
const
  E_TICKS    : EXPIRY * LIFETIME;
  QUIET_MAX  : 2 * EXPIRY * LIFETIME + 1;

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------

type
  card_t    : 0..1;
  flow_t    : 0..FLOWS-1;
  count_t   : 0..MODULUS-1;
  cont_t    : 0..PACKET-1;
  age_t     : 0..LIFETIME;
  timer_t   : 0..3*LIFETIME+3;
  class_t   : 0..1;
  kind_t    : enum { GRANT_ENTRY, STATUS_ENTRY, REQUEST, ACK };

  control_t : record
    valid    : boolean;
    kind     : kind_t;
    flow     : flow_t;
    granted  : count_t;
    close    : boolean;
    demand   : count_t;
    sent     : count_t;
    returned : count_t;
    age      : age_t;
  end;

  data_t    : record
    valid : boolean;
    flow  : flow_t;
    cont  : cont_t;      -- cells still owed by the packet open at its end
    start : boolean;     -- the packet open before it ends inside it
    wait  : boolean;     -- decided, still at the source
    age   : age_t;
  end;

  voq_t     : record
    recv     : count_t;
    close    : boolean;
    sent     : count_t;
    returned : count_t;
    demand   : count_t;
    cont     : cont_t;
    run      : 0..PAD_PAGES;
    pending  : boolean;  -- status owed
  end;

  egress_t  : record
    granted  : count_t;
    close    : boolean;
    used     : 0..QUANTUM;
    demand   : count_t;
    sent     : count_t;
    returned : count_t;
    received : count_t;  -- as held by the credit scheduler
    retired  : count_t;  -- as counted by reassembly
    unnamed  : 0..FLOW_CAP;
    need     : cont_t;   -- cells still to arrive for the open packet
    held     : 0..PACKET;
    discard  : boolean;
    dead     : boolean;  -- open packet whose next cell expired
    marked   : boolean;
    mark     : count_t;
    mark_age : 0..E_TICKS;
    swept    : boolean;  -- passed by the sweep in this tick
    yielded  : boolean;  -- gave way while active
    starve   : 0..STARVE_BOUND+1;  -- ghost
    passed   : 0..ACTIVE_LIMIT+1;  -- ghost, entries of the higher class
    quiet    : 0..QUIET_MAX;       -- ghost, ticks since the last status
  end;

  -- where absolute zero of a flow lies after rotation, by source card
  zero_t    : record
    sent     : count_t;
    returned : count_t;
  end;

  card_state_t : record
    voq        : array [flow_t] of voq_t;
    flow       : array [flow_t] of egress_t;
    pointer    : flow_t;
    handover   : 0..FLOWS;  -- ghost, flow that left after giving way
    hand_down  : boolean;   -- the next flow to enter is of the lower class
    up         : boolean;
    requesting : boolean;
    quarantine : boolean;
    timer      : timer_t;   -- quarantine
    holdoff    : timer_t;   -- silence after reset
    window     : timer_t;   -- repeated requests acknowledged only
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  card        : array [card_t] of card_state_t;
  zero        : array [card_t] of array [flow_t] of zero_t;
  control     : array [card_t] of array [0..CONTROL_SLOTS-1] of control_t;
  data        : array [card_t] of array [0..DATA_SLOTS-1] of data_t;
  resets_left : 0..RESETS;

-- ----------------------------------------------------------------------------
-- Serial arithmetic
-- ----------------------------------------------------------------------------

function diff(a: count_t; b: count_t): count_t;
begin
  return (a + MODULUS - b) % MODULUS;
end;

function add(a: count_t; b: count_t): count_t;
begin
  return (a + b) % MODULUS;
end;

function newer(a: count_t; b: count_t): boolean;
begin
  return diff(a, b) != 0 & diff(a, b) < HALF;
end;

function newest(a: count_t; b: count_t): count_t;
begin
  if newer(a, b) then return a; else return b; endif;
end;

-- ----------------------------------------------------------------------------
-- Derived values
-- ----------------------------------------------------------------------------

function peer(c: card_t): card_t;
begin
  return 1 - c;
end;

function queued(c: card_t; f: flow_t): count_t;
begin
  return diff(card[c].voq[f].demand, card[c].voq[f].sent);
end;

function balance(c: card_t; f: flow_t): count_t;
begin
  return diff(card[c].voq[f].recv,
              add(card[c].voq[f].sent, card[c].voq[f].returned));
end;

function outstanding(c: card_t; f: flow_t): count_t;
begin
  return diff(card[c].flow[f].granted,
              add(card[c].flow[f].sent, card[c].flow[f].returned));
end;

-- cells the flow needs beyond its outstanding credit
function want(c: card_t; f: flow_t): count_t;
var q: count_t;
    o: count_t;
begin
  q := diff(card[c].flow[f].demand, card[c].flow[f].sent);
  o := outstanding(c, f);
  if q > o & o < HALF then return q - o; endif;
  return 0;
end;

function needy(c: card_t; f: flow_t): boolean;
begin
  return want(c, f) > 0;
end;

-- credit that still covers cells of the flow, from the egress view
function coverage(c: card_t; f: flow_t): count_t;
begin
  return diff(card[c].flow[f].granted,
              add(card[c].flow[f].returned, card[c].flow[f].received));
end;

-- credit that can still bring cells to the port
function held_credit(c: card_t; f: flow_t): count_t;
begin
  if FIX_ACTIVE = 1 then return coverage(c, f); endif;
  return outstanding(c, f);
end;

function open_packet(c: card_t; f: flow_t): boolean;
begin
  return card[c].flow[f].need > 0 & !card[c].flow[f].dead;
end;

function active(c: card_t; f: flow_t): boolean;
begin
  return open_packet(c, f) | held_credit(c, f) > 0;
end;

function active_count(c: card_t): 0..FLOWS;
var n: 0..FLOWS;
begin
  n := 0;
  for f: flow_t do
    if active(c, f) then n := n + 1; endif;
  end;
  return n;
end;

-- the open packet has cells that no credit covers yet
function uncovered(c: card_t; f: flow_t): boolean;
var covered: count_t;
begin
  covered := coverage(c, f);
  return open_packet(c, f) & covered < HALF & card[c].flow[f].need > covered;
end;

function pages(c: card_t): 0..BUFFER*2;
var n: 0..BUFFER*2;
begin
  n := 0;
  for f: flow_t do
    n := n + card[c].flow[f].held;
  end;
  return n;
end;

function open_pages(c: card_t): 0..BUFFER*2;
var n: 0..BUFFER*2;
begin
  n := 0;
  for f: flow_t do
    if open_packet(c, f) then n := n + card[c].flow[f].held; endif;
  end;
  return n;
end;

function port_credit(c: card_t): 0..MODULUS*FLOWS;
var n: 0..MODULUS*FLOWS;
begin
  n := 0;
  for f: flow_t do
    n := n + held_credit(c, f);
  end;
  return n;
end;

-- Cells that may still arrive from the peer. The retired count of the source
-- is the sum of the flows' received counts.
function reservation(c: card_t): count_t;
var r: count_t;
begin
  r := 0;
  for f: flow_t do
    r := add(r, coverage(c, f));
  end;
  return r;
end;

function in_flight(c: card_t): 0..DATA_SLOTS;
var n: 0..DATA_SLOTS;
begin
  n := 0;
  for i: 0..DATA_SLOTS-1 do
    if data[c][i].valid then n := n + 1; endif;
  end;
  return n;
end;

function flow_in_flight(c: card_t; f: flow_t): 0..DATA_SLOTS;
var n: 0..DATA_SLOTS;
begin
  n := 0;
  for i: 0..DATA_SLOTS-1 do
    if data[c][i].valid & data[c][i].flow = f then n := n + 1; endif;
  end;
  return n;
end;

function shut_out(c: card_t; f: flow_t): boolean;
begin
  return needy(c, f) & !active(c, f) & active_count(c) >= ACTIVE_LIMIT;
end;

function class_of(f: flow_t): class_t;
begin
  if SPLIT_CLASS = 1 & f = FLOWS-1 then return 1; endif;
  return 0;
end;

-- The higher class has a place to take when the lower class frees one: it
-- holds fewer than ACTIVE_LIMIT - 1 places (none at a limit of 1) and no
-- place was handed down.
function higher_room(c: card_t): boolean;
var n: 0..FLOWS;
begin
  if FIX_PLACES = 0 then return true; endif;
  if card[c].hand_down then return false; endif;
  n := 0;
  for h: flow_t do
    if class_of(h) = 0 & active(c, h) then n := n + 1; endif;
  end;
  if ACTIVE_LIMIT = 1 then return n = 0; endif;
  return n < ACTIVE_LIMIT - 1;
end;

-- a shut-out flow that can take a place freed in class k
function port_waits(c: card_t; k: class_t): boolean;
begin
  return exists h: flow_t do
           shut_out(c, h) &
           (FIX_YIELD_CLASS = 0 | class_of(h) = k |
            (FIX_YIELD_UP = 1 & class_of(h) < k &
             (FIX_YIELD_ROOM = 0 | higher_room(c))))
         end;
end;

function giving_way(c: card_t; f: flow_t): boolean;
begin
  return FIX_ROTATION = 1 & active(c, f) &
         card[c].flow[f].used >= QUANTUM & port_waits(c, class_of(f));
end;

-- a flow of the lower class needs credit and is not active
function lower_waits(c: card_t): boolean;
begin
  return exists h: flow_t do
           class_of(h) = 1 & needy(c, h) & !active(c, h)
         end;
end;

-- The higher class leaves the lower one a place while it waits, except at
-- a limit of 1, and takes no place that a flow of it handed down.
function higher_held_back(c: card_t): boolean;
var n: 0..FLOWS;
begin
  if FIX_PLACES = 0 then return false; endif;
  if card[c].hand_down then return true; endif;
  n := 0;
  for h: flow_t do
    if class_of(h) = 0 & active(c, h) then n := n + 1; endif;
  end;
  return lower_waits(c) & ACTIVE_LIMIT > 1 & n >= ACTIVE_LIMIT - 1;
end;

function grant_size(c: card_t; f: flow_t): 0..GRANT;
var g: count_t;
    o: count_t;
begin
  o := outstanding(c, f);
  if o >= FLOW_CAP then return 0; endif;
  g := want(c, f);
  if g > FLOW_CAP - o then g := FLOW_CAP - o; endif;
  if g > GRANT then g := GRANT; endif;
  return g;
end;

-- window, port and global gates
function gates(c: card_t; f: flow_t; g: 0..GRANT): boolean;
begin
  if reservation(c) + g > WINDOW then return false; endif;
  if pages(c) + port_credit(c) + g > PORT_LIMIT then return false; endif;
  if open_packet(c, f) & coverage(c, f) < HALF &
     card[c].flow[f].need <= coverage(c, f) + g then
    return pages(c) + reservation(c) + g <= BUFFER;
  endif;
  return pages(c) + reservation(c) + g <= GLOBAL_LIMIT;
end;

function eligible(c: card_t; f: flow_t; full: boolean): boolean;
var g: 0..GRANT;
begin
  g := grant_size(c, f);
  if g = 0 then return false; endif;
  if full & !active(c, f) then return false; endif;
  if class_of(f) = 0 & !active(c, f) & higher_held_back(c) then return false; endif;
  if FIX_GIVE_WAY = 1 & giving_way(c, f) & !uncovered(c, f) then
    return false;
  endif;
  return gates(c, f, g);
end;

-- Strict priority between the two classes, round robin from the pointer in
-- class 0. The pointer advances only on a grant. Class 1 holds at most one
-- flow, so it needs no pointer.
function pick(c: card_t): 0..FLOWS;
var f: flow_t;
    full: boolean;
begin
  full := active_count(c) >= ACTIVE_LIMIT;
  for k: class_t do
    for i: 0..FLOWS-1 do
      f := (card[c].pointer + i) % FLOWS;
      if class_of(f) = k & eligible(c, f, full) then return f; endif;
    end;
  end;
  return FLOWS;
end;


-- ----------------------------------------------------------------------------
-- Channels
-- ----------------------------------------------------------------------------

function control_free(c: card_t): 0..CONTROL_SLOTS;
begin
  for i: 0..CONTROL_SLOTS-1 do
    if !control[c][i].valid then return i; endif;
  end;
  return CONTROL_SLOTS;
end;

procedure clear_control(c: card_t; i: 0..CONTROL_SLOTS-1);
begin
  undefine control[c][i];
  control[c][i].valid := false;
end;

procedure send_control(c: card_t; kind: kind_t; f: flow_t);
var i: 0..CONTROL_SLOTS;
begin
  i := control_free(c);
  if i = CONTROL_SLOTS then return; endif;
  undefine control[c][i];
  control[c][i].valid := true;
  control[c][i].kind := kind;
  control[c][i].age := 0;
  if kind = GRANT_ENTRY then
    control[c][i].flow := f;
    control[c][i].granted := card[c].flow[f].granted;
    control[c][i].close := card[c].flow[f].close;
  elsif kind = STATUS_ENTRY then
    control[c][i].flow := f;
    control[c][i].demand := card[c].voq[f].demand;
    control[c][i].sent := card[c].voq[f].sent;
    control[c][i].returned := card[c].voq[f].returned;
  endif;
end;

-- A counter may not run more than STALE ahead of an entry still in flight.
-- This is the fabric lifetime expressed in counter steps.
function stale_grant(c: card_t; f: flow_t; value: count_t): boolean;
begin
  return exists i: 0..CONTROL_SLOTS-1 do
           control[c][i].valid & control[c][i].kind = GRANT_ENTRY &
           control[c][i].flow = f &
           diff(value, control[c][i].granted) > STALE
         end;
end;

function stale_status(c: card_t; f: flow_t; demand: count_t; sent: count_t;
                      returned: count_t): boolean;
begin
  return exists i: 0..CONTROL_SLOTS-1 do
           control[c][i].valid & control[c][i].kind = STATUS_ENTRY &
           control[c][i].flow = f &
           (diff(demand, control[c][i].demand) > STALE |
            diff(sent, control[c][i].sent) > STALE |
            diff(returned, control[c][i].returned) > STALE)
         end;
end;

procedure drop_data_head(c: card_t);
begin
  for i: 0..DATA_SLOTS-1 do
    if i < DATA_SLOTS-1 then data[c][i] := data[c][i+1]; endif;
  end;
  undefine data[c][DATA_SLOTS-1];
  data[c][DATA_SLOTS-1].valid := false;
end;

function data_free(c: card_t): 0..DATA_SLOTS;
begin
  for i: 0..DATA_SLOTS-1 do
    if !data[c][i].valid then return i; endif;
  end;
  return DATA_SLOTS;
end;

function aged_out(): boolean;
begin
  return (exists c: card_t do exists i: 0..CONTROL_SLOTS-1 do
            control[c][i].valid & control[c][i].age = LIFETIME end end) |
         (exists c: card_t do exists i: 0..DATA_SLOTS-1 do
            data[c][i].valid & data[c][i].age = LIFETIME end end);
end;

-- ----------------------------------------------------------------------------
-- State clearing
-- ----------------------------------------------------------------------------

-- counts is false for the first wording of the clear at the end of a
-- quarantine, which left the cumulative counts of the flow as they were
procedure clear_egress(c: card_t; counts: boolean);
var z: zero_t;
begin
  for f: flow_t do
    z := zero[peer(c)][f];
    if counts then
      card[c].flow[f].granted := add(z.sent, z.returned);
      card[c].flow[f].demand := z.sent;
      card[c].flow[f].sent := z.sent;
      card[c].flow[f].returned := z.returned;
      card[c].flow[f].received := z.sent;
    endif;
    card[c].flow[f].close := false;
    card[c].flow[f].used := 0;
    card[c].flow[f].retired := z.sent;
    card[c].flow[f].unnamed := 0;
    card[c].flow[f].need := 0;
    card[c].flow[f].held := 0;
    card[c].flow[f].discard := true;
    card[c].flow[f].dead := false;
    card[c].flow[f].marked := false;
    undefine card[c].flow[f].mark;
    card[c].flow[f].mark_age := 0;
    card[c].flow[f].yielded := false;
    card[c].flow[f].starve := 0;
    card[c].flow[f].passed := 0;
    card[c].flow[f].quiet := 0;
  end;
  card[c].pointer := 0;
  card[c].handover := FLOWS;
  card[c].hand_down := false;
end;

-- the queued cells stay, only the credit state restarts
procedure clear_voq_credit(c: card_t);
var z: zero_t;
begin
  for f: flow_t do
    z := zero[c][f];
    card[c].voq[f].demand := add(z.sent, queued(c, f));
    card[c].voq[f].recv := add(z.sent, z.returned);
    card[c].voq[f].close := false;
    card[c].voq[f].sent := z.sent;
    card[c].voq[f].returned := z.returned;
    card[c].voq[f].pending := true;
  end;
end;

-- ----------------------------------------------------------------------------
-- Counter rotation
-- ----------------------------------------------------------------------------
-- Every rule and property reads the counters of a flow through differences
-- that stay fixed when the sent family (sent, demand, received, retired)
-- moves by s, the returned family by r and the credit family (recv, granted)
-- by s + r. Moving them so the source's sent and returned are zero, at both
-- cards and in the entries in flight, gives an equivalent state. A clear
-- writes the rotated zero, which is chosen freely at the first reset and
-- forgotten once no further clear can happen.

procedure rotate(c: card_t; f: flow_t);
var s: count_t;
    r: count_t;
    g: count_t;
    d: card_t;
begin
  s := card[c].voq[f].sent;
  r := card[c].voq[f].returned;
  if s = 0 & r = 0 then return; endif;
  g := add(s, r);
  d := peer(c);
  card[c].voq[f].recv := diff(card[c].voq[f].recv, g);
  card[c].voq[f].sent := 0;
  card[c].voq[f].returned := 0;
  card[c].voq[f].demand := diff(card[c].voq[f].demand, s);
  card[d].flow[f].granted := diff(card[d].flow[f].granted, g);
  card[d].flow[f].demand := diff(card[d].flow[f].demand, s);
  card[d].flow[f].sent := diff(card[d].flow[f].sent, s);
  card[d].flow[f].returned := diff(card[d].flow[f].returned, r);
  card[d].flow[f].received := diff(card[d].flow[f].received, s);
  card[d].flow[f].retired := diff(card[d].flow[f].retired, s);
  if card[d].flow[f].marked then
    card[d].flow[f].mark := diff(card[d].flow[f].mark, s);
  endif;
  if !isundefined(zero[c][f].sent) then
    zero[c][f].sent := diff(zero[c][f].sent, s);
    zero[c][f].returned := diff(zero[c][f].returned, r);
  endif;
  for i: 0..CONTROL_SLOTS-1 do
    if control[c][i].valid & control[c][i].kind = STATUS_ENTRY &
       control[c][i].flow = f then
      control[c][i].demand := diff(control[c][i].demand, s);
      control[c][i].sent := diff(control[c][i].sent, s);
      control[c][i].returned := diff(control[c][i].returned, r);
    endif;
    if control[d][i].valid & control[d][i].kind = GRANT_ENTRY &
       control[d][i].flow = f then
      control[d][i].granted := diff(control[d][i].granted, g);
    endif;
  end;
end;

-- Fields that no rule reads in the present state are set to one value, so
-- states that differ only there are one state.
procedure tidy();
var left: 0..FLOWS;
begin
  for c: card_t do
    -- a flow of the higher class that leaves a full port while a flow of
    -- the lower class waits hands its place down
    left := 0;
    for f: flow_t do
      if !active(c, f) & card[c].flow[f].used > 0 then left := left + 1; endif;
      if !needy(c, f) | active(c, f) then card[c].flow[f].passed := 0; endif;
    end;
    if FIX_PLACES = 1 & lower_waits(c) & active_count(c) + left >= ACTIVE_LIMIT &
       exists f: flow_t do
         class_of(f) = 0 & !active(c, f) & card[c].flow[f].used > 0
       end then
      card[c].hand_down := true;
    endif;
    if !lower_waits(c) then card[c].hand_down := false; endif;
    for f: flow_t do
      if active(c, f) & giving_way(c, f) then
        card[c].flow[f].yielded := true;
      elsif !active(c, f) & card[c].flow[f].yielded then
        card[c].flow[f].yielded := false;
        card[c].handover := f;
        if FIX_POINTER = 1 & class_of(f) = 0 then
          card[c].pointer := (f + 1) % FLOWS;
        endif;
      endif;
    end;
    for f: flow_t do
      if balance(c, f) = 0 then card[c].voq[f].close := false; endif;
      if outstanding(c, f) = 0 then card[c].flow[f].close := false; endif;
      if !active(c, f) then card[c].flow[f].used := 0; endif;
      if card[c].flow[f].need = 0 then card[c].flow[f].dead := false; endif;
      if !newer(card[c].flow[f].sent, card[c].flow[f].received) then
      card[c].flow[f].quiet := 0;
      endif;
      if !card[c].flow[f].marked then
        undefine card[c].flow[f].mark;
        card[c].flow[f].mark_age := 0;
      endif;
      if LATE_NAMING = 0 |
         (!card[c].flow[f].marked &
          !newer(card[c].flow[f].sent, card[c].flow[f].received)) then
        card[c].flow[f].swept := false;
      endif;
    end;
    if !exists h: flow_t do needy(c, h) & !active(c, h) end then
      card[c].handover := FLOWS;
    endif;
  end;
end;

procedure normalize();
begin
  if NORMALIZE = 1 then
    for c: card_t do
      for f: flow_t do
        rotate(c, f);
      end;
    end;
  endif;
  tidy();
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

startstate "running"
begin
  for c: card_t do
    for f: flow_t do
      card[c].voq[f].recv := 0;
      card[c].voq[f].close := false;
      card[c].voq[f].sent := 0;
      card[c].voq[f].returned := 0;
      card[c].voq[f].demand := 0;
      card[c].voq[f].cont := 0;
      card[c].voq[f].run := 0;
      card[c].voq[f].pending := false;
    end;
    for f: flow_t do
      card[c].flow[f].granted := 0;
      card[c].flow[f].close := false;
      card[c].flow[f].used := 0;
      card[c].flow[f].demand := 0;
      card[c].flow[f].sent := 0;
      card[c].flow[f].returned := 0;
      card[c].flow[f].received := 0;
      card[c].flow[f].retired := 0;
      card[c].flow[f].unnamed := 0;
      card[c].flow[f].need := 0;
      card[c].flow[f].held := 0;
      card[c].flow[f].discard := false;
      card[c].flow[f].dead := false;
      card[c].flow[f].marked := false;
      undefine card[c].flow[f].mark;
      card[c].flow[f].mark_age := 0;
      card[c].flow[f].swept := false;
      card[c].flow[f].yielded := false;
      card[c].flow[f].starve := 0;
      card[c].flow[f].passed := 0;
      card[c].flow[f].quiet := 0;
    end;
    card[c].pointer := 0;
    card[c].handover := FLOWS;
    card[c].hand_down := false;
    card[c].up := true;
    card[c].requesting := false;
    card[c].quarantine := false;
    card[c].timer := 0;
    card[c].holdoff := 0;
    card[c].window := 0;
    for i: 0..CONTROL_SLOTS-1 do
      clear_control(c, i);
    end;
    for i: 0..DATA_SLOTS-1 do
      undefine data[c][i];
      data[c][i].valid := false;
    end;
  end;
  resets_left := RESETS;
  undefine zero;

  -- A's flow 0 was granted 2 cells and sent one, which was lost unnamed,
  -- and its status has reached B. One cell is still queued.
  if PRELOAD = 1 then
    card[0].voq[0].demand := 2;
    card[0].voq[0].recv := 2;
    card[0].voq[0].sent := 1;
    card[1].flow[0].granted := 2;
    card[1].flow[0].demand := 2;
    card[1].flow[0].sent := 1;
    card[1].flow[0].unnamed := 1;
    normalize();
  endif;
  if NORMALIZE = 0 then
    for x: card_t do
      for f: flow_t do
        zero[x][f].sent := 0;
        zero[x][f].returned := 0;
      end;
    end;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Ingress
-- ----------------------------------------------------------------------------

-- credit a closing VOQ hands back after sending a cell that ends with k owed
function hand_back(c: card_t; f: flow_t; k: cont_t): count_t;
begin
  if card[c].voq[f].close & k = 0 then return balance(c, f) - 1; endif;
  return 0;
end;

ruleset c: card_t; f: flow_t do

  rule "enqueue"
    c < SENDERS & queued(c, f) < QUEUE_MAX &
    !stale_status(c, f, add(card[c].voq[f].demand, 1), card[c].voq[f].sent,
                  card[c].voq[f].returned)
  ==>
  begin
    if queued(c, f) = 0 then card[c].voq[f].pending := true; endif;
    card[c].voq[f].demand := add(card[c].voq[f].demand, 1);
  end;

  rule "return credit"
    card[c].up & queued(c, f) = 0 & balance(c, f) > 0 &
    !stale_status(c, f, card[c].voq[f].demand, card[c].voq[f].sent,
                  add(card[c].voq[f].returned, balance(c, f)))
  ==>
  begin
    card[c].voq[f].returned := add(card[c].voq[f].returned, balance(c, f));
    card[c].voq[f].pending := true;
    normalize();
  end;

  rule "send status"
    card[c].up & control_free(c) < CONTROL_SLOTS &
    (card[c].voq[f].pending | (REFRESH & queued(c, f) > 0))
  ==>
  begin
    send_control(c, STATUS_ENTRY, f);
    card[c].voq[f].pending := false;
  end;

end;

-- k is the cont of the cell sent: cells still owed by its last packet, 0 when
-- the page ends a packet
ruleset c: card_t; f: flow_t; k: cont_t do

  rule "send data"
    card[c].up & balance(c, f) > 0 & balance(c, f) < HALF & queued(c, f) > 0 &
    data_free(c) < DATA_SLOTS &
    (card[c].voq[f].cont >= 2 -> k = card[c].voq[f].cont - 1) &
    k < queued(c, f) &
    (FIX_ROTATION = 1 & card[c].voq[f].run >= PAD_PAGES - 1 &
     card[c].voq[f].cont <= 1 -> k = 0) &
    !stale_status(c, f, card[c].voq[f].demand, add(card[c].voq[f].sent, 1),
                  add(card[c].voq[f].returned, hand_back(c, f, k)))
  ==>
  var i: 0..DATA_SLOTS;
      back: count_t;
  begin
    back := hand_back(c, f, k);
    i := data_free(c);
    undefine data[c][i];
    data[c][i].valid := true;
    data[c][i].flow := f;
    data[c][i].cont := k;
    data[c][i].start := card[c].voq[f].cont <= 1;
    data[c][i].wait := SOURCE_WAIT = 1;
    data[c][i].age := 0;
    card[c].voq[f].sent := add(card[c].voq[f].sent, 1);
    card[c].voq[f].returned := add(card[c].voq[f].returned, back);
    card[c].voq[f].cont := k;
    if k = 0 then
      card[c].voq[f].run := 0;
    elsif card[c].voq[f].run < PAD_PAGES then
      card[c].voq[f].run := card[c].voq[f].run + 1;
    endif;
    if queued(c, f) = 0 | balance(c, f) = 0 | back > 0 then
      card[c].voq[f].pending := true;
    endif;
    normalize();
  end;

end;

-- ----------------------------------------------------------------------------
-- Egress credit scheduler
-- ----------------------------------------------------------------------------

ruleset c: card_t; f: flow_t do

  rule "grant"
    card[c].up & control_free(c) < CONTROL_SLOTS & pick(c) = f &
    !stale_grant(c, f, add(card[c].flow[f].granted, grant_size(c, f)))
  ==>
  var g: 0..GRANT;
  begin
    g := grant_size(c, f);

    -- grants to others of its class or below while a needy flow could have
    -- been served
    for h: flow_t do
      if h = f then
        card[c].flow[h].starve := 0;
      elsif CHECK_STARVE = 1 & needy(c, h) & !active(c, h) &
            class_of(f) >= class_of(h) &
            gates(c, h, grant_size(c, h)) &
            card[c].flow[h].starve <= STARVE_BOUND then
        card[c].flow[h].starve := card[c].flow[h].starve + 1;
      endif;
    end;

    -- entries of the higher class while a flow of the lower one waits
    if CHECK_STARVE = 1 & !active(c, f) & class_of(f) = 0 then
      for h: flow_t do
        if class_of(h) = 1 & needy(c, h) & !active(c, h) &
           gates(c, h, grant_size(c, h)) &
           card[c].flow[h].passed <= ACTIVE_LIMIT then
          card[c].flow[h].passed := card[c].flow[h].passed + 1;
        endif;
      end;
    endif;
    if !active(c, f) & class_of(f) = 1 then card[c].hand_down := false; endif;

    -- the place freed by a flow that gave way
    if !active(c, f) & card[c].handover < FLOWS then
      assert (card[c].handover != f) "a flow that gave way takes its place back";
      card[c].handover := FLOWS;
    endif;

    card[c].flow[f].close := giving_way(c, f);
    if active(c, f) then
      if card[c].flow[f].used + g >= QUANTUM then
        card[c].flow[f].used := QUANTUM;
      else
        card[c].flow[f].used := card[c].flow[f].used + g;
      endif;
    elsif g >= QUANTUM then
      card[c].flow[f].used := QUANTUM;
    else
      card[c].flow[f].used := g;
    endif;
    card[c].flow[f].granted := add(card[c].flow[f].granted, g);
    if class_of(f) = 0 then
      card[c].pointer := (f + 1) % FLOWS;
    endif;
    send_control(c, GRANT_ENTRY, f);
    normalize();
  end;

end;

ruleset c: card_t; f: flow_t do

  rule "refresh grant"
    REFRESH & card[c].up & outstanding(c, f) > 0 & control_free(c) < CONTROL_SLOTS
  ==>
  begin
    send_control(c, GRANT_ENTRY, f);
  end;

end;

-- ----------------------------------------------------------------------------
-- Control delivery
-- ----------------------------------------------------------------------------

function accepts_control(d: card_t): boolean;
begin
  return card[d].up | FIX_DROP_CONTROL = 0;
end;

ruleset c: card_t; i: 0..CONTROL_SLOTS-1 do

  rule "deliver control"
    control[c][i].valid
  ==>
  var d: card_t;
      m: control_t;
      f: flow_t;
  begin
    d := peer(c);
    m := control[c][i];
    clear_control(c, i);
    switch m.kind

    case GRANT_ENTRY:
      if accepts_control(d) then
        f := m.flow;
        if newer(m.granted, card[d].voq[f].recv) then
          card[d].voq[f].recv := m.granted;
          card[d].voq[f].close := m.close;
        endif;
        card[d].voq[f].pending := true;
        assert (balance(d, f) <= FLOW_CAP) "grant leaves a balance over the flow cap";
      endif;

    case STATUS_ENTRY:
      if accepts_control(d) then
        f := m.flow;
        card[d].flow[f].demand := newest(m.demand, card[d].flow[f].demand);
        card[d].flow[f].sent := newest(m.sent, card[d].flow[f].sent);
        card[d].flow[f].returned := newest(m.returned, card[d].flow[f].returned);
        card[d].flow[f].quiet := 0;
        assert (outstanding(d, f) <= FLOW_CAP) "status reports more than was granted";
        assert (diff(card[d].flow[f].demand, card[d].flow[f].sent) <= QUEUE_MAX)
               "status reports demand behind sent";
        if !needy(d, f) then card[d].flow[f].starve := 0; endif;
      endif;

    case REQUEST:
      if card[d].quarantine then
        -- repeat while draining
      elsif card[d].window > 0 then
        send_control(d, ACK, 0);
        if FIX_WINDOW = 1 then
          card[d].window := 2 * LIFETIME + FIX_MARGIN + ROUNDING;
        endif;
      else
        card[d].up := false;
        card[d].quarantine := true;
        card[d].timer := LIFETIME + FIX_MARGIN;
      endif;

    case ACK:
      if FIX_MARK_UP = 1 & !card[d].requesting then
        -- late acknowledgement of a finished handshake
      elsif FIX_HOLDOFF = 1 & card[d].holdoff > 0 then
        -- acknowledgement meant for the previous life
      else
        card[d].requesting := false;
        if !card[d].quarantine then
          card[d].up := true;
        endif;
      endif;

    endswitch;
    normalize();
  end;

  rule "lose control"
    LOSE_CONTROL = 1 & control[c][i].valid
  ==>
  begin
    clear_control(c, i);
  end;

  rule "duplicate control"
    DUPLICATE = 1 & control[c][i].valid & control_free(c) < CONTROL_SLOTS
  ==>
  var j: 0..CONTROL_SLOTS;
  begin
    j := control_free(c);
    control[c][j] := control[c][i];
  end;

end;

-- ----------------------------------------------------------------------------
-- Data delivery
-- ----------------------------------------------------------------------------
-- The resequencer restores the order of each source, so the cells of one
-- direction are delivered or lost from the head only. A loss reaches
-- reassembly at once, or with LATE_NAMING when a later cell of the source
-- names it, which may never happen.

procedure report(d: card_t; f: flow_t);
begin
  card[d].flow[f].received := newest(card[d].flow[f].retired,
                                     card[d].flow[f].received);
  card[d].flow[f].dead := false;
end;

procedure name_loss(d: card_t; f: flow_t);
begin
  card[d].flow[f].retired := add(card[d].flow[f].retired,
                                 card[d].flow[f].unnamed);
  card[d].flow[f].unnamed := 0;
  card[d].flow[f].need := 0;
  card[d].flow[f].held := 0;
  card[d].flow[f].discard := true;
  report(d, f);
end;

ruleset c: card_t do

  rule "deliver data"
    data[c][0].valid & !data[c][0].wait
  ==>
  var d: card_t;
      m: data_t;
      f: flow_t;
  begin
    d := peer(c);
    m := data[c][0];
    drop_data_head(c);
    if card[d].up then
      f := m.flow;
      if card[d].flow[f].unnamed > 0 then
        name_loss(d, f);
      endif;
      assert (coverage(d, f) >= 1 & coverage(d, f) < HALF)
             "data cell beyond the credit granted";
      card[d].flow[f].retired := add(card[d].flow[f].retired, 1);
      report(d, f);
      if card[d].flow[f].discard then
        if m.start then
          card[d].flow[f].discard := false;
          card[d].flow[f].need := m.cont;
          card[d].flow[f].held := (m.cont > 0 ? 1 : 0);
        endif;
      elsif card[d].flow[f].need >= 2 then
        assert (m.cont = card[d].flow[f].need - 1) "reassembly out of step";
        card[d].flow[f].need := m.cont;
        card[d].flow[f].held := card[d].flow[f].held + 1;
      else
        card[d].flow[f].need := m.cont;
        card[d].flow[f].held := (m.cont > 0 ? 1 : 0);
      endif;
    endif;
    normalize();
  end;

  rule "lose data"
    LOSE_DATA = 1 & data[c][0].valid & !data[c][0].wait &
    card[peer(c)].flow[data[c][0].flow].unnamed < FLOW_CAP
  ==>
  var d: card_t;
      f: flow_t;
  begin
    d := peer(c);
    f := data[c][0].flow;
    drop_data_head(c);
    if card[d].up then
      card[d].flow[f].unnamed := card[d].flow[f].unnamed + 1;
      if LATE_NAMING = 0 then
        name_loss(d, f);
      endif;
    endif;
    normalize();
  end;

end;

ruleset c: card_t; f: flow_t do

  rule "name loss"
    LATE_NAMING = 1 & card[c].up & card[c].flow[f].unnamed > 0
  ==>
  begin
    name_loss(c, f);
    normalize();
  end;

  -- One pass of the refresh sweep, once a tick. A mark held for E is
  -- raised into received, and with the renewal the current sent is marked
  -- at once.
  rule "sweep"
    LATE_NAMING = 1 & card[c].up & !card[c].flow[f].swept &
    (card[c].flow[f].marked |
     newer(card[c].flow[f].sent, card[c].flow[f].received))
  ==>
  begin
    card[c].flow[f].swept := true;
    -- the first wording raised received as soon as a status landed
    if E_TICKS = 0 & newer(card[c].flow[f].sent, card[c].flow[f].received) then
      card[c].flow[f].marked := true;
      card[c].flow[f].mark := card[c].flow[f].sent;
      card[c].flow[f].mark_age := 0;
    endif;
    if card[c].flow[f].marked & card[c].flow[f].mark_age >= E_TICKS then
      if newer(card[c].flow[f].mark, card[c].flow[f].received) then
        if newer(card[c].flow[f].mark, card[c].flow[f].retired) &
           card[c].flow[f].need > 0 then
          card[c].flow[f].dead := true;
        endif;
        card[c].flow[f].received := card[c].flow[f].mark;
      endif;
      card[c].flow[f].marked := false;
      if FIX_RENEW = 1 &
         newer(card[c].flow[f].sent, card[c].flow[f].received) then
        card[c].flow[f].marked := true;
        card[c].flow[f].mark := card[c].flow[f].sent;
        card[c].flow[f].mark_age := 0;
      endif;
    elsif !card[c].flow[f].marked &
          newer(card[c].flow[f].sent, card[c].flow[f].received) then
      card[c].flow[f].marked := true;
      card[c].flow[f].mark := card[c].flow[f].sent;
      card[c].flow[f].mark_age := 0;
    endif;
    normalize();
  end;

  -- a decided cell leaves its source in order
  rule "transmit"
    SOURCE_WAIT = 1 & exists i: 0..DATA_SLOTS-1 do
      data[c][i].valid & data[c][i].wait & data[c][i].flow = f &
      forall j: 0..DATA_SLOTS-1 do j >= i | !data[c][j].wait end
    end
  ==>
  begin
    for i: 0..DATA_SLOTS-1 do
      if data[c][i].valid & data[c][i].wait &
         forall j: 0..DATA_SLOTS-1 do j >= i | !data[c][j].wait end then
        data[c][i].wait := false;
        data[c][i].age := 0;
      endif;
    end;
  end;


end;


-- ----------------------------------------------------------------------------
-- Restart
-- ----------------------------------------------------------------------------

ruleset c: card_t; zs: count_t; zr: count_t do

  rule "reset"
    resets_left > 0 & (RESET_MASK / (c + 1)) % 2 = 1 &
    (STAGGER = 0 | c = (resets_left = RESETS ? 1 : 0)) &
    (isundefined(zero[0][0].sent) | (zs = 0 & zr = 0)) &
    (NORMALIZE = 1 | (zs = 0 & zr = 0)) & zr % HALF = 0
  ==>
  begin
    resets_left := resets_left - 1;
    if isundefined(zero[0][0].sent) then
      for x: card_t do
        for f: flow_t do
          if NORMALIZE = 1 & x < SENDERS then
            zero[x][f].sent := zs;
            zero[x][f].returned := zr;
          else
            zero[x][f].sent := 0;
            zero[x][f].returned := 0;
          endif;
        end;
      end;
    endif;
    for f: flow_t do
      card[c].voq[f].recv := add(zero[c][f].sent, zero[c][f].returned);
      card[c].voq[f].close := false;
      card[c].voq[f].sent := zero[c][f].sent;
      card[c].voq[f].returned := zero[c][f].returned;
      card[c].voq[f].demand := zero[c][f].sent;
      card[c].voq[f].cont := 0;
      card[c].voq[f].run := 0;
      card[c].voq[f].pending := false;
    end;
    clear_egress(c, true);
    card[c].up := false;
    card[c].quarantine := false;
    card[c].timer := 0;
    card[c].holdoff := (FIX_HOLDOFF = 1 ? 3 * LIFETIME + FIX_MARGIN : 0);
    if FIX_HOLDOFF = 1 & FIX_SILENT = 1 then
      card[c].holdoff := card[c].holdoff + FIX_MARGIN;
    endif;
    card[c].requesting := FIX_REQUESTING = 1 | card[c].holdoff = 0;
    card[c].window := 0;
    normalize();
  end;

end;

ruleset c: card_t do

  rule "send request"
    card[c].requesting & card[c].holdoff = 0 & control_free(c) < CONTROL_SLOTS
  ==>
  begin
    send_control(c, REQUEST, 0);
  end;

  -- one lifetime after the first request nothing older is left in flight
  rule "acknowledge"
    card[c].quarantine & card[c].timer = 0
  ==>
  begin
    clear_egress(c, FIX_CLEAR = 1);
    clear_voq_credit(c);
    card[c].quarantine := false;
    card[c].window := 2 * LIFETIME + FIX_MARGIN + ROUNDING;
    if FIX_MARK_UP = 0 | !card[c].requesting then
      card[c].up := true;
    endif;
    send_control(c, ACK, 0);
    normalize();
  end;

end;

rule "forget zero"
  NORMALIZE = 1 & !isundefined(zero[0][0].sent) & resets_left = 0 &
  forall c: card_t do
    card[c].up & !card[c].requesting & card[c].window = 0 &
    forall i: 0..CONTROL_SLOTS-1 do
      !control[c][i].valid | control[c][i].kind = GRANT_ENTRY |
      control[c][i].kind = STATUS_ENTRY
    end
  end
==>
begin
  undefine zero;
  for c: card_t do
    for i: 0..CONTROL_SLOTS-1 do
      if control[c][i].valid then control[c][i].age := 0; endif;
    end;
    for i: 0..DATA_SLOTS-1 do
      if data[c][i].valid then data[c][i].age := 0; endif;
    end;
  end;
end;

-- Time only matters from the first reset until the last handshake settles.
-- Entries in flight at the reset are then at their youngest, which is the
-- worst case for how long they linger.
rule "tick"
  ((RESETS > 0 & !isundefined(zero[0][0].sent)) |
   (RESETS = 0 & LATE_NAMING = 1)) & !aged_out() &
  forall c: card_t do forall f: flow_t do
    LATE_NAMING = 0 | !card[c].up | card[c].flow[f].swept |
    (!card[c].flow[f].marked &
     !newer(card[c].flow[f].sent, card[c].flow[f].received))
  end end
==>
begin
  for c: card_t do
    for f: flow_t do
      card[c].flow[f].swept := false;
      if card[c].flow[f].marked & card[c].flow[f].mark_age < E_TICKS then
        card[c].flow[f].mark_age := card[c].flow[f].mark_age + 1;
      endif;
      if LATE_NAMING = 1 & card[c].flow[f].quiet < QUIET_MAX &
         newer(card[c].flow[f].sent, card[c].flow[f].received) then
        card[c].flow[f].quiet := card[c].flow[f].quiet + 1;
      endif;
    end;
    for i: 0..CONTROL_SLOTS-1 do
      if control[c][i].valid then control[c][i].age := control[c][i].age + 1; endif;
    end;
    for i: 0..DATA_SLOTS-1 do
      if data[c][i].valid then data[c][i].age := data[c][i].age + 1; endif;
    end;
    if card[c].timer > 0 then card[c].timer := card[c].timer - 1; endif;
    if card[c].holdoff = 1 & FIX_REQUESTING = 0 then
      card[c].requesting := true;
    endif;
    if card[c].holdoff > 0 then card[c].holdoff := card[c].holdoff - 1; endif;
    if card[c].window > 0 then card[c].window := card[c].window - 1; endif;
  end;
end;

-- The restart controller rounds each wait up by less than a tick, so the
-- last tick of a rounded window closes at any moment within it.
ruleset c: card_t do
  rule "window closes"
    ROUNDING = 1 & card[c].window = 1
  ==>
  begin
    card[c].window := 0;
  end;
end;

-- ----------------------------------------------------------------------------

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function both_up(c: card_t): boolean;
begin
  return card[c].up & card[peer(c)].up;
end;

-- c is the source, its peer the destination
invariant "counters of both cards belong to one session"
  forall c: card_t do forall f: flow_t do
    both_up(c) ->
      (diff(card[peer(c)].flow[f].granted,
            add(card[c].voq[f].sent, card[c].voq[f].returned)) <= FLOW_CAP &
       diff(card[peer(c)].flow[f].granted, card[c].voq[f].recv) <= FLOW_CAP &
       diff(card[c].voq[f].sent, card[peer(c)].flow[f].sent) <= FLOW_CAP &
       diff(card[c].voq[f].returned, card[peer(c)].flow[f].returned) <= FLOW_CAP &
       diff(card[c].voq[f].demand, card[peer(c)].flow[f].demand) <=
         QUEUE_MAX + FLOW_CAP &
       diff(card[c].voq[f].sent, card[peer(c)].flow[f].retired) =
         flow_in_flight(c, f) + card[peer(c)].flow[f].unnamed &
       diff(card[peer(c)].flow[f].received, card[peer(c)].flow[f].retired) <=
         card[peer(c)].flow[f].unnamed)
  end end;

invariant "outstanding credit within the flow cap"
  forall c: card_t do forall f: flow_t do
    card[c].up -> (outstanding(c, f) <= FLOW_CAP & balance(c, f) <= FLOW_CAP)
  end end;

invariant "reservation covers every cell in flight"
  forall c: card_t do
    both_up(c) ->
      (reservation(peer(c)) <= WINDOW & in_flight(c) <= reservation(peer(c)))
  end;

invariant "egress buffer never overflows"
  forall c: card_t do
    card[c].up -> pages(c) + reservation(c) <= BUFFER
  end;

invariant "port stays under its threshold"
  forall c: card_t do
    both_up(c) -> pages(peer(c)) + in_flight(c) <= PORT_LIMIT
  end;

invariant "open packets bounded by the active limit"
  forall c: card_t do
    open_pages(c) <= ACTIVE_LIMIT * (PACKET - 1)
  end;

-- A tick is one refresh interval and the sweep passes each flow once in
-- it, anywhere. Counted within 2E ticks of the tick in which the last status
-- landed, a loss is gone less than 2E + T after that status.
invariant "loss counted within 2E ticks of the last status"
  forall c: card_t do forall f: flow_t do
    (LATE_NAMING = 1 & card[c].up & card[c].flow[f].quiet > 2 * E_TICKS) ->
      !newer(card[c].flow[f].sent, card[c].flow[f].received)
  end end;

invariant "needy flow waits a bounded number of grants"
  forall c: card_t do forall f: flow_t do
    card[c].flow[f].starve <= STARVE_BOUND
  end end;

invariant "lower class enters within the active limit of higher entries"
  forall c: card_t do forall f: flow_t do
    card[c].flow[f].passed <= ACTIVE_LIMIT
  end end;

liveness "traffic drains and credit settles"
  CHECK_LIVE = 0 |
  forall c: card_t do
    card[c].up & !card[c].requesting &
    forall f: flow_t do
      queued(c, f) = 0 & balance(c, f) = 0 & outstanding(c, f) = 0 &
      coverage(c, f) = 0 & (card[c].flow[f].need = 0 | card[c].flow[f].dead)
    end
  end;
