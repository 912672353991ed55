// Read-ahead of the orders of one level, in level order, on one capture slot of the store.
//
// We follow the next links from a seed handle and keep up to two orders beyond the one the sweep
// is filling, each with its extension when it is an iceberg. A main record names both the order
// behind it and its extension, so once it arrives both reads may go, and we keep up to two reads
// out, the extension's first. A hop along the level costs the store's three cycles. We stop at
// the level's working tail and go on when a refresh moves the tail. The link that a refresh
// writes into the old tail is forwarded into every copy we hold, and a refreshed iceberg is taken
// from the kept copies rather than read, because its writes may still be on their way.
//
// Once the read of the level's tail is out and no order ahead of the tail is an iceberg that can
// still refresh, the level cannot grow, because the tail refreshes in place when it is alone. We
// then say the level is drained and may follow on to the head of a later level while still
// holding its orders. Orders of that later level are held behind them but shown to the sweep
// only once we adopt the level at the move.

`include "ame_assert.svh"

module ame_match_sweep_chase
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    seed_i,
    input logic    follow_i,
    input logic    adopt_i,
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
    output logic       store_own_o,
    output logic       store_urgent_o,
    output logic       store_extension_o,
    output logic       extension_wait_o,
    output logic       store_push_o,
    output handle_t    store_handle_o,

    output logic       drained_o,
    output logic       head_main_coming_o,
    output logic       settled_o,
    output qty_t       head_display_o,
    output logic       head_valid_o,
    output logic       second_valid_o,
    output store_rsp_t head_main_o,
    output store_rsp_t head_ext_o
);

  localparam int unsigned Depth = 2;
  localparam int unsigned Reads = 2;

  typedef struct packed {
    logic       valid;
    logic       later;
    logic       main_ok;
    logic       ext_ok;
    logic       ext_sent;
    store_rsp_t main;
    store_rsp_t ext;
  } entry_t;

  // A read out, in the order the store answers. A stale read was out when we restarted, and an
  // earlier one was out when we followed on to a later level.
  typedef struct packed {
    logic stale;
    logic earlier;
    logic ext;
    logic index;
  } read_t;

  entry_t entry_q[Depth], entry_d[Depth], entry_patched[Depth];
  entry_t entry_added[Depth+1];
  logic [4:0] flags_q[Depth];
  store_rsp_t main_q[Depth];
  store_rsp_t ext_q[Depth];
  read_t read_q[Reads], read_d[Reads];
  logic [$clog2(Reads+1)-1:0] reads_q, reads_d;
  logic active_q, active_d;
  logic follow_q, follow_d;
  logic start_q, start_d;
  handle_t start_handle_q, start_handle_d;
  logic front_valid_q, front_valid_d;
  store_rsp_t front_q, front_d;
  handle_t last_q, last_d;
  logic taken_grows_q, taken_grows_d;

  logic restart;
  logic arrive;
  logic arrive_main;
  logic arrive_ext;
  logic arrive_head;
  logic arrive_chain;
  logic own_0, own_1;
  store_rsp_t arrived;
  store_rsp_t front;
  logic front_valid;
  logic [$clog2(Depth+1)-1:0] count;
  logic room;
  logic slot_free;
  logic [Depth-1:0] ext_due;
  logic want_ext;
  logic ext_index;
  handle_t ext_handle;
  logic want_main;
  handle_t main_handle;
  logic take_cache;
  logic push;
  logic push_ext;
  logic push_main;
  logic head_main_valid;
  logic head_ends;
  logic [Depth-1:0] grows;
  // Only the hidden quantity of an extension held is read here
  // verilator lint_off UNUSEDSIGNAL
  iceberg_ext_t held_ext[Depth];
  // verilator lint_on UNUSEDSIGNAL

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

  // Main record in, and the extension as well for an iceberg
  function automatic logic complete(logic valid, logic main_ok, logic ext_ok, order_kind_e kind);
    return valid && main_ok && (!is_main(kind) || ext_ok);
  endfunction

  // An iceberg ahead of the tail that may refresh to it, also while its extension is out
  function automatic logic may_grow(logic own, logic main_ok, logic ext_ok, order_kind_e kind,
                                    logic at_tail, qty_t hidden_qty);
    return own && main_ok && is_main(kind) && !at_tail && (!ext_ok || hidden_qty != '0);
  endfunction

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_q[i] = '{
          valid: flags_q[i][4],
          later: flags_q[i][3],
          main_ok: flags_q[i][2],
          ext_ok: flags_q[i][1],
          ext_sent: flags_q[i][0],
          main: main_q[i],
          ext: ext_q[i]
      };
    end
  end

  // Our reads are answered in order, and while one is out the slot's answer is always ours. A
  // seed or a clear only takes effect at the clock edge, because both come from the sweep's own
  // decisions, which in turn wait for our reads.
  assign restart = seed_i || clear_i;
  assign arrive = reads_q != '0 && store_got_i;
  assign arrive_main = arrive && !read_q[0].stale && !read_q[0].ext;
  assign arrive_ext = arrive && !read_q[0].stale && read_q[0].ext;
  assign arrive_head = arrive_main && read_q[0].index == 1'b0 && !entry_q[0].later;
  assign arrive_chain = arrive_main && !read_q[0].earlier;
  assign arrived = patch(store_rsp_i, forward_valid_i, forward_handle_i, forward_next_i);

  // Last order record of the chain, whose next link names the next read
  assign front = arrive_chain ? arrived : patch(
      front_q, forward_valid_i, forward_handle_i, forward_next_i
  );
  assign front_valid = arrive_chain || front_valid_q;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_patched[i] = entry_q[i];
      entry_patched[i].main =
          patch(entry_q[i].main, forward_valid_i, forward_handle_i, forward_next_i);
    end
  end

  always_comb begin
    count = '0;
    for (int i = 0; i < Depth; i++) begin
      count += $bits(count)'(entry_q[i].valid);
    end
  end

  // Extensions still to read, with a main record that lands now counted in
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      if (arrive_main && read_q[0].index == 1'(i)) begin
        ext_due[i] = is_main(arrived.body.kind);
      end else begin
        ext_due[i] = entry_q[i].valid && entry_q[i].main_ok && is_main(entry_q[i].main.body.kind) &&
            !entry_q[i].ext_sent;
      end
    end
  end

  assign want_ext   = ext_due != '0;
  assign ext_index  = !ext_due[0];
  assign ext_handle = arrive_main && read_q[0].index == ext_index ? body_extension(arrived.body) :
      body_extension(entry_q[ext_index].main.body);

  // The pop of this cycle makes room at once, and the pop waits on nothing of ours
  assign room = count < $bits(count)'(Depth) || pop_i;
  assign want_main = active_q && room && (start_q || (front_valid && front.handle != tail_i));
  assign main_handle = start_q ? start_handle_q : front.next;

  // A read from before a restart, or another engine's, must land before a first read goes out
  assign slot_free = reads_q != '0 ? reads_q - $bits(reads_q)'(arrive) < $bits(reads_q)'(Reads) :
      !store_pending_i || store_got_i;

  assign take_cache = want_main && !start_q && cache_valid_i && cache_main_i.handle == main_handle;
  assign push_ext = active_q && want_ext;
  assign push_main = want_main && !take_cache && !push_ext;
  assign store_want_o = (push_ext || push_main) && slot_free;
  assign store_own_o = store_want_o && (push_ext ? !entry_q[ext_index].later : !follow_q);
  // A seed without a clear only meets a unit that wants no read, so only the clear gates the push
  assign store_push_o = store_want_o && store_ready_i && !clear_i;
  assign store_handle_o = push_ext ? ext_handle : main_handle;
  assign push = store_push_o;
  assign cache_take_o = take_cache && !restart;

  // Only a read that the sweep is about to wait for goes ahead of its writes, which is any read
  // of our own level while we hold no complete order
  assign store_urgent_o = store_own_o && !head_valid_o;
  assign store_extension_o = push_ext;

  // Iceberg at the head whose extension is still out
  assign extension_wait_o = head_main_valid && !head_valid_o;

  // Entries, with the arrival first and the pop last
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_added[i] = entry_patched[i];
    end
    entry_added[Depth] = '0;
    if (arrive_ext) begin
      entry_added[{1'b0, read_q[0].index}].ext    = arrived;
      entry_added[{1'b0, read_q[0].index}].ext_ok = 1'b1;
    end else if (arrive_main) begin
      entry_added[{1'b0, read_q[0].index}].main    = arrived;
      entry_added[{1'b0, read_q[0].index}].main_ok = 1'b1;
    end
    if (push && push_ext) begin
      entry_added[{1'b0, ext_index}].ext_sent = 1'b1;
    end
    if (cache_take_o) begin
      entry_added[count] = '{
          valid: 1'b1,
          later: follow_q,
          main_ok: 1'b1,
          ext_ok: 1'b1,
          ext_sent: 1'b1,
          main: cache_main_i,
          ext: cache_ext_i
      };
    end else if (push && push_main) begin
      entry_added[count]       = '0;
      entry_added[count].valid = 1'b1;
      entry_added[count].later = follow_q;
    end

    for (int i = 0; i < Depth; i++) begin
      entry_d[i] = pop_i ? entry_added[i+1] : entry_added[i];
    end
    if (adopt_i) begin
      for (int i = 0; i < Depth; i++) begin
        entry_d[i].later = 1'b0;
      end
    end
    if (restart) begin
      for (int i = 0; i < Depth; i++) begin
        entry_d[i] = '0;
      end
    end
  end

  // Reads out and the chain's last record
  always_comb begin
    active_d       = active_q;
    follow_d       = follow_q && !adopt_i;
    start_d        = start_q;
    start_handle_d = start_handle_q;
    front_valid_d  = front_valid;
    front_d        = front;
    last_d         = last_q;
    taken_grows_d  = pop_i ? grows[0] : taken_grows_q;
    read_d         = read_q;
    reads_d        = reads_q;

    if (arrive) begin
      read_d[0] = read_q[1];
      reads_d   = reads_q - 1'b1;
    end
    if (pop_i) begin
      for (int r = 0; r < Reads; r++) begin
        read_d[r].index = read_d[r].index - 1'b1;
      end
    end

    // An extension goes into its order's entry, a new order behind the last one
    if (push) begin
      read_d[reads_d[0]] = '{
          stale: 1'b0,
          earlier: 1'b0,
          ext: push_ext,
          index: 1'((push_ext ? {1'b0, ext_index} : count) - $bits(count)'(pop_i))
      };
      reads_d = reads_d + 1'b1;
    end
    if (push && push_main) begin
      start_d       = 1'b0;
      front_valid_d = 1'b0;
      last_d        = main_handle;
    end
    if (cache_take_o) begin
      front_valid_d = 1'b1;
      front_d       = cache_main_i;
      last_d        = cache_main_i.handle;
    end

    // Reads of our own level still out when we follow on land in their entries but leave the
    // chain alone
    if (follow_i) begin
      follow_d      = 1'b1;
      start_d       = 1'b1;
      front_valid_d = 1'b0;
      for (int r = 0; r < Reads; r++) begin
        read_d[r].earlier = 1'b1;
      end
    end

    // Reads still out when we restart are left to land and dropped
    if (restart || adopt_i) begin
      taken_grows_d = 1'b0;
    end
    if (restart) begin
      active_d      = seed_i;
      follow_d      = 1'b0;
      start_d       = seed_i;
      front_valid_d = 1'b0;
      for (int r = 0; r < Reads; r++) begin
        read_d[r].stale = 1'b1;
      end
    end
    if (seed_i || follow_i) begin
      start_handle_d = seed_handle_i;
    end
  end

  assign own_0 = entry_q[0].valid && !entry_q[0].later;
  assign own_1 = entry_q[1].valid && !entry_q[1].later;
  assign head_main_valid = own_0 && entry_q[0].main_ok;
  assign head_main_coming_o = head_main_valid || arrive_head;
  assign head_valid_o = complete(
      own_0, entry_q[0].main_ok, entry_q[0].ext_ok, entry_q[0].main.body.kind
  );
  assign second_valid_o = complete(
      own_1, entry_q[1].main_ok, entry_q[1].ext_ok, entry_q[1].main.body.kind
  );

  // Drained once the chain has sent the tail's read and neither the order last taken nor one we
  // hold ahead of the tail can refresh to the tail behind it
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      held_ext[i] = iceberg_ext_t'(ext_q[i].body);
      grows[i] = may_grow(entry_q[i].valid && !entry_q[i].later, entry_q[i].main_ok,
                          entry_q[i].ext_ok, main_q[i].body.kind, main_q[i].handle == tail_i,
                          held_ext[i].hidden_qty);
    end
  end

  assign drained_o = active_q && !start_q && !follow_q && last_q == tail_i && !taken_grows_q &&
      grows == '0;

  // Both orders in, or the level ends before the second. A plain head that is the level's tail
  // settles the level in the cycle it arrives, so a one-order level costs no extra cycle. Once
  // we have followed on, our own level is known to end at its head.
  assign head_ends = arrive_head && !is_main(arrived.body.kind) &&
      (follow_q || (!own_1 && arrived.handle == tail_i));
  assign settled_o = head_ends || (head_valid_o && (own_1 ? second_valid_o :
      follow_q || (front_valid_q && front_q.handle == tail_i)));
  assign head_display_o = head_main_valid ? entry_q[0].main.body.display_qty :
      store_rsp_i.body.display_qty;
  assign head_main_o = entry_patched[0].main;
  assign head_ext_o = entry_patched[0].ext;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      follow_q      <= 1'b0;
      start_q       <= 1'b0;
      reads_q       <= '0;
      front_valid_q <= 1'b0;
      taken_grows_q <= 1'b0;
      for (int i = 0; i < Depth; i++) begin
        flags_q[i] <= '0;
      end
    end else begin
      active_q      <= active_d;
      follow_q      <= follow_d;
      start_q       <= start_d;
      reads_q       <= reads_d;
      front_valid_q <= front_valid_d;
      taken_grows_q <= taken_grows_d;
      for (int i = 0; i < Depth; i++) begin
        flags_q[i] <= {
          entry_d[i].valid, entry_d[i].later, entry_d[i].main_ok, entry_d[i].ext_ok, entry_d[i].ext_sent
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    start_handle_q <= start_handle_d;
    front_q        <= front_d;
    last_q         <= last_d;
    for (int r = 0; r < Reads; r++) begin
      read_q[r] <= read_d[r];
    end
    for (int i = 0; i < Depth; i++) begin
      main_q[i] <= entry_d[i].main;
      ext_q[i]  <= entry_d[i].ext;
    end
  end

  `AME_ASSERT(PopComplete_A, pop_i |-> head_valid_o, clk_i, rst_ni)
  `AME_ASSERT(SeedIdle_A, seed_i && !clear_i |-> !store_want_o, clk_i, rst_ni)
  `AME_ASSERT(ReadsBound_A, reads_q <= $bits(reads_q)'(Reads), clk_i, rst_ni)
  `AME_ASSERT(OneMainOut_A,
              reads_q == 2'd2 |-> read_q[0].stale || read_q[0].earlier || read_q[0].ext ||
              read_q[1].stale || read_q[1].ext, clk_i, rst_ni)
  `AME_ASSERT(FollowOnce_A, follow_i |-> drained_o && !seed_i, clk_i, rst_ni)
  `AME_ASSERT(LaterBehind_A, own_1 |-> own_0, clk_i, rst_ni)
  `AME_ASSERT(ExtIntoEntry_A, arrive_ext |-> entry_q[read_q[0].index].main_ok, clk_i, rst_ni)
  `AME_ASSERT(ExtOfMain_A,
              arrive_ext |-> store_rsp_i.handle == body_extension(
                  entry_q[read_q[0].index].main.body
              ), clk_i, rst_ni)
  `AME_ASSERT(IntoLiveEntry_A, arrive && !read_q[0].stale |-> entry_q[read_q[0].index].valid,
              clk_i, rst_ni)

endmodule
