`verilator_config

// the testbenches and checkers keep their cover properties but get no line counters
coverage_off -file "dv/*"
