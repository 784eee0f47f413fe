-- trv_ord_msg.m: message-level model of the trv_ord inbound ordering protocol.
--
-- Each port receives a short nondeterministic sequence of TLPs (memory or peer
-- writes, MSI-window writes, INTx messages, reads, completions) with RO, IDO
-- and Requester ID stream choices.  Writes leave through one issue queue per
-- destination (master 0, master 1, peer).  The AXI memory makes the writes of
-- one AWID visible in issue order and returns their B in issue order; the two
-- masters are independent.  The peer transmit queue accepts peer writes in
-- order.  B responses and peer acceptances are messages; trv_ord matches them
-- against its per-AWID tag FIFO and a message it does not expect is an error.
-- The epoch ring uses absolute epoch numbers here (slot = number mod NE);
-- trv_ord_pipe.m models the modular sequence numbers of the RTL.
--
-- See doc/ordering.rst for the rules, what is checked and what is left out.

const
  NPORT : 1;          -- ports
  K     : 4;          -- TLP slots per port
  KCOLD : 3;          -- TLPs offered from reset; a warm start preloads two
                      -- writes (master 0, then master 1) and offers K - 2 more
  NE    : 2;          -- epochs in the ring (32 in RTL)
  NS    : 2;          -- Requester ID streams (4 in RTL)
  -- true: the original architecture rule "a write without RO to the same destination as the
  -- port's previous write waits for nothing" (fails: ord_cex_dest_return).
  -- false: the adopted rule (per-destination unfinished counts).
  PLAN_RULE : false;
  -- 0: free stimulus.  1, 2: only the second review's sequences (section 9.1
  -- of doc/ordering.rst), from reset: 1 = W1 to master 0, W2 with RO to
  -- master 1, W3 without RO to master 1; 2 = the same with IDO writes from
  -- two Requester IDs (W1 stream 0, W2 stream 1 with IDO, W3 stream 0 with IDO)
  SCENARIO : 0;

type
  port_t : 0..NPORT-1;
  idx_t  : 0..K-1;
  nidx_t : 0..K;
  dest_t : 0..2;          -- 0 master 0, 1 master 1, 2 peer
  mst_t  : 0..1;
  seq_t  : 0..K+1;        -- absolute epoch number
  slot_t : 0..NE-1;
  strm_t : 0..NS-1;
  cnt_t  : 0..K;
  kind_t : enum { WR, MSI, INTX, RD, CPL };
  -- NONE   not offered yet
  -- ARR    at the enqueue stage
  -- QUE    in its queue, not released
  -- REL    released (write: may issue; read: waits for the read engine)
  -- ISS    write issued (AW sent / handed to the peer transmit queue)
  -- VIS    visible; its B (or peer acceptance) message is in flight to
  --        trv_ord (same-AWID B return in issue order)
  -- DONE   finished (write completed, read taken, completion answered,
  --        INTx level changed)
  st_t   : enum { NONE, ARR, QUE, REL, ISS, VIS, DONE };

  tlp_t : record
    st    : st_t;
    kind  : kind_t;
    dest  : dest_t;      -- writes and MSI only
    ro    : boolean;
    ido   : boolean;
    strm  : strm_t;
    bar   : boolean;     -- barrier, decided at enqueue
    ep    : seq_t;       -- writes: epoch counted in
    bnd   : seq_t;       -- barriers: waits for epochs [old, bnd)
    dead  : boolean;     -- completions: flushed by containment
  end;

  fifo_t : record
    n : nidx_t;
    e : array [idx_t] of idx_t;
  end;

  port_s : record
    t      : array [idx_t] of tlp_t;
    nxt    : nidx_t;                          -- next TLP to offer
    cur    : seq_t;                           -- current (open) epoch
    old    : seq_t;                           -- oldest epoch not retired
    cnt    : array [slot_t] of array [strm_t] of cnt_t;
    dcnt   : array [dest_t] of cnt_t;         -- unfinished writes per destination
    prevd  : dest_t;                          -- PLAN_RULE only
    unc    : array [dest_t] of boolean;       -- a write to another destination
                                              -- since the last barrier write of
                                              -- all streams to this one
    tagq   : array [dest_t] of fifo_t;        -- per-AWID (and peer) tag FIFO
    npstall: boolean;                         -- read engine never takes a read
    lim    : nidx_t;                          -- TLPs offered in this run
    answered : array [idx_t] of boolean;      -- completions: per-tag answered bit
  end;

