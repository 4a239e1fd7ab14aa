-- =============================================================================
-- rp_link_messages.m : tile link and exchange protocol, message level
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  T      : 3;    -- tiles on the ring
  B      : 2;    -- packet slots of an input buffer
  C      : 2;    -- contexts of a tile
  NCMD   : 4;    -- commands in the sequence
  ORDS   : 3;    -- commands that exchange
  MAXX   : 6;    -- exchanges of one command
  MAXS   : 4;    -- program steps of one command on one tile
  MAXP   : 2;    -- packets of one exchange
  MAXR   : 3;    -- packets one tile receives from one source in one command
  LOCALS : 3;    -- local commands that command 1 stands for

  -- READY counts are kept modulo M = 4 C, as six bits are for 16 contexts, and
  -- a tile sends command e while (count - e - 1) mod M is below M / 2. The
  -- counts start at START, as after START commands that exchanged and have
  -- retired everywhere, so that they wrap during the run.
  M      : 8;
  START  : 6;

  -- A copy with TABLE true checks the READY table of the earlier text, which
  -- keeps its entries indexed by n mod C and tells n from n - C by one more bit
  -- of n. That is case CE9.
  TABLE  : false;

type
  tile_t   : 0..T-1;
  seq_t    : 0..NCMD-1;
  slot_t   : 0..C-1;
  x_t      : 0..MAXX-1;
  step_t   : 0..MAXS;
  pidx_t   : 0..MAXP-1;
  sent_t   : 0..MAXP;
  count_t  : 0..MAXR;
  occ_t    : 0..B;
  ord_t    : 0..START+ORDS;
  kind_t   : enum {READY, DATA};
  status_t : enum {RUN, FAILED, ABORTED};
  op_t     : enum {SEND, WAIT};

  -- every packet is a broadcast
  packet_t : record
    kind   : kind_t;
    src    : tile_t;
    n      : seq_t;
    x      : x_t;       -- DATA only
    idx    : pidx_t;    -- DATA only
    poison : boolean;   -- DATA only
  end;

  buffer_t : record
    count : occ_t;
    slot  : array [0..B-1] of packet_t;
  end;

  command_t : record
    status    : status_t;
    poisoned  : boolean;                     -- packets leave poisoned
    pc        : step_t;
    sent      : sent_t;                      -- packets of the SEND at pc
    arrived   : array [tile_t] of count_t;   -- per source, for the checks
    ready_out : boolean;                     -- own READY not yet injected
  end;

  entry_t : record
    valid : boolean;
    n     : seq_t;
  end;

var
  buf     : array [tile_t] of buffer_t;
  credit  : array [tile_t] of occ_t;     -- free slots of the downstream buffer
  issued  : array [tile_t] of 0..NCMD;
  retired : array [tile_t] of 0..NCMD;
  cmd     : array [tile_t] of array [seq_t] of command_t;
  heard   : array [tile_t] of array [tile_t] of ord_t;              -- holder, peer
  ready   : array [tile_t] of array [tile_t] of array [slot_t] of entry_t;   -- TABLE only

-- -----------------------------------------------------------------------------
-- Command sequence
-- -----------------------------------------------------------------------------

-- n = 0 is all-to-all: tile s broadcasts exchanges 2s (one packet) and
-- 2s + 1 (two packets), then reads one exchange of each other tile.
-- n = 1 is local. It stands for LOCALS local commands, so command 2 has the
-- sequence number 1 + LOCALS and shares the READY entry of command 0.
-- n = 2: tile 0 broadcasts exchange 0 (two packets) and exchange 2 (one
-- packet). Tile 2 reads exchange 0, then broadcasts exchange 1 (two packets),
-- then reads exchange 2. Tile 1 only receives.
-- n = 3: tile 1 broadcasts exchange 0 (one packet), so the tile that only
-- received in n = 2 sends next.

function pseq(n: seq_t): 0..NCMD+LOCALS;
begin
  if n < 2 then return n; end;
  return n - 1 + LOCALS;
end;

function entry_slot(n: seq_t): slot_t;
begin
  return pseq(n) % C;
end;

-- the bit of n that tells n from n - C
function lap(n: seq_t): 0..1;
begin
  return (pseq(n) / C) % 2;
end;

function exchanges(n: seq_t): 0..MAXX;
begin
  switch n
    case 0: return 6;
    case 2: return 3;
    case 3: return 1;
    else    return 0;
  end;
