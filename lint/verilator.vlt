`verilator_config

// kt_pkg holds the sizes and offsets of every unit, and a build or testbench uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/kt_pkg.sv"

// The internal reset clears flops asynchronously and also holds pready_o low and fe_disarm_o
// high as plain logic, because the specification asks for both while the block is in reset.
lint_off -rule SYNCASYNCNET -file "*rtl/kt_rst_sync.sv" -match "*stage_q*"

// Testbench interfaces are driven and read by classes through virtual interfaces. The lint
// does not follow those, so their signals look undriven or unused.
lint_off -rule UNDRIVEN -file "*dv/*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/*_if.sv"

// Behavioral models wait for computed times, such as the front-end model's edge times, and a
// zero wait is legal there.
lint_off -rule ZERODLY -file "*dv/*"

// Class constructors and setters take arguments named like the fields they set (this.x = x).
lint_off -rule VARHIDDEN -file "*dv/*"

// The lint does not see class properties written or read through a handle (h.f = 1), so it calls
// them undriven or unused. Testbench classes live in packages and their include files.
lint_off -rule UNDRIVEN -file "*dv/*pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/*pkg.sv"
lint_off -rule UNDRIVEN -file "*dv/*.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/*.svh"

// A testbench package or include file holds several classes under other names.
lint_off -rule DECLFILENAME -file "*dv/*"
