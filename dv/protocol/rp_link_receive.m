-- =============================================================================
-- rp_link_receive.m : link receive pipeline of one tile, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

-- The modelled tile is tile 1 of three. Its upstream is tile 0, which sends its
-- own packets and forwards those of tile 2, so packets arrive from sources 0
-- and 2. Its downstream is tile 2. Every packet is a broadcast, so those of
-- source 0 go on to tile 2 and those of source 2 end here.
--
-- Each command has three exchanges: exchange 0 from source 2 (E2 packets),
-- exchange 1 of this tile, and exchange 2 from source 0 (E0 packets).

const
  B    : 2;    -- packet slots of the input buffer
  F    : 2;    -- data flits of a full DATA packet
  C    : 2;    -- contexts
  NSEQ : 4;    -- sequence numbers n, kept modulo NSEQ
  E0   : 2;    -- DATA packets a command receives from source 0
  E2   : 1;    -- DATA packets a command receives from source 2
  G    : 2;    -- cycles the scratchpad may refuse the link writer in a row
  HOLD : 4;    -- F * G, the cycles a forward may wait for refused writes
  INJ  : 3;    -- flits of a local DATA packet

  -- The header of the packet behind the head is decoded only once the head
  -- has left, so a header-only last packet counts after every earlier packet
  -- is written. A copy with AHEAD true decodes it as soon as it is in, which
  -- is case CE10.
  AHEAD : false;

type
  src_t    : enum {S0, S2};
  seq_t    : 0..NSEQ-1;
  ctx_t    : 0..C-1;
  idx_t    : 0..E0-1;
  cnt_t    : 0..E0;
  len_t    : 0..F;
  flit_t   : 0..F+1;
  occ_t    : 0..B;
  slot_t   : 0..B-1;
  ahead_t  : 0..2*C;
  kind_t   : enum {READY, DATA};
  owner_t  : enum {IDLE, FWD, INJECT};

  -- a packet in the input buffer
  entry_t : record
    kind    : kind_t;
    src     : src_t;
    n       : seq_t;
    idx     : idx_t;     -- DATA only
    len     : len_t;     -- data flits
    arrived : flit_t;    -- flits in, header included
    decoded : boolean;
    ctx     : ctx_t;     -- DATA only, latched at decode
    written : len_t;     -- DATA only, data flits written
    fwd     : flit_t;    -- flits sent on, for a packet that goes on
    fseq    : boolean;   -- order tag of a packet that goes on
  end;

  -- An exchange is done once the packet with its last index is in; count and
  -- sent belong to the checks and to tile 0.
  context_t : record
    valid : boolean;
    n     : seq_t;
    done  : array [src_t] of boolean;   -- exchange of each source received
    count : array [src_t] of cnt_t;     -- packets in, in index order
    sent  : array [src_t] of cnt_t;     -- packets the sources have sent
  end;

var
  -- input buffer, a FIFO of packets
  buf       : array [slot_t] of entry_t;
  used      : occ_t;
  filling   : boolean;            -- the last slot still takes flits

  -- credits on the link from tile 0, one cycle back on the sideband
  up_credit : occ_t;
  up_return : 0..1;

  -- output to tile 2
  owner     : owner_t;
  out_left  : flit_t;             -- flits still to go of the packet on the output
  dn_credit : occ_t;
  dn_return : 0..1;
  dn_used   : occ_t;              -- packets held by tile 2
  dn_open   : boolean;            -- tile 2 is taking a packet
  inject    : 0..INJ;             -- flits of a local packet waiting, 0 for none

  -- READYs of each peer counted and sent, both from the oldest context on,
  -- and the contexts
  heard     : array [src_t] of ahead_t;
  rdy_ahead : array [src_t] of ahead_t;
  context   : array [ctx_t] of context_t;
  next_n    : seq_t;
  oldest    : seq_t;
  live      : 0..C;

  -- scratchpad arbiter and the order checks
  refused   : 0..G;               -- refusals in a row
  held      : 0..HOLD;            -- cycles a forward waited for refused writes
  fseq_up   : boolean;            -- order tag tile 0 gives its next packet that goes on
  fseq_dn   : boolean;            -- order tag tile 2 expects next

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function expect(s: src_t): cnt_t;
begin
  if s = S0 then return E0; end;
  return E2;
