`include "ame_assert.svh"

// Stage 2 of the order-ID map: decides what a request does and drives the writes for it.
//
// The compare results of stage 1 miss the write that stage 2 made one cycle earlier, so we patch
// that write into them first, from a record of it kept here. A lookup or insert takes the first
// hit or empty way in table order, then the stash. A kick step moves its stash entry into an
// empty way, or evicts the entry under the rotating victim slot back into the stash.
module ame_map_decide
  import ame_pkg::*;
#(
    parameter  int unsigned BucketW   = 11,
    parameter  int unsigned StashSize = 8,
    localparam int unsigned NumTables = 3,
    localparam int unsigned NumWays   = 3,
    localparam int unsigned KeyW      = $bits(map_key_t),
    localparam int unsigned TagW      = KeyW - BucketW,
    localparam int unsigned StashW    = $clog2(StashSize)
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 2 request
    input logic                    valid_i,
    input logic                    mutating_i,
    input map_op_e                 op_i,
    input logic                    active_i,
    input logic    [     KeyW-1:0] key_i,
    input handle_t                 handle_i,
    input logic    [   StashW-1:0] slot_i,
    input logic    [  BucketW-1:0] bucket_i           [NumTables],
    input logic    [     TagW-1:0] tag_i              [NumTables],
    input logic                    hit_i              [NumTables][NumWays],
    input logic                    empty_i            [NumTables][NumWays],
    input handle_t                 entry_handle_i     [NumTables][NumWays],
    input logic    [StashSize-1:0] stash_hit_i,
    input logic                    bucket_eq_i        [NumTables],
    input logic                    tag_eq_i           [NumTables],
    input logic                    key_eq_i,
    input logic    [          1:0] pos_table_i,
    input logic    [   StashW-1:0] pos_slot_i,
    input logic    [          1:0] pos_way_i,
    input logic    [     KeyW-1:0] victim_key_i,
    input handle_t                 victim_handle_i,
    input logic                    next_oldest_found_i,

    // Kick and stash state
    input logic    [          1:0] victim_table_i,
    input logic    [          1:0] victim_way_i,
    input logic                    kick_steps_left_i,
    input logic    [StashSize-1:0] stash_valid_i,
    input handle_t                 stash_handle_i   [StashSize],

    // Way and position writes, which always carry the stage 2 handle
    output logic               way_we_o    [NumTables][NumWays],
    output logic [   TagW-1:0] way_tag_o,
    output logic               way_valid_o,
    output logic               pos_we_o,
    output logic [        1:0] pos_table_o,
    output logic [BucketW-1:0] pos_bucket_o,
    output logic [        1:0] pos_way_o,

    // Stash write
    output logic                 stash_set_o,
    output logic                 stash_clear_o,
    output logic    [StashW-1:0] stash_index_o,
    output logic    [  KeyW-1:0] stash_key_o,
    output handle_t              stash_handle_o,

    output logic     evict_o,
    output logic     kick_more_o,
    output logic     respond_o,
    output map_rsp_t rsp_o,
    output logic     write_pending_o
);

  localparam logic [1:0] StashTable = 2'd3;

  typedef logic [StashW-1:0] stash_index_t;

  // Write record of the last stage 2
  logic                         wr_valid_q;
  logic                         wr_way_we_q;
  logic         [          1:0] wr_table_q;
  logic         [          1:0] wr_way_q;
  logic                         wr_entry_valid_q;
  handle_t                      wr_handle_q;
  logic                         wr_stash_we_q;
  stash_index_t                 wr_stash_index_q;
  logic                         wr_stash_set_q;

  // Patch
  // The write made in the previous cycle was not in the RAM data this request compared, so its
  // slot and any stash entry it changed are corrected here.
  logic                         hit              [NumTables][NumWays];
  logic                         empty            [NumTables][NumWays];
  handle_t                      entry_handle     [NumTables][NumWays];
  logic         [StashSize-1:0] stash_hit;

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      for (int w = 0; w < NumWays; w++) begin
        hit[t][w] = hit_i[t][w];
        empty[t][w] = empty_i[t][w];
        entry_handle[t][w] = entry_handle_i[t][w];
        if (wr_valid_q && wr_way_we_q && wr_table_q == 2'(t) && wr_way_q == 2'(w) &&
            bucket_eq_i[t]) begin
          hit[t][w] = wr_entry_valid_q && tag_eq_i[t];
          empty[t][w] = !wr_entry_valid_q;
          entry_handle[t][w] = wr_handle_q;
        end
      end
    end
    stash_hit = stash_hit_i;
    if (wr_valid_q && wr_stash_we_q) begin
      stash_hit[wr_stash_index_q] = wr_stash_set_q && key_eq_i;
    end
  end

  // Choice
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
      if (!stash_valid_i[i]) begin
        stash_has_room   = 1'b1;
        stash_free_index = stash_index_t'(i);
      end
    end
  end

  // Action
  logic       way_write;
  logic [1:0] write_table;
  logic [1:0] write_way;

  always_comb begin
    way_write = 1'b0;
    write_table = '0;
    write_way = '0;
    way_tag_o = '0;
    way_valid_o = 1'b0;
    pos_we_o = 1'b0;
    pos_table_o = '0;
    pos_bucket_o = '0;
    pos_way_o = '0;
    stash_set_o = 1'b0;
    stash_clear_o = 1'b0;
    stash_index_o = slot_i;
    stash_key_o = key_i;
    stash_handle_o = handle_i;
    evict_o = 1'b0;
    respond_o = valid_i;
    rsp_o = '{status: MAP_OK, handle: '0};
    kick_more_o = 1'b0;

    if (valid_i) begin
      unique case (op_i)
        MAP_LOOKUP: begin
          if (any_hit) begin
            rsp_o.handle = entry_handle[hit_table][hit_way];
          end else if (stash_any_hit) begin
            rsp_o.handle = stash_handle_i[stash_hit_index];
          end else begin
            rsp_o.status = MAP_MISS;
          end
        end

        MAP_INSERT: begin
          if (any_hit) begin
            rsp_o = '{status: MAP_DUP, handle: entry_handle[hit_table][hit_way]};
          end else if (stash_any_hit) begin
            rsp_o = '{status: MAP_DUP, handle: stash_handle_i[stash_hit_index]};
          end else if (any_empty) begin
            way_write = 1'b1;
            write_table = empty_table;
            write_way = empty_way;
            way_tag_o = tag_i[empty_table];
            way_valid_o = 1'b1;
            pos_we_o = 1'b1;
            pos_table_o = empty_table;
            pos_bucket_o = bucket_i[empty_table];
            pos_way_o = empty_way;
            rsp_o.handle = handle_i;
          end else if (stash_has_room) begin
            stash_set_o = 1'b1;
            stash_index_o = stash_free_index;
            pos_we_o = 1'b1;
            pos_table_o = StashTable;
            pos_bucket_o = BucketW'(stash_free_index);
            rsp_o.handle = handle_i;
          end else begin
            rsp_o = '{status: MAP_FULL, handle: handle_i};
          end
        end

        MAP_DELETE_KEY: begin
          if (any_hit) begin
            way_write    = 1'b1;
            write_table  = hit_table;
            write_way    = hit_way;
            rsp_o.handle = entry_handle[hit_table][hit_way];
          end else if (stash_any_hit) begin
            stash_clear_o = 1'b1;
            stash_index_o = stash_hit_index;
            rsp_o.handle  = stash_handle_i[stash_hit_index];
          end else begin
            rsp_o.status = MAP_MISS;
          end
        end

        MAP_DELETE_HANDLE: begin
          if (pos_table_i == StashTable) begin
            stash_clear_o = 1'b1;
            stash_index_o = pos_slot_i;
          end else begin
            way_write   = 1'b1;
            write_table = pos_table_i;
            write_way   = pos_way_i;
          end
          rsp_o.handle = handle_i;
        end

        default: begin
          // Kick step on the stash entry in slot_i
          if (active_i) begin
            way_write = 1'b1;
            pos_we_o  = 1'b1;
            if (any_empty) begin
              write_table   = empty_table;
              write_way     = empty_way;
              stash_clear_o = 1'b1;
            end else begin
              write_table = victim_table_i;
              write_way = victim_way_i;
              evict_o = 1'b1;
              stash_set_o = 1'b1;
              stash_key_o = victim_key_i;
              stash_handle_o = victim_handle_i;
            end
            way_tag_o = tag_i[write_table];
            way_valid_o = 1'b1;
            pos_table_o = write_table;
            pos_bucket_o = bucket_i[write_table];
            pos_way_o = write_way;
            kick_more_o = kick_steps_left_i && (next_oldest_found_i || evict_o);
          end
          respond_o = !kick_more_o;
        end
      endcase
    end

    for (int t = 0; t < NumTables; t++) begin
      for (int w = 0; w < NumWays; w++) begin
        way_we_o[t][w] = way_write && write_table == 2'(t) && write_way == 2'(w);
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
      wr_valid_q <= valid_i && mutating_i;
      wr_way_we_q <= way_write;
      wr_table_q <= write_table;
      wr_way_q <= write_way;
      wr_entry_valid_q <= way_valid_o;
      wr_handle_q <= handle_i;
      wr_stash_we_q <= stash_set_o || stash_clear_o;
      wr_stash_index_q <= stash_index_o;
      wr_stash_set_q <= stash_set_o;
    end
  end

  assign write_pending_o = wr_valid_q;

  `AME_ASSERT(OneHitAtMost_A, !(any_hit && stash_any_hit && valid_i), clk_i, rst_ni)
  `AME_ASSERT(StashSetHasRoom_A, !stash_set_o || evict_o || !stash_valid_i[stash_index_o], clk_i,
              rst_ni)
  `AME_ASSERT(StashClearOfEntry_A, !stash_clear_o || stash_valid_i[stash_index_o], clk_i, rst_ni)
  `AME_ASSERT(
      DeleteHandleFound_A,
      !(valid_i && op_i == MAP_DELETE_HANDLE && pos_table_i != StashTable) || pos_way_i != 2'd3,
      clk_i, rst_ni)

endmodule
