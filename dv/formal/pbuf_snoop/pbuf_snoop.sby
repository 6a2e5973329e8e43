# ============================================================================
# pbuf_snoop.sby : Prefetch buffer snoop race proof
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/dpf.f pbuf_snoop_fv.sv --top pbuf_snoop_fv
prep -flatten -top pbuf_snoop_fv
memory_map
opt -fast

[files]
rtl ../../../rtl
pbuf_snoop_fv.sv
