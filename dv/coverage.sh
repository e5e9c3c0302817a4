#!/usr/bin/env bash
# Coverage on Verilator
set -euo pipefail

waivers=dv/coverage_waivers.tsv
sizes=dv/coverage_sizes.tsv
builds=dv/coverage_builds.tsv
recorded=dv/coverage_times.tsv
plan=doc/verification_plan.rst
target=${COVERAGE_TARGET:-90}
known=${COVERAGE_KNOWN:-}
every_test=${COVERAGE_ALL:-}

# Builds are compiled at -O1, which took a third less time than -Os and ran
# as fast. GCC's optimizer grows faster than linearly with the length of a
# function. Verilator splits model functions at split_function statements, but
# it cannot split a coroutine, and the initial block of the top-level test
# programs is one coroutine of about 113,000 lines. It took over 20 CPU minutes
# at -Os and one at -O0, so a file holding a function longer than long_function
# lines is compiled at -O0. The test programs ran no slower for it.
optimization=-O1
split_function=2000
long_function=20000

VERILATE_OPTIONS=(--cc --exe --timing --assert --coverage-line -Wno-fatal
  --timescale 1ns/1ps dv/coverage_main.cpp)

# Name the build folder of a file list and top
build_name() {
  printf '%s.%s' "${1//\//_}" "$2"
}

