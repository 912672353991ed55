// FOK pass of the sweep, which decides before any fill whether the opposite side holds the
// order's quantity. Without an STP group we add up level totals as the walk gives them. With a
// group we follow each level's FIFO through the order store and count what matching would fill,
// one read per order and one more per iceberg extension, which the main record names. The main
// record's next link and tail test are kept while its extension is read. The next level is popped while the
// current one is read, so a level change starts its head read in the cycle the old tail arrives.

`include "ame_assert.svh"

module ame_match_fok
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg,
    parameter bit FeatStp     = DefFeatStp
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    // Only the quantity and the STP fields are read, and of the records only what the pass needs
    // verilator lint_off UNUSEDSIGNAL
    input sweep_req_t req_i,
    input logic [7:0] stp_group_i[NumPorts],
    output logic done_o,
    output logic enough_o,

    input  logic        walk_valid_i,
    input  walk_level_t walk_i,
    input  logic        walk_inside_i,
    output logic        walk_ready_o,

    input  logic       store_ready_i,
    input  logic       store_got_i,
    input  store_rsp_t store_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       store_push_o,
    output handle_t    store_handle_o
);

  typedef enum logic [2:0] {
    FK_IDLE,
    FK_LEVEL,
    FK_READ,
    FK_ORDER,
    FK_EXT,
    FK_DONE
  } fok_state_e;

  fok_state_e state_q, state_d;
  qty_t need_q, need_d;
  logic enough_q, enough_d;

  // Next level from the walk
  logic nxt_valid_q, nxt_valid_d;
  logic nxt_inside_q;
  qty_t nxt_total_q;
  logic walk_end_q;

  // Group pass, registered only in an STP build
  // verilator lint_off UNUSEDSIGNAL
  logic grouped_q;
  logic stop_q;
  logic [7:0] group_q;

  // Level being read
  handle_t tail_q, tail_d;
  qty_t total_q, total_d;
  qty_t level_need_q, level_need_d;
  logic covers_q;
  qty_t rest_q;
  handle_t nxt_head_q;
  handle_t nxt_tail_q;

  // Read waiting for the store
  handle_t read_q, read_d;
  logic read_ext_q, read_ext_d;
  logic count_hidden_q, count_hidden_d;

  // Link and tail test of an iceberg's main record, while its extension is read
  handle_t behind_q, behind_d;
  logic behind_last_q, behind_last_d;
  // verilator lint_on UNUSEDSIGNAL

  logic issue;
  logic issue_ext;
  handle_t issue_handle;
  logic consume;
  logic level_end;
  logic same;
  logic iceberg;
  logic last;
  logic count_hidden;
  // verilator lint_off UNUSEDSIGNAL
  iceberg_ext_t ext_in;
  // verilator lint_on UNUSEDSIGNAL

  assign ext_in = iceberg_ext_t'(store_rsp_i.body);
  assign same = FeatStp && stp_group_i[store_rsp_i.body.session] == group_q;
  assign iceberg = FeatIceberg && store_rsp_i.body.kind == KIND_ICEBERG_MAIN;
  assign count_hidden = !same && !stop_q;

  // The tail of a level is always an order's main record
  assign last = state_q == FK_EXT ? behind_last_q : store_rsp_i.handle == tail_q;

  // The walk runs one level ahead and stops at the first level outside the limit or band
  assign walk_ready_o = walk_valid_i && !walk_end_q &&
      state_q inside {FK_LEVEL, FK_READ, FK_ORDER, FK_EXT} &&
      (!nxt_valid_q || (state_q == FK_LEVEL && !grouped_q));

  always_comb begin
    state_d        = state_q;
    need_d         = need_q;
    enough_d       = enough_q;
    tail_d         = tail_q;
    total_d        = total_q;
    level_need_d   = level_need_q;
    read_d         = read_q;
    read_ext_d     = read_ext_q;
    count_hidden_d = count_hidden_q;
    behind_d       = behind_q;
    behind_last_d  = behind_last_q;
    issue          = 1'b0;
    issue_ext      = 1'b0;
    issue_handle   = store_rsp_i.next;
    consume        = 1'b0;
    level_end      = 1'b0;
    done_o         = 1'b0;

    unique case (state_q)
      FK_IDLE: begin
        if (start_i) begin
          need_d  = req_i.quantity;
          state_d = FK_LEVEL;
        end
      end

      // Level totals, or the head of the next level once it has come
      FK_LEVEL: begin
        if (need_q == '0) begin
          enough_d = 1'b1;
          state_d  = FK_DONE;
        end else if (nxt_valid_q && !grouped_q) begin
          consume = 1'b1;
          if (!nxt_inside_q) begin
            enough_d = 1'b0;
            state_d  = FK_DONE;
          end else if (nxt_total_q >= need_q) begin
            enough_d = 1'b1;
            state_d  = FK_DONE;
          end else begin
            need_d = need_q - nxt_total_q;
          end
        end else if (nxt_valid_q) begin
          level_end = 1'b1;
        end
      end

      FK_READ: begin
        if (store_ready_i) begin
          state_d = read_ext_q ? FK_EXT : FK_ORDER;
        end
      end

      // Main record. An order of the group ends the pass or is passed over.
      FK_ORDER: begin
        if (store_got_i) begin
          count_hidden_d = count_hidden;
          if (same && stop_q) begin
            enough_d = 1'b0;
            state_d  = FK_DONE;
          end else if (!same && store_rsp_i.body.display_qty >= need_q) begin
            enough_d = 1'b1;
            state_d  = FK_DONE;
          end else begin
            if (!same) begin
              need_d = need_q - store_rsp_i.body.display_qty;
            end
            if (iceberg && !(last && !count_hidden)) begin
              issue         = 1'b1;
              issue_ext     = 1'b1;
              issue_handle  = body_extension(store_rsp_i.body);
              behind_d      = store_rsp_i.next;
              behind_last_d = last;
            end else if (last) begin
              level_end = 1'b1;
            end else begin
              issue = 1'b1;
            end
          end
        end
      end

      // Extension, for its hidden quantity and the link past it
      FK_EXT: begin
        if (store_got_i) begin
          if (count_hidden_q && ext_in.hidden_qty >= need_q) begin
            enough_d = 1'b1;
            state_d  = FK_DONE;
          end else begin
            if (count_hidden_q) begin
              need_d = need_q - ext_in.hidden_qty;
            end
            if (last) begin
              level_end = 1'b1;
            end else begin
              issue        = 1'b1;
              issue_handle = behind_q;
            end
          end
        end
      end

      FK_DONE: begin
        done_o  = 1'b1;
        state_d = FK_IDLE;
      end

      default: state_d = FK_IDLE;
    endcase

    // A level crossed to its tail without an order of the group counts whole when the group
    // stops the aggressor, since every refreshed slice is then met again
    if (level_end && stop_q && state_q != FK_LEVEL && covers_q) begin
      enough_d = 1'b1;
      state_d  = FK_DONE;
    end else if (level_end) begin
      if (stop_q && state_q != FK_LEVEL) begin
        need_d = rest_q;
      end
      if (!nxt_valid_q) begin
        state_d = FK_LEVEL;
      end else if (!nxt_inside_q) begin
        consume  = 1'b1;
        enough_d = 1'b0;
        state_d  = FK_DONE;
      end else begin
        consume      = 1'b1;
        tail_d       = nxt_tail_q;
        total_d      = nxt_total_q;
        level_need_d = need_d;
        issue        = 1'b1;
        issue_handle = nxt_head_q;
      end
    end

    if (issue) begin
      read_d     = issue_handle;
      read_ext_d = issue_ext;
      state_d    = !store_ready_i ? FK_READ : issue_ext ? FK_EXT : FK_ORDER;
    end
  end

  assign store_push_o = (issue || state_q == FK_READ) && store_ready_i;
  assign store_handle_o = issue ? issue_handle : read_q;
  assign enough_o = enough_q;

  always_comb begin
    nxt_valid_d = nxt_valid_q;
    if (consume) begin
      nxt_valid_d = 1'b0;
    end
    if (walk_ready_o) begin
      nxt_valid_d = 1'b1;
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FK_IDLE;
      nxt_valid_q <= 1'b0;
      walk_end_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      nxt_valid_q <= start_i ? 1'b0 : nxt_valid_d;
      if (start_i) begin
        walk_end_q <= 1'b0;
      end else if (walk_ready_o && !walk_inside_i) begin
        walk_end_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    need_q   <= need_d;
    enough_q <= enough_d;
    if (walk_ready_o) begin
      nxt_inside_q <= walk_inside_i;
      nxt_total_q  <= walk_i.rec.total_qty;
    end
  end

  if (FeatStp) begin : g_stp
    always_ff @(posedge clk_i) begin
      tail_q         <= tail_d;
      total_q        <= total_d;
      level_need_q   <= level_need_d;
      read_q         <= read_d;
      read_ext_q     <= read_ext_d;
      count_hidden_q <= count_hidden_d;
      behind_q       <= behind_d;
      behind_last_q  <= behind_last_d;
      // Whole-level count, settled long before the level's tail comes back
      covers_q       <= total_q >= level_need_q;
      rest_q         <= level_need_q - total_q;
      if (start_i) begin
        grouped_q <= req_i.stp_group != '0;
        stop_q    <= req_i.stp_group != '0 && req_i.stp_action != STP_CANCEL_RESTING;
        group_q   <= req_i.stp_group;
      end
      if (walk_ready_o) begin
        nxt_head_q <= walk_i.rec.head;
        nxt_tail_q <= walk_i.rec.tail;
      end
    end
  end else begin : g_no_stp
    assign grouped_q      = 1'b0;
    assign stop_q         = 1'b0;
    assign group_q        = '0;
    assign tail_q         = '0;
    assign total_q        = '0;
    assign level_need_q   = '0;
    assign covers_q       = 1'b0;
    assign rest_q         = '0;
    assign nxt_head_q     = '0;
    assign nxt_tail_q     = '0;
    assign read_q         = '0;
    assign read_ext_q     = 1'b0;
    assign count_hidden_q = 1'b0;
    assign behind_q       = '0;
    assign behind_last_q  = 1'b0;

    `AME_ASSERT(NoGroupPass_A, !(state_q inside {FK_READ, FK_ORDER, FK_EXT}), clk_i, rst_ni)
  end

  `AME_ASSERT(StartWhenIdle_A, start_i |-> state_q == FK_IDLE, clk_i, rst_ni)
  `AME_ASSERT(PushThenWait_A, store_push_o |=> state_q inside {FK_ORDER, FK_EXT}, clk_i, rst_ni)
  `AME_ASSERT(TotalsWithoutReads_A, !grouped_q && state_q != FK_IDLE |-> !store_push_o, clk_i,
              rst_ni)

  `AME_COVER(GroupEndsPass_C, state_q == FK_ORDER && store_got_i && same && stop_q, clk_i, rst_ni)
  `AME_COVER(WholeLevel_C, level_end && stop_q && state_q != FK_LEVEL, clk_i, rst_ni)

endmodule
