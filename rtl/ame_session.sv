`include "ame_assert.svh"

// Session stage between the sequencer and the book engine. Every order message
// is checked against its session's enable, kill, sequence and throttle state
// and against its static fields, and every event updates that state at its
// place in the stream. The state is read in the compare stage and written in
// the update stage one cycle later, so the compare stage also works out the
// results against the update the item ahead is about to make, and the update
// stage picks the right set.
module ame_session
  import ame_pkg::*;
#(
    // Only FeatIceberg and FeatStp change anything here, the others keep the
    // unit parameter lists alike.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit FeatAuction  = DefFeatAuction,
    parameter bit FeatIceberg  = DefFeatIceberg,
    parameter bit FeatStp      = DefFeatStp,
    parameter bit FeatSnapshot = DefFeatSnapshot
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  seq_item_t in_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output book_req_t out_o,
    output logic      reject_o
);

  localparam logic [31:0] SeqOne = 32'd1;
  localparam logic [15:0] CountMax = 16'hffff;

  // Each stage and helper decodes the whole frame but reads only a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  order_msg_t entry_msg;
  order_msg_t a_msg;

  // Session events with a session number of 8 or more change no state.
  function automatic logic session_event(seq_item_t item, event_code_e code);
    event_msg_t event_msg;
    event_msg = event_msg_t'(item.payload);
    return item.is_event && event_msg.code == code && event_msg.session[7:PortW] == '0;
  endfunction

  function automatic session_cfg_t event_cfg(seq_item_t item);
    event_msg_t   event_msg;
    session_cfg_t cfg;
    event_msg = event_msg_t'(item.payload);
    cfg = session_cfg_t'(event_msg.arg[31:0]);

    // Without STP we drop the group and action here, so that no stage keeps them
    if (!FeatStp) begin
      cfg.stp_group  = '0;
      cfg.stp_action = STP_CANCEL_RESTING;
    end
    return cfg;
  endfunction

  // Field checks, which need no session state
  function automatic reason_e field_verdict(order_msg_t msg);
    logic is_new;
    logic is_cancel;
    logic is_replace;
    logic is_mass;
    logic instr_checked;
    logic is_market;
    logic is_day;
    logic has_display;
    logic bad_common;
    logic bad_new;
    logic bad_replace;
    logic zero_qty;

    is_new = msg.msg_type == MSG_NEW_ORDER;
    is_cancel = msg.msg_type == MSG_CANCEL;
    is_replace = msg.msg_type == MSG_REPLACE;
    is_mass = msg.msg_type == MSG_MASS_CANCEL;
    instr_checked = is_new || is_cancel || is_replace || (is_mass && msg.mc_instr_filter);
    is_market = msg.ord_type == ORD_MARKET;
    is_day = msg.tif == TIF_DAY;
    has_display = msg.orig_or_display != '0;

    // The ingress drops other message types, we reject them here as well
    // rather than hand the book something it cannot decode.
    bad_common = !(is_new || is_cancel || is_replace || is_mass) ||
        (instr_checked && msg.instrument >= 8'(NumInstr)) || msg.reserved != '0 ||
        msg.tif == TIF_RSVD;
    bad_new = is_new && ((msg.post_only && (is_market || !is_day)) ||
        (has_display && (is_market || !is_day)));
    bad_replace = is_replace && (is_market || !is_day || msg.post_only);
    zero_qty = (is_new || is_replace) && msg.quantity == '0;

    if (bad_common || bad_new || bad_replace) return RSN_BAD_FIELD;
    if (zero_qty) return RSN_ZERO_QTY;
    if (is_new && has_display && !FeatIceberg) return RSN_FEATURE_ABSENT;
    return RSN_NONE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Session state
  logic         [NumPorts-1:0] enabled_q;
  logic         [NumPorts-1:0] killed_q;
  logic         [        31:0] expected_q        [NumPorts];
  logic         [        31:0] expected_next_q   [NumPorts];
  session_cfg_t                cfg_q             [NumPorts];
  ts_t                         window_q          [NumPorts];
  logic         [        15:0] count_q           [NumPorts];

  // Pipeline registers
  logic                        advance;
  logic                        skid_valid_q;
  seq_item_t                   skid_q;
  logic                        in_take;
  logic                        entry_valid;
  seq_item_t                   entry_item;

  logic                        a_valid_q;
  seq_item_t                   a_item_q;
  reason_e                     a_field_q;
  ts_t                         a_window_q;

  logic                        b_valid_q;
  seq_item_t                   b_item_q;
  reason_e                     b_field_q;
  ts_t                         b_window_q;
  logic                        b_fwd_counted_q;
  logic                        b_fwd_one_q;
  logic         [         1:0] b_vs_expected_q;
  logic         [         1:0] b_vs_next_q;
  logic         [         1:0] b_vs_one_q;
  logic         [         1:0] b_window_stored_q;
  logic         [         1:0] b_window_ahead_q;

  logic                        c_valid_q;
  book_req_t                   c_req_q;
  logic                        reject_q;

  // Whole pipeline moves together
  assign advance     = !c_valid_q || out_ready_i;

  // Input skid
  assign in_ready_o  = !skid_valid_q;
  assign in_take     = in_valid_i && in_ready_o;
  assign entry_valid = skid_valid_q || in_take;
  assign entry_item  = skid_valid_q ? skid_q : in_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (advance) begin
      skid_valid_q <= 1'b0;
    end else if (in_take) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take && !advance) begin
      skid_q <= in_i;
    end
  end

  // Decode stage
  //
  // The window needs the throttle shift, which an EV_PORT_UP still in stage A
  // or B may be about to change, so we take the shift from the youngest such
  // event of the same session before falling back to the stored cfg.
  logic [4:0] entry_shift;
  ts_t        entry_window;
  logic       a_port_up;
  logic       b_port_up;

  assign entry_msg = order_msg_t'(entry_item.payload);
  assign a_msg     = order_msg_t'(a_item_q.payload);
  assign a_port_up = a_valid_q && session_event(a_item_q, EV_PORT_UP);
  assign b_port_up = b_valid_q && session_event(b_item_q, EV_PORT_UP);

  always_comb begin
    entry_shift = cfg_q[entry_item.port].throttle_shift;
    if (a_port_up && a_item_q.port == entry_item.port) begin
      entry_shift = event_cfg(a_item_q).throttle_shift;
    end else if (b_port_up && b_item_q.port == entry_item.port) begin
      entry_shift = event_cfg(b_item_q).throttle_shift;
    end
  end

  assign entry_window = entry_msg.timestamp >> entry_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (advance) begin
      a_valid_q <= entry_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      a_item_q   <= entry_item;
      a_field_q  <= field_verdict(entry_msg);
      a_window_q <= entry_window;
    end
  end

  // Compare stage
  //
  // Each compare result is {less, greater}. The window equality is kept in
  // two 32-bit halves and joined in the update stage.
  logic [31:0] a_seq;
  logic [31:0] a_expected;
  logic [31:0] a_expected_next;
  ts_t         a_window_stored;

  logic        b_counts;
  logic        same_session;

  assign a_seq           = a_msg.session_seq;
  assign a_expected      = expected_q[a_item_q.port];
  assign a_expected_next = expected_next_q[a_item_q.port];
  assign a_window_stored = window_q[a_item_q.port];
  assign same_session    = a_valid_q && b_valid_q && b_item_q.port == a_item_q.port;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      b_item_q <= a_item_q;
      b_field_q <= a_field_q;
      b_window_q <= a_window_q;
      b_vs_expected_q <= {a_seq < a_expected, a_seq > a_expected};
      b_vs_next_q <= {a_seq < a_expected_next, a_seq > a_expected_next};
      b_vs_one_q <= {a_seq < SeqOne, a_seq > SeqOne};
      b_window_stored_q <= {
        a_window_q[63:32] == a_window_stored[63:32], a_window_q[31:0] == a_window_stored[31:0]
      };
      b_window_ahead_q <= {
        a_window_q[63:32] == b_window_q[63:32], a_window_q[31:0] == b_window_q[31:0]
      };
    end
  end

  // Forwarding from the item in stage B, which updates the state on the same
  // edge that stage A moves into B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q       <= 1'b0;
      b_fwd_counted_q <= 1'b0;
      b_fwd_one_q     <= 1'b0;
    end else if (advance) begin
      b_valid_q       <= a_valid_q;
      b_fwd_counted_q <= same_session && b_counts;
      b_fwd_one_q     <= same_session && b_port_up;
    end
  end

  // Update stage
  session_t            b_port;
  logic                b_is_msg;
  logic                b_enabled;
  logic                b_killed;
  logic         [ 1:0] b_seq_cmp;
  logic                b_window_same;
  logic         [15:0] b_count;
  logic         [15:0] b_limit;
  logic                b_throttled;
  logic                b_reaches_seq;
  reason_e             b_verdict;
  logic                b_mass_cancel;
  reason_e             b_cancel_reason;
  session_cfg_t        b_cfg;
  logic                b_commit;
  logic                b_disconnect;
  logic                b_slow_consumer;
  logic                b_kill;
  logic                b_unkill;

  assign b_port    = b_item_q.port;
  assign b_is_msg  = !b_item_q.is_event;
  assign b_enabled = enabled_q[b_port];
  assign b_killed  = killed_q[b_port];
  assign b_limit   = cfg_q[b_port].throttle_limit;

  always_comb begin
    if (b_fwd_one_q) begin
      b_seq_cmp = b_vs_one_q;
    end else if (b_fwd_counted_q) begin
      b_seq_cmp = b_vs_next_q;
    end else begin
      b_seq_cmp = b_vs_expected_q;
    end
  end

  assign b_window_same = b_fwd_counted_q ? &b_window_ahead_q : &b_window_stored_q;
  assign b_count = b_window_same ? count_q[b_port] : '0;
  assign b_throttled = b_limit != '0 && b_count >= b_limit;
  assign b_reaches_seq = b_is_msg && b_enabled && !b_killed;
  assign b_counts = b_valid_q && b_reaches_seq && b_seq_cmp == 2'b00;
  assign b_commit = b_valid_q && advance;

  assign b_disconnect = session_event(
      b_item_q, EV_PORT_DOWN
  ) || session_event(
      b_item_q, EV_PORT_DEAD
  );
  assign b_slow_consumer = session_event(b_item_q, EV_SLOW_CONSUMER);
  assign b_kill = session_event(b_item_q, CMD_KILL_SESSION);
  assign b_unkill = session_event(b_item_q, CMD_UNKILL_SESSION);

  always_comb begin
    if (!b_is_msg) begin
      b_verdict = RSN_NONE;
    end else if (!b_enabled) begin
      b_verdict = RSN_SESSION_DISABLED;
    end else if (b_killed) begin
      b_verdict = RSN_SESSION_KILLED;
    end else if (b_seq_cmp[1]) begin
      b_verdict = RSN_SEQ_DUPLICATE;
    end else if (b_seq_cmp[0]) begin
      b_verdict = RSN_SEQ_GAP;
    end else if (b_throttled) begin
      b_verdict = RSN_THROTTLED;
    end else begin
      b_verdict = b_field_q;
    end
  end

  always_comb begin
    b_mass_cancel   = 1'b0;
    b_cancel_reason = RSN_NONE;
    if (b_slow_consumer) begin
      b_mass_cancel   = 1'b1;
      b_cancel_reason = RSN_DISCONNECT;
    end else if (b_disconnect) begin
      b_mass_cancel   = cfg_q[b_port].cancel_on_disconnect;
      b_cancel_reason = cfg_q[b_port].cancel_on_disconnect ? RSN_DISCONNECT : RSN_NONE;
    end else if (b_kill) begin
      b_mass_cancel   = 1'b1;
      b_cancel_reason = RSN_SESSION_KILL;
    end
  end

  assign b_cfg = b_port_up ? event_cfg(b_item_q) : cfg_q[b_port];

  // Session state update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= '0;
      killed_q  <= '0;
      for (int s = 0; s < NumPorts; s++) begin
        expected_q[s]      <= SeqOne;
        expected_next_q[s] <= SeqOne + 32'd1;
        cfg_q[s]           <= '0;
        window_q[s]        <= '0;
        count_q[s]         <= '0;
      end
    end else if (b_commit) begin
      if (b_counts) begin
        expected_q[b_port]      <= expected_next_q[b_port];
        expected_next_q[b_port] <= expected_next_q[b_port] + 32'd1;
        window_q[b_port]        <= b_window_q;
        count_q[b_port]         <= b_count == CountMax ? CountMax : b_count + 16'd1;
      end

      if (b_port_up) begin
        enabled_q[b_port]       <= 1'b1;
        expected_q[b_port]      <= SeqOne;
        expected_next_q[b_port] <= SeqOne + 32'd1;
        cfg_q[b_port]           <= event_cfg(b_item_q);
      end

      if (b_disconnect || b_slow_consumer) begin
        enabled_q[b_port] <= 1'b0;
      end

      if (b_kill) begin
        killed_q[b_port] <= 1'b1;
      end

      if (b_unkill) begin
        killed_q[b_port] <= 1'b0;
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      reject_q  <= 1'b0;
    end else begin
      reject_q <= b_commit && b_verdict != RSN_NONE;
      if (advance) begin
        c_valid_q <= b_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      c_req_q.item          <= b_item_q;
      c_req_q.verdict       <= b_verdict;
      c_req_q.mass_cancel   <= b_mass_cancel;
      c_req_q.cancel_reason <= b_cancel_reason;
      c_req_q.cfg           <= b_cfg;
    end
  end

  assign out_valid_o = c_valid_q;
  assign out_o       = c_req_q;
  assign reject_o    = reject_q;

  // Handshakes
  `AME_ASSERT_HANDSHAKE(InHandshake_A, in_valid_i, in_ready_o, in_i, clk_i, rst_ni)
  `AME_ASSERT_HANDSHAKE(OutHandshake_A, out_valid_o, out_ready_i, out_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(InReadyKnown_A, in_ready_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(OutValidKnown_A, out_valid_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(RejectKnown_A, reject_o, clk_i, rst_ni)
  `AME_ASSERT_KNOWN(OutDataKnown_A, out_valid_o ? out_o : '0, clk_i, rst_ni)

  // Skid holds at most one item and only while the pipeline is stalled
  `AME_ASSERT(SkidOnlyOnStall_A, in_take && !advance |=> skid_valid_q, clk_i, rst_ni)
  `AME_ASSERT(SkidDrains_A, skid_valid_q && advance |=> !skid_valid_q, clk_i, rst_ni)

  // Output invariants
  `AME_ASSERT(EventNoVerdict_A, out_valid_o && out_o.item.is_event |-> out_o.verdict == RSN_NONE,
              clk_i, rst_ni)
  `AME_ASSERT(MessageNoMassCancel_A, out_valid_o && !out_o.item.is_event |-> !out_o.mass_cancel,
              clk_i, rst_ni)
  `AME_ASSERT(CancelReason_A,
              out_valid_o |-> out_o.mass_cancel == (out_o.cancel_reason != RSN_NONE), clk_i, rst_ni)
  `AME_ASSERT(RejectPulse_A, reject_o |-> $past(b_commit && b_is_msg), clk_i, rst_ni)

  // State invariants
  for (genvar s = 0; s < NumPorts; s++) begin : gen_state_assert
    `AME_ASSERT(ExpectedNext_A, expected_next_q[s] == expected_q[s] + 32'd1, clk_i, rst_ni)
    `AME_ASSERT(EnabledKnown_A, !$isunknown({enabled_q[s], killed_q[s]}), clk_i, rst_ni)
  end

  // Forwarding picks at most one source
  `AME_ASSERT(ForwardOneHot_A, !(b_fwd_one_q && b_fwd_counted_q), clk_i, rst_ni)
  `AME_ASSERT(ForwardNeedsValid_A, (b_fwd_one_q || b_fwd_counted_q) |-> b_valid_q, clk_i, rst_ni)

  `AME_COVER(BackToBackSession_C, b_commit && b_fwd_counted_q && b_counts, clk_i, rst_ni)
  `AME_COVER(PortUpThenMessage_C, b_commit && b_fwd_one_q && b_is_msg, clk_i, rst_ni)
  `AME_COVER(Duplicate_C, b_commit && b_verdict == RSN_SEQ_DUPLICATE, clk_i, rst_ni)
  `AME_COVER(Gap_C, b_commit && b_verdict == RSN_SEQ_GAP, clk_i, rst_ni)
  `AME_COVER(Throttled_C, b_commit && b_verdict == RSN_THROTTLED, clk_i, rst_ni)

endmodule
