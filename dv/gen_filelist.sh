#!/usr/bin/env bash
# writes rtl/tmc_top.f: macro models, packages, shared pieces, then units (generated, commit it)
cd "$(dirname "$0")/.." || exit 1
{
  echo -f rtl/macros/macros.f
  echo rtl/tmc_pkg.sv
  ls rtl/common/*_pkg.sv
  ls rtl/*_pkg.sv | grep -v '^rtl/tmc_pkg.sv$'
  ls rtl/common/*.sv | grep -v '_pkg.sv$'
  ls rtl/*.sv | grep -v '_pkg.sv$'
} > rtl/tmc_top.f
