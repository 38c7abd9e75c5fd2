#!/usr/bin/env bash
# ============================================================================
# run.sh : applies each mutant to a copy and runs its test
# ============================================================================
set -euo pipefail
export LC_ALL=C

table=$(realpath "$1")
out=$(realpath -m "$2")
jobs=${MUTANT_JOBS:-8}
test_jobs=${MUTANT_TEST_JOBS:-2}
limit=${MUTANT_TIMEOUT:-600}
reuse=${MUTANT_REUSE:+$(realpath -m "$MUTANT_REUSE")}
waivers=$(dirname "$table")/waived.tsv
root=$(pwd)

# ----------------------------------------------------------------------------
# Copy of the tree
# ----------------------------------------------------------------------------

# The tree is copied once, so every run sees the same sources even while the
# working tree changes. Times are kept, so that make can compare them with
# the testbenches that are reused.
snapshot() {
  local entry
  rm -rf "$out/source"
  mkdir -p "$out/source"
  for entry in "$root"/* "$root"/.[!.]*; do
    case $(basename "$entry") in
      build | .git) ;;
      *) cp -rp "$entry" "$out/source/" ;;
    esac
  done
}

# Every top-level entry but rtl/ is linked, so the test fragments run
# unchanged against the mutated RTL and build inside the copy.
make_tree() {
  local tree=$1 entry
  rm -rf "$tree"
  mkdir -p "$tree/build"
  cp -rp "$out/source/rtl" "$tree/rtl"
  for entry in "$out/source"/* "$out/source"/.[!.]*; do
    case $(basename "$entry") in
      rtl) ;;
      *) ln -s "$entry" "$tree/$(basename "$entry")" ;;
    esac
  done
}

# Line that holds the old text: the one named in the table, or else the only
# line in the file with exactly that text.
find_line() {
  local file=$1 line=$2
  OLD=$3 awk -v n="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { hits[++count] = FNR; if (FNR == n) at_line = 1 }
    END { if (at_line) print n; else if (count == 1) print hits[1] }' "$file"
}

# Every test of the target runs, and its PASS and FAIL lines name each test
# by unit, name and seed. Each top-level test is its own target, and a unit
# testbench target runs all of its tests.
run_test() {
  timeout -k 30 "$limit" make -C "$1" -k -j "$test_jobs" --no-print-directory \
    "$2" BUILD_DIR=build >"$1/test.log" 2>&1
}

# Targets that build the same testbench share one baseline tree, so the
# top-level testbench is built once per variant and each unit testbench once.
build_group() {
  case $1 in
    test-top-n-*) echo top-n ;;
    test-top-f-*) echo top-f ;;
    *) echo "$1" ;;
  esac
}

passed_tests() {
  awk '{ test = $2 " " $3 " " $4 } $1 == "PASS" { passed[test] = 1 } $1 == "FAIL" { failed[test] = 1 }
    END { for (test in passed) if (!(test in failed)) print test }' "$1" | sort
}

# Tests of the baseline list $1 that the log $2 shows failing a check or an
# assertion, or stopped by the cycle watchdog of their testbench. A test that
# ran out of wall-clock time, crashed or did not build leaves a "no result" or
# build line instead, which never kills. Some benches print no seed when they
# pass, so the seed is compared only where both lines give one.
failed_checks() {
  awk 'FNR == NR { name = $1 " " $2; seeds[name] = seeds[name] "|" $3 "|"; next }
    $1 == "FAIL" && $2 != "build" && $3 != "build," && !/ no result/ {
      name = $2 " " $3; seed = ($4 ~ /^seed=/) ? $4 : ""
      if ((name in seeds) && (seed == "" || index(seeds[name], "||") || index(seeds[name], "|" seed "|")))
        print name " " seed
    }' "$1" "$2" | sort -u
}

# Build folders that a target of the baseline uses are copied from the
# reused build folder with their times. Make then rebuilds a testbench only
# if one of its sources is newer, so the baseline runs the testbenches that
# the test target built from the same sources. Verilator's generated C++ and
# objects stay behind, because eight copies of them fill the disk of a CI
# machine; a rebuild regenerates them and the compiler cache supplies the
# unchanged objects.
seed_builds() {
  local tree=$1 test=$2 folder
  [ -n "$reuse" ] && [ -d "$reuse" ] || return 0
  for folder in $(make -C "$tree" -n "$test" BUILD_DIR=build 2>/dev/null |
    grep -oE '(^|[^[:alnum:]_/.])build/[[:alnum:]_]+' | sed 's#.*build/##' | sort -u); do
    case $folder in
      mutants | test) ;;
      *)
        if [ -d "$reuse/$folder" ] && [ ! -e "$tree/build/$folder" ]; then
          tar -C "$reuse" -cf - --exclude='V*.cpp' --exclude='V*.h' \
            --exclude='V*.o' --exclude='V*.a' --exclude='V*.d' \
            --exclude='V*.gch' --exclude='verilated*.o' \
            --exclude='verilated*.d' "$folder" | tar -C "$tree/build" -xpf -
          echo "mutants: $test reuses $folder"
        fi
        ;;
    esac
  done
}

# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------

run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local tree=$out/$id start status found note=""
  start=$(date +%s)
  make_tree "$tree"

  found=$(find_line "$tree/$file" "$line" "$old")
  if [ -z "$found" ]; then
    printf '%s\t%s\t%s\tline gone\t0\t%s\n' "$id" "$unit" "$test" "$file:$line"
    return
  fi
  [ "$found" != "$line" ] && note="moved to line $found"
  NEW=$new awk -v n="$found" '
    NR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    { print }' "$out/source/$file" > "$tree/$file"

  # The draw lints every fault on the whole design. Here a fault that no
  # longer builds fails the build of its test, which is reported below.
  # A unit testbench that the mutated file is not part of is reused as built.
  case $(build_group "$test") in
    top-*) ;;
    *) seed_builds "$tree" "$test" >/dev/null ;;
  esac

  status=0
  run_test "$tree" "$test" || status=$?
  lost=$(passed_tests "$tree/test.log" | comm -23 "$out/baseline/$test.passed" -)
  failed=$(failed_checks "$out/baseline/$test.passed" "$tree/test.log")
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    status="timed out"
  elif [ -n "$failed" ]; then
    status=killed
    note="$note${note:+, }$(wc -l <<<"$lost") tests lost, first failed $(head -n 1 <<<"$failed")"
  elif grep -qE '^FAIL ([^ ]+ build,|build )' "$tree/test.log" ||
    ! grep -qE '^(PASS|FAIL) ' "$tree/test.log"; then
    status="does not build"
    note="no test ran, see $tree/test.log"
  elif [ -n "$lost" ]; then
    status="no result"
    note="$note${note:+, }$(wc -l <<<"$lost") tests lost without a failed check, first $(head -n 1 <<<"$lost")"
  else
    status=survived
  fi
  # The log stays; the testbench build goes, or eight trees at a time fill
  # the disk of a CI machine.
  rm -rf "$tree/build"
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$status" \
    $(($(date +%s) - start)) "$note"
}

# ----------------------------------------------------------------------------
# All mutants
# ----------------------------------------------------------------------------

mkdir -p "$out"
snapshot

# MUTANT_IDS limits the run to the rows it names
rows=$out/rows.tsv
if [ -n "${MUTANT_IDS:-}" ]; then
  awk -F'\t' -v ids="$MUTANT_IDS" '
    BEGIN { count = split(ids, list, /[ ,]+/); for (i = 1; i <= count; i++) if (list[i] != "") wanted[list[i]] = 1 }
    NR > 1 && ($1 in wanted) { print; seen[$1] = 1 }
    END { for (id in wanted) if (!(id in seen)) { print "mutants: " id " is not in the table" > "/dev/stderr"; missing = 1 }
          exit missing }' "$table" >"$rows"
else
  tail -n +2 "$table" >"$rows"
fi

# Mutants that rebuild a top-level testbench take the longest, so they start
# first and the parallel runs end close together.
awk -F'\t' '$7 ~ /^test-top/' "$rows" >"$rows.first"
awk -F'\t' '$7 !~ /^test-top/' "$rows" >>"$rows.first"
mv "$rows.first" "$rows"
export -f make_tree find_line run_test build_group passed_tests failed_checks run_mutant seed_builds
export root out limit test_jobs reuse

# A mutant is killed when a test that passes on the unchanged RTL fails or
# goes missing. Tests that already fail there cannot judge a mutant. The
# groups build in parallel, and the targets of one group run one after the
# other in its tree.
#
# The test target keeps the log of each unit testbench target in test/unit/
# of the build folder. A log there that is newer than every file of the copy
# serves as the baseline of its target, so the target does not run twice on
# the same sources.
fresh_log() {
  local log=$reuse/test/unit/$1.log
  [ -n "$reuse" ] && [ -s "$log" ] &&
    [ -z "$(find "$out/source" -type f -newer "$log" -print -quit)" ]
}

baseline_group() {
  local group=$1 test tree=$out/baseline/$1
  shift
  for test in "$@"; do
    if fresh_log "$test"; then
      cp "$reuse/test/unit/$test.log" "$out/baseline/$test.log"
      echo "mutants: $test baseline taken from the test run"
    else
      [ -d "$tree" ] || make_tree "$tree"
      seed_builds "$tree" "$test"
      run_test "$tree" "$test" || true
      cp "$tree/test.log" "$out/baseline/$test.log"
    fi
    passed_tests "$out/baseline/$test.log" >"$out/baseline/$test.passed"
  done
  rm -rf "$tree/build"
}
export -f baseline_group fresh_log

mkdir -p "$out/baseline"
tests=$(cut -f7 "$rows" | sort -u)
for group in $(for test in $tests; do build_group "$test"; done | sort -u); do
  printf '%s\037' "$group" $(for test in $tests; do
    [ "$(build_group "$test")" = "$group" ] && echo "$test"; done)
  echo
done | xargs -d '\n' -P "$jobs" -I{} bash -c 'IFS=$'"'"'\037'"'"' read -r -a f <<<"$1"; baseline_group "${f[@]}"' _ {}

for test in $tests; do
  failing=$(grep -cE '^FAIL ' "$out/baseline/$test.log" || true)
  echo "mutants: $test on the unchanged RTL: $(wc -l <"$out/baseline/$test.passed") tests pass, $failing FAIL lines"
  if [ ! -s "$out/baseline/$test.passed" ]; then
    echo "mutants: no test of $test passes on the unchanged RTL, see $out/baseline/$test.log"
    exit 1
  fi
done

printf 'id\tunit\ttest\tstatus\tseconds\tnote\n' > "$out/results.tsv"
tr '\t' '\037' <"$rows" |
  xargs -d '\n' -P "$jobs" -I{} bash -c 'IFS=$'"'"'\037'"'"' read -r -a f <<<"$1"; run_mutant "${f[@]:0:7}"' _ {} |
  sort >> "$out/results.tsv"
cat "$out/results.tsv"

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

count() { tail -n +2 "$out/results.tsv" | cut -f4 | grep -cx "$1" || true; }
survivors=$(tail -n +2 "$out/results.tsv" | awk -F'\t' '$4 == "survived" { print $1 }')
unwaived=0
for id in $survivors; do
  if [ -f "$waivers" ] && cut -f1 "$waivers" | grep -qx "$id"; then
    echo "mutants: $id survived, waived: $(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers")"
  else
    echo "mutants: $id survived, it needs a new test or an equivalence proof"
    unwaived=$((unwaived + 1))
  fi
done
echo "mutants: $(count killed) killed, $(count survived) survived," \
  "$(count 'timed out') timed out, $(count 'no result') without result," \
  "$(count 'does not build') do not build, $(count 'line gone') line gone," \
  "of $(($(wc -l <"$out/results.tsv") - 1))"
[ "$unwaived" -eq 0 ] && [ "$(count 'timed out')" -eq 0 ] && [ "$(count 'no result')" -eq 0 ] &&
  [ "$(count 'does not build')" -eq 0 ]
