// Single-port RAM wrapper with a behavioral model

module ime_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Macros only under IME_ASAP7_SRAM, which the synthesis configuration sets
`ifdef IME_ASAP7_SRAM

  // ASAP7 fakeram7 macros. Cost is the footprint with the 2 um placement halo (0.001 um^2 units),
  // so a tiling of many small macros pays for their halos.
  localparam int unsigned Macros = 9;
  localparam int unsigned MacroDepth[Macros] = '{64, 64, 64, 128, 256, 256, 64, 256, 2048};
  localparam int unsigned MacroWidth[Macros] = '{21, 25, 28, 64, 32, 34, 256, 256, 39};
  localparam int unsigned MacroArea[Macros] = '{
      144552,
      171100,
      186300,
      530432,
      568560,
      594780,
      1892300,
      3278000,
      4150698
  };

  function automatic int unsigned tiles(int unsigned tile_depth, int unsigned tile_width);
    return ((Depth + tile_depth - 1) / tile_depth) * ((Width + tile_width - 1) / tile_width);
  endfunction

  // Least total macro area, then fewest macros
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_tiles;
    int unsigned count;
    best = 0;
    best_tiles = tiles(MacroDepth[0], MacroWidth[0]);
    for (int unsigned m = 1; m < Macros; m++) begin
      count = tiles(MacroDepth[m], MacroWidth[m]);
      if ((count * MacroArea[m] < best_tiles * MacroArea[best]) ||
          ((count * MacroArea[m] == best_tiles * MacroArea[best]) && (count < best_tiles))) begin
        best = m;
        best_tiles = count;
      end
    end
    return best;
  endfunction

  // Arrays over 4,096 bits are always macros. A smaller one is a macro as well when its tiling
  // takes less area than flops, which cost about 0.8 um^2 a bit in this library once the write
  // enables and the read mux are counted.
  localparam int unsigned FlopBitArea = 800;
  localparam int unsigned BestKind = pick_macro();
  localparam longint unsigned MacroFootprint =
      longint'(tiles(MacroDepth[BestKind], MacroWidth[BestKind])) * MacroArea[BestKind];
  localparam bit UseMacro = ((Depth * Width) > 4096) ||
                            (MacroFootprint < longint'(Depth) * Width * FlopBitArea);

  if (UseMacro) begin : g_macro
    localparam int unsigned Kind = BestKind;
    localparam int unsigned TileDepth = MacroDepth[Kind];
    localparam int unsigned TileWidth = MacroWidth[Kind];
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [RowWidth+TileAddrWidth-1:0] addr_full;
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] row_q;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Rows-1:0][Cols*TileWidth-1:0] rdata_rows;
    // Pad bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Cols*TileWidth-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split into row and word
    assign addr_full = (RowWidth + TileAddrWidth)'(addr_i);
    assign tile_addr = addr_full[TileAddrWidth-1:0];
    assign row = addr_full[TileAddrWidth+:RowWidth];
    assign wdata_wide = (Cols * TileWidth)'(wdata_i);

    // Row of the last read picks the output. Like the RAM output it needs no reset.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_enable;

      assign row_enable = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[c*TileWidth+:TileWidth];
        assign rdata_rows[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Kind)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    assign rdata_wide = rdata_rows[row_q];
    assign rdata_o = rdata_wide[Width-1:0];
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops
    // Behavioral array, flops in synthesis up to 4,096 bits
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // The wrapper has no reset, and the flops that drive a request keep their power-up value
  // until the first clock edge under reset, so the checks start after that edge
  logic checks_on;
  initial checks_on = 1'b0;
  always @(posedge clk_i) checks_on <= 1'b1;

  address_in_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) req_i |-> (32'(addr_i) < Depth))
  else $error("ime_ram_1p address out of range");
`endif

endmodule
