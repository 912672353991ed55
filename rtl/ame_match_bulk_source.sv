// Handles for the bulk engine to read: the session's owned handles in ascending order for a mass
// cancel, or each level's orders from head to tail for a kill.
//
// A mass cancel asks the store for ownership words at successive bounds without waiting for the
// answers, two words ahead of the one being handed out, and drops an answer that repeats a word
// because the words between were empty. Handles go out one a cycle from a priority encoder. A kill takes a level when
// the one before it has been read to its tail, and follows the next links of the main records as
// the reads return, sending each read in the cycle its handle arrives.

`include "ame_assert.svh"

module ame_match_bulk_source
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic mass_i,
    input logic kill_i,
    input logic running_i,

    // Ownership words
    output logic    find_want_o,
    output handle_t find_bound_o,
    input  logic    find_take_i,
    input  logic    word_back_i,
    input  logic    word_found_i,
    input  handle_t word_handle_i,
    input  logic    [63:0] word_bits_i,
    output logic    words_left_o,

    // Level chain
    input  logic    level_valid_i,
    input  logic    level_room_i,
    output logic    level_ready_o,
    input  handle_t level_head_i,
    input  handle_t level_tail_i,
    input  logic    record_back_i,
    input  handle_t record_handle_i,
    input  handle_t record_next_i,
    output logic    chain_active_o,
    output logic    chain_first_o,

    // Next handle, taken when its read goes out
    output logic    valid_o,
    output handle_t handle_o,
    input  logic    take_i
);

  localparam int unsigned WordW = 64;
  localparam int unsigned BitW = $clog2(WordW);
  localparam int unsigned WordIndexW = HandleW - BitW;

  typedef logic [WordW-1:0] own_word_t;
  typedef logic [WordIndexW-1:0] word_index_t;

  localparam word_index_t LastWord = '1;

  logic                   mass_q;
  logic                   kill_q;

  // Ownership words
  logic        [     1:0] asked_q;
  logic                   more_q;
  logic                   ended_q;
  word_index_t            bound_q;
  word_index_t            expect_q;
  logic                   word_valid_q;
  word_index_t            word_q;
  own_word_t              bits_q;
  logic        [     1:0] ahead_valid_q;
  logic                   ahead_read_q;
  word_index_t            ahead_word_q [2];
  own_word_t              ahead_bits_q [2];

  // Level chain
  logic                   chain_active_q;
  logic                   chain_valid_q;
  logic                   chain_first_q;
  handle_t                chain_handle_q;
  handle_t                chain_tail_q;

  // Lowest owned handle of the word in hand, or of the one ahead when that is used up
  logic                   from_ahead;
  own_word_t              bits;
  word_index_t            word;
  logic        [BitW-1:0] bit_index;
  own_word_t              rest;
  word_index_t            back_word;
  logic                   ahead_write;
  logic        [     1:0] ahead_count;
  logic                   word_new;

  assign from_ahead = !word_valid_q;
  assign bits = word_valid_q ? bits_q : ahead_bits_q[ahead_read_q];
  assign word = word_valid_q ? word_q : ahead_word_q[ahead_read_q];
  assign rest = bits & (bits - own_word_t'(1));
  assign back_word = word_index_t'(word_handle_i >> BitW);
  assign ahead_write = ahead_read_q ^ ahead_valid_q[ahead_read_q];
  assign ahead_count = 2'(ahead_valid_q[0]) + 2'(ahead_valid_q[1]);
  assign word_new = word_back_i && word_found_i && !ended_q && back_word >= expect_q;

  always_comb begin
    bit_index = '0;
    for (int b = WordW - 1; b >= 0; b--) begin
      if (bits[b]) begin
        bit_index = BitW'(b);
      end
    end
  end

  always_comb begin
    if (kill_q) begin
      valid_o  = chain_valid_q || (record_back_i && record_handle_i != chain_tail_q);
      handle_o = chain_valid_q ? chain_handle_q : record_next_i;
    end else begin
      valid_o  = word_valid_q || ahead_valid_q[ahead_read_q];
      handle_o = handle_t'({word, bit_index});
    end
  end

  assign find_want_o = mass_q && running_i && more_q && !ended_q && asked_q + ahead_count < 2'd2;
  assign find_bound_o = handle_t'({bound_q, BitW'(0)});
  assign words_left_o = word_valid_q || ahead_valid_q != '0 || asked_q != '0 || (more_q && !ended_q);
  assign level_ready_o = kill_q && running_i && !chain_active_q && level_room_i;
  assign chain_active_o = chain_active_q;
  assign chain_first_o = chain_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mass_q         <= 1'b0;
      kill_q         <= 1'b0;
      asked_q        <= '0;
      more_q         <= 1'b0;
      ended_q        <= 1'b0;
      word_valid_q   <= 1'b0;
      ahead_valid_q  <= '0;
      ahead_read_q   <= 1'b0;
      chain_active_q <= 1'b0;
      chain_valid_q  <= 1'b0;
      chain_first_q  <= 1'b0;
    end else begin
      // Start
      if (mass_i || kill_i) begin
        mass_q         <= mass_i;
        kill_q         <= kill_i;
        more_q         <= mass_i;
        ended_q        <= 1'b0;
        asked_q        <= '0;
        word_valid_q   <= 1'b0;
        ahead_valid_q  <= '0;
        ahead_read_q   <= 1'b0;
        chain_active_q <= 1'b0;
        chain_valid_q  <= 1'b0;
        chain_first_q  <= 1'b0;
      end

      // Words
      asked_q <= asked_q + 2'(find_take_i) - 2'(word_back_i);
      if (find_take_i && bound_q == LastWord) begin
        more_q <= 1'b0;
      end
      if (word_new) begin
        ahead_valid_q[ahead_write] <= 1'b1;
        ended_q                    <= back_word == LastWord;
      end
      if (word_back_i && !word_found_i) begin
        ended_q <= 1'b1;
      end
      if (take_i && !kill_q) begin
        word_valid_q <= rest != '0;
        if (from_ahead) begin
          ahead_valid_q[ahead_read_q] <= 1'b0;
          ahead_read_q                <= !ahead_read_q;
        end
      end

      // Chain
      if (level_valid_i && level_ready_o) begin
        chain_active_q <= 1'b1;
        chain_valid_q  <= 1'b1;
        chain_first_q  <= 1'b1;
      end
      if (record_back_i) begin
        chain_active_q <= record_handle_i != chain_tail_q;
        chain_valid_q  <= record_handle_i != chain_tail_q;
      end
      // The next order's read may go out as its handle arrives
      if (take_i && kill_q) begin
        chain_valid_q <= 1'b0;
        chain_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // A word found beyond the next bound moves the bound past it
    if (mass_i) begin
      bound_q  <= '0;
      expect_q <= '0;
    end else begin
      if (word_new && back_word >= bound_q) begin
        bound_q <= back_word + 1'b1;
      end else if (find_take_i) begin
        bound_q <= bound_q + 1'b1;
      end
      if (word_new) begin
        expect_q <= back_word + 1'b1;
      end
    end
    if (word_new) begin
      ahead_word_q[ahead_write] <= back_word;
      ahead_bits_q[ahead_write] <= word_bits_i;
    end
    if (take_i && !kill_q) begin
      word_q <= word;
      bits_q <= rest;
    end

    if (level_valid_i && level_ready_o) begin
      chain_handle_q <= level_head_i;
      chain_tail_q   <= level_tail_i;
    end else if (record_back_i) begin
      chain_handle_q <= record_next_i;
    end
  end

  `AME_ASSERT(RoomAhead_A, word_back_i |-> !ahead_valid_q[ahead_write], clk_i, rst_ni)
  `AME_ASSERT(WordAfterFind_A, word_back_i |-> asked_q != '0, clk_i, rst_ni)
  `AME_ASSERT(AskedBound_A, asked_q + ahead_count <= 2'd2, clk_i, rst_ni)
  `AME_ASSERT(FindInMass_A, find_take_i |-> mass_q, clk_i, rst_ni)
  `AME_ASSERT(ChainInKill_A, chain_active_q |-> kill_q, clk_i, rst_ni)
  `AME_ASSERT(ChainStepInKill_A, record_back_i |-> (kill_q && chain_active_q && !chain_valid_q),
              clk_i, rst_ni)
  `AME_ASSERT(TakeWhenValid_A, take_i |-> valid_o, clk_i, rst_ni)

endmodule
