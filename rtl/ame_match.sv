// Matching engine: runs the book requests against the order map, order store, level index and
// trading controller, and writes each request's outcomes in order.
//
// The request control takes each request and hands orders and replaces to the order path, which
// drives the sweep, rest and unlink engines, cancels to the unlink engine, and commands and ticks
// to the command side, where the command engine may start a snapshot or an uncross. The lookups
// and entry checks of a new order run in the front stage, which may work on the next new order
// while the one ahead sweeps or rests and yields every channel to it. All of them share the
// channels to the structure units and the output register, only one of them pushes or emits in a
// cycle, and the level stream's walks belong to the sweep, the auction search, the uncross
// execution, the snapshot or a kill.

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
  localparam int unsigned FrontSlot = 1;

  // Request fields, of which the engines read a few
  // verilator lint_off UNUSEDSIGNAL
  order_msg_t        msg;
  // verilator lint_on UNUSEDSIGNAL
  logic              is_event;
  session_t          session;
  stp_action_e       stp_action;
  logic       [ 7:0] stp_group  [NumPorts];
  outcome_t          input_oc;

  // Shared ports
  logic       out_free;
  logic       map_ready;
  logic [1:0] map_got;
  map_rsp_t   map_rsp   [2];
  logic store_ready, store_idle, store_push, free_quiet;
  logic [1:0] store_pending, store_got;
  store_rsp_t store_rsp[2];
  logic lx_ready, lx_flushed, lx_idle, lx_push, back_lx_push;
  logic lx_skid_valid;
  // The front stage watches only the op and key of the skid register
  // verilator lint_off UNUSEDSIGNAL
  lx_req_t lx_skid_req;
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0] lx_got;
  lx_rsp_t lx_rsp[2];

  // Requests of the order path, one entry per engine
  logic [PathEngines-1:0] path_map_push, path_map_capture;
  map_req_t path_map_req[PathEngines];
  logic [PathEngines-1:0] path_store_push;
  logic [PathEngines-1:0][1:0] path_store_capture;
  store_req_t path_store_req[PathEngines];
  logic [PathEngines-1:0] path_lx_push;
  logic [PathEngines-1:0][1:0] path_lx_capture;
  lx_req_t path_lx_req[PathEngines];
  logic [PathEngines-1:0] path_emit;
  outcome_t path_emit_oc[PathEngines];

  // Front stage of new orders, on map and level capture slot 1
  logic front_start, front_behind, front_head, front_busy, front_done;
  order_msg_t front_msg;
  session_t front_session;
  map_key_t front_ahead_key;
  instr_rec_t front_rec;
  reason_e front_reason, front_late_reason;
  logic front_match, front_own_found, front_dup;
  level_id_t front_own_level;
  logic front_tc_grant, front_tc_read_valid, front_tob_read;
  instr_t front_tc_read_instr, front_tob_instr;
  side_e front_tob_side;
  logic front_map_grant, front_map_push, front_lx_grant, front_lx_push;
  map_req_t front_map_req;
  lx_req_t front_lx_req;

  // Request control
  logic ctrl_emit, ctrl_map_push, ctrl_map_capture;
  outcome_t ctrl_oc;
  map_req_t ctrl_map_req;
  logic ctrl_tc_read_valid;
  instr_t ctrl_tc_read_instr;

  // Order path
  logic order_start, order_busy, order_done, order_kick;
  logic sweep_busy, rest_busy, unlink_busy;
  // Only the level-list checks bound into the book read it
  // verilator lint_off UNUSEDSIGNAL
  logic replace_busy;
  // verilator lint_on UNUSEDSIGNAL
  logic unlink_cancel, unlink_mass, unlink_done, unlink_unknown, unlink_session;
  session_t unlink_session_id;
  reason_e unlink_reason;
  logic unlink_tc_read_valid;
  instr_t unlink_tc_read_instr;
  logic order_last_valid;
  instr_t order_last_instr, order_tob_instr;
  price_t order_last_price;
  side_e order_tob_side;
  logic early_start, early_hold;
  walk_req_t early_walk_req;
  logic [NumWalks-1:0] sweep_walk_start, sweep_walk_ready, sweep_walk_stop;
  walk_req_t sweep_walk_req[NumWalks];

  // Command side
  logic cmd_start, cmd_tick, cmd_busy, cmd_done, cmd_emit, cmd_lx_push, cmd_lx_capture;
  outcome_t cmd_oc;
  lx_req_t cmd_lx_req;
  logic cmd_tc_read_valid;
  instr_t cmd_tc_read_instr, cmd_vi_instr;
  logic cmd_last_valid;
  instr_t cmd_last_instr;
  price_t cmd_last_price;
  logic snap_busy, snap_emit, auction_busy;
  outcome_t snap_oc;
  logic unx_busy, unx_emit, unx_map_push, unx_store_push, unx_lx_push;
  logic [1:0] unx_store_capture;
  outcome_t unx_oc;
  map_req_t unx_map_req;
  store_req_t unx_store_req;
  lx_req_t unx_lx_req;
  logic cmd_walks, kill_walks;
  logic [NumWalks-1:0] cmd_walk_start, cmd_walk_ready, cmd_walk_stop;
  logic [NumWalks-1:0] kill_walk_start, kill_walk_ready, kill_walk_stop;
  walk_req_t cmd_walk_req[NumWalks];
  walk_req_t kill_walk_req[NumWalks];
  logic unlink_kill, kill_level_valid, kill_level_ready, kill_end;
  walk_level_t kill_level;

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
      .lx_skid_i      (lx_skid_valid),
      .lx_skid_op_i   (lx_skid_req.op),
      .lx_skid_key_i  (lx_skid_req.key),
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

  ame_match_orders #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg),
      .FeatStp    (FeatStp)
  ) u_orders (
      .clk_i,
      .rst_ni,
      .start_i               (order_start),
      .msg_i                 (msg),
      .session_i             (session),
      .stp_group_i           (stp_group),
      .stp_action_i          (stp_action),
      .is_event_i            (is_event),
      .busy_o                (order_busy),
      .done_o                (order_done),
      .kick_o                (order_kick),
      .cancel_i              (unlink_cancel),
      .mass_i                (unlink_mass),
      .mass_session_i        (unlink_session_id),
      .mass_reason_i         (unlink_reason),
      .unlink_done_o         (unlink_done),
      .unlink_unknown_o      (unlink_unknown),
      .unlink_session_o      (unlink_session),
      .sweep_busy_o          (sweep_busy),
      .rest_busy_o           (rest_busy),
      .unlink_busy_o         (unlink_busy),
      .replace_busy_o        (replace_busy),
      .front_rec_i           (front_rec),
      .front_reason_i        (front_reason),
      .front_late_reason_i   (front_late_reason),
      .front_match_i         (front_match),
      .front_own_found_i     (front_own_found),
      .front_own_level_i     (front_own_level),
      .front_dup_i           (front_dup),
      .early_start_o         (early_start),
      .early_hold_o          (early_hold),
      .early_walk_req_o      (early_walk_req),
      .tc_read_rec_i,
      .tc_halt_i,
      .tc_last_valid_o       (order_last_valid),
      .tc_last_instr_o       (order_last_instr),
      .tc_last_price_o       (order_last_price),
      .vi_enter_o,
      .unlink_tc_read_valid_o(unlink_tc_read_valid),
      .unlink_tc_read_instr_o(unlink_tc_read_instr),
      .tob_instr_o           (order_tob_instr),
      .tob_side_o            (order_tob_side),
      .tob_valid_i,
      .tob_slot_i,
      .map_ready_i           (map_ready),
      .map_got_i             (map_got[OwnSlot]),
      .map_rsp_i             (map_rsp[OwnSlot]),
      .path_map_push_o       (path_map_push),
      .path_map_capture_o    (path_map_capture),
      .path_map_req_o        (path_map_req),
      .free_quiet_i          (free_quiet),
      .free_avail_i,
      .free_two_i,
      .free_head_i,
      .store_ready_i         (store_ready),
      .store_idle_i          (store_idle),
      .store_push_i          (store_push),
      .store_rsp_valid_i,
      .store_rsp_raw_i       (store_rsp_i),
      .store_pending_i       (store_pending),
      .store_got_i           (store_got),
      .store_rsp_i           (store_rsp),
      .path_store_push_o     (path_store_push),
      .path_store_capture_o  (path_store_capture),
      .path_store_req_o      (path_store_req),
      .lx_ready_i            (lx_ready),
      .lx_flushed_i          (lx_flushed),
      .lx_push_i             (lx_push),
      .lx_rsp_valid_i,
      .lx_rsp_raw_i          (lx_rsp_i),
      .lx_got_i              (lx_got[OwnSlot]),
      .lx_rsp_i              (lx_rsp[OwnSlot]),
      .path_lx_push_o        (path_lx_push),
      .path_lx_capture_o     (path_lx_capture),
      .path_lx_req_o         (path_lx_req),
      .out_free_i            (out_free),
      .path_emit_o           (path_emit),
      .path_emit_oc_o        (path_emit_oc),
      .walk_valid_i,
      .walk_i,
      .sweep_walk_start_o    (sweep_walk_start),
      .sweep_walk_req_o      (sweep_walk_req),
      .sweep_walk_ready_o    (sweep_walk_ready),
      .sweep_walk_stop_o     (sweep_walk_stop),
      .kill_i                (unlink_kill),
      .kill_level_valid_i    (kill_level_valid),
      .kill_level_ready_o    (kill_level_ready),
      .kill_level_i          (kill_level),
      .kill_end_i            (kill_end)
  );

  ame_match_command #(
      .FeatAuction (FeatAuction),
      .FeatIceberg (FeatIceberg),
      .FeatSnapshot(FeatSnapshot)
  ) u_command (
      .clk_i,
      .rst_ni,
      .start_i            (cmd_start),
      .tick_i             (cmd_tick),
      .input_oc_i         (input_oc),
      .event_i            (event_msg_t'(msg)),
      .busy_o             (cmd_busy),
      .done_o             (cmd_done),
      .snap_busy_o        (snap_busy),
      .auction_busy_o     (auction_busy),
      .unx_busy_o         (unx_busy),
      .out_free_i         (out_free),
      .emit_o             (cmd_emit),
      .emit_oc_o          (cmd_oc),
      .snap_emit_o        (snap_emit),
      .snap_emit_oc_o     (snap_oc),
      .unx_emit_o         (unx_emit),
      .unx_emit_oc_o      (unx_oc),
      .lx_ready_i         (lx_ready),
      .lx_idle_i          (lx_idle),
      .lx_got_i           (lx_got[OwnSlot]),
      .lx_ok_i            (lx_rsp[OwnSlot].ok),
      .lx_push_o          (cmd_lx_push),
      .lx_capture_o       (cmd_lx_capture),
      .lx_req_o           (cmd_lx_req),
      .map_ready_i        (map_ready),
      .unx_map_push_o     (unx_map_push),
      .unx_map_req_o      (unx_map_req),
      .store_ready_i      (store_ready),
      .store_got_i        (store_got),
      .store_rsp_i        (store_rsp),
      .unx_store_push_o   (unx_store_push),
      .unx_store_capture_o(unx_store_capture),
      .unx_store_req_o    (unx_store_req),
      .unx_lx_push_o      (unx_lx_push),
      .unx_lx_req_o       (unx_lx_req),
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
      .tc_last_valid_o    (cmd_last_valid),
      .tc_last_instr_o    (cmd_last_instr),
      .tc_last_price_o    (cmd_last_price),
      .tc_read_valid_o    (cmd_tc_read_valid),
      .tc_read_instr_o    (cmd_tc_read_instr),
      .tc_read_rec_i,
      .tc_tick_o,
      .vi_end_i,
      .vi_end_commit_o,
      .vi_instr_o         (cmd_vi_instr),
      .walk_valid_i,
      .walk_i,
      .walks_o            (cmd_walks),
      .walk_start_o       (cmd_walk_start),
      .walk_req_o         (cmd_walk_req),
      .walk_ready_o       (cmd_walk_ready),
      .walk_stop_o        (cmd_walk_stop),
      .kill_walks_o       (kill_walks),
      .kill_walk_start_o  (kill_walk_start),
      .kill_walk_req_o    (kill_walk_req),
      .kill_walk_ready_o  (kill_walk_ready),
      .kill_walk_stop_o   (kill_walk_stop),
      .kill_o             (unlink_kill),
      .kill_level_valid_o (kill_level_valid),
      .kill_level_ready_i (kill_level_ready),
      .kill_level_o       (kill_level),
      .kill_end_o         (kill_end),
      .unlink_done_i      (unlink_done)
  );

  assign vi_instr_o = vi_end_commit_o ? cmd_vi_instr : tc_last_instr_o;
  assign tc_last_valid_o = order_last_valid || cmd_last_valid;
  assign tc_last_instr_o = cmd_last_valid ? cmd_last_instr : order_last_instr;
  assign tc_last_price_o = cmd_last_valid ? cmd_last_price : order_last_price;
  assign tob_instr_o = front_tob_read ? front_tob_instr : order_tob_instr;
  assign tob_side_o = front_tob_read ? front_tob_side : order_tob_side;

  ame_match_share u_share (
      .clk_i,
      .rst_ni,
      .path_map_push_i       (path_map_push),
      .path_map_capture_i    (path_map_capture),
      .path_map_req_i        (path_map_req),
      .ctrl_map_push_i       (ctrl_map_push),
      .ctrl_map_capture_i    (ctrl_map_capture),
      .ctrl_map_req_i        (ctrl_map_req),
      .unx_map_push_i        (unx_map_push),
      .unx_map_req_i         (unx_map_req),
      .front_map_push_i      (front_map_push),
      .front_map_req_i       (front_map_req),
      .front_map_grant_o     (front_map_grant),
      .map_ready_o           (map_ready),
      .map_got_o             (map_got),
      .map_rsp_o             (map_rsp),
      .path_store_push_i     (path_store_push),
      .path_store_capture_i  (path_store_capture),
      .path_store_req_i      (path_store_req),
      .unx_store_push_i      (unx_store_push),
      .unx_store_capture_i   (unx_store_capture),
      .unx_store_req_i       (unx_store_req),
      .store_ready_o         (store_ready),
      .store_idle_o          (store_idle),
      .store_push_o          (store_push),
      .store_pending_o       (store_pending),
      .store_got_o           (store_got),
      .store_rsp_o           (store_rsp),
      .free_quiet_o          (free_quiet),
      .path_lx_push_i        (path_lx_push),
      .path_lx_capture_i     (path_lx_capture),
      .path_lx_req_i         (path_lx_req),
      .cmd_lx_push_i         (cmd_lx_push),
      .cmd_lx_capture_i      (cmd_lx_capture),
      .cmd_lx_req_i          (cmd_lx_req),
      .unx_lx_push_i         (unx_lx_push),
      .unx_lx_req_i          (unx_lx_req),
      .front_lx_push_i       (front_lx_push),
      .front_lx_req_i        (front_lx_req),
      .front_lx_grant_o      (front_lx_grant),
      .back_lx_push_o        (back_lx_push),
      .lx_ready_o            (lx_ready),
      .lx_flushed_o          (lx_flushed),
      .lx_idle_o             (lx_idle),
      .lx_skid_valid_o       (lx_skid_valid),
      .lx_skid_req_o         (lx_skid_req),
      .lx_push_o             (lx_push),
      .lx_got_o              (lx_got),
      .lx_rsp_o              (lx_rsp),
      .unlink_tc_read_valid_i(unlink_tc_read_valid),
      .unlink_tc_read_instr_i(unlink_tc_read_instr),
      .cmd_tc_read_valid_i   (cmd_tc_read_valid),
      .cmd_tc_read_instr_i   (cmd_tc_read_instr),
      .ctrl_tc_read_valid_i  (ctrl_tc_read_valid),
      .ctrl_tc_read_instr_i  (ctrl_tc_read_instr),
      .front_tc_read_valid_i (front_tc_read_valid),
      .front_tc_read_instr_i (front_tc_read_instr),
      .front_tc_grant_o      (front_tc_grant),
      .tc_read_valid_o,
      .tc_read_instr_o,
      .cmd_walks_i           (cmd_walks),
      .cmd_walk_start_i      (cmd_walk_start),
      .cmd_walk_req_i        (cmd_walk_req),
      .cmd_walk_ready_i      (cmd_walk_ready),
      .cmd_walk_stop_i       (cmd_walk_stop),
      .kill_walks_i          (kill_walks),
      .kill_walk_start_i     (kill_walk_start),
      .kill_walk_req_i       (kill_walk_req),
      .kill_walk_ready_i     (kill_walk_ready),
      .kill_walk_stop_i      (kill_walk_stop),
      .sweep_walk_start_i    (sweep_walk_start),
      .sweep_walk_req_i      (sweep_walk_req),
      .sweep_walk_ready_i    (sweep_walk_ready),
      .sweep_walk_stop_i     (sweep_walk_stop),
      .early_start_i         (early_start),
      .early_hold_i          (early_hold),
      .early_walk_req_i      (early_walk_req),
      .order_done_i          (order_done),
      .path_emit_i           (path_emit),
      .path_emit_oc_i        (path_emit_oc),
      .ctrl_emit_i           (ctrl_emit),
      .ctrl_emit_oc_i        (ctrl_oc),
      .cmd_emit_i            (cmd_emit),
      .cmd_emit_oc_i         (cmd_oc),
      .snap_emit_i           (snap_emit),
      .snap_emit_oc_i        (snap_oc),
      .unx_emit_i            (unx_emit),
      .unx_emit_oc_i         (unx_oc),
      .out_free_o            (out_free),
      .out_valid_o,
      .out_ready_i,
      .out_o,
      .map_req_valid_o,
      .map_req_ready_i,
      .map_req_o,
      .map_rsp_valid_i,
      .map_rsp_i,
      .store_req_valid_o,
      .store_req_ready_i,
      .store_req_o,
      .store_rsp_valid_i,
      .store_rsp_i,
      .lx_req_valid_o,
      .lx_req_ready_i,
      .lx_req_o,
      .lx_rsp_valid_i,
      .lx_rsp_i,
      .walk_start_o,
      .walk_req_o,
      .walk_ready_o,
      .walk_stop_o
  );

  `AME_ASSERT(WalksApart, $onehot0({snap_busy, sweep_busy, auction_busy, unx_busy}), clk_i,
              rst_ni)
  `AME_ASSERT(EnginesApart, $onehot0({sweep_busy, unlink_busy, rest_busy, unx_busy}), clk_i,
              rst_ni)
  `AME_ASSERT(FrontAlone, front_busy |-> !cmd_busy && !snap_busy && !auction_busy && !unx_busy,
              clk_i, rst_ni)

endmodule
