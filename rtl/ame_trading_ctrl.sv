// Instrument table, trading-state machine, volatility interruption ends and global halt flag.
//
// The configuration part of each record sits in a 64-entry RAM that is cleared by an init pass
// after reset. The state, last trade price, interruption length and interruption mark of every
// instrument stay in flops, because several engines write them at any time and a tick checks every
// interruption at once. A command reads its record through the RAM, is evaluated a cycle later and
// holds its result until the next command; the match engine commits it (cmd_commit_i) once any
// level-index check has passed. The committed configuration waits in a one-entry write buffer for
// a cycle in which no engine reads, and every read of its instrument is answered from the buffer.

`include "ame_assert.svh"

module ame_trading_ctrl
  import ame_pkg::*;
#(
    parameter bit FeatAuction = DefFeatAuction,
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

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

  // Tick numbers are one bit wider than the longest interruption, so the sign of a difference
  // tells whether an end has been reached
  localparam int unsigned MarkW = 9;

  typedef logic [MarkW-1:0] mark_t;

  typedef struct packed {
    instr_state_e halted_from;
    price_t       base;
    logic [4:0]   tick_shift;
    qty_t         static_band;
    qty_t         dynamic_band;
    qty_t         max_qty;
    logic [4:0]   iceberg_shift;
    price_t       ref_price;
  } instr_cfg_t;

  localparam int unsigned CfgW = $bits(instr_cfg_t);

  // Configuration RAM
  logic                      init_busy;
  instr_t                    init_addr;
  logic                      ram_req;
  logic                      ram_we;
  instr_t                    ram_addr;
  instr_cfg_t                ram_wdata;
  logic       [  CfgW-1:0]   ram_rdata;

  // Record read
  instr_t                    read_instr_q;
  logic                      fresh_q;
  instr_cfg_t                hold_q;
  instr_cfg_t                read_cfg;
  logic                      pend_hit_q;

  // Write buffer
  logic                      pend_valid_q;
  instr_t                    pend_instr_q;
  instr_cfg_t                pend_cfg_q;
  logic                      pend_valid_d;
  instr_t                    pend_instr_d;
  logic                      drain;

  // Command read
  logic                      cap_wait_q;
  logic                      cap_read;
  logic                      cap_fresh_q;
  instr_cfg_t                cap_cfg;
  instr_rec_t                cap_rec;

  // Flop fields
  instr_state_e              state_q         [NumInstr];
  price_t                    last_q          [NumInstr];
  logic       [       7:0]   ticks_q         [NumInstr];
  mark_t                     mark_q          [NumInstr];
  logic                      halt_q;
  mark_t                     now_q;
  logic       [NumInstr-1:0] vi_end_q;
  logic       [NumInstr-1:0] vi_reached;
  mark_t                     now_next;

  // Command
  logic                      cmd_done_q;
  event_code_e               cmd_code_q;
  logic       [       7:0]   cmd_instr_q;
  logic       [      63:0]   cmd_arg_q;
  instr_rec_t                cmd_old_q;
  mark_t                     cmd_mark_q;
  instr_t                    cmd_index;
  // The table keeps no count field, the mark stands for it
  /* verilator lint_off UNUSEDSIGNAL */
  instr_rec_t                cmd_new;
  /* verilator lint_on UNUSEDSIGNAL */
  mark_t                     cmd_count;
  mark_t                     cmd_mark;
  logic                      cmd_ok;
  logic                      cmd_recenter;
  logic                      cmd_to_continuous;

  // Interruption length, with 0 counted as 1
  function automatic mark_t length(logic [7:0] ticks);
    return ticks == '0 ? mark_t'(1) : mark_t'(ticks);
  endfunction

  assign cmd_index = cmd_instr_q[InstrW-1:0];

  ame_init_counter #(
      .Depth(NumInstr)
  ) u_init (
      .clk_i,
      .rst_ni,
      .busy_o(init_busy),
      .addr_o(init_addr)
  );

  assign init_done_o = !init_busy;

  // Port schedule
  // Engine reads win, then the buffered write, then the command read. Draining first means that a
  // command never reads a record that still waits in the buffer.
  assign drain    = !init_busy && !read_valid_i && pend_valid_q;
  assign cap_read = !init_busy && !read_valid_i && !pend_valid_q && cap_wait_q;

  always_comb begin
    ram_req   = init_busy || read_valid_i || drain || cap_read;
    ram_we    = init_busy || drain;
    ram_addr  = read_instr_i;
    ram_wdata = pend_cfg_q;
    if (init_busy) begin
      ram_addr  = init_addr;
      ram_wdata = '0;
    end else if (!read_valid_i) begin
      ram_addr = drain ? pend_instr_q : cmd_index;
    end
  end

  ame_ram_sp #(
      .DEPTH(NumInstr),
      .WIDTH(CfgW)
  ) u_cfg_ram (
      .clk_i,
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Record read
  // The record shown stays that of the last instrument read, so a commit to it is shown from the
  // buffer and then kept in hold_q.
  assign pend_valid_d = cmd_commit_i || (pend_valid_q && !drain);
  assign pend_instr_d = cmd_commit_i ? cmd_index : pend_instr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_instr_q <= '0;
      fresh_q      <= 1'b0;
      pend_hit_q   <= 1'b0;
      pend_valid_q <= 1'b0;
      pend_instr_q <= '0;
      pend_cfg_q   <= '0;
      hold_q       <= '0;
    end else begin
      if (read_valid_i) begin
        read_instr_q <= read_instr_i;
      end
      fresh_q      <= read_valid_i;
      pend_hit_q   <= pend_valid_d && pend_instr_d == (read_valid_i ? read_instr_i : read_instr_q);
      pend_valid_q <= pend_valid_d;
      pend_instr_q <= pend_instr_d;
      if (cmd_commit_i) begin
        pend_cfg_q.halted_from   <= cmd_new.halted_from;
        pend_cfg_q.base          <= cmd_new.base;
        pend_cfg_q.tick_shift    <= cmd_new.tick_shift;
        pend_cfg_q.static_band   <= cmd_new.static_band;
        pend_cfg_q.dynamic_band  <= cmd_new.dynamic_band;
        pend_cfg_q.max_qty       <= cmd_new.max_qty;
        pend_cfg_q.iceberg_shift <= FeatIceberg ? cmd_new.iceberg_shift : '0;
        pend_cfg_q.ref_price     <= cmd_new.ref_price;
      end
      hold_q <= read_cfg;
    end
  end

  always_comb begin
    read_cfg = fresh_q ? instr_cfg_t'(ram_rdata) : hold_q;
    if (pend_hit_q) begin
      read_cfg = pend_cfg_q;
    end
  end

  // The engines read neither the interruption length nor a count, so the record shows neither
  always_comb begin
    read_rec_o               = '0;
    read_rec_o.state         = state_q[read_instr_q];
    read_rec_o.halted_from   = read_cfg.halted_from;
    read_rec_o.base          = read_cfg.base;
    read_rec_o.tick_shift    = read_cfg.tick_shift;
    read_rec_o.static_band   = read_cfg.static_band;
    read_rec_o.dynamic_band  = read_cfg.dynamic_band;
    read_rec_o.max_qty       = read_cfg.max_qty;
    read_rec_o.iceberg_shift = FeatIceberg ? read_cfg.iceberg_shift : '0;
    read_rec_o.ref_price     = read_cfg.ref_price;
    read_rec_o.last_price    = last_q[read_instr_q];
  end

  assign halt_o = halt_q;

  // Command capture
  always_comb begin
    cap_cfg               = instr_cfg_t'(ram_rdata);
    cap_rec               = '0;
    cap_rec.state         = state_q[cmd_index];
    cap_rec.halted_from   = cap_cfg.halted_from;
    cap_rec.base          = cap_cfg.base;
    cap_rec.tick_shift    = cap_cfg.tick_shift;
    cap_rec.static_band   = cap_cfg.static_band;
    cap_rec.dynamic_band  = cap_cfg.dynamic_band;
    cap_rec.max_qty       = cap_cfg.max_qty;
    cap_rec.iceberg_shift = cap_cfg.iceberg_shift;
    cap_rec.ref_price     = cap_cfg.ref_price;
    cap_rec.vi_ticks      = ticks_q[cmd_index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_wait_q  <= 1'b0;
      cap_fresh_q <= 1'b0;
      cmd_done_q  <= 1'b0;
      cmd_code_q  <= EV_NONE;
      cmd_instr_q <= '0;
      cmd_arg_q   <= '0;
      cmd_old_q   <= '0;
      cmd_mark_q  <= '0;
    end else begin
      cap_fresh_q <= cap_read;
      cmd_done_q  <= cap_fresh_q;
      if (cmd_valid_i) begin
        cap_wait_q  <= 1'b1;
        cmd_code_q  <= cmd_code_i;
        cmd_instr_q <= cmd_instr_i;
        cmd_arg_q   <= cmd_arg_i;
      end else if (cap_read) begin
        cap_wait_q <= 1'b0;
      end
      if (cap_fresh_q) begin
        cmd_old_q  <= cap_rec;
        cmd_mark_q <= mark_q[cmd_index];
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

  // Interruption mark of the command
  // In the interruption the mark is the tick number that ends it, and while a halt remembers the
  // interruption it is the count so far. Every move between the two, and a new length, goes
  // through the count, so a length at or below the count ends it on the next tick.
  always_comb begin
    cmd_count = cmd_mark_q;
    if (cmd_old_q.state == INSTR_VOLATILITY) begin
      cmd_count = now_q - cmd_mark_q + length(cmd_old_q.vi_ticks);
    end
    cmd_mark = cmd_count;
    if (cmd_new.state == INSTR_VOLATILITY) begin
      cmd_mark = now_q - cmd_count + length(cmd_new.vi_ticks);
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

  // Interruption ends
  // A tick that counts ends every interruption whose end tick it reaches. The difference is taken
  // in MarkW bits, and it stays within half that range because no interruption counts past 255.
  assign now_next = now_q + mark_t'(1);

  always_comb begin
    for (int i = 0; i < NumInstr; i++) begin
      mark_t left;
      left          = now_next - mark_q[i];
      vi_reached[i] = state_q[i] == INSTR_VOLATILITY && !left[MarkW-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vi_end_q <= '0;
      now_q    <= '0;
    end else if (tick_i) begin
      vi_end_q <= halt_q ? '0 : vi_reached;
      if (!halt_q) begin
        now_q <= now_next;
      end
    end
  end

  assign vi_end_o = vi_end_q;

  // Flop fields and halt flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumInstr; i++) begin
        state_q[i] <= INSTR_CLOSED;
        last_q[i]  <= '0;
        ticks_q[i] <= '0;
        mark_q[i]  <= '0;
      end
      halt_q <= 1'b0;
    end else begin
      // Only a reference price command moves the last price, so the command does not read it
      if (cmd_commit_i) begin
        state_q[cmd_index] <= cmd_new.state;
        ticks_q[cmd_index] <= cmd_new.vi_ticks;
        mark_q[cmd_index]  <= cmd_mark;
        if (cmd_code_q == CMD_SET_REF_PRICE) begin
          last_q[cmd_index] <= cmd_new.last_price;
        end
      end else if (last_valid_i) begin
        last_q[last_instr_i] <= last_price_i;
      end

      if (vi_enter_i) begin
        state_q[vi_instr_i] <= INSTR_VOLATILITY;
        mark_q[vi_instr_i]  <= now_q + length(ticks_q[vi_instr_i]);
      end else if (vi_end_commit_i) begin
        state_q[vi_instr_i] <= INSTR_CONTINUOUS;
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
  `AME_ASSERT(CommandOneAtATime, cmd_valid_i |-> !cap_wait_q && !cap_fresh_q, clk_i, rst_ni)
  `AME_ASSERT(CommitAfterDone, cmd_commit_i |-> !cap_wait_q && !cap_fresh_q, clk_i, rst_ni)
  `AME_ASSERT(NoUseDuringInit, init_busy |-> !read_valid_i && !cmd_valid_i && !cmd_commit_i,
              clk_i, rst_ni)

  // Write buffer rules
  `AME_ASSERT(CommitIntoEmptyBuffer, cmd_commit_i |-> !pend_valid_q || drain, clk_i, rst_ni)
  `AME_ASSERT(CommandReadsDrained, cap_read |-> !pend_valid_q, clk_i, rst_ni)

  // Interruption rules
  `AME_ASSERT(EnterFromContinuous, vi_enter_i |-> state_q[vi_instr_i] == INSTR_CONTINUOUS, clk_i,
              rst_ni)
  `AME_ASSERT(EndOnlyWhenMarked,
              vi_end_commit_i |-> vi_end_q[vi_instr_i] && state_q[vi_instr_i] == INSTR_VOLATILITY,
              clk_i, rst_ni)
  `AME_ASSERT(EnterNotWithEnd, !(vi_enter_i && vi_end_commit_i), clk_i, rst_ni)
  `AME_ASSERT(InterruptionNotWithCommit,
              !((vi_enter_i || vi_end_commit_i || tick_i) && cmd_commit_i), clk_i, rst_ni)

endmodule
