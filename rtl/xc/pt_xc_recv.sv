// =============================================================================
// pt_xc_recv.sv : remote-origin contexts, their actions and their ACKs
// =============================================================================

`include "pt_assert.svh"

module pt_xc_recv
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic       clk_i,
  // The reset also disables the assertions, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic [2:0] cluster_id_i,

  // REQ channel from the receive buffer
  input  logic                 rx_valid_i,
  output logic                 rx_ready_o,
  input  logic [XC_FLIT_W-1:0] rx_flit_i,
  input  logic                 rx_head_i,
  input  logic                 rx_tail_i,

  // HELLO at the head of the channel, handled in the cycle of hello_i
  output logic       hello_wait_o,
  output logic [2:0] hello_cluster_o,
  input  logic       hello_i,

  // Remote-origin requests to pt_sd_dist
  output logic                      rmt_valid_o,
  input  logic                      rmt_ready_i,
  output pt_sd_req_t                rmt_o,
  input  logic                      rmt_rd_valid_i,
  output logic                      rmt_rd_ready_o,
  input  logic       [  SLOT_W-1:0] rmt_rd_ctx_i,
  input  logic       [ACT_IX_W-1:0] rmt_rd_index_i,
  output pt_action_t                rmt_rd_o,
  input  logic                      rmt_ack_valid_i,
  output logic                      rmt_ack_ready_o,
  input  logic       [  SLOT_W-1:0] rmt_ack_ctx_i,
  input  logic [2*HARTS_PER_CL-1:0] rmt_ack_word_i,

  // ACK and HELLO_ACK messages
  output logic                 ack_valid_o,
  input  logic                 ack_ready_i,
  output logic [XC_FLIT_W-1:0] ack_flit_o
);

  // verilog_format: off
  localparam int unsigned PEERS     = MAX_CLUSTERS - 1;
  localparam int unsigned CONTEXTS  = XC_TRACKERS * PEERS;
  localparam int unsigned CTX_W     = $clog2(CONTEXTS);
  localparam int unsigned PEER_W    = $clog2(PEERS);
  localparam int unsigned CTX_ROWS  = 1 << CTX_W;
  localparam int unsigned PEER_ROWS = 1 << PEER_W;
  localparam int unsigned CLUSTER_W = $clog2(MAX_CLUSTERS);
  localparam int unsigned COUNT_W   = ACT_IX_W + 1;
  localparam int unsigned FLIT_IX_W = COUNT_W + 1;
  localparam int unsigned RAM_DEPTH = 256;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned ACT_W     = $bits(pt_action_t);
  localparam int unsigned ACK_DEPTH = 2;
  // verilog_format: on

  typedef enum logic [2:0] {
    CTX_FREE  = 3'd0,
    CTX_RECV  = 3'd1,
    CTX_READY = 3'd2,
    CTX_SHOWN = 3'd3,
    CTX_TAKEN = 3'd4
  } ctx_state_e;

  // Peer number of another cluster, and back
  function automatic logic [PEER_W-1:0] peer_of(input logic [CLUSTER_W-1:0] cluster,
                                                input logic [CLUSTER_W-1:0] own);
    return PEER_W'(cluster > own ? cluster - 1'b1 : cluster);
  endfunction

  function automatic logic [CLUSTER_W-1:0] cluster_of(input logic [PEER_W-1:0] peer,
                                                      input logic [CLUSTER_W-1:0] own);
    return CLUSTER_W'(peer) >= own ? CLUSTER_W'(peer) + 1'b1 : CLUSTER_W'(peer);
  endfunction

  // verilog_format: off
  // Contexts, a row for every index value. The rows past the last context
  // are never offered, and keep reads at an idle or refused index known.
  ctx_state_e [CTX_ROWS-1:0]                   state_q;
  logic       [CTX_ROWS-1:0]                   drop_q;
  logic       [CTX_ROWS-1:0][SEQ_W-1:0]        seq_q;
  logic       [CTX_ROWS-1:0][HARTS_PER_CL-1:0] harts_q;
  logic       [CTX_ROWS-1:0][3:0]              origin_q;
  logic       [CTX_ROWS-1:0][COUNT_W-1:0]      count_q;
  logic       [PEER_ROWS-1:0]                  older_q;

  // Head register
  logic                 flit_valid_q;
  logic [XC_FLIT_W-1:0] flit_q;
  logic                 flit_head_q;
  logic                 flit_tail_q;
  logic [CTX_W-1:0]     flit_ctx_q;
  logic [CTX_ROWS-1:0]  flit_row_q;
  pt_xc_req_head_t      arriving;
  logic [CTX_W-1:0]     arriving_ctx;

  // Incoming flit
  pt_xc_req_head_t      head;
  pt_xc_hello_t         hello_head;
  logic                 pop;
  logic                 req_form;
  logic                 req_wait;
  logic                 hello_wait;
  logic                 head_ok;
  logic                 is_req;
  logic                 is_hello;
  logic [PEER_W-1:0]    src_peer;
  logic [CTX_W-1:0]     head_ctx;
  logic                 req_ok;
  logic [CTX_ROWS-1:0]  row_free;
  logic                 ctx_free;
  logic                 in_message_q;
  logic                 discard_q;
  logic [CTX_W-1:0]     msg_ctx_q;
  logic [FLIT_IX_W-1:0] flit_index_q;
  logic [FLIT_IX_W-1:0] flit_last_q;
  logic [XC_FLIT_W-1:0] low_q;
  logic                 body;
  logic                 body_last;
  logic                 abandon;
  logic                 start;
  logic                 complete;
  logic                 hello;
  logic [PEER_W-1:0]    hello_peer;

  // Action RAM
  logic                        write_q;
  logic [RAM_ADDR_W-1:0]       write_addr_q;
  logic [2*XC_FLIT_W-1:0]      write_raw_q;
  pt_action_t                  write_action;
  logic                        write_substituted;
  logic                        ram_req;
  logic [RAM_ADDR_W-1:0]       ram_addr;
  logic [ACT_W-1:0]            ram_rdata;

  // Dispatch order
  logic [PEERS-1:0]  eligible;
  logic [PEERS-1:0]  peer_grant;
  logic [PEER_W-1:0] peer_pick;
  logic              show_load;
  logic [CTX_W-1:0]  show_ctx;
  logic              shown_valid_q;
  logic [CTX_W-1:0]  shown_ctx_q;
  logic              shown_taken;
  pt_sd_req_t        shown_req;
  pt_sd_req_t        shown_req_q;

  // Answers
  logic                            ack_push;
  logic                            ack_push_ready;
  logic [XC_FLIT_W-1:0]            ack_push_flit;
  logic [$clog2(ACK_DEPTH+1)-1:0]  ack_count;
  logic [CTX_W-1:0]                answer_ctx;
  logic                            answer;
  logic                            answer_sent;
  pt_xc_ack_t                      ack_flit;
  logic [PEERS-1:0]                hello_ack_pend_q;
  logic [PEERS-1:0]                peer_idle;
  logic [PEERS-1:0]                hello_ack_ready;
  logic [PEER_W-1:0]               hello_ack_peer;
  logic                            hello_ack_push;
  pt_xc_hello_t                    hello_ack_flit;
  logic [PEERS-1:0][XC_GEN_W-1:0]  hello_ack_gen_q;
  logic [XC_GEN_W-1:0]             hello_ack_gen;
  // verilog_format: on

  // ===========================================================================
  // Head register
  // ===========================================================================
  // The flit at the head of the buffer is registered with its context number,
  // in binary and one-hot, so the context check below starts from flops. The
  // buffer returns the credit when the flit moves here, which leaves one flit
  // of room beyond the credits.
  assign arriving     = pt_xc_req_head_t'(rx_flit_i);
  assign arriving_ctx = CTX_W'({peer_of(arriving.src, cluster_id_i), arriving.tracker});
  assign rx_ready_o   = !flit_valid_q || pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
    end else if (rx_ready_o) begin
      flit_valid_q <= rx_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_valid_i && rx_ready_o) begin
      flit_q      <= rx_flit_i;
      flit_head_q <= rx_head_i;
      flit_tail_q <= rx_tail_i;
      flit_ctx_q  <= arriving_ctx;
      flit_row_q  <= CTX_ROWS'(1) << arriving_ctx;
    end
  end

  // ===========================================================================
  // Incoming flits
  // ===========================================================================
  // A REQ whose context is still in use waits at the head of the channel,
  // and so does a HELLO until the link unit can handle it. Every other flit
  // is taken at once.
  assign head       = pt_xc_req_head_t'(flit_q);
  assign hello_head = pt_xc_hello_t'(flit_q);
  assign head_ok    = head.dst == cluster_id_i && head.src != cluster_id_i;
  assign head_ctx   = flit_ctx_q;
  assign src_peer   = head_ctx[CTX_W-1:1];
  assign is_req     = flit_head_q && head_ok && head.msg == XC_MSG_REQ;
  assign is_hello   = flit_head_q && head_ok && head.msg == XC_MSG_HELLO && flit_tail_q;
  assign req_form   = is_req && !flit_tail_q && head.count != '0 && head.count <= 4'(MAX_ACTIONS);
  assign ctx_free   = (flit_row_q & row_free) != '0 ||
                      (in_message_q && !discard_q && msg_ctx_q == head_ctx);
  assign req_ok     = req_form && ctx_free;
  assign req_wait   = flit_valid_q && req_form && !ctx_free;

  always_comb begin
    for (int unsigned row = 0; row < CTX_ROWS; row++) begin
      row_free[row] = state_q[row] == CTX_FREE;
    end
  end

  assign hello_wait      = flit_valid_q && is_hello;
  assign hello_wait_o    = hello_wait;
  assign hello_cluster_o = head.src;

  assign pop = flit_valid_q && !req_wait && !(hello_wait && !hello_i);

  // A head flit inside a message ends that message, which is dropped. So do a
  // tail that comes early and a message longer than its count.
  assign body      = pop && !flit_head_q && in_message_q && !discard_q;
  assign body_last = flit_index_q == flit_last_q;
  assign complete  = body && body_last && flit_tail_q;
  assign abandon   = in_message_q && !discard_q &&
                     ((pop && flit_head_q) || (body && (body_last != flit_tail_q)));
  // A REQ that may start is neither waiting nor a HELLO, so it needs no pop
  assign start     = flit_valid_q && req_ok;
  assign hello      = hello_i;
  assign hello_peer = src_peer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_message_q <= 1'b0;
      discard_q    <= 1'b0;
      msg_ctx_q    <= '0;
      flit_index_q <= '0;
      flit_last_q  <= '0;
    end else if (pop) begin
      if (flit_head_q) begin
        in_message_q <= !flit_tail_q;
        discard_q    <= !req_ok;
        msg_ctx_q    <= head_ctx;
        flit_index_q <= '0;
        flit_last_q  <= FLIT_IX_W'({head.count, 1'b0} - 1'b1);
      end else begin
        if (flit_tail_q) begin
          in_message_q <= 1'b0;
        end
        if (body && body_last) begin
          discard_q <= 1'b1;
        end
        flit_index_q <= flit_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (body && !flit_index_q[0]) begin
      low_q <= flit_q;
    end
  end

  // ===========================================================================
  // Action RAM, one write per two flits
  // ===========================================================================
  // Writes win the port, so the distributor's reads wait for a cycle at most
  // every other cycle. Its address holds 16 contexts of 8 actions in the lower
  // half of a 256-entry macro.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= body && flit_index_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (body && flit_index_q[0]) begin
      write_addr_q <= RAM_ADDR_W'({msg_ctx_q, flit_index_q[ACT_IX_W:1]});
      write_raw_q  <= {flit_q, low_q};
    end
  end

  always_comb begin
    write_action = pt_decode_action(pt_sd_raw_action_t'(write_raw_q), write_substituted);
  end

  assign rmt_rd_ready_o = !write_q;
  assign ram_req        = write_q || rmt_rd_valid_i;
  assign ram_addr       = write_q ? write_addr_q :
                                    RAM_ADDR_W'({CTX_W'(rmt_rd_ctx_i), rmt_rd_index_i});

  pt_ram_1rw #(
    .DEPTH (RAM_DEPTH),
    .WIDTH (ACT_W)
  ) u_actions (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (ram_req),
    .we_i    (write_q),
    .addr_i  (ram_addr),
    .wdata_i (write_action),
    .rdata_o (ram_rdata)
  );

  assign rmt_rd_o = pt_action_t'(ram_rdata);

  // ===========================================================================
  // Contexts
  // ===========================================================================
  // HELLO drops every context of its sender. One that the distributor already
  // holds finishes locally, without an ACK, and keeps the context until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {CTX_ROWS{CTX_FREE}};
      drop_q  <= '0;
      older_q <= '0;
    end else begin
      if (abandon) begin
        state_q[msg_ctx_q] <= CTX_FREE;
      end
      for (int unsigned row = 0; row < CTX_ROWS; row++) begin
        if (start && flit_row_q[row]) begin
          state_q[row] <= CTX_RECV;
          drop_q[row]  <= 1'b0;
        end
      end
      if (complete) begin
        state_q[msg_ctx_q] <= CTX_READY;
        if (state_q[msg_ctx_q^CTX_W'(1)] != CTX_READY) begin
          older_q[msg_ctx_q[CTX_W-1:1]] <= msg_ctx_q[0];
        end
      end

      if (show_load) begin
        state_q[show_ctx] <= CTX_SHOWN;
        older_q[peer_pick] <= !older_q[peer_pick];
      end
      if (shown_taken) begin
        state_q[shown_ctx_q] <= CTX_TAKEN;
      end
      if (answer) begin
        state_q[answer_ctx] <= CTX_FREE;
      end

      if (hello) begin
        for (int unsigned tracker = 0; tracker < XC_TRACKERS; tracker++) begin
          // A context offered in this very cycle is already on its way
          unique case (state_q[{hello_peer, 1'(tracker)}])
            CTX_RECV: state_q[{hello_peer, 1'(tracker)}] <= CTX_FREE;
            CTX_READY: begin
              if (show_load && show_ctx == {hello_peer, 1'(tracker)}) begin
                drop_q[{hello_peer, 1'(tracker)}] <= 1'b1;
              end else begin
                state_q[{hello_peer, 1'(tracker)}] <= CTX_FREE;
              end
            end
            CTX_SHOWN, CTX_TAKEN: drop_q[{hello_peer, 1'(tracker)}] <= 1'b1;
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      seq_q[head_ctx]    <= head.seq;
      harts_q[head_ctx]  <= head.harts;
      origin_q[head_ctx] <= head.origin;
      count_q[head_ctx]  <= COUNT_W'(head.count);
    end
  end

  // ===========================================================================
  // Dispatch order
  // ===========================================================================
  // Each cluster's requests are offered in the order they arrived, and the
  // clusters take turns.
  always_comb begin
    for (int unsigned peer = 0; peer < PEERS; peer++) begin
      eligible[peer] = state_q[{PEER_W'(peer), older_q[peer]}] == CTX_READY;
    end
  end

  pt_rr_arb #(
    .N (PEERS)
  ) u_peer_arb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (eligible),
    .advance_i     (show_load),
    .grant_o       (peer_grant),
    .grant_index_o (peer_pick)
  );

  assign shown_taken = shown_valid_q && rmt_ready_i;
  assign show_load   = (!shown_valid_q || shown_taken) && eligible != '0;
  assign show_ctx    = {peer_pick, older_q[peer_pick]};

  // The offered request is registered, so the distributor's hand-off logic
  // starts from flops.
  always_comb begin
    shown_req        = '0;
    shown_req.slot   = SLOT_W'(show_ctx);
    shown_req.seq    = seq_q[show_ctx];
    shown_req.origin = origin_q[show_ctx];
    shown_req.count  = count_q[show_ctx];
    shown_req.targets[{cluster_id_i, 4'b0000}+:HARTS_PER_CL] = harts_q[show_ctx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_valid_q <= 1'b0;
      shown_ctx_q   <= '0;
    end else if (show_load) begin
      shown_valid_q <= 1'b1;
      shown_ctx_q   <= show_ctx;
    end else if (shown_taken) begin
      shown_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (show_load) begin
      shown_req_q <= shown_req;
    end
  end

  assign rmt_valid_o = shown_valid_q;
  assign rmt_o       = shown_req_q;

  // ===========================================================================
  // ACK and HELLO_ACK
  // ===========================================================================
  // HELLO_ACK follows every ACK already queued, and is sent only once the
  // sender's contexts are free. HELLOs that wait together get one HELLO_ACK,
  // with the latest generation.
  assign answer_ctx      = CTX_W'(rmt_ack_ctx_i);
  assign answer_sent     = rmt_ack_valid_i && !drop_q[answer_ctx];
  assign rmt_ack_ready_o = drop_q[answer_ctx] || ack_push_ready;
  assign answer          = rmt_ack_valid_i && rmt_ack_ready_o;

  always_comb begin
    ack_flit         = '0;
    ack_flit.msg     = XC_MSG_ACK;
    ack_flit.src     = cluster_id_i;
    ack_flit.dst     = cluster_of(answer_ctx[CTX_W-1:1], cluster_id_i);
    ack_flit.tracker = answer_ctx[0];
    ack_flit.seq     = seq_q[answer_ctx];
    ack_flit.status  = rmt_ack_word_i;
  end

  always_comb begin
    for (int unsigned peer = 0; peer < PEERS; peer++) begin
      peer_idle[peer] = state_q[{PEER_W'(peer), 1'b0}] == CTX_FREE &&
                        state_q[{PEER_W'(peer), 1'b1}] == CTX_FREE;
    end
    hello_ack_peer = '0;
    for (int peer = PEERS - 1; peer >= 0; peer--) begin
      if (hello_ack_ready[peer]) begin
        hello_ack_peer = PEER_W'(peer);
      end
    end
  end

  assign hello_ack_ready = hello_ack_pend_q & peer_idle;
  assign hello_ack_push  = hello_ack_ready != '0 && !answer_sent && ack_push_ready;

  always_comb begin
    hello_ack_flit     = '0;
    hello_ack_flit.msg = XC_MSG_HELLO_ACK;
    hello_ack_flit.src = cluster_id_i;
    hello_ack_flit.dst = cluster_of(hello_ack_peer, cluster_id_i);
    hello_ack_flit.gen = hello_ack_gen;
  end

  // Decoded, because the peer count is not a power of two
  always_comb begin
    hello_ack_gen = '0;
    for (int unsigned peer = 0; peer < PEERS; peer++) begin
      if (hello_ack_peer == PEER_W'(peer)) begin
        hello_ack_gen = hello_ack_gen_q[peer];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hello_ack_pend_q <= '0;
      hello_ack_gen_q  <= '0;
    end else begin
      if (hello_ack_push) begin
        hello_ack_pend_q[hello_ack_peer] <= 1'b0;
      end
      if (hello) begin
        hello_ack_pend_q[hello_peer] <= 1'b1;
        hello_ack_gen_q[hello_peer]  <= hello_head.gen;
      end
    end
  end

  assign ack_push      = answer_sent || hello_ack_push;
  assign ack_push_flit = answer_sent ? ack_flit : hello_ack_flit;

  pt_fifo #(
    .DEPTH (ACK_DEPTH),
    .T     (logic [XC_FLIT_W-1:0])
  ) u_ack_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (1'b0),
    .push_valid_i (ack_push),
    .push_ready_o (ack_push_ready),
    .push_i       (ack_push_flit),
    .pop_valid_o  (ack_valid_o),
    .pop_ready_i  (ack_ready_i),
    .pop_o        (ack_flit_o),
    .count_o      (ack_count)
  );

  // Actions were checked by the initiating cluster
  logic unused_decode;
  assign unused_decode = ^{write_substituted, ack_count, peer_grant, head.rsvd, head.tracker,
                           arriving.rsvd, arriving.harts, arriving.origin, arriving.count,
                           arriving.seq, arriving.dst, arriving.msg, hello_head.rsvd,
                           hello_head.pad, hello_head.dst, hello_head.src, hello_head.msg};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(recv_valid_known, {rmt_valid_o, ack_valid_o, hello_wait_o, rx_ready_o})
  `PT_ASSERT_STABLE(recv_rmt_stable, rmt_valid_o, rmt_ready_i, rmt_o)
  `PT_ASSERT(recv_shown_state, rmt_valid_o |-> state_q[shown_ctx_q] == CTX_SHOWN)
  `PT_ASSERT(recv_read_taken, rmt_rd_valid_i |-> 32'(rmt_rd_ctx_i) < CONTEXTS &&
                              state_q[CTX_W'(rmt_rd_ctx_i)] inside {CTX_SHOWN, CTX_TAKEN})
  `PT_ASSERT(recv_answer_taken, rmt_ack_valid_i |-> 32'(rmt_ack_ctx_i) < CONTEXTS &&
                                state_q[answer_ctx] == CTX_TAKEN)
  `PT_ASSERT(recv_body_ctx, body |-> state_q[msg_ctx_q] == CTX_RECV)
  `PT_ASSERT(recv_one_push, !(answer_sent && hello_ack_push))
  `PT_ASSERT(recv_hello_head, hello_i |-> hello_wait && pop)
  // A context holds one request at a time, and a REQ never takes a busy one
  `PT_ASSERT(recv_ctx_one, start |-> state_q[head_ctx] == CTX_FREE ||
                                     (in_message_q && !discard_q && msg_ctx_q == head_ctx))
  `PT_ASSERT(recv_req_waits, req_wait |-> !pop)
  `PT_ASSERT(recv_start_pops, start |-> pop)
  `PT_ASSERT(recv_row_onehot, flit_valid_q |-> flit_row_q == CTX_ROWS'(1) << flit_ctx_q)

  `PT_COVER(recv_start, start)
  `PT_COVER(recv_complete, complete)
  `PT_COVER(recv_abandon, abandon)
  `PT_COVER(recv_refused, pop && is_req && !req_ok)
  `PT_COVER(recv_req_wait, req_wait)
  `PT_COVER(recv_hello_behind_wait, hello && hello_ack_pend_q != '0)
  `PT_COVER(recv_hello_drops_taken, hello && drop_q != '0)
  `PT_COVER(recv_answer_dropped, answer && !answer_sent)
  `PT_COVER(recv_read_waits, rmt_rd_valid_i && !rmt_rd_ready_o)
  `PT_COVER(recv_hello_ack, hello_ack_push)

endmodule