end;

function goes_on(e: entry_t): boolean;
begin
  return e.src = S0;
end;

function flits(e: entry_t): flit_t;
begin
  return e.len + 1;
end;

function writes(e: entry_t): boolean;
begin
  return e.kind = DATA & e.len > 0;
end;

function lookup(n: seq_t): 0..C;
begin
  for c := 0 to C - 1 do
    if context[c].valid & context[c].n = n then return c; end;
  end;
  return C;
end;

function slot_done(e: entry_t): boolean;
begin
  if !e.decoded | e.arrived < flits(e) then return false; end;
  if writes(e) & e.written < e.len then return false; end;
  if goes_on(e) & e.fwd < flits(e) then return false; end;
  return true;
end;

function position(c: ctx_t): 0..NSEQ-1;
begin
  return (context[c].n + NSEQ - oldest) % NSEQ;
end;

-- a source sends in command order, so it serves the oldest context it owes
function owed(s: src_t): 0..C;
var c: ctx_t;
begin
  for k := 0 to C - 1 do
    if k < live then
      c := ((oldest + k) % NSEQ) % C;
      if context[c].sent[s] < expect(s) then return c; end;
    end;
  end;
  return C;
end;

-- packets of context c from source s still in the buffer
function queued(c: ctx_t; s: src_t): cnt_t;
var total: cnt_t;
begin
  total := 0;
  for i := 0 to B - 1 do
    if i < used then
      if buf[i].kind = DATA & buf[i].src = s & buf[i].n = context[c].n then
        if !buf[i].decoded | (writes(buf[i]) & buf[i].written < buf[i].len) then
          total := total + 1;
        end;
      end;
    end;
  end;
  return total;
end;

-- -----------------------------------------------------------------------------
-- Upstream packet menu
-- -----------------------------------------------------------------------------

-- 0       nothing new
-- 1, 2    READY of source 0, 2
-- 3..6    DATA of source 0, 2, header only (poisoned) or full
-- 7       the next flit of the packet tile 0 is sending
const
  PICKS : 8;
  MORE  : 7;

type
  pick_t : 0..PICKS-1;

function pick_src(k: pick_t): src_t;
begin
  if k = 2 | k = 5 | k = 6 then return S2; end;
  return S0;
end;

function pick_kind(k: pick_t): kind_t;
begin
  if k <= 2 then return READY; end;
  return DATA;
end;

function pick_len(k: pick_t): len_t;
begin
  if k <= 2 | k % 2 = 1 then return 0; end;
  return F;
end;

-- Tile 0 sends only what the protocol lets it send, a whole packet at a time.
-- A peer issues n + C only after this tile has issued n, and it sends the
-- DATA of n after its READY of n.
function may_pick(k: pick_t): boolean;
var s: src_t;
    c: 0..C;
begin
  if k = 0 then return true; end;
  if k = MORE then return filling; end;
  if filling | up_credit = 0 then return false; end;
  s := pick_src(k);
  if pick_kind(k) = READY then return rdy_ahead[s] < 2 * C; end;
  c := owed(s);
  if c = C then return false; end;
  return rdy_ahead[s] > position(c);
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

procedure issue_all();
var c: ctx_t;
begin
  while live < C do
    c := next_n % C;
    assert !context[c].valid "context reused while valid";
    context[c].valid := true;
    context[c].n     := next_n;
    for s: src_t do
      context[c].done[s]  := false;
      context[c].count[s] := 0;
      context[c].sent[s]  := 0;
    end;
    next_n := (next_n + 1) % NSEQ;
    live   := live + 1;
  end;
end;

