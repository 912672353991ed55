// Leaf bitmap RAM of the level index: one 64-bit word of occupied slots per instrument side and
// 64-tick block of the window, cleared after reset.
//
// The RAM has one port. A create or remove writes its word back in the decide stage, and that
// write goes first, then the best-level search, the level stream and the read of a request that
// enters the pipeline. The index grants those reads so that at most one of them asks in a cycle.

`include "ame_assert.svh"

module ame_level_leaf
  import ame_pkg::*;
#(
    localparam int unsigned WordW     = $clog2(WindowWords),
    localparam int unsigned BitW      = SlotW - WordW,
    localparam int unsigned LeafDepth = 2 * NumInstr * WindowWords,
    localparam int unsigned LeafAddrW = $clog2(LeafDepth)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    input logic                 write_i,
    input logic [LeafAddrW-1:0] write_addr_i,
    input logic [  2**BitW-1:0] write_word_i,
    input logic                 search_read_i,
    input logic [LeafAddrW-1:0] search_addr_i,
    input logic                 stream_read_i,
    input logic [LeafAddrW-1:0] stream_addr_i,
    input logic                 issue_read_i,
    input logic [LeafAddrW-1:0] issue_addr_i,

    output logic [2**BitW-1:0] rdata_o
);

  typedef logic [LeafAddrW-1:0] leaf_addr_t;
  typedef logic [2**BitW-1:0] leaf_word_t;

  logic       init_busy;
  leaf_addr_t init_addr;
  logic       ram_req;
  logic       ram_we;
  leaf_addr_t ram_addr;
  leaf_word_t ram_wdata;

  ame_init_counter #(
      .Depth(LeafDepth)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .busy_o(init_busy),
      .addr_o(init_addr)
  );

  ame_ram_sp #(
      .DEPTH(LeafDepth),
      .WIDTH($bits(leaf_word_t))
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rdata_o)
  );

  // Port schedule
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = issue_addr_i;
    ram_wdata = write_word_i;
    if (init_busy) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_addr;
      ram_wdata = '0;
    end else if (write_i) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = write_addr_i;
    end else if (search_read_i) begin
      ram_req  = 1'b1;
      ram_addr = search_addr_i;
    end else if (stream_read_i) begin
      ram_req  = 1'b1;
      ram_addr = stream_addr_i;
    end else if (issue_read_i) begin
      ram_req = 1'b1;
    end
  end

  assign init_busy_o = init_busy;

  `AME_ASSERT(OneUser_A, $onehot0({write_i, search_read_i, stream_read_i, issue_read_i}), clk_i,
              rst_ni)
  `AME_ASSERT(QuietInInit_A,
              init_busy |-> !(write_i || search_read_i || stream_read_i || issue_read_i), clk_i,
              rst_ni)

endmodule
