-- =============================================================================
-- xc_link.m : inter-cluster link messages, trackers and reset
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and protocol options
-- -----------------------------------------------------------------------------
-- Each FIX_ constant switches one rule of the protocol. All are true in the
-- shipped model; setting one false reproduces the case that rule closes.

const
  CLUSTERS : 3;
  TRACKERS : 2;
  REQS     : 2;       -- requests in one run, all clusters
  RESETS   : 1;       -- cluster resets in one run
  TIMEOUTS : 1;       -- timeouts in one run with every target alive
  CAP      : 4;       -- flits in flight per cluster pair and channel

  FIX_DRAIN      : true;   -- HELLO_ACK waits until the sender's contexts are free
  FIX_REQ_FENCE  : true;   -- HELLO_ACK on both channels, REQs dropped until it
  FIX_RESEND     : true;   -- HELLO sends unacknowledged REQs again, not skipped
  FIX_HELLO_BOTH : true;   -- HELLO on both channels, acted on when both are in
  FIX_REHELLO    : true;   -- HELLO from a peer still to answer sends HELLO again

  -- Without the fences (FIX_REQ_FENCE, FIX_HELLO_BOTH false) a receiver drops
  -- a REQ that meets a busy context. FLUSH is for runs with two resets.
  BUSY_DROP      : false;  -- a REQ meeting a busy context is dropped, not an error
  FLUSH          : false;  -- fabric drops flits toward a cluster left from before its reset

type
  cluster_t : scalarset(CLUSTERS);
  tracker_t : scalarset(TRACKERS);
  req_t     : scalarset(REQS);
  seq_t     : 0 .. REQS - 1;
  gen_t     : 0 .. RESETS;

  vc_t      : enum {VC_REQ, VC_ACK};
  kind_t    : enum {F_REQ, F_BODY, F_HELLO, F_ACK, F_HELLO_ACK};
  mode_t    : enum {C_RUN, C_RESET, C_SILENT};
  context_state_t : enum {X_FREE, X_HEAD, X_DISPATCH, X_REPLY};
  req_state_t     : enum {R_IDLE, R_ACTIVE, R_DONE, R_LOST};
  target_t        : enum {T_NONE, T_PENDING, T_SENT, T_DONE, T_SKIPPED,
                          T_TIMEOUT};

  -- req and gen are not in the flit; the checks read them
  flit_t : record
    kind    : kind_t;
    tracker : tracker_t;
    seq     : seq_t;
    req     : req_t;
    gen     : gen_t;      -- resets of the destination when the REQ was sent
  end;

  channel_t : record
    count : 0 .. CAP;
    flit  : array [0 .. CAP - 1] of flit_t;
  end;

  tracker_state_t : record
    held : boolean;
    req  : req_t;
    seq  : seq_t;
  end;

  context_t : record
    state   : context_state_t;
    seq     : seq_t;
    req     : req_t;
    dropped : boolean;    -- HELLO arrived during local dispatch
  end;

  peer_t : record
    ready    : boolean;   -- HELLO_ACK received since reset
    taking   : boolean;   -- REQs of the peer are taken
    hello    : boolean;   -- HELLO to send
    answer   : boolean;   -- HELLO_ACK to send
    got_req  : boolean;   -- HELLO copy in from the REQ channel
    got_ack  : boolean;   -- HELLO copy in from the ACK channel
    open     : boolean;   -- REQ message being received
    skip     : boolean;   -- REQ message being dropped
    open_trk : tracker_t;
    trk      : array [tracker_t] of tracker_state_t;
    ctx      : array [tracker_t] of context_t;
  end;

  cluster_state_t : record
    mode     : mode_t;
    seq      : 0 .. REQS;
    body     : boolean;   -- REQ body flit still to send
    body_dst : cluster_t;
    body_req : req_t;
    peer     : array [cluster_t] of peer_t;
  end;

  request_t : record
    state  : req_state_t;
    origin : cluster_t;
    seq    : seq_t;
    target : array [cluster_t] of target_t;
  end;

