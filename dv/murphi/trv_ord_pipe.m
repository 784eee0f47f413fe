-- trv_ord_pipe.m: cycle-level model of the trv_ord epoch pipeline of one port.
--
-- One rule firing is one clock cycle.  Every table is a register read at the
-- start of the cycle; all next values are computed from those reads and
-- written together at the clock edge.  The only bypass is the one stated in
-- doc/ordering.rst: a counter's increment (enqueue) and its decrements
-- (master 0 B, master 1 B, peer acceptance) of the same cycle are summed into
-- one update.  There is no bypass from a decrement to the release check, the
-- retire check or the enqueue decision of the same cycle.
--
-- Epoch numbers are modular sequence numbers (SEQM values, slot = seq mod NE),
-- as in the RTL (8-bit sequence, 32 slots).  Ghost absolute numbers check that
-- the modular release decision is the exact one.

const
  K     : 3;          -- TLP slots
  KCOLD : 3;          -- TLPs offered from reset; a warm start preloads two
                      -- writes (master 0, then master 1) and offers K - 2 more
  NE    : 2;          -- epoch slots (32 in RTL), power of two
  SEQM  : 8;          -- sequence modulus (256 in RTL), multiple of NE
  NS    : 2;          -- streams (4 in RTL)
  -- true: the original same-destination rule (fails, ord_cex_dest_return)
  PLAN_RULE : false;

type
  idx_t  : 0..K-1;
  nidx_t : 0..K;
  dest_t : 0..2;
  mst_t  : 0..1;
  q_t    : 0..5;          -- 0..2 posted per destination, 3 NP, 4 Cpl, 5 INTx
  seq_t  : 0..SEQM-1;
  abs_t  : 0..K+1;
  slot_t : 0..NE-1;
  strm_t : 0..NS-1;
  cnt_t  : 0..K;
  kind_t : enum { WR, MSI, INTX, RD, CPL };
  st_t   : enum { NONE, ARR, QUE, REL, ISS, VIS, DONE };

  tlp_t : record
    st   : st_t;
    kind : kind_t;
    dest : dest_t;
    ro   : boolean;
    ido  : boolean;
    strm : strm_t;
    bar  : boolean;
    bseq : seq_t;        -- barrier record: waits for [old, bseq)
    ep   : slot_t;       -- write: epoch slot counted in (B tag)
    gbnd : abs_t;        -- ghost absolute boundary
    gep  : abs_t;        -- ghost absolute epoch
  end;

  fifo_t : record
    n : nidx_t;
    e : array [idx_t] of idx_t;
  end;

  inp_t : record
    arr : boolean; k : kind_t; d : dest_t; ro : boolean; ido : boolean; s : strm_t;
    v0 : boolean; v1 : boolean; b0 : boolean; b1 : boolean; pa : boolean;
  end;

  state_t : record
    t     : array [idx_t] of tlp_t;
    nxt   : nidx_t;
    cur   : seq_t;
    old   : seq_t;
    gcur  : abs_t;
    gold  : abs_t;
    cnt   : array [slot_t] of array [strm_t] of cnt_t;
    dcnt  : array [dest_t] of cnt_t;
    prevd : dest_t;
    unc   : array [dest_t] of boolean;  -- write elsewhere since the last
                                        -- all-stream barrier write here
    tagq  : array [dest_t] of fifo_t;   -- B-tag FIFO per AWID, peer FIFO
    npstall : boolean;
    lim   : nidx_t;
    ph    : 0..2;                       -- input phase of the cycle
    in    : inp_t;                      -- inputs of the cycle (undefined at ph 0)
  end;

var
  S : state_t;

-------------------------------------------------------------------------------

function is_write(k: kind_t): boolean;
begin
  return k = WR | k = MSI;
end;

function qof(i: idx_t): q_t;
begin
  switch S.t[i].kind
    case WR, MSI: return S.t[i].dest;
    case RD:      return 3;
    case CPL:     return 4;
    else          return 5;
  end;
end;

function live(i: idx_t): boolean;
begin
  return S.t[i].st != NONE & S.t[i].st != ARR;
end;

