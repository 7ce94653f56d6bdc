`verilator_config
// The build's file list picks one of three files that each define ctm_cfg_pkg
lint_off -rule DECLFILENAME -file "*/ctm_cfg_pkg_*.sv"
// Shared packages define more constants than any one unit uses
lint_off -rule UNUSEDPARAM -file "*/ctm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ctm_cfg_pkg_*.sv"
