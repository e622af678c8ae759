#!/usr/bin/env bash
# Runs the test list in parallel and prints one closing tally.
# A run passes when the simulator exits 0 and the log holds "TEST PASSED". A run that makes
# the checks of several tests prints a line "CASE PASS name" or "CASE FAIL name reason" for
# each, and each case is an entry of its own in the tally. The list may name the cases a run
# makes (cases=a,b,c, passed on as +cases=a,b,c); a named case with no line in the log has failed.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
list=${TEST_LIST:-}
known=dv/known_issues.list
build=${BUILD_DIR:-build}/test
filter=${TESTS:-}
# Runs that also count the test plan's cover points, for make coverage's report
cover_runs=${COVER_POINT_RUNS:-}
mkdir -p "$build"
jobs=${JOBS:-$(nproc)}
run_start=$SECONDS

run_one() {
  local name=$1 filelist=$2 top=$3 seed=$4; shift 4
  local log="$build/$name.s$seed.log" start=$SECONDS status=FAIL cpu word case reason
  local args=() declared=() seen=()
  for word in "$@"; do
    case "$word" in
      cases=*) IFS=, read -r -a declared <<<"${word#cases=}"; args+=("+$word") ;;
      *) args+=("$word") ;;
    esac
  done
  [[ " $cover_runs " == *" $name "* ]] && args+=(-f dv/coverage/cover_points.f)
  tools/sim_run.sh "$filelist" "$top" "$seed" "$log" "${args[@]}" && grep -q "TEST PASSED" "$log" && status=PASS
  # CPU seconds of the simulation, which a loaded machine changes far less than wall time
  times >"$log.times"
  cpu=$(awk 'NR == 2 { split($1, u, "m"); split($2, s, "m"); printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' "$log.times")
  if [ "$status" = PASS ]; then
    echo "PASS $name seed=$seed time=$((SECONDS - start))s cpu=${cpu}s"
  else
    echo "FAIL $name seed=$seed time=$((SECONDS - start))s cpu=${cpu}s log=$log"
  fi

  # Cases: the CPU seconds stay on the run's own line
  while read -r word verdict case reason; do
    seen+=("$case")
    if [ "$verdict" = PASS ]; then
      echo "PASS $case seed=$seed run=$name"
    else
      echo "FAIL $case seed=$seed run=$name log=$log reason: ${reason:-none given}"
    fi
  done < <(grep -E '^CASE (PASS|FAIL) ' "$log" 2>/dev/null)
  for case in "${declared[@]}"; do
    [[ " ${seen[*]} " == *" $case "* ]] && continue
    echo "FAIL $case seed=$seed run=$name log=$log reason: the run ended before this case gave its verdict"
  done
}
export -f run_one
export build cover_runs

# xargs starts the runs in list order, so the network and chain lists, whose runs take
# minutes, go first and the short unit runs fill the cores at the end
if [ -n "$list" ]; then
  lists=$list
else
  lists=$(printf '%s\n' dv/net/tests.list dv/top/tests.list dv/*/tests.list dv/unit/*/tests.list | awk '!seen[$0]++')
fi
[ -n "$lists" ] || { echo "no test list"; echo "0 passed, 1 failed"; exit 1; }
cat $lists | grep -v '^\s*#' | grep -v '^\s*$' | while read -r name filelist top seeds flags; do
  [ -n "$filter" ] && ! [[ " $filter " == *" $name "* ]] && continue
  for seed in ${seeds//,/ }; do
    echo "$name $filelist $top $seed ${flags:-}" | sed "s/ *$//"
  done
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$build/results.txt"

# A failed case is a known issue when its own name or its run's name is listed
listed() {
  [ -f "$known" ] && grep -qE "^${1}([[:space:]]|$)" "$known"
}
# A run that makes several cases fails whenever one of them fails. Its own line is a known
# issue when some of its cases failed and every one of those is listed, since each case
# that failed, or never gave its verdict, has a line of its own in the tally.
cases_known() {
  local failed
  failed=$(awk -v run="run=$1" '$1 == "FAIL" && $4 == run { print $2 }' "$build/results.txt")
  [ -n "$failed" ] || return 1
  for case in $failed; do listed "$case" || return 1; done
}
pass=$(grep -c '^PASS' "$build/results.txt")
fail=0; known_fail=0
while read -r status name seed run rest; do
  [ "$status" = FAIL ] || continue
  if listed "$name" || { [[ "$run" == run=* ]] && listed "${run#run=}"; } ||
    { [[ "$run" != run=* ]] && cases_known "$name"; }; then
    known_fail=$((known_fail + 1)); echo "known issue: $name"
  else
    fail=$((fail + 1))
  fi
done < "$build/results.txt"
total=$((pass + fail + known_fail))
echo "run time $((SECONDS - run_start)) s with $jobs jobs"
[ "$total" -gt 0 ] || { echo "no test ran"; echo "0 passed, 1 failed"; exit 1; }
echo "known issues failing: $known_fail"
echo "$pass passed, $fail failed"
# CPU seconds say more than the run time on a shared machine; each run's are on its own line
awk '{ for (i = 3; i <= NF; i++) if ($i ~ /^cpu=/) { cpu = substr($i, 5) + 0; total += cpu; if (name == "" || cpu > most) { most = cpu; name = $2 " " $3 } } }
     END { printf "CPU time %d s in all, longest run %s with %d s\n", total, name, most }' "$build/results.txt"
[ "$fail" -eq 0 ]
