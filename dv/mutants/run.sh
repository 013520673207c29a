#!/usr/bin/env bash
set -uo pipefail
cd "$(git rev-parse --show-toplevel)"

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
proofs=${MUTANT_PROOFS:-dv/mutants/proofs.tsv}
eqy=${EQY:-eqy}
proof_timeout=${MUTANT_PROOF_TIMEOUT:-600}
proof_jobs=${MUTANT_PROOF_JOBS:-2}
work=${MUTANT_DIR:-build/mutants}
parallel=$(nproc)
[ "${MUTANT_JOBS:-$parallel}" -lt "$parallel" ] && parallel=$MUTANT_JOBS
max_waivers=2

fail() {
  echo "error: $*"
  exit 1
}

[ -s "$table" ] || fail "no table $table"
mapfile -t rows < <(grep -v '^#' "$table" | grep -v '^[[:space:]]*$')
[ "${#rows[@]}" -gt 0 ] || fail "$table has no rows"

# WAIVERS
declare -A waived=()
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z $id || $id == '#'* ]] && continue
    [ -n "$reason" ] || fail "waiver $id has no reason"
    printf '%s\n' "${rows[@]}" | cut -f1 | grep -qx "$id" || fail "waiver $id names no row of $table"
    waived[$id]=$reason
  done <"$waivers"
fi
[ "${#waived[@]}" -le "$max_waivers" ] || fail "${#waived[@]} waivers, at most $max_waivers are allowed"

# PROOFS
declare -A proof=()
if [ -f "$proofs" ]; then
  while IFS=$'\t' read -r id job; do
    [[ -z $id || $id == '#'* ]] && continue
    [ -n "$job" ] || fail "proof $id has no eqy job"
    printf '%s\n' "${rows[@]}" | cut -f1 | grep -qx "$id" || fail "proof $id names no row of $table"
    [ -z "${waived[$id]:-}" ] || fail "$id is both waived and proved"
    proof[$id]=$job
  done <"$proofs"
fi

# SELECTION
selected=()
if [ $# -gt 0 ]; then
  for id in "$@"; do
    row=$(printf '%s\n' "${rows[@]}" | awk -F'\t' -v id="$id" '$1 == id')
    [ -n "$row" ] || fail "no row $id in $table"
    selected+=("$row")
  done
elif [ -n "${MUTANT_UNITS+set}" ]; then
  for unit in $MUTANT_UNITS; do
    [ -f "rtl/$unit/$unit.f" ] || fail "no unit $unit"
  done
  for row in "${rows[@]}"; do
    unit=$(cut -f3 <<<"$row")
    [[ " $MUTANT_UNITS " == *" $unit "* ]] && selected+=("$row")
  done
else
  selected=("${rows[@]}")
fi

# LOG MARKERS
trim() {
  sed 's/^[[:space:]]*//; s/[[:space:]]*$//' <<<"$1"
}

# A build error is a compiler message with a file and line, and a failed check is a run-time
# message followed by its simulation time.
markers() {
  NAME=$2 awk '
    /^[^[:space:]]+:[0-9]+: error: / { build = 1 }
    message && /^[[:space:]]+Time: [0-9]+/ { check = 1 }
    { message = /^(ERROR|FATAL): / }
    /^TEST FAILED/ { check = 1 }
    {
      text = $0
      gsub(/^[[:space:]]+|[[:space:]]+$/, "", text)
      if (text == "TEST PASSED " ENVIRON["NAME"]) passed = 1
    }
    END { print build + 0, check + 0, passed + 0 }' "$1"
}

# JUDGE ONE TEST
judge() {
  local folder=$1 test=$2 status build check passed
  [ -f "$folder/$test.log" ] && [ -f "$folder/$test.rc" ] || { echo "no verdict|missing log"; return; }
  status=$(<"$folder/$test.rc")
  case $status in
    124 | 137) echo "no verdict|wall-clock time-out"; return ;;
  esac
  read -r build check passed < <(markers "$folder/$test.log" "$test")

  if [ "$build" = 1 ] && [ "$check" = 1 ]; then
    echo "no verdict|both build errors and failed checks in the log"
  elif [ "$build" = 1 ]; then
    echo "no build|"
  elif [ "$status" = 0 ] && [ "$passed" = 1 ]; then
    echo "passed|"
  elif [ "$check" = 1 ]; then
    echo "killed|"
  else
    echo "no verdict|exit code $status without a failed check"
  fi
}

