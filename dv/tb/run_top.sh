#!/usr/bin/env bash
# Runs top-level cases as parallel processes of one bench binary and sums up their results
#   run_top.sh <bench> <log dir> <processes> <cases> <known misses> [plusargs...]
# Both lists are comma separated, and a known miss is written case:check. Every case must
# pass. The bench gets the known misses, prints a listed check that fails as a MISS line,
# and fails the case on any other check or when a listed miss is not reported. A known
# miss whose case is not in the run fails the run. Cases named in TOP_FIRST start first.
# A case written as name@seed runs at that seed instead of the one in the plusargs.
set -uo pipefail

bench=$1
logs=$2
processes=$3
cases=${4//,/ }
misses=$5
shift 5
export TOP_BENCH=$bench TOP_LOGS=$logs TOP_ARGS="+misses=$misses $*" TOP_COVERAGE=${TOP_COVERAGE:-}

rm -rf "$logs"
mkdir -p "$logs"

run_case() {
  local start end name=${1%@*} args=$TOP_ARGS
  if [[ $1 == *@* ]]; then
    args="+seed=${1#*@} +verilator+seed+${1#*@} $(printf '%s\n' $TOP_ARGS |
      grep -v -e '^+seed=' -e '^+verilator+seed+' | tr '\n' ' ')"
  fi
  start=$(date +%s.%N)
  # shellcheck disable=SC2086
  "$TOP_BENCH" +test="$name" $args \
    ${TOP_COVERAGE:+"+verilator+coverage+file+${TOP_COVERAGE}_$1.dat"} > "$TOP_LOGS/$1.log" 2>&1
  echo $? > "$TOP_LOGS/$1.rc"
  end=$(date +%s.%N)
  echo "$start $end" | awk '{ printf "%.0f\n", $2 - $1 }' > "$TOP_LOGS/$1.time"
}
export -f run_case

# Every case gets its own process, so a hung case holds one slot until its budget ends
order=""
for name in ${TOP_FIRST:-}; do
  case " $cases " in *" $name "*) order="$order $name" ;; esac
done
for name in $cases; do
  case " $order " in *" $name "*) ;; *) order="$order $name" ;; esac
done
start=$(date +%s)
printf '%s\n' $order | xargs -P "$processes" -I{} bash -c 'run_case {}'
wall=$(( $(date +%s) - start ))

# Result line of a case, or a failure when its process gave none
result() {
  local line
  line=$(grep -E "^(PASS|FAIL) ${1%@*} " "$logs/$1.log" 2>/dev/null | head -n 1)
  if [ -z "$line" ]; then
    line="FAIL $1 (no result, exit $(cat "$logs/$1.rc" 2>/dev/null || echo missing))"
  elif [[ $1 == *@* ]]; then
    line="${line/ ${1%@*} / $1 }"
  fi
  echo "$line, $(cat "$logs/$1.time" 2>/dev/null || echo '?') s"
}

pass=0
fail=0
failed=""
for name in $cases; do
  line=$(result "$name")
  echo "$line"
  if [[ $line == PASS* ]]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    failed="$failed $name"
    grep -E "^ERROR|^\[.*\] cycle" "$logs/$name.log" | tail -n 12 | sed 's/^/  /'
  fi
done
for name in $cases; do
  grep -h "^MEASURED" "$logs/$name.log" 2>/dev/null
done

# Cover points summed over the cases' processes
for name in $cases; do cat "$logs/$name.log" 2>/dev/null; done |
  awk '/^cover [^ ]+ +[0-9]+$/ { hits[$2] += $3 }
       END { for (name in hits) printf "cover %-40s %d\n", name, hits[name] }' |
  sort > "$logs/cover.txt"
cat "$logs/cover.txt"
echo "cover points: $(wc -l < "$logs/cover.txt"), not hit: $(awk '$3 == 0' "$logs/cover.txt" | wc -l)"

# Known misses as the bench printed them. The bench counts an error for a check that is
# not listed, and a MISS line that names one anyway fails here too.
names=" "
for name in $cases; do names="$names${name%@*} "; done
[ -z "$misses" ] || echo "known misses, each in the known issues list:"
for entry in ${misses//,/ }; do
  case $names in
    *" ${entry%%:*} "*) ;;
    *)
      echo "  FAIL $entry (listed, but its case is not in the run)"
      fail=$((fail + 1))
      failed="$failed $entry"
      ;;
  esac
done
for name in $cases; do
  while read -r line; do
    read -r _ case check _ <<< "$line"
    check=${check%:}
    if [[ ",$misses," == *",$case:$check,"* ]]; then
      echo "  ${line/ $case / $name }"
    else
      echo "  FAIL $name ($check printed as a miss but not listed)"
      fail=$((fail + 1))
      failed="$failed $name"
    fi
  done < <(grep "^MISS " "$logs/$name.log" 2>/dev/null)
done
[ -z "$failed" ] || echo "failed:$failed"
echo "wall time $wall s with $processes processes"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
