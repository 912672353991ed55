// Front stage of the order path: the lookups and entry checks of a new order.
//
// We read the instrument record and the top-of-book cache, send the map lookup and the own-level
// find, and run the entry checks, usually while the back end still sweeps or rests the order
// before. The results are held until the order path takes them. An order on the instrument of the
// order ahead waits until that one is done and the level index is idle, and a lookup that may
// have raced a map write of the order ahead is sent again at that point.

`include "ame_assert.svh"

module ame_match_front
  import ame_pkg::*;
#(
    parameter bit FeatAuction = DefFeatAuction
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    input  order_msg_t msg_i,
    input  session_t   session_i,
    input  logic       behind_i,
    input  logic       same_instr_i,
    input  map_key_t   ahead_key_i,
    input  logic       head_i,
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

    // Structure channels, on capture slots of our own
    input  logic        map_grant_i,
    input  logic        map_got_i,
    input  map_status_e map_status_i,
    output logic        map_push_o,
    output map_req_t    map_req_o,
    input  logic        lx_idle_i,
    input  logic        lx_grant_i,
    input  logic        lx_got_i,
    input  logic        lx_ok_i,
    input  level_id_t   lx_level_i,
    output logic        lx_push_o,
    output lx_req_t     lx_req_o
);

  typedef enum logic [3:0] {
    F_IDLE,
    F_HOLD,
    F_READ,
    F_LOOK,
    F_CHECK1,
    F_CHECK2,
    F_WAIT,
    F_REPLAY,
    F_REPLAY_WAIT,
    F_DONE
  } state_e;

  state_e state_q, state_d;
  // verilator lint_off UNUSEDSIGNAL
  order_msg_t msg_q;
  // verilator lint_on UNUSEDSIGNAL
  session_t   session_q;
  logic behind_q, behind_d;
  logic same_key_q;
  logic map_sent_q, map_sent_d;
  logic lx_sent_q, lx_sent_d;
  logic entry_step;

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

  instr_t   instr;
  logic     is_buy;
  logic     is_market;
  map_key_t order_key;
  reason_e  entry_reason;
  reason_e  entry_late_reason;
  logic     entry_match;

  assign instr = instr_t'(msg_q.instrument);
  assign is_buy = msg_q.side == SIDE_BUY;
  assign is_market = msg_q.ord_type == ORD_MARKET;
  assign order_key = '{session: session_q, clordid: msg_q.clordid};

  ame_match_entry #(
      .FeatAuction(FeatAuction)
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

  assign busy_o = state_q != F_IDLE && state_q != F_DONE;
  assign done_o = state_q == F_DONE;

  assign rec_o = rec_q;
  assign reason_o = reason_q;
  assign late_reason_o = late_reason_q;
  assign match_o = match_q;
  assign own_found_o = own_found_q;
  assign own_level_o = own_level_q;
  assign dup_o = dup_q;

  assign tc_read_instr_o = instr;
  assign tob_read_o = state_q == F_LOOK;
  assign tob_instr_o = instr;
  assign tob_side_o = is_buy ? SIDE_SELL : SIDE_BUY;

  always_comb begin
    map_req_o = '{op: MAP_LOOKUP, key: order_key, handle: '0};
    lx_req_o = '0;
    lx_req_o.op = LX_FIND;
    lx_req_o.key = '{instrument: instr, side: msg_q.side, slot: price_slot(msg_q.price)};
  end

  // Control
  always_comb begin
    state_d         = state_q;
    behind_d        = behind_q;
    map_sent_d      = map_sent_q;
    lx_sent_d       = lx_sent_q;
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

    // Lookups go out as soon as the channels are free of the back end
    if (state_q inside {F_READ, F_LOOK, F_CHECK1, F_CHECK2, F_WAIT}) begin
      map_push_o = !map_sent_q && map_grant_i;
      lx_push_o  = !lx_sent_q && lx_grant_i;
      map_sent_d = map_sent_q || map_push_o;
      lx_sent_d  = lx_sent_q || lx_push_o;
    end

    unique case (state_q)
      F_IDLE, F_DONE: begin
        if (start_i) begin
          behind_d   = behind_i;
          map_sent_d = 1'b0;
          lx_sent_d  = 1'b0;
          state_d    = behind_i && same_instr_i ? F_HOLD : F_READ;
        end
      end

      // Same instrument as the order ahead, which must have written everything first
      F_HOLD: begin
        if (head_i && lx_idle_i) begin
          behind_d = 1'b0;
          state_d  = F_READ;
        end
      end

      // The cache is exact only with the level index idle, unless the order ahead is on
      // another instrument and everything before it has drained
      F_READ: begin
        if (tc_grant_i && (behind_q || lx_idle_i)) begin
          tc_read_valid_o = 1'b1;
          state_d         = F_LOOK;
        end
      end

      F_LOOK: begin
        rec_d         = tc_read_rec_i;
        tob_valid_d   = tob_valid_i;
        level_price_d = level_price(tc_read_rec_i.base, tob_slot_i);
        state_d       = F_CHECK1;
      end

      F_CHECK1: begin
        entry_step = 1'b1;
        state_d    = F_CHECK2;
      end

      F_CHECK2: begin
        reason_d      = entry_reason;
        late_reason_d = entry_late_reason;
        match_d       = entry_match;
        state_d       = F_WAIT;
      end

      // A hit may be a key the order ahead deletes, and a miss may be its own key, so either
      // is looked up again once it is done
      F_WAIT: begin
        if (map_sent_q && lx_sent_q && map_got_i && lx_got_i) begin
          own_found_d = lx_ok_i;
          own_level_d = lx_level_i;
          dup_d       = map_status_i == MAP_OK;
          if (behind_q && (map_status_i == MAP_OK || same_key_q)) begin
            state_d = F_REPLAY;
          end else begin
            state_d = F_DONE;
          end
        end
      end

      F_REPLAY: begin
        if (head_i && map_grant_i) begin
          map_push_o = 1'b1;
          state_d    = F_REPLAY_WAIT;
        end
      end

      F_REPLAY_WAIT: begin
        if (map_got_i) begin
          dup_d   = map_status_i == MAP_OK;
          state_d = F_DONE;
        end
      end

      default: state_d = F_IDLE;
    endcase
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= F_IDLE;
      behind_q   <= 1'b0;
      map_sent_q <= 1'b0;
      lx_sent_q  <= 1'b0;
    end else begin
      state_q    <= state_d;
      behind_q   <= behind_d;
      map_sent_q <= map_sent_d;
      lx_sent_q  <= lx_sent_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      msg_q      <= msg_i;
      session_q  <= session_i;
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

  `AME_ASSERT(StartWhenFree, start_i |-> !busy_o, clk_i, rst_ni)
  `AME_ASSERT(ReplayOnlyBehind, state_q == F_REPLAY |-> behind_q, clk_i, rst_ni)
  `AME_ASSERT(OnePushPerLookup, map_push_o |-> map_grant_i, clk_i, rst_ni)

endmodule
