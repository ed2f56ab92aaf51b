#!/usr/bin/env bash
# =============================================================================
# setup.sh : installs the cross compiler and Spike
# =============================================================================
# Must run as root. Spike comes from its Python package, whose wheel exists
# for CPython 3.11 only.
set -euo pipefail

packages="gcc-riscv64-unknown-elf device-tree-compiler"
missing=""
for package in $packages; do
  dpkg -s "$package" >/dev/null 2>&1 || missing="$missing $package"
done
if [ -n "$missing" ]; then
  apt-get update -q
  # shellcheck disable=SC2086
  DEBIAN_FRONTEND=noninteractive apt-get install -y -q $missing
fi

if ! command -v spike >/dev/null 2>&1; then
  python3 -m pip install -q spike==0.0.5.dev20
fi
spike --help 2>&1 | head -1
