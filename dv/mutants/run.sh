#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
limit=${MUTANT_SECONDS:-1500}
# A mutant is built exactly as make test builds its bench with COVERAGE=1, in the
# same folder of its own copy of the tree. The compiler cache that make test filled
# then holds every C++ file the fault leaves unchanged, and the baseline is the
# bench that make test built.
build=(COVERAGE=1 BUILD=build/coverage JOBS=1)
build_dir=build/coverage

command -v ccache > /dev/null || { echo "$1: ccache is missing" >&2; exit 1; }
export OBJCACHE=ccache
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=$root

# Baselines of several tests of one bench run one after the other on one build.
if [ "$1" = base ] && [ $# -gt 2 ]; then
  for test in "${@:2}"; do
    "$0" base "$test"
  done
  exit 0
fi

# A test is a unit target (test-node), one case of it (test-node:drr_one_to_three) or
# a top-level test (top:drops). A test named after a row's id replaces the table's,
# to try a survivor on other tests.
other_test=""
if [ "$1" = base ]; then
  test=$2
  id=base-${test//:/-}
else
  id=$1
  other_test=${2:-}
fi
work=$root/build/mutants/$id${other_test:+-${other_test//:/-}}
mkdir -p "$work"

report() {
  echo "$id $1 ${SECONDS}s $2" | tee "$work/result"
  exit 0
}

field() {
  awk -F'\t' -v id="$id" -v column="$1" '$1 == id { print $column }' "$table"
}

# Code of a line as the draw saw it, without indentation or comment
code_of() {
  sed -e 's|//.*||' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//'
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  (cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' \
    | tar -cf - --ignore-failed-read -T - 2>/dev/null) | tar -xf - -C "$1"
}

# THE ROW
note=""
if [ "$1" != base ]; then
  file=$(field 2)
  line=$(field 3)
  old=$(field 6)
  new=$(field 7)
  test=${other_test:-$(field 8)}
  [ -n "$file" ] || { echo "$id: no such row" >&2; exit 1; }
fi
bench=${test%%:*}
case_name=""
[[ $test == *:* ]] && case_name=${test#*:}

case $bench in
  top) binaries=(top/obj/Vtb_top) ;;
  test-ram) binaries=(ram/macros/Vram_tb ram/behavioral/Vram_tb) ;;
  test-qm) binaries=(qm/unit/Vqm_tb qm/proof/Vqm_tb qm/product/Vqm_tb) ;;
  test-class) binaries=(class/Vtb_class) ;;
  test-node) binaries=(node/Vnode_tb node-few-groups/Vnode_tb) ;;
  test-cfg) binaries=(cfgport/cfg/Vtb_cfg) ;;
  test-port) binaries=(cfgport/port/Vtb_port) ;;
  test-stats) binaries=(stats/8/Vtb_stats stats/256/Vtb_stats) ;;
  test-admit) binaries=(admit/Vtb_admit) ;;
  test-shaper) binaries=(shaper/Vtb_shaper) ;;
  test-wheel) binaries=(wheel/Vtb_wheel) ;;
  *) report not-run "unknown test $test" ;;
esac
binaries=("${binaries[@]/#/$build_dir/}")
[ "$bench" = top ] && [ -z "$case_name" ] && report not-run "top needs a test name"

# Plusargs a bench is run with, from its make file
run_flags() {
  local variable
  case $bench in
    top) variable=TOP_RUN_FLAGS ;;
    test-qm) variable=QM_RUN_FLAGS ;;
    test-ram) variable=RAM_RUN_FLAGS ;;
    test-node) variable=NODE_RUN_FLAGS ;;
    *) echo +verilator+quiet; return ;;
  esac
  make -C "$tree" -s --no-print-directory --eval "run-flags: ; @echo \$($variable)" run-flags
}

build_binaries() {
  timeout "$limit" make -C "$tree" --no-print-directory "${build[@]}" "${binaries[@]}"
}

# COPY OF THE TREE
# The baseline runs on the benches of the tree itself, which make test has built
# when it ran first. The baselines of one bench build it once between them.
if [ "$1" = base ]; then
  tree=$root
  exec 9> "$root/build/mutants/base-$bench.lock"
  flock 9
  if [ ! -f "$root/build/mutants/base-$bench.built" ]; then
    build_base=("${build[@]/#JOBS=*/JOBS=${MUTANT_BASE_JOBS:-1}}")
    build=("${build_base[@]}")
    build_binaries > "$root/build/mutants/base-$bench.log" 2>&1
    echo $? > "$root/build/mutants/base-$bench.built"
  fi
  flock -u 9
  status=$(cat "$root/build/mutants/base-$bench.built")
  [ "$status" -eq 124 ] && report timeout "the build took over $limit s, see $root/build/mutants/base-$bench.log"
