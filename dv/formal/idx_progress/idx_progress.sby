# ============================================================================
# idx_progress.sby : Index array waiting access bound proof
# ============================================================================

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -f rtl/dpf.f idx_progress_fv.sv --top idx_progress_fv
prep -flatten -top idx_progress_fv
memory_map
opt -fast

[files]
rtl ../../../rtl
idx_progress_fv.sv
