#!/usr/bin/env bash
# Draws RTL lines for the mutant table (dv/mutants/draw.sh [count], 30 by default).
# Units without rows share the count. A unit left with fewer than two rows then
# gets the rest on lines that have none, so a later draw adds rows and moves none.
set -euo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/../.."
export TMPDIR=${TMPDIR:-/tmp}

count=${1:-30}
table=dv/mutants/mutants.tsv
operators=dv/mutants/operators.py

# UNITS
# name, test that must catch its faults, files
UNITS=(
  "lib|dv/unit/lib/run.sh|rtl/lib/*.sv"
  "fp_alu|dv/unit/fp_alu/run.sh|rtl/zam_fp_alu.sv"
  "int_alu|dv/unit/int_alu/run.sh|rtl/zam_int_alu.sv"
  "line_buffer|dv/unit/line_buffer/run.sh|rtl/zam_line_buffer.sv rtl/zam_lb_*.sv"
  "tracker|dv/unit/tracker/run.sh|rtl/zam_tracker*.sv rtl/zam_combiner*.sv"
  "fill_engine|dv/unit/fill_engine/run.sh|rtl/zam_fill_*.sv rtl/zam_fill_engine.sv"
  "ingress|dv/run_tests.sh|rtl/zam_ingress.sv"
  "response|dv/unit/response/run.sh|rtl/zam_response*.sv"
  "csr|dv/run_tests.sh|rtl/zam_csr.sv"
  "barrier|dv/unit/barrier/run.sh|rtl/zam_barrier.sv"
  "watch_table|dv/unit/watch_table/run.sh|rtl/zam_watch_table.sv"
  "recall|dv/unit/recall/run.sh|rtl/zam_recall_*.sv"
)

scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate faults for the mutant run. Each row changes one RTL line in a copy of the tree, never the tree itself."
    printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n'
  } >"$table"
fi

# Drawn units, their files and logic lines
names=()
tests=()
files=()
lines=()
for entry in "${UNITS[@]}"; do
  IFS='|' read -r name test patterns <<<"$entry"
  if awk -F'\t' -v unit="$name" '$2 == unit { found = 1 } END { exit !found }' "$table"; then
    continue
  fi
  # shellcheck disable=SC2086
  list=$(ls $patterns 2>/dev/null | sort -u | tr '\n' ' ')
  [ -n "$list" ] || continue
  names+=("$name")
  tests+=("$test")
  files+=("$list")
  # shellcheck disable=SC2086
  lines+=("$(python3 "$operators" count $list)")
done
if [ "${#names[@]}" -eq 0 ]; then
  echo "every unit already has rows"
fi

# SHARES
# Largest remainder, ties to the earlier unit. The slots then alternate between
# control and datapath across the units in the order above.
shares=()
[ "${#names[@]}" -gt 0 ] && mapfile -t shares < <(printf '%s\n' "${lines[@]}" | awk -v total="$count" '
  { lines[NR] = $1; sum += $1 }
  END {
    given = 0
    for (i = 1; i <= NR; i++) {
      exact = total * lines[i] / sum
      share[i] = int(exact)
      rest[i] = exact - share[i]
      given += share[i]
    }
    while (given < total) {
      best = 0
      for (i = 1; i <= NR; i++) if (!(i in taken) && (best == 0 || rest[i] > rest[best])) best = i
      taken[best] = 1
      share[best]++
      given++
    }
    for (i = 1; i <= NR; i++) print share[i]
  }')

# DRAW
# A periodic source such as the output of yes gives near-identical orders for
# similar seeds, so each unit and kind seeds an AES-CTR key stream instead.
random_source() {
  local key
  key=$(printf '%s' "zagarolo-amu mutants $1" | sha256sum | cut -c1-32)
  head -c 1048576 /dev/zero |
    openssl enc -aes-128-ctr -nosalt -K "$key" -iv 00000000000000000000000000000000 >"$2"
}

next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
slot=0
for index in "${!names[@]}"; do
  name=${names[$index]}
  share=${shares[$index]}
  wanted_control=0
  wanted_datapath=0
  for ((k = 0; k < share; k++)); do
    if ((slot % 2 == 0)); then
      wanted_control=$((wanted_control + 1))
    else
      wanted_datapath=$((wanted_datapath + 1))
    fi
    slot=$((slot + 1))
  done
  echo "$name: ${lines[$index]} logic lines, $wanted_control control, $wanted_datapath datapath"

  # shellcheck disable=SC2086
  python3 "$operators" list ${files[$index]} >"$scratch/$name.list"
  for kind in control datapath; do
    wanted=$wanted_control
    [ "$kind" = datapath ] && wanted=$wanted_datapath
    [ "$wanted" -gt 0 ] || continue
    random_source "$name $kind" "$scratch/source"
    grep "^$kind" "$scratch/$name.list" |
      shuf --random-source="$scratch/source" |
      python3 "$operators" pick "$name" "${tests[$index]}" "$wanted" >"$scratch/rows"
    while IFS= read -r row; do
      next_id=$((next_id + 1))
      printf 'M%02d\t%s\n' "$next_id" "$row" >>"$table"
    done <"$scratch/rows"
  done
done

# TOP-UP
# Each added row takes the kind its unit has fewer of, control on a tie.
minimum=2
for entry in "${UNITS[@]}"; do
  IFS='|' read -r name test patterns <<<"$entry"
  have=$(awk -F'\t' -v unit="$name" '$1 ~ /^M[0-9]+$/ && $2 == unit' "$table" | wc -l)
  [ "$have" -lt "$minimum" ] || continue
  # shellcheck disable=SC2086
  list=$(ls $patterns 2>/dev/null | sort -u | tr '\n' ' ')
  [ -n "$list" ] || continue
  # shellcheck disable=SC2086
  python3 "$operators" list $list >"$scratch/$name.list"
  control=$(awk -F'\t' -v unit="$name" '$1 ~ /^M[0-9]+$/ && $2 == unit && $5 == "control"' "$table" | wc -l)
  datapath=$((have - control))
  while [ "$have" -lt "$minimum" ]; do
    kind=control
    [ "$control" -gt "$datapath" ] && kind=datapath
    random_source "$name top-up $have $kind" "$scratch/source"
    awk -F'\t' 'NR == FNR { if ($1 ~ /^M[0-9]+$/) used[$3 "\t" $4] = 1; next }
      $1 == kind && !(($2 "\t" $3) in used)' kind="$kind" "$table" "$scratch/$name.list" |
      shuf --random-source="$scratch/source" |
      python3 "$operators" pick "$name" "$test" 1 >"$scratch/rows"
    next_id=$((next_id + 1))
    printf 'M%02d\t%s\n' "$next_id" "$(cat "$scratch/rows")" >>"$table"
    echo "$name: added a $kind row"
    have=$((have + 1))
    if [ "$kind" = control ]; then control=$((control + 1)); else datapath=$((datapath + 1)); fi
  done
done

echo "$table: $(grep -c '^M' "$table") rows"
