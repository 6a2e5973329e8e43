// ============================================================================
// dpf_ram_1rw.sv : Single-port RAM wrapper
// ============================================================================

// Callers keep their valid bits in flops, because the contents are never
// reset.
module dpf_ram_1rw
  import dpf_ram_pkg::*;
#(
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

  localparam ram_macros_t Macros = '{
      0: '{depth: 64, width: 21, area: 56435},
      1: '{depth: 64, width: 25, area: 67185},
      2: '{depth: 64, width: 28, area: 75247},
      3: '{depth: 128, width: 64, area: 343985},
      4: '{depth: 256, width: 32, area: 343985},
      5: '{depth: 256, width: 34, area: 365484},
      6: '{depth: 64, width: 256, area: 1517411},
      7: '{depth: 256, width: 256, area: 2751883},
      8: '{depth: 2048, width: 39, area: 3353857},
      default: '0
  };

  // No 1RW user has a column remainder that would be smaller in flops, so
  // the option is left off
  localparam ram_tiles_t Tiles = ram_tiles(Depth, Width, Macros, 1'b0);
  localparam bit UseMacro = Depth * Width > FlopMaxBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef DPF_ASAP7_RAM
    typedef logic [Tiles.addr_width-1:0] tile_addr_t;
    typedef logic [Tiles.row_width-1:0] tile_row_t;
    typedef logic [Tiles.wide_width-1:0] wide_data_t;

    tile_addr_t tile_addr;
    tile_row_t  tile_row;
    tile_row_t  read_row_q;
    wide_data_t wdata_wide;
    wide_data_t row_rdata  [Tiles.rows];

    assign tile_addr  = tile_addr_t'(addr_i);
    assign wdata_wide = wide_data_t'(wdata_i);

    // The read row is not reset because it only steers read data, which is
    // undefined until the first read.
    if (Tiles.rows > 1) begin : g_read_row
      assign tile_row = tile_row_t'(addr_i[AddrWidth-1:Tiles.addr_width]);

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
    for (genvar r = 0; r < Tiles.rows; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = req_i && (tile_row == tile_row_t'(r));

      for (genvar c = 0; c < Tiles.cols; c++) begin : g_col
        logic [Tiles.width-1:0] tile_wdata;
        logic [Tiles.width-1:0] tile_rdata;

        assign tile_wdata                               = wdata_wide[c*Tiles.width+:Tiles.width];
        assign row_rdata[r][c*Tiles.width+:Tiles.width] = tile_rdata;

        case (Tiles.macro)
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
  // verilog_format: off
  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth)
  else $error("dpf_ram_1rw: address out of range");
`endif

  // verilog_format: on
endmodule