function must_wait(j: idx_t; i: idx_t): boolean;
begin
  if !is_write(S.t[i].kind) then return false; end;
  if S.t[j].ro & S.t[j].kind != RD & S.t[j].kind != INTX then return false; end;
  if S.t[j].ido & S.t[i].strm != S.t[j].strm then return false; end;
  return true;
end;

procedure check_order(j: idx_t);
begin
  for i: idx_t do
    if i < j then
      if must_wait(j, i) then
        assert (S.t[i].st = VIS | S.t[i].st = DONE) "barrier or ordered write overtook an earlier write";
      end;
    end;
  end;
end;

function nz(e: slot_t; s: strm_t): boolean;
begin
  return S.cnt[e][s] > 0;
end;

function nz_any(e: slot_t): boolean;
begin
  return exists s: strm_t do nz(e, s) end;
end;

function dist(a: seq_t; b: seq_t): seq_t;   -- (a - b) mod SEQM
begin
  return (a + SEQM - b) % SEQM;
end;

-- release condition as built, from registered values
function rel_ok(i: idx_t): boolean;
var d: seq_t; sl: slot_t;
begin
  if !S.t[i].bar then return true; end;
  d := dist(S.t[i].bseq, S.old);
  if d = 0 | d >= NE then return true; end;    -- reached or passed
  for k: 0..NE-1 do
    if k < d then
      sl := (S.old + k) % NE;
      for s: strm_t do
        if (!S.t[i].ido | s = S.t[i].strm) & nz(sl, s) then return false; end;
      end;
    end;
  end;
  return true;
end;

-- the same condition over ghost absolute epochs
function rel_ok_abs(i: idx_t): boolean;
begin
  if !S.t[i].bar then return true; end;
  for e: abs_t do
    if e >= S.gold & e < S.t[i].gbnd then
      for s: strm_t do
        if (!S.t[i].ido | s = S.t[i].strm) & nz(e % NE, s) then return false; end;
      end;
    end;
  end;
  return true;
end;

function is_barrier(i: idx_t): boolean;
var k: kind_t;
begin
  k := S.t[i].kind;
  if k = RD | k = INTX then return true; end;
  if S.t[i].ro then return false; end;
  if k = CPL | k = MSI then return true; end;
  if PLAN_RULE then
    if isundefined(S.prevd) then return false; end;
    return S.prevd != S.t[i].dest;
  else
    return S.unc[S.t[i].dest] &
           exists d: dest_t do d != S.t[i].dest & S.dcnt[d] > 0 end;
  end;
end;

function held(i: idx_t): boolean;
begin
  return is_barrier(i) & nz_any(S.cur % NE) & dist(S.cur, S.old) = NE - 1;
end;

-- the link may present a TLP: the enqueue stage is empty or moves this cycle
function stage_free(): boolean;
begin
  return forall j: idx_t do S.t[j].st = ARR -> !held(j) end;
end;

function oldest_unreleased(i: idx_t): boolean;
begin
  return live(i) & S.t[i].st = QUE &
    !(exists j: idx_t do j < i & live(j) & S.t[j].st = QUE & qof(j) = qof(i) end);
end;

function earlier_write(): boolean;
begin
  return exists j: idx_t do j < S.nxt & is_write(S.t[j].kind) end;
end;

function all_done(): boolean;
begin
  return S.nxt = S.lim & forall i: idx_t do S.t[i].st = NONE |
    S.t[i].st = DONE | (S.t[i].st = REL & S.t[i].kind = RD & S.npstall) end;
end;

