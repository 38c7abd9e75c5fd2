#!/bin/sh
# ============================================================================
# run_model.sh : check one Murphi model variant with rumur
# ============================================================================

# Arguments: MODEL.m SCENARIO FAULT EXPECT(pass|fail) BUILD_DIR THREADS TIMEOUT

set -u

model=$1
scenario=$2
fault=$3
expect=$4
build=$5
threads=$6
limit=$7

base=$(basename "$model" .m)
name="${base}_s${scenario}_f${fault}"
source="$build/$name.m"
log="$build/$name.log"
mkdir -p "$build"

# ----------------------------------------------------------------------------
# Variant source
# ----------------------------------------------------------------------------

sed -e "s/^\(  SCENARIO *:\) [0-9]*;/\1 $scenario;/" \
    -e "s/^\(  FAULT *:\) [0-9]*;/\1 $fault;/" "$model" >"$source"
if ! grep -q "^  FAULT *: $fault;" "$source"; then
  echo "$name: cannot set FAULT in $model" >&2
  exit 1
fi
if grep -q "^  SCENARIO *:" "$source" && ! grep -q "^  SCENARIO *: $scenario;" "$source"; then
  echo "$name: cannot set SCENARIO in $model" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------

if ! rumur --threads "$threads" --output "$build/$name.c" "$source" >"$log" 2>&1; then
  echo "$name: rumur failed, see $log" >&2
  exit 1
fi
if ! ${CC:-gcc} -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >>"$log" 2>&1; then
  echo "$name: C compile failed, see $log" >&2
  exit 1
fi

start=$(date +%s)
timeout "$limit" "$build/$name" >>"$log" 2>&1
rc=$?
end=$(date +%s)
seconds=$((end - start))

states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -n 1)
reason=$(grep -A 2 -e 'error trace for the error' -e 'violated' "$log" \
  | grep -v -e 'error trace for' -e '^--' -e '^[[:space:]]*$' | head -n 1 \
  | sed -e 's/^[[:space:]]*//' -e 's/^Assertion failed: [^ ]*: /assertion /')

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------

if [ "$rc" -eq 124 ]; then
  result="TIMEOUT"
elif [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
  result="pass"
elif [ "$rc" -ne 0 ] && [ -n "$reason" ]; then
  result="fail"
else
  result="CRASH"
fi

printf '%-28s %-6s %-8s %10s %6ss  %s\n' "$name" "$expect" "$result" \
  "${states:--}" "$seconds" "${reason:-}" >>"$build/summary.txt"

if [ "$result" != "$expect" ]; then
  echo "$name: expected $expect, got $result, see $log" >&2
  exit 1
fi
exit 0