else
  tree=$work/tree
  copy_tree "$tree"

  # APPLY THE FAULT
  # The old text is looked for on its line first. When the line has moved, the
  # nearest line whose code is exactly the old text is used and the move is reported.
  target=$tree/$file
  [ -f "$target" ] || report gone "$file is missing"
  if [ "$(sed -n "${line}p" "$target" | code_of)" != "$old" ]; then
    moved=$(code_of < "$target" | OLD=$old awk -v line="$line" '
      $0 == ENVIRON["OLD"] { d = NR > line ? NR - line : line - NR; if (!found || d < best) { best = d; found = NR } }
      END { if (found) print found }')
    [ -n "$moved" ] || report gone "line $line of $file no longer holds the old text"
    note="moved from line $line to $moved, "
    line=$moved
  fi
  mv "$target" "$target.orig"
  OLD=$old NEW=$new awk -v number="$line" '
    NR == number {
      at = index($0, ENVIRON["OLD"])
      $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
    }
    { print }' "$target.orig" > "$target"
  cmp -s "$target.orig" "$target" && report gone "${note}the fault left $file unchanged"
  diff "$target.orig" "$target" > "$work/fault.diff"

  # EQUIVALENCE
  # A row with an eqy script of its own is proved equivalent instead of run. The
  # script reads @GOLD@ and @GATE@ with the shared cells in @CELLS@, and other files
  # of the copy under @TREE@.
  proof=$root/dv/mutants/$id.eqy
  if [ -f "$proof" ] && [ -z "$other_test" ]; then
    cells="$tree/rtl/tu_pkg.sv $(sed "s|^|$tree/|" "$tree/rtl/cells.f" | tr '\n' ' ')"
    sed -e "s|@CELLS@|$cells|" -e "s|@GOLD@|$target.orig|" -e "s|@GATE@|$target|" \
      -e "s|@TREE@|$tree|g" "$proof" \
      > "$work/$id.eqy"
    (cd "$work" && timeout "$limit" eqy -f "$id.eqy" > "$work/eqy.log" 2>&1)
    status=$?
    [ $status -eq 0 ] && grep -q 'DONE (PASS' "$work/eqy.log" \
      && report equivalent "${note}eqy proved the fault equivalent, see $work/eqy.log"
    report survived "${note}eqy did not prove the fault equivalent (status $status), see $work/eqy.log"
  fi
  rm "$target.orig"

  # A mutant waits for the baseline build of its bench, so that its compile finds
  # every unchanged file in the cache.
  exec 9> "$root/build/mutants/base-$bench.lock"
  flock -s 9
  flock -u 9
  build_binaries > "$work/build.log" 2>&1
  status=$?
  [ $status -eq 124 ] && report timeout "${note}the build took over $limit s, see $work/build.log"
fi
for binary in "${binaries[@]}"; do
  [ -x "$tree/$binary" ] || report build-error "${note}$binary was not built, see the build log in $work"
done

# RUN
# A case runs alone on every binary of its bench. It passes when each binary ends
# with status 0 and a closing line without failures, and at least one ran the case.
log=$work/test.log
: > "$log"
if [ -z "$case_name" ]; then
  mkdir -p "$work/data"
  timeout "$limit" make -C "$tree" --no-print-directory "${build[@]}" \
    COVERAGE_DATA="$(realpath --relative-to="$tree" "$work/data")" "$test" >> "$log" 2>&1
  status=$?
else
  flags=$(run_flags)
  passed=0
  status=0
  for binary in "${binaries[@]}"; do
    output=$work/$(basename "$(dirname "$binary")").log
    select=+CASE=$case_name
    [ "$bench" = top ] && select=+TEST=$case_name
    # shellcheck disable=SC2086 # the flags are separate plusargs
    (cd "$tree" && timeout "$limit" "$binary" $flags "$select" \
      "+verilator+coverage+file+${output%.log}.dat") > "$output" 2>&1
    result=$?
    cat "$output" >> "$log"
    [ $result -eq 124 ] && { status=124; break; }
    [ $result -ne 0 ] && { status=1; continue; }
    if [ "$bench" = top ]; then
      grep -qx "TEST $case_name PASSED" "$output" && passed=$((passed + 1)) || status=1
      continue
    fi
    closing=$(grep -E '^([a-z-]+: [0-9]+ passed, [0-9]+ failed|qm-tally [0-9]+ [0-9]+)$' "$output" \
      | tail -n 1 | sed -E 's/^[a-z-]+: ([0-9]+) passed, ([0-9]+) failed$/\1 \2/; s/^qm-tally //')
    if [ -z "$closing" ] || [ "${closing#* }" != 0 ]; then
      status=1
    else
      passed=$((passed + ${closing% *}))
    fi
  done
  [ $status -eq 0 ] && [ $passed -eq 0 ] && status=1
fi

# OUTCOME
# A build error or a wall-clock time-out is never a kill.
[ $status -eq 124 ] && report timeout "${note}no result after $limit s, see $log"
[ "$1" != base ] && find "$tree/build" -type f \
  \( -name '*.o' -o -name '*.a' -o -name '*.cpp' -o -name '*.gch' \) -delete
first=$(grep -h -E '^(FAIL|%Error|%Fatal|TEST .* FAILED)|FAILED|Assertion failed|watchdog' "$log" \
  | head -n 1)
if [ "$1" = base ]; then
  [ $status -eq 0 ] && report passed "$test passed on the unchanged tree"
  report failed "$test failed on the unchanged tree: ${first:0:160}"
fi
[ $status -eq 0 ] && report survived "${note}$test passed"
report killed "${note}$test failed: ${first:0:160}"
