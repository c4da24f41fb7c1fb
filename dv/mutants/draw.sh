#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
cd "$repo"

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
targets=dv/mutants/targets.tsv
seed_file=dv/mutants/seed
python=${PYTHON:-python3}
operators=(eq logical less greater increment invert constant bitwise if)
header=$'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tstatus'

die() {
  echo "draw: $*" >&2
  exit 1
}

if [[ $# -ne 3 ]]; then
  die "usage: $0 UNIT CONTROL DATA"
fi
unit=$1
want_control=$2
want_data=$3
[[ $want_control =~ ^[0-9]+$ && $want_data =~ ^[0-9]+$ ]] \
  || die "CONTROL and DATA must be counts"
[[ -f $seed_file ]] || die "$seed_file is missing"
seed=$(head -n 1 "$seed_file")

# RANDOM SOURCE
# shuf reads its random bytes from a file. Hashing the seed with a key and a
# counter gives a stream that is the same on every machine.
stream() {
  local key=$1
  local blocks=$2
  local block
  for ((block = 0; block < blocks; block++)); do
    printf '%s %s %d' "$seed" "$key" "$block" | sha512sum
  done | cut -c1-128 | tr -d '\n' | tr 'a-f' 'A-F' | basenc --base16 -d
}

# SOURCE FILES
files=()
for file in rtl/"$unit"/*.sv; do
  case $file in
    *_chk.sv | *_bind.sv | *_pkg.sv | *_mon.sv) continue ;;
  esac
  [[ -f $file ]] || continue
  files+=("$file")
done
[[ ${#files[@]} -gt 0 ]] || die "no RTL files in rtl/$unit"

# TABLE
if [[ ! -f $table ]]; then
  printf '%s\n' "$header" > "$table"
fi
[[ $(head -n 1 "$table") == "$header" ]] || die "$table has an unexpected header"

last_id=$(awk -F'\t' 'NR > 1 { sub(/^m/, "", $1); if ($1 + 0 > top) top = $1 + 0 }
  END { print top + 0 }' "$table")
first_id=$((last_id + 1))

declare -A taken=()
while IFS=$'\t' read -r file line; do
  taken["$file:$line"]=1
done < <(awk -F'\t' 'NR > 1 { print $3 "\t" $4 }' "$table")

# The first row of the targets list whose file and pattern fit, the
# pattern being matched against the line in lower case
test_for() {
  LINE_TEXT=$2 awk -F'\t' -v unit="$unit" -v file="$(basename "$1")" '
    NR > 1 && $1 == unit && ($2 == "*" || $2 == file) &&
      ($3 == "*" || tolower(ENVIRON["LINE_TEXT"]) ~ $3) { print $4; exit }' "$targets"
}

# DRAW
# The key holds the first new id, so a later draw for the same unit gets
# its own order and does not bring back a line that left the table.
candidates=$("$python" dv/mutants/mutate.py candidates "${files[@]}")
[[ -n $candidates ]] || die "no line in rtl/$unit takes any operator"
order=$(shuf --random-source=<(stream "$unit $first_id" 64) <<< "$candidates")

rows=()
control=0
data=0
next_id=$first_id
while IFS=: read -r file line; do
  if ((control >= want_control && data >= want_data)); then
    break
  fi
  [[ -z ${taken["$file:$line"]:-} ]] || continue

  picked=$(shuf --random-source=<(stream "$file $line" 2) -e "${operators[@]}" | paste -sd,)
  result=$("$python" dv/mutants/mutate.py apply "$file" "$line" "$picked") || continue
  IFS=$'\t' read -r class operator new <<< "$result"
  if [[ $class == control ]]; then
    ((control < want_control)) || continue
    control=$((control + 1))
  else
    ((data < want_data)) || continue
    data=$((data + 1))
  fi

  old=$(sed -n "${line}p" "$file")
  test_id=$(test_for "$file" "$old")
  [[ -n $test_id ]] || die "$targets names no test for $file"
  rows+=("$(printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t' "$next_id" "$unit" \
    "$file" "$line" "$class" "$operator" "$old" "$new" "$test_id")")
  next_id=$((next_id + 1))
done <<< "$order"

if ((control < want_control || data < want_data)); then
  die "rtl/$unit has only $control control and $data data lines left to draw"
fi

# Rows are appended only once the whole draw has succeeded
printf '%s\n' "${rows[@]}" >> "$table"
printf '%s\n' "${rows[@]}" | cut -f1-6
