// Bulk cancels: the mass cancel of a session and the instrument kill, with the reads of later
// orders running while earlier ones are cancelled.
//
// A mass cancel asks the store for the session's ownership words two ahead and reads every
// owned handle of a word back to back, the level record following each order record, and drops
// orders of other instruments or sides as their levels come back. An iceberg's level id is in its
// extension, so its level read follows the extension read. A kill is handed the instrument's
// levels by the command engine and follows each level's links from its head. The orders wait in a
// few slots, and the oldest is handed to the cancel step, which cancels it at a paced rate and
// corrects its records for the cancels before it.

`include "ame_assert.svh"

module ame_match_bulk
  import ame_pkg::*;
#(
    parameter bit          FeatIceberg = DefFeatIceberg,
    parameter int unsigned Slots       = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       mass_i,
    input session_t   mass_session_i,
    input reason_e    mass_reason_i,
    input logic       is_event_i,
    // Only the filter and the done report read the message
    // verilator lint_off UNUSEDSIGNAL
    input order_msg_t msg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic        kill_i,
    input  logic        kill_level_valid_i,
    output logic        kill_level_ready_o,
    // The walk's slot and price are not needed, the level record carries both
    // verilator lint_off UNUSEDSIGNAL
    input  walk_level_t kill_level_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        kill_end_i,

    output logic busy_o,
    output logic done_o,
    output logic done_session_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,

    output logic   tc_read_valid_o,
    output instr_t tc_read_instr_o,
    input  price_t tc_base_i,

    input  logic     map_ready_i,
    output logic     map_push_o,
    output map_req_t map_req_o,

    input  logic       store_ready_i,
    input  logic       store_push_i,
    input  logic       store_rsp_valid_i,
    input  store_rsp_t store_rsp_i,
    output logic       store_push_o,
    output store_req_t store_req_o,

    input  logic    lx_ready_i,
    input  logic    lx_push_i,
    input  logic    lx_rsp_valid_i,
    // Only the record of a read is taken
    // verilator lint_off UNUSEDSIGNAL
    input  lx_rsp_t lx_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic    lx_push_o,
    output lx_req_t lx_req_o
);

  localparam int unsigned SlotIndexW = $clog2(Slots);
  // Level writes that may wait in the log, and the log depth that covers them
  localparam int unsigned Pending = 3;
  localparam int unsigned Logs = Slots + Pending - 1;
  localparam int unsigned WordW = 64;
  localparam int unsigned CountW = SlotIndexW + 1;

  typedef logic [SlotIndexW-1:0] slot_index_t;
  typedef logic [CountW-1:0] slot_count_t;
  typedef logic [WordW-1:0] own_word_t;

  typedef enum logic [1:0] {
    RD_MAIN,
    RD_EXT,
    RD_WORD
  } read_kind_e;

  typedef struct packed {
    read_kind_e  kind;
    slot_index_t slot;
  } store_tag_t;

  typedef enum logic [1:0] {
    BK_IDLE,
    BK_RUN,
    BK_DONE
  } bulk_state_e;

  bulk_state_e state_q, state_d;

  // Request
  logic mass_q;
  logic kill_q;
  session_t session_q;
  reason_e reason_q;
  qty_t count_q;

  // Order slots, oldest at the head
  slot_index_t head_q;
  slot_index_t tail_q;
  slot_count_t used_q;
  logic [Slots-1:0] main_back_q;
  logic [Slots-1:0] ext_need_q;
  logic [Slots-1:0] ext_ask_q;
  logic [Slots-1:0] ext_back_q;
  logic [Slots-1:0] lx_ask_q;
  logic [Slots-1:0] lx_back_q;
  logic [Slots-1:0] skip_q;
  logic [Slots-1:0] own_rec_q;
  handle_t slot_handle_q[Slots];
  handle_t slot_prev_q[Slots];
  handle_t slot_extension_q[Slots];
  handle_t slot_after_q[Slots];
  qty_t slot_display_q[Slots];
  qty_t slot_hidden_q[Slots];
  session_t slot_session_q[Slots];
  level_id_t slot_level_q[Slots];
  level_rec_t slot_rec_q[Slots];

  // Responses
  logic store_mine;
  store_tag_t store_rsp_tag;
  slot_index_t lx_rsp_tag;
  logic lx_mine;
  logic store_read_push;
  store_tag_t store_push_tag;
  logic lx_read_push;
  slot_index_t lx_push_tag;

  ame_match_track #(
      .Depth(StoreChanDepth),
      .TagW ($bits(store_tag_t))
  ) u_store_track (
      .clk_i,
      .rst_ni,
      .push_i     (store_push_i),
      .push_mine_i(store_read_push),
      .push_tag_i (store_push_tag),
      .rsp_valid_i(store_rsp_valid_i),
      .rsp_mine_o (store_mine),
      .rsp_tag_o  (store_rsp_tag)
  );

  ame_match_track #(
      .Depth(LxChanDepth),
      .TagW (SlotIndexW)
  ) u_lx_track (
      .clk_i,
      .rst_ni,
      .push_i     (lx_push_i),
      .push_mine_i(lx_read_push),
      .push_tag_i (lx_push_tag),
      .rsp_valid_i(lx_rsp_valid_i),
      .rsp_mine_o (lx_mine),
      .rsp_tag_o  (lx_rsp_tag)
  );

  logic store_main_back;
  logic store_ext_back;
  logic store_word_back;
  own_word_t store_word;
  // The display bits of an extension matter only to the sweep
  // verilator lint_off UNUSEDSIGNAL
  iceberg_ext_t store_ext;
  // verilator lint_on UNUSEDSIGNAL
  logic store_iceberg;
  level_id_t store_level;

  assign store_main_back = store_mine && store_rsp_tag.kind == RD_MAIN;
  assign store_ext_back = store_mine && store_rsp_tag.kind == RD_EXT;
  assign store_word_back = store_mine && store_rsp_tag.kind == RD_WORD;
  // A find answers with the rest of the word in its next link and body
  assign store_word = own_word_t'({store_rsp_i.next, store_rsp_i.body});
  assign store_ext = iceberg_ext_t'(store_rsp_i.body);
  assign store_iceberg = FeatIceberg && store_rsp_i.body.kind == KIND_ICEBERG_MAIN;
  assign store_level = store_ext_back ? extension_level(store_rsp_i.next) : store_rsp_i.body.level;

  // Next handle to read
  logic source_valid;
  handle_t source_handle;
  logic find_want;
  handle_t find_bound;
  logic words_left;
  logic chain_active;
  logic chain_first;
  logic chain_back;
  logic running;
  logic skip_pop;
  logic pop;
  logic alloc;
  logic ext_arrival_push;

  assign running = state_q == BK_RUN;

  // A kill's chain moves on as soon as the main record is back, because the extension is in no
  // level list
  assign chain_back = kill_q && store_main_back;

  ame_match_bulk_source u_source (
      .clk_i,
      .rst_ni,
      .mass_i         (state_q == BK_IDLE && mass_i),
      .kill_i         (state_q == BK_IDLE && kill_i),
      .running_i      (running),
      .find_want_o    (find_want),
      .find_bound_o   (find_bound),
      .find_take_i    (store_push_o && store_req_o.op == STORE_OWN_FIND),
      .word_back_i    (store_word_back),
      .word_found_i   (store_rsp_i.found),
      .word_handle_i  (store_rsp_i.handle),
      .word_bits_i    (store_word),
      .words_left_o   (words_left),
      .level_valid_i  (kill_level_valid_i),
      .level_room_i   (used_q < slot_count_t'(Slots)),
      .level_ready_o  (kill_level_ready_o),
      .level_head_i   (kill_level_i.rec.head),
      .level_tail_i   (kill_level_i.rec.tail),
      .record_back_i  (chain_back),
      .record_handle_i(slot_handle_q[store_rsp_tag.slot]),
      .record_next_i  (store_rsp_i.next),
      .chain_active_o (chain_active),
      .chain_first_o  (chain_first),
      .valid_o        (source_valid),
      .handle_o       (source_handle),
      .take_i         (alloc)
  );
  // A plain order's level is read as its record arrives, an iceberg's as its extension arrives
  logic lx_arrival;

  assign lx_arrival = mass_q && ((store_main_back && !store_iceberg) || store_ext_back);

  // Oldest slot waiting for an extension read or a level read
  logic ext_pick_valid;
  slot_index_t ext_pick;
  logic lx_pick_valid;
  slot_index_t lx_pick;

  always_comb begin
    ext_pick_valid = 1'b0;
    ext_pick       = head_q;
    lx_pick_valid  = 1'b0;
    lx_pick        = head_q;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (ext_ask_q[head_q+slot_index_t'(i)]) begin
        ext_pick_valid = 1'b1;
        ext_pick       = head_q + slot_index_t'(i);
      end
      if (lx_ask_q[head_q+slot_index_t'(i)]) begin
        lx_pick_valid = 1'b1;
        lx_pick       = head_q + slot_index_t'(i);
      end
    end
  end

  // Head slot
  slot_index_t head;
  logic head_ready;
  logic head_skip;
  logic head_arriving;
  logic arriving_skip;
  instr_t filter_instr;
  logic take;
  logic start;

  assign head = head_q;
  assign filter_instr = instr_t'(msg_i.instrument);
  assign head_ready = used_q != '0 && main_back_q[head] && (!ext_need_q[head] || ext_back_q[head])
      && lx_back_q[head];
  assign start = state_q == BK_IDLE && (mass_i || kill_i);

  // A skip is decided on the level read as it arrives, a cancel a cycle later from the slot
  assign head_arriving = used_q != '0 && main_back_q[head] &&
      (!ext_need_q[head] || ext_back_q[head]) && lx_mine && lx_rsp_tag == head;

  // The filter is compared on the level record as it lands, and the verdict is held with the
  // slot, so that the message's filter fields never reach the take and the cancel step's outputs
  assign head_skip = skip_q[head];
  assign arriving_skip = mass_q && !is_event_i && ((msg_i.mc_instr_filter &&
      lx_rsp_i.rec.key.instrument != filter_instr) || (msg_i.mc_side_filter &&
      lx_rsp_i.rec.key.side != msg_i.side));

  // Cancel step
  logic cancel_busy;
  logic cancel_pop;
  logic cancel_emit;
  outcome_t cancel_oc;
  logic head_known;
  logic rec_logged;
  logic link_logged;
  logic write_due;
  logic store_write;
  store_req_t store_write_req;
  logic lx_write_due;
  logic lx_write;
  lx_req_t lx_write_req;
  logic drained;

  assign take = state_q == BK_RUN && !cancel_busy && head_ready && !head_skip;

  ame_match_bulk_cancel #(
      .FeatIceberg(FeatIceberg),
      .Logs       (Logs),
      .Pending    (Pending)
  ) u_cancel (
      .clk_i,
      .rst_ni,
      .start_i          (start),
      .reason_i         (kill_q ? RSN_INSTR_KILL : reason_q),
      .take_i           (take),
      .busy_o           (cancel_busy),
      .pop_o            (cancel_pop),
      .handle_i         (slot_handle_q[head]),
      .session_i        (slot_session_q[head]),
      .level_i          (slot_level_q[head]),
      .display_i        (slot_display_q[head]),
      .hidden_i         (slot_hidden_q[head]),
      .ext_i            (ext_need_q[head]),
      .ext_handle_i     (slot_extension_q[head]),
      .rec_valid_i      (own_rec_q[head]),
      .rec_i            (slot_rec_q[head]),
      .prev_i           (slot_prev_q[head]),
      .after_i          (slot_after_q[head]),
      .rec_known_o      (head_known),
      .rec_logged_o     (rec_logged),
      .link_logged_o    (link_logged),
      .tc_read_valid_o,
      .tc_read_instr_o,
      .tc_base_i,
      .out_free_i,
      .map_ready_i,
      .emit_o           (cancel_emit),
      .emit_oc_o        (cancel_oc),
      .map_push_o,
      .map_req_o,
      .store_ready_i,
      .write_due_o      (write_due),
      .store_write_o    (store_write),
      .store_write_req_o(store_write_req),
      .lx_ready_i,
      .lx_read_i        (lx_pick_valid),
      .lx_write_due_o   (lx_write_due),
      .lx_write_o       (lx_write),
      .lx_write_req_o   (lx_write_req),
      .drained_o        (drained)
  );

  assign skip_pop = state_q == BK_RUN && !cancel_busy && ((head_ready && head_skip) ||
      (head_arriving && !lx_back_q[head] && arriving_skip));
  assign pop = skip_pop || cancel_pop;

  // Store requests: leftover writes, then extension reads, then the next word, then order reads.
  // An order read ahead of a cancel that has not yet written misses that cancel's writes, and up
  // to Slots orders are read ahead. A level read can also pass up to Pending - 1 queued level
  // writes, so the log holds Slots + Pending - 1 cancels. A slot that empties is refilled from
  // the next cycle on, so that a skip on a level landing late in the cycle stays off the push.
  //
  // The request is chosen by what is due, and the ready and the slot room only gate the push, so
  // that neither the store's ready nor a skip on arrival reaches the request itself.
  logic ext_arrival;

  assign ext_arrival = store_main_back && store_iceberg;

  always_comb begin
    store_req_o    = '0;
    store_push_tag = '{kind: RD_MAIN, slot: tail_q};
    if (write_due) begin
      store_req_o = store_write_req;
    end else if (ext_pick_valid) begin
      store_req_o.op     = STORE_READ;
      store_req_o.handle = slot_extension_q[ext_pick];
      store_push_tag     = '{kind: RD_EXT, slot: ext_pick};
    end else if (ext_arrival) begin
      store_req_o.op     = STORE_READ;
      store_req_o.handle = body_extension(store_rsp_i.body);
      store_push_tag     = '{kind: RD_EXT, slot: store_rsp_tag.slot};
    end else if (find_want) begin
      store_req_o.op      = STORE_OWN_FIND;
      store_req_o.session = session_q;
      store_req_o.handle  = find_bound;
      store_push_tag      = '{kind: RD_WORD, slot: tail_q};
    end else begin
      store_req_o.op     = STORE_READ;
      store_req_o.handle = source_handle;
    end
  end

  always_comb begin
    store_read_push  = 1'b0;
    alloc            = 1'b0;
    ext_arrival_push = 1'b0;
    if (!write_due && store_ready_i) begin
      if (ext_pick_valid || find_want) begin
        store_read_push = 1'b1;
      end else if (ext_arrival) begin
        store_read_push  = 1'b1;
        ext_arrival_push = 1'b1;
      end else if (running && source_valid && used_q < slot_count_t'(Slots)) begin
        store_read_push = 1'b1;
        alloc           = 1'b1;
      end
    end
    store_push_o = store_write || store_read_push;
  end

  // Level requests: the cancels' writes, then reads of levels whose orders are back. A read on
  // arrival comes last, after a waiting write too, so that the request is chosen from registers.
  logic lx_arrival_push;

  always_comb begin
    lx_req_o    = '0;
    lx_push_tag = lx_pick;
    if (lx_write_due) begin
      lx_req_o = lx_write_req;
    end else if (lx_pick_valid) begin
      lx_req_o.op    = LX_READ;
      lx_req_o.level = slot_level_q[lx_pick];
    end else begin
      lx_req_o.op    = LX_READ;
      lx_req_o.level = store_level;
      lx_push_tag    = store_rsp_tag.slot;
    end
  end

  assign lx_read_push = lx_ready_i && !lx_write_due && (lx_pick_valid || lx_arrival);
  assign lx_arrival_push = lx_ready_i && !lx_write_due && !lx_pick_valid && lx_arrival;
  assign lx_push_o = lx_write || lx_read_push;

  // Item control and the done report
  always_comb begin
    state_d        = state_q;
    done_o         = 1'b0;
    done_session_o = 1'b0;
    emit_o         = cancel_emit;
    emit_oc_o      = cancel_oc;

    unique case (state_q)
      BK_IDLE: begin
        if (mass_i || kill_i) begin
          state_d = BK_RUN;
        end
      end

      BK_RUN: begin
        if (used_q == '0 && !alloc && mass_q && !words_left) begin
          state_d = BK_DONE;
        end else if (used_q == '0 && !alloc && kill_q && kill_end_i && !chain_active) begin
          state_d = BK_DONE;
        end
      end

      // The leftover writes go out before we let the next item have the channels
      BK_DONE: begin
        emit_oc_o          = '0;
        emit_oc_o.kind     = OC_MASS_DONE;
        emit_oc_o.reason   = reason_q;
        emit_oc_o.session  = session_q;
        emit_oc_o.quantity = count_q;
        emit_oc_o.last     = !is_event_i;
        if (!is_event_i) begin
          emit_oc_o.clordid    = msg_i.clordid;
          emit_oc_o.instrument = msg_i.instrument;
          emit_oc_o.side       = msg_i.side;
        end
        if (drained && (kill_q || out_free_i)) begin
          emit_o         = mass_q;
          done_o         = 1'b1;
          done_session_o = mass_q && is_event_i;
          state_d        = BK_IDLE;
        end
      end

      default: state_d = BK_IDLE;
    endcase
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= BK_IDLE;
      mass_q      <= 1'b0;
      kill_q      <= 1'b0;
      head_q      <= '0;
      tail_q      <= '0;
      used_q      <= '0;
      main_back_q <= '0;
      ext_need_q  <= '0;
      ext_ask_q   <= '0;
      ext_back_q  <= '0;
      lx_ask_q    <= '0;
      lx_back_q   <= '0;
      skip_q      <= '0;
      own_rec_q   <= '0;
    end else begin
      state_q <= state_d;

      // Start
      if (start) begin
        mass_q <= mass_i;
        kill_q <= kill_i;
      end else if (state_q == BK_DONE && state_d == BK_IDLE) begin
        mass_q <= 1'b0;
        kill_q <= 1'b0;
      end

      // Slots
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      used_q <= used_q + slot_count_t'(alloc) - slot_count_t'(pop);

      if (store_main_back) begin
        main_back_q[store_rsp_tag.slot] <= 1'b1;
        ext_need_q[store_rsp_tag.slot]  <= store_iceberg;
        ext_ask_q[store_rsp_tag.slot]   <= store_iceberg && !ext_arrival_push;
        lx_ask_q[store_rsp_tag.slot]    <= mass_q && !store_iceberg && !lx_arrival_push;
      end
      if (store_read_push && store_push_tag.kind == RD_EXT && !ext_arrival_push) begin
        ext_ask_q[ext_pick] <= 1'b0;
      end
      if (store_ext_back) begin
        ext_back_q[store_rsp_tag.slot] <= 1'b1;
        lx_ask_q[store_rsp_tag.slot]   <= mass_q && !lx_arrival_push;
      end
      if (lx_read_push && !lx_arrival_push) begin
        lx_ask_q[lx_pick] <= 1'b0;
      end
      if (lx_mine) begin
        lx_back_q[lx_rsp_tag] <= 1'b1;
        skip_q[lx_rsp_tag]    <= arriving_skip;
        own_rec_q[lx_rsp_tag] <= 1'b1;
      end

      // A slot emptied by a skip on arrival may be filled again in the same cycle
      if (alloc) begin
        tail_q              <= tail_q + 1'b1;
        main_back_q[tail_q] <= 1'b0;
        ext_need_q[tail_q]  <= 1'b0;
        ext_ask_q[tail_q]   <= 1'b0;
        ext_back_q[tail_q]  <= 1'b0;
        lx_ask_q[tail_q]    <= 1'b0;
        lx_back_q[tail_q]   <= kill_q;
        skip_q[tail_q]      <= 1'b0;
        own_rec_q[tail_q]   <= kill_q && chain_first;
      end
    end
  end

  // Data
  always_ff @(posedge clk_i) begin
    if (start) begin
      session_q <= mass_session_i;
      reason_q  <= mass_reason_i;
      count_q   <= '0;
    end else if (cancel_pop) begin
      count_q <= count_q + 1'b1;
    end

    // The first order of a kill's level takes the record that the walk gave
    if (kill_level_valid_i && kill_level_ready_o) begin
      slot_rec_q[tail_q] <= kill_level_i.rec;
    end

    if (alloc) begin
      slot_handle_q[tail_q] <= source_handle;
    end
    if (store_main_back) begin
      slot_prev_q[store_rsp_tag.slot]      <= store_rsp_i.prev;
      slot_extension_q[store_rsp_tag.slot] <= body_extension(store_rsp_i.body);
      slot_after_q[store_rsp_tag.slot]     <= store_rsp_i.next;
      slot_display_q[store_rsp_tag.slot]   <= store_rsp_i.body.display_qty;
      slot_hidden_q[store_rsp_tag.slot]    <= '0;
      slot_session_q[store_rsp_tag.slot]   <= store_rsp_i.body.session;
    end
    if (store_main_back || store_ext_back) begin
      slot_level_q[store_rsp_tag.slot] <= store_level;
    end
    if (store_ext_back) begin
      slot_hidden_q[store_rsp_tag.slot] <= store_ext.hidden_qty;
    end
    if (lx_mine) begin
      slot_rec_q[lx_rsp_tag] <= lx_rsp_i.rec;
    end
  end

  assign busy_o = state_q != BK_IDLE;


  // Without icebergs no order needs an extension read
  if (!FeatIceberg) begin : g_no_iceberg
    `AME_ASSERT(NoExtension_A, ext_need_q == '0, clk_i, rst_ni)
  end

  `AME_ASSERT(StartWhenIdle_A, (mass_i || kill_i) |-> state_q == BK_IDLE, clk_i, rst_ni)
  `AME_ASSERT(OneStart_A, !(mass_i && kill_i), clk_i, rst_ni)
  `AME_ASSERT(IdleEmpty_A, state_q == BK_IDLE |-> used_q == '0, clk_i, rst_ni)
  `AME_ASSERT(SlotBound_A, used_q <= slot_count_t'(Slots), clk_i, rst_ni)
  `AME_ASSERT(HeadRecordKnown_A, take |-> head_known, clk_i, rst_ni)
  `AME_ASSERT(ReadOwnSession_A,
              (mass_q && store_main_back) |-> store_rsp_i.body.session == session_q, clk_i, rst_ni)
  `AME_ASSERT(MainRecordRead_A,
              store_main_back |-> store_rsp_i.body.kind inside {KIND_PLAIN, KIND_ICEBERG_MAIN},
              clk_i, rst_ni)
  `AME_ASSERT(WritesWhenReady_A, store_write |-> store_ready_i, clk_i, rst_ni)
  `AME_ASSERT(SkipHeld_A, (state_q == BK_RUN && head_ready) |-> head_skip == (mass_q && !is_event_i &&
              ((msg_i.mc_instr_filter && slot_rec_q[head].key.instrument != filter_instr) ||
              (msg_i.mc_side_filter && slot_rec_q[head].key.side != msg_i.side))), clk_i, rst_ni)
  `AME_ASSERT(WriteWhenDue_A, (write_due && store_ready_i) |-> store_write, clk_i, rst_ni)
  `AME_ASSERT(SkipOutsideCancel_A, skip_pop |-> !cancel_pop, clk_i, rst_ni)

  `AME_COVER(SkipAndRead_C, pop && alloc && state_q == BK_RUN, clk_i, rst_ni)
  `AME_COVER(LevelFromLog_C, take && rec_logged, clk_i, rst_ni)
  `AME_COVER(LinkFromLog_C, take && link_logged, clk_i, rst_ni)

endmodule