function inflight_es(e: slot_t; s: strm_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for i: idx_t do
    if live(i) & S.t[i].st != DONE then
      if is_write(S.t[i].kind) then
        if S.t[i].ep = e & S.t[i].strm = s then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

function inflight_d(d: dest_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for i: idx_t do
    if live(i) & S.t[i].st != DONE then
      if is_write(S.t[i].kind) then
        if S.t[i].dest = d then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

-- head of the posted queue of destination d that is released and not issued
function issuable(i: idx_t; d: dest_t): boolean;
begin
  return live(i) & S.t[i].st = REL & is_write(S.t[i].kind) & S.t[i].dest = d &
    !(exists j: idx_t do j < i & live(j) & is_write(S.t[j].kind) & S.t[j].dest = d &
                         (S.t[j].st = QUE | S.t[j].st = REL) end);
end;

-- oldest issued, not yet visible write on destination d
function vis_head(i: idx_t; d: dest_t): boolean;
begin
  return live(i) & S.t[i].st = ISS & is_write(S.t[i].kind) & S.t[i].dest = d &
    !(exists j: idx_t do j < i & live(j) & is_write(S.t[j].kind) & S.t[j].dest = d &
                         S.t[j].st = ISS end);
end;

function vis_pending(d: dest_t): boolean;
begin
  return exists i: idx_t do vis_head(i, d) end;
end;

-- a B (or acceptance) can arrive: the tag FIFO head is visible
function b_pending(d: dest_t): boolean;
begin
  return S.tagq[d].n > 0 & S.t[S.tagq[d].e[0]].st = VIS;
end;

-------------------------------------------------------------------------------

-- the read engine never stalls here (trv_ord_msg.m checks the stalled case)
ruleset warm: boolean do
startstate "reset"
  undefine S;
  for i: idx_t do S.t[i].st := NONE; end;
  S.nxt := 0; S.cur := 0; S.old := 0; S.gcur := 0; S.gold := 0;
  for e: slot_t do for s: strm_t do S.cnt[e][s] := 0; end; end;
  for d: dest_t do S.dcnt[d] := 0; S.tagq[d].n := 0; S.unc[d] := false; end;
  S.npstall := false;
  S.ph := 0;
  S.lim := warm ? K : KCOLD;
  if warm then
    -- W0 to master 0 counted in epoch 0; W1 to master 1 without RO is a
    -- barrier that closed epoch 0 and is counted in epoch 1: the ring is full
    for i: 0..1 do
      S.t[i].st := QUE; S.t[i].kind := WR; S.t[i].dest := i; S.t[i].ro := false;
      S.t[i].ido := false; S.t[i].strm := 0;
      S.t[i].bar := i = 1; S.t[i].ep := i; S.t[i].gep := i;
      S.cnt[i][0] := 1; S.dcnt[i] := 1;
    end;
    S.t[1].bseq := 1; S.t[1].gbnd := 1;
    S.cur := 1; S.gcur := 1; S.prevd := 1; S.nxt := 2;
    S.unc[0] := true; S.unc[2] := true;
  end;
end;
end;

-------------------------------------------------------------------------------
-- One clock cycle.  Environment inputs of the cycle:
--   arr/k/d/ro/ido/s : a TLP arrives at the enqueue stage (k = INTX with
--                      arr false means no arrival)
--   v0, v1           : memory makes the oldest issued write of master 0/1 visible
--   b0, b1           : a B arrives on master 0/1 (for the oldest visible write)
--   pa               : the peer transmit queue accepts the peer queue head
-- The read engine takes a released read every cycle unless npstall.

ruleset k: kind_t; d: dest_t; ro: boolean; ido: boolean; s: strm_t do
rule "input: TLP arrives"
  S.ph = 0 & S.nxt < S.lim & stage_free() &
  (is_write(k) | d = 0) & (k != MSI | d != 2) &
  (!ro | (k != RD & k != INTX)) &
  ((!ro & !ido) | earlier_write()) &
  (s = 0 | exists j: idx_t do j < S.nxt & S.t[j].strm = s - 1 end)
==>
begin
  S.in.arr := true; S.in.k := k; S.in.d := d; S.in.ro := ro; S.in.ido := ido; S.in.s := s;
  S.ph := 1;
end;
end;

rule "input: no TLP"
  S.ph = 0 & !all_done()
==>
begin
  S.in.arr := false;
  S.ph := 1;
end;

ruleset v0: boolean; v1: boolean; b0: boolean; b1: boolean; pa: boolean do
rule "input: memory events"
  S.ph = 1 &
  (!v0 | vis_pending(0)) & (!v1 | vis_pending(1)) &
  (!b0 | b_pending(0)) & (!b1 | b_pending(1)) &
  (!pa | vis_pending(2))
==>
begin
  S.in.v0 := v0; S.in.v1 := v1; S.in.b0 := b0; S.in.b1 := b1; S.in.pa := pa;
  S.ph := 2;
end;
end;

rule "clock"
  S.ph = 2
==>
var
  N    : state_t;       -- next state
  e    : idx_t;         -- TLP at the enqueue stage
  have : boolean;
  i    : idx_t;
  sl   : slot_t;
  bar  : boolean;
  close: boolean;
  nb   : seq_t;
begin
  N := S;
  undefine N.in;
  N.ph := 0;

  ---------------------------------------------------------------- enqueue
  have := exists j: idx_t do S.t[j].st = ARR end;
  if have then
    for j: idx_t do if S.t[j].st = ARR then e := j; end; end;
    if !held(e) then
      bar := is_barrier(e);                       -- registered dcnt, prevd
      close := bar & nz_any(S.cur % NE);          -- registered counts
      N.t[e].bar := bar;
      if close then
        N.cur := (S.cur + 1) % SEQM;
        N.gcur := S.gcur + 1;
      end;
      nb := close ? (S.cur + 1) % SEQM : S.cur;
      if bar then
        N.t[e].bseq := nb;
        N.t[e].gbnd := close ? S.gcur + 1 : S.gcur;
      end;
      if is_write(S.t[e].kind) then
        N.t[e].ep := nb % NE;
        N.t[e].gep := close ? S.gcur + 1 : S.gcur;
        sl := nb % NE;
        N.cnt[sl][S.t[e].strm] := N.cnt[sl][S.t[e].strm] + 1;   -- summed below
        N.dcnt[S.t[e].dest] := N.dcnt[S.t[e].dest] + 1;
        N.prevd := S.t[e].dest;
        for d: dest_t do
          if d != S.t[e].dest then
            N.unc[d] := true;
          elsif bar & !S.t[e].ido then
            N.unc[d] := false;
          end;
        end;
      end;
      N.t[e].st := QUE;
      have := false;                              -- stage free for an arrival
    end;
  end;

  ---------------------------------------------------------------- arrival
  if S.in.arr then
    assert !have "arrival while the enqueue stage is held";  -- link is stalled
    i := S.nxt;
    N.t[i].st := ARR;
    N.t[i].kind := S.in.k;
    if is_write(S.in.k) then N.t[i].dest := S.in.d; end;
    N.t[i].ro := S.in.ro;
    N.t[i].ido := S.in.ido;
    N.t[i].strm := S.in.s;
    N.nxt := S.nxt + 1;
  end;

  ---------------------------------------------------------------- release
  -- one check per queue per cycle, at its oldest unreleased entry
  for j: idx_t do
    if oldest_unreleased(j) then
      assert rel_ok(j) = rel_ok_abs(j) "modular release decision differs from the exact one";
      if rel_ok(j) then
        switch S.t[j].kind
          case RD:
            check_order(j);
            N.t[j].st := REL;
          case INTX:
            check_order(j);
            N.t[j].st := DONE;
          case CPL:
            check_order(j);
            N.t[j].st := DONE;
          else
            N.t[j].st := REL;
        end;
      end;
    end;
  end;

  ---------------------------------------------------------------- read engine
  if !S.npstall then
    for j: idx_t do
      if live(j) & S.t[j].kind = RD & S.t[j].st = REL then
        if !(exists m: idx_t do m < j & live(m) & S.t[m].kind = RD & S.t[m].st = REL end) then
          N.t[j].st := DONE;
        end;
      end;
    end;
  end;

  ---------------------------------------------------------------- issue
  for dd: dest_t do
    for j: idx_t do
      if issuable(j, dd) then
        N.t[j].st := ISS;
        N.tagq[dd].e[N.tagq[dd].n] := j;
        N.tagq[dd].n := N.tagq[dd].n + 1;
      end;
    end;
  end;

  ---------------------------------------------------------------- memory
  for j: idx_t do
    if (S.in.v0 & vis_head(j, 0)) | (S.in.v1 & vis_head(j, 1)) | (S.in.pa & vis_head(j, 2)) then
      check_order(j);
      N.t[j].st := VIS;
    end;
  end;

  ---------------------------------------------------------------- decrements
  -- master 0 B, master 1 B, peer acceptance (the acceptance completes the
  -- write in the cycle it makes it visible); all summed with the increment
  for dd: dest_t do
    if (dd = 0 & S.in.b0) | (dd = 1 & S.in.b1) | (dd = 2 & S.in.pa) then
      if dd = 2 then
        for j: idx_t do if vis_head(j, 2) then i := j; end; end;
        if S.tagq[2].n = 0 then error "acceptance with no peer write outstanding"; end;
        if S.tagq[2].e[0] != i then error "acceptance out of order"; end;
      else
        i := S.tagq[dd].e[0];
        if S.t[i].st != VIS then error "B for a write not yet visible"; end;
      end;
      sl := S.t[i].ep;
      assert N.cnt[sl][S.t[i].strm] > 0 "epoch count underflow";
      N.cnt[sl][S.t[i].strm] := N.cnt[sl][S.t[i].strm] - 1;
      assert N.dcnt[dd] > 0 "destination count underflow";
      N.dcnt[dd] := N.dcnt[dd] - 1;
      N.t[i].st := DONE;
      -- pop the tag FIFO
      for m: idx_t do
        if m + 1 < N.tagq[dd].n then N.tagq[dd].e[m] := N.tagq[dd].e[m + 1]; end;
      end;
      N.tagq[dd].n := N.tagq[dd].n - 1;
      undefine N.tagq[dd].e[N.tagq[dd].n];
    end;
  end;

  ---------------------------------------------------------------- retire
  if S.cur != S.old & !nz_any(S.old % NE) then
    N.old := (S.old + 1) % SEQM;
    N.gold := S.gold + 1;
  end;

  S := N;
end;

-- the only state allowed to have nothing left to do
rule "quiescent"
  S.ph = 0 & all_done()
==>
begin
end;

-- no livelock either: from every state the run can finish
liveness "every TLP finishes" S.ph = 0 & all_done();

-------------------------------------------------------------------------------

invariant "epoch counts match writes in flight"
  forall e: slot_t do forall s: strm_t do S.cnt[e][s] = inflight_es(e, s) end end;

invariant "destination counts match writes in flight"
  forall d: dest_t do S.dcnt[d] = inflight_d(d) end;

invariant "modular pointers follow the ghost ones"
  S.cur = S.gcur % SEQM & S.old = S.gold % SEQM & S.gold <= S.gcur & S.gcur - S.gold < NE;

invariant "writes lie in live epochs"
  forall i: idx_t do
    (live(i) & S.t[i].st != DONE & is_write(S.t[i].kind)) ->
      (S.t[i].gep >= S.gold & S.t[i].gep <= S.gcur & S.t[i].ep = S.t[i].gep % NE)
  end;

-------------------------------------------------------------------------------
-- cover points

cover "a TLP is held at enqueue by the full ring"
  exists i: idx_t do S.t[i].st = ARR & held(i) end;

cover "an MSI is held at enqueue by the full ring"
  exists i: idx_t do S.t[i].st = ARR & S.t[i].kind = MSI & held(i) end;

cover "a write joins the epoch of a waiting barrier write (finding 2)"
  exists i: idx_t do exists j: idx_t do
    i < j & live(i) & S.t[i].st = QUE & S.t[i].kind = MSI & S.t[i].bar &
    live(j) & S.t[j].st != DONE & is_write(S.t[j].kind) & S.t[j].gep = S.t[i].gep end end;

cover "an IDO barrier released while another stream's write is in an earlier epoch"
  exists i: idx_t do S.t[i].st = ISS & S.t[i].bar & S.t[i].ido &
    exists j: idx_t do j < i & live(j) & S.t[j].st != DONE & is_write(S.t[j].kind) &
      S.t[j].strm != S.t[i].strm & S.t[j].gep < S.t[i].gbnd end end;

cover "a write without RO enters behind a waiting barrier write to its destination"
  exists i: idx_t do exists j: idx_t do
    i < j & live(i) & S.t[i].st = QUE & is_write(S.t[i].kind) & S.t[i].bar & !S.t[i].ido &
    live(j) & S.t[j].st = QUE & S.t[j].kind = WR & !S.t[j].ro & !S.t[j].bar &
    S.t[j].dest = S.t[i].dest end end;
