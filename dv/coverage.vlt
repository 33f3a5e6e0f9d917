`verilator_config

// coverage counts the design, not its testbenches
coverage_off -file "*/dv/*"
