# Macro columns of the level book, in the order of the row's bits
#
# Columns, channels and pin edges are those of macro_place.tcl, so that
# core_size.tcl sizes the core as for every other unit. Only the order
# differs. Each row tile holds the whole row, and every bit of the row
# register reads and writes the same bit of both tiles, so we stack the two
# macros of a 32-bit slice together and lay the slices out by bit number, up
# the first column and down the next. In name order the tiles ended up on
# opposite sides of the core and global routing did not converge.

set macro_order bits
source [file join [file dirname [info script]] macro_place.tcl]
