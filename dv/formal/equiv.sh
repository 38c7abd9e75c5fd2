#!/usr/bin/env bash
# ============================================================================
# equiv.sh : mutant equivalence proof against the original unit
# ============================================================================
set -euo pipefail
export LC_ALL=C

name=$1
out=$2
table=dv/formal/equiv.tsv
mutants=dv/mutants/mutants.tsv
timeout_seconds=${EQUIV_TIMEOUT:-3600}

row=$(awk -F'\t' -v name="$name" 'NR > 1 && $1 == name' "$table")
if [ -z "$row" ]; then
  echo "FAIL equiv $name not in $table"
  exit 1
fi
IFS=$'\t' read -r _ mutant proof top list params memories port expect <<<"$row"

# ----------------------------------------------------------------------------
# Mutated copy of the RTL
# ----------------------------------------------------------------------------

# The mutant is applied exactly as the mutant run applies it: to the line the
# table names, or else to the only line that holds the old text.
IFS=$'\t' read -r _ _ file line old new _ < <(awk -F'\t' -v id="$mutant" 'NR > 1 && $1 == id' "$mutants")
if [ -z "${file:-}" ]; then
  echo "FAIL equiv $name: $mutant not in $mutants"
  exit 1
fi
rm -rf "$out"
mkdir -p "$out"
cp -r rtl "$out/rtl"
found=$(OLD=$old awk -v n="$line" '
  { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
  text == ENVIRON["OLD"] { hits[++count] = FNR; if (FNR == n) at_line = 1 }
  END { if (at_line) print n; else if (count == 1) print hits[1] }' "$file")
if [ -z "$found" ]; then
  echo "FAIL equiv $name: line of $mutant gone from $file"
  exit 1
fi
NEW=$new awk -v n="$found" '
  NR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
  { print }' "$file" >"$out/$file"
if cmp -s "$file" "$out/$file"; then
  echo "FAIL equiv $name: $mutant changed nothing in $file"
  exit 1
fi
sed -e "s#^+incdir+rtl#+incdir+$out/rtl#" -e "s#^rtl/#$out/rtl/#" "rtl/$list" >"$out/gate.f"

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------

blacklist=dv/formal/equiv_$proof.txt
[ -f "$blacklist" ] || blacklist=""

status=0
EQUIV_TOP=$top EQUIV_PARAMS=$params EQUIV_DEFINE="HIC_EQUIV_$proof" \
  EQUIV_GOLD_LIST="rtl/$list" EQUIV_GATE_LIST="$out/gate.f" EQUIV_PORT=$port \
  EQUIV_BLACKLIST=$blacklist EQUIV_DEPTH=4 EQUIV_MEMORIES=$memories EQUIV_OUT=$out \
  timeout "$timeout_seconds" yosys -q -l "$out/yosys.log" -c dv/formal/equiv.tcl \
  >"$out/stdout.log" 2>&1 || status=$?

# A control mutant must fail the proof with unproven signals, so the match
# is shown to catch a real difference.
touch "$out/status.txt"
proven=$(grep -c 'Equivalence successfully proven' "$out/status.txt" || true)
unproven=$(sed -n 's/.*Of those cells [0-9]* are proven and \([0-9]*\) are unproven.*/\1/p' \
  "$out/status.txt" | tail -n 1)
case $expect in
  equivalent)
    if [ "$status" -eq 0 ] && [ "$proven" -gt 0 ]; then
      echo "PASS equiv $name $mutant $top $params: equivalent"
    else
      echo "FAIL equiv $name $mutant $top $params: not proven (exit $status), see $out/yosys.log"
      exit 1
    fi
    ;;
  different)
    if [ "$status" -ne 0 ] && [ -n "$unproven" ] && [ "$unproven" -gt 0 ]; then
      echo "PASS equiv $name $mutant $top $params: control, $unproven signals differ"
    else
      echo "FAIL equiv $name $mutant $top $params: control not caught (exit $status), see $out/yosys.log"
      exit 1
    fi
    ;;
  *)
    echo "FAIL equiv $name: expectation $expect unknown"
    exit 1
    ;;
esac
