#!/usr/bin/env bash
# ============================================================================
# unit_cfg.sh : Build 1 configuration with some fields lowered
# ============================================================================
# usage: unit_cfg.sh [FIELD VALUE]... > dpf_unit_cfg_pkg.sv
# Writes a package whose UnitCfg is the package's SmallCfg with each named
# field set to its value, for a unit laid out or simulated at reduced sizes.
set -u
(( $# % 2 == 0 )) || { echo "unit_cfg.sh: fields and values do not pair up" >&2; exit 1; }
echo "package dpf_unit_cfg_pkg;"
echo
echo "  function automatic dpf_pkg::dpf_cfg_t unit_cfg();"
echo "    dpf_pkg::dpf_cfg_t cfg = dpf_pkg::SmallCfg;"
while (( $# )); do
  [[ $1 =~ ^[A-Z][A-Za-z0-9]*$ && $2 =~ ^[0-9]+$ ]] || { echo "unit_cfg.sh: bad field '$1 $2'" >&2; exit 1; }
  echo "    cfg.$1 = $2;"
  shift 2
done
echo "    return cfg;"
echo "  endfunction"
echo
echo "  localparam dpf_pkg::dpf_cfg_t UnitCfg = unit_cfg();"
echo
echo "endpackage"
