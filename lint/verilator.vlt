`verilator_config
// The build's file list picks one of three files that each define ctm_cfg_pkg
lint_off -rule DECLFILENAME -file "*/ctm_cfg_pkg_*.sv"
// Shared packages define more constants than any one unit uses
lint_off -rule UNUSEDPARAM -file "*/ctm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ctm_cfg_pkg_*.sv"
// Queue is the domain term for a field and signal name, not a C++ identifier clash
lint_off -rule SYMRSVDWORD
// The shared package field helpers read only part of their argument
lint_off -rule UNUSEDSIGNAL -file "*/ctm_pkg.sv"
// The arbiter's modulo index is a 32-bit loop variable of which only the low bits select
lint_off -rule UNUSEDSIGNAL -file "*/ctm_rr_arb.sv" -match "*candidate*"
// Assertions sample the asynchronous reset through disable iff
lint_off -rule SYNCASYNCNET
// The counter bank and field helpers read only part of their argument
lint_off -rule UNUSEDSIGNAL -file "*/ctm_cnt_pkg.sv"