var
  resets   : 0 .. RESETS;
  timeouts : 0 .. TIMEOUTS;
  gen      : array [cluster_t] of gen_t;
  covered  : array [req_t] of array [cluster_t] of boolean;
  cl       : array [cluster_t] of cluster_state_t;
  req      : array [req_t] of request_t;
  chan     : array [cluster_t] of array [cluster_t] of
               array [vc_t] of channel_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

procedure send_flit(s : cluster_t; d : cluster_t; vc : vc_t; f : flit_t);
begin
  if chan[s][d][vc].count = CAP then
    error "channel overflow";
  end;
  chan[s][d][vc].flit[chan[s][d][vc].count] := f;
  chan[s][d][vc].count := chan[s][d][vc].count + 1;
end;

-- Link credits and the fabric's buffers are folded into one room count
function room(s : cluster_t; d : cluster_t; vc : vc_t; n : 0 .. CAP) : boolean;
begin
  return chan[s][d][vc].count + n <= CAP;
end;

procedure pop_flit(s : cluster_t; d : cluster_t; vc : vc_t);
begin
  for i : 0 .. CAP - 2 do
    if i + 1 < chan[s][d][vc].count then
      chan[s][d][vc].flit[i] := chan[s][d][vc].flit[i + 1];
    end;
  end;
  chan[s][d][vc].count := chan[s][d][vc].count - 1;
  undefine chan[s][d][vc].flit[chan[s][d][vc].count];
end;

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

procedure close_partial(c : cluster_t; s : cluster_t);
begin
  cl[c].peer[s].skip := false;
  if cl[c].peer[s].open then
    free_context(c, s, cl[c].peer[s].open_trk);
    cl[c].peer[s].open := false;
    undefine cl[c].peer[s].open_trk;
  end;
end;

procedure clear_cluster(c : cluster_t);
begin
  cl[c].seq  := 0;
  cl[c].body := false;
  undefine cl[c].body_dst;
  undefine cl[c].body_req;
  for d : cluster_t do
    undefine cl[c].peer[d];
    cl[c].peer[d].ready  := true;
    cl[c].peer[d].taking := true;
    cl[c].peer[d].hello  := false;
    cl[c].peer[d].answer := false;
    cl[c].peer[d].got_req := false;
    cl[c].peer[d].got_ack := false;
    cl[c].peer[d].open   := false;
    cl[c].peer[d].skip   := false;
    for t : tracker_t do
      cl[c].peer[d].trk[t].held := false;
      cl[c].peer[d].ctx[t].state := X_FREE;
    end;
  end;
end;

function holds_or_free(c : cluster_t; d : cluster_t; t : tracker_t;
                       r : req_t) : boolean;
begin
  if cl[c].peer[d].trk[t].held then
    return cl[c].peer[d].trk[t].req = r;
  end;
  return !exists u : tracker_t do
    cl[c].peer[d].trk[u].held & cl[c].peer[d].trk[u].req = r
  end;
end;

function final(x : target_t) : boolean;
begin
  return x = T_DONE | x = T_SKIPPED | x = T_TIMEOUT;
end;

function open_target(x : target_t) : boolean;
begin
  return x = T_PENDING | x = T_SENT;
end;

-- ACK channel messages win the transmit link between messages
function ack_ready(c : cluster_t) : boolean;
begin
  return exists d : cluster_t do
    exists t : tracker_t do cl[c].peer[d].ctx[t].state = X_REPLY end
  end;
end;

function drained(c : cluster_t; s : cluster_t) : boolean;
begin
  return forall t : tracker_t do cl[c].peer[s].ctx[t].state = X_FREE end;
end;

function answer_ready(c : cluster_t; d : cluster_t) : boolean;
begin
  return cl[c].peer[d].answer & (!FIX_DRAIN | drained(c, d));
end;

function tx_free(c : cluster_t) : boolean;
begin
  return cl[c].mode = C_RUN & !cl[c].body;
end;

function ack_first(c : cluster_t) : boolean;
begin
  return ack_ready(c) | exists d : cluster_t do answer_ready(c, d) end;
end;

