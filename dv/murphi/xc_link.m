-- =============================================================================
-- xc_link.m : inter-cluster links, trackers, contexts and cluster reset
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
-- The run list beside this model sets the sizes and the cases each run must
-- reach. Each FIX_ constant switches one rule of the protocol. All are true
-- in the shipped model, and setting one false reproduces the case that rule
-- closes.

const
  CLUSTERS        : 2;
  REQS            : 2;       -- doorbells in one run, all clusters
  RESETS          : 2;       -- cluster resets in one run
  PER_CLUSTER     : 2;       -- resets of one cluster in one run
  RESET_CLUSTERS  : 1;       -- clusters that reset in one run
  TIMEOUTS        : 0;       -- request timeouts in one run

  TRACKERS        : 2;
  BODY            : 2;       -- flits after the head of a REQ (one action)
  REQ_ROOM        : 2;       -- flits in flight per cluster pair on the REQ channel
  ACK_ROOM        : 2;       -- flits in flight per cluster pair on the ACK channel
  ACK_QUEUE       : 1;       -- ACK queue entries of a cluster
  QUEUED_STEP     : true;    -- a received REQ waits for dispatch in its context

  FIX_GENERATION  : true;    -- HELLO_ACK taken only with the current generation
  FIX_CANCEL      : true;    -- a timeout that cancels a resend frees its tracker
  FIX_INTERLEAVE  : true;    -- ACK flits go between the flits of a REQ
  FIX_WAIT        : true;    -- a REQ waits for a busy context instead of a drop
  FIX_DRAIN       : true;    -- HELLO_ACK waits until the sender's contexts are free
  FIX_REHELLO     : true;    -- HELLO from a peer still to answer sends HELLO again
  FIX_HELLO_FIRST : true;    -- a HELLO sent again goes before later REQs

  -- Cases each run must reach, checked as cover properties
  SHOW_STACKED    : 0;       -- HELLOs of a cluster in flight when it resets again
  SHOW_BOTH       : false;   -- two clusters in reset at once
  SHOW_REHELLO    : false;   -- HELLO sent again to a peer still to answer
  SHOW_STALE      : false;   -- HELLO_ACK of an earlier generation ignored
  SHOW_WAIT       : false;   -- REQ waiting for its context at the channel head
  SHOW_LATE       : false;   -- timed-out request holding its tracker
  SHOW_CANCEL     : false;   -- timeout cancelling a resend not yet sent
  SHOW_TRACKERS   : false;   -- both trackers toward one peer held
  SHOW_BETWEEN    : false;   -- ACK flit sent inside a REQ message
  SHOW_AHEAD      : false;   -- HELLO taken while the peer's HELLO_ACK waits

  -- A cluster's generations in one run never wrap at this modulus
  GENS            : PER_CLUSTER + 1;