startstate
begin
  undefine buf;
  used      := 0;
  filling   := false;
  up_credit := B;
  up_return := 0;
  owner     := IDLE;
  out_left  := 0;
  dn_credit := B;
  dn_return := 0;
  dn_used   := 0;
  dn_open   := false;
  inject    := 0;
  for s: src_t do
    heard[s]     := 0;
    rdy_ahead[s] := 0;
  end;
  for c := 0 to C - 1 do
    context[c].valid := false;
    undefine context[c].n;
    undefine context[c].done;
    undefine context[c].count;
    undefine context[c].sent;
  end;
  next_n  := 0;
  oldest  := 0;
  live    := 0;
  refused := 0;
  held    := 0;
  fseq_up := false;
  fseq_dn := false;
  issue_all();
end;

-- -----------------------------------------------------------------------------
-- Decode
-- -----------------------------------------------------------------------------

-- packet idx of the exchange of s in context c is in
procedure count_in(c: ctx_t; s: src_t; idx: idx_t);
begin
  assert context[c].count[s] <= idx "DATA duplicated";
  assert context[c].count[s] >= idx "DATA counted before an earlier packet of its exchange";
  context[c].count[s] := idx + 1;
  if idx = expect(s) - 1 then
    context[c].done[s] := true;
  end;
end;

-- Every command here exchanges, so the next READY of a peer belongs to the
-- command heard[s] places after the oldest. A header-only DATA counts at its
-- decode, which is at the head.
procedure decode(var e: entry_t);
var c: 0..C;
begin
  e.decoded := true;
  c := lookup(e.n);
  if e.kind = READY then
    assert heard[e.src] < rdy_ahead[e.src] "READY counted that was not sent";
    assert e.n = (oldest + heard[e.src]) % NSEQ "READY counted for another command";
    heard[e.src] := heard[e.src] + 1;
  else
    assert c < C "DATA for a command without a context";
    e.ctx := c;
    if e.len = 0 then
      count_in(c, e.src, e.idx);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Clock
-- -----------------------------------------------------------------------------

-- One rule firing is one cycle, and its parameters are the inputs of that
-- cycle: the flit that tile 0 offers (a new packet, or the next flit of its
-- packet), the scratchpad grant, whether tile 2 frees a packet, and a new
-- local packet to inject. The send side reads a READY count the cycle after
-- it changes, and a command issues as soon as a context is free. A later read
-- or issue only delays what tile 0 may send, and tile 0's own pauses already
-- cover that.

