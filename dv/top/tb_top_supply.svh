// ============================================================================
// tb_top_supply.svh : History supply and port slot accounting
// ============================================================================

// ==========================================================================
// Read records
// ==========================================================================

// Every history read of a stream is followed from the stream engine's request to the answer's
// return, and every LLC port slot of the measured window is given one cause. The figures are
// printed by the saturation tests. With +trace_supply every read of the cores in the
// +supply_cores mask (cores 0 to 3 by default) is printed as well.
localparam longint unsigned SupplyNone = 64'hFFFF_FFFF_FFFF_FFFF;

typedef struct {
  int              stream;
  int              core;
  int              gen;
  int              slot;
  int              index;
  longint unsigned alloc_at;
  longint unsigned req_at;
  longint unsigned lookup_at;
  longint unsigned mif_at;
  longint unsigned ar_at;
  longint unsigned r_at;
  longint unsigned rsp_at;
  longint unsigned str_at;
  bit              local_answer;
  bit              matched;
  bit              catching;
  bit              catch_hit;
  int              lookups;
  bit              in_window;
} supply_read_t;

typedef enum int {
  SlotIssued,
  SlotNoCandidate,
  SlotPortCredit,
  SlotInflight,
  SlotBank,
  SlotOtherPort,
  SlotWithdrawn,
  SlotHeadWait,
  SlotHeadDrop,
  SlotDropInflight,
  SlotDropHeld,
  SlotDropRecent,
  SlotDropDemand,
  SlotCauses
} slot_cause_e;

bit                     supply_trace;
logic            [31:0] supply_cores = 32'hF;
supply_read_t           supply_reads         [          $];
int                     supply_by_key        [string];
int                     supply_by_tag        [int];
int                     supply_by_id         [int];
longint unsigned        supply_alloc_at      [         ];
int                     supply_req_count     [         ];
bit                     supply_alloc_window  [         ];
longint unsigned        supply_core_lookups  [   MaxCores];
longint unsigned        supply_alloc_lookups [         ];
longint unsigned        supply_slot_count    [NumLlcPorts] [SlotCauses];
slot_cause_e            supply_sel_cause     [NumLlcPorts];
slot_cause_e            supply_check_cause   [NumLlcPorts];
longint unsigned        supply_kills         [string];
longint unsigned        supply_idle_streams  [          4];
longint unsigned        supply_starts        [string];

initial begin
  supply_trace = $test$plusargs("trace_supply");
  if ($value$plusargs("supply_cores=%h", supply_cores));
  supply_alloc_at      = new[Cfg.NumStreams];
  supply_req_count     = new[Cfg.NumStreams];
  supply_alloc_window  = new[Cfg.NumStreams];
  supply_alloc_lookups = new[Cfg.NumStreams];
  foreach (supply_sel_cause[p]) supply_sel_cause[p] = SlotNoCandidate;
  foreach (supply_check_cause[p]) supply_check_cause[p] = SlotNoCandidate;
end

function automatic string supply_key(int stream, int gen, int slot);
  return $sformatf("%0d.%0d.%0d", stream, gen, slot);
endfunction

// ==========================================================================
// Read events
// ==========================================================================

