`include "ame_assert.svh"

// Report generator behind the book engine. Each outcome is decoded in one go
// into up to two execution reports, up to two market data messages and at
// most one journal record. The record is sent beat by beat from one register,
// while the reports and market data wait in queues until the journal port has
// taken the record at their journal position, so nothing leaves ahead of its
// record. A remainder cancel right after its trade is folded into the trade
// record. The book engine marks each fill with what it knows of that: a fill
// that a cancel folds into carries the cancel's reason and goes out at once,
// as does a fill that nothing folds into, and only a fill whose end the engine
// does not know yet is held back until the next outcome shows it.
module ame_report
  import ame_pkg::*;
#(
    parameter bit FeatAuction  = DefFeatAuction,
    parameter bit FeatSnapshot = DefFeatSnapshot
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  outcome_t              in_i,
    input  jnl_pos_t              jnl_taken_i,
    output logic                  rpt_valid_o [NumPorts],
    output report_t               rpt_o       [NumPorts],
    output logic                  rpt_reopen_o[NumPorts],
    output logic                  jnl_valid_o,
    input  logic                  jnl_ready_i,
    output logic      [BeatW-1:0] jnl_beat_o,
    output logic                  jnl_last_o,
    output logic                  md_valid_o,
    input  logic                  md_ready_i,
    output md_entry_t             md_o
);

  localparam int unsigned InDepth = 2;
  localparam int unsigned MdDepth = 16;
  localparam int unsigned MdPtrW = $clog2(MdDepth);
  localparam int unsigned MdCountW = $clog2(MdDepth + 1);
  localparam int unsigned RelDepth = 32;
  localparam int unsigned RelPtrW = $clog2(RelDepth);
  localparam int unsigned RelCountW = $clog2(RelDepth + 1);
  localparam int unsigned RecordW = JnlInputBeats * BeatW;
  localparam int unsigned BodyBeats = JnlInputBeats - 1;
  localparam int unsigned BeatIndexW = $clog2(JnlInputBeats);
  localparam int unsigned HeadW = BeatW / 2;
  localparam int unsigned ReasonLsb = 40 - HeadW;
  localparam logic [31:0] SeqOne = 32'd1;
  localparam logic [BeatIndexW-1:0] InputLastBeat = BeatIndexW'(JnlInputBeats - 1);
  localparam logic [BeatIndexW-1:0] RecordLastBeat = BeatIndexW'(ReportBeats - 1);

  // Report as held for release, without its sequence number and with only
  // the bits that can be set. A report type fits four bits, and a handle is
  // either none or a handle number.
  typedef struct packed {
    logic [31:0] match_or_leaves2;
    qty_t        leaves;
    qty_t        quantity;
    price_t      price;
    logic [2:0]  other_session;
    logic        no_handle;
    handle_t     handle;
    clordid_t    clordid;
    session_t    session;
    logic        aggressor;
    side_e       side;
    msg_instr_t  instrument;
    reason_e     reason;
    logic [3:0]  rcode;
  } held_report_t;

  // Release queue entry: the owner's report and what the resting side's
  // report differs in. It is kept to 256 bits, the width of one macro.
  typedef struct packed {
    logic         owner_valid;
    logic         passive_valid;
    logic         reopen;
    session_t     passive_session;
    handle_t      passive_handle;
    qty_t         passive_leaves;
    held_report_t owner;
  } held_t;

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

  // The sequence number, reserved bits and bits that are always zero are not
  // held.
  function automatic held_report_t hold_report(report_t rpt);
    held_report_t held;
    held.match_or_leaves2 = rpt.match_or_leaves2;
    held.leaves           = rpt.leaves;
    held.quantity         = rpt.quantity;
    held.price            = rpt.price;
    held.other_session    = rpt.other_session;
    held.no_handle        = rpt.handle == WireNoHandle;
    held.handle           = handle_t'(rpt.handle);
    held.clordid          = rpt.clordid;
    held.session          = rpt.session;
    held.aggressor        = rpt.aggressor;
    held.side             = rpt.side;
    held.instrument       = rpt.instrument;
    held.reason           = rpt.reason;
    held.rcode            = rpt.rtype[3:0];
    return held;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic report_t unhold_report(held_report_t held);
    report_t rpt;
    rpt                  = '0;
    rpt.match_or_leaves2 = held.match_or_leaves2;
    rpt.leaves           = held.leaves;
    rpt.quantity         = held.quantity;
    rpt.price            = held.price;
    rpt.other_session    = held.other_session;
    rpt.handle           = held.no_handle ? WireNoHandle : 16'(held.handle);
    rpt.clordid          = held.clordid;
    rpt.session          = held.session;
    rpt.aggressor        = held.aggressor;
    rpt.side             = held.side;
    rpt.instrument       = held.instrument;
    rpt.reason           = held.reason;
    rpt.rtype            = record_type_e'(8'(held.rcode));
    return rpt;
  endfunction

  // The wire type codes all fit the three bits kept, and market data only
  // names instruments below NumInstr, so the queue keeps the instrument index.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic md_entry_t md_message(md_type_e mtype, msg_instr_t instrument, side_e side,
                                           price_t price, qty_t quantity);
    md_entry_t msg;
    msg.mcode      = mtype[2:0];
    msg.instrument = instr_t'(instrument);
    msg.side       = side;
    msg.price      = price;
    msg.quantity   = quantity;
    return msg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode
  // Rejections of bad commands carry no item, so we remember from the item's
  // OC_INPUT whether the outcomes that follow belong to an event.
  logic                     item_is_event_q;
  logic       [       31:0] match_q;

  logic                     owner_valid;
  logic                     owner_reopen;
  report_t                  owner_rpt;
  logic                     passive_valid;
  logic                     jnl_needed;
  logic                     record_due;
  logic                     jnl_long;
  /* verilator lint_off UNUSEDSIGNAL */
  // The journal fills in the sequence number half of beat 0.
  logic       [RecordW-1:0] jnl_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [        1:0] md_needed;
  md_entry_t                md_first;
  md_entry_t                md_level;
  logic                     is_fill;
  logic                     trade_open_q;
  logic                     fold_due_q;
  session_t                 open_session_q;
  clordid_t                 open_clordid_q;
  logic                     open_handle_valid_q;
  handle_t                  open_handle_q;
  qty_t                     open_leaves_q;
  logic                     fold;
  logic                     close_trade;
  logic                     has_reports;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the event code is read from an event frame, and only beat 0 of the
  // input header record.
  event_msg_t               head_event;
  report_t                  input_header;
  /* verilator lint_on UNUSEDSIGNAL */
  report_t                  trade_rec;
  logic                     fill_aggressor;
  clordid_t                 fill_clordid;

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
  logic      auction_md;
  md_entry_t auction_msg;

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
  logic      snap_md;
  md_entry_t snap_msg;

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
    trade_rec.reason           = head.fill_end == FILL_END_FOLD ? head.reason : RSN_NONE;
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
    jnl_needed    = 1'b0;
    jnl_long      = 1'b0;
    jnl_data      = '0;
    md_needed     = {1'b0, head.md_valid};
    md_first      = md_message(MD_LEVEL, head.instrument, head.md_side, head.md_price, head.md_qty);
    md_level      = md_first;

    case (head.kind)
      OC_INPUT: begin
        jnl_needed = 1'b1;
        jnl_long   = 1'b1;
        jnl_data   = {head.item.payload, head.item.gseq, BeatW'(input_header)};
      end

      OC_ACCEPTED, OC_REJECTED, OC_CANCELLED, OC_REPLACED, OC_MASS_DONE: begin
        case (head.kind)
          OC_ACCEPTED:  owner_rpt = outcome_record(head, RPT_ACCEPTED);
          OC_REJECTED:  owner_rpt = outcome_record(head, RPT_REJECTED);
          OC_CANCELLED: owner_rpt = outcome_record(head, RPT_CANCELLED);
          OC_REPLACED:  owner_rpt = outcome_record(head, RPT_REPLACED);
          default:      owner_rpt = outcome_record(head, RPT_MASS_DONE);
        endcase
        owner_valid = !(head.kind == OC_REJECTED && item_is_event_q);
        jnl_needed  = 1'b1;
        jnl_data    = RecordW'(owner_rpt);
      end

      OC_SESSION: begin
        owner_rpt          = outcome_record(head, RPT_SESSION);
        owner_rpt.reason   = RSN_NONE;
        owner_rpt.quantity = qty_t'(head_event.code);
        owner_valid        = 1'b1;
        owner_reopen       = head.item.is_event && head_event.code == EV_PORT_UP;
        jnl_needed         = 1'b1;
        jnl_data           = RecordW'(owner_rpt);
      end

      OC_FILL: begin
        owner_rpt           = outcome_record(head, RPT_FILL);
        owner_rpt.reason    = RSN_NONE;
        owner_rpt.aggressor = fill_aggressor;
        owner_rpt.clordid   = fill_clordid;
        if (head.passive_session == head.session) begin
          owner_rpt.rtype            = RPT_FILL_SELF;
          owner_rpt.handle           = 16'(head.passive_handle);
          owner_rpt.other_session    = head.session;
          owner_rpt.match_or_leaves2 = head.passive_leaves;
        end else begin
          owner_rpt.match_or_leaves2 = match_q;
          passive_valid              = 1'b1;
        end
        owner_valid = 1'b1;
        jnl_needed  = 1'b1;
        jnl_data    = RecordW'(trade_rec);

        // An uncross fill publishes only its level message
        if (!head.uncross) begin
          md_needed = head.md_valid ? 2'd2 : 2'd1;
          md_first  = md_message(MD_TRADE, head.instrument, head.side, head.price, head.quantity);
        end
      end

      OC_STATE: begin
        jnl_needed = 1'b1;
        jnl_data   = RecordW'(outcome_record(head, JNL_STATE));
        md_needed  = head.md_valid ? 2'd2 : 2'd1;
        md_first   = md_message(MD_STATE, head.instrument, SIDE_BUY, head.price, head.quantity);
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

    record_due = jnl_needed;
    if (fold) begin
      jnl_needed = 1'b0;
    end
  end

  // Remainder fold
  // A fill marked FILL_END_FOLD carries the reason of the remainder cancel
  // that comes next, so its record goes out whole at once and the cancel then
  // writes no record of its own. A fill marked FILL_END_SEND goes out as it
  // is. A fill whose item goes on and whose end the engine did not know is
  // held unsent: if the next outcome cancels that trade's aggressor remainder,
  // the cancel's reason goes into the held record and the cancel writes no
  // record of its own, and anything else sends the trade as it is. A rest
  // refusal never folds, because the engine has already sent the fill before
  // it there.
  assign fold = (trade_open_q || fold_due_q) && head_valid && head.kind == OC_CANCELLED &&
      !rest_refusal(head.reason) && head.session == open_session_q &&
      head.clordid == open_clordid_q && head.handle_valid == open_handle_valid_q &&
      head.handle == open_handle_q;
  assign close_trade = trade_open_q && head_valid && !fold;
  assign has_reports = owner_valid || passive_valid;

  // Journal record output
  // Beat 0 keeps only its upper half, because the journal puts the record's
  // sequence number in the lower half.
  logic                                 ser_valid_q;
  logic                                 ser_long_q;
  logic     [BeatIndexW-1:0]            ser_beat_q;
  logic     [BeatIndexW-1:0]            body_index;
  logic     [     HeadW-1:0]            ser_head_q;
  logic     [ BodyBeats-1:0][BeatW-1:0] ser_body_q;
  logic                                 ser_take;
  logic                                 ser_done;
  logic                                 jnl_load;
  jnl_pos_t                             last_pos_q;
  jnl_pos_t                             position;

  // A held trade goes out in the cycle the next outcome shows it is not
  // folded, so that back-to-back fills keep the journal busy.
  assign jnl_valid_o = ser_valid_q && (!trade_open_q || close_trade);
  assign jnl_last_o  = ser_beat_q == (ser_long_q ? InputLastBeat : RecordLastBeat);
  assign body_index  = ser_beat_q - 1'b1;
  assign jnl_beat_o  = (ser_beat_q == '0) ? {ser_head_q, HeadW'(0)} : ser_body_q[body_index];
  assign ser_take    = jnl_valid_o && jnl_ready_i;
  assign ser_done    = ser_take && jnl_last_o;
  assign jnl_load    = advance && jnl_needed;
  assign position    = jnl_needed ? last_pos_q + 1'b1 : last_pos_q;

  // Output space
  logic                 jnl_room;
  logic                 md_room;
  logic                 rel_room;
  logic [ MdCountW-1:0] md_count_q;
  logic [RelCountW-1:0] rel_count_q;
  logic                 rel_pop;

  assign jnl_room   = !jnl_needed || !ser_valid_q || ser_done;
  assign md_room    = md_count_q <= MdCountW'(MdDepth) - MdCountW'(md_needed);
  assign rel_room   = !has_reports || rel_count_q != RelCountW'(RelDepth);
  assign head_ready = jnl_room && md_room && rel_room;
  assign advance    = head_valid && head_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ser_valid_q  <= 1'b0;
      ser_long_q   <= 1'b0;
      ser_beat_q   <= '0;
      trade_open_q <= 1'b0;
      fold_due_q   <= 1'b0;
      last_pos_q   <= '0;
    end else begin
      if (jnl_load) begin
        ser_valid_q  <= 1'b1;
        ser_long_q   <= jnl_long;
        ser_beat_q   <= '0;
        trade_open_q <= is_fill && !head.last && !head.uncross && head.fill_end == FILL_END_OPEN;
        fold_due_q   <= is_fill && head.fill_end == FILL_END_FOLD;
        last_pos_q   <= position;
      end else begin
        if (ser_done) begin
          ser_valid_q <= 1'b0;
        end else if (ser_take) begin
          ser_beat_q <= ser_beat_q + 1'b1;
        end
        if ((advance && fold) || close_trade) begin
          trade_open_q <= 1'b0;
        end
        if (advance && fold) begin
          fold_due_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (jnl_load) begin
      ser_head_q          <= jnl_data[BeatW-1:HeadW];
      ser_body_q          <= jnl_data[RecordW-1:BeatW];
      open_session_q      <= head.session;
      open_clordid_q      <= head.clordid;
      open_handle_valid_q <= head.handle_valid;
      open_handle_q       <= head.handle;
      open_leaves_q       <= head.leaves;
    end else if (advance && fold && trade_open_q) begin
      ser_head_q[ReasonLsb+:8] <= head.reason;
    end
  end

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

  // Release queue
  // Every outcome with reports takes one entry, its position in flops and
  // its reports in a RAM. Each entry's done flag is set from a registered
  // compare with the journal's taken count and then stays set, so an entry
  // that waits a long time can never fall outside the compare's window. A
  // done head is read out when no new entry is written. Writes come at most
  // two cycles in a row (a record and the cancel folded into it), so a read
  // waits at most two cycles, and holding the write instead would cost a
  // journal cycle on every fill.
  jnl_pos_t                     rel_pos_q     [RelDepth];
  logic     [     RelDepth-1:0] rel_done_q;
  logic     [      RelPtrW-1:0] rel_wr_q;
  logic     [      RelPtrW-1:0] rel_rd_q;
  logic                         rel_push;
  logic                         rel_read_q;
  held_t                        rel_wdata;
  logic     [$bits(held_t)-1:0] rel_rdata_raw;
  held_t                        rel_rdata;

  assign rel_push = advance && has_reports;
  assign rel_pop  = !rel_push && (rel_count_q != '0) && rel_done_q[rel_rd_q];

  always_comb begin
    rel_wdata                 = '0;
    rel_wdata.owner_valid     = owner_valid;
    rel_wdata.passive_valid   = passive_valid;
    rel_wdata.reopen          = owner_reopen;
    rel_wdata.passive_session = head.passive_session;
    rel_wdata.passive_handle  = head.passive_handle;
    rel_wdata.passive_leaves  = head.passive_leaves;
    rel_wdata.owner           = hold_report(owner_rpt);
  end

  ame_ram_sp #(
      .DEPTH(RelDepth),
      .WIDTH($bits(held_t))
  ) u_rel_ram (
      .clk_i  (clk_i),
      .req_i  (rel_push || rel_pop),
      .we_i   (rel_push),
      .addr_i (rel_push ? rel_wr_q : rel_rd_q),
      .wdata_i(rel_wdata),
      .rdata_o(rel_rdata_raw)
  );

  assign rel_rdata = held_t'(rel_rdata_raw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_done_q  <= '0;
      rel_wr_q    <= '0;
      rel_rd_q    <= '0;
      rel_count_q <= '0;
      rel_read_q  <= 1'b0;
    end else begin
      for (int e = 0; e < RelDepth; e++) begin
        if (rel_push && rel_wr_q == RelPtrW'(e)) begin
          rel_done_q[e] <= 1'b0;
        end else if ($signed(jnl_taken_i - rel_pos_q[e]) >= 0) begin
          rel_done_q[e] <= 1'b1;
        end
      end
      rel_wr_q    <= rel_wr_q + RelPtrW'(rel_push);
      rel_rd_q    <= rel_rd_q + RelPtrW'(rel_pop);
      rel_count_q <= rel_count_q + RelCountW'(rel_push) - RelCountW'(rel_pop);
      rel_read_q  <= rel_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_push) begin
      rel_pos_q[rel_wr_q] <= position;
    end
  end

  // Execution reports
  // Two report registers serve every port, and each port picks one of them
  // with its own select flop.
  logic    rpt_valid_q  [NumPorts];
  logic    rpt_passive_q[NumPorts];
  logic    rpt_reopen_q [NumPorts];
  report_t owner_rpt_q;
  report_t passive_rpt_q;
  report_t read_owner;
  report_t read_passive;

  always_comb begin
    read_owner             = unhold_report(rel_rdata.owner);
    read_passive           = read_owner;
    read_passive.session   = rel_rdata.passive_session;
    read_passive.side      = side_e'(!read_owner.side);
    read_passive.aggressor = 1'b0;
    read_passive.clordid   = read_owner.aggressor ? '0 : read_owner.clordid;
    read_passive.handle    = 16'(rel_rdata.passive_handle);
    read_passive.leaves    = rel_rdata.passive_leaves;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        rpt_valid_q[p]   <= 1'b0;
        rpt_passive_q[p] <= 1'b0;
        rpt_reopen_q[p]  <= 1'b0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        rpt_valid_q[p] <= rel_read_q &&
            ((rel_rdata.owner_valid && rel_rdata.owner.session == session_t'(p)) ||
             (rel_rdata.passive_valid && rel_rdata.passive_session == session_t'(p)));
        rpt_passive_q[p] <= rel_read_q && rel_rdata.passive_valid &&
            rel_rdata.passive_session == session_t'(p);
        rpt_reopen_q[p] <= rel_read_q && rel_rdata.reopen &&
            rel_rdata.owner.session == session_t'(p);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_read_q) begin
      owner_rpt_q   <= read_owner;
      passive_rpt_q <= read_passive;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      rpt_valid_o[p]  = rpt_valid_q[p];
      rpt_o[p]        = rpt_passive_q[p] ? passive_rpt_q : owner_rpt_q;
      rpt_reopen_o[p] = rpt_reopen_q[p];
    end
  end

  // Market data queue
  // Each message waits for its position like a release queue entry, with a
  // done flag of its own.
  md_entry_t               md_mem_q  [MdDepth];
  jnl_pos_t                md_pos_q  [MdDepth];
  logic      [MdDepth-1:0] md_done_q;
  logic      [ MdPtrW-1:0] md_rd_q;
  logic      [ MdPtrW-1:0] md_wr_q;
  logic      [        1:0] md_push;
  logic                    md_pop;

  assign md_push    = advance ? md_needed : 2'd0;
  assign md_valid_o = (md_count_q != '0) && md_done_q[md_rd_q];
  assign md_pop     = md_valid_o && md_ready_i;
  assign md_o       = md_mem_q[md_rd_q];

  always_ff @(posedge clk_i) begin
    if (md_push != 2'd0) begin
      md_mem_q[md_wr_q] <= md_first;
      md_pos_q[md_wr_q] <= position;
    end
    if (md_push == 2'd2) begin
      md_mem_q[md_wr_q+MdPtrW'(1)] <= md_level;
      md_pos_q[md_wr_q+MdPtrW'(1)] <= position;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_done_q  <= '0;
      md_rd_q    <= '0;
      md_wr_q    <= '0;
      md_count_q <= '0;
    end else begin
      for (int e = 0; e < MdDepth; e++) begin
        if ((md_push != 2'd0 && md_wr_q == MdPtrW'(e)) ||
            (md_push == 2'd2 && md_wr_q + MdPtrW'(1) == MdPtrW'(e))) begin
          md_done_q[e] <= 1'b0;
        end else if ($signed(jnl_taken_i - md_pos_q[e]) >= 0) begin
          md_done_q[e] <= 1'b1;
        end
      end
      md_wr_q    <= md_wr_q + MdPtrW'(md_push);
      md_rd_q    <= md_rd_q + MdPtrW'(md_pop);
      md_count_q <= md_count_q + MdCountW'(md_push) - MdCountW'(md_pop);
    end
  end

  // Checks
  `AME_ASSERT(JnlHold_A, (jnl_valid_o && !jnl_ready_i) |=> jnl_valid_o && $stable(jnl_beat_o)
                         && $stable(jnl_last_o), clk_i, rst_ni)
  `AME_ASSERT_HANDSHAKE(MdHandshake_A, md_valid_o, md_ready_i, md_o, clk_i, rst_ni)
  `AME_ASSERT(InHandshake_A, (in_valid_i && !in_ready_o) |=> in_valid_i && $stable(in_i), clk_i,
              rst_ni)
  `AME_ASSERT(MdCountBound_A, md_count_q <= MdCountW'(MdDepth), clk_i, rst_ni)
  `AME_ASSERT(RelCountBound_A, rel_count_q <= RelCountW'(RelDepth), clk_i, rst_ni)
  `AME_ASSERT(RelPushAlone_A, !(rel_push && rel_pop), clk_i, rst_ni)
  `AME_ASSERT(HeldExact_A, rel_push |-> unhold_report(rel_wdata.owner) == owner_rpt, clk_i, rst_ni)
  `AME_ASSERT(MatchStep_A, (advance && is_fill) |=> match_q == $past(match_q) + SeqOne, clk_i,
              rst_ni)
  `AME_ASSERT(FillPortsDiffer_A,
              (head_valid && passive_valid) |-> head.passive_session != head.session, clk_i, rst_ni)
  `AME_ASSERT(OpenTradeUnsent_A, trade_open_q |-> ser_valid_q && ser_beat_q == '0, clk_i, rst_ni)
  `AME_ASSERT(FoldQuantity_A, (advance && fold) |-> head.quantity == open_leaves_q, clk_i, rst_ni)
  `AME_ASSERT(FoldDue_A, (head_valid && fold_due_q && record_due) |-> fold, clk_i, rst_ni)
  `AME_ASSERT(FoldDueReason_A, (advance && fold && fold_due_q) |-> ser_head_q[ReasonLsb+:8] ==
              head.reason, clk_i, rst_ni)
  `AME_ASSERT(FoldEndsOne_A, !(trade_open_q && fold_due_q), clk_i, rst_ni)
  `AME_ASSERT(FoldFillGoesOn_A, (head_valid && is_fill && head.fill_end == FILL_END_FOLD) |->
              !head.last && !head.uncross && head.reason != RSN_NONE && !rest_refusal(head.reason),
              clk_i, rst_ni)
  `AME_ASSERT(MdInstrument_A, (advance && md_needed != 2'd0) |-> head.instrument < 8'(NumInstr),
              clk_i, rst_ni)
  `AME_ASSERT(InFlightBound_A, $signed(last_pos_q - jnl_taken_i) >= 0 && $signed
              (last_pos_q - jnl_taken_i) < 64, clk_i, rst_ni)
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
  `AME_COVER(RemainderFold_C, advance && fold && trade_open_q, clk_i, rst_ni)
  `AME_COVER(MarkedFold_C, advance && fold && fold_due_q, clk_i, rst_ni)
  `AME_COVER(MarkedSend_C,
             advance && is_fill && !head.last && head.fill_end == FILL_END_SEND, clk_i, rst_ni)
  `AME_COVER(WideInstrumentReject_C,
             advance && head.kind == OC_REJECTED && head.instrument >= 8'(NumInstr), clk_i, rst_ni)

endmodule
