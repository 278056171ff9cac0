set block [ord::get_db_block]
set units [expr { double([$block getDbUnitsPerMicron]) }]
set core [$block getCoreArea]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![string match BLOCK* [$master getType]] } {
    continue
  }
  set x [expr { (([$core xMin] + [$core xMax] - [$master getWidth]) / 2) / $units }]
  set y [expr { (([$core yMin] + [$core yMax] - [$master getHeight]) / 2) / $units }]
  # middle of the core, over the placer's locked position, which place_macro takes for an overlap
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0 -allow_overlap
}
