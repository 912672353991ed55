// Formal harness: the sequencer with two modelled ingress ports
module ame_sequencer_formal
  import ame_pkg::*;
#(
    parameter int unsigned TsW = 8
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               init_done_i,
    input ts_t                time_free_i,
    input ts_t                silence_bound_free_i,
    input logic               head_valid_i        [NumPorts],
    input ts_t                head_free_i         [NumPorts],
    input ts_t                watermark_free_i    [NumPorts],
    input logic               port_enable_write_i,
    input logic         [7:0] port_enable_data_i,
    input session_cfg_t       session_cfg_i       [NumPorts],
    input logic               cmd_valid_i,
    input command_t           cmd_i,
    input logic               slow_consumer_i     [NumPorts],
    input conn_t              connection_i        [NumPorts],
    input logic               journal_stall_i,
    input logic               hold_i,
    input logic               out_ready_i
);

  localparam int unsigned ActivePorts = 2;

  // Timestamps are cut to TsW bits by wiring, so the solver sees constant
  // upper bits. Ticks stay off and the payload beyond the timestamp is zero.
  ts_t        time_i;
  ts_t        silence_bound_i;
  ts_t        tick_interval_i;
  order_msg_t head_i          [NumPorts];
  ts_t        watermark_i     [NumPorts];

  assign time_i          = ts_t'(time_free_i[TsW-1:0]);
  assign silence_bound_i = ts_t'(silence_bound_free_i[TsW-1:0]);
  assign tick_interval_i = '0;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      head_i[p]      = '0;
      watermark_i[p] = '0;
      if (p < ActivePorts) begin
        head_i[p].timestamp = ts_t'(head_free_i[p][TsW-1:0]);
        watermark_i[p]      = ts_t'(watermark_free_i[p][TsW-1:0]);
      end
    end
  end

  logic              pop          [NumPorts];
  port_state_e       port_state   [NumPorts];
  ts_t               join_ts      [NumPorts];
  logic              flush        [NumPorts];
  logic        [7:0] port_enabled;
  logic              cmd_ready;
  logic              out_valid;
  seq_item_t         out_item;
  logic              released;

  ame_sequencer u_sequencer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .time_i             (time_i),
      .silence_bound_i    (silence_bound_i),
      .tick_interval_i    (tick_interval_i),
      .head_valid_i       (head_valid_i),
      .head_i             (head_i),
      .pop_o              (pop),
      .watermark_i        (watermark_i),
      .port_state_o       (port_state),
      .join_ts_o          (join_ts),
      .flush_o            (flush),
      .port_enable_write_i(port_enable_write_i),
      .port_enable_data_i (port_enable_data_i),
      .port_enabled_o     (port_enabled),
      .session_cfg_i      (session_cfg_i),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready),
      .cmd_i              (cmd_i),
      .slow_consumer_i    (slow_consumer_i),
      .connection_i       (connection_i),
      .journal_stall_i    (journal_stall_i),
      .hold_i             (hold_i),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready_i),
      .out_o              (out_item),
      .released_o         (released)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    assume (rst_ni == started_q);
  end

  // Time moves forward
  ts_t time_q;

  always @(posedge clk_i) begin
    time_q <= time_i;
  end

  always @(*) begin
    if (started_q) begin
      assume (time_i >= time_q);
    end
  end

  // Only the first ports are ever enabled, and commands carry a command code
  // and a session as the register file lets through
  always @(*) begin
    assume (port_enable_data_i[NumPorts-1:ActivePorts] == '0);
    assume ((cmd_i.code >= CMD_INSTR_STATE) && (cmd_i.code <= CMD_RESUME_ALL));
    assume (cmd_i.session < 8'(NumPorts));
  end

  // Ingress behaviour of each port: the watermark only rises (it restarts at
  // the join time), a head is never above it, a head holds until popped or
  // flushed, the head after a pop is not below the popped one, and a head
  // that arrives in an empty port is not below the previous watermark
  logic        valid_q [NumPorts];
  ts_t         head_q  [NumPorts];
  ts_t         mark_q  [NumPorts];
  logic        pop_q   [NumPorts];
  logic        flush_q [NumPorts];
  port_state_e state_q [NumPorts];
  ts_t         popped_q[NumPorts];

  always @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      valid_q[p] <= head_valid_i[p];
      head_q[p]  <= head_i[p].timestamp;
      mark_q[p]  <= watermark_i[p];
      pop_q[p]   <= pop[p];
      flush_q[p] <= flush[p];
      state_q[p] <= port_state[p];
      if (!started_q) begin
        popped_q[p] <= '0;
      end else if (pop[p]) begin
        popped_q[p] <= head_i[p].timestamp;
      end else if ((port_state[p] == PORT_JOINING) && (state_q[p] != PORT_JOINING)) begin
        popped_q[p] <= join_ts[p];
      end
    end
  end

  always @(*) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!started_q || (p >= ActivePorts)) begin
        assume (!head_valid_i[p]);
      end else begin
        if ((port_state[p] == PORT_JOINING) && (state_q[p] != PORT_JOINING)) begin
          assume (watermark_i[p] == join_ts[p]);
        end else begin
          assume (watermark_i[p] >= mark_q[p]);
        end
        if (head_valid_i[p]) begin
          assume (head_i[p].timestamp <= watermark_i[p]);
          assume (head_i[p].timestamp >= popped_q[p]);
        end
        if (valid_q[p] && !pop_q[p] && !flush_q[p]) begin
          assume (head_valid_i[p] && (head_i[p].timestamp == head_q[p]));
        end
        if (head_valid_i[p] && !valid_q[p] && !pop_q[p]) begin
          assume (head_i[p].timestamp >= mark_q[p]);
          assume ((port_state[p] == PORT_JOINING) || (port_state[p] == PORT_LIVE));
        end
        if (flush_q[p] || (port_state[p] == PORT_DOWN) || (port_state[p] == PORT_DEAD)) begin
          assume (!head_valid_i[p]);
        end
      end
    end
  end

  // Reachability of port releases, so a bounded pass is not vacuous
  logic [1:0] port_releases_q;

  always @(posedge clk_i) begin
    if (!started_q) begin
      port_releases_q <= '0;
    end else if ((pop[0] || pop[1]) && (port_releases_q != 2'd3)) begin
      port_releases_q <= port_releases_q + 2'd1;
    end
  end

  always @(*) begin
    if (started_q) begin
      cover (pop[0] || pop[1]);
      cover (pop[1] && (port_releases_q == 2'd2));
    end
  end

endmodule
