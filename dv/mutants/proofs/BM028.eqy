# BM028: the clear list's free entry defaults to 15 instead of 0 when no
# entry is free. Run from a folder holding the unchanged copy as gold/ and the
# mutant as gate/.

# A new entry is written only while the list has room, and then the lowest
# free entry overrides the default, so the two lists take the same next state
# in every cycle. The clear list alone is compared, with every input free.
[gold]
read_slang -D SYNTHESIS --ignore-assertions gold/rtl/obb/tio_obb_pkg.sv gold/rtl/obb/tio_obb_clear_list.sv --top tio_obb_clear_list
prep -top tio_obb_clear_list
memory_map
opt_clean -purge

[gate]
read_slang -D SYNTHESIS --ignore-assertions gate/rtl/obb/tio_obb_pkg.sv gate/rtl/obb/tio_obb_clear_list.sv --top tio_obb_clear_list
prep -top tio_obb_clear_list
memory_map
opt_clean -purge

[match *]
gold-nomatch free_entry

# One partition, so that the proof sees that the default is read only when
# the list is full, where nothing is written
[partition *]
merge *

[strategy sat]
use sat
depth 2
