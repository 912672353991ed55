// Free of an order that leaves the book: its main record goes back to the store first, with the
// delete of its handle from the map when the engine asks for it, and an iceberg's extension
// follows in a later step. The engine names the order and the cycles in which a step may go out.
// Without Hold the engine holds the order's fields until the last step and the main record may go
// out in the start cycle. With Hold we keep the fields ourselves from the start cycle, so the
// engine may move on, and every step goes out from our registers in a later cycle. The relink
// and extension hold inputs default to off for the engines that need neither.

`include "ame_assert.svh"

module ame_match_free
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg,
    parameter bit Hold        = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     start_i,
    input  logic     go_i,
    input  logic     keep_i,
    input  logic     map_i,
    input  handle_t  handle_i,
    input  session_t session_i,
    input  logic     iceberg_i,
    input  handle_t  extension_i,
    input  logic     relink_i        = 1'b0,
    input  handle_t  relink_handle_i = '0,
    input  handle_t  relink_prev_i   = '0,
    input  logic     hold_ext_i      = 1'b0,
    output logic     busy_o,
    output logic     last_o,

    output logic       store_push_o,
    output store_req_t store_req_o,
    output logic       map_push_o,
    output map_req_t   map_req_o
);

  logic main_q, main_d;
  logic ext_q, ext_d;
  logic main_step;
  logic ext_step;

  // Order fields, ours or the engine's
  handle_t handle;
  session_t session;
  logic iceberg;
  handle_t extension;
  logic relink;
  handle_t relink_handle;
  handle_t relink_prev;

  if (Hold) begin : g_hold
    handle_t handle_q;
    session_t session_q;
    logic iceberg_q;
    handle_t extension_q;
    logic relink_q;
    handle_t relink_handle_q;
    handle_t relink_prev_q;

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        handle_q        <= handle_i;
        session_q       <= session_i;
        iceberg_q       <= iceberg_i;
        extension_q     <= extension_i;
        relink_q        <= relink_i;
        relink_handle_q <= relink_handle_i;
        relink_prev_q   <= relink_prev_i;
      end
    end

    assign handle        = handle_q;
    assign session       = session_q;
    assign iceberg       = FeatIceberg && iceberg_q;
    assign extension     = extension_q;
    assign relink        = relink_q;
    assign relink_handle = relink_handle_q;
    assign relink_prev   = relink_prev_q;
  end else begin : g_live
    assign handle        = handle_i;
    assign session       = session_i;
    assign iceberg       = FeatIceberg && iceberg_i;
    assign extension     = extension_i;
    assign relink        = relink_i;
    assign relink_handle = relink_handle_i;
    assign relink_prev   = relink_prev_i;
  end

  // An extension still to go belongs to the order before, so it goes first
  assign main_step = go_i && !ext_q && (main_q || (!Hold && start_i));
  assign ext_step  = go_i && ext_q && !hold_ext_i;
  assign last_o    = (main_step && !iceberg) || ext_step;
  assign busy_o    = main_q || ext_q;

  // Requests of the step
  always_comb begin
    store_push_o = (main_step || ext_step) && !keep_i;
    map_push_o   = main_step && map_i && !keep_i;
    map_req_o    = '{op: MAP_DELETE_HANDLE, key: '0, handle: handle};
    store_req_o  = '0;
    if (ext_q) begin
      store_req_o.op     = STORE_FREE_EXT;
      store_req_o.handle = extension;
    end else begin
      store_req_o.op      = STORE_FREE;
      store_req_o.handle  = handle;
      store_req_o.session = session;
      store_req_o.we_prev = relink;
      store_req_o.next    = relink_handle;
      store_req_o.prev    = relink_prev;
    end
  end

  // Next step
  always_comb begin
    main_d = (start_i || main_q) && !main_step;
    ext_d  = (ext_q && !ext_step) || (main_step && iceberg);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_q <= 1'b0;
      ext_q  <= 1'b0;
    end else begin
      main_q <= main_d;
      ext_q  <= ext_d;
    end
  end

  // With Hold a new order may start in the cycle in which the last step of the one before goes
  if (Hold) begin : g_hold_start
    `AME_ASSERT(StartWhenIdle_A, start_i |-> !busy_o || last_o, clk_i, rst_ni)
  end else begin : g_live_start
    `AME_ASSERT(StartWhenIdle_A, start_i |-> !busy_o, clk_i, rst_ni)
  end
  `AME_ASSERT(OneStep_A, !(main_q && ext_q), clk_i, rst_ni)

endmodule
