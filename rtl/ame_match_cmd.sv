// Instrument commands of the match engine: evaluation, recenter and commit.
//
// The trading controller evaluates the command against the instrument record and tells us the
// result. A recenter asks the level index whether the window may move before anything is
// committed. We then write either the reject or the state report and commit the command in the
// same cycle, so the record and the report can never disagree.

`include "ame_assert.svh"

module ame_match_cmd
  import ame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    // Only the code, instrument and argument are read
    // verilator lint_off UNUSEDSIGNAL
    input  event_msg_t event_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       busy_o,
    output logic       done_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,

    input  logic    lx_ready_i,
    input  logic    lx_got_i,
    input  logic    lx_ok_i,
    output logic    lx_push_o,
    output logic    lx_capture_o,
    output lx_req_t lx_req_o,

    output logic                tc_cmd_valid_o,
    output event_code_e         tc_cmd_code_o,
    output logic         [ 7:0] tc_cmd_instr_o,
    output logic         [63:0] tc_cmd_arg_o,
    input  logic                tc_cmd_done_i,
    input  reason_e             tc_cmd_reason_i,
    input  logic                tc_cmd_recenter_i,
    input  instr_state_e        tc_cmd_state_i,
    input  price_t              tc_cmd_ref_price_i,
    input  price_t              tc_cmd_base_i,
    input  price_t              tc_cmd_old_base_i,
    output logic                tc_cmd_commit_o
);

  typedef enum logic [2:0] {
    CM_IDLE,
    CM_WAIT,
    CM_RECENTER,
    CM_RECENTER_WAIT,
    CM_COMMIT,
    CM_REJECT
  } cmd_state_e;

  cmd_state_e state_q, state_d;
  reason_e reason_q, reason_d;

  assign busy_o         = state_q != CM_IDLE;
  assign tc_cmd_valid_o = start_i;
  assign tc_cmd_code_o  = event_i.code;
  assign tc_cmd_instr_o = event_i.instrument;
  assign tc_cmd_arg_o   = event_i.arg;

  always_comb begin
    state_d              = state_q;
    reason_d             = reason_q;
    done_o               = 1'b0;
    emit_o               = 1'b0;
    emit_oc_o            = '0;
    emit_oc_o.instrument = instr_t'(event_i.instrument);
    emit_oc_o.last       = 1'b1;
    lx_push_o            = 1'b0;
    lx_capture_o         = 1'b0;
    lx_req_o             = '0;
    tc_cmd_commit_o      = 1'b0;

    unique case (state_q)
      CM_IDLE: begin
        if (start_i) begin
          state_d = CM_WAIT;
        end
      end

      CM_WAIT: begin
        if (tc_cmd_done_i) begin
          if (tc_cmd_reason_i != RSN_NONE) begin
            reason_d = tc_cmd_reason_i;
            state_d  = CM_REJECT;
          end else if (tc_cmd_recenter_i) begin
            state_d = CM_RECENTER;
          end else begin
            state_d = CM_COMMIT;
          end
        end
      end

      CM_RECENTER: begin
        if (lx_ready_i) begin
          lx_push_o               = 1'b1;
          lx_capture_o            = 1'b1;
          lx_req_o.op             = LX_RECENTER;
          lx_req_o.key.instrument = instr_t'(event_i.instrument);
          lx_req_o.old_base       = tc_cmd_old_base_i;
          lx_req_o.new_base       = tc_cmd_base_i;
          state_d                 = CM_RECENTER_WAIT;
        end
      end

      CM_RECENTER_WAIT: begin
        if (lx_got_i) begin
          if (lx_ok_i) begin
            state_d = CM_COMMIT;
          end else begin
            reason_d = RSN_RECENTER_REFUSED;
            state_d  = CM_REJECT;
          end
        end
      end

      CM_COMMIT: begin
        emit_o             = out_free_i;
        emit_oc_o.kind     = OC_STATE;
        emit_oc_o.quantity = qty_t'(tc_cmd_state_i);
        emit_oc_o.price    = tc_cmd_ref_price_i;
        tc_cmd_commit_o    = out_free_i;
        done_o             = out_free_i;
        state_d            = out_free_i ? CM_IDLE : CM_COMMIT;
      end

      CM_REJECT: begin
        emit_o           = out_free_i;
        emit_oc_o.kind   = OC_REJECTED;
        emit_oc_o.reason = reason_q;
        done_o           = out_free_i;
        state_d          = out_free_i ? CM_IDLE : CM_REJECT;
      end

      default: state_d = CM_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CM_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    reason_q <= reason_d;
  end

  `AME_ASSERT(StartWhenIdle_A, start_i |-> state_q == CM_IDLE, clk_i, rst_ni)
  `AME_ASSERT(CommitOnlyWithReport_A, tc_cmd_commit_o |-> emit_o && emit_oc_o.kind == OC_STATE,
              clk_i, rst_ni)

endmodule
