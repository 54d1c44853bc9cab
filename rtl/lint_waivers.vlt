`verilator_config
// The shared include files declare every block constant (named HK_*) in every
// module that includes them, and most modules use only some of them.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'HK_*"
