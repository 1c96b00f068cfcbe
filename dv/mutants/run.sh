#!/usr/bin/env bash
# usage: dv/mutants/run.sh <table> <build folder> <units> <jobs> <seconds>, run from the repository root
set -uo pipefail

table=$1
out=$2
selected=$3
units=" $selected "
jobs=$4
limit=$5
here=$(dirname "$0")
build_jobs=$(( $(nproc) / jobs > 0 ? $(nproc) / jobs : 1 ))

# each mutant build is a make of its own, not a child of the calling make
unset MAKEFLAGS MFLAGS MAKELEVEL

run_one() {
  local id=$1 unit=$2 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy=$out/$id log=$out/$id.log where result rc

  # fresh copy with the fault applied
  rm -rf "$copy" "$log"
  mkdir -p "$copy"
  cp -r rtl dv syn Makefile "$copy"/
  if where=$(python3 "$here/mutate.py" apply "$copy/$file" "$line" "$old" "$new"); then
    timeout -k 30 "$limit" make -C "$copy" "$test" JOBS="$build_jobs" > "$log" 2>&1
    rc=$?

    # a compile failure or the wall-clock limit is never a kill
    if [ "$rc" -eq 0 ]; then
      result=survived
    elif [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
      result=timeout
    elif find "$copy/build" -name build.log -print0 2> /dev/null | xargs -0 cat "$log" |
      grep -E -q -e '^%Error: (Exiting due to|Internal Error|Command Failed)' -e '^%Error: .* exited with' \
        -e '^[^ ]+\.(cpp|h):[0-9]+:[0-9]+: (fatal )?error:'; then
      result="build error"
    else
      result=killed
    fi

    # the objects run to a few hundred megabytes per mutant, while the sources and the log are kept
    rm -rf "$copy/build"
  else
    where=$line
    result="line gone"
  fi

  [ "$where" = "$line" ] || where="$where (was $line)"
  printf '%s\t%s\n' "$id" "$result" > "$out/$id.result"
  printf '%s %s %s %s:%s %s\n' "$id" "$unit" "$test" "$file" "$where" "$result"
}

if [ ! -f "$table" ]; then
  echo "run.sh: no mutant table $table" >&2
  exit 1
fi

mkdir -p "$out"
ids=()
waived=0
problems=0
while IFS=$'\t' read -r id unit class file line old new test status; do
  [ -n "$id" ] && [ "$id" != id ] && [ "${id:0:1}" != "#" ] || continue

  # a waiver carries its reason after the word
  if [ "${status%% *}" = waived ]; then
    waived=$((waived + 1))
    if [ "$status" = waived ]; then
      echo "$id is waived without a reason"
      problems=1
    fi
    continue
  fi
  [[ $units == *" $unit "* ]] || continue

  while [ "$(jobs -r -p | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  rm -f "$out/$id.result"
  ids+=("$id")
  run_one "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test" < /dev/null &
done < "$table"
wait

# summary
passed=0
failed=0
for id in "${ids[@]}"; do
  if [ "$(cut -f 2 "$out/$id.result" 2> /dev/null)" = killed ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
if [ "${#ids[@]}" -eq 0 ]; then
  echo "no mutant of the units $selected is in $table"
  problems=1
fi
if [ "$waived" -gt 2 ]; then
  echo "$waived rows are waived and at most two may be"
  problems=1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$problems" -eq 0 ]
