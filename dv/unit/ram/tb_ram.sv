// ============================================================================
// tb_ram.sv : RAM wrapper tiling against the macro models
// ============================================================================

module tb_ram;
  import dpf_ram_model_pkg::*;

  // ==========================================================================
  // Shapes
  // ==========================================================================

  // The array shapes of the default build's two-port RAM users, and the
  // buffer bank of the smallest build, which stays in flops
  localparam int unsigned Shapes = 5;
  localparam int unsigned ShapeDepth[Shapes] = '{16, 8, 24, 112, 64};
  localparam int unsigned ShapeWidth[Shapes] = '{512, 512, 256, 512, 256};
  localparam int unsigned MaxWidth = 512;

  // Expected macros per kind, worked out from the macro list by hand
  localparam int unsigned Expected32x46 = 11 + 0 + 6 + 0 + 0;
  localparam int unsigned Expected64x64 = 4;
  localparam int unsigned Expected128x64 = 8;

  // ==========================================================================
  // Clock, run length and watchdog
  // ==========================================================================

  logic            clk = 1'b0;
  longint unsigned cycle = 0;
  int unsigned     cycles = 4000;
  int unsigned     seed = 1;
  int unsigned     errors = 0;
  int unsigned     checks = 0;
  bit              clock_run = 1'b1;

  initial begin
    while (clock_run) begin
      #5 clk = ~clk;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 2 * longint'(cycles) + 100) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic logic [MaxWidth-1:0] random_word();
    logic [MaxWidth-1:0] word;
    for (int unsigned i = 0; i < MaxWidth / 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word;
  endfunction

  // ==========================================================================
  // Wrappers and reference arrays
  // ==========================================================================

  bit run = 1'b0;

  for (genvar s = 0; s < Shapes; s++) begin : g_shape
    localparam int unsigned Depth = ShapeDepth[s];
    localparam int unsigned Width = ShapeWidth[s];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic                 re;
    logic [AddrWidth-1:0] raddr;
    logic [    Width-1:0] rdata;
    logic                 we;
    logic [AddrWidth-1:0] waddr;
    logic [    Width-1:0] wdata;

    dpf_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
    ) u_ram (
      .clk_i  (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
    );

    logic [Width-1:0] model      [Depth];
    bit               written    [Depth];
    bit               expect_q;
    logic [Width-1:0] expected_q;

    // Reads never meet a write of their own row, which would return unknown
    // data.
    initial begin
      re       = 1'b0;
      we       = 1'b0;
      raddr    = '0;
      waddr    = '0;
      wdata    = '0;
      expect_q = 1'b0;
      for (int unsigned i = 0; i < Depth; i++) begin
        written[i] = 1'b0;
      end
    end

    always @(posedge clk) begin
      if (expect_q) begin
        checks++;
        if (rdata !== expected_q) begin
          errors++;
          $error("shape %0d (%0dx%0d): read data %h, expected %h", s, Depth, Width, rdata,
                 expected_q);
        end
      end
      expect_q   <= re && written[raddr];
      expected_q <= model[raddr];
      if (we) begin
        model[waddr]   <= wdata;
        written[waddr] <= 1'b1;
      end
    end

    always @(negedge clk) begin
      if (run) begin
        we    = ($urandom % 3) != 0;
        waddr = AddrWidth'($urandom % Depth);
        wdata = Width'(random_word());
        re    = ($urandom % 2) != 0;
        raddr = AddrWidth'($urandom % Depth);
        if (we && (raddr == waddr)) begin
          raddr = AddrWidth'((32'(raddr) + 1) % Depth);
        end
      end else begin
        we = 1'b0;
        re = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($urandom(seed));
    #1;
    $display("macros: %0d fakeregfile_32x46, %0d fakeregfile_64x64, %0d fakeregfile_128x64",
             instances[Regfile32x46], instances[Regfile64x64], instances[Regfile128x64]);
    if (instances[Regfile32x46] != Expected32x46 || instances[Regfile64x64] != Expected64x64 ||
        instances[Regfile128x64] != Expected128x64) begin
      $error("macro counts differ from the expected %0d, %0d and %0d", Expected32x46,
             Expected64x64, Expected128x64);
      errors++;
    end

    @(negedge clk);
    run = 1'b1;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    run = 1'b0;
    repeat (3) @(posedge clk);

    $display("%0d reads checked, %0d errors", checks, errors);
    if (checks < cycles) begin
      $error("too few reads checked");
      errors++;
    end
    clock_run = 1'b0;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
  end

endmodule