type
  cluster_t : scalarset(CLUSTERS);
  tracker_t : scalarset(TRACKERS);
  req_t     : scalarset(REQS);
  seq_t     : 0 .. REQS - 1;
  gen_t     : 0 .. GENS - 1;

  kind_t    : enum {F_REQ, F_BODY, F_HELLO, F_ACK, F_HELLO_ACK};
  mode_t    : enum {M_RUN, M_RESET};
  context_state_t : enum {X_FREE, X_RECV, X_QUEUED, X_DISPATCH};

  -- A request has one remote target. R_LATE holds its tracker after a
  -- timeout, and R_CANCELLED is a timeout that cancelled a resend.
  req_state_t : enum {R_IDLE, R_WAIT, R_SENT, R_RESEND, R_LATE, R_DONE,
                      R_TIMEOUT, R_CANCELLED, R_LOST};

  -- req is not in the flit, the checks read it
  flit_t : record
    kind    : kind_t;
    tracker : tracker_t;
    seq     : seq_t;
    gen     : gen_t;
    req     : req_t;
  end;

  req_channel_t : record
    count : 0 .. REQ_ROOM;
    flit  : array [0 .. REQ_ROOM - 1] of flit_t;
  end;

  ack_channel_t : record
    count : 0 .. ACK_ROOM;
    flit  : array [0 .. ACK_ROOM - 1] of flit_t;
  end;

  ack_entry_t : record
    dst  : cluster_t;
    flit : flit_t;
  end;

  tracker_state_t : record
    held : boolean;
    req  : req_t;
  end;

  context_t : record
    state : context_state_t;
    seq   : seq_t;
    mute  : boolean;      -- ACK suppressed by a HELLO during dispatch
    req   : req_t;
  end;

  peer_t : record
    ready      : boolean;   -- HELLO_ACK of the current generation taken
    hello      : boolean;   -- HELLO to send
    answer     : boolean;   -- HELLO_ACK owed
    answer_gen : gen_t;
    rx_open    : boolean;   -- REQ message being received
    rx_skip    : boolean;   -- REQ message being dropped
    rx_tracker : tracker_t;
    rx_left    : 0 .. BODY;
    trk        : array [tracker_t] of tracker_state_t;
    ctx        : array [tracker_t] of context_t;
  end;

  cluster_state_t : record
    mode      : mode_t;
    gen       : gen_t;
    seq       : 0 .. REQS;
    tx_open   : boolean;    -- REQ message being sent
    tx_dst    : cluster_t;
    tx_left   : 0 .. BODY;
    aq_count  : 0 .. ACK_QUEUE;
    aq        : array [0 .. ACK_QUEUE - 1] of ack_entry_t;
    peer      : array [cluster_t] of peer_t;
  end;

  request_t : record
    state  : req_state_t;
    origin : cluster_t;
    dst    : cluster_t;
    seq    : seq_t;
  end;

var
  resets      : 0 .. RESETS;
  resets_of   : array [cluster_t] of 0 .. PER_CLUSTER;
  timeouts    : 0 .. TIMEOUTS;
  cl          : array [cluster_t] of cluster_state_t;
  req         : array [req_t] of request_t;
  req_chan    : array [cluster_t] of array [cluster_t] of req_channel_t;
  ack_chan    : array [cluster_t] of array [cluster_t] of ack_channel_t;

-- -----------------------------------------------------------------------------
-- Channels
-- -----------------------------------------------------------------------------
-- A credit comes back in the step in which its flit leaves the channel, so
-- a transmitter's credits are the free room of the channel.

procedure push_req(s : cluster_t; d : cluster_t; f : flit_t);
begin
  if req_chan[s][d].count = REQ_ROOM then
    error "REQ channel overflow";
  end;
  req_chan[s][d].flit[req_chan[s][d].count] := f;
  req_chan[s][d].count := req_chan[s][d].count + 1;
end;

procedure pop_req(s : cluster_t; d : cluster_t);
begin
  for i : 0 .. REQ_ROOM - 1 do
    if i + 1 < req_chan[s][d].count then
      req_chan[s][d].flit[i] := req_chan[s][d].flit[i + 1];
    end;
  end;
  req_chan[s][d].count := req_chan[s][d].count - 1;
  undefine req_chan[s][d].flit[req_chan[s][d].count];
end;

procedure push_ack(s : cluster_t; d : cluster_t; f : flit_t);
begin
  if ack_chan[s][d].count = ACK_ROOM then
    error "ACK channel overflow";
  end;
  ack_chan[s][d].flit[ack_chan[s][d].count] := f;
  ack_chan[s][d].count := ack_chan[s][d].count + 1;
end;

procedure pop_ack(s : cluster_t; d : cluster_t);
begin
  for i : 0 .. ACK_ROOM - 1 do
    if i + 1 < ack_chan[s][d].count then
      ack_chan[s][d].flit[i] := ack_chan[s][d].flit[i + 1];
    end;
  end;
  ack_chan[s][d].count := ack_chan[s][d].count - 1;
  undefine ack_chan[s][d].flit[ack_chan[s][d].count];
end;

-- -----------------------------------------------------------------------------
-- ACK queue
-- -----------------------------------------------------------------------------

