// Entry of the level index's request pipeline, with its remove queue, and the sharing of the leaf
// RAM, the directory and the level pool.
//
// A remove goes straight into the pipeline when the queue is empty and the pipeline can take it
// now, and into the queue otherwise. Other requests wait until the queue has drained, so the
// pipeline still sees every request in the order it was taken. A request enters only when nothing
// modifies the book ahead of it and the RAMs it uses in its entry cycle are free, with two
// exceptions. A remove may enter while the remove ahead of it decides, because that one's writes
// wait in the RAM buffers, and a READ or WRITE may follow a remove. Searches for a new best level
// run beside both, and only creates, finds and recenters wait for them. The level stream takes
// the RAMs whenever the search does not need them, ahead of the entering request, except that it
// takes turns with queued removes. It only asks while a walk's queue has room.

`include "ame_assert.svh"

module ame_level_entry
  import ame_pkg::*;
#(
    parameter int unsigned RemoveDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    init_done_i,
    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  lx_req_t req_i,
    output logic    accept_o,
    output logic    issue_o,
    output lx_req_t issue_req_o,
    input  lx_loc_t locate_i,
    input  logic    moved_i,

    // Remove queue
    output logic                         queue_valid_o,
    output logic       [RemoveDepth-1:0] queue_entry_valid_o,
    output level_key_t                   queue_entry_key_o  [RemoveDepth],

    // Pipeline stages and the best-level search
    input logic       s1_valid_i,
    input lx_op_e     s1_op_i,
    input logic       s2_valid_i,
    input lx_op_e     s2_op_i,
    input level_id_t  s2_level_i,
    input logic       create_done_i,
    input logic       s2_remove_i,
    input level_rec_t create_rec_i,
    input logic       search_due_i,
    input logic       best_busy_i,
    input logic       best_leaf_req_i,

    // Level stream
    input  logic       stream_leaf_req_i,
    output logic       stream_leaf_grant_o,
    input  logic       stream_find_req_i,
    input  level_key_t stream_find_key_i,
    output logic       stream_find_grant_o,
    input  logic       stream_pool_read_i,
    input  level_id_t  stream_pool_level_i,

    // Directory and level pool
    input  logic       dir_busy_i,
    input  logic       dir_find_busy_i,
    input  logic       dir_remove_busy_i,
    input  logic       dir_drain_due_i,
    output logic       dir_cmd_valid_o,
    output lx_op_e     dir_cmd_op_o,
    output level_key_t dir_cmd_key_o,
    output lx_loc_t    dir_cmd_loc_o,
    input  logic       leaf_drain_due_i,
    input  logic       pool_avail_i,
    output logic       pool_read_o,
    output logic       pool_write_o,
    output logic       pool_link_read_o,
    output logic       pool_alloc_o,
    output logic       pool_free_o,
    output level_id_t  pool_level_o,
    output level_rec_t pool_wrec_o
);

  logic       queue_push;
  logic       queue_pop;
  logic       queue_full;
  level_key_t queue_key;
  level_id_t  queue_level;
  lx_loc_t    queue_loc;

  ame_level_remove_queue #(
      .Depth(RemoveDepth)
  ) u_remove_queue (
      .clk_i,
      .rst_ni,
      .push_i       (queue_push),
      .push_key_i   (req_i.key),
      .push_level_i (req_i.level),
      .locate_i,
      .moved_i,
      .head_valid_o (queue_valid_o),
      .head_key_o   (queue_key),
      .head_level_o (queue_level),
      .head_loc_o   (queue_loc),
      .pop_i        (queue_pop),
      .full_o       (queue_full),
      .entry_valid_o(queue_entry_valid_o),
      .entry_key_o  (queue_entry_key_o)
  );

  // Pipeline entry
  logic    issue_valid;
  logic    issue_ok;
  lx_loc_t issue_loc;
  logic    modify_pending;
  logic    remove_block;
  logic    block;
  logic    stream_conflict;
  logic    stream_take;

  function automatic logic modifies(lx_op_e op);
    return op == LX_CREATE || op == LX_REMOVE || op == LX_RECENTER;
  endfunction

  always_comb begin
    issue_req_o = req_i;
    issue_valid = req_valid_i;
    issue_loc   = '0;
    if (queue_valid_o) begin
      issue_req_o       = '0;
      issue_req_o.op    = LX_REMOVE;
      issue_req_o.key   = queue_key;
      issue_req_o.level = queue_level;
      issue_valid       = 1'b1;
      issue_loc         = queue_loc;
    end
  end

  // Record access behind a remove
  // A READ or WRITE only uses the level pool, whose free for the remove comes a cycle after the
  // READ or WRITE has used it. Its answer leaves after the remove's, also when the remove starts
  // a search, because the pipeline keeps the answers in order.
  logic record_op;
  logic follow_remove;

  assign record_op = issue_req_o.op == LX_READ || issue_req_o.op == LX_WRITE;
  assign follow_remove = record_op && s1_valid_i && s1_op_i == LX_REMOVE &&
      !(s2_valid_i && modifies(s2_op_i)) && !dir_find_busy_i;

  assign modify_pending = (s1_valid_i && modifies(s1_op_i)) || (s2_valid_i && modifies(s2_op_i));

  // Removes two cycles apart
  // A remove in the decide stage writes into the RAM buffers, so the next remove may read beside
  // it. A search reads the leaf RAM in the cycle after the decide of its remove, so no remove
  // enters beside a decide that may start one, and none while the search reads.
  assign remove_block = (s1_valid_i && modifies(s1_op_i)) ||
      (s2_valid_i && (s2_op_i == LX_CREATE || s2_op_i == LX_RECENTER)) || search_due_i ||
      best_leaf_req_i || dir_remove_busy_i ||
      (!issue_loc.valid && (dir_find_busy_i || dir_drain_due_i));

  // A create compares against the top of book, which a search in flight has not yet written
  always_comb begin
    if (issue_req_o.op == LX_REMOVE) begin
      block = remove_block;
    end else if (record_op) begin
      block = (modify_pending || dir_busy_i) && !follow_remove;
    end else begin
      block = ((modify_pending || dir_busy_i) && !follow_remove) || best_busy_i;
    end
  end

  assign issue_ok = init_done_i && !block && !stream_conflict;
  assign issue_o = issue_valid && issue_ok;

  always_comb begin
    if (req_i.op == LX_REMOVE) begin
      req_ready_o = init_done_i && !queue_full;
    end else begin
      req_ready_o = init_done_i && !queue_valid_o && issue_ok;
    end
  end

  assign accept_o     = req_valid_i && req_ready_o;
  assign queue_push = accept_o && req_i.op == LX_REMOVE && (queue_valid_o || !issue_ok);
  assign queue_pop  = queue_valid_o && issue_o;

  // Stream grants
  // A queued remove and the walks take turns at the directory and the leaf RAM, because an
  // uncross fill that empties a level on each side needs two removes and two walk lookups in its
  // 4 cycles. Once the walks have been served while a remove waited, the next remove that can
  // enter goes first. The walks keep every cycle in which it cannot.
  logic remove_first_q;
  logic remove_turn;

  assign remove_turn = remove_first_q && queue_valid_o && !remove_block;

  assign stream_leaf_grant_o = init_done_i && !best_leaf_req_i && !leaf_drain_due_i && !remove_turn;
  assign stream_find_grant_o = init_done_i && !dir_find_busy_i && !dir_drain_due_i && !remove_turn;
  assign stream_take = (stream_leaf_req_i && stream_leaf_grant_o) ||
      (stream_find_req_i && stream_find_grant_o) || stream_pool_read_i;

  always_comb begin
    unique case (issue_req_o.op)
      LX_FIND: stream_conflict = stream_find_req_i && stream_find_grant_o;
      LX_CREATE: stream_conflict = stream_take;
      LX_REMOVE:
      stream_conflict = (stream_find_req_i && stream_find_grant_o) ||
          (stream_leaf_req_i && stream_leaf_grant_o);
      LX_READ, LX_WRITE: stream_conflict = stream_pool_read_i;
      default: stream_conflict = stream_take;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remove_first_q <= 1'b0;
    end else if (queue_pop) begin
      remove_first_q <= 1'b0;
    end else if (stream_take && queue_valid_o) begin
      remove_first_q <= 1'b1;
    end
  end

  // Directory commands
  always_comb begin
    dir_cmd_valid_o = 1'b0;
    dir_cmd_op_o = issue_req_o.op;
    dir_cmd_key_o = issue_req_o.key;
    dir_cmd_loc_o = issue_loc;
    if (stream_find_req_i && stream_find_grant_o) begin
      dir_cmd_valid_o = 1'b1;
      dir_cmd_op_o = LX_FIND;
      dir_cmd_key_o = stream_find_key_i;
    end else if (issue_o) begin
      unique case (issue_req_o.op)
        LX_FIND, LX_REMOVE: dir_cmd_valid_o = 1'b1;
        LX_CREATE:          dir_cmd_valid_o = pool_avail_i;
        default:            dir_cmd_valid_o = 1'b0;
      endcase
    end
  end

  // Level pool
  // The stream reads the record in the cycle the directory answers, from the registered bucket
  // words through the tag compare.
  always_comb begin
    pool_read_o = (issue_o && issue_req_o.op == LX_READ) || stream_pool_read_i;
    pool_write_o = issue_o && issue_req_o.op == LX_WRITE;
    pool_link_read_o = issue_o && issue_req_o.op == LX_CREATE;
    pool_alloc_o = create_done_i;
    pool_free_o = s2_remove_i;
    pool_level_o = issue_req_o.level;
    pool_wrec_o = issue_req_o.rec;
    if (pool_alloc_o || pool_free_o) begin
      pool_level_o = s2_level_i;
      pool_wrec_o  = create_rec_i;
    end else if (stream_pool_read_i) begin
      pool_level_o = stream_pool_level_i;
    end
  end

  `AME_ASSERT(StreamApart_A, !(issue_o && stream_conflict), clk_i, rst_ni)
  `AME_ASSERT(FollowOnlyRecords_A, issue_o && follow_remove |-> !queue_valid_o && record_op, clk_i,
              rst_ni)
  `AME_ASSERT(RemoveApart_A, issue_o && issue_req_o.op == LX_REMOVE |->
              !(s1_valid_i && s1_op_i == LX_REMOVE), clk_i, rst_ni)
  `AME_ASSERT(SearchReadAlone_A, best_leaf_req_i |-> !(issue_o && (issue_req_o.op == LX_CREATE ||
              issue_req_o.op == LX_REMOVE)) && !(stream_leaf_req_i && stream_leaf_grant_o) &&
              !leaf_drain_due_i, clk_i, rst_ni)
  `AME_ASSERT(CreateAfterSearch_A, issue_o && issue_req_o.op == LX_CREATE |-> !best_busy_i, clk_i,
              rst_ni)
  `AME_ASSERT(RemoveTurnTaken_A, remove_turn && init_done_i |-> queue_pop, clk_i, rst_ni)
  `AME_COVER(RemoveTurn_C, remove_turn && (stream_leaf_req_i || stream_find_req_i), clk_i, rst_ni)
  `AME_COVER(RecordBehindRemove_C, issue_o && follow_remove, clk_i, rst_ni)
  `AME_COVER(RecordBesideSearch_C, issue_o && record_op && best_busy_i, clk_i, rst_ni)
  `AME_COVER(RemoveBesideSearch_C, issue_o && issue_req_o.op == LX_REMOVE && best_busy_i, clk_i,
             rst_ni)
  `AME_COVER(RemoveBesideDecide_C,
             issue_o && issue_req_o.op == LX_REMOVE && s2_valid_i && s2_op_i == LX_REMOVE, clk_i,
             rst_ni)

endmodule
