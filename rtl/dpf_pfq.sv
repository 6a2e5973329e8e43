// ============================================================================
// dpf_pfq.sv : Prefetch arbiter and in-flight table
// ============================================================================

module dpf_pfq
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg          = DefaultCfg,
  parameter type      lookup_req_t = dpf_pkg::lookup_req_t,
  parameter type      llc_req_t    = dpf_pkg::llc_req_t,
  parameter type      llc_rsp_t    = dpf_pkg::llc_rsp_t
) (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,
  input  maint_t                                                 maint_i,
  input  head_cand_t      [TrigLanes-1:0]                        head_i,
  input  pf_cand_t        [Cfg.NumCores-1:0]                     cand_i,
  output logic            [Cfg.NumCores-1:0]                     cand_ready_o,
  output pf_event_t       [Cfg.NumCores-1:0]                     cand_drop_o,
  output pf_event_t       [TrigLanes-1:0]                        head_drop_o,
  input  rsv_req_t        [TrigLanes-1:0]                        rsv_req_i,
  output logic            [TrigLanes-1:0]                        rsv_gnt_o,
  input  lookup_req_t     [Cfg.NumCores-1:0]                     lookup_req_i,
  input  logic                                                   port_ready_i,
  input  pbuf_lookup_t    [Cfg.NumCores-1:0]                     lookup_i,
  output line_addr_t      [Cfg.NumCores-1:0][PbufProbes-1:0]     probe_addr_o,
  input  logic            [Cfg.NumCores-1:0][PbufProbes-1:0]     probe_hit_i,
  input  pbuf_idx_t       [Cfg.NumCores-1:0][NumLlcPorts-1:0]    pbuf_free_i,
  output pbuf_alloc_t     [Cfg.NumCores-1:0][NumLlcPorts-1:0]    alloc_o,
  input  pbuf_idx_t       [Cfg.NumCores-1:0][NumLlcPorts-1:0]    alloc_line_i,
  output pbuf_fill_t      [Cfg.NumCores-1:0][NumLlcPorts-1:0]    fill_o,
  input  stream_realloc_t [StreamAllocLanes-1:0]                 realloc_i,
  output llc_req_t        [NumLlcPorts-1:0]                      llc_req_o,
  input  llc_rsp_t        [NumLlcPorts-1:0]                      llc_rsp_i,
  output pfq_core_cnt_t   [Cfg.NumCores-1:0]                     cnt_o,
  output err_cnt_t                                               err_cnt_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned NumCores       = Cfg.NumCores;
  localparam int unsigned CountWidth     = $clog2(Cfg.InflightMax + 1);
  localparam int unsigned CreditWidth    = $clog2(Cfg.LlcCredits + 1);
  localparam int unsigned RsvWidth       = 2;
  localparam int unsigned RsvTotalWidth  = RsvWidth + 1;
  localparam int unsigned LineCountWidth = PbufIdxWidth + 2;
  localparam int unsigned Queries        = TrigLanes + NumLlcPorts;

  // Spare resources kept for reservations by ordinary candidates
  localparam int unsigned InflightSpare  = 4;
  localparam int unsigned LineSpare      = 1;
  // One credit beyond the held reservations covers a grant in the same cycle
  localparam int unsigned CreditSpare    = 1;

  typedef logic [NumCores-1:0]       core_vec_t;
  typedef logic [RsvWidth-1:0]       rsv_count_t;
  typedef logic [CreditWidth-1:0]    credit_t;
  typedef logic [LineCountWidth-1:0] line_count_t;

  typedef struct packed {
    line_addr_t    addr;
    core_id_t      core;
    inflight_idx_t id;
    stream_id_t    stream;
    gen_t          gen;
  } issue_t;

  typedef struct packed {
    stream_id_t stream;
    gen_t       gen;
  } drop_t;

  typedef struct packed {
    core_id_t      core;
    pbuf_idx_t     line;
    inflight_idx_t id;
    logic          poison;
  } fill_ctrl_t;

  // Lowest set bit at or above the priority mask, else lowest overall
  function automatic core_vec_t rr_pick(core_vec_t req, core_vec_t mask);
    core_vec_t masked;
    masked = req & mask;
    if (masked != '0) begin
      return masked & ~(masked - 1'b1);
    end
    return req & ~(req - 1'b1);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  rsv_count_t [TrigLanes-1:0]               rsv_lane_q;
  rsv_count_t [NumCores-1:0][TrigLanes-1:0] rsv_bank_q;
  logic       [RsvTotalWidth-1:0]           rsv_total_q;
  credit_t    [NumLlcPorts-1:0]             credit_q;

  core_vec_t                                main_valid_q;
  pf_cand_t   [NumCores-1:0]                main_q;
  core_vec_t                                skid_valid_q;
  pf_cand_t   [NumCores-1:0]                skid_q;
  core_vec_t                                ready_q;
  core_vec_t                                rr_mask_q;
  core_vec_t                                miss_valid_q;
  line_addr_t [NumCores-1:0]                miss_addr_q;

  logic       [NumLlcPorts-1:0]             issue_valid_q;
  issue_t     [NumLlcPorts-1:0]             issue_q;
  core_vec_t                                cand_drop_valid_q;
  drop_t      [NumCores-1:0]                cand_drop_q;
  logic       [TrigLanes-1:0]               head_drop_valid_q;
  drop_t      [TrigLanes-1:0]               head_drop_q;
  logic       [NumLlcPorts-1:0]             fill_valid_q;
  fill_ctrl_t [NumLlcPorts-1:0]             fill_q;
  line_data_t [NumLlcPorts-1:0]             fill_data_q;
  logic       [1:0]                         stray_q;

  // ==========================================================================
  // Lookup handshakes and reallocation
  // ==========================================================================

  core_vec_t raw_lookup;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      raw_lookup[c] = lookup_req_i[c].valid && port_ready_i;
    end
  end

  // Ordinary candidates of a reallocated stream belong to its old context
  // and leave without an event, in the input registers and at the handshake
  core_vec_t main_kill;
  core_vec_t skid_kill;
  core_vec_t take_kill;

  always_comb begin
    main_kill = '0;
    skid_kill = '0;
    take_kill = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned k = 0; k < StreamAllocLanes; k++) begin
        if (realloc_i[k].valid) begin
          main_kill[c] = main_kill[c] || (realloc_i[k].stream == main_q[c].stream);
          skid_kill[c] = skid_kill[c] || (realloc_i[k].stream == skid_q[c].stream);
          take_kill[c] = take_kill[c] || (realloc_i[k].stream == cand_i[c].stream);
        end
      end
    end
  end

  // ==========================================================================
  // Shared checks
  // ==========================================================================

  logic          [CountWidth-1:0]               inflight_free;
  inflight_idx_t [NumLlcPorts-1:0]              free_idx;
  line_addr_t    [Queries-1:0]                  query_addr;
  core_id_t      [Queries-1:0]                  query_core;
  logic          [Queries-1:0]                  filter_hit;
  logic          [Queries-1:0]                  inflight_hit;

  logic          [NumCores-1:0][NumLlcPorts-1:0] issuing;
  logic          [NumCores-1:0][NumLlcPorts-1:0] bank_rsv_room;
  logic          [NumCores-1:0][NumLlcPorts-1:0] bank_ord_room;

  // Lines of a bank already promised to reservations or to this cycle's
  // requests are not yet counted as pending by the buffer
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        line_count_t committed;
        issuing[c][p]       = issue_valid_q[p] && (issue_q[p].core == core_id_t'(c));
        committed           = line_count_t'(rsv_bank_q[c][p]) + line_count_t'(issuing[c][p]);
        bank_rsv_room[c][p] = line_count_t'(pbuf_free_i[c][p]) > committed;
        bank_ord_room[c][p] = line_count_t'(pbuf_free_i[c][p]) >=
                              committed + line_count_t'(LineSpare + 1);
      end
    end
  end

  // ==========================================================================
  // Reservations
  // ==========================================================================

  logic [TrigLanes-1:0] rsv_credit_ok;
  logic [TrigLanes-1:0] rsv_bank_ok;
  logic                 rsv_inflight_one;
  logic                 rsv_inflight_two;
  logic [TrigLanes-1:0] rsv_release;

  assign rsv_inflight_one = 32'(inflight_free) > 32'(rsv_total_q);
  assign rsv_inflight_two = 32'(inflight_free) > 32'(rsv_total_q) + 1;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      rsv_credit_ok[l] = credit_q[l] > credit_t'(rsv_lane_q[l]);
      rsv_bank_ok[l]   = 1'b0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (rsv_req_i[l].core == core_id_t'(c)) begin
          rsv_bank_ok[l] = bank_rsv_room[c][l];
        end
      end
      rsv_release[l] = head_i[l].valid;
    end
  end

  // Lane 1 counts the in-flight entry taken by lane 0
  assign rsv_gnt_o[0] = rsv_req_i[0].valid && rsv_inflight_one &&
                        rsv_credit_ok[0] && rsv_bank_ok[0];
  assign rsv_gnt_o[1] = rsv_req_i[1].valid &&
                        (rsv_gnt_o[0] ? rsv_inflight_two : rsv_inflight_one) &&
                        rsv_credit_ok[1] && rsv_bank_ok[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_lane_q  <= '0;
      rsv_bank_q  <= '0;
      rsv_total_q <= '0;
    end else begin
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        rsv_lane_q[l] <= rsv_lane_q[l] + rsv_count_t'(rsv_gnt_o[l]) - rsv_count_t'(rsv_release[l]);
        for (int unsigned c = 0; c < NumCores; c++) begin
          rsv_bank_q[c][l] <= rsv_bank_q[c][l] +
                              rsv_count_t'(rsv_gnt_o[l] && (rsv_req_i[l].core == core_id_t'(c))) -
                              rsv_count_t'(rsv_release[l] && (head_i[l].core == core_id_t'(c)));
        end
      end
      rsv_total_q <= rsv_total_q + RsvTotalWidth'(rsv_gnt_o[0]) + RsvTotalWidth'(rsv_gnt_o[1]) -
                     RsvTotalWidth'(rsv_release[0]) - RsvTotalWidth'(rsv_release[1]);
    end
  end

  // ==========================================================================
  // Head candidates
  // ==========================================================================

  logic       [TrigLanes-1:0] head_issue;
  logic       [TrigLanes-1:0] head_probe;
  logic       [TrigLanes-1:0] head_demand;
  logic       [TrigLanes-1:0] head_drop;
  logic       [TrigLanes-1:0] head_select;
  core_vec_t                  head_core;

  always_comb begin
    head_core = '0;
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      logic       raw_valid;
      line_addr_t raw_addr;
      logic       lookup_valid;
      line_addr_t lookup_addr;
      logic       miss_valid;
      line_addr_t miss_addr;
      head_issue[l] = head_i[l].valid && head_i[l].issue;
      head_probe[l] = 1'b0;
      raw_valid     = 1'b0;
      raw_addr      = '0;
      lookup_valid  = 1'b0;
      lookup_addr   = '0;
      miss_valid    = 1'b0;
      miss_addr     = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (head_i[l].core == core_id_t'(c)) begin
          head_probe[l] = probe_hit_i[c][l];
          raw_valid     = raw_lookup[c];
          raw_addr      = lookup_req_i[c].addr;
          lookup_valid  = lookup_i[c].valid;
          lookup_addr   = lookup_i[c].addr;
          miss_valid    = miss_valid_q[c];
          miss_addr     = miss_addr_q[c];
          head_core[c]  = head_core[c] || head_issue[l];
        end
      end
      head_demand[l] = (raw_valid && (raw_addr == head_i[l].addr)) ||
                       (lookup_valid && (lookup_addr == head_i[l].addr)) ||
                       (miss_valid && (miss_addr == head_i[l].addr));
    end
  end

  always_comb begin

    head_drop[0]   = head_issue[0] &&
                     (filter_hit[0] || inflight_hit[0] || head_probe[0] || head_demand[0]);
    head_select[0] = head_issue[0] && !head_drop[0];
    head_drop[1]   = head_issue[1] &&
                     (filter_hit[1] || inflight_hit[1] || head_probe[1] || head_demand[1] ||
                      (head_select[0] && (head_i[0].addr == head_i[1].addr)));
    head_select[1] = head_issue[1] && !head_drop[1];
  end

  // ==========================================================================
  // Ordinary candidates
  // ==========================================================================

  // Checks local to one core run on every waiting candidate. A lookup
  // handshaked in this cycle or the one before stops a request of the next
  // cycle, and the older demand miss check is kept as well.
  core_vec_t local_drop;
  core_vec_t local_kill;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      logic demand_raw;
      logic demand_now;
      logic demand_prev;
      demand_raw    = raw_lookup[c] && (lookup_req_i[c].addr == main_q[c].addr);
      demand_now    = lookup_i[c].valid && (lookup_i[c].addr == main_q[c].addr);
      demand_prev   = miss_valid_q[c] && (miss_addr_q[c] == main_q[c].addr);
      local_kill[c] = main_valid_q[c] && main_kill[c];
      local_drop[c] = main_valid_q[c] && !local_kill[c] &&
                      (probe_hit_i[c][PbufProbes-1] || demand_raw || demand_now || demand_prev);
    end
  end

  // A port held by a head is not offered to ordinary candidates, even when
  // the head is dropped, to keep the filter out of the arbitration path
  logic                   [NumLlcPorts-1:0] port_open;
  logic                                     ord_inflight_one;
  logic                                     ord_inflight_two;
  core_vec_t              [NumLlcPorts-1:0] win_req;
  core_vec_t              [NumLlcPorts-1:0] win;
  logic                   [NumLlcPorts-1:0] win_valid;
  pf_cand_t               [NumLlcPorts-1:0] win_cand;
  core_id_t               [NumLlcPorts-1:0] win_core;
  logic                   [NumLlcPorts-1:0] win_local_drop;
  logic                   [NumLlcPorts-1:0] win_kill;
  logic                   [NumLlcPorts-1:0] win_drop;
  logic                   [NumLlcPorts-1:0] win_select;

  assign ord_inflight_one = 32'(inflight_free) >= 32'(rsv_total_q) + InflightSpare + 1;
  assign ord_inflight_two = 32'(inflight_free) >= 32'(rsv_total_q) + InflightSpare + 2;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      port_open[p] = !head_issue[p] &&
                     (32'(credit_q[p]) >= 32'(rsv_lane_q[p]) + CreditSpare + 1);
    end

    for (int unsigned c = 0; c < NumCores; c++) begin
      win_req[0][c] = main_valid_q[c] && !head_core[c] && bank_ord_room[c][0];
    end
    win_req[0]   = port_open[0] && ord_inflight_one ? win_req[0] : '0;
    win[0]       = rr_pick(win_req[0], rr_mask_q);
    win_valid[0] = win_req[0] != '0;

    for (int unsigned c = 0; c < NumCores; c++) begin
      win_req[1][c] = main_valid_q[c] && !head_core[c] && bank_ord_room[c][1] && !win[0][c];
    end
    win_req[1]   = port_open[1] && (win_valid[0] ? ord_inflight_two : ord_inflight_one) ?
                   win_req[1] : '0;
    win[1]       = rr_pick(win_req[1], rr_mask_q);
    win_valid[1] = win_req[1] != '0;

    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      win_cand[p]       = '0;
      win_core[p]       = '0;
      win_local_drop[p] = 1'b0;
      win_kill[p]       = 1'b0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (win[p][c]) begin
          win_cand[p]       = main_q[c];
          win_core[p]       = core_id_t'(c);
          win_local_drop[p] = local_drop[c];
          win_kill[p]       = local_kill[c];
        end
      end
    end
  end

  // Drop rules for the two winners, then the equal-line rule in rank order
  logic [NumLlcPorts-1:0] win_eq_head;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      win_eq_head[p] = (head_select[0] && (head_i[0].addr == win_cand[p].addr)) ||
                       (head_select[1] && (head_i[1].addr == win_cand[p].addr));
    end
    win_drop[0]   = win_valid[0] && !win_kill[0] &&
                    (filter_hit[TrigLanes] || inflight_hit[TrigLanes] || win_local_drop[0] ||
                     win_eq_head[0]);
    win_select[0] = win_valid[0] && !win_kill[0] && !win_drop[0];
    win_drop[1]   = win_valid[1] && !win_kill[1] &&
                    (filter_hit[TrigLanes+1] || inflight_hit[TrigLanes+1] || win_local_drop[1] ||
                     win_eq_head[1] || (win_select[0] && (win_cand[0].addr == win_cand[1].addr)));
    win_select[1] = win_valid[1] && !win_kill[1] && !win_drop[1];
  end

  // ==========================================================================
  // Filter and in-flight match
  // ==========================================================================

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      query_addr[l] = head_i[l].addr;
      query_core[l] = head_i[l].core;
    end
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      query_addr[TrigLanes+p] = win_cand[p].addr;
      query_core[TrigLanes+p] = win_core[p];
    end
  end

  logic       [NumLlcPorts-1:0] insert_valid;
  core_id_t   [NumLlcPorts-1:0] insert_core;
  line_addr_t [NumLlcPorts-1:0] insert_addr;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      insert_valid[p] = issue_valid_q[p];
      insert_core[p]  = issue_q[p].core;
      insert_addr[p]  = issue_q[p].addr;
    end
  end

  dpf_pfq_filter #(
    .Cfg   (Cfg),
    .Reads (Queries),
    .Writes(NumLlcPorts)
  ) u_filter (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (maint_i.inv_all),
    .rd_core_i (query_core),
    .rd_addr_i (query_addr),
    .rd_hit_o  (filter_hit),
    .wr_valid_i(insert_valid),
    .wr_core_i (insert_core),
    .wr_addr_i (insert_addr)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic          [NumLlcPorts-1:0] issue_valid_d;
  issue_t        [NumLlcPorts-1:0] issue_d;
  logic          [NumLlcPorts-1:0] line_valid;
  pbuf_idx_t     [NumLlcPorts-1:0] line_alloc;
  inflight_idx_t [NumLlcPorts-1:0] line_idx;

  // Port 0 takes the lowest free entry and port 1 the highest
  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      issue_valid_d[p] = head_select[p] || win_select[p];
      issue_d[p]       = '0;
      if (head_select[p]) begin
        issue_d[p].addr   = head_i[p].addr;
        issue_d[p].core   = head_i[p].core;
        issue_d[p].stream = head_i[p].stream;
        issue_d[p].gen    = head_i[p].gen;
      end else begin
        issue_d[p].addr   = win_cand[p].addr;
        issue_d[p].core   = win_core[p];
        issue_d[p].stream = win_cand[p].stream;
        issue_d[p].gen    = win_cand[p].gen;
      end
      issue_d[p].id = free_idx[p];
    end
  end

  // Buffer line returned in the request cycle
  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      line_valid[p] = issue_valid_q[p];
      line_idx[p]   = issue_q[p].id;
      line_alloc[p] = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (issuing[c][p]) begin
          line_alloc[p] = alloc_line_i[c][p];
        end
      end
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic          [NumLlcPorts-1:0] rsp_valid;
  inflight_idx_t [NumLlcPorts-1:0] rsp_idx;
  logic          [NumLlcPorts-1:0] rsp_hit;
  core_id_t      [NumLlcPorts-1:0] rsp_core;
  pbuf_idx_t     [NumLlcPorts-1:0] rsp_line;
  logic          [NumLlcPorts-1:0] rsp_credit;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      rsp_valid[p]  = llc_rsp_i[p].valid;
      rsp_idx[p]    = llc_rsp_i[p].id;
      rsp_credit[p] = llc_rsp_i[p].credit;
    end
  end

  dpf_pfq_inflight #(
    .Cfg    (Cfg),
    .Queries(Queries)
  ) u_inflight (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .free_count_o (inflight_free),
    .free_idx_o   (free_idx),
    .alloc_valid_i(issue_valid_d),
    .alloc_core_i ({issue_d[1].core, issue_d[0].core}),
    .alloc_addr_i ({issue_d[1].addr, issue_d[0].addr}),
    .line_valid_i (line_valid),
    .line_idx_i   (line_idx),
    .line_i       (line_alloc),
    .query_addr_i (query_addr),
    .query_hit_o  (inflight_hit),
    .rsp_valid_i  (rsp_valid),
    .rsp_idx_i    (rsp_idx),
    .rsp_hit_o    (rsp_hit),
    .rsp_core_o   (rsp_core),
    .rsp_line_o   (rsp_line)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  core_vec_t leave;
  core_vec_t accept;
  core_vec_t keep;
  core_vec_t issued_ord;
  core_vec_t win_drop_core;
  core_vec_t rr_last;

  always_comb begin
    issued_ord    = '0;
    win_drop_core = '0;
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      issued_ord    = issued_ord | (win_select[p] ? win[p] : '0);
      win_drop_core = win_drop_core | (win_drop[p] ? win[p] : '0);
    end
    leave   = issued_ord | win_drop_core | local_drop | local_kill;
    accept  = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      accept[c] = cand_i[c].valid && ready_q[c] && !take_kill[c];
      keep[c]   = skid_valid_q[c] && !skid_kill[c];
    end
    rr_last = win_valid[1] ? win[1] : win[0];
  end

  // Input stage of two entries per core, so a registered ready keeps one
  // candidate per core per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= '0;
      skid_valid_q <= '0;
      ready_q      <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (!main_valid_q[c] || leave[c]) begin
          main_valid_q[c] <= keep[c] || accept[c];
          skid_valid_q[c] <= 1'b0;
          ready_q[c]      <= 1'b1;
        end else begin
          skid_valid_q[c] <= keep[c] || accept[c];
          ready_q[c]      <= !(keep[c] || accept[c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (!main_valid_q[c] || leave[c]) begin
        main_q[c] <= keep[c] ? skid_q[c] : cand_i[c];
      end else if (accept[c]) begin
        skid_q[c] <= cand_i[c];
      end
    end
  end

  // Priority moves past the last winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_mask_q <= '1;
    end else if (win_valid != '0) begin
      rr_mask_q <= (rr_last[NumCores-1]) ? '1 : ~((rr_last << 1) - 1'b1);
    end
  end

  // Demand misses of the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_valid_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        miss_valid_q[c] <= lookup_i[c].valid && !lookup_i[c].hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      miss_addr_q[c] <= lookup_i[c].addr;
    end
  end

  // Requests, credits and drop events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q     <= '0;
      cand_drop_valid_q <= '0;
      head_drop_valid_q <= '0;
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        credit_q[p] <= credit_t'(Cfg.LlcCredits);
      end
    end else begin
      issue_valid_q     <= issue_valid_d;
      cand_drop_valid_q <= main_valid_q & (local_drop | win_drop_core);
      head_drop_valid_q <= head_drop;
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        credit_q[p] <= credit_q[p] - credit_t'(issue_valid_d[p]) + credit_t'(rsp_credit[p]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    issue_q <= issue_d;
    for (int unsigned c = 0; c < NumCores; c++) begin
      cand_drop_q[c] <= '{stream: main_q[c].stream, gen: main_q[c].gen};
    end
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      head_drop_q[l] <= '{stream: head_i[l].stream, gen: head_i[l].gen};
    end
  end

  // Fills, one cycle after the response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= '0;
      stray_q      <= '0;
    end else begin
      fill_valid_q <= rsp_hit;
      stray_q <= 2'(rsp_valid[0] && !rsp_hit[0]) + 2'(rsp_valid[1] && !rsp_hit[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      fill_q[p] <= '{
        core:   rsp_core[p],
        line:   rsp_line[p],
        id:     rsp_idx[p],
        poison: llc_rsp_i[p].poison
      };
      if (rsp_valid[p]) begin
        fill_data_q[p] <= llc_rsp_i[p].data;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign cand_ready_o = ready_q;
  assign err_cnt_o    = '{stray: stray_q};

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      llc_req_o[p]       = '0;
      llc_req_o[p].valid = issue_valid_q[p];
      llc_req_o[p].addr  = issue_q[p].addr;
      llc_req_o[p].core  = issue_q[p].core;
      llc_req_o[p].id    = issue_q[p].id;
    end
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      head_drop_o[l] = '{
        valid:  head_drop_valid_q[l],
        kind:   EvDropped,
        stream: head_drop_q[l].stream,
        gen:    head_drop_q[l].gen
      };
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      cand_drop_o[c] = '{
        valid:  cand_drop_valid_q[c],
        kind:   EvDropped,
        stream: cand_drop_q[c].stream,
        gen:    cand_drop_q[c].gen
      };
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        probe_addr_o[c][l] = head_i[l].addr;
      end
      probe_addr_o[c][PbufProbes-1] = main_q[c].addr;
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        alloc_o[c][p] = '{
          valid:    issuing[c][p],
          addr:     issue_q[p].addr,
          inflight: issue_q[p].id,
          stream:   issue_q[p].stream,
          gen:      issue_q[p].gen
        };
        fill_o[c][p] = '{
          valid:    fill_valid_q[p] && (fill_q[p].core == core_id_t'(c)),
          line:     fill_q[p].line,
          inflight: fill_q[p].id,
          poison:   fill_q[p].poison,
          data:     fill_data_q[p]
        };
      end
      cnt_o[c].issued = 2'(issuing[c][0]) + 2'(issuing[c][1]);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{maint_i, lookup_req_i};

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar l = 0; l < TrigLanes; l++) begin : g_lane_checks
    a_rsv_port: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsv_req_i[l].valid |-> rsv_req_i[l].port == 1'(l))
      else $error("dpf_pfq: reservation port differs from its lane");
    a_head_port: assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_i[l].valid |-> head_i[l].port == 1'(l))
      else $error("dpf_pfq: head port differs from its lane");
    a_head_reserved: assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_i[l].valid |-> rsv_lane_q[l] != '0)
      else $error("dpf_pfq: head without a held reservation");
    a_rsv_no_wrap: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsv_gnt_o[l] && !rsv_release[l] |-> rsv_lane_q[l] != '1)
      else $error("dpf_pfq: reservation count overflow");
    a_head_credit: assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_issue[l] |-> credit_q[l] != '0 && inflight_free != '0)
      else $error("dpf_pfq: reserved head without a credit or an entry");
  end

  for (genvar p = 0; p < NumLlcPorts; p++) begin : g_port_checks
    a_credit_max: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credit_q[p]) <= Cfg.LlcCredits)
      else $error("dpf_pfq: more credits returned than issued");
    a_credit_covers: assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_q[p] >= credit_t'(rsv_lane_q[p]))
      else $error("dpf_pfq: held reservations exceed the credits");
    a_credit_used: assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_d[p] |-> credit_q[p] != '0)
      else $error("dpf_pfq: request without a credit");
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_core_checks
    a_cand_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_i[c].valid && !cand_ready_o[c] |=> cand_i[c].valid && $stable(cand_i[c]))
      else $error("dpf_pfq: candidate changed while not accepted");
    a_bank_covers: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(pbuf_free_i[c][0]) >= 32'(rsv_bank_q[c][0]) + 32'(issuing[c][0]) &&
      32'(pbuf_free_i[c][1]) >= 32'(rsv_bank_q[c][1]) + 32'(issuing[c][1]))
      else $error("dpf_pfq: buffer lines promised beyond the free count");
  end

  // No request for a line its core looked up one or two cycles before
  for (genvar c = 0; c < NumCores; c++) begin : g_demand_checks
    for (genvar p = 0; p < NumLlcPorts; p++) begin : g_port
      a_no_request_after_lookup: assert property (@(posedge clk_i) disable iff (!rst_ni)
        issuing[c][p] |->
          !($past(raw_lookup[c]) && ($past(lookup_req_i[c].addr) == issue_q[p].addr)) &&
          !($past(lookup_i[c].valid) && ($past(lookup_i[c].addr) == issue_q[p].addr)))
        else $error("dpf_pfq: request for a line of a recent lookup");
    end
  end

  a_inflight_covers: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(inflight_free) >= 32'(rsv_total_q))
    else $error("dpf_pfq: held reservations exceed the free in-flight entries");
  a_rsv_total: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rsv_total_q) == 32'(rsv_lane_q[0]) + 32'(rsv_lane_q[1]))
    else $error("dpf_pfq: reservation total differs from the lanes");
  a_ord_one_per_core: assert property (@(posedge clk_i) disable iff (!rst_ni)
    win_valid[1] |-> win[0] != win[1])
    else $error("dpf_pfq: two ordinary issues of one core");
  a_distinct_lines: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_q[0] && issue_valid_q[1] |-> issue_q[0].addr != issue_q[1].addr)
    else $error("dpf_pfq: one line requested twice in a cycle");
`endif

endmodule
