// Read-ahead of the orders of one level, in level order, on one capture slot of the store.
//
// We follow the links from a seed handle and keep up to two orders beyond the one the sweep is
// filling, each with its extension when it is an iceberg. One read is out at a time, and the read
// that a response makes possible goes out in the cycle it arrives, so a hop costs the store's
// three cycles. We stop at the level's working tail and go on when a refresh moves the tail.
// The link that a refresh writes into the old tail is forwarded into every copy we hold, and a
// refreshed iceberg is taken from the kept copies rather than read, because its writes may still
// be on their way.

`include "ame_assert.svh"

module ame_match_sweep_chase
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    seed_i,
    input handle_t seed_handle_i,
    input logic    clear_i,
    input handle_t tail_i,
    input logic    pop_i,

    input logic    forward_valid_i,
    input handle_t forward_handle_i,
    input handle_t forward_next_i,

    input  logic       cache_valid_i,
    input  store_rsp_t cache_main_i,
    input  store_rsp_t cache_ext_i,
    output logic       cache_take_o,

    input  logic       store_ready_i,
    input  logic       store_pending_i,
    input  logic       store_got_i,
    input  store_rsp_t store_rsp_i,
    output logic       store_want_o,
    output logic       store_urgent_o,
    output logic       store_push_o,
    output handle_t    store_handle_o,

    output logic       head_main_coming_o,
    output logic       settled_o,
    output qty_t       head_display_o,
    output logic       head_valid_o,
    output logic       second_valid_o,
    output store_rsp_t head_main_o,
    output store_rsp_t head_ext_o
);

  localparam int unsigned Depth = 2;

  typedef struct packed {
    logic       valid;
    logic       main_ok;
    logic       ext_ok;
    store_rsp_t main;
    store_rsp_t ext;
  } entry_t;

  entry_t entry_q[Depth], entry_d[Depth], entry_patched[Depth];
  entry_t entry_added[Depth+1];
  logic [2:0] flags_q[Depth];
  store_rsp_t main_q[Depth];
  store_rsp_t ext_q[Depth];
  logic active_q, active_d;
  logic start_q, start_d;
  handle_t start_handle_q, start_handle_d;
  logic wait_q, wait_d;
  logic wait_ext_q, wait_ext_d;
  logic wait_index_q, wait_index_d;
  logic front_valid_q, front_valid_d;
  logic front_main_q, front_main_d;
  store_rsp_t front_q, front_d;

  logic restart;
  logic arrive;
  store_rsp_t arrived;
  logic arrived_main;
  store_rsp_t front;
  logic front_valid;
  logic front_main;
  logic want_ext;
  logic want_main;
  handle_t target;
  logic free;
  logic [$clog2(Depth+1)-1:0] count;
  logic room;
  logic take_cache;
  logic alloc;
  logic push;
  logic head_main_valid;
  logic head_ends;

  // The link a refresh wrote into the old tail
  function automatic store_rsp_t patch(store_rsp_t record, logic valid, handle_t handle,
                                       handle_t next);
    store_rsp_t result;
    result = record;
    if (valid && record.handle == handle) begin
      result.next = next;
    end
    return result;
  endfunction

  function automatic logic is_main(order_kind_e kind);
    return FeatIceberg && kind == KIND_ICEBERG_MAIN;
  endfunction

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_q[i] = '{
          valid: flags_q[i][2],
          main_ok: flags_q[i][1],
          ext_ok: flags_q[i][0],
          main: main_q[i],
          ext: ext_q[i]
      };
    end
  end

  // The next read is worked out from our registers and the store alone. A seed or a clear only
  // takes effect at the clock edge, because both come from the sweep's own decisions, which in
  // turn wait for our reads.
  assign restart = seed_i || clear_i;
  assign arrive = wait_q && store_got_i;
  assign arrived = patch(store_rsp_i, forward_valid_i, forward_handle_i, forward_next_i);
  assign arrived_main = !wait_ext_q && is_main(arrived.body.kind);

  // Last record of the chain, which names the next read
  assign front = arrive ? arrived : patch(
      front_q, forward_valid_i, forward_handle_i, forward_next_i
  );
  assign front_valid = arrive || front_valid_q;
  assign front_main = arrive ? arrived_main : front_main_q;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_patched[i] = entry_q[i];
      entry_patched[i].main =
          patch(entry_q[i].main, forward_valid_i, forward_handle_i, forward_next_i);
      entry_patched[i].ext =
          patch(entry_q[i].ext, forward_valid_i, forward_handle_i, forward_next_i);
    end
  end

  always_comb begin
    count = '0;
    for (int i = 0; i < Depth; i++) begin
      count += $bits(count)'(entry_q[i].valid);
    end
  end

  // The pop of this cycle makes room at once, and the pop waits on nothing of ours
  assign room = count < $bits(count)'(Depth) || pop_i;
  assign free = active_q && (!wait_q || arrive);
  assign want_ext = !start_q && front_valid && front_main;
  assign want_main = start_q || (front_valid && !front_main && front.handle != tail_i);
  assign target = start_q ? start_handle_q : front.next;

  assign take_cache = free && want_main && room && cache_valid_i && cache_main_i.handle == target;
  assign alloc = free && want_main && room;
  assign store_want_o = free && !take_cache && (want_ext || alloc) &&
      (!store_pending_i || store_got_i);
  assign store_push_o = store_want_o && store_ready_i && !restart;

  // Only a read that the sweep is about to wait for goes ahead of its writes, which is any read
  // while we hold no complete order
  assign store_urgent_o = store_want_o && !head_valid_o;
  assign store_handle_o = target;
  assign push = store_push_o;
  assign cache_take_o = take_cache && !restart;

  // Entries, with the arrival first and the pop last
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_added[i] = entry_patched[i];
    end
    entry_added[Depth] = '0;
    if (arrive && wait_ext_q) begin
      entry_added[{1'b0, wait_index_q}].ext    = arrived;
      entry_added[{1'b0, wait_index_q}].ext_ok = 1'b1;
    end else if (arrive) begin
      entry_added[{1'b0, wait_index_q}].main    = arrived;
      entry_added[{1'b0, wait_index_q}].main_ok = 1'b1;
    end
    if (take_cache) begin
      entry_added[count] = '{
          valid: 1'b1,
          main_ok: 1'b1,
          ext_ok: 1'b1,
          main: cache_main_i,
          ext: cache_ext_i
      };
    end else if (push && !want_ext) begin
      entry_added[count]       = '0;
      entry_added[count].valid = 1'b1;
    end

    for (int i = 0; i < Depth; i++) begin
      entry_d[i] = pop_i ? entry_added[i+1] : entry_added[i];
    end
    if (restart) begin
      for (int i = 0; i < Depth; i++) begin
        entry_d[i] = '0;
      end
    end
  end

  // Read in flight and the chain's last record
  always_comb begin
    active_d       = active_q;
    start_d        = start_q;
    start_handle_d = start_handle_q;
    wait_d         = wait_q && !arrive;
    wait_ext_d     = wait_ext_q;
    wait_index_d   = wait_index_q;
    front_valid_d  = front_valid;
    front_main_d   = front_main;
    front_d        = front;

    // An extension goes into the last entry, a new order behind it, and a pop moves both down
    if (push) begin
      wait_d       = 1'b1;
      wait_ext_d   = want_ext;
      wait_index_d = 1'(count - $bits(count)'(want_ext) - $bits(count)'(pop_i));
      start_d      = 1'b0;
    end else begin
      if (take_cache) begin
        start_d       = 1'b0;
        front_valid_d = 1'b1;
        front_main_d  = 1'b0;
        front_d       = cache_ext_i;
      end
      if (pop_i && wait_d) begin
        wait_index_d = wait_index_q - 1'b1;
      end
    end

    // A read still out when we restart is left to land, and the slot's pending flag holds our
    // next read back until it has
    if (restart) begin
      active_d      = seed_i;
      start_d       = seed_i;
      wait_d        = 1'b0;
      front_valid_d = 1'b0;
    end
    if (seed_i) begin
      start_handle_d = seed_handle_i;
    end
  end

  assign head_main_valid = entry_q[0].valid && entry_q[0].main_ok;
  assign head_main_coming_o = head_main_valid || (arrive && !wait_ext_q && wait_index_q == 1'b0);
  assign head_valid_o = head_main_valid && (!is_main(
      entry_q[0].main.body.kind
  ) || entry_q[0].ext_ok);
  // Both orders in, or the level ends before the second. A plain head that is the level's tail
  // settles the level in the cycle it arrives, so a one-order level costs no extra cycle.
  assign head_ends = arrive && !wait_ext_q && wait_index_q == 1'b0 && !arrived_main &&
      !entry_q[Depth-1].valid && arrived.handle == tail_i;
  assign settled_o = head_ends || (head_valid_o && (entry_q[Depth-1].valid ?
      entry_q[Depth-1].main_ok && (!is_main(
      entry_q[Depth-1].main.body.kind
  ) || entry_q[Depth-1].ext_ok) :
      !wait_q && front_valid_q && !front_main_q && front_q.handle == tail_i));
  assign second_valid_o = entry_q[1].valid && entry_q[1].main_ok && (!is_main(
      entry_q[1].main.body.kind
  ) || entry_q[1].ext_ok);
  assign head_display_o = head_main_valid ? entry_q[0].main.body.display_qty :
      store_rsp_i.body.display_qty;
  assign head_main_o = entry_patched[0].main;
  assign head_ext_o = entry_patched[0].ext;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      start_q       <= 1'b0;
      wait_q        <= 1'b0;
      front_valid_q <= 1'b0;
      for (int i = 0; i < Depth; i++) begin
        flags_q[i] <= '0;
      end
    end else begin
      active_q      <= active_d;
      start_q       <= start_d;
      wait_q        <= wait_d;
      front_valid_q <= front_valid_d;
      for (int i = 0; i < Depth; i++) begin
        flags_q[i] <= {entry_d[i].valid, entry_d[i].main_ok, entry_d[i].ext_ok};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    start_handle_q <= start_handle_d;
    wait_ext_q     <= wait_ext_d;
    wait_index_q   <= wait_index_d;
    front_main_q   <= front_main_d;
    front_q        <= front_d;
    for (int i = 0; i < Depth; i++) begin
      main_q[i] <= entry_d[i].main;
      ext_q[i]  <= entry_d[i].ext;
    end
  end

  `AME_ASSERT(PopComplete_A, pop_i |-> head_valid_o, clk_i, rst_ni)
  `AME_ASSERT(OneReadOut_A, store_push_o |-> !wait_q || arrive, clk_i, rst_ni)
  `AME_ASSERT(ExtIntoEntry_A, arrive && wait_ext_q |-> entry_q[wait_index_q].main_ok, clk_i, rst_ni)
  `AME_ASSERT(ExtBehindMain_A,
              arrive && wait_ext_q |-> store_rsp_i.handle == entry_q[wait_index_q].main.next,
              clk_i, rst_ni)

endmodule
