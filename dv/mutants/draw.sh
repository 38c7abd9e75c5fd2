#!/usr/bin/env bash
# ============================================================================
# draw.sh : draws one-line RTL faults into the mutant table
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
operators=dv/mutants/operators.tsv

# ----------------------------------------------------------------------------
# Shares
# ----------------------------------------------------------------------------

# A unit with a testbench of its own is tested by it, because that builds in
# a fraction of the time of the top level. The others are tested by the
# variant N half of the top-level tests, and the far master by both variants.
#
# Common modules go with the unit that instantiates them most: FIFOs and
# round-robin arbiters with hic_arb, SECDED, entry coders and the single-port
# RAM with hic_mcache, and the 1R1W RAM (a tie) with hic_port. Control and
# data counts alternate so the 30 faults split evenly.
#            unit        control data files
share_table="hic_port    2 1 rtl/hic_port*.v rtl/hic_ram_1r1w.v
hic_mcache  1 2 rtl/hic_mcache*.v rtl/hic_secded_*.v rtl/hic_entry_*.v rtl/hic_ram_sp.v
hic_lock    2 1 rtl/hic_lock*.v
hic_arb     1 2 rtl/hic_arb*.v rtl/hic_fifo.v rtl/hic_rr_arb.v
hic_cfg     2 1 rtl/hic_cfg*.v
hic_mig     1 2 rtl/hic_mig*.v
hic_comp    2 1 rtl/hic_comp*.v
hic_decomp  1 2 rtl/hic_decomp*.v
hic_alloc   1 1 rtl/hic_alloc*.v
hic_heat    1 1 rtl/hic_heat*.v
hic_far     1 1 rtl/hic_far*.v"

#           unit        unit testbench target
test_table="hic_mcache  test-mcache
hic_lock    test-lock
hic_arb     test-arb-mig
hic_cfg     test-cmd
hic_mig     test-mig
hic_comp    test-comp
hic_decomp  test-decomp
hic_alloc   test-alloc
hic_heat    test-heat
hic_far     test-far"

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

# Reproducible random bytes for shuf, one stream per name
seeded() {
  openssl enc -aes-256-ctr -pass pass:"hic-mutants-$1" -nosalt -pbkdf2 \
    </dev/zero 2>/dev/null
}

# Lines of logic as file, line, class and trimmed text. Declarations,
# comments, port connections, loop headers and system tasks are left out.
logic_lines() {
  awk '
    /\/\/|\$|#\(/ { next }
    /^[ \t]*(input|output|inout|localparam|parameter|integer|genvar|module|function|task|for)[ \t(]/ { next }
    /^[ \t]*\./ { next }
    /(<=|[^=!<>]=[^=])/ || /^[ \t]*(end else )?if \(/ || /^[ \t]*case[z]? \(/ {
      text = $0
      sub(/^[ \t]+/, "", text)
      sub(/[ \t]+$/, "", text)
      class = "data"
      if (text ~ /(^|[^a-z])(if|case|casez)[ (]/ ||
          text ~ /(valid|ready|state|count|pointer|ptr|enable|_en[^a-z]|_en$)/)
        class = "control"
      printf "%s\t%d\t%s\t%s\n", FILENAME, FNR, class, text
    }' "$@"
}

# Mutated text of one line for each operator that applies to its class
faults_of() {
  local class=$1 text=$2 name op_class expression mutated
  while IFS=$'\t' read -r name op_class expression; do
    [ "$op_class" = any ] || [ "$op_class" = "$class" ] || continue
    mutated=$(printf '%s\n' "$text" | sed -E "$expression")
    if [ "$mutated" != "$text" ]; then
      printf '%s\t%s\n' "$name" "$mutated"
    fi
  done < <(grep -v '^#' "$operators")
}

# A fault must at least parse and elaborate, so the draw skips one that does not.
builds() {
  local file=$1 line=$2 scratch
  export MUTATED=$3
  scratch=$(mktemp -d)
  cp -r rtl "$scratch/rtl"
  awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["MUTATED"]; next } { print }' \
    "$file" > "$scratch/$file"
  if (cd "$scratch" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
    --top-module hic_top_n -f rtl/hic_n.f -f rtl/macro.f >/dev/null 2>&1); then
    rm -rf "$scratch"
    return 0
  fi
  rm -rf "$scratch"
  return 1
}

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

if [ ! -f "$table" ]; then
  printf 'id\tunit\tfile\tline\told\tnew\ttest\tclass\toperator\n' > "$table"
fi
# Rows leave the table when their line is gone, so numbering continues from
# the highest id rather than the row count.
last_id=$(tail -n +2 "$table" | cut -f1 | sed 's/^M0*//' | sort -n | tail -n 1)
next_id=$((${last_id:-0} + 1))

# A unit that already has rows is topped up to its share of each class.
# Lines already in the table are not drawn again, so rows that left the
# table are replaced by new lines and the rows kept stay as they are.
for unit in "$@"; do
  read -r _ control_count data_count files < <(grep "^$unit " <<<"$share_table")
  test=test-top-n
  [ "$unit" = hic_far ] && test=test-top
  unit_test=$(awk -v u="$unit" '$1 == u { print $2 }' <<<"$test_table")
  if [ -n "$unit_test" ] && grep -qsE "^$unit_test:" dv/*/*.mk; then
    test=$unit_test
  fi
  for class in control data; do
    wanted=$control_count
    [ "$class" = data ] && wanted=$data_count
    held=$(awk -F'\t' -v u="$unit" -v c="$class" '$2 == u && $8 == c' "$table" | wc -l)
    wanted=$((wanted - held))
    drawn=0
    # shellcheck disable=SC2086
    while IFS=$'\t' read -r file line line_class text; do
      [ "$drawn" -lt "$wanted" ] || break
      FILE=$file TEXT=$text awk -F'\t' '$3 == ENVIRON["FILE"] && $5 == ENVIRON["TEXT"] { found = 1 }
        END { exit !found }' "$table" && continue
      faults=$(faults_of "$line_class" "$text")
      [ -n "$faults" ] || continue
      fault=$(shuf -n 1 --random-source=<(seeded "$unit-$file-$line") <<<"$faults")
      operator=${fault%%$'\t'*}
      mutated=${fault#*$'\t'}
      builds "$file" "$line" "$mutated" || continue
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" \
        "$line" "$text" "$mutated" "$test" "$class" "$operator" >> "$table"
      next_id=$((next_id + 1))
      drawn=$((drawn + 1))
    done < <(logic_lines $files | awk -F'\t' -v c="$class" '$3 == c' |
      shuf --random-source=<(seeded "$unit-$class"))
    echo "draw: $unit $class $drawn drawn, $held held, of $((wanted + held))"
  done
done
