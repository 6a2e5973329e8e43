// ============================================================================
// tb_csr_pkg.sv : Register and throttle model of the register block testbench
// ============================================================================

package tb_csr_pkg;

  import dpf_pkg::*;

  localparam int CoreCnts = 20;
  localparam int GlobalCnts = 9;

  localparam int OpInvAll = 1;
  localparam int OpFlushAsid = 2;
  localparam int OpFlushVmid = 3;
  localparam int OpFlushBoth = 4;
  localparam int OpDrain = 5;

  // Register map and throttle policy
  class tb_csr_model;

    // Register state
    bit          m_enable;
    logic [33:0] m_table_base;
    int          m_table_log2;
    bit          m_pin_la;
    int          m_la;
    bit          m_pin_se;
    int          m_se;
    int          m_kill;
    int          m_used_hi;
    int          m_used_lo;
    int          m_late_hi;
    logic [31:0] m_arg;
    logic [ 1:0] m_irq_enable;
    logic [ 1:0] m_irq_status;
    bit          m_err_valid;
    bit          m_err_overflow;
    logic [ 2:0] m_err_kind;
    logic [ 1:0] m_err_src;
    bit          m_walk_failed;
    logic [ 3:0] m_err_core;
    logic [45:0] m_err_addr;
    bit          m_busy;
    int          m_busy_op;
    int          m_busy_core;
    bit          m_done;
    bit          m_rejected;
    bit          m_init_done;
    int          m_mode         [  MaxCores];
    bit          m_pf_enable    [  MaxCores];
    bit          m_rec_enable   [  MaxCores];
    bit          m_rec_error    [  MaxCores];
    bit          m_drain        [  MaxCores];
    bit          m_drained      [  MaxCores];
    logic [33:0] m_ring_base    [  MaxCores];
    int          m_ring_log2    [  MaxCores];
    int          m_ring_resets  [  MaxCores];
    logic [31:0] m_core_cnt     [  MaxCores] [CoreCnts];
    logic [31:0] m_global_cnt   [GlobalCnts];

    // Throttle model
    int          t_issued       [  MaxCores];
    int          t_used         [  MaxCores];
    int          t_late         [  MaxCores];
    int          t_evicted      [  MaxCores];
    int          t_la           [  MaxCores];
    int          t_se           [  MaxCores];
    int          t_windows      [  MaxCores];
    int          t_branch       [         4];

    int          num_cores;
    int          num_streams;
    int          pbuf_lines;
    int          index_entries;
    int          table_log2_min;
    int          errors;

    function new(dpf_cfg_t cfg);
      num_cores      = int'(cfg.NumCores);
      num_streams    = int'(cfg.NumStreams);
      pbuf_lines     = int'(cfg.PbufLines);
      index_entries  = int'(cfg.IndexEntries);
      table_log2_min = $clog2(index_entries / 8);
      errors         = 0;
      model_reset();
    endfunction

    function void model_reset();
      m_enable       = 0;
      m_table_base   = '0;
      m_table_log2   = table_log2_min;
      m_pin_la       = 1;
      m_la           = 8;
      m_pin_se       = 1;
      m_se           = 2;
      m_kill         = 4;
      m_used_hi      = 2;
      m_used_lo      = 1;
      m_late_hi      = 2;
      m_arg          = '0;
      m_irq_enable   = '0;
      m_irq_status   = '0;
      m_err_valid    = 0;
      m_err_overflow = 0;
      m_err_kind     = '0;
      m_err_src      = '0;
      m_walk_failed  = 0;
      m_err_core     = '0;
      m_err_addr     = '0;
      m_busy         = 0;
      m_busy_op      = 0;
      m_busy_core    = 0;
      m_done         = 0;
      m_rejected     = 0;
      m_init_done    = 0;
      for (int c = 0; c < num_cores; c++) begin
        m_mode[c]        = 0;
        m_pf_enable[c]   = 0;
        m_rec_enable[c]  = 0;
        m_rec_error[c]   = 0;
        m_drain[c]       = 0;
        m_drained[c]     = 0;
        m_ring_base[c]   = '0;
        m_ring_log2[c]   = 10;
        m_ring_resets[c] = 0;
        for (int i = 0; i < CoreCnts; i++) m_core_cnt[c][i] = '0;
        t_issued[c]  = 0;
        t_used[c]    = 0;
        t_late[c]    = 0;
        t_evicted[c] = 0;
        t_la[c]      = 8;
        t_se[c]      = 2;
        t_windows[c] = 0;
      end
      for (int i = 0; i < GlobalCnts; i++) m_global_cnt[i] = '0;
      for (int i = 0; i < 4; i++) t_branch[i] = 0;
    endfunction

    function int clamp(int value, int low, int high);
      if (value < low) return low;
      if (value > high) return high;
      return value;
    endfunction

    function logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value, logic [3:0] strobe);
      logic [31:0] result;
      for (int b = 0; b < 4; b++)
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
      return result;
    endfunction

    function logic [31:0] byte_mask(logic [3:0] strobe);
      logic [31:0] result;
      for (int b = 0; b < 4; b++) result[8*b+:8] = {8{strobe[b]}};
      return result;
    endfunction

    // Decoded model address
    function void decode(logic [15:0] addr, output int kind, output int core, output int offset);
      int word;
      word   = {addr[15:2], 2'b00};
      kind   = 0;
      core   = 0;
      offset = 0;
      if (word < 'h1000) begin
        offset = word;
        case (word)
          'h000, 'h004, 'h008, 'h010, 'h014, 'h018, 'h020, 'h024, 'h030, 'h034, 'h038, 'h040,
          'h044, 'h048, 'h050, 'h054:
          kind = 1;
          default: if (word >= 'h100 && word <= 'h120) kind = 4;
        endcase
      end else if (word < 'h2000) begin
        core   = (word - 'h1000) / 'h100;
        offset = word % 'h100;
        if (core < num_cores) begin
          if (offset inside {'h00, 'h04, 'h08, 'h0c, 'h10}) kind = 2;
          else if (offset >= 'h40 && offset <= 'h8c) kind = 3;
        end
      end
    endfunction

    function logic [31:0] model_value(logic [15:0] addr);
      int          kind;
      int          core;
      int          offset;
      logic [31:0] value;
      decode(addr, kind, core, offset);
      value = '0;
      case (kind)
        1: begin
          case (offset)
            'h000:   value = 32'h4450_4631;
            'h004: begin
              value[7:0]   = 8'(num_cores);
              value[15:8]  = 8'(num_streams);
              value[23:16] = 8'(pbuf_lines);
              value[28:24] = 5'($clog2(index_entries));
            end
            'h008:   value[0] = m_enable;
            'h010:   value[31:12] = m_table_base[19:0];
            'h014:   value[13:0] = m_table_base[33:20];
            'h018:   value = 32'(m_table_log2);
            'h020: begin
              value[0]     = m_pin_la;
              value[8:4]   = 5'(m_la);
              value[12]    = m_pin_se;
              value[18:16] = 3'(m_se);
              value[27:24] = 4'(m_kill);
            end
            'h024: begin
              value[3:0]   = 4'(m_used_hi);
              value[11:8]  = 4'(m_used_lo);
              value[19:16] = 4'(m_late_hi);
            end
            'h034:   value = m_arg;
            'h038: begin
              value[0] = m_busy;
              value[1] = m_done;
              value[2] = m_rejected;
              value[3] = m_init_done;
              value[4] = m_walk_failed;
              for (int c = 0; c < num_cores; c++) value[16+c] = m_drained[c];
            end
            'h040: begin
              value[0]     = m_err_valid;
              value[1]     = m_err_overflow;
              value[6:4]   = m_err_kind;
              value[11:8]  = m_err_core;
              value[13:12] = m_err_src;
            end
            'h044:   value = m_err_addr[31:0];
            'h048:   value[13:0] = m_err_addr[45:32];
            'h050:   value[1:0] = m_irq_enable;
            'h054:   value[1:0] = m_irq_status;
            default: value = '0;
          endcase
        end
        2: begin
          case (offset)
            'h00: begin
              value[1:0] = 2'(m_mode[core]);
              value[4]   = m_pf_enable[core];
              value[8]   = m_rec_enable[core];
            end
            'h04:    value[31:12] = m_ring_base[core][19:0];
            'h08:    value[13:0] = m_ring_base[core][33:20];
            'h0c:    value = 32'(m_ring_log2[core]);
            'h10: begin
              value[0]     = m_rec_error[core];
              value[8:4]   = 5'(m_pin_la ? m_la : t_la[core]);
              value[14:12] = 3'(m_pin_se ? m_se : t_se[core]);
              value[16]    = m_drained[core];
            end
            default: value = '0;
          endcase
        end
        3:       value = m_core_cnt[core][(offset-'h40)/4];
        4:       value = m_global_cnt[(offset-'h100)/4];
        default: value = '0;
      endcase
      return value;
    endfunction

    function bit model_mapped(logic [15:0] addr);
      int kind;
      int core;
      int offset;
      decode(addr, kind, core, offset);
      return kind != 0;
    endfunction

    // Throttle field write
    function void model_throttle(logic [31:0] value);
      m_pin_la = value[0];
      m_la     = clamp(int'(value[8:4]), 1, 16);
      m_pin_se = value[12];
      m_se     = int'(value[18:16]);
      m_kill   = int'(value[27:24]);
      for (int c = 0; c < num_cores; c++) begin
        if (m_pin_la) t_la[c] = m_la;
        if (m_pin_se) t_se[c] = m_se;
      end
    endfunction

    function void model_command(logic [31:0] value);
      int op;
      int core;
      op   = int'(value[2:0]);
      core = int'(value[11:8]);
      if (op == 0) return;
      if (m_busy || op > OpDrain || (op == OpDrain && core >= num_cores)) begin
        m_rejected = 1;
        return;
      end
      m_busy        = 1;
      m_walk_failed = 0;
      m_busy_op     = op;
      m_busy_core   = core;
      if (op == OpDrain) m_drain[core] = 1;
    endfunction

    function void model_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe);
      int          kind;
      int          core;
      int          offset;
      logic [31:0] merged;
      logic [31:0] w1c;
      decode(addr, kind, core, offset);
      merged = merge(model_value(addr), data, strobe);
      w1c    = data & byte_mask(strobe);
      if (kind == 1) begin
        case (offset)
          'h008:   m_enable = merged[0];
          'h010:   m_table_base[19:0] = merged[31:12];
          'h014:   m_table_base[33:20] = merged[13:0];
          'h018:   m_table_log2 = clamp(int'(merged[4:0]), table_log2_min, 24);
          'h020:   model_throttle(merged);
          'h024: begin
            m_used_hi = int'(merged[3:0]);
            m_used_lo = int'(merged[11:8]);
            m_late_hi = int'(merged[19:16]);
          end
          'h030:   model_command(w1c);
          'h034:   m_arg = merged;
          'h038: begin
            if (w1c[1]) m_done = 0;
            if (w1c[2]) m_rejected = 0;
          end
          'h040: begin
            if (w1c[0]) m_err_valid = 0;
            if (w1c[1]) m_err_overflow = 0;
          end
          'h050:   m_irq_enable = merged[1:0];
          'h054:   m_irq_status = m_irq_status & ~w1c[1:0];
          default: ;
        endcase
      end else if (kind == 2) begin
        case (offset)
          'h00: begin
            m_mode[core]      = (merged[1:0] == 2'd3) ? 0 : int'(merged[1:0]);
            m_pf_enable[core] = merged[4];
            if (strobe[1]) begin
              if (data[8]) begin
                if (!m_rec_enable[core]) m_ring_resets[core]++;
                m_rec_enable[core] = 1;
                m_rec_error[core]  = 0;
                if (m_drained[core]) begin
                  m_drain[core]   = 0;
                  m_drained[core] = 0;
                end
              end else begin
                m_rec_enable[core] = 0;
              end
            end
          end
          'h04: begin
            m_ring_base[core][19:0] = merged[31:12];
            m_ring_resets[core]++;
          end
          'h08: begin
            m_ring_base[core][33:20] = merged[13:0];
            m_ring_resets[core]++;
          end
          'h0c: begin
            m_ring_log2[core] = clamp(int'(merged[4:0]), 6, 24);
            m_ring_resets[core]++;
          end
          default: ;
        endcase
      end
    endfunction

    function void model_finish(bit walk_failed = 0);
      if (m_busy_op != OpDrain) m_walk_failed = walk_failed;
      if (m_busy_op == OpInvAll) m_init_done = 1;
      if (m_busy_op == OpDrain) m_drained[m_busy_core] = 1;
      m_busy          = 0;
      m_done          = 1;
      m_irq_status[1] = 1;
    endfunction

    function void model_error(int core, logic [45:0] addr, logic [2:0] kind, logic [1:0] src = 0);
      if (m_err_valid) begin
        m_err_overflow = 1;
      end else begin
        m_err_valid = 1;
        m_err_core  = 4'(core);
        m_err_addr  = addr;
        m_err_kind  = kind;
        m_err_src   = src;
      end

      // Walk error disables nothing
      if (core < num_cores && src != 2'd3) begin
        m_rec_enable[core] = 0;
        m_rec_error[core]  = 1;
      end
      m_irq_status[0] = 1;
      m_global_cnt[7] += 1;
    endfunction

    function int window_part(int shift);
      return (shift >= 7) ? 0 : 64 / (1 << shift);
    endfunction

    // late_hi at least one
    function int late_part(int shift);
      return (window_part(shift) < 1) ? 1 : window_part(shift);
    endfunction

    function int saturate(int value);
      return (value > 127) ? 127 : value;
    endfunction

    // Throttle events of core
    function void model_thr_cycle(int c, int issued, int used, int late, int evicted);
      int sum;
      int u;
      int l;
      int e;
      bit inaccurate;
      bit thrashing;
      bit running_late;
      sum = t_issued[c] + issued;
      u   = saturate(t_used[c] + used);
      l   = saturate(t_late[c] + late);
      e   = saturate(t_evicted[c] + evicted);
      if (sum < 64) begin
        t_issued[c]  = sum;
        t_used[c]    = u;
        t_late[c]    = l;
        t_evicted[c] = e;
        return;
      end
      t_issued[c]  = sum - 64;
      t_used[c]    = 0;
      t_late[c]    = 0;
      t_evicted[c] = 0;
      t_windows[c]++;
      inaccurate = u + l < window_part(m_used_lo);
      thrashing = !inaccurate && e >= late_part(m_late_hi);
      running_late = !inaccurate && !thrashing && u + l >= 64 - window_part(m_used_hi) &&
          l >= late_part(m_late_hi);
      if (inaccurate) t_branch[0]++;
      else if (thrashing) t_branch[1]++;
      else if (running_late) t_branch[2]++;
      else t_branch[3]++;
      if (!m_pin_la) begin
        if (inaccurate || thrashing) t_la[c] = clamp(t_la[c] - 1, 1, 16);
        else if (running_late) t_la[c] = clamp(t_la[c] + 1, 1, 16);
      end
      if (!m_pin_se) begin
        if (inaccurate) t_se[c] = clamp(t_se[c] + 1, 0, 7);
        else if (!thrashing) t_se[c] = clamp(t_se[c] - 1, 0, 7);
      end
    endfunction

    function void fail(string message);
      errors++;
      $display("ERROR [%0t] %s", $time, message);
      if (errors >= 20) begin
        $fatal(1, "too many errors");
      end
    endfunction

    function void check_eq(string what, longint seen, longint expected);
      if (seen != expected) begin
        fail($sformatf("%s: seen 0x%0h expected 0x%0h", what, seen, expected));
      end
    endfunction

    function void check_outputs(
        csr_cfg_t cfg, maint_t maint, logic [MaxCores-1:0] rec_active,
        logic [MaxCores-1:0] pf_active, lookahead_t [MaxCores-1:0] lookahead,
        sample_exp_t [MaxCores-1:0] sample_exp, logic irq, int ring_reset_pulses[MaxCores]);
      check_eq("cfg.enable", cfg.enable, m_enable);
      check_eq("cfg.table_base", cfg.table_base, m_table_base);
      check_eq("cfg.table_log2", cfg.table_log2, m_table_log2);
      check_eq("cfg.pin_lookahead", cfg.pin_lookahead, m_pin_la);
      check_eq("cfg.lookahead", cfg.lookahead, m_la);
      check_eq("cfg.pin_sample", cfg.pin_sample, m_pin_se);
      check_eq("cfg.sample_exp", cfg.sample_exp, m_se);
      check_eq("cfg.kill_threshold", cfg.kill_threshold, m_kill);
      check_eq("cfg.used_hi_shift", cfg.used_hi_shift, m_used_hi);
      check_eq("cfg.used_lo_shift", cfg.used_lo_shift, m_used_lo);
      check_eq("cfg.late_hi_shift", cfg.late_hi_shift, m_late_hi);
      for (int c = 0; c < num_cores; c++) begin
        bit rec_expected;
        bit pf_expected;
        check_eq($sformatf("cfg.mode[%0d]", c), cfg.mode[c], m_mode[c]);
        check_eq($sformatf("cfg.pf_enable[%0d]", c), cfg.pf_enable[c], m_pf_enable[c]);
        check_eq($sformatf("cfg.ring_base[%0d]", c), cfg.ring_base[c], m_ring_base[c]);
        check_eq($sformatf("cfg.ring_log2[%0d]", c), cfg.ring_log2[c], m_ring_log2[c]);
        check_eq($sformatf("maint.drain[%0d]", c), maint.drain[c], m_drain[c]);
        check_eq($sformatf("ring_reset pulses core %0d", c), ring_reset_pulses[c],
                 m_ring_resets[c]);
        rec_expected = m_enable && m_mode[c] != 0 && m_rec_enable[c] && !m_drain[c] && m_init_done;
        pf_expected  = m_enable && m_pf_enable[c] && m_init_done && !(m_busy && m_busy_op == OpInvAll);
        check_eq($sformatf("rec_active[%0d]", c), rec_active[c], rec_expected);
        check_eq($sformatf("pf_active[%0d]", c), pf_active[c], pf_expected);
        check_eq($sformatf("lookahead[%0d]", c), lookahead[c], m_pin_la ? m_la : t_la[c]);
        check_eq($sformatf("sample_exp[%0d]", c), sample_exp[c], m_pin_se ? m_se : t_se[c]);
      end
      check_eq("irq", irq, (m_irq_status & m_irq_enable) != 0);
    endfunction

  endclass

endpackage
