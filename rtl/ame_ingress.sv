`include "ame_assert.svh"

// One order-entry port. We frame AXI4-Stream beats into 32-byte messages, run
// the drop checks on the timestamp in 32-bit halves while the later beats
// arrive, and decide in the cycle after tlast. Accepted orders go to a 64-entry
// buffer whose two oldest entries sit in flops (head and next), so a new head
// shows the cycle after a pop as long as pops are at least three cycles apart.
module ame_ingress
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input ts_t  time_i,
    input ts_t  future_bound_i,

    // Order entry
    input  logic             s_tvalid_i,
    output logic             s_tready_o,
    input  logic [BeatW-1:0] s_tdata_i,
    input  logic [KeepW-1:0] s_tkeep_i,
    input  logic             s_tlast_i,

    // Sequencer
    input  port_state_e port_state_i,
    input  ts_t         join_ts_i,
    input  logic        flush_i,
    output logic        head_valid_o,
    output order_msg_t  head_o,
    input  logic        pop_i,
    output ts_t         watermark_o,
    output logic        drop_o
);

  localparam int unsigned PtrW = $clog2(IngressDepth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned HalfW = 32;
  localparam logic [KeepW-1:0] FullKeep = '1;

  typedef logic [CountW-1:0] count_t;

  // Port state
  logic        port_open;
  port_state_e state_prev_q;
  logic        join_entry;

  assign port_open  = (port_state_i == PORT_JOINING) || (port_state_i == PORT_LIVE);
  assign join_entry = (port_state_i == PORT_JOINING) && (state_prev_q != PORT_JOINING);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_prev_q <= PORT_DOWN;
    end else begin
      state_prev_q <= port_state_i;
    end
  end

  // Framing
  logic            beat_fire;
  logic            first_beat;
  logic            last_fire;
  logic            in_msg_q;
  logic [     1:0] beat_q;
  logic            long_q;
  logic            open_q;
  logic [MsgW-1:0] msg_q;
  logic            keep_bad_q;
  logic            state_bad_q;
  logic            type_bad_q;
  logic            heartbeat_q;

  assign s_tready_o = in_msg_q || open_q;
  assign beat_fire  = s_tvalid_i && s_tready_o;
  assign first_beat = beat_fire && !in_msg_q;
  assign last_fire  = beat_fire && s_tlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_msg_q <= 1'b0;
      beat_q   <= '0;
      long_q   <= 1'b0;
    end else if (beat_fire) begin
      in_msg_q <= !s_tlast_i;
      beat_q   <= first_beat ? 2'd1 : beat_q + 2'd1;
      long_q   <= !first_beat && !s_tlast_i && (long_q || (beat_q == 2'd3));
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire && !long_q) begin
      msg_q[BeatW*(first_beat?0 : int'(beat_q))+:BeatW] <= s_tdata_i;
    end
  end

  // Sticky per-message flags, restarted by the first beat. The state is
  // sampled every cycle of the message, not just on beats, so a port that
  // leaves and comes back during a gap between beats still drops it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_bad_q  <= 1'b0;
      state_bad_q <= 1'b0;
      type_bad_q  <= 1'b0;
      heartbeat_q <= 1'b0;
    end else begin
      if (first_beat) begin
        keep_bad_q  <= s_tkeep_i != FullKeep;
        state_bad_q <= !port_open;
      end else begin
        if (beat_fire) begin
          keep_bad_q <= keep_bad_q || (s_tkeep_i != FullKeep);
        end
        if (in_msg_q) begin
          state_bad_q <= state_bad_q || !port_open;
        end
      end
      if (beat_fire && in_msg_q && !long_q && (beat_q == 2'd1)) begin
        type_bad_q  <= (s_tdata_i[39:32] == 8'd0) || (s_tdata_i[39:32] > 8'(MSG_HEARTBEAT));
        heartbeat_q <= s_tdata_i[39:32] == 8'(MSG_HEARTBEAT);
      end
    end
  end

  // End of message, decided in the cycle after tlast
  logic end_q;
  logic frame_bad_q;
  logic end_keep_bad_q;
  logic end_state_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q           <= 1'b0;
      frame_bad_q     <= 1'b0;
      end_keep_bad_q  <= 1'b0;
      end_state_bad_q <= 1'b0;
    end else begin
      end_q <= last_fire;
      if (last_fire) begin
        frame_bad_q     <= first_beat || long_q || (beat_q != 2'd3);
        end_keep_bad_q  <= (first_beat ? 1'b0 : keep_bad_q) || (s_tkeep_i != FullKeep);
        end_state_bad_q <= (first_beat ? 1'b0 : state_bad_q) || !port_open;
      end
    end
  end

  // Timestamp checks: stage 1 takes the low halves, stage 2 the high halves
  // and the low half of the future bound, stage 3 its high half. A message
  // of four beats decides no earlier than the cycle after stage 3.
  ts_t              ts_q;
  ts_t              time_q;
  logic [      3:1] stage_q;
  logic [HalfW-1:0] limit_lo_q;
  logic             limit_carry_q;
  logic [HalfW-1:0] limit_hi_q;
  logic             limit_overflow_q;
  logic             bound_set_q;
  logic             regress_lo_q;
  logic             stale_lo_q;
  logic             future_lo_q;
  logic             regress_q;
  logic             stale_q;
  logic             future_q;
  logic [  HalfW:0] limit_lo_sum;
  logic [  HalfW:0] limit_hi_sum;
  ts_t              watermark_q;

  assign limit_lo_sum = {1'b0, time_q[HalfW-1:0]} + {1'b0, future_bound_i[HalfW-1:0]};
  assign limit_hi_sum = {1'b0, time_q[63:HalfW]} + {1'b0, future_bound_i[63:HalfW]}
                      + {{HalfW{1'b0}}, limit_carry_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[2:1], first_beat};
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_beat) begin
      ts_q   <= s_tdata_i;
      time_q <= time_i;
    end
    if (stage_q[1]) begin
      {limit_carry_q, limit_lo_q} <= limit_lo_sum;
      bound_set_q <= future_bound_i != '0;
      regress_lo_q <= ts_q[HalfW-1:0] < watermark_q[HalfW-1:0];
      stale_lo_q <= ts_q[HalfW-1:0] <= join_ts_i[HalfW-1:0];
    end
    if (stage_q[2]) begin
      {limit_overflow_q, limit_hi_q} <= limit_hi_sum;
      future_lo_q <= ts_q[HalfW-1:0] > limit_lo_q;
      regress_q   <= (ts_q[63:HalfW] < watermark_q[63:HalfW])
                   || ((ts_q[63:HalfW] == watermark_q[63:HalfW]) && regress_lo_q);
      stale_q     <= (ts_q[63:HalfW] < join_ts_i[63:HalfW])
                   || ((ts_q[63:HalfW] == join_ts_i[63:HalfW]) && stale_lo_q);
    end
    if (stage_q[3]) begin
      future_q <= bound_set_q && !limit_overflow_q
                && ((ts_q[63:HalfW] > limit_hi_q)
                    || ((ts_q[63:HalfW] == limit_hi_q) && future_lo_q));
    end
  end

  // Verdict
  logic accept;
  logic accept_data;
  logic reject;

  assign accept = end_q && !frame_bad_q && !end_keep_bad_q && !end_state_bad_q && !type_bad_q
                && !regress_q && !stale_q && !future_q && port_open && !flush_i;
  assign accept_data = accept && !heartbeat_q;
  assign reject = end_q && !accept;

  // Watermark
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q <= '0;
    end else if (join_entry) begin
      watermark_q <= join_ts_i;
    end else if (accept) begin
      watermark_q <= ts_q;
    end
  end

  // Buffer: head and next in flops, the rest in the RAM
  logic              pop;
  logic              head_valid_q;
  logic              next_valid_q;
  logic   [MsgW-1:0] head_q;
  logic   [MsgW-1:0] next_q;
  logic              read_pending_q;
  count_t            ram_count_q;
  logic   [PtrW-1:0] write_ptr_q;
  logic   [PtrW-1:0] read_ptr_q;
  logic              shifted_head_valid;
  logic              shifted_next_valid;
  logic              bypass;
  logic              ram_write;
  logic              ram_read;
  logic              arrive;
  logic   [MsgW-1:0] arrive_data;
  logic   [MsgW-1:0] ram_rdata;
  logic   [     1:0] occupancy;

  assign pop = pop_i && head_valid_q && !flush_i;
  assign shifted_head_valid = pop ? next_valid_q : head_valid_q;
  assign shifted_next_valid = !pop && next_valid_q;

  assign bypass = accept_data && (ram_count_q == '0) && !read_pending_q
                && !(shifted_head_valid && shifted_next_valid);
  assign ram_write = accept_data && !bypass;
  assign arrive = read_pending_q || bypass;
  assign arrive_data = read_pending_q ? ram_rdata : msg_q;

  assign occupancy = 2'(shifted_head_valid) + 2'(shifted_next_valid) + 2'(arrive);
  assign ram_read = (ram_count_q != '0) && !ram_write && (occupancy < 2'd2) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q   <= 1'b0;
      next_valid_q   <= 1'b0;
      read_pending_q <= 1'b0;
      ram_count_q    <= '0;
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
    end else if (flush_i) begin
      head_valid_q   <= 1'b0;
      next_valid_q   <= 1'b0;
      read_pending_q <= 1'b0;
      ram_count_q    <= '0;
      read_ptr_q     <= write_ptr_q;
    end else begin
      head_valid_q   <= shifted_head_valid || arrive;
      next_valid_q   <= shifted_next_valid || (arrive && shifted_head_valid);
      read_pending_q <= ram_read;
      ram_count_q    <= ram_count_q + count_t'(ram_write) - count_t'(ram_read);
      if (ram_write) begin
        write_ptr_q <= write_ptr_q + PtrW'(1);
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + PtrW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop && next_valid_q) begin
      head_q <= next_q;
    end
    if (arrive && !shifted_head_valid) begin
      head_q <= arrive_data;
    end
    if (arrive && shifted_head_valid) begin
      next_q <= arrive_data;
    end
  end

  ame_ram_sp #(
      .DEPTH(IngressDepth),
      .WIDTH(MsgW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_write || ram_read),
      .we_i   (ram_write),
      .addr_i (ram_write ? write_ptr_q : read_ptr_q),
      .wdata_i(msg_q),
      .rdata_o(ram_rdata)
  );

  // Credit: stored messages plus those between first beat and verdict
  count_t stored_q;
  count_t stored_d;
  logic [1:0] reserved_q;
  logic [1:0] reserved_d;

  assign stored_d   = flush_i ? '0 : stored_q + count_t'(accept_data) - count_t'(pop);
  assign reserved_d = reserved_q + 2'(first_beat) - 2'(end_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q   <= '0;
      reserved_q <= '0;
      open_q     <= 1'b0;
    end else begin
      stored_q <= stored_d;
      reserved_q <= reserved_d;
      open_q     <= init_done_i && port_open
                  && ((stored_d + count_t'(reserved_d)) < count_t'(IngressDepth));
    end
  end

  // Drops: a rejected message pulses at once, flushed ones are paid out one
  // per cycle in the cycles without a rejection
  logic [CountW:0] flush_owed_q;
  logic            pay_flush;
  logic            drop_q;

  assign pay_flush = !reject && (flush_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_owed_q <= '0;
      drop_q       <= 1'b0;
    end else begin
      flush_owed_q <= flush_owed_q - (CountW + 1)'(pay_flush)
                    + (flush_i ? (CountW + 1)'(stored_q) : '0);
      drop_q <= reject || pay_flush;
    end
  end

  // Outputs
  assign head_valid_o = head_valid_q;
  assign head_o       = order_msg_t'(head_q);
  assign watermark_o  = watermark_q;
  assign drop_o       = drop_q;

  // Checks
  `AME_ASSERT(PopHasHead, pop_i |-> head_valid_q, clk_i, rst_ni)
  `AME_ASSERT(PopNotFlush, !(pop_i && flush_i), clk_i, rst_ni)
  `AME_ASSERT(EmptyBehindHead,
              !head_valid_q |-> (!next_valid_q && ram_count_q == '0 && !read_pending_q), clk_i,
              rst_ni)
  `AME_ASSERT(
      StoredMatches,
      stored_q == count_t'(head_valid_q) + count_t'(next_valid_q) + count_t'(read_pending_q) + ram_count_q,
      clk_i, rst_ni)
  `AME_ASSERT(CreditBound, (stored_q + count_t'(reserved_q)) <= count_t'(IngressDepth), clk_i,
              rst_ni)
  `AME_ASSERT(NoBubbleInMessage, in_msg_q |-> s_tready_o, clk_i, rst_ni)
  `AME_ASSERT(WatermarkForward, (accept && !join_entry) |=> (watermark_q == $past(ts_q)), clk_i,
              rst_ni)
  `AME_ASSERT(FlushOwedBound, flush_owed_q <= (CountW + 1)'(2 * IngressDepth), clk_i, rst_ni)
  `AME_ASSERT_KNOWN(ReadyKnown, s_tready_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(HeadValidKnown, head_valid_o, clk_i, rst_ni)

  // Drops by kind
  `AME_COVER(DropFrame_C, reject && frame_bad_q, clk_i, rst_ni)
  `AME_COVER(DropKeep_C, reject && end_keep_bad_q, clk_i, rst_ni)
  `AME_COVER(DropType_C, reject && type_bad_q, clk_i, rst_ni)
  `AME_COVER(DropRegress_C, reject && regress_q, clk_i, rst_ni)
  `AME_COVER(DropStale_C, reject && stale_q && !regress_q, clk_i, rst_ni)
  `AME_COVER(DropFuture_C, reject && future_q, clk_i, rst_ni)

endmodule
