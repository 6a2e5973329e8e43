// ============================================================================
// tb_top_region.svh : Region-end marks in hinted recording
// ============================================================================

// ==========================================================================
// Mark drop counter
// ==========================================================================

task automatic read_marks_dropped(output longint unsigned total);
  logic [31:0] value;
  reg_read(RegMarksDropped, value);
  total = longint'(value);
endtask

// Closes every open line so that the ring image holds each record and mark
task automatic drain_cores();
  for (int c = 0; c < NumCores; c++) begin
    reg_write(RegMaintCmd, 32'(OpDrain) | (32'(c) << 8));
    wait_maint_done(40_000);
  end
endtask

// ==========================================================================
// Range scans across a region end
// ==========================================================================

localparam int unsigned RegionLeaves = 40;
localparam int unsigned RegionGap = 8;

// Leaves of one scan family, and the lines recorded after the scan
function automatic line_addr_t region_leaf(int unsigned leaf);
  return mix_line(30, 5, leaf);
endfunction

function automatic line_addr_t region_after(int unsigned index);
  return mix_line(31, 6, index);
endfunction

// Core 0 records three hinted regions: leaves 40 to 79, leaves 0 to 39, then 40 lines of
// another structure. The mark after leaf 39 sits between the scan and the unrelated lines.
task automatic region_record(input asid_t asid, input vmid_t vmid);
  push_op(0, OpHintBegin, '0, asid, vmid, 1'b0, 0);
  for (int i = RegionLeaves; i < 2 * RegionLeaves; i++)
  push_op(0, OpRetire, region_leaf(i), asid, vmid, 1'b0, 2);
  push_op(0, OpHintEnd, '0, asid, vmid, 1'b0, 0);
  push_op(0, OpHintBegin, '0, asid, vmid, 1'b0, 0);
  for (int i = 0; i < RegionLeaves; i++) push_op(0, OpRetire, region_leaf(i), asid, vmid, 1'b0, 2);
  push_op(0, OpHintEnd, '0, asid, vmid, 1'b0, 0);
  push_op(0, OpHintBegin, '0, asid, vmid, 1'b0, 0);
  for (int i = 0; i < RegionLeaves; i++) push_op(0, OpRetire, region_after(i), asid, vmid, 1'b0, 2);
  push_op(0, OpHintEnd, '0, asid, vmid, 1'b0, 0);
  wait_idle(20_000);
  wait_cycles(300);
endtask

// Lines of the follower's prefetches among the given lines
function automatic int unsigned region_issued(int core, line_addr_t lines[$]);
  int unsigned count = 0;
  foreach (lines[i]) if (u_score.key_issued.exists(make_key(core, lines[i]))) count++;
  return count;
endfunction

// Core 1 scans leaves 0 to last-1 of what core 0 recorded, in hinted mode without a hint,
// so it records nothing.
task automatic test_region_scan(input int unsigned last);
  localparam int Follower = 1;
  asid_t                  asid = 16'h31;
  vmid_t                  vmid = 16'h7;
  line_addr_t             after          [$];
  line_addr_t             beyond         [$];
  line_addr_t             past_end       [$];
  longint unsigned        boundary_cycle = 0;
  longint unsigned        hits_before;
  longint unsigned        drops;
  logic            [31:0] started;
  logic            [31:0] killed;
  u_score.expect_samples = 1'b1;
  init_block(2'd2, 10, 0, 8, 4);
  region_record(asid, vmid);
  for (int i = 0; i < RegionLeaves; i++) after.push_back(region_after(i));
  for (int i = last + 16; i < RegionLeaves; i++) beyond.push_back(region_leaf(i));
  for (int i = last + 16; i < 2 * RegionLeaves; i++) past_end.push_back(region_leaf(i));

  // Leaves up to the recorded scan's end, or up to last-1 when that comes first
  for (int i = 0; i < last && i < RegionLeaves; i++)
  push_op(Follower, OpLookup, region_leaf(i), asid, vmid, 1'b1, RegionGap);
  wait_idle(40_000);
  wait_cycles(400);
  hits_before = u_score.hits_per_core[Follower];
  tb_info($sformatf(
          "region: %0d hits on leaves 0 to %0d, %0d of the unrelated lines after the mark prefetched",
          hits_before,
          (last < RegionLeaves ? last : RegionLeaves) - 1,
          region_issued(
              Follower, after
          )
          ));
  if (hits_before < 5) tb_error($sformatf("only %0d hits on the recorded scan", hits_before));
  if (region_issued(Follower, after) != 0)
    tb_error("a stream issued lines recorded after the region-end mark");

  // A scan that ends first: the stream stops within its depth of the current end
  if (last < RegionLeaves && region_issued(Follower, beyond) != 0)
    tb_error($sformatf("prefetches more than 16 leaves past the scan's end at leaf %0d", last - 1));

  // A scan that goes on: the next lookup after the mark starts a new stream
  if (last > RegionLeaves) begin
    boundary_cycle = cycle;
    for (int i = RegionLeaves; i < last; i++)
    push_op(Follower, OpLookup, region_leaf(i), asid, vmid, 1'b1, RegionGap);
    wait_idle(40_000);
    wait_cycles(400);
    tb_info($sformatf(
            "region: %0d hits on leaves %0d to %0d after the mark",
            u_score.hits_per_core[Follower] - hits_before,
            RegionLeaves,
            last - 1
            ));
    if (!u_score.key_issued.exists(make_key(Follower, region_leaf(RegionLeaves + 2))) ||
        u_score.key_issued[make_key(Follower, region_leaf(RegionLeaves + 2))] < boundary_cycle)
      tb_error("no new stream issued the successors of the first leaf after the mark");
    if (u_score.hits_per_core[Follower] - hits_before < 5)
      tb_error("the new stream after the mark was hardly used");
    if (region_issued(Follower, past_end) != 0)
      tb_error("prefetches more than 16 leaves past the scan's end");
  end

  // Streams end at the mark without a kill
  core_counter(Follower, CntStarted, started);
  core_counter(Follower, CntKilled, killed);
  tb_info($sformatf("region: core %0d started %0d streams, killed %0d", Follower, started, killed));
  if (killed != 0) tb_error($sformatf("%0d streams of the follower killed", killed));
  if (last > RegionLeaves && started < 2) tb_error("fewer than two streams for a scan past the mark");

  // History: every mark written at one record per 2 cycles on one core
  drain_cores();
  read_marks_dropped(drops);
  tb_info($sformatf(
          "region: %0d region ends recorded, MARKS_DROPPED %0d",
          model_marks.sum() with (longint'(item)),
          drops
          ));
  if (drops != 0) tb_error($sformatf("%0d marks dropped at one record per 2 cycles", drops));
  check_history_rings();
  u_score.check_table(NumCores);
endtask

// ==========================================================================
// Saturation with two-record regions
// ==========================================================================

// Every core presents a begin hint, two retires 3 cycles apart and an end hint in every 8
// cycles, so 16 cores present four records and two region ends per cycle. Sampling is pinned
// at 1/4, and no core looks anything up. The selector's turns are then nearly all taken by
// records, so most marks are dropped, and every mark must be written or counted.
localparam int unsigned MarkSatRegionCycles = 8;

task automatic test_region_saturation(input longint unsigned window);
  longint unsigned        regions;
  longint unsigned        start;
  longint unsigned        drops;
  longint unsigned        drop_start;
  longint unsigned        ends;
  longint unsigned        rec_dropped;
  int unsigned            dropping_cores = 0;
  longint unsigned        records_start [MaxCores];
  longint unsigned        records_at    [MaxCores];
  logic            [31:0] value;
  real                    rate = 0.0;
  if ($value$plusargs("window=%d", window));
  init_block(2'd2, 12, 2, 16, 0);
  regions = (window + 1500) / MarkSatRegionCycles;
  for (int c = 0; c < NumCores; c++) begin
    for (longint unsigned r = 0; r < regions; r++) begin
      push_op(c, OpHintBegin, '0, 16'h1, 16'h1, 1'b0, 0);
      push_op(c, OpRetire, mix_line(32, c, 2 * r), 16'h1, 16'h1, 1'b0, 3);
      push_op(c, OpRetire, mix_line(32, c, 2 * r + 1), 16'h1, 16'h1, 1'b0, 3);
      push_op(c, OpHintEnd, '0, 16'h1, 16'h1, 1'b0, 0);
    end
  end
  wait_cycles(500);

  // Window: records per cycle from the RECORDS counters, mark drops at both ends
  read_marks_dropped(drop_start);
  for (int c = 0; c < NumCores; c++) begin
    core_counter(c, CntRecords, value);
    records_start[c] = value;
    records_at[c]    = cycle;
  end
  start = cycle;
  wait_cycles(int'(window));
  for (int c = 0; c < NumCores; c++) begin
    core_counter(c, CntRecords, value);
    rate += real'(longint'(value) - longint'(records_start[c])) / real'(cycle - records_at[c]);
  end
  read_marks_dropped(drops);
  tb_info($sformatf(
          "region saturation: %0.3f records per cycle over %0d cycles from cycle %0d, %0d marks dropped in the window",
          rate,
          window,
          start,
          drops - drop_start
          ));
  if (rate < 3.95) tb_error($sformatf("%0.3f records per cycle, four presented", rate));
  rec_dropped = 0;
  for (int c = 0; c < NumCores; c++) begin
    core_counter(c, CntRecDropped, value);
    rec_dropped += value;
  end
  tb_info($sformatf("region saturation: %0d records dropped by the window's end", rec_dropped));

  // End: no record dropped, and every region end written as a mark or counted
  wait_idle(40_000);
  wait_cycles(300);
  rec_dropped = 0;
  for (int c = 0; c < NumCores; c++) begin
    core_counter(c, CntRecDropped, value);
    rec_dropped += value;
    if (value != 0) dropping_cores++;
  end
  if (rec_dropped != 0)
    tb_error($sformatf(
             "%0d records dropped over %0d cores (REC_DROPPED), none allowed",
             rec_dropped,
             dropping_cores
             ));
  drain_cores();
  read_marks_dropped(drops);
  ends = model_marks.sum() with (longint'(item));
  tb_info($sformatf(
          "region saturation: %0d region ends over the cores, %0d marks dropped, %0d expected written",
          ends,
          drops,
          ends - drops
          ));
  if (ends != longint'(NumCores) * regions)
    tb_error($sformatf(
             "%0d region ends modelled, %0d presented", ends, longint'(NumCores) * regions));
  check_history_rings();
  if (!u_score.marks_totalled)
    tb_error("the ring check could not add up the marks written and MARKS_DROPPED");
endtask
