// One table of the level directory: a RAM per way and a one-entry write buffer in front of them.
//
// A bucket read fetches every way of the bucket and gives it in the next cycle. A write changes
// one way. In a cycle without a read it goes straight to its way's RAM, and in a cycle with a read
// it waits in the buffer, which drains in the next cycle without a read or write. Read data takes
// the buffered entry in place of its way's RAM word, so every read sees the latest write.

`include "ame_assert.svh"

module ame_level_dir_table #(
    parameter  int unsigned NumBuckets = 1024,
    parameter  int unsigned NumWays    = 4,
    parameter  int unsigned EntryW     = 19,
    localparam int unsigned BucketW    = $clog2(NumBuckets),
    localparam int unsigned WayW       = $clog2(NumWays)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               init_i,
    input logic [BucketW-1:0] init_addr_i,

    input logic               read_i,
    input logic [BucketW-1:0] read_addr_i,

    input logic               write_i,
    input logic [BucketW-1:0] write_addr_i,
    input logic [   WayW-1:0] write_way_i,
    input logic [ EntryW-1:0] write_entry_i,

    output logic [NumWays-1:0][EntryW-1:0] rdata_o,
    output logic                           dirty_o
);

  typedef logic [BucketW-1:0] bucket_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [EntryW-1:0] entry_t;

  // Way RAMs
  logic    [NumWays-1:0] ram_req;
  logic    [NumWays-1:0] ram_we;
  bucket_t               ram_addr [NumWays];
  entry_t                ram_wdata[NumWays];
  entry_t                ram_rdata[NumWays];

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    ame_ram_sp #(
        .DEPTH(NumBuckets),
        .WIDTH(EntryW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[w]),
        .we_i   (ram_we[w]),
        .addr_i (ram_addr[w]),
        .wdata_i(ram_wdata[w]),
        .rdata_o(ram_rdata[w])
    );
  end

  // Write buffer
  // The buffer always holds the latest write, dirty until its RAM has it, and every older write
  // is already in the RAMs. The directory drains a dirty buffer before the next write to its
  // table, so a write never meets a dirty buffer of another entry.
  logic    buffer_valid_q;
  logic    buffer_dirty_q;
  bucket_t buffer_addr_q;
  way_t    buffer_way_q;
  entry_t  buffer_entry_q;
  logic    buffer_valid_d;
  logic    buffer_dirty_d;
  bucket_t buffer_addr_d;
  way_t    buffer_way_d;
  entry_t  buffer_entry_d;
  logic    same_slot;

  assign same_slot = buffer_addr_q == write_addr_i && buffer_way_q == write_way_i;

  always_comb begin
    ram_req        = '0;
    ram_we         = '0;
    buffer_valid_d = buffer_valid_q;
    buffer_dirty_d = buffer_dirty_q;
    buffer_addr_d  = buffer_addr_q;
    buffer_way_d   = buffer_way_q;
    buffer_entry_d = buffer_entry_q;
    for (int w = 0; w < NumWays; w++) begin
      ram_addr[w]  = read_addr_i;
      ram_wdata[w] = buffer_entry_q;
    end

    if (write_i) begin
      buffer_valid_d = 1'b1;
      buffer_addr_d  = write_addr_i;
      buffer_way_d   = write_way_i;
      buffer_entry_d = write_entry_i;
    end

    if (init_i) begin
      ram_req = '1;
      ram_we = '1;
      for (int w = 0; w < NumWays; w++) begin
        ram_addr[w]  = init_addr_i;
        ram_wdata[w] = '0;
      end
      buffer_valid_d = 1'b0;
      buffer_dirty_d = 1'b0;
    end else if (read_i) begin
      ram_req = '1;
      buffer_dirty_d = buffer_dirty_q || write_i;
    end else if (write_i) begin
      ram_req[write_way_i]   = 1'b1;
      ram_we[write_way_i]    = 1'b1;
      ram_addr[write_way_i]  = write_addr_i;
      ram_wdata[write_way_i] = write_entry_i;
      buffer_dirty_d         = 1'b0;
    end else if (buffer_dirty_q) begin
      ram_req[buffer_way_q]  = 1'b1;
      ram_we[buffer_way_q]   = 1'b1;
      ram_addr[buffer_way_q] = buffer_addr_q;
      buffer_dirty_d         = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= 1'b0;
      buffer_dirty_q <= 1'b0;
    end else begin
      buffer_valid_q <= buffer_valid_d;
      buffer_dirty_q <= buffer_dirty_d;
    end
  end

  always_ff @(posedge clk_i) begin
    buffer_addr_q  <= buffer_addr_d;
    buffer_way_q   <= buffer_way_d;
    buffer_entry_q <= buffer_entry_d;
  end

  // Read forwarding
  // The match is taken against the buffer as it will be in the data cycle, so the data path
  // only has the way select behind the RAMs.
  logic forward_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= read_i && !init_i && buffer_valid_d && buffer_addr_d == read_addr_i;
    end
  end

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      rdata_o[w] = forward_q && buffer_way_q == way_t'(w) ? buffer_entry_q : ram_rdata[w];
    end
  end

  assign dirty_o = buffer_dirty_q;

  `AME_ASSERT(WriteOverClean_A, write_i |-> !buffer_dirty_q || same_slot, clk_i, rst_ni)
  `AME_ASSERT(QuietInInit_A, init_i |-> !read_i && !write_i, clk_i, rst_ni)

  `AME_COVER(WriteBuffered_C, read_i && write_i, clk_i, rst_ni)
  `AME_COVER(ReadForwarded_C, forward_q, clk_i, rst_ni)

endmodule
