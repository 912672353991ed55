// Price-level index: leaf bitmaps, per-side summaries, top of book, directory and level pool.
//
// Requests run down a three-stage pipeline (RAM issue, RAM data, decide) and answer in order three
// cycles after they enter it. FIND, READ and WRITE go back to back. CREATE, REMOVE and RECENTER
// modify state, so nothing enters behind them until their writes have issued, except a READ or
// WRITE behind a REMOVE and a REMOVE behind a REMOVE in the decide stage, whose writes wait in the
// buffers of the leaf RAM and directory tables. Removes are taken every cycle into a small queue
// in front of the pipeline and leave it one every two cycles, and the other requests wait for that
// queue to empty. A queued remove of a level that a walk popped carries the directory place the
// walk found, so it only writes its way. The level stream borrows the leaf RAM, directory and pool
// in cycles where the pipeline does not need them. A REMOVE of the best level takes the new best
// from a best-first walk over that side when one has it, and otherwise starts a four-stage search
// of the summary and leaf words, which runs beside later removes, reads and writes and delays
// their answers.

`include "ame_assert.svh"

module ame_level_index
  import ame_pkg::*;
#(
    parameter int unsigned DirKickSteps = 2,
    parameter int unsigned RemoveDepth  = 16,
    parameter bit          FeatAuction  = DefFeatAuction
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    output logic                       init_done_o,
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    input  lx_req_t                    req_i,
    output logic                       rsp_valid_o,
    output lx_rsp_t                    rsp_o,
    input  logic        [NumWalks-1:0] walk_start_i,
    input  walk_req_t                  walk_req_i  [NumWalks],
    output logic        [NumWalks-1:0] walk_valid_o,
    input  logic        [NumWalks-1:0] walk_ready_i,
    output walk_level_t                walk_o      [NumWalks],
    input  logic        [NumWalks-1:0] walk_stop_i,
    input  instr_t                     tob_instr_i,
    input  side_e                      tob_side_i,
    output logic                       tob_valid_o,
    output slot_t                      tob_slot_o
);

  localparam int unsigned PairW = InstrW + 1;
  localparam int unsigned WordW = $clog2(WindowWords);
  localparam int unsigned BitW = SlotW - WordW;
  localparam int unsigned LeafAddrW = PairW + WordW;
  localparam int unsigned NumPending = 2 + RemoveDepth;

  typedef logic [WordW-1:0] word_t;
  typedef logic [LeafAddrW-1:0] leaf_addr_t;
  typedef logic [WindowWords-1:0] summary_t;
  typedef logic [2**BitW-1:0] leaf_word_t;

  function automatic leaf_addr_t leaf_addr_of(level_key_t key);
    return {key.instrument, key.side, key.slot[SlotW-1:BitW]};
  endfunction

  // Summary unit
  logic                         no_better;
  logic                         worse_valid;
  word_t                        worse_word;
  logic                         recenter_ok;

  // Pipeline
  logic                         s1_valid;
  lx_op_e                       s1_op;
  level_key_t                   s1_key;
  price_t                       s1_delta;
  word_t                        s1_old_start;
  logic                         s2_valid;
  lx_op_e                       s2_op;
  level_key_t                   s2_key;
  level_id_t                    s2_level;
  logic                         issue_read;
  logic                         issue_write;
  logic                         leaf_write;
  leaf_word_t                   leaf_write_word;
  logic                         create_done;
  logic                         s2_remove;
  logic                         s2_recenter;
  level_rec_t                   create_rec;
  logic                         word_left;
  word_t                        new_start;
  logic                         remove_known;
  logic                         s2_known_found;
  slot_t                        s2_known_slot;
  logic                         search_start;
  logic                         search_due;
  word_t                        search_word;
  leaf_word_t                   own_worse;
  logic       [ NumPending-1:0] pending_valid;
  level_key_t                   pending_key       [ NumPending];

  // Submodules
  logic                         dir_init_done;
  logic                         dir_busy;
  logic                         dir_find_busy;
  logic                         dir_remove_busy;
  logic                         dir_drain_due;
  logic                         dir_cmd_valid;
  lx_op_e                       dir_cmd_op;
  level_key_t                   dir_cmd_key;
  lx_loc_t                      dir_cmd_loc;
  logic                         dir_rsp_valid;
  logic                         dir_rsp_hit;
  logic                         dir_rsp_full;
  level_id_t                    dir_rsp_level;
  lx_loc_t                      dir_rsp_loc;
  logic                         dir_moved;
  logic       [            3:0] dir_stash_count;

  logic                         pool_read;
  logic                         pool_write;
  level_id_t                    pool_level;
  level_rec_t                   pool_wrec;
  level_rec_t                   pool_rrec;
  logic                         pool_avail;
  level_id_t                    pool_alloc_level;
  logic                         pool_link_read;
  logic                         pool_alloc;
  logic                         pool_free;
  logic       [       LevelW:0] pool_in_use;

  logic                         leaf_init_busy;
  leaf_word_t                   leaf_rdata;
  logic                         leaf_drain_due;

  level_key_t                   walk_pair         [   NumWalks];
  summary_t                     walk_summary      [   NumWalks];
  logic                         stream_leaf_req;
  level_key_t                   stream_leaf_key;
  logic                         stream_leaf_grant;
  logic                         stream_find_req;
  level_key_t                   stream_find_key;
  logic                         stream_find_grant;
  logic                         stream_pool_read;
  level_id_t                    stream_pool_level;
  logic                         known;
  logic                         known_found;
  slot_t                        known_slot;
  lx_loc_t                      locate;

  logic                         best_busy;
  logic                         best_pair_busy;
  logic                         best_leaf_req;
  instr_t                       best_leaf_instrument;
  side_e                        best_leaf_side;
  word_t                        best_leaf_word;
  logic                         best_done;
  logic                         best_found;
  slot_t                        best_slot;
  instr_t                       best_instrument;
  side_e                        best_side;

  logic                         accept;
  logic                         issue;
  lx_req_t                      issue_req;
  logic                         queue_valid;
  logic       [RemoveDepth-1:0] queue_entry_valid;
  level_key_t                   queue_entry_key   [RemoveDepth];

  ame_level_dir #(
      .DirKickSteps(DirKickSteps)
  ) u_dir (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (dir_init_done),
      .busy_o       (dir_busy),
      .find_busy_o  (dir_find_busy),
      .drain_due_o  (dir_drain_due),
      .cmd_valid_i  (dir_cmd_valid),
      .cmd_op_i     (dir_cmd_op),
      .remove_busy_o(dir_remove_busy),
      .cmd_key_i    (dir_cmd_key),
      .cmd_level_i  (pool_alloc_level),
      .cmd_loc_i    (dir_cmd_loc),
      .rsp_valid_o  (dir_rsp_valid),
      .rsp_hit_o    (dir_rsp_hit),
      .rsp_full_o   (dir_rsp_full),
      .rsp_level_o  (dir_rsp_level),
      .rsp_loc_o    (dir_rsp_loc),
      .moved_o      (dir_moved),
      .stash_count_o(dir_stash_count)
  );

  ame_level_pool u_pool (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (pool_read),
      .write_i      (pool_write),
      .level_i      (pool_level),
      .rec_i        (pool_wrec),
      .rec_o        (pool_rrec),
      .avail_o      (pool_avail),
      .alloc_level_o(pool_alloc_level),
      .link_read_i  (pool_link_read),
      .alloc_i      (pool_alloc),
      .free_i       (pool_free),
      .in_use_o     (pool_in_use)
  );

  // Pipeline entry and the sharing of the RAMs
  ame_level_entry #(
      .RemoveDepth(RemoveDepth)
  ) u_entry (
      .clk_i,
      .rst_ni,
      .init_done_i        (init_done_o),
      .req_valid_i,
      .req_ready_o,
      .req_i,
      .accept_o           (accept),
      .issue_o            (issue),
      .issue_req_o        (issue_req),
      .locate_i           (locate),
      .moved_i            (dir_moved),
      .queue_valid_o      (queue_valid),
      .queue_entry_valid_o(queue_entry_valid),
      .queue_entry_key_o  (queue_entry_key),
      .s1_valid_i         (s1_valid),
      .s1_op_i            (s1_op),
      .s2_valid_i         (s2_valid),
      .s2_op_i            (s2_op),
      .s2_level_i         (s2_level),
      .create_done_i      (create_done),
      .s2_remove_i        (s2_remove),
      .create_rec_i       (create_rec),
      .search_due_i       (search_due),
      .best_busy_i        (best_busy),
      .best_leaf_req_i    (best_leaf_req),
      .stream_leaf_req_i  (stream_leaf_req),
      .stream_leaf_grant_o(stream_leaf_grant),
      .stream_find_req_i  (stream_find_req),
      .stream_find_key_i  (stream_find_key),
      .stream_find_grant_o(stream_find_grant),
      .stream_pool_read_i (stream_pool_read),
      .stream_pool_level_i(stream_pool_level),
      .dir_busy_i         (dir_busy),
      .dir_find_busy_i    (dir_find_busy),
      .dir_remove_busy_i  (dir_remove_busy),
      .dir_drain_due_i    (dir_drain_due),
      .dir_cmd_valid_o    (dir_cmd_valid),
      .dir_cmd_op_o       (dir_cmd_op),
      .dir_cmd_key_o      (dir_cmd_key),
      .dir_cmd_loc_o      (dir_cmd_loc),
      .leaf_drain_due_i   (leaf_drain_due),
      .pool_avail_i       (pool_avail),
      .pool_read_o        (pool_read),
      .pool_write_o       (pool_write),
      .pool_link_read_o   (pool_link_read),
      .pool_alloc_o       (pool_alloc),
      .pool_free_o        (pool_free),
      .pool_level_o       (pool_level),
      .pool_wrec_o        (pool_wrec)
  );

  // Stages, decide and responses
  ame_level_pipeline #(
      .RemoveDepth(RemoveDepth)
  ) u_pipeline (
      .clk_i,
      .rst_ni,
      .dir_init_done_i    (dir_init_done),
      .leaf_init_busy_i   (leaf_init_busy),
      .init_done_o,
      .issue_i            (issue),
      .issue_req_i        (issue_req),
      .queue_entry_valid_i(queue_entry_valid),
      .queue_entry_key_i  (queue_entry_key),
      .s1_valid_o         (s1_valid),
      .s1_op_o            (s1_op),
      .s1_key_o           (s1_key),
      .s1_delta_o         (s1_delta),
      .s1_old_start_o     (s1_old_start),
      .s2_valid_o         (s2_valid),
      .s2_op_o            (s2_op),
      .s2_key_o           (s2_key),
      .s2_level_o         (s2_level),
      .issue_read_o       (issue_read),
      .issue_write_o      (issue_write),
      .pool_avail_i       (pool_avail),
      .pool_alloc_level_i (pool_alloc_level),
      .pool_rec_i         (pool_rrec),
      .dir_rsp_valid_i    (dir_rsp_valid),
      .dir_rsp_hit_i      (dir_rsp_hit),
      .dir_rsp_full_i     (dir_rsp_full),
      .dir_rsp_level_i    (dir_rsp_level),
      .leaf_rdata_i       (leaf_rdata),
      .leaf_write_o       (leaf_write),
      .leaf_write_word_o  (leaf_write_word),
      .create_done_o      (create_done),
      .remove_o           (s2_remove),
      .recenter_o         (s2_recenter),
      .create_rec_o       (create_rec),
      .word_left_o        (word_left),
      .new_start_o        (new_start),
      .known_i            (known),
      .known_found_i      (known_found),
      .known_slot_i       (known_slot),
      .remove_known_o     (remove_known),
      .known_found_o      (s2_known_found),
      .known_slot_o       (s2_known_slot),
      .pair_busy_i        (best_pair_busy),
      .best_done_i        (best_done),
      .search_start_o     (search_start),
      .search_due_o       (search_due),
      .word_o             (search_word),
      .own_worse_o        (own_worse),
      .pending_valid_o    (pending_valid),
      .pending_key_o      (pending_key),
      .no_better_i        (no_better),
      .worse_valid_i      (worse_valid),
      .recenter_ok_i      (recenter_ok),
      .rsp_valid_o,
      .rsp_o
  );

  // Best-level search
  ame_level_best u_best (
      .clk_i,
      .rst_ni,
      .start_i           (search_start),
      .instrument_i      (s2_key.instrument),
      .side_i            (s2_key.side),
      .word_i            (search_word),
      .own_worse_i       (own_worse),
      .worse_valid_i     (worse_valid),
      .worse_word_i      (worse_word),
      .busy_o            (best_busy),
      .query_instrument_i(s1_key.instrument),
      .query_side_i      (s1_key.side),
      .pair_busy_o       (best_pair_busy),
      .leaf_req_o        (best_leaf_req),
      .leaf_instrument_o (best_leaf_instrument),
      .leaf_side_o       (best_leaf_side),
      .leaf_word_o       (best_leaf_word),
      .leaf_rdata_i      (leaf_rdata),
      .done_o            (best_done),
      .instrument_o      (best_instrument),
      .side_o            (best_side),
      .found_o           (best_found),
      .slot_o            (best_slot)
  );

  ame_level_stream #(
      .RemoveDepth(RemoveDepth),
      .FeatAuction(FeatAuction)
  ) u_stream (
      .clk_i,
      .rst_ni,
      .walk_start_i,
      .walk_req_i,
      .walk_valid_o,
      .walk_ready_i,
      .walk_o,
      .walk_stop_i,
      .walk_pair_o    (walk_pair),
      .summary_i      (walk_summary),
      .leaf_req_o     (stream_leaf_req),
      .leaf_key_o     (stream_leaf_key),
      .leaf_grant_i   (stream_leaf_grant),
      .leaf_rdata_i   (leaf_rdata),
      .find_req_o     (stream_find_req),
      .find_key_o     (stream_find_key),
      .find_grant_i   (stream_find_grant),
      .dir_level_i    (dir_rsp_level),
      .dir_loc_i      (dir_rsp_loc),
      .moved_i        (dir_moved),
      .pool_read_o    (stream_pool_read),
      .pool_level_o   (stream_pool_level),
      .pool_rec_i     (pool_rrec),
      .pending_valid_i(pending_valid),
      .pending_key_i  (pending_key),
      .accept_i       (accept),
      .accept_op_i    (req_i.op),
      .accept_key_i   (req_i.key),
      .change_valid_i (leaf_write),
      .change_create_i(create_done),
      .change_key_i   (s2_key),
      .write_valid_i  (issue_write),
      .write_level_i  (issue_req.level),
      .write_rec_i    (issue_req.rec),
      .known_key_i    (issue_req.key),
      .known_o        (known),
      .known_found_o  (known_found),
      .known_slot_o   (known_slot),
      // The top of book keeps the slot alone
      // verilator lint_off PINCONNECTEMPTY
      .known_level_o  (),
      // verilator lint_on PINCONNECTEMPTY
      .locate_key_i   (req_i.key),
      .locate_o       (locate)
  );

  // Summary, top of book and window start
  ame_level_summary u_summary (
      .clk_i,
      .rst_ni,
      .s1_valid_i       (s1_valid),
      .s1_key_i         (s1_key),
      .s1_delta_i       (s1_delta),
      .s1_old_start_i   (s1_old_start),
      .no_better_o      (no_better),
      .worse_valid_o    (worse_valid),
      .worse_word_o     (worse_word),
      .create_i         (create_done),
      .remove_i         (s2_remove),
      .key_i            (s2_key),
      .word_left_i      (word_left),
      .known_i          (remove_known),
      .known_found_i    (s2_known_found),
      .known_slot_i     (s2_known_slot),
      .best_i           (best_done),
      .best_instrument_i(best_instrument),
      .best_side_i      (best_side),
      .best_found_i     (best_found),
      .best_slot_i      (best_slot),
      .recenter_i       (s2_recenter),
      .new_start_i      (new_start),
      .recenter_ok_o    (recenter_ok),
      .walk_start_i,
      .walk_req_i,
      .walk_summary_o   (walk_summary),
      .tob_instr_i,
      .tob_side_i,
      .tob_valid_o,
      .tob_slot_o
  );

  // Leaf RAM
  ame_level_leaf u_leaf (
      .clk_i,
      .rst_ni,
      .init_busy_o  (leaf_init_busy),
      .write_i      (leaf_write),
      .write_addr_i (leaf_addr_of(s2_key)),
      .write_word_i (leaf_write_word),
      .next_write_i (s1_valid && (s1_op == LX_CREATE || s1_op == LX_REMOVE)),
      .next_addr_i  (leaf_addr_of(s1_key)),
      .drain_due_o  (leaf_drain_due),
      .search_read_i(best_leaf_req),
      .search_addr_i({best_leaf_instrument, best_leaf_side, best_leaf_word}),
      .stream_read_i(stream_leaf_req && stream_leaf_grant),
      .stream_addr_i(leaf_addr_of(stream_leaf_key)),
      .issue_read_i (issue_read),
      .issue_addr_i (leaf_addr_of(issue_req.key)),
      .rdata_o      (leaf_rdata)
  );

  // Checks
  // A search delays the answers behind it by four cycles
  localparam int unsigned MaxOutstanding = RemoveDepth + 3 + 4;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1) + 1;

  logic [OutstandingW-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(accept) - OutstandingW'(rsp_valid_o);
    end
  end

  `AME_ASSERT_HANDSHAKE(ReqHandshake_A, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `AME_ASSERT(NoReqBeforeInit_A, req_ready_o |-> init_done_o, clk_i, rst_ni)
  `AME_ASSERT(RspHasReq_A, rsp_valid_o |-> outstanding_q != '0, clk_i, rst_ni)
  `AME_ASSERT(OutstandingBound_A, outstanding_q <= OutstandingW'(MaxOutstanding), clk_i, rst_ni)
  `AME_ASSERT(QueueFirst_A, issue && queue_valid |-> issue_req.op == LX_REMOVE, clk_i, rst_ni)
  `AME_ASSERT(OthersBehindQueue_A, accept && req_i.op != LX_REMOVE |-> !queue_valid, clk_i, rst_ni)
  `AME_ASSERT(SummaryStillAtRemove_A,
              s1_valid && s1_op == LX_REMOVE |-> !(create_done || s2_remove || s2_recenter), clk_i,
              rst_ni)
  `AME_ASSERT(PoolBound_A, pool_in_use <= (LevelW + 1)'(NumLevels), clk_i, rst_ni)
  `AME_ASSERT(StashBound_A, dir_stash_count <= 4'd8, clk_i, rst_ni)
  `AME_ASSERT(TopBookKnown_A, tob_valid_o |-> !$isunknown(tob_slot_o), clk_i, rst_ni)

  // Summary bits against the leaf words
  logic       leaf_written_q;
  leaf_addr_t leaf_written_addr_q;
  logic       leaf_written_nonzero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_written_q <= 1'b0;
    end else begin
      leaf_written_q <= leaf_write;
    end
  end

  always_ff @(posedge clk_i) begin
    leaf_written_addr_q <= leaf_addr_of(s2_key);
    leaf_written_nonzero_q <= |leaf_write_word;
  end

  `AME_ASSERT(SummaryOnRead_A,
              s2_valid && (s2_op == LX_CREATE || s2_op == LX_REMOVE) |->
              u_summary.summary_q[{s2_key.instrument, s2_key.side}][s2_key.slot[SlotW-1:BitW]] ==
              |u_pipeline.s2_leaf_q, clk_i, rst_ni)
  `AME_ASSERT(SummaryOnWrite_A,
              leaf_written_q |->
              u_summary.summary_q[leaf_written_addr_q[LeafAddrW-1:WordW]][leaf_written_addr_q[WordW-1:0]] ==
              leaf_written_nonzero_q, clk_i, rst_ni)

  // The best level found from the summary and the leaf word against the top of book, which holds
  // every earlier change of the side unless a search of it is still in flight
  `AME_ASSERT(TopAgreesWithCache_A,
              s2_remove && !best_pair_busy |-> u_pipeline.remove_top ==
              (u_summary.tob_valid_q[{s2_key.instrument, s2_key.side}] &&
               u_summary.tob_slot_q[{s2_key.instrument, s2_key.side}] == s2_key.slot), clk_i,
              rst_ni)
  `AME_COVER(SearchesOverlap_C, search_start && best_busy, clk_i, rst_ni)
  `AME_COVER(SearchBehindSearchSameSide_C, search_start && best_pair_busy, clk_i, rst_ni)
  `AME_COVER(KnownBehindSearch_C, u_pipeline.remove_top && u_pipeline.s2_known_q && best_pair_busy,
             clk_i, rst_ni)

  // The summary unit's copies of the walked pairs
  for (genvar w = 0; w < NumWalks; w++) begin : g_walk_check
    `AME_ASSERT(WalkPairCopy_A,
                walk_valid_o[w] |->
                u_summary.walk_pair_q[w] == {walk_pair[w].instrument, walk_pair[w].side}, clk_i,
                rst_ni)
  end

  `AME_COVER(RemovesBackToBack_C, accept && req_i.op == LX_REMOVE && $past
             (accept && req_i.op == LX_REMOVE), clk_i, rst_ni)

endmodule