# Untracked files are copied too, because a unit can be tested before it is committed.
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  git ls-files -z --cached --others --exclude-standard |
    while IFS= read -r -d '' path; do [ -e "$path" ] && printf '%s\0' "$path"; done |
    xargs -0 cp -P --parents -t "$1"
}

run_tests() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$1" --no-print-directory test \
    T="$2" TEST_DIR=build/test NPROC="$3" >>"$1/make.log" 2>&1
}

# PROVE ONE ROW
# The gold design is the unmutated copy and the gate is the row's own copy. A proof counts only
# when eqy exits 0 with its PASS status, so a failed, undecided or timed-out run is no proof.
# A job that does not read the mutated file on the gate side would pass without looking at the
# fault, so it is refused.
prove() {
  local copy=$1 job=$2 file=$3 folder=$1/build/eqy status start seconds
  [ -f "$job" ] || { echo "no eqy job $job"; return 1; }
  grep -qF "@GATE@/$file" "$job" || { echo "eqy job $job does not read $file"; return 1; }
  mkdir -p "$folder"
  sed -e "s|@GOLD@|$root/base|g" -e "s|@GATE@|$root/${copy##*/}|g" "$job" >"$folder/job.eqy"

  start=$SECONDS
  timeout "$proof_timeout" "$eqy" -f -j "$proof_jobs" -d "$folder/work" "$folder/job.eqy" \
    >"$folder/eqy.log" 2>&1
  status=$?
  seconds=$((SECONDS - start))
  if [ "$status" = 0 ] && [ -f "$folder/work/PASS" ] &&
    grep -q 'Successfully proved designs equivalent' "$folder/eqy.log"; then
    echo "eqy ${seconds}s"
    return 0
  fi
  case $status in
    124 | 137) echo "eqy time-out after ${seconds}s" ;;
    *) echo "eqy exit $status after ${seconds}s" ;;
  esac
  return 1
}