procedure queue_ack(c : cluster_t; d : cluster_t; f : flit_t);
begin
  if cl[c].aq_count = ACK_QUEUE then
    error "ACK queue overflow";
  end;
  cl[c].aq[cl[c].aq_count].dst  := d;
  cl[c].aq[cl[c].aq_count].flit := f;
  cl[c].aq_count := cl[c].aq_count + 1;
end;

procedure pop_queue(c : cluster_t);
begin
  for i : 0 .. ACK_QUEUE - 1 do
    if i + 1 < cl[c].aq_count then
      cl[c].aq[i] := cl[c].aq[i + 1];
    end;
  end;
  cl[c].aq_count := cl[c].aq_count - 1;
  undefine cl[c].aq[cl[c].aq_count];
end;

-- The head of the ACK queue can leave now
function ack_can_go(c : cluster_t) : boolean;
begin
  return cl[c].aq_count > 0 &
         ack_chan[c][cl[c].aq[0].dst].count < ACK_ROOM &
         (FIX_INTERLEAVE | !cl[c].tx_open);
end;

-- -----------------------------------------------------------------------------
-- State helpers
-- -----------------------------------------------------------------------------

procedure free_context(c : cluster_t; s : cluster_t; t : tracker_t);
begin
  undefine cl[c].peer[s].ctx[t];
  cl[c].peer[s].ctx[t].state := X_FREE;
end;

procedure free_tracker(c : cluster_t; d : cluster_t; t : tracker_t);
begin
  undefine cl[c].peer[d].trk[t];
  cl[c].peer[d].trk[t].held := false;
end;

procedure close_rx(c : cluster_t; s : cluster_t);
begin
  cl[c].peer[s].rx_open := false;
  cl[c].peer[s].rx_skip := false;
  undefine cl[c].peer[s].rx_tracker;
  undefine cl[c].peer[s].rx_left;
end;

-- A head flit ends a partial message and drops it
procedure drop_partial(c : cluster_t; s : cluster_t);
begin
  if cl[c].peer[s].rx_open then
    free_context(c, s, cl[c].peer[s].rx_tracker);
  end;
  close_rx(c, s);
end;

procedure clear_cluster(c : cluster_t);
begin
  cl[c].seq      := 0;
  cl[c].tx_open  := false;
  undefine cl[c].tx_dst;
  undefine cl[c].tx_left;
  cl[c].aq_count := 0;
  undefine cl[c].aq;
  for d : cluster_t do
    undefine cl[c].peer[d];
    cl[c].peer[d].ready  := true;
    cl[c].peer[d].hello  := false;
    cl[c].peer[d].answer := false;
    close_rx(c, d);
    for t : tracker_t do
      free_tracker(c, d, t);
      free_context(c, d, t);
    end;
  end;
end;

-- Without the queued step a context is dispatched at once, so a HELLO
-- always finds it dispatched and mutes it instead of dropping it.
procedure received(c : cluster_t; s : cluster_t; t : tracker_t);
begin
  if QUEUED_STEP then
    cl[c].peer[s].ctx[t].state := X_QUEUED;
  else
    cl[c].peer[s].ctx[t].state := X_DISPATCH;
  end;
end;

function drained(c : cluster_t; s : cluster_t) : boolean;
begin
  return forall t : tracker_t do cl[c].peer[s].ctx[t].state = X_FREE end;
end;

function busy(x : context_state_t) : boolean;
begin
  return x != X_FREE;
end;

function open_request(x : req_state_t) : boolean;
begin
  return x = R_WAIT | x = R_SENT | x = R_RESEND | x = R_LATE;
end;

function holds_tracker(x : req_state_t) : boolean;
begin
  return x = R_SENT | x = R_RESEND | x = R_LATE;
end;

function to_send(r : req_t) : boolean;
begin
  return req[r].state = R_WAIT | req[r].state = R_RESEND;
end;

function hellos_in_flight(c : cluster_t) : 0 .. CLUSTERS * REQ_ROOM;
var n : 0 .. CLUSTERS * REQ_ROOM;
begin
  n := 0;
  for d : cluster_t do
    for i : 0 .. REQ_ROOM - 1 do
      if i < req_chan[c][d].count then
        if req_chan[c][d].flit[i].kind = F_HELLO then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

