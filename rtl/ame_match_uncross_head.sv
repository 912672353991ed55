// Head order of one side of the uncross, with the two orders behind it read ahead.
//
// We keep a chain of three entries in level order: the head, which the fill decision sees, the
// next order and the one after it. The chain runs on through the current level, the next one and
// the one the walk offers behind it, and an iceberg's main record names both the order behind it
// and its extension, so with two reads out on the side's capture slot both can be read at once.
// Icebergs refreshed to the tail wait in a small keep until the chain comes round to them again,
// and the records we hold are written back only at the end of the uncross, so a fill that leaves
// its heads in place writes nothing.

`include "ame_assert.svh"

module ame_match_uncross_head
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Levels of the side: the current one, with its working tail, the two behind it, and the one
    // the walk offers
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
    input handle_t after_tail_i,
    input logic    walk_valid_i,
    input logic    walk_ok_i,
    input handle_t walk_head_i,
    input handle_t walk_tail_i,

    // Store reads, with the capture slot's answer shown in the cycle it arrives. The read wanted
    // and its handle come from the registers alone, as if the slot had room. read_busy_o says
    // that the slot has room only with an answer in this cycle, and read_due_o that the oldest
    // answer is expected in this cycle.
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

    // Head as the fill decision sees it. next_known_o says that the order behind the head is
    // settled and the read of the one after it out, and next_sure_o that this read has been out
    // for a cycle already, so that even an iceberg there is ready for the fill after the next.
    output logic                            ready_o,
    output logic                            next_known_o,
    output logic                            next_sure_o,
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
    ENT_READY,
    ENT_KEEP
  } entry_state_e;

  // level counts the levels behind the current one: 0 for the current level, 1 for the next
  typedef struct packed {
    logic [1:0]                level;
    logic                      aged;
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

  // A read out, in the order the store answers. A stale read was out when the uncross ended.
  typedef struct packed {
    logic       stale;
    logic       ext;
    logic [1:0] index;
  } read_t;

  localparam int unsigned Depth = 3;
  localparam int unsigned Reads = 2;
  localparam int unsigned KeepDepth = 4;
  localparam int unsigned KeepPtrW = $clog2(KeepDepth);

  // A read is answered ReadLatency cycles after its push when the store takes it at once
  localparam int unsigned ReadLatency = 3;

  entry_state_e state_q[Depth], state_d[Depth];
  entry_t entry_q[Depth], entry_d[Depth];
  read_t read_q[Reads], read_d[Reads];
  logic [1:0] reads_q, reads_d;
  logic [1:0] age_q[Reads];

  // After a refresh to the tail, until the fill's link write has gone out, a read of the old tail
  // takes the new link from these registers, and a read of the refreshed iceberg, which the issue
  // unit rewrites when the keep is full, waits.
  logic hold_q, hold_d;
  handle_t relink_tail_q, relink_tail_d;
  handle_t relink_next_q, relink_next_d;

  // Kept icebergs, in refresh order, and the one leaving the head for the keep
  logic keep_valid;
  logic keep_full;
  entry_t keep_front;
  logic keep_take;
  logic keep_drop;
  logic leave_valid_q;
  entry_t leave_q;

  // Store answer
  iceberg_ext_t ext_in;
  qty_t ext_display;
  logic iceberg_in;
  logic arrive;
  logic arrive_live;

  assign ext_in      = iceberg_ext_t'(rsp_i.body);
  assign ext_display = {rsp_i.prev[ExtDisplayHighW-1:0], ext_in.display_low};
  assign iceberg_in  = FeatIceberg && rsp_i.body.kind == KIND_ICEBERG_MAIN;
  assign arrive      = reads_q != '0 && got_i;
  assign arrive_live = arrive && !read_q[0].stale;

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

  function automatic entry_t to_read(handle_t handle, logic [1:0] level);
    entry_t result;
    result        = '0;
    result.handle = handle;
    result.level  = level;
    return result;
  endfunction

  // A main record read while the link write behind an old tail is still on its way would come
  // back with the old next link, so we note the new link at the push and keep it over the answer
  function automatic entry_t fixed_link(entry_t entry, logic hold, handle_t tail,
                                        handle_t refreshed);
    entry_t result;
    result = entry;
    if (hold && entry.handle == tail) begin
      result.link_fixed = 1'b1;
      result.main.next  = refreshed;
    end
    return result;
  endfunction

  function automatic logic main_known(entry_state_e state);
    return state inside {ENT_EXT_READ, ENT_EXT_WAIT, ENT_READY};
  endfunction

  // Levels the chain may stand in, counted from the current one. The level after a missing one
  // is missing too, and the walk offers the first missing one.
  localparam int unsigned Levels = 4;

  typedef struct packed {
    logic [Levels-1:0] valid;
    handle_t [Levels-1:0] tail;
    logic [Levels-1:0] beyond_valid;
    logic [Levels-1:0] beyond_ok;
    handle_t [Levels-1:0] beyond_head;
  } levels_t;

  function automatic levels_t levels(
      logic level_valid, handle_t level_tail, logic next_valid, logic next_ok, handle_t next_head,
      handle_t next_tail, logic after_valid, logic after_ok, handle_t after_head,
      handle_t after_tail, logic walk_valid, logic walk_ok, handle_t walk_head, handle_t walk_tail);
    levels_t result;
    result                 = '0;
    result.valid[0]        = level_valid;
    result.tail[0]         = level_tail;
    result.valid[1]        = next_valid || walk_valid;
    result.tail[1]         = next_valid ? next_tail : walk_tail;
    result.valid[2]        = next_valid && (after_valid || walk_valid);
    result.tail[2]         = after_valid ? after_tail : walk_tail;
    result.beyond_valid[0] = result.valid[1];
    result.beyond_ok[0]    = next_valid ? next_ok : walk_ok;
    result.beyond_head[0]  = next_valid ? next_head : walk_head;
    result.beyond_valid[1] = result.valid[2];
    result.beyond_ok[1]    = after_valid ? after_ok : walk_ok;
    result.beyond_head[1]  = after_valid ? after_head : walk_head;
    result.beyond_valid[2] = next_valid && after_valid && walk_valid;
    result.beyond_ok[2]    = walk_ok;
    result.beyond_head[2]  = walk_head;
    return result;
  endfunction

  // The order behind the last entry of the chain: the next one in its level, or the head of the
  // level behind once it is its level's tail. None is found past the last crossing level.
  typedef struct packed {
    logic       found;
    logic       none;
    logic       linked;
    logic [1:0] level;
    handle_t    handle;
  } succ_t;

  // Only the links, the handle and the level of the entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic succ_t successor(entry_t entry, entry_state_e state, levels_t view);
    succ_t result;
    result = '{
        found: 1'b0,
        none: 1'b0,
        linked: 1'b1,
        level: entry.level,
        handle: entry.main.next
    };
    if (state inside {ENT_EMPTY, ENT_NONE} || !view.valid[entry.level]) begin
      // nothing to follow yet
    end else if (entry.handle != view.tail[entry.level]) begin
      result.found = main_known(state);
    end else if (view.beyond_valid[entry.level]) begin
      result.found  = view.beyond_ok[entry.level];
      result.none   = !view.beyond_ok[entry.level];
      result.linked = 1'b0;
      result.level  = entry.level + 1'b1;
      result.handle = view.beyond_head[entry.level];
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [1:0] front;
  logic chain_full;
  // Only the links, the handle and the level of the entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t front_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_state_e front_state;
  succ_t succ;
  // Only whether it is found and linked, and its handle, decide the read at once
  /* verilator lint_off UNUSEDSIGNAL */
  succ_t succ_early;
  /* verilator lint_on UNUSEDSIGNAL */
  logic seek;
  logic succ_hit;
  logic succ_wait;
  logic succ_held;

  always_comb begin
    front = '0;
    for (int i = 1; i < Depth; i++) begin
      if (state_q[i] != ENT_EMPTY) begin
        front = 2'(i);
      end
    end
  end

  assign chain_full = state_q[Depth-1] != ENT_EMPTY;
  assign front_entry = entry_q[front];
  assign front_state = state_q[front];

  // The walk's level arrives late in the cycle, so a successor found only with it is read from
  // the next cycle. The one found from our registers alone may be read at once.
  assign succ = successor(
      front_entry,
      front_state,
      levels(
          level_valid_i,
          level_tail_i,
          next_valid_i,
          next_ok_i,
          next_head_i,
          next_tail_i,
          after_valid_i,
          after_ok_i,
          after_head_i,
          after_tail_i,
          walk_valid_i,
          walk_ok_i,
          walk_head_i,
          walk_tail_i)
  );
  assign succ_early = successor(
      front_entry,
      front_state,
      levels(
          level_valid_i,
          level_tail_i,
          next_valid_i,
          next_ok_i,
          next_head_i,
          next_tail_i,
          after_valid_i,
          after_ok_i,
          after_head_i,
          after_tail_i,
          1'b0,
          1'b0,
          '0,
          '0)
  );

  // A successor that is the front of the keep comes from there, and one on its way into the keep
  // is waited for. A full chain takes the successor only when the head leaves, and then reads it
  // from the next cycle, so that the store port's choice does not wait for the fill decision.
  assign seek = !flush_i && (!chain_full || pop_i);
  assign succ_hit = keep_valid && succ.linked && succ.handle == keep_front.handle;
  assign succ_wait = leave_valid_q && succ.linked && succ.handle == leave_q.handle;
  assign succ_held = hold_q && succ_early.handle == relink_next_q;

  // Read port: the head first, then the main records along the chain, the order behind it and
  // the extensions last. An iceberg's main record names both the order behind it and its
  // extension, and both reads go from our registers a cycle after it arrives, so the next main
  // record goes first to keep a hop along the level at four cycles.
  logic [Depth-1:0] main_wants;
  logic [Depth-1:0] ext_wants;
  logic [1:0] want_index;
  logic entry_want;
  logic succ_first;
  logic succ_wants;
  logic slot_room;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      main_wants[i] = !flush_i && state_q[i] == ENT_MAIN_READ &&
          !(hold_q && entry_q[i].handle == relink_next_q);
      ext_wants[i] = !flush_i && state_q[i] == ENT_EXT_READ;
    end
    want_index = '0;
    for (int i = Depth - 1; i >= 1; i--) begin
      if (ext_wants[i]) begin
        want_index = 2'(i);
      end
    end
    for (int i = Depth - 1; i >= 1; i--) begin
      if (main_wants[i]) begin
        want_index = 2'(i);
      end
    end
    if (main_wants[0] || ext_wants[0]) begin
      want_index = '0;
    end
  end

  assign succ_wants = !flush_i && !chain_full && succ_early.found && !succ_held &&
      !(keep_valid && succ_early.linked && succ_early.handle == keep_front.handle) &&
      !(leave_valid_q && succ_early.linked && succ_early.handle == leave_q.handle);
  assign succ_first = succ_wants && !main_wants[0] && !ext_wants[0] && main_wants[Depth-1:1] == '0;
  assign entry_want = (main_wants | ext_wants) != '0 && !succ_first;
  assign slot_room = reads_q < 2'(Reads) || arrive;

  always_comb begin
    read_want_o   = entry_want || succ_wants;
    read_busy_o   = reads_q == 2'(Reads);
    read_due_o    = reads_q == 2'(Reads) && age_q[0] >= 2'(ReadLatency);
    read_handle_o = succ_early.handle;
    if (entry_want && state_q[want_index] == ENT_MAIN_READ) begin
      read_handle_o = entry_q[want_index].handle;
    end else if (entry_want) begin
      read_handle_o = body_extension(entry_q[want_index].main.body);
    end
  end

  // Write-back: the chain from the head and then the keep in order, each main record before its
  // extension. A kept iceberg leaves the keep with its last write.
  logic [Depth-1:0] held;
  logic [1:0] flush_index;
  logic flush_chain;
  logic flush_keep;
  // Only the fields written back are read
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t flush_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic flush_ext;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      held[i] = state_q[i] == ENT_READY && (entry_q[i].main_dirty || entry_q[i].ext_dirty);
    end
    flush_index = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (held[i]) begin
        flush_index = 2'(i);
      end
    end
  end

  assign flush_chain = held != '0;
  assign flush_keep = !flush_chain && keep_valid;
  assign flush_entry = flush_chain ? entry_q[flush_index] : keep_front;
  assign flush_ext = !flush_entry.main_dirty;
  assign flush_want_o = flush_i && (flush_chain || keep_valid);
  assign flushed_o = !flush_chain && !keep_valid && !leave_valid_q;
  assign keep_drop = flush_push_i && flush_keep && (flush_ext || !keep_front.ext_dirty);

  always_comb begin
    flush_req_o    = '0;
    flush_req_o.op = STORE_WRITE;
    if (flush_ext) begin
      flush_req_o.handle = body_extension(flush_entry.main.body);
      flush_req_o.we_body = 1'b1;
      flush_req_o.body = order_body_t'(iceberg_ext_t
'{display_low: flush_entry.ext_low, hidden_qty: flush_entry.hidden}
      );
    end else begin
      flush_req_o.handle  = flush_entry.handle;
      flush_req_o.we_body = 1'b1;
      flush_req_o.body    = flush_entry.main.body;
      flush_req_o.we_prev = 1'b1;
      flush_req_o.prev    = flush_entry.main.prev;
    end
  end

  // Chain update, with the answer first, then the fill's changes and the order behind the chain,
  // and the head's leave last
  entry_state_e added_state[Depth+1];
  entry_t added[Depth+1];
  logic inserted;
  logic [1:0] insert_index;
  entry_state_e lost_state;
  logic lost_dirty;
  logic held_take;
  logic [1:0] push_index;
  logic push_ext;
  logic push_slot;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      added_state[i] = state_q[i];
      added[i]       = entry_q[i];
      added[i].aged  = state_q[i] == ENT_MAIN_WAIT;
    end
    added_state[Depth] = ENT_EMPTY;
    added[Depth]       = '0;
    hold_d             = hold_q && !writes_done_i;
    relink_tail_d      = relink_tail_q;
    relink_next_d      = relink_next_q;
    keep_take          = 1'b0;
    held_take          = 1'b0;
    inserted           = 1'b0;
    insert_index       = '0;
    lost_state         = ENT_EMPTY;
    lost_dirty         = 1'b0;

    // Answer of the oldest read
    if (arrive_live) begin
      added[read_q[0].index] =
          answered(entry_q[read_q[0].index], state_q[read_q[0].index], rsp_i, ext_in, ext_display);
      added_state[read_q[0].index] = answered_state(state_q[read_q[0].index], iceberg_in);
    end

    // Read pushed
    push_index = entry_want ? want_index : front + 1'b1;
    push_ext   = entry_want && state_q[want_index] == ENT_EXT_READ;

    // Written back
    if (flush_push_i && flush_chain) begin
      added[flush_index].main_dirty = 1'b0;
      added[flush_index].ext_dirty  = entry_q[flush_index].ext_dirty && !flush_ext;
    end

    // The first head of the uncross comes from the level record
    if (state_q[0] == ENT_EMPTY && level_valid_i) begin
      added[0]       = to_read(level_head_i, '0);
      added_state[0] = ENT_MAIN_READ;
    end

    // Fill changes, which the decision makes only with the head and the order behind it known
    if (update_i) begin
      added[0].main.body = body_i;
      added[0].hidden = hidden_i;
      added[0].open = open_i;
      added[0].shown = smaller(entry_q[0].peak, hidden_i);
      added[0].main_dirty = 1'b1;
      added[0].ext_dirty  = entry_q[0].ext_dirty || (FeatIceberg &&
                                                      entry_q[0].main.body.kind == KIND_ICEBERG_MAIN);
    end

    // A refreshed iceberg waiting in the chain behind the old tail comes from the keep
    for (int i = 1; i < Depth; i++) begin
      if (!held_take && state_q[i] == ENT_KEEP && keep_valid &&
          keep_front.handle == entry_q[i].handle) begin
        added[i]       = keep_front;
        added[i].level = entry_q[i].level;
        added_state[i] = ENT_READY;
        held_take      = 1'b1;
        keep_take      = 1'b1;
      end
    end

    // The order behind the chain
    if (seek && succ.found && (succ_wait || (succ_hit && held_take))) begin
      // waits for the keep
    end else if (seek && succ.found && succ_hit) begin
      added[front+1'b1]       = keep_front;
      added[front+1'b1].level = succ.level;
      added_state[front+1'b1] = ENT_READY;
      keep_take               = 1'b1;
    end else if (seek && succ.found) begin
      added[front+1'b1]       = to_read(succ.handle, succ.level);
      added_state[front+1'b1] = ENT_MAIN_READ;
    end else if (seek && succ.none) begin
      added_state[front+1'b1] = ENT_NONE;
    end

    if (read_push_i) begin
      added_state[push_index] = push_ext ? ENT_EXT_WAIT : ENT_MAIN_WAIT;
      if (!push_ext) begin
        added[push_index] = fixed_link(added[push_index], hold_q, relink_tail_q, relink_next_q);
      end
    end

    // A refresh to the tail puts the head behind the old tail, and every copy of the old tail takes
    // the new link, also one taken from the keep in this cycle, which leaves before the keep's own
    // copy is linked. When the chain holds the old tail, the refreshed iceberg goes in right
    // behind it, to be taken from the keep, or read once its writes are out when the keep is
    // full. What the chain found beyond the old tail stays, now behind the new tail.
    if (to_tail_i) begin
      for (int i = 1; i <= Depth; i++) begin
        if (!(added_state[i] inside {ENT_EMPTY, ENT_NONE}) && added[i].handle == old_tail_i) begin
          added[i].link_fixed = 1'b1;
          added[i].main.next  = refreshed_i;
          if (i < Depth) begin
            inserted     = 1'b1;
            insert_index = 2'(i + 1);
          end
        end
      end
      if (inserted) begin
        lost_state = added_state[Depth];
        lost_dirty = added[Depth].main_dirty || added[Depth].ext_dirty;
        for (int i = Depth; i >= 2; i--) begin
          if (i > int'(insert_index)) begin
            added[i]       = added[i-1];
            added_state[i] = added_state[i-1];
          end
        end
        added[insert_index]       = to_read(refreshed_i, '0);
        added_state[insert_index] = keep_i ? ENT_KEEP : ENT_MAIN_READ;
      end
      relink_tail_d = old_tail_i;
      relink_next_d = refreshed_i;
      hold_d        = 1'b1;
    end

    // The head leaves, and the levels count from the new current one when the level moves on
    for (int i = 0; i < Depth; i++) begin
      state_d[i] = pop_i ? added_state[i+1] : added_state[i];
      entry_d[i] = pop_i ? added[i+1] : added[i];
      if (move_level_i && entry_d[i].level != '0) begin
        entry_d[i].level = entry_d[i].level - 1'b1;
      end
    end

    if (clear_i) begin
      for (int i = 0; i < Depth; i++) begin
        state_d[i] = ENT_EMPTY;
      end
      hold_d = 1'b0;
    end
  end

  // Reads out: the answer leaves the front, and a push goes in behind. A read of the head is
  // never out when the head leaves.
  assign push_slot = reads_q[1] || (reads_q[0] && !arrive);

  always_comb begin
    read_d  = read_q;
    reads_d = reads_q;
    if (arrive) begin
      read_d[0] = read_q[1];
      reads_d   = reads_q - 1'b1;
    end
    for (int r = 0; r < Reads; r++) begin
      if (inserted && read_d[r].index >= insert_index) begin
        read_d[r].index = read_d[r].index + 1'b1;
      end
      if (pop_i && read_d[r].index != '0) begin
        read_d[r].index = read_d[r].index - 1'b1;
      end
    end
    if (read_push_i) begin
      read_d[push_slot] = '{
          stale: 1'b0,
          ext: push_ext,
          index: push_index + 2'(inserted && push_index >= insert_index) - 2'(pop_i)
      };
      reads_d = reads_d + 1'b1;
    end
    if (clear_i) begin
      for (int r = 0; r < Reads; r++) begin
        read_d[r].stale = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) begin
        state_q[i] <= ENT_EMPTY;
      end
      reads_q <= '0;
      hold_q  <= 1'b0;
      for (int r = 0; r < Reads; r++) begin
        age_q[r] <= '0;
      end
    end else begin
      state_q <= state_d;
      reads_q <= reads_d;
      hold_q  <= hold_d;

      // Cycles since each read out was pushed, up to its due cycle
      for (int r = 0; r < Reads; r++) begin
        age_q[r] <= age_q[r] == 2'(ReadLatency) ? age_q[r] : age_q[r] + 1'b1;
      end
      if (arrive) begin
        age_q[0] <= age_q[1] == 2'(ReadLatency) ? age_q[1] : age_q[1] + 1'b1;
      end
      if (read_push_i) begin
        age_q[push_slot] <= 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_q        <= read_d;
    relink_tail_q <= relink_tail_d;
    relink_next_q <= relink_next_d;
    for (int i = 0; i < Depth; i++) begin
      entry_q[i].level      <= entry_d[i].level;
      entry_q[i].aged       <= entry_d[i].aged;
      entry_q[i].link_fixed <= entry_d[i].link_fixed;
      entry_q[i].main_dirty <= entry_d[i].main_dirty;
      entry_q[i].handle     <= entry_d[i].handle;
      entry_q[i].main       <= entry_d[i].main;
      entry_q[i].open       <= entry_d[i].open;
    end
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
      for (int i = 0; i < Depth; i++) begin
        entry_q[i].ext_dirty <= entry_d[i].ext_dirty;
        entry_q[i].hidden    <= entry_d[i].hidden;
        entry_q[i].peak      <= entry_d[i].peak;
        entry_q[i].shown     <= entry_d[i].shown;
        entry_q[i].ext_low   <= entry_d[i].ext_low;
      end
    end

    assign keep_valid  = keep_count_q != '0;
    assign keep_full   = keep_count_q == (KeepPtrW + 1)'(KeepDepth);
    assign keep_back   = keep_write_q - 1'b1;
    assign keep_front  = keep_q[keep_read_q];
    assign keep_room_o = !keep_full;

    // The refreshed head as it enters the keep, with the quantities of its fill and the old tail
    // as its previous order
    always_comb begin
      kept            = leave_q;
      kept.main.body  = body_i;
      kept.hidden     = hidden_i;
      kept.open       = open_i;
      kept.shown      = smaller(leave_q.peak, hidden_i);
      kept.main_dirty = 1'b1;
      kept.ext_dirty  = 1'b1;
      kept.level      = '0;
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
        leave_q           <= entry_q[0];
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
    for (genvar i = 0; i < Depth; i++) begin : g_entry
      assign entry_q[i].ext_dirty = 1'b0;
      assign entry_q[i].hidden    = '0;
      assign entry_q[i].peak      = '0;
      assign entry_q[i].shown     = '0;
      assign entry_q[i].ext_low   = '0;
    end
    assign keep_valid    = 1'b0;
    assign keep_full     = 1'b1;
    assign keep_front    = '0;
    assign keep_room_o   = 1'b0;
    assign leave_valid_q = 1'b0;
    assign leave_q       = '0;
  end

  // The order behind the head is settled once its kind is known and its last read is out, so
  // that it is ready within the 4 cycles of a fill. The order after it has its first read out,
  // or has had it out for a cycle, which leaves time for an iceberg's two reads behind it.
  logic next_settled;
  logic after_out;
  logic after_aged;

  assign next_settled = state_q[1] inside {ENT_EXT_WAIT, ENT_READY, ENT_NONE};
  assign after_out = state_q[1] == ENT_NONE || !(state_q[2] inside {ENT_EMPTY, ENT_MAIN_READ});
  assign after_aged = state_q[1] == ENT_NONE || state_q[2] inside {ENT_NONE, ENT_EXT_READ,
      ENT_EXT_WAIT, ENT_READY, ENT_KEEP} || (state_q[2] == ENT_MAIN_WAIT && entry_q[2].aged);

  assign ready_o = state_q[0] == ENT_READY;
  assign next_known_o = next_settled && after_out;
  assign next_sure_o = next_settled && after_aged;
  assign next_handle_o = entry_q[1].handle;
  assign head_o = entry_q[0].main;
  assign hidden_o = entry_q[0].hidden;
  assign shown_o = entry_q[0].shown;
  assign open_o = entry_q[0].open;
  assign ext_low_o = entry_q[0].ext_low;

  `AME_ASSERT(ReadsBound_A, reads_q <= 2'(Reads), clk_i, rst_ni)
  `AME_ASSERT(PushWithRoom_A, read_push_i |-> slot_room, clk_i, rst_ni)
  `AME_ASSERT(PushWhenWanted_A, read_push_i |-> read_want_o, clk_i, rst_ni)
  `AME_ASSERT(PopWithSuccessor_A, pop_i |-> ready_o && next_known_o, clk_i, rst_ni)
  `AME_ASSERT(ReadHandleKnown_A, read_want_o |-> !$isunknown(read_handle_o), clk_i, rst_ni)
  `AME_ASSERT(FlushWhenWanted_A, flush_push_i |-> flush_want_o, clk_i, rst_ni)
  `AME_ASSERT(NoReadInFlush_A, !(flush_i && read_push_i), clk_i, rst_ni)
  `AME_ASSERT(
      AnswerIntoWait_A,
      arrive_live |-> state_q[read_q[0].index] == (read_q[0].ext ? ENT_EXT_WAIT : ENT_MAIN_WAIT),
      clk_i, rst_ni)
  `AME_ASSERT(ChainInOrder_A, state_q[1] == ENT_EMPTY |-> state_q[2] == ENT_EMPTY, clk_i, rst_ni)
  `AME_ASSERT(NoneLast_A, state_q[1] == ENT_NONE |-> state_q[2] == ENT_EMPTY, clk_i, rst_ni)
  `AME_ASSERT(
      InsertLosesNoRead_A,
      !(inserted && !(lost_state inside {ENT_EMPTY, ENT_NONE, ENT_MAIN_READ}) || inserted && lost_dirty),
      clk_i, rst_ni)
  `AME_ASSERT(
      BeyondTailHeld_A,
      to_tail_i && (state_q[2] == ENT_NONE || state_q[2] != ENT_EMPTY && entry_q[2].level != '0) |-> inserted,
      clk_i, rst_ni)
  `AME_ASSERT(KeepWaitOnlyHeld_A, state_q[0] != ENT_KEEP, clk_i, rst_ni)
  `AME_COVER(RefreshInserted_C, inserted, clk_i, rst_ni)
  `AME_ASSERT(
      NoHeadRead_A,
      reads_q != '0 && !read_q[0].stale |-> read_q[0].index != '0 || state_q[0] != ENT_READY,
      clk_i, rst_ni)

endmodule
