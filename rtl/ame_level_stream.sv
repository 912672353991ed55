// Level stream: two independent walks over the levels of one instrument side, in price order.
//
// Each walk holds the leaf word it is scanning and takes one occupied slot per cycle from it,
// looking the next word up in the side's summary when the word runs dry. Every slot goes through
// a directory lookup and a level record read, three cycles in all, into a small queue that runs
// ahead of the consumer. Record writes are forwarded into the queued copies, and a level created
// or removed ahead of the consumer restarts the walk just behind the last entry popped, so every
// entry is exact when popped.

`include "ame_assert.svh"

module ame_level_stream
  import ame_pkg::*;
#(
    parameter int unsigned Depth       = 4,
    parameter int unsigned RemoveDepth = 16,
    parameter bit          FeatAuction = DefFeatAuction,
    // A pending key for each queued remove and the two requests in the pipeline, as the level
    // pipeline gives them, and a walk history that covers every queued remove and four levels more
    localparam int unsigned NumPending = 2 + RemoveDepth,
    localparam int unsigned Kept = RemoveDepth + 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [NumWalks-1:0] walk_start_i,
    input  walk_req_t                  walk_req_i    [NumWalks],
    output logic        [NumWalks-1:0] walk_valid_o,
    input  logic        [NumWalks-1:0] walk_ready_i,
    output walk_level_t                walk_o        [NumWalks],
    input  logic        [NumWalks-1:0] walk_stop_i,

    // Side summary of each walk's pair
    output level_key_t             walk_pair_o [NumWalks],
    input  logic       [WindowWords-1:0] summary_i   [NumWalks],

    // Leaf RAM read, data in the cycle after the grant
    output logic                   leaf_req_o,
    output level_key_t             leaf_key_o,
    input  logic                   leaf_grant_i,
    input  logic       [63:0]      leaf_rdata_i,

    // Directory lookup, answered two cycles after the grant, then the record read
    output logic       find_req_o,
    output level_key_t find_key_o,
    input  logic       find_grant_i,
    input  level_id_t  dir_level_i,
    input  lx_loc_t    dir_loc_i,
    input  logic       moved_i,
    output logic       pool_read_o,
    output level_id_t  pool_level_o,
    input  level_rec_t pool_rec_i,

    // Committed changes on the request channel. Pending entry 0 is the request in the stage after
    // the entry, entry 1 the one in the decide stage, whose change goes out on change_* in that
    // cycle, and the others the queued removes. A request taken with accept_i is pending from the
    // next cycle if it creates or removes a level.
    input logic       [NumPending-1:0] pending_valid_i,
    input level_key_t                  pending_key_i   [NumPending],
    input logic       accept_i,
    input lx_op_e     accept_op_i,
    input level_key_t accept_key_i,
    input logic       change_valid_i,
    input logic       change_create_i,
    input level_key_t change_key_i,
    input logic       write_valid_i,
    input level_id_t  write_level_i,
    input level_rec_t write_rec_i,

    // Best level after a removal of the given best slot, when a walk knows it, asked with the key
    // of the request entering the pipeline and answered in the cycle after
    input  level_key_t known_key_i,
    output logic       known_o,
    output logic       known_found_o,
    output slot_t      known_slot_o,
    output level_id_t  known_level_o,

    // Directory place of a level that a walk popped, for a remove taken in the cycle before
    input  level_key_t locate_key_i,
    output lx_loc_t    locate_o
);

  localparam int unsigned WordW = $clog2(WindowWords);
  localparam int unsigned BitW = SlotW - WordW;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned EpochW = 2;

  typedef logic [WordW-1:0] word_t;
  typedef logic [2**BitW-1:0] leaf_word_t;
  typedef logic [WindowWords-1:0] summary_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [PtrW:0] count_t;

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_WORD_PICK,
    SCAN_LEAF_WAIT,
    SCAN_BITS,
    SCAN_LAST,
    SCAN_END
  } scan_state_e;

  // Lookup in flight, one per stage
  typedef struct packed {
    logic  valid;
    logic  walk;
    epoch_t epoch;
    slot_t slot;
    price_t price;
    level_id_t level;
    lx_loc_t loc;
  } lookup_t;

  // Price of a slot in a window, without a carry chain behind the subtract
  function automatic price_t level_price(price_t base, slot_t slot);
    logic [31-SlotW:0] upper;
    upper = base[31:SlotW];
    if (slot < base[SlotW-1:0]) begin
      upper = upper + 1'b1;
    end
    return price_t'({upper, slot});
  endfunction

  // Walk state
  logic        [NumWalks-1:0] active_q;
  walk_req_t                  req_q          [NumWalks];
  logic        [NumWalks-1:0] descending_q;
  epoch_t                     epoch_q        [NumWalks];

  scan_state_e                scan_q         [NumWalks];
  word_t                      cursor_q       [NumWalks];
  leaf_word_t                 limit_q        [NumWalks];
  word_t                      word_q         [NumWalks];
  leaf_word_t                 bits_q         [NumWalks];

  // Where a restart resumes: the whole window, from a slot inclusive, or after a popped slot
  // The next bit of the held word is picked a cycle ahead, so the lookup key comes from flops
  logic        [    BitW-1:0] pick_q         [NumWalks];

  logic        [NumWalks-1:0] resume_all_q;
  logic        [NumWalks-1:0] resume_inclusive_q;
  slot_t                      resume_slot_q  [NumWalks];

  // The last entries popped, newest first, for the best level after a removal. The consumer
  // may pop several levels past the one whose removal is still queued or on its way.
  logic        [NumWalks-1:0] history_q;
  logic        [    Kept-1:0] kept_valid_q   [NumWalks];
  logic        [    Kept-1:0] kept_end_q     [NumWalks];
  logic        [    Kept-1:0] kept_gone_q    [NumWalks];
  slot_t                      kept_slot_q    [NumWalks] [Kept];
  level_id_t                  kept_level_q   [NumWalks] [Kept];
  lx_loc_t                    kept_loc_q     [NumWalks] [Kept];

  walk_level_t                queue_q        [NumWalks] [Depth];
  lx_loc_t                    queue_loc_q    [NumWalks] [Depth];
  logic        [    PtrW-1:0] read_ptr_q     [NumWalks];
  logic        [    PtrW-1:0] write_ptr_q    [NumWalks];
  count_t                     count_q        [NumWalks];

  lookup_t                    stage1_q;
  lookup_t                    stage2_q;
  lookup_t                    stage3_q;

  // Offsets in the window, so that price order is offset order
  function automatic slot_t offset_of(slot_t slot, word_t start);
    return slot - {start, {BitW{1'b0}}};
  endfunction

  function automatic logic [BitW-1:0] first_bit(leaf_word_t bits, logic descending);
    logic [BitW-1:0] index;
    index = '0;
    if (descending) begin
      for (int i = 0; i < 2 ** BitW; i++) begin
        if (bits[i]) begin
          index = BitW'(i);
        end
      end
    end else begin
      for (int i = 2 ** BitW - 1; i >= 0; i--) begin
        if (bits[i]) begin
          index = BitW'(i);
        end
      end
    end
    return index;
  endfunction

  function automatic leaf_word_t beyond_mask(logic descending, logic [BitW-1:0] bit_index,
                                             logic inclusive);
    leaf_word_t one;
    one = leaf_word_t'(1) << bit_index;
    if (descending) begin
      return inclusive ? (one - 1'b1) | one : one - 1'b1;
    end
    return inclusive ? ~(one - 1'b1) : ~((one - 1'b1) | one);
  endfunction

  typedef struct packed {
    word_t      cursor;
    leaf_word_t limit;
  } scan_start_t;

  function automatic scan_start_t scan_start(logic all, logic inclusive, logic descending, word_t base,
                                             slot_t from);
    slot_t offset;
    offset = offset_of(from, base);
    if (all) begin
      return '{cursor: descending ? word_t'(WindowWords - 1) : '0, limit: '1};
    end
    return '{cursor: offset[SlotW-1:BitW], limit: beyond_mask(descending, offset[BitW-1:0], inclusive)};
  endfunction

  // Per-walk requests
  logic     [NumWalks-1:0] pop;
  logic     [NumWalks-1:0] restart;
  logic     [NumWalks-1:0] leaf_want;
  logic     [NumWalks-1:0] find_want;
  logic     [NumWalks-1:0] last_want;
  logic     [NumWalks-1:0] credit;
  word_t                   pick_word      [NumWalks];
  logic     [NumWalks-1:0] pick_found;
  logic     [BitW-1:0]     pick_bit       [NumWalks];
  count_t                  in_flight      [NumWalks];
  summary_t                summary_rel    [NumWalks];
  logic                    leaf_walk;
  logic                    find_walk;
  logic                    turn_q;
  logic     [NumWalks-1:0] leaf_take;
  logic     [NumWalks-1:0] find_take;
  logic     [NumWalks-1:0] start_reverse;
  logic     [NumWalks-1:0] walk_reverse;

  for (genvar w = 0; w < NumWalks; w++) begin : g_pair
    assign walk_pair_o[w] = '{instrument: req_q[w].instrument, side: req_q[w].side, slot: '0};
    assign pop[w] = walk_valid_o[w] && walk_ready_i[w];

    // Only the auction's price search walks worst first
    if (FeatAuction) begin : g_reverse
      assign start_reverse[w] = walk_req_i[w].reverse;
      assign walk_reverse[w]  = req_q[w].reverse;
    end else begin : g_no_reverse
      assign start_reverse[w] = 1'b0;
      assign walk_reverse[w]  = 1'b0;
    end
  end

  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      // Summary in offset order, and the nearest word at or beyond the cursor
      summary_rel[w] = summary_t'({summary_i[w], summary_i[w]} >> req_q[w].base[SlotW-1:BitW]);
      pick_word[w] = '0;
      if (descending_q[w]) begin
        for (int i = 0; i < WindowWords; i++) begin
          if (summary_rel[w][i] && word_t'(i) <= cursor_q[w]) begin
            pick_word[w] = word_t'(i);
          end
        end
      end else begin
        for (int i = WindowWords - 1; i >= 0; i--) begin
          if (summary_rel[w][i] && word_t'(i) >= cursor_q[w]) begin
            pick_word[w] = word_t'(i);
          end
        end
      end

      pick_bit[w] = pick_q[w];

      in_flight[w] = count_t'(stage1_q.valid && stage1_q.walk == 1'(w))
                   + count_t'(stage2_q.valid && stage2_q.walk == 1'(w))
                   + count_t'(stage3_q.valid && stage3_q.walk == 1'(w));
      credit[w] = count_q[w] + in_flight[w] < count_t'(Depth);

      leaf_want[w] = active_q[w] && scan_q[w] == SCAN_WORD_PICK && pick_found[w];
      find_want[w] = active_q[w] && scan_q[w] == SCAN_BITS && bits_q[w] != '0 && credit[w];
      last_want[w] = active_q[w] && scan_q[w] == SCAN_LAST && in_flight[w] == '0 &&
          count_q[w] != count_t'(Depth);
    end
  end

  // The same pick in window words, for the leaf RAM address
  // The summary arrives late from the summary unit, so the rotation into offset order and the add
  // back to a window word stay off this path. Which words lie beyond the cursor and which of two
  // words comes first depend on flops only, and the summary bits just select among them.
  word_t    pick_window [NumWalks];
  summary_t beyond      [NumWalks];
  summary_t candidate   [NumWalks];
  summary_t picked      [NumWalks];
  summary_t ahead_of    [NumWalks] [WindowWords];

  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      for (int j = 0; j < WindowWords; j++) begin
        beyond[w][j] = descending_q[w] ?
            word_t'(j) - req_q[w].base[SlotW-1:BitW] <= cursor_q[w] :
            word_t'(j) - req_q[w].base[SlotW-1:BitW] >= cursor_q[w];
        for (int i = 0; i < WindowWords; i++) begin
          ahead_of[w][j][i] = descending_q[w] ?
              word_t'(i) - req_q[w].base[SlotW-1:BitW] > word_t'(j) - req_q[w].base[SlotW-1:BitW] :
              word_t'(i) - req_q[w].base[SlotW-1:BitW] < word_t'(j) - req_q[w].base[SlotW-1:BitW];
        end
      end
      candidate[w] = summary_i[w] & beyond[w];
      pick_found[w] = |candidate[w];
      pick_window[w] = '0;
      for (int j = 0; j < WindowWords; j++) begin
        picked[w][j] = candidate[w][j] && !(|(candidate[w] & ahead_of[w][j]));
        pick_window[w] = pick_window[w] | (picked[w][j] ? word_t'(j) : '0);
      end
    end
  end

  // Shared ports, the walks taking turns
  always_comb begin
    leaf_walk = leaf_want[turn_q] ? turn_q : !turn_q;
    find_walk = find_want[turn_q] ? turn_q : !turn_q;
    leaf_req_o = |leaf_want;
    find_req_o = |find_want;
    leaf_key_o = '{
        instrument: req_q[leaf_walk].instrument,
        side: req_q[leaf_walk].side,
        slot: {pick_window[leaf_walk], {BitW{1'b0}}}
    };
    find_key_o = '{
        instrument: req_q[find_walk].instrument,
        side: req_q[find_walk].side,
        slot: {word_q[find_walk] + req_q[find_walk].base[SlotW-1:BitW], pick_bit[find_walk]}
    };
    for (int w = 0; w < NumWalks; w++) begin
      leaf_take[w] = leaf_req_o && leaf_grant_i && leaf_walk == 1'(w);
      find_take[w] = find_req_o && find_grant_i && find_walk == 1'(w);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else if ((leaf_req_o && leaf_grant_i) || (find_req_o && find_grant_i)) begin
      turn_q <= !turn_q;
    end
  end

  // Lookup pipeline: directory at stage 2, record at stage 3
  assign pool_read_o  = stage2_q.valid;
  assign pool_level_o = dir_level_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
    end else begin
      stage1_q.valid <= find_req_o && find_grant_i;
      stage1_q.walk <= find_walk;
      stage1_q.epoch <= epoch_q[find_walk];
      stage1_q.slot <= find_key_o.slot;
      stage1_q.price <= level_price(req_q[find_walk].base, find_key_o.slot);
      stage1_q.level <= '0;
      stage1_q.loc <= '0;
      stage2_q <= stage1_q;
      stage3_q <= stage2_q;
      stage3_q.level <= dir_level_i;
      stage3_q.loc <= dir_loc_i;
      stage3_q.loc.valid <= dir_loc_i.valid && !moved_i;
    end
  end

  // Changes ahead of the consumer restart the walk, and one still on its way holds it
  logic [NumWalks-1:0] change_on_pair;
  logic [NumWalks-1:0] finished;
  logic [NumWalks-1:0] hold;

  // The pair's slot field is left zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ahead(logic all, logic inclusive, logic descending, word_t start,
                                 slot_t resume, level_key_t key, level_key_t pair);
    slot_t key_offset;
    slot_t resume_offset;
    key_offset = offset_of(key.slot, start);
    resume_offset = offset_of(resume, start);
    if (key.instrument != pair.instrument || key.side != pair.side) begin
      return 1'b0;
    end else if (all) begin
      return 1'b1;
    end else if (key_offset == resume_offset) begin
      return inclusive;
    end
    return descending ? key_offset < resume_offset : key_offset > resume_offset;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      change_on_pair[w] = change_valid_i && change_key_i.instrument == req_q[w].instrument &&
          change_key_i.side == req_q[w].side;
      restart[w] = active_q[w] && change_valid_i && !finished[w] &&
          !(pop[w] && walk_o[w].last) &&
          ahead(resume_all_q[w], resume_inclusive_q[w], descending_q[w],
                req_q[w].base[SlotW-1:BitW], resume_slot_q[w], change_key_i, walk_pair_o[w]);
    end
  end

  // A walk holds while a pending change lies ahead of its resume point. The requests pending in
  // the next cycle are those pending now, less the one that decides now, and the one taken now, so
  // the hold is worked out a cycle ahead and walk_valid_o comes from flops. It is worked out for
  // both resume points that the next cycle can have, the one kept and the level popped now, and
  // the consumer's late pop only selects one. A walk that starts has nothing queued in the next
  // cycle, so its hold counts from the cycle after.
  localparam int unsigned Deciding = 1;

  logic       [NumPending:0] next_valid;
  level_key_t                next_key    [NumPending+1];
  logic       [NumWalks-1:0] hold_kept;
  logic       [NumWalks-1:0] hold_popped;
  logic       [NumWalks-1:0] hold_next;

  always_comb begin
    for (int p = 0; p < NumPending; p++) begin
      next_valid[p] = pending_valid_i[p] && p != Deciding;
      next_key[p]   = pending_key_i[p];
    end
    next_valid[NumPending] = accept_i && (accept_op_i == LX_CREATE || accept_op_i == LX_REMOVE);
    next_key[NumPending]   = accept_key_i;
    for (int w = 0; w < NumWalks; w++) begin
      hold_kept[w]   = 1'b0;
      hold_popped[w] = 1'b0;
      for (int p = 0; p <= NumPending; p++) begin
        if (next_valid[p] && ahead(resume_all_q[w], resume_inclusive_q[w], descending_q[w],
                                   req_q[w].base[SlotW-1:BitW], resume_slot_q[w], next_key[p],
                                   walk_pair_o[w])) begin
          hold_kept[w] = 1'b1;
        end
        if (next_valid[p] && ahead(1'b0, 1'b0, descending_q[w], req_q[w].base[SlotW-1:BitW],
                                   walk_o[w].slot, next_key[p], walk_pair_o[w])) begin
          hold_popped[w] = 1'b1;
        end
      end
      hold_next[w] = pop[w] && !walk_o[w].last ? hold_popped[w] : hold_kept[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold <= '0;
    end else begin
      hold <= hold_next;
    end
  end

`ifndef SYNTHESIS
  // The same hold from the requests pending now
  logic [NumWalks-1:0] hold_now;

  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      hold_now[w] = 1'b0;
      for (int p = 0; p < NumPending; p++) begin
        if (pending_valid_i[p] && ahead(resume_all_q[w], resume_inclusive_q[w], descending_q[w],
                                        req_q[w].base[SlotW-1:BitW], resume_slot_q[w],
                                        pending_key_i[p], walk_pair_o[w])) begin
          hold_now[w] = 1'b1;
        end
      end
    end
  end

  for (genvar w = 0; w < NumWalks; w++) begin : g_hold_check
    `AME_ASSERT(HoldAhead_A, !$past(walk_start_i[w]) |-> hold[w] == hold_now[w], clk_i, rst_ni)
    `AME_ASSERT(NothingAfterStart_A, $past(walk_start_i[w]) |-> !walk_valid_o[w], clk_i, rst_ni)
  end
