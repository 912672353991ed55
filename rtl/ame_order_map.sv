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

  // Initialisation
  logic                         init_busy_q;
  bucket_t                      init_addr_q;

  // Stash
  logic         [StashSize-1:0] stash_valid;
  key_t                         stash_key          [StashSize];
  handle_t                      stash_handle       [StashSize];
  stash_index_t                 oldest_slot;
  logic                         oldest_found;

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

  // Stage 2 outcome
  logic                         write_pending;
  logic                         s2_way_we          [NumTables] [NumWays];
  entry_t                       s2_way_data;
  logic                         s2_pos_we;
  position_t                    s2_pos_data;
  logic                         s2_stash_set;
  logic                         s2_stash_clear;
  stash_index_t                 s2_stash_index;
  key_t                         s2_stash_key;
  handle_t                      s2_stash_handle;
  logic                         s2_evict;
  logic                         s2_respond;
  map_rsp_t                     s2_rsp;
  logic                         kick_more;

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
    if (req_i.op == MAP_KICK && (s1_mutating_q || write_pending)) begin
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
    issue_slot = oldest_slot;
    issue_active = 1'b0;
    if (kick_step_now) begin
      issue_key = kick_key_q;
      issue_handle = kick_handle_q;
      issue_slot = kick_slot_q;
      issue_active = 1'b1;
    end else if (accept && req_i.op == MAP_KICK) begin
      issue_key = stash_key[oldest_slot];
      issue_handle = stash_handle[oldest_slot];
      issue_active = oldest_found;
    end
  end

  for (genvar t = 0; t < NumTables; t++) begin : g_issue_hash
    ame_map_hash #(
        .TableIndex(t),
        .Inverse   (1'b0)
    ) u_hash (
        .key_i(issue_key),
        .key_o(issue_hash[t])
    );
  end

  // Way RAMs
  // Stage 2 writes and issue reads never meet, because the issue slot is blocked in a write
  // cycle. A delete by handle reads no way RAM.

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

  always_comb begin
    pos_req = 1'b0;
    pos_we = 1'b0;
    pos_addr = req_i.handle;
    pos_wdata = s2_pos_data;
    if (s2_pos_we) begin
      pos_req  = 1'b1;
      pos_we   = 1'b1;
      pos_addr = s2_handle_q;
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

    ame_map_hash #(
        .TableIndex(t),
        .Inverse   (1'b1)
    ) u_unhash (
        .key_i({s1_bucket_q[t], way_rdata[t][victim_way].tag}),
        .key_o(s1_unhash[t])
    );
  end

  assign s1_key_eq = s1_key_q == s2_key_q;
  assign s1_victim_handle = way_rdata[victim_table][victim_way].handle;
  assign s1_victim_key = s1_unhash[victim_table];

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

  // Stage 2 decision
  logic    [TagW-1:0] s2_way_tag;
  logic               s2_way_valid;
  logic    [     1:0] s2_pos_table;
  bucket_t            s2_pos_bucket;
  logic    [     1:0] s2_pos_way;

  ame_map_decide #(
      .BucketW  (BucketW),
      .StashSize(StashSize)
  ) u_decide (
      .clk_i,
      .rst_ni,
      .valid_i            (s2_valid_q),
      .mutating_i         (s2_mutating_q),
      .op_i               (s2_op_q),
      .active_i           (s2_active_q),
      .key_i              (s2_key_q),
      .handle_i           (s2_handle_q),
      .slot_i             (s2_slot_q),
      .bucket_i           (s2_bucket_q),
      .tag_i              (s2_tag_q),
      .hit_i              (s2_hit_q),
      .empty_i            (s2_empty_q),
      .entry_handle_i     (s2_entry_handle_q),
      .stash_hit_i        (s2_stash_hit_q),
      .bucket_eq_i        (s2_bucket_eq_q),
      .tag_eq_i           (s2_tag_eq_q),
      .key_eq_i           (s2_key_eq_q),
      .pos_table_i        (s2_pos_q.table_index),
      .pos_slot_i         (stash_index_t'(s2_pos_q.bucket)),
      .pos_way_i          (s2_pos_q.way),
      .victim_key_i       (s2_victim_key_q),
      .victim_handle_i    (s2_victim_handle_q),
      .next_oldest_found_i(s2_next_oldest_q[StashSize]),
      .victim_table_i     (victim_table),
      .victim_way_i       (victim_way),
      .kick_steps_left_i  (kick_left_q != '0),
      .stash_valid_i      (stash_valid),
      .stash_handle_i     (stash_handle),
      .way_we_o           (s2_way_we),
      .way_tag_o          (s2_way_tag),
      .way_valid_o        (s2_way_valid),
      .pos_we_o           (s2_pos_we),
      .pos_table_o        (s2_pos_table),
      .pos_bucket_o       (s2_pos_bucket),
      .pos_way_o          (s2_pos_way),
      .stash_set_o        (s2_stash_set),
      .stash_clear_o      (s2_stash_clear),
      .stash_index_o      (s2_stash_index),
      .stash_key_o        (s2_stash_key),
      .stash_handle_o     (s2_stash_handle),
      .evict_o            (s2_evict),
      .kick_more_o        (kick_more),
      .respond_o          (s2_respond),
      .rsp_o              (s2_rsp),
      .write_pending_o    (write_pending)
  );

  assign s2_way_data = '{tag: s2_way_tag, handle: s2_handle_q, valid: s2_way_valid};
  assign s2_pos_data = '{table_index: s2_pos_table, bucket: s2_pos_bucket, way: s2_pos_way};

  // Stash
  ame_map_stash #(
      .StashSize(StashSize)
  ) u_stash (
      .clk_i,
      .rst_ni,
      .set_i         (s2_stash_set),
      .clear_i       (s2_stash_clear),
      .index_i       (s2_stash_index),
      .key_i         (s2_stash_key),
      .handle_i      (s2_stash_handle),
      .valid_o       (stash_valid),
      .key_o         (stash_key),
      .handle_o      (stash_handle),
      .oldest_found_o(oldest_found),
      .oldest_slot_o (oldest_slot),
      .lookup_key_i  (s1_key_q),
      .hit_o         (s1_stash_hit),
      .exclude_i     (s1_slot_q),
      .next_oldest_o (s1_next_oldest)
  );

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
      if (accept && req_i.op == MAP_KICK && oldest_found) begin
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
            kick_key_q <= stash_key[s2_next_oldest_q[StashW-1:0]];
            kick_handle_q <= stash_handle[s2_next_oldest_q[StashW-1:0]];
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
  ame_init_counter #(
      .Depth(NumBuckets)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .busy_o(init_busy_q),
      .addr_o(init_addr_q)
  );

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
      stash_count = stash_count + 4'(stash_valid[i]);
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
  `AME_ASSERT(VictimInRange_A, victim_q < 4'(NumSlots), clk_i, rst_ni)
  `AME_ASSERT(KickAlone_A, !(kick_step_now && accept), clk_i, rst_ni)

endmodule
