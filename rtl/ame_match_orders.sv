// Order path of the book engine: the order engine and the sweep, rest, replace and unlink engines
// that it drives. Cancels, mass cancels and kills go straight to the unlink engine.
//
// The order engine takes a new order or a replace from the request control with the front stage's
// results, and hands it on to a sweep, a rest or the replace engine. A new order's walk over the
// opposite side is started as soon as its instrument and side are known, so the first level is
// queued by the time the entry checks pass. Each engine's channel requests and outcomes go out on
// its own entry of our request arrays.

`include "ame_assert.svh"

module ame_match_orders
  import ame_pkg::*;
#(
    parameter bit FeatAuction = DefFeatAuction,
    parameter bit FeatIceberg = DefFeatIceberg,
    parameter bit FeatStp     = DefFeatStp
) (
    input logic clk_i,
    input logic rst_ni,

    // Request control
    input  logic              start_i,
    // Only a few fields of the message are read
    // verilator lint_off UNUSEDSIGNAL
    input  order_msg_t        msg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  session_t          session_i,
    input  logic        [7:0] stp_group_i    [NumPorts],
    input  stp_action_e       stp_action_i,
    input  logic              is_event_i,
    output logic              busy_o,
    output logic              done_o,
    output logic              kick_o,
    input  logic              cancel_i,
    input  logic              mass_i,
    input  session_t          mass_session_i,
    input  reason_e           mass_reason_i,
    output logic              unlink_done_o,
    output logic              unlink_unknown_o,
    output logic              unlink_session_o,
    output logic              sweep_busy_o,
    output logic              rest_busy_o,
    output logic              unlink_busy_o,
    output logic              replace_busy_o,

    // Front stage
    input  instr_rec_t front_rec_i,
    input  reason_e    front_reason_i,
    input  reason_e    front_late_reason_i,
    input  logic       front_match_i,
    input  logic       front_own_found_i,
    input  level_id_t  front_own_level_i,
    input  logic       front_dup_i,
    output logic       early_start_o,
    output logic       early_hold_o,
    output walk_req_t  early_walk_req_o,

    // Instrument record and top of book
    input  instr_rec_t tc_read_rec_i,
    input  logic       tc_halt_i,
    output logic       tc_last_valid_o,
    output instr_t     tc_last_instr_o,
    output price_t     tc_last_price_o,
    output logic       vi_enter_o,
    output logic       unlink_tc_read_valid_o,
    output instr_t     unlink_tc_read_instr_o,
    output instr_t     tob_instr_o,
    output side_e      tob_side_o,
    input  logic       tob_valid_i,
    input  slot_t      tob_slot_i,

    // Map, capture slot 0
    input  logic                       map_ready_i,
    input  logic                       map_got_i,
    input  map_rsp_t                   map_rsp_i,
    output logic     [PathEngines-1:0] path_map_push_o,
    output logic     [PathEngines-1:0] path_map_capture_o,
    output map_req_t                   path_map_req_o     [PathEngines],

    // Order store and free list
    input  logic                              free_quiet_i,
    input  logic                              free_avail_i,
    input  logic                              free_two_i,
    input  handle_t                           free_head_i,
    input  logic                              store_ready_i,
    input  logic                              store_idle_i,
    input  logic                              store_push_i,
    input  logic                              store_rsp_valid_i,
    input  store_rsp_t                        store_rsp_raw_i,
    input  logic       [            1:0]      store_pending_i,
    input  logic       [            1:0]      store_got_i,
    input  store_rsp_t                        store_rsp_i         [2],
    output logic       [PathEngines-1:0]      path_store_push_o,
    output logic       [PathEngines-1:0][1:0] path_store_capture_o,
    output store_req_t                        path_store_req_o    [PathEngines],

    // Level index, capture slot 0
    input  logic                           lx_ready_i,
    input  logic                           lx_flushed_i,
    input  logic                           lx_push_i,
    input  logic                           lx_rsp_valid_i,
    input  lx_rsp_t                        lx_rsp_raw_i,
    input  logic                           lx_got_i,
    input  lx_rsp_t                        lx_rsp_i,
    output logic    [PathEngines-1:0]      path_lx_push_o,
    output logic    [PathEngines-1:0][1:0] path_lx_capture_o,
    output lx_req_t                        path_lx_req_o    [PathEngines],

    input  logic                       out_free_i,
    output logic     [PathEngines-1:0] path_emit_o,
    output outcome_t                   path_emit_oc_o [PathEngines],

    // Walks of the sweep
    input  logic        [NumWalks-1:0] walk_valid_i,
    input  walk_level_t                walk_i             [NumWalks],
    output logic        [NumWalks-1:0] sweep_walk_start_o,
    output walk_req_t                  sweep_walk_req_o   [NumWalks],
    output logic        [NumWalks-1:0] sweep_walk_ready_o,
    output logic        [NumWalks-1:0] sweep_walk_stop_o,

    // Instrument kill
    input  logic        kill_i,
    input  logic        kill_level_valid_i,
    output logic        kill_level_ready_o,
    input  walk_level_t kill_level_i,
    input  logic        kill_end_i
);

  // Order
  map_key_t   order_key;
  level_key_t own_key;
  outcome_t   order_oc;
  qty_t       remaining;
  handle_t    handle;
  logic       own_found;
  level_id_t  own_level;
  price_t     base;
  logic       iceberg;
  qty_t       display;
  logic       rest_more;
  logic       early_hold_d;

  // Sweep
  logic       sweep_start, sweep_done, sweep_done_filled;
  sweep_req_t sweep_req;
  sweep_rsp_t sweep_rsp;
  reason_e    stop_reason, breach_reason;

  // Replace and the unlink engine's side of it
  logic replace_start, replace_check, replace_reject, replace_finish, replace_run;
  logic replace_match, replace_own_found, replace_iceberg, replace_release, replace_released;
  reason_e check_reason, check_late_reason, replace_reason;
  logic check_match;
  handle_t replace_handle, replace_extension;
  level_id_t replace_own_level;
  qty_t replace_display;
  logic unlink_replace, unlink_go, unlink_keep, unlink_drop, unlink_full, unlink_hold;
  logic unlink_missing, unlink_more;
  price_t unlink_price;
  handle_t unlink_order;
  qty_t unlink_open;
  logic unlink_iceberg;
  qty_t unlink_display;
  handle_t unlink_extension;
  level_key_t unlink_key;
  logic unlink_store_capture, unlink_lx_capture;

  // Rest
  logic rest_start, rest_keep, rest_done, rest_cancel, rest_kick;
  reason_e rest_reason;
  logic rest_store_capture, rest_lx_capture;

  ame_match_order #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg)
  ) u_order (
      .clk_i,
      .rst_ni,
      .start_i,
      .msg_i,
      .session_i,
      .stp_group_i      (stp_group_i[session_i]),
      .stp_action_i,
      .busy_o,
      .done_o,
      .kick_o,
      .front_rec_i,
      .front_reason_i,
      .front_late_reason_i,
      .front_match_i,
      .front_own_found_i,
      .front_own_level_i,
      .front_dup_i,
      .out_free_i,
      .emit_o           (path_emit_o[PathOrder]),
      .emit_oc_o        (path_emit_oc_o[PathOrder]),
      .order_key_o      (order_key),
      .own_key_o        (own_key),
      .order_oc_o       (order_oc),
      .remaining_o      (remaining),
      .handle_o         (handle),
      .own_found_o      (own_found),
      .own_level_o      (own_level),
      .base_o           (base),
      .sweep_req_o      (sweep_req),
      .stop_reason_o    (stop_reason),
      .breach_reason_o  (breach_reason),
      .map_ready_i,
      .map_push_o       (path_map_push_o[PathOrder]),
      .map_capture_o    (path_map_capture_o[PathOrder]),
      .map_req_o        (path_map_req_o[PathOrder]),
      .free_quiet_i,
      .lx_ready_i,
      .lx_flushed_i,
      .lx_push_o        (path_lx_push_o[PathOrder]),
      .lx_capture_o     (path_lx_capture_o[PathOrder]),
      .lx_req_o         (path_lx_req_o[PathOrder]),
      .free_avail_i,
      .free_two_i,
      .free_head_i,
      .iceberg_o        (iceberg),
      .display_o        (display),
      .tob_instr_o,
      .tob_side_o,
      .tob_valid_i,
      .tob_slot_i,
      .sweep_start_o    (sweep_start),
      .sweep_busy_i     (sweep_busy_o),
      .sweep_done_i     (sweep_done),
      .sweep_done_filled_i(sweep_done_filled),
      .sweep_rsp_i      (sweep_rsp),
      .replace_start_o    (replace_start),
      .replace_busy_i     (replace_busy_o),
      .replace_check_i    (replace_check),
      .check_reason_o     (check_reason),
      .check_late_reason_o(check_late_reason),
      .check_match_o      (check_match),
      .replace_reject_i   (replace_reject),
      .replace_reason_i   (replace_reason),
      .replace_finish_i   (replace_finish),
      .replace_run_i      (replace_run),
      .replace_match_i    (replace_match),
      .replace_handle_i   (replace_handle),
      .replace_own_found_i(replace_own_found),
      .replace_own_level_i(replace_own_level),
      .replace_iceberg_i  (replace_iceberg),
      .replace_display_i  (replace_display),
      .replace_release_o  (replace_release),
      .replace_released_i (replace_released),
      .rest_start_o     (rest_start),
      .rest_keep_o      (rest_keep),
      .rest_busy_i      (rest_busy_o),
      .rest_done_i      (rest_done),
      .rest_cancel_i    (rest_cancel),
      .rest_reason_i    (rest_reason),
      .rest_kick_i      (rest_kick),
      .tc_read_rec_i,
      .tc_halt_i,
      .tc_last_valid_o,
      .tc_last_instr_o,
      .tc_last_price_o,
      .vi_enter_o,
      .more_o           (rest_more)
  );

  // A new order starts the sweep's walk as soon as its instrument and side are known, so the
  // first level is queued by the time the entry checks pass. The sweep then keeps that walk, and
  // an order that never sweeps stops it when it ends.
  assign early_start_o = start_i && !is_event_i && msg_i.msg_type == MSG_NEW_ORDER;

  always_comb begin
    early_walk_req_o            = '0;
    early_walk_req_o.instrument = instr_t'(msg_i.instrument);
    early_walk_req_o.side       = msg_i.side == SIDE_BUY ? SIDE_SELL : SIDE_BUY;
    early_walk_req_o.base       = front_rec_i.base;
  end

  always_comb begin
    early_hold_d = early_hold_o;
    if (early_start_o) begin
      early_hold_d = 1'b1;
    end else if (sweep_start || done_o) begin
      early_hold_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_hold_o <= 1'b0;
    end else begin
      early_hold_o <= early_hold_d;
    end
  end

  ame_match_sweep #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg),
      .FeatStp(FeatStp)
  ) u_sweep (
      .clk_i,
      .rst_ni,
      .start_i        (sweep_start),
      .req_i          (sweep_req),
      .base_i         (base),
      .fill_oc_i      (order_oc),
      .stop_reason_i  (stop_reason),
      .breach_reason_i(breach_reason),
      .stp_group_i,
      .busy_o         (sweep_busy_o),
      .done_o         (sweep_done),
      .done_filled_o  (sweep_done_filled),
      .rsp_o          (sweep_rsp),
      .out_free_i,
      .emit_o         (path_emit_o[PathSweep]),
      .emit_oc_o      (path_emit_oc_o[PathSweep]),
      .map_ready_i,
      .map_push_o     (path_map_push_o[PathSweep]),
      .map_req_o      (path_map_req_o[PathSweep]),
      .store_ready_i,
      .store_got_i,
      .store_pending_i,
      .store_rsp_i,
      .store_push_o   (path_store_push_o[PathSweep]),
      .store_capture_o(path_store_capture_o[PathSweep]),
      .store_req_o    (path_store_req_o[PathSweep]),
      .lx_ready_i,
      .lx_push_o      (path_lx_push_o[PathSweep]),
      .lx_req_o       (path_lx_req_o[PathSweep]),
      .walk_start_o   (sweep_walk_start_o),
      .walk_req_o     (sweep_walk_req_o),
      .walk_valid_i,
      .walk_ready_o   (sweep_walk_ready_o),
      .walk_i,
      .walk_stop_o    (sweep_walk_stop_o)
  );

  ame_match_replace #(
      .FeatIceberg(FeatIceberg)
  ) u_replace (
      .clk_i,
      .rst_ni,
      .start_i            (replace_start),
      .session_i,
      .instrument_i       (instr_t'(msg_i.instrument)),
      .side_i             (msg_i.side),
      .clordid_i          (msg_i.clordid),
      .orig_clordid_i     (msg_i.orig_or_display),
      .quantity_i         (msg_i.quantity),
      .own_key_i          (own_key),
      .base_i             (tc_read_rec_i.base),
      .iceberg_shift_i    (tc_read_rec_i.iceberg_shift),
      .busy_o             (replace_busy_o),
      .check_o            (replace_check),
      .check_reason_i     (check_reason),
      .check_late_reason_i(check_late_reason),
      .check_match_i      (check_match),
      .reject_o           (replace_reject),
      .reason_o           (replace_reason),
      .finish_o           (replace_finish),
      .run_o              (replace_run),
      .match_o            (replace_match),
      .handle_o           (replace_handle),
      .own_found_o        (replace_own_found),
      .own_level_o        (replace_own_level),
      .iceberg_o          (replace_iceberg),
      .display_o          (replace_display),
      .extension_o        (replace_extension),
      .release_i          (replace_release),
      .released_o         (replace_released),
      .map_ready_i,
      .map_got_i,
      .map_status_i       (map_rsp_i.status),
      .map_push_o         (path_map_push_o[PathReplace]),
      .map_capture_o      (path_map_capture_o[PathReplace]),
      .map_req_o          (path_map_req_o[PathReplace]),
      .store_idle_i,
      .store_ready_i,
      .store_push_o       (path_store_push_o[PathReplace]),
      .store_req_o        (path_store_req_o[PathReplace]),
      .lx_ready_i,
      .lx_flushed_i,
      .lx_got_i,
      .lx_ok_i            (lx_rsp_i.ok),
      .lx_level_i         (lx_rsp_i.level),
      .lx_push_o          (path_lx_push_o[PathReplace]),
      .lx_capture_o       (path_lx_capture_o[PathReplace]),
      .lx_req_o           (path_lx_req_o[PathReplace]),
      .unlink_replace_o   (unlink_replace),
      .unlink_go_o        (unlink_go),
      .unlink_keep_o      (unlink_keep),
      .unlink_drop_o      (unlink_drop),
      .unlink_full_o      (unlink_full),
      .unlink_more_o      (unlink_more),
      .unlink_price_o     (unlink_price),
      .unlink_busy_i      (unlink_busy_o),
      .unlink_hold_i      (unlink_hold),
      .unlink_missing_i   (unlink_missing),
      .unlink_order_i     (unlink_order),
      .unlink_open_i      (unlink_open),
      .unlink_iceberg_i   (unlink_iceberg),
      .unlink_display_i   (unlink_display),
      .unlink_extension_i (unlink_extension),
      .unlink_key_i       (unlink_key)
  );

  ame_match_unlink #(
      .FeatIceberg(FeatIceberg)
  ) u_unlink (
      .clk_i,
      .rst_ni,
      .cancel_i,
      .replace_i      (unlink_replace),
      .full_i         (unlink_full),
      .full_handle_i  (replace_handle),
      .kill_i,
      .kill_level_valid_i,
      .kill_level_ready_o,
      .kill_level_i,
      .kill_end_i,
      .replace_go_i   (unlink_go),
      .replace_keep_i (unlink_keep),
      .replace_drop_i (unlink_drop),
      .replace_more_i (unlink_more),
      .replace_price_i(unlink_price),
      .hold_o         (unlink_hold),
      .missing_o      (unlink_missing),
      .order_o        (unlink_order),
      .open_qty_o     (unlink_open),
      .iceberg_o      (unlink_iceberg),
      .display_o      (unlink_display),
      .extension_o    (unlink_extension),
      .order_key_o    (unlink_key),
      .mass_i,
      .mass_session_i,
      .mass_reason_i,
      .is_event_i,
      .msg_i,
      .busy_o         (unlink_busy_o),
      .done_o         (unlink_done_o),
      .done_unknown_o (unlink_unknown_o),
      .done_session_o (unlink_session_o),
      .out_free_i,
      .emit_o         (path_emit_o[PathUnlink]),
      .emit_oc_o      (path_emit_oc_o[PathUnlink]),
      .tc_read_valid_o(unlink_tc_read_valid_o),
      .tc_read_instr_o(unlink_tc_read_instr_o),
      .tc_base_i      (tc_read_rec_i.base),
      .map_ready_i,
      .map_got_i,
      .map_rsp_i,
      .map_push_o     (path_map_push_o[PathUnlink]),
      .map_req_o      (path_map_req_o[PathUnlink]),
      .store_ready_i,
      .store_push_i,
      .store_rsp_valid_i,
      .store_rsp_raw_i,
      .store_got_i    (store_got_i[0]),
      .store_rsp_i    (store_rsp_i[0]),
      .store_push_o   (path_store_push_o[PathUnlink]),
      .store_capture_o(unlink_store_capture),
      .store_req_o    (path_store_req_o[PathUnlink]),
      .lx_ready_i,
      .lx_push_i,
      .lx_rsp_valid_i,
      .lx_rsp_raw_i,
      .lx_got_i,
      .lx_rec_i       (lx_rsp_i.rec),
      .lx_push_o      (path_lx_push_o[PathUnlink]),
      .lx_capture_o   (unlink_lx_capture),
      .lx_req_o       (path_lx_req_o[PathUnlink])
  );

  ame_match_rest #(
      .FeatIceberg(FeatIceberg)
  ) u_rest (
      .clk_i,
      .rst_ni,
      .start_i      (rest_start),
      .keep_handle_i(rest_keep),
      .extension_i  (replace_extension),
      .iceberg_i    (iceberg),
      .more_i       (rest_more),
      .display_i    (display),
      .order_key_i  (order_key),
      .own_key_i    (own_key),
      .handle_i     (handle),
      .remaining_i  (remaining),
      .own_found_i  (own_found),
      .own_level_i  (own_level),
      .order_oc_i   (order_oc),
      .busy_o       (rest_busy_o),
      .done_o       (rest_done),
      .cancel_o     (rest_cancel),
      .reason_o     (rest_reason),
      .kick_o       (rest_kick),
      .out_free_i,
      .emit_o       (path_emit_o[PathRest]),
      .emit_oc_o    (path_emit_oc_o[PathRest]),
      .map_ready_i,
      .map_got_i,
      .map_status_i (map_rsp_i.status),
      .map_push_o   (path_map_push_o[PathRest]),
      .map_capture_o(path_map_capture_o[PathRest]),
      .map_req_o    (path_map_req_o[PathRest]),
      .store_ready_i,
      .store_got_i  (store_got_i[0]),
      .store_handle_i(store_rsp_i[0].handle),
      .store_push_o (path_store_push_o[PathRest]),
      .store_capture_o(rest_store_capture),
      .store_req_o  (path_store_req_o[PathRest]),
      .lx_ready_i,
      .lx_got_i,
      .lx_rsp_i,
      .lx_push_o    (path_lx_push_o[PathRest]),
      .lx_capture_o (rest_lx_capture),
      .lx_req_o     (path_lx_req_o[PathRest])
  );

  // Requests that an engine never makes, and captures on slot 0 only
  assign path_map_capture_o[PathSweep]    = 1'b0;
  assign path_map_capture_o[PathUnlink]   = 1'b0;
  assign path_store_push_o[PathOrder]     = 1'b0;
  assign path_store_req_o[PathOrder]      = '0;
  assign path_store_capture_o[PathOrder]  = '0;
  assign path_store_capture_o[PathReplace] = '0;
  assign path_store_capture_o[PathUnlink] = {1'b0, unlink_store_capture};
  assign path_store_capture_o[PathRest]   = {1'b0, rest_store_capture};
  assign path_lx_capture_o[PathSweep]     = '0;
  assign path_lx_capture_o[PathUnlink]    = {1'b0, unlink_lx_capture};
  assign path_lx_capture_o[PathRest]      = {1'b0, rest_lx_capture};
  assign path_emit_o[PathReplace]         = 1'b0;
  assign path_emit_oc_o[PathReplace]      = '0;

  `AME_ASSERT(EarlyWalkOnlyInOrder, early_hold_o |-> busy_o, clk_i, rst_ni)

endmodule
