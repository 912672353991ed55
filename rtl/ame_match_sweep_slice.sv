// Displayed slices of the iceberg a sweep is filling. We size the fill and the next slice from
// the extension record, or from our own registers when the iceberg refreshes in place, and keep
// the hidden quantity that the refresh writes back.

`include "ame_assert.svh"

module ame_match_sweep_slice
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic load_i,
    input logic again_i,
    input logic cancel_i,
    input logic clear_i,
    input logic take_i,

    // Of the extension only the body and the display bits in its previous link are read
    // verilator lint_off UNUSEDSIGNAL
    input store_rsp_t ext_i,
    // verilator lint_on UNUSEDSIGNAL
    input qty_t       display_i,
    input qty_t       remaining_i,

    output logic [ ExtDisplayLowW-1:0] low_o,
    output logic [ExtDisplayHighW-1:0] high_o,
    output qty_t                       hidden_o,
    output qty_t                       shown_o,
    output qty_t                       fill_o,
    output logic                       done_o,
    output logic                       refresh_o
);

  iceberg_ext_t                       ext;
  qty_t                               size;
  qty_t                               hidden;
  logic         [ ExtDisplayLowW-1:0] low_q;
  logic         [ExtDisplayHighW-1:0] high_q;
  qty_t                               hidden_q;
  qty_t                               shown_q;

  // The display quantity's upper bits sit in the extension's previous link
  assign ext       = iceberg_ext_t'(ext_i.body);
  assign size      = again_i ? {high_q, low_q} : {ext_i.prev[ExtDisplayHighW-1:0], ext.display_low};
  assign hidden    = again_i ? hidden_q : ext.hidden_qty;

  assign fill_o    = display_i <= remaining_i ? display_i : remaining_i;
  assign done_o    = display_i <= remaining_i && hidden == '0;
  assign refresh_o = display_i <= remaining_i && hidden != '0;

  always_ff @(posedge clk_i) begin
    if (load_i && !again_i) begin
      low_q  <= ext.display_low;
      high_q <= ext_i.prev[ExtDisplayHighW-1:0];
    end
    if (load_i) begin
      hidden_q <= hidden;
      shown_q  <= size <= hidden ? size : hidden;
    end else if (cancel_i) begin
      hidden_q <= ext.hidden_qty;
    end else if (clear_i) begin
      hidden_q <= '0;
    end else if (take_i) begin
      hidden_q <= hidden_q - shown_q;
    end
  end

  assign low_o    = low_q;
  assign high_o   = high_q;
  assign hidden_o = hidden_q;
  assign shown_o  = shown_q;

  `AME_ASSERT(OneUpdate_A, $onehot0({load_i, cancel_i, clear_i, take_i}), clk_i, rst_ni)
  `AME_ASSERT(TakeShown_A, take_i |-> shown_q <= hidden_q, clk_i, rst_ni)

endmodule
