#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${1:-$root/build/formal/dump_queue}

# The proof front end takes no concurrent assertions, so the wrappers are read
# without their assertion sections, which the simulations keep checking.
rm -rf "$out"
mkdir -p "$out/stripped"
cp "$root/rtl/common/yf_ram_pkg.sv" "$out/stripped/"
python3 "$root/formal/strip_sva.py" "$out/stripped" "$root/rtl/common/yf_ram_1r1w.sv" "$root/rtl/common/yf_fifo.sv"
for file in yf_ram_1r1w.sv yf_fifo.sv; do
  if grep -q 'assert property' "$out/stripped/$file"; then
    echo "assertions left in $file"
    exit 1
  fi
done
cp "$here/dump_queue.sby" "$here/yf_dump_queue_check.sv" "$out/"
sed -i "s|^\.\./\.\./|$root/|" "$out/dump_queue.sby"

cd "$out"
sby -f dump_queue.sby prove cover > run.log 2>&1 || true
status=0
for task in prove cover; do
  result=$(cat "dump_queue_$task/status" 2>/dev/null || echo "ERROR no status")
  echo "dump_queue $task: $result"
  [ "${result%% *}" = PASS ] || status=1
done
exit $status
