`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/spt_pkg.sv"  // package constants serve every unit, so one build uses only some
lint_off -rule PINCONNECTEMPTY -file "*rtl/spt_top_*.sv"  // each top leaves open the stream outputs of the other build
lint_off -rule UNUSEDSIGNAL -file "*rtl/spt_core.sv"  // the core serves both builds, and each leaves the other's front-end signals unused
