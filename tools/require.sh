#!/usr/bin/env bash
# ============================================================================
# require.sh : check that the team's tools are installed
# ============================================================================
# The simulator and synthesis tools come with the machine image and are not
# installable from a package registry, so a missing one fails the run.

status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool" >&2
    status=1
  else
    echo "$tool: $("$tool" --version 2>&1 | head -n 1)"
  fi
done
exit $status
