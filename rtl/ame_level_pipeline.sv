// Request pipeline of the level index, after its entry.
//
// A request issued by ame_level_entry passes a RAM-data stage and a decide stage and answers in the
// cycle after the decide. The decide stage sets or clears the level's leaf bit, tells the summary
// unit about the change and, when a REMOVE takes away the best level, either hands it the walk's
// answer or starts the best-level search. A search writes the top of book four cycles later, so
// the answers wait in a short queue, which holds the answer of a searching remove until then and
// gives out every answer in the order the requests came.

`include "ame_assert.svh"

module ame_level_pipeline
  import ame_pkg::*;
#(
    parameter int unsigned RemoveDepth = 16,
    localparam int unsigned WordW = $clog2(WindowWords),
    localparam int unsigned BitW = SlotW - WordW,
    localparam int unsigned NumPending = 2 + RemoveDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialisation
    input  logic dir_init_done_i,
    input  logic leaf_init_busy_i,
    output logic init_done_o,

    // Pipeline entry
    input  logic                         issue_i,
    input  lx_req_t                      issue_req_i,
    input  logic       [RemoveDepth-1:0] queue_entry_valid_i,
    input  level_key_t                   queue_entry_key_i  [RemoveDepth],
    output logic                         s1_valid_o,
    output lx_op_e                       s1_op_o,
    output level_key_t                   s1_key_o,
    output price_t                       s1_delta_o,
    output logic             [WordW-1:0] s1_old_start_o,
    output logic                         s2_valid_o,
    output lx_op_e                       s2_op_o,
    output level_key_t                   s2_key_o,
    output level_id_t                    s2_level_o,
    output logic                         issue_read_o,
    output logic                         issue_write_o,

    // Level pool, directory and leaf RAM
    input  logic                     pool_avail_i,
    input  level_id_t                pool_alloc_level_i,
    input  level_rec_t               pool_rec_i,
    input  logic                     dir_rsp_valid_i,
    input  logic                     dir_rsp_hit_i,
    input  logic                     dir_rsp_full_i,
    input  level_id_t                dir_rsp_level_i,
    input  logic       [2**BitW-1:0] leaf_rdata_i,
    output logic                     leaf_write_o,
    output logic       [2**BitW-1:0] leaf_write_word_o,

    // Decide
    output logic                         create_done_o,
    output logic                         remove_o,
    output logic                         recenter_o,
    output level_rec_t                   create_rec_o,
    output logic                         word_left_o,
    output logic             [WordW-1:0] new_start_o,

    // Walk's answer for a removed best level
    input  logic  known_i,
    input  logic  known_found_i,
    input  slot_t known_slot_i,
    output logic  remove_known_o,
    output logic  known_found_o,
    output slot_t known_slot_o,

    // Best-level search
    input  logic                     pair_busy_i,
    input  logic                     best_done_i,
    output logic                     search_start_o,
    output logic                     search_due_o,
    output logic         [WordW-1:0] word_o,
    output logic       [2**BitW-1:0] own_worse_o,

    // Requests not yet written, for the walks
    output logic [NumPending-1:0] pending_valid_o,
    output level_key_t            pending_key_o  [NumPending],

    // Summary unit's results for the decide stage
    input logic no_better_i,
    input logic worse_valid_i,
    input logic recenter_ok_i,

    // Responses
    output logic    rsp_valid_o,
    output lx_rsp_t rsp_o
);

  typedef logic [WordW-1:0] word_t;
  typedef logic [2**BitW-1:0] leaf_word_t;

  logic       s1_valid_q;
  lx_req_t    s1_req_q;
  logic       s1_avail_q;
  level_id_t  s1_alloc_q;

  logic       s2_valid_q;
  // The old base is checked against in the RAM-data stage and not used after it
  /* verilator lint_off UNUSEDSIGNAL */
  lx_req_t    s2_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       s2_avail_q;
  level_id_t  s2_alloc_q;
  leaf_word_t s2_leaf_q;
  level_rec_t s2_rec_q;
  logic       s2_known_q;
  logic       s2_known_found_q;
  slot_t      s2_known_slot_q;
  leaf_word_t s2_worse_q;
  leaf_word_t s2_better_q;

  assign init_done_o   = dir_init_done_i && !leaf_init_busy_i;
  assign issue_read_o  = issue_i && (issue_req_i.op == LX_CREATE || issue_req_i.op == LX_REMOVE);
  assign issue_write_o = issue_i && issue_req_i.op == LX_WRITE;

  // Stage 1: RAM data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_i;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      s1_req_q   <= issue_req_i;
      s1_avail_q <= pool_avail_i;
      s1_alloc_q <= pool_alloc_level_i;
    end
  end

  // Slots of the request's leaf word that rank worse and better than its own, so that the decide
  // stage only masks its leaf word with registers
  leaf_word_t s1_below;
  leaf_word_t s1_above;

  always_comb begin
    for (int i = 0; i < 2 ** BitW; i++) begin
      s1_below[i] = BitW'(i) < s1_req_q.key.slot[BitW-1:0];
      s1_above[i] = BitW'(i) > s1_req_q.key.slot[BitW-1:0];
    end
  end

  // Stage 2: decide inputs
  // The walk's answer for a removal of the best level is taken here, a cycle before the decide,
  // because the consumer that removed the level often starts its walk again in the next cycle.
  // Nothing else modifies the book while the remove is in the pipeline, so the answer holds.
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_req_q <= s1_req_q;
      s2_avail_q <= s1_avail_q;
      s2_alloc_q <= s1_alloc_q;
      s2_leaf_q <= leaf_rdata_i;
      s2_rec_q <= pool_rec_i;
      s2_known_q <= known_i;
      s2_known_found_q <= known_found_i;
      s2_known_slot_q <= known_slot_i;
      s2_worse_q <= s1_req_q.key.side == SIDE_BUY ? s1_below : s1_above;
      s2_better_q <= s1_req_q.key.side == SIDE_BUY ? s1_above : s1_below;
    end
  end

  assign s1_valid_o = s1_valid_q;
  assign s1_op_o    = s1_req_q.op;
  assign s1_key_o   = s1_req_q.key;
  assign s1_delta_o = (s1_req_q.new_base >>> BitW) - (s1_req_q.old_base >>> BitW);
  assign s1_old_start_o = s1_req_q.old_base[SlotW-1:BitW];
  assign s2_valid_o = s2_valid_q;
  assign s2_op_o    = s2_req_q.op;
  assign s2_key_o   = s2_req_q.key;
  assign s2_level_o = s2_req_q.level;

  // Stage 3: decide
  logic       s2_create;
  logic       s2_remove;
  logic       create_done;
  word_t      s2_word;
  leaf_word_t s2_bit;
  leaf_word_t created_word;
  leaf_word_t removed_word;
  level_rec_t create_rec;

  assign s2_create    = s2_valid_q && s2_req_q.op == LX_CREATE;
  assign s2_remove    = s2_valid_q && s2_req_q.op == LX_REMOVE;
  assign s2_word      = s2_req_q.key.slot[SlotW-1:BitW];
  assign s2_bit       = leaf_word_t'(1) << s2_req_q.key.slot[BitW-1:0];

  assign create_done  = s2_create && s2_avail_q && !dir_rsp_full_i;
  assign created_word = s2_leaf_q | s2_bit;
  assign removed_word = s2_leaf_q & ~s2_bit;

  always_comb begin
    create_rec = s2_req_q.rec;
    create_rec.key = s2_req_q.key;
  end

  assign create_done_o     = create_done;
  assign remove_o          = s2_remove;
  assign recenter_o        = s2_valid_q && s2_req_q.op == LX_RECENTER;
  assign create_rec_o      = create_rec;
  assign word_left_o       = |removed_word;
  assign new_start_o       = s2_req_q.new_base[SlotW-1:BitW];
  assign leaf_write_o      = create_done || s2_remove;
  assign leaf_write_word_o = s2_remove ? removed_word : created_word;

  // Best level
  // A remove takes away the best level when no word of the summary and no slot of its own word
  // ranks better. The new best is known at once when a walk has it or when no level of the side
  // is left, and is searched for otherwise. The side is not written at once while a search of it
  // is in flight, because that search would write the top of book after it, so such a remove
  // searches too.
  leaf_word_t own_worse;
  logic       remove_top;
  logic       side_empty;
  logic       known_taken;
  logic       remove_known;
  logic       search_start;

  assign own_worse    = s2_leaf_q & s2_worse_q;
  assign remove_top   = s2_remove && no_better_i && (s2_leaf_q & s2_better_q) == '0;
  assign side_empty   = !worse_valid_i && own_worse == '0;
  assign known_taken  = (s2_known_q || side_empty) && !pair_busy_i;
  assign remove_known = remove_top && known_taken;
  assign search_start = remove_top && !known_taken;

  assign remove_known_o = remove_known;
  assign known_found_o  = s2_known_found_q && !side_empty;
  assign known_slot_o   = side_empty ? '0 : s2_known_slot_q;
  assign search_start_o = search_start;
  assign word_o         = s2_word;
  assign own_worse_o    = own_worse;

  // A search that may read the leaf RAM in the next cycle, from registers alone. The entry lets
  // no create or remove in beside it, so the RAM-data stage holds no request that must drain a
  // leaf buffer in the cycle of the search's read.
  assign search_due_o = s2_remove && no_better_i && worse_valid_i &&
      !(s2_known_q && !pair_busy_i);

  // Requests between acceptance and their write: the two pipeline stages and the queued removes
  always_comb begin
    pending_valid_o[0] = s1_valid_q && (s1_req_q.op == LX_CREATE || s1_req_q.op == LX_REMOVE);
    pending_valid_o[1] = s2_create || s2_remove;
    pending_key_o[0]   = s1_req_q.key;
    pending_key_o[1]   = s2_req_q.key;
    for (int q = 0; q < RemoveDepth; q++) begin
      pending_valid_o[2+q] = queue_entry_valid_i[q];
      pending_key_o[2+q]   = queue_entry_key_i[q];
    end
  end

  // Responses
  // Every answer is formed in the decide stage and joins a queue of Depth entries, which gives
  // out one answer a cycle in order. The answer of a remove that starts a search waits there
  // until the search has written the top of book, Delay cycles after the decide, and the answers
  // behind it follow one a cycle. An entry leaves at the latest Delay + 1 cycles after it joined
  // and at most one joins a cycle, so the queue cannot overflow.
  localparam int unsigned Delay = 4;
  localparam int unsigned Depth = Delay + 1;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned WaitW = $clog2(Delay + 1);

  typedef logic [IndexW-1:0] index_t;

  function automatic index_t next_index(index_t index);
    return index == index_t'(Depth - 1) ? '0 : index + index_t'(1);
  endfunction

  lx_rsp_t              answer;
  logic     [Depth-1:0] queue_valid_q;
  logic     [Depth-1:0] queue_searched_q;
  logic     [WaitW-1:0] queue_wait_q     [Depth];
  lx_rsp_t              queue_q          [Depth];
  index_t               head_q;
  index_t               tail_q;
  logic                 pop;

  always_comb begin
    answer = '{ok: 1'b1, full: 1'b0, level: s2_req_q.level, rec: s2_rec_q};
    unique case (s2_req_q.op)
      LX_FIND: begin
        answer.ok = dir_rsp_hit_i;
        answer.level = dir_rsp_level_i;
      end
      LX_CREATE: begin
        answer.ok = create_done;
        answer.full = !create_done;
        answer.level = s2_alloc_q;
      end
      LX_REMOVE: answer.ok = dir_rsp_hit_i;
      LX_RECENTER: answer.ok = recenter_ok_i;
      default: ;
    endcase
  end

  assign pop = queue_valid_q[head_q] && queue_wait_q[head_q] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      for (int e = 0; e < Depth; e++) begin
        queue_wait_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < Depth; e++) begin
        if (queue_wait_q[e] != '0) begin
          queue_wait_q[e] <= queue_wait_q[e] - WaitW'(1);
        end
      end
      if (pop) begin
        queue_valid_q[head_q] <= 1'b0;
        head_q <= next_index(head_q);
      end
      if (s2_valid_q) begin
        queue_valid_q[tail_q] <= 1'b1;
        queue_wait_q[tail_q] <= search_start ? WaitW'(Delay) : '0;
        tail_q <= next_index(tail_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      queue_q[tail_q] <= answer;
      queue_searched_q[tail_q] <= search_start;
    end
  end

  assign rsp_valid_o = pop;
  assign rsp_o = queue_q[head_q];

  // Checks
  `AME_ASSERT(QueueRoom_A, s2_valid_q |-> !queue_valid_q[tail_q] || (pop && tail_q == head_q),
              clk_i, rst_ni)
  `AME_ASSERT(SearchThenAnswer_A, best_done_i |=> pop && queue_searched_q[head_q], clk_i, rst_ni)
  `AME_ASSERT(SearchedWhenDone_A, pop && queue_searched_q[head_q] |-> $past(best_done_i), clk_i,
              rst_ni)
  `AME_ASSERT(SearchDueCovers_A, search_start && own_worse == '0 && worse_valid_i |->
              search_due_o, clk_i, rst_ni)
  `AME_ASSERT(SearchNotBehindRemove_A, search_start |-> !(s1_valid_q && s1_req_q.op == LX_REMOVE),
              clk_i, rst_ni)
  `AME_ASSERT(MasksSplitWord_A, s2_valid_q |-> (s2_worse_q | s2_better_q | s2_bit) == '1 &&
              (s2_worse_q & s2_better_q) == '0 && (s2_bit & (s2_worse_q | s2_better_q)) == '0,
              clk_i, rst_ni)
  `AME_ASSERT(EmptySideAfter_A, remove_known && side_empty |-> !s2_known_q || !s2_known_found_q,
              clk_i, rst_ni)
  `AME_ASSERT(KnownBestAfter_A,
              remove_known |-> !known_found_o || known_slot_o != s2_req_q.key.slot, clk_i, rst_ni)
  `AME_ASSERT(DirAnswersInStage_A,
              s2_valid_q && (s2_req_q.op == LX_FIND || s2_req_q.op == LX_REMOVE) |-> dir_rsp_valid_i,
              clk_i, rst_ni)
  `AME_ASSERT(CreateBitClear_A, create_done |-> (s2_leaf_q & s2_bit) == '0, clk_i, rst_ni)
  `AME_ASSERT(RemoveBitSet_A, s2_remove |-> (s2_leaf_q & s2_bit) != '0, clk_i, rst_ni)

endmodule
