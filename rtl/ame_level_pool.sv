// Level pool: 4,096 level records split by field over three RAMs, with a bump-then-FIFO allocator.
//
// Never-used ids come from a bump pointer. Freed ids join a FIFO threaded through the head field
// of the freed records, which is used once the bump pointer has run out. An allocation reads the
// FIFO head's link (link_read_i) two cycles before it commits (alloc_i), because the commit
// overwrites that record.

`include "ame_assert.svh"

module ame_level_pool
  import ame_pkg::*;
#(
    // Formal harnesses shrink the pool
    parameter int unsigned NumIds = NumLevels
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  read_i,
    input  logic                  write_i,
    input  level_id_t             level_i,
    input  level_rec_t            rec_i,
    output level_rec_t            rec_o,
    output logic                  avail_o,
    output level_id_t             alloc_level_o,
    input  logic                  link_read_i,
    input  logic                  alloc_i,
    input  logic                  free_i,
    output logic       [LevelW:0] in_use_o
);

  localparam int unsigned BodyW = $bits(level_key_t) + 2 * $bits(qty_t);
  localparam int unsigned AddrW = (NumIds > 1) ? $clog2(NumIds) : 1;

  typedef logic [LevelW:0] count_t;

  typedef struct packed {
    level_key_t key;
    qty_t       total_qty;
    qty_t       display_qty;
  } body_t;

  count_t    bump_q;
  count_t    fifo_count_q;
  level_id_t fifo_head_q;
  level_id_t fifo_tail_q;
  level_id_t link_q;
  logic      link_pending_q;

  logic      head_req;
  logic      head_we;
  level_id_t head_addr;
  handle_t   head_wdata;
  handle_t   head_rdata;
  logic      rec_req;
  logic      rec_we;
  level_id_t rec_addr;
  handle_t   tail_rdata;
  body_t     body_wdata;
  body_t     body_rdata;
  logic      bump_mode;

  assign bump_mode = bump_q != count_t'(NumIds);
  assign avail_o = bump_mode || fifo_count_q != '0;
  assign alloc_level_o = bump_mode ? level_id_t'(bump_q) : fifo_head_q;
  assign in_use_o = bump_q - fifo_count_q;

  // Port schedule
  // The head RAM also carries the free-list links, so a free writes the old tail's head field.
  always_comb begin
    rec_req = read_i || write_i || alloc_i;
    rec_we = write_i || alloc_i;
    rec_addr = alloc_i ? alloc_level_o : level_i;

    head_req = rec_req || link_read_i || (free_i && fifo_count_q != '0);
    head_we = rec_we || free_i;
    head_addr = rec_addr;
    head_wdata = rec_i.head;
    if (link_read_i) begin
      head_addr = fifo_head_q;
    end else if (free_i) begin
      head_addr  = fifo_tail_q;
      head_wdata = handle_t'(level_i);
    end

    body_wdata.key = rec_i.key;
    body_wdata.total_qty = rec_i.total_qty;
    body_wdata.display_qty = rec_i.display_qty;
  end

  ame_ram_sp #(
      .DEPTH(NumIds),
      .WIDTH($bits(handle_t))
  ) u_head_ram (
      .clk_i  (clk_i),
      .req_i  (head_req),
      .we_i   (head_we),
      .addr_i (head_addr[AddrW-1:0]),
      .wdata_i(head_wdata),
      .rdata_o(head_rdata)
  );

  ame_ram_sp #(
      .DEPTH(NumIds),
      .WIDTH($bits(handle_t))
  ) u_tail_ram (
      .clk_i  (clk_i),
      .req_i  (rec_req),
      .we_i   (rec_we),
      .addr_i (rec_addr[AddrW-1:0]),
      .wdata_i(rec_i.tail),
      .rdata_o(tail_rdata)
  );

  ame_ram_sp #(
      .DEPTH(NumIds),
      .WIDTH(BodyW)
  ) u_body_ram (
      .clk_i  (clk_i),
      .req_i  (rec_req),
      .we_i   (rec_we),
      .addr_i (rec_addr[AddrW-1:0]),
      .wdata_i(body_wdata),
      .rdata_o(body_rdata)
  );

  always_comb begin
    rec_o.key = body_rdata.key;
    rec_o.total_qty = body_rdata.total_qty;
    rec_o.display_qty = body_rdata.display_qty;
    rec_o.tail = tail_rdata;
    rec_o.head = head_rdata;
  end

  // Free list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump_q         <= '0;
      fifo_count_q   <= '0;
      fifo_head_q    <= '0;
      fifo_tail_q    <= '0;
      link_pending_q <= 1'b0;
    end else begin
      link_pending_q <= link_read_i;

      if (alloc_i && bump_mode) begin
        bump_q <= bump_q + count_t'(1);
      end else if (alloc_i) begin
        fifo_head_q <= link_q;
      end

      if (free_i) begin
        fifo_tail_q <= level_i;
        if (fifo_count_q == '0) begin
          fifo_head_q <= level_i;
        end
      end

      unique case ({
        alloc_i && !bump_mode, free_i
      })
        2'b10:   fifo_count_q <= fifo_count_q - count_t'(1);
        2'b01:   fifo_count_q <= fifo_count_q + count_t'(1);
        default: fifo_count_q <= fifo_count_q;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_pending_q) begin
      link_q <= level_id_t'(head_rdata);
    end
  end

  // Checks
  `AME_ASSERT(OnePortUse_A, $onehot0({read_i, write_i, link_read_i, alloc_i, free_i}), clk_i,
              rst_ni)
  `AME_ASSERT(AllocAvail_A, alloc_i |-> avail_o, clk_i, rst_ni)
  `AME_ASSERT(FreeInUse_A, free_i |-> in_use_o != '0, clk_i, rst_ni)
  `AME_ASSERT(BumpBound_A, bump_q <= count_t'(NumIds), clk_i, rst_ni)
  `AME_ASSERT(FifoBound_A, fifo_count_q <= bump_q, clk_i, rst_ni)
  `AME_ASSERT(InUseBound_A, in_use_o <= count_t'(NumIds), clk_i, rst_ni)
  `AME_ASSERT(LinkBeforeFifoAlloc_A, (alloc_i && !bump_mode) |-> $past(link_read_i, 2), clk_i,
              rst_ni)

endmodule
