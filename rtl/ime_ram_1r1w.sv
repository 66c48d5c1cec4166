// One-read one-write RAM wrapper with a behavioral model

module ime_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  // Macros only under IME_ASAP7_SRAM, which the synthesis configuration sets
`ifdef IME_ASAP7_SRAM

  // ASAP7 fakeregfile macros. Cost is the footprint with the 2 um placement halo (0.001 um^2
  // units), so a tiling of many small macros pays for their halos.
  localparam int unsigned Macros = 3;
  localparam int unsigned MacroDepth[Macros] = '{32, 64, 128};
  localparam int unsigned MacroWidth[Macros] = '{46, 64, 64};
  localparam int unsigned MacroArea[Macros] = '{209664, 395520, 464736};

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

    logic [RowWidth+TileAddrWidth-1:0] waddr_full;
    logic [RowWidth+TileAddrWidth-1:0] raddr_full;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Rows-1:0][Cols*TileWidth-1:0] rdata_rows;
    // Pad bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Cols*TileWidth-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split into row and word
    assign waddr_full = (RowWidth + TileAddrWidth)'(waddr_i);
    assign raddr_full = (RowWidth + TileAddrWidth)'(raddr_i);
    assign tile_waddr = waddr_full[TileAddrWidth-1:0];
    assign tile_raddr = raddr_full[TileAddrWidth-1:0];
    assign write_row  = waddr_full[TileAddrWidth+:RowWidth];
    assign read_row   = raddr_full[TileAddrWidth+:RowWidth];
    assign wdata_wide = (Cols * TileWidth)'(wdata_i);

    // Row of the last read picks the output. Like the RAM output it needs no reset.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic write_enable;
      logic read_enable;

      assign write_enable = we_i && (write_row == RowWidth'(r));
      assign read_enable  = re_i && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[c*TileWidth+:TileWidth];
        assign rdata_rows[r][c*TileWidth+:TileWidth] = tile_rdata;

        // Every bit is written, the macro's write mask is tied high
        case (Kind)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end

    assign rdata_wide = rdata_rows[read_row_q];
    assign rdata_o = rdata_wide[Width-1:0];
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // A read of the address written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // The wrapper has no reset, and the flops that drive a request keep their power-up value
  // until the first clock edge under reset, so the checks start after that edge
  logic checks_on;
  initial checks_on = 1'b0;
  always @(posedge clk_i) checks_on <= 1'b1;

  write_address_in_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) we_i |-> (32'(waddr_i) < Depth))
  else $error("ime_ram_1r1w write address out of range");

  read_address_in_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) re_i |-> (32'(raddr_i) < Depth))
  else $error("ime_ram_1r1w read address out of range");
`endif

endmodule
