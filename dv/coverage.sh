#!/usr/bin/env bash
# Coverage on Verilator
set -euo pipefail

waivers=dv/coverage_waivers.tsv
gaps=dv/coverage_gaps.tsv
sizes=dv/coverage_sizes.tsv
plan=doc/verification_plan.rst
target=${COVERAGE_TARGET:-90}

# Name the build folder of a file list and top
build_name() {
  printf '%s.%s' "${1//\//_}" "$2"
}

# Count the lines of design modules behind a file list, nested lists included
rtl_lines() {
  local list=$1 entry rest total=0 count
  while read -r entry rest; do
    case $entry in
      "" | \#* | //*) ;;
      -f) count=$(rtl_lines "$rest") total=$((total + count)) ;;
      -* | rtl/gx_pkg.sv) ;;
      rtl/*) [[ -f $entry ]] && total=$((total + $(wc -l <"$entry"))) ;;
    esac
  done <"$list"
  echo "$total"
}

# Write the coverage list: the tests of LIST with the plusargs of the size
# table, the sized tests first, then the larger builds first
# A test whose file list holds no design module, such as a self-test of the
# testbench on its loopback stand-in, is left out. It measures no line of the
# design, and its cover points were hit on the stand-in.
make_list() {
  local list=$1 output=$2 name extra reason files top rest order
  local -A extra_of=()

  while IFS=$'\t' read -r name extra reason; do
    [[ -z $name || $name == \#* ]] && continue
    if [[ -z ${extra:-} || -z ${reason:-} ]]; then
      echo "error: $sizes: $name needs plusargs and a reason" >&2
      return 1
    fi
    if ! awk -v name="$name" '$1 == name || $1 == "!" name { found = 1 } END { exit !found }' \
      "$list"; then
      echo "error: $sizes: $name is not a test of $list" >&2
      return 1
    fi
    extra_of[$name]=$extra
  done <"$sizes"

  mkdir -p "$(dirname "$output")"
  while read -r name files top rest; do
    [[ -z $name || $name == \#* ]] && continue
    if [[ -z ${lines[$files]:-} ]]; then
      lines[$files]=$([[ -f $files ]] && rtl_lines "$files" || echo missing)
    fi
    if [[ ${lines[$files]} == 0 ]]; then
      echo "left out: ${name#!}, whose file list $files holds no design module" >&2
      continue
    fi
    order=1
    [[ -n ${extra_of[${name#!}]:-} ]] && order=0
    printf '%s\t%s\t%s %s %s %s %s\n' "$order" "${lines[$files]/missing/0}" "$name" "$files" \
      "$top" "${rest:-}" "${extra_of[${name#!}]:-}"
  done <"$list" | sort -s -t $'\t' -k1,1n -k2,2nr | cut -f3 >"$output"
  echo "coverage list: $(wc -l <"$output") tests, ${#extra_of[@]} of them sized for coverage"
}
declare -A lines=()

# Verilate one file list and top, then compile it in the make jobserver of
# the caller
build_one() {
  local files=$1 top=$2 dir=$3 vlt=$4 start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "== build $top from $files"

  # Keep modules apart (-fno-inline), so that instances share their code. The
  # flattened large top took three times as long to compile and ran no faster.
  # Warnings stay in the build log without stopping it, as make lint checks the
  # design and a testbench warning must not cost the coverage of its test.
  # Twelve output groups let the compile of a top spread over the cores.
  if ! verilator --cc --exe --main --timing --assert --coverage-line -fno-inline -Wno-fatal \
    --output-groups 12 --timescale 1ns/1ps "$vlt" -f "$files" --top-module "$top" \
    -Mdir "$dir/obj" -o simv >"$dir/build.log" 2>&1; then
    echo "   $top from $files FAILED to verilate after $((SECONDS - start)) s, see $dir/build.log"
    grep -m 5 '%Error' "$dir/build.log" | sed 's/^/   /' || true
    return 1
  fi
  if ! make -C "$dir/obj" -f "V$top.mk" >>"$dir/build.log" 2>&1; then
    echo "   $top from $files FAILED to compile after $((SECONDS - start)) s, see $dir/build.log"
    grep -m 5 'error' "$dir/build.log" | sed 's/^/   /' || true
    return 1
  fi
  touch "$dir/built"
  echo "   built $top from $files in $((SECONDS - start)) s"
}

# Build each file list and top of the list once, the largest first, JOBS
# cores in all
build_all() {
  local list=$1 build_dir=$2 name files top rest key start=$SECONDS
  local -A seen=()
  local targets=()
  build_dir=$(realpath -m "$build_dir")
  mkdir -p "$build_dir"

  # Count the design only, not the testbench
  printf '`verilator_config\ncoverage_off -file "dv/*"\n' >"$build_dir/testbench.vlt"

  {
    echo ".PHONY: all"
    while read -r name files top rest; do
      [[ -z $name || $name == \#* || -z ${top:-} ]] && continue
      name=${name#!}
      if [[ -n ${TESTS:-} && " $TESTS " != *" $name "* ]]; then
        continue
      fi
      key=$(build_name "$files" "$top")
      [[ -n ${seen[$key]:-} ]] && continue
      seen[$key]=1
      targets+=("$build_dir/$key/built")
      printf '%s:\n\t+@bash dv/coverage.sh build-one %q %q %q %q\n' "$build_dir/$key/built" \
        "$files" "$top" "$build_dir/$key" "$build_dir/testbench.vlt"
    done <"$list"
    echo "all: ${targets[*]}"
  } >"$build_dir/builds.mk"
  echo "== ${#targets[@]} builds, ${JOBS:-2} jobs"
  if ! make --no-print-directory -k -j "${JOBS:-2}" -f "$build_dir/builds.mk" all; then
    echo "== builds FAILED after $((SECONDS - start)) s"
    return 1
  fi
  echo "== builds done in $((SECONDS - start)) s"
}

# Run one test on its build and keep its data in the test folder
run_one() {
  local dir random_init=()
  dir=$1/$(build_name "$TEST_FILES" "$TEST_TOP")
  if [[ ! -f $dir/built ]]; then
    echo "error: $TEST_TOP from $TEST_FILES did not build, see $dir/build.log" >&2
    exit 1
  fi
  # Randomize the initial state of the whole model, not only one module
  if [[ -n ${TEST_RANDOM_INIT:-} ]]; then
    random_init=(+verilator+rand+reset+2)
  fi
  # shellcheck disable=SC2086
  exec "$dir/obj/simv" +verilator+seed+"$TEST_SEED" "${random_init[@]}" \
    +verilator+coverage+file+"$TEST_DIR/coverage.dat" $TEST_ARGS
}

# Print the percentage, hits and points of one kind from a summary
summary_figure() {
  local kind=$1 text=$2 line
  line=$(grep -E "^ *$kind +:" <<<"$text" || true)
  if ! [[ $line =~ :\ *([0-9.]+)%\ *\(\ *([0-9]+)/\ *([0-9]+)\) ]]; then
    echo "error: cannot parse the $kind figure of verilator_coverage" >&2
    return 1
  fi
  echo "${BASH_REMATCH[1]} ${BASH_REMATCH[2]} ${BASH_REMATCH[3]}"
}

# Print one figure against the target and the listed gap, and tell if it fails
check_figure() {
  local kind=$1 percent=$2 floor
  floor=$(awk -v kind="$kind" '$1 == kind { print $2 }' "$gaps")
  if awk -v p="$percent" -v t="$target" 'BEGIN { exit !(p >= t) }'; then
    echo "$kind: $percent% meets the target of $target%${floor:+, take it off $gaps}"
  elif [[ -n $floor ]] && awk -v p="$percent" -v f="$floor" 'BEGIN { exit !(p >= f) }'; then
    echo "$kind: $percent% is below the target of $target%, a known gap listed at $floor%"
  else
    echo "$kind: FAIL, $percent% is below the target of $target%${floor:+ and the listed $floor%}"
    return 1
  fi
}

# List the cover points of the plan
plan_points() {
  awk '/^Cover points$/ { start = NR } start && NR > start + 1 && /^---/ { exit } start' "$plan" |
    grep -oE '``[a-z_]+\.[a-z0-9_]+``' | tr -d '`' | sort -u
}

# Merge the data of every test and check it against the target
# A test that failed or wrote no data fails the report, except a listed
# known issue, whose data is merged when it ran to its end.
report() {
  local test_dir=$1 output_dir=$2 status=0 name dir summary verdict
  local data=() logs=()
  rm -rf "$output_dir/annotated" "$output_dir/files"
  mkdir -p "$output_dir/files"

  # Take the data of the tests
  for dir in "$test_dir"/*/; do
    name=$(basename "$dir")
    verdict=$(cut -f1 "$dir/verdict" 2>/dev/null || echo none)
    if [[ $verdict != pass && $verdict != known ]]; then
      echo "error: $name did not pass under coverage ($verdict), see $dir/run.log"
      status=1
      continue
    fi
    if [[ ! -f $dir/coverage.dat ]]; then
      echo "error: $name wrote no coverage data"
      status=1
      continue
    fi

    # Drop the instance and module names, so that every instance of a line adds up
    sed -e $'s/\x01page\x02[^\x01\']*//' -e $'s/\x01h\x02[^\x01\']*//' \
      "$dir/coverage.dat" >"$dir/coverage_merged.dat"
    data+=("$dir/coverage_merged.dat")
    logs+=("$dir/run.log")
  done
  if [[ ${#data[@]} -eq 0 ]]; then
    echo "error: no coverage data in $test_dir" >&2
    return 1
  fi
  echo "== merge the data of ${#data[@]} tests"
  verilator_coverage --write "$output_dir/all.dat" "${data[@]}"

  # List the waived lines as file:line
  : >"$output_dir/waived_lines"
  local file selector reason matched
  while IFS=$'\t' read -r file selector reason; do
    [[ -z $file || $file == \#* ]] && continue
    if [[ -z ${reason:-} ]]; then
      echo "error: $waivers: waiver of $file $selector has no reason" >&2
      return 1
    fi
    matched=$(for name in $file; do
      if [[ -f $name ]]; then
        awk "$selector { print FILENAME \":\" FNR }" "$name"
      fi
    done)
    if [[ -z $matched ]]; then
      echo "error: $waivers: $file $selector selects no line" >&2
      return 1
    fi
    echo "$matched" >>"$output_dir/waived_lines"
  done <"$waivers"

  # Keep the points of rtl/*.sv, less the waived ones
  awk -v rtl="$output_dir/rtl.dat" -v waived="$output_dir/waived.dat" \
    -v lines="$output_dir/waived_lines" '
    BEGIN { while ((getline entry < lines) > 0) skip[entry] = 1 }
    /^#/ { print > rtl; print > waived; next }
    {
      match($0, /\001f\002[^\001]*/); file = substr($0, RSTART + 3, RLENGTH - 3)
      match($0, /\001l\002[^\001]*/); line = substr($0, RSTART + 3, RLENGTH - 3)
      if (file !~ /^rtl\/[^\/]*\.sv$/) next
      if ((file ":" line) in skip) print > waived
      else print > rtl
    }' "$output_dir/all.dat"
  echo "waived points: $(grep -c '^C' "$output_dir/waived.dat" || true)"

  # Annotate the sources
  verilator_coverage --annotate "$output_dir/annotated" --annotate-all \
    "$output_dir/rtl.dat" >"$output_dir/annotate.log"

  # Summarize each file, worst first
  local line_figure branch_figure lp lh lt bp bh bt file_data rows=()
  for file in rtl/*.sv; do
    file_data=$output_dir/files/$(basename "$file" .sv).dat
    grep -F $'\x01f\x02'"$file"$'\x01' "$output_dir/rtl.dat" >"$file_data" || true
    if [[ ! -s $file_data ]]; then
      rows+=("$(printf '%6s %6s  %-28s %s' - - "$file" 'no points')")
      continue
    fi
    summary=$(verilator_coverage --report summary "$file_data")
    line_figure=$(summary_figure line "$summary") || return 1
    branch_figure=$(summary_figure branch "$summary") || return 1
    read -r lp lh lt <<<"$line_figure"
    read -r bp bh bt <<<"$branch_figure"
    rows+=("$(printf '%6s %6s  %-28s lines %5d/%-5d branches %5d/%-5d' \
      "$lp" "$bp" "$file" "$lh" "$lt" "$bh" "$bt")")
  done
  summary=$(verilator_coverage --report summary "$output_dir/rtl.dat")
  line_figure=$(summary_figure line "$summary") || return 1
  branch_figure=$(summary_figure branch "$summary") || return 1
  read -r lp lh lt <<<"$line_figure"
  read -r bp bh bt <<<"$branch_figure"
  {
    echo "  line branch  file"
    printf '%s\n' "${rows[@]}" | sort -k1,1g -k2,2g
    printf '%6s %6s  %-28s lines %5d/%-5d branches %5d/%-5d\n' \
      "$lp" "$bp" total "$lh" "$lt" "$bh" "$bt"
  } | tee "$output_dir/summary.txt"

  # Compare the totals with the target
  check_figure line "$lp" || status=1
  check_figure branch "$bp" || status=1

  # Check every cover point of the plan on the same tests
  local point hit points count=0
  points=$(plan_points)
  if [[ -z $points ]]; then
    echo "error: no cover points found in $plan" >&2
    return 1
  fi
  hit=$(sed -n 's/^cover \([^:]*\): [0-9]*$/\1/p' "${logs[@]}" | sort -u)
  while read -r point; do
    if grep -qxF "$point" <<<"$hit"; then
      count=$((count + 1))
    else
      echo "cover $point: FAIL, hit by no test"
      status=1
    fi
  done <<<"$points"
  echo "cover points hit: $count of $(wc -l <<<"$points")"

  echo "report: $output_dir/summary.txt, annotated sources in $output_dir/annotated"
  return $status
}

case ${1:-} in
  list) make_list "$2" "$3" ;;
  build) build_all "$2" "$3" ;;
  build-one) build_one "$2" "$3" "$4" "$5" ;;
  run) run_one "$2" ;;
  report) report "$2" "$3" ;;
  *)
    echo "usage: $0 list LIST OUTPUT | build LIST BUILD_DIR | run BUILD_DIR | report TEST_DIR OUTPUT_DIR" >&2
    exit 2
    ;;
esac
