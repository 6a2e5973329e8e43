// ============================================================================
// tb_gls_fields.sv : Port layout of one build for the gate-level testbench
// ============================================================================

// The gate-level testbench runs in Icarus, which cannot read the package, so
// this module prints the port widths and control bit positions of one build
// as a header for it. The positions are found by setting one field at a time.
module tb_gls_fields
  import dpf_pkg::*;
#(
  parameter int unsigned Build = 1
);

  localparam dpf_cfg_t Cfg = (Build == 1) ? SmallCfg :
                             (Build == 2) ? MidCfg   :
                             (Build == 3) ? WideCfg  : DefaultCfg;

  // Index of the one set bit, or -1
  function automatic int bit_of(logic [4095:0] value);
    for (int i = 0; i < 4096; i++) begin
      if (value[i]) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic field(string name, int value);
    $display("localparam int %-24s = %0d;", name, value);
  endtask

  lookup_rsp_t lookup_rsp;
  llc_req_t    llc_req;
  axi_req_t    axi_req;
  apb_rsp_t    apb_rsp;

  initial begin
    field("NumCores", Cfg.NumCores);
    field("NumLlcPorts", NumLlcPorts);

    // Port element widths
    field("LookupReqWidth", $bits(lookup_req_t));
    field("LookupRspWidth", $bits(lookup_rsp_t));
    field("RetireReqWidth", $bits(retire_req_t));
    field("HintReqWidth", $bits(hint_req_t));
    field("SnoopReqWidth", $bits(snoop_req_t));
    field("LlcReqWidth", $bits(llc_req_t));
    field("LlcRspWidth", $bits(llc_rsp_t));
    field("AxiReqWidth", $bits(axi_req_t));
    field("AxiRspWidth", $bits(axi_rsp_t));
    field("ApbReqWidth", $bits(apb_req_t));
    field("ApbRspWidth", $bits(apb_rsp_t));

    // Control bits within one element
    lookup_rsp       = '0;
    lookup_rsp.valid = 1'b1;
    field("LookupRspValidBit", bit_of(4096'(lookup_rsp)));
    lookup_rsp     = '0;
    lookup_rsp.hit = 1'b1;
    field("LookupRspHitBit", bit_of(4096'(lookup_rsp)));

    llc_req       = '0;
    llc_req.valid = 1'b1;
    field("LlcReqValidBit", bit_of(4096'(llc_req)));

    axi_req          = '0;
    axi_req.aw_valid = 1'b1;
    field("AxiAwValidBit", bit_of(4096'(axi_req)));
    axi_req         = '0;
    axi_req.w_valid = 1'b1;
    field("AxiWValidBit", bit_of(4096'(axi_req)));
    axi_req         = '0;
    axi_req.b_ready = 1'b1;
    field("AxiBReadyBit", bit_of(4096'(axi_req)));
    axi_req          = '0;
    axi_req.ar_valid = 1'b1;
    field("AxiArValidBit", bit_of(4096'(axi_req)));
    axi_req         = '0;
    axi_req.r_ready = 1'b1;
    field("AxiRReadyBit", bit_of(4096'(axi_req)));

    apb_rsp        = '0;
    apb_rsp.pready = 1'b1;
    field("ApbPreadyBit", bit_of(4096'(apb_rsp)));
    apb_rsp         = '0;
    apb_rsp.pslverr = 1'b1;
    field("ApbPslverrBit", bit_of(4096'(apb_rsp)));
    $finish;
  end

endmodule
