`verilator_config

// Only rtl/ is measured, so the testbench and the proof properties carry no
// line counters, which would slow every run.
coverage_off -file "dv/*"
coverage_off -file "formal/*"
coverage_off -file "*verilated_std.sv"
