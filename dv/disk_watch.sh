#!/usr/bin/env bash
# ============================================================================
# disk_watch.sh
# Record the peak size of the build folder
# ============================================================================
# Usage: dv/disk_watch.sh BUILD_DIR PEAK_FILE WATCHED_PID
# Every ten seconds the folder is measured, and the largest size so far goes
# to PEAK_FILE in kB. The watch ends with the watched process.
set -u
build=$1
peak_file=$2
watched=$3
peak=0
while kill -0 "$watched" 2>/dev/null; do
  size=$(du -sk "$build" 2>/dev/null | cut -f1)
  if [ -n "$size" ] && [ "$size" -gt "$peak" ]; then
    peak=$size
    echo "$peak" > "$peak_file.new" && mv -f "$peak_file.new" "$peak_file"
  fi
  sleep 10
done
