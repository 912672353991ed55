// Control outputs of the synthesized top through and after reset
`timescale 1ns / 10ps

module tb_reset;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 200;
  localparam int InitCycles = 4000;
  localparam int PollGap = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Every input held at a known value except the APB requester
  logic [63:0] zero64 = '0;
  logic [7:0] zero8 = '0;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic [11:0] apb_paddr = '0;

  logic [7:0] in_tready;
  logic [7:0] rpt_tvalid;
  logic [7:0] rpt_tlast;
  logic md_tvalid;
  logic md_tlast;
  logic jnl_tvalid;
  logic jnl_tlast;
  logic apb_pready;
  logic [31:0] apb_prdata;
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
      .rpt0_tlast_o (rpt_tlast[0]),
      .rpt1_tvalid_o(rpt_tvalid[1]),
      .rpt1_tready_i(1'b1),
      .rpt1_tdata_o (),
      .rpt1_tkeep_o (),
      .rpt1_tlast_o (rpt_tlast[1]),
      .rpt2_tvalid_o(rpt_tvalid[2]),
      .rpt2_tready_i(1'b1),
      .rpt2_tdata_o (),
      .rpt2_tkeep_o (),
      .rpt2_tlast_o (rpt_tlast[2]),
      .rpt3_tvalid_o(rpt_tvalid[3]),
      .rpt3_tready_i(1'b1),
      .rpt3_tdata_o (),
      .rpt3_tkeep_o (),
      .rpt3_tlast_o (rpt_tlast[3]),
      .rpt4_tvalid_o(rpt_tvalid[4]),
      .rpt4_tready_i(1'b1),
      .rpt4_tdata_o (),
      .rpt4_tkeep_o (),
      .rpt4_tlast_o (rpt_tlast[4]),
      .rpt5_tvalid_o(rpt_tvalid[5]),
      .rpt5_tready_i(1'b1),
      .rpt5_tdata_o (),
      .rpt5_tkeep_o (),
      .rpt5_tlast_o (rpt_tlast[5]),
      .rpt6_tvalid_o(rpt_tvalid[6]),
      .rpt6_tready_i(1'b1),
      .rpt6_tdata_o (),
      .rpt6_tkeep_o (),
      .rpt6_tlast_o (rpt_tlast[6]),
      .rpt7_tvalid_o(rpt_tvalid[7]),
      .rpt7_tready_i(1'b1),
      .rpt7_tdata_o (),
      .rpt7_tkeep_o (),
      .rpt7_tlast_o (rpt_tlast[7]),
      .md_tvalid_o  (md_tvalid),
      .md_tready_i  (1'b1),
      .md_tdata_o   (),
      .md_tkeep_o   (),
      .md_tlast_o   (md_tlast),
      .jnl_tvalid_o (jnl_tvalid),
      .jnl_tready_i (1'b1),
      .jnl_tdata_o  (),
      .jnl_tkeep_o  (),
      .jnl_tlast_o  (jnl_tlast),
      .apb_psel_i   (apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i (1'b0),
      .apb_paddr_i  (apb_paddr),
      .apb_pwdata_i (zero64[31:0]),
      .apb_pstrb_i  (zero8[3:0]),
      .apb_pprot_i  (zero8[2:0]),
      .apb_pready_o (apb_pready),
      .apb_prdata_o (apb_prdata),
      .apb_pslverr_o(apb_pslverr)
  );

  // Checks
  int errors = 0;

  function automatic logic unknown(input logic [7:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic check(input string when);
    if (unknown(in_tready)) report(when, "in*_tready_o", in_tready);
    if (unknown(rpt_tvalid)) report(when, "rpt*_tvalid_o", rpt_tvalid);
    if (unknown(rpt_tlast)) report(when, "rpt*_tlast_o", rpt_tlast);
    if (unknown({md_tvalid, md_tlast})) report(when, "md_tvalid_o, md_tlast_o", {md_tvalid, md_tlast});
    if (unknown({jnl_tvalid, jnl_tlast})) report(when, "jnl_tvalid_o, jnl_tlast_o", {jnl_tvalid, jnl_tlast});
    if (unknown({apb_pready, apb_pslverr})) report(when, "apb_pready_o, apb_pslverr_o", {apb_pready, apb_pslverr});
  endtask

  // Values the interface gives for reset and the cycle after it
  task automatic check_idle(input string when);
    if (in_tready !== '0) report(when, "in*_tready_o not low", in_tready);
    if ({rpt_tvalid, rpt_tlast} !== '0) report(when, "rpt*_tvalid_o, rpt*_tlast_o not low", rpt_tvalid | rpt_tlast);
    if ({md_tvalid, md_tlast, jnl_tvalid, jnl_tlast} !== '0)
      report(when, "md, jnl tvalid_o, tlast_o not low", {md_tvalid, md_tlast, jnl_tvalid, jnl_tlast});
  endtask

  task automatic report(input string when, input string name, input logic [7:0] value);
    if (errors < 20) $display("netlist reset: %s is %b %s", name, value, when);
    errors++;
  endtask

  // One APB read of STATUS, checking the outputs in every cycle it takes
  logic init_done = 1'b0;
  int cycle = 0;

  task automatic read_status();
    apb_paddr = 12'h008;
    apb_psel = 1'b1;
    @(negedge clk);
    cycle++;
    check($sformatf("%0d cycles after reset", cycle));
    apb_penable = 1'b1;
    do begin
      @(negedge clk);
      cycle++;
      check($sformatf("%0d cycles after reset", cycle));
    end while (apb_pready !== 1'b1 && cycle < InitCycles);
    if (apb_pready === 1'b1) begin
      if (apb_prdata[0] === 1'bx) report($sformatf("%0d cycles after reset", cycle), "STATUS.init_done", 'x);
      if (apb_pslverr !== 1'b0) report($sformatf("%0d cycles after reset", cycle), "STATUS pslverr", apb_pslverr);
      init_done = apb_prdata[0] === 1'b1;
    end
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  // The synchronizer asserts the internal reset at once but releases it two
  // cycles after rst_ni, so the first check is one cycle into reset and the
  // first cycle out of reset is the third after rst_ni rises.
  initial begin
    repeat (2) @(negedge clk);
    for (int reset_cycle = 2; reset_cycle < ResetCycles; reset_cycle++) begin
      check($sformatf("in reset, cycle %0d", reset_cycle));
      check_idle($sformatf("in reset, cycle %0d", reset_cycle));
      @(negedge clk);
    end
    rst_n = 1'b1;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      check($sformatf("%0d cycles after reset", cycle));
      check_idle($sformatf("%0d cycles after reset", cycle));
    end

    // Poll init_done while the initialisation pass runs
    while (!init_done && cycle < InitCycles) begin
      read_status();
      repeat (PollGap) begin
        @(negedge clk);
        cycle++;
        check($sformatf("%0d cycles after reset", cycle));
      end
    end
    if (init_done) $display("netlist reset: init_done read %0d cycles after reset", cycle);
    else report($sformatf("%0d cycles after reset", cycle), "STATUS.init_done not set", apb_prdata[7:0]);

    repeat (CheckCycles) begin
      @(negedge clk);
      cycle++;
      check($sformatf("%0d cycles after reset", cycle));
    end
    if (errors == 0) begin
      $display("netlist reset: pass, control outputs known through reset, initialisation and %0d cycles after",
               CheckCycles);
      $finish;
    end else begin
      $display("netlist reset: fail, %0d unknown or wrong control outputs", errors);
      $fatal(1);
    end
  end

endmodule