# Write the coverage list: the tests of LIST on the builds of the build table,
# or every test with COVERAGE_ALL=1, with the plusargs of the size table
make_list() {
  local list=$1 output=$2 name extra reason files top rest selected key status=0
  local -A extra_of=() selected_of=() used_by=()
  local kept=0 sized=0 left=0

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

  # Read the instrumented builds, each with its tests (all, or names)
  while IFS=$'\t' read -r files top selected reason; do
    [[ -z $files || $files == \#* ]] && continue
    if [[ -z ${top:-} || -z ${selected:-} || -z ${reason:-} ]]; then
      echo "error: $builds: $files needs a top, its tests and a reason" >&2
      return 1
    fi
    selected_of["$files $top"]=$selected
  done <"$builds"

  mkdir -p "$(dirname "$output")"
  while read -r name files top rest; do
    [[ -z $name || $name == \#* ]] && continue
    key="$files $top"
    selected=${selected_of[$key]:-}
    if [[ -z $every_test ]]; then
      if [[ -z $selected || ($selected != all && " $selected " != *" ${name#!} "*) ]]; then
        left=$((left + 1))
        continue
      fi
    fi
    used_by[$key]+=" ${name#!}"
    kept=$((kept + 1))
    [[ -n ${extra_of[${name#!}]:-} ]] && sized=$((sized + 1))
    printf '%s %s %s %s %s\n' "$name" "$files" "$top" "${rest:-}" "${extra_of[${name#!}]:-}"
  done <"$list" >"$output"

  # Check that the table names only builds and tests of the list
  for key in "${!selected_of[@]}"; do
    if [[ -z ${used_by[$key]:-} ]]; then
      echo "error: $builds: no test of $list runs on $key" >&2
      status=1
      continue
    fi
    [[ ${selected_of[$key]} == all ]] && continue
    for name in ${selected_of[$key]}; do
      if [[ " ${used_by[$key]} " != *" $name "* ]]; then
        echo "error: $builds: $name is not a test of $list on $key" >&2
        status=1
      fi
    done
  done
  echo "coverage list: $kept tests, $sized of them sized for coverage, $left left out"
  return $status
}

# Print the CPU seconds that the recorded times give a step, or a large
# number for a step never measured
recorded_cpu() {
  if [[ ! -f $recorded ]]; then
    echo 1e9
    return
  fi
  awk -F '\t' -v step="$1" -v name="$2" '
    $1 == step && $2 == name { cpu = $4 } END { print (cpu == "" ? 1e9 : cpu) }' "$recorded"
}

# Write the make file that builds each file list and top once and runs every
# test as soon as its build is done
# Make starts the first target that is ready whenever a job is free, so the
# builds are listed first and then the tests, each the longest first by the
# recorded times.
make_schedule() {
  local list=$1 output_dir=$2 name files top rest key
  local -A seen=()
  local builds=() tests=()
  output_dir=$(realpath -m "$output_dir")
  mkdir -p "$output_dir/build"

  # Count the design only, not the testbench
  printf '`verilator_config\ncoverage_off -file "dv/*"\n' >"$output_dir/build/testbench.vlt"

  {
    printf '.PHONY: all runtime\n'
    printf 'runtime:\n\t+@bash dv/coverage.sh runtime %q\n' "$output_dir/build/runtime"
    while read -r name files top rest; do
      [[ -z $name || $name == \#* || -z ${top:-} ]] && continue
      name=${name#!}
      if [[ -n ${TESTS:-} && " $TESTS " != *" $name "* ]]; then
        continue
      fi
      key=$(build_name "$files" "$top")
      if [[ -z ${seen[$key]:-} ]]; then
        seen[$key]=1
        builds+=("$(recorded_cpu compile "$key") build-$key")
        printf '.PHONY: build-%s\nbuild-%s: runtime\n\t+@bash dv/coverage.sh build-one %q %q %q\n' \
          "$key" "$key" "$files" "$top" "$output_dir"
      fi
      tests+=("$(recorded_cpu run "$name") test-$name")
      printf '.PHONY: test-%s\ntest-%s: build-%s\n\t@bash dv/coverage.sh test-one %q %q %q\n' \
        "$name" "$name" "$key" "$name" "$list" "$output_dir"
    done <"$list"
    printf 'all:'
    printf '%s\n' "${builds[@]}" | sort -s -k1,1gr | awk '{ printf " %s", $2 }'
    printf '%s\n' "${tests[@]}" | sort -s -k1,1gr | awk '{ printf " %s", $2 }'
    printf '\n'
  } >"$output_dir/schedule.mk"
  : >"$output_dir/times.tsv"
  echo "schedule: ${#builds[@]} builds and ${#tests[@]} tests"
}

# Run a command, appending its wall and CPU seconds to the times of the run
timed() {
  local kind=$1 name=$2 times=$3 status=0 error real user system TIMEFORMAT='%R %U %S'
  shift 3
  exec {error}>&2
  { time "$@" 2>&$error; } 2>"$times.$BASHPID" || status=$?
  exec {error}>&-
  read -r real user system <"$times.$BASHPID"
  rm -f "$times.$BASHPID"
  add_time "$kind" "$name" "$real" "$user" "$system" "$times"
  return $status
}

# Append one line to the times of the run
add_time() {
  awk -v OFS='\t' -v kind="$1" -v name="$2" -v real="$3" -v user="$4" -v sys="$5" \
    'BEGIN { print kind, name, real, user + sys }' >>"$6"
}

# Compile the runtime library once for every build
# Every build verilates with the same options, so the objects of the runtime
# library are the same in each and are copied in rather than compiled again.
build_runtime() {
  local dir=$1 start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  printf 'module gx_runtime;\n  initial #1 $finish;\nendmodule\n' >"$dir/gx_runtime.sv"
  if ! verilator "${VERILATE_OPTIONS[@]}" "$dir/gx_runtime.sv" --top-module gx_runtime \
    -Mdir "$dir/obj" -o simv >"$dir/build.log" 2>&1 ||
    ! write_model_header "$dir/obj" Vgx_runtime ||
    ! make -C "$dir/obj" -f Vgx_runtime.mk >>"$dir/build.log" 2>&1; then
    echo "== runtime library FAILED to build, see $dir/build.log"
    return 1
  fi
  echo "== runtime library built in $((SECONDS - start)) s"
}

# Print the command that compiles a runtime object in a build folder
runtime_command() {
  local obj=$1 makefile=$2 object=$3
  make -C "$obj" -f "$makefile" -n -B "$object" 2>/dev/null | grep -F -- "-o $object" || true
}

# Name the model class for the simulation loop of dv/coverage_main.cpp
write_model_header() {
  printf '#include "%s.h"\nusing CoverageModel = %s;\n' "$2" "$2" >"$1/coverage_model.h"
}

# Write the make file of a build: the generated one, with the files that hold
# a long function compiled at -O0
write_build_makefile() {
  local obj=$1 prefix=$2 file group
  {
    echo "include $prefix.mk"
    for file in $(awk -v limit="$long_function" '
      FNR == 1 { start = 0 }
      /^[A-Za-z].*\) \{$/ { start = FNR }
      /^\}$/ && start { if (FNR - start > limit) print FILENAME; start = 0 }' \
      "$obj"/"$prefix"_*.cpp "$obj/$prefix.cpp" | sort -u); do
      file=$(basename "$file" .cpp)
      # Override the object of the group that includes the file, if any
      group=$(grep -l "\"$file.cpp\"" "$obj"/"$prefix"_vm_classes*.cpp 2>/dev/null | head -n 1 || true)
      [[ -n $group ]] && file=$(basename "$group" .cpp)
      echo "$file.o: override private OPT_FAST := -O0"
      echo "$file.o: override private VK_PCH_I_FAST := -include ${prefix}__pch.h"
    done
  } >"$obj/coverage.mk"
}

# Verilate one file list and top, then compile it in the make jobserver of
# the caller
build_one() {
  local files=$1 top=$2 output_dir=$3 key dir obj object reference start=$SECONDS
  key=$(build_name "$files" "$top")
  dir=$output_dir/build/$key
  obj=$dir/obj
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "== build $top from $files"

  # Keep modules apart (-fno-inline), so that instances share their code. The
  # flattened large top took three times as long to compile and ran no faster.
  # Warnings stay in the build log without stopping it, as make lint checks the
  # design and a testbench warning must not cost the coverage of its test.
  # Twelve output groups let the compile of a top spread over the cores.
  if ! timed verilate "$key" "$output_dir/times.tsv" \
    verilator "${VERILATE_OPTIONS[@]}" -fno-inline --output-groups 12 \
    --output-split-cfuncs "$split_function" "$output_dir/build/testbench.vlt" -f "$files" \
    --top-module "$top" -Mdir "$obj" -o simv >"$dir/build.log" 2>&1; then
    echo "   $top from $files FAILED to verilate after $((SECONDS - start)) s, see $dir/build.log"
    grep -m 5 '%Error' "$dir/build.log" | sed 's/^/   /' || true
    return 1
  fi
  write_build_makefile "$obj" "V$top"
  write_model_header "$obj" "V$top"

  # Take the runtime objects when they would be compiled the same way
  for object in "$output_dir"/build/runtime/obj/verilated*.o; do
    [[ -f $object ]] || continue
    reference=$(runtime_command "$output_dir/build/runtime/obj" Vgx_runtime.mk "$(basename "$object")")
    if [[ -n $reference && $reference == "$(runtime_command "$obj" "V$top.mk" "$(basename "$object")")" ]]; then
      cp -p "$object" "$obj/"
      touch "$obj/$(basename "$object")"
    fi
  done

  if ! timed compile "$key" "$output_dir/times.tsv" \
    make -C "$obj" -f coverage.mk OPT_FAST="$optimization" >>"$dir/build.log" 2>&1; then
    echo "   $top from $files FAILED to compile after $((SECONDS - start)) s, see $dir/build.log"
    grep -m 5 'error' "$dir/build.log" | sed 's/^/   /' || true
    return 1
  fi
  touch "$dir/built"
  echo "   built $top from $files in $((SECONDS - start)) s"
}

# Run one test of the list through the test runner, into the tests folder
test_one() {
  local name=$1 list=$2 output_dir=$3 status=0
  mkdir -p "$output_dir/runner"
  TESTS=$name TEST_JOBS=1 SIM_COMMAND="bash dv/coverage.sh run $output_dir" \
    bash dv/run_tests.sh "$list" "$output_dir/tests" >"$output_dir/runner/$name.log" 2>&1 ||
    status=$?
  if [[ -f $output_dir/tests/$name/verdict ]]; then
    echo "   $name: $(cut -f2 "$output_dir/tests/$name/verdict")"
  else
    echo "   $name: FAIL, no verdict, see $output_dir/runner/$name.log"
    status=1
  fi
  if [[ -f $output_dir/tests/$name/time ]]; then
    read -r real user system <"$output_dir/tests/$name/time"
    add_time run "$name" "$real" "$user" "$system" "$output_dir/times.tsv"
  fi
  return $status
}

# Run one test on its build and keep its data in the test folder
run_one() {
  local output_dir=$1 dir random_init=()
  dir=$output_dir/build/$(build_name "$TEST_FILES" "$TEST_TOP")
  if [[ ! -f $dir/built ]]; then
    echo "error: $TEST_TOP from $TEST_FILES did not build, see $dir/build.log" >&2
    exit 1
  fi
  # Randomize the initial state of the whole model, not only one module
  if [[ -n ${TEST_RANDOM_INIT:-} ]]; then
    random_init=(+verilator+rand+reset+2)
  fi
  # Keep running after a failed check, as the simulator does, so that the test
  # reaches its summary line and its data covers the whole run
  TIMEFORMAT='%R %U %S'
  # shellcheck disable=SC2086
  { time "$dir/obj/simv" +verilator+seed+"$TEST_SEED" "${random_init[@]}" \
    +verilator+error+limit+1000000 +verilator+coverage+file+"$TEST_DIR/coverage.dat" \
    $TEST_ARGS 2>&3; } 3>&2 2>"$TEST_DIR/time"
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

# Print one figure against the target, and tell if it fails
check_figure() {
  local kind=$1 percent=$2
  if awk -v p="$percent" -v t="$target" 'BEGIN { exit !(p >= t) }'; then
    echo "$kind: $percent% meets the target of $target%"
  else
    echo "$kind: FAIL, $percent% is below the target of $target%"
    return 1
  fi
}

# List the cover points of the plan
plan_points() {
  awk '/^Cover points$/ { start = NR } start && NR > start + 1 && /^---/ { exit } start' "$plan" |
    grep -oE '``[a-z_]+\.[a-z0-9_]+``' | tr -d '`' | sort -u
}

# Print the cover points named by the cover lines of LOGS, and fail on a cover
# line of another form
cover_lines() {
  awk '
    /^cover / {
      if ($0 ~ /^cover [a-z_]+\.[a-z0-9_]+: [1-9][0-9]*$/) { sub(/^cover /, ""); sub(/:.*/, ""); print }
      else { printf "error: %s: cannot parse \"%s\"\n", FILENAME, $0 > "/dev/stderr"; bad = 1 }
    }
    END { exit bad }' "$@" | sort -u
}

# Read the known misses: cover points that may be missed and tests that may
# fail under coverage, each with its reason
declare -A known_cover=() known_test=()
read_known() {
  local kind name reason status=0
  [[ -n $known ]] || return 0
  if [[ ! -f $known ]]; then
    echo "error: the list of known misses $known does not exist"
    return 1
  fi
  while IFS=$'\t' read -r kind name reason; do
    [[ -z $kind || $kind == \#* ]] && continue
    if [[ -z ${name:-} || -z ${reason:-} ]]; then
      echo "error: $known: $kind ${name:-} needs a name and a reason"
      status=1
      continue
    fi
    case $kind in
      cover) known_cover[$name]=$reason ;;
      test) known_test[$name]=$reason ;;
      *)
        echo "error: $known: unknown kind $kind"
        status=1
        ;;
    esac
  done <"$known"
  return $status
}

# Check every cover point of the plan against the logs of the tests
# A listed point may miss, but a listed point that is hit, or that the plan
# no longer has, fails, so that the list is kept current.
check_points() {
  local points=$1 hit=$2 status=0 point count=0 missed=0
  for point in "${!known_cover[@]}"; do
    if ! grep -qxF "$point" <<<"$points"; then
      echo "cover $point: FAIL, listed in $known but not a cover point of $plan"
      status=1
    fi
  done
  while read -r point; do
    if grep -qxF "$point" <<<"$hit"; then
      count=$((count + 1))
      if [[ -n ${known_cover[$point]:-} ]]; then
        echo "cover $point: FAIL, hit but listed as a known miss, take it off $known"
        status=1
      fi
    elif [[ -n ${known_cover[$point]:-} ]]; then
      missed=$((missed + 1))
      echo "cover $point: hit by no test, a known miss (${known_cover[$point]})"
    else
      echo "cover $point: FAIL, hit by no test"
      status=1
    fi
  done <<<"$points"
  echo "cover points hit: $count of $(wc -l <<<"$points")${known:+, $missed known misses}"
  return $status
}

# Print the wall and CPU seconds of every build and test, the most CPU first
report_times() {
  local times=$1
  [[ -s $times ]] || return 0
  {
    printf '%-8s %-52s %8s %8s\n' step name wall_s cpu_s
    sort -t $'\t' -k4,4gr "$times" | awk -F '\t' '{ printf "%-8s %-52s %8.1f %8.1f\n", $1, $2, $3, $4 }'
    awk -F '\t' '{ cpu[$1] += $4; all += $4 }
      END { printf "CPU seconds: verilate %.0f, compile %.0f, run %.0f, all %.0f\n",
        cpu["verilate"], cpu["compile"], cpu["run"], all }' "$times"
  } >"$(dirname "$times")/times.txt"
  tail -n 1 "$(dirname "$times")/times.txt"
}

# Merge the data of every test and check it against the target
# The data of every test that ran to its summary line is merged, so that the
# figures are complete, but a test that failed fails the report. A test marked
# as a known issue in the test list, or listed in the known misses, may fail
# its checks, but it must still run to its end.
report() {
  local output_dir=$1 test_dir=$1/tests status=0 name dir summary verdict listed
  local data=() logs=()
  rm -rf "$output_dir/annotated" "$output_dir/files"
  mkdir -p "$output_dir/files"
  read_known || status=1

  # Take the data of the tests of the list
  for name in "${!known_test[@]}"; do
    if ! awk -v name="$name" '$1 == name || $1 == "!" name { found = 1 } END { exit !found }' \
      "$output_dir/coverage.list"; then
      echo "error: $known lists $name, which is not a test of the list"
      status=1
    fi
  done
  while read -r name _; do
    [[ -z $name || $name == \#* ]] && continue
    name=${name#!}
    if [[ -n ${TESTS:-} && " $TESTS " != *" $name "* ]]; then
      continue
    fi
    dir=$test_dir/$name
    verdict=$(cut -f1 "$dir/verdict" 2>/dev/null || echo none)
    listed=${known_test[$name]:-}
    if [[ $verdict == pass && -n $listed ]]; then
      echo "error: $name passes but is listed as a known failure, take it off $known"
      status=1
    elif [[ $verdict == fail && -n $listed ]]; then
      echo "$name: fails under coverage, a known failure ($listed)"
    elif [[ $verdict != pass && $verdict != known ]]; then
      echo "error: $name did not pass under coverage ($verdict), see $dir/run.log"
      status=1
    fi
    if ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$dir/run.log" 2>/dev/null; then
      echo "error: $name did not run to its end, see $dir/run.log"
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
  done <"$output_dir/coverage.list"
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
  local points hit
  points=$(plan_points)
  if [[ -z $points ]]; then
    echo "error: no cover points found in $plan" >&2
    return 1
  fi
  if ! hit=$(cover_lines "${logs[@]}"); then
    status=1
  fi
  check_points "$points" "$hit" || status=1

  report_times "$output_dir/times.tsv"
  echo "report: $output_dir/summary.txt, times in $output_dir/times.txt," \
    "annotated sources in $output_dir/annotated"
  return $status
}

case ${1:-} in
  list) make_list "$2" "$3" ;;
  schedule) make_schedule "$2" "$3" ;;
  runtime) build_runtime "$2" ;;
  build-one) build_one "$2" "$3" "$4" ;;
  test-one) test_one "$2" "$3" "$4" ;;
  run) run_one "$2" ;;
  report) report "$2" ;;
  *)
    echo "usage: $0 list LIST OUTPUT | schedule LIST OUTPUT_DIR | report OUTPUT_DIR" >&2
    exit 2
    ;;
esac
