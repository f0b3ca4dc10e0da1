`verilator_config
// build constants and shared types are used by a subset of units each
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// one build package per build, selected by the file list, under the package name both builds import
lint_off -rule DECLFILENAME -file "*rtl/pkg/zk_build_*_pkg.sv"
