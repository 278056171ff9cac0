`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/spt_pkg.sv"  // package constants serve every unit, so one build uses only some
