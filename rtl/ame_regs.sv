`include "ame_assert.svh"

// APB4 register file with the command queue that feeds the sequencer. We
// decode the address in the setup phase and register the read data and the
// error flag, so prdata_o and pslverr_o come from flops and a write in the
// access phase only has to check the registered flag. An access completes in
// its first access cycle, unless its setup phase fell in reset, when it takes
// one wait state to decode again.
module ame_regs
  import ame_pkg::*;
#(
    parameter bit FeatAuction  = DefFeatAuction,
    parameter bit FeatIceberg  = DefFeatIceberg,
    parameter bit FeatStp      = DefFeatStp,
    parameter bit FeatSnapshot = DefFeatSnapshot
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    // Writes are whole words, so strobes and protection bits are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // Status
    input logic                       init_done_i,
    input logic                       journal_stall_i,
    input port_state_e                port_state_i   [NumPorts],
    input logic        [NumPorts-1:0] port_enabled_i,

    // Configuration
    output logic                port_enable_write_o,
    output logic         [ 7:0] port_enable_data_o,
    output ts_t                 silence_bound_o,
    output ts_t                 future_bound_o,
    output ts_t                 tick_interval_o,
    output logic         [ 7:0] high_water_o,
    output logic         [31:0] stall_bound_o,
    output logic         [ 7:0] snapshot_depth_o,
    output session_cfg_t        session_cfg_o      [NumPorts],

    // Commands
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output command_t cmd_o,

    // Counted events
    input logic ingress_drop_i  [NumPorts],
    input logic egress_drop_i   [NumPorts],
    input logic released_i,
    input logic session_reject_i
);

  // Register map
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrFeatures = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrPortEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrSilenceLo = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrSilenceHi = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrFutureLo = 12'h01c;
  localparam logic [ApbAddrW-1:0] AddrFutureHi = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrTickLo = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrTickHi = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrHighWater = 12'h02c;
  localparam logic [ApbAddrW-1:0] AddrStallBound = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrSnapshotDepth = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrSessionCfg = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrCmdArgLo = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrCmdArgHi = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrCmd = 12'h068;
  localparam logic [ApbAddrW-1:0] AddrCmdLevel = 12'h06c;
  localparam logic [ApbAddrW-1:0] AddrReleasedLo = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrReleasedHi = 12'h084;
  localparam logic [ApbAddrW-1:0] AddrSessionRejects = 12'h088;
  localparam logic [ApbAddrW-1:0] AddrDropCount = 12'h100;
  localparam logic [ApbAddrW-1:0] AddrEgressDrop = 12'h120;

  localparam logic [31:0] IdValue = 32'h414d_4531;
  localparam logic [7:0] HighWaterReset = 8'd224;
  localparam int unsigned CmdDepth = 8;
  localparam int unsigned CmdLevelW = $clog2(CmdDepth + 1);

  // Stored registers
  logic         [         31:0] silence_lo_q;
  logic         [         31:0] silence_hi_q;
  logic         [         31:0] future_lo_q;
  logic         [         31:0] future_hi_q;
  logic         [         31:0] tick_lo_q;
  logic         [         31:0] tick_hi_q;
  logic         [          7:0] high_water_q;
  logic         [         31:0] stall_bound_q;
  logic         [          7:0] snapshot_depth_q;
  session_cfg_t                 session_cfg_q        [NumPorts];
  logic         [         31:0] cmd_arg_lo_q;
  logic         [         31:0] cmd_arg_hi_q;

  // Counters
  logic         [         31:0] released_lo_q;
  logic         [         31:0] released_hi_q;
  logic                         released_carry_q;
  logic         [         31:0] released_hi_shadow_q;
  logic         [         31:0] session_rejects_q;
  logic         [         31:0] drop_count_q         [NumPorts];
  logic         [         31:0] egress_drop_q        [NumPorts];

  // Bus
  logic                         setup;
  logic                         access;
  logic                         capture;
  logic                         captured_q;
  logic                         complete;
  logic                         write_ok;
  logic         [         31:0] prdata_q;
  logic                         pslverr_q;
  logic                         port_enable_write_q;
  logic         [          7:0] port_enable_data_q;

  // Decode
  logic                         decode_hit;
  logic                         decode_read_only;
  logic         [         31:0] decode_data;
  logic         [          2:0] decode_index;
  logic                         cmd_write;
  logic                         cmd_code_ok;
  logic                         cmd_push;
  logic                         cmd_push_ready;
  logic         [          7:0] port_live;
  logic         [          7:0] port_dead;
  command_t                     cmd_new;
  logic         [CmdLevelW-1:0] cmd_level;

  assign setup    = psel_i && !penable_i;
  assign access   = psel_i && penable_i;
  assign capture  = psel_i && !captured_q;
  assign complete = access && captured_q;
  assign write_ok = complete && pwrite_i && !pslverr_q;

  // Decode state of the transfer in flight. It is clear in reset, so a
  // transfer whose setup phase fell in reset decodes again in its first
  // access cycle out of reset, with pready low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
    end else begin
      captured_q <= capture || (captured_q && !complete);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_status
    assign port_live[p] = port_state_i[p] == PORT_LIVE;
    assign port_dead[p] = port_state_i[p] == PORT_DEAD;
  end

  // Address decode
  assign decode_index = paddr_i[4:2];

  always_comb begin
    decode_hit       = 1'b1;
    decode_read_only = 1'b0;
    decode_data      = '0;
    if (paddr_i[1:0] != 2'b00) begin
      decode_hit = 1'b0;
    end else if (paddr_i[ApbAddrW-1:5] == AddrSessionCfg[ApbAddrW-1:5]) begin
      decode_data = session_cfg_q[decode_index];
    end else if (paddr_i[ApbAddrW-1:5] == AddrDropCount[ApbAddrW-1:5]) begin
      decode_read_only = 1'b1;
      decode_data      = drop_count_q[decode_index];
    end else if (paddr_i[ApbAddrW-1:5] == AddrEgressDrop[ApbAddrW-1:5]) begin
      decode_read_only = 1'b1;
      decode_data      = egress_drop_q[decode_index];
    end else begin
      unique case (paddr_i)
        AddrId: begin
          decode_read_only = 1'b1;
          decode_data      = IdValue;
        end
        AddrFeatures: begin
          decode_read_only = 1'b1;
          decode_data      = {28'd0, FeatSnapshot, FeatStp, FeatIceberg, FeatAuction};
        end
        AddrStatus: begin
          decode_read_only = 1'b1;
          decode_data      = {8'd0, port_dead, port_live, 6'd0, journal_stall_i, init_done_i};
        end
        AddrPortEnable:    decode_data = 32'(port_enabled_i);
        AddrSilenceLo:     decode_data = silence_lo_q;
        AddrSilenceHi:     decode_data = silence_hi_q;
        AddrFutureLo:      decode_data = future_lo_q;
        AddrFutureHi:      decode_data = future_hi_q;
        AddrTickLo:        decode_data = tick_lo_q;
        AddrTickHi:        decode_data = tick_hi_q;
        AddrHighWater:     decode_data = {24'd0, high_water_q};
        AddrStallBound:    decode_data = stall_bound_q;
        AddrSnapshotDepth: decode_data = {24'd0, snapshot_depth_q};
        AddrCmdArgLo:      decode_data = cmd_arg_lo_q;
        AddrCmdArgHi:      decode_data = cmd_arg_hi_q;
        AddrCmd:           decode_data = '0;
        AddrCmdLevel: begin
          decode_read_only = 1'b1;
          decode_data      = 32'(cmd_level);
        end
        AddrReleasedLo: begin
          decode_read_only = 1'b1;
          decode_data      = released_lo_q;
        end
        AddrReleasedHi: begin
          decode_read_only = 1'b1;
          decode_data      = released_hi_shadow_q;
        end
        AddrSessionRejects: begin
          decode_read_only = 1'b1;
          decode_data      = session_rejects_q;
        end
        default:           decode_hit = 1'b0;
      endcase
    end
  end

  // The queue can only drain between setup and access, so a push that found
  // room in setup still has it.
  assign cmd_write = pwrite_i && paddr_i == AddrCmd;
  assign cmd_code_ok = pwdata_i[7:0] >= 8'(CMD_INSTR_STATE) && pwdata_i[7:0] <= 8'(CMD_RESUME_ALL) &&
      pwdata_i[23:16] < 8'(NumPorts);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (capture) begin
      prdata_q <= pwrite_i ? '0 : decode_data;
      pslverr_q <= !decode_hit || (pwrite_i && decode_read_only) ||
          (cmd_write && (!cmd_push_ready || !cmd_code_ok));
    end
  end

  assign pready_o  = captured_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // Register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silence_lo_q  <= '0;
      silence_hi_q  <= '0;
      future_lo_q   <= '0;
      future_hi_q   <= '0;
      tick_lo_q     <= '0;
      tick_hi_q     <= '0;
      high_water_q  <= HighWaterReset;
      stall_bound_q <= '0;
      cmd_arg_lo_q  <= '0;
      cmd_arg_hi_q  <= '0;
      for (int s = 0; s < NumPorts; s++) begin
        session_cfg_q[s] <= '0;
      end
    end else if (write_ok) begin
      if (paddr_i[ApbAddrW-1:5] == AddrSessionCfg[ApbAddrW-1:5]) begin
        session_cfg_q[decode_index] <= pwdata_i;
      end

      unique case (paddr_i)
        AddrSilenceLo: silence_lo_q <= pwdata_i;
        AddrSilenceHi: silence_hi_q <= pwdata_i;
        AddrFutureLo: future_lo_q <= pwdata_i;
        AddrFutureHi: future_hi_q <= pwdata_i;
        AddrTickLo: tick_lo_q <= pwdata_i;
        AddrTickHi: tick_hi_q <= pwdata_i;
        AddrHighWater: high_water_q <= pwdata_i[7:0];
        AddrStallBound: stall_bound_q <= pwdata_i;
        AddrCmdArgLo: cmd_arg_lo_q <= pwdata_i;
        AddrCmdArgHi: cmd_arg_hi_q <= pwdata_i;
        default: ;
      endcase
    end
  end

  // Snapshot depth, a constant 0 without the snapshot option. Writes are
  // still taken without an error.
  if (FeatSnapshot) begin : gen_snapshot_depth
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snapshot_depth_q <= '0;
      end else if (write_ok && paddr_i == AddrSnapshotDepth) begin
        snapshot_depth_q <= pwdata_i[7:0];
      end
    end
  end else begin : gen_no_snapshot_depth
    assign snapshot_depth_q = '0;
  end

  // Port enable pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_enable_write_q <= 1'b0;
      port_enable_data_q  <= '0;
    end else begin
      port_enable_write_q <= write_ok && paddr_i == AddrPortEnable;
      if (write_ok && paddr_i == AddrPortEnable) begin
        port_enable_data_q <= pwdata_i[7:0];
      end
    end
  end

  assign port_enable_write_o = port_enable_write_q;
  assign port_enable_data_o  = port_enable_data_q;
  assign silence_bound_o     = {silence_hi_q, silence_lo_q};
  assign future_bound_o      = {future_hi_q, future_lo_q};
  assign tick_interval_o     = {tick_hi_q, tick_lo_q};
  assign high_water_o        = high_water_q;
  assign stall_bound_o       = stall_bound_q;
  assign snapshot_depth_o    = snapshot_depth_q;
  assign session_cfg_o       = session_cfg_q;

  // Command queue
  assign cmd_push            = write_ok && cmd_write;

  always_comb begin
    cmd_new.code       = event_code_e'(pwdata_i[7:0]);
    cmd_new.instrument = pwdata_i[15:8];
    cmd_new.session    = pwdata_i[23:16];
    cmd_new.arg        = {cmd_arg_hi_q, cmd_arg_lo_q};
  end

  ame_fifo #(
      .DEPTH     (CmdDepth),
      .WIDTH     ($bits(command_t)),
      .RAM_BACKED(1'b0)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(cmd_push),
      .push_ready_o(cmd_push_ready),
      .push_data_i (cmd_new),
      .pop_valid_o (cmd_valid_o),
      .pop_ready_i (cmd_ready_i),
      .pop_data_o  (cmd_o),
      .level_o     (cmd_level)
  );

  // Counters
  //
  // RELEASED is 64 bits wide, so the carry into the high word is taken one
  // cycle late to keep each add at 32 bits. A read of the low word copies the
  // high word in its access cycle, by which time any carry that belongs to
  // the low value read has landed, and the high word reads that copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_lo_q        <= '0;
      released_hi_q        <= '0;
      released_carry_q     <= 1'b0;
      released_hi_shadow_q <= '0;
      session_rejects_q    <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        drop_count_q[p]  <= '0;
        egress_drop_q[p] <= '0;
      end
    end else begin
      released_carry_q <= released_i && released_lo_q == '1;
      if (released_i) begin
        released_lo_q <= released_lo_q + 32'd1;
      end
      if (released_carry_q) begin
        released_hi_q <= released_hi_q + 32'd1;
      end
      if (complete && !pwrite_i && paddr_i == AddrReleasedLo) begin
        released_hi_shadow_q <= released_hi_q;
      end

      if (session_reject_i) begin
        session_rejects_q <= session_rejects_q + 32'd1;
      end

      for (int p = 0; p < NumPorts; p++) begin
        if (ingress_drop_i[p]) begin
          drop_count_q[p] <= drop_count_q[p] + 32'd1;
        end
        if (egress_drop_i[p]) begin
          egress_drop_q[p] <= egress_drop_q[p] + 32'd1;
        end
      end
    end
  end

  // APB protocol
  `AME_ASSERT_KNOWN(PselKnown_A, psel_i, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(PenableKnown_A, psel_i ? penable_i : 1'b0, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(SetupKnown_A, psel_i ? {pwrite_i, paddr_i} : '0, clk_i, rst_ni)
  `AME_ASSERT(PenableNeedsPsel_A, penable_i |-> psel_i, clk_i, rst_ni)
  `AME_ASSERT(AccessAfterSetup_A, access |-> $past(psel_i), clk_i, rst_ni)
  `AME_ASSERT(SetupThenAccess_A, setup |=> access, clk_i, rst_ni)
  `AME_ASSERT(AccessWaitsOnce_A, access && !pready_o |=> access && pready_o, clk_i, rst_ni)
  `AME_ASSERT(AccessStable_A, access |-> $stable(paddr_i) && $stable(pwrite_i)
                              && (!pwrite_i || $stable(pwdata_i)), clk_i, rst_ni)

  // Outputs
  `AME_ASSERT(PushHasRoom_A, cmd_push |-> cmd_push_ready, clk_i, rst_ni)
  `AME_ASSERT(PushCodeValid_A, cmd_push |-> cmd_code_ok, clk_i, rst_ni)
  `AME_ASSERT_HANDSHAKE(CmdHandshake_A, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `AME_ASSERT(CmdLevelBound_A, cmd_level <= CmdLevelW'(CmdDepth), clk_i, rst_ni)
  `AME_ASSERT(SnapshotDepthOption_A, FeatSnapshot || snapshot_depth_o == '0, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(OutputsKnown_A, {pslverr_o, prdata_o, cmd_valid_o, port_enable_write_o}, clk_i,
                    rst_ni)

endmodule