-- The two channels of a link are taken in any order, so a HELLO can be
-- handled while an ACK channel flit that arrived before it still waits.
function hello_ack_waits(s : cluster_t; c : cluster_t) : boolean;
begin
  for i : 0 .. ACK_ROOM - 1 do
    if i < ack_chan[s][c].count then
      if ack_chan[s][c].flit[i].kind = F_HELLO_ACK then
        return true;
      end;
    end;
  end;
  return false;
end;

function clusters_reset() : 0 .. CLUSTERS;
var n : 0 .. CLUSTERS;
begin
  n := 0;
  for e : cluster_t do
    if resets_of[e] > 0 then
      n := n + 1;
    end;
  end;
  return n;
end;

-- -----------------------------------------------------------------------------
-- HELLO from a peer
-- -----------------------------------------------------------------------------

procedure take_hello(c : cluster_t; s : cluster_t; g : gen_t);
begin
  cover "HELLO from a peer still to answer"
    !SHOW_REHELLO | !cl[c].peer[s].ready;
  cover "HELLO ahead of the peer's HELLO_ACK"
    !SHOW_AHEAD | hello_ack_waits(s, c);

  -- Undispatched contexts are dropped, dispatched ones lose their ACK
  for t : tracker_t do
    switch cl[c].peer[s].ctx[t].state
    case X_RECV, X_QUEUED:
      free_context(c, s, t);
    case X_DISPATCH:
      cl[c].peer[s].ctx[t].mute := true;
    else
    end;
  end;
  cl[c].peer[s].answer     := true;
  cl[c].peer[s].answer_gen := g;

  -- REQs still awaiting their ACK go again on the tracker they hold
  for r : req_t do
    if req[r].state != R_IDLE & req[r].origin = c & req[r].dst = s then
      switch req[r].state
      case R_SENT:
        req[r].state := R_RESEND;
      case R_LATE:
        for t : tracker_t do
          if cl[c].peer[s].trk[t].held & cl[c].peer[s].trk[t].req = r then
            free_tracker(c, s, t);
          end;
        end;
        req[r].state := R_TIMEOUT;
      else
      end;
    end;
  end;

  -- The own HELLO may have been dropped in the peer's reset
  if FIX_REHELLO & !cl[c].peer[s].ready then
    cl[c].peer[s].hello := true;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
-- The run starts after the first exchange of HELLOs, which is the case of
-- every cluster leaving reset at once.

startstate "links up"
  resets   := 0;
  timeouts := 0;
  for c : cluster_t do
    resets_of[c] := 0;
    undefine cl[c];
    cl[c].mode := M_RUN;
    cl[c].gen  := 0;
    clear_cluster(c);
    for d : cluster_t do
      undefine req_chan[c][d];
      undefine ack_chan[c][d];
      req_chan[c][d].count := 0;
      ack_chan[c][d].count := 0;
    end;
  end;
  for r : req_t do
    undefine req[r];
    req[r].state := R_IDLE;
  end;
end;

-- -----------------------------------------------------------------------------
-- Doorbells
-- -----------------------------------------------------------------------------
-- Local targets are left out, since local dispatch never waits for the link.

ruleset r : req_t; c : cluster_t; d : cluster_t do
  rule "doorbell"
    req[r].state = R_IDLE & cl[c].mode = M_RUN & d != c
  ==>
  begin
    req[r].state  := R_WAIT;
    req[r].origin := c;
    req[r].dst    := d;
    req[r].seq    := cl[c].seq;
    cl[c].seq     := cl[c].seq + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Transmit link
-- -----------------------------------------------------------------------------
-- An ACK channel flit wins the link whenever it can go.

