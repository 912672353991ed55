// Read-ahead of a sweep: the orders of the level being filled and the first orders of the next.
//
// We pop the next level from the walk while the sweep still fills in the current one and test it
// against the limit and the dynamic band. Two chase units read orders ahead, one on each capture
// slot of the store. One follows the current level behind the order being filled, and the other
// starts at the next level's head. Once the current unit has nothing left to read, because the
// sweep has taken the level's last order or because the unit has drained its level, we pop the
// level after the next and start that unit on it. The next level's unit does the same for the
// level after that once it has drained its own level. A level move swaps the roles, so reads in
// flight carry on, and a unit that has not yet started on the level after the next starts on it
// at the move or in the cycle after. A read for the current level goes ahead of the fill engine's
// requests while that unit holds no complete order, because its link chain then paces the fills,
// unless a fill is due and the read is for an order further back. Reads for the next level take
// cycles that both leave free, and reads for later levels take what is left.

`include "ame_assert.svh"

module ame_match_lookahead
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    // The sweep's latched request, of which only the price tests' fields are read
    // verilator lint_off UNUSEDSIGNAL
    input sweep_req_t req_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [33:0] band_low_i,
    input logic [33:0] band_high_i,
    input logic active_i,
    input logic clear_i,
    input logic move_fire_i,
    input logic level_done_i,
    input logic fill_push_i,
    input logic fill_due_i,
    input logic fill_early_i,
    input logic first_i,
    input qty_t remaining_i,

    input  handle_t    tail_i,
    input  logic       pop_i,
    input  logic       forward_valid_i,
    input  handle_t    forward_handle_i,
    input  handle_t    forward_next_i,
    input  logic       cache_valid_i,
    input  store_rsp_t cache_main_i,
    input  store_rsp_t cache_ext_i,
    output logic       cache_take_o,

    input  logic        walk_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  walk_level_t walk_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        walk_ready_o,
    output logic        walk_inside_o,

    input  logic             store_ready_i,
    input  logic       [1:0] store_pending_i,
    input  logic       [1:0] store_got_i,
    input  store_rsp_t       store_rsp_i    [2],
    output logic             store_push_o,
    output logic             store_urgent_o,
    output logic       [1:0] store_capture_o,
    output handle_t          store_handle_o,

    output logic       move_o,
    output logic       ready_o,
    output logic       end_o,
    output level_id_t  level_o,
    output level_rec_t rec_o,
    output price_t     price_o,
    output sweep_end_e end_cause_o,
    output logic       head_valid_o,
    output logic       second_valid_o,
    output store_rsp_t head_main_o,
    output store_rsp_t head_ext_o,

    // Head of the next level, once read
    output logic     next_known_o,
    output session_t next_owner_o
);

  typedef enum logic [1:0] {
    LA_IDLE,
    LA_LEVEL,
    LA_END
  } lookahead_state_e;

  lookahead_state_e state_q, state_d;
  logic role_q, role_d;

  // Level after the next, once the current unit has been started on it
  logic done_q, done_d;
  logic early_q, early_d;
  logic early_end_q;
  logic early_pop;
  level_id_t early_level_q;
  level_rec_t early_rec_q;
  price_t early_price_q;
  sweep_end_e early_cause_q;
  handle_t early_tail;
  logic crosses;
  logic breaches;
  logic seed;
  logic seed_unit;
  logic follow;
  logic pop;
  logic early_want;
  logic third_want;
  logic to_next;
  logic shift;

  // Level after that, once the next level's unit has followed on to it
  logic third_q, third_d;
  logic third_end_q;
  logic third_pop;
  level_id_t third_level_q;
  level_rec_t third_rec_q;
  price_t third_price_q;
  sweep_end_e third_cause_q;
  handle_t next_tail;

  // Levels that a unit may leave behind, because they cannot grow and their reads are out
  logic drained_0, drained_1;

  logic seed_0, seed_1;
  logic follow_0, follow_1;
  logic adopt_0, adopt_1;
  logic clear_0, clear_1;
  handle_t tail_0, tail_1;
  logic pop_0, pop_1;
  logic forward_0, forward_1;
  logic cache_0, cache_1;
  logic coming_0, coming_1;
  logic head_valid_0, head_valid_1;
  logic second_0, second_1;
  store_rsp_t main_0, main_1;
  store_rsp_t ext_0, ext_1;

  // Kept apart so that the second unit's grant is not a loop through one vector
  logic ready_0, ready_1;
  logic want_0, want_1;
  logic own_0, own_1;
  logic urgent_0, urgent_1;
  logic extension_0, extension_1;
  logic waiting_0, waiting_1;
  logic yield_0, yield_1;
  logic settled_0, settled_1;
  logic take_0, take_1;
  qty_t display_0, display_1;
  logic second;
  logic push_0, push_1;
  logic current_urgent;
  logic behind;
  handle_t handle_0, handle_1;

  // Price tests on the offered entry
  always_comb begin
    if (req_i.market) begin
      crosses = 1'b1;
    end else if (req_i.side == SIDE_BUY) begin
      crosses = $signed(walk_i.price) <= $signed(req_i.limit);
    end else begin
      crosses = $signed(walk_i.price) >= $signed(req_i.limit);
    end
    breaches = req_i.band_on &&
        ($signed({{2{walk_i.price[31]}}, walk_i.price}) < $signed(band_low_i) ||
         $signed({{2{walk_i.price[31]}}, walk_i.price}) > $signed(band_high_i));
  end

  assign walk_inside_o = !walk_i.last && crosses && !breaches;

  // Pop the next level, also in the cycle of a move. Before the first move the current unit is
  // idle, so it takes the level after the first at once. A unit that has drained its level
  // follows on to a later level, the current unit to the level after the next and the next
  // level's unit to the level after that. The pop is decided from registers alone, so the walk's
  // ready never waits on the move, which waits on the store's ready. A move that finds no pop
  // decided leaves the level after the next to the cycle after it.
  assign early_want = !early_q && (done_q || (role_q ? drained_1 : drained_0));
  assign third_want = early_q && !early_end_q && !third_q && (role_q ? drained_0 : drained_1);
  assign pop = active_i && walk_valid_i &&
      (state_q == LA_IDLE || (state_q == LA_LEVEL && (early_want || third_want)));
  assign walk_ready_o = pop;

  // At a move the level after the next becomes the next, and a pop of this cycle goes one level
  // further than it would without the move
  assign shift = move_fire_i && state_q == LA_LEVEL && early_q;
  assign to_next = pop && (state_q == LA_IDLE || (move_fire_i && !early_q));
  assign early_pop = pop && !to_next && (shift || !early_q);
  assign third_pop = pop && !to_next && !shift && early_q;

  always_comb begin
    state_d = state_q;
    role_d  = role_q;
    done_d  = done_q || level_done_i;
    early_d = early_q;
    third_d = third_q;
    if (start_i || clear_i || move_fire_i) begin
      state_d = LA_IDLE;
      done_d  = start_i;
      early_d = 1'b0;
      third_d = 1'b0;
    end
    if (move_fire_i && state_q == LA_LEVEL) begin
      role_d = !role_q;
    end
    if (shift) begin
      state_d = early_end_q ? LA_END : LA_LEVEL;
      early_d = third_q || early_pop;
    end else if (to_next) begin
      state_d = walk_inside_o ? LA_LEVEL : LA_END;
    end else if (early_pop) begin
      early_d = 1'b1;
    end else if (third_pop) begin
      third_d = 1'b1;
    end
  end

  assign seed = pop && walk_inside_o;
  assign follow = seed && ((early_pop && !shift && !done_q) || third_pop || (early_pop && shift));

  // The idle unit for the first level, the old current unit for the next level at a move and for
  // the level after the next, and the next level's unit for the level after that
  assign seed_unit = state_q == LA_IDLE || (early_pop && shift) || third_pop ? !role_q : role_q;

  // A level move waits for the next level's head, or for the news that there is none. The head
  // may move in the cycle its record arrives. Before the first fill, when the head cannot fill
  // the whole order, we wait for the second order as well, because the time to the first fill
  // has its own budget and an iceberg behind a plain head would otherwise be late for the
  // second fill.
  assign second = first_i && remaining_i > (role_q ? display_0 : display_1);
  assign move_o = state_q == LA_END || (state_q == LA_LEVEL && (role_q ? coming_0 : coming_1) &&
      (!second || (role_q ? settled_0 : settled_1)));
  assign ready_o = state_q == LA_LEVEL;
  assign end_o = state_q == LA_END;

  // One assign each, so that no signal here waits on the fill engine through a shared block
  assign seed_0 = seed && !follow && seed_unit == 1'b0;
  assign seed_1 = seed && !follow && seed_unit == 1'b1;
  assign follow_0 = follow && seed_unit == 1'b0;
  assign follow_1 = follow && seed_unit == 1'b1;
  // The unit that carries the level after the next over a move takes it as its own
  assign adopt_0 = move_fire_i && role_q == 1'b0;
  assign adopt_1 = move_fire_i && role_q == 1'b1;
  // A unit that already holds the level after the next carries on at the move
  assign clear_0 = start_i || clear_i ||
      (move_fire_i && role_q == 1'b0 && !(early_q && !early_end_q));
  assign clear_1 = start_i || clear_i ||
      (move_fire_i && role_q == 1'b1 && !(early_q && !early_end_q));
  assign early_tail = early_q && !early_end_q ? early_rec_q.tail : tail_i;
  assign next_tail = third_q && !third_end_q ? third_rec_q.tail : rec_o.tail;
  assign tail_0 = role_q == 1'b0 ? early_tail : next_tail;
  assign tail_1 = role_q == 1'b1 ? early_tail : next_tail;
  assign pop_0 = pop_i && role_q == 1'b0;
  assign pop_1 = pop_i && role_q == 1'b1;
  assign forward_0 = forward_valid_i && role_q == 1'b0 && !done_q;
  assign forward_1 = forward_valid_i && role_q == 1'b1 && !done_q;
  assign cache_0 = cache_valid_i && role_q == 1'b0 && !done_q;
  assign cache_1 = cache_valid_i && role_q == 1'b1 && !done_q;

  // A fill due 4 cycles after the one before goes ahead of an urgent read once the next order's
  // main record is landing, because the read is then for the order after it and only paces the
  // fills further on. A read of the next order itself or of its extension still goes first, and
  // so does any read while the next order is an iceberg, which needs the time to its own fill.
  assign yield_0 = fill_due_i && coming_0 && !extension_0 && !waiting_0;
  assign yield_1 = fill_due_i && coming_1 && !extension_1 && !waiting_1;

  // Taken from the wants, which do not depend on any grant. Once the current unit is done or has
  // started on the level after the next, the next level's reads go first and the current unit
  // takes what is left.
  assign behind = done_q || (early_q && !(role_q ? own_1 : own_0));
  assign current_urgent = !done_q && (role_q ? urgent_1 && !yield_1 : urgent_0 && !yield_0);
  assign ready_0 = store_ready_i && ((role_q == 1'b0 && !done_q && urgent_0 && !yield_0) ||
      (!fill_push_i && !current_urgent && (role_q == behind || !want_1)));
  assign ready_1 = store_ready_i && ((role_q == 1'b1 && !done_q && urgent_1 && !yield_1) ||
      (!fill_push_i && !current_urgent && (role_q != behind || !want_0)));

  ame_match_sweep_chase #(
      .FeatIceberg(FeatIceberg)
  ) u_chase_0 (
      .clk_i,
      .rst_ni,
      .seed_i            (seed_0),
      .follow_i          (follow_0),
      .adopt_i           (adopt_0),
      .seed_handle_i     (walk_i.rec.head),
      .clear_i           (clear_0),
      .tail_i            (tail_0),
      .pop_i             (pop_0),
      .forward_valid_i   (forward_0),
      .forward_handle_i  (forward_handle_i),
      .forward_next_i    (forward_next_i),
      .cache_valid_i     (cache_0),
      .cache_main_i      (cache_main_i),
      .cache_ext_i       (cache_ext_i),
      .cache_take_o      (take_0),
      .store_ready_i     (ready_0),
      .store_pending_i   (store_pending_i[0]),
      .store_got_i       (store_got_i[0]),
      .store_rsp_i       (store_rsp_i[0]),
      .store_want_o      (want_0),
      .store_own_o       (own_0),
      .store_urgent_o    (urgent_0),
      .store_extension_o (extension_0),
      .extension_wait_o  (waiting_0),
      .store_push_o      (push_0),
      .store_handle_o    (handle_0),
      .drained_o         (drained_0),
      .head_main_coming_o(coming_0),
      .settled_o         (settled_0),
      .head_display_o    (display_0),
      .head_valid_o      (head_valid_0),
      .second_valid_o    (second_0),
      .head_main_o       (main_0),
      .head_ext_o        (ext_0)
  );

  ame_match_sweep_chase #(
      .FeatIceberg(FeatIceberg)
  ) u_chase_1 (
      .clk_i,
      .rst_ni,
      .seed_i            (seed_1),
      .follow_i          (follow_1),
      .adopt_i           (adopt_1),
      .seed_handle_i     (walk_i.rec.head),
      .clear_i           (clear_1),
      .tail_i            (tail_1),
      .pop_i             (pop_1),
      .forward_valid_i   (forward_1),
      .forward_handle_i  (forward_handle_i),
      .forward_next_i    (forward_next_i),
      .cache_valid_i     (cache_1),
      .cache_main_i      (cache_main_i),
      .cache_ext_i       (cache_ext_i),
      .cache_take_o      (take_1),
      .store_ready_i     (ready_1),
      .store_pending_i   (store_pending_i[1]),
      .store_got_i       (store_got_i[1]),
      .store_rsp_i       (store_rsp_i[1]),
      .store_want_o      (want_1),
      .store_own_o       (own_1),
      .store_urgent_o    (urgent_1),
      .store_extension_o (extension_1),
      .extension_wait_o  (waiting_1),
      .store_push_o      (push_1),
      .store_handle_o    (handle_1),
      .drained_o         (drained_1),
      .head_main_coming_o(coming_1),
      .settled_o         (settled_1),
      .head_display_o    (display_1),
      .head_valid_o      (head_valid_1),
      .second_valid_o    (second_1),
      .head_main_o       (main_1),
      .head_ext_o        (ext_1)
  );

  // The current level's read goes first, and while a fill could wait a cycle, any read does
  assign store_push_o    = push_0 || push_1;
  assign store_urgent_o  = current_urgent || (fill_early_i && (want_0 || want_1));
  assign store_capture_o = {push_1, push_0};
  assign store_handle_o  = push_1 ? handle_1 : handle_0;

  assign cache_take_o = role_q ? take_1 : take_0;

  assign head_valid_o = !done_q && (role_q ? head_valid_1 : head_valid_0);
  assign second_valid_o = !done_q && (role_q ? second_1 : second_0);
  assign head_main_o  = role_q ? main_1 : main_0;
  assign head_ext_o   = role_q ? ext_1 : ext_0;

  assign next_known_o = state_q == LA_LEVEL && (role_q ? head_valid_0 : head_valid_1);
  assign next_owner_o = role_q ? main_0.body.session : main_1.body.session;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LA_IDLE;
      role_q  <= 1'b0;
      done_q  <= 1'b0;
      early_q <= 1'b0;
      third_q <= 1'b0;
    end else begin
      state_q <= state_d;
      role_q  <= role_d;
      done_q  <= done_d;
      early_q <= early_d;
      third_q <= third_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (third_pop) begin
      third_level_q <= walk_i.level;
      third_rec_q   <= walk_i.rec;
      third_price_q <= walk_i.price;
      third_cause_q <= walk_i.last || !crosses ? SWEEP_NO_CROSS : SWEEP_BREACH;
      third_end_q   <= !walk_inside_o;
    end
    if (early_pop) begin
      early_level_q <= walk_i.level;
      early_rec_q   <= walk_i.rec;
      early_price_q <= walk_i.price;
      early_cause_q <= walk_i.last || !crosses ? SWEEP_NO_CROSS : SWEEP_BREACH;
      early_end_q   <= !walk_inside_o;
    end else if (shift) begin
      early_level_q <= third_level_q;
      early_rec_q   <= third_rec_q;
      early_price_q <= third_price_q;
      early_cause_q <= third_cause_q;
      early_end_q   <= third_end_q;
    end
    if (shift) begin
      level_o     <= early_level_q;
      rec_o       <= early_rec_q;
      price_o     <= early_price_q;
      end_cause_o <= early_cause_q;
    end else if (to_next) begin
      level_o     <= walk_i.level;
      rec_o       <= walk_i.rec;
      price_o     <= walk_i.price;
      end_cause_o <= walk_i.last || !crosses ? SWEEP_NO_CROSS : SWEEP_BREACH;
    end
  end

  `AME_ASSERT(PopOnValid_A, walk_ready_o |-> walk_valid_i, clk_i, rst_ni)
  `AME_ASSERT(PopNotCleared_A, pop |-> !start_i && !clear_i, clk_i, rst_ni)
  `AME_ASSERT(TakeCurrent_A, !(role_q ? take_0 : take_1), clk_i, rst_ni)
  `AME_ASSERT(OneUnitPush_A, !(push_0 && push_1), clk_i, rst_ni)
  `AME_ASSERT(NextYields_A, (role_q ? push_0 : push_1) |-> !fill_push_i, clk_i, rst_ni)
  `AME_ASSERT(
      UrgentFirst_A,
      store_urgent_o && store_ready_i && !clear_i && !start_i && !move_fire_i |-> store_push_o,
      clk_i, rst_ni)
  `AME_ASSERT(UrgentAlone_A, store_urgent_o |-> !fill_push_i, clk_i, rst_ni)
  `AME_ASSERT(CurrentPopOnly_A, pop_i |-> head_valid_o, clk_i, rst_ni)
  `AME_ASSERT(NoPopWhenDone_A, pop_i |-> !done_q, clk_i, rst_ni)
  `AME_ASSERT(EarlyAtLevel_A, early_q |-> state_q == LA_LEVEL, clk_i, rst_ni)
  `AME_ASSERT(ThirdAfterEarly_A, third_q |-> early_q && !early_end_q, clk_i, rst_ni)

endmodule
