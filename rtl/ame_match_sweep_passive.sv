// State of the passive order that only icebergs and STP cancels need: the iceberg's slice, the
// refresh and the icebergs kept for the lookahead, and the size of an order taken off whole. The sweep's datapath computes every next value, and each block is left out of a build
// without its option.

module ame_match_sweep_passive
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg,
    parameter bit FeatStp     = DefFeatStp
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       iceberg_i,
    input  logic       refresh_i,
    input  logic       to_tail_i,
    input  handle_t    old_tail_i,
    input  qty_t       passive_left_i,
    input  logic       stp_cancel_i,
    output logic       iceberg_o,
    output logic       refresh_o,
    output logic       to_tail_o,
    output handle_t    old_tail_o,
    output qty_t       passive_left_o,
    output logic       stp_cancel_o,

    // Slice of the iceberg being matched
    input  logic                             slice_load_i,
    input  logic                             slice_again_i,
    input  logic                             slice_cancel_i,
    input  logic                             slice_clear_i,
    input  logic                             slice_take_i,
    input  store_rsp_t                       head_ext_i,
    input  qty_t                             display_i,
    input  qty_t                             remaining_i,
    output logic       [ ExtDisplayLowW-1:0] slice_low_o,
    output logic       [ExtDisplayHighW-1:0] slice_high_o,
    output qty_t                             slice_hidden_o,
    output qty_t                             slice_shown_o,
    output qty_t                             slice_fill_o,
    output logic                             slice_done_o,
    output logic                             slice_refresh_o,

    // Icebergs refreshed to the tail, and the link into the old tail
    input  logic       keep_clear_i,
    input  logic       keep_push_i,
    input  store_rsp_t keep_main_i,
    input  store_rsp_t keep_ext_i,
    input  logic       keep_take_i,
    output logic       forward_valid_o,
    output handle_t    forward_handle_o,
    output handle_t    forward_next_o,
    output logic       kept_valid_o,
    output store_rsp_t kept_main_o,
    output store_rsp_t kept_ext_o
);

  if (FeatIceberg) begin : g_iceberg
    ame_match_sweep_slice u_slice (
        .clk_i,
        .rst_ni,
        .load_i     (slice_load_i),
        .again_i    (slice_again_i),
        .cancel_i   (slice_cancel_i),
        .clear_i    (slice_clear_i),
        .take_i     (slice_take_i),
        .ext_i      (head_ext_i),
        .display_i  (display_i),
        .remaining_i(remaining_i),
        .low_o      (slice_low_o),
        .high_o     (slice_high_o),
        .hidden_o   (slice_hidden_o),
        .shown_o    (slice_shown_o),
        .fill_o     (slice_fill_o),
        .done_o     (slice_done_o),
        .refresh_o  (slice_refresh_o)
    );

    ame_match_sweep_keep u_keep (
        .clk_i,
        .rst_ni,
        .clear_i         (keep_clear_i),
        .push_i          (keep_push_i),
        .push_main_i     (keep_main_i),
        .push_ext_i      (keep_ext_i),
        .take_i          (keep_take_i),
        .old_tail_i      (old_tail_o),
        .forward_valid_o,
        .forward_handle_o,
        .forward_next_o,
        .valid_o         (kept_valid_o),
        .main_o          (kept_main_o),
        .ext_o           (kept_ext_o)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        iceberg_o <= 1'b0;
      end else begin
        iceberg_o <= iceberg_i;
      end
    end

    always_ff @(posedge clk_i) begin
      refresh_o  <= refresh_i;
      to_tail_o  <= to_tail_i;
      old_tail_o <= old_tail_i;
    end
  end else begin : g_no_iceberg
    logic unused_iceberg;

    assign slice_low_o = '0;
    assign slice_high_o = '0;
    assign slice_hidden_o = '0;
    assign slice_shown_o = '0;
    assign slice_fill_o = '0;
    assign slice_done_o = 1'b0;
    assign slice_refresh_o = 1'b0;

    assign iceberg_o = 1'b0;
    assign forward_valid_o = 1'b0;
    assign kept_valid_o = 1'b0;
    assign refresh_o = 1'b0;
    assign to_tail_o = 1'b0;
    assign old_tail_o = '0;
    assign forward_handle_o = '0;
    assign forward_next_o = '0;
    assign kept_main_o = '0;
    assign kept_ext_o = '0;
    assign unused_iceberg = ^{iceberg_i, refresh_i, to_tail_i, old_tail_i, keep_push_i, keep_main_i,
                              keep_ext_i, keep_clear_i, keep_take_i, slice_load_i, slice_again_i,
                              slice_cancel_i, slice_clear_i, slice_take_i, head_ext_i, display_i,
                              remaining_i};
  end

  // Size of a passive order taken off whole
  if (FeatIceberg || FeatStp) begin : g_passive
    always_ff @(posedge clk_i) begin
      passive_left_o <= passive_left_i;
    end
  end else begin : g_no_passive
    logic unused_passive;

    assign passive_left_o = '0;
    assign unused_passive = ^{passive_left_i, clk_i, rst_ni};
  end

  if (FeatStp) begin : g_stp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stp_cancel_o <= 1'b0;
      end else begin
        stp_cancel_o <= stp_cancel_i;
      end
    end
  end else begin : g_no_stp
    logic unused_stp;

    assign stp_cancel_o = 1'b0;
    assign unused_stp   = stp_cancel_i;
  end

endmodule
