// ============================================================================
// tb_llc.sv : LLC read ports and home node with snoop generator
// ============================================================================

module tb_llc
  import dpf_pkg::*;
  import tb_pkg::*;
#(
  parameter int unsigned NumCores   = 16,
  parameter int unsigned LlcCredits = 64
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  llc_req_t   [NumLlcPorts-1:0] llc_req_i,
  output llc_rsp_t   [NumLlcPorts-1:0] llc_rsp_o,
  output snoop_req_t                   snoop_req_o,
  input  logic                         snoop_ready_i,
  input  logic                         snoop_ack_i
);

  typedef struct {
    inflight_idx_t   id;
    core_id_t        core;
    line_addr_t      addr;
    longint unsigned serve;
    longint unsigned land;
    bit              served;
    bit              early_credit;
    bit              poison;
    line_data_t      data;
  } llc_entry_t;

  typedef struct {
    longint unsigned due;
    snoop_op_t       op;
  } ack_entry_t;

  llc_entry_t      port_q            [NumLlcPorts] [$];
  int unsigned     credits_owed      [NumLlcPorts];
  longint unsigned credit_due        [NumLlcPorts] [$];
  int unsigned     outstanding       [NumLlcPorts];
  bit              id_busy           [MaxInflight];
  ack_entry_t      ack_q             [          $];
  snoop_op_t       snoop_cur;

  // Forced race: a write to this line is snooped in its fill cycle or the next
  line_addr_t      race_addr;
  bit              race_armed = 1'b0;
  int              race_offset = 0;
  bit              race_fire;
  bit              race_hold = 1'b0;
  snoop_op_t       race_op;
  longint unsigned race_fills = 0;

  // Stray response in the cycle of a request, carrying the request's id on its port or on the
  // other one. It is chosen on the falling edge, when the request of the cycle is stable, and
  // only where the model lands no response of its own on that port.
  typedef llc_rsp_t [NumLlcPorts-1:0] port_rsp_t;

  port_rsp_t       rsp_q;
  port_rsp_t       stray_drive;
  bit              stray_armed = 1'b0;
  bit              stray_cross = 1'b0;
  int              stray_req_port;
  int              stray_rsp_port;
  inflight_idx_t   stray_id;
  core_id_t        stray_core;
  line_addr_t      stray_addr;
  longint unsigned stray_sent = 0;

  // ==========================================================================
  // Read ports
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumLlcPorts; p++) begin
        port_q[p].delete();
        credit_due[p].delete();
        credits_owed[p] = 0;
        outstanding[p]  = 0;
        llc_spent[p]    = 0;
      end
      for (int i = 0; i < MaxInflight; i++) id_busy[i] = 1'b0;
      write_pending.delete();
      ack_q.delete();
      rsp_q       <= '0;
      snoop_req_o <= '0;
    end else begin
      llc_rsp_t   [NumLlcPorts-1:0] next;
      snoop_req_t                   snoop_next;
      next      = '0;
      race_fire = 1'b0;
      for (int p = 0; p < NumLlcPorts; p++) begin
        // Returned credit and landed response of the last cycle
        if (rsp_q[p].credit) outstanding[p]--;

        // New request
        if ($isunknown(llc_req_i[p].valid)) tb_error($sformatf("LLC port %0d valid unknown", p));
        if (llc_req_i[p].valid === 1'b1) begin
          llc_entry_t entry;
          if ($isunknown({llc_req_i[p].addr, llc_req_i[p].core, llc_req_i[p].id}))
            tb_error($sformatf("LLC port %0d request payload unknown", p));
          if (int'(llc_req_i[p].core) >= NumCores)
            tb_error($sformatf("LLC port %0d request for core %0d", p, llc_req_i[p].core));
          if (outstanding[p] >= LlcCredits)
            tb_error($sformatf(
                     "LLC port %0d request without a credit (%0d outstanding)", p, outstanding[p]));
          if (id_busy[llc_req_i[p].id])
            tb_error($sformatf("LLC request reuses in-flight index %0d", llc_req_i[p].id));
          id_busy[llc_req_i[p].id] = 1'b1;
          outstanding[p]++;
          entry.id     = llc_req_i[p].id;
          entry.core   = llc_req_i[p].core;
          entry.addr   = llc_req_i[p].addr;
          entry.land   = cycle + rand_range(llc_lat_min, llc_lat_max);
          entry.serve  = entry.land - rand_range(llc_serve_lead_min, llc_serve_lead_max);
          entry.served = 1'b0;
          entry.early_credit = llc_credit_lag_max != 0;
          entry.poison = 1'b0;
          entry.data   = '0;
          port_q[p].push_back(entry);
          if (entry.early_credit)
            credit_due[p].push_back(cycle + rand_range(llc_credit_lag_min, llc_credit_lag_max));
          if (!sharers.exists(entry.addr)) sharers[entry.addr] = '0;
          sharers[entry.addr][entry.core] = 1'b1;
        end

        // Serve: the value current now, never while a write to the line is open
        foreach (port_q[p][i]) begin
          if (!port_q[p][i].served && port_q[p][i].serve <= cycle) begin
            if (write_pending.exists(port_q[p][i].addr)) begin
              port_q[p][i].serve++;
              if (port_q[p][i].land <= port_q[p][i].serve)
                port_q[p][i].land = port_q[p][i].serve + 1;
            end else begin
              port_q[p][i].served = 1'b1;
              port_q[p][i].data   = data_read(port_q[p][i].addr);
              port_q[p][i].poison = chance(llc_poison_pct);
              if (!port_q[p][i].early_credit) credits_owed[p]++;
            end
          end
        end

        // Credits owed after their lag
        for (int i = credit_due[p].size() - 1; i >= 0; i--) begin
          if (credit_due[p][i] <= cycle) begin
            credits_owed[p]++;
            credit_due[p].delete(i);
          end
        end

        // Land one response, any order
        begin
          int pick;
          int seen;
          pick = -1;
          seen = 0;
          foreach (port_q[p][i]) begin
            if (port_q[p][i].served && port_q[p][i].land <= cycle) begin
              seen++;
              if (($urandom % seen) == 0) pick = i;
            end
          end
          if (pick >= 0) begin
            next[p].valid               = 1'b1;
            next[p].id                  = port_q[p][pick].id;
            next[p].poison              = port_q[p][pick].poison;
            next[p].data                = port_q[p][pick].data;
            id_busy[port_q[p][pick].id] = 1'b0;
            if (port_q[p][pick].poison) stat_poisoned++;
            if (race_armed && port_q[p][pick].addr == race_addr) begin
              race_fire  = 1'b1;
              race_armed = 1'b0;
              race_fills++;
            end
            port_q[p].delete(pick);
          end
        end

        // Credit return
        if (credits_owed[p] > 0 && chance(llc_credit_pct)) begin
          next[p].credit = 1'b1;
          credits_owed[p]--;
        end
      end
      rsp_q <= next;
      for (int p = 0; p < NumLlcPorts; p++) llc_spent[p] = outstanding[p];

      // ======================================================================
      // Snoop generator and acknowledge checker
      // ======================================================================

      snoop_next = snoop_req_o;

      // Acknowledge, in order, two cycles after the handshake
      if ($isunknown(snoop_ack_i)) tb_error("snoop acknowledge unknown");
      if (ack_q.size() != 0 && ack_q[0].due == cycle) begin
        ack_entry_t done;
        if (snoop_ack_i !== 1'b1)
          tb_error($sformatf("snoop acknowledge missing for line %h", ack_q[0].op.addr));
        done = ack_q.pop_front();
        if (done.op.is_write) data_write(done.op.addr, done.op.value);
        if (write_pending.exists(done.op.addr)) begin
          write_pending[done.op.addr]--;
          if (write_pending[done.op.addr] == 0) write_pending.delete(done.op.addr);
        end
      end else if (snoop_ack_i === 1'b1) begin
        tb_error("snoop acknowledge with no snoop due");
      end

      // Handshake
      if (snoop_req_o.valid && snoop_ready_i) begin
        ack_entry_t entry;
        entry.due = cycle + 2;
        entry.op  = snoop_cur;
        ack_q.push_back(entry);
        if (!write_pending.exists(snoop_cur.addr)) write_pending[snoop_cur.addr] = 0;
        write_pending[snoop_cur.addr]++;
        if (sharers.exists(snoop_cur.addr)) sharers[snoop_cur.addr] &= ~snoop_cur.mask;
        stat_snoops++;
        snoop_next.valid = 1'b0;
      end

      // Race write, in the fill cycle or the next one
      if (race_hold) begin
        snoop_q.push_front(race_op);
        race_hold = 1'b0;
      end
      if (race_fire) begin
        race_op.addr     = race_addr;
        race_op.mask     = core_mask_t'((1 << NumCores) - 1);
        race_op.is_write = 1'b1;
        race_op.value    = data_random();
        if (race_offset == 0) snoop_q.push_front(race_op);
        else race_hold = 1'b1;
      end
      if (race_fire && race_offset == 0 && snoop_next.valid)
        tb_info("race snoop could not go out in the fill cycle");

      // Next snoop
      if (!snoop_next.valid && snoop_q.size() != 0) begin
        snoop_cur            = snoop_q.pop_front();
        snoop_next.valid     = 1'b1;
        snoop_next.addr      = snoop_cur.addr;
        snoop_next.core_mask = snoop_cur.mask;
      end
      snoop_req_o <= snoop_next;
    end
  end

  // ==========================================================================
  // Stray injection
  // ==========================================================================

  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_drive = '0;
      stray_armed = 1'b0;
    end else begin
      stray_drive = '0;
      for (int p = 0; p < NumLlcPorts; p++) begin
        int q;
        q = stray_cross ? NumLlcPorts - 1 - p : p;
        if (stray_armed && llc_req_i[p].valid === 1'b1 && rsp_q[q].valid !== 1'b1) begin
          stray_drive[q].valid  = 1'b1;
          stray_drive[q].id     = llc_req_i[p].id;
          stray_drive[q].poison = 1'b0;
          stray_drive[q].data   = data_random();
          stray_req_port        = p;
          stray_rsp_port        = q;
          stray_id              = llc_req_i[p].id;
          stray_core            = llc_req_i[p].core;
          stray_addr            = llc_req_i[p].addr;
          stray_armed           = 1'b0;
          stray_sent++;
          llc_strays++;
        end
      end
    end
  end

  always_comb begin
    llc_rsp_o = rsp_q;
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (stray_drive[p].valid) begin
        llc_rsp_o[p].valid  = 1'b1;
        llc_rsp_o[p].id     = stray_drive[p].id;
        llc_rsp_o[p].poison = 1'b0;
        llc_rsp_o[p].data   = stray_drive[p].data;
      end
    end
  end

endmodule
