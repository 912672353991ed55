// Behavioural level index for book tests, with a settable number of levels
`ifndef BOOK_LEVEL_CAP
`define BOOK_LEVEL_CAP NumLevels
`endif
`ifndef BOOK_STALL_MASK
`define BOOK_STALL_MASK 0
`endif
// Cycles of every 32 in which the stand-in takes no request, to stand for a slow level index
`ifndef BOOK_LEVEL_BUSY
`define BOOK_LEVEL_BUSY 0
`endif

module ame_level_index
  import ame_pkg::*;
#(
  parameter int unsigned Capacity = `BOOK_LEVEL_CAP,
  parameter int unsigned Latency = 3,
  parameter int unsigned StallMask = `BOOK_STALL_MASK,
  parameter int unsigned Busy = `BOOK_LEVEL_BUSY,
  // The stand-in behaves alike with and without the option
  /* verilator lint_off UNUSEDPARAM */
  parameter bit FeatAuction = DefFeatAuction
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  output logic      init_done_o,
  input  logic      req_valid_i,
  output logic      req_ready_o,
  input  lx_req_t   req_i,
  output logic      rsp_valid_o,
  output lx_rsp_t   rsp_o,
  input  logic        [NumWalks-1:0] walk_start_i,
  input  walk_req_t                  walk_req_i [NumWalks],
  output logic        [NumWalks-1:0] walk_valid_o,
  input  logic        [NumWalks-1:0] walk_ready_i,
  output walk_level_t                walk_o     [NumWalks],
  input  logic        [NumWalks-1:0] walk_stop_i,
  input  instr_t    tob_instr_i,
  input  side_e     tob_side_i,
  output logic      tob_valid_o,
  output slot_t     tob_slot_o
);

  level_id_t   directory[level_key_t];
  level_rec_t  pool[NumLevels];
  logic        leaf[NumInstr*2][WindowTicks];
  logic [2:0]  start_word[NumInstr];
  level_id_t   free_fifo[$];
  int unsigned bump;
  logic        pipe_valid[Latency];
  lx_rsp_t     pipe_rsp[Latency];
  logic [7:0]  init_count;
  logic [15:0] lfsr;
  // Walks: the next entry is worked out afresh every cycle, so it is always exact
  logic        walk_active[NumWalks];
  logic        walk_done[NumWalks];
  walk_req_t   walk_req[NumWalks];
  logic        walk_after_valid[NumWalks];
  logic        walk_inclusive[NumWalks];
  slot_t       walk_after[NumWalks];
  // An entry once offered stays offered until it is popped, as the level stream does
  logic        walk_shown[NumWalks];

  assign init_done_o = init_count == 8'hff;
  logic [4:0]  busy_count;
  logic        busy;

  if (Busy != 0) begin : g_busy
    assign busy = 32'(busy_count) < Busy;
  end else begin : g_free
    assign busy = 1'b0;
  end

  assign req_ready_o = init_done_o && (lfsr[7:0] & StallMask[7:0]) != 8'hff && !busy;
  assign rsp_valid_o = pipe_valid[Latency-1];
  assign rsp_o       = pipe_rsp[Latency-1];

  // Best slot from the start word in better order
  always @* begin
    int row;
    int best;
    row = int'(tob_instr_i) * 2 + int'(tob_side_i);
    best = -1;
    for (int offset = 0; offset < WindowTicks; offset++) begin
      int slot;
      slot = (int'(start_word[tob_instr_i]) * 64 + offset) % WindowTicks;
      if (leaf[row][slot]) begin
        if (tob_side_i == SIDE_SELL && best < 0) best = slot;
        if (tob_side_i == SIDE_BUY) best = slot;
      end
    end
    tob_valid_o = best >= 0;
    tob_slot_o = slot_t'(best < 0 ? 0 : best);
  end

  function automatic lx_rsp_t apply(lx_req_t req);
    lx_rsp_t rsp;
    int row;
    rsp = '0;
    row = int'(req.key.instrument) * 2 + int'(req.key.side);
    case (req.op)
      LX_FIND: begin
        if (directory.exists(req.key)) begin
          rsp.ok = 1'b1;
          rsp.level = directory[req.key];
        end
      end
      LX_CREATE: begin
        if (directory.exists(req.key)) $error("level stand-in: create of existing level");
        if (bump >= Capacity && free_fifo.size() == 0) begin
          rsp.full = 1'b1;
        end else begin
          if (bump < Capacity) begin
            rsp.level = level_id_t'(bump);
            bump++;
          end else begin
            rsp.level = free_fifo.pop_front();
          end
          rsp.ok = 1'b1;
          directory[req.key] = rsp.level;
          pool[rsp.level] = req.rec;
          pool[rsp.level].key = req.key;
          leaf[row][req.key.slot] = 1'b1;
        end
      end
      LX_REMOVE: begin
        if (!directory.exists(req.key) || directory[req.key] != req.level)
          $error("level stand-in: remove of unknown level");
        directory.delete(req.key);
        leaf[row][req.key.slot] = 1'b0;
        free_fifo.push_back(req.level);
        rsp.ok = 1'b1;
      end
      LX_READ: begin
        rsp.ok = 1'b1;
        rsp.level = req.level;
        rsp.rec = pool[req.level];
      end
      LX_WRITE: begin
        pool[req.level] = req.rec;
        rsp.ok = 1'b1;
      end
      LX_RECENTER: begin
        int old_block;
        int new_block;
        old_block = int'(req.old_base >>> 6);
        new_block = int'(req.new_base >>> 6);
        rsp.ok = 1'b1;
        for (int block = old_block; block < old_block + 8; block++) begin
          if (block < new_block || block >= new_block + 8) begin
            for (int side = 0; side < 2; side++) begin
              for (int bit_index = 0; bit_index < 64; bit_index++) begin
                if (leaf[int'(req.key.instrument) * 2 + side][(block % 8 + 8) % 8 * 64 + bit_index])
                  rsp.ok = 1'b0;
              end
            end
          end
        end
        if (rsp.ok) start_word[req.key.instrument] = req.new_base[8:6];
      end
      default: $error("level stand-in: bad op");
    endcase
    return rsp;
  endfunction

  // Next entry of a walk, in offsets from the walk's own base
  /* verilator lint_off LATCH */
  always @* begin
    for (int w = 0; w < NumWalks; w++) begin
      int row;
      int start;
      int from;
      int found;
      logic descending;
      row = int'(walk_req[w].instrument) * 2 + int'(walk_req[w].side);
      start = int'(walk_req[w].base[8:6]) * 64;
      descending = (walk_req[w].side == SIDE_BUY) ^ walk_req[w].reverse;
      from = (int'(walk_after[w]) - start + WindowTicks) % WindowTicks;
      found = -1;
      for (int step = 0; step < WindowTicks; step++) begin
        int offset;
        offset = descending ? WindowTicks - 1 - step : step;
        if (found < 0 && leaf[row][(start + offset) % WindowTicks]) begin
          if (!walk_after_valid[w] || (walk_inclusive[w] && offset == from) ||
              (descending ? offset < from : offset > from)) begin
            found = offset;
          end
        end
      end
      walk_o[w] = '0;
      if (found < 0) begin
        walk_o[w].last = 1'b1;
      end else begin
        level_key_t key;
        walk_o[w].slot = slot_t'((start + found) % WindowTicks);
        walk_o[w].price = walk_req[w].base + price_t'(found);
        key = '{instrument: walk_req[w].instrument, side: walk_req[w].side, slot: walk_o[w].slot};
        walk_o[w].level = directory[key];
        walk_o[w].rec = pool[directory[key]];
      end
      walk_valid_o[w] = walk_active[w] && !walk_done[w] && (walk_shown[w] || lfsr[11 + w] == 1'b0);
    end
  end
  /* verilator lint_on LATCH */

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < NumWalks; w++) begin
        walk_active[w] <= 1'b0;
        walk_done[w] <= 1'b0;
        walk_shown[w] <= 1'b0;
      end
    end else begin
      for (int w = 0; w < NumWalks; w++) begin
        walk_shown[w] <= walk_valid_o[w] && !walk_ready_i[w] && !walk_start_i[w] &&
            !walk_stop_i[w];
        if (walk_start_i[w]) begin
          walk_active[w] <= 1'b1;
          walk_done[w] <= 1'b0;
          walk_req[w] <= walk_req_i[w];
          walk_after_valid[w] <= walk_req_i[w].from_valid;
          walk_inclusive[w] <= 1'b1;
          walk_after[w] <= walk_req_i[w].from_slot;
        end else if (walk_stop_i[w]) begin
          walk_active[w] <= 1'b0;
        end else if (walk_valid_o[w] && walk_ready_i[w]) begin
          walk_done[w] <= walk_o[w].last;
          walk_after_valid[w] <= 1'b1;
          walk_inclusive[w] <= 1'b0;
          walk_after[w] <= walk_o[w].slot;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count <= '0;
      busy_count <= '0;
      lfsr <= 16'h1ee7;
      bump = 0;
      free_fifo.delete();
      directory.delete();
      for (int r = 0; r < NumInstr * 2; r++)
        for (int s = 0; s < WindowTicks; s++) leaf[r][s] = 1'b0;
      for (int i = 0; i < NumInstr; i++) start_word[i] = '0;
      for (int i = 0; i < Latency; i++) pipe_valid[i] <= 1'b0;
    end else begin
      if (!init_done_o) init_count <= init_count + 1'b1;
      busy_count <= busy_count + 1'b1;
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
