`verilator_config

// The macro declarations have ports only, so their outputs are never driven
lint_off -rule UNDRIVEN -file "*syn/fakeram7_blackbox.v"
// The macro declarations read none of their inputs
lint_off -rule UNUSEDSIGNAL -file "*syn/fakeram7_blackbox.v"
// One file holds every macro declaration
lint_off -rule DECLFILENAME -file "*syn/fakeram7_blackbox.v"

// Every module includes the shared localparam files whole and uses only some of
// them. The -match form is needed, or the waiver holds for the first inclusion only.
lint_off -rule UNUSEDPARAM -file "*rtl/include/sxb_consts.vh" -match "*"
// As above, for the derived sizes
lint_off -rule UNUSEDPARAM -file "*rtl/include/sxb_defs.vh" -match "*"
// As above, for the register map
lint_off -rule UNUSEDPARAM -file "*rtl/include/sxb_regs.vh" -match "*"
