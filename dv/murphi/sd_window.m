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
  FIX_SCOPE_SIZE    : true;   -- result dropped at or above the smallest overlap

-- The request holds one single-page ADDR action for page A. Page B lies in
-- the same 2 MiB page. Before the request B's leaf is either its own 4 KiB
-- page or the 2 MiB page that holds A, and in the second case the request's
-- PTE change moves B as well. The walker ends no walk for an ADDR action, so
-- the slice decides from each MSHR's marks whether a result may be used.

type
  op_t     : enum {OP_NONE, OP_LOOKUP, OP_FILL, OP_PROBE};
  agent_t  : enum {A_IDLE, A_DRAIN, A_APPLY, A_WAIT, A_ACKED};
  mshr_t   : enum {H_FREE, H_NEED, H_WALK, H_READ, H_FILL};
  l1miss_t : enum {L_IDLE, L_OUT, L_STALE, L_REASK};
  req_t    : enum {Q_NONE, Q_QUEUED, Q_ACKED};

  stage_t : record
    op   : op_t;
    ver  : 0 .. 1;     -- fill data
    page : boolean;    -- RAM read at S2 held the page
    b    : boolean;    -- fill of page B
    big  : boolean;    -- B's fill is a 2 MiB page
    bbig : boolean;    -- RAM read at S2 held a 2 MiB page of B
  end;

  -- Window marks of one MSHR
  marks_t : record
    stale  : boolean;  -- result dropped
    open   : boolean;  -- valid at the bump, window not yet ended
    ranged : boolean;  -- an ADDR action of the window was compared
    scoped : boolean;  -- some page of the result can overlap the action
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
  walk_ver   : 0 .. 1;
  m1         : marks_t;

  -- Page B: its table shape, one MSHR, its walk and one L2 entry
  b_big      : boolean;
  mshr_b     : mshr_t;
  mb         : marks_t;
  walk_b_ver : 0 .. 1;
  walk_b_big : boolean;
  met_window : boolean;   -- B's walk was out at the bump
  b_valid    : boolean;
  b_ver      : 0 .. 1;
  b_size_big : boolean;
  b_kept     : boolean;   -- a walk out at the bump filled B after the ack
  compare    : boolean;   -- action taken by the slice, compared next cycle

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
  undefine s[i].b;
  undefine s[i].big;
  undefine s[i].bbig;
end;

procedure clear_marks(var m : marks_t);
begin
  m.stale  := false;
  m.open   := false;
  m.ranged := false;
  m.scoped := false;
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
    undefine walk_ver;
  clear_marks(m1);
  mshr_b      := H_FREE;
  clear_marks(mb);
  undefine walk_b_ver;
  undefine walk_b_big;
  met_window  := false;
  b_valid     := false;
  undefine b_ver;
  undefine b_size_big;
  b_kept      := false;
  compare     := false;
  l1_valid    := false;
  undefine l1_ver;
  l1_miss     := L_IDLE;
  l1_req      := false;
  l1_ans      := false;
  undefine l1_ans_ver;
  undefine l1_ans_ok;
end;

ruleset shape : boolean do
  startstate "reset"
    reset_all();
    b_big := shape;
  end;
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

procedure bump_marks(var m : marks_t);
begin
  m.stale := true;
  if !m.open then
    m.ranged := false;
    m.scoped := false;
  end;
  m.open := true;
end;

-- The window ends once the hold has fallen and the action is compared. A
-- window of ADDR actions leaves only the scope mark.
procedure end_window(var m : marks_t; held : boolean; comparing : boolean);
begin
  if m.open & !held & !comparing then
    m.open := false;
    if m.ranged then
      m.stale := false;
    end;
  end;
end;