-- HELLO from a peer that has reset
procedure take_hello(c : cluster_t; s : cluster_t);
begin
  cl[c].peer[s].got_req := false;
  cl[c].peer[s].got_ack := false;
  for u : tracker_t do
    if cl[c].peer[s].ctx[u].state = X_DISPATCH then
      cl[c].peer[s].ctx[u].dropped := true;
    elsif cl[c].peer[s].ctx[u].state != X_FREE then
      free_context(c, s, u);
    end;
    if cl[c].peer[s].trk[u].held then
      if !FIX_RESEND |
         req[cl[c].peer[s].trk[u].req].target[s] != T_SENT then
        free_tracker(c, s, u);
      end;
    end;
  end;

  -- Sent targets are sent again on the tracker they hold
  for r : req_t do
    if req[r].state = R_ACTIVE & req[r].origin = c &
       open_target(req[r].target[s]) then
      if FIX_RESEND then
        req[r].target[s] := T_PENDING;
      else
        req[r].target[s] := T_SKIPPED;
      end;
    end;
  end;
  cl[c].peer[s].answer := true;

  -- Our own HELLO may have been dropped in the peer's reset
  if FIX_REHELLO & !cl[c].peer[s].ready then
    cl[c].peer[s].hello := true;
    if FIX_REQ_FENCE then
      cl[c].peer[s].taking := false;
    end;
  end;
end;

procedure reset_all();
begin
  resets   := 0;
  timeouts := 0;
  for c : cluster_t do
    gen[c] := 0;
    undefine cl[c];
    cl[c].mode := C_RUN;
    clear_cluster(c);
    for d : cluster_t do
      for vc : vc_t do
        undefine chan[c][d][vc];
        chan[c][d][vc].count := 0;
      end;
    end;
  end;
  for r : req_t do
    undefine req[r];
    req[r].state := R_IDLE;
    for c : cluster_t do
      covered[r][c] := false;
    end;
  end;
end;

-- A cluster that is running when a doorbell rings may hold a translation
-- that the request covers, until its harts apply the request or it resets.
procedure ring(r : req_t; c : cluster_t);
begin
  req[r].state  := R_ACTIVE;
  req[r].origin := c;
  req[r].seq    := cl[c].seq;
  cl[c].seq     := cl[c].seq + 1;
  for e : cluster_t do
    covered[r][e] := e != c & cl[e].mode = C_RUN;
    req[r].target[e] := T_NONE;
  end;
end;

startstate "reset"
  reset_all();
end;

-- -----------------------------------------------------------------------------
-- Doorbells
-- -----------------------------------------------------------------------------
-- A request targets one other cluster. Local targets are left out, since
-- local dispatch never waits for the link.

ruleset r : req_t; c : cluster_t; d : cluster_t do
  rule "doorbell"
    req[r].state = R_IDLE & cl[c].mode = C_RUN & d != c
  ==>
  begin
    ring(r, c);
    req[r].target[d] := T_PENDING;
  end;
end;

-- -----------------------------------------------------------------------------
-- Initiating cluster
-- -----------------------------------------------------------------------------

ruleset r : req_t; d : cluster_t; t : tracker_t do
  rule "send REQ head"
    req[r].state = R_ACTIVE & req[r].target[d] = T_PENDING &
    tx_free(req[r].origin) & !ack_first(req[r].origin) &
    cl[req[r].origin].peer[d].ready & !cl[req[r].origin].peer[d].answer &
    holds_or_free(req[r].origin, d, t, r) &
    room(req[r].origin, d, VC_REQ, 2)
  ==>
  var c : cluster_t;
      f : flit_t;
  begin
    c := req[r].origin;
    f.kind    := F_REQ;
    f.tracker := t;
    f.seq     := req[r].seq;
    f.req     := r;
    f.gen     := gen[d];
    send_flit(c, d, VC_REQ, f);
    cl[c].peer[d].trk[t].held := true;
    cl[c].peer[d].trk[t].req  := r;
    cl[c].peer[d].trk[t].seq  := req[r].seq;
    req[r].target[d] := T_SENT;
    cl[c].body       := true;
    cl[c].body_dst   := d;
    cl[c].body_req   := r;
  end;
end;

