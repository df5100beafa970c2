// Lint waivers, one reason each
`verilator_config

// The package serves every unit, so a lint run of one unit leaves most of its constants unused
lint_off -rule UNUSEDPARAM -file "*/tme_pkg.sv"
// Package functions take the whole build configuration and read only some of its fields
lint_off -rule UNUSEDSIGNAL -file "*/tme_pkg.sv"
// The disable iff of an assertion counts as a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// slang: -Wno-useless-cast  A width cast in parameterized code is needed at some parameter values only
// Refinement geometry functions take whole group and build structs and read only some fields,
// and a lint run of another unit leaves the refinement constants unused
lint_off -rule UNUSEDSIGNAL -file "*/tme_fme_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/tme_fme_pkg.sv"
