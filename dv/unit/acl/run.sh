#!/usr/bin/env bash
# Run the ACL unit testbench and pass only on a clean summary line
set -euo pipefail
build=${1:-$(cd "$(dirname "$0")/../../.." && pwd)/build/acl}
log="$build/sim/run.log"

echo "acl unit: running $build/sim/Vfhd_acl_tb"
"$build/sim/Vfhd_acl_tb" +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet 2>&1 \
  | sed -u '/Verilog \$finish$/d' | tee "$log"

# Pass on a final summary with no failures
tail -n 1 "$log" | grep -Eq '^[0-9]+ passed, 0 failed$'