always @(posedge clk) begin
  if (rst_ni) begin
    int spc;
    spc = Cfg.NumStreams / NumCores;

    for (int c = 0; c < NumCores; c++)
    if (lookup_req[c].valid && lookup_ready[c]) supply_core_lookups[c]++;

    // Allocation
    for (int l = 0; l < StreamAllocLanes; l++) begin
      if (u_dut.u_str.realloc_o[l].valid) begin
        int s;
        s                       = int'(u_dut.u_str.realloc_o[l].stream);
        supply_alloc_at[s]      = cycle;
        supply_req_count[s]     = 0;
        supply_alloc_window[s]  = sat_measure;
        supply_alloc_lookups[s] = supply_core_lookups[s/spc];
      end
    end

    // Stream engine to combiner
    if (u_dut.u_str.hist_req_o.valid && u_dut.u_str.hist_req_ready_i) begin
      supply_read_t r;
      r.stream       = int'(u_dut.u_str.hist_req_o.stream);
      r.core         = r.stream / spc;
      r.gen          = int'(u_dut.u_str.hist_req_o.gen);
      r.slot         = int'(u_dut.u_str.hist_req_o.slot);
      r.index        = supply_req_count[r.stream]++;
      r.alloc_at     = supply_alloc_at[r.stream];
      r.req_at       = cycle;
      r.lookup_at    = SupplyNone;
      r.mif_at       = SupplyNone;
      r.ar_at        = SupplyNone;
      r.r_at         = SupplyNone;
      r.rsp_at       = SupplyNone;
      r.str_at       = SupplyNone;
      r.local_answer = 1'b0;
      r.matched      = 1'b0;
      r.catching     = 1'b0;
      r.catch_hit    = 1'b0;
      r.lookups      = 0;
      r.in_window    = supply_alloc_window[r.stream];
      supply_reads.push_back(r);
      supply_by_key[supply_key(r.stream, r.gen, r.slot)] = supply_reads.size() - 1;
    end

    // Combiner lookup, and the memory read it starts
    if (u_dut.u_hwc.u_rd.lookup_done) begin
      string key;
      key = supply_key(
        int'(u_dut.u_hwc.u_rd.req_q.stream),
        int'(u_dut.u_hwc.u_rd.req_q.gen),
        int'(u_dut.u_hwc.u_rd.req_q.slot)
      );
      if (supply_by_key.exists(key)) begin
        int i;
        i                            = supply_by_key[key];
        supply_reads[i].lookup_at    = cycle;
        supply_reads[i].local_answer = !u_dut.u_hwc.u_rd.to_memory;
        if (u_dut.u_hwc.u_rd.to_memory) supply_by_tag[int'(u_dut.u_hwc.u_rd.tag_free)] = i;
      end
    end

    // Manager read slot and AXI ID
    if (u_dut.u_mif.rd_accept[0]) begin
      int tag;
      tag = int'(u_dut.u_mif.rd_req[0].tag);
      if (supply_by_tag.exists(tag)) begin
        int i;
        i                                          = supply_by_tag[tag];
        supply_reads[i].mif_at                     = cycle;
        supply_by_id[int'(u_dut.u_mif.rd_pick[0])] = i;
      end
    end
    if (axi_req.ar_valid && axi_rsp.ar_ready && supply_by_id.exists(int'(axi_req.ar.id)))
      supply_reads[supply_by_id[int'(axi_req.ar.id)]].ar_at = cycle;
    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last && supply_by_id.exists(
            int'(axi_rsp.r.id)
        )) begin
      supply_reads[supply_by_id[int'(axi_rsp.r.id)]].r_at = cycle;
      supply_by_id.delete(int'(axi_rsp.r.id));
    end

    // Answer out of the combiner, and its arrival at the stream
    if (u_dut.u_hwc.u_rd.hist_rsp_o.valid) begin
      string key;
      key = supply_key(
        int'(u_dut.u_hwc.u_rd.hist_rsp_o.stream),
        int'(u_dut.u_hwc.u_rd.hist_rsp_o.gen),
        int'(u_dut.u_hwc.u_rd.hist_rsp_o.slot)
      );
      if (supply_by_key.exists(key)) supply_reads[supply_by_key[key]].rsp_at = cycle;
    end
    if (u_dut.u_str.rsp_q.valid) begin
      string key;
      key = supply_key(int'(u_dut.u_str.rsp_q.stream), int'(u_dut.u_str.rsp_q.gen),
                       int'(u_dut.u_str.rsp_q.slot));
      if (supply_by_key.exists(key)) begin
        int i;
        int s;
        i = supply_by_key[key];
        s = supply_reads[i].stream;
        supply_reads[i].str_at = cycle;
        supply_reads[i].matched = u_dut.u_str.rsp_match;
        supply_reads[i].catching = u_dut.u_str.catching[s];
        supply_reads[i].catch_hit = u_dut.u_str.rsp_catch_hit;
        supply_reads[i].lookups   = int'(supply_core_lookups[supply_reads[i].core] -
                                         supply_alloc_lookups[s]);
        supply_by_key.delete(key);
        if (supply_trace && supply_cores[supply_reads[i].core]) supply_print(supply_reads[i]);
      end
    end
  end
end

function automatic string supply_rel(longint unsigned at, longint unsigned from);
  return (at == SupplyNone) ? "-" : $sformatf("+%0d", at - from);
endfunction

function automatic void supply_print(supply_read_t r);
  tb_info($sformatf(
          "supply: core %0d stream %0d line %0d alloc %0d req %s lookup %s%s mif %s ar %s r %s out %s stream %s%s%s, %0d lookups since alloc",
          r.core,
          r.stream,
          r.index,
          r.alloc_at,
          supply_rel(
              r.req_at, r.alloc_at
          ),
          supply_rel(
              r.lookup_at, r.alloc_at
          ),
          r.local_answer ? " local" : "",
          supply_rel(
              r.mif_at, r.alloc_at
          ),
          supply_rel(
              r.ar_at, r.alloc_at
          ),
          supply_rel(
              r.r_at, r.alloc_at
          ),
          supply_rel(
              r.rsp_at, r.alloc_at
          ),
          supply_rel(
              r.str_at, r.alloc_at
          ),
          r.matched ? "" : " ignored",
          !r.matched ? "" : !r.catching ? " not catching" : r.catch_hit ? " catch hit" : " catch miss",
          r.lookups
          ));
endfunction

// ==========================================================================
// Stream starts and refusals by cause
// ==========================================================================

function automatic void supply_count_start(string cause);
  if (!supply_starts.exists(cause)) supply_starts[cause] = 0;
  supply_starts[cause]++;
endfunction

always @(posedge clk) begin
  if (rst_ni && sat_measure) begin
    int spc;
    spc = Cfg.NumStreams / NumCores;
    for (int l = 0; l < StreamAllocLanes; l++) begin
      int c;
      bit waiting;
      bit waiting_confirmed;
      c                 = int'(u_dut.u_str.lane_core[l]);
      waiting           = 1'b0;
      waiting_confirmed = 1'b0;
      if (u_dut.u_str.lane_valid[l] && c < NumCores) begin
        for (int i = 0; i < spc; i++) begin
          if (u_dut.u_str.active[c*spc+i] && u_dut.u_str.first_out[c*spc+i]) begin
            waiting           = 1'b1;
            waiting_confirmed = u_dut.u_str.confirmed[c*spc+i];
          end
        end
      end
      if (u_dut.u_str.lane_alloc[l]) begin
        if (waiting) supply_count_start("started, replacing a stream waiting for its first line");
        else supply_count_start("started");
      end else if (u_dut.u_str.lane_want[l]) begin
        if (!u_dut.u_str.lane_first[l])
          supply_count_start("refused, second allocation of the core");
        else if (waiting && waiting_confirmed)
          supply_count_start("refused, the waiting stream is confirmed");
        else supply_count_start("refused, every context confirmed and catching up");
      end
    end
  end
end

// ==========================================================================
// Kills by cause
// ==========================================================================

for (genvar s = 0; s < Cfg.NumStreams; s++) begin : g_supply_kill
  always @(posedge clk) begin
    if (rst_ni && sat_measure && u_dut.u_str.kill[s]) begin
      string cause;
      if (u_dut.u_str.g_ctx[s].u_ctx.kill_i) cause = "maintenance";
      else if (u_dut.u_str.g_ctx[s].u_ctx.dup_kill_i) cause = "duplicate";
      else if (u_dut.u_str.g_ctx[s].u_ctx.mismatch_kill) cause = "mismatch";
      else if (u_dut.u_str.g_ctx[s].u_ctx.end_kill) cause = "end of history";
      else if (u_dut.u_str.g_ctx[s].u_ctx.catch_kill) begin
        if (u_dut.u_str.g_ctx[s].u_ctx.first_out_q &&
            32'(u_dut.u_str.g_ctx[s].u_ctx.first_age_q) >= HistReadBound + HistPathCycles)
          cause = "catch-up, first line late";
        else if (32'(u_dut.u_str.g_ctx[s].u_ctx.lookups_q) > 2 + Cfg.StreamQueueDepth)
          cause = "catch-up, walk passed";
        else cause = "catch-up, lines compared without match";
      end else cause = "stale or failed answer";
      if (!supply_kills.exists(cause)) supply_kills[cause] = 0;
      supply_kills[cause]++;
    end
  end
end

// ==========================================================================
// Port slots
// ==========================================================================

// The cause of an empty slot is taken where the slot's candidate would have been decided: the
// selection two cycles before the request, or the drop checks one cycle before it.
always @(posedge clk) begin
  if (rst_ni) begin
    slot_cause_e sel_now  [NumLlcPorts];
    slot_cause_e check_now[NumLlcPorts];
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (sat_measure) supply_slot_count[p][llc_req[p].valid?SlotIssued : supply_check_cause[p]]++;

      // Selection of this cycle
      if (u_dut.u_pfq.u_sel.take[p]) sel_now[p] = SlotIssued;
      else if (u_dut.u_pfq.u_sel.win_valid[p] && u_dut.u_pfq.u_sel.win_kill[p])
        sel_now[p] = SlotWithdrawn;
      else if (u_dut.u_pfq.u_sel.main_valid_q == '0) sel_now[p] = SlotNoCandidate;
      else if (!u_dut.u_pfq.u_sel.port_room_i[p]) sel_now[p] = SlotPortCredit;
      else if (!u_dut.u_pfq.u_sel.inflight_room_i[0]) sel_now[p] = SlotInflight;
      else begin
        bit bank;
        bank = 1'b0;
        for (int c = 0; c < NumCores; c++)
        if (u_dut.u_pfq.u_sel.main_valid_q[c] && u_dut.u_pfq.u_sel.bank_room_i[c][p]) bank = 1'b1;
        sel_now[p] = bank ? SlotOtherPort : SlotBank;
      end

      // Drop checks of this cycle
      if (u_dut.u_pfq.u_issue.issue_valid_d[p]) check_now[p] = SlotIssued;
      else if (u_dut.u_pfq.u_issue.head_issue[p]) check_now[p] = SlotHeadDrop;
      else if (u_dut.u_pfq.u_issue.slot_kill[p]) check_now[p] = SlotWithdrawn;
      else if (u_dut.u_pfq.u_issue.slot_hold[p]) check_now[p] = SlotHeadWait;
      else if (u_dut.u_pfq.u_issue.slot_drop[p]) begin
        case (int'(u_dut.u_pfq.u_issue.check_reason[TrigLanes+p]))
          0:       check_now[p] = SlotDropInflight;
          1:       check_now[p] = SlotDropHeld;
          2:       check_now[p] = SlotDropRecent;
          default: check_now[p] = SlotDropDemand;
        endcase
      end else check_now[p] = supply_sel_cause[p];
    end
    supply_sel_cause   = sel_now;
    supply_check_cause = check_now;

    // Stream state of the cores in cycles with no candidate in the arbiter
    if (sat_measure && u_dut.u_pfq.u_sel.main_valid_q == '0) begin
      for (int s = 0; s < Cfg.NumStreams; s++) begin
        if (!u_dut.u_str.active[s]) supply_idle_streams[0]++;
        else if (u_dut.u_str.qcount[s] == '0 && u_dut.u_str.reading[s]) supply_idle_streams[1]++;
        else if (u_dut.u_str.qcount[s] == '0) supply_idle_streams[2]++;
        else supply_idle_streams[3]++;
      end
    end
  end
end

// ==========================================================================
// Summary
// ==========================================================================

function automatic string supply_cause_name(slot_cause_e cause);
  case (cause)
    SlotIssued:       return "request sent";
    SlotNoCandidate:  return "no candidate in the arbiter";
    SlotPortCredit:   return "port credit";
    SlotInflight:     return "in-flight entries";
    SlotBank:         return "buffer bank room";
    SlotOtherPort:    return "candidates on the other port";
    SlotWithdrawn:    return "candidate withdrawn";
    SlotHeadWait:     return "waits behind a first successor";
    SlotHeadDrop:     return "first successor dropped";
    SlotDropInflight: return "dropped, in flight";
    SlotDropHeld:     return "dropped, held";
    SlotDropRecent:   return "dropped, recent";
    SlotDropDemand:   return "dropped, demand rule";
    default:          return "?";
  endcase
endfunction

// Mean and spread of one step over the reads that reached both of its ends
function automatic string supply_step(bit first_only, bit memory_only, int from_field,
                                      int to_field);
  longint unsigned total = 0;
  longint unsigned count = 0;
  longint unsigned most = 0;
  foreach (supply_reads[i]) begin
    supply_read_t    r;
    longint unsigned t [8];
    r = supply_reads[i];
    t = '{r.alloc_at, r.req_at, r.lookup_at, r.mif_at, r.ar_at, r.r_at, r.rsp_at, r.str_at};
    if (!r.in_window || (first_only && r.index != 0) || (!first_only && r.index == 0)) continue;
    if (memory_only && r.local_answer) continue;
    if (t[from_field] == SupplyNone || t[to_field] == SupplyNone) continue;
    total += t[to_field] - t[from_field];
    count++;
    if (t[to_field] - t[from_field] > most) most = t[to_field] - t[from_field];
  end
  if (count == 0) return "none";
  return $sformatf("mean %0.1f, max %0d over %0d", real'(total) / real'(count), most, count);
endfunction

task automatic supply_report(input string name);
  string steps[7] = '{
      "allocation to request at the combiner",
      "request to combiner lookup",
      "lookup to manager read slot",
      "read slot to AR handshake",
      "AR to last R beat",
      "last R beat to answer out",
      "answer out to the stream"
  };
  int unsigned hist[10];
  int unsigned first_local = 0;
  int unsigned first_total = 0;
  int unsigned first_missing = 0;
  int unsigned catch_hits = 0;
  int unsigned catch_misses = 0;
  int unsigned not_catching = 0;
  int unsigned ignored = 0;
  longint unsigned lookups_at_first = 0;
  longint unsigned slots_total = 0;

  foreach (supply_reads[i]) begin
    supply_read_t r;
    r = supply_reads[i];
    if (!r.in_window || r.index != 0) continue;
    first_total++;
    if (r.local_answer) first_local++;
    if (r.str_at == SupplyNone) begin
      first_missing++;
      continue;
    end
    hist[((r.str_at-r.alloc_at)/10>9)?9 : (r.str_at-r.alloc_at)/10]++;
    if (!r.matched) ignored++;
    else if (!r.catching) not_catching++;
    else if (r.catch_hit) catch_hits++;
    else catch_misses++;
    lookups_at_first += r.lookups;
  end
  tb_info($sformatf(
          "%s supply: %0d first lines requested for streams allocated in the window, %0d answered in the combiner, %0d not back at the end",
          name,
          first_total,
          first_local,
          first_missing
          ));
  for (int k = 0; k < 10; k++)
    tb_info($sformatf(
            "%s supply: allocation to first line %0d to %0d cycles: %0d",
            name,
            10 * k,
            k == 9 ? 999 : 10 * k + 9,
            hist[k]
            ));
  for (int k = 0; k < 7; k++) begin
    tb_info($sformatf(
            "%s supply: first line, %s: %s",
            name,
            steps[k],
            supply_step(
                1'b1, k >= 2 && k <= 5, k, k + 1
            )
            ));
  end
  for (int k = 0; k < 7; k++) begin
    tb_info($sformatf(
            "%s supply: later lines, %s: %s",
            name,
            steps[k],
            supply_step(
                1'b0, k >= 2 && k <= 5, k, k + 1
            )
            ));
  end
  tb_info($sformatf(
          "%s supply: first line at the stream: %0d catch-up hits, %0d misses, %0d not catching, %0d ignored, %0.1f core lookups since allocation on average",
          name,
          catch_hits,
          catch_misses,
          not_catching,
          ignored,
          (first_total > first_missing) ? real'(lookups_at_first) / real'(first_total - first_missing) : 0.0
          ));
  foreach (supply_starts[cause])
    tb_info($sformatf("%s supply: index hits %s: %0d", name, cause, supply_starts[cause]));
  foreach (supply_kills[cause])
    tb_info($sformatf("%s supply: killed, %s: %0d", name, cause, supply_kills[cause]));
  for (int p = 0; p < NumLlcPorts; p++)
    for (int k = 0; k < SlotCauses; k++) slots_total += supply_slot_count[p][k];
  for (int k = 0; k < SlotCauses; k++) begin
    longint unsigned both = 0;
    for (int p = 0; p < NumLlcPorts; p++) both += supply_slot_count[p][k];
    if (both != 0)
      tb_info($sformatf(
              "%s slots: %-32s %6d of %0d (%0.1f%%)",
              name,
              supply_cause_name(
                  slot_cause_e'(k)
              ),
              both,
              slots_total,
              100.0 * real'(both) / real'(slots_total)
              ));
  end
  tb_info($sformatf(
          "%s slots: in cycles with no candidate, stream-cycles idle %0d, empty while reading %0d, empty and not reading %0d, holding addresses %0d",
          name,
          supply_idle_streams[0],
          supply_idle_streams[1],
          supply_idle_streams[2],
          supply_idle_streams[3]
          ));
endtask
