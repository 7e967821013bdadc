# BM024: the book window's level select defaults to all ones instead of 0
# when the word names no level. Run from a folder holding the unchanged copy
# as gold/ and the mutant as gate/.

# The mutated select is read only on the way to o_book_rdata, so both sides
# keep that output alone, with the book copy registers cut into inputs and the
# memory macros taken out. The proof then covers every copy and every word
# index. The whole level book splits into some 46,000 partitions, far more
# than the runner's time-out allows.
[gold]
read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module fakeram7_2048x39 gold/rtl/obb/tio_obb_pkg.sv gold/rtl/obb/tio_obb_levels_pkg.sv gold/rtl/ram/models/tio_model_sram.sv gold/rtl/ram/models/fakeram7_2048x39.sv gold/rtl/ram/tio_ram_pkg.sv gold/rtl/ram/tio_ram_macro.sv gold/rtl/ram/tio_ram_1rw_tiles.sv gold/rtl/obb/tio_obb_row_update.sv gold/rtl/obb/tio_obb_levels.sv --top tio_obb_levels
prep -top tio_obb_levels
memory_map
expose -input tio_obb_levels/w:copy_levels_r tio_obb_levels/w:copy_side_r tio_obb_levels/w:copy_unbuilt_r tio_obb_levels/w:copy_marked_r tio_obb_levels/w:copy_posted_r
delete -output tio_obb_levels/o:* tio_obb_levels/o:o_book_rdata %d
delete tio_obb_levels/t:fakeram7_2048x39
opt_clean -purge

[gate]
read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module fakeram7_2048x39 gate/rtl/obb/tio_obb_pkg.sv gate/rtl/obb/tio_obb_levels_pkg.sv gate/rtl/ram/models/tio_model_sram.sv gate/rtl/ram/models/fakeram7_2048x39.sv gate/rtl/ram/tio_ram_pkg.sv gate/rtl/ram/tio_ram_macro.sv gate/rtl/ram/tio_ram_1rw_tiles.sv gate/rtl/obb/tio_obb_row_update.sv gate/rtl/obb/tio_obb_levels.sv --top tio_obb_levels
prep -top tio_obb_levels
memory_map
expose -input tio_obb_levels/w:copy_levels_r tio_obb_levels/w:copy_side_r tio_obb_levels/w:copy_unbuilt_r tio_obb_levels/w:copy_marked_r tio_obb_levels/w:copy_posted_r
delete -output tio_obb_levels/o:* tio_obb_levels/o:o_book_rdata %d
delete tio_obb_levels/t:fakeram7_2048x39
opt_clean -purge

# The mutated select and the level that it picks differ where no word
# matches, so only the read data is compared
[match *]
gold-nomatch book_word_level
gold-nomatch book_level

# One partition, so that the proof sees that a level is read only when its
# word matches
[partition *]
merge *

[strategy sat]
use sat
depth 2
