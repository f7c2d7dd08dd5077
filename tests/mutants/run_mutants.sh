#!/bin/bash
# Mutation check: applies each one-line fault of the tables to a copy of the tree and runs the
# test named for it. The faults are deliberate test bugs; the checked-out tree is never changed.
# KILLED: the test failed (check, assertion or cycle watchdog). ERROR (no kill): the fault text
# was not found exactly once on its line, the build failed, or the wall-clock limit ran out.
set -u
cd "$(dirname "$0")/../.." || exit 2
tables=${MUTANT_TABLE:-tests/mutants/mutants.tsv}  # one table, or several separated by spaces
work=$(realpath -m "${MUTANT_DIR:-build/mutants}")
jobs=${MUTANT_JOBS:-3}
export limit=${MUTANT_TIMEOUT:-1200} work tree=$work/tree
# Every copy compiles through one C++ object cache (when the Makefile uses ccache): a copy's
# unchanged generated files are the baseline's, already compiled
export CCACHE_DIR=${CCACHE_DIR:-$work/ccache}
# Without the coverage points, which make a run several times slower and decide no verdict
export TEST_COVERAGE=${TEST_COVERAGE:-0}

# copy ID [FILE LINE OLD NEW]: a fresh copy of the snapshot, with the fault applied if given
copy() {
  rm -rf "${work:?}/$1" && cp -r "$tree" "$work/$1" || return 1
  [ $# -eq 1 ] && return 0
  cp "$tree/$2" "$work/$1/$2.orig"  # the gold side of an equivalence proof
  awk -v n="$3" -v old="$4" -v new="$5" 'NR == n {
      rest = $0; out = ""; hits = 0
      while ((i = index(rest, old)) > 0) { hits++; out = out substr(rest, 1, i - 1) new; rest = substr(rest, i + length(old)) }
      if (hits != 1) exit 3
      $0 = out rest
    } { print }' "$tree/$2" > "$work/$1/$2" && ! cmp -s "$tree/$2" "$work/$1/$2"
}

# run ID TEST: prints "ID RESULT DETAIL"
run() {
  local log=$work/$1/make.log rc detail
  timeout "$limit" make -C "$work/$1" "test-$2" BUILD="$work/$1/build" > "$log" 2>&1
  rc=$?
  rm -f "$work/$1"/build/*/obj/*.gch  # left behind by a build that the time limit ended
  detail=$(grep -m1 -E '%(Error|Fatal|Warning-ASSERT)|Assertion|^NO PASS LINE' "$log" | tr -s ' \t' ' ' | cut -c1-110)
  if [ $rc -eq 0 ]; then echo "$1 SURVIVED $(grep -c '^[a-z_0-9]*\[[0-9]*\]: TEST PASSED' "$log") runs passed"
  elif [ $rc -eq 124 ]; then echo "$1 ERROR wall-clock limit of ${limit}s"
  elif grep -q '^BUILD FAILED' "$log"; then echo "$1 ERROR build failed"
  elif grep -qE '^(FAILED|NO PASS LINE)' "$log"; then echo "$1 KILLED ${detail:-test failed}"
  else echo "$1 ERROR make failed (rc $rc)"; fi
}

# one N: job N of jobs.tsv (a baseline, or a fault and, for a survivor with an eqy script, its
# equivalence proof)
one() {
  local id file line old new test waiver res
  IFS=$'\t' read -r id file line old new test waiver < <(sed -n "$1p" "$work/jobs.tsv")
  if [ "$id" = base ]; then copy "base_$test" && run "base_$test" "$test"; return; fi
  copy "$id" "$file" "$line" "$old" "$new" || { echo "$id ERROR fault text not found exactly once on $file:$line"; return; }
  res=$(run "$id" "$test")
  if [[ $res == "$id SURVIVED "* ]] && [ "${waiver%% *}" = eqy ]; then
    if (cd "$work/$id" && timeout "$limit" eqy -f -d eqy "$tree/${waiver#eqy }" > eqy.log 2>&1); then
      res="$id EQUIVALENT by ${waiver#eqy }"
    else res="$res; eqy failed, see $work/$id/eqy.log"; fi
  fi
  echo "$res"
}
export -f copy run one

start=$(date +%s)
read -ra tables <<< "$tables"
for table in "${tables[@]}"; do [ -f "$table" ] || { echo "no table $table"; exit 2; }; done
rows=$(grep -hv '^#' "${tables[@]}" | grep -v '^id	')
dups=$(cut -f1 <<< "$rows" | sort | uniq -d | tr '\n' ' ')
[ -z "$dups" ] || { echo "fault ids in more than one row: $dups"; exit 2; }
# One snapshot of the tree for the baselines and all the faults, taken before any run
rm -rf "$tree" && mkdir -p "$tree" && cp -r rtl tb tests formal Makefile "$tree/" || exit 2
# The unmutated tree must pass every test used, or no result of that test means anything
cut -f7 <<< "$rows" | sort -u | sed 's/^/base\t-\t-\t-\t-\t/' > "$work/jobs.tsv"
cut -f1-3,5-8 <<< "$rows" >> "$work/jobs.tsv"
# The jobs run as the targets of one make, so their compiles share its job server: a long build
# takes the cores that finished jobs leave
{ echo 'SHELL := /bin/bash'; seq "$(wc -l < "$work/jobs.tsv")" | sed 's/.*/all: &\n&:\n\t@one & || true/'; } > "$work/jobs.mk"
MAKEFLAGS= make --no-print-directory -j"$jobs" -f "$work/jobs.mk" > "$work/results.txt"

status=0
for table in "${tables[@]}"; do
  rows=$(grep -v '^#' "$table" | grep -v '^id	')
  survived=0 waived=0 errors=0 killed=0 equivalent=0
  echo "mutants: $table"
  printf '%-4s %-38s %-8s %-17s %-8s %s\n' id location class test result detail
  while IFS=$'\t' read -r id file line class old new test waiver; do
    res=$(grep -m1 "^$id " "$work/results.txt" | cut -d' ' -f2-)
    base=$(grep -m1 "^base_$test " "$work/results.txt" | cut -d' ' -f2)
    [ "$base" = SURVIVED ] || res="ERROR the unmutated tree fails test-$test"
    verdict=${res%% *}
    # A survivor is either proved equivalent by its eqy script or carries a waiver with a reason
    if [ "$verdict" = SURVIVED ] && [ "${waiver%%:*}" = waived ]; then verdict=WAIVED; fi
    case $verdict in KILLED) killed=$((killed + 1)) ;; SURVIVED) survived=$((survived + 1)) ;;
      WAIVED) waived=$((waived + 1)) ;; EQUIVALENT) equivalent=$((equivalent + 1)) ;; *) verdict=ERROR errors=$((errors + 1)) ;; esac
    printf '%-4s %-38s %-8s %-17s %-8s %s\n' "$id" "${file#rtl/}:$line" "$class" "$test" "$verdict" "${res#* }"
  done <<< "$rows"
  nwaivers=$(cut -f8 <<< "$rows" | grep -c '^waived:')
  echo "killed $killed, equivalent $equivalent, survived $survived, waived $waived, error $errors of $(wc -l <<< "$rows")"
  [ "$nwaivers" -le 2 ] || { echo "more than two waivers in $table"; status=1; }
  [ $survived -eq 0 ] && [ $errors -eq 0 ] || status=1
done
echo "mutants: $(wc -l < "$work/jobs.tsv") jobs (faults and baselines) of ${#tables[@]} table(s) in $(($(date +%s) - start)) s"
exit $status
