#!/usr/bin/env bash
# ============================================================================
# rsq_seq_split.sh  Sequencer copy before and after the trigger split
# ============================================================================
set -euo pipefail

# The former module is taken from the revision before the commit that added
# hwd_rsq_seq_trig.sv, or from the revision given as the first argument.
cd "$(git rev-parse --show-toplevel)"
out=build/equiv
mkdir -p "$out"
added=$(git log --diff-filter=A --format=%H -- rtl/hwd_rsq_seq_trig.sv | tail -n 1)
base=${1:-${added}^}
git show "$base:rtl/hwd_rsq_seq.sv" > "$out/hwd_rsq_seq_old.sv"

# Registers that moved into the trigger instance, renamed back so that
# every register of one side is matched by name on the other
moved="timer_r timer_due_r period_r ni_mask_r hw_mask_r sw_pending_r test_pending_r ni_arm_r ni_allow_r"

status=0
for cores in 2 3; do
  script=$out/rsq_seq_split_$cores.ys
  log=$out/rsq_seq_split_$cores.log
  {
    echo "read_slang -D SYNTHESIS -G CORES=$cores rtl/hwd_pkg.sv rtl/hwd_rsq_seq_stats.sv" \
      "rtl/hwd_rsq_seq_step.sv rtl/hwd_rsq_seq_core.sv $out/hwd_rsq_seq_old.sv --top hwd_rsq_seq"
    echo "proc; flatten; opt_clean; rename hwd_rsq_seq gold; design -stash gold"
    echo "read_slang -D SYNTHESIS -G CORES=$cores rtl/hwd_pkg.sv rtl/hwd_rsq_seq_stats.sv" \
      "rtl/hwd_rsq_seq_step.sv rtl/hwd_rsq_seq_trig.sv rtl/hwd_rsq_seq_core.sv" \
      "rtl/hwd_rsq_seq.sv --top hwd_rsq_seq"
    echo "proc; flatten; opt_clean; rename hwd_rsq_seq gate; cd gate"
    for name in $moved; do echo "rename u_trig.$name $name"; done
    echo "cd ..; design -stash gate"
    echo "design -copy-from gold -as gold gold; design -copy-from gate -as gate gate"
    echo "equiv_make gold gate equiv; hierarchy -top equiv"
    echo "equiv_simple -seq 4; equiv_induct -seq 4; equiv_status -assert"
  } > "$script"

  # An error or any unproven cell fails the run
  if yosys -q -l "$log" -s "$script" > /dev/null 2>&1 &&
    grep -q "Equivalence successfully proven" "$log"; then
    echo "rsq_seq_split CORES=$cores: PASS, $(grep -o '[0-9]* are proven' "$log")"
  else
    echo "rsq_seq_split CORES=$cores: FAILED, see $log"
    status=1
  fi
done
exit $status
