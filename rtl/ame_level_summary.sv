// Side summaries, top of book and window starts of the level index, with the recenter check.
//
// Each instrument side has one summary bit per leaf word, set while the word holds a level, and
// its best level. The decide stage of the index changes them, and a best-level search or a walk's
// answer sets the best level after a removal of the best one.

`include "ame_assert.svh"

module ame_level_summary
  import ame_pkg::*;
#(
    localparam int unsigned NumPairs = 2 * NumInstr,
    localparam int unsigned WordW    = $clog2(WindowWords),
    localparam int unsigned BitW     = SlotW - WordW
) (
    input logic clk_i,
    input logic rst_ni,

    // Level created or removed in the decide stage
    input logic       create_i,
    input logic       better_i,
    input logic       remove_i,
    input level_key_t key_i,
    input level_id_t  new_level_i,
    input logic       word_left_i,

    // Best level after a removal of the best one
    input logic      known_i,
    input logic      known_found_i,
    input slot_t     known_slot_i,
    input level_id_t known_level_i,
    input logic      best_i,
    input instr_t    best_instrument_i,
    input side_e     best_side_i,
    input logic      best_found_i,
    input slot_t     best_slot_i,
    input level_id_t best_level_i,

    // Recenter of the key's instrument, with both its summaries as read in the stage before
    input  logic                     recenter_i,
    input  price_t                   delta_i,
    input  logic   [      WordW-1:0] old_start_i,
    input  logic   [      WordW-1:0] new_start_i,
    input  logic   [WindowWords-1:0] both_summaries_i,
    output logic                     recenter_ok_o,

    output logic      [WindowWords-1:0] summary_o  [NumPairs],
    output logic      [   NumPairs-1:0] tob_valid_o,
    output slot_t                       tob_slot_o [NumPairs],
    output level_id_t                   tob_level_o[NumPairs],
    output logic      [      WordW-1:0] start_o    [NumInstr]
);

  typedef logic [WordW-1:0] word_t;
  typedef logic [WindowWords-1:0] summary_t;
  typedef logic [$clog2(NumPairs)-1:0] pair_t;

  summary_t                 summary_q   [NumPairs];
  logic      [NumPairs-1:0] tob_valid_q;
  slot_t                    tob_slot_q  [NumPairs];
  level_id_t                tob_level_q [NumPairs];
  word_t                    start_q     [NumInstr];

  pair_t                    pair;
  pair_t                    best_pair;
  word_t                    word;

  assign pair      = {key_i.instrument, key_i.side};
  assign best_pair = {best_instrument_i, best_side_i};
  assign word      = key_i.slot[SlotW-1:BitW];

  // Recenter check
  // A word leaves the window when its 64-tick block is in the old window and not in the new one.
  // A shift of eight or more blocks either way moves every word out.
  logic           shift_far;
  logic     [3:0] shift_blocks;
  summary_t       leave_rel;
  summary_t       leave_mask;
  word_t          old_start;

  always_comb begin
    shift_far = !(&delta_i[31:3] || !(|delta_i[31:3]));
    shift_blocks = delta_i[3:0];
    old_start = old_start_i;
    if (shift_far) begin
      leave_rel = '1;
    end else if (!shift_blocks[3]) begin
      leave_rel = summary_t'((9'd1 << shift_blocks[2:0]) - 9'd1);
    end else begin
      leave_rel = ~summary_t'((9'd1 << shift_blocks[2:0]) - 9'd1);
    end
    leave_mask    = summary_t'({leave_rel, leave_rel} >> (WindowWords - 32'(old_start)));
    recenter_ok_o = (both_summaries_i & leave_mask) == '0;
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tob_valid_q <= '0;
      for (int p = 0; p < NumPairs; p++) begin
        summary_q[p]   <= '0;
        tob_slot_q[p]  <= '0;
        tob_level_q[p] <= '0;
      end
      for (int i = 0; i < NumInstr; i++) begin
        start_q[i] <= '0;
      end
    end else begin
      if (create_i) begin
        summary_q[pair][word] <= 1'b1;
        if (better_i) begin
          tob_valid_q[pair] <= 1'b1;
          tob_slot_q[pair]  <= key_i.slot;
          tob_level_q[pair] <= new_level_i;
        end
      end
      if (remove_i) begin
        summary_q[pair][word] <= word_left_i;
      end
      if (known_i) begin
        tob_valid_q[pair] <= known_found_i;
        tob_slot_q[pair]  <= known_slot_i;
        tob_level_q[pair] <= known_level_i;
      end
      if (best_i) begin
        tob_valid_q[best_pair] <= best_found_i;
        tob_slot_q[best_pair]  <= best_found_i ? best_slot_i : '0;
        tob_level_q[best_pair] <= best_found_i ? best_level_i : '0;
      end
      if (recenter_i && recenter_ok_o) begin
        start_q[key_i.instrument] <= new_start_i;
      end
    end
  end

  assign summary_o   = summary_q;
  assign tob_valid_o = tob_valid_q;
  assign tob_slot_o  = tob_slot_q;
  assign tob_level_o = tob_level_q;
  assign start_o     = start_q;

  `AME_ASSERT(OneChange_A, $onehot0({create_i, remove_i, recenter_i}), clk_i, rst_ni)
  `AME_ASSERT(KnownOnRemove_A, known_i |-> remove_i, clk_i, rst_ni)

endmodule
