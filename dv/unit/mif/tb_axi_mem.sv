// ============================================================================
// tb_axi_mem.sv : AXI4 memory model with protocol checks
// ============================================================================

module tb_axi_mem
  import dpf_pkg::*;
  import tb_axi_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,
  input  axi_req_t req_i,
  output axi_rsp_t rsp_o
);

  // ==========================================================================
  // Knobs, set by the testbench
  // ==========================================================================

  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_lat_min = 1;
  int unsigned r_lat_max = 1;
  int unsigned b_lat_min = 1;
  int unsigned b_lat_max = 1;
  int unsigned r_idle_pct = 0;
  int unsigned stray_pct = 0;
  bit          err_en = 1'b0;
  bit          err_wr_only = 1'b0;
  bit          b_hold = 1'b0;
  bit          r_hold = 1'b0;

  // Results
  int unsigned strays_injected = 0;
  int unsigned reads_done = 0;
  int unsigned writes_done = 0;
  longint      cycle = 0;

  // ==========================================================================
  // State
  // ==========================================================================

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint          ready_at;
  } rd_txn_t;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
  } aw_txn_t;

  typedef struct {
    int unsigned id;
    int unsigned region;
    longint      ready_at;
  } b_txn_t;

  beat_data_t  mem           [longint unsigned];
  rd_txn_t     rd_list       [ $];
  aw_txn_t     aw_wait       [ $];
  beat_data_t  w_data        [ $];
  int unsigned w_bursts      [ $];
  int unsigned w_count;
  b_txn_t      b_list        [ $];
  bit          rd_out        [32];
  bit          wr_out        [32];

  // Previous cycle
  logic        last_ar_valid;
  logic        last_ar_ready;
  axi_ax_t     last_ar;
  logic        last_aw_valid;
  logic        last_aw_ready;
  axi_ax_t     last_aw;
  logic        last_w_valid;
  logic        last_w_ready;
  axi_w_t      last_w;
  logic        live;

  axi_rsp_t    rsp_q;
  int          r_pick;
  bit          r_stray_q;
  bit          b_stray_q;

  // Stray flags of the beat
  bit          r_stray_o;
  bit          b_stray_o;

  assign rsp_o = rsp_q;

  function automatic beat_data_t read_beat(longint unsigned beat_addr);
    if (mem.exists(beat_addr)) begin
      return mem[beat_addr];
    end
    return init_beat(beat_addr);
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) begin
      return lo;
    end
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  task automatic check_ax(string name, axi_ax_t ax);
    if (ax.size != 3'd5) $fatal(1, "axi: %s size %0d is not 32 bytes", name, ax.size);
    if (ax.burst != 2'b01) $fatal(1, "axi: %s burst is not INCR", name);
    if (ax.addr[4:0] != 0) $fatal(1, "axi: %s address %h not beat aligned", name, ax.addr);
    if (((ax.addr & 46'hFFF) + (46'(ax.len) + 1) * 32) > 46'h1000)
      $fatal(1, "axi: %s at %h crosses 4 KB", name, ax.addr);
  endtask

  // Oldest complete write applied
  task automatic retire_writes();
    while ((aw_wait.size() != 0) && (w_bursts.size() != 0)) begin
      aw_txn_t     aw;
      int unsigned beats;
      int unsigned region;
      aw     = aw_wait.pop_front();
      beats  = w_bursts.pop_front();
      region = err_region(err_en, aw.addr);
      if (beats != aw.len + 1) begin
        $fatal(1, "axi: write id %0d got %0d W beats for AWLEN %0d", aw.id, beats, aw.len);
      end
      for (int unsigned k = 0; k < beats; k++) begin
        beat_data_t data;
        data = w_data.pop_front();
        if (region == ErrNone) begin
          mem[(aw.addr>>5)+k] = data;
        end
      end
      b_list.push_back('{id: aw.id, region: region,
                       ready_at: cycle + longint'(rand_range(b_lat_min, b_lat_max))});
    end
  endtask

  // ==========================================================================
  // Model
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_list.delete();
      aw_wait.delete();
      w_data.delete();
      w_bursts.delete();
      b_list.delete();
      w_count   = 0;
      r_stray_q = 1'b0;
      b_stray_q = 1'b0;
      for (int i = 0; i < 32; i++) begin
        rd_out[i] = 1'b0;
        wr_out[i] = 1'b0;
      end
      last_ar_valid = 1'b0;
      last_aw_valid = 1'b0;
      last_w_valid  = 1'b0;
      last_ar_ready = 1'b0;
      last_aw_ready = 1'b0;
      last_w_ready  = 1'b0;
      live          = 1'b0;
      rsp_q     <= '0;
      r_stray_o <= 1'b0;
      b_stray_o <= 1'b0;
    end else begin
      axi_rsp_t next;
      cycle++;

      // Idle first cycle after reset
      if (!live && (req_i.ar_valid || req_i.aw_valid || req_i.w_valid)) begin
        $fatal(1, "axi: valid asserted in the first cycle after reset");
      end
      if (live && (!req_i.r_ready || !req_i.b_ready)) begin
        $fatal(1, "axi: r_ready or b_ready low out of reset");
      end
      live = 1'b1;

      // Stability
      if (last_ar_valid && !last_ar_ready && !(req_i.ar_valid && (req_i.ar == last_ar)))
        $fatal(1, "axi: AR dropped or changed before ready");
      if (last_aw_valid && !last_aw_ready && !(req_i.aw_valid && (req_i.aw == last_aw)))
        $fatal(1, "axi: AW dropped or changed before ready");
      if (last_w_valid && !last_w_ready && !(req_i.w_valid && (req_i.w == last_w)))
        $fatal(1, "axi: W dropped or changed before ready");

      // Address handshakes
      if (req_i.ar_valid && rsp_q.ar_ready) begin
        check_ax("AR", req_i.ar);
        if (rd_out[req_i.ar.id])
          $fatal(1, "axi: read id %0d reissued while outstanding", req_i.ar.id);
        rd_out[req_i.ar.id] = 1'b1;
        rd_list.push_back('{id: req_i.ar.id, addr: 64'(req_i.ar.addr), len: req_i.ar.len,
                          beat: 0, ready_at: cycle + longint'(rand_range(r_lat_min, r_lat_max))});
      end
      if (req_i.aw_valid && rsp_q.aw_ready) begin
        check_ax("AW", req_i.aw);
        if (req_i.aw.id >= 16) $fatal(1, "axi: write id %0d out of range", req_i.aw.id);
        if (wr_out[req_i.aw.id])
          $fatal(1, "axi: write id %0d reissued while outstanding", req_i.aw.id);
        wr_out[req_i.aw.id] = 1'b1;
        aw_wait.push_back('{id: req_i.aw.id, addr: 64'(req_i.aw.addr), len: req_i.aw.len});
      end

      // Write data may lead address
      if (req_i.w_valid && rsp_q.w_ready) begin
        if (req_i.w.strb != '1) $fatal(1, "axi: partial write strobe");
        w_data.push_back(req_i.w.data);
        w_count++;
        if (aw_wait.size() > w_bursts.size()) begin
          aw_txn_t aw;
          aw = aw_wait[w_bursts.size()];
          if (req_i.w.last != (w_count == aw.len + 1))
            $fatal(1, "axi: WLAST %0d on beat %0d of AWLEN %0d", req_i.w.last, w_count, aw.len);
        end
        if (req_i.w.last) begin
          w_bursts.push_back(w_count);
          w_count = 0;
        end
      end
      retire_writes();

      // Responses taken
      if (rsp_q.r_valid && req_i.r_ready) begin
        if (!r_stray_q) begin
          rd_list[r_pick].beat++;
          if (rd_list[r_pick].beat > rd_list[r_pick].len) begin
            rd_out[rd_list[r_pick].id] = 1'b0;
            rd_list.delete(r_pick);
            reads_done++;
          end
        end
        next.r_valid = 1'b0;
      end else begin
        next.r_valid = rsp_q.r_valid;
      end
      if (rsp_q.b_valid && req_i.b_ready) begin
        if (!b_stray_q) begin
          wr_out[rsp_q.b.id] = 1'b0;
          writes_done++;
        end
        next.b_valid = 1'b0;
      end else begin
        next.b_valid = rsp_q.b_valid;
      end

      last_ar_valid = req_i.ar_valid;
      last_ar       = req_i.ar;
      last_ar_ready = rsp_q.ar_ready;
      last_aw_valid = req_i.aw_valid;
      last_aw       = req_i.aw;
      last_aw_ready = rsp_q.aw_ready;
      last_w_valid  = req_i.w_valid;
      last_w        = req_i.w;
      last_w_ready  = rsp_q.w_ready;

      // Next outputs
      next.ar_ready = chance(ar_ready_pct);
      next.aw_ready = chance(aw_ready_pct);
      next.w_ready  = chance(w_ready_pct);
      next.r        = rsp_q.r;
      next.b        = rsp_q.b;

      if (!next.r_valid) begin
        int unsigned eligible[$];
        eligible.delete();
        r_stray_q = 1'b0;
        for (int i = 0; i < rd_list.size(); i++) begin
          if (rd_list[i].ready_at <= cycle) eligible.push_back(i);
        end
        if ((stray_pct != 0) && chance(stray_pct)) begin
          int unsigned id;
          id = $urandom % 32;
          if (!rd_out[id]) begin
            // No AR handshake in the stray cycle, so the ID stays unknown.
            next.ar_ready = 1'b0;
            next.r_valid = 1'b1;
            next.r = '{id: axi_id_t'(id), data: {8{$urandom}}, resp: AxiRespOkay, last: 1'b1};
            r_stray_q = 1'b1;
            strays_injected++;
          end
        end
        if (!r_stray_q && !r_hold && (eligible.size() != 0) && !chance(r_idle_pct)) begin
          int unsigned region;
          rd_txn_t     txn;
          r_pick = int'(eligible[$urandom%eligible.size()]);
          txn = rd_list[r_pick];
          region = err_region(err_en && !err_wr_only, txn.addr);
          next.r_valid = 1'b1;
          next.r.id = axi_id_t'(txn.id);
          next.r.data = read_beat((txn.addr >> 5) + txn.beat);
          next.r.last = (txn.beat == txn.len);
          next.r.resp = !beat_has_err(region, txn.beat, txn.len) ?
              AxiRespOkay : (region == ErrDec) ? AxiRespDecErr : AxiRespSlvErr;
        end
      end

      if (!next.b_valid) begin
        int unsigned eligible[$];
        eligible.delete();
        b_stray_q = 1'b0;
        if (!b_hold) begin
          for (int i = 0; i < b_list.size(); i++) begin
            if (b_list[i].ready_at <= cycle) eligible.push_back(i);
          end
        end
        if ((stray_pct != 0) && chance(stray_pct)) begin
          int unsigned id;
          id = $urandom % 32;
          if (!wr_out[id]) begin
            next.aw_ready = 1'b0;
            next.b_valid  = 1'b1;
            next.b        = '{id: axi_id_t'(id), resp: AxiRespOkay};
            b_stray_q     = 1'b1;
            strays_injected++;
          end
        end
        if (!b_stray_q && (eligible.size() != 0)) begin
          int unsigned pick;
          pick         = eligible[$urandom%eligible.size()];
          next.b_valid = 1'b1;
          next.b.id    = axi_id_t'(b_list[pick].id);
          next.b.resp  = AxiRespOkay;
          if (b_list[pick].region == ErrDec) next.b.resp = AxiRespDecErr;
          if (b_list[pick].region == ErrSlv) next.b.resp = AxiRespSlvErr;
          b_list.delete(pick);
        end
      end

      rsp_q     <= next;
      r_stray_o <= r_stray_q;
      b_stray_o <= b_stray_q;
    end
  end

endmodule