var
  P : array [port_t] of port_s;

-------------------------------------------------------------------------------
-- helpers

function is_write(k: kind_t): boolean;
begin
  return k = WR | k = MSI;
end;

function in_queue(p: port_t; i: idx_t; q: 0..5): boolean;
-- queues: 0..2 posted per destination, 3 non-posted, 4 completion, 5 INTx
begin
  if P[p].t[i].st = NONE | P[p].t[i].st = ARR then return false; end;
  switch P[p].t[i].kind
    case WR, MSI: return q = P[p].t[i].dest;
    case RD:      return q = 3;
    case CPL:     return q = 4;
    case INTX:    return q = 5;
  end;
  return false;
end;

-- Must later TLP j wait for earlier write i (ordering truth, not the rule)?
function must_wait(p: port_t; j: idx_t; i: idx_t): boolean;
begin
  if !is_write(P[p].t[i].kind) then return false; end;
  if P[p].t[j].ro & P[p].t[j].kind != RD & P[p].t[j].kind != INTX then return false; end;
  if P[p].t[j].ido & P[p].t[i].strm != P[p].t[j].strm then return false; end;
  return true;
end;

function seen(s: st_t): boolean;
begin
  return s = VIS | s = DONE;
end;

-- the check every released barrier and every visible write must pass
procedure check_order(p: port_t; j: idx_t);
begin
  for i: idx_t do
    if i < j then
      if must_wait(p, j, i) then
        assert seen(P[p].t[i].st) "barrier or ordered write overtook an earlier write";
      end;
    end;
  end;
end;

function epoch_has_writes(p: port_t; e: seq_t): boolean;
begin
  return exists s: strm_t do P[p].cnt[e % NE][s] > 0 end;
end;

-- is TLP i (at the enqueue stage) a barrier?
function is_barrier(p: port_t; i: idx_t): boolean;
var k: kind_t;
begin
  k := P[p].t[i].kind;
  if k = RD | k = INTX then return true; end;
  if P[p].t[i].ro then return false; end;
  if k = CPL | k = MSI then return true; end;
  -- write without RO
  if PLAN_RULE then
    if isundefined(P[p].prevd) then return false; end;
    return P[p].prevd != P[p].t[i].dest;
  else
    return P[p].unc[P[p].t[i].dest] &
           exists d: dest_t do d != P[p].t[i].dest & P[p].dcnt[d] > 0 end;
  end;
end;

function must_close(p: port_t; i: idx_t): boolean;
begin
  return is_barrier(p, i) & epoch_has_writes(p, P[p].cur);
end;

function ring_full(p: port_t): boolean;
begin
  return P[p].cur - P[p].old = NE - 1;
end;

-- barrier release condition: every epoch in [old, bnd) empty for its streams
function clean(p: port_t; i: idx_t): boolean;
var hi: seq_t;
begin
  hi := P[p].t[i].bnd;
  for e: seq_t do
    if e >= P[p].old & e < hi then
      for s: strm_t do
        if (!P[p].t[i].ido | s = P[p].t[i].strm) & P[p].cnt[e % NE][s] > 0 then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- oldest entry of queue q that is not yet released
function oldest_unreleased(p: port_t; q: 0..5; i: idx_t): boolean;
begin
  return in_queue(p, i, q) & P[p].t[i].st = QUE &
         !(exists j: idx_t do j < i & in_queue(p, j, q) & P[p].t[j].st = QUE end);
end;

function earlier_write(p: port_t): boolean;
begin
  return exists j: idx_t do j < P[p].nxt & is_write(P[p].t[j].kind) end;
end;

function scenario_ok(n: nidx_t; k: kind_t; d: dest_t; ro: boolean; ido: boolean; s: strm_t): boolean;
begin
  if SCENARIO = 0 then return true; end;
  if k != WR then return false; end;
  switch n
    case 0: return d = 0 & !ro & !ido & s = 0;
    case 1: return d = 1 & (SCENARIO = 1 ? (ro & !ido & s = 0) : (!ro & ido & s = 1));
    case 2: return d = 1 & !ro & (SCENARIO = 1 ? (!ido & s = 0) : (ido & s = 0));
  end;
  return false;
end;

function all_done(p: port_t): boolean;
begin
  return P[p].nxt = P[p].lim &
         forall i: idx_t do P[p].t[i].st = NONE |
           P[p].t[i].st = DONE |
           (P[p].t[i].st = REL & P[p].t[i].kind = RD & P[p].npstall)
         end;
