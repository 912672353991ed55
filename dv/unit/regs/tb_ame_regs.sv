// Testbench wrapper that flattens the per-port arrays of ame_regs
module tb_ame_regs
  import ame_pkg::*;
#(
    parameter bit FeatAuction  = DefFeatAuction,
    parameter bit FeatIceberg  = DefFeatIceberg,
    parameter bit FeatStp      = DefFeatStp,
    parameter bit FeatSnapshot = DefFeatSnapshot
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic     [   ApbAddrW-1:0] paddr_i,
    input  logic     [   ApbDataW-1:0] pwdata_i,
    input  logic     [            3:0] pstrb_i,
    input  logic     [            2:0] pprot_i,
    output logic                       pready_o,
    output logic     [   ApbDataW-1:0] prdata_o,
    output logic                       pslverr_o,
    input  logic                       init_done_i,
    input  logic                       journal_stall_i,
    input  logic     [ 3*NumPorts-1:0] port_state_i,
    input  logic     [   NumPorts-1:0] port_enabled_i,
    output logic                       port_enable_write_o,
    output logic     [            7:0] port_enable_data_o,
    output ts_t                        silence_bound_o,
    output ts_t                        future_bound_o,
    output ts_t                        tick_interval_o,
    output logic     [            7:0] high_water_o,
    output logic     [           31:0] stall_bound_o,
    output logic     [            7:0] snapshot_depth_o,
    output logic     [32*NumPorts-1:0] session_cfg_o,
    output logic                       cmd_valid_o,
    input  logic                       cmd_ready_i,
    output command_t                   cmd_o,
    input  logic     [   NumPorts-1:0] ingress_drop_i,
    input  logic     [   NumPorts-1:0] egress_drop_i,
    input  logic                       released_i,
    input  logic                       session_reject_i
);

  port_state_e  port_state  [NumPorts];
  session_cfg_t session_cfg [NumPorts];
  logic         ingress_drop[NumPorts];
  logic         egress_drop [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : gen_flatten
    assign port_state[p]           = port_state_e'(port_state_i[3*p+:3]);
    assign session_cfg_o[32*p+:32] = session_cfg[p];
    assign ingress_drop[p]         = ingress_drop_i[p];
    assign egress_drop[p]          = egress_drop_i[p];
  end

  ame_regs #(
      .FeatAuction (FeatAuction),
      .FeatIceberg (FeatIceberg),
      .FeatStp     (FeatStp),
      .FeatSnapshot(FeatSnapshot)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .pready_o           (pready_o),
      .prdata_o           (prdata_o),
      .pslverr_o          (pslverr_o),
      .init_done_i        (init_done_i),
      .journal_stall_i    (journal_stall_i),
      .port_state_i       (port_state),
      .port_enabled_i     (port_enabled_i),
      .port_enable_write_o(port_enable_write_o),
      .port_enable_data_o (port_enable_data_o),
      .silence_bound_o    (silence_bound_o),
      .future_bound_o     (future_bound_o),
      .tick_interval_o    (tick_interval_o),
      .high_water_o       (high_water_o),
      .stall_bound_o      (stall_bound_o),
      .snapshot_depth_o   (snapshot_depth_o),
      .session_cfg_o      (session_cfg),
      .cmd_valid_o        (cmd_valid_o),
      .cmd_ready_i        (cmd_ready_i),
      .cmd_o              (cmd_o),
      .ingress_drop_i     (ingress_drop),
      .egress_drop_i      (egress_drop),
      .released_i         (released_i),
      .session_reject_i   (session_reject_i)
  );

endmodule