ruleset c : cluster_t do
  rule "send ACK channel flit"
    cl[c].mode = M_RUN & ack_can_go(c)
  ==>
  begin
    cover "ACK flit inside a REQ message" !SHOW_BETWEEN | cl[c].tx_open;
    push_ack(c, cl[c].aq[0].dst, cl[c].aq[0].flit);
    pop_queue(c);
  end;

  rule "send REQ body flit"
    cl[c].mode = M_RUN & cl[c].tx_open & !ack_can_go(c) &
    req_chan[c][cl[c].tx_dst].count < REQ_ROOM
  ==>
  var f : flit_t;
  begin
    f.kind := F_BODY;
    push_req(c, cl[c].tx_dst, f);
    cl[c].tx_left := cl[c].tx_left - 1;
    if cl[c].tx_left = 0 then
      cl[c].tx_open := false;
      undefine cl[c].tx_dst;
      undefine cl[c].tx_left;
    end;
  end;

  ruleset d : cluster_t do
    rule "send HELLO"
      cl[c].mode = M_RUN & !cl[c].tx_open & !ack_can_go(c) &
      cl[c].peer[d].hello & req_chan[c][d].count < REQ_ROOM
    ==>
    var f : flit_t;
    begin
      f.kind := F_HELLO;
      f.gen  := cl[c].gen;
      push_req(c, d, f);
      cl[c].peer[d].hello := false;
    end;
  end;
end;

-- A pending HELLO goes before any REQ to its peer. REQs to one destination
-- go in doorbell order, a resend on its own tracker and a new REQ on any
-- free one.
ruleset r : req_t; t : tracker_t do
  rule "send REQ head"
    to_send(r) &
    cl[req[r].origin].mode = M_RUN &
    !cl[req[r].origin].tx_open & !ack_can_go(req[r].origin) &
    cl[req[r].origin].peer[req[r].dst].ready &
    (!cl[req[r].origin].peer[req[r].dst].hello | !FIX_HELLO_FIRST) &
    !(exists u : req_t do
        to_send(u) & req[u].origin = req[r].origin &
        req[u].dst = req[r].dst & req[u].seq < req[r].seq
      end) &
    (req[r].state = R_RESEND ->
       cl[req[r].origin].peer[req[r].dst].trk[t].held &
       cl[req[r].origin].peer[req[r].dst].trk[t].req = r) &
    (req[r].state = R_WAIT ->
       !cl[req[r].origin].peer[req[r].dst].trk[t].held) &
    req_chan[req[r].origin][req[r].dst].count < REQ_ROOM
  ==>
  var c : cluster_t;
      d : cluster_t;
      f : flit_t;
  begin
    c := req[r].origin;
    d := req[r].dst;
    f.kind    := F_REQ;
    f.tracker := t;
    f.seq     := req[r].seq;
    f.req     := r;
    push_req(c, d, f);
    cl[c].peer[d].trk[t].held := true;
    cl[c].peer[d].trk[t].req  := r;
    req[r].state := R_SENT;
    if BODY > 0 then
      cl[c].tx_open := true;
      cl[c].tx_dst  := d;
      cl[c].tx_left := BODY;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Timeouts
-- -----------------------------------------------------------------------------
-- A timer may expire at any time, up to the run's count of timeouts. REQs
-- not yet sent are cancelled, and a sent REQ keeps its tracker.

ruleset r : req_t do
  rule "timeout"
    open_request(req[r].state) & req[r].state != R_LATE & timeouts < TIMEOUTS
  ==>
  var c : cluster_t;
      d : cluster_t;
  begin
    timeouts := timeouts + 1;
    c := req[r].origin;
    d := req[r].dst;
    switch req[r].state
    case R_WAIT:
      req[r].state := R_TIMEOUT;
    case R_SENT:
      req[r].state := R_LATE;
    case R_RESEND:
      if FIX_CANCEL then
        for t : tracker_t do
          if cl[c].peer[d].trk[t].held & cl[c].peer[d].trk[t].req = r then
            free_tracker(c, d, t);
          end;
        end;
        req[r].state := R_CANCELLED;
      else
        req[r].state := R_LATE;
      end;
    else
      error "timeout of a request that is not open";
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Receiving cluster
-- -----------------------------------------------------------------------------

