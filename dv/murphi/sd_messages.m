-- =============================================================================
-- sd_messages.m : shootdown messages of one cluster
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and protocol options
-- -----------------------------------------------------------------------------
-- Each FIX_ constant switches one rule of the protocol. All are true in the
-- shipped model; setting one false reproduces the case that rule closes.

const
  HARTS       : 3;
  INITS       : 2;
  QDEPTH      : 2;      -- agent action FIFO, credits of each agent
  WQDEPTH     : 1;      -- walker purge queue, credits of the walker
  STALE_LIMIT : 1;      -- 2 in the design; 1 lets two requests reach it
  TOGGLES     : 2;      -- online bit changes in one run, all harts
  MISSES      : 2;      -- new misses in one run, all harts
  EVENTS      : 3;      -- new misses and online bit changes together

  FIX_EPOCH     : true;   -- window bumps the walk epoch before applying
  FIX_KILL      : true;   -- walker purge ends walks of the targeted harts
  FIX_FILLRIGHT : true;   -- walker purge withdraws walk-cache fill rights
  FIX_EFFECTIVE : true;   -- dispatch samples offline_o, not the online bit
  FIX_DISCARD   : true;   -- an agent going offline accepts and discards
  FIX_STARVE    : true;   -- a starving miss holds off the next window
  FIX_CLOSE     : true;   -- going offline closes the hart port only
  FIX_COMEBACK  : true;   -- coming online waits for the walker
  FIX_SNAPSHOT  : true;   -- last_dseq counts a request once its mask is taken
  FIX_RELEASE   : true;   -- window holds until its requests are acked
  FIX_OFF_HOLD  : true;   -- going offline keeps an open window's hold
  FIX_CREDIT    : true;   -- dispatch by credits, not by the registered room
  FIX_SNAP_STAGE: true;   -- snapshot waits for last_dseq to pass the stage
  FIX_JOIN_RIGHT: true;   -- a miss joins only a walk that holds its fill right
  FIX_JOIN_END  : true;   -- a purge that ends walks answers its joiners RETRY

type
  hart_t  : scalarset(HARTS);
  req_t   : scalarset(INITS);
  ver_t   : 0 .. INITS;
  dseq_t  : 0 .. INITS;
  count_t : 0 .. QDEPTH;
  wcount_t: 0 .. WQDEPTH;
  stale_t : 0 .. STALE_LIMIT;
  mask_t  : array [hart_t] of boolean;

  req_state_t : enum {R_IDLE, R_BUILD, R_QUEUED, R_SENDING, R_WAIT, R_DONE};
  mode_t      : enum {M_ON, M_GOING, M_OFF, M_WAIT, M_COMING};
  window_t    : enum {W_NONE, W_APPLY};
  entry_t     : enum {E_WAIT, E_APPLIED, E_DISCARD};
  miss_t      : enum {S_IDLE, S_OUT, S_STALE, S_REASK};
  walk_t      : enum {K_NONE, K_RUN, K_READ, K_JOIN, K_SEND};

  request_t : record
    state  : req_state_t;
    target : mask_t;     -- targets named by the doorbell
    live   : mask_t;     -- targets sent to agents at dispatch
    acked  : mask_t;
    ver    : ver_t;      -- PTE version written before the doorbell
    dseq   : dseq_t;
  end;

  slot_t : record
    req     : req_t;
    state   : entry_t;
    inwin   : boolean;
  end;

  agent_t : record
    online  : boolean;   -- online_i
    mode    : mode_t;
    snap    : dseq_t;
    window  : window_t;
    count   : count_t;
    queue   : array [0 .. QDEPTH - 1] of slot_t;
    credit  : count_t;   -- held by the distributor
  end;

  hart_state_t : record
    valid  : boolean;    -- translation of the page held by the hart
    ver    : ver_t;
    miss   : miss_t;
    marks  : stale_t;
    walk   : walk_t;     -- own walk, or a join record (JOIN, SEND)
    wver   : ver_t;
    wright : boolean;    -- walk may fill the walk cache
    host   : hart_t;     -- walk that a join record waits on
  end;

