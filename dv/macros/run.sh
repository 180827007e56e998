#!/usr/bin/env bash
# Checks the RAM wrappers against a plain array, with and without the macro mapping.
set -u
cd "$(dirname "$0")/../.."
build=${BUILD_DIR:-build/macros}
mkdir -p "$build"
passed=0
failed=0

for mapping in macro behavioural; do
  dir=$build/$mapping
  defines=()
  [[ $mapping == macro ]] && defines=(+define+WZ_ASAP7_MACROS)
  if ! verilator --binary --assert --timing -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style --build-jobs 2 \
    "${defines[@]}" --top-module tb_ram_shapes -Mdir "$dir" -o tb \
    rtl/common/wz_ram_1r1w.sv rtl/common/wz_ram_1rw.sv rtl/common/wz_ram_macro_1r1w.sv \
    rtl/common/wz_ram_macro_1rw.sv dv/macros/fake*.sv dv/macros/tb_ram_macro.sv \
    dv/macros/tb_ram_shapes.sv >"$dir.build.log" 2>&1; then
    echo "FAIL: build with $mapping mapping"
    tail -5 "$dir.build.log"
    failed=$((failed + 1))
    continue
  fi
  "$dir/tb" +verilator+seed+"${SEED:-1}" >"$dir.log" 2>&1
  rc=$?
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$dir.log" | tail -n 1)
  if [[ $rc -eq 0 && $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]] && ! grep -q "%Error" "$dir.log"; then
    echo "$mapping mapping: $line"
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    echo "FAIL: run with $mapping mapping (exit $rc)"
    grep -m5 "FAIL\|Error" "$dir.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
