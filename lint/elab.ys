# Structural checks, started by lint/elab.sh in three parts.
#
# slang runs first over the whole design and fails on any variable that is never assigned, the
# top-level connections included. The Yosys front end drives such a variable with x, so Yosys
# alone would not report it.
#
# Every direct child of ct_switch is then elaborated as a top of its own by lint/elab_unit.ys,
# side by side, with the receive and transmit ports once for each PORT value. Each run checks its
# unit for combinational loops and multiple drivers (check -assert) and searches it for latches.
#
# This script checks ct_switch itself, with those units as blackboxes whose ports come from their
# own sources. It finds multiply driven top-level nets, port names and widths that do not match,
# and latches or loops in the glue logic of the top.
#
# A combinational loop that leaves one unit and comes back through another is seen by neither
# Yosys part. Verilator finds it (UNOPTFLAT) in `make lint-verilator`, which runs -Wall over the
# whole design.

# port stubs of the units
read_slang --no-proc -f @BUILD@/stubs.args -f rtl/ct_switch.f
blackbox =*
write_rtlil @BUILD@/stubs.il
design -reset

# The front end copies every parameter and genvar of a blackboxed instance onto its cell, and
# hierarchy rejects the names that the stub lacks, so the cells are written out without them.
read_slang --top ct_switch -f @BUILD@/top.args -f rtl/ct_switch.f
write_rtlil @BUILD@/top_cells.il
design -reset
!awk '/^ *cell \\ct_/ { unit = 1 } /^ *end$/ { unit = 0 } !(unit && /^ *parameter /)' @BUILD@/top_cells.il > @BUILD@/top.il

read_rtlil @BUILD@/stubs.il
read_rtlil @BUILD@/top.il
hierarchy -check -top ct_switch
proc
opt_clean

# loops and multiple drivers
check -assert

# latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
