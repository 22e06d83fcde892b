# ============================================================================
# hooks.sh
# Coverage options for the unit test scripts
# ============================================================================
# Sourced by dv/unit/*/run.sh. With BMJ_COVERAGE unset, cov_opts is empty and
# cov_wrap does nothing, so the scripts build and run as they always do.
# With BMJ_COVERAGE=DIR, the testbench is built with line and branch coverage
# and every run of it writes its own coverage file into DIR.

cov_opts=()
if [ -n "${BMJ_COVERAGE:-}" ]; then
  mkdir -p "$BMJ_COVERAGE"
  BMJ_COVERAGE=$(cd "$BMJ_COVERAGE" && pwd)
  cov_opts=(--coverage-line)
fi

# cov_wrap BINARY
# Moves the testbench aside and puts a wrapper in its place, because some
# tests start the binary from Python. The wrapper hands the simulator a
# file name of its own and records whether the file was written.
cov_wrap() {
  local binary=$1
  if [ -z "${BMJ_COVERAGE:-}" ]; then
    return 0
  fi
  if [ ! -x "$binary" ]; then
    echo "cov_wrap: no testbench at $binary" >&2
    return 1
  fi
  # A rebuild that did not relink leaves the wrapper in place
  if [ "$(head -c 4 "$binary" | od -An -c | tr -d ' ')" = '177ELF' ]; then
    mv -f "$binary" "$binary.cov"
  fi
  local tag
  tag=$(basename "$(dirname "$(dirname "$binary")")")_$(basename "$(dirname "$binary")")_$(basename "$binary")
  cat > "$binary" <<WRAPPER
#!/usr/bin/env bash
out=\$(mktemp -u "$BMJ_COVERAGE/$tag.XXXXXXXX.dat")
"$binary.cov" "\$@" "+verilator+coverage+file+\$out"
status=\$?
if [ -s "\$out" ]; then
  echo "ok \$out" >> "$BMJ_COVERAGE/runs.txt"
else
  echo "missing \$out exit=\$status args=\$*" >> "$BMJ_COVERAGE/runs.txt"
fi
exit \$status
WRAPPER
  chmod +x "$binary"
}
