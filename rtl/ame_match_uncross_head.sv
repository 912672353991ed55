// Head order and prefetched next order of one side of the uncross.
//
// We keep the side's head order ready for the fill decision and read the order behind it ahead of
// time: the next one in the level, or the head of the next level once the head is the level's last
// order. An iceberg is read as its main record and then its extension, which sits behind it. One
// read is in flight at a time, so one store capture slot serves the side.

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

    // Head as the fill decision sees it
    output logic                            ready_o,
    output logic                            next_known_o,
    output handle_t                         next_handle_o,
    output store_rsp_t                      head_o,
    output qty_t                            hidden_o,
    output qty_t                            shown_o,
    output qty_t                            open_o,
    output logic       [ExtDisplayLowW-1:0] ext_low_o,

    // Changes from the fill: the head leaves (done, or refreshed to the tail), or stays with new
    // quantities, and the level moves on when it is gone
    input logic        pop_i,
    input logic        move_level_i,
    input logic        to_tail_i,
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
    handle_t                   handle;
    store_rsp_t                main;
    qty_t                      hidden;
    qty_t                      peak;
    qty_t                      shown;
    qty_t                      open;
    logic [ExtDisplayLowW-1:0] ext_low;
    handle_t                   ext_next;
  } entry_t;

  entry_state_e head_state_q, head_state_d;
  entry_state_e next_state_q, next_state_d;
  entry_t head_q, head_d;
  entry_t next_q, next_d;

  // A head that was the level's tail when an iceberg moved behind it has a stale next link in
  // its copy, because the link write came after its read, so its successor is taken from the
  // relink registers instead. Reads of the side then wait until the fill's writes have gone out,
  // so that every later copy is fresh.
  logic relink_q, relink_d;
  handle_t relink_tail_q, relink_tail_d;
  handle_t relink_next_q, relink_next_d;
  logic hold_q, hold_d;

  // Store answer of the entry in flight
  iceberg_ext_t ext_in;
  qty_t         ext_display;
  logic         iceberg_in;

  assign ext_in      = iceberg_ext_t'(rsp_i.body);
  assign ext_display = {rsp_i.prev[ExtDisplayHighW-1:0], ext_in.display_low};
  assign iceberg_in  = FeatIceberg && rsp_i.body.kind == KIND_ICEBERG_MAIN;

  function automatic entry_t answered(entry_t entry, entry_state_e state, store_rsp_t rsp,
                                      iceberg_ext_t ext, qty_t display);
    entry_t result;
    result = entry;
    if (state == ENT_MAIN_WAIT) begin
      result.main = rsp;
      result.open = rsp.body.display_qty;
    end
    if (state == ENT_EXT_WAIT) begin
      result.ext_next = rsp.next;
      result.ext_low  = ext.display_low;
      result.hidden   = ext.hidden_qty;
      result.peak     = display;
      result.shown    = display <= ext.hidden_qty ? display : ext.hidden_qty;
      result.open     = entry.main.body.display_qty + ext.hidden_qty;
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

  // The order behind the head. When the head leaves in this cycle, the prepared order becomes the
  // head and we look for the order behind it at once. Its read goes out from the next cycle, so
  // that the store port of the decision cycle is left to the fill's own requests.
  typedef struct packed {
    logic    found;
    logic    none;
    logic    in_next;
    handle_t handle;
  } succ_t;

  // Only the links, kind and level of the entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic succ_t successor(
      entry_t base, logic moving, handle_t level_tail, handle_t next_tail, logic beyond_valid,
      logic beyond_ok, handle_t beyond_head, logic after_valid, logic after_ok, handle_t after_head,
      logic relink, handle_t relink_tail, handle_t relink_next, logic ready);
    succ_t   result;
    logic    iceberg;
    handle_t last;
    handle_t tail;
    logic    valid;
    logic    ok;
    handle_t head;
    iceberg = FeatIceberg && base.main.body.kind == KIND_ICEBERG_MAIN;
    last = iceberg ? base.main.next : base.handle;
    tail = base.in_next ? next_tail : level_tail;
    valid = base.in_next ? after_valid : beyond_valid;
    ok = base.in_next ? after_ok : beyond_ok;
    head = base.in_next ? after_head : beyond_head;
    result = '{
        found: 1'b0,
        none: 1'b0,
        in_next: 1'b0,
        handle: iceberg ? base.ext_next : base.main.next
    };
    // Before its record is back, an order is known to end the level when its own handle is the
    // tail, because an iceberg's tail is its extension.
    if (!ready) begin
      last = base.handle;
    end
    if (relink && last == relink_tail) begin
      result.found  = 1'b1;
      result.handle = relink_next;
    end else if (last != tail) begin
      result.found = ready;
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
  logic  head_wants;
  logic  next_wants;
  logic  succ_wants;
  logic  succ_want;
  logic  head_reads;
  logic  next_reads;

  assign head_succ = successor(
      head_q,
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
      relink_next_q,
      head_state_q == ENT_READY
  );
  assign next_succ = successor(
      next_q,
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
      refreshed_i,
      next_state_q == ENT_READY
  );
  assign head_seek = head_state_q inside {ENT_MAIN_READ, ENT_MAIN_WAIT, ENT_EXT_READ, ENT_EXT_WAIT,
                                          ENT_READY} && next_state_q == ENT_EMPTY;
  assign next_seek = pop_i && next_state_q inside {ENT_MAIN_READ, ENT_MAIN_WAIT, ENT_EXT_READ,
                                                   ENT_EXT_WAIT, ENT_READY};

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
  assign head_wants = (head_state_q == ENT_MAIN_READ && !hold_q) || head_state_q == ENT_EXT_READ;
  assign next_wants = (next_state_q == ENT_MAIN_READ && !hold_q) || next_state_q == ENT_EXT_READ;
  assign succ_wants = head_seek && head_succ.found && !hold_q && !head_wants && !next_wants;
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
      read_handle_o = head_q.main.next;
    end else if (next_state_q == ENT_MAIN_READ && next_wants) begin
      read_handle_o = next_q.handle;
    end else if (next_wants) begin
      read_handle_o = next_q.main.next;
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

    // Answers and pushed reads
    if (got_i) begin
      head_d       = answered(head_q, head_state_q, rsp_i, ext_in, ext_display);
      next_d       = answered(next_q, next_state_q, rsp_i, ext_in, ext_display);
      head_state_d = answered_state(head_state_q, iceberg_in);
      next_state_d = answered_state(next_state_q, iceberg_in);
    end
    if (read_push_i && head_reads) begin
      head_state_d = pushed_state(head_state_q);
    end else if (read_push_i && next_reads) begin
      next_state_d = pushed_state(next_state_q);
    end

    // The first head of the uncross comes from the level record
    if (head_state_q == ENT_EMPTY && level_valid_i) begin
      head_d       = to_read(level_head_i, 1'b0);
      head_state_d = ENT_MAIN_READ;
    end

    // Fill changes, which the decision makes only with the head and its successor known
    if (update_i) begin
      head_d.main.body = body_i;
      head_d.hidden    = hidden_i;
      head_d.open      = open_i;
      head_d.shown     = head_q.peak <= hidden_i ? head_q.peak : hidden_i;
    end
    if (pop_i) begin
      head_d       = next_d;
      head_state_d = next_state_d;
      if (move_level_i) begin
        head_d.in_next = 1'b0;
      end
      next_state_d = ENT_EMPTY;
      relink_d     = 1'b0;
    end
    if (to_tail_i) begin
      relink_d      = 1'b1;
      relink_tail_d = old_tail_i;
      relink_next_d = refreshed_i;
      hold_d        = !writes_done_i;
    end

    // The order behind the head
    if (next_seek && next_succ.found) begin
      next_d       = to_read(next_succ.handle, next_succ.in_next);
      next_state_d = ENT_MAIN_READ;
    end else if (next_seek && next_succ.none) begin
      next_state_d = ENT_NONE;
    end else if (head_seek && head_succ.found) begin
      next_d       = to_read(head_succ.handle, head_succ.in_next);
      next_state_d = read_push_i && succ_want ? ENT_MAIN_WAIT : ENT_MAIN_READ;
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
    head_q.in_next <= head_d.in_next;
    head_q.handle  <= head_d.handle;
    head_q.main    <= head_d.main;
    head_q.open    <= head_d.open;
    next_q.in_next <= next_d.in_next;
    next_q.handle  <= next_d.handle;
    next_q.main    <= next_d.main;
    next_q.open    <= next_d.open;
    relink_tail_q  <= relink_tail_d;
    relink_next_q  <= relink_next_d;
  end

  // Iceberg fields
  if (FeatIceberg) begin : g_iceberg
    always_ff @(posedge clk_i) begin
      head_q.hidden   <= head_d.hidden;
      head_q.peak     <= head_d.peak;
      head_q.shown    <= head_d.shown;
      head_q.ext_low  <= head_d.ext_low;
      head_q.ext_next <= head_d.ext_next;
      next_q.hidden   <= next_d.hidden;
      next_q.peak     <= next_d.peak;
      next_q.shown    <= next_d.shown;
      next_q.ext_low  <= next_d.ext_low;
      next_q.ext_next <= next_d.ext_next;
    end
  end else begin : g_no_iceberg
    assign head_q.hidden   = '0;
    assign head_q.peak     = '0;
    assign head_q.shown    = '0;
    assign head_q.ext_low  = '0;
    assign head_q.ext_next = '0;
    assign next_q.hidden   = '0;
    assign next_q.peak     = '0;
    assign next_q.shown    = '0;
    assign next_q.ext_low  = '0;
    assign next_q.ext_next = '0;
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

endmodule
