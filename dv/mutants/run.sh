#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
ROOT_DIR=$PWD

JOBS=1
TIME_LIMIT=1200
BUILD_DIR=build/mutants
MODE=both
while getopts "j:t:b:nr" option; do
  case $option in
    j) JOBS=$OPTARG ;;
    t) TIME_LIMIT=$OPTARG ;;
    b) BUILD_DIR=$OPTARG ;;
    n) MODE=run ;;
    r) MODE=report ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

TABLE=dv/mutants/mutants.tsv
WAIVERS=dv/mutants/waivers.tsv
MAX_WAIVED=2
MIN_ROWS=30
VERILATOR=${VERILATOR:-verilator}
mkdir -p "$BUILD_DIR"
BUILD_DIR=$(cd "$BUILD_DIR" && pwd)
CCACHE_DIR=${CCACHE_DIR:-$BUILD_DIR/ccache}

# TOOLS
for tool in "$VERILATOR" make perl timeout tar git ccache; do
  command -v "$tool" >/dev/null || { echo "mutants: $tool not found"; exit 1; }
done
if ls dv/mutants/eqy/*.eqy >/dev/null 2>&1; then
  command -v eqy >/dev/null || { echo "mutants: eqy not found"; exit 1; }
fi
# A moved line is followed through the history of its file
if [[ $(git rev-parse --is-shallow-repository) != false ]]; then
  echo "mutants: the clone is shallow, so moved lines cannot be followed"
  exit 1
fi

collapse() { perl -pe 's/\s+/ /g; s/^ | $//g'; }
text_at() { sed -n "$2p" "$1" | collapse; }
lines_with() { OLD="$2" perl -ne 'chomp; s/\s+/ /g; s/^ | $//g; print "$.\n" if $_ eq $ENV{OLD}' "$1"; }

# LINE OF A ROW
# Prints the line of the copy that holds the row's old text, or nothing. Where the commit that
# wrote the row holds the text at the row's line, that line is followed through the diff to the
# checkout, blanks ignored. Otherwise the row's line is taken if it holds the text, and then the
# only line of the file that does.
locate() {
  local copy=$1 file=$2 line=$3 old=$4 commit=$5 mapped from count found
  if [[ $commit != 0000000* ]] && git cat-file -e "$commit:$file" 2>/dev/null &&
    [[ $(git show "$commit:$file" | sed -n "${line}p" | collapse) == "$old" ]]; then
    mapped=$(git diff -w -U0 "$commit" -- "$file" | perl -e '
      my ($line, $shift) = (shift, 0);
      while (<STDIN>) {
        next unless /^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@/;
        my ($from, $from_count, $to, $to_count) = ($1, $2 // 1, $3, $4 // 1);
        if ($from_count == 0) { $shift += $to_count if $line > $from; next; }
        last if $line < $from;
        if ($line < $from + $from_count) { print "$to $to_count\n"; exit; }
        $shift += $to_count - $from_count;
      }
      print $line + $shift, " 1\n";' "$line")
    read -r from count <<<"$mapped"
    found=$(lines_with "$copy" "$old" | awk -v from="$from" -v count="$count" '$1 >= from && $1 < from + count')
  elif [[ $(text_at "$copy" "$line") == "$old" ]]; then
    found=$line
  else
    found=""
  fi
  [[ $(wc -w <<<"$found") -eq 1 ]] || found=$(lines_with "$copy" "$old")
  [[ $(wc -w <<<"$found") -ne 1 ]] || echo "$found"
}

# ONE MUTANT
# Writes result, line and detail into <id>/result. Only the test target failing after its
# simulators were built, with a failed check, an assertion or the cycle watchdog in its log,
# is a kill. A build error, a crash without a verdict and the wall-clock limit are not.
run_one() {
  local id=$1 row unit class file line old new test commit
  local dir=$BUILD_DIR/$id
  local at start result detail status failed verdict
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print NR }' "$TABLE")
  IFS=$'\t' read -r id unit class file line old new test < <(sed -n "${row}p" "$TABLE")
  commit=$(git blame --porcelain -L "$row,$row" -- "$TABLE" | awk 'NR == 1 { print $1 }')
  rm -rf "$dir"
  mkdir -p "$dir/src" "$dir/build"
  git ls-files -z --cached --others --exclude-standard | tar --null -T - -cf - | tar -xf - -C "$dir/src"

  old=$(collapse <<<"$old")
  at=$(locate "$dir/src/$file" "$file" "$line" "$old" "$commit")
  if [[ -z $at ]]; then
    printf 'line gone\t-\t%s\n' "no line of $file holds the old text" >"$dir/result"
    return
  fi
  detail=""
  [[ $at -eq $line ]] || detail="moved to line $at"
  NEW="$new" LINE="$at" perl -i -pe 's/^(\s*).*$/$1$ENV{NEW}/ if $. == $ENV{LINE}' "$dir/src/$file"

  # Unchanged objects of the unit's simulators come from the compiler cache of the top make
  start=$SECONDS
  status=0
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL OBJCACHE=ccache CCACHE_DIR="$CCACHE_DIR" \
    CCACHE_BASEDIR="$ROOT_DIR" CCACHE_NOHASHDIR=1 timeout --kill-after=30 "$TIME_LIMIT" \
    make -C "$dir/src" "$test" BUILD="$dir/build" VERILATOR="$VERILATOR" >"$dir/test.log" 2>&1 ||
    status=$?
  detail="${detail:+$detail, }$((SECONDS - start)) s"

  # The first failure in the log names the kind of kill
  failed=$(grep -o 'make: \*\*\* \[[^]]*\]' "$dir/test.log" | head -1 | sed 's/.*: //; s/]$//' || true)
  verdict=$(perl -ne '
    if (/Assertion failed in \S*\.a_\w+:/) { print "assertion"; exit }
    if (/watchdog|timed out|no end after|no done within/i) { print "watchdog"; exit }
    if (/passed, [1-9]\d* failed|\bFAIL|%(Error|Fatal): dv\//) { print "check"; exit }' "$dir/test.log")
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    result=timeout
  elif [[ $status -eq 0 ]]; then
    result=survived
  elif [[ $failed == "$dir/build/"* ]]; then
    result=no-build
    detail="$detail, $failed"
  elif [[ -z $verdict ]]; then
    result=error
    detail="$detail, exit $status with no verdict in the log"
  else
    result=killed
    detail="$detail, $verdict"
  fi

  # The proof reads gold/, the unmutated files, and gate/, the mutated copy. It gets twice the
  # limit of the test, because it runs thousands of small solver calls.
  if [[ $result == survived && -f dv/mutants/eqy/$id.eqy ]]; then
    mkdir -p "$dir/eqy/gold"
    git ls-files -z --cached --others --exclude-standard | tar --null -T - -cf - | tar -xf - -C "$dir/eqy/gold"
    ln -s ../src "$dir/eqy/gate"
    start=$SECONDS
    status=0
    (cd "$dir/eqy" && timeout --kill-after=30 $((2 * TIME_LIMIT)) \
      eqy -j 4 -f "$ROOT_DIR/dv/mutants/eqy/$id.eqy" >eqy.log 2>&1) || status=$?
    if [[ $status -eq 0 ]]; then
      result=equivalent
      detail="$detail, eqy proof in $((SECONDS - start)) s"
    elif [[ $status -eq 124 || $status -eq 137 ]]; then
      result=timeout
      detail="$detail, eqy stopped at the limit of $((2 * TIME_LIMIT)) s"
    else
      detail="$detail, no eqy proof"
    fi
  fi
  if [[ $result == survived ]] && cut -f1 "$WAIVERS" | grep -qxF -- "$id"; then
    result=waived
  fi
  printf '%s\t%s\t%s\n' "$result" "$at" "$detail" >"$dir/result"
}
export -f run_one locate collapse text_at lines_with
export BUILD_DIR CCACHE_DIR ROOT_DIR TABLE TIME_LIMIT VERILATOR WAIVERS

# ROWS
all_rows=$(awk -F'\t' 'NR > 1 { print $1 }' "$TABLE")
rows=$(tr ' ' '\n' <<<"${*:-$all_rows}")
for id in $rows; do
  grep -qxF -- "$id" <<<"$all_rows" || { echo "mutants: no row $id in $TABLE"; exit 1; }
done

if [[ $MODE != report ]]; then
  xargs -n 1 -P "$JOBS" bash -c 'set -euo pipefail; run_one "$1"' _ <<<"$rows"
fi
if [[ $MODE == run ]]; then
  for id in $rows; do
    printf '%s %s\n' "$id" "$(cut -f1,3 "$BUILD_DIR/$id/result" | tr '\t' ' ')"
  done
  exit 0
fi

# RESULTS
passed=0
failed=0
waived=0
printf '%-4s %-7s %-9s %-36s %-10s %s\n' id unit class line result detail
while IFS=$'\t' read -r id unit class file line old new test; do
  grep -qxF -- "$id" <<<"$rows" || continue
  result="not run"
  at=$line
  detail="no result in $BUILD_DIR/$id"
  [[ ! -f $BUILD_DIR/$id/result ]] || IFS=$'\t' read -r result at detail <"$BUILD_DIR/$id/result"
  printf '%-4s %-7s %-9s %-36s %-10s %s\n' "$id" "$unit" "$class" "${file#rtl/}:$at" "$result" "$detail"
  case $result in
    killed | equivalent) passed=$((passed + 1)) ;;
    waived)
      passed=$((passed + 1))
      waived=$((waived + 1))
      ;;
    *) failed=$((failed + 1)) ;;
  esac
done < <(tail -n +2 "$TABLE")

# TABLE RULES
count=$(wc -w <<<"$all_rows")
if [[ $count -lt $MIN_ROWS ]]; then
  echo "mutants: the table holds $count rows, fewer than $MIN_ROWS; draw more with dv/mutants/draw.sh"
  failed=$((failed + 1))
fi
if [[ $waived -gt $MAX_WAIVED ]]; then
  echo "mutants: $waived rows waived, more than $MAX_WAIVED"
  failed=$((failed + 1))
fi
for id in $(tail -n +2 "$WAIVERS" | cut -f1) $(ls dv/mutants/eqy | sed -n 's/\.eqy$//p'); do
  grep -qxF -- "$id" <<<"$all_rows" || { echo "mutants: waiver or proof for $id, which is no row" && failed=$((failed + 1)); }
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
