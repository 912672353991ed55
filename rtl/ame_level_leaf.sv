// Leaf bitmap RAM of the level index: one 64-bit word of occupied slots per instrument side and
// 64-tick block of the window, cleared after reset.
//
// The RAM has one port. A create or remove writes its word back in the decide stage, and that
// write waits in a one-word buffer of its side while the RAM is read, so the next request can read
// in the same cycle. A buffer drains in a cycle without a read, and a read of a buffered word takes
// the buffer's copy. The index grants the reads so that at most one of them asks in a cycle.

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

    // Request in the RAM-data stage that will write its word
    input  logic                 next_write_i,
    input  logic [LeafAddrW-1:0] next_addr_i,
    output logic                 drain_due_o,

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
  leaf_word_t ram_rdata;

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
      .rdata_o(ram_rdata)
  );

  // Side buffers
  // The buffer of a side holds the latest write of that side, dirty until the RAM has it. The
  // other side's buffer keeps its word, so removes that alternate between the sides of a pair
  // each find their own word still buffered.
  localparam int unsigned NumSides = 2;

  logic       [NumSides-1:0] buffer_valid_q;
  logic       [NumSides-1:0] buffer_dirty_q;
  leaf_addr_t                buffer_addr_q  [NumSides];
  leaf_word_t                buffer_word_q  [NumSides];
  logic       [NumSides-1:0] buffer_valid_d;
  logic       [NumSides-1:0] buffer_dirty_d;
  leaf_addr_t                buffer_addr_d  [NumSides];
  leaf_word_t                buffer_word_d  [NumSides];

  function automatic logic side_of(leaf_addr_t addr);
    return addr[WordW];
  endfunction

  logic       read;
  leaf_addr_t read_addr;
  logic       write_side;
  logic       next_side;
  logic       same_word;
  logic       drain_side;

  assign write_side = side_of(write_addr_i);
  assign next_side  = side_of(next_addr_i);
  assign same_word  = buffer_addr_q[write_side] == write_addr_i;

  always_comb begin
    read = search_read_i || stream_read_i || issue_read_i;
    read_addr = issue_addr_i;
    if (search_read_i) begin
      read_addr = search_addr_i;
    end else if (stream_read_i) begin
      read_addr = stream_addr_i;
    end
  end

  // A create or remove in the RAM-data stage drains a dirty buffer of another word on its side,
  // and the index keeps the level stream off the RAM for that cycle. Its decide may then meet a
  // read and leave its word in the buffer.
  assign drain_due_o = next_write_i && buffer_dirty_q[next_side] &&
      buffer_addr_q[next_side] != next_addr_i;
  assign drain_side = drain_due_o ? next_side : !buffer_dirty_q[0];

  // Port schedule
  always_comb begin
    ram_req        = 1'b0;
    ram_we         = 1'b0;
    ram_addr       = read_addr;
    ram_wdata      = write_word_i;
    buffer_valid_d = buffer_valid_q;
    buffer_dirty_d = buffer_dirty_q;
    buffer_addr_d  = buffer_addr_q;
    buffer_word_d  = buffer_word_q;

    if (write_i) begin
      buffer_valid_d[write_side] = 1'b1;
      buffer_addr_d[write_side]  = write_addr_i;
      buffer_word_d[write_side]  = write_word_i;
    end

    if (init_busy) begin
      ram_req        = 1'b1;
      ram_we         = 1'b1;
      ram_addr       = init_addr;
      ram_wdata      = '0;
      buffer_valid_d = '0;
      buffer_dirty_d = '0;
    end else if (read) begin
      ram_req = 1'b1;
      if (write_i) begin
        buffer_dirty_d[write_side] = 1'b1;
      end
    end else if (write_i) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = write_addr_i;
      buffer_dirty_d[write_side] = 1'b0;
    end else if (|buffer_dirty_q) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = buffer_addr_q[drain_side];
      ram_wdata = buffer_word_q[drain_side];
      buffer_dirty_d[drain_side] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
      buffer_dirty_q <= '0;
    end else begin
      buffer_valid_q <= buffer_valid_d;
      buffer_dirty_q <= buffer_dirty_d;
    end
  end

  always_ff @(posedge clk_i) begin
    buffer_addr_q <= buffer_addr_d;
    buffer_word_q <= buffer_word_d;
  end

  // Read forwarding, matched against the buffers as they will be in the data cycle
  logic       forward_q;
  logic       forward_side_q;
  logic       written_side_q;
  logic       read_side;

  assign read_side = side_of(read_addr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= read && !init_busy && buffer_valid_d[read_side] &&
          buffer_addr_d[read_side] == read_addr;
    end
  end

  always_ff @(posedge clk_i) begin
    forward_side_q <= read_side;
    if (write_i) begin
      written_side_q <= write_side;
    end
  end

  assign rdata_o = forward_q ? buffer_word_q[forward_side_q] : ram_rdata;
  assign init_busy_o = init_busy;

  `AME_ASSERT(OneReader_A, $onehot0({search_read_i, stream_read_i, issue_read_i}), clk_i, rst_ni)
  `AME_ASSERT(QuietInInit_A,
              init_busy |-> !(write_i || search_read_i || stream_read_i || issue_read_i), clk_i,
              rst_ni)
  `AME_ASSERT(WriteOverClean_A, write_i |-> !buffer_dirty_q[write_side] || same_word, clk_i,
              rst_ni)
  `AME_ASSERT(DrainDueQuiet_A, drain_due_o |-> !read && !write_i, clk_i, rst_ni)

  `AME_COVER(WordBuffered_C, read && write_i, clk_i, rst_ni)
  `AME_COVER(WordForwarded_C, forward_q, clk_i, rst_ni)
  `AME_COVER(OtherSideKept_C, forward_q && forward_side_q != written_side_q, clk_i, rst_ni)
  `AME_COVER(DrainDue_C, drain_due_o, clk_i, rst_ni)

endmodule