end;

-- exchange ordinal of n, or of the next command that exchanges
function ordinal(n: 0..NCMD): ord_t;
begin
  switch n
    case 0:    return START;
    case 1, 2: return START + 1;
    case 3:    return START + 2;
    else       return START + 3;
  end;
end;

function x_src(n: seq_t; x: x_t): tile_t;
begin
  switch n
    case 0: return x / 2;
    case 2: if x = 1 then return 2; else return 0; end;
    else    return 1;
  end;
end;

function x_packets(n: seq_t; x: x_t): sent_t;
begin
  switch n
    case 0: return 1 + x % 2;
    case 2: if x = 2 then return 1; else return 2; end;
    else    return 1;
  end;
end;

function steps(n: seq_t; t: tile_t): step_t;
begin
  switch n
    case 0: return 4;
    case 2: if t = 1 then return 2; else return 3; end;
    case 3: return 1;
    else    return 0;
  end;
end;

function step_op(n: seq_t; t: tile_t; i: step_t): op_t;
begin
  switch n
    case 0:
      if i < 2 then return SEND; end;
    case 2:
      if (t = 0 & i < 2) | (t = 2 & i = 1) then return SEND; end;
    else
      if t = 1 then return SEND; end;
  end;
  return WAIT;
end;

function step_x(n: seq_t; t: tile_t; i: step_t): x_t;
begin
  switch n
    case 0:
      switch i
        case 0: return 2 * t;
        case 1: return 2 * t + 1;
        case 2: return 2 * ((t + 1) % T) + 1;
        else    return 2 * ((t + 2) % T);
      end;
    case 2:
      if t = 0 then
        switch i
          case 0: return 0;
          case 1: return 2;
          else    return 1;
        end;
      end;
      return i;
    else
      return 0;
  end;
end;

function next_tile(t: tile_t): tile_t;
begin
  return (t + 1) % T;
end;

function prev_tile(t: tile_t): tile_t;
begin
  return (t + T - 1) % T;
end;

-- -----------------------------------------------------------------------------
-- Derived tables
-- -----------------------------------------------------------------------------

function receives(n: seq_t; x: x_t; r: tile_t): boolean;
begin
  return x_src(n, x) != r;
end;

-- packets from s to r in the exchanges of n before x
function sum_packets(n: seq_t; x: 0..MAXX; s: tile_t; r: tile_t): count_t;
var total: count_t;
begin
  total := 0;
  for y := 0 to MAXX - 1 do
    if y < x & y < exchanges(n) then
      if x_src(n, y) = s & receives(n, y, r) then
        total := total + x_packets(n, y);
      end;
    end;
  end;
  return total;
end;

-- The rules use closed forms of these sums, because the loops cost most of the
-- run time. The start state checks the closed forms against the sums.

function expected(n: seq_t; s: tile_t; r: tile_t): count_t;
begin
  if s = r then return 0; end;
  switch n
    case 0: return 3;
    case 2:
      if s = 0 then return 3; end;
      if s = 2 then return 2; end;
      return 0;
    case 3:
      if s = 1 then return 1; end;
      return 0;
    else    return 0;
  end;
end;

-- step index after the last SEND of n on t
function send_end(n: seq_t; t: tile_t): step_t;
begin
  switch n
    case 0: return 2;
    case 2: if t = 1 then return 0; else return 2; end;
    case 3: if t = 1 then return 1; else return 0; end;
    else    return 0;
  end;
end;

function before(n: seq_t; x: x_t): count_t;
begin
  switch n
    case 0: return x % 2;
    case 2: if x = 2 then return 2; else return 0; end;
    else    return 0;
  end;
end;

procedure check_tables();
var last: step_t;
    ords: ord_t;
