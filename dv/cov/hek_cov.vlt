`verilator_config
// line and branch coverage is counted on the RTL only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/formal/*"
