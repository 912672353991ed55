// Head order and prefetched next order of one side of the uncross.
//
// We keep the side's head order ready for the fill decision and read the order behind it ahead of
// time: the next one in the level, or the head of the next level once the head is the level's last
// order. An iceberg's main record names both the order behind it and its extension, so both reads
// follow the main record's. Icebergs refreshed to the tail wait in a small keep until the head
// comes round to them again, and the records we hold are written back only at the end of the
// uncross, so a fill that leaves its heads in place writes nothing.

`include "ame_assert.svh"

module ame_match_uncross_head
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Levels of the side: the current one, with its working tail, the next one, and the one the
    // walk offers behind it, which becomes the next one when the level moves on
    input logic    level_valid_i,
    input handle_t level_head_i,
    input handle_t level_tail_i,
    input logic    next_valid_i,
    input logic    next_ok_i,
    input handle_t next_head_i,
    input handle_t next_tail_i,
    input logic    after_valid_i,
    input logic    after_ok_i,
    input handle_t after_head_i,

    // Store reads, with the capture slot's answer shown from its arrival until the next read. The
    // read wanted and its handle come from the registers alone, as if the slot were free.
    // read_busy_o says that the slot frees only with an answer in this cycle, and read_due_o that
    // the answer is expected in this cycle.
    output logic       read_want_o,
    output logic       read_busy_o,
    output logic       read_due_o,
    output handle_t    read_handle_o,
    input  logic       read_push_i,
    input  logic       got_i,
    input  store_rsp_t rsp_i,

    // Write-back of the records we hold, once the fills are done
    input  logic       flush_i,
    output logic       flush_want_o,
    output store_req_t flush_req_o,
    input  logic       flush_push_i,
    output logic       flushed_o,

    // Head as the fill decision sees it
    output logic                            ready_o,
    output logic                            next_known_o,
    output handle_t                         next_handle_o,
    output store_rsp_t                      head_o,
    output qty_t                            hidden_o,
    output qty_t                            shown_o,
    output qty_t                            open_o,
    output logic       [ExtDisplayLowW-1:0] ext_low_o,
    output logic                            keep_room_o,

    // Changes from the fill: the head leaves (done, or refreshed to the tail and then kept or
    // written out), or stays with new quantities, and the level moves on when it is gone. The new
    // quantities come in the cycle after the decision, also for a kept head.
    input logic        pop_i,
    input logic        move_level_i,
    input logic        to_tail_i,
    input logic        keep_i,
    input handle_t     old_tail_i,
    input handle_t     refreshed_i,
    input logic        update_i,
    input order_body_t body_i,
    input qty_t        hidden_i,
    input qty_t        open_i,
    input logic        writes_done_i
);

  typedef enum logic [2:0] {
    ENT_EMPTY,
    ENT_NONE,
    ENT_MAIN_READ,
    ENT_MAIN_WAIT,
    ENT_EXT_READ,
    ENT_EXT_WAIT,
    ENT_READY
  } entry_state_e;

  typedef struct packed {
    logic                      in_next;
    logic                      link_fixed;
    logic                      main_dirty;
    logic                      ext_dirty;
    handle_t                   handle;
    store_rsp_t                main;
    qty_t                      hidden;
    qty_t                      peak;
    qty_t                      shown;
    qty_t                      open;
    logic [ExtDisplayLowW-1:0] ext_low;
  } entry_t;

  localparam int unsigned KeepDepth = 4;
  localparam int unsigned KeepPtrW = $clog2(KeepDepth);

  entry_state_e head_state_q, head_state_d;
  entry_state_e next_state_q, next_state_d;
  entry_t head_q, head_d;
  entry_t next_q, next_d;

  // A head that was the level's tail when an iceberg moved behind it has a stale next link in
  // its copy, because the link write came after its read, so its successor is taken from the
  // relink registers instead. Until the fill's writes have gone out, a read of the old tail takes
  // the new link from these registers as well, and a read of an iceberg that the issue unit
  // rewrites waits.
  logic relink_q, relink_d;
  handle_t relink_tail_q, relink_tail_d;
  handle_t relink_next_q, relink_next_d;
  logic hold_q, hold_d;

  // Kept icebergs, in refresh order, and the one leaving the head for the keep
  logic keep_valid;
  logic keep_full;
  entry_t keep_front;
  entry_t keep_taken;
  logic keep_take;
  logic keep_drop;
  logic leave_valid_q;
  entry_t leave_q;

  // Store answer of the entry in flight
  iceberg_ext_t ext_in;
  qty_t         ext_display;
  logic         iceberg_in;

  assign ext_in      = iceberg_ext_t'(rsp_i.body);
  assign ext_display = {rsp_i.prev[ExtDisplayHighW-1:0], ext_in.display_low};
  assign iceberg_in  = FeatIceberg && rsp_i.body.kind == KIND_ICEBERG_MAIN;

  function automatic qty_t smaller(qty_t a, qty_t b);
    return a <= b ? a : b;
  endfunction

  function automatic entry_t answered(entry_t entry, entry_state_e state, store_rsp_t rsp,
                                      iceberg_ext_t ext, qty_t display);
    entry_t result;
    result = entry;
    if (state == ENT_MAIN_WAIT) begin
      result.main = rsp;
      result.open = rsp.body.display_qty;
      if (entry.link_fixed) begin
        result.main.next = entry.main.next;
      end
    end
    if (state == ENT_EXT_WAIT) begin
      result.ext_low = ext.display_low;
      result.hidden  = ext.hidden_qty;
      result.peak    = display;
      result.shown   = smaller(display, ext.hidden_qty);
      result.open    = entry.main.body.display_qty + ext.hidden_qty;
    end
    return result;
  endfunction

  function automatic entry_state_e answered_state(entry_state_e state, logic iceberg);
    if (state == ENT_MAIN_WAIT) begin
      return iceberg ? ENT_EXT_READ : ENT_READY;
    end else if (state == ENT_EXT_WAIT) begin
      return ENT_READY;
    end
    return state;
  endfunction

  function automatic entry_state_e pushed_state(entry_state_e state);
    return state == ENT_MAIN_READ ? ENT_MAIN_WAIT : ENT_EXT_WAIT;
  endfunction

  function automatic entry_t to_read(handle_t handle, logic in_next);
    entry_t result;
    result         = '0;
    result.handle  = handle;
    result.in_next = in_next;
    return result;
  endfunction

  // A main record read while the link write behind an old tail is still on its way would come
  // back with the old next link, so we note the new link at the push and keep it over the answer.
  function automatic entry_t fixed_link(entry_t entry, entry_state_e state, logic hold,
                                        handle_t tail, handle_t refreshed);
    entry_t result;
    result = entry;
    if (state == ENT_MAIN_READ && hold && entry.handle == tail) begin
      result.link_fixed = 1'b1;
      result.main.next  = refreshed;
    end
    return result;
  endfunction

  function automatic logic main_known(entry_state_e state);
    return state inside {ENT_EXT_READ, ENT_EXT_WAIT, ENT_READY};
  endfunction

  // The order behind the head. When the head leaves in this cycle, the prepared order becomes the
  // head and we look for the order behind it at once. Its read goes out from the next cycle, so
  // that the store port of the decision cycle is left to the fill's own requests.
  typedef struct packed {
    logic    found;
    logic    none;
    logic    in_next;
    handle_t handle;
  } succ_t;

  // Only the links and the handle of the entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic succ_t successor(
      entry_t base, logic known, logic moving, handle_t level_tail, handle_t next_tail,
      logic beyond_valid, logic beyond_ok, handle_t beyond_head, logic after_valid, logic after_ok,
      handle_t after_head, logic relink, handle_t relink_tail, handle_t relink_next);
    succ_t   result;
    handle_t tail;
    logic    valid;
    logic    ok;
    handle_t head;
    tail = base.in_next ? next_tail : level_tail;
    valid = base.in_next ? after_valid : beyond_valid;
    ok = base.in_next ? after_ok : beyond_ok;
    head = base.in_next ? after_head : beyond_head;
    result = '{found: 1'b0, none: 1'b0, in_next: 1'b0, handle: base.main.next};
    if (relink && base.handle == relink_tail) begin
      result.found  = 1'b1;
      result.handle = relink_next;
    end else if (base.handle != tail) begin
      result.found = known;
    end else if (base.in_next && !moving) begin
      result.none = 1'b1;
    end else if (valid) begin
      result.found   = ok;
      result.none    = !ok;
      result.in_next = 1'b1;
      result.handle  = head;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  succ_t head_succ;
  succ_t next_succ;
  logic  head_seek;
  logic  next_seek;
  logic  head_hit;
  logic  next_hit;
  logic  head_wait;
  logic  next_wait;
  logic  head_wants;
  logic  next_wants;
  logic  succ_wants;
  logic  succ_want;
  logic  head_reads;
  logic  next_reads;

  assign head_succ = successor(
      head_q,
      main_known(head_state_q),
      1'b0,
      level_tail_i,
      next_tail_i,
      next_valid_i,
      next_ok_i,
      next_head_i,
      1'b0,
      1'b0,
      '0,
      relink_q,
      relink_tail_q,
      relink_next_q
  );
  assign next_succ = successor(
      next_q,
      main_known(next_state_q),
      move_level_i,
      level_tail_i,
      next_tail_i,
      next_valid_i,
      next_ok_i,
      next_head_i,
      after_valid_i,
      after_ok_i,
      after_head_i,
      to_tail_i,
      old_tail_i,
      refreshed_i
  );
  assign head_seek = !flush_i && head_state_q != ENT_EMPTY && next_state_q == ENT_EMPTY;
  assign next_seek = pop_i && next_state_q != ENT_EMPTY && next_state_q != ENT_NONE;

  // A successor that is the front of the keep comes from there. One that is on its way into the
  // keep is waited for, because its new quantities arrive a cycle after the decision. The head
  // looks for its successor only while no prepared order is known, which is never in a decision
  // cycle, so only the prepared order's search sees a head kept in this cycle.
  assign head_hit = keep_valid && !head_succ.in_next && head_succ.handle == keep_front.handle;
  assign next_hit = keep_valid && !next_succ.in_next && next_succ.handle == keep_front.handle;
  assign head_wait = leave_valid_q && !head_succ.in_next && head_succ.handle == leave_q.handle;
  assign next_wait = keep_i && !next_succ.in_next && next_succ.handle == refreshed_i;

  // One read in flight per side, because the side has one capture slot. A read is answered
  // ReadLatency cycles after its push when the store takes it at once, and we count the cycles so
  // that the store port can be offered to the next read of the side in the cycle its answer is
  // due. A late answer only costs the port that cycle.
  localparam int unsigned ReadLatency = 3;

  logic slot_busy;
  logic slot_free;
  logic [1:0] wait_age_q;

  assign slot_busy = head_state_q inside {ENT_MAIN_WAIT, ENT_EXT_WAIT} ||
      next_state_q inside {ENT_MAIN_WAIT, ENT_EXT_WAIT};
  assign slot_free = !slot_busy || got_i;

  // Read port: the head in flight first, then the prepared order, then a new one
  assign head_wants = !flush_i && ((head_state_q == ENT_MAIN_READ &&
                                    !(hold_q && head_q.handle == relink_next_q)) ||
                                   head_state_q == ENT_EXT_READ);
  assign next_wants = !flush_i && ((next_state_q == ENT_MAIN_READ &&
                                    !(hold_q && next_q.handle == relink_next_q)) ||
                                   next_state_q == ENT_EXT_READ);
  assign succ_wants = head_seek && head_succ.found && !head_hit && !head_wait &&
      !(hold_q && head_succ.handle == relink_next_q) && !head_wants && !next_wants;
  assign head_reads = slot_free && head_wants;
  assign next_reads = slot_free && next_wants;
  assign succ_want  = slot_free && succ_wants;

  always_comb begin
    read_want_o   = head_wants || next_wants || succ_wants;
    read_busy_o   = slot_busy;
    read_due_o    = slot_busy && wait_age_q >= 2'(ReadLatency);
    read_handle_o = head_succ.handle;
    if (head_state_q == ENT_MAIN_READ && head_wants) begin
      read_handle_o = head_q.handle;
    end else if (head_wants) begin
      read_handle_o = body_extension(head_q.main.body);
    end else if (next_state_q == ENT_MAIN_READ && next_wants) begin
      read_handle_o = next_q.handle;
    end else if (next_wants) begin
      read_handle_o = body_extension(next_q.main.body);
    end
  end

  // Write-back: the head, the prepared order and then the keep in order, each main record before
  // its extension. A kept iceberg leaves the keep with its last write.
  logic head_held;
  logic next_held;
  logic flush_head;
  logic flush_next;
  logic flush_keep;
  // Only the fields written back are read
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t flush_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic flush_ext;

  assign head_held = head_state_q == ENT_READY && (head_q.main_dirty || head_q.ext_dirty);
  assign next_held = next_state_q == ENT_READY && (next_q.main_dirty || next_q.ext_dirty);
  assign flush_head = head_held;
  assign flush_next = !head_held && next_held;
  assign flush_keep = !head_held && !next_held && keep_valid;
  assign flush_entry = flush_head ? head_q : flush_next ? next_q : keep_front;
  assign flush_ext = !flush_entry.main_dirty;
  assign flush_want_o = flush_i && (head_held || next_held || keep_valid);
  assign flushed_o = !head_held && !next_held && !keep_valid && !leave_valid_q;
  assign keep_drop = flush_push_i && flush_keep && (flush_ext || !keep_front.ext_dirty);

  always_comb begin
    flush_req_o    = '0;
    flush_req_o.op = STORE_WRITE;
    if (flush_ext) begin
      flush_req_o.handle  = body_extension(flush_entry.main.body);
      flush_req_o.we_body = 1'b1;
      flush_req_o.body    = order_body_t'(iceberg_ext_t'{
          display_low: flush_entry.ext_low,
          hidden_qty: flush_entry.hidden
      });
    end else begin
      flush_req_o.handle  = flush_entry.handle;
      flush_req_o.we_body = 1'b1;
      flush_req_o.body    = flush_entry.main.body;
      flush_req_o.we_prev = 1'b1;
      flush_req_o.prev    = flush_entry.main.prev;
    end
  end

  always_comb begin
    head_d        = head_q;
    next_d        = next_q;
    head_state_d  = head_state_q;
    next_state_d  = next_state_q;
    relink_d      = relink_q;
    relink_tail_d = relink_tail_q;
    relink_next_d = relink_next_q;
    hold_d        = hold_q && !writes_done_i;
    keep_take     = 1'b0;

    // Answers and pushed reads
    if (got_i) begin
      head_d       = answered(head_q, head_state_q, rsp_i, ext_in, ext_display);
      next_d       = answered(next_q, next_state_q, rsp_i, ext_in, ext_display);
      head_state_d = answered_state(head_state_q, iceberg_in);
      next_state_d = answered_state(next_state_q, iceberg_in);
    end
    if (read_push_i && head_reads) begin
      head_state_d = pushed_state(head_state_q);
      head_d       = fixed_link(head_d, head_state_q, hold_q, relink_tail_q, relink_next_q);
    end else if (read_push_i && next_reads) begin
      next_state_d = pushed_state(next_state_q);
      next_d       = fixed_link(next_d, next_state_q, hold_q, relink_tail_q, relink_next_q);
    end

    // Written back
    if (flush_push_i && flush_head) begin
      head_d.main_dirty = 1'b0;
      head_d.ext_dirty  = head_q.ext_dirty && !flush_ext;
    end
    if (flush_push_i && flush_next) begin
      next_d.main_dirty = 1'b0;
      next_d.ext_dirty  = next_q.ext_dirty && !flush_ext;
    end

    // The first head of the uncross comes from the level record
    if (head_state_q == ENT_EMPTY && level_valid_i) begin
      head_d       = to_read(level_head_i, 1'b0);
      head_state_d = ENT_MAIN_READ;
    end

    // Fill changes, which the decision makes only with the head and its successor known
    if (update_i) begin
      head_d.main.body  = body_i;
      head_d.hidden     = hidden_i;
      head_d.open       = open_i;
      head_d.shown      = smaller(head_q.peak, hidden_i);
      head_d.main_dirty = 1'b1;
      head_d.ext_dirty  = head_q.ext_dirty || (FeatIceberg &&
                                               head_q.main.body.kind == KIND_ICEBERG_MAIN);
    end
    if (pop_i) begin
      head_d       = next_d;
      head_state_d = next_state_d;
      if (move_level_i) begin
        head_d.in_next = 1'b0;
      end
      next_state_d      = ENT_EMPTY;
      next_d.main_dirty = 1'b0;
      next_d.ext_dirty  = 1'b0;
      relink_d          = 1'b0;
    end
    if (to_tail_i) begin
      relink_d      = 1'b1;
      relink_tail_d = old_tail_i;
      relink_next_d = refreshed_i;
      hold_d        = !writes_done_i;
    end

    // The order behind the head
    if (next_seek && next_succ.found && next_wait) begin
      next_state_d = ENT_EMPTY;
    end else if (next_seek && next_succ.found && next_hit) begin
      next_d         = keep_taken;
      next_d.in_next = 1'b0;
      next_state_d   = ENT_READY;
      keep_take      = 1'b1;
    end else if (next_seek && next_succ.found) begin
      next_d       = to_read(next_succ.handle, next_succ.in_next);
      next_state_d = ENT_MAIN_READ;
    end else if (next_seek && next_succ.none) begin
      next_state_d = ENT_NONE;
    end else if (head_seek && head_succ.found && head_wait) begin
      next_state_d = ENT_EMPTY;
    end else if (head_seek && head_succ.found && head_hit) begin
      next_d         = keep_taken;
      next_d.in_next = 1'b0;
      next_state_d   = ENT_READY;
      keep_take      = 1'b1;
    end else if (head_seek && head_succ.found) begin
      next_d       = to_read(head_succ.handle, head_succ.in_next);
      next_state_d = read_push_i && succ_want ? ENT_MAIN_WAIT : ENT_MAIN_READ;
      if (read_push_i && succ_want) begin
        next_d = fixed_link(next_d, ENT_MAIN_READ, hold_q, relink_tail_q, relink_next_q);
      end
    end else if (head_seek && head_succ.none) begin
      next_state_d = ENT_NONE;
    end

    if (clear_i) begin
      head_state_d = ENT_EMPTY;
      next_state_d = ENT_EMPTY;
      relink_d     = 1'b0;
      hold_d       = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_state_q <= ENT_EMPTY;
      next_state_q <= ENT_EMPTY;
      relink_q     <= 1'b0;
      hold_q       <= 1'b0;
    end else begin
      head_state_q <= head_state_d;
      next_state_q <= next_state_d;
      relink_q     <= relink_d;
      hold_q       <= hold_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_age_q <= '0;
    end else if (read_push_i) begin
      wait_age_q <= 2'd1;
    end else if (slot_busy && wait_age_q != 2'(ReadLatency)) begin
      wait_age_q <= wait_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q.in_next    <= head_d.in_next;
    head_q.link_fixed <= head_d.link_fixed;
    head_q.main_dirty <= head_d.main_dirty;
    head_q.handle     <= head_d.handle;
    head_q.main       <= head_d.main;
    head_q.open       <= head_d.open;
    next_q.in_next    <= next_d.in_next;
    next_q.link_fixed <= next_d.link_fixed;
    next_q.main_dirty <= next_d.main_dirty;
    next_q.handle     <= next_d.handle;
    next_q.main       <= next_d.main;
    next_q.open       <= next_d.open;
    relink_tail_q     <= relink_tail_d;
    relink_next_q     <= relink_next_d;
  end

  // Iceberg fields and the keep
  if (FeatIceberg) begin : g_iceberg
    entry_t keep_q[KeepDepth];
    logic [KeepPtrW-1:0] keep_read_q;
    logic [KeepPtrW-1:0] keep_write_q;
    logic [KeepPtrW:0] keep_count_q;
    logic [KeepPtrW-1:0] keep_back;
    entry_t kept;

    always_ff @(posedge clk_i) begin
      head_q.ext_dirty <= head_d.ext_dirty;
      head_q.hidden    <= head_d.hidden;
      head_q.peak      <= head_d.peak;
      head_q.shown     <= head_d.shown;
      head_q.ext_low   <= head_d.ext_low;
      next_q.ext_dirty <= next_d.ext_dirty;
      next_q.hidden    <= next_d.hidden;
      next_q.peak      <= next_d.peak;
      next_q.shown     <= next_d.shown;
      next_q.ext_low   <= next_d.ext_low;
    end

    assign keep_valid  = keep_count_q != '0;
    assign keep_full   = keep_count_q == (KeepPtrW + 1)'(KeepDepth);
    assign keep_back   = keep_write_q - 1'b1;
    assign keep_front  = keep_q[keep_read_q];
    assign keep_room_o = !keep_full;

    // A refresh behind the kept tail in the cycle that takes the tail from the keep sets the link
    // only in the keep, after the copy has left, so we pass the new link to the copy taken.
    always_comb begin
      keep_taken = keep_front;
      if (to_tail_i && keep_front.handle == old_tail_i) begin
        keep_taken.main.next = refreshed_i;
      end
    end

    // The refreshed head as it enters the keep, with the quantities of its fill and the old tail
    // as its previous order
    always_comb begin
      kept                 = leave_q;
      kept.main.body       = body_i;
      kept.hidden          = hidden_i;
      kept.open            = open_i;
      kept.shown           = smaller(leave_q.peak, hidden_i);
      kept.main_dirty      = 1'b1;
      kept.ext_dirty       = 1'b1;
      kept.in_next         = 1'b0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        leave_valid_q <= 1'b0;
        keep_read_q   <= '0;
        keep_write_q  <= '0;
        keep_count_q  <= '0;
      end else if (clear_i) begin
        leave_valid_q <= 1'b0;
        keep_read_q   <= '0;
        keep_write_q  <= '0;
        keep_count_q  <= '0;
      end else begin
        leave_valid_q <= keep_i;
        if (leave_valid_q) begin
          keep_write_q <= keep_write_q + 1'b1;
        end
        if (keep_take || keep_drop) begin
          keep_read_q <= keep_read_q + 1'b1;
        end
        keep_count_q <= keep_count_q + (KeepPtrW + 1)'(leave_valid_q) -
            (KeepPtrW + 1)'(keep_take || keep_drop);
      end
    end

    // A refresh behind the last kept iceberg links it to the new tail in our copy as well
    always_ff @(posedge clk_i) begin
      if (keep_i) begin
        leave_q           <= head_q;
        leave_q.main.prev <= old_tail_i;
      end
      if (to_tail_i && keep_valid && keep_q[keep_back].handle == old_tail_i) begin
        keep_q[keep_back].main.next <= refreshed_i;
      end
      if (flush_push_i && flush_keep && !flush_ext) begin
        keep_q[keep_read_q].main_dirty <= 1'b0;
      end
      if (leave_valid_q) begin
        keep_q[keep_write_q] <= kept;
      end
    end

    `AME_ASSERT(KeepWithRoom_A, keep_i |-> !keep_full && to_tail_i, clk_i, rst_ni)
    `AME_ASSERT(KeepTakeHeld_A, keep_take |-> keep_valid, clk_i, rst_ni)
    `AME_ASSERT(KeepTakeNotFlushed_A, !(keep_take && keep_drop), clk_i, rst_ni)
    `AME_ASSERT(KeepCount_A, keep_count_q <= (KeepPtrW + 1)'(KeepDepth), clk_i, rst_ni)
    `AME_COVER(KeepTaken_C, keep_take, clk_i, rst_ni)
    `AME_COVER(KeepFull_C, to_tail_i && keep_full, clk_i, rst_ni)
  end else begin : g_no_iceberg
    assign head_q.ext_dirty = 1'b0;
    assign head_q.hidden    = '0;
    assign head_q.peak      = '0;
    assign head_q.shown     = '0;
    assign head_q.ext_low   = '0;
    assign next_q.ext_dirty = 1'b0;
    assign next_q.hidden    = '0;
    assign next_q.peak      = '0;
    assign next_q.shown     = '0;
    assign next_q.ext_low   = '0;
    assign keep_valid       = 1'b0;
    assign keep_full        = 1'b1;
    assign keep_front       = '0;
    assign keep_taken       = '0;
    assign keep_room_o      = 1'b0;
    assign leave_valid_q    = 1'b0;
    assign leave_q          = '0;
  end

  assign ready_o       = head_state_q == ENT_READY;
  // The order behind the head counts as known once its read is on its way, so that a head never
  // leaves before the read of its successor has gone out
  assign next_known_o  = !(next_state_q inside {ENT_EMPTY, ENT_MAIN_READ, ENT_EXT_READ});
  assign next_handle_o = next_q.handle;
  assign head_o        = head_q.main;
  assign hidden_o      = head_q.hidden;
  assign shown_o       = head_q.shown;
  assign open_o        = head_q.open;
  assign ext_low_o     = head_q.ext_low;

  `AME_ASSERT(
      OneInFlight_A,
      !(head_state_q inside {ENT_MAIN_WAIT, ENT_EXT_WAIT} && next_state_q inside {ENT_MAIN_WAIT, ENT_EXT_WAIT}),
      clk_i, rst_ni)
  `AME_ASSERT(PushWithSlotFree_A, read_push_i |-> slot_free, clk_i, rst_ni)
  `AME_ASSERT(PushWhenWanted_A, read_push_i |-> read_want_o, clk_i, rst_ni)
  `AME_ASSERT(PopWithSuccessor_A, pop_i |-> ready_o && next_known_o, clk_i, rst_ni)
  `AME_ASSERT(ReadHandleKnown_A, read_want_o |-> !$isunknown(read_handle_o), clk_i, rst_ni)
  `AME_ASSERT(FlushWhenWanted_A, flush_push_i |-> flush_want_o, clk_i, rst_ni)
  `AME_ASSERT(NoReadInFlush_A, !(flush_i && read_push_i), clk_i, rst_ni)

endmodule
