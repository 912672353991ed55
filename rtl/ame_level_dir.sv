// Level directory: two-choice cuckoo hash from level key to level id.
//
// Each of the two tables has its own invertible 16-bit hash of the key, split into a 10-bit bucket
// and a 6-bit tag, so bucket and tag name the key exactly and no key is stored in the RAM. A new
// level goes into the less loaded of its two buckets, else it evicts entries for at most
// DirKickSteps steps, and what is still homeless goes to an eight-entry stash in flops. A command
// reads both buckets in its accept cycle and its answer is on rsp_* two cycles later. A REMOVE
// whose place a walk found skips the read and only writes its way. Writes wait in each table's
// buffer while the table is read, so a FIND or a REMOVE may go in while a REMOVE writes.

`include "ame_assert.svh"

module ame_level_dir
  import ame_pkg::*;
#(
    parameter int unsigned DirKickSteps = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic             init_done_o,
    output logic             busy_o,
    output logic             find_busy_o,
    output logic             drain_due_o,
    input  logic             cmd_valid_i,
    input  lx_op_e           cmd_op_i,
    output logic             remove_busy_o,
    input  level_key_t       cmd_key_i,
    input  level_id_t        cmd_level_i,
    input  lx_loc_t          cmd_loc_i,
    output logic             rsp_valid_o,
    output logic             rsp_hit_o,
    output logic             rsp_full_o,
    output level_id_t        rsp_level_o,
    output lx_loc_t          rsp_loc_o,
    output logic             moved_o,
    output logic       [3:0] stash_count_o
);

  localparam int unsigned NumTables = 2;
  localparam int unsigned NumBuckets = 1024;
  localparam int unsigned BucketW = 10;
  localparam int unsigned NumWays = 4;
  localparam int unsigned TagW = 6;
  localparam int unsigned HashW = BucketW + TagW;
  localparam int unsigned StashDepth = 8;
  localparam int unsigned StepW = $clog2(DirKickSteps + 1);

  typedef logic [HashW-1:0] hash_t;
  typedef logic [BucketW-1:0] bucket_t;

  typedef struct packed {
    logic            valid;
    logic [TagW-1:0] tag;
    level_id_t       level;
  } entry_t;

  typedef entry_t [NumWays-1:0] bucket_word_t;

  typedef struct packed {
    level_key_t key;
    level_id_t  level;
    hash_t      hash0;
    hash_t      hash1;
  } stash_entry_t;

  typedef enum logic [1:0] {
    KICK_IDLE,
    KICK_READ,
    KICK_WAIT,
    KICK_DECIDE
  } kick_state_e;

  // Hashes
  // Both hashes are chains of xor-shift steps, each invertible, so an evicted entry's key is
  // rebuilt from its bucket and tag.
  function automatic hash_t shl_xor(hash_t x, int unsigned amount);
    return x ^ (x << amount);
  endfunction

  function automatic hash_t shr_xor(hash_t x, int unsigned amount);
    return x ^ (x >> amount);
  endfunction

  function automatic hash_t undo_shl_xor(hash_t y, int unsigned amount);
    hash_t x;
    x = y;
    for (int unsigned k = 1; k * amount < HashW; k++) begin
      x = x ^ (y << (k * amount));
    end
    return x;
  endfunction

  function automatic hash_t undo_shr_xor(hash_t y, int unsigned amount);
    hash_t x;
    x = y;
    for (int unsigned k = 1; k * amount < HashW; k++) begin
      x = x ^ (y >> (k * amount));
    end
    return x;
  endfunction

  function automatic hash_t hash_of(logic upper, level_key_t key);
    hash_t x;
    x = hash_t'(key);
    if (!upper) begin
      x = shl_xor(x, 8);
      x = shr_xor(x, 13);
      x = shl_xor(x, 8);
      x = shr_xor(x, 8);
    end else begin
      x = shl_xor(x, 11);
      x = shr_xor(x, 7);
      x = shl_xor(x, 13);
      x = shr_xor(x, 4);
    end
    return x;
  endfunction

  function automatic level_key_t key_of(logic upper, hash_t hash);
    hash_t x;
    x = hash;
    if (!upper) begin
      x = undo_shr_xor(x, 8);
      x = undo_shl_xor(x, 8);
      x = undo_shr_xor(x, 13);
      x = undo_shl_xor(x, 8);
    end else begin
      x = undo_shr_xor(x, 4);
      x = undo_shl_xor(x, 13);
      x = undo_shr_xor(x, 7);
      x = undo_shl_xor(x, 11);
    end
    return level_key_t'(x);
  endfunction

  // State
  logic                          init_busy_q;
  bucket_t                       init_addr_q;

  logic                          s1_valid_q;
  lx_op_e                        s1_op_q;
  level_id_t                     s1_level_q;
  lx_loc_t                       s1_loc_q;
  hash_t                         s1_hash_q        [ NumTables];
  logic         [StashDepth-1:0] s1_stash_hit_q;
  logic         [StashDepth-1:0] s1_drain_q       [ NumTables];

  logic                          s2_valid_q;
  lx_op_e                        s2_op_q;
  level_id_t                     s2_level_q;
  lx_loc_t                       s2_loc_q;
  hash_t                         s2_hash_q        [ NumTables];
  logic         [StashDepth-1:0] s2_stash_hit_q;
  logic         [StashDepth-1:0] s2_drain_q       [ NumTables];
  bucket_word_t                  s2_bucket_q      [ NumTables];

  stash_entry_t                  stash_q          [StashDepth];
  logic         [StashDepth-1:0] stash_valid_q;
  logic         [           1:0] kick_way_q;

  kick_state_e                   kick_state_q;
  logic                          kick_table_q;
  hash_t                         kick_hash_q;
  hash_t                         kick_from_hash_q;
  level_id_t                     kick_level_q;
  logic         [     StepW-1:0] kick_steps_q;
  bucket_word_t                  kick_bucket_q;

  // Tables
  logic         [ NumTables-1:0] table_read;
  bucket_t                       table_read_addr  [ NumTables];
  logic         [ NumTables-1:0] table_write;
  bucket_t                       table_write_addr [ NumTables];
  logic         [           1:0] table_write_way  [ NumTables];
  entry_t                        table_write_entry[ NumTables];
  bucket_word_t                  ram_rdata        [ NumTables];
  logic         [ NumTables-1:0] table_dirty;

  for (genvar t = 0; t < NumTables; t++) begin : g_table
    ame_level_dir_table #(
        .NumBuckets(NumBuckets),
        .NumWays   (NumWays),
        .EntryW    ($bits(entry_t))
    ) u_table (
        .clk_i,
        .rst_ni,
        .init_i       (init_busy_q),
        .init_addr_i  (init_addr_q),
        .read_i       (table_read[t]),
        .read_addr_i  (table_read_addr[t]),
        .write_i      (table_write[t]),
        .write_addr_i (table_write_addr[t]),
        .write_way_i  (table_write_way[t]),
        .write_entry_i(table_write_entry[t]),
        .rdata_o      (ram_rdata[t]),
        .dirty_o      (table_dirty[t])
    );
  end

  // Command intake
  // A REMOVE in the RAM-data stage drains the buffer of the table it will write while nothing
  // reads, because its decide may meet a read. A REMOVE with a known place reads nothing, so it
  // may follow a REMOVE into the decide stage.
  logic                   accept;
  logic                   cmd_reads;
  logic                   write_op_pending;
  logic                   create_pending;
  logic                   kick_busy;
  logic                   drain_due;
  hash_t                  cmd_hash         [NumTables];
  logic  [StashDepth-1:0] cmd_stash_hit;
  logic  [StashDepth-1:0] cmd_drain        [NumTables];
  logic  [StashDepth-1:0] stash_clear;

  assign kick_busy = kick_state_q != KICK_IDLE;
  assign write_op_pending = (s1_valid_q && s1_op_q != LX_FIND) || (s2_valid_q && s2_op_q != LX_FIND);
  assign create_pending = (s1_valid_q && s1_op_q == LX_CREATE) ||
      (s2_valid_q && s2_op_q == LX_CREATE);
  assign drain_due = s1_valid_q && s1_op_q == LX_REMOVE &&
      (s1_loc_q.valid ? table_dirty[s1_loc_q.upper] : |table_dirty);
  assign busy_o = init_busy_q || write_op_pending || kick_busy;
  assign find_busy_o = init_busy_q || create_pending || kick_busy;
  assign drain_due_o = drain_due;
  assign remove_busy_o = init_busy_q || (s1_valid_q && s1_op_q != LX_FIND) || create_pending ||
      kick_busy;
  assign cmd_reads = !(cmd_op_i == LX_REMOVE && cmd_loc_i.valid);

  always_comb begin
    unique case (cmd_op_i)
      LX_FIND: accept = cmd_valid_i && !find_busy_o && !drain_due;
      LX_REMOVE:
      accept = cmd_valid_i && !remove_busy_o && !(cmd_reads && (find_busy_o || drain_due));
      default: accept = cmd_valid_i && !busy_o;
    endcase
  end

  assign init_done_o = !init_busy_q;

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      cmd_hash[t] = hash_of(1'(t), cmd_key_i);
    end
    for (int i = 0; i < StashDepth; i++) begin
      cmd_stash_hit[i] = stash_valid_q[i] && stash_q[i].key == cmd_key_i;
      cmd_drain[0][i] = stash_valid_q[i] && stash_q[i].hash0[BucketW-1:0] == cmd_hash[0][BucketW-1:0];
      cmd_drain[1][i] = stash_valid_q[i] && stash_q[i].hash1[BucketW-1:0] == cmd_hash[1][BucketW-1:0];
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
      s2_valid_q <= s1_valid_q;
    end
  end

  // A stash entry that the decide of this cycle takes out is no longer there for the command
  // behind it.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_op_q        <= cmd_op_i;
      s1_level_q     <= cmd_level_i;
      s1_loc_q       <= cmd_op_i == LX_REMOVE ? cmd_loc_i : '0;
      s1_hash_q      <= cmd_hash;
      s1_stash_hit_q <= cmd_stash_hit & ~stash_clear;
      for (int t = 0; t < NumTables; t++) begin
        s1_drain_q[t] <= cmd_drain[t] & ~stash_clear;
      end
    end
    if (s1_valid_q) begin
      s2_op_q        <= s1_op_q;
      s2_level_q     <= s1_level_q;
      s2_loc_q       <= s1_loc_q;
      s2_hash_q      <= s1_hash_q;
      s2_stash_hit_q <= s1_stash_hit_q;
      s2_drain_q     <= s1_drain_q;
      s2_bucket_q    <= ram_rdata;
    end
  end

  // Bucket decode
  logic [NumWays-1:0] tag_hit[NumTables];
  logic [NumWays-1:0] way_free[NumTables];
  logic [2:0] load[NumTables];
  logic [1:0] hit_way[NumTables];
  logic [1:0] free_way[NumTables];
  logic stash_hit;
  logic [2:0] stash_hit_index;
  logic [3:0] stash_count;
  logic stash_room;
  logic [2:0] stash_free_index;

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      load[t] = '0;
      hit_way[t] = '0;
      free_way[t] = '0;
      for (int w = NumWays - 1; w >= 0; w--) begin
        tag_hit[t][w] = s2_bucket_q[t][w].valid && s2_bucket_q[t][w].tag == s2_hash_q[t][HashW-1:BucketW];
        way_free[t][w] = !s2_bucket_q[t][w].valid;
        load[t] = load[t] + 3'(s2_bucket_q[t][w].valid);
        if (tag_hit[t][w]) begin
          hit_way[t] = 2'(w);
        end
        if (way_free[t][w]) begin
          free_way[t] = 2'(w);
        end
      end
    end

    stash_hit = |s2_stash_hit_q;
    stash_hit_index = '0;
    stash_count = '0;
    stash_room = 1'b0;
    stash_free_index = '0;
    for (int i = StashDepth - 1; i >= 0; i--) begin
      stash_count = stash_count + 4'(stash_valid_q[i]);
      if (s2_stash_hit_q[i]) begin
        stash_hit_index = 3'(i);
      end
      if (!stash_valid_q[i]) begin
        stash_room = 1'b1;
        stash_free_index = 3'(i);
      end
    end
  end

  // Drain candidates
  // A removal frees one way, and the lowest stash entry that hashes to that bucket moves into it.
  logic   [NumTables-1:0] drain_valid;
  logic   [          2:0] drain_index [NumTables];
  entry_t                 drain_entry [NumTables];

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      drain_valid[t] = |s2_drain_q[t];
      drain_index[t] = '0;
      for (int i = StashDepth - 1; i >= 0; i--) begin
        if (s2_drain_q[t][i]) begin
          drain_index[t] = 3'(i);
        end
      end
      drain_entry[t].valid = drain_valid[t];
      drain_entry[t].tag = t == 0 ? stash_q[drain_index[t]].hash0[HashW-1:BucketW]
                                  : stash_q[drain_index[t]].hash1[HashW-1:BucketW];
      drain_entry[t].level = stash_q[drain_index[t]].level;
    end
  end

  // Decide stage
  // A REMOVE with a known place takes its table and way from the walk, and its bucket words were
  // not read.
  logic         decide_create;
  logic         decide_remove;
  logic         decide_known;
  logic         create_room;
  logic         create_table;
  logic         create_kick;
  logic         create_full;
  logic         remove_table;
  logic   [1:0] remove_way;
  logic         remove_in_table;
  entry_t       new_entry       [NumTables];
  logic         decide_write    [NumTables];
  logic   [1:0] decide_way      [NumTables];
  entry_t       decide_entry    [NumTables];

  assign decide_create = s2_valid_q && s2_op_q == LX_CREATE;
  assign decide_remove = s2_valid_q && s2_op_q == LX_REMOVE;
  assign decide_known  = decide_remove && s2_loc_q.valid;

  always_comb begin
    create_room = |way_free[0] || |way_free[1];
    create_table = load[1] < load[0];
    create_kick = !create_room && stash_room;
    create_full = !create_room && !stash_room;
    if (s2_loc_q.valid) begin
      remove_in_table = 1'b1;
      remove_table = s2_loc_q.upper;
      remove_way = s2_loc_q.way;
    end else begin
      remove_in_table = |tag_hit[0] || |tag_hit[1];
      remove_table = !(|tag_hit[0]);
      remove_way = hit_way[remove_table];
    end

    for (int t = 0; t < NumTables; t++) begin
      new_entry[t].valid = 1'b1;
      new_entry[t].tag = s2_hash_q[t][HashW-1:BucketW];
      new_entry[t].level = s2_level_q;
      decide_write[t] = 1'b0;
      decide_way[t] = free_way[t];
      decide_entry[t] = new_entry[t];
    end

    if (decide_create && create_room) begin
      decide_write[create_table] = 1'b1;
    end else if (decide_create && create_kick) begin
      decide_write[0] = 1'b1;
      decide_way[0] = kick_way_q;
    end else if (decide_remove && remove_in_table) begin
      decide_write[remove_table] = 1'b1;
      decide_way[remove_table] = remove_way;
      decide_entry[remove_table] = drain_entry[remove_table];
    end
  end

  // Kick step
  logic               kick_decide;
  logic               kick_place;
  logic               kick_evict;
  logic               kick_stash;
  logic         [1:0] kick_free_way;
  entry_t             kick_entry;
  logic         [1:0] kick_write_way;
  entry_t             victim;
  logic               victim_table;
  hash_t              victim_hash;
  level_key_t         victim_key;
  hash_t              victim_next_hash;

  assign kick_decide = kick_state_q == KICK_DECIDE;

  always_comb begin
    kick_free_way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (!kick_bucket_q[w].valid) begin
        kick_free_way = 2'(w);
      end
    end
    kick_place = kick_decide && !(&{kick_bucket_q[3].valid, kick_bucket_q[2].valid,
                                    kick_bucket_q[1].valid, kick_bucket_q[0].valid});
    kick_evict = kick_decide && !kick_place && kick_steps_q < StepW'(DirKickSteps);
    kick_stash = kick_decide && !kick_place && !kick_evict;

    kick_entry.valid = 1'b1;
    kick_entry.tag = kick_hash_q[HashW-1:BucketW];
    kick_entry.level = kick_level_q;
    kick_write_way = kick_place ? kick_free_way : kick_way_q;

    // The victim comes from table 0 at the first step and from the kicked table after that.
    if (kick_decide) begin
      victim = kick_bucket_q[kick_way_q];
      victim_table = kick_table_q;
      victim_hash = {victim.tag, kick_hash_q[BucketW-1:0]};
    end else begin
      victim = s2_bucket_q[0][kick_way_q];
      victim_table = 1'b0;
      victim_hash = {victim.tag, s2_hash_q[0][BucketW-1:0]};
    end
    victim_key = key_of(victim_table, victim_hash);
    victim_next_hash = hash_of(!victim_table, victim_key);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_state_q <= KICK_IDLE;
      kick_way_q   <= '0;
    end else begin
      unique case (kick_state_q)
        KICK_IDLE: begin
          if (decide_create && create_kick) begin
            kick_state_q <= KICK_READ;
            kick_way_q   <= kick_way_q + 2'd1;
          end
        end
        KICK_READ: kick_state_q <= KICK_WAIT;
        KICK_WAIT: kick_state_q <= KICK_DECIDE;
        KICK_DECIDE: begin
          if (kick_evict) begin
            kick_state_q <= KICK_READ;
            kick_way_q   <= kick_way_q + 2'd1;
          end else begin
            kick_state_q <= KICK_IDLE;
          end
        end
        default:   kick_state_q <= KICK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((decide_create && create_kick) || kick_evict) begin
      kick_table_q     <= !victim_table;
      kick_hash_q      <= victim_next_hash;
      kick_from_hash_q <= victim_hash;
      kick_level_q     <= victim.level;
    end
    if (decide_create && create_kick) begin
      kick_steps_q <= StepW'(1);
    end else if (kick_evict) begin
      kick_steps_q <= kick_steps_q + StepW'(1);
    end
    if (kick_state_q == KICK_WAIT) begin
      kick_bucket_q <= ram_rdata[kick_table_q];
    end
  end

  // Stash
  stash_entry_t stash_new;

  always_comb begin
    stash_new.level = kick_level_q;
    stash_new.key   = key_of(kick_table_q, kick_hash_q);
    stash_new.hash0 = kick_table_q ? kick_from_hash_q : kick_hash_q;
    stash_new.hash1 = kick_table_q ? kick_hash_q : kick_from_hash_q;
  end

  // A refill from the stash is written like any other entry, so reads of its bucket see it
  // through the table's buffer.
  always_comb begin
    stash_clear = '0;
    if (decide_remove && !remove_in_table && stash_hit) begin
      stash_clear[stash_hit_index] = 1'b1;
    end
    if (decide_remove && remove_in_table && drain_valid[remove_table]) begin
      stash_clear[drain_index[remove_table]] = 1'b1;
    end
  end

  // Only the valid bits are reset. Keeping the reset out of the payload
  // flops keeps it out of their data path as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_valid_q <= '0;
    end else begin
      stash_valid_q <= (stash_valid_q | (StashDepth'(kick_stash) << stash_free_index)) &
          ~stash_clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (kick_stash) begin
      stash_q[stash_free_index] <= stash_new;
    end
  end

  // Initialisation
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

  // Table port schedule
  // Reads come from an accepted command or a kick step, writes from the decide stage or a kick
  // step, and a kick never overlaps a command.
  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      table_read[t] = 1'b0;
      table_read_addr[t] = cmd_hash[t][BucketW-1:0];
      table_write[t] = 1'b0;
      table_write_addr[t] = s2_hash_q[t][BucketW-1:0];
      table_write_way[t] = decide_way[t];
      table_write_entry[t] = decide_entry[t];
      if (!init_busy_q) begin
        if (accept && cmd_reads) begin
          table_read[t] = 1'b1;
        end else if (kick_table_q == 1'(t) && kick_state_q == KICK_READ) begin
          table_read[t] = 1'b1;
          table_read_addr[t] = kick_hash_q[BucketW-1:0];
        end
        if (decide_write[t]) begin
          table_write[t] = 1'b1;
        end else if (kick_table_q == 1'(t) && (kick_place || kick_evict)) begin
          table_write[t] = 1'b1;
          table_write_addr[t] = kick_hash_q[BucketW-1:0];
          table_write_way[t] = kick_write_way;
          table_write_entry[t] = kick_entry;
        end
      end
    end
  end

  // Answers
  always_comb begin
    rsp_valid_o = s2_valid_q;
    rsp_full_o  = decide_create && create_full;
    rsp_level_o = stash_q[stash_hit_index].level;
    rsp_loc_o   = '0;
    if (|tag_hit[0]) begin
      rsp_level_o = s2_bucket_q[0][hit_way[0]].level;
      rsp_loc_o   = '{valid: 1'b1, upper: 1'b0, way: hit_way[0]};
    end else if (|tag_hit[1]) begin
      rsp_level_o = s2_bucket_q[1][hit_way[1]].level;
      rsp_loc_o   = '{valid: 1'b1, upper: 1'b1, way: hit_way[1]};
    end
    unique case (s2_op_q)
      LX_CREATE: rsp_hit_o = !create_full;
      default:   rsp_hit_o = remove_in_table || stash_hit;
    endcase
  end

  // A stash refill written while a command reads the same bucket, which takes it from the buffer
  logic refill_read;

  assign refill_read = decide_remove && remove_in_table && drain_valid[remove_table] && accept &&
      cmd_reads && cmd_hash[remove_table][BucketW-1:0] == s2_hash_q[remove_table][BucketW-1:0];

  // Every place that a walk has found is stale once a kick moves an entry
  assign moved_o = (decide_create && create_kick) || kick_evict;

  assign stash_count_o = stash_count;

  // Checks
  `AME_ASSERT(StashBound_A, stash_count <= 4'(StashDepth), clk_i, rst_ni)
  `AME_ASSERT(StashInsertRoom_A, kick_stash |-> !stash_valid_q[stash_free_index], clk_i, rst_ni)
  `AME_ASSERT(KickStartsWithRoom_A, (decide_create && create_kick) |-> stash_room, clk_i, rst_ni)
  `AME_ASSERT(NoCommandWhileBusy_A, cmd_valid_i |-> accept, clk_i, rst_ni)
  `AME_ASSERT(RemoveFindsKey_A, decide_remove |-> (remove_in_table || stash_hit), clk_i, rst_ni)
  `AME_ASSERT(KeyInOnePlace_A, (s2_valid_q && s2_op_q != LX_CREATE && !decide_known) |-> $onehot0
                               ({|tag_hit[0], |tag_hit[1], stash_hit}), clk_i, rst_ni)
  `AME_ASSERT(KnownNotInStash_A, decide_known |-> !stash_hit, clk_i, rst_ni)

  `AME_ASSERT(CreateKeyAbsent_A, decide_create |-> !(|tag_hit[0] || |tag_hit[1] || stash_hit),
              clk_i, rst_ni)
  `AME_ASSERT(VictimValid_A, ((decide_create && create_kick) || kick_evict) |-> victim.valid,
              clk_i, rst_ni)
  `AME_ASSERT(StashCountOut_A, stash_count_o == stash_count, clk_i, rst_ni)

  `AME_COVER(KickIntoStash_C, kick_stash, clk_i, rst_ni)
  `AME_COVER(KnownRemove_C, decide_known, clk_i, rst_ni)
  `AME_COVER(DrainDue_C, drain_due, clk_i, rst_ni)
  `AME_COVER(StashRefillRead_C, refill_read, clk_i, rst_ni)

endmodule
