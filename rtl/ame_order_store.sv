`include "ame_assert.svh"

// The order store keeps the links, bodies and per-session ownership bitmaps of every order handle
// and allocates the handles. Handles come from a bump pointer until each has been used once, then
// from a free FIFO threaded through the next links, with a short prefetch FIFO in front so that an
// allocation never waits for a link read. Every request is answered two cycles after it is taken,
// and a request for the ownership RAM waits a cycle behind an ownership update, which writes the
// word back in the cycle after reading it.
module ame_order_store
  import ame_pkg::*;
#(
    parameter int unsigned NumHandles    = NumOrders,
    parameter int unsigned PrefetchDepth = 4,
    parameter bit          FeatIceberg   = DefFeatIceberg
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

  localparam int unsigned WordW = 64;
  localparam int unsigned BitW = $clog2(WordW);
  localparam int unsigned WordsPerSession = (NumHandles + WordW - 1) / WordW;
  localparam int unsigned WordIndexW = (WordsPerSession > 1) ? $clog2(WordsPerSession) : 1;
  localparam int unsigned OwnDepth = NumPorts * WordsPerSession;
  localparam int unsigned OwnAddrW = (OwnDepth > 1) ? $clog2(OwnDepth) : 1;
  localparam int unsigned CountW = $clog2(NumHandles + 1);
  localparam int unsigned BodyW = $bits(order_body_t);
  localparam int unsigned PrefetchLevelW = $clog2(PrefetchDepth + 1);

  typedef logic [CountW-1:0] count_t;
  typedef logic [WordIndexW-1:0] word_index_t;
  typedef logic [OwnAddrW-1:0] own_addr_t;
  typedef logic [WordW-1:0] own_word_t;

  localparam count_t HandleCount = count_t'(NumHandles);

  // Ownership word of a handle
  function automatic word_index_t word_of(handle_t handle);
    return word_index_t'(handle >> BitW);
  endfunction

  function automatic own_addr_t own_addr(session_t session, word_index_t word);
    return own_addr_t'(session) * own_addr_t'(WordsPerSession) + own_addr_t'(word);
  endfunction

  function automatic own_word_t own_bit(logic [BitW-1:0] position);
    return own_word_t'(1) << position;
  endfunction

  // Initialisation
  logic                              init_busy_q;
  own_addr_t                         init_addr_q;

  // Allocator state
  count_t                            bump_q;
  count_t                            list_count_q;
  handle_t                           list_head_q;
  handle_t                           list_tail_q;
  logic                              head_pending_q;
  count_t                            live_count_q;

  // Prefetch FIFO
  logic                              prefetch_push;
  logic                              prefetch_push_ready;
  handle_t                           prefetch_push_data;
  logic                              prefetch_valid;
  logic                              prefetch_pop;
  handle_t                           prefetch_head;
  logic        [ PrefetchLevelW-1:0] prefetch_level;

  // Ownership summary
  logic        [WordsPerSession-1:0] summary_q           [NumPorts];

  // Pipeline registers
  logic                              s1_valid_q;
  store_op_e                         s1_op_q;
  handle_t                           s1_handle_q;
  session_t                          s1_session_q;
  logic                              s1_found_q;
  word_index_t                       s1_word_q;
  logic                              s1_bound_q;
  logic        [         BitW-1:0]   s1_bound_bit_q;
  logic                              s1_later_found_q;
  word_index_t                       s1_later_word_q;
  own_addr_t                         s1_own_addr_q;
  logic                              s2_valid_q;
  store_rsp_t                        s2_rsp_q;

  // RAM ports
  logic                              next_req;
  logic                              next_we;
  handle_t                           next_addr;
  handle_t                           next_wdata;
  handle_t                           next_rdata;
  logic                              prev_req;
  handle_t                           prev_addr;
  handle_t                           prev_rdata;
  order_body_t                       body_rdata;
  logic                              own_req;
  logic                              own_we;
  own_addr_t                         own_addr_sel;
  own_word_t                         own_wdata;
  own_word_t                         own_rdata;

  // Request decode
  logic                              accept;
  logic                              is_read;
  logic                              is_write;
  logic                              is_pair;
  logic                              is_alloc;
  logic                              is_free;
  logic                              own_skip;
  logic                              is_find;
  logic                              bump_mode;
  logic                              own_write_busy;
  logic                              alloc_wait;
  logic                              alloc_found;
  handle_t                           alloc_handle;
  logic                              free_direct;
  logic                              free_to_list;
  logic                              free_link_write;
  logic                              find_found;
  word_index_t                       find_word;
  logic                              find_later_found;
  word_index_t                       find_later_word;
  logic                              find_busy;
  logic                              find_retry;
  own_word_t                         find_masked;
  logic                              refill_pop;
  logic                              refill_read;
  logic                              next_busy;

  assign init_done_o = !init_busy_q;
  assign bump_mode = bump_q != HandleCount;

  assign is_read = req_i.op == STORE_READ;
  assign is_write = req_i.op == STORE_WRITE;
  assign is_pair = req_i.op == STORE_WRITE_PAIR;
  assign is_alloc = req_i.op == STORE_ALLOC || req_i.op == STORE_ALLOC_EXT;
  assign is_free = req_i.op == STORE_FREE || req_i.op == STORE_FREE_EXT;
  // Iceberg extensions take a handle without an ownership bit
  assign own_skip = FeatIceberg && (req_i.op == STORE_ALLOC_EXT || req_i.op == STORE_FREE_EXT);
  assign is_find = req_i.op == STORE_OWN_FIND;

  // Request gating
  // The ownership write of the request ahead takes the ownership RAM port, and an allocation
  // that finds the prefetch FIFO empty waits for the refill rather than read a link itself. An
  // extension's allocation or free leaves the ownership RAM alone, so it need not wait.
  assign own_write_busy = s1_valid_q && s1_found_q &&
      (s1_op_q == STORE_ALLOC || s1_op_q == STORE_FREE);
  assign alloc_wait = !bump_mode && !prefetch_valid && list_count_q != '0;

  // An ownership find holds the port for its word read and its possible
  // second read, so no request follows it through the pipe. A bound at the
  // start of a word masks nothing and never needs the second read.
  assign find_busy = s1_valid_q && s1_op_q == STORE_OWN_FIND && s1_bound_q &&
      s1_bound_bit_q != '0;

  always_comb begin
    req_ready_o = !init_busy_q && !find_busy;
    if ((is_alloc || is_free || is_find) && !own_skip && own_write_busy) begin
      req_ready_o = 1'b0;
    end
    if (is_alloc && alloc_wait) begin
      req_ready_o = 1'b0;
    end
  end

  assign accept = req_valid_i && req_ready_o;

  // Allocation choice
  assign alloc_found = bump_mode || prefetch_valid;
  assign alloc_handle = bump_mode ? handle_t'(bump_q) : prefetch_head;
  assign prefetch_pop = accept && is_alloc && !bump_mode && prefetch_valid;

  assign free_avail_o = bump_mode || prefetch_valid || list_count_q != '0;
  assign free_two_o = live_count_q < HandleCount - count_t'(1);
  assign free_head_o = bump_mode ? handle_t'(bump_q) : (prefetch_valid ? prefetch_head :
      list_head_q);

  // Free placement
  // A freed handle goes straight into the prefetch FIFO while the threaded list is empty, so
  // the list only holds handles that are behind every prefetched one.
  assign free_direct = accept && is_free && list_count_q == '0 && prefetch_push_ready;
  assign free_to_list = accept && is_free && !free_direct;
  assign free_link_write = free_to_list && (list_count_q - count_t'(refill_pop)) != '0;

  // Refill
  // The refill only takes the next RAM port when the request of this cycle leaves it free.
  assign next_busy = accept && (is_read || (is_write && req_i.we_next) || is_pair || is_free);
  assign refill_pop = list_count_q != '0 && !head_pending_q && prefetch_push_ready &&
      !free_direct && !(next_busy && list_count_q > count_t'(1));
  assign refill_read = refill_pop && list_count_q > count_t'(1);

  assign prefetch_push = free_direct || refill_pop;
  assign prefetch_push_data = free_direct ? req_i.handle : list_head_q;

  ame_fifo #(
      .DEPTH     (PrefetchDepth),
      .WIDTH     (HandleW),
      .RAM_BACKED(1'b0)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(prefetch_push),
      .push_ready_o(prefetch_push_ready),
      .push_data_i (prefetch_push_data),
      .pop_valid_o (prefetch_valid),
      .pop_ready_i (prefetch_pop),
      .pop_data_o  (prefetch_head),
      .level_o     (prefetch_level)
  );

  // Ownership find
  // The find returns the lowest owned handle at or above req_i.handle. The
  // summary flops give the first non-empty word at or above the bound's word,
  // so its read starts in the cycle the request is taken. When that word is
  // the bound's own word and holds nothing at or above the bound, the next
  // non-empty word is read in a second pass.
  always_comb begin
    find_found = 1'b0;
    find_word = '0;
    find_later_found = 1'b0;
    find_later_word = '0;
    for (int word = WordsPerSession - 1; word >= 0; word--) begin
      if (summary_q[req_i.session][word] && word_index_t'(word) >= word_of(req_i.handle)) begin
        find_found = 1'b1;
        find_word  = word_index_t'(word);
      end
      if (summary_q[req_i.session][word] && word_index_t'(word) > word_of(req_i.handle)) begin
        find_later_found = 1'b1;
        find_later_word  = word_index_t'(word);
      end
    end
  end

  assign find_masked = s1_bound_q ? own_rdata & ~(own_bit(s1_bound_bit_q) - own_word_t'(1)) :
      own_rdata;
  assign find_retry = find_busy && s1_found_q && s1_bound_q && find_masked == '0 &&
      s1_later_found_q;

  // Next link RAM
  always_comb begin
    next_req = 1'b0;
    next_we = 1'b0;
    next_addr = req_i.handle;
    next_wdata = req_i.next;
    if (accept && is_read) begin
      next_req = 1'b1;
    end else if (accept && is_write && req_i.we_next) begin
      next_req = 1'b1;
      next_we  = 1'b1;
    end else if (accept && is_pair) begin
      next_req  = 1'b1;
      next_we   = 1'b1;
      next_addr = req_i.prev;
    end else if (free_link_write) begin
      next_req = 1'b1;
      next_we = 1'b1;
      next_addr = list_tail_q;
      next_wdata = req_i.handle;
    end else if (refill_read) begin
      next_req  = 1'b1;
      next_addr = list_head_q;
    end
  end

  ame_ram_sp #(
      .DEPTH(NumHandles),
      .WIDTH(HandleW)
  ) u_next (
      .clk_i  (clk_i),
      .req_i  (next_req),
      .we_i   (next_we),
      .addr_i (next_addr[$clog2(NumHandles)-1:0]),
      .wdata_i(next_wdata),
      .rdata_o(next_rdata)
  );

  // Prev link and body RAMs
  // A free leaves the prev RAM idle, so a free with we_prev set writes the prev link of the
  // handle in req_i.next. The bulk engine relinks the order behind a cancelled one this way. A
  // pair write likewise takes its next link address from req_i.prev, which it does not write.
  // A sweep links the old tail to a refreshed iceberg with the extension's body this way.
  assign prev_req = accept && (is_read || ((is_write || is_free) && req_i.we_prev));
  assign prev_addr = is_free ? req_i.next : req_i.handle;

  ame_ram_sp #(
      .DEPTH(NumHandles),
      .WIDTH(HandleW)
  ) u_prev (
      .clk_i  (clk_i),
      .req_i  (prev_req),
      .we_i   (is_write || is_free),
      .addr_i (prev_addr[$clog2(NumHandles)-1:0]),
      .wdata_i(req_i.prev),
      .rdata_o(prev_rdata)
  );

  ame_ram_sp #(
      .DEPTH(NumHandles),
      .WIDTH(BodyW)
  ) u_body (
      .clk_i  (clk_i),
      .req_i  (accept && (is_read || ((is_write || is_pair) && req_i.we_body))),
      .we_i   (is_write || is_pair),
      .addr_i (req_i.handle[$clog2(NumHandles)-1:0]),
      .wdata_i(req_i.body),
      .rdata_o(body_rdata)
  );

  // Ownership RAM
  always_comb begin
    own_req = 1'b0;
    own_we = 1'b0;
    own_addr_sel = own_addr(req_i.session, word_of(req_i.handle));
    own_wdata = '0;
    if (init_busy_q) begin
      own_req = 1'b1;
      own_we = 1'b1;
      own_addr_sel = init_addr_q;
    end else if (own_write_busy) begin
      own_req = 1'b1;
      own_we = 1'b1;
      own_addr_sel = s1_own_addr_q;
      if (s1_op_q == STORE_ALLOC) begin
        own_wdata = own_rdata | own_bit(s1_handle_q[BitW-1:0]);
      end else begin
        own_wdata = own_rdata & ~own_bit(s1_handle_q[BitW-1:0]);
      end
    end else if (accept && is_alloc) begin
      own_req = alloc_found && !own_skip;
      own_addr_sel = own_addr(req_i.session, word_of(alloc_handle));
    end else if (accept && is_free) begin
      own_req = !own_skip;
    end else if (accept && is_find) begin
      own_req = find_found;
      own_addr_sel = own_addr(req_i.session, find_word);
    end else if (find_retry) begin
      own_req = 1'b1;
      own_addr_sel = own_addr(s1_session_q, s1_later_word_q);
    end
  end

  ame_ram_sp #(
      .DEPTH(OwnDepth),
      .WIDTH(WordW)
  ) u_own (
      .clk_i  (clk_i),
      .req_i  (own_req),
      .we_i   (own_we),
      .addr_i (own_addr_sel),
      .wdata_i(own_wdata),
      .rdata_o(own_rdata)
  );

  // Initialisation pass
  ame_init_counter #(
      .Depth(OwnDepth)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .busy_o(init_busy_q),
      .addr_o(init_addr_q)
  );

  // Allocator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump_q <= '0;
      list_count_q <= '0;
      list_head_q <= '0;
      list_tail_q <= '0;
      head_pending_q <= 1'b0;
      live_count_q <= '0;
    end else begin
      if (accept && is_alloc && bump_mode) begin
        bump_q <= bump_q + count_t'(1);
      end

      if (accept && is_alloc && alloc_found) begin
        live_count_q <= live_count_q + count_t'(1);
      end else if (accept && is_free) begin
        live_count_q <= live_count_q - count_t'(1);
      end

      list_count_q   <= list_count_q - count_t'(refill_pop) + count_t'(free_to_list);

      // The head link read of a refill lands one cycle later
      head_pending_q <= refill_read;
      if (head_pending_q) begin
        list_head_q <= next_rdata;
      end

      if (free_to_list) begin
        list_tail_q <= req_i.handle;
        if (!free_link_write) begin
          list_head_q <= req_i.handle;
        end
      end
    end
  end

  // Ownership summary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int session = 0; session < NumPorts; session++) begin
        summary_q[session] <= '0;
      end
    end else if (own_write_busy) begin
      summary_q[s1_session_q][s1_word_q] <= own_wdata != '0;
    end
  end

  // Stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_op_q <= STORE_READ;
      s1_handle_q <= '0;
      s1_session_q <= '0;
      s1_found_q <= 1'b0;
      s1_word_q <= '0;
      s1_own_addr_q <= '0;
      s1_bound_q <= 1'b0;
      s1_bound_bit_q <= '0;
      s1_later_found_q <= 1'b0;
      s1_later_word_q <= '0;
    end else begin
      s1_valid_q <= accept || find_retry;
      if (find_retry) begin
        s1_word_q  <= s1_later_word_q;
        s1_bound_q <= 1'b0;
      end
      if (accept) begin
        s1_bound_q <= 1'b0;
        s1_op_q <= req_i.op;
        s1_session_q <= req_i.session;
        s1_own_addr_q <= own_addr_sel;
        unique case (req_i.op)
          STORE_ALLOC, STORE_ALLOC_EXT: begin
            s1_handle_q <= alloc_handle;
            s1_found_q  <= alloc_found;
            s1_word_q   <= word_of(alloc_handle);
          end
          STORE_OWN_FIND: begin
            s1_handle_q <= req_i.handle;
            s1_found_q <= find_found;
            s1_word_q <= find_word;
            s1_bound_q <= find_word == word_of(req_i.handle);
            s1_bound_bit_q <= req_i.handle[BitW-1:0];
            s1_later_found_q <= find_later_found;
            s1_later_word_q <= find_later_word;
          end
          default: begin
            s1_handle_q <= req_i.handle;
            s1_found_q  <= 1'b1;
            s1_word_q   <= word_of(req_i.handle);
          end
        endcase
      end
    end
  end

  // Stage 2 response
  logic [BitW-1:0] find_bit;

  always_comb begin
    find_bit = '0;
    for (int bit_index = WordW - 1; bit_index >= 0; bit_index--) begin
      if (find_masked[bit_index]) begin
        find_bit = BitW'(bit_index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_rsp_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !find_retry;
      if (s1_valid_q && !find_retry) begin
        s2_rsp_q.found  <= s1_found_q;
        s2_rsp_q.handle <= s1_handle_q;
        s2_rsp_q.next   <= next_rdata;
        s2_rsp_q.prev   <= prev_rdata;
        s2_rsp_q.body   <= body_rdata;
        if (s1_op_q == STORE_OWN_FIND) begin
          s2_rsp_q.found  <= s1_found_q && find_masked != '0;
          s2_rsp_q.handle <= handle_t'({s1_word_q, find_bit});
          // The word's owned bits from the bound up go back in the next link and body, which a
          // find does not read, so that a mass cancel can walk the word without asking again
          {s2_rsp_q.next, s2_rsp_q.body} <= (HandleW + BodyW)'(find_masked);
        end
      end
    end
  end

  assign rsp_valid_o = s2_valid_q;
  assign rsp_o = s2_rsp_q;

  // Checks
`ifndef SYNTHESIS
  logic [1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 2'(accept) - 2'(rsp_valid_o);
    end
  end

  `AME_ASSERT(RspHasRequest_A, !rsp_valid_o || outstanding_q != '0, clk_i, rst_ni)
  `AME_ASSERT(OutstandingBound_A, outstanding_q <= 2'd2, clk_i, rst_ni)
`endif

  `AME_ASSERT_HANDSHAKE(ReqHandshake_A, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(ReqValidKnown_A, req_valid_i, clk_i, rst_ni)
  `AME_ASSERT(NoReqBeforeInit_A, !(init_busy_q && accept), clk_i, rst_ni)
  `AME_ASSERT(
      HandleConservation_A,
      32'(live_count_q) + 32'(HandleCount - bump_q) + 32'(prefetch_level) + 32'(list_count_q) == NumHandles,
      clk_i, rst_ni)
  `AME_ASSERT(BumpBound_A, bump_q <= HandleCount, clk_i, rst_ni)
  `AME_ASSERT(ListBound_A, list_count_q <= HandleCount, clk_i, rst_ni)
  `AME_ASSERT(HeadKnownWhenShown_A,
              bump_mode || prefetch_valid || list_count_q == '0 || !head_pending_q, clk_i, rst_ni)
  `AME_ASSERT(FreeHeadInRange_A, !free_avail_o || 32'(free_head_o) < NumHandles, clk_i, rst_ni)
  `AME_ASSERT(
      ListEndsInRange_A,
      list_count_q == '0 || (32'(list_head_q) < NumHandles && 32'(list_tail_q) < NumHandles),
      clk_i, rst_ni)
  `AME_ASSERT(FreeOfLive_A, !(accept && is_free) || live_count_q != '0, clk_i, rst_ni)
  `AME_ASSERT(FreeHandleInRange_A, !(accept && is_free) || 32'(req_i.handle) < NumHandles, clk_i,
              rst_ni)
  `AME_ASSERT(RelinkOtherHandle_A, !(accept && is_free && req_i.we_prev) ||
              (req_i.next != req_i.handle && 32'(req_i.next) < NumHandles), clk_i, rst_ni)
  `AME_ASSERT(FreeOwnedBit_A, !(s1_valid_q && s1_op_q == STORE_FREE) || (own_rdata & own_bit(
              s1_handle_q[BitW-1:0])) != '0, clk_i, rst_ni)
  `AME_ASSERT(AllocBitClear_A,
              !(s1_valid_q && s1_op_q == STORE_ALLOC && s1_found_q) || (own_rdata & own_bit(
              s1_handle_q[BitW-1:0])) == '0, clk_i, rst_ni)
  `AME_ASSERT(PairOtherHandle_A, !(accept && is_pair) ||
              (req_i.prev != req_i.handle && 32'(req_i.prev) < NumHandles), clk_i, rst_ni)
  `AME_ASSERT(RefillPortFree_A, !(refill_read && next_busy), clk_i, rst_ni)

  `AME_COVER(FindSecondRead_C, find_retry, clk_i, rst_ni)
  `AME_COVER(FreeRelink_C, accept && is_free && req_i.we_prev, clk_i, rst_ni)
  `AME_COVER(PairWrite_C, accept && is_pair, clk_i, rst_ni)

endmodule
