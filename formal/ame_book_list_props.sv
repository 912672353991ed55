// Level-list integrity read from the order store's and level pool's RAMs
module ame_book_list_props
  import ame_pkg::*;
#(
    parameter int unsigned NumHandles = 8,
    parameter int unsigned NumIds = 2,
    localparam int unsigned IndexW = $clog2(NumHandles),
    localparam int unsigned CountW = $clog2(NumHandles + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         quiet_i,
    input handle_t                      next_i      [NumHandles],
    input handle_t                      prev_i      [NumHandles],
    input order_body_t                  body_i      [NumHandles],
    input logic        [NumHandles-1:0] ext_i,
    input logic        [NumHandles-1:0] free_i,
    input logic        [    NumIds-1:0] level_live_i,
    input handle_t                      head_i      [    NumIds],
    input handle_t                      tail_i      [    NumIds],
    input qty_t                         total_i     [    NumIds],
    input qty_t                         display_i   [    NumIds],
    output logic                        ok_o,
    output logic                        local_ok_o
);

  typedef logic [CountW-1:0] count_t;

  // Level of every live record
  // A plain order names its level in its body. An iceberg's main record names its extension
  // instead, and the extension's next link names the level. An extension is found through the
  // main record that names it, and a main record through an extension it names.
  level_id_t             level_of   [NumHandles];
  logic [NumHandles-1:0] owner_found;
  logic [NumHandles-1:0] is_main;

  always_comb begin
    for (int h = 0; h < NumHandles; h++) begin
      handle_t extension;
      extension      = body_extension(body_i[h]);
      is_main[h]     = !ext_i[h] && body_i[h].kind == KIND_ICEBERG_MAIN;
      level_of[h]    = body_i[h].level;
      owner_found[h] = !ext_i[h];
      if (ext_i[h]) begin
        level_of[h] = extension_level(next_i[h]);
        owner_found[h] = 1'b0;
        for (int m = 0; m < NumHandles; m++) begin
          if (!free_i[m] && !ext_i[m] && body_i[m].kind == KIND_ICEBERG_MAIN &&
              32'(body_extension(body_i[m])) == h) begin
            owner_found[h] = 1'b1;
          end
        end
      end else if (is_main[h]) begin
        level_of[h] = '0;
        owner_found[h] = 1'b0;
        if (32'(extension) < NumHandles && ext_i[extension[IndexW-1:0]] &&
            !free_i[extension[IndexW-1:0]]) begin
          level_of[h] = extension_level(next_i[extension[IndexW-1:0]]);
          owner_found[h] = 1'b1;
        end
      end
    end
  end

  // Records of each level, one for every order
  count_t records[NumIds];

  always_comb begin
    for (int l = 0; l < NumIds; l++) begin
      records[l] = '0;
      for (int h = 0; h < NumHandles; h++) begin
        if (!free_i[h] && !ext_i[h] && 32'(level_of[h]) == l) begin
          records[l] = records[l] + count_t'(1);
        end
      end
    end
  end

  // Per-level verdicts
  logic [    NumIds-1:0] not_empty;
  logic [    NumIds-1:0] reaches_tail;
  logic [    NumIds-1:0] links_agree;
  logic [    NumIds-1:0] own_records;
  logic [    NumIds-1:0] totals_match;
  logic [NumHandles-1:0] member      [NumIds];

  // Whole-store verdicts
  logic                  no_repeat;
  logic                  apart_from_free;
  logic                  accounted;

  // Walk from the head
  // Only main and plain records are in a list, and each main record brings its extension along
  // as a member. The extension's previous link holds display bits and is never compared. The
  // head's previous and the tail's next link are left stale by the engines and are not read.
  always_comb begin
    no_repeat    = 1'b1;
    totals_match = '1;
    for (int l = 0; l < NumIds; l++) begin
      handle_t walk;
      handle_t previous;
      handle_t extension;
      qty_t    total;
      qty_t    shown;
      // Only the hidden quantity of an extension is summed
      // verilator lint_off UNUSEDSIGNAL
      iceberg_ext_t part;
      // verilator lint_on UNUSEDSIGNAL

      not_empty[l] = !level_live_i[l] || records[l] != '0;
      reaches_tail[l] = 1'b1;
      links_agree[l] = 1'b1;
      own_records[l] = 1'b1;
      member[l] = '0;
      total = '0;
      shown = '0;
      part = '0;
      walk = head_i[l];
      previous = '0;
      for (int i = 0; i < NumHandles; i++) begin
        if (level_live_i[l] && 32'(i) < 32'(records[l])) begin
          if (32'(walk) >= NumHandles || free_i[walk[IndexW-1:0]] || ext_i[walk[IndexW-1:0]] ||
              32'(level_of[walk[IndexW-1:0]]) != l) begin
            own_records[l] = 1'b0;
          end
          if (member[l][walk[IndexW-1:0]]) begin
            no_repeat = 1'b0;
          end
          if ((walk == tail_i[l]) != (32'(i) + 1 == 32'(records[l]))) begin
            reaches_tail[l] = 1'b0;
          end
          if (i > 0 && prev_i[walk[IndexW-1:0]] != previous) begin
            links_agree[l] = 1'b0;
          end
          total = total + body_i[walk[IndexW-1:0]].display_qty;
          shown = shown + body_i[walk[IndexW-1:0]].display_qty;
          member[l][walk[IndexW-1:0]] = 1'b1;
          if (is_main[walk[IndexW-1:0]]) begin
            extension = body_extension(body_i[walk[IndexW-1:0]]);
            if (32'(extension) >= NumHandles || !owner_found[walk[IndexW-1:0]]) begin
              own_records[l] = 1'b0;
            end else begin
              if (member[l][extension[IndexW-1:0]]) begin
                no_repeat = 1'b0;
              end
              part = iceberg_ext_t'(body_i[extension[IndexW-1:0]]);
              total = total + part.hidden_qty;
              member[l][extension[IndexW-1:0]] = 1'b1;
            end
          end
          previous = walk;
          walk = next_i[walk[IndexW-1:0]];
        end
      end
      totals_match[l] = !level_live_i[l] || (total == total_i[l] && shown == display_i[l]);
    end
  end

  // Levels against each other and the free list
  always_comb begin
    logic [NumHandles-1:0] seen;
    seen = '0;
    apart_from_free = 1'b1;
    for (int l = 0; l < NumIds; l++) begin
      if ((seen & member[l]) != '0) begin
        apart_from_free = 1'b0;
      end
      seen = seen | member[l];
    end
    if ((seen & free_i) != '0) begin
      apart_from_free = 1'b0;
    end
    accounted = (seen | free_i) == '1;
  end

  // Neighbour checks
  // These read one link away from each handle, so a solver handles them far more easily than the
  // walks. They leave out only a ring of records that no head reaches, which the walks catch.
  logic [NumHandles-1:0] forward_ok;
  logic [NumHandles-1:0] backward_ok;
  logic [    NumIds-1:0] ends_ok;
  logic [    NumIds-1:0] sums_ok;

  always_comb begin
    for (int h = 0; h < NumHandles; h++) begin
      handle_t   behind;
      handle_t   ahead;
      logic      is_tail;
      logic      is_head;
      level_id_t level;

      level   = level_of[h];
      behind   = next_i[h];
      ahead  = prev_i[h];
      is_tail = 1'b0;
      is_head = 1'b0;
      for (int l = 0; l < NumIds; l++) begin
        if (32'(level) == l) begin
          is_tail = tail_i[l] == handle_t'(h);
          is_head = head_i[l] == handle_t'(h);
        end
      end
      forward_ok[h]  = 1'b1;
      backward_ok[h] = 1'b1;
      if (!free_i[h]) begin
        if (!owner_found[h] || 32'(level) >= NumIds || !level_live_i[level[$clog2(NumIds)-1:0]]) begin
          forward_ok[h] = 1'b0;
        end
        if (!ext_i[h] && !is_tail && (32'(behind) >= NumHandles || free_i[behind[IndexW-1:0]] ||
            level_of[behind[IndexW-1:0]] != level || ext_i[behind[IndexW-1:0]] ||
            prev_i[behind[IndexW-1:0]] != handle_t'(h))) begin
          forward_ok[h] = 1'b0;
        end
        if (ext_i[h] && is_tail) begin
          forward_ok[h] = 1'b0;
        end
        if (!ext_i[h] && !is_head && (32'(ahead) >= NumHandles || free_i[ahead[IndexW-1:0]] ||
            level_of[ahead[IndexW-1:0]] != level || ext_i[ahead[IndexW-1:0]] ||
            next_i[ahead[IndexW-1:0]] != handle_t'(h))) begin
          backward_ok[h] = 1'b0;
        end
        if (ext_i[h] && is_head) begin
          backward_ok[h] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    sums_ok = '1;
    ends_ok = '1;
    for (int l = 0; l < NumIds; l++) begin
      qty_t total;
      qty_t shown;
      // verilator lint_off UNUSEDSIGNAL
      iceberg_ext_t part;
      // verilator lint_on UNUSEDSIGNAL
      total = '0;
      shown = '0;
      part  = '0;
      for (int h = 0; h < NumHandles; h++) begin
        if (!free_i[h] && 32'(level_of[h]) == l) begin
          part = iceberg_ext_t'(body_i[h]);
          if (ext_i[h]) begin
            total = total + part.hidden_qty;
          end else begin
            total = total + body_i[h].display_qty;
            shown = shown + body_i[h].display_qty;
          end
        end
      end
      sums_ok[l] = !level_live_i[l] || (total == total_i[l] && shown == display_i[l]);
      ends_ok[l] = !level_live_i[l] || (32'(head_i[l]) < NumHandles && 32'(tail_i[l]) < NumHandles &&
          !free_i[head_i[l][IndexW-1:0]] && !free_i[tail_i[l][IndexW-1:0]] &&
          !ext_i[head_i[l][IndexW-1:0]] && !ext_i[tail_i[l][IndexW-1:0]] &&
          32'(level_of[head_i[l][IndexW-1:0]]) == l && 32'(level_of[tail_i[l][IndexW-1:0]]) == l);
    end
  end

  assign local_ok_o = &forward_ok && &backward_ok && &ends_ok && &sums_ok;

  assign ok_o = &not_empty && &reaches_tail && &links_agree && &own_records && &totals_match &&
      no_repeat && apart_from_free && accounted;

  // Properties
  // Yosys takes immediate assertions only, so the same verdicts are asserted twice.
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && quiet_i) begin
      assert (&forward_ok);
      assert (&backward_ok);
      assert (&ends_ok);
      assert (&sums_ok);
      assert (&not_empty);
      assert (&reaches_tail);
      assert (&links_agree);
      assert (&own_records);
      assert (&totals_match);
      assert (no_repeat);
      assert (apart_from_free);
      assert (accounted);
    end
  end
`else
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
  LevelForward_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &forward_ok);
  LevelBackward_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &backward_ok);
  LevelEnds_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &ends_ok);
  LevelSums_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &sums_ok);
  LevelNotEmpty_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &not_empty);
  LevelReachesTail_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &reaches_tail);
  LevelLinksAgree_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &links_agree);
  LevelOwnRecords_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &own_records);
  LevelTotals_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> &totals_match);
  LevelNoRepeat_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> no_repeat);
  LevelApartFromFree_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> apart_from_free);
  LevelAccounted_A :
  assert property (@(posedge clk_i) disable iff (held_off) quiet_i |-> accounted);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
