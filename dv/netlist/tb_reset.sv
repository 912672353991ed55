// Control outputs of the synthesized top through and after reset
`timescale 1ns / 10ps

module tb_reset;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Every input held at a known value
  logic [63:0] zero64 = '0;
  logic [7:0] zero8 = '0;

  logic [7:0] in_tready;
  logic [7:0] rpt_tvalid;
  logic md_tvalid;
  logic jnl_tvalid;
  logic apb_pready;
  logic apb_pslverr;

  ame_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_i       (zero64),
      .in0_tvalid_i (1'b0),
      .in0_tready_o (in_tready[0]),
      .in0_tdata_i  (zero64),
      .in0_tkeep_i  (zero8),
      .in0_tlast_i  (1'b0),
      .in1_tvalid_i (1'b0),
      .in1_tready_o (in_tready[1]),
      .in1_tdata_i  (zero64),
      .in1_tkeep_i  (zero8),
      .in1_tlast_i  (1'b0),
      .in2_tvalid_i (1'b0),
      .in2_tready_o (in_tready[2]),
      .in2_tdata_i  (zero64),
      .in2_tkeep_i  (zero8),
      .in2_tlast_i  (1'b0),
      .in3_tvalid_i (1'b0),
      .in3_tready_o (in_tready[3]),
      .in3_tdata_i  (zero64),
      .in3_tkeep_i  (zero8),
      .in3_tlast_i  (1'b0),
      .in4_tvalid_i (1'b0),
      .in4_tready_o (in_tready[4]),
      .in4_tdata_i  (zero64),
      .in4_tkeep_i  (zero8),
      .in4_tlast_i  (1'b0),
      .in5_tvalid_i (1'b0),
      .in5_tready_o (in_tready[5]),
      .in5_tdata_i  (zero64),
      .in5_tkeep_i  (zero8),
      .in5_tlast_i  (1'b0),
      .in6_tvalid_i (1'b0),
      .in6_tready_o (in_tready[6]),
      .in6_tdata_i  (zero64),
      .in6_tkeep_i  (zero8),
      .in6_tlast_i  (1'b0),
      .in7_tvalid_i (1'b0),
      .in7_tready_o (in_tready[7]),
      .in7_tdata_i  (zero64),
      .in7_tkeep_i  (zero8),
      .in7_tlast_i  (1'b0),
      .rpt0_tvalid_o(rpt_tvalid[0]),
      .rpt0_tready_i(1'b1),
      .rpt0_tdata_o (),
      .rpt0_tkeep_o (),
      .rpt0_tlast_o (),
      .rpt1_tvalid_o(rpt_tvalid[1]),
      .rpt1_tready_i(1'b1),
      .rpt1_tdata_o (),
      .rpt1_tkeep_o (),
      .rpt1_tlast_o (),
      .rpt2_tvalid_o(rpt_tvalid[2]),
      .rpt2_tready_i(1'b1),
      .rpt2_tdata_o (),
      .rpt2_tkeep_o (),
      .rpt2_tlast_o (),
      .rpt3_tvalid_o(rpt_tvalid[3]),
      .rpt3_tready_i(1'b1),
      .rpt3_tdata_o (),
      .rpt3_tkeep_o (),
      .rpt3_tlast_o (),
      .rpt4_tvalid_o(rpt_tvalid[4]),
      .rpt4_tready_i(1'b1),
      .rpt4_tdata_o (),
      .rpt4_tkeep_o (),
      .rpt4_tlast_o (),
      .rpt5_tvalid_o(rpt_tvalid[5]),
      .rpt5_tready_i(1'b1),
      .rpt5_tdata_o (),
      .rpt5_tkeep_o (),
      .rpt5_tlast_o (),
      .rpt6_tvalid_o(rpt_tvalid[6]),
      .rpt6_tready_i(1'b1),
      .rpt6_tdata_o (),
      .rpt6_tkeep_o (),
      .rpt6_tlast_o (),
      .rpt7_tvalid_o(rpt_tvalid[7]),
      .rpt7_tready_i(1'b1),
      .rpt7_tdata_o (),
      .rpt7_tkeep_o (),
      .rpt7_tlast_o (),
      .md_tvalid_o  (md_tvalid),
      .md_tready_i  (1'b1),
      .md_tdata_o   (),
      .md_tkeep_o   (),
      .md_tlast_o   (),
      .jnl_tvalid_o (jnl_tvalid),
      .jnl_tready_i (1'b1),
      .jnl_tdata_o  (),
      .jnl_tkeep_o  (),
      .jnl_tlast_o  (),
      .apb_psel_i   (1'b0),
      .apb_penable_i(1'b0),
      .apb_pwrite_i (1'b0),
      .apb_paddr_i  (zero64[11:0]),
      .apb_pwdata_i (zero64[31:0]),
      .apb_pstrb_i  (zero8[3:0]),
      .apb_pprot_i  (zero8[2:0]),
      .apb_pready_o (apb_pready),
      .apb_prdata_o (),
      .apb_pslverr_o(apb_pslverr)
  );

  // Checks
  int errors = 0;

  task automatic check(input string when);
    if ((^in_tready) === 1'bx) report(when, "in*_tready_o", in_tready);
    if ((^rpt_tvalid) === 1'bx) report(when, "rpt*_tvalid_o", rpt_tvalid);
    if (md_tvalid === 1'bx || md_tvalid === 1'bz) report(when, "md_tvalid_o", md_tvalid);
    if (jnl_tvalid === 1'bx || jnl_tvalid === 1'bz) report(when, "jnl_tvalid_o", jnl_tvalid);
    if (apb_pready === 1'bx || apb_pready === 1'bz) report(when, "apb_pready_o", apb_pready);
    if (apb_pslverr === 1'bx || apb_pslverr === 1'bz) report(when, "apb_pslverr_o", apb_pslverr);
  endtask

  task automatic report(input string when, input string name, input logic [7:0] value);
    if (errors < 20) $display("netlist reset: %s is %b %s", name, value, when);
    errors++;
  endtask

  // The synchronizer asserts the internal reset at once but releases it two
  // cycles after rst_ni, so the first check is one cycle into reset.
  initial begin
    repeat (2) @(negedge clk);
    for (int cycle = 2; cycle < ResetCycles; cycle++) begin
      check($sformatf("in reset, cycle %0d", cycle));
      @(negedge clk);
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check($sformatf("%0d cycles after reset", cycle + 1));
    end
    if (errors == 0) begin
      $display("netlist reset: pass, control outputs known through reset and %0d cycles after",
               CheckCycles);
      $finish;
    end
    $display("netlist reset: fail, %0d unknown control outputs", errors);
    $fatal(1);
  end

endmodule