ruleset c : cluster_t; s : cluster_t; t : tracker_t do
  rule "dispatch"
    cl[c].mode = M_RUN & cl[c].peer[s].ctx[t].state = X_QUEUED
  ==>
  begin
    cl[c].peer[s].ctx[t].state := X_DISPATCH;
  end;

  -- The harts and the walker apply the request, and its ACK is queued. A
  -- muted context is freed without an ACK. Only this rule makes an ACK, and
  -- the ACK carries the request applied, so the check on taking an ACK also
  -- shows that the target applied the request it completes.
  rule "apply and release"
    cl[c].mode = M_RUN & cl[c].peer[s].ctx[t].state = X_DISPATCH &
    (cl[c].peer[s].ctx[t].mute | cl[c].aq_count < ACK_QUEUE)
  ==>
  var f : flit_t;
  begin
    if !cl[c].peer[s].ctx[t].mute then
      f.kind    := F_ACK;
      f.tracker := t;
      f.seq     := cl[c].peer[s].ctx[t].seq;
      f.req     := cl[c].peer[s].ctx[t].req;
      queue_ack(c, s, f);
    end;
    free_context(c, s, t);
  end;
end;

ruleset c : cluster_t; d : cluster_t do
  rule "queue HELLO_ACK"
    cl[c].mode = M_RUN & cl[c].peer[d].answer &
    (!FIX_DRAIN | drained(c, d)) & cl[c].aq_count < ACK_QUEUE
  ==>
  var f : flit_t;
  begin
    f.kind := F_HELLO_ACK;
    f.gen  := cl[c].peer[d].answer_gen;
    queue_ack(c, d, f);
    cl[c].peer[d].answer := false;
    undefine cl[c].peer[d].answer_gen;
  end;
end;

-- -----------------------------------------------------------------------------
-- REQ channel intake
-- -----------------------------------------------------------------------------

ruleset s : cluster_t; c : cluster_t do
  rule "head flit ends a partial message"
    cl[c].mode = M_RUN & req_chan[s][c].count > 0 &
    req_chan[s][c].flit[0].kind != F_BODY &
    (cl[c].peer[s].rx_open | cl[c].peer[s].rx_skip)
  ==>
  begin
    drop_partial(c, s);
  end;

  -- A REQ whose context is in use waits at the head of the channel
  rule "take REQ head"
    cl[c].mode = M_RUN & req_chan[s][c].count > 0 &
    req_chan[s][c].flit[0].kind = F_REQ &
    !cl[c].peer[s].rx_open & !cl[c].peer[s].rx_skip &
    (!busy(cl[c].peer[s].ctx[req_chan[s][c].flit[0].tracker].state) |
     !FIX_WAIT)
  ==>
  var f : flit_t;
  begin
    f := req_chan[s][c].flit[0];
    pop_req(s, c);
    if busy(cl[c].peer[s].ctx[f.tracker].state) then
      cl[c].peer[s].rx_skip := true;
      cl[c].peer[s].rx_left := BODY;
    else
      cl[c].peer[s].ctx[f.tracker].state := X_RECV;
      cl[c].peer[s].ctx[f.tracker].seq   := f.seq;
      cl[c].peer[s].ctx[f.tracker].mute  := false;
      cl[c].peer[s].ctx[f.tracker].req   := f.req;
      cl[c].peer[s].rx_open    := true;
      cl[c].peer[s].rx_tracker := f.tracker;
      cl[c].peer[s].rx_left    := BODY;
    end;
    if BODY = 0 then
      if cl[c].peer[s].rx_open then
        received(c, s, f.tracker);
      end;
      close_rx(c, s);
    end;
  end;

  rule "take body flit"
    cl[c].mode = M_RUN & req_chan[s][c].count > 0 &
    req_chan[s][c].flit[0].kind = F_BODY
  ==>
  begin
    pop_req(s, c);
    if cl[c].peer[s].rx_open | cl[c].peer[s].rx_skip then
      cl[c].peer[s].rx_left := cl[c].peer[s].rx_left - 1;
      if cl[c].peer[s].rx_left = 0 then
        if cl[c].peer[s].rx_open then
          received(c, s, cl[c].peer[s].rx_tracker);
        end;
        close_rx(c, s);
      end;
    end;
  end;

  rule "take HELLO"
    cl[c].mode = M_RUN & req_chan[s][c].count > 0 &
    req_chan[s][c].flit[0].kind = F_HELLO &
    !cl[c].peer[s].rx_open & !cl[c].peer[s].rx_skip
  ==>
  var f : flit_t;
  begin
    f := req_chan[s][c].flit[0];
    pop_req(s, c);
    take_hello(c, s, f.gen);
  end;

  rule "REQ channel flit of another channel"
    cl[c].mode = M_RUN & req_chan[s][c].count > 0 &
    (req_chan[s][c].flit[0].kind = F_ACK |
     req_chan[s][c].flit[0].kind = F_HELLO_ACK)
  ==>
  begin
    error "ACK channel message on the REQ channel";
  end;

