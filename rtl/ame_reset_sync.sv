// Reset synchronizer, asserted asynchronously and released on the clock

module ame_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The last stage is the reset of everything downstream while the first
  // stage feeds it as data, which is what a synchronizer does.
  /* verilator lint_off SYNCASYNCNET */
  // The synchronised reset also feeds the disable iff of every assertion,
  // and the linter reads that as a synchronous use of the same flop.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

endmodule
