// Next level of a sweep. We pop it from the walk while the sweep still fills in the current
// level, test it against the limit and the dynamic band, and read its head order on the second
// capture slot whenever the store has a free cycle. When the head is an iceberg we read its
// extension as well. A level move then takes the level, its head and, if it has come, the
// extension from here.

`include "ame_assert.svh"

module ame_match_lookahead
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    // The sweep's latched request, of which only the price tests' fields are read
    // verilator lint_off UNUSEDSIGNAL
    input sweep_req_t req_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [33:0] band_low_i,
    input logic [33:0] band_high_i,
    input logic active_i,
    input logic clear_i,
    input logic move_fire_i,
    input logic fill_push_i,

    input  logic        walk_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  walk_level_t walk_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        walk_ready_o,
    output logic        walk_inside_o,

    input  logic       store_ready_i,
    input  logic       store_pending_i,
    input  logic       store_got_i,
    input  store_rsp_t store_rsp_i,
    output logic       store_push_o,
    output handle_t    store_handle_o,

    output logic       move_o,
    output logic       ready_o,
    output logic       end_o,
    output level_id_t  level_o,
    output level_rec_t rec_o,
    output price_t     price_o,
    output sweep_end_e end_cause_o,
    output store_rsp_t head_o,
    output logic       ext_valid_o,
    output store_rsp_t ext_o
);

  typedef enum logic [2:0] {
    PF_IDLE,
    PF_READ,
    PF_WAIT,
    PF_EXT_READ,
    PF_EXT_WAIT,
    PF_READY,
    PF_END
  } prefetch_state_e;

  prefetch_state_e state_q, state_d;
  logic ext_valid_q;
  logic crosses;
  logic breaches;

  // Price tests on the offered entry
  always_comb begin
    if (req_i.market) begin
      crosses = 1'b1;
    end else if (req_i.side == SIDE_BUY) begin
      crosses = $signed(walk_i.price) <= $signed(req_i.limit);
    end else begin
      crosses = $signed(walk_i.price) >= $signed(req_i.limit);
    end
    breaches = req_i.band_on &&
        ($signed({{2{walk_i.price[31]}}, walk_i.price}) < $signed(band_low_i) ||
         $signed({{2{walk_i.price[31]}}, walk_i.price}) > $signed(band_high_i));
  end

  assign walk_inside_o = !walk_i.last && crosses && !breaches;

  // A level move waits for the next level's head order, or for the news that there is none
  assign move_o = state_q inside {PF_EXT_READ, PF_EXT_WAIT, PF_READY, PF_END} ||
      (state_q == PF_WAIT && store_got_i);
  assign ext_valid_o = state_q == PF_READY && ext_valid_q;
  assign ready_o = state_q == PF_READY;
  assign end_o = state_q == PF_END;

  // Pop, then read the head order if the level is one to fill
  always_comb begin
    state_d      = state_q;
    walk_ready_o = 1'b0;
    store_push_o = 1'b0;
    if (start_i || clear_i || move_fire_i) begin
      state_d = PF_IDLE;
    end
    if (active_i) begin
      if ((state_q == PF_IDLE || (move_fire_i && state_q != PF_END)) && walk_valid_i) begin
        walk_ready_o = 1'b1;
        if (!walk_inside_o) begin
          state_d = PF_END;
        end else if (!fill_push_i && store_ready_i && !store_pending_i) begin
          store_push_o = 1'b1;
          state_d      = PF_WAIT;
        end else begin
          state_d = PF_READ;
        end
      end else if (state_q == PF_READ && !fill_push_i && store_ready_i && !store_pending_i) begin
        store_push_o = 1'b1;
        state_d      = PF_WAIT;
      end else if (state_q == PF_WAIT && store_got_i && !move_fire_i) begin
        state_d = FeatIceberg && store_rsp_i.body.kind == KIND_ICEBERG_MAIN ? PF_EXT_READ : PF_READY;
      end else if (state_q == PF_EXT_READ && !move_fire_i && !fill_push_i && store_ready_i &&
                   !store_pending_i) begin
        store_push_o = 1'b1;
        state_d      = PF_EXT_WAIT;
      end else if (state_q == PF_EXT_WAIT && store_got_i && !move_fire_i) begin
        state_d = PF_READY;
      end
    end
  end

  always_comb begin
    if (walk_ready_o) begin
      store_handle_o = walk_i.rec.head;
    end else if (state_q == PF_EXT_READ) begin
      store_handle_o = head_o.next;
    end else begin
      store_handle_o = rec_o.head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PF_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_ready_o) begin
      level_o     <= walk_i.level;
      rec_o       <= walk_i.rec;
      price_o     <= walk_i.price;
      end_cause_o <= walk_i.last || !crosses ? SWEEP_NO_CROSS : SWEEP_BREACH;
    end
    if (store_got_i && state_q == PF_WAIT) begin
      head_o <= store_rsp_i;
    end
  end

  // Extension of an iceberg head
  if (FeatIceberg) begin : g_iceberg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ext_valid_q <= 1'b0;
      end else if (walk_ready_o) begin
        ext_valid_q <= 1'b0;
      end else if (state_q == PF_EXT_WAIT && store_got_i) begin
        ext_valid_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (store_got_i && state_q == PF_EXT_WAIT) begin
        ext_o <= store_rsp_i;
      end
    end
  end else begin : g_no_iceberg
    assign ext_valid_q = 1'b0;
    assign ext_o       = '0;
  end

  `AME_ASSERT(PopOnValid_A, walk_ready_o |-> walk_valid_i, clk_i, rst_ni)
  `AME_ASSERT(ReadWhenFree_A, store_push_o |-> !fill_push_i && store_ready_i, clk_i, rst_ni)

endmodule
