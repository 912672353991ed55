// Level-list integrity of the book engine in simulation, on a mirror of the store and pool RAMs
//
// We mirror the link, body and level RAMs from their own write ports and follow allocations and
// frees at the store's and pool's request ports. Whenever the back end is quiet, every level
// written since the last check is walked from its head. Every FullPeriod cycles, at the next quiet
// cycle, every live level is walked, so that the record counts and the free handles are checked
// too. The verdicts are asserted in the cycle after the check. An iceberg's extension is in no
// list. Its main record names it, and its next link names the level.

module ame_book_list_check
  import ame_pkg::*;
#(
    parameter int unsigned FullPeriod = 4096
) (
    input logic clk_i,
    input logic rst_ni,
    input logic quiet_i,

    // Store request port
    input logic      store_take_i,
    input store_op_e store_op_i,
    input handle_t   store_handle_i,
    input handle_t   free_head_i,

    // Store RAM write ports
    input logic        next_we_i,
    input handle_t     next_addr_i,
    input handle_t     next_wdata_i,
    input logic        prev_we_i,
    input handle_t     prev_addr_i,
    input handle_t     prev_wdata_i,
    input logic        body_we_i,
    input handle_t     body_addr_i,
    input order_body_t body_wdata_i,

    // Pool allocator and RAM write ports
    input logic       pool_alloc_i,
    input level_id_t  pool_alloc_level_i,
    input logic       pool_free_i,
    input level_id_t  pool_level_i,
    input logic       head_we_i,
    input level_id_t  head_addr_i,
    input handle_t    head_wdata_i,
    input logic       rec_we_i,
    input level_id_t  rec_addr_i,
    input handle_t    tail_wdata_i,
    input qty_t       total_wdata_i,
    input qty_t       display_wdata_i
);

  localparam int unsigned CountW = $clog2(NumOrders + 1);

  typedef logic [CountW-1:0] count_t;

  // Mirrors
  handle_t                     next_q      [NumOrders];
  handle_t                     prev_q      [NumOrders];
  order_body_t                 body_q      [NumOrders];
  logic                        live_q      [NumOrders];
  logic                        ext_q       [NumOrders];
  handle_t                     head_q      [NumLevels];
  handle_t                     tail_q      [NumLevels];
  qty_t                        total_q     [NumLevels];
  qty_t                        display_q   [NumLevels];
  logic        [NumLevels-1:0] level_live_q;

  // Levels to walk at the next quiet cycle
  logic        [NumLevels-1:0] dirty_q;
  int unsigned                 since_full_q;
  logic                        full;
  logic                        check_now;

  assign full      = since_full_q >= FullPeriod;
  assign check_now = quiet_i && (dirty_q != '0 || full);

  // Level of a record as the mirrors hold it, an iceberg's through its extension
  function automatic level_id_t level_of(handle_t handle);
    if (ext_q[handle]) begin
      return extension_level(next_q[handle]);
    end else if (body_q[handle].kind == KIND_ICEBERG_MAIN) begin
      return extension_level(next_q[body_extension(body_q[handle])]);
    end
    return body_q[handle].level;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < NumOrders; h++) begin
        live_q[h] <= 1'b0;
        ext_q[h]  <= 1'b0;
      end
      level_live_q <= '0;
      dirty_q      <= '0;
      since_full_q <= 0;
    end else begin
      since_full_q <= (check_now && full) ? 0 : since_full_q + 1;
      if (check_now) begin
        dirty_q <= '0;
      end

      // Store RAMs
      // A write marks the level the record names before and after it. A main record's new body
      // may name an extension whose level is written later, which that write marks.
      if (next_we_i) begin
        next_q[next_addr_i] <= next_wdata_i;
        if (live_q[next_addr_i] && ext_q[next_addr_i]) begin
          dirty_q[extension_level(next_q[next_addr_i])] <= 1'b1;
          dirty_q[extension_level(next_wdata_i)]        <= 1'b1;
        end
      end
      if (prev_we_i) prev_q[prev_addr_i] <= prev_wdata_i;
      if (body_we_i) begin
        body_q[body_addr_i] <= body_wdata_i;
        if (live_q[body_addr_i]) begin
          dirty_q[level_of(body_addr_i)] <= 1'b1;
        end
        if (live_q[body_addr_i] && !ext_q[body_addr_i]) begin
          dirty_q[body_wdata_i.kind == KIND_ICEBERG_MAIN ?
              extension_level(next_q[body_extension(body_wdata_i)]) : body_wdata_i.level] <= 1'b1;
        end
      end

      // Allocations and frees
      if (store_take_i && store_op_i inside {STORE_ALLOC, STORE_ALLOC_EXT}) begin
        live_q[free_head_i] <= 1'b1;
        ext_q[free_head_i]  <= store_op_i == STORE_ALLOC_EXT;
      end
      if (store_take_i && store_op_i inside {STORE_FREE, STORE_FREE_EXT}) begin
        live_q[store_handle_i] <= 1'b0;
        dirty_q[level_of(store_handle_i)] <= 1'b1;
      end

      // Pool RAMs
      if (head_we_i) head_q[head_addr_i] <= head_wdata_i;
      if (rec_we_i) begin
        tail_q[rec_addr_i]    <= tail_wdata_i;
        total_q[rec_addr_i]   <= total_wdata_i;
        display_q[rec_addr_i] <= display_wdata_i;
        dirty_q[rec_addr_i]   <= 1'b1;
      end
      if (pool_alloc_i) begin
        level_live_q[pool_alloc_level_i] <= 1'b1;
      end
      if (pool_free_i) begin
        level_live_q[pool_level_i] <= 1'b0;
      end
    end
  end

  // Walk stamps
  // Each walk stamps the handles it meets. A handle already stamped in the same check is on two
  // lists or met twice, and after a full check every live handle must carry a stamp of it.
  int unsigned visit_q[NumOrders];
  int unsigned stamp_q;

  // Verdicts of the last check
  logic        checked_q;
  logic        reaches_tail_q;
  logic        links_agree_q;
  logic        own_records_q;
  logic        totals_match_q;
  logic        not_empty_q;
  logic        no_repeat_q;
  logic        accounted_q;
  level_id_t   bad_level_q;

  typedef struct packed {
    logic reaches_tail;
    logic links_agree;
    logic own_records;
    logic totals_match;
    logic not_empty;
    logic no_repeat;
    logic accounted;
  } verdict_t;

  // Check at a quiet cycle
  // A quiet cycle writes no RAM, so the mirrors are exact in it. The stamps are bookkeeping of
  // the walks within one cycle and are assigned blocking.
  // verilator lint_off BLKSEQ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
      stamp_q = 0;
      for (int h = 0; h < NumOrders; h++) begin
        visit_q[h] = 0;
      end
    end else begin
      checked_q <= check_now;
      if (check_now) begin
        verdict_t    verdict;
        verdict_t    level_verdict;
        level_id_t   bad_level;
        int unsigned first_stamp;
        count_t      steps;
        count_t      records[NumLevels];
        handle_t     walk;
        handle_t     previous;
        handle_t     extension_handle;
        qty_t        total;
        qty_t        shown;
        // Only the hidden quantity of an extension is summed
        // verilator lint_off UNUSEDSIGNAL
        iceberg_ext_t extension;
        // verilator lint_on UNUSEDSIGNAL

        verdict     = '1;
        bad_level   = '0;
        first_stamp = stamp_q + 1;
        if (full) begin
          for (int l = 0; l < NumLevels; l++) begin
            records[l] = '0;
          end
          for (int h = 0; h < NumOrders; h++) begin
            if (live_q[h] && !ext_q[h]) begin
              records[level_of(handle_t'(h))] = records[level_of(handle_t'(h))] + count_t'(1);
            end
          end
        end
        for (int l = 0; l < NumLevels; l++) begin
          if (level_live_q[l] && (full || dirty_q[l])) begin
            // Walk from the head
            // The head's previous link and the tail's next link are left stale by the engines,
            // so neither is compared. An iceberg's extension is stamped with its main record.
            level_verdict = '1;
            stamp_q       = stamp_q + 1;
            walk          = head_q[l];
            previous      = '0;
            total         = '0;
            shown         = '0;
            steps         = '0;
            for (int unsigned i = 0; i <= NumOrders; i++) begin
              if (i == NumOrders) begin
                level_verdict.reaches_tail = 1'b0;
                break;
              end
              if (!live_q[walk] || ext_q[walk] || 32'(level_of(walk)) != l) begin
                level_verdict.own_records = 1'b0;
              end
              if (visit_q[walk] >= first_stamp) begin
                level_verdict.no_repeat = 1'b0;
                break;
              end
              visit_q[walk] = stamp_q;
              if (i > 0 && prev_q[walk] != previous) begin
                level_verdict.links_agree = 1'b0;
              end
              total = total + body_q[walk].display_qty;
              shown = shown + body_q[walk].display_qty;
              if (body_q[walk].kind == KIND_ICEBERG_MAIN) begin
                extension_handle = body_extension(body_q[walk]);
                if (!live_q[extension_handle] || !ext_q[extension_handle]) begin
                  level_verdict.own_records = 1'b0;
                end
                if (visit_q[extension_handle] >= first_stamp) begin
                  level_verdict.no_repeat = 1'b0;
                end
                visit_q[extension_handle] = stamp_q;
                extension = iceberg_ext_t'(body_q[extension_handle]);
                total     = total + extension.hidden_qty;
              end
              steps = steps + count_t'(1);
              if (walk == tail_q[l]) begin
                break;
              end
              previous = walk;
              walk     = next_q[walk];
            end
            if (total != total_q[l] || shown != display_q[l]) begin
              level_verdict.totals_match = 1'b0;
            end
            if (full && steps != records[l]) begin
              level_verdict.reaches_tail = 1'b0;
            end
            if (full && records[l] == '0) begin
              level_verdict.not_empty = 1'b0;
            end
            if (level_verdict != '1 && verdict == '1) begin
              bad_level = level_id_t'(l);
            end
            verdict = verdict & level_verdict;
          end
        end
        if (full) begin
          for (int h = 0; h < NumOrders; h++) begin
            if (live_q[h] && visit_q[h] < first_stamp) begin
              verdict.accounted = 1'b0;
            end
          end
        end
        reaches_tail_q <= verdict.reaches_tail;
        links_agree_q  <= verdict.links_agree;
        own_records_q  <= verdict.own_records;
        totals_match_q <= verdict.totals_match;
        not_empty_q    <= verdict.not_empty;
        no_repeat_q    <= verdict.no_repeat;
        accounted_q    <= verdict.accounted;
        bad_level_q    <= bad_level;
      end
    end
  end
  // verilator lint_on BLKSEQ

  // Held off until the first reset
  // In simulation the reset can power up deasserted like any flop, so the checks wait for a
  // clock edge with the reset asserted before they read the state.
  bit   reset_seen;
  logic held_off;

  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign held_off = !rst_ni || !reset_seen;

  // verilator lint_off SYNCASYNCNET
  LevelReachesTail_A :
  assert property (@(posedge clk_i) disable iff (held_off) checked_q |-> reaches_tail_q)
  else $error("level %0d does not reach its tail in its record count", bad_level_q);
  LevelLinksAgree_A :
  assert property (@(posedge clk_i) disable iff (held_off) checked_q |-> links_agree_q)
  else $error("level %0d has a previous link that disagrees with a next link", bad_level_q);
  LevelOwnRecords_A :
  assert property (@(posedge clk_i) disable iff (held_off) checked_q |-> own_records_q)
  else $error("level %0d holds a free handle, another level's order or a misplaced extension",
              bad_level_q);
  LevelTotals_A :
  assert property (@(posedge clk_i) disable iff (held_off) checked_q |-> totals_match_q)
  else $error("level %0d totals differ from the sum of its orders", bad_level_q);
  LevelNotEmpty_A :
  assert property (@(posedge clk_i) disable iff (held_off) checked_q |-> not_empty_q)
  else $error("level %0d is live with no order", bad_level_q);
  LevelNoRepeat_A :
  assert property (@(posedge clk_i) disable iff (held_off) checked_q |-> no_repeat_q)
  else $error("level %0d meets a handle twice", bad_level_q);
  LevelAccounted_A :
  assert property (@(posedge clk_i) disable iff (held_off) checked_q |-> accounted_q)
  else $error("a live handle is on no level's list");
  // verilator lint_on SYNCASYNCNET

endmodule
