`verilator_config

// Unit grid parameters default to the package values of the same name, so
// the module parameter hides the package one on purpose.
lint_off -rule VARHIDDEN -file "*" -match "*'N_ETA'*"
lint_off -rule VARHIDDEN -file "*" -match "*'N_PHI'*"