-- -----------------------------------------------------------------------------
-- ACK channel intake
-- -----------------------------------------------------------------------------

  rule "take ACK channel flit"
    cl[c].mode = M_RUN & ack_chan[s][c].count > 0
  ==>
  var f : flit_t;
      r : req_t;
  begin
    f := ack_chan[s][c].flit[0];
    pop_ack(s, c);
    switch f.kind
    case F_ACK:
      -- ACKs from a peer not yet answered are logged as late
      if cl[c].peer[s].ready & cl[c].peer[s].trk[f.tracker].held then
        r := cl[c].peer[s].trk[f.tracker].req;
        if req[r].state = R_LATE then
          free_tracker(c, s, f.tracker);
          req[r].state := R_TIMEOUT;
        elsif req[r].seq = f.seq then
          if f.req != r then
            error "ACK taken for another request";
          end;
          if req[r].state != R_SENT & req[r].state != R_RESEND then
            error "ACK for a request that has its status";
          end;
          free_tracker(c, s, f.tracker);
          req[r].state := R_DONE;
        end;
      end;

    case F_HELLO_ACK:
      cover "HELLO_ACK of an earlier generation"
        !SHOW_STALE | f.gen != cl[c].gen;
      if f.gen = cl[c].gen | !FIX_GENERATION then
        cl[c].peer[s].ready := true;
      end;

    else
      error "REQ channel message on the ACK channel";
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Reset of one cluster
-- -----------------------------------------------------------------------------
-- The cluster's own requests are lost with it. Flits toward it while it is
-- in reset may be dropped, and flits it sent before are delivered.

ruleset c : cluster_t do
  rule "reset"
    cl[c].mode = M_RUN & resets < RESETS & resets_of[c] < PER_CLUSTER &
    (resets_of[c] > 0 | clusters_reset() < RESET_CLUSTERS)
  ==>
  begin
    cover "reset with earlier HELLOs in flight"
      hellos_in_flight(c) >= SHOW_STACKED;
    resets       := resets + 1;
    resets_of[c] := resets_of[c] + 1;
    for r : req_t do
      if open_request(req[r].state) & req[r].origin = c then
        req[r].state := R_LOST;
      end;
    end;
    clear_cluster(c);
    cl[c].mode := M_RESET;
  end;

  rule "reset ends"
    cl[c].mode = M_RESET
  ==>
  begin
    cl[c].mode := M_RUN;
    cl[c].gen  := (cl[c].gen + 1) % GENS;
    for d : cluster_t do
      if d != c then
        cl[c].peer[d].ready := false;
        cl[c].peer[d].hello := true;
      end;
    end;
  end;

  ruleset s : cluster_t do
    rule "fabric drops REQ channel flit toward a cluster in reset"
      cl[c].mode = M_RESET & req_chan[s][c].count > 0
    ==>
    begin
      pop_req(s, c);
    end;

    rule "fabric drops ACK channel flit toward a cluster in reset"
      cl[c].mode = M_RESET & ack_chan[s][c].count > 0
    ==>
    begin
      pop_ack(s, c);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "a held tracker waits for its own request"
  forall c : cluster_t do
    forall d : cluster_t do
      forall t : tracker_t do
        cl[c].peer[d].trk[t].held ->
        req[cl[c].peer[d].trk[t].req].origin = c &
        req[cl[c].peer[d].trk[t].req].dst = d &
        holds_tracker(req[cl[c].peer[d].trk[t].req].state)
      end
    end
  end;

