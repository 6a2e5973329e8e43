// ============================================================================
// tb_mif.sv : Unit testbench of the AXI4 metadata manager
// ============================================================================

module tb_mif;
  import dpf_pkg::*;
  import tb_axi_pkg::*;

  localparam dpf_cfg_t Cfg = DefaultCfg;
  localparam int NumClients = 2;
  localparam int Hist = 0;
  localparam int Idx = 1;
  localparam longint unsigned Base = 64'h0000_1234_5000;

  // Client tag pools
  int rd_tags[NumClients] = '{24, 8};
  localparam int WrTags[NumClients] = '{14, 8};

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic       [NumClients-1:0] rd_valid_q;
  mif_req_t   [NumClients-1:0] rd_req_q;
  logic       [NumClients-1:0] rd_ready;
  logic       [NumClients-1:0] rdata_valid;
  mif_rdata_t [NumClients-1:0] rdata;
  logic       [NumClients-1:0] wr_valid_q;
  mif_req_t   [NumClients-1:0] wr_req_q;
  logic       [NumClients-1:0] wr_ready;
  logic       [NumClients-1:0] wdata_valid_q;
  mif_wdata_t [NumClients-1:0] wdata_q;
  logic       [NumClients-1:0] wdata_ready;
  logic       [NumClients-1:0] wrsp_valid;
  mif_wrsp_t  [NumClients-1:0] wrsp;
  axi_req_t                    axi_req;
  axi_rsp_t                    axi_rsp;
  mif_err_t                    err;
  err_cnt_t                    err_cnt;

  dpf_mif #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .hist_rd_req_valid_i(rd_valid_q[Hist]),
    .hist_rd_req_i      (rd_req_q[Hist]),
    .hist_rd_req_ready_o(rd_ready[Hist]),
    .hist_rdata_valid_o (rdata_valid[Hist]),
    .hist_rdata_o       (rdata[Hist]),
    .hist_wr_req_valid_i(wr_valid_q[Hist]),
    .hist_wr_req_i      (wr_req_q[Hist]),
    .hist_wr_req_ready_o(wr_ready[Hist]),
    .hist_wdata_valid_i (wdata_valid_q[Hist]),
    .hist_wdata_i       (wdata_q[Hist]),
    .hist_wdata_ready_o (wdata_ready[Hist]),
    .hist_wrsp_valid_o  (wrsp_valid[Hist]),
    .hist_wrsp_o        (wrsp[Hist]),
    .idx_rd_req_valid_i (rd_valid_q[Idx]),
    .idx_rd_req_i       (rd_req_q[Idx]),
    .idx_rd_req_ready_o (rd_ready[Idx]),
    .idx_rdata_valid_o  (rdata_valid[Idx]),
    .idx_rdata_o        (rdata[Idx]),
    .idx_wr_req_valid_i (wr_valid_q[Idx]),
    .idx_wr_req_i       (wr_req_q[Idx]),
    .idx_wr_req_ready_o (wr_ready[Idx]),
    .idx_wdata_valid_i  (wdata_valid_q[Idx]),
    .idx_wdata_i        (wdata_q[Idx]),
    .idx_wdata_ready_o  (wdata_ready[Idx]),
    .idx_wrsp_valid_o   (wrsp_valid[Idx]),
    .idx_wrsp_o         (wrsp[Idx]),
    .axi_req_o          (axi_req),
    .axi_rsp_i          (axi_rsp),
    .err_o              (err),
    .err_cnt_o          (err_cnt)
  );

  tb_axi_mem u_mem (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (axi_req),
    .rsp_o (axi_rsp)
  );

  // ==========================================================================
  // Client model state
  // ==========================================================================

  typedef struct {
    int              client;
    bit              is_write;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     tag;
    int unsigned     core;
    longint          acc_cycle;
    longint          ax_cycle;
    longint          b_cycle;
    int unsigned     beat;
    bit              accepted;
    bit              b_seen;
    int unsigned     region;
    bit              from_script;
    longint          due;
  } req_t;

  typedef struct {
    int unsigned     core;
    longint unsigned addr;
    int unsigned     kind;
    int unsigned     src;
  } exp_err_t;

  typedef struct {
    bit              is_write;
    longint unsigned addr;
    int unsigned     len;
    longint          due;
  } script_t;

  req_t        reqs                 [int];
  int          serial_next;
  int          rd_tag_serial        [NumClients]       [32];
  int          wr_tag_serial        [NumClients]       [32];
  int          pend_ar              [NumClients]       [ $];
  int          pend_aw              [NumClients]       [ $];
  int          wdata_serial         [NumClients]       [ $];
  int unsigned wbeat                [NumClients];
  int          open_wr              [         $];
  int          rd_id_serial         [        32];
  int          wr_id_serial         [        32];
  exp_err_t    exp_err              [         $];
  beat_data_t  shadow               [longint unsigned];
  script_t     script               [NumClients]       [ $];
  int          cur_rd               [NumClients];
  int          cur_wr               [NumClients];

  // Knobs
  int unsigned rd_rate_pct = 0;
  int unsigned wr_rate_pct = 0;
  int unsigned groups = 16;
  int unsigned issue_left = 0;
  bit          err_en = 1'b0;

  // Results
  longint      cycle;
  longint      cycle_limit = 200000;
  int unsigned errors_seen = 0;
  int unsigned strays_seen = 0;
  int unsigned reads_ok = 0;
  int unsigned writes_ok = 0;
  int unsigned max_rd_out           [NumClients];
  int unsigned max_wr_out           [NumClients];
  int unsigned rd_out_now           [NumClients];
  int unsigned wr_out_now           [NumClients];
  int unsigned blocked_cycles = 0;
  longint      max_ar_wait = 0;
  longint      max_wr_late          [NumClients];
  longint      max_aw_wait          [NumClients];
  int unsigned aw_sent              [NumClients];
  int unsigned aw_beats             [NumClients];
  bit          passed = 1'b0;
  bit          w_mid_burst = 1'b0;

  function automatic beat_data_t write_beat(int serial, int unsigned beat);
    beat_data_t data;
    for (int i = 0; i < 8; i++) begin
      data[i*32+:32] = 32'(serial) * 32'h0100_0193 + 32'(beat) * 32'h2F0B_3C1D + 32'(i) * 32'h9E37_79B9;
    end
    return data;
  endfunction

  function automatic beat_data_t shadow_beat(longint unsigned beat_addr);
    if (shadow.exists(beat_addr)) begin
      return shadow[beat_addr];
    end
    return init_beat(beat_addr);
  endfunction

  // Lines touched by request
  function automatic bit lines_overlap(longint unsigned a_addr, int unsigned a_len,
                                       longint unsigned b_addr, int unsigned b_len);
    longint unsigned a_first;
    longint unsigned a_last;
    longint unsigned b_first;
    longint unsigned b_last;
    a_first = a_addr >> 6;
    a_last  = (a_addr + 64'(a_len) * 32) >> 6;
    b_first = b_addr >> 6;
    b_last  = (b_addr + 64'(b_len) * 32) >> 6;
    return (a_first <= b_last) && (b_first <= a_last);
  endfunction

  // Error source of request
  function automatic int unsigned src_of(int client, mif_tag_t tag);
    return (client == Idx) ? int'(tag[4:3]) : 0;
  endfunction

  function automatic int unsigned kind_of(int client, bit is_write, int unsigned region);
    return (client == Idx ? 4 : 0) + (is_write ? 2 : 0) + (region == ErrDec ? 1 : 0);
  endfunction

  function automatic int pick_tag(int client, bit is_write);
    int free_tags[$];
    int count;
    count = is_write ? WrTags[client] : rd_tags[client];
    for (int t = 0; t < count; t++) begin
      if ((is_write ? wr_tag_serial[client][t] : rd_tag_serial[client][t]) < 0)
        free_tags.push_back(t);
    end
    if (free_tags.size() == 0) return -1;
    return free_tags[$urandom%free_tags.size()];
  endfunction

  // Request record before acceptance
  function automatic req_t new_req(int client, bit is_write, longint unsigned addr,
                                   int unsigned len, int tag);
    req_t req;
    req = '{
        client: client,
        is_write: is_write,
        addr: addr,
        len: len,
        tag: tag,
        core: $urandom % 16,
        acc_cycle: 0,
        ax_cycle: 0,
        b_cycle: 0,
        beat: 0,
        accepted: 1'b0,
        b_seen: 1'b0,
        region: err_region(err_en, addr),
        from_script: (script[client].size() != 0),
        due: (script[client].size() != 0) ? script[client][0].due : 0
    };
    return req;
  endfunction

  // Random footprint in group
  task automatic random_footprint(int client, bit is_write, output longint unsigned addr,
                                  output int unsigned len);
    longint unsigned group;
    int unsigned     first;
    group = Base + 64'($urandom % groups) * 256;
    if (client == Idx) begin
      addr = group;
      len  = 7;
    end else if (is_write) begin
      int unsigned line;
      line = $urandom % 4;
      addr = group + 64'(line) * 64;
      len  = 2 * (1 + ($urandom % (4 - line))) - 1;
    end else begin
      first = $urandom % 8;
      addr  = group + 64'(first) * 32;
      len   = ($urandom % 3 == 0) ? ($urandom % (8 - first)) : ((first % 2 == 0) ? 1 : 0);
    end
  endtask

  function automatic bit write_blocked(longint unsigned addr, int unsigned len);
    foreach (reqs[s]) begin
      if (!reqs[s].is_write && lines_overlap(reqs[s].addr, reqs[s].len, addr, len)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A read may not race a write that mif has not yet accepted.
  function automatic bit read_blocked(longint unsigned addr, int unsigned len);
    foreach (reqs[s]) begin
      if (reqs[s].is_write && !reqs[s].accepted && lines_overlap(
              reqs[s].addr, reqs[s].len, addr, len
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic clear_model();
    reqs.delete();
    open_wr.delete();
    exp_err.delete();
    for (int c = 0; c < NumClients; c++) begin
      pend_ar[c].delete();
      pend_aw[c].delete();
      wdata_serial[c].delete();
      wbeat[c]      = 0;
      cur_rd[c]     = -1;
      cur_wr[c]     = -1;
      rd_out_now[c] = 0;
      wr_out_now[c] = 0;
      for (int t = 0; t < 32; t++) begin
        rd_tag_serial[c][t] = -1;
        wr_tag_serial[c][t] = -1;
      end
    end
    for (int i = 0; i < 32; i++) begin
      rd_id_serial[i] = -1;
      wr_id_serial[i] = -1;
    end
  endtask

  // Next scripted or random request of a client
  task automatic start_request(int c, bit is_write);
    bit              go;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     rate_pct;
    int              tag;
    int              serial;
    go       = 1'b0;
    rate_pct = is_write ? wr_rate_pct : rd_rate_pct;
    if ((script[c].size() != 0) && (script[c][0].is_write == is_write)) begin
      addr = script[c][0].addr;
      len  = script[c][0].len;
      go   = 1'b1;
    end else if ((script[c].size() == 0) && (issue_left != 0) && (($urandom % 100) < rate_pct)) begin
      random_footprint(c, is_write, addr, len);
      go = is_write ? !write_blocked(addr, len) : !read_blocked(addr, len);
    end
    if (!go) return;

    tag = pick_tag(c, is_write);
    if (tag < 0) return;
    serial       = serial_next++;
    reqs[serial] = new_req(c, is_write, addr, len, tag);
    if (is_write) begin
      wr_tag_serial[c][tag] = serial;
      cur_wr[c]             = serial;
    end else begin
      rd_tag_serial[c][tag] = serial;
      cur_rd[c]             = serial;
    end
    if (script[c].size() == 0) issue_left--;
  endtask

  // New requests and write data
  task automatic drive_clients();
    for (int c = 0; c < NumClients; c++) begin
      if (cur_rd[c] < 0) start_request(c, 1'b0);
      if (cur_wr[c] < 0) start_request(c, 1'b1);

      rd_valid_q[c] <= (cur_rd[c] >= 0);
      if (cur_rd[c] >= 0) begin
        rd_req_q[c] <= '{
            addr: phys_addr_t'(reqs[cur_rd[c]].addr),
            len: axi_len_t'(reqs[cur_rd[c]].len),
            tag: mif_tag_t'(reqs[cur_rd[c]].tag),
            core: core_id_t'(reqs[cur_rd[c]].core)
        };
      end
      wr_valid_q[c] <= (cur_wr[c] >= 0);
      if (cur_wr[c] >= 0) begin
        wr_req_q[c] <= '{
            addr: phys_addr_t'(reqs[cur_wr[c]].addr),
            len: axi_len_t'(reqs[cur_wr[c]].len),
            tag: mif_tag_t'(reqs[cur_wr[c]].tag),
            core: core_id_t'(reqs[cur_wr[c]].core)
        };
      end

      // Write data always ready
      wdata_valid_q[c] <= (wdata_serial[c].size() != 0);
      if (wdata_serial[c].size() != 0) begin
        wdata_q[c] <= '{
            data: write_beat(wdata_serial[c][0], wbeat[c]),
            last: (wbeat[c] == reqs[wdata_serial[c][0]].len)
        };
      end
    end
  endtask

  // ==========================================================================
  // Monitors and drivers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q    <= '0;
      wr_valid_q    <= '0;
      wdata_valid_q <= '0;
      clear_model();
      w_mid_burst = 1'b0;
      drive_clients();
    end else begin
      cycle++;
      if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle);

      for (int c = 0; c < NumClients; c++) begin
        // Request handshakes
        if (rd_valid_q[c] && rd_ready[c]) begin
          int s;
          s                 = cur_rd[c];
          reqs[s].accepted  = 1'b1;
          reqs[s].acc_cycle = cycle;
          if (reqs[s].from_script) void'(script[c].pop_front());
          pend_ar[c].push_back(s);
          if (reqs[s].region != ErrNone)
            exp_err.push_back('{core: reqs[s].core, addr: reqs[s].addr,
                              kind: kind_of(c, 1'b0, reqs[s].region),
                              src: src_of(c, mif_tag_t'(reqs[s].tag))});
          cur_rd[c] = -1;
        end
        if (wr_valid_q[c] && wr_ready[c]) begin
          int s;
          s                 = cur_wr[c];
          reqs[s].accepted  = 1'b1;
          reqs[s].acc_cycle = cycle;
          if (reqs[s].from_script && (cycle - reqs[s].due > max_wr_late[c]))
            max_wr_late[c] = cycle - reqs[s].due;
          if (reqs[s].from_script) void'(script[c].pop_front());
          pend_aw[c].push_back(s);
          wdata_serial[c].push_back(s);
          open_wr.push_back(s);
          if (reqs[s].region != ErrNone)
            exp_err.push_back('{core: reqs[s].core, addr: reqs[s].addr,
                              kind: kind_of(c, 1'b1, reqs[s].region),
                              src: src_of(c, mif_tag_t'(reqs[s].tag))});
          cur_wr[c] = -1;
        end
        if (wdata_valid_q[c] && wdata_ready[c]) begin
          int s;
          s = wdata_serial[c][0];
          if (wbeat[c] == reqs[s].len) begin
            void'(wdata_serial[c].pop_front());
            wbeat[c] = 0;
          end else begin
            wbeat[c]++;
          end
        end
        if (rd_valid_q[c] && !rd_ready[c]) blocked_cycles++;

        // Read data at the client
        if (rdata_valid[c]) begin
          int s;
          s = rd_tag_serial[c][rdata[c].tag];
          if (s < 0) $fatal(1, "client %0d: read beat with idle tag %0d", c, rdata[c].tag);
          if (rdata[c].last != (reqs[s].beat == reqs[s].len))
            $fatal(
                1,
                "client %0d: last %0d on beat %0d of len %0d",
                c,
                rdata[c].last,
                reqs[s].beat,
                reqs[s].len
            );
          if (rdata[c].err != beat_has_err(reqs[s].region, reqs[s].beat, reqs[s].len))
            $fatal(
                1,
                "client %0d: err %0d on beat %0d at %h",
                c,
                rdata[c].err,
                reqs[s].beat,
                reqs[s].addr
            );
          if ((reqs[s].region == ErrNone) && (rdata[c].data != shadow_beat(
                  (reqs[s].addr >> 5) + reqs[s].beat
              )))
            $fatal(
                1, "client %0d: read data mismatch at %h beat %0d", c, reqs[s].addr, reqs[s].beat
            );
          reqs[s].beat++;
          if (rdata[c].last) begin
            int held;
            held = -1;
            foreach (pend_ar[c][i]) begin
              if (pend_ar[c][i] == s) held = i;
            end

            // A younger read of the same footprint was sent first and its AR
            // was taken for an older one, so that older read is still unsent.
            if (held >= 0) begin
              int unsent;
              unsent = -1;
              foreach (reqs[o]) begin
                if ((unsent < 0) && (o != s) && (reqs[o].client == c) && !reqs[o].is_write
                    && (reqs[o].ax_cycle != 0) && (reqs[o].beat == 0)
                    && (reqs[o].addr == reqs[s].addr) && (reqs[o].len == reqs[s].len))
                  unsent = o;
              end
              if (unsent < 0)
                $fatal(1, "client %0d: read data at %h before its AR", c, reqs[s].addr);
              pend_ar[c][held]      = unsent;
              reqs[unsent].ax_cycle = 0;
            end
            rd_tag_serial[c][rdata[c].tag] = -1;
            reqs.delete(s);
            reads_ok++;
          end
        end

        // Write responses at the client
        if (wrsp_valid[c]) begin
          int s;
          s = wr_tag_serial[c][wrsp[c].tag];
          if (s < 0) $fatal(1, "client %0d: write response with idle tag %0d", c, wrsp[c].tag);
          if (!reqs[s].b_seen) $fatal(1, "client %0d: write response before AXI B", c);
          if (wrsp[c].err != (reqs[s].region != ErrNone))
            $fatal(1, "client %0d: write err %0d at %h", c, wrsp[c].err, reqs[s].addr);
          if (!wrsp[c].err) begin
            for (int unsigned k = 0; k <= reqs[s].len; k++) begin
              shadow[(reqs[s].addr>>5)+k] = write_beat(s, k);
            end
          end
          wr_tag_serial[c][wrsp[c].tag] = -1;
          reqs.delete(s);
          writes_ok++;
        end
      end

      // AXI address handshake checks
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        int c;
        int s;
        c = (axi_req.ar.id < Cfg.AxiIndexReadIds) ? Idx : Hist;

        // Reads may pass each other, so the oldest read of the same footprint
        // is taken.
        s = -1;
        foreach (pend_ar[c][i]) begin
          if ((64'(axi_req.ar.addr) == reqs[pend_ar[c][i]].addr)
              && (axi_req.ar.len == reqs[pend_ar[c][i]].len)) begin
            s = pend_ar[c][i];
            pend_ar[c].delete(i);
            break;
          end
        end
        if (s < 0)
          $fatal(
              1,
              "AR id %0d %h/%0d matches no request of client %0d",
              axi_req.ar.id,
              axi_req.ar.addr,
              axi_req.ar.len,
              c
          );
        foreach (open_wr[i]) begin
          int w;
          w = open_wr[i];
          if ((reqs[w].acc_cycle < reqs[s].acc_cycle) && lines_overlap(
                  reqs[w].addr, reqs[w].len, reqs[s].addr, reqs[s].len
              ))
            $fatal(
                1, "AR %h issued before the B of an older write to %h", reqs[s].addr, reqs[w].addr
            );
        end
        reqs[s].ax_cycle = cycle;
        if (cycle - reqs[s].acc_cycle > max_ar_wait) max_ar_wait = cycle - reqs[s].acc_cycle;
        rd_id_serial[axi_req.ar.id] = s;
        rd_out_now[c]++;
        if (rd_out_now[c] > max_rd_out[c]) max_rd_out[c] = rd_out_now[c];
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        int c;
        int s;
        c = (axi_req.aw.id >= Cfg.AxiWriteIds - Cfg.AxiIndexWriteIds) ? Idx : Hist;
        if (pend_aw[c].size() == 0)
          $fatal(1, "AW id %0d without a request of client %0d", axi_req.aw.id, c);
        s = pend_aw[c].pop_front();
        if ((64'(axi_req.aw.addr) != reqs[s].addr) || (axi_req.aw.len != reqs[s].len))
          $fatal(
              1,
              "AW %h/%0d does not match client %0d request %h/%0d",
              axi_req.aw.addr,
              axi_req.aw.len,
              c,
              reqs[s].addr,
              reqs[s].len
          );
        foreach (open_wr[i]) begin
          int w;
          w = open_wr[i];
          if ((w != s) && ((reqs[w].acc_cycle < reqs[s].acc_cycle)
                           || ((reqs[w].acc_cycle == reqs[s].acc_cycle) && (reqs[w].client == Hist)))
              && lines_overlap(
                  reqs[w].addr, reqs[w].len, reqs[s].addr, reqs[s].len
              ))
            $fatal(
                1, "AW %h issued before the B of an older write to %h", reqs[s].addr, reqs[w].addr
            );
        end
        reqs[s].ax_cycle            = cycle;
        wr_id_serial[axi_req.aw.id] = s;
        aw_sent[c]++;
        aw_beats[c] += reqs[s].len + 1;
        if (cycle - reqs[s].acc_cycle > max_aw_wait[c]) max_aw_wait[c] = cycle - reqs[s].acc_cycle;
        wr_out_now[c]++;
        if (wr_out_now[c] > max_wr_out[c]) max_wr_out[c] = wr_out_now[c];
      end
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last && (rd_id_serial[axi_rsp.r.id] >= 0)
          && !u_mem.r_stray_o) begin
        rd_out_now[(axi_rsp.r.id<Cfg.AxiIndexReadIds)?Idx : Hist]--;
        rd_id_serial[axi_rsp.r.id] = -1;
      end
      if (axi_rsp.b_valid && axi_req.b_ready && !u_mem.b_stray_o) begin
        int s;
        s = wr_id_serial[axi_rsp.b.id];
        if (s < 0) $fatal(1, "B for id %0d without a write", axi_rsp.b.id);
        reqs[s].b_seen  = 1'b1;
        reqs[s].b_cycle = cycle;
        foreach (open_wr[i]) begin
          if (open_wr[i] == s) begin
            open_wr.delete(i);
            break;
          end
        end
        wr_out_now[reqs[s].client]--;
        wr_id_serial[axi_rsp.b.id] = -1;
      end

      // W never pauses in a burst
      if (w_mid_burst && !axi_req.w_valid) $fatal(1, "W paused inside a burst");
      if (axi_req.w_valid && axi_rsp.w_ready) w_mid_burst = !axi_req.w.last;

      // Error reports
      if (err.valid) begin
        bit found;
        found = 1'b0;
        foreach (exp_err[i]) begin
          if ((exp_err[i].core == err.core) && (exp_err[i].addr == 64'(err.addr))
              && (exp_err[i].kind == int'(err.kind)) && (exp_err[i].src == int'(err.src))) begin
            exp_err.delete(i);
            found = 1'b1;
            break;
          end
        end
        if (!found)
          $fatal(1, "unexpected err_o core %0d addr %h kind %0d", err.core, err.addr, err.kind);
        errors_seen++;
      end
      strays_seen += err_cnt.stray;

      drive_clients();
    end
  end

  // ==========================================================================
  // Test sequences
  // ==========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string what);
    int          guard;
    int unsigned stray_pct;
    guard = 0;
    while ((reqs.size() != 0) || (issue_left != 0) || (exp_err.size() != 0)
           || (script[0].size() != 0) || (script[1].size() != 0)) begin
      @(posedge clk);
      guard++;
      if (guard > 100000)
        $fatal(1, "%s: traffic did not drain, %0d requests open", what, reqs.size());
    end

    // A stray sent in the last cycles before the check is counted only after
    // it, so injection pauses while the counts settle.
    stray_pct       = u_mem.stray_pct;
    u_mem.stray_pct = 0;
    wait_cycles(20);
    if (exp_err.size() != 0)
      $fatal(1, "%s: %0d expected errors not reported", what, exp_err.size());
    if (strays_seen != u_mem.strays_injected)
      $fatal(1, "%s: %0d strays counted, %0d injected", what, strays_seen, u_mem.strays_injected);
    u_mem.stray_pct = stray_pct;
  endtask

  task automatic set_random_channel(int unsigned ready_lo, int unsigned lat_hi);
    u_mem.ar_ready_pct = ready_lo + $urandom % (101 - ready_lo);
    u_mem.aw_ready_pct = ready_lo + $urandom % (101 - ready_lo);
    u_mem.w_ready_pct  = ready_lo + $urandom % (101 - ready_lo);
    u_mem.r_lat_min    = 1;
    u_mem.r_lat_max    = lat_hi;
    u_mem.b_lat_min    = 1;
    u_mem.b_lat_max    = lat_hi;
    u_mem.r_idle_pct   = $urandom % 30;
  endtask

  task automatic push_script(int c, bit is_write, longint unsigned addr, int unsigned len,
                             longint due = -1);
    longint at;
    at = (due < 0) ? cycle : due;
    script[c].push_back('{is_write: is_write, addr: addr, len: len, due: at});
  endtask

  function automatic int find_req(int c, bit is_write, longint unsigned addr);
    foreach (reqs[s]) begin
      if ((reqs[s].client == c) && (reqs[s].is_write == is_write) && (reqs[s].addr == addr))
        return s;
    end
    return -1;
  endfunction

  task automatic test_order();
    int     w0;
    int     r_same;
    int     r_other;
    longint b_at;

    // Read waits for write
    u_mem.b_hold = 1'b1;
    push_script(Idx, 1'b1, Base + 5 * 256, 7);
    wait_cycles(30);
    w0 = find_req(Idx, 1'b1, Base + 5 * 256);
    if ((w0 < 0) || (reqs[w0].ax_cycle == 0)) $fatal(1, "order: write not issued");
    push_script(Hist, 1'b0, Base + 5 * 256 + 128, 1);
    push_script(Hist, 1'b0, Base + 9 * 256, 1);
    wait_cycles(60);
    r_same = find_req(Hist, 1'b0, Base + 5 * 256 + 128);
    if ((r_same < 0) || !reqs[r_same].accepted) $fatal(1, "order: same-granule read not accepted");
    if (reqs[r_same].ax_cycle != 0) $fatal(1, "order: read issued while the write is outstanding");
    if (find_req(Hist, 1'b0, Base + 9 * 256) >= 0)
      $fatal(1, "order: other-granule read did not complete");

    // Write waits for write
    push_script(Hist, 1'b1, Base + 5 * 256 + 192, 1);
    push_script(Idx, 1'b1, Base + 6 * 256, 7);
    wait_cycles(60);
    r_other = find_req(Hist, 1'b1, Base + 5 * 256 + 192);
    if ((r_other < 0) || (reqs[r_other].ax_cycle != 0))
      $fatal(1, "order: overlapping write issued early");
    if (reqs[find_req(Idx, 1'b1, Base+6*256)].ax_cycle == 0)
      $fatal(1, "order: disjoint write held");
    u_mem.b_hold = 1'b0;
    wait_cycles(5);
    u_mem.b_hold = 1'b1;
    wait_cycles(30);
    if (find_req(Idx, 1'b1, Base + 5 * 256) >= 0) $fatal(1, "order: first write not complete");
    b_at         = cycle;
    u_mem.b_hold = 1'b0;
    drain("order");
    $display("order: blocked requests issued after the B, %0d cycles to drain from cycle %0d",
             cycle - b_at, b_at);
  endtask

  task automatic test_random(int unsigned count, int unsigned ready_lo, int unsigned lat_hi);
    set_random_channel(ready_lo, lat_hi);
    rd_rate_pct = 30 + $urandom % 60;
    wr_rate_pct = 20 + $urandom % 50;
    issue_left  = count;
    drain("random");
  endtask

  // ==========================================================================
  // Write channel share
  // ==========================================================================

  // History bursts take the W channel ahead of index-table writes, and an
  // eligible index-table write goes first once 32 history beats have been
  // loaded ahead of it. History offered at four records per cycle (0.67
  // beats per cycle) therefore keeps at least 32 of every 40 beats. Its
  // backlog stays within a few bursts, and 128 cycles leave room for the four
  // bursts of the W order queue, one index burst and the ID round trip. An
  // index-table write waits for at most 40 history beats and one burst, twice
  // when an older index write is queued ahead of it, so it is sent within 128
  // cycles of acceptance and takes at least one burst in every 48 beats.
  localparam longint ShareCycles = 6000;
  localparam longint SatCycles = 3000;
  localparam longint HistLateMax = 128;
  localparam longint IdxWaitMax = 128;
  localparam longint IdxPeriod = 48;
  localparam int unsigned AgeBeats = 32;
  localparam longint unsigned HistBase = Base + 64'h10_0000;
  localparam longint unsigned IdxBase = Base + 64'h20_0000;

  int unsigned hist_group = 0;
  int unsigned idx_group = 0;

  task automatic push_hist_burst(int unsigned lines, int unsigned line, longint due);
    push_script(Hist, 1'b1, HistBase + 64'(hist_group % 1024) * 256 + 64'(line) * 64, 2 * lines - 1,
                due);
    hist_group++;
  endtask

  task automatic keep_idx_busy();
    if (script[Idx].size() < 2) begin
      push_script(Idx, 1'b1, IdxBase + 64'(idx_group % 64) * 256, 7);
      idx_group++;
    end
  endtask

  task automatic test_wr_share();
    longint      start;
    longint      next_due;
    longint      late_now;
    int unsigned idx_start;
    int unsigned idx_min;
    int unsigned hist_beats;
    int unsigned idx_max;

    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.b_lat_min    = 2;
    u_mem.b_lat_max    = 12;
    rd_rate_pct        = 0;
    wr_rate_pct        = 0;

    // Four records per cycle
    start              = cycle;
    next_due           = cycle;
    idx_start          = aw_sent[Idx];
    while (cycle - start < ShareCycles) begin
      if (cycle >= next_due) begin
        int unsigned lines;
        lines = 1 + $urandom % 4;
        push_hist_burst(lines, $urandom % (5 - lines), next_due);
        next_due += 3 * lines;
      end
      keep_idx_busy();
      @(posedge clk);
    end
    late_now = (script[Hist].size() != 0) ? cycle - script[Hist][0].due : 0;
    if (late_now > max_wr_late[Hist]) max_wr_late[Hist] = late_now;
    idx_min = int'(ShareCycles / IdxPeriod) - 2;
    $display("wr_share: history %0d cycles late at most, %0d index writes, %0d wait at most",
             max_wr_late[Hist], aw_sent[Idx] - idx_start, max_aw_wait[Idx]);
    if (max_wr_late[Hist] > HistLateMax)
      $fatal(
          1,
          "wr_share: a history write was accepted %0d cycles late, limit %0d",
          max_wr_late[Hist],
          HistLateMax
      );
    if (aw_sent[Idx] - idx_start < idx_min)
      $fatal(
          1,
          "wr_share: %0d index writes sent beside history, at least %0d",
          aw_sent[Idx] - idx_start,
          idx_min
      );

    // Both clients saturated
    while (script[Hist].size() != 0) begin
      keep_idx_busy();
      @(posedge clk);
    end
    start      = cycle;
    idx_start  = aw_sent[Idx];
    hist_beats = aw_beats[Hist];
    while (cycle - start < SatCycles) begin
      if (script[Hist].size() < 2) push_hist_burst(4, 0, cycle);
      keep_idx_busy();
      @(posedge clk);
    end
    hist_beats = aw_beats[Hist] - hist_beats;
    idx_min    = int'(SatCycles / IdxPeriod) - 2;
    idx_max    = hist_beats / AgeBeats + 1;
    $display("wr_share: saturated, %0d history beats, %0d index writes, %0d wait at most",
             hist_beats, aw_sent[Idx] - idx_start, max_aw_wait[Idx]);
    if (aw_sent[Idx] - idx_start > idx_max)
      $fatal(
          1,
          "wr_share: %0d index writes beside %0d history beats, at most %0d",
          aw_sent[Idx] - idx_start,
          hist_beats,
          idx_max
      );
    if (aw_sent[Idx] - idx_start < idx_min)
      $fatal(
          1,
          "wr_share: %0d index writes sent under saturation, at least %0d",
          aw_sent[Idx] - idx_start,
          idx_min
      );
    if (max_aw_wait[Idx] > IdxWaitMax)
      $fatal(
          1,
          "wr_share: an index write waited %0d cycles for AW, limit %0d",
          max_aw_wait[Idx],
          IdxWaitMax
      );
    drain("wr_share");
  endtask

  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    for (int c = 0; c < NumClients; c++) begin
      max_rd_out[c]  = 0;
      max_wr_out[c]  = 0;
      max_wr_late[c] = 0;
      max_aw_wait[c] = 0;
      aw_sent[c]     = 0;
      aw_beats[c]    = 0;
    end
    rst_n = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    case (test)
      "order": begin
        test_order();
      end
      "random", "random_long": begin
        int unsigned rounds;
        rounds = (test == "random_long") ? 8 : 4;
        for (int unsigned round = 0; round < rounds; round++) begin
          test_random(1500, 40 + 15 * (round % 4), 4 + 20 * round);
        end
        if (reads_ok + writes_ok < 5000)
          $fatal(1, "random: only %0d transfers", reads_ok + writes_ok);
      end
      "id_reuse": begin
        // Pools run dry
        u_mem.r_lat_min = 150;
        u_mem.r_lat_max = 300;
        u_mem.b_lat_min = 150;
        u_mem.b_lat_max = 300;
        rd_rate_pct     = 100;
        wr_rate_pct     = 100;
        groups          = 1024;
        issue_left      = 1500;
        drain("id_reuse");
        if ((max_rd_out[Idx] != Cfg.AxiIndexReadIds)
            || (max_rd_out[Hist] != Cfg.AxiReadIds - Cfg.AxiIndexReadIds)
            || (max_wr_out[Idx] != Cfg.AxiIndexWriteIds)
            || (max_wr_out[Hist] != Cfg.AxiWriteIds - Cfg.AxiIndexWriteIds))
          $fatal(
              1,
              "id_reuse: pools not exhausted: rd %0d/%0d wr %0d/%0d",
              max_rd_out[Hist],
              max_rd_out[Idx],
              max_wr_out[Hist],
              max_wr_out[Idx]
          );
        if (blocked_cycles == 0) $fatal(1, "id_reuse: no request ever waited for an ID");
      end
      "id_wait": begin
        // Both read pools dry
        int unsigned pool  [NumClients];
        int unsigned taken [NumClients];
        int unsigned total;
        pool[Hist]    = Cfg.AxiReadIds - Cfg.AxiIndexReadIds;
        pool[Idx]     = Cfg.AxiIndexReadIds;
        rd_tags[Hist] = 32;
        rd_tags[Idx]  = 2 * pool[Idx];
        total         = rd_tags[Hist] + rd_tags[Idx];
        u_mem.r_hold  = 1'b1;
        rd_rate_pct   = 100;
        wr_rate_pct   = 0;
        groups        = 1024;
        issue_left    = total;
        wait_cycles(200);

        // Clients wait at pool size
        for (int c = 0; c < NumClients; c++) begin
          taken[c] = 0;
          foreach (reqs[s]) begin
            if ((reqs[s].client == c) && reqs[s].accepted) taken[c]++;
          end
          if ((taken[c] != pool[c]) || (max_rd_out[c] != pool[c]))
            $fatal(
                1,
                "id_wait: client %0d took %0d reads, %0d sent, with %0d IDs",
                c,
                taken[c],
                max_rd_out[c],
                pool[c]
            );
          if (!rd_valid_q[c] || rd_ready[c])
            $fatal(1, "id_wait: client %0d has no read waiting for an ID", c);
        end

        u_mem.r_hold = 1'b0;
        drain("id_wait");
        if (reads_ok != total) $fatal(1, "id_wait: %0d of %0d reads completed", reads_ok, total);
      end
      "rd_fair": begin
        // Round robin over waiting reads with AR always ready. Each waiting
        // read holds a read ID, so at most AxiReadIds - 1 reads are sent
        // ahead of it.
        longint bound;
        bound              = Cfg.AxiReadIds + 2;
        u_mem.ar_ready_pct = 100;
        u_mem.r_lat_min    = 1;
        u_mem.r_lat_max    = 8;
        rd_rate_pct        = 100;
        wr_rate_pct        = 0;
        groups             = 1024;
        issue_left         = 6000;
        drain("rd_fair");
        $display("rd_fair: longest wait from acceptance to AR %0d cycles, bound %0d", max_ar_wait,
                 bound);
        if (max_ar_wait > bound)
          $fatal(1, "rd_fair: a read waited %0d cycles for AR, bound %0d", max_ar_wait, bound);
      end
      "wr_share": begin
        test_wr_share();
      end
      "errors", "errors_long": begin
        int unsigned rounds;
        rounds       = (test == "errors_long") ? 6 : 3;
        err_en       = 1'b1;
        u_mem.err_en = 1'b1;
        for (int unsigned round = 0; round < rounds; round++) begin
          test_random(1200, 50, 30);
        end
        if (errors_seen < 100) $fatal(1, "errors: only %0d errors reported", errors_seen);
      end
      "stray", "stray_seed_hazel": begin
        u_mem.stray_pct = 3;
        test_random(2000, 60, 20);
        if (u_mem.strays_injected < 20)
          $fatal(1, "stray: only %0d strays injected", u_mem.strays_injected);
      end
      "reset": begin
        for (int round = 0; round < 3; round++) begin
          int unsigned cut;
          set_random_channel(50, 30);
          rd_rate_pct = 80;
          wr_rate_pct = 60;
          issue_left  = 100000;
          cut         = 200 + $urandom % 300;
          wait_cycles(cut);
          @(negedge clk);
          rst_n = 1'b0;
          wait_cycles(2);

          // Memory kept across reset
          shadow      = u_mem.mem;
          strays_seen = u_mem.strays_injected;
          issue_left  = 0;

          // Requests right after reset
          push_script(Hist, 1'b0, Base + 64, 1);
          push_script(Idx, 1'b1, Base + 3 * 256, 7);
          wait_cycles(1);
          @(negedge clk);
          rst_n = 1'b1;
          @(posedge clk);
          if ((rd_valid_q[Hist] != 1'b1) || (wr_valid_q[Idx] != 1'b1))
            $fatal(1, "reset: no request at release");
          if ((rd_ready != '0) || (wr_ready != '0))
            $fatal(1, "reset: ready in the first cycle after reset");
          issue_left = 800;
          drain("reset");
        end
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("%s: %0d reads, %0d writes, %0d errors, %0d strays, %0d cycles", test, reads_ok,
             writes_ok, errors_seen, strays_seen, cycle);
    passed = 1'b1;
    $finish;
  end

  // Printed after the simulator's own finish line, so that it is the last line.
  final begin
    if (passed) $display("TEST PASSED");
  end

endmodule
