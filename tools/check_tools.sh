#!/usr/bin/env bash
# Check the simulator and synthesis tool are installed
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null; then
    echo "check_tools: $tool not found; it is installed with the machine image, not by this script"
    status=1
  fi
done
exit $status