begin
  ords := START;
  for n := 0 to NCMD - 1 do
    assert ordinal(n) = ords "ordinal table";
    if exchanges(n) > 0 then ords := ords + 1; end;
    for t := 0 to T - 1 do
      last := 0;
      for i := 0 to MAXS - 1 do
        if i < steps(n, t) then
          if step_op(n, t, i) = SEND then
            last := i + 1;
            assert x_src(n, step_x(n, t, i)) = t "SEND of an exchange of another tile";
          else
            assert receives(n, step_x(n, t, i), t) "WAIT for an exchange the tile sends";
          end;
        end;
      end;
      assert send_end(n, t) = last "last SEND table";
    end;
    for s := 0 to T - 1 do
      for r := 0 to T - 1 do
        assert expected(n, s, r) = sum_packets(n, MAXX, s, r) "expected packets table";
      end;
    end;
    for x := 0 to MAXX - 1 do
      if x < exchanges(n) then
        for r := 0 to T - 1 do
          if receives(n, x, r) then
            assert before(n, x) = sum_packets(n, x, x_src(n, x), r) "earlier packets table";
          end;
        end;
      end;
    end;
  end;
  assert ordinal(NCMD) = ords & ords = START + ORDS "ordinal table";
  assert START + ORDS > M "READY counts do not wrap";
end;

-- -----------------------------------------------------------------------------
-- Tile state
-- -----------------------------------------------------------------------------

function in_flight(t: tile_t; n: seq_t): boolean;
begin
  return n >= retired[t] & n < issued[t];
end;

-- exchange x is counted once the packet with its last index is in
function done(t: tile_t; n: seq_t; x: x_t): boolean;
begin
  return cmd[t][n].arrived[x_src(n, x)] >= before(n, x) + x_packets(n, x);
end;

-- Exchanges are reported in list order, and one the tile does not receive
-- counts at once when its turn comes.
function reported(t: tile_t; n: seq_t): 0..MAXX;
begin
  for x := 0 to MAXX - 1 do
    if x < exchanges(n) then
      if receives(n, x, t) & !done(t, n, x) then return x; end;
    end;
  end;
  return exchanges(n);
end;

-- the link sends the exchanges of a tile in command order, so the sender is
-- the oldest command in flight that has a SEND step left
function sender(t: tile_t): 0..NCMD;
begin
  for n := 0 to NCMD - 1 do
    if in_flight(t, n) then
      if cmd[t][n].pc < send_end(n, t) then return n; end;
    end;
  end;
  return NCMD;
end;

-- READY packets leave in issue order
function ready_cmd(t: tile_t): 0..NCMD;
begin
  for n := 0 to NCMD - 1 do
    if in_flight(t, n) then
      if cmd[t][n].ready_out then return n; end;
    end;
  end;
  return NCMD;
end;

-- count - e - 1 as the hardware sees it, modulo M
function lead(t: tile_t; p: tile_t; n: seq_t): 0..M-1;
begin
  return (heard[t][p] % M + 2 * M - ordinal(n) % M - 1) % M;
end;

function readies_held(t: tile_t; n: seq_t): boolean;
begin
  for p := 0 to T - 1 do
    if p != t then
      if TABLE then
        if !ready[t][p][entry_slot(n)].valid then return false; end;
        if lap(ready[t][p][entry_slot(n)].n) != lap(n) then return false; end;
      else
        if lead(t, p, n) >= M / 2 then return false; end;
      end;
    end;
  end;
  return true;
end;

-- the holder still reads the READY of p for m
function needs(t: tile_t; m: seq_t): boolean;
begin
  if m >= issued[t] then return true; end;
  return in_flight(t, m) & cmd[t][m].pc < send_end(m, t);
end;

function complete(t: tile_t; n: seq_t): boolean;
begin
  if cmd[t][n].pc < steps(n, t) | cmd[t][n].ready_out then return false; end;
  for p := 0 to T - 1 do
    if cmd[t][n].arrived[p] != expected(n, p, t) then return false; end;
  end;
  return true;
end;

-- A tile moves past a satisfied WAIT and retires a complete command at once.
-- Both steps are local, and a later step of the same tile (an injection or an
-- issue) stays a free choice, so taking them early loses no interleaving. A
-- failed or aborted command reads nothing, so it skips its waits. Once a
-- command has injected its last packet and its READY, its status and the WAITs
-- left change nothing on the link, so they are dropped (completion still waits
-- for every packet).
procedure settle(t: tile_t);
begin
  for n := 0 to NCMD - 1 do
    if in_flight(t, n) then
      while cmd[t][n].pc < steps(n, t) & step_op(n, t, cmd[t][n].pc) = WAIT &
            (cmd[t][n].status != RUN | reported(t, n) > step_x(n, t, cmd[t][n].pc)) do
        cmd[t][n].pc := cmd[t][n].pc + 1;
      end;
      if cmd[t][n].pc >= send_end(n, t) & !cmd[t][n].ready_out then
        cmd[t][n].pc := steps(n, t);
        undefine cmd[t][n].status;
        undefine cmd[t][n].poisoned;
      end;
    end;
  end;
  while retired[t] < issued[t] & complete(t, retired[t]) do
    if !TABLE & exchanges(retired[t]) > 0 then
      for p := 0 to T - 1 do
        if p != t then
          assert heard[t][p] > ordinal(retired[t]) "command retired before a peer's READY arrived";
        end;
      end;
    end;
    undefine cmd[t][retired[t]];
    retired[t] := retired[t] + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Ring
