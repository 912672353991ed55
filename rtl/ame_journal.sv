`include "ame_assert.svh"

// Journal and market data outputs. Journal beats arrive one at a time and
// wait in a RAM-backed beat FIFO, and the output register puts the record's
// sequence number into beat 0 as it loads it. Market data arrives already
// released and narrow, and its two wire beats are built at the output. A
// watchdog counts the cycles each output has held tvalid without tready, and
// once either count passes the stall bound we raise one stall request and
// hold the sequencer until both sides have drained.
module ame_journal
  import ame_pkg::*;
#(
    parameter int unsigned JnlDepth = 64,
    parameter int unsigned MdDepth  = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic      [     31:0] stall_bound_i,
    input  logic                  resume_i,
    input  logic                  jnl_valid_i,
    output logic                  jnl_ready_o,
    input  logic      [BeatW-1:0] jnl_beat_i,
    input  logic                  jnl_last_i,
    output jnl_pos_t              jnl_taken_o,
    input  logic                  md_valid_i,
    output logic                  md_ready_o,
    input  md_entry_t             md_i,
    output logic                  jnl_tvalid_o,
    input  logic                  jnl_tready_i,
    output logic      [BeatW-1:0] jnl_tdata_o,
    output logic      [KeepW-1:0] jnl_tkeep_o,
    output logic                  jnl_tlast_o,
    output logic                  md_tvalid_o,
    input  logic                  md_tready_i,
    output logic      [BeatW-1:0] md_tdata_o,
    output logic      [KeepW-1:0] md_tkeep_o,
    output logic                  md_tlast_o,
    output logic                  stall_o,
    output logic                  stalled_o,
    output logic                  hold_o
);

  localparam int unsigned JnlLevelW = $clog2(JnlDepth + 1);
  localparam int unsigned MdLevelW = $clog2(MdDepth + 1);
  localparam int unsigned HeadW = BeatW / 2;
  localparam int unsigned MdPadW = BeatW - 32 - 8 - 8 - 1;
  localparam logic [31:0] SeqOne = 32'd1;
  localparam logic [31:0] CountMax = '1;

  // Journal beat FIFO
  logic                 jnl_head_valid;
  logic                 jnl_head_ready;
  logic [    BeatW-1:0] jnl_head_beat;
  logic                 jnl_head_last;
  logic [JnlLevelW-1:0] jnl_level;

  ame_fifo #(
      .DEPTH     (JnlDepth),
      .WIDTH     (BeatW + 1),
      .RAM_BACKED(1'b1)
  ) u_jnl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(jnl_valid_i),
      .push_ready_o(jnl_ready_o),
      .push_data_i ({jnl_last_i, jnl_beat_i}),
      .pop_valid_o (jnl_head_valid),
      .pop_ready_i (jnl_head_ready),
      .pop_data_o  ({jnl_head_last, jnl_head_beat}),
      .level_o     (jnl_level)
  );

  // Journal output
  // Records are numbered as their beat 0 is loaded, and counted as taken
  // when their last beat is.
  logic                 jnl_out_valid_q;
  logic                 jnl_out_last_q;
  logic     [BeatW-1:0] jnl_tdata_q;
  logic                 jnl_first_q;
  logic     [     31:0] jnl_seq_q;
  jnl_pos_t             jnl_taken_q;
  logic                 jnl_out_free;
  logic                 jnl_load;

  assign jnl_out_free   = !jnl_out_valid_q || jnl_tready_i;
  assign jnl_head_ready = jnl_out_free;
  assign jnl_load       = jnl_out_free && jnl_head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jnl_out_valid_q <= 1'b0;
      jnl_out_last_q  <= 1'b0;
      jnl_first_q     <= 1'b1;
      jnl_seq_q       <= SeqOne;
      jnl_taken_q     <= '0;
    end else begin
      if (jnl_out_free) begin
        jnl_out_valid_q <= jnl_head_valid;
        jnl_out_last_q  <= jnl_head_valid && jnl_head_last;
      end
      if (jnl_load) begin
        jnl_first_q <= jnl_head_last;
        if (jnl_first_q) begin
          jnl_seq_q <= jnl_seq_q + SeqOne;
        end
      end
      if (jnl_out_valid_q && jnl_tready_i && jnl_out_last_q) begin
        jnl_taken_q <= jnl_taken_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (jnl_load) begin
      jnl_tdata_q <= jnl_first_q ? {jnl_head_beat[BeatW-1:HeadW], jnl_seq_q} : jnl_head_beat;
    end
  end

  assign jnl_tvalid_o = jnl_out_valid_q;
  assign jnl_tdata_o  = jnl_tdata_q;
  assign jnl_tkeep_o  = '1;
  assign jnl_tlast_o  = jnl_out_last_q;
  assign jnl_taken_o  = jnl_taken_q;

  // Market data FIFO
  logic                     md_head_valid;
  logic                     md_head_ready;
  md_entry_t                md_head;
  logic      [MdLevelW-1:0] md_level;

  ame_fifo #(
      .DEPTH     (MdDepth),
      .WIDTH     ($bits(md_entry_t)),
      .RAM_BACKED(1'b0)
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
  logic             md_out_valid_q;
  logic             md_second_q;
  logic [BeatW-1:0] md_tdata_q;
  logic [BeatW-1:0] md_rest_q;
  logic [     31:0] md_seq_q;
  logic             md_beat_taken;
  logic             md_out_free;
  logic             md_load;

  assign md_beat_taken = md_out_valid_q && md_tready_i;
  assign md_out_free   = !md_out_valid_q || (md_tready_i && md_second_q);
  assign md_head_ready = md_out_free;
  assign md_load       = md_out_free && md_head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_out_valid_q <= 1'b0;
      md_second_q    <= 1'b0;
      md_seq_q       <= SeqOne;
    end else begin
      if (md_out_free) begin
        md_out_valid_q <= md_head_valid;
        md_second_q    <= 1'b0;
      end else if (md_beat_taken) begin
        md_second_q <= 1'b1;
      end
      if (md_load) begin
        md_seq_q <= md_seq_q + SeqOne;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (md_load) begin
      md_tdata_q <= {MdPadW'(0), md_head.side, 8'(md_head.instrument), 8'(md_head.mcode), md_seq_q};
      md_rest_q <= {md_head.quantity, md_head.price};
    end else if (md_beat_taken) begin
      md_tdata_q <= md_rest_q;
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
  `AME_ASSERT(JnlInHold_A, (jnl_valid_i && !jnl_ready_o) |=> jnl_valid_i && $stable(jnl_beat_i)
                           && $stable(jnl_last_i), clk_i, rst_ni)
  `AME_ASSERT(MdInHold_A, (md_valid_i && !md_ready_o) |=> md_valid_i && $stable(md_i), clk_i,
              rst_ni)
  `AME_ASSERT(JnlLevelBound_A, jnl_level <= JnlLevelW'(JnlDepth), clk_i, rst_ni)
  `AME_ASSERT(MdLevelBound_A, md_level <= MdLevelW'(MdDepth), clk_i, rst_ni)
  `AME_ASSERT(LastOnlyValid_A, jnl_tlast_o |-> jnl_tvalid_o, clk_i, rst_ni)
  `AME_ASSERT(StallOnce_A, stall_o |=> !stall_o, clk_i, rst_ni)
  `AME_ASSERT(StallSetsHold_A, stall_o |=> hold_o && stalled_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(JnlTvalidKnown_A, jnl_tvalid_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(JnlTlastKnown_A, jnl_tlast_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(MdTvalidKnown_A, md_tvalid_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(HoldKnown_A, hold_o, clk_i, rst_ni)

  `AME_COVER(StallRequest_C, stall_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Record length
  // Every record is 4 beats, or 6 for an input record.
  logic [2:0] beats_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_seen_q <= '0;
    end else if (jnl_tvalid_o && jnl_tready_i) begin
      beats_seen_q <= jnl_tlast_o ? '0 : beats_seen_q + 3'd1;
    end
  end

  `AME_ASSERT(
      JnlLength_A,
      (jnl_tvalid_o && jnl_tready_i && jnl_tlast_o) |-> (beats_seen_q == 3'(ReportBeats - 1) || beats_seen_q == 3'(JnlInputBeats - 1)),
      clk_i, rst_ni)
`endif

endmodule
