// Fill and STP cancel records of a sweep, with the store and level index requests that go out
// with them. The sweep decides when a record is sent, and we build it from the sweep's registers.
// The frees that go with a record are sent by the sweep's free unit.

module ame_match_sweep_emit
  import ame_pkg::*;
(
    input logic       cancel_i,
    input outcome_t   fill_oc_i,
    input side_e      side_i,
    input logic       cancel_both_i,
    input price_t     price_i,
    input qty_t       fill_i,
    input qty_t       remaining_i,
    input handle_t    handle_i,
    // Of the passive order only the body is read
    // verilator lint_off UNUSEDSIGNAL
    input store_rsp_t order_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       iceberg_i,
    input logic       to_tail_i,
    input handle_t    old_tail_i,
    input qty_t       passive_left_i,
    input logic       passive_done_i,
    input logic       level_gone_i,
    input level_id_t  level_i,
    input level_rec_t level_rec_i,

    output outcome_t   oc_o,
    output logic       free_o,
    output logic       store_push_o,
    output store_req_t store_req_o,
    output logic       lx_push_o,
    output lx_req_t    lx_req_o
);

  side_e  passive_side;
  qty_t   md_qty;
  logic   level_write;

  assign passive_side = side_i == SIDE_BUY ? SIDE_SELL : SIDE_BUY;
  assign md_qty = level_gone_i ? '0 : level_rec_i.display_qty;

  // Outcome
  always_comb begin
    if (cancel_i) begin
      oc_o              = '0;
      oc_o.kind         = OC_CANCELLED;
      oc_o.reason       = RSN_STP;
      oc_o.session      = order_i.body.session;
      oc_o.instrument   = fill_oc_i.instrument;
      oc_o.side         = passive_side;
      oc_o.handle_valid = 1'b1;
      oc_o.handle       = handle_i;
      oc_o.price        = price_i;
      oc_o.quantity     = passive_left_i;
    end else begin
      oc_o                 = fill_oc_i;
      oc_o.kind            = OC_FILL;
      oc_o.price           = price_i;
      oc_o.quantity        = fill_i;
      oc_o.leaves          = remaining_i;
      oc_o.last            = remaining_i == '0;
      oc_o.passive_session = order_i.body.session;
      oc_o.passive_handle  = handle_i;
      oc_o.passive_leaves  = iceberg_i ? passive_left_i : order_i.body.display_qty;
    end
    oc_o.md_valid = 1'b1;
    oc_o.md_side  = passive_side;
    oc_o.md_price = price_i;
    oc_o.md_qty   = md_qty;
  end

  // Passive order
  // A plain order filled whole is freed with its record. An iceberg's main record is freed before
  // the record goes out, and its extension then goes with the record.
  assign free_o       = !cancel_i && passive_done_i && !iceberg_i;
  assign store_push_o = !cancel_i && !passive_done_i;

  always_comb begin
    store_req_o         = '0;
    store_req_o.op      = STORE_WRITE;
    store_req_o.handle  = handle_i;
    store_req_o.we_body = 1'b1;
    store_req_o.body    = order_i.body;
    store_req_o.we_prev = iceberg_i && to_tail_i;
    store_req_o.prev    = old_tail_i;
  end

  // Level
  // A sweep that stops in the level writes back the working record.
  assign level_write = cancel_i ? cancel_both_i : remaining_i == '0;

  always_comb begin
    lx_push_o = level_gone_i || level_write;
    lx_req_o  = '0;
    if (level_gone_i) begin
      lx_req_o.op    = LX_REMOVE;
      lx_req_o.key   = level_rec_i.key;
      lx_req_o.level = level_i;
    end else begin
      lx_req_o.op    = LX_WRITE;
      lx_req_o.level = level_i;
      lx_req_o.rec   = level_rec_i;
    end
  end

endmodule
