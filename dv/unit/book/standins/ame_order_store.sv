// Behavioural order store for book tests, with a settable number of handles
`ifndef BOOK_STORE_CAP
`define BOOK_STORE_CAP NumOrders
`endif
`ifndef BOOK_STALL_MASK
`define BOOK_STALL_MASK 0
`endif

module ame_order_store
  import ame_pkg::*;
#(
  parameter int unsigned Capacity = `BOOK_STORE_CAP,
  parameter int unsigned Latency = 2,
  parameter int unsigned StallMask = `BOOK_STALL_MASK,
  // The stand-in behaves alike with and without the option
  /* verilator lint_off UNUSEDPARAM */
  parameter bit FeatIceberg = DefFeatIceberg
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  output logic       init_done_o,
  input  logic       req_valid_i,
  output logic       req_ready_o,
  input  store_req_t req_i,
  output logic       rsp_valid_o,
  output store_rsp_t rsp_o,
  output logic       free_avail_o,
  output logic       free_two_o,
  output handle_t    free_head_o
);

  handle_t     next_mem[NumOrders];
  handle_t     prev_mem[NumOrders];
  order_body_t body_mem[NumOrders];
  logic        owned[NumOrders];
  logic        ext[NumOrders];
  session_t    owner[NumOrders];
  handle_t     free_fifo[$];
  int unsigned bump;
  logic        pipe_valid[Latency];
  store_rsp_t  pipe_rsp[Latency];
  logic [7:0]  init_count;
  logic [15:0] lfsr;

  assign init_done_o  = init_count == 8'hff;
  assign req_ready_o  = init_done_o && (lfsr[7:0] & StallMask[7:0]) != 8'hff;
  assign rsp_valid_o  = pipe_valid[Latency-1];
  assign rsp_o        = pipe_rsp[Latency-1];
  always @* begin
    free_avail_o = bump < Capacity || free_fifo.size() != 0;
    free_two_o   = Capacity - bump + free_fifo.size() >= 2;
    free_head_o  = '0;
    if (bump < Capacity) free_head_o = handle_t'(bump);
    else if (free_fifo.size() != 0) free_head_o = free_fifo[0];
  end

  function automatic store_rsp_t apply(store_req_t req);
    store_rsp_t rsp;
    rsp = '0;
    case (req.op)
      STORE_READ: begin
        if (!owned[req.handle]) $error("store stand-in: read of free handle %0d", req.handle);
        rsp.found = 1'b1;
        rsp.handle = req.handle;
        rsp.next = next_mem[req.handle];
        rsp.prev = prev_mem[req.handle];
        rsp.body = body_mem[req.handle];
      end
      STORE_WRITE: begin
        if (!owned[req.handle]) $error("store stand-in: write of free handle %0d", req.handle);
        if (req.we_next) next_mem[req.handle] = req.next;
        if (req.we_prev) prev_mem[req.handle] = req.prev;
        if (req.we_body) body_mem[req.handle] = req.body;
        rsp.found = 1'b1;
      end
      STORE_WRITE_PAIR: begin
        if (!owned[req.handle] || !owned[req.prev] || req.prev == req.handle)
          $error("store stand-in: pair write of free handle %0d or %0d", req.handle, req.prev);
        next_mem[req.prev] = req.next;
        if (req.we_body) body_mem[req.handle] = req.body;
        rsp.found = 1'b1;
      end
      STORE_ALLOC, STORE_ALLOC_EXT: begin
        if (free_avail_o) begin
          rsp.found = 1'b1;
          rsp.handle = free_head_o;
          if (bump < Capacity) bump++;
          else void'(free_fifo.pop_front());
          owned[rsp.handle] = 1'b1;
          ext[rsp.handle] = req.op == STORE_ALLOC_EXT;
          owner[rsp.handle] = req.session;
          // poison the links so a stale read shows up
          next_mem[rsp.handle] = handle_t'($urandom);
          prev_mem[rsp.handle] = handle_t'($urandom);
        end
      end
      STORE_FREE, STORE_FREE_EXT: begin
        if (!owned[req.handle] || ext[req.handle] != (req.op == STORE_FREE_EXT) ||
            (req.op == STORE_FREE && owner[req.handle] != req.session))
          $error("store stand-in: bad free of handle %0d", req.handle);
        owned[req.handle] = 1'b0;
        free_fifo.push_back(req.handle);
        // A free may also write the prev link of another live order
        if (req.we_prev) begin
          if (!owned[req.next] || req.next == req.handle)
            $error("store stand-in: relink of free handle %0d", req.next);
          prev_mem[req.next] = req.prev;
        end
        rsp.found = 1'b1;
      end
      STORE_OWN_FIND: begin
        for (int h = int'(req.handle); h < NumOrders; h++) begin
          if (owned[h] && !ext[h] && owner[h] == req.session && !rsp.found) begin
            rsp.found = 1'b1;
            rsp.handle = handle_t'(h);
          end
        end
        // The found word's bits from the bound up, in the next link and body
        if (rsp.found) begin
          logic [63:0] bits;
          bits = '0;
          for (int b = 0; b < 64; b++) begin
            int h;
            h = int'(rsp.handle) / 64 * 64 + b;
            if (h >= int'(req.handle) && owned[h] && !ext[h] && owner[h] == req.session)
              bits[b] = 1'b1;
          end
          {rsp.next, rsp.body} = 65'(bits);
        end
      end
      default: $error("store stand-in: bad op");
    endcase
    return rsp;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count <= '0;
      lfsr <= 16'hb00c;
      bump = 0;
      free_fifo.delete();
      for (int h = 0; h < NumOrders; h++) owned[h] <= 1'b0;
      for (int i = 0; i < Latency; i++) pipe_valid[i] <= 1'b0;
    end else begin
      if (!init_done_o) init_count <= init_count + 1'b1;
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      for (int i = Latency - 1; i > 0; i--) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_rsp[i] <= pipe_rsp[i-1];
      end
      pipe_valid[0] <= req_valid_i && req_ready_o;
      if (req_valid_i && req_ready_o) pipe_rsp[0] <= apply(req_i);
    end
  end

endmodule
