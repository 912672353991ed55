// Instrument table, trading-state machine, volatility interruption counts and global halt flag.
//
// The 64 instrument records are kept in flops so that the match engine can read any record
// combinationally one cycle after naming it, every field resets without an init pass and every
// interruption count can move on the same tick. A command is evaluated in the cycle after
// cmd_valid_i and its result is held until the next command; the match engine commits it
// (cmd_commit_i) once any level-index check has passed.

`include "ame_assert.svh"

module ame_trading_ctrl
  import ame_pkg::*;
#(
    parameter bit FeatAuction = DefFeatAuction,
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       read_valid_i,
    input  instr_t     read_instr_i,
    output instr_rec_t read_rec_o,
    output logic       halt_o,

    input  logic                cmd_valid_i,
    input  event_code_e         cmd_code_i,
    input  logic         [ 7:0] cmd_instr_i,
    input  logic         [63:0] cmd_arg_i,
    output logic                cmd_done_o,
    output reason_e             cmd_reason_o,
    output logic                cmd_recenter_o,
    output instr_state_e        cmd_state_o,
    output price_t              cmd_ref_price_o,
    output price_t              cmd_base_o,
    output price_t              cmd_old_base_o,
    output logic                cmd_to_continuous_o,
    input  logic                cmd_commit_i,

    input logic halt_set_i,
    input logic halt_clear_i,

    input logic   last_valid_i,
    input instr_t last_instr_i,
    input price_t last_price_i,

    input  logic                  vi_enter_i,
    input  logic                  vi_end_commit_i,
    input  instr_t                vi_instr_i,
    input  logic                  tick_i,
    output logic   [NumInstr-1:0] vi_end_o
);

  localparam instr_rec_t ResetRec = '{
      state: INSTR_CLOSED,
      halted_from: INSTR_CLOSED,
      base: '0,
      tick_shift: '0,
      static_band: '0,
      dynamic_band: '0,
      max_qty: '0,
      iceberg_shift: '0,
      ref_price: '0,
      last_price: '0,
      vi_ticks: '0,
      vi_count: '0
  };

  localparam logic [7:0] CountMax = '1;

  instr_rec_t                 table_q           [NumInstr];
  instr_t                     read_instr_q;
  logic                       halt_q;
  logic        [NumInstr-1:0] vi_end_q;

  logic                       cmd_done_q;
  event_code_e                cmd_code_q;
  logic        [         7:0] cmd_instr_q;
  logic        [        63:0] cmd_arg_q;
  instr_rec_t                 cmd_old_q;

  instr_rec_t                 cmd_new;
  instr_rec_t                 cmd_store;
  logic        [         4:0] iceberg_shift     [NumInstr];
  logic                       cmd_ok;
  logic                       cmd_recenter;
  logic                       cmd_to_continuous;

  logic        [NumInstr-1:0] vi_counting;
  logic        [         7:0] vi_count_next     [NumInstr];
  logic        [NumInstr-1:0] vi_ending;

  // Read port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_instr_q <= '0;
    end else if (read_valid_i) begin
      read_instr_q <= read_instr_i;
    end
  end

  always_comb begin
    read_rec_o               = table_q[read_instr_q];
    read_rec_o.iceberg_shift = iceberg_shift[read_instr_q];
  end

  assign halt_o = halt_q;

  // Command capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_done_q  <= 1'b0;
      cmd_code_q  <= EV_NONE;
      cmd_instr_q <= '0;
      cmd_arg_q   <= '0;
      cmd_old_q   <= ResetRec;
    end else begin
      cmd_done_q <= cmd_valid_i;
      if (cmd_valid_i) begin
        cmd_code_q  <= cmd_code_i;
        cmd_instr_q <= cmd_instr_i;
        cmd_arg_q   <= cmd_arg_i;
        cmd_old_q   <= table_q[cmd_instr_i[InstrW-1:0]];

        cmd_old_q.iceberg_shift <= iceberg_shift[cmd_instr_i[InstrW-1:0]];
      end
    end
  end

  // Command evaluation
  always_comb begin
    cmd_new           = cmd_old_q;
    cmd_ok            = 1'b1;
    cmd_recenter      = 1'b0;
    cmd_to_continuous = 1'b0;

    unique case (cmd_code_q)
      CMD_INSTR_STATE: begin
        unique case (cmd_arg_q[2:0])
          STATE_CMD_CLOSE: cmd_new.state = INSTR_CLOSED;
          STATE_CMD_PREOPEN: begin
            cmd_ok        = cmd_old_q.state == INSTR_CLOSED;
            cmd_new.state = INSTR_PREOPEN;
          end
          STATE_CMD_OPEN: begin
            cmd_ok = !halt_q &&
                (cmd_old_q.state == INSTR_CLOSED || cmd_old_q.state == INSTR_PREOPEN);
            cmd_new.state = INSTR_CONTINUOUS;
            cmd_to_continuous = 1'b1;
          end
          STATE_CMD_HALT: begin
            cmd_ok = cmd_old_q.state == INSTR_PREOPEN || cmd_old_q.state == INSTR_CONTINUOUS ||
                cmd_old_q.state == INSTR_VOLATILITY;
            cmd_new.state = INSTR_HALTED;
            cmd_new.halted_from = cmd_old_q.state;
          end
          STATE_CMD_RESUME: begin
            cmd_ok            = !halt_q && cmd_old_q.state == INSTR_HALTED;
            cmd_new.state     = cmd_old_q.halted_from;
            cmd_to_continuous = cmd_old_q.halted_from == INSTR_CONTINUOUS;
          end
          default:         cmd_ok = 1'b0;
        endcase
      end
      CMD_KILL_INSTR: begin
        cmd_new.state = INSTR_HALTED;
        if (cmd_old_q.state != INSTR_HALTED) begin
          cmd_new.halted_from = cmd_old_q.state;
        end
      end
      CMD_SET_TICK: cmd_new.tick_shift = cmd_arg_q[4:0];
      CMD_SET_BANDS: begin
        cmd_new.static_band  = cmd_arg_q[31:0];
        cmd_new.dynamic_band = cmd_arg_q[63:32];
      end
      CMD_SET_LIMITS: begin
        cmd_new.max_qty       = cmd_arg_q[31:0];
        cmd_new.iceberg_shift = cmd_arg_q[36:32];
        cmd_new.vi_ticks      = cmd_arg_q[47:40];
      end
      CMD_SET_REF_PRICE: begin
        cmd_new.ref_price  = price_t'(cmd_arg_q[31:0]);
        cmd_new.last_price = price_t'(cmd_arg_q[31:0]);
      end
      CMD_RECENTER: begin
        cmd_ok = cmd_arg_q[5:0] == '0 && (cmd_old_q.state == INSTR_HALTED ||
            cmd_old_q.state == INSTR_PREOPEN || cmd_old_q.state == INSTR_CLOSED);
        cmd_recenter = 1'b1;
        cmd_new.base = price_t'(cmd_arg_q[31:0]);
      end
      default:      cmd_ok = 1'b0;
    endcase

    if (cmd_instr_q[7:InstrW] != '0) begin
      cmd_ok = 1'b0;
    end
  end

  assign cmd_done_o          = cmd_done_q;
  assign cmd_reason_o        = cmd_ok ? RSN_NONE : RSN_BAD_COMMAND;
  assign cmd_recenter_o      = cmd_ok && cmd_recenter;
  assign cmd_state_o         = cmd_new.state;
  assign cmd_ref_price_o     = cmd_new.ref_price;
  assign cmd_base_o          = cmd_new.base;
  assign cmd_old_base_o      = cmd_old_q.base;

  // Without the auction no book can cross, so no move needs an uncross
  assign cmd_to_continuous_o = FeatAuction && cmd_ok && cmd_to_continuous;

  // Iceberg ratio shifts
  // The shifts live in their own array so that a build without icebergs has
  // none. The table's own field is always written 0 and is removed.
  always_comb begin
    cmd_store               = cmd_new;
    cmd_store.iceberg_shift = '0;
  end

  if (FeatIceberg) begin : g_iceberg
    logic [4:0] shift_q[NumInstr];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < NumInstr; i++) begin
          shift_q[i] <= '0;
        end
      end else if (cmd_commit_i) begin
        shift_q[cmd_instr_q[InstrW-1:0]] <= cmd_new.iceberg_shift;
      end
    end

    assign iceberg_shift = shift_q;
  end else begin : g_no_iceberg
    for (genvar i = 0; i < NumInstr; i++) begin : g_instr
      assign iceberg_shift[i] = '0;
    end
  end

  // Interruption counts
  always_comb begin
    for (int i = 0; i < NumInstr; i++) begin
      vi_counting[i]   = table_q[i].state == INSTR_VOLATILITY && !halt_q;
      vi_count_next[i] = table_q[i].vi_count == CountMax ? CountMax : table_q[i].vi_count + 8'd1;
      vi_ending[i]     = vi_counting[i] && (vi_count_next[i] >= table_q[i].vi_ticks);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vi_end_q <= '0;
    end else if (tick_i) begin
      vi_end_q <= vi_ending;
    end
  end

  assign vi_end_o = vi_end_q;

  // Table and halt flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumInstr; i++) begin
        table_q[i] <= ResetRec;
      end
      halt_q <= 1'b0;
    end else begin
      if (tick_i) begin
        for (int i = 0; i < NumInstr; i++) begin
          if (vi_counting[i]) begin
            table_q[i].vi_count <= vi_count_next[i];
          end
        end
      end

      // The count captured with the command goes back unchanged, which is exact because ticks
      // and band breaches are sequenced items of their own and never fall inside a command
      if (cmd_commit_i) begin
        table_q[cmd_instr_q[InstrW-1:0]] <= cmd_store;
      end else if (last_valid_i) begin
        table_q[last_instr_i].last_price <= last_price_i;
      end

      if (vi_enter_i) begin
        table_q[vi_instr_i].state    <= INSTR_VOLATILITY;
        table_q[vi_instr_i].vi_count <= '0;
      end else if (vi_end_commit_i) begin
        table_q[vi_instr_i].state <= INSTR_CONTINUOUS;
      end

      if (halt_set_i) begin
        halt_q <= 1'b1;
      end else if (halt_clear_i) begin
        halt_q <= 1'b0;
      end
    end
  end

  // Handshake rules
  `AME_ASSERT(CommitNeedsGoodCommand, cmd_commit_i |-> cmd_ok, clk_i, rst_ni)
  `AME_ASSERT(CommitNotWithLastPrice, !(cmd_commit_i && last_valid_i), clk_i, rst_ni)
  `AME_ASSERT(CommandNotDuringCommit, !(cmd_commit_i && cmd_valid_i), clk_i, rst_ni)

  // Interruption rules
  `AME_ASSERT(EnterFromContinuous, vi_enter_i |-> table_q[vi_instr_i].state == INSTR_CONTINUOUS,
              clk_i, rst_ni)
  `AME_ASSERT(
      EndOnlyWhenMarked,
      vi_end_commit_i |-> vi_end_q[vi_instr_i] && table_q[vi_instr_i].state == INSTR_VOLATILITY,
      clk_i, rst_ni)
  `AME_ASSERT(EnterNotWithEnd, !(vi_enter_i && vi_end_commit_i), clk_i, rst_ni)
  `AME_ASSERT(InterruptionNotWithCommit,
              !((vi_enter_i || vi_end_commit_i || tick_i) && cmd_commit_i), clk_i, rst_ni)

endmodule
