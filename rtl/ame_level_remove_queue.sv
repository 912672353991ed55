// Remove queue of the level index: removes taken back to back wait here for the request pipeline.
//
// A remove that finds the queue empty and the pipeline free skips the queue. Every entry is shown
// to the level stream, because a queued remove ahead of a walk's consumer holds that walk just
// like a remove in the pipeline does. The stream gives the directory place of a pushed remove in
// the cycle after the push, and until then the entry leaves without one.

`include "ame_assert.svh"

module ame_level_remove_queue
  import ame_pkg::*;
#(
    parameter  int unsigned Depth  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       push_i,
    input level_key_t push_key_i,
    input level_id_t  push_level_i,

    input lx_loc_t locate_i,
    input logic    moved_i,

    output logic       head_valid_o,
    output level_key_t head_key_o,
    output level_id_t  head_level_o,
    output lx_loc_t    head_loc_o,
    input  logic       pop_i,

    output logic                   full_o,
    output logic       [Depth-1:0] entry_valid_o,
    output level_key_t             entry_key_o  [Depth]
);

  localparam int unsigned PtrW = $clog2(Depth);

  level_key_t              key_q       [Depth];
  level_id_t               level_q     [Depth];
  lx_loc_t                 loc_q       [Depth];
  logic                    locating_q;
  logic       [  PtrW-1:0] locate_ptr_q;
  logic       [ Depth-1:0] valid_q;
  logic       [  PtrW-1:0] read_ptr_q;
  logic       [  PtrW-1:0] write_ptr_q;
  logic       [CountW-1:0] count_q;

  assign head_valid_o  = count_q != '0;
  assign head_key_o    = key_q[read_ptr_q];
  assign head_level_o  = level_q[read_ptr_q];
  assign head_loc_o    = loc_q[read_ptr_q];
  assign full_o        = count_q == CountW'(Depth);
  assign entry_valid_o = valid_q;
  assign entry_key_o   = key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        valid_q[write_ptr_q] <= 1'b1;
        write_ptr_q          <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        valid_q[read_ptr_q] <= 1'b0;
        read_ptr_q          <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locating_q <= 1'b0;
    end else begin
      locating_q <= push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      key_q[write_ptr_q]   <= push_key_i;
      level_q[write_ptr_q] <= push_level_i;
      locate_ptr_q         <= write_ptr_q;
    end
    for (int i = 0; i < Depth; i++) begin
      if (push_i && write_ptr_q == PtrW'(i)) begin
        loc_q[i] <= '0;
      end else if (locating_q && locate_ptr_q == PtrW'(i)) begin
        loc_q[i] <= locate_i;
      end
      if (moved_i) begin
        loc_q[i].valid <= 1'b0;
      end
    end
  end

  `AME_ASSERT(NoPushWhenFull_A, push_i |-> !full_o, clk_i, rst_ni)
  `AME_ASSERT(NoPopWhenEmpty_A, pop_i |-> head_valid_o, clk_i, rst_ni)
  `AME_ASSERT(CountMatchesValid_A, $countones(valid_q) == 32'(count_q), clk_i, rst_ni)
  `AME_COVER(QueueFull_C, full_o, clk_i, rst_ni)

endmodule
