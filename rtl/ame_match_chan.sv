// Request register and response tracker for one book structure unit.
//
// The match engine loads one request at a time into the register below, marking whether its
// response is wanted. Responses come back in request order, so a small queue of those marks tells
// which response to keep, and idle_o says that every issued request has been answered.

`include "ame_assert.svh"

module ame_match_chan #(
    parameter type         req_t = logic,
    parameter type         rsp_t = logic,
    parameter int unsigned Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic push_i,
    input  req_t push_req_i,
    input  logic push_capture_i,
    output logic push_ready_o,
    output logic idle_o,
    output logic capture_valid_o,
    output rsp_t capture_o,

    output logic req_valid_o,
    input  logic req_ready_i,
    output req_t req_o,
    input  logic rsp_valid_i,
    input  rsp_t rsp_i
);

  localparam int unsigned PtrW = $clog2(Depth);

  logic             valid_q;
  req_t             req_q;
  logic             capture_q;
  logic [Depth-1:0] marks_q;
  logic [ PtrW-1:0] write_ptr_q;
  logic [ PtrW-1:0] read_ptr_q;
  logic [   PtrW:0] count_q;
  rsp_t             capture_rsp_q;
  logic             capture_valid_q;
  logic             capture_pending_q;
  logic             fire;

  assign fire            = valid_q && req_ready_i;
  assign push_ready_o    = (!valid_q || req_ready_i) && count_q < (PtrW + 1)'(Depth - 1);
  assign idle_o          = !valid_q && count_q == '0;
  assign req_valid_o     = valid_q;
  assign req_o           = req_q;
  assign capture_o       = capture_rsp_q;
  assign capture_valid_o = capture_valid_q;

  // Request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      capture_q <= 1'b0;
    end else if (push_i && push_ready_o) begin
      valid_q   <= 1'b1;
      capture_q <= push_capture_i;
    end else if (fire) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && push_ready_o) begin
      req_q <= push_req_i;
    end
  end

  // Outstanding responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marks_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (fire) begin
        marks_q[write_ptr_q] <= capture_q;
        write_ptr_q          <= write_ptr_q + 1'b1;
      end
      if (rsp_valid_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(fire) - (PtrW + 1)'(rsp_valid_i);
    end
  end

  // Wanted response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q   <= 1'b0;
      capture_pending_q <= 1'b0;
    end else if (push_i && push_ready_o && push_capture_i) begin
      capture_valid_q   <= 1'b0;
      capture_pending_q <= 1'b1;
    end else if (rsp_valid_i && marks_q[read_ptr_q]) begin
      capture_valid_q   <= 1'b1;
      capture_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i && marks_q[read_ptr_q]) begin
      capture_rsp_q <= rsp_i;
    end
  end

  `AME_ASSERT_HANDSHAKE(ReqHeld, req_valid_o, req_ready_i, req_o, clk_i, rst_ni)
  `AME_ASSERT(NoStrayResponse, rsp_valid_i |-> count_q != '0, clk_i, rst_ni)
  `AME_ASSERT(OneCaptureInFlight, (push_i && push_capture_i) |-> !capture_pending_q, clk_i, rst_ni)
  `AME_ASSERT(PushAccepted, push_i |-> push_ready_o, clk_i, rst_ni)

endmodule
