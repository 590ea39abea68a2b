#!/usr/bin/env bash
# writes rtl/tmc_top.f: packages first, then shared pieces, then units (generated, commit it)
cd "$(dirname "$0")/.." || exit 1
{
  echo rtl/tmc_pkg.sv
  echo rtl/common/tmc_secded_pkg.sv
  ls rtl/*_pkg.sv | grep -v '^rtl/tmc_pkg.sv$'
  ls rtl/common/*.sv | grep -v '_pkg.sv$'
  ls rtl/*.sv | grep -v '_pkg.sv$'
} > rtl/tmc_top.f
