#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

# usage: bug.sh id build-folder
TABLE=dv/formal/bugs.tsv
ID=$1
BUILD_DIR=$2
SBY=${SBY:-sby}
TIME_LIMIT=${TIME_LIMIT:-900}

collapse() { perl -pe 's/\s+/ /g; s/^ | $//g'; }
fail() {
  echo "formal-bugs: $ID: $1"
  exit 1
}

command -v "$SBY" >/dev/null || fail "$SBY not found"
row=$(awk -F'\t' -v id="$ID" 'NF == 6 && $1 == id' "$TABLE")
[[ -n $row ]] || fail "no row in $TABLE"
IFS=$'\t' read -r _ harness file old new property <<<"$row"

# COPY WITH THE BUG
dir=$BUILD_DIR/$ID
rm -rf "$dir"
mkdir -p "$dir/dv"
cp -r rtl "$dir/"
cp -r dv/formal "$dir/dv/"
count=$(OLD="$old" perl -ne '$n += () = /\Q$ENV{OLD}\E/g; END { print $n + 0 }' "$dir/$file")
[[ $count -eq 1 ]] || fail "the old text occurs $count times in $file"
OLD="$old" NEW="$new" perl -i -pe 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$dir/$file"

# BASE TASK
status=0
(cd "$dir" && timeout "$TIME_LIMIT" "$SBY" -f --prefix run "dv/formal/$harness/$harness.sby" base) \
  >"$dir/sby.log" 2>&1 || status=$?
work=$dir/run_base
[[ $status -ne 124 ]] || fail "timed out after $TIME_LIMIT s"
[[ $(head -c 4 "$work/status" 2>/dev/null) == FAIL ]] || fail "the base task did not fail, see $dir/sby.log"
[[ -s $work/engine_0/trace.vcd ]] || fail "no trace in $work/engine_0"

# The failing assertion is found by its source line in the copy that the task read
expected=$(collapse <<<"$property")
found=""
while read -r source line step; do
  text=$(sed -n "${line}p" "$work/src/$source" | collapse)
  if [[ $text == "$expected" ]]; then
    found=$step
  fi
done < <(perl -ne 'print "$1 $2 $3\n" if /failed assertion \S+ at (\S+?):(\d+)\.\S+ step (\d+)/' \
  "$dir/sby.log")
[[ -n $found ]] || fail "the trace does not fail on '$property', see $dir/sby.log"
echo "formal-bugs: $ID: $harness fails at step $found on '$property', trace $work/engine_0/trace.vcd"
