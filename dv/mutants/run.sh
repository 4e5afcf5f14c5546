#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: run.sh TABLE BUILD_DIR [ID ...]
# A mutant is killed when its test fails or its watchdog fires. A mutant that
# does not build, whose old text is gone, or whose old text is on several
# lines none of which is its own number, is an error.
set -uo pipefail
table=$1
work=$2
shift 2
mkdir -p "$work"
summary="$work/summary.tsv"
: > "$summary"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv formal syn sw .verible-format.flags "$copy"/ 2>/dev/null
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
# A line moved by later edits is found again by its text, nearest first
matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
if not matches:
    sys.exit(1)

# Text found on several lines is taken only at the row's own number, because
# the nearest match could be the wrong copy
if len(matches) > 1 and number not in matches:
    sys.exit(2)
number = min(matches, key=lambda found: abs(found - number))
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  case $? in
    0) ;;
    2) echo -e "$id\terror\ttext on several lines"; return ;;
    *) echo -e "$id\terror\tline changed"; return ;;
  esac
  if make -C "$copy" "$test" BUILD=build JOBS=2 > "$copy/run.log" 2>&1; then
    echo -e "$id\tsurvived\t$test"
  elif grep -q "Vtb" "$copy/run.log" && [ -x "$copy/build/unit/${test#unit-}/Vtb" ]; then
    echo -e "$id\tkilled\t$test"
  else
    echo -e "$id\terror\tbuild failed"
  fi
}

# Up to MUTANT_JOBS mutants at a time
jobs_max=${MUTANT_JOBS:-4}
while IFS=$'\t' read -r id unit file line kind old new test; do
  if [ "$#" -gt 0 ] && [[ ! " $* " =~ " $id " ]]; then
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" > "$work/$id.result" &
done < <(grep -v "^#" "$table" | tail -n +2)
wait
cat "$work"/M*.result | sort > "$summary"
cat "$summary"

# At most two survivors may be waived, each with its reason
waivers="$(dirname "$table")/waivers.tsv"
waived=0
while IFS=$'\t' read -r id result test; do
  if [ "$result" = survived ] && grep -q "^$id"$'\t' "$waivers" 2>/dev/null; then
    waived=$((waived + 1))
    echo "$id waived: $(grep "^$id"$'\t' "$waivers" | cut -f2)"
  fi
done < "$summary"
[ "$waived" -le 2 ] || { echo "more than two waivers"; exit 1; }

killed=$(grep -c $'\tkilled' "$summary" || true)
total=$(wc -l < "$summary")
echo "$((killed + waived)) passed, $((total - killed - waived)) failed"
[ "$((killed + waived))" -eq "$total" ]
