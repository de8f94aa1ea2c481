#!/bin/bash
# equivalence of one mutant proof: words are the proof name of
# dv/mutants/proofs.tsv, the unchanged rtl folder, the changed rtl folder and
# the working folder; exit 0 only when proved equivalent, and the outcome in
# WORK/result
set -euo pipefail
proof=$1

IFS=$'\t' read -r _ _ top parameters blackboxes sources _ < <(awk -F'\t' -v proof="$proof" '$2 == proof' dv/mutants/proofs.tsv)
[ -n "${top:-}" ] || { echo "no proof $proof" >&2; exit 2; }

EQ_BUDGET=${MUTANT_PROOF_BUDGET:-300} EQ_THREADS=1 exec "$(dirname "$0")/rtl_eqcheck.sh" \
  "$top" "$parameters" "$blackboxes" "$2" "$sources" "$3" "$sources" "$4"
