// Single-port RAM wrapper with one cycle of read latency and no write mask.
// A read returns data in the next cycle and rdata_o then holds it until the
// next read, so writes and idle cycles leave rdata_o unchanged. Synthesis with
// AME_SYNTH_MACROS keeps arrays up to 4,096 bits in flops and tiles larger
// ones onto ASAP7 fakeram macros, picking the macro with the fewest wasted bits.

`include "ame_assert.svh"

module ame_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // Every macro instance is charged this many bits on top of its own, for
  // halo, pins and placement. Without it the cheapest tiling of a 16,384-deep
  // array is hundreds of 64-word macros.
  localparam longint unsigned MacroCostBits = 2048;
  localparam int unsigned NumKinds = 9;

  // Macro table
  function automatic longint unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 2048;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 64;
      6: return 64;
      7: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic longint unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 39;
      2: return 256;
      3: return 32;
      4: return 34;
      5: return 21;
      6: return 25;
      7: return 256;
      default: return 28;
    endcase
  endfunction

  function automatic longint unsigned tile_count(int unsigned kind);
    longint unsigned rows;
    longint unsigned cols;
    rows = (longint'(DEPTH) + kind_depth(kind) - 1) / kind_depth(kind);
    cols = (longint'(WIDTH) + kind_width(kind) - 1) / kind_width(kind);
    return rows * cols;
  endfunction

  function automatic longint unsigned tile_cost(int unsigned kind);
    return tile_count(kind) * (kind_depth(kind) * kind_width(kind) + MacroCostBits);
  endfunction

  // Ties are common because the macro sizes are multiples of each other, and
  // they go to the tiling with fewer macros.
  function automatic int unsigned pick_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if ((tile_cost(
              kind
          ) < tile_cost(
              best
          )) || ((tile_cost(
              kind
          ) == tile_cost(
              best
          )) && (tile_count(
              kind
          ) < tile_count(
              best
          )))) begin
        best = kind;
      end
    end
    return best;
  endfunction

`ifdef AME_SYNTH_MACROS
  localparam longint unsigned FlopMaxBits = 4096;
  localparam bit UseMacros = longint'(DEPTH) * longint'(WIDTH) > FlopMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    localparam int unsigned Kind = pick_kind();
    localparam int unsigned MacroDepth = int'(kind_depth(Kind));
    localparam int unsigned MacroWidth = int'(kind_width(Kind));
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [      RowWidth-1:0] row;
    logic [          Rows-1:0] row_ce;
    logic [      PadWidth-1:0] wdata_pad;
    logic [      PadWidth-1:0] row_data   [Rows];
    logic [      RowWidth-1:0] read_row_q;
    logic                      read_q;
    logic [         WIDTH-1:0] read_data;
    logic [         WIDTH-1:0] hold_q;

    // Address split
    if (AddrWidth > MacroAddrWidth) begin : g_row_split
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign row = RowWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_single_row
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row_ce
      assign row_ce[r] = req_i && (row == RowWidth'(r));
    end

    assign wdata_pad = PadWidth'(wdata_i);

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        case (Kind)
          0: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          1: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          2: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          5: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          6: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          7: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce[r]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
                .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
            );
          end
        endcase
      end
    end

    // Read data hold
    // The macros do not keep rd_out after a write or an idle cycle, so we
    // capture each read result and show the copy until the next read.
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // Pad bits above WIDTH are written as zero and never read back.
    logic [PadWidth-1:0] read_row_data;
    /* verilator lint_on UNUSEDSIGNAL */
    assign read_row_data = row_data[read_row_q];
    assign read_data = read_row_data[WIDTH-1:0];

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= read_data;
      end
    end

    assign rdata_o = read_q ? read_data : hold_q;

  end

  // Checks
  `AME_ASSERT_KNOWN(ReqKnown_A, req_i, clk_i, 1'b1)
  `AME_ASSERT(AddrInRange_A, req_i |-> (longint'(addr_i) < longint'(DEPTH)), clk_i, 1'b1)

endmodule
