// Request pipeline of the level index, after its entry.
//
// A request issued by ame_level_entry passes a RAM-data stage and a decide stage and answers in the
// cycle after the decide. The decide stage sets or clears the level's leaf bit, tells the summary
// unit about the change and, when a REMOVE takes away the best level, either hands it the walk's
// answer or starts the best-level search, which then answers in place of the pipeline. The summary
// unit reads its own arrays for the request in the RAM-data stage and hands the decide stage
// registered results.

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
    output level_id_t                    alloc_level_o,
    output logic                         word_left_o,
    output logic             [WordW-1:0] new_start_o,

    // Walk's answer for a removed best level
    input  logic      known_i,
    input  logic      known_found_i,
    input  slot_t     known_slot_i,
    input  level_id_t known_level_i,
    output logic      remove_known_o,
    output logic      known_found_o,
    output slot_t     known_slot_o,
    output level_id_t known_level_o,

    // Best-level search
    input  logic                     best_busy_i,
    input  logic                     best_done_i,
    output logic                     search_start_o,
    output logic         [WordW-1:0] word_o,
    output logic       [2**BitW-1:0] own_worse_o,

    // Requests not yet written, for the walks
    output logic [NumPending-1:0] pending_valid_o,
    output level_key_t            pending_key_o  [NumPending],

    // Summary unit's results for the decide stage
    input logic top_i,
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
  level_id_t  s2_known_level_q;

  logic       rsp_valid_q;
  lx_rsp_t    rsp_q;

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
      s2_known_level_q <= known_level_i;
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
  logic       remove_top;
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
  assign remove_top   = s2_remove && top_i;

  always_comb begin
    create_rec = s2_req_q.rec;
    create_rec.key = s2_req_q.key;
  end

  assign create_done_o     = create_done;
  assign remove_o          = s2_remove;
  assign recenter_o        = s2_valid_q && s2_req_q.op == LX_RECENTER;
  assign create_rec_o      = create_rec;
  assign alloc_level_o     = s2_alloc_q;
  assign word_left_o       = |removed_word;
  assign new_start_o       = s2_req_q.new_base[SlotW-1:BitW];
  assign leaf_write_o      = create_done || s2_remove;
  assign leaf_write_word_o = s2_remove ? removed_word : created_word;

  // Best-level search
  leaf_word_t own_worse;
  logic       remove_known;
  logic       search_start;

  always_comb begin
    if (s2_req_q.key.side == SIDE_BUY) begin
      own_worse = s2_leaf_q & (s2_bit - leaf_word_t'(1));
    end else begin
      own_worse = s2_leaf_q & ~((s2_bit << 1) - leaf_word_t'(1));
    end
  end

  assign remove_known = remove_top && s2_known_q;
  assign search_start = remove_top && !remove_known;

  assign remove_known_o = remove_known;
  assign known_found_o  = s2_known_found_q;
  assign known_slot_o   = s2_known_slot_q;
  assign known_level_o  = s2_known_level_q;
  assign search_start_o = search_start;
  assign word_o         = s2_word;
  assign own_worse_o    = own_worse;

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
  logic pipe_answer;

  assign pipe_answer = s2_valid_q && !search_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= pipe_answer || best_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      rsp_q.ok <= 1'b1;
      rsp_q.full <= 1'b0;
      rsp_q.level <= s2_req_q.level;
      rsp_q.rec <= s2_rec_q;
      unique case (s2_req_q.op)
        LX_FIND: begin
          rsp_q.ok <= dir_rsp_hit_i;
          rsp_q.level <= dir_rsp_level_i;
        end
        LX_CREATE: begin
          rsp_q.ok <= create_done;
          rsp_q.full <= !create_done;
          rsp_q.level <= s2_alloc_q;
        end
        LX_REMOVE: rsp_q.ok <= dir_rsp_hit_i;
        LX_RECENTER: rsp_q.ok <= recenter_ok_i;
        default: ;
      endcase
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Checks
  `AME_ASSERT(OneRspSource_A, !(pipe_answer && best_done_i), clk_i, rst_ni)
  `AME_ASSERT(SearchAlone_A, search_start |-> !best_busy_i && !s1_valid_q, clk_i, rst_ni)
  `AME_ASSERT(KnownBestAfter_A,
              remove_known |-> !s2_known_found_q || s2_known_slot_q != s2_req_q.key.slot, clk_i,
              rst_ni)
  `AME_ASSERT(DirAnswersInStage_A,
              s2_valid_q && (s2_req_q.op == LX_FIND || s2_req_q.op == LX_REMOVE) |-> dir_rsp_valid_i,
              clk_i, rst_ni)
  `AME_ASSERT(CreateBitClear_A, create_done |-> (s2_leaf_q & s2_bit) == '0, clk_i, rst_ni)
  `AME_ASSERT(RemoveBitSet_A, s2_remove |-> (s2_leaf_q & s2_bit) != '0, clk_i, rst_ni)

endmodule
