// ============================================================================
// tb_l1.sv : L1 data cache model of one core
// ============================================================================

package tb_l1_pkg;
  import dpf_pkg::*;

  // 48 KB of 64-byte lines, 12 ways, true LRU
  localparam int unsigned L1Ways = 12;
  localparam int unsigned L1Sets = 64;
  localparam int unsigned L1HitCycles = 5;

  class tb_l1;
    line_addr_t      tag      [L1Sets][L1Ways];
    bit              valid    [L1Sets][L1Ways];
    longint unsigned last_use [L1Sets][L1Ways];
    longint unsigned accesses;
    longint unsigned hits;
    longint unsigned now;

    function new();
      flush();
      accesses = 0;
      hits     = 0;
    endfunction

    function automatic int unsigned set_of(line_addr_t addr);
      return int'(addr % L1Sets);
    endfunction

    // Hit or miss of one load, with the line allocated over the LRU way on a miss
    function automatic bit access (line_addr_t addr);
      int unsigned set = set_of(addr);
      int unsigned victim = 0;
      now++;
      accesses++;
      for (int w = 0; w < L1Ways; w++) begin
        if (valid[set][w] && tag[set][w] == addr) begin
          last_use[set][w] = now;
          hits++;
          return 1'b1;
        end
      end
      for (int w = 1; w < L1Ways; w++) begin
        if (!valid[set][victim]) break;
        if (!valid[set][w] || last_use[set][w] < last_use[set][victim]) victim = w;
      end
      valid[set][victim]    = 1'b1;
      tag[set][victim]      = addr;
      last_use[set][victim] = now;
      return 1'b0;
    endfunction

    function automatic void invalidate(line_addr_t addr);
      int unsigned set = set_of(addr);
      for (int w = 0; w < L1Ways; w++) begin
        if (valid[set][w] && tag[set][w] == addr) valid[set][w] = 1'b0;
      end
    endfunction

    function automatic void flush();
      now = 0;
      for (int s = 0; s < L1Sets; s++) begin
        for (int w = 0; w < L1Ways; w++) begin
          valid[s][w]    = 1'b0;
          tag[s][w]      = '0;
          last_use[s][w] = 0;
        end
      end
    endfunction
  endclass

endpackage
