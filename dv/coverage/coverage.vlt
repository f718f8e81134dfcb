`verilator_config

// the generated tables are excluded in exclusions.txt, and instrumenting
// their case items only slows the build
coverage_off -file "*rtl/tables/*"
