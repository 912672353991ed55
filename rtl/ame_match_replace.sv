// Cancel-replace engine: checks a replace against the live order and decides how it goes on.
//
// The order path starts us for a replace message. We have the unlink engine read the live order
// and hold, run the entry checks through the order path, and then either drop the unlink with a
// reject, let it shrink the order in place, or let it take the order out with its handles and
// hand the order back to the order path to run again as a limit day aggressor. When that
// aggressor does not rest, the order path asks us to give its handles back.

`include "ame_assert.svh"

module ame_match_replace
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    input  session_t   session_i,
    input  instr_t     instrument_i,
    input  side_e      side_i,
    input  clordid_t   clordid_i,
    input  clordid_t   orig_clordid_i,
    input  qty_t       quantity_i,
    input  level_key_t own_key_i,
    input  price_t     base_i,
    // Only an iceberg build reads the ratio shift
    // verilator lint_off UNUSEDSIGNAL
    input  logic [4:0] iceberg_shift_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       busy_o,

    output logic    check_o,
    input  reason_e check_reason_i,
    input  reason_e check_late_reason_i,
    input  logic    check_match_i,

    output logic      reject_o,
    output reason_e   reason_o,
    output logic      finish_o,
    output logic      run_o,
    output logic      match_o,
    output handle_t   handle_o,
    output logic      own_found_o,
    output level_id_t own_level_o,
    output logic      iceberg_o,
    output qty_t      display_o,
    output handle_t   extension_o,
    input  logic      release_i,
    output logic      released_o,

    input  logic        map_ready_i,
    input  logic        map_got_i,
    input  map_status_e map_status_i,
    output logic        map_push_o,
    output logic        map_capture_o,
    output map_req_t    map_req_o,

    input  logic       store_idle_i,
    input  logic       store_ready_i,
    output logic       store_push_o,
    output store_req_t store_req_o,

    input  logic            lx_ready_i,
    input  logic            lx_flushed_i,
    input  logic            lx_got_i,
    input  logic            lx_ok_i,
    input  level_id_t       lx_level_i,
    output logic            lx_push_o,
    output logic      [1:0] lx_capture_o,
    output lx_req_t         lx_req_o,

    output logic       unlink_replace_o,
    output logic       unlink_go_o,
    output logic       unlink_keep_o,
    output logic       unlink_drop_o,
    output logic       unlink_full_o,
    output logic       unlink_more_o,
    output price_t     unlink_price_o,
    input  logic       unlink_busy_i,
    input  logic       unlink_hold_i,
    input  logic       unlink_missing_i,
    input  handle_t    unlink_order_i,
    input  qty_t       unlink_open_i,
    input  logic       unlink_iceberg_i,
    input  qty_t       unlink_display_i,
    input  handle_t    unlink_extension_i,
    input  level_key_t unlink_key_i
);

  typedef enum logic [4:0] {
    R_IDLE,
    R_CHECK1,
    R_CHECK2,
    R_WAIT,
    R_DUP,
    R_CALL,
    R_GO,
    R_MAP,
    R_MAP_INSERT,
    R_MAP_WAIT,
    R_KEEP,
    R_FULL,
    R_FULL_WAIT,
    R_UNLINK,
    R_FIND,
    R_FOUND,
    R_RUN,
    R_FREE
  } replace_state_e;

  // Capture slot of the own level
  localparam int unsigned OwnSlot = 0;

  replace_state_e state_q, state_d;
  reason_e reason_q, reason_d;
  reason_e late_reason_q, late_reason_d;
  logic match_q, match_d;
  price_t base_q;
  handle_t handle_q, handle_d;
  logic refused_q, refused_d;
  logic keep;
  logic own_found_q, own_found_d;
  level_id_t own_level_q, own_level_d;
  logic iceberg_q, iceberg_d;
  // Without icebergs the display and extension are never registered
  // verilator lint_off UNUSEDSIGNAL
  qty_t display_q, display_d;
  handle_t extension_q, extension_d;
  // verilator lint_on UNUSEDSIGNAL

  logic peak_fail_q;

  // Handles given back
  logic free_start;
  logic free_last;
  logic free_push;
  store_req_t free_req;

  map_key_t orig_key;
  map_key_t order_key;

  // Price of a slot in a window, without a carry chain behind the subtract
  function automatic price_t level_price(price_t base, slot_t slot);
    logic [31-SlotW:0] upper;
    upper = base[31:SlotW];
    if (slot < base[SlotW-1:0]) begin
      upper = upper + 1'b1;
    end
    return price_t'({upper, slot});
  endfunction

  assign orig_key = '{session: session_i, clordid: orig_clordid_i};
  assign order_key = '{session: session_i, clordid: clordid_i};
  assign busy_o = state_q != R_IDLE;

  assign reason_o = reason_d;
  assign match_o = match_q;
  assign handle_o = handle_q;
  assign own_found_o = own_found_q;
  assign own_level_o = own_level_q;
  assign iceberg_o = iceberg_q;
  assign display_o = display_q;
  assign extension_o = extension_q;

  // Iceberg handles and peak
  //
  // The peak of a replaced iceberg is checked against its own display quantity. The unlink engine
  // holds that quantity from the read of the extension until its hold, so the compare is
  // registered a cycle ahead of the check.
  if (FeatIceberg) begin : g_iceberg
    logic [ 4:0] shift_q;
    logic [ 4:0] peak_shift;
    logic [62:0] peak;

    assign peak_shift = shift_q > 5'd8 ? 5'd8 : shift_q;
    assign peak = {31'b0, unlink_display_i} << peak_shift;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        iceberg_q <= 1'b0;
      end else begin
        iceberg_q <= iceberg_d;
      end
    end

    always_ff @(posedge clk_i) begin
      display_q   <= display_d;
      extension_q <= extension_d;
      peak_fail_q <= unlink_iceberg_i && peak[62:32] == '0 && quantity_i > peak[31:0];
      if (start_i) begin
        shift_q <= iceberg_shift_i;
      end
    end
  end else begin : g_no_iceberg
    assign iceberg_q   = 1'b0;
    assign display_q   = '0;
    assign extension_q = '0;
    assign peak_fail_q = 1'b0;

    `AME_ASSERT(NoIceberg_A, !iceberg_d, clk_i, rst_ni)
  end

  // Price of the replaced order, for the update of the level it leaves
  assign unlink_price_o = level_price(base_q, unlink_key_i.slot);

  always_comb begin
    state_d          = state_q;
    reason_d         = reason_q;
    late_reason_d    = late_reason_q;
    match_d          = match_q;
    handle_d         = handle_q;
    refused_d        = refused_q;
    keep             = 1'b0;
    own_found_d      = own_found_q;
    own_level_d      = own_level_q;
    iceberg_d        = iceberg_q;
    display_d        = display_q;
    extension_d      = extension_q;

    check_o          = 1'b0;
    reject_o         = 1'b0;
    finish_o         = 1'b0;
    run_o            = 1'b0;
    released_o       = 1'b0;

    map_push_o       = 1'b0;
    map_capture_o    = 1'b0;
    map_req_o        = '{op: MAP_LOOKUP, key: order_key, handle: '0};
    lx_push_o        = 1'b0;
    lx_capture_o     = '0;
    lx_req_o         = '0;
    store_push_o     = 1'b0;
    store_req_o      = '0;

    unlink_replace_o = 1'b0;
    unlink_go_o      = 1'b0;
    unlink_keep_o    = 1'b0;
    unlink_drop_o    = 1'b0;
    unlink_full_o    = 1'b0;
    unlink_more_o    = 1'b0;

    unique case (state_q)
      // The request control has checked that the map channel can take the lookup
      R_IDLE: begin
        if (start_i) begin
          map_push_o       = 1'b1;
          map_capture_o    = 1'b1;
          map_req_o        = '{op: MAP_LOOKUP, key: orig_key, handle: '0};
          unlink_replace_o = 1'b1;
          state_d          = R_CHECK1;
        end else if (release_i) begin
          state_d = R_FREE;
        end
      end

      // Entry checks, while the unlink engine reads the order and its level
      R_CHECK1: begin
        check_o = 1'b1;
        state_d = R_CHECK2;
      end

      R_CHECK2: begin
        reason_d      = check_reason_i;
        late_reason_d = check_late_reason_i;
        match_d       = check_match_i;
        state_d       = R_WAIT;
      end

      R_WAIT: begin
        if (unlink_hold_i) begin
          iceberg_d   = unlink_iceberg_i;
          display_d   = unlink_display_i;
          extension_d = unlink_extension_i;
          if (unlink_missing_i) begin
            unlink_drop_o = 1'b1;
            reason_d      = reason_q == RSN_INSTR_STATE ? RSN_INSTR_STATE : RSN_UNKNOWN_ORDER;
            reject_o      = 1'b1;
          end else if (reason_q == RSN_INSTR_STATE) begin
            unlink_drop_o = 1'b1;
            reject_o      = 1'b1;
          end else if (unlink_key_i.instrument != instrument_i || unlink_key_i.side != side_i) begin
            unlink_drop_o = 1'b1;
            reason_d      = RSN_BAD_FIELD;
            reject_o      = 1'b1;
          end else if (reason_q != RSN_NONE) begin
            unlink_drop_o = 1'b1;
            reject_o      = 1'b1;
          end else if (peak_fail_q) begin
            unlink_drop_o = 1'b1;
            reason_d      = RSN_ICEBERG_PEAK;
            reject_o      = 1'b1;
          end else if (clordid_i == orig_clordid_i) begin
            state_d = R_CALL;
          end else if (map_ready_i) begin
            map_push_o    = 1'b1;
            map_capture_o = 1'b1;
            map_req_o     = '{op: MAP_LOOKUP, key: order_key, handle: '0};
            state_d       = R_DUP;
          end
        end
      end

      R_DUP: begin
        if (map_got_i) begin
          if (map_status_i == MAP_OK) begin
            unlink_drop_o = 1'b1;
            reason_d      = RSN_DUPLICATE_ID;
            reject_o      = 1'b1;
          end else begin
            state_d = R_CALL;
          end
        end
      end

      // Without the auction a replace may not cross the book in a call phase
      R_CALL: begin
        if (late_reason_q == RSN_CALL_PHASE) begin
          unlink_drop_o = 1'b1;
          reason_d      = RSN_CALL_PHASE;
          reject_o      = 1'b1;
        end else begin
          state_d = R_GO;
        end
      end

      // Same price and less quantity keeps the place, anything else runs again. A new ID is
      // placed in the map first, so that the replaced report knows whether a cancel follows.
      R_GO: begin
        keep          = unlink_key_i.slot == own_key_i.slot && quantity_i < unlink_open_i;
        unlink_go_o   = !keep || clordid_i == orig_clordid_i;
        unlink_keep_o = keep;
        handle_d      = unlink_order_i;
        refused_d     = 1'b0;
        if (!keep) begin
          state_d = R_UNLINK;
        end else begin
          state_d = unlink_go_o ? R_KEEP : R_MAP;
        end
      end

      R_MAP: begin
        if (map_ready_i) begin
          map_push_o = 1'b1;
          map_req_o  = '{op: MAP_DELETE_KEY, key: orig_key, handle: '0};
          state_d    = R_MAP_INSERT;
        end
      end

      R_MAP_INSERT: begin
        if (map_ready_i) begin
          map_push_o    = 1'b1;
          map_capture_o = 1'b1;
          map_req_o     = '{op: MAP_INSERT, key: order_key, handle: handle_q};
          state_d       = R_MAP_WAIT;
        end
      end

      R_MAP_WAIT: begin
        if (map_got_i) begin
          unlink_go_o   = 1'b1;
          unlink_keep_o = 1'b1;
          unlink_more_o = map_status_i != MAP_OK;
          refused_d     = unlink_more_o;
          state_d       = R_KEEP;
        end
      end

      // A new ID that finds no room in the map cancels the order after its replaced report
      R_KEEP: begin
        if (!unlink_busy_i) begin
          if (refused_q) begin
            state_d = R_FULL;
          end else begin
            finish_o = 1'b1;
          end
        end
      end

      R_FULL: begin
        unlink_full_o = 1'b1;
        state_d       = R_FULL_WAIT;
      end

      R_FULL_WAIT: begin
        if (!unlink_busy_i) begin
          finish_o = 1'b1;
        end
      end

      // The rest engine puts the new ID in the map if the order rests
      R_UNLINK: begin
        if (!unlink_busy_i && map_ready_i) begin
          map_push_o = 1'b1;
          map_req_o  = '{op: MAP_DELETE_KEY, key: orig_key, handle: '0};
          state_d    = R_FIND;
        end
      end

      // The order may have been the last one of its level, so its own level is looked up now
      R_FIND: begin
        if (lx_ready_i) begin
          lx_push_o    = 1'b1;
          lx_capture_o = 2'(1 << OwnSlot);
          lx_req_o.op  = LX_FIND;
          lx_req_o.key = own_key_i;
          state_d      = R_FOUND;
        end
      end

      R_FOUND: begin
        if (lx_got_i) begin
          own_found_d = lx_ok_i;
          own_level_d = lx_level_i;
          state_d     = R_RUN;
        end
      end

      // The aggressor may sweep at once, so the level writes of its unlink must have been taken
      R_RUN: begin
        if (store_idle_i && map_ready_i && lx_ready_i && lx_flushed_i) begin
          run_o = 1'b1;
        end
      end

      // An order that ran again and did not rest gives its handles back, main first
      R_FREE: begin
        store_push_o = free_push;
        store_req_o  = free_req;
        released_o   = free_last;
        if (free_last) begin
          state_d = R_IDLE;
        end
      end

      default: state_d = R_IDLE;
    endcase

    if (reject_o || finish_o || run_o) begin
      state_d = R_IDLE;
    end
  end

  // The order path never starts us and asks for the release in one cycle (ReleaseWhenIdle), so
  // the free starts without looking at start_i. That keeps start_i off released_o, which would
  // otherwise close a path from the order path's start through us back to its done.
  assign free_start = state_q == R_IDLE && release_i;

  // The map entry went with the replace's own delete
  /* verilator lint_off PINCONNECTEMPTY */
  ame_match_free #(
      .FeatIceberg(FeatIceberg)
  ) u_free (
      .clk_i,
      .rst_ni,
      .start_i     (free_start),
      .go_i        (state_q == R_FREE && store_ready_i),
      .keep_i      (1'b0),
      .map_i       (1'b0),
      .handle_i    (handle_q),
      .session_i   (session_i),
      .iceberg_i   (iceberg_q),
      .extension_i (extension_q),
      .busy_o      (),
      .last_o      (free_last),
      .store_push_o(free_push),
      .store_req_o (free_req),
      .map_push_o  (),
      .map_req_o   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= R_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    reason_q      <= reason_d;
    late_reason_q <= late_reason_d;
    match_q       <= match_d;
    handle_q      <= handle_d;
    refused_q     <= refused_d;
    own_found_q   <= own_found_d;
    own_level_q   <= own_level_d;
    if (start_i) begin
      base_q <= base_i;
    end
  end

  `AME_ASSERT(StartWhenIdle, start_i |-> state_q == R_IDLE, clk_i, rst_ni)
  `AME_ASSERT(ReleaseWhenIdle, release_i && state_q == R_IDLE |-> !start_i, clk_i, rst_ni)
  `AME_ASSERT(OneVerdict, $onehot0({reject_o, finish_o, run_o, released_o}), clk_i, rst_ni)
  `AME_ASSERT(UnlinkHeldForVerdict, (unlink_go_o || unlink_drop_o) |-> unlink_hold_i, clk_i,
              rst_ni)

endmodule
