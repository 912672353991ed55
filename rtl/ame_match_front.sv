// Front stage of the order path: the lookups and entry checks of a new order.
//
// We read the instrument record and the top-of-book cache, send the map lookup and the own-level
// find, and run the entry checks, usually while the back end still sweeps or rests the order
// ahead. Until the order path takes the results we watch what that order writes: a removal of our
// own level and its last price are applied, any other level change of our key or opposite side
// sends the find or reads the cache again, and an interruption of our instrument runs the checks
// again. A lookup that may have raced a map write of the order ahead is sent again once that
// order is done.

`include "ame_assert.svh"

module ame_match_front
  import ame_pkg::*;
#(
    parameter bit FeatAuction = DefFeatAuction,
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    input  order_msg_t msg_i,
    input  session_t   session_i,
    input  logic       behind_i,
    input  map_key_t   ahead_key_i,
    input  logic       head_i,
    input  logic       take_i,
    output logic       busy_o,
    output logic       done_o,

    // Results
    output instr_rec_t rec_o,
    output reason_e    reason_o,
    output reason_e    late_reason_o,
    output logic       match_o,
    output logic       own_found_o,
    output level_id_t  own_level_o,
    output logic       dup_o,

    // Instrument record and top-of-book cache
    input  logic       tc_grant_i,
    output logic       tc_read_valid_o,
    output instr_t     tc_read_instr_o,
    input  instr_rec_t tc_read_rec_i,
    input  logic       tc_halt_i,
    output logic       tob_read_o,
    output instr_t     tob_instr_o,
    output side_e      tob_side_o,
    input  logic       tob_valid_i,
    input  slot_t      tob_slot_i,

    // Writes of the order ahead
    input logic       last_valid_i,
    input instr_t     last_instr_i,
    input price_t     last_price_i,
    input logic       vi_enter_i,
    input logic       lx_held_i,
    input lx_op_e     lx_held_op_i,
    input level_key_t lx_held_key_i,
    input logic       lx_skid_i,
    input lx_op_e     lx_skid_op_i,
    input level_key_t lx_skid_key_i,
    input logic       lx_taken_i,
    input logic       lx_answer_i,
    input logic       lx_seen_i,

    // Structure channels, on capture slots of our own
    input  logic        map_grant_i,
    input  logic        map_got_i,
    input  map_status_e map_status_i,
    output logic        map_push_o,
    output map_req_t    map_req_o,
    input  logic        lx_grant_i,
    input  logic        lx_got_i,
    input  logic        lx_ok_i,
    input  level_id_t   lx_level_i,
    output logic        lx_push_o,
    output lx_req_t     lx_req_o
);

  typedef enum logic [2:0] {
    F_IDLE,
    F_READ,
    F_LOOK,
    F_RELOOK,
    F_CHECK1,
    F_CHECK2,
    F_WAIT,
    F_DONE
  } state_e;

  state_e state_q, state_d;
  // verilator lint_off UNUSEDSIGNAL
  order_msg_t msg_q;
  // verilator lint_on UNUSEDSIGNAL
  session_t   session_q;
  logic       behind_q;
  logic       same_key_q;
  logic       entry_step;

  // Map lookup: to send, sent, answered, and sent again after the order ahead
  logic map_need_q, map_need_d;
  logic map_wait_q, map_wait_d;
  logic map_valid_q, map_valid_d;
  logic map_again_q, map_again_d;

  // Own-level find
  logic find_need_q, find_wait_q, own_valid_q;
  logic find_need_d, find_wait_d, own_valid_d;

  // The cache may have missed a create or remove on the opposite side
  logic tob_stale_q, tob_stale_d;

  // Level changes taken by the level index and not yet answered, and their instrument and side
  // while that is only one
  logic [3:0] lx_count_q, lx_count_d;
  logic [3:0] change_left_q, change_left_d;
  logic [3:0] change_after;
  logic change_mixed_q, change_mixed_d;
  instr_t change_instr_q, change_instr_d;
  side_e change_side_q, change_side_d;
  logic held_change;
  logic skid_change;
  logic cache_quiet;

  // A request the back end pushed in the last cycle, now in the channel register or, when that
  // one waited, in the skid register behind it
  logic seen_q;
  lx_op_e seen_op;
  level_key_t seen_key;

  // Results
  instr_rec_t rec_q, rec_d;
  logic tob_valid_q, tob_valid_d;
  price_t level_price_q, level_price_d;
  reason_e reason_q, reason_d;
  reason_e late_reason_q, late_reason_d;
  logic match_q, match_d;
  logic own_found_q, own_found_d;
  level_id_t own_level_q, own_level_d;
  logic dup_q, dup_d;

  instr_t     instr;
  logic       is_buy;
  logic       is_market;
  map_key_t   order_key;
  level_key_t own_key;
  side_e      other_side;
  reason_e    entry_reason;
  reason_e    entry_late_reason;
  logic       entry_match;

  // Writes seen
  logic       watching;
  logic       level_change;
  logic       own_hit;
  logic       own_drop;
  logic       other_hit;
  logic       last_hit;
  logic       vi_hit;
  logic       lookups_done;

  assign instr = instr_t'(msg_q.instrument);
  assign is_buy = msg_q.side == SIDE_BUY;
  assign is_market = msg_q.ord_type == ORD_MARKET;
  assign order_key = '{session: session_q, clordid: msg_q.clordid};
  assign own_key = '{instrument: instr, side: msg_q.side, slot: price_slot(msg_q.price)};
  assign other_side = is_buy ? SIDE_SELL : SIDE_BUY;

  ame_match_entry #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg)
  ) u_entry (
      .clk_i,
      .step_i       (entry_step),
      .rec_i        (rec_q),
      .halt_i       (tc_halt_i),
      .price_i      (msg_q.price),
      .quantity_i   (msg_q.quantity),
      .display_i    (msg_q.orig_or_display),
      .is_buy_i     (is_buy),
      .market_i     (is_market),
      .day_i        (msg_q.tif == TIF_DAY),
      .post_only_i  (msg_q.post_only),
      .tob_valid_i  (tob_valid_q),
      .level_price_i(level_price_q),
      .reason_o     (entry_reason),
      .late_reason_o(entry_late_reason),
      .match_o      (entry_match)
  );

  // Price of a slot in a window, without a carry chain behind the subtract
  function automatic price_t level_price(price_t base, slot_t slot);
    logic [31-SlotW:0] upper;
    upper = base[31:SlotW];
    if (slot < base[SlotW-1:0]) begin
      upper = upper + 1'b1;
    end
    return price_t'({upper, slot});
  endfunction

  // A change seen in this cycle that needs a lookup or a cache read again holds us back from being
  // taken, and the removal of the level found is shown at once
  assign busy_o = state_q != F_IDLE && state_q != F_DONE;
  assign done_o = state_q == F_DONE && !(own_hit && !own_drop) && !other_hit;

  assign rec_o = rec_q;
  assign reason_o = reason_q;
  assign late_reason_o = late_reason_q;
  assign match_o = match_q;
  assign own_found_o = own_found_q && !own_drop;
  assign own_level_o = own_level_q;
  assign dup_o = dup_q;

  assign tc_read_instr_o = instr;
  assign tob_read_o = state_q inside {F_LOOK, F_RELOOK};
  assign tob_instr_o = instr;
  assign tob_side_o = other_side;

  always_comb begin
    map_req_o = '{op: MAP_LOOKUP, key: order_key, handle: '0};
    lx_req_o = '0;
    lx_req_o.op = LX_FIND;
    lx_req_o.key = own_key;
  end

  // Only a create or a remove moves a level or the cache. The record and the cache are ours from
  // the cycle they are read. We look at a pushed request a cycle late, in the channel register,
  // which keeps the request mux out of the key compare. A change is then taken as pushed after a
  // find or cache read of the cycle before, which at worst sends the find or reads the cache again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else begin
      seen_q <= lx_seen_i;
    end
  end

  assign seen_op = lx_skid_i ? lx_skid_op_i : lx_held_op_i;
  assign seen_key = lx_skid_i ? lx_skid_key_i : lx_held_key_i;
  assign watching = state_q inside {F_LOOK, F_RELOOK, F_CHECK1, F_CHECK2, F_WAIT, F_DONE};
  assign level_change = seen_q && seen_op inside {LX_CREATE, LX_REMOVE};
  assign own_hit = level_change && seen_key == own_key;
  assign own_drop = own_hit && seen_op == LX_REMOVE && own_valid_q && !find_wait_q;
  assign other_hit = watching && level_change && seen_key.instrument == instr &&
      seen_key.side == other_side;
  assign last_hit = watching && last_valid_i && last_instr_i == instr;
  assign vi_hit = watching && vi_enter_i && last_instr_i == instr;

  // The level index shows a create or a remove in the cache by the cycle its response arrives, so
  // the cache of our opposite side is exact once no change of that side is held or in flight
  assign held_change = lx_held_i && lx_held_op_i inside {LX_CREATE, LX_REMOVE};
  assign skid_change = lx_skid_i && lx_skid_op_i inside {LX_CREATE, LX_REMOVE} &&
      lx_skid_key_i.instrument == instr && lx_skid_key_i.side == other_side;
  assign change_after = change_left_q - 4'(lx_answer_i && change_left_q != '0);
  assign cache_quiet = !skid_change && !(held_change && lx_held_key_i.instrument == instr &&
      lx_held_key_i.side == other_side) && (change_after == '0 ||
      (!change_mixed_q && !(change_instr_q == instr && change_side_q == other_side)));

  always_comb begin
    lx_count_d     = lx_count_q + 4'(lx_taken_i) - 4'(lx_answer_i);
    change_left_d  = change_after;
    change_mixed_d = change_mixed_q;
    change_instr_d = change_instr_q;
    change_side_d  = change_side_q;
    if (lx_taken_i && held_change) begin
      change_left_d = lx_count_d;
      change_mixed_d = change_after != '0 && (change_mixed_q ||
          change_instr_q != lx_held_key_i.instrument || change_side_q != lx_held_key_i.side);
      change_instr_d = lx_held_key_i.instrument;
      change_side_d = lx_held_key_i.side;
    end
  end

  // Control
  always_comb begin
    state_d         = state_q;
    map_need_d      = map_need_q;
    map_wait_d      = map_wait_q;
    map_valid_d     = map_valid_q;
    map_again_d     = map_again_q;
    find_need_d     = find_need_q;
    find_wait_d     = find_wait_q;
    own_valid_d     = own_valid_q;
    tob_stale_d     = tob_stale_q;
    rec_d           = rec_q;
    tob_valid_d     = tob_valid_q;
    level_price_d   = level_price_q;
    reason_d        = reason_q;
    late_reason_d   = late_reason_q;
    match_d         = match_q;
    own_found_d     = own_found_q;
    own_level_d     = own_level_q;
    dup_d           = dup_q;

    tc_read_valid_o = 1'b0;
    map_push_o      = 1'b0;
    lx_push_o       = 1'b0;
    entry_step      = 1'b0;

    // Lookups go out as soon as the channels are free of the back end. A lookup sent again waits
    // for the order ahead to be done, and a find sent again waits for the answer to the last one,
    // which holds the capture slot.
    if (state_q != F_IDLE) begin
      map_push_o = map_need_q && map_grant_i && (!map_again_q || head_i);
      lx_push_o  = find_need_q && !find_wait_q && lx_grant_i;
    end

    // Map lookup. A hit may be a key the order ahead deletes, and a miss may be its own key.
    if (map_push_o) begin
      map_need_d = 1'b0;
      map_wait_d = 1'b1;
    end
    if (map_wait_q && map_got_i) begin
      map_wait_d = 1'b0;
      dup_d      = map_status_i == MAP_OK;
      if (behind_q && !map_again_q && (map_status_i == MAP_OK || same_key_q)) begin
        map_need_d  = 1'b1;
        map_again_d = 1'b1;
      end else begin
        map_valid_d = 1'b1;
      end
    end

    // Own-level find. A removal of the level we found is applied, every other change of our key
    // sends the find again behind it.
    if (lx_push_o) begin
      find_need_d = 1'b0;
      find_wait_d = 1'b1;
    end
    if (find_wait_q && lx_got_i) begin
      find_wait_d = 1'b0;
      if (!find_need_q) begin
        own_valid_d = 1'b1;
        own_found_d = lx_ok_i;
        own_level_d = lx_level_i;
      end
    end
    if (own_hit) begin
      if (own_drop) begin
        own_found_d = 1'b0;
      end else begin
        find_need_d = 1'b1;
        own_valid_d = 1'b0;
      end
    end

    if (other_hit) begin
      tob_stale_d = 1'b1;
    end

    // The entry checks do not read the last price, which only the sweep takes as band reference
    if (last_hit) begin
      rec_d.last_price = last_price_i;
    end

    unique case (state_q)
      F_IDLE: begin
        if (start_i) begin
          map_need_d  = 1'b1;
          map_wait_d  = 1'b0;
          map_valid_d = 1'b0;
          map_again_d = 1'b0;
          find_need_d = 1'b1;
          find_wait_d = 1'b0;
          own_valid_d = 1'b0;
          tob_stale_d = 1'b0;
          state_d     = F_READ;
        end
      end

      F_READ: begin
        if (tc_grant_i) begin
          tc_read_valid_o = 1'b1;
          state_d         = F_LOOK;
        end
      end

      F_LOOK: begin
        rec_d = tc_read_rec_i;
        if (last_hit) begin
          rec_d.last_price = last_price_i;
        end
        tob_valid_d   = tob_valid_i;
        level_price_d = level_price(tc_read_rec_i.base, tob_slot_i);
        tob_stale_d   = !cache_quiet || other_hit;
        state_d       = tob_stale_d ? F_RELOOK : F_CHECK1;
      end

      F_RELOOK: begin
        if (cache_quiet) begin
          tob_valid_d   = tob_valid_i;
          level_price_d = level_price(rec_q.base, tob_slot_i);
          tob_stale_d   = other_hit;
          state_d       = tob_stale_d ? F_RELOOK : F_CHECK1;
        end
      end

      F_CHECK1: begin
        entry_step = 1'b1;
        state_d    = F_CHECK2;
      end

      F_CHECK2: begin
        reason_d      = entry_reason;
        late_reason_d = entry_late_reason;
        match_d       = entry_match;
      end

      default: ;
    endcase

    // Settle once the checks are through, and leave again on a write of the order ahead
    lookups_done = map_valid_d && own_valid_d;
    if (state_q inside {F_CHECK2, F_WAIT, F_DONE}) begin
      if (tob_stale_d) begin
        state_d = F_RELOOK;
      end else begin
        state_d = lookups_done ? F_DONE : F_WAIT;
      end
    end

    // An interruption changes what the entry checks see, so they run again on a new record
    if (vi_hit) begin
      state_d = F_READ;
    end

    if (take_i) begin
      state_d = F_IDLE;
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lx_count_q     <= '0;
      change_left_q  <= '0;
      change_mixed_q <= 1'b0;
      change_instr_q <= '0;
      change_side_q  <= SIDE_BUY;
    end else begin
      lx_count_q     <= lx_count_d;
      change_left_q  <= change_left_d;
      change_mixed_q <= change_mixed_d;
      change_instr_q <= change_instr_d;
      change_side_q  <= change_side_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= F_IDLE;
      map_need_q  <= 1'b0;
      map_wait_q  <= 1'b0;
      map_valid_q <= 1'b0;
      map_again_q <= 1'b0;
      find_need_q <= 1'b0;
      find_wait_q <= 1'b0;
      own_valid_q <= 1'b0;
      tob_stale_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      map_need_q  <= map_need_d;
      map_wait_q  <= map_wait_d;
      map_valid_q <= map_valid_d;
      map_again_q <= map_again_d;
      find_need_q <= find_need_d;
      find_wait_q <= find_wait_d;
      own_valid_q <= own_valid_d;
      tob_stale_q <= tob_stale_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      msg_q      <= msg_i;
      session_q  <= session_i;
      behind_q   <= behind_i;
      same_key_q <= ahead_key_i == map_key_t'{session: session_i, clordid: msg_i.clordid};
    end
  end

  always_ff @(posedge clk_i) begin
    rec_q         <= rec_d;
    tob_valid_q   <= tob_valid_d;
    level_price_q <= level_price_d;
    reason_q      <= reason_d;
    late_reason_q <= late_reason_d;
    match_q       <= match_d;
    own_found_q   <= own_found_d;
    own_level_q   <= own_level_d;
    dup_q         <= dup_d;
  end

  `AME_ASSERT(ChangeLeftInFlight, change_left_q <= lx_count_q, clk_i, rst_ni)
  `AME_ASSERT(StartWhenIdle, start_i |-> state_q == F_IDLE, clk_i, rst_ni)
  `AME_ASSERT(TakeWhenDone, take_i |-> done_o, clk_i, rst_ni)
  `AME_ASSERT(AgainOnlyBehind, map_again_q |-> behind_q, clk_i, rst_ni)
  `AME_ASSERT(OnePushPerLookup, map_push_o |-> map_grant_i, clk_i, rst_ni)
  `AME_ASSERT(OneFindInFlight, lx_push_o |-> !find_wait_q, clk_i, rst_ni)
  `AME_ASSERT(DoneSettled,
              done_o |-> map_valid_q && own_valid_q && !tob_stale_q && !map_wait_q && !find_wait_q,
              clk_i, rst_ni)

endmodule
