// Entry checks of a new limit order, and the band limits used while it matches.
//
// The first stage does every subtraction the checks need in parallel and the second one turns
// them into the first failing reason, so the match engine spends two cycles here. The dynamic
// band limits are taken from the last price at the start of the message and held until the next
// order comes through.

module ame_match_entry
  import ame_pkg::*;
(
    input logic clk_i,

    input logic       step_i,
    // The halt origin and iceberg shift play no part in entry
    // verilator lint_off UNUSEDSIGNAL
    input instr_rec_t rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       halt_i,
    input price_t     price_i,
    input qty_t       quantity_i,
    input logic       is_buy_i,
    input logic       tob_valid_i,
    input price_t     level_price_i,

    output reason_e        reason_o,
    output logic           match_o,
    output logic           call_cross_o,
    output logic           breach_o,
    output logic    [33:0] band_low_o,
    output logic    [33:0] band_high_o
);

  logic            state_ok_q;
  logic            continuous_q;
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
  logic            dynamic_on_q;
  logic [    33:0] band_low_q;
  logic [    33:0] band_high_q;
  logic            cross_q;
  logic [    33:0] level_price_q;

  assign base_delta = {price_i[31], price_i} - {rec_i.base[31], rec_i.base};

  // Subtractions
  always_ff @(posedge clk_i) begin
    if (step_i) begin
      state_ok_q <= (rec_i.state == INSTR_CONTINUOUS || rec_i.state == INSTR_PREOPEN) && !halt_i;
      continuous_q <= rec_i.state == INSTR_CONTINUOUS;
      tick_ok_q <= (price_i & ~({32{1'b1}} << rec_i.tick_shift)) == '0;
      max_ok_q <= rec_i.max_qty == '0 || quantity_i <= rec_i.max_qty;
      static_on_q <= rec_i.static_band != '0;
      static_band_q <= {1'b0, rec_i.static_band};
      ref_up_q <= {price_i[31], price_i} - {rec_i.ref_price[31], rec_i.ref_price};
      ref_down_q <= {rec_i.ref_price[31], rec_i.ref_price} - {price_i[31], price_i};
      window_offset_q <= base_delta[32:SlotW];
      dynamic_on_q <= rec_i.dynamic_band != '0;
      band_low_q <= {{2{rec_i.last_price[31]}}, rec_i.last_price} - {2'b00, rec_i.dynamic_band};
      band_high_q <= {{2{rec_i.last_price[31]}}, rec_i.last_price} + {2'b00, rec_i.dynamic_band};
      cross_q <= tob_valid_i && (is_buy_i ? level_price_i <= price_i : level_price_i >= price_i);
      level_price_q <= {{2{level_price_i[31]}}, level_price_i};
    end
  end

  // First failing reason
  always_comb begin
    reason_o = RSN_NONE;
    if (!state_ok_q) begin
      reason_o = RSN_INSTR_STATE;
    end else if (!tick_ok_q) begin
      reason_o = RSN_TICK;
    end else if (static_on_q && ($signed(
            ref_up_q
        ) > $signed(
            static_band_q
        ) || $signed(
            ref_down_q
        ) > $signed(
            static_band_q
        ))) begin
      reason_o = RSN_STATIC_BAND;
    end else if (!max_ok_q) begin
      reason_o = RSN_MAX_QTY;
    end else if (window_offset_q != '0) begin
      reason_o = RSN_WINDOW;
    end
  end

  assign match_o = continuous_q && cross_q;
  assign call_cross_o = !continuous_q && cross_q;
  assign breach_o = dynamic_on_q && ($signed(
      level_price_q
  ) < $signed(
      band_low_q
  ) || $signed(
      level_price_q
  ) > $signed(
      band_high_q
  ));
  assign band_low_o = band_low_q;
  assign band_high_o = band_high_q;

endmodule
