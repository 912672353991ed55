// Matching of one aggressor against the opposite side, level by level from the level stream.
//
// ame_match_lookahead hands us the orders of each level already read with their extensions, so a
// fill only sizes and writes back, and we keep a working copy of the level record that goes back
// once, when we leave or stop in the level. Iceberg fills and STP cancels are written back by
// ame_match_sweep_writeback, and ame_match_sweep_keep holds the link and the icebergs that a
// refresh to the tail writes, for the lookahead. An FOK first runs its pass (ame_match_fok) on
// the same walk and starts it again.

`include "ame_assert.svh"

module ame_match_sweep
  import ame_pkg::*;
#(
    parameter bit FeatAuction = DefFeatAuction,
    parameter bit FeatIceberg = DefFeatIceberg,
    parameter bit FeatStp     = DefFeatStp
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             start_i,
    input  sweep_req_t       req_i,
    input  price_t           base_i,
    input  outcome_t         fill_oc_i,
    input  logic       [7:0] stp_group_i[NumPorts],
    output logic             busy_o,
    output logic             done_o,
    output sweep_rsp_t       rsp_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,

    input  logic     map_ready_i,
    output logic     map_push_o,
    output map_req_t map_req_o,

    input  logic             store_ready_i,
    input  logic       [1:0] store_got_i,
    input  logic       [1:0] store_pending_i,
    input  store_rsp_t       store_rsp_i    [2],
    output logic             store_push_o,
    output logic       [1:0] store_capture_o,
    output store_req_t       store_req_o,

    input  logic    lx_ready_i,
    output logic    lx_push_o,
    output lx_req_t lx_req_o,

    // Walk 1 is for the other side of an uncross
    // verilator lint_off UNUSEDSIGNAL
    output logic        [NumWalks-1:0] walk_start_o,
    output walk_req_t                  walk_req_o  [NumWalks],
    input  logic        [NumWalks-1:0] walk_valid_i,
    output logic        [NumWalks-1:0] walk_ready_o,
    input  walk_level_t                walk_i      [NumWalks],
    output logic        [NumWalks-1:0] walk_stop_o
    // verilator lint_on UNUSEDSIGNAL
);

  typedef enum logic [3:0] {
    SW_IDLE,
    SW_ORDER,
    SW_EMIT,
    SW_MOVE,
    SW_ICE_SIZE,
    SW_ICE_LEVEL,
    SW_ICE_FREE,
    SW_STP_EMIT,
    SW_STP_STOP,
    SW_FOK,
    SW_ICE_AGAIN
  } sweep_state_e;

  // Aggressor
  sweep_state_e state_q, state_d;
  qty_t remaining_q, remaining_d;
  logic filled_q, filled_d;
  price_t last_fill_q, last_fill_d;
  logic [45:0] volume_q, volume_d;
  // The band fields are read from the request at the start
  // verilator lint_off UNUSEDSIGNAL
  sweep_req_t req_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [2:0] since_q, since_d;
  logic        hold;
  logic [33:0] band_low_q;
  logic [33:0] band_high_q;

  // Level and order being matched
  level_id_t level_q, level_d;
  level_rec_t level_rec_q, level_rec_d;
  price_t level_price_q, level_price_d;
  handle_t order_q, order_d;
  store_rsp_t order_rsp_q, order_rsp_d;
  qty_t fill_q, fill_d;
  logic passive_done_q, passive_done_d;
  logic level_gone_q, level_gone_d;

  // Iceberg being matched
  logic iceberg_q, iceberg_d;
  logic refresh_q, refresh_d;
  logic to_tail_q, to_tail_d;
  handle_t ext_next_q, ext_next_d;
  qty_t passive_left_q, passive_left_d;
  handle_t old_tail_q, old_tail_d;
  logic [ExtDisplayLowW-1:0] slice_low;
  logic [ExtDisplayHighW-1:0] slice_high;
  qty_t slice_hidden;
  qty_t slice_shown;
  qty_t slice_fill;
  logic slice_done;
  logic slice_refresh;
  logic slice_cancel;
  logic slice_clear;
  logic slice_take;
  logic ext_alone;
  qty_t main_display;
  logic ice_sizing;

  // Old tail's link and the icebergs refreshed behind it, for the lookahead
  logic forward_valid;
  handle_t forward_handle;
  handle_t forward_next;
  logic keep_push;
  store_rsp_t keep_main;
  store_rsp_t keep_ext;
  logic keep_clear;
  logic keep_take;
  logic keep_valid;
  store_rsp_t kept_main;
  store_rsp_t kept_ext;

  // Self-trade prevention
  logic stp_cancel_q, stp_cancel_d;
  logic              stp_hit;
  logic              stp_stop;

  // FOK pass
  logic              fok_start;
  logic              fok_done;
  logic              fok_enough;
  logic              fok_pop;
  logic              fok_push;
  handle_t           fok_handle;
  logic              fok_restart;
  logic              entry_inside;

  // Lookahead
  logic              next_ready;
  logic              next_end;
  level_id_t         next_level;
  level_rec_t        next_rec;
  price_t            next_price;
  sweep_end_e        next_end_cause;
  logic              head_valid;
  logic              second_valid;
  store_rsp_t        head_main;
  store_rsp_t        head_ext;
  logic              ahead_push;
  logic              ahead_urgent;
  logic        [1:0] ahead_capture;
  handle_t           ahead_handle;
  logic              ahead_pop;

  // Write-back
  logic              back_advance;
  qty_t              back_remaining;
  level_rec_t        back_level_rec;
  store_rsp_t        back_order_rsp;
  logic              back_passive_done;
  logic              back_level_gone;
  logic              back_refresh;
  logic              back_to_tail;
  handle_t           back_old_tail;
  qty_t              back_passive_left;
  logic              back_take;
  logic              back_push;
  store_req_t        back_req;
  logic              back_free;
  logic              back_keep;

  // Fill or cancel record
  outcome_t          record_oc;
  logic              record_free;
  logic              record_store_push;
  store_req_t        record_store_req;
  logic              record_lx_push;
  lx_req_t           record_lx_req;

  // Free of the passive order
  logic              free_start;
  logic              free_push;
  store_req_t        free_req;
  logic              fill_push;

  store_rsp_t        order_in;
  logic              store_free;
  logic        [1:0] fill_capture;
  store_req_t        fill_req;
  logic              fill_store_push;
  logic              move;
  logic              move_fire;
  logic              walk_pop;
  // verilator lint_off UNUSEDSIGNAL
  walk_level_t       entry;
  // verilator lint_on UNUSEDSIGNAL
  sweep_end_e        end_cause;

  // Options this engine does not use yet
  logic              unused_options;

  assign unused_options = FeatAuction ^ req_q.uncross ^ req_q.fok ^ ^req_q.quantity;

  assign busy_o = state_q != SW_IDLE;
  assign entry = walk_i[0];
  assign order_in = head_main;

  // A read that the order queue is waiting for goes ahead of our requests
  assign store_free = store_ready_i && !ahead_urgent;

  // A plain fill waits up to 4 cycles after the fill before it while the order behind it is
  // still being read, or is an iceberg with nothing read behind it. The chain of reads then paces
  // the level, and the time it needs is spread over the fills instead of making one long gap.
  assign hold = !iceberg_q && !level_gone_q && remaining_q != '0 && since_q < 3'd4 &&
      (!head_valid || (FeatIceberg && head_main.body.kind == KIND_ICEBERG_MAIN && !second_valid));

  assign ext_alone = (iceberg_q ? order_rsp_q.next : order_q) == level_rec_q.tail;

  // Display quantity of the iceberg being sized
  assign main_display = state_q == SW_ORDER ? order_in.body.display_qty :
      order_rsp_q.body.display_qty;

  // Cancel aggressor, and the reserved action, stop at once
  assign stp_hit = FeatStp && req_q.stp_group != '0 &&
      stp_group_i[order_in.body.session] == req_q.stp_group;
  assign stp_stop = req_q.stp_action inside {STP_CANCEL_AGGRESSOR, STP_RSVD};

  // Walk over the opposite side
  always_comb begin
    walk_start_o = '0;
    walk_stop_o  = '0;
    walk_ready_o = '0;
    for (int w = 0; w < NumWalks; w++) begin
      walk_req_o[w] = '0;
    end
    walk_start_o[0] = (state_q == SW_IDLE && start_i) || fok_restart;
    walk_req_o[0].instrument = fill_oc_i.instrument;
    walk_req_o[0].side = (fok_restart ? req_q.side : req_i.side) == SIDE_BUY ? SIDE_SELL : SIDE_BUY;
    walk_req_o[0].base = base_i;
    walk_ready_o[0] = walk_pop || fok_pop;
  end

  // The walk is left running when the sweep ends. It can then still give the new best level for
  // the removal of the last level filled, which is taken after the sweep is done.

  assign fok_start = state_q == SW_IDLE && start_i && req_i.fok;

  ame_match_fok #(
      .FeatIceberg(FeatIceberg),
      .FeatStp    (FeatStp)
  ) u_fok (
      .clk_i,
      .rst_ni,
      .start_i       (fok_start),
      .req_i         (req_i),
      .stp_group_i   (stp_group_i),
      .done_o        (fok_done),
      .enough_o      (fok_enough),
      .walk_valid_i  (walk_valid_i[0]),
      .walk_i        (entry),
      .walk_inside_i (entry_inside),
      .walk_ready_o  (fok_pop),
      .store_ready_i (store_ready_i),
      .store_got_i   (store_got_i[0]),
      .store_rsp_i   (store_rsp_i[0]),
      .store_push_o  (fok_push),
      .store_handle_o(fok_handle)
  );

  ame_match_lookahead #(
      .FeatIceberg(FeatIceberg)
  ) u_lookahead (
      .clk_i,
      .rst_ni,
      .start_i         (state_q == SW_IDLE && start_i),
      .req_i           (req_q),
      .band_low_i      (band_low_q),
      .band_high_i     (band_high_q),
      .active_i        (!(state_q inside {SW_IDLE, SW_FOK}) && !done_o),
      .clear_i         (done_o),
      .move_fire_i     (move_fire),
      .fill_push_i     (fill_push),
      .first_i         (!filled_q),
      .remaining_i     (remaining_q),
      .tail_i          (level_rec_q.tail),
      .pop_i           (ahead_pop),
      .forward_valid_i (forward_valid),
      .forward_handle_i(forward_handle),
      .forward_next_i  (forward_next),
      .cache_valid_i   (keep_valid),
      .cache_main_i    (kept_main),
      .cache_ext_i     (kept_ext),
      .cache_take_o    (keep_take),
      .walk_valid_i    (walk_valid_i[0]),
      .walk_i          (entry),
      .walk_ready_o    (walk_pop),
      .walk_inside_o   (entry_inside),
      .store_ready_i   (store_ready_i),
      .store_pending_i (store_pending_i),
      .store_got_i     (store_got_i),
      .store_rsp_i     (store_rsp_i),
      .store_push_o    (ahead_push),
      .store_urgent_o  (ahead_urgent),
      .store_capture_o (ahead_capture),
      .store_handle_o  (ahead_handle),
      .move_o          (move),
      .ready_o         (next_ready),
      .end_o           (next_end),
      .level_o         (next_level),
      .rec_o           (next_rec),
      .price_o         (next_price),
      .end_cause_o     (next_end_cause),
      .head_valid_o    (head_valid),
      .second_valid_o  (second_valid),
      .head_main_o     (head_main),
      .head_ext_o      (head_ext)
  );

  ame_match_sweep_emit u_emit (
      .cancel_i      (state_q == SW_STP_EMIT),
      .fill_oc_i     (fill_oc_i),
      .side_i        (req_q.side),
      .cancel_both_i (req_q.stp_action == STP_CANCEL_BOTH),
      .price_i       (level_price_q),
      .fill_i        (fill_q),
      .remaining_i   (remaining_q),
      .handle_i      (order_q),
      .order_i       (order_rsp_q),
      .iceberg_i     (iceberg_q),
      .to_tail_i     (to_tail_q),
      .old_tail_i    (old_tail_q),
      .passive_left_i(passive_left_q),
      .passive_done_i(passive_done_q),
      .level_gone_i  (level_gone_q),
      .level_i       (level_q),
      .level_rec_i   (level_rec_q),
      .oc_o          (record_oc),
      .free_o        (record_free),
      .store_push_o  (record_store_push),
      .store_req_o   (record_store_req),
      .lx_push_o     (record_lx_push),
      .lx_req_o      (record_lx_req)
  );

  ame_match_sweep_writeback u_writeback (
      .size_i        (state_q == SW_ICE_SIZE),
      .level_i       (state_q == SW_ICE_LEVEL),
      .free_i        (state_q == SW_ICE_FREE),
      .stp_cancel_i  (stp_cancel_q),
      .store_free_i  (store_free),
      .map_ready_i   (map_ready_i),
      .ext_alone_i   (ext_alone),
      .order_i       (order_q),
      .order_rsp_i   (order_rsp_q),
      .level_rec_i   (level_rec_q),
      .fill_i        (fill_q),
      .remaining_i   (remaining_q),
      .passive_done_i(passive_done_q),
      .level_gone_i  (level_gone_q),
      .refresh_i     (refresh_q),
      .to_tail_i     (to_tail_q),
      .old_tail_i    (old_tail_q),
      .ext_next_i    (ext_next_q),
      .passive_left_i(passive_left_q),
      .slice_low_i   (slice_low),
      .slice_high_i  (slice_high),
      .slice_hidden_i(slice_hidden),
      .slice_shown_i (slice_shown),
      .advance_o     (back_advance),
      .remaining_o   (back_remaining),
      .level_rec_o   (back_level_rec),
      .order_rsp_o   (back_order_rsp),
      .passive_done_o(back_passive_done),
      .level_gone_o  (back_level_gone),
      .refresh_o     (back_refresh),
      .to_tail_o     (back_to_tail),
      .old_tail_o    (back_old_tail),
      .passive_left_o(back_passive_left),
      .slice_take_o  (back_take),
      .store_push_o  (back_push),
      .store_req_o   (back_req),
      .free_o        (back_free),
      .keep_o        (back_keep),
      .keep_main_o   (keep_main),
      .keep_ext_o    (keep_ext)
  );

  // Main record with its map entry, and an iceberg's extension with the record after it
  /* verilator lint_off PINCONNECTEMPTY */
  ame_match_free #(
      .FeatIceberg(FeatIceberg)
  ) u_free (
      .clk_i,
      .rst_ni,
      .start_i     (free_start),
      .go_i        (free_start || emit_o),
      .keep_i      (1'b0),
      .map_i       (1'b1),
      .handle_i    (order_q),
      .session_i   (order_rsp_q.body.session),
      .iceberg_i   (iceberg_q),
      .extension_i (order_rsp_q.next),
      .busy_o      (),
      .last_o      (),
      .store_push_o(free_push),
      .store_req_o (free_req),
      .map_push_o  (map_push_o),
      .map_req_o   (map_req_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    state_d         = state_q;
    remaining_d     = remaining_q;
    filled_d        = filled_q;
    last_fill_d     = last_fill_q;
    volume_d        = volume_q;
    level_d         = level_q;
    level_rec_d     = level_rec_q;
    level_price_d   = level_price_q;
    order_d         = order_q;
    order_rsp_d     = order_rsp_q;
    fill_d          = fill_q;
    passive_done_d  = passive_done_q;
    level_gone_d    = level_gone_q;
    iceberg_d       = iceberg_q;
    refresh_d       = refresh_q;
    to_tail_d       = to_tail_q;
    ext_next_d      = ext_next_q;
    keep_push       = 1'b0;
    ice_sizing      = 1'b0;
    slice_cancel    = 1'b0;
    slice_clear     = 1'b0;
    slice_take      = 1'b0;
    passive_left_d  = passive_left_q;
    old_tail_d      = old_tail_q;
    stp_cancel_d    = stp_cancel_q;
    fok_restart     = 1'b0;
    ahead_pop       = 1'b0;

    done_o          = 1'b0;
    end_cause       = SWEEP_FILLED;
    emit_o          = 1'b0;
    emit_oc_o       = record_oc;
    free_start      = 1'b0;
    fill_store_push = 1'b0;
    fill_capture    = '0;
    fill_req        = '0;
    lx_push_o       = 1'b0;
    lx_req_o        = record_lx_req;
    move_fire       = 1'b0;

    unique case (state_q)
      SW_IDLE: begin
        if (start_i) begin
          remaining_d = req_i.quantity;
          filled_d    = 1'b0;
          volume_d    = '0;
          state_d     = req_i.fok ? SW_FOK : SW_MOVE;
        end
      end

      // The walk starts again for the fills, or nothing is done
      SW_FOK: begin
        fill_store_push = fok_push;
        fill_capture    = {1'b0, fok_push};
        fill_req.op     = STORE_READ;
        fill_req.handle = fok_handle;
        if (fok_done && fok_enough) begin
          fok_restart = 1'b1;
          state_d     = SW_MOVE;
        end else if (fok_done) begin
          done_o    = 1'b1;
          end_cause = SWEEP_FOK_KILL;
          state_d   = SW_IDLE;
        end
      end

      // Next order, and for a plain one the fill size and every quantity after it
      SW_ORDER: begin
        if (head_valid && stp_hit && stp_stop) begin
          state_d = SW_STP_STOP;
        end else if (head_valid) begin
          ahead_pop    = 1'b1;
          order_d      = order_in.handle;
          order_rsp_d  = order_in;
          stp_cancel_d = stp_hit;
          iceberg_d    = FeatIceberg && order_in.body.kind == KIND_ICEBERG_MAIN;
          if (stp_hit && iceberg_d) begin
            slice_cancel = 1'b1;
            ext_next_d   = head_ext.next;
            state_d      = SW_ICE_SIZE;
          end else if (stp_hit) begin
            slice_clear = 1'b1;
            ext_next_d  = order_in.next;
            state_d     = SW_ICE_SIZE;
          end else if (iceberg_d) begin
            ice_sizing = 1'b1;
          end else begin
            // Plain order, sized by one compare
            passive_done_d = order_in.body.display_qty <= remaining_q;
            level_gone_d   = passive_done_d && order_in.handle == level_rec_q.tail;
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
            state_d = SW_EMIT;
          end
        end
      end

      SW_EMIT: begin
        if (out_free_i && map_ready_i && store_free && lx_ready_i && !hold) begin
          emit_o          = 1'b1;
          filled_d        = 1'b1;
          last_fill_d     = level_price_q;
          volume_d        = volume_q + 46'(fill_q);
          fill_store_push = record_store_push;
          fill_req        = record_store_req;
          free_start      = record_free;
          lx_push_o       = record_lx_push;

          if (remaining_q == '0) begin
            done_o  = 1'b1;
            state_d = SW_IDLE;
          end else if (level_gone_q) begin
            state_d   = SW_MOVE;
            move_fire = move;
          end else if (iceberg_q && refresh_q && !to_tail_q) begin
            state_d = SW_ICE_AGAIN;
          end else begin
            state_d = SW_ORDER;
          end
        end
      end

      SW_MOVE: move_fire = move;

      // Iceberg alone in its level, refreshed in place from our own registers
      SW_ICE_AGAIN: ice_sizing = 1'b1;

      // Iceberg and STP write-back
      SW_ICE_SIZE, SW_ICE_LEVEL, SW_ICE_FREE: begin
        remaining_d     = back_remaining;
        level_rec_d     = back_level_rec;
        order_rsp_d     = back_order_rsp;
        passive_done_d  = back_passive_done;
        level_gone_d    = back_level_gone;
        refresh_d       = back_refresh;
        to_tail_d       = back_to_tail;
        old_tail_d      = back_old_tail;
        passive_left_d  = back_passive_left;
        slice_take      = back_take;
        fill_store_push = back_push;
        fill_req        = back_req;
        free_start      = back_free;
        keep_push       = back_keep;
        if (back_advance && state_q == SW_ICE_SIZE) begin
          state_d = SW_ICE_LEVEL;
        end else if (back_advance && state_q == SW_ICE_LEVEL) begin
          state_d = stp_cancel_q ? SW_ICE_FREE : SW_EMIT;
        end else if (back_advance) begin
          state_d = stp_cancel_q ? SW_STP_EMIT : SW_EMIT;
        end
      end

      // Resting order cancelled whole, then go on or stop
      SW_STP_EMIT: begin
        if (out_free_i && store_free && lx_ready_i) begin
          emit_o          = 1'b1;
          fill_store_push = record_store_push;
          fill_req        = record_store_req;
          lx_push_o       = record_lx_push;

          if (req_q.stp_action == STP_CANCEL_BOTH) begin
            done_o    = 1'b1;
            end_cause = SWEEP_STP;
            state_d   = SW_IDLE;
          end else if (level_gone_q) begin
            state_d   = SW_MOVE;
            move_fire = move;
          end else begin
            state_d = SW_ORDER;
          end
        end
      end

      // The working level record may hold earlier fills
      SW_STP_STOP: begin
        if (lx_ready_i) begin
          lx_push_o      = 1'b1;
          lx_req_o.op    = LX_WRITE;
          lx_req_o.level = level_q;
          lx_req_o.rec   = level_rec_q;
          done_o         = 1'b1;
          end_cause      = SWEEP_STP;
          state_d        = SW_IDLE;
        end
      end

      default: state_d = SW_IDLE;
    endcase

    // Iceberg fill and refresh sizes
    if (ice_sizing) begin
      if (state_q != SW_ICE_AGAIN) begin
        ext_next_d = head_ext.next;
      end
      passive_done_d = slice_done;
      refresh_d      = slice_refresh;
      fill_d         = slice_fill;
      state_d        = SW_ICE_SIZE;
    end

    // Level move, straight from the last fill of a level when the next one is ready
    if (move_fire) begin
      if (next_end) begin
        done_o    = 1'b1;
        end_cause = next_end_cause;
        state_d   = SW_IDLE;
      end else begin
        level_d       = next_level;
        level_rec_d   = next_rec;
        level_price_d = next_price;
        state_d       = SW_ORDER;
      end
    end
  end

  // Cycles since the last fill, counted to 4
  always_comb begin
    since_d = since_q == 3'd4 ? since_q : since_q + 3'd1;
    if (emit_o && state_q == SW_EMIT) begin
      since_d = 3'd1;
    end else if (state_q == SW_IDLE) begin
      since_d = 3'd4;
    end
  end

  // Forwarded link and kept icebergs belong to one level
  assign keep_clear = move_fire || done_o || (state_q == SW_IDLE && start_i);

  // Reads of the lookahead and of the FOK pass, and our writes and frees
  assign fill_push = fill_store_push || free_push;

  always_comb begin
    store_capture_o = fill_capture;
    store_req_o     = free_push ? free_req : fill_req;
    if (ahead_push) begin
      store_capture_o    = ahead_capture;
      store_req_o        = '0;
      store_req_o.op     = STORE_READ;
      store_req_o.handle = ahead_handle;
    end
  end

  assign store_push_o = fill_push || ahead_push;

  assign rsp_o = '{
          end_cause: end_cause,
          remaining: remaining_d,
          filled: filled_d,
          last_fill: last_fill_d,
          volume: volume_d
      };

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= SW_IDLE;
      filled_q <= 1'b0;
      since_q  <= 3'd4;
    end else begin
      state_q  <= state_d;
      filled_q <= filled_d;
      since_q  <= since_d;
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
      req_q       <= req_i;
      band_low_q  <= {{2{req_i.band_ref[31]}}, req_i.band_ref} - {2'b00, req_i.band};
      band_high_q <= {{2{req_i.band_ref[31]}}, req_i.band_ref} + {2'b00, req_i.band};
    end
  end

  // Iceberg and STP state of the passive order
  ame_match_sweep_passive #(
      .FeatIceberg(FeatIceberg),
      .FeatStp    (FeatStp)
  ) u_passive (
      .clk_i,
      .rst_ni,
      .iceberg_i       (iceberg_d),
      .refresh_i       (refresh_d),
      .to_tail_i       (to_tail_d),
      .old_tail_i      (old_tail_d),
      .ext_next_i      (ext_next_d),
      .passive_left_i  (passive_left_d),
      .stp_cancel_i    (stp_cancel_d),
      .iceberg_o       (iceberg_q),
      .refresh_o       (refresh_q),
      .to_tail_o       (to_tail_q),
      .old_tail_o      (old_tail_q),
      .ext_next_o      (ext_next_q),
      .passive_left_o  (passive_left_q),
      .stp_cancel_o    (stp_cancel_q),
      .slice_load_i    (ice_sizing),
      .slice_again_i   (state_q == SW_ICE_AGAIN),
      .slice_cancel_i  (slice_cancel),
      .slice_clear_i   (slice_clear),
      .slice_take_i    (slice_take),
      .head_ext_i      (head_ext),
      .display_i       (main_display),
      .remaining_i     (remaining_q),
      .slice_low_o     (slice_low),
      .slice_high_o    (slice_high),
      .slice_hidden_o  (slice_hidden),
      .slice_shown_o   (slice_shown),
      .slice_fill_o    (slice_fill),
      .slice_done_o    (slice_done),
      .slice_refresh_o (slice_refresh),
      .keep_clear_i    (keep_clear),
      .keep_push_i     (keep_push),
      .keep_main_i     (keep_main),
      .keep_ext_i      (keep_ext),
      .keep_take_i     (keep_take),
      .forward_valid_o (forward_valid),
      .forward_handle_o(forward_handle),
      .forward_next_o  (forward_next),
      .kept_valid_o    (keep_valid),
      .kept_main_o     (kept_main),
      .kept_ext_o      (kept_ext)
  );

  // Executed volume, which only an uncross reads
  if (FeatAuction) begin : g_auction
    always_ff @(posedge clk_i) begin
      volume_q <= volume_d;
    end
  end else begin : g_no_auction
    assign volume_q = '0;
  end

  `AME_ASSERT(StartWhenIdle_A, start_i |-> state_q == SW_IDLE, clk_i, rst_ni)
  `AME_ASSERT(OneStorePush_A, $onehot0({fill_store_push, free_push, ahead_push}), clk_i, rst_ni)
  `AME_ASSERT(PopOnValid_A, walk_pop |-> walk_valid_i[0], clk_i, rst_ni)
  `AME_ASSERT(NextLevelWorse_A,
              next_ready && state_q inside {SW_ORDER, SW_EMIT} |-> (req_q.side == SIDE_BUY ? $signed
              (next_price) > $signed(level_price_q) : $signed(next_price) < $signed(level_price_q)),
              clk_i, rst_ni)
  `AME_ASSERT(NoPushWhenIdle_A, state_q == SW_IDLE |-> !store_push_o && !walk_pop, clk_i, rst_ni)
  `AME_ASSERT(OrderIsHead_A,
              state_q == SW_ORDER && head_valid |-> order_in.handle == level_rec_q.head, clk_i,
              rst_ni)

  `AME_COVER(LevelMove_C, move_fire && !next_end, clk_i, rst_ni)
  `AME_ASSERT(
      KeptNotHead_A,
      state_q == SW_ORDER && head_valid && keep_valid |-> order_in.handle != kept_main.handle,
      clk_i, rst_ni)

  `AME_COVER(KeptIcebergTaken_C, keep_take, clk_i, rst_ni)

endmodule