# RUN ONE ROW
run_row() {
  local id class unit file line old new tests copy text found result verdict note test
  IFS=$'\t' read -r id class unit file line old new tests <<<"$1"
  copy=$work/$id
  copy_tree "$copy"

  # The old text is sought at its own line first, then at the nearest line that holds it, because
  # edits above a row move it and may add a twin further down.
  text=$(sed -n "${line}p" "$copy/$file" 2>/dev/null)
  if [ "$(trim "$text")" != "$old" ]; then
    found=$(OLD="$old" LINE="$line" awk '
      { gsub(/^[[:space:]]+|[[:space:]]+$/, "") }
      $0 == ENVIRON["OLD"] {
        distance = FNR - ENVIRON["LINE"]
        if (distance < 0) distance = -distance
        if (best == "" || distance < best) { best = distance; nearest = FNR }
      }
      END { if (nearest != "") print nearest }' "$copy/$file" 2>/dev/null)
    if [ -z "$found" ]; then
      printf '%s\tline gone\t\t%s:%s\n' "$id" "$file" "$line" >"$copy/verdict"
      return
    fi
    line=$found
  fi

  # APPLY
  NEW="$new" awk -v target="$line" '
    FNR == target { match($0, /^[[:space:]]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }' "$copy/$file" >"$copy/$file.mutant"
  if [ -z "$tests" ] || cmp -s "$copy/$file" "$copy/$file.mutant"; then
    printf '%s\tno verdict\t\t%s:%s has no test or no change\n' "$id" "$file" "$line" >"$copy/verdict"
    return
  fi
  mv "$copy/$file.mutant" "$copy/$file"

  # TESTS
  # The first kill ends the row. A build failure ends it too, since every test builds the same file.
  verdict=survived
  note=''
  for test in ${tests//,/ }; do
    run_tests "$copy" "$test" 1
    result=$(judge "$copy/build/test" "$test")
    case ${result%%|*} in
      killed | "no build")
        verdict=${result%%|*}
        note=$test
        break
        ;;
      "no verdict")
        verdict="no verdict"
        note="$test ${result#*|}"
        ;;
    esac
  done

  # EQUIVALENCE
  if [ "$verdict" = survived ] && [ -n "${proof[$id]:-}" ]; then
    if note=$(prove "$copy" "${proof[$id]}" "$file"); then
      verdict=proved
    fi
  fi

  [ "$verdict" = survived ] && [ -n "${waived[$id]:-}" ] && verdict=waived
  printf '%s\t%s\t%s\t%s:%s\n' "$id" "$verdict" "$note" "$file" "$line" >"$copy/verdict"
  # The copy keeps its sources and logs, not its simulator builds.
  rm -rf "$copy/build/cache"
}

# BASELINE
# Every test of the selection must pass on the unmutated tree, or its failures would count as kills.
[ "${#selected[@]}" -gt 0 ] || fail "no row selected"
baseline=$(printf '%s\n' "${selected[@]}" | cut -f8 | tr ',' '\n' | grep -v '^$' | sort -u | tr '\n' ' ')
for row in "${selected[@]}"; do
  if [ -n "${proof[$(cut -f1 <<<"$row")]:-}" ]; then
    command -v "$eqy" >/dev/null || fail "$eqy is not on PATH"
    break
  fi
done
for test in $baseline; do
  awk -v name="$test" '$1 == name { found = 1 } END { exit !found }' dv/tests.list || fail "no test $test in dv/tests.list"
done
mkdir -p "$work"
root=$(realpath "$work")
copy_tree "$work/base"

# MUTANT_BASELINE may name the test folder of a make test run on this same tree, as .ci/run does. A
# test whose log there passed and is newer than every file of the tree is judged from that log and
# not run again. Any other test of the selection runs here.
rerun=$baseline
if [ -n "${MUTANT_BASELINE:-}" ]; then
  [ -d "$MUTANT_BASELINE" ] || fail "no test folder $MUTANT_BASELINE"
  newest=$(git ls-files -z --cached --others --exclude-standard |
    while IFS= read -r -d '' path; do [ -e "$path" ] && printf '%s\0' "$path"; done |
    xargs -0 stat -c %Y | sort -n | tail -1)
  [ -n "$newest" ] || fail "no file of the tree has a time"
  rerun=''
  mkdir -p "$work/base/build/test"
  for test in $baseline; do
    if [ -f "$MUTANT_BASELINE/$test.log" ] && [ "$(stat -c %Y "$MUTANT_BASELINE/$test.log")" -gt "$newest" ] &&
      [ "$(judge "$MUTANT_BASELINE" "$test")" = "passed|" ]; then
      cp "$MUTANT_BASELINE/$test.log" "$MUTANT_BASELINE/$test.rc" "$work/base/build/test/"
    else
      rerun="$rerun $test"
    fi
  done
  echo "mutants: $(($(wc -w <<<"$baseline") - $(wc -w <<<"$rerun"))) baseline tests judged from $MUTANT_BASELINE"
fi
[ -z "${rerun// /}" ] || run_tests "$work/base" "$rerun" "$parallel"
for test in $baseline; do
  result=$(judge "$work/base/build/test" "$test")
  [ "${result%%|*}" = passed ] || fail "$test fails on the unmutated tree ($work/base/build/test/$test.log)"
done

# PARALLEL RUN
for row in "${selected[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  (
    run_row "$row"
    id=$(cut -f1 <<<"$row")
    if [ -f "$work/$id/verdict" ]; then
      cut -f1-4 "$work/$id/verdict" | tr '\t' ' ' | tr -s ' '
    fi
  ) &
done
wait

# SUMMARY
declare -A count=()
verdicts=$work/verdicts.tsv
: >"$verdicts"
for row in "${selected[@]}"; do
  id=$(cut -f1 <<<"$row")
  if [ -f "$work/$id/verdict" ]; then
    cat "$work/$id/verdict" >>"$verdicts"
    verdict=$(cut -f2 "$work/$id/verdict")
  else
    printf '%s\tno verdict\t\trow did not finish\n' "$id" >>"$verdicts"
    verdict="no verdict"
  fi
  count[$verdict]=$((${count[$verdict]:-0} + 1))
  if [ -n "${waived[$id]:-}" ] && [ "$verdict" != waived ]; then
    echo "note: $id is waived but was $verdict"
  fi
  if [ -n "${proof[$id]:-}" ] && [ "$verdict" != proved ]; then
    echo "note: $id has a proof but was $verdict"
  fi
done

echo "mutants: ${count[killed]:-0} killed, ${count[proved]:-0} proved, ${count[survived]:-0} survived, ${count[waived]:-0} waived, ${count[no build]:-0} no build"
echo "mutants: ${count[line gone]:-0} line gone, ${count[no verdict]:-0} no verdict, ${#selected[@]} rows"

# A row that does not build or whose line is gone must leave the table, so it fails the run as well.
for verdict in survived "no build" "line gone" "no verdict"; do
  [ "${count[$verdict]:-0}" -eq 0 ] || exit 1
done
