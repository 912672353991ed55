`include "ame_assert.svh"

// Address counter for the pass that clears a RAM after reset
module ame_init_counter #(
    parameter  int unsigned Depth = 2,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic             busy_o,
    output logic [AddrW-1:0] addr_o
);

  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);

  logic             busy_q;
  logic [AddrW-1:0] addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
      addr_q <= '0;
    end else if (busy_q) begin
      addr_q <= addr_q + AddrW'(1);
      if (addr_q == LastAddr) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign busy_o = busy_q;
  assign addr_o = addr_q;

  // A power-of-two depth fills the counter, so the range check only exists otherwise
  if (Depth < 2 ** AddrW) begin : gen_range_check
    `AME_ASSERT(AddrInRange_A, busy_q |-> addr_q <= LastAddr, clk_i, rst_ni)
  end

  `AME_ASSERT(StepsByOne_A, busy_q |=> !busy_q || addr_q == $past(addr_q) + AddrW'(1), clk_i,
              rst_ni)
  `AME_ASSERT(DoneForGood_A, !busy_q |=> !busy_q, clk_i, rst_ni)
  `AME_ASSERT(DoneAfterLast_A, $fell(busy_q) |-> $past(addr_q) == LastAddr, clk_i, rst_ni)

endmodule
