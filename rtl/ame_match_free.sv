// Free of an order that leaves the book: its main record goes back to the store first, with the
// delete of its handle from the map when the engine asks for it, and an iceberg's extension
// follows in a later step. The engine names the order and the cycles in which a step may go out,
// and holds the order's fields until the last step, so we only remember which step is next.

`include "ame_assert.svh"

module ame_match_free
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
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

  assign main_step = go_i && (start_i || main_q);
  assign ext_step  = go_i && ext_q;
  assign last_o    = (main_step && !(FeatIceberg && iceberg_i)) || ext_step;
  assign busy_o    = main_q || ext_q;

  // Requests of the step
  always_comb begin
    store_push_o = (main_step || ext_step) && !keep_i;
    map_push_o   = main_step && map_i && !keep_i;
    map_req_o    = '{op: MAP_DELETE_HANDLE, key: '0, handle: handle_i};
    store_req_o  = '0;
    if (ext_step) begin
      store_req_o.op     = STORE_FREE_EXT;
      store_req_o.handle = extension_i;
    end else begin
      store_req_o.op      = STORE_FREE;
      store_req_o.handle  = handle_i;
      store_req_o.session = session_i;
    end
  end

  // Next step
  always_comb begin
    main_d = (start_i || main_q) && !go_i;
    ext_d  = ext_q && !go_i;
    if (main_step) begin
      ext_d = FeatIceberg && iceberg_i;
    end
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

  `AME_ASSERT(StartWhenIdle_A, start_i |-> !main_q && !ext_q, clk_i, rst_ni)

endmodule
