#!/usr/bin/env bash
# Tool check for the CI steps

set -u
cd "$(dirname "$0")/.."

# Simulator, synthesis, lint, testbench and mutant draw
tools="poppy gatesyn verilator verilator_coverage slang verible-verilog-format cocotb-config shuf flock python3 make"

# Formal proofs: sby, Yosys, and the solvers that the engines of dv/formal name
tools="$tools sby yosys"
engines=$(sed -n '/^\[engines\]/,/^\[/p' dv/formal/*/*.sby 2>/dev/null | grep -vE '^\[|^\s*$' | sed 's/^[^:]*: *//')
if [ -z "$engines" ]; then
  echo "check_tools: no [engines] section found under dv/formal"
  exit 1
fi
while read -r engine solver _; do
  case "$engine" in
    abc) tools="$tools yosys-abc" ;;
    smtbmc) tools="$tools yosys-smtbmc ${solver:-yices-smt2}" ;;
    btor) tools="$tools ${solver:-btormc}" ;;
    *)
      echo "check_tools: unknown formal engine '$engine'"
      exit 1
      ;;
  esac
done <<< "$engines"

# Report each tool and fail on any that is missing
missing=""
for tool in $(tr ' ' '\n' <<< "$tools" | awk 'NF && !seen[$0]++'); do
  if path=$(command -v "$tool"); then
    echo "check_tools: $tool: $path"
  else
    echo "check_tools: $tool: MISSING"
    missing="$missing $tool"
  fi
done
if [ -n "$missing" ]; then
  echo "check_tools: missing tools:$missing"
  echo "check_tools: these come with the machine image, not from a package registry"
  exit 1
fi
echo "check_tools: all tools found"