-- -----------------------------------------------------------------------------

-- a broadcast is not sent on to its source
function forwards(t: tile_t; p: packet_t): boolean;
begin
  return t != prev_tile(p.src);
end;

-- forwarding has priority over injection, and injection needs two free slots
function may_inject(t: tile_t): boolean;
begin
  if credit[t] < 2 then return false; end;
  if buf[t].count > 0 then
    if forwards(t, buf[t].slot[0]) then return false; end;
  end;
  return true;
end;

procedure push(t: tile_t; p: packet_t);
begin
  assert buf[t].count < B "input buffer overflow";
  buf[t].slot[buf[t].count] := p;
  buf[t].count := buf[t].count + 1;
end;

procedure pop(t: tile_t);
begin
  for i := 0 to B - 2 do
    buf[t].slot[i] := buf[t].slot[i + 1];
  end;
  undefine buf[t].slot[B - 1];
  buf[t].count := buf[t].count - 1;
end;

procedure send(t: tile_t; p: packet_t);
begin
  assert credit[t] > 0 "credit below zero";
  credit[t] := credit[t] - 1;
  push(next_tile(t), p);
end;

-- -----------------------------------------------------------------------------
-- Consumption
-- -----------------------------------------------------------------------------

-- The e-th READY of a peer belongs to its command of ordinal e. The model
-- carries n in the READY only to check that pairing.
procedure take_ready(t: tile_t; p: packet_t);
var slot: slot_t;
begin
  assert exchanges(p.n) > 0 "READY of a command that does not exchange";
  if TABLE then
    assert p.n >= retired[t] "READY for a retired command";
    slot := entry_slot(p.n);
    if ready[t][p.src][slot].valid then
      assert !needs(t, ready[t][p.src][slot].n) "READY table entry overwritten while still needed";
    end;
    ready[t][p.src][slot].valid := true;
    ready[t][p.src][slot].n     := p.n;
  else
    assert ordinal(p.n) = heard[t][p.src] "READY counted for another command";
    heard[t][p.src] := heard[t][p.src] + 1;
  end;
end;

procedure take_data(t: tile_t; p: packet_t);
begin
  assert in_flight(t, p.n) "DATA for a command without a context";
  assert !cmd[t][p.n].ready_out "DATA before the READY of its receiver";
  assert p.x < exchanges(p.n) "DATA of an exchange its command does not have";
  assert x_src(p.n, p.x) = p.src & receives(p.n, p.x, t) "DATA this tile does not receive";
  assert cmd[t][p.n].arrived[p.src] = before(p.n, p.x) + p.idx "DATA out of order or duplicated";
  cmd[t][p.n].arrived[p.src] := cmd[t][p.n].arrived[p.src] + 1;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate
begin
  check_tables();
  for t := 0 to T - 1 do
    buf[t].count := 0;
    undefine buf[t].slot;
    credit[t]  := B;
    issued[t]  := 0;
    retired[t] := 0;
    undefine cmd[t];
    for p := 0 to T - 1 do
      heard[t][p] := START;
      for s := 0 to C - 1 do
        ready[t][p][s].valid := false;
        undefine ready[t][p][s].n;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Rules
-- -----------------------------------------------------------------------------