ruleset c : cluster_t do
  -- The flits of one message are never split on the link.
  rule "send REQ body"
    cl[c].mode = C_RUN & cl[c].body
  ==>
  var f : flit_t;
  begin
    f.kind := F_BODY;
    f.req  := cl[c].body_req;
    send_flit(c, cl[c].body_dst, VC_REQ, f);
    cl[c].body := false;
    undefine cl[c].body_dst;
    undefine cl[c].body_req;
  end;

  ruleset d : cluster_t do
    rule "send HELLO"
      tx_free(c) & !ack_first(c) & cl[c].peer[d].hello &
      room(c, d, VC_REQ, 1) & room(c, d, VC_ACK, 1)
    ==>
    var f : flit_t;
    begin
      f.kind := F_HELLO;
      send_flit(c, d, VC_REQ, f);
      if FIX_HELLO_BOTH then
        send_flit(c, d, VC_ACK, f);
      end;
      cl[c].peer[d].hello := false;
    end;
  end;
end;

-- A timer that expires while a target is alive stands for a slow peer, and
-- is rationed so that deadlock can be checked. A silent target always lets
-- it expire.
ruleset r : req_t do
  rule "timeout"
    req[r].state = R_ACTIVE &
    (timeouts < TIMEOUTS |
     exists d : cluster_t do
       open_target(req[r].target[d]) & cl[d].mode = C_SILENT
     end)
  ==>
  begin
    if !exists d : cluster_t do
         open_target(req[r].target[d]) & cl[d].mode = C_SILENT
       end then
      timeouts := timeouts + 1;
    end;
    -- A REQ waiting to be sent again gives its tracker back
    for d : cluster_t do
      if req[r].target[d] = T_PENDING then
        for t : tracker_t do
          if cl[req[r].origin].peer[d].trk[t].held &
             cl[req[r].origin].peer[d].trk[t].req = r then
            free_tracker(req[r].origin, d, t);
          end;
        end;
      end;
      if open_target(req[r].target[d]) then
        req[r].target[d] := T_TIMEOUT;
      end;
    end;
    req[r].state := R_DONE;
  end;

  rule "complete"
    req[r].state = R_ACTIVE &
    forall d : cluster_t do !open_target(req[r].target[d]) end
  ==>
  begin
    req[r].state := R_DONE;
  end;
end;

-- -----------------------------------------------------------------------------
-- Receiving cluster
-- -----------------------------------------------------------------------------

ruleset c : cluster_t; s : cluster_t; t : tracker_t do
  -- A context dropped by HELLO finishes its dispatch and is freed without
  -- an ACK.
  rule "harts acknowledge"
    cl[c].mode = C_RUN & cl[c].peer[s].ctx[t].state = X_DISPATCH
  ==>
  begin
    covered[cl[c].peer[s].ctx[t].req][c] := false;
    if cl[c].peer[s].ctx[t].dropped then
      free_context(c, s, t);
    else
      cl[c].peer[s].ctx[t].state := X_REPLY;
    end;
  end;

  rule "send ACK"
    tx_free(c) & cl[c].peer[s].ctx[t].state = X_REPLY &
    room(c, s, VC_ACK, 1)
  ==>
  var f : flit_t;
  begin
    f.kind    := F_ACK;
    f.tracker := t;
    f.seq     := cl[c].peer[s].ctx[t].seq;
    f.req     := cl[c].peer[s].ctx[t].req;
    send_flit(c, s, VC_ACK, f);
    free_context(c, s, t);
  end;
end;

ruleset c : cluster_t; d : cluster_t do
  rule "send HELLO_ACK"
    tx_free(c) & answer_ready(c, d) &
    room(c, d, VC_ACK, 1) & room(c, d, VC_REQ, 1)
  ==>
  var f : flit_t;
  begin
    f.kind := F_HELLO_ACK;
    send_flit(c, d, VC_ACK, f);
    if FIX_REQ_FENCE then
      send_flit(c, d, VC_REQ, f);
    end;
    cl[c].peer[d].answer := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- Flit arrival
-- -----------------------------------------------------------------------------