var
  pte       : ver_t;
  toggles   : 0 .. TOGGLES;
  misses    : 0 .. MISSES;
  wc_valid  : boolean;   -- one walk-cache entry, shared by every hart
  wc_ver    : ver_t;
  req       : array [req_t] of request_t;
  order     : array [0 .. INITS - 1] of req_t;
  ordered   : 0 .. INITS;
  last_dseq : dseq_t;
  done_dseq : dseq_t;
  wq        : array [0 .. INITS - 1] of req_t;
  wq_count  : 0 .. WQDEPTH;
  wcredit   : wcount_t;

  -- Register stages between the distributor and the agents and walker.
  -- A stage moves in a step of its own, so its delay is any number of
  -- steps, and a stage holds every dispatch that has not yet arrived.
  --
  -- The returning stages (acks, credits and the walker's done number) are
  -- not kept apart. Each is read only by guards that its value can only
  -- enable (acked, credit > 0, dseq <= done), and each reader moves in a
  -- step of its own, so a late arrival is the same as a reader that waits.
  sq        : array [0 .. INITS - 1] of req_t;
  sq_count  : 0 .. INITS;
  last_view : dseq_t;    -- last_dseq as the agents see it

  agent     : array [hart_t] of agent_t;
  hart      : array [hart_t] of hart_state_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function hold(h : hart_t) : boolean;
begin
  if agent[h].window != W_NONE then
    return true;
  end;
  return !FIX_CLOSE & agent[h].mode != M_ON;
end;

function closed(h : hart_t) : boolean;
begin
  return agent[h].mode != M_ON | hold(h);
end;

-- Traffic and online changes stop once every request has completed, since
-- nothing is checked after that.
function running() : boolean;
begin
  return exists r : req_t do req[r].state != R_DONE end;
end;

function starving(h : hart_t) : boolean;
begin
  return hart[h].miss != S_IDLE & hart[h].marks = STALE_LIMIT;
end;

function busy(h : hart_t) : boolean;
begin
  return hart[h].miss != S_IDLE;
end;

function may_miss() : boolean;
begin
  return misses < MISSES & misses + toggles < EVENTS;
end;

function waiting_in_window(h : hart_t) : boolean;
begin
  for i : 0 .. QDEPTH - 1 do
    if i < agent[h].count then
      if agent[h].queue[i].state = E_WAIT & agent[h].queue[i].inwin then
        return true;
      end;
    end;
  end;
  return false;
end;

function admitted(h : hart_t) : boolean;
begin
  for i : 0 .. QDEPTH - 1 do
    if i < agent[h].count then
      if agent[h].queue[i].inwin then
        return true;
      end;
    end;
  end;
  return false;
end;

function waiting(h : hart_t) : boolean;
begin
  for i : 0 .. QDEPTH - 1 do
    if i < agent[h].count then
      if agent[h].queue[i].state = E_WAIT then
        return true;
      end;
    end;
  end;
  return false;
end;

function staged(h : hart_t) : count_t;
var n : count_t;
begin
  n := 0;
  for i : 0 .. INITS - 1 do
    if i < sq_count then
      if req[sq[i]].live[h] & n < QDEPTH then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

procedure pop(h : hart_t);
begin
  for i : 0 .. QDEPTH - 2 do
    if i + 1 < agent[h].count then
      agent[h].queue[i] := agent[h].queue[i + 1];
    end;
  end;
  agent[h].count := agent[h].count - 1;
  undefine agent[h].queue[agent[h].count];
end;

procedure go_offline(h : hart_t);
begin
  agent[h].mode := M_GOING;
  undefine agent[h].snap;
  if !FIX_OFF_HOLD then
    agent[h].window := W_NONE;
  end;
  for i : 0 .. QDEPTH - 1 do
    if i < agent[h].count then
      if agent[h].queue[i].state = E_WAIT then
        agent[h].queue[i].state := E_DISCARD;
        agent[h].queue[i].inwin := false;
      end;
    end;
  end;
end;

-- With the snapshot waiting for the stage, it is taken as offline_o falls.
-- A later snapshot holds a number no smaller, so it only delays the ports,
-- and WAIT and COMING are alike to every other rule.
procedure come_online(h : hart_t);
begin
  agent[h].mode := M_WAIT;
  if FIX_SNAP_STAGE then
    agent[h].snap := last_view;
    agent[h].mode := M_COMING;
  end;
end;

-- Once dispatch reads offline_o, only the agent reads the online bit, so
-- the agent follows a change of the bit in the same step. A step between
-- the change and the agent's reaction reads nothing the change writes.
-- Where the last request completes in between, the queues are empty and
-- no request is left to dispatch. With the hold kept apart from the mode,
-- no rule from there tells a hart going offline from one that is on, nor
-- an offline hart from one coming back.
procedure follow_online(h : hart_t);
begin
  if !agent[h].online &
     (agent[h].mode = M_ON | agent[h].mode = M_WAIT | agent[h].mode = M_COMING) then
    go_offline(h);
  elsif agent[h].online & agent[h].mode = M_OFF then
    come_online(h);
  end;
end;

-- ---------------------------------------------------------------------------
-- Steps taken at once
-- ---------------------------------------------------------------------------
-- An ack and the opening of the ports are taken in the step that enables
-- them. Neither disables any other rule, and no invariant tells an early
-- ack from a late one or COMING from ON, so taking them early only lets
-- their readers (completion, the window's close, dispatch credits, the
-- hart's misses) move earlier, which those can decline. The rules stay
-- for any other enabling step. Without credits, dispatch and the stage
-- read the room in the FIFO, so acks keep a step of their own there.
--
-- A completion is taken at once too. Its only other reader is running(),
-- so the last completion stops traffic early. Once every request is acked
-- and finished by the walker, the walk cache holds nothing older than the
-- last PTE write, which the invariant checks in that state, and a walk
-- that still holds its fill right began after the last purge. A new miss
-- then reads nothing old, joined or not, and an online change only flushes
-- or returns a hart that holds nothing. Walks already in flight still
-- answer.

function ackable(h : hart_t) : boolean;
begin
  return agent[h].count > 0 &
         req[agent[h].queue[0].req].dseq <= done_dseq &
         (agent[h].queue[0].state = E_APPLIED |
          (agent[h].queue[0].state = E_DISCARD & agent[h].mode != M_GOING));
end;

function openable(h : hart_t) : boolean;
begin
  return agent[h].mode = M_COMING & (!FIX_COMEBACK | agent[h].snap <= done_dseq);
end;

procedure ack(h : hart_t);
var r : req_t;
begin
  r := agent[h].queue[0].req;
  if req[r].state != R_WAIT then
    error "ack for a request that does not expect one";
  end;
  if !req[r].live[h] then
    error "ack for a request that does not expect one";
  end;
  if req[r].acked[h] then
    error "second ack from one hart";
  end;
  req[r].acked[h] := true;
  pop(h);
  agent[h].credit := agent[h].credit + 1;
end;

function completable(r : req_t) : boolean;
begin
  return req[r].state = R_WAIT & req[r].dseq <= done_dseq &
         forall h : hart_t do req[r].acked[h] = req[r].live[h] end;
end;

-- Only the targets and the version are checked after completion
procedure complete(r : req_t);
begin
  req[r].state := R_DONE;
  undefine req[r].live;
  undefine req[r].acked;
  undefine req[r].dseq;
end;

procedure settle();
begin
  for h : hart_t do
    for i : 0 .. QDEPTH - 1 do
      if FIX_CREDIT & ackable(h) then
        ack(h);
      end;
    end;
    if openable(h) then
      agent[h].mode := M_ON;
      undefine agent[h].snap;
    end;
  end;
  for r : req_t do
    if completable(r) then
      complete(r);
    end;
  end;
end;

procedure end_walk(h : hart_t);
begin
  hart[h].walk := K_NONE;
  undefine hart[h].wver;
  undefine hart[h].wright;
  undefine hart[h].host;
end;

procedure start_walk(h : hart_t);
begin
  hart[h].miss   := S_OUT;
  hart[h].walk   := K_RUN;
  hart[h].wright := true;
end;

-- ---------------------------------------------------------------------------
-- Walk join
-- ---------------------------------------------------------------------------
-- Every hart runs the same tables here, so every walk in flight equals a
-- new request. A join and a purge are separate steps, in either order.

function in_flight(a : hart_t) : boolean;
begin
  return hart[a].walk = K_RUN | hart[a].walk = K_READ;
end;

function joinable(h : hart_t; a : hart_t) : boolean;
begin
  return h != a & in_flight(a) & (!FIX_JOIN_RIGHT | hart[a].wright);
end;

function joins(h : hart_t; a : hart_t) : boolean;
begin
  if hart[h].walk = K_JOIN then
    return hart[h].host = a;
  end;
  return false;
end;

procedure join_walk(h : hart_t; a : hart_t);
begin
  hart[h].miss := S_OUT;
  hart[h].walk := K_JOIN;
  hart[h].host := a;
end;

-- The RETRY answer of an ended walk carries no data, so it is delivered in
-- the same step, to the walk's own hart and to each hart that joined it.
procedure retry_walk(h : hart_t);
begin
  hart[h].miss := S_REASK;
  end_walk(h);
end;

procedure kill_walk(a : hart_t);
begin
  for j : hart_t do
    if joins(j, a) then
      retry_walk(j);
    end;
  end;
  retry_walk(a);
end;

-- A leaf answer is tested against the miss's stale bit where it would be
-- written.
procedure answer(h : hart_t);
begin
  if hart[h].miss != S_OUT & hart[h].miss != S_STALE then
    error "walk answer without an outstanding miss";
  end;
  if hart[h].miss = S_STALE then
    hart[h].miss := S_REASK;
  else
    hart[h].valid := true;
    hart[h].ver   := hart[h].wver;
    hart[h].miss  := S_IDLE;
    hart[h].marks := 0;
  end;
  end_walk(h);
end;

-- With the snapshot waiting for the stage, the stage is read only when it
-- equals last_dseq, so it moves in the same step. Without that rule the
-- stage lags by a step of its own.
procedure snap_view();
begin
  if FIX_SNAP_STAGE then
    last_view := last_dseq;
  end;
end;

procedure reset_all();
begin
  pte       := 0;
  toggles   := 0;
  misses    := 0;
  wc_valid  := false;
  undefine wc_ver;
  ordered   := 0;
  undefine order;
  last_dseq := 0;
  done_dseq := 0;
  wq_count  := 0;
  undefine wq;
  wcredit   := WQDEPTH;
  sq_count  := 0;
  undefine sq;
  last_view := 0;
  for r : req_t do
    undefine req[r];
    req[r].state := R_IDLE;
  end;
  for h : hart_t do
    undefine agent[h];
    agent[h].online  := true;
    agent[h].mode    := M_ON;
    agent[h].window  := W_NONE;
    agent[h].count   := 0;
    agent[h].credit  := QDEPTH;
    undefine hart[h];
    hart[h].valid := false;
    hart[h].miss  := S_IDLE;
    hart[h].marks := 0;
    hart[h].walk  := K_NONE;
  end;
end;

startstate "reset"
  reset_all();
end;

-- -----------------------------------------------------------------------------
-- Software: write the PTE, then ring the doorbell
-- -----------------------------------------------------------------------------

-- The doorbell is built one target at a time, so the harts stay symmetric.
-- Nothing else moves while it is built. A step taken between the PTE write
-- and the doorbell reads nothing that the doorbell writes, so it can as
-- well be taken after the doorbell, and only the new PTE matters to it.

function quiet() : boolean;
begin
  return forall q : req_t do req[q].state != R_BUILD end;
end;

ruleset r : req_t do
  rule "write PTE"
    req[r].state = R_IDLE & quiet()
  ==>
  begin
    pte := pte + 1;
    req[r].ver := pte;
    for h : hart_t do
      req[r].target[h] := false;
      req[r].acked[h]  := false;
    end;
    req[r].state := R_BUILD;
  end;

  ruleset h : hart_t do
    rule "name target"
      req[r].state = R_BUILD & !req[r].target[h]
    ==>
    begin
      req[r].target[h] := true;
    end;
  end;

  rule "doorbell"
    req[r].state = R_BUILD & exists h : hart_t do req[r].target[h] end
  ==>
  begin
    req[r].state := R_QUEUED;
    order[ordered] := r;
    ordered := ordered + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Distributor
-- -----------------------------------------------------------------------------

rule "dispatch select"
  quiet() &
  ordered > 0 & req[order[0]].state = R_QUEUED &
  forall r : req_t do req[r].state != R_SENDING end
==>
var r : req_t;
begin
  r := order[0];
  for h : hart_t do
    if FIX_EFFECTIVE then
      req[r].live[h] := req[r].target[h] & agent[h].mode != M_OFF;
    else
      req[r].live[h] := req[r].target[h] & agent[h].online;
    end;
  end;
  if FIX_SNAPSHOT then
    last_dseq := last_dseq + 1;
    req[r].dseq := last_dseq;
  end;
  snap_view();
  req[r].state := R_SENDING;
end;

-- The transfer needs a credit of every live target and of the walker. It
-- puts the action into the dispatch stage, which delivers it to all of them
-- in one step.
function room(h : hart_t) : boolean;
begin
  if FIX_CREDIT then
    return agent[h].credit > 0;
  end;
  return agent[h].count < QDEPTH;
end;

function walker_room() : boolean;
begin
  if FIX_CREDIT then
    return wcredit > 0;
  end;
  return wq_count < WQDEPTH;
end;

rule "dispatch transfer"
  quiet() &
  ordered > 0 & req[order[0]].state = R_SENDING & walker_room() &
  forall h : hart_t do
    !req[order[0]].live[h] |
    (room(h) & (FIX_DISCARD | agent[h].mode = M_ON | agent[h].mode = M_WAIT |
                agent[h].mode = M_COMING))
  end
==>
var r : req_t;
begin
  r := order[0];
  if !FIX_SNAPSHOT then
    last_dseq := last_dseq + 1;
    req[r].dseq := last_dseq;
  end;
  snap_view();
  for h : hart_t do
    if req[r].live[h] & agent[h].credit > 0 then
      agent[h].credit := agent[h].credit - 1;
    end;
  end;
  if wcredit > 0 then
    wcredit := wcredit - 1;
  end;
  sq[sq_count] := r;
  sq_count := sq_count + 1;
  req[r].state := R_WAIT;
  for i : 0 .. INITS - 2 do
    if i + 1 < ordered then
      order[i] := order[i + 1];
    end;
  end;
  ordered := ordered - 1;
  undefine order[ordered];
end;

rule "dispatch stage"
  quiet() &
  sq_count > 0
==>
var r : req_t;
    n : count_t;
begin
  r := sq[0];
  for h : hart_t do
    if req[r].live[h] then
      if agent[h].count = QDEPTH then
        error "action reaches a full agent FIFO";
      end;
      n := agent[h].count;
      agent[h].queue[n].req := r;
      if agent[h].mode = M_ON | agent[h].mode = M_WAIT | agent[h].mode = M_COMING then
        agent[h].queue[n].state := E_WAIT;
        agent[h].queue[n].inwin := agent[h].window != W_NONE;
      else
        agent[h].queue[n].state   := E_DISCARD;
        agent[h].queue[n].inwin   := false;
      end;
      agent[h].count := n + 1;
    end;
  end;
  if wq_count = WQDEPTH then
    error "action reaches a full walker purge queue";
  end;
  wq[wq_count] := r;
  wq_count := wq_count + 1;
  for i : 0 .. INITS - 2 do
    if i + 1 < sq_count then
      sq[i] := sq[i + 1];
    end;
  end;
  sq_count := sq_count - 1;
  undefine sq[sq_count];
end;

rule "last_dseq stage"
  quiet() &
  last_view != last_dseq
==>
begin
  last_view := last_dseq;
end;

ruleset r : req_t do
  rule "complete"
    quiet() &
    completable(r)
  ==>
  begin
    complete(r);
  end;
end;

-- -----------------------------------------------------------------------------
-- Walker purge port and walks
-- -----------------------------------------------------------------------------

rule "walker purge"
  quiet() &
  wq_count > 0
==>
var r : req_t;
begin
  r := wq[0];
  wc_valid := false;
  undefine wc_ver;
  for h : hart_t do
    if in_flight(h) then
      if FIX_FILLRIGHT then
        hart[h].wright := false;
      end;
      if FIX_KILL & req[r].target[h] then
        kill_walk(h);
      end;
    end;
  end;

  -- Join records of targeted harts
  for h : hart_t do
    if hart[h].walk = K_JOIN | hart[h].walk = K_SEND then
      if FIX_KILL & FIX_JOIN_END & req[r].target[h] then
        retry_walk(h);
      end;
    end;
  end;
  done_dseq := req[r].dseq;
  for i : 0 .. INITS - 2 do
    if i + 1 < wq_count then
      wq[i] := wq[i + 1];
    end;
  end;
  wq_count := wq_count - 1;
  undefine wq[wq_count];
  wcredit := wcredit + 1;
  settle();
end;

ruleset h : hart_t do
  rule "walk reads PTE"
    quiet() &
    hart[h].walk = K_RUN
  ==>
  begin
    if wc_valid then
      hart[h].wver := wc_ver;
    else
      hart[h].wver := pte;
    end;
    hart[h].walk := K_READ;
  end;

  -- The walk result returns to the slice in one step. Each joined result
  -- waits in the slot for its hart's credit and leaves in a step of its own.
  rule "walk answers"
    quiet() &
    hart[h].walk = K_READ
  ==>
  begin
    if hart[h].wright then
      wc_valid := true;
      wc_ver   := hart[h].wver;
    end;
    for j : hart_t do
      if joins(j, h) then
        hart[j].walk := K_SEND;
        hart[j].wver := hart[h].wver;
      end;
    end;
    answer(h);
  end;

  rule "joined result answers"
    quiet() &
    hart[h].walk = K_SEND
  ==>
  begin
    answer(h);
  end;

-- ---------------------------------------------------------------------------
-- Hart traffic
-- ---------------------------------------------------------------------------

  rule "hart misses"
    quiet() &
    running() & !closed(h) & !hart[h].valid & hart[h].miss = S_IDLE &
    may_miss()
  ==>
  begin
    misses := misses + 1;
    start_walk(h);
  end;

  rule "stale miss asks again"
    quiet() &
    hart[h].miss = S_REASK & !hold(h)
  ==>
  begin
    start_walk(h);
  end;

  -- Joining is a choice, so that walking alone beside the walk is explored
  ruleset a : hart_t do
    rule "hart misses and joins a walk"
      quiet() &
      running() & !closed(h) & !hart[h].valid & hart[h].miss = S_IDLE &
      may_miss() & joinable(h, a)
    ==>
    begin
      misses := misses + 1;
      join_walk(h, a);
    end;

    rule "stale miss joins a walk"
      quiet() &
      hart[h].miss = S_REASK & !hold(h) & joinable(h, a)
    ==>
    begin
      join_walk(h, a);
    end;
  end;

  rule "online bit toggles"
    quiet() &
    running() & toggles < TOGGLES & misses + toggles < EVENTS
  ==>
  begin
    agent[h].online := !agent[h].online;
    toggles := toggles + 1;
    if FIX_EFFECTIVE & FIX_CLOSE then
      follow_online(h);
    end;
    settle();
  end;

-- ---------------------------------------------------------------------------
-- Agent: quiesce window
-- ---------------------------------------------------------------------------

  rule "window opens"
    quiet() &
    (agent[h].mode = M_ON | agent[h].mode = M_WAIT | agent[h].mode = M_COMING) &
    agent[h].window = W_NONE & waiting(h) &
    !(FIX_STARVE & starving(h))
  ==>
  begin
    agent[h].window := W_APPLY;
    for i : 0 .. QDEPTH - 1 do
      if i < agent[h].count then
        if agent[h].queue[i].state = E_WAIT then
          agent[h].queue[i].inwin := true;
        end;
      end;
    end;
    -- Drain is a pipeline matter and is left to the window model.
    if FIX_EPOCH & hart[h].miss = S_OUT then
      hart[h].miss := S_STALE;
      if hart[h].marks < STALE_LIMIT then
        hart[h].marks := hart[h].marks + 1;
      end;
    end;
  end;

  rule "action applied"
    quiet() &
    agent[h].window = W_APPLY & waiting_in_window(h)
  ==>
  var done : boolean;
  begin
    done := false;
    for i : 0 .. QDEPTH - 1 do
      if !done & i < agent[h].count then
        if agent[h].queue[i].state = E_WAIT then
          if !agent[h].queue[i].inwin then
            error "window applies an entry it did not admit";
          end;
          agent[h].queue[i].state := E_APPLIED;
          done := true;
        end;
      end;
    end;
    hart[h].valid := false;
    undefine hart[h].ver;
    settle();
  end;

  rule "window closes"
    quiet() &
    agent[h].window = W_APPLY &
    (FIX_RELEASE -> !admitted(h)) & !waiting_in_window(h)
  ==>
  begin
    agent[h].window := W_NONE;
  end;

-- ---------------------------------------------------------------------------
-- Agent: acks in dispatch order
-- ---------------------------------------------------------------------------

  rule "ack"
    quiet() &
    ackable(h)
  ==>
  begin
    ack(h);
    settle();
  end;

-- ---------------------------------------------------------------------------
-- Agent: offline and online
-- ---------------------------------------------------------------------------

  -- Actions are applied in one step here, so the action being applied is
  -- always finished when the online bit is seen low. An open window keeps
  -- the hold until the requests it applied are acked.
  rule "going offline"
    quiet() &
    (agent[h].mode = M_ON | agent[h].mode = M_WAIT | agent[h].mode = M_COMING) &
    !agent[h].online
  ==>
  begin
    go_offline(h);
  end;

  rule "flush"
    quiet() &
    agent[h].mode = M_GOING & !busy(h)
  ==>
  begin
    if hart[h].walk != K_NONE then
      error "flush with a walk outstanding";
    end;
    hart[h].valid := false;
    undefine hart[h].ver;
    hart[h].marks := 0;
    agent[h].mode := M_OFF;
    settle();
  end;

  -- offline_o falls here. The snapshot reads last_dseq through the
  -- stage, so it waits until the stage holds every request whose mask was
  -- taken before this step.
  rule "coming online"
    quiet() &
    agent[h].mode = M_OFF & agent[h].online
  ==>
  begin
    come_online(h);
    settle();
  end;

  rule "snapshot"
    quiet() &
    agent[h].mode = M_WAIT & (!FIX_SNAP_STAGE | last_view = last_dseq)
  ==>
  begin
    agent[h].snap := last_view;
    agent[h].mode := M_COMING;
    settle();
  end;

  rule "ports open"
    quiet() &
    openable(h)
  ==>
  begin
    agent[h].mode := M_ON;
    undefine agent[h].snap;
  end;
end;

-- -----------------------------------------------------------------------------
-- End of a run
-- -----------------------------------------------------------------------------
-- Deadlock is checked by stuttering, so a run that has settled starts again.

rule "settled"
  forall r : req_t do req[r].state = R_DONE end & sq_count = 0 & wq_count = 0 &
  last_view = last_dseq &
  forall h : hart_t do
    agent[h].count = 0 &
    agent[h].window = W_NONE & hart[h].walk = K_NONE &
    ((agent[h].mode = M_ON & hart[h].miss = S_IDLE) |
     (agent[h].mode = M_OFF & !agent[h].online))
  end
==>
begin
  reset_all();
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "no stale translation after completion"
  forall r : req_t do
    req[r].state = R_DONE ->
    forall h : hart_t do
      req[r].target[h] & hart[h].valid -> hart[h].ver >= req[r].ver
    end
  end;

invariant "no stale walk-cache entry after completion"
  forall r : req_t do
    req[r].state = R_DONE & wc_valid -> wc_ver >= req[r].ver
  end;

-- Completion needs acked = live, so the rule is checked while waiting
invariant "skipped only when offline at dispatch or discarded"
  forall r : req_t do
    req[r].state = R_WAIT ->
    forall h : hart_t do
      req[r].acked[h] -> req[r].live[h]
    end
  end;

invariant "a join waits on a walk in flight"
  forall h : hart_t do
    hart[h].walk = K_JOIN -> in_flight(hart[h].host)
  end;

invariant "offline hart holds nothing"
  forall h : hart_t do
    agent[h].mode = M_OFF -> !hart[h].valid & hart[h].walk = K_NONE
  end;

-- The credits hold only where dispatch uses them
invariant "credits of each agent are conserved"
  FIX_CREDIT ->
  forall h : hart_t do
    agent[h].credit + agent[h].count + staged(h) = QDEPTH
  end;

invariant "credits of the walker are conserved"
  FIX_CREDIT -> wcredit + wq_count + sq_count = WQDEPTH;
