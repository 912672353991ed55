// Matching engine: runs one book request at a time against the order map, order store, level
// index and trading controller, and writes the request's outcomes in order.
//
// A new limit order goes through the entry checks while its map lookup, own-level find and the
// read of the best opposite level are in flight. The sweep engine then matches it and we rest the
// remainder. Cancels and mass cancels run in the unlink engine. Both share our channels to the
// structure units, and every request ends with exactly one MAP_KICK.

`include "ame_assert.svh"

module ame_match
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  book_req_t in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output outcome_t  out_o,

    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    output logic       store_req_valid_o,
    input  logic       store_req_ready_i,
    output store_req_t store_req_o,
    input  logic       store_rsp_valid_i,
    input  store_rsp_t store_rsp_i,
    input  logic       free_avail_i,
    input  handle_t    free_head_i,

    output logic       next_req_valid_o,
    input  logic       next_req_ready_i,
    output level_key_t next_req_o,
    input  logic       next_rsp_valid_i,
    input  logic       next_rsp_found_i,
    input  level_id_t  next_rsp_level_i,
    input  level_rec_t next_rsp_rec_i,

    output logic      lx_req_valid_o,
    input  logic      lx_req_ready_i,
    output lx_req_t   lx_req_o,
    input  logic      lx_rsp_valid_i,
    input  lx_rsp_t   lx_rsp_i,
    output instr_t    tob_instr_o,
    output side_e     tob_side_o,
    input  logic      tob_valid_i,
    input  slot_t     tob_slot_i,
    input  level_id_t tob_level_i,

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
    S_REST,
    S_REST_MAP,
    S_REST_BODY,
    S_REST_LINK,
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
  level_rec_t own_rec_q, own_rec_d;
  qty_t own_display_q, own_display_d;

  // Output register
  logic out_valid_q, out_valid_d;
  outcome_t out_q, out_d;

  // Whole-message views, of which each state reads a few fields
  // verilator lint_off UNUSEDSIGNAL
  order_msg_t        msg;
  order_msg_t        in_msg;
  event_msg_t        in_event;
  event_msg_t        event_msg;
  // verilator lint_on UNUSEDSIGNAL
  session_t          session;
  instr_t            instr;
  logic              is_buy;
  map_key_t          order_key;
  level_key_t        own_key;
  logic              out_free;
  logic              emit;
  outcome_t          emit_oc;
  outcome_t          order_oc;
  logic              session_event;
  logic              entry_step;
  reason_e           entry_reason;
  logic              entry_match;
  logic              entry_call_cross;
  logic              call_cross_q;
  logic              call_cross_d;
  logic              entry_breach;
  logic       [33:0] band_low;
  logic       [33:0] band_high;
  lx_req_t           rest_lx_req;
  logic       [32:0] own_total;
  logic              instr_command;
  logic              tc_read_valid;
  instr_t            tc_read_instr;

  // Channels to the structure units, driven by us or by the engine that is running
  logic map_push, map_ready;
  logic     [0:0] map_got;
  logic     [0:0] map_capture;
  // The map is never waited on as a whole, only for the response kept
  // verilator lint_off UNUSEDSIGNAL
  logic           map_idle;
  logic     [0:0] map_pending;
  // verilator lint_on UNUSEDSIGNAL
  map_req_t       map_push_req;
  map_rsp_t       map_rsp      [1];
  logic store_push, store_ready, store_idle;
  logic [1:0] store_capture, store_got;
  // Only the prefetch slot is checked before reuse
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] store_pending;
  // verilator lint_on UNUSEDSIGNAL
  store_req_t store_push_req;
  store_rsp_t store_rsp[2];
  logic lx_push, lx_ready, lx_idle;
  logic [1:0] lx_capture, lx_got;
  // Own-level and top reads are never started with one still pending
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] lx_pending;
  // verilator lint_on UNUSEDSIGNAL
  lx_req_t lx_push_req;
  lx_rsp_t lx_rsp[2];
  logic next_push, next_ready, next_idle;
  logic [0:0] next_got;
  // verilator lint_off UNUSEDSIGNAL
  logic [0:0] next_pending;
  // verilator lint_on UNUSEDSIGNAL
  level_key_t next_push_key;

  typedef struct packed {
    logic       found;
    level_id_t  level;
    level_rec_t rec;
  } next_rsp_t;

  next_rsp_t next_rsp_in;
  next_rsp_t next_rsp[1];

  // Our own requests
  logic ctrl_emit, ctrl_map_push, ctrl_store_push, ctrl_lx_push;
  logic [0:0] ctrl_map_capture;
  logic [1:0] ctrl_lx_capture;
  map_req_t ctrl_map_req;
  store_req_t ctrl_store_req;
  lx_req_t ctrl_lx_req;

  // Sweep engine
  logic sweep_start, sweep_busy, sweep_done, sweep_rest, sweep_breach, sweep_filled;
  qty_t   sweep_remaining;
  price_t sweep_last_fill;
  logic sweep_emit, sweep_map_push, sweep_store_push, sweep_lx_push;
  logic [1:0] sweep_store_capture;
  outcome_t sweep_oc;
  map_req_t sweep_map_req;
  store_req_t sweep_store_req;
  lx_req_t sweep_lx_req;

  // Unlink engine
  logic unlink_cancel, unlink_mass, unlink_busy, unlink_done, unlink_unknown, unlink_session;
  session_t unlink_session_id;
  reason_e  unlink_reason;
  logic unlink_emit, unlink_map_push, unlink_store_push, unlink_lx_push;
  logic unlink_store_capture, unlink_lx_capture;
  outcome_t unlink_oc;
  map_req_t unlink_map_req;
  store_req_t unlink_store_req;
  lx_req_t unlink_lx_req;
  logic unlink_tc_read_valid;
  instr_t unlink_tc_read_instr;

  ame_match_chan #(
      .req_t(map_req_t),
      .rsp_t(map_rsp_t)
  ) u_map_chan (
      .clk_i,
      .rst_ni,
      .push_i           (map_push),
      .push_req_i       (map_push_req),
      .push_capture_i   (map_capture),
      .push_ready_o     (map_ready),
      .idle_o           (map_idle),
      .capture_pending_o(map_pending),
      .capture_valid_o  (map_got),
      .capture_o        (map_rsp),
      .req_valid_o      (map_req_valid_o),
      .req_ready_i      (map_req_ready_i),
      .req_o            (map_req_o),
      .rsp_valid_i      (map_rsp_valid_i),
      .rsp_i            (map_rsp_i)
  );

  ame_match_chan #(
      .req_t   (store_req_t),
      .rsp_t   (store_rsp_t),
      .Captures(2)
  ) u_store_chan (
      .clk_i,
      .rst_ni,
      .push_i           (store_push),
      .push_req_i       (store_push_req),
      .push_capture_i   (store_capture),
      .push_ready_o     (store_ready),
      .idle_o           (store_idle),
      .capture_pending_o(store_pending),
      .capture_valid_o  (store_got),
      .capture_o        (store_rsp),
      .req_valid_o      (store_req_valid_o),
      .req_ready_i      (store_req_ready_i),
      .req_o            (store_req_o),
      .rsp_valid_i      (store_rsp_valid_i),
      .rsp_i            (store_rsp_i)
  );

  ame_match_chan #(
      .req_t   (lx_req_t),
      .rsp_t   (lx_rsp_t),
      .Captures(2)
  ) u_lx_chan (
      .clk_i,
      .rst_ni,
      .push_i           (lx_push),
      .push_req_i       (lx_push_req),
      .push_capture_i   (lx_capture),
      .push_ready_o     (lx_ready),
      .idle_o           (lx_idle),
      .capture_pending_o(lx_pending),
      .capture_valid_o  (lx_got),
      .capture_o        (lx_rsp),
      .req_valid_o      (lx_req_valid_o),
      .req_ready_i      (lx_req_ready_i),
      .req_o            (lx_req_o),
      .rsp_valid_i      (lx_rsp_valid_i),
      .rsp_i            (lx_rsp_i)
  );

  assign next_rsp_in = '{found: next_rsp_found_i, level: next_rsp_level_i, rec: next_rsp_rec_i};

  ame_match_chan #(
      .req_t(level_key_t),
      .rsp_t(next_rsp_t),
      .Depth(4)
  ) u_next_chan (
      .clk_i,
      .rst_ni,
      .push_i           (next_push),
      .push_req_i       (next_push_key),
      .push_capture_i   (next_push),
      .push_ready_o     (next_ready),
      .idle_o           (next_idle),
      .capture_pending_o(next_pending),
      .capture_valid_o  (next_got),
      .capture_o        (next_rsp),
      .req_valid_o      (next_req_valid_o),
      .req_ready_i      (next_req_ready_i),
      .req_o            (next_req_o),
      .rsp_valid_i      (next_rsp_valid_i),
      .rsp_i            (next_rsp_in)
  );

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
      .band_low_o   (band_low),
      .band_high_o  (band_high)
  );

  ame_match_sweep u_sweep (
      .clk_i,
      .rst_ni,
      .start_i        (sweep_start),
      .remaining_i    (remaining_q),
      .price_i        (msg.price),
      .is_buy_i       (is_buy),
      .base_i         (irec_q.base),
      .level_i        (level_q),
      .level_price_i  (level_price_q),
      .dynamic_on_i   (irec_q.dynamic_band != '0),
      .band_low_i     (band_low),
      .band_high_i    (band_high),
      .fill_oc_i      (order_oc),
      .busy_o         (sweep_busy),
      .done_o         (sweep_done),
      .done_rest_o    (sweep_rest),
      .done_breach_o  (sweep_breach),
      .remaining_o    (sweep_remaining),
      .filled_o       (sweep_filled),
      .last_fill_o    (sweep_last_fill),
      .out_free_i     (out_free),
      .emit_o         (sweep_emit),
      .emit_oc_o      (sweep_oc),
      .map_ready_i    (map_ready),
      .map_push_o     (sweep_map_push),
      .map_req_o      (sweep_map_req),
      .store_ready_i  (store_ready),
      .store_got_i    (store_got),
      .store_pending_i(store_pending[1]),
      .store_rsp_i    (store_rsp),
      .store_push_o   (sweep_store_push),
      .store_capture_o(sweep_store_capture),
      .store_req_o    (sweep_store_req),
      .lx_ready_i     (lx_ready),
      .lx_got_i       (lx_got[TopSlot]),
      .lx_rec_i       (lx_rsp[TopSlot].rec),
      .lx_push_o      (sweep_lx_push),
      .lx_req_o       (sweep_lx_req),
      .next_ready_i   (next_ready),
      .next_idle_i    (next_idle),
      .next_got_i     (next_got[0]),
      .next_found_i   (next_rsp[0].found),
      .next_level_i   (next_rsp[0].level),
      .next_rec_i     (next_rsp[0].rec),
      .next_push_o    (next_push),
      .next_key_o     (next_push_key)
  );

  ame_match_unlink u_unlink (
      .clk_i,
      .rst_ni,
      .cancel_i       (unlink_cancel),
      .mass_i         (unlink_mass),
      .mass_session_i (unlink_session_id),
      .mass_reason_i  (unlink_reason),
      .is_event_i     (req_q.item.is_event),
      .msg_i          (msg),
      .busy_o         (unlink_busy),
      .done_o         (unlink_done),
      .done_unknown_o (unlink_unknown),
      .done_session_o (unlink_session),
      .out_free_i     (out_free),
      .emit_o         (unlink_emit),
      .emit_oc_o      (unlink_oc),
      .tc_read_valid_o(unlink_tc_read_valid),
      .tc_read_instr_o(unlink_tc_read_instr),
      .tc_base_i      (tc_read_rec_i.base),
      .map_ready_i    (map_ready),
      .map_got_i      (map_got[0]),
      .map_rsp_i      (map_rsp[0]),
      .map_push_o     (unlink_map_push),
      .map_req_o      (unlink_map_req),
      .store_ready_i  (store_ready),
      .store_got_i    (store_got[0]),
      .store_rsp_i    (store_rsp[0]),
      .store_push_o   (unlink_store_push),
      .store_capture_o(unlink_store_capture),
      .store_req_o    (unlink_store_req),
      .lx_ready_i     (lx_ready),
      .lx_got_i       (lx_got[OwnSlot]),
      .lx_rec_i       (lx_rsp[OwnSlot].rec),
      .lx_push_o      (unlink_lx_push),
      .lx_capture_o   (unlink_lx_capture),
      .lx_req_o       (unlink_lx_req)
  );

  // Channel and output sharing
  assign map_push = ctrl_map_push || sweep_map_push || unlink_map_push;
  assign map_capture = ctrl_map_capture;
  assign map_push_req = sweep_map_push ? sweep_map_req : unlink_map_push ? unlink_map_req :
      ctrl_map_req;
  assign store_push = ctrl_store_push || sweep_store_push || unlink_store_push;
  assign store_capture = sweep_store_capture | {1'b0, unlink_store_capture};
  assign store_push_req = sweep_store_push ? sweep_store_req : unlink_store_push ?
      unlink_store_req : ctrl_store_req;
  assign lx_push = ctrl_lx_push || sweep_lx_push || unlink_lx_push;
  assign lx_capture = ctrl_lx_capture | {1'b0, unlink_lx_capture};
  assign lx_push_req = sweep_lx_push ? sweep_lx_req : unlink_lx_push ? unlink_lx_req : ctrl_lx_req;
  assign emit = ctrl_emit || sweep_emit || unlink_emit;
  assign tc_read_valid_o = tc_read_valid || unlink_tc_read_valid;
  assign tc_read_instr_o = unlink_tc_read_valid ? unlink_tc_read_instr : tc_read_instr;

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

  assign out_free = !out_valid_q || out_ready_i;
  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign in_ready_o = init_done_i && (state_q == S_IDLE || (state_q == S_KICK && map_ready));

  // Price of a slot in a window, without a carry chain behind the subtract
  function automatic price_t level_price(price_t base, slot_t slot);
    logic [31-SlotW:0] upper;
    upper = base[31:SlotW];
    if (slot < base[SlotW-1:0]) begin
      upper = upper + 1'b1;
    end
    return price_t'({upper, slot});
  endfunction

  // Own level for the order being rested: read it, or create it
  always_comb begin
    rest_lx_req                 = '0;
    rest_lx_req.op              = own_found_q ? LX_READ : LX_CREATE;
    rest_lx_req.key             = own_key;
    rest_lx_req.level           = own_level_q;
    rest_lx_req.rec.key         = own_key;
    rest_lx_req.rec.total_qty   = remaining_q;
    rest_lx_req.rec.display_qty = remaining_q;
    rest_lx_req.rec.head        = handle_q;
    rest_lx_req.rec.tail        = handle_q;
  end

  assign own_total = {1'b0, lx_rsp[OwnSlot].rec.total_qty} + {1'b0, remaining_q};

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
    state_d           = state_q;
    req_d             = req_q;
    irec_d            = irec_q;
    reason_d          = reason_q;
    match_d           = match_q;
    call_cross_d      = call_cross_q;
    breach_d          = breach_q;
    remaining_d       = remaining_q;
    handle_valid_d    = handle_valid_q;
    handle_d          = handle_q;
    filled_d          = filled_q;
    last_fill_d       = last_fill_q;
    tob_valid_d       = tob_valid_q;
    level_d           = level_q;
    level_price_d     = level_price_q;
    top_read_d        = top_read_q;
    own_found_d       = own_found_q;
    own_level_d       = own_level_q;
    own_rec_d         = own_rec_q;
    own_display_d     = own_display_q;

    ctrl_emit         = 1'b0;
    emit_oc           = order_oc;

    ctrl_map_push     = 1'b0;
    ctrl_map_capture  = 1'b0;
    ctrl_map_req      = '{op: MAP_KICK, key: order_key, handle: handle_q};
    ctrl_store_push   = 1'b0;
    ctrl_store_req    = '0;
    ctrl_lx_push      = 1'b0;
    ctrl_lx_capture   = '0;
    ctrl_lx_req       = '0;

    sweep_start       = 1'b0;
    unlink_cancel     = 1'b0;
    unlink_mass       = 1'b0;
    unlink_session_id = session;
    unlink_reason     = req_q.item.is_event ? req_q.cancel_reason : RSN_MASS_CANCEL;

    entry_step        = 1'b0;
    tc_read_valid     = 1'b0;
    tc_read_instr     = instr;
    tc_cmd_valid_o    = 1'b0;
    tc_cmd_commit_o   = 1'b0;
    tc_halt_set_o     = 1'b0;
    tc_halt_clear_o   = 1'b0;
    tc_last_valid_o   = 1'b0;

    unique case (state_q)
      S_IDLE, S_KICK: begin
        if (state_q == S_KICK) begin
          if (map_ready) begin
            ctrl_map_push   = 1'b1;
            tc_last_valid_o = filled_q;
            state_d         = S_IDLE;
          end
        end
        if (in_ready_o && in_valid_i) begin
          req_d = in_i;
          tc_read_valid = 1'b1;
          tc_read_instr = in_i.item.is_event ? instr_t'(in_event.instrument) :
              instr_t'(in_msg.instrument);
          filled_d = 1'b0;
          handle_valid_d = 1'b0;
          state_d = S_START;
        end
      end

      // Input record, then dispatch
      S_START: begin
        emit_oc         = '0;
        emit_oc.kind    = OC_INPUT;
        emit_oc.session = session;
        emit_oc.item    = req_q.item;
        remaining_d     = msg.quantity;
        irec_d          = tc_read_rec_i;
        tob_valid_d     = tob_valid_i;
        level_d         = tob_level_i;
        top_read_d      = 1'b0;

        if (!req_q.item.is_event) begin
          if (req_q.verdict != RSN_NONE) begin
            ctrl_emit = out_free;
            reason_d  = req_q.verdict;
            state_d   = out_free ? S_REJECT : S_START;
          end else if (msg.msg_type == MSG_NEW_ORDER) begin
            if (out_free && map_ready && lx_idle) begin
              ctrl_emit        = 1'b1;
              ctrl_map_push    = 1'b1;
              ctrl_map_capture = 1'b1;
              ctrl_map_req     = '{op: MAP_LOOKUP, key: order_key, handle: '0};
              ctrl_lx_push     = 1'b1;
              ctrl_lx_capture  = 2'(1 << OwnSlot);
              ctrl_lx_req.op   = LX_FIND;
              ctrl_lx_req.key  = own_key;
              level_price_d    = level_price(tc_read_rec_i.base, tob_slot_i);
              state_d          = S_CHECK1;
            end
          end else if (msg.msg_type == MSG_CANCEL) begin
            if (out_free && map_ready) begin
              ctrl_emit = 1'b1;
              ctrl_map_push = 1'b1;
              ctrl_map_capture = 1'b1;
              ctrl_map_req = '{
                  op: MAP_DELETE_KEY,
                  key: '{session: session, clordid: msg.orig_or_display},
                  handle: '0
              };
              unlink_cancel = 1'b1;
              state_d = S_UNLINK;
            end
          end else if (msg.msg_type == MSG_MASS_CANCEL) begin
            ctrl_emit   = out_free;
            unlink_mass = out_free;
            state_d     = out_free ? S_UNLINK : S_START;
          end else begin
            ctrl_emit = out_free;
            reason_d  = RSN_NOT_SUPPORTED;
            state_d   = out_free ? S_REJECT : S_START;
          end
        end else if (session_event) begin
          ctrl_emit   = out_free;
          unlink_mass = out_free && req_q.mass_cancel;
          if (out_free) begin
            state_d = req_q.mass_cancel ? S_UNLINK : S_SESSION;
          end
        end else if (instr_command) begin
          ctrl_emit      = out_free;
          tc_cmd_valid_o = out_free;
          state_d        = out_free ? S_CMD_WAIT : S_START;
        end else begin
          ctrl_emit       = out_free;
          emit_oc.last    = 1'b1;
          tc_halt_set_o   = out_free && event_msg.code == EV_JOURNAL_STALL;
          tc_halt_clear_o = out_free && event_msg.code == CMD_RESUME_ALL;
          state_d         = out_free ? S_KICK : S_START;
        end
      end

      S_REJECT: begin
        ctrl_emit      = out_free;
        emit_oc.kind   = OC_REJECTED;
        emit_oc.reason = reason_q;
        emit_oc.last   = 1'b1;
        if (req_q.item.is_event) begin
          emit_oc            = '0;
          emit_oc.kind       = OC_REJECTED;
          emit_oc.reason     = reason_q;
          emit_oc.last       = 1'b1;
          emit_oc.instrument = instr_t'(event_msg.instrument);
        end
        state_d = out_free ? S_KICK : S_REJECT;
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
        if (lx_got[OwnSlot]) begin
          own_found_d = lx_rsp[OwnSlot].ok;
          own_level_d = lx_rsp[OwnSlot].level;
          state_d     = S_CHECK4;
        end
      end

      S_CHECK4: begin
        if (map_got[0]) begin
          if (reason_q != RSN_NONE) begin
            state_d = S_REJECT;
          end else if (map_rsp[0].status == MAP_OK) begin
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
        if (out_free && store_idle && map_ready && lx_ready && (top_read_q || !match_q)) begin
          ctrl_emit            = 1'b1;
          emit_oc.kind         = OC_ACCEPTED;
          emit_oc.handle_valid = free_avail_i;
          emit_oc.handle       = free_head_i;
          emit_oc.leaves       = msg.quantity;
          handle_valid_d       = free_avail_i;
          handle_d             = free_head_i;
          if (match_q && breach_q) begin
            reason_d = RSN_BAND_BREACH;
            state_d  = S_CANCEL_REM;
          end else if (match_q) begin
            sweep_start = 1'b1;
            state_d     = S_SWEEP;
          end else if (!free_avail_i) begin
            reason_d = RSN_STORE_FULL;
            state_d  = S_CANCEL_REM;
          end else begin
            ctrl_map_push        = 1'b1;
            ctrl_map_capture     = 1'b1;
            ctrl_map_req         = '{op: MAP_INSERT, key: order_key, handle: free_head_i};
            ctrl_lx_push         = 1'b1;
            ctrl_lx_capture      = 2'(1 << OwnSlot);
            ctrl_lx_req          = rest_lx_req;
            ctrl_lx_req.rec.head = free_head_i;
            ctrl_lx_req.rec.tail = free_head_i;
            state_d              = S_REST_MAP;
          end
        end
      end

      S_SWEEP: begin
        if (sweep_done) begin
          remaining_d = sweep_remaining;
          filled_d    = sweep_filled;
          last_fill_d = sweep_last_fill;
          if (sweep_rest) begin
            state_d = S_REST;
          end else if (sweep_breach) begin
            reason_d = RSN_BAND_BREACH;
            state_d  = S_CANCEL_REM;
          end else begin
            state_d = S_KICK;
          end
        end
      end

      // Rest the remainder: the map insert goes out with the own-level read or create
      S_REST: begin
        if (!handle_valid_q) begin
          reason_d = RSN_STORE_FULL;
          state_d  = S_CANCEL_REM;
        end else if (map_ready && lx_ready) begin
          ctrl_map_push    = 1'b1;
          ctrl_map_capture = 1'b1;
          ctrl_map_req     = '{op: MAP_INSERT, key: order_key, handle: handle_q};
          ctrl_lx_push     = 1'b1;
          ctrl_lx_capture  = 2'(1 << OwnSlot);
          ctrl_lx_req      = rest_lx_req;
          state_d          = S_REST_MAP;
        end
      end

      // Whichever step failed, the other one is taken back so nothing of the order stays
      S_REST_MAP: begin
        own_rec_d     = lx_rsp[OwnSlot].rec;
        own_display_d = lx_rsp[OwnSlot].rec.display_qty + remaining_q;
        if (!own_found_q) begin
          own_level_d   = lx_rsp[OwnSlot].level;
          own_display_d = remaining_q;
        end
        if (map_got[0] && lx_got[OwnSlot] && map_ready && lx_ready && store_ready) begin
          if (map_rsp[0].status != MAP_OK) begin
            ctrl_lx_push      = !own_found_q && lx_rsp[OwnSlot].ok;
            ctrl_lx_req.op    = LX_REMOVE;
            ctrl_lx_req.key   = own_key;
            ctrl_lx_req.level = lx_rsp[OwnSlot].level;
            reason_d          = RSN_MAP_FULL;
            state_d           = S_CANCEL_REM;
          end else if (!own_found_q && (lx_rsp[OwnSlot].full || !lx_rsp[OwnSlot].ok)) begin
            ctrl_map_push = 1'b1;
            ctrl_map_req  = '{op: MAP_DELETE_KEY, key: order_key, handle: '0};
            reason_d      = RSN_LEVEL_FULL;
            state_d       = S_CANCEL_REM;
          end else if (own_found_q && own_total[32]) begin
            ctrl_map_push = 1'b1;
            ctrl_map_req  = '{op: MAP_DELETE_KEY, key: order_key, handle: '0};
            reason_d      = RSN_LEVEL_TOTAL;
            state_d       = S_CANCEL_REM;
          end else begin
            if (own_found_q) begin
              ctrl_lx_push                = 1'b1;
              ctrl_lx_req.op              = LX_WRITE;
              ctrl_lx_req.level           = own_level_q;
              ctrl_lx_req.rec             = lx_rsp[OwnSlot].rec;
              ctrl_lx_req.rec.tail        = handle_q;
              ctrl_lx_req.rec.total_qty   = own_total[31:0];
              ctrl_lx_req.rec.display_qty = own_display_d;
            end
            ctrl_store_push        = 1'b1;
            ctrl_store_req.op      = STORE_ALLOC;
            ctrl_store_req.session = session;
            ctrl_map_push          = 1'b1;
            tc_last_valid_o        = filled_q;
            state_d                = S_REST_BODY;
          end
        end
      end

      // Allocation goes ahead of these writes, because the free list runs through the new link
      S_REST_BODY: begin
        if (store_ready && (own_found_q || out_free)) begin
          ctrl_store_push                 = 1'b1;
          ctrl_store_req.op               = STORE_WRITE;
          ctrl_store_req.handle           = handle_q;
          ctrl_store_req.we_prev          = own_found_q;
          ctrl_store_req.we_body          = 1'b1;
          ctrl_store_req.prev             = own_rec_q.tail;
          ctrl_store_req.body.kind        = KIND_PLAIN;
          ctrl_store_req.body.display_qty = remaining_q;
          ctrl_store_req.body.session     = session;
          ctrl_store_req.body.level       = own_level_q;
          state_d                         = own_found_q ? S_REST_LINK : S_IDLE;
          ctrl_emit                       = !own_found_q;
        end
        emit_oc.kind     = OC_LEVEL;
        emit_oc.quantity = remaining_q;
        emit_oc.leaves   = remaining_q;
        emit_oc.md_valid = 1'b1;
        emit_oc.md_side  = msg.side;
        emit_oc.md_price = msg.price;
        emit_oc.md_qty   = own_display_q;
        emit_oc.last     = 1'b1;
      end

      S_REST_LINK: begin
        emit_oc.kind     = OC_LEVEL;
        emit_oc.quantity = remaining_q;
        emit_oc.leaves   = remaining_q;
        emit_oc.md_valid = 1'b1;
        emit_oc.md_side  = msg.side;
        emit_oc.md_price = msg.price;
        emit_oc.md_qty   = own_display_q;
        emit_oc.last     = 1'b1;
        if (store_ready && out_free) begin
          ctrl_emit              = 1'b1;
          ctrl_store_push        = 1'b1;
          ctrl_store_req.op      = STORE_WRITE;
          ctrl_store_req.handle  = own_rec_q.tail;
          ctrl_store_req.we_next = 1'b1;
          ctrl_store_req.next    = handle_q;
          state_d                = S_IDLE;
        end
      end

      S_CANCEL_REM: begin
        ctrl_emit        = out_free;
        emit_oc.kind     = OC_CANCELLED;
        emit_oc.reason   = reason_q;
        emit_oc.quantity = remaining_q;
        emit_oc.leaves   = '0;
        emit_oc.last     = 1'b1;
        state_d          = out_free ? S_KICK : S_CANCEL_REM;
      end

      S_UNLINK: begin
        if (unlink_done) begin
          if (unlink_unknown) begin
            reason_d = RSN_UNKNOWN_ORDER;
            state_d  = S_REJECT;
          end else begin
            state_d = unlink_session ? S_SESSION : S_KICK;
          end
        end
      end

      S_SESSION: begin
        ctrl_emit       = out_free;
        emit_oc         = '0;
        emit_oc.kind    = OC_SESSION;
        emit_oc.session = session;
        emit_oc.item    = req_q.item;
        emit_oc.last    = 1'b1;
        state_d         = out_free ? S_KICK : S_SESSION;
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
        if (lx_ready) begin
          ctrl_lx_push               = 1'b1;
          ctrl_lx_capture            = 2'(1 << OwnSlot);
          ctrl_lx_req.op             = LX_RECENTER;
          ctrl_lx_req.key.instrument = instr_t'(event_msg.instrument);
          ctrl_lx_req.old_base       = tc_cmd_old_base_i;
          ctrl_lx_req.new_base       = tc_cmd_base_i;
          state_d                    = S_CMD_RECENTER_WAIT;
        end
      end

      S_CMD_RECENTER_WAIT: begin
        if (lx_got[OwnSlot]) begin
          if (lx_rsp[OwnSlot].ok) begin
            state_d = S_CMD_COMMIT;
          end else begin
            reason_d = RSN_RECENTER_REFUSED;
            state_d  = S_REJECT;
          end
        end
      end

      S_CMD_COMMIT: begin
        ctrl_emit          = out_free;
        emit_oc            = '0;
        emit_oc.kind       = OC_STATE;
        emit_oc.instrument = instr_t'(event_msg.instrument);
        emit_oc.quantity   = qty_t'(tc_cmd_state_i);
        emit_oc.price      = tc_cmd_ref_price_i;
        emit_oc.last       = 1'b1;
        tc_cmd_commit_o    = out_free;
        state_d            = out_free ? S_KICK : S_CMD_COMMIT;
      end

      default: state_d = S_IDLE;
    endcase

    // Best opposite level: its read goes out while the entry checks run
    if (state_q inside {S_CHECK1, S_CHECK2, S_CHECK3, S_CHECK4} && tob_valid_q && !top_read_q &&
        lx_ready) begin
      ctrl_lx_push      = 1'b1;
      ctrl_lx_capture   = 2'(1 << TopSlot);
      ctrl_lx_req       = '0;
      ctrl_lx_req.op    = LX_READ;
      ctrl_lx_req.level = level_q;
      top_read_d        = 1'b1;
    end

    if (sweep_emit) begin
      emit_oc = sweep_oc;
    end else if (unlink_emit) begin
      emit_oc = unlink_oc;
    end
  end

  assign tc_cmd_code_o   = event_msg.code;
  assign tc_cmd_instr_o  = event_msg.instrument;
  assign tc_cmd_arg_o    = event_msg.arg;
  assign tc_last_instr_o = instr;
  assign tc_last_price_o = last_fill_q;

  // Output register
  always_comb begin
    out_valid_d = out_valid_q;
    out_d       = out_q;
    if (emit) begin
      out_valid_d = 1'b1;
      out_d       = emit_oc;
    end else if (out_ready_i) begin
      out_valid_d = 1'b0;
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= S_IDLE;
      out_valid_q <= 1'b0;
      filled_q    <= 1'b0;
      top_read_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      out_valid_q <= out_valid_d;
      filled_q    <= filled_d;
      top_read_q  <= top_read_d;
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
    own_rec_q      <= own_rec_d;
    own_display_q  <= own_display_d;
    out_q          <= out_d;
  end

  `AME_ASSERT_HANDSHAKE(OutHeld, out_valid_o, out_ready_i, out_o, clk_i, rst_ni)
  `AME_ASSERT(OneEmitter, $onehot0({ctrl_emit, sweep_emit, unlink_emit}), clk_i, rst_ni)
  `AME_ASSERT(OneMapPusher, $onehot0({ctrl_map_push, sweep_map_push, unlink_map_push}), clk_i,
              rst_ni)
  `AME_ASSERT(OneStorePusher, $onehot0({ctrl_store_push, sweep_store_push, unlink_store_push}),
              clk_i, rst_ni)
  `AME_ASSERT(OneLxPusher, $onehot0({ctrl_lx_push, sweep_lx_push, unlink_lx_push}), clk_i, rst_ni)
  `AME_ASSERT(EnginesApart, !(sweep_busy && unlink_busy), clk_i, rst_ni)
  `AME_ASSERT(SweepOnlyInSweep, sweep_busy |-> state_q == S_SWEEP, clk_i, rst_ni)
  `AME_ASSERT(UnlinkOnlyInUnlink, unlink_busy |-> state_q == S_UNLINK, clk_i, rst_ni)
  `AME_ASSERT(SweepStartsOnTopRead, sweep_start |-> top_read_q, clk_i, rst_ni)

endmodule
