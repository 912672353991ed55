`include "ame_assert.svh"

// The order-ID map is a cuckoo hash from (session, client order ID) to order handle, with three
// tables of 2,048 buckets by 3 ways, an eight-entry stash in flops and a position RAM per handle.
// A request reads its three candidate buckets when it is taken, compares tags as the data returns
// and decides and writes in the third cycle. A write blocks the issue slot of its own cycle, and
// the one request that read the RAMs while that write was pending gets it patched into its
// compare results. Kicks run alone, one step every three cycles.
module ame_order_map
  import ame_pkg::*;
#(
    parameter int unsigned KickSteps = 2
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output logic     init_done_o,
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  map_req_t req_i,
    output logic     rsp_valid_o,
    output map_rsp_t rsp_o
);

  localparam int unsigned NumTables = 3;
  localparam int unsigned NumWays = 3;
  localparam int unsigned NumSlots = NumTables * NumWays;
  localparam int unsigned BucketW = 11;
  localparam int unsigned NumBuckets = 2 ** BucketW;
  localparam int unsigned KeyW = $bits(map_key_t);
  localparam int unsigned TagW = KeyW - BucketW;
  localparam int unsigned StashSize = 8;
  localparam int unsigned StashW = $clog2(StashSize);
  localparam int unsigned LeftW = 18;
  localparam int unsigned RightW = KeyW - LeftW;
  localparam int unsigned HalfRounds = 6;
  localparam int unsigned StepW = $clog2(KickSteps + 1);
  localparam logic [1:0] StashTable = 2'd3;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [BucketW-1:0] bucket_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [StashW-1:0] stash_index_t;

  typedef struct packed {
    tag_t    tag;
    handle_t handle;
    logic    valid;
  } entry_t;

  // Table 3 marks a stash entry, whose index is in the low bucket bits
  typedef struct packed {
    logic [1:0] table_index;
    bucket_t    bucket;
    logic [1:0] way;
  } position_t;

  // Hash round taps and keys
  // Each table has its own keyed Feistel network over the 35-bit key, so the hash is a
  // bijection and the bucket and tag together give the key back for a kicked entry.
  localparam int unsigned RoundTap[NumTables][HalfRounds][4] = '{
      '{
          '{9, 13, 8, 1},
          '{16, 8, 11, 3},
          '{3, 15, 11, 0},
          '{10, 15, 1, 0},
          '{7, 10, 2, 5},
          '{10, 5, 2, 15}
      },
      '{
          '{11, 2, 9, 5},
          '{2, 4, 14, 15},
          '{8, 14, 16, 1},
          '{14, 12, 0, 8},
          '{14, 16, 5, 9},
          '{14, 3, 7, 11}
      },
      '{
          '{5, 14, 3, 7},
          '{9, 3, 7, 13},
          '{1, 13, 11, 14},
          '{0, 5, 3, 15},
          '{7, 16, 12, 14},
          '{6, 4, 14, 3}
      }
  };

  localparam logic [LeftW-1:0] RoundKey[NumTables][HalfRounds] = '{
      '{18'h1c500, 18'h1fc70, 18'h27167, 18'h111b4, 18'h3791d, 18'h06b29},
      '{18'h25c6e, 18'h165b8, 18'h00171, 18'h1e8bf, 18'h260ff, 18'h1c5a5},
      '{18'h16edb, 18'h178fb, 18'h1ade3, 18'h1af6c, 18'h2495d, 18'h0876e}
  };

  // Even half-rounds update the left half from the right one, odd ones the right from the left
  function automatic logic [LeftW-1:0] round_left(logic [1:0] table_index, logic [2:0] round,
                                                  logic [RightW-1:0] right);
    logic [LeftW-1:0] mix;
    for (int unsigned i = 0; i < LeftW; i++) begin
      mix[i] = (right[(i + RoundTap[table_index][round][0]) % RightW] &
                right[(i + RoundTap[table_index][round][1]) % RightW]) ^
          right[(i + RoundTap[table_index][round][2]) % RightW] ^
          right[(i + RoundTap[table_index][round][3]) % RightW] ^
          RoundKey[table_index][round][i];
    end
    return mix;
  endfunction

  function automatic logic [RightW-1:0] round_right(logic [1:0] table_index, logic [2:0] round,
                                                    logic [LeftW-1:0] left);
    logic [RightW-1:0] mix;
    for (int unsigned i = 0; i < RightW; i++) begin
      mix[i] = (left[(i + RoundTap[table_index][round][0]) % LeftW] &
                left[(i + RoundTap[table_index][round][1]) % LeftW]) ^
          left[(i + RoundTap[table_index][round][2]) % LeftW] ^
          left[(i + RoundTap[table_index][round][3]) % LeftW] ^
          RoundKey[table_index][round][i];
    end
    return mix;
  endfunction

  function automatic key_t key_hash(logic [1:0] table_index, key_t key);
    logic [ LeftW-1:0] left;
    logic [RightW-1:0] right;
    {left, right} = key;
    for (int unsigned round = 0; round < HalfRounds; round++) begin
      if (round % 2 == 0) begin
        left = left ^ round_left(table_index, 3'(round), right);
      end else begin
        right = right ^ round_right(table_index, 3'(round), left);
      end
    end
    return {left, right};
  endfunction

  function automatic key_t key_unhash(logic [1:0] table_index, key_t hash);
    logic [ LeftW-1:0] left;
    logic [RightW-1:0] right;
    {left, right} = hash;
    for (int round = HalfRounds - 1; round >= 0; round--) begin
      if (round % 2 == 0) begin
        left = left ^ round_left(table_index, 3'(round), right);
      end else begin
        right = right ^ round_right(table_index, 3'(round), left);
      end
    end
    return {left, right};
  endfunction

  // Oldest valid stash entry from the age matrix
  function automatic logic [StashSize:0] oldest_of(logic [StashSize-1:0] valid,
                                                   logic [StashSize-1:0] older[StashSize]);
    logic [StashSize:0] result;
    logic               is_oldest;
    result = '0;
    for (int unsigned i = 0; i < StashSize; i++) begin
      is_oldest = valid[i];
      for (int unsigned j = 0; j < StashSize; j++) begin
        if (j != i && valid[j] && !older[i][j]) begin
          is_oldest = 1'b0;
        end
      end
      if (is_oldest) begin
        result = {1'b1, StashSize'(i)};
      end
    end
    return result;
  endfunction

  // Initialisation
  logic                         init_busy_q;
  bucket_t                      init_addr_q;

  // Stash
  logic         [StashSize-1:0] stash_valid_q;
  key_t                         stash_key_q        [StashSize];
  handle_t                      stash_handle_q     [StashSize];
  logic         [StashSize-1:0] stash_older_q      [StashSize];
  stash_index_t                 oldest_slot_q;
  logic                         oldest_found_q;

  // Kick sequencing
  logic                         kick_busy_q;
  logic         [    StepW-1:0] kick_left_q;
  logic                         kick_next_q;
  key_t                         kick_key_q;
  handle_t                      kick_handle_q;
  stash_index_t                 kick_slot_q;
  logic         [          3:0] victim_q;

  // Way and position RAM ports
  logic                         way_req            [NumTables] [NumWays];
  logic                         way_we             [NumTables] [NumWays];
  bucket_t                      way_addr           [NumTables] [NumWays];
  entry_t                       way_wdata          [NumTables] [NumWays];
  entry_t                       way_rdata          [NumTables] [NumWays];
  logic                         pos_req;
  logic                         pos_we;
  handle_t                      pos_addr;
  position_t                    pos_wdata;
  position_t                    pos_rdata;

  // Issue stage
  logic                         issue;
  logic                         issue_kick;
  logic                         issue_active;
  map_op_e                      issue_op;
  key_t                         issue_key;
  handle_t                      issue_handle;
  stash_index_t                 issue_slot;
  key_t                         issue_hash         [NumTables];
  logic                         accept;
  logic                         mutating_op;
  logic                         kick_step_now;

  // Stage 1 (RAM data)
  logic                         s1_valid_q;
  map_op_e                      s1_op_q;
  logic                         s1_mutating_q;
  logic                         s1_kick_q;
  logic                         s1_active_q;
  key_t                         s1_key_q;
  handle_t                      s1_handle_q;
  stash_index_t                 s1_slot_q;
  bucket_t                      s1_bucket_q        [NumTables];
  tag_t                         s1_tag_q           [NumTables];

  // Stage 2 (decide and write)
  logic                         s2_valid_q;
  map_op_e                      s2_op_q;
  logic                         s2_mutating_q;
  logic                         s2_kick_q;
  logic                         s2_active_q;
  key_t                         s2_key_q;
  handle_t                      s2_handle_q;
  stash_index_t                 s2_slot_q;
  bucket_t                      s2_bucket_q        [NumTables];
  tag_t                         s2_tag_q           [NumTables];
  logic                         s2_hit_q           [NumTables] [NumWays];
  logic                         s2_empty_q         [NumTables] [NumWays];
  handle_t                      s2_entry_handle_q  [NumTables] [NumWays];
  logic         [StashSize-1:0] s2_stash_hit_q;
  logic                         s2_bucket_eq_q     [NumTables];
  logic                         s2_tag_eq_q        [NumTables];
  logic                         s2_key_eq_q;
  position_t                    s2_pos_q;
  key_t                         s2_victim_key_q;
  handle_t                      s2_victim_handle_q;
  logic         [  StashSize:0] s2_next_oldest_q;

  // Write record of the last stage 2, patched into the request behind it
  logic                         wr_valid_q;
  logic                         wr_way_we_q;
  logic         [          1:0] wr_table_q;
  logic         [          1:0] wr_way_q;
  logic                         wr_entry_valid_q;
  handle_t                      wr_handle_q;
  logic                         wr_stash_we_q;
  stash_index_t                 wr_stash_index_q;
  logic                         wr_stash_set_q;

  // Second position write of an eviction
  logic                         pos2_valid_q;
  handle_t                      pos2_handle_q;
  position_t                    pos2_data_q;

  // Response
  logic                         rsp_valid_q;
  map_rsp_t                     rsp_q;

  assign init_done_o = !init_busy_q;

  // Request gating
  // A write in stage 2 takes the RAM ports for its cycle. A kick also waits until the stash has
  // been still for a cycle, so the registered oldest entry is current. A delete by handle must not
  // read a position that the request ahead of it is still to write.
  assign mutating_op = req_i.op != MAP_LOOKUP;

  always_comb begin
    req_ready_o = !init_busy_q && !kick_busy_q && !s2_mutating_q;
    if (req_i.op == MAP_KICK && (s1_mutating_q || wr_valid_q)) begin
      req_ready_o = 1'b0;
    end
    if (req_i.op == MAP_DELETE_HANDLE && (pos2_valid_q ||
        (s1_valid_q && (s1_op_q == MAP_INSERT || s1_kick_q)))) begin
      req_ready_o = 1'b0;
    end
  end

  assign accept = req_valid_i && req_ready_o;
  assign kick_step_now = kick_busy_q && kick_next_q && !s1_valid_q && !s2_valid_q;

  // Issue mux
  always_comb begin
    issue = accept || kick_step_now;
    issue_kick = kick_step_now || (accept && req_i.op == MAP_KICK);
    issue_op = kick_step_now ? MAP_KICK : req_i.op;
    issue_handle = req_i.handle;
    issue_key = req_i.key;
    issue_slot = oldest_slot_q;
    issue_active = 1'b0;
    if (kick_step_now) begin
      issue_key = kick_key_q;
      issue_handle = kick_handle_q;
      issue_slot = kick_slot_q;
      issue_active = 1'b1;
    end else if (accept && req_i.op == MAP_KICK) begin
      issue_key = stash_key_q[oldest_slot_q];
      issue_handle = stash_handle_q[oldest_slot_q];
      issue_active = oldest_found_q;
    end
  end

  for (genvar t = 0; t < NumTables; t++) begin : g_issue_hash
    assign issue_hash[t] = key_hash(2'(t), issue_key);
  end

  // Way RAMs
  // Stage 2 writes and issue reads never meet, because the issue slot is blocked in a write
  // cycle. A delete by handle reads no way RAM.
  logic    s2_way_we [NumTables][NumWays];
  entry_t  s2_way_data;

  for (genvar t = 0; t < NumTables; t++) begin : g_table
    for (genvar w = 0; w < NumWays; w++) begin : g_way
      always_comb begin
        way_req[t][w] = 1'b0;
        way_we[t][w] = 1'b0;
        way_addr[t][w] = issue_hash[t][KeyW-1:TagW];
        way_wdata[t][w] = s2_way_data;
        if (init_busy_q) begin
          way_req[t][w] = 1'b1;
          way_we[t][w] = 1'b1;
          way_addr[t][w] = init_addr_q;
          way_wdata[t][w] = '0;
        end else if (s2_way_we[t][w]) begin
          way_req[t][w]  = 1'b1;
          way_we[t][w]   = 1'b1;
          way_addr[t][w] = s2_bucket_q[t];
        end else if (issue && issue_op != MAP_DELETE_HANDLE && !(issue_kick && !issue_active)) begin
          way_req[t][w] = 1'b1;
        end
      end

      ame_ram_sp #(
          .DEPTH(NumBuckets),
          .WIDTH($bits(entry_t))
      ) u_way (
          .clk_i  (clk_i),
          .req_i  (way_req[t][w]),
          .we_i   (way_we[t][w]),
          .addr_i (way_addr[t][w]),
          .wdata_i(way_wdata[t][w]),
          .rdata_o(way_rdata[t][w])
      );
    end
  end

  // Position RAM
  logic      s2_pos_we;
  handle_t   s2_pos_handle;
  position_t s2_pos_data;

  always_comb begin
    pos_req = 1'b0;
    pos_we = 1'b0;
    pos_addr = req_i.handle;
    pos_wdata = s2_pos_data;
    if (s2_pos_we) begin
      pos_req  = 1'b1;
      pos_we   = 1'b1;
      pos_addr = s2_pos_handle;
    end else if (pos2_valid_q) begin
      pos_req = 1'b1;
      pos_we = 1'b1;
      pos_addr = pos2_handle_q;
      pos_wdata = pos2_data_q;
    end else if (accept && req_i.op == MAP_DELETE_HANDLE) begin
      pos_req = 1'b1;
    end
  end

  ame_ram_sp #(
      .DEPTH(NumOrders),
      .WIDTH($bits(position_t))
  ) u_position (
      .clk_i  (clk_i),
      .req_i  (pos_req),
      .we_i   (pos_we),
      .addr_i (pos_addr),
      .wdata_i(pos_wdata),
      .rdata_o(pos_rdata)
  );

  // Stage 1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_op_q <= MAP_LOOKUP;
      s1_mutating_q <= 1'b0;
      s1_kick_q <= 1'b0;
      s1_active_q <= 1'b0;
      s1_key_q <= '0;
      s1_handle_q <= '0;
      s1_slot_q <= '0;
      for (int t = 0; t < NumTables; t++) begin
        s1_bucket_q[t] <= '0;
        s1_tag_q[t] <= '0;
      end
    end else begin
      s1_valid_q <= issue;
      s1_mutating_q <= issue && (kick_step_now ? 1'b1 : (mutating_op && !(issue_kick &&
          !issue_active)));
      if (issue) begin
        s1_op_q <= issue_op;
        s1_kick_q <= issue_kick;
        s1_active_q <= issue_active;
        s1_key_q <= issue_key;
        s1_handle_q <= issue_handle;
        s1_slot_q <= issue_slot;
        for (int t = 0; t < NumTables; t++) begin
          s1_bucket_q[t] <= issue_hash[t][KeyW-1:TagW];
          s1_tag_q[t] <= issue_hash[t][TagW-1:0];
        end
      end
    end
  end

  // Stage 1 compares
  logic                    s1_hit           [NumTables] [NumWays];
  logic                    s1_empty         [NumTables] [NumWays];
  logic    [StashSize-1:0] s1_stash_hit;
  logic                    s1_bucket_eq     [NumTables];
  logic                    s1_tag_eq        [NumTables];
  logic                    s1_key_eq;
  handle_t                 s1_victim_handle;
  key_t                    s1_victim_key;
  logic    [  StashSize:0] s1_next_oldest;
  logic    [          1:0] victim_table;
  logic    [          1:0] victim_way;
  key_t                    s1_unhash        [NumTables];

  assign victim_table = 2'(victim_q / 4'd3);
  assign victim_way   = 2'(victim_q % 4'd3);

  for (genvar t = 0; t < NumTables; t++) begin : g_compare
    for (genvar w = 0; w < NumWays; w++) begin : g_way
      assign s1_hit[t][w]   = way_rdata[t][w].valid && way_rdata[t][w].tag == s1_tag_q[t];
      assign s1_empty[t][w] = !way_rdata[t][w].valid;
    end
    assign s1_bucket_eq[t] = s1_bucket_q[t] == s2_bucket_q[t];
    assign s1_tag_eq[t] = s1_tag_q[t] == s2_tag_q[t];
    assign s1_unhash[t] = key_unhash(2'(t), {s1_bucket_q[t], way_rdata[t][victim_way].tag});
  end

  for (genvar i = 0; i < StashSize; i++) begin : g_stash_compare
    assign s1_stash_hit[i] = stash_valid_q[i] && stash_key_q[i] == s1_key_q;
  end

  assign s1_key_eq = s1_key_q == s2_key_q;
  assign s1_victim_handle = way_rdata[victim_table][victim_way].handle;
  assign s1_victim_key = s1_unhash[victim_table];
  assign s1_next_oldest = oldest_of(stash_valid_q & ~(StashSize'(1) << s1_slot_q), stash_older_q);

  // Stage 2 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_op_q <= MAP_LOOKUP;
      s2_mutating_q <= 1'b0;
      s2_kick_q <= 1'b0;
      s2_active_q <= 1'b0;
      s2_key_q <= '0;
      s2_handle_q <= '0;
      s2_slot_q <= '0;
      s2_stash_hit_q <= '0;
      s2_key_eq_q <= 1'b0;
      s2_pos_q <= '0;
      s2_victim_key_q <= '0;
      s2_victim_handle_q <= '0;
      s2_next_oldest_q <= '0;
      for (int t = 0; t < NumTables; t++) begin
        s2_bucket_q[t] <= '0;
        s2_tag_q[t] <= '0;
        s2_bucket_eq_q[t] <= 1'b0;
        s2_tag_eq_q[t] <= 1'b0;
        for (int w = 0; w < NumWays; w++) begin
          s2_hit_q[t][w] <= 1'b0;
          s2_empty_q[t][w] <= 1'b0;
          s2_entry_handle_q[t][w] <= '0;
        end
      end
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_mutating_q <= s1_mutating_q;
      if (s1_valid_q) begin
        s2_op_q <= s1_op_q;
        s2_kick_q <= s1_kick_q;
        s2_active_q <= s1_active_q;
        s2_key_q <= s1_key_q;
        s2_handle_q <= s1_handle_q;
        s2_slot_q <= s1_slot_q;
        s2_stash_hit_q <= s1_stash_hit;
        s2_key_eq_q <= s1_key_eq;
        s2_pos_q <= pos_rdata;
        s2_victim_key_q <= s1_victim_key;
        s2_victim_handle_q <= s1_victim_handle;
        s2_next_oldest_q <= s1_next_oldest;
        for (int t = 0; t < NumTables; t++) begin
          s2_bucket_q[t] <= s1_bucket_q[t];
          s2_tag_q[t] <= s1_tag_q[t];
          s2_bucket_eq_q[t] <= s1_bucket_eq[t];
          s2_tag_eq_q[t] <= s1_tag_eq[t];
          for (int w = 0; w < NumWays; w++) begin
            s2_hit_q[t][w] <= s1_hit[t][w];
            s2_empty_q[t][w] <= s1_empty[t][w];
            s2_entry_handle_q[t][w] <= way_rdata[t][w].handle;
          end
        end
        // A delete by handle writes the bucket its position names
        if (s1_op_q == MAP_DELETE_HANDLE) begin
          for (int t = 0; t < NumTables; t++) begin
            s2_bucket_q[t] <= pos_rdata.bucket;
          end
        end
      end
    end
  end

  // Stage 2 patch
  // The write made in the previous cycle was not in the RAM data this request compared, so its
  // slot and any stash entry it changed are corrected here.
  logic                    hit         [NumTables][NumWays];
  logic                    empty       [NumTables][NumWays];
  handle_t                 entry_handle[NumTables][NumWays];
  logic    [StashSize-1:0] stash_hit;

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      for (int w = 0; w < NumWays; w++) begin
        hit[t][w] = s2_hit_q[t][w];
        empty[t][w] = s2_empty_q[t][w];
        entry_handle[t][w] = s2_entry_handle_q[t][w];
        if (wr_valid_q && wr_way_we_q && wr_table_q == 2'(t) && wr_way_q == 2'(w) &&
            s2_bucket_eq_q[t]) begin
          hit[t][w] = wr_entry_valid_q && s2_tag_eq_q[t];
          empty[t][w] = !wr_entry_valid_q;
          entry_handle[t][w] = wr_handle_q;
        end
      end
    end
    stash_hit = s2_stash_hit_q;
    if (wr_valid_q && wr_stash_we_q) begin
      stash_hit[wr_stash_index_q] = wr_stash_set_q && s2_key_eq_q;
    end
  end

  // Stage 2 choice
  logic               any_hit;
  logic         [1:0] hit_table;
  logic         [1:0] hit_way;
  logic               any_empty;
  logic         [1:0] empty_table;
  logic         [1:0] empty_way;
  logic               stash_any_hit;
  stash_index_t       stash_hit_index;
  logic               stash_has_room;
  stash_index_t       stash_free_index;

  always_comb begin
    any_hit = 1'b0;
    hit_table = '0;
    hit_way = '0;
    any_empty = 1'b0;
    empty_table = '0;
    empty_way = '0;
    for (int t = NumTables - 1; t >= 0; t--) begin
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (hit[t][w]) begin
          any_hit   = 1'b1;
          hit_table = 2'(t);
          hit_way   = 2'(w);
        end
        if (empty[t][w]) begin
          any_empty   = 1'b1;
          empty_table = 2'(t);
          empty_way   = 2'(w);
        end
      end
    end
    stash_any_hit = 1'b0;
    stash_hit_index = '0;
    stash_has_room = 1'b0;
    stash_free_index = '0;
    for (int i = StashSize - 1; i >= 0; i--) begin
      if (stash_hit[i]) begin
        stash_any_hit   = 1'b1;
        stash_hit_index = stash_index_t'(i);
      end
      if (!stash_valid_q[i]) begin
        stash_has_room   = 1'b1;
        stash_free_index = stash_index_t'(i);
      end
    end
  end

  // Stage 2 action
  logic               s2_stash_set;
  logic               s2_stash_clear;
  stash_index_t       s2_stash_index;
  key_t               s2_stash_key;
  handle_t            s2_stash_handle;
  logic               s2_evict;
  logic               s2_respond;
  map_rsp_t           s2_rsp;
  logic               s2_way_write;
  logic         [1:0] s2_write_table;
  logic         [1:0] s2_write_way;
  logic               kick_more;

  always_comb begin
    s2_way_write = 1'b0;
    s2_write_table = '0;
    s2_write_way = '0;
    s2_way_data = '{tag: '0, handle: s2_handle_q, valid: 1'b0};
    s2_pos_we = 1'b0;
    s2_pos_handle = s2_handle_q;
    s2_pos_data = '0;
    s2_stash_set = 1'b0;
    s2_stash_clear = 1'b0;
    s2_stash_index = s2_slot_q;
    s2_stash_key = s2_key_q;
    s2_stash_handle = s2_handle_q;
    s2_evict = 1'b0;
    s2_respond = s2_valid_q;
    s2_rsp = '{status: MAP_OK, handle: '0};
    kick_more = 1'b0;

    if (s2_valid_q) begin
      unique case (s2_op_q)
        MAP_LOOKUP: begin
          if (any_hit) begin
            s2_rsp.handle = entry_handle[hit_table][hit_way];
          end else if (stash_any_hit) begin
            s2_rsp.handle = stash_handle_q[stash_hit_index];
          end else begin
            s2_rsp.status = MAP_MISS;
          end
        end

        MAP_INSERT: begin
          if (any_hit) begin
            s2_rsp = '{status: MAP_DUP, handle: entry_handle[hit_table][hit_way]};
          end else if (stash_any_hit) begin
            s2_rsp = '{status: MAP_DUP, handle: stash_handle_q[stash_hit_index]};
          end else if (any_empty) begin
            s2_way_write = 1'b1;
            s2_write_table = empty_table;
            s2_write_way = empty_way;
            s2_way_data = '{tag: s2_tag_q[empty_table], handle: s2_handle_q, valid: 1'b1};
            s2_pos_we = 1'b1;
            s2_pos_data = '{
                table_index: empty_table,
                bucket: s2_bucket_q[empty_table],
                way: empty_way
            };
            s2_rsp.handle = s2_handle_q;
          end else if (stash_has_room) begin
            s2_stash_set = 1'b1;
            s2_stash_index = stash_free_index;
            s2_pos_we = 1'b1;
            s2_pos_data = '{
                table_index: StashTable,
                bucket: bucket_t'(stash_free_index),
                way: '0
            };
            s2_rsp.handle = s2_handle_q;
          end else begin
            s2_rsp = '{status: MAP_FULL, handle: s2_handle_q};
          end
        end

        MAP_DELETE_KEY: begin
          if (any_hit) begin
            s2_way_write   = 1'b1;
            s2_write_table = hit_table;
            s2_write_way   = hit_way;
            s2_rsp.handle  = entry_handle[hit_table][hit_way];
          end else if (stash_any_hit) begin
            s2_stash_clear = 1'b1;
            s2_stash_index = stash_hit_index;
            s2_rsp.handle  = stash_handle_q[stash_hit_index];
          end else begin
            s2_rsp.status = MAP_MISS;
          end
        end

        MAP_DELETE_HANDLE: begin
          if (s2_pos_q.table_index == StashTable) begin
            s2_stash_clear = 1'b1;
            s2_stash_index = stash_index_t'(s2_pos_q.bucket);
          end else begin
            s2_way_write   = 1'b1;
            s2_write_table = s2_pos_q.table_index;
            s2_write_way   = s2_pos_q.way;
          end
          s2_rsp.handle = s2_handle_q;
        end

        default: begin
          // Kick step on the stash entry in s2_slot_q
          if (s2_active_q) begin
            s2_way_write = 1'b1;
            s2_pos_we = 1'b1;
            if (any_empty) begin
              s2_write_table = empty_table;
              s2_write_way   = empty_way;
              s2_stash_clear = 1'b1;
            end else begin
              s2_write_table = victim_table;
              s2_write_way = victim_way;
              s2_evict = 1'b1;
              s2_stash_set = 1'b1;
              s2_stash_key = s2_victim_key_q;
              s2_stash_handle = s2_victim_handle_q;
            end
            s2_way_data = '{tag: s2_tag_q[s2_write_table], handle: s2_handle_q, valid: 1'b1};
            s2_pos_data = '{
                table_index: s2_write_table,
                bucket: s2_bucket_q[s2_write_table],
                way: s2_write_way
            };
            kick_more = kick_left_q != '0 && (s2_next_oldest_q[StashSize] || s2_evict);
          end
          s2_respond = !kick_more;
        end
      endcase
    end

    for (int t = 0; t < NumTables; t++) begin
      for (int w = 0; w < NumWays; w++) begin
        s2_way_we[t][w] = s2_way_write && s2_write_table == 2'(t) && s2_write_way == 2'(w);
      end
    end
  end

  // Write record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_way_we_q <= 1'b0;
      wr_table_q <= '0;
      wr_way_q <= '0;
      wr_entry_valid_q <= 1'b0;
      wr_handle_q <= '0;
      wr_stash_we_q <= 1'b0;
      wr_stash_index_q <= '0;
      wr_stash_set_q <= 1'b0;
    end else begin
      wr_valid_q <= s2_valid_q && s2_mutating_q;
      wr_way_we_q <= s2_way_write;
      wr_table_q <= s2_write_table;
      wr_way_q <= s2_write_way;
      wr_entry_valid_q <= s2_way_data.valid;
      wr_handle_q <= s2_way_data.handle;
      wr_stash_we_q <= s2_stash_set || s2_stash_clear;
      wr_stash_index_q <= s2_stash_index;
      wr_stash_set_q <= s2_stash_set;
    end
  end

  // Stash
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_valid_q <= '0;
      for (int i = 0; i < StashSize; i++) begin
        stash_older_q[i] <= '0;
      end
    end else if (s2_stash_set) begin
      stash_valid_q[s2_stash_index] <= 1'b1;
      for (int i = 0; i < StashSize; i++) begin
        stash_older_q[s2_stash_index][i] <= 1'b0;
        stash_older_q[i][s2_stash_index] <= i != int'(s2_stash_index);
      end
    end else if (s2_stash_clear) begin
      stash_valid_q[s2_stash_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_stash_set) begin
      stash_key_q[s2_stash_index] <= s2_stash_key;
      stash_handle_q[s2_stash_index] <= s2_stash_handle;
    end
  end

  // Oldest entry, one cycle behind the stash
  logic [StashSize:0] oldest_now;

  assign oldest_now = oldest_of(stash_valid_q, stash_older_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_found_q <= 1'b0;
      oldest_slot_q  <= '0;
    end else begin
      oldest_found_q <= oldest_now[StashSize];
      oldest_slot_q  <= oldest_now[StashW-1:0];
    end
  end

  // Kick steps
  // The next step works on the oldest entry other than this one, or on the evicted entry that
  // took this slot when no other is left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_busy_q <= 1'b0;
      kick_left_q <= '0;
      kick_next_q <= 1'b0;
      kick_key_q <= '0;
      kick_handle_q <= '0;
      kick_slot_q <= '0;
      victim_q <= '0;
    end else begin
      if (accept && req_i.op == MAP_KICK && oldest_found_q) begin
        kick_busy_q <= 1'b1;
        kick_left_q <= StepW'(KickSteps - 1);
        kick_next_q <= 1'b0;
      end
      if (kick_step_now) begin
        kick_next_q <= 1'b0;
        kick_left_q <= kick_left_q - StepW'(1);
      end
      if (s2_valid_q && s2_kick_q && s2_active_q) begin
        if (kick_more) begin
          kick_next_q <= 1'b1;
          if (s2_next_oldest_q[StashSize]) begin
            kick_slot_q <= s2_next_oldest_q[StashW-1:0];
            kick_key_q <= stash_key_q[s2_next_oldest_q[StashW-1:0]];
            kick_handle_q <= stash_handle_q[s2_next_oldest_q[StashW-1:0]];
          end else begin
            kick_slot_q <= s2_slot_q;
            kick_key_q <= s2_victim_key_q;
            kick_handle_q <= s2_victim_handle_q;
          end
        end else begin
          kick_busy_q <= 1'b0;
        end
      end
      if (s2_evict) begin
        victim_q <= (victim_q == 4'(NumSlots - 1)) ? '0 : victim_q + 4'd1;
      end
    end
  end

  // Second position write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos2_valid_q  <= 1'b0;
      pos2_handle_q <= '0;
      pos2_data_q   <= '0;
    end else begin
      pos2_valid_q  <= s2_evict;
      pos2_handle_q <= s2_victim_handle_q;
      pos2_data_q   <= '{table_index: StashTable, bucket: bucket_t'(s2_slot_q), way: '0};
    end
  end

  // Initialisation pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + bucket_t'(1);
      if (init_addr_q == bucket_t'(NumBuckets - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // Response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= s2_respond;
      if (s2_respond) begin
        rsp_q <= s2_rsp;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Checks
`ifndef SYNTHESIS
  logic [2:0] outstanding_q;
  logic [3:0] stash_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 3'(accept) - 3'(rsp_valid_o);
    end
  end

  always_comb begin
    stash_count = '0;
    for (int i = 0; i < StashSize; i++) begin
      stash_count = stash_count + 4'(stash_valid_q[i]);
    end
  end

  `AME_ASSERT(RspHasRequest_A, !rsp_valid_o || outstanding_q != '0, clk_i, rst_ni)
  `AME_ASSERT(OutstandingBound_A, outstanding_q <= 3'd3, clk_i, rst_ni)
  `AME_ASSERT(StashCountBound_A, stash_count <= 4'(StashSize), clk_i, rst_ni)
  `AME_ASSERT(KickNeedsStashEntry_A, !kick_busy_q || stash_count != '0, clk_i, rst_ni)
`endif

  `AME_ASSERT_HANDSHAKE(ReqHandshake_A, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(ReqValidKnown_A, req_valid_i, clk_i, rst_ni)
  `AME_ASSERT(NoReqBeforeInit_A, !(init_busy_q && accept), clk_i, rst_ni)
  `AME_ASSERT(NoIssueOverWrite_A, !(issue && s2_valid_q && s2_mutating_q), clk_i, rst_ni)
  `AME_ASSERT(OneHitAtMost_A, !(any_hit && stash_any_hit && s2_valid_q), clk_i, rst_ni)
  `AME_ASSERT(StashSetHasRoom_A, !s2_stash_set || s2_evict || !stash_valid_q[s2_stash_index],
              clk_i, rst_ni)
  `AME_ASSERT(StashClearOfEntry_A, !s2_stash_clear || stash_valid_q[s2_stash_index], clk_i, rst_ni)
  `AME_ASSERT(
      DeleteHandleFound_A,
      !(s2_valid_q && s2_op_q == MAP_DELETE_HANDLE && s2_pos_q.table_index != StashTable) || s2_pos_q.way != 2'd3,
      clk_i, rst_ni)
  `AME_ASSERT(VictimInRange_A, victim_q < 4'(NumSlots), clk_i, rst_ni)
  `AME_ASSERT(KickAlone_A, !(kick_step_now && accept), clk_i, rst_ni)

endmodule
