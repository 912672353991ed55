// Ports of the book engine that its engines share: the map, order store and level index channels,
// the instrument record read, the level stream's walks and the output register.
//
// Only one engine of the back end pushes on a channel or emits in a cycle, and where two could
// the one listed first below wins. The front stage takes a channel or the record read only in a
// cycle in which no engine of the back end wants it. The walks go to the engine that is running.
// We also count the store's answers up to its last allocate or free, so that an order is
// accepted only once the free-list head has settled.

`include "ame_assert.svh"

module ame_match_share
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Map channel: the order path, the request control, the uncross and the front stage
    input  logic     [PathEngines-1:0] path_map_push_i,
    input  logic     [PathEngines-1:0] path_map_capture_i,
    input  map_req_t                   path_map_req_i     [PathEngines],
    input  logic                       ctrl_map_push_i,
    input  logic                       ctrl_map_capture_i,
    input  map_req_t                   ctrl_map_req_i,
    input  logic                       unx_map_push_i,
    input  map_req_t                   unx_map_req_i,
    input  logic                       front_map_push_i,
    input  map_req_t                   front_map_req_i,
    output logic                       front_map_grant_o,
    output logic                       map_ready_o,
    output logic     [            1:0] map_got_o,
    output map_rsp_t                   map_rsp_o          [2],

    // Store channel: the order path and the uncross
    input  logic       [PathEngines-1:0]      path_store_push_i,
    input  logic       [PathEngines-1:0][1:0] path_store_capture_i,
    input  store_req_t                        path_store_req_i    [PathEngines],
    input  logic                              unx_store_push_i,
    input  logic       [            1:0]      unx_store_capture_i,
    input  store_req_t                        unx_store_req_i,
    output logic                              store_ready_o,
    output logic                              store_idle_o,
    output logic                              store_push_o,
    output logic       [            1:0]      store_pending_o,
    output logic       [            1:0]      store_got_o,
    output store_rsp_t                        store_rsp_o         [2],
    output logic                              free_quiet_o,

    // Level index channel: the order path, the command engine, the uncross and the front stage
    input  logic    [PathEngines-1:0]      path_lx_push_i,
    input  logic    [PathEngines-1:0][1:0] path_lx_capture_i,
    input  lx_req_t                        path_lx_req_i    [PathEngines],
    input  logic                           cmd_lx_push_i,
    input  logic                           cmd_lx_capture_i,
    input  lx_req_t                        cmd_lx_req_i,
    input  logic                           unx_lx_push_i,
    input  lx_req_t                        unx_lx_req_i,
    input  logic                           front_lx_push_i,
    input  lx_req_t                        front_lx_req_i,
    output logic                           front_lx_grant_o,
    output logic                           back_lx_push_o,
    output logic                           lx_ready_o,
    output logic                           lx_flushed_o,
    output logic                           lx_idle_o,
    output logic                           lx_skid_valid_o,
    output lx_req_t                        lx_skid_req_o,
    output logic                           lx_push_o,
    output logic    [            1:0]      lx_got_o,
    output lx_rsp_t                        lx_rsp_o         [2],

    // Instrument record read
    input  logic   unlink_tc_read_valid_i,
    input  instr_t unlink_tc_read_instr_i,
    input  logic   cmd_tc_read_valid_i,
    input  instr_t cmd_tc_read_instr_i,
    input  logic   ctrl_tc_read_valid_i,
    input  instr_t ctrl_tc_read_instr_i,
    input  logic   front_tc_read_valid_i,
    input  instr_t front_tc_read_instr_i,
    output logic   front_tc_grant_o,
    output logic   tc_read_valid_o,
    output instr_t tc_read_instr_o,

    // Walks: the command engine's search, uncross and snapshot, its kills, and the sweep with the
    // early start of a new order
    input  logic                       cmd_walks_i,
    input  logic        [NumWalks-1:0] cmd_walk_start_i,
    input  walk_req_t                  cmd_walk_req_i     [NumWalks],
    input  logic        [NumWalks-1:0] cmd_walk_ready_i,
    input  logic        [NumWalks-1:0] cmd_walk_stop_i,
    input  logic                       kill_walks_i,
    input  logic        [NumWalks-1:0] kill_walk_start_i,
    input  walk_req_t                  kill_walk_req_i    [NumWalks],
    input  logic        [NumWalks-1:0] kill_walk_ready_i,
    input  logic        [NumWalks-1:0] kill_walk_stop_i,
    input  logic        [NumWalks-1:0] sweep_walk_start_i,
    input  walk_req_t                  sweep_walk_req_i   [NumWalks],
    input  logic        [NumWalks-1:0] sweep_walk_ready_i,
    input  logic        [NumWalks-1:0] sweep_walk_stop_i,
    input  logic                       early_start_i,
    input  logic                       early_hold_i,
    input  walk_req_t                  early_walk_req_i,
    input  logic                       order_done_i,

    // Output register
    input  logic     [PathEngines-1:0] path_emit_i,
    input  outcome_t                   path_emit_oc_i [PathEngines],
    input  logic                       ctrl_emit_i,
    input  outcome_t                   ctrl_emit_oc_i,
    input  logic                       cmd_emit_i,
    input  outcome_t                   cmd_emit_oc_i,
    input  logic                       snap_emit_i,
    input  outcome_t                   snap_emit_oc_i,
    input  logic                       unx_emit_i,
    input  outcome_t                   unx_emit_oc_i,
    output logic                       out_free_o,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output outcome_t                   out_o,

    // Structure units
    output logic       map_req_valid_o,
    input  logic       map_req_ready_i,
    output map_req_t   map_req_o,
    input  logic       map_rsp_valid_i,
    input  map_rsp_t   map_rsp_i,
    output logic       store_req_valid_o,
    input  logic       store_req_ready_i,
    output store_req_t store_req_o,
    input  logic       store_rsp_valid_i,
    input  store_rsp_t store_rsp_i,
    output logic       lx_req_valid_o,
    input  logic       lx_req_ready_i,
    output lx_req_t    lx_req_o,
    input  logic       lx_rsp_valid_i,
    input  lx_rsp_t    lx_rsp_i,
    output logic        [NumWalks-1:0] walk_start_o,
    output walk_req_t                  walk_req_o   [NumWalks],
    output logic        [NumWalks-1:0] walk_ready_o,
    output logic        [NumWalks-1:0] walk_stop_o
);

  logic map_push, back_map_push;
  logic [1:0] map_capture;
  map_req_t map_push_req;
  // The map is never waited on as a whole, only for the response kept
  // verilator lint_off UNUSEDSIGNAL
  logic map_idle;
  logic [1:0] map_pending;
  // verilator lint_on UNUSEDSIGNAL
  // Own-level and top reads are never started with one still pending
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] lx_pending;
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0] store_capture;
  store_req_t store_push_req;
  logic [1:0] lx_capture;
  lx_req_t lx_push_req;
  logic emit;
  outcome_t emit_oc;

  // Responses still to come up to the last free-list request the store has taken
  logic [3:0] store_count_q, store_count_d;
  logic [3:0] free_left_q, free_left_d;
  logic store_fire, free_op;

  logic out_valid_q, out_valid_d;
  outcome_t out_q, out_d;

  /* verilator lint_off PINCONNECTEMPTY */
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
      .push_ready_o     (map_ready_o),
      .idle_o           (map_idle),
      .flushed_o        (),
      .skid_valid_o     (),
      .skid_req_o       (),
      .capture_pending_o(map_pending),
      .capture_valid_o  (map_got_o),
      .capture_o        (map_rsp_o),
      .req_valid_o      (map_req_valid_o),
      .req_ready_i      (map_req_ready_i),
      .req_o            (map_req_o),
      .rsp_valid_i      (map_rsp_valid_i),
      .rsp_i            (map_rsp_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  ame_match_chan #(
      .req_t   (store_req_t),
      .rsp_t   (store_rsp_t),
      .Depth   (StoreChanDepth),
      .Captures(2),
      .InFlight(2)
  ) u_store_chan (
      .clk_i,
      .rst_ni,
      .push_i           (store_push_o),
      .push_req_i       (store_push_req),
      .push_capture_i   (store_capture),
      .push_ready_o     (store_ready_o),
      .idle_o           (store_idle_o),
      .flushed_o        (),
      .skid_valid_o     (),
      .skid_req_o       (),
      .capture_pending_o(store_pending_o),
      .capture_valid_o  (store_got_o),
      .capture_o        (store_rsp_o),
      .req_valid_o      (store_req_valid_o),
      .req_ready_i      (store_req_ready_i),
      .req_o            (store_req_o),
      .rsp_valid_i      (store_rsp_valid_i),
      .rsp_i            (store_rsp_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The level index's ready comes late in the cycle from the level stream's and the level
  // pipeline's requests, so the skid register keeps it off every engine's push decision
  ame_match_chan #(
      .req_t   (lx_req_t),
      .rsp_t   (lx_rsp_t),
      .Depth   (LxChanDepth),
      .Captures(2),
      .Skid    (1'b1)
  ) u_lx_chan (
      .clk_i,
      .rst_ni,
      .push_i           (lx_push_o),
      .push_req_i       (lx_push_req),
      .push_capture_i   (lx_capture),
      .push_ready_o     (lx_ready_o),
      .idle_o           (lx_idle_o),
      .flushed_o        (lx_flushed_o),
      .skid_valid_o     (lx_skid_valid_o),
      .skid_req_o       (lx_skid_req_o),
      .capture_pending_o(lx_pending),
      .capture_valid_o  (lx_got_o),
      .capture_o        (lx_rsp_o),
      .req_valid_o      (lx_req_valid_o),
      .req_ready_i      (lx_req_ready_i),
      .req_o            (lx_req_o),
      .rsp_valid_i      (lx_rsp_valid_i),
      .rsp_i            (lx_rsp_i)
  );

  // Map
  assign back_map_push = ctrl_map_push_i || path_map_push_i != '0 || unx_map_push_i;
  assign front_map_grant_o = map_ready_o && !back_map_push;
  assign map_push = back_map_push || front_map_push_i;
  assign map_capture = {front_map_push_i, ctrl_map_capture_i || path_map_capture_i != '0};
  assign map_push_req = path_map_push_i[PathSweep] ? path_map_req_i[PathSweep] :
      unx_map_push_i ? unx_map_req_i :
      path_map_push_i[PathUnlink] ? path_map_req_i[PathUnlink] :
      path_map_push_i[PathRest] ? path_map_req_i[PathRest] :
      path_map_push_i[PathOrder] ? path_map_req_i[PathOrder] :
      path_map_push_i[PathReplace] ? path_map_req_i[PathReplace] :
      ctrl_map_push_i ? ctrl_map_req_i : front_map_req_i;

  // Store
  assign store_push_o = path_store_push_i != '0 || unx_store_push_i;
  always_comb begin
    store_capture = unx_store_capture_i;
    for (int e = 0; e < PathEngines; e++) begin
      store_capture = store_capture | path_store_capture_i[e];
    end
  end
  assign store_push_req = path_store_push_i[PathSweep] ? path_store_req_i[PathSweep] :
      unx_store_push_i ? unx_store_req_i :
      path_store_push_i[PathUnlink] ? path_store_req_i[PathUnlink] :
      path_store_push_i[PathRest] ? path_store_req_i[PathRest] : path_store_req_i[PathReplace];

  // Level index
  assign back_lx_push_o = path_lx_push_i != '0 || cmd_lx_push_i || unx_lx_push_i;
  assign front_lx_grant_o = lx_ready_o && !back_lx_push_o;
  assign lx_push_o = back_lx_push_o || front_lx_push_i;
  always_comb begin
    lx_capture = {front_lx_push_i, cmd_lx_capture_i};
    for (int e = 0; e < PathEngines; e++) begin
      lx_capture = lx_capture | path_lx_capture_i[e];
    end
  end
  assign lx_push_req = path_lx_push_i[PathSweep] ? path_lx_req_i[PathSweep] :
      unx_lx_push_i ? unx_lx_req_i :
      path_lx_push_i[PathUnlink] ? path_lx_req_i[PathUnlink] :
      path_lx_push_i[PathRest] ? path_lx_req_i[PathRest] :
      cmd_lx_push_i ? cmd_lx_req_i :
      path_lx_push_i[PathReplace] ? path_lx_req_i[PathReplace] :
      path_lx_push_i[PathOrder] ? path_lx_req_i[PathOrder] : front_lx_req_i;

  // Instrument record read
  assign front_tc_grant_o = !(ctrl_tc_read_valid_i || unlink_tc_read_valid_i || cmd_tc_read_valid_i);
  assign tc_read_valid_o = ctrl_tc_read_valid_i || unlink_tc_read_valid_i || cmd_tc_read_valid_i ||
      front_tc_read_valid_i;
  assign tc_read_instr_o = unlink_tc_read_valid_i ? unlink_tc_read_instr_i :
      cmd_tc_read_valid_i ? cmd_tc_read_instr_i :
      ctrl_tc_read_valid_i ? ctrl_tc_read_instr_i : front_tc_read_instr_i;

  // Walks
  // A new order's walk is started for the sweep before the sweep runs, and the sweep then keeps
  // it. The order stops it when it ends without sweeping.
  assign walk_start_o = cmd_walks_i ? cmd_walk_start_i : early_start_i ? NumWalks'(1) :
      early_hold_i ? sweep_walk_start_i & ~NumWalks'(1) : sweep_walk_start_i | kill_walk_start_i;
  assign walk_ready_o = cmd_walks_i ? cmd_walk_ready_i : kill_walks_i ? kill_walk_ready_i :
      sweep_walk_ready_i;
  assign walk_stop_o = cmd_walks_i ? cmd_walk_stop_i :
      early_hold_i && order_done_i ? NumWalks'(1) : sweep_walk_stop_i | kill_walk_stop_i;
  for (genvar w = 0; w < NumWalks; w++) begin : gen_walk_req
    assign walk_req_o[w] = cmd_walks_i ? cmd_walk_req_i[w] :
        early_start_i ? early_walk_req_i :
        kill_walk_start_i[w] || kill_walks_i ? kill_walk_req_i[w] : sweep_walk_req_i[w];
  end

  // Free-list head. It moves only when the store takes an allocate or a free, so an order may be
  // accepted once every such request is answered, with reads and writes still in flight.
  assign store_fire = store_req_valid_o && store_req_ready_i;
  assign free_op = store_req_o.op inside {STORE_ALLOC, STORE_FREE, STORE_ALLOC_EXT,
      STORE_FREE_EXT};
  assign free_quiet_o = free_left_q == '0 && !(store_req_valid_o && free_op);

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
  assign emit = path_emit_i != '0 || ctrl_emit_i || cmd_emit_i || snap_emit_i || unx_emit_i;
  assign emit_oc = path_emit_i[PathSweep] ? path_emit_oc_i[PathSweep] :
      unx_emit_i ? unx_emit_oc_i :
      path_emit_i[PathUnlink] ? path_emit_oc_i[PathUnlink] :
      path_emit_i[PathRest] ? path_emit_oc_i[PathRest] :
      cmd_emit_i ? cmd_emit_oc_i :
      path_emit_i[PathOrder] ? path_emit_oc_i[PathOrder] :
      snap_emit_i ? snap_emit_oc_i : ctrl_emit_oc_i;

  assign out_free_o = !out_valid_q || out_ready_i;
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
  `AME_ASSERT(OneEmitter, $onehot0({path_emit_i, ctrl_emit_i, cmd_emit_i, snap_emit_i, unx_emit_i}),
              clk_i, rst_ni)
  `AME_ASSERT(OneMapPusher, $onehot0({path_map_push_i, ctrl_map_push_i, unx_map_push_i,
                                       front_map_push_i}), clk_i, rst_ni)
  `AME_ASSERT(OneStorePusher, $onehot0({path_store_push_i, unx_store_push_i}), clk_i, rst_ni)
  `AME_ASSERT(OneLxPusher, $onehot0({path_lx_push_i, cmd_lx_push_i, unx_lx_push_i,
                                      front_lx_push_i}), clk_i, rst_ni)
  `AME_ASSERT(FreeLeftInFlight, free_left_q <= store_count_q, clk_i, rst_ni)
  `AME_ASSERT(OneRecordReader, $onehot0({ctrl_tc_read_valid_i, unlink_tc_read_valid_i,
                                          cmd_tc_read_valid_i, front_tc_read_valid_i}), clk_i,
              rst_ni)

endmodule
