// =============================================================================
// scope.vlt : Line coverage scope of the coverage builds
// =============================================================================

`verilator_config

coverage_off -file "dv/*"
