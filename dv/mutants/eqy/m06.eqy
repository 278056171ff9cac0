# the mutated comparison feeds only scan_row, so both sides keep just its input cone, cut at the
# flops and at scan_differ, whose own lines are unchanged, and the cut points become free inputs
[gold]
read_slang --top spt_rts_row spt_pkg.sv spt_tse_pkg.sv spt_rts_row.sv
prep -top spt_rts_row
opt_clean
expose w:scan_row
delete spt_rts_row/* w:scan_row %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$dffsr,$dffsre w:scan_differ %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$dffsr,$dffsre w:scan_differ %d %d %d
setundef -undriven -expose
opt_clean

[gate]
read_slang --top spt_rts_row spt_pkg.sv spt_tse_pkg.sv spt_rts_row_gate.sv
prep -top spt_rts_row
opt_clean
expose w:scan_row
delete spt_rts_row/* w:scan_row %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$dffsr,$dffsre w:scan_differ %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$dffsr,$dffsre w:scan_differ %d %d %d
setundef -undriven -expose
opt_clean

[partition *]
merge *

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
