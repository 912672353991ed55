// Cancel step of the bulk engine: takes the head order, works out its level record after the
// cancel, sends the cancelled outcome at the paced rate and queues the cancel's writes.
//
// The head's level record and links come through the log of the last few cancels, which also
// holds the level writes and removes that the level index has not yet taken. Those go out oldest
// first while later cancels carry on, so a remove that keeps the level index busy does not hold
// up the outcomes. The store writes of a cancel go out one a cycle ahead of the engine's reads
// and must be gone before the next cancel leaves. These are the free, which also writes the prev
// link of the order behind a middle order, the next link of the order in front, and the
// extension's free, so a middle cancel leaves the store one cycle in four for the next word. An
// iceberg sits in its level by its main record alone, so only that record is unlinked.

`include "ame_assert.svh"

module ame_match_bulk_cancel
  import ame_pkg::*;
#(
    parameter bit          FeatIceberg = DefFeatIceberg,
    parameter int unsigned Logs        = 6,
    parameter int unsigned Pending     = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    start_i,
    input reason_e reason_i,

    // Head order, taken when it is ready and not skipped
    input  logic       take_i,
    output logic       busy_o,
    output logic       pop_o,
    input  handle_t    handle_i,
    input  session_t   session_i,
    input  level_id_t  level_i,
    input  qty_t       display_i,
    input  qty_t       hidden_i,
    input  logic       ext_i,
    input  handle_t    ext_handle_i,
    input  logic       rec_valid_i,
    input  level_rec_t rec_i,
    input  handle_t    prev_i,
    input  handle_t    after_i,
    output logic       rec_known_o,
    output logic       rec_logged_o,
    output logic       link_logged_o,

    output logic   tc_read_valid_o,
    output instr_t tc_read_instr_o,
    input  price_t tc_base_i,

    input  logic     out_free_i,
    input  logic     map_ready_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,
    output logic     map_push_o,
    output map_req_t map_req_o,

    // Writes left behind, taken whenever the channel is ready
    input  logic       store_ready_i,
    output logic       write_due_o,
    output logic       store_write_o,
    output store_req_t store_write_req_o,
    input  logic       lx_ready_i,
    input  logic       lx_read_i,
    output logic       lx_write_due_o,
    output logic       lx_write_o,
    output lx_req_t    lx_write_req_o,
    output logic       drained_o
);

  localparam int unsigned PendW = $clog2(Pending + 1);
  localparam int unsigned LogIndexW = $clog2(Logs);
  localparam logic [PendW-1:0] PendMax = PendW'(Pending);

  typedef enum logic [1:0] {
    CN_IDLE,
    CN_CALC,
    CN_EMIT
  } cancel_state_e;

  // Price of a slot in a window, without a carry chain behind the subtract
  function automatic price_t level_price(price_t base, slot_t slot);
    logic [31-SlotW:0] upper;
    upper = base[31:SlotW];
    if (slot < base[SlotW-1:0]) begin
      upper = upper + 1'b1;
    end
    return price_t'({upper, slot});
  endfunction

  cancel_state_e state_q;

  // Order being cancelled
  handle_t handle_q;
  session_t session_q;
  level_id_t level_q;
  qty_t display_q;
  logic ext_q;
  handle_t ext_handle_q;
  level_rec_t rec_q;
  handle_t prev_q;
  handle_t after_q;
  logic gone_q;
  logic middle_q;
  price_t price_q;
  qty_t open_q;
  logic [1:0] pace_q;

  // Store writes left over from the last cancel. The free unit holds the frees, and the next
  // link of the order in front goes out between them.
  logic op_next_q;
  handle_t op_before_q;
  handle_t op_after_q;
  logic free_busy;
  logic free_last;
  logic free_push;
  store_req_t free_req;
  logic free_main_due;
  logic next_push;

  // Level writes not yet taken, the youngest log entries
  logic [PendW-1:0] pend_q;
  level_id_t pend_level;
  level_rec_t pend_rec;
  logic pend_gone;

  logic emit_ready;
  logic op_clear;
  logic lx_clear;
  logic commit;
  level_rec_t head_rec;
  handle_t head_prev;
  handle_t head_after;

  ame_match_bulk_log #(
      .Depth(Logs)
  ) u_log (
      .clk_i,
      .rst_ni,
      .clear_i      (start_i),
      .push_i       (pop_o),
      .push_level_i (level_q),
      .push_rec_i   (rec_q),
      .push_gone_i  (gone_q),
      .push_relink_i(middle_q),
      .push_prev_i  (prev_q),
      .push_after_i (after_q),
      .handle_i,
      .level_i,
      .rec_valid_i,
      .rec_i,
      .prev_i,
      .after_i,
      .rec_valid_o  (rec_known_o),
      .rec_o        (head_rec),
      .prev_o       (head_prev),
      .after_o      (head_after),
      .pend_index_i (LogIndexW'(pend_q - 1'b1)),
      .pend_level_o (pend_level),
      .pend_rec_o   (pend_rec),
      .pend_gone_o  (pend_gone)
  );

  assign rec_logged_o  = rec_valid_i && head_rec != rec_i;
  assign link_logged_o = head_after != after_i;

  // Pace and drain
  // The free unit shows the main record's free while that step is due, and the next link waits
  // for it. Both selects come from registers, so the ready only gates the pushes.
  assign free_main_due = free_busy && free_req.op == STORE_FREE;
  assign next_push = store_ready_i && op_next_q && !free_main_due;
  assign write_due_o = free_busy || op_next_q;
  assign op_clear = (!free_busy || free_last) && (!op_next_q || next_push);
  assign lx_clear = pend_q != PendMax || lx_ready_i;
  assign emit_ready = pace_q == '0 && out_free_i && map_ready_i && op_clear && lx_clear;
  assign busy_o = state_q != CN_IDLE;
  assign pop_o = state_q == CN_EMIT && emit_ready;
  assign drained_o = op_clear && (pend_q == '0 || (pend_q == PendW'(1) && lx_ready_i));

  assign tc_read_valid_o = take_i;
  assign tc_read_instr_o = head_rec.key.instrument;

  // Outcome
  always_comb begin
    emit_o                 = pop_o;
    emit_oc_o              = '0;
    emit_oc_o.kind         = OC_CANCELLED;
    emit_oc_o.reason       = reason_i;
    emit_oc_o.session      = session_q;
    emit_oc_o.instrument   = msg_instr_t'(rec_q.key.instrument);
    emit_oc_o.side         = rec_q.key.side;
    emit_oc_o.handle_valid = 1'b1;
    emit_oc_o.handle       = handle_q;
    emit_oc_o.price        = price_q;
    emit_oc_o.quantity     = open_q;
    emit_oc_o.md_valid     = 1'b1;
    emit_oc_o.md_side      = rec_q.key.side;
    emit_oc_o.md_price     = price_q;
    emit_oc_o.md_qty       = gone_q ? '0 : rec_q.display_qty;
  end

  assign map_push_o = pop_o;
  assign map_req_o  = '{op: MAP_DELETE_HANDLE, key: '0, handle: handle_q};

  // Store writes in a fixed order: the free with the relink, the next link, the extension's free
  ame_match_free #(
      .FeatIceberg(FeatIceberg),
      .Hold       (1'b1)
  ) u_free (
      .clk_i,
      .rst_ni,
      .start_i        (pop_o),
      .go_i           (store_ready_i),
      .keep_i         (1'b0),
      .map_i          (1'b0),
      .handle_i       (handle_q),
      .session_i      (session_q),
      .iceberg_i      (ext_q),
      .extension_i    (ext_handle_q),
      .relink_i       (middle_q),
      .relink_handle_i(after_q),
      .relink_prev_i  (prev_q),
      .hold_ext_i     (op_next_q),
      .busy_o         (free_busy),
      .last_o         (free_last),
      .store_push_o   (free_push),
      .store_req_o    (free_req),
      // The map delete goes out with the outcome
      // verilator lint_off PINCONNECTEMPTY
      .map_push_o     (),
      .map_req_o      ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    store_write_o     = free_push || next_push;
    store_write_req_o = free_req;
    if (op_next_q && !free_main_due) begin
      store_write_req_o         = '0;
      store_write_req_o.op      = STORE_WRITE;
      store_write_req_o.handle  = op_before_q;
      store_write_req_o.we_next = 1'b1;
      store_write_req_o.next    = op_after_q;
    end
  end

  // Oldest level write or remove
  always_comb begin
    lx_write_due_o       = pend_q != '0 && (!lx_read_i || pend_q == PendMax);
    commit               = lx_ready_i && lx_write_due_o;
    lx_write_o           = commit;
    lx_write_req_o       = '0;
    lx_write_req_o.level = pend_level;
    if (pend_gone) begin
      lx_write_req_o.op  = LX_REMOVE;
      lx_write_req_o.key = pend_rec.key;
    end else begin
      lx_write_req_o.op  = LX_WRITE;
      lx_write_req_o.rec = pend_rec;
    end
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CN_IDLE;
      pace_q    <= '0;
      op_next_q <= 1'b0;
      pend_q    <= '0;
    end else begin
      unique case (state_q)
        CN_IDLE: if (take_i) state_q <= CN_CALC;
        CN_CALC: state_q <= CN_EMIT;
        CN_EMIT: if (emit_ready) state_q <= CN_IDLE;
        default: state_q <= CN_IDLE;
      endcase

      if (start_i) begin
        pace_q <= '0;
      end else if (pop_o) begin
        pace_q <= 2'd3;
      end else if (pace_q != '0) begin
        pace_q <= pace_q - 1'b1;
      end

      pend_q <= pend_q + PendW'(pop_o) - PendW'(commit);

      if (next_push) begin
        op_next_q <= 1'b0;
      end
      if (pop_o) begin
        op_next_q <= middle_q;
      end
    end
  end

  // The head's record and links as the earlier cancels left them
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      handle_q     <= handle_i;
      session_q    <= session_i;
      level_q      <= level_i;
      display_q    <= display_i;
      ext_q        <= ext_i;
      ext_handle_q <= ext_handle_i;
      rec_q        <= head_rec;
      prev_q       <= head_prev;
      after_q      <= head_after;
      open_q       <= display_i + hidden_i;
    end

    if (state_q == CN_CALC) begin
      gone_q <= handle_q == rec_q.head && handle_q == rec_q.tail;
      middle_q <= handle_q != rec_q.head && handle_q != rec_q.tail;
      price_q <= level_price(tc_base_i, rec_q.key.slot);
      rec_q.display_qty <= rec_q.display_qty - display_q;
      rec_q.total_qty <= rec_q.total_qty - open_q;
      if (handle_q == rec_q.head) begin
        rec_q.head <= after_q;
      end
      if (handle_q == rec_q.tail) begin
        rec_q.tail <= prev_q;
      end
    end

    if (pop_o) begin
      op_before_q <= prev_q;
      op_after_q  <= after_q;
    end
  end

  `AME_ASSERT(TakeWhenIdle_A, take_i |-> state_q == CN_IDLE, clk_i, rst_ni)
  `AME_ASSERT(PacedCancels_A, emit_o |-> pace_q == '0, clk_i, rst_ni)
  `AME_ASSERT(PendingBound_A, (pend_q == PendMax && pop_o) |-> commit, clk_i, rst_ni)
  `AME_ASSERT(StartDrained_A, start_i |-> (pend_q == '0 && state_q == CN_IDLE), clk_i, rst_ni)
  `AME_ASSERT(LevelKeepsQuantity_A, (commit && !pend_gone) |-> pend_rec.total_qty != '0, clk_i,
              rst_ni)

  `AME_COVER(PendingFull_C, pend_q == PendMax, clk_i, rst_ni)

endmodule
