// Request control of the match engine: takes one book request at a time and writes its outcomes.
//
// A new limit order goes through the entry checks while its map lookup, own-level find and the
// read of the best opposite level are in flight. We then hand it to the sweep engine and the rest
// engine, and cancels and mass cancels to the unlink engine. Instrument commands and session
// events run here, and every request ends with exactly one MAP_KICK.

`include "ame_assert.svh"

module ame_match_ctrl
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  book_req_t in_i,
    input  logic      out_free_i,
    output logic      emit_o,
    output outcome_t  emit_oc_o,

    // Request fields for the engines
    output order_msg_t        msg_o,
    output logic              is_event_o,
    output logic              is_buy_o,
    output map_key_t          order_key_o,
    output level_key_t        own_key_o,
    output outcome_t          order_oc_o,
    output qty_t              remaining_o,
    output handle_t           handle_o,
    output logic              own_found_o,
    output level_id_t         own_level_o,
    output price_t            base_o,
    output logic              dynamic_on_o,
    output level_id_t         level_o,
    output price_t            level_price_o,
    output logic       [33:0] band_low_o,
    output logic       [33:0] band_high_o,

    // Structure channels
    input  logic              map_ready_i,
    input  logic              map_got_i,
    input  map_status_e       map_status_i,
    output logic              map_push_o,
    output logic              map_capture_o,
    output map_req_t          map_req_o,
    input  logic              store_idle_i,
    input  logic              lx_ready_i,
    input  logic              lx_idle_i,
    input  logic              lx_got_i,
    input  logic              lx_ok_i,
    input  level_id_t         lx_level_i,
    output logic              lx_push_o,
    output logic        [1:0] lx_capture_o,
    output lx_req_t           lx_req_o,
    input  logic              free_avail_i,
    input  handle_t           free_head_i,

    output instr_t    tob_instr_o,
    output side_e     tob_side_o,
    input  logic      tob_valid_i,
    input  slot_t     tob_slot_i,
    input  level_id_t tob_level_i,

    // Sweep, unlink and rest engines
    output logic       sweep_start_o,
    output sweep_req_t sweep_req_o,
    input  logic       sweep_busy_i,
    input  logic       sweep_done_i,
    // The executed volume is for the uncross
    // verilator lint_off UNUSEDSIGNAL
    input  sweep_rsp_t sweep_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic     unlink_cancel_o,
    output logic     unlink_mass_o,
    output session_t unlink_session_o,
    output reason_e  unlink_reason_o,
    input  logic     unlink_busy_i,
    input  logic     unlink_done_i,
    input  logic     unlink_unknown_i,
    input  logic     unlink_session_done_i,
    output logic     rest_start_o,
    input  logic     rest_busy_i,
    input  logic     rest_done_i,
    input  logic     rest_cancel_i,
    input  reason_e  rest_reason_i,
    input  logic     rest_kick_i,

    // Trading controller
    output logic                tc_read_valid_o,
    output instr_t              tc_read_instr_o,
    input  instr_rec_t          tc_read_rec_i,
    input  logic                tc_halt_i,
    output logic                tc_cmd_valid_o,
    output event_code_e         tc_cmd_code_o,
    output logic         [ 7:0] tc_cmd_instr_o,
    output logic         [63:0] tc_cmd_arg_o,
    input  logic                tc_cmd_done_i,
    input  reason_e             tc_cmd_reason_i,
    input  logic                tc_cmd_recenter_i,
    input  instr_state_e        tc_cmd_state_i,
    input  price_t              tc_cmd_ref_price_i,
    input  price_t              tc_cmd_base_i,
    input  price_t              tc_cmd_old_base_i,
    output logic                tc_cmd_commit_o,
    output logic                tc_halt_set_o,
    output logic                tc_halt_clear_o,
    output logic                tc_last_valid_o,
    output instr_t              tc_last_instr_o,
    output price_t              tc_last_price_o
);

  typedef enum logic [4:0] {
    S_IDLE,
    S_START,
    S_REJECT,
    S_KICK,
    S_CHECK1,
    S_CHECK2,
    S_CHECK3,
    S_CHECK4,
    S_ACCEPT,
    S_SWEEP,
    S_REST_START,
    S_REST,
    S_CANCEL_REM,
    S_UNLINK,
    S_SESSION,
    S_CMD_WAIT,
    S_CMD_RECENTER,
    S_CMD_RECENTER_WAIT,
    S_CMD_COMMIT
  } state_e;

  // Capture slots: own level and rest on 0, the best opposite level on 1
  localparam int unsigned OwnSlot = 0;
  localparam int unsigned TopSlot = 1;

  // Request and instrument
  state_e state_q, state_d;
  book_req_t req_q, req_d;
  instr_rec_t irec_q, irec_d;
  reason_e reason_q, reason_d;

  // Entry checks
  logic match_q, match_d;
  logic call_cross_q, call_cross_d;
  logic breach_q, breach_d;

  // Aggressor
  qty_t remaining_q, remaining_d;
  logic handle_valid_q, handle_valid_d;
  handle_t handle_q, handle_d;
  logic filled_q, filled_d;
  price_t last_fill_q, last_fill_d;

  // Best opposite level at the start of the message, and whether its read has gone out
  logic tob_valid_q, tob_valid_d;
  level_id_t level_q, level_d;
  price_t level_price_q, level_price_d;
  logic top_read_q, top_read_d;

  // Aggressor's own level
  logic own_found_q, own_found_d;
  level_id_t own_level_q, own_level_d;

  // Whole-message views, of which each state reads a few fields
  // verilator lint_off UNUSEDSIGNAL
  order_msg_t msg;
  order_msg_t in_msg;
  event_msg_t in_event;
  event_msg_t event_msg;
  // verilator lint_on UNUSEDSIGNAL
  session_t   session;
  instr_t     instr;
  logic       is_buy;
  map_key_t   order_key;
  level_key_t own_key;
  outcome_t   order_oc;
  logic       session_event;
  logic       instr_command;
  logic       entry_step;
  reason_e    entry_reason;
  logic       entry_match;
  logic       entry_call_cross;
  logic       entry_breach;

  ame_match_entry u_entry (
      .clk_i,
      .step_i       (entry_step),
      .rec_i        (irec_q),
      .halt_i       (tc_halt_i),
      .price_i      (msg.price),
      .quantity_i   (msg.quantity),
      .is_buy_i     (is_buy),
      .tob_valid_i  (tob_valid_q),
      .level_price_i(level_price_q),
      .reason_o     (entry_reason),
      .match_o      (entry_match),
      .call_cross_o (entry_call_cross),
      .breach_o     (entry_breach),
      .band_low_o   (band_low_o),
      .band_high_o  (band_high_o)
  );

  // Request fields
  assign msg = order_msg_t'(req_q.item.payload);
  assign in_msg = order_msg_t'(in_i.item.payload);
  assign in_event = event_msg_t'(in_i.item.payload);
  assign event_msg = event_msg_t'(req_q.item.payload);
  assign session = req_q.item.port;
  assign instr = instr_t'(msg.instrument);
  assign is_buy = msg.side == SIDE_BUY;
  assign order_key = '{session: session, clordid: msg.clordid};
  assign own_key = '{instrument: instr, side: msg.side, slot: price_slot(msg.price)};
  assign session_event = req_q.item.is_event && (event_msg.code inside {EV_PORT_UP, EV_PORT_DOWN,
      EV_PORT_DEAD, EV_SLOW_CONSUMER, CMD_KILL_SESSION, CMD_UNKILL_SESSION});
  assign instr_command = req_q.item.is_event && (event_msg.code inside {CMD_INSTR_STATE,
      CMD_SET_TICK, CMD_SET_BANDS, CMD_SET_LIMITS, CMD_SET_REF_PRICE, CMD_RECENTER,
      CMD_KILL_INSTR});

  assign tob_instr_o = instr;
  assign tob_side_o = is_buy ? SIDE_SELL : SIDE_BUY;
  assign in_ready_o = init_done_i && (state_q == S_IDLE || (state_q == S_KICK && map_ready_i));

  // Request fields for the engines
  assign msg_o = msg;
  assign is_event_o = req_q.item.is_event;
  assign is_buy_o = is_buy;
  assign order_key_o = order_key;
  assign own_key_o = own_key;
  assign order_oc_o = order_oc;
  assign remaining_o = remaining_q;
  // The rest that starts in S_ACCEPT must use the handle promised in that cycle, so the engines
  // get the next-state value.
  assign handle_o = handle_d;
  assign own_found_o = own_found_q;
  assign own_level_o = own_level_q;
  assign base_o = irec_q.base;
  assign dynamic_on_o = irec_q.dynamic_band != '0;
  assign level_o = level_q;
  assign level_price_o = level_price_q;

  // Price of a slot in a window, without a carry chain behind the subtract
  function automatic price_t level_price(price_t base, slot_t slot);
    logic [31-SlotW:0] upper;
    upper = base[31:SlotW];
    if (slot < base[SlotW-1:0]) begin
      upper = upper + 1'b1;
    end
    return price_t'({upper, slot});
  endfunction

  // Sweep request of a limit order
  always_comb begin
    sweep_req_o            = '0;
    sweep_req_o.market     = msg.ord_type == ORD_MARKET;
    sweep_req_o.side       = msg.side;
    sweep_req_o.limit      = msg.price;
    sweep_req_o.quantity   = remaining_q;
    sweep_req_o.stp_action = req_q.cfg.stp_action;
    sweep_req_o.band_on    = irec_q.dynamic_band != '0;
    sweep_req_o.band_ref   = irec_q.last_price;
    sweep_req_o.band       = irec_q.dynamic_band;
  end

  // Order outcome template
  always_comb begin
    order_oc              = '0;
    order_oc.session      = session;
    order_oc.instrument   = instr;
    order_oc.side         = msg.side;
    order_oc.clordid      = msg.clordid;
    order_oc.handle_valid = handle_valid_q;
    order_oc.handle       = handle_valid_q ? handle_q : '0;
    order_oc.price        = msg.price;
    order_oc.quantity     = msg.quantity;
  end

  // Control
  always_comb begin
    state_d          = state_q;
    req_d            = req_q;
    irec_d           = irec_q;
    reason_d         = reason_q;
    match_d          = match_q;
    call_cross_d     = call_cross_q;
    breach_d         = breach_q;
    remaining_d      = remaining_q;
    handle_valid_d   = handle_valid_q;
    handle_d         = handle_q;
    filled_d         = filled_q;
    last_fill_d      = last_fill_q;
    tob_valid_d      = tob_valid_q;
    level_d          = level_q;
    level_price_d    = level_price_q;
    top_read_d       = top_read_q;
    own_found_d      = own_found_q;
    own_level_d      = own_level_q;

    emit_o           = 1'b0;
    emit_oc_o        = order_oc;

    map_push_o       = 1'b0;
    map_capture_o    = 1'b0;
    map_req_o        = '{op: MAP_KICK, key: order_key, handle: handle_q};
    lx_push_o        = 1'b0;
    lx_capture_o     = '0;
    lx_req_o         = '0;

    sweep_start_o    = 1'b0;
    unlink_cancel_o  = 1'b0;
    unlink_mass_o    = 1'b0;
    unlink_session_o = session;
    unlink_reason_o  = req_q.item.is_event ? req_q.cancel_reason : RSN_MASS_CANCEL;
    rest_start_o     = 1'b0;

    entry_step       = 1'b0;
    tc_read_valid_o  = 1'b0;
    tc_read_instr_o  = instr;
    tc_cmd_valid_o   = 1'b0;
    tc_cmd_commit_o  = 1'b0;
    tc_halt_set_o    = 1'b0;
    tc_halt_clear_o  = 1'b0;
    tc_last_valid_o  = 1'b0;

    unique case (state_q)
      S_IDLE, S_KICK: begin
        if (state_q == S_KICK) begin
          if (map_ready_i) begin
            map_push_o      = 1'b1;
            tc_last_valid_o = filled_q;
            state_d         = S_IDLE;
          end
        end
        if (in_ready_o && in_valid_i) begin
          req_d = in_i;
          tc_read_valid_o = 1'b1;
          tc_read_instr_o = in_i.item.is_event ? instr_t'(in_event.instrument) :
              instr_t'(in_msg.instrument);
          filled_d = 1'b0;
          handle_valid_d = 1'b0;
          state_d = S_START;
        end
      end

      // Input record, then dispatch
      S_START: begin
        emit_oc_o         = '0;
        emit_oc_o.kind    = OC_INPUT;
        emit_oc_o.session = session;
        emit_oc_o.item    = req_q.item;
        remaining_d       = msg.quantity;
        irec_d            = tc_read_rec_i;
        tob_valid_d       = tob_valid_i;
        level_d           = tob_level_i;
        top_read_d        = 1'b0;

        if (!req_q.item.is_event) begin
          if (req_q.verdict != RSN_NONE) begin
            emit_o   = out_free_i;
            reason_d = req_q.verdict;
            state_d  = out_free_i ? S_REJECT : S_START;
          end else if (msg.msg_type == MSG_NEW_ORDER) begin
            if (out_free_i && map_ready_i && lx_idle_i) begin
              emit_o        = 1'b1;
              map_push_o    = 1'b1;
              map_capture_o = 1'b1;
              map_req_o     = '{op: MAP_LOOKUP, key: order_key, handle: '0};
              lx_push_o     = 1'b1;
              lx_capture_o  = 2'(1 << OwnSlot);
              lx_req_o.op   = LX_FIND;
              lx_req_o.key  = own_key;
              level_price_d = level_price(tc_read_rec_i.base, tob_slot_i);
              state_d       = S_CHECK1;
            end
          end else if (msg.msg_type == MSG_CANCEL) begin
            if (out_free_i && map_ready_i) begin
              emit_o = 1'b1;
              map_push_o = 1'b1;
              map_capture_o = 1'b1;
              map_req_o = '{
                  op: MAP_DELETE_KEY,
                  key: '{session: session, clordid: msg.orig_or_display},
                  handle: '0
              };
              unlink_cancel_o = 1'b1;
              state_d = S_UNLINK;
            end
          end else if (msg.msg_type == MSG_MASS_CANCEL) begin
            emit_o        = out_free_i;
            unlink_mass_o = out_free_i;
            state_d       = out_free_i ? S_UNLINK : S_START;
          end else begin
            emit_o   = out_free_i;
            reason_d = RSN_NOT_SUPPORTED;
            state_d  = out_free_i ? S_REJECT : S_START;
          end
        end else if (session_event) begin
          emit_o        = out_free_i;
          unlink_mass_o = out_free_i && req_q.mass_cancel;
          if (out_free_i) begin
            state_d = req_q.mass_cancel ? S_UNLINK : S_SESSION;
          end
        end else if (instr_command) begin
          emit_o         = out_free_i;
          tc_cmd_valid_o = out_free_i;
          state_d        = out_free_i ? S_CMD_WAIT : S_START;
        end else begin
          emit_o          = out_free_i;
          emit_oc_o.last  = 1'b1;
          tc_halt_set_o   = out_free_i && event_msg.code == EV_JOURNAL_STALL;
          tc_halt_clear_o = out_free_i && event_msg.code == CMD_RESUME_ALL;
          state_d         = out_free_i ? S_KICK : S_START;
        end
      end

      S_REJECT: begin
        emit_o           = out_free_i;
        emit_oc_o.kind   = OC_REJECTED;
        emit_oc_o.reason = reason_q;
        emit_oc_o.last   = 1'b1;
        if (req_q.item.is_event) begin
          emit_oc_o            = '0;
          emit_oc_o.kind       = OC_REJECTED;
          emit_oc_o.reason     = reason_q;
          emit_oc_o.last       = 1'b1;
          emit_oc_o.instrument = instr_t'(event_msg.instrument);
        end
        state_d = out_free_i ? S_KICK : S_REJECT;
      end

      // Entry checks
      S_CHECK1: begin
        entry_step = 1'b1;
        state_d    = S_CHECK2;
      end

      S_CHECK2: begin
        reason_d     = entry_reason;
        match_d      = entry_match;
        call_cross_d = entry_call_cross;
        breach_d     = entry_breach;
        state_d      = S_CHECK3;
      end

      S_CHECK3: begin
        if (lx_got_i) begin
          own_found_d = lx_ok_i;
          own_level_d = lx_level_i;
          state_d     = S_CHECK4;
        end
      end

      S_CHECK4: begin
        if (map_got_i) begin
          if (reason_q != RSN_NONE) begin
            state_d = S_REJECT;
          end else if (map_status_i == MAP_OK) begin
            reason_d = RSN_DUPLICATE_ID;
            state_d  = S_REJECT;
          end else if (call_cross_q) begin
            // Until the auction can uncross it, no book may cross in a call phase
            reason_d = RSN_CALL_PHASE;
            state_d  = S_REJECT;
          end else begin
            state_d = S_ACCEPT;
          end
        end
      end

      // The handle promised here is the free-list head, which is what the rest will allocate
      S_ACCEPT: begin
        if (out_free_i && store_idle_i && map_ready_i && lx_ready_i && (top_read_q || !match_q))
        begin
          emit_o                 = 1'b1;
          emit_oc_o.kind         = OC_ACCEPTED;
          emit_oc_o.handle_valid = free_avail_i;
          emit_oc_o.handle       = free_head_i;
          emit_oc_o.leaves       = msg.quantity;
          handle_valid_d         = free_avail_i;
          handle_d               = free_head_i;
          if (match_q && breach_q) begin
            reason_d = RSN_BAND_BREACH;
            state_d  = S_CANCEL_REM;
          end else if (match_q) begin
            sweep_start_o = 1'b1;
            state_d       = S_SWEEP;
          end else if (!free_avail_i) begin
            reason_d = RSN_STORE_FULL;
            state_d  = S_CANCEL_REM;
          end else begin
            rest_start_o = 1'b1;
            state_d      = S_REST;
          end
        end
      end

      S_SWEEP: begin
        if (sweep_done_i) begin
          remaining_d = sweep_rsp_i.remaining;
          filled_d    = sweep_rsp_i.filled;
          last_fill_d = sweep_rsp_i.last_fill;
          if (sweep_rsp_i.end_cause == SWEEP_NO_CROSS) begin
            state_d = S_REST_START;
          end else if (sweep_rsp_i.end_cause == SWEEP_BREACH) begin
            reason_d = RSN_BAND_BREACH;
            state_d  = S_CANCEL_REM;
          end else begin
            state_d = S_KICK;
          end
        end
      end

      S_REST_START: begin
        if (!handle_valid_q) begin
          reason_d = RSN_STORE_FULL;
          state_d  = S_CANCEL_REM;
        end else if (map_ready_i && lx_ready_i) begin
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
          end else begin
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
        emit_oc_o.last     = 1'b1;
        state_d            = out_free_i ? S_KICK : S_CANCEL_REM;
      end

      S_UNLINK: begin
        if (unlink_done_i) begin
          if (unlink_unknown_i) begin
            reason_d = RSN_UNKNOWN_ORDER;
            state_d  = S_REJECT;
          end else begin
            state_d = unlink_session_done_i ? S_SESSION : S_KICK;
          end
        end
      end

      S_SESSION: begin
        emit_o            = out_free_i;
        emit_oc_o         = '0;
        emit_oc_o.kind    = OC_SESSION;
        emit_oc_o.session = session;
        emit_oc_o.item    = req_q.item;
        emit_oc_o.last    = 1'b1;
        state_d           = out_free_i ? S_KICK : S_SESSION;
      end

      // Instrument commands
      S_CMD_WAIT: begin
        if (tc_cmd_done_i) begin
          if (tc_cmd_reason_i != RSN_NONE) begin
            reason_d = tc_cmd_reason_i;
            state_d  = S_REJECT;
          end else if (tc_cmd_recenter_i) begin
            state_d = S_CMD_RECENTER;
          end else begin
            state_d = S_CMD_COMMIT;
          end
        end
      end

      S_CMD_RECENTER: begin
        if (lx_ready_i) begin
          lx_push_o               = 1'b1;
          lx_capture_o            = 2'(1 << OwnSlot);
          lx_req_o.op             = LX_RECENTER;
          lx_req_o.key.instrument = instr_t'(event_msg.instrument);
          lx_req_o.old_base       = tc_cmd_old_base_i;
          lx_req_o.new_base       = tc_cmd_base_i;
          state_d                 = S_CMD_RECENTER_WAIT;
        end
      end

      S_CMD_RECENTER_WAIT: begin
        if (lx_got_i) begin
          if (lx_ok_i) begin
            state_d = S_CMD_COMMIT;
          end else begin
            reason_d = RSN_RECENTER_REFUSED;
            state_d  = S_REJECT;
          end
        end
      end

      S_CMD_COMMIT: begin
        emit_o               = out_free_i;
        emit_oc_o            = '0;
        emit_oc_o.kind       = OC_STATE;
        emit_oc_o.instrument = instr_t'(event_msg.instrument);
        emit_oc_o.quantity   = qty_t'(tc_cmd_state_i);
        emit_oc_o.price      = tc_cmd_ref_price_i;
        emit_oc_o.last       = 1'b1;
        tc_cmd_commit_o      = out_free_i;
        state_d              = out_free_i ? S_KICK : S_CMD_COMMIT;
      end

      default: state_d = S_IDLE;
    endcase

    // Best opposite level: its read goes out while the entry checks run
    if (state_q inside {S_CHECK1, S_CHECK2, S_CHECK3, S_CHECK4} && tob_valid_q && !top_read_q &&
        lx_ready_i) begin
      lx_push_o      = 1'b1;
      lx_capture_o   = 2'(1 << TopSlot);
      lx_req_o       = '0;
      lx_req_o.op    = LX_READ;
      lx_req_o.level = level_q;
      top_read_d     = 1'b1;
    end
  end

  assign tc_cmd_code_o   = event_msg.code;
  assign tc_cmd_instr_o  = event_msg.instrument;
  assign tc_cmd_arg_o    = event_msg.arg;
  assign tc_last_instr_o = instr;
  assign tc_last_price_o = last_fill_q;

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= S_IDLE;
      filled_q   <= 1'b0;
      top_read_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      filled_q   <= filled_d;
      top_read_q <= top_read_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q          <= req_d;
    irec_q         <= irec_d;
    reason_q       <= reason_d;
    match_q        <= match_d;
    call_cross_q   <= call_cross_d;
    breach_q       <= breach_d;
    remaining_q    <= remaining_d;
    handle_valid_q <= handle_valid_d;
    handle_q       <= handle_d;
    last_fill_q    <= last_fill_d;
    tob_valid_q    <= tob_valid_d;
    level_q        <= level_d;
    level_price_q  <= level_price_d;
    own_found_q    <= own_found_d;
    own_level_q    <= own_level_d;
  end

  `AME_ASSERT(SweepOnlyInSweep, sweep_busy_i |-> state_q == S_SWEEP, clk_i, rst_ni)
  `AME_ASSERT(UnlinkOnlyInUnlink, unlink_busy_i |-> state_q == S_UNLINK, clk_i, rst_ni)
  `AME_ASSERT(RestOnlyInRest, rest_busy_i |-> state_q == S_REST, clk_i, rst_ni)
  `AME_ASSERT(SweepStartsOnTopRead, sweep_start_o |-> top_read_q, clk_i, rst_ni)

endmodule
