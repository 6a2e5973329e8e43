// ============================================================================
// tb_axi_pkg.sv : Shared memory contents and error map for AXI tests
// ============================================================================

package tb_axi_pkg;

  typedef logic [255:0] beat_data_t;

  // Error map by 256-byte group
  localparam int unsigned ErrNone = 0;
  localparam int unsigned ErrSlv = 1;
  localparam int unsigned ErrDec = 2;

  function automatic int unsigned err_region(bit enable, longint unsigned addr);
    if (!enable) begin
      return ErrNone;
    end
    case ((addr >> 8) & 64'hF)
      64'd13:  return ErrSlv;
      64'd14:  return ErrDec;
      default: return ErrNone;
    endcase
  endfunction

  // An SLVERR read carries the error on one beat, and DECERR marks every beat.
  function automatic bit beat_has_err(int unsigned region, int unsigned beat, int unsigned len);
    if (region == ErrDec) begin
      return 1'b1;
    end
    return (region == ErrSlv) && (beat == len / 2);
  endfunction

  // Unwritten beat contents
  function automatic beat_data_t init_beat(longint unsigned beat_addr);
    beat_data_t data;
    for (int i = 0; i < 8; i++) begin
      data[i*32+:32] = 32'(beat_addr * 64'h9E37_79B9 + 64'(i) * 64'h85EB_CA6B) ^ 32'hC2B2_AE35;
    end
    return data;
  endfunction

endpackage
