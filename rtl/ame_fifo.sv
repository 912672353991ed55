// Synchronous first-word-fall-through FIFO with a flop array or a RAM body.
// The RAM body stores two entries per word, so one write and one read of
// ame_ram_sp every two cycles carry a push and a pop every cycle. Pushes
// collect in a two-entry input stage and pops come from a four-entry output
// stage, and entries skip the RAM while it is empty and the output has room.
// No transfer happens in a cycle with flush_i, which empties the FIFO.

`include "ame_assert.svh"

module ame_fifo #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 32,
    parameter bit RAM_BACKED = 1'b0,
    localparam int unsigned LevelWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     WIDTH-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     WIDTH-1:0] pop_data_o,
    output logic [LevelWidth-1:0] level_o
);

  logic                  push;
  logic                  pop;
  logic [LevelWidth-1:0] level_q;
  logic                  head_valid;

  assign push_ready_o = !flush_i && (level_q < LevelWidth'(DEPTH));
  assign pop_valid_o = !flush_i && head_valid;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign level_o = level_q;

  // Level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (flush_i) begin
      level_q <= '0;
    end else if (push && !pop) begin
      level_q <= level_q + LevelWidth'(1);
    end else if (pop && !push) begin
      level_q <= level_q - LevelWidth'(1);
    end
  end

  if (!RAM_BACKED) begin : g_flops

    localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic [   WIDTH-1:0] mem_q    [DEPTH];
    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_q;

    function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
      return (ptr == PtrWidth'(DEPTH - 1)) ? '0 : ptr + PtrWidth'(1);
    endfunction

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= push_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else if (flush_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (pop) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    assign head_valid = (level_q != '0);
    assign pop_data_o = mem_q[rd_ptr_q];

  end else begin : g_ram

    localparam int unsigned RamDepth = DEPTH / 2;
    localparam int unsigned RamAddrWidth = (RamDepth > 1) ? $clog2(RamDepth) : 1;
    localparam int unsigned RamCountWidth = $clog2(RamDepth + 1);
    localparam int unsigned OutDepth = 4;

    // Input stage
    logic [        WIDTH-1:0] in_data_q      [       2];
    logic                     in_rd_q;
    logic [              1:0] in_count_q;
    logic                     in_push;
    logic                     in_wr;

    // RAM body
    logic [ RamAddrWidth-1:0] ram_wr_q;
    logic [ RamAddrWidth-1:0] ram_rd_q;
    logic [RamCountWidth-1:0] ram_count_q;
    logic                     ram_empty;
    logic                     ram_write;
    logic                     ram_read;
    logic                     read_pending_q;
    logic [      2*WIDTH-1:0] ram_wdata;
    logic [      2*WIDTH-1:0] ram_rdata;

    // Output stage
    logic [        WIDTH-1:0] out_data_q     [OutDepth];
    logic [              1:0] out_rd_q;
    logic [              1:0] out_wr_q;
    logic [              2:0] out_count_q;
    logic                     out_has_room;
    logic                     direct;
    logic                     move;

    function automatic logic [RamAddrWidth-1:0] next_addr(logic [RamAddrWidth-1:0] addr);
      return (addr == RamAddrWidth'(RamDepth - 1)) ? '0 : addr + RamAddrWidth'(1);
    endfunction

    // Routing
    // A push goes straight to the output stage only when nothing older is
    // waiting in the input stage, the RAM or a read in flight.
    assign ram_empty = (ram_count_q == '0);
    assign out_has_room = (out_count_q < 3'(OutDepth));
    assign direct = push && (in_count_q == '0) && ram_empty && !read_pending_q && out_has_room;
    assign move = (in_count_q != '0) && ram_empty && !read_pending_q && out_has_room;
    assign in_push = push && !direct;
    assign ram_write = !move && (in_count_q == 2'd2);
    assign ram_read = !ram_write && !ram_empty &&
        ((out_count_q + (read_pending_q ? 3'd2 : 3'd0)) <= 3'd2);
    assign in_wr = in_rd_q ^ in_count_q[0];
    assign ram_wdata = {in_data_q[!in_rd_q], in_data_q[in_rd_q]};

    // Input stage
    always_ff @(posedge clk_i) begin
      if (in_push) begin
        in_data_q[in_wr] <= push_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_rd_q <= 1'b0;
        in_count_q <= '0;
      end else if (flush_i) begin
        in_rd_q <= 1'b0;
        in_count_q <= '0;
      end else begin
        if (move) begin
          in_rd_q <= !in_rd_q;
        end
        in_count_q <= in_count_q + 2'(in_push) - {ram_write, move};
      end
    end

    // RAM body
    ame_ram_sp #(
        .DEPTH(RamDepth),
        .WIDTH(2 * WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_write || ram_read),
        .we_i   (ram_write),
        .addr_i (ram_write ? ram_wr_q : ram_rd_q),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_wr_q <= '0;
        ram_rd_q <= '0;
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
      end else if (flush_i) begin
        ram_wr_q <= '0;
        ram_rd_q <= '0;
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (ram_write) begin
          ram_wr_q <= next_addr(ram_wr_q);
          ram_count_q <= ram_count_q + RamCountWidth'(1);
        end
        if (ram_read) begin
          ram_rd_q <= next_addr(ram_rd_q);
          ram_count_q <= ram_count_q - RamCountWidth'(1);
        end
        read_pending_q <= ram_read;
      end
    end

    // Output stage
    always_ff @(posedge clk_i) begin
      if (read_pending_q) begin
        out_data_q[out_wr_q] <= ram_rdata[WIDTH-1:0];
        out_data_q[out_wr_q+2'd1] <= ram_rdata[2*WIDTH-1:WIDTH];
      end else if (move) begin
        out_data_q[out_wr_q] <= in_data_q[in_rd_q];
      end else if (direct) begin
        out_data_q[out_wr_q] <= push_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_rd_q <= '0;
        out_wr_q <= '0;
        out_count_q <= '0;
      end else if (flush_i) begin
        out_rd_q <= '0;
        out_wr_q <= '0;
        out_count_q <= '0;
      end else begin
        if (read_pending_q) begin
          out_wr_q <= out_wr_q + 2'd2;
        end else if (move || direct) begin
          out_wr_q <= out_wr_q + 2'd1;
        end
        if (pop) begin
          out_rd_q <= out_rd_q + 2'd1;
        end
        out_count_q <= out_count_q + 3'({read_pending_q, move || direct}) - 3'(pop);
      end
    end

    assign head_valid = (out_count_q != '0);
    assign pop_data_o = out_data_q[out_rd_q];

    // Stage checks
    `AME_ASSERT(InCountBound_A, in_count_q <= 2'd2, clk_i, rst_ni)
    `AME_ASSERT(OutCountBound_A, out_count_q <= 3'(OutDepth), clk_i, rst_ni)
    `AME_ASSERT(RamCountBound_A, ram_count_q <= RamCountWidth'(RamDepth), clk_i, rst_ni)
    `AME_ASSERT(LevelSum_A,
                32'(level_q) == 32'(in_count_q) + 32'(out_count_q) +
                    2 * (32'(ram_count_q) + 32'(read_pending_q)),
                clk_i, rst_ni)
    `AME_ASSERT(NoRamWriteWhenFull_A, ram_write |-> (ram_count_q < RamCountWidth'(RamDepth)), clk_i,
                rst_ni)
    `AME_ASSERT(NoOutOverflow_A, read_pending_q |-> (out_count_q <= 3'(OutDepth - 2)), clk_i,
                rst_ni)

  end

  // Checks
  `AME_ASSERT(LevelBound_A, 32'(level_q) <= DEPTH, clk_i, rst_ni)
  `AME_ASSERT(NoPushWhenFull_A, push |-> (level_q < LevelWidth'(DEPTH)), clk_i, rst_ni)
  `AME_ASSERT(NoPopWhenEmpty_A, pop |-> (level_q != '0), clk_i, rst_ni)
  `AME_ASSERT(EmptyNotValid_A, (level_q == '0) |-> !pop_valid_o, clk_i, rst_ni)
  `AME_ASSERT(PopHold_A,
              (pop_valid_o && !pop_ready_i && !flush_i) |=> (flush_i || (pop_valid_o && $stable
              (pop_data_o))), clk_i, rst_ni)
  `AME_ASSERT_KNOWN(PushValidKnown_A, push_valid_i, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(PopReadyKnown_A, pop_ready_i, clk_i, rst_ni)

endmodule
