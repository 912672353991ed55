// Icebergs that a sweep has refreshed to the tail of the level it is filling, kept in refresh
// order until the lookahead meets them again.
//
// A refreshed iceberg reaches the tail behind the icebergs refreshed before it, and the lookahead
// follows the level in order, so it always meets the oldest one we hold first. We hold up to
// four, and an iceberg refreshed while we are full is read from the store when it comes round,
// which is safe because its writes went out long before. We also show the link that the last
// refresh wrote into the old tail, until the next refresh or a level move. Each held main record
// is the tail at the next refresh, so that link is written into our copies as well.

`include "ame_assert.svh"

module ame_match_sweep_keep
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       clear_i,
    input logic       push_i,
    input store_rsp_t push_main_i,
    input store_rsp_t push_ext_i,
    input logic       take_i,
    input handle_t    old_tail_i,

    output logic    forward_valid_o,
    output handle_t forward_handle_o,
    output handle_t forward_next_o,

    output logic       valid_o,
    output store_rsp_t main_o,
    output store_rsp_t ext_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);

  logic       [PtrW-1:0] read_q;
  logic       [PtrW-1:0] write_q;
  logic       [  PtrW:0] count_q;
  store_rsp_t            main_q           [Depth];
  store_rsp_t            ext_q            [Depth];
  logic                  keep;
  logic                  forward_valid_q;
  handle_t               forward_handle_q;
  handle_t               forward_next_q;

  assign forward_valid_o  = forward_valid_q;
  assign forward_handle_o = forward_handle_q;
  assign forward_next_o   = forward_next_q;

  assign keep    = push_i && count_q < (PtrW + 1)'(Depth);
  assign valid_o = count_q != '0;
  assign ext_o   = ext_q[read_q];

  always_comb begin
    main_o = main_q[read_q];
    if (forward_valid_q && main_o.handle == forward_handle_q) begin
      main_o.next = forward_next_q;
    end
  end

  // The old tail's new link, written with every refresh to the tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= push_i || (forward_valid_q && !clear_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      forward_handle_q <= old_tail_i;
      forward_next_q   <= push_main_i.handle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (keep) begin
        write_q <= write_q + 1'b1;
      end
      if (take_i) begin
        read_q <= read_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(keep) - (PtrW + 1)'(take_i);
    end
  end

  // Held main records take the forwarded link while it is shown
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (forward_valid_q && main_q[i].handle == forward_handle_q) begin
        main_q[i].next <= forward_next_q;
      end
    end
    if (keep) begin
      main_q[write_q] <= push_main_i;
      ext_q[write_q]  <= push_ext_i;
    end
  end

  `AME_ASSERT(TakeHeld_A, take_i |-> valid_o, clk_i, rst_ni)
  `AME_COVER(KeepFull_C, push_i && !keep, clk_i, rst_ni)

endmodule
