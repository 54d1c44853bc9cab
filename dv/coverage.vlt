`verilator_config
// Line coverage of the testbenches and checkers would only slow the runs,
// because the report counts the RTL alone. Their cover properties stay.
coverage_off -file "dv/*"
