// Matching of one aggressor against the opposite side, from its best level down.
//
// Inside a level we keep a working copy of the level record and read the next order while the
// current fill is written back. When we enter a level we ask the level index for the next worse
// level, and read that level's head order as soon as the answer is back, so a level move costs no
// more than a move inside a level. An emptied level is written back or removed once, when we
// leave it, and the index takes its new best from the answer we asked for.

`include "ame_assert.svh"

module ame_match_sweep
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start on the best opposite level, whose record read is already on its way
    input  logic             start_i,
    input  qty_t             remaining_i,
    input  price_t           price_i,
    input  logic             is_buy_i,
    input  price_t           base_i,
    input  level_id_t        level_i,
    input  price_t           level_price_i,
    input  logic             dynamic_on_i,
    input  logic      [33:0] band_low_i,
    input  logic      [33:0] band_high_i,
    input  outcome_t         fill_oc_i,
    output logic             busy_o,
    output logic             done_o,
    output logic             done_rest_o,
    output logic             done_breach_o,
    output qty_t             remaining_o,
    output logic             filled_o,
    output price_t           last_fill_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,

    input  logic     map_ready_i,
    output logic     map_push_o,
    output map_req_t map_req_o,

    input  logic             store_ready_i,
    input  logic       [1:0] store_got_i,
    input  logic             store_pending_i,
    input  store_rsp_t       store_rsp_i    [2],
    output logic             store_push_o,
    output logic       [1:0] store_capture_o,
    output store_req_t       store_req_o,

    input  logic    lx_ready_i,
    input  logic    lx_got_i,
    input  level_rec_t lx_rec_i,
    output logic    lx_push_o,
    output lx_req_t lx_req_o,

    input  logic       next_ready_i,
    input  logic       next_idle_i,
    input  logic       next_got_i,
    input  logic       next_found_i,
    input  level_id_t  next_level_i,
    input  level_rec_t next_rec_i,
    output logic       next_push_o,
    output level_key_t next_key_o
);

  typedef enum logic [2:0] {
    SW_IDLE,
    SW_LEVEL,
    SW_ORDER,
    SW_EMIT,
    SW_MOVE
  } sweep_state_e;

  typedef enum logic [2:0] {
    PF_IDLE,
    PF_NEXT,
    PF_HEAD_READ,
    PF_HEAD,
    PF_READY,
    PF_NONE
  } prefetch_state_e;

  // Aggressor
  sweep_state_e state_q, state_d;
  qty_t remaining_q, remaining_d;
  logic filled_q, filled_d;
  price_t last_fill_q, last_fill_d;
  price_t        limit_q;
  logic          is_buy_q;
  price_t        base_q;
  logic          dynamic_on_q;
  logic   [33:0] band_low_q;
  logic   [33:0] band_high_q;

  // Level and order being matched
  level_id_t level_q, level_d;
  level_rec_t level_rec_q, level_rec_d;
  price_t level_price_q, level_price_d;
  logic from_prefetch_q, from_prefetch_d;
  handle_t order_q, order_d;
  store_rsp_t order_rsp_q, order_rsp_d;
  qty_t fill_q, fill_d;
  logic passive_done_q, passive_done_d;
  logic level_gone_q, level_gone_d;

  // Next level
  prefetch_state_e prefetch_q, prefetch_d;
  level_id_t  next_level_q;
  level_rec_t next_rec_q;
  price_t     next_price_q;
  logic       next_cross_q;
  logic       next_breach_q;
  store_rsp_t next_head_q;

  store_rsp_t order_in;
  logic       order_ready;
  logic       fill_store_push;
  logic       move;
  logic       move_fire;
  logic       prefetch_push;

  // Price of a slot in a window, without a carry chain behind the subtract
  function automatic price_t level_price(price_t base, slot_t slot);
    logic [31-SlotW:0] upper;
    upper = base[31:SlotW];
    if (slot < base[SlotW-1:0]) begin
      upper = upper + 1'b1;
    end
    return price_t'({upper, slot});
  endfunction

  assign busy_o      = state_q != SW_IDLE;
  assign remaining_o = remaining_q;
  assign filled_o    = filled_d;
  assign last_fill_o = last_fill_d;
  assign order_in    = from_prefetch_q ? next_head_q : store_rsp_i[0];
  assign order_ready = from_prefetch_q || store_got_i[0];
  assign next_key_o  = state_q == SW_LEVEL ? lx_rec_i.key : next_rec_q.key;

  // A level move waits for the next level's head order, or for the answer that there is none
  assign move        = prefetch_q == PF_READY || prefetch_q == PF_NONE;

  always_comb begin
    state_d         = state_q;
    remaining_d     = remaining_q;
    filled_d        = filled_q;
    last_fill_d     = last_fill_q;
    level_d         = level_q;
    level_rec_d     = level_rec_q;
    level_price_d   = level_price_q;
    from_prefetch_d = from_prefetch_q;
    order_d         = order_q;
    order_rsp_d     = order_rsp_q;
    fill_d          = fill_q;
    passive_done_d  = passive_done_q;
    level_gone_d    = level_gone_q;
    prefetch_d      = prefetch_q;

    done_o          = 1'b0;
    done_rest_o     = 1'b0;
    done_breach_o   = 1'b0;
    emit_o          = 1'b0;
    emit_oc_o       = fill_oc_i;
    map_push_o      = 1'b0;
    map_req_o       = '{op: MAP_DELETE_HANDLE, key: '0, handle: order_q};
    fill_store_push = 1'b0;
    store_capture_o = '0;
    store_req_o     = '0;
    lx_push_o       = 1'b0;
    lx_req_o        = '0;
    next_push_o     = 1'b0;
    move_fire       = 1'b0;

    unique case (state_q)
      SW_IDLE: begin
        if (start_i) begin
          remaining_d     = remaining_i;
          filled_d        = 1'b0;
          level_d         = level_i;
          level_price_d   = level_price_i;
          from_prefetch_d = 1'b0;
          prefetch_d      = PF_IDLE;
          state_d         = SW_LEVEL;
        end
      end

      // First level: head order read and next-level request go out together
      SW_LEVEL: begin
        if (lx_got_i && store_ready_i && next_ready_i && next_idle_i && !store_pending_i) begin
          level_rec_d        = lx_rec_i;
          fill_store_push    = 1'b1;
          store_capture_o    = 2'b01;
          store_req_o.op     = STORE_READ;
          store_req_o.handle = lx_rec_i.head;
          next_push_o        = 1'b1;
          prefetch_d         = PF_NEXT;
          state_d            = SW_ORDER;
        end
      end

      // Fill size and every quantity after it, selected by one compare
      SW_ORDER: begin
        if (order_ready && store_ready_i) begin
          from_prefetch_d = 1'b0;
          order_d         = order_in.handle;
          order_rsp_d     = order_in;
          passive_done_d  = order_in.body.display_qty <= remaining_q;
          level_gone_d    = passive_done_d && order_in.handle == level_rec_q.tail;
          if (passive_done_d) begin
            fill_d                       = order_in.body.display_qty;
            remaining_d                  = remaining_q - order_in.body.display_qty;
            order_rsp_d.body.display_qty = '0;
            level_rec_d.display_qty      = level_rec_q.display_qty - order_in.body.display_qty;
            level_rec_d.total_qty        = level_rec_q.total_qty - order_in.body.display_qty;
            level_rec_d.head             = order_in.next;
          end else begin
            fill_d                       = remaining_q;
            remaining_d                  = '0;
            order_rsp_d.body.display_qty = order_in.body.display_qty - remaining_q;
            level_rec_d.display_qty      = level_rec_q.display_qty - remaining_q;
            level_rec_d.total_qty        = level_rec_q.total_qty - remaining_q;
          end
          if (order_in.handle != level_rec_q.tail && order_in.body.display_qty < remaining_q) begin
            fill_store_push    = 1'b1;
            store_capture_o    = 2'b01;
            store_req_o.op     = STORE_READ;
            store_req_o.handle = order_in.next;
          end
          state_d = SW_EMIT;
        end
      end

      SW_EMIT: begin
        if (out_free_i && map_ready_i && store_ready_i && lx_ready_i && next_ready_i) begin
          emit_o                    = 1'b1;
          emit_oc_o.kind            = OC_FILL;
          emit_oc_o.price           = level_price_q;
          emit_oc_o.quantity        = fill_q;
          emit_oc_o.leaves          = remaining_q;
          emit_oc_o.last            = remaining_q == '0;
          emit_oc_o.passive_session = order_rsp_q.body.session;
          emit_oc_o.passive_handle  = order_q;
          emit_oc_o.passive_leaves  = order_rsp_q.body.display_qty;
          emit_oc_o.md_valid        = 1'b1;
          emit_oc_o.md_side         = is_buy_q ? SIDE_SELL : SIDE_BUY;
          emit_oc_o.md_price        = level_price_q;
          emit_oc_o.md_qty          = level_gone_q ? '0 : level_rec_q.display_qty;
          filled_d                  = 1'b1;
          last_fill_d               = level_price_q;

          fill_store_push           = 1'b1;
          if (passive_done_q) begin
            map_push_o          = 1'b1;
            store_req_o.op      = STORE_FREE;
            store_req_o.handle  = order_q;
            store_req_o.session = order_rsp_q.body.session;
          end else begin
            store_req_o.op      = STORE_WRITE;
            store_req_o.handle  = order_q;
            store_req_o.we_body = 1'b1;
            store_req_o.body    = order_rsp_q.body;
          end

          if (level_gone_q) begin
            lx_push_o      = 1'b1;
            lx_req_o.op    = LX_REMOVE;
            lx_req_o.key   = level_rec_q.key;
            lx_req_o.level = level_q;
          end else if (remaining_q == '0) begin
            lx_push_o      = 1'b1;
            lx_req_o.op    = LX_WRITE;
            lx_req_o.level = level_q;
            lx_req_o.rec   = level_rec_q;
          end

          if (remaining_q == '0) begin
            done_o     = 1'b1;
            prefetch_d = PF_IDLE;
            state_d    = SW_IDLE;
          end else if (level_gone_q) begin
            state_d   = SW_MOVE;
            move_fire = move;
          end else begin
            state_d = SW_ORDER;
          end
        end
      end

      SW_MOVE: move_fire = move && next_ready_i;

      default: state_d = SW_IDLE;
    endcase

    // Level move, straight from the last fill of a level when the next one is ready
    if (move_fire) begin
      if (prefetch_q == PF_NONE || !next_cross_q) begin
        done_o      = 1'b1;
        done_rest_o = 1'b1;
        prefetch_d  = PF_IDLE;
        state_d     = SW_IDLE;
      end else if (next_breach_q) begin
        done_o        = 1'b1;
        done_breach_o = 1'b1;
        prefetch_d    = PF_IDLE;
        state_d       = SW_IDLE;
      end else begin
        level_d         = next_level_q;
        level_rec_d     = next_rec_q;
        level_price_d   = next_price_q;
        from_prefetch_d = 1'b1;
        next_push_o     = 1'b1;
        prefetch_d      = PF_NEXT;
        state_d         = SW_ORDER;
      end
    end

    // Next level, dropped when the sweep ends
    prefetch_push = 1'b0;
    unique case (done_o ? PF_IDLE : prefetch_q)
      // The head read goes out with the answer if the store channel is free then
      PF_NEXT, PF_HEAD_READ: begin
        if (prefetch_q == PF_HEAD_READ || (next_got_i && next_found_i)) begin
          prefetch_d = PF_HEAD_READ;
          if (!fill_store_push && store_ready_i) begin
            prefetch_push      = 1'b1;
            store_capture_o    = 2'b10;
            store_req_o        = '0;
            store_req_o.op     = STORE_READ;
            store_req_o.handle = prefetch_q == PF_NEXT ? next_rec_i.head : next_rec_q.head;
            prefetch_d         = PF_HEAD;
          end
        end else if (next_got_i) begin
          prefetch_d = PF_NONE;
        end
      end
      PF_HEAD: begin
        if (store_got_i[1]) begin
          prefetch_d = PF_READY;
        end
      end
      default: ;
    endcase
  end

  assign store_push_o = fill_store_push || prefetch_push;

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SW_IDLE;
      prefetch_q      <= PF_IDLE;
      from_prefetch_q <= 1'b0;
      filled_q        <= 1'b0;
    end else begin
      state_q         <= state_d;
      prefetch_q      <= prefetch_d;
      from_prefetch_q <= from_prefetch_d;
      filled_q        <= filled_d;
    end
  end

  always_ff @(posedge clk_i) begin
    remaining_q    <= remaining_d;
    last_fill_q    <= last_fill_d;
    level_q        <= level_d;
    level_rec_q    <= level_rec_d;
    level_price_q  <= level_price_d;
    order_q        <= order_d;
    order_rsp_q    <= order_rsp_d;
    fill_q         <= fill_d;
    passive_done_q <= passive_done_d;
    level_gone_q   <= level_gone_d;
    if (state_q == SW_IDLE && start_i) begin
      limit_q      <= price_i;
      is_buy_q     <= is_buy_i;
      base_q       <= base_i;
      dynamic_on_q <= dynamic_on_i;
      band_low_q   <= band_low_i;
      band_high_q  <= band_high_i;
    end
    if (prefetch_q == PF_NEXT && next_got_i) begin
      next_level_q <= next_level_i;
      next_rec_q   <= next_rec_i;
      next_price_q <= level_price(base_q, next_rec_i.key.slot);
    end
    if (prefetch_q == PF_HEAD_READ || prefetch_q == PF_HEAD) begin
      next_cross_q <= is_buy_q ? next_price_q <= limit_q : next_price_q >= limit_q;
      next_breach_q <= dynamic_on_q && ($signed(
          {{2{next_price_q[31]}}, next_price_q}
      ) < $signed(
          band_low_q
      ) || $signed(
          {{2{next_price_q[31]}}, next_price_q}
      ) > $signed(
          band_high_q
      ));
    end
    if (prefetch_q == PF_HEAD && store_got_i[1]) begin
      next_head_q <= store_rsp_i[1];
    end
  end

  `AME_ASSERT(StartWhenIdle, start_i |-> state_q == SW_IDLE, clk_i, rst_ni)
  `AME_ASSERT(OneStorePush, !(fill_store_push && prefetch_push), clk_i, rst_ni)
  `AME_ASSERT(MoveFromReadyLevel,
              (move_fire && prefetch_q == PF_READY && next_cross_q) |-> next_level_q != level_q,
              clk_i, rst_ni)
  `AME_ASSERT(NextLevelWorse,
              prefetch_q == PF_READY |-> (is_buy_q ? $signed(next_price_q) > $signed(level_price_q)
              : $signed(next_price_q) < $signed(level_price_q)), clk_i, rst_ni)
  `AME_ASSERT(NoPrefetchWhenIdle, state_q == SW_IDLE |-> !store_push_o && !next_push_o, clk_i,
              rst_ni)

  `AME_COVER(LevelMove_C, move_fire && prefetch_q == PF_READY && next_cross_q && !next_breach_q,
             clk_i, rst_ni)

endmodule
