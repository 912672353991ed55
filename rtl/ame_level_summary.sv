// Side summaries, top of book and window starts of the level index, with their read ports.
//
// Each instrument side has one summary bit per leaf word, set while the word holds a level, and
// its best slot. The decide stage of the index changes them, and a best-level search or a walk's
// answer sets the best slot after a removal of the best one. We read the arrays here rather than
// in the pipeline, so that every 128-way selection sits next to its registers and, apart from the
// top-of-book port, starts from a register of this unit.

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

    // Request in the RAM-data stage
    input logic                   s1_valid_i,
    input level_key_t             s1_key_i,
    input price_t                 s1_delta_i,
    input logic       [WordW-1:0] s1_old_start_i,

    // Words of the request's side better and worse than its own, for the decide stage
    output logic             no_better_o,
    output logic             worse_valid_o,
    output logic [WordW-1:0] worse_word_o,

    // Level created or removed in the decide stage
    input logic       create_i,
    input logic       remove_i,
    input level_key_t key_i,
    input logic       word_left_i,

    // Best slot after a removal of the best level
    input logic   known_i,
    input logic   known_found_i,
    input slot_t  known_slot_i,
    input logic   best_i,
    input instr_t best_instrument_i,
    input side_e  best_side_i,
    input logic   best_found_i,
    input slot_t  best_slot_i,

    // Recenter of the key's instrument
    input  logic             recenter_i,
    input  logic [WordW-1:0] new_start_i,
    output logic             recenter_ok_o,

    // Walks
    input  logic       [   NumWalks-1:0] walk_start_i,
    input  walk_req_t                    walk_req_i    [NumWalks],
    output logic       [WindowWords-1:0] walk_summary_o[NumWalks],

    // Top of book
    input  instr_t tob_instr_i,
    input  side_e  tob_side_i,
    output logic   tob_valid_o,
    output slot_t  tob_slot_o
);

  typedef logic [WordW-1:0] word_t;
  typedef logic [WindowWords-1:0] summary_t;
  typedef logic [$clog2(NumPairs)-1:0] pair_t;

  // Offset of a slot from the window start, in ticks
  function automatic slot_t offset_of(slot_t slot, word_t start);
    return slot - {start, {BitW{1'b0}}};
  endfunction

  summary_t                summary_q  [NumPairs];
  logic     [NumPairs-1:0] tob_valid_q;
  slot_t                   tob_slot_q [NumPairs];
  word_t                   start_q    [NumInstr];

  pair_t                   pair;
  pair_t                   best_pair;
  word_t                   word;

  assign pair      = {key_i.instrument, key_i.side};
  assign best_pair = {best_instrument_i, best_side_i};
  assign word      = key_i.slot[SlotW-1:BitW];

  // Reads for the RAM-data stage
  pair_t    s1_pair;
  logic     s1_tob_valid;
  slot_t    s1_tob_slot;
  word_t    s1_start;
  summary_t s1_both_summaries;

  assign s1_pair           = {s1_key_i.instrument, s1_key_i.side};
  assign s1_tob_valid      = tob_valid_q[s1_pair];
  assign s1_tob_slot       = tob_slot_q[s1_pair];
  assign s1_start          = start_q[s1_key_i.instrument];
  assign s1_both_summaries = summary_q[{s1_key_i.instrument, SIDE_BUY}]
                           | summary_q[{s1_key_i.instrument, SIDE_SELL}];

  // Create against the best level
  slot_t new_offset;
  slot_t best_offset;
  logic  s1_better;

  always_comb begin
    new_offset  = offset_of(s1_key_i.slot, s1_start);
    best_offset = offset_of(s1_tob_slot, s1_start);
    if (!s1_tob_valid) begin
      s1_better = 1'b1;
    end else if (s1_key_i.side == SIDE_BUY) begin
      s1_better = new_offset > best_offset;
    end else begin
      s1_better = new_offset < best_offset;
    end
  end

  // Remove against the summary
  // Words are ranked by their offset from the window start. Bids rank the highest offset best
  // and asks the lowest, and the best worse word is the one a removal of the best level leaves
  // as the new best when its own word has no worse slot.
  summary_t s1_rotated;
  word_t    s1_offset;
  summary_t s1_below;
  summary_t s1_above;
  summary_t s1_worse_words;
  logic     s1_no_better;
  word_t    s1_worse_offset;

  always_comb begin
    s1_rotated = summary_t'({summary_q[s1_pair], summary_q[s1_pair]} >> s1_start);
    s1_offset  = s1_key_i.slot[SlotW-1:BitW] - s1_start;
    s1_below   = summary_t'((9'd1 << s1_offset) - 9'd1);
    s1_above   = ~summary_t'((9'd2 << s1_offset) - 9'd1);
    if (s1_key_i.side == SIDE_BUY) begin
      s1_no_better   = (s1_rotated & s1_above) == '0;
      s1_worse_words = s1_rotated & s1_below;
    end else begin
      s1_no_better   = (s1_rotated & s1_below) == '0;
      s1_worse_words = s1_rotated & s1_above;
    end

    s1_worse_offset = '0;
    if (s1_key_i.side == SIDE_BUY) begin
      for (int i = 0; i < WindowWords; i++) begin
        if (s1_worse_words[i]) begin
          s1_worse_offset = word_t'(i);
        end
      end
    end else begin
      for (int i = WindowWords - 1; i >= 0; i--) begin
        if (s1_worse_words[i]) begin
          s1_worse_offset = word_t'(i);
        end
      end
    end
  end

  // Recenter check
  // A word leaves the window when its 64-tick block is in the old window and not in the new one.
  // A shift of eight or more blocks either way moves every word out.
  logic           shift_far;
  logic     [3:0] shift_blocks;
  summary_t       leave_rel;
  summary_t       leave_mask;
  logic           s1_recenter_ok;

  always_comb begin
    shift_far = !(&s1_delta_i[31:3] || !(|s1_delta_i[31:3]));
    shift_blocks = s1_delta_i[3:0];
    if (shift_far) begin
      leave_rel = '1;
    end else if (!shift_blocks[3]) begin
      leave_rel = summary_t'((9'd1 << shift_blocks[2:0]) - 9'd1);
    end else begin
      leave_rel = ~summary_t'((9'd1 << shift_blocks[2:0]) - 9'd1);
    end
    leave_mask     = summary_t'({leave_rel, leave_rel} >> (WindowWords - 32'(s1_old_start_i)));
    s1_recenter_ok = (s1_both_summaries & leave_mask) == '0;
  end

  // Results for the decide stage
  logic  better_q;
  logic  no_better_q;
  logic  worse_valid_q;
  word_t worse_word_q;
  logic  recenter_ok_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      better_q      <= s1_better;
      no_better_q   <= s1_no_better;
      worse_valid_q <= s1_worse_words != '0;
      worse_word_q  <= s1_worse_offset + s1_start;
      recenter_ok_q <= s1_recenter_ok;
    end
  end

  assign no_better_o   = no_better_q;
  assign worse_valid_o = worse_valid_q;
  assign worse_word_o  = worse_word_q;
  assign recenter_ok_o = recenter_ok_q;

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tob_valid_q <= '0;
      for (int p = 0; p < NumPairs; p++) begin
        summary_q[p]  <= '0;
        tob_slot_q[p] <= '0;
      end
      for (int i = 0; i < NumInstr; i++) begin
        start_q[i] <= '0;
      end
    end else begin
      if (create_i) begin
        summary_q[pair][word] <= 1'b1;
        if (better_q) begin
          tob_valid_q[pair] <= 1'b1;
          tob_slot_q[pair]  <= key_i.slot;
        end
      end
      if (remove_i) begin
        summary_q[pair][word] <= word_left_i;
      end
      if (known_i) begin
        tob_valid_q[pair] <= known_found_i;
        tob_slot_q[pair]  <= known_slot_i;
      end
      if (best_i) begin
        tob_valid_q[best_pair] <= best_found_i;
        tob_slot_q[best_pair]  <= best_slot_i;
      end
      if (recenter_i && recenter_ok_q) begin
        start_q[key_i.instrument] <= new_start_i;
      end
    end
  end

  // Pairs of the walks
  // These copy the pair registers of the level stream, loaded on the same starts, so that the
  // summary reads below start from a register of this unit.
  pair_t walk_pair_q[NumWalks];

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NumWalks; w++) begin
      if (walk_start_i[w]) begin
        walk_pair_q[w] <= {walk_req_i[w].instrument, walk_req_i[w].side};
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      walk_summary_o[w] = summary_q[walk_pair_q[w]];
    end
  end

  // Top of book
  // The select comes from the match engine's ports in the same cycle, so this read is the one
  // path of the unit from port to port.
  pair_t tob_pair;

  assign tob_pair    = {tob_instr_i, tob_side_i};
  assign tob_valid_o = tob_valid_q[tob_pair];
  assign tob_slot_o  = tob_slot_q[tob_pair];

  `AME_ASSERT(OneChange_A, $onehot0({create_i, remove_i, recenter_i}), clk_i, rst_ni)
  `AME_ASSERT(KnownOnRemove_A, known_i |-> remove_i, clk_i, rst_ni)
  `AME_ASSERT(SearchBesideOtherPair_A, best_i && (known_i || create_i) |-> best_pair != pair,
              clk_i, rst_ni)
  `AME_ASSERT(FoundSlotOnly_A, best_i && !best_found_i |-> best_slot_i == '0, clk_i, rst_ni)

endmodule
