// ============================================================================
// tb_top_spec.svh : Registers, errors, reset and ring-wrap tests
// ============================================================================

// ==========================================================================
// Port monitors
// ==========================================================================

// Set by every test of this file, or by +spec_checks in any test: the rules below are then
// errors
bit              spec_checks;
longint unsigned spec_dup_seen;
longint unsigned spec_demand_seen;

// Requests in flight by in-flight index, and per line
line_addr_t      spec_flight_line                    [inflight_idx_t];
int unsigned     spec_flight_count                   [   line_addr_t];
// Last lookup handshake of every {core, line}
longint unsigned spec_lookup_at                      [         key_t];

// Metadata transactions: last AR and AW handshake per address, and one watched read
longint unsigned spec_ar_at                          [   phys_addr_t];
longint unsigned spec_aw_at                          [   phys_addr_t];
phys_addr_t      spec_watch_addr;
bit              spec_watch_armed;
axi_id_t         spec_watch_id;
bit              spec_watch_open;
longint unsigned spec_watch_ar;
longint unsigned spec_watch_last;
seq_t            spec_watch_seq;
logic            [31:0] spec_watch_tag;

initial if ($test$plusargs("spec_checks")) spec_checks = 1'b1;

always @(posedge clk or negedge rst_ni) begin
  if (!rst_ni) begin
    spec_flight_line.delete();
    spec_flight_count.delete();
    spec_lookup_at.delete();
    spec_watch_open = 1'b0;
  end else begin
    // Fills of this cycle end their flights before the requests of this cycle are judged
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_rsp[p].valid === 1'b1 && spec_flight_line.exists(llc_rsp[p].id)) begin
        line_addr_t line;
        line = spec_flight_line[llc_rsp[p].id];
        spec_flight_line.delete(llc_rsp[p].id);
        spec_flight_count[line]--;
        if (spec_flight_count[line] == 0) spec_flight_count.delete(line);
      end
    end

    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_req[p].valid === 1'b1) begin
        line_addr_t line;
        key_t       key;
        line = llc_req[p].addr;
        key  = make_key(int'(llc_req[p].core), line);

        // A line in flight for any core is filtered
        if (spec_flight_count.exists(line)) begin
          spec_dup_seen++;
          if (spec_checks)
            tb_error($sformatf(
                     "core %0d prefetch of %h while a prefetch of the line is in flight",
                     llc_req[p].core,
                     line
                     ));
        end

        // No request in cycle r for a line its core looked up in cycle r-1 or r-2
        if (spec_lookup_at.exists(key) && spec_lookup_at[key] + 2 >= cycle &&
            spec_lookup_at[key] < cycle) begin
          spec_demand_seen++;
          if (spec_checks)
            tb_error($sformatf(
                     "core %0d prefetch of %h %0d cycles after its lookup",
                     llc_req[p].core,
                     line,
                     cycle - spec_lookup_at[key]
                     ));
        end
        spec_flight_line[llc_req[p].id] = line;
        if (!spec_flight_count.exists(line)) spec_flight_count[line] = 0;
        spec_flight_count[line]++;
      end
    end

    for (int c = 0; c < NumCores; c++) begin
      if (lookup_req[c].valid && lookup_ready[c])
        spec_lookup_at[make_key(c, lookup_req[c].addr)] = cycle;
    end

    // Metadata attributes and ID ranges: index traffic on read IDs 0 to 7 and write IDs 14
    // and 15, history traffic on the others
    if (spec_checks && axi_req.ar_valid === 1'b1 && axi_rsp.ar_ready === 1'b1) begin
      if (axi_req.ar.cache != AxiCacheValue || axi_req.ar.prot != AxiProtValue)
        tb_error($sformatf("AXI AR cache %b prot %b", axi_req.ar.cache, axi_req.ar.prot));
      if (spec_in_table(axi_req.ar.addr) != (axi_req.ar.id < 8))
        tb_error($sformatf("AXI AR %h on read ID %0d", axi_req.ar.addr, axi_req.ar.id));
    end
    if (spec_checks && axi_req.aw_valid === 1'b1 && axi_rsp.aw_ready === 1'b1) begin
      if (axi_req.aw.cache != AxiCacheValue || axi_req.aw.prot != AxiProtValue)
        tb_error($sformatf("AXI AW cache %b prot %b", axi_req.aw.cache, axi_req.aw.prot));
      if (spec_in_table(axi_req.aw.addr) != (axi_req.aw.id >= 14))
        tb_error($sformatf("AXI AW %h on write ID %0d", axi_req.aw.addr, axi_req.aw.id));
    end
    if (spec_checks && axi_req.w_valid === 1'b1 && axi_rsp.w_ready === 1'b1 &&
        axi_req.w.strb !== '1)
      tb_error($sformatf("AXI W strobes %h", axi_req.w.strb));

    // Metadata addresses, and the watched read from AR to its last beat
    if (axi_req.ar_valid === 1'b1 && axi_rsp.ar_ready === 1'b1) begin
      spec_ar_at[axi_req.ar.addr] = cycle;
      if (spec_watch_armed && axi_req.ar.addr == spec_watch_addr) begin
        spec_watch_armed = 1'b0;
        spec_watch_open  = 1'b1;
        spec_watch_id    = axi_req.ar.id;
        spec_watch_ar    = cycle;
      end
    end
    if (axi_req.aw_valid === 1'b1 && axi_rsp.aw_ready === 1'b1) spec_aw_at[axi_req.aw.addr] = cycle;
    if (spec_watch_open && axi_rsp.r_valid === 1'b1 && axi_req.r_ready === 1'b1 &&
        axi_rsp.r.id == spec_watch_id && axi_rsp.r.last) begin
      spec_watch_open = 1'b0;
      spec_watch_last = cycle;
      spec_watch_seq  = cur_seq[ring_owner_of(spec_watch_addr)];
      spec_watch_tag  = axi_rsp.r.data[255:224];
    end
  end
end

// ==========================================================================
// Helpers
// ==========================================================================

function automatic int ring_owner_of(phys_addr_t addr);
  for (int c = 0; c < NumCores; c++) begin
    if (addr >= sh_ring_base[c] && addr < sh_ring_base[c] + phys_addr_t'(ring_lines(c) * 64))
      return c;
  end
  return 0;
endfunction

function automatic bit spec_in_table(phys_addr_t addr);
  return addr >= sh_table_base && addr < sh_table_base + (phys_addr_t'(1) << (sh_table_log2 + 8));
endfunction

function automatic bit spec_seen_since(longint unsigned seen[phys_addr_t], phys_addr_t addr,
                                       longint unsigned since);
  return seen.exists(addr) && seen[addr] >= since;
endfunction

function automatic phys_addr_t spec_ring_end(int core);
  return sh_ring_base[core] + phys_addr_t'(ring_lines(core) * 64) - 1;
endfunction

// APB transfer with byte strobes and protection. It returns the access cycles up to PREADY
// and the cycle of the last one.
task automatic spec_apb_timed(input logic [15:0] addr, input bit write, input logic [31:0] wdata,
                              input logic [3:0] strb, input logic [2:0] prot,
                              output logic [31:0] rdata, output bit slverr,
                              output int unsigned access, output longint unsigned done_at);
  access = 0;
  @(posedge clk);
  apb_req.paddr   <= addr;
  apb_req.pwrite  <= write;
  apb_req.pwdata  <= wdata;
  apb_req.pstrb   <= strb;
  apb_req.pprot   <= prot;
  apb_req.psel    <= 1'b1;
  apb_req.penable <= 1'b0;
  @(posedge clk);
  apb_req.penable <= 1'b1;
  do begin
    @(posedge clk);
    access++;
    if (access > 5000) begin
      tb_error($sformatf("APB access to %h never completed", addr));
      break;
    end
  end while (apb_rsp.pready !== 1'b1);
  done_at = cycle;
  rdata   = apb_rsp.prdata;
  slverr  = apb_rsp.pslverr;
  apb_req.psel    <= 1'b0;
  apb_req.penable <= 1'b0;
endtask

// Every transfer but a held ring-register write takes two access cycles
task automatic spec_apb(input logic [15:0] addr, input bit write, input logic [31:0] wdata,
                        input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                        output bit slverr);
  int unsigned     access;
  longint unsigned done_at;
  spec_apb_timed(addr, write, wdata, strb, prot, rdata, slverr, access, done_at);
  if (access != 2)
    tb_error($sformatf(
             "APB %s of %h took %0d access cycles, expected 2", write ? "write" : "read", addr, access
             ));
endtask

task automatic spec_read(input logic [15:0] addr, output logic [31:0] data);
  bit slverr;
  spec_apb(addr, 1'b0, '0, 4'h0, 3'b000, data, slverr);
  if (slverr) tb_error($sformatf("read of %h answered PSLVERR", addr));
endtask

task automatic spec_write(input logic [15:0] addr, input logic [31:0] data,
                          input logic [3:0] strb);
  logic [31:0] unused;
  bit          slverr;
  spec_apb(addr, 1'b1, data, strb, 3'b000, unused, slverr);
  if (slverr) tb_error($sformatf("write of %h answered PSLVERR", addr));
endtask

task automatic spec_expect(input logic [15:0] addr, input logic [31:0] expected, input string name);
  logic [31:0] data;
  spec_read(addr, data);
  if (data !== expected)
    tb_error($sformatf("%s (%h) reads %h, expected %h", name, addr, data, expected));
endtask

// irq_o by cycle, the last eight cycles
localparam int unsigned IrqKept = 8;
logic spec_irq_at[IrqKept];

always @(posedge clk) spec_irq_at[cycle%IrqKept] = irq;

// A write that changes the interrupt. The register takes the write at the end of the cycle
// the write completes (w), and irq_o follows it one cycle later, so irq_o must hold its old
// value in cycle w+1 and the new one in cycle w+2.
task automatic spec_write_irq(input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit old_irq, input bit new_irq,
                              input string name);
  logic            [31:0] unused;
  bit                     slverr;
  int unsigned            access;
  longint unsigned        done_at;
  spec_apb_timed(addr, 1'b1, data, strb, 3'b000, unused, slverr, access, done_at);
  if (slverr || access != 2)
    tb_error($sformatf("write of %h: PSLVERR %0d after %0d access cycles", addr, slverr, access));
  wait_cycles(3);
  if (spec_irq_at[(done_at+1)%IrqKept] !== old_irq || spec_irq_at[(done_at+2)%IrqKept] !== new_irq)
    tb_error($sformatf(
             "%s: irq_o %b one cycle and %b two cycles after the write, expected %b and %b",
             name,
             spec_irq_at[(done_at+1)%IrqKept],
             spec_irq_at[(done_at+2)%IrqKept],
             old_irq,
             new_irq
             ));
endtask

// Written through the raw port, then read back
task automatic spec_write_expect(input logic [15:0] addr, input logic [31:0] data,
                                 input logic [31:0] expected, input string name);
  spec_write(addr, data, 4'hF);
  spec_expect(addr, expected, name);
endtask

task automatic spec_unmapped(input logic [15:0] addr);
  logic [31:0] data;
  bit          slverr;
  spec_apb(addr, 1'b0, '0, 4'h0, 3'b000, data, slverr);
  if (!slverr || data !== 32'h0)
    tb_error($sformatf("unmapped read of %h: PSLVERR %0d, data %h", addr, slverr, data));
  spec_apb(addr, 1'b1, 32'hFFFF_FFFF, 4'hF, 3'b000, data, slverr);
  if (!slverr) tb_error($sformatf("unmapped write of %h completed without PSLVERR", addr));
endtask

// Polls MAINT_STATUS until done, leaving done set
task automatic spec_maint_wait(input int unsigned limit, output logic [31:0] status);
  int unsigned waited = 0;
  do begin
    wait_cycles(8);
    reg_read(RegMaintStatus, status);
    waited += 12;
  end while (!(status[StDone] && !status[StBusy]) && waited < limit);
  if (!(status[StDone] && !status[StBusy]))
    tb_error($sformatf("maintenance command not done after %0d cycles (status %h)", limit, status));
endtask

task automatic spec_maint_clear();
  reg_write(RegMaintStatus, 32'h1 << StDone);
  sh_maint_busy = 1'b0;
endtask

// Error log against its expected kind, core and source
task automatic spec_err_expect(input string name, input int unsigned kind, input int core,
                               input int unsigned source, input bit overflow);
  logic [31:0] value;
  reg_read(RegErrStatus, value);
  if (!value[0] || value[1] != overflow || value[6:4] != 3'(kind) || value[11:8] != 4'(core) ||
      value[13:12] != 2'(source))
    tb_error($sformatf(
             "%s: ERR_STATUS %h, expected valid, overflow %0d, kind %0d, core %0d, source %0d",
             name,
             value,
             overflow,
             kind,
             core,
             source
             ));
endtask

task automatic spec_rec_expect(input string name, input int core, input bit enabled);
  logic [31:0] ctrl;
  logic [31:0] status;
  reg_read(core_reg(core, CoreCtrl), ctrl);
  reg_read(core_reg(core, CoreStatus), status);
  if (ctrl[8] != enabled || status[0] == enabled)
    tb_error($sformatf(
             "%s: core %0d has rec_enable %0d and rec_error %0d, expected recording %s",
             name,
             core,
             ctrl[8],
             status[0],
             enabled ? "on" : "off by an error"
             ));
endtask

// Records fill the core's open line to its end, so the next record starts a line
task automatic spec_pad_line(input int core, input asid_t asid, input vmid_t vmid);
  int unsigned pad = (SlotsPerLine - cur_slot[core]) % SlotsPerLine;
  for (int i = 0; i < pad; i++) push_op(core, OpRetire, fresh_line(), asid, vmid, 1'b0, 1);
  wait_core_idle(core, 5000);
endtask

// A chain whose head goes to its in-memory bucket as the victim of ten same-set fillers
localparam int unsigned SpecFillers = 10;

function automatic void spec_head_lines(output line_addr_t chain[$], output line_addr_t fillers[$]);
  int unsigned sets = Cfg.IndexEntries / IndexWays;
  int unsigned set = $urandom % sets;
  chain.delete();
  fillers.delete();
  chain.push_back(line_in_set(17, set, 0));
  for (int i = 1; i < 12; i++) chain.push_back(mix_line(17, $urandom, i));
  for (int i = 0; i < SpecFillers; i++) fillers.push_back(line_in_set(18, set, i));
endfunction

task automatic spec_record_head(input int recorder, input int filler_core, input asid_t asid,
                                input vmid_t vmid, input line_addr_t chain[$],
                                input line_addr_t fillers[$]);
  foreach (chain[i]) push_op(recorder, OpRetire, chain[i], asid, vmid, 1'b0, 2);
  wait_core_idle(recorder, 5000);
  foreach (fillers[i]) push_op(filler_core, OpRetire, fillers[i], asid, vmid, 1'b0, 60);
  wait_idle(40_000);
  wait_cycles(300);
endtask

// In-memory table before a flush, and the image the walk must leave
axi_data_t spec_table_before[int unsigned];

function automatic void spec_table_snapshot();
  int unsigned beats = (1 << sh_table_log2) * IndexWays;
  spec_table_before.delete();
  for (int unsigned i = 0; i < beats; i++)
    spec_table_before[i] = axi_read_beat(beat_addr_t'((sh_table_base >> 5) + i));
endfunction

// Matching valid entries become zero, every other beat and every bucket without a match
// stays, and the bucket skipped (a failed walk read) stays whole
function automatic void spec_table_check(int unsigned op, asid_t asid, vmid_t vmid,
                                         longint unsigned since, phys_addr_t skipped);
  int unsigned buckets = 1 << sh_table_log2;
  int unsigned wrong = 0;
  int unsigned written = 0;
  int unsigned cleared = 0;
  for (int unsigned b = 0; b < buckets; b++) begin
    phys_addr_t base = sh_table_base + phys_addr_t'(b * 256);
    bit         matched = 1'b0;
    for (int unsigned w = 0; w < IndexWays; w++) begin
      idx_mem_entry_t entry;
      axi_data_t      expected;
      entry    = idx_mem_entry_t'(spec_table_before[b*IndexWays+w]);
      expected = spec_table_before[b*IndexWays+w];
      if (entry.valid && flush_matches(op, asid, vmid, entry.asid, entry.vmid) && base != skipped)
      begin
        expected = '0;
        matched  = 1'b1;
        cleared++;
      end
      if (axi_read_beat(beat_addr_t'((base >> 5) + w)) !== expected) wrong++;
    end
    if (!matched && base != skipped && spec_seen_since(spec_aw_at, base, since)) written++;
  end
  tb_info($sformatf("table image: %0d entries to clear, %0d beats wrong, %0d unmatched buckets written",
                    cleared, wrong, written));
  if (wrong != 0) tb_error($sformatf("%0d table beats differ from the flushed image", wrong));
  if (written != 0) tb_error($sformatf("%0d buckets without a matching entry were written", written));
endfunction

function automatic logic [255:0] spec_bucket_beat(phys_addr_t bucket, int way);
  return axi_read_beat(beat_addr_t'((bucket >> 5) + way));
endfunction

// ==========================================================================
// Registers and APB responses
// ==========================================================================

task automatic test_spec_registers();
  logic [31:0] value;
  logic [31:0] status;
  bit          slverr;
  int unsigned table_min = $clog2(Cfg.IndexEntries / 8);
  spec_checks = 1'b1;

  // Reset values not covered by the smoke test
  spec_expect(RegTableBaseLo, 32'h0, "TABLE_BASE_LO");
  spec_expect(RegTableBaseHi, 32'h0, "TABLE_BASE_HI");
  spec_expect(RegMaintCmd, 32'h0, "MAINT_CMD");
  spec_expect(RegMaintArg, 32'h0, "MAINT_ARG");
  spec_expect(RegErrStatus, 32'h0, "ERR_STATUS");
  spec_expect(RegErrAddrLo, 32'h0, "ERR_ADDR_LO");
  spec_expect(RegErrAddrHi, 32'h0, "ERR_ADDR_HI");
  spec_expect(RegIrqStatus, 32'h0, "IRQ_STATUS");
  for (int i = 0; i < GlobalCounters; i++) spec_expect(RegUpdSampled + 16'(4 * i), 32'h0, "global counter");
  for (int c = 0; c < NumCores; c++) begin
    spec_expect(core_reg(c, CoreCtrl), 32'h0, "CORE_CTRL");
    spec_expect(core_reg(c, CoreRingBaseLo), 32'h0, "RING_BASE_LO");
    spec_expect(core_reg(c, CoreRingBaseHi), 32'h0, "RING_BASE_HI");
    spec_expect(core_reg(c, CoreRingSize), 32'd10, "RING_SIZE");
    // Throttle fields show THROTTLE's pinned reset values, lookahead 8 and 1/4
    spec_expect(core_reg(c, CoreStatus), (32'd2 << 12) | (32'd8 << 4), "CORE_STATUS");
    for (int i = 0; i < CoreCounters; i++)
      spec_expect(core_reg(c, CntRecords + 16'(4 * i)), 32'h0, "core counter");
  end

  // Field masks of the read-write registers
  spec_write_expect(RegTableBaseLo, 32'hFFFF_FFFF, 32'hFFFF_F000, "TABLE_BASE_LO");
  spec_write_expect(RegTableBaseHi, 32'hFFFF_FFFF, 32'h0000_3FFF, "TABLE_BASE_HI");
  spec_write_expect(RegThrLimits, 32'hFFFF_FFFF, 32'h000F_0F0F, "THR_LIMITS");
  spec_write_expect(RegIrqEnable, 32'hFFFF_FFFF, 32'h0000_0003, "IRQ_ENABLE");
  spec_write_expect(RegCtrl, 32'hFFFF_FFFF, 32'h0000_0001, "CTRL");
  spec_write_expect(RegMaintArg, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "MAINT_ARG");
  spec_write_expect(core_reg(1, CoreRingBaseLo), 32'hFFFF_FFFF, 32'hFFFF_F000, "RING_BASE_LO");
  spec_write_expect(core_reg(1, CoreRingBaseHi), 32'hFFFF_FFFF, 32'h0000_3FFF, "RING_BASE_HI");

  // Clamps: a mode of 3 is stored as 0, sizes and lookahead are held in range
  spec_write_expect(core_reg(1, CoreCtrl), 32'hFFFF_FFFF, 32'h0000_0110, "CORE_CTRL mode 3");
  spec_write_expect(core_reg(1, CoreCtrl), 32'h0000_0002, 32'h0000_0002, "CORE_CTRL mode 2");
  spec_write_expect(core_reg(1, CoreCtrl), 32'h0, 32'h0, "CORE_CTRL");
  spec_write_expect(RegTableSize, 32'h0, 32'(table_min), "TABLE_SIZE below range");
  spec_write_expect(RegTableSize, 32'h1F, 32'd24, "TABLE_SIZE above range");
  spec_write_expect(RegTableSize, 32'(table_min + 3), 32'(table_min + 3), "TABLE_SIZE");
  spec_write_expect(core_reg(2, CoreRingSize), 32'h0, 32'd6, "RING_SIZE below range");
  spec_write_expect(core_reg(2, CoreRingSize), 32'h1F, 32'd24, "RING_SIZE above range");
  spec_write_expect(core_reg(2, CoreRingSize), 32'd7, 32'd7, "RING_SIZE");
  spec_write_expect(RegThrottle, 32'hFFFF_FFFF, 32'h0F07_1101, "THROTTLE lookahead above range");
  spec_write_expect(RegThrottle, 32'h0000_0001, 32'h0000_0011, "THROTTLE lookahead 0");

  // Pinned throttle values take effect at once
  spec_write(RegThrottle, 32'h1 | (32'd5 << 4) | (32'h1 << 12) | (32'd3 << 16) | (32'd4 << 24),
             4'hF);
  wait_cycles(4);
  for (int c = 0; c < NumCores; c++) begin
    spec_read(core_reg(c, CoreStatus), value);
    if (value[8:4] != 5'd5 || value[14:12] != 3'd3)
      tb_error($sformatf(
               "core %0d: CORE_STATUS %h after pinning lookahead 5 and exponent 3", c, value));
  end

  // Byte strobes on a read-write register, and a write with no strobe
  spec_write(RegMaintArg, 32'h1122_3344, 4'hF);
  spec_write(RegMaintArg, 32'hAABB_CCDD, 4'h5);
  spec_expect(RegMaintArg, 32'h11BB_33DD, "MAINT_ARG after a strobe 0101 write");
  spec_write(RegMaintArg, 32'h0, 4'h0);
  spec_expect(RegMaintArg, 32'h11BB_33DD, "MAINT_ARG after a write without strobes");
  spec_write(RegTableBaseLo, 32'hAB00_0000, 4'h8);
  spec_expect(RegTableBaseLo, 32'hABFF_F000, "TABLE_BASE_LO after a strobe 1000 write");

  // Address bits [1:0] and PPROT are ignored
  spec_apb(RegId | 16'h3, 1'b0, '0, 4'h0, 3'b111, value, slverr);
  if (slverr || value != IdValue)
    tb_error($sformatf("read of ID at offset 3 with PPROT 7: PSLVERR %0d, data %h", slverr, value));
  spec_write(RegCtrl | 16'h2, 32'h0, 4'hF);
  spec_expect(RegCtrl, 32'h0, "CTRL written at offset 2");

  // Read-only registers and fields ignore writes without an error
  spec_write_expect(RegBuild, 32'hFFFF_FFFF,
                    {3'b0, 5'($clog2(Cfg.IndexEntries)), 8'(Cfg.PbufLines), 8'(Cfg.NumStreams),
                     8'(NumCores)}, "BUILD");
  spec_write_expect(RegErrAddrLo, 32'hFFFF_FFFF, 32'h0, "ERR_ADDR_LO");
  spec_write_expect(RegErrAddrHi, 32'hFFFF_FFFF, 32'h0, "ERR_ADDR_HI");
  spec_write_expect(RegErrStatus, 32'hFFFF_FFFF, 32'h0, "ERR_STATUS");
  spec_write_expect(RegUpdSampled, 32'hFFFF_FFFF, 32'h0, "UPD_SAMPLED");
  spec_write_expect(RegStrayOrError, 32'hFFFF_FFFF, 32'h0, "STRAY_OR_ERROR");
  spec_write_expect(RegMarksDropped, 32'hFFFF_FFFF, 32'h0, "MARKS_DROPPED");
  spec_write_expect(core_reg(0, CntRecords), 32'hFFFF_FFFF, 32'h0, "RECORDS");
  spec_write_expect(core_reg(0, CntFiltDemand), 32'hFFFF_FFFF, 32'h0, "FILT_DEMAND");
  spec_write(core_reg(0, CoreStatus), 32'hFFFF_FFFF, 4'hF);
  spec_read(core_reg(0, CoreStatus), value);
  if (value[0] || value[16]) tb_error($sformatf("CORE_STATUS written to %h", value));
  spec_write_expect(RegMaintStatus, 32'hFFFF_FFFF, 32'h0, "MAINT_STATUS");

  // Unmapped: cores at or above NumCores, per-core holes, and from 0x2000 up
  spec_unmapped(core_reg(NumCores, 16'h00));
  spec_unmapped(core_reg(NumCores, CntRecords));
  spec_unmapped(core_reg(NumCores, CoreRingSize));
  spec_unmapped(core_reg(0, 16'h14));
  spec_unmapped(core_reg(0, 16'h20));
  spec_unmapped(core_reg(0, 16'h3C));
  spec_unmapped(core_reg(NumCores - 1, 16'h90));
  spec_unmapped(core_reg(NumCores - 1, 16'hFC));
  spec_unmapped(RegMarksDropped + 16'h4);
  spec_unmapped(16'h2000 | RegCtrl);
  spec_unmapped(16'h2000 | RegMaintCmd);
  spec_unmapped(16'h3000 | RegThrottle);
  spec_unmapped(16'hFFFC);

  // None of them reached a mapped register
  spec_expect(RegCtrl, 32'h0, "CTRL after unmapped writes");
  spec_expect(RegMaintStatus, 32'h0, "MAINT_STATUS after unmapped writes");
  spec_expect(RegThrottle, 32'h1 | (32'd5 << 4) | (32'h1 << 12) | (32'd3 << 16) | (32'd4 << 24),
              "THROTTLE after unmapped writes");
  for (int c = 0; c < NumCores; c++) begin
    spec_expect(core_reg(c, CoreCtrl), 32'h0, "CORE_CTRL after unmapped writes");
    spec_expect(core_reg(c, CoreRingSize), c == 2 ? 32'd7 : 32'd10,
                "RING_SIZE after unmapped writes");
  end

  // Commands that are ignored or rejected
  spec_write(RegMaintCmd, 32'h0, 4'hF);
  spec_expect(RegMaintStatus, 32'h0, "MAINT_STATUS after op 0");
  spec_expect(RegMaintCmd, 32'h0, "MAINT_CMD read back");
  spec_write(RegMaintCmd, 32'h6, 4'hF);
  spec_expect(RegMaintStatus, 32'h1 << StRejected, "MAINT_STATUS after op 6");
  spec_write(RegMaintStatus, 32'h1 << StRejected, 4'h0);
  spec_expect(RegMaintStatus, 32'h1 << StRejected, "MAINT_STATUS after a W1C without strobes");
  spec_write(RegMaintStatus, 32'h1 << StRejected, 4'h1);
  spec_expect(RegMaintStatus, 32'h0, "MAINT_STATUS after clearing rejected");
  spec_write(RegMaintCmd, 32'h7, 4'hF);
  spec_expect(RegMaintStatus, 32'h1 << StRejected, "MAINT_STATUS after op 7");
  spec_write(RegMaintStatus, 32'h1 << StRejected, 4'hF);
  if (NumCores < MaxCores) begin
    spec_write(RegMaintCmd, 32'(OpDrain) | (32'(NumCores) << 8), 4'hF);
    spec_expect(RegMaintStatus, 32'h1 << StRejected, "MAINT_STATUS after a drain of core NumCores");
    spec_write(RegMaintStatus, 32'h1 << StRejected, 4'hF);
  end

  // A command while another runs is rejected and has no effect
  init_block(2'd1, 8, 0, 8, 4);
  reg_write(RegIrqEnable, 32'h0);
  reg_write(RegIrqStatus, 32'h3);
  wait_cycles(2);
  reg_write(RegMaintCmd, 32'(OpInvAll));
  spec_write(RegMaintCmd, 32'(OpDrain) | (32'd1 << 8), 4'hF);
  spec_read(RegMaintStatus, status);
  if (!status[StBusy])
    tb_error($sformatf("case not reached: invalidate-all done before the second command (%h)",
                       status));
  if (!status[StRejected])
    tb_error($sformatf("MAINT_STATUS %h, a drain written while busy was not rejected", status));
  spec_maint_wait(200_000, status);
  model_inv_all_done();
  if (status[StRejected] != 1'b1 || status[31:16] != 16'h0 || !status[StInitDone])
    tb_error($sformatf("MAINT_STATUS %h after the invalidate-all", status));
  spec_read(core_reg(1, CoreStatus), value);
  if (value[16]) tb_error("the rejected drain of core 1 took effect");

  // Interrupt: status without its enable, then enable, strobes and clear
  spec_read(RegIrqStatus, value);
  if (value != 32'h2) tb_error($sformatf("IRQ_STATUS %h after the invalidate-all", value));
  if (irq !== 1'b0) tb_error("irq_o high with maint_done not enabled");
  spec_write_irq(RegIrqEnable, 32'h2, 4'hF, 1'b0, 1'b1, "maint_done enabled and set");
  spec_write_irq(RegIrqStatus, 32'h2, 4'h0, 1'b1, 1'b1, "W1C of maint_done without strobes");
  spec_write(RegMaintStatus, 32'hFFFF_FFFF, 4'hF);
  spec_expect(RegMaintStatus, 32'h1 << StInitDone, "MAINT_STATUS after W1C of every bit");
  if (irq !== 1'b1) tb_error("irq_o fell after a W1C of MAINT_STATUS");
  spec_write_irq(RegIrqStatus, 32'h2, 4'h1, 1'b1, 1'b0, "W1C of maint_done");
  spec_expect(RegIrqStatus, 32'h0, "IRQ_STATUS after W1C");
  sh_maint_busy = 1'b0;

  // Counters ignore writes while counting
  for (int i = 0; i < 12; i++) push_op(0, OpRetire, fresh_line(), 16'h1, 16'h1, 1'b0, 1);
  wait_idle(4000);
  wait_cycles(50);
  spec_write(core_reg(0, CntRecords), 32'h0, 4'hF);
  spec_expect(core_reg(0, CntRecords), 32'd12, "RECORDS after a write");

  // Invalidate-all discards the open line but keeps the duplicate filter and the sequence
  // counter, so the line is filled again from slot 0 under the same number
  begin
    line_addr_t  kept[$];
    logic [31:0] dups_before;
    new_chain(kept, 5);
    foreach (kept[i]) push_op(0, OpRetire, kept[i], 16'h1, 16'h1, 1'b0, 1);
    wait_idle(4000);
    wait_cycles(50);
    reg_read(core_reg(0, CntDuplicates), dups_before);
    invalidate_all();
    push_op(0, OpRetire, kept[4], 16'h1, 16'h1, 1'b0, 1);
    for (int i = 0; i < SlotsPerLine; i++) push_op(0, OpRetire, fresh_line(), 16'h1, 16'h1, 1'b0, 1);
    wait_idle(4000);
    wait_cycles(300);
    spec_expect(core_reg(0, CntDuplicates), dups_before + 1,
                "DUPLICATES after a repeat across an invalidate-all");
  end
  check_history_rings();
endtask

// ==========================================================================
// Metadata errors
// ==========================================================================

// A bucket fill fails: nothing is installed, only the filling core stops recording, and a
// second error of another core sets overflow. Both cores then record again after re-enable.
task automatic test_spec_err_fill();
  localparam int Filler = 2;
  localparam int Writer = 3;
  line_addr_t             chain       [$];
  line_addr_t             fillers     [$];
  line_addr_t             old_lines   [$];
  line_addr_t             new_lines   [$];
  phys_addr_t             bucket;
  longint unsigned        start;
  logic            [31:0] errors_before;
  logic            [31:0] started_before;
  logic            [31:0] killed_before;
  logic            [31:0] value;
  err_range_t             range;
  spec_checks = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  reg_write(RegIrqEnable, 32'h1);
  spec_head_lines(chain, fillers);
  spec_record_head(1, 1, 16'h21, 16'h21, chain, fillers);
  bucket = bucket_addr(chain[0]);
  if (!table_holds(chain[0]))
    tb_error($sformatf("case not reached: head %h not in its in-memory bucket", chain[0]));
  reg_read(RegStrayOrError, errors_before);

  // The fill of a recording core fails
  range.lo       = bucket;
  range.hi       = bucket + 255;
  range.resp     = AxiRespSlvErr;
  range.on_read  = 1'b1;
  range.on_write = 1'b0;
  err_ranges.push_back(range);
  reg_read(core_reg(Filler, CntStarted), started_before);
  start = cycle;
  push_op(Filler, OpLookup, chain[0], 16'h21, 16'h21, 1'b0, 0);
  wait_cycles(600);
  wait_idle(5000);
  if (!spec_seen_since(spec_ar_at, bucket, start))
    tb_error($sformatf("case not reached: no fill of bucket %h after the trigger", bucket));
  spec_err_expect("bucket read error", 4, Filler, 1, 1'b0);
  reg_read(RegErrAddrLo, value);
  if ((value & ~32'hFF) != bucket[31:0])
    tb_error($sformatf("ERR_ADDR_LO %h, expected an address in bucket %h", value, bucket));
  reg_expect(RegErrAddrHi, 32'(bucket[45:32]), "ERR_ADDR_HI");
  spec_rec_expect("bucket read error", Filler, 1'b0);
  for (int c = 0; c < NumCores; c++) if (c != Filler) spec_rec_expect("bucket read error", c, 1'b1);
  sh_rec_enable[Filler] = 1'b0;
  if (irq !== 1'b1) tb_error("irq_o low after a bucket read error");
  reg_expect(RegStrayOrError, errors_before + 1, "STRAY_OR_ERROR after one failed fill");
  reg_expect(core_reg(Filler, CntStarted), started_before, "STARTED of the filling core");
  if (requested_since(Filler, chain[1], start))
    tb_error("a stream started from the failed fill");
  if (!table_holds(chain[0])) tb_error("the failed fill changed the in-memory bucket");

  // Nothing was installed: a trigger of the core, which no longer records, misses the index
  err_ranges.delete();
  start = cycle;
  push_op(Filler, OpLookup, chain[0], 16'h21, 16'h21, 1'b0, 0);
  wait_cycles(300);
  if (requested_since(Filler, chain[1], start))
    tb_error("the head of the failed fill hit the on-chip index");
  if (spec_seen_since(spec_ar_at, bucket, start))
    tb_error("a core whose recording is off filled from the table");

  // A history write error of another core while the first is logged
  spec_fail_line(Writer, old_lines);
  spec_err_expect("second error", 4, Filler, 1, 1'b1);
  spec_rec_expect("history write error", Writer, 1'b0);
  for (int c = 0; c < NumCores; c++) begin
    if (c != Writer && c != Filler) spec_rec_expect("history write error", c, 1'b1);
  end
  reg_expect(RegStrayOrError, errors_before + 2, "STRAY_OR_ERROR after two failed transactions");

  // Clear the log, then re-enable both cores
  reg_write(RegErrStatus, 32'h3);
  reg_write(RegIrqStatus, 32'h1);
  wait_cycles(2);
  reg_read(RegErrStatus, value);
  if (value[1:0] != 2'b00) tb_error($sformatf("ERR_STATUS %h after W1C of valid and overflow", value));

  // kind, core and source keep the first logged error
  if (value[6:4] != 3'd4 || value[11:8] != 4'(Filler) || value[13:12] != 2'd1)
    tb_error($sformatf("ERR_STATUS %h lost its log when valid and overflow were cleared", value));
  if (irq !== 1'b0) tb_error("irq_o high after the error status was cleared");
  reg_write(core_reg(Filler, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
  reg_write(core_reg(Writer, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
  spec_rec_expect("re-enable", Filler, 1'b1);
  spec_rec_expect("re-enable", Writer, 1'b1);

  // The failed line is stale after re-enable: only the stored successors of its records issue
  reg_read(core_reg(0, CntKilled), killed_before);
  u_score.watch_core = 0;
  u_score.watch_allowed.delete();
  u_score.watch_allowed[old_lines[1]] = 1'b1;
  u_score.watch_allowed[old_lines[2]] = 1'b1;
  start = cycle;
  push_op(0, OpLookup, old_lines[0], 16'h22, 16'h22, 1'b0, 0);
  push_op(0, OpLookup, old_lines[1], 16'h22, 16'h22, 1'b1, 20);
  push_op(0, OpLookup, old_lines[2], 16'h22, 16'h22, 1'b1, 20);
  wait_core_idle(0, 5000);
  wait_cycles(300);
  u_score.watch_core = -1;
  if (!requested_since(0, old_lines[1], start))
    tb_error("case not reached: the trigger on the failed line did not hit the index");
  reg_read(core_reg(0, CntKilled), value);
  if (value != killed_before + 1)
    tb_error($sformatf("KILLED[0] rose by %0d on a pointer into the failed line",
                       value - killed_before));

  // Both cores record again, and a stream follows the new history of the failed ring
  new_chain(new_lines, 30);
  foreach (new_lines[i]) push_op(Writer, OpRetire, new_lines[i], 16'h23, 16'h23, 1'b0, 2);
  wait_core_idle(Writer, 5000);
  for (int i = 0; i < 14; i++) push_op(Filler, OpRetire, fresh_line(), 16'h23, 16'h23, 1'b0, 2);
  wait_idle(5000);
  wait_cycles(200);
  replay_check(1, new_lines, 16'h23, 16'h23);
  ring_check_off[Writer] = 1'b1;
  check_history_rings();
  u_score.check_table(NumCores);
endtask

// One history line of the core fails its write
task automatic spec_fail_line(input int core, output line_addr_t lines[$]);
  err_range_t range;
  spec_pad_line(core, 16'h22, 16'h22);
  wait_cycles(250);
  wait_idle(5000);
  range.lo       = sh_ring_base[core];
  range.hi       = spec_ring_end(core);
  range.resp     = AxiRespDecErr;
  range.on_read  = 1'b0;
  range.on_write = 1'b1;
  err_ranges.push_back(range);
  new_chain(lines, SlotsPerLine);
  foreach (lines[i]) push_op(core, OpRetire, lines[i], 16'h22, 16'h22, 1'b0, 2);
  wait_idle(5000);
  wait_cycles(300);
  sh_rec_enable[core] = 1'b0;
  err_ranges.delete();
endtask

// A victim write-back fails: the bucket stays as memory holds it, logged against the victim's
// recorder
task automatic test_spec_err_victim();
  line_addr_t             chain         [$];
  line_addr_t             fillers       [$];
  phys_addr_t             bucket;
  longint unsigned        start;
  logic            [31:0] errors_before;
  logic            [31:0] value;
  logic            [31:0] written_before;
  err_range_t             range;
  bit                     changed = 1'b0;
  spec_checks = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  reg_write(RegIrqEnable, 32'h1);
  reg_read(RegStrayOrError, errors_before);
  reg_read(RegVictimsWr, written_before);

  // The head's bucket refuses writes before the head is evicted
  spec_head_lines(chain, fillers);
  bucket         = bucket_addr(chain[0]);
  range.lo       = bucket;
  range.hi       = bucket + 255;
  range.resp     = AxiRespSlvErr;
  range.on_read  = 1'b0;
  range.on_write = 1'b1;
  err_ranges.push_back(range);
  start = cycle;
  spec_record_head(1, 2, 16'h24, 16'h24, chain, fillers);
  if (!spec_seen_since(spec_aw_at, bucket, start))
    tb_error($sformatf("case not reached: no write-back to bucket %h", bucket));
  for (int w = 0; w < IndexWays; w++) if (spec_bucket_beat(bucket, w) !== '0) changed = 1'b1;
  if (changed) tb_error($sformatf("bucket %h changed by a failed write-back", bucket));
  spec_err_expect("bucket write error", 6, 1, 2, 1'b0);
  reg_read(RegErrAddrLo, value);
  if ((value & ~32'hFF) != bucket[31:0])
    tb_error($sformatf("ERR_ADDR_LO %h, expected an address in bucket %h", value, bucket));
  if (irq !== 1'b1) tb_error("irq_o low after a bucket write error");
  reg_expect(RegStrayOrError, errors_before + 1, "STRAY_OR_ERROR after one failed write-back");
  reg_read(RegVictimsWr, value);
  tb_info($sformatf("bucket write error: VICTIMS_WRITTEN +%0d", value - written_before));
  spec_rec_expect("bucket write error", 0, 1'b1);
  spec_rec_expect("bucket write error", 3, 1'b1);
  for (int c = 1; c < 3; c++) begin
    reg_read(core_reg(c, CoreCtrl), value);
    tb_info($sformatf("bucket write error: core %0d rec_enable %0d", c, value[8]));
    sh_rec_enable[c] = value[8];
  end
  err_ranges.delete();
  check_history_rings();
endtask

// A table-walk read or write fails: that bucket is kept, the walk goes on, no core stops
// recording, and walk_failed is set with done until the next command starts
task automatic test_spec_err_walk(input bit on_write);
  phys_addr_t             failed;
  logic            [255:0] kept         [IndexWays];
  logic            [31:0] status;
  logic            [31:0] value;
  logic            [31:0] errors_before;
  logic            [31:0] dropped_before;
  logic            [31:0] started_before;
  longint unsigned        start;
  longint unsigned        walk_reads;
  err_range_t             range;
  int                     late_core;
  int unsigned            waited = 0;
  spec_checks = 1'b1;
  flush_setup(OpFlushAsid, 16'h0007, 16'h0000);
  reg_write(RegIrqEnable, 32'h1);
  failed = bucket_addr(table_chain[0][0]);
  for (int w = 0; w < IndexWays; w++) kept[w] = spec_bucket_beat(failed, w);
  reg_read(RegStrayOrError, errors_before);
  reg_read(RegFillsDropped, dropped_before);
  late_core = prober_of(1);
  reg_read(core_reg(late_core, CntStarted), started_before);

  range.lo       = failed;
  range.hi       = failed + 255;
  range.resp     = AxiRespSlvErr;
  range.on_read  = !on_write;
  range.on_write = on_write;
  err_ranges.push_back(range);
  spec_table_snapshot();
  start = cycle;
  flush_command(OpFlushAsid, 16'h0007, 16'h0000);

  // A fill requested once the walk has read some buckets is dropped
  do begin
    @(posedge clk);
    waited++;
    walk_reads = 0;
    foreach (spec_ar_at[addr]) begin
      if (addr >= sh_table_base && addr < sh_table_base + (phys_addr_t'(1) << (sh_table_log2 + 8)) &&
          spec_ar_at[addr] >= start)
        walk_reads++;
    end
  end while (walk_reads < 4 && waited < 5000);
  push_op(late_core, OpLookup, table_chain[1][0], class_asid[1], class_vmid[1], 1'b0, 0);
  spec_maint_wait(200_000, status);
  if (!status[4])
    tb_error($sformatf("MAINT_STATUS %h, walk_failed clear after a failed walk transaction",
                       status));
  wait_cycles(20);
  spec_err_expect("walk error", on_write ? 6 : 4, 0, 3, 1'b0);
  for (int c = 0; c < NumCores; c++) spec_rec_expect("walk error", c, 1'b1);
  reg_expect(RegStrayOrError, errors_before + 1, "STRAY_OR_ERROR after one failed walk transaction");
  for (int w = 0; w < IndexWays; w++) begin
    if (spec_bucket_beat(failed, w) !== kept[w])
      tb_error($sformatf("bucket %h way %0d changed although its walk failed", failed, w));
  end
  if (on_write && !spec_seen_since(spec_aw_at, failed, start))
    tb_error($sformatf("case not reached: no walk write of bucket %h", failed));
  if (!on_write && spec_seen_since(spec_aw_at, failed, start))
    tb_error($sformatf("bucket %h written although its walk read failed", failed));
  spec_table_check(OpFlushAsid, 16'h0007, 16'h0000, start, failed);
  if (table_holds(table_chain[2][0]))
    tb_error("the walk stopped at the failed bucket: class 2 head still in the table");
  reg_read(RegFillsDropped, value);
  if (value != dropped_before + 1)
    tb_error($sformatf("FILLS_DROPPED rose by %0d for one fill requested during the walk",
                       value - dropped_before));
  reg_expect(core_reg(late_core, CntStarted), started_before,
             "STARTED of the core whose fill met the walk");

  // The next command clears walk_failed when it starts, and finishes the flush
  err_ranges.delete();
  reg_write(RegErrStatus, 32'h3);
  reg_write(RegIrqStatus, 32'h1);
  spec_maint_clear();
  spec_table_snapshot();
  start = cycle;
  flush_command(OpFlushAsid, 16'h0007, 16'h0000);
  reg_read(RegMaintStatus, status);
  if (status[4]) tb_error($sformatf("MAINT_STATUS %h, walk_failed kept by the next command", status));
  spec_maint_wait(200_000, status);
  if (status[4]) tb_error($sformatf("MAINT_STATUS %h, walk_failed after a clean walk", status));
  spec_table_check(OpFlushAsid, 16'h0007, 16'h0000, start, '1);
  spec_maint_clear();
  flush_probe(OpFlushAsid, 16'h0007, 16'h0000);
  check_history_rings();
endtask

// ==========================================================================
// Ring wrap
// ==========================================================================

// A stream whose pointer the ring has overwritten issues its stored successors only, also when
// the demand confirms them, and is killed. With torn set the pointer's line is read from
// memory while the ring wraps past it, so only the window check at the last beat finds it stale.
task automatic test_spec_wrap(input bit torn);
  int                     recorder = torn ? 2 : 0;
  int                     follower = torn ? 3 : 1;
  line_addr_t             chain         [$];
  logic            [31:0] killed_before;
  logic            [31:0] value;
  longint unsigned        start;
  seq_t                   seq;
  int unsigned            waited = 0;
  string                  name = torn ? "torn read" : "ring wrap";
  spec_checks = 1'b1;
  init_block(2'd1, 6, 0, 8, 0);
  new_chain(chain, 24);
  spec_pad_line(recorder, 16'h26, 16'h26);
  foreach (chain[i]) push_op(recorder, OpRetire, chain[i], 16'h26, 16'h26, 1'b0, 1);
  for (int i = 0; i < SlotsPerLine; i++)
    push_op(recorder, OpRetire, fresh_line(), 16'h26, 16'h26, 1'b0, 1);
  wait_idle(20_000);
  wait_cycles(200);
  seq = last_rec[chain[0]].seq;

  if (torn) begin
    // The pointer's line answers after the ring has wrapped past it
    spec_watch_addr          = ring_addr(recorder, seq);
    spec_watch_armed         = 1'b1;
    u_axi_mem.script_lo      = spec_watch_addr;
    u_axi_mem.script_hi      = spec_watch_addr + 63;
    u_axi_mem.read_script.delete();
    u_axi_mem.read_script.push_back('{latency: 2500, resp: AxiRespOkay});
  end else begin
    for (int i = 0; i < 64 * SlotsPerLine + 40; i++)
      push_op(recorder, OpRetire, mix_line(19, $urandom, i), 16'h26, 16'h26, 1'b0, 1);
    wait_idle(20_000);
    wait_cycles(200);
  end

  reg_read(core_reg(follower, CntKilled), killed_before);
  u_score.watch_core = follower;
  u_score.watch_allowed.delete();
  u_score.watch_allowed[chain[1]] = 1'b1;
  u_score.watch_allowed[chain[2]] = 1'b1;
  start = cycle;
  push_op(follower, OpLookup, chain[0], 16'h26, 16'h26, 1'b0, 0);
  push_op(follower, OpLookup, chain[1], 16'h26, 16'h26, 1'b1, 20);
  push_op(follower, OpLookup, chain[2], 16'h26, 16'h26, 1'b1, 20);
  if (torn) begin
    while (spec_watch_armed && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (spec_watch_armed)
      tb_error($sformatf("case not reached: no read of ring line %h", spec_watch_addr));

    // AW is held until the read's last beat, so the line keeps its tag and only the window
    // check can find it stale
    axi_aw_ready_pct = 0;
    for (int i = 0; i < 68 * SlotsPerLine; i++)
      push_op(recorder, OpRetire, mix_line(19, $urandom, i), 16'h26, 16'h26, 1'b0, 1);
    waited = 0;
    while (!spec_watch_armed && spec_watch_open && waited < 10_000) begin
      @(posedge clk);
      waited++;
    end
    axi_aw_ready_pct = 70;
  end
  wait_idle(20_000);
  wait_cycles(300);
  u_score.watch_core = -1;

  if (torn) begin
    tb_info($sformatf(
            "%s: line %0d read from cycle %0d to %0d, sequence %0d at the last beat, tag %h",
            name,
            seq,
            spec_watch_ar,
            spec_watch_last,
            spec_watch_seq,
            spec_watch_tag
            ));
    if (spec_watch_open || spec_watch_last == 0)
      tb_error(
          $sformatf("case not reached: the read of line %0d did not return", seq));
    else if (spec_watch_seq < seq + ring_lines(recorder) + 2)
      tb_error($sformatf(
               "case not reached: the ring was at line %0d when line %0d returned", spec_watch_seq,
               seq));
    if (spec_watch_tag != seq[31:0])
      tb_error($sformatf("case not reached: line %0d was overwritten before its last beat", seq));
  end
  if (!requested_since(follower, chain[1], start) || !requested_since(follower, chain[2], start))
    tb_error($sformatf("case not reached: the %s trigger did not issue its stored successors",
                       name));
  reg_read(core_reg(follower, CntKilled), value);
  if (value != killed_before + 1)
    tb_error($sformatf("%s: KILLED[%0d] rose by %0d, expected 1", name, follower,
                       value - killed_before));
  u_axi_mem.read_script.delete();
  check_history_rings();
endtask

// ==========================================================================
// Poisoned fills
// ==========================================================================

// Every fill of a walk is poisoned: no lookup hits, each poisoned fill of a pending line is
// counted once, and the freed lines serve a clean walk afterwards
task automatic test_spec_poison();
  line_addr_t             chain         [$];
  line_addr_t             clean         [$];
  logic            [31:0] poisoned_start;
  logic            [31:0] used_start;
  logic            [31:0] value;
  longint unsigned        hits_start;
  longint unsigned        model_start;
  longint unsigned        dead_start;
  longint unsigned        hits;
  spec_checks = 1'b1;
  llc_lat_min = 20;
  llc_lat_max = 20;
  init_block(2'd1, 10, 0, 8, 0);
  new_chain(chain, 30);
  record_chain(1, chain, 16'h27, 16'h27);

  reg_read(core_reg(0, CntPoisoned), poisoned_start);
  reg_read(core_reg(0, CntUsed), used_start);
  hits_start     = u_score.hits_per_core[0];
  model_start    = tb_poisoned[0];
  dead_start     = tb_poison_dead[0];
  llc_poison_pct = 100;
  foreach (chain[i]) push_op(0, OpLookup, chain[i], 16'h27, 16'h27, 1'b1, 30);
  wait_idle(20_000);
  wait_cycles(100);
  llc_poison_pct = 0;
  reg_read(core_reg(0, CntPoisoned), value);
  tb_info($sformatf(
          "poison: POISONED[0] +%0d, testbench saw %0d poisoned fills of pending lines and %0d of dropped ones",
          value - poisoned_start,
          tb_poisoned[0] - model_start,
          tb_poison_dead[0] - dead_start
          ));
  if (tb_poisoned[0] == model_start) tb_error("case not reached: no poisoned fill of core 0");
  if (tb_poison_dead[0] == dead_start && value - poisoned_start != 32'(tb_poisoned[0] - model_start))
    tb_error($sformatf("POISONED[0] rose by %0d for %0d poisoned fills",
                       value - poisoned_start, tb_poisoned[0] - model_start));
  if (u_score.hits_per_core[0] != hits_start) tb_error("a lookup hit a poisoned fill");
  reg_expect(core_reg(0, CntUsed), used_start, "USED[0] after poisoned fills");

  // The same core streams again once fills are clean
  new_chain(clean, 30);
  record_chain(1, clean, 16'h28, 16'h28);
  hits_start = u_score.hits_per_core[0];
  foreach (clean[i]) push_op(0, OpLookup, clean[i], 16'h28, 16'h28, 1'b1, 30);
  wait_idle(20_000);
  hits = u_score.hits_per_core[0] - hits_start;
  tb_info($sformatf("poison: %0d of %0d clean lookups hit afterwards", hits, clean.size()));
  if (hits * 2 < clean.size())
    tb_error($sformatf("only %0d of %0d lookups hit after the poisoned walk", hits, clean.size()));
endtask

// ==========================================================================
// Reset before initialization
// ==========================================================================

// Reset in the middle of an invalidate-all with its bucket writes outstanding. Afterwards the
// rings, the table and every enable are programmed without an invalidate-all, so nothing may
// be recorded or prefetched, although the table holds an entry from before the reset.
task automatic test_spec_reset_noinit();
  line_addr_t             stale_head = fresh_line();
  line_addr_t             stale_succ [2];
  line_addr_t             chain      [$];
  idx_mem_entry_t         entry;
  phys_addr_t             bucket;
  logic            [31:0] value;
  longint unsigned        issued_before;
  longint unsigned        reads_before;
  longint unsigned        writes_before;
  int unsigned            waited = 0;
  spec_checks = 1'b1;
  set_backpressure();
  llc_credit_pct = 60;
  init_block(2'd1, 8, 1, 8, 4);
  for (int c = 0; c < MaxCores; c++) traffic_core[c] = (c < NumCores);
  traffic_lookup_only = 1'b0;
  traffic_on          = 1'b1;
  fork
    maint_traffic(256, 10);
  join_none
  wait_cycles(800);
  traffic_on = 1'b0;
  axi_b_lat_min = 150;
  axi_b_lat_max = 300;
  reg_write(RegMaintCmd, 32'(OpInvAll));
  while (u_axi_check.writes_outstanding() < 2 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  tb_info($sformatf(
          "reset with an invalidate-all running, %0d AXI writes and %0d reads outstanding, %0d fills in flight",
          u_axi_check.writes_outstanding(),
          u_axi_check.reads_outstanding(),
          flights.size()
          ));
  if (u_axi_check.writes_outstanding() == 0)
    tb_error("case not reached: no metadata write outstanding at the reset");
  axi_b_lat_min = 2;
  axi_b_lat_max = 120;
  reset_with_access();

  // Every status and counter restarts
  reg_expect(RegMaintStatus, 32'h0, "MAINT_STATUS after reset");
  reg_expect(RegIrqStatus, 32'h0, "IRQ_STATUS after reset");
  reg_expect(RegErrStatus, 32'h0, "ERR_STATUS after reset");
  reg_expect(RegCtrl, 32'h0, "CTRL after reset");
  for (int i = 0; i < GlobalCounters; i++) reg_expect(RegUpdSampled + 16'(4 * i), 32'h0, "global counter");
  for (int c = 0; c < NumCores; c++) begin
    reg_expect(core_reg(c, CntRecords), 32'h0, "RECORDS after reset");
    reg_expect(core_reg(c, CntIssued), 32'h0, "ISSUED after reset");
  end

  // An entry from before the reset, in the bucket of its head
  stale_succ[0] = fresh_line();
  stale_succ[1] = fresh_line();
  reg_write(RegTableBaseLo, TableBase[31:0]);
  reg_write(RegTableBaseHi, 32'(TableBase[45:32]));
  reg_write(RegTableSize, 32'($clog2(Cfg.IndexEntries / 8)));
  bucket           = bucket_addr(stale_head);
  entry            = '0;
  entry.valid      = 1'b1;
  entry.addr       = stale_head;
  entry.asid       = 16'h29;
  entry.vmid       = 16'h29;
  entry.ptr.core   = '0;
  entry.ptr.seq    = '0;
  entry.ptr.slot   = '0;
  entry.succ_count = 2'd2;
  entry.succ0      = stale_succ[0];
  entry.succ1      = stale_succ[1];
  axi_mem[beat_addr_t'(bucket >> 5)] = axi_data_t'(entry);

  // Every enable set, but no invalidate-all since the reset
  for (int c = 0; c < NumCores; c++) begin
    phys_addr_t base;
    base = RingRegion + RingStride * c;
    reg_write(core_reg(c, CoreRingBaseLo), base[31:0]);
    reg_write(core_reg(c, CoreRingBaseHi), 32'(base[45:32]));
    reg_write(core_reg(c, CoreRingSize), 32'd8);
    reg_write(core_reg(c, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
  end
  reg_write(RegCtrl, 32'h1);
  issued_before = stat_issued;
  reads_before  = u_axi_check.reads_seen;
  writes_before = u_axi_check.writes_seen;
  for (int c = 0; c < NumCores; c++) begin
    push_op(c, OpAccessFast, stale_head, 16'h29, 16'h29, 1'b0, 4);
    for (int i = 0; i < 2 * SlotsPerLine; i++)
      push_op(c, OpAccessFast, fresh_line(), 16'h29, 16'h29, 1'b0, 2);
  end
  wait_idle(20_000);
  wait_cycles(300);
  if (stat_issued != issued_before)
    tb_error($sformatf("%0d prefetches before initialization", stat_issued - issued_before));
  if (u_axi_check.reads_seen != reads_before || u_axi_check.writes_seen != writes_before)
    tb_error($sformatf(
             "%0d AXI reads and %0d writes before initialization",
             u_axi_check.reads_seen - reads_before,
             u_axi_check.writes_seen - writes_before
             ));
  for (int c = 0; c < NumCores; c++)
    reg_expect(core_reg(c, CntRecords), 32'h0, "RECORDS before initialization");
  reg_read(RegMaintStatus, value);
  if (value[StInitDone]) tb_error("MAINT_STATUS.init_done set without an invalidate-all");

  // After the invalidate-all the stale entry is gone and recording starts at line zero
  reg_write(RegThrottle, 32'h1 | (32'd8 << 4) | (32'h1 << 12) | (32'd0 << 24));
  invalidate_all();
  check_table_zero();
  new_chain(chain, 30);
  foreach (chain[i]) push_op(1, OpAccessFast, chain[i], 16'h2A, 16'h2A, 1'b0, 2);
  push_op(2, OpLookup, stale_head, 16'h29, 16'h29, 1'b0, 0);
  wait_idle(20_000);
  wait_cycles(200);
  if (ring_expect.exists(ring_addr(1, 0)) == 0)
    tb_error("the model holds no line 0 of core 1 after the invalidate-all");
  replay_check(3, chain, 16'h2A, 16'h2A);
  check_history_rings();
endtask

// ==========================================================================
// Cross-core de-duplication
// ==========================================================================

// Two cores follow one chain a cycle apart, then mixed traffic runs, with the in-flight and
// demand rules checked at every request
task automatic test_spec_dedup();
  line_addr_t             chain    [$];
  counters_t              snap;
  logic            [31:0] inflight = 0;
  spec_checks = 1'b1;
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  new_chain(chain, 40);
  record_chain(0, chain, 16'h2B, 16'h2B);
  push_op(2, OpIdle, '0, 16'h2B, 16'h2B, 1'b0, 1);
  foreach (chain[i]) begin
    push_op(1, OpLookup, chain[i], 16'h2B, 16'h2B, 1'b1, 12);
    push_op(2, OpLookup, chain[i], 16'h2B, 16'h2B, 1'b1, 12);
  end
  wait_idle(20_000);
  wait_cycles(100);
  for (int c = 1; c < 3; c++) begin
    logic [31:0] value;
    reg_read(core_reg(c, CntFiltInflight), value);
    inflight += value;
  end
  tb_info($sformatf("dedup: FILT_INFLIGHT of the two followers %0d", inflight));
  if (inflight == 0) tb_error("case not reached: no candidate met a line in flight");

  set_backpressure();
  run_mixed(5000, 256, 1'b0, 8);
  wait_idle(40_000);
  wait_cycles(500);
  read_counters_settled(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
endtask

// ==========================================================================
// Hints and retires in one cycle
// ==========================================================================

// Port values of core 0 forced for one cycle each, past the core driver
retire_req_t spec_force_retire;
hint_req_t   spec_force_hint;

typedef struct {
  bit         retire;
  line_addr_t addr;
  bit         hint;
  bit         is_end;
} spec_port_step_t;

task automatic spec_force_steps(input spec_port_step_t steps[$]);
  wait_core_idle(0, 5000);
  spec_force_retire = '0;
  spec_force_hint   = '0;
  @(negedge clk);
  force retire_req[0] = spec_force_retire;
  force hint_req[0] = spec_force_hint;
  foreach (steps[i]) begin
    spec_force_retire.valid = steps[i].retire;
    spec_force_retire.addr  = steps[i].addr;
    spec_force_retire.asid  = 16'h2C;
    spec_force_retire.vmid  = 16'h2C;
    spec_force_hint.valid   = steps[i].hint;
    spec_force_hint.is_end  = steps[i].is_end;
    @(negedge clk);
  end
  spec_force_retire = '0;
  spec_force_hint   = '0;
  @(negedge clk);
  release retire_req[0];
  release hint_req[0];
  wait_cycles(4);
endtask

function automatic spec_port_step_t spec_step(bit retire, bit hint, bit is_end);
  spec_port_step_t step;
  step.retire = retire;
  step.addr   = fresh_line();
  step.hint   = hint;
  step.is_end = is_end;
  return step;
endfunction

task automatic spec_hint_case(input string name, input spec_port_step_t steps[$],
                              input int unsigned records, input int unsigned gated);
  logic [31:0] records_before;
  logic [31:0] gated_before;
  logic [31:0] value;
  reg_read(core_reg(0, CntRecords), records_before);
  reg_read(core_reg(0, CntGated), gated_before);
  spec_force_steps(steps);
  wait_cycles(10);
  reg_read(core_reg(0, CntRecords), value);
  if (value - records_before != records)
    tb_error($sformatf("%s: RECORDS[0] rose by %0d, expected %0d", name, value - records_before,
                       records));
  reg_read(core_reg(0, CntGated), value);
  if (value - gated_before != gated)
    tb_error($sformatf("%s: GATED[0] rose by %0d, expected %0d", name, value - gated_before,
                       gated));
endtask

// A retire sees the hint depth before a hint of its own cycle, and the depth saturates at
// 255 and stops at zero
task automatic test_spec_hint_retire();
  spec_port_step_t steps[$];
  spec_checks = 1'b1;
  init_block(2'd2, 10, 0, 8, 0);

  steps = '{spec_step(1'b1, 1'b1, 1'b0)};
  spec_hint_case("retire with a begin hint at depth 0", steps, 0, 1);
  steps = '{spec_step(1'b1, 1'b0, 1'b0)};
  spec_hint_case("retire at depth 1", steps, 1, 0);
  steps = '{spec_step(1'b1, 1'b1, 1'b1)};
  spec_hint_case("retire with an end hint at depth 1", steps, 1, 0);
  steps = '{spec_step(1'b1, 1'b0, 1'b0)};
  spec_hint_case("retire at depth 0", steps, 0, 1);
  steps = '{spec_step(1'b0, 1'b1, 1'b0), spec_step(1'b1, 1'b0, 1'b0)};
  spec_hint_case("retire in the cycle after a begin hint", steps, 1, 0);
  steps = '{spec_step(1'b0, 1'b1, 1'b1), spec_step(1'b1, 1'b0, 1'b0)};
  spec_hint_case("retire in the cycle after an end hint", steps, 0, 1);

  // Two ends at depth 0 leave it at 0, so one begin makes it 1
  steps = '{spec_step(1'b0, 1'b1, 1'b1), spec_step(1'b0, 1'b1, 1'b1),
            spec_step(1'b0, 1'b1, 1'b0), spec_step(1'b1, 1'b0, 1'b0)};
  spec_hint_case("begin after ends at depth 0", steps, 1, 0);
  steps = '{spec_step(1'b0, 1'b1, 1'b1), spec_step(1'b1, 1'b0, 1'b0)};
  spec_hint_case("retire after the matching end", steps, 0, 1);

  // 256 begins saturate at 255, so 255 ends return to depth 0
  steps.delete();
  for (int i = 0; i < 256; i++) steps.push_back(spec_step(1'b0, 1'b1, 1'b0));
  for (int i = 0; i < 255; i++) steps.push_back(spec_step(1'b0, 1'b1, 1'b1));
  steps.push_back(spec_step(1'b1, 1'b0, 1'b0));
  spec_hint_case("retire after 256 begins and 255 ends", steps, 0, 1);
endtask

// ==========================================================================
// Throttle
// ==========================================================================

// Unpinned values resume from the pinned ones, and a window of 64 unused prefetches lowers the
// lookahead and raises the sampling exponent of its core only
task automatic test_spec_throttle();
  localparam int unsigned Heads = 34;
  line_addr_t             chains      [Heads] [$];
  logic            [31:0] value;
  int unsigned            waited = 0;
  spec_checks = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  for (int k = 0; k < Heads; k++) begin
    new_chain(chains[k], 4);
    foreach (chains[k][i]) push_op(1, OpRetire, chains[k][i], 16'h2D, 16'h2D, 1'b0, 1);

    // Separators keep the next head out of the first four queued addresses of this stream
    for (int i = 0; i < 8; i++) push_op(1, OpRetire, fresh_line(), 16'h2D, 16'h2D, 1'b0, 1);
  end
  wait_idle(20_000);
  wait_cycles(300);

  // Unpinned at lookahead 8 and exponent 0, with the default thresholds
  reg_write(RegThrottle, (32'd8 << 4) | (32'd0 << 16));
  wait_cycles(4);
  for (int c = 0; c < NumCores; c++) begin
    reg_read(core_reg(c, CoreStatus), value);
    if (value[8:4] != 5'd8 || value[14:12] != 3'd0)
      tb_error($sformatf("core %0d: CORE_STATUS %h after unpinning at lookahead 8, exponent 0", c,
                         value));
  end

  // Each head issues its two stored successors, which are never looked up
  foreach (chains[k]) push_op(0, OpLookup, chains[k][0], 16'h2D, 16'h2D, 1'b0, 20);
  while ((!cores_idle(NumCores) || u_score.issued_per_core[0] < 64) && waited < 20_000) begin
    @(posedge clk);
    waited++;
  end
  wait_idle(5000);
  wait_cycles(20);
  tb_info($sformatf("throttle: core 0 issued %0d prefetches, used %0d", u_score.issued_per_core[0],
                    u_score.hits_per_core[0]));
  if (u_score.issued_per_core[0] < 64 || u_score.issued_per_core[0] >= 128)
    tb_error($sformatf("case not reached: core 0 issued %0d prefetches, not one window",
                       u_score.issued_per_core[0]));
  reg_read(core_reg(0, CoreStatus), value);
  if (value[8:4] != 5'd7 || value[14:12] != 3'd1)
    tb_error($sformatf(
             "core 0: CORE_STATUS %h after a window with no used line, expected lookahead 7 and exponent 1",
             value));
  for (int c = 1; c < NumCores; c++) begin
    reg_read(core_reg(c, CoreStatus), value);
    if (value[8:4] != 5'd8 || value[14:12] != 3'd0)
      tb_error($sformatf("core %0d: CORE_STATUS %h changed by core 0's window", c, value));
  end

  // Pinning again takes the register value at once
  reg_write(RegThrottle, 32'h1 | (32'd12 << 4) | (32'h1 << 12) | (32'd4 << 16));
  wait_cycles(4);
  reg_read(core_reg(0, CoreStatus), value);
  if (value[8:4] != 5'd12 || value[14:12] != 3'd4)
    tb_error($sformatf("core 0: CORE_STATUS %h after pinning lookahead 12 and exponent 4", value));
endtask

// ==========================================================================
// History read of a queued line
// ==========================================================================

// A stream head reads complete lines whose writes have no B response yet: they are answered
// from the write queue without an AXI read, and the stream follows them
task automatic test_spec_combiner_queued();
  line_addr_t             chain     [$];
  phys_addr_t             lines     [2];
  longint unsigned        start;
  int unsigned            requested = 0;
  seq_t                   seq;
  spec_checks = 1'b1;
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  spec_pad_line(0, 16'h2E, 16'h2E);
  wait_idle(5000);
  axi_b_lat_min = 3000;
  axi_b_lat_max = 3000;
  new_chain(chain, 2 * SlotsPerLine + 6);
  foreach (chain[i]) push_op(0, OpRetire, chain[i], 16'h2E, 16'h2E, 1'b0, 1);
  wait_core_idle(0, 5000);
  wait_cycles(100);
  seq      = last_rec[chain[0]].seq;
  lines[0] = ring_addr(0, seq);
  lines[1] = ring_addr(0, seq + 1);
  if (u_axi_check.writes_outstanding() == 0)
    tb_error("case not reached: no history write outstanding at the trigger");

  start = cycle;
  foreach (chain[i]) push_op(1, OpLookup, chain[i], 16'h2E, 16'h2E, 1'b1, 20);
  wait_core_idle(1, 20_000);
  for (int i = 1; i < 2 * SlotsPerLine; i++) if (requested_since(1, chain[i], start)) requested++;
  tb_info($sformatf("combiner queue: %0d of %0d lines of the two queued lines prefetched, %0d hits",
                    requested, 2 * SlotsPerLine - 1, u_score.hits_per_core[1]));
  for (int i = 0; i < 2; i++) begin
    if (spec_seen_since(spec_ar_at, lines[i], start))
      tb_error($sformatf("history line %h read from memory before its write response", lines[i]));
  end
  if (requested + 2 < 2 * SlotsPerLine - 1)
    tb_error($sformatf("only %0d of %0d lines of the queued history prefetched", requested,
                       2 * SlotsPerLine - 1));
  axi_b_lat_min = 4;
  axi_b_lat_max = 40;
  wait_idle(20_000);
  check_history_rings();
endtask

// ==========================================================================
// Ring-register write during a history read
// ==========================================================================

// A write of RING_SIZE waits with PREADY low while a history read of the ring is in progress.
// Reads of the ring that arrive meanwhile are stale without an AXI read, and the write
// completes only after the read in progress has returned.
task automatic test_spec_ring_hold();
  localparam int unsigned HoldLatency = 400;
  line_addr_t             chain         [$];
  line_addr_t             second        [$];
  seq_t                   seq;
  logic            [31:0] killed_before;
  logic            [31:0] value;
  logic            [31:0] rdata;
  bit                     slverr;
  int unsigned            access = 0;
  int unsigned            waited = 0;
  int unsigned            ring_reads = 0;
  longint unsigned        write_at;
  longint unsigned        done_at;
  longint unsigned        start;
  bit                     open_at_write;
  spec_checks = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  spec_pad_line(0, 16'h2F, 16'h2F);
  new_chain(chain, 2 * SlotsPerLine);
  new_chain(second, 2 * SlotsPerLine);
  foreach (chain[i]) push_op(0, OpRetire, chain[i], 16'h2F, 16'h2F, 1'b0, 1);
  foreach (second[i]) push_op(0, OpRetire, second[i], 16'h2F, 16'h2F, 1'b0, 1);
  for (int i = 0; i < SlotsPerLine; i++)
    push_op(0, OpRetire, fresh_line(), 16'h2F, 16'h2F, 1'b0, 1);
  wait_idle(20_000);
  wait_cycles(200);

  // A stream of core 1 reads its first line of core 0's ring slowly
  seq                 = last_rec[chain[0]].seq;
  spec_watch_addr     = ring_addr(0, seq);
  spec_watch_armed    = 1'b1;
  u_axi_mem.script_lo = spec_watch_addr;
  u_axi_mem.script_hi = spec_watch_addr + 63;
  u_axi_mem.read_script.delete();
  u_axi_mem.read_script.push_back('{latency: HoldLatency, resp: AxiRespOkay});
  push_op(1, OpLookup, chain[0], 16'h2F, 16'h2F, 1'b0, 0);
  while (spec_watch_armed && waited < 500) begin
    @(posedge clk);
    waited++;
  end
  if (spec_watch_armed) begin
    tb_error($sformatf("case not reached: no read of ring line %h", spec_watch_addr));
    return;
  end

  // The write, and a second stream on the same ring while it is held
  reg_read(core_reg(2, CntKilled), killed_before);
  u_score.watch_core = 2;
  u_score.watch_allowed.delete();
  u_score.watch_allowed[second[1]] = 1'b1;
  u_score.watch_allowed[second[2]] = 1'b1;
  write_at      = cycle + 2;
  open_at_write = spec_watch_open;
  fork
    spec_apb_timed(core_reg(0, CoreRingSize), 1'b1, 32'd9, 4'hF, 3'b000, rdata, slverr, access,
                   done_at);
    begin
      wait_cycles(30);
      start = cycle;
      push_op(2, OpLookup, second[0], 16'h2F, 16'h2F, 1'b0, 0);
    end
  join
  sh_ring_log2[0] = 9;
  model_ring_written(0);
  wait_idle(5000);
  wait_cycles(200);
  u_score.watch_core = -1;

  foreach (spec_ar_at[addr]) begin
    if (addr >= sh_ring_base[0] && addr < sh_ring_base[0] + phys_addr_t'(1024 * 64) &&
        spec_ar_at[addr] > write_at && spec_ar_at[addr] <= done_at)
      ring_reads++;
  end
  tb_info($sformatf(
          "ring hold: write from cycle %0d to %0d (%0d access cycles), held read from %0d to %0d",
          write_at,
          done_at,
          access,
          spec_watch_ar,
          spec_watch_last
          ));
  if (!open_at_write) tb_error("case not reached: the history read returned before the write");
  if (slverr) tb_error("held ring-register write answered PSLVERR");
  if (access <= 2) tb_error("RING_SIZE write completed while a history read of the ring was in progress");
  if (done_at <= spec_watch_last)
    tb_error($sformatf("RING_SIZE write completed in cycle %0d, before the read's last beat in %0d",
                       done_at, spec_watch_last));
  if (done_at > spec_watch_last + 64)
    tb_error($sformatf("RING_SIZE write held %0d cycles past the read's last beat",
                       done_at - spec_watch_last));
  if (ring_reads != 0)
    tb_error($sformatf("%0d AXI reads of the ring while its register write was held", ring_reads));
  if (!requested_since(2, second[1], start))
    tb_error("case not reached: the second trigger did not hit the index");
  reg_read(core_reg(2, CntKilled), value);
  if (value != killed_before + 1)
    tb_error($sformatf("KILLED[2] rose by %0d for a stream that read the held ring",
                       value - killed_before));
  reg_expect(core_reg(0, CoreRingSize), 32'd9, "RING_SIZE after the held write");
  u_axi_mem.read_script.delete();
endtask

// ==========================================================================
// Snoop mask
// ==========================================================================

// Mask bits at or above NumCores, and bits of other cores, leave a core's lines in place
task automatic test_spec_snoop_mask();
  line_addr_t             chain         [$];
  longint unsigned        hits_before;
  logic            [31:0] snooped_before;
  core_mask_t             unbuilt = ~core_mask_t'((1 << NumCores) - 1);
  spec_checks = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  new_chain(chain, 20);
  record_chain(1, chain, 16'h30, 16'h30);
  push_op(0, OpLookup, chain[0], 16'h30, 16'h30, 1'b0, 0);
  wait_idle(5000);
  wait_cycles(20);
  if (!held.exists(make_key(0, chain[1])) || !held.exists(make_key(0, chain[2])))
    tb_error("case not reached: the stored successors are not both in core 0's buffer");
  reg_read(core_reg(0, CntSnooped), snooped_before);
  if (NumCores < MaxCores) home_snoop(chain[1], unbuilt);
  home_snoop(chain[2], core_mask_t'(1) << 1);
  wait_snoops_done();
  hits_before = u_score.hits_per_core[0];
  push_op(0, OpLookup, chain[1], 16'h30, 16'h30, 1'b0, 4);
  push_op(0, OpLookup, chain[2], 16'h30, 16'h30, 1'b0, 4);
  wait_idle(5000);
  if (u_score.hits_per_core[0] - hits_before != 2)
    tb_error($sformatf("%0d of 2 lookups hit after snoops that did not mask core 0",
                       u_score.hits_per_core[0] - hits_before));
  reg_expect(core_reg(0, CntSnooped), snooped_before, "SNOOPED[0] after snoops of other cores");
endtask

// ==========================================================================
// In-memory entries written by the testbench
// ==========================================================================

// An in-memory entry in the format of the table, installed by a bucket fill. A pointer into
// a core that is not built is stale and kills the stream, a pointer past the ring's current
// line is not yet written and does not.
task automatic spec_planted_case(input int core, input int pointer_core, input seq_t pointer_seq,
                                 input bit killed);
  line_addr_t             head = fresh_line();
  line_addr_t             succ          [2];
  idx_mem_entry_t         entry;
  phys_addr_t             bucket;
  logic            [31:0] started_before;
  logic            [31:0] killed_before;
  logic            [31:0] fills_before;
  logic            [31:0] value;
  longint unsigned        start;
  int unsigned            ring_reads = 0;
  string                  name = $sformatf("pointer to core %0d line %0d", pointer_core,
                                           pointer_seq);
  succ[0]          = fresh_line();
  succ[1]          = fresh_line();
  bucket           = bucket_addr(head);
  entry            = '0;
  entry.valid      = 1'b1;
  entry.addr       = head;
  entry.asid       = 16'h31;
  entry.vmid       = 16'h31;
  entry.ptr.core   = core_id_t'(pointer_core);
  entry.ptr.seq    = pointer_seq;
  entry.ptr.slot   = slot_t'(3);
  entry.succ_count = 2'd2;
  entry.succ0      = succ[0];
  entry.succ1      = succ[1];
  entry.age        = '0;
  axi_mem[beat_addr_t'((bucket >> 5) + 2)] = axi_data_t'(entry);

  // The planted entry vouches for its successors as a recorded history would
  vouched[succ[0]] = 1'b1;
  vouched[succ[1]] = 1'b1;
  reg_read(core_reg(core, CntStarted), started_before);
  reg_read(core_reg(core, CntKilled), killed_before);
  reg_read(RegFills, fills_before);
  u_score.watch_core = core;
  u_score.watch_allowed.delete();
  u_score.watch_allowed[succ[0]] = 1'b1;
  u_score.watch_allowed[succ[1]] = 1'b1;
  start = cycle;
  push_op(core, OpLookup, head, 16'h31, 16'h31, 1'b0, 0);
  wait_cycles(300);
  push_op(core, OpLookup, succ[0], 16'h31, 16'h31, 1'b1, 20);
  push_op(core, OpLookup, succ[1], 16'h31, 16'h31, 1'b1, 20);
  wait_idle(5000);
  wait_cycles(300);
  u_score.watch_core = -1;

  foreach (spec_ar_at[addr]) if (!spec_in_table(addr) && spec_ar_at[addr] >= start) ring_reads++;
  reg_read(RegFills, value);
  if (value != fills_before + 1)
    tb_error($sformatf("%s: FILLS rose by %0d for one fill", name, value - fills_before));
  reg_read(core_reg(core, CntStarted), value);
  if (value != started_before + 1)
    tb_error($sformatf("%s: STARTED[%0d] rose by %0d, expected 1", name, core,
                       value - started_before));
  if (!requested_since(core, succ[0], start) || !requested_since(core, succ[1], start))
    tb_error($sformatf("%s: the stored successors of the filled entry were not requested", name));
  reg_read(core_reg(core, CntKilled), value);
  if (value - killed_before != (killed ? 1 : 0))
    tb_error($sformatf("%s: KILLED[%0d] rose by %0d, expected %0d", name, core,
                       value - killed_before, killed ? 1 : 0));
  if (ring_reads != 0)
    tb_error($sformatf("%s: %0d AXI reads of history for a line answered without one", name,
                       ring_reads));
endtask

task automatic test_spec_planted();
  spec_checks = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  if (NumCores < MaxCores) spec_planted_case(1, NumCores + 1, '0, 1'b1);
  spec_planted_case(2, 0, seq_t'(5000), 1'b0);
endtask