end;

procedure push(p: port_t; d: dest_t; i: idx_t);
begin
  P[p].tagq[d].e[P[p].tagq[d].n] := i;
  P[p].tagq[d].n := P[p].tagq[d].n + 1;
end;

procedure pop(p: port_t; d: dest_t);
begin
  for k: idx_t do
    if k + 1 < P[p].tagq[d].n then
      P[p].tagq[d].e[k] := P[p].tagq[d].e[k + 1];
    end;
  end;
  P[p].tagq[d].n := P[p].tagq[d].n - 1;
  undefine P[p].tagq[d].e[P[p].tagq[d].n];
end;

function inflight(p: port_t; i: idx_t): boolean;
begin
  return P[p].t[i].st != NONE & P[p].t[i].st != ARR & P[p].t[i].st != DONE &
         is_write(P[p].t[i].kind);
end;

function inflight_es(p: port_t; e: slot_t; s: strm_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for i: idx_t do
    if inflight(p, i) then
      if P[p].t[i].ep % NE = e & P[p].t[i].strm = s then n := n + 1; end;
    end;
  end;
  return n;
end;

function inflight_d(p: port_t; d: dest_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for i: idx_t do
    if inflight(p, i) then
      if P[p].t[i].dest = d then n := n + 1; end;
    end;
  end;
  return n;
end;

-------------------------------------------------------------------------------
-- start: empty ports; each port's read engine may be stalled for ever

-------------------------------------------------------------------------------
-- enqueue: decide barrier, close the epoch, count the write
procedure enqueue(p: port_t; i: idx_t);
begin
  P[p].t[i].bar := is_barrier(p, i);
  if P[p].t[i].bar then
    if epoch_has_writes(p, P[p].cur) then
      P[p].cur := P[p].cur + 1;
    end;
    P[p].t[i].bnd := P[p].cur;
  end;
  if is_write(P[p].t[i].kind) then
    P[p].t[i].ep := P[p].cur;
    assert P[p].cnt[P[p].cur % NE][P[p].t[i].strm] < K "epoch count overflow";
    P[p].cnt[P[p].cur % NE][P[p].t[i].strm] := P[p].cnt[P[p].cur % NE][P[p].t[i].strm] + 1;
    P[p].dcnt[P[p].t[i].dest] := P[p].dcnt[P[p].t[i].dest] + 1;
    P[p].prevd := P[p].t[i].dest;
    for d: dest_t do
      if d != P[p].t[i].dest then
        P[p].unc[d] := true;
      elsif P[p].t[i].bar & !P[p].t[i].ido then
        P[p].unc[d] := false;
      end;
    end;
  end;
  -- a write that is no barrier is released at once (its queue still orders it)
  P[p].t[i].st := (is_write(P[p].t[i].kind) & !P[p].t[i].bar) ? REL : QUE;
end;

-------------------------------------------------------------------------------
-- start: empty ports (cold), or ports whose ring is already full (warm: a
-- write to master 0 in epoch 0, then a write without RO to master 1, which
-- closed epoch 0).  Each port's read engine may be stalled for ever.

procedure preload(p: port_t; i: idx_t; d: dest_t);
begin
  P[p].t[i].st := ARR;
  P[p].t[i].kind := WR;
  P[p].t[i].dest := d;
  P[p].t[i].ro := false;
  P[p].t[i].ido := false;
  P[p].t[i].strm := 0;
  P[p].nxt := i + 1;
  enqueue(p, i);
end;

ruleset stall: boolean; warm: boolean do
startstate "reset"
  undefine P;
  for p: port_t do
    for i: idx_t do
      P[p].t[i].st := NONE;
      P[p].answered[i] := false;
    end;
    P[p].nxt := 0;
    P[p].cur := 0;
    P[p].old := 0;
    for e: slot_t do for s: strm_t do P[p].cnt[e][s] := 0; end; end;
    for d: dest_t do P[p].dcnt[d] := 0; P[p].tagq[d].n := 0; P[p].unc[d] := false; end;
    P[p].npstall := stall & p = 0;
    P[p].lim := (warm & SCENARIO = 0) ? K : KCOLD;
    if warm & SCENARIO = 0 then
      preload(p, 0, 0);
      preload(p, 1, 1);
    end;
  end;
end;
end;

-- the link offers the next TLP of a port.  It is enqueued at once unless it
-- must close the current epoch while the ring is full: then it is held at the
-- enqueue stage (ARR), and so is everything behind it.
ruleset p: port_t; k: kind_t; d: dest_t; ro: boolean; ido: boolean; s: strm_t do
  rule "offer"
    P[p].nxt < P[p].lim &
    scenario_ok(P[p].nxt, k, d, ro, ido, s) &
    !(exists i: idx_t do P[p].t[i].st = ARR end) &
    (is_write(k) | d = 0) &                -- destination only for writes
    (k != MSI | d != 2) &                  -- MSI goes to memory
    (!ro | (k != RD & k != INTX)) &        -- RO only where it relaxes
    -- reductions that lose no behaviour: RO and IDO change nothing without an
    -- earlier write, and stream numbers are used in order of first use
    ((!ro & !ido) | earlier_write(p)) &
    (s = 0 | exists j: idx_t do j < P[p].nxt & P[p].t[j].strm = s - 1 end)
  ==>
  var i: idx_t;
  begin
    i := P[p].nxt;
    P[p].t[i].st := ARR;
    P[p].t[i].kind := k;
    if is_write(k) then P[p].t[i].dest := d; end;
    P[p].t[i].ro := ro;
    P[p].t[i].ido := ido;
    P[p].t[i].strm := s;
    if k = CPL then P[p].t[i].dead := false; end;
    P[p].nxt := P[p].nxt + 1;
    if !(must_close(p, i) & ring_full(p)) then
      enqueue(p, i);
    end;
  end;
end;

-- a held TLP enters once the oldest epoch has retired
ruleset p: port_t; i: idx_t do
  rule "enqueue held TLP"
    P[p].t[i].st = ARR & !(must_close(p, i) & ring_full(p))
  ==>
  begin
    enqueue(p, i);
  end;
end;

-- release check at the oldest unreleased entry of each queue
ruleset p: port_t; q: 0..5; i: idx_t do
  rule "release"
    oldest_unreleased(p, q, i) & (!P[p].t[i].bar | clean(p, i))
  ==>
  begin
    switch P[p].t[i].kind
      case RD:
        check_order(p, i);
        P[p].t[i].st := REL;
      case INTX:
        check_order(p, i);
        P[p].t[i].st := DONE;           -- level changes at release
      case CPL:
        if !P[p].t[i].dead then
          check_order(p, i);
          assert !P[p].answered[i] "completion answered twice";
          P[p].answered[i] := true;
        end;
        P[p].t[i].st := DONE;           -- dead: frees its lines, no answer
      else
        P[p].t[i].st := REL;
    end;
  end;
end;

-- containment flush answers a queued completion's tag and marks it dead
ruleset p: port_t; i: idx_t do
  rule "flush completion"
    P[p].t[i].st = QUE & P[p].t[i].kind = CPL & !P[p].answered[i]
  ==>
  begin
    P[p].answered[i] := true;
    P[p].t[i].dead := true;
  end;
end;

-- the read engine takes a released read
ruleset p: port_t; i: idx_t do
  rule "read engine takes read"
    P[p].t[i].st = REL & P[p].t[i].kind = RD & !P[p].npstall &
    !(exists j: idx_t do j < i & P[p].t[j].kind = RD & P[p].t[j].st = REL end)
  ==>
  begin
    P[p].t[i].st := DONE;
  end;
end;

-- issue the head of a destination queue (AW, or hand to the peer transmit queue)
ruleset p: port_t; i: idx_t do
  rule "issue write"
    P[p].t[i].st = REL & is_write(P[p].t[i].kind) &
    !(exists j: idx_t do j < i & in_queue(p, j, P[p].t[i].dest) &
                         (P[p].t[j].st = QUE | P[p].t[j].st = REL) end)
  ==>
  begin
    push(p, P[p].t[i].dest, i);
    P[p].t[i].st := ISS;
  end;
end;

-- memory: same-AWID writes become visible in issue order
ruleset p: port_t; m: mst_t; i: idx_t do
  rule "memory makes write visible"
    P[p].t[i].st = ISS & is_write(P[p].t[i].kind) & P[p].t[i].dest = m &
    !(exists j: idx_t do j < i & in_queue(p, j, m) & P[p].t[j].st = ISS end)
  ==>
  begin
    check_order(p, i);
    P[p].t[i].st := VIS;
  end;
end;

-- peer transmit queue accepts in order (visible and complete at once)
ruleset p: port_t; i: idx_t do
  rule "peer accepts write"
    P[p].t[i].st = ISS & P[p].t[i].dest = 2 &
    !(exists j: idx_t do j < i & in_queue(p, j, 2) & P[p].t[j].st = ISS end)
  ==>
  begin
    check_order(p, i);
    P[p].t[i].st := VIS;
  end;
end;

-- trv_ord receives a B / acceptance message: oldest in flight on that path
ruleset p: port_t; d: dest_t; i: idx_t do
  rule "ord receives B"
    P[p].t[i].st = VIS & P[p].t[i].dest = d &
    !(exists j: idx_t do j < i & in_queue(p, j, d) & P[p].t[j].st = VIS end)
  ==>
  var e: slot_t; s: strm_t;
  begin
    -- the message must be the one trv_ord expects: head of its tag FIFO
    if P[p].tagq[d].n = 0 then error "B or acceptance with no write outstanding"; end;
    if P[p].tagq[d].e[0] != i then error "B or acceptance out of AWID order"; end;
    pop(p, d);
    e := P[p].t[i].ep % NE;
    s := P[p].t[i].strm;
    assert P[p].cnt[e][s] > 0 "epoch count underflow";
    assert P[p].dcnt[d] > 0 "destination count underflow";
    P[p].cnt[e][s] := P[p].cnt[e][s] - 1;
    P[p].dcnt[d] := P[p].dcnt[d] - 1;
    P[p].t[i].st := DONE;
  end;
end;

-- retire the oldest epoch once it is closed and empty
ruleset p: port_t do
  rule "retire epoch"
    P[p].old < P[p].cur & !epoch_has_writes(p, P[p].old)
  ==>
  begin
    P[p].old := P[p].old + 1;
  end;
end;

-- quiescence: the only state allowed to have nothing else to do
ruleset p: port_t do
  rule "quiescent"
    forall q: port_t do all_done(q) end
  ==>
  begin
  end;
end;

-------------------------------------------------------------------------------
-- invariants

invariant "ring occupancy within NE"
  forall p: port_t do P[p].old <= P[p].cur & P[p].cur - P[p].old < NE end;

invariant "epoch counts match writes in flight"
  forall p: port_t do forall e: slot_t do forall s: strm_t do
    P[p].cnt[e][s] = inflight_es(p, e, s)
  end end end;

invariant "destination counts match writes in flight"
  forall p: port_t do forall d: dest_t do
    P[p].dcnt[d] = inflight_d(p, d)
  end end;

invariant "live epochs lie in the ring"
  forall p: port_t do forall i: idx_t do
    inflight(p, i) -> P[p].t[i].ep >= P[p].old
  end end;

invariant "every completion answered at the end"
  forall p: port_t do all_done(p) ->
    forall i: idx_t do (P[p].t[i].st != NONE & P[p].t[i].kind = CPL) -> P[p].answered[i] end
  end;

-------------------------------------------------------------------------------
-- cover points: the run reaches the cases the review named

cover "a TLP is held at enqueue by the full ring"
  exists p: port_t do exists i: idx_t do
    P[p].t[i].st = ARR & must_close(p, i) & ring_full(p) end end;

cover "an MSI is held at enqueue by the full ring"
  exists p: port_t do exists i: idx_t do
    P[p].t[i].st = ARR & P[p].t[i].kind = MSI & must_close(p, i) & ring_full(p) end end;

cover "a write joins the epoch of a waiting barrier write (finding 2)"
  exists p: port_t do exists i: idx_t do exists j: idx_t do
    i < j & P[p].t[i].st = QUE & P[p].t[i].kind = MSI & P[p].t[i].bar &
    inflight(p, j) & P[p].t[j].ep = P[p].t[i].ep end end end;

cover "a completion is flushed while waiting (finding 5)"
  exists p: port_t do exists i: idx_t do
    P[p].t[i].st = QUE & P[p].t[i].kind = CPL & P[p].t[i].dead end end;

cover "a write without RO enters behind a waiting barrier write to its destination"
  exists p: port_t do exists i: idx_t do exists j: idx_t do
    i < j & P[p].t[i].st = QUE & P[p].t[j].st = REL & is_write(P[p].t[i].kind) &
    P[p].t[i].bar & !P[p].t[i].ido & P[p].t[j].kind = WR & !P[p].t[j].ro &
    !P[p].t[j].bar & P[p].t[j].dest = P[p].t[i].dest end end end;
