# clock pin at the middle of the top edge
set block [ord::get_db_block]
set units [expr { double([$block getDbUnitsPerMicron]) }]
set die [$block getDieArea]
set middle [expr { ([$die xMin] + [$die xMax]) / 2.0 / $units }]
set_io_pin_constraint -pin_names clk -region top:[expr { $middle - 5.0 }]-[expr { $middle + 5.0 }]
