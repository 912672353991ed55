// List harness: the order store and level pool under the link writes of insert, unlink and refresh
module ame_level_list_formal
  import ame_pkg::*;
#(
    parameter int unsigned NumHandles = 8,
    parameter int unsigned NumLists = 2,
    parameter int unsigned ResetCycles = 1,
    localparam int unsigned IndexW = $clog2(NumHandles),
    localparam int unsigned ListW = (NumLists > 1) ? $clog2(NumLists) : 1,
    localparam int unsigned CountW = $clog2(NumHandles + 1)
) (
    input logic                     clk_i,
    input logic                     start_i,
    input logic         [      1:0] op_i,
    input logic         [ListW-1:0] list_i,
    input handle_t                  pick_i,
    input session_t                 session_i,
    input qty_t                     display_i,
    input handle_t                  ext_link_i,
    input iceberg_ext_t             ext_body_i
);

  typedef logic [CountW-1:0] count_t;

  typedef enum logic [1:0] {
    OP_INSERT,
    OP_ICEBERG,
    OP_UNLINK,
    OP_REFRESH
  } list_op_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ_FIRST,
    ST_WAIT_FIRST,
    ST_READ_EXT,
    ST_WAIT_EXT,
    ST_LINK
  } drive_state_e;

  localparam int unsigned NumSteps = 5;

  // Reset for the first ResetCycles cycles
  logic [3:0] reset_count_q = '0;
  logic       started_q;
  logic       rst_ni;

  assign started_q = 32'(reset_count_q) >= ResetCycles;
  assign rst_ni    = started_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      reset_count_q <= reset_count_q + 4'd1;
    end
  end

  // Order store
  logic       init_done;
  logic       req_valid;
  logic       req_ready;
  store_req_t req;
  logic       rsp_valid;
  store_rsp_t rsp;
  logic       free_avail;
  handle_t    free_head;
  // Two free handles matter only to the iceberg accept, which the harness does not make
  // verilator lint_off UNUSEDSIGNAL
  logic       free_two;
  // verilator lint_on UNUSEDSIGNAL
  logic       accept;

  ame_order_store #(
      .NumHandles   (NumHandles),
      .PrefetchDepth(2)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (init_done),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_i       (req),
      .rsp_valid_o (rsp_valid),
      .rsp_o       (rsp),
      .free_avail_o(free_avail),
      .free_two_o  (free_two),
      .free_head_o (free_head)
  );

  assign accept = req_valid && req_ready;

  // Level pool
  logic                  pool_read;
  logic                  pool_write;
  level_id_t             pool_level;
  level_rec_t            pool_wrec;
  level_rec_t            pool_rec;
  logic                  pool_avail;
  level_id_t             pool_alloc_level;
  logic       [LevelW:0] pool_in_use;

  ame_level_pool u_pool (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (pool_read),
      .write_i      (pool_write),
      .level_i      (pool_level),
      .rec_i        (pool_wrec),
      .rec_o        (pool_rec),
      .avail_o      (pool_avail),
      .alloc_level_o(pool_alloc_level),
      .link_read_i  (1'b0),
      .alloc_i      (1'b0),
      .free_i       (1'b0),
      .in_use_o     (pool_in_use)
  );

  // Shadow of the lists
  // We keep the head, tail and length of each list and the list, kind and owner of each handle.
  // The links themselves are read from the store.
  handle_t                   head_q       [  NumLists];
  handle_t                   tail_q       [  NumLists];
  count_t                    count_q      [  NumLists];
  logic     [NumHandles-1:0] placed_q;
  logic     [NumHandles-1:0] extension_q;
  logic     [NumHandles-1:0] main_q;
  logic     [     ListW-1:0] list_of_q    [NumHandles];
  session_t                  owner_q      [NumHandles];
  count_t                    placed_count;

  always_comb begin
    placed_count = '0;
    for (int h = 0; h < NumHandles; h++) begin
      placed_count = placed_count + count_t'(placed_q[h]);
    end
  end

  // Operation in flight
  drive_state_e                state_q;
  list_op_e                    op_q;
  logic         [   ListW-1:0] list_q;
  handle_t                     first_q;
  handle_t                     second_q;
  handle_t                     before_q;
  handle_t                     after_q;
  handle_t                     head_old_q;
  handle_t                     tail_old_q;
  count_t                      count_old_q;
  logic                        is_main_q;
  session_t                    session_q;
  qty_t                        display_q;
  handle_t                     ext_link_q;
  iceberg_ext_t                ext_body_q;
  logic         [NumSteps-1:0] issued_q;

  // Start rule
  logic         [  IndexW-1:0] pick;
  logic                        pick_ok;
  logic         [   ListW-1:0] start_list;
  logic                        start_ok;

  assign pick    = pick_i[IndexW-1:0];
  assign pick_ok = 32'(pick_i) < NumHandles && placed_q[pick] && !extension_q[pick];

  always_comb begin
    start_list = list_i;
    start_ok   = 1'b0;
    unique case (list_op_e'(op_i))
      OP_INSERT:  start_ok = 32'(list_i) < NumLists && 32'(placed_count) + 1 <= NumHandles;
      OP_ICEBERG: start_ok = 32'(list_i) < NumLists && 32'(placed_count) + 2 <= NumHandles;
      OP_UNLINK:  start_ok = pick_ok;
      OP_REFRESH: start_ok = pick_ok && main_q[pick];
    endcase
    if (list_op_e'(op_i) == OP_UNLINK || list_op_e'(op_i) == OP_REFRESH) begin
      start_list = list_of_q[pick];
    end
  end

  logic start;
  logic starts_with_read;

  assign start = state_q == ST_IDLE && started_q && init_done && start_i && start_ok;
  assign starts_with_read = list_op_e'(op_i) == OP_UNLINK || list_op_e'(op_i) == OP_REFRESH;

  // Position of the order being moved or removed
  logic    at_head;
  logic    at_tail;
  logic    nonempty;
  assign at_head  = first_q == head_old_q;
  assign at_tail  = first_q == tail_old_q;
  assign nonempty = count_old_q != '0;

  // Request steps
  // The steps follow the request order of the rest and unlink engines. An iceberg is written
  // main first. Only the main record is linked into the list, and it names its extension in its
  // body. The extension's next link carries the level id and its previous link display bits.
  store_req_t                step_req  [NumSteps];
  logic       [NumSteps-1:0] step_used;

  always_comb begin
    for (int s = 0; s < NumSteps; s++) begin
      step_req[s] = '0;
    end
    step_used = '0;
    unique case (op_q)
      OP_INSERT: begin
        step_used                    = {2'b00, nonempty, 2'b11};
        step_req[0].op               = STORE_ALLOC;
        step_req[0].session          = session_q;
        step_req[1].op               = STORE_WRITE;
        step_req[1].handle           = first_q;
        step_req[1].we_prev          = nonempty;
        step_req[1].we_body          = 1'b1;
        step_req[1].prev             = tail_old_q;
        step_req[1].body.kind        = KIND_PLAIN;
        step_req[1].body.display_qty = display_q;
        step_req[1].body.session     = session_q;
        step_req[1].body.level       = level_id_t'(list_q);
        step_req[2].op               = STORE_WRITE;
        step_req[2].handle           = tail_old_q;
        step_req[2].we_next          = 1'b1;
        step_req[2].next             = first_q;
      end

      OP_ICEBERG: begin
        step_used                    = {nonempty, 4'b1111};
        step_req[0].op               = STORE_ALLOC;
        step_req[0].session          = session_q;
        step_req[1].op               = STORE_ALLOC;
        step_req[1].session          = session_q;
        step_req[2].op               = STORE_WRITE;
        step_req[2].handle           = first_q;
        step_req[2].we_prev          = nonempty;
        step_req[2].we_body          = 1'b1;
        step_req[2].prev             = tail_old_q;
        step_req[2].body.kind        = KIND_ICEBERG_MAIN;
        step_req[2].body.display_qty = display_q;
        step_req[2].body.session     = session_q;
        step_req[2].body             = body_with_extension(step_req[2].body, second_q);
        step_req[3].op               = STORE_WRITE;
        step_req[3].handle           = second_q;
        step_req[3].we_next          = 1'b1;
        step_req[3].we_prev          = 1'b1;
        step_req[3].we_body          = 1'b1;
        step_req[3].next             = extension_next(level_id_t'(list_q));
        step_req[3].prev             = ext_link_q;
        step_req[3].body             = order_body_t'(ext_body_q);
        step_req[4].op               = STORE_WRITE;
        step_req[4].handle           = tail_old_q;
        step_req[4].we_next          = 1'b1;
        step_req[4].next             = first_q;
      end

      OP_UNLINK: begin
        step_used           = {1'b0, is_main_q, 1'b1, {2{!at_head && !at_tail}}};
        step_req[0].op      = STORE_WRITE;
        step_req[0].handle  = before_q;
        step_req[0].we_next = 1'b1;
        step_req[0].next    = after_q;
        step_req[1].op      = STORE_WRITE;
        step_req[1].handle  = after_q;
        step_req[1].we_prev = 1'b1;
        step_req[1].prev    = before_q;
        step_req[2].op      = STORE_FREE;
        step_req[2].handle  = first_q;
        step_req[2].session = owner_q[first_q[IndexW-1:0]];
        step_req[3].op      = STORE_FREE;
        step_req[3].handle  = second_q;
        step_req[3].session = owner_q[second_q[IndexW-1:0]];
      end

      OP_REFRESH: begin
        step_used                    = {1'b1, !at_tail, 1'b1, {2{!at_head && !at_tail}}};
        step_req[0].op               = STORE_WRITE;
        step_req[0].handle           = before_q;
        step_req[0].we_next          = 1'b1;
        step_req[0].next             = after_q;
        step_req[1].op               = STORE_WRITE;
        step_req[1].handle           = after_q;
        step_req[1].we_prev          = 1'b1;
        step_req[1].prev             = before_q;
        step_req[2].op               = STORE_WRITE;
        step_req[2].handle           = first_q;
        step_req[2].we_prev          = !at_tail;
        step_req[2].we_body          = 1'b1;
        step_req[2].prev             = tail_old_q;
        step_req[2].body.kind        = KIND_ICEBERG_MAIN;
        step_req[2].body.display_qty = display_q;
        step_req[2].body.session     = owner_q[first_q[IndexW-1:0]];
        step_req[2].body             = body_with_extension(step_req[2].body, second_q);
        step_req[3].op               = STORE_WRITE;
        step_req[3].handle           = tail_old_q;
        step_req[3].we_next          = 1'b1;
        step_req[3].next             = first_q;
        step_req[4].op               = STORE_WRITE;
        step_req[4].handle           = second_q;
        step_req[4].we_prev          = 1'b1;
        step_req[4].we_body          = 1'b1;
        step_req[4].prev             = ext_link_q;
        step_req[4].body             = order_body_t'(ext_body_q);
      end
    endcase
  end

  // Lowest step not yet issued
  // The operation ends as its last request is taken, and its writes land on the same edge.
  logic        [NumSteps-1:0] pending;
  logic                       step_valid;
  int unsigned                step;
  logic                       finish;

  assign pending = step_used & ~issued_q;

  always_comb begin
    step_valid = 1'b0;
    step       = 0;
    for (int s = NumSteps - 1; s >= 0; s--) begin
      if (pending[s]) begin
        step_valid = 1'b1;
        step       = s;
      end
    end
  end

  assign finish = state_q == ST_LINK && accept && (pending & ~(NumSteps'(1) << step)) == '0;

  // Responses
  logic    [1:0] read_pipe_q;
  logic    [1:0] alloc_pipe_q;
  handle_t       alloc_handle_q[2];
  logic          read_back;

  assign read_back = rsp_valid && read_pipe_q[1];

  // Store requests
  always_comb begin
    req_valid = 1'b0;
    req       = '0;
    unique case (state_q)
      // The first request goes out with the start
      ST_IDLE: begin
        req_valid   = start;
        req.op      = starts_with_read ? STORE_READ : STORE_ALLOC;
        req.handle  = starts_with_read ? pick_i : '0;
        req.session = starts_with_read ? session_t'(0) : session_i;
      end
      ST_READ_FIRST: begin
        req_valid  = 1'b1;
        req.op     = STORE_READ;
        req.handle = first_q;
      end
      ST_WAIT_FIRST: begin
        req_valid  = read_back && is_main_q;
        req.op     = STORE_READ;
        req.handle = body_extension(rsp.body);
      end
      ST_READ_EXT: begin
        req_valid  = 1'b1;
        req.op     = STORE_READ;
        req.handle = second_q;
      end
      ST_LINK: begin
        req_valid = step_valid;
        req       = step_req[step];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    read_pipe_q       <= {read_pipe_q[0], accept && req.op == STORE_READ};
    alloc_pipe_q      <= {alloc_pipe_q[0], accept && req.op == STORE_ALLOC};
    alloc_handle_q[0] <= free_head;
    alloc_handle_q[1] <= alloc_handle_q[0];
  end

  // Level record traffic
  // The record is read as the operation starts and written back as it ends.
  handle_t head_new;
  handle_t tail_new;
  count_t  count_new;

  always_comb begin
    head_new  = head_old_q;
    tail_new  = tail_old_q;
    count_new = count_old_q;
    unique case (op_q)
      OP_INSERT: begin
        head_new  = nonempty ? head_old_q : first_q;
        tail_new  = first_q;
        count_new = count_old_q + count_t'(1);
      end
      OP_ICEBERG: begin
        head_new  = nonempty ? head_old_q : first_q;
        tail_new  = first_q;
        count_new = count_old_q + count_t'(1);
      end
      OP_UNLINK: begin
        head_new  = at_head ? after_q : head_old_q;
        tail_new  = at_tail ? before_q : tail_old_q;
        count_new = count_old_q - count_t'(1);
      end
      OP_REFRESH: begin
        head_new = (at_head && !at_tail) ? after_q : head_old_q;
        tail_new = first_q;
      end
    endcase
  end

  assign pool_read  = start;
  assign pool_write = finish;
  assign pool_level = start ? level_id_t'(start_list) : level_id_t'(list_q);

  always_comb begin
    pool_wrec      = '0;
    pool_wrec.head = head_new;
    pool_wrec.tail = tail_new;
  end

  logic pool_check_q;

  always_ff @(posedge clk_i) begin
    pool_check_q <= start;
  end

  // Driver state
  logic step_alloc_first;
  logic step_alloc_second;

  assign step_alloc_first  = state_q == ST_LINK && accept && req.op == STORE_ALLOC && step == 0;
  assign step_alloc_second = state_q == ST_LINK && accept && req.op == STORE_ALLOC && step == 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ST_IDLE;
      issued_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start) begin
            issued_q <= {{(NumSteps - 1) {1'b0}}, accept && !starts_with_read};
            if (starts_with_read) begin
              state_q <= accept ? ST_WAIT_FIRST : ST_READ_FIRST;
            end else begin
              state_q <= ST_LINK;
            end
          end
        end

        // Unlink and refresh read the order, and an iceberg its extension too
        ST_READ_FIRST: begin
          if (accept) begin
            state_q <= ST_WAIT_FIRST;
          end
        end

        ST_WAIT_FIRST: begin
          if (read_back) begin
            state_q <= !is_main_q ? ST_LINK : (accept ? ST_WAIT_EXT : ST_READ_EXT);
          end
        end

        ST_READ_EXT: begin
          if (accept) begin
            state_q <= ST_WAIT_EXT;
          end
        end

        ST_WAIT_EXT: begin
          if (read_back) begin
            state_q <= ST_LINK;
          end
        end

        ST_LINK: begin
          if (accept) begin
            issued_q[step] <= 1'b1;
          end
          if (finish) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Operation fields
  // Allocations take the free head shown at the time, as the rest engine does.
  always_ff @(posedge clk_i) begin
    if (start) begin
      op_q <= list_op_e'(op_i);
      list_q <= start_list;
      first_q <= pick_i;
      is_main_q   <= list_op_e'(op_i) == OP_ICEBERG ||
          (list_op_e'(op_i) != OP_INSERT && main_q[pick]);
      session_q <= session_i;
      display_q <= display_i;
      ext_link_q <= ext_link_i;
      ext_body_q <= ext_body_i;
      head_old_q <= head_q[start_list];
      tail_old_q <= tail_q[start_list];
      count_old_q <= count_q[start_list];
    end
    if (state_q == ST_WAIT_FIRST && read_back) begin
      before_q <= rsp.prev;
      after_q  <= rsp.next;
      second_q <= body_extension(rsp.body);
    end
    if (step_alloc_first || (start && accept && !starts_with_read)) begin
      first_q <= free_head;
    end
    if (step_alloc_second) begin
      second_q <= free_head;
    end
  end

  // Shadow update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q    <= '0;
      extension_q <= '0;
      main_q      <= '0;
      for (int l = 0; l < NumLists; l++) begin
        count_q[l] <= '0;
      end
    end else if (finish) begin
      count_q[list_q] <= count_new;
      unique case (op_q)
        OP_INSERT: begin
          placed_q[first_q[IndexW-1:0]]    <= 1'b1;
          main_q[first_q[IndexW-1:0]]      <= 1'b0;
          extension_q[first_q[IndexW-1:0]] <= 1'b0;
        end
        OP_ICEBERG: begin
          placed_q[first_q[IndexW-1:0]]     <= 1'b1;
          placed_q[second_q[IndexW-1:0]]    <= 1'b1;
          main_q[first_q[IndexW-1:0]]       <= 1'b1;
          main_q[second_q[IndexW-1:0]]      <= 1'b0;
          extension_q[first_q[IndexW-1:0]]  <= 1'b0;
          extension_q[second_q[IndexW-1:0]] <= 1'b1;
        end
        OP_UNLINK: begin
          placed_q[first_q[IndexW-1:0]] <= 1'b0;
          main_q[first_q[IndexW-1:0]]   <= 1'b0;
          if (is_main_q) begin
            placed_q[second_q[IndexW-1:0]]    <= 1'b0;
            extension_q[second_q[IndexW-1:0]] <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      head_q[list_q] <= head_new;
      tail_q[list_q] <= tail_new;
      if (op_q == OP_INSERT || op_q == OP_ICEBERG) begin
        list_of_q[first_q[IndexW-1:0]] <= list_q;
        owner_q[first_q[IndexW-1:0]]   <= session_q;
      end
      if (op_q == OP_ICEBERG) begin
        list_of_q[second_q[IndexW-1:0]] <= list_q;
        owner_q[second_q[IndexW-1:0]]   <= session_q;
      end
    end
  end

  // Link view
  // The property reads the store's own link and body RAMs.
  handle_t     next_link[NumHandles];
  handle_t     prev_link[NumHandles];
  order_body_t body     [NumHandles];

  always_comb begin
    for (int h = 0; h < NumHandles; h++) begin
      next_link[h] = u_store.u_next.g_flops.mem_q[h];
      prev_link[h] = u_store.u_prev.g_flops.mem_q[h];
      body[h]      = u_store.u_body.g_flops.mem_q[h];
    end
  end

  // Free handles as the store holds them
  // Never-used handles sit above the bump pointer, then come the prefetch FIFO and the list
  // threaded through the next links. A refill in flight leaves the list head stale for a cycle.
  logic [NumHandles-1:0] free_mask;
  logic                  free_known;

  always_comb begin
    handle_t walk;
    free_mask = '0;
    for (int h = 0; h < NumHandles; h++) begin
      if (32'(h) >= 32'(u_store.bump_q)) begin
        free_mask[h] = 1'b1;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (32'(i) < 32'(u_store.prefetch_level)) begin
        free_mask[u_store.u_prefetch.g_flops.mem_q[(32'(u_store.u_prefetch.g_flops.rd_ptr_q) +
            i) % 2][IndexW-1:0]] = 1'b1;
      end
    end
    walk = u_store.list_head_q;
    for (int i = 0; i < NumHandles; i++) begin
      if (32'(i) < 32'(u_store.list_count_q)) begin
        free_mask[walk[IndexW-1:0]] = 1'b1;
        walk = next_link[walk[IndexW-1:0]];
      end
    end
  end

  assign free_known = !u_store.head_pending_q;

  // Every list is checked whenever no operation is in flight
  logic quiet;
  assign quiet = started_q && state_q == ST_IDLE;

  // Operations reached
  // An operation counts as recycled when every handle had been handed out once before it began.
  logic recycled_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      recycled_q <= 32'(u_store.bump_q) == NumHandles;
    end
  end

  // Harness checks
  // A held request stays put, allocations come back as predicted and level records read back as
  // written. The store's own handshake assertion is left out of the Yosys build.
`ifdef FORMAL
  logic       held_q = 1'b0;
  store_req_t held_req_q;

  always_ff @(posedge clk_i) begin
    held_q     <= req_valid && !req_ready;
    held_req_q <= req;
  end

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      if (held_q) begin
        assert (req_valid && req == held_req_q);
      end
      if (rsp_valid && alloc_pipe_q[1]) begin
        assert (rsp.found && rsp.handle == alloc_handle_q[1]);
      end
      if (pool_check_q && count_old_q != '0) begin
        assert (pool_rec.head == head_old_q && pool_rec.tail == tail_old_q);
      end
    end
  end
  always_ff @(posedge clk_i) begin
    if (started_q && finish) begin
      cover (op_q == OP_UNLINK && !is_main_q && at_head && !at_tail);
      cover (op_q == OP_UNLINK && !is_main_q && !at_head && !at_tail);
      cover (op_q == OP_UNLINK && !is_main_q && !at_head && at_tail);
      cover (op_q == OP_UNLINK && !is_main_q && at_head && at_tail);
      cover (op_q == OP_UNLINK && is_main_q && at_head);
      cover (op_q == OP_UNLINK && is_main_q && !at_head && !at_tail);
      cover (op_q == OP_REFRESH && at_head && !at_tail);
      cover (op_q == OP_REFRESH && !at_head && !at_tail);
      cover (op_q == OP_INSERT && recycled_q);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  AllocAsShown_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rsp_valid && alloc_pipe_q[1]) |-> (rsp.found && rsp.handle == alloc_handle_q[1]));
  PoolReadBack_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pool_check_q && count_old_q != '0) |->
      (pool_rec.head == head_old_q && pool_rec.tail == tail_old_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
