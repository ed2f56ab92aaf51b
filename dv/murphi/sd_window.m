-- =============================================================================
-- sd_window.m : agent window and L2 pipeline, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Options
-- -----------------------------------------------------------------------------
-- Each FIX_ constant switches one rule of the design. All are true in the
-- shipped model; setting one false reproduces the case that rule closes.

const
  FIX_EPOCH_AT_OPEN : true;   -- epoch bump with the hold, not after the probe
  FIX_FILL_BUBBLE   : true;   -- S1 issues nothing while S4 writes a fill
  FIX_RELEASE       : true;   -- hold stays up until the ack

type
  op_t     : enum {OP_NONE, OP_LOOKUP, OP_FILL, OP_PROBE};
  agent_t  : enum {A_IDLE, A_DRAIN, A_APPLY, A_WAIT, A_ACKED};
  mshr_t   : enum {H_FREE, H_NEED, H_WALK, H_READ, H_RETRY, H_FILL};
  l1miss_t : enum {L_IDLE, L_OUT, L_STALE, L_REASK};
  req_t    : enum {Q_NONE, Q_QUEUED, Q_ACKED};

  stage_t : record
    op   : op_t;
    ver  : 0 .. 1;     -- fill data
    page : boolean;    -- RAM read at S2 held the page
    ok   : boolean;    -- fill is a leaf, not RETRY
  end;

var
  pte         : 0 .. 1;
  req         : req_t;
  walker_done : boolean;

  -- agent
  agent      : agent_t;
  hold       : boolean;   -- hold_o, registered
  bump       : boolean;   -- epoch_bump_o, registered
  marked     : boolean;   -- epoch bumped for this request
  l2_taken   : boolean;
  l2_done    : boolean;
  l1_stage   : 0 .. 2;    -- L1 purge compare, two cycles
  l1_done    : boolean;

  -- L2 slice: one set, one way, one MSHR
  ram_page   : boolean;
  ram_ver    : 0 .. 1;
  l2_valid   : boolean;   -- valid flop beside the RAM
  s          : array [1 .. 4] of stage_t;
  mshr       : mshr_t;
  mshr_stale : boolean;
  walk_ver   : 0 .. 1;

  -- L1: one entry, one miss entry, one lookup request to the L2
  l1_valid   : boolean;
  l1_ver     : 0 .. 1;
  l1_miss    : l1miss_t;
  l1_req     : boolean;   -- miss request waiting for S1
  l1_ans     : boolean;   -- answer register from S4
  l1_ans_ver : 0 .. 1;
  l1_ans_ok  : boolean;

procedure clear_stage(i : 1 .. 4);
begin
  s[i].op := OP_NONE;
  undefine s[i].ver;
  undefine s[i].page;
  undefine s[i].ok;
end;

procedure reset_all();
begin
  pte         := 0;
  req         := Q_NONE;
  walker_done := false;
  agent       := A_IDLE;
  hold        := false;
  bump        := false;
  marked      := false;
  l2_taken    := false;
  l2_done     := false;
  l1_stage    := 0;
  l1_done     := false;
  ram_page    := false;
  undefine ram_ver;
  l2_valid    := false;
  for i : 1 .. 4 do
    clear_stage(i);
  end;
  mshr        := H_FREE;
  mshr_stale  := false;
  undefine walk_ver;
  l1_valid    := false;
  undefine l1_ver;
  l1_miss     := L_IDLE;
  l1_req      := false;
  l1_ans      := false;
  undefine l1_ans_ver;
  undefine l1_ans_ok;
end;

startstate "reset"
  reset_all();
end;

function drained() : boolean;
begin
  return forall i : 1 .. 4 do s[i].op != OP_LOOKUP end;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- The ruleset draws the inputs of the cycle: a request dispatched (the PTE
-- was written just before), a hart request missing the L1, the walker
-- reading the PTE, offering its fill, and finishing its purge. Everything
-- else is synchronous, so one firing is one clock edge.

