// ============================================================================
// dpf_ram_1r1w.sv : Two-port RAM wrapper, one read and one write
// ============================================================================

// Read data one cycle after the request. A read of the address written in the
// same cycle returns unknown data, as the register-file macros do, so callers
// forward around it.
module dpf_ram_1r1w
  import dpf_ram_pkg::*;
#(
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

  localparam ram_macros_t Macros = '{
      0: '{depth: 32, width: 46, area: 82413},
      1: '{depth: 64, width: 64, area: 229324},
      2: '{depth: 128, width: 64, area: 275188},
      default: '0
  };

  localparam ram_tiles_t Tiles = ram_tiles(Depth, Width, Macros, 1'b1);
  localparam bit UseMacro = Depth * Width > FlopMaxBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef DPF_ASAP7_RAM
    typedef logic [Tiles.addr_width-1:0] tile_addr_t;
    typedef logic [Tiles.row_width-1:0] tile_row_t;
    typedef logic [Tiles.wide_width-1:0] wide_data_t;

    tile_addr_t tile_raddr;
    tile_addr_t tile_waddr;
    tile_row_t  read_row;
    tile_row_t  write_row;
    tile_row_t  read_row_q;
    wide_data_t wdata_wide;
    wide_data_t row_rdata  [Tiles.rows];

    localparam int unsigned MacroBits = Width - Tiles.rest_width;

    assign tile_raddr = tile_addr_t'(raddr_i);
    assign tile_waddr = tile_addr_t'(waddr_i);
    assign wdata_wide = wide_data_t'(wdata_i);

    // The read row is not reset because it only steers read data, which is
    // undefined until the first read.
    if (Tiles.rows > 1) begin : g_read_row
      assign read_row  = tile_row_t'(raddr_i[AddrWidth-1:Tiles.addr_width]);
      assign write_row = tile_row_t'(waddr_i[AddrWidth-1:Tiles.addr_width]);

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

    assign rdata_o[MacroBits-1:0] = row_rdata[read_row_q][MacroBits-1:0];

    // Column remainder in flops
    if (Tiles.rest_width > 0) begin : g_rest
      logic [Tiles.rest_width-1:0] rest_q       [Depth];
      logic [Tiles.rest_width-1:0] rest_rdata_q;

      always_ff @(posedge clk_i) begin
        if (we_i) begin
          rest_q[waddr_i] <= wdata_i[Width-1:MacroBits];
        end
        if (re_i) begin
          rest_rdata_q <= rest_q[raddr_i];
        end
      end

      assign rdata_o[Width-1:MacroBits] = rest_rdata_q;
    end

    // Tiles
    for (genvar r = 0; r < Tiles.rows; r++) begin : g_row
      logic tile_re;
      logic tile_we;

      assign tile_re = re_i && (read_row == tile_row_t'(r));
      assign tile_we = we_i && (write_row == tile_row_t'(r));

      for (genvar c = 0; c < Tiles.cols; c++) begin : g_col
        logic [Tiles.width-1:0] tile_wdata;
        logic [Tiles.width-1:0] tile_rdata;

        assign tile_wdata                               = wdata_wide[c*Tiles.width+:Tiles.width];
        assign row_rdata[r][c*Tiles.width+:Tiles.width] = tile_rdata;

        case (Tiles.macro)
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
  // verilog_format: off
  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
  else $error("dpf_ram_1r1w: read address out of range");
  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
  else $error("dpf_ram_1r1w: write address out of range");
`endif

  // verilog_format: on
endmodule
