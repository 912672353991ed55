// Marks for the responses of one book structure channel, one per request pushed, so that an
// engine can take its own responses straight off the unit's response port.
//
// Every push on the channel, ours or another engine's, leaves a mark here, and the unit answers in
// push order, so the oldest mark belongs to the response on the port. Ours carry a tag that says
// where the response goes.

`include "ame_assert.svh"

module ame_match_track #(
    parameter int unsigned Depth = 8,
    parameter int unsigned TagW  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            push_i,
    input logic            push_mine_i,
    input logic [TagW-1:0] push_tag_i,

    input  logic            rsp_valid_i,
    output logic            rsp_mine_o,
    output logic [TagW-1:0] rsp_tag_o
);

  localparam int unsigned PtrW = $clog2(Depth);

  logic [Depth-1:0] mine_q;
  logic [ TagW-1:0] tag_q       [Depth];
  logic [ PtrW-1:0] write_ptr_q;
  logic [ PtrW-1:0] read_ptr_q;
  logic [   PtrW:0] count_q;

  assign rsp_mine_o = rsp_valid_i && mine_q[read_ptr_q];
  assign rsp_tag_o  = tag_q[read_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mine_q      <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        mine_q[write_ptr_q] <= push_mine_i;
        write_ptr_q         <= write_ptr_q + 1'b1;
      end
      if (rsp_valid_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(push_i) - (PtrW + 1)'(rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      tag_q[write_ptr_q] <= push_tag_i;
    end
  end

  `AME_ASSERT(NoStrayResponse_A, rsp_valid_i |-> count_q != '0, clk_i, rst_ni)
  `AME_ASSERT(NoOverflow_A, push_i |-> (count_q < (PtrW + 1)'(Depth) || rsp_valid_i), clk_i, rst_ni)
  `AME_ASSERT(MineIsPushed_A, push_mine_i |-> push_i, clk_i, rst_ni)

endmodule
