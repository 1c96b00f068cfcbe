#!/usr/bin/env bash
# usage: dv/mutants/run.sh <table> <build folder> <units> <jobs> <seconds> [ids], run from the repository root
# Without ids every row of the units runs.
set -uo pipefail

table=$1
out=$2
selected=$3
units=" $selected "
jobs=$4
limit=$5
chosen=" ${6:-} "
here=$(dirname "$0")
build_jobs=$(( $(nproc) / jobs > 0 ? $(nproc) / jobs : 1 ))

# Each mutant build is a make of its own, not a child of the calling make. A BUILD given to the
# calling make reaches the environment too, and would send every copy's build to one folder.
unset MAKEFLAGS MFLAGS MAKELEVEL BUILD TOP_BUILD DATA_BUILD

run_one() {
  local id=$1 unit=$2 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy=$out/$id log=$out/$id.log where result rc

  # fresh copy with the fault applied
  rm -rf "$copy" "$log"
  mkdir -p "$copy"
  cp -r rtl dv syn Makefile "$copy"/
  if where=$(python3 "$here/mutate.py" apply "$copy/$file" "$line" "$old" "$new"); then
    # the coverage instrumentation is cleared because it slows the build and proves nothing here
    timeout -k 30 "$limit" make -C "$copy" "$test" JOBS="$build_jobs" COVERAGE= > "$log" 2>&1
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
    elif grep -E -q -e '[0-9]+ passed, [1-9][0-9]* failed' -e 'Assertion failed' -e 'FAIL' \
      -e '[Ww]atchdog' -e 'Verilog \$stop' -e '\$fatal' "$log"; then
      result=killed
    else
      # a failure that no test reported, such as a tool or file error, is never a kill
      result="no verdict"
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

# a row marked equivalent is proved by eqy in place of its test
prove_one() {
  local id=$1 unit=$2 file=$3 line=$4
  local work=$out/$id log=$out/$id.log result rc

  rm -rf "$work" "$log"
  # eqy splits a proof into partitions, so a proof takes half the cores while the test runs start
  # (a partition of ppl_twiddle takes up to 2 GB, which rules out every core at once)
  JOBS=$(( $(nproc) / 2 > 1 ? $(nproc) / 2 : 1 )) timeout -k 30 "$limit" "$here/equiv.sh" "$table" "$id" "$work" > "$log" 2>&1
  rc=$?
  if [ "$rc" -eq 0 ]; then
    result=proven
  elif [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    result=timeout
  else
    result="not proven"
  fi

  # the partitions of a proof run to about a hundred megabytes, while the .eqy file and the log are kept
  [ "$result" = proven ] && rm -rf "$work/eqy"

  printf '%s\t%s\n' "$id" "$result" > "$out/$id.result"
  printf '%s %s eqy %s:%s %s\n' "$id" "$unit" "$file" "$line" "$result"
}

if [ ! -f "$table" ]; then
  echo "run.sh: no mutant table $table" >&2
  exit 1
fi

mkdir -p "$out"
ids=()
survivors=" "
waived=0
problems=0
# proofs first, because the longest of them sets the run's wall time when it starts last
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
  [ -z "${6:-}" ] || [[ $chosen == *" $id "* ]] || continue

  while [ "$(jobs -r -p | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  rm -f "$out/$id.result"
  ids+=("$id")
  [ "${status%% *}" != survives ] || survivors="$survivors$id "
  if [ "${status%% *}" = equivalent ]; then
    prove_one "$id" "$unit" "$file" "$line" < /dev/null &
  else
    run_one "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test" < /dev/null &
  fi
done < <(awk -F '\t' '$9 ~ /^equivalent/' "$table"; awk -F '\t' '$9 !~ /^equivalent/' "$table")
wait

# summary, where a row marked survives is an open gap of the tests that the test plan lists
passed=0
failed=0
known=0
for id in "${ids[@]}"; do
  result=$(cut -f 2 "$out/$id.result" 2> /dev/null)
  if [[ $survivors == *" $id "* ]]; then
    if [ "$result" = survived ]; then
      known=$((known + 1))
    else
      echo "$id is marked survives but its run gave: $result"
      failed=$((failed + 1))
    fi
  elif [ "$result" = killed ] || [ "$result" = proven ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$known known survivors, listed in the test plan"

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
