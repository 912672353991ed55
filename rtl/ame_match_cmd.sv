// Instrument commands and timer ticks of the match engine.
//
// The trading controller evaluates a command against the instrument record and tells us the
// result. A recenter asks the level index whether the window may move before anything is
// committed. We then write either the reject or the state report and commit the command in the
// same cycle, so the record and the report can never disagree. A tick counts the interruptions
// in the trading controller, ends those it completes in ascending instrument order and then
// starts the depth snapshot of the next instrument in turn. Every move into continuous trading
// first has the auction search for an uncross price and, on a crossed book, runs the uncross
// execution at that price before the auction message and the state report.

`include "ame_assert.svh"

module ame_match_cmd
  import ame_pkg::*;
#(
    parameter bit FeatAuction  = DefFeatAuction,
    parameter bit FeatSnapshot = DefFeatSnapshot
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    // Only the code, instrument and argument are read
    // verilator lint_off UNUSEDSIGNAL
    input  event_msg_t event_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       tick_i,
    input  outcome_t   input_oc_i,
    output logic       busy_o,
    output logic       done_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,

    input  logic    lx_ready_i,
    input  logic    lx_idle_i,
    input  logic    lx_got_i,
    input  logic    lx_ok_i,
    output logic    lx_push_o,
    output logic    lx_capture_o,
    output lx_req_t lx_req_o,

    output logic                tc_cmd_valid_o,
    output event_code_e         tc_cmd_code_o,
    output logic         [ 7:0] tc_cmd_instr_o,
    output logic         [63:0] tc_cmd_arg_o,
    input  logic                tc_cmd_done_i,
    input  reason_e             tc_cmd_reason_i,
    input  logic                tc_cmd_recenter_i,
    input  logic                tc_cmd_to_continuous_i,
    input  instr_state_e        tc_cmd_state_i,
    input  price_t              tc_cmd_ref_price_i,
    input  price_t              tc_cmd_base_i,
    input  price_t              tc_cmd_old_base_i,
    output logic                tc_cmd_commit_o,
    output logic                tc_last_valid_o,
    output instr_t              tc_last_instr_o,
    output price_t              tc_last_price_o,

    // Ticks, interruptions and snapshots
    output logic                      tc_read_valid_o,
    output instr_t                    tc_read_instr_o,
    input  instr_rec_t                tc_read_rec_i,
    output logic                      tc_tick_o,
    input  logic       [NumInstr-1:0] vi_end_i,
    output logic                      vi_end_commit_o,
    output instr_t                    vi_instr_o,
    output logic       [         7:0] snap_depth_o,
    output logic                      snap_start_o,
    output instr_t                    snap_instr_o,
    output instr_rec_t                snap_rec_o,
    input  logic                      snap_done_i,

    // Uncross
    output logic              auction_start_o,
    output instr_t            auction_instr_o,
    output price_t            auction_base_o,
    output price_t            auction_ref_price_o,
    input  logic              auction_done_i,
    input  logic              auction_crossed_i,
    input  price_t            auction_price_i,
    input  logic       [45:0] auction_volume_i,
    output logic              uncross_o,
    output logic              uncross_start_o,
    output sweep_req_t        uncross_req_o,
    input  logic              uncross_done_i,
    input  logic       [45:0] uncross_volume_i,

    // Instrument kill: the walks give the levels, the unlink engine cancels
    output logic        [NumWalks-1:0] walk_start_o,
    output walk_req_t                  walk_req_o        [NumWalks],
    input  logic        [NumWalks-1:0] walk_valid_i,
    output logic        [NumWalks-1:0] walk_ready_o,
    input  walk_level_t                walk_i            [NumWalks],
    output logic        [NumWalks-1:0] walk_stop_o,
    output logic                       kill_busy_o,
    output logic                       kill_o,
    output logic                       kill_level_valid_o,
    input  logic                       kill_level_ready_i,
    output walk_level_t                kill_level_o,
    output logic                       kill_end_o,
    input  logic                       unlink_done_i
);

  typedef enum logic [4:0] {
    CM_IDLE,
    CM_WAIT,
    CM_RECENTER,
    CM_RECENTER_WAIT,
    CM_COMMIT,
    CM_REJECT,
    CM_TICK_SETTLE,
    CM_TICK_INPUT,
    CM_SCAN,
    CM_END_READ,
    CM_END,
    CM_SNAP_READ,
    CM_SNAP_START,
    CM_SNAP_WAIT,
    CM_KILL_START,
    CM_KILL_POP,
    CM_KILL_WAIT,
    CM_UNX_START,
    CM_UNX_SEARCH,
    CM_UNX_SWEEP,
    CM_UNX_WAIT,
    CM_UNX_EMIT,
    CM_LAST_PRICE
  } cmd_state_e;

  cmd_state_e state_q, state_d;
  reason_e reason_q, reason_d;

  // Tick processing
  logic [NumInstr-1:0] pending_q, pending_d;
  instr_t instr_q, instr_d;
  price_t ref_price_q, ref_price_d;
  instr_t lowest;
  logic kill_side_q, kill_side_d;
  walk_level_t kill_entry;
  logic snap_on;

  // Next snapshot, registered only in a snapshot build
  // verilator lint_off UNUSEDSIGNAL
  instr_t snap_next_q, snap_next_d;
  instr_rec_t snap_rec_q, snap_rec_d;
  // verilator lint_on UNUSEDSIGNAL

  // Uncross of the instrument moving into continuous trading, registered only in an auction build
  // verilator lint_off UNUSEDSIGNAL
  logic from_tick_q, from_tick_d;
  instr_t unx_instr_q, unx_instr_d;
  price_t unx_base_q, unx_base_d;
  price_t unx_ref_q, unx_ref_d;
  logic uncrossed_q, uncrossed_d;
  price_t unx_price_q, unx_price_d;
  logic [45:0] unx_volume_q, unx_volume_d;
  // verilator lint_on UNUSEDSIGNAL

  // Lowest instrument whose interruption ends
  always_comb begin
    lowest = '0;
    for (int i = NumInstr - 1; i >= 0; i--) begin
      if (pending_q[i]) begin
        lowest = instr_t'(i);
      end
    end
  end

  // A tick carries the snapshot depth in its argument, so a replay gives the same snapshots
  assign snap_depth_o = event_i.arg[7:0];
  assign snap_on = FeatSnapshot && snap_depth_o != '0;
  assign tc_tick_o = tick_i;
  assign vi_instr_o = instr_q;
  assign snap_instr_o = snap_next_q;
  assign snap_rec_o = snap_rec_q;
  assign kill_busy_o = state_q inside {CM_KILL_POP, CM_KILL_WAIT};
  assign kill_entry = walk_i[kill_side_q];
  assign kill_level_o = kill_entry;
  assign kill_level_valid_o = state_q == CM_KILL_POP && walk_valid_i[kill_side_q] &&
      !kill_entry.last;
  assign kill_end_o = state_q == CM_KILL_WAIT;

  assign auction_instr_o = unx_instr_q;
  assign auction_base_o = unx_base_q;
  assign auction_ref_price_o = unx_ref_q;
  assign uncross_o = state_q inside {CM_UNX_SWEEP, CM_UNX_WAIT};
  assign tc_last_instr_o = unx_instr_q;
  assign tc_last_price_o = unx_price_q;

  // Both sides rest, so the uncross takes no band, STP or FOK and fills at the one price
  always_comb begin
    uncross_req_o          = '0;
    uncross_req_o.uncross  = 1'b1;
    uncross_req_o.side     = SIDE_BUY;
    uncross_req_o.limit    = unx_price_q;
    uncross_req_o.quantity = unx_volume_q[45:32] != '0 ? '1 : qty_t'(unx_volume_q);
  end

  // Bids on walk 0 and asks on walk 1, both best first
  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      walk_req_o[w]            = '0;
      walk_req_o[w].instrument = instr_t'(event_i.instrument);
      walk_req_o[w].side       = w == 0 ? SIDE_BUY : SIDE_SELL;
      walk_req_o[w].base       = tc_cmd_base_i;
    end
  end

  assign busy_o         = state_q != CM_IDLE;
  assign tc_cmd_valid_o = start_i;
  assign tc_cmd_code_o  = event_i.code;
  assign tc_cmd_instr_o = event_i.instrument;
  assign tc_cmd_arg_o   = event_i.arg;

  always_comb begin
    state_d              = state_q;
    reason_d             = reason_q;
    done_o               = 1'b0;
    emit_o               = 1'b0;
    emit_oc_o            = '0;
    emit_oc_o.instrument = event_i.instrument;
    emit_oc_o.last       = 1'b1;
    lx_push_o            = 1'b0;
    lx_capture_o         = 1'b0;
    lx_req_o             = '0;
    tc_cmd_commit_o      = 1'b0;
    pending_d            = pending_q;
    instr_d              = instr_q;
    snap_next_d          = snap_next_q;
    ref_price_d          = ref_price_q;
    snap_rec_d           = snap_rec_q;
    tc_read_valid_o      = 1'b0;
    tc_read_instr_o      = instr_q;
    vi_end_commit_o      = 1'b0;
    snap_start_o         = 1'b0;
    kill_side_d          = kill_side_q;
    kill_o               = 1'b0;
    from_tick_d          = from_tick_q;
    unx_instr_d          = unx_instr_q;
    unx_base_d           = unx_base_q;
    unx_ref_d            = unx_ref_q;
    uncrossed_d          = uncrossed_q;
    unx_price_d          = unx_price_q;
    unx_volume_d         = unx_volume_q;
    auction_start_o      = 1'b0;
    uncross_start_o      = 1'b0;
    tc_last_valid_o      = 1'b0;
    walk_start_o         = '0;
    walk_ready_o         = '0;
    walk_stop_o          = '0;

    unique case (state_q)
      // A command that does not uncross must not write the last uncross price again
      CM_IDLE: begin
        if (start_i) begin
          uncrossed_d = 1'b0;
          state_d     = CM_WAIT;
        end else if (tick_i) begin
          state_d = CM_TICK_SETTLE;
        end
      end

      // The interruptions that end on this tick are known from the cycle after it
      CM_TICK_SETTLE: begin
        pending_d = vi_end_i;
        state_d   = CM_TICK_INPUT;
      end

      CM_TICK_INPUT: begin
        emit_o         = out_free_i;
        emit_oc_o      = input_oc_i;
        emit_oc_o.last = pending_q == '0 && !snap_on;
        if (out_free_i) begin
          state_d = emit_oc_o.last ? CM_IDLE : CM_SCAN;
          done_o  = emit_oc_o.last;
        end
      end

      CM_SCAN: begin
        if (pending_q != '0) begin
          instr_d         = lowest;
          pending_d       = pending_q & ~(NumInstr'(1) << lowest);
          tc_read_valid_o = 1'b1;
          tc_read_instr_o = lowest;
          state_d         = CM_END_READ;
        end else begin
          tc_read_valid_o = 1'b1;
          tc_read_instr_o = snap_next_q;
          state_d         = CM_SNAP_READ;
        end
      end

      // Without the auction nothing rests in an interruption, so its book is never crossed
      CM_END_READ: begin
        ref_price_d = tc_read_rec_i.ref_price;
        from_tick_d = 1'b1;
        unx_instr_d = instr_q;
        unx_base_d  = tc_read_rec_i.base;
        unx_ref_d   = tc_read_rec_i.ref_price;
        uncrossed_d = 1'b0;
        state_d     = FeatAuction ? CM_UNX_START : CM_END;
      end

      CM_END: begin
        emit_o               = out_free_i;
        emit_oc_o.kind       = OC_STATE;
        emit_oc_o.instrument = msg_instr_t'(instr_q);
        emit_oc_o.quantity   = qty_t'(INSTR_CONTINUOUS);
        emit_oc_o.price      = ref_price_q;
        emit_oc_o.last       = pending_q == '0 && !snap_on;
        vi_end_commit_o      = out_free_i;
        tc_last_valid_o      = out_free_i && uncrossed_q;
        if (out_free_i) begin
          done_o  = emit_oc_o.last;
          state_d = emit_oc_o.last ? CM_IDLE : CM_SCAN;
        end
      end

      CM_SNAP_READ: begin
        snap_rec_d = tc_read_rec_i;
        state_d    = CM_SNAP_START;
      end

      // The counter moves on with every snapshot, whatever the instrument's state. Level writes
      // of the item before must have landed, because the stream would fold them into the
      // entries it already holds for us.
      CM_SNAP_START: begin
        if (lx_idle_i) begin
          snap_start_o = 1'b1;
          snap_next_d  = snap_next_q + 1'b1;
          state_d      = CM_SNAP_WAIT;
        end
      end

      CM_SNAP_WAIT: begin
        if (snap_done_i) begin
          done_o  = 1'b1;
          state_d = CM_IDLE;
        end
      end

      CM_WAIT: begin
        if (tc_cmd_done_i) begin
          if (tc_cmd_reason_i != RSN_NONE) begin
            reason_d = tc_cmd_reason_i;
            state_d  = CM_REJECT;
          end else if (tc_cmd_recenter_i) begin
            state_d = CM_RECENTER;
          end else if (tc_cmd_to_continuous_i) begin
            from_tick_d = 1'b0;
            unx_instr_d = instr_t'(event_i.instrument);
            unx_base_d  = tc_cmd_base_i;
            unx_ref_d   = tc_cmd_ref_price_i;
            uncrossed_d = 1'b0;
            state_d     = CM_UNX_START;
          end else if (event_i.code == CMD_KILL_INSTR) begin
            state_d = CM_KILL_START;
          end else begin
            state_d = CM_COMMIT;
          end
        end
      end

      // The walks start only once the level writes of the request before have landed, because a
      // write still held in the level channel is not yet seen by the stream's hold
      CM_KILL_START: begin
        if (lx_idle_i) begin
          walk_start_o = '1;
          kill_o       = 1'b1;
          kill_side_d  = 1'b0;
          state_d      = CM_KILL_POP;
        end
      end

      // Bids then asks, each level handed to the bulk engine, which cancels it from head to tail
      CM_KILL_POP: begin
        walk_ready_o[kill_side_q] = kill_entry.last || kill_level_ready_i;
        if (walk_valid_i[kill_side_q] && kill_entry.last) begin
          if (kill_side_q == 1'b0) begin
            kill_side_d = 1'b1;
          end else begin
            state_d = CM_KILL_WAIT;
          end
        end
      end

      CM_KILL_WAIT: begin
        if (unlink_done_i) begin
          state_d = CM_COMMIT;
        end
      end

      CM_RECENTER: begin
        if (lx_ready_i) begin
          lx_push_o               = 1'b1;
          lx_capture_o            = 1'b1;
          lx_req_o.op             = LX_RECENTER;
          lx_req_o.key.instrument = instr_t'(event_i.instrument);
          lx_req_o.old_base       = tc_cmd_old_base_i;
          lx_req_o.new_base       = tc_cmd_base_i;
          state_d                 = CM_RECENTER_WAIT;
        end
      end

      CM_RECENTER_WAIT: begin
        if (lx_got_i) begin
          if (lx_ok_i) begin
            state_d = CM_COMMIT;
          end else begin
            reason_d = RSN_RECENTER_REFUSED;
            state_d  = CM_REJECT;
          end
        end
      end

      CM_COMMIT: begin
        emit_o             = out_free_i;
        emit_oc_o.kind     = OC_STATE;
        emit_oc_o.quantity = qty_t'(tc_cmd_state_i);
        emit_oc_o.price    = tc_cmd_ref_price_i;
        tc_cmd_commit_o    = out_free_i;
        done_o             = out_free_i && !uncrossed_q;
        if (out_free_i) begin
          state_d = uncrossed_q ? CM_LAST_PRICE : CM_IDLE;
        end
      end

      // The commit writes back the record read with the command, so the uncross price goes in
      // as the last trade price one cycle later
      CM_LAST_PRICE: begin
        tc_last_valid_o = 1'b1;
        done_o          = 1'b1;
        state_d         = CM_IDLE;
      end

      // Uncross price search
      CM_UNX_START: begin
        if (lx_idle_i) begin
          auction_start_o = 1'b1;
          state_d         = CM_UNX_SEARCH;
        end
      end

      CM_UNX_SEARCH: begin
        if (auction_done_i) begin
          unx_price_d  = auction_price_i;
          unx_volume_d = auction_volume_i;
          uncrossed_d  = auction_crossed_i;
          if (auction_crossed_i) begin
            state_d = CM_UNX_SWEEP;
          end else begin
            state_d = from_tick_q ? CM_END : CM_COMMIT;
          end
        end
      end

      // The auction stops its walks in the cycle of its done, so the execution starts a cycle
      // later
      CM_UNX_SWEEP: begin
        uncross_start_o = 1'b1;
        state_d         = CM_UNX_WAIT;
      end

      // The auction message gives the volume that was executed
      CM_UNX_WAIT: begin
        if (uncross_done_i) begin
          unx_volume_d = uncross_volume_i;
          state_d      = CM_UNX_EMIT;
        end
      end

      CM_UNX_EMIT: begin
        emit_o               = out_free_i;
        emit_oc_o.kind       = OC_AUCTION;
        emit_oc_o.instrument = msg_instr_t'(unx_instr_q);
        emit_oc_o.price      = unx_price_q;
        emit_oc_o.quantity   = unx_volume_q[45:32] != '0 ? '1 : qty_t'(unx_volume_q);
        emit_oc_o.last       = 1'b0;
        if (out_free_i) begin
          state_d = from_tick_q ? CM_END : CM_COMMIT;
        end
      end

      CM_REJECT: begin
        emit_o           = out_free_i;
        emit_oc_o.kind   = OC_REJECTED;
        emit_oc_o.reason = reason_q;
        done_o           = out_free_i;
        state_d          = out_free_i ? CM_IDLE : CM_REJECT;
      end

      default: state_d = CM_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CM_IDLE;
      pending_q <= '0;
    end else begin
      state_q   <= state_d;
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    reason_q    <= reason_d;
    instr_q     <= instr_d;
    ref_price_q <= ref_price_d;
    kill_side_q <= kill_side_d;
  end

  // Uncross state
  if (FeatAuction) begin : g_auction
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        uncrossed_q <= 1'b0;
      end else begin
        uncrossed_q <= uncrossed_d;
      end
    end

    always_ff @(posedge clk_i) begin
      from_tick_q  <= from_tick_d;
      unx_instr_q  <= unx_instr_d;
      unx_base_q   <= unx_base_d;
      unx_ref_q    <= unx_ref_d;
      unx_price_q  <= unx_price_d;
      unx_volume_q <= unx_volume_d;
    end
  end else begin : g_no_auction
    assign uncrossed_q  = 1'b0;
    assign from_tick_q  = 1'b0;
    assign unx_instr_q  = '0;
    assign unx_base_q   = '0;
    assign unx_ref_q    = '0;
    assign unx_price_q  = '0;
    assign unx_volume_q = '0;

    `AME_ASSERT(NoUncross_A,
                !(state_q inside {CM_UNX_START, CM_UNX_SEARCH, CM_UNX_SWEEP, CM_UNX_WAIT,
                                  CM_UNX_EMIT, CM_LAST_PRICE}),
                clk_i, rst_ni)
  end

  // Snapshot state
  if (FeatSnapshot) begin : g_snapshot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snap_next_q <= '0;
      end else begin
        snap_next_q <= snap_next_d;
      end
    end

    always_ff @(posedge clk_i) begin
      snap_rec_q <= snap_rec_d;
    end
  end else begin : g_no_snapshot
    assign snap_next_q = '0;
    assign snap_rec_q  = '0;

    `AME_ASSERT(NoSnapshot_A, !(state_q inside {CM_SNAP_READ, CM_SNAP_START, CM_SNAP_WAIT}), clk_i,
                rst_ni)
  end

  `AME_ASSERT(StartWhenIdle_A, start_i |-> state_q == CM_IDLE, clk_i, rst_ni)
  `AME_ASSERT(CommitOnlyWithReport_A, tc_cmd_commit_o |-> emit_o && emit_oc_o.kind == OC_STATE,
              clk_i, rst_ni)

endmodule
