`verilator_config

// Count the design only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*/gen/*"
