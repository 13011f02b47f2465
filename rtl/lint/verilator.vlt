`verilator_config

// an output left open is written as an empty connection on purpose
lint_off -rule PINCONNECTEMPTY

// names that clash with C++ words are renamed in the generated model, so they
// are harmless
lint_off -rule SYMRSVDWORD

// each build uses one of the two configurations in the package
lint_off -rule UNUSEDPARAM -file "*rtl/fsn_pkg.sv" -match "*'FSN_CFG_LARGE'"
lint_off -rule UNUSEDPARAM -file "*rtl/fsn_pkg.sv" -match "*'FSN_CFG_SMALL'"

// the reduced configuration of the unit layouts belongs to no build
lint_off -rule UNUSEDPARAM -file "*rtl/fsn_pkg.sv" -match "*'FSN_CFG_REDUCED'"

// every unit takes the configuration, also one that uses no field of it yet
lint_off -rule UNUSEDPARAM -file "*rtl/*" -match "Parameter is not used: 'CFG'"

// the package holds the class of build-dependent structs beside its own types
lint_off -rule DECLFILENAME -file "*rtl/fsn_pkg.sv" -match "*CLASS name: 'fsn_types'"

// the reset and the synchronizer stages are sampled at the clock only by
// assertions, which build no synchronous logic
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*" -match "*: '*.u_rst_sync.sync_q'"

// the pass descriptor and the control registers go to every unit as whole
// structs, and each unit reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of signal are not used: 'pass_i'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of signal are not used: 'ctrl_i'*"

// the rasterizer adds its sample depth offsets over whole parts, and the padding above the
// word is dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/rast/fsn_rast.sv" -match "Bits of function variable are not used: 'sum'*"
