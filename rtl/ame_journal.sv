`include "ame_assert.svh"

// Journal and market data outputs. Each record waits in its own RAM-backed
// FIFO and is then shifted out beat by beat on an AXI4-Stream master. A
// watchdog counts the cycles each output has held tvalid without tready, and
// once either count passes the stall bound we raise one stall request and hold
// the sequencer until both sides have drained.
module ame_journal
  import ame_pkg::*;
#(
    parameter int unsigned JnlDepth = 32,
    parameter int unsigned MdDepth  = 32
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic     [     31:0] stall_bound_i,
    input  logic                 resume_i,
    input  logic                 jnl_valid_i,
    output logic                 jnl_ready_o,
    input  jnl_rec_t             jnl_i,
    input  logic                 md_valid_i,
    output logic                 md_ready_o,
    input  md_msg_t              md_i,
    output logic                 jnl_tvalid_o,
    input  logic                 jnl_tready_i,
    output logic     [BeatW-1:0] jnl_tdata_o,
    output logic     [KeepW-1:0] jnl_tkeep_o,
    output logic                 jnl_tlast_o,
    output logic                 md_tvalid_o,
    input  logic                 md_tready_i,
    output logic     [BeatW-1:0] md_tdata_o,
    output logic     [KeepW-1:0] md_tkeep_o,
    output logic                 md_tlast_o,
    output logic                 stall_o,
    output logic                 stalled_o,
    output logic                 hold_o
);

  localparam int unsigned JnlLevelW = $clog2(JnlDepth + 1);
  localparam int unsigned MdLevelW = $clog2(MdDepth + 1);
  localparam int unsigned JnlRestW = (JnlInputBeats - 1) * BeatW;
  localparam int unsigned MdRestW = (MdBeats - 1) * BeatW;
  localparam logic [31:0] CountMax = '1;

  // Journal FIFO
  logic                     jnl_head_valid;
  logic                     jnl_head_ready;
  jnl_rec_t                 jnl_head;
  logic     [JnlLevelW-1:0] jnl_level;

  ame_fifo #(
      .DEPTH     (JnlDepth),
      .WIDTH     ($bits(jnl_rec_t)),
      .RAM_BACKED(1'b1)
  ) u_jnl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(jnl_valid_i),
      .push_ready_o(jnl_ready_o),
      .push_data_i (jnl_i),
      .pop_valid_o (jnl_head_valid),
      .pop_ready_i (jnl_head_ready),
      .pop_data_o  (jnl_head),
      .level_o     (jnl_level)
  );

  // Journal output
  logic                jnl_out_valid_q;
  logic [         2:0] jnl_left_q;
  logic [   BeatW-1:0] jnl_tdata_q;
  logic [JnlRestW-1:0] jnl_rest_q;
  logic                jnl_beat_taken;
  logic                jnl_out_free;

  assign jnl_beat_taken = jnl_out_valid_q && jnl_tready_i;
  assign jnl_out_free   = !jnl_out_valid_q || (jnl_tready_i && jnl_left_q == '0);
  assign jnl_head_ready = jnl_out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jnl_out_valid_q <= 1'b0;
      jnl_left_q      <= '0;
    end else if (jnl_out_free) begin
      jnl_out_valid_q <= jnl_head_valid;
      if (jnl_head_valid) begin
        jnl_left_q <= jnl_head.beats_m1;
      end
    end else if (jnl_beat_taken) begin
      jnl_left_q <= jnl_left_q - 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (jnl_out_free && jnl_head_valid) begin
      jnl_tdata_q <= jnl_head.data[BeatW-1:0];
      jnl_rest_q  <= jnl_head.data[JnlInputBeats*BeatW-1:BeatW];
    end else if (jnl_beat_taken) begin
      jnl_tdata_q <= jnl_rest_q[BeatW-1:0];
      jnl_rest_q  <= jnl_rest_q >> BeatW;
    end
  end

  assign jnl_tvalid_o = jnl_out_valid_q;
  assign jnl_tdata_o  = jnl_tdata_q;
  assign jnl_tkeep_o  = '1;
  assign jnl_tlast_o  = (jnl_left_q == '0);

  // Market data FIFO
  logic                   md_head_valid;
  logic                   md_head_ready;
  md_msg_t                md_head;
  logic    [MdLevelW-1:0] md_level;

  ame_fifo #(
      .DEPTH     (MdDepth),
      .WIDTH     ($bits(md_msg_t)),
      .RAM_BACKED(1'b1)
  ) u_md_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(md_valid_i),
      .push_ready_o(md_ready_o),
      .push_data_i (md_i),
      .pop_valid_o (md_head_valid),
      .pop_ready_i (md_head_ready),
      .pop_data_o  (md_head),
      .level_o     (md_level)
  );

  // Market data output
  logic               md_out_valid_q;
  logic               md_second_q;
  logic [  BeatW-1:0] md_tdata_q;
  logic [MdRestW-1:0] md_rest_q;
  logic               md_beat_taken;
  logic               md_out_free;

  assign md_beat_taken = md_out_valid_q && md_tready_i;
  assign md_out_free   = !md_out_valid_q || (md_tready_i && md_second_q);
  assign md_head_ready = md_out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_out_valid_q <= 1'b0;
      md_second_q    <= 1'b0;
    end else if (md_out_free) begin
      md_out_valid_q <= md_head_valid;
      md_second_q    <= 1'b0;
    end else if (md_beat_taken) begin
      md_second_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (md_out_free && md_head_valid) begin
      md_tdata_q <= md_head[BeatW-1:0];
      md_rest_q  <= md_head[MdBeats*BeatW-1:BeatW];
    end else if (md_beat_taken) begin
      md_tdata_q <= md_rest_q[BeatW-1:0];
    end
  end

  assign md_tvalid_o = md_out_valid_q;
  assign md_tdata_o  = md_tdata_q;
  assign md_tkeep_o  = '1;
  assign md_tlast_o  = md_second_q;

  // Stall watchdog
  // Each count holds the stalled cycles before the current one, so a stalled
  // cycle that finds its count at the bound is the first one past it. The
  // compare is registered, and the request follows one cycle later.
  logic [31:0] jnl_stall_count_q;
  logic [31:0] md_stall_count_q;
  logic        jnl_stalled_now;
  logic        md_stalled_now;
  logic        over_bound_q;
  logic        stalled_q;
  logic        hold_q;
  logic        trigger;
  logic        drained;

  assign jnl_stalled_now = jnl_tvalid_o && !jnl_tready_i;
  assign md_stalled_now  = md_tvalid_o && !md_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jnl_stall_count_q <= '0;
      md_stall_count_q  <= '0;
      over_bound_q      <= 1'b0;
    end else begin
      if (!jnl_stalled_now) begin
        jnl_stall_count_q <= '0;
      end else if (jnl_stall_count_q != CountMax) begin
        jnl_stall_count_q <= jnl_stall_count_q + 32'd1;
      end
      if (!md_stalled_now) begin
        md_stall_count_q <= '0;
      end else if (md_stall_count_q != CountMax) begin
        md_stall_count_q <= md_stall_count_q + 32'd1;
      end
      over_bound_q <= (stall_bound_i != '0) &&
          ((jnl_stalled_now && jnl_stall_count_q >= stall_bound_i) ||
           (md_stalled_now && md_stall_count_q >= stall_bound_i));
    end
  end

  // Stall request and hold
  assign trigger = over_bound_q && !stalled_q;
  assign drained = (jnl_level == '0) && !jnl_out_valid_q && (md_level == '0) && !md_out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      hold_q    <= 1'b0;
    end else begin
      // resume_i marks the cycle in which a resume-all enters the event
      // queue. A request raised in that cycle is queued behind the resume, so
      // the request wins, and a stall that is still on after a resume raises
      // its next request in the following cycle.
      if (trigger) begin
        stalled_q <= 1'b1;
      end else if (resume_i) begin
        stalled_q <= 1'b0;
      end
      if (trigger) begin
        hold_q <= 1'b1;
      end else if (drained) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign stall_o   = trigger;
  assign stalled_o = stalled_q;
  assign hold_o    = hold_q;

  // Checks
  `AME_ASSERT_HANDSHAKE(JnlAxiHold_A, jnl_tvalid_o, jnl_tready_i, {jnl_tdata_o, jnl_tlast_o},
                        clk_i, rst_ni)
  `AME_ASSERT_HANDSHAKE(MdAxiHold_A, md_tvalid_o, md_tready_i, {md_tdata_o, md_tlast_o}, clk_i,
                        rst_ni)
  `AME_ASSERT(JnlInHold_A, (jnl_valid_i && !jnl_ready_o) |=> jnl_valid_i && $stable(jnl_i), clk_i,
              rst_ni)
  `AME_ASSERT(MdInHold_A, (md_valid_i && !md_ready_o) |=> md_valid_i && $stable(md_i), clk_i,
              rst_ni)
  `AME_ASSERT(
      JnlLength_A,
      (jnl_head_valid && jnl_head_ready) |-> (jnl_head.beats_m1 == 3'(ReportBeats - 1) || jnl_head.beats_m1 == 3'(JnlInputBeats - 1)),
      clk_i, rst_ni)
  `AME_ASSERT(JnlLevelBound_A, jnl_level <= JnlLevelW'(JnlDepth), clk_i, rst_ni)
  `AME_ASSERT(MdLevelBound_A, md_level <= MdLevelW'(MdDepth), clk_i, rst_ni)
  `AME_ASSERT(StallOnce_A, stall_o |=> !stall_o, clk_i, rst_ni)
  `AME_ASSERT(StallSetsHold_A, stall_o |=> hold_o && stalled_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(JnlTvalidKnown_A, jnl_tvalid_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(MdTvalidKnown_A, md_tvalid_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(HoldKnown_A, hold_o, clk_i, rst_ni)

  `AME_COVER(StallRequest_C, stall_o, clk_i, rst_ni)

endmodule
