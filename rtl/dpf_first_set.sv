// ============================================================================
// dpf_first_set.sv : First set bit of a vector and its index
// ============================================================================

module dpf_first_set #(
  parameter  int unsigned Width      = 8,
  parameter  bit          FromTop    = 1'b0,
  parameter  bit          OneHot     = 1'b0,
  localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic [     Width-1:0] bits_i,
  output logic                  found_o,
  output logic [     Width-1:0] first_o,
  output logic [IndexWidth-1:0] index_o
);

  assign found_o = |bits_i;

  // Isolation by a prefix OR tree
  // With OneHot set the caller holds the input one-hot or zero, and the
  // isolation is left out to keep it off the caller's path.
  if (OneHot) begin : g_one_hot
    assign first_o = bits_i;
  end else if (FromTop) begin : g_from_top
    logic [Width-1:0] above;

    always_comb begin
      above = bits_i >> 1;
      for (int d = 1; d < Width; d = d * 2) begin
        above = above | (above >> d);
      end
    end

    assign first_o = bits_i & ~above;
  end else begin : g_from_bottom
    logic [Width-1:0] below;

    always_comb begin
      below = bits_i << 1;
      for (int d = 1; d < Width; d = d * 2) begin
        below = below | (below << d);
      end
    end

    assign first_o = bits_i & ~below;
  end

  // Index encode, one OR per bit
  for (genvar b = 0; b < IndexWidth; b++) begin : g_index
    logic [Width-1:0] with_bit;

    for (genvar k = 0; k < Width; k++) begin : g_position
      assign with_bit[k] = (((k >> b) & 1) != 0);
    end

    assign index_o[b] = |(first_o & with_bit);
  end

endmodule
