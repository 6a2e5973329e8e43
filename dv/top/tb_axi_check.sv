// ============================================================================
// tb_axi_check.sv : AXI4 protocol checker for the metadata port
// ============================================================================

module tb_axi_check
  import dpf_pkg::*;
  import tb_pkg::*;
#(
  parameter int unsigned MaxReads  = 32,
  parameter int unsigned MaxWrites = 16
) (
  input logic     clk_i,
  input logic     rst_ni,
  input axi_req_t axi_req_i,
  input axi_rsp_t axi_rsp_i
);

  typedef struct {
    axi_addr_t   addr;
    int unsigned beats;
  } span_t;

  axi_req_t        prev_req;
  axi_rsp_t        prev_rsp;
  bit              prev_valid;
  span_t           read_out    [axi_id_t];
  span_t           write_out   [axi_id_t];
  int unsigned     aw_lens     [       $];
  int unsigned     w_beat;
  int unsigned     r_beat      [axi_id_t];

  longint unsigned reads_seen;
  longint unsigned writes_seen;
  int unsigned     reads_peak;
  int unsigned     writes_peak;
  bit              trace;

  initial trace = $test$plusargs("trace_axi");

  function automatic bit overlaps(axi_addr_t a, int unsigned a_beats, axi_addr_t b,
                                  int unsigned b_beats);
    axi_addr_t a_lo = a & ~axi_addr_t'(63);
    axi_addr_t a_hi = (a + axi_addr_t'(a_beats * 32 - 1)) | axi_addr_t'(63);
    axi_addr_t b_lo = b & ~axi_addr_t'(63);
    axi_addr_t b_hi = (b + axi_addr_t'(b_beats * 32 - 1)) | axi_addr_t'(63);
    return !(a_hi < b_lo || b_hi < a_lo);
  endfunction

  function automatic void check_ax(string name, axi_ax_t ax);
    int unsigned beats = int'(ax.len) + 1;
    if (ax.size != 3'd5)
      tb_error($sformatf("AXI %s size %0d, expected 32-byte beats", name, ax.size));
    if (ax.burst != 2'b01)
      tb_error($sformatf("AXI %s burst type %0d, expected INCR", name, ax.burst));
    if (ax.addr[4:0] != 0) tb_error($sformatf("AXI %s address %h not beat aligned", name, ax.addr));
    if (int'(ax.addr[11:0]) + beats * 32 > 4096)
      tb_error($sformatf("AXI %s address %h len %0d crosses 4 KB", name, ax.addr, ax.len));
  endfunction

  // ==========================================================================
  // Per-cycle checks
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid = 1'b0;
      read_out.delete();
      write_out.delete();
      aw_lens.delete();
      w_beat = 0;
      r_beat.delete();
    end else begin
      // Valid held until ready, payload stable
      if (prev_valid) begin
        if (prev_req.aw_valid && !prev_rsp.aw_ready) begin
          if (!axi_req_i.aw_valid) tb_error("AXI AW valid dropped before ready");
          else if (axi_req_i.aw != prev_req.aw) tb_error("AXI AW payload changed while waiting");
        end
        if (prev_req.w_valid && !prev_rsp.w_ready) begin
          if (!axi_req_i.w_valid) tb_error("AXI W valid dropped before ready");
          else if (axi_req_i.w != prev_req.w) tb_error("AXI W payload changed while waiting");
        end
        if (prev_req.ar_valid && !prev_rsp.ar_ready) begin
          if (!axi_req_i.ar_valid) tb_error("AXI AR valid dropped before ready");
          else if (axi_req_i.ar != prev_req.ar) tb_error("AXI AR payload changed while waiting");
        end
      end
      if ($isunknown(
              axi_req_i.aw_valid
          ) || $isunknown(
              axi_req_i.w_valid
          ) || $isunknown(
              axi_req_i.ar_valid
          ) || $isunknown(
              axi_req_i.b_ready
          ) || $isunknown(
              axi_req_i.r_ready
          ))
        tb_error("AXI valid or ready unknown");

      // W beats of a sent AW never wait on the block
      if (aw_lens.size() != 0 && axi_req_i.w_valid !== 1'b1)
        tb_error("AXI W not presented for an AW already sent");

      // Read address
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) begin
        span_t span;
        if (trace)
          tb_info(
              $sformatf(
              "AXI AR id %0d addr %h len %0d", axi_req_i.ar.id, axi_req_i.ar.addr, axi_req_i.ar.len
              ));
        check_ax("AR", axi_req_i.ar);
        span.addr  = axi_req_i.ar.addr;
        span.beats = int'(axi_req_i.ar.len) + 1;
        if (read_out.exists(axi_req_i.ar.id))
          tb_error($sformatf("AXI AR ID %0d reused while outstanding", axi_req_i.ar.id));
        foreach (write_out[id]) begin
          if (overlaps(span.addr, span.beats, write_out[id].addr, write_out[id].beats))
            tb_error($sformatf(
                     "AXI AR %h overlaps write ID %0d %h still outstanding",
                     span.addr,
                     id,
                     write_out[id].addr
                     ));
        end
        read_out[axi_req_i.ar.id] = span;
        r_beat[axi_req_i.ar.id]   = 0;
        reads_seen++;
        if (read_out.size() > MaxReads)
          tb_error($sformatf("AXI %0d reads outstanding", read_out.size()));
        if (read_out.size() > reads_peak) reads_peak = read_out.size();
      end

      // Read data
      if (axi_rsp_i.r_valid && axi_req_i.r_ready) begin
        if (trace)
          tb_info(
              $sformatf(
              "AXI R id %0d last %0d resp %0d", axi_rsp_i.r.id, axi_rsp_i.r.last, axi_rsp_i.r.resp
              ));
        if (!read_out.exists(axi_rsp_i.r.id))
          tb_error($sformatf("AXI R on idle ID %0d", axi_rsp_i.r.id));
        else begin
          r_beat[axi_rsp_i.r.id]++;
          if (axi_rsp_i.r.last) begin
            read_out.delete(axi_rsp_i.r.id);
            r_beat.delete(axi_rsp_i.r.id);
          end
        end
      end

      // Write address
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
        span_t span;
        if (trace)
          tb_info(
              $sformatf(
              "AXI AW id %0d addr %h len %0d", axi_req_i.aw.id, axi_req_i.aw.addr, axi_req_i.aw.len
              ));
        check_ax("AW", axi_req_i.aw);
        span.addr  = axi_req_i.aw.addr;
        span.beats = int'(axi_req_i.aw.len) + 1;
        if (write_out.exists(axi_req_i.aw.id))
          tb_error($sformatf("AXI AW ID %0d reused while outstanding", axi_req_i.aw.id));
        foreach (write_out[id]) begin
          if (overlaps(span.addr, span.beats, write_out[id].addr, write_out[id].beats))
            tb_error($sformatf(
                     "AXI AW %h overlaps write ID %0d %h still outstanding",
                     span.addr,
                     id,
                     write_out[id].addr
                     ));
        end
        foreach (read_out[id]) begin
          if (overlaps(span.addr, span.beats, read_out[id].addr, read_out[id].beats))
            tb_info($sformatf("note: AXI AW %h overlaps an outstanding read ID %0d", span.addr, id
                    ));
        end
        write_out[axi_req_i.aw.id] = span;
        aw_lens.push_back(span.beats);
        writes_seen++;
        if (write_out.size() > MaxWrites)
          tb_error($sformatf("AXI %0d writes outstanding", write_out.size()));
        if (write_out.size() > writes_peak) writes_peak = write_out.size();
      end

      // Write data against the AW lengths in order
      if (axi_req_i.w_valid && axi_rsp_i.w_ready) begin
        if (aw_lens.size() == 0) tb_error("AXI W beat with no write address");
        else begin
          w_beat++;
          if (axi_req_i.w.last != (w_beat == aw_lens[0]))
            tb_error($sformatf(
                     "AXI WLAST %0d on beat %0d of %0d", axi_req_i.w.last, w_beat, aw_lens[0]));
          if (w_beat == aw_lens[0] || axi_req_i.w.last) begin
            void'(aw_lens.pop_front());
            w_beat = 0;
          end
        end
      end

      // Write response
      if (axi_rsp_i.b_valid && axi_req_i.b_ready) begin
        if (!write_out.exists(axi_rsp_i.b.id))
          tb_error($sformatf("AXI B on idle ID %0d", axi_rsp_i.b.id));
        else write_out.delete(axi_rsp_i.b.id);
      end

      prev_req   = axi_req_i;
      prev_rsp   = axi_rsp_i;
      prev_valid = 1'b1;
    end
  end

  function automatic int unsigned writes_outstanding();
    return write_out.size();
  endfunction

  function automatic int unsigned reads_outstanding();
    return read_out.size();
  endfunction

endmodule
