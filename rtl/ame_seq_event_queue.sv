`include "ame_assert.svh"

// Internal event source of the sequencer. Requests are latched per source,
// taken one at a time in fixed priority, stamped with time_i and queued. Ticks
// stay in the timer and meet the queue head at a one-entry release slot, which
// takes whichever has the lower stamp, so a tick the timer raises late still
// keeps its multiple. We also publish a time mark: nothing that is not yet in
// the slot can be stamped below it. A slow-consumer request names its
// connection, and one of a connection whose successor's port-up has already
// been taken is dropped here.
module ame_seq_event_queue
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ts_t  time_i,

    // Tick source
    input  logic tick_valid_i,
    input  ts_t  tick_stamp_i,
    output logic tick_take_o,
    input  logic tick_bound_valid_i,
    input  ts_t  tick_bound_i,
    input  logic [7:0] snapshot_depth_i,

    // Requests, each held here until taken
    input  logic         dead_i         [NumPorts],
    input  logic         up_i           [NumPorts],
    input  logic         down_i         [NumPorts],
    input  session_cfg_t session_cfg_i  [NumPorts],
    input  logic         slow_consumer_i[NumPorts],
    input  conn_t        connection_i   [NumPorts],
    input  logic         journal_stall_i,
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    input  command_t     cmd_i,
    output logic         up_pending_o   [NumPorts],
    output logic         down_pending_o [NumPorts],

    // Entry notice, in the cycle an event is pushed
    output logic              entered_valid_o,
    output event_code_e       entered_code_o,
    output logic        [7:0] entered_session_o,
    output ts_t               entered_stamp_o,

    // Next event, from the release slot
    output logic       head_valid_o,
    output event_msg_t head_o,
    input  logic       pop_i,
    output ts_t        time_mark_o
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned HalfW = 32;

  // Every code is below 0x20 and every session below NumPorts, because the
  // register file refuses any other command, so the queue keeps only those
  // bits.
  localparam int unsigned CodeW = 5;

  typedef struct packed {
    ts_t              timestamp;
    logic [CodeW-1:0] code;
    logic [PortW-1:0] session;
    logic [7:0]       instrument;
    logic [63:0]      arg;
  } queued_event_t;

  localparam int unsigned QueuedW = $bits(queued_event_t);
  localparam int unsigned QueueLevelW = $clog2(QueueDepth + 1);

  typedef logic [NumPorts-1:0] port_mask_t;

  // Request latches
  port_mask_t dead_q;
  port_mask_t up_q;
  port_mask_t down_q;
  port_mask_t slow_q;
  logic       stall_q;
  port_mask_t dead_in;
  port_mask_t up_in;
  port_mask_t down_in;
  port_mask_t slow_in;
  port_mask_t slow_stale;
  port_mask_t clear_up;
  conn_t      up_count_q[NumPorts];
  conn_t      up_count  [NumPorts];

  // Port-ups taken, counting the one taken this cycle. A request is current
  // when its connection is the latest port-up taken. Every later port-up is
  // sequenced ahead of it, so a stale one would shut the new connection.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      up_count[p]   = up_count_q[p] + conn_t'(clear_up[p]);
      slow_stale[p] = slow_consumer_i[p] && (connection_i[p] != up_count[p]);
      dead_in[p]    = dead_i[p];
      up_in[p]      = up_i[p];
      down_in[p]    = down_i[p];
      slow_in[p]    = slow_consumer_i[p] && !slow_stale[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        up_count_q[p] <= '0;
      end
    end else begin
      up_count_q <= up_count;
    end
  end

  // Take: one event every second cycle at most, highest priority first
  logic                      stage_valid_q;
  logic                      push_ready;
  logic                      can_take;
  logic                      take;
  logic                      take_dead;
  logic                      take_port;
  logic                      take_slow;
  logic                      take_stall;
  logic                      take_cmd;
  logic          [PortW-1:0] dead_port;
  logic          [PortW-1:0] port_port;
  logic          [PortW-1:0] slow_port;
  port_mask_t                port_any;
  port_mask_t                clear_dead;
  port_mask_t                clear_down;
  port_mask_t                clear_slow;
  queued_event_t             taken;

  function automatic logic [PortW-1:0] lowest(port_mask_t mask);
    logic [PortW-1:0] index;
    index = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (mask[p]) begin
        index = PortW'(p);
      end
    end
    return index;
  endfunction

  assign port_any = up_q | down_q;
  assign dead_port = lowest(dead_q);
  assign port_port = lowest(port_any);
  assign slow_port = lowest(slow_q);
  assign can_take = !stage_valid_q && push_ready;

  // A slow-consumer request goes ahead of the port requests, because the
  // report that raised it was sequenced before any port event still waiting
  // here. It also keeps a port-up from being taken while it waits, so a
  // request that was current on arrival is still current when taken.
  assign take_slow = can_take && (slow_q != '0);
  assign take_dead = can_take && (slow_q == '0) && (dead_q != '0);
  assign take_port = can_take && (slow_q == '0) && (dead_q == '0) && (port_any != '0);
  assign take_stall = can_take && (slow_q == '0) && (dead_q == '0) && (port_any == '0) && stall_q;
  assign take_cmd = can_take && (slow_q == '0) && (dead_q == '0) && (port_any == '0) && !stall_q
                  && cmd_valid_i;
  assign take = take_slow || take_dead || take_port || take_stall || take_cmd;

  assign cmd_ready_o = can_take && (slow_q == '0) && (dead_q == '0) && (port_any == '0) && !stall_q;

  always_comb begin
    clear_dead      = '0;
    clear_up        = '0;
    clear_down      = '0;
    clear_slow      = '0;
    taken           = '0;
    taken.timestamp = time_i;
    if (take_slow) begin
      taken.code    = CodeW'(EV_SLOW_CONSUMER);
      taken.session = slow_port;
      clear_slow[slow_port] = 1'b1;
    end else if (take_dead) begin
      taken.code    = CodeW'(EV_PORT_DEAD);
      taken.session = dead_port;
      clear_dead[dead_port] = 1'b1;
    end else if (take_port) begin
      taken.session = port_port;
      if (up_q[port_port]) begin
        taken.code          = CodeW'(EV_PORT_UP);
        taken.arg[31:0]     = session_cfg_i[port_port];
        clear_up[port_port] = 1'b1;
      end else begin
        taken.code = CodeW'(EV_PORT_DOWN);
        clear_down[port_port] = 1'b1;
      end
    end else if (take_stall) begin
      taken.code = CodeW'(EV_JOURNAL_STALL);
    end else begin
      taken.code       = cmd_i.code[CodeW-1:0];
      taken.session    = cmd_i.session[PortW-1:0];
      taken.instrument = cmd_i.instrument;
      taken.arg        = cmd_i.arg;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q  <= '0;
      up_q    <= '0;
      down_q  <= '0;
      slow_q  <= '0;
      stall_q <= 1'b0;
    end else begin
      dead_q  <= (dead_q & ~clear_dead) | dead_in;
      up_q    <= (up_q & ~clear_up) | up_in;
      down_q  <= (down_q & ~clear_down) | down_in;
      slow_q  <= (slow_q & ~clear_slow) | slow_in;
      stall_q <= (stall_q && !take_stall) || journal_stall_i;
    end
  end

  // Stamp stage, so the entry notice and the push come from flops
  queued_event_t stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      stage_q <= taken;
    end
  end

  // Pending port requests include the one being stamped
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      up_pending_o[p] = up_q[p] || (stage_valid_q && (stage_q.code == CodeW'(EV_PORT_UP))
                                    && (stage_q.session == PortW'(p)));
      down_pending_o[p] = down_q[p] || (stage_valid_q && (stage_q.code == CodeW'(EV_PORT_DOWN))
                                        && (stage_q.session == PortW'(p)));
    end
  end

  // Queue
  logic                            queue_valid;
  logic                            queue_go;
  logic          [    QueuedW-1:0] queue_data;
  logic          [QueueLevelW-1:0] queue_level;
  queued_event_t                   queue_head;

  ame_fifo #(
      .DEPTH     (QueueDepth),
      .WIDTH     (QueuedW),
      .RAM_BACKED(1'b0)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(stage_valid_q),
      .push_ready_o(push_ready),
      .push_data_i (stage_q),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_go),
      .pop_data_o  (queue_data),
      .level_o     (queue_level)
  );

  assign queue_head = queued_event_t'(queue_data);

  // Release slot. The queue head is compared with the tick bound a cycle
  // ahead, and goes first only when it lies below it. When a tick waits, the
  // bound is its stamp, so the tick goes first on equal stamps. A compare is
  // used only while the head it was made on is still the head. The bound may
  // have moved since, but it only rises, or drops at an interval change to a
  // time no earlier than the stamp of any queued event, so a stale compare
  // never lets a head past a tick.
  logic          head_fresh_q;
  logic          head_bounded_q;
  logic          head_high_lt_q;
  logic          head_high_eq_q;
  logic          head_low_lt_q;
  logic          head_below;
  logic          tick_go;
  logic          slot_valid_q;
  queued_event_t slot_q;
  queued_event_t tick_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_fresh_q   <= 1'b0;
      head_bounded_q <= 1'b0;
    end else begin
      head_fresh_q   <= queue_valid && !queue_go;
      head_bounded_q <= tick_bound_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    head_high_lt_q <= queue_head.timestamp[63:HalfW] < tick_bound_i[63:HalfW];
    head_high_eq_q <= queue_head.timestamp[63:HalfW] == tick_bound_i[63:HalfW];
    head_low_lt_q  <= queue_head.timestamp[HalfW-1:0] < tick_bound_i[HalfW-1:0];
  end

  assign head_below = !head_bounded_q || head_high_lt_q || (head_high_eq_q && head_low_lt_q);
  assign queue_go = !slot_valid_q && head_fresh_q && head_below;
  assign tick_go = !slot_valid_q && tick_valid_i && !queue_go && (!queue_valid || head_fresh_q);
  assign tick_take_o = tick_go;

  always_comb begin
    tick_event           = '0;
    tick_event.timestamp = tick_stamp_i;
    tick_event.code      = CodeW'(EV_TICK);
    tick_event.arg[7:0]  = snapshot_depth_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
    end else if (queue_go || tick_go) begin
      slot_valid_q <= 1'b1;
    end else if (pop_i) begin
      slot_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_go) begin
      slot_q <= queue_head;
    end else if (tick_go) begin
      slot_q <= tick_event;
    end
  end

  always_comb begin
    head_o            = '0;
    head_o.timestamp  = slot_q.timestamp;
    head_o.code       = event_code_e'(8'(slot_q.code));
    head_o.session    = 8'(slot_q.session);
    head_o.instrument = slot_q.instrument;
    head_o.arg        = slot_q.arg;
  end

  assign head_valid_o      = slot_valid_q;
  assign entered_valid_o   = stage_valid_q;
  assign entered_code_o    = event_code_e'(8'(stage_q.code));
  assign entered_session_o = 8'(stage_q.session);
  assign entered_stamp_o   = stage_q.timestamp;

  // Time mark: the lowest of the tick bound, the queue head and time_i, with
  // time_i taken two cycles before the other two. The bound can drop to a
  // time two cycles old, and an event in the stamp stage was stamped a cycle
  // before, so the older time covers both. The mark is ready three cycles
  // after the sample, which is no later than an event taken in the sample
  // cycle can reach the slot.
  ts_t  time_late_q       [2];
  ts_t  mark_time_q;
  ts_t  mark_bound_q;
  ts_t  mark_head_q;
  logic mark_bound_valid_q;
  logic mark_head_valid_q;
  logic bound_below_time;
  logic head_below_time;
  logic head_below_bound;
  logic use_bound;
  logic use_head;
  ts_t  pick_mark_q;
  ts_t  time_mark_q;

  assign bound_below_time = mark_bound_q < mark_time_q;
  assign head_below_time = mark_head_q < mark_time_q;
  assign head_below_bound = mark_head_q < mark_bound_q;
  assign use_head = mark_head_valid_q && head_below_time && (!mark_bound_valid_q || head_below_bound);
  assign use_bound = mark_bound_valid_q && bound_below_time;

  // The lowest is picked in the cycle after the sample and held one more
  // cycle, which keeps the mark three cycles behind the sample.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_late_q[0]     <= '0;
      time_late_q[1]     <= '0;
      mark_time_q        <= '0;
      mark_bound_q       <= '0;
      mark_head_q        <= '0;
      mark_bound_valid_q <= 1'b0;
      mark_head_valid_q  <= 1'b0;
      pick_mark_q        <= '0;
      time_mark_q        <= '0;
    end else begin
      time_late_q[0]     <= time_i;
      time_late_q[1]     <= time_late_q[0];

      // Sample
      mark_time_q        <= time_late_q[1];
      mark_bound_q       <= tick_bound_i;
      mark_head_q        <= queue_head.timestamp;
      mark_bound_valid_q <= tick_bound_valid_i;
      mark_head_valid_q  <= queue_valid;

      // Pick
      if (use_head) begin
        pick_mark_q <= mark_head_q;
      end else if (use_bound) begin
        pick_mark_q <= mark_bound_q;
      end else begin
        pick_mark_q <= mark_time_q;
      end

      time_mark_q <= pick_mark_q;
    end
  end

  assign time_mark_o = time_mark_q;

  // Checks
  `AME_ASSERT(QueueOrdered,
              stage_valid_q |-> !(queue_valid && (stage_q.timestamp < queue_head.timestamp)),
              clk_i, rst_ni)
  `AME_ASSERT(PushHasRoom, stage_valid_q |-> push_ready, clk_i, rst_ni)
  `AME_ASSERT(PopHasHead, pop_i |-> slot_valid_q, clk_i, rst_ni)
  `AME_ASSERT(QueueLevelBound, queue_level <= QueueLevelW'(QueueDepth), clk_i, rst_ni)
  `AME_ASSERT(CommandCode,
              cmd_valid_i |-> ((cmd_i.code >= CMD_INSTR_STATE) && (cmd_i.code <= CMD_RESUME_ALL)),
              clk_i, rst_ni)
  `AME_ASSERT(CommandSession, cmd_valid_i |-> (cmd_i.session < 8'(NumPorts)), clk_i, rst_ni)
  `AME_ASSERT(TickAtBound, tick_valid_i |-> (tick_bound_valid_i && (tick_bound_i == tick_stamp_i)),
              clk_i, rst_ni)
  `AME_ASSERT(QueueBeforeTick,
              (queue_go && tick_valid_i) |-> (queue_head.timestamp < tick_stamp_i), clk_i, rst_ni)
  `AME_ASSERT(TickBeforeQueue, (tick_go && queue_valid) |-> (tick_stamp_i <= queue_head.timestamp),
              clk_i, rst_ni)
  `AME_ASSERT(TimeMarkRises, time_mark_q >= $past(time_mark_q), clk_i, rst_ni)
  `AME_ASSERT_HANDSHAKE(CommandHandshake, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)
  `AME_ASSERT_HANDSHAKE(SlotHandshake, slot_valid_q, pop_i, slot_q, clk_i, rst_ni)

  `AME_COVER(StaleSlowDropped_C, slow_stale != '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Slot loads come out in stamp order, and never below the time mark
  ts_t slot_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_last_q <= '0;
    end else if (queue_go || tick_go) begin
      slot_last_q <= queue_go ? queue_head.timestamp : tick_stamp_i;
    end
  end

  `AME_ASSERT(SlotStampsRise, queue_go |-> (queue_head.timestamp >= slot_last_q), clk_i, rst_ni)
  `AME_ASSERT(SlotTickRises, tick_go |-> (tick_stamp_i >= slot_last_q), clk_i, rst_ni)
  `AME_ASSERT(SlotAboveMark, (queue_go || tick_go) |=> (slot_q.timestamp >= $past(time_mark_q)),
              clk_i, rst_ni)
`endif

endmodule
