// Book engine: the match engine with the order map, order store, level index and trading
// controller behind it.

module ame_book
  import ame_pkg::*;
#(
    parameter bit FeatAuction  = DefFeatAuction,
    parameter bit FeatIceberg  = DefFeatIceberg,
    parameter bit FeatStp      = DefFeatStp,
    parameter bit FeatSnapshot = DefFeatSnapshot
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  book_req_t in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output outcome_t  out_o
);

  logic                map_init_done;
  logic                map_req_valid;
  logic                map_req_ready;
  map_req_t            map_req;
  logic                map_rsp_valid;
  map_rsp_t            map_rsp;

  logic                store_init_done;
  logic                store_req_valid;
  logic                store_req_ready;
  store_req_t          store_req;
  logic                store_rsp_valid;
  store_rsp_t          store_rsp;
  logic                free_avail;
  logic                free_two;
  handle_t             free_head;

  logic        [NumWalks-1:0] walk_start;
  walk_req_t                  walk_req          [NumWalks];
  logic        [NumWalks-1:0] walk_valid;
  logic        [NumWalks-1:0] walk_ready;
  walk_level_t                walk              [NumWalks];
  logic        [NumWalks-1:0] walk_stop;

  logic                lx_init_done;
  logic                tc_init_done;
  logic                lx_req_valid;
  logic                lx_req_ready;
  lx_req_t             lx_req;
  logic                lx_rsp_valid;
  lx_rsp_t             lx_rsp;
  instr_t              tob_instr;
  side_e               tob_side;
  logic                tob_valid;
  slot_t               tob_slot;

  logic                tc_read_valid;
  instr_t              tc_read_instr;
  instr_rec_t          tc_read_rec;
  logic                tc_halt;
  logic                tc_cmd_valid;
  event_code_e         tc_cmd_code;
  logic         [ 7:0] tc_cmd_instr;
  logic         [63:0] tc_cmd_arg;
  logic                tc_cmd_done;
  reason_e             tc_cmd_reason;
  logic                tc_cmd_recenter;
  instr_state_e        tc_cmd_state;
  price_t              tc_cmd_ref_price;
  price_t              tc_cmd_base;
  price_t              tc_cmd_old_base;
  logic                tc_cmd_commit;
  logic                tc_halt_set;
  logic                tc_halt_clear;
  logic                tc_last_valid;
  instr_t              tc_last_instr;
  price_t              tc_last_price;
  logic                vi_enter;
  logic [NumInstr-1:0] tc_vi_end;
  logic                tc_vi_end_commit;
  logic                tc_tick;
  instr_t              tc_vi_instr;
  logic                tc_to_continuous;

  assign init_done_o = map_init_done && store_init_done && lx_init_done && tc_init_done;

  ame_match #(
      .FeatAuction (FeatAuction),
      .FeatIceberg (FeatIceberg),
      .FeatStp     (FeatStp),
      .FeatSnapshot(FeatSnapshot)
  ) u_match (
      .clk_i,
      .rst_ni,
      .init_done_i       (init_done_o),
      .in_valid_i,
      .in_ready_o,
      .in_i,
      .out_valid_o,
      .out_ready_i,
      .out_o,
      .map_req_valid_o   (map_req_valid),
      .map_req_ready_i   (map_req_ready),
      .map_req_o         (map_req),
      .map_rsp_valid_i   (map_rsp_valid),
      .map_rsp_i         (map_rsp),
      .store_req_valid_o (store_req_valid),
      .store_req_ready_i (store_req_ready),
      .store_req_o       (store_req),
      .store_rsp_valid_i (store_rsp_valid),
      .store_rsp_i       (store_rsp),
      .free_avail_i      (free_avail),
      .free_two_i        (free_two),
      .free_head_i       (free_head),
      .walk_start_o      (walk_start),
      .walk_req_o        (walk_req),
      .walk_valid_i      (walk_valid),
      .walk_ready_o      (walk_ready),
      .walk_i            (walk),
      .walk_stop_o       (walk_stop),
      .lx_req_valid_o    (lx_req_valid),
      .lx_req_ready_i    (lx_req_ready),
      .lx_req_o          (lx_req),
      .lx_rsp_valid_i    (lx_rsp_valid),
      .lx_rsp_i          (lx_rsp),
      .tob_instr_o       (tob_instr),
      .tob_side_o        (tob_side),
      .tob_valid_i       (tob_valid),
      .tob_slot_i        (tob_slot),
      .tc_read_valid_o   (tc_read_valid),
      .tc_read_instr_o   (tc_read_instr),
      .tc_read_rec_i     (tc_read_rec),
      .tc_halt_i         (tc_halt),
      .tc_cmd_valid_o    (tc_cmd_valid),
      .tc_cmd_code_o     (tc_cmd_code),
      .tc_cmd_instr_o    (tc_cmd_instr),
      .tc_cmd_arg_o      (tc_cmd_arg),
      .tc_cmd_done_i     (tc_cmd_done),
      .tc_cmd_reason_i   (tc_cmd_reason),
      .tc_cmd_recenter_i (tc_cmd_recenter),
      .tc_cmd_to_continuous_i(tc_to_continuous),
      .tc_cmd_state_i    (tc_cmd_state),
      .tc_cmd_ref_price_i(tc_cmd_ref_price),
      .tc_cmd_base_i     (tc_cmd_base),
      .tc_cmd_old_base_i (tc_cmd_old_base),
      .tc_cmd_commit_o   (tc_cmd_commit),
      .tc_halt_set_o     (tc_halt_set),
      .tc_halt_clear_o   (tc_halt_clear),
      .tc_last_valid_o   (tc_last_valid),
      .tc_last_instr_o   (tc_last_instr),
      .tc_last_price_o   (tc_last_price),
      .vi_enter_o        (vi_enter),
      .vi_end_commit_o   (tc_vi_end_commit),
      .vi_instr_o        (tc_vi_instr),
      .tc_tick_o         (tc_tick),
      .vi_end_i          (tc_vi_end)
  );

  ame_order_map u_order_map (
      .clk_i,
      .rst_ni,
      .init_done_o(map_init_done),
      .req_valid_i(map_req_valid),
      .req_ready_o(map_req_ready),
      .req_i      (map_req),
      .rsp_valid_o(map_rsp_valid),
      .rsp_o      (map_rsp)
  );

  ame_order_store #(
      .FeatIceberg(FeatIceberg)
  ) u_order_store (
      .clk_i,
      .rst_ni,
      .init_done_o (store_init_done),
      .req_valid_i (store_req_valid),
      .req_ready_o (store_req_ready),
      .req_i       (store_req),
      .rsp_valid_o (store_rsp_valid),
      .rsp_o       (store_rsp),
      .free_avail_o(free_avail),
      .free_two_o  (free_two),
      .free_head_o (free_head)
  );

  ame_level_index #(
      .FeatAuction(FeatAuction)
  ) u_level_index (
      .clk_i,
      .rst_ni,
      .init_done_o     (lx_init_done),
      .req_valid_i     (lx_req_valid),
      .req_ready_o     (lx_req_ready),
      .req_i           (lx_req),
      .rsp_valid_o     (lx_rsp_valid),
      .rsp_o           (lx_rsp),
      .walk_start_i    (walk_start),
      .walk_req_i      (walk_req),
      .walk_valid_o    (walk_valid),
      .walk_ready_i    (walk_ready),
      .walk_o          (walk),
      .walk_stop_i     (walk_stop),
      .tob_instr_i     (tob_instr),
      .tob_side_i      (tob_side),
      .tob_valid_o     (tob_valid),
      .tob_slot_o      (tob_slot)
  );

  ame_trading_ctrl #(
      .FeatAuction(FeatAuction),
      .FeatIceberg(FeatIceberg)
  ) u_trading_ctrl (
      .clk_i,
      .rst_ni,
      .init_done_o    (tc_init_done),
      .read_valid_i   (tc_read_valid),
      .read_instr_i   (tc_read_instr),
      .read_rec_o     (tc_read_rec),
      .halt_o         (tc_halt),
      .cmd_valid_i    (tc_cmd_valid),
      .cmd_code_i     (tc_cmd_code),
      .cmd_instr_i    (tc_cmd_instr),
      .cmd_arg_i      (tc_cmd_arg),
      .cmd_done_o     (tc_cmd_done),
      .cmd_reason_o   (tc_cmd_reason),
      .cmd_recenter_o (tc_cmd_recenter),
      .cmd_state_o    (tc_cmd_state),
      .cmd_ref_price_o(tc_cmd_ref_price),
      .cmd_base_o     (tc_cmd_base),
      .cmd_old_base_o (tc_cmd_old_base),
      .cmd_commit_i   (tc_cmd_commit),
      .halt_set_i     (tc_halt_set),
      .halt_clear_i   (tc_halt_clear),
      .last_valid_i   (tc_last_valid),
      .last_instr_i   (tc_last_instr),
      .last_price_i   (tc_last_price),
      .cmd_to_continuous_o(tc_to_continuous),
      .vi_enter_i     (vi_enter),
      .vi_end_commit_i(tc_vi_end_commit),
      .vi_instr_i     (tc_vi_instr),
      .tick_i         (tc_tick),
      .vi_end_o       (tc_vi_end)
  );

endmodule
