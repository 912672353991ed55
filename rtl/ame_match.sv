// Matching engine: runs one book request at a time against the order map, order store, level
// index and trading controller, and writes the request's outcomes in order.
//
// A new limit order goes through the entry checks while its map lookup and own-level find are in
// flight, then matches the head order of the best opposite level until it no longer crosses, and
// rests the remainder. Inside a level we keep a working copy of the level record and prefetch the
// next order while the current fill is written back; the level is written or removed once, when
// we leave it. Cancels and mass cancels share one unlink sequence. Every request ends with exactly
// one MAP_KICK.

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

  localparam handle_t LastHandle = handle_t'(NumOrders - 1);

  typedef enum logic [5:0] {
    S_IDLE,
    S_START,
    S_REJECT,
    S_KICK,
    S_CHECK1,
    S_CHECK2,
    S_CHECK3,
    S_CHECK4,
    S_ACCEPT,
    S_M_TOB,
    S_M_CROSS,
    S_M_LEVEL,
    S_M_ORDER,
    S_M_EMIT,
    S_REST,
    S_REST_MAP,
    S_REST_BODY,
    S_REST_LINK,
    S_CANCEL_REM,
    S_CXL_KEY,
    S_CXL_ORDER,
    S_CXL_LEVEL,
    S_UNLINK,
    S_UNLINK_A,
    S_UNLINK_B,
    S_UNLINK_C,
    S_MASS_FIND,
    S_MASS_WAIT,
    S_MASS_DONE,
    S_SESSION,
    S_CMD_WAIT,
    S_CMD_RECENTER,
    S_CMD_RECENTER_WAIT,
    S_CMD_COMMIT
  } state_e;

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

  // Opposite level being matched, or the level of an order being cancelled
  logic tob_valid_q, tob_valid_d;
  level_id_t level_q, level_d;
  level_rec_t level_rec_q, level_rec_d;
  price_t level_price_q, level_price_d;

  // Passive order or order being cancelled
  handle_t order_q, order_d;
  store_rsp_t order_rsp_q, order_rsp_d;
  qty_t fill_q, fill_d;
  logic passive_done_q, passive_done_d;
  logic level_gone_q, level_gone_d;
  logic middle_q, middle_d;

  // Aggressor's own level
  logic own_found_q, own_found_d;
  level_id_t own_level_q, own_level_d;
  level_rec_t own_rec_q, own_rec_d;
  qty_t own_display_q, own_display_d;

  // Mass cancel
  logic mass_q, mass_d;
  session_t mass_session_q, mass_session_d;
  reason_e mass_reason_q, mass_reason_d;
  handle_t mass_bound_q, mass_bound_d;
  qty_t mass_count_q, mass_count_d;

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
  logic              entry_breach;
  logic       [33:0] band_low;
  logic       [33:0] band_high;
  lx_req_t           rest_lx_req;
  logic       [32:0] own_total;
  state_e            unlink_next;
  logic              instr_command;

  // Channels to the structure units
  logic map_push, map_capture, map_ready, map_got;
  // The map is never waited on as a whole, only for the response kept
  // verilator lint_off UNUSEDSIGNAL
  logic     map_idle;
  // verilator lint_on UNUSEDSIGNAL
  map_req_t map_push_req;
  map_rsp_t map_rsp;
  logic store_push, store_capture, store_ready, store_idle, store_got;
  store_req_t store_push_req;
  store_rsp_t store_rsp;
  logic lx_push, lx_capture, lx_ready, lx_idle, lx_got;
  lx_req_t lx_push_req;
  lx_rsp_t lx_rsp;

  ame_match_chan #(
      .req_t(map_req_t),
      .rsp_t(map_rsp_t)
  ) u_map_chan (
      .clk_i,
      .rst_ni,
      .push_i         (map_push),
      .push_req_i     (map_push_req),
      .push_capture_i (map_capture),
      .push_ready_o   (map_ready),
      .idle_o         (map_idle),
      .capture_valid_o(map_got),
      .capture_o      (map_rsp),
      .req_valid_o    (map_req_valid_o),
      .req_ready_i    (map_req_ready_i),
      .req_o          (map_req_o),
      .rsp_valid_i    (map_rsp_valid_i),
      .rsp_i          (map_rsp_i)
  );

  ame_match_chan #(
      .req_t(store_req_t),
      .rsp_t(store_rsp_t)
  ) u_store_chan (
      .clk_i,
      .rst_ni,
      .push_i         (store_push),
      .push_req_i     (store_push_req),
      .push_capture_i (store_capture),
      .push_ready_o   (store_ready),
      .idle_o         (store_idle),
      .capture_valid_o(store_got),
      .capture_o      (store_rsp),
      .req_valid_o    (store_req_valid_o),
      .req_ready_i    (store_req_ready_i),
      .req_o          (store_req_o),
      .rsp_valid_i    (store_rsp_valid_i),
      .rsp_i          (store_rsp_i)
  );

  ame_match_chan #(
      .req_t(lx_req_t),
      .rsp_t(lx_rsp_t)
  ) u_lx_chan (
      .clk_i,
      .rst_ni,
      .push_i         (lx_push),
      .push_req_i     (lx_push_req),
      .push_capture_i (lx_capture),
      .push_ready_o   (lx_ready),
      .idle_o         (lx_idle),
      .capture_valid_o(lx_got),
      .capture_o      (lx_rsp),
      .req_valid_o    (lx_req_valid_o),
      .req_ready_i    (lx_req_ready_i),
      .req_o          (lx_req_o),
      .rsp_valid_i    (lx_rsp_valid_i),
      .rsp_i          (lx_rsp_i)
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
      .breach_o     (entry_breach),
      .band_low_o   (band_low),
      .band_high_o  (band_high)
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

  // After an unlink, a mass cancel moves on unless the last handle was just done
  always_comb begin
    if (!mass_q) begin
      unlink_next = S_KICK;
    end else if (order_q == LastHandle) begin
      unlink_next = S_MASS_DONE;
    end else begin
      unlink_next = S_MASS_FIND;
    end
  end

  assign tob_instr_o = instr;
  assign tob_side_o  = is_buy ? SIDE_SELL : SIDE_BUY;

  assign out_free    = !out_valid_q || out_ready_i;
  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;
  assign in_ready_o  = init_done_i && (state_q == S_IDLE || (state_q == S_KICK && map_ready));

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

  assign own_total = {1'b0, lx_rsp.rec.total_qty} + {1'b0, remaining_q};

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
    state_d         = state_q;
    req_d           = req_q;
    irec_d          = irec_q;
    reason_d        = reason_q;
    match_d         = match_q;
    breach_d        = breach_q;
    remaining_d     = remaining_q;
    handle_valid_d  = handle_valid_q;
    handle_d        = handle_q;
    filled_d        = filled_q;
    last_fill_d     = last_fill_q;
    tob_valid_d     = tob_valid_q;
    level_d         = level_q;
    level_rec_d     = level_rec_q;
    level_price_d   = level_price_q;
    order_d         = order_q;
    order_rsp_d     = order_rsp_q;
    fill_d          = fill_q;
    passive_done_d  = passive_done_q;
    level_gone_d    = level_gone_q;
    middle_d        = middle_q;
    own_found_d     = own_found_q;
    own_level_d     = own_level_q;
    own_rec_d       = own_rec_q;
    own_display_d   = own_display_q;
    mass_d          = mass_q;
    mass_session_d  = mass_session_q;
    mass_reason_d   = mass_reason_q;
    mass_bound_d    = mass_bound_q;
    mass_count_d    = mass_count_q;

    emit            = 1'b0;
    emit_oc         = order_oc;

    map_push        = 1'b0;
    map_capture     = 1'b0;
    map_push_req    = '{op: MAP_KICK, key: order_key, handle: handle_q};
    store_push      = 1'b0;
    store_capture   = 1'b0;
    store_push_req  = '0;
    lx_push         = 1'b0;
    lx_capture      = 1'b0;
    lx_push_req     = '0;

    entry_step      = 1'b0;
    tc_read_valid_o = 1'b0;
    tc_read_instr_o = instr;
    tc_cmd_valid_o  = 1'b0;
    tc_cmd_commit_o = 1'b0;
    tc_halt_set_o   = 1'b0;
    tc_halt_clear_o = 1'b0;
    tc_last_valid_o = 1'b0;

    unique case (state_q)
      S_IDLE, S_KICK: begin
        if (state_q == S_KICK) begin
          if (map_ready) begin
            map_push        = 1'b1;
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
          mass_d = 1'b0;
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
        mass_count_d    = '0;
        mass_bound_d    = '0;

        if (!req_q.item.is_event) begin
          if (req_q.verdict != RSN_NONE) begin
            emit     = out_free;
            reason_d = req_q.verdict;
            state_d  = out_free ? S_REJECT : S_START;
          end else if (msg.msg_type == MSG_NEW_ORDER) begin
            if (out_free && map_ready && lx_idle) begin
              emit            = 1'b1;
              map_push        = 1'b1;
              map_capture     = 1'b1;
              map_push_req    = '{op: MAP_LOOKUP, key: order_key, handle: '0};
              lx_push         = 1'b1;
              lx_capture      = 1'b1;
              lx_push_req.op  = LX_FIND;
              lx_push_req.key = own_key;
              level_price_d   = level_price(tc_read_rec_i.base, tob_slot_i);
              state_d         = S_CHECK1;
            end
          end else if (msg.msg_type == MSG_CANCEL) begin
            if (out_free && map_ready) begin
              emit = 1'b1;
              map_push = 1'b1;
              map_capture = 1'b1;
              map_push_req = '{
                  op: MAP_DELETE_KEY,
                  key: '{session: session, clordid: msg.orig_or_display},
                  handle: '0
              };
              state_d = S_CXL_KEY;
            end
          end else if (msg.msg_type == MSG_MASS_CANCEL) begin
            emit           = out_free;
            mass_d         = 1'b1;
            mass_session_d = session;
            mass_reason_d  = RSN_MASS_CANCEL;
            state_d        = out_free ? S_MASS_FIND : S_START;
          end else begin
            emit     = out_free;
            reason_d = RSN_NOT_SUPPORTED;
            state_d  = out_free ? S_REJECT : S_START;
          end
        end else if (session_event) begin
          emit           = out_free;
          mass_d         = req_q.mass_cancel;
          mass_session_d = session;
          mass_reason_d  = req_q.cancel_reason;
          if (out_free) begin
            state_d = req_q.mass_cancel ? S_MASS_FIND : S_SESSION;
          end
        end else if (instr_command) begin
          emit           = out_free;
          tc_cmd_valid_o = out_free;
          state_d        = out_free ? S_CMD_WAIT : S_START;
        end else begin
          emit            = out_free;
          emit_oc.last    = 1'b1;
          tc_halt_set_o   = out_free && event_msg.code == EV_JOURNAL_STALL;
          tc_halt_clear_o = out_free && event_msg.code == CMD_RESUME_ALL;
          state_d         = out_free ? S_KICK : S_START;
        end
      end

      S_REJECT: begin
        emit           = out_free;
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
        reason_d = entry_reason;
        match_d  = entry_match;
        breach_d = entry_breach;
        state_d  = S_CHECK3;
      end

      // Own level found, lookup back; a crossing order reads its first opposite level meanwhile
      S_CHECK3: begin
        if (lx_got) begin
          own_found_d = lx_rsp.ok;
          own_level_d = lx_rsp.level;
          state_d     = S_CHECK4;
        end
      end

      S_CHECK4: begin
        if (map_got && lx_ready) begin
          if (reason_q != RSN_NONE) begin
            state_d = S_REJECT;
          end else if (map_rsp.status == MAP_OK) begin
            reason_d = RSN_DUPLICATE_ID;
            state_d  = S_REJECT;
          end else begin
            state_d = S_ACCEPT;
            if (match_q && !breach_q) begin
              lx_push           = 1'b1;
              lx_capture        = 1'b1;
              lx_push_req.op    = LX_READ;
              lx_push_req.level = level_q;
            end
          end
        end
      end

      // The handle promised here is the free-list head, which is what the rest will allocate
      S_ACCEPT: begin
        if (out_free && store_idle && map_ready && lx_ready) begin
          emit                 = 1'b1;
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
            state_d = S_M_LEVEL;
          end else if (!free_avail_i) begin
            reason_d = RSN_STORE_FULL;
            state_d  = S_CANCEL_REM;
          end else begin
            map_push             = 1'b1;
            map_capture          = 1'b1;
            map_push_req         = '{op: MAP_INSERT, key: order_key, handle: free_head_i};
            lx_push              = 1'b1;
            lx_capture           = 1'b1;
            lx_push_req          = rest_lx_req;
            lx_push_req.rec.head = free_head_i;
            lx_push_req.rec.tail = free_head_i;
            state_d              = S_REST_MAP;
          end
        end
      end

      // Next opposite level, once the last removal has updated the top of book
      S_M_TOB: begin
        if (lx_idle) begin
          tob_valid_d   = tob_valid_i;
          level_d       = tob_level_i;
          level_price_d = level_price(irec_q.base, tob_slot_i);
          state_d       = S_M_CROSS;
        end
      end

      S_M_CROSS: begin
        if (!tob_valid_q || (is_buy ? level_price_q > msg.price : level_price_q < msg.price)) begin
          state_d = S_REST;
        end else if (irec_q.dynamic_band != '0 && ($signed(
                {{2{level_price_q[31]}}, level_price_q}
            ) < $signed(
                band_low
            ) || $signed(
                {{2{level_price_q[31]}}, level_price_q}
            ) > $signed(
                band_high
            ))) begin
          reason_d = RSN_BAND_BREACH;
          state_d  = S_CANCEL_REM;
        end else if (lx_ready) begin
          lx_push           = 1'b1;
          lx_capture        = 1'b1;
          lx_push_req.op    = LX_READ;
          lx_push_req.level = level_q;
          state_d           = S_M_LEVEL;
        end
      end

      S_M_LEVEL: begin
        if (lx_got && store_ready) begin
          level_rec_d           = lx_rsp.rec;
          store_push            = 1'b1;
          store_capture         = 1'b1;
          store_push_req.op     = STORE_READ;
          store_push_req.handle = lx_rsp.rec.head;
          state_d               = S_M_ORDER;
        end
      end

      // Fill size and every quantity after it, selected by one compare
      S_M_ORDER: begin
        if (store_got && store_ready) begin
          order_d        = store_rsp.handle;
          order_rsp_d    = store_rsp;
          passive_done_d = store_rsp.body.display_qty <= remaining_q;
          level_gone_d   = passive_done_d && store_rsp.handle == level_rec_q.tail;
          if (passive_done_d) begin
            fill_d                       = store_rsp.body.display_qty;
            remaining_d                  = remaining_q - store_rsp.body.display_qty;
            order_rsp_d.body.display_qty = '0;
            level_rec_d.display_qty      = level_rec_q.display_qty - store_rsp.body.display_qty;
            level_rec_d.total_qty        = level_rec_q.total_qty - store_rsp.body.display_qty;
            level_rec_d.head             = store_rsp.next;
          end else begin
            fill_d                       = remaining_q;
            remaining_d                  = '0;
            order_rsp_d.body.display_qty = store_rsp.body.display_qty - remaining_q;
            level_rec_d.display_qty      = level_rec_q.display_qty - remaining_q;
            level_rec_d.total_qty        = level_rec_q.total_qty - remaining_q;
          end
          if (store_rsp.handle != level_rec_q.tail && store_rsp.body.display_qty < remaining_q)
              begin
            store_push            = 1'b1;
            store_capture         = 1'b1;
            store_push_req.op     = STORE_READ;
            store_push_req.handle = store_rsp.next;
          end
          state_d = S_M_EMIT;
        end
      end

      S_M_EMIT: begin
        if (out_free && map_ready && store_ready && lx_ready) begin
          emit                    = 1'b1;
          emit_oc.kind            = OC_FILL;
          emit_oc.price           = level_price_q;
          emit_oc.quantity        = fill_q;
          emit_oc.leaves          = remaining_q;
          emit_oc.last            = remaining_q == '0;
          emit_oc.passive_session = order_rsp_q.body.session;
          emit_oc.passive_handle  = order_q;
          emit_oc.passive_leaves  = order_rsp_q.body.display_qty;
          emit_oc.md_valid        = 1'b1;
          emit_oc.md_side         = tob_side_o;
          emit_oc.md_price        = level_price_q;
          emit_oc.md_qty          = level_gone_q ? '0 : level_rec_q.display_qty;
          filled_d                = 1'b1;
          last_fill_d             = level_price_q;

          if (passive_done_q) begin
            map_push               = 1'b1;
            map_push_req           = '{op: MAP_DELETE_HANDLE, key: '0, handle: order_q};
            store_push             = 1'b1;
            store_push_req.op      = STORE_FREE;
            store_push_req.handle  = order_q;
            store_push_req.session = order_rsp_q.body.session;
          end else begin
            store_push             = 1'b1;
            store_push_req.op      = STORE_WRITE;
            store_push_req.handle  = order_q;
            store_push_req.we_body = 1'b1;
            store_push_req.body    = order_rsp_q.body;
          end

          if (level_gone_q) begin
            lx_push           = 1'b1;
            lx_push_req.op    = LX_REMOVE;
            lx_push_req.key   = level_rec_q.key;
            lx_push_req.level = level_q;
          end else if (remaining_q == '0) begin
            lx_push           = 1'b1;
            lx_push_req.op    = LX_WRITE;
            lx_push_req.level = level_q;
            lx_push_req.rec   = level_rec_q;
          end

          if (remaining_q == '0) begin
            state_d = S_KICK;
          end else if (level_gone_q) begin
            state_d = S_M_TOB;
          end else begin
            state_d = S_M_ORDER;
          end
        end
      end

      // Rest the remainder: the map insert goes out with the own-level read or create
      S_REST: begin
        if (!handle_valid_q) begin
          reason_d = RSN_STORE_FULL;
          state_d  = S_CANCEL_REM;
        end else if (map_ready && lx_ready) begin
          map_push     = 1'b1;
          map_capture  = 1'b1;
          map_push_req = '{op: MAP_INSERT, key: order_key, handle: handle_q};
          lx_push      = 1'b1;
          lx_capture   = 1'b1;
          lx_push_req  = rest_lx_req;
          state_d      = S_REST_MAP;
        end
      end

      // Whichever step failed, the other one is taken back so nothing of the order stays
      S_REST_MAP: begin
        own_rec_d     = lx_rsp.rec;
        own_display_d = lx_rsp.rec.display_qty + remaining_q;
        if (!own_found_q) begin
          own_level_d   = lx_rsp.level;
          own_display_d = remaining_q;
        end
        if (map_got && lx_got && map_ready && lx_ready && store_ready) begin
          if (map_rsp.status != MAP_OK) begin
            lx_push           = !own_found_q && lx_rsp.ok;
            lx_push_req.op    = LX_REMOVE;
            lx_push_req.key   = own_key;
            lx_push_req.level = lx_rsp.level;
            reason_d          = RSN_MAP_FULL;
            state_d           = S_CANCEL_REM;
          end else if (!own_found_q && (lx_rsp.full || !lx_rsp.ok)) begin
            map_push     = 1'b1;
            map_push_req = '{op: MAP_DELETE_KEY, key: order_key, handle: '0};
            reason_d     = RSN_LEVEL_FULL;
            state_d      = S_CANCEL_REM;
          end else if (own_found_q && own_total[32]) begin
            map_push     = 1'b1;
            map_push_req = '{op: MAP_DELETE_KEY, key: order_key, handle: '0};
            reason_d     = RSN_LEVEL_TOTAL;
            state_d      = S_CANCEL_REM;
          end else begin
            if (own_found_q) begin
              lx_push                     = 1'b1;
              lx_push_req.op              = LX_WRITE;
              lx_push_req.level           = own_level_q;
              lx_push_req.rec             = lx_rsp.rec;
              lx_push_req.rec.tail        = handle_q;
              lx_push_req.rec.total_qty   = own_total[31:0];
              lx_push_req.rec.display_qty = own_display_d;
            end
            store_push             = 1'b1;
            store_push_req.op      = STORE_ALLOC;
            store_push_req.session = session;
            map_push               = 1'b1;
            tc_last_valid_o        = filled_q;
            state_d                = S_REST_BODY;
          end
        end
      end

      // Allocation goes ahead of these writes, because the free list runs through the new link
      S_REST_BODY: begin
        if (store_ready && (own_found_q || out_free)) begin
          store_push                      = 1'b1;
          store_push_req.op               = STORE_WRITE;
          store_push_req.handle           = handle_q;
          store_push_req.we_prev          = own_found_q;
          store_push_req.we_body          = 1'b1;
          store_push_req.prev             = own_rec_q.tail;
          store_push_req.body.kind        = KIND_PLAIN;
          store_push_req.body.display_qty = remaining_q;
          store_push_req.body.session     = session;
          store_push_req.body.level       = own_level_q;
          state_d                         = own_found_q ? S_REST_LINK : S_IDLE;
          emit                            = !own_found_q;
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
          emit                   = 1'b1;
          store_push             = 1'b1;
          store_push_req.op      = STORE_WRITE;
          store_push_req.handle  = own_rec_q.tail;
          store_push_req.we_next = 1'b1;
          store_push_req.next    = handle_q;
          state_d                = S_IDLE;
        end
      end

      S_CANCEL_REM: begin
        emit             = out_free;
        emit_oc.kind     = OC_CANCELLED;
        emit_oc.reason   = reason_q;
        emit_oc.quantity = remaining_q;
        emit_oc.leaves   = '0;
        emit_oc.last     = 1'b1;
        state_d          = out_free ? S_KICK : S_CANCEL_REM;
      end

      // Cancel by client order id
      S_CXL_KEY: begin
        if (map_got) begin
          if (map_rsp.status != MAP_OK) begin
            reason_d = RSN_UNKNOWN_ORDER;
            state_d  = S_REJECT;
          end else if (store_ready) begin
            order_d               = map_rsp.handle;
            store_push            = 1'b1;
            store_capture         = 1'b1;
            store_push_req.op     = STORE_READ;
            store_push_req.handle = map_rsp.handle;
            state_d               = S_CXL_ORDER;
          end
        end
      end

      S_CXL_ORDER: begin
        if (store_got && lx_ready) begin
          order_rsp_d       = store_rsp;
          lx_push           = 1'b1;
          lx_capture        = 1'b1;
          lx_push_req.op    = LX_READ;
          lx_push_req.level = store_rsp.body.level;
          level_d           = store_rsp.body.level;
          state_d           = S_CXL_LEVEL;
        end
      end

      // Mass cancel skips orders outside its filters and moves its bound past them
      S_CXL_LEVEL: begin
        if (lx_got) begin
          level_rec_d     = lx_rsp.rec;
          tc_read_valid_o = 1'b1;
          tc_read_instr_o = lx_rsp.rec.key.instrument;
          state_d         = S_UNLINK;
          if (mass_q && !req_q.item.is_event && ((msg.mc_instr_filter &&
              lx_rsp.rec.key.instrument != instr) || (msg.mc_side_filter &&
              lx_rsp.rec.key.side != msg.side))) begin
            mass_bound_d = order_q + 1'b1;
            state_d      = order_q == LastHandle ? S_MASS_DONE : S_MASS_FIND;
          end
        end
      end

      S_UNLINK: begin
        level_price_d           = level_price(tc_read_rec_i.base, level_rec_q.key.slot);
        level_gone_d            = order_q == level_rec_q.head && order_q == level_rec_q.tail;
        middle_d                = order_q != level_rec_q.head && order_q != level_rec_q.tail;
        level_rec_d.display_qty = level_rec_q.display_qty - order_rsp_q.body.display_qty;
        level_rec_d.total_qty   = level_rec_q.total_qty - order_rsp_q.body.display_qty;
        if (order_q == level_rec_q.head) begin
          level_rec_d.head = order_rsp_q.next;
        end
        if (order_q == level_rec_q.tail) begin
          level_rec_d.tail = order_rsp_q.prev;
        end
        state_d = S_UNLINK_A;
      end

      // Middle orders need both neighbour links rewritten before the handle is freed
      S_UNLINK_A: begin
        emit_oc              = '0;
        emit_oc.kind         = OC_CANCELLED;
        emit_oc.reason       = mass_q ? mass_reason_q : RSN_USER_CANCEL;
        emit_oc.last         = !mass_q;
        emit_oc.session      = order_rsp_q.body.session;
        emit_oc.instrument   = level_rec_q.key.instrument;
        emit_oc.side         = level_rec_q.key.side;
        emit_oc.clordid      = mass_q ? '0 : msg.orig_or_display;
        emit_oc.handle_valid = 1'b1;
        emit_oc.handle       = order_q;
        emit_oc.price        = level_price_q;
        emit_oc.quantity     = order_rsp_q.body.display_qty;
        emit_oc.md_valid     = 1'b1;
        emit_oc.md_side      = level_rec_q.key.side;
        emit_oc.md_price     = level_price_q;
        emit_oc.md_qty       = level_gone_q ? '0 : level_rec_q.display_qty;
        if (out_free && map_ready && store_ready && lx_ready) begin
          emit    = 1'b1;
          lx_push = 1'b1;
          if (level_gone_q) begin
            lx_push_req.op    = LX_REMOVE;
            lx_push_req.key   = level_rec_q.key;
            lx_push_req.level = level_q;
          end else begin
            lx_push_req.op    = LX_WRITE;
            lx_push_req.level = level_q;
            lx_push_req.rec   = level_rec_q;
          end
          if (mass_q) begin
            map_push     = 1'b1;
            map_push_req = '{op: MAP_DELETE_HANDLE, key: '0, handle: order_q};
            mass_count_d = mass_count_q + 1'b1;
            mass_bound_d = order_q + 1'b1;
          end
          store_push = 1'b1;
          if (middle_q) begin
            store_push_req.op      = STORE_WRITE;
            store_push_req.handle  = order_rsp_q.prev;
            store_push_req.we_next = 1'b1;
            store_push_req.next    = order_rsp_q.next;
            state_d                = S_UNLINK_B;
          end else begin
            store_push_req.op      = STORE_FREE;
            store_push_req.handle  = order_q;
            store_push_req.session = order_rsp_q.body.session;
            state_d                = unlink_next;
          end
        end
      end

      S_UNLINK_B: begin
        if (store_ready) begin
          store_push             = 1'b1;
          store_push_req.op      = STORE_WRITE;
          store_push_req.handle  = order_rsp_q.next;
          store_push_req.we_prev = 1'b1;
          store_push_req.prev    = order_rsp_q.prev;
          state_d                = S_UNLINK_C;
        end
      end

      S_UNLINK_C: begin
        if (store_ready) begin
          store_push             = 1'b1;
          store_push_req.op      = STORE_FREE;
          store_push_req.handle  = order_q;
          store_push_req.session = order_rsp_q.body.session;
          state_d                = unlink_next;
        end
      end

      // Mass cancel walks the session's orders in handle order
      S_MASS_FIND: begin
        if (store_ready) begin
          store_push             = 1'b1;
          store_capture          = 1'b1;
          store_push_req.op      = STORE_OWN_FIND;
          store_push_req.session = mass_session_q;
          store_push_req.handle  = mass_bound_q;
          state_d                = S_MASS_WAIT;
        end
      end

      S_MASS_WAIT: begin
        if (store_got) begin
          if (!store_rsp.found || store_rsp.handle < mass_bound_q) begin
            state_d = S_MASS_DONE;
          end else if (store_ready) begin
            order_d               = store_rsp.handle;
            store_push            = 1'b1;
            store_capture         = 1'b1;
            store_push_req.op     = STORE_READ;
            store_push_req.handle = store_rsp.handle;
            state_d               = S_CXL_ORDER;
          end
        end
      end

      S_MASS_DONE: begin
        emit             = out_free;
        emit_oc          = '0;
        emit_oc.kind     = OC_MASS_DONE;
        emit_oc.reason   = mass_reason_q;
        emit_oc.session  = mass_session_q;
        emit_oc.quantity = mass_count_q;
        emit_oc.last     = !req_q.item.is_event;
        if (!req_q.item.is_event) begin
          emit_oc.clordid    = msg.clordid;
          emit_oc.instrument = instr;
          emit_oc.side       = msg.side;
        end
        if (out_free) begin
          state_d = req_q.item.is_event ? S_SESSION : S_KICK;
        end
      end

      S_SESSION: begin
        emit            = out_free;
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
          lx_push                    = 1'b1;
          lx_capture                 = 1'b1;
          lx_push_req.op             = LX_RECENTER;
          lx_push_req.key.instrument = instr_t'(event_msg.instrument);
          lx_push_req.old_base       = tc_cmd_old_base_i;
          lx_push_req.new_base       = tc_cmd_base_i;
          state_d                    = S_CMD_RECENTER_WAIT;
        end
      end

      S_CMD_RECENTER_WAIT: begin
        if (lx_got) begin
          if (lx_rsp.ok) begin
            state_d = S_CMD_COMMIT;
          end else begin
            reason_d = RSN_RECENTER_REFUSED;
            state_d  = S_REJECT;
          end
        end
      end

      S_CMD_COMMIT: begin
        emit               = out_free;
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
      mass_q      <= 1'b0;
    end else begin
      state_q     <= state_d;
      out_valid_q <= out_valid_d;
      filled_q    <= filled_d;
      mass_q      <= mass_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q          <= req_d;
    irec_q         <= irec_d;
    reason_q       <= reason_d;
    match_q        <= match_d;
    breach_q       <= breach_d;
    remaining_q    <= remaining_d;
    handle_valid_q <= handle_valid_d;
    handle_q       <= handle_d;
    last_fill_q    <= last_fill_d;
    tob_valid_q    <= tob_valid_d;
    level_q        <= level_d;
    level_rec_q    <= level_rec_d;
    level_price_q  <= level_price_d;
    order_q        <= order_d;
    order_rsp_q    <= order_rsp_d;
    fill_q         <= fill_d;
    passive_done_q <= passive_done_d;
    level_gone_q   <= level_gone_d;
    middle_q       <= middle_d;
    own_found_q    <= own_found_d;
    own_level_q    <= own_level_d;
    own_rec_q      <= own_rec_d;
    own_display_q  <= own_display_d;
    mass_session_q <= mass_session_d;
    mass_reason_q  <= mass_reason_d;
    mass_bound_q   <= mass_bound_d;
    mass_count_q   <= mass_count_d;
    out_q          <= out_d;
  end

  `AME_ASSERT_HANDSHAKE(OutHeld, out_valid_o, out_ready_i, out_o, clk_i, rst_ni)
  `AME_ASSERT(
      OwnFindHonoursBound,
      (state_q == S_MASS_WAIT && store_got && store_rsp.found) |-> store_rsp.handle >= mass_bound_q,
      clk_i, rst_ni)

endmodule
