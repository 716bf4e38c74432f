#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
ROOT_DIR=$PWD

UNITS="prim csr dma ratedm qpp llrmem siso stop sched esd enc"
JOBS=8
TIME_LIMIT=600
BUILD_DIR=build/mutants
while getopts "u:j:t:b:" option; do
  case $option in
    u) UNITS=$OPTARG ;;
    j) JOBS=$OPTARG ;;
    t) TIME_LIMIT=$OPTARG ;;
    b) BUILD_DIR=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
SELECTED=" $* "

TABLE=dv/mutants/mutants.tsv
WAIVERS=dv/mutants/waivers.tsv
KNOWN=dv/mutants/known_survivors.tsv
VERILATOR=${VERILATOR:-verilator}
mkdir -p "$BUILD_DIR"
BUILD_DIR=$(cd "$BUILD_DIR" && pwd)

# TOOLS
for tool in "$VERILATOR" make perl timeout tar git; do
  command -v "$tool" >/dev/null || { echo "mutants: $tool not found"; exit 1; }
done
if ls dv/mutants/eqy/*.eqy >/dev/null 2>&1; then
  command -v eqy >/dev/null || { echo "mutants: eqy not found"; exit 1; }
fi

# ONE MUTANT
# Writes result and detail into <id>/result. Only the test target failing after its simulators
# were built is a kill; a build error and the wall-clock limit are not.
run_one() {
  local id=$1 unit class file line old new test
  local dir=$BUILD_DIR/$id
  local found committed rank start result detail status failed
  IFS=$'\t' read -r id unit class file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  rm -rf "$dir"
  mkdir -p "$dir/src" "$dir/build"
  git ls-files -z --cached --others --exclude-standard | tar --null -T - -cf - | tar -xf - -C "$dir/src"

  # Text is compared with its runs of blanks collapsed, so a reformatted line still matches
  old=$(perl -pe 's/\s+/ /g' <<<"$old" | perl -pe 's/^\s+|\s+$//g')
  found=$(OLD="$old" perl -ne 'chomp; s/^\s+|\s+$//g; s/\s+/ /g; print "$.\n" if $_ eq $ENV{OLD}' "$dir/src/$file")
  # Text that occurs several times is followed by its rank among the occurrences in the
  # committed file, if that file still holds it at the row's line
  committed=$(git show "HEAD:$file" 2>/dev/null |
    OLD="$old" perl -ne 'chomp; s/^\s+|\s+$//g; s/\s+/ /g; print "$.\n" if $_ eq $ENV{OLD}')
  rank=$(grep -nx "$line" <<<"$committed" | cut -d: -f1)
  if [[ $(sed -n "${line}p" "$dir/src/$file" | perl -pe 's/^\s+|\s+$//g; s/\s+/ /g') == "$old" ]]; then
    detail=""
  elif [[ $(wc -w <<<"$found") -eq 1 ]]; then
    detail="moved to line $found"
    line=$found
  elif [[ -n $rank && $(wc -w <<<"$found") -eq $(wc -w <<<"$committed") ]]; then
    line=$(sed -n "${rank}p" <<<"$found")
    detail="moved to line $line, occurrence $rank"
  else
    printf 'line gone\t%s\n' "line $line no longer holds the old text" >"$dir/result"
    return
  fi
  NEW="$new" LINE="$line" perl -i -pe 's/^(\s*).*$/$1$ENV{NEW}/ if $. == $ENV{LINE}' "$dir/src/$file"

  start=$SECONDS
  status=0
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout --kill-after=30 "$TIME_LIMIT" \
    make -C "$dir/src" "$test" BUILD="$dir/build" VERILATOR="$VERILATOR" >"$dir/test.log" 2>&1 ||
    status=$?
  detail="${detail:+$detail, }$((SECONDS - start)) s"

  failed=$(grep -o 'make: \*\*\* \[[^]]*\]' "$dir/test.log" | head -1 | sed 's/.*: //; s/]$//')
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    result=timeout
  elif [[ $status -eq 0 ]]; then
    result=survived
  elif [[ $failed == "$dir/build/"* ]]; then
    result=no-build
    detail="$detail, $failed"
  else
    result=killed
    if grep -q "Assertion failed in [^ ]*\.a_[a-z0-9_]*:" "$dir/test.log"; then
      detail="$detail, assertion"
    elif grep -qi "watchdog\|timed out\|no end after\|no done within" "$dir/test.log"; then
      detail="$detail, watchdog"
    else
      detail="$detail, check"
    fi
  fi

  # The proof reads gold/, the unmutated files, and gate/, the mutated copy
  if [[ $result == survived && -f dv/mutants/eqy/$id.eqy ]]; then
    mkdir -p "$dir/eqy/gold"
    git ls-files -z --cached --others --exclude-standard | tar --null -T - -cf - | tar -xf - -C "$dir/eqy/gold"
    ln -s ../src "$dir/eqy/gate"
    start=$SECONDS
    if (cd "$dir/eqy" && eqy -j 4 -f "$ROOT_DIR/dv/mutants/eqy/$id.eqy" >eqy.log 2>&1); then
      result=equivalent
      detail="$detail, eqy proof in $((SECONDS - start)) s"
    else
      detail="$detail, no eqy proof"
    fi
  fi
  if [[ $result == survived ]] && [[ -f $WAIVERS ]] && cut -f1 "$WAIVERS" | grep -qx "$id"; then
    result=waived
  fi
  # An open survivor listed as a known issue is reported but does not fail the run
  if [[ $result == survived ]] && [[ -f $KNOWN ]] && cut -f1 "$KNOWN" | grep -qx "$id"; then
    result=known
  fi
  printf '%s\t%s\n' "$result" "$detail" >"$dir/result"
}
export -f run_one
export BUILD_DIR ROOT_DIR TABLE TIME_LIMIT VERILATOR WAIVERS KNOWN

# ROWS
rows=$(awk -F'\t' -v units=" $UNITS " -v selected="$SELECTED" '
  NR > 1 && index(units, " " $2 " ") && (selected ~ /^ *$/ || index(selected, " " $1 " "))' "$TABLE")
if [[ -z $rows ]]; then
  echo "mutants: no row selected"
  exit 1
fi

# Units with the longest test targets start first
awk -F'\t' '{ print index("ratedm sched prim dma siso enc csr stop esd qpp llrmem", $2) "\t" $1 }' <<<"$rows" |
  sort -n -s -k1,1 | cut -f2 | xargs -P "$JOBS" -I {} bash -c 'run_one "$1"' _ {}

# RESULTS
passed=0
failed=0
known=0
printf '%-4s %-7s %-9s %-36s %-11s %s\n' id unit class line result detail
while IFS=$'\t' read -r id unit class file line old new test; do
  IFS=$'\t' read -r result detail <"$BUILD_DIR/$id/result"
  printf '%-4s %-7s %-9s %-36s %-11s %s\n' "$id" "$unit" "$class" "${file#rtl/}:$line" "$result" "$detail"
  case $result in
    killed | equivalent | waived) passed=$((passed + 1)) ;;
    known) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done <<<"$rows"
[[ $known -eq 0 ]] || echo "open survivors listed in $KNOWN: $known"
echo "$passed passed, $failed failed, $known skipped"
[[ $failed -eq 0 ]]
