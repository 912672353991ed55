// Cancel and the book side of a cancel-replace for one order: takes a resting order out of its
// level and reports it.
//
// A cancel starts from the handle its map delete returns: we read the order and its level, unlink
// the order, write the level back or remove it, and free the handle. A middle order needs both
// neighbour links rewritten before the handle is freed. A replace starts from a map lookup and
// holds once the order and its level are read, so that the request control can check it. It then
// either shrinks the order in place or unlinks it and keeps the handles, and reports the replace.
// An iceberg is unlinked by its main record alone, because its extension sits in no level list,
// and we read the extension for the hidden quantity and the level id. An iceberg that shrinks in
// place shows the smaller of its displayed and new quantity and hides the rest, so its extension
// is written after its main record.

`include "ame_assert.svh"

module ame_match_unlink_single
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
    // Only a few fields of the message are read
    // verilator lint_off UNUSEDSIGNAL
    input  order_msg_t  msg_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        busy_o,
    output logic        done_o,
    output logic        done_unknown_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,

    output logic   tc_read_valid_o,
    input  price_t tc_base_i,

    input  logic     map_got_i,
    input  map_rsp_t map_rsp_i,

    input  logic       store_ready_i,
    input  logic       store_got_i,
    input  store_rsp_t store_rsp_i,
    output logic       store_push_o,
    output logic       store_capture_o,
    output store_req_t store_req_o,

    input  logic    lx_ready_i,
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

  // Without icebergs these next values go nowhere
  logic iceberg_q, iceberg_d;
  // verilator lint_off UNUSEDSIGNAL
  qty_t display_q, display_d;
  qty_t hidden_q, hidden_d;
  handle_t extension_q, extension_d;
  // verilator lint_on UNUSEDSIGNAL
  handle_t after_q, after_d;
  qty_t open_q, open_d;
  // The extension's display bits matter only to the sweep
  // verilator lint_off UNUSEDSIGNAL
  iceberg_ext_t ext_body;
  // verilator lint_on UNUSEDSIGNAL

  assign ext_body = iceberg_ext_t'(store_rsp_i.body);

  outcome_t   replaced_oc;

  // Reads and writes of the order, and the handles of the order taken out
  logic       access_push;
  store_req_t access_req;
  logic       free_start;
  logic       free_last;
  logic       free_push;
  store_req_t free_req;


  // Replaced report, with the update of the level the order leaves or shrinks
  always_comb begin
    replaced_oc              = '0;
    replaced_oc.kind         = OC_REPLACED;
    replaced_oc.session      = order_rsp_q.body.session;
    replaced_oc.instrument   = msg_instr_t'(level_rec_q.key.instrument);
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

  assign busy_o      = state_q != UL_IDLE;
  assign hold_o      = state_q == UL_HOLD;
  assign missing_o   = missing_q;
  assign order_o     = order_q;
  assign open_qty_o  = open_q;
  assign iceberg_o   = iceberg_q;
  assign display_o   = display_q;
  assign extension_o = extension_q;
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
    extension_d          = extension_q;
    after_d              = after_q;
    open_d               = open_q;

    done_o               = 1'b0;
    done_unknown_o       = 1'b0;
    emit_o               = 1'b0;
    emit_oc_o            = '0;
    tc_read_valid_o      = 1'b0;
    access_push          = 1'b0;
    store_capture_o      = 1'b0;
    access_req           = '0;
    lx_push_o            = 1'b0;
    lx_capture_o         = 1'b0;
    lx_req_o             = '0;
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
        access_req.op     = STORE_READ;
        access_req.handle = map_rsp_i.handle;
        if (map_got_i) begin
          if (map_rsp_i.status != MAP_OK && replace_q) begin
            missing_d = 1'b1;
            state_d   = UL_HOLD;
          end else if (map_rsp_i.status != MAP_OK) begin
            done_o    = 1'b1;
            done_unknown_o = 1'b1;
            state_d        = UL_IDLE;
          end else if (store_ready_i) begin
            order_d         = map_rsp_i.handle;
            access_push     = 1'b1;
            store_capture_o = 1'b1;
            state_d         = UL_ORDER;
          end
        end
      end

      UL_ORDER: begin
        iceberg_d   = 1'b0;
        extension_d = body_extension(store_rsp_i.body);
        after_d     = store_rsp_i.next;
        open_d      = store_rsp_i.body.display_qty;
        access_req.op     = STORE_READ;
        access_req.handle = body_extension(store_rsp_i.body);
        lx_req_o.op       = LX_READ;
        lx_req_o.level    = store_rsp_i.body.level;
        if (store_got_i && store_rsp_i.body.kind == KIND_ICEBERG_MAIN) begin
          if (store_ready_i) begin
            order_rsp_d     = store_rsp_i;
            access_push     = 1'b1;
            store_capture_o = 1'b1;
            state_d         = UL_EXT;
          end
        end else if (store_got_i && lx_ready_i) begin
          order_rsp_d  = store_rsp_i;
          lx_push_o    = 1'b1;
          lx_capture_o = 1'b1;
          level_d      = store_rsp_i.body.level;
          state_d      = UL_LEVEL;
        end
      end

      // The extension's next link holds the iceberg's level id
      UL_EXT: begin
        iceberg_d = 1'b1;
        open_d    = order_rsp_q.body.display_qty + ext_body.hidden_qty;
        display_d = {store_rsp_i.prev[ExtDisplayHighW-1:0], ext_body.display_low};
        lx_req_o.op    = LX_READ;
        lx_req_o.level = extension_level(store_rsp_i.next);
        if (store_got_i && lx_ready_i) begin
          lx_push_o    = 1'b1;
          lx_capture_o = 1'b1;
          level_d      = extension_level(store_rsp_i.next);
          state_d      = UL_LEVEL;
        end
      end

      UL_LEVEL: begin
        if (lx_got_i) begin
          level_rec_d          = lx_rec_i;
          tc_read_valid_o = 1'b1;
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
          done_o = 1'b1;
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
        emit_oc_o        = replaced_oc;
        emit_oc_o.last   = !more_q;
        emit_oc_o.md_qty = level_rec_q.display_qty;
        if (cut_q == '0 || more_q) begin
          emit_oc_o.md_valid = 1'b0;
          emit_oc_o.md_side  = SIDE_BUY;
          emit_oc_o.md_price = '0;
          emit_oc_o.md_qty   = '0;
        end
        access_req.op               = STORE_WRITE;
        access_req.handle           = order_q;
        access_req.we_body          = 1'b1;
        access_req.body             = order_rsp_q.body;
        access_req.body.display_qty = shown_q;
        lx_req_o.op                 = LX_WRITE;
        lx_req_o.level              = level_q;
        lx_req_o.rec                = level_rec_q;
        if (out_free_i && store_ready_i && lx_ready_i) begin
          emit_o      = 1'b1;
          access_push = 1'b1;
          lx_push_o   = 1'b1;
          done_o      = !iceberg_q;
          state_d     = iceberg_q ? UL_REDUCE_EXT : UL_IDLE;
        end
      end

      // The display quantity stays as it is, split over the body and the previous link
      UL_REDUCE_EXT: begin
        access_req.op      = STORE_WRITE;
        access_req.handle  = extension_q;
        access_req.we_body = 1'b1;
        access_req.body    = order_body_t'(iceberg_ext_t'{
            display_low: display_q[ExtDisplayLowW-1:0],
            hidden_qty: hidden_q
        });
        if (store_ready_i) begin
          access_push = 1'b1;
          done_o      = 1'b1;
          state_d     = UL_IDLE;
        end
      end

      UL_UNLINK: begin
        level_price_d = replace_q ? replace_price_i : level_price(tc_base_i, level_rec_q.key.slot);
        level_gone_d = order_q == level_rec_q.head && order_q == level_rec_q.tail;
        middle_d = order_q != level_rec_q.head && order_q != level_rec_q.tail;
        level_rec_d.display_qty = level_rec_q.display_qty - order_rsp_q.body.display_qty;
        level_rec_d.total_qty = level_rec_q.total_qty - open_q;
        if (order_q == level_rec_q.head) begin
          level_rec_d.head = after_q;
        end
        if (order_q == level_rec_q.tail) begin
          level_rec_d.tail = order_rsp_q.prev;
        end
        state_d = UL_UNLINK_A;
      end

      UL_UNLINK_A: begin
        emit_oc_o.kind         = OC_CANCELLED;
        emit_oc_o.reason       = full_q ? RSN_MAP_FULL : RSN_USER_CANCEL;
        emit_oc_o.last         = 1'b1;
        emit_oc_o.session      = order_rsp_q.body.session;
        emit_oc_o.instrument   = msg_instr_t'(level_rec_q.key.instrument);
        emit_oc_o.side         = level_rec_q.key.side;
        emit_oc_o.clordid      = full_q ? msg_i.clordid : msg_i.orig_or_display;
        emit_oc_o.handle_valid = 1'b1;
        emit_oc_o.handle       = order_q;
        emit_oc_o.price        = level_price_q;
        emit_oc_o.quantity     = open_q;
        emit_oc_o.md_valid     = 1'b1;
        emit_oc_o.md_side      = level_rec_q.key.side;
        emit_oc_o.md_price     = level_price_q;
        emit_oc_o.md_qty       = level_gone_q ? '0 : level_rec_q.display_qty;
        if (replace_q) begin
          emit_oc_o        = replaced_oc;
          emit_oc_o.md_qty = level_gone_q ? '0 : level_rec_q.display_qty;
        end
        lx_req_o.level = level_q;
        if (level_gone_q) begin
          lx_req_o.op  = LX_REMOVE;
          lx_req_o.key = level_rec_q.key;
        end else begin
          lx_req_o.op  = LX_WRITE;
          lx_req_o.rec = level_rec_q;
        end
        access_req.op      = STORE_WRITE;
        access_req.handle  = order_rsp_q.prev;
        access_req.we_next = 1'b1;
        access_req.next    = after_q;
        if (out_free_i && store_ready_i && lx_ready_i) begin
          emit_o    = 1'b1;
          lx_push_o = 1'b1;
          if (middle_q) begin
            access_push = 1'b1;
            state_d     = UL_UNLINK_B;
          end else begin
            free_start  = 1'b1;
            state_d     = free_last ? UL_IDLE : UL_FREE;
            done_o = free_last;
          end
        end
      end

      UL_UNLINK_B: begin
        access_req.op      = STORE_WRITE;
        access_req.handle  = after_q;
        access_req.we_prev = 1'b1;
        access_req.prev    = order_rsp_q.prev;
        if (store_ready_i) begin
          access_push = 1'b1;
          state_d     = UL_UNLINK_C;
        end
      end

      UL_UNLINK_C: begin
        if (store_ready_i) begin
          free_start  = 1'b1;
          state_d     = free_last ? UL_IDLE : UL_FREE;
          done_o = free_last;
        end
      end

      // An iceberg frees its extension right after its main record
      UL_FREE: begin
        if (free_last) begin
          state_d     = UL_IDLE;
          done_o = 1'b1;
        end
      end

      // A replaced order that found no room in the map is cancelled by its handle
      UL_FULL: begin
        access_req.op     = STORE_READ;
        access_req.handle = order_q;
        if (store_ready_i) begin
          access_push     = 1'b1;
          store_capture_o = 1'b1;
          state_d         = UL_ORDER;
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
      .extension_i (extension_q),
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
      iceberg_q   <= iceberg_d;
      display_q   <= display_d;
      hidden_q    <= hidden_d;
      extension_q <= extension_d;
    end
  end else begin : g_no_iceberg
    assign iceberg_q   = 1'b0;
    assign display_q   = '0;
    assign hidden_q    = '0;
    assign extension_q = '0;

    `AME_ASSERT(NoIceberg_A, !iceberg_d, clk_i, rst_ni)
    `AME_ASSERT(NoExtension_A, !(state_q inside {UL_EXT, UL_REDUCE_EXT, UL_FREE}), clk_i,
                rst_ni)
  end

  // Reads and writes of the order, and its free
  //
  // The free's request is chosen by the state, so that the store's ready gates only the push.
  logic free_select;

  assign free_select  = state_q == UL_FREE || state_q == UL_UNLINK_C ||
      (state_q == UL_UNLINK_A && !middle_q);
  assign store_push_o = access_push || free_push;
  assign store_req_o  = free_select ? free_req : access_req;

  `AME_ASSERT(FreeSelected_A, free_push |-> free_select, clk_i, rst_ni)
  `AME_ASSERT(AccessSelected_A, access_push |-> !free_select, clk_i, rst_ni)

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
