#!/usr/bin/env bash
# Runs one eqcheck job and writes its line of the table.
# Usage: eqcheck.sh FOLDER UNIT CONFIG WALL_S MEM_GB
set -u -o pipefail

folder=$1
unit=$2
config=$3
wall=$4
memory=$5

# eqcheck refuses a path through a symbolic link
cd "$(realpath "$folder")" || exit 1
rm -f result.txt exit.txt

# RUN
# The time limit leaves eqcheck five minutes past its own budget to report.
start=$(date +%s)
(
  ulimit -v $(((memory + 4) * 1024 * 1024))
  exec nice -n 10 timeout $((wall + 300)) eqcheck --config job.yaml
) > eqcheck.log 2>&1
code=$?
seconds=$(($(date +%s) - start))
echo "$code" > exit.txt

# VERDICT
# Only exit 0 with the tool's verdict line passes; 2 is no answer, never a pass.
case $code in
  0) word=equivalent ;;
  1) word=not-equivalent ;;
  2) word=no-answer ;;
  3) word=netlist-refused ;;
  4) word=job-refused ;;
  5) word=could-not-run ;;
  124) word=time-out ;;
  *) word=exit-$code ;;
esac
if [ "$code" = 0 ] && ! grep -q 'Verdict: EQUIVALENT' eqcheck.log; then
  word=no-verdict
fi
grep -h 'Verdict:' eqcheck.log > verdict.txt

# ROW
# The cells of a synthesis run are its own count, those of a given netlist
# are counted without layout cells. The RTL commit is the one it was built on.
if [ -s in/cells.txt ]; then
  cells=$(cat in/cells.txt)
else
  cells=$(sed -n 's/^cells \([0-9][0-9]*\)$/\1/p' in/synth.log 2>/dev/null | head -1)
fi
commit=$(cat in/rtl_commit.txt 2>/dev/null)
printf '%-22s %-8s %8s  %-16s %6s  %s\n' "$unit" "$config" "${cells:--}" "$word" "$seconds" "${commit:--}" \
  > result.part
mv result.part result.txt
cat result.txt
