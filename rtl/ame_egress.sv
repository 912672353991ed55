`include "ame_assert.svh"

// Execution report queue and AXI4-Stream master for one session. Reports are
// kept in a 256-entry RAM without their sequence number, which is counted
// again as each report is loaded into the output register, because every
// queued report is numbered and they leave in order. A report that finds the
// queue at the high-water mark shuts the session and raises a slow-consumer
// request, and everything after it is dropped until the port comes up again,
// except that the slow-consumer event's own session report is queued as a
// RPT_DISCONNECTED in the spare entry, so the notice follows its record.
module ame_egress
  import ame_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic    [      7:0] high_water_i,
    input  logic                in_valid_i,
    input  report_t             in_i,
    input  logic                reopen_i,
    output logic                m_tvalid_o,
    input  logic                m_tready_i,
    output logic    [BeatW-1:0] m_tdata_o,
    output logic    [KeepW-1:0] m_tkeep_o,
    output logic                m_tlast_o,
    output logic                slow_consumer_o,
    output conn_t               connection_o,
    output logic                drop_o
);

  localparam int unsigned PtrW = $clog2(EgressDepth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned DebtW = CountW + 2;
  localparam int unsigned BeatCountW = $clog2(ReportBeats);
  localparam logic [31:0] SeqOne = 32'd1;

  // Queue entry, a report without its sequence number and reserved bits
  typedef struct packed {
    logic [31:0]  match_or_leaves2;
    qty_t         leaves;
    qty_t         quantity;
    price_t       price;
    logic [2:0]   other_session;
    logic [15:0]  handle;
    clordid_t     clordid;
    session_t     session;
    logic         aggressor;
    side_e        side;
    logic [7:0]   instrument;
    reason_e      reason;
    record_type_e rtype;
  } entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The incoming seq and reserved fields are not stored.
  function automatic entry_t pack_entry(report_t rpt);
    entry_t entry;
    entry.match_or_leaves2 = rpt.match_or_leaves2;
    entry.leaves           = rpt.leaves;
    entry.quantity         = rpt.quantity;
    entry.price            = rpt.price;
    entry.other_session    = rpt.other_session;
    entry.handle           = rpt.handle;
    entry.clordid          = rpt.clordid;
    entry.session          = rpt.session;
    entry.aggressor        = rpt.aggressor;
    entry.side             = rpt.side;
    entry.instrument       = rpt.instrument;
    entry.reason           = rpt.reason;
    entry.rtype            = rpt.rtype;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic report_t unpack_entry(entry_t entry, logic [31:0] seq);
    report_t rpt;
    rpt                  = '0;
    rpt.match_or_leaves2 = entry.match_or_leaves2;
    rpt.leaves           = entry.leaves;
    rpt.quantity         = entry.quantity;
    rpt.price            = entry.price;
    rpt.other_session    = entry.other_session;
    rpt.handle           = entry.handle;
    rpt.clordid          = entry.clordid;
    rpt.session          = entry.session;
    rpt.aggressor        = entry.aggressor;
    rpt.side             = entry.side;
    rpt.instrument       = entry.instrument;
    rpt.reason           = entry.reason;
    rpt.rtype            = entry.rtype;
    rpt.seq              = seq;
    return rpt;
  endfunction

  function automatic entry_t disconnect_entry(session_t session);
    entry_t entry;
    entry         = '0;
    entry.rtype   = RPT_DISCONNECTED;
    entry.reason  = RSN_DISCONNECT;
    entry.session = session;
    entry.handle  = WireNoHandle;
    return entry;
  endfunction

  // State
  logic                               shut_q;
  logic   [               CountW-1:0] occupancy_q;
  logic   [                 PtrW-1:0] wr_ptr_q;
  logic   [                 PtrW-1:0] rd_ptr_q;
  logic   [               CountW-1:0] ram_count_q;
  logic                               read_pending_q;
  logic                               prefetch_valid_q;
  entry_t                             prefetch_q;
  logic                               out_valid_q;
  logic   [           BeatCountW-1:0] beat_q;
  logic   [                BeatW-1:0] tdata_q;
  logic   [(ReportBeats-1)*BeatW-1:0] rest_q;
  logic   [                     31:0] out_seq_q;
  logic   [                DebtW-1:0] drop_debt_q;
  logic                               slow_consumer_q;
  logic                               notice_owed_q;
  conn_t                              connection_q;

  // Arrival
  // Reopen flushes what has not reached the output register and takes the
  // arriving report without the high-water check, so the port-up report is
  // always number 1. The notice stands in for a report that is counted as
  // dropped, because the session report itself never leaves.
  logic                               flush;
  logic                               at_mark;
  logic                               accept;
  logic                               shut_now;
  logic                               slow_report;
  logic                               notice;
  logic                               drop_arrival;
  logic                               enqueue;
  entry_t                             enqueue_entry;

  assign flush = reopen_i;
  assign at_mark = occupancy_q >= CountW'(high_water_i);
  assign accept = in_valid_i && (flush || (!shut_q && !at_mark));
  assign shut_now = in_valid_i && !flush && !shut_q && at_mark;
  assign slow_report = in_i.rtype == RPT_SESSION && in_i.quantity == qty_t'(EV_SLOW_CONSUMER);
  assign notice = in_valid_i && !flush && shut_q && notice_owed_q && slow_report;
  assign drop_arrival = in_valid_i && !flush && (shut_q || at_mark);
  assign enqueue = accept || notice;
  assign enqueue_entry = notice ? disconnect_entry(in_i.session) : pack_entry(in_i);

  // Routing
  // An arriving report goes straight to the output register when nothing
  // older is waiting, else into the RAM. Writes win the single RAM port, and
  // a read is issued for the prefetch register whenever the port is free.
  logic           out_done;
  logic           out_free;
  logic           older_waiting;
  logic           bypass;
  logic           prefetch_to_out;
  logic           out_load;
  logic           ram_write;
  logic           ram_read;
  entry_t         ram_rdata;
  entry_t         load_entry;
  logic    [31:0] seq_base;
  report_t        load_report;

  assign out_done = out_valid_q && m_tready_i && (beat_q == BeatCountW'(ReportBeats - 1));
  assign out_free = !out_valid_q || out_done;
  assign older_waiting = !flush && (prefetch_valid_q || read_pending_q || ram_count_q != '0);
  assign bypass = enqueue && out_free && !older_waiting;
  assign prefetch_to_out = out_free && prefetch_valid_q && !flush;
  assign out_load = prefetch_to_out || bypass;
  assign ram_write = enqueue && !bypass;
  assign ram_read = !ram_write && !flush && (ram_count_q != '0) && !read_pending_q &&
      (!prefetch_valid_q || prefetch_to_out);
  assign load_entry = prefetch_to_out ? prefetch_q : enqueue_entry;
  assign seq_base = flush ? SeqOne : out_seq_q;
  assign load_report = unpack_entry(load_entry, seq_base);

  // Queue RAM
  logic [$bits(entry_t)-1:0] ram_rdata_raw;

  ame_ram_sp #(
      .DEPTH(EgressDepth),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_write || ram_read),
      .we_i   (ram_write),
      .addr_i (ram_write ? wr_ptr_q : rd_ptr_q),
      .wdata_i(enqueue_entry),
      .rdata_o(ram_rdata_raw)
  );

  assign ram_rdata = entry_t'(ram_rdata_raw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      wr_ptr_q       <= wr_ptr_q + PtrW'(ram_write);
      read_pending_q <= ram_read;
      if (flush) begin
        rd_ptr_q    <= wr_ptr_q;
        ram_count_q <= CountW'(ram_write);
      end else begin
        rd_ptr_q    <= rd_ptr_q + PtrW'(ram_read);
        ram_count_q <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
      end
    end
  end

  // Prefetch register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_valid_q <= 1'b0;
    end else if (flush) begin
      prefetch_valid_q <= 1'b0;
    end else if (read_pending_q) begin
      prefetch_valid_q <= 1'b1;
    end else if (prefetch_to_out) begin
      prefetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      prefetch_q <= ram_rdata;
    end
  end

  // Output register
  // Beat 0 is loaded into tdata_q and the other three wait in rest_q, which
  // shifts down one beat per transfer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      beat_q      <= '0;
      out_seq_q   <= SeqOne;
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
        beat_q      <= '0;
        out_seq_q   <= seq_base + SeqOne;
      end else begin
        out_seq_q <= seq_base;
        if (out_done) begin
          out_valid_q <= 1'b0;
        end else if (out_valid_q && m_tready_i) begin
          beat_q <= beat_q + BeatCountW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      tdata_q <= load_report[BeatW-1:0];
      rest_q  <= load_report[ReportBeats*BeatW-1:BeatW];
    end else if (out_valid_q && m_tready_i) begin
      tdata_q <= rest_q[BeatW-1:0];
      rest_q  <= rest_q >> BeatW;
    end
  end

  assign m_tvalid_o = out_valid_q;
  assign m_tdata_o  = tdata_q;
  assign m_tkeep_o  = '1;
  assign m_tlast_o  = (beat_q == BeatCountW'(ReportBeats - 1));

  // Occupancy and shutdown
  // Occupancy counts every report from enqueue until its last beat is taken.
  // Flushed and dropped reports become a drop debt that is paid out as one
  // drop_o pulse per cycle. A shut queue takes nothing but the notice, and
  // the mark is at most 255, so the notice always finds the spare entry.
  logic [CountW-1:0] flushed;
  logic [ DebtW-1:0] debt_next;

  assign flushed = flush ? (ram_count_q + CountW'(read_pending_q) + CountW'(prefetch_valid_q)) : '0;
  assign debt_next = drop_debt_q - DebtW'(drop_debt_q != '0) + DebtW'(flushed) +
      DebtW'(drop_arrival);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shut_q          <= 1'b0;
      notice_owed_q   <= 1'b0;
      occupancy_q     <= '0;
      drop_debt_q     <= '0;
      slow_consumer_q <= 1'b0;
    end else begin
      if (flush) begin
        shut_q        <= 1'b0;
        notice_owed_q <= 1'b0;
        occupancy_q   <= CountW'(out_valid_q && !out_done) + CountW'(enqueue);
      end else begin
        if (shut_now) begin
          shut_q        <= 1'b1;
          notice_owed_q <= 1'b1;
        end else if (notice) begin
          notice_owed_q <= 1'b0;
        end
        occupancy_q <= occupancy_q - CountW'(out_done) + CountW'(enqueue);
      end
      drop_debt_q     <= debt_next;
      slow_consumer_q <= shut_now;
    end
  end

  // Connection number
  // Counts port-up reports. The request pulse comes a cycle after the shut,
  // and a shut cycle is never a reopen, so the count still names the shut
  // connection while the pulse is high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      connection_q <= '0;
    end else if (flush) begin
      connection_q <= connection_q + conn_t'(1);
    end
  end

  assign slow_consumer_o = slow_consumer_q;
  assign connection_o    = connection_q;
  assign drop_o          = (drop_debt_q != '0);

  // Checks
  `AME_ASSERT_HANDSHAKE(AxiHold_A, m_tvalid_o, m_tready_i, {m_tdata_o, m_tlast_o}, clk_i, rst_ni)
  `AME_ASSERT(NoEnqueueWhenFull_A, enqueue |-> (flush || occupancy_q < CountW'(EgressDepth)),
              clk_i, rst_ni)
  `AME_ASSERT(RamWriteRoom_A, (ram_write && !flush) |-> ram_count_q < CountW'(EgressDepth), clk_i,
              rst_ni)
  `AME_ASSERT(OccupancyBound_A, occupancy_q <= CountW'(EgressDepth), clk_i, rst_ni)
  `AME_ASSERT(
      OccupancySum_A,
      occupancy_q == ram_count_q + CountW'(read_pending_q) + CountW'(prefetch_valid_q) + CountW'(out_valid_q),
      clk_i, rst_ni)
  `AME_ASSERT(PrefetchFree_A, read_pending_q |-> !prefetch_valid_q, clk_i, rst_ni)
  `AME_ASSERT(NormalBelowMark_A, (accept && !flush) |-> occupancy_q < CountW'(high_water_i), clk_i,
              rst_ni)
  `AME_ASSERT(DebtBound_A, drop_debt_q < DebtW'(EgressDepth * 2), clk_i, rst_ni)
  `AME_ASSERT(NoticeOnlyWhenShut_A, notice_owed_q |-> shut_q, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(InValidKnown_A, in_valid_i, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(ReopenKnown_A, reopen_i, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(TvalidKnown_A, m_tvalid_o, clk_i, rst_ni)

  `AME_COVER(ShutAtMark_C, shut_now, clk_i, rst_ni)
  `AME_COVER(NoticeQueued_C, notice, clk_i, rst_ni)
  `AME_COVER(ReopenBeforeNotice_C, flush && notice_owed_q, clk_i, rst_ni)
  `AME_COVER(ReopenWithBacklog_C, flush && (ram_count_q != '0 || prefetch_valid_q), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Load numbering
  // Each report loaded for the wire carries the number after the one loaded
  // before it, or 1 when it is the first load since a reopen.
  logic [31:0] last_load_seq_q;
  logic        reopened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_load_seq_q <= '0;
      reopened_q      <= 1'b0;
    end else if (out_load) begin
      last_load_seq_q <= load_report.seq;
      reopened_q      <= 1'b0;
    end else if (flush) begin
      reopened_q <= 1'b1;
    end
  end

  `AME_ASSERT(
      LoadSeqStep_A,
      out_load |-> load_report.seq == ((flush || reopened_q) ? SeqOne : last_load_seq_q + SeqOne),
      clk_i, rst_ni)
`endif

endmodule
