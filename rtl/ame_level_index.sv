// Price-level index: leaf bitmaps, per-side summaries, top of book, directory and level pool.
//
// Requests run down a three-stage pipeline (RAM issue, RAM data, decide) and answer in order three
// cycles after they enter it. FIND, READ and WRITE go back to back. CREATE, REMOVE and RECENTER
// modify state, so nothing enters behind them until their writes have issued. Removes are taken
// every cycle into a small queue in front of the pipeline, and the other requests wait for that
// queue to empty. The level stream borrows the leaf RAM, directory and pool in cycles where the
// pipeline does not need them. A REMOVE of the best level takes the new best from a best-first
// walk over that side when one has it, and otherwise searches the summary and leaf words for it.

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
    output slot_t                      tob_slot_o,
    output level_id_t                  tob_level_o
);

  localparam int unsigned NumPairs = 2 * NumInstr;
  localparam int unsigned PairW = InstrW + 1;
  localparam int unsigned WordW = $clog2(WindowWords);
  localparam int unsigned BitW = SlotW - WordW;
  localparam int unsigned LeafAddrW = PairW + WordW;

  typedef logic [PairW-1:0] pair_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [LeafAddrW-1:0] leaf_addr_t;
  typedef logic [WindowWords-1:0] summary_t;
  typedef logic [2**BitW-1:0] leaf_word_t;

  function automatic pair_t pair_of(instr_t instrument, side_e side);
    return {instrument, side};
  endfunction

  function automatic leaf_addr_t leaf_addr_of(level_key_t key);
    return {key.instrument, key.side, key.slot[SlotW-1:BitW]};
  endfunction

  // Offset of a slot from the window start, in ticks
  function automatic slot_t offset_of(slot_t slot, word_t start);
    return slot - {start, {BitW{1'b0}}};
  endfunction

  // State
  summary_t                     summary           [   NumPairs];
  logic       [   NumPairs-1:0] tob_valid;
  slot_t                        tob_slot          [   NumPairs];
  level_id_t                    tob_level         [   NumPairs];
  word_t                        start             [   NumInstr];
  logic                         recenter_ok;

  logic                         leaf_init_busy;

  logic                         s1_valid_q;
  lx_req_t                      s1_req_q;
  logic                         s1_avail_q;
  level_id_t                    s1_alloc_q;

  logic                         s2_valid_q;
  lx_req_t                      s2_req_q;
  logic                         s2_avail_q;
  level_id_t                    s2_alloc_q;
  leaf_word_t                   s2_leaf_q;
  level_rec_t                   s2_rec_q;
  logic                         s2_tob_valid_q;
  slot_t                        s2_tob_slot_q;
  word_t                        s2_start_q;
  summary_t                     s2_summary_q;
  price_t                       s2_delta_q;
  logic                         s2_known_q;
  logic                         s2_known_found_q;
  slot_t                        s2_known_slot_q;
  level_id_t                    s2_known_level_q;

  logic                         rsp_valid_q;
  lx_rsp_t                      rsp_q;

  // Submodules
  logic                         dir_init_done;
  logic                         dir_busy;
  logic                         dir_find_busy;
  logic                         dir_cmd_valid;
  lx_op_e                       dir_cmd_op;
  level_key_t                   dir_cmd_key;
  logic                         dir_rsp_valid;
  logic                         dir_rsp_hit;
  logic                         dir_rsp_full;
  level_id_t                    dir_rsp_level;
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

  leaf_word_t                   leaf_rdata;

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
  level_id_t                    known_level;

  logic                         best_busy;
  logic                         best_leaf_req;
  word_t                        best_leaf_word;
  logic                         best_find;
  level_key_t                   best_find_key;
  logic                         best_done;
  logic                         best_found;
  slot_t                        best_slot;
  level_id_t                    best_level;
  instr_t                       best_instrument;
  side_e                        best_side;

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
      .cmd_valid_i  (dir_cmd_valid),
      .cmd_op_i     (dir_cmd_op),
      .cmd_key_i    (dir_cmd_key),
      .cmd_level_i  (pool_alloc_level),
      .rsp_valid_o  (dir_rsp_valid),
      .rsp_hit_o    (dir_rsp_hit),
      .rsp_full_o   (dir_rsp_full),
      .rsp_level_o  (dir_rsp_level),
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




  // Pipeline entry
  logic    accept;
  logic    issue;
  lx_req_t issue_req;
  logic    queue_valid;

  assign init_done_o = dir_init_done && !leaf_init_busy;

  // Stage 1: RAM data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_req_q   <= issue_req;
      s1_avail_q <= pool_avail;
      s1_alloc_q <= pool_alloc_level;
    end
  end

  // Stage 2: decide inputs
  // The walk's answer for a removal of the best level is taken here, a cycle before the decide,
  // because the consumer that removed the level often starts its walk again in the next cycle.
  // Nothing else modifies the book while the remove is in the pipeline, so the answer holds.
  pair_t  s1_pair;
  price_t s1_delta;

  assign s1_pair  = pair_of(s1_req_q.key.instrument, s1_req_q.key.side);
  assign s1_delta = (s1_req_q.new_base >>> BitW) - (s1_req_q.old_base >>> BitW);

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_req_q <= s1_req_q;
      s2_avail_q <= s1_avail_q;
      s2_alloc_q <= s1_alloc_q;
      s2_leaf_q <= leaf_rdata;
      s2_rec_q <= pool_rrec;
      s2_tob_valid_q <= tob_valid[s1_pair];
      s2_tob_slot_q <= tob_slot[s1_pair];
      s2_start_q <= start[s1_req_q.key.instrument];
      s2_summary_q <= summary[{s1_req_q.key.instrument, SIDE_BUY}]
                    | summary[{s1_req_q.key.instrument, SIDE_SELL}];
      s2_delta_q <= s1_delta;
      s2_known_q <= known;
      s2_known_found_q <= known_found;
      s2_known_slot_q <= known_slot;
      s2_known_level_q <= known_level;
    end
  end

  // Stage 3: decide
  logic       s2_create;
  logic       s2_remove;
  logic       s2_recenter;
  logic       create_done;
  logic       remove_top;
  pair_t      s2_pair;
  word_t      s2_word;
  leaf_word_t s2_bit;
  leaf_word_t created_word;
  leaf_word_t removed_word;
  slot_t      new_offset;
  slot_t      best_offset;
  logic       create_better;
  level_rec_t create_rec;

  assign s2_create    = s2_valid_q && s2_req_q.op == LX_CREATE;
  assign s2_remove    = s2_valid_q && s2_req_q.op == LX_REMOVE;
  assign s2_recenter  = s2_valid_q && s2_req_q.op == LX_RECENTER;
  assign s2_pair      = pair_of(s2_req_q.key.instrument, s2_req_q.key.side);
  assign s2_word      = s2_req_q.key.slot[SlotW-1:BitW];
  assign s2_bit       = leaf_word_t'(1) << s2_req_q.key.slot[BitW-1:0];

  assign create_done  = s2_create && s2_avail_q && !dir_rsp_full;
  assign created_word = s2_leaf_q | s2_bit;
  assign removed_word = s2_leaf_q & ~s2_bit;
  assign remove_top   = s2_remove && s2_tob_valid_q && s2_tob_slot_q == s2_req_q.key.slot;

  always_comb begin
    new_offset  = offset_of(s2_req_q.key.slot, s2_start_q);
    best_offset = offset_of(s2_tob_slot_q, s2_start_q);
    if (!s2_tob_valid_q) begin
      create_better = 1'b1;
    end else if (s2_req_q.key.side == SIDE_BUY) begin
      create_better = new_offset > best_offset;
    end else begin
      create_better = new_offset < best_offset;
    end
    create_rec = s2_req_q.rec;
    create_rec.key = s2_req_q.key;
  end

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

  ame_level_best u_best (
      .clk_i,
      .rst_ni,
      .start_i       (search_start),
      .instrument_i  (s2_req_q.key.instrument),
      .side_i        (s2_req_q.key.side),
      .window_start_i(s2_start_q),
      .word_i        (s2_word),
      .own_worse_i   (own_worse),
      .instrument_o  (best_instrument),
      .side_o        (best_side),
      .summary_i     (summary[pair_of(best_instrument, best_side)]),
      .busy_o        (best_busy),
      .leaf_req_o    (best_leaf_req),
      .leaf_word_o   (best_leaf_word),
      .leaf_rdata_i  (leaf_rdata),
      .find_o        (best_find),
      .find_key_o    (best_find_key),
      .dir_valid_i   (dir_rsp_valid),
      .dir_hit_i     (dir_rsp_hit),
      .dir_level_i   (dir_rsp_level),
      .done_o        (best_done),
      .found_o       (best_found),
      .slot_o        (best_slot),
      .level_o       (best_level)
  );


  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      walk_summary[w] = summary[pair_of(walk_pair[w].instrument, walk_pair[w].side)];
    end
  end

  // Requests between acceptance and their write: the two pipeline stages and the queued removes
  localparam int unsigned NumPending = 2 + RemoveDepth;

  logic       [NumPending-1:0] pending_valid;
  level_key_t                  pending_key   [NumPending];

  always_comb begin
    pending_valid[0] = s1_valid_q && (s1_req_q.op == LX_CREATE || s1_req_q.op == LX_REMOVE);
    pending_valid[1] = s2_create || s2_remove;
    pending_key[0]   = s1_req_q.key;
    pending_key[1]   = s2_req_q.key;
    for (int q = 0; q < RemoveDepth; q++) begin
      pending_valid[2+q] = queue_entry_valid[q];
      pending_key[2+q]   = queue_entry_key[q];
    end
  end

  // The walk history covers every queued remove and four levels more
  ame_level_stream #(
      .NumPending (NumPending),
      .Kept       (RemoveDepth + 4),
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
      .pool_read_o    (stream_pool_read),
      .pool_level_o   (stream_pool_level),
      .pool_rec_i     (pool_rrec),
      .pending_valid_i(pending_valid),
      .pending_key_i  (pending_key),
      .change_valid_i (create_done || s2_remove),
      .change_create_i(create_done),
      .change_key_i   (s2_req_q.key),
      .write_valid_i  (issue && issue_req.op == LX_WRITE),
      .write_level_i  (issue_req.level),
      .write_rec_i    (issue_req.rec),
      .known_key_i    (s1_req_q.key),
      .known_o        (known),
      .known_found_o  (known_found),
      .known_slot_o   (known_slot),
      .known_level_o  (known_level)
  );

  // Summary, top of book and window start
  ame_level_summary u_summary (
      .clk_i,
      .rst_ni,
      .create_i         (create_done),
      .better_i         (create_better),
      .remove_i         (s2_remove),
      .key_i            (s2_req_q.key),
      .new_level_i      (s2_alloc_q),
      .word_left_i      (|removed_word),
      .known_i          (remove_known),
      .known_found_i    (s2_known_found_q),
      .known_slot_i     (s2_known_slot_q),
      .known_level_i    (s2_known_level_q),
      .best_i           (best_done),
      .best_instrument_i(best_instrument),
      .best_side_i      (best_side),
      .best_found_i     (best_found),
      .best_slot_i      (best_slot),
      .best_level_i     (best_level),
      .recenter_i       (s2_recenter),
      .delta_i          (s2_delta_q),
      .old_start_i      (s2_req_q.old_base[SlotW-1:BitW]),
      .new_start_i      (s2_req_q.new_base[SlotW-1:BitW]),
      .both_summaries_i (s2_summary_q),
      .recenter_ok_o    (recenter_ok),
      .summary_o        (summary),
      .tob_valid_o      (tob_valid),
      .tob_slot_o       (tob_slot),
      .tob_level_o      (tob_level),
      .start_o          (start)
  );

  assign tob_valid_o = tob_valid[{tob_instr_i, tob_side_i}];
  assign tob_slot_o  = tob_slot[{tob_instr_i, tob_side_i}];
  assign tob_level_o = tob_level[{tob_instr_i, tob_side_i}];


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
      .queue_valid_o      (queue_valid),
      .queue_entry_valid_o(queue_entry_valid),
      .queue_entry_key_o  (queue_entry_key),
      .s1_valid_i         (s1_valid_q),
      .s1_op_i            (s1_req_q.op),
      .s2_valid_i         (s2_valid_q),
      .s2_op_i            (s2_req_q.op),
      .s2_level_i         (s2_req_q.level),
      .create_done_i      (create_done),
      .s2_remove_i        (s2_remove),
      .create_rec_i       (create_rec),
      .best_busy_i        (best_busy),
      .best_find_i        (best_find),
      .best_find_key_i    (best_find_key),
      .stream_leaf_req_i  (stream_leaf_req),
      .stream_leaf_grant_o(stream_leaf_grant),
      .stream_find_req_i  (stream_find_req),
      .stream_find_key_i  (stream_find_key),
      .stream_find_grant_o(stream_find_grant),
      .stream_pool_read_i (stream_pool_read),
      .stream_pool_level_i(stream_pool_level),
      .dir_busy_i         (dir_busy),
      .dir_find_busy_i    (dir_find_busy),
      .dir_cmd_valid_o    (dir_cmd_valid),
      .dir_cmd_op_o       (dir_cmd_op),
      .dir_cmd_key_o      (dir_cmd_key),
      .pool_avail_i       (pool_avail),
      .pool_read_o        (pool_read),
      .pool_write_o       (pool_write),
      .pool_link_read_o   (pool_link_read),
      .pool_alloc_o       (pool_alloc),
      .pool_free_o        (pool_free),
      .pool_level_o       (pool_level),
      .pool_wrec_o        (pool_wrec)
  );

  // Leaf RAM
  ame_level_leaf u_leaf (
      .clk_i,
      .rst_ni,
      .init_busy_o  (leaf_init_busy),
      .write_i      (create_done || s2_remove),
      .write_addr_i (leaf_addr_of(s2_req_q.key)),
      .write_word_i (s2_remove ? removed_word : created_word),
      .search_read_i(best_leaf_req),
      .search_addr_i({pair_of(best_instrument, best_side), best_leaf_word}),
      .stream_read_i(stream_leaf_req && stream_leaf_grant),
      .stream_addr_i(leaf_addr_of(stream_leaf_key)),
      .issue_read_i (issue && (issue_req.op == LX_CREATE || issue_req.op == LX_REMOVE)),
      .issue_addr_i (leaf_addr_of(issue_req.key)),
      .rdata_o      (leaf_rdata)
  );

  // Responses
  logic pipe_answer;

  assign pipe_answer = s2_valid_q && !search_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= pipe_answer || best_done;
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
          rsp_q.ok <= dir_rsp_hit;
          rsp_q.level <= dir_rsp_level;
        end
        LX_CREATE: begin
          rsp_q.ok <= create_done;
          rsp_q.full <= !create_done;
          rsp_q.level <= s2_alloc_q;
        end
        LX_REMOVE: rsp_q.ok <= dir_rsp_hit;
        LX_RECENTER: rsp_q.ok <= recenter_ok;
        default: ;
      endcase
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Checks
  localparam int unsigned OutstandingW = $clog2(RemoveDepth + 4) + 1;

  logic       [OutstandingW-1:0] outstanding_q;
  logic                          leaf_written_q;
  leaf_addr_t                    leaf_written_addr_q;
  logic                          leaf_written_nonzero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q  <= '0;
      leaf_written_q <= 1'b0;
    end else begin
      outstanding_q  <= outstanding_q + OutstandingW'(accept) - OutstandingW'(rsp_valid_q);
      leaf_written_q <= create_done || s2_remove;
    end
  end

  always_ff @(posedge clk_i) begin
    leaf_written_addr_q <= leaf_addr_of(s2_req_q.key);
    leaf_written_nonzero_q <= |(s2_remove ? removed_word : created_word);
  end

  `AME_ASSERT_HANDSHAKE(ReqHandshake_A, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `AME_ASSERT(NoReqBeforeInit_A, req_ready_o |-> init_done_o, clk_i, rst_ni)
  `AME_ASSERT(RspHasReq_A, rsp_valid_q |-> outstanding_q != '0, clk_i, rst_ni)
  `AME_ASSERT(OutstandingBound_A, outstanding_q <= OutstandingW'(RemoveDepth + 3), clk_i, rst_ni)
  `AME_ASSERT(OneRspSource_A, !(pipe_answer && best_done), clk_i, rst_ni)
  `AME_ASSERT(QueueFirst_A, issue && queue_valid |-> issue_req.op == LX_REMOVE, clk_i, rst_ni)
  `AME_ASSERT(OthersBehindQueue_A, accept && req_i.op != LX_REMOVE |-> !queue_valid, clk_i, rst_ni)
  `AME_ASSERT(SearchAlone_A, search_start |-> !best_busy && !s1_valid_q, clk_i, rst_ni)
  `AME_ASSERT(KnownBestAfter_A,
              remove_known |-> !s2_known_found_q || s2_known_slot_q != s2_req_q.key.slot, clk_i,
              rst_ni)
  `AME_ASSERT(StreamDirQuiet_A, $past(best_find) |-> !$past(stream_find_req && stream_find_grant),
              clk_i, rst_ni)
  `AME_ASSERT(DirAnswersInStage_A,
              s2_valid_q && (s2_req_q.op == LX_FIND || s2_req_q.op == LX_REMOVE) |-> dir_rsp_valid,
              clk_i, rst_ni)
  `AME_ASSERT(CreateBitClear_A, create_done |-> (s2_leaf_q & s2_bit) == '0, clk_i, rst_ni)
  `AME_ASSERT(RemoveBitSet_A, s2_remove |-> (s2_leaf_q & s2_bit) != '0, clk_i, rst_ni)
  `AME_ASSERT(SummaryOnRead_A,
              (s2_create || s2_remove) |-> summary[s2_pair][s2_word] == |s2_leaf_q, clk_i, rst_ni)
  `AME_ASSERT(
      SummaryOnWrite_A,
      leaf_written_q |-> summary[leaf_written_addr_q[LeafAddrW-1:WordW]][leaf_written_addr_q[WordW-1:0]] == leaf_written_nonzero_q,
      clk_i, rst_ni)
  `AME_ASSERT(PoolBound_A, pool_in_use <= (LevelW + 1)'(NumLevels), clk_i, rst_ni)
  `AME_ASSERT(StashBound_A, dir_stash_count <= 4'd8, clk_i, rst_ni)
  `AME_ASSERT(TopBookKnown_A, tob_valid_o |-> !$isunknown({tob_slot_o, tob_level_o}), clk_i, rst_ni)
  `AME_COVER(RemovesBackToBack_C, accept && req_i.op == LX_REMOVE && $past
             (accept && req_i.op == LX_REMOVE), clk_i, rst_ni)

endmodule
