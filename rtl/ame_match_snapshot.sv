// Depth snapshot of one instrument: a begin outcome, the best levels of each side, an end outcome.
//
// We start both walks of the level stream together, bids on walk 0 and asks on walk 1, so the
// ask walk has its first level ready by the time the bids are done. Each popped level goes out
// as a snapshot level outcome in the same cycle, which is why a pop waits for the output
// register. A side ends on its last entry, or when the depth is reached, in which case we stop
// its walk.

`include "ame_assert.svh"

module ame_match_snapshot
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               start_i,
    input  instr_t             instrument_i,
    input  price_t             base_i,
    input  price_t             last_price_i,
    input  instr_state_e       state_i,
    input  logic         [7:0] depth_i,
    output logic               busy_o,
    output logic               done_o,

    output logic        [NumWalks-1:0] walk_start_o,
    output walk_req_t                  walk_req_o  [NumWalks],
    input  logic        [NumWalks-1:0] walk_valid_i,
    output logic        [NumWalks-1:0] walk_ready_o,
    input  walk_level_t                walk_i      [NumWalks],
    output logic        [NumWalks-1:0] walk_stop_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o
);

  localparam int unsigned BidWalk = 0;
  localparam int unsigned TotalW = 9;

  typedef enum logic [2:0] {
    SN_IDLE,
    SN_LAUNCH,
    SN_BEGIN,
    SN_BIDS,
    SN_ASKS,
    SN_END
  } snap_state_e;

  snap_state_e state_q, state_d;
  instr_t instrument_q;
  price_t base_q;
  price_t last_price_q;
  instr_state_e instr_state_q;
  logic [7:0] depth_q;
  logic [7:0] count_q, count_d;
  logic [TotalW-1:0] total_q, total_d;

  logic        side_active;
  logic        side_walk;
  walk_level_t entry;
  logic        entry_valid;
  logic        pop;
  logic        depth_reached;
  snap_state_e side_next;

  assign busy_o = state_q != SN_IDLE;

  // Walk requests
  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      walk_req_o[w]            = '0;
      walk_req_o[w].instrument = instrument_q;
      walk_req_o[w].side       = w == BidWalk ? SIDE_BUY : SIDE_SELL;
      walk_req_o[w].base       = base_q;
    end
  end

  // Current side
  assign side_active   = state_q == SN_BIDS || state_q == SN_ASKS;
  assign side_walk     = state_q == SN_ASKS;
  assign entry         = walk_i[side_walk];
  assign entry_valid   = walk_valid_i[side_walk];
  assign pop           = side_active && entry_valid && out_free_i;
  assign depth_reached = count_q == depth_q - 8'd1;
  assign side_next     = state_q == SN_BIDS ? SN_ASKS : SN_END;

  always_comb begin
    walk_ready_o            = '0;
    walk_ready_o[side_walk] = side_active && out_free_i;
  end

  always_comb begin
    state_d              = state_q;
    count_d              = count_q;
    total_d              = total_q;
    done_o               = 1'b0;
    walk_start_o         = '0;
    walk_stop_o          = '0;
    emit_o               = 1'b0;
    emit_oc_o            = '0;

    emit_oc_o.kind       = OC_SNAPSHOT;
    emit_oc_o.instrument = msg_instr_t'(instrument_q);

    unique case (state_q)
      SN_IDLE: begin
        count_d = '0;
        total_d = '0;
        if (start_i) begin
          state_d = SN_LAUNCH;
        end
      end

      // A zero depth gives begin and end without touching the level stream
      SN_LAUNCH, SN_BEGIN: begin
        if (state_q == SN_LAUNCH && depth_q != '0) begin
          walk_start_o = '1;
        end
        emit_oc_o.snap_part = SNAP_BEGIN;
        emit_oc_o.price     = last_price_q;
        emit_oc_o.quantity  = qty_t'(instr_state_q);
        emit_o              = out_free_i;
        if (out_free_i) begin
          state_d = depth_q == '0 ? SN_END : SN_BIDS;
        end else begin
          state_d = SN_BEGIN;
        end
      end

      SN_BIDS, SN_ASKS: begin
        emit_oc_o.snap_part = SNAP_LEVEL;
        emit_oc_o.side      = side_e'(side_walk);
        emit_oc_o.price     = entry.price;
        emit_oc_o.quantity  = entry.rec.display_qty;
        if (pop) begin
          if (entry.last) begin
            count_d = '0;
            state_d = side_next;
          end else begin
            emit_o  = 1'b1;
            total_d = total_q + 1'b1;
            if (depth_reached) begin
              walk_stop_o[side_walk] = 1'b1;
              count_d                = '0;
              state_d                = side_next;
            end else begin
              count_d = count_q + 1'b1;
            end
          end
        end
      end

      SN_END: begin
        emit_oc_o.snap_part = SNAP_END;
        emit_oc_o.quantity  = qty_t'(total_q);
        emit_oc_o.last      = 1'b1;
        emit_o              = out_free_i;
        if (out_free_i) begin
          done_o  = 1'b1;
          state_d = SN_IDLE;
        end
      end

      default: state_d = SN_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SN_IDLE;
      count_q <= '0;
      total_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      total_q <= total_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SN_IDLE && start_i) begin
      instrument_q  <= instrument_i;
      base_q        <= base_i;
      last_price_q  <= last_price_i;
      instr_state_q <= state_i;
      depth_q       <= depth_i;
    end
  end

  // Checks
  `AME_ASSERT(StartWhenIdle_A, start_i |-> state_q == SN_IDLE, clk_i, rst_ni)
  `AME_ASSERT(EmitWhenFree_A, emit_o |-> out_free_i, clk_i, rst_ni)
  `AME_ASSERT(CountBelowDepth_A, side_active |-> count_q < depth_q, clk_i, rst_ni)
  `AME_ASSERT(TotalBound_A, total_q <= TotalW'({depth_q, 1'b0}), clk_i, rst_ni)
  `AME_ASSERT(StopOnlyActive_A, walk_stop_o != '0 |-> pop, clk_i, rst_ni)
  `AME_ASSERT(EntryHeld_A,
              (side_active && entry_valid && !out_free_i) |=> entry_valid && $stable(entry),
              clk_i, rst_ni)
  `AME_ASSERT_KNOWN(StateKnown_A, state_q, clk_i, rst_ni)

  `AME_COVER(DepthReached_C, pop && !entry.last && depth_reached, clk_i, rst_ni)
  `AME_COVER(SideEnded_C, pop && entry.last, clk_i, rst_ni)
  `AME_COVER(LevelHeldBack_C, side_active && entry_valid && !out_free_i, clk_i, rst_ni)

endmodule
