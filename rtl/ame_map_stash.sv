`include "ame_assert.svh"

// Stash of the order-ID map: eight keys in flops for entries that found no table room.
//
// An age matrix orders the entries, so we can name the oldest one for the next kick. That
// choice is registered and lags the stash by a cycle. The lookup compare and the oldest entry
// other than a given slot are combinational, for stage 1 of the map pipeline.
module ame_map_stash
  import ame_pkg::*;
#(
    parameter int unsigned StashSize = 8,
    localparam int unsigned KeyW = $bits(map_key_t),
    localparam int unsigned StashW = $clog2(StashSize)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 set_i,
    input logic                 clear_i,
    input logic    [StashW-1:0] index_i,
    input logic    [  KeyW-1:0] key_i,
    input handle_t              handle_i,

    output logic    [StashSize-1:0] valid_o,
    output logic    [     KeyW-1:0] key_o   [StashSize],
    output handle_t                 handle_o[StashSize],

    output logic              oldest_found_o,
    output logic [StashW-1:0] oldest_slot_o,

    input  logic [     KeyW-1:0] lookup_key_i,
    output logic [StashSize-1:0] hit_o,
    input  logic [   StashW-1:0] exclude_i,
    output logic [  StashSize:0] next_oldest_o
);

  logic    [StashSize-1:0] valid_q;
  logic    [     KeyW-1:0] key_q          [StashSize];
  handle_t                 handle_q       [StashSize];
  logic    [StashSize-1:0] older_q        [StashSize];
  logic                    oldest_found_q;
  logic    [   StashW-1:0] oldest_slot_q;
  logic    [  StashSize:0] oldest_now;

  // Oldest valid entry from the age matrix
  function automatic logic [StashSize:0] oldest_of(logic [StashSize-1:0] valid,
                                                   logic [StashSize-1:0] older[StashSize]);
    logic [StashSize:0] result;
    logic               is_oldest;
    result = '0;
    for (int unsigned i = 0; i < StashSize; i++) begin
      is_oldest = valid[i];
      for (int unsigned j = 0; j < StashSize; j++) begin
        if (j != i && valid[j] && !older[i][j]) begin
          is_oldest = 1'b0;
        end
      end
      if (is_oldest) begin
        result = {1'b1, StashSize'(i)};
      end
    end
    return result;
  endfunction

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int i = 0; i < StashSize; i++) begin
        older_q[i] <= '0;
      end
    end else if (set_i) begin
      valid_q[index_i] <= 1'b1;
      for (int i = 0; i < StashSize; i++) begin
        older_q[index_i][i] <= 1'b0;
        older_q[i][index_i] <= i != int'(index_i);
      end
    end else if (clear_i) begin
      valid_q[index_i] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_i) begin
      key_q[index_i] <= key_i;
      handle_q[index_i] <= handle_i;
    end
  end

  assign valid_o  = valid_q;
  assign key_o    = key_q;
  assign handle_o = handle_q;

  // Oldest entry, one cycle behind the stash
  assign oldest_now = oldest_of(valid_q, older_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_found_q <= 1'b0;
      oldest_slot_q  <= '0;
    end else begin
      oldest_found_q <= oldest_now[StashSize];
      oldest_slot_q  <= oldest_now[StashW-1:0];
    end
  end

  assign oldest_found_o = oldest_found_q;
  assign oldest_slot_o  = oldest_slot_q;

  // Lookup and next oldest
  for (genvar i = 0; i < StashSize; i++) begin : g_compare
    assign hit_o[i] = valid_q[i] && key_q[i] == lookup_key_i;
  end

  assign next_oldest_o = oldest_of(valid_q & ~(StashSize'(1) << exclude_i), older_q);

  `AME_ASSERT(SetClearApart_A, !(set_i && clear_i), clk_i, rst_ni)

endmodule