ruleset t: tile_t do

  -- Issue, failed at issue or not. A command that reads a poisoned polynomial
  -- runs its link side like any other: it broadcasts its READY, sends every
  -- packet it owes poisoned, and counts every packet it is owed, which it
  -- discards.
  ruleset fail: boolean do
    rule "issue"
      issued[t] < NCMD & issued[t] - retired[t] < C & (!fail | exchanges(issued[t]) > 0)
    ==>
    var n: seq_t;
    begin
      n := issued[t];
      if fail then
        cmd[t][n].status := FAILED;
      else
        cmd[t][n].status := RUN;
      end;
      cmd[t][n].poisoned  := fail;
      cmd[t][n].pc        := 0;
      cmd[t][n].sent      := 0;
      cmd[t][n].ready_out := exchanges(n) > 0;
      for p := 0 to T - 1 do
        cmd[t][n].arrived[p] := 0;
      end;
      issued[t] := issued[t] + 1;
      settle(t);
    end;
  end;

  rule "inject READY"
    ready_cmd(t) < NCMD & may_inject(t)
  ==>
  var n: seq_t;
      r: packet_t;
  begin
    n := ready_cmd(t);
    undefine r;
    r.kind := READY;
    r.src  := t;
    r.n    := n;
    send(t, r);
    cmd[t][n].ready_out := false;
    settle(t);
  end;

  -- A command sends its packets after its own READY, which it sends at issue.
  -- A poisoned command sends every packet header only and poisoned (the model
  -- does not tell a header-only packet from a full one).
  rule "inject DATA"
    sender(t) < NCMD & may_inject(t) & !cmd[t][sender(t)].ready_out &
    step_op(sender(t), t, cmd[t][sender(t)].pc) = SEND &
    readies_held(t, sender(t))
  ==>
  var n: seq_t;
      x: x_t;
      d: packet_t;
  begin
    n := sender(t);
    x := step_x(n, t, cmd[t][n].pc);
    for p := 0 to T - 1 do
      if p != t then
        if TABLE then
          assert ready[t][p][entry_slot(n)].n = n "DATA sent on the READY of another command";
        else
          assert heard[t][p] > ordinal(n) "DATA sent before the READY of a receiver";
        end;
      end;
    end;

    undefine d;
    d.kind   := DATA;
    d.src    := t;
    d.n      := n;
    d.x      := x;
    d.idx    := cmd[t][n].sent;
    d.poison := cmd[t][n].poisoned;
    send(t, d);

    cmd[t][n].sent := cmd[t][n].sent + 1;
    if cmd[t][n].sent = x_packets(n, x) then
      cmd[t][n].sent := 0;
      cmd[t][n].pc   := cmd[t][n].pc + 1;
    end;
    settle(t);
  end;

  ruleset n: seq_t do

    -- An abort after the command's last send changes only its own outcome, so
    -- the model aborts only a command with a send left.
    rule "abort"
      in_flight(t, n) & cmd[t][n].pc < send_end(n, t) & cmd[t][n].status = RUN
    ==>
    begin
      cmd[t][n].status   := ABORTED;
      cmd[t][n].poisoned := true;
      settle(t);
    end;

  end;

  -- consume, forward, or both; the slot is free only when both are done
  rule "head"
    buf[t].count > 0 & (!forwards(t, buf[t].slot[0]) | credit[t] > 0)
  ==>
  var p: packet_t;
  begin
    p := buf[t].slot[0];
    assert p.src != t "packet back at its source";
    if p.kind = READY then
      take_ready(t, p);
    else
      take_data(t, p);
    end;
    if forwards(t, p) then
      send(t, p);
    end;
    pop(t);
    assert credit[prev_tile(t)] < B "credit above the buffer size";
    credit[prev_tile(t)] := credit[prev_tile(t)] + 1;
    settle(t);
  end;

end;

-- Every command has retired on every tile. This state is quiescent, not a
-- deadlock. Every other rule moves the state forward (an issue, an injection,
-- a hop, a step, a retirement or an abort), so the state graph has no cycle
-- but this one, and a state from which the end cannot be reached has no rule
-- enabled, which the deadlock check reports. That is why the model carries no
-- liveness property.
rule "quiescent"
  forall t: tile_t do retired[t] = NCMD endforall
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "credits match the free slots downstream"
  forall t: tile_t do credit[t] + buf[next_tile(t)].count = B endforall;

invariant "at most C commands in flight"
  forall t: tile_t do issued[t] - retired[t] <= C endforall;

-- A command that reads exchange x reads only rows that every packet of x has
-- written.
invariant "a WAIT passes only written exchanges"
  forall t: tile_t do forall n: seq_t do
    (in_flight(t, n) & !isundefined(cmd[t][n].status)) ->
    (forall i: 0..MAXS-1 do
       (i < cmd[t][n].pc & i < steps(n, t) & cmd[t][n].status = RUN) ->
       (step_op(n, t, i) = SEND | done(t, n, step_x(n, t, i)))
     endforall)
  endforall endforall;

