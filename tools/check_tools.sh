#!/usr/bin/env bash
# Fail when a tool the checks call is missing; these come with the machine
# image and have no package to install.
missing=0
for tool in verilator slang poppy gatesyn; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    missing=1
  fi
done
exit "$missing"
