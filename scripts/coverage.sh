#!/usr/bin/env bash
# Line and branch coverage of the RTL for each build, from the coverage files of make test
#   coverage.sh <coverage dir> <top-level case dir> <target percent> <known misses> <unhit cover list>
set -euo pipefail

dir=$1
cases=$2
target=$3
known=" $4 "
unhit_list=$5

for tool in verilator_coverage lcov; do
  command -v "$tool" > /dev/null || { echo "coverage: missing tool $tool"; exit 1; }
done
ls "$dir"/*.dat > /dev/null 2>&1 || { echo "coverage: no coverage files in $dir"; exit 1; }

fail=0
rows=""
for build in large small; do
  # The build's top-level cases and the unit runs in its configuration
  files=()
  for file in "$dir"/*.dat; do
    case $(basename "$file" .dat) in
      top_"$build"_*) files+=("$file") ;;
      top_*) ;;
      *_"$build" | *_"$build"_* | *_both) files+=("$file") ;;
    esac
  done
  [ -n "$(ls "$dir"/top_"$build"_*.dat 2> /dev/null)" ] ||
    { echo "coverage: no top-level coverage of the $build build"; exit 1; }
  verilator_coverage --write-info "$dir/$build.all.info" "${files[@]}"
  lcov --quiet --rc branch_coverage=1 --ignore-errors unused --extract "$dir/$build.all.info" \
    '*rtl/*' --output-file "$dir/$build.info"
  lcov --rc branch_coverage=1 --list "$dir/$build.info" > "$dir/$build.files.txt"
  summary=$(lcov --rc branch_coverage=1 --summary "$dir/$build.info" 2>&1)
  lines=$(sed -n 's/^ *lines\.*: \([0-9.]*\)% (\([0-9]*\) of \([0-9]*\).*/\1 \2 \3/p' <<< "$summary")
  branches=$(sed -n 's/^ *branches\.*: \([0-9.]*\)% (\([0-9]*\) of \([0-9]*\).*/\1 \2 \3/p' <<< "$summary")
  [ -n "$lines" ] && [ -n "$branches" ] ||
    { echo "$summary"; echo "coverage: could not read the $build summary"; exit 1; }
  for kind in lines branches; do
    read -r percent hit total <<< "${!kind}"
    verdict=met
    if awk -v p="$percent" -v t="$target" 'BEGIN { exit !(p < t) }'; then
      if [[ $known == *" $build-$kind "* ]]; then
        verdict="missed, known"
      else
        verdict=missed
        fail=1
      fi
    fi
    rows="$rows$(printf '%-6s %-9s %6s%% %7s of %-7s %s' "$build" "$kind" "$percent" "$hit" "$total" "$verdict")\n"
  done

  # Every cover point of the build's top-level cases is hit or listed with its reason
  [ -f "$cases/$build/cases/cover.txt" ] ||
    { echo "coverage: no cover report of the $build build"; exit 1; }
  while read -r _ name hits; do
    if [ "$hits" = 0 ]; then
      if grep -q "^$name	" "$unhit_list"; then
        echo "coverage: cover point $name not hit on $build, listed: $(grep "^$name	" "$unhit_list" | cut -f 2)"
      else
        echo "coverage: cover point $name not hit on $build"
        fail=1
      fi
    fi
  done < "$cases/$build/cases/cover.txt"
done

echo "coverage of rtl/, target $target% of lines and branches on each build"
printf '%b' "$rows"
echo "per-file figures in $dir/large.files.txt and $dir/small.files.txt"
exit $fail
