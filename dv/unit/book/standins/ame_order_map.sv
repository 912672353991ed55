// Behavioural order map for book tests: an associative array with a settable capacity. Inserts of
// client order IDs from BOOK_MAP_REFUSED up are refused as full, as a full bucket would be.
`ifndef BOOK_MAP_REFUSED
`define BOOK_MAP_REFUSED 0
`endif
`ifndef BOOK_MAP_CAP
`define BOOK_MAP_CAP 18440
`endif
`ifndef BOOK_STALL_MASK
`define BOOK_STALL_MASK 0
`endif

module ame_order_map
  import ame_pkg::*;
#(
  parameter int unsigned Capacity = `BOOK_MAP_CAP,
  parameter int unsigned Latency = 3,
  parameter int unsigned StallMask = `BOOK_STALL_MASK
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  output logic     init_done_o,
  input  logic     req_valid_i,
  output logic     req_ready_o,
  input  map_req_t req_i,
  output logic     rsp_valid_o,
  output map_rsp_t rsp_o
);

  handle_t         entries[map_key_t];
  logic            pipe_valid[Latency];
  map_rsp_t        pipe_rsp[Latency];
  logic [7:0]      init_count;
  logic [15:0]     lfsr;

  assign init_done_o = init_count == 8'hff;
  assign req_ready_o = init_done_o && (lfsr[7:0] & StallMask[7:0]) != 8'hff;
  assign rsp_valid_o = pipe_valid[Latency-1];
  assign rsp_o       = pipe_rsp[Latency-1];

  function automatic map_rsp_t apply(map_req_t req);
    map_rsp_t rsp;
    rsp = '{status: MAP_OK, handle: '0};
    case (req.op)
      MAP_LOOKUP: begin
        if (entries.exists(req.key)) rsp.handle = entries[req.key];
        else rsp.status = MAP_MISS;
      end
      MAP_INSERT: begin
        if (entries.exists(req.key)) rsp.status = MAP_DUP;
        else if (entries.num() >= Capacity) rsp.status = MAP_FULL;
        else if (`BOOK_MAP_REFUSED != 0 && req.key.clordid >= 32'(`BOOK_MAP_REFUSED))
          rsp.status = MAP_FULL;
        else entries[req.key] = req.handle;
      end
      MAP_DELETE_KEY: begin
        if (entries.exists(req.key)) begin
          rsp.handle = entries[req.key];
          entries.delete(req.key);
        end else begin
          rsp.status = MAP_MISS;
        end
      end
      MAP_DELETE_HANDLE: begin
        map_key_t found;
        logic hit;
        hit = 1'b0;
        foreach (entries[key]) begin
          if (entries[key] == req.handle && !hit) begin
            found = key;
            hit = 1'b1;
          end
        end
        if (hit) entries.delete(found);
        else $error("map stand-in: delete of handle %0d not present", req.handle);
      end
      default: ;
    endcase
    return rsp;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count <= '0;
      lfsr <= 16'hace1;
      entries.delete();
      for (int i = 0; i < Latency; i++) pipe_valid[i] <= 1'b0;
    end else begin
      if (!init_done_o) init_count <= init_count + 1'b1;
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      for (int i = Latency - 1; i > 0; i--) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_rsp[i] <= pipe_rsp[i-1];
      end
      pipe_valid[0] <= req_valid_i && req_ready_o;
      if (req_valid_i && req_ready_o) pipe_rsp[0] <= apply(req_i);
    end
  end

endmodule
