// Command side of the book engine: the command engine with the depth snapshot, the auction price
// search and the uncross execution that it starts.
//
// The search, the uncross and the snapshot each borrow the level stream's walks while they run,
// and we hand on the walks of the one that is running. The command engine's own walks, for an
// instrument kill, go out beside them, because a kill shares the walks with the sweep.

`include "ame_assert.svh"

module ame_match_command
  import ame_pkg::*;
#(
    parameter bit FeatAuction  = DefFeatAuction,
    parameter bit FeatIceberg  = DefFeatIceberg,
    parameter bit FeatSnapshot = DefFeatSnapshot
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    input  logic       tick_i,
    input  outcome_t   input_oc_i,
    input  event_msg_t event_i,
    output logic       busy_o,
    output logic       done_o,
    output logic       snap_busy_o,
    output logic       auction_busy_o,
    output logic       unx_busy_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,
    output logic     snap_emit_o,
    output outcome_t snap_emit_oc_o,
    output logic     unx_emit_o,
    output outcome_t unx_emit_oc_o,

    input  logic    lx_ready_i,
    input  logic    lx_idle_i,
    input  logic    lx_got_i,
    input  logic    lx_ok_i,
    output logic    lx_push_o,
    output logic    lx_capture_o,
    output lx_req_t lx_req_o,

    // Uncross requests
    input  logic             map_ready_i,
    output logic             unx_map_push_o,
    output map_req_t         unx_map_req_o,
    input  logic             store_ready_i,
    input  logic       [1:0] store_got_i,
    input  store_rsp_t       store_rsp_i        [2],
    output logic             unx_store_push_o,
    output logic       [1:0] unx_store_capture_o,
    output store_req_t       unx_store_req_o,
    output logic             unx_lx_push_o,
    output lx_req_t          unx_lx_req_o,

    output logic                       tc_cmd_valid_o,
    output event_code_e                tc_cmd_code_o,
    output logic         [        7:0] tc_cmd_instr_o,
    output logic         [       63:0] tc_cmd_arg_o,
    input  logic                       tc_cmd_done_i,
    input  reason_e                    tc_cmd_reason_i,
    input  logic                       tc_cmd_recenter_i,
    input  logic                       tc_cmd_to_continuous_i,
    input  instr_state_e               tc_cmd_state_i,
    input  price_t                     tc_cmd_ref_price_i,
    input  price_t                     tc_cmd_base_i,
    input  price_t                     tc_cmd_old_base_i,
    output logic                       tc_cmd_commit_o,
    output logic                       tc_last_valid_o,
    output instr_t                     tc_last_instr_o,
    output price_t                     tc_last_price_o,
    output logic                       tc_read_valid_o,
    output instr_t                     tc_read_instr_o,
    input  instr_rec_t                 tc_read_rec_i,
    output logic                       tc_tick_o,
    input  logic        [NumInstr-1:0] vi_end_i,
    output logic                       vi_end_commit_o,
    output instr_t                     vi_instr_o,

    // Walks of the search, uncross or snapshot while one runs, and those of a kill
    input  logic        [NumWalks-1:0] walk_valid_i,
    input  walk_level_t                walk_i            [NumWalks],
    output logic                       walks_o,
    output logic        [NumWalks-1:0] walk_start_o,
    output walk_req_t                  walk_req_o        [NumWalks],
    output logic        [NumWalks-1:0] walk_ready_o,
    output logic        [NumWalks-1:0] walk_stop_o,
    output logic                       kill_walks_o,
    output logic        [NumWalks-1:0] kill_walk_start_o,
    output walk_req_t                  kill_walk_req_o   [NumWalks],
    output logic        [NumWalks-1:0] kill_walk_ready_o,
    output logic        [NumWalks-1:0] kill_walk_stop_o,

    // Instrument kill, run by the unlink engine's bulk cancels
    output logic        kill_o,
    output logic        kill_level_valid_o,
    input  logic        kill_level_ready_i,
    output walk_level_t kill_level_o,
    output logic        kill_end_o,
    input  logic        unlink_done_i
);

  // Snapshot
  logic snap_start, snap_done, snap_walks;
  // Without the snapshot option nothing reads the snapshot instrument
  // verilator lint_off UNUSEDSIGNAL
  instr_t snap_instr;
  // verilator lint_on UNUSEDSIGNAL
  // The snapshot reads the state, base and last price of the record
  // verilator lint_off UNUSEDSIGNAL
  instr_rec_t snap_rec;
  // verilator lint_on UNUSEDSIGNAL
  // Only the snapshot reads the depth
  // verilator lint_off UNUSEDSIGNAL
  logic [7:0] snap_depth;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumWalks-1:0] snap_walk_start, snap_walk_ready, snap_walk_stop;
  walk_req_t snap_walk_req[NumWalks];

  // Auction search and uncross
  logic auction_start, auction_done, auction_crossed, auction_walks;
  price_t auction_price;
  // Without the auction option nothing reads the instrument, base, reference price or uncross
  // request, and the command engine takes only the executed volume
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
  logic uncross, uncross_start, unx_done;
  logic [NumWalks-1:0] unx_walk_start, unx_walk_ready, unx_walk_stop;
  walk_req_t unx_walk_req[NumWalks];

  ame_match_cmd #(
      .FeatAuction(FeatAuction),
      .FeatSnapshot(FeatSnapshot)
  ) u_cmd (
      .clk_i,
      .rst_ni,
      .start_i,
      .tick_i,
      .input_oc_i,
      .event_i,
      .busy_o,
      .done_o,
      .out_free_i,
      .emit_o,
      .emit_oc_o,
      .lx_ready_i,
      .lx_idle_i,
      .lx_got_i,
      .lx_ok_i,
      .lx_push_o,
      .lx_capture_o,
      .lx_req_o,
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
      .tc_last_valid_o,
      .tc_last_instr_o,
      .tc_last_price_o,
      .tc_read_valid_o,
      .tc_read_instr_o,
      .tc_read_rec_i,
      .tc_tick_o,
      .vi_end_i,
      .vi_end_commit_o,
      .vi_instr_o,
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
      .walk_start_o   (kill_walk_start_o),
      .walk_req_o     (kill_walk_req_o),
      .walk_valid_i,
      .walk_ready_o   (kill_walk_ready_o),
      .walk_i,
      .walk_stop_o    (kill_walk_stop_o),
      .kill_busy_o    (kill_walks_o),
      .kill_o,
      .kill_level_valid_o,
      .kill_level_ready_i,
      .kill_level_o,
      .kill_end_o,
      .unlink_done_i
  );

  // Uncross price search and execution
  if (FeatAuction) begin : gen_auction
    ame_auction u_auction (
        .clk_i,
        .rst_ni,
        .start_i     (auction_start),
        .instrument_i(auction_instr),
        .base_i      (auction_base),
        .ref_price_i (auction_ref_price),
        .busy_o      (auction_busy_o),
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
        .busy_o         (unx_busy_o),
        .done_o         (unx_done),
        .rsp_o          (unx_rsp),
        .out_free_i,
        .emit_o         (unx_emit_o),
        .emit_oc_o      (unx_emit_oc_o),
        .map_ready_i,
        .map_push_o     (unx_map_push_o),
        .map_req_o      (unx_map_req_o),
        .store_ready_i,
        .store_got_i,
        .store_rsp_i,
        .store_push_o   (unx_store_push_o),
        .store_capture_o(unx_store_capture_o),
        .store_req_o    (unx_store_req_o),
        .lx_ready_i,
        .lx_push_o      (unx_lx_push_o),
        .lx_req_o       (unx_lx_req_o),
        .walk_start_o   (unx_walk_start),
        .walk_req_o     (unx_walk_req),
        .walk_valid_i   (uncross ? walk_valid_i : '0),
        .walk_ready_o   (unx_walk_ready),
        .walk_i,
        .walk_stop_o    (unx_walk_stop)
    );
  end else begin : gen_no_auction
    logic unused_channels;

    assign unused_channels = ^{map_ready_i, store_ready_i, store_got_i, store_rsp_i[0],
                               store_rsp_i[1]};
    assign auction_busy_o = 1'b0;
    assign auction_done = auction_start;
    assign auction_crossed = 1'b0;
    assign auction_price = '0;
    assign auction_volume = '0;
    assign auction_walk_start = '0;
    assign auction_walk_ready = '0;
    assign auction_walk_stop = '0;
    assign unx_busy_o = 1'b0;
    assign unx_done = uncross_start;
    assign unx_rsp = '0;
    assign unx_emit_o = 1'b0;
    assign unx_emit_oc_o = '0;
    assign unx_map_push_o = 1'b0;
    assign unx_map_req_o = '0;
    assign unx_store_push_o = 1'b0;
    assign unx_store_capture_o = '0;
    assign unx_store_req_o = '0;
    assign unx_lx_push_o = 1'b0;
    assign unx_lx_req_o = '0;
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
        .busy_o      (snap_busy_o),
        .done_o      (snap_done),
        .walk_start_o(snap_walk_start),
        .walk_req_o  (snap_walk_req),
        .walk_valid_i,
        .walk_ready_o(snap_walk_ready),
        .walk_i,
        .walk_stop_o (snap_walk_stop),
        .out_free_i,
        .emit_o      (snap_emit_o),
        .emit_oc_o   (snap_emit_oc_o)
    );
  end else begin : gen_no_snapshot
    assign snap_busy_o = 1'b0;
    assign snap_done = snap_start;
    assign snap_emit_o = 1'b0;
    assign snap_emit_oc_o = '0;
    assign snap_walk_start = '0;
    assign snap_walk_ready = '0;
    assign snap_walk_stop = '0;
    for (genvar w = 0; w < NumWalks; w++) begin : gen_walk
      assign snap_walk_req[w] = '0;
    end
  end

  // The auction stops its walks in the cycle of its done, after its busy has dropped, and the
  // uncross execution holds them from its start to its done.
  assign snap_walks = snap_busy_o || snap_start;
  assign auction_walks = auction_busy_o || auction_done;
  assign walks_o = snap_walks || auction_walks || uncross;
  assign walk_start_o = snap_walks ? snap_walk_start : auction_walks ? auction_walk_start :
      unx_walk_start;
  assign walk_ready_o = snap_walks ? snap_walk_ready : auction_walks ? auction_walk_ready :
      unx_walk_ready;
  assign walk_stop_o = snap_walks ? snap_walk_stop : auction_walks ? auction_walk_stop :
      unx_walk_stop;
  for (genvar w = 0; w < NumWalks; w++) begin : gen_walk_req
    assign walk_req_o[w] = snap_walks ? snap_walk_req[w] : auction_walks ? auction_walk_req[w] :
        unx_walk_req[w];
  end

  `AME_ASSERT(UncrossVolume, unx_done && FeatAuction |-> unx_rsp.volume == auction_volume,
              clk_i, rst_ni)

endmodule
