`include "ame_assert.svh"

// Fair merge of the eight ports and the internal event queue. Every source
// offers a key (timestamp, class, rank): a port with a head offers the head,
// a live port without one offers its watermark, and an empty event queue
// offers its time mark. The smallest key is released when it belongs to a real
// head. We snapshot the keys and pick the winner through a tree of compares in
// three registered stages, and a release voids the stages behind it, so each
// decision is made on data taken after the previous release landed.
module ame_sequencer
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input ts_t  time_i,
    input ts_t  silence_bound_i,
    input ts_t  tick_interval_i,
    input logic [7:0] snapshot_depth_i,

    // Ingress ports
    input  logic        head_valid_i[NumPorts],
    input  order_msg_t  head_i      [NumPorts],
    output logic        pop_o       [NumPorts],
    input  ts_t         watermark_i [NumPorts],
    output port_state_e port_state_o[NumPorts],
    output ts_t         join_ts_o   [NumPorts],
    output logic        flush_o     [NumPorts],

    // Configuration and requests
    input  logic                        port_enable_write_i,
    input  logic         [         7:0] port_enable_data_i,
    output logic         [NumPorts-1:0] port_enabled_o,
    input  session_cfg_t                session_cfg_i      [NumPorts],
    input  logic                        cmd_valid_i,
    output logic                        cmd_ready_o,
    input  command_t                    cmd_i,
    output logic                        resume_o,
    input  logic                        slow_consumer_i    [NumPorts],
    input  conn_t                       connection_i       [NumPorts],
    input  logic                        journal_stall_i,
    input  logic                        hold_i,

    // Sequenced output
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output seq_item_t out_o,
    output logic      released_o
);

  localparam int unsigned NumSrc = NumPorts + 1;
  localparam int unsigned EventSrc = NumPorts;
  localparam int unsigned HalfW = 32;

  typedef logic [PortW-1:0] rank_t;
  typedef logic [NumSrc-1:0] src_mask_t;

  function automatic logic live_like(port_state_e state);
    return (state == PORT_LIVE) || (state == PORT_LEAVING);
  endfunction

  // Tick source and event queue
  logic              tick_valid;
  ts_t               tick_stamp;
  logic              tick_take;
  logic              tick_bound_valid;
  ts_t               tick_bound;
  logic              dead_request     [NumPorts];
  logic              up_request       [NumPorts];
  logic              down_request     [NumPorts];
  logic              up_pending       [NumPorts];
  logic              down_pending     [NumPorts];
  logic              entered_valid;
  event_code_e       entered_code;
  logic        [7:0] entered_session;
  ts_t               entered_stamp;
  logic              event_valid;
  event_msg_t        event_head;
  logic              event_pop;
  ts_t               time_mark;

  ame_seq_tick u_tick (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .tick_interval_i(tick_interval_i),
      .tick_valid_o   (tick_valid),
      .tick_stamp_o   (tick_stamp),
      .tick_take_i    (tick_take),
      .bound_valid_o  (tick_bound_valid),
      .bound_o        (tick_bound)
  );

  ame_seq_event_queue u_events (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_i            (time_i),
      .tick_valid_i      (tick_valid),
      .tick_stamp_i      (tick_stamp),
      .tick_take_o       (tick_take),
      .tick_bound_valid_i(tick_bound_valid),
      .tick_bound_i      (tick_bound),
      .snapshot_depth_i  (snapshot_depth_i),
      .dead_i            (dead_request),
      .up_i              (up_request),
      .down_i            (down_request),
      .session_cfg_i     (session_cfg_i),
      .slow_consumer_i   (slow_consumer_i),
      .connection_i      (connection_i),
      .journal_stall_i   (journal_stall_i),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_ready_o       (cmd_ready_o),
      .cmd_i             (cmd_i),
      .up_pending_o      (up_pending),
      .down_pending_o    (down_pending),
      .entered_valid_o   (entered_valid),
      .entered_code_o    (entered_code),
      .entered_session_o (entered_session),
      .entered_stamp_o   (entered_stamp),
      .head_valid_o      (event_valid),
      .head_o            (event_head),
      .pop_i             (event_pop),
      .time_mark_o       (time_mark)
  );

  // A resume-all clears the journal stall status in the cycle it enters the
  // event queue, because a stall raised from then on is queued behind it.
  assign resume_o = cmd_valid_i && cmd_ready_o && (cmd_i.code == CMD_RESUME_ALL);

  // Release stage signals, used by the port states below
  logic                    act;
  src_mask_t               win_q;
  logic                    act_event;
  logic        [PortW-1:0] win_port;
  rank_t                   released_rank;
  port_state_e             state_q       [NumPorts];

  assign act_event = act && win_q[EventSrc];

  // Silence check, one port per cycle. The bound is added to the watermark as
  // it is sampled, the sum is compared with the time sampled in the same
  // cycle, and the verdict then waits two more cycles, which places a death 5
  // to 13 cycles after the bound has passed. Each stage holds a different
  // port.
  logic [   PortW-1:0] silence_port_q;
  logic                silence_valid_q;
  logic [         4:2] silence_past_q;
  logic [   PortW-1:0] silence_at_q [4:1];
  ts_t                 silence_time_q;
  ts_t                 silence_limit_q;
  logic                silence_overflow_q;
  logic [        64:0] silence_sum;
  logic                silence_start;
  logic [   PortW-1:0] dying_port;
  logic [NumPorts-1:0] dying_ready;
  logic [NumPorts-1:0] dies;
  logic                dying;

  assign silence_start = (state_q[silence_port_q] == PORT_LIVE)
                       && !head_valid_i[silence_port_q] && !down_pending[silence_port_q]
                       && (silence_bound_i != '0);
  assign silence_sum = {1'b0, watermark_i[silence_port_q]} + {1'b0, silence_bound_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silence_port_q  <= '0;
      silence_valid_q <= '0;
      silence_past_q  <= '0;
    end else begin
      silence_port_q      <= silence_port_q + PortW'(1);
      silence_valid_q     <= silence_start;
      silence_past_q[2]   <= silence_valid_q && !silence_overflow_q
                           && (silence_time_q > silence_limit_q);
      silence_past_q[4:3] <= silence_past_q[3:2];
    end
  end

  always_ff @(posedge clk_i) begin
    silence_at_q[1] <= silence_port_q;
    for (int s = 2; s <= 4; s++) begin
      silence_at_q[s] <= silence_at_q[s-1];
    end
    silence_time_q                        <= time_i;
    {silence_overflow_q, silence_limit_q} <= silence_sum;
  end

  assign dying_port = silence_at_q[4];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      dying_ready[p] = silence_past_q[4] && (dying_port == PortW'(p))
                     && (state_q[p] == PORT_LIVE) && !down_pending[p];
      dies[p] = dying_ready[p] && !head_valid_i[p];
    end
  end

  assign dying = dies != '0;

  // Port enable writes. A port changes state only when its event enters the
  // queue, so a write also counts the requests still waiting and a death in
  // the same cycle. The enabled view given to the registers follows a write
  // at once, before the event has been taken.
  typedef struct packed {
    logic up;
    logic down;
    logic enabled;
  } enable_view_t;

  function automatic enable_view_t enable_view(port_state_e state, logic death, logic up_waits,
                                               logic down_waits, logic write, logic value);
    enable_view_t view;
    logic         enabled_like;
    logic         disabled_like;
    enabled_like = ((((state == PORT_JOINING) || (state == PORT_LIVE)) && !death) || up_waits)
                 && !down_waits;
    disabled_like = ((state == PORT_DOWN) || (state == PORT_DEAD) || death) && !up_waits;
    view.up = write && value && disabled_like;
    view.down = write && !value && enabled_like;
    view.enabled = (enabled_like || view.up) && !view.down;
    return view;
  endfunction

  // The view and the requests are worked out for a port with a head and for
  // one without, and head_valid_i picks between them last, because here that
  // input reaches an output of the unit. The keep attribute holds the two
  // apart, so that synthesis does not fold the head back into earlier gates.
  (* keep *) enable_view_t [NumPorts-1:0] view_with_head;
  (* keep *) enable_view_t [NumPorts-1:0] view_without_head;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      view_with_head[p] = enable_view(state_q[p], 1'b0, up_pending[p], down_pending[p],
                                      port_enable_write_i, port_enable_data_i[p]);
      view_without_head[p] = enable_view(state_q[p], dying_ready[p], up_pending[p],
                                         down_pending[p], port_enable_write_i,
                                         port_enable_data_i[p]);
      {up_request[p], down_request[p], port_enabled_o[p]} = head_valid_i[p] ? view_with_head[p]
                                                                            : view_without_head[p];
    end
  end

  // Port states
  ts_t              join_ts_q  [NumPorts];
  logic             flush_q    [NumPorts];
  logic [PortW-1:0] event_port;

  assign event_port = event_head.session[PortW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        state_q[p]   <= PORT_DOWN;
        join_ts_q[p] <= '0;
        flush_q[p]   <= 1'b0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        flush_q[p] <= 1'b0;

        // Released events
        if (act_event && (event_port == PortW'(p))) begin
          if ((event_head.code == EV_PORT_UP) && (state_q[p] == PORT_JOINING)) begin
            state_q[p] <= PORT_LIVE;
          end
          if ((event_head.code == EV_PORT_DOWN) && (state_q[p] == PORT_LEAVING)) begin
            state_q[p] <= PORT_DOWN;
            flush_q[p] <= 1'b1;
          end
        end

        // Events entering the queue
        if (entered_valid && (entered_session == 8'(p))) begin
          if (entered_code == EV_PORT_UP) begin
            state_q[p]   <= PORT_JOINING;
            join_ts_q[p] <= entered_stamp;
          end
          if (entered_code == EV_PORT_DOWN) begin
            state_q[p] <= PORT_LEAVING;
          end
        end

        if (dies[p]) begin
          state_q[p] <= PORT_DEAD;
          flush_q[p] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      dead_request[p] = dies[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_state_o[p] = state_q[p];
      join_ts_o[p]    = join_ts_q[p];
      flush_o[p]      = flush_q[p];
    end
  end

  // Ranks
  rank_t rank_q[NumPorts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        rank_q[p] <= rank_t'(p);
      end
    end else if (act && !act_event) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (win_q[p]) begin
          rank_q[p] <= rank_t'(NumPorts - 1);
        end else if (rank_q[p] > released_rank) begin
          rank_q[p] <= rank_q[p] - rank_t'(1);
        end
      end
    end
  end

  // Merge tree. A port key is {infinite, stamp, rank}, so one compare orders
  // two ports, and infinite keys sort last. The ports are taken down to two
  // candidates as the keys are snapshot, and the next stage picks one of them
  // and meets the event source with it. Ranks are read live, because only a
  // release changes them and a release voids every stage behind it.
  typedef struct packed {
    logic             infinite;
    ts_t              stamp;
    rank_t            rank;
    logic             head;
    logic [PortW-1:0] port;
  } merge_key_t;

  function automatic merge_key_t earlier(merge_key_t first, merge_key_t second);
    return ({first.infinite, first.stamp, first.rank} < {second.infinite, second.stamp, second.rank})
         ? first : second;
  endfunction

  merge_key_t leaf     [NumPorts];
  merge_key_t pair_min [NumPorts/2];
  merge_key_t half_min [2];
  merge_key_t half_q   [2];
  ts_t        event_ts;
  ts_t        event_ts_q;
  logic       event_real_q;
  logic       key_valid_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      leaf[p].infinite = !live_like(state_q[p])
                       || ((state_q[p] == PORT_LEAVING) && !head_valid_i[p]);
      leaf[p].stamp    = head_valid_i[p] ? head_i[p].timestamp : watermark_i[p];
      leaf[p].rank     = rank_q[p];
      leaf[p].head     = live_like(state_q[p]) && head_valid_i[p];
      leaf[p].port     = PortW'(p);
    end
    for (int p = 0; p < NumPorts / 2; p++) begin
      pair_min[p] = earlier(leaf[2*p], leaf[2*p+1]);
    end
    for (int h = 0; h < 2; h++) begin
      half_min[h] = earlier(pair_min[2*h], pair_min[2*h+1]);
    end
  end

  assign event_ts = event_valid ? event_head.timestamp : time_mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= !act;
    end
  end

  always_ff @(posedge clk_i) begin
    half_q       <= half_min;
    event_ts_q   <= event_ts;
    event_real_q <= event_valid;
  end

  // Winner. The event source offers rank 0 and wins an exact tie. The winner
  // waits one more stage before it is used, which keeps a release four cycles
  // after the one before.
  merge_key_t port_min;
  logic       event_first;
  src_mask_t  winner;
  src_mask_t  winner_q;
  logic       cmp_valid_q;
  logic       win_valid_q;

  assign port_min = earlier(half_q[0], half_q[1]);
  assign event_first = !({port_min.infinite, port_min.stamp, port_min.rank}
                         < {1'b0, event_ts_q, rank_t'(0)});

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      winner[p] = !event_first && port_min.head && (port_min.port == PortW'(p));
    end
    winner[EventSrc] = event_first && event_real_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      winner_q    <= '0;
      win_valid_q <= 1'b0;
      win_q       <= '0;
    end else begin
      cmp_valid_q <= key_valid_q && !act;
      winner_q    <= winner;
      win_valid_q <= cmp_valid_q && !act && (winner_q != '0);
      win_q       <= winner_q;
    end
  end

  // Release
  logic                  out_valid_q;
  seq_item_t             out_q;
  logic                  released_q;
  logic      [HalfW-1:0] gseq_low_q;
  logic      [HalfW-1:0] gseq_high_q;
  logic                  gseq_low_full_q;

  always_comb begin
    win_port = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (win_q[p]) begin
        win_port = PortW'(p);
      end
    end
  end

  assign released_rank = rank_q[win_port];
  assign act = win_valid_q && init_done_i && !out_valid_q && (win_q[EventSrc] || !hold_i);
  assign event_pop = act_event;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      pop_o[p] = act && win_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      released_q      <= 1'b0;
      gseq_low_q      <= 32'd1;
      gseq_high_q     <= '0;
      gseq_low_full_q <= 1'b0;
    end else begin
      released_q      <= act;
      gseq_low_full_q <= gseq_low_q == '1;
      if (act) begin
        out_valid_q <= 1'b1;
        gseq_low_q  <= gseq_low_q + 32'd1;
        if (gseq_low_full_q) begin
          gseq_high_q <= gseq_high_q + 32'd1;
        end
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (act) begin
      out_q.gseq     <= {gseq_high_q, gseq_low_q};
      out_q.is_event <= act_event;
      out_q.port     <= act_event ? event_port : win_port;
      out_q.payload  <= act_event ? MsgW'(event_head) : MsgW'(head_i[win_port]);
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;
  assign released_o  = released_q;

  // Release rule on the live inputs in the release cycle. The decision was
  // made on older data, but heads, watermarks and the time mark only move
  // forward in between, so it must still hold.
  ts_t  release_ts;
  logic release_ok;

  assign release_ts = act_event ? event_head.timestamp : head_i[win_port].timestamp;

  always_comb begin
    ts_t  bound;
    logic later_rank;
    release_ok = 1'b1;
    for (int q = 0; q < NumPorts; q++) begin
      bound = head_valid_i[q] ? head_i[q].timestamp : watermark_i[q];
      later_rank = act_event || (rank_q[q] > released_rank);
      if (act_event || (PortW'(q) != win_port)) begin
        if ((state_q[q] == PORT_LIVE) || ((state_q[q] == PORT_LEAVING) && head_valid_i[q])) begin
          release_ok = release_ok
                     && ((bound > release_ts) || ((bound == release_ts) && later_rank));
        end
      end
    end
    if (!act_event) begin
      release_ok = release_ok && (event_valid ? (event_head.timestamp > release_ts)
                                              : (time_mark > release_ts));
    end
  end

  // Checks
  logic [NumPorts-1:0] rank_seen;

  always_comb begin
    rank_seen = '0;
    for (int p = 0; p < NumPorts; p++) begin
      rank_seen[rank_q[p]] = 1'b1;
    end
  end

  `AME_ASSERT(ReleaseOrder, act |-> release_ok, clk_i, rst_ni)
  `AME_ASSERT(ReleaseAfterInit, act |-> init_done_i, clk_i, rst_ni)
  `AME_ASSERT(ReleasedPortEligible, (act && !act_event) |-> (live_like(state_q[win_port]
                                    ) && head_valid_i[win_port] && !hold_i), clk_i, rst_ni)
  `AME_ASSERT(ReleasedEventPresent, act_event |-> event_valid, clk_i, rst_ni)
  `AME_ASSERT(OneWinner, win_valid_q |-> $onehot(win_q), clk_i, rst_ni)
  `AME_ASSERT(GseqStep, act |=> ({gseq_high_q, gseq_low_q} == $past({gseq_high_q, gseq_low_q})
                        + 64'd1), clk_i, rst_ni)
  `AME_ASSERT(GseqHolds, !act |=> $stable({gseq_high_q, gseq_low_q}), clk_i, rst_ni)
  `AME_ASSERT(GseqOut, act |=> (out_q.gseq + 64'd1 == {gseq_high_q, gseq_low_q}), clk_i, rst_ni)
  `AME_ASSERT(RanksPermutation, rank_seen == '1, clk_i, rst_ni)
  `AME_ASSERT(ReleaseSpacing, act |=> !act [* 3], clk_i, rst_ni)
  `AME_ASSERT_HANDSHAKE(OutHandshake, out_valid_o, out_ready_i, out_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Cover points
  logic tie_passed;
  logic death_with_head;
  logic event_ties_port;

  always_comb begin
    tie_passed = 1'b0;
    death_with_head = 1'b0;
    event_ties_port = 1'b0;
    for (int q = 0; q < NumPorts; q++) begin
      if ((PortW'(q) != win_port) && (state_q[q] == PORT_LIVE) && !head_valid_i[q]
          && (watermark_i[q] == release_ts) && (rank_q[q] > released_rank)) begin
        tie_passed = 1'b1;
      end
      if ((PortW'(q) != dying_port) && live_like(state_q[q]) && head_valid_i[q]) begin
        death_with_head = 1'b1;
      end
      if (live_like(state_q[q]) && head_valid_i[q] && (head_i[q].timestamp == release_ts)) begin
        event_ties_port = 1'b1;
      end
    end
  end

  `AME_COVER(EqualWatermarkPassed_C, act && !act_event && tie_passed, clk_i, rst_ni)
  `AME_COVER(DeathWhileHeadWaits_C, dying && death_with_head, clk_i, rst_ni)
  `AME_COVER(EventBeforeEqualHead_C, act_event && event_ties_port, clk_i, rst_ni)
`endif

`ifdef FORMAL
  // One-expression forms of the checks above for SymbiYosys
  always @(*) begin
    if (rst_ni) begin
      assert (!act || release_ok);
      assert (!act || init_done_i);
      assert (!act || act_event || (live_like(state_q[win_port]) && head_valid_i[win_port]));
      assert (rank_seen == '1);
    end
  end
`endif

endmodule
