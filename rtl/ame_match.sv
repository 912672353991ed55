// Matching engine: runs the book requests against the order map, order store, level index and
// trading controller, and writes each request's outcomes in order.
//
// The request control takes each request and hands orders and replaces to the order path, which
// drives the sweep, rest and unlink engines, cancels to the unlink engine, and commands and ticks
// to the command engine, which may start a snapshot or an uncross. The lookups and entry checks of
// a new order run in the front stage, which may work on the next new order while the one ahead
// sweeps or rests and yields every channel to it. All of them share our channels to the
// structure units and our output register, only one of them pushes or emits in a cycle, and the
// level stream's walks belong to the sweep, the auction search, the uncross execution, the
// snapshot or a kill.

`include "ame_assert.svh"

module ame_match
  import ame_pkg::*;
#(
    parameter bit FeatAuction  = DefFeatAuction,
    parameter bit FeatIceberg  = DefFeatIceberg,
    parameter bit FeatSnapshot = DefFeatSnapshot,
    parameter bit FeatStp      = DefFeatStp
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  book_req_t in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output outcome_t  out_o,

    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    output logic       store_req_valid_o,
    input  logic       store_req_ready_i,
    output store_req_t store_req_o,
    input  logic       store_rsp_valid_i,
    input  store_rsp_t store_rsp_i,
    input  logic       free_avail_i,
    input  logic       free_two_i,
    input  handle_t    free_head_i,

    output logic        [NumWalks-1:0] walk_start_o,
    output walk_req_t                  walk_req_o   [NumWalks],
    input  logic        [NumWalks-1:0] walk_valid_i,
    output logic        [NumWalks-1:0] walk_ready_o,
    input  walk_level_t                walk_i       [NumWalks],
    output logic        [NumWalks-1:0] walk_stop_o,

    output logic      lx_req_valid_o,
    input  logic      lx_req_ready_i,
    output lx_req_t   lx_req_o,
    input  logic      lx_rsp_valid_i,
    input  lx_rsp_t   lx_rsp_i,
    output instr_t    tob_instr_o,
    output side_e     tob_side_o,
    input  logic      tob_valid_i,
    input  slot_t     tob_slot_i,
    // The sweep finds the best level through its own walk
    // verilator lint_off UNUSEDSIGNAL
    input  level_id_t tob_level_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic                tc_read_valid_o,
    output instr_t              tc_read_instr_o,
    input  instr_rec_t          tc_read_rec_i,
    input  logic                tc_halt_i,
    output logic                tc_cmd_valid_o,
    output event_code_e         tc_cmd_code_o,
    output logic         [ 7:0] tc_cmd_instr_o,
    output logic         [63:0] tc_cmd_arg_o,
    input  logic                tc_cmd_done_i,
    input  reason_e             tc_cmd_reason_i,
    input  logic                tc_cmd_recenter_i,
    input  logic                tc_cmd_to_continuous_i,
    input  instr_state_e        tc_cmd_state_i,
    input  price_t              tc_cmd_ref_price_i,
    input  price_t              tc_cmd_base_i,
    input  price_t              tc_cmd_old_base_i,
    output logic                tc_cmd_commit_o,
    output logic                tc_halt_set_o,
    output logic                tc_halt_clear_o,
    output logic                tc_last_valid_o,
    output instr_t              tc_last_instr_o,
    output price_t              tc_last_price_o,
    output logic                vi_enter_o,
    output logic                vi_end_commit_o,
    output instr_t              vi_instr_o,
    output logic                tc_tick_o,
    input  logic [NumInstr-1:0] vi_end_i
);

  // Capture slots: own level and rest on 0, the best opposite level on 1
  localparam int unsigned OwnSlot = 0;

  // Output register
  logic out_valid_q, out_valid_d;
  outcome_t out_q, out_d;
  logic              out_free;
  logic              emit;
  outcome_t          emit_oc;

  // Request fields, of which the engines read a few
  // verilator lint_off UNUSEDSIGNAL
  order_msg_t        msg;
  // verilator lint_on UNUSEDSIGNAL
  logic              is_event;
  map_key_t          order_key;
  level_key_t        own_key;
  outcome_t          order_oc;
  qty_t              remaining;
  handle_t           handle;
  logic              own_found;
  level_id_t         own_level;
  price_t            base;
  sweep_req_t        sweep_req;
  logic       [ 7:0] stp_group  [NumPorts];

  // Channels to the structure units, driven by us or by the engine that is running
  logic map_push, map_ready;
  logic     [1:0] map_got;
  logic     [1:0] map_capture;
  // The map is never waited on as a whole, only for the response kept
  // verilator lint_off UNUSEDSIGNAL
  logic           map_idle;
  logic     [1:0] map_pending;
  // verilator lint_on UNUSEDSIGNAL
  map_req_t       map_push_req;
  map_rsp_t       map_rsp      [2];
  logic store_push, store_ready, store_idle;
  logic [1:0] store_capture, store_got;
  // Only the prefetch slot is checked before reuse
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] store_pending;
  // verilator lint_on UNUSEDSIGNAL
  store_req_t store_push_req;
  store_rsp_t store_rsp[2];

  // Responses still to come up to the last free-list request the store has taken
  logic [3:0] store_count_q, store_count_d;
  logic [3:0] free_left_q, free_left_d;
  logic store_fire, free_op, free_quiet;
  logic lx_push, lx_ready, lx_idle;
  logic [1:0] lx_capture, lx_got;
  // Own-level and top reads are never started with one still pending
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] lx_pending;
  // verilator lint_on UNUSEDSIGNAL
  lx_req_t lx_push_req;
  lx_rsp_t lx_rsp[2];

  // Front stage of new orders, on map and level capture slot 1
  localparam int unsigned FrontSlot = 1;
  logic front_start, front_behind, front_head, front_busy, front_done;
  order_msg_t front_msg;
  session_t front_session;
  map_key_t front_ahead_key;
  instr_rec_t front_rec;
  reason_e front_reason, front_late_reason;
  logic front_match, front_own_found, front_dup;
  level_id_t front_own_level;
  logic front_tc_grant, front_tc_read_valid, front_tob_read;
  instr_t front_tc_read_instr, front_tob_instr, order_tob_instr;
  side_e front_tob_side, order_tob_side;
  logic front_map_grant, front_map_push, front_lx_grant, front_lx_push;
  map_req_t front_map_req;
  lx_req_t front_lx_req;
  logic back_map_push, back_lx_push;

  // Request control
  logic ctrl_emit, ctrl_map_push, ctrl_map_capture;
  outcome_t ctrl_oc;
  map_req_t ctrl_map_req;
  logic ctrl_tc_read_valid;
  instr_t ctrl_tc_read_instr;

  // Sweep engine
  logic sweep_start, sweep_busy, sweep_done;
  sweep_rsp_t sweep_rsp;
  logic sweep_emit, sweep_map_push, sweep_store_push, sweep_lx_push;
  logic [1:0] sweep_store_capture;
  outcome_t sweep_oc;
  map_req_t sweep_map_req;
  store_req_t sweep_store_req;
  lx_req_t sweep_lx_req;

  // Unlink engine
  logic unlink_replace, unlink_go, unlink_keep, unlink_drop, unlink_full, unlink_hold;
  logic unlink_missing, unlink_more;
  price_t unlink_price;
  handle_t unlink_order;
  qty_t unlink_open;
  logic unlink_iceberg;
  qty_t unlink_display;
  handle_t unlink_extension;
  level_key_t unlink_key;

  // Replace engine
  logic replace_start, replace_busy, replace_check, replace_reject, replace_finish, replace_run;
  logic replace_match, replace_own_found, replace_iceberg, replace_release, replace_released;
  reason_e check_reason, check_late_reason, replace_reason;
  logic check_match;
  handle_t replace_handle, replace_extension;
  level_id_t replace_own_level;
  qty_t replace_display;
  logic replace_map_push, replace_map_capture, replace_store_push, replace_lx_push;
  logic [1:0] replace_lx_capture;
  map_req_t replace_map_req;
  store_req_t replace_store_req;
  lx_req_t replace_lx_req;
  logic rest_keep;
  logic cmd_tick, cmd_tc_read_valid;
  instr_t cmd_tc_read_instr, cmd_vi_instr;
  outcome_t input_oc;
  logic snap_start, snap_busy, snap_done, snap_emit, snap_walks;
  // Without the snapshot option nothing reads the snapshot instrument
  // verilator lint_off UNUSEDSIGNAL
  instr_t snap_instr;
  // verilator lint_on UNUSEDSIGNAL
  // The snapshot reads the state, base and last price of the record
  // verilator lint_off UNUSEDSIGNAL
  instr_rec_t snap_rec;
  // verilator lint_on UNUSEDSIGNAL
  outcome_t snap_oc;
  // Only the snapshot reads the depth
  // verilator lint_off UNUSEDSIGNAL
  logic [7:0] snap_depth;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumWalks-1:0] snap_walk_start, snap_walk_ready, snap_walk_stop;
  logic [NumWalks-1:0] sweep_walk_start, sweep_walk_ready, sweep_walk_stop;
  walk_req_t snap_walk_req[NumWalks];
  walk_req_t sweep_walk_req[NumWalks];
  logic [NumWalks-1:0] kill_walk_start, kill_walk_ready, kill_walk_stop;
  walk_req_t kill_walk_req[NumWalks];
  logic kill_walks, unlink_kill, kill_level_valid, kill_level_ready, kill_end;
  walk_level_t kill_level;
  logic rest_more;

  // Uncross
  logic auction_start, auction_busy, auction_done, auction_crossed, auction_walks;
  price_t auction_price;
  // Without the auction option nothing reads the instrument, base, reference price or uncross
  // request, and the request control takes only the executed volume
  // verilator lint_off UNUSEDSIGNAL
  instr_t auction_instr;
  price_t auction_base;
  price_t auction_ref_price;
  sweep_req_t uncross_req;
  sweep_rsp_t unx_rsp;
  // verilator lint_on UNUSEDSIGNAL
  logic [45:0] auction_volume;
  logic [NumWalks-1:0] auction_walk_start, auction_walk_ready, auction_walk_stop;
  walk_req_t auction_walk_req[NumWalks];
  logic uncross, uncross_start;
  logic unx_busy, unx_done;
  logic unx_emit, unx_map_push, unx_store_push, unx_lx_push;
  logic [1:0] unx_store_capture;
  outcome_t unx_oc;
  map_req_t unx_map_req;
  store_req_t unx_store_req;
  lx_req_t unx_lx_req;
  logic [NumWalks-1:0] unx_walk_start, unx_walk_ready, unx_walk_stop;
  walk_req_t unx_walk_req[NumWalks];
  logic order_sweep_start;
  logic early_start, early_walk_q, early_walk_d;
  walk_req_t early_walk_req;
  logic order_last_valid, cmd_last_valid;
  instr_t order_last_instr, cmd_last_instr;
  price_t order_last_price, cmd_last_price;
  logic rest_store_capture;
  logic iceberg;
  qty_t display;
  logic cmd_start, cmd_busy, cmd_done, cmd_emit, cmd_lx_push, cmd_lx_capture;
  outcome_t cmd_oc;
  lx_req_t cmd_lx_req;
  logic order_start, order_busy, order_done, order_kick, order_emit;
  outcome_t order_emit_oc;
  logic order_map_push, order_map_capture, order_lx_push;
  logic [1:0] order_lx_capture;
  map_req_t order_map_req;
  lx_req_t order_lx_req;
  session_t session;
  stp_action_e stp_action;
  logic unlink_cancel, unlink_mass, unlink_busy, unlink_done, unlink_unknown, unlink_session;
  session_t unlink_session_id;
  reason_e  unlink_reason;
  logic unlink_emit, unlink_map_push, unlink_store_push, unlink_lx_push;
  logic unlink_store_capture, unlink_lx_capture;
  outcome_t unlink_oc;
  map_req_t unlink_map_req;
  store_req_t unlink_store_req;
  lx_req_t unlink_lx_req;
  logic unlink_tc_read_valid;
  instr_t unlink_tc_read_instr;

  // Rest engine
  logic rest_start, rest_busy, rest_done, rest_cancel, rest_kick;
  reason_e rest_reason;
  logic rest_emit, rest_map_push, rest_map_capture, rest_store_push, rest_lx_push, rest_lx_capture;
  outcome_t rest_oc;
  map_req_t rest_map_req;
  store_req_t rest_store_req;
  lx_req_t rest_lx_req;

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
      .req_valid_o      (map_req_valid_o),
      .req_ready_i      (map_req_ready_i),
      .req_o            (map_req_o),
      .rsp_valid_i      (map_rsp_valid_i),
      .rsp_i            (map_rsp_i)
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
      .req_valid_o      (store_req_valid_o),
      .req_ready_i      (store_req_ready_i),
      .req_o            (store_req_o),
      .rsp_valid_i      (store_rsp_valid_i),
      .rsp_i            (store_rsp_i)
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
      .req_valid_o      (lx_req_valid_o),
      .req_ready_i      (lx_req_ready_i),
      .req_o            (lx_req_o),
      .rsp_valid_i      (lx_rsp_valid_i),
      .rsp_i            (lx_rsp_i)
  );



  ame_match_ctrl #(
      .FeatStp(FeatStp)
  ) u_ctrl (
      .clk_i,
      .rst_ni,
      .init_done_i,
      .in_valid_i,
      .in_ready_o,
      .in_i,
      .out_free_i           (out_free),
      .emit_o               (ctrl_emit),
      .emit_oc_o            (ctrl_oc),
      .msg_o                (msg),
      .session_o            (session),
      .is_event_o           (is_event),
      .stp_group_o          (stp_group),
      .stp_action_o         (stp_action),
      .map_ready_i          (map_ready),
      .map_push_o           (ctrl_map_push),
      .map_capture_o        (ctrl_map_capture),
      .map_req_o            (ctrl_map_req),
      .lx_idle_i            (lx_idle),
      .front_start_o        (front_start),
      .front_msg_o          (front_msg),
      .front_session_o      (front_session),
      .front_behind_o       (front_behind),
      .front_ahead_key_o    (front_ahead_key),
      .front_head_o         (front_head),
      .front_done_i         (front_done),
      .order_start_o        (order_start),
      .order_busy_i         (order_busy),
      .order_done_i         (order_done),
      .order_kick_i         (order_kick),
      .unlink_cancel_o      (unlink_cancel),
      .unlink_mass_o        (unlink_mass),
      .unlink_session_o     (unlink_session_id),
      .unlink_reason_o      (unlink_reason),
      .unlink_done_i        (unlink_done),
      .unlink_unknown_i     (unlink_unknown),
      .unlink_session_done_i(unlink_session),
      .cmd_start_o          (cmd_start),
      .cmd_tick_o           (cmd_tick),
      .input_oc_o           (input_oc),
      .cmd_busy_i           (cmd_busy),
      .cmd_done_i           (cmd_done),
      .tc_read_valid_o      (ctrl_tc_read_valid),
      .tc_read_instr_o      (ctrl_tc_read_instr),
      .tc_halt_set_o,
      .tc_halt_clear_o
  );

  ame_match_front #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg)
  ) u_front (
      .clk_i,
      .rst_ni,
      .start_i        (front_start),
      .msg_i          (front_msg),
      .session_i      (front_session),
      .behind_i       (front_behind),
      .ahead_key_i    (front_ahead_key),
      .head_i         (front_head),
      .take_i         (early_start),
      .busy_o         (front_busy),
      .done_o         (front_done),
      .rec_o          (front_rec),
      .reason_o       (front_reason),
      .late_reason_o  (front_late_reason),
      .match_o        (front_match),
      .own_found_o    (front_own_found),
      .own_level_o    (front_own_level),
      .dup_o          (front_dup),
      .tc_grant_i     (front_tc_grant),
      .tc_read_valid_o(front_tc_read_valid),
      .tc_read_instr_o(front_tc_read_instr),
      .tc_read_rec_i,
      .tc_halt_i,
      .tob_read_o     (front_tob_read),
      .tob_instr_o    (front_tob_instr),
      .tob_side_o     (front_tob_side),
      .tob_valid_i,
      .tob_slot_i,
      .last_valid_i   (order_last_valid),
      .last_instr_i   (order_last_instr),
      .last_price_i   (order_last_price),
      .vi_enter_i     (vi_enter_o),
      .lx_held_i      (lx_req_valid_o),
      .lx_held_op_i   (lx_req_o.op),
      .lx_held_key_i  (lx_req_o.key),
      .lx_taken_i     (lx_req_valid_o && lx_req_ready_i),
      .lx_answer_i    (lx_rsp_valid_i),
      .lx_seen_i      (back_lx_push),
      .map_grant_i    (front_map_grant),
      .map_got_i      (map_got[FrontSlot]),
      .map_status_i   (map_rsp[FrontSlot].status),
      .map_push_o     (front_map_push),
      .map_req_o      (front_map_req),
      .lx_grant_i     (front_lx_grant),
      .lx_got_i       (lx_got[FrontSlot]),
      .lx_ok_i        (lx_rsp[FrontSlot].ok),
      .lx_level_i     (lx_rsp[FrontSlot].level),
      .lx_push_o      (front_lx_push),
      .lx_req_o       (front_lx_req)
  );

  ame_match_order #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg)
  ) u_order (
      .clk_i,
      .rst_ni,
      .start_i          (order_start),
      .msg_i            (msg),
      .session_i        (session),
      .stp_group_i      (stp_group[session]),
      .stp_action_i     (stp_action),
      .busy_o           (order_busy),
      .done_o           (order_done),
      .kick_o           (order_kick),
      .front_rec_i        (front_rec),
      .front_reason_i     (front_reason),
      .front_late_reason_i(front_late_reason),
      .front_match_i      (front_match),
      .front_own_found_i  (front_own_found),
      .front_own_level_i  (front_own_level),
      .front_dup_i        (front_dup),
      .out_free_i       (out_free),
      .emit_o           (order_emit),
      .emit_oc_o        (order_emit_oc),
      .order_key_o      (order_key),
      .own_key_o        (own_key),
      .order_oc_o       (order_oc),
      .remaining_o      (remaining),
      .handle_o         (handle),
      .own_found_o      (own_found),
      .own_level_o      (own_level),
      .base_o           (base),
      .sweep_req_o      (sweep_req),
      .map_ready_i      (map_ready),
      .map_push_o       (order_map_push),
      .map_capture_o    (order_map_capture),
      .map_req_o        (order_map_req),
      .free_quiet_i     (free_quiet),
      .lx_ready_i       (lx_ready),
      .lx_push_o        (order_lx_push),
      .lx_capture_o     (order_lx_capture),
      .lx_req_o         (order_lx_req),
      .free_avail_i,
      .free_two_i,
      .free_head_i,
      .iceberg_o        (iceberg),
      .display_o        (display),
      .tob_instr_o      (order_tob_instr),
      .tob_side_o       (order_tob_side),
      .tob_valid_i,
      .tob_slot_i,
      .sweep_start_o    (order_sweep_start),
      .sweep_busy_i     (sweep_busy),
      .sweep_done_i     (sweep_done),
      .sweep_rsp_i      (sweep_rsp),
      .replace_start_o    (replace_start),
      .replace_busy_i     (replace_busy),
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
      .rest_busy_i      (rest_busy),
      .rest_done_i      (rest_done),
      .rest_cancel_i    (rest_cancel),
      .rest_reason_i    (rest_reason),
      .rest_kick_i      (rest_kick),
      .tc_read_rec_i,
      .tc_halt_i,
      .tc_last_valid_o  (order_last_valid),
      .tc_last_instr_o  (order_last_instr),
      .tc_last_price_o  (order_last_price),
      .vi_enter_o       (vi_enter_o),
      .more_o           (rest_more)
  );

  ame_match_cmd #(
      .FeatAuction (FeatAuction),
      .FeatSnapshot(FeatSnapshot)
  ) u_cmd (
      .clk_i,
      .rst_ni,
      .start_i      (cmd_start),
      .tick_i       (cmd_tick),
      .input_oc_i   (input_oc),
      .event_i      (event_msg_t'(msg)),
      .busy_o       (cmd_busy),
      .done_o       (cmd_done),
      .out_free_i   (out_free),
      .emit_o       (cmd_emit),
      .emit_oc_o    (cmd_oc),
      .lx_ready_i   (lx_ready),
      .lx_idle_i    (lx_idle),
      .lx_got_i     (lx_got[OwnSlot]),
      .lx_ok_i      (lx_rsp[OwnSlot].ok),
      .lx_push_o    (cmd_lx_push),
      .lx_capture_o (cmd_lx_capture),
      .lx_req_o     (cmd_lx_req),
      .tc_cmd_valid_o,
      .tc_cmd_code_o,
      .tc_cmd_instr_o,
      .tc_cmd_arg_o,
      .tc_cmd_done_i,
      .tc_cmd_reason_i,
      .tc_cmd_recenter_i,
      .tc_cmd_to_continuous_i,
      .tc_cmd_state_i,
      .tc_cmd_ref_price_i,
      .tc_cmd_base_i,
      .tc_cmd_old_base_i,
      .tc_cmd_commit_o,
      .tc_last_valid_o(cmd_last_valid),
      .tc_last_instr_o(cmd_last_instr),
      .tc_last_price_o(cmd_last_price),
      .tc_read_valid_o(cmd_tc_read_valid),
      .tc_read_instr_o(cmd_tc_read_instr),
      .tc_read_rec_i,
      .tc_tick_o,
      .vi_end_i,
      .vi_end_commit_o,
      .vi_instr_o     (cmd_vi_instr),
      .snap_depth_o   (snap_depth),
      .snap_start_o   (snap_start),
      .snap_instr_o   (snap_instr),
      .snap_rec_o     (snap_rec),
      .snap_done_i    (snap_done),
      .auction_start_o    (auction_start),
      .auction_instr_o    (auction_instr),
      .auction_base_o     (auction_base),
      .auction_ref_price_o(auction_ref_price),
      .auction_done_i     (auction_done),
      .auction_crossed_i  (auction_crossed),
      .auction_price_i    (auction_price),
      .auction_volume_i   (auction_volume),
      .uncross_o          (uncross),
      .uncross_start_o    (uncross_start),
      .uncross_req_o      (uncross_req),
      .uncross_done_i     (unx_done),
      .uncross_volume_i   (unx_rsp.volume),
      .walk_start_o   (kill_walk_start),
      .walk_req_o     (kill_walk_req),
      .walk_valid_i,
      .walk_ready_o   (kill_walk_ready),
      .walk_i,
      .walk_stop_o    (kill_walk_stop),
      .kill_busy_o    (kill_walks),
      .kill_o         (unlink_kill),
      .kill_level_valid_o(kill_level_valid),
      .kill_level_ready_i(kill_level_ready),
      .kill_level_o   (kill_level),
      .kill_end_o     (kill_end),
      .unlink_done_i  (unlink_done)
  );

  assign vi_instr_o = vi_end_commit_o ? cmd_vi_instr : tc_last_instr_o;
  assign tc_last_valid_o = order_last_valid || cmd_last_valid;
  assign tc_last_instr_o = cmd_last_valid ? cmd_last_instr : order_last_instr;
  assign tc_last_price_o = cmd_last_valid ? cmd_last_price : order_last_price;

  // Uncross price search and execution
  if (FeatAuction) begin : gen_auction
    ame_auction u_auction (
        .clk_i,
        .rst_ni,
        .start_i     (auction_start),
        .instrument_i(auction_instr),
        .base_i      (auction_base),
        .ref_price_i (auction_ref_price),
        .busy_o      (auction_busy),
        .done_o      (auction_done),
        .crossed_o   (auction_crossed),
        .price_o     (auction_price),
        .volume_o    (auction_volume),
        .walk_start_o(auction_walk_start),
        .walk_req_o  (auction_walk_req),
        .walk_valid_i(auction_walks ? walk_valid_i : '0),
        .walk_ready_o(auction_walk_ready),
        .walk_i,
        .walk_stop_o (auction_walk_stop)
    );

    ame_match_uncross #(
        .FeatIceberg(FeatIceberg)
    ) u_uncross (
        .clk_i,
        .rst_ni,
        .req_i          (uncross_req),
        .start_i        (uncross_start),
        .volume_i       (auction_volume),
        .instrument_i   (auction_instr),
        .base_i         (auction_base),
        .busy_o         (unx_busy),
        .done_o         (unx_done),
        .rsp_o          (unx_rsp),
        .out_free_i     (out_free),
        .emit_o         (unx_emit),
        .emit_oc_o      (unx_oc),
        .map_ready_i    (map_ready),
        .map_push_o     (unx_map_push),
        .map_req_o      (unx_map_req),
        .store_ready_i  (store_ready),
        .store_got_i    (store_got),
        .store_rsp_i    (store_rsp),
        .store_push_o   (unx_store_push),
        .store_capture_o(unx_store_capture),
        .store_req_o    (unx_store_req),
        .lx_ready_i     (lx_ready),
        .lx_push_o      (unx_lx_push),
        .lx_req_o       (unx_lx_req),
        .walk_start_o   (unx_walk_start),
        .walk_req_o     (unx_walk_req),
        .walk_valid_i   (uncross ? walk_valid_i : '0),
        .walk_ready_o   (unx_walk_ready),
        .walk_i,
        .walk_stop_o    (unx_walk_stop)
    );
  end else begin : gen_no_auction
    assign auction_busy = 1'b0;
    assign auction_done = auction_start;
    assign auction_crossed = 1'b0;
    assign auction_price = '0;
    assign auction_volume = '0;
    assign auction_walk_start = '0;
    assign auction_walk_ready = '0;
    assign auction_walk_stop = '0;
    assign unx_busy = 1'b0;
    assign unx_done = uncross_start;
    assign unx_rsp = '0;
    assign unx_emit = 1'b0;
    assign unx_oc = '0;
    assign unx_map_push = 1'b0;
    assign unx_map_req = '0;
    assign unx_store_push = 1'b0;
    assign unx_store_capture = '0;
    assign unx_store_req = '0;
    assign unx_lx_push = 1'b0;
    assign unx_lx_req = '0;
    assign unx_walk_start = '0;
    assign unx_walk_ready = '0;
    assign unx_walk_stop = '0;
    for (genvar w = 0; w < NumWalks; w++) begin : gen_walk
      assign auction_walk_req[w] = '0;
      assign unx_walk_req[w] = '0;
    end
  end

  // Depth snapshots, which borrow the walks while the sweep is idle
  if (FeatSnapshot) begin : gen_snapshot
    ame_match_snapshot u_snapshot (
        .clk_i,
        .rst_ni,
        .start_i     (snap_start),
        .instrument_i(snap_instr),
        .base_i      (snap_rec.base),
        .last_price_i(snap_rec.last_price),
        .state_i     (snap_rec.state),
        .depth_i     (snap_depth),
        .busy_o      (snap_busy),
        .done_o      (snap_done),
        .walk_start_o(snap_walk_start),
        .walk_req_o  (snap_walk_req),
        .walk_valid_i,
        .walk_ready_o(snap_walk_ready),
        .walk_i,
        .walk_stop_o (snap_walk_stop),
        .out_free_i  (out_free),
        .emit_o      (snap_emit),
        .emit_oc_o   (snap_oc)
    );
  end else begin : gen_no_snapshot
    assign snap_busy = 1'b0;
    assign snap_done = snap_start;
    assign snap_emit = 1'b0;
    assign snap_oc = '0;
    assign snap_walk_start = '0;
    assign snap_walk_ready = '0;
    assign snap_walk_stop = '0;
    for (genvar w = 0; w < NumWalks; w++) begin : gen_walk
      assign snap_walk_req[w] = '0;
    end
  end

  // A new order starts the sweep's walk as soon as its instrument and side are known, so the
  // first level is queued by the time the entry checks pass. The sweep then keeps that walk, and
  // an order that never sweeps stops it when it ends.
  assign early_start = order_start && !is_event && msg.msg_type == MSG_NEW_ORDER;

  always_comb begin
    early_walk_req            = '0;
    early_walk_req.instrument = instr_t'(msg.instrument);
    early_walk_req.side       = msg.side == SIDE_BUY ? SIDE_SELL : SIDE_BUY;
    early_walk_req.base       = front_rec.base;
  end

  always_comb begin
    early_walk_d = early_walk_q;
    if (early_start) begin
      early_walk_d = 1'b1;
    end else if (order_sweep_start || order_done) begin
      early_walk_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_walk_q <= 1'b0;
    end else begin
      early_walk_q <= early_walk_d;
    end
  end

  // Walk ports go to the engine that is running. The auction stops its walks in the cycle of
  // its done, after its busy has dropped, and the uncross execution holds them from its start
  // to its done.
  assign snap_walks = snap_busy || snap_start;
  assign auction_walks = auction_busy || auction_done;
  assign walk_start_o = snap_walks ? snap_walk_start : auction_walks ? auction_walk_start :
      uncross ? unx_walk_start : early_start ? NumWalks'(1) :
      early_walk_q ? sweep_walk_start & ~NumWalks'(1) : sweep_walk_start | kill_walk_start;
  assign walk_ready_o = snap_walks ? snap_walk_ready : auction_walks ? auction_walk_ready :
      uncross ? unx_walk_ready : kill_walks ? kill_walk_ready : sweep_walk_ready;
  assign walk_stop_o = snap_walks ? snap_walk_stop : auction_walks ? auction_walk_stop :
      uncross ? unx_walk_stop : early_walk_q && order_done ? NumWalks'(1) :
      sweep_walk_stop | kill_walk_stop;
  for (genvar w = 0; w < NumWalks; w++) begin : gen_walk_req
    assign walk_req_o[w] = snap_walks ? snap_walk_req[w] : auction_walks ? auction_walk_req[w] :
        uncross ? unx_walk_req[w] : early_start ? early_walk_req :
        kill_walk_start[w] || kill_walks ? kill_walk_req[w] : sweep_walk_req[w];
  end

  ame_match_sweep #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg),
      .FeatStp    (FeatStp)
  ) u_sweep (
      .clk_i,
      .rst_ni,
      .start_i        (sweep_start),
      .req_i          (sweep_req),
      .base_i         (base),
      .fill_oc_i      (order_oc),
      .stp_group_i    (stp_group),
      .busy_o         (sweep_busy),
      .done_o         (sweep_done),
      .rsp_o          (sweep_rsp),
      .out_free_i     (out_free),
      .emit_o         (sweep_emit),
      .emit_oc_o      (sweep_oc),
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
      .walk_start_o   (sweep_walk_start),
      .walk_req_o     (sweep_walk_req),
      .walk_valid_i,
      .walk_ready_o   (sweep_walk_ready),
      .walk_i,
      .walk_stop_o    (sweep_walk_stop)
  );

  ame_match_replace #(
      .FeatIceberg(FeatIceberg)
  ) u_replace (
      .clk_i,
      .rst_ni,
      .start_i            (replace_start),
      .session_i          (session),
      .instrument_i       (instr_t'(msg.instrument)),
      .side_i             (msg.side),
      .clordid_i          (msg.clordid),
      .orig_clordid_i     (msg.orig_or_display),
      .quantity_i         (msg.quantity),
      .own_key_i          (own_key),
      .base_i             (tc_read_rec_i.base),
      .iceberg_shift_i    (tc_read_rec_i.iceberg_shift),
      .busy_o             (replace_busy),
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
      .map_ready_i        (map_ready),
      .map_got_i          (map_got[0]),
      .map_status_i       (map_rsp[0].status),
      .map_push_o         (replace_map_push),
      .map_capture_o      (replace_map_capture),
      .map_req_o          (replace_map_req),
      .store_idle_i       (store_idle),
      .store_ready_i      (store_ready),
      .store_push_o       (replace_store_push),
      .store_req_o        (replace_store_req),
      .lx_ready_i         (lx_ready),
      .lx_got_i           (lx_got[OwnSlot]),
      .lx_ok_i            (lx_rsp[OwnSlot].ok),
      .lx_level_i         (lx_rsp[OwnSlot].level),
      .lx_push_o          (replace_lx_push),
      .lx_capture_o       (replace_lx_capture),
      .lx_req_o           (replace_lx_req),
      .unlink_replace_o   (unlink_replace),
      .unlink_go_o        (unlink_go),
      .unlink_keep_o      (unlink_keep),
      .unlink_drop_o      (unlink_drop),
      .unlink_full_o      (unlink_full),
      .unlink_more_o      (unlink_more),
      .unlink_price_o     (unlink_price),
      .unlink_busy_i      (unlink_busy),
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
      .cancel_i       (unlink_cancel),
      .replace_i      (unlink_replace),
      .full_i         (unlink_full),
      .full_handle_i  (replace_handle),
      .kill_i         (unlink_kill),
      .kill_level_valid_i(kill_level_valid),
      .kill_level_ready_o(kill_level_ready),
      .kill_level_i   (kill_level),
      .kill_end_i     (kill_end),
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
      .mass_i         (unlink_mass),
      .mass_session_i (unlink_session_id),
      .mass_reason_i  (unlink_reason),
      .is_event_i     (is_event),
      .msg_i          (msg),
      .busy_o         (unlink_busy),
      .done_o         (unlink_done),
      .done_unknown_o (unlink_unknown),
      .done_session_o (unlink_session),
      .out_free_i     (out_free),
      .emit_o         (unlink_emit),
      .emit_oc_o      (unlink_oc),
      .tc_read_valid_o(unlink_tc_read_valid),
      .tc_read_instr_o(unlink_tc_read_instr),
      .tc_base_i      (tc_read_rec_i.base),
      .map_ready_i    (map_ready),
      .map_got_i      (map_got[0]),
      .map_rsp_i      (map_rsp[0]),
      .map_push_o     (unlink_map_push),
      .map_req_o      (unlink_map_req),
      .store_ready_i  (store_ready),
      .store_push_i   (store_push),
      .store_rsp_valid_i,
      .store_rsp_raw_i(store_rsp_i),
      .store_got_i    (store_got[0]),
      .store_rsp_i    (store_rsp[0]),
      .store_push_o   (unlink_store_push),
      .store_capture_o(unlink_store_capture),
      .store_req_o    (unlink_store_req),
      .lx_ready_i     (lx_ready),
      .lx_push_i      (lx_push),
      .lx_rsp_valid_i,
      .lx_rsp_raw_i   (lx_rsp_i),
      .lx_got_i       (lx_got[OwnSlot]),
      .lx_rec_i       (lx_rsp[OwnSlot].rec),
      .lx_push_o      (unlink_lx_push),
      .lx_capture_o   (unlink_lx_capture),
      .lx_req_o       (unlink_lx_req)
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
      .busy_o       (rest_busy),
      .done_o       (rest_done),
      .cancel_o     (rest_cancel),
      .reason_o     (rest_reason),
      .kick_o       (rest_kick),
      .out_free_i   (out_free),
      .emit_o       (rest_emit),
      .emit_oc_o    (rest_oc),
      .map_ready_i  (map_ready),
      .map_got_i    (map_got[0]),
      .map_status_i (map_rsp[0].status),
      .map_push_o   (rest_map_push),
      .map_capture_o(rest_map_capture),
      .map_req_o    (rest_map_req),
      .store_ready_i(store_ready),
      .store_got_i  (store_got[0]),
      .store_handle_i(store_rsp[0].handle),
      .store_push_o (rest_store_push),
      .store_capture_o(rest_store_capture),
      .store_req_o  (rest_store_req),
      .lx_ready_i   (lx_ready),
      .lx_got_i     (lx_got[OwnSlot]),
      .lx_rsp_i     (lx_rsp[OwnSlot]),
      .lx_push_o    (rest_lx_push),
      .lx_capture_o (rest_lx_capture),
      .lx_req_o     (rest_lx_req)
  );

  // Channel and output sharing. The back end wins every channel, and the front stage takes a cycle
  // in which none of its engines pushes.
  assign sweep_start = order_sweep_start;
  assign back_map_push = ctrl_map_push || order_map_push || sweep_map_push || unlink_map_push ||
      rest_map_push || replace_map_push || unx_map_push;
  assign back_lx_push = order_lx_push || sweep_lx_push || unlink_lx_push || rest_lx_push ||
      cmd_lx_push || replace_lx_push || unx_lx_push;
  assign front_map_grant = map_ready && !back_map_push;
  assign front_lx_grant = lx_ready && !back_lx_push;
  assign front_tc_grant = !(ctrl_tc_read_valid || unlink_tc_read_valid || cmd_tc_read_valid);
  assign map_push = back_map_push || front_map_push;
  assign map_capture = {front_map_push, ctrl_map_capture || order_map_capture || rest_map_capture ||
      replace_map_capture};
  assign map_push_req = sweep_map_push ? sweep_map_req : unx_map_push ? unx_map_req :
      unlink_map_push ? unlink_map_req : rest_map_push ? rest_map_req :
      order_map_push ? order_map_req : replace_map_push ? replace_map_req :
      ctrl_map_push ? ctrl_map_req : front_map_req;
  assign store_push = sweep_store_push || unlink_store_push || rest_store_push ||
      replace_store_push || unx_store_push;
  assign store_capture = sweep_store_capture | unx_store_capture | {1'b0, unlink_store_capture} |
      {1'b0, rest_store_capture};
  assign store_push_req = sweep_store_push ? sweep_store_req : unx_store_push ? unx_store_req :
      unlink_store_push ? unlink_store_req : rest_store_push ? rest_store_req : replace_store_req;
  assign lx_push = back_lx_push || front_lx_push;
  assign lx_capture = order_lx_capture | {1'b0, unlink_lx_capture} | {1'b0, rest_lx_capture} |
      {1'b0, cmd_lx_capture} | replace_lx_capture | {front_lx_push, 1'b0};
  assign lx_push_req = sweep_lx_push ? sweep_lx_req : unx_lx_push ? unx_lx_req :
      unlink_lx_push ? unlink_lx_req : rest_lx_push ? rest_lx_req : cmd_lx_push ? cmd_lx_req :
      replace_lx_push ? replace_lx_req : order_lx_push ? order_lx_req : front_lx_req;
  assign emit = ctrl_emit || order_emit || sweep_emit || unlink_emit || rest_emit || cmd_emit ||
      snap_emit || unx_emit;
  assign emit_oc = sweep_emit ? sweep_oc : unx_emit ? unx_oc : unlink_emit ? unlink_oc : rest_emit ? rest_oc :
      cmd_emit ? cmd_oc : order_emit ? order_emit_oc : snap_emit ? snap_oc : ctrl_oc;
  assign tc_read_valid_o = ctrl_tc_read_valid || unlink_tc_read_valid || cmd_tc_read_valid ||
      front_tc_read_valid;
  assign tc_read_instr_o = unlink_tc_read_valid ? unlink_tc_read_instr : cmd_tc_read_valid ?
      cmd_tc_read_instr : ctrl_tc_read_valid ? ctrl_tc_read_instr : front_tc_read_instr;
  assign tob_instr_o = front_tob_read ? front_tob_instr : order_tob_instr;
  assign tob_side_o = front_tob_read ? front_tob_side : order_tob_side;

  // Free-list head. It moves only when the store takes an allocate or a free, so an order may be
  // accepted once every such request is answered, with reads and writes still in flight.
  assign store_fire = store_req_valid_o && store_req_ready_i;
  assign free_op = store_req_o.op inside {STORE_ALLOC, STORE_FREE, STORE_ALLOC_EXT,
      STORE_FREE_EXT};
  assign free_quiet = free_left_q == '0 && !(store_req_valid_o && free_op);

  always_comb begin
    store_count_d = store_count_q + 4'(store_fire) - 4'(store_rsp_valid_i);
    free_left_d   = free_left_q - 4'(store_rsp_valid_i && free_left_q != '0);
    if (store_fire && free_op) begin
      free_left_d = store_count_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_count_q <= '0;
      free_left_q   <= '0;
    end else begin
      store_count_q <= store_count_d;
      free_left_q   <= free_left_d;
    end
  end

  // Output register
  assign out_free = !out_valid_q || out_ready_i;
  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  always_comb begin
    out_valid_d = out_valid_q;
    out_d       = out_q;
    if (emit) begin
      out_valid_d = 1'b1;
      out_d       = emit_oc;
    end else if (out_ready_i) begin
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= out_d;
  end

  `AME_ASSERT_HANDSHAKE(OutHeld, out_valid_o, out_ready_i, out_o, clk_i, rst_ni)
  `AME_ASSERT(OneEmitter, $onehot0({ctrl_emit, order_emit, sweep_emit, unlink_emit, rest_emit,
                                     cmd_emit, snap_emit, unx_emit}), clk_i, rst_ni)
  `AME_ASSERT(EarlyWalkOnlyInOrder, early_walk_q |-> order_busy, clk_i, rst_ni)
  `AME_ASSERT(WalksApart, $onehot0({snap_busy, sweep_busy, auction_busy, unx_busy}), clk_i,
              rst_ni)
  `AME_ASSERT(OneMapPusher, $onehot0({ctrl_map_push, order_map_push, sweep_map_push,
                                       unlink_map_push, rest_map_push, replace_map_push,
                                       unx_map_push, front_map_push}), clk_i, rst_ni)
  `AME_ASSERT(OneStorePusher, $onehot0({sweep_store_push, unlink_store_push, rest_store_push,
                                         replace_store_push, unx_store_push}),
              clk_i, rst_ni)
  `AME_ASSERT(OneLxPusher, $onehot0({order_lx_push, sweep_lx_push, unlink_lx_push, rest_lx_push,
                                      cmd_lx_push, replace_lx_push, unx_lx_push, front_lx_push}),
              clk_i, rst_ni)
  `AME_ASSERT(EnginesApart, $onehot0({sweep_busy, unlink_busy, rest_busy, unx_busy}), clk_i,
              rst_ni)
  `AME_ASSERT(UncrossVolume, unx_done && FeatAuction |-> unx_rsp.volume == auction_volume,
              clk_i, rst_ni)
  `AME_ASSERT(FreeLeftInFlight, free_left_q <= store_count_q, clk_i, rst_ni)
  `AME_ASSERT(FrontAlone, front_busy |-> !cmd_busy && !snap_busy && !auction_busy && !unx_busy,
              clk_i, rst_ni)
  `AME_ASSERT(OneRecordReader, $onehot0({ctrl_tc_read_valid, unlink_tc_read_valid,
                                          cmd_tc_read_valid, front_tc_read_valid}), clk_i, rst_ni)

endmodule