ruleset dispatch : boolean; hart : boolean; read : boolean;
        offer : boolean; purge : boolean do
  rule "cycle"
    (dispatch -> req = Q_NONE) &
    (hart -> l1_miss = L_IDLE & !l1_valid & !hold & !l1_req) &
    (read -> mshr = H_WALK) &
    (offer -> mshr = H_READ | mshr = H_RETRY) &
    (purge -> req = Q_QUEUED & !walker_done)
  ==>
  var grant : op_t;
      next  : array [1 .. 4] of stage_t;
  begin
    -- L1 takes the answer registered by S4 last cycle
    if l1_ans then
      switch l1_miss
      case L_OUT:
        if l1_ans_ok then
          l1_valid := true;
          l1_ver   := l1_ans_ver;
          l1_miss  := L_IDLE;
        else
          l1_miss := L_REASK;
        end;
      case L_STALE:
        l1_miss := L_REASK;
      else
        error "L1 answer without an outstanding miss";
      end;
      l1_ans := false;
      undefine l1_ans_ver;
      undefine l1_ans_ok;
    end;

    -- S1 arbitration: purge probe, then fill, then lookup. A fill about to
    -- enter S4 takes the RAM port there, so nothing is granted behind it.
    grant := OP_NONE;
    if !(FIX_FILL_BUBBLE & s[3].op = OP_FILL) then
      if agent = A_APPLY & !l2_taken then
        grant := OP_PROBE;
      elsif offer then
        grant := OP_FILL;
      elsif l1_req & !hold then
        grant := OP_LOOKUP;
      end;
    end;

    -- Stages advance; the op in S1 reads the RAM at this edge
    next[4] := s[3];
    next[3] := s[2];
    next[2] := s[1];
    if s[1].op != OP_NONE then
      next[2].page := ram_page;
    end;
    next[1].op := grant;
    undefine next[1].page;
    undefine next[1].ver;
    undefine next[1].ok;
    if grant = OP_FILL then
      next[1].ok := mshr = H_READ;
      if mshr = H_READ then
        next[1].ver := walk_ver;
      end;
      mshr := H_FILL;
      undefine walk_ver;
    end;
    if grant = OP_LOOKUP then
      l1_req := false;
    end;
    if grant = OP_PROBE then
      l2_taken := true;
    end;

    -- S4 selects and writes at this edge, testing the stale bit here
    switch s[4].op
    case OP_LOOKUP:
      if s[4].page & l2_valid then
        l1_ans     := true;
        l1_ans_ok  := true;
        l1_ans_ver := ram_ver;
      elsif mshr = H_FREE then
        mshr       := H_NEED;
        mshr_stale := false;
      end;
    case OP_FILL:
      if mshr != H_FILL then
        error "fill without a walking MSHR";
      end;
      l1_ans := true;
      if mshr_stale | !s[4].ok then
        l1_ans_ok := false;
      else
        ram_page   := true;
        ram_ver    := s[4].ver;
        l2_valid   := true;
        l1_ans_ok  := true;
        l1_ans_ver := s[4].ver;
      end;
      mshr := H_FREE;
      mshr_stale := false;
    case OP_PROBE:
      if s[4].page then
        l2_valid := false;
      end;
      l2_done := true;
    else
    end;
    s := next;

    -- Walker: walk request, PTE read, purge port
    if read then
      walk_ver := pte;
      mshr     := H_READ;
    end;
    if mshr = H_NEED & !hold then
      mshr := H_WALK;
    end;
    if purge then
      walker_done := true;
      if mshr = H_WALK | mshr = H_READ then
        mshr := H_RETRY;
        undefine walk_ver;
      end;
    end;

    -- Epoch bump registered last cycle
    if bump then
      if mshr != H_FREE then
        mshr_stale := true;
      end;
      if l1_miss = L_OUT then
        l1_miss := L_STALE;
      end;
    end;

    -- L1 purge compare over two cycles
    if l1_stage = 1 then
      l1_stage := 2;
    elsif l1_stage = 2 then
      l1_valid := false;
      undefine l1_ver;
      l1_done  := true;
      l1_stage := 0;
    end;

    -- L1 miss asks again after the hold
    if l1_miss = L_REASK & !hold & !l1_ans then
      l1_miss := L_OUT;
      l1_req  := true;
    end;

    -- Agent
    bump := false;
    switch agent
    case A_IDLE:
      if req = Q_QUEUED then
        hold  := true;
        bump  := FIX_EPOCH_AT_OPEN;
        marked := FIX_EPOCH_AT_OPEN;
        agent := A_DRAIN;
      end;
    case A_DRAIN:
      if drained() then
        agent    := A_APPLY;
        l1_stage := 1;
      end;
    case A_APPLY:
      if l2_taken then
        agent := A_WAIT;
      end;
    case A_WAIT:
      if l2_done & !marked then
        bump         := true;
        marked := true;
      end;
      if l2_done & l1_done & !FIX_RELEASE then
        hold := false;
      end;
      if l2_done & l1_done & walker_done & marked & !bump then
        req   := Q_ACKED;
        agent := A_ACKED;
        hold  := false;
      end;
    else
    end;

    if dispatch then
      pte := 1;
      req := Q_QUEUED;
    end;

    if hart then
      l1_miss := L_OUT;
      l1_req  := true;
    end;
  end;
end;

rule "settled"
  req = Q_ACKED & mshr = H_FREE & !l1_ans & l1_miss != L_OUT & l1_miss != L_STALE &
  forall i : 1 .. 4 do s[i].op = OP_NONE end
==>
begin
  reset_all();
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "no old translation after the ack"
  req = Q_ACKED ->
  !(l1_valid & l1_ver = 0) & !(l2_valid & ram_page & ram_ver = 0);

invariant "hold during the purge"
  agent = A_APPLY | (agent = A_WAIT & !(l2_done & l1_done)) -> hold;
