#!/usr/bin/env bash
# Write the design and checker file lists; with --check, compare instead
set -euo pipefail

cd "$(dirname "$0")/.."

design_list() {
  echo rtl/fmg_pkg.sv
  ls rtl/*_pkg.sv | grep -v '^rtl/fmg_pkg.sv$' | sort
  ls rtl/*.sv | grep -v -e '_pkg\.sv$' -e '_checker\.sv$' | sort
}

checker_list() {
  ls rtl/*_checker.sv | sort
}

if [[ "${1:-}" == "--check" ]]; then
  status=0
  if ! diff -u rtl/fmg_ofdmrx.f <(design_list); then
    echo "rtl/fmg_ofdmrx.f is out of date (make filelists)"
    status=1
  fi
  if ! diff -u rtl/fmg_ofdmrx_checkers.f <(checker_list); then
    echo "rtl/fmg_ofdmrx_checkers.f is out of date (make filelists)"
    status=1
  fi
  exit $status
fi

design_list >rtl/fmg_ofdmrx.f
checker_list >rtl/fmg_ofdmrx_checkers.f
