`verilator_config

// Package constants
// Every unit imports the whole package of its block, which also holds the
// register map for software, so most units leave many of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/imf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/imf_ifm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/imf_cpc_pkg.sv"

// Status field name
// The queue count of the interference status is named as its register field,
// which is also a C++ word to the linter. The name never reaches C++ here.
lint_off -rule SYMRSVDWORD -file "*rtl/imf_ifm_pkg.sv" -match "*'queue'*"

// Assertion reset
// The assertion macros disable on rst_ni inside a clocked property, and the
// linter counts that as a synchronous use of the asynchronous reset. Only
// that reset name is waived.
lint_off -rule SYNCASYNCNET -file "*rtl/imf_*.sv" -match "*'rst_ni'*"

// Macro black boxes
// The stubs hold several modules in one file and declare ports only, so their
// outputs are undriven and their inputs unread.
lint_off -rule DECLFILENAME -file "*lint/asap7_macros.sv"
lint_off -rule UNDRIVEN -file "*lint/asap7_macros.sv"
lint_off -rule UNUSEDSIGNAL -file "*lint/asap7_macros.sv"

// Predistortion and calibration exchange
// The two units pass packed structs both ways, and the linter orders logic by
// whole struct, so the request-to-grant paths look circular. The loop is not
// real bit by bit, which the elaboration check confirms on the netlist.
lint_off -rule UNOPTFLAT -file "*rtl/imf_cal*.sv" -match "*u_cal*"
