// Write-back of an iceberg fill and of an order that STP takes off whole, in the cycles between
// sizing and the record.
//
// In the first cycle we settle the quantities. In the second the extension gets its new hidden
// quantity, or the main record of an iceberg filled whole is freed. A refresh to the tail links
// the old tail to the main record in the same request, moves the working tail to the main record,
// forwards the link and keeps the iceberg for the lookahead. An STP cancel settles its level
// record and frees the main record in its first cycle. When the store or the map is busy then,
// the main record goes later, with the cancel record or, for a cancel that ends the sweep, in a
// cycle of its own before it.
// The sweep owns the registers and its state, and takes our values while it is in these states.
// A free is started on the sweep's free unit, which sends the requests.

module ame_match_sweep_writeback
  import ame_pkg::*;
(
    input logic size_i,
    input logic level_i,
    input logic free_i,
    input logic stp_cancel_i,
    input logic store_free_i,
    input logic map_ready_i,
    input logic alone_i,

    input handle_t                          order_i,
    input store_rsp_t                       order_rsp_i,
    input level_rec_t                       level_rec_i,
    input qty_t                             fill_i,
    input qty_t                             remaining_i,
    input logic                             passive_done_i,
    input logic                             level_gone_i,
    input logic                             refresh_i,
    input logic                             to_tail_i,
    input handle_t                          old_tail_i,
    input qty_t                             passive_left_i,
    input logic       [ ExtDisplayLowW-1:0] slice_low_i,
    input logic       [ExtDisplayHighW-1:0] slice_high_i,
    input qty_t                             slice_hidden_i,
    input qty_t                             slice_shown_i,

    output logic       advance_o,
    output qty_t       remaining_o,
    output level_rec_t level_rec_o,
    output store_rsp_t order_rsp_o,
    output logic       passive_done_o,
    output logic       level_gone_o,
    output logic       refresh_o,
    output logic       to_tail_o,
    output handle_t    old_tail_o,
    output qty_t       passive_left_o,
    output logic       slice_take_o,

    output logic       store_push_o,
    output store_req_t store_req_o,
    output logic       free_o,

    output logic       keep_o,
    output store_rsp_t keep_main_o,
    output store_rsp_t keep_ext_o
);

  order_body_t ext_body;
  handle_t     extension;

  assign ext_body = order_body_t'(iceberg_ext_t
'{display_low: slice_low_i, hidden_qty: slice_hidden_i}
      );
  assign extension = body_extension(order_rsp_i.body);

  always_comb begin
    advance_o         = 1'b0;
    remaining_o       = remaining_i;
    level_rec_o       = level_rec_i;
    order_rsp_o       = order_rsp_i;
    passive_done_o    = passive_done_i;
    level_gone_o      = level_gone_i;
    refresh_o         = refresh_i;
    to_tail_o         = to_tail_i;
    old_tail_o        = old_tail_i;
    passive_left_o    = passive_left_i;
    slice_take_o      = 1'b0;
    store_push_o      = 1'b0;
    store_req_o       = '0;
    free_o            = 1'b0;
    keep_o            = 1'b0;
    keep_main_o       = order_rsp_i;
    keep_main_o.prev  = old_tail_i;
    keep_ext_o        = '0;
    keep_ext_o.handle = extension;
    keep_ext_o.prev   = handle_t'(slice_high_i);
    keep_ext_o.body   = ext_body;

    // Quantities, and a refreshed iceberg goes behind the old tail unless it is alone
    if (size_i && stp_cancel_i) begin
      advance_o               = 1'b1;
      passive_left_o          = order_rsp_i.body.display_qty + slice_hidden_i;
      level_rec_o.display_qty = level_rec_i.display_qty - order_rsp_i.body.display_qty;
      level_rec_o.total_qty   = level_rec_i.total_qty - order_rsp_i.body.display_qty -
          slice_hidden_i;
      level_gone_o            = alone_i;
      passive_done_o          = 1'b1;
      refresh_o               = 1'b0;
      to_tail_o               = 1'b0;
      level_rec_o.head        = order_rsp_i.next;
      free_o                  = store_free_i && map_ready_i;
    end else if (size_i) begin
      advance_o = 1'b1;
      remaining_o = remaining_i - fill_i;
      level_rec_o.total_qty = level_rec_i.total_qty - fill_i;
      level_rec_o.display_qty = level_rec_i.display_qty - fill_i;
      order_rsp_o.body.display_qty = refresh_i ? slice_shown_i :
          order_rsp_i.body.display_qty - fill_i;
      slice_take_o = refresh_i;
      level_gone_o = passive_done_i && alone_i;
      to_tail_o = refresh_i && !alone_i;
      old_tail_o = level_rec_i.tail;
      if (passive_done_i || to_tail_o) begin
        level_rec_o.head = order_rsp_i.next;
      end
    end

    // The extension's new hidden quantity, or the main record of a passive order taken off. The
    // new tail, the forwarded link and the kept iceberg all show from the next cycle, so the
    // lookahead never sees the tail move without the link that follows it.
    if (level_i && passive_done_i) begin
      if (store_free_i && map_ready_i) begin
        advance_o      = 1'b1;
        passive_left_o = '0;
        free_o         = 1'b1;
      end
    end else if (level_i && (!refresh_i || store_free_i)) begin
      advance_o      = 1'b1;
      passive_left_o = order_rsp_i.body.display_qty + slice_hidden_i;
      if (refresh_i) begin
        level_rec_o.display_qty = level_rec_i.display_qty + slice_shown_i;
        store_push_o            = 1'b1;
        store_req_o.op          = to_tail_i ? STORE_WRITE_PAIR : STORE_WRITE;
        store_req_o.handle      = extension;
        store_req_o.we_body     = 1'b1;
        store_req_o.body        = ext_body;
        store_req_o.prev        = old_tail_i;
        store_req_o.next        = order_i;
      end
      if (to_tail_i) begin
        level_rec_o.tail = order_i;
        keep_o           = 1'b1;
      end
    end

    // Main record of an STP cancel that ends the sweep and found the store or the map busy, the
    // extension goes with the cancel record
    if (free_i && store_free_i && map_ready_i) begin
      advance_o = 1'b1;
      free_o    = 1'b1;
    end
  end

endmodule
