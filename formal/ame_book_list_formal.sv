// Level lists under the rest, unlink and sweep engines, on the real order store and level pool
module ame_book_list_formal
  import ame_pkg::*;
#(
    parameter int unsigned NumHandles = 8,
    parameter int unsigned NumIds = 2,
    parameter int unsigned QtyW = 8,
    parameter bit WithUnlink = 1'b1,
    parameter bit WithSweep = 1'b1,
    parameter bit FeatIceberg = 1'b1,
    parameter bit FeatStp = 1'b1,
    parameter bit Preload = 1'b0,
    parameter int unsigned MaxOps = 0,
    localparam int unsigned IndexW = $clog2(NumHandles)
) (
    input logic                   clk_i,
    input logic                   go_i,
    input logic        [     2:0] op_i,
    input handle_t                pick_i,
    input session_t               session_i,
    input side_e                  side_i,
    input slot_t                  slot_i,
    input logic                   iceberg_i,
    input logic        [QtyW-1:0] quantity_i,
    input logic        [QtyW-1:0] display_i,
    input slot_t                  limit_i,
    input logic                   market_i,
    input logic                   fok_i,
    input logic        [     7:0] stp_group_i,
    input stp_action_e            stp_action_i,
    input logic        [     7:0] stp_table_i   [NumPorts],
    input logic                   is_event_i,
    input logic                   instr_filter_i,
    input logic                   side_filter_i,
    input logic                   map_full_i,
    input logic                   out_free_i,
    input logic                   walk_offer_i,
    input logic        [     3:0] split_i
);

  typedef enum logic [2:0] {
    OP_REST,
    OP_CANCEL,
    OP_KILL,
    OP_MASS,
    OP_SWEEP
  } op_e;

  typedef enum logic [1:0] {
    LS_IDLE,
    LS_LINK,
    LS_ALLOC
  } lx_state_e;

  // Reset in the first cycle
  logic started_q = 1'b0;
  logic rst_ni;

  assign rst_ni = started_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Channels
  logic map_push, map_ready, map_idle;
  logic [1:0] map_capture, map_got, map_pending;
  map_req_t map_push_req;
  map_rsp_t map_rsp[2];
  logic map_req_valid;
  map_req_t map_req;
  logic map_rsp_valid_q;
  map_rsp_t map_rsp_q;

  logic store_push, store_ready, store_idle;
  logic [1:0] store_capture, store_got, store_pending;
  store_req_t store_push_req;
  store_rsp_t store_rsp[2];
  logic store_req_valid, store_req_ready;
  store_req_t store_req;
  logic store_rsp_valid;
  store_rsp_t store_rsp_raw;

  logic lx_push, lx_ready, lx_idle;
  logic [1:0] lx_capture, lx_got, lx_pending;
  lx_req_t lx_push_req;
  lx_rsp_t lx_rsp[2];
  logic lx_req_valid, lx_req_ready;
  lx_req_t lx_req;
  logic lx_rsp_valid_q;
  lx_rsp_t lx_rsp_out;

  ame_match_chan #(
      .req_t   (map_req_t),
      .rsp_t   (map_rsp_t),
      .Captures(2)
  ) u_map_chan (
      .clk_i,
      .rst_ni,
      .push_i           (map_push),
      .push_req_i       (map_push_req),
      .push_capture_i   (map_capture),
      .push_ready_o     (map_ready),
      .idle_o           (map_idle),
      .capture_pending_o(map_pending),
      .capture_valid_o  (map_got),
      .capture_o        (map_rsp),
      .req_valid_o      (map_req_valid),
      .req_ready_i      (1'b1),
      .req_o            (map_req),
      .rsp_valid_i      (map_rsp_valid_q),
      .rsp_i            (map_rsp_q)
  );

  ame_match_chan #(
      .req_t   (store_req_t),
      .rsp_t   (store_rsp_t),
      .Depth   (StoreChanDepth),
      .Captures(2)
  ) u_store_chan (
      .clk_i,
      .rst_ni,
      .push_i           (store_push),
      .push_req_i       (store_push_req),
      .push_capture_i   (store_capture),
      .push_ready_o     (store_ready),
      .idle_o           (store_idle),
      .capture_pending_o(store_pending),
      .capture_valid_o  (store_got),
      .capture_o        (store_rsp),
      .req_valid_o      (store_req_valid),
      .req_ready_i      (store_req_ready),
      .req_o            (store_req),
      .rsp_valid_i      (store_rsp_valid),
      .rsp_i            (store_rsp_raw)
  );

  ame_match_chan #(
      .req_t   (lx_req_t),
      .rsp_t   (lx_rsp_t),
      .Depth   (LxChanDepth),
      .Captures(2)
  ) u_lx_chan (
      .clk_i,
      .rst_ni,
      .push_i           (lx_push),
      .push_req_i       (lx_push_req),
      .push_capture_i   (lx_capture),
      .push_ready_o     (lx_ready),
      .idle_o           (lx_idle),
      .capture_pending_o(lx_pending),
      .capture_valid_o  (lx_got),
      .capture_o        (lx_rsp),
      .req_valid_o      (lx_req_valid),
      .req_ready_i      (lx_req_ready),
      .req_o            (lx_req),
      .rsp_valid_i      (lx_rsp_valid_q),
      .rsp_i            (lx_rsp_out)
  );

  // Order store
  logic    init_done;
  logic    free_avail;
  logic    free_two;
  handle_t free_head;

  // A preloaded book skips the reset of the store, the pool and their shadows
  logic book_rst_n;

  assign book_rst_n = Preload || rst_ni;

  ame_order_store #(
      .NumHandles   (NumHandles),
      .PrefetchDepth(2),
      .FeatIceberg  (FeatIceberg)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (book_rst_n),
      .init_done_o (init_done),
      .req_valid_i (store_req_valid),
      .req_ready_o (store_req_ready),
      .req_i       (store_req),
      .rsp_valid_o (store_rsp_valid),
      .rsp_o       (store_rsp_raw),
      .free_avail_o(free_avail),
      .free_two_o  (free_two),
      .free_head_o (free_head)
  );

  // Level pool
  logic                  pool_read;
  logic                  pool_write;
  level_id_t             pool_level;
  level_rec_t            pool_wrec;
  level_rec_t            pool_rec;
  logic                  pool_avail;
  level_id_t             pool_alloc_level;
  logic                  pool_link_read;
  logic                  pool_alloc;
  logic                  pool_free;
  logic       [LevelW:0] pool_in_use;

  ame_level_pool #(
      .NumIds(NumIds)
  ) u_pool (
      .clk_i        (clk_i),
      .rst_ni       (book_rst_n),
      .read_i       (pool_read),
      .write_i      (pool_write),
      .level_i      (pool_level),
      .rec_i        (pool_wrec),
      .rec_o        (pool_rec),
      .avail_o      (pool_avail),
      .alloc_level_o(pool_alloc_level),
      .link_read_i  (pool_link_read),
      .alloc_i      (pool_alloc),
      .free_i       (pool_free),
      .in_use_o     (pool_in_use)
  );

  // Map stand-in
  // Every request is taken at once and answered in the next cycle. An insert finds the map full
  // when the free input says so, and the delete of a cancel returns the handle picked for it.
  handle_t cancel_handle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_rsp_valid_q <= 1'b0;
    end else begin
      map_rsp_valid_q <= map_req_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    map_rsp_q.status <= (map_req.op == MAP_INSERT && map_full_i) ? MAP_FULL : MAP_OK;
    map_rsp_q.handle <= map_req.op == MAP_DELETE_KEY ? cancel_handle_q : map_req.handle;
  end

  // Level index stand-in
  // One request at a time. A create reads the pool's free-list link and allocates two cycles
  // later, as the pool asks. The directory is a key per level id.
  lx_state_e               lx_state_q;
  lx_req_t                 lx_held_q;
  logic                    lx_take;
  logic                    lx_rsp_ok_q;
  logic                    lx_rsp_full_q;
  level_id_t               lx_rsp_level_q;
  logic       [NumIds-1:0] dir_valid_q;
  level_key_t              dir_key_q     [NumIds];

  assign lx_req_ready = lx_state_q == LS_IDLE;
  assign lx_take = lx_req_valid && lx_req_ready;

  always_comb begin
    pool_read      = lx_take && lx_req.op == LX_READ;
    pool_write     = lx_take && lx_req.op == LX_WRITE;
    pool_free      = lx_take && lx_req.op == LX_REMOVE;
    pool_link_read = lx_take && lx_req.op == LX_CREATE && pool_avail;
    pool_alloc     = lx_state_q == LS_ALLOC;
    pool_level     = lx_req.level;
    pool_wrec      = lx_take ? lx_req.rec : lx_held_q.rec;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lx_state_q     <= LS_IDLE;
      lx_rsp_valid_q <= 1'b0;
    end else begin
      lx_rsp_valid_q <= (lx_take && !pool_link_read) || pool_alloc;
      unique case (lx_state_q)
        LS_IDLE:  if (pool_link_read) lx_state_q <= LS_LINK;
        LS_LINK:  lx_state_q <= LS_ALLOC;
        default:  lx_state_q <= LS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!book_rst_n) begin
      dir_valid_q <= '0;
    end else begin
      if (pool_alloc) begin
        dir_valid_q[pool_alloc_level[$clog2(NumIds)-1:0]] <= 1'b1;
      end
      if (pool_free) begin
        dir_valid_q[lx_req.level[$clog2(NumIds)-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lx_take) begin
      lx_held_q      <= lx_req;
      lx_rsp_ok_q    <= lx_req.op != LX_CREATE;
      lx_rsp_full_q  <= lx_req.op == LX_CREATE;
      lx_rsp_level_q <= lx_req.level;
    end
    if (pool_alloc) begin
      dir_key_q[pool_alloc_level[$clog2(NumIds)-1:0]] <= lx_held_q.key;
      lx_rsp_ok_q    <= 1'b1;
      lx_rsp_full_q  <= 1'b0;
      lx_rsp_level_q <= pool_alloc_level;
    end
  end

  always_comb begin
    lx_rsp_out       = '0;
    lx_rsp_out.ok    = lx_rsp_ok_q;
    lx_rsp_out.full  = lx_rsp_full_q;
    lx_rsp_out.level = lx_rsp_level_q;
    lx_rsp_out.rec   = pool_rec;
  end

  // Pool contents
  handle_t    level_head   [NumIds];
  handle_t    level_tail   [NumIds];
  level_key_t level_key    [NumIds];
  qty_t       level_total  [NumIds];
  qty_t       level_display[NumIds];

  always_comb begin
    for (int l = 0; l < NumIds; l++) begin
      level_head[l] = u_pool.u_head_ram.g_flops.mem_q[l];
      level_tail[l] = u_pool.u_tail_ram.g_flops.mem_q[l];
      {level_key[l], level_total[l], level_display[l]} = u_pool.u_body_ram.g_flops.mem_q[l];
    end
  end

  // Walk stand-ins
  // The entry on offer is worked out from the directory and the pool in every cycle, so it is
  // exact when popped. It is the best level of the side behind the last one popped. Stream 0 is
  // the sweep's walk and stream 1 hands an instrument kill its levels, bids then asks, as the
  // command engine does.
  logic                     walk_on_q;
  logic                     walk_done_q;
  logic                     walk_offer_q;
  side_e                    stream_side     [2];
  logic                     stream_popped_q [2];
  slot_t                    stream_slot_q   [2];
  walk_level_t              stream_entry    [2];
  logic                     stream_pop      [2];
  logic      [NumWalks-1:0] walk_start;
  walk_req_t                walk_req        [NumWalks];
  logic      [NumWalks-1:0] walk_valid;
  logic      [NumWalks-1:0] walk_ready;
  logic      [NumWalks-1:0] walk_stop;
  walk_level_t              walk_entry      [NumWalks];
  logic                     walk_pop;
  side_e                    walk_side_q;

  logic        unlink_kill;
  logic        unlink_done;
  logic        kill_on_q;
  logic [1:0]  kill_phase_q;
  logic        kill_offer;
  logic        kill_level_valid;
  logic        kill_level_ready;
  logic        kill_end;
  walk_level_t kill_entry;

  assign stream_side[0] = walk_side_q;
  assign stream_side[1] = kill_phase_q == 2'd0 ? SIDE_BUY : SIDE_SELL;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      logic found;
      found = 1'b0;
      stream_entry[w] = '0;
      stream_entry[w].last = 1'b1;
      for (int l = 0; l < NumIds; l++) begin
        logic behind;
        logic better;
        slot_t slot;
        slot   = dir_key_q[l].slot;
        behind = !stream_popped_q[w] || (stream_side[w] == SIDE_SELL ?
            slot > stream_slot_q[w] : slot < stream_slot_q[w]);
        better = !found || (stream_side[w] == SIDE_SELL ? slot < stream_entry[w].slot :
            slot > stream_entry[w].slot);
        if (dir_valid_q[l] && dir_key_q[l].side == stream_side[w] && behind && better) begin
          found                 = 1'b1;
          stream_entry[w].last  = 1'b0;
          stream_entry[w].slot  = slot;
          stream_entry[w].price = price_t'(slot);
          stream_entry[w].level = level_id_t'(l);
          stream_entry[w].rec   = '{
              key: level_key[l],
              total_qty: level_total[l],
              display_qty: level_display[l],
              tail: level_tail[l],
              head: level_head[l]
          };
        end
      end
    end
  end

  // Sweep walk
  assign walk_entry[0] = stream_entry[0];
  assign walk_entry[1] = '0;
  assign walk_valid[0] = walk_on_q && !walk_done_q && walk_offer_q && lx_state_q == LS_IDLE;
  assign walk_valid[1] = 1'b0;
  assign walk_pop      = walk_valid[0] && walk_ready[0];
  assign stream_pop[0] = walk_pop;

  // Kill levels
  // A side's last entry is popped without the bulk engine, which sees only real levels, and
  // the end is held until the unlink is done.
  assign kill_entry       = stream_entry[1];
  assign kill_offer       = kill_on_q && kill_phase_q != 2'd2 && walk_offer_q &&
      lx_state_q == LS_IDLE;
  assign kill_level_valid = kill_offer && !kill_entry.last;
  assign kill_end         = kill_on_q && kill_phase_q == 2'd2;
  assign stream_pop[1]    = kill_offer && (kill_entry.last || kill_level_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_on_q    <= 1'b0;
      walk_done_q  <= 1'b0;
      walk_offer_q <= 1'b0;
      kill_on_q    <= 1'b0;
      kill_phase_q <= 2'd0;
    end else begin
      walk_offer_q <= (walk_offer_q || walk_offer_i) && !walk_pop && !stream_pop[1];
      if (walk_start[0]) begin
        walk_on_q   <= 1'b1;
        walk_done_q <= 1'b0;
      end else if (walk_stop[0]) begin
        walk_on_q <= 1'b0;
      end else if (walk_pop && walk_entry[0].last) begin
        walk_done_q <= 1'b1;
      end
      if (unlink_kill) begin
        kill_on_q    <= 1'b1;
        kill_phase_q <= 2'd0;
      end else if (unlink_done) begin
        kill_on_q <= 1'b0;
      end else if (stream_pop[1] && kill_entry.last) begin
        kill_phase_q <= kill_phase_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_start[0]) begin
      walk_side_q <= walk_req[0].side;
    end
    for (int w = 0; w < 2; w++) begin
      if ((w == 0 && walk_start[0]) || (w == 1 && (unlink_kill || (stream_pop[1] &&
          kill_entry.last)))) begin
        stream_popped_q[w] <= 1'b0;
      end else if (stream_pop[w]) begin
        stream_popped_q[w] <= 1'b1;
        stream_slot_q[w]   <= stream_entry[w].slot;
      end
    end
  end

  // Shadow of the extension records, kept from the store's request port
  logic                  store_take;
  logic [NumHandles-1:0] ext_q;

  assign store_take = store_req_valid && store_req_ready;

  always_ff @(posedge clk_i) begin
    if (!book_rst_n) begin
      ext_q <= '0;
    end else if (store_take && store_req.op == STORE_ALLOC_EXT) begin
      ext_q[free_head[IndexW-1:0]] <= 1'b1;
    end else if (store_take && store_req.op == STORE_ALLOC) begin
      ext_q[free_head[IndexW-1:0]] <= 1'b0;
    end
  end

  // Free handles as the store holds them
  // Never-used handles sit above the bump pointer, then come the prefetch FIFO and the list
  // threaded through the next links.
  handle_t               next_link[NumHandles];
  handle_t               prev_link[NumHandles];
  order_body_t           body     [NumHandles];
  logic [NumHandles-1:0] free_mask;

  always_comb begin
    for (int h = 0; h < NumHandles; h++) begin
      next_link[h] = u_store.u_next.g_flops.mem_q[h];
      prev_link[h] = u_store.u_prev.g_flops.mem_q[h];
      body[h]      = u_store.u_body.g_flops.mem_q[h];
    end
  end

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

  // Engines
  logic       rest_start, rest_busy, rest_done, rest_cancel, rest_kick;
  reason_e    rest_reason;
  logic       rest_emit, rest_map_push, rest_map_capture, rest_store_push, rest_store_capture;
  logic       rest_lx_push, rest_lx_capture;
  outcome_t   rest_oc;
  map_req_t   rest_map_req;
  store_req_t rest_store_req;
  lx_req_t    rest_lx_req;
  logic       rest_found;
  level_id_t  rest_level;
  level_key_t rest_key;
  map_key_t   rest_order_key;
  qty_t       quantity;
  qty_t       display;

  // The order path holds these for the whole rest
  logic       rest_iceberg, rest_iceberg_q;
  handle_t    rest_handle, rest_handle_q;
  qty_t       rest_quantity_q, rest_display_q;
  logic       rest_found_q;
  level_id_t  rest_level_q;
  level_key_t rest_key_q;
  map_key_t   rest_order_key_q;

  assign quantity = qty_t'(quantity_i);
  assign display  = qty_t'(display_i);

  always_ff @(posedge clk_i) begin
    if (rest_start) begin
      rest_iceberg_q   <= iceberg_i;
      rest_handle_q    <= free_head;
      rest_quantity_q  <= quantity;
      rest_display_q   <= display;
      rest_found_q     <= rest_found;
      rest_level_q     <= rest_level;
      rest_key_q       <= rest_key;
      rest_order_key_q <= rest_order_key;
    end
  end

  assign rest_iceberg = rest_start ? iceberg_i : rest_iceberg_q;
  assign rest_handle  = rest_start ? free_head : rest_handle_q;

  ame_match_rest #(
      .FeatIceberg(FeatIceberg)
  ) u_rest (
      .clk_i,
      .rst_ni,
      .start_i        (rest_start),
      .keep_handle_i  (1'b0),
      .extension_i    ('0),
      .iceberg_i      (rest_iceberg),
      .more_i         (1'b0),
      .display_i      (rest_start ? display : rest_display_q),
      .order_key_i    (rest_start ? rest_order_key : rest_order_key_q),
      .own_key_i      (rest_start ? rest_key : rest_key_q),
      .handle_i       (rest_handle),
      .remaining_i    (rest_start ? quantity : rest_quantity_q),
      .own_found_i    (rest_start ? rest_found : rest_found_q),
      .own_level_i    (rest_start ? rest_level : rest_level_q),
      .order_oc_i     ('0),
      .busy_o         (rest_busy),
      .done_o         (rest_done),
      .cancel_o       (rest_cancel),
      .reason_o       (rest_reason),
      .kick_o         (rest_kick),
      .out_free_i     (out_free_i),
      .emit_o         (rest_emit),
      .emit_oc_o      (rest_oc),
      .map_ready_i    (map_ready),
      .map_got_i      (map_got[0]),
      .map_status_i   (map_rsp[0].status),
      .map_push_o     (rest_map_push),
      .map_capture_o  (rest_map_capture),
      .map_req_o      (rest_map_req),
      .store_ready_i  (store_ready),
      .store_got_i    (store_got[0]),
      .store_handle_i (store_rsp[0].handle),
      .store_push_o   (rest_store_push),
      .store_capture_o(rest_store_capture),
      .store_req_o    (rest_store_req),
      .lx_ready_i     (lx_ready),
      .lx_got_i       (lx_got[0]),
      .lx_rsp_i       (lx_rsp[0]),
      .lx_push_o      (rest_lx_push),
      .lx_capture_o   (rest_lx_capture),
      .lx_req_o       (rest_lx_req)
  );

  logic       unlink_cancel, unlink_mass, unlink_busy;
  logic       unlink_emit, unlink_map_push, unlink_store_push, unlink_store_capture;
  logic       unlink_lx_push, unlink_lx_capture;
  map_req_t   unlink_map_req;
  store_req_t unlink_store_req;
  lx_req_t    unlink_lx_req;
  order_msg_t unlink_msg, unlink_msg_q;
  logic       unlink_event, unlink_event_q;
  logic       unlink_start;

  // The message and the event flag are held for the whole unlink
  always_comb begin
    unlink_msg                 = unlink_msg_q;
    unlink_event               = unlink_event_q;
    if (unlink_start) begin
      unlink_msg                 = '0;
      unlink_msg.mc_instr_filter = instr_filter_i;
      unlink_msg.mc_side_filter  = side_filter_i;
      unlink_msg.side            = side_i;
      unlink_msg.instrument      = {7'd0, slot_i[0]};
      unlink_event               = is_event_i;
    end
  end

  always_ff @(posedge clk_i) begin
    unlink_msg_q   <= unlink_msg;
    unlink_event_q <= unlink_event;
  end

  if (WithUnlink) begin : g_unlink
    // Outputs that only the replace path and the reports read
    // verilator lint_off UNUSEDSIGNAL
    logic       hold, missing, iceberg, done_unknown, done_session, tc_read_valid;
    handle_t    order, extension;
    qty_t       open_qty, shown;
    level_key_t order_key;
    outcome_t   emit_oc;
    instr_t     tc_read_instr;
    // verilator lint_on UNUSEDSIGNAL

    ame_match_unlink #(
        .FeatIceberg(FeatIceberg)
    ) u_unlink (
        .clk_i,
        .rst_ni,
        .cancel_i       (unlink_cancel),
        .replace_i      (1'b0),
        .replace_go_i   (1'b0),
        .replace_keep_i (1'b0),
        .replace_drop_i (1'b0),
        .replace_more_i (1'b0),
        .replace_price_i('0),
        .hold_o         (hold),
        .missing_o      (missing),
        .order_o        (order),
        .open_qty_o     (open_qty),
        .iceberg_o      (iceberg),
        .display_o      (shown),
        .extension_o    (extension),
        .order_key_o    (order_key),
        .full_i         (1'b0),
        .full_handle_i  ('0),
        .kill_i         (unlink_kill),
        .kill_level_valid_i(kill_level_valid),
        .kill_level_ready_o(kill_level_ready),
        .kill_level_i   (kill_entry),
        .kill_end_i     (kill_end),
        .mass_i         (unlink_mass),
        .mass_session_i (session_i),
        .mass_reason_i  (RSN_NONE),
        .is_event_i     (unlink_event),
        .msg_i          (unlink_msg),
        .busy_o         (unlink_busy),
        .done_o         (unlink_done),
        .done_unknown_o (done_unknown),
        .done_session_o (done_session),
        .out_free_i     (out_free_i),
        .emit_o         (unlink_emit),
        .emit_oc_o      (emit_oc),
        .tc_read_valid_o(tc_read_valid),
        .tc_read_instr_o(tc_read_instr),
        .tc_base_i      ('0),
        .map_ready_i    (map_ready),
        .map_got_i      (map_got[0]),
        .map_rsp_i      (map_rsp[0]),
        .map_push_o     (unlink_map_push),
        .map_req_o      (unlink_map_req),
        .store_ready_i  (store_ready),
        .store_push_i   (store_push),
        .store_rsp_valid_i(store_rsp_valid),
        .store_rsp_raw_i(store_rsp_raw),
        .store_got_i    (store_got[0]),
        .store_rsp_i    (store_rsp[0]),
        .store_push_o   (unlink_store_push),
        .store_capture_o(unlink_store_capture),
        .store_req_o    (unlink_store_req),
        .lx_ready_i     (lx_ready),
        .lx_push_i      (lx_push),
        .lx_rsp_valid_i (lx_rsp_valid_q),
        .lx_rsp_raw_i   (lx_rsp_out),
        .lx_got_i       (lx_got[0]),
        .lx_rec_i       (lx_rsp[0].rec),
        .lx_push_o      (unlink_lx_push),
        .lx_capture_o   (unlink_lx_capture),
        .lx_req_o       (unlink_lx_req)
    );
  end else begin : g_no_unlink
    assign unlink_busy          = 1'b0;
    assign unlink_done          = 1'b0;
    assign unlink_emit          = 1'b0;
    assign unlink_map_push      = 1'b0;
    assign unlink_map_req       = '0;
    assign unlink_store_push    = 1'b0;
    assign unlink_store_capture = 1'b0;
    assign unlink_store_req     = '0;
    assign unlink_lx_push       = 1'b0;
    assign unlink_lx_capture    = 1'b0;
    assign unlink_lx_req        = '0;
    assign kill_level_ready     = 1'b0;
  end

  logic       sweep_start, sweep_busy, sweep_done;
  logic       sweep_map_push, sweep_store_push, sweep_lx_push;
  logic [1:0] sweep_store_capture;
  map_req_t   sweep_map_req;
  store_req_t sweep_store_req;
  lx_req_t    sweep_lx_req;
  sweep_req_t sweep_req;
  logic [7:0] stp_table_q[NumPorts];

  always_comb begin
    sweep_req            = '0;
    sweep_req.market     = market_i;
    sweep_req.fok        = fok_i;
    sweep_req.side       = side_i;
    sweep_req.limit      = price_t'(limit_i);
    sweep_req.quantity   = quantity;
    sweep_req.stp_group  = stp_group_i;
    sweep_req.stp_action = stp_action_i;
  end

  if (WithSweep) begin : g_sweep
    // The sweep's result and records go to the order path and the reports
    // verilator lint_off UNUSEDSIGNAL
    logic       emit;
    outcome_t   emit_oc;
    sweep_rsp_t rsp;
    // verilator lint_on UNUSEDSIGNAL

    ame_match_sweep #(
        .FeatAuction(1'b0),
        .FeatIceberg(FeatIceberg),
        .FeatStp    (FeatStp)
    ) u_sweep (
        .clk_i,
        .rst_ni,
        .start_i        (sweep_start),
        .req_i          (sweep_req),
        .base_i         ('0),
        .fill_oc_i      ('0),
        .stop_reason_i  (RSN_NONE),
        .breach_reason_i(RSN_NONE),
        .stp_group_i    (stp_table_q),
        .busy_o         (sweep_busy),
        .done_o         (sweep_done),
        .rsp_o          (rsp),
        .out_free_i     (out_free_i),
        .emit_o         (emit),
        .emit_oc_o      (emit_oc),
        .map_ready_i    (map_ready),
        .map_push_o     (sweep_map_push),
        .map_req_o      (sweep_map_req),
        .store_ready_i  (store_ready),
        .store_got_i    (store_got),
        .store_pending_i(store_pending),
        .store_rsp_i    (store_rsp),
        .store_push_o   (sweep_store_push),
        .store_capture_o(sweep_store_capture),
        .store_req_o    (sweep_store_req),
        .lx_ready_i     (lx_ready),
        .lx_push_o      (sweep_lx_push),
        .lx_req_o       (sweep_lx_req),
        .walk_start_o   (walk_start),
        .walk_req_o     (walk_req),
        .walk_valid_i   (walk_valid),
        .walk_ready_o   (walk_ready),
        .walk_i         (walk_entry),
        .walk_stop_o    (walk_stop)
    );
  end else begin : g_no_sweep
    assign sweep_busy          = 1'b0;
    assign sweep_done          = 1'b0;
    assign sweep_map_push      = 1'b0;
    assign sweep_map_req       = '0;
    assign sweep_store_push    = 1'b0;
    assign sweep_store_capture = '0;
    assign sweep_store_req     = '0;
    assign sweep_lx_push       = 1'b0;
    assign sweep_lx_req        = '0;
    assign walk_start          = '0;
    assign walk_req[0]         = '0;
    assign walk_req[1]         = '0;
    assign walk_ready          = '0;
    assign walk_stop           = '0;
  end

  // Request control
  // The starts below assume only what the units upstream guarantee, each named by its check:
  //   one back-end engine at a time (EnginesApart and OneStorePusher in ame_match)
  //   the rest starts idle with both request channels ready (StartWhenIdle_A, StartWhenReady_A)
  //   the rest's handle is the store's free head once every allocate and free is answered, and
  //     one free handle exists, two for an iceberg (free_quiet and handle_free in the order path,
  //     which cancels with STORE_FULL otherwise)
  //   the unlink starts idle and one way at a time (StartWhenIdle, StartWhenIdle_Bulk, OneStart)
  //   the sweep starts idle (StartWhenIdle_A of ame_match_sweep)
  //   a cancel names the main record of a resting order, as the map hands it over
  //   a kill is handed every level of the instrument, bids then asks, and its end once both
  //     walks are done (CM_KILL_POP and CM_KILL_WAIT of ame_match_cmd)
  //   the walks keep the level-stream rules of the specification
  // Beyond these, every start waits for idle channels, so the own-level find and the picked
  // handle are exact, quantities stay below 2**QtyW, and no replace or uncross is driven.
  logic quiet;
  logic pick_ok;
  op_e  op;
  logic cancel_push;

  assign op = op_e'(op_i);
  assign quiet = started_q && init_done && !rest_busy && !unlink_busy && !sweep_busy &&
      map_idle && store_idle && lx_idle && lx_state_q == LS_IDLE && !u_store.head_pending_q;
  assign pick_ok = 32'(pick_i) < NumHandles && !free_mask[pick_i[IndexW-1:0]] &&
      !ext_q[pick_i[IndexW-1:0]];

  // Operations started, of which a preloaded book takes at most MaxOps
  logic [3:0] ops_q;
  logic       op_room;
  logic       any_start;

  assign op_room = MaxOps == 0 || 32'(ops_q) < MaxOps;
  assign any_start = rest_start || unlink_start || sweep_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ops_q <= '0;
    end else if (any_start && ops_q != '1) begin
      ops_q <= ops_q + 4'd1;
    end
  end

  assign rest_start = quiet && op_room && go_i && op == OP_REST && quantity != '0 &&
      (iceberg_i ? display != '0 && free_two : free_avail);
  assign unlink_cancel = WithUnlink && quiet && op_room && go_i && op == OP_CANCEL && pick_ok;
  assign unlink_kill = WithUnlink && quiet && op_room && go_i && op == OP_KILL;
  assign unlink_mass = WithUnlink && quiet && op_room && go_i && op == OP_MASS;
  assign sweep_start = WithSweep && quiet && op_room && go_i && op == OP_SWEEP && quantity != '0;
  assign cancel_push = unlink_cancel;
  assign unlink_start = unlink_cancel || unlink_kill || unlink_mass;

  always_comb begin
    rest_key            = '0;
    rest_key.side       = side_i;
    rest_key.slot       = slot_i;
    rest_order_key      = '0;
    rest_order_key.session = session_i;
    rest_found          = 1'b0;
    rest_level          = '0;
    for (int l = 0; l < NumIds; l++) begin
      if (dir_valid_q[l] && dir_key_q[l] == rest_key) begin
        rest_found = 1'b1;
        rest_level = level_id_t'(l);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cancel_push) begin
      cancel_handle_q <= pick_i;
    end
    if (quiet) begin
      stp_table_q <= stp_table_i;
    end
  end

  // Channel sharing as in the match engine
  assign map_push = sweep_map_push || unlink_map_push || rest_map_push || cancel_push;
  assign map_capture = {1'b0, rest_map_capture || cancel_push};
  assign map_push_req = sweep_map_push ? sweep_map_req : unlink_map_push ? unlink_map_req :
      rest_map_push ? rest_map_req : '{op: MAP_DELETE_KEY, key: '0, handle: '0};
  assign store_push = sweep_store_push || unlink_store_push || rest_store_push;
  assign store_capture = sweep_store_capture | {1'b0, unlink_store_capture} |
      {1'b0, rest_store_capture};
  assign store_push_req = sweep_store_push ? sweep_store_req : unlink_store_push ?
      unlink_store_req : rest_store_req;
  assign lx_push = sweep_lx_push || unlink_lx_push || rest_lx_push;
  assign lx_capture = {1'b0, unlink_lx_capture || rest_lx_capture};
  assign lx_push_req = sweep_lx_push ? sweep_lx_req : unlink_lx_push ? unlink_lx_req :
      rest_lx_req;

  // List properties on the RAM contents
  logic book_ok;
  logic book_local_ok;

  ame_book_list_props #(
      .NumHandles(NumHandles),
      .NumIds    (NumIds)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .quiet_i     (quiet && ops_q != '0),
      .next_i      (next_link),
      .prev_i      (prev_link),
      .body_i      (body),
      .ext_i       (ext_q),
      .free_i      (free_mask),
      .level_live_i(dir_valid_q),
      .head_i      (level_head),
      .tail_i      (level_tail),
      .total_i     (level_total),
      .display_i   (level_display),
      .ok_o        (book_ok),
      .local_ok_o  (book_local_ok)
  );

  // Preloaded book
  // Without the reset the store and pool start from any state, which we narrow to a settled book
  // that the list properties accept. Every handle below the store's bump pointer is live, every
  // other one has never been used, and the same holds for the pool's level ids. The ownership
  // words and their summary bits agree with the bodies, as the store keeps them. Level 0 holds
  // the handles below split_i and level 1 the rest of the live ones, each in handle order, which
  // keeps the first links concrete enough for the solver. An iceberg's extension takes the handle
  // right after its main record and is skipped by the links.
`ifdef FORMAL
  if (Preload) begin : g_preload
    logic [63:0] owned[NumPorts];

    always_comb begin
      for (int s = 0; s < NumPorts; s++) begin
        owned[s] = '0;
        for (int h = 0; h < NumHandles; h++) begin
          owned[s][h] = 32'(h) < 32'(u_store.bump_q) && !ext_q[h] && 32'(body[h].session) == s;
        end
      end
    end

    always_comb begin
      if (!started_q) begin
        // Store settled
        assume (!u_store.u_init.busy_q);
        assume (!u_store.s1_valid_q && !u_store.s2_valid_q && !u_store.head_pending_q);
        assume (u_store.list_count_q == '0 && u_store.prefetch_level == '0);
        assume (u_store.u_prefetch.g_flops.wr_ptr_q == '0);
        assume (u_store.u_prefetch.g_flops.rd_ptr_q == '0);
        assume (32'(u_store.bump_q) <= NumHandles && u_store.live_count_q == u_store.bump_q);
        for (int s = 0; s < NumPorts; s++) begin
          assume (u_store.u_own.g_flops.mem_q[s] == owned[s]);
          assume (u_store.summary_q[s] == (owned[s] != '0));
        end

        // Pool settled, with the directory holding the key of every live level
        assume (!u_pool.link_pending_q && u_pool.fifo_count_q == '0);
        assume (32'(u_pool.bump_q) <= NumIds);
        for (int l = 0; l < NumIds; l++) begin
          assume (dir_valid_q[l] == (32'(l) < 32'(u_pool.bump_q)));
          assume (!dir_valid_q[l] || (dir_key_q[l] == level_key[l] &&
                  dir_key_q[l].instrument == '0));
          for (int m = 0; m < l; m++) begin
            assume (!(dir_valid_q[l] && dir_valid_q[m] && dir_key_q[l] == dir_key_q[m]));
          end
        end

        // Orders as the rest engine writes them
        for (int h = 0; h < NumHandles; h++) begin
          if (32'(h) < 32'(u_store.bump_q) && !ext_q[h]) begin
            assume (body[h].kind inside {KIND_PLAIN, KIND_ICEBERG_MAIN});
            assume (body[h].display_qty != '0 && body[h].display_qty < qty_t'(2 ** QtyW));
          end
          if (32'(h) < 32'(u_store.bump_q) && ext_q[h]) begin
            assume (iceberg_ext_t'(body[h]).hidden_qty < qty_t'(2 ** QtyW));
            assume (iceberg_ext_t'(body[h]).display_low != '0 &&
                    prev_link[h][ExtDisplayHighW-1:0] == '0);
          end
        end

        // Levels in handle order
        assume (32'(split_i) <= 32'(u_store.bump_q));
        assume (32'(u_pool.bump_q) == (32'(u_store.bump_q) > 32'(split_i) ? 2 :
                                       (split_i != '0 ? 1 : 0)));
        assume (split_i != '0 || u_store.bump_q == '0);
        assume (!ext_q[0] && !ext_q[split_i[IndexW-1:0]]);
        for (int h = 0; h < NumHandles; h++) begin
          if (32'(h) < 32'(u_store.bump_q)) begin
            if (ext_q[h]) begin
              assume (32'(extension_level(next_link[h])) == (32'(h) < 32'(split_i) ? 0 : 1));
            end else if (body[h].kind == KIND_ICEBERG_MAIN) begin
              assume (32'(body_extension(body[h])) == h + 1);
              assume (32'(h) + 1 < 32'(u_store.bump_q) && ext_q[(h+1)%NumHandles]);
              if (32'(h) + 2 < 32'(u_store.bump_q) && 32'(h) + 2 != 32'(split_i)) begin
                assume (32'(next_link[h]) == h + 2);
              end
            end else begin
              assume (32'(body[h].level) == (32'(h) < 32'(split_i) ? 0 : 1));
              if (32'(h) + 1 < 32'(u_store.bump_q) && 32'(h) + 1 != 32'(split_i)) begin
                assume (32'(next_link[h]) == h + 1);
              end
            end
          end
        end
        assume (level_head[0] == '0);
        assume (32'(level_head[1]) == 32'(split_i));

        // The book itself
        assume (book_ok && book_local_ok);
      end
    end
  end
`endif

  // Harness checks and reach
  // Level requests name a live level, and a create never repeats a key.
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (started_q) begin
      if (lx_take && lx_req.op inside {LX_READ, LX_WRITE, LX_REMOVE}) begin
        assert (32'(lx_req.level) < NumIds && dir_valid_q[lx_req.level[$clog2(NumIds)-1:0]]);
      end
      if (lx_take) begin
        assert (lx_req.op inside {LX_READ, LX_WRITE, LX_REMOVE, LX_CREATE});
      end
      if (pool_alloc) begin
        for (int l = 0; l < NumIds; l++) begin
          assert (!(dir_valid_q[l] && dir_key_q[l] == lx_held_q.key));
        end
      end
    end
  end

  logic unlink_head, unlink_middle, unlink_tail, refresh_tail, refresh_place, fill_head;
  logic rest_existing, rest_iceberg_existing;

  // The unlink's level write moves the head or the tail, a middle order has its neighbour's next
  // link written. The pool still holds the old record when the write is pushed.
  logic [$clog2(NumIds)-1:0] unlink_id;

  assign unlink_id = unlink_lx_req.level[$clog2(NumIds)-1:0];
  assign unlink_head = unlink_lx_push && unlink_lx_req.op == LX_WRITE &&
      unlink_lx_req.rec.head != level_head[unlink_id];
  assign unlink_tail = unlink_lx_push && unlink_lx_req.op == LX_WRITE &&
      unlink_lx_req.rec.tail != level_tail[unlink_id];
  assign unlink_middle = unlink_store_push && unlink_store_req.op == STORE_WRITE &&
      unlink_store_req.we_next;

  // A refresh writes the extension's body, and one to the tail links the old tail to the iceberg
  // in the same pair write
  assign refresh_tail = sweep_store_push && sweep_store_req.op == STORE_WRITE_PAIR;
  logic ext_write, tail_linked_q;

  assign ext_write = sweep_store_push && sweep_store_req.op == STORE_WRITE &&
      sweep_store_req.we_body && ext_q[sweep_store_req.handle[IndexW-1:0]];
  assign refresh_place = ext_write && !tail_linked_q;

  always_ff @(posedge clk_i) begin
    if (sweep_start || ext_write) begin
      tail_linked_q <= 1'b0;
    end else if (refresh_tail) begin
      tail_linked_q <= 1'b1;
    end
  end
  assign fill_head = sweep_store_push && sweep_store_req.op == STORE_FREE;

  assign rest_existing = rest_lx_push && rest_lx_req.op == LX_READ;
  assign rest_iceberg_existing = rest_existing && rest_iceberg;

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      cover (unlink_head);
      cover (unlink_middle);
      cover (unlink_tail);
      cover (refresh_tail);
      cover (refresh_place);
      cover (fill_head);
      cover (rest_existing);
      cover (rest_iceberg_existing);
      cover (kill_level_valid && kill_level_ready);
      cover (kill_end && unlink_done);
    end
  end
`endif

endmodule
