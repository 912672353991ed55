// Matching of one aggressor against the opposite side, level by level from the level stream.
//
// ame_match_lookahead hands us the orders of each level already read with their extensions, so a
// fill only sizes and writes back. This module is the state machine that paces the fills against
// the store, the map, the level index and the output, and ame_match_sweep_fill holds the working
// copies of the level and the passive order and builds every record and write-back from them. An
// FOK first runs its pass (ame_match_fok) on the same walk and starts it again.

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
    // Reason of the remainder cancel when matching stops without a crossing level and at the
    // band, none when the remainder rests
    input  reason_e          stop_reason_i,
    input  reason_e          breach_reason_i,
    input  logic       [7:0] stp_group_i[NumPorts],
    output logic             busy_o,
    output logic             done_o,
    output logic             done_filled_o,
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
  // The band fields are read from the request at the start
  // verilator lint_off UNUSEDSIGNAL
  sweep_req_t req_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [2:0] since_q, since_d;
  logic        hold;
  logic        fill_due;
  logic        fill_early;
  logic [33:0] band_low_q;
  logic [33:0] band_high_q;
  logic        cancel_both;

  // Datapath
  qty_t        remaining_q;
  qty_t        remaining_d;
  logic        filled_q;
  logic        filled_d;
  price_t      last_fill_d;
  logic [45:0] volume_d;
  level_id_t   level_q;
  level_rec_t  level_rec_q;
  price_t      level_price_q;
  logic        level_gone_q;
  logic        iceberg_q;
  logic        refresh_q;
  logic        to_tail_q;
  logic        stp_cancel_q;
  logic        ice_sizing;
  logic        fill_fire;

  // Old tail's link and the icebergs refreshed behind it, for the lookahead
  logic              forward_valid;
  handle_t           forward_handle;
  handle_t           forward_next;
  logic              keep_clear;
  logic              keep_take;
  logic              keep_valid;
  store_rsp_t        kept_main;
  store_rsp_t        kept_ext;

  // Self-trade prevention
  logic              stp_hit;
  logic              stp_stop;
  logic              head_iceberg;
  logic              stp_met;
  logic              next_wait;
  logic              stop_armed;
  logic              met_known;
  logic              goes_on;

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
  logic              next_known;
  session_t          next_owner;
  logic              ahead_push;
  logic              ahead_urgent;
  logic        [1:0] ahead_capture;
  handle_t           ahead_handle;
  logic              ahead_pop;
  logic              level_done;
  logic              walk_active;

  // Write-back
  logic              back_advance;
  logic              back_push;
  store_req_t        back_req;
  logic              back_free;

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
  logic              free_busy;
  logic              free_go;
  logic              head_take;
  logic              cancel_late;
  logic              fill_push;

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

  // End of the sweep and its answer
  logic              last_take;
  logic              finishing;
  logic              ahead_stop;
  logic              done_other;
  logic              filled_go;
  logic              emit_go;
  logic              cancel_go;
  logic              level_end;
  logic              filling;
  price_t            answer_last_fill_q;
  logic       [45:0] answer_volume_q;

  // Options this engine does not use yet
  logic              unused_options;

  assign unused_options = FeatAuction ^ req_q.uncross ^ req_q.fok ^ ^req_q.quantity;

  assign busy_o = state_q != SW_IDLE;
  assign entry = walk_i[0];

  // A read that the order queue is waiting for goes ahead of our requests
  assign store_free = store_ready_i && !ahead_urgent;

  // A plain fill waits up to 4 cycles after the fill before it while the order behind it is
  // still being read, or is an iceberg with nothing read behind it. The chain of reads then paces
  // the level, and the time it needs is spread over the fills instead of making one long gap.
  assign hold = !iceberg_q && remaining_q != '0 && since_q < 3'd4 && (level_gone_q ? next_wait :
      !head_valid || (head_iceberg && !second_valid));

  // A plain fill that empties its level waits in the same way until the next level's head is
  // complete. An iceberg head needs 3 cycles of sizing after its extension lands, so a quick fill
  // here would only make the gap to the iceberg's fill longer. The wait also lets the fill say
  // whether a self-trade stop at that head folds into its record.
  assign next_wait = next_ready && !next_known;

  // A further fill past its hold, which the lookahead lets go ahead of an urgent read for an order
  // further back. The first fill has its own budget and leaves the reads first, so that an iceberg
  // behind a plain head is not late for the second fill. An aggressor with an STP group keeps its
  // reads first too, because the order behind the next one may stop the sweep, and the last fill
  // can only say how its record ends once that order has been read.
  assign fill_due = state_q == SW_EMIT && since_q == 3'd4 && filled_q &&
      !(FeatStp && req_q.stp_group != '0);

  // A further fill less than 4 cycles after the one before can wait a cycle, so every read of the
  // lookahead goes first then. The head of the level after the next is read a cycle sooner this
  // way, which the fill needs to know whether a self-trade stop follows it. The first fill lets
  // the reads go first as well, because it is well inside its own budget and the orders read
  // behind it pace every fill after it.
  assign fill_early = state_q == SW_EMIT && (!filled_q || since_q < 3'd4);

  // Cancel aggressor, and the reserved action, stop at once
  assign stp_hit = FeatStp && req_q.stp_group != '0 &&
      stp_group_i[head_main.body.session] == req_q.stp_group;
  assign stp_stop = req_q.stp_action inside {STP_CANCEL_AGGRESSOR, STP_RSVD};
  assign cancel_both = req_q.stp_action == STP_CANCEL_BOTH;

  // The next order that the sweep meets after a fill is of the aggressor's group: the order
  // behind it in its level, or the next level's head when the fill empties its level. Either is
  // known only once the lookahead has read it. An iceberg that refreshes in place is met again
  // itself, and one that refreshes to the tail leaves the order behind it at the head.
  assign stp_met = FeatStp && req_q.stp_group != '0 && (level_gone_q ?
      next_known && stp_group_i[next_owner] == req_q.stp_group :
      !(iceberg_q && refresh_q && !to_tail_q) && head_valid && stp_hit);

  assign head_iceberg = FeatIceberg && head_main.body.kind == KIND_ICEBERG_MAIN;

  // Only a fill or a resting order's STP cancel can follow a fill that stays in its level or
  // empties it into a level known to cross, unless the aggressor cancels itself on a self-trade
  // and the order it meets next has not been read. Such a further fill needs no later outcome to
  // end its trade record. The first fill is still left open, because no fill before it sets its
  // pace and the fill after it may come more than 4 cycles later, so holding it keeps the journal
  // port's pace between the two.
  assign stop_armed = FeatStp && req_q.stp_group != '0 && stp_stop;
  assign met_known = level_gone_q ? next_known :
      (iceberg_q && refresh_q && !to_tail_q) || head_valid;
  assign goes_on = (!level_gone_q || next_ready) && (!stop_armed || met_known);

  // A plain order at the working tail is the last of its level, whether it is filled or cancelled
  assign level_done = ahead_pop && !head_iceberg && head_main.handle == level_rec_q.tail;

  // Walk over the opposite side
  always_comb begin
    walk_start_o = '0;
    walk_stop_o  = '0;
    walk_ready_o = '0;
    for (int w = 0; w < NumWalks; w++) begin
      walk_req_o[w] = '0;
    end
    walk_start_o[0] = (state_q == SW_IDLE && start_i) || fok_restart;
    walk_req_o[0].instrument = instr_t'(fill_oc_i.instrument);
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
      .active_i        (walk_active),
      .clear_i         (ahead_stop),
      .move_fire_i     (move_fire),
      .level_done_i    (level_done),
      .fill_push_i     (fill_push),
      .fill_due_i      (fill_due),
      .fill_early_i    (fill_early),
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
      .head_ext_o      (head_ext),
      .next_known_o    (next_known),
      .next_owner_o    (next_owner)
  );

  ame_match_sweep_fill #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg),
      .FeatStp    (FeatStp)
  ) u_fill (
      .clk_i,
      .rst_ni,
      .start_i            (state_q == SW_IDLE && start_i),
      .quantity_i         (req_i.quantity),
      .take_i             (ahead_pop),
      .stp_hit_i          (stp_hit),
      .iceberg_i          (head_iceberg),
      .at_head_i          (state_q == SW_ORDER),
      .size_i             (ice_sizing),
      .again_i            (state_q == SW_ICE_AGAIN),
      .fill_fire_i        (fill_fire),
      .back_size_i        (state_q == SW_ICE_SIZE),
      .back_level_i       (state_q == SW_ICE_LEVEL),
      .back_free_i        (state_q == SW_ICE_FREE),
      .cancel_i           (state_q inside {SW_STP_EMIT, SW_ICE_FREE}),
      .emit_i             (emit_o),
      .free_start_i       (free_start),
      .free_go_i          (free_go),
      .free_busy_o        (free_busy),
      .move_i             (move_fire && !next_end),
      .head_main_i        (head_main),
      .head_ext_i         (head_ext),
      .next_level_i       (next_level),
      .next_rec_i         (next_rec),
      .next_price_i       (next_price),
      .fill_oc_i          (fill_oc_i),
      .side_i             (req_q.side),
      .cancel_both_i      (cancel_both),
      .store_free_i       (store_free),
      .map_ready_i        (map_ready_i),
      .remaining_o        (remaining_q),
      .remaining_next_o   (remaining_d),
      .filled_o           (filled_q),
      .filled_next_o      (filled_d),
      .last_fill_next_o   (last_fill_d),
      .volume_next_o      (volume_d),
      .level_o            (level_q),
      .level_rec_o        (level_rec_q),
      .level_price_o      (level_price_q),
      .level_gone_o       (level_gone_q),
      .iceberg_o          (iceberg_q),
      .refresh_o          (refresh_q),
      .to_tail_o          (to_tail_q),
      .stp_cancel_o       (stp_cancel_q),
      .record_oc_o        (record_oc),
      .record_free_o      (record_free),
      .record_store_push_o(record_store_push),
      .record_store_req_o (record_store_req),
      .record_lx_push_o   (record_lx_push),
      .record_lx_req_o    (record_lx_req),
      .back_advance_o     (back_advance),
      .back_push_o        (back_push),
      .back_req_o         (back_req),
      .back_free_o        (back_free),
      .free_push_o        (free_push),
      .free_req_o         (free_req),
      .map_push_o         (map_push_o),
      .map_req_o          (map_req_o),
      .keep_clear_i       (keep_clear),
      .keep_take_i        (keep_take),
      .forward_valid_o    (forward_valid),
      .forward_handle_o   (forward_handle),
      .forward_next_o     (forward_next),
      .kept_valid_o       (keep_valid),
      .kept_main_o        (kept_main),
      .kept_ext_o         (kept_ext)
  );

  always_comb begin
    state_d         = state_q;
    ice_sizing      = 1'b0;
    fill_fire       = 1'b0;
    fok_restart     = 1'b0;
    ahead_pop       = 1'b0;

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
          state_d = req_i.fok ? SW_FOK : SW_MOVE;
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
          state_d = SW_IDLE;
        end
      end

      // Next order, sized in the datapath
      SW_ORDER: begin
        if (head_take && stp_hit && stp_stop) begin
          state_d = SW_STP_STOP;
        end else if (head_take) begin
          ahead_pop = 1'b1;
          if (stp_hit) begin
            state_d = SW_ICE_SIZE;
          end else if (head_iceberg) begin
            ice_sizing = 1'b1;
          end else begin
            state_d = SW_EMIT;
          end
        end
      end

      SW_EMIT: begin
        if (out_free_i && map_ready_i && store_free && lx_ready_i && !hold) begin
          emit_o          = 1'b1;
          fill_fire       = 1'b1;
          fill_store_push = record_store_push;
          fill_req        = record_store_req;
          free_start      = record_free;
          lx_push_o       = record_lx_push;

          if (remaining_q == '0) begin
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

      SW_MOVE: move_fire = move && !free_busy;

      // Iceberg alone in its level, refreshed in place from the datapath's registers
      SW_ICE_AGAIN: ice_sizing = 1'b1;

      // Iceberg and STP write-back
      SW_ICE_SIZE, SW_ICE_LEVEL: begin
        fill_store_push = back_push;
        fill_req        = back_req;
        free_start      = back_free;
        if (back_advance && state_q == SW_ICE_SIZE) begin
          state_d = !stp_cancel_q ? SW_ICE_LEVEL : back_free ? SW_STP_EMIT : SW_ICE_FREE;
        end else if (back_advance) begin
          state_d = SW_EMIT;
        end
      end

      // STP cancel whose main record found the store or the map busy. Its record goes out with
      // that free, as a plain fill's does, and an iceberg's extension is freed before the next
      // order is taken. A cancel that ends the sweep frees both records first instead, because the
      // order engine takes the store once we are done.
      SW_ICE_FREE: begin
        if (cancel_late && cancel_go && store_free && map_ready_i) begin
          emit_o     = 1'b1;
          free_start = 1'b1;
          lx_push_o  = record_lx_push;
          if (level_gone_q) begin
            state_d   = SW_MOVE;
            move_fire = move;
          end else begin
            state_d = SW_ORDER;
          end
        end else if (!cancel_late) begin
          free_start = back_free;
          if (back_advance) begin
            state_d = SW_STP_EMIT;
          end
        end
      end

      // Resting order cancelled whole, then go on or stop
      SW_STP_EMIT: begin
        if (cancel_go) begin
          emit_o          = 1'b1;
          fill_store_push = record_store_push;
          fill_req        = record_store_req;
          lx_push_o       = record_lx_push;

          if (cancel_both) begin
            state_d = SW_IDLE;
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
          state_d        = SW_IDLE;
        end
      end

      default: state_d = SW_IDLE;
    endcase

    if (ice_sizing) begin
      state_d = SW_ICE_SIZE;
    end

    // A fill tells the report stage how its trade record ends, from the same registers that end
    // the sweep: a fill that uses the aggressor up or leaves a remainder to rest sends its record
    // at once, the last fill of a remainder that is cancelled carries the cancel's reason, and a
    // fill followed by a self-trade stop of the aggressor carries STP. A further fill that can only
    // be followed by another fill or a resting order's STP cancel is sent, and any other is left
    // open.
    if (state_q == SW_EMIT) begin
      emit_oc_o.fill_end = FILL_END_OPEN;
      emit_oc_o.reason   = RSN_NONE;
      if (remaining_q == '0) begin
        emit_oc_o.fill_end = FILL_END_SEND;
      end else if (level_end) begin
        emit_oc_o.reason   = next_end_cause == SWEEP_BREACH ? breach_reason_i : stop_reason_i;
        emit_oc_o.fill_end = emit_oc_o.reason != RSN_NONE ? FILL_END_FOLD : FILL_END_SEND;
      end else if (stp_met && stp_stop) begin
        emit_oc_o.reason   = RSN_STP;
        emit_oc_o.fill_end = FILL_END_FOLD;
      end else if (stp_met || (goes_on && filled_q)) begin
        emit_oc_o.fill_end = FILL_END_SEND;
      end
    end

    // Level move, straight from the last fill of a level when the next one is ready
    if (move_fire) begin
      if (next_end) begin
        state_d = SW_IDLE;
      end else begin
        state_d = SW_ORDER;
      end
    end
  end

  // Cycles since the last fill or STP cancel, counted to 4. A cancel's frees take the port from
  // the reads behind it, so the fill after a cancel is paced as after a fill.
  always_comb begin
    since_d = since_q == 3'd4 ? since_q : since_q + 3'd1;
    if (emit_o) begin
      since_d = 3'd1;
    end else if (state_q == SW_IDLE) begin
      since_d = 3'd4;
    end
  end

  // Extension of an STP cancel sent with its main record's free. It goes in a cycle of its own
  // before the next order is taken or the sweep ends, because the lookahead's urgent read, which
  // it must let go first, depends on that take.
  assign free_go = free_busy && store_free && state_q inside {SW_ORDER, SW_MOVE};
  assign head_take = head_valid && !free_busy;
  assign cancel_late = !(cancel_both || level_end);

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

  // End of the sweep
  // The end is known from registers before the last record goes out: the aggressor's remaining
  // quantity, the level emptied by that record and the lookahead's news that no level follows.
  // Only the go of the last record is of this cycle.
  assign emit_go = out_free_i && map_ready_i && store_free && lx_ready_i;
  assign cancel_go = out_free_i && (store_free || !iceberg_q) && lx_ready_i;
  assign level_end = level_gone_q && next_end;

  // We clear the lookahead once the order that fills the aggressor is taken, or once an iceberg's
  // sizing has used the aggressor up, and keep it off the walk until the end. It then wants no
  // urgent read when the last fill goes out, so done_filled_o waits on the channels alone and
  // never on the store's answer. The other ends still wait on that answer through the urgent
  // read, and only the order unit's registers take them.
  assign last_take = state_q == SW_ORDER && head_take && !stp_hit && !head_iceberg &&
      head_main.body.display_qty >= remaining_q;
  assign finishing = remaining_q == '0 &&
      (state_q == SW_EMIT || (state_q == SW_ICE_LEVEL && !stp_cancel_q));
  assign ahead_stop = done_other || last_take || finishing;

  // The walk's pop leaves out the ends that wait on the channels' ready, either because the
  // lookahead pops nothing in them or because they end the sweep in their own state
  assign walk_active = !(state_q inside {SW_IDLE, SW_FOK, SW_STP_STOP}) &&
      !(state_q == SW_STP_EMIT && cancel_both) && !last_take && !finishing;
  assign filled_go = out_free_i && map_ready_i && store_ready_i && lx_ready_i;
  assign done_filled_o = state_q == SW_EMIT && remaining_q == '0 && filled_go;

  always_comb begin
    unique case (state_q)
      SW_EMIT: done_other = remaining_q != '0 && emit_go && level_end;
      SW_STP_EMIT: done_other = cancel_go && (cancel_both || level_end);
      SW_MOVE: done_other = next_end && !free_busy;
      SW_STP_STOP: done_other = lx_ready_i;
      SW_FOK: done_other = fok_done && !fok_enough;
      default: done_other = 1'b0;
    endcase
  end

  assign done_o = done_filled_o || done_other;

  always_comb begin
    end_cause = next_end_cause;
    if (state_q == SW_FOK) begin
      end_cause = SWEEP_FOK_KILL;
    end else if (state_q == SW_STP_STOP || (state_q == SW_STP_EMIT && cancel_both)) begin
      end_cause = SWEEP_STP;
    end else if (state_q == SW_EMIT && remaining_q == '0) begin
      end_cause = SWEEP_FILLED;
    end
  end

  // Answer to the order unit
  // It is formed from registers and the record going out, because the datapath's next values
  // also carry the sizing of the next order from the store's answer. A sweep that ends in SW_EMIT
  // ends with a fill at the working level's price.
  assign filling = state_q == SW_EMIT;

  assign rsp_o = '{
          end_cause: end_cause,
          remaining: remaining_q,
          filled: filled_q || filling,
          last_fill: filling ? level_price_q : answer_last_fill_q,
          volume: answer_volume_q + (filling ? 46'(record_oc.quantity) : '0)
      };

  always_ff @(posedge clk_i) begin
    answer_last_fill_q <= last_fill_d;
  end

  if (FeatAuction) begin : g_volume
    always_ff @(posedge clk_i) begin
      answer_volume_q <= volume_d;
    end
  end else begin : g_no_volume
    assign answer_volume_q = '0;
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SW_IDLE;
      since_q <= 3'd4;
    end else begin
      state_q <= state_d;
      since_q <= since_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SW_IDLE && start_i) begin
      req_q       <= req_i;
      band_low_q  <= {{2{req_i.band_ref[31]}}, req_i.band_ref} - {2'b00, req_i.band};
      band_high_q <= {{2{req_i.band_ref[31]}}, req_i.band_ref} + {2'b00, req_i.band};
    end
  end

  `AME_ASSERT(StartWhenIdle_A, start_i |-> state_q == SW_IDLE, clk_i, rst_ni)
  `AME_ASSERT(OneStorePush_A, $onehot0({fill_store_push, free_push, ahead_push}), clk_i, rst_ni)
  `AME_ASSERT(PopOnValid_A, walk_pop |-> walk_valid_i[0], clk_i, rst_ni)
  `AME_ASSERT(PopNotStopped_A, walk_pop |-> !ahead_stop, clk_i, rst_ni)
  `AME_ASSERT(NextLevelWorse_A,
              next_ready && state_q inside {SW_ORDER, SW_EMIT} |-> (req_q.side == SIDE_BUY ? $signed
              (next_price) > $signed(level_price_q) : $signed(next_price) < $signed(level_price_q)),
              clk_i, rst_ni)
  `AME_ASSERT(NoPushWhenIdle_A, state_q == SW_IDLE |-> !store_push_o && !walk_pop, clk_i, rst_ni)
  `AME_ASSERT(OrderIsHead_A,
              state_q == SW_ORDER && head_valid |-> head_main.handle == level_rec_q.head, clk_i,
              rst_ni)

  `AME_ASSERT(DoneWhenIdle_A, done_o == (state_q != SW_IDLE && state_d == SW_IDLE), clk_i, rst_ni)
  `AME_ASSERT(LastFillNotUrgent_A, state_q == SW_EMIT && remaining_q == '0 |-> !ahead_urgent,
              clk_i, rst_ni)
  `AME_ASSERT(DoneFilled_A, done_filled_o == (done_o && end_cause == SWEEP_FILLED), clk_i, rst_ni)
  `AME_ASSERT(AnswerAsDatapath_A,
              done_o |-> rsp_o.remaining == remaining_d && rsp_o.filled == filled_d &&
              rsp_o.last_fill == last_fill_d && rsp_o.volume == volume_d, clk_i, rst_ni)

  `AME_COVER(LevelMove_C, move_fire && !next_end, clk_i, rst_ni)
  `AME_ASSERT(
      KeptNotHead_A,
      state_q == SW_ORDER && head_valid && keep_valid |-> head_main.handle != kept_main.handle,
      clk_i, rst_ni)

  `AME_COVER(KeptIcebergTaken_C, keep_take, clk_i, rst_ni)

endmodule
