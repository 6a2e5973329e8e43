// ============================================================================
// dpf_ram_1r1w.sv : Two-port RAM wrapper, one read and one write
// ============================================================================

// Read data one cycle after the request. A read of the address written in the
// same cycle returns unknown data, as the register-file macros do, so callers
// forward around it.
module dpf_ram_1r1w #(
  parameter  int unsigned Depth     = 64,
  parameter  int unsigned Width     = 32,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [    Width-1:0] rdata_o,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [    Width-1:0] wdata_i
);

`ifdef DPF_ASAP7_RAM
  // ==========================================================================
  // ASAP7 register-file tiles
  // ==========================================================================

  localparam int unsigned NumMacros = 3;

  // Depth, width and area in thousandths of a square micron
  localparam int unsigned MacroDepth[NumMacros] = '{32, 64, 128};
  localparam int unsigned MacroWidth[NumMacros] = '{46, 64, 64};
  localparam longint unsigned MacroArea[NumMacros] = '{82413, 229324, 275188};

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
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [     RowWidth-1:0] read_row;
    logic [     RowWidth-1:0] write_row;
    logic [     RowWidth-1:0] read_row_q;
    logic [    WideWidth-1:0] wdata_wide;
    logic [    WideWidth-1:0] row_rdata  [TileRows];

    assign tile_raddr = TileAddrWidth'(raddr_i);
    assign tile_waddr = TileAddrWidth'(waddr_i);
    assign wdata_wide = WideWidth'(wdata_i);

    // The read row is not reset because it only steers read data, which is
    // undefined until the first read.
    if (TileRows > 1) begin : g_read_row
      assign read_row  = RowWidth'(raddr_i[AddrWidth-1:TileAddrWidth]);
      assign write_row = RowWidth'(waddr_i[AddrWidth-1:TileAddrWidth]);

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= read_row;
        end
      end
    end else begin : g_single_row
      assign read_row   = '0;
      assign write_row  = '0;
      assign read_row_q = '0;
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];

    // Tiles
    for (genvar r = 0; r < TileRows; r++) begin : g_row
      logic tile_re;
      logic tile_we;

      assign tile_re = re_i && (read_row == RowWidth'(r));
      assign tile_we = we_i && (write_row == RowWidth'(r));

      for (genvar c = 0; c < TileCols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata                           = wdata_wide[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Macro)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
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
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        if (we_i && (waddr_i == raddr_i)) begin
          rdata_q <= 'x;
        end else begin
          rdata_q <= mem_q[raddr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // Assertions
  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
  else $error("dpf_ram_1r1w: read address out of range");
  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
  else $error("dpf_ram_1r1w: write address out of range");
`endif

endmodule
