// ============================================================================
// scope.vlt : coverage instrumentation limited to the RTL
// ============================================================================

`verilator_config

// Testbench code is not measured. Cover properties in it still count, because
// coverage_off leaves user coverage alone.
coverage_off -file "*dv/*"
