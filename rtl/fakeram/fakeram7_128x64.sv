// Simulation model of the ASAP7 fakeram7_128x64 macro

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem_q[128];

`ifdef AME_RAM_RANDOM_INIT
  // The design may read a word it has not written and discard the value, so
  // gate-level runs start from random contents, as a powered-up SRAM does,
  // rather than from unknowns that the cell models would spread
  initial begin
    for (int i = 0; i < 128; i++) begin
      mem_q[i] = 64'({$urandom, $urandom});
    end
  end
`endif

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // The macro only promises read data in the cycle after a read, so we
  // show old data on a write and invert the output while idle. A wrapper
  // that relies on the output holding will then fail in simulation.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= ~rd_out;
    end
  end

endmodule
