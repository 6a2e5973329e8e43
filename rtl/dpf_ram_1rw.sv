// ============================================================================
// dpf_ram_1rw.sv : Single-port RAM wrapper
// ============================================================================

// One access per cycle, whole-word write, read data one cycle after the
// request. The contents are never reset, so callers keep valid bits in flops.
module dpf_ram_1rw #(
  parameter  int unsigned Depth     = 64,
  parameter  int unsigned Width     = 32,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    Width-1:0] wdata_i,
  output logic [    Width-1:0] rdata_o
);

`ifdef DPF_ASAP7_RAM
  // ==========================================================================
  // ASAP7 macro tiles
  // ==========================================================================

  localparam int unsigned NumMacros = 9;

  // Depth, width and area in thousandths of a square micron
  localparam int unsigned MacroDepth[NumMacros] = '{64, 64, 64, 128, 256, 256, 64, 256, 2048};
  localparam int unsigned MacroWidth[NumMacros] = '{21, 25, 28, 64, 32, 34, 256, 256, 39};
  localparam longint unsigned MacroArea[NumMacros] = '{
      56435,
      67185,
      75247,
      343985,
      343985,
      365484,
      1517411,
      2751883,
      3353857
  };

  // Fewest rows first, because every extra row adds a read mux, then least area
  function automatic int unsigned pick_macro();
    longint unsigned best_cost;
    int unsigned     best;
    best_cost = '1;
    best      = 0;
    for (int unsigned i = 0; i < NumMacros; i++) begin
      longint unsigned rows;
      longint unsigned cols;
      longint unsigned cost;
      rows = (Depth + MacroDepth[i] - 1) / MacroDepth[i];
      cols = (Width + MacroWidth[i] - 1) / MacroWidth[i];
      cost = (rows << 40) + rows * cols * MacroArea[i];
      if (cost < best_cost) begin
        best_cost = cost;
        best      = i;
      end
    end
    return best;
  endfunction

  localparam int unsigned Macro = pick_macro();
  localparam int unsigned TileDepth = MacroDepth[Macro];
  localparam int unsigned TileWidth = MacroWidth[Macro];
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned TileRows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned TileCols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowWidth = (TileRows > 1) ? $clog2(TileRows) : 1;
  localparam int unsigned WideWidth = TileCols * TileWidth;

  // Arrays up to this size stay flops in every build
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = Depth * Width > FlopMaxBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef DPF_ASAP7_RAM
    logic [TileAddrWidth-1:0] tile_addr;
    logic [     RowWidth-1:0] tile_row;
    logic [     RowWidth-1:0] read_row_q;
    logic [    WideWidth-1:0] wdata_wide;
    logic [    WideWidth-1:0] row_rdata  [TileRows];

    assign tile_addr  = TileAddrWidth'(addr_i);
    assign wdata_wide = WideWidth'(wdata_i);

    // The read row is not reset because it only steers read data, which is
    // undefined until the first read.
    if (TileRows > 1) begin : g_read_row
      assign tile_row = RowWidth'(addr_i[AddrWidth-1:TileAddrWidth]);

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_row_q <= tile_row;
        end
      end
    end else begin : g_single_row
      assign tile_row   = '0;
      assign read_row_q = '0;
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];

    // Tiles
    for (genvar r = 0; r < TileRows; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = req_i && (tile_row == RowWidth'(r));

      for (genvar c = 0; c < TileCols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata                           = wdata_wide[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Macro)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x256
            fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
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
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end
`endif
  end else begin : g_flop
    // ========================================================================
    // Flop array and simulation model
    // ========================================================================

    logic [Width-1:0] mem_q   [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
          rdata_q       <= 'x;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // Assertions
  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth)
  else $error("dpf_ram_1rw: address out of range");
`endif

endmodule
