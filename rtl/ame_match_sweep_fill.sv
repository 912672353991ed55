// Datapath of a sweep: the aggressor's quantities, the working copies of the level and the
// passive order, and the fill size. The sweep's state machine tells us which step it takes, and
// we size a plain fill by one compare, take the iceberg and STP write-back results from
// ame_match_sweep_writeback and build the records that go out with ame_match_sweep_emit. The
// passive order is freed from here as well, because every field the free reads is ours.

module ame_match_sweep_fill
  import ame_pkg::*;
#(
    parameter bit FeatAuction = DefFeatAuction,
    parameter bit FeatIceberg = DefFeatIceberg,
    parameter bit FeatStp     = DefFeatStp
) (
    input logic clk_i,
    input logic rst_ni,

    // Steps of the state machine
    input logic start_i,
    input qty_t quantity_i,
    input logic take_i,
    input logic stp_hit_i,
    input logic iceberg_i,
    input logic at_head_i,
    input logic size_i,
    input logic again_i,
    input logic fill_fire_i,
    input logic back_size_i,
    input logic back_level_i,
    input logic back_free_i,
    input logic cancel_i,
    input logic emit_i,
    input logic free_start_i,
    input logic free_go_i,
    input logic move_i,

    // Head of the level and the next level, from the lookahead
    input store_rsp_t head_main_i,
    input store_rsp_t head_ext_i,
    input level_id_t  next_level_i,
    input level_rec_t next_rec_i,
    input price_t     next_price_i,

    input outcome_t fill_oc_i,
    input side_e    side_i,
    input logic     cancel_both_i,
    input logic     store_free_i,
    input logic     map_ready_i,

    // Working registers, and the next values the response reads
    output qty_t        remaining_o,
    output qty_t        remaining_next_o,
    output logic        filled_o,
    output logic        filled_next_o,
    output price_t      last_fill_next_o,
    output logic [45:0] volume_next_o,
    output level_id_t   level_o,
    output level_rec_t  level_rec_o,
    output price_t      level_price_o,
    output logic        level_gone_o,
    output logic        iceberg_o,
    output logic        refresh_o,
    output logic        to_tail_o,
    output logic        stp_cancel_o,

    // Fill or cancel record
    output outcome_t   record_oc_o,
    output logic       record_free_o,
    output logic       record_store_push_o,
    output store_req_t record_store_req_o,
    output logic       record_lx_push_o,
    output lx_req_t    record_lx_req_o,

    // Iceberg and STP write-back
    output logic       back_advance_o,
    output logic       back_push_o,
    output store_req_t back_req_o,
    output logic       back_free_o,

    // Free of the passive order
    output logic       free_push_o,
    output store_req_t free_req_o,
    output logic       free_busy_o,
    output logic       map_push_o,
    output map_req_t   map_req_o,

    // Old tail's link and the kept icebergs, for the lookahead
    input  logic       keep_clear_i,
    input  logic       keep_take_i,
    output logic       forward_valid_o,
    output handle_t    forward_handle_o,
    output handle_t    forward_next_o,
    output logic       kept_valid_o,
    output store_rsp_t kept_main_o,
    output store_rsp_t kept_ext_o
);

  // Aggressor
  qty_t remaining_q, remaining_d;
  logic filled_q, filled_d;
  price_t last_fill_q, last_fill_d;
  logic [45:0] volume_q, volume_d;

  // Level and order being matched
  level_id_t level_q, level_d;
  level_rec_t level_rec_q, level_rec_d;
  price_t level_price_q, level_price_d;
  handle_t order_q, order_d;
  store_rsp_t order_rsp_q, order_rsp_d;
  qty_t fill_q, fill_d;
  logic passive_done_q, passive_done_d;
  logic level_gone_q, level_gone_d;

  // Iceberg and STP state of the passive order
  logic iceberg_q, iceberg_d;
  logic refresh_q, refresh_d;
  logic to_tail_q, to_tail_d;
  qty_t passive_left_q, passive_left_d;
  handle_t old_tail_q, old_tail_d;
  logic stp_cancel_q, stp_cancel_d;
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
  logic alone;
  qty_t main_display;
  logic keep_push;
  store_rsp_t keep_main;
  store_rsp_t keep_ext;

  // Write-back results
  logic back;
  qty_t back_remaining;
  level_rec_t back_level_rec;
  store_rsp_t back_order_rsp;
  logic back_passive_done;
  logic back_level_gone;
  logic back_refresh;
  logic back_to_tail;
  handle_t back_old_tail;
  qty_t back_passive_left;
  logic back_take;
  logic back_keep;

  assign back = back_size_i || back_level_i || back_free_i;

  // The order being filled is the head, so it is alone in its level when it is the tail as well
  assign alone = order_q == level_rec_q.tail;

  // Display quantity of the iceberg being sized
  assign main_display = at_head_i ? head_main_i.body.display_qty : order_rsp_q.body.display_qty;

  always_comb begin
    remaining_d    = remaining_q;
    filled_d       = filled_q;
    last_fill_d    = last_fill_q;
    volume_d       = volume_q;
    level_d        = level_q;
    level_rec_d    = level_rec_q;
    level_price_d  = level_price_q;
    order_d        = order_q;
    order_rsp_d    = order_rsp_q;
    fill_d         = fill_q;
    passive_done_d = passive_done_q;
    level_gone_d   = level_gone_q;
    iceberg_d      = iceberg_q;
    refresh_d      = refresh_q;
    to_tail_d      = to_tail_q;
    passive_left_d = passive_left_q;
    old_tail_d     = old_tail_q;
    stp_cancel_d   = stp_cancel_q;
    keep_push      = 1'b0;
    slice_cancel   = 1'b0;
    slice_clear    = 1'b0;
    slice_take     = 1'b0;

    // New aggressor
    if (start_i) begin
      remaining_d = quantity_i;
      filled_d    = 1'b0;
      volume_d    = '0;
    end

    // Head order taken, and for a plain one the fill size and every quantity after it
    if (take_i) begin
      order_d      = head_main_i.handle;
      order_rsp_d  = head_main_i;
      stp_cancel_d = stp_hit_i;
      iceberg_d    = iceberg_i;
      if (stp_hit_i && iceberg_i) begin
        slice_cancel = 1'b1;
      end else if (stp_hit_i) begin
        slice_clear = 1'b1;
      end else if (!iceberg_i) begin
        passive_done_d = head_main_i.body.display_qty <= remaining_q;
        level_gone_d   = passive_done_d && head_main_i.handle == level_rec_q.tail;
        if (passive_done_d) begin
          fill_d                       = head_main_i.body.display_qty;
          remaining_d                  = remaining_q - head_main_i.body.display_qty;
          order_rsp_d.body.display_qty = '0;
          level_rec_d.display_qty      = level_rec_q.display_qty - head_main_i.body.display_qty;
          level_rec_d.total_qty        = level_rec_q.total_qty - head_main_i.body.display_qty;
          level_rec_d.head             = head_main_i.next;
        end else begin
          fill_d                       = remaining_q;
          remaining_d                  = '0;
          order_rsp_d.body.display_qty = head_main_i.body.display_qty - remaining_q;
          level_rec_d.display_qty      = level_rec_q.display_qty - remaining_q;
          level_rec_d.total_qty        = level_rec_q.total_qty - remaining_q;
        end
      end
    end

    // Fill record sent
    if (fill_fire_i) begin
      filled_d    = 1'b1;
      last_fill_d = level_price_q;
      volume_d    = volume_q + 46'(fill_q);
    end

    // Iceberg and STP write-back
    if (back) begin
      remaining_d    = back_remaining;
      level_rec_d    = back_level_rec;
      order_rsp_d    = back_order_rsp;
      passive_done_d = back_passive_done;
      level_gone_d   = back_level_gone;
      refresh_d      = back_refresh;
      to_tail_d      = back_to_tail;
      old_tail_d     = back_old_tail;
      passive_left_d = back_passive_left;
      slice_take     = back_take;
      keep_push      = back_keep;
    end

    // Iceberg fill and refresh sizes
    if (size_i) begin
      passive_done_d = slice_done;
      refresh_d      = slice_refresh;
      fill_d         = slice_fill;
    end

    // Next level
    if (move_i) begin
      level_d       = next_level_i;
      level_rec_d   = next_rec_i;
      level_price_d = next_price_i;
    end
  end

  ame_match_sweep_emit u_emit (
      .cancel_i      (cancel_i),
      .fill_oc_i     (fill_oc_i),
      .side_i        (side_i),
      .cancel_both_i (cancel_both_i),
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
      .oc_o          (record_oc_o),
      .free_o        (record_free_o),
      .store_push_o  (record_store_push_o),
      .store_req_o   (record_store_req_o),
      .lx_push_o     (record_lx_push_o),
      .lx_req_o      (record_lx_req_o)
  );

  ame_match_sweep_writeback u_writeback (
      .size_i        (back_size_i),
      .level_i       (back_level_i),
      .free_i        (back_free_i),
      .stp_cancel_i  (stp_cancel_q),
      .store_free_i  (store_free_i),
      .map_ready_i   (map_ready_i),
      .alone_i       (alone),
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
      .passive_left_i(passive_left_q),
      .slice_low_i   (slice_low),
      .slice_high_i  (slice_high),
      .slice_hidden_i(slice_hidden),
      .slice_shown_i (slice_shown),
      .advance_o     (back_advance_o),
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
      .store_push_o  (back_push_o),
      .store_req_o   (back_req_o),
      .free_o        (back_free_o),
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
      .start_i     (free_start_i),
      .go_i        (free_start_i || emit_i || free_go_i),
      .keep_i      (1'b0),
      .map_i       (1'b1),
      .handle_i    (order_q),
      .session_i   (order_rsp_q.body.session),
      .iceberg_i   (iceberg_q),
      .extension_i (body_extension(order_rsp_q.body)),
      .busy_o      (free_busy_o),
      .last_o      (),
      .store_push_o(free_push_o),
      .store_req_o (free_req_o),
      .map_push_o  (map_push_o),
      .map_req_o   (map_req_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
      .passive_left_i  (passive_left_d),
      .stp_cancel_i    (stp_cancel_d),
      .iceberg_o       (iceberg_q),
      .refresh_o       (refresh_q),
      .to_tail_o       (to_tail_q),
      .old_tail_o      (old_tail_q),
      .passive_left_o  (passive_left_q),
      .stp_cancel_o    (stp_cancel_q),
      .slice_load_i    (size_i),
      .slice_again_i   (again_i),
      .slice_cancel_i  (slice_cancel),
      .slice_clear_i   (slice_clear),
      .slice_take_i    (slice_take),
      .head_ext_i      (head_ext_i),
      .display_i       (main_display),
      .remaining_i     (remaining_q),
      .slice_low_o     (slice_low),
      .slice_high_o    (slice_high),
      .slice_hidden_o  (slice_hidden),
      .slice_shown_o   (slice_shown),
      .slice_fill_o    (slice_fill),
      .slice_done_o    (slice_done),
      .slice_refresh_o (slice_refresh),
      .keep_clear_i    (keep_clear_i),
      .keep_push_i     (keep_push),
      .keep_main_i     (keep_main),
      .keep_ext_i      (keep_ext),
      .keep_take_i     (keep_take_i),
      .forward_valid_o (forward_valid_o),
      .forward_handle_o(forward_handle_o),
      .forward_next_o  (forward_next_o),
      .kept_valid_o    (kept_valid_o),
      .kept_main_o     (kept_main_o),
      .kept_ext_o      (kept_ext_o)
  );

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= 1'b0;
    end else begin
      filled_q <= filled_d;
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
  end

  // Executed volume, which only an uncross reads
  if (FeatAuction) begin : g_auction
    always_ff @(posedge clk_i) begin
      volume_q <= volume_d;
    end
  end else begin : g_no_auction
    assign volume_q = '0;
  end

  assign remaining_o      = remaining_q;
  assign remaining_next_o = remaining_d;
  assign filled_o         = filled_q;
  assign filled_next_o    = filled_d;
  assign last_fill_next_o = last_fill_d;
  assign volume_next_o    = volume_d;
  assign level_o          = level_q;
  assign level_rec_o      = level_rec_q;
  assign level_price_o    = level_price_q;
  assign level_gone_o     = level_gone_q;
  assign iceberg_o        = iceberg_q;
  assign refresh_o        = refresh_q;
  assign to_tail_o        = to_tail_q;
  assign stp_cancel_o     = stp_cancel_q;

endmodule
