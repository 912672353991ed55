// Request control of the match engine: takes the book requests in order and writes their outcomes.
//
// We write the input record of every request and hand it to the engine that runs it: new orders
// and cancel-replaces to the order path, cancels and mass cancels to the unlink engine and
// instrument commands to the command engine. Session events and the global halt are handled
// here, and every request ends with exactly one MAP_KICK. A new order may be taken while the new
// order ahead of it is still in the order path, and its lookups then run in the front stage, which
// keeps them exact until the order path takes them. Every other request waits until the one ahead
// is done.

`include "ame_assert.svh"

module ame_match_ctrl
  import ame_pkg::*;
#(
    parameter bit FeatStp = DefFeatStp
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  book_req_t in_i,
    input  logic      out_free_i,
    output logic      emit_o,
    output outcome_t  emit_oc_o,

    // Request fields for the engines
    output order_msg_t        msg_o,
    output session_t          session_o,
    output logic              is_event_o,
    output logic       [ 7:0] stp_group_o [NumPorts],
    output stp_action_e       stp_action_o,

    // Structure channels
    input  logic     map_ready_i,
    output logic     map_push_o,
    output logic     map_capture_o,
    output map_req_t map_req_o,
    input  logic     lx_idle_i,

    // Front stage
    output logic       front_start_o,
    output order_msg_t front_msg_o,
    output session_t   front_session_o,
    output logic       front_behind_o,
    output map_key_t   front_ahead_key_o,
    output logic       front_head_o,
    input  logic       front_done_i,

    // Engines
    output logic     order_start_o,
    input  logic     order_busy_i,
    input  logic     order_done_i,
    input  logic     order_kick_i,
    output logic     unlink_cancel_o,
    output logic     unlink_mass_o,
    output session_t unlink_session_o,
    output reason_e  unlink_reason_o,
    input  logic     unlink_done_i,
    input  logic     unlink_unknown_i,
    input  logic     unlink_session_done_i,
    output logic     cmd_start_o,
    output logic     cmd_tick_o,
    output outcome_t input_oc_o,
    input  logic     cmd_busy_i,
    input  logic     cmd_done_i,

    // Trading controller
    output logic       tc_read_valid_o,
    output instr_t     tc_read_instr_o,
    output logic       tc_halt_set_o,
    output logic       tc_halt_clear_o
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_START,
    S_REJECT,
    S_KICK,
    S_ORDER,
    S_UNLINK,
    S_SESSION,
    S_CMD
  } state_e;

  state_e state_q, state_d;
  book_req_t req_q, req_d;

  // New order taken behind the one in the order path
  logic next_valid_q, next_valid_d;
  book_req_t next_q, next_d;
  logic in_front;
  logic take_next;
  logic next_front;
  // verilator lint_off UNUSEDSIGNAL
  order_msg_t next_msg;
  event_msg_t next_event;
  // verilator lint_on UNUSEDSIGNAL
  logic kick_q, kick_d;
  reason_e reason_q, reason_d;

  // Whole-message views, of which each state reads a few fields
  // verilator lint_off UNUSEDSIGNAL
  order_msg_t msg;
  order_msg_t in_msg;
  event_msg_t in_event;
  event_msg_t event_msg;
  // verilator lint_on UNUSEDSIGNAL
  session_t    session;
  logic        session_event;
  logic        instr_command;
  logic        order_request;
  outcome_t    msg_oc;
  logic [7:0]  stp_group_q [NumPorts];
  stp_action_e stp_action_q[NumPorts];

  assign msg = order_msg_t'(req_q.item.payload);
  assign in_msg = order_msg_t'(in_i.item.payload);
  assign in_event = event_msg_t'(in_i.item.payload);
  assign event_msg = event_msg_t'(req_q.item.payload);
  assign session = req_q.item.port;
  assign session_event = req_q.item.is_event && (event_msg.code inside {EV_PORT_UP, EV_PORT_DOWN,
      EV_PORT_DEAD, EV_SLOW_CONSUMER, CMD_KILL_SESSION, CMD_UNKILL_SESSION});
  assign instr_command = req_q.item.is_event && (event_msg.code inside {CMD_INSTR_STATE,
      CMD_SET_TICK, CMD_SET_BANDS, CMD_SET_LIMITS, CMD_SET_REF_PRICE, CMD_RECENTER,
      CMD_KILL_INSTR});
  assign order_request = msg.msg_type == MSG_NEW_ORDER || msg.msg_type == MSG_REPLACE;

  // Behind a new order we take any request into the next slot, so that our ready does not
  // depend on the request offered. Only a new order the session stage passed goes through the
  // front stage, every other request waits there until the order ahead is done.
  assign in_front = !in_i.item.is_event && in_i.verdict == RSN_NONE &&
      in_msg.msg_type == MSG_NEW_ORDER;
  assign take_next = init_done_i && !next_valid_q && state_q == S_ORDER &&
      !req_q.item.is_event && msg.msg_type == MSG_NEW_ORDER;
  assign next_msg = order_msg_t'(next_q.item.payload);
  assign next_event = event_msg_t'(next_q.item.payload);
  assign next_front = !next_q.item.is_event && next_q.verdict == RSN_NONE &&
      next_msg.msg_type == MSG_NEW_ORDER;
  assign in_ready_o = init_done_i && !next_valid_q &&
      (state_q == S_IDLE || (state_q == S_KICK && map_ready_i) || take_next);

  assign front_msg_o = in_msg;
  assign front_session_o = in_i.item.port;
  assign front_behind_o = state_q == S_ORDER;
  assign front_ahead_key_o = '{session: session, clordid: msg.clordid};
  assign front_head_o = state_q == S_START;
  assign msg_o = msg;
  assign session_o = session;
  assign is_event_o = req_q.item.is_event;
  assign stp_group_o = stp_group_q;
  assign stp_action_o = stp_action_q[session];

  // Input record
  always_comb begin
    input_oc_o         = '0;
    input_oc_o.kind    = OC_INPUT;
    input_oc_o.session = session;
    input_oc_o.item    = req_q.item;
  end

  // Reject of a message by the session stage
  always_comb begin
    msg_oc            = '0;
    msg_oc.kind       = OC_REJECTED;
    msg_oc.reason     = reason_q;
    msg_oc.last       = 1'b1;
    msg_oc.session    = session;
    msg_oc.instrument = msg.instrument;
    msg_oc.side       = msg.side;
    msg_oc.clordid    = msg.clordid;
    msg_oc.price      = msg.price;
    msg_oc.quantity   = msg.quantity;
  end

  // Control
  always_comb begin
    state_d          = state_q;
    req_d            = req_q;
    next_valid_d     = next_valid_q;
    next_d           = next_q;
    front_start_o    = 1'b0;
    kick_d           = kick_q;
    reason_d         = reason_q;

    emit_o           = 1'b0;
    emit_oc_o        = msg_oc;

    map_push_o       = 1'b0;
    map_capture_o    = 1'b0;
    map_req_o        = '{op: MAP_KICK, key: '0, handle: '0};

    order_start_o    = 1'b0;
    unlink_cancel_o  = 1'b0;
    unlink_mass_o    = 1'b0;
    unlink_session_o = session;
    unlink_reason_o  = req_q.item.is_event ? req_q.cancel_reason : RSN_MASS_CANCEL;
    cmd_start_o      = 1'b0;
    cmd_tick_o       = 1'b0;

    tc_read_valid_o  = 1'b0;
    tc_read_instr_o  = table_instr(msg.instrument);
    tc_halt_set_o    = 1'b0;
    tc_halt_clear_o  = 1'b0;

    unique case (state_q)
      S_IDLE, S_KICK: begin
        if (state_q == S_KICK && map_ready_i) begin
          map_push_o = 1'b1;
          state_d    = S_IDLE;
        end
        if (next_valid_q && (state_q == S_IDLE || map_ready_i)) begin
          req_d           = next_q;
          next_valid_d    = 1'b0;
          tc_read_valid_o = 1'b1;
          tc_read_instr_o = next_q.item.is_event ? table_instr(next_event.instrument) :
              table_instr(next_msg.instrument);
          state_d         = S_START;
        end else if (in_ready_o && in_valid_i) begin
          req_d = in_i;
          tc_read_valid_o = 1'b1;
          tc_read_instr_o = in_i.item.is_event ? table_instr(in_event.instrument) :
              table_instr(in_msg.instrument);
          front_start_o = in_front;
          state_d = S_START;
        end
      end

      // Input record, then dispatch. The MAP_KICK of an order that handed over straight away goes
      // out here.
      S_START: begin
        emit_oc_o = input_oc_o;
        if (kick_q) begin
          map_push_o = map_ready_i;
          kick_d     = !map_ready_i;
        end

        if (!req_q.item.is_event) begin
          if (req_q.verdict != RSN_NONE) begin
            emit_o   = out_free_i;
            reason_d = req_q.verdict;
            state_d  = out_free_i ? S_REJECT : S_START;
          end else if (order_request) begin
            if (out_free_i && map_ready_i && (msg.msg_type == MSG_NEW_ORDER ? front_done_i :
                lx_idle_i)) begin
              emit_o        = 1'b1;
              order_start_o = 1'b1;
              state_d       = S_ORDER;
            end
          end else if (msg.msg_type == MSG_CANCEL) begin
            if (out_free_i && map_ready_i) begin
              emit_o = 1'b1;
              map_push_o = 1'b1;
              map_capture_o = 1'b1;
              map_req_o = '{
                  op: MAP_DELETE_KEY,
                  key: '{session: session, clordid: msg.orig_or_display},
                  handle: '0
              };
              unlink_cancel_o = 1'b1;
              state_d = S_UNLINK;
            end
          end else if (msg.msg_type == MSG_MASS_CANCEL) begin
            emit_o        = out_free_i;
            unlink_mass_o = out_free_i;
            state_d       = out_free_i ? S_UNLINK : S_START;
          end else begin
            // The session stage rejects every other type, so this only keeps the decode total
            emit_o   = out_free_i;
            reason_d = RSN_BAD_FIELD;
            state_d  = out_free_i ? S_REJECT : S_START;
          end
        end else if (session_event) begin
          emit_o        = out_free_i;
          unlink_mass_o = out_free_i && req_q.mass_cancel;
          if (out_free_i) begin
            state_d = req_q.mass_cancel ? S_UNLINK : S_SESSION;
          end
        end else if (event_msg.code == EV_TICK) begin
          // The command engine writes the tick's input record once it knows what follows
          cmd_tick_o = 1'b1;
          state_d    = S_CMD;
        end else if (instr_command) begin
          emit_o      = out_free_i;
          cmd_start_o = out_free_i;
          state_d     = out_free_i ? S_CMD : S_START;
        end else begin
          emit_o          = out_free_i;
          emit_oc_o.last  = 1'b1;
          tc_halt_set_o   = out_free_i && event_msg.code == EV_JOURNAL_STALL;
          tc_halt_clear_o = out_free_i && event_msg.code == CMD_RESUME_ALL;
          state_d         = out_free_i ? S_KICK : S_START;
        end
      end

      // A message the session stage rejected ends without a MAP_KICK
      S_REJECT: begin
        emit_o = out_free_i;
        if (out_free_i) begin
          state_d = req_q.verdict != RSN_NONE ? S_IDLE : S_KICK;
        end
      end

      // The order path's rest sends the MAP_KICK itself
      S_ORDER: begin
        if (in_valid_i && take_next) begin
          next_valid_d  = 1'b1;
          next_d        = in_i;
          front_start_o = in_front;
        end
        if (order_done_i) begin
          state_d = order_kick_i ? S_KICK : S_IDLE;
          if (next_valid_q && next_front) begin
            req_d           = next_q;
            next_valid_d    = 1'b0;
            kick_d          = order_kick_i;
            tc_read_valid_o = 1'b1;
            tc_read_instr_o = table_instr(next_msg.instrument);
            state_d         = S_START;
          end
        end
      end

      S_UNLINK: begin
        if (unlink_done_i) begin
          if (unlink_unknown_i) begin
            reason_d = RSN_UNKNOWN_ORDER;
            state_d  = S_REJECT;
          end else begin
            state_d = unlink_session_done_i ? S_SESSION : S_KICK;
          end
        end
      end

      S_SESSION: begin
        emit_o            = out_free_i;
        emit_oc_o         = '0;
        emit_oc_o.kind    = OC_SESSION;
        emit_oc_o.session = session;
        emit_oc_o.item    = req_q.item;
        emit_oc_o.last    = 1'b1;
        state_d           = out_free_i ? S_KICK : S_SESSION;
      end

      S_CMD: begin
        if (cmd_done_i) begin
          state_d = S_KICK;
        end
      end

      default: state_d = S_IDLE;
    endcase
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= S_IDLE;
      next_valid_q <= 1'b0;
      kick_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      next_valid_q <= next_valid_d;
      kick_q       <= kick_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q    <= req_d;
    next_q   <= next_d;
    reason_q <= reason_d;
  end

  // STP table, latched from the port-up configuration
  if (FeatStp) begin : gen_stp
    logic port_up;

    assign port_up = state_q == S_START && session_event && event_msg.code == EV_PORT_UP &&
        event_msg.session[7:PortW] == '0 && out_free_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int s = 0; s < NumPorts; s++) begin
          stp_group_q[s]  <= '0;
          stp_action_q[s] <= STP_CANCEL_RESTING;
        end
      end else if (port_up) begin
        stp_group_q[session]  <= req_q.cfg.stp_group;
        stp_action_q[session] <= req_q.cfg.stp_action;
      end
    end
  end else begin : gen_no_stp
    for (genvar s = 0; s < NumPorts; s++) begin : gen_session
      assign stp_group_q[s]  = '0;
      assign stp_action_q[s] = STP_CANCEL_RESTING;
    end
  end

  `AME_ASSERT(OrderOnlyInOrder, order_busy_i |-> state_q == S_ORDER, clk_i, rst_ni)
  `AME_ASSERT(CmdOnlyInCmd, cmd_busy_i |-> state_q == S_CMD, clk_i, rst_ni)
  `AME_ASSERT(KickOnlyBeforeOrder, kick_q |-> state_q == S_START && !req_q.item.is_event &&
              msg.msg_type == MSG_NEW_ORDER && req_q.verdict == RSN_NONE, clk_i, rst_ni)
  `AME_ASSERT(NextOnlyBehindOrder, next_valid_q |-> state_q inside {S_ORDER, S_KICK, S_IDLE},
              clk_i, rst_ni)

endmodule
