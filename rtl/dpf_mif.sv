// ============================================================================
// dpf_mif.sv : AXI4 metadata manager
// ============================================================================

module dpf_mif
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg       = DefaultCfg,
  parameter type      axi_req_t = dpf_pkg::axi_req_t,
  parameter type      axi_rsp_t = dpf_pkg::axi_rsp_t
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       hist_rd_req_valid_i,
  input  mif_req_t   hist_rd_req_i,
  output logic       hist_rd_req_ready_o,
  output logic       hist_rdata_valid_o,
  output mif_rdata_t hist_rdata_o,
  input  logic       hist_wr_req_valid_i,
  input  mif_req_t   hist_wr_req_i,
  output logic       hist_wr_req_ready_o,
  input  logic       hist_wdata_valid_i,
  input  mif_wdata_t hist_wdata_i,
  output logic       hist_wdata_ready_o,
  output logic       hist_wrsp_valid_o,
  output mif_wrsp_t  hist_wrsp_o,
  input  logic       idx_rd_req_valid_i,
  input  mif_req_t   idx_rd_req_i,
  output logic       idx_rd_req_ready_o,
  output logic       idx_rdata_valid_o,
  output mif_rdata_t idx_rdata_o,
  input  logic       idx_wr_req_valid_i,
  input  mif_req_t   idx_wr_req_i,
  output logic       idx_wr_req_ready_o,
  input  logic       idx_wdata_valid_i,
  input  mif_wdata_t idx_wdata_i,
  output logic       idx_wdata_ready_o,
  output logic       idx_wrsp_valid_o,
  output mif_wrsp_t  idx_wrsp_o,
  output axi_req_t   axi_req_o,
  input  axi_rsp_t   axi_rsp_i,
  output mif_err_t   err_o,
  output err_cnt_t   err_cnt_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumClients = 2;
  localparam int unsigned ClientHist = 0;
  localparam int unsigned ClientIdx = 1;
  localparam int unsigned NumRdIds = Cfg.AxiReadIds;
  localparam int unsigned NumWrIds = Cfg.AxiWriteIds;
  localparam int unsigned IdxRdIds = Cfg.AxiIndexReadIds;
  localparam int unsigned IdxWrIds = Cfg.AxiIndexWriteIds;
  localparam int unsigned HistWrIds = NumWrIds - IdxWrIds;
  localparam int unsigned WrIdW = $clog2(NumWrIds);
  localparam int unsigned NumErrSrc = NumRdIds + NumWrIds;
  localparam int unsigned ErrIdxW = $clog2(NumErrSrc);
  localparam int unsigned RdSlots = 4;
  localparam int unsigned GroupWidth = PhysAddrWidth - 8;
  localparam int unsigned GroupLines = 4;

  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [GroupLines-1:0] line_mask_t;
  typedef logic [NumWrIds-1:0] wr_vec_t;
  typedef logic [NumRdIds-1:0] rd_vec_t;
  typedef logic [WrIdW-1:0] wr_id_t;
  typedef logic [PhysAddrWidth-1:5] beat_addr_t;
  typedef logic [2:0] beat_len_t;

  // Owner record of one ID
  typedef struct packed {
    mif_tag_t   tag;
    core_id_t   core;
    phys_addr_t addr;
  } owner_t;

  // ==========================================================================
  // Client views
  // ==========================================================================

  logic       [NumClients-1:0] rd_valid;
  mif_req_t   [NumClients-1:0] rd_req;
  logic       [NumClients-1:0] rd_ready;
  logic       [NumClients-1:0] wr_valid;
  mif_req_t   [NumClients-1:0] wr_req;
  logic       [NumClients-1:0] wr_ready;
  logic       [NumClients-1:0] wdata_valid;
  mif_wdata_t [NumClients-1:0] wdata;
  logic       [NumClients-1:0] wdata_ready;

  assign rd_valid            = {idx_rd_req_valid_i, hist_rd_req_valid_i};
  assign rd_req              = {idx_rd_req_i, hist_rd_req_i};
  assign wr_valid            = {idx_wr_req_valid_i, hist_wr_req_valid_i};
  assign wr_req              = {idx_wr_req_i, hist_wr_req_i};
  assign wdata_valid         = {idx_wdata_valid_i, hist_wdata_valid_i};
  assign wdata               = {idx_wdata_i, hist_wdata_i};

  assign hist_rd_req_ready_o = rd_ready[ClientHist];
  assign idx_rd_req_ready_o  = rd_ready[ClientIdx];
  assign hist_wr_req_ready_o = wr_ready[ClientHist];
  assign idx_wr_req_ready_o  = wr_ready[ClientIdx];
  assign hist_wdata_ready_o  = wdata_ready[ClientHist];
  assign idx_wdata_ready_o   = wdata_ready[ClientIdx];

  // ==========================================================================
  // Granule footprint
  // ==========================================================================

  // Requests stay inside one 256-byte group, so a group address and a mask of
  // its four 64-byte lines describe every footprint.
  function automatic line_mask_t line_mask(logic [2:0] first_beat, beat_len_t beats_minus_one);
    logic       [1:0] first_line;
    logic       [1:0] last_line;
    line_mask_t       mask;
    first_line = 2'(first_beat >> 1);
    last_line  = 2'((first_beat + beats_minus_one) >> 1);
    for (int unsigned k = 0; k < GroupLines; k++) begin
      mask[k] = (2'(k) >= first_line) && (2'(k) <= last_line);
    end
    return mask;
  endfunction

  function automatic logic footprints_meet(beat_addr_t a_beat, beat_len_t a_len, beat_addr_t b_beat,
                                           beat_len_t b_len);
    return (a_beat[PhysAddrWidth-1:8] == b_beat[PhysAddrWidth-1:8]) &&
        ((line_mask(a_beat[7:5], a_len) & line_mask(b_beat[7:5], b_len)) != '0);
  endfunction

  beat_addr_t [NumClients-1:0] rd_beat;
  beat_len_t  [NumClients-1:0] rd_len;
  beat_addr_t [NumClients-1:0] wr_beat;
  beat_len_t  [NumClients-1:0] wr_len;

  for (genvar c = 0; c < NumClients; c++) begin : g_footprint
    assign rd_beat[c] = rd_req[c].addr[PhysAddrWidth-1:5];
    assign rd_len[c]  = rd_req[c].len[2:0];
    assign wr_beat[c] = wr_req[c].addr[PhysAddrWidth-1:5];
    assign wr_len[c]  = wr_req[c].len[2:0];
  end

  // ==========================================================================
  // Reset release
  // ==========================================================================

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Write footprint table
  // ==========================================================================

  wr_vec_t                     cam_valid_q;
  group_t                      cam_group_q [NumWrIds];
  line_mask_t                  cam_mask_q  [NumWrIds];
  wr_vec_t    [NumClients-1:0] rd_overlap;
  wr_vec_t    [NumClients-1:0] wr_overlap;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      for (int unsigned i = 0; i < NumWrIds; i++) begin
        rd_overlap[c][i] = cam_valid_q[i]
                        && (cam_group_q[i] == rd_beat[c][PhysAddrWidth-1:8])
                        && ((cam_mask_q[i] & line_mask(rd_beat[c][7:5], rd_len[c])) != '0);
        wr_overlap[c][i] = cam_valid_q[i]
                        && (cam_group_q[i] == wr_beat[c][PhysAddrWidth-1:8])
                        && ((cam_mask_q[i] & line_mask(wr_beat[c][7:5], wr_len[c])) != '0);
      end
    end
  end

  // ==========================================================================
  // ID pools
  // ==========================================================================

  rd_vec_t                  rd_free_q;
  rd_vec_t                  rd_sent_q;
  wr_vec_t                  wr_free_q;
  wr_vec_t                  wr_sent_q;
  rd_vec_t [NumClients-1:0] rd_pool;
  wr_vec_t [NumClients-1:0] wr_pool;
  axi_id_t [NumClients-1:0] rd_pick;
  wr_id_t  [NumClients-1:0] wr_pick;
  logic    [NumClients-1:0] rd_any_free;
  logic    [NumClients-1:0] wr_any_free;

  always_comb begin
    for (int unsigned i = 0; i < NumRdIds; i++) begin
      rd_pool[ClientIdx][i]  = (i < IdxRdIds);
      rd_pool[ClientHist][i] = (i >= IdxRdIds);
    end
    for (int unsigned i = 0; i < NumWrIds; i++) begin
      wr_pool[ClientIdx][i]  = (i >= HistWrIds);
      wr_pool[ClientHist][i] = (i < HistWrIds);
    end
  end

  // Lowest free ID of each pool
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      rd_pick[c]     = '0;
      wr_pick[c]     = '0;
      rd_any_free[c] = |(rd_free_q & rd_pool[c]);
      wr_any_free[c] = |(wr_free_q & wr_pool[c]);
      for (int i = NumRdIds - 1; i >= 0; i--) begin
        if (rd_free_q[i] && rd_pool[c][i]) begin
          rd_pick[c] = axi_id_t'(i);
        end
      end
      for (int i = NumWrIds - 1; i >= 0; i--) begin
        if (wr_free_q[i] && wr_pool[c][i]) begin
          wr_pick[c] = wr_id_t'(i);
        end
      end
    end
  end

  // ==========================================================================
  // Request queues
  // ==========================================================================

  mif_queued_t [NumClients-1:0] rd_q_in;
  mif_queued_t [NumClients-1:0] wr_q_in;
  logic        [NumClients-1:0] rd_slot_free;
  logic        [NumClients-1:0] rd_accept;
  logic        [NumClients-1:0] wr_q_in_ready;
  logic        [NumClients-1:0] wr_accept;
  wr_vec_t     [NumClients-1:0] rd_dep_in;
  wr_vec_t     [NumClients-1:0] wr_dep_in;
  wr_vec_t                      b_clear;

  for (genvar c = 0; c < NumClients; c++) begin : g_client_queue
    assign rd_ready[c]  = live_q && rd_slot_free[c] && rd_any_free[c];
    assign wr_ready[c]  = live_q && wr_q_in_ready[c] && wr_any_free[c];
    assign rd_accept[c] = rd_valid[c] && rd_ready[c];
    assign wr_accept[c] = wr_valid[c] && wr_ready[c];

    assign rd_q_in[c]   = '{id: rd_pick[c], addr: rd_req[c].addr, len: rd_req[c].len};
    assign wr_q_in[c]   = '{id: axi_id_t'(wr_pick[c]), addr: wr_req[c].addr, len: wr_req[c].len};
  end

  // Older writes each request waits for. Within one cycle the history write
  // ranks before the index write, and both rank before either read.
  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      rd_dep_in[c] = rd_overlap[c];
      wr_dep_in[c] = wr_overlap[c];
      for (int unsigned w = 0; w < NumClients; w++) begin
        if (wr_accept[w] && footprints_meet(rd_beat[c], rd_len[c], wr_beat[w], wr_len[w])) begin
          rd_dep_in[c][wr_pick[w]] = 1'b1;
        end
      end
    end
    if (wr_accept[ClientHist] && footprints_meet(
            wr_beat[ClientIdx], wr_len[ClientIdx], wr_beat[ClientHist], wr_len[ClientHist]
        )) begin
      wr_dep_in[ClientIdx][wr_pick[ClientHist]] = 1'b1;
    end
  end

  // ==========================================================================
  // AXI channels
  // ==========================================================================

  logic    ar_valid;
  axi_ax_t ar;
  logic    aw_valid;
  axi_ax_t aw;
  logic    w_valid;
  axi_w_t  w;

  dpf_mif_rd #(
    .NumClients(NumClients),
    .RdSlots   (RdSlots),
    .NumWrIds  (NumWrIds)
  ) u_rd (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .accept_i   (rd_accept),
    .req_i      (rd_q_in),
    .dep_i      (rd_dep_in),
    .slot_free_o(rd_slot_free),
    .b_clear_i  (b_clear),
    .ar_valid_o (ar_valid),
    .ar_o       (ar),
    .ar_ready_i (axi_rsp_i.ar_ready)
  );

  dpf_mif_wr #(
    .NumWrIds(NumWrIds)
  ) u_wr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .accept_i     (wr_accept),
    .req_i        (wr_q_in),
    .dep_i        (wr_dep_in),
    .queue_ready_o(wr_q_in_ready),
    .b_clear_i    (b_clear),
    .wdata_valid_i(wdata_valid),
    .wdata_i      (wdata),
    .wdata_ready_o(wdata_ready),
    .aw_valid_o   (aw_valid),
    .aw_o         (aw),
    .aw_ready_i   (axi_rsp_i.aw_ready),
    .w_valid_o    (w_valid),
    .w_o          (w),
    .w_ready_i    (axi_rsp_i.w_ready)
  );

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw       = aw;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.w        = w;
    axi_req_o.b_ready  = live_q;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar       = ar;
    axi_req_o.r_ready  = live_q;
  end


  // ==========================================================================
  // Owner tables
  // ==========================================================================

  owner_t rd_owner_q[NumRdIds];
  owner_t wr_owner_q[NumWrIds];

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (rd_accept[c]) begin
        rd_owner_q[rd_pick[c]] <= '{
            tag: rd_req[c].tag,
            core: rd_req[c].core,
            addr: rd_req[c].addr
        };
      end
      if (wr_accept[c]) begin
        wr_owner_q[wr_pick[c]] <= '{
            tag: wr_req[c].tag,
            core: wr_req[c].core,
            addr: wr_req[c].addr
        };
        cam_group_q[wr_pick[c]] <= wr_req[c].addr[PhysAddrWidth-1:8];
        cam_mask_q[wr_pick[c]] <= line_mask(wr_req[c].addr[7:5], wr_req[c].len[2:0]);
      end
    end
  end

  // ==========================================================================
  // Read data and write responses
  // ==========================================================================

  logic             r_take;
  logic             r_known;
  logic             r_err;
  logic             r_to_idx;
  logic             b_take;
  logic             b_known;
  logic             b_err;
  logic             b_to_idx;
  wr_id_t           b_id;
  wr_id_t           aw_id;
  rd_vec_t          rd_err_q;
  rd_vec_t          rd_dec_q;
  rd_vec_t          rd_err_pend_q;
  wr_vec_t          wr_err_pend_q;
  wr_vec_t          wr_dec_q;
  logic             hist_rdata_valid_q;
  logic             idx_rdata_valid_q;
  mif_rdata_t       rdata_q;
  logic             hist_wrsp_valid_q;
  logic             idx_wrsp_valid_q;
  mif_wrsp_t        wrsp_q;
  logic       [1:0] stray_q;

  assign r_take   = axi_rsp_i.r_valid && live_q;
  assign r_known  = (32'(axi_rsp_i.r.id) < NumRdIds) && rd_sent_q[axi_rsp_i.r.id];
  assign r_err    = axi_rsp_i.r.resp[1];
  assign r_to_idx = (32'(axi_rsp_i.r.id) < IdxRdIds);
  assign b_take   = axi_rsp_i.b_valid && live_q;
  assign b_id     = axi_rsp_i.b.id[WrIdW-1:0];
  assign aw_id    = aw.id[WrIdW-1:0];
  assign b_known  = (32'(axi_rsp_i.b.id) < NumWrIds) && wr_sent_q[b_id];
  assign b_err    = axi_rsp_i.b.resp[1];
  assign b_to_idx = (32'(axi_rsp_i.b.id) >= HistWrIds);

  always_comb begin
    b_clear = '0;
    if (b_take && b_known) begin
      b_clear[b_id] = 1'b1;
    end
  end

  // Routed beats and responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_rdata_valid_q <= 1'b0;
      idx_rdata_valid_q  <= 1'b0;
      hist_wrsp_valid_q  <= 1'b0;
      idx_wrsp_valid_q   <= 1'b0;
      stray_q            <= '0;
    end else begin
      hist_rdata_valid_q <= r_take && r_known && !r_to_idx;
      idx_rdata_valid_q  <= r_take && r_known && r_to_idx;
      hist_wrsp_valid_q  <= b_take && b_known && !b_to_idx;
      idx_wrsp_valid_q   <= b_take && b_known && b_to_idx;
      stray_q            <= 2'(r_take && !r_known) + 2'(b_take && !b_known);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take && r_known) begin
      rdata_q <= '{
          tag: rd_owner_q[axi_rsp_i.r.id].tag,
          data: axi_rsp_i.r.data,
          last: axi_rsp_i.r.last,
          err: r_err
      };
    end
    if (b_take && b_known) begin
      wrsp_q <= '{tag: wr_owner_q[b_id].tag, err: b_err};
    end
  end

  assign hist_rdata_valid_o = hist_rdata_valid_q;
  assign idx_rdata_valid_o  = idx_rdata_valid_q;
  assign hist_rdata_o       = rdata_q;
  assign idx_rdata_o        = rdata_q;
  assign hist_wrsp_valid_o  = hist_wrsp_valid_q;
  assign idx_wrsp_valid_o   = idx_wrsp_valid_q;
  assign hist_wrsp_o        = wrsp_q;
  assign idx_wrsp_o         = wrsp_q;
  assign err_cnt_o.stray    = stray_q;

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  // An ID with a failed transaction stays allocated until its error has been
  // reported, so its owner record is still intact when err_o is built.
  logic       [NumErrSrc-1:0] err_pend;
  logic       [NumErrSrc-1:0] err_gnt;
  logic       [  ErrIdxW-1:0] err_gnt_idx;
  logic                       err_any;
  logic                       err_is_write;
  axi_id_t                    err_id;
  wr_id_t                     err_wr_id;
  core_id_t                   err_core;
  phys_addr_t                 err_addr;
  logic                       err_dec;
  logic                       err_idx_client;
  ifl_tag_t                   err_idx_tag;
  mif_err_t                   err_q;

  assign err_pend = {wr_err_pend_q, rd_err_pend_q};

  // The miss entry in an index tag is the client's own
  logic unused_err_entry;

  assign unused_err_entry = ^err_idx_tag.entry;

  dpf_rr_arb #(
    .N(NumErrSrc)
  ) u_err_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (err_pend),
    .advance_i(1'b1),
    .gnt_o    (err_gnt),
    .gnt_idx_o(err_gnt_idx),
    .valid_o  (err_any)
  );

  assign err_is_write = (32'(err_gnt_idx) >= NumRdIds);
  assign err_id = err_is_write ? axi_id_t'(32'(err_gnt_idx) - NumRdIds) : axi_id_t'(err_gnt_idx);
  assign err_wr_id = err_id[WrIdW-1:0];

  always_comb begin
    if (err_is_write) begin
      err_core       = wr_owner_q[err_wr_id].core;
      err_addr       = wr_owner_q[err_wr_id].addr;
      err_dec        = wr_dec_q[err_wr_id];
      err_idx_client = (32'(err_id) >= HistWrIds);
      err_idx_tag    = ifl_tag_t'(wr_owner_q[err_wr_id].tag);
    end else begin
      err_core       = rd_owner_q[err_id].core;
      err_addr       = rd_owner_q[err_id].addr;
      err_dec        = rd_dec_q[err_id];
      err_idx_client = (32'(err_id) < IdxRdIds);
      err_idx_tag    = ifl_tag_t'(rd_owner_q[err_id].tag);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= err_any;
      if (err_any) begin
        err_q.core <= err_core;
        err_q.addr <= err_addr;
        err_q.kind <= err_kind_e'({err_idx_client, err_is_write, err_dec});
        err_q.src  <= err_idx_client ? err_idx_tag.src : ErrSrcHistory;
      end
    end
  end

  assign err_o = err_q;

  // ==========================================================================
  // ID state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_free_q     <= '1;
      rd_sent_q     <= '0;
      rd_err_q      <= '0;
      rd_dec_q      <= '0;
      rd_err_pend_q <= '0;
      wr_free_q     <= '1;
      wr_sent_q     <= '0;
      wr_dec_q      <= '0;
      wr_err_pend_q <= '0;
      cam_valid_q   <= '0;
    end else begin
      // Allocation
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (rd_accept[c]) begin
          rd_free_q[rd_pick[c]] <= 1'b0;
        end
        if (wr_accept[c]) begin
          wr_free_q[wr_pick[c]]   <= 1'b0;
          cam_valid_q[wr_pick[c]] <= 1'b1;
        end
      end

      // Address handshakes
      if (ar_valid && axi_rsp_i.ar_ready) begin
        rd_sent_q[ar.id] <= 1'b1;
      end
      if (aw_valid && axi_rsp_i.aw_ready) begin
        wr_sent_q[aw_id] <= 1'b1;
      end

      // Read beats
      if (r_take && r_known) begin
        if (r_err && !rd_err_q[axi_rsp_i.r.id]) begin
          rd_err_q[axi_rsp_i.r.id] <= 1'b1;
          rd_dec_q[axi_rsp_i.r.id] <= axi_rsp_i.r.resp[0];
        end
        if (axi_rsp_i.r.last) begin
          rd_sent_q[axi_rsp_i.r.id] <= 1'b0;
          rd_err_q[axi_rsp_i.r.id]  <= 1'b0;
          if (r_err || rd_err_q[axi_rsp_i.r.id]) begin
            rd_err_pend_q[axi_rsp_i.r.id] <= 1'b1;
          end else begin
            rd_free_q[axi_rsp_i.r.id] <= 1'b1;
          end
        end
      end

      // Write responses
      if (b_take && b_known) begin
        wr_sent_q[b_id]   <= 1'b0;
        cam_valid_q[b_id] <= 1'b0;
        wr_dec_q[b_id]    <= axi_rsp_i.b.resp[0];
        if (b_err) begin
          wr_err_pend_q[b_id] <= 1'b1;
        end else begin
          wr_free_q[b_id] <= 1'b1;
        end
      end

      // Reported errors release their IDs
      if (err_any && err_is_write) begin
        wr_err_pend_q[err_wr_id] <= 1'b0;
        wr_free_q[err_wr_id]     <= 1'b1;
      end
      if (err_any && !err_is_write) begin
        rd_err_pend_q[err_id] <= 1'b0;
        rd_free_q[err_id]     <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  for (genvar c = 0; c < NumClients; c++) begin : g_client_checks
    a_rd_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid[c] |-> (rd_req[c].addr[4:0] == '0) && (rd_req[c].len < 8)
                      && ({1'b0, rd_req[c].addr[7:5]} + rd_req[c].len[3:0] < 8))
    else $error("dpf_mif: read request leaves its 256-byte group");
    a_wr_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid[c] |-> (wr_req[c].addr[4:0] == '0) && (wr_req[c].len < 8)
                      && ({1'b0, wr_req[c].addr[7:5]} + wr_req[c].len[3:0] < 8))
    else $error("dpf_mif: write request leaves its 256-byte group");
    a_rd_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_accept[c] |-> rd_free_q[rd_pick[c]])
    else $error("dpf_mif: read ID allocated twice");
    a_wr_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_accept[c] |-> wr_free_q[wr_pick[c]])
    else $error("dpf_mif: write ID allocated twice");
  end

  a_ar_id_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid |-> !rd_free_q[ar.id])
  else $error("dpf_mif: AR carries a free ID");
  a_aw_id_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid |-> !wr_free_q[aw_id] && cam_valid_q[aw_id])
  else $error("dpf_mif: AW carries a free ID");
  a_err_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(err_gnt))
  else $error("dpf_mif: more than one error granted");
`endif

  // verilog_format: on
endmodule