-- The bound that makes six bits enough at 16 contexts: a count is at most 2 C
-- ahead of the ordinal e of a send still waiting, and at most C short of the
-- e + 1 that the send needs.
invariant "READY counts stay within 2 C ahead and C behind of a waiting send"
  TABLE |
  (forall t: tile_t do forall n: seq_t do forall p: tile_t do
     (p != t & in_flight(t, n) & cmd[t][n].pc < send_end(n, t)) ->
     (heard[t][p] <= ordinal(n) + 2 * C & heard[t][p] + C >= ordinal(n) + 1)
   endforall endforall endforall);

invariant "a READY count runs at most C ahead of its holder's issue"
  TABLE |
  (forall t: tile_t do forall p: tile_t do
     heard[t][p] <= ordinal(issued[t]) + C
   endforall endforall);

invariant "nothing left on the ring when every command has retired"
  (forall t: tile_t do retired[t] = NCMD endforall) ->
  (forall t: tile_t do
     buf[t].count = 0 &
     (TABLE | (forall p: tile_t do p = t | heard[t][p] = START + ORDS endforall))
   endforall);

-- -----------------------------------------------------------------------------
-- Cover points
-- -----------------------------------------------------------------------------

cover "every command retired on every tile"
  forall t: tile_t do retired[t] = NCMD endforall;

cover "a READY counted for a command its holder has not issued"
  exists t: tile_t do exists p: tile_t do
    heard[t][p] > ordinal(issued[t])
  endexists endexists;

cover "a READY count C short of a waiting send"
  exists t: tile_t do exists p: tile_t do
    p != t & sender(t) < NCMD & heard[t][p] + C = ordinal(sender(t)) + 1
  endexists endexists;

cover "a READY of a later command counted before a send of an earlier one"
  exists t: tile_t do exists p: tile_t do
    p != t & sender(t) < NCMD & heard[t][p] > ordinal(sender(t)) + 1
  endexists endexists;

cover "a send after the READY counts wrapped"
  exists t: tile_t do
    sender(t) < NCMD & ordinal(sender(t)) >= M & readies_held(t, sender(t))
  endexists;

cover "a poisoned DATA on the ring"
  exists t: tile_t do
    buf[t].count > 0 & buf[t].slot[0].kind = DATA & buf[t].slot[0].poison
  endexists;

cover "an aborted command with a send left"
  exists t: tile_t do exists n: seq_t do
    in_flight(t, n) & cmd[t][n].pc < send_end(n, t) & cmd[t][n].status = ABORTED
  endexists endexists;

cover "an exchange in ahead of an earlier one"
  exists t: tile_t do exists n: seq_t do
    in_flight(t, n) & exchanges(n) > 0 & reported(t, n) < exchanges(n) - 1 &
    done(t, n, exchanges(n) - 1) & receives(n, exchanges(n) - 1, t)
  endexists endexists;

cover "a buffer full"
  exists t: tile_t do buf[t].count = B endexists;

cover "a packet that goes on waits for a credit"
  exists t: tile_t do
    buf[t].count > 0 & credit[t] = 0 & forwards(t, buf[t].slot[0])
  endexists;

cover "a DATA held back by the bubble rule"
  exists t: tile_t do
    credit[t] = 1 & sender(t) < NCMD &
    step_op(sender(t), t, cmd[t][sender(t)].pc) = SEND &
    readies_held(t, sender(t))
  endexists;

cover "one tile has retired a command that another has not issued"
  exists t: tile_t do exists u: tile_t do retired[t] > issued[u] endexists endexists;

-- -----------------------------------------------------------------------------
-- Left out
-- -----------------------------------------------------------------------------

-- At T = 3 a broadcast makes at most two hops and is never sent on by the tile
-- before its source, and the bubble rule keeps a second injected packet out of
-- a buffer that holds one. The longer transit chains of T >= 4 are not
-- exercised.
-- Contexts are reused once, not 16 deep, and the LOCALS local commands
-- between the first two commands that exchange are one step. The counts reach
-- the modulus only through START, not after M commands.
-- A packet moves whole in one step, so flit timing, cut-through and the
-- credit sideband delay are left to rp_link_receive.m. Tags are the sequence
-- numbers, as every tile gets the same ring. The retirement status (OK or
-- POISONED) is not kept, and reset, ENABLE, going down and HALT are not
-- modelled.
