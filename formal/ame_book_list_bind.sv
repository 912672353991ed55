// Level-list checks in every simulation of the book engine
// The order path counts as busy until its message is done, because a replaced order that lost
// its place holds its handles off every list until it rests again.
bind ame_book ame_book_list_check u_list_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .quiet_i           (u_match.store_idle && u_match.lx_idle && !u_match.order_busy &&
                        !u_match.sweep_busy && !u_match.rest_busy && !u_match.unlink_busy &&
                        !u_match.unx_busy && !u_match.replace_busy),
    .store_take_i      (u_order_store.req_valid_i && u_order_store.req_ready_o),
    .store_op_i        (u_order_store.req_i.op),
    .store_handle_i    (u_order_store.req_i.handle),
    .free_head_i       (u_order_store.free_head_o),
    .next_we_i         (u_order_store.u_next.req_i && u_order_store.u_next.we_i),
    .next_addr_i       (handle_t'(u_order_store.u_next.addr_i)),
    .next_wdata_i      (u_order_store.u_next.wdata_i),
    .prev_we_i         (u_order_store.u_prev.req_i && u_order_store.u_prev.we_i),
    .prev_addr_i       (handle_t'(u_order_store.u_prev.addr_i)),
    .prev_wdata_i      (u_order_store.u_prev.wdata_i),
    .body_we_i         (u_order_store.u_body.req_i && u_order_store.u_body.we_i),
    .body_addr_i       (handle_t'(u_order_store.u_body.addr_i)),
    .body_wdata_i      (u_order_store.u_body.wdata_i),
    .pool_alloc_i      (u_level_index.u_pool.alloc_i),
    .pool_alloc_level_i(u_level_index.u_pool.alloc_level_o),
    .pool_free_i       (u_level_index.u_pool.free_i),
    .pool_level_i      (u_level_index.u_pool.level_i),
    .head_we_i         (u_level_index.u_pool.u_head_ram.req_i && u_level_index.u_pool.u_head_ram.we_i),
    .head_addr_i       (level_id_t'(u_level_index.u_pool.u_head_ram.addr_i)),
    .head_wdata_i      (u_level_index.u_pool.u_head_ram.wdata_i),
    .rec_we_i          (u_level_index.u_pool.u_tail_ram.req_i && u_level_index.u_pool.u_tail_ram.we_i),
    .rec_addr_i        (level_id_t'(u_level_index.u_pool.u_tail_ram.addr_i)),
    .tail_wdata_i      (u_level_index.u_pool.u_tail_ram.wdata_i),
    .total_wdata_i     (u_level_index.u_pool.rec_i.total_qty),
    .display_wdata_i   (u_level_index.u_pool.rec_i.display_qty)
);