ruleset s : cluster_t; c : cluster_t do
  rule "receive REQ channel"
    cl[c].mode = C_RUN & chan[s][c][VC_REQ].count > 0
  ==>
  var f : flit_t;
      t : tracker_t;
  begin
    f := chan[s][c][VC_REQ].flit[0];
    pop_flit(s, c, VC_REQ);
    switch f.kind
    case F_REQ:
      close_partial(c, s);
      t := f.tracker;
      if !cl[c].peer[s].taking then
        -- sent before the peer took our HELLO
        cl[c].peer[s].skip := true;
      elsif cl[c].peer[s].ctx[t].state != X_FREE then
        if !BUSY_DROP then
          error "REQ with no free context";
        end;
        cl[c].peer[s].skip := true;
      else
        if FIX_REQ_FENCE & f.gen != gen[c] then
          error "REQ sent before the receiver's reset accepted";
        end;
        cl[c].peer[s].ctx[t].state   := X_HEAD;
        cl[c].peer[s].ctx[t].seq     := f.seq;
        cl[c].peer[s].ctx[t].req     := f.req;
        cl[c].peer[s].ctx[t].dropped := false;
        cl[c].peer[s].open     := true;
        cl[c].peer[s].open_trk := t;
      end;

    case F_BODY:
      if cl[c].peer[s].skip then
        cl[c].peer[s].skip := false;
      elsif cl[c].peer[s].open then
        cl[c].peer[s].ctx[cl[c].peer[s].open_trk].state := X_DISPATCH;
        cl[c].peer[s].open := false;
        undefine cl[c].peer[s].open_trk;
      elsif FIX_REQ_FENCE & cl[c].peer[s].taking then
        error "body flit without a head";
      end;

    case F_HELLO:
      close_partial(c, s);
      cl[c].peer[s].got_req := true;
      if !FIX_HELLO_BOTH | cl[c].peer[s].got_ack then
        take_hello(c, s);
      end;

    case F_HELLO_ACK:
      if !FIX_REQ_FENCE then
        error "HELLO_ACK on the REQ channel";
      end;
      cl[c].peer[s].taking := true;

    else
      error "unexpected flit on the REQ channel";
    end;
  end;

  rule "receive ACK channel"
    cl[c].mode = C_RUN & chan[s][c][VC_ACK].count > 0
  ==>
  var f : flit_t;
      r : req_t;
  begin
    f := chan[s][c][VC_ACK].flit[0];
    pop_flit(s, c, VC_ACK);
    switch f.kind
    case F_ACK:
      -- ACKs of a peer not yet answered are dropped
      if cl[c].peer[s].ready then
        if cl[c].peer[s].trk[f.tracker].held &
           cl[c].peer[s].trk[f.tracker].seq = f.seq then
          r := cl[c].peer[s].trk[f.tracker].req;
          if f.req != r then
            error "ACK taken for another request";
          end;
          switch req[r].target[s]
          case T_SENT:
            req[r].target[s] := T_DONE;
          case T_PENDING:
            -- ACK that overtook HELLO, for a REQ waiting to be sent again
            if FIX_HELLO_BOTH then
              error "ACK for a REQ waiting to be sent again";
            end;
            req[r].target[s] := T_DONE;
          case T_TIMEOUT:
            -- late ACK, logged
          else
            error "ACK for a target that has its status";
          end;
          free_tracker(c, s, f.tracker);
        end;
      end;

    case F_HELLO:
      if !FIX_HELLO_BOTH then
        error "HELLO on the ACK channel";
      end;
      cl[c].peer[s].got_ack := true;
      if cl[c].peer[s].got_req then
        take_hello(c, s);
      end;

    case F_HELLO_ACK:
      -- A repeated HELLO can bring a second answer
      if cl[c].peer[s].ready & !FIX_REHELLO then
        error "HELLO_ACK without a HELLO";
      end;
      cl[c].peer[s].ready := true;

    else
      error "unexpected flit on the ACK channel";
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Reset of one cluster
-- -----------------------------------------------------------------------------

