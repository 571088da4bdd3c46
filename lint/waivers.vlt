// =============================================================================
// waivers.vlt : lint waivers of the shipped build, each with its reason
// =============================================================================

`verilator_config

// The package holds numerology that not every build uses
lint_off -rule UNUSEDPARAM -file "*/pcn_pkg.sv"

// Macro models are simulation stand-ins for the PDK's SRAM views
lint_off -file "*/rtl/macros/*"

// Concurrent assertions read the asynchronous reset through disable iff
lint_off -rule SYNCASYNCNET

// The clock-gate latch is written with a nonblocking assignment for
// event-driven simulators. Verilator runs it as a blocking one, as before.
lint_off -rule COMBDLY -file "*/pcn_clock_gate.sv" -match "*enable_latched*"
