// ============================================================================
// tb_score.sv : Scoreboard, lookup checker and latency checker
// ============================================================================

module tb_score
  import dpf_pkg::*;
  import tb_pkg::*;
  import tb_ref_pkg::*;
#(
  parameter int unsigned NumCores  = 16,
  parameter int unsigned PbufLines = 32
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input lookup_req_t [NumCores-1:0] lookup_req_i,
  input logic        [NumCores-1:0] lookup_ready_i,
  input lookup_rsp_t [NumCores-1:0] lookup_rsp_i,
  input retire_req_t [NumCores-1:0] retire_req_i,
  input logic        [NumCores-1:0] retire_ready_i,
  input hint_req_t   [NumCores-1:0] hint_req_i,
  input logic        [NumCores-1:0] hint_ready_i,
  input snoop_req_t                 snoop_req_i,
  input logic                       snoop_ready_i,
  input logic                       snoop_ack_i,
  input llc_req_t [NumLlcPorts-1:0] llc_req_i,
  input llc_rsp_t [NumLlcPorts-1:0] llc_rsp_i,
  input axi_req_t                   axi_req_i,
  input apb_rsp_t                   apb_rsp_i,
  input logic                       irq_i
);

  localparam int unsigned BankLines   = PbufLines / 2;
  localparam int unsigned BoundCycles = 6;
  localparam int unsigned MatchWindow = 12;
  // Ready outputs are low in reset and the three cycles after release
  localparam int unsigned QuietCycles = 3;

  typedef struct {
    longint unsigned cycle;
    line_addr_t      addr;
    bit              may_hit;
    line_data_t      data;
    bit              recurring;
  } lookup_t;

  typedef struct {
    longint unsigned cycle;
    line_addr_t      addr;
    bit              matched;
    bit              watched;
    line_addr_t      succ;
    bit              filtered;
  } trigger_t;

  lookup_t         pending[NumCores][$];
  trigger_t        triggers[NumCores][$];
  longint unsigned since_reset;
  longint unsigned pf_off_since[NumCores];
  bit              pf_off[NumCores];

  // Directed tests read these
  longint unsigned lat_samples;
  longint unsigned lat_over;
  longint unsigned hits_per_core[NumCores];
  longint unsigned issued_per_core[NumCores];
  longint unsigned lookups_per_core[NumCores];
  bit              dedup_strict;
  // Stale-pointer tests: the only lines one core may prefetch
  int              watch_core;
  bit              watch_allowed[line_addr_t];
  // Latency tests: expected first successor of a trigger, by core and line, and outcomes
  line_addr_t      lat_watch[key_t];
  longint unsigned watch_triggers;
  longint unsigned watch_matched;
  longint unsigned watch_filtered;
  longint unsigned watch_over;

  bit              trace_llc;
  bit              trace_lat;

  initial begin
    trace_llc    = $test$plusargs("trace_llc");
    trace_lat    = $test$plusargs("trace_lat");
    dedup_strict = 1'b0;
    watch_core   = -1;
  end

  // Filter conditions of a first successor, from the testbench's own state
  function automatic bit succ_filtered(int core, line_addr_t succ, longint unsigned trig_cycle);
    key_t key;
    key = make_key(core, succ);
    if (held.exists(key)) return 1'b1;
    if (last_lookup.exists(key) && last_lookup[key] + 2 >= trig_cycle) return 1'b1;
    foreach (flights[id]) if (flights[id].addr == succ) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Per-cycle model
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset = 0;
      for (int c = 0; c < NumCores; c++) begin
        pending[c].delete();
        triggers[c].delete();
        pf_off_since[c] = 0;
        pf_off[c]       = 1'b1;
        // Counters restart at reset, so the testbench counts do too
        hits_per_core[c]    = 0;
        issued_per_core[c]  = 0;
        lookups_per_core[c] = 0;
      end
      model_reset();
    end else begin
      since_reset++;

      // ----------------------------------------------------------------------
      // Reset window and never-stall ports
      // ----------------------------------------------------------------------
      if (since_reset <= QuietCycles) begin
        if (|lookup_ready_i || |retire_ready_i || |hint_ready_i || snoop_ready_i)
          tb_error($sformatf("ready high %0d cycles after reset release", since_reset));
        if (llc_req_i[0].valid || llc_req_i[1].valid)
          tb_error("LLC request in the cycles after reset release");
        if (axi_req_i.aw_valid || axi_req_i.w_valid || axi_req_i.ar_valid)
          tb_error("AXI valid in the cycles after reset release");
        if (snoop_ack_i || irq_i) tb_error("acknowledge or interrupt in the cycles after reset");
        for (int c = 0; c < NumCores; c++) begin
          if (lookup_rsp_i[c].valid) tb_error("lookup response in the cycles after reset");
        end
      end else if (since_reset > QuietCycles + 1) begin
        // One cycle of tolerance: the release cycle may or may not count as one of the three
        if (lookup_ready_i !== '1 || retire_ready_i !== '1 || hint_ready_i !== '1 ||
            snoop_ready_i !== 1'b1)
          tb_error($sformatf("a never-stall port is not ready (lookup %b retire %b hint %b snoop %b)",
                             lookup_ready_i, retire_ready_i, hint_ready_i, snoop_ready_i));
        if (axi_req_i.b_ready !== 1'b1 || axi_req_i.r_ready !== 1'b1)
          tb_error("AXI b_ready or r_ready low outside reset");
      end

      // ----------------------------------------------------------------------
      // Lookup answers, exactly two cycles after the handshake
      // ----------------------------------------------------------------------
      for (int c = 0; c < NumCores; c++) begin
        bit due;
        due = pending[c].size() != 0 && pending[c][0].cycle + 2 == cycle;
        if ($isunknown(lookup_rsp_i[c].valid)) tb_error($sformatf("core %0d response valid unknown", c));
        if (lookup_rsp_i[c].valid === 1'b1 && !due)
          tb_error($sformatf("core %0d lookup response with no lookup two cycles earlier", c));
        if (due) begin
          lookup_t lk;
          lk = pending[c].pop_front();
          if (lookup_rsp_i[c].valid !== 1'b1) begin
            tb_error($sformatf("core %0d lookup of %h at %0d not answered in cycle t+2", c,
                               lk.addr, lk.cycle));
          end else if ($isunknown(lookup_rsp_i[c].hit)) begin
            tb_error($sformatf("core %0d lookup of %h answer unknown", c, lk.addr));
          end else if (lookup_rsp_i[c].hit) begin
            hits_per_core[c]++;
            stat_hits++;
            if (lk.recurring) stat_recurring_hits++;
            if (!lk.may_hit)
              tb_error($sformatf("core %0d hit on %h at %0d, which no installed prefetch allows", c,
                                 lk.addr, lk.cycle));
            else if (lookup_rsp_i[c].data !== lk.data)
              tb_error($sformatf("core %0d hit on %h returned stale or wrong data: %h..%h, expected %h..%h (word 0 names line %h)",
                                 c, lk.addr, lookup_rsp_i[c].data[511:448], lookup_rsp_i[c].data[63:0],
                                 lk.data[511:448], lk.data[63:0],
                                 lookup_rsp_i[c].data[31:0] ^ 32'h9E37_79B9));
          end
        end
      end

      // ----------------------------------------------------------------------
      // LLC requests, a line is pending from its request cycle
      // ----------------------------------------------------------------------
      for (int p = 0; p < NumLlcPorts; p++) begin
        if (llc_req_i[p].valid === 1'b1) begin
          int unsigned c;
          key_t        key;
          flight_t     fl;
          int unsigned upper;
          c   = int'(llc_req_i[p].core);
          key = make_key(c, llc_req_i[p].addr);
          stat_issued++;
          if (c < NumCores) issued_per_core[c]++;
          if (c >= NumCores) continue;

          // Invariant: one prefetch in flight per line and core, one copy per buffer
          if (key_flights.exists(key))
            tb_error($sformatf("two prefetches in flight for core %0d line %h", c, llc_req_i[p].addr));
          if (held.exists(key)) begin
            if (!held[key].maybe_evicted)
              tb_error($sformatf("core %0d line %h prefetched while held in its buffer", c,
                                 llc_req_i[p].addr));
            held.delete(key);
          end

          // A pending line is never evicted, so a bank holds at most BankLines fills in flight
          if (bank_flights[c][p] + 1 > BankLines)
            tb_error($sformatf("core %0d bank %0d has %0d prefetches in flight", c, p,
                               bank_flights[c][p] + 1));

          // Lines that could be evicted by this allocation
          while (bank_frees[c][p].size() != 0 && bank_frees[c][p][0] + 2 < cycle)
            void'(bank_frees[c][p].pop_front());
          upper = bank_flights[c][p] + bank_frees[c][p].size();
          foreach (held[k]) if (int'(k[LineAddrWidth+:CoreIdWidth]) == c && held[k].port == p) upper++;
          if (upper >= BankLines) begin
            foreach (held[k]) begin
              if (int'(k[LineAddrWidth+:CoreIdWidth]) == c && held[k].port == p)
                held[k].maybe_evicted = 1'b1;
            end
          end

          // Demand miss in the previous cycle
          if (last_lookup.exists(key) && last_lookup[key] + 1 == cycle && last_lookup_miss[key])
            tb_error($sformatf("core %0d line %h prefetched the cycle after its demand miss", c,
                               llc_req_i[p].addr));

          // Invariant: only lines the recorded history vouches for
          if (!vouched.exists(llc_req_i[p].addr))
            tb_error($sformatf("core %0d prefetch of %h, never recorded since invalidate-all", c,
                               llc_req_i[p].addr));

          // Only the stored successors may follow a stale pointer
          if (watch_core == int'(c) && !watch_allowed.exists(llc_req_i[p].addr))
            tb_error($sformatf("core %0d prefetch of %h beyond the stored successors of a stale pointer",
                               c, llc_req_i[p].addr));

          // Prefetching must be on
          if (pf_off[c] && cycle > pf_off_since[c] + 40)
            tb_error($sformatf("core %0d prefetch of %h while its prefetching is off", c,
                               llc_req_i[p].addr));

          fl.core      = c;
          fl.addr      = llc_req_i[p].addr;
          fl.port      = p;
          fl.req_cycle = cycle;
          fl.alive     = 1'b1;
          flights[llc_req_i[p].id] = fl;
          if (!key_flights.exists(key)) key_flights[key] = 0;
          key_flights[key]++;
          bank_flights[c][p]++;

          // Latency of index-hit triggers
          foreach (triggers[c][i]) begin
            if (!triggers[c][i].matched && triggers[c][i].cycle + MatchWindow >= cycle &&
                (triggers[c][i].watched ? triggers[c][i].succ == llc_req_i[p].addr :
                 succ_pair.exists({triggers[c][i].addr, llc_req_i[p].addr}))) begin
              int unsigned lat;
              lat = int'(cycle - triggers[c][i].cycle);
              triggers[c][i].matched = 1'b1;
              lat_samples++;
              if (lat > lat_max) lat_max = lat;
              if (lat < 32) lat_hist[lat]++;
              // A filtered first successor has no bound
              if (lat > BoundCycles && !triggers[c][i].filtered) lat_over++;
              if (triggers[c][i].watched) begin
                watch_matched++;
                if (lat > BoundCycles && !triggers[c][i].filtered) begin
                  watch_over++;
                  tb_error($sformatf("core %0d trigger %h at %0d: first successor %h requested in cycle %0d",
                                     c, triggers[c][i].addr, triggers[c][i].cycle,
                                     triggers[c][i].succ, lat));
                end
              end
            end
          end
        end
      end

      // ----------------------------------------------------------------------
      // Snoops, ordered before lookups of this cycle
      // ----------------------------------------------------------------------
      if (snoop_req_i.valid && snoop_ready_i) begin
        for (int c = 0; c < NumCores; c++) begin
          if (snoop_req_i.core_mask[c]) begin
            key_t key;
            key = make_key(c, snoop_req_i.addr);
            free_held(key);
            kill_flights(key);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Fills
      // ----------------------------------------------------------------------
      for (int p = 0; p < NumLlcPorts; p++) begin
        if (llc_rsp_i[p].valid && flights.exists(llc_rsp_i[p].id)) begin
          flight_t fl;
          key_t    key;
          fl  = flights[llc_rsp_i[p].id];
          if (trace_llc) tb_info($sformatf("fill core %0d line %h id %0d poison %0d alive %0d data %h..%h",
                                           fl.core, fl.addr, llc_rsp_i[p].id, llc_rsp_i[p].poison,
                                           fl.alive, llc_rsp_i[p].data[511:448],
                                           llc_rsp_i[p].data[63:0]));
          key = make_key(fl.core, fl.addr);
          flights.delete(llc_rsp_i[p].id);
          key_flights[key]--;
          if (key_flights[key] == 0) key_flights.delete(key);
          bank_flights[fl.core][fl.port]--;
          if (fl.port != p) tb_error("LLC response on the wrong port");
          if (fl.alive && !llc_rsp_i[p].poison) begin
            held_t h;
            h.fill_cycle    = cycle;
            h.port          = fl.port;
            h.maybe_evicted = 1'b0;
            held[key]       = h;
          end else begin
            bank_frees[fl.core][fl.port].push_back(cycle);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Lookup handshakes
      // ----------------------------------------------------------------------
      for (int c = 0; c < NumCores; c++) begin
        while (triggers[c].size() != 0 && triggers[c][0].cycle + MatchWindow < cycle) begin
          if (trace_lat && !triggers[c][0].matched)
            tb_info($sformatf("core %0d trigger %h at %0d: no recorded successor requested%s", c,
                              triggers[c][0].addr, triggers[c][0].cycle,
                              triggers[c][0].filtered ? " (filtered)" : ""));
          // A filtered successor is counted once, and only when it was never requested
          if (triggers[c][0].watched && triggers[c][0].filtered && !triggers[c][0].matched)
            watch_filtered++;
          void'(triggers[c].pop_front());
        end

        // Watched successors filtered at any time up to the bound
        foreach (triggers[c][i]) begin
          if (triggers[c][i].watched && !triggers[c][i].matched && !triggers[c][i].filtered &&
              triggers[c][i].cycle + BoundCycles >= cycle &&
              succ_filtered(c, triggers[c][i].succ, triggers[c][i].cycle)) begin
            triggers[c][i].filtered = 1'b1;
          end
        end
        if (lookup_req_i[c].valid && lookup_ready_i[c]) begin
          lookup_t lk;
          key_t    key;
          key          = make_key(c, lookup_req_i[c].addr);
          lk.cycle     = cycle;
          lk.addr      = lookup_req_i[c].addr;
          lk.may_hit   = held.exists(key) && held[key].fill_cycle < cycle;
          lk.data      = data_read(lookup_req_i[c].addr);
          lk.recurring = recurring(lookup_req_i[c].addr);
          pending[c].push_back(lk);
          lookups_per_core[c]++;
          stat_lookups++;
          if (lk.recurring) stat_recurring++;

          // A hit consumes the line, a pending line turns pending-drop
          free_held(key);
          kill_flights(key);
          last_lookup[key]      = cycle;
          last_lookup_miss[key] = !lk.may_hit;
          if (!lk.may_hit) begin
            trigger_t tr;
            tr.cycle    = cycle;
            tr.addr     = lookup_req_i[c].addr;
            tr.matched  = 1'b0;
            tr.watched  = lat_watch.exists(key);
            tr.succ     = tr.watched ? lat_watch[key] : '0;
            tr.filtered = tr.watched && succ_filtered(c, tr.succ, cycle);
            if (tr.watched) watch_triggers++;
            triggers[c].push_back(tr);
          end
          if (dedup_strict && !lk.may_hit) begin
            for (int p = 0; p < NumLlcPorts; p++) begin
              if (llc_req_i[p].valid && int'(llc_req_i[p].core) == c &&
                  llc_req_i[p].addr == lookup_req_i[c].addr)
                tb_error($sformatf("core %0d line %h prefetched in the cycle of its demand miss", c,
                                   lookup_req_i[c].addr));
            end
          end
        end
      end

      // ----------------------------------------------------------------------
      // Retires, then hints: a hint affects retires from the next cycle
      // ----------------------------------------------------------------------
      for (int c = 0; c < NumCores; c++) begin
        if (retire_req_i[c].valid && retire_ready_i[c]) model_retire(c, retire_req_i[c].addr);
      end
      for (int c = 0; c < NumCores; c++) begin
        if (hint_req_i[c].valid && hint_ready_i[c]) model_hint(c, hint_req_i[c].is_end);
        if (!(sh_init_done && sh_enable && sh_pf_enable[c])) begin
          if (!pf_off[c]) pf_off_since[c] = cycle;
          pf_off[c] = 1'b1;
        end else begin
          pf_off[c] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // End-of-test checks
  // ==========================================================================

  // Ring contents in the AXI image against the recorded history
  function automatic void check_rings(int num_cores);
    int unsigned lines_checked = 0;
    foreach (ring_expect[addr]) begin
      int owner = -1;
      for (int c = 0; c < num_cores; c++) begin
        if (addr >= sh_ring_base[c] && addr < sh_ring_base[c] + phys_addr_t'(ring_lines(c) * 64))
          owner = c;
      end
      if (owner < 0 || ring_check_off[owner]) continue;
      begin
        logic [511:0] got;
        ring_line_t   exp;
        got = axi_read_line(addr);
        exp = ring_expect[addr];
        lines_checked++;
        if (got[511:480] !== exp.tag)
          tb_error($sformatf("ring line %h of core %0d has tag %h, expected %h", addr, owner,
                             got[511:480], exp.tag));
        else begin
          for (int k = 0; k < SlotsPerLine; k++) begin
            if (got[40*k+:40] !== exp.slot[k]) begin
              tb_error($sformatf("ring line %h of core %0d slot %0d holds %h, expected %h", addr,
                                 owner, k, got[40*k+:40], exp.slot[k]));
              break;
            end
          end
        end
      end
    end
    tb_info($sformatf("ring check: %0d history lines compared", lines_checked));
  endfunction

  // Written in-memory index entries: bucket, successors and format
  function automatic void check_table(int num_cores);
    int unsigned entries = 0;
    int unsigned buckets = 1 << sh_table_log2;
    for (int unsigned b = 0; b < buckets; b++) begin
      for (int unsigned w = 0; w < IndexWays; w++) begin
        beat_addr_t     beat;
        idx_mem_entry_t entry;
        beat = beat_addr_t'((sh_table_base >> 5) + b * 8 + w);
        if (!axi_mem.exists(beat)) continue;
        entry = idx_mem_entry_t'(axi_mem[beat]);
        if (!entry.valid) begin
          if (axi_mem[beat] != '0) tb_error($sformatf("bucket %0d way %0d invalid but not zero", b, w));
          continue;
        end
        entries++;
        if ((int'(line_hash(entry.addr)) & (buckets - 1)) != b)
          tb_error($sformatf("entry %h in bucket %0d, hash says %0d", entry.addr, b,
                             int'(line_hash(entry.addr)) & (buckets - 1)));
        if (entry.pad != '0) tb_error($sformatf("entry %h has nonzero bits [255:214]", entry.addr));
        if (int'(entry.ptr.core) >= num_cores || entry.ptr.slot >= SlotsPerLine || entry.succ_count > 2)
          tb_error($sformatf("entry %h has a malformed pointer or count", entry.addr));
        if (!vouched.exists(entry.addr))
          tb_error($sformatf("entry %h for a line not recorded since invalidate-all", entry.addr));
        if (entry.succ_count >= 1 && !succ_pair.exists({entry.addr, entry.succ0}))
          tb_error($sformatf("entry %h successor 0 %h never followed it", entry.addr, entry.succ0));
        if (entry.succ_count == 2 && !succ_pair.exists({entry.succ0, entry.succ1}))
          tb_error($sformatf("entry %h successor 1 %h never followed successor 0", entry.addr,
                             entry.succ1));
      end
    end
    tb_info($sformatf("table check: %0d valid in-memory entries compared", entries));
  endfunction

  function automatic void report_latency();
    tb_info($sformatf("latency: %0d index-hit trigger samples, maximum %0d cycles, %0d over %0d",
                      lat_samples, lat_max, lat_over, BoundCycles));
  endfunction

endmodule