`endif

  // Walks
  for (genvar w = 0; w < NumWalks; w++) begin : g_walk
    logic        landing;
    logic        done;
    walk_level_t landed;
    walk_level_t ending;
    logic        start_descending;
    scan_start_t start_new;
    scan_start_t start_popped;
    scan_start_t start_kept;
    word_t       start_cursor;
    leaf_word_t  start_limit;
    slot_t       resume_from;
    logic        resume_inclusive;
    logic        resume_all;
    leaf_word_t  bits_left;
    leaf_word_t  loaded;
    logic        word_done;

    assign landing = stage3_q.valid && stage3_q.walk == 1'(w) && stage3_q.epoch == epoch_q[w];
    assign done = kept_valid_q[w][0] && kept_end_q[w][0];
    assign bits_left = bits_q[w] & ~(leaf_word_t'(1) << pick_bit[w]);
    assign loaded = word_q[w] == cursor_q[w] ? leaf_rdata_i & limit_q[w] : leaf_rdata_i;
    assign word_done = bits_q[w] == '0 || (find_take[w] && bits_left == '0);

    always_comb begin
      landed = '{
          last: 1'b0,
          slot: stage3_q.slot,
          price: stage3_q.price,
          level: stage3_q.level,
          rec: pool_rec_i
      };
      if (write_valid_i && write_level_i == stage3_q.level) begin
        landed.rec = write_rec_i;
      end
      ending = '0;
      ending.last = 1'b1;

      // Resume point after a start, a pop or neither
      if (walk_start_i[w]) begin
        resume_all = !walk_req_i[w].from_valid;
        resume_inclusive = 1'b1;
        resume_from = walk_req_i[w].from_slot;
      end else if (pop[w] && !walk_o[w].last) begin
        resume_all = 1'b0;
        resume_inclusive = 1'b0;
        resume_from = walk_o[w].slot;
      end else begin
        resume_all = resume_all_q[w];
        resume_inclusive = resume_inclusive_q[w];
        resume_from = resume_slot_q[w];
      end

      // Cursor and bit limit of a (re)start
      // The consumer's pop arrives late in the cycle, so the start point is
      // worked out for each resume choice and the pop only selects one.
      start_descending = walk_start_i[w] ? (walk_req_i[w].side == SIDE_BUY) ^
          start_reverse[w] : descending_q[w];
      start_new = scan_start(!walk_req_i[w].from_valid, 1'b1, start_descending,
                             walk_req_i[w].base[SlotW-1:BitW], walk_req_i[w].from_slot);
      start_popped = scan_start(1'b0, 1'b0, descending_q[w], req_q[w].base[SlotW-1:BitW], walk_o[w].slot);
      start_kept = scan_start(resume_all_q[w], resume_inclusive_q[w], descending_q[w],
                              req_q[w].base[SlotW-1:BitW], resume_slot_q[w]);
      if (walk_start_i[w]) begin
        {start_cursor, start_limit} = start_new;
      end else if (pop[w] && !walk_o[w].last) begin
        {start_cursor, start_limit} = start_popped;
      end else begin
        {start_cursor, start_limit} = start_kept;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[w] <= 1'b0;
        epoch_q[w] <= '0;
        scan_q[w] <= SCAN_IDLE;
        count_q[w] <= '0;
        read_ptr_q[w] <= '0;
        write_ptr_q[w] <= '0;
      end else if (walk_start_i[w] || restart[w]) begin
        active_q[w] <= 1'b1;
        epoch_q[w] <= epoch_q[w] + 1'b1;
        scan_q[w] <= SCAN_WORD_PICK;
        count_q[w] <= '0;
        read_ptr_q[w] <= '0;
        write_ptr_q[w] <= '0;
      end else if (walk_stop_i[w]) begin
        active_q[w] <= 1'b0;
        epoch_q[w] <= epoch_q[w] + 1'b1;
        scan_q[w] <= SCAN_IDLE;
        count_q[w] <= '0;
        read_ptr_q[w] <= '0;
        write_ptr_q[w] <= '0;
      end else begin
        unique case (scan_q[w])
          SCAN_WORD_PICK: begin
            if (!pick_found[w]) begin
              scan_q[w] <= SCAN_LAST;
            end else if (leaf_take[w]) begin
              scan_q[w] <= SCAN_LEAF_WAIT;
            end
          end
          SCAN_LEAF_WAIT: scan_q[w] <= SCAN_BITS;
          SCAN_BITS: begin
            if (word_done) begin
              if (descending_q[w] ? word_q[w] == '0 : word_q[w] == word_t'(WindowWords - 1)) begin
                scan_q[w] <= SCAN_LAST;
              end else begin
                scan_q[w] <= SCAN_WORD_PICK;
              end
            end
          end
          SCAN_LAST: if (last_want[w]) scan_q[w] <= SCAN_END;
          default: ;
        endcase

        if (landing || last_want[w]) begin
          write_ptr_q[w] <= write_ptr_q[w] + 1'b1;
        end
        if (pop[w]) begin
          read_ptr_q[w] <= read_ptr_q[w] + 1'b1;
        end
        count_q[w] <= count_q[w] + count_t'(landing || last_want[w]) - count_t'(pop[w]);
      end
    end

    // Popped entries. A level created on the pair may fall between two of them.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        history_q[w] <= 1'b0;
        kept_valid_q[w] <= '0;
        kept_gone_q[w] <= '0;
      end else if (walk_start_i[w]) begin
        history_q[w] <= 1'b1;
        kept_valid_q[w] <= '0;
        kept_gone_q[w] <= '0;
      end else begin
        if (walk_stop_i[w] || (change_on_pair[w] && change_create_i)) begin
          history_q[w] <= 1'b0;
        end
        if (pop[w]) begin
          kept_valid_q[w] <= {kept_valid_q[w][Kept-2:0], 1'b1};
          kept_gone_q[w]  <= {kept_gone_q[w][Kept-2:0] | removed[w][Kept-2:0], 1'b0};
        end else begin
          kept_gone_q[w] <= kept_gone_q[w] | removed[w];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (walk_start_i[w]) begin
        req_q[w] <= walk_req_i[w];
        descending_q[w] <= start_descending;
      end
      resume_all_q[w] <= resume_all;
      resume_inclusive_q[w] <= resume_inclusive;
      resume_slot_q[w] <= resume_from;

      if (walk_start_i[w] || restart[w]) begin
        cursor_q[w] <= start_cursor;
        limit_q[w]  <= start_limit;
      end else begin
        if (scan_q[w] == SCAN_WORD_PICK && leaf_take[w]) begin
          word_q[w] <= pick_word[w];
        end
        if (scan_q[w] == SCAN_LEAF_WAIT) begin
          bits_q[w] <= loaded;
          pick_q[w] <= first_bit(loaded, descending_q[w]);
        end
        if (scan_q[w] == SCAN_BITS) begin
          if (find_take[w]) begin
            bits_q[w] <= bits_left;
            pick_q[w] <= first_bit(bits_left, descending_q[w]);
          end
          if (word_done) begin
            cursor_q[w] <= descending_q[w] ? word_q[w] - 1'b1 : word_q[w] + 1'b1;
            limit_q[w]  <= '1;
          end
        end
      end

      if (pop[w]) begin
        kept_end_q[w] <= {kept_end_q[w][Kept-2:0], walk_o[w].last};
        for (int k = Kept - 1; k > 0; k--) begin
          kept_slot_q[w][k]  <= kept_slot_q[w][k-1];
          kept_level_q[w][k] <= kept_level_q[w][k-1];
          kept_loc_q[w][k]   <= kept_loc_q[w][k-1];
        end
        kept_slot_q[w][0]  <= walk_o[w].slot;
        kept_level_q[w][0] <= walk_o[w].level;
        kept_loc_q[w][0]   <= queue_loc_q[w][read_ptr_q[w]];
      end

      // A kick may have moved any entry, so no place found before it is used
      if (moved_i) begin
        for (int k = 0; k < Kept; k++) begin
          kept_loc_q[w][k].valid <= 1'b0;
        end
      end

      // Writes land in every queued copy
      for (int i = 0; i < Depth; i++) begin
        if (write_valid_i && queue_q[w][i].level == write_level_i && !queue_q[w][i].last) begin
          queue_q[w][i].rec <= write_rec_i;
        end
      end
      if (landing) begin
        queue_q[w][write_ptr_q[w]] <= landed;
        queue_loc_q[w][write_ptr_q[w]] <= stage3_q.loc;
      end else if (last_want[w]) begin
        queue_q[w][write_ptr_q[w]] <= ending;
        queue_loc_q[w][write_ptr_q[w]] <= '0;
      end
      if (moved_i) begin
        for (int i = 0; i < Depth; i++) begin
          queue_loc_q[w][i].valid <= 1'b0;
        end
      end
    end

    assign walk_valid_o[w] = active_q[w] && count_q[w] != '0 && !hold[w];
    assign walk_o[w] = queue_q[w][read_ptr_q[w]];
    assign finished[w] = done;

    // A held walk may drop valid for a pending change, but never shows another level meanwhile
    logic  waiting_q;
    slot_t waiting_slot_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= walk_valid_o[w] && !walk_ready_i[w] && !walk_start_i[w] && !walk_stop_i[w];
      end
    end

    always_ff @(posedge clk_i) begin
      waiting_slot_q <= walk_o[w].slot;
    end

    `AME_ASSERT(PickInWindow_A,
                pick_found[w] |-> pick_window[w] == pick_word[w] + req_q[w].base[SlotW-1:BitW],
                clk_i, rst_ni)
    `AME_ASSERT(WalkHeld_A, waiting_q && walk_valid_o[w] |-> walk_o[w].slot == waiting_slot_q,
                clk_i, rst_ni)
    `AME_ASSERT(QueueBound_A, count_q[w] <= count_t'(Depth), clk_i, rst_ni)
    `AME_ASSERT(NoLandWhenFull_A, landing |-> count_q[w] != count_t'(Depth), clk_i, rst_ni)
  end

  // Best level after removing the best slot of a best-first walk's pair: the entry popped after
  // it, or the queue head when it was the newest popped
  logic [Kept-1:0] removed[NumWalks];

  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      for (int k = 0; k < Kept; k++) begin
        removed[w][k] = change_on_pair[w] && !change_create_i &&
            kept_slot_q[w][k] == change_key_i.slot;
      end
    end
  end

  // The key is registered as the request enters, so the compares start from flops
  level_key_t known_key_q;

  always_ff @(posedge clk_i) begin
    known_key_q <= known_key_i;
  end

  // The answer for each kept entry, the nearest newer entry still in the book or else the queue
  // head, depends only on flops. We work it out for every entry ahead of the key compare, which
  // then only selects one of them. The queue head counts even while a pending request holds the
  // walk, because every request ahead of the asking remove has already decided and restarted the
  // walk if it had to, and the removes queued behind it do not change its answer. This keeps the
  // pending keys at the ports off the answer.
  logic      [Kept-1:0] kept_before [NumWalks];
  logic      [Kept-1:0] newer_end   [NumWalks];
  slot_t                newer_slot  [NumWalks] [Kept];
  level_id_t            newer_level [NumWalks] [Kept];
  logic      [Kept-1:0] kept_live   [NumWalks];
  logic      [Kept-1:0] known_match [NumWalks];
  logic      [NumWalks-1:0] known_walk;
  logic      [NumWalks-1:0] known_kept;
  logic      [NumWalks-1:0] known_head;
  logic      [NumWalks-1:0] head_ready;

  always_comb begin
    for (int w = 0; w < NumWalks; w++) begin
      kept_before[w][0] = 1'b0;
      newer_end[w][0]   = walk_o[w].last;
      newer_slot[w][0]  = walk_o[w].slot;
      newer_level[w][0] = walk_o[w].level;
      for (int k = 1; k < Kept; k++) begin
        if (kept_valid_q[w][k-1] && !kept_gone_q[w][k-1]) begin
          kept_before[w][k] = 1'b1;
          newer_end[w][k]   = kept_end_q[w][k-1];
          newer_slot[w][k]  = kept_slot_q[w][k-1];
          newer_level[w][k] = kept_level_q[w][k-1];
        end else begin
          kept_before[w][k] = kept_before[w][k-1];
          newer_end[w][k]   = newer_end[w][k-1];
          newer_slot[w][k]  = newer_slot[w][k-1];
          newer_level[w][k] = newer_level[w][k-1];
        end
      end
      for (int k = 0; k < Kept; k++) begin
        kept_live[w][k] = kept_valid_q[w][k] && !kept_end_q[w][k] && !kept_gone_q[w][k];
        known_match[w][k] = kept_live[w][k] && kept_slot_q[w][k] == known_key_q.slot;
      end
      known_walk[w] = active_q[w] && history_q[w] && !walk_reverse[w] &&
          req_q[w].instrument == known_key_q.instrument && req_q[w].side == known_key_q.side;
      known_kept[w] = known_walk[w] && |(known_match[w] & kept_before[w]);
      known_head[w] = known_walk[w] && |known_match[w];
      head_ready[w] = active_q[w] && count_q[w] != '0;
    end
  end

  // A walk that answers from its kept entries goes first, and otherwise the later walk that has
  // popped the slot answers from its queue head
  logic known_sel;

  always_comb begin
    known_sel = known_kept[1] || (!known_kept[0] && known_head[1]);
    known_o = |known_kept || (known_head[known_sel] && head_ready[known_sel]);
    known_found_o = 1'b0;
    known_slot_o = '0;
    known_level_o = '0;
    for (int k = 0; k < Kept; k++) begin
      if (known_match[known_sel][k]) begin
        known_found_o = known_found_o | !newer_end[known_sel][k];
        known_slot_o  = known_slot_o | newer_slot[known_sel][k];
        known_level_o = known_level_o | newer_level[known_sel][k];
      end
    end
  end

  // Directory place of a popped level for the remove queue
  level_key_t locate_key_q;

  always_ff @(posedge clk_i) begin
    locate_key_q <= locate_key_i;
  end

  always_comb begin
    locate_o = '0;
    for (int w = 0; w < NumWalks; w++) begin
      if (req_q[w].instrument == locate_key_q.instrument &&
          req_q[w].side == locate_key_q.side) begin
        for (int k = 0; k < Kept; k++) begin
          if (kept_live[w][k] && kept_loc_q[w][k].valid &&
              kept_slot_q[w][k] == locate_key_q.slot) begin
            locate_o = kept_loc_q[w][k];
          end
        end
      end
    end
  end

  for (genvar w = 0; w < NumWalks; w++) begin : g_kept_check
    `AME_ASSERT(KeptOnce_A, known_walk[w] |-> $onehot0(known_match[w]), clk_i, rst_ni)
  end

endmodule
