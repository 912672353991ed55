`include "ame_assert.svh"

// Timer tick source for the sequencer. A new interval starts a bit-serial
// division of the current time, which gives the first multiple above it.
// After that we keep the next multiple and the one after it, compare both
// against time_i every cycle, and raise a tick stamped at the next multiple.
// When a step of time has passed two or more multiples, the division runs
// again on the sampled time so the tick is stamped at the largest multiple
// passed. Multiples that pass one at a time while a tick waits to be taken
// are ticked one after another. A non-zero interval below MinInterval is used
// as MinInterval, and a change of interval waits until no tick is due or
// waiting. The new interval counts from the time the compares have just seen,
// so every crossing of the old one up to that time has been ticked.
module ame_seq_tick
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ts_t  time_i,
    input ts_t  tick_interval_i,

    output logic tick_valid_o,
    output ts_t  tick_stamp_o,
    input  logic tick_take_i,

    // No tick still to come is stamped below bound_o while bound_valid_o is
    // set, and a waiting tick is stamped at it. It only rises while the
    // interval holds. A change drops it to a time two cycles old, so the
    // user must also bound by time_i delayed that much.
    output logic bound_valid_o,
    output ts_t  bound_o
);

  localparam int unsigned HalfW = 32;

  // A division takes about 135 cycles (340 ns at 400 MHz). The minimum keeps
  // it well inside one interval, so a crossing is never merged with the next.
  localparam ts_t MinInterval = ts_t'(1024);

  typedef enum logic [3:0] {
    TickOff,
    TickDivLow,
    TickDivHigh,
    TickSubLow,
    TickSubHigh,
    TickAddLow,
    TickAddHigh,
    TickSettle,
    TickRun,
    TickFire
  } tick_state_e;

  tick_state_e state_q;
  ts_t         interval_q;
  ts_t         period_q;
  ts_t         next_q;
  ts_t         after_q;
  logic        due;
  logic        idle;
  logic        restart;

  // Interval changes restart the engine, with the time due was checked on. We
  // detect the change on the raw value, so the clamp to the minimum stays off
  // the restart path, and the datapath uses the clamped period. A change
  // waits while a tick is due, waits to be taken or is being computed, so no
  // crossing the engine has seen is dropped, and the old period stays in use
  // until then.
  assign idle = (state_q == TickOff) || ((state_q == TickRun) && !due);
  assign restart = (tick_interval_i != interval_q) && idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= '0;
      period_q   <= '0;
    end else if (restart) begin
      interval_q <= tick_interval_i;
      if (tick_interval_i != '0 && tick_interval_i < MinInterval) begin
        period_q <= MinInterval;
      end else begin
        period_q <= tick_interval_i;
      end
    end
  end

  // Compare pipeline: sample, then both halves against next and after
  ts_t  sample_q;
  ts_t  compared_q;
  logic next_high_gt_q;
  logic next_high_eq_q;
  logic next_low_ge_q;
  logic after_high_gt_q;
  logic after_high_eq_q;
  logic after_low_ge_q;
  logic passed_two;

  always_ff @(posedge clk_i) begin
    sample_q        <= time_i;
    compared_q      <= sample_q;
    next_high_gt_q  <= sample_q[63:HalfW] > next_q[63:HalfW];
    next_high_eq_q  <= sample_q[63:HalfW] == next_q[63:HalfW];
    next_low_ge_q   <= sample_q[HalfW-1:0] >= next_q[HalfW-1:0];
    after_high_gt_q <= sample_q[63:HalfW] > after_q[63:HalfW];
    after_high_eq_q <= sample_q[63:HalfW] == after_q[63:HalfW];
    after_low_ge_q  <= sample_q[HalfW-1:0] >= after_q[HalfW-1:0];
  end

  assign due = next_high_gt_q || (next_high_eq_q && next_low_ge_q);
  assign passed_two = after_high_gt_q || (after_high_eq_q && after_low_ge_q);

  // Steps of time_i by MinInterval or more in one cycle, flagged in step with
  // the compares above. Only a step merges multiples into one tick. Multiples
  // that pass one at a time while a tick waits to be taken each get their own.
  localparam int unsigned StepShift = $clog2(MinInterval);

  logic [          HalfW:0] step_low;
  logic [HalfW-1:StepShift] step_low_q;
  logic                     step_borrow_q;
  logic [        HalfW-1:0] step_high_q;
  logic                     step_q;

  assign step_low = {1'b0, time_i[HalfW-1:0]} - {1'b0, sample_q[HalfW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_low_q    <= '0;
      step_borrow_q <= 1'b0;
      step_high_q   <= '0;
      step_q        <= 1'b0;
    end else begin
      step_low_q    <= step_low[HalfW-1:StepShift];
      step_borrow_q <= step_low[HalfW];
      step_high_q   <= time_i[63:HalfW] - sample_q[63:HalfW];
      step_q        <= (step_high_q != {{(HalfW - 1) {1'b0}}, step_borrow_q}) || (step_low_q != '0);
    end
  end

  // Division: remainder of dividend_q by the interval, one bit per two cycles
  ts_t              dividend_q;
  ts_t              divisor_time_q;
  ts_t              remainder_q;
  logic [     64:0] candidate_q;
  logic [HalfW-1:0] diff_low_q;
  logic             borrow_q;
  logic [      5:0] bit_count_q;
  logic             setup_q;
  logic             catch_up_q;
  logic             step_seen_q;
  logic [      1:0] settle_q;
  logic [     64:0] candidate;
  logic [  HalfW:0] diff_low;
  logic [HalfW+1:0] diff_high;
  logic [  HalfW:0] sub_low;
  logic [HalfW-1:0] sub_high;
  logic [  HalfW:0] add_low;
  logic [  HalfW:0] add_high;

  assign candidate = {remainder_q, dividend_q[63]};
  assign diff_low = {1'b0, candidate[HalfW-1:0]} - {1'b0, period_q[HalfW-1:0]};
  assign diff_high = {1'b0, candidate_q[64:HalfW]} - {2'b0, period_q[63:HalfW]}
                   - {{(HalfW + 1) {1'b0}}, borrow_q};
  assign sub_low = {1'b0, divisor_time_q[HalfW-1:0]} - {1'b0, remainder_q[HalfW-1:0]};
  assign sub_high  = divisor_time_q[63:HalfW] - remainder_q[63:HalfW]
                   - {{(HalfW - 1) {1'b0}}, borrow_q};
  assign add_low = {1'b0, next_q[HalfW-1:0]} + {1'b0, period_q[HalfW-1:0]};
  assign add_high  = {1'b0, next_q[63:HalfW]} + {1'b0, period_q[63:HalfW]}
                   + {{HalfW{1'b0}}, borrow_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= TickOff;
      next_q         <= '0;
      after_q        <= '0;
      dividend_q     <= '0;
      divisor_time_q <= '0;
      remainder_q    <= '0;
      candidate_q    <= '0;
      diff_low_q     <= '0;
      borrow_q       <= 1'b0;
      bit_count_q    <= '0;
      setup_q        <= 1'b0;
      catch_up_q     <= 1'b0;
      step_seen_q    <= 1'b0;
      settle_q       <= '0;
    end else if (restart) begin
      // We restart on the time that due was worked out for, so a multiple
      // crossed in the last two cycles, which is not due yet, falls to the new
      // interval instead of between the two. Until the division ends, this
      // time bounds the first tick.
      state_q        <= (tick_interval_i == '0) ? TickOff : TickDivLow;
      next_q         <= compared_q;
      after_q        <= '1;
      dividend_q     <= compared_q;
      divisor_time_q <= compared_q;
      remainder_q    <= '0;
      bit_count_q    <= '0;
      setup_q        <= 1'b1;
      catch_up_q     <= 1'b0;
      step_seen_q    <= 1'b0;
    end else begin
      if (step_q) begin
        step_seen_q <= 1'b1;
      end

      unique case (state_q)
        TickOff: begin
        end

        TickDivLow: begin
          candidate_q <= candidate;
          diff_low_q  <= diff_low[HalfW-1:0];
          borrow_q    <= diff_low[HalfW];
          state_q     <= TickDivHigh;
        end

        TickDivHigh: begin
          if (!diff_high[HalfW+1]) begin
            remainder_q <= {diff_high[HalfW-1:0], diff_low_q};
          end else begin
            remainder_q <= candidate_q[63:0];
          end
          dividend_q  <= {dividend_q[62:0], 1'b0};
          bit_count_q <= bit_count_q + 6'd1;
          state_q     <= (bit_count_q == 6'd63) ? TickSubLow : TickDivLow;
        end

        // Largest multiple not above the divided time
        TickSubLow: begin
          next_q[HalfW-1:0] <= sub_low[HalfW-1:0];
          borrow_q <= sub_low[HalfW];
          state_q <= TickSubHigh;
        end

        TickSubHigh: begin
          next_q[63:HalfW] <= sub_high;
          borrow_q <= 1'b0;
          state_q <= TickAddLow;
        end

        TickAddLow: begin
          after_q[HalfW-1:0] <= add_low[HalfW-1:0];
          borrow_q <= add_low[HalfW];
          state_q <= TickAddHigh;
        end

        // A sum past the top of time saturates, so that tick never comes
        TickAddHigh: begin
          borrow_q <= 1'b0;
          if (add_high[HalfW]) begin
            after_q <= '1;
          end else begin
            after_q[63:HalfW] <= add_high[HalfW-1:0];
          end
          if (setup_q) begin
            setup_q <= 1'b0;
            state_q <= TickAddLow;
            next_q  <= add_high[HalfW] ? '1 : {add_high[HalfW-1:0], after_q[HalfW-1:0]};
          end else if (catch_up_q) begin
            catch_up_q <= 1'b0;
            state_q    <= TickFire;
          end else begin
            state_q  <= TickSettle;
            settle_q <= '0;
          end
        end

        TickSettle: begin
          settle_q <= settle_q + 2'd1;
          if (settle_q == 2'd1) begin
            state_q <= TickRun;
          end
        end

        TickRun: begin
          if (due && passed_two && (step_seen_q || step_q)) begin
            dividend_q     <= compared_q;
            divisor_time_q <= compared_q;
            remainder_q    <= '0;
            bit_count_q    <= '0;
            catch_up_q     <= 1'b1;
            step_seen_q    <= 1'b0;
            state_q        <= TickDivLow;
          end else if (due) begin
            state_q <= TickFire;
          end else begin
            step_seen_q <= 1'b0;
          end
        end

        TickFire: begin
          if (tick_take_i) begin
            next_q   <= after_q;
            borrow_q <= 1'b0;
            state_q  <= TickAddLow;
          end
        end

        default: state_q <= TickOff;
      endcase
    end
  end

  // A catch-up division leaves the multiple in next_q and fires it at once,
  // because time cannot have gone below it.
  assign tick_valid_o  = state_q == TickFire;
  assign tick_stamp_o  = next_q;
  assign bound_valid_o = state_q != TickOff;
  assign bound_o       = setup_q ? divisor_time_q : next_q;

  `AME_ASSERT(TickOnlyWhenOn, tick_valid_o |-> (interval_q != '0), clk_i, rst_ni)
  `AME_ASSERT(PeriodAtLeastMin_A, period_q == '0 || period_q >= MinInterval, clk_i, rst_ni)
  `AME_ASSERT(PeriodZeroWhenOff_A, (period_q == '0) == (interval_q == '0), clk_i, rst_ni)
  `AME_ASSERT(TakeOnlyWhenValid, tick_take_i |-> tick_valid_o, clk_i, rst_ni)
  `AME_ASSERT(WaitingTickKept, (tick_valid_o && !tick_take_i) |=> tick_valid_o, clk_i, rst_ni)

endmodule
