# ============================================================================
# hwc_forward.sby : History combiner forwarding proof
# ============================================================================

[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/dpf.f hwc_forward_fv.sv --top hwc_forward_fv
prep -flatten -top hwc_forward_fv
memory_map
opt -fast

[files]
rtl ../../../rtl
hwc_forward_fv.sv
