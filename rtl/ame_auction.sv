// Uncross price search over the two level walks of one instrument.
//
// We first read both best levels, and when the book is crossed we total the asks at or below the
// best bid on the ask walk. The ask walk then restarts worst first from the best bid's slot and is
// merged with the bid walk in descending price order, one candidate a cycle, into a pipeline that
// forms B(p), A(p), the volume and the surplus and keeps the best class of candidates so far.

`include "ame_assert.svh"

module ame_auction
  import ame_pkg::*;
#(
    localparam int unsigned SumW = 46
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              start_i,
    input  instr_t            instrument_i,
    input  price_t            base_i,
    input  price_t            ref_price_i,
    output logic              busy_o,
    output logic              done_o,
    output logic              crossed_o,
    output price_t            price_o,
    output logic   [SumW-1:0] volume_o,

    output logic        [NumWalks-1:0] walk_start_o,
    output walk_req_t                  walk_req_o  [NumWalks],
    input  logic        [NumWalks-1:0] walk_valid_i,
    output logic        [NumWalks-1:0] walk_ready_o,
    // Only the price, slot, end flag and total of a level are needed here
    // verilator lint_off UNUSEDSIGNAL
    input  walk_level_t                walk_i      [NumWalks],
    // verilator lint_on UNUSEDSIGNAL
    output logic        [NumWalks-1:0] walk_stop_o
);

  localparam int unsigned BidWalk = 0;
  localparam int unsigned AskWalk = 1;
  localparam int unsigned BufDepth = 2;
  localparam int unsigned DistW = 33;

  typedef enum logic [2:0] {
    S_IDLE,
    S_OPEN,
    S_TOTAL,
    S_RESTART,
    S_MERGE,
    S_DRAIN
  } auction_state_e;

  auction_state_e state_q, state_d;
  instr_t instrument_q;
  price_t base_q;
  price_t ref_q;
  price_t best_bid_q, best_bid_d;
  slot_t best_bid_slot_q, best_bid_slot_d;
  price_t best_ask_q, best_ask_d;

  logic [NumWalks-1:0] start_q, start_d;
  logic [NumWalks-1:0] stop_q, stop_d;
  logic ask_reverse_q, ask_reverse_d;
  logic done_q, done_d;
  logic crossed_q, crossed_d;
  price_t price_q, price_d;
  logic [SumW-1:0] volume_q, volume_d;

  // Level buffers, two entries per walk
  logic [NumWalks-1:0][BufDepth-1:0] buf_last_q;
  slot_t [NumWalks-1:0][BufDepth-1:0] buf_slot_q;
  price_t [NumWalks-1:0][BufDepth-1:0] buf_price_q;
  qty_t [NumWalks-1:0][BufDepth-1:0] buf_qty_q;
  logic [NumWalks-1:0][1:0] buf_count_q;
  logic [NumWalks-1:0] buf_read_q;
  logic [NumWalks-1:0] buf_write_q;
  logic [NumWalks-1:0] buf_push;
  logic [NumWalks-1:0] pop;
  logic [NumWalks-1:0] head_valid;
  logic [NumWalks-1:0] head_last;
  slot_t [NumWalks-1:0] head_slot;
  price_t [NumWalks-1:0] head_price;
  qty_t [NumWalks-1:0] head_qty;

  // Ask total
  logic total_valid_q, total_valid_d;
  qty_t total_qty_q, total_qty_d;

  // Merge output
  logic cand_valid_q, cand_valid_d;
  price_t cand_price_q, cand_price_d;
  qty_t cand_bid_q, cand_bid_d;
  qty_t cand_ask_q, cand_ask_d;
  logic merge_done;

  // Running sums. ask_left_q holds the ask total, less the asks above the next candidate.
  logic [SumW-1:0] bid_sum_q;
  logic [SumW-1:0] bid_sum_next;
  logic [SumW-1:0] ask_left_q;

  // B(p), A(p) and the distance to the reference
  logic sums_valid_q;
  price_t sums_price_q;
  logic [SumW-1:0] sums_bid_q;
  logic [SumW-1:0] sums_ask_q;
  logic signed [DistW-1:0] sums_offset_q;

  // Both differences
  logic diff_valid_q;
  price_t diff_price_q;
  logic [SumW-1:0] diff_bid_q;
  logic [SumW-1:0] diff_ask_q;
  logic [SumW:0] diff_bid_ask_q;
  logic [SumW:0] diff_ask_bid_q;
  logic [DistW-1:0] diff_dist_q;

  // Volume and surplus
  logic cand_ready_q;
  price_t ready_price_q;
  logic [SumW-1:0] ready_volume_q;
  logic [SumW-1:0] ready_surplus_q;
  logic ready_buy_q;
  logic ready_sell_q;
  logic [DistW-1:0] ready_dist_q;

  // Best class so far
  logic best_valid_q;
  logic [SumW-1:0] best_volume_q;
  logic [SumW-1:0] best_surplus_q;
  logic any_buy_q;
  logic any_sell_q;
  logic any_zero_q;
  price_t high_q;
  price_t low_q;
  price_t near_price_q;
  logic [DistW-1:0] near_dist_q;

  logic volume_more, volume_same, surplus_less, surplus_same, dist_less;
  logic class_better, class_same;
  logic all_buy, all_sell;
  logic pipe_empty;
  logic [NumWalks-1:0] walk_waiting;
  walk_level_t bid_level;
  walk_level_t ask_level;

  // Walk requests
  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      walk_req_o[w] = '{
          instrument: instrument_q,
          side: w == BidWalk ? SIDE_BUY : SIDE_SELL,
          reverse: 1'b0,
          from_valid: 1'b0,
          from_slot: '0,
          base: base_q
      };
    end
    walk_req_o[AskWalk].reverse    = ask_reverse_q;
    walk_req_o[AskWalk].from_valid = ask_reverse_q;
    walk_req_o[AskWalk].from_slot  = best_bid_slot_q;
  end

  assign walk_start_o = start_q;
  assign walk_stop_o  = stop_q;

  // Level buffers. Ready comes from flops, and a buffer is emptied as its walk start goes out
  // and takes nothing in that cycle, so every entry it holds belongs to the current walk.
  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      walk_ready_o[w] = buf_count_q[w] != 2'(BufDepth) && !start_q[w] &&
          state_q inside {S_OPEN, S_TOTAL, S_MERGE};
      buf_push[w] = walk_valid_i[w] && walk_ready_o[w];
      head_valid[w] = buf_count_q[w] != '0;
      head_last[w] = buf_last_q[w][buf_read_q[w]];
      head_slot[w] = buf_slot_q[w][buf_read_q[w]];
      head_price[w] = buf_price_q[w][buf_read_q[w]];
      head_qty[w] = buf_qty_q[w][buf_read_q[w]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_count_q <= '0;
      buf_read_q  <= '0;
      buf_write_q <= '0;
    end else begin
      for (int w = 0; w < NumWalks; w++) begin
        if (start_d[w]) begin
          buf_count_q[w] <= '0;
          buf_read_q[w]  <= 1'b0;
          buf_write_q[w] <= 1'b0;
        end else begin
          buf_count_q[w] <= buf_count_q[w] + 2'(buf_push[w]) - 2'(pop[w]);
          if (buf_push[w]) begin
            buf_write_q[w] <= !buf_write_q[w];
          end
          if (pop[w]) begin
            buf_read_q[w] <= !buf_read_q[w];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NumWalks; w++) begin
      if (buf_push[w]) begin
        buf_last_q[w][buf_write_q[w]]  <= walk_i[w].last;
        buf_slot_q[w][buf_write_q[w]]  <= walk_i[w].slot;
        buf_price_q[w][buf_write_q[w]] <= walk_i[w].price;
        buf_qty_q[w][buf_write_q[w]]   <= walk_i[w].rec.total_qty;
      end
    end
  end

  // Control and merge
  always_comb begin
    state_d         = state_q;
    best_bid_d      = best_bid_q;
    best_bid_slot_d = best_bid_slot_q;
    best_ask_d      = best_ask_q;
    start_d         = '0;
    stop_d          = '0;
    ask_reverse_d   = ask_reverse_q;
    done_d          = 1'b0;
    crossed_d       = crossed_q;
    price_d         = price_q;
    volume_d        = volume_q;
    pop             = '0;
    total_valid_d   = 1'b0;
    total_qty_d     = head_qty[AskWalk];
    cand_valid_d    = 1'b0;
    cand_price_d    = head_price[BidWalk];
    cand_bid_d      = '0;
    cand_ask_d      = '0;
    merge_done      = 1'b0;

    unique case (state_q)
      S_IDLE: begin
        if (start_i) begin
          start_d       = '1;
          ask_reverse_d = 1'b0;
          state_d       = S_OPEN;
        end
      end

      // Best levels
      S_OPEN: begin
        if (head_valid == '1) begin
          best_bid_d      = head_price[BidWalk];
          best_bid_slot_d = head_slot[BidWalk];
          best_ask_d      = head_price[AskWalk];
          if (head_last != '0 || head_price[BidWalk] < head_price[AskWalk]) begin
            done_d    = 1'b1;
            crossed_d = 1'b0;
            price_d   = '0;
            volume_d  = '0;
            stop_d    = '1;
            state_d   = S_IDLE;
          end else begin
            state_d = S_TOTAL;
          end
        end
      end

      // Asks at or below the best bid
      S_TOTAL: begin
        if (head_valid[AskWalk]) begin
          if (!head_last[AskWalk] && head_price[AskWalk] <= best_bid_q) begin
            pop[AskWalk]  = 1'b1;
            total_valid_d = 1'b1;
          end else begin
            state_d = S_RESTART;
          end
        end
      end

      S_RESTART: begin
        start_d[AskWalk] = 1'b1;
        ask_reverse_d    = 1'b1;
        state_d          = S_MERGE;
      end

      // Descending merge. The bid walk ends below the best ask, and the reversed ask walk only
      // holds asks from the best bid down to the best ask.
      S_MERGE: begin
        if (head_valid == '1) begin
          if (head_last[BidWalk] || head_price[BidWalk] < best_ask_q) begin
            if (head_last[AskWalk]) begin
              merge_done = 1'b1;
            end else begin
              pop[AskWalk] = 1'b1;
            end
          end else if (head_last[AskWalk] || head_price[BidWalk] > head_price[AskWalk]) begin
            pop[BidWalk] = 1'b1;
          end else if (head_price[BidWalk] < head_price[AskWalk]) begin
            pop[AskWalk] = 1'b1;
          end else begin
            pop = '1;
          end
        end
        cand_valid_d = pop != '0;
        cand_price_d = pop[BidWalk] ? head_price[BidWalk] : head_price[AskWalk];
        cand_bid_d   = pop[BidWalk] ? head_qty[BidWalk] : '0;
        cand_ask_d   = pop[AskWalk] ? head_qty[AskWalk] : '0;
        if (merge_done) begin
          state_d = S_DRAIN;
        end
      end

      // Wait for the last candidate to reach the best class
      S_DRAIN: begin
        if (pipe_empty) begin
          done_d    = 1'b1;
          crossed_d = 1'b1;
          price_d   = all_buy ? high_q : all_sell ? low_q : near_price_q;
          volume_d  = best_volume_q;
          stop_d    = '1;
          state_d   = S_IDLE;
        end
      end

      default: state_d = S_IDLE;
    endcase
  end

  assign pipe_empty = !(cand_valid_q || sums_valid_q || diff_valid_q || cand_ready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= S_IDLE;
      instrument_q    <= '0;
      base_q          <= '0;
      ref_q           <= '0;
      best_bid_q      <= '0;
      best_bid_slot_q <= '0;
      best_ask_q      <= '0;
      start_q         <= '0;
      stop_q          <= '0;
      ask_reverse_q   <= 1'b0;
      done_q          <= 1'b0;
      crossed_q       <= 1'b0;
      price_q         <= '0;
      volume_q        <= '0;
      total_valid_q   <= 1'b0;
      cand_valid_q    <= 1'b0;
      sums_valid_q    <= 1'b0;
      diff_valid_q    <= 1'b0;
      cand_ready_q    <= 1'b0;
    end else begin
      state_q         <= state_d;
      best_bid_q      <= best_bid_d;
      best_bid_slot_q <= best_bid_slot_d;
      best_ask_q      <= best_ask_d;
      start_q         <= start_d;
      stop_q          <= stop_d;
      ask_reverse_q   <= ask_reverse_d;
      done_q          <= done_d;
      crossed_q       <= crossed_d;
      price_q         <= price_d;
      volume_q        <= volume_d;
      total_valid_q   <= total_valid_d;
      cand_valid_q    <= cand_valid_d;
      sums_valid_q    <= cand_valid_q;
      diff_valid_q    <= sums_valid_q;
      cand_ready_q    <= diff_valid_q;
      if (state_q == S_IDLE && start_i) begin
        instrument_q <= instrument_i;
        base_q       <= base_i;
        ref_q        <= ref_price_i;
      end
    end
  end

  // Running sums, distance
  assign bid_sum_next = bid_sum_q + SumW'(cand_bid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bid_sum_q  <= '0;
      ask_left_q <= '0;
    end else if (state_q == S_IDLE) begin
      bid_sum_q  <= '0;
      ask_left_q <= '0;
    end else if (total_valid_q) begin
      ask_left_q <= ask_left_q + SumW'(total_qty_q);
    end else if (cand_valid_q) begin
      bid_sum_q  <= bid_sum_next;
      ask_left_q <= ask_left_q - SumW'(cand_ask_q);
    end
  end

  always_ff @(posedge clk_i) begin
    total_qty_q     <= total_qty_d;
    cand_price_q    <= cand_price_d;
    cand_bid_q      <= cand_bid_d;
    cand_ask_q      <= cand_ask_d;

    sums_price_q    <= cand_price_q;
    sums_bid_q      <= bid_sum_next;
    sums_ask_q      <= ask_left_q;
    sums_offset_q   <= DistW'(cand_price_q) - DistW'(ref_q);

    diff_price_q    <= sums_price_q;
    diff_bid_q      <= sums_bid_q;
    diff_ask_q      <= sums_ask_q;
    diff_bid_ask_q  <= {1'b0, sums_bid_q} - {1'b0, sums_ask_q};
    diff_ask_bid_q  <= {1'b0, sums_ask_q} - {1'b0, sums_bid_q};
    diff_dist_q     <= sums_offset_q < 0 ? DistW'(-sums_offset_q) : DistW'(sums_offset_q);

    // A borrow out of A - B means a buy surplus, out of B - A a sell surplus
    ready_price_q   <= diff_price_q;
    ready_buy_q     <= diff_ask_bid_q[SumW];
    ready_sell_q    <= diff_bid_ask_q[SumW];
    ready_volume_q  <= diff_ask_bid_q[SumW] ? diff_ask_q : diff_bid_q;
    ready_surplus_q <= diff_ask_bid_q[SumW] ? diff_bid_ask_q[SumW-1:0] : diff_ask_bid_q[SumW-1:0];
    ready_dist_q    <= diff_dist_q;
  end

  // Best class
  assign volume_more  = ready_volume_q > best_volume_q;
  assign volume_same  = ready_volume_q == best_volume_q;
  assign surplus_less = ready_surplus_q < best_surplus_q;
  assign surplus_same = ready_surplus_q == best_surplus_q;
  assign dist_less    = ready_dist_q < near_dist_q;
  assign class_better = !best_valid_q || volume_more || (volume_same && surplus_less);
  assign class_same   = best_valid_q && volume_same && surplus_same;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
    end else if (state_q == S_IDLE) begin
      best_valid_q <= 1'b0;
    end else if (cand_ready_q) begin
      best_valid_q <= 1'b1;
    end
  end

  // Candidates come highest price first, so a later member of the class is its lowest and a
  // tie on distance keeps the higher price already held
  always_ff @(posedge clk_i) begin
    if (cand_ready_q && class_better) begin
      best_volume_q  <= ready_volume_q;
      best_surplus_q <= ready_surplus_q;
      any_buy_q      <= ready_buy_q;
      any_sell_q     <= ready_sell_q;
      any_zero_q     <= !ready_buy_q && !ready_sell_q;
      high_q         <= ready_price_q;
      low_q          <= ready_price_q;
      near_price_q   <= ready_price_q;
      near_dist_q    <= ready_dist_q;
    end else if (cand_ready_q && class_same) begin
      any_buy_q  <= any_buy_q || ready_buy_q;
      any_sell_q <= any_sell_q || ready_sell_q;
      any_zero_q <= any_zero_q || (!ready_buy_q && !ready_sell_q);
      low_q      <= ready_price_q;
      if (dist_less) begin
        near_price_q <= ready_price_q;
        near_dist_q  <= ready_dist_q;
      end
    end
  end

  assign all_buy  = any_buy_q && !any_sell_q && !any_zero_q;
  assign all_sell = any_sell_q && !any_buy_q && !any_zero_q;

  assign busy_o    = state_q != S_IDLE;
  assign done_o    = done_q;
  assign crossed_o = crossed_q;
  assign price_o   = price_q;
  assign volume_o  = volume_q;

  // Interface rules
  assign bid_level = walk_i[BidWalk];
  assign ask_level = walk_i[AskWalk];
  assign walk_waiting = walk_valid_i & ~walk_ready_o & ~start_q & ~start_d & ~stop_q;

  `AME_ASSERT(StartWhenIdle, start_i |-> state_q == S_IDLE, clk_i, rst_ni)
  `AME_ASSERT(TotalNotInMerge, !(total_valid_q && cand_valid_q), clk_i, rst_ni)
  `AME_ASSERT(BidWalkHolds, walk_waiting[BidWalk] |=> walk_valid_i[BidWalk] && $stable(bid_level),
              clk_i, rst_ni)
  `AME_ASSERT(AskWalkHolds, walk_waiting[AskWalk] |=> walk_valid_i[AskWalk] && $stable(ask_level),
              clk_i, rst_ni)
  `AME_ASSERT(BufferNotOverfilled,
              buf_count_q[BidWalk] <= 2'(BufDepth) && buf_count_q[AskWalk] <= 2'(BufDepth), clk_i,
              rst_ni)
  `AME_ASSERT(PopOnlyHeld, (pop & ~head_valid) == '0, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `AME_COVER(CrossedFound, done_o && crossed_o, clk_i, rst_ni)
  `AME_COVER(NotCrossed, done_o && !crossed_o, clk_i, rst_ni)

endmodule
