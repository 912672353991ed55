`include "ame_assert.svh"

// Internal event source of the sequencer. Requests are latched per source and
// taken one at a time in fixed priority. A tick brings its own stamp and the
// others are stamped with time_i, raised to the last pushed stamp so the queue
// stays in timestamp order. We also publish a time mark: no event that still
// has to enter the queue can be stamped below it.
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

    // Queue head
    output logic       head_valid_o,
    output event_msg_t head_o,
    input  logic       pop_i,
    output ts_t        time_mark_o
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned HalfW = 32;

  typedef struct packed {
    ts_t         timestamp;
    event_code_e code;
    logic [7:0]  session;
    logic [7:0]  instrument;
    logic [63:0] arg;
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

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      dead_in[p] = dead_i[p];
      up_in[p]   = up_i[p];
      down_in[p] = down_i[p];
      slow_in[p] = slow_consumer_i[p];
    end
  end

  // Take: one event every second cycle at most, highest priority first
  logic                      stage_valid_q;
  logic                      push_ready;
  logic                      can_take;
  logic                      can_take_other;
  logic                      take;
  logic                      take_tick;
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
  port_mask_t                clear_up;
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
  assign can_take_other = can_take && !tick_valid_i;

  // A slow-consumer request goes ahead of the port requests, because the
  // report that raised it was sequenced before any port event still waiting
  // here, and a port-up must not be followed by the old connection's shutdown.
  assign take_tick = can_take && tick_valid_i;
  assign take_slow = can_take_other && (slow_q != '0);
  assign take_dead = can_take_other && (slow_q == '0) && (dead_q != '0);
  assign take_port = can_take_other && (slow_q == '0) && (dead_q == '0) && (port_any != '0);
  assign take_stall = can_take_other && (slow_q == '0) && (dead_q == '0) && (port_any == '0)
                    && stall_q;
  assign take_cmd = can_take_other && (slow_q == '0) && (dead_q == '0) && (port_any == '0)
                  && !stall_q && cmd_valid_i;
  assign take = take_tick || take_slow || take_dead || take_port || take_stall || take_cmd;

  assign tick_take_o = take_tick;
  assign cmd_ready_o = can_take_other && (slow_q == '0) && (dead_q == '0) && (port_any == '0)
                     && !stall_q;

  always_comb begin
    clear_dead      = '0;
    clear_up        = '0;
    clear_down      = '0;
    clear_slow      = '0;
    taken           = '0;
    taken.timestamp = time_i;
    if (take_tick) begin
      taken.code      = EV_TICK;
      taken.timestamp = tick_stamp_i;
      taken.arg[7:0]  = snapshot_depth_i;
    end else if (take_slow) begin
      taken.code    = EV_SLOW_CONSUMER;
      taken.session = 8'(slow_port);
      clear_slow[slow_port] = 1'b1;
    end else if (take_dead) begin
      taken.code    = EV_PORT_DEAD;
      taken.session = 8'(dead_port);
      clear_dead[dead_port] = 1'b1;
    end else if (take_port) begin
      taken.session = 8'(port_port);
      if (up_q[port_port]) begin
        taken.code          = EV_PORT_UP;
        taken.arg[31:0]     = session_cfg_i[port_port];
        clear_up[port_port] = 1'b1;
      end else begin
        taken.code = EV_PORT_DOWN;
        clear_down[port_port] = 1'b1;
      end
    end else if (take_stall) begin
      taken.code = EV_JOURNAL_STALL;
    end else begin
      taken.code       = cmd_i.code;
      taken.session    = cmd_i.session;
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

  // Stamp: compare with the last pushed stamp in the take cycle, push the
  // larger one in the next
  queued_event_t stage_q;
  ts_t           last_stamp_q;
  logic          raise_high_gt_q;
  logic          raise_high_eq_q;
  logic          raise_low_ge_q;
  logic          keep_own;
  queued_event_t pushed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      stage_q         <= taken;
      raise_high_gt_q <= taken.timestamp[63:HalfW] > last_stamp_q[63:HalfW];
      raise_high_eq_q <= taken.timestamp[63:HalfW] == last_stamp_q[63:HalfW];
      raise_low_ge_q  <= taken.timestamp[HalfW-1:0] >= last_stamp_q[HalfW-1:0];
    end
  end

  assign keep_own = raise_high_gt_q || (raise_high_eq_q && raise_low_ge_q);

  always_comb begin
    pushed = stage_q;
    if (!keep_own) begin
      pushed.timestamp = last_stamp_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_stamp_q <= '0;
    end else if (stage_valid_q) begin
      last_stamp_q <= pushed.timestamp;
    end
  end

  // Pending port requests include the one being stamped
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      up_pending_o[p] = up_q[p] || (stage_valid_q && (stage_q.code == EV_PORT_UP)
                                    && (stage_q.session == 8'(p)));
      down_pending_o[p] = down_q[p] || (stage_valid_q && (stage_q.code == EV_PORT_DOWN)
                                        && (stage_q.session == 8'(p)));
    end
  end

  // Queue
  logic                            queue_valid;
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
      .push_data_i (pushed),
      .pop_valid_o (queue_valid),
      .pop_ready_i (pop_i),
      .pop_data_o  (queue_data),
      .level_o     (queue_level)
  );

  assign queue_head = queued_event_t'(queue_data);

  always_comb begin
    head_o            = '0;
    head_o.timestamp  = queue_head.timestamp;
    head_o.code       = queue_head.code;
    head_o.session    = queue_head.session;
    head_o.instrument = queue_head.instrument;
    head_o.arg        = queue_head.arg;
  end

  assign head_valid_o      = queue_valid;
  assign entered_valid_o   = stage_valid_q;
  assign entered_code_o    = pushed.code;
  assign entered_session_o = pushed.session;
  assign entered_stamp_o   = pushed.timestamp;

  // Time mark: min(time_i, tick bound) three cycles late. An event taken now
  // is in the queue two cycles later, so the mark the release rule sees is
  // never above the stamp of an event it cannot see yet.
  ts_t  mark_time_q;
  ts_t  mark_bound_q;
  logic mark_bound_valid_q;
  ts_t  mark_time2_q;
  ts_t  mark_bound2_q;
  logic mark_use_bound_q;
  logic mark_high_lt_q;
  logic mark_high_eq_q;
  logic mark_low_lt_q;
  ts_t  time_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_time_q        <= '0;
      mark_bound_q       <= '0;
      mark_bound_valid_q <= 1'b0;
      mark_time2_q       <= '0;
      mark_bound2_q      <= '0;
      mark_use_bound_q   <= 1'b0;
      mark_high_lt_q     <= 1'b0;
      mark_high_eq_q     <= 1'b0;
      mark_low_lt_q      <= 1'b0;
      time_mark_q        <= '0;
    end else begin
      mark_time_q <= time_i;
      mark_bound_q <= tick_bound_i;
      mark_bound_valid_q <= tick_bound_valid_i;

      mark_time2_q <= mark_time_q;
      mark_bound2_q <= mark_bound_q;
      mark_use_bound_q <= mark_bound_valid_q;
      mark_high_lt_q <= mark_bound_q[63:HalfW] < mark_time_q[63:HalfW];
      mark_high_eq_q <= mark_bound_q[63:HalfW] == mark_time_q[63:HalfW];
      mark_low_lt_q <= mark_bound_q[HalfW-1:0] < mark_time_q[HalfW-1:0];

      time_mark_q <= (mark_use_bound_q && (mark_high_lt_q || (mark_high_eq_q && mark_low_lt_q)))
                   ? mark_bound2_q : mark_time2_q;
    end
  end

  assign time_mark_o = time_mark_q;

  // Checks
  `AME_ASSERT(QueueOrdered,
              stage_valid_q |-> !(queue_valid && (pushed.timestamp < queue_head.timestamp)), clk_i,
              rst_ni)
  `AME_ASSERT(StampsRise, stage_valid_q |-> (pushed.timestamp >= last_stamp_q), clk_i, rst_ni)
  `AME_ASSERT(PushHasRoom, stage_valid_q |-> push_ready, clk_i, rst_ni)
  `AME_ASSERT(PopHasHead, pop_i |-> queue_valid, clk_i, rst_ni)
  `AME_ASSERT(QueueLevelBound, queue_level <= QueueLevelW'(QueueDepth), clk_i, rst_ni)
  `AME_ASSERT(CommandCode, cmd_valid_i |-> (cmd_i.code >= CMD_INSTR_STATE), clk_i, rst_ni)
  `AME_ASSERT_HANDSHAKE(CommandHandshake, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)

endmodule
