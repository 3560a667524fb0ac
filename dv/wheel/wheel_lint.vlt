`verilator_config

// Alone, the unit takes its reset from a port, and the bound checker samples that reset, which
// counts as a synchronous use of an asynchronous reset. In the full build the same net is the
// output of the reset synchronizer, which the shared waivers cover.
lint_off -rule SYNCASYNCNET -file "*/amp_mrt_wheel.sv" -match "*'rst_n'*"

// The shared packages serve the whole engine, so a unit alone leaves most of their parameters
// unused.
lint_off -rule UNUSEDPARAM -file "*/amp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/amp_ram_pkg.sv"
