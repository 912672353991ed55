// Best-level search of the level index, for a removal of the best level that no walk can answer.
//
// The search looks for the best slot strictly worse than the removed one, first in the rest of the
// removed slot's own leaf word and then in the worse words that the side's summary marks. It reads
// one leaf word and looks the slot up in the directory, and it owns both until it is done.

`include "ame_assert.svh"

module ame_level_best
  import ame_pkg::*;
#(
    localparam int unsigned WordW = $clog2(WindowWords),
    localparam int unsigned BitW  = SlotW - WordW
) (
    input logic clk_i,
    input logic rst_ni,

    // Removal of the best level, with the rest of its leaf word on the worse side
    input logic                 start_i,
    input instr_t               instrument_i,
    input side_e                side_i,
    input logic   [  WordW-1:0] window_start_i,
    input logic   [  WordW-1:0] word_i,
    input logic   [2**BitW-1:0] own_worse_i,

    // Summary of the searched pair
    output instr_t                   instrument_o,
    output side_e                    side_o,
    input  logic   [WindowWords-1:0] summary_i,

    output logic busy_o,

    // Leaf word read, data in the next cycle but one
    output logic               leaf_req_o,
    output logic [  WordW-1:0] leaf_word_o,
    input  logic [2**BitW-1:0] leaf_rdata_i,

    // Directory lookup of the slot found
    output logic       find_o,
    output level_key_t find_key_o,
    input  logic       dir_valid_i,
    input  logic       dir_hit_i,
    input  level_id_t  dir_level_i,

    // The new best level, or none
    output logic      done_o,
    output logic      found_o,
    output slot_t     slot_o,
    output level_id_t level_o
);

  typedef logic [WordW-1:0] word_t;
  typedef logic [2**BitW-1:0] leaf_word_t;
  typedef logic [WindowWords-1:0] summary_t;

  typedef enum logic [2:0] {
    BEST_IDLE,
    BEST_SCAN,
    BEST_READ,
    BEST_WAIT,
    BEST_ENCODE,
    BEST_FIND,
    BEST_DIR
  } best_state_e;

  best_state_e            state_q;
  instr_t                 instrument_q;
  side_e                  side_q;
  word_t                  start_q;
  word_t                  bound_q;
  word_t                  word_index_q;
  leaf_word_t             word_q;
  slot_t                  slot_q;

  // Summary and word search
  summary_t               rotated;
  summary_t               worse_words;
  word_t                  bound_rel;
  logic                   word_found;
  word_t                  best_rel;
  word_t                  best_word;
  logic        [BitW-1:0] best_bit;

  assign instrument_o = instrument_q;
  assign side_o       = side_q;

  always_comb begin
    rotated   = summary_t'({summary_i, summary_i} >> start_q);
    bound_rel = bound_q - start_q;
    if (side_q == SIDE_BUY) begin
      worse_words = summary_t'((9'd1 << bound_rel) - 9'd1);
    end else begin
      worse_words = ~summary_t'((9'd2 << bound_rel) - 9'd1);
    end
    rotated    = rotated & worse_words;
    word_found = |rotated;

    // Bids take the highest offset, asks the lowest
    best_rel   = '0;
    if (side_q == SIDE_BUY) begin
      for (int i = 0; i < WindowWords; i++) begin
        if (rotated[i]) begin
          best_rel = word_t'(i);
        end
      end
    end else begin
      for (int i = WindowWords - 1; i >= 0; i--) begin
        if (rotated[i]) begin
          best_rel = word_t'(i);
        end
      end
    end
    best_word = best_rel + start_q;

    best_bit  = '0;
    if (side_q == SIDE_BUY) begin
      for (int i = 0; i < 2 ** BitW; i++) begin
        if (word_q[i]) begin
          best_bit = BitW'(i);
        end
      end
    end else begin
      for (int i = 2 ** BitW - 1; i >= 0; i--) begin
        if (word_q[i]) begin
          best_bit = BitW'(i);
        end
      end
    end
  end

  // Steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BEST_IDLE;
    end else begin
      unique case (state_q)
        BEST_IDLE:   if (start_i) state_q <= |own_worse_i ? BEST_ENCODE : BEST_SCAN;
        BEST_SCAN:   state_q <= word_found ? BEST_READ : BEST_IDLE;
        BEST_READ:   state_q <= BEST_WAIT;
        BEST_WAIT:   state_q <= BEST_ENCODE;
        BEST_ENCODE: state_q <= BEST_FIND;
        BEST_FIND:   state_q <= BEST_DIR;
        BEST_DIR:    if (dir_valid_i) state_q <= BEST_IDLE;
        default:     state_q <= BEST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      instrument_q <= instrument_i;
      side_q       <= side_i;
      start_q      <= window_start_i;
      bound_q      <= word_i;
      word_index_q <= word_i;
      word_q       <= own_worse_i;
    end
    if (state_q == BEST_SCAN) begin
      word_index_q <= best_word;
    end
    if (state_q == BEST_WAIT) begin
      word_q <= leaf_rdata_i;
    end
    if (state_q == BEST_ENCODE) begin
      slot_q <= {word_index_q, best_bit};
    end
  end

  assign busy_o = state_q != BEST_IDLE;
  assign leaf_req_o = state_q == BEST_READ;
  assign leaf_word_o = word_index_q;
  assign find_o = state_q == BEST_FIND;
  assign find_key_o = '{instrument: instrument_q, side: side_q, slot: slot_q};

  assign done_o = (state_q == BEST_SCAN && !word_found) || (state_q == BEST_DIR && dir_valid_i);
  assign found_o = state_q == BEST_DIR;
  assign slot_o = slot_q;
  assign level_o = dir_level_i;

  `AME_ASSERT(StartWhenIdle_A, start_i |-> state_q == BEST_IDLE, clk_i, rst_ni)
  `AME_ASSERT(WordMarked_A, state_q == BEST_ENCODE |-> summary_i[word_index_q] && |word_q, clk_i,
              rst_ni)
  `AME_ASSERT(NewBestInDirectory_A, (state_q == BEST_DIR && dir_valid_i) |-> dir_hit_i, clk_i,
              rst_ni)

endmodule
