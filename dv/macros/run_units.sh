#!/usr/bin/env bash
# Runs the unit benches that hold RAMs above 4,096 bits with the macro mapping compiled in.
set -u
cd "$(dirname "$0")/../.."
root=$PWD
build=${BUILD_DIR:-$root/build/macro_units}
units=(${MACRO_UNITS:-rr engine out})
mkdir -p "$build/bin"

# The unit scripts call verilator by name, so a wrapper earlier on PATH adds
# the define and the macro files to every bench build and leaves lint alone.
real=$(command -v verilator)
cat >"$build/bin/verilator" <<WRAPPER
#!/usr/bin/env bash
extra=()
for arg in "\$@"; do
  if [[ \$arg == --binary ]]; then
    extra=(+define+WZ_ASAP7_MACROS $root/rtl/common/wz_ram_macro_1r1w.sv
      $root/rtl/common/wz_ram_macro_1rw.sv $root/dv/macros/fake*.sv)
  fi
done
exec $real "\$@" "\${extra[@]}"
WRAPPER
chmod +x "$build/bin/verilator"

passed=0
failed=0
for unit in "${units[@]}"; do
  log=$build/$unit.log
  PATH=$build/bin:$PATH BUILD_DIR=$build/$unit "dv/unit/$unit/run.sh" >"$log" 2>&1
  status=$?
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed ]]; then
    p=${BASH_REMATCH[1]}
    f=${BASH_REMATCH[2]}
    [[ $status -ne 0 && $f -eq 0 ]] && f=1
    echo "unit $unit with macros: $p passed, $f failed"
    passed=$((passed + p))
    failed=$((failed + f))
  else
    echo "FAIL: unit $unit with macros gave no result line, see $log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
