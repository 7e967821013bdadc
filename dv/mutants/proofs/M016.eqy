# M016: the arbiter's top level defaults to 3 instead of 0 when no core
# requests. Run from a folder holding the unchanged copy as gold/ and the
# mutant as gate/.

[gold]
read_slang -D SYNTHESIS gold/rtl/tio_pkg.sv gold/rtl/tio_egress.sv --top tio_egress
prep -top tio_egress
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS gate/rtl/tio_pkg.sv gate/rtl/tio_egress.sv --top tio_egress
prep -top tio_egress
memory_map
opt_clean

# The mutated signal itself differs, so only its users are compared
[match *]
gold-nomatch top_level

# One partition, so that the proof sees that no level is picked without a
# request
[partition *]
merge *

[strategy sat]
use sat
depth 2
