// Best-level search of the level index, for a removal of the best level that no walk can answer.
//
// The new best is the best slot strictly worse than the removed one, in the rest of the removed
// slot's own leaf word or else in the best worse word that the side's summary marks, which the
// search reads from the leaf RAM. Every search passes the same four stages, one a cycle, so the
// searches of back-to-back removes overlap and write the top of book in the order they started.

`include "ame_assert.svh"

module ame_level_best
  import ame_pkg::*;
#(
    localparam int unsigned WordW = $clog2(WindowWords),
    localparam int unsigned BitW  = SlotW - WordW
) (
    input logic clk_i,
    input logic rst_ni,

    // Removal of the best level, with the rest of its leaf word on the worse side and the best
    // worse word that the summary marks
    input logic                 start_i,
    input instr_t               instrument_i,
    input side_e                side_i,
    input logic   [  WordW-1:0] word_i,
    input logic   [2**BitW-1:0] own_worse_i,
    input logic                 worse_valid_i,
    input logic   [  WordW-1:0] worse_word_i,

    // Searches in flight, and whether one of the pair in the RAM-data stage is still in flight
    // when that request decides
    output logic   busy_o,
    input  instr_t query_instrument_i,
    input  side_e  query_side_i,
    output logic   pair_busy_o,

    // Leaf word read, data in the next cycle
    output logic                 leaf_req_o,
    output instr_t               leaf_instrument_o,
    output side_e                leaf_side_o,
    output logic   [  WordW-1:0] leaf_word_o,
    input  logic   [2**BitW-1:0] leaf_rdata_i,

    // The new best level, or none
    output logic   done_o,
    output instr_t instrument_o,
    output side_e  side_o,
    output logic   found_o,
    output slot_t  slot_o
);

  typedef logic [WordW-1:0] word_t;
  typedef logic [2**BitW-1:0] leaf_word_t;

  typedef struct packed {
    instr_t     instrument;
    side_e      side;
    word_t      word;
    logic       found;
    leaf_word_t bits;
  } search_t;

  // Stages: leaf read, leaf data, encode, top-of-book write
  logic    read_valid_q;
  logic    read_leaf_q;
  search_t read_q;
  logic    data_valid_q;
  logic    data_leaf_q;
  search_t data_q;
  logic    encode_valid_q;
  search_t encode_q;
  logic    done_valid_q;
  instr_t  done_instrument_q;
  side_e   done_side_q;
  logic    done_found_q;
  slot_t   done_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      data_valid_q   <= 1'b0;
      encode_valid_q <= 1'b0;
      done_valid_q   <= 1'b0;
    end else begin
      read_valid_q   <= start_i;
      data_valid_q   <= read_valid_q;
      encode_valid_q <= data_valid_q;
      done_valid_q   <= encode_valid_q;
    end
  end

  // A removal that leaves its own word empty of worse slots reads the best worse word
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      read_q.instrument <= instrument_i;
      read_q.side       <= side_i;
      read_q.word       <= |own_worse_i ? word_i : worse_word_i;
      read_q.found      <= |own_worse_i || worse_valid_i;
      read_q.bits       <= own_worse_i;
      read_leaf_q       <= !(|own_worse_i) && worse_valid_i;
    end
    if (read_valid_q) begin
      data_q      <= read_q;
      data_leaf_q <= read_leaf_q;
    end
    if (data_valid_q) begin
      encode_q <= data_q;
      if (data_leaf_q) begin
        encode_q.bits <= leaf_rdata_i;
      end
    end
  end

  // Bids take the highest slot of the word, asks the lowest
  logic [BitW-1:0] best_bit;

  always_comb begin
    best_bit = '0;
    if (encode_q.side == SIDE_BUY) begin
      for (int i = 0; i < 2 ** BitW; i++) begin
        if (encode_q.bits[i]) begin
          best_bit = BitW'(i);
        end
      end
    end else begin
      for (int i = 2 ** BitW - 1; i >= 0; i--) begin
        if (encode_q.bits[i]) begin
          best_bit = BitW'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (encode_valid_q) begin
      done_instrument_q <= encode_q.instrument;
      done_side_q       <= encode_q.side;
      done_found_q      <= encode_q.found;
      done_slot_q       <= encode_q.found ? {encode_q.word, best_bit} : '0;
    end
  end

  // Searches of the queried pair that are still in flight a cycle later
  logic read_same;
  logic data_same;
  logic encode_same;
  logic pair_busy_q;

  assign read_same   = read_q.instrument == query_instrument_i && read_q.side == query_side_i;
  assign data_same   = data_q.instrument == query_instrument_i && data_q.side == query_side_i;
  assign encode_same = encode_q.instrument == query_instrument_i && encode_q.side == query_side_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_busy_q <= 1'b0;
    end else begin
      pair_busy_q <= (read_valid_q && read_same) || (data_valid_q && data_same) ||
          (encode_valid_q && encode_same);
    end
  end

  assign busy_o            = read_valid_q || data_valid_q || encode_valid_q || done_valid_q;
  assign pair_busy_o       = pair_busy_q;
  assign leaf_req_o        = read_valid_q && read_leaf_q;
  assign leaf_instrument_o = read_q.instrument;
  assign leaf_side_o       = read_q.side;
  assign leaf_word_o       = read_q.word;
  assign done_o            = done_valid_q;
  assign instrument_o      = done_instrument_q;
  assign side_o            = done_side_q;
  assign found_o           = done_found_q;
  assign slot_o            = done_slot_q;

  // Removes decide at least two cycles apart, so a new search never meets the one ahead of it
  // in the first stage
  `AME_ASSERT(StartsApart_A, start_i |-> !read_valid_q, clk_i, rst_ni)
  `AME_ASSERT(WordHoldsBest_A, encode_valid_q && encode_q.found |-> |encode_q.bits, clk_i, rst_ni)
  `AME_ASSERT(ReadOnEmptyWord_A, read_valid_q && read_leaf_q |-> read_q.bits == '0, clk_i, rst_ni)

endmodule
