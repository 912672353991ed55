// Request register and response tracker for one book structure unit.
//
// The match engine loads one request at a time into the register below and may name a capture
// slot for its response. Responses come back in request order, so a small queue of slot marks
// tells which response to keep and where. A kept response is shown in the cycle it arrives and
// held after that, so the next request for the same slot may go out in that cycle. A slot may
// have up to InFlight requests out, and a response is only held once the last of them has come,
// so each earlier one shows for its own cycle alone. idle_o says that every issued request has
// been answered. With Skid a second register takes a push while the first waits, so that
// push_ready_o comes from flip-flops and not from req_ready_i. flushed_o then says that nothing
// pushed before this cycle is left once the cycle ends, which is what the plain channel's ready
// said, and the skid register is shown so that a watcher can find the last request pushed.

`include "ame_assert.svh"

module ame_match_chan #(
    parameter type         req_t    = logic,
    parameter type         rsp_t    = logic,
    parameter int unsigned Depth    = 8,
    parameter int unsigned Captures = 1,
    parameter int unsigned InFlight = 1,
    parameter bit          Skid     = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                push_i,
    input  req_t                push_req_i,
    input  logic [Captures-1:0] push_capture_i,
    output logic                push_ready_o,
    output logic                idle_o,
    output logic                flushed_o,
    output logic                skid_valid_o,
    output req_t                skid_req_o,
    output logic [Captures-1:0] capture_pending_o,
    output logic [Captures-1:0] capture_valid_o,
    output rsp_t                capture_o        [Captures],

    output logic req_valid_o,
    input  logic req_ready_i,
    output req_t req_o,
    input  logic rsp_valid_i,
    input  rsp_t rsp_i
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned SlotCountW = $clog2(InFlight + 1);

  typedef logic [Captures-1:0] mark_t;

  logic                   valid_q;
  req_t                   req_q;
  mark_t                  capture_q;
  mark_t                  marks_q         [   Depth];
  logic  [      PtrW-1:0] write_ptr_q;
  logic  [      PtrW-1:0] read_ptr_q;
  logic  [        PtrW:0] count_q;
  rsp_t                   capture_rsp_q   [Captures];
  mark_t                  capture_valid_q;
  logic  [SlotCountW-1:0] slot_count_q    [Captures];
  mark_t                  arriving;
  logic                   fire;
  logic                   push;

  logic  skid_valid_q;
  req_t  skid_req_q;
  mark_t skid_capture_q;
  logic  to_skid;

  assign fire        = valid_q && req_ready_i;
  assign push        = push_i && push_ready_o;
  assign idle_o      = !valid_q && !skid_valid_q && count_q == '0;
  assign flushed_o   = !skid_valid_q && (!valid_q || req_ready_i);
  assign req_valid_o = valid_q;
  assign req_o       = req_q;
  assign arriving    = rsp_valid_i ? marks_q[read_ptr_q] : '0;

  // The skid register counts against the responses that may be outstanding, so the bound is the
  // plain channel's
  if (Skid) begin : g_skid_ready
    assign push_ready_o = !skid_valid_q && count_q + (PtrW + 1)'(valid_q) < (PtrW + 1)'(Depth);
  end else begin : g_plain_ready
    assign push_ready_o = (!valid_q || req_ready_i) && count_q < (PtrW + 1)'(Depth - 1);
  end
  assign to_skid = Skid && valid_q && !req_ready_i;

  // Request register, loaded from the skid register once that holds the next request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      capture_q <= '0;
    end else if (push && !to_skid) begin
      valid_q   <= 1'b1;
      capture_q <= push_capture_i;
    end else if (fire) begin
      valid_q   <= skid_valid_q;
      capture_q <= skid_capture_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && !to_skid) begin
      req_q <= push_req_i;
    end else if (fire && skid_valid_q) begin
      req_q <= skid_req_q;
    end
  end

  // Skid register
  if (Skid) begin : g_skid
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        skid_valid_q   <= 1'b0;
        skid_capture_q <= '0;
      end else if (push && to_skid) begin
        skid_valid_q   <= 1'b1;
        skid_capture_q <= push_capture_i;
      end else if (fire) begin
        skid_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push && to_skid) begin
        skid_req_q <= push_req_i;
      end
    end
  end else begin : g_no_skid
    assign skid_valid_q   = 1'b0;
    assign skid_req_q     = '0;
    assign skid_capture_q = '0;
  end

  assign skid_valid_o = skid_valid_q;
  assign skid_req_o   = skid_req_q;

  // Outstanding responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) begin
        marks_q[i] <= '0;
      end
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

  // Kept responses
  for (genvar c = 0; c < Captures; c++) begin : g_capture
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        capture_valid_q[c] <= 1'b0;
        slot_count_q[c]    <= '0;
      end else begin
        slot_count_q[c] <= slot_count_q[c] + SlotCountW'(push && push_capture_i[c]) -
            SlotCountW'(arriving[c]);
        if (push && push_capture_i[c]) begin
          capture_valid_q[c] <= 1'b0;
        end else if (arriving[c]) begin
          capture_valid_q[c] <= slot_count_q[c] == SlotCountW'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (arriving[c]) begin
        capture_rsp_q[c] <= rsp_i;
      end
    end

    assign capture_valid_o[c]   = capture_valid_q[c] || arriving[c];
    assign capture_o[c]         = capture_valid_q[c] ? capture_rsp_q[c] : rsp_i;
    assign capture_pending_o[c] = slot_count_q[c] != '0;

    `AME_ASSERT(SlotInFlight,
                push_i && push_capture_i[c] |-> slot_count_q[c] - SlotCountW'(arriving[c]) <
                SlotCountW'(InFlight),
                clk_i, rst_ni)
  end

  `AME_ASSERT_HANDSHAKE(ReqHeld, req_valid_o, req_ready_i, req_o, clk_i, rst_ni)
  `AME_ASSERT(NoStrayResponse, rsp_valid_i |-> count_q != '0, clk_i, rst_ni)
  `AME_ASSERT(OneSlotPerRequest, $onehot0(push_capture_i), clk_i, rst_ni)
  `AME_ASSERT(PushAccepted, push_i |-> push_ready_o, clk_i, rst_ni)
  `AME_ASSERT(SkidBehindRequest, skid_valid_q |-> valid_q, clk_i, rst_ni)

endmodule
