// Price-level index: leaf bitmaps, per-side summaries, top of book, directory and level pool.
//
// Requests run down a three-stage pipeline (RAM issue, RAM data, decide) and answer in order
// three cycles after acceptance. FIND, READ and WRITE go back to back. CREATE, REMOVE and
// RECENTER modify state, so we accept nothing behind them until their writes have issued, which
// keeps every RAM access in request order and needs no forwarding. The level stream borrows the
// leaf RAM, directory and pool in cycles where no request is taken. A REMOVE of the best level
// takes the new best from a best-first walk over that side when one has it, and otherwise
// searches the summary and leaf word for it.

`include "ame_assert.svh"

module ame_level_index
  import ame_pkg::*;
#(
    parameter int unsigned DirKickSteps = 2,
    parameter bit          FeatAuction  = DefFeatAuction
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic       init_done_o,
    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  lx_req_t    req_i,
    output logic       rsp_valid_o,
    output lx_rsp_t    rsp_o,
    input  logic        [NumWalks-1:0] walk_start_i,
    input  walk_req_t                  walk_req_i    [NumWalks],
    output logic        [NumWalks-1:0] walk_valid_o,
    input  logic        [NumWalks-1:0] walk_ready_i,
    output walk_level_t                walk_o        [NumWalks],
    input  logic        [NumWalks-1:0] walk_stop_i,
    input  instr_t     tob_instr_i,
    input  side_e      tob_side_i,
    output logic       tob_valid_o,
    output slot_t      tob_slot_o,
    output level_id_t  tob_level_o
);

  localparam int unsigned NumPairs = 2 * NumInstr;
  localparam int unsigned PairW = InstrW + 1;
  localparam int unsigned WordW = $clog2(WindowWords);
  localparam int unsigned BitW = SlotW - WordW;
  localparam int unsigned LeafDepth = NumPairs * WindowWords;
  localparam int unsigned LeafAddrW = PairW + WordW;

  typedef logic [PairW-1:0] pair_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [LeafAddrW-1:0] leaf_addr_t;
  typedef logic [WindowWords-1:0] summary_t;
  typedef logic [2**BitW-1:0] leaf_word_t;

  typedef struct packed {
    logic      valid;
    slot_t     slot;
    level_id_t level;
  } tob_t;

  typedef enum logic [3:0] {
    RC_IDLE,
    RC_SCAN,
    RC_READ,
    RC_WAIT,
    RC_ENCODE,
    RC_FIND,
    RC_DIR
  } recompute_state_e;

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
  summary_t                    summary_q        [  NumPairs];
  tob_t                        tob_q            [  NumPairs];
  word_t                       start_q          [  NumInstr];

  logic                        leaf_init_busy_q;
  leaf_addr_t                  leaf_init_addr_q;

  logic                        s1_valid_q;
  lx_req_t                     s1_req_q;
  logic                        s1_avail_q;
  level_id_t                   s1_alloc_q;

  logic                        s2_valid_q;
  lx_req_t                     s2_req_q;
  logic                        s2_avail_q;
  level_id_t                   s2_alloc_q;
  leaf_word_t                  s2_leaf_q;
  level_rec_t                  s2_rec_q;
  logic                        s2_tob_valid_q;
  slot_t                       s2_tob_slot_q;
  word_t                       s2_start_q;
  summary_t                    s2_summary_q;
  price_t                      s2_delta_q;

  recompute_state_e            rc_state_q;
  pair_t                       rc_pair_q;
  word_t                       rc_start_q;
  word_t                       rc_bound_q;
  word_t                       rc_word_index_q;
  leaf_word_t                  rc_word_q;
  slot_t                       rc_slot_q;

  logic                        rsp_valid_q;
  lx_rsp_t                     rsp_q;

  // Submodules
  logic                        dir_init_done;
  logic                        dir_busy;
  logic                        dir_find_busy;
  logic                        dir_cmd_valid;
  lx_op_e                      dir_cmd_op;
  level_key_t                  dir_cmd_key;
  logic                        dir_rsp_valid;
  logic                        dir_rsp_hit;
  logic                        dir_rsp_full;
  level_id_t                   dir_rsp_level;
  logic             [     3:0] dir_stash_count;

  logic                        pool_read;
  logic                        pool_write;
  level_id_t                   pool_level;
  level_rec_t                  pool_wrec;
  level_rec_t                  pool_rrec;
  logic                        pool_avail;
  level_id_t                   pool_alloc_level;
  logic                        pool_link_read;
  logic                        pool_alloc;
  logic                        pool_free;
  logic             [LevelW:0] pool_in_use;

  logic                        leaf_req;
  logic                        leaf_we;
  leaf_addr_t                  leaf_addr;
  leaf_word_t                  leaf_wdata;
  leaf_word_t                  leaf_rdata;

  level_key_t                  walk_pair        [  NumWalks];
  summary_t                    walk_summary     [  NumWalks];
  logic                        stream_leaf_req;
  level_key_t                  stream_leaf_key;
  logic                        stream_leaf_grant;
  logic                        stream_find_req;
  level_key_t                  stream_find_key;
  logic                        stream_find_grant;
  logic                        stream_pool_read;
  level_id_t                   stream_pool_level;
  logic                        stream_take;
  logic                        known;
  logic                        known_found;
  slot_t                       known_slot;
  level_id_t                   known_level;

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

  ame_ram_sp #(
      .DEPTH(LeafDepth),
      .WIDTH($bits(leaf_word_t))
  ) u_leaf_ram (
      .clk_i  (clk_i),
      .req_i  (leaf_req),
      .we_i   (leaf_we),
      .addr_i (leaf_addr),
      .wdata_i(leaf_wdata),
      .rdata_o(leaf_rdata)
  );

  // Acceptance
  // The stream goes ahead of the request port. It only asks while a walk's queue has room, and a
  // request waits only for the RAMs that it uses in its accept cycle.
  logic accept;
  logic modify_pending;
  logic block;
  logic stream_conflict;

  function automatic logic modifies(lx_op_e op);
    return op == LX_CREATE || op == LX_REMOVE || op == LX_RECENTER;
  endfunction

  assign modify_pending = (s1_valid_q && modifies(
      s1_req_q.op
  )) || (s2_valid_q && modifies(
      s2_req_q.op
  ));
  assign block = modify_pending || rc_state_q != RC_IDLE || dir_busy;
  assign init_done_o = dir_init_done && !leaf_init_busy_q;
  assign req_ready_o = init_done_o && !block && !stream_conflict;
  assign accept = req_valid_i && req_ready_o;

  // Stage 1: RAM data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_req_q   <= req_i;
      s1_avail_q <= pool_avail;
      s1_alloc_q <= pool_alloc_level;
    end
  end

  // Stage 2: decide inputs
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
      s2_tob_valid_q <= tob_q[s1_pair].valid;
      s2_tob_slot_q <= tob_q[s1_pair].slot;
      s2_start_q <= start_q[s1_req_q.key.instrument];
      s2_summary_q <= summary_q[{s1_req_q.key.instrument, SIDE_BUY}]
                    | summary_q[{s1_req_q.key.instrument, SIDE_SELL}];
      s2_delta_q <= s1_delta;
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

  // Recenter check
  // A word leaves the window when its 64-tick block is in the old window and not in the new one.
  // A shift of eight or more blocks either way moves every word out.
  logic           shift_far;
  logic     [3:0] shift_blocks;
  summary_t       leave_rel;
  summary_t       leave_mask;
  word_t          old_start;
  logic           recenter_ok;

  always_comb begin
    shift_far = !(&s2_delta_q[31:3] || !(|s2_delta_q[31:3]));
    shift_blocks = s2_delta_q[3:0];
    old_start = s2_req_q.old_base[SlotW-1:BitW];
    if (shift_far) begin
      leave_rel = '1;
    end else if (!shift_blocks[3]) begin
      leave_rel = summary_t'((9'd1 << shift_blocks[2:0]) - 9'd1);
    end else begin
      leave_rel = ~summary_t'((9'd1 << shift_blocks[2:0]) - 9'd1);
    end
    leave_mask  = summary_t'({leave_rel, leave_rel} >> (WindowWords - 32'(old_start)));
    recenter_ok = (s2_summary_q & leave_mask) == '0;
  end

  // Best-level search
  // A search looks for the best slot strictly worse than the removed one, first in the masked word of
  // that slot itself and then in the worse words that the summary marks. The best level was the
  // best slot, so after its removal the same search gives the new best.
  summary_t       rc_summary;
  summary_t       rc_rotated;
  summary_t       rc_worse_words;
  word_t          rc_bound_rel;
  logic           rc_found;
  word_t          rc_best_rel;
  word_t          rc_best_word;
  logic     [5:0] rc_bit;

  always_comb begin
    rc_summary   = summary_q[rc_pair_q];
    rc_rotated   = summary_t'({rc_summary, rc_summary} >> rc_start_q);
    rc_bound_rel = rc_bound_q - rc_start_q;
    if (rc_pair_q[0] == SIDE_BUY) begin
      rc_worse_words = summary_t'((9'd1 << rc_bound_rel) - 9'd1);
    end else begin
      rc_worse_words = ~summary_t'((9'd2 << rc_bound_rel) - 9'd1);
    end
    rc_rotated = rc_rotated & rc_worse_words;
    rc_found = |rc_rotated;

    // Bids take the highest offset, asks the lowest
    rc_best_rel = '0;
    if (rc_pair_q[0] == SIDE_BUY) begin
      for (int i = 0; i < WindowWords; i++) begin
        if (rc_rotated[i]) begin
          rc_best_rel = word_t'(i);
        end
      end
    end else begin
      for (int i = WindowWords - 1; i >= 0; i--) begin
        if (rc_rotated[i]) begin
          rc_best_rel = word_t'(i);
        end
      end
    end
    rc_best_word = rc_best_rel + rc_start_q;

    rc_bit = '0;
    if (rc_pair_q[0] == SIDE_BUY) begin
      for (int i = 0; i < 64; i++) begin
        if (rc_word_q[i]) begin
          rc_bit = 6'(i);
        end
      end
    end else begin
      for (int i = 63; i >= 0; i--) begin
        if (rc_word_q[i]) begin
          rc_bit = 6'(i);
        end
      end
    end
  end

  // Search start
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

  assign remove_known = remove_top && known;
  assign search_start = remove_top && !remove_known;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_state_q <= RC_IDLE;
    end else begin
      unique case (rc_state_q)
        RC_IDLE:   if (search_start) rc_state_q <= |own_worse ? RC_ENCODE : RC_SCAN;
        RC_SCAN:   rc_state_q <= rc_found ? RC_READ : RC_IDLE;
        RC_READ:   rc_state_q <= RC_WAIT;
        RC_WAIT:   rc_state_q <= RC_ENCODE;
        RC_ENCODE: rc_state_q <= RC_FIND;
        RC_FIND:   rc_state_q <= RC_DIR;
        RC_DIR:    if (dir_rsp_valid) rc_state_q <= RC_IDLE;
        default:   rc_state_q <= RC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_start) begin
      rc_pair_q       <= s2_pair;
      rc_start_q      <= s2_start_q;
      rc_bound_q      <= s2_word;
      rc_word_index_q <= s2_word;
      rc_word_q       <= own_worse;
    end
    if (rc_state_q == RC_SCAN) begin
      rc_word_index_q <= rc_best_word;
    end
    if (rc_state_q == RC_WAIT) begin
      rc_word_q <= leaf_rdata;
    end
    if (rc_state_q == RC_ENCODE) begin
      rc_slot_q <= {rc_word_index_q, rc_bit};
    end
  end

  // Stream grants
  // Search states own the directory until their answer is back, so the stream waits them out.
  assign stream_leaf_grant = init_done_o && rc_state_q == RC_IDLE && !(create_done || s2_remove);
  assign stream_find_grant = init_done_o && rc_state_q == RC_IDLE && !dir_find_busy;
  assign stream_take = (stream_leaf_req && stream_leaf_grant) ||
      (stream_find_req && stream_find_grant) || stream_pool_read;

  always_comb begin
    unique case (req_i.op)
      LX_FIND:            stream_conflict = stream_find_req && stream_find_grant;
      LX_CREATE:          stream_conflict = stream_take;
      LX_REMOVE:          stream_conflict = (stream_find_req && stream_find_grant) ||
          (stream_leaf_req && stream_leaf_grant);
      LX_READ, LX_WRITE:  stream_conflict = stream_pool_read;
      default:            stream_conflict = stream_take;
    endcase
  end

  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      walk_summary[w] = summary_q[pair_of(walk_pair[w].instrument, walk_pair[w].side)];
    end
  end

  ame_level_stream #(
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
      .pending_valid_i({s2_create || s2_remove, s1_valid_q && (s1_req_q.op == LX_CREATE ||
                                                 s1_req_q.op == LX_REMOVE)}),
      .pending_key_i  ('{s1_req_q.key, s2_req_q.key}),
      .change_valid_i (create_done || s2_remove),
      .change_create_i(create_done),
      .change_key_i   (s2_req_q.key),
      .write_valid_i  (accept && req_i.op == LX_WRITE),
      .write_level_i  (req_i.level),
      .write_rec_i    (req_i.rec),
      .known_key_i    (s2_req_q.key),
      .known_o        (known),
      .known_found_o  (known_found),
      .known_slot_o   (known_slot),
      .known_level_o  (known_level)
  );

  // Summary, top of book and window start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPairs; p++) begin
        summary_q[p] <= '0;
        tob_q[p] <= '0;
      end
      for (int i = 0; i < NumInstr; i++) begin
        start_q[i] <= '0;
      end
    end else begin
      if (create_done) begin
        summary_q[s2_pair][s2_word] <= 1'b1;
        if (create_better) begin
          tob_q[s2_pair] <= '{valid: 1'b1, slot: s2_req_q.key.slot, level: s2_alloc_q};
        end
      end
      if (s2_remove) begin
        summary_q[s2_pair][s2_word] <= |removed_word;
      end
      if (remove_known) begin
        tob_q[s2_pair] <= '{valid: known_found, slot: known_slot, level: known_level};
      end
      if (rc_state_q == RC_SCAN && !rc_found) begin
        tob_q[rc_pair_q] <= '0;
      end
      if (rc_state_q == RC_DIR && dir_rsp_valid) begin
        tob_q[rc_pair_q] <= '{valid: 1'b1, slot: rc_slot_q, level: dir_rsp_level};
      end
      if (s2_recenter && recenter_ok) begin
        start_q[s2_req_q.key.instrument] <= s2_req_q.new_base[SlotW-1:BitW];
      end
    end
  end

  assign tob_valid_o = tob_q[{tob_instr_i, tob_side_i}].valid;
  assign tob_slot_o  = tob_q[{tob_instr_i, tob_side_i}].slot;
  assign tob_level_o = tob_q[{tob_instr_i, tob_side_i}].level;

  // Directory commands
  always_comb begin
    dir_cmd_valid = 1'b0;
    dir_cmd_op = req_i.op;
    dir_cmd_key = req_i.key;
    if (rc_state_q == RC_FIND) begin
      dir_cmd_valid = 1'b1;
      dir_cmd_op = LX_FIND;
      dir_cmd_key = '{
          instrument: rc_pair_q[PairW-1:1],
          side: side_e'(rc_pair_q[0]),
          slot: rc_slot_q
      };
    end else if (stream_find_req && stream_find_grant) begin
      dir_cmd_valid = 1'b1;
      dir_cmd_op = LX_FIND;
      dir_cmd_key = stream_find_key;
    end else if (accept) begin
      unique case (req_i.op)
        LX_FIND, LX_REMOVE: dir_cmd_valid = 1'b1;
        LX_CREATE:          dir_cmd_valid = pool_avail;
        default:            dir_cmd_valid = 1'b0;
      endcase
    end
  end

  // Level pool
  // The stream reads the record in the cycle the directory answers, from the registered bucket
  // words through the tag compare.
  always_comb begin
    pool_read = (accept && req_i.op == LX_READ) || stream_pool_read;
    pool_write = accept && req_i.op == LX_WRITE;
    pool_link_read = accept && req_i.op == LX_CREATE;
    pool_alloc = create_done;
    pool_free = s2_remove;
    pool_level = req_i.level;
    pool_wrec = req_i.rec;
    if (pool_alloc || pool_free) begin
      pool_level = s2_req_q.level;
      pool_wrec  = create_rec;
    end else if (stream_pool_read) begin
      pool_level = stream_pool_level;
    end
  end

  // Leaf RAM schedule
  ame_init_counter #(
      .Depth(LeafDepth)
  ) u_leaf_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .busy_o(leaf_init_busy_q),
      .addr_o(leaf_init_addr_q)
  );

  always_comb begin
    leaf_req = 1'b0;
    leaf_we = 1'b0;
    leaf_addr = leaf_addr_of(req_i.key);
    leaf_wdata = created_word;
    if (leaf_init_busy_q) begin
      leaf_req = 1'b1;
      leaf_we = 1'b1;
      leaf_addr = leaf_init_addr_q;
      leaf_wdata = '0;
    end else if (create_done || s2_remove) begin
      leaf_req = 1'b1;
      leaf_we = 1'b1;
      leaf_addr = leaf_addr_of(s2_req_q.key);
      leaf_wdata = s2_remove ? removed_word : created_word;
    end else if (rc_state_q == RC_READ) begin
      leaf_req  = 1'b1;
      leaf_addr = {rc_pair_q, rc_word_index_q};
    end else if (stream_leaf_req && stream_leaf_grant) begin
      leaf_req  = 1'b1;
      leaf_addr = leaf_addr_of(stream_leaf_key);
    end else if (accept && (req_i.op == LX_CREATE || req_i.op == LX_REMOVE)) begin
      leaf_req = 1'b1;
    end
  end

  // Responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= (s2_valid_q && !(remove_top && !remove_known)) ||
          (rc_state_q == RC_SCAN && !rc_found) || (rc_state_q == RC_DIR && dir_rsp_valid);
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
  logic       [2:0] outstanding_q;
  logic             leaf_written_q;
  leaf_addr_t       leaf_written_addr_q;
  logic             leaf_written_nonzero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q  <= '0;
      leaf_written_q <= 1'b0;
    end else begin
      outstanding_q  <= outstanding_q + 3'(accept) - 3'(rsp_valid_q);
      leaf_written_q <= leaf_req && leaf_we && !leaf_init_busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    leaf_written_addr_q <= leaf_addr;
    leaf_written_nonzero_q <= |leaf_wdata;
  end

  `AME_ASSERT_HANDSHAKE(ReqHandshake_A, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `AME_ASSERT(NoReqBeforeInit_A, req_ready_o |-> init_done_o, clk_i, rst_ni)
  `AME_ASSERT(RspHasReq_A, rsp_valid_q |-> outstanding_q != '0, clk_i, rst_ni)
  `AME_ASSERT(OutstandingBound_A, outstanding_q <= 3'd3, clk_i, rst_ni)
  `AME_ASSERT(OneRspSource_A, $onehot0({s2_valid_q && !(remove_top && !remove_known),
                                        rc_state_q == RC_SCAN && !rc_found,
                                        rc_state_q == RC_DIR && dir_rsp_valid}),
              clk_i, rst_ni)
  `AME_ASSERT(StreamApart_A, !(accept && stream_conflict), clk_i, rst_ni)
  `AME_ASSERT(SearchAlone_A, search_start |-> rc_state_q == RC_IDLE && !s1_valid_q, clk_i, rst_ni)
  `AME_ASSERT(KnownBestAfter_A, remove_known |-> !known_found || known_slot != s2_req_q.key.slot,
              clk_i, rst_ni)
  `AME_ASSERT(StreamDirQuiet_A, rc_state_q == RC_DIR |-> !$past(stream_find_req && stream_find_grant),
              clk_i, rst_ni)
  `AME_ASSERT(DirAnswersInStage_A,
              s2_valid_q && (s2_req_q.op == LX_FIND || s2_req_q.op == LX_REMOVE) |-> dir_rsp_valid,
              clk_i, rst_ni)
  `AME_ASSERT(CreateBitClear_A, create_done |-> (s2_leaf_q & s2_bit) == '0, clk_i, rst_ni)
  `AME_ASSERT(RemoveBitSet_A, s2_remove |-> (s2_leaf_q & s2_bit) != '0, clk_i, rst_ni)
  `AME_ASSERT(SummaryOnRead_A,
              (s2_create || s2_remove) |-> summary_q[s2_pair][s2_word] == |s2_leaf_q, clk_i, rst_ni)
  `AME_ASSERT(SummaryOnRecomputeRead_A,
              rc_state_q == RC_ENCODE |-> summary_q[rc_pair_q][rc_word_index_q] && |rc_word_q,
              clk_i, rst_ni)
  `AME_ASSERT(
      SummaryOnWrite_A,
      leaf_written_q |-> summary_q[leaf_written_addr_q[LeafAddrW-1:WordW]][leaf_written_addr_q[WordW-1:0]] == leaf_written_nonzero_q,
      clk_i, rst_ni)
  `AME_ASSERT(NewBestInDirectory_A, (rc_state_q == RC_DIR && dir_rsp_valid) |-> dir_rsp_hit, clk_i,
              rst_ni)
  `AME_ASSERT(PoolBound_A, pool_in_use <= (LevelW + 1)'(NumLevels), clk_i, rst_ni)
  `AME_ASSERT(StashBound_A, dir_stash_count <= 4'd8, clk_i, rst_ni)
  `AME_ASSERT(TopBookKnown_A, tob_valid_o |-> !$isunknown({tob_slot_o, tob_level_o}), clk_i, rst_ni)

endmodule