ruleset c : cluster_t do
  ruleset silent : boolean do
    rule "reset"
      cl[c].mode = C_RUN & resets < RESETS
    ==>
    begin
      resets := resets + 1;
      gen[c] := gen[c] + 1;
      for r : req_t do
        if req[r].state = R_ACTIVE & req[r].origin = c then
          req[r].state := R_LOST;
        end;
        covered[r][c] := false;
      end;
      clear_cluster(c);
      if silent then
        cl[c].mode := C_SILENT;
      else
        cl[c].mode := C_RESET;
      end;
    end;
  end;

  rule "reset ends"
    cl[c].mode = C_RESET
  ==>
  begin
    cl[c].mode := C_RUN;
    for d : cluster_t do
      if d != c then
        cl[c].peer[d].ready  := false;
        cl[c].peer[d].taking := !FIX_REQ_FENCE;
        cl[c].peer[d].hello  := true;
        if FLUSH then
          for vc : vc_t do
            undefine chan[d][c][vc];
            chan[d][c][vc].count := 0;
          end;
        end;
      end;
    end;
  end;

  ruleset s : cluster_t; vc : vc_t do
    rule "fabric drops flit toward a cluster in reset"
      cl[c].mode != C_RUN & chan[s][c][vc].count > 0
    ==>
    begin
      pop_flit(s, c, vc);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- End of a run
-- -----------------------------------------------------------------------------
-- Deadlock is checked by stuttering, so a run that has settled starts again.
-- A run settles only when every live cluster can send to every live peer.

rule "settled"
  forall r : req_t do req[r].state = R_DONE | req[r].state = R_LOST end &
  forall c : cluster_t do
    cl[c].mode != C_RESET &
    (cl[c].mode = C_RUN ->
      !cl[c].body &
      forall d : cluster_t do
        (d != c & cl[d].mode = C_RUN ->
          cl[c].peer[d].ready & cl[c].peer[d].taking & !cl[c].peer[d].hello &
          !cl[c].peer[d].answer & drained(c, d) &
          !cl[c].peer[d].got_req & !cl[c].peer[d].got_ack &
          forall t : tracker_t do !cl[c].peer[d].trk[t].held end) &
        forall vc : vc_t do chan[d][c][vc].count = 0 end
      end)
  end
==>
begin
  reset_all();
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "a sent target holds exactly one tracker"
  forall r : req_t do
    req[r].state = R_ACTIVE ->
    forall d : cluster_t do
      req[r].target[d] = T_SENT ->
      exists t : tracker_t do
        cl[req[r].origin].peer[d].trk[t].held &
        cl[req[r].origin].peer[d].trk[t].req = r
      end &
      !(exists t : tracker_t do
          exists u : tracker_t do
            t != u &
            cl[req[r].origin].peer[d].trk[t].held &
            cl[req[r].origin].peer[d].trk[t].req = r &
            cl[req[r].origin].peer[d].trk[u].held &
            cl[req[r].origin].peer[d].trk[u].req = r
          end
        end)
    end
  end;

invariant "a held tracker waits for its own request"
  forall c : cluster_t do
    forall d : cluster_t do
      forall t : tracker_t do
        cl[c].peer[d].trk[t].held ->
        req[cl[c].peer[d].trk[t].req].origin = c &
        req[cl[c].peer[d].trk[t].req].seq = cl[c].peer[d].trk[t].seq &
        (open_target(req[cl[c].peer[d].trk[t].req].target[d]) |
         req[cl[c].peer[d].trk[t].req].target[d] = T_TIMEOUT)
      end
    end
  end;

invariant "a completed request has a status for every target"
  forall r : req_t do
    req[r].state = R_DONE ->
    forall d : cluster_t do
      req[r].target[d] = T_NONE | final(req[r].target[d])
    end
  end;

invariant "a cluster in reset holds nothing"
  forall c : cluster_t do
    cl[c].mode != C_RUN ->
    !cl[c].body &
    forall d : cluster_t do
      !cl[c].peer[d].open & !cl[c].peer[d].answer &
      !cl[c].peer[d].got_req & !cl[c].peer[d].got_ack &
      forall t : tracker_t do
        !cl[c].peer[d].trk[t].held & cl[c].peer[d].ctx[t].state = X_FREE
      end
    end
  end;

invariant "no covered translation left behind a done or skipped target"
  forall r : req_t do
    req[r].state = R_DONE ->
    forall d : cluster_t do
      (req[r].target[d] = T_DONE | req[r].target[d] = T_SKIPPED) ->
      !covered[r][d]
    end
  end;
