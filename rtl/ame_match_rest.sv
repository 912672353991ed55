// Rest engine: puts the remainder of an accepted order on the book.
//
// The map insert goes out with the read or create of the order's own level in the start cycle.
// The level answer is registered, and once both answers are in we either take back whichever
// step succeeded and report a cancel, or allocate the handle, update an existing level and send
// the request's MAP_KICK. Then we write the order body and, on an existing level, link the old
// tail to the new order. An iceberg also allocates its extension record, whose handle we only
// learn from the store and write into the main record's body. The extension's next link holds
// the level id, and the main record is the level's tail. A replaced iceberg brings both of its
// handles along.

`include "ame_assert.svh"

module ame_match_rest
  import ame_pkg::*;
#(
    parameter bit FeatIceberg = DefFeatIceberg
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    input  logic       keep_handle_i,
    // The extension handles are read only in an iceberg build
    // verilator lint_off UNUSEDSIGNAL
    input  handle_t    extension_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       iceberg_i,
    input  logic       more_i,
    input  qty_t       display_i,
    input  map_key_t   order_key_i,
    input  level_key_t own_key_i,
    input  handle_t    handle_i,
    input  qty_t       remaining_i,
    input  logic       own_found_i,
    input  level_id_t  own_level_i,
    input  outcome_t   order_oc_i,
    output logic       busy_o,
    output logic       done_o,
    output logic       cancel_o,
    output reason_e    reason_o,
    output logic       kick_o,

    input  logic     out_free_i,
    output logic     emit_o,
    output outcome_t emit_oc_o,

    input  logic        map_ready_i,
    input  logic        map_got_i,
    input  map_status_e map_status_i,
    output logic        map_push_o,
    output logic        map_capture_o,
    output map_req_t    map_req_o,

    input  logic       store_ready_i,
    input  logic       store_got_i,
    // verilator lint_off UNUSEDSIGNAL
    input  handle_t    store_handle_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       store_push_o,
    output logic       store_capture_o,
    output store_req_t store_req_o,

    input  logic    lx_ready_i,
    input  logic    lx_got_i,
    input  lx_rsp_t lx_rsp_i,
    output logic    lx_push_o,
    output logic    lx_capture_o,
    output lx_req_t lx_req_o
);

  typedef enum logic [2:0] {
    RS_IDLE,
    RS_MAP,
    RS_BODY,
    RS_LINK,
    RS_EXT_ALLOC,
    RS_EXT_WAIT,
    RS_LEVEL,
    RS_EXT_BODY
  } rest_state_e;

  rest_state_e state_q, state_d;
  level_id_t level_q, level_d;
  level_rec_t own_rec_q, own_rec_d;
  qty_t own_display_q, own_display_d;
  logic iceberg_q, iceberg_d;
  qty_t shown_q, shown_d;

  // Level answer as registered in the cycle after it lands
  logic        level_got_q;
  logic        level_ok_q;
  logic        level_full_q;
  logic [32:0] own_total_q;

  // Extension record and the level write that waits for it
  qty_t    hidden_q;
  handle_t ext_q;

  logic [32:0] own_total;
  logic        last_emit;

  assign busy_o    = state_q != RS_IDLE;
  assign own_total = {1'b0, lx_rsp_i.rec.total_qty} + {1'b0, remaining_i};

  always_comb begin
    state_d            = state_q;
    level_d            = level_q;
    own_rec_d          = own_rec_q;
    own_display_d      = own_display_q;
    iceberg_d          = iceberg_q;
    shown_d            = shown_q;
    last_emit          = 1'b0;

    done_o             = 1'b0;
    cancel_o           = 1'b0;
    reason_o           = RSN_NONE;
    kick_o             = 1'b0;
    emit_o             = 1'b0;
    map_push_o         = 1'b0;
    map_capture_o      = 1'b0;
    map_req_o          = '{op: MAP_KICK, key: order_key_i, handle: handle_i};
    store_push_o       = 1'b0;
    store_capture_o    = 1'b0;
    store_req_o        = '0;
    lx_push_o          = 1'b0;
    lx_capture_o       = 1'b0;
    lx_req_o           = '0;

    emit_oc_o          = order_oc_i;
    emit_oc_o.kind     = OC_LEVEL;
    emit_oc_o.quantity = remaining_i;
    emit_oc_o.leaves   = remaining_i;
    emit_oc_o.md_valid = 1'b1;
    emit_oc_o.md_side  = order_oc_i.side;
    emit_oc_o.md_price = order_oc_i.price;
    emit_oc_o.md_qty   = own_display_q;
    emit_oc_o.last     = !more_i;

    unique case (state_q)
      // The map insert goes out with the own-level read or create
      RS_IDLE: begin
        iceberg_d = FeatIceberg && iceberg_i;
        shown_d   = remaining_i;
        if (iceberg_d && display_i < remaining_i) begin
          shown_d = display_i;
        end
        if (start_i) begin
          map_push_o               = 1'b1;
          map_capture_o            = 1'b1;
          map_req_o                = '{op: MAP_INSERT, key: order_key_i, handle: handle_i};
          lx_push_o                = 1'b1;
          lx_capture_o             = 1'b1;
          lx_req_o.op              = own_found_i ? LX_READ : LX_CREATE;
          lx_req_o.key             = own_key_i;
          lx_req_o.level           = own_level_i;
          lx_req_o.rec.key         = own_key_i;
          lx_req_o.rec.total_qty   = remaining_i;
          // An iceberg's displayed quantity is written with its extension
          lx_req_o.rec.display_qty = remaining_i;
          lx_req_o.rec.head        = handle_i;
          lx_req_o.rec.tail        = handle_i;
          state_d                  = RS_MAP;
        end
      end

      // Whichever step failed, the other one is taken back so nothing of the order stays.
      // The level answer is judged from its registers a cycle after it lands, and the level
      // request is formed from registers whether or not it is pushed, so that no input port
      // reaches lx_req_o through the level total's adder or the decision.
      RS_MAP: begin
        own_rec_d     = lx_rsp_i.rec;
        own_display_d = lx_rsp_i.rec.display_qty + shown_q;
        level_d       = own_level_i;
        if (!own_found_i) begin
          level_d       = lx_rsp_i.level;
          own_display_d = shown_q;
        end

        // Found level update, or the removal of a created level
        lx_req_o.op              = own_found_i ? LX_WRITE : LX_REMOVE;
        lx_req_o.key             = own_key_i;
        lx_req_o.level           = level_q;
        lx_req_o.rec             = own_rec_q;
        lx_req_o.rec.tail        = handle_i;
        lx_req_o.rec.total_qty   = own_total_q[31:0];
        lx_req_o.rec.display_qty = own_display_q;

        if (map_got_i && level_got_q && map_ready_i && lx_ready_i && store_ready_i) begin
          if (map_status_i != MAP_OK) begin
            lx_push_o = !own_found_i && level_ok_q;
            reason_o  = RSN_MAP_FULL;
          end else if (!own_found_i && (level_full_q || !level_ok_q)) begin
            map_push_o = 1'b1;
            map_req_o  = '{op: MAP_DELETE_KEY, key: order_key_i, handle: '0};
            reason_o   = RSN_LEVEL_FULL;
          end else if (own_found_i && own_total_q[32]) begin
            map_push_o = 1'b1;
            map_req_o  = '{op: MAP_DELETE_KEY, key: order_key_i, handle: '0};
            reason_o   = RSN_LEVEL_TOTAL;
          end else begin
            lx_push_o           = own_found_i && !iceberg_q;
            // A replaced order already holds its handle
            store_push_o        = !keep_handle_i;
            store_req_o.op      = STORE_ALLOC;
            store_req_o.session = order_key_i.session;
            map_push_o          = 1'b1;
            kick_o              = 1'b1;
          end
          cancel_o = !kick_o;
          done_o   = cancel_o;
          if (kick_o) begin
            if (iceberg_q) begin
              state_d = keep_handle_i ? RS_LEVEL : RS_EXT_ALLOC;
            end else begin
              state_d = RS_BODY;
            end
          end else begin
            state_d = RS_IDLE;
          end
        end
      end

      // Allocation goes ahead of these writes, because the free list runs through the new link
      RS_BODY: begin
        if (store_ready_i && (own_found_i || iceberg_q || out_free_i)) begin
          store_push_o                 = 1'b1;
          store_req_o.op               = STORE_WRITE;
          store_req_o.handle           = handle_i;
          store_req_o.we_prev          = own_found_i;
          store_req_o.we_body          = 1'b1;
          store_req_o.prev             = own_rec_q.tail;
          store_req_o.body.kind        = iceberg_q ? KIND_ICEBERG_MAIN : KIND_PLAIN;
          store_req_o.body.display_qty = shown_q;
          store_req_o.body.session     = order_key_i.session;
          store_req_o.body.level       = level_q;
          if (iceberg_q) begin
            store_req_o.body = body_with_extension(store_req_o.body, ext_q);
          end
          last_emit                    = !own_found_i && !iceberg_q;
          if (iceberg_q) begin
            state_d = RS_EXT_BODY;
          end else begin
            state_d = own_found_i ? RS_LINK : RS_IDLE;
          end
        end
      end

      // The extension takes the next handle, which the store tells us
      RS_EXT_ALLOC: begin
        if (store_ready_i) begin
          store_push_o    = 1'b1;
          store_capture_o = 1'b1;
          store_req_o.op  = STORE_ALLOC_EXT;
          state_d         = RS_EXT_WAIT;
        end
      end

      RS_EXT_WAIT: begin
        if (store_got_i) begin
          state_d = RS_LEVEL;
        end
      end

      // The level takes the iceberg's displayed quantity, and a found level its new tail. The
      // request does not wait on lx_ready_i, which would otherwise select every bit of it.
      RS_LEVEL: begin
        lx_req_o.op              = LX_WRITE;
        lx_req_o.level           = level_q;
        lx_req_o.rec             = own_rec_q;
        lx_req_o.rec.tail        = handle_i;
        lx_req_o.rec.total_qty   = own_total_q[31:0];
        lx_req_o.rec.display_qty = own_display_q;
        if (!own_found_i) begin
          lx_req_o.rec.key  = own_key_i;
          lx_req_o.rec.head = handle_i;
        end
        if (lx_ready_i) begin
          lx_push_o = 1'b1;
          state_d   = RS_BODY;
        end
      end

      // The display quantity's upper bits go in the extension's previous link
      RS_EXT_BODY: begin
        if (store_ready_i && (own_found_i || out_free_i)) begin
          store_push_o        = 1'b1;
          store_req_o.op      = STORE_WRITE;
          store_req_o.handle  = ext_q;
          store_req_o.we_next = 1'b1;
          store_req_o.we_prev = 1'b1;
          store_req_o.we_body = 1'b1;
          store_req_o.next    = extension_next(level_q);
          store_req_o.prev    = handle_t'(display_i[31:ExtDisplayLowW]);
          store_req_o.body    = order_body_t'(iceberg_ext_t'{
              display_low: display_i[ExtDisplayLowW-1:0],
              hidden_qty: hidden_q
          });
          last_emit           = !own_found_i;
          state_d             = own_found_i ? RS_LINK : RS_IDLE;
        end
      end

      RS_LINK: begin
        if (store_ready_i && out_free_i) begin
          last_emit           = 1'b1;
          store_push_o        = 1'b1;
          store_req_o.op      = STORE_WRITE;
          store_req_o.handle  = own_rec_q.tail;
          store_req_o.we_next = 1'b1;
          store_req_o.next    = handle_i;
          state_d             = RS_IDLE;
        end
      end
    endcase

    if (last_emit) begin
      emit_o = 1'b1;
      done_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RS_IDLE;
      level_got_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      level_got_q <= state_q == RS_MAP && lx_got_i;
    end
  end

  always_ff @(posedge clk_i) begin
    level_q       <= level_d;
    own_rec_q     <= own_rec_d;
    own_display_q <= own_display_d;
    shown_q       <= shown_d;
    if (state_q == RS_MAP) begin
      level_ok_q   <= lx_rsp_i.ok;
      level_full_q <= lx_rsp_i.full;
      own_total_q  <= own_found_i ? own_total : {1'b0, remaining_i};
    end
  end

  if (FeatIceberg) begin : g_iceberg
    always_ff @(posedge clk_i) begin
      iceberg_q <= iceberg_d;
      hidden_q  <= remaining_i - shown_q;
      if (state_q == RS_EXT_WAIT && store_got_i) begin
        ext_q <= store_handle_i;
      end else if (start_i) begin
        ext_q <= extension_i;
      end
    end
  end else begin : g_no_iceberg
    assign iceberg_q   = 1'b0;
    assign hidden_q    = '0;
    assign ext_q       = '0;

    `AME_ASSERT(NoIceberg_A, !iceberg_d, clk_i, rst_ni)
    `AME_ASSERT(NoExtension_A, !(state_q inside {RS_EXT_ALLOC, RS_EXT_WAIT, RS_LEVEL, RS_EXT_BODY}),
                clk_i, rst_ni)
  end

  // The control starts us only once both request channels can take a push
  `AME_ASSERT(StartWhenReady_A, start_i |-> map_ready_i && lx_ready_i, clk_i, rst_ni)
  `AME_ASSERT(StartWhenIdle_A, start_i |-> state_q == RS_IDLE, clk_i, rst_ni)

endmodule
