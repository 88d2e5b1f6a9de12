# the hard-decision register of a lane sits between its two pins, and the loader's
# registers next to their inputs. Both register banks are clock-gated, and spread
# over the die edge their subtrees delayed the whole clock tree, so each bank gets
# one stretch of an edge beside the middle band
set block [ord::get_db_block]

# hard decisions, lane by lane
set hd_pins {}
for {set lane 0} {[$block findBTerm "o_hd\[$lane\]"] ne "NULL"} {incr lane} {
  lappend hd_pins "i_shift_data\[[expr {8 * $lane + 7}]\]" "o_hd\[$lane\]"
}
set_io_pin_constraint -pin_names $hd_pins -region left:90-190 -group -order

# loader
set load_pins {i_load_valid}
foreach bterm [$block getBTerms] {
  if {[string match {i_load\[*} [$bterm getName]]} {
    lappend load_pins [$bterm getName]
  }
}
set_io_pin_constraint -pin_names $load_pins -region right:90-190
