#!/usr/bin/env bash
# Proofs of the equivalent rows of the mutant table, each at the smallest
# scope that hides its mutant.
#   scripts/mutants/prove_equivalent.sh           every row below
#   scripts/mutants/prove_equivalent.sh m182 m202 some of them
# Prints one line per row and exits 1 unless every row named was proved.
# m203, a killed row, is run only by name: at the scope of m202 it must end
# in a difference, which shows that a proof there can fail.
set -u -o pipefail
cd "$(dirname "$0")/../.."

mapfile -t SOURCES < <(grep -v '^[[:space:]]*\(//\|#\|$\)' rtl/hem.f)
MODELS=(dv/models/*.sv)
PROOF=CFG=hem_pkg::HEM_CFG_PROOF
TIMEOUT=${TIMEOUT:-900}

# Every unit of the tree engine. A proof at the engine keeps the units it
# needs and cuts the rest out as black boxes.
ENGINE_UNITS=(hem_cascade hem_cmd_check hem_cmd_outcome hem_decision hem_engine_ports
  hem_internal_fix hem_leaf_edit hem_merge_plan hem_pass_seq hem_pop_seq hem_probe_path
  hem_sibling_read hem_split_plan hem_walk_step hem_wave_issue hem_write_set)

engine_boxes() {
  local unit
  for unit in "${ENGINE_UNITS[@]}"; do
    case " $* " in *" $unit "*) ;; *) printf -- '--blackbox %s ' "$unit" ;; esac
  done
}

prove() {
  local ident=$1
  shift
  nice -n 10 python3 scripts/mutants/miter.py "$ident" --timeout "$TIMEOUT" "$@"
}

run_row() {
  case $1 in
    # busy_o feeds only the engine's assertions
    m202) prove m202 --undef anyseq --top hem_tree_engine -G $PROOF --files "${SOURCES[@]}" \
      $(engine_boxes hem_walk_step) ;;
    # A killed row at the same scope, which must end in a difference.
    m203) prove m203 --top hem_tree_engine -G $PROOF --files "${SOURCES[@]}" \
      $(engine_boxes hem_walk_step) ;;
    # the map verdict is read in the decision state, after the answer, and
    # the outcome's status goes on to every unit kept here
    m189) prove m189 --top hem_tree_engine -G $PROOF --files "${SOURCES[@]}" \
      $(engine_boxes hem_cmd_check hem_cmd_outcome hem_walk_step hem_decision hem_pop_seq \
      hem_write_set) ;;
    # the sibling reads compare only the slots below the flight count
    m182) prove m182 --top hem_tree_engine -G $PROOF --files "${SOURCES[@]}" \
      $(engine_boxes hem_wave_issue hem_sibling_read) ;;
    # the longer route is taken only when {s, L} is absent
    m12) prove m12 --top hem_tree_engine -G $PROOF --files "${SOURCES[@]}" \
      $(engine_boxes hem_leaf_edit hem_probe_path hem_cmd_outcome) ;;
    # the carry is read only in a start cycle
    m118) prove m118 --top hem_cascade -G $PROOF --files "${SOURCES[@]}" ;;
    # the child index is at most the node's count
    m145) prove m145 --top hem_cascade -G $PROOF --files "${SOURCES[@]}" ;;
    # read data is used only in the cycle after a read
    m37) prove m37 --top hem_vrf_counters -G CFG=hem_pkg::HEM_CFG_REDUCED \
      --files "${SOURCES[@]}" "${MODELS[@]}" ;;
    *) echo "$1: no proof"; return 1 ;;
  esac
}

ROWS=("$@")
if [ ${#ROWS[@]} -eq 0 ]; then
  ROWS=(m202 m189 m182 m12 m118 m145 m37)
fi
failed=0
for row in "${ROWS[@]}"; do
  run_row "$row" 2>&1 | tail -1 || failed=1
done
exit $failed
