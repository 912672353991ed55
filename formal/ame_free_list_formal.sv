// Free-list harness: a shadow of live handles checks every allocation of the order store
module ame_free_list_formal
  import ame_pkg::*;
#(
    parameter int unsigned NumHandles = 8
) (
    input logic       clk_i,
    input logic       req_valid_i,
    input store_req_t req_i
);

  logic                        rst_ni;
  logic                        init_done;
  logic                        req_ready;
  logic                        rsp_valid;
  store_rsp_t                  rsp;
  logic                        free_avail;
  handle_t                     free_head;

  logic                        started_q = 1'b0;
  logic       [NumHandles-1:0] live_q = '0;
  session_t                    owner_q               [NumHandles];
  logic       [           1:0] alloc_pipe_q = '0;
  logic       [           1:0] valid_pipe_q = '0;
  logic                        accept;
  logic                        all_live;
  logic       [NumHandles-1:0] granted;
  logic       [           1:0] none_free_pipe_q = '0;

  // Reset in the first cycle only
  assign rst_ni   = started_q;
  assign accept   = req_valid_i && req_ready;
  assign all_live = &live_q;

  // Handles live at this point, counting an allocation answered in this cycle
  always_comb begin
    granted = live_q;
    if (rsp_valid && alloc_pipe_q[1] && rsp.found) begin
      granted[rsp.handle[$clog2(NumHandles)-1:0]] = 1'b1;
    end
  end

  ame_order_store #(
      .NumHandles   (NumHandles),
      .PrefetchDepth(2)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (init_done),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready),
      .req_i       (req_i),
      .rsp_valid_o (rsp_valid),
      .rsp_o       (rsp),
      .free_avail_o(free_avail),
      .free_head_o (free_head)
  );

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    valid_pipe_q <= {valid_pipe_q[0], accept};
    alloc_pipe_q <= {alloc_pipe_q[0], accept && req_i.op == STORE_ALLOC};
    none_free_pipe_q <= {none_free_pipe_q[0], &granted};
    if (rsp_valid && alloc_pipe_q[1] && rsp.found) begin
      live_q[rsp.handle[$clog2(NumHandles)-1:0]] <= 1'b1;
    end
    if (accept && req_i.op == STORE_FREE) begin
      live_q[req_i.handle[$clog2(NumHandles)-1:0]] <= 1'b0;
    end
  end

  // Environment
  // Frees name a live handle of the session that owns it, and a held request stays put.
  session_t session_pipe_q[2];

  always_ff @(posedge clk_i) begin
    session_pipe_q[0] <= req_i.session;
    session_pipe_q[1] <= session_pipe_q[0];
  end

  logic       prev_valid_q = 1'b0;
  logic       prev_ready_q = 1'b0;
  store_req_t prev_req_q;

  always_ff @(posedge clk_i) begin
    prev_valid_q <= req_valid_i;
    prev_ready_q <= req_ready;
    prev_req_q   <= req_i;
    if (rsp_valid && alloc_pipe_q[1] && rsp.found) begin
      owner_q[rsp.handle[$clog2(NumHandles)-1:0]] <= session_pipe_q[1];
    end
  end

  always_comb begin
    if (started_q) begin
      if (req_valid_i && req_i.op == STORE_FREE) begin
        assume (32'(req_i.handle) < NumHandles);
        assume (live_q[req_i.handle[$clog2(NumHandles)-1:0]]);
        assume (owner_q[req_i.handle[$clog2(NumHandles)-1:0]] == req_i.session);
      end
      assume (32'(req_i.op) <= 32'(STORE_OWN_FIND));
      if (32'(req_i.op) <= 32'(STORE_WRITE)) begin
        assume (32'(req_i.handle) < NumHandles);
      end
      // A link write to a free handle would cut the free list, so writes go to live handles
      if (req_valid_i && req_i.op == STORE_WRITE) begin
        assume (granted[req_i.handle[$clog2(NumHandles)-1:0]]);
      end
      if (prev_valid_q && !prev_ready_q) begin
        assume (req_valid_i && req_i == prev_req_q);
      end
    end
  end

  // Checks
  always_ff @(posedge clk_i) begin
    if (started_q) begin
      // Every response belongs to the request taken two cycles earlier
      assert (rsp_valid == valid_pipe_q[1]);

      // An allocation never hands out a live handle, and fails only when all were live as it
      // was taken
      if (rsp_valid && alloc_pipe_q[1]) begin
        assert (!rsp.found || 32'(rsp.handle) < NumHandles);
        assert (!rsp.found || !live_q[rsp.handle[$clog2(NumHandles)-1:0]]);
        assert (rsp.found || none_free_pipe_q[1]);
      end

      // Every handle is live, never used, prefetched or threaded, exactly once by count
      assert (32'(u_store.live_count_q) + NumHandles - 32'(u_store.bump_q) +
              32'(u_store.prefetch_level) + 32'(u_store.list_count_q) == NumHandles);

      // With nothing in flight, the free head is a free handle and the flag is exact
      if (init_done && valid_pipe_q == 2'b00) begin
        assert (free_avail == !all_live);
        assert (!free_avail || !live_q[free_head[$clog2(NumHandles)-1:0]]);
      end
    end
  end

endmodule
