#!/bin/sh
# Run every step in turn and fail if any of them failed
status=0
for step in "$@"; do
  echo "[steps] $step" | cut -c1-160
  sh -c "$step" || status=1
done
exit $status