invariant "an open request holds exactly one tracker once sent"
  forall r : req_t do
    holds_tracker(req[r].state) ->
    exists t : tracker_t do
      cl[req[r].origin].peer[req[r].dst].trk[t].held &
      cl[req[r].origin].peer[req[r].dst].trk[t].req = r &
      forall u : tracker_t do
        u != t ->
        !(cl[req[r].origin].peer[req[r].dst].trk[u].held &
          cl[req[r].origin].peer[req[r].dst].trk[u].req = r)
      end
    end
  end;

invariant "a context holds a request of its sender to its cluster"
  forall c : cluster_t do
    forall s : cluster_t do
      forall t : tracker_t do
        busy(cl[c].peer[s].ctx[t].state) ->
        req[cl[c].peer[s].ctx[t].req].origin = s &
        req[cl[c].peer[s].ctx[t].req].dst = c &
        req[cl[c].peer[s].ctx[t].req].seq = cl[c].peer[s].ctx[t].seq
      end
    end
  end;

invariant "a cluster in reset holds nothing"
  forall c : cluster_t do
    cl[c].mode = M_RESET ->
    !cl[c].tx_open & cl[c].aq_count = 0 &
    forall d : cluster_t do
      !cl[c].peer[d].rx_open & !cl[c].peer[d].answer &
      !cl[c].peer[d].hello &
      forall t : tracker_t do
        !cl[c].peer[d].trk[t].held & cl[c].peer[d].ctx[t].state = X_FREE
      end
    end
  end;

-- Every state can reach one where every request has ended, every tracker
-- and context is free, every link is idle and every cluster is answered,
-- with no timeout beyond the run's count.
liveness "the links settle"
  forall r : req_t do !open_request(req[r].state) end &
  forall c : cluster_t do
    cl[c].mode = M_RUN & !cl[c].tx_open & cl[c].aq_count = 0 &
    forall d : cluster_t do
      req_chan[c][d].count = 0 & ack_chan[c][d].count = 0 &
      cl[c].peer[d].ready & !cl[c].peer[d].hello & !cl[c].peer[d].answer &
      !cl[c].peer[d].rx_open & !cl[c].peer[d].rx_skip &
      forall t : tracker_t do
        !cl[c].peer[d].trk[t].held & cl[c].peer[d].ctx[t].state = X_FREE
      end
    end
  end;

-- -----------------------------------------------------------------------------
-- Cases each run must reach
-- -----------------------------------------------------------------------------

cover "two clusters in reset at once"
  !SHOW_BOTH |
  exists c : cluster_t do
    exists e : cluster_t do
      c != e & cl[c].mode = M_RESET & cl[e].mode = M_RESET
    end
  end;

cover "REQ waiting for its context"
  !SHOW_WAIT |
  exists s : cluster_t do
    exists c : cluster_t do
      req_chan[s][c].count > 0 & req_chan[s][c].flit[0].kind = F_REQ &
      !cl[c].peer[s].rx_open & cl[c].mode = M_RUN &
      busy(cl[c].peer[s].ctx[req_chan[s][c].flit[0].tracker].state)
    end
  end;

cover "timed-out request holding its tracker"
  !SHOW_LATE | exists r : req_t do req[r].state = R_LATE end;

cover "timeout cancelling a resend"
  !SHOW_CANCEL | exists r : req_t do req[r].state = R_CANCELLED end;

cover "both trackers toward one peer held"
  !SHOW_TRACKERS |
  exists c : cluster_t do
    exists d : cluster_t do
      forall t : tracker_t do cl[c].peer[d].trk[t].held end
    end
  end;
