// ============================================================================
// tb_axi_mem.sv : AXI4 memory with backpressure and error injection
// ============================================================================

module tb_axi_mem
  import dpf_pkg::*;
  import tb_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,
  input  axi_req_t axi_req_i,
  output axi_rsp_t axi_rsp_o
);

  typedef struct {
    axi_id_t         id;
    axi_addr_t       addr;
    int unsigned     beats;
    int unsigned     done;
    axi_resp_t       resp;
    longint unsigned due;
  } burst_t;

  burst_t      write_q  [$];
  burst_t      b_q      [$];
  burst_t      r_q      [$];
  burst_t      r_cur;
  bit          r_active;
  int unsigned err_beat;
  bit          trace;

  initial trace = $test$plusargs("trace_axi");

  // Scripted reads: the next reads that start within [script_lo, script_hi] take these
  // latencies and responses, one step each in AR order
  typedef struct {
    int unsigned latency;
    axi_resp_t   resp;
  } read_step_t;

  read_step_t read_script[$];
  axi_addr_t  script_lo;
  axi_addr_t  script_hi;

  // Completed writes: history lines leave the write queue, table writes are victims
  function automatic void count_write(burst_t burst);
    phys_addr_t table_end = sh_table_base + (phys_addr_t'(1) << (sh_table_log2 + 8));
    if (burst.resp != AxiRespOkay) axi_error_txns++;
    if (burst.addr >= sh_table_base && burst.addr < table_end) begin
      if (burst.resp == AxiRespOkay) begin
        if (sh_maint_busy) table_writes_maint++;
        else table_writes_ok++;
      end
    end else begin
      hist_lines_acked += burst.beats / 2;
    end
  endfunction

  // ==========================================================================
  // Channels
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q.delete();
      b_q.delete();
      r_q.delete();
      read_script.delete();
      r_active           = 1'b0;
      hist_lines_acked   = 0;
      table_writes_ok    = 0;
      table_writes_maint = 0;
      axi_error_txns     = 0;
      table_reads        = 0;
      axi_rsp_o <= '0;
    end else begin
      burst_t   entry;
      axi_rsp_t next;
      next = axi_rsp_o;

      // Address write
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) begin
        entry.id    = axi_req_i.aw.id;
        entry.addr  = axi_req_i.aw.addr;
        entry.beats = int'(axi_req_i.aw.len) + 1;
        entry.done  = 0;
        entry.resp  = axi_error_for(entry.addr, entry.beats, 1'b1);
        entry.due   = 0;
        write_q.push_back(entry);
      end

      // Write data, applied per beat unless the burst fails
      if (axi_req_i.w_valid && axi_rsp_o.w_ready && write_q.size() != 0) begin
        if (write_q[0].resp == AxiRespOkay) begin
          axi_write_beat(beat_addr_t'((write_q[0].addr >> 5) + write_q[0].done), axi_req_i.w.data,
                         axi_req_i.w.strb);
        end
        write_q[0].done++;
        if (write_q[0].done == write_q[0].beats) begin
          entry     = write_q.pop_front();
          entry.due = cycle + rand_range(axi_b_lat_min, axi_b_lat_max);
          b_q.push_back(entry);
        end
      end

      // Write response, any due ID
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) next.b_valid = 1'b0;
      if (!next.b_valid && b_q.size() != 0) begin
        int pick;
        int seen;
        pick = -1;
        seen = 0;
        foreach (b_q[i]) begin
          if (b_q[i].due <= cycle) begin
            seen++;
            if (($urandom % seen) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          next.b_valid = 1'b1;
          next.b.id    = b_q[pick].id;
          next.b.resp  = b_q[pick].resp;
          count_write(b_q[pick]);
          b_q.delete(pick);
        end
      end

      // Address read
      if (axi_req_i.ar_valid && axi_rsp_o.ar_ready) begin
        entry.id    = axi_req_i.ar.id;
        entry.addr  = axi_req_i.ar.addr;
        entry.beats = int'(axi_req_i.ar.len) + 1;
        entry.done  = 0;
        entry.resp  = axi_error_for(entry.addr, entry.beats, 1'b0);
        entry.due   = cycle + rand_range(axi_r_lat_min, axi_r_lat_max);
        if (read_script.size() != 0 && entry.addr >= script_lo && entry.addr <= script_hi) begin
          read_step_t step;
          step      = read_script.pop_front();
          entry.due = cycle + step.latency;
          if (step.resp != AxiRespOkay) entry.resp = step.resp;
        end
        r_q.push_back(entry);
      end

      // Read data, whole bursts, any due ID first
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        next.r_valid = 1'b0;
        r_cur.done++;
        if (r_cur.done == r_cur.beats) r_active = 1'b0;
      end
      if (!r_active && r_q.size() != 0) begin
        int pick;
        int seen;
        pick = -1;
        seen = 0;
        foreach (r_q[i]) begin
          if (r_q[i].due <= cycle) begin
            seen++;
            if (($urandom % seen) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          r_cur    = r_q[pick];
          r_active = 1'b1;
          if (trace)
            tb_info($sformatf(
                    "mem R burst id %0d beats %0d resp %0d", r_cur.id, r_cur.beats, r_cur.resp));
          err_beat = $urandom % r_cur.beats;
          if (r_cur.resp != AxiRespOkay) axi_error_txns++;
          if (r_cur.addr >= sh_table_base &&
              r_cur.addr < sh_table_base + (phys_addr_t'(1) << (sh_table_log2 + 8)))
            table_reads++;
          r_q.delete(pick);
        end
      end
      if (r_active && !next.r_valid && !chance(axi_r_gap_pct)) begin
        next.r_valid = 1'b1;
        next.r.id = r_cur.id;
        next.r.data = axi_read_beat(beat_addr_t'((r_cur.addr >> 5) + r_cur.done));
        // An error is signalled on one beat or on all of them
        next.r.resp  = (r_cur.done == err_beat || r_cur.resp == AxiRespDecErr) ? r_cur.resp
                                                                               : AxiRespOkay;
        next.r.last = (r_cur.done + 1 == r_cur.beats);
      end

      // Ready backpressure
      next.aw_ready = chance(axi_aw_ready_pct);
      next.w_ready  = (write_q.size() != 0) && chance(axi_w_ready_pct);
      next.ar_ready = chance(axi_ar_ready_pct);
      axi_rsp_o <= next;
    end
  end

endmodule
