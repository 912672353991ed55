// Writes of the last few bulk cancels, and the head order's records with them applied.
//
// Each entry holds the level record a cancel wrote, or whether it removed the level, and, when the
// order sat in the middle of its level, the two neighbour links it rewrote. The youngest entry
// that names the head's level or one of its links wins over what the head read, whether the read
// went out before or after that write, because a later write to the same place would be younger
// still. The level writes that the level index has not yet taken are read out of the log too.

`include "ame_assert.svh"

module ame_match_bulk_log
  import ame_pkg::*;
#(
    parameter int unsigned Depth = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       clear_i,
    input logic       push_i,
    input level_id_t  push_level_i,
    input level_rec_t push_rec_i,
    input logic       push_gone_i,
    input logic       push_relink_i,
    input handle_t    push_prev_i,
    input handle_t    push_after_i,

    input  handle_t    handle_i,
    input  level_id_t  level_i,
    input  logic       rec_valid_i,
    input  level_rec_t rec_i,
    input  handle_t    prev_i,
    input  handle_t    after_i,
    output logic       rec_valid_o,
    output level_rec_t rec_o,
    output handle_t    prev_o,
    output handle_t    after_o,

    input  logic [$clog2(Depth)-1:0] pend_index_i,
    output level_id_t                pend_level_o,
    output level_rec_t               pend_rec_o,
    output logic                     pend_gone_o
);

  // A middle order's cancel points prev's next link at after and after's prev link at prev
  typedef struct packed {
    level_id_t  level;
    level_rec_t rec;
    logic       gone;
    logic       relink;
    handle_t    prev;
    handle_t    after;
  } log_entry_t;

  logic       [Depth-1:0] valid_q;
  log_entry_t             log_q   [Depth];

  always_comb begin
    rec_o       = rec_i;
    rec_valid_o = rec_valid_i;
    prev_o      = prev_i;
    after_o     = after_i;
    for (int k = Depth - 1; k >= 0; k--) begin
      if (valid_q[k] && log_q[k].level == level_i) begin
        rec_o       = log_q[k].rec;
        rec_valid_o = 1'b1;
      end
      if (valid_q[k] && log_q[k].relink && log_q[k].after == handle_i) begin
        prev_o = log_q[k].prev;
      end
      if (valid_q[k] && log_q[k].relink && log_q[k].prev == handle_i) begin
        after_o = log_q[k].after;
      end
    end
  end

  assign pend_level_o = log_q[pend_index_i].level;
  assign pend_rec_o   = log_q[pend_index_i].rec;
  assign pend_gone_o  = log_q[pend_index_i].gone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (push_i) begin
      valid_q <= {valid_q[Depth-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      for (int k = Depth - 1; k > 0; k--) begin
        log_q[k] <= log_q[k-1];
      end
      log_q[0] <= '{
          level: push_level_i,
          rec: push_rec_i,
          gone: push_gone_i,
          relink: push_relink_i,
          prev: push_prev_i,
          after: push_after_i
      };
    end
  end

  `AME_ASSERT(NoPushOnClear_A, !(clear_i && push_i), clk_i, rst_ni)

endmodule