ruleset pick: pick_t; grant_in: boolean; dn_free: boolean; local: boolean do
  rule "cycle"
    may_pick(pick) & (grant_in | refused < G) & (!local | inject = 0) &
    (!dn_free | (dn_used > 0 & !(dn_used = 1 & dn_open)))
  ==>
  var head    : entry_t;
      tail    : slot_t;
      s       : src_t;
      c       : 0..C;
      wants   : boolean;   -- the writer asks for the scratchpad
      send    : boolean;   -- the head sends a flit on
      start   : boolean;   -- the head takes the output
      waiting : boolean;   -- a packet behind the head could go on
      freed   : boolean;
  begin
    send  := false;
    start := false;
    freed := false;
    wants := false;

    -- credits of the cycle before
    up_credit := up_credit + up_return;
    up_return := 0;
    dn_credit := dn_credit + dn_return;
    dn_return := 0;

    if used > 0 then
      head := buf[0];

      -- header decode, READY count and context lookup
      if !head.decoded then
        decode(head);
      end;

      -- scratchpad write of the next data flit that is in
      if writes(head) & head.written < head.len & head.written + 1 < head.arrived then
        wants := true;
        if grant_in then
          assert context[head.ctx].valid & context[head.ctx].n = head.n
                 "DATA written into rows no longer reserved for its command";
          head.written := head.written + 1;

          -- A full DATA counts when its last data flit is written, because
          -- the exchange it ends lets the command retire and its context go
          -- to n + C.
          if head.written = head.len then
            count_in(head.ctx, head.src, head.idx);
          end;
        end;
      end;

      -- forwarding of the head, ahead of injection and apart from the write
      if goes_on(head) & head.fwd < head.arrived then
        if head.fwd = 0 then
          if owner = IDLE & dn_credit > 0 then
            start    := true;
            send     := true;
            head.fwd := 1;
          end;
        elsif owner = FWD then
          send     := true;
          head.fwd := head.fwd + 1;
        end;
      end;

      -- the slot frees when every flit is written and sent on
      if slot_done(head) then
        freed := true;
      else
        buf[0] := head;
      end;
    end;

    if AHEAD & used = B then
      if !buf[1].decoded then
        decode(buf[1]);
      end;
    end;

    -- a refused write that holds back a packet behind the head
    waiting := false;
    if used = 2 & wants & !grant_in & owner = IDLE & dn_credit > 0 then
      waiting := goes_on(buf[1]);
    end;
    if waiting then
      assert held < HOLD "forwarding held by refused writes beyond F * G cycles";
      held := held + 1;
    elsif start | used < 2 then
      held := 0;
    end;

    -- scratchpad arbiter
    if wants & !grant_in then
      refused := refused + 1;
    elsif wants then
      refused := 0;
    end;

    -- output to tile 2
    if start then
      assert !dn_open "packets interleaved on the output";
      assert head.fseq = fseq_dn "packet lost or repeated on its way on";
      fseq_dn   := !fseq_dn;
      dn_credit := dn_credit - 1;
      dn_used   := dn_used + 1;
      owner     := FWD;
      out_left  := flits(head) - 1;
      dn_open   := out_left > 0;
    elsif send | owner = INJECT then
      assert dn_open "flit without a header on the output";
      out_left := out_left - 1;
      dn_open  := out_left > 0;
    elsif owner = IDLE & inject > 0 & dn_credit >= 2 then
      -- injection needs two free slots downstream
      assert !dn_open "packets interleaved on the output";
      dn_credit := dn_credit - 1;
      dn_used   := dn_used + 1;
      owner     := INJECT;
      out_left  := inject - 1;
      dn_open   := out_left > 0;
      inject    := 0;
    end;
    if owner != IDLE & out_left = 0 then
      owner := IDLE;
    end;
    if local then
      inject := INJ;
    end;

    -- tile 2 frees a whole packet and returns its credit
    if dn_free then
      dn_used   := dn_used - 1;
      dn_return := 1;
    end;

    -- Free the head slot and return its credit to tile 0. The credit must wait
    -- for the slot, not for the header, or tile 0 overruns the buffer.
    if freed then
      for i := 0 to B - 2 do
        buf[i] := buf[i + 1];
      end;
      undefine buf[B - 1];
      used      := used - 1;
      up_return := 1;
    end;

    -- flit from tile 0
    if pick = MORE then
      tail := used - 1;
      buf[tail].arrived := buf[tail].arrived + 1;
      filling := buf[tail].arrived < flits(buf[tail]);
    elsif pick > 0 then
      assert used < B "input buffer overflow";
      assert up_credit > 0 "credit below zero";
      up_credit := up_credit - 1;
      tail := used;
      used := used + 1;
      s := pick_src(pick);
      buf[tail].kind    := pick_kind(pick);
      buf[tail].src     := s;
      buf[tail].len     := pick_len(pick);
      buf[tail].arrived := 1;
      buf[tail].decoded := false;
      if buf[tail].kind = READY then
        buf[tail].n  := (oldest + rdy_ahead[s]) % NSEQ;
        rdy_ahead[s] := rdy_ahead[s] + 1;
      else
        c := owed(s);
        buf[tail].n       := context[c].n;
        buf[tail].idx     := context[c].sent[s];
        buf[tail].written := 0;
        context[c].sent[s] := context[c].sent[s] + 1;
      end;
      if goes_on(buf[tail]) then
        buf[tail].fwd  := 0;
        buf[tail].fseq := fseq_up;
        fseq_up := !fseq_up;
      end;
      filling := buf[tail].arrived < flits(buf[tail]);
    end;

    -- Retire in order once every exchange is done, then issue. Exchanges are
    -- reported in list order, and exchange 1 is this tile's own, so the
    -- oldest command retires once exchanges 0 and 2 are done.
    while live > 0 & context[oldest % C].done[S2] & context[oldest % C].done[S0] do
      c := oldest % C;
      for s: src_t do
        assert heard[s] > 0 "command retired before a peer's READY arrived";
        heard[s]     := heard[s] - 1;
        rdy_ahead[s] := rdy_ahead[s] - 1;
      end;
      context[c].valid := false;
      undefine context[c].n;
      undefine context[c].done;
      undefine context[c].count;
      undefine context[c].sent;
      oldest := (oldest + 1) % NSEQ;
      live   := live - 1;
    end;
    issue_all();
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "no READY counted before it is sent"
  forall s: src_t do heard[s] <= rdy_ahead[s] endforall;

