// Entry checks of a new order or a cancel-replace.
//
// The first stage does every subtraction and the iceberg shift in parallel and the second one
// turns them into the first failing reason, so the request control spends two cycles here. The
// duplicate-ID check sits between the two groups of reasons, so the call-phase and post-only
// reasons come out on their own port. A market order skips the price checks and crosses any
// opposite level.

module ame_match_entry
  import ame_pkg::*;
#(
    parameter bit FeatAuction = DefFeatAuction,
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,

    input logic       step_i,
    // The halt origin, the last price, the dynamic band and the interruption counts play no
    // part in entry
    // verilator lint_off UNUSEDSIGNAL
    input instr_rec_t rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       halt_i,
    input price_t     price_i,
    input qty_t       quantity_i,
    // Only an iceberg build reads the display quantity
    // verilator lint_off UNUSEDSIGNAL
    input qty_t       display_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       is_buy_i,
    input logic       market_i,
    input logic       day_i,
    input logic       post_only_i,
    input logic       tob_valid_i,
    input price_t     level_price_i,

    output reason_e reason_o,
    output reason_e late_reason_o,
    output logic    match_o
);

  logic            state_ok_q;
  logic            continuous_q;
  logic            market_q;
  logic            limit_day_q;
  logic            post_only_q;
  logic            tick_ok_q;
  logic            max_ok_q;
  logic            static_on_q;
  logic [    32:0] static_band_q;
  logic [    32:0] ref_up_q;
  logic [    32:0] ref_down_q;
  logic [32:SlotW] window_offset_q;
  // Only the bits above the slot are kept, the rest just make the borrow
  // verilator lint_off UNUSEDSIGNAL
  logic [    32:0] base_delta;
  // verilator lint_on UNUSEDSIGNAL
  logic            cross_q;
  logic            takes_orders;
  logic            static_fail;
  logic            peak_fail;

  assign base_delta = {price_i[31], price_i} - {rec_i.base[31], rec_i.base};

  // A volatility interruption takes orders only when an uncross can end it
  always_comb begin
    takes_orders = rec_i.state == INSTR_CONTINUOUS || rec_i.state == INSTR_PREOPEN;
    if (FeatAuction && rec_i.state == INSTR_VOLATILITY) begin
      takes_orders = 1'b1;
    end
  end

  // Subtractions
  always_ff @(posedge clk_i) begin
    if (step_i) begin
      state_ok_q <= takes_orders && !halt_i;
      continuous_q <= rec_i.state == INSTR_CONTINUOUS;
      market_q <= market_i;
      limit_day_q <= !market_i && day_i;
      post_only_q <= post_only_i;
      tick_ok_q <= (price_i & ~({32{1'b1}} << rec_i.tick_shift)) == '0;
      max_ok_q <= rec_i.max_qty == '0 || quantity_i <= rec_i.max_qty;
      static_on_q <= rec_i.static_band != '0;
      static_band_q <= {1'b0, rec_i.static_band};
      ref_up_q <= {price_i[31], price_i} - {rec_i.ref_price[31], rec_i.ref_price};
      ref_down_q <= {rec_i.ref_price[31], rec_i.ref_price} - {price_i[31], price_i};
      window_offset_q <= base_delta[32:SlotW];
      cross_q <= tob_valid_i && (market_i ||
          (is_buy_i ? level_price_i <= price_i : level_price_i >= price_i));
    end
  end

  assign static_fail = static_on_q &&
      ($signed(ref_up_q) > $signed(static_band_q) || $signed(ref_down_q) > $signed(static_band_q));

  // Iceberg peak check
  if (FeatIceberg) begin : g_iceberg
    logic        iceberg_q;
    logic [62:0] peak_q;
    qty_t        quantity_q;
    logic [ 4:0] peak_shift;

    // The ratio is held at 8 so that one iceberg gives at most 256 slices
    assign peak_shift = rec_i.iceberg_shift > 5'd8 ? 5'd8 : rec_i.iceberg_shift;

    always_ff @(posedge clk_i) begin
      if (step_i) begin
        iceberg_q  <= display_i != '0;
        peak_q     <= {31'b0, display_i} << peak_shift;
        quantity_q <= quantity_i;
      end
    end

    assign peak_fail = iceberg_q && peak_q[62:32] == '0 && quantity_q > peak_q[31:0];
  end else begin : g_no_iceberg
    assign peak_fail = 1'b0;
  end

  // First failing reason
  always_comb begin
    reason_o = RSN_NONE;
    if (!state_ok_q) begin
      reason_o = RSN_INSTR_STATE;
    end else if (!market_q && !tick_ok_q) begin
      reason_o = RSN_TICK;
    end else if (!market_q && static_fail) begin
      reason_o = RSN_STATIC_BAND;
    end else if (!max_ok_q) begin
      reason_o = RSN_MAX_QTY;
    end else if (!market_q && window_offset_q != '0) begin
      reason_o = RSN_WINDOW;
    end else if (peak_fail) begin
      reason_o = RSN_ICEBERG_PEAK;
    end
  end

  // Reasons that come after the duplicate-ID check
  always_comb begin
    late_reason_o = RSN_NONE;
    if (!continuous_q && (!limit_day_q || (!FeatAuction && cross_q))) begin
      late_reason_o = RSN_CALL_PHASE;
    end else if (continuous_q && post_only_q && cross_q) begin
      late_reason_o = RSN_POST_ONLY_CROSS;
    end
  end

  assign match_o = continuous_q && cross_q && !post_only_q;

endmodule