ruleset dispatch : boolean; hart : boolean; read : boolean;
        offer : boolean; purge : boolean; hart_b : boolean;
        read_b : boolean; offer_b : boolean do
  rule "cycle"
    (dispatch -> req = Q_NONE) &
    (hart -> l1_miss = L_IDLE & !l1_valid & !hold & !l1_req) &
    (read -> mshr = H_WALK) &
    (offer -> mshr = H_READ) &
    (purge -> req = Q_QUEUED & !walker_done) &
    (hart_b -> mshr_b = H_FREE & !b_valid & !hold) &
    (read_b -> mshr_b = H_WALK) &
    (offer_b -> mshr_b = H_READ)
  ==>
  var grant  : op_t;
      fill_b : boolean;
      drop   : boolean;
      held   : boolean;
      cmp    : boolean;
      next   : array [1 .. 4] of stage_t;
  begin
    held := hold;
    cmp  := compare;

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
    fill_b := false;
    if !(FIX_FILL_BUBBLE & s[3].op = OP_FILL) then
      if agent = A_APPLY & !l2_taken then
        grant := OP_PROBE;
      elsif offer then
        grant := OP_FILL;
      elsif offer_b then
        grant  := OP_FILL;
        fill_b := true;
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
      next[2].bbig := b_valid & b_size_big;
    end;
    next[1].op := grant;
    undefine next[1].page;
    undefine next[1].ver;
    undefine next[1].b;
    undefine next[1].big;
    undefine next[1].bbig;
    if grant = OP_FILL then
      next[1].b := fill_b;
      if fill_b then
        next[1].ver := walk_b_ver;
        next[1].big := walk_b_big;
        mshr_b := H_FILL;
        undefine walk_b_ver;
        undefine walk_b_big;
      else
        next[1].ver := walk_ver;
        mshr := H_FILL;
        undefine walk_ver;
      end;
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
        mshr := H_NEED;
        clear_marks(m1);
      end;
    case OP_FILL:
      if s[4].b then
        -- B's page holds A only when it is a 2 MiB page
        if mshr_b != H_FILL then
          error "fill of B without a walking MSHR";
        end;
        drop := mb.stale | (mb.scoped & s[4].big);
        if !drop then
          b_valid    := true;
          b_ver      := s[4].ver;
          b_size_big := s[4].big;
          if met_window then
            b_kept := true;
          end;
        end;
        mshr_b := H_FREE;
        clear_marks(mb);
        met_window := false;
      else
        -- A's own 4 KiB page overlaps the action, so any scope drops it
        if mshr != H_FILL then
          error "fill without a walking MSHR";
        end;
        l1_ans := true;
        if m1.stale | m1.scoped then
          l1_ans_ok := false;
        else
          ram_page   := true;
          ram_ver    := s[4].ver;
          l2_valid   := true;
          l1_ans_ok  := true;
          l1_ans_ver := s[4].ver;
        end;
        mshr := H_FREE;
        clear_marks(m1);
      end;
    case OP_PROBE:
      if s[4].page then
        l2_valid := false;
      end;
      if s[4].bbig then
        b_valid := false;
      end;
      l2_done := true;
    else
    end;
    s := next;

    -- Walker: walk requests, PTE reads, purge port. After the change B's
    -- leaf is a 4 KiB page of the new version if it was the 2 MiB page.
    if read then
      walk_ver := pte;
      mshr     := H_READ;
    end;
    if read_b then
      walk_b_big := b_big & pte = 0;
      walk_b_ver := b_big ? pte : 0;
      mshr_b     := H_READ;
    end;
    if mshr = H_NEED & !hold then
      mshr := H_WALK;
    end;
    if mshr_b = H_NEED & !hold then
      mshr_b := H_WALK;
    end;
    if purge then
      walker_done := true;
    end;

    -- Scope compare of the action taken by the slice last cycle
    if compare then
      if m1.open then
        m1.ranged := true;
        m1.scoped := true;
      end;
      if mb.open then
        mb.ranged := true;
        mb.scoped := FIX_SCOPE_SIZE;
      end;
    end;
    compare := grant = OP_PROBE;

    -- Epoch bump registered last cycle
    if bump then
      if mshr != H_FREE then
        bump_marks(m1);
      end;
      if mshr_b != H_FREE then
        bump_marks(mb);
        met_window := mshr_b = H_WALK | mshr_b = H_READ;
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

    if hart_b then
      mshr_b := H_NEED;
      clear_marks(mb);
    end;

    -- Window end, from the hold and compare registers of this cycle
    end_window(m1, held, cmp);
    end_window(mb, held, cmp);
  end;
end;

rule "settled"
  req = Q_ACKED & mshr = H_FREE & mshr_b = H_FREE & !compare & !l1_ans &
  l1_miss != L_OUT & l1_miss != L_STALE &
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

invariant "no old 2 MiB page over A after the ack"
  req = Q_ACKED -> !(b_valid & b_size_big & b_ver = 0);

invariant "walk of B read by its own MSHR only"
  (mshr_b = H_READ) = !isundefined(walk_b_big);

cover "walk of B out at the window fills after it"
  b_kept;

invariant "hold during the purge"
  agent = A_APPLY | (agent = A_WAIT & !(l2_done & l1_done)) -> hold;