invariant "credits of tile 0 match the free slots here"
  up_credit + used + up_return = B;

invariant "credits of this tile match the free slots of tile 2"
  dn_credit + dn_used + dn_return = B;

invariant "a slot holds a packet exactly when it is in use"
  forall i: slot_t do (i < used) = !isundefined(buf[i].kind) endforall;

invariant "every DATA sent is written once or still in the buffer"
  forall c: ctx_t do forall s: src_t do
    context[c].valid -> context[c].count[s] + queued(c, s) = context[c].sent[s]
  endforall endforall;

invariant "an exchange is done only once every packet of it is in"
  forall c: ctx_t do forall s: src_t do
    (context[c].valid & context[c].done[s]) -> context[c].count[s] = expect(s)
  endforall endforall;

liveness "the buffer drains"
  used = 0;

-- -----------------------------------------------------------------------------
-- Cover points
-- -----------------------------------------------------------------------------

-- The packet behind the head arrives at least two cycles after the head's
-- first data flit, so a forward waits for at most G refusals here, below the
-- bound of F * G.
cover "a forward held by G refused writes"
  held = G;

cover "a broadcast sent on ahead of its write"
  used > 0 & goes_on(buf[0]) & buf[0].kind = DATA & buf[0].len = F & buf[0].fwd > 0 &
  buf[0].written = 0;

cover "a full buffer behind a write"
  used = B & writes(buf[0]) & buf[0].written < buf[0].len;

cover "injection waits for two credits"
  inject > 0 & owner = IDLE & dn_credit = 1;

cover "a READY waits for the output"
  used > 0 & buf[0].kind = READY & goes_on(buf[0]) & buf[0].decoded;

cover "a READY counted for a command not issued"
  exists s: src_t do heard[s] > C endexists;

cover "an exchange done ahead of an earlier one"
  exists c: ctx_t do
    context[c].valid & context[c].done[S0] & !context[c].done[S2]
  endexists;

cover "the last packet of an exchange header only behind a write of it"
  used = B & writes(buf[0]) & buf[0].written < buf[0].len & buf[1].kind = DATA &
  buf[1].src = buf[0].src & buf[1].len = 0 & buf[1].idx = expect(buf[1].src) - 1;

-- -----------------------------------------------------------------------------
-- Left out
-- -----------------------------------------------------------------------------

-- Aborted and failed contexts (their packets are counted like any other and
-- need no write) and the tag check are left out. A peer may send its READY of
-- n + C once this tile has issued n, earlier than the protocol allows, and the
-- send side of this tile, which compares the READY counts, is not modelled.
-- The counts are kept from the oldest context on, not modulo 64. A header-only
-- packet may follow a full one in any order. A local packet never pauses once
-- it is on the output, and tile 2 is a sink, so the ring as a whole is left to
-- rp_link_messages.m.
