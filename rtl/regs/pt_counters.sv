// =============================================================================
// pt_counters.sv : programmable event counter bank
// =============================================================================

`include "pt_assert.svh"

module pt_counters
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
    parameter int unsigned NUM_HARTS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Events, registered at their source
    input pt_hart_event_t [NUM_HARTS-1:0] hart_event_i,
    input logic                           walk_restart_i,
    input logic                           sd_request_i,
    input logic                           sd_timeout_i,
    input logic                           ack_dropped_i,

    // Selects and controls
    input pt_event_e [COUNTERS-1:0]      event_i,
    input logic      [COUNTERS-1:0][3:0] hart_i,
    input logic      [COUNTERS-1:0]      cluster_i,
    input logic                          freeze_i,
    input logic                          clear_i,

    output logic [COUNTERS-1:0][COUNTER_W-1:0] count_o
);

  // verilog_format: off
  localparam int unsigned HART_W     = $clog2(NUM_HARTS + 1);
  localparam int unsigned BIT_EVENTS = 12;
  localparam int unsigned BIT_SUM_W  = 1 + HART_W;
  localparam int unsigned PAIR_SUM_W = 2 + HART_W;
  localparam int unsigned WIDE_SUM_W = PURGE_CNT_W + HART_W;
  localparam int unsigned INC_W      = WIDE_SUM_W;
  localparam int unsigned FLIGHT_MAX = WALK_SLOTS + 1 + (WALK_SKID + 1) * NUM_HARTS;
  localparam int unsigned FLIGHT_W   = $clog2(FLIGHT_MAX + 1);
  localparam int unsigned LOW_W      = COUNTER_W / 2;
  localparam int unsigned HIGH_W     = COUNTER_W - LOW_W;
  // verilog_format: on

  // ===========================================================================
  // Per-hart value of an event
  // ===========================================================================
  // walk_done only feeds the count of walks in flight
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [PURGE_CNT_W-1:0] hart_value(input pt_hart_event_t events,
                                                        input pt_event_e select);
    unique case (select)
      EV_ITLB_LOOKUP: return PURGE_CNT_W'(events.itlb_lookup);
      EV_ITLB_MISS:   return PURGE_CNT_W'(events.itlb_miss);
      EV_DTLB_LOOKUP: return PURGE_CNT_W'(events.dtlb_lookup);
      EV_DTLB_MISS:   return PURGE_CNT_W'(events.dtlb_miss);
      EV_L2_LOOKUP:   return PURGE_CNT_W'(events.l2_lookup);
      EV_L2_MISS:     return PURGE_CNT_W'(events.l2_miss);
      EV_MERGED_MISS: return PURGE_CNT_W'(events.merged_miss);
      EV_WALK:        return PURGE_CNT_W'(events.walk);
      EV_WALK_STALE:  return PURGE_CNT_W'(events.walk_stale);
      EV_STALE_FILL:  return PURGE_CNT_W'(events.stale_fill);
      EV_SD_ACTION:   return PURGE_CNT_W'(events.sd_action);
      EV_HOLD_CYCLES: return PURGE_CNT_W'(events.hold);
      EV_PURGED:      return events.purged;
      EV_OVERPURGED:  return events.overpurged;
      EV_ARRAY_ERROR: return PURGE_CNT_W'(events.array_error);
      default:        return '0;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic cluster_event(input pt_event_e select);
    return select inside {EV_WALK_CYCLES, EV_WALK_RESTART, EV_SD_REQUEST, EV_SD_TIMEOUT,
                          EV_ACK_DROPPED, EV_CYCLES};
  endfunction

  // ===========================================================================
  // E1: one hart per counter
  // ===========================================================================
  logic [COUNTERS-1:0][PURGE_CNT_W-1:0] pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else begin
      for (int unsigned c = 0; c < COUNTERS; c++) begin
        logic [PURGE_CNT_W-1:0] value;
        value = '0;
        for (int unsigned h = 0; h < NUM_HARTS; h++) begin
          if (32'(hart_i[c]) == h) begin
            value = hart_value(hart_event_i[h], event_i[c]);
          end
        end
        pick_q[c] <= value;
      end
    end
  end

  // ===========================================================================
  // E1 and E2: sums over the cluster
  // ===========================================================================
  logic [BIT_EVENTS-1:0][ NUM_HARTS-1:0]                  bit_value;
  logic [BIT_EVENTS-1:0][ BIT_SUM_W-1:0]                  bit_sum;
  logic [           1:0][ NUM_HARTS-1:0][            1:0] pair_value;
  logic [           1:0][PAIR_SUM_W-1:0]                  pair_sum;
  logic [           1:0][ NUM_HARTS-1:0][PURGE_CNT_W-1:0] wide_value;
  logic [           1:0][WIDE_SUM_W-1:0]                  wide_sum;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      bit_value[0][h]  = hart_event_i[h].itlb_lookup;
      bit_value[1][h]  = hart_event_i[h].itlb_miss;
      bit_value[2][h]  = hart_event_i[h].dtlb_lookup;
      bit_value[3][h]  = hart_event_i[h].dtlb_miss;
      bit_value[4][h]  = hart_event_i[h].l2_miss;
      bit_value[5][h]  = hart_event_i[h].merged_miss;
      bit_value[6][h]  = hart_event_i[h].walk;
      bit_value[7][h]  = hart_event_i[h].walk_done;
      bit_value[8][h]  = hart_event_i[h].stale_fill;
      bit_value[9][h]  = hart_event_i[h].sd_action;
      bit_value[10][h] = hart_event_i[h].hold;
      bit_value[11][h] = hart_event_i[h].walk_stale;
      pair_value[0][h] = hart_event_i[h].l2_lookup;
      pair_value[1][h] = hart_event_i[h].array_error;
      wide_value[0][h] = hart_event_i[h].purged;
      wide_value[1][h] = hart_event_i[h].overpurged;
    end
  end

  for (genvar e = 0; e < BIT_EVENTS; e++) begin : g_bit_sum
    pt_event_sum #(
        .N(NUM_HARTS),
        .W(1)
    ) u_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .value_i(bit_value[e]),
        .sum_o  (bit_sum[e])
    );
  end

  for (genvar e = 0; e < 2; e++) begin : g_pair_sum
    pt_event_sum #(
        .N(NUM_HARTS),
        .W(2)
    ) u_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .value_i(pair_value[e]),
        .sum_o  (pair_sum[e])
    );
  end

  for (genvar e = 0; e < 2; e++) begin : g_wide_sum
    pt_event_sum #(
        .N(NUM_HARTS),
        .W(PURGE_CNT_W)
    ) u_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .value_i(wide_value[e]),
        .sum_o  (wide_sum[e])
    );
  end

  function automatic logic [INC_W-1:0] sum_value(input pt_event_e select);
    unique case (select)
      EV_ITLB_LOOKUP: return INC_W'(bit_sum[0]);
      EV_ITLB_MISS:   return INC_W'(bit_sum[1]);
      EV_DTLB_LOOKUP: return INC_W'(bit_sum[2]);
      EV_DTLB_MISS:   return INC_W'(bit_sum[3]);
      EV_L2_MISS:     return INC_W'(bit_sum[4]);
      EV_MERGED_MISS: return INC_W'(bit_sum[5]);
      EV_WALK:        return INC_W'(bit_sum[6]);
      EV_WALK_STALE:  return INC_W'(bit_sum[11]);
      EV_STALE_FILL:  return INC_W'(bit_sum[8]);
      EV_SD_ACTION:   return INC_W'(bit_sum[9]);
      EV_HOLD_CYCLES: return INC_W'(bit_sum[10]);
      EV_L2_LOOKUP:   return INC_W'(pair_sum[0]);
      EV_ARRAY_ERROR: return INC_W'(pair_sum[1]);
      EV_PURGED:      return INC_W'(wide_sum[0]);
      EV_OVERPURGED:  return INC_W'(wide_sum[1]);
      default:        return '0;
    endcase
  endfunction

  // ===========================================================================
  // Cluster events
  // ===========================================================================
  // Walks in flight rise with each walk the walker accepts and fall with each
  // result a slice takes. Both sums come through the same two stages. A walk
  // is in a skid buffer, a walker slot, a join record or the result register.
  logic [FLIGHT_W-1:0] flight_q;
  logic                restart_q;
  logic                request_q;
  logic                timeout_q;
  logic                dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q  <= '0;
      restart_q <= 1'b0;
      request_q <= 1'b0;
      timeout_q <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      flight_q  <= flight_q + FLIGHT_W'(bit_sum[6]) - FLIGHT_W'(bit_sum[7]);
      restart_q <= walk_restart_i;
      request_q <= sd_request_i;
      timeout_q <= sd_timeout_i;
      dropped_q <= ack_dropped_i;
    end
  end

  function automatic logic [INC_W-1:0] cluster_value(input pt_event_e select);
    unique case (select)
      EV_WALK_CYCLES:  return INC_W'(flight_q);
      EV_WALK_RESTART: return INC_W'(restart_q);
      EV_SD_REQUEST:   return INC_W'(request_q);
      EV_SD_TIMEOUT:   return INC_W'(timeout_q);
      EV_ACK_DROPPED:  return INC_W'(dropped_q);
      EV_CYCLES:       return INC_W'(1);
      default:         return '0;
    endcase
  endfunction

  // ===========================================================================
  // E3: increment, E4: counters
  // ===========================================================================
  logic [COUNTERS-1:0][    INC_W-1:0] inc_q;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count_q;
  logic [COUNTERS-1:0]                carry_q;
  logic                               clear_q;

  // The freeze is the next value of CNT_CTRL[0], so zeroed increments stop
  // the counters from the cycle the register is set. This keeps the freeze
  // off the enables of the 384 counter flops and their adders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      for (int unsigned c = 0; c < COUNTERS; c++) begin
        if (freeze_i) begin
          inc_q[c] <= '0;
        end else if (cluster_event(event_i[c])) begin
          inc_q[c] <= cluster_value(event_i[c]);
        end else if (cluster_i[c]) begin
          inc_q[c] <= sum_value(event_i[c]);
        end else begin
          inc_q[c] <= INC_W'(pick_q[c]);
        end
      end
    end
  end

  // The clear comes straight from the APB access, so it is registered before
  // it reaches the counters. The counts read as zero in the cycle between, so
  // an access right after the clearing write already sees it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_i;
    end
  end

  // The lower half adds the increment and registers its carry, which the
  // upper half adds in the next cycle, so no carry runs through 48 bits in one
  // cycle. The outputs add the carry in flight, so every read is exact.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      carry_q <= '0;
    end else if (clear_q) begin
      count_q <= '0;
      carry_q <= '0;
    end else begin
      for (int unsigned c = 0; c < COUNTERS; c++) begin
        logic [LOW_W:0] low_sum;
        low_sum = (LOW_W + 1)'(count_q[c][LOW_W-1:0]) + (LOW_W + 1)'(inc_q[c]);
        count_q[c][LOW_W-1:0]         <= low_sum[LOW_W-1:0];
        count_q[c][COUNTER_W-1:LOW_W] <= count_q[c][COUNTER_W-1:LOW_W] + HIGH_W'(carry_q[c]);
        carry_q[c]                    <= low_sum[LOW_W];
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < COUNTERS; c++) begin
      count_o[c] = {count_q[c][COUNTER_W-1:LOW_W] + HIGH_W'(carry_q[c]), count_q[c][LOW_W-1:0]};
      if (clear_q) begin
        count_o[c] = '0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT(counters_flight_no_underflow,
             flight_q + FLIGHT_W'(bit_sum[6]) >= FLIGHT_W'(bit_sum[7]))
  `PT_ASSERT(counters_flight_bound, 32'(flight_q) <= FLIGHT_MAX)
  `PT_STATIC_ASSERT(counters_harts_fit, NUM_HARTS <= 16)
  `PT_STATIC_ASSERT(counters_increment_fits, INC_W < LOW_W)

endmodule
