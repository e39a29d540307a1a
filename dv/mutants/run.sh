#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
limit=${MUTANT_SECONDS:-1500}
# Most builds skip optimization, because their C++ compile takes longer than their
# runs. The node, admission and shaper benches run long, and with the cache below a
# mutant recompiles only the files its fault changed, so they keep optimized builds.
fast_build=(BUILD=build JOBS=1 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0)
optimized_build=(BUILD=build JOBS=1)

# Every copy of the tree compiles mostly the same C++ files, so they share a compiler
# cache and a mutant compiles little more than the files its fault changed.
command -v ccache > /dev/null || { echo "$1: ccache is missing" >&2; exit 1; }
export OBJCACHE=ccache
export CCACHE_DIR=$root/build/mutants/ccache
export CCACHE_BASEDIR=$root/build/mutants

# A test named after a row's id replaces the table's, to try a survivor on other tests.
other_test=""
if [ "$1" = base ]; then
  test=$2
  id=base-${test/:/-}
else
  id=$1
  other_test=${2:-}
fi
work=$root/build/mutants/$id${other_test:+-${other_test/:/-}}
tree=$work/tree

report() {
  echo "$id $1 ${SECONDS}s $2" | tee "$work/result"
  exit 0
}

field() {
  awk -F'\t' -v id="$id" -v column="$1" '$1 == id { print $column }' "$table"
}

# COPY OF THE TREE
rm -rf "$work"
mkdir -p "$tree"
(cd "$root" && git ls-files -co --exclude-standard | grep -v '^build/' \
  | tar -cf - --ignore-failed-read -T - 2>/dev/null) | tar -xf - -C "$tree"

# APPLY THE FAULT
# The old text is looked for on its line first. When the line has moved, the
# nearest line that holds the old text is used and the move is reported.
note=""
if [ "$1" != base ]; then
  file=$(field 2)
  line=$(field 3)
  old=$(field 6)
  new=$(field 7)
  test=${other_test:-$(field 8)}
  [ -n "$file" ] || { echo "$id: no such row" >&2; exit 1; }
  target=$tree/$file
  [ -f "$target" ] || report gone "$file is missing"
  if ! sed -n "${line}p" "$target" | grep -qF -- "$old"; then
    moved=$(grep -nF -- "$old" "$target" | cut -d: -f1 \
      | awk -v line="$line" '{ d = $1 > line ? $1 - line : line - $1 }
          NR == 1 || d < best { best = d; found = $1 } END { print found }')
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
  # script reads @GOLD@ and @GATE@ with the shared cells in @CELLS@.
  proof=$root/dv/mutants/$id.eqy
  if [ -f "$proof" ] && [ -z "$other_test" ]; then
    cells="$tree/rtl/tu_pkg.sv $(sed "s|^|$tree/|" "$tree/rtl/cells.f" | tr '\n' ' ')"
    sed -e "s|@CELLS@|$cells|" -e "s|@GOLD@|$target.orig|" -e "s|@GATE@|$target|" "$proof" \
      > "$work/$id.eqy"
    (cd "$work" && timeout "$limit" eqy -f "$id.eqy" > "$work/eqy.log" 2>&1)
    status=$?
    [ $status -eq 0 ] && grep -q 'DONE (PASS' "$work/eqy.log" \
      && report equivalent "${note}eqy proved the fault equivalent, see $work/eqy.log"
    report survived "${note}eqy did not prove the fault equivalent (status $status), see $work/eqy.log"
  fi
  rm "$target.orig"
fi

# BUILD AND RUN
log=$work/test.log
case $test in
  top:*)
    name=${test#top:}
    binaries=(build/top/obj/Vtb_top)
    timeout "$limit" make -C "$tree" --no-print-directory "${fast_build[@]}" build-top > "$log" 2>&1
    status=$?
    if [ $status -eq 0 ]; then
      flags=$(make -C "$tree" -s --no-print-directory \
        --eval 'mutant-run-flags: ; @echo $(TOP_RUN_FLAGS)' mutant-run-flags)
      # shellcheck disable=SC2086 # the flags are separate plusargs
      timeout "$limit" "$tree/build/top/obj/Vtb_top" +TEST="$name" $flags >> "$log" 2>&1
      status=$?
      if [ $status -ne 124 ]; then
        grep -qx "TEST $name PASSED" "$log" && status=0 || status=1
      fi
    fi
    ;;
  test-ram) binaries=(build/ram/macros/Vram_tb build/ram/behavioral/Vram_tb) ;;
  test-qm) binaries=(build/qm/unit/Vqm_tb build/qm/proof/Vqm_tb build/qm/product/Vqm_tb) ;;
  test-class) binaries=(build/class/Vtb_class) ;;
  test-node) binaries=(build/node/Vnode_tb) ;;
  test-cfg) binaries=(build/cfgport/cfg/Vtb_cfg) ;;
  test-port) binaries=(build/cfgport/port/Vtb_port) ;;
  test-stats) binaries=(build/stats/8/Vtb_stats build/stats/1024/Vtb_stats) ;;
  test-admit) binaries=(build/admit/Vtb_admit) ;;
  test-shaper) binaries=(build/shaper/Vtb_shaper) ;;
  *) report not-run "${note}unknown test $test" ;;
esac
case $test in
  test-node | test-admit | test-shaper) fast_build=("${optimized_build[@]}") ;;
esac
if [[ $test != top:* ]]; then
  timeout "$limit" make -C "$tree" --no-print-directory "${fast_build[@]}" "$test" > "$log" 2>&1
  status=$?
fi

# OUTCOME
# A build error or a wall-clock time-out is never a kill.
[ $status -eq 124 ] && report timeout "${note}no result after $limit s, see $log"
for binary in "${binaries[@]}"; do
  [ -x "$tree/$binary" ] || report build-error "${note}$binary was not built, see $log"
done
find "$tree/build" -type f \( -name '*.o' -o -name '*.a' -o -name '*.cpp' -o -name '*.gch' \) -delete
first=$(find "$tree/build" -name '*.log' ! -name '*build.log' -print0 \
  | xargs -0 grep -h -E '^(FAIL|%Error|%Fatal|TEST .* FAILED)|Assertion failed|watchdog' "$log" \
  | head -n 1)
if [ "$1" = base ]; then
  [ $status -eq 0 ] && report passed "$test passed on the unchanged tree"
  report failed "$test failed on the unchanged tree: ${first:0:160}"
fi
[ $status -eq 0 ] && report survived "${note}$test passed"
report killed "${note}$test failed: ${first:0:160}"
