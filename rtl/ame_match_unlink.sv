// Cancel, mass cancel, instrument kill and the book side of a cancel-replace: takes resting orders
// out of their levels and reports each one.
//
// A cancel starts from the handle its map delete returns: we read the order and its level, unlink
// the order, write the level back or remove it, and free the handle. A middle order needs both
// neighbour links rewritten before the handle is freed. A replace starts from a map lookup and
// holds once the order and its level are read, so that the request control can check it. It then
// either shrinks the order in place or unlinks it and keeps the handles, and reports the replace.
// An iceberg that shrinks in place shows the smaller of its displayed and new quantity and hides
// the rest, so its extension is written after its main record. Mass cancels and kills go to the
// bulk engine, which shares our channels and output.

`include "ame_assert.svh"

module ame_match_unlink
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        cancel_i,
    input  logic        replace_i,
    input  logic        replace_go_i,
    input  logic        replace_keep_i,
    input  logic        replace_drop_i,
    input  logic        replace_more_i,
    input  price_t      replace_price_i,
    output logic        hold_o,
    output logic        missing_o,
    output handle_t     order_o,
    output qty_t        open_qty_o,
    output logic        iceberg_o,
    output qty_t        display_o,
    output handle_t     extension_o,
    output level_key_t  order_key_o,
    input  logic        full_i,
    input  handle_t     full_handle_i,
    input  logic        kill_i,
    input  logic        kill_level_valid_i,
    output logic        kill_level_ready_o,
    input  walk_level_t kill_level_i,
    input  logic        kill_end_i,
    input  logic        mass_i,
    input  session_t    mass_session_i,
    input  reason_e     mass_reason_i,
    input  logic        is_event_i,
    // Only a few fields of the message are read
    // verilator lint_off UNUSEDSIGNAL
    input  order_msg_t  msg_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        busy_o,
    output logic        done_o,
    output logic        done_unknown_o,
    output logic        done_session_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,

    output logic   tc_read_valid_o,
    output instr_t tc_read_instr_o,
    input  price_t tc_base_i,

    input  logic     map_ready_i,
    input  logic     map_got_i,
    input  map_rsp_t map_rsp_i,
    output logic     map_push_o,
    output map_req_t map_req_o,

    input  logic       store_ready_i,
    input  logic       store_push_i,
    input  logic       store_rsp_valid_i,
    input  store_rsp_t store_rsp_raw_i,
    input  logic       store_got_i,
    input  store_rsp_t store_rsp_i,
    output logic       store_push_o,
    output logic       store_capture_o,
    output store_req_t store_req_o,

    input  logic    lx_ready_i,
    input  logic    lx_push_i,
    input  logic    lx_rsp_valid_i,
    input  lx_rsp_t lx_rsp_raw_i,
    input  logic    lx_got_i,
    input  level_rec_t lx_rec_i,
    output logic    lx_push_o,
    output logic    lx_capture_o,
    output lx_req_t lx_req_o
);

  typedef enum logic [4:0] {
    UL_IDLE,
    UL_KEY,
    UL_ORDER,
    UL_LEVEL,
    UL_UNLINK,
    UL_UNLINK_A,
    UL_UNLINK_B,
    UL_UNLINK_C,
    UL_HOLD,
    UL_REDUCE,
    UL_REDUCE_EMIT,
    UL_EXT,
    UL_REDUCE_EXT,
    UL_FREE,
    UL_FULL
  } unlink_state_e;

  unlink_state_e state_q, state_d;
  logic replace_q, replace_d;
  logic full_q, full_d;
  logic missing_q, missing_d;
  logic more_q, more_d;
  qty_t reduce_q, reduce_d;
  qty_t cut_q, cut_d;
  qty_t shown_q, shown_d;
  logic [32:0] shown_less;
  handle_t order_q, order_d;
  store_rsp_t order_rsp_q, order_rsp_d;
  level_id_t level_q, level_d;
  level_rec_t level_rec_q, level_rec_d;
  price_t level_price_q, level_price_d;
  logic level_gone_q, level_gone_d;
  logic middle_q, middle_d;

  // An iceberg's extension follows its main record, so the order's run of records ends there.
  // Without icebergs the run is the order alone and these next values go nowhere.
  logic iceberg_q, iceberg_d;
  // verilator lint_off UNUSEDSIGNAL
  qty_t display_q, display_d;
  qty_t hidden_q, hidden_d;
  handle_t last_q, last_d;
  // verilator lint_on UNUSEDSIGNAL
  handle_t after_q, after_d;
  qty_t open_q, open_d;
  // The extension's display bits matter only to the sweep
  // verilator lint_off UNUSEDSIGNAL
  iceberg_ext_t ext_body;
  // verilator lint_on UNUSEDSIGNAL

  assign ext_body = iceberg_ext_t'(store_rsp_i.body);

  outcome_t   replaced_oc;

  // Handles of the order taken out
  logic       free_start;
  logic       free_last;
  logic       free_push;
  store_req_t free_req;

  // Single cancel and replace, and the bulk engine
  logic       single_busy;
  logic       single_done;
  logic       single_emit;
  outcome_t   single_oc;
  logic       single_tc_read_valid;
  logic       single_store_push;
  store_req_t single_store_req;
  logic       single_lx_push;
  lx_req_t    single_lx_req;
  logic       bulk_busy;
  logic       bulk_done;
  logic       bulk_emit;
  outcome_t   bulk_oc;
  logic       bulk_tc_read_valid;
  instr_t     bulk_tc_read_instr;
  logic       bulk_store_push;
  store_req_t bulk_store_req;
  logic       bulk_lx_push;
  lx_req_t    bulk_lx_req;

  // Replaced report, with the update of the level the order leaves or shrinks
  always_comb begin
    replaced_oc              = '0;
    replaced_oc.kind         = OC_REPLACED;
    replaced_oc.session      = order_rsp_q.body.session;
    replaced_oc.instrument   = level_rec_q.key.instrument;
    replaced_oc.side         = level_rec_q.key.side;
    replaced_oc.clordid      = msg_i.clordid;
    replaced_oc.handle_valid = 1'b1;
    replaced_oc.handle       = order_q;
    replaced_oc.price        = msg_i.price;
    replaced_oc.quantity     = msg_i.quantity;
    replaced_oc.leaves       = msg_i.quantity;
    replaced_oc.md_valid     = 1'b1;
    replaced_oc.md_side      = level_rec_q.key.side;
    replaced_oc.md_price     = level_price_q;
  end

  // Price of a slot in a window, without a carry chain behind the subtract
  function automatic price_t level_price(price_t base, slot_t slot);
    logic [31-SlotW:0] upper;
    upper = base[31:SlotW];
    if (slot < base[SlotW-1:0]) begin
      upper = upper + 1'b1;
    end
    return price_t'({upper, slot});
  endfunction

  assign single_busy = state_q != UL_IDLE;
  assign hold_o      = state_q == UL_HOLD;
  assign missing_o   = missing_q;
  assign order_o     = order_q;
  assign open_qty_o  = open_q;
  assign iceberg_o   = iceberg_q;
  assign display_o   = display_q;
  assign extension_o = last_q;
  assign order_key_o = level_rec_q.key;

  // Displayed quantity against the new quantity, whose borrow says which one is shown
  assign shown_less  = {1'b0, order_rsp_q.body.display_qty} - {1'b0, msg_i.quantity};

  always_comb begin
    state_d              = state_q;
    replace_d            = replace_q;
    full_d               = full_q;
    missing_d            = missing_q;
    more_d               = more_q;
    reduce_d             = reduce_q;
    cut_d                = cut_q;
    shown_d              = shown_q;
    hidden_d             = hidden_q;
    order_d              = order_q;
    order_rsp_d          = order_rsp_q;
    level_d              = level_q;
    level_rec_d          = level_rec_q;
    level_price_d        = level_price_q;
    level_gone_d         = level_gone_q;
    middle_d             = middle_q;
    iceberg_d            = iceberg_q;
    display_d            = display_q;
    last_d               = last_q;
    after_d              = after_q;
    open_d               = open_q;

    single_done          = 1'b0;
    done_unknown_o       = 1'b0;
    single_emit          = 1'b0;
    single_oc            = '0;
    single_tc_read_valid = 1'b0;
    single_store_push    = 1'b0;
    store_capture_o      = 1'b0;
    single_store_req     = '0;
    single_lx_push       = 1'b0;
    lx_capture_o         = 1'b0;
    single_lx_req        = '0;
    free_start           = 1'b0;

    unique case (state_q)
      UL_IDLE: begin
        replace_d = replace_i;
        full_d    = full_i;
        missing_d = 1'b0;
        if (full_i) begin
          order_d = full_handle_i;
          state_d = UL_FULL;
        end else if (cancel_i || replace_i) begin
          state_d = UL_KEY;
        end
      end

      // Cancel by client order id, whose map delete is already on its way
      UL_KEY: begin
        if (map_got_i) begin
          if (map_rsp_i.status != MAP_OK && replace_q) begin
            missing_d = 1'b1;
            state_d   = UL_HOLD;
          end else if (map_rsp_i.status != MAP_OK) begin
            single_done    = 1'b1;
            done_unknown_o = 1'b1;
            state_d        = UL_IDLE;
          end else if (store_ready_i) begin
            order_d                 = map_rsp_i.handle;
            single_store_push       = 1'b1;
            store_capture_o         = 1'b1;
            single_store_req.op     = STORE_READ;
            single_store_req.handle = map_rsp_i.handle;
            state_d                 = UL_ORDER;
          end
        end
      end

      UL_ORDER: begin
        iceberg_d = 1'b0;
        last_d    = order_q;
        after_d   = store_rsp_i.next;
        open_d    = store_rsp_i.body.display_qty;
        if (store_got_i && store_rsp_i.body.kind == KIND_ICEBERG_MAIN) begin
          if (store_ready_i) begin
            order_rsp_d             = store_rsp_i;
            single_store_push       = 1'b1;
            store_capture_o         = 1'b1;
            single_store_req.op     = STORE_READ;
            single_store_req.handle = store_rsp_i.next;
            state_d                 = UL_EXT;
          end
        end else if (store_got_i && lx_ready_i) begin
          order_rsp_d         = store_rsp_i;
          single_lx_push      = 1'b1;
          lx_capture_o        = 1'b1;
          single_lx_req.op    = LX_READ;
          single_lx_req.level = store_rsp_i.body.level;
          level_d             = store_rsp_i.body.level;
          state_d             = UL_LEVEL;
        end
      end

      UL_EXT: begin
        iceberg_d = 1'b1;
        last_d    = order_rsp_q.next;
        after_d   = store_rsp_i.next;
        open_d    = order_rsp_q.body.display_qty + ext_body.hidden_qty;
        display_d = {store_rsp_i.prev[ExtDisplayHighW-1:0], ext_body.display_low};
        if (store_got_i && lx_ready_i) begin
          single_lx_push      = 1'b1;
          lx_capture_o        = 1'b1;
          single_lx_req.op    = LX_READ;
          single_lx_req.level = order_rsp_q.body.level;
          level_d             = order_rsp_q.body.level;
          state_d             = UL_LEVEL;
        end
      end

      UL_LEVEL: begin
        if (lx_got_i) begin
          level_rec_d          = lx_rec_i;
          single_tc_read_valid = 1'b1;
          state_d              = replace_q ? UL_HOLD : UL_UNLINK;
        end
      end

      // The control checks the replace against the order while we wait here
      UL_HOLD: begin
        reduce_d = open_q - msg_i.quantity;
        cut_d    = shown_less[32] ? '0 : shown_less[31:0];
        shown_d  = shown_less[32] ? order_rsp_q.body.display_qty : msg_i.quantity;
        hidden_d = shown_less[32] ? msg_i.quantity - order_rsp_q.body.display_qty : '0;
        if (replace_drop_i) begin
          single_done = 1'b1;
          state_d = UL_IDLE;
        end else if (replace_go_i) begin
          more_d  = replace_more_i;
          state_d = replace_keep_i ? UL_REDUCE : UL_UNLINK;
        end
      end

      UL_REDUCE: begin
        level_rec_d.display_qty = level_rec_q.display_qty - cut_q;
        level_rec_d.total_qty   = level_rec_q.total_qty - reduce_q;
        level_price_d           = replace_price_i;
        state_d                 = UL_REDUCE_EMIT;
      end

      // The report has no level message when the displayed quantity stays or a cancel follows
      UL_REDUCE_EMIT: begin
        single_oc        = replaced_oc;
        single_oc.last   = !more_q;
        single_oc.md_qty = level_rec_q.display_qty;
        if (cut_q == '0 || more_q) begin
          single_oc.md_valid = 1'b0;
          single_oc.md_side  = SIDE_BUY;
          single_oc.md_price = '0;
          single_oc.md_qty   = '0;
        end
        if (out_free_i && store_ready_i && lx_ready_i) begin
          single_emit                       = 1'b1;
          single_store_push                 = 1'b1;
          single_store_req.op               = STORE_WRITE;
          single_store_req.handle           = order_q;
          single_store_req.we_body          = 1'b1;
          single_store_req.body             = order_rsp_q.body;
          single_store_req.body.display_qty = shown_q;
          single_lx_push                    = 1'b1;
          single_lx_req.op                  = LX_WRITE;
          single_lx_req.level               = level_q;
          single_lx_req.rec                 = level_rec_q;
          single_done                       = !iceberg_q;
          state_d                           = iceberg_q ? UL_REDUCE_EXT : UL_IDLE;
        end
      end

      // The display quantity stays as it is, split over the body and the previous link
      UL_REDUCE_EXT: begin
        if (store_ready_i) begin
          single_store_push = 1'b1;
          single_store_req.op = STORE_WRITE;
          single_store_req.handle = last_q;
          single_store_req.we_body = 1'b1;
          single_store_req.body = order_body_t'(iceberg_ext_t
'{display_low: display_q[ExtDisplayLowW-1:0], hidden_qty: hidden_q}
          );
          single_done = 1'b1;
          state_d = UL_IDLE;
        end
      end

      UL_UNLINK: begin
        level_price_d = replace_q ? replace_price_i : level_price(tc_base_i, level_rec_q.key.slot);
        level_gone_d = order_q == level_rec_q.head && last_q == level_rec_q.tail;
        middle_d = order_q != level_rec_q.head && last_q != level_rec_q.tail;
        level_rec_d.display_qty = level_rec_q.display_qty - order_rsp_q.body.display_qty;
        level_rec_d.total_qty = level_rec_q.total_qty - open_q;
        if (order_q == level_rec_q.head) begin
          level_rec_d.head = after_q;
        end
        if (last_q == level_rec_q.tail) begin
          level_rec_d.tail = order_rsp_q.prev;
        end
        state_d = UL_UNLINK_A;
      end

      UL_UNLINK_A: begin
        single_oc.kind         = OC_CANCELLED;
        single_oc.reason       = full_q ? RSN_MAP_FULL : RSN_USER_CANCEL;
        single_oc.last         = 1'b1;
        single_oc.session      = order_rsp_q.body.session;
        single_oc.instrument   = level_rec_q.key.instrument;
        single_oc.side         = level_rec_q.key.side;
        single_oc.clordid      = full_q ? msg_i.clordid : msg_i.orig_or_display;
        single_oc.handle_valid = 1'b1;
        single_oc.handle       = order_q;
        single_oc.price        = level_price_q;
        single_oc.quantity     = open_q;
        single_oc.md_valid     = 1'b1;
        single_oc.md_side      = level_rec_q.key.side;
        single_oc.md_price     = level_price_q;
        single_oc.md_qty       = level_gone_q ? '0 : level_rec_q.display_qty;
        if (replace_q) begin
          single_oc        = replaced_oc;
          single_oc.md_qty = level_gone_q ? '0 : level_rec_q.display_qty;
        end
        if (out_free_i && store_ready_i && lx_ready_i) begin
          single_emit    = 1'b1;
          single_lx_push = 1'b1;
          if (level_gone_q) begin
            single_lx_req.op    = LX_REMOVE;
            single_lx_req.key   = level_rec_q.key;
            single_lx_req.level = level_q;
          end else begin
            single_lx_req.op    = LX_WRITE;
            single_lx_req.level = level_q;
            single_lx_req.rec   = level_rec_q;
          end
          if (middle_q) begin
            single_store_push        = 1'b1;
            single_store_req.op      = STORE_WRITE;
            single_store_req.handle  = order_rsp_q.prev;
            single_store_req.we_next = 1'b1;
            single_store_req.next    = after_q;
            state_d                  = UL_UNLINK_B;
          end else begin
            free_start  = 1'b1;
            state_d     = free_last ? UL_IDLE : UL_FREE;
            single_done = free_last;
          end
        end
      end

      UL_UNLINK_B: begin
        if (store_ready_i) begin
          single_store_push        = 1'b1;
          single_store_req.op      = STORE_WRITE;
          single_store_req.handle  = after_q;
          single_store_req.we_prev = 1'b1;
          single_store_req.prev    = order_rsp_q.prev;
          state_d                  = UL_UNLINK_C;
        end
      end

      UL_UNLINK_C: begin
        if (store_ready_i) begin
          free_start  = 1'b1;
          state_d     = free_last ? UL_IDLE : UL_FREE;
          single_done = free_last;
        end
      end

      // An iceberg frees its extension right after its main record
      UL_FREE: begin
        if (free_last) begin
          state_d     = UL_IDLE;
          single_done = 1'b1;
        end
      end

      // A replaced order that found no room in the map is cancelled by its handle
      UL_FULL: begin
        if (store_ready_i) begin
          single_store_push       = 1'b1;
          store_capture_o         = 1'b1;
          single_store_req.op     = STORE_READ;
          single_store_req.handle = order_q;
          state_d                 = UL_ORDER;
        end
      end

      default: state_d = UL_IDLE;
    endcase
  end

  // A replaced order keeps its handles, so its free takes the same steps and sends nothing
  /* verilator lint_off PINCONNECTEMPTY */
  ame_match_free #(
      .FeatIceberg(FeatIceberg)
  ) u_free (
      .clk_i,
      .rst_ni,
      .start_i     (free_start),
      .go_i        (free_start || (state_q == UL_FREE && store_ready_i)),
      .keep_i      (replace_q),
      .map_i       (1'b0),
      .handle_i    (order_q),
      .session_i   (order_rsp_q.body.session),
      .iceberg_i   (iceberg_q),
      .extension_i (last_q),
      .busy_o      (),
      .last_o      (free_last),
      .store_push_o(free_push),
      .store_req_o (free_req),
      .map_push_o  (),
      .map_req_o   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= UL_IDLE;
      replace_q <= 1'b0;
      full_q    <= 1'b0;
      missing_q <= 1'b0;
    end else begin
      missing_q <= missing_d;
      state_q   <= state_d;
      replace_q <= replace_d;
      full_q    <= full_d;
    end
  end

  always_ff @(posedge clk_i) begin
    reduce_q      <= reduce_d;
    more_q        <= more_d;
    cut_q         <= cut_d;
    shown_q       <= shown_d;
    order_q       <= order_d;
    order_rsp_q   <= order_rsp_d;
    level_q       <= level_d;
    level_rec_q   <= level_rec_d;
    level_price_q <= level_price_d;
    level_gone_q  <= level_gone_d;
    middle_q      <= middle_d;
    after_q       <= after_d;
    open_q        <= open_d;
  end

  // Iceberg extension
  if (FeatIceberg) begin : g_iceberg
    always_ff @(posedge clk_i) begin
      iceberg_q <= iceberg_d;
      display_q <= display_d;
      hidden_q  <= hidden_d;
      last_q    <= last_d;
    end
  end else begin : g_no_iceberg
    assign iceberg_q = 1'b0;
    assign display_q = '0;
    assign hidden_q  = '0;
    assign last_q    = order_q;

    `AME_ASSERT(NoIceberg_A, !iceberg_d, clk_i, rst_ni)
    `AME_ASSERT(NoExtension_A, !(state_q inside {UL_EXT, UL_REDUCE_EXT, UL_FREE}), clk_i,
                rst_ni)
  end

  // Bulk cancels
  ame_match_bulk #(
      .FeatIceberg(FeatIceberg)
  ) u_bulk (
      .clk_i,
      .rst_ni,
      .mass_i,
      .mass_session_i,
      .mass_reason_i,
      .is_event_i,
      .msg_i,
      .kill_i,
      .kill_level_valid_i,
      .kill_level_ready_o,
      .kill_level_i,
      .kill_end_i,
      .busy_o         (bulk_busy),
      .done_o         (bulk_done),
      .done_session_o,
      .out_free_i,
      .emit_o         (bulk_emit),
      .emit_oc_o      (bulk_oc),
      .tc_read_valid_o(bulk_tc_read_valid),
      .tc_read_instr_o(bulk_tc_read_instr),
      .tc_base_i,
      .map_ready_i,
      .map_push_o,
      .map_req_o,
      .store_ready_i,
      .store_push_i,
      .store_rsp_valid_i,
      .store_rsp_i    (store_rsp_raw_i),
      .store_push_o   (bulk_store_push),
      .store_req_o    (bulk_store_req),
      .lx_ready_i,
      .lx_push_i,
      .lx_rsp_valid_i,
      .lx_rsp_i       (lx_rsp_raw_i),
      .lx_push_o      (bulk_lx_push),
      .lx_req_o       (bulk_lx_req)
  );

  // One engine runs at a time
  assign busy_o          = single_busy || bulk_busy;
  assign done_o          = single_done || bulk_done;
  assign emit_o          = single_emit || bulk_emit;
  assign emit_oc_o       = bulk_emit ? bulk_oc : single_oc;
  assign tc_read_valid_o = single_tc_read_valid || bulk_tc_read_valid;
  assign tc_read_instr_o = bulk_tc_read_valid ? bulk_tc_read_instr : lx_rec_i.key.instrument;
  assign store_push_o    = single_store_push || free_push || bulk_store_push;
  assign store_req_o     = bulk_store_push ? bulk_store_req : free_push ? free_req : single_store_req;
  assign lx_push_o       = single_lx_push || bulk_lx_push;
  assign lx_req_o        = bulk_lx_push ? bulk_lx_req : single_lx_req;

  `AME_ASSERT(StartWhenIdle, cancel_i |-> !busy_o, clk_i, rst_ni)
  `AME_ASSERT(StartWhenIdle_Replace, replace_i |-> !busy_o, clk_i, rst_ni)
  `AME_ASSERT(StartWhenIdle_Bulk, (mass_i || kill_i || full_i) |-> !busy_o, clk_i, rst_ni)
  `AME_ASSERT(OneStart, $onehot0({cancel_i, replace_i, mass_i, kill_i, full_i}), clk_i, rst_ni)
  `AME_ASSERT(EnginesApart, !(single_busy && bulk_busy), clk_i, rst_ni)
  `AME_ASSERT(VerdictInHold, (replace_go_i || replace_drop_i) |-> state_q == UL_HOLD, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Unlink positions
  logic unlink_head;
  logic unlink_tail;

  assign unlink_head = state_q == UL_UNLINK && order_q == level_rec_q.head;
  assign unlink_tail = state_q == UL_UNLINK && order_q == level_rec_q.tail;

  `AME_COVER(UnlinkHead_C, unlink_head && !unlink_tail, clk_i, rst_ni)
  `AME_COVER(UnlinkMiddle_C, state_q == UL_UNLINK && !unlink_head && !unlink_tail, clk_i, rst_ni)
  `AME_COVER(UnlinkTail_C, unlink_tail && !unlink_head, clk_i, rst_ni)
`endif

endmodule
