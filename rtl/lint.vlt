`verilator_config
// packages are shared, so each top uses a subset of their constants
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/*/zk_*_pkg.sv"
// one build package per build, selected by the file list, under the package name both builds import
lint_off -rule DECLFILENAME -file "*rtl/pkg/zk_build_*_pkg.sv"
