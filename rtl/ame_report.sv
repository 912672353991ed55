`include "ame_assert.svh"

// Report generator behind the book engine. Each outcome is decoded in one go
// into up to two execution reports, up to two market data messages and at
// most one journal record, which leave together in the next cycle. Reports are
// pulses to the egress queues, while the journal record waits in an output
// register and the market data in a four-entry queue, so only those two
// outputs can hold the outcome stream back. Sequence numbers for the journal
// and market data are put in at the output, in the order the records leave.
module ame_report
  import ame_pkg::*;
#(
    parameter bit FeatAuction  = DefFeatAuction,
    parameter bit FeatSnapshot = DefFeatSnapshot
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  outcome_t in_i,
    output logic     rpt_valid_o [NumPorts],
    output report_t  rpt_o       [NumPorts],
    output logic     rpt_reopen_o[NumPorts],
    output logic     jnl_valid_o,
    input  logic     jnl_ready_i,
    output jnl_rec_t jnl_o,
    output logic     md_valid_o,
    input  logic     md_ready_i,
    output md_msg_t  md_o
);

  localparam int unsigned InDepth = 2;
  localparam int unsigned MdDepth = 4;
  localparam int unsigned MdPtrW = $clog2(MdDepth);
  localparam int unsigned MdCountW = $clog2(MdDepth + 1);
  localparam logic [31:0] SeqOne = 32'd1;
  localparam logic [2:0] InputBeatsM1 = 3'(JnlInputBeats - 1);
  localparam logic [2:0] RecordBeatsM1 = 3'(ReportBeats - 1);

  // Input buffer
  // The two-entry buffer keeps in_ready_o a flop output, so the journal and
  // market data ready signals never reach back into the book engine.
  outcome_t head;
  logic     head_valid;
  logic     head_ready;
  logic     advance;

  /* verilator lint_off PINCONNECTEMPTY */
  // The buffer level is not needed here.
  ame_fifo #(
      .DEPTH     (InDepth),
      .WIDTH     ($bits(outcome_t)),
      .RAM_BACKED(1'b0)
  ) u_in_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(in_valid_i),
      .push_ready_o(in_ready_o),
      .push_data_i (in_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_ready),
      .pop_data_o  (head),
      .level_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Record builders
  /* verilator lint_off UNUSEDSIGNAL */
  // A record takes only some of the outcome fields.
  function automatic report_t outcome_record(outcome_t oc, record_type_e rtype);
    report_t rec;
    rec            = '0;
    rec.rtype      = rtype;
    rec.reason     = oc.reason;
    rec.instrument = 8'(oc.instrument);
    rec.side       = oc.side;
    rec.session    = oc.session;
    rec.clordid    = oc.clordid;
    rec.handle     = oc.handle_valid ? 16'(oc.handle) : WireNoHandle;
    rec.price      = oc.price;
    rec.quantity   = oc.quantity;
    rec.leaves     = oc.leaves;
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic md_msg_t md_message(md_type_e mtype, instr_t instrument, side_e side,
                                         price_t price, qty_t quantity);
    md_msg_t msg;
    msg            = '0;
    msg.mtype      = mtype;
    msg.instrument = 8'(instrument);
    msg.side       = side;
    msg.price      = price;
    msg.quantity   = quantity;
    return msg;
  endfunction

  // Decode
  // Rejections of bad commands carry no item, so we remember from the item's
  // OC_INPUT whether the outcomes that follow belong to an event.
  logic              item_is_event_q;
  logic       [31:0] match_q;

  logic              owner_valid;
  logic              owner_reopen;
  report_t           owner_rpt;
  logic              passive_valid;
  report_t           passive_rpt;
  logic              jnl_needed;
  jnl_rec_t          jnl_rec;
  logic       [ 1:0] md_needed;
  md_msg_t           md_first;
  md_msg_t           md_level;
  logic              is_fill;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the event code is read from an event frame, and only beat 0 of the
  // input header record.
  event_msg_t        head_event;
  report_t           input_header;
  /* verilator lint_on UNUSEDSIGNAL */
  report_t           trade_rec;
  logic              fill_aggressor;
  clordid_t          fill_clordid;

  assign head_event = event_msg_t'(head.item.payload);
  assign is_fill = (head.kind == OC_FILL);

  always_comb begin
    input_header         = '0;
    input_header.rtype   = head.item.is_event ? JNL_INPUT_EVENT : JNL_INPUT_MSG;
    input_header.session = head.item.port;
  end

  // Auction formatting
  // An uncross fill has no aggressor. The buy order takes the aggressor's
  // fields, every record shows the bit clear, and the client order ID field
  // carries the buy order's handle so that both orders are named.
  logic    auction_md;
  md_msg_t auction_msg;

  if (FeatAuction) begin : g_auction
    assign fill_aggressor = !head.uncross;
    assign fill_clordid = head.uncross ? clordid_t'(head.handle) : head.clordid;
    assign auction_md = 1'b1;
    assign auction_msg = md_message(
        MD_AUCTION, head.instrument, SIDE_BUY, head.price, head.quantity
    );
  end else begin : g_no_auction
    assign fill_aggressor = 1'b1;
    assign fill_clordid   = head.clordid;
    assign auction_md     = 1'b0;
    assign auction_msg    = '0;

    `AME_ASSERT(NoAuction_A, !(head_valid && (head.kind == OC_AUCTION || head.uncross)), clk_i,
                rst_ni)
  end

  // Snapshot formatting
  logic    snap_md;
  md_msg_t snap_msg;

  if (FeatSnapshot) begin : g_snapshot
    always_comb begin
      snap_md  = 1'b1;
      snap_msg = '0;
      case (head.snap_part)
        SNAP_BEGIN: begin
          snap_msg =
              md_message(MD_SNAP_BEGIN, head.instrument, SIDE_BUY, head.price, head.quantity);
        end
        SNAP_LEVEL: begin
          snap_msg =
              md_message(MD_SNAP_LEVEL, head.instrument, head.side, head.price, head.quantity);
        end
        SNAP_END: snap_msg = md_message(MD_SNAP_END, head.instrument, SIDE_BUY, '0, head.quantity);
        default:  snap_md = 1'b0;
      endcase
    end
  end else begin : g_no_snapshot
    assign snap_md  = 1'b0;
    assign snap_msg = '0;

    `AME_ASSERT(NoSnapshot_A, !(head_valid && head.kind == OC_SNAPSHOT), clk_i, rst_ni)
  end

  always_comb begin
    trade_rec                  = outcome_record(head, JNL_TRADE);
    trade_rec.reason           = RSN_NONE;
    trade_rec.aggressor        = fill_aggressor;
    trade_rec.clordid          = fill_clordid;
    trade_rec.handle           = 16'(head.passive_handle);
    trade_rec.other_session    = head.passive_session;
    trade_rec.match_or_leaves2 = head.passive_leaves;
  end

  always_comb begin
    owner_valid   = 1'b0;
    owner_reopen  = 1'b0;
    owner_rpt     = '0;
    passive_valid = 1'b0;
    passive_rpt   = '0;
    jnl_needed    = 1'b0;
    jnl_rec       = '0;
    md_needed     = {1'b0, head.md_valid};
    md_first      = md_message(MD_LEVEL, head.instrument, head.md_side, head.md_price, head.md_qty);
    md_level      = md_first;

    case (head.kind)
      OC_INPUT: begin
        jnl_needed       = 1'b1;
        jnl_rec.beats_m1 = InputBeatsM1;
        jnl_rec.data     = {head.item.payload, head.item.gseq, BeatW'(input_header)};
      end

      OC_ACCEPTED, OC_REJECTED, OC_CANCELLED, OC_REPLACED, OC_MASS_DONE: begin
        case (head.kind)
          OC_ACCEPTED:  owner_rpt = outcome_record(head, RPT_ACCEPTED);
          OC_REJECTED:  owner_rpt = outcome_record(head, RPT_REJECTED);
          OC_CANCELLED: owner_rpt = outcome_record(head, RPT_CANCELLED);
          OC_REPLACED:  owner_rpt = outcome_record(head, RPT_REPLACED);
          default:      owner_rpt = outcome_record(head, RPT_MASS_DONE);
        endcase
        owner_valid      = !(head.kind == OC_REJECTED && item_is_event_q);
        jnl_needed       = 1'b1;
        jnl_rec.beats_m1 = RecordBeatsM1;
        jnl_rec.data     = (JnlInputBeats * BeatW)'(owner_rpt);
      end

      OC_SESSION: begin
        owner_rpt          = outcome_record(head, RPT_SESSION);
        owner_rpt.reason   = RSN_NONE;
        owner_rpt.quantity = qty_t'(head_event.code);
        owner_valid        = 1'b1;
        owner_reopen       = head.item.is_event && head_event.code == EV_PORT_UP;
        jnl_needed         = 1'b1;
        jnl_rec.beats_m1   = RecordBeatsM1;
        jnl_rec.data       = (JnlInputBeats * BeatW)'(owner_rpt);
      end

      OC_FILL: begin
        if (head.passive_session == head.session) begin
          owner_rpt                  = outcome_record(head, RPT_FILL_SELF);
          owner_rpt.reason           = RSN_NONE;
          owner_rpt.aggressor        = fill_aggressor;
          owner_rpt.clordid          = fill_clordid;
          owner_rpt.handle           = 16'(head.passive_handle);
          owner_rpt.other_session    = head.session;
          owner_rpt.match_or_leaves2 = head.passive_leaves;
        end else begin
          owner_rpt                  = outcome_record(head, RPT_FILL);
          owner_rpt.reason           = RSN_NONE;
          owner_rpt.aggressor        = fill_aggressor;
          owner_rpt.clordid          = fill_clordid;
          owner_rpt.match_or_leaves2 = match_q;

          passive_rpt                = owner_rpt;
          passive_rpt.session        = head.passive_session;
          passive_rpt.side           = side_e'(!head.side);
          passive_rpt.aggressor      = 1'b0;
          passive_rpt.clordid        = fill_aggressor ? '0 : fill_clordid;
          passive_rpt.handle         = 16'(head.passive_handle);
          passive_rpt.leaves         = head.passive_leaves;
          passive_valid              = 1'b1;
        end
        owner_valid = 1'b1;
        jnl_needed = 1'b1;
        jnl_rec.beats_m1 = RecordBeatsM1;
        jnl_rec.data = (JnlInputBeats * BeatW)'(trade_rec);

        // An uncross fill publishes only its level message
        if (!head.uncross) begin
          md_needed = head.md_valid ? 2'd2 : 2'd1;
          md_first  = md_message(MD_TRADE, head.instrument, head.side, head.price, head.quantity);
        end
      end

      OC_STATE: begin
        jnl_needed = 1'b1;
        jnl_rec.beats_m1 = RecordBeatsM1;
        jnl_rec.data = (JnlInputBeats * BeatW)'(outcome_record(head, JNL_STATE));
        md_needed = head.md_valid ? 2'd2 : 2'd1;
        md_first = md_message(MD_STATE, head.instrument, SIDE_BUY, head.price, head.quantity);
      end

      OC_AUCTION: begin
        if (auction_md) begin
          md_needed = head.md_valid ? 2'd2 : 2'd1;
          md_first  = auction_msg;
        end
      end

      OC_SNAPSHOT: begin
        if (snap_md) begin
          md_needed = head.md_valid ? 2'd2 : 2'd1;
          md_first  = snap_msg;
        end
      end

      // OC_LEVEL gives only its level update
      default: ;
    endcase
  end

  // Output space
  logic                    jnl_valid_q;
  jnl_rec_t                jnl_rec_q;
  logic     [MdCountW-1:0] md_count_q;
  logic                    jnl_room;
  logic                    md_room;

  assign jnl_room   = !jnl_needed || !jnl_valid_q || jnl_ready_i;
  assign md_room    = md_count_q <= MdCountW'(MdDepth) - MdCountW'(md_needed);
  assign head_ready = jnl_room && md_room;
  assign advance    = head_valid && head_ready;

  // Item tracking and match numbers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_is_event_q <= 1'b0;
      match_q         <= SeqOne;
    end else if (advance) begin
      if (head.kind == OC_INPUT) begin
        item_is_event_q <= head.item.is_event;
      end
      if (is_fill) begin
        match_q <= match_q + SeqOne;
      end
    end
  end

  // Execution reports
  // Two report registers serve every port, and each port picks one of them
  // with its own select flop.
  logic    rpt_valid_q [NumPorts];
  logic    rpt_passive_q[NumPorts];
  logic    rpt_reopen_q[NumPorts];
  report_t owner_rpt_q;
  report_t passive_rpt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        rpt_valid_q[p]   <= 1'b0;
        rpt_passive_q[p] <= 1'b0;
        rpt_reopen_q[p]  <= 1'b0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        rpt_valid_q[p] <= advance &&
            ((owner_valid && head.session == session_t'(p)) ||
             (passive_valid && head.passive_session == session_t'(p)));
        rpt_passive_q[p] <= passive_valid && head.passive_session == session_t'(p);
        rpt_reopen_q[p] <= advance && owner_reopen && head.session == session_t'(p);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && owner_valid) begin
      owner_rpt_q <= owner_rpt;
    end
    if (advance && passive_valid) begin
      passive_rpt_q <= passive_rpt;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      rpt_valid_o[p]  = rpt_valid_q[p];
      rpt_o[p]        = rpt_passive_q[p] ? passive_rpt_q : owner_rpt_q;
      rpt_reopen_o[p] = rpt_reopen_q[p];
    end
  end

  // Journal output
  logic [31:0] jnl_seq_q;
  logic        jnl_take;

  assign jnl_take = jnl_valid_q && jnl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jnl_valid_q <= 1'b0;
      jnl_seq_q   <= SeqOne;
    end else begin
      if (advance && jnl_needed) begin
        jnl_valid_q <= 1'b1;
      end else if (jnl_take) begin
        jnl_valid_q <= 1'b0;
      end
      if (jnl_take) begin
        jnl_seq_q <= jnl_seq_q + SeqOne;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && jnl_needed) begin
      jnl_rec_q <= jnl_rec;
    end
  end

  always_comb begin
    jnl_o            = jnl_rec_q;
    jnl_o.data[31:0] = jnl_seq_q;
  end

  assign jnl_valid_o = jnl_valid_q;

  // Market data queue
  md_msg_t              md_mem_q [MdDepth];
  logic    [MdPtrW-1:0] md_rd_q;
  logic    [MdPtrW-1:0] md_wr_q;
  logic    [      31:0] md_seq_q;
  logic    [       1:0] md_push;
  logic                 md_pop;

  assign md_push = advance ? md_needed : 2'd0;
  assign md_pop  = md_valid_o && md_ready_i;

  always_ff @(posedge clk_i) begin
    if (md_push != 2'd0) begin
      md_mem_q[md_wr_q] <= md_first;
    end
    if (md_push == 2'd2) begin
      md_mem_q[md_wr_q+MdPtrW'(1)] <= md_level;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_rd_q    <= '0;
      md_wr_q    <= '0;
      md_count_q <= '0;
      md_seq_q   <= SeqOne;
    end else begin
      md_wr_q    <= md_wr_q + md_push;
      md_count_q <= md_count_q + MdCountW'(md_push) - MdCountW'(md_pop);
      if (md_pop) begin
        md_rd_q  <= md_rd_q + MdPtrW'(1);
        md_seq_q <= md_seq_q + SeqOne;
      end
    end
  end

  always_comb begin
    md_o     = md_mem_q[md_rd_q];
    md_o.seq = md_seq_q;
  end

  assign md_valid_o = (md_count_q != '0);

  // Checks
  `AME_ASSERT_HANDSHAKE(JnlHandshake_A, jnl_valid_o, jnl_ready_i, jnl_o, clk_i, rst_ni)
  `AME_ASSERT_HANDSHAKE(MdHandshake_A, md_valid_o, md_ready_i, md_o, clk_i, rst_ni)
  `AME_ASSERT(InHandshake_A, (in_valid_i && !in_ready_o) |=> in_valid_i && $stable(in_i), clk_i,
              rst_ni)
  `AME_ASSERT(MdCountBound_A, md_count_q <= MdCountW'(MdDepth), clk_i, rst_ni)
  `AME_ASSERT(JnlSeqStep_A, jnl_take |=> jnl_seq_q == $past(jnl_seq_q) + SeqOne, clk_i, rst_ni)
  `AME_ASSERT(MdSeqStep_A, md_pop |=> md_seq_q == $past(md_seq_q) + SeqOne, clk_i, rst_ni)
  `AME_ASSERT(MatchStep_A, (advance && is_fill) |=> match_q == $past(match_q) + SeqOne, clk_i,
              rst_ni)
  `AME_ASSERT(FillPortsDiffer_A, passive_valid |-> head.passive_session != head.session, clk_i,
              rst_ni)
  `AME_ASSERT_KNOWN(InReadyKnown_A, in_ready_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(JnlValidKnown_A, jnl_valid_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(MdValidKnown_A, md_valid_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(HeadKindKnown_A, head_valid ? head.kind : OC_INPUT, clk_i, rst_ni)

  `AME_ASSERT(SnapPartKnown_A,
              (head_valid && head.kind == OC_SNAPSHOT) |-> head.snap_part != SNAP_NONE, clk_i,
              rst_ni)
  `AME_ASSERT(UncrossOnFill_A, (head_valid && head.uncross) |-> head.kind == OC_FILL, clk_i, rst_ni)

  `AME_COVER(SelfFill_C, advance && head.kind == OC_FILL && head.passive_session == head.session,
             clk_i, rst_ni)
  `AME_COVER(
      UncrossSelfFill_C,
      advance && head.kind == OC_FILL && head.uncross && head.passive_session == head.session,
      clk_i, rst_ni)
  `AME_COVER(SnapshotEnd_C, advance && head.kind == OC_SNAPSHOT && head.snap_part == SNAP_END,
             clk_i, rst_ni)

endmodule
