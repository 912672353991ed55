// Arberth-ME matching engine, top level
//
// Eight gateways feed the ingress ports, the sequencer merges them with the
// internal events into one timestamp order, and the book engine runs that
// stream through the shared books. The report stage fans each outcome out to
// the owning session's egress queue, the market data port and the journal.
module ame_top
  import ame_pkg::*;
#(
  parameter bit FeatAuction  = DefFeatAuction,
  parameter bit FeatIceberg  = DefFeatIceberg,
  parameter bit FeatStp      = DefFeatStp,
  parameter bit FeatSnapshot = DefFeatSnapshot
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [63:0]         time_i,

  // Order entry
  input  logic                in0_tvalid_i,
  output logic                in0_tready_o,
  input  logic [BeatW-1:0]    in0_tdata_i,
  input  logic [KeepW-1:0]    in0_tkeep_i,
  input  logic                in0_tlast_i,
  input  logic                in1_tvalid_i,
  output logic                in1_tready_o,
  input  logic [BeatW-1:0]    in1_tdata_i,
  input  logic [KeepW-1:0]    in1_tkeep_i,
  input  logic                in1_tlast_i,
  input  logic                in2_tvalid_i,
  output logic                in2_tready_o,
  input  logic [BeatW-1:0]    in2_tdata_i,
  input  logic [KeepW-1:0]    in2_tkeep_i,
  input  logic                in2_tlast_i,
  input  logic                in3_tvalid_i,
  output logic                in3_tready_o,
  input  logic [BeatW-1:0]    in3_tdata_i,
  input  logic [KeepW-1:0]    in3_tkeep_i,
  input  logic                in3_tlast_i,
  input  logic                in4_tvalid_i,
  output logic                in4_tready_o,
  input  logic [BeatW-1:0]    in4_tdata_i,
  input  logic [KeepW-1:0]    in4_tkeep_i,
  input  logic                in4_tlast_i,
  input  logic                in5_tvalid_i,
  output logic                in5_tready_o,
  input  logic [BeatW-1:0]    in5_tdata_i,
  input  logic [KeepW-1:0]    in5_tkeep_i,
  input  logic                in5_tlast_i,
  input  logic                in6_tvalid_i,
  output logic                in6_tready_o,
  input  logic [BeatW-1:0]    in6_tdata_i,
  input  logic [KeepW-1:0]    in6_tkeep_i,
  input  logic                in6_tlast_i,
  input  logic                in7_tvalid_i,
  output logic                in7_tready_o,
  input  logic [BeatW-1:0]    in7_tdata_i,
  input  logic [KeepW-1:0]    in7_tkeep_i,
  input  logic                in7_tlast_i,

  // Execution reports
  output logic                rpt0_tvalid_o,
  input  logic                rpt0_tready_i,
  output logic [BeatW-1:0]    rpt0_tdata_o,
  output logic [KeepW-1:0]    rpt0_tkeep_o,
  output logic                rpt0_tlast_o,
  output logic                rpt1_tvalid_o,
  input  logic                rpt1_tready_i,
  output logic [BeatW-1:0]    rpt1_tdata_o,
  output logic [KeepW-1:0]    rpt1_tkeep_o,
  output logic                rpt1_tlast_o,
  output logic                rpt2_tvalid_o,
  input  logic                rpt2_tready_i,
  output logic [BeatW-1:0]    rpt2_tdata_o,
  output logic [KeepW-1:0]    rpt2_tkeep_o,
  output logic                rpt2_tlast_o,
  output logic                rpt3_tvalid_o,
  input  logic                rpt3_tready_i,
  output logic [BeatW-1:0]    rpt3_tdata_o,
  output logic [KeepW-1:0]    rpt3_tkeep_o,
  output logic                rpt3_tlast_o,
  output logic                rpt4_tvalid_o,
  input  logic                rpt4_tready_i,
  output logic [BeatW-1:0]    rpt4_tdata_o,
  output logic [KeepW-1:0]    rpt4_tkeep_o,
  output logic                rpt4_tlast_o,
  output logic                rpt5_tvalid_o,
  input  logic                rpt5_tready_i,
  output logic [BeatW-1:0]    rpt5_tdata_o,
  output logic [KeepW-1:0]    rpt5_tkeep_o,
  output logic                rpt5_tlast_o,
  output logic                rpt6_tvalid_o,
  input  logic                rpt6_tready_i,
  output logic [BeatW-1:0]    rpt6_tdata_o,
  output logic [KeepW-1:0]    rpt6_tkeep_o,
  output logic                rpt6_tlast_o,
  output logic                rpt7_tvalid_o,
  input  logic                rpt7_tready_i,
  output logic [BeatW-1:0]    rpt7_tdata_o,
  output logic [KeepW-1:0]    rpt7_tkeep_o,
  output logic                rpt7_tlast_o,

  // Market data
  output logic                md_tvalid_o,
  input  logic                md_tready_i,
  output logic [BeatW-1:0]    md_tdata_o,
  output logic [KeepW-1:0]    md_tkeep_o,
  output logic                md_tlast_o,

  // Journal and drop copy
  output logic                jnl_tvalid_o,
  input  logic                jnl_tready_i,
  output logic [BeatW-1:0]    jnl_tdata_o,
  output logic [KeepW-1:0]    jnl_tkeep_o,
  output logic                jnl_tlast_o,

  // Configuration and status
  input  logic                apb_psel_i,
  input  logic                apb_penable_i,
  input  logic                apb_pwrite_i,
  input  logic [ApbAddrW-1:0] apb_paddr_i,
  input  logic [ApbDataW-1:0] apb_pwdata_i,
  input  logic [3:0]          apb_pstrb_i,
  input  logic [2:0]          apb_pprot_i,
  output logic                apb_pready_o,
  output logic [ApbDataW-1:0] apb_prdata_o,
  output logic                apb_pslverr_o
);

  `include "ame_assert.svh"

  // Reset
  logic rst_n;

  ame_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Port bundles
  logic [NumPorts-1:0]            in_tvalid;
  logic [NumPorts-1:0]            in_tready;
  logic [NumPorts-1:0][BeatW-1:0] in_tdata;
  logic [NumPorts-1:0][KeepW-1:0] in_tkeep;
  logic [NumPorts-1:0]            in_tlast;
  logic [NumPorts-1:0]            rpt_tvalid;
  logic [NumPorts-1:0]            rpt_tready;
  logic [NumPorts-1:0][BeatW-1:0] rpt_tdata;
  logic [NumPorts-1:0][KeepW-1:0] rpt_tkeep;
  logic [NumPorts-1:0]            rpt_tlast;

  assign in_tvalid = {
    in7_tvalid_i, in6_tvalid_i, in5_tvalid_i, in4_tvalid_i,
    in3_tvalid_i, in2_tvalid_i, in1_tvalid_i, in0_tvalid_i
  };
  assign in_tdata = {
    in7_tdata_i, in6_tdata_i, in5_tdata_i, in4_tdata_i,
    in3_tdata_i, in2_tdata_i, in1_tdata_i, in0_tdata_i
  };
  assign in_tkeep = {
    in7_tkeep_i, in6_tkeep_i, in5_tkeep_i, in4_tkeep_i,
    in3_tkeep_i, in2_tkeep_i, in1_tkeep_i, in0_tkeep_i
  };
  assign in_tlast = {
    in7_tlast_i, in6_tlast_i, in5_tlast_i, in4_tlast_i,
    in3_tlast_i, in2_tlast_i, in1_tlast_i, in0_tlast_i
  };
  assign {
    in7_tready_o, in6_tready_o, in5_tready_o, in4_tready_o,
    in3_tready_o, in2_tready_o, in1_tready_o, in0_tready_o
  } = in_tready;

  assign rpt_tready = {
    rpt7_tready_i, rpt6_tready_i, rpt5_tready_i, rpt4_tready_i,
    rpt3_tready_i, rpt2_tready_i, rpt1_tready_i, rpt0_tready_i
  };
  assign {
    rpt7_tvalid_o, rpt6_tvalid_o, rpt5_tvalid_o, rpt4_tvalid_o,
    rpt3_tvalid_o, rpt2_tvalid_o, rpt1_tvalid_o, rpt0_tvalid_o
  } = rpt_tvalid;
  assign {
    rpt7_tdata_o, rpt6_tdata_o, rpt5_tdata_o, rpt4_tdata_o,
    rpt3_tdata_o, rpt2_tdata_o, rpt1_tdata_o, rpt0_tdata_o
  } = rpt_tdata;
  assign {
    rpt7_tkeep_o, rpt6_tkeep_o, rpt5_tkeep_o, rpt4_tkeep_o,
    rpt3_tkeep_o, rpt2_tkeep_o, rpt1_tkeep_o, rpt0_tkeep_o
  } = rpt_tkeep;
  assign {
    rpt7_tlast_o, rpt6_tlast_o, rpt5_tlast_o, rpt4_tlast_o,
    rpt3_tlast_o, rpt2_tlast_o, rpt1_tlast_o, rpt0_tlast_o
  } = rpt_tlast;

  // Configuration
  logic         init_done;
  logic         port_enable_write;
  logic [7:0]   port_enable_data;
  logic [7:0]   port_enabled;
  ts_t          silence_bound;
  ts_t          future_bound;
  ts_t          tick_interval;
  logic [7:0]   high_water;
  logic [31:0]  stall_bound;
  logic [7:0]   snapshot_depth;
  session_cfg_t session_cfg[NumPorts];
  logic         cmd_valid;
  logic         cmd_ready;
  command_t     cmd;
  logic         resume;

  // Ingress to sequencer
  logic        head_valid[NumPorts];
  order_msg_t  head[NumPorts];
  logic        head_pop[NumPorts];
  ts_t         watermark[NumPorts];
  port_state_e port_state[NumPorts];
  ts_t         join_ts[NumPorts];
  logic        port_flush[NumPorts];
  logic        ingress_drop[NumPorts];

  // Pipeline
  logic       seq_valid;
  logic       seq_ready;
  seq_item_t  seq_item;
  logic       released;
  logic       book_req_valid;
  logic       book_req_ready;
  book_req_t  book_req;
  logic       session_reject;
  logic       outcome_valid;
  logic       outcome_ready;
  outcome_t   outcome;
  logic       book_init_done;

  // Report fan-out
  logic       report_valid[NumPorts];
  report_t    report[NumPorts];
  logic       report_reopen[NumPorts];
  logic       slow_consumer[NumPorts];
  conn_t      connection[NumPorts];
  logic       egress_drop[NumPorts];
  logic       jnl_valid;
  logic       jnl_ready;
  logic [BeatW-1:0] jnl_beat;
  logic       jnl_last;
  jnl_pos_t   jnl_taken;
  logic       md_valid;
  logic       md_ready;
  md_entry_t  md_msg;
  logic       journal_stall;
  logic       journal_stalled;
  logic       sequencer_hold;

  assign init_done = book_init_done;

  // Registers
  ame_regs #(
    .FeatAuction (FeatAuction),
    .FeatIceberg (FeatIceberg),
    .FeatStp     (FeatStp),
    .FeatSnapshot(FeatSnapshot)
  ) u_regs (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .psel_i             (apb_psel_i),
    .penable_i          (apb_penable_i),
    .pwrite_i           (apb_pwrite_i),
    .paddr_i            (apb_paddr_i),
    .pwdata_i           (apb_pwdata_i),
    .pstrb_i            (apb_pstrb_i),
    .pprot_i            (apb_pprot_i),
    .pready_o           (apb_pready_o),
    .prdata_o           (apb_prdata_o),
    .pslverr_o          (apb_pslverr_o),
    .init_done_i        (init_done),
    .journal_stall_i    (journal_stalled),
    .port_state_i       (port_state),
    .port_enabled_i     (port_enabled),
    .port_enable_write_o(port_enable_write),
    .port_enable_data_o (port_enable_data),
    .silence_bound_o    (silence_bound),
    .future_bound_o     (future_bound),
    .tick_interval_o    (tick_interval),
    .high_water_o       (high_water),
    .stall_bound_o      (stall_bound),
    .snapshot_depth_o   (snapshot_depth),
    .session_cfg_o      (session_cfg),
    .cmd_valid_o        (cmd_valid),
    .cmd_ready_i        (cmd_ready),
    .cmd_o              (cmd),
    .ingress_drop_i     (ingress_drop),
    .egress_drop_i      (egress_drop),
    .released_i         (released),
    .session_reject_i   (session_reject)
  );

  // Ingress ports
  for (genvar port = 0; port < NumPorts; port++) begin : g_ingress
    ame_ingress u_ingress (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .init_done_i   (init_done),
      .time_i        (time_i),
      .future_bound_i(future_bound),
      .s_tvalid_i    (in_tvalid[port]),
      .s_tready_o    (in_tready[port]),
      .s_tdata_i     (in_tdata[port]),
      .s_tkeep_i     (in_tkeep[port]),
      .s_tlast_i     (in_tlast[port]),
      .port_state_i  (port_state[port]),
      .join_ts_i     (join_ts[port]),
      .flush_i       (port_flush[port]),
      .head_valid_o  (head_valid[port]),
      .head_o        (head[port]),
      .pop_i         (head_pop[port]),
      .watermark_o   (watermark[port]),
      .drop_o        (ingress_drop[port])
    );
  end

  // Sequencer
  ame_sequencer u_sequencer (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .init_done_i        (init_done),
    .time_i             (time_i),
    .silence_bound_i    (silence_bound),
    .tick_interval_i    (tick_interval),
    .snapshot_depth_i   (snapshot_depth),
    .head_valid_i       (head_valid),
    .head_i             (head),
    .pop_o              (head_pop),
    .watermark_i        (watermark),
    .port_state_o       (port_state),
    .join_ts_o          (join_ts),
    .flush_o            (port_flush),
    .port_enable_write_i(port_enable_write),
    .port_enable_data_i (port_enable_data),
    .port_enabled_o     (port_enabled),
    .session_cfg_i      (session_cfg),
    .cmd_valid_i        (cmd_valid),
    .cmd_ready_o        (cmd_ready),
    .cmd_i              (cmd),
    .resume_o           (resume),
    .slow_consumer_i    (slow_consumer),
    .connection_i       (connection),
    .journal_stall_i    (journal_stall),
    .hold_i             (sequencer_hold),
    .out_valid_o        (seq_valid),
    .out_ready_i        (seq_ready),
    .out_o              (seq_item),
    .released_o         (released)
  );

  // Session and validation
  ame_session #(
    .FeatAuction (FeatAuction),
    .FeatIceberg (FeatIceberg),
    .FeatStp     (FeatStp),
    .FeatSnapshot(FeatSnapshot)
  ) u_session (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (seq_valid),
    .in_ready_o (seq_ready),
    .in_i       (seq_item),
    .out_valid_o(book_req_valid),
    .out_ready_i(book_req_ready),
    .out_o      (book_req),
    .reject_o   (session_reject)
  );

  // Book engine
  ame_book #(
    .FeatAuction (FeatAuction),
    .FeatIceberg (FeatIceberg),
    .FeatStp     (FeatStp),
    .FeatSnapshot(FeatSnapshot)
  ) u_book (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .init_done_o(book_init_done),
    .in_valid_i (book_req_valid),
    .in_ready_o (book_req_ready),
    .in_i       (book_req),
    .out_valid_o(outcome_valid),
    .out_ready_i(outcome_ready),
    .out_o      (outcome)
  );

  // Reports, market data and journal records
  ame_report #(
    .FeatAuction (FeatAuction),
    .FeatSnapshot(FeatSnapshot)
  ) u_report (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .in_valid_i  (outcome_valid),
    .in_ready_o  (outcome_ready),
    .in_i        (outcome),
    .jnl_taken_i (jnl_taken),
    .rpt_valid_o (report_valid),
    .rpt_o       (report),
    .rpt_reopen_o(report_reopen),
    .jnl_valid_o (jnl_valid),
    .jnl_ready_i (jnl_ready),
    .jnl_beat_o  (jnl_beat),
    .jnl_last_o  (jnl_last),
    .md_valid_o  (md_valid),
    .md_ready_i  (md_ready),
    .md_o        (md_msg)
  );

  for (genvar port = 0; port < NumPorts; port++) begin : g_egress
    ame_egress u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .high_water_i   (high_water),
      .in_valid_i     (report_valid[port]),
      .in_i           (report[port]),
      .reopen_i       (report_reopen[port]),
      .m_tvalid_o     (rpt_tvalid[port]),
      .m_tready_i     (rpt_tready[port]),
      .m_tdata_o      (rpt_tdata[port]),
      .m_tkeep_o      (rpt_tkeep[port]),
      .m_tlast_o      (rpt_tlast[port]),
      .slow_consumer_o(slow_consumer[port]),
      .connection_o   (connection[port]),
      .drop_o         (egress_drop[port])
    );
  end

  ame_journal u_journal (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .stall_bound_i(stall_bound),
    .resume_i    (resume),
    .jnl_valid_i (jnl_valid),
    .jnl_ready_o (jnl_ready),
    .jnl_beat_i  (jnl_beat),
    .jnl_last_i  (jnl_last),
    .jnl_taken_o (jnl_taken),
    .md_valid_i  (md_valid),
    .md_ready_o  (md_ready),
    .md_i        (md_msg),
    .jnl_tvalid_o(jnl_tvalid_o),
    .jnl_tready_i(jnl_tready_i),
    .jnl_tdata_o (jnl_tdata_o),
    .jnl_tkeep_o (jnl_tkeep_o),
    .jnl_tlast_o (jnl_tlast_o),
    .md_tvalid_o (md_tvalid_o),
    .md_tready_i (md_tready_i),
    .md_tdata_o  (md_tdata_o),
    .md_tkeep_o  (md_tkeep_o),
    .md_tlast_o  (md_tlast_o),
    .stall_o     (journal_stall),
    .stalled_o   (journal_stalled),
    .hold_o      (sequencer_hold)
  );

  // Top-level invariants
  `AME_ASSERT(seq_item_known, seq_valid |-> !$isunknown(seq_item), clk_i, rst_n)
  `AME_ASSERT(outcome_known, outcome_valid |-> !$isunknown(outcome.kind), clk_i, rst_n)

endmodule
