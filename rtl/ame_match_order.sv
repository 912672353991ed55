// Order path of the match engine: new orders and cancel-replaces, from entry to remainder.
//
// A new order comes with the lookups and entry checks of the front stage, and is handed to the
// sweep engine and the rest engine. A cancel-replace is handed to the replace engine, which
// borrows our entry checks and either ends it or gives it back to run again as a limit day order
// with its own handles. The request control starts us in the cycle it writes the input record.

`include "ame_assert.svh"

module ame_match_order
  import ame_pkg::*;
#(
    parameter bit FeatAuction = DefFeatAuction,
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        start_i,
    input  order_msg_t  msg_i,
    input  session_t    session_i,
    input  logic  [7:0] stp_group_i,
    input  stp_action_e stp_action_i,
    output logic        busy_o,
    output logic        done_o,
    output logic        kick_o,

    // Front stage results of a new order
    input  instr_rec_t  front_rec_i,
    input  reason_e     front_reason_i,
    input  reason_e     front_late_reason_i,
    input  logic        front_match_i,
    input  logic        front_own_found_i,
    input  level_id_t   front_own_level_i,
    input  logic        front_dup_i,
    input  logic        out_free_i,
    output logic        emit_o,
    output outcome_t    emit_oc_o,

    // Request fields for the engines
    output map_key_t          order_key_o,
    output level_key_t        own_key_o,
    output outcome_t          order_oc_o,
    output qty_t              remaining_o,
    output handle_t           handle_o,
    output logic              own_found_o,
    output level_id_t         own_level_o,
    output price_t            base_o,
    output sweep_req_t        sweep_req_o,
    // What becomes of a remainder when the sweep stops without a crossing level, and when it
    // stops at the band: a cancel with this reason, or none when the remainder goes to rest
    output reason_e           stop_reason_o,
    output reason_e           breach_reason_o,

    // Structure channels
    input  logic              map_ready_i,
    output logic              map_push_o,
    output logic              map_capture_o,
    output map_req_t          map_req_o,
    input  logic              free_quiet_i,
    input  logic              lx_ready_i,
    input  logic              lx_flushed_i,
    output logic              lx_push_o,
    output logic        [1:0] lx_capture_o,
    output lx_req_t           lx_req_o,
    input  logic              free_avail_i,
    input  logic              free_two_i,
    input  handle_t           free_head_i,
    output logic              iceberg_o,
    output qty_t              display_o,

    output instr_t    tob_instr_o,
    output side_e     tob_side_o,
    input  logic      tob_valid_i,
    input  slot_t     tob_slot_i,

    // Sweep, replace and rest engines
    output logic       sweep_start_o,
    input  logic       sweep_busy_i,
    input  logic       sweep_done_i,
    input  logic       sweep_done_filled_i,
    // The executed volume is for the uncross
    // verilator lint_off UNUSEDSIGNAL
    input  sweep_rsp_t sweep_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       replace_start_o,
    input  logic       replace_busy_i,
    input  logic       replace_check_i,
    output reason_e    check_reason_o,
    output reason_e    check_late_reason_o,
    output logic       check_match_o,
    input  logic       replace_reject_i,
    input  reason_e    replace_reason_i,
    input  logic       replace_finish_i,
    input  logic       replace_run_i,
    input  logic       replace_match_i,
    input  handle_t    replace_handle_i,
    input  logic       replace_own_found_i,
    input  level_id_t  replace_own_level_i,
    input  logic       replace_iceberg_i,
    input  qty_t       replace_display_i,
    output logic       replace_release_o,
    input  logic       replace_released_i,
    output logic       rest_start_o,
    output logic       rest_keep_o,
    input  logic       rest_busy_i,
    input  logic       rest_done_i,
    input  logic       rest_cancel_i,
    input  reason_e    rest_reason_i,
    input  logic       rest_kick_i,

    // Trading controller
    input  instr_rec_t tc_read_rec_i,
    input  logic       tc_halt_i,
    output logic       tc_last_valid_o,
    output logic       vi_enter_o,
    output logic       more_o,
    output instr_t     tc_last_instr_o,
    output price_t     tc_last_price_o
);

  typedef enum logic [4:0] {
    S_IDLE,
    S_REJECT,
    S_CHECK4,
    S_ACCEPT,
    S_SWEEP,
    S_REST_START,
    S_REST,
    S_CANCEL_REM,
    S_REPLACE,
    S_RELEASE,
    S_VI
  } state_e;

  state_e state_q, state_d;
  instr_rec_t irec_q, irec_d;
  reason_e reason_q, reason_d;

  // Entry checks
  reason_e late_reason_q, late_reason_d;
  logic match_q, match_d;
  logic dup_q, dup_d;

  // Aggressor
  qty_t remaining_q, remaining_d;
  logic handle_valid_q, handle_valid_d;
  handle_t handle_q, handle_d;
  logic filled_q, filled_d;
  price_t last_fill_q, last_fill_d;
  logic vi_q, vi_d;
  logic rested_q, rested_d;

  // Best opposite level at the start of the message, from the top-of-book cache
  logic tob_valid_q, tob_valid_d;
  price_t level_price_q, level_price_d;

  // Aggressor's own level
  logic own_found_q, own_found_d;
  level_id_t own_level_q, own_level_d;

  // verilator lint_off UNUSEDSIGNAL
  order_msg_t msg;
  // verilator lint_on UNUSEDSIGNAL
  session_t   session;
  instr_t     instr;
  logic       is_buy;
  map_key_t   order_key;
  level_key_t own_key;
  outcome_t   order_oc;
  logic       is_market;
  logic       is_ioc;
  logic       is_fok;
  logic       is_replace;
  logic       is_iceberg;
  logic       handle_free;
  reason_e    end_reason;
  reason_e    stop_reason_q;
  reason_e    breach_reason_q;
  logic       entry_step;
  logic       finish;
  reason_e    entry_reason;
  reason_e    entry_late_reason;
  logic       entry_match;

  ame_match_entry #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg)
  ) u_entry (
      .clk_i,
      .step_i       (entry_step),
      .rec_i        (irec_q),
      .halt_i       (tc_halt_i),
      .price_i      (msg.price),
      .quantity_i   (msg.quantity),
      .display_i    (is_replace ? '0 : msg.orig_or_display),
      .is_buy_i     (is_buy),
      .market_i     (is_market),
      .day_i        (msg.tif == TIF_DAY),
      .post_only_i  (msg.post_only),
      .tob_valid_i  (tob_valid_q),
      .level_price_i(level_price_q),
      .reason_o     (entry_reason),
      .late_reason_o(entry_late_reason),
      .match_o      (entry_match)
  );

  // Price of a slot in a window, without a carry chain behind the subtract
  function automatic price_t level_price(price_t base, slot_t slot);
    logic [31-SlotW:0] upper;
    upper = base[31:SlotW];
    if (slot < base[SlotW-1:0]) begin
      upper = upper + 1'b1;
    end
    return price_t'({upper, slot});
  endfunction

  // Request fields
  assign msg = msg_i;
  assign session = session_i;
  assign instr = instr_t'(msg.instrument);
  assign is_buy = msg.side == SIDE_BUY;
  assign is_market = msg.msg_type == MSG_NEW_ORDER && msg.ord_type == ORD_MARKET;
  assign is_ioc = msg.tif == TIF_IOC;
  assign is_fok = msg.tif == TIF_FOK;
  assign is_replace = msg.msg_type == MSG_REPLACE;
  assign is_iceberg = FeatIceberg && msg.msg_type == MSG_NEW_ORDER && msg.orig_or_display != '0;
  assign iceberg_o = is_iceberg || (is_replace && replace_iceberg_i);
  assign display_o = is_replace ? replace_display_i : msg.orig_or_display;

  // An iceberg rests only with two handles, main and extension
  assign handle_free = (is_iceberg ? free_two_i : free_avail_i) && end_reason == RSN_NONE;
  assign order_key = '{session: session, clordid: msg.clordid};
  assign own_key = '{instrument: instr, side: msg.side, slot: price_slot(msg.price)};
  assign busy_o = state_q != S_IDLE;

  assign tob_instr_o = instr;
  assign tob_side_o = is_buy ? SIDE_SELL : SIDE_BUY;

  // Request fields for the engines
  assign order_key_o = order_key;
  assign own_key_o = own_key;
  assign order_oc_o = order_oc;
  assign remaining_o = remaining_q;
  // The rest that starts in S_ACCEPT must use the handle promised in that cycle, and a replace
  // that runs again hands over its own. Both are shown whether or not the step goes out, because
  // the rest is idle in both states and the late channel flags would otherwise reach every bit.
  assign handle_o = state_q == S_ACCEPT ? free_head_i :
      state_q == S_REPLACE ? replace_handle_i : handle_q;
  assign own_found_o = own_found_q;
  assign own_level_o = own_level_q;
  assign base_o = irec_q.base;
  assign rest_keep_o = is_replace;
  assign more_o = vi_q;
  assign tc_last_instr_o = instr;
  assign tc_last_price_o = last_fill_d;

  // Entry checks for the replace engine
  assign check_reason_o = entry_reason;
  assign check_late_reason_o = entry_late_reason;
  assign check_match_o = entry_match;

  // Sweep request
  always_comb begin
    sweep_req_o            = '0;
    sweep_req_o.market     = is_market;
    sweep_req_o.fok        = is_fok;
    sweep_req_o.side       = msg.side;
    sweep_req_o.limit      = msg.price;
    sweep_req_o.quantity   = remaining_q;
    sweep_req_o.stp_group  = stp_group_i;
    sweep_req_o.stp_action = stp_action_i;
    sweep_req_o.band_on    = irec_q.dynamic_band != '0;
    sweep_req_o.band_ref   = irec_q.last_price;
    sweep_req_o.band       = irec_q.dynamic_band;
  end

  // Why an order that stops matching with quantity left does not rest
  always_comb begin
    end_reason = RSN_NONE;
    if (is_fok) begin
      end_reason = RSN_FOK_KILL;
    end else if (is_market) begin
      end_reason = RSN_MARKET_REMAINDER;
    end else if (is_ioc) begin
      end_reason = RSN_IOC_REMAINDER;
    end
  end

  // What the order path does with a remainder when the sweep stops, in registers for the sweep,
  // which marks its last fill with it. A band breach rests a limit day remainder in the call of
  // an auction build. A remainder that is to rest and has no handle is cancelled for want of one.
  always_ff @(posedge clk_i) begin
    stop_reason_q   <= end_reason != RSN_NONE ? end_reason :
        !handle_valid_d ? RSN_STORE_FULL : RSN_NONE;
    breach_reason_q <= !FeatAuction || end_reason != RSN_NONE ? RSN_BAND_BREACH :
        !handle_valid_d ? RSN_STORE_FULL : RSN_NONE;
  end

  assign stop_reason_o   = stop_reason_q;
  assign breach_reason_o = breach_reason_q;

  // Order outcome template
  always_comb begin
    order_oc              = '0;
    order_oc.session      = session;
    order_oc.instrument   = msg_instr_t'(instr);
    order_oc.side         = msg.side;
    order_oc.clordid      = msg.clordid;
    order_oc.handle_valid = handle_valid_q;
    order_oc.handle       = handle_valid_q ? handle_q : '0;
    order_oc.price        = is_market ? '0 : msg.price;
    order_oc.quantity     = msg.quantity;
  end

  // Control
  always_comb begin
    state_d          = state_q;
    irec_d           = irec_q;
    reason_d         = reason_q;
    late_reason_d    = late_reason_q;
    match_d          = match_q;
    dup_d            = dup_q;
    remaining_d      = remaining_q;
    handle_valid_d   = handle_valid_q;
    handle_d         = handle_q;
    filled_d         = filled_q;
    vi_d             = vi_q;
    rested_d         = rested_q;
    last_fill_d      = last_fill_q;
    tob_valid_d      = tob_valid_q;
    level_price_d    = level_price_q;
    own_found_d      = own_found_q;
    own_level_d      = own_level_q;

    done_o           = 1'b0;
    kick_o           = 1'b0;
    emit_o           = 1'b0;
    emit_oc_o        = order_oc;

    map_push_o       = 1'b0;
    map_capture_o    = 1'b0;
    map_req_o        = '{op: MAP_LOOKUP, key: order_key, handle: '0};
    lx_push_o        = 1'b0;
    lx_capture_o     = '0;
    lx_req_o         = '0;

    sweep_start_o    = 1'b0;
    replace_start_o  = 1'b0;
    replace_release_o = 1'b0;
    rest_start_o     = 1'b0;

    entry_step       = 1'b0;
    finish           = 1'b0;
    tc_last_valid_o  = 1'b0;
    vi_enter_o       = 1'b0;

    unique case (state_q)
      // The request control has checked that the map and level channels can take these
      S_IDLE: begin
        if (start_i) begin
          remaining_d    = msg.quantity;
          irec_d         = tc_read_rec_i;
          tob_valid_d    = tob_valid_i;
          level_price_d  = level_price(tc_read_rec_i.base, tob_slot_i);
          filled_d       = 1'b0;
          vi_d           = 1'b0;
          rested_d       = 1'b0;
          handle_valid_d = 1'b0;
        end
        if (start_i && is_replace) begin
          replace_start_o = 1'b1;
          state_d         = S_REPLACE;
        end else if (start_i) begin
          irec_d        = front_rec_i;
          reason_d      = front_reason_i;
          late_reason_d = front_late_reason_i;
          match_d       = front_match_i;
          own_found_d   = front_own_found_i;
          own_level_d   = front_own_level_i;
          dup_d         = front_dup_i;
          state_d       = S_CHECK4;
          // An order that passed every check is accepted in the next cycle, an FOK always
          // takes the check state
          if (front_reason_i == RSN_NONE && !front_dup_i && front_late_reason_i == RSN_NONE &&
              !is_fok) begin
            state_d = S_ACCEPT;
          end
        end
      end

      // A reject repeats the message's price, also for a market order
      S_REJECT: begin
        emit_o           = out_free_i;
        emit_oc_o.kind   = OC_REJECTED;
        emit_oc_o.reason = reason_q;
        emit_oc_o.price  = msg.price;
        emit_oc_o.last   = 1'b1;
        finish           = out_free_i;
      end

      // Entry checks, from the front stage
      S_CHECK4: begin
        if (reason_q != RSN_NONE) begin
          state_d = S_REJECT;
        end else if (dup_q) begin
          reason_d = RSN_DUPLICATE_ID;
          state_d  = S_REJECT;
        end else if (late_reason_q != RSN_NONE) begin
          reason_d = late_reason_q;
          state_d  = S_REJECT;
        end else begin
          state_d = S_ACCEPT;
        end
      end

      // The handle promised here is the free-list head, which is what the rest will allocate. The
      // sweep's walk may only be popped once the level index has every level write of the order
      // ahead, so the level channel must be flushed, not only ready.
      S_ACCEPT: begin
        emit_oc_o.kind         = OC_ACCEPTED;
        emit_oc_o.handle_valid = handle_free;
        emit_oc_o.handle       = handle_free ? free_head_i : '0;
        emit_oc_o.leaves       = msg.quantity;
        if (out_free_i && free_quiet_i && map_ready_i && lx_ready_i && lx_flushed_i) begin
          emit_o                 = 1'b1;
          handle_valid_d         = handle_free;
          handle_d               = free_head_i;
          if (match_q) begin
            sweep_start_o = 1'b1;
            state_d       = S_SWEEP;
          end else if (end_reason != RSN_NONE) begin
            reason_d = end_reason;
            state_d  = S_CANCEL_REM;
          end else if (!handle_free) begin
            reason_d = RSN_STORE_FULL;
            state_d  = S_CANCEL_REM;
          end else begin
            rest_start_o = 1'b1;
            state_d      = S_REST;
          end
        end
      end

      // The answer comes from the sweep's registers and is taken in every cycle, so that the end
      // of a new order filled whole reaches done_o through sweep_done_filled_i alone. The other
      // ends only move our registers, and their done may come late in the cycle. A band breach
      // starts the interruption, in which only a limit day remainder rests.
      S_SWEEP: begin
        remaining_d = sweep_rsp_i.remaining;
        filled_d    = sweep_rsp_i.filled;
        last_fill_d = sweep_rsp_i.last_fill;
        if (sweep_done_filled_i && !is_replace) begin
          finish = 1'b1;
        end else if (sweep_done_i) begin
          vi_d = sweep_rsp_i.end_cause == SWEEP_BREACH;
          unique case (sweep_rsp_i.end_cause)
            SWEEP_FILLED: state_d = S_RELEASE;
            SWEEP_NO_CROSS, SWEEP_BREACH: begin
              reason_d = sweep_rsp_i.end_cause == SWEEP_BREACH ? breach_reason_q : stop_reason_q;
              state_d  = reason_d != RSN_NONE ? S_CANCEL_REM : S_REST_START;
            end
            SWEEP_STP: begin
              reason_d = RSN_STP;
              state_d  = S_CANCEL_REM;
            end
            default: begin
              reason_d = RSN_FOK_KILL;
              state_d  = S_CANCEL_REM;
            end
          endcase
        end
      end

      // A remainder without a handle has been cancelled with STORE_FULL when the sweep stopped
      S_REST_START: begin
        if (map_ready_i && lx_ready_i) begin
          rest_start_o = 1'b1;
          state_d      = S_REST;
        end
      end

      // The rest engine sends the MAP_KICK itself, unless it cancels the remainder
      S_REST: begin
        tc_last_valid_o = rest_kick_i && filled_q;
        if (rest_done_i) begin
          if (rest_cancel_i) begin
            reason_d = rest_reason_i;
            state_d  = S_CANCEL_REM;
          end else if (vi_q) begin
            rested_d = 1'b1;
            state_d  = S_VI;
          end else begin
            done_o  = 1'b1;
            state_d = S_IDLE;
          end
        end
      end

      S_CANCEL_REM: begin
        emit_o             = out_free_i;
        emit_oc_o.kind     = OC_CANCELLED;
        emit_oc_o.reason   = reason_q;
        emit_oc_o.quantity = remaining_q;
        emit_oc_o.leaves   = '0;
        emit_oc_o.last     = !vi_q;
        if (out_free_i) begin
          if (is_replace || vi_q) begin
            state_d = is_replace ? S_RELEASE : S_VI;
          end else begin
            finish = 1'b1;
          end
        end
      end

      // The state message of the interruption follows the message's other outcomes
      S_VI: begin
        emit_o               = out_free_i;
        emit_oc_o            = '0;
        emit_oc_o.kind       = OC_STATE;
        emit_oc_o.instrument = msg_instr_t'(instr);
        emit_oc_o.quantity   = qty_t'(INSTR_VOLATILITY);
        emit_oc_o.price      = irec_q.ref_price;
        emit_oc_o.last       = 1'b1;
        vi_enter_o           = out_free_i;
        if (out_free_i && rested_q) begin
          done_o          = 1'b1;
          tc_last_valid_o = filled_q;
          state_d         = S_IDLE;
        end else if (out_free_i) begin
          finish = 1'b1;
        end
      end

      // The replace engine rejects the replace, ends it in place or has it run again
      S_REPLACE: begin
        entry_step = replace_check_i;
        if (replace_reject_i) begin
          reason_d = replace_reason_i;
          state_d  = S_REJECT;
        end else if (replace_finish_i) begin
          finish = 1'b1;
        end else if (replace_run_i) begin
          handle_valid_d = 1'b1;
          handle_d       = replace_handle_i;
          own_found_d    = replace_own_found_i;
          own_level_d    = replace_own_level_i;
          if (replace_match_i) begin
            sweep_start_o = 1'b1;
            state_d       = S_SWEEP;
          end else begin
            state_d = S_REST_START;
          end
        end
      end

      // A replaced order that does not rest gives its handles back
      S_RELEASE: begin
        replace_release_o = 1'b1;
        if (replace_released_i) begin
          state_d = S_VI;
          finish  = !vi_q;
        end
      end

      default: state_d = S_IDLE;
    endcase

    // The request control sends the MAP_KICK, and the last price goes out with the end. The
    // filled flag is read past the start's clear, because no order ends in the cycle it starts,
    // and that keeps start_i off tc_last_valid_o.
    if (finish) begin
      done_o          = 1'b1;
      kick_o          = 1'b1;
      tc_last_valid_o = state_q == S_SWEEP ? sweep_rsp_i.filled : filled_q;
      state_d         = S_IDLE;
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= S_IDLE;
      filled_q <= 1'b0;
      vi_q     <= 1'b0;
      rested_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      filled_q <= filled_d;
      vi_q     <= vi_d;
      rested_q <= rested_d;
    end
  end

  always_ff @(posedge clk_i) begin
    irec_q         <= irec_d;
    reason_q       <= reason_d;
    late_reason_q  <= late_reason_d;
    match_q        <= match_d;
    dup_q          <= dup_d;
    remaining_q    <= remaining_d;
    handle_valid_q <= handle_valid_d;
    handle_q       <= handle_d;
    last_fill_q    <= last_fill_d;
    tob_valid_q    <= tob_valid_d;
    level_price_q  <= level_price_d;
    own_found_q    <= own_found_d;
    own_level_q    <= own_level_d;
  end

  `AME_ASSERT(StartWhenIdle, start_i |-> state_q == S_IDLE, clk_i, rst_ni)
  `AME_ASSERT(SweepOnlyInSweep, sweep_busy_i |-> state_q == S_SWEEP, clk_i, rst_ni)
  `AME_ASSERT(FilledEndIsEnd,
              sweep_done_filled_i == (sweep_done_i && sweep_rsp_i.end_cause == SWEEP_FILLED),
              clk_i, rst_ni)
  `AME_ASSERT(RestOnlyInRest, rest_busy_i |-> state_q == S_REST, clk_i, rst_ni)
  `AME_ASSERT(ReplaceOnlyInReplace, replace_busy_i |-> state_q inside {S_REPLACE, S_RELEASE},
              clk_i, rst_ni)
  `AME_ASSERT(EnterOnBreach, vi_enter_o |-> vi_q, clk_i, rst_ni)
  `AME_ASSERT(RestWithHandle, state_q == S_REST_START |-> handle_valid_q, clk_i, rst_ni)

endmodule
