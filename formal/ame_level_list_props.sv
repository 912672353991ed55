// Linked-list integrity of the level FIFOs, checked on the store's own links
module ame_level_list_props
  import ame_pkg::*;
#(
    parameter int unsigned NumHandles = 8,
    parameter int unsigned NumLists = 2,
    localparam int unsigned IndexW = $clog2(NumHandles),
    localparam int unsigned CountW = $clog2(NumHandles + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         quiet_i,
    input logic                         free_known_i,
    input handle_t                      head_i      [  NumLists],
    input handle_t                      tail_i      [  NumLists],
    input logic        [    CountW-1:0] count_i     [  NumLists],
    input logic        [NumHandles-1:0] placed_i,
    input logic        [NumHandles-1:0] extension_i,
    input logic        [NumHandles-1:0] main_i,
    input logic        [NumHandles-1:0] free_i,
    input handle_t                      next_i      [NumHandles],
    input handle_t                      prev_i      [NumHandles],
    input order_body_t                  body_i      [NumHandles]
);

  // Per-list verdicts
  logic [  NumLists-1:0] in_range;
  logic [  NumLists-1:0] reaches_tail;
  logic [  NumLists-1:0] prev_mirrors;
  logic [  NumLists-1:0] extension_placed;
  logic [NumHandles-1:0] member           [NumLists];
  logic [NumHandles-1:0] owned            [NumLists];

  // Whole-store verdicts
  logic                  disjoint;
  logic                  apart_from_free;
  logic                  accounted;

  // Walk from the head
  // Only main and plain records are in a list. A main record names its extension in its body,
  // and the extension's next link names the list's level. The extension's previous link holds
  // display bits and is never compared. The head's previous and the tail's next link are left
  // stale, and the ends are known from the head, the tail and the count.
  always_comb begin
    for (int l = 0; l < NumLists; l++) begin
      handle_t walk;
      handle_t previous;
      handle_t extension;

      in_range[l] = 1'b1;
      reaches_tail[l] = 1'b1;
      prev_mirrors[l] = 1'b1;
      extension_placed[l] = 1'b1;
      member[l] = '0;
      owned[l] = '0;

      walk = head_i[l];
      previous = '0;
      extension = '0;
      for (int i = 0; i < NumHandles; i++) begin
        if (32'(i) < 32'(count_i[l])) begin
          if (32'(walk) >= NumHandles) begin
            in_range[l] = 1'b0;
          end
          if ((walk == tail_i[l]) != (32'(i) + 1 == 32'(count_i[l]))) begin
            reaches_tail[l] = 1'b0;
          end
          if (i > 0 && prev_i[walk[IndexW-1:0]] != previous) begin
            prev_mirrors[l] = 1'b0;
          end
          if (extension_i[walk[IndexW-1:0]] ||
              main_i[walk[IndexW-1:0]] != (body_i[walk[IndexW-1:0]].kind == KIND_ICEBERG_MAIN)) begin
            extension_placed[l] = 1'b0;
          end
          if (body_i[walk[IndexW-1:0]].kind == KIND_ICEBERG_MAIN) begin
            extension = body_extension(body_i[walk[IndexW-1:0]]);
            if (32'(extension) >= NumHandles || !extension_i[extension[IndexW-1:0]] ||
                owned[l][extension[IndexW-1:0]] ||
                32'(extension_level(next_i[extension[IndexW-1:0]])) != l) begin
              extension_placed[l] = 1'b0;
            end
            owned[l][extension[IndexW-1:0]] = 1'b1;
          end
          member[l][walk[IndexW-1:0]] = 1'b1;
          previous = walk;
          walk = next_i[walk[IndexW-1:0]];
        end
      end
    end
  end

  // Lists and their extensions against each other and the free list
  always_comb begin
    logic [NumHandles-1:0] seen;
    seen     = '0;
    disjoint = 1'b1;
    for (int l = 0; l < NumLists; l++) begin
      if ((seen & (member[l] | owned[l])) != '0 || (member[l] & owned[l]) != '0) begin
        disjoint = 1'b0;
      end
      seen = seen | member[l] | owned[l];
    end
    apart_from_free = (seen & free_i) == '0;
    accounted       = seen == placed_i && (seen | free_i) == '1;
  end

  // Properties
  // Yosys takes immediate assertions only, so the same verdicts are asserted twice.
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && quiet_i) begin
      assert (&in_range);
      assert (&reaches_tail);
      assert (&prev_mirrors);
      assert (&extension_placed);
      assert (disjoint);
    end
    if (rst_ni && quiet_i && free_known_i) begin
      assert (apart_from_free);
      assert (accounted);
    end
  end
`else
  // Held off until the first reset
  // In simulation the reset can power up deasserted like any flop, so the checks wait for a
  // clock edge with the reset asserted before they read the state.
  bit   reset_seen;
  logic held_off;

  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign held_off = !rst_ni || !reset_seen;

  // verilator lint_off SYNCASYNCNET
  ListInRange_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &in_range);
  ListReachesTail_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &reaches_tail);
  ListPrevMirrors_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &prev_mirrors);
  ListExtensionPlaced_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &extension_placed);
  ListsDisjoint_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> disjoint);
  ListApartFromFree_A :
  assert property (@(posedge clk_i) disable iff (held_off)
      (quiet_i && free_known_i) |-> apart_from_free);
  ListAccounted_A :
  assert property (@(posedge clk_i) disable iff (held_off) (quiet_i && free_known_i) |-> accounted);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
