# Clock pin placement

# Put clk_i at the middle of the bottom edge, so that the clock tree's trunk from the pin to the
# middle of the core is half a side long rather than up to a whole side from a corner
set die [[ord::get_db_block] getDieArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set_io_pin_constraint -pin_names {clk_i} \
  -region [format "bottom:%.2f-%.2f" [expr {$middle - 2.0}] [expr {$middle + 2.0}]]
